#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vrrm_soft.h"
#include "verilated.h"

#include "../../harness/tests/test_check.h"
#include "soft_model.h"

#ifndef SOFT_CW_BITS
#define SOFT_CW_BITS 1024
#endif

using rrm_dv::TestCount;

namespace {

constexpr int kCwBits = SOFT_CW_BITS;
constexpr int kLines = kCwBits / 256;
constexpr int kLlrBeats = kCwBits / 64;
constexpr uint64_t kCwBytes = kCwBits / 8;
constexpr unsigned kAsk = 0;
constexpr unsigned kRelease = 1;
constexpr unsigned kRefine = 2;
constexpr unsigned kGrant = 0;
constexpr unsigned kReadout = 1;
constexpr unsigned kReleased = 2;
constexpr uint64_t kWatchdog = 4000000;

using Words = std::array<uint32_t, 8>;

struct Job;

struct Request {
  unsigned kind;
  unsigned ctx;
  unsigned gen;
  unsigned mask;
  unsigned pass;
  unsigned pt;
  unsigned bank;
  uint64_t buf;
};

struct SenseBeat {
  Words data;
  unsigned user;
  bool last;
  Job* job;
  int cw;
};

struct Event {
  unsigned ctx;
  unsigned gen;
  unsigned kind;
  unsigned slots;
  unsigned gens;
  unsigned failed;
  unsigned deadline;
  uint64_t cycle;
};

struct LlrPacket {
  std::vector<Words> beats;
  std::array<uint32_t, 3> user;
  uint64_t end_cycle;
};

struct Burst {
  uint64_t addr;
  unsigned len;
  uint64_t ready = 0;
};

struct TableWrite {
  unsigned bank;
  unsigned pt;
  unsigned bin;
  unsigned value;
};

struct Job {
  unsigned ctx = 0;
  unsigned gen = 0;
  unsigned mask = 1;
  unsigned pt = 0;
  unsigned bank = 0;
  uint64_t buf = 0;
  std::array<int, 4> slot{{-1, -1, -1, -1}};
  std::array<unsigned, 4> slot_gen{{0, 0, 0, 0}};
  std::array<std::vector<std::vector<uint8_t>>, 4> data;
  std::array<uint64_t, 4> done_cycle{{0, 0, 0, 0}};
  unsigned bad_mask = 0;
  unsigned step = 0;
};

uint32_t fieldOf(const std::array<uint32_t, 3>& w, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    value |= static_cast<uint64_t>((w[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return static_cast<uint32_t>(value);
}

uint64_t field64(const std::array<uint32_t, 3>& w, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    value |= static_cast<uint64_t>((w[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng(seed) {
    // Event pointers handed to the tests stay valid while the run goes on.
    events.reserve(1u << 20);
    context = std::make_unique<VerilatedContext>();
    top = std::make_unique<Vrrm_soft>(context.get());
    for (auto& bank : table) {
      for (auto& pt : bank) {
        for (auto& bin : pt) bin = 0;
      }
    }
  }

  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vrrm_soft> top;
  std::mt19937 rng;
  uint64_t cycle = 0;
  bool in_reset = false;

  // STIMULUS
  std::deque<Request> requests;
  std::deque<SenseBeat> sense;
  std::deque<TableWrite> table_writes;
  double sense_idle = 0.0;
  bool ones_data = false;
  double llr_ready = 1.0;
  double event_ready = 1.0;
  double ar_ready = 1.0;
  double r_valid = 1.0;
  uint64_t r_hold_until = 0;
  bool r_error_next = false;
  // Read memory latency in cycles from the AR handshake to the burst's first
  // beat, and the index (in r_beats) of a beat that returns SLVERR.
  unsigned r_latency = 0;
  int64_t r_error_beat = -1;
  // Error beats chosen by burst (counted from the first burst of the run) and
  // beat within it, and the response they carry.
  std::function<bool(unsigned burst, unsigned beat, unsigned len)> r_error_at;
  unsigned r_error_resp = 2;

  // CONFIGURATION AND TIME
  unsigned senses = 5;
  unsigned grant_sense_errors = 0;
  unsigned refine = 1;
  unsigned refine_timeout = 2000;
  unsigned dec_deadline = 100;
  unsigned usec_div = 16;
  uint32_t usec = 0;
  unsigned usec_phase = 0;
  std::vector<uint32_t> usec_at;
  // With manual ticks, the microsecond ticks only in the cycle given.
  bool manual_ticks = false;
  uint64_t manual_tick_at = 0;

  // OBSERVATIONS
  std::vector<Event> events;
  std::vector<LlrPacket> llr;
  LlrPacket llr_open;
  unsigned stale = 0;
  unsigned bad = 0;
  unsigned timeouts = 0;
  std::vector<unsigned> sense_error_ctx;
  uint64_t sense_beats = 0;
  std::vector<Burst> bursts;
  std::deque<Burst> r_pending;
  unsigned r_index = 0;
  std::map<uint64_t, Words> memory;
  unsigned reset_ready_violations = 0;
  unsigned r_beats = 0;
  unsigned r_bursts_done = 0;
  std::vector<uint64_t> r_cycles;
  std::vector<uint64_t> ar_cycles;
  uint64_t r_stalls = 0;
  uint64_t timeout_cycle = 0;
  // Failing bursts as the bench drove them, and the pulses of cnt_axi_error.
  unsigned failing_bursts = 0;
  bool burst_failing = false;
  unsigned axi_errors = 0;

  // MODEL STATE
  int table[2][4][8];

  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng); }
  unsigned random(unsigned n) { return std::uniform_int_distribution<unsigned>(0, n - 1)(rng); }

  void tick() {
    top->rst_n = in_reset ? 0 : 1;

    // requests, one a cycle, no ready
    if (!requests.empty() && !in_reset) {
      const Request& r = requests.front();
      top->sreq_valid = 1;
      top->sreq_kind = r.kind;
      top->sreq_ctx = r.ctx;
      top->sreq_gen = r.gen;
      top->sreq_mask = r.mask;
      top->sreq_pass = r.pass;
      top->sreq_pt = r.pt;
      top->sreq_bank = r.bank;
      top->sreq_buf = r.buf;
      requests.pop_front();
    } else {
      top->sreq_valid = 0;
      top->sreq_kind = random(4);
      top->sreq_ctx = random(512);
    }

    // table writes
    if (!table_writes.empty()) {
      const TableWrite& w = table_writes.front();
      top->tbl_wr_valid = 1;
      top->tbl_wr_bank = w.bank;
      top->tbl_wr_addr = 0x5500 + (w.pt * 8 + w.bin) * 4;
      top->tbl_wr_data = (random(0x10000) << 4) | (w.value & 0xF);
      table_writes.pop_front();
    } else {
      top->tbl_wr_valid = 0;
    }

    // sense data
    bool give = !sense.empty() && uniform() >= sense_idle;
    top->s_sense_tvalid = give;
    if (give) {
      const SenseBeat& b = sense.front();
      for (int i = 0; i < 8; ++i) top->s_sense_tdata[i] = b.data[i];
      top->s_sense_tuser = b.user;
      top->s_sense_tlast = b.last;
    }

    top->m_llr_tready = uniform() < llr_ready;
    top->sfev_ready = uniform() < event_ready;
    top->axc0_arready = uniform() < ar_ready;

    // read data
    bool rv = !r_pending.empty() && cycle >= r_hold_until && cycle >= r_pending.front().ready &&
              uniform() < r_valid;
    top->axc0_rvalid = rv;
    if (rv) {
      const Burst& b = r_pending.front();
      uint64_t addr = b.addr + 32ull * r_index;
      Words w{};
      auto it = memory.find(addr);
      if (it != memory.end()) w = it->second;
      for (int i = 0; i < 8; ++i) top->axc0_rdata[i] = w[i];
      const bool error = r_error_next || static_cast<int64_t>(r_beats) == r_error_beat ||
                         (r_error_at && r_error_at(r_bursts_done, r_index, b.len));
      top->axc0_rresp = error ? r_error_resp : 0;
      top->axc0_rlast = (r_index + 1 == b.len);
    }

    // time
    ++usec_phase;
    bool usec_tick = false;
    if (manual_ticks ? cycle == manual_tick_at : usec_phase >= usec_div) {
      usec_phase = 0;
      usec = (usec + 1) & 0xFFFFF;
      usec_tick = true;
    }
    top->usec_tick = usec_tick;
    top->usec_now = usec;
    top->cfg_soft_senses = senses;
    top->cfg_refine = refine;
    top->cfg_refine_timeout = refine_timeout;
    top->cfg_dec_deadline = dec_deadline;

    top->clk = 0;
    top->eval();

    if (in_reset) {
      if (top->s_sense_tready) ++reset_ready_violations;
    } else {
      sample();
    }
    usec_at.push_back(usec);

    top->clk = 1;
    top->eval();
    ++cycle;
  }

  void sample() {
    if (top->s_sense_tvalid && top->s_sense_tready) {
      const SenseBeat& b = sense.front();
      if (b.last && b.job != nullptr) b.job->done_cycle[b.cw] = cycle;
      sense.pop_front();
      ++sense_beats;
    }
    if (top->m_llr_tvalid && top->m_llr_tready) {
      Words w;
      for (int i = 0; i < 8; ++i) w[i] = top->m_llr_tdata[i];
      std::array<uint32_t, 3> user{{top->m_llr_tuser[0], top->m_llr_tuser[1], top->m_llr_tuser[2]}};
      if (llr_open.beats.empty()) llr_open.user = user;
      if (user != llr_open.user) ++llr_user_changes;
      llr_open.beats.push_back(w);
      if (top->m_llr_tlast) {
        llr_open.end_cycle = cycle;
        llr.push_back(llr_open);
        llr_open = LlrPacket();
      }
    }
    if (top->sfev_valid && top->sfev_ready) {
      // A GRANT carries the sense count its slots expect, the configured one clamped to 1..5.
      const unsigned want_senses = top->sfev_kind == kGrant ? (senses == 0 ? 1 : (senses > 5 ? 5 : senses)) : 0;
      if (top->sfev_senses != want_senses) ++grant_sense_errors;
      events.push_back({top->sfev_ctx, top->sfev_gen, top->sfev_kind, top->sfev_slots,
                        top->sfev_slot_gens, top->sfev_failed, top->sfev_deadline, cycle});
    }
    if (top->axc0_arvalid && top->axc0_arready) {
      Burst b{top->axc0_araddr, static_cast<unsigned>(top->axc0_arlen) + 1, cycle + 1 + r_latency};
      bursts.push_back(b);
      ar_cycles.push_back(cycle);
      r_pending.push_back(b);
    }
    if (top->axc0_rready && r_pending.empty()) ++rready_idle;
    if (top->axc0_arvalid && !ar_prev_pending) ar_offer_cycles.push_back(cycle);
    ar_prev_pending = top->axc0_arvalid && !top->axc0_arready;
    if (top->axc0_rvalid && !top->axc0_rready) ++r_stalls;
    if (top->axc0_rvalid && top->axc0_rready) {
      r_cycles.push_back(cycle);
      ++r_beats;
      r_error_next = false;
      burst_failing = burst_failing || top->axc0_rresp != 0;
      ++r_index;
      if (r_index == r_pending.front().len) {
        if (burst_failing) ++failing_bursts;
        burst_failing = false;
        r_pending.pop_front();
        r_index = 0;
        ++r_bursts_done;
      }
    }
    if (top->cnt_stale_sense) ++stale;
    if (top->cnt_bad_sense) ++bad;
    if (top->cnt_axi_error) ++axi_errors;
    if (top->cnt_refine_timeout) {
      ++timeouts;
      timeout_cycle = cycle;
    }
    if (top->sense_error_valid) sense_error_ctx.push_back(top->sense_error_ctx);
  }

  unsigned llr_user_changes = 0;
  bool ar_prev_pending = false;
  uint64_t rready_idle = 0;
  std::vector<uint64_t> ar_offer_cycles;

  void reset(unsigned cycles) {
    in_reset = true;
    for (unsigned i = 0; i < cycles; ++i) tick();
    in_reset = false;
    sense.clear();
    requests.clear();
    r_pending.clear();
    r_index = 0;
    llr_open = LlrPacket();
  }

  void run(unsigned cycles) {
    for (unsigned i = 0; i < cycles; ++i) tick();
  }

  void writeTable(unsigned bank, unsigned pt, unsigned bin, int value) {
    table[bank][pt][bin] = value;
    table_writes.push_back({bank, pt, bin, static_cast<unsigned>(value) & 0xF});
  }

  void randomTables() {
    for (unsigned bank = 0; bank < 2; ++bank) {
      for (unsigned pt = 0; pt < 4; ++pt) {
        for (unsigned bin = 0; bin < 8; ++bin) writeTable(bank, pt, bin, static_cast<int>(random(16)) - 8);
      }
    }
    while (!table_writes.empty()) tick();
  }

  // Waits for an event of a job from index `from` on.
  const Event* waitEvent(unsigned kind, const Job& job, size_t from, uint64_t limit) {
    uint64_t end = cycle + limit;
    while (cycle < end) {
      for (size_t i = from; i < events.size(); ++i) {
        const Event& e = events[i];
        if (e.kind == kind && e.ctx == job.ctx && e.gen == job.gen) return &events[i];
      }
      tick();
    }
    return nullptr;
  }

  size_t countEvents(unsigned kind, const Job& job, size_t from) const {
    size_t n = 0;
    for (size_t i = from; i < events.size(); ++i) {
      if (events[i].kind == kind && events[i].ctx == job.ctx && events[i].gen == job.gen) ++n;
    }
    return n;
  }

  void request(unsigned kind, const Job& job, unsigned pass = 0) {
    requests.push_back({kind, job.ctx, job.gen, job.mask, pass, job.pt, job.bank, job.buf});
  }

  // Takes the slots of a GRANT event into the job.
  void takeGrant(Job& job, const Event& e) {
    for (int cw = 0; cw < 4; ++cw) {
      if (job.mask & (1u << cw)) {
        job.slot[cw] = (e.slots >> (3 * cw)) & 7;
        job.slot_gen[cw] = (e.gens >> (4 * cw)) & 15;
      }
    }
  }

  static Words randomWords(std::mt19937& r) {
    Words w;
    for (auto& x : w) x = r();
    return w;
  }

  // Queues one packet of cw's sense s. Length error: -1 early, +1 late.
  void queuePacket(Job& job, int cw, unsigned s, int length_error = 0, bool record = true,
                   int slot_gen_delta = 0) {
    auto& data = job.data[cw];
    if (record) {
      if (data.size() <= s) data.resize(s + 1);
      data[s].assign(kCwBits, 0);
    }
    int beats = kLines + length_error;
    unsigned user = static_cast<unsigned>(job.slot[cw]) | (((job.slot_gen[cw] + slot_gen_delta) & 15) << 3) |
                    ((job.step & 63) << 7) | ((s & 7) << 13);
    for (int j = 0; j < beats; ++j) {
      Words w = randomWords(rng);
      if (ones_data) w.fill(0xFFFFFFFFu);
      if (record && j < kLines) {
        for (int i = 0; i < 256; ++i) data[s][256 * j + i] = (w[i / 32] >> (i % 32)) & 1u;
      }
      // A packet the unit must drop does not end a sense of the job.
      sense.push_back({w, user, j == beats - 1, record ? &job : nullptr, cw});
    }
  }

  // Every codeword's senses, in index order or in an order of its own.
  void queueSenses(Job& job, unsigned count, bool shuffle = false) {
    std::array<std::vector<unsigned>, 4> order;
    for (auto& o : order) {
      for (unsigned s = 0; s < count; ++s) o.push_back(s);
      if (shuffle) std::shuffle(o.begin(), o.end(), rng);
    }
    for (unsigned k = 0; k < count; ++k) {
      for (int cw = 0; cw < 4; ++cw) {
        if (job.mask & (1u << cw)) queuePacket(job, cw, order[cw][k]);
      }
    }
  }

  void drainSense(uint64_t limit = 100000) {
    uint64_t end = cycle + limit;
    while (!sense.empty() && cycle < end) tick();
  }

  // The latest packet of the codeword, because contexts and generations of
  // earlier tests come round again.
  const LlrPacket* findLlr(const Job& job, int cw) const {
    for (auto it = llr.rbegin(); it != llr.rend(); ++it) {
      if (fieldOf(it->user, 0, 9) == job.ctx && fieldOf(it->user, 9, 4) == job.gen &&
          fieldOf(it->user, 19, 2) == static_cast<unsigned>(cw)) {
        return &*it;
      }
    }
    return nullptr;
  }

  size_t countLlr(const Job& job, size_t from = 0) const {
    size_t n = 0;
    for (size_t i = from; i < llr.size(); ++i) {
      if (fieldOf(llr[i].user, 0, 9) == job.ctx && fieldOf(llr[i].user, 9, 4) == job.gen) ++n;
    }
    return n;
  }

  // Compares one codeword's LLR packet with the bins and the model table.
  bool checkLlr(const Job& job, int cw, const int tbl[2][4][8], std::string* why) const {
    const LlrPacket* p = findLlr(job, cw);
    if (p == nullptr) {
      *why = "no packet";
      return false;
    }
    if (p->beats.size() != static_cast<size_t>(kLlrBeats)) {
      *why = "length " + std::to_string(p->beats.size());
      return false;
    }
    auto bin = soft_model::bins(job.data[cw], kCwBits);
    for (int i = 0; i < kCwBits; ++i) {
      unsigned got = (p->beats[i / 64][(i % 64) / 8] >> (4 * (i % 8))) & 0xF;
      unsigned want = static_cast<unsigned>(tbl[job.bank][job.pt][bin[i]]) & 0xF;
      if (got != want) {
        *why = "cell " + std::to_string(i) + " bin " + std::to_string(bin[i]) + " got " +
               std::to_string(got) + " want " + std::to_string(want);
        return false;
      }
    }
    if (fieldOf(p->user, 13, 6) != job.step) {
      *why = "step";
      return false;
    }
    if (field64(p->user, 37, 48) != job.buf + kCwBytes * cw) {
      *why = "buffer address";
      return false;
    }
    if (fieldOf(p->user, 85, 11) != 0) {
      *why = "reserved TUSER bits";
      return false;
    }
    // Deadline: the microsecond at which the last sense completed, within the
    // few cycles the unit takes to register the packet end.
    unsigned deadline = fieldOf(p->user, 21, 16);
    bool ok = false;
    for (uint64_t c = job.done_cycle[cw]; c <= job.done_cycle[cw] + 4 && c < usec_at.size(); ++c) {
      if (((usec_at[c] + dec_deadline) & 0xFFFF) == deadline) ok = true;
    }
    if (!ok) {
      *why = "deadline " + std::to_string(deadline);
      return false;
    }
    return true;
  }
};

// Expected slots of a grant: codeword i takes the lowest free slot left.
unsigned expectedSlots(unsigned mask, unsigned free_mask) {
  unsigned slots = 0;
  for (int cw = 0; cw < 4; ++cw) {
    if (!(mask & (1u << cw))) continue;
    for (int s = 0; s < 8; ++s) {
      if (free_mask & (1u << s)) {
        slots |= static_cast<unsigned>(s) << (3 * cw);
        free_mask &= ~(1u << s);
        break;
      }
    }
  }
  return slots;
}

unsigned slotsUsed(const Job& job) {
  unsigned used = 0;
  for (int cw = 0; cw < 4; ++cw) {
    if (job.mask & (1u << cw)) used |= 1u << job.slot[cw];
  }
  return used;
}

// Runs a job from ASK to READOUT and the arrival of its LLR packets.
bool runJob(Bench& bench, TestCount& count, Job& job, const std::string& name, unsigned expect_free = 0xFF,
            bool check_slots = false) {
  size_t from = bench.events.size();
  size_t llr_from = bench.llr.size();
  bench.request(kAsk, job);
  const Event* g = bench.waitEvent(kGrant, job, from, 2000);
  if (!count.check(g != nullptr, name + ": GRANT")) return false;
  if (check_slots) {
    unsigned field_mask = 0;
    for (int cw = 0; cw < 4; ++cw) {
      if (job.mask & (1u << cw)) field_mask |= 7u << (3 * cw);
    }
    count.check((g->slots & field_mask) == expectedSlots(job.mask, expect_free),
                name + ": lowest free slots in codeword order");
  }
  bench.takeGrant(job, *g);
  bench.queueSenses(job, bench.senses == 0 ? 1 : (bench.senses > 5 ? 5 : bench.senses));
  const Event* r = bench.waitEvent(kReadout, job, from, 200000);
  if (!count.check(r != nullptr, name + ": READOUT")) return false;
  count.check(r->failed == job.bad_mask, name + ": READOUT failed codewords");
  unsigned want_reads = 0;
  for (int cw = 0; cw < 4; ++cw) {
    if ((job.mask & (1u << cw)) && !(job.bad_mask & (1u << cw))) ++want_reads;
  }
  uint64_t end = bench.cycle + 20000 + 8ull * kLlrBeats * 8;
  while (bench.countLlr(job, llr_from) < want_reads && bench.cycle < end) bench.tick();
  bench.run(4 * kLlrBeats);
  return count.check(bench.countLlr(job, llr_from) == want_reads, name + ": LLR packet count");
}

void checkJobLlrs(Bench& bench, TestCount& count, const Job& job, const std::string& name) {
  for (int cw = 0; cw < 4; ++cw) {
    if (!(job.mask & (1u << cw)) || (job.bad_mask & (1u << cw))) continue;
    std::string why;
    bool ok = bench.checkLlr(job, cw, bench.table, &why);
    count.check(ok, name + ": LLRs of codeword " + std::to_string(cw) + (ok ? "" : " (" + why + ")"));
  }
}

void releaseJob(Bench& bench, Job& job) {
  bench.request(kRelease, job);
  bench.run(4);
}

// BASIC FLOW
void testBasic(Bench& bench, TestCount& count) {
  Job a;
  a.ctx = 5;
  a.gen = 3;
  a.mask = 0xB;
  a.pt = 2;
  a.bank = 1;
  a.buf = 0x20000;
  a.step = 17;
  if (runJob(bench, count, a, "basic", 0xFF, true)) {
    checkJobLlrs(bench, count, a, "basic");
    const Event* r = bench.waitEvent(kReadout, a, 0, 1);
    unsigned last = 0;
    for (int cw = 0; cw < 4; ++cw) {
      if (a.mask & (1u << cw)) last = std::max<unsigned>(last, static_cast<unsigned>(a.done_cycle[cw]));
    }
    bool ok = false;
    for (uint64_t c = last; c <= last + 4; ++c) {
      if (((bench.usec_at[c] + bench.dec_deadline) & 0xFFFF) == r->deadline) ok = true;
    }
    count.check(ok, "basic: READOUT deadline is that of the last sense");
    for (int cw = 0; cw < 4; ++cw) {
      if (a.mask & (1u << cw)) {
        count.check(((r->slots >> (3 * cw)) & 7) == static_cast<unsigned>(a.slot[cw]) &&
                        ((r->gens >> (4 * cw)) & 15) == a.slot_gen[cw],
                    "basic: READOUT names the granted slot of codeword " + std::to_string(cw));
      }
    }
  }
  releaseJob(bench, a);

  // The released slots come back with stepped generations.
  Job b;
  b.ctx = 6;
  b.gen = 1;
  b.mask = 0x1;
  b.pt = 0;
  b.bank = 0;
  b.buf = 0x40000;
  if (runJob(bench, count, b, "after release", 0xFF, true)) {
    count.check(b.slot[0] == 0 && b.slot_gen[0] == 1, "after release: slot 0 generation stepped to 1");
    checkJobLlrs(bench, count, b, "after release");
  }
  releaseJob(bench, b);
}

// BACK-TO-BACK PACKETS TO ONE SLOT AND INTERLEAVED SLOTS
void testBackToBack(Bench& bench, TestCount& count) {
  double idle = bench.sense_idle;
  bench.sense_idle = 0.0;
  for (unsigned mask : {0x1u, 0x3u, 0x7u, 0xFu}) {
    Job j;
    j.ctx = 20 + mask;
    j.gen = mask & 15;
    j.mask = mask;
    j.pt = mask & 3;
    j.bank = mask & 1;
    j.buf = 0x100000 * mask;
    std::string name = "back-to-back mask " + std::to_string(mask);
    if (runJob(bench, count, j, name)) checkJobLlrs(bench, count, j, name);
    releaseJob(bench, j);
  }
  bench.sense_idle = idle;
}

// SENSE COUNT OUT OF RANGE
// The register block clamps the sense count before this port, so only a unit test can
// present 0 or 7. The slots use 1 and 5 senses.
void testSenseCountClamp(Bench& bench, TestCount& count) {
  const unsigned senses_saved = bench.senses;
  for (unsigned senses : {0u, 7u}) {
    bench.senses = senses;
    Job j;
    j.ctx = 40 + senses;
    j.gen = senses;
    j.mask = 0x5;
    j.pt = 1;
    j.bank = 0;
    j.buf = 0x2400000ull + 0x10000ull * senses;
    std::string name = "sense count " + std::to_string(senses);
    if (runJob(bench, count, j, name)) checkJobLlrs(bench, count, j, name);
    releaseJob(bench, j);
  }
  bench.senses = senses_saved;
}

// STALE AND WRONG-LENGTH PACKETS
void testBadPackets(Bench& bench, TestCount& count) {
  Job j;
  j.ctx = 40;
  j.gen = 7;
  j.mask = 0x7;
  j.pt = 1;
  j.bank = 0;
  j.buf = 0x80000;
  j.step = 33;
  size_t from = bench.events.size();
  unsigned stale0 = bench.stale;
  unsigned bad0 = bench.bad;
  size_t errors0 = bench.sense_error_ctx.size();
  bench.request(kAsk, j);
  const Event* g = bench.waitEvent(kGrant, j, from, 2000);
  if (!count.check(g != nullptr, "bad packets: GRANT")) return;
  bench.takeGrant(j, *g);

  // stale generation, then a packet for a free slot
  bench.queuePacket(j, 0, 0, 0, false, 1);
  Job ghost = j;
  ghost.slot[0] = 7;
  ghost.slot_gen[0] = 0;
  bench.queuePacket(ghost, 0, 0, 0, false);
  bench.drainSense();
  bench.run(6);
  count.check(bench.stale == stale0 + 2, "stale generation and free slot packets counted");

  // codeword 1 short (or long with one-beat packets), codeword 2 long
  for (unsigned s = 0; s < bench.senses; ++s) {
    bench.queuePacket(j, 0, s);
    bench.queuePacket(j, 1, s, (s == 2) ? (kLines > 1 ? -1 : 1) : 0);
    bench.queuePacket(j, 2, s, (s == 1) ? 1 : 0);
  }
  j.bad_mask = 0x6;
  const Event* r = bench.waitEvent(kReadout, j, from, 100000);
  if (count.check(r != nullptr, "bad packets: READOUT")) {
    count.check(r->failed == 0x6, "bad packets: READOUT reports the failed codewords");
  }
  bench.run(40 + 2 * kLlrBeats);
  count.check(bench.bad == bad0 + 2, "wrong-length packets counted once each");
  count.check(bench.sense_error_ctx.size() == errors0 + 2 && bench.sense_error_ctx.back() == j.ctx,
              "sense error raised with the job's context");
  count.check(bench.countLlr(j) == 1, "failed codewords are not read out");
  checkJobLlrs(bench, count, j, "bad packets");
  count.check(bench.stale == stale0 + 2, "no stale count for the job's own packets");
  releaseJob(bench, j);
}

// A PACKET RIGHT BEHIND THE LAST SENSE OF ITS SLOT
// The last sense's end is still on its way to the slot table when the extra
// packet starts, so only the end in flight can tell that the slot is full.
void testExtraSense(Bench& bench, TestCount& count) {
  double idle = bench.sense_idle;
  bench.sense_idle = 0.0;
  Job j;
  j.ctx = 45;
  j.gen = 3;
  j.mask = 0x1;
  j.pt = 2;
  j.bank = 1;
  j.buf = 0xC0000;
  size_t from = bench.events.size();
  size_t llr_from = bench.llr.size();
  unsigned stale0 = bench.stale;
  bench.request(kAsk, j);
  const Event* g = bench.waitEvent(kGrant, j, from, 2000);
  if (count.check(g != nullptr, "extra sense: GRANT")) {
    bench.takeGrant(j, *g);
    const unsigned senses = bench.senses == 0 ? 1 : (bench.senses > 5 ? 5 : bench.senses);
    bench.queueSenses(j, senses);
    bench.queuePacket(j, 0, senses - 1, 0, false);
    bench.drainSense();
    const Event* r = bench.waitEvent(kReadout, j, from, 200000);
    if (count.check(r != nullptr, "extra sense: READOUT")) {
      uint64_t end = bench.cycle + 20000 + 8ull * kLlrBeats;
      while (bench.countLlr(j, llr_from) < 1 && bench.cycle < end) bench.tick();
      bench.run(4 * kLlrBeats);
      count.check(bench.stale == stale0 + 1, "extra sense: the packet behind the last sense is counted stale");
      checkJobLlrs(bench, count, j, "extra sense");
    }
  }
  releaseJob(bench, j);
  bench.sense_idle = idle;
}

// SENSE INDEX RULES
// Fills every slot with all-ones senses and frees them again, so the next
// owners find bins at the sense count.
void dirtySlots(Bench& bench, TestCount& count, unsigned ctx) {
  const unsigned senses_saved = bench.senses;
  bench.senses = 5;
  bench.ones_data = true;
  std::array<Job, 2> dirty;
  size_t from = bench.events.size();
  for (unsigned half = 0; half < 2; ++half) {
    dirty[half].ctx = ctx + half;
    dirty[half].gen = 9;
    dirty[half].mask = 0xF;
    dirty[half].buf = 0x2000000 + 0x10000 * half;
    bench.request(kAsk, dirty[half]);
  }
  for (auto& d : dirty) {
    const Event* g = bench.waitEvent(kGrant, d, from, 2000);
    if (!count.check(g != nullptr, "dirty slots: GRANT")) continue;
    bench.takeGrant(d, *g);
    bench.queueSenses(d, 5);
  }
  for (auto& d : dirty) {
    const Event* r = bench.waitEvent(kReadout, d, from, 200000);
    count.check(r != nullptr && r->failed == 0, "dirty slots: READOUT");
  }
  bench.run(8 * kLlrBeats + 20);
  for (auto& d : dirty) releaseJob(bench, d);
  bench.ones_data = false;
  bench.senses = senses_saved;
  bench.run(10);
}

// Runs one job whose codewords send the given sense indices, in that order,
// packet k of every codeword before packet k + 1. A codeword whose list
// breaks a rule must come back failed, and the others must read out.
void runIndexJob(Bench& bench, TestCount& count, Job& job, const std::string& name,
                 const std::array<std::vector<unsigned>, 4>& indices, unsigned want_bad, unsigned want_errors,
                 int short_cw = -1, size_t short_at = 0) {
  size_t from = bench.events.size();
  size_t llr_from = bench.llr.size();
  unsigned bad0 = bench.bad;
  size_t errors0 = bench.sense_error_ctx.size();
  unsigned stale0 = bench.stale;
  bench.request(kAsk, job);
  const Event* g = bench.waitEvent(kGrant, job, from, 2000);
  if (!count.check(g != nullptr, name + ": GRANT")) return;
  bench.takeGrant(job, *g);
  size_t packets = 0;
  for (const auto& list : indices) packets = std::max(packets, list.size());
  for (size_t k = 0; k < packets; ++k) {
    for (int cw = 0; cw < 4; ++cw) {
      if (!(job.mask & (1u << cw)) || k >= indices[cw].size()) continue;
      int length_error = (cw == short_cw && k == short_at) ? (kLines > 1 ? -1 : 1) : 0;
      // Senses of a failed codeword are not modelled.
      bench.queuePacket(job, cw, indices[cw][k], length_error, !(want_bad & (1u << cw)));
    }
  }
  job.bad_mask = want_bad;
  const Event* r = bench.waitEvent(kReadout, job, from, 200000);
  if (count.check(r != nullptr, name + ": READOUT")) {
    count.check(r->failed == want_bad, name + ": READOUT reports the failed codewords");
  }
  unsigned want_reads = 0;
  for (int cw = 0; cw < 4; ++cw) {
    if ((job.mask & (1u << cw)) && !(want_bad & (1u << cw))) ++want_reads;
  }
  uint64_t end = bench.cycle + 20000 + 8ull * kLlrBeats * 8;
  while (bench.countLlr(job, llr_from) < want_reads && bench.cycle < end) bench.tick();
  bench.run(4 * kLlrBeats + 10);
  count.check(bench.countLlr(job, llr_from) == want_reads, name + ": only the codewords that did not fail read out");
  checkJobLlrs(bench, count, job, name);
  count.check(bench.bad == bad0 + want_errors, name + ": BAD_SENSE counts each bad packet once (" +
                                                   std::to_string(bench.bad - bad0) + ")");
  bool ctx_ok = bench.sense_error_ctx.size() == errors0 + want_errors;
  for (size_t i = errors0; ctx_ok && i < bench.sense_error_ctx.size(); ++i) {
    ctx_ok = bench.sense_error_ctx[i] == job.ctx;
  }
  count.check(ctx_ok, name + ": one sense error per bad packet, with the job's context");
  count.check(bench.stale == stale0, name + ": no packet counted stale");
  releaseJob(bench, job);
}

void testSenseIndices(Bench& bench, TestCount& count) {
  const unsigned senses_saved = bench.senses;
  const double idle = bench.sense_idle;
  bench.sense_idle = 0.0;
  using Lists = std::array<std::vector<unsigned>, 4>;
  auto job = [](unsigned ctx, unsigned mask) {
    Job j;
    j.ctx = ctx;
    j.gen = ctx & 15;
    j.mask = mask;
    j.pt = ctx & 3;
    j.bank = (ctx >> 2) & 1;
    j.buf = 0x3000000ull + 0x10000ull * ctx;
    j.step = ctx & 63;
    return j;
  };

  // first packets other than index 0, into bins of an earlier owner
  dirtySlots(bench, count, 240);
  bench.senses = 5;
  Job a = job(242, 0xF);
  runIndexJob(bench, count, a, "other index orders",
              Lists{{{4, 3, 2, 1, 0}, {2, 0, 4, 1, 3}, {1, 2, 3, 4, 0}, {3, 4, 0, 2, 1}}}, 0, 0);

  // one slot, packets back to back, the first not index 0
  dirtySlots(bench, count, 240);
  bench.senses = 3;
  Job b = job(243, 0x1);
  runIndexJob(bench, count, b, "one slot from index 2", Lists{{{2, 0, 1}, {}, {}, {}}}, 0, 0);
  bench.senses = 1;
  Job c = job(244, 0x1);
  runIndexJob(bench, count, c, "one sense at index 0", Lists{{{0}, {}, {}, {}}}, 0, 0);

  // a repeated index, right behind the first and later
  dirtySlots(bench, count, 240);
  bench.senses = 3;
  Job d = job(245, 0x7);
  runIndexJob(bench, count, d, "repeated sense", Lists{{{0, 1, 1}, {1, 1, 2}, {0, 2, 1}, {}}}, 0x3, 2);

  // index 0 lost, another index repeated after it
  Job e = job(246, 0x3);
  runIndexJob(bench, count, e, "missing sense 0", Lists{{{1, 2, 1}, {2, 1, 0}, {}, {}}}, 0x1, 1);

  // indices at and above the sense count
  Job f = job(247, 0xF);
  runIndexJob(bench, count, f, "index above the sense count",
              Lists{{{0, 1, 3}, {7, 0, 1}, {2, 1, 0}, {0, 5, 2}}}, 0xB, 3);

  // a repeated index in a packet of the wrong length counts once
  Job h = job(248, 0x3);
  runIndexJob(bench, count, h, "repeat of the wrong length", Lists{{{0, 0, 2}, {0, 1, 2}, {}, {}}}, 0x1, 1, 0, 1);

  // an out-of-range index as the grant's first packet
  Job k = job(249, 0x1);
  runIndexJob(bench, count, k, "first packet out of range", Lists{{{6, 0, 1}, {}, {}, {}}}, 0x1, 1);

  bench.senses = senses_saved;
  bench.sense_idle = idle;
}

// RELEASE IN EVERY PHASE
void testReleasePhases(Bench& bench, TestCount& count) {
  // waiting: X and Y take every slot, Z waits and is released
  Job x;
  x.ctx = 60;
  x.gen = 1;
  x.mask = 0xF;
  x.buf = 0x1000000;
  Job y = x;
  y.ctx = 61;
  y.buf = 0x1100000;
  Job z = x;
  z.ctx = 62;
  z.mask = 0x1;
  z.buf = 0x1200000;
  size_t from = bench.events.size();
  bench.request(kAsk, x);
  bench.request(kAsk, y);
  bench.request(kAsk, z);
  const Event* gx = bench.waitEvent(kGrant, x, from, 2000);
  const Event* gy = bench.waitEvent(kGrant, y, from, 2000);
  count.check(gx != nullptr && gy != nullptr, "release: two four-slot jobs granted");
  if (gx != nullptr) bench.takeGrant(x, *gx);
  if (gy != nullptr) bench.takeGrant(y, *gy);
  bench.run(50);
  count.check(bench.countEvents(kGrant, z, from) == 0, "release: third job waits with every slot taken");
  bench.request(kRelease, z);
  bench.run(5);
  bench.request(kRelease, x);
  Job w = z;
  w.ctx = 63;
  w.buf = 0x1300000;
  bench.request(kAsk, w);
  const Event* gw = bench.waitEvent(kGrant, w, from, 2000);
  count.check(gw != nullptr, "release: new job granted the freed slots");
  count.check(bench.countEvents(kGrant, z, from) == 0, "release: job released while waiting is never granted");
  if (gw != nullptr) {
    bench.takeGrant(w, *gw);
    count.check(w.slot_gen[0] == ((x.slot_gen[0] + 1) & 15), "release: freed slot generation stepped");
  }

  // collecting: y gets half its senses, then is released
  unsigned stale0 = bench.stale;
  for (unsigned s = 0; s < 2; ++s) {
    for (int cw = 0; cw < 4; ++cw) bench.queuePacket(y, cw, s);
  }
  bench.drainSense();
  bench.request(kRelease, y);
  bench.run(4);
  for (int cw = 0; cw < 4; ++cw) bench.queuePacket(y, cw, 2);
  bench.drainSense();
  bench.run(20);
  count.check(bench.stale == stale0 + 4, "release: packets after a release in mid-collection are stale");
  count.check(bench.countEvents(kReadout, y, from) == 0, "release: no READOUT for a released job");

  // job w still completes normally next to the released slots
  bench.queueSenses(w, bench.senses);
  const Event* rw = bench.waitEvent(kReadout, w, from, 100000);
  count.check(rw != nullptr, "release: other job reads out");
  uint64_t end = bench.cycle + 20000;
  while (bench.countLlr(w) < 1 && bench.cycle < end) bench.tick();
  checkJobLlrs(bench, count, w, "release neighbour");
  releaseJob(bench, w);

  // reading out: m_llr held, release during the packet
  Job r;
  r.ctx = 64;
  r.gen = 2;
  r.mask = 0x3;
  r.buf = 0x1400000;
  double ready = bench.llr_ready;
  bench.llr_ready = 0.0;
  from = bench.events.size();
  bench.request(kAsk, r);
  const Event* gr = bench.waitEvent(kGrant, r, from, 2000);
  if (gr != nullptr) {
    bench.takeGrant(r, *gr);
    bench.queueSenses(r, bench.senses);
    bench.waitEvent(kReadout, r, from, 100000);
    bench.run(10);
    bench.llr_ready = 0.5;
    bench.run(3);
    size_t packets = bench.llr.size();
    bench.request(kRelease, r);
    // A new job takes free slots at once and writes them while the released
    // codewords are still on their way out.
    Job r2;
    r2.ctx = 66;
    r2.gen = 4;
    r2.mask = 0x3;
    r2.buf = 0x1480000;
    bench.request(kAsk, r2);
    const Event* g2 = bench.waitEvent(kGrant, r2, from, 200);
    count.check(g2 != nullptr, "release in readout: next job granted during the drain");
    if (g2 != nullptr) {
      bench.takeGrant(r2, *g2);
      bench.queueSenses(r2, bench.senses);
    }
    bench.llr_ready = 1.0;
    bench.run(4 * kLlrBeats + 100);
    bench.drainSense();
    bench.waitEvent(kReadout, r2, from, 100000);
    bench.run(4 * kLlrBeats + 100);
    for (int cw = 0; cw < 2; ++cw) {
      if (bench.findLlr(r, cw) == nullptr) continue;
      std::string why;
      bool ok = bench.checkLlr(r, cw, bench.table, &why);
      count.check(ok, "release in readout: drained codeword keeps its own LLRs" + (ok ? "" : " (" + why + ")"));
    }
    if (g2 != nullptr) {
      checkJobLlrs(bench, count, r2, "job granted during the drain");
      releaseJob(bench, r2);
    }
    count.check(bench.llr_open.beats.empty(), "release in readout: started packet ends with TLAST");
    // Lines already read when the release arrives still leave, at most one
    // packet per codeword of the job.
    size_t after_release = 0;
    for (size_t i = packets; i < bench.llr.size(); ++i) {
      if (fieldOf(bench.llr[i].user, 0, 9) == r.ctx) ++after_release;
    }
    count.check(after_release <= 2, "release in readout: no packet beyond the job's codewords");
    for (size_t i = packets; i < bench.llr.size(); ++i) {
      count.check(bench.llr[i].beats.size() == static_cast<size_t>(kLlrBeats),
                  "release in readout: drained packet has full length");
    }
  }
  bench.llr_ready = ready;

  // the drained slots come back
  Job after;
  after.ctx = 65;
  after.gen = 9;
  after.mask = 0xF;
  after.buf = 0x1500000;
  if (runJob(bench, count, after, "after drain")) checkJobLlrs(bench, count, after, "after drain");

  // held: after readout, before any REFINE
  releaseJob(bench, after);
  Job again = after;
  again.gen = 10;
  if (runJob(bench, count, again, "held then released")) checkJobLlrs(bench, count, again, "held then released");
  releaseJob(bench, again);
  bench.run(10);
}

// REPEATED ASK
// The wait list holds one entry per context, so a job that asks again while it
// waits keeps its place: it is granted once, and the job that asked after it is
// granted next.
void testRepeatedAsk(Bench& bench, TestCount& count) {
  Job x;
  x.ctx = 70;
  x.gen = 3;
  x.mask = 0xF;
  x.buf = 0x1600000;
  Job y = x;
  y.ctx = 71;
  y.buf = 0x1700000;
  Job z = x;
  z.ctx = 72;
  z.mask = 0x1;
  z.buf = 0x1800000;
  Job v = z;
  v.ctx = 73;
  v.buf = 0x1900000;
  size_t from = bench.events.size();
  bench.request(kAsk, x);
  bench.request(kAsk, y);
  const Event* gx = bench.waitEvent(kGrant, x, from, 2000);
  const Event* gy = bench.waitEvent(kGrant, y, from, 2000);
  count.check(gx != nullptr && gy != nullptr, "repeated ask: two four-slot jobs granted");
  if (gx != nullptr) bench.takeGrant(x, *gx);
  if (gy != nullptr) bench.takeGrant(y, *gy);
  bench.request(kAsk, z);
  bench.request(kAsk, v);
  bench.run(10);
  bench.request(kAsk, z);
  bench.run(50);
  count.check(bench.countEvents(kGrant, z, from) == 0 && bench.countEvents(kGrant, v, from) == 0,
              "repeated ask: both jobs wait with every slot taken");

  releaseJob(bench, x);
  const Event* gz = bench.waitEvent(kGrant, z, from, 2000);
  const Event* gv = bench.waitEvent(kGrant, v, from, 2000);
  count.check(gz != nullptr, "repeated ask: job granted after the slots are freed");
  count.check(gv != nullptr, "repeated ask: job behind it granted");
  bench.run(200);
  count.check(bench.countEvents(kGrant, z, from) == 1, "repeated ask: job granted exactly once");
  count.check(bench.countEvents(kGrant, v, from) == 1, "repeated ask: job behind it granted exactly once");
  if (gz != nullptr) bench.takeGrant(z, *gz);
  if (gv != nullptr) bench.takeGrant(v, *gv);
  releaseJob(bench, z);
  releaseJob(bench, v);
  releaseJob(bench, y);
  bench.run(10);
}

// RELEASE AGAINST A SENSE BEAT
// The release of a collecting slot is swept from before the packet's first beat to
// past its end, so that in one run the beat in the combiner's checks meets the
// release. No beat may write bins after its slot's generation stepped, which the
// soft checker asserts, and the next owner's LLRs are its own.
void testReleaseAgainstBeat(Bench& bench, TestCount& count) {
  double idle = bench.sense_idle;
  bench.sense_idle = 0.0;
  unsigned stale_runs = 0;
  unsigned taken_runs = 0;
  std::string note;
  for (int offset = -3; offset <= 6; ++offset) {
    Job j;
    j.ctx = 70;
    j.gen = static_cast<unsigned>(offset + 8) & 15;
    j.mask = 0x1;
    j.buf = 0x1800000;
    size_t from = bench.events.size();
    bench.request(kAsk, j);
    const Event* g = bench.waitEvent(kGrant, j, from, 2000);
    if (!count.check(g != nullptr, "release against a beat: GRANT")) break;
    bench.takeGrant(j, *g);
    bench.run(8);
    unsigned stale0 = bench.stale;
    size_t errors0 = bench.sense_error_ctx.size();
    if (offset < 0) {
      bench.request(kRelease, j);
      bench.run(static_cast<unsigned>(-offset));
      bench.queuePacket(j, 0, 0);
    } else {
      bench.queuePacket(j, 0, 0);
      bench.run(static_cast<unsigned>(offset));
      bench.request(kRelease, j);
    }
    bench.drainSense();
    bench.run(20);
    bool stale = bench.stale != stale0;
    stale_runs += stale;
    taken_runs += !stale;
    note += " " + std::to_string(offset) + (stale ? ":stale" : ":taken");
    count.check(bench.sense_error_ctx.size() == errors0,
                "release against a beat " + std::to_string(offset) + ": no sense error");
    count.check(bench.countEvents(kReadout, j, from) == 0,
                "release against a beat " + std::to_string(offset) + ": no READOUT");
  }
  count.check(stale_runs > 0 && taken_runs > 0, "release against a beat: sweep reached both sides (" + note + ")");
  bench.sense_idle = idle;

  Job next;
  next.ctx = 71;
  next.gen = 2;
  next.mask = 0x1;
  next.buf = 0x1900000;
  if (runJob(bench, count, next, "after the release sweep")) {
    checkJobLlrs(bench, count, next, "after the release sweep");
  }
  releaseJob(bench, next);
}

// Fills the buffers of the job's codewords with decoded data that leans on the bins.
void writeDecoded(Bench& bench, const Job& job) {
  for (int cw = 0; cw < 4; ++cw) {
    if (!(job.mask & (1u << cw))) continue;
    auto bin = soft_model::bins(job.data[cw], kCwBits);
    for (int beat = 0; beat < kLines; ++beat) {
      Words w{};
      for (int i = 0; i < 256; ++i) {
        int b = bin[256 * beat + i];
        bool one = bench.random(6) < static_cast<unsigned>(b + (bench.random(3) == 0 ? 1 : 0));
        if (one) w[i / 32] |= 1u << (i % 32);
      }
      bench.memory[job.buf + kCwBytes * cw + 32ull * beat] = w;
    }
  }
}

// Applies the refinement of the specification to the model table.
void modelRefine(Bench& bench, const Job& job, unsigned pass) {
  uint32_t n[8] = {0};
  uint32_t k[8] = {0};
  for (int cw = 0; cw < 4; ++cw) {
    if (!(job.mask & (1u << cw)) || !(pass & (1u << cw)) || (job.bad_mask & (1u << cw))) continue;
    auto bin = soft_model::bins(job.data[cw], kCwBits);
    for (int i = 0; i < kCwBits; ++i) {
      const Words& w = bench.memory[job.buf + kCwBytes * cw + 32ull * (i / 256)];
      ++n[bin[i]];
      k[bin[i]] += (w[(i % 256) / 32] >> (i % 32)) & 1u;
    }
  }
  for (int b = 0; b < 8; ++b) {
    if (n[b] == 0) continue;
    int& entry = bench.table[job.bank][job.pt][b];
    entry = soft_model::blend(entry, soft_model::estimate(n[b], k[b]));
  }
}

bool burstsCover(const Bench& bench, size_t from, const Job& job, unsigned pass, std::string* why) {
  std::map<uint64_t, int> seen;
  for (size_t i = from; i < bench.bursts.size(); ++i) {
    const Burst& b = bench.bursts[i];
    if ((b.addr & 31) != 0 || b.len == 0 || b.len > 256) {
      *why = "burst shape";
      return false;
    }
    if ((b.addr & 0xFFF) + 32ull * b.len > 0x1000) {
      *why = "burst crosses 4 KiB";
      return false;
    }
    for (unsigned j = 0; j < b.len; ++j) ++seen[b.addr + 32ull * j];
  }
  size_t want = 0;
  for (int cw = 0; cw < 4; ++cw) {
    if (!(pass & (1u << cw)) || !(job.mask & (1u << cw)) || (job.bad_mask & (1u << cw))) continue;
    for (int beat = 0; beat < kLines; ++beat) {
      ++want;
      if (seen[job.buf + kCwBytes * cw + 32ull * beat] != 1) {
        *why = "beat of codeword " + std::to_string(cw) + " read " +
               std::to_string(seen[job.buf + kCwBytes * cw + 32ull * beat]) + " times";
        return false;
      }
    }
  }
  size_t total = 0;
  for (auto& kv : seen) total += kv.second;
  if (total != want) {
    *why = "extra beats read";
    return false;
  }
  return true;
}

// Reads a fresh job out at (bank, pt) and compares with the model table.
void probeTable(Bench& bench, TestCount& count, unsigned bank, unsigned pt, unsigned ctx, const std::string& name) {
  Job p;
  p.ctx = ctx;
  p.gen = 5;
  p.mask = 0x3;
  p.pt = pt;
  p.bank = bank;
  p.buf = 0x7000000 + 0x10000 * ctx;
  if (runJob(bench, count, p, name)) checkJobLlrs(bench, count, p, name);
  releaseJob(bench, p);
}

// REFINEMENT
void testRefine(Bench& bench, TestCount& count) {
  // buffers straddle 4 KiB boundaries
  Job j;
  j.ctx = 80;
  j.gen = 4;
  j.mask = 0xB;
  j.pt = 3;
  j.bank = 1;
  j.buf = 0x3000000 + 0x1000 - 0x60;
  if (!runJob(bench, count, j, "refine")) return;
  checkJobLlrs(bench, count, j, "refine");
  writeDecoded(bench, j);
  size_t from = bench.events.size();
  size_t bursts0 = bench.bursts.size();
  unsigned pass = 0x9;
  bench.request(kRefine, j, pass);
  const Event* rel = bench.waitEvent(kReleased, j, from, 200000);
  count.check(rel != nullptr, "refine: RELEASED");
  std::string why;
  bool ok = burstsCover(bench, bursts0, j, pass, &why);
  count.check(ok, "refine: each passing codeword read once in bursts within 4 KiB" + (ok ? "" : " (" + why + ")"));
  modelRefine(bench, j, pass);
  probeTable(bench, count, j.bank, j.pt, 81, "refined table");
  probeTable(bench, count, j.bank ^ 1, j.pt, 82, "other bank untouched");

  // a failed codeword is not read back
  Job f;
  f.ctx = 83;
  f.gen = 2;
  f.mask = 0x3;
  f.pt = 1;
  f.bank = 0;
  f.buf = 0x3100000;
  size_t from_f = bench.events.size();
  bench.request(kAsk, f);
  const Event* gf = bench.waitEvent(kGrant, f, from_f, 2000);
  if (gf != nullptr) {
    bench.takeGrant(f, *gf);
    for (unsigned s = 0; s < bench.senses; ++s) {
      bench.queuePacket(f, 0, s);
      bench.queuePacket(f, 1, s, s == 0 ? 1 : 0);
    }
    f.bad_mask = 0x2;
    bench.waitEvent(kReadout, f, from_f, 100000);
    bench.run(4 * kLlrBeats + 50);
    writeDecoded(bench, f);
    size_t b0 = bench.bursts.size();
    bench.request(kRefine, f, 0x3);
    count.check(bench.waitEvent(kReleased, f, from_f, 200000) != nullptr, "refine with a failed slot: RELEASED");
    ok = burstsCover(bench, b0, f, 0x3, &why);
    count.check(ok, "refine with a failed slot: only the good codeword read" + (ok ? "" : " (" + why + ")"));
    modelRefine(bench, f, 0x3);
    probeTable(bench, count, f.bank, f.pt, 84, "refined from one codeword");
  }

  // refinement switched off
  bench.refine = 0;
  Job o;
  o.ctx = 85;
  o.gen = 1;
  o.mask = 0x1;
  o.pt = 0;
  o.bank = 0;
  o.buf = 0x3200000;
  if (runJob(bench, count, o, "refine off")) {
    writeDecoded(bench, o);
    size_t b0 = bench.bursts.size();
    size_t e0 = bench.events.size();
    bench.request(kRefine, o, 0x1);
    count.check(bench.waitEvent(kReleased, o, e0, 2000) != nullptr, "refine off: RELEASED at once");
    count.check(bench.bursts.size() == b0, "refine off: no read-back");
  }
  bench.refine = 1;
  probeTable(bench, count, 0, 0, 86, "refine off leaves the table");
}

void testRefineTimeoutAndError(Bench& bench, TestCount& count) {
  // timeout: read data held back well past the refinement timeout
  Job t;
  t.ctx = 90;
  t.gen = 6;
  t.mask = 0x3;
  t.pt = 2;
  t.bank = 0;
  t.buf = 0x4000000;
  unsigned timeout_saved = bench.refine_timeout;
  bench.refine_timeout = 40;
  if (runJob(bench, count, t, "refine timeout")) {
    writeDecoded(bench, t);
    size_t from = bench.events.size();
    unsigned timeouts0 = bench.timeouts;
    bench.r_hold_until = bench.cycle + 200ull * bench.usec_div + 1000;
    uint32_t start = bench.usec;
    bench.request(kRefine, t, 0x3);
    const Event* rel = bench.waitEvent(kReleased, t, from, 100ull * bench.usec_div + 4000);
    count.check(rel != nullptr, "refine timeout: RELEASED");
    if (rel != nullptr) {
      uint32_t elapsed = (bench.usec_at[rel->cycle] - start) & 0xFFFFF;
      count.check(elapsed >= bench.refine_timeout && elapsed <= bench.refine_timeout + 3,
                  "refine timeout: RELEASED after the timeout (" + std::to_string(elapsed) + " us)");
    }
    bench.run(4);
    count.check(bench.timeouts == timeouts0 + 1, "refine timeout: counted once");
    // the slots are free at once, while the late data still drains
    probeTable(bench, count, t.bank, t.pt, 91, "timeout leaves the table");
    bench.run(200ull * bench.usec_div + 2000);
    count.check(bench.r_pending.empty(), "refine timeout: late read data drained");
    count.check(bench.countEvents(kReleased, t, from) == 1, "refine timeout: one RELEASED");
  }
  bench.r_hold_until = 0;
  bench.refine_timeout = timeout_saved;

  // AXI error response: no table write
  Job e;
  e.ctx = 92;
  e.gen = 3;
  e.mask = 0x1;
  e.pt = 2;
  e.bank = 0;
  e.buf = 0x4100000;
  if (runJob(bench, count, e, "axi error")) {
    writeDecoded(bench, e);
    size_t from = bench.events.size();
    bench.r_error_next = true;
    bench.request(kRefine, e, 0x1);
    count.check(bench.waitEvent(kReleased, e, from, 100000) != nullptr, "axi error: RELEASED");
    bench.run(100);
    count.check(bench.r_pending.empty(), "axi error: bursts drained");
    probeTable(bench, count, e.bank, e.pt, 93, "axi error leaves the table");
  }

  // release while refining, with the data held back
  Job r;
  r.ctx = 94;
  r.gen = 8;
  r.mask = 0x1;
  r.pt = 2;
  r.bank = 0;
  r.buf = 0x4200000;
  if (runJob(bench, count, r, "release in refinement")) {
    writeDecoded(bench, r);
    size_t from = bench.events.size();
    bench.r_hold_until = bench.cycle + 500;
    bench.request(kRefine, r, 0x1);
    bench.run(50);
    bench.request(kRelease, r);
    bench.run(1000);
    count.check(bench.countEvents(kReleased, r, from) == 0, "release in refinement: no RELEASED");
    count.check(bench.r_pending.empty(), "release in refinement: bursts drained");
    probeTable(bench, count, r.bank, r.pt, 95, "release in refinement leaves the table");
  }
  bench.r_hold_until = 0;

  // release while waiting for the engine: a second job queues behind a held one
  Job a;
  a.ctx = 96;
  a.gen = 1;
  a.mask = 0x1;
  a.pt = 1;
  a.bank = 1;
  a.buf = 0x4300000;
  Job b = a;
  b.ctx = 97;
  b.buf = 0x4400000;
  if (runJob(bench, count, a, "refine queue a") && runJob(bench, count, b, "refine queue b")) {
    writeDecoded(bench, a);
    writeDecoded(bench, b);
    size_t from = bench.events.size();
    bench.r_hold_until = bench.cycle + 300;
    bench.request(kRefine, a, 0x1);
    bench.request(kRefine, b, 0x1);
    bench.run(20);
    bench.request(kRelease, b);
    count.check(bench.waitEvent(kReleased, a, from, 100000) != nullptr, "refine queue: first job RELEASED");
    bench.run(200);
    count.check(bench.countEvents(kReleased, b, from) == 0, "refine queue: released waiting job gets no RELEASED");
    modelRefine(bench, a, 0x1);
    probeTable(bench, count, a.bank, a.pt, 98, "refine queue table");
  }
  bench.r_hold_until = 0;
}

// Sets the eight bins of one table to fresh random values, in the unit and the model.
void reloadTable(Bench& bench, unsigned bank, unsigned pt) {
  for (unsigned bin = 0; bin < 8; ++bin) bench.writeTable(bank, pt, bin, static_cast<int>(bench.random(16)) - 8);
  while (!bench.table_writes.empty()) bench.tick();
}

unsigned passBeats(const Job& job, unsigned pass) {
  unsigned n = 0;
  for (int cw = 0; cw < 4; ++cw) {
    if ((job.mask & pass & (1u << cw)) && !(job.bad_mask & (1u << cw))) n += kLines;
  }
  return n;
}

size_t beatsFrom(const Bench& bench, uint64_t from_cycle) {
  size_t n = 0;
  for (uint64_t c : bench.r_cycles) {
    if (c >= from_cycle) ++n;
  }
  return n;
}

// READ-BACK AT FULL RATE
// The memory returns one beat a cycle after a fixed latency, so every gap
// between beats is one the engine made.
void testRefineFullRate(Bench& bench, TestCount& count) {
  const unsigned latency = 20;
  bench.r_latency = latency;
  bench.r_valid = 1.0;
  bench.ar_ready = 1.0;
  bench.event_ready = 1.0;
  for (int round = 0; round < 2; ++round) {
    Job j;
    j.ctx = 110 + round;
    j.gen = 2;
    j.mask = 0xF;
    j.pt = 1;
    j.bank = round;
    // round 0 straddles 4 KiB boundaries, round 1 starts on one
    j.buf = round == 0 ? 0x5400000 + 0x1000 - 0x40 : 0x5600000;
    std::string name = "full rate " + std::to_string(round);
    if (!runJob(bench, count, j, name)) continue;
    writeDecoded(bench, j);
    size_t from = bench.events.size();
    size_t bursts0 = bench.bursts.size();
    size_t beats0 = bench.r_cycles.size();
    uint64_t stalls0 = bench.r_stalls;
    uint64_t start = bench.cycle;
    bench.request(kRefine, j, 0xF);
    const Event* rel = bench.waitEvent(kReleased, j, from, 100000);
    if (!count.check(rel != nullptr, name + ": RELEASED")) continue;
    const unsigned beats = passBeats(j, 0xF);
    size_t got = bench.r_cycles.size() - beats0;
    count.check(got == beats, name + ": every beat read (" + std::to_string(got) + ")");
    if (got == beats && beats > 0) {
      uint64_t first = bench.r_cycles[beats0];
      uint64_t last = bench.r_cycles.back();
      count.check(last - first + 1 == beats,
                  name + ": one beat a cycle, " + std::to_string(beats) + " beats in " +
                      std::to_string(last - first + 1) + " cycles");
    }
    count.check(bench.r_stalls == stalls0, name + ": read data never waits for rready");
    uint64_t took = rel->cycle - start;
    std::printf("soft: full-rate refinement of %u beats, REFINE to RELEASED in %llu cycles (memory latency %u)\n",
                beats, static_cast<unsigned long long>(took), latency);
    count.check(took <= beats + latency + 40, name + ": REFINE to RELEASED within the beats, the latency and 40 cycles");
    std::string why;
    bool ok = burstsCover(bench, bursts0, j, 0xF, &why);
    count.check(ok, name + ": bursts within 4 KiB cover each codeword once" + (ok ? "" : " (" + why + ")"));
    modelRefine(bench, j, 0xF);
    probeTable(bench, count, j.bank, j.pt, 112 + round, name + " table");
  }
  bench.r_latency = 0;
}

// READ-BACK WITH RANDOM GAPS ON R AND RANDOM AR READY
void testRefineGaps(Bench& bench, TestCount& count) {
  for (int round = 0; round < 3; ++round) {
    bench.r_latency = bench.random(12);
    bench.r_valid = 0.3 + 0.2 * round;
    bench.ar_ready = 0.5;
    Job j;
    j.ctx = 120 + round;
    j.gen = 3 + round;
    j.mask = 1 + bench.random(15);
    j.pt = bench.random(4);
    j.bank = bench.random(2);
    j.buf = 0x5800000 + 0x100000ull * round + 32ull * bench.random(256);
    std::string name = "gaps on R " + std::to_string(round);
    if (!runJob(bench, count, j, name)) continue;
    writeDecoded(bench, j);
    unsigned pass = j.mask & (1u + bench.random(15));
    if (pass == 0) pass = j.mask;
    size_t from = bench.events.size();
    size_t bursts0 = bench.bursts.size();
    uint64_t stalls0 = bench.r_stalls;
    bench.request(kRefine, j, pass);
    count.check(bench.waitEvent(kReleased, j, from, 400000) != nullptr, name + ": RELEASED");
    count.check(bench.r_stalls == stalls0, name + ": read data never waits for rready");
    std::string why;
    bool ok = burstsCover(bench, bursts0, j, pass, &why);
    count.check(ok, name + ": bursts cover each passing codeword once" + (ok ? "" : " (" + why + ")"));
    bench.r_valid = 1.0;
    bench.ar_ready = 1.0;
    modelRefine(bench, j, pass);
    probeTable(bench, count, j.bank, j.pt, 123 + round, name + " table");
  }
  bench.r_latency = 0;
  bench.r_valid = 1.0;
  bench.ar_ready = 1.0;
}

// JOBS WAITING FOR THE ENGINE ARE SERVED IN REFINE ORDER
// Job 0 holds slot 0, job 1 slots 1 and 2, job 2 slot 3 and job 3 slot 4. The
// engine is held on job 2 while jobs 3, 1 and 0 send their REFINE, so the lowest
// slot first would give 0, 1, 3. All four blend into the same table, so the
// table also shows the order.
void testRefineOrder(Bench& bench, TestCount& count) {
  std::array<Job, 4> jobs;
  const unsigned masks[4] = {0x1, 0x3, 0x1, 0x1};
  for (int i = 0; i < 4; ++i) {
    jobs[i].ctx = 130 + i;
    jobs[i].gen = 6;
    jobs[i].mask = masks[i];
    jobs[i].pt = 2;
    jobs[i].bank = 1;
    jobs[i].buf = 0x5C00000 + 0x40000ull * i;
    if (!runJob(bench, count, jobs[i], "refine order job " + std::to_string(i), 0xFF)) return;
    writeDecoded(bench, jobs[i]);
  }
  count.check(jobs[0].slot[0] == 0 && jobs[1].slot[0] == 1 && jobs[1].slot[1] == 2 && jobs[2].slot[0] == 3 &&
                  jobs[3].slot[0] == 4,
              "refine order: slots 0, 1 and 2, 3, 4");
  size_t from = bench.events.size();
  bench.r_latency = 4;
  bench.r_hold_until = bench.cycle + 300;
  const int order[4] = {2, 3, 1, 0};
  for (int i : order) bench.request(kRefine, jobs[i], jobs[i].mask);
  for (int i : order) {
    count.check(bench.waitEvent(kReleased, jobs[i], from, 200000) != nullptr,
                "refine order: job " + std::to_string(i) + " RELEASED");
  }
  std::vector<unsigned> seen;
  for (size_t e = from; e < bench.events.size(); ++e) {
    if (bench.events[e].kind == kReleased) seen.push_back(bench.events[e].ctx);
  }
  bool in_order = seen.size() == 4;
  for (int i = 0; in_order && i < 4; ++i) in_order = seen[i] == jobs[order[i]].ctx;
  std::string got;
  for (unsigned c : seen) got += " " + std::to_string(c);
  count.check(in_order, "refine order: RELEASED in REFINE order (contexts" + got + ")");
  // The bursts of each job follow each other in the same order.
  std::vector<int> burst_job;
  for (const Burst& b : bench.bursts) {
    for (int i = 0; i < 4; ++i) {
      if (b.addr >= jobs[i].buf && b.addr < jobs[i].buf + 4 * kCwBytes) {
        if (burst_job.empty() || burst_job.back() != i) burst_job.push_back(i);
      }
    }
  }
  bool bursts_ordered = burst_job.size() == 4;
  for (int i = 0; bursts_ordered && i < 4; ++i) bursts_ordered = burst_job[i] == order[i];
  count.check(bursts_ordered, "refine order: bursts of the jobs in REFINE order");
  for (int i : order) modelRefine(bench, jobs[i], jobs[i].mask);
  bench.r_hold_until = 0;
  bench.r_latency = 0;
  probeTable(bench, count, 1, 2, 134, "refine order table");
}

// TIMEOUT WHILE BEATS STREAM AT FULL RATE
// The microsecond tick runs every cycle here, and the timeout is moved until
// it lands between the first and the last beat of the job.
unsigned testRefineTimeoutStream(Bench& bench, TestCount& count) {
  const unsigned div_saved = bench.usec_div;
  const unsigned timeout_saved = bench.refine_timeout;
  const unsigned latency = 6;
  bench.r_latency = latency;
  bench.r_valid = 1.0;
  bench.ar_ready = 1.0;
  bench.usec_div = 1;
  unsigned timeouts_seen = 0;
  bool hit = false;
  int timeout = static_cast<int>(latency) + 6 + 2 * kLines;
  for (int attempt = 0; attempt < 12 && !hit; ++attempt) {
    Job j;
    j.ctx = 140 + attempt;
    j.gen = 1;
    j.mask = 0xF;
    j.pt = 3;
    j.bank = 0;
    j.buf = 0x6000000 + 0x100000ull * attempt;
    std::string name = "timeout in stream";
    if (!runJob(bench, count, j, name)) break;
    writeDecoded(bench, j);
    reloadTable(bench, j.bank, j.pt);
    bench.refine_timeout = static_cast<unsigned>(std::max(timeout, 0));
    size_t from = bench.events.size();
    size_t beats0 = bench.r_cycles.size();
    size_t bursts0 = bench.bursts.size();
    uint64_t stalls0 = bench.r_stalls;
    unsigned timeouts0 = bench.timeouts;
    bench.request(kRefine, j, 0xF);
    const Event* rel = bench.waitEvent(kReleased, j, from, 100000);
    bench.run(4 * kLines + latency + 40);
    if (!count.check(rel != nullptr, name + ": RELEASED")) break;
    bool timed_out = bench.timeouts != timeouts0;
    if (!timed_out) {
      // finished before the timeout, so the table was written: try earlier
      timeout -= std::max(1, static_cast<int>(kLines));
      continue;
    }
    ++timeouts_seen;
    uint64_t at = bench.timeout_cycle;
    size_t before = 0;
    size_t after = 0;
    for (size_t i = beats0; i < bench.r_cycles.size(); ++i) {
      if (bench.r_cycles[i] <= at) {
        ++before;
      } else {
        ++after;
      }
    }
    if (before == 0) {
      timeout += std::max(1, static_cast<int>(kLines));
      continue;
    }
    if (after == 0) {
      timeout -= 1;
      continue;
    }
    hit = true;
    count.check(bench.countEvents(kReleased, j, from) == 1, name + ": one RELEASED");
    count.check(before + after == passBeats(j, 0xF), name + ": every issued beat drained");
    count.check(bench.r_pending.empty(), name + ": no burst left in flight");
    count.check(bench.r_stalls == stalls0, name + ": beats after the timeout taken at full rate");
    size_t late_bursts = 0;
    for (size_t b = bursts0; b < bench.ar_cycles.size(); ++b) {
      if (bench.ar_cycles[b] > at + 1) ++late_bursts;
    }
    count.check(late_bursts == 0, name + ": no burst starts after the timeout");
    std::printf("soft: timeout in stream after %zu of %zu beats\n", before, before + after);
    bench.usec_div = div_saved;
    probeTable(bench, count, j.bank, j.pt, 152, name + ": table not written");
  }
  count.check(hit, "timeout in stream: a timeout landed between the first and the last beat");
  bench.usec_div = div_saved;
  bench.refine_timeout = timeout_saved;
  bench.r_latency = 0;
  reloadTable(bench, 0, 3);
  return timeouts_seen;
}

// ERROR RESPONSE IN MID-BURST
void testRefineErrorMidBurst(Bench& bench, TestCount& count) {
  bench.r_latency = 10;
  Job j;
  j.ctx = 160;
  j.gen = 4;
  j.mask = 0xF;
  j.pt = 0;
  j.bank = 1;
  j.buf = 0x7000000;
  std::string name = "error in mid-burst";
  if (runJob(bench, count, j, name)) {
    writeDecoded(bench, j);
    size_t from = bench.events.size();
    size_t beats0 = bench.r_cycles.size();
    size_t bursts0 = bench.bursts.size();
    uint64_t stalls0 = bench.r_stalls;
    // the third beat of the second codeword's first burst
    const unsigned offset = kLines + std::min(2, kLines - 1);
    bench.r_error_beat = static_cast<int64_t>(bench.r_beats) + offset;
    bench.request(kRefine, j, 0xF);
    const Event* rel = bench.waitEvent(kReleased, j, from, 100000);
    count.check(rel != nullptr, name + ": RELEASED");
    bench.run(4 * kLines + 40);
    bench.r_error_beat = -1;
    count.check(bench.countEvents(kReleased, j, from) == 1, name + ": one RELEASED");
    count.check(bench.r_pending.empty(), name + ": bursts in flight drained");
    count.check(bench.r_stalls == stalls0, name + ": drain at full rate");
    if (bench.r_cycles.size() > beats0 + offset) {
      uint64_t err_cycle = bench.r_cycles[beats0 + offset];
      size_t late = 0;
      for (size_t b = bursts0; b < bench.ar_cycles.size(); ++b) {
        if (bench.ar_cycles[b] > err_cycle + 1) ++late;
      }
      count.check(late == 0, name + ": no burst starts after the error");
      if (rel != nullptr) count.check(rel->cycle > bench.r_cycles.back(), name + ": RELEASED after the drain");
    } else {
      count.check(false, name + ": the error beat was read");
    }
    probeTable(bench, count, j.bank, j.pt, 161, name + ": table not written");
  }
  bench.r_latency = 0;
}

// AN ERROR RESPONSE WHILE BURSTS ARE STILL BEING ISSUED
// The address channel is slow, so the error beat often lands in the cycle in
// which a burst is accepted. No burst may be offered after the error is seen.
void testRefineErrorDuringIssue(Bench& bench, TestCount& count) {
  unsigned attempts_with_late_offer = 0;
  unsigned attempts_with_late_accept = 0;
  unsigned attempts_run = 0;
  for (int attempt = 0; attempt < 24; ++attempt) {
    Job j;
    j.ctx = 170 + attempt;
    j.gen = 2;
    j.mask = 0xF;
    j.pt = attempt & 3;
    j.bank = attempt & 1;
    j.buf = 0x7400000 + 0x100000ull * attempt;
    std::string name = "error during issue " + std::to_string(attempt);
    if (!runJob(bench, count, j, name)) break;
    writeDecoded(bench, j);
    bench.ar_ready = 0.35;
    bench.r_latency = 0;
    size_t from = bench.events.size();
    size_t beats0 = bench.r_cycles.size();
    size_t offers0 = bench.ar_offer_cycles.size();
    size_t accepts0 = bench.ar_cycles.size();
    const unsigned offset = static_cast<unsigned>(attempt % 3);
    bench.r_error_beat = static_cast<int64_t>(bench.r_beats) + offset;
    bench.request(kRefine, j, 0xF);
    const Event* rel = bench.waitEvent(kReleased, j, from, 100000);
    bench.run(4 * kLines + 40);
    bench.r_error_beat = -1;
    bench.ar_ready = 1.0;
    count.check(rel != nullptr, name + ": RELEASED");
    count.check(bench.r_pending.empty(), name + ": bursts drained");
    if (bench.r_cycles.size() <= beats0 + offset) {
      count.check(false, name + ": the error beat was read");
      continue;
    }
    ++attempts_run;
    uint64_t err = bench.r_cycles[beats0 + offset];
    unsigned late_offers = 0;
    unsigned late_beats = 0;
    for (size_t i = offers0; i < bench.ar_offer_cycles.size(); ++i) {
      if (bench.ar_offer_cycles[i] > err) {
        ++late_offers;
        if (i < bench.bursts.size()) late_beats += bench.bursts[i].len;
      }
    }
    if (late_offers) std::printf("soft: attempt %d reads %u beats in bursts offered after the error\n", attempt, late_beats);
    unsigned late_accepts = 0;
    for (size_t i = accepts0; i < bench.ar_cycles.size(); ++i) {
      if (bench.ar_cycles[i] > err + 1) ++late_accepts;
    }
    if (late_offers) ++attempts_with_late_offer;
    if (late_accepts) ++attempts_with_late_accept;
    if (late_offers || late_accepts) {
      std::printf("soft: attempt %d error beat at cycle %llu, %u burst(s) first offered after it, %u accepted after cycle %llu\n",
                  attempt, static_cast<unsigned long long>(err), late_offers, late_accepts,
                  static_cast<unsigned long long>(err + 1));
    }
    probeTable(bench, count, j.bank, j.pt, 200 + attempt, name + ": table not written");
  }
  std::printf("soft: %u attempts, %u with a burst first offered after the error beat, %u with an AR accepted later than one cycle after it\n",
              attempts_run, attempts_with_late_offer, attempts_with_late_accept);
  count.check(attempts_with_late_offer == 0, "error during issue: no burst first offered after the error beat");
  // A burst offered before the error must stay offered until it is accepted,
  // so a late accept alone is no fault and is only printed.
}

// AXI ERROR COUNT
// Each failing burst of the read-back pulses cnt_axi_error once, however many
// of its beats fail, and bursts drained after the error count as well.
void testRefineErrorCount(Bench& bench, TestCount& count) {
  struct Case {
    std::string name;
    unsigned ctx;
    uint64_t buf;
    unsigned resp;
    unsigned want;
    std::function<bool(unsigned, unsigned, unsigned, unsigned)> error;
  };
  const Case cases[] = {
      {"SLVERR on the first burst", 252, 0x9000000, 2, 1,
       [](unsigned first, unsigned burst, unsigned, unsigned) { return burst == first; }},
      {"DECERR across two bursts", 254, 0x9100000, 3, 2,
       [](unsigned first, unsigned burst, unsigned beat, unsigned len) {
         return (burst == first && beat + 2 >= len) || (burst == first + 1 && beat == 0);
       }},
  };
  bench.r_latency = 10;
  for (const Case& c : cases) {
    Job j;
    j.ctx = c.ctx;
    j.gen = 7;
    j.mask = 0xF;
    j.pt = 1;
    j.bank = 0;
    j.buf = c.buf;
    const std::string name = "error count, " + c.name;
    if (!runJob(bench, count, j, name)) continue;
    writeDecoded(bench, j);
    const size_t from = bench.events.size();
    const unsigned failing0 = bench.failing_bursts;
    const unsigned pulses0 = bench.axi_errors;
    const unsigned first = bench.r_bursts_done + static_cast<unsigned>(bench.r_pending.size());
    bench.r_error_resp = c.resp;
    bench.r_error_at = [&c, first](unsigned burst, unsigned beat, unsigned len) {
      return c.error(first, burst, beat, len);
    };
    bench.request(kRefine, j, 0xF);
    count.check(bench.waitEvent(kReleased, j, from, 100000) != nullptr, name + ": RELEASED");
    bench.run(4 * kLines + 40);
    bench.r_error_at = nullptr;
    bench.r_error_resp = 2;
    count.check(bench.r_pending.empty(), name + ": bursts drained");
    const unsigned failing = bench.failing_bursts - failing0;
    const unsigned pulses = bench.axi_errors - pulses0;
    count.check(failing == c.want, name + ": " + std::to_string(failing) + " failing bursts driven, " +
                                       std::to_string(c.want) + " meant");
    count.check(pulses == failing, name + ": " + std::to_string(pulses) + " AXI error pulses for " +
                                       std::to_string(failing) + " failing bursts");
    probeTable(bench, count, j.bank, j.pt, c.ctx + 1, name + ": table not written");
  }
  bench.r_latency = 0;
}

// Runs a one-codeword job to its LLR packets and fills its buffer.
bool readyOneCodeword(Bench& bench, TestCount& count, Job& job, const std::string& name) {
  if (!runJob(bench, count, job, name)) return false;
  writeDecoded(bench, job);
  return true;
}

std::vector<unsigned> releasedOrder(const Bench& bench, size_t from) {
  std::vector<unsigned> seen;
  for (size_t e = from; e < bench.events.size(); ++e) {
    if (bench.events[e].kind == kReleased) seen.push_back(bench.events[e].ctx);
  }
  return seen;
}

std::string listOf(const std::vector<unsigned>& v) {
  std::string s;
  for (unsigned c : v) s += " " + std::to_string(c);
  return s;
}

// REFINE ORDER ACROSS A RELEASE OF A WAITING JOB
// H holds the engine. J3 (slot 1) and then J1 (slot 2) wait. J3 is released,
// and J4 takes slot 1 and sends its REFINE after J1. Expected: H, J1, J4.
void testRefineOrderRelease(Bench& bench, TestCount& count) {
  Job h, j3, j1, j4;
  Job* all[4] = {&h, &j3, &j1, &j4};
  for (int i = 0; i < 4; ++i) {
    all[i]->ctx = 220 + i;
    all[i]->gen = 9;
    all[i]->mask = 0x1;
    all[i]->pt = 1;
    all[i]->bank = 0;
    all[i]->buf = 0x7C00000 + 0x40000ull * i;
  }
  if (!readyOneCodeword(bench, count, h, "order across a release H")) return;
  if (!readyOneCodeword(bench, count, j3, "order across a release J3")) return;
  if (!readyOneCodeword(bench, count, j1, "order across a release J1")) return;
  count.check(h.slot[0] == 0 && j3.slot[0] == 1 && j1.slot[0] == 2, "order across a release: slots 0, 1, 2");
  size_t from = bench.events.size();
  bench.r_latency = 2;
  bench.r_hold_until = bench.cycle + 30000;
  bench.request(kRefine, h, 0x1);
  bench.run(20);
  bench.request(kRefine, j3, 0x1);
  bench.run(5);
  bench.request(kRefine, j1, 0x1);
  bench.run(5);
  bench.request(kRelease, j3);
  bench.run(10);
  if (!readyOneCodeword(bench, count, j4, "order across a release J4")) return;
  count.check(j4.slot[0] == 1, "order across a release: J4 takes the released slot 1");
  bench.request(kRefine, j4, 0x1);
  bench.run(20);
  bench.r_hold_until = 0;
  for (Job* j : {&h, &j1, &j4}) {
    count.check(bench.waitEvent(kReleased, *j, from, 200000) != nullptr,
                "order across a release: ctx " + std::to_string(j->ctx) + " RELEASED");
  }
  bench.run(50);
  std::vector<unsigned> seen = releasedOrder(bench, from);
  std::vector<unsigned> want = {h.ctx, j1.ctx, j4.ctx};
  count.check(seen == want, "order across a release: RELEASED in REFINE order (got" + listOf(seen) + ", want" + listOf(want) + ")");
  for (Job* j : {&h, &j1, &j4}) modelRefine(bench, *j, 0x1);
  bench.r_latency = 0;
  probeTable(bench, count, 0, 1, 230, "order across a release table");
}

// REFINE ORDER ACROSS A TIMEOUT OF A WAITING JOB
// H holds the engine and J3 (slot 1) waits; both time out. J1 (slot 2) sent its
// REFINE before the timeout, J4 takes slot 0 and sends its REFINE after it.
// Expected after the two timeouts: J1, then J4.
unsigned testRefineOrderTimeout(Bench& bench, TestCount& count) {
  const unsigned timeouts_start = bench.timeouts;
  Job h, j3, j1, j4;
  Job* all[4] = {&h, &j3, &j1, &j4};
  for (int i = 0; i < 4; ++i) {
    all[i]->ctx = 240 + i;
    all[i]->gen = 10;
    all[i]->mask = 0x1;
    all[i]->pt = 2;
    all[i]->bank = 1;
    all[i]->buf = 0x7E00000 + 0x40000ull * i;
  }
  if (!readyOneCodeword(bench, count, h, "order across a timeout H")) return bench.timeouts - timeouts_start;
  if (!readyOneCodeword(bench, count, j3, "order across a timeout J3")) return bench.timeouts - timeouts_start;
  if (!readyOneCodeword(bench, count, j1, "order across a timeout J1")) return bench.timeouts - timeouts_start;
  count.check(h.slot[0] == 0 && j3.slot[0] == 1 && j1.slot[0] == 2, "order across a timeout: slots 0, 1, 2");
  size_t from = bench.events.size();
  unsigned timeouts0 = bench.timeouts;
  unsigned saved = bench.refine_timeout;
  bench.refine_timeout = 60;
  bench.r_latency = 2;
  bench.r_hold_until = bench.cycle + 40000;
  bench.request(kRefine, h, 0x1);
  bench.run(20);
  bench.request(kRefine, j3, 0x1);
  bench.run(30 * bench.usec_div);
  bench.request(kRefine, j1, 0x1);
  uint64_t end = bench.cycle + 20000;
  while (bench.timeouts < timeouts0 + 2 && bench.cycle < end) bench.tick();
  bench.refine_timeout = 4000;
  count.check(bench.timeouts == timeouts0 + 2, "order across a timeout: H and J3 timed out");
  if (!readyOneCodeword(bench, count, j4, "order across a timeout J4")) return bench.timeouts - timeouts_start;
  count.check(j4.slot[0] == 0, "order across a timeout: J4 takes slot 0");
  bench.request(kRefine, j4, 0x1);
  bench.run(20);
  bench.r_hold_until = 0;
  for (Job* j : {&j1, &j4}) {
    count.check(bench.waitEvent(kReleased, *j, from, 200000) != nullptr,
                "order across a timeout: ctx " + std::to_string(j->ctx) + " RELEASED");
  }
  bench.run(50);
  std::vector<unsigned> seen = releasedOrder(bench, from);
  std::vector<unsigned> tail;
  for (unsigned c : seen) {
    if (c == j1.ctx || c == j4.ctx) tail.push_back(c);
  }
  std::vector<unsigned> want = {j1.ctx, j4.ctx};
  count.check(tail == want, "order across a timeout: J1 before J4 (all RELEASED" + listOf(seen) + ")");
  for (Job* j : {&j1, &j4}) modelRefine(bench, *j, 0x1);
  bench.refine_timeout = saved;
  bench.r_latency = 0;
  probeTable(bench, count, 1, 2, 250, "order across a timeout table");
  return bench.timeouts - timeouts_start;
}

// STOP IN THE FIRST CYCLES OF THE ESTIMATE STAGE
// The engine registers the last read-back beat, taken in cycle T, for two
// cycles and counts it in three more, so the estimate stage starts at T + 6.
// Bin b leaves the four-stage estimate pipeline at T + 10 + b, and the table
// write starts with the first bin that holds cells. A release driven in cycle
// Q frees the job's slots from Q + 2, and so does a timeout at a microsecond
// tick in cycle Q.
constexpr uint64_t kBinOut = 10;
constexpr uint64_t kStopDelay = 2;

enum class Stop { kNone, kRelease, kTimeout };

int firstCountedBin(const Job& job, unsigned pass) {
  int first = 8;
  for (int cw = 0; cw < 4; ++cw) {
    if (!(job.mask & pass & (1u << cw)) || (job.bad_mask & (1u << cw))) continue;
    for (int b : soft_model::bins(job.data[cw], kCwBits)) first = std::min(first, b);
  }
  return first;
}

// Refines a one-codeword job whose slots are freed `offset` cycles after the
// last read-back beat. The model writes the table only if the job still holds
// its slots when the write starts. Returns that start as an offset from the
// last beat, or -1 when the job did not reach its refinement.
int refineStopped(Bench& bench, TestCount& count, Stop stop, uint64_t offset, unsigned ctx,
                  const std::string& name, bool* wrote) {
  Job j;
  j.ctx = ctx;
  j.gen = ctx & 15;
  j.mask = 0x1;
  j.pt = 3;
  j.bank = ctx & 1;
  j.buf = 0x9000000 + 0x10000ull * (ctx & 0xFF);
  if (!runJob(bench, count, j, name)) return -1;
  writeDecoded(bench, j);

  // Table entries before and after a write. A write must change an entry that
  // the probe reads, so that a write where none belongs shows.
  const int probe_bins = static_cast<int>(std::clamp(bench.senses, 1u, 5u)) + 1;
  std::array<int, 8> before{};
  std::array<int, 8> after{};
  bool visible = false;
  for (int attempt = 0; attempt < 8 && !visible; ++attempt) {
    reloadTable(bench, j.bank, j.pt);
    for (int b = 0; b < 8; ++b) before[b] = bench.table[j.bank][j.pt][b];
    modelRefine(bench, j, 0x1);
    for (int b = 0; b < 8; ++b) {
      after[b] = bench.table[j.bank][j.pt][b];
      bench.table[j.bank][j.pt][b] = before[b];
      if (b < probe_bins && after[b] != before[b]) visible = true;
    }
  }
  count.check(visible, name + ": a table write would change an entry that the probe reads");

  const int first_write = static_cast<int>(kBinOut) + firstCountedBin(j, 0x1);
  const unsigned beats = passBeats(j, 0x1);
  const size_t from = bench.events.size();
  const unsigned timeouts0 = bench.timeouts;
  const uint64_t hold = bench.cycle + 40;
  const uint64_t last_beat = hold + beats - 1;
  const uint64_t freed = last_beat + offset;
  const unsigned timeout_saved = bench.refine_timeout;
  bench.r_hold_until = hold;
  if (stop == Stop::kTimeout) {
    // No tick between the REFINE and the chosen one, which expires the job.
    bench.refine_timeout = 0;
    bench.manual_ticks = true;
    bench.manual_tick_at = freed - kStopDelay;
  }
  bench.request(kRefine, j, 0x1);
  if (stop == Stop::kRelease) {
    while (bench.cycle < freed - kStopDelay) bench.tick();
    bench.request(kRelease, j);
  }
  while (bench.cycle < last_beat + kBinOut + 40) bench.tick();
  bench.manual_ticks = false;
  bench.refine_timeout = timeout_saved;
  bench.r_hold_until = 0;

  count.check(!bench.r_cycles.empty() && bench.r_cycles.back() == last_beat && beatsFrom(bench, hold) == beats,
              name + ": last read-back beat in the planned cycle");
  const size_t released = bench.countEvents(kReleased, j, from);
  if (stop == Stop::kTimeout) {
    count.check(bench.timeouts == timeouts0 + 1 && bench.timeout_cycle == freed,
                name + ": timeout counted once, in the cycle that frees the slots");
    count.check(released == 1, name + ": one RELEASED");
  } else if (stop == Stop::kRelease) {
    count.check(bench.timeouts == timeouts0 && released == 0, name + ": no timeout and no RELEASED");
  } else {
    count.check(bench.timeouts == timeouts0 && released == 1, name + ": RELEASED without a timeout");
  }

  const bool holds_slots = stop == Stop::kNone || freed > last_beat + static_cast<uint64_t>(first_write);
  if (holds_slots) {
    for (int b = 0; b < 8; ++b) bench.table[j.bank][j.pt][b] = after[b];
  }
  *wrote = holds_slots;
  probeTable(bench, count, j.bank, j.pt, ctx + 40, name + (holds_slots ? ": table written" : ": table kept"));
  return first_write;
}

// Sweeps a release and then a timeout over every cycle from the last
// read-back beat to two cycles past the first table write, and ends with a
// refinement that is not stopped.
unsigned testEstimateStop(Bench& bench, TestCount& count) {
  const unsigned timeouts_start = bench.timeouts;
  bench.r_latency = 0;
  bench.r_valid = 1.0;
  bench.ar_ready = 1.0;
  bench.event_ready = 1.0;
  unsigned ctx = 160;
  for (Stop stop : {Stop::kRelease, Stop::kTimeout}) {
    const std::string kind = stop == Stop::kRelease ? "release in the estimate stage" : "timeout in the estimate stage";
    unsigned kept = 0;
    unsigned written = 0;
    int last_offset = -1;
    for (uint64_t offset = 0;; ++offset) {
      bool wrote = false;
      std::string name = kind + ", T + " + std::to_string(offset);
      int first_write = refineStopped(bench, count, stop, offset, ctx++, name, &wrote);
      if (first_write < 0) break;
      (wrote ? written : kept) += 1;
      last_offset = static_cast<int>(offset);
      if (offset >= static_cast<uint64_t>(first_write) + 2) break;
    }
    std::printf("soft: %s, offsets 0 to %d, table kept %u times and written %u times\n", kind.c_str(), last_offset,
                kept, written);
    count.check(kept >= kBinOut + 1 && written == 2, kind + ": sweep reached both sides of the write");
  }
  bool wrote = false;
  refineStopped(bench, count, Stop::kNone, 0, ctx++, "estimate stage not stopped", &wrote);
  return bench.timeouts - timeouts_start;
}

// RESET IN MID-TRAFFIC AND THE FIRST CYCLE AFTER IT
void testReset(Bench& bench, TestCount& count) {
  Job j;
  j.ctx = 100;
  j.gen = 2;
  j.mask = 0xF;
  j.buf = 0x5000000;
  size_t from = bench.events.size();
  bench.request(kAsk, j);
  const Event* g = bench.waitEvent(kGrant, j, from, 2000);
  if (g != nullptr) {
    bench.takeGrant(j, *g);
    bench.queueSenses(j, bench.senses);
    bench.run(kLines * 7 + 3);
  }
  unsigned violations = bench.reset_ready_violations;
  bench.reset(3);
  count.check(bench.reset_ready_violations == violations, "reset: s_sense not ready during reset");

  // first cycle after reset: a beat for a slot that is free now, and an ASK
  Job k;
  k.ctx = 101;
  k.gen = 0;
  k.mask = 0x1;
  k.buf = 0x5100000;
  k.slot[0] = 0;
  k.slot_gen[0] = 0;
  unsigned stale0 = bench.stale;
  size_t from_k = bench.events.size();
  bench.queuePacket(k, 0, 0, 0, false);
  bench.request(kAsk, k);
  uint64_t first = bench.cycle;
  bench.tick();
  count.check(bench.sense_beats > 0 && (kLines > 1 ? bench.sense.size() == static_cast<size_t>(kLines - 1)
                                                   : bench.sense.empty()),
              "reset: beat taken in the first cycle after reset");
  bench.drainSense();
  bench.run(5);
  count.check(bench.stale == stale0 + 1, "reset: packet for a slot freed by reset is stale");
  const Event* gk = bench.waitEvent(kGrant, k, from_k, 200);
  count.check(gk != nullptr && gk->cycle < first + 20, "reset: ASK in the first cycle after reset is granted");
  if (gk != nullptr) {
    bench.takeGrant(k, *gk);
    count.check(k.slot[0] == 0 && k.slot_gen[0] == 0, "reset: slots and generations restart");
    bench.queueSenses(k, bench.senses);
    bench.waitEvent(kReadout, k, from_k, 100000);
    uint64_t end = bench.cycle + 10000;
    while (bench.countLlr(k) < 1 && bench.cycle < end) bench.tick();
    checkJobLlrs(bench, count, k, "after reset");
  }
  releaseJob(bench, k);
}

// RANDOM TRAFFIC WITH BACKPRESSURE
void testRandom(Bench& bench, TestCount& count, unsigned jobs) {
  bench.llr.clear();
  bench.llr_ready = 0.4;
  bench.event_ready = 0.6;
  bench.sense_idle = 0.3;
  // Every job is live at once, so each needs its own context.
  if (jobs > 256) jobs = 256;
  unsigned done = 0;
  unsigned checked = 0;
  unsigned failures = 0;
  std::vector<Job> list(jobs);
  size_t from = bench.events.size();
  for (unsigned i = 0; i < jobs; ++i) {
    Job& j = list[i];
    j.ctx = i;
    j.gen = bench.random(16);
    j.mask = 1 + bench.random(15);
    j.pt = bench.random(4);
    j.bank = bench.random(2);
    j.buf = 0x6000000ull + 0x10000ull * i;
    j.step = bench.random(64);
    bench.request(kAsk, j);
  }
  std::vector<int> phase(jobs, 0);
  std::map<unsigned, unsigned> job_of_ctx;
  for (unsigned i = 0; i < jobs; ++i) job_of_ctx[list[i].ctx] = i;
  std::vector<unsigned> packets(jobs, 0);
  size_t events_seen = from;
  size_t llr_seen = bench.llr.size();
  uint64_t end = bench.cycle + 400000;
  while (done < jobs && bench.cycle < end) {
    bench.tick();
    for (; events_seen < bench.events.size(); ++events_seen) {
      const Event& e = bench.events[events_seen];
      auto it = job_of_ctx.find(e.ctx);
      if (e.kind != kGrant || it == job_of_ctx.end()) continue;
      Job& j = list[it->second];
      if (phase[it->second] == 0 && e.gen == j.gen) {
        bench.takeGrant(j, e);
        bench.queueSenses(j, bench.senses, true);
        phase[it->second] = 1;
      }
    }
    for (; llr_seen < bench.llr.size(); ++llr_seen) {
      auto it = job_of_ctx.find(fieldOf(bench.llr[llr_seen].user, 0, 9));
      if (it == job_of_ctx.end()) continue;
      unsigned i = it->second;
      Job& j = list[i];
      if (phase[i] != 1 || fieldOf(bench.llr[llr_seen].user, 9, 4) != j.gen) continue;
      if (++packets[i] < static_cast<unsigned>(__builtin_popcount(j.mask))) continue;
      for (int cw = 0; cw < 4; ++cw) {
        if (!(j.mask & (1u << cw))) continue;
        std::string why;
        ++checked;
        if (!bench.checkLlr(j, cw, bench.table, &why)) {
          ++failures;
          if (failures < 5) std::printf("random: ctx %u cw %d: %s\n", j.ctx, cw, why.c_str());
        }
      }
      bench.request(kRelease, j);
      phase[i] = 2;
      ++done;
    }
  }
  count.check(done == jobs, "random: every job read out (" + std::to_string(done) + " of " + std::to_string(jobs) + ")");
  count.check(failures == 0 && checked > 0, "random: every LLR packet matches (" + std::to_string(checked) + " codewords)");
  count.check(bench.llr_user_changes == 0, "random: TUSER constant within each packet");
  bench.llr_ready = 1.0;
  bench.event_ready = 1.0;
  bench.sense_idle = 0.0;
  bench.run(20);
}

// SUSTAINED INGRESS RATE WITH EIGHT SOFT JOBS IN FLIGHT
double measureRate(Bench& bench, TestCount& count, unsigned rounds) {
  bench.llr.clear();
  bench.llr_ready = 1.0;
  bench.event_ready = 1.0;
  bench.sense_idle = 0.0;
  bench.senses = 5;
  std::vector<Job> jobs(8);
  size_t from = bench.events.size();
  for (unsigned i = 0; i < 8; ++i) {
    jobs[i].ctx = 200 + i;
    jobs[i].gen = 0;
    jobs[i].mask = 1;
    jobs[i].pt = i & 3;
    jobs[i].bank = 0;
    jobs[i].buf = 0x8000000ull + 0x10000ull * i;
    bench.request(kAsk, jobs[i]);
  }
  // 0 waiting for grant, 1 collecting, 2 waiting for its LLR packet
  std::vector<int> phase(8, 0);
  std::vector<unsigned> next_sense(8, 0);
  unsigned completed = 0;
  uint64_t start_cycle = 0;
  uint64_t start_beats = 0;
  unsigned warmup = 16;
  unsigned failures = 0;
  uint64_t end = bench.cycle + 4000000;
  unsigned rr = 0;
  while (completed < rounds + warmup && bench.cycle < end) {
    // keep the sense stream fed, one packet at a time in round-robin over collecting jobs
    if (bench.sense.size() < static_cast<size_t>(2 * kLines)) {
      for (unsigned n = 0; n < 8; ++n) {
        unsigned i = (rr + n) % 8;
        if (phase[i] == 1 && next_sense[i] < bench.senses) {
          bench.queuePacket(jobs[i], 0, next_sense[i]);
          ++next_sense[i];
          rr = i + 1;
          break;
        }
      }
    }
    bench.tick();
    for (size_t e = from; e < bench.events.size(); ++e) {
      const Event& ev = bench.events[e];
      for (unsigned i = 0; i < 8; ++i) {
        if (ev.ctx == jobs[i].ctx && ev.gen == jobs[i].gen && ev.kind == kGrant && phase[i] == 0) {
          bench.takeGrant(jobs[i], ev);
          phase[i] = 1;
          next_sense[i] = 0;
        }
      }
    }
    from = bench.events.size();
    for (unsigned i = 0; i < 8; ++i) {
      if (phase[i] == 1 && next_sense[i] == bench.senses && bench.countLlr(jobs[i]) == 1) {
        std::string why;
        if (!bench.checkLlr(jobs[i], 0, bench.table, &why)) {
          ++failures;
          if (failures < 5) std::printf("rate: ctx %u gen %u: %s\n", jobs[i].ctx, jobs[i].gen, why.c_str());
        }
        bench.request(kRelease, jobs[i]);
        jobs[i].gen = (jobs[i].gen + 1) & 15;
        jobs[i].data[0].clear();
        bench.llr.clear();
        bench.request(kAsk, jobs[i]);
        phase[i] = 0;
        ++completed;
        if (completed == warmup) {
          start_cycle = bench.cycle;
          start_beats = bench.sense_beats;
        }
      }
    }
  }
  double rate = 0.0;
  if (completed >= rounds + warmup && bench.cycle > start_cycle) {
    rate = static_cast<double>(bench.sense_beats - start_beats) / static_cast<double>(bench.cycle - start_cycle);
    std::printf("soft: rate window of %u codewords, %llu sense beats in %llu cycles\n", rounds,
                static_cast<unsigned long long>(bench.sense_beats - start_beats),
                static_cast<unsigned long long>(bench.cycle - start_cycle));
  }
  count.check(completed >= rounds + warmup, "rate: every round completed");
  count.check(failures == 0, "rate: LLRs of every round match");
  count.check(rate >= 0.95, "rate: sustained s_sense rate with 8 jobs in flight at least 95%");
  for (unsigned i = 0; i < 8; ++i) bench.request(kRelease, jobs[i]);
  bench.run(10);
  return rate;
}

}  // namespace

int main(int argc, char** argv) {
  uint32_t seed = 1;
  unsigned random_jobs = 40;
  unsigned rate_rounds = 256;
  std::string coverage_file = "coverage.dat";
  for (int i = 1; i < argc; ++i) {
    std::string a = argv[i];
    if (a == "--seed" && i + 1 < argc) seed = static_cast<uint32_t>(std::strtoul(argv[++i], nullptr, 0));
    if (a == "--jobs" && i + 1 < argc) random_jobs = static_cast<unsigned>(std::strtoul(argv[++i], nullptr, 0));
    if (a == "--rounds" && i + 1 < argc) rate_rounds = static_cast<unsigned>(std::strtoul(argv[++i], nullptr, 0));
    if (a == "--coverage-file" && i + 1 < argc) coverage_file = argv[++i];
  }
  Verilated::commandArgs(argc, argv);
  TestCount count;
  Bench bench(seed);
  bench.reset(4);
  bench.randomTables();

  testBasic(bench, count);
  testBackToBack(bench, count);
  testSenseCountClamp(bench, count);
  testBadPackets(bench, count);
  testExtraSense(bench, count);
  testSenseIndices(bench, count);
  testReleasePhases(bench, count);
  testRepeatedAsk(bench, count);
  testReleaseAgainstBeat(bench, count);
  testRefine(bench, count);
  testRefineTimeoutAndError(bench, count);
  testRefineFullRate(bench, count);
  testRefineGaps(bench, count);
  testRefineOrder(bench, count);
  unsigned stream_timeouts = testRefineTimeoutStream(bench, count);
  testRefineErrorMidBurst(bench, count);
  testRefineErrorDuringIssue(bench, count);
  testRefineErrorCount(bench, count);
  testRefineOrderRelease(bench, count);
  const unsigned order_timeouts = testRefineOrderTimeout(bench, count);
  const unsigned estimate_timeouts = testEstimateStop(bench, count);
  testReset(bench, count);
  bench.randomTables();
  testRandom(bench, count, random_jobs);
  double rate = measureRate(bench, count, rate_rounds);

  count.check(bench.timeouts == 1 + stream_timeouts + order_timeouts + estimate_timeouts,
              "refinement timed out only where the test holds the read data or sets a short timeout");
  count.check(bench.axi_errors == bench.failing_bursts,
              "one AXI error pulse per failing burst over the run (" + std::to_string(bench.axi_errors) + " pulses, " +
                  std::to_string(bench.failing_bursts) + " failing bursts)");
  count.check(bench.r_stalls == 0, "read data never waited for rready");
  count.check(bench.rready_idle == 0, "rready never high while no burst is outstanding");
  count.check(bench.grant_sense_errors == 0, "every GRANT carries the sense count of its slots");
  count.check(bench.cycle < kWatchdog, "within the cycle watchdog");
  std::printf("soft: CW_BITS %d, %llu cycles, %llu sense beats, %u stale, %u wrong length, %u refine timeouts\n",
              kCwBits, static_cast<unsigned long long>(bench.cycle),
              static_cast<unsigned long long>(bench.sense_beats), bench.stale, bench.bad, bench.timeouts);
  std::printf("soft: sustained s_sense rate with 8 jobs in flight %.4f of one beat a cycle\n", rate);
  bench.top->final();
#if VM_COVERAGE
  bench.context->coveragep()->write(coverage_file.c_str());
#endif
  return count.finish();
}
