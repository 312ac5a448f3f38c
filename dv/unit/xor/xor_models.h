#pragma once

#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

namespace xor_tb {

constexpr int kBeatBytes = 32;
constexpr int kBeatWords = 8;
constexpr int kIds = 16;
constexpr int kRespOkay = 0;
constexpr int kRespSlverr = 2;
constexpr int kRespDecerr = 3;

using Beat = std::array<uint32_t, kBeatWords>;

inline uint64_t mix(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

inline Beat hashBeat(uint64_t key) {
  Beat beat;
  for (int i = 0; i < kBeatWords; i++) beat[i] = static_cast<uint32_t>(mix(key * 8 + i));
  return beat;
}

inline Beat xorBeat(const Beat& a, const Beat& b) {
  Beat out;
  for (int i = 0; i < kBeatWords; i++) out[i] = a[i] ^ b[i];
  return out;
}

// Byte-addressed memory in 32-byte beats. A beat never written reads as garbage
// drawn from its address, so a stale buffer never looks like a rebuilt one.
class Memory {
 public:
  Beat read(uint64_t addr) const {
    auto it = beats_.find(addr);
    if (it != beats_.end()) return it->second;
    return hashBeat(addr ^ 0x5EEDF00Dull);
  }
  void write(uint64_t addr, const Beat& beat) { beats_[addr] = beat; }
  void clear() { beats_.clear(); }

 private:
  std::unordered_map<uint64_t, Beat> beats_;
};

struct AxiErrors {
  std::vector<std::string> list;
  void add(const std::string& text) {
    if (list.size() < 20) std::printf("AXI MODEL: %s\n", text.c_str());
    list.push_back(text);
  }
};

// AXI4 slave with random backpressure on every channel. Writes reach memory
// only when their response is raised, and reads are served at once, so a read
// issued before a write response sees the old data.
class AxiSlave {
 public:
  struct Knobs {
    double ar_ready = 0.7;
    double aw_ready = 0.7;
    double w_ready = 0.7;
    double r_issue = 0.7;
    int r_latency_min = 2;
    int r_latency_max = 30;
    int b_latency_min = 3;
    int b_latency_max = 60;
  };

  struct ReadBurst {
    int id = 0;
    uint64_t addr = 0;
    int len = 0;
    int beat = 0;
    uint64_t ready_cycle = 0;
    int error_beat = -1;
    int error_resp = kRespOkay;
  };

  struct WriteBurst {
    int id = 0;
    uint64_t addr = 0;
    int len = 0;
    std::vector<Beat> beats;
    uint64_t due = 0;
    int resp = kRespOkay;
    bool applied = false;
  };

  struct Range {
    uint64_t lo;
    uint64_t hi;
    int id;
  };

  Knobs knobs;
  Memory* mem = nullptr;
  AxiErrors errors;

  // Error injection: the n-th read or write burst of an ID from now gets an error response.
  int read_error_id = -1;
  int read_error_countdown = 0;
  int read_error_resp = kRespSlverr;
  int write_error_id = -1;
  int write_error_countdown = 0;
  int write_error_resp = kRespDecerr;

  // Statistics
  int reads_ahead_of_writes = 0;
  int read_bursts[kIds] = {};
  int write_bursts[kIds] = {};
  int interleaved_beats = 0;

  explicit AxiSlave(uint64_t seed) : rng_(seed) {}

  void reset() {
    for (auto& q : reads_) q.clear();
    aw_wait_.clear();
    for (auto& q : b_wait_) q.clear();
    pending_.clear();
    r_active_ = false;
    b_active_ = false;
    ar_ready_ = aw_ready_ = w_ready_ = false;
    read_error_id = -1;
    write_error_id = -1;
  }

  bool idle() const {
    for (auto& q : reads_)
      if (!q.empty()) return false;
    for (auto& q : b_wait_)
      if (!q.empty()) return false;
    return aw_wait_.empty() && !r_active_ && !b_active_;
  }

  // Outputs for the coming cycle.
  bool ar_ready_ = false;
  bool aw_ready_ = false;
  bool w_ready_ = false;
  bool r_active_ = false;
  int r_id_ = 0;
  Beat r_data_{};
  int r_resp_ = 0;
  bool r_last_ = false;
  bool b_active_ = false;
  int b_id_ = 0;
  int b_resp_ = 0;

  void drive(uint64_t cycle) {
    ar_ready_ = chance(knobs.ar_ready);
    aw_ready_ = chance(knobs.aw_ready);
    w_ready_ = !aw_wait_.empty() && chance(knobs.w_ready);
    if (!r_active_ && chance(knobs.r_issue)) pickRead(cycle);
    if (!b_active_) pickResponse(cycle);
  }

  void onAr(uint64_t cycle, int id, uint64_t addr, int len, int size, int burst) {
    checkBurst("AR", addr, len, size, burst);
    ReadBurst rb;
    rb.id = id;
    rb.addr = addr;
    rb.len = len;
    rb.ready_cycle = cycle + uniform(knobs.r_latency_min, knobs.r_latency_max);
    if (id == read_error_id && read_error_countdown > 0 && --read_error_countdown == 0) {
      rb.error_beat = len > 0 ? 1 : 0;
      rb.error_resp = read_error_resp;
      read_error_id = -1;
    }
    uint64_t hi = addr + uint64_t(len + 1) * kBeatBytes;
    for (const Range& r : pending_) {
      if (hi > r.lo && addr < r.hi) {
        char text[160];
        std::snprintf(text, sizeof(text),
                      "read [%llx,%llx) id %d before the response of write [%llx,%llx) id %d",
                      (unsigned long long)addr, (unsigned long long)hi, id, (unsigned long long)r.lo,
                      (unsigned long long)r.hi, r.id);
        errors.add(text);
      }
    }
    if (!pending_.empty()) reads_ahead_of_writes++;
    read_bursts[id]++;
    reads_[id].push_back(rb);
  }

  void onAw(int id, uint64_t addr, int len, int size, int burst) {
    checkBurst("AW", addr, len, size, burst);
    WriteBurst wb;
    wb.id = id;
    wb.addr = addr;
    wb.len = len;
    if (id == write_error_id && write_error_countdown > 0 && --write_error_countdown == 0) {
      wb.resp = write_error_resp;
      write_error_id = -1;
    }
    write_bursts[id]++;
    aw_wait_.push_back(wb);
    pending_.push_back({addr, addr + uint64_t(len + 1) * kBeatBytes, id});
  }

  void onW(uint64_t cycle, const Beat& data, uint32_t strobe, bool last) {
    if (aw_wait_.empty()) {
      errors.add("W beat without an AW");
      return;
    }
    if (strobe != 0xFFFFFFFFu) errors.add("partial write strobe");
    WriteBurst& wb = aw_wait_.front();
    wb.beats.push_back(data);
    bool expect_last = int(wb.beats.size()) == wb.len + 1;
    if (last != expect_last) errors.add("WLAST on the wrong beat");
    if (last || expect_last) {
      wb.due = cycle + uniform(knobs.b_latency_min, knobs.b_latency_max);
      b_wait_[wb.id].push_back(wb);
      aw_wait_.pop_front();
    }
  }

  void onR() {
    ReadBurst& rb = reads_[r_id_].front();
    rb.beat++;
    if (rb.beat > rb.len) reads_[r_id_].pop_front();
    r_active_ = false;
  }

  void onB() {
    WriteBurst& wb = b_wait_[b_id_].front();
    for (size_t i = 0; i < pending_.size(); i++) {
      if (pending_[i].lo == wb.addr && pending_[i].id == wb.id) {
        pending_.erase(pending_.begin() + long(i));
        break;
      }
    }
    b_wait_[b_id_].pop_front();
    b_active_ = false;
  }

 private:
  std::mt19937_64 rng_;
  std::deque<ReadBurst> reads_[kIds];
  std::deque<WriteBurst> aw_wait_;
  std::deque<WriteBurst> b_wait_[kIds];
  std::vector<Range> pending_;
  int last_r_id_ = -1;
  bool last_r_mid_ = false;

  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }
  int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }

  void checkBurst(const char* what, uint64_t addr, int len, int size, int burst) {
    char text[120];
    if (size != 5 || burst != 1) {
      std::snprintf(text, sizeof(text), "%s size %d burst %d", what, size, burst);
      errors.add(text);
    }
    if (addr % kBeatBytes != 0) {
      std::snprintf(text, sizeof(text), "%s unaligned address %llx", what, (unsigned long long)addr);
      errors.add(text);
    }
    uint64_t end = addr + uint64_t(len + 1) * kBeatBytes - 1;
    if ((addr >> 12) != (end >> 12)) {
      std::snprintf(text, sizeof(text), "%s crosses 4 KiB: %llx len %d", what, (unsigned long long)addr,
                    len);
      errors.add(text);
    }
  }

  // Any ID with a ready burst may go next, beat by beat, so IDs interleave.
  void pickRead(uint64_t cycle) {
    int candidates[kIds];
    int n = 0;
    for (int id = 0; id < kIds; id++) {
      if (!reads_[id].empty() && reads_[id].front().ready_cycle <= cycle) candidates[n++] = id;
    }
    if (n == 0) return;
    int id = candidates[uniform(0, n - 1)];
    ReadBurst& rb = reads_[id].front();
    r_active_ = true;
    r_id_ = id;
    r_data_ = mem->read(rb.addr + uint64_t(rb.beat) * kBeatBytes);
    r_resp_ = (rb.beat == rb.error_beat) ? rb.error_resp : kRespOkay;
    r_last_ = rb.beat == rb.len;
    if (last_r_mid_ && last_r_id_ != id) interleaved_beats++;
    last_r_id_ = id;
    last_r_mid_ = !r_last_;
  }

  void pickResponse(uint64_t cycle) {
    int candidates[kIds];
    int n = 0;
    for (int id = 0; id < kIds; id++) {
      if (!b_wait_[id].empty() && b_wait_[id].front().due <= cycle) candidates[n++] = id;
    }
    if (n == 0) return;
    int id = candidates[uniform(0, n - 1)];
    WriteBurst& wb = b_wait_[id].front();
    if (!wb.applied) {
      for (int i = 0; i <= wb.len; i++) mem->write(wb.addr + uint64_t(i) * kBeatBytes, wb.beats[i]);
      wb.applied = true;
    }
    b_active_ = true;
    b_id_ = id;
    b_resp_ = wb.resp;
  }
};

}  // namespace xor_tb
