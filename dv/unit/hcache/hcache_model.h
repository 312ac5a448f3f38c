#pragma once

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <vector>

namespace hcache {

constexpr int kWays = 8;
constexpr int kLevels = 15;
constexpr int kPageTypes = 4;
constexpr int kGenEntries = 2048;
constexpr int kGenIndexBits = 11;
constexpr int kKeyBits = 23;
constexpr int kBlockKeyBits = 21;
constexpr int kConfMax = 15;

// Erase slots of the update pipeline, one per cycle: zone sets 0 to 3, then the
// generation bump.
constexpr int kEraseSlots = 5;
constexpr int kEraseBumpSlot = kEraseSlots - 1;
inline int erase_zone_slot(int zone) { return zone; }

struct Key {
  int die = 0;
  int block = 0;
  int zone = 0;
  uint32_t packed() const { return (uint32_t(die) << 16) | (uint32_t(block) << 2) | uint32_t(zone); }
  uint32_t block_key() const { return (uint32_t(die) << 14) | uint32_t(block); }
};

struct Update {
  Key key;
  int pt = 0;
  uint16_t levels = 0;
  std::array<uint8_t, kLevels> offsets{};  // 8-bit two's complement
  int blkgen = 0;
};

struct Way {
  bool valid = false;
  uint32_t key = 0;
  std::array<uint8_t, kLevels> offsets{};
  uint8_t pt_valid = 0;
  uint8_t conf = 0;
  uint64_t last_use = 0;
  // Parity state of each copy: a flipped bit makes that copy's field fail.
  bool tag_bad_a = false;
  bool tag_bad_b = false;
  bool data_bad_a = false;
  bool data_bad_b = false;
};

struct Set {
  std::array<Way, kWays> way{};
};

struct LookupResult {
  bool hit = false;
  std::array<uint8_t, kLevels> offsets{};
  int conf = 0;
  int blkgen = 0;
  bool parity_error = false;
  uint8_t failed_mask = 0;
  bool operator==(const LookupResult& other) const {
    return hit == other.hit && offsets == other.offsets && conf == other.conf &&
           blkgen == other.blkgen && parity_error == other.parity_error;
  }
};

// Index hashes, as documented: key bit i is XORed into index bit (i mod width).
inline uint32_t fold(uint32_t value, int value_bits, int index_bits) {
  uint32_t index = 0;
  for (int i = 0; i < value_bits; ++i) {
    if ((value >> i) & 1u) index ^= 1u << (i % index_bits);
  }
  return index;
}

// Lookup of copy A on one set image, written from the lookup rules.
inline LookupResult lookup_in(const Set& set, uint8_t gen, const Key& key, int pt) {
  LookupResult r;
  r.blkgen = gen;
  int match = -1;
  for (int w = 0; w < kWays; ++w) {
    const Way& way = set.way[w];
    if (way.tag_bad_a) {
      r.failed_mask |= uint8_t(1u << w);
      continue;
    }
    if (way.valid && way.key == key.packed() && match < 0) match = w;
  }
  bool data_ok = true;
  if (match >= 0 && set.way[match].data_bad_a) {
    data_ok = false;
    r.failed_mask |= uint8_t(1u << match);
  }
  r.parity_error = r.failed_mask != 0;
  if (match >= 0 && data_ok && ((set.way[match].pt_valid >> pt) & 1u)) {
    r.hit = true;
    r.offsets = set.way[match].offsets;
    r.conf = set.way[match].conf;
  }
  return r;
}

// WORDLINE INTERPOLATION
// A lookup with a neighbour reads the neighbour's set as well, and moves each
// level of a hit toward the neighbour's entry by round((n - z) * t / 16), or
// away from it by the same amount when it extrapolates.
struct Neighbour {
  bool valid = false;
  int zone = 0;
  int weight = 0;    // sixteenths, 0 to 15
  int min_conf = 0;
  bool extrap = false;
};

// Level map fields of one table bank that the first read's clamp uses.
struct LevelRange {
  int pt = 0;
  int low = -64;
  int high = 63;
};
using LevelMap = std::array<LevelRange, kLevels>;

struct FullResult {
  LookupResult zone;
  LookupResult nbr;  // only meaningful with a neighbour
  bool qualified = false;
  std::array<uint8_t, kLevels> first{};
  bool clamped = false;  // a level of the page type left its legal range
  std::array<int, kLevels> sum{};  // each level before the clamp
};

// Cache entries are 8-bit and first reads 7-bit, both two's complement.
inline int entry_value(uint8_t field) { return int(int8_t(field)); }
inline int offset_value(uint8_t field) { return (field & 0x40) ? int(field) - 128 : int(field); }

// A 7-bit first read that holds exactly an entry's 8-bit levels.
inline bool same_levels(const std::array<uint8_t, kLevels>& first,
                        const std::array<uint8_t, kLevels>& entry) {
  for (int l = 0; l < kLevels; ++l) {
    if (offset_value(first[l]) != entry_value(entry[l])) return false;
  }
  return true;
}

// TEMPERATURE TERM
// c = sat(round(k * delta / 64)) with halves away from zero, limited to -64 to
// +63. The quotient is exact in a double, so std::round gives the rounding.
constexpr int kTermMin = -64;
constexpr int kTermMax = 63;
using Terms = std::array<int, kLevels>;
using Coefs = std::array<int, kLevels>;

inline int temp_term(int coef, int delta) {
  int c = int(std::round(double(coef) * double(delta) / 64.0));
  return std::min(kTermMax, std::max(kTermMin, c));
}

inline Terms temp_terms(const Coefs& coefs, int delta) {
  Terms t{};
  for (int l = 0; l < kLevels; ++l) t[l] = temp_term(coefs[l], delta);
  return t;
}

// Halves are rounded away from zero, which std::round does.
inline int interp_correction(int zone_offset, int nbr_offset, int weight) {
  return int(std::round(double(nbr_offset - zone_offset) * double(weight) / 16.0));
}

// The first read is predicted at full width and then clamped, level by level
// for the page type's levels, to the legal range of the job's bank.
// The term is added to every level, of a hit or of a miss, before the clamp.
inline FullResult combine(const LookupResult& zone, const LookupResult& nbr, const Neighbour& n,
                          const LevelMap& map, int pt, const Terms& terms = Terms{}) {
  FullResult r;
  r.zone = zone;
  std::array<int, kLevels> predicted{};
  for (int l = 0; l < kLevels; ++l) predicted[l] = entry_value(zone.offsets[l]);
  if (n.valid) {
    r.nbr = nbr;
    r.qualified = zone.hit && nbr.hit && !nbr.parity_error && zone.conf >= n.min_conf &&
                  nbr.conf >= n.min_conf;
  }
  if (r.qualified) {
    for (int l = 0; l < kLevels; ++l) {
      int z = entry_value(zone.offsets[l]);
      int correction = interp_correction(z, entry_value(nbr.offsets[l]), n.weight);
      predicted[l] = n.extrap ? z - correction : z + correction;
    }
  }
  for (int l = 0; l < kLevels; ++l) {
    int v = predicted[l] + terms[l];
    r.sum[l] = v;
    if (map[l].pt == pt) {
      if (v < map[l].low) {
        v = map[l].low;
        r.clamped = true;
      } else if (v > map[l].high) {
        v = map[l].high;
        r.clamped = true;
      }
    }
    r.first[l] = uint8_t(v & 0x7f);
  }
  return r;
}

class CacheModel {
 public:
  explicit CacheModel(int sets) : sets_(sets), set_bits_(0) {
    while ((1 << set_bits_) < sets) ++set_bits_;
    reset();
  }

  void reset() {
    set_.assign(sets_, Set{});
    gen_.assign(kGenEntries, 0);
    use_clock_ = 0;
  }

  int sets() const { return sets_; }
  uint32_t set_index(const Key& key) const { return fold(key.packed(), kKeyBits, set_bits_); }
  uint32_t gen_index(const Key& key) const {
    return fold(key.block_key(), kBlockKeyBits, kGenIndexBits);
  }

  Set& set(uint32_t index) { return set_[index]; }
  const Set& set(uint32_t index) const { return set_[index]; }
  uint8_t gen(uint32_t index) const { return gen_[index]; }
  void set_gen(uint32_t index, uint8_t value) { gen_[index] = value; }
  uint8_t gen_of(const Key& key) const { return gen_[gen_index(key)]; }

  LookupResult lookup(const Key& key, int pt) const {
    return lookup_in(set_[set_index(key)], gen_of(key), key, pt);
  }

  int way_of(const Key& key) const {
    const Set& s = set_[set_index(key)];
    for (int w = 0; w < kWays; ++w) {
      if (s.way[w].valid && s.way[w].key == key.packed()) return w;
    }
    return -1;
  }

  // Each set operation of the pipeline returns whether it met a failed way.
  struct SetOpResult {
    bool dropped = false;
    bool parity_error = false;
  };

  SetOpResult update(const Update& u) {
    SetOpResult res;
    Set& s = set_[set_index(u.key)];
    uint8_t failed = failed_ways(s);
    res.parity_error = failed != 0;
    uint8_t g = gen_of(u.key);
    res.dropped = (g != uint8_t(u.blkgen));
    bool tag_write = failed != 0;
    clear(s, failed);
    if (!res.dropped) {
      int target = -1;
      for (int w = 0; w < kWays; ++w) {
        if (s.way[w].valid && s.way[w].key == u.key.packed()) {
          target = w;
          break;
        }
      }
      bool fresh = target < 0;
      if (fresh) target = victim(s);
      Way& way = s.way[target];
      bool same = !fresh && ((way.pt_valid >> u.pt) & 1u);
      for (int l = 0; l < kLevels; ++l) {
        if ((u.levels >> l) & 1u) {
          if (!fresh && way.offsets[l] != u.offsets[l]) same = false;
        }
      }
      if (fresh) {
        way.offsets.fill(0);
        way.pt_valid = 0;
        way.conf = 0;
      }
      for (int l = 0; l < kLevels; ++l) {
        if ((u.levels >> l) & 1u) way.offsets[l] = u.offsets[l];
      }
      way.pt_valid |= uint8_t(1u << u.pt);
      way.conf = same ? uint8_t(std::min(way.conf + 1, kConfMax)) : uint8_t(1);
      way.valid = true;
      way.key = u.key.packed();
      way.last_use = ++use_clock_;
      way.data_bad_a = false;
      way.data_bad_b = false;
      tag_write = true;
    }
    if (tag_write) tags_rewritten(s);
    return res;
  }

  void erase_generation(const Key& block) {
    uint32_t gi = gen_index(block);
    gen_[gi] = uint8_t(gen_[gi] + 1);
  }

  SetOpResult erase_zone(const Key& block, int zone) {
    SetOpResult res;
    Key k = block;
    k.zone = zone;
    Set& s = set_[set_index(k)];
    uint8_t failed = failed_ways(s);
    res.parity_error = failed != 0;
    uint8_t clear_mask = failed;
    for (int w = 0; w < kWays; ++w) {
      const Way& way = s.way[w];
      if (way.valid && !(failed >> w & 1u) && (way.key >> 2) == (k.packed() >> 2)) {
        clear_mask |= uint8_t(1u << w);
      }
    }
    clear(s, clear_mask);
    if (clear_mask) tags_rewritten(s);
    return res;
  }

  SetOpResult scrub(uint32_t set_idx, uint8_t mask) {
    SetOpResult res;
    Set& s = set_[set_idx];
    uint8_t failed = failed_ways(s);
    res.parity_error = failed != 0;
    uint8_t clear_mask = failed | mask;
    clear(s, clear_mask);
    if (clear_mask) tags_rewritten(s);
    return res;
  }

 private:
  static uint8_t failed_ways(const Set& s) {
    uint8_t mask = 0;
    for (int w = 0; w < kWays; ++w) {
      const Way& way = s.way[w];
      if (way.tag_bad_b || (way.valid && way.data_bad_b)) mask |= uint8_t(1u << w);
    }
    return mask;
  }

  static void clear(Set& s, uint8_t mask) {
    for (int w = 0; w < kWays; ++w) {
      if ((mask >> w) & 1u) {
        s.way[w].valid = false;
        s.way[w].key = 0;
        s.way[w].tag_bad_b = false;
      }
    }
  }

  // Copy B is written back whole to both copies, which repairs copy A tags.
  static void tags_rewritten(Set& s) {
    for (int w = 0; w < kWays; ++w) {
      s.way[w].tag_bad_a = false;
      s.way[w].tag_bad_b = false;
    }
  }

  // First invalid or failed way, otherwise the least recently updated one.
  static int victim(const Set& s) {
    for (int w = 0; w < kWays; ++w) {
      if (!s.way[w].valid) return w;
    }
    int oldest = 0;
    for (int w = 1; w < kWays; ++w) {
      if (s.way[w].last_use < s.way[oldest].last_use) oldest = w;
    }
    return oldest;
  }

  int sets_;
  int set_bits_;
  std::vector<Set> set_;
  std::vector<uint8_t> gen_;
  uint64_t use_clock_ = 0;
};

}  // namespace hcache
