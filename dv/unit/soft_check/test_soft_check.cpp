#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vrrm_soft.h"
#include "verilated.h"

#include "../../harness/tests/test_check.h"
#include "soft_ref.h"

using rrm_dv::TestCount;
using soft_ref::kBins;
using soft_ref::kCodewords;
using soft_ref::kNever;
using soft_ref::kSlots;

namespace {

#ifdef SOFT_CHECK_CW_BITS
constexpr int kCwBits = SOFT_CHECK_CW_BITS;
#else
constexpr int kCwBits = 36864;
#endif
constexpr int kCwBytes = kCwBits / 8;
constexpr int kSenseBeats = kCwBits / 256;
constexpr int kLlrBeats = kCwBits / 64;
constexpr int kAxiBeats = kCwBytes / 32;

// Cycles kept between two actions whose order the unit may see either way (a microsecond
// tick, a REFINE or RELEASE, the last R beat of a job, the beat that completes a slot).
constexpr uint64_t kSpacing = 8;
// Cycles after a RELEASE by which its slots must be free for a grant.
constexpr uint64_t kReleaseLatency = 4;

enum Phase { kWaiting, kSensing, kDecide, kRefining, kEnded };
enum Plan { kPlanNormal, kPlanTimeout, kPlanRelease, kPlanError };

struct Codeword {
  int slot = -1;
  int slot_gen = 0;
  int taken = 0;
  int indices = 0;  // sense indices taken since the grant, one bit each
  bool failed = false;
  bool complete = false;
  uint64_t complete_cycle = 0;
  int deadline = 0;
  uint64_t starts_at_completion = 0;  // m_llr packets started before the slot was ready
  soft_ref::SlotBins bins;
  bool read_out = false;
  std::vector<uint8_t> decoded;
};

struct Job {
  int id = 0;
  int ctx = 0;
  int gen = 0;
  int mask = 0;
  int pt = 0;
  int bank = 0;
  uint64_t buf = 0;
  int step = 0;
  int senses = 0;
  int density = 2;
  uint64_t ask_cycle = 0;
  Phase phase = kWaiting;
  std::array<Codeword, kCodewords> cw;
  bool readout_event = false;
  uint64_t decide_cycle = 0;
  int release_phase = -1;  // phase in which the job is released, -1 for none
  uint64_t release_after = 0;
  uint64_t phase_entry = 0;

  // RELEASE
  bool released = false;
  uint64_t release_cycle = 0;
  bool late_open = false;  // a packet already started internally may still leave
  int late_packets = 0;

  // REFINEMENT
  bool refine_sent = false;
  uint64_t refine_cycle = 0;
  int refine_mask = 0;
  Plan plan = kPlanNormal;
  int timeout = 0;
  int ticks = 0;
  bool expired = false;
  bool ambiguous = false;
  std::vector<soft_ref::Burst> bursts;
  std::vector<bool> burst_issued;
  int beats_expected = 0;
  int beats_returned = 0;
  int error_beat = -1;
  bool error_delivered = false;
  uint64_t stop_cycle = kNever;  // refinement ended or dropped, in the unit's view
  bool slots_freed = false;
  bool table_pending = false;
  soft_ref::BinCounts counts;
  std::array<double, kBins> one_chance{};
};

struct Packet {
  int job = -1;  // -1 for a packet sent to a slot no job holds
  int cw = 0;
  int slot = 0;
  int slot_gen = 0;
  int step = 0;
  int sense = 0;
  int beats = kSenseBeats;
  int density = 2;
};

struct RBeat {
  int job = 0;
  uint64_t ready_cycle = 0;
  int cw = 0;
  int line = 0;
  bool last = false;
  bool final_beat = false;
  int resp = 0;
};

struct Settings {
  int jobs = 60;
  int max_live = 8;
  int senses = 3;
  bool refine = true;
  int refine_timeout = 2000;
  int dec_deadline = 100;
  int llr_ready = 100;   // percent
  int sfev_ready = 100;  // percent
  int ar_ready = 100;
  int r_gap = 0;
  int r_latency = 4;
  int sense_gap = 0;
  int stale_chance = 3;  // percent of packets
  int bad_chance = 3;
  int release_chance = 10;
  int plan_timeout = 0;
  int plan_release = 0;
  int plan_error = 0;
  int tick_min = 24;
  int tick_max = 40;
  int reset_at = 0;  // cycles into the round, 0 for none
  bool toggle_refine = false;
  bool vary_senses = false;
  bool table_writes = true;
};

class Bench {
 public:
  Bench(int argc, char** argv, uint64_t seed) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    top_ = std::make_unique<Vrrm_soft>(context_.get());
  }

  ~Bench() { top_->final(); }

  TestCount tc;
  std::string label;
  bool trace = false;

  int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  bool chance(int percent) { return uniform(0, 99) < percent; }
  uint64_t cycle() const { return cycle_; }

  // RESET AND TABLES
  void reset(int cycles) {
    rst_n_ = false;
    for (int i = 0; i < cycles; i++) step();
    rst_n_ = true;
    pool_.reset();
    tables_.forget();
    jobs_.clear();
    live_.clear();
    wait_list_.clear();
    refine_queue_.clear();
    all_refined_.clear();
    rbeats_.clear();
    sense_queue_.clear();
    packet_active_ = false;
    sense_valid_ = false;
    llr_active_ = false;
    llr_skip_ = false;
    llr_prev_hold_ = false;
    sfev_prev_hold_ = false;
    ar_prev_hold_ = false;
    ar_first_valid_ = kNever;
    r_valid_ = false;
    last_grant_decision_ = 0;
    last_sensitive_ = 0;
    for (auto& pending : table_pending_) pending = {0, 0, 0, 0};
  }

  // Reset in the middle of traffic: every job is dropped and the tables are loaded again.
  void midReset() {
    cover_["reset in traffic"]++;
    const bool was_running = running_;
    running_ = false;
    reset(uniform(1, 6));
    ctx_busy_.fill(false);
    expect_stale_ = seen_stale_;
    expect_bad_ = seen_bad_;
    expect_timeouts_min_ = expect_timeouts_max_ = seen_timeouts_;
    seen_error_ctx_.clear();
    expect_error_ctx_.clear();
    loadTables();
    running_ = was_running;
  }

  void loadTables() {
    for (int bank = 0; bank < soft_ref::kBanks; bank++) writeBank(bank);
  }

  void writeBank(int bank) {
    for (int pt = 0; pt < soft_ref::kPageTypes; pt++) {
      for (int bin = 0; bin < kBins; bin++) {
        const uint32_t data = uint32_t(uniform(0, 15)) | (uint32_t(uniform(0, 0xfff)) << 4 & (chance(30) ? ~0u : 0u));
        tableWrite(bank, soft_ref::kLlrTableBase + uint32_t(4 * (pt * kBins + bin)), data);
      }
    }
    // Other tables in the window must not reach the LLRs
    for (int i = 0; i < 6; i++) {
      uint32_t addr = uint32_t(0x4000 + 4 * uniform(0, 0x7ff));
      if (addr >= soft_ref::kLlrTableBase && addr < soft_ref::kLlrTableBase + 0x80) addr += 0x80;
      tableWrite(bank, addr, uint32_t(uniform(0, 0x7fffffff)));
    }
  }

  void traceTable(int bank, uint32_t addr, uint32_t data) {
    if (trace && addr >= soft_ref::kLlrTableBase && addr < soft_ref::kLlrTableBase + 0x80) {
      std::printf("trace %llu: table write bank %d addr %x data %x\n", static_cast<unsigned long long>(cycle_), bank,
                  addr, data);
    }
  }

  void tableWrite(int bank, uint32_t addr, uint32_t data) {
    traceTable(bank, addr, data);
    tbl_pending_ = true;
    tbl_bank_ = bank;
    tbl_addr_ = addr;
    tbl_data_ = data;
    tables_.write(bank, addr, data);
    clearRefined(bank, addr);
    step();
  }

  // CONFIGURATION
  void configure(const Settings& settings) {
    s_ = settings;
    cfg_senses_ = settings.senses;
    cfg_refine_ = settings.refine;
    cfg_refine_timeout_ = settings.refine_timeout;
    cfg_dec_deadline_ = settings.dec_deadline;
    for (int i = 0; i < 4; i++) step();
  }

  // ONE ROUND OF RANDOM JOBS
  void run(const Settings& settings, const std::string& name) {
    label = name;
    configure(settings);
    asked_ = 0;
    stat_grants_ = stat_readouts_ = stat_refines_ = stat_timeouts_ = 0;
    stat_release_refine_ = stat_errors_ = stat_late_ = stat_ambiguous_ = stat_refined_seen_ = stat_table_writes_ = 0;
    running_ = true;
    cover_.clear();
    const uint64_t limit = cycle_ + uint64_t(settings.jobs) * (kCwBits >= 8192 ? 60000 : 6000) + 200000;
    const uint64_t start = cycle_;
    while (cycle_ < limit) {
      if (settings.reset_at != 0 && cycle_ == start + uint64_t(settings.reset_at)) midReset();
      if (asked_ >= settings.jobs && live_.empty() && idle()) break;
      step();
    }
    tc.check(asked_ >= settings.jobs && live_.empty(),
             name + ": every job ended (" + std::to_string(live_.size()) + " still live at cycle " +
                 std::to_string(cycle_) + ")");
    if (!live_.empty()) dumpLive();
    running_ = false;
    std::printf("%s: senses %d, refine %d (toggled %d), refine timeout %d, live %d, ready llr %d sfev %d "
                "ar %d, R gap %d latency %d\n",
                name.c_str(), settings.senses, int(settings.refine), int(settings.toggle_refine),
                settings.refine_timeout, settings.max_live, settings.llr_ready, settings.sfev_ready,
                settings.ar_ready, settings.r_gap, settings.r_latency);
    settle(400);
    checkTotals(name);
    std::printf("%s: %d jobs, %llu cycles, grants %d, readouts %d, refines %d, timeouts %d, "
                "released in refinement %d, bus errors %d, stale %llu, bad %llu, late packets %d, "
                "ambiguous %d, table refinements %d, refined entries seen %d\n",
                name.c_str(), asked_, static_cast<unsigned long long>(cycle_), stat_grants_,
                stat_readouts_, stat_refines_, stat_timeouts_, stat_release_refine_, stat_errors_,
                static_cast<unsigned long long>(expect_stale_),
                static_cast<unsigned long long>(expect_bad_), stat_late_, stat_ambiguous_, stat_table_writes_, stat_refined_seen_);
    std::printf("%s:", name.c_str());
    for (const auto& entry : cover_) std::printf(" %s %d,", entry.first.c_str(), entry.second);
    std::printf("\n");
    for (const auto& entry : cover_) cover_total_[entry.first] += entry.second;
  }

  int covered(const std::string& point) const {
    auto it = cover_total_.find(point);
    return it == cover_total_.end() ? 0 : it->second;
  }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vrrm_soft> top_;
  std::mt19937_64 rng_;
  Settings s_;
  uint64_t cycle_ = 0;
  bool rst_n_ = false;
  bool running_ = false;

  // configuration and time
  int cfg_senses_ = 3;
  bool cfg_refine_ = true;
  int cfg_refine_timeout_ = 2000;
  int cfg_dec_deadline_ = 100;
  uint32_t usec_now_ = 0xfff00;
  bool tick_ = false;
  uint64_t next_tick_ = 20;
  uint64_t last_sensitive_ = 0;
  uint64_t last_refine_toggle_ = 0;

  // model state
  soft_ref::SlotPool pool_;
  soft_ref::LlrTables tables_;
  std::vector<std::unique_ptr<Job>> jobs_;
  std::vector<int> live_;
  std::deque<int> wait_list_;
  std::vector<int> refine_queue_;
  std::vector<int> all_refined_;
  std::array<int, 512> ctx_gen_{};
  std::array<bool, 512> ctx_busy_{};
  std::array<std::array<int, 4>, 2> table_pending_{};  // refinements whose table write may be under way
  bool frozen_[2] = {false, false};
  uint64_t last_grant_decision_ = 0;
  int asked_ = 0;

  // table write port
  bool tbl_pending_ = false;
  int tbl_bank_ = 0;
  uint32_t tbl_addr_ = 0;
  uint32_t tbl_data_ = 0;

  // soft request port
  bool sreq_valid_ = false;
  int sreq_kind_ = 0;
  int sreq_ctx_ = 0;
  int sreq_gen_ = 0;
  int sreq_mask_ = 0;
  int sreq_pass_ = 0;
  int sreq_pt_ = 0;
  int sreq_bank_ = 0;
  uint64_t sreq_buf_ = 0;

  // sense port
  std::deque<Packet> sense_queue_;
  bool packet_active_ = false;
  Packet packet_;
  int packet_beat_ = 0;
  int packet_job_ = -1;  // job whose packet is taken, -1 for a stale packet
  bool packet_completes_ = false;
  bool sense_valid_ = false;
  std::array<uint32_t, 8> sense_data_{};
  std::vector<std::array<uint32_t, 8>> packet_lines_;

  // llr port
  bool llr_active_ = false;
  int llr_job_ = -1;
  int llr_cw_ = 0;
  int llr_beat_ = 0;
  bool llr_late_ = false;
  uint64_t llr_starts_ = 0;
  bool llr_skip_ = false;
  bool llr_bad_reported_ = false;
  uint32_t llr_user_[3] = {0, 0, 0};
  bool llr_ready_ = true;
  uint64_t llr_idle_ready_ = 0;  // cycles of ready without valid
  bool llr_prev_hold_ = false;
  uint32_t llr_prev_data_[8] = {};
  uint32_t llr_prev_user_[3] = {};
  bool llr_prev_last_ = false;

  // event port
  bool sfev_ready_ = true;
  bool sfev_prev_hold_ = false;
  uint64_t sfev_prev_payload_[4] = {};

  // AXI read port
  bool ar_ready_ = true;
  bool ar_prev_hold_ = false;
  uint64_t ar_prev_addr_ = 0;
  int ar_prev_len_ = 0;
  uint64_t ar_first_valid_ = kNever;
  std::deque<RBeat> rbeats_;
  bool r_valid_ = false;
  RBeat r_beat_;
  uint64_t r_last_ready_ = 0;

  // pulse bookkeeping
  uint64_t seen_stale_ = 0;
  uint64_t expect_stale_ = 0;
  uint64_t seen_bad_ = 0;
  uint64_t expect_bad_ = 0;
  uint64_t seen_timeouts_ = 0;
  uint64_t expect_timeouts_min_ = 0;
  uint64_t expect_timeouts_max_ = 0;
  std::deque<int> seen_error_ctx_;
  std::deque<int> expect_error_ctx_;

  // statistics
  int stat_grants_ = 0;
  int stat_readouts_ = 0;
  int stat_refines_ = 0;
  int stat_timeouts_ = 0;
  int stat_release_refine_ = 0;
  int stat_errors_ = 0;
  int stat_late_ = 0;
  int stat_ambiguous_ = 0;
  int stat_refined_seen_ = 0;
  int stat_table_writes_ = 0;
  std::map<std::string, int> cover_;
  std::map<std::string, int> cover_total_;
  bool refined_[2][4][kBins] = {};

  std::string where() const { return label + " cycle " + std::to_string(cycle_) + ": "; }

  Job& job(int id) { return *jobs_[size_t(id)]; }

  bool idle() const {
    return sense_queue_.empty() && !packet_active_ && rbeats_.empty() && !r_valid_ &&
           !llr_active_;
  }

  void clearRefined(int bank, uint32_t addr) {
    if (addr < soft_ref::kLlrTableBase || addr >= soft_ref::kLlrTableBase + 0x80) return;
    const int index = int(addr - soft_ref::kLlrTableBase) / 4;
    refined_[bank][index / kBins][index % kBins] = false;
  }

  void dumpLive() {
    std::printf("  sense queue %zu, packet active %d, table writes pending %d%d%d%d %d%d%d%d, R beats %zu, llr active %d\n",
                sense_queue_.size(), int(packet_active_), table_pending_[0][0], table_pending_[0][1], table_pending_[0][2],
                table_pending_[0][3], table_pending_[1][0], table_pending_[1][1], table_pending_[1][2], table_pending_[1][3],
                rbeats_.size(), int(llr_active_));
    for (const Packet& p : sense_queue_) {
      std::printf("  queued packet job %d cw %d slot %d gen %d sense %d beats %d\n", p.job, p.cw, p.slot,
                  p.slot_gen, p.sense, p.beats);
    }
    for (int id : live_) {
      const Job& j = *jobs_[size_t(id)];
      std::printf("  live job %d ctx %d gen %d bank %d pt %d phase %d mask %x released %d refine %d plan %d "
                  "beats %d/%d expired %d\n",
                  j.id, j.ctx, j.gen, j.bank, j.pt, int(j.phase), j.mask, int(j.released), int(j.refine_sent),
                  int(j.plan), j.beats_returned, j.beats_expected, int(j.expired));
      for (int c = 0; c < kCodewords; c++) {
        const Codeword& w = j.cw[size_t(c)];
        if (j.mask >> c & 1)
          std::printf("    cw %d slot %d gen %d taken %d failed %d complete %d read out %d\n", c, w.slot,
                      w.slot_gen, w.taken, int(w.failed), int(w.complete), int(w.read_out));
      }
    }
  }

  // CLOCK
  void step() {
    drive();
    top_->clk = 0;
    top_->eval();
    if (rst_n_) {
      observe();
    } else {
      tc.check(!top_->s_sense_tready, "s_sense_tready is low during reset");
    }
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    cycle_++;
  }

  // STIMULUS
  void drive() {
    top_->rst_n = rst_n_;
    top_->cfg_soft_senses = uint8_t(cfg_senses_);
    top_->cfg_refine = cfg_refine_;
    top_->cfg_refine_timeout = uint16_t(cfg_refine_timeout_);
    top_->cfg_dec_deadline = uint16_t(cfg_dec_deadline_);

    sreq_valid_ = false;
    tick_ = false;
    if (rst_n_) {
      driveTick();
      if (running_) drivePolicy();
      driveSense();
      driveTables();
      driveAxi();
      llr_ready_ = chance(s_.llr_ready);
      sfev_ready_ = chance(s_.sfev_ready);
      ar_ready_ = chance(s_.ar_ready);
    } else {
      sense_valid_ = false;
      llr_ready_ = false;
      sfev_ready_ = false;
      ar_ready_ = false;
      r_valid_ = false;
    }
    top_->usec_tick = tick_;
    top_->usec_now = usec_now_ & 0xfffff;

    top_->sreq_valid = sreq_valid_;
    top_->sreq_kind = uint8_t(sreq_kind_);
    top_->sreq_ctx = uint16_t(sreq_ctx_);
    top_->sreq_gen = uint8_t(sreq_gen_);
    top_->sreq_mask = uint8_t(sreq_mask_);
    top_->sreq_pass = uint8_t(sreq_pass_);
    top_->sreq_pt = uint8_t(sreq_pt_);
    top_->sreq_bank = sreq_bank_;
    top_->sreq_buf = sreq_buf_;

    top_->s_sense_tvalid = sense_valid_;
    for (int i = 0; i < 8; i++) top_->s_sense_tdata[i] = sense_valid_ ? sense_data_[i] : 0;
    top_->s_sense_tuser = uint16_t(packet_.slot | (packet_.slot_gen << 3) | (packet_.step << 7) |
                                   (packet_.sense << 13));
    top_->s_sense_tlast = sense_valid_ && packet_beat_ == packet_.beats - 1;

    top_->m_llr_tready = llr_ready_;
    top_->sfev_ready = sfev_ready_;
    top_->axc0_arready = ar_ready_;
    top_->axc0_rvalid = r_valid_;
    for (int i = 0; i < 8; i++) top_->axc0_rdata[i] = 0;
    if (r_valid_) fillReadData();
    top_->axc0_rresp = uint8_t(r_valid_ ? r_beat_.resp : 0);
    top_->axc0_rlast = r_valid_ && r_beat_.last;

    top_->tbl_wr_valid = tbl_pending_ && rst_n_;
    top_->tbl_wr_bank = tbl_bank_;
    top_->tbl_wr_addr = uint16_t(tbl_addr_);
    top_->tbl_wr_data = tbl_data_;
    tbl_pending_ = false;
  }

  bool sensitiveAllowed() const { return cycle_ >= last_sensitive_ + kSpacing; }

  void driveTick() {
    if (cycle_ < next_tick_ || !sensitiveAllowed()) return;
    tick_ = true;
    usec_now_ = (usec_now_ + 1) & 0xfffff;
    last_sensitive_ = cycle_;
    next_tick_ = cycle_ + uint64_t(uniform(s_.tick_min, s_.tick_max));
    for (int id : live_) {
      Job& j = job(id);
      if (!j.refine_sent || j.released || j.phase == kEnded) continue;
      j.ticks++;
      if (j.ticks == j.timeout + 1) expire(j);
    }
  }

  // The timeout of a job whose refinement cannot have ended is certain. One whose data has
  // all been returned, or that has no read, may have ended first, so either outcome passes.
  void expire(Job& j) {
    if (j.stop_cycle != kNever && j.stop_cycle <= cycle_ && j.phase == kEnded) return;
    if (j.refine_mask == 0 || j.error_delivered || j.beats_returned == j.beats_expected) {
      if (j.phase == kEnded) return;
      j.ambiguous = true;
      expect_timeouts_max_++;
      stat_ambiguous_++;
      return;
    }
    j.expired = true;
    expect_timeouts_min_++;
    expect_timeouts_max_++;
    stat_timeouts_++;
    j.stop_cycle = cycle_;
    freeJobSlots(j, cycle_, kNever);
  }

  void freeJobSlots(Job& j, uint64_t maybe_free, uint64_t surely_free) {
    if (j.slots_freed) return;
    j.slots_freed = true;
    for (int c = 0; c < kCodewords; c++) {
      if (!(j.mask >> c & 1)) continue;
      pool_.free(j.cw[size_t(c)].slot, maybe_free, surely_free);
    }
  }

  void settleJobSlots(Job& j, uint64_t surely_free) {
    for (int c = 0; c < kCodewords; c++) {
      if (!(j.mask >> c & 1)) continue;
      const int slot = j.cw[size_t(c)].slot;
      if (pool_[slot].holder < 0 && pool_[slot].surely_free == kNever) pool_.settle(slot, surely_free);
    }
  }

  // POLICY MODEL
  void sendRequest(int kind, const Job& j, int pass) {
    sreq_valid_ = true;
    sreq_kind_ = kind;
    sreq_ctx_ = j.ctx;
    sreq_gen_ = j.gen;
    sreq_mask_ = j.mask;
    sreq_pass_ = pass;
    sreq_pt_ = j.pt;
    sreq_bank_ = j.bank;
    sreq_buf_ = j.buf;
  }

  void drivePolicy() {
    // Sense count changes while no job waits for its grant
    if (s_.vary_senses && wait_list_.empty() && sensitiveAllowed() && chance(1)) {
      cfg_senses_ = uniform(1, soft_ref::kMaxSenses);
      last_sensitive_ = cycle_;
      cover_["sense count changed"]++;
      return;
    }

    // Refinement flag toggles, kept apart from every REFINE
    if (s_.toggle_refine && sensitiveAllowed() && chance(1) && cycle_ > last_refine_toggle_ + 200) {
      cfg_refine_ = !cfg_refine_;
      last_refine_toggle_ = cycle_;
      last_sensitive_ = cycle_;
      return;
    }

    std::vector<int> order = live_;
    std::shuffle(order.begin(), order.end(), rng_);
    for (int id : order) {
      Job& j = job(id);
      if (j.released || j.phase == kEnded) continue;
      if (tryRelease(j)) return;
      if (j.phase == kDecide && cycle_ >= j.decide_cycle && sensitiveAllowed()) {
        decide(j);
        return;
      }
      if (j.phase == kRefining && j.plan == kPlanRelease && !j.expired && j.stop_cycle == kNever &&
          cycle_ >= j.decide_cycle && sensitiveAllowed() && j.ticks < j.timeout) {
        sendRequest(soft_ref::kRelease, j, 0);
        releaseJob(j);
        stat_release_refine_++;
        return;
      }
    }

    if (asked_ < s_.jobs && int(live_.size()) < s_.max_live && chance(20)) ask();
  }

  bool anyPacketOf(const Job& j) const {
    if (packet_active_ && packet_.job == j.id) return true;
    return false;
  }

  // Random RELEASE in the phases where its outcome is defined.
  bool tryRelease(Job& j) {
    if (!sensitiveAllowed() || j.release_phase != int(j.phase)) return false;
    if (cycle_ < j.phase_entry + j.release_after) return false;
    if (j.phase == kWaiting) {
      // Only a job that cannot have been granted yet
      int need = 0;
      bool found = false;
      for (int id : wait_list_) {
        need += __builtin_popcount(unsigned(job(id).mask));
        if (id == j.id) {
          found = true;
          break;
        }
      }
      if (!found || need <= pool_.possiblyFree(cycle_)) return false;
    } else if (j.phase == kSensing) {
      if (anyPacketOf(j)) return false;
    } else if (j.phase != kDecide) {
      return false;
    }
    sendRequest(soft_ref::kRelease, j, 0);
    releaseJob(j);
    return true;
  }

  void releaseJob(Job& j) {
    static const char* const kPhaseNames[] = {"release waiting", "release sensing", "release after the last sense",
                                              "release refining", "release ended"};
    cover_[kPhaseNames[j.phase]]++;
    j.released = true;
    j.release_cycle = cycle_;
    last_sensitive_ = cycle_;
    if (j.phase == kWaiting) {
      wait_list_.erase(std::find(wait_list_.begin(), wait_list_.end(), j.id));
      endJob(j);
      return;
    }
    // Queued packets of the job become stale: they are sent late with the old generation
    for (auto& p : sense_queue_) {
      if (p.job == j.id) p.job = -2;
    }
    if (j.phase == kRefining) {
      j.stop_cycle = cycle_;
      freeJobSlots(j, cycle_, cycle_ + kReleaseLatency);
      endJob(j);
      return;
    }
    // A codeword whose readout may have started internally keeps its slot until its TLAST
    bool late_possible = false;
    for (int c = 0; c < kCodewords; c++) {
      if (!(j.mask >> c & 1)) continue;
      Codeword& w = j.cw[size_t(c)];
      const bool pending = w.complete && !w.failed && !w.read_out &&
                           !(llr_active_ && llr_job_ == j.id && llr_cw_ == c);
      const bool in_flight = llr_active_ && llr_job_ == j.id && llr_cw_ == c;
      pool_.free(w.slot, cycle_, pending || in_flight ? kNever : cycle_ + kReleaseLatency);
      if (pending) late_possible = true;
    }
    j.slots_freed = true;
    j.late_open = late_possible;
    llr_idle_ready_ = 0;
    if (!j.late_open && !(llr_active_ && llr_job_ == j.id)) endJob(j);
  }

  void endJob(Job& j) {
    j.phase = kEnded;
    live_.erase(std::remove(live_.begin(), live_.end(), j.id), live_.end());
    ctx_busy_[size_t(j.ctx)] = false;
  }

  void ask() {
    int bank = uniform(0, 1);
    if (frozen_[bank]) bank ^= 1;
    if (frozen_[bank]) return;
    int ctx = uniform(0, 255);
    for (int tries = 0; tries < 8 && ctx_busy_[size_t(ctx)]; tries++) ctx = uniform(0, 255);
    if (ctx_busy_[size_t(ctx)]) return;
    auto owned = std::make_unique<Job>();
    Job& j = *owned;
    j.id = int(jobs_.size());
    j.ctx = ctx;
    j.gen = ctx_gen_[size_t(ctx)] = (ctx_gen_[size_t(ctx)] + 1) & 15;
    const int width = uniform(0, 9) < 5 ? 1 : uniform(2, 4);
    int mask = 0;
    while (__builtin_popcount(unsigned(mask)) < width) mask |= 1 << uniform(0, 3);
    j.mask = mask;
    j.pt = uniform(0, 3);
    j.bank = bank;
    const uint64_t page = uint64_t(uniform(0, 0x3fffffff)) << uniform(0, 5);
    const int offset = chance(50) ? uniform(0, 127) * 32 : 4096 - uniform(1, 8) * 32;
    j.buf = (page * 4096 + uint64_t(offset)) & ((uint64_t(1) << 48) - 1);
    if (j.buf + 4 * uint64_t(kCwBytes) >= (uint64_t(1) << 48)) j.buf = uint64_t(offset);
    j.step = uniform(0, 63);
    j.density = uniform(0, 6);
    j.ask_cycle = cycle_;
    for (int b = 0; b < kBins; b++) j.one_chance[size_t(b)] = uniform(0, 100) / 100.0;
    if (chance(s_.release_chance)) {
      const int pick = uniform(0, 2);
      j.release_phase = pick == 0 ? kWaiting : pick == 1 ? kSensing : kDecide;
      j.release_after = uint64_t(uniform(0, pick == 1 ? 40 * kSenseBeats : 200));
    }
    j.phase_entry = cycle_;
    jobs_.push_back(std::move(owned));
    live_.push_back(j.id);
    wait_list_.push_back(j.id);
    ctx_busy_[size_t(ctx)] = true;
    asked_++;
    sendRequest(soft_ref::kAsk, j, 0);
  }

  // After the readout: RELEASE (soft decode failed) or REFINE with a pass mask.
  void decide(Job& j) {
    if (chance(25)) {
      sendRequest(soft_ref::kRelease, j, 0);
      releaseJob(j);
      return;
    }
    int pass = 0;
    for (int c = 0; c < kCodewords; c++) {
      if (!(j.mask >> c & 1)) continue;
      if (j.cw[size_t(c)].failed ? chance(30) : chance(85)) pass |= 1 << c;
    }
    sendRequest(soft_ref::kRefine, j, pass);
    last_sensitive_ = cycle_;
    stat_refines_++;
    j.refine_sent = true;
    j.refine_cycle = cycle_;
    j.timeout = cfg_refine_timeout_;
    j.phase = kRefining;
    j.refine_mask = 0;
    if (cfg_refine_) {
      for (int c = 0; c < kCodewords; c++) {
        if ((pass & j.mask) >> c & 1 && !j.cw[size_t(c)].failed) j.refine_mask |= 1 << c;
      }
    }
    if (j.refine_mask == 0) {
      j.stop_cycle = cycle_;
      freeJobSlots(j, cycle_, kNever);
      return;
    }
    const int pick = uniform(0, 99);
    if (pick < s_.plan_timeout) {
      j.plan = kPlanTimeout;
    } else if (pick < s_.plan_timeout + s_.plan_release) {
      j.plan = kPlanRelease;
      j.decide_cycle = cycle_ + uint64_t(uniform(10, 300));
    } else if (pick < s_.plan_timeout + s_.plan_release + s_.plan_error) {
      j.plan = kPlanError;
    }
    chooseDecoded(j);
    for (int c = 0; c < kCodewords; c++) {
      if (!(j.refine_mask >> c & 1)) continue;
      Codeword& w = j.cw[size_t(c)];
      j.counts.add(w.bins.bins(), w.decoded);
      for (const auto& burst : soft_ref::codewordBursts(j.buf + uint64_t(c) * kCwBytes, kCwBytes)) {
        j.bursts.push_back(burst);
        j.burst_issued.push_back(false);
      }
    }
    j.beats_expected = __builtin_popcount(unsigned(j.refine_mask)) * kAxiBeats;
    if (j.plan == kPlanError) j.error_beat = uniform(0, j.beats_expected - 1);
    refine_queue_.push_back(j.id);
    all_refined_.push_back(j.id);
  }

  // Decoded data of the refined codewords. Half of the jobs take, per bin, a count of ones
  // that puts the logarithm difference next to a rounding step of the estimate, where an
  // error of one in L(x) changes the result.
  void chooseDecoded(Job& j) {
    std::array<std::vector<std::pair<int, int>>, kBins> cells;
    for (int c = 0; c < kCodewords; c++) {
      if (!(j.refine_mask >> c & 1)) continue;
      Codeword& w = j.cw[size_t(c)];
      w.decoded.assign(size_t(kCwBits), 0);
      const auto& bins = w.bins.bins();
      for (int i = 0; i < kCwBits; i++) cells[bins[size_t(i)] & 7].push_back({c, i});
    }
    const bool edges = chance(50);
    if (edges) cover_["ones counts at a rounding step"]++;
    for (int bin = 0; bin < kBins; bin++) {
      auto& list = cells[size_t(bin)];
      const int n = int(list.size());
      if (n == 0) continue;
      int ones = 0;
      std::vector<int> near;
      if (edges) {
        for (int k = 0; k <= n; k++) {
          const int value = soft_ref::log2Fixed(uint64_t(n - k + 1)) - soft_ref::log2Fixed(uint64_t(k + 1)) + 128;
          const int rest = ((value % 256) + 256) % 256;
          if (rest <= 1 || rest >= 255) near.push_back(k);
        }
      }
      if (!near.empty() && chance(90)) {
        ones = near[size_t(uniform(0, int(near.size()) - 1))];
      } else if (chance(10)) {
        ones = chance(50) ? 0 : n;
      } else {
        ones = int(std::lround(j.one_chance[size_t(bin)] * n));
      }
      std::shuffle(list.begin(), list.end(), rng_);
      for (int i = 0; i < ones; i++) j.cw[size_t(list[size_t(i)].first)].decoded[size_t(list[size_t(i)].second)] = 1;
    }
  }

  // SENSE PACKETS
  void planPackets(Job& j) {
    std::array<std::vector<int>, kCodewords> order;
    for (int c = 0; c < kCodewords; c++) {
      if (!(j.mask >> c & 1)) continue;
      auto& list = order[size_t(c)];
      for (int s = 0; s < j.senses; s++) list.push_back(s);
      if (chance(20)) {
        cover_["sense order shuffled"]++;
        std::shuffle(list.begin(), list.end(), rng_);
      }
      // A repeated or out-of-range index fails the slot like a packet of the wrong length
      if (chance(s_.bad_chance)) {
        const int place = uniform(0, j.senses - 1);
        if (j.senses > 1 && chance(50)) {
          int other = uniform(0, j.senses - 2);
          if (other >= place) other++;
          list[size_t(place)] = list[size_t(other)];
          cover_["sense index repeated"]++;
          if (std::find(list.begin(), list.end(), 0) == list.end()) cover_["sense index 0 missing"]++;
        } else {
          list[size_t(place)] = uniform(j.senses, 7);
          cover_["sense index out of range"]++;
        }
      }
    }
    for (int s = 0; s < j.senses; s++) {
      for (int c = 0; c < kCodewords; c++) {
        if (!(j.mask >> c & 1)) continue;
        Packet p;
        p.job = j.id;
        p.cw = c;
        p.slot = j.cw[size_t(c)].slot;
        p.slot_gen = j.cw[size_t(c)].slot_gen;
        p.step = j.step;
        p.sense = order[size_t(c)][size_t(s)];
        p.density = j.density;
        if (chance(s_.bad_chance)) p.beats = chance(50) ? uniform(1, std::max(1, kSenseBeats - 1)) : kSenseBeats + uniform(1, 3);
        if (p.beats == 0) p.beats = 1;
        sense_queue_.push_back(p);
        // A packet beyond the slot's senses is stale
        if (s == j.senses - 1 && chance(s_.stale_chance)) {
          cover_["stale beyond senses"]++;
          Packet extra = p;
          extra.beats = chance(80) ? kSenseBeats : kSenseBeats + 1;
          sense_queue_.push_back(extra);
        }
      }
    }
  }

  uint32_t randomWord(int density) {
    const uint32_t a = uint32_t(rng_());
    const uint32_t b = uint32_t(rng_());
    const uint32_t c = uint32_t(rng_());
    switch (density) {
      case 0: return 0;
      case 1: return a & b & c;
      case 2: return a & b;
      case 3: return a;
      case 4: return a | b;
      case 5: return a | b | c;
      default: return ~0u;
    }
  }

  // Packets of one job keep their order, packets of different jobs interleave.
  int pickPacket() {
    if (sense_queue_.empty()) return -1;
    std::vector<int> firsts;
    std::vector<int> seen_jobs;
    for (size_t i = 0; i < sense_queue_.size() && firsts.size() < 8; i++) {
      const int key = sense_queue_[i].job >= 0 ? sense_queue_[i].job : -1000 - int(i);
      if (std::find(seen_jobs.begin(), seen_jobs.end(), key) != seen_jobs.end()) continue;
      seen_jobs.push_back(key);
      firsts.push_back(int(i));
    }
    const int index = firsts[size_t(uniform(0, int(firsts.size()) - 1))];
    const Packet& p = sense_queue_[size_t(index)];
    if (p.job == -2 && cycle_ < lastReleaseCycle(p) + kReleaseLatency) return -1;
    return index;
  }

  uint64_t lastReleaseCycle(const Packet& p) const {
    for (auto it = jobs_.rbegin(); it != jobs_.rend(); ++it) {
      const Job& j = **it;
      if (j.released && j.cw[size_t(p.cw)].slot == p.slot && j.cw[size_t(p.cw)].slot_gen == p.slot_gen &&
          (j.mask >> p.cw & 1))
        return j.release_cycle;
    }
    return 0;
  }

  // A stale packet to a slot that no granted job holds, sent only while no job waits.
  bool makeFreeSlotPacket(Packet* p) {
    if (!wait_list_.empty() || asked_ < s_.jobs) return false;
    const int slot = uniform(0, kSlots - 1);
    if (pool_[slot].holder >= 0 || pool_[slot].surely_free > cycle_) return false;
    cover_["stale free slot"]++;
    p->job = -1;
    p->slot = slot;
    p->slot_gen = pool_[slot].gen;
    p->step = uniform(0, 63);
    p->sense = uniform(0, 7);
    p->beats = chance(80) ? kSenseBeats : uniform(1, kSenseBeats + 2);
    p->density = 3;
    return true;
  }

  bool makeOldGenerationPacket(Packet* p) {
    const int slot = uniform(0, kSlots - 1);
    cover_["stale old generation"]++;
    p->job = -1;
    p->slot = slot;
    p->slot_gen = (pool_[slot].gen + 13) & 15;
    p->step = uniform(0, 63);
    p->sense = uniform(0, 7);
    p->beats = chance(80) ? kSenseBeats : uniform(1, kSenseBeats + 2);
    p->density = 3;
    return true;
  }

  // Whether the packet is taken, decided from the model at its first beat.
  int classify(const Packet& p, bool* completes) {
    *completes = false;
    if (p.job < 0) return -1;
    Job& j = job(p.job);
    if (j.released || j.phase == kEnded) return -1;
    Codeword& w = j.cw[size_t(p.cw)];
    if (pool_[p.slot].holder != j.id || pool_[p.slot].gen != p.slot_gen) return -1;
    if (w.taken >= j.senses) return -1;
    *completes = w.taken + 1 == j.senses;
    return j.id;
  }

  bool completionBlocked(const Packet& p) {
    const Job& j = job(p.job);
    return table_pending_[size_t(j.bank)][size_t(j.pt)] != 0;
  }

  void driveSense() {
    if (packet_active_ && sense_valid_) return;
    if (!packet_active_) {
      sense_valid_ = false;
      if (!running_ || chance(s_.sense_gap)) return;
      Packet p;
      bool have = false;
      if (chance(s_.stale_chance)) have = chance(50) ? makeOldGenerationPacket(&p) : makeFreeSlotPacket(&p);
      int index = -1;
      if (!have) {
        index = pickPacket();
        if (index < 0) return;
        p = sense_queue_[size_t(index)];
      }
      bool completes = false;
      const int owner = classify(p, &completes);
      if (owner >= 0 && completes && completionBlocked(p)) return;
      if (index >= 0) sense_queue_.erase(sense_queue_.begin() + index);
      packet_ = p;
      packet_active_ = true;
      packet_beat_ = 0;
      packet_job_ = owner;
      packet_completes_ = completes;
      if (owner >= 0) job(owner).cw[size_t(p.cw)].bins.packetBegin();
    } else if (!sense_valid_ && chance(s_.sense_gap)) {
      return;
    }
    // The beat that completes a slot waits until the deadline is clear of ticks
    const bool last = packet_beat_ == packet_.beats - 1;
    if (last && packet_completes_ && !sensitiveAllowed()) {
      sense_valid_ = false;
      return;
    }
    if (!sense_valid_) {
      for (auto& word : sense_data_) word = randomWord(packet_.density);
    }
    sense_valid_ = true;
    if (last && packet_completes_) last_sensitive_ = cycle_;
  }

  void senseBeat() {
    if (packet_job_ >= 0) {
      Job& j = job(packet_job_);
      if (packet_beat_ < kSenseBeats) j.cw[size_t(packet_.cw)].bins.beat(packet_beat_, sense_data_.data());
    }
    const bool last = packet_beat_ == packet_.beats - 1;
    packet_beat_++;
    sense_valid_ = false;
    if (!last) return;
    packet_active_ = false;
    if (trace) {
      std::printf("trace %llu: packet end slot %d gen %d sense %d beats %d job %d taken-by %d completes %d\n",
                  static_cast<unsigned long long>(cycle_), packet_.slot, packet_.slot_gen, packet_.sense,
                  packet_.beats, packet_.job, packet_job_, int(packet_completes_));
    }
    if (packet_job_ < 0) {
      expect_stale_++;
      return;
    }
    Job& j = job(packet_job_);
    Codeword& w = j.cw[size_t(packet_.cw)];
    w.taken++;
    const bool index_bad = packet_.sense >= j.senses || ((w.indices >> packet_.sense) & 1);
    w.indices |= 1 << packet_.sense;
    if (packet_.beats != kSenseBeats || index_bad) {
      w.failed = true;
      expect_bad_++;
      expect_error_ctx_.push_back(j.ctx);
      matchErrors();
    }
    if (w.taken == j.senses) {
      w.complete = true;
      w.complete_cycle = cycle_;
      w.deadline = int((usec_now_ + uint32_t(cfg_dec_deadline_)) & 0xffff);
      w.starts_at_completion = llr_starts_;
      tc.check(w.bins.known() || w.failed, where() + "model bins known at completion");
    }
    bool all = true;
    for (int c = 0; c < kCodewords; c++)
      if ((j.mask >> c & 1) && !j.cw[size_t(c)].complete) all = false;
    if (all && j.phase == kSensing) {
      j.phase = kDecide;
      j.decide_cycle = kNever;
      j.phase_entry = cycle_;
    }
  }

  // TABLE WRITES BETWEEN JOBS OF A BANK
  void driveTables() {
    if (!s_.table_writes || tbl_pending_) return;
    for (int bank = 0; bank < 2; bank++) {
      if (!frozen_[bank]) {
        if (chance(1) && uniform(0, 999) < 5) frozen_[bank] = true;
        continue;
      }
      bool busy = false;
      for (int id : live_)
        if (job(id).bank == bank) busy = true;
      for (const auto& owned : jobs_) {
        const Job& j = *owned;
        if (j.bank == bank && j.released && j.late_open) busy = true;
      }
      if (busy) continue;
      // A few writes, one per cycle, then the bank opens again
      const int pt = uniform(0, 3);
      const int bin = uniform(0, 7);
      const uint32_t addr = chance(85) ? soft_ref::kLlrTableBase + uint32_t(4 * (pt * kBins + bin))
                                       : uint32_t(0x4000 + 4 * uniform(0, 0x7ff));
      const uint32_t data = uint32_t(rng_());
      tbl_pending_ = true;
      tbl_bank_ = bank;
      tbl_addr_ = addr;
      tbl_data_ = data;
      tables_.write(bank, addr, data);
      traceTable(bank, addr, data);
      clearRefined(bank, addr);
      if (chance(10)) frozen_[bank] = false;
      return;
    }
  }

  // AXI MEMORY
  bool readoutPending(int bank, int pt) {
    for (int id : live_) {
      const Job& j = job(id);
      if (j.bank != bank || j.pt != pt) continue;
      for (int c = 0; c < kCodewords; c++) {
        const Codeword& w = j.cw[size_t(c)];
        if ((j.mask >> c & 1) && w.complete && !w.failed && !w.read_out) return true;
      }
    }
    for (const auto& owned : jobs_) {
      const Job& j = *owned;
      if (j.bank == bank && j.pt == pt && j.released && j.late_open) return true;
    }
    if (llr_active_ && job(llr_job_).bank == bank && job(llr_job_).pt == pt) return true;
    if (packet_active_ && packet_job_ >= 0 && packet_completes_) {
      const Job& j = job(packet_job_);
      if (j.bank == bank && j.pt == pt) return true;
    }
    return false;
  }

  bool withheld(const RBeat& beat) {
    if (beat.job < 0) return false;
    const Job& j = job(beat.job);
    // A timed-out or released job drains only once the unit has dropped it
    if (j.plan == kPlanTimeout || j.plan == kPlanRelease) {
      if (j.stop_cycle == kNever || cycle_ < j.stop_cycle + kSpacing) return true;
    }
    if (beat.final_beat && j.stop_cycle == kNever && !j.error_delivered) {
      if (!sensitiveAllowed()) return true;
      if (readoutPending(j.bank, j.pt)) return true;
    }
    if (beat.resp != 0 && !sensitiveAllowed()) return true;
    return false;
  }

  void driveAxi() {
    if (r_valid_) return;
    if (rbeats_.empty()) return;
    const RBeat& head = rbeats_.front();
    if (head.ready_cycle > cycle_ || chance(s_.r_gap) || withheld(head)) return;
    r_beat_ = head;
    rbeats_.pop_front();
    r_valid_ = true;
  }

  void fillReadData() {
    if (r_beat_.job < 0) return;
    const Job& j = job(r_beat_.job);
    const Codeword& w = j.cw[size_t(r_beat_.cw)];
    for (int word = 0; word < 8; word++) {
      uint32_t value = 0;
      for (int bit = 0; bit < 32; bit++) {
        const size_t cell = size_t(r_beat_.line) * 256 + size_t(word * 32 + bit);
        if (cell < w.decoded.size() && w.decoded[cell]) value |= 1u << bit;
      }
      top_->axc0_rdata[word] = value;
    }
  }

  void readBeat() {
    r_valid_ = false;
    if (r_beat_.job < 0) return;
    Job& j = job(r_beat_.job);
    j.beats_returned++;
    if (r_beat_.resp != 0 && !j.error_delivered) {
      j.error_delivered = true;
      stat_errors_++;
      last_sensitive_ = cycle_;
      if (j.stop_cycle == kNever) {
        j.stop_cycle = cycle_;
        freeJobSlots(j, cycle_, kNever);
      }
    }
    if (r_beat_.final_beat && !j.error_delivered && j.stop_cycle == kNever) {
      last_sensitive_ = cycle_;
      table_pending_[size_t(j.bank)][size_t(j.pt)]++;
      j.table_pending = true;
      j.stop_cycle = cycle_;
      freeJobSlots(j, cycle_, kNever);
    }
  }

  void addressRead(uint64_t addr, int len, uint64_t first_valid) {
    const int beats = len + 1;
    for (auto it = all_refined_.rbegin(); it != all_refined_.rend(); ++it) {
      const int index = *it;
      Job& j = job(index);
      for (size_t b = 0; b < j.bursts.size(); b++) {
        if (j.bursts[b].addr != addr) continue;
        tc.check(j.bursts[b].beats == beats,
                 where() + "burst at " + soft_ref::hex(addr) + " has " + std::to_string(beats) +
                     " beats, expected " + std::to_string(j.bursts[b].beats));
        tc.check(!j.burst_issued[b], where() + "burst at " + soft_ref::hex(addr) + " read twice");
        const bool dropped = j.expired || j.released || j.error_delivered;
        tc.check(!dropped || first_valid <= j.stop_cycle + kSpacing,
                 where() + "burst at " + soft_ref::hex(addr) + " of ctx " + std::to_string(j.ctx) +
                     " first valid at cycle " + std::to_string(first_valid) + ", after its job was dropped at cycle " +
                     std::to_string(j.stop_cycle) + (j.expired ? " (timeout)" : j.released ? " (RELEASE)" : " (bus error)"));
        // Jobs are served in the order of their REFINE
        const bool queued = std::find(refine_queue_.begin(), refine_queue_.end(), index) != refine_queue_.end();
        for (int earlier : refine_queue_) {
          if (!queued) break;
          if (earlier == index) break;
          const Job& e = job(earlier);
          bool all_issued = true;
          for (bool issued : e.burst_issued) all_issued = all_issued && issued;
          tc.check(all_issued || e.stop_cycle <= first_valid + kSpacing || e.phase == kEnded,
                   where() + "burst of ctx " + std::to_string(j.ctx) + " (REFINE at cycle " +
                       std::to_string(j.refine_cycle) + ", first valid at " + std::to_string(first_valid) +
                       ") read before ctx " + std::to_string(e.ctx) + " whose REFINE came at cycle " +
                       std::to_string(e.refine_cycle));
        }
        j.burst_issued[b] = true;
        if (j.bursts[b].beats != kAxiBeats) cover_["burst cut at 4 KiB"]++;
        const int cw = int((addr - j.buf) / kCwBytes);
        const int first_line = int((addr - j.buf - uint64_t(cw) * kCwBytes) / 32);
        uint64_t ready = cycle_ + uint64_t(uniform(1, std::max(1, s_.r_latency)));
        if (!rbeats_.empty()) ready = std::max(ready, rbeats_.back().ready_cycle);
        for (int k = 0; k < j.bursts[b].beats && k < beats; k++) {
          RBeat beat;
          beat.job = index;
          beat.ready_cycle = ready;
          beat.cw = cw;
          beat.line = first_line + k;
          beat.last = k == std::min(beats, j.bursts[b].beats) - 1;
          beat.final_beat = false;
          const int ordinal = int(queuedBeats(j)) + k;
          beat.resp = ordinal == j.error_beat ? (chance(50) ? 2 : 3) : 0;
          rbeats_.push_back(beat);
        }
        markFinalBeat(j);
        return;
      }
    }
    tc.check(false, where() + "read of " + soft_ref::hex(addr) + " length " + std::to_string(beats) +
                        " lies outside every codeword the unit must refine");
    // Zero data keeps the unit going
    uint64_t ready = cycle_ + 1;
    if (!rbeats_.empty()) ready = std::max(ready, rbeats_.back().ready_cycle);
    for (int k = 0; k < beats; k++) {
      RBeat beat;
      beat.job = -1;
      beat.ready_cycle = ready;
      beat.last = k == beats - 1;
      rbeats_.push_back(beat);
    }
    for (const auto& owned : jobs_) {
      const Job& j = *owned;
      if (addr >= j.buf && addr < j.buf + 4 * uint64_t(kCwBytes)) {
        std::printf("  job %d ctx %d gen %d buf %s mask %x refine sent %d refine mask %x released %d phase %d "
                    "stop %lld RELEASE at %lld REFINE at %lld\n",
                    j.id, j.ctx, j.gen, soft_ref::hex(j.buf).c_str(), j.mask, int(j.refine_sent), j.refine_mask,
                    int(j.released), int(j.phase), static_cast<long long>(j.stop_cycle),
                    static_cast<long long>(j.release_cycle), static_cast<long long>(j.refine_cycle));
      }
    }
  }

  uint64_t queuedBeats(const Job& j) const {
    uint64_t count = uint64_t(j.beats_returned);
    for (const RBeat& beat : rbeats_)
      if (beat.job == j.id) count++;
    if (r_valid_ && r_beat_.job == j.id) count++;
    return count;
  }

  void markFinalBeat(Job& j) {
    if (int(queuedBeats(j)) != j.beats_expected) return;
    for (auto it = rbeats_.rbegin(); it != rbeats_.rend(); ++it) {
      if (it->job == j.id) {
        it->final_beat = true;
        return;
      }
    }
  }

  // OBSERVATION
  void observe() {
    tc.check(top_->s_sense_tready, where() + "s_sense_tready is high out of reset");
    if (sense_valid_ && top_->s_sense_tready) senseBeat();

    observeEvents();
    observeLlr();
    observeAxi();
    observePulses();

  }

  void observePulses() {
    if (top_->cnt_stale_sense) {
      seen_stale_++;
      if (trace) std::printf("trace %llu: stale pulse\n", static_cast<unsigned long long>(cycle_));
    }
    if (top_->cnt_bad_sense) seen_bad_++;
    if (top_->cnt_refine_timeout) seen_timeouts_++;
    if (top_->sense_error_valid) {
      seen_error_ctx_.push_back(int(top_->sense_error_ctx));
      matchErrors();
    }
    tc.check(seen_bad_ <= expect_bad_ + 1, where() + "BAD_SENSE counts ahead of the bad packets");
  }

  void matchErrors() {
    while (!seen_error_ctx_.empty() && !expect_error_ctx_.empty()) {
      tc.check(seen_error_ctx_.front() == expect_error_ctx_.front(),
               where() + "sense-error context " + std::to_string(seen_error_ctx_.front()) + ", expected " +
                   std::to_string(expect_error_ctx_.front()));
      seen_error_ctx_.pop_front();
      expect_error_ctx_.pop_front();
    }
    tc.check(seen_error_ctx_.size() <= 1, where() + "sense-error event without a bad packet");
  }

  // Events on sfev
  void observeEvents() {
    const bool valid = top_->sfev_valid;
    const uint64_t payload[4] = {uint64_t(top_->sfev_ctx) | uint64_t(top_->sfev_gen) << 9 |
                                     uint64_t(top_->sfev_kind) << 13,
                                 uint64_t(top_->sfev_slots) | uint64_t(top_->sfev_slot_gens) << 12,
                                 uint64_t(top_->sfev_failed) | uint64_t(top_->sfev_deadline) << 4,
                                 uint64_t(top_->sfev_senses)};
    if (sfev_prev_hold_) {
      tc.check(valid, where() + "sfev_valid dropped before ready");
      bool same = true;
      for (int i = 0; i < 4; i++) same = same && payload[i] == sfev_prev_payload_[i];
      tc.check(same, where() + "sfev payload changed before ready");
    }
    sfev_prev_hold_ = valid && !sfev_ready_;
    for (int i = 0; i < 4; i++) sfev_prev_payload_[i] = payload[i];
    if (!valid || !sfev_ready_) return;

    const int ctx = int(top_->sfev_ctx);
    const int gen = int(top_->sfev_gen);
    const int kind = int(top_->sfev_kind);
    Job* found = nullptr;
    for (auto it = jobs_.rbegin(); it != jobs_.rend(); ++it) {
      if ((*it)->ctx == ctx && (*it)->gen == gen) {
        found = it->get();
        break;
      }
    }
    if (!tc.check(found != nullptr, where() + "event kind " + std::to_string(kind) + " for unknown ctx " +
                                        std::to_string(ctx) + " gen " + std::to_string(gen)))
      return;
    Job& j = *found;
    if (kind == soft_ref::kGrant) {
      grantEvent(j);
    } else if (kind == soft_ref::kReadout) {
      readoutEvent(j);
    } else if (kind == soft_ref::kReleased) {
      releasedEvent(j);
    } else {
      tc.check(false, where() + "event of unknown kind " + std::to_string(kind));
    }
  }

  void grantEvent(Job& j) {
    stat_grants_++;
    if (!tc.check(j.phase == kWaiting && !j.released,
                  where() + "GRANT for ctx " + std::to_string(j.ctx) + " that does not wait"))
      return;
    if (!tc.check(!wait_list_.empty() && wait_list_.front() == j.id,
                  where() + "GRANT for ctx " + std::to_string(j.ctx) + " overtakes an older waiting job"))
      return;
    std::vector<int> slots;
    const unsigned slot_field = top_->sfev_slots;
    const unsigned gen_field = top_->sfev_slot_gens;
    for (int c = 0; c < kCodewords; c++)
      if (j.mask >> c & 1) slots.push_back(int(slot_field >> (3 * c) & 7));
    uint64_t decision = 0;
    std::string why;
    const uint64_t earliest = std::max(j.ask_cycle, last_grant_decision_);
    if (!tc.check(pool_.checkGrant(slots, earliest, cycle_, &decision, &why),
                  where() + "GRANT for ctx " + std::to_string(j.ctx) + " slots " + soft_ref::hex(slot_field) +
                      " mask " + std::to_string(j.mask) + ": " + why)) {
      dumpSlots();
      return;
    }
    last_grant_decision_ = decision;
    if (cycle_ > j.ask_cycle + 100) cover_["grant after a wait"]++;
    if (slots.size() == 4) cover_["grant of four slots"]++;
    tc.check(int(top_->sfev_senses) == cfg_senses_,
             where() + "GRANT sense count " + std::to_string(int(top_->sfev_senses)) + ", expected " +
                 std::to_string(cfg_senses_));
    wait_list_.pop_front();
    j.senses = cfg_senses_;
    size_t k = 0;
    for (int c = 0; c < kCodewords; c++) {
      if (!(j.mask >> c & 1)) continue;
      Codeword& w = j.cw[size_t(c)];
      w.slot = slots[k++];
      w.slot_gen = pool_[w.slot].gen;
      tc.check(int(gen_field >> (4 * c) & 15) == w.slot_gen,
               where() + "GRANT slot " + std::to_string(w.slot) + " generation " +
                   std::to_string(gen_field >> (4 * c) & 15) + ", expected " + std::to_string(w.slot_gen));
      pool_.hold(w.slot, j.id);
      w.bins.start(kCwBits);
    }
    j.phase = kSensing;
    j.phase_entry = cycle_;
    planPackets(j);
  }

  void dumpSlots() {
    for (int s = 0; s < kSlots; s++) {
      std::printf("  slot %d holder %d gen %d maybe_free %lld surely_free %lld\n", s, pool_[s].holder,
                  pool_[s].gen, static_cast<long long>(pool_[s].maybe_free),
                  static_cast<long long>(pool_[s].surely_free));
    }
  }

  void readoutEvent(Job& j) {
    stat_readouts_++;
    tc.check(!j.readout_event, where() + "second READOUT for ctx " + std::to_string(j.ctx));
    j.readout_event = true;
    int failed = 0;
    uint64_t last_cycle = 0;
    int deadline = 0;
    bool all = true;
    for (int c = 0; c < kCodewords; c++) {
      if (!(j.mask >> c & 1)) continue;
      const Codeword& w = j.cw[size_t(c)];
      if (!w.complete) all = false;
      if (w.failed) failed |= 1 << c;
      if (w.complete && w.complete_cycle >= last_cycle) {
        last_cycle = w.complete_cycle;
        deadline = w.deadline;
      }
    }
    if (!tc.check(all && (j.phase == kDecide || j.released),
                  where() + "READOUT for ctx " + std::to_string(j.ctx) + " before every slot has its senses"))
      return;
    if (j.released) {
      tc.check(last_cycle < j.release_cycle,
               where() + "READOUT for ctx " + std::to_string(j.ctx) + " after its RELEASE");
    }
    tc.check(int(top_->sfev_failed) == failed,
             where() + "READOUT failed mask " + std::to_string(int(top_->sfev_failed)) + ", expected " +
                 std::to_string(failed));
    tc.check(int(top_->sfev_deadline) == deadline,
             where() + "READOUT deadline " + std::to_string(int(top_->sfev_deadline)) + ", expected " +
                 std::to_string(deadline));
    maybeReadyToDecide(j);
  }

  void maybeReadyToDecide(Job& j) {
    if (j.released || j.phase != kDecide || !j.readout_event) return;
    for (int c = 0; c < kCodewords; c++) {
      const Codeword& w = j.cw[size_t(c)];
      if ((j.mask >> c & 1) && !w.failed && !w.read_out) return;
    }
    j.decide_cycle = cycle_ + uint64_t(uniform(1, 60));
  }

  void releasedEvent(Job& j) {
    if (!tc.check(j.refine_sent && !j.released && j.phase == kRefining,
                  where() + "RELEASED for ctx " + std::to_string(j.ctx) + " that is not refining"))
      return;
    if (j.refine_mask != 0 && !j.expired && !j.error_delivered && !j.ambiguous) {
      tc.check(j.beats_returned == j.beats_expected,
               where() + "RELEASED for ctx " + std::to_string(j.ctx) + " before its read-back ended (" +
                   std::to_string(j.beats_returned) + " of " + std::to_string(j.beats_expected) + " beats)");
    }
    if (j.plan == kPlanTimeout && !j.expired && !j.ambiguous) {
      tc.check(false, where() + "RELEASED for ctx " + std::to_string(j.ctx) + " before its refinement timeout");
    }
    // Table write
    if (j.refine_mask != 0 && !j.expired && !j.error_delivered) {
      stat_table_writes_++;
      const auto old_row = tables_.row(j.bank, j.pt);
      const auto new_row = soft_ref::refineEntries(old_row, j.counts);
      if (trace) {
        std::printf("trace %llu: RELEASED ctx %d bank %d pt %d refined cws %x ambiguous %d, REFINE at %llu, last beat at %llu\n",
                    static_cast<unsigned long long>(cycle_), j.ctx, j.bank, j.pt, j.refine_mask, int(j.ambiguous),
                    static_cast<unsigned long long>(j.refine_cycle), static_cast<unsigned long long>(j.stop_cycle));
        for (int bin = 0; bin < kBins; bin++) {
          std::printf("trace   bin %d cells %llu ones %llu est %d old %d new %d\n", bin,
                      static_cast<unsigned long long>(j.counts.cells[size_t(bin)]),
                      static_cast<unsigned long long>(j.counts.ones[size_t(bin)]),
                      j.counts.cells[size_t(bin)] ? soft_ref::estimate(j.counts.cells[size_t(bin)], j.counts.ones[size_t(bin)]) : 0,
                      old_row[size_t(bin)], new_row[size_t(bin)]);
        }
      }
      for (int bin = 0; bin < kBins; bin++) {
        if (j.counts.cells[size_t(bin)] == 0) continue;
        if (j.ambiguous || !tables_.known(j.bank, j.pt, bin)) {
          tables_.setUnknown(j.bank, j.pt, bin);
        } else {
          if (new_row[size_t(bin)] != old_row[size_t(bin)]) refined_[j.bank][j.pt][bin] = true;
          tables_.set(j.bank, j.pt, bin, new_row[size_t(bin)]);
        }
      }
    }
    if (j.table_pending) table_pending_[size_t(j.bank)][size_t(j.pt)]--;
    j.table_pending = false;
    if (!j.slots_freed) freeJobSlots(j, j.refine_cycle, kNever);
    settleJobSlots(j, cycle_ + 1);
    refine_queue_.erase(std::remove(refine_queue_.begin(), refine_queue_.end(), j.id), refine_queue_.end());
    endJob(j);
  }

  // LLR packets
  void observeLlr() {
    const bool valid = top_->m_llr_tvalid;
    uint32_t data[8];
    uint32_t user[3];
    for (int i = 0; i < 8; i++) data[i] = top_->m_llr_tdata[i];
    for (int i = 0; i < 3; i++) user[i] = top_->m_llr_tuser[i];
    const bool last = top_->m_llr_tlast;
    if (llr_prev_hold_) {
      tc.check(valid, where() + "m_llr_tvalid dropped before ready");
      bool same = last == llr_prev_last_;
      for (int i = 0; i < 8; i++) same = same && data[i] == llr_prev_data_[i];
      for (int i = 0; i < 3; i++) same = same && user[i] == llr_prev_user_[i];
      tc.check(same, where() + "m_llr beat changed before ready");
    }
    llr_prev_hold_ = valid && !llr_ready_;
    for (int i = 0; i < 8; i++) llr_prev_data_[i] = data[i];
    for (int i = 0; i < 3; i++) llr_prev_user_[i] = user[i];
    llr_prev_last_ = last;

    if (llr_active_ && llr_ready_) {
      tc.check(valid, where() + "gap in an m_llr packet while m_llr is ready");
    }
    if (!valid && llr_ready_) {
      llr_idle_ready_++;
      if (llr_idle_ready_ >= 64) closeLate();
    }
    if (!valid || !llr_ready_) return;
    llr_idle_ready_ = 0;
    if (llr_skip_) {
      if (last) llr_skip_ = false;
      return;
    }

    if (!llr_active_) {
      if (!startLlrPacket(user)) {
        llr_skip_ = !last;
        return;
      }
    } else {
      tc.check(user[0] == llr_user_[0] && user[1] == llr_user_[1] && user[2] == llr_user_[2],
               where() + "m_llr TUSER changed inside a packet");
    }
    Job& j = job(llr_job_);
    const Codeword& w = j.cw[size_t(llr_cw_)];
    const auto& bins = w.bins.bins();
    for (int k = 0; k < 64 && !llr_bad_reported_; k++) {
      const int bin = bins[size_t(llr_beat_) * 64 + size_t(k)] & 7;
      const int seen = soft_ref::signExtend4(data[k / 8] >> (4 * (k % 8)));
      if (!tables_.known(j.bank, j.pt, bin)) {
        tables_.set(j.bank, j.pt, bin, seen);
        continue;
      }
      const int expected = tables_.value(j.bank, j.pt, bin);
      if (refined_[j.bank][j.pt][bin] && seen == expected) {
        refined_[j.bank][j.pt][bin] = false;
        stat_refined_seen_++;
      }
      if (!tc.check(seen == expected,
                    where() + "LLR of cell " + std::to_string(llr_beat_ * 64 + k) + " of ctx " +
                        std::to_string(j.ctx) + " cw " + std::to_string(llr_cw_) + " bank " +
                        std::to_string(j.bank) + " pt " + std::to_string(j.pt) + " bin " + std::to_string(bin) +
                        " is " + std::to_string(seen) + ", expected " + std::to_string(expected)))
        llr_bad_reported_ = true;
    }
    const bool expect_last = llr_beat_ == kLlrBeats - 1;
    tc.check(last == expect_last, where() + "m_llr TLAST at beat " + std::to_string(llr_beat_) + " of " +
                                      std::to_string(kLlrBeats));
    llr_beat_++;
    if (expect_last || last) endLlrPacket();
  }

  bool startLlrPacket(const uint32_t* user) {
    const uint64_t low = uint64_t(user[0]) | uint64_t(user[1]) << 32;
    const int ctx = int(low & 0x1ff);
    const int gen = int(low >> 9 & 15);
    const int step = int(low >> 13 & 63);
    const int cw = int(low >> 19 & 3);
    const int deadline = int(low >> 21 & 0xffff);
    const uint64_t buf = (low >> 37) | (uint64_t(user[2]) << 27);
    const uint64_t buf48 = buf & ((uint64_t(1) << 48) - 1);
    const uint32_t high_bits = user[2] >> 21;
    Job* found = nullptr;
    for (auto it = jobs_.rbegin(); it != jobs_.rend(); ++it) {
      if ((*it)->ctx == ctx && (*it)->gen == gen) {
        found = it->get();
        break;
      }
    }
    const std::string id = "ctx " + std::to_string(ctx) + " gen " + std::to_string(gen) + " cw " + std::to_string(cw);
    if (!tc.check(found != nullptr && (found->mask >> cw & 1) && found->senses > 0,
                  where() + "m_llr packet for " + id + " that holds no slot"))
      return false;
    Job& j = *found;
    Codeword& w = j.cw[size_t(cw)];
    bool ok = tc.check(w.complete && w.complete_cycle < cycle_ && !w.failed && !w.read_out,
                       where() + "m_llr packet for " + id + " whose slot is not ready, failed or read out");
    if (j.released) {
      ok = ok && tc.check(j.late_open && w.complete_cycle < j.release_cycle && j.late_packets == 0,
                          where() + "m_llr packet for " + id + " that was released before its readout");
      j.late_packets++;
      stat_late_++;
    }
    tc.check(step == j.step, where() + "m_llr step " + std::to_string(step) + " for " + id);
    tc.check(deadline == w.deadline, where() + "m_llr deadline " + std::to_string(deadline) + ", expected " +
                                         std::to_string(w.deadline) + " for " + id);
    tc.check(buf48 == j.buf + uint64_t(cw) * kCwBytes,
             where() + "m_llr buffer address " + soft_ref::hex(buf48) + " for " + id);
    tc.check(high_bits == 0, where() + "m_llr TUSER bits [95:85] not zero");
    if (!ok) return false;
    // Round robin among ready slots: every other slot is served at most once ahead of this
    // one, and one more packet may have been chosen before this slot was seen ready.
    const uint64_t ahead = llr_starts_ - w.starts_at_completion;
    tc.check(ahead <= uint64_t(kSlots), where() + "m_llr packet for " + id + " waited behind " +
                                            std::to_string(ahead) + " other packets");
    llr_starts_++;
    // The memory model holds a job's last R beat until no readout of its table row is pending
    tc.check(table_pending_[size_t(j.bank)][size_t(j.pt)] == 0, where() + "bench: readout during a table write window");
    if (trace) {
      std::printf("trace %llu: readout ctx %d cw %d bank %d pt %d slot %d\n", static_cast<unsigned long long>(cycle_),
                  j.ctx, cw, j.bank, j.pt, w.slot);
    }
    llr_active_ = true;
    llr_job_ = j.id;
    llr_cw_ = cw;
    llr_beat_ = 0;
    llr_bad_reported_ = false;
    llr_late_ = j.released;
    llr_user_[0] = user[0];
    llr_user_[1] = user[1];
    llr_user_[2] = user[2];
    // A released job's late packet must be the first to start after its release
    closeLateExcept(j.id);
    return true;
  }

  void endLlrPacket() {
    llr_active_ = false;
    Job& j = job(llr_job_);
    Codeword& w = j.cw[size_t(llr_cw_)];
    w.read_out = true;
    if (j.released) {
      if (pool_[w.slot].holder < 0 && pool_[w.slot].surely_free == kNever) pool_.settle(w.slot, cycle_ + kReleaseLatency);
      if (llr_late_) j.late_open = false;
      if (!j.late_open && j.phase != kEnded) endJob(j);
      return;
    }
    maybeReadyToDecide(j);
  }

  void closeLateExcept(int keep) {
    for (const auto& owned : jobs_) {
      Job& j = *owned;
      if (j.id == keep || !j.released || !j.late_open) continue;
      if (j.release_cycle >= cycle_) continue;
      j.late_open = false;
      if (j.phase != kEnded) endJob(j);
    }
  }

  void closeLate() { closeLateExcept(-1); }

  // AXI reads
  void observeAxi() {
    const bool valid = top_->axc0_arvalid;
    const uint64_t addr = top_->axc0_araddr;
    const int len = int(top_->axc0_arlen);
    if (ar_prev_hold_) {
      tc.check(valid, where() + "axc0_arvalid dropped before ready");
      tc.check(addr == ar_prev_addr_ && len == ar_prev_len_, where() + "AR payload changed before ready");
    }
    if (valid && ar_first_valid_ == kNever) ar_first_valid_ = cycle_;
    ar_prev_hold_ = valid && !ar_ready_;
    ar_prev_addr_ = addr;
    ar_prev_len_ = len;
    if (valid && ar_ready_) {
      addressRead(addr, len, ar_first_valid_);
      ar_first_valid_ = kNever;
    }
    if (r_valid_) {
      if (top_->axc0_rready) {
        readBeat();
      }
    }
  }

  // END OF ROUND
  void settle(int cycles) {
    const int llr = s_.llr_ready;
    const int sfev = s_.sfev_ready;
    s_.llr_ready = 100;
    s_.sfev_ready = 100;
    for (int i = 0; i < cycles; i++) {
      step();
      // A read of a dropped job may still be waiting for AR ready, and is checked when taken
      tc.check(!top_->sfev_valid, where() + "sfev_valid with every job ended");
      tc.check(!top_->m_llr_tvalid, where() + "m_llr_tvalid with every job ended");
      if (top_->sfev_valid || top_->m_llr_tvalid) break;
    }
    s_.llr_ready = llr;
    s_.sfev_ready = sfev;
  }

  void checkTotals(const std::string& name) {
    tc.check(seen_stale_ == expect_stale_, name + ": STALE_SENSE pulses " + std::to_string(seen_stale_) +
                                               ", expected " + std::to_string(expect_stale_));
    tc.check(seen_bad_ == expect_bad_, name + ": BAD_SENSE pulses " + std::to_string(seen_bad_) + ", expected " +
                                           std::to_string(expect_bad_));
    tc.check(seen_error_ctx_.empty() && expect_error_ctx_.empty(),
             name + ": sense-error events match the bad packets");
    tc.check(seen_timeouts_ >= expect_timeouts_min_ && seen_timeouts_ <= expect_timeouts_max_,
             name + ": REFINE_TIMEOUT pulses " + std::to_string(seen_timeouts_) + ", expected " +
                 std::to_string(expect_timeouts_min_) + " to " + std::to_string(expect_timeouts_max_));
    expect_timeouts_min_ = expect_timeouts_max_ = seen_timeouts_;
    expect_stale_ = seen_stale_;
    expect_bad_ = seen_bad_;
  }
};

Settings randomSettings(Bench& b, int jobs, bool full, int round) {
  Settings s;
  s.jobs = jobs;
  s.max_live = b.uniform(1, 10);
  s.senses = b.uniform(1, 5);
  s.refine = b.uniform(0, 9) != 0;
  s.toggle_refine = b.uniform(0, 3) == 0;
  s.vary_senses = b.uniform(0, 1) == 0;
  const bool short_timeout = round % 3 == 1;
  s.refine_timeout = short_timeout ? b.uniform(0, full ? 150 : 30) : b.uniform(3000, 20000);
  s.dec_deadline = b.uniform(0, 65535);
  s.llr_ready = b.uniform(0, 2) == 0 ? 100 : b.uniform(20, 95);
  s.sfev_ready = b.uniform(0, 2) == 0 ? 100 : b.uniform(10, 95);
  s.ar_ready = b.uniform(0, 1) == 0 ? 100 : b.uniform(10, 95);
  s.r_gap = b.uniform(0, 1) == 0 ? 0 : b.uniform(5, 70);
  s.r_latency = b.uniform(1, 80);
  s.sense_gap = b.uniform(0, 1) == 0 ? 0 : b.uniform(5, 60);
  s.stale_chance = b.uniform(0, 8);
  s.bad_chance = b.uniform(0, 6);
  s.release_chance = b.uniform(0, 30);
  s.plan_timeout = short_timeout ? b.uniform(5, 25) : 0;
  s.plan_release = b.uniform(3, 15);
  s.plan_error = b.uniform(3, 15);
  s.tick_min = b.uniform(3 * int(kSpacing), 40);
  s.tick_max = s.tick_min + b.uniform(0, 40);
  if (b.uniform(0, 3) == 0) s.reset_at = b.uniform(500, full ? 60000 : 8000);
  return s;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  int jobs = 40;
  int rounds = 8;
  for (int i = 1; i + 1 < argc; i++) {
    const std::string arg = argv[i];
    if (arg == "--seed") seed = std::strtoull(argv[i + 1], nullptr, 10);
    if (arg == "--jobs") jobs = std::atoi(argv[i + 1]);
    if (arg == "--rounds") rounds = std::atoi(argv[i + 1]);
  }
  const bool trace = argc > 1 && std::string(argv[argc - 1]) == "--trace";
  std::printf("soft_check: CW_BITS %d, seed %llu, %d rounds of %d jobs\n", kCwBits,
              static_cast<unsigned long long>(seed), rounds, jobs);
  Bench b(argc, argv, seed);
  b.trace = trace;
  b.reset(5);
  b.loadTables();

  for (int round = 0; round < rounds; round++) {
    Settings s = randomSettings(b, jobs, kCwBits >= 8192, round);
    if (round == 0) {
      // Plain traffic first: every path ready, long timeout
      s = Settings{};
      s.jobs = jobs;
    }
    b.run(s, "round " + std::to_string(round));
    if (round % 3 == 2) {
      b.reset(5);
      b.loadTables();
    }
  }
  for (const char* point : {"sense order shuffled", "sense index repeated", "sense index out of range"}) {
    b.tc.check(b.covered(point) > 0, std::string("cover point ") + point + " hit");
  }
  return b.tc.finish();
}
