#include "prediction_bench.h"

namespace rrm_dv {

namespace prediction {

namespace {

// SET-UP
// Coefficients of 1/64 step per degree spread over both signs, rotated by the seed
Coefficients spreadCoefficients(uint64_t seed) {
  const int values[kQlcLevels] = {-48, 37, -25, 16, -9, 3, 0, 5, -12, 19, -27, 34, -41, 47, -20};
  Coefficients k{};
  for (unsigned l = 0; l < kQlcLevels; ++l) k[l] = values[(l + seed) % kQlcLevels];
  return k;
}

Coefficients uniformCoefficients(int value) {
  Coefficients k;
  k.fill(value);
  return k;
}

Coefficients alternatingCoefficients(int even, int odd) {
  Coefficients k{};
  for (unsigned l = 0; l < kQlcLevels; ++l) k[l] = l % 2 ? odd : even;
  return k;
}

// Both banks carry the coefficients from the start
bool bringUpWarm(Bench& b, const Geometry& g, const Coefficients& k, const Ranges& r = wideRanges()) {
  b.load_coefficient_table = true;
  b.load_coefficients = k;
  return b.bringUp(g, r);
}

bool commitWith(Bench& b, const Coefficients& k, const Ranges& r,
                const std::map<unsigned, std::vector<LevelOffsets>>& steps = {}) {
  b.load_coefficients = k;
  return b.commit(r, steps);
}

// Four dies' temperatures as one DIE_TEMP word
uint32_t temperatureWord(const std::array<int, 4>& degrees) {
  uint32_t data = 0;
  for (unsigned i = 0; i < 4; ++i) data |= (uint32_t(degrees[i]) & 0xffu) << (8 * i);
  return data;
}

uint32_t tempCfg(bool enable, int reference) { return (enable ? 1u : 0u) | ((uint32_t(reference) & 0xffu) << 8); }

uint16_t temperatureAddress(unsigned die) { return uint16_t(reg::kDieTemp + 4 * (die / 4)); }

bool nonZeroTerm(const Bench& b, const Expectation& e, unsigned pt, unsigned bank) {
  const Wide c = b.term(e, bank);
  for (unsigned level : b.levels(pt)) {
    if (c[level] != 0) return true;
  }
  return false;
}

// COMPENSATED FIRST READS
// Entries of zones 0 and 1 taught with compensation off and entries of zones 2 and 3 taught
// with it on, read as flat, interpolated and extrapolated hits and as misses on twelve dies
// from -15 to 75 degrees. Four dies hold an entry whose first read fails, so that the read at
// the defaults carries the term. The same reads run again after T_ref moves to 40, with
// compensation off, with the die temperatures rotated and with other coefficients.
TestResult testTempOffsets(uint64_t seed) {
  TopEnv env(edgeOptions(seed));
  Bench b(env);
  if (!bringUpWarm(b, Geometry(), spreadCoefficients(seed))) return edgeFinish(b, false, "bring-up");
  const unsigned pt = unsigned(seed % 4);
  const std::vector<unsigned>& levels = b.levels(pt);
  const unsigned first_die = 12 * unsigned(seed % 9);
  auto die = [&](unsigned i) { return first_die + i; };
  auto block = [&](unsigned i) { return 900 + 7 * i + unsigned(seed % 50); };
  const int spread[12] = {-15, 0, 10, 24, 26, 40, 55, 75, 25, 5, 60, 35};
  Temperatures temperatures = uniformTemperatures(25);
  for (unsigned i = 0; i < 12; ++i) temperatures[die(i)] = spread[i];

  // zones 0 and 1 at compensation off, zones 2 and 3 at 25 degrees T_ref
  std::vector<Lesson> cold, warm;
  for (unsigned i = 0; i < 4; ++i) {
    cold.push_back({die(i), block(i), 0, pt, ramp(levels, -12 + 3 * int(i), 2), 1});
    cold.push_back({die(i), block(i), 1, pt, ramp(levels, 10 - 2 * int(i), -1), 1});
    warm.push_back({die(4 + i), block(4 + i), 2, pt, ramp(levels, 8 + int(i), -2), 1});
    warm.push_back({die(4 + i), block(4 + i), 3, pt, ramp(levels, -6 - int(i), 3), 1});
    cold.push_back({die(8 + i), block(8 + i), 1, pt, alternating(levels, 9, -7), 0});
  }
  bool ok = b.teach(cold);
  ok &= b.writeTemperatures(true, 25, temperatures);
  ok &= b.teach(warm);
  bool built = ok;

  auto phase = [&](const std::string& name, bool defaults) {
    for (unsigned i = 0; i < 4 && ok; ++i) {
      built &= b.plan(b.send(die(i), block(i), 7, pt, name + ", zone 0 centre"), "none");
      built &= b.plan(b.send(die(i), block(i), pick(env, 10, 14), pt, name + ", toward zone 1"), "upper", true);
      built &= b.plan(b.send(die(i), block(i), pick(env, 0, 5), pt, name + ", below zone 0's centre"),
                      "extrapolated from above", true);
      built &= b.plan(b.send(die(i), block(i), 23, pt, name + ", zone 1 centre"), "none");
      built &= b.plan(b.send(die(4 + i), block(4 + i), 39, pt, name + ", zone 2 centre"), "none");
      built &= b.plan(b.send(die(4 + i), block(4 + i), pick(env, 44, 47), pt, name + ", toward zone 3"), "upper", true);
      built &= b.plan(b.send(die(4 + i), block(4 + i), pick(env, 56, 63), pt, name + ", above zone 3's centre"),
                      "extrapolated from below", true);
      built &= b.plan(b.send(die(i), block(i) + 1000, pick(env, 0, 63), pt, name + ", miss"), "miss");
      built &= b.plan(b.send(die(8 + i), block(8 + i) + 1000, pick(env, 0, 63), pt, name + ", miss"), "miss");
      if (defaults) {
        Expectation e = b.predict(readRequest(0, die(8 + i), block(8 + i), 23, pt), b.geometry);
        b.exact[{die(8 + i), block(8 + i), 23, pt}] = b.wire(pt, b.defaultOffsets(e, pt, env.model.active_bank));
      }
      built &= b.plan(b.send(die(8 + i), block(8 + i), 23, pt, name + (defaults ? ", fails to the defaults" : ", hit")),
                      "none");
    }
    ok &= b.drain();
    b.exact.clear();
  };

  const size_t before = env.completions.size();
  phase("T_ref 25", true);
  unsigned defaults = 0;
  for (size_t i = before; i < env.completions.size(); ++i) {
    defaults += env.completions[i].status == kOk && env.completions[i].method == kMethodDefault ? 1 : 0;
  }
  if (defaults != 4) built = false;
  ok &= b.writeTemperatures(true, 40, temperatures);
  phase("T_ref 40", false);
  ok &= b.writeTemperatures(false, 40, temperatures);
  phase("compensation off", false);
  Temperatures rotated = temperatures;
  for (unsigned i = 0; i < 12; ++i) rotated[die(i)] = spread[(i + 5) % 12];
  ok &= b.writeTemperatures(true, 25, rotated);
  phase("rotated temperatures", false);
  ok &= commitWith(b, spreadCoefficients(seed + 7), wideRanges());
  phase("other coefficients", false);
  ok &= b.checkPredictionClamps("compensated reads");
  return edgeFinish(b, ok && built, std::to_string(defaults) + " passes at the compensated defaults");
}

// TERMS AT HALVES AND AT SATURATION
// Each case gives every level one coefficient and one die one temperature, with the term
// worked out by hand. Misses on all four page types read the term itself, and hits on entries
// of -60 and +50 read it added at full width, so a saturated term shows apart from a clamped sum.
struct TermCase {
  int reference;
  int die_temperature;
  int coefficient;
  int term;
};

const TermCase kTermCases[] = {
    {25, 57, 1, 1},        {25, -7, 1, -1},       {25, 26, 32, 1},       {25, 26, -32, -1},
    {25, 24, 32, -1},      {25, 24, -32, 1},      {25, 26, 96, 2},       {25, 26, -96, -2},
    {25, 26, 31, 0},       {25, 26, 33, 1},       {0, 11, 3, 1},         {0, -11, 3, -1},
    {0, 10, 3, 0},         {25, 26, 127, 2},      {25, 26, -128, -2},    {-100, -128, 127, -56},
    {100, 127, -128, -54}, {0, 63, 64, 63},       {0, 64, 64, 63},       {0, 64, -64, -64},
    {0, 65, -64, -64},     {-128, 127, 127, 63},  {-128, 127, -128, -64}, {127, -128, 127, -64},
    {127, -128, -128, 63}, {-128, -128, 127, 0},  {127, 127, -128, 0},   {127, 127, 127, 0},
};

TestResult testTempTermExtremes(uint64_t seed) {
  TopEnv env(edgeOptions(seed));
  Bench b(env);
  if (!bringUpWarm(b, Geometry(), uniformCoefficients(0))) return edgeFinish(b, false, "bring-up");
  const unsigned first_die = 8 * unsigned(seed % 15);
  const unsigned block = 1300 + unsigned(seed % 100);
  std::vector<Lesson> lessons;
  for (unsigned i = 0; i < 8; ++i) {
    for (unsigned pt = 0; pt < kPageTypes; ++pt) {
      lessons.push_back({first_die + i, block, 1, pt, alternating(b.levels(pt), -60, 50), 0});
    }
  }
  bool ok = b.teach(lessons);
  bool built = ok;

  unsigned index = 0;
  for (const TermCase& t : kTermCases) {
    if (!ok) break;
    const unsigned die = first_die + index % 8;
    if (temperatureTerm(t.coefficient, t.die_temperature - t.reference) != t.term) {
      env.error("test bug: the bench's term of " + std::to_string(t.coefficient) + " at " +
                std::to_string(t.die_temperature - t.reference) + " degrees is not " + std::to_string(t.term));
      built = false;
    }
    ok &= commitWith(b, uniformCoefficients(t.coefficient), wideRanges());
    Temperatures temperatures = b.geometry.die_temp;
    temperatures[die] = t.die_temperature;
    ok &= b.writeTemperatures(true, t.reference, temperatures);
    const std::string label = "k " + std::to_string(t.coefficient) + ", T_ref " + std::to_string(t.reference) +
                              ", die at " + std::to_string(t.die_temperature);
    for (unsigned pt = 0; pt < kPageTypes; ++pt) {
      const unsigned miss = b.send(die, block + 1 + index, 23, pt, label + ", miss");
      built &= b.plan(miss, "miss");
      if (b.planned(miss).delta != t.die_temperature - t.reference) built = false;
      built &= b.plan(b.send(die, block, 23, pt, label + ", hit"), "none");
    }
    ok &= b.drain();
    ++index;
  }
  ok &= b.checkPredictionClamps("term extremes");
  return edgeFinish(b, ok && built, std::to_string(index) + " cases");
}

// TEMPERATURE WRITES AMONG REQUESTS
// Twelve reads on the four dies of one DIE_TEMP word, hits and misses, are taken on
// consecutive cycles around one or two writes. A read taken from the fourth cycle after a
// write's access cycle must see the new value and an earlier one the old. A write of another
// word changes nothing for these dies.
struct TempRound {
  const char* name;
  std::vector<std::pair<uint16_t, uint32_t>> writes;
  std::vector<bool> seen;  // whether each write changes these dies' first reads
};

TestResult testTempWrites(uint64_t seed) {
  EnvOptions o = edgeOptions(seed);
  o.req_gap = 0;
  TopEnv env(o);
  Bench b(env);
  if (!bringUpWarm(b, Geometry(), alternatingCoefficients(40, -36))) return edgeFinish(b, false, "bring-up");
  const unsigned pt = unsigned(seed % 4);
  const std::vector<unsigned>& levels = b.levels(pt);
  const unsigned word = 8 + unsigned(seed % 20);
  const unsigned block = 2600 + unsigned(seed % 100);
  std::vector<unsigned> dies;
  for (unsigned i = 0; i < 4; ++i) dies.push_back(4 * word + i);
  std::vector<Lesson> lessons;
  for (unsigned d : dies) {
    lessons.push_back({d, block, 1, pt, ramp(levels, -20 + int(d % 4) * 5, 3), 1});
    lessons.push_back({d, block + 1, 1, pt, ramp(levels, 15, -2), 1});
  }
  bool ok = b.teach(lessons);
  Temperatures temperatures = b.geometry.die_temp;
  const std::array<int, 4> start = {45, 5, 70, -20};
  for (unsigned i = 0; i < 4; ++i) temperatures[dies[i]] = start[i];
  ok &= b.writeTemperatures(true, 25, temperatures);
  bool built = ok;

  const uint16_t own = uint16_t(reg::kDieTemp + 4 * word), next = uint16_t(reg::kDieTemp + 4 * ((word + 1) % 32));
  const std::vector<TempRound> rounds = {
      {"DIE_TEMP raised", {{own, temperatureWord({60, 40, 90, 0})}}, {true}},
      {"DIE_TEMP below T_ref", {{own, temperatureWord({-10, -30, 0, -50})}}, {true}},
      {"enable cleared", {{reg::kTempCfg, tempCfg(false, 25)}}, {true}},
      {"enable set", {{reg::kTempCfg, tempCfg(true, 25)}}, {true}},
      {"T_ref raised", {{reg::kTempCfg, tempCfg(true, 60)}}, {true}},
      {"T_ref negative", {{reg::kTempCfg, tempCfg(true, -40)}}, {true}},
      {"DIE_TEMP, then TEMP_CFG", {{own, temperatureWord({20, 70, -60, 100})}, {reg::kTempCfg, tempCfg(true, 0)}},
       {true, true}},
      {"TEMP_CFG, then DIE_TEMP", {{reg::kTempCfg, tempCfg(true, 25)}, {own, temperatureWord({-100, 127, -128, 50})}},
       {true, true}},
      {"DIE_TEMP twice", {{own, temperatureWord({0, 60, 90, -40})}, {own, temperatureWord({45, 5, 70, -20})}},
       {true, true}},
      {"enable cleared, then set", {{reg::kTempCfg, tempCfg(false, 25)}, {reg::kTempCfg, tempCfg(true, 25)}}, {true, true}},
      {"another word, then this word", {{next, temperatureWord({-60, -60, -60, -60})}, {own, temperatureWord({90, -5, 35, 10})}},
       {false, true}},
  };
  unsigned tight = 0;
  for (const TempRound& round : rounds) {
    if (!ok) break;
    const WriteRoundResult r =
        writeAmongRequests(b, round.name, round.writes, round.seen, pt, [&](const std::vector<std::pair<uint64_t, Geometry>>& states) {
          std::vector<unsigned> tags;
          for (unsigned i = 0; i < 12; ++i) tags.push_back(b.sendWith(dies[i % 4], block + i / 4, 23, pt, round.name, states));
          return tags;
        });
    ok &= r.ok;
    built &= r.built;
    tight += r.tight;
  }

  // A write while a hit is live: the hit fails its first read and passes at the defaults or at
  // a table step, and both that read and its update keep the term of its lookup
  ok &= commitWith(b, alternatingCoefficients(40, -36), wideRanges(), {{pt, {ramp(levels, 30, -4)}}});
  const unsigned bank = env.model.active_bank;
  struct LiveWrite {
    const char* name;
    uint16_t address;
    uint32_t data;
    bool table;
  };
  const LiveWrite live[] = {
      {"DIE_TEMP written, pass at the defaults", own, temperatureWord({-30, 80, 20, 95}), false},
      {"T_ref written, pass at a table step", reg::kTempCfg, tempCfg(true, -20), true},
      {"enable cleared, pass at the defaults", reg::kTempCfg, tempCfg(false, -20), false},
      {"enable set, pass at a table step", reg::kTempCfg, tempCfg(true, 70), true},
  };
  unsigned live_checked = 0;
  for (const LiveWrite& w : live) {
    if (!ok) break;
    const unsigned d = dies[live_checked % 4];
    const Address address{d, block, 23, pt};
    const Expectation before = b.predict(readRequest(0, d, block, 23, pt), b.geometry);
    const bool enabled_before = live_checked != 3;
    if (!before.hit || b.geometry.temp_enable != enabled_before) built = false;
    const LevelOffsets defaults = b.wire(pt, b.defaultOffsets(before, pt, bank));
    b.exact[address] = w.table ? b.wire(pt, b.clampSmall(ramp(levels, 30, -4), pt, bank)) : defaults;
    if (b.same(b.exact[address], b.wire(pt, b.firstOffsets(before, pt, bank)), pt)) built = false;
    if (w.table && b.same(b.exact[address], defaults, pt)) built = false;
    env.hold_die_status.insert(d);
    const unsigned tag = b.send(d, block, 23, pt, w.name);
    ok &= env.runUntil([&] { return env.first_op_cycle.count(tag) != 0; }, 20000, "first op of the live hit");
    bool refused = true;
    env.apbWrite(w.address, w.data, [&](bool slverr) { refused = slverr; });
    ok &= env.apbDrain();
    if (refused) env.error(std::string(w.name) + ": write refused");
    applyWrite(b.geometry, w.address, w.data);
    env.run(12);
    env.hold_die_status.erase(d);
    ok &= b.drain();
    ok &= expectCompletion(env, tag, kOk, w.table ? kMethodTable : kMethodDefault);
    b.exact.erase(address);
    // the entry it stored, read under the new setting
    built &= b.plan(b.send(d, block, 23, pt, std::string(w.name) + ", the entry read back"), "none");
    ok &= b.drain();
    ++live_checked;
  }
  ok &= b.checkPredictionClamps("temperature writes");
  return edgeFinish(b, ok && built && live_checked == 4,
                    std::to_string(tight) + " writes met on both sides, " + std::to_string(live_checked) + " live writes");
}

// A COMMIT OF NEW COEFFICIENTS UNDER RUNNING JOBS
// Hits bound to a bank with one set of coefficients wait with their dies' statuses held while
// a bank with other coefficients is committed. Their reads at the defaults, their table passes
// and their updates keep the old bank's terms, and later hits use the new ones. Then a commit
// lands among twelve hits taken on consecutive cycles, each of which uses the coefficients of
// the bank it bound to.
TestResult testTempBankCommit(uint64_t seed) {
  EnvOptions o = edgeOptions(seed);
  o.req_gap = 0;
  TopEnv env(o);
  Bench b(env);
  const Coefficients old_k = alternatingCoefficients(44, -30), new_k = alternatingCoefficients(-36, 52);
  const Coefficients third_k = spreadCoefficients(seed);
  if (!bringUpWarm(b, Geometry(), old_k)) return edgeFinish(b, false, "bring-up");
  const unsigned pt = unsigned(seed % 4);
  const std::vector<unsigned>& levels = b.levels(pt);
  const unsigned first_die = 16 + 2 * unsigned(seed % 40);
  const unsigned block = 5100 + unsigned(seed % 100);
  auto die = [&](unsigned i) { return (first_die + i) % 128; };
  std::vector<Lesson> lessons;
  for (unsigned i = 0; i < 12; ++i) lessons.push_back({die(i), block, 1, pt, ramp(levels, -18 + 3 * int(i), 2), 1});
  bool ok = b.teach(lessons);
  Temperatures temperatures = b.geometry.die_temp;
  for (unsigned i = 0; i < 12; ++i) temperatures[die(i)] = i % 2 ? 70 - int(i) : -10 + int(i);
  ok &= b.writeTemperatures(true, 25, temperatures);
  const LevelOffsets recovered = ramp(levels, 24, -5);
  const std::map<unsigned, std::vector<LevelOffsets>> steps = {{pt, {recovered}}};
  ok &= commitWith(b, old_k, wideRanges(), steps);
  bool built = ok;
  const unsigned old_bank = env.model.active_bank;

  // eight hits held on their dies, half passing at the defaults and half at the table step
  std::vector<unsigned> held;
  for (unsigned i = 0; i < 8 && ok; ++i) {
    const Address address{die(i), block, 23, pt};
    const Expectation e = b.predict(readRequest(0, die(i), block, 23, pt), b.geometry);
    b.exact[address] =
        b.wire(pt, i % 2 ? b.clampSmall(recovered, pt, old_bank) : b.defaultOffsets(e, pt, old_bank));
    env.hold_die_status.insert(die(i));
    held.push_back(b.send(die(i), block, 23, pt, i % 2 ? "held, table pass" : "held, pass at the defaults"));
  }
  ok &= waitFirstOps(env, held, "first ops of the held hits");
  ok &= commitWith(b, new_k, wideRanges(), steps);
  if (env.model.active_bank == old_bank) built = false;
  env.run(10);
  for (unsigned i = 0; i < 8; ++i) env.hold_die_status.erase(die(i));
  ok &= b.drain();
  for (unsigned i = 0; i < held.size(); ++i) ok &= expectCompletion(env, held[i], kOk, i % 2 ? kMethodTable : kMethodDefault);
  b.exact.clear();

  // the stored entries under the new coefficients
  for (unsigned i = 0; i < 12 && ok; ++i) {
    const unsigned tag = b.send(die(i), block, 23, pt, "after the commit");
    built &= b.plan(tag, "none");
    if (b.job(tag) && b.job(tag)->bank == old_bank) built = false;
  }
  ok &= b.drain();

  // a commit among hits on consecutive cycles
  b.load_coefficients = third_k;
  b.queue(wideRanges(), steps);
  ok &= env.apbDrain(200000);
  std::vector<unsigned> racing;
  for (unsigned i = 0; i < 12; ++i) racing.push_back(b.send(die(i), block, 23, pt, "hit around a commit"));
  env.run(3);
  uint64_t access = 0;
  env.apbWrite(reg::kBank, 1, [&](bool slverr) {
    access = env.cycle();
    if (slverr) env.error("commit among requests refused");
  });
  ok &= env.runUntil([&] { return env.pendingRequests() == 0 && env.apbIdle(); }, 20000, "requests and commit taken");
  std::set<int64_t> offsets;
  bool apart = false;
  for (unsigned tag : racing) {
    b.meetCommit(tag, access);
    offsets.insert(int64_t(env.accept_cycle[tag]) - int64_t(access));
    const Expectation& e = b.planned(tag);
    apart |= !b.same(b.firstOffsets(e, pt, 0), b.firstOffsets(e, pt, 1), pt);
  }
  for (int64_t k = -3; k <= 3; ++k) {
    if (!offsets.count(k)) {
      env.error("no read taken " + std::to_string(k) + " cycles after the commit");
      built = false;
    }
  }
  if (!apart) built = false;
  ok &= b.drain();
  ok &= b.checkPredictionClamps("bank commit");
  return edgeFinish(b, ok && built, "");
}

// RELEARNING BEYOND SEVEN BITS
// With T_ref at 85, coefficients of -32 and the die at 25 degrees the term is +30. A zone that
// recovers at -40 stores -70, which needs the eighth bit, and its next first read at the same
// temperature must read -40 and pass. The same with T_ref at -35 (term -30, recovered +40,
// stored +70), for a fresh zone and for one that held an entry before, and at the ends of the
// 8-bit range (term +63 and recovered -64 store -127, term -64 and recovered +63 store +127).
struct RelearnCase {
  const char* name;
  int reference;
  int die_temperature;
  int coefficient;
  int term;
  int recovered;  // first level, the others step away from zero
};

TestResult testTempRelearn(uint64_t seed) {
  TopEnv env(edgeOptions(seed));
  Bench b(env);
  if (!bringUpWarm(b, Geometry(), uniformCoefficients(-32))) return edgeFinish(b, false, "bring-up");
  const unsigned pt = unsigned(seed % 4);
  const std::vector<unsigned>& levels = b.levels(pt);
  const unsigned first_die = 4 * unsigned(seed % 30);
  const unsigned block = 6200 + unsigned(seed % 200);
  const RelearnCase cases[] = {
      {"term +30", 85, 25, -32, 30, -40},
      {"term -30", -35, 25, -32, -30, 40},
      {"term +63", 85, 53, -128, 63, -64},
      {"term -64", -35, -3, -128, -64, 63},
  };
  // an earlier entry in zone 2 of every die, taught with compensation off
  std::vector<Lesson> earlier;
  for (unsigned i = 0; i < 4; ++i) earlier.push_back({first_die + i, block, 2, pt, alternating(levels, 12, -9), 1});
  bool ok = b.teach(earlier);
  bool built = ok;
  unsigned settled = 0;

  for (unsigned i = 0; i < 4 && ok; ++i) {
    const RelearnCase& c = cases[i];
    const unsigned die = first_die + i;
    const int toward = c.recovered < 0 ? -1 : 1;
    LevelOffsets recovered{};
    for (size_t l = 0; l < levels.size(); ++l) {
      recovered[levels[l]] = int8_t(std::max(-64, std::min(63, c.recovered + toward * int(l) * (std::abs(c.recovered) < 60 ? 3 : 0))));
    }
    ok &= commitWith(b, uniformCoefficients(c.coefficient), wideRanges(), {{pt, {recovered}}});
    Temperatures temperatures = b.geometry.die_temp;
    temperatures[die] = c.die_temperature;
    ok &= b.writeTemperatures(true, c.reference, temperatures);

    for (unsigned zone : {1u, 2u}) {
      const unsigned centre = unsigned(centreOf(b.geometry, zone));
      const std::string label = std::string(c.name) + (zone == 1 ? ", fresh zone" : ", zone held an entry");
      b.exact[{die, block, centre, pt}] = b.wire(pt, recovered);
      const unsigned learn = b.send(die, block, centre, pt, label + ", relearned");
      const Expectation e = b.planned(learn);
      for (unsigned level : levels) {
        if (b.term(e, env.model.active_bank)[level] != c.term) built = false;
      }
      ok &= b.drain();
      ok &= expectCompletion(env, learn, kOk, kMethodTable);
      // the stored value lies outside 7 bits on every level but the ends' exact cases
      const Entry& entry = b.cache[{die, block, zone}];
      for (unsigned level : levels) {
        const int stored = entry.offsets[level];
        if (stored != int(recovered[level]) - c.term) built = false;
        if (stored >= -64 && stored <= 63) built = false;
      }
      for (unsigned round = 0; round < 3 && ok; ++round) {
        const unsigned hit = b.send(die, block, centre, pt, label + ", first read after it");
        built &= b.plan(hit, "none");
        ok &= b.drain();
        const Completion* done = lastCompletion(env, hit);
        if (!done || done->status != kOk || done->method != kMethodFirst) {
          env.error(label + ": the hit after the relearn did not pass at its first read (method " +
                    std::to_string(done ? done->method : 7) + ")");
        } else {
          ++settled;
        }
      }
      b.exact.clear();
    }
  }
  ok &= b.checkPredictionClamps("relearn");
  return edgeFinish(b, ok && built, std::to_string(settled) + " hits settled at the recovered offsets");
}

// EVERY FIRST READ CLAMPED ON A HOT DIE
// Dies at 100 to 115 degrees with T_ref -40 and coefficients of +40 and -40 give terms of +63
// and -64, beyond the -25 to 25 range, so every miss, interpolated and extrapolated first read
// and every read at the defaults clamps. The hits that fail to the defaults hold an entry
// whose first level brings the sum back inside the range, so that their first read differs
// from the defaults. Ninety-six reads raise no event, interrupt or clamp bit and leave
// COUNTER 11 alone, while COUNTER 26 counts each. A table value out of range then keeps its
// event, bit and count.
TestResult testTempHotClamp(uint64_t seed) {
  EnvOptions o = edgeOptions(seed);
  o.req_gap = 0;
  TopEnv env(o);
  Bench b(env);
  Geometry g;
  g.min_conf = 1;
  if (!bringUpWarm(b, g, alternatingCoefficients(40, -40))) return edgeFinish(b, false, "bring-up");
  env.apbWrite(reg::kIrqEnable, kEventIrq);
  const unsigned pt = unsigned(seed % 4);
  const std::vector<unsigned>& levels = b.levels(pt);
  const unsigned first_die = 16 * unsigned(seed % 7);
  const unsigned block = 7300 + unsigned(seed % 100);
  auto die = [&](unsigned i) { return first_die + i; };
  std::vector<Lesson> lessons;
  for (unsigned i = 0; i < 16; ++i) {
    LevelOffsets zone1 = ramp(levels, 20 - int(i), -1);
    zone1[levels.front()] = int8_t(levels.front() % 2 ? 50 : -50);
    lessons.push_back({die(i), block, 0, pt, ramp(levels, -15 + int(i), 1), 1});
    lessons.push_back({die(i), block, 1, pt, zone1, 1});
  }
  bool ok = b.teach(lessons);
  Temperatures temperatures = b.geometry.die_temp;
  for (unsigned i = 0; i < 16; ++i) temperatures[die(i)] = 100 + int(i);
  ok &= b.writeTemperatures(true, -40, temperatures);
  const Ranges narrow = uniformRanges(-25, 25);
  // The value out of range lies on the other side of the level's term, so that the miss that
  // reads it fails its first read and the step before it, also for a page type of one level
  LevelOffsets out_of_range = alternating(levels, 20, -20);
  out_of_range[levels.front()] = int8_t(levels.front() % 2 ? 60 : -60);
  ok &= commitWith(b, alternatingCoefficients(40, -40), narrow, {{pt, {alternating(levels, 25, -25), out_of_range}}});
  const unsigned bank = env.model.active_bank;
  bool built = ok;
  env.apbWrite(reg::kIrqStatus, kEventIrq);
  env.apbDrain();
  popEvents(env);
  const uint32_t table_count = counter(env, kCntClamp);

  // ninety-six predicted reads, all clamped
  unsigned sent = 0, unclamped = 0;
  for (unsigned round = 0; round < 6 && ok; ++round) {
    for (unsigned i = 0; i < 16; ++i) {
      const unsigned kind = (round + i) % 4;
      unsigned tag = 0;
      if (kind == 0) {
        tag = b.send(die(i), block + 1 + round, pick(env, 0, 63), pt, "hot miss");
      } else if (kind == 1) {
        tag = b.send(die(i), block, pick(env, 0, 5), pt, "hot extrapolated hit");
      } else if (kind == 2) {
        tag = b.send(die(i), block, pick(env, 10, 14), pt, "hot interpolated hit");
      } else {
        const Expectation e = b.predict(readRequest(0, die(i), block, 23, pt), b.geometry);
        b.exact[{die(i), block, 23, pt}] = b.wire(pt, b.defaultOffsets(e, pt, bank));
        tag = b.send(die(i), block, 23, pt, "hot hit to the defaults");
      }
      bool clamped = false;
      if (kind == 3) {
        b.defaultOffsets(b.planned(tag), pt, bank, &clamped);
      } else {
        b.firstOffsets(b.planned(tag), pt, bank, &clamped);
      }
      unclamped += clamped ? 0 : 1;
      ++sent;
    }
    ok &= b.drain();
    b.exact.clear();
  }
  if (unclamped) built = false;
  ok &= b.checkPredictionClamps("hot dies");
  if (counter(env, kCntClamp) != table_count) env.error("COUNTER 11 moved under prediction clamps alone");
  const uint32_t status = env.readRegister(reg::kIrqStatus);
  if ((status & kEventIrq) || env.irq()) env.error("event interrupt raised by prediction clamps");
  const uint32_t queued = env.readRegister(soft_reg::kEventStatus) & 0x7f;
  if (queued) env.error(std::to_string(queued) + " events queued by prediction clamps");
  ok &= b.checkEvents("hot dies");
  if (b.table_clamps != 0) env.error("clamp bits set on hot dies without a table value");

  // a table value out of range beside more hot reads
  b.exact[{die(3), block + 40, 30, pt}] = b.wire(pt, b.clampSmall(out_of_range, pt, bank));
  const unsigned table_tag = b.send(die(3), block + 40, 30, pt, "table value clamped");
  b.send(die(4), block, 7, pt, "hot hit beside the table clamp");
  ok &= b.drain();
  ok &= expectCompletion(env, table_tag, kOk, kMethodTable);
  b.exact.clear();
  ok &= b.checkPredictionClamps("table clamp");
  if (counter(env, kCntClamp) != table_count + 1) env.error("COUNTER 11 did not count the table clamp once");
  if (b.table_clamps != 1) env.error("the table clamp did not set its completion's clamp bit");
  if (!(env.readRegister(reg::kIrqStatus) & kEventIrq)) env.error("the table clamp raised no event interrupt");
  ok &= b.checkEvents("table clamp");
  return edgeFinish(b, ok && built, std::to_string(sent) + " hot reads");
}

// CONFIRMS OF COMPENSATED FIRST READS
// The die is 45 degrees above T_ref, so every level's term is +21. A pass on a compensated first read, on one clamped to a
// narrowed range, and on an extrapolated and clamped one confirms the zone entry's own levels.
// Later reads under the full range show the entry plus the term, and reads toward a confident
// neighbour with min_conf at the expected confidence and one above it show the count.
TestResult testTempConfirm(uint64_t seed) {
  TopEnv env(edgeOptions(seed));
  Bench b(env);
  if (!bringUpWarm(b, Geometry(), uniformCoefficients(30))) return edgeFinish(b, false, "bring-up");
  const unsigned pt = unsigned((seed + 2) % 4);
  const std::vector<unsigned>& levels = b.levels(pt);
  const unsigned die = 20 + unsigned(seed % 60), block = 3900 + unsigned(seed % 200);
  bool ok = b.teach({{die, block, 0, pt, ramp(levels, -8, 2), 1},
                     {die, block, 1, pt, ramp(levels, 22, 1), 1},
                     {die, block, 2, pt, ramp(levels, -12, -1), 14}});
  Temperatures temperatures = b.geometry.die_temp;
  temperatures[die] = 70;
  ok &= b.writeTemperatures(true, 25, temperatures);
  bool built = ok;

  // passes at exactly the first read, then the entry's centre and its confidence
  auto confirm = [&](unsigned zone, unsigned wordline, const std::string& label, const std::string& reason,
                     bool clamp) {
    const unsigned tag = b.send(die, block, wordline, pt, label);
    built &= b.plan(tag, reason);
    bool clamped = false;
    const LevelOffsets first = b.firstOffsets(b.planned(tag), pt, env.model.active_bank, &clamped);
    if (clamped != clamp || !nonZeroTerm(b, b.planned(tag), pt, env.model.active_bank)) built = false;
    b.exact[{die, block, wordline, pt}] = b.wire(pt, first);
    ok &= b.drain();
    ok &= expectCompletion(env, tag, kOk, kMethodFirst);
    b.exact.clear();

    ok &= b.commit(wideRanges());
    const unsigned centre = unsigned(centreOf(b.geometry, zone));
    built &= b.plan(b.send(die, block, centre, pt, label + ", centre after it"), "none");
    ok &= b.drain();
    b.writeInterp(true, true, b.cache[{die, block, zone}].conf);
    built &= b.plan(b.send(die, block, centre + 3, pt, label + ", at the expected confidence"), "upper", true);
    ok &= b.drain();
    b.writeInterp(true, true, b.cache[{die, block, zone}].conf + 1);
    built &= b.plan(b.send(die, block, centre + 3, pt, label + ", one above it"), "zone confidence");
    ok &= b.drain();
    b.writeInterp(true, true, 2);
  };

  confirm(1, 23, "compensated flat pass", "none", false);
  ok &= b.commit(uniformRanges(-35, 40));
  confirm(1, 23, "compensated and clamped pass", "none", true);
  ok &= b.commit(uniformRanges(-35, -5));
  confirm(0, pick(env, 0, 4), "extrapolated, compensated and clamped pass", "extrapolated from above", true);
  const unsigned zone1 = b.cache[{die, block, 1}].conf, zone0 = b.cache[{die, block, 0}].conf;
  ok &= b.checkPredictionClamps("confirms");
  return edgeFinish(b, ok && built,
                    "confidences after the confirms: zone 1 " + std::to_string(zone1) + ", zone 0 " +
                        std::to_string(zone0));
}

// ERASE, PARITY ERROR AND RESET UNDER COMPENSATION
// Held hits of one block that would update their entries meet an erase of the block, and
// their updates are dropped. A flipped tag bit turns a compensated hit into a compensated miss
// with its parity event. A reset lands while compensated reads run. In the first cycle after
// it TEMP_CFG and a DIE_TEMP word read their reset values, and a read offered from that cycle
// is taken once the sweep ends, with compensation, coefficients and a die temperature written
// during the sweep. After a second reset compensation stays off until written.
TestResult testTempMidTraffic(uint64_t seed) {
  EnvOptions o = edgeOptions(seed);
  o.req_gap = 0;
  TopEnv env(o);
  Bench b(env);
  const Coefficients k = alternatingCoefficients(28, -44);
  if (!bringUpWarm(b, Geometry(), k)) return edgeFinish(b, false, "bring-up");
  const unsigned pt = unsigned(seed % 4);
  const std::vector<unsigned>& levels = b.levels(pt);
  const unsigned first_die = 8 * unsigned(seed % 14);
  const unsigned block = 8600 + unsigned(seed % 200), erased_block = block + 300;
  auto die = [&](unsigned i) { return first_die + i; };
  std::vector<Lesson> lessons;
  for (unsigned i = 0; i < 8; ++i) {
    lessons.push_back({die(i), block, 1, pt, ramp(levels, -14 + 2 * int(i), 2), 1});
    lessons.push_back({die(i), erased_block, 1, pt, ramp(levels, 16 - int(i), -2), 1});
  }
  bool ok = b.teach(lessons);
  Temperatures temperatures = b.geometry.die_temp;
  for (unsigned i = 0; i < 8; ++i) temperatures[die(i)] = i % 2 ? -5 - 4 * int(i) : 55 + 3 * int(i);
  ok &= b.writeTemperatures(true, 20, temperatures);
  ok &= commitWith(b, k, wideRanges(), {{pt, {ramp(levels, 33, -6)}}});
  bool built = ok;

  // erase under held hits that fail to a table step
  std::vector<unsigned> held;
  for (unsigned i = 0; i < 8 && ok; ++i) {
    b.exact[{die(i), erased_block, 23, pt}] = b.wire(pt, b.clampSmall(ramp(levels, 33, -6), pt, env.model.active_bank));
    env.hold_die_status.insert(die(i));
    held.push_back(b.send(die(i), erased_block, 23, pt, "held over the erase"));
  }
  ok &= waitFirstOps(env, held, "first ops of the held hits");
  for (unsigned i = 0; i < 8; ++i) env.sendErase(die(i), erased_block);
  env.run(200);
  for (unsigned i = 0; i < 8; ++i) b.erased(die(i), erased_block);
  for (unsigned i = 0; i < 8; ++i) env.hold_die_status.erase(die(i));
  ok &= b.drain();
  for (unsigned tag : held) ok &= expectCompletion(env, tag, kOk, kMethodTable);
  b.exact.clear();
  for (unsigned i = 0; i < 8 && ok; ++i) {
    built &= b.plan(b.send(die(i), erased_block, 23, pt, "erased block, compensated miss"), "miss");
  }
  ok &= b.drain();

  // a parity error in the tag of one compensated entry
  env.apbWrite(reg::kIrqEnable, 1u << kIrqParity);
  env.apbDrain();
  popEvents(env);
  const Key poisoned{die(2), block, 1};
  const int way = env.model.cache.poisonWay(cacheKey(poisoned.die, poisoned.block, poisoned.zone), env.cycle());
  if (way < 0) {
    env.error("the reference model holds no way for the poisoned key");
    ok = false;
  } else {
    ok &= b.flipTag(foldSet(poisoned), unsigned(way), unsigned(env.rng() % Bench::kTagWayBits));
  }
  b.forget(poisoned);
  const unsigned parity_tag = b.send(poisoned.die, poisoned.block, 23, pt, "compensated hit turned into a miss");
  built &= b.plan(parity_tag, "miss");
  built &= nonZeroTerm(b, b.planned(parity_tag), pt, env.model.active_bank);
  for (unsigned i = 4; i < 8; ++i) built &= b.plan(b.send(die(i), block, 23, pt, "compensated hit beside it"), "none");
  ok &= b.drain();
  bool found = false;
  for (const HealthEvent& ev : popEvents(env)) {
    const bool of_key = ev.code == kEvParity && ev.die == poisoned.die && ev.block == poisoned.block && ev.zone == 1;
    if (!of_key || (ev.ctx != parity_tag && ev.ctx != kCtxNone)) {
      env.error("event of code " + std::to_string(ev.code) + " for die " + std::to_string(ev.die) + " block " +
                std::to_string(ev.block) + " context " + std::to_string(ev.ctx) + " after the parity error");
    }
    found |= of_key && ev.ctx == parity_tag;
  }
  if (!found) env.error("no parity event for the compensated lookup");
  if (!((env.readRegister(reg::kIrqStatus) >> kIrqParity) & 1)) env.error("parity interrupt not raised");
  env.apbWrite(reg::kIrqStatus, 1u << kIrqParity);
  env.apbWrite(reg::kIrqEnable, 0);
  env.apbDrain();

  // reset among compensated reads
  for (unsigned i = 0; i < 8; ++i) {
    b.send(die(i), block, pick(env, 0, 6), pt, "before the reset");
    b.send(die(i), block + 1, pick(env, 0, 63), pt, "before the reset");
  }
  env.run(pick(env, 8, 40));
  const unsigned live = env.liveJobs();
  b.reset(pick(env, 2, 13));
  const unsigned word = unsigned(env.rng() % 32);
  uint32_t cfg_after = ~0u, word_after = ~0u;
  bool cfg_error = true, word_error = true;
  env.apbRead(reg::kTempCfg, [&](uint32_t data, bool slverr) {
    cfg_after = data;
    cfg_error = slverr;
  });
  env.apbRead(uint16_t(reg::kDieTemp + 4 * word), [&](uint32_t data, bool slverr) {
    word_after = data;
    word_error = slverr;
  });
  const uint64_t reset_end = env.cycle();
  uint64_t first_access = 0;
  env.apbWrite(reg::kIrqEnable, 0, [&](bool) { first_access = env.cycle(); });
  Geometry warm = Geometry();
  warm.temp_enable = true;
  warm.temp_ref = -10;
  warm.die_temp[die(5)] = 50;
  env.writeScalars(o.config);
  env.apbWrite(reg::kZone0, uint32_t(warm.zone[0]));
  env.apbWrite(reg::kZone1, uint32_t(warm.zone[1]));
  env.apbWrite(reg::kZone2, uint32_t(warm.zone[2]));
  env.apbWrite(reg::kWlLast, uint32_t(warm.wl_last));
  env.apbWrite(reg::kInterpCfg, warm.interpCfg());
  env.apbWrite(reg::kTempCfg, warm.tempCfg(), b.refusal("TEMP_CFG write during the sweep"));
  env.apbWrite(temperatureAddress(die(5)), warm.dieTempWord(die(5) / 4), b.refusal("DIE_TEMP write during the sweep"));
  b.load_coefficients = alternatingCoefficients(-50, 36);
  b.queue(wideRanges());
  env.apbWrite(reg::kBank, 1, b.refusal("bank commit"));
  b.geometry = warm;
  const unsigned first = b.send(die(5), block, pick(env, 0, 63), pt, "first cycle after the sweep");
  b.rebind(first, env.model.active_bank ^ 1);
  bool loaded = false;
  ok &= takenAtFirstReady(env, first, loaded);
  if (cfg_after != reg::kTempCfgReset || cfg_error) {
    env.error("TEMP_CFG reads " + std::to_string(cfg_after) + (cfg_error ? " with PSLVERR" : "") +
              " in the first cycle after reset");
  }
  if (word_after != kDieTempWordReset || word_error) {
    env.error("DIE_TEMP word " + std::to_string(word) + " reads " + std::to_string(word_after) +
              (word_error ? " with PSLVERR" : "") + " in the first cycle after reset");
  }
  if (first_access == 0 || first_access > reset_end + 8 || !loaded) built = false;
  built &= b.plan(first, "miss");
  built &= nonZeroTerm(b, b.planned(first), pt, env.model.active_bank);
  ok &= b.drain();
  ok &= expectCompletion(env, first, kOk, kMethodFirst);
  ok &= b.checkPredictionClamps("first read after reset");

  // second reset: compensation off until written
  b.reset(pick(env, 2, 13));
  if (env.readRegister(reg::kTempCfg) != reg::kTempCfgReset) env.error("TEMP_CFG not at reset after a second reset");
  for (unsigned w = 0; w < 32; ++w) {
    const uint32_t value = env.readRegister(uint16_t(reg::kDieTemp + 4 * w));
    if (value != kDieTempWordReset) env.error("DIE_TEMP word " + std::to_string(w) + " reads " + std::to_string(value) + " after a second reset");
  }
  env.writeScalars(o.config);
  ok &= b.commit(wideRanges()) && b.commit(wideRanges());
  ok &= env.waitReady();
  ok &= b.writeGeometry(Geometry());
  const unsigned cold = b.send(die(5), block, pick(env, 0, 63), pt, "after the second reset, not written");
  built &= b.plan(cold, "miss");
  ok &= b.drain();
  Temperatures hot = b.geometry.die_temp;
  hot[die(5)] = 90;
  ok &= b.writeTemperatures(true, 25, hot);
  const unsigned written = b.send(die(5), block + 2, pick(env, 0, 63), pt, "after the second reset, written");
  built &= b.plan(written, "miss");
  built &= nonZeroTerm(b, b.planned(written), pt, env.model.active_bank);
  ok &= b.drain();
  ok &= b.checkPredictionClamps("after the second reset");
  return edgeFinish(b, ok && built && live > 0, std::to_string(live) + " jobs live at the first reset");
}

// A FIRST STEP PICKED AS ITS COMPENSATED OFFSETS ARE WRITTEN
// The rounds of edge_eligible_die on four dies at 90, -10, 60 and 5 degrees with T_ref 25,
// with extrapolation on and a range narrowed to -36 to 36, so that every hit carries a term.
TestResult testTempEligibleDie(uint64_t seed) {
  EnvOptions o = edgeOptions(seed);
  o.req_gap = 0;
  o.op_stall = 0;
  o.opst_gap = 0;
  TopEnv env(o);
  Bench b(env);
  Geometry g;
  g.min_conf = 1;
  if (!bringUpWarm(b, g, spreadCoefficients(seed + 3))) return edgeFinish(b, false, "bring-up");
  const unsigned pt = unsigned(seed % 4);
  const std::vector<unsigned>& levels = b.levels(pt);
  const unsigned first_die = 4 * unsigned(seed % 28);
  const unsigned block = 4700 + unsigned(seed % 100), background_block = 4800 + unsigned(seed % 100);
  std::vector<Lesson> lessons;
  for (unsigned i = 0; i < 4; ++i) {
    const unsigned d = first_die + i;
    lessons.push_back({d, block, 0, pt, ramp(levels, -24 + 7 * int(i), 3), 0});
    lessons.push_back({d, block, 1, pt, ramp(levels, 20 - 5 * int(i), -2), 0});
    lessons.push_back({d, block, 2, pt, ramp(levels, -12 + 4 * int(i), 1), 0});
    lessons.push_back({d, block, 3, pt, ramp(levels, 30 - 6 * int(i), 2), 0});
  }
  bool ok = b.teach(lessons);
  Temperatures temperatures = b.geometry.die_temp;
  const int degrees[4] = {90, -10, 60, 5};
  for (unsigned i = 0; i < 4; ++i) temperatures[first_die + i] = degrees[i];
  ok &= b.writeTemperatures(true, 25, temperatures);
  ok &= commitWith(b, spreadCoefficients(seed + 3), uniformRanges(-36, 36));
  bool built = ok;
  for (unsigned i = 0; i < 4; ++i) {
    Expectation e;
    e.delta = b.geometry.delta(first_die + i);
    built &= nonZeroTerm(b, e, pt, env.model.active_bank);
  }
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

// LATENCY OF COMPENSATED HITS
// Request to first op of flat and extrapolated hits on 32 dies, each at least 30 degrees from
// T_ref so that every hit carries a non-zero term, under background misses on dies 64 to 127.
TestResult testTempLatency(uint64_t seed) {
  EnvOptions o = edgeOptions(seed);
  o.config.usec_div = 320;
  o.op_stall = 0;
  o.cpl_stall = 0;
  o.req_gap = 0;
  TopEnv env(o);
  Bench b(env);
  Geometry g;
  g.min_conf = 1;
  if (!bringUpWarm(b, g, spreadCoefficients(seed))) return edgeFinish(b, false, "bring-up");
  const unsigned pt = unsigned(seed % 4);
  const std::vector<unsigned>& levels = b.levels(pt);
  const unsigned dies = 32, block = 640;
  std::vector<Lesson> lessons;
  for (unsigned d = 0; d < dies; ++d) {
    lessons.push_back({d, block, 0, pt, ramp(levels, -22, 2), 0});
    lessons.push_back({d, block, 1, pt, ramp(levels, 20, -1), 0});
    lessons.push_back({d, block, 2, pt, ramp(levels, -16, 1), 0});
    lessons.push_back({d, block, 3, pt, ramp(levels, 24, 2), 0});
  }
  bool ok = b.teach(lessons);
  Temperatures temperatures = b.geometry.die_temp;
  for (unsigned d = 0; d < dies; ++d) temperatures[d] = d % 2 ? -5 - int(d) : 55 + int(d);
  ok &= b.writeTemperatures(true, 25, temperatures);
  ok &= commitWith(b, spreadCoefficients(seed), uniformRanges(-40, 40));
  bool built = ok;
  b.tag_end = 64;

  unsigned compensated = 0, clamped = 0;
  const HitLatency run = hitLatency(b, dies, 100, "compensated", [&](unsigned die) {
    const unsigned choice = unsigned(env.rng() % 3);
    const unsigned w = choice == 0 ? 23 : choice == 1 ? pick(env, 0, 6) : pick(env, 56, 90);
    const unsigned tag = b.send(die, block, w, pt, "latency");
    built &= b.plan(tag, choice == 0 ? "none" : choice == 1 ? "extrapolated from above" : "extrapolated from below");
    compensated += nonZeroTerm(b, b.planned(tag), pt, env.model.active_bank) ? 1 : 0;
    bool clamp = false;
    b.firstOffsets(b.planned(tag), pt, env.model.active_bank, &clamp);
    clamped += clamp ? 1 : 0;
    return tag;
  });
  ok &= run.ok;
  char note[180];
  std::snprintf(note, sizeof note,
                "latency over %zu compensated hits (%u with a non-zero term, %u clamped): max %llu, mean %.2f cycles",
                run.latency.size(), compensated, clamped, static_cast<unsigned long long>(run.worst), run.mean);
  return edgeFinish(b, ok && built && run.latency.size() >= 100 && compensated == run.latency.size(), note);
}

// A COMPENSATED FIRST READ REPEATED AFTER A DIE-INVALIDATE
// Dies alternately at 55 and -5 degrees with T_ref 25 and a coefficient per level of both
// signs, none zero, so that every first read carries a term, and legal ranges of -25 to 25, so
// that some first reads clamp. Each case runs on a die of its own, once with a die-invalidate
// meeting its first step's SET_OFFSETS and once its READ: a flat, an interpolated and an
// extrapolated hit that pass at their first read, hits that fail it and pass at the defaults
// or at a table step, and misses that pass at their first read or at a table step. Every READ
// of the repeated step carries the compensated, clamped first-read offsets (the reference
// model checks the READ that met the invalidate too), COUNTER 26 counts the first read once,
// and the job completes once with its status, method and read count. Later reads show its
// single cache update: a first-read pass after a hit confirms the entry (its confidence, seen
// through min_conf, up by one), a miss passing at its first read stores nothing, and every
// other pass stores the offsets it read less the term.
struct InvalidateCase {
  const char* name;
  unsigned zone;        // zone of the read, whose entry the follow-up reads check
  unsigned low, high;   // wordlines of the read
  const char* reason;   // the lookup as the bench plans it
  unsigned method;      // where the job passes
  bool hit;
};

const InvalidateCase kInvalidateCases[] = {
    {"flat hit", 1, 23, 23, "none", kMethodFirst, true},
    {"interpolated hit", 1, 26, 29, "upper", kMethodFirst, true},
    {"extrapolated hit", 0, 0, 4, "extrapolated from above", kMethodFirst, true},
    {"hit to the defaults", 1, 23, 23, "none", kMethodDefault, true},
    {"hit to a table step", 1, 23, 23, "none", kMethodTable, true},
    {"miss", 1, 20, 28, "miss", kMethodFirst, false},
    {"miss to a table step", 1, 20, 28, "miss", kMethodTable, false},
};

TestResult testTempInvalidate(uint64_t seed) {
  TopEnv env(edgeOptions(seed));
  Bench b(env);
  Coefficients k = spreadCoefficients(seed + 5);
  for (int& value : k) value = value ? value : 29;
  if (!bringUpWarm(b, Geometry(), k)) return edgeFinish(b, false, "bring-up");
  const unsigned pt = unsigned(seed % 4);
  const std::vector<unsigned>& levels = b.levels(pt);
  const size_t cases = sizeof kInvalidateCases / sizeof kInvalidateCases[0];
  const unsigned first_die = 2 * unsigned(seed % 40);
  const unsigned block = 9300 + unsigned(seed % 300);
  auto die = [&](unsigned i) { return (first_die + i) % 128; };
  // Zone 0 far above zone 1, so that a read below zone 0's centre extrapolates past the range.
  // The zone after the confirmed one is confident, so that min_conf shows the confirmed count.
  std::vector<Lesson> lessons;
  for (unsigned i = 0; i < 2 * cases; ++i) {
    const InvalidateCase& c = kInvalidateCases[i / 2];
    if (!c.hit) continue;
    lessons.push_back({die(i), block, 0, pt, ramp(levels, 50, 1), 1});
    lessons.push_back({die(i), block, 1, pt, ramp(levels, 6 + int(i % 3), -2), c.zone == 0 ? 12u : 1u});
    lessons.push_back({die(i), block, 2, pt, ramp(levels, -14, 3), 12});
  }
  bool ok = b.teach(lessons);
  Temperatures temperatures = b.geometry.die_temp;
  for (unsigned i = 0; i < 2 * cases; ++i) temperatures[die(i)] = i % 2 ? -5 : 55;
  ok &= b.writeTemperatures(true, 25, temperatures);
  const LevelOffsets table_value = alternating(levels, -22, 21);
  ok &= commitWith(b, k, uniformRanges(-25, 25), {{pt, {table_value}}});
  const unsigned bank = env.model.active_bank;
  bool built = ok;
  unsigned done = 0, clamped_cases = 0, repeated_reads = 0;

  for (unsigned i = 0; i < 2 * cases && ok; ++i) {
    const InvalidateCase& c = kInvalidateCases[i / 2];
    const unsigned type = i % 2 ? kOpRead : kOpSetOffsets;
    const unsigned d = die(i);
    const std::string label = std::string(c.name) + (type == kOpRead ? ", READ invalidated" : ", SET_OFFSETS invalidated");
    const unsigned centre = unsigned(centreOf(b.geometry, c.zone));
    const unsigned w = pick(env, c.low, c.high);
    const Expectation e = b.predict(readRequest(0, d, block, w, pt), b.geometry);
    bool clamped = false;
    const LevelOffsets first = b.wire(pt, b.firstOffsets(e, pt, bank, &clamped));
    const LevelOffsets defaults = b.wire(pt, b.defaultOffsets(e, pt, bank));
    const LevelOffsets table = b.wire(pt, b.clampSmall(table_value, pt, bank));
    const LevelOffsets pass = c.method == kMethodFirst ? first : c.method == kMethodDefault ? defaults : table;
    if (!nonZeroTerm(b, e, pt, bank)) built = false;
    if (c.method != kMethodFirst && b.same(pass, first, pt)) built = false;
    if (c.method == kMethodTable && c.hit && b.same(pass, defaults, pt)) built = false;
    clamped_cases += clamped ? 1 : 0;
    const Address address{d, block, w, pt};
    b.exact[address] = pass;

    // the first step meets the invalidate with its op outstanding
    b.invalidate(d);
    const size_t from = env.ops.size();
    const size_t completions_before = env.completions.size();
    const unsigned tag = b.send(d, block, w, pt, label);
    built &= b.plan(tag, c.reason);
    const bool seen = b.taintAt(tag, d, type, from);
    const uint64_t accepted = env.accept_cycle[tag];
    const size_t after = env.ops.size();
    ok &= seen && b.drain();
    b.exact.clear();

    // repeated at the same offsets under a new step number, beginning with SET_OFFSETS
    unsigned first_type = 99;
    for (size_t n = after; n < env.ops.size() && first_type == 99; ++n) {
      if (env.ops[n].header.ctx == tag) first_type = env.ops[n].header.type;
    }
    if (seen && first_type != kOpSetOffsets) {
      env.error(label + ": first op after the invalidate has type " + std::to_string(first_type) +
                ", expected SET_OFFSETS");
    }
    if (b.opsOf(tag, type, from) < 2) built = false;
    const std::vector<LevelOffsets> reads = b.readsSince({d, block, w, pt}, accepted);
    if (reads.empty() || !b.same(reads.front(), first, pt)) {
      env.error(label + ": the repeated first read is at " + (reads.empty() ? "nothing" : b.text(reads.front(), pt)) +
                ", expected " + b.text(first, pt));
    } else {
      ++repeated_reads;
    }

    // one completion with its status, method and read count
    unsigned completions = 0;
    for (size_t n = completions_before; n < env.completions.size(); ++n) completions += env.completions[n].tag == tag;
    if (completions != 1) env.error(label + ": " + std::to_string(completions) + " completions");
    ok &= expectCompletion(env, tag, kOk, int(c.method));
    const Completion* done_c = lastCompletion(env, tag);
    const unsigned steps = c.method == kMethodFirst ? 1 : c.method == kMethodDefault ? 2 : c.hit ? 3 : 2;
    if (done_c && (done_c->hit != c.hit || done_c->reads != steps + 1)) {
      env.error(label + ": completion hit " + std::to_string(done_c->hit) + " read count " +
                std::to_string(done_c->reads) + ", expected " + std::to_string(c.hit) + " and " + std::to_string(steps + 1));
    }
    ok &= b.checkPredictionClamps(label);

    // the cache after it: the entry at the centre, and for a confirm its confidence
    const std::string after_label = label + ", read after it";
    const unsigned zone_centre = b.send(d, block, centre, pt, after_label);
    built &= b.plan(zone_centre, !c.hit && c.method == kMethodFirst ? "miss" : "none");
    ok &= b.drain();
    if (c.hit && c.method == kMethodFirst) {
      b.writeInterp(true, true, b.cache[{d, block, c.zone}].conf);
      built &= b.plan(b.send(d, block, centre + 3, pt, after_label + ", at the expected confidence"), "upper", true);
      ok &= b.drain();
      b.writeInterp(true, true, b.cache[{d, block, c.zone}].conf + 1);
      built &= b.plan(b.send(d, block, centre + 3, pt, after_label + ", one above it"), "zone confidence");
      ok &= b.drain();
      b.writeInterp(true, true, 2);
    }
    ++done;
  }
  built &= clamped_cases >= 2;
  ok &= b.checkPredictionClamps("invalidated first reads");
  return edgeFinish(b, ok && built && done == 2 * cases,
                    std::to_string(done) + " first steps invalidated, " + std::to_string(repeated_reads) +
                        " repeated first reads at the compensated offsets, " + std::to_string(clamped_cases) + " clamped");
}

// COMPENSATED FIRST READS OF XOR MEMBERS
// Four stripes of four dies, whose last die holds the job that fails its hard and soft reads,
// so that its other three dies are read as members. The member dies sit at twelve
// temperatures from -40 to 95 degrees with T_ref 25, and their entries make flat,
// interpolated and extrapolated hits, hits whose neighbour is missing, and misses, some of
// them clamped to the range of -30 to 30. Some members, on dies nearer T_ref so that their
// steps read apart, fail their first read, or their first two, and pass at the defaults or
// at the table step. The harness checks every member READ
// against the reference model. The test works out each member's reads itself from the bench,
// and the model must have checked every member's first read with its term.
struct MemberCase {
  std::vector<std::pair<unsigned, LevelOffsets>> entries;  // zone and value taught on the member's die
  const char* reason;  // the lookup as the bench plans it
  unsigned fails;      // DATA_OUTs whose hard decodes fail
};

struct MemberRound {
  unsigned low, high;  // wordlines of the stripe's page
  std::array<int, 3> degrees;
  std::array<MemberCase, 3> members;
};

TestResult testTempXorMembers(uint64_t seed) {
  if (g_lean_build) {
    TestResult result;
    result.note = "needs the build with XOR recovery";
    return result;
  }
  TopEnv env(edgeOptions(seed));
  Bench b(env);
  Coefficients k = spreadCoefficients(seed + 2);
  for (int& value : k) value = value ? value : -33;
  if (!bringUpWarm(b, Geometry(), k)) return edgeFinish(b, false, "bring-up");
  const unsigned pt = unsigned(seed % 4);
  const std::vector<unsigned>& levels = b.levels(pt);
  const unsigned base = unsigned(seed % 10);
  const unsigned first_block = 7700 + 4 * unsigned(seed % 100);
  auto stripeDie = [&](unsigned round, unsigned m) { return base + round + 16 * m; };  // m 3 holds the job
  const std::vector<MemberRound> rounds = {
      {23, 23, {70, -15, 45},
       {{{{{1, ramp(levels, -10, 3)}}, "none", 0},
         {{}, "miss", 0},
         {{{1, ramp(levels, 12, -2)}}, "none", 1}}}},
      {26, 29, {95, 0, -30},
       {{{{{1, ramp(levels, -6, 2)}, {2, ramp(levels, 14, -3)}}, "upper", 0},
         {{{1, ramp(levels, 8, -1)}}, "neighbour missing", 2},
         {{}, "miss", 1}}}},
      {0, 4, {60, 10, -40},
       {{{{{0, ramp(levels, 24, 1)}, {1, ramp(levels, -4, -2)}}, "extrapolated from above", 0},
         {{{0, ramp(levels, -22, 2)}, {1, ramp(levels, 6, 1)}}, "extrapolated from above", 1},
         {{}, "miss", 0}}}},
      {57, 63, {85, 30, -20},
       {{{{{3, ramp(levels, -24, -1)}, {2, ramp(levels, 4, 2)}}, "extrapolated from below", 0},
         {{}, "miss", 1},
         {{{3, ramp(levels, 10, 1)}}, "neighbour missing", 0}}}},
  };

  std::vector<Lesson> lessons;
  Temperatures temperatures = b.geometry.die_temp;
  for (unsigned r = 0; r < rounds.size(); ++r) {
    for (unsigned m = 0; m < 3; ++m) {
      const unsigned d = stripeDie(r, m);
      for (const auto& entry : rounds[r].members[m].entries) {
        lessons.push_back({d, first_block + r, entry.first, pt, entry.second, 1});
      }
      temperatures[d] = rounds[r].degrees[m];
      b.managed_dies.insert(d);
    }
  }
  bool ok = b.teach(lessons);
  ok &= b.writeTemperatures(true, 25, temperatures);

  // the last bank carries the stripes
  const LevelOffsets table_value = alternating(levels, 21, -19);
  const Ranges ranges = uniformRanges(-30, 30);
  b.load_coefficients = k;
  b.queue(ranges, {{pt, {table_value}}});
  for (unsigned r = 0; r < rounds.size(); ++r) {
    env.writeStripe(r, {stripeDie(r, 0), stripeDie(r, 1), stripeDie(r, 2), stripeDie(r, 3)});
  }
  ok &= env.apbDrain(200000) && env.commitBank();
  const unsigned bank = env.model.active_bank;
  bool built = ok;
  b.tag_end = 200;

  unsigned checked = 0, compensated = 0, clamped = 0, later = 0;
  for (unsigned r = 0; r < rounds.size() && ok; ++r) {
    const MemberRound& round = rounds[r];
    const unsigned block = first_block + r;
    const unsigned wordline = pick(env, round.low, round.high);
    const unsigned owner = stripeDie(r, 3);
    const unsigned cw = unsigned(env.rng() % 4);
    const RefModel::MemberTally before = env.model.member_tally;

    // what each member must read, worked out by the bench
    std::array<std::vector<LevelOffsets>, 3> expected;
    for (unsigned m = 0; m < 3; ++m) {
      const MemberCase& c = round.members[m];
      const unsigned d = stripeDie(r, m);
      const Expectation e = b.predict(readRequest(0, d, block, wordline, pt), b.geometry);
      if (e.reason != c.reason || !nonZeroTerm(b, e, pt, bank)) {
        env.error("test bug: round " + std::to_string(r) + " member die " + std::to_string(d) + " was built as " +
                  c.reason + " but is " + e.reason);
        built = false;
      }
      bool first_clamped = false;
      expected[m].push_back(b.wire(pt, b.firstOffsets(e, pt, bank, &first_clamped)));
      clamped += first_clamped ? 1 : 0;
      if (c.fails >= 1 && e.hit) expected[m].push_back(b.wire(pt, b.defaultOffsets(e, pt, bank)));
      if (expected[m].size() <= c.fails) expected[m].push_back(b.wire(pt, b.clampSmall(table_value, pt, bank)));
      if (expected[m].size() != c.fails + 1) built = false;
      for (size_t s = 1; s < expected[m].size(); ++s) {
        if (b.same(expected[m][s], expected[m][s - 1], pt)) built = false;
      }
      if (c.fails) env.hard_fail_count[d] = c.fails;
    }

    env.hard_fail_die[owner] = 1u << cw;
    env.soft_fail_die[owner] = 1u << cw;
    const unsigned tag = 250;
    env.send(readRequest(tag, owner, block, wordline, pt, 1u << cw));
    ok &= env.runUntil([&] { return env.accept_cycle.count(tag) != 0; }, 20000, "the job taken");
    const uint64_t accepted = env.accept_cycle[tag];
    ok &= b.drain(3000000);
    ok &= expectCompletion(env, tag, kOk, kMethodXor);
    env.hard_fail_die.erase(owner);
    env.soft_fail_die.erase(owner);

    for (unsigned m = 0; m < 3; ++m) {
      const unsigned d = stripeDie(r, m);
      const std::vector<LevelOffsets> reads = b.readsSince({d, block, wordline, pt}, accepted);
      const std::string who = "round " + std::to_string(r) + " member die " + std::to_string(d) + " (" +
                              round.members[m].reason + ", " + std::to_string(round.degrees[m]) + " degrees)";
      if (reads.size() != expected[m].size()) {
        env.error(who + ": " + std::to_string(reads.size()) + " reads, expected " + std::to_string(expected[m].size()));
        continue;
      }
      for (size_t s = 0; s < reads.size(); ++s) {
        if (!b.same(reads[s], expected[m][s], pt)) {
          env.error(who + ": read " + std::to_string(s) + " at " + b.text(reads[s], pt) + ", expected " +
                    b.text(expected[m][s], pt));
        }
      }
      later += unsigned(reads.size() - 1);
    }
    const RefModel::MemberTally& after = env.model.member_tally;
    checked += unsigned(after.first_reads - before.first_reads);
    compensated += unsigned(after.compensated - before.compensated);
    if (after.modelled - before.modelled != 3 || after.first_reads - before.first_reads != 3) {
      env.error("round " + std::to_string(r) + ": the reference model checked " +
                std::to_string(after.first_reads - before.first_reads) + " member first reads of " +
                std::to_string(after.modelled - before.modelled) + " members it modelled, expected 3 of 3");
    }
  }
  built &= clamped >= 1 && later >= 5;
  return edgeFinish(b, ok && built && checked == 3 * rounds.size() && compensated == checked,
                    std::to_string(checked) + " member first reads checked by the model, " + std::to_string(compensated) +
                        " with a term, " + std::to_string(clamped) + " clamped, " + std::to_string(later) +
                        " later member reads");
}

}  // namespace

TestRegistration temp_offsets_registration("temp_offsets", testTempOffsets);
TestRegistration temp_term_extremes_registration("temp_term_extremes", testTempTermExtremes);
TestRegistration temp_writes_registration("temp_writes", testTempWrites);
TestRegistration temp_bank_commit_registration("temp_bank_commit", testTempBankCommit);
TestRegistration temp_relearn_registration("temp_relearn", testTempRelearn);
TestRegistration temp_hot_clamp_registration("temp_hot_clamp", testTempHotClamp);
TestRegistration temp_confirm_registration("temp_confirm", testTempConfirm);
TestRegistration temp_mid_traffic_registration("temp_mid_traffic", testTempMidTraffic);
TestRegistration temp_eligible_die_registration("temp_eligible_die", testTempEligibleDie);
TestRegistration temp_latency_registration("temp_latency", testTempLatency);
TestRegistration temp_invalidate_registration("temp_invalidate", testTempInvalidate);
TestRegistration temp_xor_members_registration("temp_xor_members", testTempXorMembers);

}  // namespace prediction

}  // namespace rrm_dv
