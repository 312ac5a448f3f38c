#include <algorithm>
#include <bitset>
#include <cmath>
#include <cstdio>
#include <limits>
#include <stdexcept>

#include "../ldpc.h"
#include "../qlc_channel.h"
#include "test_check.h"

using namespace rrm_dv;

namespace {

unsigned popcount(const std::vector<uint64_t>& bits) {
  unsigned total = 0;
  for (uint64_t w : bits) total += unsigned(std::bitset<64>(w).count());
  return total;
}

QlcAddress address(unsigned die, unsigned block, unsigned wordline, unsigned page_type,
                   unsigned codeword) {
  QlcAddress a;
  a.die = die;
  a.plane = 0;
  a.block = block;
  a.wordline = wordline;
  a.page_type = page_type;
  a.codeword = codeword;
  return a;
}

void checkMap(TestCount& count, const QlcChannel& channel) {
  const unsigned expected_levels[kPageTypes] = {1, 2, 4, 8};
  bool sizes = true;
  for (unsigned p = 0; p < kPageTypes; ++p)
    sizes &= channel.pageLevels(p).size() == expected_levels[p];
  count.check(sizes, "Gray map gives 1, 2, 4 and 8 levels");
  count.check(channel.pageLevels(0)[0] == 7, "LSB reads at level 7");

  // Polarity against the state table, crossing upward
  bool polarity = true;
  const auto& bits = channel.settings().state_bits;
  for (unsigned level = 0; level < kQlcLevels; ++level) {
    const unsigned page = channel.levelPageType(level);
    const bool below = (bits[level] >> page) & 1;
    const bool above = (bits[level + 1] >> page) & 1;
    polarity &= below != above && channel.levelPolarity(level) == below;
  }
  count.check(polarity, "level polarity follows the state map");
  count.check(bits[0] == 0xf, "erased state reads all ones");

  bool rising = true;
  for (unsigned level = 1; level < kQlcLevels; ++level) {
    rising &= channel.defaultLevel(level) > channel.defaultLevel(level - 1);
  }
  count.check(rising, "default level positions rise");
}

}  // namespace

int main() {
  TestCount count;
  ThreadPool pool;
  QlcChannel channel;
  const unsigned n = channel.codewordBits();
  checkMap(count, channel);

  // Scrambled data, reads consistent with the written bits
  {
    const QlcAddress a = address(5, 40, 9, 3, 2);
    const auto written = channel.writtenBits(a);
    const double ones = double(popcount(written)) / n;
    count.check(std::fabs(ones - 0.5) < 0.02, "written data balances ones and zeros");
    ReadResult r = channel.read(a, LevelOffsets{}, 0, 11);
    bool consistent = popcount(r.errors) == r.error_count && popcount(r.bits) == r.ones_count;
    for (size_t w = 0; w < written.size(); ++w)
      consistent &= (r.bits[w] ^ written[w]) == r.errors[w];
    count.check(consistent, "error pattern is read XOR written, counts match");
    count.check(r.state == PageState::kProgrammed, "unmarked page reads as programmed");
  }

  // Determinism from the seed and the nonce
  {
    const QlcAddress a = address(1, 2, 3, 2, 1);
    QlcChannel twin;
    twin.setRetention(1, 2, 2.0);
    QlcChannel other_seed([] {
      QlcSettings s;
      s.seed = 99;
      return s;
    }());
    other_seed.setRetention(1, 2, 2.0);
    channel.setRetention(1, 2, 2.0);
    const LevelOffsets step = retryStep(3);
    ReadResult first = channel.read(a, step, 0, 5);
    ReadResult second = twin.read(a, step, 0, 5);
    ReadResult fresh_noise = channel.read(a, step, 0, 6);
    ReadResult reseeded = other_seed.read(a, step, 0, 5);
    count.check(first.bits == second.bits && first.errors == second.errors,
                "same seed, address and nonce read the same bits");
    count.check(first.bits != fresh_noise.bits, "another nonce draws new read noise");
    count.check(channel.writtenBits(a) != other_seed.writtenBits(a),
                "another seed writes new data");
    count.check(first.bits != reseeded.bits, "another seed reads differently");
  }

  // Sense delta acts on the page's levels only
  {
    const QlcAddress a = address(7, 8, 20, 2, 0);
    channel.setRetention(7, 8, 1.0);
    LevelOffsets base = retryStep(1);
    LevelOffsets moved = base;
    for (unsigned level : channel.pageLevels(2)) moved[level] = int8_t(moved[level] - 6);
    count.check(channel.read(a, base, -6, 9).bits == channel.read(a, moved, 0, 9).bits,
                "sense delta equals moving the page's levels");
    bool threw = false;
    LevelOffsets illegal{};
    illegal[4] = int8_t(-65);
    try {
      channel.read(a, illegal);
    } catch (const std::invalid_argument&) {
      threw = true;
    }
    count.check(threw, "offset outside the 7-bit range is refused");
  }

  // Error counts at default offsets grow with retention and follow the Gaussians
  {
    QlcSettings settings;
    QlcChannel aged(settings);
    const double retentions[] = {0.0, 0.5, 1.0, 2.0, 3.0, 5.0};
    double previous = -1.0;
    bool grows = true;
    bool matches = true;
    for (double r : retentions) {
      aged.setRetention(3, 30, r);
      unsigned total = 0;
      double expected = 0.0;
      for (unsigned wordline = 0; wordline < 8; ++wordline) {
        for (unsigned cw = 0; cw < kCodewordsPerPage; ++cw) {
          const QlcAddress a = address(3, 30, wordline, 3, cw);
          total += aged.read(a, LevelOffsets{}, 0, 1).error_count;
          expected += aged.pageErrorRate(a, LevelOffsets{}) * n;
        }
      }
      // The programmed noise of one block is fixed, so allow 6 sigma plus 10%.
      const double tolerance = 6.0 * std::sqrt(expected) + 0.1 * expected;
      matches &= std::fabs(total - expected) <= tolerance;
      std::printf(
          "retention %.1f: %u errors at default offsets in 32 TSB codewords, %.0f "
          "expected\n",
          r, total, expected);
      grows &= double(total) > previous;
      previous = total;
    }
    count.check(grows, "default-offset errors grow with retention");
    count.check(matches, "sampled errors match the Gaussian page error rate");
  }

  // Minimum-error offsets against an exhaustive scan of the exact rate
  {
    channel.setRetention(11, 300, 3.0);
    const QlcAddress a = address(11, 300, 17, 0, 0);
    const LevelOffsets best = channel.minErrorOffsets(a);
    bool exhaustive = true;
    for (unsigned level = 0; level < kQlcLevels; ++level) {
      double lowest = std::numeric_limits<double>::infinity();
      for (int offset = kOffsetMin; offset <= kOffsetMax; ++offset) {
        lowest = std::min(lowest, channel.levelErrorRate(a, level, offset));
      }
      exhaustive &= channel.levelErrorRate(a, level, best[level]) == lowest;
    }
    count.check(exhaustive, "minimum-error offsets are the exact minima over all 128 offsets");
  }

  // Minimum-error offsets against a brute-force scan of the sampled error count
  {
    QlcSettings settings;
    settings.wordline_variation = 0.0;  // every wordline of a zone shares one distribution
    QlcChannel flat(settings);
    flat.setRetention(20, 77, 3.0);
    const QlcAddress probe = address(20, 77, 0, 0, 0);
    const LevelOffsets best = flat.minErrorOffsets(probe);
    const unsigned levels[] = {0, 3, 7, 11, 14};
    const int span = 8;
    const unsigned wordlines = 8;
    for (unsigned level : levels) {
      const unsigned page = flat.levelPageType(level);
      std::vector<unsigned> errors(2 * span + 1, 0);
      std::vector<std::vector<unsigned>> partial(2 * span + 1,
                                                 std::vector<unsigned>(wordlines * 4, 0));
      pool.parallelFor((2 * span + 1) * wordlines * 4, [&](size_t job) {
        const unsigned k = unsigned(job / (wordlines * 4));
        const unsigned cell_group = unsigned(job % (wordlines * 4));
        LevelOffsets offsets = best;
        offsets[level] =
            int8_t(std::max(kOffsetMin, std::min(kOffsetMax, best[level] - span + int(k))));
        const QlcAddress a = address(20, 77, cell_group / 4, page, cell_group % 4);
        partial[k][cell_group] = flat.read(a, offsets, 0, 1000 + cell_group).error_count;
      });
      for (unsigned k = 0; k < errors.size(); ++k) {
        for (unsigned e : partial[k]) errors[k] += e;
      }
      // Three-point smoothing keeps sampling noise out of the flat valley floor.
      int scanned = 0;
      double lowest = std::numeric_limits<double>::infinity();
      for (int k = 1; k < 2 * span; ++k) {
        const double smooth = errors[k - 1] + 2.0 * errors[k] + errors[k + 1];
        if (smooth < lowest) {
          lowest = smooth;
          scanned = best[level] - span + k;
        }
      }
      char name[96];
      std::snprintf(name, sizeof(name), "level %u: scanned minimum %d within 2 of model's %d",
                    level, scanned, int(best[level]));
      count.check(std::abs(scanned - best[level]) <= 2, name);
    }
  }

  // Marked pages and erase
  {
    QlcChannel marked;
    marked.setRetention(2, 5, 3.0);
    marked.markWordline(2, 0, 5, 10, PageState::kErased);
    marked.markWordline(2, 0, 5, 11, PageState::kInterrupted);
    ReadResult erased = marked.read(address(2, 5, 10, 1, 0), retryStep(2));
    ReadResult interrupted = marked.read(address(2, 5, 11, 3, 3), LevelOffsets{});
    count.check(erased.state == PageState::kErased && erased.ones_count == n &&
                    erased.error_count == 0 && popcount(erased.bits) == n,
                "erased page reads all ones with no error");
    count.check(interrupted.state == PageState::kInterrupted && interrupted.ones_count == 0 &&
                    interrupted.error_count == 0,
                "interrupted page reads all zeros with no error");
    const auto before = marked.writtenBits(address(2, 5, 12, 0, 0));
    marked.erase(2, 5);
    count.check(marked.retention(2, 5) == 0.0, "erase clears retention");
    count.check(marked.wordlineState(2, 0, 5, 10) == PageState::kProgrammed,
                "erase clears page marks");
    count.check(marked.writtenBits(address(2, 5, 12, 0, 0)) != before, "erase writes new data");
  }

  // Exact bin LLRs against sampled senses
  {
    QlcChannel soft;
    soft.setRetention(9, 9, 3.0);
    const QlcAddress probe = address(9, 9, 4, 2, 0);
    const LevelOffsets center = soft.minErrorOffsets(probe);
    const std::vector<int> deltas(kSenseDelta.begin(), kSenseDelta.end());
    const auto llr = soft.exactBinLlr(probe, center, deltas);
    const auto probability = soft.binProbability(probe, center, deltas);
    double total = 0.0;
    for (double p : probability) total += p;
    count.check(std::fabs(total - 1.0) < 1e-9, "bin probabilities sum to one");

    // Senses of one step share a nonce, so each cell keeps one voltage.
    std::vector<unsigned> zero(deltas.size() + 1, 0);
    std::vector<unsigned> one(deltas.size() + 1, 0);
    for (unsigned cw = 0; cw < kCodewordsPerPage; ++cw) {
      QlcAddress a = probe;
      a.codeword = cw;
      const auto written = soft.writtenBits(a);
      std::vector<unsigned> bin(n, 0);
      for (int d : deltas) {
        const ReadResult r = soft.read(a, center, d, 42);
        for (unsigned i = 0; i < n; ++i) bin[i] += unsigned((r.bits[i >> 6] >> (i & 63)) & 1);
      }
      for (unsigned i = 0; i < n; ++i) {
        ((written[i >> 6] >> (i & 63)) & 1 ? one : zero)[bin[i]]++;
      }
    }
    bool close = true;
    for (size_t b = 0; b < llr.size(); ++b) {
      if (zero[b] < 50 || one[b] < 50) continue;
      const double sampled = std::log(double(zero[b]) / one[b]);
      close &= std::fabs(sampled - llr[b]) < 0.5;
      std::printf("bin %zu: exact LLR %.2f, sampled %.2f (%u zeros, %u ones)\n", b, llr[b], sampled,
                  zero[b], one[b]);
    }
    count.check(close, "sampled bin LLRs within 0.5 of the exact values");
    count.check(llr.front() * llr.back() < 0.0, "outer bins carry opposite signs");

    const auto table = quantizeLlr(llr);
    bool bounded = table.size() == llr.size();
    for (size_t b = 0; b < table.size() && bounded; ++b) {
      const double clipped =
          std::max(-double(kLlrLimit), std::min(double(kLlrLimit), llr[b] / kLlrStep));
      bounded = std::abs(table[b]) <= kLlrLimit && std::fabs(table[b] - clipped) <= 0.5;
    }
    count.check(bounded, "quantized LLRs within half a step of the clipped exact values");
  }

  return count.finish();
}
