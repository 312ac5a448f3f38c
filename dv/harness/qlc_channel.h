#pragma once

#include <array>
#include <cstdint>
#include <unordered_map>
#include <vector>

namespace rrm_dv {

// DIMENSIONS
constexpr unsigned kQlcStates = 16;
constexpr unsigned kQlcLevels = 15;
constexpr unsigned kPageTypes = 4;  // 0 LSB, 1 CSB, 2 MSB, 3 TSB
constexpr unsigned kCodewordsPerPage = 4;
constexpr int kOffsetMin = -64;
constexpr int kOffsetMax = 63;
constexpr double kProfileSlope = 0.30;
constexpr unsigned kPlanes = 4;
constexpr double kPlaneVariation = 0.10;  // per-plane shift of the multi-plane runs

using LevelOffsets = std::array<int8_t, kQlcLevels>;

enum class PageState : uint8_t {
  kProgrammed = 0,
  kErased = 1,       // reads all ones
  kInterrupted = 2,  // program interrupted, reads all zeros
};

struct QlcAddress {
  unsigned die = 0;
  unsigned plane = 0;
  unsigned block = 0;
  unsigned wordline = 0;
  unsigned page_type = 0;
  unsigned codeword = 0;  // 0..3 within the page
};

struct QlcSettings {
  uint64_t seed = 1;
  unsigned codeword_bits = 36864;
  unsigned wordlines_per_block = 64;
  std::array<unsigned, 3> zone_bounds = {16, 32, 48};  // first wordline of zones 1..3

  // Fresh state distributions in DAC steps
  std::array<double, kQlcStates> state_mean;
  std::array<double, kQlcStates> state_sigma;

  // Retention law
  double shift_scale = 30.0;         // mean loss of state 15 at unit log-retention
  double retention_knee = 1.0;       // r0 in log(1 + r / r0)
  double sigma_growth = 0.10;        // relative sigma growth at unit log-retention
  double erased_shift = 2.0;         // upward drift of state 0 at unit log-retention
  double block_variation = 0.15;     // +-fraction, per die and block
  double zone_variation = 0.06;      // +-fraction, per die, block and zone
  double wordline_variation = 0.02;  // +-fraction, per wordline
  // Within-zone profile: the shift factor of wordline w is multiplied by
  // 1 + kProfileSlope * (2 * w / (wordlines_per_block - 1) - 1)
  bool wordline_profile = false;
  // Per-plane shift: the four planes of a die scale the shift factor by 1 + plane_variation
  // times -1, -1/3, +1/3 and +1, in an order drawn per die. 0 leaves it off.
  double plane_variation = 0.0;
  double level_jitter = 1.0;         // +-DAC steps per die, block and state

  double read_noise_sigma = 1.5;  // per read, DAC steps

  // Temperature effect: state s moves by temperature_coefficient[s] * (T_read - T_prog)
  // steps. All zero leaves it off.
  std::array<double, kQlcStates> temperature_coefficient{};

  // Page bits of each state, bit p is page type p. Default is the 1-2-4-8 Gray map.
  std::array<uint8_t, kQlcStates> state_bits;

  QlcSettings();
};

struct ReadResult {
  std::vector<uint64_t> bits;    // read bits, bit i in word i / 64, position i % 64
  std::vector<uint64_t> errors;  // bits XOR written data
  uint32_t error_count = 0;
  uint32_t ones_count = 0;
  PageState state = PageState::kProgrammed;
};

// TEAM FIRMWARE TABLES
// Measurement runs load these as the retry table of every page type and as the valley
// direction. Level L of a shift t reads at round(t * weight[L] / 32), halves away from zero.
constexpr unsigned kRetrySteps = 8;
constexpr unsigned kValleyWeightOne = 32;
constexpr std::array<int, kRetrySteps> kRetryShift = {-8, -14, -20, -27, -34, -41, -48, -56};
constexpr std::array<int, kQlcLevels> kValleyWeight = {0,  3,  6,  8,  10, 12, 14, 17,
                                                       19, 21, 23, 25, 28, 30, 32};
LevelOffsets alongDirection(int shift);

// Soft senses of the measurement runs, and the 4-bit LLR scale (one step is one nat)
constexpr std::array<int, 5> kSenseDelta = {-12, -6, 0, 6, 12};
// One table step is one bit of log2(P(0) / P(1)), as the interface specification fixes it.
constexpr double kLlrStep = 0.6931471805599453;
constexpr int kLlrLimit = 7;
// round(llr / kLlrStep) clipped to +-kLlrLimit, infinities included
std::vector<int> quantizeLlr(const std::vector<double>& llr);
inline LevelOffsets retryStep(unsigned step) { return alongDirection(kRetryShift[step]); }

// TEMPERATURE RUNS
// Steps per degree of each state: the erased state moves least, and the programmed states
// fall more the more charge they hold.
std::array<double, kQlcStates> temperatureRunCoefficients();
// Firmware's k_L in 1/64 step per degree: the movement of each level's minimum-error point
// from the coefficients of its two states, weighted by the level's fresh position between
// them, rounded with halves away from zero.
std::array<int, kQlcLevels> temperatureLevelCoefficients(const QlcSettings& settings);

class QlcChannel {
 public:
  explicit QlcChannel(const QlcSettings& settings = QlcSettings());

  const QlcSettings& settings() const { return settings_; }
  unsigned codewordBits() const { return settings_.codeword_bits; }
  unsigned codewordWords() const { return (settings_.codeword_bits + 63) / 64; }
  unsigned zoneOf(unsigned wordline) const;
  double profileFactor(unsigned wordline) const;
  double planeFactor(unsigned die, unsigned plane) const;

  // LEVEL MAP
  unsigned levelPageType(unsigned level) const { return level_page_[level]; }
  // True when the page bit goes from 1 to 0 as the voltage rises through the level.
  bool levelPolarity(unsigned level) const { return level_polarity_[level]; }
  const std::vector<unsigned>& pageLevels(unsigned page_type) const {
    return page_levels_[page_type];
  }
  int defaultLevel(unsigned level) const { return default_level_[level]; }

  // BLOCK STATE
  // Not thread-safe against concurrent reads.
  void setRetention(unsigned die, unsigned block, double retention);
  double retention(unsigned die, unsigned block) const;
  void setDefaultRetention(double retention) { default_retention_ = retention; }
  // Degrees C. Dies read at 25 and blocks are programmed at 25 unless set.
  void setDieTemperature(unsigned die, int degrees);
  int dieTemperature(unsigned die) const;
  void setProgramTemperature(unsigned die, unsigned block, int degrees);
  void setDefaultProgramTemperature(int degrees) { default_program_temperature_ = degrees; }
  int programTemperature(unsigned die, unsigned block) const;
  void erase(unsigned die, unsigned block);
  void markWordline(unsigned die, unsigned plane, unsigned block, unsigned wordline,
                    PageState state);
  PageState wordlineState(unsigned die, unsigned plane, unsigned block, unsigned wordline) const;

  // READS
  // Thread-safe. Each level reads at defaultLevel + offset + sense_delta (sense_delta on
  // the page's levels only). The read noise draw depends on the address and the nonce, so
  // senses that share a nonce share one noise draw.
  ReadResult read(const QlcAddress& address, const LevelOffsets& offsets, int sense_delta = 0,
                  uint64_t nonce = 0) const;
  std::vector<uint64_t> writtenBits(const QlcAddress& address) const;

  // EXACT GAUSSIAN QUANTITIES
  double stateMean(const QlcAddress& address, unsigned state) const;
  double stateSigma(const QlcAddress& address, unsigned state) const;  // includes read noise
  // Expected fraction of cells that a single level misreads at a given offset.
  double levelErrorRate(const QlcAddress& address, unsigned level, int offset) const;
  // Offset in [-64, 63] with the lowest levelErrorRate, ties to the smaller magnitude.
  LevelOffsets minErrorOffsets(const QlcAddress& address) const;
  // Expected bit error rate of the page at the given offsets.
  double pageErrorRate(const QlcAddress& address, const LevelOffsets& offsets) const;
  // ln(P(bit 0, bin b) / P(bit 1, bin b)) for b = 0..deltas.size(), where bin b means b of
  // the senses read one. Senses use offsets + deltas[k] on the page's levels.
  std::vector<double> exactBinLlr(const QlcAddress& address, const LevelOffsets& offsets,
                                  const std::vector<int>& deltas) const;
  // Probability of each bin, same order as exactBinLlr.
  std::vector<double> binProbability(const QlcAddress& address, const LevelOffsets& offsets,
                                     const std::vector<int>& deltas) const;

 private:
  struct BlockState {
    double retention = 0.0;
    uint32_t erase_count = 0;
    bool program_set = false;
    int program_temperature = 25;
  };

  uint64_t blockKey(unsigned die, unsigned block) const;
  BlockState blockState(unsigned die, unsigned block) const;
  double levelPosition(unsigned level, int offset) const;
  double temperatureShift(const QlcAddress& address, unsigned state) const;
  bool temperatureEffect() const;

  QlcSettings settings_;
  std::array<unsigned, kQlcLevels> level_page_;
  std::array<bool, kQlcLevels> level_polarity_;
  std::array<std::vector<unsigned>, kPageTypes> page_levels_;
  std::array<int, kQlcLevels> default_level_;
  double default_retention_ = 0.0;
  int default_program_temperature_ = 25;
  std::unordered_map<unsigned, int> die_temperature_;
  std::unordered_map<uint64_t, BlockState> blocks_;
  std::unordered_map<uint64_t, PageState> marked_;
};

}  // namespace rrm_dv
