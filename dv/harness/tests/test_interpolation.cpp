#include <cstdio>
#include <string>

#include "../ref_model.h"
#include "test_check.h"

using namespace rrm_dv;

namespace {

IntakeRegisters registersOf(unsigned zone0, unsigned zone1, unsigned zone2, unsigned wl_last, bool enable = true) {
  IntakeRegisters r;
  r.zone = {zone0, zone1, zone2};
  r.wl_last = wl_last;
  r.interp_cfg = 0x200 | (enable ? 1u : 0u);
  return r;
}

std::string caseName(const char* what, unsigned wordline) { return std::string(what) + " at wordline " + std::to_string(wordline); }

bool expect(TestCount& count, const IntakeRegisters& r, unsigned wordline, bool neighbour, unsigned other,
            unsigned weight, const char* what) {
  const Interpolation i = interpolationOf(r, wordline);
  const bool same = i.neighbour == neighbour && (!neighbour || (i.other == other && i.weight == weight));
  if (!same) {
    std::printf("  wordline %u: neighbour %d zone %u weight %u\n", wordline, i.neighbour, i.other, i.weight);
  }
  return count.check(same, caseName(what, wordline));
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

  return count.finish();
}
