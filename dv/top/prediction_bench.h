#pragma once

#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <tuple>

#include "../harness/soft_bench.h"
#include "svdpi.h"
#include "top_tests.h"

// Exported by the backdoor module bound into the RTL builds, weak for the netlist build
extern "C" void rrm_top_flip_cache_tag(int set_index, int bit_index) __attribute__((weak));
#pragma weak svGetScopeFromName
#pragma weak svSetScope

namespace rrm_dv {

namespace prediction {

constexpr uint32_t kEventIrq = 1u << 7;

// TEMPERATURE REGISTERS
constexpr uint32_t kDieTempWordReset = uint32_t(reg::kDieTempReset) * 0x01010101u;
constexpr unsigned kTempDies = 4 * reg::kDieTempWords;

using Temperatures = std::array<int, kTempDies>;
using Coefficients = std::array<int, kQlcLevels>;

inline Temperatures uniformTemperatures(int degrees) {
  Temperatures t;
  t.fill(degrees);
  return t;
}

inline int signedByte(uint32_t value) { return int(int8_t(uint8_t(value & 0xff))); }

// REGISTER VIEW OF A REQUEST
struct Geometry {
  std::array<int, 3> zone = {16, 32, 48};
  int wl_last = 63;
  bool enable = true;
  bool edge = true;
  unsigned min_conf = 2;
  bool temp_enable = false;
  int temp_ref = 25;
  Temperatures die_temp = uniformTemperatures(25);

  uint32_t interpCfg() const { return (enable ? 1u : 0u) | (edge ? reg::kInterpEdge : 0u) | ((min_conf & 15u) << 8); }
  uint32_t tempCfg() const { return (temp_enable ? 1u : 0u) | ((uint32_t(temp_ref) & 0xffu) << 8); }
  uint32_t dieTempWord(unsigned word) const {
    uint32_t data = 0;
    for (unsigned i = 0; i < 4; ++i) data |= (uint32_t(die_temp[4 * word + i]) & 0xffu) << (8 * i);
    return data;
  }
  // T_die - T_ref as a request of the die samples it, 0 with compensation off
  int delta(unsigned die) const { return temp_enable ? die_temp[die % kTempDies] - temp_ref : 0; }
};

// c_L: the product in 1/64 steps rounded to whole steps with halves away from zero, then
// limited to -64 to +63
inline int temperatureTerm(int coefficient, int delta) {
  const int product = coefficient * delta;
  const int rounded = product >= 0 ? (product + 32) / 64 : -((-product + 32) / 64);
  return std::max(-64, std::min(63, rounded));
}

inline Geometry resetGeometry() {
  Geometry g;
  g.zone = {192, 384, 576};
  g.wl_last = 1023;
  g.enable = false;
  g.edge = false;
  g.min_conf = 2;
  return g;
}

inline Geometry shaped(std::array<int, 3> zone, int wl_last) {
  Geometry g;
  g.zone = zone;
  g.wl_last = wl_last;
  return g;
}

inline void applyWrite(Geometry& g, uint16_t address, uint32_t data) {
  if (address == reg::kZone0) g.zone[0] = int(data & 0x3ff);
  if (address == reg::kZone1) g.zone[1] = int(data & 0x3ff);
  if (address == reg::kZone2) g.zone[2] = int(data & 0x3ff);
  if (address == reg::kWlLast) g.wl_last = int(data & 0x3ff);
  if (address == reg::kInterpCfg) {
    g.enable = data & 1u;
    g.edge = data & reg::kInterpEdge;
    g.min_conf = (data >> 8) & 15u;
  }
  if (address == reg::kTempCfg) {
    g.temp_enable = data & 1u;
    g.temp_ref = signedByte(data >> 8);
  }
  if (address >= reg::kDieTemp && address < reg::kDieTempEnd) {
    const unsigned word = (address - reg::kDieTemp) / 4;
    for (unsigned i = 0; i < 4; ++i) g.die_temp[4 * word + i] = signedByte(data >> (8 * i));
  }
}

inline unsigned zoneOf(const Geometry& g, int wordline) {
  if (wordline >= g.zone[2]) return 3;
  if (wordline >= g.zone[1]) return 2;
  if (wordline >= g.zone[0]) return 1;
  return 0;
}

inline int zoneFirst(const Geometry& g, unsigned z) { return z == 0 ? 0 : g.zone[z - 1]; }
inline int zoneLast(const Geometry& g, unsigned z) { return z < 3 ? g.zone[z] - 1 : g.wl_last; }
inline bool zoneEmpty(const Geometry& g, unsigned z) { return zoneLast(g, z) < zoneFirst(g, z); }

inline int floorHalf(int value) { return value >= 0 ? value / 2 : -((-value + 1) / 2); }
inline int centreOf(const Geometry& g, unsigned z) { return floorHalf(zoneFirst(g, z) + zoneLast(g, z)); }

struct Weight {
  unsigned zone = 0;
  int neighbour = -1;
  bool extrapolate = false;
  int t = 0;
};

// The zone on the read's own side first, then with the edge bit the zone on its other side
inline Weight weightOf(const Geometry& g, int w) {
  Weight result;
  result.zone = zoneOf(g, w);
  const unsigned z = result.zone;
  if (!g.enable || zoneEmpty(g, z)) return result;
  const int c = centreOf(g, z);
  if (w == c) return result;
  auto pairs = [&](int m) { return m >= 0 && m <= 3 && !zoneEmpty(g, unsigned(m)) && centreOf(g, unsigned(m)) != c; };
  const int own = w < c ? int(z) - 1 : int(z) + 1;
  const int other = w < c ? int(z) + 1 : int(z) - 1;
  if (pairs(own)) {
    result.neighbour = own;
  } else if (g.edge && pairs(other)) {
    result.neighbour = other;
    result.extrapolate = true;
  } else {
    return result;
  }
  const int span = std::abs(centreOf(g, unsigned(result.neighbour)) - c);
  result.t = std::min(15, 16 * std::abs(w - c) / span);
  return result;
}

// Sixteenths rounded to whole steps, halves away from zero
inline int roundSixteenths(int value) { return value >= 0 ? (value + 8) / 16 : -((-value + 8) / 16); }

// LEGAL RANGES
struct Range {
  int minimum = -64;
  int maximum = 63;
};
using Ranges = std::array<Range, kQlcLevels>;

inline Ranges wideRanges() { return Ranges(); }

inline Ranges uniformRanges(int minimum, int maximum) {
  Ranges r;
  for (Range& range : r) range = {minimum, maximum};
  return r;
}

// Below the minimum reads the minimum, otherwise above the maximum reads the maximum
inline int clampTo(const Range& range, int value) {
  if (value < range.minimum) return range.minimum;
  if (value > range.maximum) return range.maximum;
  return value;
}

// EXPECTED CACHE
struct Key {
  unsigned die = 0, block = 0, zone = 0;
  bool operator<(const Key& o) const { return std::tie(die, block, zone) < std::tie(o.die, o.block, o.zone); }
  bool operator==(const Key& o) const { return die == o.die && block == o.block && zone == o.zone; }
};

inline unsigned foldSet(const Key& k) {
  const unsigned key = ((k.die & 0x7fu) << 16) | ((k.block & 0x3fffu) << 2) | (k.zone & 3u);
  unsigned set = 0;
  for (unsigned bit = 0; bit < 23; ++bit) set ^= ((key >> bit) & 1u) << (bit % 10);
  return set;
}

struct Entry {
  std::array<bool, kPageTypes> valid{};
  LevelOffsets offsets{};
  unsigned conf = 0;
};

struct Address {
  unsigned die = 0, block = 0, wordline = 0, page_type = 0;
  bool operator<(const Address& o) const {
    return std::tie(die, block, wordline, page_type) < std::tie(o.die, o.block, o.wordline, o.page_type);
  }
};

using Wide = std::array<int, kQlcLevels>;

// What one request must see at its lookup, before the clamp of its bank
struct Expectation {
  unsigned zone = 0;
  bool hit = false;
  LevelOffsets zone_levels{};
  Wide predicted{};
  int neighbour = -1;
  int t = 0;
  bool extrapolate = false;
  bool qualified = false;
  bool corrected = false;
  int delta = 0;  // T_die - T_ref as sampled, 0 with compensation off
  std::string reason;
};

struct Job {
  Request request;
  std::string label;
  std::vector<std::pair<uint64_t, Expectation>> expected;
  unsigned bank = 0;
  // A commit met by the request: from the cycle after it the job binds to the other bank,
  // and in its own cycle to either
  uint64_t commit_cycle = ~0ULL;
  bool update_dropped = false;  // an erase of its block came after its lookup
};

struct Lesson {
  unsigned die = 0, block = 0, zone = 0, page_type = 0;
  LevelOffsets value{};
  unsigned confirms = 1;
};

inline LevelOffsets ramp(const std::vector<unsigned>& levels, int base, int step) {
  LevelOffsets v{};
  for (size_t i = 0; i < levels.size(); ++i) v[levels[i]] = int8_t(std::max(-64, std::min(63, base + step * int(i))));
  return v;
}

// A vector whose page levels take the listed values in turn, starting at `first`
inline LevelOffsets cycled(const std::vector<unsigned>& levels, const std::vector<int>& values, size_t first) {
  LevelOffsets v{};
  for (size_t i = 0; i < levels.size(); ++i) v[levels[i]] = int8_t(values[(first + i) % values.size()]);
  return v;
}

// Even levels take one value and odd levels the other
inline LevelOffsets alternating(const std::vector<unsigned>& levels, int even, int odd) {
  LevelOffsets v{};
  for (unsigned level : levels) v[level] = int8_t(level % 2 ? odd : even);
  return v;
}

inline LevelOffsets plus(const std::vector<unsigned>& levels, const LevelOffsets& a, const LevelOffsets& b) {
  LevelOffsets v{};
  for (unsigned level : levels) v[level] = int8_t(std::max(-64, std::min(63, int(a[level]) + int(b[level]))));
  return v;
}

// BENCH
// Every job reads one codeword. The hard input of an address listed in `exact` is clean only
// when the page's levels reach the die at exactly the listed values, and every other address
// decodes wherever it is read. The bench keeps the entries it taught, the legal ranges and
// retry tables of both banks, and the count of prediction clamps that COUNTER 26 must show.
class Bench {
 public:
  explicit Bench(TopEnv& e) : env(e) {
    env.read_hook = [this](const QlcAddress& a, const LevelOffsets& offsets, std::vector<uint64_t>& input,
                           unsigned& ones) { onDecode(a, offsets, input, ones); };
  }

  TopEnv& env;
  Geometry geometry;
  std::map<Key, Entry> cache;
  std::map<Address, LevelOffsets> exact;
  std::set<unsigned> managed_dies;
  unsigned tag_first = 0, tag_end = 256;
  std::map<std::string, unsigned> tally;
  std::map<std::string, std::set<int>> weights;  // reason -> weights seen with a qualified neighbour
  unsigned checked = 0;
  uint64_t prediction_clamps = 0;  // expected COUNTER 26
  uint64_t table_clamps = 0;       // completions with the clamp bit, expected COUNTER 11
  std::vector<Completion> clamp_completions;
  std::array<Ranges, 2> ranges{};
  Ranges teach_ranges = wideRanges();
  // Coefficient tables go with every bank loaded once a test sets this
  bool load_coefficient_table = false;
  Coefficients load_coefficients{};
  std::array<Coefficients, 2> coefficients{};

  const std::vector<unsigned>& levels(unsigned pt) const { return env.channel.pageLevels(pt); }
  unsigned shadow() const { return env.model.active_bank ^ 1; }

  // BRING-UP
  bool bringUp(const Geometry& g, const Ranges& r = wideRanges()) {
    env.strict_soft_tables = true;
    env.resetDut(8);
    env.writeScalars(env.options.config);
    bool ok = commit(r) && commit(r);
    ok &= env.waitReady();
    return ok && writeGeometry(g);
  }

  // The whole firmware into the shadow bank with these legal ranges and retry tables
  void queue(const Ranges& r, const std::map<unsigned, std::vector<LevelOffsets>>& steps = {}) {
    TableBank bank = env.defaultTables();
    for (unsigned l = 0; l < kQlcLevels; ++l) {
      bank.level_map[l].minimum = r[l].minimum;
      bank.level_map[l].maximum = r[l].maximum;
    }
    std::array<std::vector<LevelOffsets>, kPageTypes> held;
    for (unsigned pt = 0; pt < kPageTypes; ++pt) bank.length[pt] = 0;
    for (const auto& entry : steps) {
      for (size_t s = 0; s < entry.second.size(); ++s) bank.retry[entry.first][s] = entry.second[s];
      bank.length[entry.first] = unsigned(entry.second.size());
      held[entry.first] = entry.second;
    }
    templates_ = bank.templates;
    env.loadTables(bank);
    env.loadSoftFirmware();
    env.apbWrite(soft_reg::kValleyCfg, 0x023);
    if (load_coefficient_table) {
      for (unsigned l = 0; l < kQlcLevels; ++l) {
        env.apbWrite(uint16_t(reg::kTempCoef + 4 * l), uint32_t(load_coefficients[l]) & 0xffu,
                     refusal("coefficient write"));
      }
      coefficients[shadow()] = load_coefficients;
    }
    ranges[shadow()] = r;
    tables_[shadow()] = held;
  }

  bool commit(const Ranges& r, const std::map<unsigned, std::vector<LevelOffsets>>& steps = {}) {
    queue(r, steps);
    env.apbDrain(200000);
    const unsigned next = shadow();
    if (!env.commitBank()) {
      env.error("bank commit refused");
      return false;
    }
    return env.model.active_bank == next;
  }

  std::function<void(bool)> refusal(const std::string& what) {
    return [this, what](bool slverr) {
      if (slverr) env.error(what + " refused");
    };
  }

  bool writeGeometry(const Geometry& g) {
    env.apbWrite(reg::kZone0, uint32_t(g.zone[0]), refusal("ZONE0 write"));
    env.apbWrite(reg::kZone1, uint32_t(g.zone[1]), refusal("ZONE1 write"));
    env.apbWrite(reg::kZone2, uint32_t(g.zone[2]), refusal("ZONE2 write"));
    env.apbWrite(reg::kWlLast, uint32_t(g.wl_last), refusal("WL_LAST write"));
    env.apbWrite(reg::kInterpCfg, g.interpCfg(), refusal("INTERP_CFG write"));
    if (g.tempCfg() != geometry.tempCfg()) env.apbWrite(reg::kTempCfg, g.tempCfg(), refusal("TEMP_CFG write"));
    for (unsigned w = 0; w < kTempDies / 4; ++w) {
      if (g.dieTempWord(w) != geometry.dieTempWord(w)) {
        env.apbWrite(uint16_t(reg::kDieTemp + 4 * w), g.dieTempWord(w), refusal("DIE_TEMP write"));
      }
    }
    const bool done = env.apbDrain();
    env.run(8);
    geometry = g;
    return done;
  }

  bool writeInterp(bool enable, bool edge, unsigned min_conf) {
    Geometry g = geometry;
    g.enable = enable;
    g.edge = edge;
    g.min_conf = min_conf;
    env.apbWrite(reg::kInterpCfg, g.interpCfg(), refusal("INTERP_CFG write"));
    const bool done = env.apbDrain();
    env.run(8);
    geometry = g;
    return done;
  }

  bool writeTemperatures(bool enable, int reference, const Temperatures& temperatures) {
    Geometry g = geometry;
    g.temp_enable = enable;
    g.temp_ref = reference;
    g.die_temp = temperatures;
    env.apbWrite(reg::kTempCfg, g.tempCfg(), refusal("TEMP_CFG write"));
    for (unsigned w = 0; w < kTempDies / 4; ++w) {
      env.apbWrite(uint16_t(reg::kDieTemp + 4 * w), g.dieTempWord(w), refusal("DIE_TEMP write"));
    }
    const bool done = env.apbDrain();
    env.run(8);
    geometry = g;
    return done;
  }

  // EXPECTATION
  Expectation predict(const Request& r, const Geometry& g) const {
    Expectation e;
    const Weight w = weightOf(g, int(r.wordline));
    e.zone = w.zone;
    e.delta = g.delta(r.die);
    e.reason = "miss";
    auto zone = cache.find({r.die, r.block, e.zone});
    e.hit = zone != cache.end() && zone->second.valid[r.page_type];
    if (!e.hit) return e;
    e.zone_levels = zone->second.offsets;
    for (unsigned level = 0; level < kQlcLevels; ++level) e.predicted[level] = e.zone_levels[level];
    e.neighbour = w.neighbour;
    e.t = w.t;
    e.extrapolate = w.extrapolate;
    e.reason = "none";
    if (w.neighbour < 0) return e;
    auto other = cache.find({r.die, r.block, unsigned(w.neighbour)});
    if (other == cache.end()) {
      e.reason = "neighbour missing";
    } else if (!other->second.valid[r.page_type]) {
      e.reason = "neighbour page type";
    } else if (other->second.conf < g.min_conf) {
      e.reason = "neighbour confidence";
    } else if (zone->second.conf < g.min_conf) {
      e.reason = "zone confidence";
    } else {
      e.qualified = true;
      const bool below = w.neighbour < int(e.zone);
      e.reason = w.extrapolate ? (below ? "extrapolated from below" : "extrapolated from above")
                               : (below ? "lower" : "upper");
    }
    if (!e.qualified) return e;
    for (unsigned level : levels(r.page_type)) {
      const int shift = roundSixteenths((int(other->second.offsets[level]) - int(e.zone_levels[level])) * w.t);
      e.predicted[level] = int(e.zone_levels[level]) + (w.extrapolate ? -shift : shift);
      e.corrected |= shift != 0;
    }
    return e;
  }

  // The job's term of every level under its bound bank's coefficients
  Wide term(const Expectation& e, unsigned bank) const {
    Wide c{};
    for (unsigned level = 0; level < kQlcLevels; ++level) c[level] = temperatureTerm(coefficients[bank][level], e.delta);
    return c;
  }

  // The first read of a request: a miss reads the term, a hit adds it, and every level is clamped
  LevelOffsets firstOffsets(const Expectation& e, unsigned pt, unsigned bank, bool* clamped = nullptr) const {
    Wide value = term(e, bank);
    if (e.hit) {
      for (unsigned level = 0; level < kQlcLevels; ++level) value[level] += e.predicted[level];
    }
    return clampWide(value, pt, bank, clamped);
  }

  LevelOffsets defaultOffsets(const Expectation& e, unsigned pt, unsigned bank, bool* clamped = nullptr) const {
    return clampWide(term(e, bank), pt, bank, clamped);
  }

  // Offsets read less the term, as the cache update carries them
  LevelOffsets lessTerm(const LevelOffsets& read, const Expectation& e, unsigned pt, unsigned bank) const {
    const Wide c = term(e, bank);
    LevelOffsets out{};
    for (unsigned level : levels(pt)) out[level] = int8_t(int(read[level]) - c[level]);
    return out;
  }

  LevelOffsets clampWide(const Wide& value, unsigned pt, unsigned bank, bool* clamped = nullptr) const {
    LevelOffsets out{};
    bool any = false;
    for (unsigned level : levels(pt)) {
      const int c = clampTo(ranges[bank][level], value[level]);
      any |= c != value[level];
      out[level] = int8_t(c);
    }
    if (clamped) *clamped = any;
    return out;
  }

  LevelOffsets clampSmall(const LevelOffsets& value, unsigned pt, unsigned bank, bool* clamped = nullptr) const {
    Wide wide{};
    for (unsigned level = 0; level < kQlcLevels; ++level) wide[level] = value[level];
    return clampWide(wide, pt, bank, clamped);
  }

  // The offset a level reaches the die with, after the SET_OFFSETS template's encoding
  int onWire(unsigned level, int value) const {
    for (unsigned t = 0; t < 4; ++t) {
      for (const Slot& s : templates_[t]) {
        if (s.kind != kSlotLevel || (s.value & 15) != level) continue;
        if (s.sign_magnitude) {
          const int largest = (1 << (s.width - 1)) - 1;
          return value < 0 ? -std::min(-value, largest) : std::min(value, largest);
        }
        return signExtend(unsigned(value) & ((1u << s.width) - 1), s.width);
      }
    }
    return value;
  }

  LevelOffsets wire(unsigned pt, const LevelOffsets& value) const {
    LevelOffsets out{};
    for (unsigned level : levels(pt)) out[level] = int8_t(onWire(level, value[level]));
    return out;
  }

  // TRAFFIC
  unsigned freeTag() {
    for (unsigned i = 0; i < tag_end - tag_first; ++i) {
      const unsigned tag = tag_first + (next_tag_ + i) % (tag_end - tag_first);
      if (!jobs_.count(tag) && !env.model.live(tag) && !env.tagQueued(tag)) {
        next_tag_ = (tag - tag_first + 1) % (tag_end - tag_first);
        return tag;
      }
    }
    env.error("no free tag");
    return tag_first;
  }

  unsigned send(unsigned die, unsigned block, unsigned wordline, unsigned pt, const std::string& label,
                bool host = true) {
    return sendWith(die, block, wordline, pt, label, {{0, geometry}}, host);
  }

  // A request whose lookup may see any of the given register states, each from its cycle on
  unsigned sendWith(unsigned die, unsigned block, unsigned wordline, unsigned pt, const std::string& label,
                    const std::vector<std::pair<uint64_t, Geometry>>& states, bool host = true) {
    const unsigned tag = freeTag();
    Job j;
    j.request = readRequest(tag, die, block, wordline, pt, 0x1, host);
    j.label = label;
    j.bank = env.model.active_bank;
    for (const auto& s : states) j.expected.push_back({s.first, predict(j.request, s.second)});
    for (const auto& other : jobs_) {
      const Request& o = other.second.request;
      if (o.die == die && o.block == block && o.wordline == wordline && o.page_type == pt) {
        env.error(label + ": two live jobs read one address");
      }
    }
    jobs_[tag] = j;
    managed_dies.insert(die);
    env.send(j.request);
    return tag;
  }

  // The bank a job binds to when it is taken later than the bench can foresee
  void rebind(unsigned tag, unsigned bank) {
    Job* j = job(tag);
    if (j) j->bank = bank;
  }

  // A commit whose APB access cycle falls among the given requests
  void meetCommit(unsigned tag, uint64_t access_cycle) {
    Job* j = job(tag);
    if (j) j->commit_cycle = access_cycle;
  }

  Job* job(unsigned tag) {
    auto it = jobs_.find(tag);
    return it == jobs_.end() ? nullptr : &it->second;
  }

  const Expectation& planned(unsigned tag) {
    static const Expectation none;
    Job* j = job(tag);
    return j ? j->expected.front().second : none;
  }

  bool plan(unsigned tag, const std::string& reason, bool corrected = false) {
    const Expectation& e = planned(tag);
    if (e.reason == reason && (!corrected || e.corrected)) return true;
    env.error("test bug: tag " + std::to_string(tag) + " was built as " + reason + " but is " + e.reason);
    return false;
  }

  void retime(unsigned tag, size_t state, uint64_t cycle) {
    Job* j = job(tag);
    if (j && state < j->expected.size()) j->expected[state].first = cycle;
  }

  const Expectation& chosen(const Job& j) const {
    auto accepted = env.accept_cycle.find(j.request.tag);
    const uint64_t cycle = accepted == env.accept_cycle.end() ? 0 : accepted->second;
    size_t pick = 0;
    for (size_t i = 0; i < j.expected.size(); ++i) {
      if (j.expected[i].first <= cycle) pick = i;
    }
    return j.expected[pick].second;
  }

  std::vector<unsigned> banksOf(const Job& j) const {
    auto accepted = env.accept_cycle.find(j.request.tag);
    if (j.commit_cycle == ~0ULL || accepted == env.accept_cycle.end()) return {j.bank};
    if (accepted->second < j.commit_cycle) return {j.bank};
    if (accepted->second > j.commit_cycle) return {j.bank ^ 1};
    return {j.bank, j.bank ^ 1};
  }

  // Decodes of the job's address after its handshake, one per step
  std::vector<LevelOffsets> jobReads(const Job& j) const {
    const Request& r = j.request;
    std::vector<LevelOffsets> found;
    auto log = reads_.find({r.die, r.block, r.wordline, r.page_type});
    auto accepted = env.accept_cycle.find(r.tag);
    if (log == reads_.end() || accepted == env.accept_cycle.end()) return found;
    for (const auto& entry : log->second) {
      if (entry.first > accepted->second) found.push_back(entry.second);
    }
    return found;
  }

  std::string text(const LevelOffsets& v, unsigned pt) const {
    std::string s;
    for (unsigned level : levels(pt)) s += (s.empty() ? "" : " ") + std::to_string(int(v[level]));
    return s;
  }

  std::string text(const Wide& v, unsigned pt) const {
    std::string s;
    for (unsigned level : levels(pt)) s += (s.empty() ? "" : " ") + std::to_string(v[level]);
    return s;
  }

  void settle() {
    for (; seen_ < env.completions.size(); ++seen_) {
      const Completion& c = env.completions[seen_];
      auto it = jobs_.find(c.tag);
      if (it == jobs_.end()) continue;
      check(it->second, c);
      jobs_.erase(it);
    }
  }

  bool same(const LevelOffsets& a, const LevelOffsets& b, unsigned pt) const {
    for (unsigned level : levels(pt)) {
      if (a[level] != b[level]) return false;
    }
    return true;
  }

  void check(const Job& j, const Completion& c) {
    const Request& r = j.request;
    const unsigned pt = r.page_type;
    const Expectation& e = chosen(j);
    const std::string who = j.label + " (tag " + std::to_string(r.tag) + ", die " + std::to_string(r.die) +
                            " block " + std::to_string(r.block) + " wordline " + std::to_string(r.wordline) +
                            " page type " + std::to_string(pt) + ")";
    ++checked;
    if (c.hit != e.hit) env.error(who + ": hit " + std::to_string(c.hit) + ", expected " + std::to_string(e.hit));

    // first read, under the bound bank
    const std::vector<unsigned> banks = banksOf(j);
    unsigned bank = banks.front();
    const std::vector<LevelOffsets> reads = jobReads(j);
    if (reads.empty()) {
      env.error(who + ": no first read seen");
    } else {
      bool matched = false;
      for (unsigned candidate : banks) {
        if (!matched && same(reads[0], wire(pt, firstOffsets(e, pt, candidate)), pt)) {
          matched = true;
          bank = candidate;
        }
      }
      if (!matched) {
        std::string detail = e.hit ? " (zone " + std::to_string(e.zone) + " entry " + text(e.zone_levels, pt) +
                                         ", neighbour " + std::to_string(e.neighbour) + ", t " + std::to_string(e.t) +
                                         (e.extrapolate ? ", extrapolated" : "") +
                                         (e.qualified ? ", qualified" : ", not qualified") + ", predicted " +
                                         text(e.predicted, pt) + ", term " + text(term(e, bank), pt) + ", bank " +
                                         std::to_string(bank) + ")"
                                   : " (miss, term " + text(term(e, bank), pt) + ", bank " + std::to_string(bank) + ")";
        env.error(who + ": first read at " + text(reads[0], pt) + ", expected " +
                  text(wire(pt, firstOffsets(e, pt, bank)), pt) + detail);
      }
    }
    bool first_clamped = false;
    firstOffsets(e, pt, bank, &first_clamped);
    prediction_clamps += first_clamped ? 1 : 0;
    tally[first_clamped ? "first read clamped" : "first read in range"]++;

    // the read at the defaults after a failed hit, counted once its step has run
    const bool defaults_ran = e.hit && c.method != kMethodFirst && c.method != kMethodNone;
    if (defaults_ran) {
      bool clamped = false;
      const LevelOffsets defaults = defaultOffsets(e, pt, bank, &clamped);
      prediction_clamps += clamped ? 1 : 0;
      tally[clamped ? "defaults clamped" : "defaults in range"]++;
      if (c.status != kOk) {
      } else if (reads.size() < 2) {
        env.error(who + ": no read at the defaults seen");
      } else if (!same(reads[1], wire(pt, defaults), pt)) {
        env.error(who + ": read at the defaults at " + text(reads[1], pt) + ", expected " +
                  text(wire(pt, defaults), pt));
      }
    }

    // clamp bit from table values only
    bool table_clamp = false;
    if (c.method == kMethodTable) {
      const std::vector<LevelOffsets>& steps = tables_[bank][pt];
      for (unsigned s = 0; s < c.table_step && s < steps.size(); ++s) {
        bool clamped = false;
        clampSmall(steps[s], pt, bank, &clamped);
        table_clamp |= clamped;
      }
    }
    if (c.clamp != table_clamp) {
      env.error(who + ": completion clamp bit " + std::to_string(c.clamp) + ", expected " +
                std::to_string(table_clamp) + " (method " + std::to_string(c.method) + ")");
    }
    if (c.clamp) {
      ++table_clamps;
      clamp_completions.push_back(c);
    }
    ++tally[e.reason];
    if (e.qualified) weights[e.reason].insert(e.t);
    if (c.status == kOk && c.method == kMethodFirst && e.hit && (e.corrected || first_clamped)) ++tally["confirmed"];
    applyUpdate(j, e, c, bank);
  }

  void applyUpdate(const Job& j, const Expectation& e, const Completion& c, unsigned bank) {
    const Request& r = j.request;
    if (c.status != kOk || j.update_dropped) return;
    if (!e.hit && c.method == kMethodFirst) return;
    LevelOffsets values{};
    if (c.method == kMethodFirst) {
      values = e.zone_levels;
    } else if (c.method == kMethodDefault) {
      values = lessTerm(defaultOffsets(e, r.page_type, bank), e, r.page_type, bank);
    } else if (c.method == kMethodTable) {
      const std::vector<LevelOffsets>& steps = tables_[bank][r.page_type];
      if (c.table_step == 0 || c.table_step > steps.size()) {
        env.error(j.label + ": passed at table step " + std::to_string(c.table_step) + " of a table of " +
                  std::to_string(steps.size()));
        return;
      }
      values = lessTerm(clampSmall(steps[c.table_step - 1], r.page_type, bank), e, r.page_type, bank);
    } else {
      env.error(j.label + ": completed at method " + std::to_string(c.method));
      return;
    }
    update({r.die, r.block, e.zone}, r.page_type, values);
  }

  void update(const Key& k, unsigned pt, const LevelOffsets& values) {
    std::vector<Key>& order = ages_[foldSet(k)];
    order.erase(std::remove(order.begin(), order.end(), k), order.end());
    auto it = cache.find(k);
    if (it == cache.end()) {
      if (order.size() >= kCacheWays) {
        cache.erase(order.back());
        order.pop_back();
      }
      it = cache.emplace(k, Entry()).first;
    }
    order.insert(order.begin(), k);
    Entry& entry = it->second;
    bool unchanged = entry.valid[pt];
    for (unsigned level : levels(pt)) unchanged &= entry.offsets[level] == values[level];
    for (unsigned level : levels(pt)) entry.offsets[level] = values[level];
    entry.valid[pt] = true;
    entry.conf = unchanged ? std::min(15u, entry.conf + 1) : 1;
  }

  void forget(const Key& k) {
    cache.erase(k);
    std::vector<Key>& order = ages_[foldSet(k)];
    order.erase(std::remove(order.begin(), order.end(), k), order.end());
  }

  // An erase taken with no lookup of the block near it: the block's entries go, and every live
  // job of the block, whose lookup came before the erase, sends no update
  void erased(unsigned die, unsigned block) {
    settle();
    for (unsigned z = 0; z < 4; ++z) forget({die, block, z});
    for (auto& j : jobs_) {
      if (j.second.request.die == die && j.second.request.block == block) j.second.update_dropped = true;
    }
  }

  // Flips a stored bit of one way's tag in the lookup copy
  bool flipTag(unsigned set, unsigned way, unsigned bit) {
    const svScope scope =
        svGetScopeFromName && svSetScope ? svGetScopeFromName("TOP.rrm_top.u_rrm_top_backdoor") : nullptr;
    if (!scope || !rrm_top_flip_cache_tag) {
      env.error("this build has no cache backdoor");
      return false;
    }
    svSetScope(scope);
    rrm_top_flip_cache_tag(int(set), int(way * kTagWayBits + bit));
    return true;
  }

  static constexpr unsigned kTagWayBits = 23 + 2;  // key, valid and parity of one way

  bool drain(uint64_t cycles = 1000000) {
    const bool done = env.drain(cycles);
    settle();
    return done;
  }

  // DIE-INVALIDATE
  // DIE_CMD invalidate of a die. With a live job named, an op of its step was outstanding, so
  // the reference model repeats that step at the same offsets.
  bool invalidate(unsigned die, int tag = -1) {
    bool refused = true;
    env.apbWrite(reg::kDieCmd, die | (kDieInvalidate << 8), [this, die, tag, &refused](bool slverr) {
      refused = slverr;
      env.forgetLevels(die);
      if (tag >= 0 && env.model.live(unsigned(tag))) env.model.onTaint(unsigned(tag), true);
    });
    env.apbDrain();
    if (refused) env.error("DIE_CMD invalidate refused");
    return !refused;
  }

  // Ops of one type of a job on m_op from env.ops[from] on
  unsigned opsOf(unsigned tag, unsigned type, size_t from) const {
    unsigned n = 0;
    for (size_t i = from; i < env.ops.size(); ++i) n += env.ops[i].header.ctx == tag && env.ops[i].header.type == type;
    return n;
  }

  // Waits for the job's first op of `type` from env.ops[from] on, then invalidates its die while
  // every status is held, so that the op is still outstanding. Returns whether the op came.
  bool taintAt(unsigned tag, unsigned die, unsigned type, size_t from) {
    const bool seen = env.runUntil([&] { return opsOf(tag, type, from) > 0; }, 20000, "op to invalidate");
    if (!seen) return false;
    env.hold_status = true;
    invalidate(die, int(tag));
    env.run(100);
    env.hold_status = false;
    return true;
  }

  size_t pending() const { return jobs_.size(); }

  size_t decodes(const Address& a) const {
    auto log = reads_.find(a);
    return log == reads_.end() ? 0 : log->second.size();
  }

  std::vector<LevelOffsets> readsSince(const Address& a, uint64_t cycle) const {
    std::vector<LevelOffsets> found;
    auto log = reads_.find(a);
    if (log == reads_.end()) return found;
    for (const auto& entry : log->second) {
      if (entry.first > cycle) found.push_back(entry.second);
    }
    return found;
  }

  void reset(unsigned cycles) {
    env.resetDut(cycles);
    jobs_.clear();
    reads_.clear();
    cache.clear();
    ages_.clear();
    seen_ = env.completions.size();
    geometry = resetGeometry();
    prediction_clamps = 0;
    table_clamps = 0;
    clamp_completions.clear();
  }

  // COUNTERS AND EVENTS
  bool checkPredictionClamps(const std::string& label) {
    const uint32_t value = counter(env, kCntPredClamp);
    if (value == prediction_clamps) return true;
    env.error(label + ": COUNTER 26 reads " + std::to_string(value) + ", expected " + std::to_string(prediction_clamps));
    return false;
  }

  // The event queue holds exactly one clamp event for each completion with the clamp bit
  bool checkEvents(const std::string& label) {
    std::vector<Completion> left = clamp_completions;
    clamp_completions.clear();
    bool good = true;
    for (const HealthEvent& ev : popEvents(env)) {
      auto match = std::find_if(left.begin(), left.end(), [&](const Completion& c) { return c.tag == ev.ctx; });
      if (ev.code != kEvClamp || match == left.end()) {
        env.error(label + ": event of code " + std::to_string(ev.code) + " for context " + std::to_string(ev.ctx) +
                  " die " + std::to_string(ev.die));
        good = false;
        continue;
      }
      left.erase(match);
    }
    for (const Completion& c : left) {
      env.error(label + ": no clamp event for tag " + std::to_string(c.tag));
      good = false;
    }
    return good;
  }

  // TEACHING
  // Each lesson's job misses or fails its first read and passes at a table step holding the
  // lesson's offsets, with interpolation off. Every confirming read raises the confidence by one.
  bool teach(const std::vector<Lesson>& lessons) {
    std::vector<std::vector<Lesson>> batches;
    std::vector<std::map<unsigned, std::set<LevelOffsets>>> values;
    for (const Lesson& l : lessons) {
      size_t i = 0;
      for (; i < batches.size(); ++i) {
        std::set<LevelOffsets>& held = values[i][l.page_type];
        if (held.count(l.value) || held.size() < env.options.config.step_budget) break;
      }
      if (i == batches.size()) {
        batches.emplace_back();
        values.emplace_back();
      }
      batches[i].push_back(l);
      values[i][l.page_type].insert(l.value);
    }
    bool ok = true;
    for (const std::vector<Lesson>& batch : batches) ok &= teachBatch(batch);
    return ok;
  }

  bool teachBatch(const std::vector<Lesson>& lessons) {
    const Geometry keep = geometry;
    if (geometry.enable) writeInterp(false, geometry.edge, geometry.min_conf);
    std::map<unsigned, std::vector<LevelOffsets>> steps;
    for (const Lesson& l : lessons) {
      std::vector<LevelOffsets>& list = steps[l.page_type];
      if (std::find(list.begin(), list.end(), l.value) == list.end()) list.push_back(l.value);
    }
    for (const auto& s : steps) {
      if (s.second.size() > env.options.config.step_budget) env.error("test bug: more lesson values than table steps");
    }
    bool ok = commit(teach_ranges, steps);
    const unsigned bank = env.model.active_bank;
    for (const Lesson& l : lessons) {
      // a miss that passes at its first read sends no update
      Expectation miss;
      miss.delta = geometry.delta(l.die);
      if (same(clampSmall(l.value, l.page_type, bank), defaultOffsets(miss, l.page_type, bank), l.page_type)) {
        env.error("test bug: a lesson at the first read of a miss on die " + std::to_string(l.die));
      }
    }
    unsigned most = 0;
    for (const Lesson& l : lessons) most = std::max(most, l.confirms);
    for (unsigned round = 0; round <= most && ok; ++round) {
      std::vector<std::pair<unsigned, const Lesson*>> sent;
      for (const Lesson& l : lessons) {
        if (round > l.confirms) continue;
        const int c = centreOf(geometry, l.zone);
        exact[{l.die, l.block, unsigned(c), l.page_type}] = wire(l.page_type, clampSmall(l.value, l.page_type, bank));
        sent.push_back({send(l.die, l.block, unsigned(c), l.page_type, round ? "confirming read" : "lesson"), &l});
      }
      ok &= drain();
      for (const auto& s : sent) {
        const Completion* c = lastCompletion(env, s.first);
        if (!c || c->status != kOk) {
          env.error("lesson on die " + std::to_string(s.second->die) + " zone " + std::to_string(s.second->zone) +
                    " did not complete OK");
          ok = false;
        }
      }
    }
    for (const Lesson& l : lessons) exact.erase({l.die, l.block, unsigned(centreOf(geometry, l.zone)), l.page_type});
    if (keep.enable) writeInterp(true, keep.edge, keep.min_conf);
    return ok;
  }

 private:
  void onDecode(const QlcAddress& a, const LevelOffsets& offsets, std::vector<uint64_t>& input, unsigned&) {
    const Address address{a.die, a.block, a.wordline, a.page_type};
    if (!managed_dies.count(a.die)) return;
    reads_[address].push_back({env.cycle(), offsets});
    bool clean = true;
    auto target = exact.find(address);
    if (target != exact.end()) {
      for (unsigned level : levels(a.page_type)) clean &= offsets[level] == target->second[level];
    }
    std::fill(input.begin(), input.end(), 0);
    if (clean) return;
    const unsigned bits = env.code().codewordBits();
    std::mt19937_64 draw((uint64_t(a.die) << 40) ^ (uint64_t(a.block) << 20) ^ (uint64_t(a.wordline) << 4) ^ a.page_type);
    for (unsigned k = 0; k < bits / 8; ++k) {
      const unsigned bit = unsigned(draw() % bits);
      input[bit / 64] |= 1ULL << (bit % 64);
    }
  }

  std::map<unsigned, Job> jobs_;
  std::map<unsigned, std::vector<Key>> ages_;
  std::map<Address, std::vector<std::pair<uint64_t, LevelOffsets>>> reads_;
  size_t seen_ = 0;
  unsigned next_tag_ = 0;
  std::array<std::array<std::vector<LevelOffsets>, kPageTypes>, 2> tables_;
  std::array<std::vector<Slot>, 8> templates_;
};

inline EnvOptions edgeOptions(uint64_t seed) {
  EnvOptions o = softOptions(seed, 8);
  o.config.zone = {16, 32, 48};
  o.set_min = 2;
  o.set_max = 8;
  o.read_min = 6;
  o.read_max = 20;
  o.data_out_min = 4;
  o.data_out_max = 12;
  o.decode_min = 6;
  o.decode_max = 30;
  return o;
}

inline TestResult edgeFinish(Bench& b, bool scenario, const std::string& note) {
  b.drain(2000000);
  if (b.pending()) b.env.error(std::to_string(b.pending()) + " jobs never completed");
  std::string full = std::to_string(b.checked) + " first reads checked";
  for (const auto& t : b.tally) full += ", " + t.first + " " + std::to_string(t.second);
  if (!note.empty()) full += ", " + note;
  return softFinish(b.env, scenario, full);
}

inline unsigned pick(TopEnv& env, unsigned low, unsigned high) { return low + unsigned(env.rng() % (high - low + 1)); }

// Whether two register states give a request different first reads
inline bool differs(const Bench& b, const Expectation& one, const Expectation& other, unsigned pt, unsigned bank) {
  if (one.hit != other.hit || one.zone != other.zone) return true;
  return !b.same(b.wire(pt, b.firstOffsets(one, pt, bank)), b.wire(pt, b.firstOffsets(other, pt, bank)), pt);
}

// WRITES AMONG REQUESTS
// One round: requests from send_read, each of which may see any of the register states the
// writes lead to, are taken on consecutive cycles around the writes. A request taken from the
// fourth cycle after a write's access cycle on must see the new value and an earlier one the
// old value. Every cycle from two before to five after each write must take a request, and
// for a write marked seen the requests of its third and fourth cycles must tell the values
// apart, while one not marked must change no request's first read.
struct WriteRoundResult {
  bool ok = true;
  bool built = true;
  unsigned tight = 0;  // seen writes met on both sides
};

inline WriteRoundResult writeAmongRequests(
    Bench& b, const std::string& name, const std::vector<std::pair<uint16_t, uint32_t>>& writes,
    const std::vector<bool>& seen, unsigned pt,
    const std::function<std::vector<unsigned>(const std::vector<std::pair<uint64_t, Geometry>>&)>& send_reads) {
  TopEnv& env = b.env;
  WriteRoundResult result;
  std::vector<std::pair<uint64_t, Geometry>> states = {{0, b.geometry}};
  for (const auto& w : writes) {
    Geometry g = states.back().second;
    applyWrite(g, w.first, w.second);
    states.push_back({~0ULL, g});
  }
  const std::vector<unsigned> tags = send_reads(states);
  env.run(3);
  std::vector<uint64_t> access(writes.size(), 0);
  for (size_t i = 0; i < writes.size(); ++i) {
    env.apbWrite(writes[i].first, writes[i].second, [&env, &access, i](bool slverr) {
      access[i] = env.cycle();
      if (slverr) env.error("register write refused");
    });
  }
  result.ok &= env.runUntil([&] { return env.pendingRequests() == 0 && env.apbIdle(); }, 20000,
                            "requests and writes taken");
  b.geometry = states.back().second;
  std::map<unsigned, std::vector<Expectation>> views;
  for (unsigned tag : tags) {
    for (size_t i = 0; i < access.size(); ++i) b.retime(tag, i + 1, access[i] + 4);
    for (const auto& e : b.job(tag)->expected) views[tag].push_back(e.second);
  }
  for (size_t i = 0; i < access.size(); ++i) {
    std::set<int64_t> offsets;
    bool apart_before = false, apart_after = false, apart_any = false;
    for (unsigned tag : tags) {
      const int64_t offset = int64_t(env.accept_cycle[tag]) - int64_t(access[i]);
      offsets.insert(offset);
      const bool apart = differs(b, views[tag][i], views[tag][i + 1], pt, env.model.active_bank);
      apart_before |= offset == 3 && apart;
      apart_after |= offset == 4 && apart;
      apart_any |= apart;
    }
    for (int64_t k = -2; k <= 5; ++k) {
      if (!offsets.count(k)) {
        env.error(name + ": no read taken " + std::to_string(k) + " cycles after write " + std::to_string(i));
        result.built = false;
      }
    }
    const bool shown = i >= seen.size() || seen[i];
    if (shown && (!apart_before || !apart_after)) {
      env.error(name + ": the reads beside the switch of write " + std::to_string(i) + " do not tell the values apart");
      result.built = false;
    }
    if (!shown && apart_any) {
      env.error("test bug: " + name + ": write " + std::to_string(i) + " changes the first reads");
      result.built = false;
    }
    result.tight += shown && apart_before && apart_after ? 1 : 0;
  }
  result.ok &= b.drain();
  return result;
}

// A read offered from the first cycle after a reset must be taken in the first cycle that
// s_req is ready, after the cache sweep. Loaded tells whether the APB writes queued since the
// reset were all done by then.
inline bool takenAtFirstReady(TopEnv& env, unsigned tag, bool& loaded) {
  uint64_t first_ready = 0, firmware_done = 0;
  for (uint64_t i = 0; i < 20000 && !env.accept_cycle.count(tag); ++i) {
    if (!first_ready && env.sReqReady()) first_ready = env.cycle();
    if (!firmware_done && env.apbIdle()) firmware_done = env.cycle();
    env.tick();
  }
  loaded = firmware_done && firmware_done <= first_ready;
  if (!env.accept_cycle.count(tag)) {
    env.error("the read offered from the first cycle after reset was never taken");
    return false;
  }
  if (env.accept_cycle[tag] != first_ready) {
    env.error("the read offered from the first cycle was taken in cycle " + std::to_string(env.accept_cycle[tag]) +
              ", s_req was first ready in cycle " + std::to_string(first_ready));
  }
  return true;
}

inline bool waitFirstOps(TopEnv& env, const std::vector<unsigned>& tags, const char* what) {
  return env.runUntil(
      [&] {
        for (unsigned tag : tags) {
          if (!env.first_op_cycle.count(tag)) return false;
        }
        return true;
      },
      20000, what);
}

// HITS ON ELIGIBLE DIES
// Each hit meets a background read of its die at a spread of timings: on an idle die, sent a
// few cycles before or after the hit, and on a die whose DATA_OUT status is held and released
// from two cycles before to ten after the hit is taken, with a second background read waiting
// for the die. The hits cycle over four dies from first_die, at wordlines of every kind of
// first read (zone 0's lower half, past zone 3's centre, zone 2, and zone 0's centre).
struct EligibleRounds {
  bool ok = true;
  bool all_hits = true;
  unsigned wanted = 0;
  unsigned done = 0;
  std::map<std::string, unsigned> cases;
  std::map<uint64_t, unsigned> latency;  // idle-die variant only

  std::string latencyText() const {
    std::string text;
    for (const auto& bin : latency) text += " " + std::to_string(bin.first) + ":" + std::to_string(bin.second);
    return text;
  }
};

inline EligibleRounds eligibleDieRounds(Bench& b, unsigned rounds, unsigned first_die, unsigned block,
                                        unsigned background_block, unsigned pt) {
  TopEnv& env = b.env;
  EligibleRounds result;
  result.wanted = rounds;
  bool& ok = result.ok;
  unsigned background_wordline = 0;
  for (unsigned k = 0; k < rounds && ok && env.errors() < 10; ++k) {
    const unsigned d = first_die + k % 4;
    const unsigned variant = (k / 4) % 2;
    const int gap = variant == 0 ? int((k / 8) % 7) - 3 : int((k / 8) % 13) - 2;
    const unsigned choice = unsigned(env.rng() % 4);
    const unsigned w = choice == 0 ? pick(env, 0, 6) : choice == 1 ? pick(env, 56, 120) : choice == 2 ? pick(env, 24, 38) : 7;
    auto background = [&] {
      b.send(d, background_block, background_wordline++ % 64, pt, "background read", false);
    };
    unsigned hit = 0;
    if (variant == 0) {
      if (gap < 0) {
        background();
        env.run(unsigned(-gap));
      }
      hit = b.send(d, block, w, pt, "hit on an idle die");
      if (gap >= 0) {
        env.run(unsigned(gap));
        background();
      }
    } else {
      // the die's status is held from the background step's DATA_OUT on, so that the die
      // becomes free at a chosen cycle with a second background read waiting
      const size_t from = env.ops.size();
      background();
      ok &= env.runUntil(
          [&] {
            for (size_t i = from; i < env.ops.size(); ++i) {
              if (env.ops[i].header.die == d && env.ops[i].header.type == kOpDataOut) return true;
            }
            return false;
          },
          20000, "background DATA_OUT on the die");
      env.hold_die_status.insert(d);
      background();
      env.run(8);
      if (gap < 0) {
        env.hold_die_status.erase(d);
        env.run(unsigned(-gap));
        hit = b.send(d, block, w, pt, "hit on a die freed before it");
      } else {
        hit = b.send(d, block, w, pt, "hit on a die freed after it");
        ok &= env.runUntil([&] { return env.accept_cycle.count(hit) != 0 && env.pendingRequests() == 0; }, 20000,
                           "hit taken");
        env.run(unsigned(gap));
        env.hold_die_status.erase(d);
      }
    }
    const Expectation& e = b.planned(hit);
    if (!e.hit) result.all_hits = false;
    ++result.cases[e.reason];
    ok &= env.runUntil([&] { return env.first_op_cycle.count(hit) != 0 || !env.model.live(hit); }, 20000,
                       "first op of the hit");
    if (variant == 0 && env.first_op_cycle.count(hit) && env.accept_cycle.count(hit)) {
      ++result.latency[env.first_op_cycle[hit] - env.accept_cycle[hit]];
    }
    ok &= b.drain();
    ++result.done;
  }
  return result;
}

// REQUEST TO FIRST OP
// Hits from send_hit, each sent while its die (below dies) is idle, under background misses
// on dies 64 to 127, until `wanted` are measured. More than 10 cycles on any hit is an error.
struct HitLatency {
  bool ok = true;
  std::vector<uint64_t> latency;
  uint64_t worst = 0;
  double mean = 0;
};

inline HitLatency hitLatency(Bench& b, unsigned dies, unsigned wanted, const std::string& what,
                             const std::function<unsigned(unsigned die)>& send_hit) {
  TopEnv& env = b.env;
  HitLatency run;
  std::set<unsigned> open;
  uint64_t last_send = 0;
  unsigned next = 0;
  const uint64_t limit = env.cycle() + 2000000;
  while (run.latency.size() < wanted && env.errors() < 10 && run.ok) {
    if (env.cycle() > limit) {
      env.error("watchdog: " + std::to_string(run.latency.size()) + " " + what + " hits measured");
      break;
    }
    if (env.pendingRequests() == 0 && env.liveJobs() < 100 && env.rng() % 3 == 0) {
      const unsigned tag = 64 + unsigned(env.rng() % 192);
      if (!env.model.live(tag) && !env.tagQueued(tag)) {
        env.send(readRequest(tag, 64 + unsigned(env.rng() % 64), 611, unsigned(env.rng() % 64),
                             unsigned(env.rng() % 4), 0x1));
      }
    }
    if (env.pendingRequests() == 0 && env.cycle() > last_send + 20) {
      const unsigned die = next++ % dies;
      if (env.dieIdle(die) && b.pending() < 48) {
        open.insert(send_hit(die));
        last_send = env.cycle();
      }
    }
    env.tick();
    for (auto it = open.begin(); it != open.end();) {
      auto first_op = env.first_op_cycle.find(*it);
      auto accept = env.accept_cycle.find(*it);
      if (first_op != env.first_op_cycle.end() && accept != env.accept_cycle.end() && env.model.live(*it)) {
        run.latency.push_back(first_op->second - accept->second);
        it = open.erase(it);
      } else {
        ++it;
      }
    }
    b.settle();
  }
  run.ok &= b.drain(2000000);
  run.worst = run.latency.empty() ? 0 : *std::max_element(run.latency.begin(), run.latency.end());
  if (run.worst > 10) {
    std::map<uint64_t, unsigned> histogram;
    for (uint64_t l : run.latency) ++histogram[l];
    std::string text;
    for (const auto& bin : histogram) text += " " + std::to_string(bin.first) + ":" + std::to_string(bin.second);
    env.error("request to first op took " + std::to_string(run.worst) + " cycles on an " + what + " hit (cycles:reads" +
              text + ")");
  }
  for (uint64_t l : run.latency) run.mean += double(l);
  if (!run.latency.empty()) run.mean /= double(run.latency.size());
  return run;
}

}  // namespace prediction

}  // namespace rrm_dv
