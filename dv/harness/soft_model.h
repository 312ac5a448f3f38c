#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <map>
#include <vector>

#include "qlc_channel.h"

namespace rrm_dv {

constexpr unsigned kSoftSlots = 8;
constexpr unsigned kLlrBins = 8;
constexpr unsigned kSenseDeltas = 5;
constexpr unsigned kStripeGroups = 16;
constexpr unsigned kGroupMembers = 16;
constexpr unsigned kMemberBase = 256;
constexpr unsigned kMemberContexts = 16;

// REGISTERS AND TABLES OF THE SOFT PATH, XOR RECOVERY AND HEALTH MONITOR
namespace soft_reg {
constexpr uint16_t kSoftCfg = 0x050;
constexpr uint16_t kValleyCfg = 0x054;
constexpr uint16_t kScratchLo = 0x058;
constexpr uint16_t kScratchHi = 0x05c;
constexpr uint16_t kEventStatus = 0x070;
constexpr uint16_t kEventLo = 0x074;
constexpr uint16_t kEventHi = 0x078;
constexpr uint16_t kLlr = 0x5500;
constexpr uint16_t kSenseDelta = 0x5580;
constexpr uint16_t kDieGroup = 0x5600;
constexpr uint16_t kGroupMember = 0x5800;
constexpr uint16_t kHealth = 0x5c00;
constexpr uint32_t kSoftCfgReset = 0x00320105;
constexpr uint32_t kValleyCfgReset = 0x00000123;
}  // namespace soft_reg

enum SoftCounter : unsigned {
  kCntBadSense = 16,
  kCntRefineTimeout = 17,
  kCntAxiError = 18,
  kCntEventOverflow = 19,
  kCntRefresh = 20,
  kCntValley = 21,
  kCntSoft = 22,
  kCntXor = 23,
  kCntMemberHit = 24,
  kCntMemberMiss = 25,
  kAllCounters = 27,
};

enum SoftIrq : unsigned {
  kIrqEvent = 7,
  kIrqEventOverflow = 8,
  kIrqSenseError = 9,
  kIrqAxiError = 10,
  kIrqRefineTimeout = 11,
  kIrqSources = 12,
};

enum EventCode : unsigned {
  kEvRefresh = 1,
  kEvOpTimeout = 2,
  kEvOpError = 3,
  kEvCorruptStatus = 4,
  kEvParity = 5,
  kEvClamp = 6,
  kEvUntrusted = 7,
  kEvUncorrectable = 8,
  kEvSenseError = 9,
  kEvBusError = 10,
};

struct HealthEvent {
  unsigned code = 0;
  unsigned die = 0;
  unsigned block = 0;
  unsigned ctx = 511;
  unsigned status = 0;
  unsigned reads = 0;
  bool die_unknown = false;
  unsigned zone = 0;
  uint32_t spare = 0;  // bits 63:49, zero

  static HealthEvent decode(uint32_t low, uint32_t high) {
    const uint64_t v = uint64_t(low) | (uint64_t(high) << 32);
    HealthEvent e;
    e.code = unsigned(v & 0xf);
    e.die = unsigned((v >> 4) & 0x7f);
    e.block = unsigned((v >> 11) & 0x3fff);
    e.ctx = unsigned((v >> 25) & 0x1ff);
    e.status = unsigned((v >> 34) & 0xf);
    e.reads = unsigned((v >> 38) & 0xff);
    e.die_unknown = (v >> 46) & 1;
    e.zone = unsigned((v >> 47) & 3);
    e.spare = uint32_t(v >> 49);
    return e;
  }
};

// Values -8 to 7 of an LLR entry as a bit set, value v at bit v + 8
using LlrSet = uint16_t;
inline LlrSet llrSpan(int low, int high) {
  LlrSet set = 0;
  for (int v = std::max(low, -8); v <= std::min(high, 7); ++v) set = LlrSet(set | (1u << (v + 8)));
  return set;
}

// Firmware state of the new tables, as the harness wrote it. LLR entries carry a set of
// values rather than one, because a refinement may move an entry anywhere within the bound
// of the test plan, or be dropped, until a later readout shows where it went. The low and
// high arrays hold the span of each set.
struct SoftFirmware {
  std::array<std::array<std::array<int, kLlrBins>, kPageTypes>, 2> llr_low{};
  std::array<std::array<std::array<int, kLlrBins>, kPageTypes>, 2> llr_high{};
  std::array<std::array<std::array<LlrSet, kLlrBins>, kPageTypes>, 2> llr_set{};
  std::array<std::array<unsigned, kPageTypes>, 2> refine_open{};
  std::array<std::array<unsigned, kPageTypes>, 2> refine_serial{};  // refinements opened so far
  std::array<std::array<int, kSenseDeltas>, 2> delta{};
  std::array<std::array<uint32_t, 128>, 2> die_group{};
  std::array<std::array<std::array<uint32_t, kGroupMembers>, kStripeGroups>, 2> member{};
  std::array<uint32_t, 2> health{};
  uint32_t soft_cfg = soft_reg::kSoftCfgReset;
  uint32_t valley_cfg = soft_reg::kValleyCfgReset;
  uint64_t scratch = 0;

  void reset();
  // Applies a completed, accepted write. Returns false for an address this model does not own.
  bool write(uint16_t address, uint32_t data, unsigned shadow_bank);

  void setEntry(unsigned bank, unsigned page_type, unsigned bin, LlrSet set);

  unsigned senses() const;
  bool refine() const { return (soft_cfg >> 8) & 1; }
  unsigned refineTimeout() const { return soft_cfg >> 16; }
  // Other member dies of the stripe of `die`, empty when XOR cannot run
  std::vector<unsigned> stripeOthers(unsigned bank, unsigned die) const;
};

// The written data of every die, with one die of each stripe holding the XOR of the others
// so that the XOR of a stripe's codewords is zero. Data is kept at the harness codeword size
// and repeats to fill the block's codeword.
class StripeData {
 public:
  explicit StripeData(const QlcChannel& channel) : channel_(channel) {}

  void setStripe(const std::vector<unsigned>& dies);  // the last die holds the parity
  void clear() { parity_.clear(); }
  std::vector<uint8_t> codeword(const QlcAddress& address, unsigned dut_bytes) const;

 private:
  std::vector<uint8_t> harnessBytes(const QlcAddress& address) const;

  const QlcChannel& channel_;
  std::map<unsigned, std::vector<unsigned>> parity_;  // parity die -> the other members
};

// Firmware tables of the soft runs: the sense deltas of the test plan and the quantized
// exact LLRs of a reference address at the given offsets.
std::array<int, kLlrBins> llrTable(const QlcChannel& channel, const QlcAddress& reference,
                                   const LevelOffsets& offsets, unsigned senses);
std::vector<int> senseDeltas(unsigned senses);

}  // namespace rrm_dv
