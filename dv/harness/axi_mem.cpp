#include "axi_mem.h"

#include <algorithm>
#include <cstdio>

#include "Vrrm_top.h"

namespace rrm_dv {

namespace {

constexpr uint64_t kAddressMask = (1ULL << 48) - 1;

uint64_t mix(uint64_t x) {
  x += 0x9e3779b97f4a7c15ULL;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ULL;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebULL;
  return x ^ (x >> 31);
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

bool overlaps(uint64_t a, unsigned a_beats, uint64_t b, unsigned b_beats) {
  return a < b + uint64_t(b_beats) * kAxiBeatBytes && b < a + uint64_t(a_beats) * kAxiBeatBytes;
}

}  // namespace

AxiMemory::AxiMemory(uint64_t seed, const AxiOptions& opts)
    : options(opts), rng_(seed * 0x2545f4914f6cdd1dULL + 3), garbage_seed_(mix(seed ^ 0xa11ce)) {}

// MEMORY
uint8_t AxiMemory::byte(uint64_t address) const {
  address &= kAddressMask;
  auto it = pages_.find(address >> 12);
  if (it != pages_.end()) return it->second[address & 0xfff];
  return uint8_t(mix(garbage_seed_ ^ address) >> 17);
}

void AxiMemory::write(uint64_t address, const uint8_t* data, size_t count) {
  for (size_t i = 0; i < count; ++i) {
    const uint64_t a = (address + i) & kAddressMask;
    auto it = pages_.find(a >> 12);
    if (it == pages_.end()) {
      std::vector<uint8_t> page(4096);
      for (unsigned k = 0; k < 4096; ++k) page[k] = byte(((a >> 12) << 12) + k);
      it = pages_.emplace(a >> 12, std::move(page)).first;
    }
    it->second[a & 0xfff] = data[i];
  }
}

std::vector<uint8_t> AxiMemory::read(uint64_t address, size_t count) const {
  std::vector<uint8_t> out(count);
  for (size_t i = 0; i < count; ++i) out[i] = byte((address + i) & kAddressMask);
  return out;
}

void AxiMemory::clear() {
  pages_.clear();
  garbage_seed_ = mix(garbage_seed_ + 1);
}

bool AxiMemory::stall() { return !options.always_ready && rng_() % 100 < options.stall; }

bool AxiMemory::idle() const {
  return aw_queue_.empty() && w_queue_.empty() && write_wait_.empty() && read_wait_.empty() && !b_valid_ && !r_valid_;
}

bool AxiMemory::touched(unsigned requester, uint64_t first, uint64_t last, uint64_t since) const {
  for (const Burst& b : history) {
    if (b.cycle < since || ((b.id >> 3) & 1) != requester) continue;
    const uint64_t end = b.address + uint64_t(b.beats) * kAxiBeatBytes - 1;
    if (b.address <= last && first <= end) return true;
  }
  return false;
}

unsigned AxiMemory::injected(bool write, uint64_t address, unsigned beats) {
  const uint64_t end = address + uint64_t(beats) * kAxiBeatBytes - 1;
  for (Injection& i : injections) {
    if (i.count == 0 || i.write != write || end < i.first || address > i.last) continue;
    --i.count;
    ++errors_sent;
    return i.resp;
  }
  return kRespOkay;
}

void AxiMemory::checkBurst(bool write, unsigned id, uint64_t address, unsigned len, unsigned size,
                           unsigned burst) {
  const char* what = write ? "AW" : "AR";
  if (size != 5) report(std::string(what) + " size " + std::to_string(size) + ", expected 5");
  if (burst != 1) report(std::string(what) + " burst type " + std::to_string(burst) + ", expected INCR");
  if (address % kAxiBeatBytes) report(std::string(what) + " address " + hex(address) + " not beat aligned");
  const uint64_t end = address + uint64_t(len + 1) * kAxiBeatBytes - 1;
  if ((address >> 12) != (end >> 12)) {
    report(std::string(what) + " burst at " + hex(address) + " of " + std::to_string(len + 1) +
           " beats crosses a 4 KiB boundary");
  }
  (void)id;
}

// A raised valid must hold with a stable payload until its handshake
void AxiMemory::hold(Handshake& h, bool valid, bool ready, uint64_t payload, const char* channel) {
  if (h.valid && !valid) report(std::string(channel) + " valid dropped before ready");
  if (h.valid && valid && payload != h.payload) report(std::string(channel) + " payload changed before ready");
  h.valid = valid && !ready;
  h.payload = payload;
}

// PORTS
void AxiMemory::drive(Vrrm_top& d, bool in_reset) {
  aw_ready_ = !in_reset && !stall();
  w_ready_ = !in_reset && !stall();
  ar_ready_ = !in_reset && !stall();
  d.m_axi_awready = aw_ready_;
  d.m_axi_wready = w_ready_;
  d.m_axi_arready = ar_ready_;

  // write responses, in any order across bursts
  if (!b_valid_ && !in_reset && !stall()) {
    for (size_t i = 0; i < write_wait_.size(); ++i) {
      if (write_wait_[i].due > now_) continue;
      // one ID answers in order
      bool older = false;
      for (size_t k = 0; k < i; ++k) older |= write_wait_[k].id == write_wait_[i].id;
      if (older) continue;
      b_current_ = write_wait_[i];
      write_wait_.erase(write_wait_.begin() + long(i));
      b_valid_ = true;
      break;
    }
  }
  d.m_axi_bvalid = b_valid_;
  d.m_axi_bid = b_valid_ ? b_current_.id : 0;
  d.m_axi_bresp = b_valid_ ? b_current_.resp : 0;

  // read data, whole bursts, oldest burst of an ID first
  if (!r_valid_ && !in_reset && !stall()) {
    if (r_index_ < 0) {
      std::vector<int> ready;
      for (size_t i = 0; i < read_wait_.size(); ++i) {
        if (read_wait_[i].due > now_) continue;
        bool older = false;
        for (size_t k = 0; k < i; ++k) older |= read_wait_[k].id == read_wait_[i].id;
        if (!older) ready.push_back(int(i));
      }
      if (!ready.empty()) r_index_ = ready[rng_() % ready.size()];
    }
    if (r_index_ >= 0) r_valid_ = true;
  }
  d.m_axi_rvalid = r_valid_;
  if (r_valid_) {
    const ReadBurst& r = read_wait_[size_t(r_index_)];
    const uint64_t base = r.address + uint64_t(r.sent) * kAxiBeatBytes;
    for (unsigned w = 0; w < 8; ++w) {
      uint32_t word = 0;
      for (unsigned k = 0; k < 4; ++k) word |= uint32_t(byte(base + 4 * w + k)) << (8 * k);
      d.m_axi_rdata[w] = word;
    }
    d.m_axi_rid = r.id;
    d.m_axi_rresp = r.resp;
    d.m_axi_rlast = r.sent + 1 == r.beats;
  } else {
    for (unsigned w = 0; w < 8; ++w) d.m_axi_rdata[w] = 0;
    d.m_axi_rid = 0;
    d.m_axi_rresp = 0;
    d.m_axi_rlast = 0;
  }
}

void AxiMemory::sample(const Vrrm_top& d, bool in_reset, uint64_t cycle) {
  now_ = cycle;
  if (in_reset) {
    if ((d.m_axi_awvalid && d.m_axi_awready) || (d.m_axi_arvalid && d.m_axi_arready) ||
        (d.m_axi_wvalid && d.m_axi_wready)) {
      report("m_axi transfer during reset");
    }
    return;
  }
  const uint64_t aw_payload = (uint64_t(d.m_axi_awaddr) << 16) ^ (uint64_t(d.m_axi_awlen) << 4) ^ d.m_axi_awid ^
                              (uint64_t(d.m_axi_awsize) << 12) ^ (uint64_t(d.m_axi_awburst) << 14);
  const uint64_t ar_payload = (uint64_t(d.m_axi_araddr) << 16) ^ (uint64_t(d.m_axi_arlen) << 4) ^ d.m_axi_arid ^
                              (uint64_t(d.m_axi_arsize) << 12) ^ (uint64_t(d.m_axi_arburst) << 14);
  uint64_t w_payload = uint64_t(d.m_axi_wlast) ^ (uint64_t(d.m_axi_wstrb) << 1);
  for (unsigned w = 0; w < 8; ++w) w_payload = mix(w_payload ^ d.m_axi_wdata[w]);
  hold(aw_hold_, d.m_axi_awvalid, aw_ready_, aw_payload, "AW");
  hold(ar_hold_, d.m_axi_arvalid, ar_ready_, ar_payload, "AR");
  hold(w_hold_, d.m_axi_wvalid, w_ready_, w_payload, "W");

  if (d.m_axi_awvalid && aw_ready_) {
    WriteBurst w;
    w.id = d.m_axi_awid;
    w.address = uint64_t(d.m_axi_awaddr) & kAddressMask;
    w.beats = unsigned(d.m_axi_awlen) + 1;
    w.cycle = cycle;
    checkBurst(true, w.id, w.address, d.m_axi_awlen, d.m_axi_awsize, d.m_axi_awburst);
    w.data.reserve(size_t(w.beats) * kAxiBeatBytes);
    aw_queue_.push_back(w);
    history.push_back({true, w.id, w.address, w.beats, cycle, kRespOkay});
  }

  if (d.m_axi_wvalid && w_ready_) {
    ++write_beats;
    if (d.m_axi_wstrb != 0xffffffffu) report("W strobes not full");
    // W may lead its AW, so data beats queue until their address is in
    WriteBeat beat;
    for (unsigned i = 0; i < 8; ++i) {
      const uint32_t word = d.m_axi_wdata[i];
      for (unsigned k = 0; k < 4; ++k) beat.data[4 * i + k] = uint8_t(word >> (8 * k));
    }
    beat.last = d.m_axi_wlast;
    w_queue_.push_back(beat);
  }
  matchWrites(cycle);

  if (d.m_axi_arvalid && ar_ready_) {
    ReadBurst r;
    r.id = d.m_axi_arid;
    r.address = uint64_t(d.m_axi_araddr) & kAddressMask;
    r.beats = unsigned(d.m_axi_arlen) + 1;
    checkBurst(false, r.id, r.address, d.m_axi_arlen, d.m_axi_arsize, d.m_axi_arburst);
    // No range is read again before the response of its last write
    auto pending = [&](const WriteBurst& w) { return overlaps(w.address, w.beats, r.address, r.beats); };
    bool early = std::any_of(aw_queue_.begin(), aw_queue_.end(), pending) ||
                 std::any_of(write_wait_.begin(), write_wait_.end(), pending) || (b_valid_ && pending(b_current_));
    if (early) report("AR at " + hex(r.address) + " reads a range whose write has no response yet");
    r.resp = injected(false, r.address, r.beats);
    r.due = cycle + (options.always_ready ? 1 : 1 + rng_() % (options.read_delay_max + 1));
    read_wait_.push_back(r);
    history.push_back({false, r.id, r.address, r.beats, cycle, r.resp});
  }

  if (b_valid_ && d.m_axi_bready) {
    // the write becomes visible with its response
    if (b_current_.resp == kRespOkay) write(b_current_.address, b_current_.data.data(), b_current_.data.size());
    for (auto it = history.rbegin(); it != history.rend(); ++it) {
      if (it->write && it->address == b_current_.address && it->id == b_current_.id) {
        it->resp = b_current_.resp;
        break;
      }
    }
    b_valid_ = false;
  }

  if (r_valid_ && d.m_axi_rready) {
    ++read_beats;
    ReadBurst& r = read_wait_[size_t(r_index_)];
    ++r.sent;
    if (r.sent == r.beats) {
      read_wait_.erase(read_wait_.begin() + r_index_);
      r_index_ = -1;
    }
    r_valid_ = false;
  }
}

void AxiMemory::matchWrites(uint64_t cycle) {
  while (!aw_queue_.empty() && !w_queue_.empty()) {
    WriteBurst& w = aw_queue_.front();
    const WriteBeat& beat = w_queue_.front();
    w.data.insert(w.data.end(), beat.data.begin(), beat.data.end());
    ++w.received;
    const bool last = w.received == w.beats;
    if (beat.last != last) {
      report("WLAST " + std::to_string(int(beat.last)) + " on beat " + std::to_string(w.received) + " of " +
             std::to_string(w.beats));
    }
    w_queue_.pop_front();
    if (last) {
      w.resp = injected(true, w.address, w.beats);
      w.due = cycle + (options.always_ready ? 1 : 1 + rng_() % (options.write_delay_max + 1));
      write_wait_.push_back(w);
      aw_queue_.pop_front();
    }
  }
}

void AxiMemory::reset() {
  w_queue_.clear();
  aw_queue_.clear();
  write_wait_.clear();
  read_wait_.clear();
  b_valid_ = false;
  r_valid_ = false;
  r_index_ = -1;
  aw_hold_ = Handshake();
  w_hold_ = Handshake();
  ar_hold_ = Handshake();
}

}  // namespace rrm_dv
