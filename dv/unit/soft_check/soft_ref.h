#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace soft_ref {

constexpr int kSlots = 8;
constexpr int kCodewords = 4;
constexpr int kBins = 8;
constexpr int kPageTypes = 4;
constexpr int kBanks = 2;
constexpr int kMaxSenses = 5;
constexpr int kCellsPerSenseBeat = 256;
constexpr int kLlrsPerBeat = 64;
constexpr int kAxiBeatBytes = 32;
constexpr uint64_t kPageBytes = 4096;
constexpr uint32_t kLlrTableBase = 0x5500;
constexpr uint64_t kNever = ~uint64_t(0);

// CHANNEL ENCODINGS
constexpr int kAsk = 0;
constexpr int kRelease = 1;
constexpr int kRefine = 2;
constexpr int kGrant = 0;
constexpr int kReadout = 1;
constexpr int kReleased = 2;

// FIXED-POINT LOGARITHM AND BLEND
int logTerm(int fraction);
int log2Fixed(uint64_t x);
int estimate(uint64_t cells, uint64_t ones);
int blend(int old_value, int estimate_value);
int signExtend4(uint32_t value);

struct BinCounts {
  std::array<uint64_t, kBins> cells{};
  std::array<uint64_t, kBins> ones{};
  void add(const std::vector<uint8_t>& bins, const std::vector<uint8_t>& decoded);
};

std::array<int, kBins> refineEntries(const std::array<int, kBins>& old_entries,
                                     const BinCounts& counts);

// READ-BACK BURSTS
struct Burst {
  uint64_t addr = 0;
  int beats = 0;
};

std::vector<Burst> codewordBursts(uint64_t addr, uint64_t bytes);

// LLR TABLES OF BOTH BANKS
class LlrTables {
 public:
  // Returns true when the write hits an LLR entry.
  bool write(int bank, uint32_t addr, uint32_t data);
  void forget();
  int value(int bank, int pt, int bin) const { return value_[bank][pt][bin]; }
  bool known(int bank, int pt, int bin) const { return known_[bank][pt][bin]; }
  void set(int bank, int pt, int bin, int value);
  void setUnknown(int bank, int pt, int bin) { known_[bank][pt][bin] = false; }
  std::array<int, kBins> row(int bank, int pt) const;
  bool rowKnown(int bank, int pt) const;

 private:
  int value_[kBanks][kPageTypes][kBins] = {};
  bool known_[kBanks][kPageTypes][kBins] = {};
};

// SLOTS
// A slot that is being freed has a window: it may be free from maybe_free on and is
// free for certain from surely_free on. A grant is checked against the window.
struct Slot {
  int gen = 0;
  int holder = -1;
  uint64_t maybe_free = 0;
  uint64_t surely_free = 0;
};

class SlotPool {
 public:
  void reset();
  // Checks that the granted slots, in codeword order, are the lowest-numbered free slots at
  // some decision cycle in [earliest, now], and returns the earliest such cycle.
  bool checkGrant(const std::vector<int>& slots, uint64_t earliest, uint64_t now,
                  uint64_t* decision, std::string* why) const;
  void hold(int slot, int job);
  void free(int slot, uint64_t maybe_free, uint64_t surely_free);
  void settle(int slot, uint64_t surely_free);
  const Slot& operator[](int slot) const { return slots_[slot]; }
  int possiblyFree(uint64_t now) const;

 private:
  std::array<Slot, kSlots> slots_{};
};

// BINS OF ONE SLOT
// The first packet taken after the grant writes the bins, whatever its sense index, and
// every later packet adds to them.
class SlotBins {
 public:
  void start(int cells);
  void packetBegin();
  void beat(int beat_index, const uint32_t* data);
  bool known() const { return known_; }
  const std::vector<uint8_t>& bins() const { return bins_; }

 private:
  std::vector<uint8_t> bins_;
  bool writing_ = false;
  bool known_ = false;
};

std::string hex(uint64_t value);

}  // namespace soft_ref
