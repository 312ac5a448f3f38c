#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>

#include "../qlc_channel.h"
#include "test_check.h"

using namespace rrm_dv;

namespace {

constexpr unsigned kZoneWordlines = 16;
constexpr unsigned kZones = 4;

int offsetSum(const LevelOffsets& offsets) {
  int sum = 0;
  for (int8_t offset : offsets) sum += offset;
  return sum;
}

unsigned distance(const LevelOffsets& a, const LevelOffsets& b) {
  unsigned sum = 0;
  for (unsigned level = 0; level < kQlcLevels; ++level) sum += unsigned(std::abs(int(a[level]) - int(b[level])));
  return sum;
}

// Centre of zone z with boundaries 16, 32 and 48 and last wordline 63
int centreOf(unsigned zone) { return int(zone * kZoneWordlines) + int(kZoneWordlines - 1) / 2; }

// Neighbour and weight as the interface gives them, with every zone of 16 wordlines
bool neighbourOf(unsigned wordline, unsigned& neighbour, unsigned& weight) {
  const unsigned zone = wordline / kZoneWordlines;
  const int centre = centreOf(zone);
  const int w = int(wordline);
  if (w == centre) return false;
  const int other = w < centre ? int(zone) - 1 : int(zone) + 1;
  if (other < 0 || other >= int(kZones)) return false;
  const int span = std::abs(centreOf(unsigned(other)) - centre);
  neighbour = unsigned(other);
  weight = unsigned(std::min(15, 16 * std::abs(w - centre) / span));
  return true;
}

LevelOffsets interpolate(const LevelOffsets& zone, const LevelOffsets& neighbour, unsigned weight) {
  LevelOffsets result = zone;
  for (unsigned level = 0; level < kQlcLevels; ++level) {
    const int product = (int(neighbour[level]) - int(zone[level])) * int(weight);
    const int magnitude = (std::abs(product) + 8) / 16;
    result[level] = int8_t(zone[level] + (product < 0 ? -magnitude : magnitude));
  }
  return result;
}

}  // namespace

int main(int argc, char** argv) {
  const unsigned blocks = argc > 1 ? unsigned(std::atoi(argv[1])) : 24;
  TestCount count;
  QlcSettings flat_settings;
  QlcSettings profile_settings;
  profile_settings.wordline_profile = true;
  QlcChannel flat(flat_settings);
  QlcChannel profile(profile_settings);
  std::mt19937_64 rng(0x9f01);

  count.check(flat.profileFactor(0) == 1.0 && flat.profileFactor(63) == 1.0, "profile off by default");
  count.check(std::fabs(profile.profileFactor(0) - 0.70) < 1e-12 && std::fabs(profile.profileFactor(63) - 1.30) < 1e-12,
              "profile runs from 0.70 at wordline 0 to 1.30 at wordline 63");

  const double settings[] = {1.0, 3.0, 5.0};
  for (double retention : settings) {
    unsigned edge_cases = 0;
    unsigned edge_ok = 0;
    unsigned wordlines = 0;
    unsigned nearer = 0;
    unsigned farther = 0;
    unsigned total_interpolated = 0;
    unsigned total_flat = 0;
    for (unsigned b = 0; b < blocks; ++b) {
      QlcAddress address;
      address.die = unsigned(rng() % 128);
      address.block = 2000 + b;
      flat.setRetention(address.die, address.block, retention);
      profile.setRetention(address.die, address.block, retention);

      // First and last wordline of every zone: the summed shift scales with the profile.
      // Rounding moves each level by up to half a step on either channel, the state jitter
      // does not scale (up to a step per level), and the two states of a level move by
      // different amounts (taken as a tenth of a step per level).
      for (unsigned zone = 0; zone < kZones; ++zone) {
        const unsigned first = zone * kZoneWordlines;
        const unsigned last = first + kZoneWordlines - 1;
        double expected[2];
        double measured[2];
        double tolerance = 0.0;
        for (unsigned end = 0; end < 2; ++end) {
          address.wordline = end == 0 ? first : last;
          const double p = profile.profileFactor(address.wordline);
          const int sum_flat = offsetSum(flat.minErrorOffsets(address));
          expected[end] = p * sum_flat;
          measured[end] = offsetSum(profile.minErrorOffsets(address));
          tolerance += kQlcLevels * (0.5 * (1.0 + p) + std::fabs(1.0 - p) + 0.1);
        }
        const double change = measured[1] - measured[0];
        const double expected_change = expected[1] - expected[0];
        ++edge_cases;
        edge_ok += change < 0.0 && std::fabs(change - expected_change) <= tolerance ? 1 : 0;
      }

      // Every wordline with a neighbour: entries at the two centres, interpolated or flat
      std::array<LevelOffsets, kZones> centre{};
      for (unsigned zone = 0; zone < kZones; ++zone) {
        address.wordline = unsigned(centreOf(zone));
        centre[zone] = profile.minErrorOffsets(address);
      }
      for (unsigned w = 0; w < kZones * kZoneWordlines; ++w) {
        unsigned neighbour = 0;
        unsigned weight = 0;
        if (!neighbourOf(w, neighbour, weight)) continue;
        address.wordline = w;
        const LevelOffsets own = profile.minErrorOffsets(address);
        const LevelOffsets& zone_entry = centre[w / kZoneWordlines];
        const unsigned error_flat = distance(zone_entry, own);
        const unsigned error_interpolated = distance(interpolate(zone_entry, centre[neighbour], weight), own);
        ++wordlines;
        nearer += error_interpolated < error_flat ? 1 : 0;
        farther += error_interpolated > error_flat ? 1 : 0;
        total_interpolated += error_interpolated;
        total_flat += error_flat;
      }
    }
    std::printf("r = %.0f: first and last wordline of %u of %u zones move as the profile predicts\n", retention, edge_ok,
                edge_cases);
    std::printf("r = %.0f: interpolation nearer on %u, farther on %u of %u wordlines, summed level error %u against "
                "%u flat\n",
                retention, nearer, farther, wordlines, total_interpolated, total_flat);
    char name[96];
    std::snprintf(name, sizeof name, "profile moves the minimum-error offsets across each zone at r = %.0f", retention);
    count.check(edge_ok == edge_cases, name);
    std::snprintf(name, sizeof name, "interpolation nearer than the flat entry on most wordlines at r = %.0f",
                  retention);
    count.check(2 * nearer > wordlines, name);
    std::snprintf(name, sizeof name, "interpolation lowers the summed level error at r = %.0f", retention);
    count.check(total_interpolated < total_flat, name);
  }
  return count.finish();
}
