#include <atomic>
#include <cstdio>
#include <cstdlib>
#include <random>

#include "../ldpc.h"
#include "../qlc_channel.h"
#include "test_check.h"

using namespace rrm_dv;

namespace {

struct Sample {
  bool fails_default = false;
  bool passes_minimum = false;
  bool passes_table = false;
  int best_step = -1;
  bool warm_pass = false;
  unsigned levels = 0;
  unsigned levels_near = 0;
};

}  // namespace

int main(int argc, char** argv) {
  const unsigned per_setting = argc > 1 ? unsigned(std::atoi(argv[1])) : 96;
  TestCount count;
  QlcChannel channel;
  LdpcCode code(channel.codewordBits());
  MinSumDecoder decoder(code);
  ThreadPool pool;

  const double settings[] = {1.0, 3.0, 5.0};
  std::mt19937_64 rng(0x5e77);

  for (double retention : settings) {
    // Random addresses on blocks aged to the setting
    std::vector<QlcAddress> addresses(per_setting);
    for (unsigned i = 0; i < per_setting; ++i) {
      QlcAddress& a = addresses[i];
      a.die = rng() % 128;
      a.plane = rng() % 2;
      a.block = rng() % 1024;
      a.wordline = rng() % channel.settings().wordlines_per_block;
      a.page_type = i % kPageTypes;
      a.codeword = rng() % kCodewordsPerPage;
      channel.setRetention(a.die, a.block, retention);
    }

    std::vector<Sample> samples(per_setting);
    pool.parallelFor(per_setting, [&](size_t i) {
      const QlcAddress& a = addresses[i];
      Sample& s = samples[i];
      s.fails_default = !decoder.decodeHard(channel.read(a, LevelOffsets{}, 0, 1).errors).pass;
      s.passes_minimum =
          decoder.decodeHard(channel.read(a, channel.minErrorOffsets(a), 0, 2).errors).pass;
      LevelOffsets learned = channel.minErrorOffsets(a);
      for (unsigned step = 0; step < kRetrySteps && !s.passes_table; ++step) {
        if (decoder.decodeHard(channel.read(a, retryStep(step), 0, 3 + step).errors).pass) {
          s.passes_table = true;
          s.best_step = int(step);
          learned = retryStep(step);
        }
      }

      // Another wordline of the same zone read at the offsets this one recovered with
      QlcAddress other = a;
      const unsigned zone = channel.zoneOf(a.wordline);
      const unsigned first = zone == 0 ? 0 : channel.settings().zone_bounds[zone - 1];
      const unsigned last =
          zone == 3 ? channel.settings().wordlines_per_block : channel.settings().zone_bounds[zone];
      other.wordline = first + (a.wordline - first + 1 + unsigned(i) % 7) % (last - first);
      other.codeword = (a.codeword + 1) % kCodewordsPerPage;
      s.warm_pass = decoder.decodeHard(channel.read(other, learned, 0, 20).errors).pass;

      // Best shift along the valley direction against the per-level minima
      double lowest = 2.0;
      int best_shift = 0;
      for (int shift = kOffsetMin; shift <= 16; ++shift) {
        const double rate = channel.pageErrorRate(a, alongDirection(shift));
        if (rate < lowest) {
          lowest = rate;
          best_shift = shift;
        }
      }
      const LevelOffsets along = alongDirection(best_shift);
      const LevelOffsets minimum = channel.minErrorOffsets(a);
      for (unsigned level : channel.pageLevels(a.page_type)) {
        s.levels++;
        s.levels_near += std::abs(along[level] - minimum[level]) <= 2;
      }
    });

    unsigned failing = 0;
    unsigned failing_minimum = 0;
    unsigned failing_table = 0;
    unsigned warm = 0;
    unsigned levels = 0;
    unsigned levels_near = 0;
    for (const Sample& s : samples) {
      levels += s.levels;
      levels_near += s.levels_near;
      if (!s.fails_default) continue;
      warm += s.warm_pass;
      ++failing;
      failing_minimum += s.passes_minimum;
      failing_table += s.passes_table;
    }
    std::printf(
        "retention %.1f: %u of %u fail at default offsets, %u of those decode at the "
        "minimum-error offsets, %u at a table step, %u on another wordline of the zone "
        "at the learned offsets\n",
        retention, failing, per_setting, failing_minimum, failing_table, warm);
    char name[96];
    std::snprintf(name, sizeof(name), "retention %.1f: most codewords fail at default offsets",
                  retention);
    count.check(failing * 2 > per_setting, name);
    std::snprintf(name, sizeof(name), "retention %.1f: 99.5%% decode at minimum-error offsets",
                  retention);
    count.check(failing > 0 && failing_minimum * 1000 >= failing * 995, name);
    std::snprintf(name, sizeof(name), "retention %.1f: learned offsets serve 90%% of the zone",
                  retention);
    count.check(warm * 10 >= failing * 9, name);
    std::printf(
        "retention %.1f: %u of %u levels within 2 steps at the best shift along the "
        "valley direction\n",
        retention, levels_near, levels);
    std::snprintf(name, sizeof(name), "retention %.1f: direction reaches 95%% of level minima",
                  retention);
    count.check(levels_near * 100 >= levels * 95, name);
  }

  // Reduced codeword size for fast tests
  {
    QlcSettings small_settings;
    small_settings.codeword_bits = 4608;
    QlcChannel small(small_settings);
    LdpcCode small_code(small.codewordBits());
    MinSumDecoder small_decoder(small_code);
    small.setRetention(4, 4, 3.0);
    QlcAddress a;
    a.die = 4;
    a.block = 4;
    a.page_type = 3;
    const ReadResult at_default = small.read(a, LevelOffsets{});
    const ReadResult at_minimum = small.read(a, small.minErrorOffsets(a));
    count.check(at_default.errors.size() == small_code.codewordWords() &&
                    !small_decoder.decodeHard(at_default.errors).pass &&
                    small_decoder.decodeHard(at_minimum.errors).pass,
                "4,608-bit codeword fails at defaults and decodes at the minimum");
  }
  return count.finish();
}
