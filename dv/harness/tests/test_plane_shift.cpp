#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include "../ldpc.h"
#include "../qlc_channel.h"
#include "test_check.h"

using namespace rrm_dv;

namespace {

int offsetSum(const LevelOffsets& offsets) {
  int sum = 0;
  for (int8_t offset : offsets) sum += offset;
  return sum;
}

struct PlaneCase {
  QlcAddress address;
  std::array<LevelOffsets, kPlanes> minimum{};
  unsigned lowest = 0;   // plane with the smallest factor
  unsigned highest = 0;  // plane with the largest factor
  bool own_pass = false;
  bool cross_pass = false;
};

}  // namespace

int main(int argc, char** argv) {
  const unsigned dies = argc > 1 ? unsigned(std::atoi(argv[1])) : 24;
  TestCount count;
  QlcSettings flat_settings;
  QlcSettings plane_settings;
  plane_settings.plane_variation = kPlaneVariation;
  QlcChannel flat(flat_settings);
  QlcChannel planes(plane_settings);
  LdpcCode code(flat.codewordBits());
  MinSumDecoder decoder(code);
  ThreadPool pool;
  std::mt19937_64 rng(0x91a7e);

  // Off unless a run names it
  bool off = true;
  for (unsigned die = 0; die < 128; ++die) {
    for (unsigned plane = 0; plane < kPlanes; ++plane) off &= flat.planeFactor(die, plane) == 1.0;
  }
  count.check(off, "per-plane shift off by default");
  QlcAddress probe;
  probe.die = 5;
  probe.block = 77;
  probe.wordline = 30;
  flat.setRetention(probe.die, probe.block, 3.0);
  bool same_means = true;
  for (unsigned state = 0; state < kQlcStates; ++state) {
    const double mean = flat.stateMean(probe, state);
    for (unsigned plane = 1; plane < kPlanes; ++plane) {
      QlcAddress other = probe;
      other.plane = plane;
      same_means &= flat.stateMean(other, state) == mean;
    }
  }
  count.check(same_means, "with the shift off, the four planes of a block share their state means");

  // Each die holds the four factors once, in an order of its own
  bool permutations = true;
  std::array<std::array<unsigned, kPlanes>, kPlanes> rank_seen{};
  for (unsigned die = 0; die < 128; ++die) {
    std::array<bool, kPlanes> taken{};
    for (unsigned plane = 0; plane < kPlanes; ++plane) {
      const double position = (planes.planeFactor(die, plane) - 1.0) / kPlaneVariation;
      const double rank = (position + 1.0) * double(kPlanes - 1) / 2.0;
      const unsigned whole = unsigned(std::lround(rank));
      permutations &= std::fabs(rank - double(whole)) < 1e-9 && whole < kPlanes && !taken[whole];
      if (whole < kPlanes) {
        taken[whole] = true;
        ++rank_seen[plane][whole];
      }
    }
  }
  bool every_rank = true;
  for (const auto& plane : rank_seen) {
    for (unsigned n : plane) every_rank &= n > 0;
  }
  count.check(permutations, "every die has one plane at each factor 0.90, 0.967, 1.033 and 1.10");
  count.check(every_rank, "every plane takes every factor on some die");

  const double settings[] = {1.0, 3.0, 5.0};
  for (double retention : settings) {
    std::vector<PlaneCase> cases(dies);
    unsigned scale_ok = 0;
    unsigned scale_cases = 0;
    for (unsigned n = 0; n < dies; ++n) {
      PlaneCase& c = cases[n];
      c.address.die = unsigned(rng() % 128);
      c.address.block = 3000 + n;
      c.address.wordline = unsigned(rng() % 64);
      c.address.page_type = 3;
      c.address.codeword = unsigned(rng() % kCodewordsPerPage);
      flat.setRetention(c.address.die, c.address.block, retention);
      planes.setRetention(c.address.die, c.address.block, retention);
      for (unsigned plane = 0; plane < kPlanes; ++plane) {
        const double factor = planes.planeFactor(c.address.die, plane);
        if (factor < planes.planeFactor(c.address.die, c.lowest)) c.lowest = plane;
        if (factor > planes.planeFactor(c.address.die, c.highest)) c.highest = plane;
      }

      // The summed shift of each plane scales with its factor, within the bound of the
      // wordline profile's check: half a step of rounding per level on each channel, one
      // step of state jitter per level times |1 - f| and a tenth of a step per level.
      for (unsigned plane = 0; plane < kPlanes; ++plane) {
        QlcAddress a = c.address;
        a.plane = plane;
        const double f = planes.planeFactor(a.die, plane);
        c.minimum[plane] = planes.minErrorOffsets(a);
        const double expected = f * offsetSum(flat.minErrorOffsets(a));
        const double tolerance = kQlcLevels * (0.5 * (1.0 + f) + std::fabs(1.0 - f) + 0.1);
        ++scale_cases;
        scale_ok += std::fabs(offsetSum(c.minimum[plane]) - expected) <= tolerance ? 1 : 0;
      }
    }

    // TSB codeword of the plane with the largest shift, at its own minimum-error offsets and
    // at those of the plane with the smallest
    pool.parallelFor(dies, [&](size_t n) {
      PlaneCase& c = cases[n];
      QlcAddress a = c.address;
      a.plane = c.highest;
      c.own_pass = decoder.decodeHard(planes.read(a, c.minimum[c.highest], 0, 1).errors).pass;
      c.cross_pass = decoder.decodeHard(planes.read(a, c.minimum[c.lowest], 0, 2).errors).pass;
    });

    int span_min = 1000;
    double span_sum = 0.0;
    double adjacent_sum = 0.0;
    unsigned own = 0;
    unsigned cross = 0;
    for (const PlaneCase& c : cases) {
      const int span = int(c.minimum[c.lowest][14]) - int(c.minimum[c.highest][14]);
      span_min = std::min(span_min, span);
      span_sum += span;
      std::array<int, kPlanes> by_rank{};
      for (unsigned plane = 0; plane < kPlanes; ++plane) {
        const double f = planes.planeFactor(c.address.die, plane);
        by_rank[unsigned(std::lround((f - 1.0) / kPlaneVariation * 1.5 + 1.5))] = c.minimum[plane][14];
      }
      for (unsigned r = 0; r + 1 < kPlanes; ++r) adjacent_sum += by_rank[r] - by_rank[r + 1];
      own += c.own_pass ? 1 : 0;
      cross += c.cross_pass ? 1 : 0;
    }
    std::printf("r = %.0f: summed offsets of %u of %u planes scale with their factor, level 14 of the outer planes "
                "%.1f steps apart (least %d), adjacent planes %.1f\n",
                retention, scale_ok, scale_cases, span_sum / dies, span_min, adjacent_sum / (3.0 * dies));
    std::printf("r = %.0f: TSB codeword of the most shifted plane decodes in %u of %u dies at its own offsets, %u at "
                "those of the least shifted plane\n",
                retention, own, dies, cross);
    char name[128];
    std::snprintf(name, sizeof name, "summed offsets scale with the plane factor at r = %.0f", retention);
    count.check(scale_ok == scale_cases, name);
    std::snprintf(name, sizeof name, "outer planes need level-14 offsets at least %d steps apart at r = %.0f",
                  retention < 2.0 ? 2 : 5, retention);
    count.check(span_min >= (retention < 2.0 ? 2 : 5), name);
    std::snprintf(name, sizeof name, "every plane decodes at its own minimum-error offsets at r = %.0f", retention);
    count.check(own == dies, name);
    if (retention > 2.0) {
      std::snprintf(name, sizeof name, "most reads at the other outer plane's offsets fail at r = %.0f", retention);
      count.check(2 * cross < dies, name);
    }
  }
  return count.finish();
}
