#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <numeric>
#include <random>
#include <string>
#include <vector>

#include "Vrrm_jobs.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

// ENCODINGS FROM THE SPECIFICATION
constexpr int kTagSpan = 256;
constexpr int kMemberContexts = 16;
constexpr int kUsecBits = 20;
constexpr uint32_t kUsecMask = (1u << kUsecBits) - 1;
constexpr int kDecodeGuard = 2;
constexpr int kDrainMargin = 2;
constexpr uint32_t kPortMask = 0xFFFF;
constexpr int kKindRead = 0;
constexpr int kKindAbort = 1;
constexpr int kTimerDeadline = 0;
constexpr int kTimerDecode = 1;
constexpr int kStatusAborted = 4;
constexpr int kStatusDeadline = 7;
constexpr int kGroupSlots = 128;
constexpr int kGroupMembers = 4;
constexpr int kCloseDelay = 3;  // a member's lookup result follows its handshake by 3 cycles

struct Bits {
  uint32_t w[4] = {0, 0, 0, 0};
  void set(int lsb, int width, uint64_t value) {
    for (int i = 0; i < width; i++) {
      int b = lsb + i;
      uint32_t bit = (value >> i) & 1u;
      w[b / 32] = (w[b / 32] & ~(1u << (b % 32))) | (bit << (b % 32));
    }
  }
  uint64_t get(int lsb, int width) const {
    uint64_t value = 0;
    for (int i = 0; i < width; i++) {
      int b = lsb + i;
      value |= static_cast<uint64_t>((w[b / 32] >> (b % 32)) & 1u) << i;
    }
    return value;
  }
  bool operator==(const Bits& other) const {
    return std::memcmp(w, other.w, sizeof(w)) == 0;
  }
  std::string hex() const {
    char text[48];
    std::snprintf(text, sizeof(text), "%08x_%08x_%08x_%08x", w[3], w[2], w[1], w[0]);
    return text;
  }
};

template <typename Wide>
Bits from_wide(const Wide& wide, int words) {
  Bits bits;
  for (int i = 0; i < words; i++) bits.w[i] = wide[i];
  return bits;
}

template <typename Wide>
void to_wide(Wide& wide, const Bits& bits, int words) {
  for (int i = 0; i < words; i++) wide[i] = bits.w[i];
}

// Request fields as the FTL writes them.
struct Request {
  int tag = 0;
  int kind = kKindRead;
  int host = 1;
  int die = 0;
  int plane = 0;
  int pt = 0;
  int cwmask = 0xF;
  int block = 0;
  int wl = 0;
  int budget = 0;
  uint64_t buffer = 0;

  Bits encode() const {
    Bits bits;
    bits.set(0, 8, tag);
    bits.set(8, 2, kind);
    bits.set(10, 1, host);
    bits.set(16, 7, die);
    bits.set(24, 2, plane);
    bits.set(26, 2, pt);
    bits.set(28, 4, cwmask);
    bits.set(32, 14, block);
    bits.set(48, 10, wl);
    bits.set(64, 16, budget);
    bits.set(80, 48, buffer);
    return bits;
  }
};

struct Config {
  int zone0 = 100;
  int zone1 = 400;
  int zone2 = 800;
  int wl_last = 1000;
  int interp_enable = 1;
  int interp_edge = 0;
  int min_conf = 5;
  int temp_enable = 1;
  int temp_ref = 40;  // signed degrees C
  int time_budget = 200;
  int dec_deadline = 20;
  int drain_span = 20;
  int bank = 0;
  int plane_independent = 0;
  int plane_gap = 16;
};

int zone_of(int wl, const Config& cfg) {
  if (wl >= cfg.zone2) return 3;
  if (wl >= cfg.zone1) return 2;
  if (wl >= cfg.zone0) return 1;
  return 0;
}

// Register values after reset, from the register table.
Config reset_config() {
  Config cfg;
  cfg.zone0 = 192;
  cfg.zone1 = 384;
  cfg.zone2 = 576;
  cfg.wl_last = 1023;
  cfg.interp_enable = 0;
  cfg.interp_edge = 0;
  cfg.min_conf = 2;
  cfg.temp_enable = 0;
  cfg.temp_ref = 25;
  return cfg;
}

// WORDLINE INTERPOLATION REFERENCE
// Zones, centres and the neighbour as the interface specification defines them
// under Wordline interpolation, in plain integer arithmetic: the zone on the
// read's own side when it pairs, else with the edge bit the zone on its other
// side, from which the read extrapolates.
struct Neighbour {
  bool valid = false;
  int zone = 0;
  int weight = 0;
  bool extrap = false;
  bool operator==(const Neighbour& other) const {
    return valid == other.valid &&
           (!valid || (zone == other.zone && weight == other.weight && extrap == other.extrap));
  }
};

int floor_half(int value) { return value >= 0 ? value / 2 : -((1 - value) / 2); }

struct Zones {
  int first[4];
  int last[4];
  int centre[4];
  bool empty[4];
};

Zones zones_of(const Config& cfg) {
  Zones g;
  const int first[4] = {0, cfg.zone0, cfg.zone1, cfg.zone2};
  const int last[4] = {cfg.zone0 - 1, cfg.zone1 - 1, cfg.zone2 - 1, cfg.wl_last};
  for (int z = 0; z < 4; z++) {
    g.first[z] = first[z];
    g.last[z] = last[z];
    g.empty[z] = last[z] < first[z];
    g.centre[z] = floor_half(first[z] + last[z]);
  }
  return g;
}

bool pairs_with(const Zones& g, int z, int m) {
  if (m < 0 || m > 3) return false;
  if (g.empty[z] || g.empty[m]) return false;
  return std::abs(g.centre[m] - g.centre[z]) != 0;
}

Neighbour neighbour_of(int wl, const Config& cfg) {
  const Zones g = zones_of(cfg);
  Neighbour n;
  const int z = zone_of(wl, cfg);
  if (!cfg.interp_enable || wl == g.centre[z] || g.empty[z]) return n;
  const int own = wl < g.centre[z] ? z - 1 : z + 1;
  const int other = wl < g.centre[z] ? z + 1 : z - 1;
  if (pairs_with(g, z, own)) {
    n.zone = own;
  } else if (cfg.interp_edge && pairs_with(g, z, other)) {
    n.zone = other;
    n.extrap = true;
  } else {
    return n;
  }
  const int distance = std::abs(g.centre[n.zone] - g.centre[z]);
  const int offset = std::abs(wl - g.centre[z]);
  n.valid = true;
  n.weight = std::min(15, 16 * offset / distance);
  return n;
}

// Everything a request takes from the register state.
struct Lookup {
  int zone = 0;
  Neighbour nbr;
  int min_conf = 0;
  bool operator==(const Lookup& other) const {
    return zone == other.zone && nbr == other.nbr && min_conf == other.min_conf;
  }
};

Lookup lookup_of(int wl, const Config& cfg) {
  Lookup l;
  l.zone = zone_of(wl, cfg);
  l.nbr = neighbour_of(wl, cfg);
  l.min_conf = cfg.min_conf;
  return l;
}

// TEMPERATURE REFERENCE
// The lookup carries T_die - T_ref of the request's die, both signed bytes, or 0
// with compensation disabled.
int signed_byte(int value) { return static_cast<int8_t>(static_cast<uint8_t>(value & 0xFF)); }

int temp_delta_of(int die_temp, int enable, int ref) {
  return enable ? signed_byte(die_temp) - signed_byte(ref) : 0;
}

int signed_delta(uint32_t port) {
  const int value = static_cast<int>(port & 0x1FF);
  return value >= 0x100 ? value - 0x200 : value;
}

// Cache levels of an update record, signed bytes, level L at bits 8L to 8L + 7.
constexpr int kLevels = 15;

Bits level_bits(const int (&levels)[kLevels]) {
  Bits bits;
  for (int level = 0; level < kLevels; level++) bits.set(8 * level, 8, static_cast<uint8_t>(levels[level]));
  return bits;
}

struct Completion {
  int ctx = 0;
  int gen = 0;
  int status = 0;
  int pass = 0;
  int method = 0;
  int hit = 0;
  int clamp = 0;
  int untrusted = 0;
  int reads = 0;
  int step = 0;
  int update = 0;
  int levels = 0;
  Bits offsets;
  int blkgen = 0;
  // from the allocating request
  int die = 0;
  int block = 0;
  int zone = 0;
  int pt = 0;
  int bank = 0;
};

struct Update {
  int die, block, zone, pt, levels, blkgen;
  Bits offsets;
};

struct Context {
  bool live = false;
  int gen = 0;
  Request req;
  int zone = 0;
  int bank = 0;
  uint32_t deadline = 0;
  bool deadline_fired = false;
  bool armed = false;
  uint32_t expiry = 0;  // decode deadline of the DATA_OUT plus the guard, 16 bits
  int step = 0;
  bool completing = false;
  uint64_t alloc_cycle = 0;
  uint64_t deadline_wait = 0;  // sweep cycles since the deadline became due
  uint64_t decode_wait = 0;
};

struct Options {
  uint32_t seed = 1;
  int cycles = 20000;
  bool lean = false;  // build without XOR member contexts
  int die_count = 128;
  int ctx_count = kTagSpan;  // host contexts the build was made with
  std::string coverage_file = "coverage.dat";
};

class Bench {
 public:
  explicit Bench(const Options& options)
      : options_(options),
        top_(new Vrrm_jobs),
        hosts_(options.ctx_count),
        total_(options.ctx_count + (options.lean ? 0 : kMemberContexts)) {
    ctx_.resize(total_);
  }

  ~Bench() { top_->final(); }

  // PHASES
  void run_all() {
    reset(4);
    phase("basic_read_complete", [&] { test_basic(); });
    phase("duplicate_and_bad_requests", [&] { test_duplicates(); });
    phase("tag_reuse_at_free", [&] { test_reuse_at_free(); });
    phase("random_traffic", [&] { test_random(options_.seed, options_.cycles, false); });
    phase("update_backpressure", [&] { test_update_backpressure(); });
    phase("deadline_events", [&] { test_deadlines(); });
    phase("decode_timeout_arm_disarm", [&] { test_decode_timeout(); });
    phase("decode_timeout_sent_deadline", [&] { test_decode_sent_deadline(); });
    phase("drain_arm_deadline", [&] { test_drain_deadline(); });
    phase("drain_arm_random", [&] { test_drain_random(); });
    phase("die_out_of_range", [&] { test_die_range(); });
    phase("tag_out_of_range", [&] { test_tag_range(); });
    phase("usec_wrap", [&] { test_usec_wrap(); });
    if (!options_.lean)
      phase("member_jobs", [&] { test_random(options_.seed + 7, options_.cycles / 2, true); });
    phase("admission_gating", [&] { test_admission(); });
    phase("reset_mid_traffic", [&] { test_reset_mid_traffic(); });
    phase("interp_register_writes", [&] { test_interp_writes(); });
    phase("interp_empty_zones", [&] { test_interp_empty_zones(); });
    phase("interp_weight_edges", [&] { test_interp_weight_edges(); });
    phase("extrap_register_writes", [&] { test_extrap_writes(); });
    phase("extrap_pair_choice", [&] { test_extrap_choice(); });
    phase("extrap_weight_edges", [&] { test_extrap_weight_edges(); });
    phase("temp_register_writes", [&] { test_temp_writes(false); });
    if (!options_.lean) phase("temp_member_requests", [&] { test_temp_writes(true); });
    phase("temp_extremes", [&] { test_temp_extremes(); });
    phase("update_record_levels", [&] { test_update_levels(); });
    phase("plane_packets", [&] { test_plane_packets(); });
    phase("plane_slot_exhaustion", [&] { test_plane_slots(); });
    phase("plane_reset_mid_packet", [&] { test_plane_reset(); });
    phase("plane_random_gap2", [&] { test_plane_random(2, 1); });
    phase("plane_random_gap0", [&] { test_plane_random(0, 1); });
    phase("plane_random_gap16", [&] { test_plane_random(16, 1); });
    phase("plane_random_die_wide", [&] { test_plane_random(2, 0); });
    std::printf("groups of 2, 3, 4: %llu %llu %llu, singles by reason:",
                static_cast<unsigned long long>(groups_closed_[2]),
                static_cast<unsigned long long>(groups_closed_[3]),
                static_cast<unsigned long long>(groups_closed_[4]));
    for (uint64_t count : singles_) std::printf(" %llu", static_cast<unsigned long long>(count));
    std::printf("\n");
    std::printf("%llu lookups with a neighbour\n", static_cast<unsigned long long>(neighbours_seen_));
    std::printf("%d passed, %d failed\n", passed_, failed_);
  }

  int failed() const { return failed_; }

 private:
  // CHECK REPORTING
  void error(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    errors_++;
    if (errors_ <= 20) {
      va_list args;
      va_start(args, format);
      std::printf("  cycle %llu: ", static_cast<unsigned long long>(cycle_));
      std::vprintf(format, args);
      std::printf("\n");
      va_end(args);
    }
  }

  template <typename Body>
  void phase(const char* name, Body body) {
    errors_ = 0;
    uint64_t start = cycle_;
    body();
    if (errors_ == 0) {
      passed_++;
      std::printf("PASS %s (%llu cycles, %llu jobs)\n", name,
                  static_cast<unsigned long long>(cycle_ - start),
                  static_cast<unsigned long long>(phase_jobs_));
    } else {
      failed_++;
      std::printf("FAIL %s (%d errors)\n", name, errors_);
    }
    phase_jobs_ = 0;
  }

  // STIMULUS STATE
  struct Pending {
    bool valid = false;
    Request req;
    int last = 1;
    int member_ctx = 0;
    uint32_t deadline = 0;  // a member read runs to its job's deadline
  };

  void set_idle_inputs() {
    top_->s_req_tvalid = 0;
    top_->mreq_valid = 0;
    top_->cmp_valid = 0;
    top_->arm_valid = 0;
  }

  void apply_inputs() {
    top_->rst_n = rst_n_;
    top_->cache_ready = cache_ready_;
    top_->first_room = first_room_;
    top_->m_cpl_tready = cpl_ready_;
    top_->xcpl_ready = xcpl_ready_;
    top_->upd_ready = upd_ready_;
    top_->tev_ready = tev_ready_;
    top_->abt_ready = abt_ready_;
    top_->cfg_zone0 = cfg_.zone0;
    top_->cfg_zone1 = cfg_.zone1;
    top_->cfg_zone2 = cfg_.zone2;
    top_->cfg_wl_last = cfg_.wl_last;
    top_->cfg_interp_enable = cfg_.interp_enable;
    top_->cfg_interp_edge = cfg_.interp_edge;
    top_->cfg_interp_min_conf = cfg_.min_conf;
    top_->cfg_temp_enable = cfg_.temp_enable;
    top_->cfg_temp_ref = static_cast<uint8_t>(cfg_.temp_ref);
    for (int word = 0; word < options_.die_count / 4; word++) {
      uint32_t packed = 0;
      for (int byte = 0; byte < 4; byte++)
        packed |= static_cast<uint32_t>(static_cast<uint8_t>(die_temp_[4 * word + byte])) << (8 * byte);
      top_->cfg_die_temp[word] = packed;
    }
    top_->cfg_time_budget = cfg_.time_budget;
    top_->active_bank = cfg_.bank;
    top_->usec_now = usec_;
    top_->cfg_drain_span = cfg_.drain_span;
    top_->cfg_plane_independent = cfg_.plane_independent;
    top_->cfg_plane_gap = cfg_.plane_gap;
    top_->grp_free_valid = free_drive_.valid;
    top_->grp_free_slot = free_drive_.slot;

    top_->s_req_tvalid = host_.valid;
    top_->s_req_tlast = host_.last;
    to_wide(top_->s_req_tdata, host_.req.encode(), 4);
    top_->mreq_valid = member_.valid;
    top_->mreq_ctx = member_.member_ctx;
    to_wide(top_->mreq_data, member_.req.encode(), 4);
    top_->mreq_deadline = member_.deadline;

    top_->cmp_valid = cmp_.has;
    const Completion& c = cmp_.record;
    top_->cmp_ctx = c.ctx;
    top_->cmp_gen = c.gen;
    top_->cmp_status = c.status;
    top_->cmp_pass = c.pass;
    top_->cmp_method = c.method;
    top_->cmp_hit = c.hit;
    top_->cmp_clamp = c.clamp;
    top_->cmp_untrusted = c.untrusted;
    top_->cmp_reads = c.reads;
    top_->cmp_step = c.step;
    top_->cmp_update = c.update;
    top_->cmp_upd_levels = c.levels;
    to_wide(top_->cmp_upd_offsets, c.offsets, 4);
    top_->cmp_upd_blkgen = c.blkgen;

    top_->arm_valid = arm_.has;
    top_->arm_ctx = arm_.ctx;
    top_->arm_step = arm_.step;
    top_->arm_on = arm_.on;
    top_->arm_drain = arm_.drain;
    top_->arm_deadline = arm_.deadline;
  }

  // One clock: settle the inputs, check and update the model, then the rising edge.
  void step() {
    plan_free();
    apply_inputs();
    top_->clk = 0;
    top_->eval();
    if (rst_n_) {
      observe();
    } else {
      observe_reset();
    }
    top_->clk = 1;
    top_->eval();
    cycle_++;
    history_.push_back({cfg_, !rst_n_});
    history_.pop_front();
    drain_base_ = (usec_ + static_cast<uint32_t>(cfg_.drain_span + kDrainMargin)) & kPortMask;
    if (usec_period_ > 0 && (cycle_ % usec_period_) == 0) usec_ = (usec_ + 1) & kUsecMask;
    cmp_.has = false;
    arm_.has = false;
    arm_.drain = false;
  }

  void reset(int cycles) {
    rst_n_ = 0;
    for (int& temp : die_temp_) temp = 25;
    host_.valid = false;
    member_.valid = false;
    for (int i = 0; i < cycles; i++) step();
    rst_n_ = 1;
    model_reset();
  }

  void model_reset() {
    for (auto& c : ctx_) c = Context();
    abt_queue_.clear();
    abt_staged_.clear();
    cpl_queue_.clear();
    upd_queue_.clear();
    completions_wanted_.clear();
    abort_events_.clear();
    timer_events_.clear();
    expect_ = Expect();
    tev_was_valid_ = false;
    tev_taken_last_ = false;
    cpl_shown_ = false;
    plane_reset_model();
  }

  // Every check of one cycle, in port order. The model holds the state before this edge.
  struct Expect {
    bool desc = false;
    int ctx = 0;
    int gen = 0;
    Bits data;
    bool requests = false;
    bool dup = false;
    bool bad = false;
    bool release = false;
    int release_bank = 0;
    bool completions = false;
    Lookup lookup;
    int delta = 0;
    bool grp = false;
    bool grp_new = false;  // a group opens, on a slot the design picks
    int grp_slot = 0;
    int grp_place = 0;
    bool single = false;
  };

  void observe_reset() {
    if (top_->s_req_tready) error("s_req_tready high in reset");
    if (top_->mreq_ready) error("mreq_ready high in reset");
    if (top_->m_cpl_tvalid) error("m_cpl_tvalid high in reset");
    if (top_->xcpl_valid) error("xcpl_valid high in reset");
  }

  void observe() {
    check_registered_outputs();
    Expect next;

    // A new timer event is judged against the state before this cycle's frees.
    bool hold = top_->tev_valid && !top_->tev_ready;
    if (top_->tev_valid && (!tev_was_valid_ || tev_taken_last_)) judge_timer_event();

    // ADMISSION
    // An abort taken now enters the queue a cycle later, so intake keeps two entries free.
    bool expect_base = cache_ready_ && first_room_ && abt_queue_.size() + 1 < static_cast<size_t>(total_);
    bool expect_member_ready = expect_base && !options_.lean;
    bool expect_host_ready = expect_base && !(member_.valid && !options_.lean);
    if (top_->s_req_tready != expect_host_ready)
      error("s_req_tready %d, model %d", top_->s_req_tready, expect_host_ready);
    if (top_->mreq_ready != expect_member_ready)
      error("mreq_ready %d, model %d", top_->mreq_ready, expect_member_ready);
    bool host_take = host_.valid && top_->s_req_tready;
    bool member_take = member_.valid && top_->mreq_ready;
    check_plane_busy(host_take, member_take);

    // ABORT QUEUE OUTPUT
    bool abt_take = false;
    if (top_->abt_valid != !abt_queue_.empty()) {
      error("abt_valid %d with %zu aborts queued in the model", top_->abt_valid, abt_queue_.size());
    } else if (top_->abt_valid) {
      const auto& head = abt_queue_.front();
      if (top_->abt_ctx != head.first || top_->abt_gen != head.second)
        error("abt ctx %d gen %d, model ctx %d gen %d", top_->abt_ctx, top_->abt_gen, head.first,
              head.second);
      abt_take = top_->abt_ready;
    }

    // REQUEST
    // Judged against the state at the handshake, before this cycle's frees. An abort
    // enters the queue a cycle later.
    std::vector<std::pair<int, int>> abt_taken;
    bool host_read_taken = false;
    if (host_take) {
      const Request& req = host_.req;
      host_read_taken = req.kind == kKindRead && req.die < options_.die_count && req.tag < hosts_ &&
                        !ctx_[req.tag].live;
    }
    packet_cycle(host_take, host_read_taken, host_.req, host_.last, next);
    if (host_take || member_take) {
      const Request& req = member_take ? member_.req : host_.req;
      int ctx = member_take ? member_.member_ctx : req.tag;
      bool in_range = member_take ? (ctx >= hosts_ && ctx < total_) : (ctx < hosts_);
      bool live = in_range && ctx_[ctx].live;
      bool read = req.kind == kKindRead && req.die < options_.die_count;
      if (read && in_range && !live) {
        allocate(ctx, req, next, member_take, member_.deadline);
        if (host_take) next.requests = true;
      } else if (read && in_range) {
        next.dup = true;
        dup_seen_++;
      } else if (req.kind == kKindAbort && live) {
        abt_taken.push_back({ctx, ctx_[ctx].gen});
        aborts_seen_++;
      } else {
        next.bad = true;
        bad_seen_++;
      }
      if (member_take) member_.valid = false;
      if (host_take) host_.valid = false;
    }

    // HOST COMPLETION
    if (top_->m_cpl_tvalid) {
      if (cpl_queue_.empty() || cpl_queue_.front().ctx >= hosts_) {
        error("m_cpl_tvalid with no host completion at the model queue head");
      } else {
        const Completion& head = cpl_queue_.front();
        Bits want = cpl_bits(head);
        Bits got = from_wide(top_->m_cpl_tdata, 4);
        if (!(want == got)) error("m_cpl_tdata %s, model %s", got.hex().c_str(), want.hex().c_str());
        if (head.update && !cpl_shown_ && !top_->upd_ready)
          error("update completion shown while upd_ready is low");
        if (head.update && top_->m_cpl_tready && !top_->upd_ready) late_updates_++;
        cpl_shown_ = !top_->m_cpl_tready;
        if (top_->m_cpl_tready) {
          if (head.update) {
            upd_queue_.push_back(Update{head.die, head.block, head.zone, head.pt, head.levels,
                                        head.blkgen, head.offsets});
            if (!top_->upd_valid) error("update completion taken without upd_valid in that cycle");
          }
          next.completions = true;
          free_context(head, next);
        }
      }
    } else {
      cpl_shown_ = false;
    }

    // MEMBER COMPLETION
    if (top_->xcpl_valid) {
      if (cpl_queue_.empty() || cpl_queue_.front().ctx < hosts_) {
        error("xcpl_valid with no member completion at the model queue head");
      } else {
        const Completion& head = cpl_queue_.front();
        if (top_->xcpl_ctx != head.ctx || top_->xcpl_gen != head.gen ||
            top_->xcpl_status != head.status || top_->xcpl_pass != head.pass)
          error("xcpl ctx %d gen %d status %d pass %d, model %d %d %d %d", top_->xcpl_ctx,
                top_->xcpl_gen, top_->xcpl_status, top_->xcpl_pass, head.ctx, head.gen,
                head.status, head.pass);
        if (top_->xcpl_ready) free_context(head, next);
      }
    }

    // CACHE UPDATE
    if (top_->upd_valid && top_->upd_ready) {
      if (upd_queue_.empty()) {
        error("upd handshake with no update due");
      } else {
        const Update& want = upd_queue_.front();
        Bits offsets = from_wide(top_->upd_offsets, 4);
        if (top_->upd_die != want.die || top_->upd_block != want.block ||
            top_->upd_zone != want.zone || top_->upd_pt != want.pt ||
            top_->upd_levels != want.levels || top_->upd_blkgen != want.blkgen ||
            !(offsets == want.offsets))
          error("upd die %d block %d zone %d pt %d levels %x blkgen %d, model %d %d %d %d %x %d",
                top_->upd_die, top_->upd_block, top_->upd_zone, top_->upd_pt, top_->upd_levels,
                top_->upd_blkgen, want.die, want.block, want.zone, want.pt, want.levels,
                want.blkgen);
        upd_queue_.pop_front();
        updates_seen_++;
        last_upd_offsets_ = offsets;
      }
    } else if (top_->upd_valid && upd_queue_.empty()) {
      error("upd_valid with no update due");
    }

    // TIMER EVENTS
    tev_was_valid_ = top_->tev_valid;
    tev_taken_last_ = top_->tev_valid && top_->tev_ready;
    if (tev_taken_last_) {
      timer_events_.push_back({top_->tev_ctx, top_->tev_gen, top_->tev_kind});
    }

    if (abt_take) {
      auto head = abt_queue_.front();
      abt_queue_.pop_front();
      abort_events_.push_back(head);
    }

    // POLICY INPUTS OF THIS CYCLE
    if (cmp_.has) {
      Context& c = ctx_[cmp_.record.ctx];
      if (!c.live || c.completing || c.gen != cmp_.record.gen) error("testbench completes a dead job");
      c.completing = true;
      cpl_queue_.push_back(cmp_.record);
    }
    if (arm_.has) {
      Context& c = ctx_[arm_.ctx];
      c.armed = arm_.on;
      c.decode_wait = 0;
      c.deadline_wait = 0;
      if (arm_.on) {
        // A drain arm runs against the time and drain span of the cycle before it.
        const uint32_t deadline = arm_.drain ? drain_base_ : arm_.deadline;
        c.expiry = (deadline + kDecodeGuard) & kPortMask;
        c.step = arm_.step;
      }
    }

    // SWEEP BOUND
    // Each context is visited once per pass of every context. A write to a context restarts
    // its count because the sweep drops the visit in flight.
    if (!hold) {
      uint64_t bound = static_cast<uint64_t>(total_) + 8;
      for (int i = 0; i < total_; i++) {
        Context& c = ctx_[i];
        if (!c.live) continue;
        if (deadline_past(c, usec_) && !c.deadline_fired) {
          if (++c.deadline_wait > bound) {
            error("deadline event missing for ctx %d", i);
            c.deadline_fired = true;
          }
        }
        if (c.armed && decode_late(c, usec_)) {
          // A due deadline goes first and delays the decode event by one pass.
          if (++c.decode_wait > 2 * bound) {
            error("decode timeout event missing for ctx %d", i);
            c.armed = false;
          }
        }
      }
    }

    for (const auto& abort : abt_staged_) abt_queue_.push_back(abort);
    abt_staged_ = abt_taken;
    observe_groups();
    expect_ = next;
  }

  // A request sees the register outputs of three cycles before, or the reset
  // values while any of those cycles was in reset.
  Config committed() const {
    for (const auto& entry : history_)
      if (entry.in_reset) return reset_config();
    return history_.front().cfg;
  }

  void check_registered_outputs() {
    const Expect& e = expect_;
    if (!e.desc && top_->lookup_nbr_valid) error("lookup_nbr_valid without lookup_valid");
    if (!e.desc && top_->lookup_extrap) error("lookup_extrap without lookup_valid");
    if (top_->desc_wr_valid != e.desc) error("desc_wr_valid %d, model %d", top_->desc_wr_valid, e.desc);
    if (top_->lookup_valid != e.desc) error("lookup_valid %d, model %d", top_->lookup_valid, e.desc);
    if (top_->bind_valid != e.desc) error("bind_valid %d, model %d", top_->bind_valid, e.desc);
    if (e.desc) {
      Bits got = from_wide(top_->desc_wr_data, 4);
      if (top_->desc_wr_ctx != e.ctx) error("desc_wr_ctx %d, model %d", top_->desc_wr_ctx, e.ctx);
      if (!(got == e.data)) error("desc_wr_data %s, model %s", got.hex().c_str(), e.data.hex().c_str());
      const Context& c = ctx_[e.ctx];
      if (top_->lookup_ctx != e.ctx || top_->lookup_gen != e.gen || top_->lookup_die != c.req.die ||
          top_->lookup_block != c.req.block || top_->lookup_zone != c.zone ||
          top_->lookup_pt != c.req.pt || top_->lookup_host != c.req.host ||
          top_->lookup_cwmask != c.req.cwmask)
        error("lookup fields differ for ctx %d", e.ctx);
      if (top_->bind_bank != c.bank) error("bind_bank %d, model %d", top_->bind_bank, c.bank);
      if (top_->lookup_bank != c.bank) error("lookup_bank %d, model %d", top_->lookup_bank, c.bank);
      const Neighbour& want = e.lookup.nbr;
      if (!neighbour_matches(want))
        error("wl %d zone %d: neighbour %d zone %d weight %d extrap %d, model %d zone %d "
              "weight %d extrap %d",
              c.req.wl, c.zone, top_->lookup_nbr_valid, top_->lookup_nbr_zone,
              top_->lookup_weight, top_->lookup_extrap, want.valid, want.zone, want.weight,
              want.extrap);
      if (top_->lookup_min_conf != e.lookup.min_conf)
        error("lookup_min_conf %d, model %d", top_->lookup_min_conf, e.lookup.min_conf);
      if (signed_delta(top_->lookup_temp_delta) != e.delta)
        error("die %d: lookup_temp_delta %d, model %d", c.req.die, signed_delta(top_->lookup_temp_delta),
              e.delta);
      deltas_seen_[e.delta + 255]++;
      if (want.valid) {
        weights_seen_[want.extrap][want.zone > c.zone][want.weight]++;
        neighbours_seen_++;
      }
      if (want.extrap) extrap_seen_[c.zone][want.zone > c.zone]++;
    }
    if (top_->cnt_requests != e.requests) error("cnt_requests %d, model %d", top_->cnt_requests, e.requests);
    if (top_->cnt_dup_tag != e.dup) error("cnt_dup_tag %d, model %d", top_->cnt_dup_tag, e.dup);
    if (top_->cnt_bad_req != e.bad) error("cnt_bad_req %d, model %d", top_->cnt_bad_req, e.bad);
    if (top_->cnt_completions != e.completions)
      error("cnt_completions %d, model %d", top_->cnt_completions, e.completions);
    if (top_->release_valid != e.release) error("release_valid %d, model %d", top_->release_valid, e.release);
    if (e.release && top_->release_bank != e.release_bank)
      error("release_bank %d, model %d", top_->release_bank, e.release_bank);
    check_group_lookup(e);
  }

  // The outputs carry no neighbour fields without a neighbour.
  bool neighbour_matches(const Neighbour& want) const {
    if (bool(top_->lookup_nbr_valid) != want.valid) return false;
    if (!want.valid) return top_->lookup_weight == 0 && !top_->lookup_extrap;
    return top_->lookup_nbr_zone == want.zone && top_->lookup_weight == want.weight &&
           bool(top_->lookup_extrap) == want.extrap;
  }

  // MODEL ACTIONS
  void allocate(int ctx, const Request& req, Expect& next, bool member, uint32_t member_deadline) {
    Context& c = ctx_[ctx];
    c.live = true;
    c.gen = (c.gen + 1) & 0xF;
    c.req = req;
    const Config state = committed();
    const Lookup lookup = lookup_of(req.wl, state);
    c.zone = lookup.zone;
    c.bank = cfg_.bank;
    uint32_t budget = req.budget != 0 ? req.budget : cfg_.time_budget;
    c.deadline = member ? member_deadline : (usec_ + budget) & kUsecMask;
    c.deadline_fired = false;
    c.armed = false;
    c.completing = false;
    c.alloc_cycle = cycle_ + 1;  // the context table is written a cycle after the handshake
    c.deadline_wait = 0;
    c.decode_wait = 0;
    allocs_++;
    phase_jobs_++;

    next.desc = true;
    next.ctx = ctx;
    next.gen = c.gen;
    next.lookup = lookup;
    next.delta = temp_delta_of(die_temp_[req.die], state.temp_enable, state.temp_ref);
    Bits d;
    d.set(0, 7, req.die);
    d.set(7, 2, req.plane);
    d.set(9, 14, req.block);
    d.set(23, 10, req.wl);
    d.set(33, 2, c.zone);
    d.set(35, 2, req.pt);
    d.set(37, 4, req.cwmask);
    d.set(41, 1, req.host);
    d.set(42, 1, c.bank);
    d.set(43, 20, c.deadline);
    d.set(63, 48, req.buffer);
    next.data = d;
  }

  void free_context(const Completion& head, Expect& next) {
    Context& c = ctx_[head.ctx];
    if (!c.live || c.gen != head.gen) error("completion for a context that is not live");
    c.live = false;
    c.completing = false;
    next.release = true;
    next.release_bank = c.bank;
    completions_++;
    cpl_queue_.pop_front();
  }

  static Bits cpl_bits(const Completion& c) {
    Bits bits;
    bits.set(0, 8, c.ctx & 0xFF);
    bits.set(8, 4, c.status);
    bits.set(12, 4, c.pass);
    bits.set(16, 3, c.method);
    bits.set(19, 1, c.hit);
    bits.set(20, 1, c.clamp);
    bits.set(21, 1, c.untrusted);
    bits.set(24, 8, c.reads);
    bits.set(32, 6, c.step);
    return bits;
  }

  static bool deadline_past(const Context& c, uint32_t now) {
    uint32_t diff = (now - c.deadline) & kUsecMask;
    return diff != 0 && diff < (1u << (kUsecBits - 1));
  }

  // The decode timer runs against the deadline sent in the DATA_OUT, and is
  // due once the low 16 bits of the time reach its expiry.
  static bool decode_late(const Context& c, uint32_t now) {
    uint32_t diff = (now - c.expiry) & kPortMask;
    return diff < 0x8000u;
  }

  void judge_timer_event() {
    int ctx = top_->tev_ctx;
    if (ctx >= total_) {
      error("timer event for ctx %d out of range", ctx);
      return;
    }
    Context& c = ctx_[ctx];
    if (!c.live || c.gen != top_->tev_gen) {
      error("timer event for ctx %d gen %d that is not live (live %d gen %d)", ctx, top_->tev_gen,
            c.live, c.gen);
      return;
    }
    if (top_->tev_kind == kTimerDeadline) {
      if (c.deadline_fired) error("second deadline event for ctx %d", ctx);
      if (!deadline_past(c, usec_))
        error("deadline event for ctx %d before its deadline (now %u deadline %u)", ctx, usec_,
              c.deadline);
      c.deadline_fired = true;
      deadline_events_++;
    } else {
      if (!c.armed) error("decode event for ctx %d that is not armed", ctx);
      if (top_->tev_step != c.step) error("decode event step %d, model %d", top_->tev_step, c.step);
      if (!decode_late(c, usec_))
        error("decode event for ctx %d too early (now %u expiry %u)", ctx, usec_, c.expiry);
      c.armed = false;
      decode_events_++;
    }
  }

  // POLICY STAND-IN
  struct CmpDrive {
    bool has = false;
    Completion record;
  };
  struct ArmDrive {
    bool has = false;
    int ctx = 0;
    int step = 0;
    bool on = false;
    bool drain = false;
    uint32_t deadline = 0;
  };

  Completion make_completion(int ctx, int status) {
    const Context& c = ctx_[ctx];
    Completion r;
    r.ctx = ctx;
    r.gen = c.gen;
    r.status = status >= 0 ? status : static_cast<int>(rng_() % 9);
    r.pass = rng_() & 0xF;
    r.method = rng_() & 0x7;
    r.hit = rng_() & 1;
    r.clamp = rng_() & 1;
    r.untrusted = rng_() & 1;
    r.reads = rng_() & 0xFF;
    r.step = rng_() & 0x3F;
    r.update = (ctx < hosts_) && (rng_() % 3 == 0);
    r.levels = rng_() & 0x7FFF;
    for (int i = 0; i < 4; i++) r.offsets.w[i] = rng_();
    r.offsets.w[3] &= 0xFFFFFF;  // 15 levels of 8 bits
    r.blkgen = rng_() & 0xFF;
    r.die = c.req.die;
    r.block = c.req.block;
    r.zone = c.zone;
    r.pt = c.req.pt;
    r.bank = c.bank;
    return r;
  }

  // Picks this cycle's completion: first a reaction to an abort or deadline, else at random.
  void drive_policy(int complete_percent, int arm_percent) {
    while (!abort_events_.empty()) {
      auto ev = abort_events_.front();
      abort_events_.pop_front();
      const Context& c = ctx_[ev.first];
      if (c.live && c.gen == ev.second && !c.completing) completions_wanted_.push_back({ev.first, kStatusAborted});
    }
    while (!timer_events_.empty()) {
      auto ev = timer_events_.front();
      timer_events_.pop_front();
      const Context& c = ctx_[ev.ctx];
      if (ev.kind == kTimerDeadline && c.live && c.gen == ev.gen && !c.completing && react_to_deadline_)
        completions_wanted_.push_back({ev.ctx, kStatusDeadline});
    }
    while (!completions_wanted_.empty()) {
      auto want = completions_wanted_.front();
      completions_wanted_.pop_front();
      const Context& c = ctx_[want.first];
      if (c.live && !c.completing && cycle_ > c.alloc_cycle) {
        cmp_.has = true;
        cmp_.record = make_completion(want.first, want.second);
        break;
      }
    }
    if (!cmp_.has && static_cast<int>(rng_() % 100) < complete_percent) {
      int ctx = pick_live(true);
      if (ctx >= 0) {
        cmp_.has = true;
        cmp_.record = make_completion(ctx, -1);
      }
    }
    if (static_cast<int>(rng_() % 100) < arm_percent) {
      int ctx = pick_live(false);
      if (ctx >= 0) {
        arm_.has = true;
        arm_.ctx = ctx;
        arm_.step = rng_() & 0x3F;
        arm_.on = (rng_() % 4) != 0;
        arm_.deadline = random_deadline();
        arm_.drain = drain_percent_ > 0 && static_cast<int>(rng_() % 100) < drain_percent_;
      }
    }
  }

  // Mostly ahead of now as a DATA_OUT deadline is, sometimes already past.
  uint32_t random_deadline() {
    int ahead = (rng_() % 8 == 0) ? -static_cast<int>(rng_() % 20) : static_cast<int>(rng_() % 40);
    return (usec_ + static_cast<uint32_t>(ahead)) & kPortMask;
  }

  int pick_live(bool for_completion) {
    int start = rng_() % total_;
    for (int i = 0; i < total_; i++) {
      int ctx = (start + i) % total_;
      const Context& c = ctx_[ctx];
      if (!c.live || c.completing) continue;
      if (for_completion && cycle_ <= c.alloc_cycle) continue;
      return ctx;
    }
    return -1;
  }

  // REQUEST SOURCE
  Request random_request(int tag) {
    Request r;
    r.tag = tag;
    r.kind = kKindRead;
    r.host = rng_() & 1;
    r.die = static_cast<int>(rng_() % options_.die_count);
    r.plane = rng_() & 3;
    r.pt = rng_() & 3;
    r.cwmask = rng_() & 0xF;
    r.block = rng_() & 0x3FFF;
    int pick = rng_() % 8;
    int edges[] = {cfg_.zone0, cfg_.zone1, cfg_.zone2};
    if (pick < 3) {
      r.wl = edges[pick] + static_cast<int>(rng_() % 3) - 1;
      if (r.wl < 0) r.wl = 0;
    } else {
      r.wl = rng_() & 0x3FF;
    }
    r.budget = (rng_() % 4 == 0) ? 0 : static_cast<int>(budget_min_ + rng_() % budget_span_);
    r.buffer = (static_cast<uint64_t>(rng_()) << 16) ^ rng_();
    r.buffer &= (1ull << 48) - 1;
    return r;
  }

  int random_free_tag() {
    int start = rng_() % hosts_;
    for (int i = 0; i < hosts_; i++) {
      int tag = (start + i) % hosts_;
      if (!ctx_[tag].live) return tag;
    }
    return -1;
  }

  void drive_host(int request_percent) {
    if (host_.valid) return;
    if (static_cast<int>(rng_() % 100) >= request_percent) return;
    int roll = rng_() % 100;
    Request r;
    if (roll < 70) {
      int tag = random_free_tag();
      if (tag < 0) return;
      r = random_request(tag);
    } else if (roll < 78) {
      r = random_request(last_tag_);  // back to back with the previous tag
    } else if (roll < 84) {
      r = random_request(rng_() % hosts_);
    } else if (roll < 94) {
      r = random_request(rng_() % hosts_);
      r.kind = kKindAbort;
    } else if (roll < 97 && !cpl_queue_.empty() && cpl_queue_.front().ctx < hosts_) {
      r = random_request(cpl_queue_.front().ctx);  // the tag about to be freed
    } else {
      r = random_request(rng_() % hosts_);
      r.kind = 2 + (rng_() & 1);
    }
    // Any die the request field can name, including those the build lacks
    if (rng_() % 16 == 0) r.die = rng_() % 128;
    // Any tag too, where the build has fewer contexts than tags
    if (hosts_ < kTagSpan && rng_() % 16 == 0)
      r.tag = hosts_ + static_cast<int>(rng_() % (kTagSpan - hosts_));
    host_.valid = true;
    host_.req = r;
    host_.last = rng_() % 4 != 0;  // ignored in die-wide mode
    last_tag_ = r.tag;
  }

  // Mostly ahead of now, at times already past, and never from the budget field.
  uint32_t random_member_deadline() {
    if (rng_() % 8 == 0) return (usec_ - 1 - rng_() % 40) & kUsecMask;
    return (usec_ + 1 + rng_() % 400) & kUsecMask;
  }

  void drive_member(int request_percent) {
    if (member_.valid || options_.lean) return;
    if (static_cast<int>(rng_() % 100) >= request_percent) return;
    int ctx = hosts_ + static_cast<int>(rng_() % kMemberContexts);
    if (rng_() % 20 == 0) ctx = rng_() % 512;  // out of the member range
    member_.valid = true;
    member_.member_ctx = ctx;
    member_.req = random_request(rng_() & 0xFF);
    if (rng_() % 8 == 0) member_.req.kind = kKindAbort;
    member_.deadline = random_member_deadline();
  }

  void drive_readies(int cpl_percent, int upd_percent, int tev_percent, int abt_percent) {
    cpl_ready_ = static_cast<int>(rng_() % 100) < cpl_percent;
    xcpl_ready_ = static_cast<int>(rng_() % 100) < cpl_percent;
    upd_ready_ = static_cast<int>(rng_() % 100) < upd_percent;
    tev_ready_ = static_cast<int>(rng_() % 100) < tev_percent;
    abt_ready_ = static_cast<int>(rng_() % 100) < abt_percent;
  }

  // Completes every live job and waits for the queues to empty. A request already shown is
  // left to complete, as the stream rules require.
  void drain() {
    uint64_t limit = cycle_ + 40000;
    while (cycle_ < limit) {
      drive_readies(60, 70, 80, 80);
      drive_policy(60, 0);
      step();
      bool busy = !cpl_queue_.empty() || !abt_queue_.empty() || !abt_staged_.empty() ||
                  !upd_queue_.empty() || host_.valid || member_.valid || slots_held_ > 0 ||
                  !closes_due_.empty();
      for (const auto& c : ctx_) busy = busy || c.live;
      if (!busy && !cmp_.has) break;
    }
    if (cycle_ >= limit) error("watchdog: drain did not finish");
    for (int i = 0; i < 6; i++) {
      drive_readies(100, 100, 100, 100);
      step();
    }
    if (top_->m_cpl_tvalid || top_->xcpl_valid || top_->upd_valid)
      error("outputs still valid after drain");
    if (allocs_ != completions_) error("%llu allocations but %llu completions",
                                       static_cast<unsigned long long>(allocs_),
                                       static_cast<unsigned long long>(completions_));
  }

  // MULTI-PLANE PACKET REFERENCE
  // The packet and group rules of the interface specification under Multi-plane reads, kept
  // per cycle beside the rest of the model. The slot of a group is the design's choice, so the
  // model learns it from the lookup of the group's first member and checks that it was free.
  enum SingleReason { kNoSlot, kOtherDie, kOtherWordline, kOtherPageType, kOtherHost, kOtherBank,
                      kSamePlane, kGroupClosed, kReasons };
  enum SlotState { kSlotFree, kSlotOpen, kSlotClosed };
  enum CloseCause { kByLast, kByFourth, kByGap, kCauses };

  struct Group {
    bool open = false;
    int slot = -1;
    Request first;
    int bank = 0;
    unsigned planes = 0;
    int members = 0;
    uint64_t last_member = 0;
  };

  struct Packet {
    bool live = false;
    bool read_seen = false;
    bool had_group = false;
    int idle = 0;
    int gap = 1;
  };

  struct CloseDue {
    int slot = 0;
    int members = 0;
    uint64_t first = 0;  // earliest and latest cycle of the pulse
    uint64_t last = 0;
  };

  struct FreeDrive {
    bool valid = false;
    int slot = 0;
  };

  void plane_reset_model() {
    group_ = Group();
    packet_ = Packet();
    slot_state_.assign(kGroupSlots, kSlotFree);
    slots_held_ = 0;
    closes_due_.clear();
    frees_planned_.clear();
    free_drive_ = FreeDrive();
  }

  // A close with a member of its own reaches the scheduler with that member's result. Any other
  // close comes later than the result of the group's last member, within the same delay.
  void close_group(bool own_member, CloseCause cause) {
    CloseDue due;
    due.slot = group_.slot;
    due.members = group_.members;
    due.last = cycle_ + kCloseDelay;
    due.first = own_member ? due.last : std::max(cycle_ + 1, group_.last_member + kCloseDelay + 1);
    closes_due_.push_back(due);
    closed_by_[cause]++;
    group_.open = false;
  }

  SingleReason single_reason(const Request& req) const {
    if (!group_.open) return packet_.had_group ? kGroupClosed : kNoSlot;
    if (req.die != group_.first.die) return kOtherDie;
    if (req.wl != group_.first.wl) return kOtherWordline;
    if (req.pt != group_.first.pt) return kOtherPageType;
    if (req.host != group_.first.host) return kOtherHost;
    if (cfg_.bank != group_.bank) return kOtherBank;
    if (group_.planes & (1u << req.plane)) return kSamePlane;
    return kReasons;
  }

  void packet_cycle(bool transfer, bool read_taken, const Request& req, int last, Expect& next) {
    if (!cfg_.plane_independent) {
      if (group_.open) error("a group is open in die-wide mode");
      packet_ = Packet();
      return;
    }
    if (!transfer) {
      if (packet_.live && ++packet_.idle >= packet_.gap) {
        if (group_.open) close_group(false, kByGap);
        packet_ = Packet();
      }
      return;
    }
    if (!packet_.live) packet_ = Packet();
    bool joined = false;
    if (read_taken && !packet_.read_seen) {
      if (!last && slots_held_ < kGroupSlots) {
        group_ = Group();
        group_.open = true;
        group_.first = req;
        group_.bank = cfg_.bank;
        group_.planes = 1u << req.plane;
        group_.members = 1;
        group_.last_member = cycle_;
        packet_.had_group = true;
        slots_held_++;
        next.grp = true;
        next.grp_new = true;
        next.grp_place = 0;
        groups_opened_++;
      } else if (!last) {
        next.single = true;
        singles_[kNoSlot]++;
      }
    } else if (read_taken) {
      const SingleReason reason = single_reason(req);
      if (reason == kReasons) {
        next.grp = true;
        next.grp_slot = group_.slot;
        next.grp_place = group_.members;
        group_.members++;
        group_.planes |= 1u << req.plane;
        group_.last_member = cycle_;
        joined = true;
        if (group_.members == kGroupMembers) close_group(true, kByFourth);
      } else {
        next.single = true;
        singles_[reason]++;
      }
    }
    if (read_taken) packet_.read_seen = true;
    if (last) {
      if (group_.open) close_group(joined, kByLast);
      packet_ = Packet();
    } else {
      packet_.live = true;
      packet_.idle = 0;
      packet_.gap = std::max(1, cfg_.plane_gap);
    }
  }

  void check_group_lookup(const Expect& e) {
    if (top_->cnt_plane_single != e.single)
      error("cnt_plane_single %d, model %d", top_->cnt_plane_single, e.single);
    if (top_->lookup_grp != e.grp) {
      error("lookup_grp %d, model %d", top_->lookup_grp, e.grp);
      return;
    }
    if (!e.grp) return;
    if (top_->lookup_grp_place != e.grp_place)
      error("lookup_grp_place %d, model %d", top_->lookup_grp_place, e.grp_place);
    const int slot = top_->lookup_grp_slot;
    if (e.grp_new) {
      if (slot_state_[slot] != kSlotFree) error("group opened on slot %d, which is held", slot);
      slot_state_[slot] = kSlotOpen;
      if (group_.slot < 0) group_.slot = slot;
    } else if (slot != e.grp_slot) {
      error("lookup_grp_slot %d, model %d", slot, e.grp_slot);
    }
  }

  // Closes seen this cycle, then the slot freed this cycle, which the free list takes back
  // only in the next cycle.
  void observe_groups() {
    if (top_->grp_close_valid) {
      const int slot = top_->grp_close_slot;
      auto due = std::find_if(closes_due_.begin(), closes_due_.end(),
                              [&](const CloseDue& d) { return d.slot == slot; });
      if (due == closes_due_.end()) {
        error("grp_close for slot %d with no close due", slot);
      } else {
        if (cycle_ < due->first || cycle_ > due->last)
          error("grp_close for slot %d in cycle %llu, due in %llu to %llu", slot,
                static_cast<unsigned long long>(cycle_), static_cast<unsigned long long>(due->first),
                static_cast<unsigned long long>(due->last));
        if (slot_state_[slot] != kSlotOpen) error("grp_close for slot %d that is not open", slot);
        slot_state_[slot] = kSlotClosed;
        groups_closed_[due->members]++;
        frees_planned_.push_back({cycle_ + 1 + rng_() % free_delay_, slot});
        closes_due_.erase(due);
      }
    }
    for (auto due = closes_due_.begin(); due != closes_due_.end();) {
      if (due->last < cycle_) {
        error("grp_close for slot %d missing", due->slot);
        due = closes_due_.erase(due);
      } else {
        ++due;
      }
    }
    if (free_drive_.valid) {
      if (slot_state_[free_drive_.slot] != kSlotClosed) error("testbench frees an open slot");
      slot_state_[free_drive_.slot] = kSlotFree;
      slots_held_--;
    }
  }

  // The scheduler stand-in frees a closed slot some cycles after its close, one per cycle.
  void plan_free() {
    free_drive_ = FreeDrive();
    if (!rst_n_ || !frees_enabled_) return;
    auto pick = frees_planned_.end();
    for (auto it = frees_planned_.begin(); it != frees_planned_.end(); ++it)
      if (it->first <= cycle_ && (pick == frees_planned_.end() || it->first < pick->first)) pick = it;
    if (pick == frees_planned_.end()) return;
    free_drive_.valid = true;
    free_drive_.slot = pick->second;
    frees_planned_.erase(pick);
  }

  // PLANE_CFG may change only while no context is live, no read is taken and no slot is held.
  void check_plane_busy(bool host_take, bool member_take) {
    bool want = slots_held_ > 0;
    for (const auto& c : ctx_) want = want || c.live;
    if (host_take || member_take) {
      const Request& req = member_take ? member_.req : host_.req;
      const int ctx = member_take ? member_.member_ctx : req.tag;
      const bool in_range = member_take ? (ctx >= hosts_ && ctx < total_) : (ctx < hosts_);
      want = want || (in_range && req.kind == kKindRead && req.die < options_.die_count);
    }
    if (top_->plane_busy_jobs != want) error("plane_busy_jobs %d, model %d", top_->plane_busy_jobs, want);
  }

  // TESTS
  void idle(int cycles) {
    for (int i = 0; i < cycles; i++) step();
  }

  void send(const Request& r) {
    host_.valid = true;
    host_.req = r;
    uint64_t limit = cycle_ + 1000;
    while (host_.valid && cycle_ < limit) step();
    if (host_.valid) error("watchdog: request not accepted");
  }

  void complete(int ctx, int update) {
    while (cycle_ <= ctx_[ctx].alloc_cycle) step();
    cmp_.has = true;
    cmp_.record = make_completion(ctx, 0);
    cmp_.record.update = update;
    step();
  }

  void wait_free(int ctx) {
    uint64_t limit = cycle_ + 1000;
    while (ctx_[ctx].live && cycle_ < limit) step();
    if (ctx_[ctx].live) error("watchdog: ctx %d never completed", ctx);
  }

  void test_basic() {
    usec_period_ = 8;
    drive_readies(100, 100, 100, 100);
    Request r = random_request(5);
    send(r);
    idle(2);
    complete(5, 1);
    wait_free(5);
    r = random_request(6);
    r.budget = 0;
    send(r);
    complete(6, 0);
    wait_free(6);
    idle(4);
    if (updates_seen_ != 1) error("expected one cache update, saw %llu",
                                  static_cast<unsigned long long>(updates_seen_));
    // One request per cycle with no bubble.
    for (int i = 0; i < 64; i++) {
      host_.valid = true;
      host_.req = random_request((64 + i) % hosts_);
      step();
      if (host_.valid) error("burst request %d not accepted in its cycle", i);
    }
    drain();
  }

  void test_duplicates() {
    drive_readies(100, 100, 100, 100);
    uint64_t dup_before = dup_seen_;
    uint64_t bad_before = bad_seen_;
    uint64_t abort_before = aborts_seen_;
    // Back to back, same tag: the second sees the first as live.
    host_.valid = true;
    host_.req = random_request(9);
    step();
    host_.valid = true;
    host_.req = random_request(9);
    step();
    idle(2);
    send(random_request(9));
    // Abort of a live and of a dead tag, and the reserved kinds.
    Request abort = random_request(9);
    abort.kind = kKindAbort;
    send(abort);
    Request dead = random_request(10);
    dead.kind = kKindAbort;
    send(dead);
    Request reserved = random_request(11);
    reserved.kind = 2;
    send(reserved);
    reserved.kind = 3;
    send(reserved);
    idle(4);
    if (dup_seen_ - dup_before != 2) error("expected two duplicates");
    if (bad_seen_ - bad_before != 3) error("expected three bad requests");
    if (aborts_seen_ - abort_before != 1) error("expected one abort event");
    // Duplicate aborts of one live tag each raise an event while abt_ready is low.
    abt_ready_ = 0;
    send(random_request(12));
    for (int i = 0; i < 5; i++) {
      Request again = random_request(12);
      again.kind = kKindAbort;
      send(again);
    }
    idle(3);
    abt_ready_ = 1;
    idle(10);
    // A full abort queue stops intake instead of dropping an abort.
    abt_ready_ = 0;
    int stalled = 0;
    for (int i = 0; i < total_ + 8; i++) {
      if (!host_.valid) {
        host_.valid = true;
        host_.req = random_request(12);
        host_.req.kind = kKindAbort;
      }
      step();
      if (host_.valid) stalled++;
    }
    if (stalled == 0) error("intake never stopped on a full abort queue");
    abt_ready_ = 1;
    idle(total_ + 10);
    drain();
  }

  // A request for a tag in the cycle of its m_cpl handshake is a duplicate, one cycle later it
  // allocates with the next generation.
  void test_reuse_at_free() {
    drive_readies(0, 100, 100, 100);
    send(random_request(20));
    idle(1);
    complete(20, 1);
    idle(8);
    for (int round = 0; round < 2; round++) {
      host_.valid = true;
      host_.req = random_request(20);
      cpl_ready_ = 1;
      step();
      cpl_ready_ = 0;
      if (ctx_[20].live) error("ctx 20 not freed by the handshake");
      if (host_.valid) error("request at the free cycle not taken");
      host_.valid = true;
      host_.req = random_request(20);
      step();
      if (!ctx_[20].live) error("ctx 20 not reallocated in the cycle after the free");
      idle(1);
      complete(20, round);
      idle(8);
    }
    cpl_ready_ = 1;
    drain();
  }

  void test_random(uint32_t seed, int cycles, bool members) {
    rng_.seed(seed);
    usec_period_ = 3;
    react_to_deadline_ = true;
    for (int i = 0; i < cycles; i++) {
      drive_readies(60, 85, 75, 70);
      if (rng_() % 200 == 0) cfg_.bank ^= 1;
      if (rng_() % 150 == 0) cfg_.interp_edge ^= 1;
      if (rng_() % 90 == 0) write_die_word(rng_() % (options_.die_count / 4));
      if (rng_() % 300 == 0) cfg_.temp_enable ^= 1;
      if (rng_() % 200 == 0) cfg_.temp_ref = signed_byte(rng_());
      drive_host(70);
      if (members) drive_member(15);
      drive_policy(35, 10);
      step();
    }
    drain();
  }

  void test_update_backpressure() {
    rng_.seed(options_.seed + 3);
    usec_period_ = 16;
    uint64_t before = late_updates_;
    for (int i = 0; i < options_.cycles / 2; i++) {
      drive_readies(50, 30, 90, 90);
      drive_host(60);
      drive_policy(50, 0);
      step();
    }
    drain();
    if (late_updates_ == before) error("no completion left while the cache held off its update");
  }

  void test_deadlines() {
    rng_.seed(options_.seed + 5);
    usec_period_ = 2;
    budget_min_ = 1;
    budget_span_ = 60;
    cfg_.time_budget = 30;
    react_to_deadline_ = false;
    uint64_t before = deadline_events_;
    for (int i = 0; i < 200; i++) {
      drive_readies(100, 100, 40, 100);
      drive_host(90);
      step();
    }
    host_.valid = false;
    for (int i = 0; i < 1500; i++) {
      drive_readies(100, 100, 40, 100);
      step();
    }
    for (const auto& c : ctx_)
      if (c.live && !c.deadline_fired) error("a live job passed its deadline with no event");
    if (deadline_events_ - before < 50)
      error("only %llu deadline events", static_cast<unsigned long long>(deadline_events_ - before));
    react_to_deadline_ = true;
    budget_min_ = 100;
    budget_span_ = 400;
    cfg_.time_budget = 200;
    drain();
  }

  void test_decode_timeout() {
    rng_.seed(options_.seed + 9);
    usec_period_ = 2;
    cfg_.dec_deadline = 12;
    idle(2);
    budget_min_ = 5000;
    budget_span_ = 100;
    uint64_t before = decode_events_;
    const int base = std::min(100, hosts_ - 64);
    for (int i = 0; i < 64; i++) send(random_request(base + i));
    // Arm everything, disarm a third, rearm some late so they stay quiet for a while.
    for (int i = 0; i < 64; i++) {
      arm_.has = true;
      arm_.ctx = base + i;
      arm_.step = i & 0x3F;
      arm_.on = true;
      arm_.deadline = (usec_ + cfg_.dec_deadline) & kPortMask;
      step();
    }
    for (int i = 0; i < 64; i += 3) {
      arm_.has = true;
      arm_.ctx = base + i;
      arm_.on = false;
      step();
    }
    for (int i = 0; i < 3000; i++) {
      drive_readies(100, 100, 50, 100);
      if (i % 97 == 0 && i < 2400) {
        arm_.has = true;
        arm_.ctx = base + static_cast<int>(rng_() % 64);
        arm_.step = rng_() & 0x3F;
        arm_.on = true;
        arm_.deadline = random_deadline();
      }
      step();
    }
    for (const auto& c : ctx_)
      if (c.live && c.armed && decode_late(c, usec_)) error("armed job late with no decode event");
    if (decode_events_ - before < 40)
      error("only %llu decode events", static_cast<unsigned long long>(decode_events_ - before));
    budget_min_ = 100;
    budget_span_ = 400;
    drain();
    cfg_.dec_deadline = 20;
    idle(2);
  }

  // The timer runs against the deadline that went out in the DATA_OUT and fires
  // in the microsecond it is reached. With a microsecond longer than a sweep
  // pass, each event must come exactly at its expiry: one armed ahead, one
  // armed past its deadline, and one across the wrap of the 16-bit time.
  void test_decode_sent_deadline() {
    drive_readies(100, 100, 100, 100);
    usec_period_ = 400;
    usec_ = (usec_ & ~kPortMask) | 0xFF00;
    budget_min_ = 5000;
    budget_span_ = 100;
    const int ctxs[3] = {40, 41, 42};
    const int ahead[3] = {100, -5, 300};
    uint32_t expiry[3];
    uint32_t armed_at[3];
    uint32_t fired[3] = {0, 0, 0};
    bool seen[3] = {false, false, false};
    for (int i = 0; i < 3; i++) send(random_request(ctxs[i]));
    // Arm at the start of a microsecond, so the first pass ends inside it.
    while (cycle_ % usec_period_ != 0) step();
    for (int i = 0; i < 3; i++) {
      arm_.has = true;
      arm_.ctx = ctxs[i];
      arm_.step = 7 + i;
      arm_.on = true;
      arm_.deadline = (usec_ + static_cast<uint32_t>(ahead[i])) & kPortMask;
      expiry[i] = (arm_.deadline + kDecodeGuard) & kPortMask;
      armed_at[i] = usec_ & kPortMask;
      step();
    }
    uint64_t limit = cycle_ + 400ull * 420;
    while (cycle_ < limit && !(seen[0] && seen[1] && seen[2])) {
      if (top_->tev_valid && top_->tev_ready && top_->tev_kind == kTimerDecode) {
        for (int i = 0; i < 3; i++) {
          if (top_->tev_ctx == ctxs[i] && !seen[i]) {
            seen[i] = true;
            fired[i] = usec_ & kPortMask;
          }
        }
      }
      step();
    }
    // An expiry already reached when armed fires in the first pass.
    for (int i = 0; i < 3; i++) {
      uint32_t want = ahead[i] + kDecodeGuard <= 0 ? armed_at[i] : expiry[i];
      if (!seen[i]) {
        error("no decode event for ctx %d", ctxs[i]);
      } else if (fired[i] != want) {
        error("decode event for ctx %d at %u, expected %u", ctxs[i], fired[i], want);
      }
    }
    std::printf("  decode events at %u %u %u, expiries %u %u %u\n", fired[0], fired[1], fired[2], expiry[0],
                expiry[1], expiry[2]);
    budget_min_ = 100;
    budget_span_ = 400;
    usec_period_ = 4;
    drain();
  }

  // A drain arm ignores the deadline it comes with and runs against the time
  // plus the drain span of the cycle before the arm, plus the 2 us margin. The
  // arms go out in the first cycle of a microsecond, so the cycle before is in
  // the previous one, and a span change in the arm cycle itself is not seen.
  // The longest span runs across the wrap of the 16-bit time.
  void test_drain_deadline() {
    drive_readies(100, 100, 100, 100);
    usec_period_ = 400;
    usec_ = (usec_ & ~kPortMask) | 0xFF80;
    budget_min_ = 5000;
    budget_span_ = 100;
    const int ctxs[3] = {60, 61, 62};
    const int spans[3] = {100, 3, 300};
    uint32_t expiry[3];
    uint32_t fired[3] = {0, 0, 0};
    bool seen[3] = {false, false, false};
    for (int i = 0; i < 3; i++) send(random_request(ctxs[i]));
    for (int i = 0; i < 3; i++) {
      cfg_.drain_span = spans[i];
      while (cycle_ % usec_period_ != 0) step();
      const uint32_t before = (usec_ - 1) & kPortMask;
      arm_.has = true;
      arm_.ctx = ctxs[i];
      arm_.step = 20 + i;
      arm_.on = true;
      arm_.drain = true;
      arm_.deadline = (usec_ + 5) & kPortMask;
      cfg_.drain_span = 7;
      expiry[i] = (before + static_cast<uint32_t>(spans[i] + kDrainMargin + kDecodeGuard)) & kPortMask;
      step();
      cfg_.drain_span = spans[i];
    }
    cfg_.drain_span = 20;
    uint64_t limit = cycle_ + 400ull * 400;
    while (cycle_ < limit && !(seen[0] && seen[1] && seen[2])) {
      if (top_->tev_valid && top_->tev_ready && top_->tev_kind == kTimerDecode) {
        for (int i = 0; i < 3; i++) {
          if (top_->tev_ctx == ctxs[i] && !seen[i]) {
            seen[i] = true;
            fired[i] = usec_ & kPortMask;
          }
        }
      }
      step();
    }
    for (int i = 0; i < 3; i++) {
      if (!seen[i]) {
        error("no drain timeout for ctx %d", ctxs[i]);
      } else if (fired[i] != expiry[i]) {
        error("drain timeout for ctx %d at %u, expected %u", ctxs[i], fired[i], expiry[i]);
      }
    }
    std::printf("  drain timeouts at %u %u %u, expiries %u %u %u\n", fired[0], fired[1], fired[2],
                expiry[0], expiry[1], expiry[2]);
    budget_min_ = 100;
    budget_span_ = 400;
    usec_period_ = 4;
    drain();
  }

  // Random traffic with a quarter of the arms as drains and a drain span that
  // changes under them.
  void test_drain_random() {
    rng_.seed(options_.seed + 13);
    usec_period_ = 2;
    react_to_deadline_ = true;
    drain_percent_ = 25;
    for (int i = 0; i < options_.cycles / 2; i++) {
      drive_readies(80, 90, 80, 80);
      drive_host(60);
      drive_policy(30, 15);
      if (rng_() % 50 == 0) cfg_.drain_span = static_cast<int>(rng_() % 60);
      step();
    }
    drain_percent_ = 0;
    cfg_.drain_span = 20;
    drain();
  }

  // A read for a die the build does not have is a bad request and allocates nothing.
  void test_die_range() {
    drive_readies(100, 100, 100, 100);
    uint64_t bad_before = bad_seen_;
    uint64_t allocs_before = allocs_;
    Request last = random_request(50);
    last.die = options_.die_count - 1;
    send(last);
    idle(2);
    if (allocs_ != allocs_before + 1 || !ctx_[50].live) error("read for the last die not allocated");
    int outside = 0;
    std::vector<int> dies;
    if (options_.die_count < 128) dies = {options_.die_count, (options_.die_count + 127) / 2, 127};
    for (int die : dies) {
      Request r = random_request(51 + outside);
      r.die = die;
      send(r);
      // A live tag with a die out of range is refused too, not taken as a duplicate.
      Request again = random_request(50);
      again.die = die;
      send(again);
      outside += 2;
    }
    idle(4);
    if (bad_seen_ - bad_before != static_cast<uint64_t>(outside))
      error("%llu bad requests for %d reads out of range",
            static_cast<unsigned long long>(bad_seen_ - bad_before), outside);
    if (allocs_ != allocs_before + 1) error("a read out of range allocated a context");
    if (options_.die_count < 128 && outside == 0) error("no die out of range was tried");
    if (outside > 0) {
      std::printf("  %d reads for dies %d to 127 refused\n", outside, options_.die_count);
    } else {
      std::printf("  every die the request field names exists in this build\n");
    }
    drain();
  }

  // A tag at or above CTX_COUNT is a bad request, read or abort, and reaches no context:
  // not the member context of the same number, not a live host job, and not a context
  // still in the broadcast registers.
  void test_tag_range() {
    drive_readies(100, 100, 100, 100);
    uint64_t bad_before = bad_seen_;
    uint64_t dup_before = dup_seen_;
    uint64_t abort_before = aborts_seen_;
    uint64_t allocs_before = allocs_;
    int refused = 0;
    int allocated = 0;
    std::vector<int> tags;
    for (int tag : {hosts_, hosts_ + 1, hosts_ + kMemberContexts, kTagSpan - 1})
      if (tag >= hosts_ && tag < kTagSpan && (tags.empty() || tags.back() != tag)) tags.push_back(tag);

    for (int tag : tags) {
      // Nothing live
      Request read = random_request(tag);
      Request abort = random_request(tag);
      abort.kind = kKindAbort;
      send(read);
      send(abort);
      refused += 2;

      // A live host job, and a live member job on the context of the same number
      int host_tag = tag % hosts_;
      bool member = !options_.lean && tag < total_;
      send(random_request(host_tag));
      allocated++;
      if (member) {
        // The read waits behind the member request, so its tag check meets the
        // member allocation still in the broadcast registers.
        member_.valid = true;
        member_.member_ctx = tag;
        member_.req = random_request(0);
        member_.deadline = (usec_ + 1000) & kUsecMask;
        host_.valid = true;
        host_.req = random_request(tag);
        step();
        if (member_.valid || !host_.valid) error("member request for ctx %d did not go first", tag);
        step();
        if (host_.valid) error("read for tag %d not taken after the member request", tag);
        allocated++;
        refused++;
      }
      send(abort);
      send(read);
      refused += 2;
      idle(2);

      // The live jobs keep their contexts and complete at the generation they were given.
      if (!ctx_[host_tag].live) error("host job at tag %d lost", host_tag);
      if (member && !ctx_[tag].live) error("member job at ctx %d lost", tag);
      complete(host_tag, 0);
      wait_free(host_tag);
      if (member) {
        complete(tag, 0);
        wait_free(tag);
      }
    }
    idle(4);
    if (bad_seen_ - bad_before != static_cast<uint64_t>(refused))
      error("%llu bad requests for %d requests out of range",
            static_cast<unsigned long long>(bad_seen_ - bad_before), refused);
    if (dup_seen_ != dup_before) error("a request out of range counted as a duplicate");
    if (aborts_seen_ != abort_before) error("an abort out of range raised an abort event");
    if (allocs_ - allocs_before != static_cast<uint64_t>(allocated))
      error("a request out of range allocated a context");
    if (!tags.empty()) {
      std::printf("  %d requests for tags %d to %d refused\n", refused, hosts_, kTagSpan - 1);
    } else {
      std::printf("  every tag the request field names has a context in this build\n");
    }
    drain();
  }

  void test_usec_wrap() {
    usec_ = kUsecMask - 300;
    rng_.seed(options_.seed + 11);
    usec_period_ = 2;
    budget_min_ = 20;
    budget_span_ = 200;
    react_to_deadline_ = true;
    uint64_t before = deadline_events_;
    for (int i = 0; i < 3000; i++) {
      drive_readies(80, 90, 70, 90);
      drive_host(40);
      drive_policy(5, 8);
      step();
    }
    if (deadline_events_ == before) error("no deadline event across the wrap");
    budget_min_ = 100;
    budget_span_ = 400;
    drain();
  }

  void test_admission() {
    drive_readies(100, 100, 100, 100);
    host_.valid = true;
    host_.req = random_request(30);
    cache_ready_ = 0;
    idle(5);
    if (!host_.valid) error("request accepted while cache_ready is low");
    cache_ready_ = 1;
    first_room_ = 0;
    idle(5);
    if (!host_.valid) error("request accepted while first_room is low");
    first_room_ = 1;
    step();
    if (host_.valid) error("request not accepted once admitted");
    // Member requests take precedence over host requests.
    if (options_.lean) {
      drain();
      return;
    }
    host_.valid = true;
    host_.req = random_request(31);
    member_.valid = true;
    member_.member_ctx = hosts_ + 3;
    member_.req = random_request(0);
    member_.deadline = random_member_deadline();
    step();
    if (member_.valid || !host_.valid) error("member request did not go first");
    step();
    if (host_.valid) error("host request not accepted after the member request");
    drain();
  }

  void test_reset_mid_traffic() {
    rng_.seed(options_.seed + 13);
    usec_period_ = 3;
    for (int i = 0; i < 3000; i++) {
      drive_readies(50, 80, 70, 70);
      drive_host(80);
      drive_member(10);
      drive_policy(20, 10);
      step();
    }
    int live_tag = -1;
    for (int i = 0; i < hosts_; i++)
      if (ctx_[i].live) live_tag = i;
    if (live_tag < 0) error("no live job before reset");
    reset(3);
    allocs_ = completions_ = 0;
    // First cycle after reset: the tag that was live is void and allocates at generation 1.
    drive_readies(100, 100, 100, 100);
    host_.valid = true;
    host_.req = random_request(live_tag < 0 ? 0 : live_tag);
    step();
    if (host_.valid) error("request in the first cycle after reset not accepted");
    if (live_tag >= 0 && ctx_[live_tag].gen != 1) error("generation after reset is not 1");
    idle(6);
    if (tev_was_valid_ || top_->abt_valid) error("event from before the reset");
    for (int i = 0; i < 2000; i++) {
      drive_readies(60, 80, 70, 70);
      drive_host(60);
      drive_policy(30, 10);
      step();
    }
    drain();
  }

  // MULTI-PLANE PACKETS
  // A transfer in this very cycle. The directed phases keep every ready high.
  void transfer(const Request& r, int last) {
    host_.valid = true;
    host_.req = r;
    host_.last = last;
    step();
    if (host_.valid) error("packet transfer not taken in its cycle");
  }

  int acquire_tag() {
    uint64_t limit = cycle_ + 2000;
    int tag = random_free_tag();
    while (tag < 0 && cycle_ < limit) {
      drive_policy(100, 0);
      step();
      tag = random_free_tag();
    }
    if (tag < 0) error("watchdog: no free tag");
    return std::max(tag, 0);
  }

  Request plane_read(const Request& base, int plane) {
    Request r = base;
    r.tag = acquire_tag();
    r.kind = kKindRead;
    r.plane = plane;
    r.cwmask = rng_() & 0xF;
    r.buffer = (static_cast<uint64_t>(rng_()) << 12) & ((1ull << 48) - 1);
    return r;
  }

  Request dropped_request() {
    Request r = random_request(rng_() % hosts_);
    r.kind = 2;
    return r;
  }

  void expect_delta(const char* what, uint64_t before, uint64_t after, uint64_t want) {
    if (after - before != want)
      error("%s: %llu, expected %llu", what, static_cast<unsigned long long>(after - before),
            static_cast<unsigned long long>(want));
  }

  Request plane_base() {
    Request base = random_request(0);
    base.die = static_cast<int>(rng_() % options_.die_count);
    base.budget = 0;
    return base;
  }

  void plane_mode(int independent, int gap) {
    cfg_.plane_independent = independent;
    cfg_.plane_gap = gap;
    idle(2);
  }

  void test_plane_packets() {
    drive_readies(100, 100, 100, 100);
    react_to_deadline_ = true;
    plane_mode(1, 16);

    // Packets of one to four reads with TLAST on the last: groups of two and three, and a
    // single read that is neither a group nor counted.
    uint64_t closed2 = groups_closed_[2], closed3 = groups_closed_[3], opened = groups_opened_;
    uint64_t single_count = std::accumulate(std::begin(singles_), std::end(singles_), uint64_t{0});
    for (int size = 1; size <= 3; size++) {
      Request base = plane_base();
      for (int i = 0; i < size; i++) transfer(plane_read(base, (i + size) % 4), i == size - 1);
      idle(5);
    }
    expect_delta("groups opened", opened, groups_opened_, 2);
    expect_delta("groups of two", closed2, groups_closed_[2], 1);
    expect_delta("groups of three", closed3, groups_closed_[3], 1);
    expect_delta("reads taken singly", single_count,
                 std::accumulate(std::begin(singles_), std::end(singles_), uint64_t{0}), 0);

    // Four members close the group, so a fifth read of the packet is single, and a dropped
    // request ends the packet.
    uint64_t fourth = closed_by_[kByFourth], closed_single = singles_[kGroupClosed];
    uint64_t closed4 = groups_closed_[4];
    {
      Request base = plane_base();
      for (int i = 0; i < 4; i++) transfer(plane_read(base, 3 - i), 0);
      transfer(plane_read(base, 0), 0);
      transfer(dropped_request(), 1);
    }
    idle(5);
    expect_delta("closes at the fourth member", fourth, closed_by_[kByFourth], 1);
    expect_delta("groups of four", closed4, groups_closed_[4], 1);
    expect_delta("reads after a closed group", closed_single, singles_[kGroupClosed], 1);
    drain();

    // Each field that differs from the first member, and a plane already taken, makes a read
    // single. A matching read after it still joins.
    const SingleReason reasons[] = {kOtherDie, kOtherWordline, kOtherPageType, kOtherHost, kOtherBank,
                                    kSamePlane};
    for (SingleReason reason : reasons) {
      const uint64_t before = singles_[reason];
      const uint64_t groups = groups_closed_[2];
      Request base = plane_base();
      base.die = std::min(base.die, options_.die_count - 2);
      transfer(plane_read(base, 0), 0);
      Request other = plane_read(base, 2);
      if (reason == kOtherDie) other.die++;
      if (reason == kOtherWordline) other.wl ^= 1;
      if (reason == kOtherPageType) other.pt ^= 2;
      if (reason == kOtherHost) other.host ^= 1;
      if (reason == kSamePlane) other.plane = 0;
      if (reason == kOtherBank) cfg_.bank ^= 1;
      transfer(other, 0);
      if (reason == kOtherBank) cfg_.bank ^= 1;
      transfer(plane_read(base, 1), 1);
      idle(5);
      expect_delta("single for its reason", before, singles_[reason], 1);
      expect_delta("group after a single read", groups, groups_closed_[2], 1);
      drain();
    }

    // A read whose bank changed with a commit inside the packet is single, as are those after it.
    {
      const uint64_t before = singles_[kOtherBank];
      Request base = plane_base();
      transfer(plane_read(base, 0), 0);
      transfer(plane_read(base, 1), 0);
      cfg_.bank ^= 1;
      transfer(plane_read(base, 2), 0);
      transfer(plane_read(base, 3), 1);
      idle(5);
      expect_delta("reads after a commit", before, singles_[kOtherBank], 2);
      drain();
    }

    // Aborts, duplicates and dropped reads are never members, and TLAST on any of them ends the
    // packet with a close that has no member of its own.
    {
      const uint64_t groups = groups_closed_[2];
      const uint64_t by_last = closed_by_[kByLast];
      Request base = plane_base();
      Request first = plane_read(base, 1);
      transfer(first, 0);
      transfer(first, 0);  // duplicate tag
      Request abort = random_request(first.tag);
      abort.kind = kKindAbort;
      transfer(abort, 0);
      Request far = plane_read(base, 2);
      far.die = options_.die_count < 128 ? options_.die_count : 0;
      if (options_.die_count < 128) transfer(far, 0);  // a die the build lacks
      transfer(plane_read(base, 3), 0);
      transfer(dropped_request(), 1);
      idle(6);
      expect_delta("group around dropped requests", groups, groups_closed_[2], 1);
      expect_delta("closes at TLAST", by_last, closed_by_[kByLast], 1);
      drain();
    }

    // The gap ends a packet after gap cycles without a transfer: a read in the last cycle of the
    // gap joins, one a cycle later starts a new packet. A gap of 0 acts as 1.
    for (int gap : {1, 0, 3, 16}) {
      plane_mode(1, gap);
      const int span = std::max(gap, 1);
      const uint64_t groups = groups_closed_[2];
      const uint64_t by_gap = closed_by_[kByGap];
      const uint64_t opens = groups_opened_;
      Request base = plane_base();
      transfer(plane_read(base, 0), 0);
      idle(span - 1);
      transfer(plane_read(base, 1), 0);
      idle(span);
      transfer(plane_read(base, 2), 0);
      transfer(plane_read(base, 3), 1);
      idle(5);
      expect_delta("groups opened across the gap", opens, groups_opened_, 2);
      expect_delta("groups of two across the gap", groups, groups_closed_[2], 2);
      expect_delta("closes by the gap", by_gap, closed_by_[kByGap], 1);
      drain();
    }

    // An XOR member read between two transfers is no transfer: it is not a member and it does
    // not restart the gap.
    if (!options_.lean) {
      plane_mode(1, 2);
      const uint64_t groups = groups_closed_[2];
      const uint64_t opens = groups_opened_;
      Request base = plane_base();
      transfer(plane_read(base, 0), 0);
      member_.valid = true;
      member_.member_ctx = hosts_ + 5;
      member_.req = plane_read(base, 1);
      member_.deadline = random_member_deadline();
      step();
      if (member_.valid) error("member read not taken in its cycle");
      transfer(plane_read(base, 2), 0);
      member_.valid = true;
      member_.member_ctx = hosts_ + 6;
      member_.req = plane_read(base, 3);
      member_.deadline = random_member_deadline();
      step();
      step();
      transfer(plane_read(base, 1), 1);
      idle(5);
      expect_delta("groups opened around member reads", opens, groups_opened_, 1);
      expect_delta("group of two around a member read", groups, groups_closed_[2], 1);
      drain();
    }

    // Die-wide mode ignores TLAST: no group and no count.
    plane_mode(0, 16);
    {
      const uint64_t opens = groups_opened_;
      Request base = plane_base();
      for (int i = 0; i < 4; i++) transfer(plane_read(base, i), i == 3);
      for (int i = 0; i < 3; i++) transfer(plane_read(base, i), 0);
      idle(20);
      expect_delta("groups in die-wide mode", opens, groups_opened_, 0);
      drain();
    }
  }

  // Every slot held: a packet is taken singly and counted, and the slots come back once the
  // scheduler frees them.
  void test_plane_slots() {
    drive_readies(100, 100, 100, 100);
    plane_mode(1, 4);
    frees_enabled_ = false;
    const uint64_t opens = groups_opened_;
    for (int slot = 0; slot < kGroupSlots; slot++) {
      Request base = plane_base();
      Request first = plane_read(base, slot & 3);
      transfer(first, 0);
      transfer(dropped_request(), 1);
      idle(1);
      complete(first.tag, 0);
    }
    idle(6);
    expect_delta("groups on every slot", opens, groups_opened_, kGroupSlots);
    if (slots_held_ != kGroupSlots) error("%d slots held, expected all", slots_held_);
    const uint64_t no_slot = singles_[kNoSlot];
    {
      Request base = plane_base();
      transfer(plane_read(base, 0), 0);
      transfer(plane_read(base, 1), 0);
      transfer(plane_read(base, 2), 1);
      idle(4);
    }
    expect_delta("reads without a slot", no_slot, singles_[kNoSlot], 3);
    expect_delta("groups without a slot", opens + kGroupSlots, groups_opened_, 0);

    // One slot back, and the next packet takes it.
    frees_enabled_ = true;
    while (slots_held_ == kGroupSlots) step();
    frees_enabled_ = false;
    idle(1);
    {
      Request base = plane_base();
      transfer(plane_read(base, 3), 0);
      transfer(plane_read(base, 2), 1);
      idle(4);
    }
    expect_delta("group on a returned slot", opens + kGroupSlots, groups_opened_, 1);
    frees_enabled_ = true;
    drain();
  }

  // Reset in the middle of a packet ends it and frees every slot. A packet may start in the
  // first cycle after reset.
  void test_plane_reset() {
    drive_readies(100, 100, 100, 100);
    plane_mode(1, 16);
    frees_enabled_ = false;
    for (int i = 0; i < 5; i++) {
      Request base = plane_base();
      transfer(plane_read(base, 0), 0);
      transfer(plane_read(base, 1), 1);
      idle(4);
    }
    Request base = plane_base();
    transfer(plane_read(base, 2), 0);
    transfer(plane_read(base, 3), 0);
    reset(3);
    frees_enabled_ = true;
    allocs_ = completions_ = 0;
    const uint64_t opens = groups_opened_;
    const uint64_t groups = groups_closed_[2];
    base = plane_base();
    Request first = plane_read(base, 3);
    transfer(first, 0);
    transfer(plane_read(base, 0), 1);
    idle(6);
    expect_delta("group in the first cycle after reset", opens, groups_opened_, 1);
    expect_delta("group of two after reset", groups, groups_closed_[2], 1);
    drain();
  }

  // RANDOM PACKETS
  // Packets of one to four reads of one page, with fields changed, planes repeated, dropped
  // requests, aborts, TLAST early or missing, and pauses around the gap.
  struct PacketPlan {
    bool active = false;
    Request base;
    int order[4] = {0, 1, 2, 3};
    int count = 0;
    int size = 0;
  };

  void drive_packets(int request_percent) {
    if (host_.valid) return;
    if (pause_left_ > 0) {
      pause_left_--;
      return;
    }
    if (static_cast<int>(rng_() % 100) >= request_percent) return;
    if (!plan_.active) {
      plan_.active = true;
      plan_.base = random_request(0);
      plan_.base.die = static_cast<int>(rng_() % std::min(4, options_.die_count));
      plan_.count = 0;
      plan_.size = 1 + static_cast<int>(rng_() % 4);
      std::shuffle(std::begin(plan_.order), std::end(plan_.order), rng_);
    }
    Request r = plan_.base;
    const int tag = random_free_tag();
    r.tag = tag >= 0 ? tag : static_cast<int>(rng_() % hosts_);
    r.plane = plan_.order[plan_.count % 4];
    r.cwmask = rng_() & 0xF;
    r.budget = (rng_() % 4 == 0) ? 0 : static_cast<int>(budget_min_ + rng_() % budget_span_);
    const int roll = rng_() % 100;
    if (roll < 4) {
      r.die = (r.die + 1) % options_.die_count;
    } else if (roll < 7) {
      r.wl ^= 1 << (rng_() % 10);
    } else if (roll < 10) {
      r.pt ^= 1 + static_cast<int>(rng_() % 3);
    } else if (roll < 12) {
      r.host ^= 1;
    } else if (roll < 16) {
      r.plane = plan_.order[0];
    } else if (roll < 20) {
      r.kind = kKindAbort;
      r.tag = rng_() % hosts_;
    } else if (roll < 23) {
      r.tag = last_tag_;
    } else if (roll < 25) {
      r.kind = 2 + (rng_() & 1);
    }
    if (rng_() % 50 == 0) cfg_.bank ^= 1;
    plan_.count++;
    host_.valid = true;
    host_.req = r;
    host_.last = plan_.count >= plan_.size || rng_() % 25 == 0;
    last_tag_ = r.tag;
    if (host_.last) {
      plan_.active = false;
    } else if (rng_() % 8 == 0) {
      pause_left_ = static_cast<int>(rng_() % (std::max(cfg_.plane_gap, 1) + 3));
      if (rng_() % 3 == 0) plan_.active = false;
    }
  }

  void test_plane_random(int gap, int independent) {
    rng_.seed(options_.seed + 31 + gap);
    usec_period_ = 3;
    react_to_deadline_ = true;
    free_delay_ = 60;
    plane_mode(independent, gap);
    for (int i = 0; i < options_.cycles / 2; i++) {
      drive_readies(60, 85, 75, 70);
      drive_packets(80);
      if (rng_() % 100 == 0) drive_member(100);
      drive_policy(30, 10);
      step();
    }
    plan_.active = false;
    pause_left_ = 0;
    drain();
    free_delay_ = 40;
  }

  // WORDLINE INTERPOLATION
  // One read at the wordline on a free tag, with jobs completed until a tag is free.
  void send_wordline(int wl) {
    uint64_t limit = cycle_ + 2000;
    int tag = random_free_tag();
    while (tag < 0 && cycle_ < limit) {
      drive_policy(100, 0);
      step();
      tag = random_free_tag();
    }
    if (tag < 0) {
      error("watchdog: no free tag");
      return;
    }
    host_.valid = true;
    host_.req = random_request(tag);
    host_.req.wl = wl;
    while (host_.valid && cycle_ < limit) {
      drive_policy(60, 0);
      step();
    }
    if (host_.valid) error("watchdog: request not accepted");
  }

  void sweep_wordlines(const Config& cfg) {
    cfg_ = cfg;
    for (int wl = 0; wl < 1024; wl++) send_wordline(wl);
  }

  // A wordline whose lookup under state 'seen' differs from that under every other state,
  // or failing that from the states next to it, or -1.
  int telling_wordline(const std::vector<Config>& states, size_t seen) {
    for (int reach : {static_cast<int>(states.size()), 1}) {
      std::vector<int> found;
      for (int wl = 0; wl < 1024; wl++) {
        const Lookup want = lookup_of(wl, states[seen]);
        bool tells = true;
        for (size_t j = 0; j < states.size(); j++) {
          if (j == seen || std::abs(static_cast<int>(j) - static_cast<int>(seen)) > reach) continue;
          if (lookup_of(wl, states[j]) == want) tells = false;
        }
        if (tells) found.push_back(wl);
      }
      if (!found.empty()) return found[rng_() % found.size()];
    }
    return -1;
  }

  struct Write {
    int access;  // APB access cycle, counted from the first request
    Config after;
  };

  // A request in every cycle around the writes. A write reaches the register outputs in
  // the cycle after its access cycle A, and requests from A + 4 on see it. Each request
  // takes a wordline on which its own state differs from the others, so a request that
  // saw another state, or fields of two, gives another lookup.
  void run_writes(const char* what, const std::vector<Write>& writes) {
    drain();
    drive_readies(100, 100, 100, 100);
    const Config before = cfg_;
    std::vector<Config> states{before};
    for (const Write& w : writes) states.push_back(w.after);
    idle(4);
    const uint64_t base = cycle_;
    const int span = writes.back().access + 8;
    for (int rel = 0; rel < span; rel++) {
      for (const Write& w : writes)
        if (rel == w.access + 1) cfg_ = w.after;
      size_t seen = 0;
      for (size_t k = 0; k < writes.size(); k++)
        if (rel >= writes[k].access + 4) seen = k + 1;
      int wl = telling_wordline(states, seen);
      if (wl < 0) {
        error("%s: no wordline tells state %zu from the others", what, seen);
        wl = rng_() & 0x3FF;
      }
      const int tag = random_free_tag();
      if (tag < 0) {
        error("%s: no free tag", what);
        break;
      }
      host_.valid = true;
      host_.req = random_request(tag);
      host_.req.wl = wl;
      step();
      if (host_.valid) {
        error("%s: request %d cycles after the start not accepted", what, rel);
        break;
      }
      const Lookup want = lookup_of(wl, states[seen]);
      if (!top_->lookup_valid || top_->lookup_zone != want.zone || !neighbour_matches(want.nbr) ||
          top_->lookup_min_conf != want.min_conf)
        error("%s: request %d cycles after the start, wl %d, should see state %zu: zone %d "
              "nbr %d/%d/%d/%d conf %d, got zone %d nbr %d/%d/%d/%d conf %d",
              what, rel, wl, seen, want.zone, want.nbr.valid, want.nbr.zone, want.nbr.weight,
              want.nbr.extrap, want.min_conf, top_->lookup_zone, top_->lookup_nbr_valid,
              top_->lookup_nbr_zone, top_->lookup_weight, top_->lookup_extrap,
              top_->lookup_min_conf);
    }
    if (cycle_ - base < static_cast<uint64_t>(span)) error("%s: ended early", what);
    drain();
  }

  void test_interp_writes() {
    rng_.seed(options_.seed + 17);
    usec_period_ = 4;
    const Config base;
    cfg_ = base;
    Config zone1 = base;
    zone1.zone1 = 300;
    run_writes("ZONE1", {{2, zone1}});
    cfg_ = base;
    Config zone0 = base;
    zone0.zone0 = 0;
    run_writes("ZONE0 to 0", {{3, zone0}});
    cfg_ = base;
    Config zone2 = base;
    zone2.zone2 = 700;
    run_writes("ZONE2", {{2, zone2}});
    cfg_ = base;
    Config wl_last = base;
    wl_last.wl_last = 850;
    run_writes("WL_LAST", {{2, wl_last}});
    cfg_ = base;
    Config disabled = base;
    disabled.interp_enable = 0;
    Config enabled = base;
    enabled.min_conf = 9;
    run_writes("INTERP_CFG clear then set", {{2, disabled}, {6, enabled}});
    // Accesses two cycles apart, the closest APB allows.
    cfg_ = base;
    std::vector<Write> chain;
    Config step_cfg = base;
    step_cfg.zone2 = 650;
    chain.push_back({2, step_cfg});
    step_cfg.wl_last = 700;
    chain.push_back({4, step_cfg});
    step_cfg.min_conf = 12;
    chain.push_back({6, step_cfg});
    step_cfg.zone0 = 250;
    chain.push_back({8, step_cfg});
    step_cfg.zone1 = 200;
    chain.push_back({10, step_cfg});
    run_writes("back-to-back writes", chain);
    cfg_ = base;
    idle(4);
  }

  void test_interp_empty_zones() {
    rng_.seed(options_.seed + 19);
    drive_readies(100, 100, 100, 100);
    usec_period_ = 4;
    struct Layout {
      int zone0, zone1, zone2, wl_last;
    };
    // ZONE0 of 0, ZONE1 below ZONE0, ZONE2 below ZONE1, WL_LAST below ZONE2 and below
    // ZONE1, WL_LAST inside zone 3 with wordlines past it, and collapsed zones.
    const Layout layouts[] = {
        {0, 400, 800, 1000},  {500, 300, 800, 1000}, {100, 600, 400, 1023},
        {100, 400, 800, 600}, {100, 400, 800, 300},  {100, 400, 800, 850},
        {300, 300, 300, 1023}, {0, 0, 0, 0},         {1023, 1023, 1023, 1023},
        {0, 1, 2, 2},
    };
    for (const Layout& l : layouts) {
      Config cfg;
      cfg.zone0 = l.zone0;
      cfg.zone1 = l.zone1;
      cfg.zone2 = l.zone2;
      cfg.wl_last = l.wl_last;
      sweep_wordlines(cfg);
    }
    for (int i = 0; i < 8; i++) {
      Config cfg;
      cfg.zone0 = rng_() & 0x3FF;
      cfg.zone1 = rng_() & 0x3FF;
      cfg.zone2 = rng_() & 0x3FF;
      cfg.wl_last = rng_() & 0x3FF;
      cfg.min_conf = rng_() & 0xF;
      cfg_ = cfg;
      for (int j = 0; j < 200; j++) send_wordline(rng_() & 0x3FF);
    }
    cfg_ = Config();
    drain();
  }

  // Full sweeps over layouts with distances from 2 to several hundred, so that every
  // weight is entered and left on both sides of a centre.
  void test_interp_weight_edges() {
    rng_.seed(options_.seed + 23);
    drive_readies(100, 100, 100, 100);
    usec_period_ = 4;
    for (auto& side : weights_seen_[0])
      for (auto& count : side) count = 0;
    struct Layout {
      int zone0, zone1, zone2, wl_last;
    };
    const Layout layouts[] = {
        {100, 400, 800, 1000}, {2, 4, 6, 7},    {16, 48, 80, 111},
        {1, 18, 35, 1023},     {300, 317, 700, 1023}, {33, 66, 99, 132},
    };
    for (const Layout& l : layouts) {
      Config cfg;
      cfg.zone0 = l.zone0;
      cfg.zone1 = l.zone1;
      cfg.zone2 = l.zone2;
      cfg.wl_last = l.wl_last;
      sweep_wordlines(cfg);
    }
    cfg_ = Config();
    drain();
    for (int side = 0; side < 2; side++)
      for (int t = 0; t < 16; t++)
        if (weights_seen_[0][side][t] == 0)
          error("weight %d toward the zone %s never seen", t, side ? "above" : "below");
  }

  // EDGE EXTRAPOLATION
  // Writes of INTERP_CFG.edge alone, with the enable bit and next to boundary writes,
  // with a request in every cycle around them.
  void test_extrap_writes() {
    rng_.seed(options_.seed + 29);
    usec_period_ = 4;
    Config base;
    cfg_ = base;
    Config edge_on = base;
    edge_on.interp_edge = 1;
    run_writes("INTERP_CFG.edge set", {{2, edge_on}});
    cfg_ = edge_on;
    run_writes("INTERP_CFG.edge clear", {{3, base}});
    cfg_ = edge_on;
    Config disabled = edge_on;
    disabled.interp_enable = 0;
    run_writes("INTERP_CFG.enable clear with edge set", {{2, disabled}, {5, edge_on}});
    cfg_ = base;
    Config both = base;
    both.interp_edge = 1;
    both.min_conf = 7;
    run_writes("INTERP_CFG.edge and min_conf together", {{2, both}});
    // An empty zone 1 makes zone 2 extrapolate from zone 3 below its centre, and the
    // lower WL_LAST moves the centre of zone 3 below wordlines that interpolated.
    cfg_ = edge_on;
    std::vector<Write> chain;
    Config step_cfg = edge_on;
    step_cfg.zone1 = 50;
    chain.push_back({2, step_cfg});
    step_cfg.wl_last = 850;
    chain.push_back({4, step_cfg});
    step_cfg.interp_edge = 0;
    chain.push_back({6, step_cfg});
    step_cfg.zone2 = 1000;
    chain.push_back({8, step_cfg});
    step_cfg.interp_edge = 1;
    step_cfg.min_conf = 11;
    chain.push_back({10, step_cfg});
    run_writes("edge between boundary writes", chain);
    cfg_ = Config();
    idle(4);
  }

  struct Layout {
    int zone0, zone1, zone2, wl_last;
  };

  Config layout_config(const Layout& l, int enable, int edge) {
    Config cfg;
    cfg.zone0 = l.zone0;
    cfg.zone1 = l.zone1;
    cfg.zone2 = l.zone2;
    cfg.wl_last = l.wl_last;
    cfg.interp_enable = enable;
    cfg.interp_edge = edge;
    return cfg;
  }

  // Full sweeps of every wordline under layouts with empty zones, zones of one
  // wordline, wordlines past WL_LAST and centres that meet, each with the edge bit
  // set and clear and with the enable bit clear. The cases below are counted from the
  // reference, so a sweep that misses one fails.
  void test_extrap_choice() {
    rng_.seed(options_.seed + 31);
    drive_readies(100, 100, 100, 100);
    usec_period_ = 4;
    for (auto& zone : extrap_seen_)
      for (auto& count : zone) count = 0;
    uint64_t past_last_extrap = 0;
    uint64_t past_last_none = 0;
    uint64_t blocked_by_edge = 0;
    uint64_t blocked_by_enable = 0;
    uint64_t no_pair_either_side = 0;
    uint64_t interp_with_edge = 0;
    uint64_t equal_centres = 0;
    const Layout layouts[] = {
        {100, 400, 800, 1000}, {0, 400, 800, 1000},   {500, 300, 800, 1000},
        {100, 600, 400, 1023}, {100, 400, 800, 600},  {100, 400, 800, 300},
        {100, 400, 800, 850},  {300, 300, 300, 1023}, {0, 0, 0, 0},
        {1023, 1023, 1023, 1023}, {0, 1, 2, 2},       {1, 1, 2, 5},
        {100, 100, 500, 700},  {100, 500, 500, 700},  {0, 0, 500, 700},
        {200, 600, 1023, 1023}, {500, 520, 540, 560}, {2, 4, 6, 7},
    };
    auto tally = [&](const Config& cfg) {
      const Zones g = zones_of(cfg);
      for (int z = 0; z + 1 < 4; z++)
        if (g.centre[z] == g.centre[z + 1]) equal_centres++;
      for (int wl = 0; wl < 1024; wl++) {
        const Neighbour n = neighbour_of(wl, cfg);
        const int z = zone_of(wl, cfg);
        Config flipped = cfg;
        flipped.interp_edge = 1;
        const Neighbour with_edge = neighbour_of(wl, flipped);
        flipped.interp_enable = 1;
        const Neighbour enabled = neighbour_of(wl, flipped);
        if (z == 3 && wl > cfg.wl_last) (n.extrap ? past_last_extrap : past_last_none)++;
        if (!cfg.interp_edge && with_edge.extrap) blocked_by_edge++;
        if (!cfg.interp_enable && enabled.valid) blocked_by_enable++;
        if (cfg.interp_enable && cfg.interp_edge && !n.valid && wl != g.centre[z] && !g.empty[z])
          no_pair_either_side++;
        if (cfg.interp_edge && n.valid && !n.extrap) interp_with_edge++;
      }
    };
    for (const Layout& l : layouts) {
      for (int mode = 0; mode < 3; mode++) {
        const Config cfg = layout_config(l, mode != 2, mode != 1);
        tally(cfg);
        sweep_wordlines(cfg);
      }
    }
    for (int i = 0; i < 12; i++) {
      Config cfg;
      cfg.zone0 = rng_() & 0x3FF;
      cfg.zone1 = rng_() & 0x3FF;
      cfg.zone2 = rng_() & 0x3FF;
      cfg.wl_last = rng_() & 0x3FF;
      cfg.min_conf = rng_() & 0xF;
      cfg.interp_edge = 1;
      cfg.interp_enable = (i % 4) != 3;
      tally(cfg);
      cfg_ = cfg;
      for (int j = 0; j < 200; j++) send_wordline(rng_() & 0x3FF);
    }
    cfg_ = Config();
    drain();
    const char* names[4][2] = {{"zone 0 from zone 1", "zone 0 from zone 1"},
                               {"zone 1 from zone 0", "zone 1 from zone 2"},
                               {"zone 2 from zone 1", "zone 2 from zone 3"},
                               {"zone 3 from zone 2", "zone 3 from zone 2"}};
    for (int z = 0; z < 4; z++)
      for (int up = 0; up < 2; up++) {
        if ((z == 0 && !up) || (z == 3 && up)) {
          if (extrap_seen_[z][up] != 0) error("zone %d extrapolated from a zone that is not there", z);
          continue;
        }
        if (extrap_seen_[z][up] == 0) error("no read extrapolated in %s", names[z][up]);
      }
    if (past_last_extrap == 0) error("no read past WL_LAST extrapolated");
    if (past_last_none == 0) error("no read past WL_LAST went without a neighbour");
    if (blocked_by_edge == 0) error("no read was held back by a clear edge bit");
    if (blocked_by_enable == 0) error("no read was held back by a clear enable bit");
    if (no_pair_either_side == 0) error("no read found a pair on neither side");
    if (interp_with_edge == 0) error("no read interpolated with the edge bit set");
    std::printf("  extrapolated reads by zone and side: %llu %llu %llu %llu %llu %llu\n",
                static_cast<unsigned long long>(extrap_seen_[0][1]),
                static_cast<unsigned long long>(extrap_seen_[1][0]),
                static_cast<unsigned long long>(extrap_seen_[1][1]),
                static_cast<unsigned long long>(extrap_seen_[2][0]),
                static_cast<unsigned long long>(extrap_seen_[2][1]),
                static_cast<unsigned long long>(extrap_seen_[3][0]));
    std::printf("  past WL_LAST %llu extrapolated, %llu without; held back by edge %llu, by "
                "enable %llu; adjacent centres equal in %llu layouts\n",
                static_cast<unsigned long long>(past_last_extrap),
                static_cast<unsigned long long>(past_last_none),
                static_cast<unsigned long long>(blocked_by_edge),
                static_cast<unsigned long long>(blocked_by_enable),
                static_cast<unsigned long long>(equal_centres));
  }

  // Layouts whose outer halves span the weights from 0 to 15 toward both sides.
  void test_extrap_weight_edges() {
    rng_.seed(options_.seed + 37);
    drive_readies(100, 100, 100, 100);
    usec_period_ = 4;
    for (auto& side : weights_seen_[1])
      for (auto& count : side) count = 0;
    const Layout layouts[] = {
        {500, 520, 540, 560}, {100, 400, 800, 1000}, {16, 48, 80, 111},
        {600, 100, 700, 1023}, {300, 700, 700, 1023},
    };
    for (const Layout& l : layouts) sweep_wordlines(layout_config(l, 1, 1));
    cfg_ = Config();
    drain();
    for (int side = 0; side < 2; side++)
      for (int t = 0; t < 16; t++)
        if (weights_seen_[1][side][t] == 0)
          error("extrapolated weight %d from the zone %s never seen", t, side ? "above" : "below");
  }

  // TEMPERATURE SAMPLING
  // A DIE_TEMP write replaces the four bytes of its word at once.
  void write_die_word(int word) {
    for (int byte = 0; byte < 4; byte++) die_temp_[4 * word + byte] = signed_byte(rng_());
  }

  struct TempWrite {
    int access;  // APB access cycle, counted from the first request
    bool cfg;    // TEMP_CFG, else the DIE_TEMP word under test
    int enable;
    int ref;
    int temps[4];
  };

  struct TempState {
    int enable;
    int ref;
    int temps[4];
  };

  static TempWrite cfg_write(int access, int enable, int ref) {
    return TempWrite{access, true, enable, ref, {0, 0, 0, 0}};
  }

  static TempWrite die_write(int access, int t0, int t1, int t2, int t3) {
    return TempWrite{access, false, 0, 0, {t0, t1, t2, t3}};
  }

  // A request in every cycle around the writes, each to the next die of the word in
  // turn. The register file shows a TEMP_CFG write from the cycle after its access
  // cycle A and a DIE_TEMP write from A + 4 on, and the specification has requests
  // from A + 4 on see either. The expected difference comes from the register state
  // that the request must see, so a request that sees another state, or part of one,
  // gives another value wherever the states differ.
  void run_temp_writes(const char* what, int word, const TempState& before,
                       const std::vector<TempWrite>& writes, bool members) {
    cfg_.temp_enable = before.enable;
    cfg_.temp_ref = before.ref;
    for (int byte = 0; byte < 4; byte++) die_temp_[4 * word + byte] = before.temps[byte];
    drain();
    drive_readies(100, 100, 100, 100);
    idle(4);
    int access_last = 0;
    for (const TempWrite& w : writes) access_last = std::max(access_last, w.access);
    const int span = access_last + 8;
    int changes_seen = 0;
    int previous = 0;
    for (int rel = 0; rel < span; rel++) {
      for (const TempWrite& w : writes) {
        if (w.cfg && rel == w.access + 1) {
          cfg_.temp_enable = w.enable;
          cfg_.temp_ref = w.ref;
        }
        if (!w.cfg && rel == w.access + 4)
          for (int byte = 0; byte < 4; byte++) die_temp_[4 * word + byte] = w.temps[byte];
      }
      TempState seen = before;
      for (const TempWrite& w : writes) {
        if (rel < w.access + 4) continue;
        if (w.cfg) {
          seen.enable = w.enable;
          seen.ref = w.ref;
        } else {
          for (int byte = 0; byte < 4; byte++) seen.temps[byte] = w.temps[byte];
        }
      }
      const int byte = rel % 4;
      const int want = seen.enable ? signed_byte(seen.temps[byte]) - signed_byte(seen.ref) : 0;
      Request r;
      if (members) {
        int ctx = -1;
        for (int i = hosts_; i < total_ && ctx < 0; i++)
          if (!ctx_[i].live) ctx = i;
        if (ctx < 0) {
          error("%s: no free member context", what);
          break;
        }
        r = random_request(0);
        r.die = 4 * word + byte;
        member_.valid = true;
        member_.member_ctx = ctx;
        member_.req = r;
        member_.deadline = (usec_ + 1000) & kUsecMask;
      } else {
        const int tag = random_free_tag();
        if (tag < 0) {
          error("%s: no free tag", what);
          break;
        }
        r = random_request(tag);
        r.die = 4 * word + byte;
        host_.valid = true;
        host_.req = r;
      }
      step();
      if (host_.valid || member_.valid) {
        error("%s: request %d cycles after the start not accepted", what, rel);
        break;
      }
      const int got = signed_delta(top_->lookup_temp_delta);
      if (!top_->lookup_valid || got != want)
        error("%s: request %d cycles after the start, die %d: delta %d, should see %d "
              "(enable %d, T_ref %d, T_die %d)",
              what, rel, r.die, got, want, seen.enable, signed_byte(seen.ref),
              signed_byte(seen.temps[byte]));
      if (rel > 0 && want != previous) changes_seen++;
      previous = want;
    }
    if (changes_seen == 0) error("%s: the expected difference never changed", what);
    drain();
  }

  void test_temp_writes(bool members) {
    rng_.seed(options_.seed + 41);
    usec_period_ = 4;
    const int word = 5;
    const TempState warm{1, 25, {25, 30, -10, 0}};
    run_temp_writes("DIE_TEMP word", word, warm, {die_write(2, 90, -40, 127, -128)}, members);
    run_temp_writes("TEMP_CFG T_ref", word, warm, {cfg_write(2, 1, -60)}, members);
    // Values where a request that took the enable bit of one state and T_ref of the
    // other would see neither difference.
    run_temp_writes("TEMP_CFG enable clear", word, warm, {cfg_write(3, 0, -50)}, members);
    const TempState cold{0, 25, {60, -20, 5, 100}};
    run_temp_writes("TEMP_CFG enable set", word, cold, {cfg_write(2, 1, -50)}, members);
    // Accesses two cycles apart, the closest APB allows, in both orders.
    run_temp_writes("DIE_TEMP then TEMP_CFG", word, warm,
                    {die_write(2, 70, 71, -72, -73), cfg_write(4, 1, 10)}, members);
    run_temp_writes("TEMP_CFG then DIE_TEMP", word, warm,
                    {cfg_write(2, 1, 10), die_write(4, 70, 71, -72, -73)}, members);
    run_temp_writes("DIE_TEMP twice", word, warm,
                    {die_write(2, 50, 51, 52, 53), die_write(4, -50, -51, -52, -53)}, members);
    run_temp_writes("TEMP_CFG clear then set", word, warm,
                    {cfg_write(2, 0, 25), cfg_write(4, 1, 100)}, members);
    // The last word, whose dies are the top ones of the build.
    run_temp_writes("DIE_TEMP last word", options_.die_count / 4 - 1, warm,
                    {die_write(2, -1, 1, -2, 2)}, members);
    cfg_ = Config();
  }

  // Both signed bytes at their ends: -128 - 127 and 127 - (-128), and every pair of
  // the extremes and zero with compensation enabled and disabled.
  void test_temp_extremes() {
    rng_.seed(options_.seed + 43);
    usec_period_ = 4;
    const int word = 3;
    const TempState ends{1, 127, {-128, 127, 0, -1}};
    run_temp_writes("extremes at T_ref 127", word, ends,
                    {cfg_write(2, 1, -128), cfg_write(4, 0, -128), cfg_write(6, 1, 0)}, false);
    const int values[] = {-128, -127, -1, 0, 1, 126, 127};
    for (int enable = 0; enable < 2; enable++) {
      for (int ref : values) {
        cfg_.temp_enable = enable;
        cfg_.temp_ref = ref;
        for (int i = 0; i < 7; i++) die_temp_[4 * word + i] = values[i];
        drain();
        for (int i = 0; i < 7; i++) {
          const int tag = random_free_tag();
          Request r = random_request(tag < 0 ? 0 : tag);
          r.die = 4 * word + i;
          send(r);
          const int want = enable ? values[i] - ref : 0;
          if (signed_delta(top_->lookup_temp_delta) != want)
            error("T_die %d, T_ref %d, enable %d: delta %d, expected %d", values[i], ref, enable,
                  signed_delta(top_->lookup_temp_delta), want);
        }
      }
    }
    cfg_ = Config();
    drain();
    if (deltas_seen_[0] == 0) error("no lookup with a difference of -255");
    if (deltas_seen_[510] == 0) error("no lookup with a difference of +255");
    std::printf("  lookups at -255, 0 and +255: %llu %llu %llu\n",
                static_cast<unsigned long long>(deltas_seen_[0]),
                static_cast<unsigned long long>(deltas_seen_[255]),
                static_cast<unsigned long long>(deltas_seen_[510]));
  }

  // UPDATE RECORD
  // Cache levels at both ends of the signed byte, and of mixed signs, pass the
  // completion queue unchanged, also when the cache holds off the update.
  void test_update_levels() {
    rng_.seed(options_.seed + 47);
    usec_period_ = 4;
    std::vector<std::vector<int>> patterns;
    patterns.push_back(std::vector<int>(kLevels, -128));
    patterns.push_back(std::vector<int>(kLevels, 127));
    std::vector<int> alternate;
    std::vector<int> mixed;
    const int mixed_values[] = {-1, 1, -64, 63, -127, 0, 64, -65, 127, -128, 100, -100, 2, -2, 80};
    for (int level = 0; level < kLevels; level++) {
      alternate.push_back(level % 2 ? 127 : -128);
      mixed.push_back(mixed_values[level]);
    }
    patterns.push_back(alternate);
    patterns.push_back(mixed);
    for (int held = 0; held < 2; held++) {
      for (const auto& pattern : patterns) {
        drain();
        drive_readies(100, 100, 100, 100);
        const int tag = random_free_tag();
        send(random_request(tag));
        idle(2);
        int levels[kLevels];
        for (int level = 0; level < kLevels; level++) levels[level] = pattern[level];
        const uint64_t before = updates_seen_;
        const uint64_t late_before = late_updates_;
        cmp_.has = true;
        cmp_.record = make_completion(tag, 0);
        cmp_.record.update = 1;
        cmp_.record.levels = 0x7FFF;
        cmp_.record.offsets = level_bits(levels);
        if (held) {
          // Shown while the cache is ready, then taken in a cycle in which it is not, so
          // the update waits in the pending register.
          cpl_ready_ = 0;
          idle(6);
          cpl_ready_ = 1;
          upd_ready_ = 0;
          idle(3);
          upd_ready_ = 1;
          if (late_updates_ == late_before) error("the held record did not wait for the cache");
        }
        for (int i = 0; i < 40 && updates_seen_ == before; i++) step();
        const bool seen = updates_seen_ != before;
        if (seen) {
          for (int level = 0; level < kLevels; level++) {
            const int value = signed_byte(static_cast<int>(last_upd_offsets_.get(8 * level, 8)));
            if (value != levels[level])
              error("update level %d is %d, sent %d (%s)", level, value, levels[level],
                    held ? "held" : "direct");
          }
        }
        if (!seen) error("no update for the record sent (%s)", held ? "held" : "direct");
      }
    }
    drive_readies(100, 100, 100, 100);
    drain();
  }

  // STATE
  Options options_;
  std::unique_ptr<Vrrm_jobs> top_;
  int hosts_;
  int total_;
  std::vector<Context> ctx_;
  std::mt19937 rng_{1};
  Config cfg_;
  struct Applied {
    Config cfg;
    bool in_reset;
  };
  std::deque<Applied> history_{3, Applied{Config(), true}};  // last three cycles, oldest first
  int die_temp_[128] = {};  // DIE_TEMP bytes as the register file shows them
  uint64_t deltas_seen_[511] = {};
  Bits last_upd_offsets_;
  uint64_t weights_seen_[2][2][16] = {};  // by extrapolation, neighbour above, weight
  uint64_t extrap_seen_[4][2] = {};       // by zone, neighbour above
  uint64_t neighbours_seen_ = 0;
  uint64_t cycle_ = 0;
  uint32_t usec_ = 1000;
  int usec_period_ = 4;
  int budget_min_ = 100;
  int budget_span_ = 400;
  bool react_to_deadline_ = true;
  int drain_percent_ = 0;
  uint32_t drain_base_ = 0;  // drain deadline formed in the cycle before

  int rst_n_ = 0;
  int cache_ready_ = 1;
  int first_room_ = 1;
  int cpl_ready_ = 1;
  int xcpl_ready_ = 1;
  int upd_ready_ = 1;
  int tev_ready_ = 1;
  int abt_ready_ = 1;
  Pending host_;
  Pending member_;
  CmpDrive cmp_;
  ArmDrive arm_;
  int last_tag_ = 0;

  Expect expect_;
  std::deque<std::pair<int, int>> abt_queue_;
  std::vector<std::pair<int, int>> abt_staged_;
  std::deque<Completion> cpl_queue_;
  std::deque<Update> upd_queue_;
  std::deque<std::pair<int, int>> abort_events_;
  struct TimerEvent {
    int ctx, gen, kind;
  };
  std::deque<TimerEvent> timer_events_;
  std::deque<std::pair<int, int>> completions_wanted_;
  bool tev_was_valid_ = false;
  bool tev_taken_last_ = false;
  bool cpl_shown_ = false;

  int errors_ = 0;
  int passed_ = 0;
  int failed_ = 0;
  uint64_t phase_jobs_ = 0;
  uint64_t allocs_ = 0;
  uint64_t completions_ = 0;
  uint64_t dup_seen_ = 0;
  uint64_t bad_seen_ = 0;
  uint64_t aborts_seen_ = 0;
  uint64_t updates_seen_ = 0;
  uint64_t late_updates_ = 0;
  uint64_t deadline_events_ = 0;
  uint64_t decode_events_ = 0;

  // MULTI-PLANE STATE
  Group group_;
  Packet packet_;
  std::vector<int> slot_state_ = std::vector<int>(kGroupSlots, kSlotFree);
  int slots_held_ = 0;
  std::deque<CloseDue> closes_due_;
  std::vector<std::pair<uint64_t, int>> frees_planned_;  // due cycle and slot
  FreeDrive free_drive_;
  bool frees_enabled_ = true;
  int free_delay_ = 40;
  PacketPlan plan_;
  int pause_left_ = 0;
  uint64_t groups_opened_ = 0;
  uint64_t groups_closed_[kGroupMembers + 1] = {};  // by members at the close
  uint64_t closed_by_[kCauses] = {};
  uint64_t singles_[kReasons] = {};
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Options options;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg == "--seed" && i + 1 < argc) options.seed = std::strtoul(argv[++i], nullptr, 0);
    if (arg == "--cycles" && i + 1 < argc) options.cycles = std::atoi(argv[++i]);
    if (arg == "--lean") options.lean = true;
    if (arg == "--die-count" && i + 1 < argc) options.die_count = std::atoi(argv[++i]);
    if (arg == "--ctx-count" && i + 1 < argc) options.ctx_count = std::atoi(argv[++i]);
    if (arg == "--coverage-file" && i + 1 < argc) options.coverage_file = argv[++i];
  }
  int failed = 0;
  {
    Bench bench(options);
    bench.run_all();
    failed = bench.failed();
  }
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write(options.coverage_file.c_str());
#endif
  return failed == 0 ? 0 : 1;
}
