#include "prediction_bench.h"

namespace rrm_dv {

namespace prediction {

namespace {

// A wordline of zone 0's lower half for each weight that the geometry reaches there
std::map<int, unsigned> lowerEdgeWordlines(const Geometry& g) {
  std::map<int, unsigned> found;
  for (int w = centreOf(g, 0) - 1; w >= 0; --w) {
    const Weight weight = weightOf(g, w);
    if (weight.extrapolate && weight.neighbour == 1 && !found.count(weight.t)) found[weight.t] = unsigned(w);
  }
  return found;
}

// Steps whose differences n - z round a half at some weight: +-8 at odd t, +-4 at t of 2
// modulo 4, +-2 at t of 4 modulo 8 and +-1 at t = 8
const std::vector<int> kHalfSteps = {8, -8, 4, -4, 2, -2, 1, -1};

// EXTRAPOLATED FIRST READS
// Zones of 16 wordlines (centres 7, 23, 39 and 55) give weights 1 to 7 in the lower half of
// zone 0, 1 to 8 in the upper half of zone 3 and 9 to 15 past WL_LAST. A zone 0 of 64
// wordlines beside a zone 1 of one wordline gives 1 to 15 in the lower half of zone 0. Eight
// dies on each side carry entry pairs whose differences round a half of each sign at every
// weight. Then an empty zone beside the read, the nearest pair of centres (D = 1), neighbours
// that do not qualify, and the same reads with the edge bit clear and with interpolation off.
TestResult testEdgeOffsets(uint64_t seed) {
  TopEnv env(edgeOptions(seed));
  Bench b(env);
  if (!b.bringUp(Geometry())) return edgeFinish(b, false, "bring-up");
  const unsigned pt = unsigned(seed % 4);
  const std::vector<unsigned>& levels = b.levels(pt);
  const unsigned first_die = 4 * unsigned(seed % 20);
  auto die = [&](unsigned i) { return (first_die + i) % 128; };
  auto block = [&](unsigned i) { return 1200 + 41 * i + unsigned(seed % 60); };

  // entries: dies 0 to 7 in zones 0 and 1, dies 8 to 15 in zones 2 and 3, die 16 in every zone
  std::vector<Lesson> lessons;
  for (unsigned i = 0; i < 8; ++i) {
    const LevelOffsets edge_zone = ramp(levels, -21 + 5 * int(i), 3);
    const LevelOffsets step = cycled(levels, kHalfSteps, i);
    lessons.push_back({die(i), block(i), 0, pt, edge_zone, 1});
    lessons.push_back({die(i), block(i), 1, pt, plus(levels, edge_zone, step), 1});
    lessons.push_back({die(8 + i), block(8 + i), 3, pt, edge_zone, 1});
    lessons.push_back({die(8 + i), block(8 + i), 2, pt, plus(levels, edge_zone, step), 1});
  }
  for (unsigned z = 0; z < 4; ++z) lessons.push_back({die(16), block(16), z, pt, ramp(levels, -30 + 17 * int(z), 2), 1});
  lessons.push_back({die(17), block(17), 0, pt, ramp(levels, 12, -1), 1});
  lessons.push_back({die(18), block(18), 0, pt, ramp(levels, 12, -1), 1});
  lessons.push_back({die(18), block(18), 1, pt, ramp(levels, 30, 1), 0});
  lessons.push_back({die(19), block(19), 3, pt, ramp(levels, -12, 1), 0});
  lessons.push_back({die(19), block(19), 2, pt, ramp(levels, 22, 1), 1});
  lessons.push_back({die(20), block(20), 0, pt, ramp(levels, 5, 2), 1});
  lessons.push_back({die(20), block(20), 1, (pt + 1) % 4, ramp(b.levels((pt + 1) % 4), 30, -2), 1});
  bool ok = b.teach(lessons);
  bool built = ok;

  // weights 1 to 15 on both sides
  for (unsigned i = 0; i < 8 && ok; ++i) {
    for (unsigned w = 0; w < 7; ++w) {
      built &= b.plan(b.send(die(i), block(i), w, pt, "lower half of zone 0"), "extrapolated from above");
    }
    for (unsigned w = 56; w <= 70; ++w) {
      built &= b.plan(b.send(die(8 + i), block(8 + i), w, pt, w > 63 ? "past WL_LAST" : "upper half of zone 3"),
                      "extrapolated from below");
    }
    built &= b.plan(b.send(die(8 + i), block(8 + i), pick(env, 71, 1023), pt, "far past WL_LAST"),
                    "extrapolated from below");
  }
  built &= b.plan(b.send(die(16), block(16), 7, pt, "centre of zone 0"), "none");
  built &= b.plan(b.send(die(16), block(16), 55, pt, "centre of zone 3"), "none");
  built &= b.plan(b.send(die(16), block(16), pick(env, 8, 15), pt, "upper half of zone 0"), "upper", true);
  built &= b.plan(b.send(die(16), block(16), pick(env, 48, 54), pt, "lower half of zone 3"), "lower", true);
  built &= b.plan(b.send(die(17), block(17), pick(env, 0, 6), pt, "no entry above"), "neighbour missing");
  built &= b.plan(b.send(die(18), block(18), pick(env, 0, 6), pt, "entry above below min_conf"), "neighbour confidence");
  built &= b.plan(b.send(die(19), block(19), pick(env, 56, 63), pt, "zone below min_conf"), "zone confidence");
  built &= b.plan(b.send(die(20), block(20), pick(env, 0, 6), pt, "entry above of another page type"),
                  "neighbour page type");
  ok &= b.drain();

  // zone 0 of 64 wordlines beside zone 1 of one: weights up to 15 below
  const Geometry long_zone = shaped({64, 65, 80}, 127);
  ok &= b.writeGeometry(long_zone);
  const std::map<int, unsigned> lower = lowerEdgeWordlines(long_zone);
  for (unsigned i = 0; i < 8 && ok; ++i) {
    for (const auto& entry : lower) {
      if (entry.first == 0) continue;
      built &= b.plan(b.send(die(i), block(i), entry.second, pt, "long zone 0"), "extrapolated from above");
    }
  }
  ok &= b.drain();

  // an empty zone on the read's side: zone 0, zone 1, zone 3
  ok &= b.writeGeometry(shaped({0, 32, 48}, 63));
  built &= b.plan(b.send(die(16), block(16), pick(env, 0, 10), pt, "toward an empty zone 0"), "extrapolated from above",
                  true);
  built &= b.plan(b.send(die(16), block(16), pick(env, 20, 31), pt, "away from an empty zone 0"), "upper", true);
  ok &= b.drain();
  ok &= b.writeGeometry(shaped({32, 32, 48}, 63));
  built &= b.plan(b.send(die(16), block(16), pick(env, 32, 38), pt, "toward an empty zone 1"), "extrapolated from above",
                  true);
  built &= b.plan(b.send(die(16), block(16), pick(env, 16, 31), pt, "zone 0 toward an empty zone 1"), "none");
  ok &= b.drain();
  ok &= b.writeGeometry(shaped({16, 32, 48}, 40));
  built &= b.plan(b.send(die(16), block(16), pick(env, 40, 47), pt, "toward an empty zone 3"), "extrapolated from below",
                  true);
  built &= b.plan(b.send(die(16), block(16), pick(env, 48, 63), pt, "in an empty zone 3"), "none");
  ok &= b.drain();

  // the nearest centres: zone 2 is wordline 48 and zone 3 is 49 and 50, so D = 1 and t = 15
  ok &= b.writeGeometry(shaped({16, 48, 49}, 50));
  const unsigned nearest = b.send(die(16), block(16), 50, pt, "D of 1");
  built &= b.plan(nearest, "extrapolated from below", true) && b.planned(nearest).t == 15;
  built &= b.plan(b.send(die(16), block(16), pick(env, 51, 200), pt, "D of 1 past WL_LAST"), "extrapolated from below",
                  true);
  built &= b.plan(b.send(die(16), block(16), 49, pt, "centre of a zone of two"), "none");
  ok &= b.drain();

  // edge clear: the outer halves are flat and interpolation is kept
  ok &= b.writeGeometry(Geometry());
  b.writeInterp(true, false, 2);
  for (unsigned i = 0; i < 8 && ok; i += 3) {
    built &= b.plan(b.send(die(i), block(i), pick(env, 0, 6), pt, "lower half of zone 0, edge clear"), "none");
    built &= b.plan(b.send(die(8 + i), block(8 + i), pick(env, 56, 300), pt, "upper half of zone 3, edge clear"),
                    "none");
  }
  built &= b.plan(b.send(die(16), block(16), pick(env, 8, 15), pt, "upper half of zone 0, edge clear"), "upper", true);
  built &= b.plan(b.send(die(16), block(16), pick(env, 48, 54), pt, "lower half of zone 3, edge clear"), "lower", true);
  ok &= b.drain();
  b.writeInterp(false, true, 2);
  built &= b.plan(b.send(die(1), block(1), pick(env, 0, 6), pt, "edge without enable"), "none");
  built &= b.plan(b.send(die(9), block(9), pick(env, 56, 300), pt, "edge without enable"), "none");
  built &= b.plan(b.send(die(16), block(16), pick(env, 8, 15), pt, "edge without enable"), "none");
  ok &= b.drain();

  // every weight on both sides
  for (const char* reason : {"extrapolated from above", "extrapolated from below"}) {
    for (int t = 1; t <= 15; ++t) {
      if (!b.weights[reason].count(t)) {
        env.error(std::string("test bug: no read ") + reason + " at t = " + std::to_string(t));
        built = false;
      }
    }
  }
  ok &= b.checkPredictionClamps("edge offsets");
  return edgeFinish(b, ok && built, "page type " + std::to_string(pt));
}

// CLAMP OF PREDICTED READS
// Entries are taught under the full range. Flat, interpolated and extrapolated hits are then
// read under that range (an extrapolation past the 7-bit range), under a narrowed range after
// a commit, and under a range that excludes zero, where a miss and the read at the defaults
// after a failed hit are clamped too. Every section checks COUNTER 26, COUNTER 11, the event
// queue and the event interrupt. A table value outside the range in the same test still sets
// the completion's clamp bit, raises its event and counts in COUNTER 11.
TestResult testEdgeClamp(uint64_t seed) {
  EnvOptions o = edgeOptions(seed);
  o.req_gap = 0;
  TopEnv env(o);
  Bench b(env);
  if (!b.bringUp(Geometry())) return edgeFinish(b, false, "bring-up");
  env.apbWrite(reg::kIrqEnable, kEventIrq);
  const unsigned pt = unsigned(seed % 4);
  const unsigned wide_pt = 3;
  const std::vector<unsigned>& levels = b.levels(pt);
  const std::vector<unsigned>& wide_levels = b.levels(wide_pt);
  const unsigned first_die = 3 * unsigned(seed % 30);
  auto die = [&](unsigned i) { return (first_die + i) % 128; };
  auto block = [&](unsigned i) { return 2100 + 13 * i + unsigned(seed % 90); };

  const LevelOffsets high = ramp(levels, 45, 2), low = ramp(levels, -50, -1);
  const LevelOffsets spread = ramp(wide_levels, -50, 14);  // -50 to 48 over eight levels
  const LevelOffsets inside = alternating(levels, 20, -20);  // inside the ranges that exclude zero
  std::vector<Lesson> lessons = {{die(0), block(0), 1, pt, high, 1},
                                 {die(1), block(1), 1, pt, low, 1},
                                 {die(2), block(2), 2, pt, ramp(levels, 25, 1), 1},
                                 {die(2), block(2), 3, pt, ramp(levels, 45, 2), 1},
                                 {die(3), block(3), 0, pt, ramp(levels, -55, -1), 1},
                                 {die(3), block(3), 1, pt, ramp(levels, 2, 1), 1},
                                 {die(4), block(4), 1, wide_pt, spread, 1},
                                 {die(5), block(5), 1, pt, inside, 1},
                                 {die(6), block(6), 0, pt, ramp(levels, -64, 0), 1},
                                 {die(6), block(6), 1, pt, ramp(levels, 63, 0), 1}};
  for (unsigned i = 1; i < 24; i += 2) lessons.push_back({die(20 + i), block(20), 1, pt, inside, 0});
  for (unsigned i = 0; i < 12; ++i) lessons.push_back({die(50 + i), block(50), 2, pt, high, 0});
  lessons.push_back({die(70), block(70), 1, pt, inside, 0});
  lessons.push_back({die(71), block(71), 1, pt, inside, 0});
  bool ok = b.teach(lessons);
  bool built = ok;
  uint32_t clamp_count = counter(env, kCntClamp);
  auto section = [&](const std::string& label, bool table_clamps_expected) {
    ok &= b.drain();
    ok &= b.checkPredictionClamps(label);
    const uint32_t count = counter(env, kCntClamp);
    if (count - clamp_count != b.table_clamps) {
      env.error(label + ": COUNTER 11 moved by " + std::to_string(count - clamp_count) + ", expected " +
                std::to_string(b.table_clamps));
    }
    if ((b.table_clamps != 0) != table_clamps_expected) built = false;
    clamp_count = count;
    b.table_clamps = 0;
    const uint32_t status = env.readRegister(reg::kIrqStatus);
    if (((status & kEventIrq) != 0) != table_clamps_expected || env.irq() != table_clamps_expected) {
      env.error(label + ": event interrupt " + ((status & kEventIrq) ? "set" : "clear"));
    }
    ok &= b.checkEvents(label);
    env.apbWrite(reg::kIrqStatus, kEventIrq);
    env.apbDrain();
  };

  // full range: extrapolations past the 7-bit range, entries 127 apart
  built &= b.plan(b.send(die(2), block(2), pick(env, 70, 90), pt, "past +63 above zone 3"), "extrapolated from below",
                  true);
  built &= b.plan(b.send(die(3), block(3), pick(env, 0, 2), pt, "past -64 below zone 0"), "extrapolated from above",
                  true);
  built &= b.plan(b.send(die(6), block(6), pick(env, 0, 3), pt, "127 apart below zone 0"), "extrapolated from above",
                  true);
  built &= b.plan(b.send(die(6), block(6), pick(env, 8, 15), pt, "127 apart above zone 0"), "upper", true);
  section("full range", false);
  const uint64_t full_range_clamps = b.prediction_clamps;

  // narrowed to -20 to 30 by a commit: flat, interpolated and extrapolated hits at both ends
  ok &= b.commit(uniformRanges(-20, 30));
  built &= b.plan(b.send(die(0), block(0), 23, pt, "flat hit above the range"), "none");
  built &= b.plan(b.send(die(1), block(1), 23, pt, "flat hit below the range"), "none");
  built &= b.plan(b.send(die(4), block(4), 23, wide_pt, "flat hit past both ends"), "none");
  built &= b.plan(b.send(die(2), block(2), pick(env, 44, 47), pt, "interpolated above the range"), "upper", true);
  built &= b.plan(b.send(die(2), block(2), pick(env, 56, 63), pt, "extrapolated above the range"),
                  "extrapolated from below", true);
  built &= b.plan(b.send(die(3), block(3), pick(env, 0, 6), pt, "extrapolated below the range"),
                  "extrapolated from above", true);
  section("narrowed range", false);

  // zero outside the range: a miss, and a hit that passes at the clamped defaults
  Ranges off_zero;
  for (size_t i = 0; i < kQlcLevels; ++i) off_zero[i] = i % 2 ? Range{-40, -5} : Range{5, 40};
  ok &= b.commit(off_zero);
  const unsigned off_zero_bank = env.model.active_bank;
  b.send(die(7), block(7), pick(env, 0, 63), pt, "miss");
  b.exact[{die(5), block(5), 23, pt}] = b.wire(pt, b.clampSmall(LevelOffsets{}, pt, off_zero_bank));
  const unsigned defaults = b.send(die(5), block(5), 23, pt, "hit failing to the defaults");
  ok &= b.drain();
  ok &= expectCompletion(env, defaults, kOk, kMethodDefault);
  b.exact.clear();
  section("zero outside the range", false);

  // a table value outside the range next to prediction clamps
  // one level out of range, so that the job clamps one table value at one step
  LevelOffsets out_of_range = alternating(levels, 20, -20);
  out_of_range[levels.front()] = int8_t(levels.front() % 2 ? -60 : 60);
  ok &= b.commit(off_zero, {{pt, {alternating(levels, 30, -30), out_of_range}}});
  const unsigned table_bank = env.model.active_bank;
  b.exact[{die(8), block(8), 30, pt}] = b.wire(pt, b.clampSmall(out_of_range, pt, table_bank));
  const unsigned table_tag = b.send(die(8), block(8), 30, pt, "table value clamped", seed % 2 == 0);
  b.send(die(0), block(0), 23, pt, "flat hit beside the table clamp");
  ok &= b.drain();
  ok &= expectCompletion(env, table_tag, kOk, kMethodTable);
  b.exact.clear();
  section("table clamp", true);

  // COUNTER 26 clears on write
  env.apbWrite(uint16_t(reg::kCounterBase + 4 * kCntPredClamp), 0, b.refusal("COUNTER 26 write"));
  env.apbDrain();
  b.prediction_clamps = 0;
  env.model.prediction_clamps = 0;
  env.model.prediction_clamps_open = 0;
  ok &= b.checkPredictionClamps("after the clear");

  // many reads at once so that first reads and reads at the defaults meet in one cycle
  for (unsigned i = 0; i < 24 && ok; ++i) {
    const unsigned d = die(20 + i);
    if (i % 2) {
      b.exact[{d, block(20), 30, pt}] = b.wire(pt, b.clampSmall(LevelOffsets{}, pt, table_bank));
      b.send(d, block(20), 30, pt, "hit to the defaults");
    } else {
      b.send(d, block(20), 30, pt, "miss among hits");
    }
  }
  ok &= b.drain();
  b.exact.clear();
  section("crowd", false);
  const uint64_t crowd_clamps = b.prediction_clamps;

  // a commit among requests taken on consecutive cycles: a job clamps to the bank it bound
  // to, although its lookup runs after the commit
  ok &= b.commit(uniformRanges(-20, 30));
  b.queue(uniformRanges(-30, 10));
  ok &= env.apbDrain(200000);
  std::vector<unsigned> racing;
  for (unsigned i = 0; i < 12; ++i) racing.push_back(b.send(die(50 + i), block(50), 39, pt, "flat hit around a commit"));
  env.run(3);
  uint64_t access = 0;
  env.apbWrite(reg::kBank, 1, [&](bool slverr) {
    access = env.cycle();
    if (slverr) env.error("commit among requests refused");
  });
  ok &= env.runUntil([&] { return env.pendingRequests() == 0 && env.apbIdle(); }, 20000, "requests and commit taken");
  std::set<int64_t> offsets;
  for (unsigned tag : racing) {
    b.meetCommit(tag, access);
    offsets.insert(int64_t(env.accept_cycle[tag]) - int64_t(access));
  }
  for (int64_t k = -3; k <= 3; ++k) {
    if (!offsets.count(k)) {
      env.error("no read taken " + std::to_string(k) + " cycles after the commit");
      built = false;
    }
  }
  section("commit among requests", false);

  // a die-invalidate repeats an extrapolated, clamped first read at the same offsets, and
  // COUNTER 26 counts it once
  for (unsigned type : {unsigned(kOpSetOffsets), unsigned(kOpRead)}) {
    b.invalidate(die(3));
    const size_t from = env.ops.size();
    const unsigned w = pick(env, 0, 6);
    const unsigned tag = b.send(die(3), block(3), w, pt, type == kOpRead ? "READ repeated" : "SET_OFFSETS repeated");
    built &= b.plan(tag, "extrapolated from above", true);
    const bool seen = b.taintAt(tag, die(3), type, from);
    const uint64_t accepted = env.accept_cycle[tag];
    bool clamped = false;
    const LevelOffsets expected =
        b.wire(pt, b.firstOffsets(b.planned(tag), pt, env.model.active_bank, &clamped));
    built &= clamped;
    ok &= seen && b.drain();
    unsigned repeated = 0;
    for (size_t i = from; i < env.ops.size(); ++i) repeated += env.ops[i].header.ctx == tag && env.ops[i].header.type == kOpRead;
    if (repeated < 2 && type == kOpRead) built = false;
    for (const LevelOffsets& read : b.readsSince({die(3), block(3), w, pt}, accepted)) {
      if (!b.same(read, expected, pt)) {
        env.error("a read of the repeated first step is at " + b.text(read, pt) + ", expected " + b.text(expected, pt));
      }
    }
  }
  section("repeated first reads", false);

  // a read at the defaults repeated by a die-invalidate counts once
  ok &= b.commit(off_zero);
  const LevelOffsets zero_clamped = b.clampSmall(LevelOffsets{}, pt, env.model.active_bank);
  b.exact[{die(70), block(70), 23, pt}] = b.wire(pt, zero_clamped);
  auto opsOf = [&](unsigned tag, unsigned type, size_t from) { return b.opsOf(tag, type, from); };
  size_t from = env.ops.size();
  const unsigned repeat = b.send(die(70), block(70), 23, pt, "read at the defaults repeated");
  built &= b.plan(repeat, "none");
  const bool second_read = env.runUntil([&] { return opsOf(repeat, kOpRead, from) >= 2; }, 20000, "READ at the defaults");
  env.hold_status = true;
  b.invalidate(die(70), int(repeat));
  env.run(100);
  env.hold_status = false;
  const uint64_t repeat_accept = env.accept_cycle[repeat];
  ok &= second_read && b.drain();
  ok &= expectCompletion(env, repeat, kOk, kMethodDefault);
  if (opsOf(repeat, kOpRead, from) < 3) built = false;
  const std::vector<LevelOffsets> repeat_reads = b.readsSince({die(70), block(70), 23, pt}, repeat_accept);
  for (size_t i = 1; i < repeat_reads.size(); ++i) {
    if (!b.same(repeat_reads[i], b.wire(pt, zero_clamped), pt)) {
      env.error("a repeated read at the defaults is at " + b.text(repeat_reads[i], pt));
    }
  }
  b.exact.clear();

  // a step at the defaults aborted while it waits for its die has been counted
  b.exact[{die(71), block(71), 23, pt}] = b.wire(pt, alternating(levels, 33, -33));
  from = env.ops.size();
  const unsigned waiting = b.send(die(71), block(71), 23, pt, "read at the defaults aborted");
  built &= b.plan(waiting, "none");
  ok &= env.runUntil([&] { return opsOf(waiting, kOpDataOut, from) >= 1; }, 20000, "first DATA_OUT");
  const size_t before_holder = env.ops.size();
  const unsigned holder = b.send(die(71), block(71) + 1, 30, pt, "background read holding the die", false);
  ok &= env.runUntil([&] { return opsOf(holder, kOpSetOffsets, before_holder) + opsOf(holder, kOpRead, before_holder) > 0; },
                     20000, "op of the background read");
  env.hold_die_status.insert(die(71));
  env.run(80);
  env.send(softAbort(waiting));
  ok &= env.runUntil([&] { return lastCompletion(env, waiting) != nullptr; }, 20000, "aborted job");
  env.hold_die_status.erase(die(71));
  const Completion* aborted = lastCompletion(env, waiting);
  if (!aborted || aborted->status != kAborted || aborted->method != kMethodDefault) built = false;
  ok &= b.drain();
  b.exact.clear();
  section("read at the defaults repeated or aborted", false);
  return edgeFinish(b, ok && built && full_range_clamps >= 3,
                    "page type " + std::to_string(pt) + ", " + std::to_string(crowd_clamps) +
                        " prediction clamps in the crowd");
}


// A RANGE WHOSE MINIMUM LIES ABOVE ITS MAXIMUM
// The clamp rule takes the minimum first: a value below the minimum reads the minimum, and
// otherwise a value above the maximum reads the maximum. With a minimum of 10 and a maximum
// of 5, a miss and the read at the defaults read 10, an entry of 7 reads 10, and an entry
// of 20 and a table value of 20 read 5.
TestResult testEdgeClampInverted(uint64_t seed) {
  TopEnv env(edgeOptions(seed));
  Bench b(env);
  if (!b.bringUp(Geometry())) return edgeFinish(b, false, "bring-up");
  const unsigned pt = unsigned(seed % 4);
  const std::vector<unsigned>& levels = b.levels(pt);
  const unsigned die = 90 + unsigned(seed % 30), block = 5100 + unsigned(seed % 100);
  bool ok = b.teach({{die, block, 0, pt, ramp(levels, 20, 0), 1},
                     {die, block, 1, pt, ramp(levels, 7, 0), 1},
                     {die, block, 2, pt, ramp(levels, 30, 0), 1}});
  ok &= b.commit(uniformRanges(10, 5));
  bool built = ok;
  built &= b.plan(b.send(die, block, 7, pt, "entry above both ends"), "none");
  built &= b.plan(b.send(die, block, 23, pt, "entry between the ends"), "none");
  built &= b.plan(b.send(die, block, 55, pt, "miss"), "miss");
  b.exact[{die, block, 39, pt}] = b.wire(pt, b.clampSmall(LevelOffsets{}, pt, env.model.active_bank));
  const unsigned defaults = b.send(die, block, 39, pt, "hit failing to the defaults");
  built &= b.plan(defaults, "none");
  ok &= b.drain();
  ok &= expectCompletion(env, defaults, kOk, kMethodDefault);
  ok &= b.checkPredictionClamps("inverted range");
  b.exact.clear();

  // a table value of 20 under the same rule reads 5
  ok &= b.commit(uniformRanges(10, 5), {{pt, {ramp(levels, 20, 0)}}});
  b.exact[{die, block + 1, 40, pt}] = b.wire(pt, ramp(levels, 5, 0));
  const unsigned table = b.send(die, block + 1, 40, pt, "table value above both ends", false);
  built &= b.plan(table, "miss");
  ok &= b.drain();
  ok &= expectCompletion(env, table, kOk, kMethodTable);
  b.exact.clear();
  popEvents(env);
  ok &= b.checkPredictionClamps("inverted range, table step");
  return edgeFinish(b, ok && built, "page type " + std::to_string(pt));
}

// CONFIRMS AFTER A MOVED FIRST READ
// A pass on a clamped, an extrapolated, and an extrapolated and clamped first read each
// confirm the zone's entry as the lookup read it. A read at the zone's centre under the full
// range then shows the entry's own offsets, and two reads through INTERP_CFG.min_conf, at the
// expected confidence and one above it, show that the confidence counted up. A pass at the
// clamped defaults stores the clamped defaults.
TestResult testEdgeConfirm(uint64_t seed) {
  TopEnv env(edgeOptions(seed));
  Bench b(env);
  if (!b.bringUp(Geometry())) return edgeFinish(b, false, "bring-up");
  const unsigned pt = unsigned((seed + 1) % 4);
  const std::vector<unsigned>& levels = b.levels(pt);
  const unsigned die = 30 + unsigned(seed % 50), block = 3300 + unsigned(seed % 200);
  const unsigned other_die = die + 1;
  bool ok = b.teach({{die, block, 0, pt, ramp(levels, -10, 2), 1},
                     {die, block, 1, pt, ramp(levels, 20, 1), 14},
                     {die, block, 2, pt, ramp(levels, 50, 1), 5},
                     {die, block, 3, pt, ramp(levels, -25, -2), 1},
                     {other_die, block, 1, pt, alternating(levels, 20, -20), 1}});
  bool built = ok;
  const Ranges narrow = uniformRanges(-30, 40);

  // A move of the first read, passed at exactly that read
  auto passAt = [&](unsigned wordline, const std::string& label, const std::string& reason, bool corrected,
                    bool clamp) {
    const unsigned tag = b.send(die, block, wordline, pt, label);
    built &= b.plan(tag, reason, corrected);
    bool clamped = false;
    const LevelOffsets first = b.firstOffsets(b.planned(tag), pt, env.model.active_bank, &clamped);
    if (clamped != clamp) built = false;
    b.exact[{die, block, wordline, pt}] = b.wire(pt, first);
    ok &= b.drain();
    ok &= expectCompletion(env, tag, kOk, kMethodFirst);
    b.exact.erase({die, block, wordline, pt});
  };
  // The entry at its centre, then its confidence through min_conf toward a confident neighbour
  auto probe = [&](unsigned zone, unsigned centre, unsigned toward, const std::string& reason) {
    ok &= b.commit(wideRanges());
    built &= b.plan(b.send(die, block, centre, pt, "centre of zone " + std::to_string(zone)), "none");
    ok &= b.drain();
    const unsigned confidence = b.cache[{die, block, zone}].conf;
    b.writeInterp(true, true, confidence);
    built &= b.plan(b.send(die, block, toward, pt, "at the zone's confidence"), reason, true);
    ok &= b.drain();
    b.writeInterp(true, true, b.cache[{die, block, zone}].conf + 1);
    built &= b.plan(b.send(die, block, toward, pt, "one above the zone's confidence"), "zone confidence");
    ok &= b.drain();
    b.writeInterp(true, true, 2);
  };

  // clamped: zone 2 sits above the narrowed range
  ok &= b.commit(narrow);
  passAt(39, "clamped flat pass", "none", false, true);
  const unsigned zone2 = b.cache[{die, block, 2}].conf;
  probe(2, 39, pick(env, 32, 38), "lower");

  // extrapolated: the lower half of zone 0 from zone 1
  passAt(pick(env, 0, 4), "extrapolated pass", "extrapolated from above", true, false);
  const unsigned zone0 = b.cache[{die, block, 0}].conf;
  probe(0, 7, pick(env, 0, 4), "extrapolated from above");

  // extrapolated and clamped: past WL_LAST in zone 3, from zone 2
  ok &= b.commit(narrow);
  passAt(pick(env, 70, 200), "extrapolated and clamped pass", "extrapolated from below", true, true);
  const unsigned zone3 = b.cache[{die, block, 3}].conf;
  probe(3, 55, pick(env, 48, 54), "lower");

  // the clamped defaults are stored as read
  Ranges off_zero;
  for (size_t i = 0; i < kQlcLevels; ++i) off_zero[i] = i % 2 ? Range{-40, -5} : Range{5, 40};
  ok &= b.commit(off_zero);
  b.exact[{other_die, block, 23, pt}] = b.wire(pt, b.clampSmall(LevelOffsets{}, pt, env.model.active_bank));
  const unsigned defaults = b.send(other_die, block, 23, pt, "pass at the clamped defaults");
  ok &= b.drain();
  ok &= expectCompletion(env, defaults, kOk, kMethodDefault);
  b.exact.clear();
  ok &= b.commit(wideRanges());
  built &= b.plan(b.send(other_die, block, 23, pt, "entry of the clamped defaults"), "none");
  ok &= b.drain();
  ok &= b.checkPredictionClamps("confirms");
  return edgeFinish(b, ok && built,
                    "confidences after the confirms: zone 2 " + std::to_string(zone2) + ", zone 0 " +
                        std::to_string(zone0) + ", zone 3 " + std::to_string(zone3));
}

// A FIRST STEP PICKED AS ITS OFFSETS ARE WRITTEN
// Hits on four dies with extrapolation on and a narrowed range, through six contexts only, so
// that each context's previous job read other offsets. Each hit meets a background read of its
// die at a spread of timings (see eligibleDieRounds). Every READ must carry its job's offsets,
// which the bench checks for each first read and the reference model for every READ.
TestResult testEdgeEligibleDie(uint64_t seed) {
  EnvOptions o = edgeOptions(seed);
  o.req_gap = 0;
  o.op_stall = 0;
  o.opst_gap = 0;
  TopEnv env(o);
  Bench b(env);
  Geometry g;
  g.min_conf = 1;
  if (!b.bringUp(g)) return edgeFinish(b, false, "bring-up");
  const unsigned pt = unsigned(seed % 4);
  const std::vector<unsigned>& levels = b.levels(pt);
  const unsigned first_die = 4 * unsigned(seed % 28);
  const unsigned block = 4400 + unsigned(seed % 100), background_block = 4500 + unsigned(seed % 100);
  std::vector<Lesson> lessons;
  for (unsigned i = 0; i < 4; ++i) {
    const unsigned d = first_die + i;
    lessons.push_back({d, block, 0, pt, ramp(levels, -30 + 7 * int(i), 3), 0});
    lessons.push_back({d, block, 1, pt, ramp(levels, 25 - 5 * int(i), -2), 0});
    lessons.push_back({d, block, 2, pt, ramp(levels, -15 + 4 * int(i), 1), 0});
    lessons.push_back({d, block, 3, pt, ramp(levels, 40 - 6 * int(i), 2), 0});
  }
  bool ok = b.teach(lessons);
  ok &= b.commit(uniformRanges(-36, 36));
  bool built = ok;
  b.tag_first = 0;
  b.tag_end = 6;

  const EligibleRounds rounds = eligibleDieRounds(b, 240, first_die, block, background_block, pt);
  ok &= rounds.ok;
  ok &= b.drain();
  ok &= b.checkPredictionClamps("eligible die");
  for (const char* reason : {"extrapolated from above", "extrapolated from below", "upper", "lower", "none"}) {
    if (!rounds.cases.count(reason)) built = false;
  }
  return edgeFinish(b, ok && built && rounds.done == rounds.wanted && rounds.all_hits,
                    std::to_string(rounds.done) + " hits, idle-die latency cycles:hits" + rounds.latencyText());
}

// EDGE BIT WRITES AMONG REQUESTS
// Twelve dies hold entries in all four zones. In each round one read per die is taken on
// consecutive cycles around one or two APB writes, at a wordline whose first read differs
// before and after each write. A read taken from the fourth cycle after a write's access
// cycle on must see the new value, and an earlier one the old value.
struct WriteRound {
  const char* name;
  unsigned wordline;
  std::vector<std::pair<uint16_t, uint32_t>> writes;
};

TestResult testEdgeWrites(uint64_t seed) {
  EnvOptions o = edgeOptions(seed);
  o.req_gap = 0;
  TopEnv env(o);
  Bench b(env);
  Geometry start;
  start.edge = false;
  if (!b.bringUp(start)) return edgeFinish(b, false, "bring-up");
  const unsigned pt = unsigned(seed % 4);
  const std::vector<unsigned>& levels = b.levels(pt);
  const LevelOffsets zone_value[4] = {ramp(levels, -40, 1), ramp(levels, -5, 2), ramp(levels, 35, -1),
                                      ramp(levels, 10, 3)};
  std::vector<unsigned> dies;
  const unsigned first_die = 64 + unsigned(seed % 40);
  for (unsigned i = 0; i < 12; ++i) dies.push_back(first_die + 2 * i);
  auto block = [](unsigned die) { return 3000 + die; };
  std::vector<Lesson> lessons;
  for (unsigned d : dies) {
    for (unsigned z = 0; z < 4; ++z) lessons.push_back({d, block(d), z, pt, zone_value[z], 1});
  }
  bool ok = b.teach(lessons);
  ok &= b.commit(uniformRanges(-50, 50));
  bool built = ok;

  const std::vector<WriteRound> rounds = {
      {"edge set", 3, {{reg::kInterpCfg, 0x203}}},
      {"edge cleared", 60, {{reg::kInterpCfg, 0x201}}},
      {"edge set again", 60, {{reg::kInterpCfg, 0x203}}},
      {"enable cleared, edge kept", 3, {{reg::kInterpCfg, 0x202}}},
      {"enable set, edge kept", 3, {{reg::kInterpCfg, 0x203}}},
      {"min_conf raised", 3, {{reg::kInterpCfg, 0xc03}}},
      {"min_conf lowered", 3, {{reg::kInterpCfg, 0x203}}},
      {"ZONE0 lowered to 0", 5, {{reg::kZone0, 0}}},
      {"ZONE0 raised", 5, {{reg::kZone0, 16}}},
      {"edge cleared, then WL_LAST raised", 60, {{reg::kInterpCfg, 0x201}, {reg::kWlLast, 127}}},
      {"WL_LAST lowered, then edge set", 60, {{reg::kWlLast, 63}, {reg::kInterpCfg, 0x203}}},
      {"edge and enable cleared, then set", 2, {{reg::kInterpCfg, 0x200}, {reg::kInterpCfg, 0x203}}},
  };
  unsigned tight = 0;
  for (const WriteRound& round : rounds) {
    if (!ok) break;
    const WriteRoundResult r =
        writeAmongRequests(b, round.name, round.writes, {}, pt, [&](const std::vector<std::pair<uint64_t, Geometry>>& states) {
          std::vector<unsigned> tags;
          for (unsigned d : dies) tags.push_back(b.sendWith(d, block(d), round.wordline, pt, round.name, states));
          return tags;
        });
    ok &= r.ok;
    built &= r.built;
    tight += r.tight;
  }
  ok &= b.checkPredictionClamps("edge writes");
  return edgeFinish(b, ok && built, std::to_string(tight) + " writes met on both sides");
}

// RESET WITH EXTRAPOLATION ON
// A reset lands while extrapolated, clamped reads run. In the first cycle after it, COUNTER 26
// and INTERP_CFG are read, and firmware writes INTERP_CFG with the edge bit and a bank whose
// ranges exclude zero during the cache sweep. A read offered from the first cycle misses, is
// taken in the first cycle s_req is ready, and its first read is clamped. After a second reset
// the edge bit stays clear until written.
TestResult testEdgeReset(uint64_t seed) {
  EnvOptions o = edgeOptions(seed);
  o.req_gap = 0;
  TopEnv env(o);
  Bench b(env);
  const Geometry g;
  if (!b.bringUp(g)) return edgeFinish(b, false, "bring-up");
  const unsigned pt = unsigned(seed % 4);
  const std::vector<unsigned>& levels = b.levels(pt);
  const unsigned first_die = 4 * unsigned(seed % 24), block = 7700 + unsigned(seed % 100);
  std::vector<Lesson> lessons;
  for (unsigned i = 0; i < 4; ++i) {
    lessons.push_back({first_die + i, block, 0, pt, ramp(levels, -45, -1), 1});
    lessons.push_back({first_die + i, block, 1, pt, ramp(levels, 10, 2), 1});
  }
  bool ok = b.teach(lessons);
  ok &= b.commit(uniformRanges(-40, 40));
  bool built = ok;

  // extrapolated reads, reset among them
  for (unsigned i = 0; i < 4; ++i) {
    b.send(first_die + i, block, pick(env, 0, 6), pt, "before the reset");
    b.send(first_die + i, block, pick(env, 1, 6) + 56, pt, "before the reset");
  }
  env.run(pick(env, 8, 40));
  const unsigned live = env.liveJobs();
  b.reset(pick(env, 2, 13));

  // the first cycle after it
  uint32_t clamps_after = ~0u, interp_after = ~0u;
  bool clamps_error = true, interp_error = true;
  env.apbRead(uint16_t(reg::kCounterBase + 4 * kCntPredClamp), [&](uint32_t data, bool slverr) {
    clamps_after = data;
    clamps_error = slverr;
  });
  env.apbRead(reg::kInterpCfg, [&](uint32_t data, bool slverr) {
    interp_after = data;
    interp_error = slverr;
  });
  const uint64_t reset_end = env.cycle();
  uint64_t first_access = 0;
  env.apbWrite(reg::kInterpCfg, g.interpCfg(), [&](bool slverr) {
    first_access = env.cycle();
    if (slverr) env.error("INTERP_CFG write refused after reset");
  });
  Ranges off_zero;
  for (size_t i = 0; i < kQlcLevels; ++i) off_zero[i] = i % 2 ? Range{-40, -5} : Range{5, 40};
  b.geometry = g;
  const unsigned first = b.send(first_die, block, pick(env, 0, 6), pt, "first cycle after the sweep");
  env.writeScalars(o.config);
  env.apbWrite(reg::kZone0, uint32_t(g.zone[0]));
  env.apbWrite(reg::kWlLast, uint32_t(g.wl_last));
  b.queue(off_zero);
  env.apbWrite(reg::kBank, 1, b.refusal("bank commit"));
  b.rebind(first, env.model.active_bank ^ 1);
  bool loaded = false;
  ok &= takenAtFirstReady(env, first, loaded);
  if (clamps_after != 0 || clamps_error) {
    env.error("COUNTER 26 reads " + std::to_string(clamps_after) + (clamps_error ? " with PSLVERR" : "") +
              " in the first cycle after reset");
  }
  if (interp_after != reg::kInterpCfgReset || interp_error) {
    env.error("INTERP_CFG reads " + std::to_string(interp_after) + (interp_error ? " with PSLVERR" : "") +
              " in the first cycle after reset");
  }
  if (first_access == 0 || first_access > reset_end + 8 || !loaded) built = false;
  built &= b.plan(first, "miss");
  ok &= b.drain();
  ok &= expectCompletion(env, first, kOk, kMethodFirst);
  ok &= b.checkPredictionClamps("first read after reset");
  const bool counted = b.prediction_clamps == 1;

  // extrapolation from the new entries
  ok &= b.commit(off_zero);
  b.teach_ranges = off_zero;
  ok &= b.teach({{first_die, block, 0, pt, alternating(levels, 30, -30), 1},
                 {first_die, block, 1, pt, alternating(levels, 10, -10), 1}});
  built &= b.plan(b.send(first_die, block, pick(env, 0, 6), pt, "after the reset"), "extrapolated from above", true);
  ok &= b.drain();

  // second reset: the edge bit clear until written
  b.reset(pick(env, 2, 13));
  b.teach_ranges = wideRanges();
  if (env.readRegister(reg::kInterpCfg) != reg::kInterpCfgReset) env.error("INTERP_CFG not at reset after a second reset");
  env.writeScalars(o.config);
  ok &= b.commit(wideRanges()) && b.commit(wideRanges());
  env.apbWrite(reg::kWlLast, uint32_t(g.wl_last));
  ok &= env.apbDrain() && env.waitReady();
  env.run(8);
  b.geometry.zone = g.zone;
  b.geometry.wl_last = g.wl_last;
  ok &= b.teach({{first_die, block, 0, pt, ramp(levels, -15, 2), 1}, {first_die, block, 1, pt, ramp(levels, 30, -1), 1}});
  b.writeInterp(true, false, 2);
  built &= b.plan(b.send(first_die, block, pick(env, 0, 6), pt, "after reset, edge not written"), "none");
  ok &= b.drain();
  b.writeInterp(true, true, 2);
  built &= b.plan(b.send(first_die, block, pick(env, 0, 6), pt, "after reset, edge written"), "extrapolated from above",
                  true);
  ok &= b.drain();
  ok &= b.checkPredictionClamps("after the second reset");
  return edgeFinish(b, ok && built && live > 0 && counted, std::to_string(live) + " jobs live at the first reset");
}

// LATENCY OF EXTRAPOLATED HITS
// Cycles from the s_req handshake of a read to its first m_op beat, for reads in the lower
// half of zone 0 and the upper half of zone 3 whose first read is extrapolated, many of them
// clamped, each sent while its die is idle, under background misses on dies 64 to 127.
TestResult testEdgeLatency(uint64_t seed) {
  EnvOptions o = edgeOptions(seed);
  o.config.usec_div = 320;
  o.op_stall = 0;
  o.cpl_stall = 0;
  o.req_gap = 0;
  TopEnv env(o);
  Bench b(env);
  Geometry g;
  g.min_conf = 1;
  if (!b.bringUp(g)) return edgeFinish(b, false, "bring-up");
  const unsigned pt = unsigned(seed % 4);
  const std::vector<unsigned>& levels = b.levels(pt);
  const unsigned dies = 32, block = 610;
  std::vector<Lesson> lessons;
  for (unsigned d = 0; d < dies; ++d) {
    lessons.push_back({d, block, 0, pt, ramp(levels, -25, 2), 0});
    lessons.push_back({d, block, 1, pt, ramp(levels, 25, -1), 0});
    lessons.push_back({d, block, 2, pt, ramp(levels, -20, 1), 0});
    lessons.push_back({d, block, 3, pt, ramp(levels, 28, 2), 0});
  }
  bool ok = b.teach(lessons);
  ok &= b.commit(uniformRanges(-30, 30));
  bool built = ok;
  b.tag_end = 64;

  unsigned clamped = 0;
  const HitLatency run = hitLatency(b, dies, 100, "extrapolated", [&](unsigned die) {
    const bool upper = env.rng() % 2;
    const unsigned w = upper ? pick(env, 56, 90) : pick(env, 0, 6);
    const unsigned tag = b.send(die, block, w, pt, "latency");
    built &= b.plan(tag, upper ? "extrapolated from below" : "extrapolated from above");
    bool clamp = false;
    b.firstOffsets(b.planned(tag), pt, env.model.active_bank, &clamp);
    clamped += clamp ? 1 : 0;
    return tag;
  });
  ok &= run.ok;
  char note[160];
  std::snprintf(note, sizeof note, "latency over %zu extrapolated hits (%u clamped): max %llu, mean %.2f cycles",
                run.latency.size(), clamped, static_cast<unsigned long long>(run.worst), run.mean);
  return edgeFinish(b, ok && built && run.latency.size() >= 100 && clamped > 0, note);
}

}  // namespace

TestRegistration edge_offsets_registration("edge_offsets", testEdgeOffsets);
TestRegistration edge_clamp_registration("edge_clamp", testEdgeClamp);
TestRegistration edge_clamp_inverted_registration("edge_clamp_inverted", testEdgeClampInverted);
TestRegistration edge_confirm_registration("edge_confirm", testEdgeConfirm);
TestRegistration edge_eligible_die_registration("edge_eligible_die", testEdgeEligibleDie);
TestRegistration edge_writes_registration("edge_writes", testEdgeWrites);
TestRegistration edge_reset_registration("edge_reset", testEdgeReset);
TestRegistration edge_latency_registration("edge_latency", testEdgeLatency);

}  // namespace prediction

}  // namespace rrm_dv
