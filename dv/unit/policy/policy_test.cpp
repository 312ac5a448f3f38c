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
int table_contexts = kCtxTotal;  // records of the decoder arbiter in this build
bool soft_enabled = true;
bool xor_enabled = true;
bool random_terms = false;  // random jobs draw a temperature term and wide zone levels
std::string case_filter;    // +case=TEXT runs only the directed cases whose name holds TEXT
constexpr int kLevels = 15;
constexpr int kSteps = 48;
constexpr int kGap = 10;
constexpr uint64_t kWatchdog = 2000000;

enum Status {
  kOk = 0,
  kUncorrectable,
  kErased,
  kProgInt,
  kAborted,
  kOpTimeout,
  kOpError,
  kDeadline,
  kBusError
};
enum Method { kFirst = 0, kDefault = 1, kTable = 2, kValley = 3, kSoft = 4, kXor = 5 };
enum Phase { kPhStep = 0, kPhProposal, kPhSlots, kPhRefine, kPhXor, kPhDrain };
enum RecordKind { kRecStep = 0, kRecStart, kRecProbe };
enum ProposalKind { kPropProbe = 0, kPropFinal, kPropNone };
enum SoftKind { kGrant = 0, kReadout, kReleased };
enum SoftRequest { kAsk = 0, kRelease, kRefine };
enum XorRequest { kXorStart = 0, kXorAbort };
enum XorEventKind { kXorGrant = 0, kXorDone };
// Where a stop is sent in the later ladder stages
enum StopPhase {
  kSpNone = 0,
  kSpProposal,
  kSpSlots,
  kSpSoftQueued,
  kSpReadout,
  kSpSoftDecodes,
  kSpRefine,
  kSpXorWait,
  kSpXorHeld
};
// When the READOUT of a soft step with an OK die result arrives
enum ReadoutTiming {
  kReadoutAny = 0,   // before or after the die result, in time
  kReadoutAfterDie,  // after the die result, in time
  kReadoutNever,     // the sense packets were lost
  kReadoutLate,      // after the sense wait's timeout
  kReadoutRace,      // in the same cycle as the sense wait's timeout
  kReadoutSplit,     // after the die result, with one slot's decode reported ahead of it
  kReadoutSplitLost  // never, with one slot's decode reported before the sense wait's timeout
};
// When a failed soft die step still sees READOUT and its soft decodes
enum SoftFaultReadout {
  kSfrNone = 0,
  kSfrAfter,  // after the die result, during the drain
  kSfrBefore  // ahead of the die result
};
enum StepResult { kDone = 0, kTimeout, kError, kTainted, kRemoved, kNotQueued };
enum DecClass { kPass = 0, kFail, kUntrusted, kClassErased, kClassPi };
enum TimerKind { kDeadlineTimer = 0, kDecodeTimer = 1 };
enum Fail { kFailNone = 0, kFailTimeout, kFailError, kFailTainted };
enum Stop { kStopNone = 0, kStopAbort, kStopDeadline };
enum EndClass { kEndNone = 0, kEndErased, kEndPi };

constexpr uint32_t kTrust = 90;
constexpr uint32_t kErasedOnes = 30000;
constexpr uint32_t kPiOnes = 200;
constexpr int kMemberFirst = 16;
constexpr int kHalfCw = 36864 / 2;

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

// Cache levels are signed 8-bit values at the reference temperature.
template <typename W>
void put_levels(W& w, const Offsets& o) {
  for (int l = 0; l < kLevels; ++l) put_bits(w, 8 * l, 8, static_cast<uint64_t>(o[l]) & 0xFF);
}

template <typename W>
Offsets get_levels(const W& w) {
  Offsets o;
  for (int l = 0; l < kLevels; ++l) {
    int v = static_cast<int>(get_bits(w, 8 * l, 8));
    o[l] = v >= 128 ? v - 256 : v;
  }
  return o;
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
  uint32_t level_word[2][kLevels];
};

// REFERENCE MODEL
struct ExpStep {
  int gen, num, die, host, pt, mask, syn;
  Offsets offsets;
  int soft = 0, senses = 0, slots = 0, gens = 0;
};
struct ExpCmp {
  int gen, status, pass, method, reads, step, levels, blkgen;
  bool hit, clamp, untrusted, update;
  Offsets offsets;
};
struct ExpArm {
  int step;
  bool on;
  int deadline;  // -1 for a drain, whose deadline the top level sets
  bool drain = false;
};
struct ExpVrec {
  int gen, step, metric;
  Offsets offsets;
  int kind, pt, bank, failbits, disparity;
  int codewords;  // codewords of the fixed set, which scale the saturation threshold
};
struct ExpExp {
  int gen, step;
  bool open;
};
struct ExpSreq {
  int kind, gen, mask, pass, pt, bank;
  uint64_t buf;
  bool counted = false;  // an ask that the soft read count takes
};
struct ExpXreq {
  int kind, gen, status, mask, die, pt, bank, plane, block, wl;
  uint64_t buf;
};

struct ModelJob {
  bool allocated = false;
  int gen = 0, blkgen = 0, die = 0, host = 0, pt = 0, mask = 0, bank = 0;
  int plane = 0, block = 0, wl = 0;
  uint64_t buf = 0;
  bool member = false;
  bool hit = false;
  Offsets start{};  // the zone entry's own offsets
  Offsets first{};  // the offsets that the first read used
  Offsets term{};   // the temperature term of the lookup
  bool done = false;
  int stage = kFirst, phase = kPhStep, step = 0, table_step = 0, reads = 0, passed = 0;
  bool untrusted = false;
  int received = 0;
  bool die_done = false;
  int fail = kFailNone;
  bool armed = false, fired = false;
  int metric = 0, disparity = 0, failbits = 0, step_pass = 0;
  bool step_untrusted = false;
  int step_end = kEndNone;
  int stop = kStopNone;
  bool rm_sent = false;
  bool final_read = false, readout = false;
  bool repeated = false;  // the estimate was read a second time
  bool xor_ran = false;
  int fixed = 0xF;  // codewords that failed the first read
  Offsets current{};
  bool clamp = false;
};

struct DecodeRecord {
  int gen = 0, step = 0;
  bool open = false;
};

class Model {
 public:
  Tables* tables = nullptr;
  int budget = 8;
  bool valley_enable = false;
  bool refine = false;
  ModelJob job[kCtxTotal];
  // The arbiter's expectation record follows the design's checked exp_
  // writes at the cycle they happen, so that results racing a write are
  // judged with the same timing. Step 0 opens in the cycle after the lookup
  // result.
  DecodeRecord record[kCtxTotal];
  std::deque<ExpStep> steps[kCtxTotal];
  std::deque<int> removals[kCtxTotal];
  std::deque<ExpCmp> completions[kCtxTotal];
  std::deque<ExpArm> arms[kCtxTotal];
  std::deque<ExpVrec> vrecs[kCtxTotal];
  std::deque<ExpExp> exps[kCtxTotal];
  std::deque<ExpSreq> sreqs[kCtxTotal];
  std::deque<ExpXreq> xreqs[kCtxTotal];
  long clamps = 0, stale = 0, untrusted_count = 0, soft_reads = 0;
  long pred_clamps = 0;  // reads at the defaults with a clamped level
  long term_defaults = 0;  // reads at the defaults at a term that is not zero on the page type
  long term_updates = 0;   // updates that took a term off, not zero on the page type
  long sense_timeouts = 0;
  long drains = 0;
  long soft_repeats = 0;  // soft steps repeated after a taint
  long records_missing = 0;  // valley-ladder records of a step with a lost decode
  long confirms_moved = 0;   // first-read passes whose read was corrected toward the neighbour
  long pass_searches = 0;    // searches started after a pass at the defaults or a table step
  long search_cuts = 0;      // searches ended early after every codeword had passed

  void start(int ctx, int gen, bool hit, const Offsets& start, const Offsets& first, int blkgen,
             int die, int host, int pt, int mask, int bank, const Offsets& term) {
    ModelJob j;
    j.allocated = true;
    j.gen = gen;
    j.hit = hit;
    j.start = hit ? start : zero_offsets();
    j.first = first;
    j.term = term;
    j.current = j.first;
    j.blkgen = blkgen;
    j.die = die;
    j.host = host;
    j.pt = pt;
    j.mask = mask;
    j.bank = bank;
    j.member = xor_enabled && ctx >= kMemberFirst;
    job[ctx] = j;
  }

  // A die step counts as a read when one of its ops went out, and a step
  // that never sent its DATA_OUT has no decode to wait for.
  void step_event(int ctx, int gen, int step, int result, bool issued, bool data_out, int deadline) {
    ModelJob& j = job[ctx];
    if (!live(j, gen)) return;
    if (result == kRemoved) {
      if (j.stop != kStopNone && j.phase == kPhStep) {
        if (j.stage == kSoft) sreq(ctx, kRelease, 0);
        stop_end(ctx);
      }
      return;
    }
    if (result == kNotQueued) return;
    if (j.phase != kPhStep || step != j.step || j.die_done) return;
    j.die_done = true;
    if (issued) j.reads = std::min(j.reads + 1, 255);
    j.fail = result == kTimeout ? kFailTimeout
             : result == kError ? kFailError
             : result == kTainted ? kFailTainted
                                  : kFailNone;
    if (j.stage == kSoft) {
      // Soft decodes start only at readout, so a step without one ends here.
      // Otherwise the timer is armed for a readout that may never come, under
      // the sense wait's own step tag. A failed or tainted step whose DATA_OUT
      // went out may have a slot with the soft decoder, so it drains first.
      if (!j.readout) {
        if (j.fail != kFailNone && data_out) {
          drain(ctx);
        } else if (j.fail != kFailNone || !data_out) {
          end_step(ctx);
        } else {
          j.armed = true;
          arms[ctx].push_back({sense_tag(j), true, deadline});
        }
      } else if ((j.received & step_set(j)) == step_set(j)) {
        end_step(ctx);
      }
      return;
    }
    if (!data_out || (j.received & step_set(j)) == step_set(j)) {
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
    if (ctx >= table_contexts || !record[ctx].open || record[ctx].gen != gen ||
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
    int set = step_set(j);
    if (j.phase != kPhStep || step != j.step || ((j.received >> cw) & 1) || !((set >> cw) & 1)) {
      return;
    }
    j.received |= 1 << cw;
    // The metric covers the fixed set, the codewords that failed the first read.
    bool in_fixed = j.stage == kFirst ? cls != kPass : ((j.fixed >> cw) & 1) != 0;
    if (in_fixed) {
      j.metric = (j.metric + synd) & 0xFFFF;
      j.disparity += static_cast<int>(ones) - kHalfCw;
      if (cls == kPass) j.failbits = (j.failbits + static_cast<int>(corr)) & 0x3FFF;
    }
    // A syndrome-only decode passes nothing but still ends the job erased or interrupted.
    if (!synonly) {
      if (cls == kPass) j.step_pass |= 1 << cw;
      if (cls == kUntrusted) j.step_untrusted = true;
    }
    if (cls == kClassErased) j.step_end = kEndErased;
    if (cls == kClassPi) j.step_end = kEndPi;
    bool ready = j.stage == kSoft ? j.readout : true;
    if (j.die_done && ready && (j.received & set) == set) {
      if (j.armed && !j.fired) arms[ctx].push_back({j.step, false, 0});
      end_step(ctx);
    }
  }

  void timer(int ctx, int gen, int kind, int step) {
    ModelJob& j = job[ctx];
    if (!live(j, gen)) return;
    if (kind == kDecodeTimer) {
      bool sense_wait = j.stage == kSoft && !j.readout;
      int want = sense_wait ? sense_tag(j) : j.step;
      if (j.phase == kPhStep && step == want && j.armed && !j.fired) {
        if (sense_wait) {
          ++sense_timeouts;
          return drain(ctx);
        }
        j.fired = true;
        // The timer armed by READOUT can end a soft step ahead of its die
        // event, and READOUT shows that the step sent ops.
        if (j.stage == kSoft && !j.die_done) j.reads = std::min(j.reads + 1, 255);
        end_step(ctx);
      } else if (j.phase == kPhDrain && step == sense_tag(j) && j.armed && !j.fired) {
        j.fired = true;
        ++drains;
        if (j.stop != kStopNone) return complete(ctx, stop_status(j));
        if (j.fail == kFailTimeout) return complete(ctx, kOpTimeout);
        if (j.fail == kFailError) return complete(ctx, kOpError);
        if (j.fail == kFailTainted) return ask_again(ctx);
        after_soft(ctx);
      }
    } else {
      stop(ctx, kStopDeadline);
    }
  }

  void abort(int ctx, int gen) {
    if (!live(job[ctx], gen)) return;
    stop(ctx, kStopAbort);
  }

  void proposal(int ctx, int gen, int kind, const Offsets& o, bool clamp) {
    ModelJob& j = job[ctx];
    if (!live(j, gen) || j.phase != kPhProposal) return;
    if (kind == kPropNone) return settled(j) ? cut_search(ctx) : after_valley(ctx);
    j.clamp = j.clamp || clamp;
    dispatch(ctx, o, kValley, j.table_step);
    j.final_read = kind == kPropFinal;
  }

  // A GRANT carries the sense count of its slots, which the soft die step must take.
  void soft_event(int ctx, int gen, int kind, int slots, int gens, int failed, int deadline,
                  int senses = 0) {
    ModelJob& j = job[ctx];
    if (!live(j, gen)) return;
    if (kind == kGrant && j.phase == kPhSlots) {
      dispatch(ctx, j.current, kSoft, j.table_step, slots, gens, senses);
    } else if (kind == kReadout && j.phase == kPhStep && j.stage == kSoft && !j.readout) {
      j.readout = true;
      int set = step_set(j);
      j.received |= failed & set;
      if ((j.received & set) != set) {
        j.armed = true;
        arms[ctx].push_back({j.step, true, deadline});
      } else if (j.die_done) {
        if (j.armed && !j.fired) arms[ctx].push_back({j.step, false, 0});
        end_step(ctx);
      }
    } else if (kind == kReleased && j.phase == kPhRefine) {
      complete(ctx, kOk);
    }
  }

  void xor_event(int ctx, int gen, int kind, int status, int pass) {
    ModelJob& j = job[ctx];
    if (!live(j, gen) || j.phase != kPhXor) return;
    if (kind == kXorGrant) {
      j.xor_ran = true;
      return;
    }
    j.passed |= pass;
    // XOR recovery is the last stage when an engine ran the stripe.
    complete(ctx, j.stop != kStopNone ? stop_status(j) : status, j.xor_ran ? kXor : j.stage);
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
  // Every codeword has passed and the search runs only for the cache update.
  static bool settled(const ModelJob& j) {
    return (j.passed & j.mask) == j.mask && (j.stage == kValley || j.phase == kPhProposal);
  }
  // A fault, a NONE or the deadline of such a search completes the job OK, with no update.
  void cut_search(int ctx) {
    ++search_cuts;
    complete(ctx, kOk, kValley, true);
  }
  void stop_end(int ctx) {
    ModelJob& j = job[ctx];
    if (j.stop == kStopDeadline && settled(j)) return cut_search(ctx);
    complete(ctx, stop_status(j));
  }
  // A hard step decodes the fixed set, the codewords that failed the first
  // read, and leaves out those that passed there.
  static int step_set(const ModelJob& j) {
    return j.stage == kSoft ? j.mask & ~j.passed : j.mask & j.fixed;
  }
  // No step follows a soft step, so the next step number is free to mark its sense wait.
  static int sense_tag(const ModelJob& j) { return (j.step + 1) & 0x3F; }

  void sreq(int ctx, int kind, int pass, bool repeat = false) {
    ModelJob& j = job[ctx];
    bool counted = kind == kAsk && !repeat;
    sreqs[ctx].push_back({kind, j.gen, j.mask & ~j.passed, pass, j.pt, j.bank, j.buf, counted});
    if (counted) ++soft_reads;
  }

  // A tainted soft step is repeated with new slots. The ask frees what the
  // job still holds, and the job counts only once as a soft read.
  void ask_again(int ctx) {
    sreq(ctx, kAsk, 0, true);
    job[ctx].phase = kPhSlots;
    ++soft_repeats;
  }

  void xreq(int ctx, int kind, int status) {
    ModelJob& j = job[ctx];
    xreqs[ctx].push_back({kind, j.gen, status, j.mask & ~j.passed, j.die, j.pt, j.bank, j.plane,
                          j.block, j.wl, j.buf});
  }

  // A sense wait that times out may leave an earlier slot with the soft
  // decoder. The slots are freed at once, the codewords not yet received
  // count as failed, and the job moves on only when the drain timer fires.
  void drain(int ctx) {
    ModelJob& j = job[ctx];
    if (j.fail == kFailNone) {
      j.passed |= j.step_pass;
      j.untrusted = j.untrusted || j.step_untrusted;
    }
    sreq(ctx, kRelease, 0);
    j.phase = kPhDrain;
    j.armed = true;
    j.fired = false;
    arms[ctx].push_back({sense_tag(j), true, -1, true});
  }

  // A stop that finds no step to drain ends the job at once. A soft step
  // that waits for READOUT may already have a slot on its way to the soft
  // decoder, so it ends as any step does.
  void stop(int ctx, int kind) {
    ModelJob& j = job[ctx];
    if (j.stop != kStopNone) return;
    j.stop = kind;
    switch (j.phase) {
      case kPhStep:
        if (!j.die_done && !j.rm_sent) {
          j.rm_sent = true;
          removals[ctx].push_back(j.gen);
        }
        break;
      case kPhProposal: stop_end(ctx); break;
      case kPhDrain: break;
      case kPhSlots:
      case kPhRefine:
        sreq(ctx, kRelease, 0);
        complete(ctx, stop_status(j));
        break;
      default: xreq(ctx, kXorAbort, stop_status(j)); break;
    }
  }

  void after_valley(int ctx) {
    ModelJob& j = job[ctx];
    if (soft_enabled && !j.member) {
      sreq(ctx, kAsk, 0);
      j.phase = kPhSlots;
    } else {
      after_soft(ctx);
    }
  }

  void after_soft(int ctx) {
    ModelJob& j = job[ctx];
    if (xor_enabled && !j.member) {
      xreq(ctx, kXorStart, kAborted);
      j.phase = kPhXor;
    } else {
      complete(ctx, kUncorrectable);
    }
  }

  void end_step(int ctx) {
    ModelJob& j = job[ctx];
    bool soft = j.stage == kSoft;
    int set = step_set(j);
    const bool was_settled = settled(j);
    if (j.fail == kFailNone) {
      j.passed |= j.step_pass;
      j.untrusted = j.untrusted || j.step_untrusted;
      if (j.stage == kFirst) j.fixed = j.mask & ~j.step_pass;
    }
    bool all = (j.passed & j.mask) == j.mask;
    // Records start at the first failed read, so a job done at its first read
    // sends none, and a step that ends the job erased or interrupted sends none.
    bool first_ok = j.stage == kFirst && all;
    bool record = j.fail == kFailNone && !soft && !first_ok && j.step_end == kEndNone;
    int kind = kRecStep;
    // A step that lost the decode of a codeword of the fixed set has no metric
    // and reports the largest one, so that no search can centre on it.
    auto send_record = [&]() {
      if (record) {
        const bool missing = (j.fixed & j.mask & ~j.received) != 0;
        vrecs[ctx].push_back({j.gen, j.step, missing ? 0xFFFF : j.metric, j.current, kind, j.pt, j.bank,
                              j.failbits, j.disparity, __builtin_popcount(j.fixed & j.mask)});
        if (missing && valley_enable) ++records_missing;
      }
    };
    auto finish = [&](int status) {
      if (soft) sreq(ctx, kRelease, 0);
      send_record();
      complete(ctx, status);
    };
    if (j.stop == kStopDeadline && was_settled) {
      send_record();
      return cut_search(ctx);
    }
    if (j.stop != kStopNone) return finish(stop_status(j));
    if ((j.fail == kFailTimeout || j.fail == kFailError) && was_settled) return cut_search(ctx);
    if (j.fail == kFailTimeout) return finish(kOpTimeout);
    if (j.fail == kFailError) return finish(kOpError);
    if (j.fail == kFailTainted && soft) return ask_again(ctx);
    if (j.fail == kFailTainted) return dispatch(ctx, j.current, j.stage, j.table_step);
    if (j.step_end == kEndErased) return finish(kErased);
    if (j.step_end == kEndPi) return finish(kProgInt);
    if (all && soft && refine) {
      sreq(ctx, kRefine, j.step_pass & set);
      j.phase = kPhRefine;
      return;
    }
    // A pass at the defaults or a table step goes on to the search, and a
    // pass in the search goes on to the estimate.
    if (all && valley_enable && (j.stage == kDefault || j.stage == kTable)) {
      ++pass_searches;
      kind = kRecStart;
      send_record();
      j.phase = kPhProposal;
      return;
    }
    if (all && !(j.stage == kValley && !j.final_read)) return finish(kOk);
    if (soft) {
      sreq(ctx, kRelease, 0);
      return after_soft(ctx);
    }
    if (j.stage == kFirst && j.hit) {
      send_record();
      return dispatch(ctx, defaults_read(j), kDefault, 0);
    }
    if (j.stage == kValley) {
      if (j.final_read) {
        send_record();
        if (j.repeated) return after_valley(ctx);
        j.repeated = true;
        return dispatch(ctx, j.current, kValley, j.table_step);
      }
      kind = kRecProbe;
      send_record();
      j.phase = kPhProposal;
      return;
    }
    int next = j.stage == kTable ? j.table_step + 1 : 1;
    int limit = std::min(std::min(tables->length[j.bank][j.pt], kSteps), budget);
    if (next > limit) {
      if (valley_enable) {
        kind = kRecStart;
        send_record();
        j.phase = kPhProposal;
        return;
      }
      send_record();
      return after_valley(ctx);
    }
    send_record();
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

  // The job's temperature term on every level of the page type, clamped to
  // the bank's legal range. A clamp here is a prediction clamp, so it counts
  // apart and leaves the completion's clamp bit alone.
  Offsets defaults_read(const ModelJob& j) {
    Offsets o = zero_offsets();
    bool moved = false;
    for (int l = 0; l < kLevels; ++l) {
      if (tables->level_pt[j.bank][l] != j.pt) continue;
      o[l] = j.term[l];
      if (j.term[l] < tables->level_min[j.bank][l]) {
        o[l] = tables->level_min[j.bank][l];
        moved = true;
      } else if (j.term[l] > tables->level_max[j.bank][l]) {
        o[l] = tables->level_max[j.bank][l];
        moved = true;
      }
    }
    if (moved) ++pred_clamps;
    for (int l = 0; l < kLevels; ++l) {
      if (tables->level_pt[j.bank][l] == j.pt && j.term[l] != 0) {
        ++term_defaults;
        break;
      }
    }
    return o;
  }

  void dispatch(int ctx, const Offsets& o, int stage, int table_step, int slots = 0, int gens = 0,
                int senses = 0) {
    ModelJob& j = job[ctx];
    j.step = (j.step + 1) & 0x3F;
    j.stage = stage;
    j.phase = kPhStep;
    j.table_step = table_step;
    j.current = o;
    j.received = 0;
    j.die_done = false;
    j.fail = kFailNone;
    j.armed = j.fired = false;
    j.metric = 0;
    j.disparity = 0;
    j.failbits = 0;
    j.step_pass = 0;
    j.step_untrusted = false;
    j.step_end = kEndNone;
    j.readout = false;
    exps[ctx].push_back({j.gen, j.step, true});
    bool soft = stage == kSoft;
    ExpStep s{j.gen, j.step, j.die, j.host, j.pt, j.mask & ~j.passed,
              soft ? 0 : j.mask & j.passed & j.fixed, o};
    if (soft) {
      s.soft = 1;
      s.senses = senses;
      s.slots = slots;
      s.gens = gens;
    }
    steps[ctx].push_back(s);
  }

  void complete(int ctx, int status, int method = -1, bool no_update = false) {
    ModelJob& j = job[ctx];
    j.done = true;
    exps[ctx].push_back({j.gen, 0, false});
    ExpCmp c;
    c.gen = j.gen;
    c.status = status;
    c.pass = j.passed & j.mask;
    c.method = method >= 0 ? method : j.stage;
    c.hit = j.hit;
    c.clamp = j.clamp;
    c.untrusted = j.untrusted;
    c.reads = j.reads;
    c.step = j.table_step;
    c.update = status == kOk && !no_update && c.method != kSoft && c.method != kXor &&
               !(!j.hit && j.stage == kFirst);
    c.levels = level_mask(j.bank, j.pt);
    // A pass on the first read after a hit confirms the zone entry as it
    // stands, without the correction toward the neighbouring zone. Any other
    // update is the read less the job's temperature term, on every level.
    c.offsets = j.start;
    if (j.stage != kFirst) {
      bool moved = false;
      for (int l = 0; l < kLevels; ++l) {
        c.offsets[l] = j.current[l] - j.term[l];
        if (j.term[l] != 0 && tables->level_pt[j.bank][l] == j.pt) moved = true;
      }
      if (c.update && moved) ++term_updates;
    }
    if (c.update && j.stage == kFirst && j.first != j.start) ++confirms_moved;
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
  int mode_step = 0;  // first step that reads the page in that mode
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
  // Later ladder stages
  struct Proposal {
    int kind;
    Offsets offsets;
    bool clamp;
  };
  std::vector<Proposal> valley;  // answers to START and PROBE records in order, NONE after them
  bool valley_on = false;
  bool refine = false;
  int member = 0;         // 1 a member context, 0 a host context, -1 either
  int soft_pass = 0;      // failing codewords that pass their soft decode
  int soft_failed = 0;    // slots that got a packet of the wrong length
  int soft_fault = 0;     // die result of the soft step
  int soft_fault_count = 1;     // soft die steps that take soft_fault, the later ones end OK
  int soft_fault_data_out = -1;  // whether a failed soft step's DATA_OUT went out, -1 at random
  int soft_fault_readout = 0;    // a SoftFaultReadout
  bool soft_die_late = false;  // the soft step's die result, a timeout, comes after READOUT's timer
  bool soft_lost = false;  // one soft decode never reports
  int readout = kReadoutAny;
  bool race_after_timer = false;  // a stale decode timeout goes just ahead of the race
  bool refine_answer = true;
  int xor_status = kUncorrectable;
  bool xor_grant = true;
  int stop_phase = kSpNone;
  bool late_answer = true;  // a stopped job still gets the answer it was waiting for
  bool abort_at_start = false;
  Offsets shift{};  // correction of the first read after a hit, toward the neighbouring zone
  Offsets term{};   // temperature term of the lookup, -64 to +63 on every level
  int first_event = -1;  // a die result or abort read early, see FirstEvent
  int grant_senses = 3;     // the sense count that the GRANT carries
  bool grant_pair = false;  // the GRANT waits for that of a second such job
};

enum EventKind { kEvStep, kEvDecode, kEvTimer, kEvAbort, kEvProposal, kEvSoft, kEvXor };

// Events of a new job that the policy reads before or as the first read's
// offsets are written, and an abort sent with them. A tainted first step here
// sent no op.
enum FirstEvent {
  kFeAbortWithFirst = 0,
  kFeTaintWithFirst,
  kFeTaintWithStart,
  kFeAbortSentWithFirst
};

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
  Offsets offsets{};
  bool clamp = false;
  int slots = 0, gens = 0, failed = 0, status = 0, pass = 0;
  int timer_step = -1;  // a decode timeout sent in the same cycle as this READOUT
  int senses = 0;       // the sense count of a GRANT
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
  size_t proposals_used = 0;
  bool stop_sent = false;
  bool soft_step = false;
  // READOUT and soft decodes held until the sense wait is armed
  std::vector<Event> held;
  // GRANTs taken by the policy and soft die steps sent by it
  std::vector<int> grant_senses;
  std::vector<int> step_senses;
  uint64_t grant_cycle = 0;
  uint64_t soft_step_cycle = 0;
  int soft_steps = 0;
  // A soft die result held until the timer armed by READOUT has gone out
  std::vector<Event> held_die;
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng(seed), aux_rng(seed * 7919u + 1u) {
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
    drive_first();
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
    open_pending = false;
    for (DecodeRecord& r : model.record) r = DecodeRecord();
    top->rst_n = 0;
    for (int i = 0; i < 5; ++i) tick();
    top->rst_n = 1;
    tick();
  }

  void clear_inputs() {
    top->result_valid = 0;
    top->first_valid = 0;
    first_pending = false;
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
    top->vprop_valid = 0;
    top->sfev_valid = 0;
    top->xev_valid = 0;
    top->cfg_valley_enable = model.valley_enable;
    top->sfev_senses = 0;
    top->cfg_refine = model.refine;
  }

  void set_ladder(bool valley, bool refine) {
    model.valley_enable = valley;
    model.refine = refine;
    top->cfg_valley_enable = valley;
    top->cfg_refine = refine;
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
        tables.level_word[b][l] = w;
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

  // The lookup clamps every first read to the legal range of the job's bank.
  Offsets lookup_clamp(int bank, int pt, Offsets o) {
    for (int l = 0; l < kLevels; ++l) {
      if (tables.level_pt[bank][l] != pt) continue;
      o[l] = std::max(tables.level_min[bank][l], std::min(tables.level_max[bank][l], o[l]));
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

  // A term on every level and, on some jobs, zone levels of the page type
  // across the whole 8-bit range. It takes its own draws, so the main stream stays as it was.
  void random_term(Scenario& s) {
    for (int l = 0; l < kLevels; ++l) s.term[l] = static_cast<int>(aux_rng() % 128) - 64;
    if (aux_rng() % 4 == 0) {
      for (int l = s.pt; l < kLevels; l += 4) s.start[l] = static_cast<int>(aux_rng() % 256) - 128;
    }
  }

  // A correction of the first read that moves at least one level of the page type.
  // It takes its own draws, so the main stream stays as it was.
  Offsets random_shift(int pt) {
    Offsets o = zero_offsets();
    for (int l = 0; l < kLevels; ++l) {
      if (l % 4 == pt) o[l] = static_cast<int>(aux_rng() % 13) - 6;
    }
    if (o[pt] == 0) o[pt] = aux_rng() % 2 ? 3 : -3;
    return o;
  }

  // JOB START
  int free_ctx(int member = -1) {
    std::vector<int> free;
    for (int c = 0; c < ctx_limit; ++c) {
      bool is_member = xor_enabled && c >= kMemberFirst;
      if (member >= 0 && is_member != (member == 1)) continue;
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
    std::array<uint32_t, 4> desc_words;
    for (int i = 0; i < 4; ++i) desc_words[i] = top->desc_wr_data[i];
    Offsets start = sc.hit ? sc.start : zero_offsets();
    Offsets first = start;
    if (sc.hit) {
      for (int l = 0; l < kLevels; ++l) first[l] += sc.shift[l];
    }
    for (int l = 0; l < kLevels; ++l) first[l] += sc.term[l];
    first = lookup_clamp(sc.bank, sc.pt, first);
    bool started = false;
    auto model_start = [&]() {
      model.start(ctx, gen, sc.hit, start, first, sc.blkgen, sc.die, sc.host, sc.pt, sc.mask,
                  sc.bank, sc.term);
      ModelJob& mj = model.job[ctx];
      mj.plane = static_cast<int>(get_bits(desc_words, 7, 2));
      mj.block = static_cast<int>(get_bits(desc_words, 9, 14));
      mj.wl = static_cast<int>(get_bits(desc_words, 23, 10));
      mj.buf = get_bits(desc_words, 63, 48);
      started = true;
    };
    // An event sent now is read by the policy in the cycle of the start record's write.
    if (sc.first_event == kFeTaintWithStart) {
      model_start();
      force(ctx, gen, kEvStep);
    }
    cycle(backpressure);
    top->desc_wr_valid = 0;
    // An event sent now reaches the head of its queue in the cycle the start
    // record is written, which the design must see as the new job's. It is
    // read in the next cycle, as the first read's offsets are written.
    if (sc.abort_at_start || sc.first_event == kFeAbortWithFirst ||
        sc.first_event == kFeTaintWithFirst) {
      model_start();
      force(ctx, gen, sc.first_event == kFeTaintWithFirst ? kEvStep : kEvAbort);
    }
    cycle(backpressure);
    top->result_valid = 1;
    top->result_ctx = ctx;
    top->result_gen = gen;
    top->result_hit = sc.hit;
    put_levels(top->result_offsets, start);
    put_offsets(top->result_temp, sc.term);
    top->result_blkgen = sc.blkgen;
    if (!started) model_start();
    cycle(backpressure);
    top->result_valid = 0;
    // The cache gives the first read's offsets one cycle after the result.
    first_pending = true;
    first_pending_ctx = ctx;
    first_pending_offsets = first;
    if (sc.first_event == kFeAbortSentWithFirst) force(ctx, gen, kEvAbort);
    ++jobs_started;
    if (sc.first_event == kFeTaintWithFirst || sc.first_event == kFeTaintWithStart) {
      // The first step ended with the forced die result, and its repeat comes from the policy.
      e.step = 0;
      e.step_known = true;
      e.step_offsets[0] = first;
      e.die_event_sent = true;
      ++e.started_seq;
      return;
    }
    begin_step(ctx, 0, first, sc.mask, 0, false);
  }

  // FIRST READ OFFSETS
  bool first_pending = false;
  int first_pending_ctx = 0;
  Offsets first_pending_offsets{};

  void drive_first() {
    top->first_valid = first_pending;
    if (first_pending) {
      top->first_ctx = first_pending_ctx;
      put_offsets(top->first_offsets, first_pending_offsets);
    }
    first_pending = false;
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
    if (sc.mode == 1 && step >= sc.mode_step) {
      ones = rand_int(kErasedOnes, 2 * kHalfCw);  // a ones count never exceeds the codeword
      pass = false;
    } else if (sc.mode == 2 && step >= sc.mode_step) {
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

  void send_stop(int ctx, uint64_t when) {
    EnvJob& e = env[ctx];
    if (e.stop_sent) return;
    e.stop_sent = true;
    bool abort = e.sc.stop_kind == kStopAbort;
    add_event(ctx, when, abort ? kEvAbort : kEvTimer, e.step, abort ? 0 : kDeadlineTimer, 0, false);
  }

  Event& add_answer(int ctx, int kind, int code) {
    EnvJob& e = env[ctx];
    add_event(ctx, std::max(now, e.last_time) + kGap + rand_int(0, 30), kind, e.step, code, 0, false);
    return e.events.back();
  }

  uint64_t soft_decode_word(int ctx, int step, int cw) {
    const Scenario& sc = env[ctx].sc;
    bool pass = (sc.soft_pass >> cw) & 1;
    uint64_t corr = pass ? rand_int(0, kTrust) : rand_int(0, 4095);
    uint64_t d = static_cast<uint64_t>(ctx);
    d |= static_cast<uint64_t>(env[ctx].gen) << 9;
    d |= static_cast<uint64_t>(step) << 13;
    d |= static_cast<uint64_t>(cw) << 19;
    d |= static_cast<uint64_t>(pass) << 21;
    d |= corr << 22;
    d |= static_cast<uint64_t>(rand_int(0, 8191)) << 34;
    d |= static_cast<uint64_t>(rand_int(kPiOnes + 1, kErasedOnes - 1)) << 47;
    return d;
  }

  // A soft die step: the die result and the readout in either order, then
  // the soft decodes of the slots that were read out.
  void begin_soft_step(int ctx, int step, int normal, uint64_t t) {
    EnvJob& e = env[ctx];
    const Scenario& sc = e.sc;
    bool queued_stop = sc.stop_phase == kSpSoftQueued;
    e.step_start = t + (queued_stop ? 3000 : static_cast<uint64_t>(rand_int(0, 30)));
    if (queued_stop) send_stop(ctx, t);
    int fault = e.soft_steps < sc.soft_fault_count ? sc.soft_fault : kDone;
    ++e.soft_steps;
    bool ok = fault == kDone;
    bool early = !ok && sc.soft_fault_readout == kSfrBefore;
    bool late = !ok && sc.soft_fault_readout == kSfrAfter;
    bool readout_first = sc.stop_phase != kSpReadout && sc.readout == kReadoutAny &&
                         rand_int(0, 1) == 1;
    readout_first = readout_first || early || sc.soft_die_late;
    bool held = sc.readout == kReadoutLate || sc.readout == kReadoutRace;
    uint64_t when = e.step_start;
    int failed = sc.soft_failed & normal;
    e.held.clear();
    auto readout = [&]() {
      Event r{when, kEvSoft, e.gen, step, kReadout, 0, e.sc.soft_port, true};
      r.failed = failed;
      r.deadline = rand_int(0, 0xFFFF);
      if (held) {
        e.held.push_back(r);
      } else if (sc.readout != kReadoutNever && sc.readout != kReadoutSplitLost) {
        add_event(ctx, when, kEvSoft, step, kReadout, 0, true);
        e.events.back().failed = r.failed;
        e.events.back().deadline = r.deadline;
      }
    };
    if ((ok || early) && readout_first) readout();
    Event die{when, kEvStep, e.gen, step, fault, 0, e.sc.soft_port, true};
    die.issued = true;
    if (ok || early || late) {
      die.data_out = true;
    } else if (sc.soft_fault_data_out >= 0) {
      die.data_out = sc.soft_fault_data_out == 1;
    } else {
      die.data_out = fault == kTainted || rand_int(0, 1);
    }
    die.deadline = rand_int(0, 0xFFFF);
    if (sc.soft_die_late) {
      die.code = kTimeout;
      e.held_die.push_back(die);
    } else {
      add_event(ctx, when, kEvStep, step, die.code, 0, true);
      e.events.back().issued = die.issued;
      e.events.back().data_out = die.data_out;
      e.events.back().deadline = die.deadline;
    }
    if (sc.stop_phase == kSpReadout) send_stop(ctx, when);
    std::vector<int> cws;
    for (int cw = 0; cw < 4; ++cw) {
      if (((normal & ~failed) >> cw) & 1) cws.push_back(cw);
    }
    std::shuffle(cws.begin(), cws.end(), rng);
    // The slot that got its senses first is read out and decoded while the
    // others still wait, so its result comes ahead of READOUT.
    bool split = sc.readout == kReadoutSplit || sc.readout == kReadoutSplitLost;
    if (ok && split && !cws.empty()) {
      add_event(ctx, when, kEvDecode, step, 0, soft_decode_word(ctx, step, cws.front()), true);
      e.events.back().soft = true;
      cws.erase(cws.begin());
    }
    if ((ok || late) && !readout_first) readout();
    if (!ok && !early && !late) return;
    if (sc.stop_phase == kSpSoftDecodes) send_stop(ctx, when);
    if (sc.soft_lost && !cws.empty()) cws.pop_back();
    if (sc.readout == kReadoutNever || sc.readout == kReadoutSplitLost) cws.clear();
    for (int cw : cws) {
      Event d{when, kEvDecode, e.gen, step, 0, soft_decode_word(ctx, step, cw), true, true};
      if (held) {
        e.held.push_back(d);
      } else {
        add_event(ctx, when, kEvDecode, step, 0, d.data, true);
        e.events.back().soft = true;
      }
    }
  }

  // The READOUT held back for a late or racing readout goes out once the die
  // event has armed the sense wait, after the timeout or in its cycle.
  void release_held(int ctx, int timer_step) {
    EnvJob& e = env[ctx];
    bool race = e.sc.readout == kReadoutRace;
    uint64_t t = e.last_time + kGap + rand_int(0, 40);
    if (!race) add_event(ctx, t, kEvTimer, timer_step, kDecodeTimer, 0, false);
    // A timeout of the step before leaves the arbiter past the timer queue, so
    // the READOUT of the pair goes first.
    if (race && e.sc.race_after_timer) {
      add_event(ctx, t, kEvTimer, (e.step + 0x3F) & 0x3F, kDecodeTimer, 0, false);
    }
    for (const Event& h : e.held) {
      add_event(ctx, t, h.kind, h.step, h.code, h.data, h.step_scoped);
      Event& ev = e.events.back();
      ev.soft = h.soft;
      ev.failed = h.failed;
      ev.deadline = h.deadline;
      if (race && h.kind == kEvSoft) ev.timer_step = timer_step;
    }
    e.held.clear();
  }

  void begin_step(int ctx, int step, const Offsets& o, int normal, int syn, bool soft) {
    EnvJob& e = env[ctx];
    const Scenario& sc = e.sc;
    e.step = step;
    e.step_known = true;
    e.removed = false;
    e.die_event_sent = false;
    e.soft_step = soft;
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
    if (soft) return begin_soft_step(ctx, step, normal, t);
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
        check(static_cast<int>(top->step_soft) == x.soft, "step soft " + tag);
        if (x.soft) {
          check(static_cast<int>(top->step_senses) == x.senses &&
                    static_cast<int>(top->step_slots) == x.slots &&
                    static_cast<int>(top->step_slot_gens) == x.gens,
                "soft step fields " + tag);
        }
        if (x.mask & x.syn) check(false, "mask overlap " + tag);
        if (got.syn != 0) ++syn_steps;
        if (top->step_soft) {
          env[ctx].step_senses.push_back(static_cast<int>(top->step_senses));
          env[ctx].soft_step_cycle = now;
        }
        pending_steps.push_back({ctx, x.num, x.offsets, x.mask, x.syn, x.soft != 0});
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
          check(get_levels(top->cmp_upd_offsets) == x.offsets,
                "cmp offsets " + tag + " got " + offsets_text(get_levels(top->cmp_upd_offsets)) +
                    "want " + offsets_text(x.offsets));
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
        check(static_cast<bool>(top->arm_drain) == x.drain,
              "arm drain flag " + std::to_string(top->arm_drain) + " want " +
                  std::to_string(x.drain));
        if (x.on && !x.drain) {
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
        int disparity = static_cast<int>(top->vrec_disparity);
        if (disparity >= (1 << 17)) disparity -= 1 << 18;
        check(static_cast<int>(top->vrec_kind) == x.kind,
              "vrec kind ctx " + std::to_string(ctx) + " got " + std::to_string(top->vrec_kind) +
                  " want " + std::to_string(x.kind));
        check(static_cast<int>(top->vrec_pt) == x.pt && static_cast<int>(top->vrec_bank) == x.bank,
              "vrec page type and bank ctx " + std::to_string(ctx));
        check(static_cast<int>(top->vrec_codewords) == x.codewords,
              "vrec codewords ctx " + std::to_string(ctx) + " got " +
                  std::to_string(top->vrec_codewords) + " expected " + std::to_string(x.codewords));
        check(static_cast<int>(top->vrec_failbits) == x.failbits,
              "vrec failbits ctx " + std::to_string(ctx));
        check(disparity == x.disparity, "vrec disparity ctx " + std::to_string(ctx) + " got " +
                                            std::to_string(disparity) + " want " +
                                            std::to_string(x.disparity));
        if (x.kind != kRecStep) pending_records.push_back(ctx);
        records_seen[x.kind]++;
      }
    }
    bool ask_shown = false;
    if (top->sreq_valid) {
      int ctx = top->sreq_ctx;
      std::string tag = "ctx " + std::to_string(ctx);
      if (check(ctx < kCtxTotal && !model.sreqs[ctx].empty(), "unexpected sreq " + tag)) {
        ExpSreq x = model.sreqs[ctx].front();
        model.sreqs[ctx].pop_front();
        ask_shown = x.counted;
        check(static_cast<int>(top->sreq_kind) == x.kind && static_cast<int>(top->sreq_gen) == x.gen,
              "sreq kind " + tag + " got " + std::to_string(top->sreq_kind) + " want " +
                  std::to_string(x.kind));
        check(static_cast<int>(top->sreq_mask) == x.mask, "sreq mask " + tag);
        if (x.kind == kRefine) check(static_cast<int>(top->sreq_pass) == x.pass, "sreq pass " + tag);
        check(static_cast<int>(top->sreq_pt) == x.pt && static_cast<int>(top->sreq_bank) == x.bank &&
                  top->sreq_buf == x.buf,
              "sreq job fields " + tag);
        pending_sreq.push_back({ctx, x.kind});
        sreq_seen[x.kind]++;
      }
    }
    if (top->xreq_valid) {
      int ctx = top->xreq_ctx;
      std::string tag = "ctx " + std::to_string(ctx);
      if (check(ctx < kCtxTotal && !model.xreqs[ctx].empty(), "unexpected xreq " + tag)) {
        ExpXreq x = model.xreqs[ctx].front();
        model.xreqs[ctx].pop_front();
        check(static_cast<int>(top->xreq_kind) == x.kind && static_cast<int>(top->xreq_gen) == x.gen,
              "xreq kind " + tag);
        if (x.kind == kXorAbort) {
          check(static_cast<int>(top->xreq_status) == x.status, "xreq status " + tag);
        }
        check(static_cast<int>(top->xreq_mask) == x.mask, "xreq mask " + tag);
        check(static_cast<int>(top->xreq_die) == x.die && static_cast<int>(top->xreq_pt) == x.pt &&
                  static_cast<int>(top->xreq_bank) == x.bank &&
                  static_cast<int>(top->xreq_plane) == x.plane &&
                  static_cast<int>(top->xreq_block) == x.block &&
                  static_cast<int>(top->xreq_wl) == x.wl && top->xreq_buf == x.buf,
              "xreq job fields " + tag);
        pending_xreq.push_back({ctx, x.kind, x.status, x.mask});
        xreq_seen[x.kind]++;
      }
    }
    // The soft read count pulses with the request for slots, never with a release or a refinement.
    check(static_cast<bool>(top->cnt_soft) == ask_shown,
          "soft read count " + std::to_string(top->cnt_soft) + " with sreq valid " +
              std::to_string(top->sreq_valid) + " kind " + std::to_string(top->sreq_kind));
    soft_pulses += top->cnt_soft;
    first_same_reads += top->first_read_same;
    first_early_reads += top->first_read_early;
    clamp_pulses += top->cnt_clamp;
    pred_clamp_pulses += top->cnt_pred_clamp_defaults;
    stale_pulses += top->cnt_stale_decode;
    untrusted_pulses += top->cnt_untrusted;
  }

  // FIRST-STEP OPENS
  bool open_pending = false;
  int open_ctx = 0, open_gen = 0;

  void observe_first_open() {
    if (open_pending) {
      check(!model.record[open_ctx].open,
            "step 0 of ctx " + std::to_string(open_ctx) + " opens after the last job's close");
      model.record[open_ctx] = {open_gen, 0, true};
      open_pending = false;
    }
    if (top->result_valid && static_cast<int>(top->result_ctx) < table_contexts) {
      open_pending = true;
      open_ctx = top->result_ctx;
      open_gen = top->result_gen;
    }
  }

  void observe_exp() {
    resolve_race();
    observe_first_open();
    if (top->exp_valid && record_exp_cycles) exp_cycles.push_back(now);
    if (top->dev_taken) {
      int ctx = top->dev_taken_ctx;
      if (check(ctx < kCtxTotal && decodes_on_way[ctx] > 0,
                "decode taken by the policy was one the model let through")) {
        --decodes_on_way[ctx];
      }
    }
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
    bool soft;
  };
  struct PendingSreq {
    int ctx, kind;
  };
  struct PendingXreq {
    int ctx, kind, status, mask;
  };
  std::vector<int> pending_records;
  std::vector<PendingSreq> pending_sreq;
  std::vector<PendingXreq> pending_xreq;
  struct PendingArm {
    int ctx, step;
  };
  std::vector<PendingStep> pending_steps;
  std::vector<int> pending_rm;
  std::vector<PendingArm> pending_arm;
  std::vector<int> done_ctx;
  std::map<std::pair<int, int>, bool> disarmed;

  void disarm(int ctx, int step) { disarmed[{ctx, step}] = true; }

  // Answers of the valley tracker, the soft path and XOR recovery
  void react_ladder() {
    for (int ctx : pending_records) {
      EnvJob& e = env[ctx];
      if (!e.active) continue;
      if (e.sc.stop_phase == kSpProposal) {
        send_stop(ctx, now + kGap);
        if (!e.sc.late_answer) continue;
      }
      Scenario::Proposal p{kPropNone, zero_offsets(), false};
      if (e.proposals_used < e.sc.valley.size()) p = e.sc.valley[e.proposals_used];
      ++e.proposals_used;
      Event& ev = add_answer(ctx, kEvProposal, p.kind);
      ev.offsets = p.offsets;
      ev.clamp = p.clamp;
    }
    pending_records.clear();
    for (const PendingSreq& r : pending_sreq) {
      EnvJob& e = env[r.ctx];
      if (!e.active) continue;
      if (r.kind == kAsk) {
        if (e.sc.stop_phase == kSpSlots) {
          send_stop(r.ctx, now + kGap);
          if (!e.sc.late_answer) continue;
        }
        if (e.sc.grant_pair) {
          // Both GRANTs go out together, and the die steps are held back until
          // the policy has taken both.
          parked_grants.push_back(r.ctx);
          if (parked_grants.size() < 2) continue;
          step_hold_until = now + 400;
          for (int c : parked_grants) {
            Event& ev = add_answer(c, kEvSoft, kGrant);
            ev.slots = rand_int(0, 0xFFF);
            ev.gens = rand_int(0, 0xFFFF);
            ev.senses = env[c].sc.grant_senses;
          }
          parked_grants.clear();
          continue;
        }
        Event& ev = add_answer(r.ctx, kEvSoft, kGrant);
        ev.slots = rand_int(0, 0xFFF);
        ev.gens = rand_int(0, 0xFFFF);
        ev.senses = e.sc.grant_senses;
      } else if (r.kind == kRefine) {
        if (e.sc.stop_phase == kSpRefine) {
          send_stop(r.ctx, now + kGap);
          if (!e.sc.late_answer) continue;
        }
        if (e.sc.refine_answer) add_answer(r.ctx, kEvSoft, kReleased);
      }
    }
    pending_sreq.clear();
    for (const PendingXreq& r : pending_xreq) {
      EnvJob& e = env[r.ctx];
      if (!e.active) continue;
      if (r.kind == kXorAbort) {
        Event& ev = add_answer(r.ctx, kEvXor, kXorDone);
        ev.status = r.status;
        continue;
      }
      if (e.sc.stop_phase == kSpXorWait) {
        send_stop(r.ctx, now + kGap);
        continue;
      }
      if (e.sc.xor_grant || e.sc.stop_phase == kSpXorHeld) add_answer(r.ctx, kEvXor, kXorGrant);
      if (e.sc.stop_phase == kSpXorHeld) {
        send_stop(r.ctx, e.last_time + kGap);
        continue;
      }
      // A die without a stripe group is answered UNCORRECTABLE, with no GRANT.
      const int status = e.sc.xor_grant ? e.sc.xor_status : kUncorrectable;
      Event& ev = add_answer(r.ctx, kEvXor, kXorDone);
      ev.status = status;
      ev.pass = status == kOk ? r.mask : 0;
    }
    pending_xreq.clear();
  }

  // Reactions to DUT outputs, applied after the clock edge
  void react() {
    for (const PendingStep& p : pending_steps) {
      if (env[p.ctx].active) begin_step(p.ctx, p.num, p.offsets, p.mask, p.syn, p.soft);
    }
    pending_steps.clear();
    react_ladder();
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
      if (!e.held.empty() && e.soft_step && a.step == ((e.step + 1) & 0x3F)) {
        release_held(a.ctx, a.step);
        continue;
      }
      uint64_t t = e.last_time + kGap + rand_int(0, 40);
      add_event(a.ctx, t, kEvTimer, a.step, kDecodeTimer, 0, false);
      e.events.back().code = kDecodeTimer;
      e.events.back().step_scoped = false;
      e.events.back().data = 1;  // marks a decode timer that a disarm can cancel
      if (!e.held_die.empty() && e.soft_step && a.step == e.step) {
        for (const Event& h : e.held_die) {
          add_event(a.ctx, e.last_time + kGap, kEvStep, h.step, h.code, 0, false);
          e.events.back().issued = h.issued;
          e.events.back().data_out = h.data_out;
          e.events.back().deadline = h.deadline;
        }
        e.held_die.clear();
      }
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
    paired = false;
    // The count is read only with a GRANT, so it carries noise at other times.
    top->sfev_senses = aux_rng() & 7;
    top->sev_valid = 0;
    top->s_hdec_valid = 0;
    top->s_sdec_valid = 0;
    top->tev_valid = 0;
    top->abt_valid = 0;
    top->vprop_valid = 0;
    top->sfev_valid = 0;
    top->xev_valid = 0;
    if (forced_ctx >= 0 && forced_kind == kEvAbort) {
      top->abt_valid = 1;
      top->abt_ctx = forced_ctx;
      top->abt_gen = forced_gen;
      return;
    }
    if (forced_ctx >= 0) {
      top->sev_valid = 1;
      top->sev_ctx = forced_ctx;
      top->sev_gen = forced_gen;
      top->sev_step = 0;
      top->sev_result = kTainted;
      top->sev_issued = 0;
      top->sev_data_out = 0;
      top->sev_deadline = 0;
      return;
    }
    if (!script.empty()) {
      drive_script();
      return;
    }
    if (busy_ctx < 0 && rand_int(0, 1) == 0) {
      uint64_t best = UINT64_MAX;
      size_t best_index = 0;
      for (int c = 0; c < kCtxTotal; ++c) {
        EnvJob& e = env[c];
        if (!e.active) continue;
        bool spaced = now >= e.last_send + kGap;
        for (size_t i = 0; i < e.events.size(); ++i) {
          const Event& ev = e.events[i];
          // A decode can wait in the decoder arbiter's queues longer than the
          // spacing, and the model takes events in the order that they are sent.
          if (ev.kind != kEvDecode && decodes_on_way[c] > 0) continue;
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
      case kEvProposal:
        top->vprop_valid = 1;
        top->vprop_ctx = busy_ctx;
        top->vprop_gen = busy.gen;
        top->vprop_kind = busy.code;
        put_offsets(top->vprop_offsets, busy.offsets);
        top->vprop_clamp = busy.clamp;
        top->vprop_fallback = rand_int(0, 1);
        break;
      case kEvSoft:
        if (busy.timer_step >= 0) {
          // Both queues must take the pair in one cycle, so it waits for room in both.
          if (!top->sfev_ready || !top->tev_ready) return;
          paired = true;
          top->tev_valid = 1;
          top->tev_ctx = busy_ctx;
          top->tev_gen = busy.gen;
          top->tev_kind = kDecodeTimer;
          top->tev_step = busy.timer_step;
        }
        top->sfev_valid = 1;
        top->sfev_ctx = busy_ctx;
        top->sfev_gen = busy.gen;
        top->sfev_kind = busy.code;
        if (busy.code == kGrant) top->sfev_senses = busy.senses;
        top->sfev_slots = busy.slots;
        top->sfev_slot_gens = busy.gens;
        top->sfev_failed = busy.failed;
        top->sfev_deadline = busy.deadline;
        break;
      case kEvXor:
        top->xev_valid = 1;
        top->xev_ctx = busy_ctx;
        top->xev_gen = busy.gen;
        top->xev_kind = busy.code;
        top->xev_status = busy.status;
        top->xev_pass = busy.pass;
        break;
      default:
        top->abt_valid = 1;
        top->abt_ctx = busy_ctx;
        top->abt_gen = busy.gen;
        break;
    }
  }

  // SCRIPTED EVENTS
  // Die results and hard decodes driven at set cycles, one per channel and
  // cycle, while the random sender waits.
  struct Scripted {
    uint64_t time;
    int ctx;
    Event ev;
    bool driven = false;
  };
  std::vector<Scripted> script;
  bool record_exp_cycles = false;
  std::vector<uint64_t> exp_cycles;  // cycles with an expectation write
  std::map<int, std::vector<uint64_t>> script_decodes;  // take cycles of scripted decodes kept

  void script_event(uint64_t time, int ctx, int kind, int step, int code, uint64_t data) {
    Event ev{time, kind, env[ctx].gen, step, code, data, false, true};
    ev.issued = true;
    ev.data_out = true;
    ev.deadline = rand_int(0, 0xFFFF);
    script.push_back({time, ctx, ev});
  }

  void drive_script() {
    for (Scripted& x : script) {
      x.driven = false;
      if (x.time > now) continue;
      // A die result waits until the job's decodes have reached the policy, as with the sender.
      if (x.ev.kind == kEvStep && !top->sev_valid && decodes_on_way[x.ctx] == 0) {
        top->sev_valid = 1;
        top->sev_ctx = x.ctx;
        top->sev_gen = x.ev.gen;
        top->sev_step = x.ev.step;
        top->sev_result = x.ev.code;
        top->sev_issued = x.ev.issued;
        top->sev_data_out = x.ev.data_out;
        top->sev_deadline = x.ev.deadline;
        x.driven = true;
      } else if (x.ev.kind == kEvDecode && !top->s_hdec_valid) {
        top->s_hdec_valid = 1;
        top->s_hdec_data = x.ev.data;
        x.driven = true;
      }
    }
  }

  void accept_script() {
    std::vector<Scripted> keep;
    for (const Scripted& x : script) {
      bool taken = x.driven && (x.ev.kind == kEvStep ? top->sev_ready : top->s_hdec_ready);
      if (!taken) {
        keep.push_back(x);
        continue;
      }
      if (x.ev.kind == kEvStep) {
        model.step_event(x.ctx, x.ev.gen, x.ev.step, x.ev.code, x.ev.issued, x.ev.data_out,
                         x.ev.deadline);
        env[x.ctx].die_event_sent = true;
      } else {
        long stale = model.stale;
        model.decode(x.ev.data);
        if (model.stale == stale) {
          ++decodes_on_way[x.ctx];
          script_decodes[x.ctx].push_back(now);
        }
      }
      env[x.ctx].last_send = now;
    }
    script = keep;
  }

  // An abort or a die result of step 0 sent at a set cycle of the job's start
  int forced_ctx = -1;
  int forced_gen = 0;
  int forced_kind = kEvAbort;

  void force(int ctx, int gen, int kind) {
    forced_ctx = ctx;
    forced_gen = gen;
    forced_kind = kind;
  }

  std::vector<int> parked_grants;
  uint64_t step_hold_until = 0;
  bool paired = false;
  int decodes_on_way[kCtxTotal] = {};

  // RACE OF READOUT AND THE SENSE WAIT TIMEOUT
  // Either order through the arbiter is legal. The model runs both, and the
  // design's first output for the job picks the one that it must then follow.
  std::unique_ptr<Model> race_alt;
  int race_ctx = -1;
  int races_readout_first = 0, races_timer_first = 0;

  void fork_race(int ctx, const Event& ev) {
    bool quiet = model.arms[ctx].empty() && model.sreqs[ctx].empty() &&
                 model.xreqs[ctx].empty() && model.completions[ctx].empty() &&
                 model.exps[ctx].empty() && model.steps[ctx].empty();
    check(quiet && !race_alt, "race starts with no output of the job pending");
    race_alt = std::make_unique<Model>(model);
    race_ctx = ctx;
    model.soft_event(ctx, ev.gen, kReadout, ev.slots, ev.gens, ev.failed, ev.deadline);
    model.timer(ctx, ev.gen, kDecodeTimer, ev.timer_step);
    race_alt->timer(ctx, ev.gen, kDecodeTimer, ev.timer_step);
    race_alt->soft_event(ctx, ev.gen, kReadout, ev.slots, ev.gens, ev.failed, ev.deadline);
  }

  // Whether every output of the race job in this cycle is the next one a model expects,
  // and no channel that the model expects on is idle.
  bool race_fits(const Model& m) {
    int c = race_ctx;
    bool arm = top->arm_valid && static_cast<int>(top->arm_ctx) == c;
    bool sreq = top->sreq_valid && static_cast<int>(top->sreq_ctx) == c;
    bool xreq = top->xreq_valid && static_cast<int>(top->xreq_ctx) == c;
    bool cmp = top->cmp_valid && static_cast<int>(top->cmp_ctx) == c;
    bool exp = top->exp_valid && static_cast<int>(top->exp_ctx) == c;
    if (arm != !m.arms[c].empty() || sreq != !m.sreqs[c].empty() ||
        xreq != !m.xreqs[c].empty() || cmp != !m.completions[c].empty() ||
        exp != !m.exps[c].empty()) {
      return false;
    }
    if (arm && (m.arms[c].front().on != static_cast<bool>(top->arm_on) ||
                m.arms[c].front().step != static_cast<int>(top->arm_step) ||
                m.arms[c].front().drain != static_cast<bool>(top->arm_drain))) {
      return false;
    }
    if (sreq && m.sreqs[c].front().kind != static_cast<int>(top->sreq_kind)) return false;
    if (xreq && m.xreqs[c].front().kind != static_cast<int>(top->xreq_kind)) return false;
    if (cmp && m.completions[c].front().status != static_cast<int>(top->cmp_status)) return false;
    return true;
  }

  void resolve_race() {
    if (!race_alt) return;
    int c = race_ctx;
    bool any = (top->arm_valid && static_cast<int>(top->arm_ctx) == c) ||
               (top->sreq_valid && static_cast<int>(top->sreq_ctx) == c) ||
               (top->xreq_valid && static_cast<int>(top->xreq_ctx) == c) ||
               (top->cmp_valid && static_cast<int>(top->cmp_ctx) == c) ||
               (top->exp_valid && static_cast<int>(top->exp_ctx) == c);
    if (!any) return;
    if (!race_fits(model) && race_fits(*race_alt)) {
      // Only the race job's state is taken over, since other jobs moved on meanwhile.
      Model& a = *race_alt;
      model.job[c] = a.job[c];
      model.steps[c] = a.steps[c];
      model.removals[c] = a.removals[c];
      model.completions[c] = a.completions[c];
      model.arms[c] = a.arms[c];
      model.vrecs[c] = a.vrecs[c];
      model.exps[c] = a.exps[c];
      model.sreqs[c] = a.sreqs[c];
      model.xreqs[c] = a.xreqs[c];
      model.last[c] = a.last[c];
      ++races_timer_first;
    } else {
      ++races_readout_first;
    }
    race_alt.reset();
    race_ctx = -1;
  }

  // Called after eval with clk low, before the edge: was the event taken?
  void accept() {
    if (!script.empty()) accept_script();
    if (forced_ctx >= 0 && forced_kind == kEvAbort) {
      check(top->abt_ready, "abort queue takes the abort at job start");
      model.abort(forced_ctx, forced_gen);
      env[forced_ctx].stop_sent = true;
      forced_ctx = -1;
      return;
    }
    if (forced_ctx >= 0) {
      check(top->sev_ready, "step event queue takes the die result at job start");
      model.step_event(forced_ctx, forced_gen, 0, kTainted, false, false, 0);
      forced_ctx = -1;
      return;
    }
    if (busy_ctx < 0) return;
    bool taken = false;
    switch (busy.kind) {
      case kEvStep: taken = top->sev_ready; break;
      case kEvDecode: taken = busy.soft ? top->s_sdec_ready : top->s_hdec_ready; break;
      case kEvTimer: taken = top->tev_ready; break;
      case kEvProposal: taken = top->vprop_ready; break;
      case kEvSoft:
        taken = top->sfev_ready && (busy.timer_step < 0 || (paired && top->tev_ready));
        break;
      case kEvXor: taken = top->xev_ready; break;
      default: taken = top->abt_ready; break;
    }
    if (!taken) return;
    check(busy_ctx != race_ctx, "race resolved before the job's next event");
    if (busy.kind == kEvSoft && busy.timer_step >= 0) {
      fork_race(busy_ctx, busy);
      env[busy_ctx].last_send = now;
      busy_ctx = -1;
      return;
    }
    switch (busy.kind) {
      case kEvStep:
        model.step_event(busy_ctx, busy.gen, busy.step, busy.code, busy.issued, busy.data_out,
                         busy.deadline);
        if (busy.gen == env[busy_ctx].gen && busy.step == env[busy_ctx].step && busy.code <= kTainted)
          env[busy_ctx].die_event_sent = true;
        break;
      case kEvDecode: {
        long stale = model.stale;
        model.decode(busy.data);
        int ctx = static_cast<int>(busy.data & 0x1FF);
        if (model.stale == stale && ctx < kCtxTotal) ++decodes_on_way[ctx];
        break;
      }
      case kEvTimer: model.timer(busy_ctx, busy.gen, busy.code, busy.step); break;
      case kEvProposal:
        model.proposal(busy_ctx, busy.gen, busy.code, busy.offsets, busy.clamp);
        break;
      case kEvSoft:
        model.soft_event(busy_ctx, busy.gen, busy.code, busy.slots, busy.gens, busy.failed,
                         busy.deadline, busy.senses);
        if (busy.code == kGrant) {
          env[busy_ctx].grant_cycle = now;
          env[busy_ctx].grant_senses.push_back(busy.senses);
        }
        break;
      case kEvXor: model.xor_event(busy_ctx, busy.gen, busy.code, busy.status, busy.pass); break;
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
    drive_first();
    drive();
    top->step_ready = rand_int(0, 99) >= backpressure_percent;
    top->rm_ready = rand_int(0, 99) >= backpressure_percent;
    if (now < step_hold_until) top->step_ready = 0;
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
    return busy_ctx < 0 && script.empty();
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
                   model.vrecs[c].empty() && model.exps[c].empty() && model.sreqs[c].empty() &&
                   model.xreqs[c].empty();
      if (!empty) {
        std::printf("ctx %d left: steps %zu rm %zu cmp %zu arm %zu vrec %zu exp %zu sreq %zu xreq %zu\n",
                    c, model.steps[c].size(), model.removals[c].size(),
                    model.completions[c].size(), model.arms[c].size(), model.vrecs[c].size(),
                    model.exps[c].size(), model.sreqs[c].size(), model.xreqs[c].size());
      }
      check(empty, phase + ": every expected output seen, ctx " + std::to_string(c));
    }
    check(clamp_pulses == model.clamps, phase + ": clamp count " + std::to_string(clamp_pulses) +
                                            " want " + std::to_string(model.clamps));
    check(pred_clamp_pulses == model.pred_clamps,
          phase + ": prediction clamp count " + std::to_string(pred_clamp_pulses) + " want " +
              std::to_string(model.pred_clamps));
    check(stale_pulses == model.stale, phase + ": stale decode count " +
                                           std::to_string(stale_pulses) + " want " +
                                           std::to_string(model.stale));
    check(soft_pulses == model.soft_reads, phase + ": soft read count " +
                                              std::to_string(soft_pulses) + " want " +
                                              std::to_string(model.soft_reads));
    check(untrusted_pulses == model.untrusted_count,
          phase + ": untrusted count " + std::to_string(untrusted_pulses) + " want " +
              std::to_string(model.untrusted_count));
  }

  int finish() {
    std::printf("%d passed, %d failed\n", passed, failed);
    return failed == 0 && passed > 0 ? 0 : 1;
  }

  std::mt19937 rng;
  // Draws of their own, so that the stream of the main generator stays as it was.
  std::mt19937 aux_rng;
  std::unique_ptr<VerilatedContext> ctxp;
  std::unique_ptr<Vpolicy_unit_top> top;
  Tables tables{};
  Model model;
  EnvJob env[kCtxTotal];
  uint64_t now = 0;
  int passed = 0, failed = 0;
  long clamp_pulses = 0, stale_pulses = 0, untrusted_pulses = 0, soft_pulses = 0;
  long pred_clamp_pulses = 0;
  long syn_steps = 0;  // steps with a syndrome-only codeword
  std::map<int, int> records_seen, sreq_seen, xreq_seen;
  int jobs_started = 0, jobs_done = 0, updates = 0;
  int removed_answers = 0, not_queued_answers = 0, waiting_removals = 0;
  int backpressure = 20;
  int burst_copies = 0;
  int soft_ready_seen = 0;
  long first_same_reads = 0, first_early_reads = 0;
  std::map<int, int> status_seen, method_seen;
};

// DIRECTED CASES
struct Case {
  Scenario sc;
  int want_status;
  int want_method;
  bool want_update;
  int want_reads = -1;  // die steps with an op out, when the case pins it
  int lean_status = -1;  // the intent in a build without soft read and XOR recovery
  int lean_method = -1;
  bool needs_soft = false;
  int soft_only_status = -1;  // the intent in a build with soft read but no XOR recovery
  int soft_only_method = -1;
  int race_status = -1;  // the intent when a racing timeout went through ahead of READOUT
  int race_method = -1;
  int want_soft_reads = -1;  // soft read count of the job where soft read is built, when pinned
  int first_read = -1;  // a FirstEvent whose early read of the first read's offsets must happen
  int want_step = -1;    // table step field, when the case pins it
  bool want_estimate = false;  // the update carries the offsets of the FINAL proposal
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
    cases.push_back({s, kUncorrectable, kXor, false, -1, kUncorrectable, kTable});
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
    s.stop_before_die = 1;  // a deadline after the step's last result would meet the next step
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
    // Codeword 1 passes at the first read and is not decoded again.
    Scenario s = base("first_pass_left_out", 2, 1);
    s.mask = 0x3;
    s.target = b.table_offsets(1, 2, 1);
    s.tolerance[0] = 0;
    s.tolerance[1] = 10000;
    cases.push_back({s, kOk, kTable, true, 2});
  }
  {
    // Codeword 1 fails the first read and passes at table step 1, so it is
    // decoded syndrome-only until codeword 0 passes at a later table step.
    // The target is the first later step that leaves codeword 1 closer at
    // table step 1 than at the first read.
    Scenario s = base("passed_since_syndrome_only", 3, 0);
    s.mask = 0x3;
    auto distance = [&](const Offsets& o, const Offsets& t) {
      int d = 0;
      for (int l = 3; l < kLevels; l += 4) d += std::abs(o[l] - t[l]);
      return d;
    };
    const Offsets step1 = b.table_offsets(0, 3, 1);
    int last = std::min(b.tables.length[0][3], b.model.budget);
    int pick = last;
    for (int k = 3; k <= last; ++k) {
      const Offsets t = b.table_offsets(0, 3, k);
      if (distance(step1, t) < distance(zero_offsets(), t)) {
        pick = k;
        break;
      }
    }
    s.target = b.table_offsets(0, 3, pick);
    s.tolerance[0] = 0;
    s.tolerance[1] = distance(step1, s.target);
    cases.push_back({s, kOk, kTable, true, 1 + pick});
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

// Cases of the valley, soft and XOR stages. Every table step misses the
// target, which only a proposal can reach.
std::vector<Case> ladder_cases(Bench& b) {
  std::vector<Case> cases;
  auto base = [&](const std::string& name, int pt, int bank) {
    Scenario s;
    s.name = name;
    s.pt = pt;
    s.bank = bank;
    s.die = b.rand_int(0, 127);
    s.blkgen = b.rand_int(0, 255);
    s.mask = 0xF;
    s.member = 0;
    s.target = b.random_offsets(pt);
    for (int& t : s.tolerance) t = 0;
    return s;
  };
  auto miss = [&](const Scenario& s) {
    Offsets o = s.target;
    o[s.pt] += o[s.pt] > 0 ? -7 : 7;
    return o;
  };
  {
    // The last failing codewords pass at the second probe, and the search
    // still reads its estimate, which misses the target and is not repeated.
    Scenario s = base("valley_probe_pass_goes_on", 1, 0);
    s.valley_on = true;
    s.valley = {{kPropProbe, miss(s), false},
                {kPropProbe, s.target, false},
                {kPropFinal, miss(s), false}};
    Case c{s, kOk, kValley, true};
    c.want_estimate = true;
    cases.push_back(c);
  }
  {
    // The tracker answers the record after the pass with NONE.
    Scenario s = base("valley_probe_pass_none", 3, 0);
    s.valley_on = true;
    s.valley = {{kPropProbe, miss(s), false}, {kPropProbe, s.target, false}};
    Case c{s, kOk, kValley, false};
    c.want_soft_reads = 0;
    cases.push_back(c);
  }
  {
    Scenario s = base("valley_final_clamped", 2, 1);
    s.valley_on = true;
    s.valley = {{kPropProbe, miss(s), false}, {kPropFinal, s.target, true}};
    cases.push_back({s, kOk, kValley, true});
  }
  {
    Scenario s = base("valley_none_soft_pass", 0, 0);
    s.valley_on = true;
    s.soft_pass = 0xF;
    Case c{s, kOk, kSoft, false, -1, kUncorrectable, kTable};
    c.want_soft_reads = 1;
    cases.push_back(c);
  }
  {
    Scenario s = base("valley_final_fail_refine", 3, 1);
    s.valley_on = true;
    s.refine = true;
    s.soft_pass = 0xF;
    s.valley = {{kPropProbe, miss(s), false}, {kPropFinal, miss(s), false}};
    cases.push_back({s, kOk, kSoft, false, -1, kUncorrectable, kValley});
  }
  {
    Scenario s = base("soft_fail_xor_ok", 1, 1);
    s.xor_status = kOk;
    cases.push_back({s, kOk, kXor, false, -1, kUncorrectable, kTable});
  }
  {
    Scenario s = base("soft_partial_xor_bus_error", 2, 0);
    s.soft_pass = 0x3;
    s.soft_failed = 0x4;
    s.xor_status = kBusError;
    cases.push_back({s, kBusError, kXor, false, -1, kUncorrectable, kTable});
  }
  {
    Scenario s = base("soft_lost_decode_xor_uncorrectable", 0, 1);
    s.soft_pass = 0x1;
    s.soft_lost = true;
    s.xor_grant = false;
    cases.push_back({s, kUncorrectable, kSoft, false, -1, kUncorrectable, kTable});
  }
  {
    Scenario s = base("soft_op_timeout", 3, 0);
    s.soft_fault = kTimeout;
    cases.push_back({s, kOpTimeout, kSoft, false, -1, kUncorrectable, kTable});
  }
  {
    Scenario s = base("soft_tainted_xor_ok", 1, 0);
    s.soft_fault = kTainted;
    s.xor_status = kOk;
    Case c{s, kOk, kXor, false, -1, kUncorrectable, kTable};
    c.want_soft_reads = 1;
    cases.push_back(c);
  }
  {
    Scenario s = base("stop_waiting_proposal", 2, 1);
    s.valley_on = true;
    s.stop_phase = kSpProposal;
    Case c{s, kAborted, kTable, false};
    c.want_soft_reads = 0;
    cases.push_back(c);
  }
  {
    Scenario s = base("stop_waiting_slots", 0, 0);
    s.stop_phase = kSpSlots;
    s.stop_kind = kStopDeadline;
    Case c{s, kDeadline, kTable, false};
    c.needs_soft = true;
    c.want_soft_reads = 1;
    cases.push_back(c);
  }
  {
    Scenario s = base("stop_soft_step_queued", 3, 1);
    s.stop_phase = kSpSoftQueued;
    Case c{s, kAborted, kSoft, false};
    c.needs_soft = true;
    c.want_soft_reads = 1;
    cases.push_back(c);
  }
  {
    Scenario s = base("stop_waiting_readout", 1, 1);
    s.stop_phase = kSpReadout;
    Case c{s, kAborted, kSoft, false};
    c.needs_soft = true;
    cases.push_back(c);
  }
  for (int i = 0; i < 2; ++i) {
    // A stop between the first slot's decode and READOUT, the second time
    // with the last slot's decode lost, so the READOUT timer ends the step.
    Scenario s = base(i ? "stop_readout_started_lost_decode" : "stop_readout_started", 1 + i, i);
    s.readout = kReadoutSplit;
    s.stop_phase = kSpReadout;
    s.stop_kind = i ? kStopDeadline : kStopAbort;
    s.soft_pass = 0x5;
    s.soft_lost = i == 1;
    Case c{s, i ? kDeadline : kAborted, kSoft, false};
    c.needs_soft = true;
    cases.push_back(c);
  }
  {
    Scenario s = base("stop_soft_decodes", 2, 0);
    s.stop_phase = kSpSoftDecodes;
    s.stop_kind = kStopDeadline;
    s.soft_lost = true;
    Case c{s, kDeadline, kSoft, false};
    c.needs_soft = true;
    cases.push_back(c);
  }
  {
    Scenario s = base("stop_refining", 0, 1);
    s.refine = true;
    s.soft_pass = 0xF;
    s.stop_phase = kSpRefine;
    s.stop_kind = kStopDeadline;
    s.refine_answer = false;
    s.late_answer = false;
    Case c{s, kDeadline, kSoft, false};
    c.needs_soft = true;
    cases.push_back(c);
  }
  {
    Scenario s = base("stop_waiting_stripe", 3, 0);
    s.stop_phase = kSpXorWait;
    Case c{s, kAborted, kSoft, false};
    c.needs_soft = true;
    cases.push_back(c);
  }
  {
    Scenario s = base("stop_holding_stripe", 1, 1);
    s.stop_phase = kSpXorHeld;
    s.stop_kind = kStopDeadline;
    Case c{s, kDeadline, kXor, false};
    c.needs_soft = true;
    cases.push_back(c);
  }
  {
    Scenario s = base("member_skips_soft_and_xor", 2, 1);
    s.member = 1;
    Case c{s, kUncorrectable, kTable, false};
    c.needs_soft = true;
    c.want_soft_reads = 0;
    cases.push_back(c);
  }
  {
    Scenario s = base("abort_in_start_record_cycle", 1, 0);
    s.hit = true;
    s.start = b.random_offsets(1);
    s.abort_at_start = true;
    cases.push_back({s, kAborted, kFirst, false, 0});
  }
  // FIRST READ MOVED TOWARD THE NEIGHBOURING ZONE
  {
    Scenario s = base("interp_first_pass", 2, 0);
    s.hit = true;
    s.start = b.random_offsets(2);
    s.shift = b.random_shift(2);
    for (int l = 0; l < kLevels; ++l) s.target[l] = s.start[l] + s.shift[l];
    s.target = b.lookup_clamp(0, 2, s.target);
    for (int& t : s.tolerance) t = 0;
    cases.push_back({s, kOk, kFirst, true, 1});
  }
  {
    Scenario s = base("interp_first_fail_defaults", 3, 1);
    s.hit = true;
    s.start = b.random_offsets(3);
    s.start[3] = 40;
    s.shift = b.random_shift(3);
    s.target = zero_offsets();
    for (int& t : s.tolerance) t = 0;
    cases.push_back({s, kOk, kDefault, true, 2});
  }
  {
    Scenario s = base("interp_abort_with_first", 0, 0);
    s.hit = true;
    s.start = b.random_offsets(0);
    s.shift = b.random_shift(0);
    s.first_event = kFeAbortWithFirst;
    Case c{s, kAborted, kFirst, false, 0};
    c.first_read = kFeAbortWithFirst;
    cases.push_back(c);
  }
  {
    Scenario s = base("interp_abort_sent_with_first", 3, 0);
    s.hit = true;
    s.start = b.random_offsets(3);
    s.shift = b.random_shift(3);
    s.first_event = kFeAbortSentWithFirst;
    cases.push_back({s, kAborted, kFirst, false});
  }
  for (int when : {kFeTaintWithFirst, kFeTaintWithStart}) {
    Scenario s = base(when == kFeTaintWithFirst ? "interp_taint_with_first"
                                                : "interp_taint_with_start",
                      1, 1);
    s.hit = true;
    s.start = b.random_offsets(1);
    s.shift = b.random_shift(1);
    for (int l = 0; l < kLevels; ++l) s.target[l] = s.start[l] + s.shift[l];
    s.target = b.lookup_clamp(1, 1, s.target);
    for (int& t : s.tolerance) t = 0;
    s.first_event = when;
    Case c{s, kOk, kFirst, true, 1};
    c.first_read = when;
    cases.push_back(c);
  }
  {
    Scenario s = base("soft_senses_lost_xor_ok", 2, 1);
    s.readout = kReadoutNever;
    s.xor_status = kOk;
    Case c{s, kOk, kXor, false, -1, kUncorrectable, kTable};
    c.soft_only_status = kUncorrectable;
    c.soft_only_method = kSoft;
    cases.push_back(c);
  }
  {
    Scenario s = base("soft_senses_lost_no_stripe", 0, 1);
    s.readout = kReadoutNever;
    s.xor_grant = false;
    s.xor_status = kUncorrectable;
    Case c{s, kUncorrectable, kSoft, false, -1, kUncorrectable, kTable};
    c.soft_only_status = kUncorrectable;
    c.soft_only_method = kSoft;
    cases.push_back(c);
  }
  {
    Scenario s = base("soft_readout_after_timeout", 3, 0);
    s.readout = kReadoutLate;
    s.soft_pass = 0xF;
    s.xor_status = kUncorrectable;
    Case c{s, kUncorrectable, kXor, false, -1, kUncorrectable, kTable};
    c.soft_only_status = kUncorrectable;
    c.soft_only_method = kSoft;
    cases.push_back(c);
  }
  for (int i = 0; i < 4; ++i) {
    Scenario s = base("soft_readout_timeout_race", i, i & 1);
    s.readout = kReadoutRace;
    s.race_after_timer = (i & 1) != 0;
    s.soft_pass = 0xF;
    // Every slot failing makes READOUT end the step at once.
    s.soft_failed = i == 3 ? 0xF : 0;
    s.xor_status = kUncorrectable;
    Case c{s, kOk, kSoft, false, -1, kUncorrectable, kTable};
    c.race_status = kUncorrectable;
    c.race_method = xor_enabled ? kXor : kSoft;
    if (i == 3) {
      c.want_status = c.race_status;
      c.want_method = c.race_method;
    }
    cases.push_back(c);
  }
  {
    Scenario s = base("soft_readout_after_die_pass", 1, 0);
    s.readout = kReadoutAfterDie;
    s.soft_pass = 0xF;
    Case c{s, kOk, kSoft, false, -1, kUncorrectable, kTable};
    c.soft_only_status = kOk;
    c.soft_only_method = kSoft;
    cases.push_back(c);
  }
  {
    Scenario s = base("soft_readout_after_die_lost_decode", 2, 0);
    s.readout = kReadoutAfterDie;
    s.soft_pass = 0xF;
    s.soft_lost = true;
    s.xor_status = kOk;
    Case c{s, kOk, kXor, false, -1, kUncorrectable, kTable};
    c.soft_only_status = kUncorrectable;
    c.soft_only_method = kSoft;
    cases.push_back(c);
  }
  for (int i = 0; i < 2; ++i) {
    // One slot is decoded and every other slot's packets are lost, so the
    // sense wait times out and the job drains before it moves on, the second
    // time with a deadline in the sense wait.
    Scenario s = base(i ? "deadline_second_slot_lost" : "soft_second_slot_lost", 2 - i, i);
    s.readout = kReadoutSplitLost;
    s.soft_pass = 0x3;
    s.xor_status = kOk;
    if (i == 1) {
      s.stop_phase = kSpReadout;
      s.stop_kind = kStopDeadline;
    }
    Case c{s, i ? kDeadline : kOk, i ? kSoft : kXor, false, -1, kUncorrectable, kTable};
    c.needs_soft = i == 1;
    c.soft_only_status = i ? kDeadline : kUncorrectable;
    c.soft_only_method = kSoft;
    cases.push_back(c);
  }
  {
    Scenario s = base("deadline_senses_lost", 0, 1);
    s.readout = kReadoutNever;
    s.stop_phase = kSpReadout;
    s.stop_kind = kStopDeadline;
    Case c{s, kDeadline, kSoft, false};
    c.needs_soft = true;
    cases.push_back(c);
  }
  // SOFT STEP FAILURES AND REPEATS
  // A tainted soft step is repeated at its offsets with new slots and counts
  // once as a soft read. A failed one completes with its failure, after a
  // drain where a DATA_OUT went out. Reads count the first read, the table
  // steps and every soft die step.
  auto ladder_reads = [&](const Scenario& s) {
    return 1 + std::min(std::min(b.tables.length[s.bank][s.pt], kSteps), b.model.budget);
  };
  struct SoftFault {
    const char* name;
    int fault, data_out, readout, count;
  };
  const SoftFault taints[] = {{"soft_taint_no_data_out_repeat", kTainted, 0, kSfrNone, 1},
                              {"soft_taint_drain_repeat", kTainted, 1, kSfrAfter, 1},
                              {"soft_taint_after_readout_repeat", kTainted, 1, kSfrBefore, 1},
                              {"soft_taint_twice_repeat", kTainted, 1, kSfrNone, 2}};
  for (const SoftFault& f : taints) {
    Scenario s = base(f.name, f.count == 2 ? 0 : 1 + (f.readout & 1), f.data_out);
    s.soft_fault = f.fault;
    s.soft_fault_data_out = f.data_out;
    s.soft_fault_readout = f.readout;
    s.soft_fault_count = f.count;
    s.soft_pass = 0xF;
    Case c{s, kOk, kSoft, false, ladder_reads(s) + 1 + f.count};
    c.needs_soft = true;
    c.want_soft_reads = 1;
    cases.push_back(c);
  }
  const SoftFault failures[] = {{"soft_error_drain", kError, 1, kSfrAfter, 1},
                                {"soft_timeout_drain", kTimeout, 1, kSfrNone, 1},
                                {"soft_error_no_data_out", kError, 0, kSfrNone, 1},
                                {"soft_error_after_readout", kError, 1, kSfrBefore, 1}};
  for (const SoftFault& f : failures) {
    Scenario s = base(f.name, 3 - f.readout, f.readout & 1);
    s.soft_fault = f.fault;
    s.soft_fault_data_out = f.data_out;
    s.soft_fault_readout = f.readout;
    s.soft_pass = 0xF;
    Case c{s, f.fault == kError ? kOpError : kOpTimeout, kSoft, false, ladder_reads(s) + 1};
    c.needs_soft = true;
    c.want_soft_reads = 1;
    cases.push_back(c);
  }
  {
    Scenario s = base("soft_taint_drain_abort", 2, 1);
    s.soft_fault = kTainted;
    s.soft_fault_data_out = 1;
    s.soft_fault_readout = kSfrAfter;
    s.stop_phase = kSpReadout;
    s.soft_pass = 0xF;
    Case c{s, kAborted, kSoft, false, ladder_reads(s) + 1};
    c.needs_soft = true;
    c.want_soft_reads = 1;
    cases.push_back(c);
  }
  {
    // READOUT's timer ends the soft step before its die result, which comes
    // later as a timeout, and the step still counts as a read.
    Scenario s = base("soft_readout_timer_before_die", 0, 1);
    s.soft_die_late = true;
    s.soft_pass = 0xF;
    s.soft_lost = true;
    s.xor_grant = false;
    s.xor_status = kUncorrectable;
    Case c{s, kUncorrectable, kSoft, false, ladder_reads(s) + 1};
    c.needs_soft = true;
    cases.push_back(c);
  }
  {
    Scenario s = base("valley_probe_partial_then_final", 0, 0);
    s.valley_on = true;
    s.tolerance[1] = 10000;
    s.tolerance[2] = 10000;
    s.valley = {{kPropProbe, miss(s), true}, {kPropFinal, s.target, false}};
    cases.push_back({s, kOk, kValley, true});
  }
  {
    // The first read and a table step each lose a decode, so both end at the
    // decode timer with part of the fixed set unreported.
    Scenario s = base("valley_records_after_lost_decodes", 2, 0);
    s.valley_on = true;
    s.lost_decode = {0, 2};
    s.valley = {{kPropProbe, miss(s), false}, {kPropFinal, s.target, false}};
    cases.push_back({s, kOk, kValley, true});
  }
  // SEARCH AFTER A PASS AT THE DEFAULTS OR A TABLE STEP
  // Every codeword passes at table step 2 (step 2 of the job), so every read
  // of the search is syndrome-only and its proposals need not decode. Reads
  // count the first read, both table steps and every read of the search.
  auto table_pass = [&](const std::string& name, int pt, int bank) {
    Scenario s = base(name, pt, bank);
    s.valley_on = true;
    s.target = b.table_offsets(bank, pt, 2);
    s.valley = {{kPropProbe, b.random_offsets(pt), false},
                {kPropFinal, b.random_offsets(pt), false}};
    return s;
  };
  {
    Case c{table_pass("valley_after_table_pass", 0, 1), kOk, kValley, true, 5};
    c.want_step = 2;
    c.want_estimate = true;
    cases.push_back(c);
  }
  {
    Scenario s = base("valley_after_defaults_pass", 2, 1);
    s.valley_on = true;
    s.hit = true;
    s.start = b.random_offsets(2);
    s.start[2] = 40;
    s.target = zero_offsets();
    s.valley = {{kPropFinal, b.random_offsets(2), true}};
    Case c{s, kOk, kValley, true, 3};
    c.want_step = 0;
    c.want_estimate = true;
    cases.push_back(c);
  }
  {
    Scenario s = base("valley_on_first_read_pass", 3, 0);
    s.valley_on = true;
    s.hit = true;
    s.start = b.random_offsets(3);
    s.target = s.start;
    s.valley = {{kPropFinal, b.random_offsets(3), false}};
    cases.push_back({s, kOk, kFirst, true, 1});
  }
  {
    Scenario s = base("valley_on_miss_first_read_pass", 1, 1);
    s.valley_on = true;
    s.target = zero_offsets();
    cases.push_back({s, kOk, kFirst, false, 1});
  }
  {
    // Codeword 2 fails up to a steering read, where the last failing codeword
    // passes, and the search reads one more probe and the estimate.
    Scenario s = base("valley_steer_pass_goes_on", 2, 0);
    s.valley_on = true;
    s.tolerance[0] = s.tolerance[1] = s.tolerance[3] = 10000;
    s.valley = {{kPropProbe, s.target, false},
                {kPropProbe, miss(s), false},
                {kPropFinal, miss(s), false}};
    Case c{s, kOk, kValley, true, ladder_reads(s) + 3};
    c.want_estimate = true;
    cases.push_back(c);
  }
  // FAULTS AFTER EVERY CODEWORD HAS PASSED
  {
    Scenario s = table_pass("valley_passed_op_error", 1, 0);
    s.die_fault[3] = kError;
    Case c{s, kOk, kValley, false, 4};
    c.want_step = 2;
    cases.push_back(c);
  }
  {
    Scenario s = table_pass("valley_passed_op_timeout_estimate", 2, 1);
    s.die_fault[4] = kTimeout;
    s.lost_decode.insert(4);
    Case c{s, kOk, kValley, false, 5};
    c.want_step = 2;
    cases.push_back(c);
  }
  {
    Scenario s = table_pass("valley_passed_deadline_queued", 3, 0);
    s.stop_step = 3;
    s.stop_kind = kStopDeadline;
    s.stop_queued = true;
    cases.push_back({s, kOk, kValley, false, 3});
  }
  {
    Scenario s = table_pass("valley_passed_deadline_running", 0, 0);
    s.stop_step = 4;
    s.stop_kind = kStopDeadline;
    s.stop_queued = false;
    s.stop_before_die = 1;
    cases.push_back({s, kOk, kValley, false, 5});
  }
  {
    Scenario s = table_pass("valley_passed_deadline_proposal", 1, 1);
    s.stop_phase = kSpProposal;
    s.stop_kind = kStopDeadline;
    Case c{s, kOk, kValley, false, 3};
    c.want_step = 2;
    c.want_soft_reads = 0;
    cases.push_back(c);
  }
  {
    Scenario s = table_pass("valley_passed_abort_proposal", 2, 0);
    s.stop_phase = kSpProposal;
    s.stop_kind = kStopAbort;
    cases.push_back({s, kAborted, kTable, false, 3});
  }
  {
    Scenario s = table_pass("valley_passed_abort_step", 3, 1);
    s.stop_step = 3;
    s.stop_kind = kStopAbort;
    s.stop_queued = true;
    cases.push_back({s, kAborted, kValley, false, 3});
  }
  {
    // The die-invalidate repeats the probe, and the repeat counts as a read.
    Scenario s = table_pass("valley_passed_taint", 0, 1);
    s.die_fault[3] = kTainted;
    Case c{s, kOk, kValley, true, 6};
    c.want_estimate = true;
    cases.push_back(c);
  }
  {
    // A syndrome-only pass above the trust threshold at the estimate leaves the job trusted.
    Scenario s = table_pass("valley_passed_synonly_untrusted", 0, 1);
    s.valley.back().offsets = s.target;
    s.untrusted_step = 4;
    Case c{s, kOk, kValley, true, 5};
    c.want_step = 2;
    c.want_estimate = true;
    cases.push_back(c);
  }
  {
    // Every decode of the search is syndrome-only, and it still ends the job.
    Scenario s = table_pass("valley_passed_erased", 3, 0);
    s.mode = 1;
    s.mode_step = 3;
    cases.push_back({s, kErased, kValley, false, 4});
  }
  {
    Scenario s = table_pass("valley_passed_interrupted", 2, 1);
    s.mode = 2;
    s.mode_step = 4;
    cases.push_back({s, kProgInt, kValley, false, 5});
  }
  {
    Scenario s = table_pass("valley_passed_none", 1, 1);
    s.valley.clear();
    Case c{s, kOk, kValley, false, 3};
    c.want_step = 2;
    c.want_soft_reads = 0;
    cases.push_back(c);
  }
  return cases;
}

void run_cases(Bench& b, const std::vector<Case>& cases) {
  for (const Case& c : cases) {
    if (!case_filter.empty() && c.sc.name.find(case_filter) == std::string::npos) continue;
    bool full = soft_enabled && xor_enabled;
    bool lean = !soft_enabled && !xor_enabled;
    if (c.needs_soft && !full) continue;
    int want_status = full || c.lean_status < 0 ? c.want_status : c.lean_status;
    int want_method = full || c.lean_method < 0 ? c.want_method : c.lean_method;
    // With only one of the two later stages built, the model alone judges a
    // case whose end depends on them.
    bool pinned = full || lean || c.lean_status < 0;
    if (soft_enabled && !xor_enabled && c.soft_only_status >= 0) {
      pinned = true;
      want_status = c.soft_only_status;
      want_method = c.soft_only_method;
    }
    b.set_ladder(c.sc.valley_on, c.sc.refine);
    int ctx = b.free_ctx(c.sc.member);
    int before = b.jobs_done;
    int timer_first = b.races_timer_first;
    int races = b.races_timer_first + b.races_readout_first;
    long soft_before = b.soft_pulses;
    long same_before = b.first_same_reads;
    long early_before = b.first_early_reads;
    b.start_job(ctx, c.sc);
    b.run_until_idle(200000);
    if (c.sc.readout == kReadoutRace && soft_enabled) {
      b.check(b.races_timer_first + b.races_readout_first == races + 1,
              "case " + c.sc.name + " ran its race");
      pinned = true;
      want_status = c.want_status;
      want_method = c.want_method;
      if (b.races_timer_first > timer_first) {
        want_status = c.race_status;
        want_method = c.race_method;
      }
    }
    const ExpCmp& got = b.model.last[ctx];
    bool ok = b.check(b.jobs_done == before + 1, "case " + c.sc.name + " completed");
    if (pinned) {
      ok = b.check(got.status == want_status && got.method == want_method &&
                       got.update == c.want_update,
                   "case " + c.sc.name + " ends as intended (status " +
                       std::to_string(got.status) + " method " + std::to_string(got.method) +
                       " update " + std::to_string(got.update) + ")") &&
           ok;
    }
    if (c.want_reads >= 0) {
      ok = b.check(got.reads == c.want_reads, "case " + c.sc.name + " read count " +
                                                  std::to_string(got.reads) + ", intended " +
                                                  std::to_string(c.want_reads)) && ok;
    }
    if (c.want_step >= 0) {
      ok = b.check(got.step == c.want_step, "case " + c.sc.name + " table step " +
                                                std::to_string(got.step) + ", intended " +
                                                std::to_string(c.want_step)) && ok;
    }
    if (c.want_estimate) {
      const Scenario::Proposal* estimate = nullptr;
      for (const Scenario::Proposal& p : c.sc.valley) {
        if (p.kind == kPropFinal) estimate = &p;
      }
      bool same = estimate != nullptr && got.update;
      for (int l = 0; same && l < kLevels; ++l) {
        if (b.tables.level_pt[c.sc.bank][l] != c.sc.pt) continue;
        same = got.offsets[l] == estimate->offsets[l] - c.sc.term[l];
      }
      ok = b.check(same, "case " + c.sc.name + " updates with the estimate's offsets") && ok;
    }
    if (c.want_soft_reads >= 0) {
      long want = soft_enabled ? c.want_soft_reads : 0;
      long got_soft = b.soft_pulses - soft_before;
      ok = b.check(got_soft == want, "case " + c.sc.name + " soft read count " +
                                         std::to_string(got_soft) + ", intended " +
                                         std::to_string(want)) && ok;
    }
    if (c.first_read == kFeTaintWithStart) {
      ok = b.check(b.first_early_reads > early_before,
                   "case " + c.sc.name + " read in the cycle of the start record") && ok;
    } else if (c.first_read >= 0) {
      ok = b.check(b.first_same_reads > same_before,
                   "case " + c.sc.name + " read in the cycle of the first read's offsets") && ok;
    }
    std::printf("case %-34s %s\n", c.sc.name.c_str(), ok ? "ok" : "FAILED");
  }
  b.set_ladder(false, false);
}

// GRANT SENSE COUNTS
// Each group of jobs starts together, and every job of a group reaches soft
// read, where all its codewords pass. A group that reuses its context takes the
// context of the group before it.
struct SenseGroup {
  std::vector<Scenario> jobs;
  bool reuse_ctx = false;
};

void run_sense_cases(Bench& b) {
  if (!soft_enabled) return;
  auto base = [&](const std::string& name, int pt, int bank, int senses) {
    Scenario s;
    s.name = name;
    s.pt = pt;
    s.bank = bank;
    s.die = b.rand_int(0, 127);
    s.blkgen = b.rand_int(0, 255);
    s.mask = 0xF;
    s.member = 0;
    s.target = b.random_offsets(pt);
    for (int& t : s.tolerance) t = 0;
    s.soft_pass = 0xF;
    s.grant_senses = senses;
    return s;
  };
  std::vector<SenseGroup> groups;
  {
    Scenario s = base("grant_senses_1_refine", 1, 0, 1);
    s.refine = true;
    groups.push_back({{s}});
  }
  {
    Scenario s = base("grant_senses_4_readout_late", 2, 1, 4);
    s.readout = kReadoutAfterDie;
    groups.push_back({{s}});
  }
  {
    Scenario s = base("grant_senses_2_two_codewords", 3, 0, 2);
    s.mask = 0x6;
    s.soft_pass = 0x6;
    groups.push_back({{s}});
  }
  {
    Scenario s = base("grant_senses_5", 0, 1, 5);
    s.soft_port = true;
    groups.push_back({{s}});
  }
  {
    Scenario s = base("grant_senses_1_same_context", 1, 1, 1);
    groups.push_back({{s}, true});
  }
  {
    Scenario s = base("grant_senses_4_same_context", 2, 0, 4);
    groups.push_back({{s}, true});
  }
  for (const auto& counts : {std::pair<int, int>{2, 5}, std::pair<int, int>{4, 1}}) {
    std::string name = "grant_pair_" + std::to_string(counts.first) + "_" + std::to_string(counts.second);
    Scenario first = base(name, 0, 0, counts.first);
    Scenario second = base(name, 3, 1, counts.second);
    first.grant_pair = true;
    second.grant_pair = true;
    groups.push_back({{first, second}});
  }

  b.set_ladder(false, false);
  int last_ctx = -1;
  for (const SenseGroup& g : groups) {
    std::vector<int> ctxs;
    int before = b.jobs_done;
    int failed_before = b.failed;
    for (size_t i = 0; i < g.jobs.size(); ++i) {
      int ctx = i == 0 && g.reuse_ctx ? last_ctx : b.free_ctx(0);
      if (!b.check(ctx >= 0 && !b.env[ctx].active, "case " + g.jobs[i].name + " has a free context")) {
        return;
      }
      b.set_ladder(false, g.jobs[i].refine);
      b.start_job(ctx, g.jobs[i]);
      ctxs.push_back(ctx);
    }
    b.run_until_idle(200000);
    bool ok = b.check(b.jobs_done == before + static_cast<int>(ctxs.size()),
                      "case " + g.jobs[0].name + " completed");
    uint64_t last_grant = 0;
    uint64_t first_step = UINT64_MAX;
    for (int ctx : ctxs) {
      const EnvJob& e = b.env[ctx];
      const ExpCmp& got = b.model.last[ctx];
      const std::string tag = "case " + e.sc.name + " ctx " + std::to_string(ctx);
      ok = b.check(got.status == kOk && got.method == kSoft && !got.update,
                   tag + " ends OK in soft read (status " + std::to_string(got.status) + " method " +
                       std::to_string(got.method) + ")") &&
           ok;
      ok = b.check(e.grant_senses.size() == 1 && e.step_senses.size() == 1,
                   tag + " one GRANT and one soft die step (" + std::to_string(e.grant_senses.size()) +
                       ", " + std::to_string(e.step_senses.size()) + ")") &&
           ok;
      if (e.grant_senses.size() == 1 && e.step_senses.size() == 1) {
        ok = b.check(e.grant_senses[0] == e.sc.grant_senses && e.step_senses[0] == e.grant_senses[0],
                     tag + " soft die step takes the GRANT's " + std::to_string(e.grant_senses[0]) +
                         " senses (step " + std::to_string(e.step_senses[0]) + ")") &&
             ok;
      }
      last_grant = std::max(last_grant, e.grant_cycle);
      first_step = std::min(first_step, e.soft_step_cycle);
    }
    if (ctxs.size() > 1) {
      ok = b.check(last_grant < first_step,
                   "case " + g.jobs[0].name + " takes both GRANTs before either soft die step") &&
           ok;
    }
    // The model's check of every die step counts as part of the case.
    ok = ok && b.failed == failed_before;
    last_ctx = ctxs.back();
    std::printf("case %-34s %s\n", g.jobs[0].name.c_str(), ok ? "ok" : "FAILED");
  }
  b.set_ladder(false, false);
}

// A history hit on a random die and page type that passes at its cached offsets, clamped
Scenario random_hit(Bench& b, const std::string& name) {
  Scenario hit;
  hit.name = name;
  hit.hit = true;
  hit.pt = b.rand_int(0, 3);
  hit.bank = b.rand_int(0, 1);
  hit.die = b.rand_int(0, 127);
  hit.start = b.random_offsets(hit.pt);
  hit.target = b.lookup_clamp(hit.bank, hit.pt, hit.start);
  return hit;
}

// FIRST STEP UNDER STAGE 3 LOAD
// Die results of other jobs end their first steps on consecutive cycles, so
// stage 3 writes an expectation in every cycle while a hit's lookup result
// arrives. The hit's decodes follow from the second cycle after the result,
// ahead of its die result, as they can when the decoder reports before the
// DATA_OUT status. Each must be taken, and the hit must pass at its first read.
void run_first_open_cases(Bench& b) {
  b.set_ladder(false, false);
  b.backpressure = 0;
  const std::string name = "first_open_under_load";
  const int load_jobs = 14;
  int failed_before = b.failed;
  int done_before = b.jobs_done;

  std::vector<int> load;
  for (int i = 0; i < load_jobs; ++i) {
    Scenario s;
    s.name = name + "_load";
    s.pt = b.rand_int(0, 3);
    s.bank = b.rand_int(0, 1);
    s.die = b.rand_int(0, 127);
    s.target = b.table_offsets(s.bank, s.pt, 1);
    for (int& t : s.tolerance) t = 0;
    int ctx = b.free_ctx(0);
    if (!b.check(ctx >= 0, "case " + name + " has a free context")) return;
    b.start_job(ctx, s);
    b.env[ctx].events.clear();
    load.push_back(ctx);
  }

  // Every decode of the load jobs' first steps, then their die results back to back
  uint64_t t = b.now + 2;
  for (int cw = 0; cw < 4; ++cw) {
    for (int ctx : load) {
      b.script_event(t++, ctx, kEvDecode, 0, 0,
                     b.decode_word(ctx, b.env[ctx].gen, 0, cw, false, b.env[ctx].step_offsets[0]));
    }
  }
  auto decodes_home = [&]() {
    for (int c : load) {
      if (b.decodes_on_way[c] > 0) return false;
    }
    return b.script.empty();
  };
  while (!decodes_home() && b.now < t + 2000) b.cycle(0);
  b.check(decodes_home(), "case " + name + ": the load jobs' decodes reached the policy");
  const uint64_t burst = b.now + 1;
  for (int i = 0; i < load_jobs; ++i) b.script_event(burst + i, load[i], kEvStep, 0, kDone, 0);
  b.record_exp_cycles = true;
  b.exp_cycles.clear();
  while (b.now < burst + 6) b.cycle(0);

  // The hit's result comes while stage 3 drains the die results
  Scenario hit = random_hit(b, name);
  int ctx = b.free_ctx(0);
  if (!b.check(ctx >= 0, "case " + name + " has a free context")) return;
  b.start_job(ctx, hit);
  const uint64_t result_cycle = b.now - 1;
  b.env[ctx].events.clear();
  for (int cw = 0; cw < 4; ++cw) {
    b.script_event(result_cycle + 2 + cw, ctx, kEvDecode, 0, 0,
                   b.decode_word(ctx, b.env[ctx].gen, 0, cw, false, b.env[ctx].step_offsets[0]));
  }
  b.script_event(burst + load_jobs + 2, ctx, kEvStep, 0, kDone, 0);
  b.run_until_idle(200000);
  b.record_exp_cycles = false;

  // Stage 3 wrote in every cycle from the result to the last decode taken
  const std::vector<uint64_t>& takes = b.script_decodes[ctx];
  bool ok = b.check(takes.size() == 4, "case " + name + ": the hit's four decodes were kept");
  uint64_t last_take = takes.empty() ? result_cycle : takes.back();
  int busy = 0;
  for (uint64_t c : b.exp_cycles) busy += c > result_cycle && c <= last_take;
  ok = b.check(busy == static_cast<int>(last_take - result_cycle),
               "case " + name + ": stage 3 wrote in each of the " +
                   std::to_string(last_take - result_cycle) + " cycles up to the last decode (" +
                   std::to_string(busy) + ")") &&
       ok;
  const ExpCmp& got = b.model.last[ctx];
  ok = b.check(got.status == kOk && got.method == kFirst && got.reads == 1 && got.update,
               "case " + name + ": the hit ends OK at its first read (status " +
                   std::to_string(got.status) + " method " + std::to_string(got.method) +
                   " reads " + std::to_string(got.reads) + ")") &&
       ok;
  ok = b.check(b.jobs_done == done_before + load_jobs + 1, "case " + name + ": every job completed") &&
       ok;
  b.settle_checks(name);
  ok = ok && b.failed == failed_before;
  std::printf("case %-34s %s\n", name.c_str(), ok ? "ok" : "FAILED");
}

// LOOKUP RESULTS PAST THE TABLE
// Lookup results name the first context past the record table, the one after
// it and the last context the field holds, while a hit on context 0 waits for
// its first decodes. Their low address bits are those of contexts 0, 1 and the
// last record, so a range check that lets one through writes over a live or a
// closed record. The strays take another generation than the hit, and decodes
// of that generation on the two idle contexts must be dropped as stale.
void run_past_table_cases(Bench& b) {
  b.set_ladder(false, false);
  b.backpressure = 0;
  const std::string name = "lookup_past_table";
  const int live = 0;
  const int idle[] = {1, table_contexts - 1};
  int failed_before = b.failed;
  int done_before = b.jobs_done;
  long stale_before = b.model.stale;
  bool ok = b.check(!b.env[live].active, "case " + name + ": context 0 is free");
  for (int c : idle) {
    ok = b.check(!b.env[c].active && !b.model.record[c].open,
                 "case " + name + ": context " + std::to_string(c) + " is free and closed") &&
         ok;
  }
  if (!ok) return;

  Scenario hit = random_hit(b, name);
  b.start_job(live, hit);
  b.env[live].events.clear();
  const int gen = b.env[live].gen;
  const int stray_gen = (gen + 8) & 0xF;

  // Strays on consecutive cycles, each followed by its first read's offsets
  for (int ctx : {table_contexts, table_contexts + 1, 511}) {
    b.top->result_valid = 1;
    b.top->result_ctx = ctx;
    b.top->result_gen = stray_gen;
    b.cycle(0);
    b.top->result_valid = 0;
    b.first_pending = true;
    b.first_pending_ctx = ctx;
    b.first_pending_offsets = zero_offsets();
  }

  // The hit's decodes and die result, then decodes of the strays' generation
  uint64_t t = b.now + 3;
  for (int cw = 0; cw < 4; ++cw) {
    b.script_event(t++, live, kEvDecode, 0, 0,
                   b.decode_word(live, gen, 0, cw, false, b.env[live].step_offsets[0]));
  }
  b.script_event(t++, live, kEvStep, 0, kDone, 0);
  for (int c : idle) {
    for (int cw = 0; cw < 4; ++cw) {
      b.script_event(t++, c, kEvDecode, 0, 0,
                     b.decode_word(c, stray_gen, 0, cw, false, zero_offsets()));
    }
  }
  b.run_until_idle(100000);

  const ExpCmp& got = b.model.last[live];
  ok = b.check(b.jobs_done == done_before + 1, "case " + name + ": the hit completed");
  ok = b.check(got.status == kOk && got.method == kFirst && got.reads == 1,
               "case " + name + ": the hit ends OK at its first read (status " +
                   std::to_string(got.status) + " method " + std::to_string(got.method) +
                   " reads " + std::to_string(got.reads) + ")") &&
       ok;
  ok = b.check(b.model.stale == stale_before + 8,
               "case " + name + ": the model drops the eight decodes of the idle contexts") &&
       ok;
  b.settle_checks(name);
  ok = ok && b.failed == failed_before;
  std::printf("case %-34s %s\n", name.c_str(), ok ? "ok" : "FAILED");
}

// RANDOM CONCURRENT JOBS
// Jobs of every kind start at random while others run.
void run_random(Bench& b, int total, uint64_t span) {
  int started = 0;
  uint64_t end = b.now + span;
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
        if (random_terms) b.random_term(s);
        int pick = b.rand_int(0, 9);
        if (s.hit && b.aux_rng() % 3 == 0) s.shift = b.random_shift(s.pt);
        if (pick == 0) {
          for (int l = 0; l < kLevels; ++l) s.target[l] = s.start[l] + s.shift[l];
        } else if (pick < 2) {
          s.target = s.start;
        } else if (pick < 4) {
          s.target = zero_offsets();
        } else {
          s.target = b.table_offsets(s.bank, s.pt, b.rand_int(1, 12));
        }
        // A wide zone level makes a target that no read reaches, and the
        // valley answers below take their offsets from it.
        if (random_terms) {
          for (int& t : s.target) t = std::max(-64, std::min(63, t));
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
        for (int i = b.rand_int(0, 3); i > 0; --i) {
          Offsets o = b.rand_int(0, 2) == 0 ? s.target : b.random_offsets(s.pt);
          s.valley.push_back({b.rand_int(0, 2), o, b.rand_int(0, 4) == 0});
        }
        s.soft_pass = b.rand_int(0, 15);
        s.grant_senses = 1 + static_cast<int>(b.aux_rng() % 5);
        s.soft_failed = b.rand_int(0, 3) == 0 ? b.rand_int(0, 15) : 0;
        s.soft_fault = b.rand_int(0, 9) == 0 ? b.rand_int(kTimeout, kTainted) : kDone;
        s.soft_lost = b.rand_int(0, 5) == 0;
        const int readouts[6] = {kReadoutAny, kReadoutAny, kReadoutAny, kReadoutAfterDie,
                                 kReadoutNever, kReadoutLate};
        s.readout = readouts[b.rand_int(0, 5)];
        const int xor_statuses[3] = {kOk, kUncorrectable, kBusError};
        s.xor_status = xor_statuses[b.rand_int(0, 2)];
        s.xor_grant = b.rand_int(0, 1);
        if (s.stop_step < 0 && b.rand_int(0, 4) == 0) {
          s.stop_phase = b.rand_int(kSpProposal, kSpXorHeld);
          s.stop_kind = b.rand_int(0, 1) ? kStopAbort : kStopDeadline;
          s.late_answer = b.rand_int(0, 1);
        }
        b.start_job(ctx, s);
        ++started;
      }
    }
    b.cycle(b.backpressure);
    b.release_done();
  }
  for (int i = 0; i < 100; ++i) b.cycle(b.backpressure);
}

// PREDICTION CLAMPS
// Bank 1 takes legal ranges that leave zero outside some levels, so its reads
// at the defaults move there. The expected offsets are written out by hand.
void run_prediction_clamp_cases(Bench& b) {
  const Tables saved = b.tables;
  struct Range {
    int level, min, max;
  };
  const Range ranges[] = {
      {2, 5, 30},     // page type 2, zero below the range
      {6, -40, -3},   // page type 2, zero above it
      {10, -20, 20},  // page type 2, zero inside
      {14, 0, 10},    // page type 2, zero at the minimum
      {3, -30, 30},   // page type 3, zero inside every range
      {7, -12, 25},
      {11, -1, 0},
      {0, 10, 40},    // page type 0, zero below
      {1, -50, -12},  // page type 1, zero above
  };
  for (const Range& r : ranges) {
    b.tables.level_min[1][r.level] = r.min;
    b.tables.level_max[1][r.level] = r.max;
    uint32_t w = (saved.level_word[1][r.level] & ~0x7F7F00u) | ((r.min & 0x7F) << 8) |
                 ((r.max & 0x7F) << 16);
    b.table_write(1, 0x5040 + 4 * r.level, w);
  }
  // Table step 1 of page type 2 clamps level 2 from 50 to 30
  auto write_step_word = [&](const Tables& t) {
    uint32_t d = 0;
    for (int i = 0; i < 4; ++i) d |= (t.retry[1][2][0][i] & 0x7F) << (8 * i);
    b.table_write(1, 0x4000 + 2 * 0x400, d);
  };
  b.tables.retry[1][2][0][2] = 50;
  write_step_word(b.tables);

  // Table steps of page type 2 in bank 1 that read a clamped value
  auto table_clamps = [&](int step) {
    long clamped = 0;
    for (int l = 0; l < kLevels; ++l) {
      if (b.tables.level_pt[1][l] != 2) continue;
      const int v = b.tables.retry[1][2][step - 1][l];
      if (v < b.tables.level_min[1][l] || v > b.tables.level_max[1][l]) clamped = 1;
    }
    return clamped;
  };

  Offsets defaults_pt2 = zero_offsets();
  defaults_pt2[2] = 5;
  defaults_pt2[6] = -3;
  Offsets zone = zero_offsets();
  zone[2] = 25;
  zone[6] = -10;
  zone[10] = 4;
  zone[14] = 7;

  auto base = [&](const std::string& name, int pt, int bank) {
    Scenario s;
    s.name = name;
    s.pt = pt;
    s.bank = bank;
    s.die = b.rand_int(0, 127);
    s.blkgen = b.rand_int(0, 255);
    s.hit = true;
    s.start = zone;
    for (int& t : s.tolerance) t = 0;
    return s;
  };
  // Runs one case and checks its counts, clamp bit and update
  auto run = [&](const Case& c, long want_pred, long want_clamps, bool want_clamp_bit,
                 const Offsets* want_update) {
    const long pred_before = b.pred_clamp_pulses;
    const long clamps_before = b.clamp_pulses;
    run_cases(b, {c});
    int ctx = -1;
    for (int i = 0; i < kCtxTotal; ++i) {
      if (b.env[i].active || b.env[i].sc.name != c.sc.name) continue;
      ctx = i;
    }
    const ExpCmp& got = b.model.last[ctx < 0 ? 0 : ctx];
    bool ok = b.check(ctx >= 0, "case " + c.sc.name + " found its context");
    const long pred = b.pred_clamp_pulses - pred_before;
    const long clamps = b.clamp_pulses - clamps_before;
    ok = b.check(pred == want_pred, "case " + c.sc.name + " prediction clamps " +
                                        std::to_string(pred) + ", intended " +
                                        std::to_string(want_pred)) && ok;
    ok = b.check(clamps == want_clamps, "case " + c.sc.name + " clamped table values " +
                                            std::to_string(clamps) + ", intended " +
                                            std::to_string(want_clamps)) && ok;
    ok = b.check(got.clamp == want_clamp_bit, "case " + c.sc.name + " clamp bit") && ok;
    if (want_update) {
      ok = b.check(got.update && got.offsets == *want_update,
                   "case " + c.sc.name + " update offsets " + offsets_text(got.offsets) +
                       ", intended " + offsets_text(*want_update)) && ok;
    }
    std::printf("case %-34s %s\n", (c.sc.name + " counts").c_str(), ok ? "ok" : "FAILED");
  };

  b.set_ladder(false, false);
  {
    Scenario s = base("defaults_clamped_pass", 2, 1);
    s.target = defaults_pt2;
    run({s, kOk, kDefault, true, 2}, 1, 0, false, &defaults_pt2);
  }
  {
    Scenario s = base("defaults_clamped_table_clamp", 2, 1);
    s.target = b.table_offsets(1, 2, 1);
    b.check(s.target[2] == 30, "table step 1 of page type 2 reads level 2 at its maximum");
    b.check(table_clamps(1) == 1, "table step 1 of page type 2 is clamped");
    run({s, kOk, kTable, true, 3}, 1, table_clamps(1), true, &s.target);
  }
  {
    Scenario s = base("defaults_zero_inside", 3, 1);
    s.start = zero_offsets();
    s.start[3] = 20;
    s.start[7] = -9;
    s.target = zero_offsets();
    run({s, kOk, kDefault, true, 2}, 0, 0, false, &s.target);
  }
  {
    Scenario s = base("defaults_other_bank", 2, 0);
    s.target = zero_offsets();
    run({s, kOk, kDefault, true, 2}, 0, 0, false, &s.target);
  }
  {
    // The first read of a miss comes clamped from the lookup, and a miss has no read at the defaults.
    Scenario s = base("miss_clamped_first", 2, 1);
    s.hit = false;
    s.start = zero_offsets();
    s.target = b.table_offsets(1, 2, 2);
    const long clamps = table_clamps(1) + table_clamps(2);
    run({s, kOk, kTable, true, 3}, 0, clamps, clamps > 0, &s.target);
  }
  {
    // The tainted read at the defaults is repeated from the array and not counted again.
    Scenario s = base("defaults_clamped_tainted", 2, 1);
    s.die_fault[1] = kTainted;
    s.target = defaults_pt2;
    run({s, kOk, kDefault, true}, 1, 0, false, &defaults_pt2);
  }
  {
    // The lookup clamped level 2 from 38 to 30, and the pass confirms the zone's own 28.
    Scenario s = base("confirm_after_clamp", 2, 1);
    s.start[2] = 28;
    s.shift[2] = 10;
    s.target = s.start;
    s.target[2] = 30;
    run({s, kOk, kFirst, true, 1}, 0, 0, false, &s.start);
  }
  {
    // An interpolated first read inside every range passes and confirms the zone.
    Scenario s = base("confirm_after_interp", 2, 1);
    s.shift[6] = -5;
    s.shift[14] = 2;
    s.target = s.start;
    s.target[6] = -15;
    s.target[14] = 9;
    run({s, kOk, kFirst, true, 1}, 0, 0, false, &s.start);
  }
  b.settle_checks("prediction clamp cases");

  // Random jobs on these ranges, page type 2 of bank 1 clamping at every read at the defaults
  const long pred_before = b.model.pred_clamps;
  b.set_ladder(true, true);
  run_random(b, 200, 600000);
  b.check(b.idle(), "random jobs with prediction clamps all finished");
  b.settle_checks("random with prediction clamps");
  std::printf("prediction clamps in random jobs %ld\n", b.model.pred_clamps - pred_before);
  b.check(b.model.pred_clamps > pred_before, "random jobs clamped reads at the defaults");
  b.set_ladder(false, false);

  for (const Range& r : ranges) b.table_write(1, 0x5040 + 4 * r.level, saved.level_word[1][r.level]);
  write_step_word(saved);
  b.tables = saved;
}

// TEMPERATURE TERM
// Bank 0 takes the full legal range on the levels of page type 0 and narrow
// ranges on those of page type 1. Every expected read and update is written
// out by hand.
void run_temperature_cases(Bench& b) {
  const Tables saved = b.tables;
  struct Range {
    int level, min, max;
  };
  const Range ranges[] = {
      {0, -64, 63}, {4, -64, 63}, {8, -64, 63}, {12, -64, 63},
      {1, 5, 30},   {5, -40, -3}, {9, -20, 20}, {13, 0, 10},
  };
  for (const Range& r : ranges) {
    b.tables.level_min[0][r.level] = r.min;
    b.tables.level_max[0][r.level] = r.max;
    uint32_t w = (saved.level_word[0][r.level] & ~0x7F7F00u) | ((r.min & 0x7F) << 8) |
                 ((r.max & 0x7F) << 16);
    b.table_write(0, 0x5040 + 4 * r.level, w);
  }
  // Table step 1 of page type 0 reads both ends of the range
  auto write_step = [&](const Tables& t) {
    for (int w = 0; w < 4; ++w) {
      uint32_t d = 0;
      for (int i = 0; i < 4; ++i) {
        const int l = 4 * w + i;
        if (l < kLevels) d |= (t.retry[0][0][0][l] & 0x7F) << (8 * i);
      }
      b.table_write(0, 0x4000 + w * 4, d);
    }
  };
  b.tables.retry[0][0][0][0] = -64;
  b.tables.retry[0][0][0][4] = 63;
  b.tables.retry[0][0][0][8] = -64;
  b.tables.retry[0][0][0][12] = 63;
  write_step(b.tables);
  Offsets step1 = zero_offsets();
  step1[0] = -64;
  step1[4] = 63;
  step1[8] = -64;
  step1[12] = 63;
  b.check(b.table_offsets(0, 0, 1) == step1, "table step 1 of page type 0 reads both range ends");

  auto levels = [](std::initializer_list<std::pair<int, int>> values) {
    Offsets o = zero_offsets();
    for (const auto& v : values) o[v.first] = v.second;
    return o;
  };
  auto base = [&](const std::string& name, int pt) {
    Scenario s;
    s.name = name;
    s.pt = pt;
    s.bank = 0;
    s.die = b.rand_int(0, 127);
    s.blkgen = b.rand_int(0, 255);
    s.hit = true;
    for (int& t : s.tolerance) t = 0;
    return s;
  };
  // Checks the counts and the update of a finished job
  auto judge = [&](const std::string& name, int ctx, long pred, long want_pred,
                   const Offsets& want_update) {
    const ExpCmp& got = b.model.last[ctx];
    bool ok = b.check(pred == want_pred, "case " + name + " prediction clamps " +
                                             std::to_string(pred) + ", intended " +
                                             std::to_string(want_pred));
    ok = b.check(got.update && got.offsets == want_update,
                 "case " + name + " update offsets " + offsets_text(got.offsets) + ", intended " +
                     offsets_text(want_update)) && ok;
    std::printf("case %-34s %s\n", (name + " counts").c_str(), ok ? "ok" : "FAILED");
  };
  auto run = [&](const Case& c, long want_pred, const Offsets& want_update) {
    const long pred_before = b.pred_clamp_pulses;
    run_cases(b, {c});
    int ctx = -1;
    for (int i = 0; i < kCtxTotal; ++i) {
      if (!b.env[i].active && b.env[i].sc.name == c.sc.name) ctx = i;
    }
    b.check(ctx >= 0, "case " + c.sc.name + " found its context");
    judge(c.sc.name, ctx < 0 ? 0 : ctx, b.pred_clamp_pulses - pred_before, want_pred, want_update);
  };

  b.set_ladder(false, false);
  {
    // The read at the defaults is the term itself, inside every range. The
    // update is zero on the page type and minus the term elsewhere.
    Scenario s = base("temp_defaults_term", 1);
    s.start = levels({{1, 20}, {5, -10}, {9, 3}, {13, 4}});
    s.term = levels({{1, 12}, {5, -20}, {9, -7}, {13, 3}, {0, 9}, {2, -5}, {14, 60}});
    s.target = levels({{1, 12}, {5, -20}, {9, -7}, {13, 3}});
    run({s, kOk, kDefault, true, 2}, 0, levels({{0, -9}, {2, 5}, {14, -60}}));
  }
  {
    // Two levels clamp at their maximum and two at their minimum, counted once
    Scenario s = base("temp_defaults_clamped", 1);
    s.start = levels({{1, -30}, {5, 30}, {9, 10}, {13, -60}});
    s.term = levels({{1, 45}, {5, -60}, {9, -64}, {13, 63}});
    s.target = levels({{1, 30}, {5, -40}, {9, -20}, {13, 10}});
    run({s, kOk, kDefault, true, 2}, 1, levels({{1, -15}, {5, 20}, {9, 44}, {13, -53}}));
  }
  {
    // A table step at both range ends less a term at both ends
    Scenario s = base("temp_update_extremes", 0);
    s.start = levels({{0, 10}, {4, 10}, {8, 10}, {12, 10}});
    s.term = levels({{0, 63}, {4, -64}, {8, -64}, {12, 63}});
    s.target = step1;
    run({s, kOk, kTable, true, 3}, 0, levels({{0, -127}, {4, 127}}));
  }
  {
    // A first-read pass confirms the 8-bit zone levels, term and clamp aside
    Scenario s = base("temp_confirm_wide", 0);
    s.start = levels({{0, -128}, {4, 127}, {8, -100}, {12, 90}, {3, 127}, {7, -128}});
    s.term = levels({{0, 5}, {4, -5}, {8, 20}, {12, -30}});
    s.target = levels({{0, -64}, {4, 63}, {8, -64}, {12, 60}});
    run({s, kOk, kFirst, true, 1}, 0, s.start);
  }
  {
    // Compensation off: the update is the table step as read
    Scenario s = base("temp_off_table", 0);
    s.start = levels({{0, 10}, {4, 10}, {8, 10}, {12, 10}});
    s.target = step1;
    run({s, kOk, kTable, true, 3}, 0, step1);
  }
  {
    // Compensation off on the narrow ranges: the defaults read zero clamped
    Scenario s = base("temp_off_defaults", 1);
    s.start = levels({{1, 20}, {5, -10}, {9, 3}, {13, 4}});
    s.target = levels({{1, 5}, {5, -3}});
    run({s, kOk, kDefault, true, 2}, 1, levels({{1, 5}, {5, -3}}));
  }
  b.settle_checks("temperature cases");

  // Two jobs with different terms, started together, whose steps and
  // decodes interleave. Each reads its own term at the defaults and takes
  // it off the same table step.
  {
    b.backpressure = 10;
    Scenario warm = base("temp_pair_warm", 0);
    warm.start = levels({{0, 5}, {4, 5}, {8, 5}, {12, 5}});
    warm.term = levels({{0, 20}, {4, 20}, {8, 20}, {12, 20}});
    warm.target = step1;
    Scenario cold = base("temp_pair_cold", 0);
    cold.start = warm.start;
    cold.term = levels({{0, -15}, {4, -15}, {8, -15}, {12, -15}});
    cold.target = step1;
    const long pred_before = b.pred_clamp_pulses;
    const int done_before = b.jobs_done;
    const int warm_ctx = b.free_ctx(0);
    b.start_job(warm_ctx, warm);
    const int cold_ctx = b.free_ctx(0);
    b.start_job(cold_ctx, cold);
    b.run_until_idle(200000);
    b.check(b.jobs_done == done_before + 2, "case temp_pair both completed");
    b.check(b.model.last[warm_ctx].method == kTable && b.model.last[cold_ctx].method == kTable,
            "case temp_pair both passed at the table step");
    const long pred = b.pred_clamp_pulses - pred_before;
    judge("temp_pair_warm", warm_ctx, pred, 0, levels({{0, -84}, {4, 43}, {8, -84}, {12, 43}}));
    judge("temp_pair_cold", cold_ctx, pred, 0, levels({{0, -49}, {4, 78}, {8, -49}, {12, 78}}));
    b.settle_checks("temperature pair");
  }

  // Random jobs with a term of their own and wide zone levels
  b.set_ladder(true, true);
  const long term_defaults = b.model.term_defaults;
  const long term_updates = b.model.term_updates;
  random_terms = true;
  run_random(b, 200, 600000);
  random_terms = false;
  b.check(b.idle(), "random jobs with temperature terms all finished");
  b.settle_checks("random with temperature terms");
  std::printf("random jobs with terms: reads at the defaults %ld, updates less a term %ld\n",
              b.model.term_defaults - term_defaults, b.model.term_updates - term_updates);
  b.check(b.model.term_defaults > term_defaults, "random jobs read at the defaults at a term");
  b.check(b.model.term_updates > term_updates, "random jobs took a term off an update");
  b.set_ladder(false, false);

  for (const Range& r : ranges) b.table_write(0, 0x5040 + 4 * r.level, saved.level_word[0][r.level]);
  write_step(saved);
  b.tables = saved;
}

}  // namespace

int main(int argc, char** argv) {
  uint32_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    std::string a = argv[i];
    if (a.rfind("+seed=", 0) == 0) seed = static_cast<uint32_t>(std::stoul(a.substr(6)));
    if (a.rfind("+contexts=", 0) == 0) ctx_limit = std::min(kCtxTotal, std::stoi(a.substr(10)));
    if (a == "+nosoft") soft_enabled = false;
    if (a == "+noxor") xor_enabled = false;
    if (a.rfind("+case=", 0) == 0) case_filter = a.substr(6);
  }
  if (!xor_enabled) table_contexts = kMemberFirst;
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
  for (Case& c : cases) c.sc.member = 0;
  run_cases(b, cases);
  b.settle_checks("directed");
  run_cases(b, ladder_cases(b));
  b.settle_checks("ladder");
  if (!case_filter.empty()) {
    std::printf("steps with a syndrome-only codeword %ld\n", b.syn_steps);
    return b.finish();
  }

  // Case intents against the model, so a model fault cannot hide a design fault
  for (int s : {kOk, kUncorrectable, kErased, kProgInt, kAborted, kOpTimeout, kOpError, kDeadline}) {
    b.check(b.status_seen[s] > 0, "directed status covered " + std::to_string(s));
  }
  for (int m : {kFirst, kDefault, kTable, kValley}) {
    b.check(b.method_seen[m] > 0, "directed method covered " + std::to_string(m));
  }
  if (soft_enabled && xor_enabled) {
    for (int m : {kSoft, kXor}) {
      b.check(b.method_seen[m] > 0, "directed method covered " + std::to_string(m));
    }
    b.check(b.status_seen[kBusError] > 0, "directed status covered 8");
    for (int k : {kAsk, kRelease, kRefine}) {
      b.check(b.sreq_seen[k] > 0, "soft request kind covered " + std::to_string(k));
    }
    for (int k : {kXorStart, kXorAbort}) {
      b.check(b.xreq_seen[k] > 0, "XOR request kind covered " + std::to_string(k));
    }
  }
  if (!soft_enabled) b.check(b.sreq_seen.empty(), "no soft request in this build");
  if (!xor_enabled) b.check(b.xreq_seen.empty(), "no XOR request in this build");
  for (int k : {kRecStep, kRecStart, kRecProbe}) {
    b.check(b.records_seen[k] > 0, "valley record kind covered " + std::to_string(k));
  }

  // LENGTH ABOVE THE TABLE
  // Firmware can store a length up to 63, and the table holds 48 steps.
  b.model.budget = 63;
  b.top->cfg_step_budget = 63;
  {
    const int saved = b.tables.length[0][2];
    b.tables.length[0][2] = 60;
    b.table_write(0, 0x5000 + 4 * 2, 60);
    Scenario s;
    s.name = "length_above_table";
    s.pt = 2;
    s.bank = 0;
    s.target = b.table_offsets(0, 2, kSteps);
    for (int& t : s.tolerance) t = 0;
    b.backpressure = 0;
    int ctx = b.free_ctx(0);
    b.start_job(ctx, s);
    b.run_until_idle(400000);
    b.check(b.model.last[ctx].status == kOk && b.model.last[ctx].step == kSteps,
            "case length_above_table passes at the last table step");
    b.tables.length[0][2] = saved;
    b.table_write(0, 0x5000 + 4 * 2, saved);
  }
  b.settle_checks("length above table");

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
    int ctx = b.free_ctx(0);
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
    int ctx = b.free_ctx(0);
    b.start_job(ctx, s);
    b.run_until_idle(100000);
    int method = xor_enabled ? kXor : soft_enabled ? kSoft : kFirst;
    b.check(b.model.last[ctx].status == kUncorrectable && b.model.last[ctx].method == method,
            "case budget_zero ends uncorrectable after the first read");
  }
  b.settle_checks("budget zero");

  // RANDOM CONCURRENT JOBS
  b.model.budget = 8;
  b.top->cfg_step_budget = 8;
  b.backpressure = 30;
  b.set_ladder(true, true);
  const long confirms_before = b.model.confirms_moved;
  run_random(b, 600, 1500000);
  b.check(b.idle(), "random jobs all finished");
  b.check(b.jobs_done == b.jobs_started, "one completion per started job");
  b.settle_checks("random");
  b.check(b.soft_ready_seen == 0, "soft port never ready in a build without it");

  std::printf(
      "jobs %d, updates %d, removed %d, not queued %d, waiting %d, clamps %ld, stale %ld, "
      "untrusted %ld, copies %d\n",
      b.jobs_done, b.updates, b.removed_answers, b.not_queued_answers, b.waiting_removals, b.clamp_pulses,
      b.stale_pulses, b.untrusted_pulses, b.burst_copies);
  std::printf("sense wait timeouts %ld, drains %ld, races won by READOUT %d, by the timeout %d\n",
              b.model.sense_timeouts, b.model.drains, b.races_readout_first, b.races_timer_first);
  std::printf("valley records of a step with a lost decode %ld\n", b.model.records_missing);
  std::printf("steps with a syndrome-only codeword %ld, soft steps repeated %ld\n", b.syn_steps,
              b.model.soft_repeats);
  b.check(b.syn_steps > 0, "a step decoded a codeword syndrome-only");
  b.check(b.model.records_missing > 0, "a valley record came from a step with a lost decode");
  std::printf("searches after a pass %ld, searches cut after every codeword passed %ld\n",
              b.model.pass_searches, b.model.search_cuts);
  b.check(b.model.pass_searches > 0, "a search started after a pass at the defaults or a table step");
  b.check(b.model.search_cuts > 0, "a search ended early after every codeword had passed");
  const long confirms = b.model.confirms_moved - confirms_before;
  std::printf("first-read passes after a corrected read %ld\n", confirms);
  b.check(confirms > 0, "a corrected first read passed and confirmed its entry");
  if (soft_enabled) {
    b.check(b.model.sense_timeouts > 0, "a soft step ended at its sense wait timeout");
    b.check(b.model.drains > 0, "a job moved on from a drain after its sense wait timeout");
    b.check(b.model.soft_repeats > 0, "a tainted soft step was repeated");
    b.check(b.races_readout_first > 0 && b.races_timer_first > 0,
            "READOUT and its timeout each went first in a race");
  }
  for (auto& s : b.status_seen) std::printf("status %d: %d\n", s.first, s.second);
  for (auto& m : b.method_seen) std::printf("method %d: %d\n", m.first, m.second);

  // GRANT SENSE COUNTS
  b.backpressure = 20;
  run_sense_cases(b);
  b.settle_checks("grant sense counts");

  // FIRST STEP UNDER STAGE 3 LOAD
  run_first_open_cases(b);

  // PREDICTION CLAMPS
  run_prediction_clamp_cases(b);

  // TEMPERATURE TERM
  run_temperature_cases(b);

  // RESET BETWEEN TWO JOBS OF ONE CONTEXT AND ONE GENERATION
  // The first job's last event is the last one the policy takes before the
  // reset. The second job reuses its context and generation, so a job state
  // word left from before the reset would be read as the second job's own.
  b.set_ladder(false, false);
  b.backpressure = 0;
  {
    Scenario s;
    s.name = "reset_between_jobs";
    s.pt = 1;
    s.bank = 1;
    s.target = b.table_offsets(1, 1, 2);
    for (int& t : s.tolerance) t = 0;
    int ctx = b.free_ctx(0);
    int gen = (b.env[ctx].gen + 1) & 0xF;
    int done_before = b.jobs_done;
    b.start_job(ctx, s);
    b.run_until_idle(100000);
    ExpCmp first = b.model.last[ctx];
    b.check(b.jobs_done == done_before + 1, "case reset_between_jobs: first job completed");
    b.settle_checks("before reset");

    b.reset();
    b.load_tables();
    s.target = b.table_offsets(1, 1, 2);
    b.env[ctx].gen = (gen + 15) & 0xF;
    b.start_job(ctx, s);
    b.check(b.env[ctx].gen == gen, "case reset_between_jobs: second job has the first one's generation");
    b.run_until_idle(100000);
    const ExpCmp& second = b.model.last[ctx];
    bool ok = b.check(b.jobs_done == done_before + 2, "case reset_between_jobs: second job completed");
    ok = b.check(first.status == kOk && second.status == kOk && second.method == first.method &&
                     second.step == first.step,
                 "case reset_between_jobs: both jobs end alike (method " +
                     std::to_string(second.method) + " step " + std::to_string(second.step) + ")") &&
         ok;
    b.settle_checks("after reset");
    std::printf("case %-34s %s\n", s.name.c_str(), ok ? "ok" : "FAILED");
  }

  // LOOKUP RESULTS PAST THE TABLE
  run_past_table_cases(b);
  return b.finish();
}
