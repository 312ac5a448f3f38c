#include "soft_ref.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

namespace soft_ref {

// FIXED-POINT LOGARITHM AND BLEND
int logTerm(int fraction) {
  return int(std::lround(256.0 * std::log2(1.0 + fraction / 64.0)));
}

int log2Fixed(uint64_t x) {
  if (x == 0) return 0;
  int lead = 63;
  while (((x >> lead) & 1) == 0) lead--;
  const uint64_t fraction = lead >= 6 ? (x >> (lead - 6)) & 63 : (x << (6 - lead)) & 63;
  return 256 * lead + logTerm(int(fraction));
}

static int64_t floorDiv(int64_t a, int64_t b) {
  int64_t q = a / b;
  if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
  return q;
}

int estimate(uint64_t cells, uint64_t ones) {
  const int64_t zeros_term = log2Fixed(cells - ones + 1);
  const int64_t ones_term = log2Fixed(ones + 1);
  const int64_t value = floorDiv(zeros_term - ones_term + 128, 256);
  return int(std::max<int64_t>(-8, std::min<int64_t>(7, value)));
}

int blend(int old_value, int estimate_value) {
  return int(floorDiv(old_value + estimate_value + 1, 2));
}

int signExtend4(uint32_t value) {
  value &= 15;
  return value >= 8 ? int(value) - 16 : int(value);
}

void BinCounts::add(const std::vector<uint8_t>& bins, const std::vector<uint8_t>& decoded) {
  for (size_t i = 0; i < bins.size(); i++) {
    cells[bins[i] & 7]++;
    if (decoded[i]) ones[bins[i] & 7]++;
  }
}

std::array<int, kBins> refineEntries(const std::array<int, kBins>& old_entries,
                                     const BinCounts& counts) {
  std::array<int, kBins> entries = old_entries;
  for (int bin = 0; bin < kBins; bin++) {
    if (counts.cells[bin] == 0) continue;
    entries[bin] = blend(old_entries[bin], estimate(counts.cells[bin], counts.ones[bin]));
  }
  return entries;
}

// READ-BACK BURSTS
std::vector<Burst> codewordBursts(uint64_t addr, uint64_t bytes) {
  std::vector<Burst> bursts;
  const uint64_t end = addr + bytes;
  while (addr < end) {
    const uint64_t boundary = (addr / kPageBytes + 1) * kPageBytes;
    const uint64_t stop = std::min(end, boundary);
    bursts.push_back(Burst{addr, int((stop - addr) / kAxiBeatBytes)});
    addr = stop;
  }
  return bursts;
}

// LLR TABLES OF BOTH BANKS
bool LlrTables::write(int bank, uint32_t addr, uint32_t data) {
  if (addr < kLlrTableBase || addr >= kLlrTableBase + 4 * kPageTypes * kBins) return false;
  if (addr & 3) return false;
  const int index = int((addr - kLlrTableBase) / 4);
  set(bank, index / kBins, index % kBins, signExtend4(data));
  return true;
}

void LlrTables::forget() {
  for (auto& bank : known_)
    for (auto& pt : bank)
      for (bool& entry : pt) entry = false;
}

void LlrTables::set(int bank, int pt, int bin, int value) {
  value_[bank][pt][bin] = value;
  known_[bank][pt][bin] = true;
}

std::array<int, kBins> LlrTables::row(int bank, int pt) const {
  std::array<int, kBins> entries{};
  for (int bin = 0; bin < kBins; bin++) entries[bin] = value_[bank][pt][bin];
  return entries;
}

bool LlrTables::rowKnown(int bank, int pt) const {
  for (int bin = 0; bin < kBins; bin++)
    if (!known_[bank][pt][bin]) return false;
  return true;
}

// SLOTS
void SlotPool::reset() { slots_ = {}; }

bool SlotPool::checkGrant(const std::vector<int>& slots, uint64_t earliest, uint64_t now,
                          uint64_t* decision, std::string* why) const {
  int highest = -1;
  uint64_t cycle = earliest;
  for (size_t i = 0; i < slots.size(); i++) {
    const int slot = slots[i];
    if (slot < 0 || slot >= kSlots) {
      *why = "slot number out of range";
      return false;
    }
    for (size_t j = 0; j < i; j++) {
      if (slots[j] == slot) {
        *why = "one slot granted twice";
        return false;
      }
      if (slots[j] > slot) {
        *why = "slots not in codeword order";
        return false;
      }
    }
    if (slots_[slot].holder >= 0 || slots_[slot].maybe_free == kNever) {
      *why = "slot " + std::to_string(slot) + " is held by another job";
      return false;
    }
    cycle = std::max(cycle, slots_[slot].maybe_free);
    highest = std::max(highest, slot);
  }
  if (cycle > now) {
    *why = "a granted slot cannot have been free yet";
    return false;
  }
  for (int slot = 0; slot < highest; slot++) {
    if (std::find(slots.begin(), slots.end(), slot) != slots.end()) continue;
    if (slots_[slot].holder < 0 && slots_[slot].surely_free <= cycle) {
      *why = "slot " + std::to_string(slot) + " was free and lower than a granted slot";
      return false;
    }
  }
  *decision = cycle;
  return true;
}

void SlotPool::hold(int slot, int job) {
  slots_[slot].holder = job;
  slots_[slot].maybe_free = kNever;
  slots_[slot].surely_free = kNever;
}

void SlotPool::free(int slot, uint64_t maybe_free, uint64_t surely_free) {
  slots_[slot].holder = -1;
  slots_[slot].gen = (slots_[slot].gen + 1) & 15;
  slots_[slot].maybe_free = maybe_free;
  slots_[slot].surely_free = surely_free;
}

void SlotPool::settle(int slot, uint64_t surely_free) {
  if (slots_[slot].holder < 0) slots_[slot].surely_free = surely_free;
}

int SlotPool::possiblyFree(uint64_t now) const {
  int count = 0;
  for (const Slot& slot : slots_)
    if (slot.holder < 0 && slot.maybe_free <= now) count++;
  return count;
}

// BINS OF ONE SLOT
void SlotBins::start(int cells) {
  bins_.assign(size_t(cells), 0);
  known_ = false;
}

void SlotBins::packetBegin() {
  writing_ = !known_;
  known_ = true;
}

void SlotBins::beat(int beat_index, const uint32_t* data) {
  const size_t first = size_t(beat_index) * kCellsPerSenseBeat;
  if (first >= bins_.size()) return;
  for (int bit = 0; bit < kCellsPerSenseBeat; bit++) {
    const uint8_t one = (data[bit / 32] >> (bit % 32)) & 1;
    uint8_t& bin = bins_[first + size_t(bit)];
    bin = writing_ ? one : uint8_t(bin + one);
  }
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

}  // namespace soft_ref
