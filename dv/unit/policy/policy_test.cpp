#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vpolicy_unit_top.h"
#include "verilated.h"

// ENCODINGS
namespace {

constexpr int kCtxTotal = 32;
int ctx_limit = kCtxTotal;
bool soft_enabled = true;
constexpr int kLevels = 15;
constexpr int kSteps = 48;
constexpr int kGap = 10;
constexpr uint64_t kWatchdog = 2000000;

enum Status { kOk = 0, kUncorrectable, kErased, kProgInt, kAborted, kOpTimeout, kOpError, kDeadline };
enum Method { kFirst = 0, kDefault = 1, kTable = 2 };
enum StepResult { kDone = 0, kTimeout, kError, kTainted, kRemoved, kNotQueued };
enum DecClass { kPass = 0, kFail, kUntrusted, kClassErased, kClassPi };
enum TimerKind { kDeadlineTimer = 0, kDecodeTimer = 1 };
enum Fail { kFailNone = 0, kFailTimeout, kFailError, kFailTainted };
enum Stop { kStopNone = 0, kStopAbort, kStopDeadline };
enum EndClass { kEndNone = 0, kEndErased, kEndPi };

constexpr uint32_t kTrust = 90;
constexpr uint32_t kErasedOnes = 30000;
constexpr uint32_t kPiOnes = 200;

using Offsets = std::array<int, kLevels>;

Offsets zero_offsets() {
  Offsets o;
  o.fill(0);
  return o;
}

std::string offsets_text(const Offsets& o) {
  std::string s;
  for (int v : o) s += std::to_string(v) + " ";
  return s;
}

// WIDE PORT HELPERS
template <typename W>
void put_bits(W& w, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    int b = lsb + i;
    uint32_t mask = 1u << (b % 32);
    if ((value >> i) & 1) {
      w[b / 32] |= mask;
    } else {
      w[b / 32] &= ~mask;
    }
  }
}

template <typename W>
uint64_t get_bits(const W& w, int lsb, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; ++i) {
    int b = lsb + i;
    v |= static_cast<uint64_t>((w[b / 32] >> (b % 32)) & 1) << i;
  }
  return v;
}

template <typename W>
void put_offsets(W& w, const Offsets& o) {
  for (int l = 0; l < kLevels; ++l) put_bits(w, 7 * l, 7, static_cast<uint64_t>(o[l]) & 0x7F);
}

template <typename W>
Offsets get_offsets(const W& w) {
  Offsets o;
  for (int l = 0; l < kLevels; ++l) {
    int v = static_cast<int>(get_bits(w, 7 * l, 7));
    o[l] = v >= 64 ? v - 128 : v;
  }
  return o;
}

// TABLES
struct Tables {
  int retry[2][4][kSteps][kLevels];
  int length[2][4];
  int level_pt[2][kLevels];
  int level_min[2][kLevels];
  int level_max[2][kLevels];
};

// REFERENCE MODEL
struct ExpStep {
  int gen, num, die, host, pt, mask, syn;
  Offsets offsets;
};
struct ExpCmp {
  int gen, status, pass, method, reads, step, levels, blkgen;
  bool hit, clamp, untrusted, update;
  Offsets offsets;
};
struct ExpArm {
  int step;
  bool on;
  int deadline;
};
struct ExpVrec {
  int gen, step, metric;
  Offsets offsets;
};
struct ExpExp {
  int gen, step;
  bool open;
};

struct ModelJob {
  bool allocated = false;
  int gen = 0, blkgen = 0, die = 0, host = 0, pt = 0, mask = 0, bank = 0;
  bool hit = false;
  Offsets start{};
  bool done = false;
  int stage = kFirst, step = 0, table_step = 0, reads = 0, passed = 0;
  bool untrusted = false;
  int received = 0;
  bool die_done = false;
  int fail = kFailNone;
  bool armed = false, fired = false;
  int metric = 0, step_pass = 0;
  bool step_untrusted = false;
  int step_end = kEndNone;
  int stop = kStopNone;
  bool rm_sent = false;
  Offsets current{};
  bool clamp = false;
  int best_metric = 0xFFFF;
};

struct DecodeRecord {
  int gen = 0, step = 0;
  bool open = false;
};

class Model {
 public:
  Tables* tables = nullptr;
  int budget = 8;
  ModelJob job[kCtxTotal];
  // The arbiter's expectation record follows the design's checked exp_
  // writes at the cycle they happen, so that results racing a write are
  // judged with the same timing.
  DecodeRecord record[kCtxTotal];
  std::deque<ExpStep> steps[kCtxTotal];
  std::deque<int> removals[kCtxTotal];
  std::deque<ExpCmp> completions[kCtxTotal];
  std::deque<ExpArm> arms[kCtxTotal];
  std::deque<ExpVrec> vrecs[kCtxTotal];
  std::deque<ExpExp> exps[kCtxTotal];
  long clamps = 0, stale = 0, untrusted_count = 0;

  void start(int ctx, int gen, bool hit, const Offsets& start, int blkgen, int die, int host, int pt,
             int mask, int bank) {
    ModelJob j;
    j.allocated = true;
    j.gen = gen;
    j.hit = hit;
    j.start = hit ? start : zero_offsets();
    j.current = j.start;
    j.blkgen = blkgen;
    j.die = die;
    j.host = host;
    j.pt = pt;
    j.mask = mask;
    j.bank = bank;
    job[ctx] = j;
    exps[ctx].push_back({gen, 0, true});
  }

  // A die step counts as a read when one of its ops went out, and a step
  // that never sent its DATA_OUT has no decode to wait for.
  void step_event(int ctx, int gen, int step, int result, bool issued, bool data_out, int deadline) {
    ModelJob& j = job[ctx];
    if (!live(j, gen)) return;
    if (result == kRemoved) {
      if (j.stop != kStopNone) complete(ctx, stop_status(j));
      return;
    }
    if (result == kNotQueued) return;
    if (step != j.step || j.die_done) return;
    j.die_done = true;
    if (issued) j.reads = std::min(j.reads + 1, 255);
    j.fail = result == kTimeout ? kFailTimeout
             : result == kError ? kFailError
             : result == kTainted ? kFailTainted
                                  : kFailNone;
    if (!data_out || (j.received & j.mask) == j.mask) {
      end_step(ctx);
    } else {
      j.armed = true;
      arms[ctx].push_back({j.step, true, deadline});
    }
  }

  // Decoder arbiter filter and classification, then the policy.
  void decode(uint64_t data) {
    int ctx = data & 0x1FF;
    int gen = (data >> 9) & 0xF;
    int step = (data >> 13) & 0x3F;
    int cw = (data >> 19) & 3;
    bool pass = (data >> 21) & 1;
    uint32_t corr = (data >> 22) & 0xFFF;
    int synd = (data >> 34) & 0x1FFF;
    uint32_t ones = (data >> 47) & 0xFFFF;
    bool synonly = (data >> 63) & 1;
    if (ctx >= kCtxTotal || !record[ctx].open || record[ctx].gen != gen ||
        record[ctx].step != step) {
      ++stale;
      return;
    }
    int cls;
    if (ones >= kErasedOnes) {
      cls = kClassErased;
    } else if (ones <= kPiOnes) {
      cls = kClassPi;
    } else if (pass && corr > kTrust) {
      cls = kUntrusted;
    } else {
      cls = pass ? kPass : kFail;
    }
    if (cls == kUntrusted) ++untrusted_count;

    ModelJob& j = job[ctx];
    if (!live(j, gen)) return;
    if (step != j.step || ((j.received >> cw) & 1) || !((j.mask >> cw) & 1)) return;
    j.received |= 1 << cw;
    j.metric += synd;
    if (!synonly) {
      if (cls == kPass) j.step_pass |= 1 << cw;
      if (cls == kUntrusted) j.step_untrusted = true;
      if (cls == kClassErased) j.step_end = kEndErased;
      if (cls == kClassPi) j.step_end = kEndPi;
    }
    if (j.die_done && (j.received & j.mask) == j.mask) {
      if (j.armed && !j.fired) arms[ctx].push_back({j.step, false, 0});
      end_step(ctx);
    }
  }

  void timer(int ctx, int gen, int kind, int step) {
    ModelJob& j = job[ctx];
    if (!live(j, gen)) return;
    if (kind == kDecodeTimer) {
      if (step == j.step && j.armed && !j.fired) {
        j.fired = true;
        end_step(ctx);
      }
    } else {
      stop(ctx, kStopDeadline);
    }
  }

  void abort(int ctx, int gen) {
    if (!live(job[ctx], gen)) return;
    stop(ctx, kStopAbort);
  }

  int level_mask(int bank, int pt) const {
    int m = 0;
    for (int l = 0; l < kLevels; ++l) {
      if (tables->level_pt[bank][l] == pt) m |= 1 << l;
    }
    return m;
  }

 private:
  static bool live(const ModelJob& j, int gen) { return j.allocated && j.gen == gen && !j.done; }
  static int stop_status(const ModelJob& j) { return j.stop == kStopAbort ? kAborted : kDeadline; }

  void stop(int ctx, int kind) {
    ModelJob& j = job[ctx];
    if (j.stop != kStopNone) return;
    j.stop = kind;
    if (!j.die_done && !j.rm_sent) {
      j.rm_sent = true;
      removals[ctx].push_back(j.gen);
    }
  }

  void end_step(int ctx) {
    ModelJob& j = job[ctx];
    if (j.fail == kFailNone) {
      j.passed |= j.step_pass;
      j.untrusted = j.untrusted || j.step_untrusted;
      vrecs[ctx].push_back({j.gen, j.step, j.metric, j.current});
      j.best_metric = std::min(j.best_metric, j.metric);
    }
    if (j.stop != kStopNone) return complete(ctx, stop_status(j));
    if (j.fail == kFailTimeout) return complete(ctx, kOpTimeout);
    if (j.fail == kFailError) return complete(ctx, kOpError);
    if (j.fail == kFailTainted) return dispatch(ctx, j.current, j.stage, j.table_step);
    if (j.step_end == kEndErased) return complete(ctx, kErased);
    if (j.step_end == kEndPi) return complete(ctx, kProgInt);
    if ((j.passed & j.mask) == j.mask) return complete(ctx, kOk);
    if (j.stage == kFirst && j.hit) return dispatch(ctx, zero_offsets(), kDefault, 0);
    int next = j.stage == kTable ? j.table_step + 1 : 1;
    int limit = std::min(std::min(tables->length[j.bank][j.pt], kSteps), budget);
    if (next > limit) return complete(ctx, kUncorrectable);
    Offsets o = zero_offsets();
    for (int l = 0; l < kLevels; ++l) {
      if (tables->level_pt[j.bank][l] != j.pt) continue;
      int v = tables->retry[j.bank][j.pt][next - 1][l];
      int lo = tables->level_min[j.bank][l];
      int hi = tables->level_max[j.bank][l];
      if (v < lo || v > hi) {
        v = v < lo ? lo : hi;
        j.clamp = true;
        ++clamp_steps;
      }
      o[l] = v;
    }
    if (clamp_steps) ++clamps;
    clamp_steps = 0;
    dispatch(ctx, o, kTable, next);
  }

  void dispatch(int ctx, const Offsets& o, int stage, int table_step) {
    ModelJob& j = job[ctx];
    j.step = (j.step + 1) & 0x3F;
    j.stage = stage;
    j.table_step = table_step;
    j.current = o;
    j.received = 0;
    j.die_done = false;
    j.fail = kFailNone;
    j.armed = j.fired = false;
    j.metric = 0;
    j.step_pass = 0;
    j.step_untrusted = false;
    j.step_end = kEndNone;
    exps[ctx].push_back({j.gen, j.step, true});
    steps[ctx].push_back(
        {j.gen, j.step, j.die, j.host, j.pt, j.mask & ~j.passed, j.mask & j.passed, o});
  }

  void complete(int ctx, int status) {
    ModelJob& j = job[ctx];
    j.done = true;
    exps[ctx].push_back({j.gen, 0, false});
    ExpCmp c;
    c.gen = j.gen;
    c.status = status;
    c.pass = j.passed & j.mask;
    c.method = j.stage;
    c.hit = j.hit;
    c.clamp = j.clamp;
    c.untrusted = j.untrusted;
    c.reads = j.reads;
    c.step = j.table_step;
    c.update = status == kOk && !(!j.hit && j.stage == kFirst);
    c.levels = level_mask(j.bank, j.pt);
    c.offsets = j.current;
    c.blkgen = j.blkgen;
    completions[ctx].push_back(c);
    last[ctx] = c;
  }

 public:
  ExpCmp last[kCtxTotal] = {};

 private:

  int clamp_steps = 0;
};

// SCENARIOS AND ENVIRONMENT
struct Scenario {
  std::string name;
  bool hit = false;
  Offsets start{};
  int pt = 0, bank = 0, mask = 0xF, die = 0, host = 1, blkgen = 0;
  Offsets target{};
  int tolerance[4] = {4, 4, 4, 4};
  int mode = 0;  // 0 normal, 1 erased, 2 program interrupted
  int untrusted_step = -1;
  std::map<int, int> die_fault;
  std::set<int> lost_decode;
  int stop_step = -1;
  int stop_kind = kStopAbort;
  bool stop_queued = true;
  int stop_before_die = -1;  // 1 before the die result, 0 after it, -1 either
  int queue_delay_step = -1;
  int duplicate_step = -1;
  int late_step = -1;
  bool soft_port = false;
  bool stale_gen_event = false;
  std::set<int> fault_before_data_out;  // the die fault comes before the DATA_OUT went out
  std::set<int> fault_no_ops;           // the die fault comes before any op went out
  bool fault_reach_random = false;
};

enum EventKind { kEvStep, kEvDecode, kEvTimer, kEvAbort };

struct Event {
  uint64_t time;
  int kind;
  int gen, step, code;
  uint64_t data;
  bool soft;
  bool step_scoped;
  bool burst = false;
  bool issued = false;
  bool data_out = false;
  int deadline = 0;
};

struct EnvJob {
  bool active = false;
  Scenario sc;
  int gen = 0;
  int step = 0;
  bool step_known = false;
  uint64_t step_start = 0;
  bool removed = false;
  uint64_t last_send = 0;
  uint64_t last_time = 0;
  std::vector<Event> events;
  std::map<int, Offsets> step_offsets;
  std::map<int, int> step_normal;
  std::map<int, int> step_syn;
  bool completed = false;
  int started_seq = 0;
  bool die_event_sent = false;
  bool rm_waiting = false;
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng(seed) {
    ctxp = std::make_unique<VerilatedContext>();
    top = std::make_unique<Vpolicy_unit_top>(ctxp.get());
    model.tables = &tables;
  }

  ~Bench() {
    top->final();
#if VM_COVERAGE
    if (!coverage_file.empty()) ctxp->coveragep()->write(coverage_file.c_str());
#endif
  }

  std::string coverage_file;

  bool check(bool ok, const std::string& what) {
    if (ok) {
      ++passed;
    } else {
      ++failed;
      if (failed < 40) std::printf("FAIL: %s (cycle %llu)\n", what.c_str(), (unsigned long long)now);
    }
    return ok;
  }

  int rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }

  // CLOCK
  void tick() {
    top->clk = 0;
    top->eval();
    observe_exp();
    sample();
    top->clk = 1;
    top->eval();
    ++now;
    if (now > kWatchdog) {
      check(false, "watchdog");
      std::exit(finish());
    }
  }

  void reset() {
    clear_inputs();
    top->rst_n = 0;
    for (int i = 0; i < 5; ++i) tick();
    top->rst_n = 1;
    tick();
  }

  void clear_inputs() {
    top->result_valid = 0;
    top->desc_wr_valid = 0;
    top->sev_valid = 0;
    top->s_hdec_valid = 0;
    top->s_sdec_valid = 0;
    top->tev_valid = 0;
    top->abt_valid = 0;
    top->tbl_wr_valid = 0;
    top->cfg_step_budget = model.budget;
    top->cfg_trust = kTrust;
    top->cfg_erased_ones = kErasedOnes;
    top->cfg_pi_ones = kPiOnes;
    top->step_ready = 1;
    top->rm_ready = 1;
  }

  // TABLE LOAD
  void table_write(int bank, int addr, uint32_t data) {
    top->tbl_wr_valid = 1;
    top->tbl_wr_bank = bank;
    top->tbl_wr_addr = addr;
    top->tbl_wr_data = data;
    tick();
    top->tbl_wr_valid = 0;
  }

  void load_tables() {
    for (int b = 0; b < 2; ++b) {
      for (int l = 0; l < kLevels; ++l) {
        tables.level_pt[b][l] = l % 4;
        int narrow = (b == 1 && (l % 3 == 0));
        tables.level_min[b][l] = narrow ? rand_int(-20, -8) : rand_int(-64, -50);
        tables.level_max[b][l] = narrow ? rand_int(8, 20) : rand_int(50, 63);
        uint32_t w = (tables.level_pt[b][l] & 3) | ((tables.level_min[b][l] & 0x7F) << 8) |
                     ((tables.level_max[b][l] & 0x7F) << 16) | (rand_int(0, 15) << 24);
        table_write(b, 0x5040 + 4 * l, w);
      }
      for (int pt = 0; pt < 4; ++pt) {
        tables.length[b][pt] = rand_int(6, 14);
        table_write(b, 0x5000 + 4 * pt, tables.length[b][pt] | (rand_int(0, 3) << 6));
        for (int s = 0; s < kSteps; ++s) {
          for (int l = 0; l < kLevels; ++l) tables.retry[b][pt][s][l] = rand_int(-64, 63);
          for (int w = 0; w < 4; ++w) {
            uint32_t d = 0;
            for (int i = 0; i < 4; ++i) {
              int l = 4 * w + i;
              if (l < kLevels) d |= (tables.retry[b][pt][s][l] & 0x7F) << (8 * i);
            }
            table_write(b, 0x4000 + pt * 0x400 + s * 0x10 + w * 4, d);
          }
        }
      }
    }
    // Writes outside the tables this unit holds must change nothing.
    table_write(0, 0x5200, 0xFFFFFFFF);
    table_write(0, 0x4000 + 0x300 + 0x10 * 47 + 0x0C + 0x400 * 3 + 0x100, 0x7F7F7F7F);
  }

  // Offsets that the table step reads after clamping, for choosing targets.
  Offsets table_offsets(int bank, int pt, int step) {
    Offsets o = zero_offsets();
    for (int l = 0; l < kLevels; ++l) {
      if (tables.level_pt[bank][l] != pt) continue;
      o[l] = std::max(tables.level_min[bank][l],
                      std::min(tables.level_max[bank][l], tables.retry[bank][pt][step - 1][l]));
    }
    return o;
  }

  Offsets random_offsets(int pt) {
    Offsets o = zero_offsets();
    for (int l = 0; l < kLevels; ++l) {
      if (l % 4 == pt) o[l] = rand_int(-30, 30);
    }
    return o;
  }

  // JOB START
  int free_ctx() {
    std::vector<int> free;
    for (int c = 0; c < ctx_limit; ++c) {
      if (!env[c].active) free.push_back(c);
    }
    if (free.empty()) return -1;
    return free[rand_int(0, static_cast<int>(free.size()) - 1)];
  }

  void start_job(int ctx, const Scenario& sc) {
    EnvJob& e = env[ctx];
    int gen = (e.gen + 1) & 0xF;
    e = EnvJob();
    e.active = true;
    e.sc = sc;
    e.sc.soft_port = sc.soft_port && soft_enabled;
    e.gen = gen;
    e.last_send = now;
    e.last_time = now;

    top->desc_wr_valid = 1;
    top->desc_wr_ctx = ctx;
    for (int i = 0; i < 4; ++i) top->desc_wr_data[i] = rng();
    put_bits(top->desc_wr_data, 0, 7, sc.die);
    put_bits(top->desc_wr_data, 35, 2, sc.pt);
    put_bits(top->desc_wr_data, 37, 4, sc.mask);
    put_bits(top->desc_wr_data, 41, 1, sc.host);
    put_bits(top->desc_wr_data, 42, 1, sc.bank);
    top->desc_wr_data[3] &= 0x7FFF;
    cycle(backpressure);
    top->desc_wr_valid = 0;
    cycle(backpressure);
    top->result_valid = 1;
    top->result_ctx = ctx;
    top->result_gen = gen;
    top->result_hit = sc.hit;
    Offsets start = sc.hit ? sc.start : zero_offsets();
    put_offsets(top->result_offsets, start);
    top->result_blkgen = sc.blkgen;
    model.start(ctx, gen, sc.hit, sc.start, sc.blkgen, sc.die, sc.host, sc.pt, sc.mask, sc.bank);
    cycle(backpressure);
    top->result_valid = 0;
    ++jobs_started;
    begin_step(ctx, 0, start, sc.mask, 0);
  }

  // STEP BEHAVIOUR OF THE SCHEDULER AND DECODERS
  uint64_t decode_word(int ctx, int gen, int step, int cw, bool synonly, const Offsets& o) {
    const Scenario& sc = env[ctx].sc;
    int dist = 0;
    for (int l = 0; l < kLevels; ++l) {
      if (l % 4 == sc.pt) dist += std::abs(o[l] - sc.target[l]);
    }
    bool pass = dist <= sc.tolerance[cw];
    uint64_t corr = pass ? std::min(dist * 2, static_cast<int>(kTrust)) : rand_int(0, 4095);
    uint64_t synd = std::min(8191, 3 * dist + 7 * cw + rand_int(0, 5));
    uint64_t ones = rand_int(kPiOnes + 1, kErasedOnes - 1);
    if (sc.mode == 1) {
      ones = rand_int(kErasedOnes, 65535);
      pass = false;
    } else if (sc.mode == 2) {
      ones = rand_int(0, kPiOnes);
      pass = true;
      corr = 0;
    }
    if (pass && sc.untrusted_step == step) corr = kTrust + 1 + rand_int(0, 100);
    uint64_t d = 0;
    d |= static_cast<uint64_t>(ctx);
    d |= static_cast<uint64_t>(gen) << 9;
    d |= static_cast<uint64_t>(step) << 13;
    d |= static_cast<uint64_t>(cw) << 19;
    d |= static_cast<uint64_t>(pass) << 21;
    d |= corr << 22;
    d |= synd << 34;
    d |= ones << 47;
    d |= static_cast<uint64_t>(synonly) << 63;
    return d;
  }

  void add_event(int ctx, uint64_t time, int kind, int step, int code, uint64_t data, bool scoped) {
    EnvJob& e = env[ctx];
    time = std::max(time, e.last_time + kGap);
    e.last_time = time;
    e.events.push_back({time, kind, e.gen, step, code, data, e.sc.soft_port, scoped});
  }

  void begin_step(int ctx, int step, const Offsets& o, int normal, int syn) {
    EnvJob& e = env[ctx];
    const Scenario& sc = e.sc;
    e.step = step;
    e.step_known = true;
    e.removed = false;
    e.die_event_sent = false;
    e.step_offsets[step] = o;
    e.step_normal[step] = normal;
    e.step_syn[step] = syn;
    ++e.started_seq;
    uint64_t t = std::max(now, e.last_time) + kGap;

    // A removal that found no step of the job takes this one as it arrives.
    if (e.rm_waiting) {
      e.rm_waiting = false;
      e.removed = true;
      e.step_start = t;
      add_event(ctx, t, kEvStep, step, kRemoved, 0, false);
      ++removed_answers;
      return;
    }
    bool stop_here = sc.stop_step == e.started_seq - 1;
    uint64_t delay = static_cast<uint64_t>(rand_int(0, 30));
    if (sc.queue_delay_step == step || (stop_here && sc.stop_queued)) delay = 3000;
    e.step_start = t + delay;

    if (stop_here && sc.stop_queued) {
      add_event(ctx, t, sc.stop_kind == kStopAbort ? kEvAbort : kEvTimer, step,
                sc.stop_kind == kStopAbort ? 0 : kDeadlineTimer, 0, false);
    }

    // Die step result placed among the decode results
    std::vector<int> cws;
    for (int cw = 0; cw < 4; ++cw) {
      if (((normal | syn) >> cw) & 1) cws.push_back(cw);
    }
    std::shuffle(cws.begin(), cws.end(), rng);
    if (sc.lost_decode.count(step) && !cws.empty()) cws.pop_back();
    int fault = sc.die_fault.count(step) ? sc.die_fault.at(step) : kDone;
    // How far a failed die step got: no op at all, ops before the DATA_OUT, or the DATA_OUT too
    bool issued = true;
    bool data_out = true;
    if (fault != kDone) {
      int reach = 2;
      if (sc.fault_no_ops.count(step)) {
        reach = 0;
      } else if (sc.fault_before_data_out.count(step)) {
        reach = 1;
      } else if (sc.fault_reach_random) {
        reach = fault == kError ? rand_int(1, 2) : rand_int(0, 2);
      }
      issued = reach > 0;
      data_out = reach > 1;
    }
    if (!data_out) cws.clear();
    if ((fault == kTimeout || fault == kError) && !cws.empty() && rand_int(0, 1)) cws.pop_back();
    const int deadline = rand_int(0, 0xFFFF);
    int sev_pos = rand_int(0, static_cast<int>(cws.size()));
    bool stop_before_die = sc.stop_before_die >= 0 ? sc.stop_before_die == 1 : rand_int(0, 1) == 1;
    uint64_t when = e.step_start;
    for (int i = 0; i <= static_cast<int>(cws.size()); ++i) {
      if (i == sev_pos) {
        bool stop_first = stop_here && !sc.stop_queued && stop_before_die;
        bool stop_after = stop_here && !sc.stop_queued && !stop_before_die;
        if (stop_first) {
          add_event(ctx, when, sc.stop_kind == kStopAbort ? kEvAbort : kEvTimer, step,
                    sc.stop_kind == kStopAbort ? 0 : kDeadlineTimer, 0, false);
        }
        add_event(ctx, when, kEvStep, step, fault, 0, true);
        e.events.back().issued = issued;
        e.events.back().data_out = data_out;
        e.events.back().deadline = deadline;
        if (stop_after) {
          add_event(ctx, when, sc.stop_kind == kStopAbort ? kEvAbort : kEvTimer, step,
                    sc.stop_kind == kStopAbort ? 0 : kDeadlineTimer, 0, false);
        }
        if (sc.stale_gen_event) {
          add_event(ctx, when, kEvStep, step, kDone, 0, true);
          e.events.back().gen = (e.gen + 15) & 0xF;
          e.events.back().issued = true;
          e.events.back().data_out = true;
        }
      }
      if (i < static_cast<int>(cws.size())) {
        int cw = cws[i];
        bool synonly = (syn >> cw) & 1;
        uint64_t d = decode_word(ctx, e.gen, step, cw, synonly, o);
        add_event(ctx, when, kEvDecode, step, 0, d, true);
        if (sc.duplicate_step == step && i == 0) add_event(ctx, when, kEvDecode, step, 0, d, true);
      }
    }
    if (sc.late_step >= 0 && sc.late_step + 1 == step) {
      // A result of the previous step arriving after the retry went out
      int cw = rand_int(0, 3);
      add_event(ctx, when, kEvDecode, step - 1, 0,
                decode_word(ctx, e.gen, step - 1, cw, false, e.step_offsets[step - 1]), false);
    }
  }

  // DUT OUTPUT SAMPLING
  void sample() {
    if (top->step_valid && top->step_ready) {
      int ctx = top->step_ctx;
      ExpStep got{static_cast<int>(top->step_gen), static_cast<int>(top->step_num),
                  static_cast<int>(top->step_die), static_cast<int>(top->step_host),
                  static_cast<int>(top->step_pt), static_cast<int>(top->step_mask),
                  static_cast<int>(top->step_syn_mask), get_offsets(top->step_offsets)};
      std::string tag = "ctx " + std::to_string(ctx) + " step " + std::to_string(got.num);
      if (check(ctx < kCtxTotal && !model.steps[ctx].empty(), "unexpected step " + tag)) {
        ExpStep x = model.steps[ctx].front();
        model.steps[ctx].pop_front();
        check(got.gen == x.gen && got.num == x.num, "step id " + tag);
        check(got.offsets == x.offsets, "step offsets " + tag + " got " +
                                            offsets_text(got.offsets) + " want " +
                                            offsets_text(x.offsets));
        check(got.mask == x.mask && got.syn == x.syn,
              "step masks " + tag + " got " + std::to_string(got.mask) + "/" +
                  std::to_string(got.syn) + " want " + std::to_string(x.mask) + "/" +
                  std::to_string(x.syn));
        check(got.die == x.die && got.host == x.host && got.pt == x.pt, "step job fields " + tag);
        check(top->step_soft == 0, "step soft " + tag);
        if (x.mask & x.syn) check(false, "mask overlap " + tag);
        pending_steps.push_back({ctx, x.num, x.offsets, x.mask, x.syn});
      }
    }
    if (top->rm_valid && top->rm_ready) {
      int ctx = top->rm_ctx;
      if (check(ctx < kCtxTotal && !model.removals[ctx].empty(), "unexpected rm ctx " +
                                                                    std::to_string(ctx))) {
        check(static_cast<int>(top->rm_gen) == model.removals[ctx].front(), "rm gen");
        model.removals[ctx].pop_front();
        pending_rm.push_back(ctx);
      }
    }
    if (top->cmp_valid) {
      int ctx = top->cmp_ctx;
      std::string tag = "ctx " + std::to_string(ctx);
      if (check(ctx < kCtxTotal && !model.completions[ctx].empty(), "unexpected cmp " + tag)) {
        ExpCmp x = model.completions[ctx].front();
        model.completions[ctx].pop_front();
        tag += " (" + env[ctx].sc.name + ")";
        check(static_cast<int>(top->cmp_gen) == x.gen, "cmp gen " + tag);
        check(static_cast<int>(top->cmp_status) == x.status,
              "cmp status " + tag + " got " + std::to_string(top->cmp_status) + " want " +
                  std::to_string(x.status));
        check(static_cast<int>(top->cmp_pass) == x.pass, "cmp pass " + tag);
        check(static_cast<int>(top->cmp_method) == x.method,
              "cmp method " + tag + " got " + std::to_string(top->cmp_method) + " want " +
                  std::to_string(x.method));
        check(top->cmp_hit == x.hit, "cmp hit " + tag);
        check(top->cmp_clamp == x.clamp, "cmp clamp " + tag);
        check(top->cmp_untrusted == x.untrusted, "cmp untrusted " + tag);
        check(static_cast<int>(top->cmp_reads) == x.reads,
              "cmp reads " + tag + " got " + std::to_string(top->cmp_reads) + " want " +
                  std::to_string(x.reads));
        check(static_cast<int>(top->cmp_step) == x.step, "cmp step " + tag);
        check(top->cmp_update == x.update, "cmp update " + tag);
        if (x.update) {
          check(static_cast<int>(top->cmp_upd_levels) == x.levels, "cmp levels " + tag);
          check(get_offsets(top->cmp_upd_offsets) == x.offsets, "cmp offsets " + tag);
          check(static_cast<int>(top->cmp_upd_blkgen) == x.blkgen, "cmp blkgen " + tag);
          ++updates;
        }
        status_seen[x.status]++;
        method_seen[x.method]++;
        done_ctx.push_back(ctx);
      }
    }
    if (top->arm_valid) {
      int ctx = top->arm_ctx;
      if (check(ctx < kCtxTotal && !model.arms[ctx].empty(), "unexpected arm ctx " +
                                                                 std::to_string(ctx))) {
        ExpArm x = model.arms[ctx].front();
        model.arms[ctx].pop_front();
        check(static_cast<int>(top->arm_step) == x.step && top->arm_on == x.on, "arm fields");
        if (x.on) {
          check(static_cast<int>(top->arm_deadline) == x.deadline,
                "arm deadline " + std::to_string(top->arm_deadline) + " want " +
                    std::to_string(x.deadline));
        }
        if (x.on) pending_arm.push_back({ctx, x.step});
        if (!x.on) disarm(ctx, x.step);
      }
    }
    if (top->vrec_valid) {
      int ctx = top->vrec_ctx;
      if (check(ctx < kCtxTotal && !model.vrecs[ctx].empty(), "unexpected vrec ctx " +
                                                                  std::to_string(ctx))) {
        ExpVrec x = model.vrecs[ctx].front();
        model.vrecs[ctx].pop_front();
        check(static_cast<int>(top->vrec_gen) == x.gen && static_cast<int>(top->vrec_step) == x.step,
              "vrec id ctx " + std::to_string(ctx));
        check(static_cast<int>(top->vrec_metric) == x.metric,
              "vrec metric ctx " + std::to_string(ctx) + " got " + std::to_string(top->vrec_metric) +
                  " want " + std::to_string(x.metric));
        check(get_offsets(top->vrec_offsets) == x.offsets, "vrec offsets ctx " + std::to_string(ctx));
      }
    }
    clamp_pulses += top->cnt_clamp;
    stale_pulses += top->cnt_stale_decode;
    untrusted_pulses += top->cnt_untrusted;
  }

  void observe_exp() {
    if (top->exp_valid) {
      int ctx = top->exp_ctx;
      if (check(ctx < kCtxTotal && !model.exps[ctx].empty(), "unexpected exp ctx " +
                                                                 std::to_string(ctx))) {
        ExpExp x = model.exps[ctx].front();
        model.exps[ctx].pop_front();
        check(static_cast<int>(top->exp_gen) == x.gen && top->exp_open == x.open, "exp fields");
        if (x.open) check(static_cast<int>(top->exp_step) == x.step, "exp step");
        model.record[ctx] = {static_cast<int>(top->exp_gen), static_cast<int>(top->exp_step),
                             static_cast<bool>(top->exp_open)};
      }
    }
  }

  struct PendingStep {
    int ctx, num;
    Offsets offsets;
    int mask, syn;
  };
  struct PendingArm {
    int ctx, step;
  };
  std::vector<PendingStep> pending_steps;
  std::vector<int> pending_rm;
  std::vector<PendingArm> pending_arm;
  std::vector<int> done_ctx;
  std::map<std::pair<int, int>, bool> disarmed;

  void disarm(int ctx, int step) { disarmed[{ctx, step}] = true; }

  // Reactions to DUT outputs, applied after the clock edge
  void react() {
    for (const PendingStep& p : pending_steps) {
      if (env[p.ctx].active) begin_step(p.ctx, p.num, p.offsets, p.mask, p.syn);
    }
    pending_steps.clear();
    for (int ctx : pending_rm) {
      EnvJob& e = env[ctx];
      if (!e.active) continue;
      bool queued = e.step_known && now < e.step_start && !e.removed;
      if (!queued && e.die_event_sent) {
        // The step has ended and the next one, if any, is still on its way.
        e.rm_waiting = true;
        ++waiting_removals;
      } else if (queued) {
        e.removed = true;
        std::vector<Event> keep;
        for (const Event& ev : e.events) {
          if (!(ev.step_scoped && ev.step == e.step)) keep.push_back(ev);
        }
        e.events = keep;
        e.last_time = now;
        add_event(ctx, now + kGap, kEvStep, e.step, kRemoved, 0, false);
        ++removed_answers;
      } else {
        // The answer overtakes the step's later traffic, as it would from the scheduler.
        e.events.push_back({now + 1, kEvStep, e.gen, e.step, kNotQueued, 0, false, false});
        ++not_queued_answers;
      }
    }
    pending_rm.clear();
    for (const PendingArm& a : pending_arm) {
      EnvJob& e = env[a.ctx];
      if (!e.active) continue;
      uint64_t t = e.last_time + kGap + rand_int(0, 40);
      add_event(a.ctx, t, kEvTimer, a.step, kDecodeTimer, 0, false);
      e.events.back().code = kDecodeTimer;
      e.events.back().step_scoped = false;
      e.events.back().data = 1;  // marks a decode timer that a disarm can cancel
    }
    pending_arm.clear();
    for (auto& d : disarmed) {
      EnvJob& e = env[d.first.first];
      std::vector<Event> keep;
      for (const Event& ev : e.events) {
        if (!(ev.kind == kEvTimer && ev.data == 1 && ev.step == d.first.second)) keep.push_back(ev);
      }
      e.events = keep;
    }
    disarmed.clear();
    for (int ctx : done_ctx) {
      EnvJob& e = env[ctx];
      e.completed = true;
      // Keep late traffic aimed at the finished job so that the filters see it.
      std::vector<Event> keep;
      for (const Event& ev : e.events) {
        if (ev.kind == kEvDecode && rand_int(0, 3) == 0) keep.push_back(ev);
      }
      e.events = keep;
      ++jobs_done;
    }
    done_ctx.clear();
  }

  // EVENT SENDER
  int busy_ctx = -1;
  Event busy{};

  void drive() {
    top->sev_valid = 0;
    top->s_hdec_valid = 0;
    top->s_sdec_valid = 0;
    top->tev_valid = 0;
    top->abt_valid = 0;
    if (busy_ctx < 0 && rand_int(0, 1) == 0) {
      uint64_t best = UINT64_MAX;
      size_t best_index = 0;
      for (int c = 0; c < kCtxTotal; ++c) {
        EnvJob& e = env[c];
        if (!e.active) continue;
        bool spaced = now >= e.last_send + kGap;
        for (size_t i = 0; i < e.events.size(); ++i) {
          const Event& ev = e.events[i];
          if (ev.time <= now && ev.time < best && (spaced || ev.burst)) {
            best = ev.time;
            busy_ctx = c;
            best_index = i;
          }
        }
      }
      if (busy_ctx >= 0) {
        EnvJob& e = env[busy_ctx];
        busy = e.events[best_index];
        e.events.erase(e.events.begin() + static_cast<long>(best_index));
      }
    }
    if (busy_ctx < 0) return;
    switch (busy.kind) {
      case kEvStep:
        top->sev_valid = 1;
        top->sev_ctx = busy_ctx;
        top->sev_gen = busy.gen;
        top->sev_step = busy.step;
        top->sev_result = busy.code;
        top->sev_issued = busy.issued;
        top->sev_data_out = busy.data_out;
        top->sev_deadline = busy.deadline;
        break;
      case kEvDecode:
        if (busy.soft) {
          top->s_sdec_valid = 1;
          top->s_sdec_data = busy.data;
        } else {
          top->s_hdec_valid = 1;
          top->s_hdec_data = busy.data;
        }
        break;
      case kEvTimer:
        top->tev_valid = 1;
        top->tev_ctx = busy_ctx;
        top->tev_gen = busy.gen;
        top->tev_kind = busy.code;
        top->tev_step = busy.step;
        break;
      default:
        top->abt_valid = 1;
        top->abt_ctx = busy_ctx;
        top->abt_gen = busy.gen;
        break;
    }
  }

  // Called after eval with clk low, before the edge: was the event taken?
  void accept() {
    if (busy_ctx < 0) return;
    bool taken = false;
    switch (busy.kind) {
      case kEvStep: taken = top->sev_ready; break;
      case kEvDecode: taken = busy.soft ? top->s_sdec_ready : top->s_hdec_ready; break;
      case kEvTimer: taken = top->tev_ready; break;
      default: taken = top->abt_ready; break;
    }
    if (!taken) return;
    switch (busy.kind) {
      case kEvStep:
        model.step_event(busy_ctx, busy.gen, busy.step, busy.code, busy.issued, busy.data_out,
                         busy.deadline);
        if (busy.gen == env[busy_ctx].gen && busy.step == env[busy_ctx].step && busy.code <= kTainted)
          env[busy_ctx].die_event_sent = true;
        break;
      case kEvDecode: model.decode(busy.data); break;
      case kEvTimer: model.timer(busy_ctx, busy.gen, busy.code, busy.step); break;
      default: model.abort(busy_ctx, busy.gen); break;
    }
    // Copies of a taken result, sent without spacing, are dropped whatever
    // their order, so they stress the context hold and the stale filter.
    if (busy.kind == kEvDecode && !busy.burst && rand_int(0, 3) == 0) {
      Event copy = busy;
      copy.burst = true;
      copy.time = now + static_cast<uint64_t>(rand_int(0, 1) ? rand_int(0, 3) : rand_int(0, 300));
      env[busy_ctx].events.push_back(copy);
      ++burst_copies;
    }
    if (!busy.burst) env[busy_ctx].last_send = now;
    busy_ctx = -1;
  }

  void cycle(int backpressure_percent) {
    drive();
    top->step_ready = rand_int(0, 99) >= backpressure_percent;
    top->rm_ready = rand_int(0, 99) >= backpressure_percent;
    top->clk = 0;
    top->eval();
    observe_exp();
    if (!soft_enabled && top->s_sdec_ready) ++soft_ready_seen;
    accept();
    sample();
    top->clk = 1;
    top->eval();
    ++now;
    react();
    if (now > kWatchdog) {
      check(false, "watchdog");
      std::exit(finish());
    }
  }

  bool idle() {
    for (int c = 0; c < kCtxTotal; ++c) {
      EnvJob& e = env[c];
      if (e.active && !e.completed) return false;
      if (e.active && !e.events.empty()) return false;
    }
    return busy_ctx < 0;
  }

  void release_done() {
    for (int c = 0; c < kCtxTotal; ++c) {
      if (env[c].active && env[c].completed && env[c].events.empty()) env[c].active = false;
    }
  }

  void run_until_idle(uint64_t limit) {
    uint64_t end = now + limit;
    while (!idle() && now < end) {
      cycle(backpressure);
      release_done();
    }
    for (int i = 0; i < 50; ++i) cycle(backpressure);
    release_done();
    check(idle(), "jobs finished within the cycle budget");
  }

  void settle_checks(const std::string& phase) {
    for (int c = 0; c < kCtxTotal; ++c) {
      bool empty = model.steps[c].empty() && model.removals[c].empty() &&
                   model.completions[c].empty() && model.arms[c].empty() &&
                   model.vrecs[c].empty() && model.exps[c].empty();
      if (!empty) {
        std::printf("ctx %d left: steps %zu rm %zu cmp %zu arm %zu vrec %zu exp %zu\n", c,
                    model.steps[c].size(), model.removals[c].size(),
                    model.completions[c].size(), model.arms[c].size(), model.vrecs[c].size(),
                    model.exps[c].size());
      }
      check(empty, phase + ": every expected output seen, ctx " + std::to_string(c));
    }
    check(clamp_pulses == model.clamps, phase + ": clamp count " + std::to_string(clamp_pulses) +
                                            " want " + std::to_string(model.clamps));
    check(stale_pulses == model.stale, phase + ": stale decode count " +
                                           std::to_string(stale_pulses) + " want " +
                                           std::to_string(model.stale));
    check(untrusted_pulses == model.untrusted_count,
          phase + ": untrusted count " + std::to_string(untrusted_pulses) + " want " +
              std::to_string(model.untrusted_count));
  }

  int finish() {
    std::printf("%d passed, %d failed\n", passed, failed);
    return failed == 0 && passed > 0 ? 0 : 1;
  }

  std::mt19937 rng;
  std::unique_ptr<VerilatedContext> ctxp;
  std::unique_ptr<Vpolicy_unit_top> top;
  Tables tables{};
  Model model;
  EnvJob env[kCtxTotal];
  uint64_t now = 0;
  int passed = 0, failed = 0;
  long clamp_pulses = 0, stale_pulses = 0, untrusted_pulses = 0;
  int jobs_started = 0, jobs_done = 0, updates = 0;
  int removed_answers = 0, not_queued_answers = 0, waiting_removals = 0;
  int backpressure = 20;
  int burst_copies = 0;
  int soft_ready_seen = 0;
  std::map<int, int> status_seen, method_seen;
};

// DIRECTED CASES
struct Case {
  Scenario sc;
  int want_status;
  int want_method;
  bool want_update;
  int want_reads = -1;  // die steps with an op out, when the case pins it
};

std::vector<Case> directed_cases(Bench& b) {
  std::vector<Case> cases;
  auto base = [&](const std::string& name, int pt, int bank) {
    Scenario s;
    s.name = name;
    s.pt = pt;
    s.bank = bank;
    s.die = b.rand_int(0, 127);
    s.blkgen = b.rand_int(0, 255);
    s.mask = 0xF;
    return s;
  };
  {
    Scenario s = base("hit_pass", 1, 0);
    s.hit = true;
    s.start = b.random_offsets(1);
    s.target = s.start;
    cases.push_back({s, kOk, kFirst, true, 1});
  }
  {
    Scenario s = base("miss_pass_default", 2, 0);
    s.target = zero_offsets();
    cases.push_back({s, kOk, kFirst, false});
  }
  {
    Scenario s = base("hit_fail_default_pass", 0, 1);
    s.hit = true;
    s.start = b.random_offsets(0);
    s.start[0] = 40;
    s.target = zero_offsets();
    s.tolerance[0] = s.tolerance[1] = s.tolerance[2] = s.tolerance[3] = 0;
    cases.push_back({s, kOk, kDefault, true});
  }
  {
    Scenario s = base("table_success", 3, 0);
    s.target = b.table_offsets(0, 3, 4);
    for (int& t : s.tolerance) t = 0;
    cases.push_back({s, kOk, kTable, true});
  }
  {
    Scenario s = base("table_uncorrectable", 1, 1);
    s.target = b.table_offsets(1, 1, 1);
    s.target[1] = 120;
    for (int& t : s.tolerance) t = 0;
    cases.push_back({s, kUncorrectable, kTable, false});
  }
  {
    Scenario s = base("erased", 2, 1);
    s.mode = 1;
    cases.push_back({s, kErased, kFirst, false});
  }
  {
    Scenario s = base("program_interrupted", 0, 0);
    s.mode = 2;
    s.hit = true;
    s.start = b.random_offsets(0);
    cases.push_back({s, kProgInt, kFirst, false});
  }
  {
    Scenario s = base("untrusted_pass", 3, 1);
    for (int& t : s.tolerance) t = 10000;
    s.untrusted_step = 0;
    cases.push_back({s, kOk, kTable, true});
  }
  {
    Scenario s = base("one_cw_mid_ladder", 1, 0);
    s.target = b.table_offsets(0, 1, 3);
    s.tolerance[0] = 0;
    s.tolerance[1] = 10000;
    s.tolerance[2] = 0;
    s.tolerance[3] = 0;
    s.soft_port = true;
    cases.push_back({s, kOk, kTable, true});
  }
  {
    Scenario s = base("abort_queued_removed", 2, 0);
    s.target = b.table_offsets(0, 2, 5);
    for (int& t : s.tolerance) t = 0;
    s.stop_step = 2;
    s.stop_queued = true;
    cases.push_back({s, kAborted, kTable, false, 2});
  }
  {
    Scenario s = base("abort_first_removed", 0, 1);
    s.hit = true;
    s.start = b.random_offsets(0);
    s.target = s.start;
    s.stop_step = 0;
    s.stop_queued = true;
    cases.push_back({s, kAborted, kFirst, false, 0});
  }
  {
    Scenario s = base("abort_not_queued", 3, 0);
    s.target = b.table_offsets(0, 3, 6);
    for (int& t : s.tolerance) t = 0;
    s.stop_step = 1;
    s.stop_queued = false;
    s.stop_before_die = 1;
    cases.push_back({s, kAborted, kTable, false});
  }
  {
    Scenario s = base("abort_waiting_decodes", 1, 0);
    s.target = b.table_offsets(0, 1, 6);
    for (int& t : s.tolerance) t = 0;
    s.stop_step = 1;
    s.stop_queued = false;
    s.stop_before_die = 0;
    s.lost_decode.insert(1);
    cases.push_back({s, kAborted, kTable, false});
  }
  {
    Scenario s = base("deadline_queued", 1, 1);
    s.target = b.table_offsets(1, 1, 5);
    for (int& t : s.tolerance) t = 0;
    s.stop_step = 3;
    s.stop_kind = kStopDeadline;
    s.stop_queued = true;
    cases.push_back({s, kDeadline, kTable, false});
  }
  {
    Scenario s = base("deadline_running", 2, 1);
    s.target = b.table_offsets(1, 2, 5);
    for (int& t : s.tolerance) t = 0;
    s.stop_step = 0;
    s.stop_kind = kStopDeadline;
    s.stop_queued = false;
    cases.push_back({s, kDeadline, kFirst, false});
  }
  {
    Scenario s = base("op_timeout", 0, 0);
    s.target = b.table_offsets(0, 0, 4);
    for (int& t : s.tolerance) t = 0;
    s.die_fault[2] = kTimeout;
    s.lost_decode.insert(2);
    cases.push_back({s, kOpTimeout, kTable, false});
  }
  {
    Scenario s = base("op_error", 3, 1);
    s.target = b.table_offsets(1, 3, 4);
    for (int& t : s.tolerance) t = 0;
    s.die_fault[1] = kError;
    cases.push_back({s, kOpError, kTable, false});
  }
  {
    Scenario s = base("tainted_step", 1, 0);
    s.hit = true;
    s.start = b.random_offsets(1);
    s.target = s.start;
    s.die_fault[0] = kTainted;
    cases.push_back({s, kOk, kFirst, true});
  }
  {
    Scenario s = base("tainted_table_step", 2, 0);
    s.target = b.table_offsets(0, 2, 2);
    for (int& t : s.tolerance) t = 0;
    s.die_fault[1] = kTainted;
    s.lost_decode.insert(1);
    cases.push_back({s, kOk, kTable, true});
  }
  {
    Scenario s = base("late_duplicate_and_stale", 3, 1);
    s.target = b.table_offsets(1, 3, 2);
    for (int& t : s.tolerance) t = 0;
    s.duplicate_step = 0;
    s.late_step = 0;
    s.stale_gen_event = true;
    cases.push_back({s, kOk, kTable, true});
  }
  {
    Scenario s = base("decode_timeout_step", 0, 1);
    s.target = b.table_offsets(1, 0, 2);
    for (int& t : s.tolerance) t = 0;
    s.lost_decode.insert(1);
    cases.push_back({s, kOk, kTable, true});
  }
  {
    Scenario s = base("op_error_before_data_out", 2, 1);
    s.target = b.table_offsets(1, 2, 4);
    for (int& t : s.tolerance) t = 0;
    s.die_fault[1] = kError;
    s.fault_before_data_out.insert(1);
    cases.push_back({s, kOpError, kTable, false, 2});
  }
  {
    Scenario s = base("op_timeout_before_data_out", 0, 0);
    s.target = b.table_offsets(0, 0, 4);
    for (int& t : s.tolerance) t = 0;
    s.die_fault[2] = kTimeout;
    s.fault_before_data_out.insert(2);
    cases.push_back({s, kOpTimeout, kTable, false});
  }
  {
    Scenario s = base("tainted_before_data_out", 3, 0);
    s.hit = true;
    s.start = b.random_offsets(3);
    s.target = s.start;
    s.die_fault[0] = kTainted;
    s.fault_before_data_out.insert(0);
    cases.push_back({s, kOk, kFirst, true});
  }
  {
    Scenario s = base("op_timeout_no_op_reads", 1, 0);
    s.target = b.random_offsets(1);
    s.die_fault[0] = kTimeout;
    s.fault_no_ops.insert(0);
    cases.push_back({s, kOpTimeout, kFirst, false, 0});
  }
  {
    Scenario s = base("partial_mask", 1, 1);
    s.mask = 0x5;
    s.target = b.table_offsets(1, 1, 1);
    for (int& t : s.tolerance) t = 0;
    cases.push_back({s, kOk, kTable, true});
  }
  return cases;
}

}  // namespace

int main(int argc, char** argv) {
  uint32_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    std::string a = argv[i];
    if (a.rfind("+seed=", 0) == 0) seed = static_cast<uint32_t>(std::stoul(a.substr(6)));
    if (a.rfind("+contexts=", 0) == 0) ctx_limit = std::min(kCtxTotal, std::stoi(a.substr(10)));
    if (a == "+nosoft") soft_enabled = false;
  }
  Verilated::commandArgs(argc, argv);
  Bench b(seed);
  for (int i = 1; i < argc; ++i) {
    std::string a = argv[i];
    if (a.rfind("+coverage=", 0) == 0) b.coverage_file = a.substr(10);
  }
  b.model.budget = 8;
  b.reset();
  b.load_tables();

  // DIRECTED
  std::vector<Case> cases = directed_cases(b);
  for (const Case& c : cases) {
    int ctx = b.free_ctx();
    int before = b.jobs_done;
    b.start_job(ctx, c.sc);
    b.run_until_idle(200000);
    const ExpCmp& got = b.model.last[ctx];
    bool ok = b.check(b.jobs_done == before + 1, "case " + c.sc.name + " completed");
    ok = b.check(got.status == c.want_status && got.method == c.want_method &&
                     got.update == c.want_update,
                 "case " + c.sc.name + " ends as intended (status " + std::to_string(got.status) +
                     " method " + std::to_string(got.method) + " update " +
                     std::to_string(got.update) + ")") && ok;
    if (c.want_reads >= 0) {
      ok = b.check(got.reads == c.want_reads, "case " + c.sc.name + " read count " +
                                                  std::to_string(got.reads) + ", intended " +
                                                  std::to_string(c.want_reads)) && ok;
    }
    std::printf("case %-26s %s\n", c.sc.name.c_str(), ok ? "ok" : "FAILED");
  }
  b.settle_checks("directed");

  // Case intents against the model, so a model fault cannot hide a design fault
  for (int s : {kOk, kUncorrectable, kErased, kProgInt, kAborted, kOpTimeout, kOpError, kDeadline}) {
    b.check(b.status_seen[s] > 0, "directed status covered " + std::to_string(s));
  }
  for (int m : {kFirst, kDefault, kTable}) {
    b.check(b.method_seen[m] > 0, "directed method covered " + std::to_string(m));
  }

  // BUDGET BELOW TABLE LENGTH
  b.model.budget = 3;
  b.top->cfg_step_budget = 3;
  {
    Scenario s;
    s.name = "budget_below_length";
    s.pt = 2;
    s.bank = 0;
    s.target = b.table_offsets(0, 2, 5);
    for (int& t : s.tolerance) t = 0;
    b.backpressure = 0;
    int ctx = b.free_ctx();
    b.start_job(ctx, s);
    b.run_until_idle(100000);
    b.check(b.model.last[ctx].status == kUncorrectable && b.model.last[ctx].step == 3,
            "case budget_below_length ends uncorrectable at table step 3");
  }
  b.settle_checks("budget");
  b.model.budget = 0;
  b.top->cfg_step_budget = 0;
  {
    Scenario s;
    s.name = "budget_zero";
    s.pt = 0;
    s.bank = 1;
    s.target = b.table_offsets(1, 0, 1);
    for (int& t : s.tolerance) t = 0;
    int ctx = b.free_ctx();
    b.start_job(ctx, s);
    b.run_until_idle(100000);
    b.check(b.model.last[ctx].status == kUncorrectable && b.model.last[ctx].method == kFirst,
            "case budget_zero ends uncorrectable after the first read");
  }
  b.settle_checks("budget zero");

  // RANDOM CONCURRENT JOBS
  b.model.budget = 8;
  b.top->cfg_step_budget = 8;
  b.backpressure = 30;
  int total = 600;
  int started = 0;
  uint64_t end = b.now + 1500000;
  while ((started < total || !b.idle()) && b.now < end) {
    if (started < total && b.rand_int(0, 19) == 0) {
      int ctx = b.free_ctx();
      if (ctx >= 0) {
        Scenario s;
        s.name = "random";
        s.pt = b.rand_int(0, 3);
        s.bank = b.rand_int(0, 1);
        s.mask = b.rand_int(1, 15);
        s.die = b.rand_int(0, 127);
        s.host = b.rand_int(0, 1);
        s.blkgen = b.rand_int(0, 255);
        s.hit = b.rand_int(0, 1);
        s.start = b.random_offsets(s.pt);
        int pick = b.rand_int(0, 9);
        if (pick < 2) {
          s.target = s.start;
        } else if (pick < 4) {
          s.target = zero_offsets();
        } else {
          s.target = b.table_offsets(s.bank, s.pt, b.rand_int(1, 12));
        }
        for (int& t : s.tolerance) t = b.rand_int(0, 9) < 7 ? 0 : b.rand_int(0, 60);
        int mode = b.rand_int(0, 39);
        s.mode = mode == 0 ? 1 : mode == 1 ? 2 : 0;
        if (b.rand_int(0, 5) == 0) s.untrusted_step = b.rand_int(0, 3);
        if (b.rand_int(0, 5) == 0) s.die_fault[b.rand_int(0, 4)] = b.rand_int(kTimeout, kTainted);
        s.fault_reach_random = true;
        if (b.rand_int(0, 4) == 0) s.lost_decode.insert(b.rand_int(0, 4));
        if (b.rand_int(0, 6) == 0) {
          s.stop_step = b.rand_int(0, 4);
          s.stop_kind = b.rand_int(0, 1) ? kStopAbort : kStopDeadline;
          s.stop_queued = b.rand_int(0, 1);
        }
        if (b.rand_int(0, 8) == 0) s.queue_delay_step = b.rand_int(0, 3);
        if (b.rand_int(0, 5) == 0) s.duplicate_step = b.rand_int(0, 3);
        if (b.rand_int(0, 5) == 0) s.late_step = b.rand_int(0, 3);
        s.stale_gen_event = b.rand_int(0, 9) == 0;
        s.soft_port = b.rand_int(0, 3) == 0;
        b.start_job(ctx, s);
        ++started;
      }
    }
    b.cycle(b.backpressure);
    b.release_done();
  }
  for (int i = 0; i < 100; ++i) b.cycle(b.backpressure);
  b.check(b.idle(), "random jobs all finished");
  b.check(b.jobs_done == b.jobs_started, "one completion per started job");
  b.settle_checks("random");
  b.check(b.soft_ready_seen == 0, "soft port never ready in a build without it");

  std::printf(
      "jobs %d, updates %d, removed %d, not queued %d, waiting %d, clamps %ld, stale %ld, "
      "untrusted %ld, copies %d\n",
      b.jobs_done, b.updates, b.removed_answers, b.not_queued_answers, b.waiting_removals, b.clamp_pulses,
      b.stale_pulses, b.untrusted_pulses, b.burst_copies);
  for (auto& s : b.status_seen) std::printf("status %d: %d\n", s.first, s.second);
  for (auto& m : b.method_seen) std::printf("method %d: %d\n", m.first, m.second);
  return b.finish();
}
