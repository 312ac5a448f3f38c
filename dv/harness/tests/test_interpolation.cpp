#include <algorithm>
#include <cstdio>
#include <random>
#include <string>

#include "../ref_model.h"
#include "test_check.h"

using namespace rrm_dv;

namespace {

IntakeRegisters registersOf(unsigned zone0, unsigned zone1, unsigned zone2, unsigned wl_last, bool enable = true,
                            bool edge = false) {
  IntakeRegisters r;
  r.zone = {zone0, zone1, zone2};
  r.wl_last = wl_last;
  r.interp_cfg = 0x200 | (enable ? 1u : 0u) | (edge ? 2u : 0u);
  return r;
}

std::string caseName(const char* what, unsigned wordline) { return std::string(what) + " at wordline " + std::to_string(wordline); }

bool expect(TestCount& count, const IntakeRegisters& r, unsigned wordline, bool neighbour, unsigned other,
            unsigned weight, const char* what, bool extrapolate = false) {
  const Interpolation i = interpolationOf(r, wordline);
  const bool same = i.neighbour == neighbour &&
                    (!neighbour || (i.other == other && i.weight == weight && i.extrapolate == extrapolate));
  if (!same) {
    std::printf("  wordline %u: neighbour %d zone %u weight %u extrapolate %d\n", wordline, i.neighbour, i.other,
                i.weight, i.extrapolate);
  }
  return count.check(same, caseName(what, wordline));
}

// BRUTE-FORCE PAIR CHOICE
// Zones are found by walking the wordlines, centres by stepping up from below and the
// weight by repeated subtraction, so that nothing is shared with the model's arithmetic.
struct BruteZone {
  long first = 0;
  long last = 0;
  long members = 0;
  long centre = 0;
};

struct BruteChoice {
  bool neighbour = false;
  bool extrapolate = false;
  unsigned other = 0;
  unsigned weight = 0;
};

unsigned bruteZoneOf(const std::array<unsigned, 3>& boundary, long wordline) {
  for (unsigned z = 3; z > 0; --z) {
    if (wordline >= long(boundary[z - 1])) return z;
  }
  return 0;
}

BruteChoice bruteChoice(const std::array<unsigned, 3>& boundary, unsigned wl_last, bool enable, bool edge,
                        long wordline) {
  BruteZone zones[4];
  const long starts[4] = {0, long(boundary[0]), long(boundary[1]), long(boundary[2])};
  for (unsigned z = 0; z < 4; ++z) {
    zones[z].first = starts[z];
    zones[z].last = z < 3 ? starts[z + 1] - 1 : long(wl_last);
    for (long w = zones[z].first; w <= zones[z].last; ++w) ++zones[z].members;
    long c = -4096;
    while (2 * (c + 1) <= zones[z].first + zones[z].last) ++c;
    zones[z].centre = c;
  }
  BruteChoice choice;
  const unsigned z = bruteZoneOf(boundary, wordline);
  const BruteZone& own = zones[z];
  if (!enable || own.members == 0 || wordline == own.centre) return choice;

  // candidates in order of preference: the read's own side, then across with the edge bit
  std::vector<std::pair<int, bool>> candidates;
  if (wordline < own.centre) {
    candidates.push_back({int(z) - 1, false});
    if (edge) candidates.push_back({int(z) + 1, true});
  } else {
    candidates.push_back({int(z) + 1, false});
    if (edge) candidates.push_back({int(z) - 1, true});
  }
  for (const auto& candidate : candidates) {
    const int m = candidate.first;
    if (m < 0 || m > 3 || zones[m].members == 0 || zones[m].centre == own.centre) continue;
    long span = 0;
    for (long x = std::min(own.centre, zones[m].centre); x < std::max(own.centre, zones[m].centre); ++x) ++span;
    long distance = 0;
    for (long x = std::min(own.centre, wordline); x < std::max(own.centre, wordline); ++x) ++distance;
    long rest = 16 * distance;
    unsigned t = 0;
    while (rest >= span && t < 15) {
      rest -= span;
      ++t;
    }
    choice.neighbour = true;
    choice.extrapolate = candidate.second;
    choice.other = unsigned(m);
    choice.weight = t;
    return choice;
  }
  return choice;
}

// ARITHMETIC BY HAND
// r = round((n - z) * t / 16), halves away from zero, worked in quarters of the product
int handRound(int difference, int weight) {
  const int product = difference * weight;
  const int magnitude = product < 0 ? -product : product;
  int whole = 0;
  int rest = magnitude;
  while (rest >= 16) {
    rest -= 16;
    ++whole;
  }
  if (2 * rest >= 16) ++whole;
  return product < 0 ? -whole : whole;
}

LevelMapEntry rangeOf(unsigned page_type, int minimum, int maximum) {
  LevelMapEntry entry;
  entry.page_type = page_type;
  entry.minimum = minimum;
  entry.maximum = maximum;
  return entry;
}

// A reference model with zones of 16, WL_LAST 63 and a level map in which the CSB page holds
// levels 3 and 11 and the LSB page level 7
void prepareModel(RefModel& model, uint32_t interp_cfg) {
  model.reset();
  TableBank& bank = model.banks[0];
  for (unsigned level = 0; level < kQlcLevels; ++level) bank.level_map[level] = rangeOf(2, -64, 63);
  bank.level_map[7] = rangeOf(0, 3, 20);     // zero lies below the range
  bank.level_map[3] = rangeOf(1, -64, 63);
  bank.level_map[11] = rangeOf(1, -64, -5);  // zero lies above the range
  bank.length = {1, 1, 1, 1};
  model.config.zone = {16, 32, 48};
  model.config.wl_last = 63;
  model.config.interp_cfg = interp_cfg;
  // The cases end a job at its pass and read its update there, so the valley search, which
  // would follow a pass at the defaults or a table step, is off
  model.config.valley_cfg &= ~(1u << 8);
  model.intakeWrite(0);
}

void teach(RefModel& model, unsigned block, unsigned zone, int level3, int level11, unsigned times, uint64_t& now) {
  CacheOp op;
  op.die = 2;
  op.block = block;
  op.key = cacheKey(2, block, zone);
  op.page_type = 1;
  op.levels = (1u << 3) | (1u << 11);
  op.offsets[3] = int8_t(level3);
  op.offsets[11] = int8_t(level11);
  for (unsigned n = 0; n < times; ++n) {
    now += 100;
    op.time = now;
    op.lookup_time = now;
    model.cache.update(op, now);
  }
  now += 100;
}

Request readAt(unsigned tag, unsigned page_type, unsigned block, unsigned wordline) {
  Request r;
  r.tag = tag;
  r.die = 2;
  r.page_type = page_type;
  r.mask = 1;
  r.block = block;
  r.wordline = wordline;
  return r;
}

// One step of one codeword: the READ at the given levels, its DATA_OUT and its decode
bool step(RefModel& model, unsigned tag, const LevelOffsets& levels, unsigned& step_number, bool pass) {
  if (!model.onRead(tag, levels).empty()) return false;
  if (!model.onDataOut(tag, 1, 0, ++step_number).empty()) return false;
  model.onDecode(tag, 0, pass ? kClassPass : kClassFail);
  return true;
}

Completion completionOf(unsigned tag, unsigned method, bool hit, unsigned reads) {
  Completion c;
  c.tag = tag;
  c.status = kOk;
  c.pass = 1;
  c.method = method;
  c.hit = hit;
  c.reads = reads;
  return c;
}

bool completes(RefModel& model, const Completion& completion, uint64_t time) {
  const std::string why = model.onCompletion(completion, time, 0);
  if (!why.empty()) std::printf("  %s\n", why.c_str());
  return why.empty();
}

int confidenceOf(RefModel& model, unsigned block, unsigned zone, uint64_t& now) {
  now += 100;
  const std::vector<CacheLookup> outcomes = model.cache.lookup(cacheKey(2, block, zone), 1, now);
  return outcomes.size() == 1 && outcomes.front().hit ? int(outcomes.front().confidence) : -1;
}

}  // namespace

int main() {
  TestCount count;

  // zones of 16 with centres 7, 23, 39 and 55
  const IntakeRegisters even = registersOf(16, 32, 48, 63);
  expect(count, even, 7, false, 0, 0, "centre");
  expect(count, even, 3, false, 0, 0, "lower half of zone 0");
  expect(count, even, 8, true, 1, 1, "one above the centre");
  expect(count, even, 15, true, 1, 8, "top of zone 0");
  expect(count, even, 16, true, 0, 7, "bottom of zone 1");
  expect(count, even, 40, true, 3, 1, "one above the centre of zone 2");
  expect(count, even, 60, false, 0, 0, "upper half of zone 3");
  expect(count, even, 63, false, 0, 0, "last wordline");
  expect(count, even, 200, false, 0, 0, "past WL_LAST");
  expect(count, registersOf(16, 32, 48, 63, false), 15, false, 0, 0, "interpolation disabled");

  // zone 0 of 100 wordlines, zone 1 of 2
  const IntakeRegisters uneven = registersOf(100, 102, 200, 300);
  expect(count, uneven, 99, true, 1, 15, "largest weight");
  expect(count, uneven, 101, true, 2, 0, "weight rounds down to zero");
  expect(count, uneven, 100, false, 0, 0, "centre of a zone of two wordlines");

  // empty zones and equal centres
  const IntakeRegisters empty = registersOf(16, 16, 48, 63);  // zone 1 empty
  expect(count, empty, 10, false, 0, 0, "neighbour zone empty");
  expect(count, empty, 20, false, 0, 0, "zone 2 below its centre, zone 1 empty");
  expect(count, registersOf(16, 32, 48, 40), 50, false, 0, 0, "zone 3 empty");
  expect(count, registersOf(0, 32, 48, 63), 10, false, 0, 0, "zone 0 empty");
  expect(count, registersOf(0, 32, 48, 63), 20, true, 2, 3, "zone 1 from wordline 0");
  const IntakeRegisters single = registersOf(1, 2, 3, 3);  // zones of one wordline each
  expect(count, single, 0, false, 0, 0, "one-wordline zone");
  expect(count, registersOf(4, 5, 48, 63), 4, false, 0, 0, "centre of a one-wordline zone");

  // past WL_LAST in zone 2, under the rules of zone 2
  expect(count, registersOf(16, 32, 200, 63), 100, true, 1, 2, "past WL_LAST below zone 3");
  expect(count, registersOf(16, 32, 200, 63), 150, false, 0, 0, "past WL_LAST toward an empty zone 3");

  // rounding of r, halves away from zero
  LevelOffsets zone{};
  LevelOffsets neighbour{};
  zone[0] = 0;
  neighbour[0] = 1;  // 1 * 8 / 16 = 0.5
  zone[1] = 0;
  neighbour[1] = -1;  // -0.5
  zone[2] = -10;
  neighbour[2] = -20;  // -10 * 8 / 16 = -5
  zone[3] = 5;
  neighbour[3] = 8;  // 3 * 8 / 16 = 1.5
  zone[4] = 63;
  neighbour[4] = -64;  // -127 * 8 / 16 = -63.5
  zone[5] = 7;
  neighbour[5] = 7;
  const LevelOffsets half = interpolate(zone, neighbour, 8, 0x3f);
  count.check(half[0] == 1 && half[1] == -1 && half[2] == -15 && half[3] == 7 && half[4] == -1 && half[5] == 7,
              "r rounds halves away from zero");
  const LevelOffsets masked = interpolate(zone, neighbour, 8, 0x1);
  count.check(masked[0] == 1 && masked[1] == 0 && masked[2] == -10, "only the page type's levels move");
  const LevelOffsets weight15 = interpolate(zone, neighbour, 15, 0x3f);
  count.check(weight15[4] == 63 - 119 && weight15[2] == -19, "weight 15 stays short of the neighbour");

  // confidence counts up on a confirming update and restarts when the levels change
  CacheModel cache;
  cache.reset();
  const unsigned key = cacheKey(3, 77, 1);
  CacheOp op;
  op.key = key;
  op.die = 3;
  op.block = 77;
  op.page_type = 1;
  op.levels = (1u << 3) | (1u << 11);
  op.offsets[3] = -5;
  op.offsets[11] = -20;
  uint64_t now = 1000;
  auto confidence = [&]() {
    now += 100;
    const std::vector<CacheLookup> outcomes = cache.lookup(key, 1, now);
    return outcomes.size() == 1 && outcomes.front().hit ? int(outcomes.front().confidence) : -1;
  };
  op.time = now;
  cache.update(op, now);
  count.check(confidence() == 1, "a new entry starts at confidence 1");
  for (unsigned n = 0; n < 16; ++n) {
    op.time = now;
    op.lookup_time = now;
    cache.update(op, now);
  }
  count.check(confidence() == 15, "confidence saturates at 15");
  op.offsets[11] = -21;
  op.time = now;
  op.lookup_time = now;
  cache.update(op, now);
  count.check(confidence() == 1, "changed levels restart the confidence");
  CacheOp other = op;
  other.page_type = 2;
  other.levels = 1u << 5;
  other.offsets[5] = -9;
  other.time = now;
  cache.update(other, now);
  count.check(confidence() == 1, "a merge of another page type restarts the confidence");

  // EDGE EXTRAPOLATION, FIXED CASES
  const IntakeRegisters edge = registersOf(16, 32, 48, 63, true, true);
  expect(count, edge, 3, true, 1, 4, "lower half of zone 0 extrapolates", true);
  expect(count, edge, 0, true, 1, 7, "first wordline", true);
  expect(count, edge, 7, false, 0, 0, "centre with the edge bit");
  expect(count, edge, 8, true, 1, 1, "upper half of zone 0 still interpolates");
  expect(count, edge, 60, true, 2, 5, "upper half of zone 3 extrapolates", true);
  expect(count, edge, 63, true, 2, 8, "last wordline extrapolates", true);
  expect(count, edge, 200, true, 2, 15, "past WL_LAST extrapolates from zone 2", true);
  expect(count, registersOf(16, 32, 48, 63, false, true), 3, false, 0, 0, "edge without enable");
  expect(count, registersOf(16, 16, 48, 63, true, true), 20, true, 3, 7, "empty zone 1 below, zone 3 across", true);
  expect(count, registersOf(16, 32, 48, 40, true, true), 50, false, 0, 0, "zone 3 empty");
  expect(count, registersOf(16, 32, 48, 40, true, true), 44, true, 1, 5, "zone 2 toward an empty zone 3", true);
  expect(count, registersOf(16, 32, 200, 63, true, true), 150, true, 1, 6, "past WL_LAST in zone 2, zone 3 empty", true);
  expect(count, registersOf(1, 2, 3, 3, true, true), 0, false, 0, 0, "one-wordline zone at its centre");

  // BRUTE FORCE OVER RANDOM ZONE CONFIGURATIONS
  // Boundaries and WL_LAST are drawn from a small range, so that empty zones, zones of one
  // wordline, boundaries out of order, equal centres and WL_LAST below ZONE2 are common.
  std::mt19937 random(1);
  unsigned configurations = 0;
  unsigned compared = 0;
  unsigned mismatches = 0;
  unsigned seen_extrapolate = 0;
  unsigned seen_interpolate = 0;
  unsigned seen_empty = 0;
  unsigned seen_wl_last_low = 0;
  for (unsigned n = 0; n < 6000; ++n) {
    std::array<unsigned, 3> boundary{};
    for (unsigned& b : boundary) b = unsigned(random() % 40);
    if (n % 3 == 0) std::sort(boundary.begin(), boundary.end());
    const unsigned wl_last = unsigned(random() % 48);
    ++configurations;
    seen_wl_last_low += wl_last < boundary[2] ? 1 : 0;
    for (unsigned bits = 0; bits < 4; ++bits) {
      const bool enable = bits & 1;
      const bool edge_bit = bits & 2;
      const IntakeRegisters r = registersOf(boundary[0], boundary[1], boundary[2], wl_last, enable, edge_bit);
      for (unsigned w = 0; w < 56; ++w) {
        const BruteChoice want = bruteChoice(boundary, wl_last, enable, edge_bit, long(w));
        const Interpolation got = interpolationOf(r, w);
        ++compared;
        seen_extrapolate += want.extrapolate ? 1 : 0;
        seen_interpolate += want.neighbour && !want.extrapolate ? 1 : 0;
        const bool same = got.zone == bruteZoneOf(boundary, long(w)) && got.neighbour == want.neighbour &&
                          (!want.neighbour || (got.other == want.other && got.weight == want.weight &&
                                               got.extrapolate == want.extrapolate));
        if (!same && mismatches++ < 5) {
          std::printf("  boundaries %u %u %u WL_LAST %u bits %u wordline %u: model %d/%d zone %u t %u, brute %d/%d "
                      "zone %u t %u\n",
                      boundary[0], boundary[1], boundary[2], wl_last, bits, w, got.neighbour, got.extrapolate,
                      got.other, got.weight, want.neighbour, want.extrapolate, want.other, want.weight);
        }
      }
    }
    // shapes reached, counted once per configuration
    long first[4] = {0, long(boundary[0]), long(boundary[1]), long(boundary[2])};
    long last[4] = {first[1] - 1, first[2] - 1, first[3] - 1, long(wl_last)};
    bool empty = false;
    for (unsigned z = 0; z < 4; ++z) empty |= last[z] < first[z];
    seen_empty += empty ? 1 : 0;
  }
  std::printf("  %u configurations, %u reads compared, %u interpolate, %u extrapolate, %u with an empty zone, "
              "%u with WL_LAST below ZONE2\n",
              configurations, compared, seen_interpolate, seen_extrapolate, seen_empty, seen_wl_last_low);
  count.check(mismatches == 0, "pair choice and weight equal the brute force on every read");
  count.check(seen_extrapolate > 1000 && seen_interpolate > 1000 && seen_empty > 100 && seen_wl_last_low > 100,
              "the random configurations reach every shape");


  // PREDICTION ARITHMETIC BY HAND
  unsigned arithmetic_errors = 0;
  for (int z = -64; z <= 63; ++z) {
    for (int n = -64; n <= 63; n += 3) {
      for (unsigned t = 0; t <= 15; ++t) {
        LevelOffsets zo{};
        LevelOffsets no{};
        zo[4] = int8_t(z);
        no[4] = int8_t(n);
        const int r = handRound(n - z, int(t));
        const WideLevels up = predictLevels(zo, no, t, false, 1u << 4);
        const WideLevels down = predictLevels(zo, no, t, true, 1u << 4);
        arithmetic_errors += up[4] != z + r || down[4] != z - r ? 1 : 0;
      }
    }
  }
  count.check(arithmetic_errors == 0, "z + r and z - r equal the hand rounding over the whole offset range");

  LevelOffsets high{};
  LevelOffsets low{};
  high[2] = 63;
  low[2] = -64;
  high[6] = -64;
  low[6] = 63;
  high[9] = 5;
  low[9] = -40;
  const WideLevels away = predictLevels(high, low, 15, true, (1u << 2) | (1u << 6));
  count.check(away[2] == 63 + 119 && away[6] == -64 - 119, "extrapolation at t = 15 leaves the 7-bit range at full width");
  count.check(away[9] == 5, "a level of another page type keeps the entry");
  std::array<LevelMapEntry, kQlcLevels> whole{};
  for (LevelMapEntry& entry : whole) entry = rangeOf(0, -64, 63);
  bool clamped = false;
  LevelOffsets read = clampToRange(away, whole, (1u << 2) | (1u << 6), clamped);
  count.check(clamped && read[2] == 63 && read[6] == -64 && read[9] == 5,
              "182 clamps to 63 and -183 to -64, not wrapped through the 7-bit field");
  const WideLevels toward = predictLevels(high, low, 15, false, (1u << 2) | (1u << 6));
  read = clampToRange(toward, whole, (1u << 2) | (1u << 6), clamped);
  count.check(!clamped && read[2] == -56 && read[6] == 55, "interpolation at t = 15 stays inside the range");

  LevelOffsets zero_entry{};
  LevelOffsets one_entry{};
  one_entry[0] = 1;
  one_entry[1] = -1;
  const WideLevels half_up = predictLevels(zero_entry, one_entry, 8, false, 3);
  const WideLevels half_down = predictLevels(zero_entry, one_entry, 8, true, 3);
  count.check(half_up[0] == 1 && half_up[1] == -1 && half_down[0] == -1 && half_down[1] == 1,
              "exact halves round away from zero in both directions");

  std::array<LevelMapEntry, kQlcLevels> odd = whole;
  odd[0] = rangeOf(0, 5, 5);      // one value
  odd[1] = rangeOf(0, 3, 10);     // above zero
  odd[2] = rangeOf(0, -10, -3);   // below zero
  odd[3] = rangeOf(0, 5, -5);     // minimum above maximum
  WideLevels values{};
  read = clampToRange(values, odd, 0xf, clamped);
  count.check(clamped && read[0] == 5 && read[1] == 3 && read[2] == -3 && read[3] == 5,
              "zero clamps to ranges that exclude it, the minimum first");
  values[0] = 5;
  values[1] = 3;
  values[2] = -10;
  values[3] = 7;
  read = clampToRange(values, odd, 0x7, clamped);
  count.check(!clamped && read[0] == 5 && read[1] == 3 && read[2] == -10, "values at a range's ends are not clamped");
  values[1] = 11;
  read = clampToRange(values, odd, 0x2, clamped);
  count.check(clamped && read[1] == 10, "one above the maximum clamps");
  values[1] = 2;
  read = clampToRange(values, odd, 0x2, clamped);
  count.check(clamped && read[1] == 3, "one below the minimum clamps");
  read = clampToRange(values, odd, 0x8, clamped);
  count.check(clamped && read[3] == -5, "a value at or above the minimum and above the maximum reads the maximum");
  read = clampToRange(values, odd, 0, clamped);
  count.check(!clamped && read[3] == 7, "levels outside the mask are neither clamped nor counted");


  // PREDICTION CLAMPS IN THE MODEL'S LADDER
  RefModel model;
  prepareModel(model, 0x103);  // enable and edge, min_conf 1
  uint64_t time = 1000;
  unsigned steps = 0;

  // a miss reads zero clamped into level 7's range, counted at the lookup
  model.request(readAt(1, 0, 10, 20), time, 0);
  count.check(model.prediction_clamps == 1 && model.prediction_clamps_open == 0, "a miss clamped at zero counts once");
  LevelOffsets wire{};
  wire[7] = 3;
  count.check(step(model, 1, wire, steps, true), "the miss reads level 7 at its minimum");
  count.check(completes(model, completionOf(1, kMethodFirst, false, 1), time),
              "a clamped miss that passes completes without the clamp bit");
  count.check(model.prediction_clamps == 1, "a miss passing at its first read adds nothing more");

  // an extrapolated hit in the lower half of zone 0, from zone 1, past both ends of the field
  teach(model, 11, 0, 60, -60, 1, time);
  teach(model, 11, 1, -60, 60, 1, time);
  model.request(readAt(2, 1, 11, 0), time, 0);  // t = 7, r = -53 and 53
  const JobModel* extrapolated = model.job(2);
  count.check(extrapolated && extrapolated->ladders.size() == 1 && extrapolated->ladders.front().extrapolated &&
                  extrapolated->ladders.front().first_clamp,
              "a read below zone 0's centre extrapolates and is clamped");
  count.check(model.prediction_clamps == 2 && model.interp.extrapolated == 1 && model.interp.extrapolated_upper == 1,
              "the extrapolated hit counts once at its lookup");
  wire = LevelOffsets{};
  wire[3] = 63;   // 60 + 53 = 113
  wire[11] = -64; // -60 - 53 = -113
  count.check(model.onRead(2, wire).empty(), "the extrapolated first read is clamped to 63 and -64");

  // a die-invalidate repeats the first read at the same offsets without a count
  model.onTaint(2, true);
  count.check(step(model, 2, wire, steps, false) && model.prediction_clamps == 2,
              "a repeated first read reads the same offsets and is not counted again");

  // the read at the defaults is zero clamped, counted once its step has run
  wire = LevelOffsets{};
  wire[11] = -5;
  count.check(step(model, 2, wire, steps, true), "the read at the defaults is clamped to -5 on level 11");
  count.check(completes(model, completionOf(2, kMethodDefault, true, 3), time),
              "a pass at the clamped defaults completes without the clamp bit");
  count.check(model.prediction_clamps == 3, "the read at the defaults adds one");
  count.check(confidenceOf(model, 11, 0, time) == 1, "the pass at the defaults replaces the entry");

  // an extrapolated first read that passes confirms the zone's own entry, not what it read
  teach(model, 12, 2, 10, -10, 1, time);
  teach(model, 12, 3, 20, -20, 1, time);
  model.request(readAt(3, 1, 12, 63), time, 0);  // zone 3 above its centre, t = 8 from zone 2
  wire = LevelOffsets{};
  wire[3] = 25;
  wire[11] = -25;
  count.check(step(model, 3, wire, steps, true), "the upper half of zone 3 extrapolates away from zone 2");
  count.check(model.prediction_clamps == 3, "an extrapolated read inside the range is no prediction clamp");
  count.check(completes(model, completionOf(3, kMethodFirst, true, 1), time),
              "the extrapolated pass completes");
  count.check(confidenceOf(model, 12, 3, time) == 2 && confidenceOf(model, 12, 2, time) == 1,
              "the pass confirms zone 3's entry and leaves zone 2 alone");
  model.request(readAt(4, 1, 12, 55), time, 0);  // at the centre, the entry as it stands
  wire[3] = 20;
  wire[11] = -20;
  count.check(step(model, 4, wire, steps, true), "the confirmed entry still holds 20 and -20");
  model.onCompletion(completionOf(4, kMethodFirst, true, 1), time, 0);

  // a hit that fails and then fails at the defaults counts the defaults once it has run
  teach(model, 13, 1, 0, 30, 1, time);  // level 11 at 30 lies above its range
  model.request(readAt(5, 1, 13, 23), time, 0);
  count.check(model.prediction_clamps == 4, "an entry outside the range clamps its flat first read");
  wire = LevelOffsets{};
  wire[11] = -5;
  count.check(step(model, 5, wire, steps, false) && step(model, 5, wire, steps, true),
              "first read and defaults both read level 11 at -5");
  model.onCompletion(completionOf(5, kMethodDefault, true, 2), time, 0);
  count.check(model.prediction_clamps == 5, "and its read at the defaults counts as well");

  // the edge bit clear: no extrapolation, the entry as it stands
  prepareModel(model, 0x101);
  time = 1000;
  teach(model, 11, 0, 60, -60, 1, time);
  teach(model, 11, 1, -60, 60, 1, time);
  model.request(readAt(6, 1, 11, 0), time, 0);
  const JobModel* flat_job = model.job(6);
  count.check(flat_job && flat_job->ladders.size() == 1 && !flat_job->ladders.front().interpolated &&
                  model.prediction_clamps == 0,
              "with the edge bit clear the lower half of zone 0 reads the entry");

  return count.finish();
}
