#include <chrono>
#include <cstdio>
#include <random>
#include <set>

#include "../ldpc.h"
#include "test_check.h"

using namespace rrm_dv;

namespace {

std::vector<uint64_t> randomErrors(unsigned bits, unsigned weight, uint64_t seed) {
  std::mt19937_64 rng(seed);
  std::vector<uint64_t> pattern((bits + 63) / 64, 0);
  std::set<unsigned> chosen;
  while (chosen.size() < weight) chosen.insert(unsigned(rng() % bits));
  for (unsigned i : chosen) pattern[i >> 6] |= 1ULL << (i & 63);
  return pattern;
}

// Syndrome straight from the base matrix, independent of the expanded edge list
uint32_t denseSyndrome(const LdpcCode& code, const std::vector<uint64_t>& bits) {
  const unsigned z = code.circulant();
  uint32_t weight = 0;
  for (unsigned row = 0; row < kBaseRows; ++row) {
    for (unsigned i = 0; i < z; ++i) {
      unsigned parity = 0;
      for (unsigned column = 0; column < kBaseColumns; ++column) {
        const int s = code.shift(row, column);
        if (s < 0) continue;
        const unsigned v = column * z + (i + unsigned(s)) % z;
        parity ^= (bits[v >> 6] >> (v & 63)) & 1;
      }
      weight += parity;
    }
  }
  return weight;
}

void checkStructure(TestCount& count, const LdpcCode& code, const char* label) {
  const unsigned z = code.circulant();
  bool column_weights = true;
  bool row_weights = true;
  bool shifts_in_range = true;
  for (unsigned column = 0; column < kBaseColumns; ++column) {
    unsigned weight = 0;
    for (unsigned row = 0; row < kBaseRows; ++row) weight += code.shift(row, column) >= 0;
    column_weights &= weight == kColumnWeight;
  }
  for (unsigned row = 0; row < kBaseRows; ++row) {
    unsigned weight = 0;
    for (unsigned column = 0; column < kBaseColumns; ++column) {
      const int s = code.shift(row, column);
      weight += s >= 0;
      shifts_in_range &= s < int(z);
    }
    row_weights &= weight == kBaseColumns * kColumnWeight / kBaseRows;
  }

  // Four-cycles in the expanded graph
  bool no_four_cycle = true;
  for (unsigned r1 = 0; r1 < kBaseRows; ++r1) {
    for (unsigned r2 = r1 + 1; r2 < kBaseRows; ++r2) {
      std::set<unsigned> differences;
      for (unsigned column = 0; column < kBaseColumns; ++column) {
        const int a = code.shift(r1, column);
        const int b = code.shift(r2, column);
        if (a < 0 || b < 0) continue;
        no_four_cycle &= differences.insert(unsigned(a - b + int(z)) % z).second;
      }
    }
  }
  std::string prefix = label;
  count.check(column_weights, prefix + ": column weight 4");
  count.check(row_weights, prefix + ": row weight 36");
  count.check(shifts_in_range, prefix + ": shifts below the circulant size");
  count.check(no_four_cycle, prefix + ": no four-cycle");
  count.check(code.checks() == kBaseRows * z, prefix + ": check count");

  std::vector<uint64_t> ones(code.codewordWords(), ~0ULL);
  count.check(code.syndromeWeight(ones) == 0, prefix + ": all-ones word is a codeword");
}

}  // namespace

int main() {
  TestCount count;
  ThreadPool pool;

  for (unsigned bits : {4608U, 36864U}) {
    LdpcCode code(bits);
    MinSumDecoder decoder(code);
    const std::string label = "n=" + std::to_string(bits);
    checkStructure(count, code, label.c_str());

    // Zero error pattern
    std::vector<uint64_t> zero(code.codewordWords(), 0);
    count.check(decoder.syndromeOnly(zero) == 0, label + ": zero pattern has syndrome 0");
    DecodeResult clean = decoder.decodeHard(zero);
    count.check(clean.pass && clean.corrected_bits == 0 && clean.iterations == 0 &&
                    clean.initial_syndrome_weight == 0,
                label + ": zero pattern passes untouched");

    // Syndrome against an independent computation
    bool syndromes_agree = true;
    for (unsigned trial = 0; trial < 8; ++trial) {
      auto pattern = randomErrors(bits, 1 + trial * bits / 500, 100 + trial);
      syndromes_agree &= decoder.syndromeOnly(pattern) == denseSyndrome(code, pattern);
      syndromes_agree &=
          decoder.decodeHard(pattern).initial_syndrome_weight == denseSyndrome(code, pattern);
    }
    count.check(syndromes_agree, label + ": syndrome weight matches the base matrix");
    auto single = randomErrors(bits, 1, 7);
    count.check(decoder.syndromeOnly(single) == kColumnWeight,
                label + ": one error fails exactly four checks");

    // Well below capacity, 0.3% of the bits
    const unsigned low_weight = bits * 3 / 1000;
    const unsigned trials = 32;
    std::vector<DecodeResult> low(trials);
    pool.parallelFor(trials, [&](size_t t) {
      low[t] = decoder.decodeHard(randomErrors(bits, low_weight, 1000 + t));
    });
    bool all_pass = true;
    for (const auto& r : low) {
      all_pass &= r.pass && !r.miscorrected && r.corrected_bits == low_weight;
    }
    count.check(all_pass, label + ": 0.3% random errors all corrected, count exact");

    // Far above capacity, 3% and 1.5% of the bits
    for (unsigned per_mille : {30U, 15U}) {
      std::vector<DecodeResult> high(trials);
      pool.parallelFor(trials, [&](size_t t) {
        high[t] = decoder.decodeHard(randomErrors(bits, bits * per_mille / 1000, 2000 + t));
      });
      bool all_fail = true;
      for (const auto& r : high) all_fail &= !r.pass;
      count.check(all_fail, label + ": " + std::to_string(per_mille / 10.0).substr(0, 3) +
                                "% random errors all fail");
    }

    // Determinism, serial against the pool
    auto pattern = randomErrors(bits, bits * 8 / 1000, 77);
    DecodeResult first = decoder.decodeHard(pattern);
    std::vector<DecodeResult> again(8);
    pool.parallelFor(again.size(), [&](size_t t) { again[t] = decoder.decodeHard(pattern); });
    bool same = true;
    for (const auto& r : again) {
      same &= r.pass == first.pass && r.corrected_bits == first.corrected_bits &&
              r.iterations == first.iterations &&
              r.initial_syndrome_weight == first.initial_syndrome_weight;
    }
    count.check(same, label + ": decode is deterministic across threads");

    // Soft input at 2.5% errors, where hard decoding fails, with errors at LLR -1 and
    // correct bits at 3 to 7
    const unsigned soft_weight = bits * 25 / 1000;
    unsigned soft_pass = 0;
    unsigned hard_pass = 0;
    bool reference_agrees = true;
    for (unsigned t = 0; t < 8; ++t) {
      auto errors = randomErrors(bits, soft_weight, 3000 + t);
      std::mt19937_64 rng(4000 + t);
      std::vector<int8_t> relative(bits);
      std::vector<int8_t> absolute(bits);
      std::vector<uint64_t> written(code.codewordWords());
      for (auto& w : written) w = rng();
      for (unsigned v = 0; v < bits; ++v) {
        const bool error = (errors[v >> 6] >> (v & 63)) & 1;
        relative[v] = error ? int8_t(-1) : int8_t(3 + rng() % 5);
        const bool written_bit = (written[v >> 6] >> (v & 63)) & 1;
        absolute[v] = written_bit ? int8_t(-relative[v]) : relative[v];
      }
      DecodeResult soft = decoder.decodeSoft(relative);
      DecodeResult soft_reference = decoder.decodeSoft(absolute, &written);
      soft_pass += soft.pass && !soft.miscorrected && soft.corrected_bits == soft_weight;
      hard_pass += decoder.decodeHard(errors).pass;
      reference_agrees &= soft.pass == soft_reference.pass &&
                          soft.corrected_bits == soft_reference.corrected_bits &&
                          soft.iterations == soft_reference.iterations;
    }
    count.check(soft_pass == 8, label + ": soft input corrects 2.5% weak errors");
    count.check(hard_pass == 0, label + ": hard input fails on the same patterns");
    count.check(reference_agrees, label + ": reference bits flip LLR signs");
  }

  // Time of one full-size decode
  {
    LdpcCode code(36864);
    MinSumDecoder decoder(code);
    auto failing = randomErrors(36864, 36864 * 12 / 1000, 5);
    auto passing = randomErrors(36864, 36864 * 6 / 1000, 6);
    auto start = std::chrono::steady_clock::now();
    DecodeResult f = decoder.decodeHard(failing);
    auto middle = std::chrono::steady_clock::now();
    DecodeResult p = decoder.decodeHard(passing);
    auto end = std::chrono::steady_clock::now();
    std::printf(
        "full-size decode: %.1f ms failing (%u iterations), %.1f ms passing at 0.6%% "
        "(%u iterations)\n",
        std::chrono::duration<double, std::milli>(middle - start).count(), f.iterations,
        std::chrono::duration<double, std::milli>(end - middle).count(), p.iterations);
    count.check(!f.pass && f.iterations == kDefaultIterations, "1.2% decode runs to the cap");
    count.check(p.pass, "0.6% decode passes");
  }
  return count.finish();
}
