#include "qlc_channel.h"

#include <algorithm>
#include <cmath>
#include <stdexcept>

namespace rrm_dv {

namespace {

uint64_t mix(uint64_t z) {
  z += 0x9e3779b97f4a7c15ULL;
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
  return z ^ (z >> 31);
}

uint64_t hashOf(std::initializer_list<uint64_t> words) {
  uint64_t h = 0x6a09e667f3bcc909ULL;
  for (uint64_t w : words) h = mix(h ^ mix(w));
  return h;
}

// Uniform in [-1, 1)
double signedUniform(uint64_t h) { return double(h >> 11) * (2.0 / 9007199254740992.0) - 1.0; }

// Box-Muller from one 64-bit hash
double gaussian(uint64_t h) {
  const double u1 = (double((h >> 32) & 0xffffffffULL) + 1.0) * (1.0 / 4294967296.0);
  const double u2 = double(h & 0xffffffffULL) * (1.0 / 4294967296.0);
  return std::sqrt(-2.0 * std::log(u1)) * std::cos(6.283185307179586 * u2);
}

double normalCdf(double x) { return 0.5 * std::erfc(-x / std::sqrt(2.0)); }

constexpr uint64_t kTagState = 1;
constexpr uint64_t kTagProgram = 2;
constexpr uint64_t kTagRead = 3;
constexpr uint64_t kTagBlock = 4;
constexpr uint64_t kTagZone = 5;
constexpr uint64_t kTagWordline = 6;
constexpr uint64_t kTagJitter = 7;
constexpr uint64_t kTagPlane = 8;

uint64_t wordlineKey(unsigned die, unsigned plane, unsigned block, unsigned wordline) {
  return (uint64_t(die) << 48) ^ (uint64_t(plane) << 44) ^ (uint64_t(block) << 20) ^ wordline;
}

}  // namespace

// TEAM FIRMWARE TABLES
LevelOffsets alongDirection(int shift) {
  LevelOffsets offsets{};
  for (unsigned level = 0; level < kQlcLevels; ++level) {
    const int product = shift * kValleyWeight[level];
    const int half = int(kValleyWeightOne / 2);
    const int value = product >= 0 ? (product + half) / int(kValleyWeightOne)
                                   : -((-product + half) / int(kValleyWeightOne));
    offsets[level] = static_cast<int8_t>(std::max(kOffsetMin, std::min(kOffsetMax, value)));
  }
  return offsets;
}

std::vector<int> quantizeLlr(const std::vector<double>& llr) {
  std::vector<int> table;
  for (double value : llr) {
    const double clipped =
        std::max(-double(kLlrLimit), std::min(double(kLlrLimit), value / kLlrStep));
    table.push_back(int(std::lround(clipped)));
  }
  return table;
}

// TEMPERATURE RUNS
std::array<double, kQlcStates> temperatureRunCoefficients() {
  std::array<double, kQlcStates> coefficient{};
  coefficient[0] = -0.020;
  for (unsigned s = 1; s < kQlcStates; ++s) coefficient[s] = -(0.040 + 0.080 * double(s) / (kQlcStates - 1));
  return coefficient;
}

std::array<int, kQlcLevels> temperatureLevelCoefficients(const QlcSettings& settings) {
  const QlcChannel fresh(settings);
  std::array<int, kQlcLevels> k{};
  for (unsigned level = 0; level < kQlcLevels; ++level) {
    const double position = fresh.defaultLevel(level);
    const double sigma_low = std::hypot(settings.state_sigma[level], settings.read_noise_sigma);
    const double sigma_high = std::hypot(settings.state_sigma[level + 1], settings.read_noise_sigma);
    const double weight_low = (position - settings.state_mean[level]) / (sigma_low * sigma_low);
    const double weight_high = (settings.state_mean[level + 1] - position) / (sigma_high * sigma_high);
    const double movement = (weight_low * settings.temperature_coefficient[level] +
                             weight_high * settings.temperature_coefficient[level + 1]) /
                            (weight_low + weight_high);
    const double scaled = 64.0 * movement;
    k[level] = int(scaled < 0.0 ? -std::floor(-scaled + 0.5) : std::floor(scaled + 0.5));
  }
  return k;
}

// DEFAULT SETTINGS
QlcSettings::QlcSettings() {
  state_mean[0] = -8.0;
  state_sigma[0] = 8.0;
  for (unsigned s = 1; s < kQlcStates; ++s) {
    state_mean[s] = 36.0 * s;
    state_sigma[s] = 5.0 + 0.04 * s;
  }

  // Inverted binary-reflected Gray code: TSB flips 8 times, MSB 4, CSB 2, LSB once
  for (unsigned s = 0; s < kQlcStates; ++s) {
    const unsigned gray = s ^ (s >> 1);
    const unsigned bits = (~gray) & 0xf;
    state_bits[s] = static_cast<uint8_t>(((bits >> 3) & 1) | (((bits >> 2) & 1) << 1) |
                                         (((bits >> 1) & 1) << 2) | ((bits & 1) << 3));
  }
}

// CONSTRUCTION
QlcChannel::QlcChannel(const QlcSettings& settings) : settings_(settings) {
  if (settings_.codeword_bits == 0 || settings_.codeword_bits % 64 != 0) {
    throw std::invalid_argument("codeword size must be a multiple of 64 bits");
  }
  for (unsigned level = 0; level < kQlcLevels; ++level) {
    const unsigned change = settings_.state_bits[level] ^ settings_.state_bits[level + 1];
    if (change == 0 || (change & (change - 1)) != 0) {
      throw std::invalid_argument("state map must change exactly one page bit per level");
    }
    unsigned page = 0;
    while (!((change >> page) & 1)) ++page;
    level_page_[level] = page;
    level_polarity_[level] = (settings_.state_bits[level] >> page) & 1;
    page_levels_[page].push_back(level);
  }

  // Factory positions are the fresh minimum-error points.
  for (unsigned level = 0; level < kQlcLevels; ++level) {
    default_level_[level] = 0;
    const double lo = settings_.state_mean[level];
    const double hi = settings_.state_mean[level + 1];
    double best_rate = 2.0;
    int best = 0;
    for (int position = int(std::floor(lo)); position <= int(std::ceil(hi)); ++position) {
      double rate = 0.0;
      for (unsigned s = 0; s < kQlcStates; ++s) {
        const double sigma = std::hypot(settings_.state_sigma[s], settings_.read_noise_sigma);
        const double p = normalCdf((position - settings_.state_mean[s]) / sigma);
        rate += s <= level ? 1.0 - p : p;
      }
      if (rate < best_rate) {
        best_rate = rate;
        best = position;
      }
    }
    default_level_[level] = best;
  }
}

unsigned QlcChannel::zoneOf(unsigned wordline) const {
  unsigned zone = 0;
  while (zone < 3 && wordline >= settings_.zone_bounds[zone]) ++zone;
  return zone;
}

double QlcChannel::profileFactor(unsigned wordline) const {
  if (!settings_.wordline_profile) return 1.0;
  const double last = double(settings_.wordlines_per_block - 1);
  return 1.0 + kProfileSlope * (2.0 * double(wordline) / last - 1.0);
}

// Every die has one plane at each of the four factors, so the planes of a wordline always
// spread over the whole range.
double QlcChannel::planeFactor(unsigned die, unsigned plane) const {
  if (settings_.plane_variation == 0.0) return 1.0;
  std::array<unsigned, kPlanes> rank = {0, 1, 2, 3};
  uint64_t draw = hashOf({settings_.seed, kTagPlane, die});
  for (unsigned n = kPlanes - 1; n > 0; --n) {
    std::swap(rank[n], rank[draw % (n + 1)]);
    draw /= n + 1;
  }
  const double position = -1.0 + 2.0 * double(rank[plane & 3]) / double(kPlanes - 1);
  return 1.0 + settings_.plane_variation * position;
}

// BLOCK STATE
uint64_t QlcChannel::blockKey(unsigned die, unsigned block) const {
  return (uint64_t(die) << 32) | block;
}

QlcChannel::BlockState QlcChannel::blockState(unsigned die, unsigned block) const {
  auto it = blocks_.find(blockKey(die, block));
  if (it != blocks_.end()) return it->second;
  BlockState state;
  state.retention = default_retention_;
  return state;
}

void QlcChannel::setDieTemperature(unsigned die, int degrees) { die_temperature_[die] = degrees; }

int QlcChannel::dieTemperature(unsigned die) const {
  auto it = die_temperature_.find(die);
  return it == die_temperature_.end() ? 25 : it->second;
}

void QlcChannel::setProgramTemperature(unsigned die, unsigned block, int degrees) {
  BlockState state = blockState(die, block);
  state.program_set = true;
  state.program_temperature = degrees;
  blocks_[blockKey(die, block)] = state;
}

int QlcChannel::programTemperature(unsigned die, unsigned block) const {
  const BlockState state = blockState(die, block);
  return state.program_set ? state.program_temperature : default_program_temperature_;
}

bool QlcChannel::temperatureEffect() const {
  for (double a : settings_.temperature_coefficient) {
    if (a != 0.0) return true;
  }
  return false;
}

double QlcChannel::temperatureShift(const QlcAddress& address, unsigned state) const {
  const int difference = dieTemperature(address.die) - programTemperature(address.die, address.block);
  return settings_.temperature_coefficient[state] * double(difference);
}

void QlcChannel::setRetention(unsigned die, unsigned block, double retention) {
  BlockState state = blockState(die, block);
  state.retention = retention;
  blocks_[blockKey(die, block)] = state;
}

double QlcChannel::retention(unsigned die, unsigned block) const {
  return blockState(die, block).retention;
}

void QlcChannel::erase(unsigned die, unsigned block) {
  BlockState state = blockState(die, block);
  state.retention = 0.0;
  state.erase_count++;
  blocks_[blockKey(die, block)] = state;
  for (auto it = marked_.begin(); it != marked_.end();) {
    const uint64_t key = it->first;
    if ((key >> 48) == die && ((key >> 20) & 0xffffff) == block) {
      it = marked_.erase(it);
    } else {
      ++it;
    }
  }
}

void QlcChannel::markWordline(unsigned die, unsigned plane, unsigned block, unsigned wordline,
                              PageState state) {
  const uint64_t key = wordlineKey(die, plane, block, wordline);
  if (state == PageState::kProgrammed) {
    marked_.erase(key);
  } else {
    marked_[key] = state;
  }
}

PageState QlcChannel::wordlineState(unsigned die, unsigned plane, unsigned block,
                                    unsigned wordline) const {
  auto it = marked_.find(wordlineKey(die, plane, block, wordline));
  return it == marked_.end() ? PageState::kProgrammed : it->second;
}

// STATE DISTRIBUTIONS
double QlcChannel::stateMean(const QlcAddress& address, unsigned state) const {
  const QlcSettings& s = settings_;
  const BlockState block = blockState(address.die, address.block);
  const double age = std::log1p(block.retention / s.retention_knee);
  const uint64_t die = address.die;
  const uint64_t blk = address.block;
  const double block_factor =
      1.0 + s.block_variation * signedUniform(hashOf({s.seed, kTagBlock, die, blk}));
  const double zone_factor =
      1.0 + s.zone_variation *
                signedUniform(hashOf({s.seed, kTagZone, die, blk, zoneOf(address.wordline)}));
  const double wordline_factor =
      1.0 + s.wordline_variation *
                signedUniform(hashOf({s.seed, kTagWordline, die, blk, address.wordline}));
  const double factor = block_factor * zone_factor * wordline_factor * profileFactor(address.wordline) *
                        planeFactor(address.die, address.plane);
  const double jitter =
      s.level_jitter * signedUniform(hashOf({s.seed, kTagJitter, die, blk, state}));
  double mean = s.state_mean[0] + s.erased_shift * age * factor;
  if (state != 0) {
    const double loss = s.shift_scale * (double(state) / (kQlcStates - 1)) * age * factor;
    mean = s.state_mean[state] - loss + (age > 0.0 ? jitter * std::min(age, 1.0) : 0.0);
  }
  // Left out entirely when off, so that every run without it reads exactly as before
  return temperatureEffect() ? mean + temperatureShift(address, state) : mean;
}

double QlcChannel::stateSigma(const QlcAddress& address, unsigned state) const {
  const BlockState block = blockState(address.die, address.block);
  const double age = std::log1p(block.retention / settings_.retention_knee);
  const double program = settings_.state_sigma[state] * (1.0 + settings_.sigma_growth * age);
  return std::hypot(program, settings_.read_noise_sigma);
}

double QlcChannel::levelPosition(unsigned level, int offset) const {
  return double(default_level_[level] + offset);
}

// READS
std::vector<uint64_t> QlcChannel::writtenBits(const QlcAddress& address) const {
  const unsigned n = settings_.codeword_bits;
  std::vector<uint64_t> bits(codewordWords(), 0);
  const BlockState block = blockState(address.die, address.block);
  const uint64_t key = hashOf({settings_.seed, kTagState, address.die, address.plane, address.block,
                               address.wordline, block.erase_count});
  const uint64_t first = uint64_t(address.codeword) * n;
  for (unsigned i = 0; i < n; ++i) {
    const unsigned state = mix(key ^ (first + i)) & 0xf;
    if ((settings_.state_bits[state] >> address.page_type) & 1) bits[i >> 6] |= 1ULL << (i & 63);
  }
  return bits;
}

ReadResult QlcChannel::read(const QlcAddress& address, const LevelOffsets& offsets, int sense_delta,
                            uint64_t nonce) const {
  if (address.page_type >= kPageTypes || address.codeword >= kCodewordsPerPage) {
    throw std::invalid_argument("bad page type or codeword");
  }
  for (int8_t offset : offsets) {
    if (offset < kOffsetMin || offset > kOffsetMax) {
      throw std::invalid_argument("offset outside the signed 7-bit range");
    }
  }
  const unsigned n = settings_.codeword_bits;
  ReadResult result;
  result.bits.assign(codewordWords(), 0);
  result.errors.assign(codewordWords(), 0);
  result.state = wordlineState(address.die, address.plane, address.block, address.wordline);

  // Marked pages read their own constant content.
  if (result.state == PageState::kErased) {
    std::fill(result.bits.begin(), result.bits.end(), ~0ULL);
    result.ones_count = n;
    return result;
  }
  if (result.state == PageState::kInterrupted) return result;

  // Per-state voltage parameters
  const QlcSettings& s = settings_;
  const BlockState block = blockState(address.die, address.block);
  const double age = std::log1p(block.retention / s.retention_knee);
  std::array<double, kQlcStates> mean;
  std::array<double, kQlcStates> program_sigma;
  for (unsigned state = 0; state < kQlcStates; ++state) {
    mean[state] = stateMean(address, state);
    program_sigma[state] = s.state_sigma[state] * (1.0 + s.sigma_growth * age);
  }

  // Page thresholds
  const auto& levels = page_levels_[address.page_type];
  std::vector<double> threshold;
  for (unsigned level : levels) {
    threshold.push_back(levelPosition(level, offsets[level] + sense_delta));
  }
  const unsigned base_bit = (s.state_bits[0] >> address.page_type) & 1;

  const uint64_t state_key = hashOf({s.seed, kTagState, address.die, address.plane, address.block,
                                     address.wordline, block.erase_count});
  const uint64_t program_key = hashOf({s.seed, kTagProgram, address.die, address.plane,
                                       address.block, address.wordline, block.erase_count});
  const uint64_t read_key = hashOf({s.seed, kTagRead, address.die, address.plane, address.block,
                                    address.wordline, block.erase_count, nonce});
  const uint64_t first = uint64_t(address.codeword) * n;

  for (unsigned i = 0; i < n; ++i) {
    const uint64_t cell = first + i;
    const unsigned state = mix(state_key ^ cell) & 0xf;
    const double voltage = mean[state] + program_sigma[state] * gaussian(mix(program_key ^ cell)) +
                           s.read_noise_sigma * gaussian(mix(read_key ^ cell));
    unsigned bit = base_bit;
    for (double t : threshold) bit ^= voltage > t;
    const unsigned written = (s.state_bits[state] >> address.page_type) & 1;
    if (bit) {
      result.bits[i >> 6] |= 1ULL << (i & 63);
      result.ones_count++;
    }
    if (bit != written) {
      result.errors[i >> 6] |= 1ULL << (i & 63);
      result.error_count++;
    }
  }
  return result;
}

// EXACT GAUSSIAN QUANTITIES
double QlcChannel::levelErrorRate(const QlcAddress& address, unsigned level, int offset) const {
  const double position = levelPosition(level, offset);
  double rate = 0.0;
  for (unsigned state = 0; state < kQlcStates; ++state) {
    const double p = normalCdf((position - stateMean(address, state)) / stateSigma(address, state));
    rate += state <= level ? 1.0 - p : p;
  }
  return rate / kQlcStates;
}

LevelOffsets QlcChannel::minErrorOffsets(const QlcAddress& address) const {
  LevelOffsets best{};
  for (unsigned level = 0; level < kQlcLevels; ++level) {
    double best_rate = 2.0;
    int best_offset = 0;
    for (int magnitude = 0; magnitude <= 64; ++magnitude) {
      for (int offset : {-magnitude, magnitude}) {
        if (offset < kOffsetMin || offset > kOffsetMax) continue;
        const double rate = levelErrorRate(address, level, offset);
        if (rate < best_rate) {
          best_rate = rate;
          best_offset = offset;
        }
      }
    }
    best[level] = static_cast<int8_t>(best_offset);
  }
  return best;
}

namespace {

struct Interval {
  double low;
  double high;
  unsigned bin;  // senses that read one
  unsigned bit;  // bit read at the plain offsets
};

}  // namespace

// Splits the voltage axis at every sense threshold of the page.
static std::vector<Interval> pageIntervals(const std::vector<double>& thresholds,
                                           const std::vector<int>& deltas, unsigned base_bit) {
  std::vector<double> cuts;
  for (double t : thresholds) {
    cuts.push_back(t);
    for (int d : deltas) cuts.push_back(t + d);
  }
  std::sort(cuts.begin(), cuts.end());
  cuts.erase(std::unique(cuts.begin(), cuts.end()), cuts.end());
  std::vector<Interval> intervals;
  double low = -HUGE_VAL;
  for (size_t k = 0; k <= cuts.size(); ++k) {
    const double high = k < cuts.size() ? cuts[k] : HUGE_VAL;
    double probe;
    if (std::isinf(low) && std::isinf(high)) {
      probe = 0.0;
    } else if (std::isinf(low)) {
      probe = high - 1.0;
    } else if (std::isinf(high)) {
      probe = low + 1.0;
    } else {
      probe = 0.5 * (low + high);
    }
    Interval interval{low, high, 0, base_bit};
    for (double t : thresholds) interval.bit ^= probe > t;
    for (int d : deltas) {
      unsigned bit = base_bit;
      for (double t : thresholds) bit ^= probe > t + d;
      interval.bin += bit;
    }
    intervals.push_back(interval);
    low = high;
  }
  return intervals;
}

double QlcChannel::pageErrorRate(const QlcAddress& address, const LevelOffsets& offsets) const {
  std::vector<double> thresholds;
  for (unsigned level : page_levels_[address.page_type]) {
    thresholds.push_back(levelPosition(level, offsets[level]));
  }
  const unsigned base_bit = (settings_.state_bits[0] >> address.page_type) & 1;
  const auto intervals = pageIntervals(thresholds, {}, base_bit);
  double rate = 0.0;
  for (unsigned state = 0; state < kQlcStates; ++state) {
    const double mean = stateMean(address, state);
    const double sigma = stateSigma(address, state);
    const unsigned written = (settings_.state_bits[state] >> address.page_type) & 1;
    for (const auto& interval : intervals) {
      if (interval.bit == written) continue;
      rate += normalCdf((interval.high - mean) / sigma) - normalCdf((interval.low - mean) / sigma);
    }
  }
  return rate / kQlcStates;
}

std::vector<double> QlcChannel::binProbability(const QlcAddress& address,
                                               const LevelOffsets& offsets,
                                               const std::vector<int>& deltas) const {
  std::vector<double> thresholds;
  for (unsigned level : page_levels_[address.page_type]) {
    thresholds.push_back(levelPosition(level, offsets[level]));
  }
  const unsigned base_bit = (settings_.state_bits[0] >> address.page_type) & 1;
  const auto intervals = pageIntervals(thresholds, deltas, base_bit);
  std::vector<double> probability(deltas.size() + 1, 0.0);
  for (unsigned state = 0; state < kQlcStates; ++state) {
    const double mean = stateMean(address, state);
    const double sigma = stateSigma(address, state);
    for (const auto& interval : intervals) {
      probability[interval.bin] +=
          (normalCdf((interval.high - mean) / sigma) - normalCdf((interval.low - mean) / sigma)) /
          kQlcStates;
    }
  }
  return probability;
}

std::vector<double> QlcChannel::exactBinLlr(const QlcAddress& address, const LevelOffsets& offsets,
                                            const std::vector<int>& deltas) const {
  std::vector<double> thresholds;
  for (unsigned level : page_levels_[address.page_type]) {
    thresholds.push_back(levelPosition(level, offsets[level]));
  }
  const unsigned base_bit = (settings_.state_bits[0] >> address.page_type) & 1;
  const auto intervals = pageIntervals(thresholds, deltas, base_bit);
  std::vector<double> zero(deltas.size() + 1, 0.0);
  std::vector<double> one(deltas.size() + 1, 0.0);
  for (unsigned state = 0; state < kQlcStates; ++state) {
    const double mean = stateMean(address, state);
    const double sigma = stateSigma(address, state);
    const unsigned written = (settings_.state_bits[state] >> address.page_type) & 1;
    for (const auto& interval : intervals) {
      // Upper tail for intervals right of the mean keeps precision far out.
      const double zl = (interval.low - mean) / sigma;
      const double zh = (interval.high - mean) / sigma;
      const double p = zl > 0.0 ? normalCdf(-zl) - normalCdf(-zh) : normalCdf(zh) - normalCdf(zl);
      (written ? one : zero)[interval.bin] += p;
    }
  }
  std::vector<double> llr(deltas.size() + 1, 0.0);
  for (size_t b = 0; b < llr.size(); ++b) {
    if (zero[b] <= 0.0 && one[b] <= 0.0) {
      llr[b] = 0.0;
    } else if (one[b] <= 0.0) {
      llr[b] = HUGE_VAL;
    } else if (zero[b] <= 0.0) {
      llr[b] = -HUGE_VAL;
    } else {
      llr[b] = std::log(zero[b] / one[b]);
    }
  }
  return llr;
}

}  // namespace rrm_dv
