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

namespace {

// REGISTER VIEW OF A REQUEST
struct Geometry {
  std::array<int, 3> zone = {16, 32, 48};
  int wl_last = 63;
  bool enable = true;
  unsigned min_conf = 2;

  uint32_t interpCfg() const { return (enable ? 1u : 0u) | ((min_conf & 15u) << 8); }
};

Geometry resetGeometry() {
  Geometry g;
  g.zone = {192, 384, 576};
  g.wl_last = 1023;
  g.enable = false;
  g.min_conf = 2;
  return g;
}

void applyWrite(Geometry& g, uint16_t address, uint32_t data) {
  if (address == reg::kZone0) g.zone[0] = int(data & 0x3ff);
  if (address == reg::kZone1) g.zone[1] = int(data & 0x3ff);
  if (address == reg::kZone2) g.zone[2] = int(data & 0x3ff);
  if (address == reg::kWlLast) g.wl_last = int(data & 0x3ff);
  if (address == reg::kInterpCfg) {
    g.enable = data & 1u;
    g.min_conf = (data >> 8) & 15u;
  }
}

unsigned zoneOf(const Geometry& g, int wordline) {
  if (wordline >= g.zone[2]) return 3;
  if (wordline >= g.zone[1]) return 2;
  if (wordline >= g.zone[0]) return 1;
  return 0;
}

int zoneFirst(const Geometry& g, unsigned z) { return z == 0 ? 0 : g.zone[z - 1]; }
int zoneLast(const Geometry& g, unsigned z) { return z < 3 ? g.zone[z] - 1 : g.wl_last; }
bool zoneEmpty(const Geometry& g, unsigned z) { return zoneLast(g, z) < zoneFirst(g, z); }

int floorHalf(int value) { return value >= 0 ? value / 2 : -((-value + 1) / 2); }
int centreOf(const Geometry& g, unsigned z) { return floorHalf(zoneFirst(g, z) + zoneLast(g, z)); }

struct Weight {
  unsigned zone = 0;
  int neighbour = -1;
  int t = 0;
};

Weight weightOf(const Geometry& g, int w) {
  Weight result;
  result.zone = zoneOf(g, w);
  const unsigned z = result.zone;
  if (!g.enable || zoneEmpty(g, z) || (z == 3 && w > g.wl_last)) return result;
  const int c = centreOf(g, z);
  if (w == c) return result;
  const int n = w < c ? int(z) - 1 : int(z) + 1;
  if (n < 0 || n > 3 || zoneEmpty(g, unsigned(n))) return result;
  const int span = std::abs(centreOf(g, unsigned(n)) - c);
  if (span == 0) return result;
  result.neighbour = n;
  result.t = std::min(15, 16 * std::abs(w - c) / span);
  return result;
}

// Sixteenths rounded to whole steps, halves away from zero
int roundSixteenths(int value) { return value >= 0 ? (value + 8) / 16 : -((-value + 8) / 16); }

// EXPECTED CACHE
// The entries that the test taught, kept by the update rules of the history cache.
struct Key {
  unsigned die = 0, block = 0, zone = 0;
  bool operator<(const Key& o) const { return std::tie(die, block, zone) < std::tie(o.die, o.block, o.zone); }
  bool operator==(const Key& o) const { return die == o.die && block == o.block && zone == o.zone; }
};

unsigned foldSet(const Key& k) {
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
  bool operator==(const Address& o) const {
    return die == o.die && block == o.block && wordline == o.wordline && page_type == o.page_type;
  }
};

// What one request must see at its lookup
struct Expectation {
  unsigned zone = 0;
  bool hit = false;
  LevelOffsets zone_levels{};
  LevelOffsets first{};
  int neighbour = -1;
  int t = 0;
  bool qualified = false;
  bool corrected = false;
  std::string reason;  // why the first read moved or stayed
};

struct Job {
  Request request;
  std::string label;
  // expectations by the first accept cycle from which each holds
  std::vector<std::pair<uint64_t, Expectation>> expected;
  unsigned bank = 0;
};

struct Lesson {
  unsigned die = 0, block = 0, zone = 0, page_type = 0;
  LevelOffsets value{};
  unsigned confirms = 1;
};

// A vector on the page type's levels: level i of the page gets base + step * i
LevelOffsets ramp(const std::vector<unsigned>& levels, int base, int step) {
  LevelOffsets v{};
  for (size_t i = 0; i < levels.size(); ++i) v[levels[i]] = int8_t(std::max(-64, std::min(63, base + step * int(i))));
  return v;
}

// BENCH
// Every job is one codeword. The hard input of an address listed in `exact` is clean only
// when the page's levels sit exactly at the listed offsets, and every other address decodes
// wherever it is read. Each decode input is logged, so the first read of a job is the first
// log entry of its address after its handshake.
class Bench {
 public:
  explicit Bench(TopEnv& e) : env(e) {
    bank_.resize(2);
    env.read_hook = [this](const QlcAddress& a, const LevelOffsets& offsets, std::vector<uint64_t>& input,
                           unsigned& ones) { onDecode(a, offsets, input, ones); };
    normal_decode_ = {env.options.decode_min, env.options.decode_max};
  }

  TopEnv& env;
  Geometry geometry;
  std::map<Key, Entry> cache;
  std::map<Address, LevelOffsets> exact;
  std::map<Address, unsigned> slow;  // decode latency in cycles for reads of these addresses
  std::set<unsigned> poisoned;       // sets with a flipped tag bit that no clean-up has reached
  std::set<unsigned> managed_dies;
  unsigned tag_first = 0, tag_end = 256;
  std::map<std::string, unsigned> tally;
  unsigned checked = 0;

  const std::vector<unsigned>& levels(unsigned pt) const { return env.channel.pageLevels(pt); }

  // BRING-UP
  // Both banks and the registers are loaded during the cache sweep.
  bool bringUp(const Geometry& g) {
    env.strict_soft_tables = true;
    env.resetDut(8);
    env.writeScalars(env.options.config);
    for (unsigned bank = 0; bank < 2; ++bank) {
      queueBank();
      env.apbWrite(reg::kBank, 1, refusal("bank commit"));
    }
    bank_.assign(2, {});
    const bool ready = env.apbDrain() && env.waitReady();
    return ready && writeGeometry(g);
  }

  // The whole firmware into the shadow bank, with the legal range of every level at -64 to 63
  // and no retry steps
  void queueBank() {
    TableBank bank = env.defaultTables();
    for (LevelMapEntry& e : bank.level_map) {
      e.minimum = -64;
      e.maximum = 63;
    }
    for (unsigned pt = 0; pt < kPageTypes; ++pt) bank.length[pt] = 0;
    templates_ = bank.templates;
    env.loadTables(bank);
    env.loadSoftFirmware();
    env.apbWrite(soft_reg::kValleyCfg, 0x023);
  }

  void loadBank() {
    queueBank();
    env.apbDrain(200000);
    bank_[shadow()] = {};
  }

  unsigned shadow() const { return env.model.active_bank ^ 1; }

  // Retry tables of the given page types in the shadow bank, then a commit
  bool setTables(const std::map<unsigned, std::vector<LevelOffsets>>& tables) {
    for (const auto& entry : tables) {
      const unsigned pt = entry.first;
      const std::vector<LevelOffsets>& steps = entry.second;
      for (unsigned s = 0; s < steps.size(); ++s) {
        for (unsigned w = 0; w < 4; ++w) {
          uint32_t data = 0;
          for (unsigned k = 0; k < 4 && 4 * w + k < kQlcLevels; ++k) {
            data |= uint32_t(uint8_t(steps[s][4 * w + k]) & 0x7f) << (8 * k);
          }
          env.apbWrite(uint16_t(reg::kRetry + pt * 0x400 + s * 0x10 + w * 4), data, refusal("table write"));
        }
      }
      env.apbWrite(uint16_t(reg::kRetryLength + pt * 4), unsigned(steps.size()), refusal("table length write"));
      bank_[shadow()][pt] = steps;
    }
    env.apbDrain();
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
    const bool done = env.apbDrain();
    env.run(8);
    geometry = g;
    return done;
  }

  bool writeInterp(bool enable, unsigned min_conf) {
    Geometry g = geometry;
    g.enable = enable;
    g.min_conf = min_conf;
    env.apbWrite(reg::kInterpCfg, g.interpCfg(), refusal("INTERP_CFG write"));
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
    e.reason = "miss";
    auto zone = cache.find({r.die, r.block, e.zone});
    e.hit = zone != cache.end() && zone->second.valid[r.page_type];
    if (!e.hit) return e;
    e.zone_levels = zone->second.offsets;
    e.first = zone->second.offsets;
    e.neighbour = w.neighbour;
    e.t = w.t;
    e.reason = "none";
    if (w.neighbour < 0) return e;
    if (poisoned.count(foldSet({r.die, r.block, unsigned(w.neighbour)}))) {
      e.reason = "neighbour parity";
      return e;
    }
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
      e.reason = w.neighbour < int(e.zone) ? "lower" : "upper";
    }
    if (!e.qualified) return e;
    for (unsigned level : levels(r.page_type)) {
      const int shift = roundSixteenths((int(other->second.offsets[level]) - int(e.zone_levels[level])) * w.t);
      e.first[level] = int8_t(int(e.zone_levels[level]) + shift);
      e.corrected |= shift != 0;
    }
    return e;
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

  unsigned send(unsigned die, unsigned block, unsigned wordline, unsigned pt, const std::string& label) {
    return sendWith(die, block, wordline, pt, label, {{0, geometry}});
  }

  // A request whose lookup may see any of the given register states, each from its cycle on
  unsigned sendWith(unsigned die, unsigned block, unsigned wordline, unsigned pt, const std::string& label,
                    const std::vector<std::pair<uint64_t, Geometry>>& states) {
    const unsigned tag = freeTag();
    Job j;
    j.request = readRequest(tag, die, block, wordline, pt, 0x1);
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

    // the lookup cleans up the zone's set, or the neighbour's when the zone's set has no error
    const Weight w = weightOf(states.front().second, int(wordline));
    const unsigned zone_set = foldSet({die, block, w.zone});
    if (poisoned.count(zone_set)) {
      poisoned.erase(zone_set);
    } else if (w.neighbour >= 0) {
      poisoned.erase(foldSet({die, block, unsigned(w.neighbour)}));
    }
    env.send(j.request);
    return tag;
  }

  Job* job(unsigned tag) {
    auto it = jobs_.find(tag);
    return it == jobs_.end() ? nullptr : &it->second;
  }

  // The expectation made at send time, which a test holds to the case it meant to build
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

  // Sets the first accept cycle of a request's later register state, once its write is known
  void retime(unsigned tag, size_t state, uint64_t cycle) {
    Job* j = job(tag);
    if (j && state < j->expected.size()) j->expected[state].first = cycle;
  }

  // The expectation in force when the job was taken
  const Expectation& chosen(const Job& j) const {
    auto accepted = env.accept_cycle.find(j.request.tag);
    const uint64_t cycle = accepted == env.accept_cycle.end() ? 0 : accepted->second;
    size_t pick = 0;
    for (size_t i = 0; i < j.expected.size(); ++i) {
      if (j.expected[i].first <= cycle) pick = i;
    }
    return j.expected[pick].second;
  }

  const LevelOffsets* firstRead(const Job& j) const {
    const Request& r = j.request;
    auto log = reads_.find({r.die, r.block, r.wordline, r.page_type});
    auto accepted = env.accept_cycle.find(r.tag);
    if (log == reads_.end() || accepted == env.accept_cycle.end()) return nullptr;
    for (const auto& entry : log->second) {
      if (entry.first > accepted->second) return &entry.second;
    }
    return nullptr;
  }

  std::string text(const LevelOffsets& v, unsigned pt) const {
    std::string s;
    for (unsigned level : levels(pt)) s += (s.empty() ? "" : " ") + std::to_string(int(v[level]));
    return s;
  }

  // Checks each completion in order against its expectation and applies its cache update
  void settle() {
    for (; seen_ < env.completions.size(); ++seen_) {
      const Completion& c = env.completions[seen_];
      auto it = jobs_.find(c.tag);
      if (it == jobs_.end()) continue;
      check(it->second, c);
      jobs_.erase(it);
    }
  }

  void check(const Job& j, const Completion& c) {
    const Request& r = j.request;
    const Expectation& e = chosen(j);
    const std::string who = j.label + " (tag " + std::to_string(r.tag) + ", die " + std::to_string(r.die) +
                            " wordline " + std::to_string(r.wordline) + " page type " + std::to_string(r.page_type) + ")";
    ++checked;
    if (c.hit != e.hit) env.error(who + ": hit " + std::to_string(c.hit) + ", expected " + std::to_string(e.hit));
    const LevelOffsets* seen = firstRead(j);
    if (!seen) {
      env.error(who + ": no first read seen");
    } else {
      LevelOffsets wire{};
      bool same = true;
      for (unsigned level : levels(r.page_type)) {
        wire[level] = int8_t(onWire(level, e.first[level]));
        same &= (*seen)[level] == wire[level];
      }
      if (!same) {
        env.error(who + ": first read at " + text(*seen, r.page_type) + ", expected " + text(wire, r.page_type) +
                  (e.hit ? " (zone " + std::to_string(e.zone) + " entry " + text(e.zone_levels, r.page_type) +
                               ", neighbour " + std::to_string(e.neighbour) + ", t " + std::to_string(e.t) +
                               (e.qualified ? ", qualified)" : ", not qualified)")
                         : " (miss)"));
      }
    }
    ++tally[e.reason];
    if (c.status == kOk && c.method == kMethodFirst && e.hit && e.corrected) ++tally["confirmed"];
    applyUpdate(j, e, c);
  }

  void applyUpdate(const Job& j, const Expectation& e, const Completion& c) {
    const Request& r = j.request;
    if (c.status != kOk) return;
    if (!e.hit && c.method == kMethodFirst) return;
    LevelOffsets values{};
    if (c.method == kMethodFirst) {
      values = e.zone_levels;
    } else if (c.method == kMethodDefault) {
      values = LevelOffsets{};
    } else if (c.method == kMethodTable) {
      const std::vector<LevelOffsets>& steps = bank_[j.bank][r.page_type];
      if (c.table_step == 0 || c.table_step > steps.size()) {
        env.error(j.label + ": passed at table step " + std::to_string(c.table_step) + " of a table of " +
                  std::to_string(steps.size()));
        return;
      }
      values = steps[c.table_step - 1];
    } else {
      return;
    }
    update({r.die, r.block, e.zone}, r.page_type, values);
  }

  // An absent key takes a free or failed way, else the way least recently updated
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
    bool same = entry.valid[pt];
    for (unsigned level : levels(pt)) same &= entry.offsets[level] == values[level];
    for (unsigned level : levels(pt)) entry.offsets[level] = values[level];
    entry.valid[pt] = true;
    entry.conf = same ? std::min(15u, entry.conf + 1) : 1;
  }

  // A way that an erase or a parity error takes out of its set
  void forget(const Key& k) {
    cache.erase(k);
    std::vector<Key>& order = ages_[foldSet(k)];
    order.erase(std::remove(order.begin(), order.end(), k), order.end());
  }

  void eraseBlock(unsigned die, unsigned block) {
    for (unsigned z = 0; z < 4; ++z) forget({die, block, z});
    env.sendErase(die, block);
  }

  bool drain(uint64_t cycles = 1000000) {
    const bool done = env.drain(cycles);
    settle();
    return done;
  }

  size_t pending() const { return jobs_.size(); }

  // Decodes started for an address, one per DATA_OUT of its codeword
  size_t decodes(const Address& a) const {
    auto log = reads_.find(a);
    return log == reads_.end() ? 0 : log->second.size();
  }

  // Offsets of every decode of an address from a cycle on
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
    bank_.assign(2, {});
  }

  // TEACHING
  // Each lesson's job misses or fails its first read and passes at a table step that holds
  // the lesson's offsets, with interpolation off so that the confirming reads hit the
  // entry as it stands. Every confirming read raises the entry's confidence by one.
  bool teach(const std::vector<Lesson>& lessons) {
    const Geometry keep = geometry;
    if (geometry.enable) writeInterp(false, geometry.min_conf);
    std::map<unsigned, std::vector<LevelOffsets>> tables;
    for (const Lesson& l : lessons) {
      std::vector<LevelOffsets>& steps = tables[l.page_type];
      if (std::find(steps.begin(), steps.end(), l.value) == steps.end()) steps.push_back(l.value);
    }
    for (const auto& t : tables) {
      if (t.second.size() > env.options.config.step_budget) env.error("test bug: more lesson values than table steps");
    }
    bool ok = setTables(tables);
    unsigned most = 0;
    for (const Lesson& l : lessons) most = std::max(most, l.confirms);
    for (unsigned round = 0; round <= most && ok; ++round) {
      std::vector<std::pair<unsigned, const Lesson*>> sent;
      for (const Lesson& l : lessons) {
        if (round > l.confirms) continue;
        const int c = centreOf(geometry, l.zone);
        const Address a{l.die, l.block, unsigned(c), l.page_type};
        LevelOffsets wire{};
        for (unsigned level : levels(l.page_type)) wire[level] = int8_t(onWire(level, l.value[level]));
        exact[a] = wire;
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
    if (keep.enable) writeInterp(true, keep.min_conf);
    return ok;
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

 private:
  void onDecode(const QlcAddress& a, const LevelOffsets& offsets, std::vector<uint64_t>& input, unsigned&) {
    const Address address{a.die, a.block, a.wordline, a.page_type};
    // The harness draws this codeword's decode latency right after the hook returns, so a
    // held decode is set up here.
    auto latency = slow.find(address);
    if (latency != slow.end()) {
      env.options.decode_min = env.options.decode_max = latency->second;
    } else {
      env.options.decode_min = normal_decode_.first;
      env.options.decode_max = normal_decode_.second;
    }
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
  std::map<unsigned, std::vector<Key>> ages_;  // set -> valid keys, youngest first
  std::map<Address, std::vector<std::pair<uint64_t, LevelOffsets>>> reads_;
  size_t seen_ = 0;
  unsigned next_tag_ = 0;
  std::vector<std::array<std::vector<LevelOffsets>, kPageTypes>> bank_;
  std::array<std::vector<Slot>, 8> templates_;
  std::pair<unsigned, unsigned> normal_decode_;
};

// Short sequencer and decoder times, so that a ladder step takes tens of cycles
EnvOptions interpOptions(uint64_t seed) {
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

TestResult interpFinish(Bench& b, bool scenario, const std::string& note) {
  b.drain(2000000);
  if (b.pending()) b.env.error(std::to_string(b.pending()) + " jobs never completed");
  std::string full = std::to_string(b.checked) + " first reads checked";
  for (const auto& t : b.tally) full += ", " + t.first + " " + std::to_string(t.second);
  if (!note.empty()) full += ", " + note;
  return softFinish(b.env, scenario, full);
}

LevelOffsets onWire(const Bench& b, unsigned pt, const LevelOffsets& value) {
  LevelOffsets wire{};
  for (unsigned level : b.levels(pt)) wire[level] = int8_t(b.onWire(level, value[level]));
  return wire;
}

unsigned pick(TopEnv& env, unsigned low, unsigned high) { return low + unsigned(env.rng() % (high - low + 1)); }

// FIRST READS AROUND A ZONE
// Zones of 16 wordlines with centres 7, 23, 39 and 55, so t is the distance from the centre.
// Each case sits on its own die: reads below, at and above a centre, the outer halves of
// zones 0 and 3, past WL_LAST, a neighbour that is missing, erased and not relearned, of
// another page type or below min_conf, a zone entry below min_conf, and entries 127 apart.
TestResult testInterpOffsets(uint64_t seed) {
  TopEnv env(interpOptions(seed));
  Bench b(env);
  if (!b.bringUp(Geometry())) return interpFinish(b, false, "bring-up");
  const unsigned pt = unsigned(seed % 4);
  const unsigned other_pt = (pt + 1 + unsigned(env.rng() % 3)) % 4;
  const std::vector<unsigned>& levels = b.levels(pt);
  const LevelOffsets v0 = ramp(levels, -30, 2), v1 = ramp(levels, 5, 3), v2 = ramp(levels, 40, -2);
  const LevelOffsets v3 = ramp(levels, -10, -3), low = ramp(levels, -64, 0), high = ramp(levels, 63, 0);
  const LevelOffsets relearned = ramp(levels, 20, 1), foreign = ramp(b.levels(other_pt), 30, -1);
  const unsigned first_die = 10 * unsigned(seed % 11);
  auto die = [&](unsigned i) { return first_die + i; };
  auto block = [&](unsigned i) { return 1000 + 37 * i + unsigned(seed % 50); };

  // entries
  std::vector<Lesson> lessons = {
      {die(0), block(0), 0, pt, v0, 1}, {die(0), block(0), 1, pt, v1, 1}, {die(0), block(0), 2, pt, v2, 1},
      {die(1), block(1), 2, pt, v2, 1}, {die(1), block(1), 3, pt, v3, 1}, {die(2), block(2), 1, pt, v1, 1},
      {die(3), block(3), 1, pt, v1, 1}, {die(3), block(3), 2, pt, v2, 1}, {die(4), block(4), 1, pt, v1, 1},
      {die(4), block(4), 2, other_pt, foreign, 1}, {die(5), block(5), 1, pt, v1, 1},
      {die(5), block(5), 2, pt, v2, 0}, {die(6), block(6), 1, pt, v1, 0}, {die(6), block(6), 2, pt, v2, 1},
      {die(7), block(7), 1, pt, low, 1}, {die(7), block(7), 2, pt, high, 1}, {die(8), block(8), 1, pt, high, 1},
      {die(8), block(8), 2, pt, low, 1}};
  bool ok = b.teach(lessons);
  b.eraseBlock(die(3), block(3));
  env.run(200);
  ok &= b.teach({{die(3), block(3), 1, pt, relearned, 1}});

  // one read of each case
  bool built = ok;
  const unsigned below = 23 - pick(env, 1, 7), above = 23 + pick(env, 1, 8);
  built &= b.plan(b.send(die(0), block(0), below, pt, "below the centre"), "lower", true);
  built &= b.plan(b.send(die(0), block(0), 23, pt, "at the centre"), "none");
  built &= b.plan(b.send(die(0), block(0), above, pt, "above the centre"), "upper", true);
  built &= b.plan(b.send(die(0), block(0), pick(env, 0, 6), pt, "lower half of zone 0"), "none");
  built &= b.plan(b.send(die(0), block(0), pick(env, 9, 15), pt, "upper half of zone 0"), "upper", true);
  built &= b.plan(b.send(die(0), block(0), pick(env, 32, 37), pt, "lower half of zone 2"), "lower", true);
  built &= b.plan(b.send(die(1), block(1), pick(env, 56, 63), pt, "upper half of zone 3"), "none");
  built &= b.plan(b.send(die(1), block(1), pick(env, 48, 53), pt, "lower half of zone 3"), "lower", true);
  built &= b.plan(b.send(die(1), block(1), pick(env, 64, 1023), pt, "past WL_LAST"), "none");
  built &= b.plan(b.send(die(1), block(1), pick(env, 41, 47), pt, "upper half of zone 2"), "upper", true);
  built &= b.plan(b.send(die(2), block(2), pick(env, 24, 31), pt, "no entry above"), "neighbour missing");
  built &= b.plan(b.send(die(2), block(2), pick(env, 16, 22), pt, "no entry below"), "neighbour missing");
  built &= b.plan(b.send(die(3), block(3), pick(env, 24, 31), pt, "neighbour erased"), "neighbour missing");
  built &= b.plan(b.send(die(3), block(3), 39, pt, "erased zone"), "miss");
  built &= b.plan(b.send(die(4), block(4), pick(env, 24, 31), pt, "neighbour of another page type"),
                  "neighbour page type");
  built &= b.plan(b.send(die(4), block(4), pick(env, 32, 38), other_pt, "zone below of another page type"),
                  "neighbour page type");
  built &= b.plan(b.send(die(4), block(4), 20, other_pt, "zone of another page type"), "miss");
  built &= b.plan(b.send(die(5), block(5), pick(env, 24, 31), pt, "neighbour below min_conf"),
                  "neighbour confidence");
  built &= b.plan(b.send(die(6), block(6), pick(env, 24, 31), pt, "zone below min_conf"), "zone confidence");
  built &= b.plan(b.send(die(7), block(7), 31, pt, "127 up, half rounded"), "upper", true);
  built &= b.plan(b.send(die(7), block(7), 30, pt, "127 up"), "upper", true);
  built &= b.plan(b.send(die(7), block(7), 32, pt, "127 down from zone 2"), "lower", true);
  built &= b.plan(b.send(die(8), block(8), 31, pt, "127 down, half rounded"), "upper", true);
  built &= b.plan(b.send(die(8), block(8), 26, pt, "127 down"), "upper", true);
  ok &= b.drain();

  // min_conf 1 lets the entries of one confirmation qualify, 0 every entry
  b.writeInterp(true, 1);
  b.send(die(5), block(5), pick(env, 24, 31), pt, "neighbour at min_conf 1");
  b.send(die(6), block(6), pick(env, 24, 31), pt, "zone at min_conf 1");
  ok &= b.drain();
  b.writeInterp(true, 0);
  built &= b.plan(b.send(die(2), block(2), pick(env, 24, 31), pt, "no entry at min_conf 0"), "neighbour missing");
  b.send(die(0), block(0), above, pt, "above the centre at min_conf 0");
  ok &= b.drain();

  // A die-invalidate while the first SET_OFFSETS or READ is outstanding repeats the step at
  // the same interpolated offsets. The die is invalidated first so that a SET_OFFSETS is sent.
  for (unsigned type : {unsigned(kOpSetOffsets), unsigned(kOpRead)}) {
    auto invalidate = [&](int tag) {
      bool refused = true;
      env.apbWrite(reg::kDieCmd, die(0) | (kDieInvalidate << 8), [&](bool slverr) {
        refused = slverr;
        env.forgetLevels(die(0));
        if (tag >= 0 && env.model.live(unsigned(tag))) env.model.onTaint(unsigned(tag), true);
      });
      env.apbDrain();
      if (refused) env.error("DIE_CMD invalidate refused");
    };
    invalidate(-1);
    const size_t from = env.ops.size();
    const unsigned tag = b.send(die(0), block(0), above, pt, type == kOpRead ? "READ repeated" : "SET_OFFSETS repeated");
    built &= b.plan(tag, "upper", true);
    const bool seen = env.runUntil(
        [&] {
          for (size_t i = from; i < env.ops.size(); ++i) {
            if (env.ops[i].header.ctx == tag && env.ops[i].header.type == type) return true;
          }
          return false;
        },
        20000, "first-step op to invalidate");
    env.hold_status = true;
    invalidate(int(tag));
    env.run(100);
    env.hold_status = false;
    const uint64_t accepted = env.accept_cycle[tag];
    const LevelOffsets expected = onWire(b, pt, b.planned(tag).first);
    ok &= seen && b.drain();
    const std::vector<LevelOffsets> reads = b.readsSince({die(0), block(0), above, pt}, accepted);
    unsigned repeated = 0;
    for (size_t i = from; i < env.ops.size(); ++i) repeated += env.ops[i].header.ctx == tag && env.ops[i].header.type == kOpRead;
    if (repeated < 2 && type == kOpRead) built = false;
    for (const LevelOffsets& read : reads) {
      for (unsigned level : levels) {
        if (read[level] != expected[level]) {
          env.error("a read of the repeated first step at level " + std::to_string(level) + " is at " +
                    std::to_string(int(read[level])) + ", expected " + std::to_string(int(expected[level])));
        }
      }
    }
  }

  // interpolation off
  b.writeInterp(false, 2);
  built &= b.plan(b.send(die(0), block(0), below, pt, "below the centre, disabled"), "none");
  built &= b.plan(b.send(die(7), block(7), 31, pt, "127 up, disabled"), "none");
  ok &= b.drain();
  return interpFinish(b, ok && built, "page type " + std::to_string(pt));
}

// ZONE SHAPES
// Entries learned in zones of 16 are read under other boundaries: a zone of one wordline
// beside a zone of 32 (t up to 15, with entries 127 apart), an empty zone 0, boundaries out
// of order (zone 1 empty), and WL_LAST below ZONE2 (zone 3 empty), once inside zone 2.
TestResult testInterpZones(uint64_t seed) {
  TopEnv env(interpOptions(seed));
  Bench b(env);
  if (!b.bringUp(Geometry())) return interpFinish(b, false, "bring-up");
  const unsigned pt = unsigned((seed + 2) % 4);
  const std::vector<unsigned>& levels = b.levels(pt);
  const LevelOffsets low = ramp(levels, -64, 0), high = ramp(levels, 63, 0);
  const unsigned die_up = 20 + unsigned(seed % 30), die_down = die_up + 1, die_b = die_up + 2;
  const unsigned block = 2000 + unsigned(seed % 100);
  bool ok = b.teach({{die_up, block, 1, pt, low, 1},
                     {die_up, block, 2, pt, high, 1},
                     {die_down, block, 1, pt, high, 1},
                     {die_down, block, 2, pt, low, 1},
                     {die_b, block, 0, pt, ramp(levels, -30, 2), 1},
                     {die_b, block, 1, pt, ramp(levels, 5, 3), 1},
                     {die_b, block, 2, pt, ramp(levels, 40, -2), 1},
                     {die_b, block, 3, pt, ramp(levels, -10, -3), 1}});
  bool built = ok;

  // zone 1 from 16 to 47 (centre 31), zone 2 of wordline 48 alone, zone 3 from 49 to 63
  Geometry wide;
  wide.zone = {16, 48, 49};
  ok &= b.writeGeometry(wide);
  for (unsigned w : {47u, 46u, 40u, 32u}) {
    const unsigned up = b.send(die_up, block, w, pt, "wide zone 127 up");
    built &= b.plan(up, "upper") && b.plan(b.send(die_down, block, w, pt, "wide zone 127 down"), "upper");
    if (w == 47 && b.planned(up).t != 15) {
      env.error("test bug: t is " + std::to_string(b.planned(up).t) + " at the zone's last wordline");
      built = false;
    }
  }
  built &= b.plan(b.send(die_b, block, 48, pt, "zone of one wordline"), "none");
  built &= b.plan(b.send(die_b, block, 50, pt, "zone 3 toward the zone of one wordline"), "lower", true);
  built &= b.plan(b.send(die_b, block, 20, pt, "wide zone toward zone 0"), "lower", true);
  ok &= b.drain();

  // zone 0 empty
  Geometry no_zone0;
  no_zone0.zone = {0, 32, 48};
  ok &= b.writeGeometry(no_zone0);
  built &= b.plan(b.send(die_b, block, pick(env, 0, 14), pt, "toward an empty zone 0"), "none");
  built &= b.plan(b.send(die_b, block, pick(env, 16, 31), pt, "zone 1 from wordline 0"), "upper", true);
  ok &= b.drain();

  // boundaries out of order: zone 0 is 0 to 39, zone 1 empty, zone 2 20 to 55, zone 3 56 to 63
  Geometry crossed;
  crossed.zone = {40, 20, 56};
  ok &= b.writeGeometry(crossed);
  built &= b.plan(b.send(die_b, block, pick(env, 20, 36), pt, "toward an empty zone 1"), "none");
  built &= b.plan(b.send(die_b, block, pick(env, 0, 18), pt, "zone 0 of out-of-order boundaries"), "none");
  built &= b.plan(b.send(die_b, block, pick(env, 41, 55), pt, "zone 2 of out-of-order boundaries"), "upper", true);
  ok &= b.drain();

  // zone 3 empty
  Geometry short_block;
  short_block.wl_last = 47;
  ok &= b.writeGeometry(short_block);
  built &= b.plan(b.send(die_b, block, pick(env, 40, 47), pt, "toward an empty zone 3"), "none");
  built &= b.plan(b.send(die_b, block, pick(env, 48, 63), pt, "empty zone 3 past WL_LAST"), "none");
  built &= b.plan(b.send(die_b, block, pick(env, 32, 38), pt, "zone 2 beside an empty zone 3"), "lower", true);
  ok &= b.drain();

  // WL_LAST inside zone 2: the zone rule keeps reads past it in zone 2
  Geometry low_last;
  low_last.wl_last = 34;
  ok &= b.writeGeometry(low_last);
  built &= b.plan(b.send(die_b, block, pick(env, 35, 38), pt, "zone 2 past WL_LAST"), "lower", true);
  built &= b.plan(b.send(die_b, block, pick(env, 40, 47), pt, "zone 2 past WL_LAST toward an empty zone 3"), "none");
  ok &= b.drain();
  return interpFinish(b, ok && built, "page type " + std::to_string(pt));
}

bool differs(const Bench& b, const Expectation& one, const Expectation& other, unsigned pt) {
  if (one.hit != other.hit || one.zone != other.zone) return true;
  for (unsigned level : b.levels(pt)) {
    if (b.onWire(level, one.first[level]) != b.onWire(level, other.first[level])) return true;
  }
  return false;
}

// REGISTER WRITES AMONG REQUESTS
// Twelve dies hold entries in all four zones. In each round one read per die is taken on
// consecutive cycles around one or two APB writes, all at one wordline whose first read
// differs before and after each write. A read taken from the fourth cycle after a write's
// access cycle on must see the new value, and an earlier one the old value.
struct WriteRound {
  const char* name;
  unsigned wordline;
  std::vector<std::pair<uint16_t, uint32_t>> writes;
};

TestResult testInterpWrites(uint64_t seed) {
  EnvOptions o = interpOptions(seed);
  o.req_gap = 0;
  TopEnv env(o);
  Bench b(env);
  if (!b.bringUp(Geometry())) return interpFinish(b, false, "bring-up");
  const unsigned pt = unsigned(seed % 4);
  const std::vector<unsigned>& levels = b.levels(pt);
  const LevelOffsets zone_value[4] = {ramp(levels, -40, 1), ramp(levels, -5, 2), ramp(levels, 35, -1),
                                      ramp(levels, 10, 3)};
  std::vector<unsigned> dies;
  const unsigned first_die = 64 + unsigned(seed % 40);
  for (unsigned i = 0; i < 12; ++i) dies.push_back(first_die + 2 * i);
  auto block = [](unsigned die) { return 3000 + die; };
  std::vector<Lesson> lessons;
  for (unsigned d : dies) {
    for (unsigned z = 0; z < 4; ++z) lessons.push_back({d, block(d), z, pt, zone_value[z], 1});
  }
  bool ok = b.teach(lessons);
  bool built = ok;

  const std::vector<WriteRound> rounds = {
      {"ZONE1 raised", 36, {{reg::kZone1, 40}}},
      {"ZONE1 lowered", 36, {{reg::kZone1, 32}}},
      {"ZONE0 lowered", 14, {{reg::kZone0, 12}}},
      {"ZONE0 raised", 14, {{reg::kZone0, 16}}},
      {"ZONE2 raised", 50, {{reg::kZone2, 52}}},
      {"ZONE2 lowered", 50, {{reg::kZone2, 48}}},
      {"WL_LAST raised", 45, {{reg::kWlLast, 127}}},
      {"WL_LAST lowered", 45, {{reg::kWlLast, 63}}},
      {"interpolation disabled", 28, {{reg::kInterpCfg, 0x200}}},
      {"interpolation enabled", 28, {{reg::kInterpCfg, 0x201}}},
      {"min_conf raised", 28, {{reg::kInterpCfg, 0xc01}}},
      {"min_conf lowered", 28, {{reg::kInterpCfg, 0x201}}},
      {"ZONE1, then interpolation disabled", 36, {{reg::kZone1, 40}, {reg::kInterpCfg, 0x200}}},
      {"interpolation enabled, then ZONE1", 36, {{reg::kInterpCfg, 0x201}, {reg::kZone1, 32}}},
  };
  unsigned tight = 0;
  for (const WriteRound& round : rounds) {
    if (!ok) break;
    std::vector<std::pair<uint64_t, Geometry>> states = {{0, b.geometry}};
    for (const auto& w : round.writes) {
      Geometry g = states.back().second;
      applyWrite(g, w.first, w.second);
      states.push_back({~0ULL, g});
    }
    std::vector<unsigned> tags;
    for (unsigned d : dies) tags.push_back(b.sendWith(d, block(d), round.wordline, pt, round.name, states));
    env.run(3);
    std::vector<uint64_t> access(round.writes.size(), 0);
    for (size_t i = 0; i < round.writes.size(); ++i) {
      env.apbWrite(round.writes[i].first, round.writes[i].second, [&env, &access, i](bool slverr) {
        access[i] = env.cycle();
        if (slverr) env.error("register write refused");
      });
    }
    ok &= env.runUntil([&] { return env.pendingRequests() == 0 && env.apbIdle(); }, 20000, "requests and writes taken");
    b.geometry = states.back().second;
    std::map<unsigned, std::vector<Expectation>> views;
    uint64_t last_accept = 0;
    for (unsigned tag : tags) {
      for (size_t i = 0; i < access.size(); ++i) b.retime(tag, i + 1, access[i] + 4);
      for (const auto& e : b.job(tag)->expected) views[tag].push_back(e.second);
      last_accept = std::max(last_accept, env.accept_cycle[tag]);
    }

    // every cycle from two before to five after each write, and a read on each side of the switch that tells them apart
    for (size_t i = 0; i < access.size(); ++i) {
      std::set<int64_t> offsets;
      bool apart_before = false, apart_after = false;
      for (unsigned tag : tags) {
        const int64_t offset = int64_t(env.accept_cycle[tag]) - int64_t(access[i]);
        offsets.insert(offset);
        const bool apart = differs(b, views[tag][i], views[tag][i + 1], pt);
        apart_before |= offset == 3 && apart;
        apart_after |= offset == 4 && apart;
      }
      for (int64_t k = -2; k <= 5; ++k) {
        if (!offsets.count(k)) {
          env.error(std::string(round.name) + ": no read taken " + std::to_string(k) + " cycles after write " +
                    std::to_string(i));
          built = false;
        }
      }
      if (!apart_before || !apart_after) {
        env.error(std::string(round.name) + ": the reads beside the switch of write " + std::to_string(i) +
                  " do not tell the values apart");
        built = false;
      }
      tight += apart_before && apart_after ? 1 : 0;
    }
    ok &= b.drain();
    for (unsigned tag : tags) {
      if (completionCycle(env, tag) <= last_accept) {
        env.error(std::string(round.name) + ": a read completed before the last read of its round was taken");
        built = false;
      }
    }
  }
  return interpFinish(b, ok && built, std::to_string(tight) + " writes met on both sides");
}

// Keys of other dies whose set is the given key's set
std::vector<Key> sameSetKeys(const Key& of, unsigned count) {
  std::vector<Key> found;
  for (unsigned d = of.die + 1; d < of.die + 64 && found.size() < count; ++d) {
    for (unsigned k = 0; k < 16384; ++k) {
      const Key candidate{d % 128, (of.block + 7 * k) % 16384, k % 4};
      if (foldSet(candidate) == foldSet(of)) {
        found.push_back(candidate);
        break;
      }
    }
  }
  return found;
}

// AN UPDATE AFTER AN INTERPOLATED PASS
// Zone 1 runs from 16 to 47 (centre 31) and zone 2 from 48 to 55 (centre 51), so wordline 47
// reads zone 1 at t = 12. With zone 1 at 10 and zone 2 at 26 the read passes at 22. Its decode
// is held back while zone 2 fails at 26 and recovers at 30, which restarts zone 2's confidence,
// and only then does the first job complete. Its update must confirm zone 1 at 10. In the mirror
// case zone 2 is below min_conf at the lookup and reaches it before the update, and in a third
// it is evicted before the update. Reads afterwards show the entries and, through min_conf,
// zone 1's confidence.
TestResult testInterpReview(uint64_t seed) {
  TopEnv env(interpOptions(seed));
  Bench b(env);
  Geometry g;
  g.zone = {16, 48, 56};
  if (!b.bringUp(g)) return interpFinish(b, false, "bring-up");
  const unsigned pt = unsigned(seed % 4);
  const std::vector<unsigned>& levels = b.levels(pt);
  const LevelOffsets zone = ramp(levels, 10, 0), neighbour = ramp(levels, 26, 0), moved = ramp(levels, 30, 0);
  const unsigned die = 100 + unsigned(seed % 20), block = 4000 + unsigned(seed % 500);
  bool ok = b.teach({{die, block, 0, pt, ramp(levels, -20, 0), 6}, {die, block, 1, pt, zone, 1},
                     {die, block, 2, pt, neighbour, 1}});
  ok &= b.setTables({{pt, {moved}}});
  bool built = ok;
  const unsigned hold = 1500;
  const Address edge{die, block, 47, pt}, centre2{die, block, 51, pt};

  // the pass at 22, held while zone 2 recovers
  b.exact[edge] = onWire(b, pt, ramp(levels, 22, 0));
  b.exact[centre2] = onWire(b, pt, moved);
  b.slow[edge] = hold;
  const size_t reads = b.decodes(edge);
  const unsigned held = b.send(die, block, 47, pt, "interpolated pass held");
  built &= b.plan(held, "upper", true) && b.planned(held).t == 12;
  ok &= env.runUntil([&] { return b.decodes(edge) > reads; }, 20000, "first read of the held job");
  const unsigned recover = b.send(die, block, 51, pt, "zone 2 recovers");
  built &= b.plan(recover, "none");
  ok &= env.runUntil([&] { return lastCompletion(env, recover) != nullptr; }, 20000, "zone 2 recovered");
  if (lastCompletion(env, held)) {
    env.error("the held job completed before zone 2 recovered");
    built = false;
  }
  ok &= expectCompletion(env, recover, kOk, kMethodTable);
  ok &= b.drain();
  ok &= expectCompletion(env, held, kOk, kMethodFirst);

  // the mirror: zone 2 at confidence 1 for the lookup, confirmed before the update
  b.exact[edge] = onWire(b, pt, zone);
  const size_t reads_mirror = b.decodes(edge);
  const unsigned mirror = b.send(die, block, 47, pt, "pass before the neighbour qualifies");
  built &= b.plan(mirror, "neighbour confidence");
  ok &= env.runUntil([&] { return b.decodes(edge) > reads_mirror; }, 20000, "first read of the mirror job");
  const unsigned confirm = b.send(die, block, 51, pt, "zone 2 confirmed");
  built &= b.plan(confirm, "none");
  ok &= env.runUntil([&] { return lastCompletion(env, confirm) != nullptr; }, 20000, "zone 2 confirmed");
  if (lastCompletion(env, mirror)) {
    env.error("the mirror job completed before zone 2 was confirmed");
    built = false;
  }
  ok &= b.drain();
  ok &= expectCompletion(env, mirror, kOk, kMethodFirst) && expectCompletion(env, confirm, kOk, kMethodFirst);
  b.slow.clear();
  b.exact.clear();

  // zone 1's confidence, toward zone 0 at min_conf equal to it and then one above
  const unsigned confidence = b.cache[{die, block, 1}].conf;
  b.writeInterp(true, confidence);
  built &= b.plan(b.send(die, block, 20, pt, "zone 1 at its confidence"), "lower", true);
  ok &= b.drain();
  b.writeInterp(true, b.cache[{die, block, 1}].conf + 1);
  built &= b.plan(b.send(die, block, 20, pt, "zone 1 above its confidence"), "zone confidence");
  ok &= b.drain();

  // both entries as they stand
  b.writeInterp(true, 2);
  built &= b.plan(b.send(die, block, 31, pt, "zone 1 at its centre"), "none");
  built &= b.plan(b.send(die, block, 47, pt, "zone 1 toward the recovered zone 2"), "upper", true);
  built &= b.plan(b.send(die, block, 51, pt, "zone 2 at its centre"), "none");
  ok &= b.drain();

  // the neighbour evicted by eight new keys of its set while the job that read it waits
  const std::vector<Key> fills = sameSetKeys({die, block, 2}, kCacheWays);
  b.slow[edge] = hold;
  const size_t reads_evicted = b.decodes(edge);
  const unsigned evicted = b.send(die, block, 47, pt, "pass while the neighbour is evicted");
  built &= b.plan(evicted, "upper", true) && fills.size() == kCacheWays;
  b.exact[edge] = onWire(b, pt, b.planned(evicted).first);
  ok &= env.runUntil([&] { return b.decodes(edge) > reads_evicted; }, 20000, "first read of the third held job");
  std::vector<unsigned> fill_tags;
  for (const Key& k : fills) {
    const unsigned w = unsigned(centreOf(b.geometry, k.zone));
    b.exact[{k.die, k.block, w, pt}] = onWire(b, pt, moved);
    fill_tags.push_back(b.send(k.die, k.block, w, pt, "fill of the neighbour's set"));
  }
  ok &= env.runUntil(
      [&] {
        for (unsigned tag : fill_tags) {
          if (!lastCompletion(env, tag)) return false;
        }
        return true;
      },
      20000, "fills of the neighbour's set");
  if (lastCompletion(env, evicted)) {
    env.error("the third held job completed before its neighbour was evicted");
    built = false;
  }
  ok &= b.drain();
  ok &= expectCompletion(env, evicted, kOk, kMethodFirst);
  b.slow.clear();
  b.exact.clear();
  built &= b.plan(b.send(die, block, 47, pt, "toward the evicted neighbour"), "neighbour missing");
  built &= b.plan(b.send(die, block, 31, pt, "zone 1 at its centre after the eviction"), "none");
  ok &= b.drain();
  return interpFinish(b, ok && built, "zone 1 confidence " + std::to_string(confidence) + " after both updates");
}

// TWO ZONES RECOVERING AT ONCE
// Zones 1 and 2 of one block hold A and B when the page moves to A' and B'. A read of each
// zone toward the other fails at its interpolated offsets and recovers at a table step, both
// jobs live together, each having taken the other's old entry as its neighbour. Each update
// must carry its own step's offsets. Two reads toward each other then pass at once, confirm
// both entries, and min_conf shows the confidences.
TestResult testInterpTwoZones(uint64_t seed) {
  TopEnv env(interpOptions(seed));
  Bench b(env);
  if (!b.bringUp(Geometry())) return interpFinish(b, false, "bring-up");
  const unsigned pt = unsigned((seed + 1) % 4);
  const std::vector<unsigned>& levels = b.levels(pt);
  const LevelOffsets a = ramp(levels, -20, 2), bee = ramp(levels, 25, -1);
  const LevelOffsets a_moved = ramp(levels, -8, 2), b_moved = ramp(levels, 38, -2);
  const unsigned die = 40 + unsigned(seed % 40), block = 5000 + unsigned(seed % 300);
  bool ok = b.teach({{die, block, 1, pt, a, 1}, {die, block, 2, pt, bee, 1}});
  ok &= b.setTables({{pt, {a_moved, b_moved}}});
  bool built = ok;

  b.exact[{die, block, 31, pt}] = onWire(b, pt, a_moved);
  b.exact[{die, block, 32, pt}] = onWire(b, pt, b_moved);
  const unsigned up = b.send(die, block, 31, pt, "zone 1 recovers toward zone 2");
  const unsigned down = b.send(die, block, 32, pt, "zone 2 recovers toward zone 1");
  built &= b.plan(up, "upper", true) && b.plan(down, "lower", true);
  ok &= b.drain();
  ok &= expectCompletion(env, up, kOk, kMethodTable) && expectCompletion(env, down, kOk, kMethodTable);
  const uint64_t overlap = std::min(completionCycle(env, up), completionCycle(env, down));
  if (overlap <= std::max(env.accept_cycle[up], env.accept_cycle[down])) built = false;
  b.exact.clear();

  // both at confidence 1: passes toward each other and at the centres
  b.writeInterp(true, 1);
  built &= b.plan(b.send(die, block, 28, pt, "zone 1 passes toward zone 2"), "upper", true);
  built &= b.plan(b.send(die, block, 34, pt, "zone 2 passes toward zone 1"), "lower", true);
  built &= b.plan(b.send(die, block, 23, pt, "zone 1 at its centre"), "none");
  built &= b.plan(b.send(die, block, 39, pt, "zone 2 at its centre"), "none");
  ok &= b.drain();

  const unsigned both = std::min(b.cache[{die, block, 1}].conf, b.cache[{die, block, 2}].conf);
  b.writeInterp(true, both);
  built &= b.plan(b.send(die, block, 30, pt, "zone 1 at the lower confidence"), "upper", true);
  ok &= b.drain();
  b.writeInterp(true, b.cache[{die, block, 2}].conf + 1);
  built &= b.plan(b.send(die, block, 33, pt, "zone 2 above its confidence"), "zone confidence");
  ok &= b.drain();
  return interpFinish(b, ok && built, "confidences " + std::to_string(b.cache[{die, block, 1}].conf) + " and " +
                                          std::to_string(b.cache[{die, block, 2}].conf));
}

// A STALE NEIGHBOUR
// Zone 1 holds 20 and zone 2 holds 30 while the page decodes only at offset 0. A read of zone 1
// toward zone 2 fails at its interpolated offsets, passes at the defaults and replaces the
// entry with 0 at confidence 1. The next read there stays at 0, because zone 1 is below
// min_conf, and confirms it. From then on each read toward the stale neighbour is pulled off 0,
// fails, passes at the defaults and confirms 0 again, so the zone stays at 0.
TestResult testInterpStale(uint64_t seed) {
  TopEnv env(interpOptions(seed));
  Bench b(env);
  if (!b.bringUp(Geometry())) return interpFinish(b, false, "bring-up");
  const unsigned pt = unsigned((seed + 3) % 4);
  const std::vector<unsigned>& levels = b.levels(pt);
  const unsigned die = 20 + unsigned(seed % 60), block = 6000 + unsigned(seed % 300);
  bool ok = b.teach({{die, block, 1, pt, ramp(levels, 20, 0), 1}, {die, block, 2, pt, ramp(levels, 30, 0), 1}});
  ok &= b.setTables({{pt, {ramp(levels, 45, 0)}}});
  bool built = ok;
  for (unsigned w : {31u, 27u, 23u}) b.exact[{die, block, w, pt}] = LevelOffsets{};

  struct Step {
    unsigned wordline;
    const char* reason;
    unsigned method;
    const char* label;
  };
  const Step steps[] = {
      {31, "upper", kMethodDefault, "hit worse than the defaults"},
      {31, "zone confidence", kMethodFirst, "relearned zone below min_conf"},
      {31, "upper", kMethodDefault, "pulled toward the stale neighbour"},
      {27, "upper", kMethodDefault, "pulled toward the stale neighbour again"},
      {23, "none", kMethodFirst, "zone centre after convergence"},
      {31, "upper", kMethodDefault, "pulled once more"},
  };
  for (const Step& step : steps) {
    const unsigned tag = b.send(die, block, step.wordline, pt, step.label);
    built &= b.plan(tag, step.reason, std::string(step.reason) == "upper");
    ok &= b.drain();
    ok &= expectCompletion(env, tag, kOk, int(step.method));
  }
  const Entry& entry = b.cache[{die, block, 1}];
  return interpFinish(b, ok && built, "zone 1 confidence " + std::to_string(entry.conf));
}

// RESET WITH INTERPOLATION ON
// A reset lands while interpolated reads run. The registers read their reset values in the
// first cycles after it, and interpolation is enabled again during the cache sweep. A read
// offered from the first cycle is taken in the first cycle the sweep allows and misses at the
// defaults, although its zone and neighbour had entries before the reset. After a second reset
// interpolation stays off until firmware enables it.
std::vector<uint32_t> readIntakeRegisters(TopEnv& env) {
  std::vector<uint32_t> values;
  for (uint16_t address : {reg::kZone0, reg::kZone1, reg::kZone2, reg::kWlLast, reg::kInterpCfg}) {
    values.push_back(env.readRegister(address));
  }
  return values;
}

bool checkResetValues(TopEnv& env, const std::vector<uint32_t>& values) {
  const std::vector<uint32_t> expected = {192, 384, 576, 1023, 0x200};
  const char* names[] = {"ZONE0", "ZONE1", "ZONE2", "WL_LAST", "INTERP_CFG"};
  bool same = values.size() == expected.size();
  for (size_t i = 0; i < expected.size() && i < values.size(); ++i) {
    if (values[i] != expected[i]) {
      env.error(std::string(names[i]) + " reads " + std::to_string(values[i]) + " after reset, expected " +
                std::to_string(expected[i]));
      same = false;
    }
  }
  return same;
}

TestResult testInterpReset(uint64_t seed) {
  EnvOptions o = interpOptions(seed);
  o.req_gap = 0;
  TopEnv env(o);
  Bench b(env);
  const Geometry g;
  if (!b.bringUp(g)) return interpFinish(b, false, "bring-up");
  const unsigned pt = unsigned(seed % 4);
  const std::vector<unsigned>& levels = b.levels(pt);
  const unsigned first_die = 4 * unsigned(seed % 24), block = 7000 + unsigned(seed % 100);
  std::vector<Lesson> lessons;
  for (unsigned i = 0; i < 4; ++i) {
    lessons.push_back({first_die + i, block, 1, pt, ramp(levels, -15, 2), 1});
    lessons.push_back({first_die + i, block, 2, pt, ramp(levels, 30, -1), 1});
  }
  bool ok = b.teach(lessons);
  bool built = ok;

  // interpolated reads, reset among them
  for (unsigned i = 0; i < 4; ++i) {
    b.send(first_die + i, block, pick(env, 24, 31), pt, "before the reset");
    b.send(first_die + i, block, pick(env, 32, 38), pt, "before the reset");
  }
  env.run(pick(env, 8, 40));
  const unsigned live = env.liveJobs();
  b.reset(pick(env, 2, 13));

  // the first cycles after it: register reads, firmware and the read
  b.geometry = g;
  const unsigned first = b.send(first_die, block, 30, pt, "first cycle after the sweep");
  b.geometry = resetGeometry();
  std::vector<uint32_t> values(5, 0);
  const uint16_t addresses[] = {reg::kZone0, reg::kZone1, reg::kZone2, reg::kWlLast, reg::kInterpCfg};
  for (size_t i = 0; i < 5; ++i) env.apbRead(addresses[i], [&values, i](uint32_t data, bool) { values[i] = data; });
  env.writeScalars(o.config);
  env.apbWrite(reg::kWlLast, uint32_t(g.wl_last), b.refusal("WL_LAST write"));
  env.apbWrite(reg::kInterpCfg, g.interpCfg(), b.refusal("INTERP_CFG write"));
  b.queueBank();
  env.apbWrite(reg::kBank, 1, b.refusal("bank commit"));
  uint64_t first_ready = 0;
  uint64_t firmware_done = 0;
  for (uint64_t i = 0; i < 20000 && !env.accept_cycle.count(first); ++i) {
    if (!first_ready && env.sReqReady()) first_ready = env.cycle();
    if (!firmware_done && env.apbIdle()) firmware_done = env.cycle();
    env.tick();
  }
  b.geometry = g;
  if (!env.accept_cycle.count(first)) {
    env.error("the read offered from the first cycle after reset was never taken");
    ok = false;
  } else if (env.accept_cycle[first] != first_ready) {
    env.error("the read offered from the first cycle was taken in cycle " + std::to_string(env.accept_cycle[first]) +
              ", s_req was first ready in cycle " + std::to_string(first_ready));
  }
  if (!firmware_done || firmware_done > first_ready) built = false;
  ok &= checkResetValues(env, values);
  ok &= b.drain();
  ok &= expectCompletion(env, first, kOk, kMethodFirst);
  for (const HealthEvent& e : popEvents(env)) {
    if (e.code == kEvParity) env.error("parity event after the sweep, die " + std::to_string(e.die));
  }

  // interpolation works from the new entries, on the bank loaded after reset and a second one
  b.loadBank();
  ok &= env.commitBank();
  ok &= b.teach({{first_die, block, 1, pt, ramp(levels, -15, 2), 1}, {first_die, block, 2, pt, ramp(levels, 30, -1), 1}});
  built &= b.plan(b.send(first_die, block, 29, pt, "after the reset"), "upper", true);
  ok &= b.drain();

  // second reset: the registers as reset leaves them, interpolation off until enabled
  b.reset(pick(env, 2, 13));
  ok &= checkResetValues(env, readIntakeRegisters(env));
  env.writeScalars(o.config);
  for (unsigned bank = 0; bank < 2; ++bank) {
    b.queueBank();
    env.apbWrite(reg::kBank, 1, b.refusal("bank commit"));
  }
  env.apbWrite(reg::kWlLast, uint32_t(g.wl_last), b.refusal("WL_LAST write"));
  ok &= env.apbDrain() && env.waitReady();
  env.run(8);
  b.geometry.zone = g.zone;
  b.geometry.wl_last = g.wl_last;
  ok &= b.teach({{first_die, block, 1, pt, ramp(levels, -15, 2), 1}, {first_die, block, 2, pt, ramp(levels, 30, -1), 1}});
  built &= b.plan(b.send(first_die, block, 29, pt, "after reset, not enabled"), "none");
  ok &= b.drain();
  b.writeInterp(true, 2);
  built &= b.plan(b.send(first_die, block, 29, pt, "after reset, enabled"), "upper", true);
  ok &= b.drain();
  return interpFinish(b, ok && built && live > 0, std::to_string(live) + " jobs live at the first reset");
}

// LATENCY OF INTERPOLATED HITS
// Cycles from the s_req handshake of a read to its first m_op beat, for reads whose first read
// moves toward the neighbour, each sent while its die is idle, under background misses on
// dies 64 to 127. Every one must meet 10 cycles.
TestResult testInterpLatency(uint64_t seed) {
  EnvOptions o = interpOptions(seed);
  o.config.usec_div = 320;
  o.op_stall = 0;
  o.cpl_stall = 0;
  o.req_gap = 0;
  TopEnv env(o);
  Bench b(env);
  Geometry g;
  g.min_conf = 1;
  if (!b.bringUp(g)) return interpFinish(b, false, "bring-up");
  b.tag_end = 64;
  const unsigned pt = unsigned(seed % 4);
  const std::vector<unsigned>& levels = b.levels(pt);
  const unsigned dies = 32, block = 600;
  std::vector<Lesson> lessons;
  for (unsigned d = 0; d < dies; ++d) {
    lessons.push_back({d, block, 1, pt, ramp(levels, -25, 2), 0});
    lessons.push_back({d, block, 2, pt, ramp(levels, 25, -1), 0});
  }
  bool ok = b.teach(lessons);
  bool built = ok;

  const unsigned wanted = 100;
  std::vector<uint64_t> latency;
  std::map<unsigned, uint64_t> open;  // measured tag -> accept cycle, until its first op
  uint64_t last_send = 0;
  unsigned next = 0;
  const uint64_t limit = env.cycle() + 2000000;
  while (latency.size() < wanted && env.errors() < 10 && ok) {
    if (env.cycle() > limit) {
      env.error("watchdog: " + std::to_string(latency.size()) + " interpolated hits measured");
      break;
    }
    if (env.pendingRequests() == 0 && env.liveJobs() < 100 && env.rng() % 3 == 0) {
      const unsigned tag = 64 + unsigned(env.rng() % 192);
      if (!env.model.live(tag) && !env.tagQueued(tag)) {
        env.send(readRequest(tag, 64 + unsigned(env.rng() % 64), 601, unsigned(env.rng() % 64),
                             unsigned(env.rng() % 4), 0x1));
      }
    }
    if (env.pendingRequests() == 0 && env.cycle() > last_send + 20) {
      const unsigned die = next++ % dies;
      if (env.dieIdle(die) && b.pending() < 48) {
        const bool upper = env.rng() % 2;
        const unsigned w = upper ? pick(env, 24, 31) : pick(env, 32, 38);
        const unsigned tag = b.send(die, block, w, pt, "latency");
        built &= b.plan(tag, upper ? "upper" : "lower", true);
        open[tag] = 0;
        last_send = env.cycle();
      }
    }
    env.tick();
    for (auto it = open.begin(); it != open.end();) {
      auto first_op = env.first_op_cycle.find(it->first);
      auto accept = env.accept_cycle.find(it->first);
      if (first_op != env.first_op_cycle.end() && accept != env.accept_cycle.end() && env.model.live(it->first)) {
        latency.push_back(first_op->second - accept->second);
        it = open.erase(it);
      } else {
        ++it;
      }
    }
    b.settle();
  }
  ok &= b.drain(2000000);
  const uint64_t worst = latency.empty() ? 0 : *std::max_element(latency.begin(), latency.end());
  if (worst > 10) {
    std::map<uint64_t, unsigned> histogram;
    for (uint64_t l : latency) ++histogram[l];
    std::string text;
    for (const auto& bin : histogram) text += " " + std::to_string(bin.first) + ":" + std::to_string(bin.second);
    env.error("request to first op took " + std::to_string(worst) + " cycles on an interpolated hit (cycles:reads" +
              text + ")");
  }
  double mean = 0;
  for (uint64_t l : latency) mean += double(l);
  if (!latency.empty()) mean /= double(latency.size());
  char note[120];
  std::snprintf(note, sizeof note, "latency over %zu interpolated hits: max %llu, mean %.2f cycles", latency.size(),
                static_cast<unsigned long long>(worst), mean);
  return interpFinish(b, ok && built && latency.size() >= wanted, note);
}

// PARITY ERRORS IN THE NEIGHBOUR'S SET
// A flipped tag bit in the neighbour's own way leaves the zone's hit and its offsets as they
// stand, raises one parity event with the neighbour's key and the lookup's context, and its
// clean-up clears the way. A second key in the zone's set then gives one lookup errors in both
// sets: two events and one count. The zone's set is cleaned first, so the next lookup finds the
// neighbour's error again.
struct ParityTally {
  unsigned lookup = 0;   // the lookup's events with the expected keys
  unsigned cleanup = 0;  // context 511
  unsigned other = 0;
};

ParityTally parityEvents(TopEnv& env, unsigned ctx, const std::vector<Key>& lookup_keys,
                         const std::vector<Key>& cleanup_keys = {}) {
  ParityTally tally;
  std::vector<Key> left = lookup_keys;
  for (const HealthEvent& e : popEvents(env)) {
    if (e.code != kEvParity) {
      env.error("event of code " + std::to_string(e.code) + " in a parity case");
      continue;
    }
    const Key k{e.die, e.block, e.zone};
    const bool clean = !e.die_unknown && e.status == 0 && e.reads == 0 && e.spare == 0;
    auto it = std::find(left.begin(), left.end(), k);
    if (clean && e.ctx == ctx && it != left.end()) {
      ++tally.lookup;
      left.erase(it);
    } else if (clean && e.ctx == 511 && std::find(cleanup_keys.begin(), cleanup_keys.end(), k) != cleanup_keys.end()) {
      ++tally.cleanup;
    } else {
      ++tally.other;
      env.error("parity event die " + std::to_string(e.die) + " block " + std::to_string(e.block) + " zone " +
                std::to_string(e.zone) + " context " + std::to_string(e.ctx) + " not expected");
    }
  }
  if (!left.empty()) {
    env.error("lookup of context " + std::to_string(ctx) + " raised " + std::to_string(tally.lookup) + " of " +
              std::to_string(lookup_keys.size()) + " parity events");
  }
  if (tally.cleanup > 1) env.error(std::to_string(tally.cleanup) + " clean-up events for one lookup");
  return tally;
}

TestResult testInterpParity(uint64_t seed) {
  TopEnv env(interpOptions(seed));
  Bench b(env);
  if (!b.bringUp(Geometry())) return interpFinish(b, false, "bring-up");
  const unsigned pt = unsigned(seed % 4);
  const std::vector<unsigned>& levels = b.levels(pt);
  const unsigned die = 10 + unsigned(seed % 50), block = 8000 + unsigned(seed % 300);
  const Key zone{die, block, 1}, neighbour{die, block, 2};
  const LevelOffsets zone_value = ramp(levels, -12, 2), neighbour_value = ramp(levels, 30, -1);
  const std::vector<Key> zone_set = sameSetKeys(zone, 1), neighbour_set = sameSetKeys(neighbour, 1);
  if (zone_set.empty() || neighbour_set.empty()) return interpFinish(b, false, "no second key for a set");
  const Key crowd_zone = zone_set.front(), crowd_neighbour = neighbour_set.front();
  auto lesson = [&](const Key& k, const LevelOffsets& value, unsigned confirms) {
    return Lesson{k.die, k.block, k.zone, pt, value, confirms};
  };
  const Lesson crowd_lessons[] = {lesson(crowd_zone, ramp(levels, 3, 1), 0),
                                  lesson(crowd_neighbour, ramp(levels, -7, 1), 0)};

  // the zone and its neighbour in way 0 of their sets, the crowd keys in way 1
  bool ok = b.teach({lesson(zone, zone_value, 1), lesson(neighbour, neighbour_value, 1)});
  ok &= b.teach({crowd_lessons[0], crowd_lessons[1]});
  bool built = ok;
  env.apbWrite(reg::kIrqEnable, 1u << kIrqParity);
  env.apbDrain();
  popEvents(env);

  // Flips a bit of a key's way, way 0 or 1 by the order the keys were taught
  auto poison = [&](const Key& k, unsigned way) {
    ok &= b.flipTag(foldSet(k), way, unsigned(env.rng() % Bench::kTagWayBits));
    const int model_way = env.model.cache.poisonWay(cacheKey(k.die, k.block, k.zone), env.cycle());
    if (model_way != int(way)) {
      env.error("the reference model places die " + std::to_string(k.die) + " block " + std::to_string(k.block) +
                " zone " + std::to_string(k.zone) + " in way " + std::to_string(model_way) + ", not " +
                std::to_string(way));
    }
    b.forget(k);
    b.poisoned.insert(foldSet(k));
  };
  // One read toward the neighbour, its events, COUNTER 10 and the interrupt
  auto lookup = [&](const char* label, const char* reason, bool corrected, const std::vector<Key>& keys) {
    const uint32_t count_before = counter(env, kCntParity);
    const unsigned tag = b.send(die, block, 31, pt, label);
    built &= b.plan(tag, reason, corrected);
    ok &= b.drain();
    const ParityTally tally = parityEvents(env, keys.empty() ? 0 : tag, keys, {zone, neighbour});
    const uint32_t count = counter(env, kCntParity);
    const uint32_t expected = count_before + (keys.empty() ? 0 : 1) + tally.cleanup;
    if (count != expected) {
      env.error(std::string(label) + ": COUNTER 10 moved by " + std::to_string(count - count_before) + " with " +
                std::to_string(tally.lookup) + " lookup and " + std::to_string(tally.cleanup) + " clean-up events");
    }
    const bool raised = (env.readRegister(reg::kIrqStatus) >> kIrqParity) & 1;
    if (raised != !keys.empty() || env.irq() != !keys.empty()) {
      env.error(std::string(label) + ": parity interrupt " + (raised ? "set" : "clear"));
    }
    env.apbWrite(reg::kIrqStatus, 1u << kIrqParity);
    env.apbDrain();
  };

  // the neighbour's own way: the zone hits as it stands, and the clean-up clears the way
  poison(neighbour, 0);
  lookup("neighbour's way failed", "neighbour parity", false, {neighbour});
  lookup("neighbour's way cleaned up", "neighbour missing", false, {});
  ok &= b.teach({lesson(neighbour, neighbour_value, 1)});

  // another key's way in the neighbour's set: no interpolation until it is cleaned up
  poison(crowd_neighbour, 1);
  lookup("other way of the neighbour's set failed", "neighbour parity", false, {neighbour});
  lookup("neighbour's set cleaned up", "upper", true, {});

  // another key's way in the zone's set: the zone hits and its neighbour qualifies
  poison(crowd_zone, 1);
  lookup("other way of the zone's set failed", "upper", true, {zone});
  ok &= b.teach({crowd_lessons[0], crowd_lessons[1]});

  // both sets: two events, one count, the zone's set cleaned first
  poison(crowd_zone, 1);
  poison(neighbour, 0);
  lookup("both sets failed", "neighbour parity", false, {zone, neighbour});
  lookup("neighbour's set failed still", "neighbour parity", false, {neighbour});
  lookup("both sets cleaned up", "neighbour missing", false, {});
  built &= b.plan(b.send(crowd_zone.die, crowd_zone.block, unsigned(centreOf(b.geometry, crowd_zone.zone)), pt,
                         "crowd key of the zone's set cleaned up"),
                  "miss");
  ok &= b.drain();
  parityEvents(env, 0, {});
  return interpFinish(b, ok && built, "crowd keys on dies " + std::to_string(crowd_zone.die) + " and " +
                                          std::to_string(crowd_neighbour.die));
}

TestRegistration r1("interp_offsets", testInterpOffsets);
TestRegistration r2("interp_zones", testInterpZones);
TestRegistration r3("interp_writes", testInterpWrites);
TestRegistration r4("interp_review", testInterpReview);
TestRegistration r5("interp_two_zones", testInterpTwoZones);
TestRegistration r6("interp_stale", testInterpStale);
TestRegistration r7("interp_reset", testInterpReset);
TestRegistration r8("interp_latency", testInterpLatency);
TestRegistration r9("interp_parity", testInterpParity);
}  // namespace

}  // namespace rrm_dv
