#include "soft_model.h"

#include <algorithm>
#include <cmath>

#include "rrm_fields.h"

namespace rrm_dv {

// FIRMWARE STATE
void SoftFirmware::reset() {
  // Table contents are undefined after reset, so every entry accepts any value until written
  for (auto& bank : llr_low) for (auto& pt : bank) pt.fill(-8);
  for (auto& bank : llr_high) for (auto& pt : bank) pt.fill(7);
  for (auto& bank : llr_set) for (auto& pt : bank) pt.fill(0xffff);
  for (auto& bank : refine_open) bank.fill(0);
  for (auto& bank : refine_serial) bank.fill(0);
  soft_cfg = soft_reg::kSoftCfgReset;
  valley_cfg = soft_reg::kValleyCfgReset;
  scratch = 0;
}

bool SoftFirmware::write(uint16_t address, uint32_t data, unsigned shadow) {
  switch (address) {
    case soft_reg::kSoftCfg: soft_cfg = data & 0xffff0107u; return true;
    case soft_reg::kValleyCfg: valley_cfg = data & 0x0f0f71f7; return true;
    case soft_reg::kScratchLo: scratch = (scratch & ~0xffffffffULL) | (data & ~0x1fu); return true;
    case soft_reg::kScratchHi: scratch = (scratch & 0xffffffffULL) | (uint64_t(data & 0xffff) << 32); return true;
    default: break;
  }
  if (address >= soft_reg::kLlr && address < soft_reg::kLlr + 4 * kPageTypes * kLlrBins) {
    const unsigned index = (address - soft_reg::kLlr) / 4;
    const int value = signExtend(data & 0xf, 4);
    setEntry(shadow, index / kLlrBins, index % kLlrBins, llrSpan(value, value));
    return true;
  }
  if (address >= soft_reg::kSenseDelta && address < soft_reg::kSenseDelta + 4 * kSenseDeltas) {
    delta[shadow][(address - soft_reg::kSenseDelta) / 4] = signExtend(data & 0x7f, 7);
    return true;
  }
  if (address >= soft_reg::kDieGroup && address < soft_reg::kDieGroup + 4 * 128) {
    die_group[shadow][(address - soft_reg::kDieGroup) / 4] = data & 0x10f;
    return true;
  }
  if (address >= soft_reg::kGroupMember && address < soft_reg::kGroupMember + 0x40 * kStripeGroups) {
    const unsigned offset = address - soft_reg::kGroupMember;
    member[shadow][offset / 0x40][(offset % 0x40) / 4] = data & 0x17f;
    return true;
  }
  if (address == soft_reg::kHealth) {
    health[shadow] = data & 0xfff;
    return true;
  }
  return false;
}

void SoftFirmware::setEntry(unsigned bank, unsigned page_type, unsigned bin, LlrSet set) {
  llr_set[bank][page_type][bin] = set;
  int low = 7, high = -8;
  for (int v = -8; v <= 7; ++v) {
    if (!((set >> (v + 8)) & 1)) continue;
    low = std::min(low, v);
    high = std::max(high, v);
  }
  llr_low[bank][page_type][bin] = low;
  llr_high[bank][page_type][bin] = high;
}

unsigned SoftFirmware::senses() const {
  const unsigned n = soft_cfg & 7;
  return n == 0 ? 1 : std::min(n, 5u);
}

std::vector<unsigned> SoftFirmware::stripeOthers(unsigned bank, unsigned die) const {
  std::vector<unsigned> others;
  const uint32_t group = die_group[bank][die & 127];
  if (!((group >> 8) & 1)) return others;
  unsigned members = 0;
  for (uint32_t m : member[bank][group & 0xf]) {
    if (!((m >> 8) & 1)) continue;
    ++members;
    if ((m & 0x7f) != die) others.push_back(m & 0x7f);
  }
  if (members < 2) others.clear();
  return others;
}

// STRIPE DATA
void StripeData::setStripe(const std::vector<unsigned>& dies) {
  if (dies.size() < 2) return;
  std::vector<unsigned> others(dies.begin(), dies.end() - 1);
  parity_[dies.back()] = others;
}

std::vector<uint8_t> StripeData::harnessBytes(const QlcAddress& address) const {
  const unsigned bits = channel_.codewordBits();
  std::vector<uint8_t> bytes(bits / 8, 0);
  auto add = [&](const QlcAddress& a) {
    const std::vector<uint64_t> words = channel_.writtenBits(a);
    for (unsigned i = 0; i < bits / 8; ++i) bytes[i] ^= uint8_t(words[i / 8] >> (8 * (i % 8)));
  };
  auto it = parity_.find(address.die);
  if (it == parity_.end()) {
    add(address);
  } else {
    for (unsigned die : it->second) {
      QlcAddress other = address;
      other.die = die;
      add(other);
    }
  }
  return bytes;
}

std::vector<uint8_t> StripeData::codeword(const QlcAddress& address, unsigned dut_bytes) const {
  const std::vector<uint8_t> unit = harnessBytes(address);
  std::vector<uint8_t> out(dut_bytes);
  for (unsigned i = 0; i < dut_bytes; ++i) out[i] = unit[i % unit.size()];
  return out;
}

// FIRMWARE TABLES OF THE SOFT RUNS
std::vector<int> senseDeltas(unsigned senses) {
  switch (senses) {
    case 1: return {0};
    case 2: return {-6, 6};
    case 3: return {-6, 0, 6};
    case 4: return {-12, -6, 6, 12};
    default: return {kSenseDelta.begin(), kSenseDelta.end()};
  }
}

std::array<int, kLlrBins> llrTable(const QlcChannel& channel, const QlcAddress& reference,
                                   const LevelOffsets& offsets, unsigned senses) {
  std::array<int, kLlrBins> table{};
  const std::vector<double> exact = channel.exactBinLlr(reference, offsets, senseDeltas(senses));
  const std::vector<int> quantized = quantizeLlr(exact);
  for (size_t b = 0; b < quantized.size() && b < kLlrBins; ++b) table[b] = quantized[b];
  return table;
}

}  // namespace rrm_dv
