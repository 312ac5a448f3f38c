#pragma once

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <vector>

namespace soft_model {

constexpr int kSlots = 8;
constexpr int kBins = 8;
constexpr int kPageTypes = 4;

// Bin of each cell: the number of senses that read one.
inline std::vector<int> bins(const std::vector<std::vector<uint8_t>>& senses, int cells) {
  std::vector<int> bin(cells, 0);
  for (const auto& sense : senses) {
    for (int i = 0; i < cells; ++i) bin[i] += sense[i];
  }
  return bin;
}

inline int floorDiv(int a, int b) {
  int q = a / b;
  if ((a % b != 0) && ((a < 0) != (b < 0))) --q;
  return q;
}

// Fixed-point base-2 logarithm with 8 fraction bits: 256 e + round(256 log2(1 + f / 64)),
// e the position of the leading one and f the six bits below it.
inline int log2Fixed(uint32_t x) {
  int e = 31;
  while (e > 0 && !((x >> e) & 1u)) --e;
  uint32_t f;
  if (e >= 6) {
    f = (x >> (e - 6)) & 63u;
  } else {
    f = (x << (6 - e)) & 63u;
  }
  int table = static_cast<int>(std::lround(256.0 * std::log2(1.0 + f / 64.0)));
  return 256 * e + table;
}

// Per-bin estimate round(log2(n - k + 1) - log2(k + 1)) in the fixed-point form,
// halves rounded up, saturated to the 4-bit range.
inline int estimate(uint32_t n, uint32_t k) {
  int d = log2Fixed(n - k + 1) - log2Fixed(k + 1);
  int est = floorDiv(d + 128, 256);
  return std::clamp(est, -8, 7);
}

inline int blend(int old_llr, int est) { return floorDiv(old_llr + est + 1, 2); }

}  // namespace soft_model
