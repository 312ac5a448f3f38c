#include "ref_model.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <sstream>

namespace rrm_dv {

const char* statusName(unsigned status) {
  static const char* const names[] = {
      "OK",       "UNCORRECTABLE", "ERASED",   "PROGRAM_INTERRUPTED", "ABORTED", "OP_TIMEOUT",
      "OP_ERROR", "DEADLINE",      "BUS_ERROR"};
  return status < 9 ? names[status] : "RESERVED";
}

std::vector<unsigned> TableBank::pageLevels(unsigned page_type) const {
  std::vector<unsigned> levels;
  for (unsigned level = 0; level < kQlcLevels; ++level) {
    if (level_map[level].page_type == page_type) levels.push_back(level);
  }
  return levels;
}

namespace {

std::string offsetsText(const LevelOffsets& offsets, const std::vector<unsigned>& levels) {
  std::ostringstream text;
  for (unsigned level : levels) text << " L" << level << "=" << int(offsets[level]);
  return text.str();
}

}  // namespace

// HISTORY CACHE
unsigned cacheKey(unsigned die, unsigned block, unsigned zone) {
  return ((die & 0x7fu) << 16) | ((block & 0x3fffu) << 2) | (zone & 3u);
}

unsigned cacheSet(unsigned key) {
  const unsigned mask = (1u << kCacheSetBits) - 1;
  return (key ^ (key >> kCacheSetBits) ^ (key >> (2 * kCacheSetBits))) & mask;
}

unsigned generationSlot(unsigned die, unsigned block) {
  const unsigned key = ((die & 0x7fu) << 14) | (block & 0x3fffu);
  const unsigned mask = (1u << kGenerationSlotBits) - 1;
  return (key ^ (key >> kGenerationSlotBits)) & mask;
}

namespace {

constexpr size_t kCandidateLimit = 1024;
constexpr uint64_t kNever = ~0ULL >> 2;
constexpr uint64_t kParityHeld = ~0ULL;
constexpr uint64_t kMetricMissing = 0xffff;  // all ones in the 16-bit record field

void addUnique(std::vector<CacheSet>& states, const CacheSet& set) {
  for (const CacheSet& s : states) {
    if (s == set) return;
  }
  states.push_back(set);
}

void makeYoungest(CacheSet& set, unsigned way) {
  const unsigned old = set[way].age;
  for (CacheWay& w : set) {
    if (w.age < old) ++w.age;
  }
  set[way].age = 0;
}

// Returns 1 when a valid way of another key was taken, 2 for a merge into another page type
unsigned writeUpdate(CacheSet& set, const CacheOp& op) {
  unsigned way = kCacheWays;
  for (unsigned w = 0; w < kCacheWays; ++w) {
    if (set[w].valid && set[w].key == op.key) way = w;
  }
  unsigned effect = 0;
  bool confirms = false;
  if (way < kCacheWays) {
    bool other = false;
    for (unsigned pt = 0; pt < kPageTypes; ++pt) other |= pt != op.page_type && set[way].page_valid[pt];
    effect = other && !set[way].page_valid[op.page_type] ? 2 : 0;
    confirms = set[way].page_valid[op.page_type];
    for (unsigned level = 0; level < kQlcLevels; ++level) {
      if ((op.levels >> level) & 1) confirms &= set[way].offsets[level] == op.offsets[level];
    }
  } else {
    for (unsigned w = 0; w < kCacheWays && way == kCacheWays; ++w) {
      if (!set[w].valid) way = w;
    }
    if (way == kCacheWays) {
      for (unsigned w = 0; w < kCacheWays; ++w) {
        if (set[w].age == kCacheWays - 1) way = w;
      }
      effect = 1;
    }
    set[way].valid = true;
    set[way].key = op.key;
    set[way].page_valid.fill(false);
    set[way].offsets = LevelOffsets{};
  }
  for (unsigned level = 0; level < kQlcLevels; ++level) {
    if ((op.levels >> level) & 1) set[way].offsets[level] = op.offsets[level];
  }
  set[way].page_valid[op.page_type] = true;
  set[way].confidence = confirms ? std::min(15u, set[way].confidence + 1) : 1;
  makeYoungest(set, way);
  return effect;
}

unsigned writeErase(CacheSet& set, const CacheOp& op) {
  unsigned cleared = 0;
  const unsigned block_key = ((op.die & 0x7fu) << 14) | (op.block & 0x3fffu);
  for (CacheWay& w : set) {
    if (w.valid && (w.key >> 2) == block_key) {
      w.valid = false;
      ++cleared;
    }
  }
  return cleared;
}

}  // namespace

CacheSet CacheModel::freshSet() {
  CacheSet set{};
  for (unsigned w = 0; w < kCacheWays; ++w) set[w].age = w;
  return set;
}

void CacheModel::reset() {
  sets_.clear();
  slot_erases_.clear();
  changed_.clear();
  parity_.clear();
  drops = 0;
  drops_open = 0;
  evictions = 0;
  merges = 0;
  invalidations = 0;
  largest_candidates = 1;
  fault.clear();
}

CacheModel::SetLog& CacheModel::log(unsigned set) {
  auto it = sets_.find(set);
  if (it == sets_.end()) {
    SetLog fresh;
    fresh.base.push_back(freshSet());
    it = sets_.emplace(set, fresh).first;
  }
  return it->second;
}

// An erase of the slot moves the generation between the job's lookup and the update's
// landing for sure, maybe, or not at all.
int CacheModel::generationDrop(const CacheOp& op) const {
  auto it = slot_erases_.find(generationSlot(op.die, op.block));
  if (it == slot_erases_.end()) return 0;
  const uint64_t w = landing_window;
  bool maybe = false;
  for (uint64_t e : it->second) {
    if (e >= op.lookup_time && e + w < op.time) return 1;
    maybe |= e + w >= op.lookup_time && e <= op.time + w;
  }
  return maybe ? 2 : 0;
}

int CacheModel::dropState(const CacheOp& op) const {
  const int moved = generationDrop(op);
  if (op.optional) return moved == 1 ? 1 : 2;
  return moved;
}

void CacheModel::apply(std::vector<CacheSet>& states, const CacheOp& op, bool) {
  std::vector<CacheSet> next;
  if (op.erase) {
    for (CacheSet set : states) {
      writeErase(set, op);
      addUnique(next, set);
    }
  } else {
    const int drop = dropState(op);
    for (const CacheSet& set : states) {
      if (drop != 0) addUnique(next, set);
      if (drop != 1) {
        CacheSet written = set;
        writeUpdate(written, op);
        addUnique(next, written);
      }
    }
  }
  states.swap(next);
}

// Replays the first count operations of the log in every order the landing delay allows.
// Updates land in handshake order, and so do erases, but an update and an erase within
// the landing window of each other may land either way round. With views given, it also
// collects the contents a lookup at view_from may read.
std::vector<CacheSet> CacheModel::replay(const SetLog& set_log, size_t count,
                                         std::vector<std::vector<CacheSet>>* views, uint64_t view_from) {
  std::vector<const CacheOp*> updates;
  std::vector<const CacheOp*> erases;
  for (size_t n = 0; n < count; ++n) {
    (set_log.ops[n].erase ? erases : updates).push_back(&set_log.ops[n]);
  }
  const size_t nu = updates.size();
  const size_t ne = erases.size();
  const uint64_t w = landing_window;
  size_t must_u = 0;
  size_t must_e = 0;
  for (const CacheOp* op : updates) must_u += op->time + w < view_from ? 1 : 0;
  for (const CacheOp* op : erases) must_e += op->time + w < view_from ? 1 : 0;

  std::vector<std::vector<CacheSet>> grid((nu + 1) * (ne + 1));
  grid[0] = set_log.base;
  for (size_t i = 0; i <= nu; ++i) {
    for (size_t j = 0; j <= ne; ++j) {
      std::vector<CacheSet>& here = grid[i * (ne + 1) + j];
      if (here.empty()) continue;
      largest_candidates = std::max(largest_candidates, here.size());
      if (here.size() > kCandidateLimit && fault.empty()) {
        fault = "cache model: more than " + std::to_string(kCandidateLimit) + " open contents of one set";
        if (std::getenv("RRM_CACHE_DEBUG")) {
          std::fprintf(stderr, "base %zu ops %zu at node %zu %zu\n", set_log.base.size(), set_log.ops.size(), i, j);
          for (const CacheOp& op : set_log.ops) {
            std::fprintf(stderr, "  %s t %llu key %x pt %u lookup %llu drop %d\n", op.erase ? "erase" : "update",
                         (unsigned long long)op.time, op.erase ? (op.die << 14 | op.block) : op.key, op.page_type,
                         (unsigned long long)op.lookup_time, op.erase ? -1 : dropState(op));
          }
        }
      }
      if (views && i >= must_u && j >= must_e) views->push_back(here);
      if (i < nu && (j == ne || erases[j]->time + w >= updates[i]->time)) {
        std::vector<CacheSet> next = here;
        apply(next, *updates[i], false);
        std::vector<CacheSet>& there = grid[(i + 1) * (ne + 1) + j];
        for (const CacheSet& s : next) addUnique(there, s);
      }
      if (j < ne && (i == nu || updates[i]->time + w >= erases[j]->time)) {
        std::vector<CacheSet> next = here;
        apply(next, *erases[j], false);
        std::vector<CacheSet>& there = grid[i * (ne + 1) + j + 1];
        for (const CacheSet& s : next) addUnique(there, s);
      }
    }
  }
  return grid[nu * (ne + 1) + ne];
}

// Folds into the base every operation that has surely landed and that no later
// operation can still overtake.
void CacheModel::collapse(unsigned set, uint64_t now) {
  SetLog& set_log = log(set);
  const uint64_t w = landing_window;
  size_t cut = 0;
  for (size_t k = set_log.ops.size(); k > 0; --k) {
    bool clean = set_log.ops[k - 1].time + w < now;
    for (size_t p = 0; p < k && clean; ++p) {
      for (size_t q = k; q < set_log.ops.size() && clean; ++q) {
        const CacheOp& a = set_log.ops[p];
        const CacheOp& b = set_log.ops[q];
        if (a.erase != b.erase && b.time <= a.time + w) clean = false;
      }
    }
    if (clean) {
      cut = k;
      break;
    }
  }
  if (cut == 0) return;

  // Coverage tallies along the handshake order of the first candidate
  CacheSet tally = set_log.base.front();
  for (size_t n = 0; n < cut; ++n) {
    const CacheOp& op = set_log.ops[n];
    if (op.erase) {
      invalidations += writeErase(tally, op);
      continue;
    }
    // An optional update that the block did not send counts in no drop
    const int moved = generationDrop(op);
    drops += moved == 1 && !op.optional ? 1 : 0;
    drops_open += moved == 2 || (moved == 1 && op.optional) ? 1 : 0;
    if (moved == 1) continue;
    const unsigned effect = writeUpdate(tally, op);
    evictions += effect == 1 ? 1 : 0;
    merges += effect == 2 ? 1 : 0;
  }

  set_log.base = replay(set_log, cut, nullptr, 0);
  set_log.ops.erase(set_log.ops.begin(), set_log.ops.begin() + long(cut));
}

std::vector<CacheLookup> CacheModel::lookup(unsigned key, unsigned page_type, uint64_t now) {
  const unsigned set = cacheSet(key);
  collapse(set, now);
  std::vector<std::vector<CacheSet>> views;
  replay(log(set), log(set).ops.size(), &views, now);
  std::vector<CacheLookup> outcomes;
  for (const std::vector<CacheSet>& states : views) {
    for (const CacheSet& state : states) {
      CacheLookup result;
      for (const CacheWay& way : state) {
        if (way.valid && way.key == key && way.page_valid[page_type]) {
          result.hit = true;
          result.offsets = way.offsets;
          result.confidence = way.confidence;
        }
      }
      if (std::find(outcomes.begin(), outcomes.end(), result) == outcomes.end()) outcomes.push_back(result);
    }
  }
  return outcomes;
}

void CacheModel::update(const CacheOp& op, uint64_t now) {
  const unsigned set = cacheSet(op.key);
  cleanParity(set, now);  // the update pipeline finds the error itself
  changed_[set] = now;
  log(set).ops.push_back(op);
  collapse(set, now);
}

void CacheModel::erase(unsigned die, unsigned block, uint64_t now) {
  slot_erases_[generationSlot(die, block)].push_back(now);
  std::vector<unsigned> sets;
  for (unsigned zone = 0; zone < 4; ++zone) {
    const unsigned set = cacheSet(cacheKey(die, block, zone));
    if (std::find(sets.begin(), sets.end(), set) == sets.end()) sets.push_back(set);
  }
  for (unsigned set : sets) {
    CacheOp op;
    op.time = now;
    op.erase = true;
    op.die = die;
    op.block = block;
    changed_[set] = now;
    log(set).ops.push_back(op);
    collapse(set, now);
  }
}

void CacheModel::settle() {
  for (auto& entry : sets_) collapse(entry.first, kNever);
}

bool CacheModel::changedSince(unsigned set, uint64_t since) const {
  auto it = changed_.find(set);
  return it != changed_.end() && it->second + landing_window >= since;
}

int CacheModel::failWay(unsigned key, uint64_t now) {
  const unsigned set = cacheSet(key);
  collapse(set, now);
  SetLog& set_log = log(set);
  if (!set_log.ops.empty()) return -1;
  int way = -1;
  for (const CacheSet& state : set_log.base) {
    int found = -1;
    for (unsigned w = 0; w < kCacheWays; ++w) {
      if (state[w].valid && state[w].key == key) found = int(w);
    }
    if (found < 0 || (way >= 0 && found != way)) return -1;
    way = found;
  }
  for (CacheSet& state : set_log.base) state[unsigned(way)].valid = false;
  return way;
}

int CacheModel::poisonWay(unsigned key, uint64_t now) {
  const int way = failWay(key, now);
  if (way >= 0) parity_[cacheSet(key)] = kParityHeld;
  return way;
}

int CacheModel::parityState(unsigned set, uint64_t now) const {
  auto it = parity_.find(set);
  if (it == parity_.end()) return 0;
  if (it->second == kParityHeld) return 1;
  return now <= it->second + landing_window ? 2 : 0;
}

void CacheModel::cleanParity(unsigned set, uint64_t now) {
  auto it = parity_.find(set);
  if (it != parity_.end() && it->second == kParityHeld) it->second = now;
}

RefModel::RefModel() { reset(); }

void RefModel::reset() {
  jobs_.clear();
  drain = DrainSpan();
  cache.reset();
  generation_known_.fill(false);
  count.fill(0);
  hit_or_miss_open = 0;
  parity_events.clear();
  parity_open = 0;
  intake_ = IntakeRegisters();
  intake_pending_.clear();
  intake_history_.assign(1, {0, IntakeRegisters()});
  active_bank = 0;
  bank_history_.assign(1, {0, 0});
  members_.clear();
  member_keys_.clear();
  member_tally = MemberTally();
  interp = InterpTally();
  prediction_clamps = 0;
  prediction_clamps_open = 0;
  packet_ = Packet();
  groups_.clear();
  plane_singles = 0;
  plane_singles_open = 0;
  groups_opened = 0;
  groups_open_slot = 0;
  group_log.clear();
  group_errors.clear();
}

// WORDLINE INTERPOLATION
unsigned IntakeRegisters::zoneOf(unsigned wordline) const {
  if (wordline >= zone[2]) return 3;
  if (wordline >= zone[1]) return 2;
  if (wordline >= zone[0]) return 1;
  return 0;
}

namespace {

int64_t floorDivide(int64_t numerator, int64_t denominator) {
  const int64_t quotient = numerator / denominator;
  return quotient * denominator > numerator ? quotient - 1 : quotient;
}

}  // namespace

Interpolation interpolationOf(const IntakeRegisters& registers, unsigned wordline) {
  Interpolation result;
  const int64_t first[4] = {0, registers.zone[0], registers.zone[1], registers.zone[2]};
  int64_t last[4];
  int64_t centre[4];
  bool empty[4];
  for (unsigned z = 0; z < 4; ++z) {
    last[z] = z < 3 ? first[z + 1] - 1 : int64_t(registers.wl_last);
    empty[z] = last[z] < first[z];
    centre[z] = floorDivide(first[z] + last[z], 2);
  }
  const unsigned z = registers.zoneOf(wordline);
  const int64_t w = wordline;
  result.zone = z;
  if (!registers.interpEnabled() || w == centre[z] || empty[z]) return result;
  auto pairs = [&](int m) { return m >= 0 && m <= 3 && !empty[m] && centre[m] != centre[z]; };

  // own side first, then the other side with the edge bit
  const int own = w < centre[z] ? int(z) - 1 : int(z) + 1;
  const int across = w < centre[z] ? int(z) + 1 : int(z) - 1;
  int n = own;
  if (!pairs(own)) {
    if (!registers.edgeEnabled() || !pairs(across)) return result;
    n = across;
    result.extrapolate = true;
  }
  const int64_t span = centre[n] > centre[z] ? centre[n] - centre[z] : centre[z] - centre[n];
  const int64_t distance = w > centre[z] ? w - centre[z] : centre[z] - w;
  result.neighbour = true;
  result.other = unsigned(n);
  result.weight = unsigned(std::min<int64_t>(15, 16 * distance / span));
  return result;
}

LevelOffsets interpolate(const LevelOffsets& zone, const LevelOffsets& neighbour, unsigned weight, unsigned levels) {
  LevelOffsets result = zone;
  for (unsigned level = 0; level < kQlcLevels; ++level) {
    if (!((levels >> level) & 1)) continue;
    const int64_t product = int64_t(int(neighbour[level]) - int(zone[level])) * int64_t(weight);
    const int64_t magnitude = ((product < 0 ? -product : product) + 8) / 16;
    result[level] = int8_t(int(zone[level]) + int(product < 0 ? -magnitude : magnitude));
  }
  return result;
}

// PREDICTED READS
WideLevels predictLevels(const LevelOffsets& zone, const LevelOffsets& neighbour, unsigned weight, bool extrapolate,
                         unsigned levels) {
  WideLevels result{};
  for (unsigned level = 0; level < kQlcLevels; ++level) {
    result[level] = zone[level];
    if (!((levels >> level) & 1)) continue;
    const int product = (int(neighbour[level]) - int(zone[level])) * int(weight);
    const int magnitude = ((product < 0 ? -product : product) + 8) / 16;
    const int r = product < 0 ? -magnitude : magnitude;
    result[level] = extrapolate ? int(zone[level]) - r : int(zone[level]) + r;
  }
  return result;
}

// TEMPERATURE COMPENSATION
int temperatureTerm(int coefficient, int delta) {
  const int product = coefficient * delta;
  const int magnitude = ((product < 0 ? -product : product) + 32) / 64;
  const int term = product < 0 ? -magnitude : magnitude;
  return std::max(-64, std::min(63, term));
}

WideLevels temperatureTerms(const std::array<int, kQlcLevels>& coefficients, int delta) {
  WideLevels terms{};
  for (unsigned level = 0; level < kQlcLevels; ++level) terms[level] = temperatureTerm(coefficients[level], delta);
  return terms;
}

// Below the minimum reads the minimum, otherwise above the maximum reads the
// maximum, so with the minimum above the maximum a value at or above the
// minimum reads the maximum.
int clampLevel(int value, const LevelMapEntry& map) {
  if (value < map.minimum) return map.minimum;
  if (value > map.maximum) return map.maximum;
  return value;
}

LevelOffsets clampToRange(const WideLevels& values, const std::array<LevelMapEntry, kQlcLevels>& level_map,
                          unsigned levels, bool& clamped) {
  LevelOffsets result{};
  clamped = false;
  for (unsigned level = 0; level < kQlcLevels; ++level) {
    int value = values[level];
    if ((levels >> level) & 1) {
      const LevelMapEntry& map = level_map[level];
      if (value < map.minimum) {
        value = map.minimum;
        clamped = true;
      } else if (value > map.maximum) {
        value = map.maximum;
        clamped = true;
      }
    }
    result[level] = int8_t(value);
  }
  return result;
}

unsigned RefModel::zoneOf(unsigned wordline) const {
  IntakeRegisters registers;
  registers.zone = config.zone;
  return registers.zoneOf(wordline);
}

void RefModel::intakeWrite(uint64_t access_cycle) {
  IntakeRegisters registers;
  registers.zone = config.zone;
  registers.wl_last = config.wl_last;
  registers.interp_cfg = config.interp_cfg;
  registers.temp_cfg = config.temp_cfg;
  registers.die_temp = config.die_temp;
  intake_pending_.push_back({access_cycle + 4, registers});
  intake_history_.push_back({access_cycle + 4, registers});
  // A long run keeps its recent states only. A member whose span reaches before the oldest
  // kept state is left unchecked.
  if (intake_history_.size() > 4096) intake_history_.erase(intake_history_.begin(), intake_history_.begin() + 1024);
}

void RefModel::commitBank(uint64_t cycle) {
  active_bank ^= 1;
  bank_history_.push_back({cycle, active_bank});
  if (bank_history_.size() > 4096) bank_history_.erase(bank_history_.begin(), bank_history_.begin() + 1024);
}

// REGISTERS
bool RefModel::registerRead(uint16_t address, uint32_t& value, bool& slverr) const {
  value = 0;
  slverr = false;
  const bool unmapped =
      (address >= 0x0f4 && address < reg::kDieTemp) || (address > reg::kPlaneCfg && address < reg::kRetry);
  const bool covered = address == reg::kTempCfg || address == reg::kPlaneCfg ||
                       (address >= reg::kDieTemp && address < reg::kDieTempEnd);
  if (unmapped || (covered && (address & 3))) {
    slverr = true;
    return true;
  }
  if (address == reg::kTempCfg) {
    value = config.temp_cfg;
    return true;
  }
  if (address == reg::kPlaneCfg) {
    value = config.plane_cfg;
    return true;
  }
  if (address >= reg::kDieTemp && address < reg::kDieTempEnd) {
    const unsigned first = (address - reg::kDieTemp);
    for (unsigned k = 0; k < 4; ++k) {
      const unsigned die = first + k;
      if (die < config.die_count) value |= uint32_t(uint8_t(config.die_temp[die])) << (8 * k);
    }
    return true;
  }
  return false;
}

bool RefModel::temperatureWrite(uint16_t address, uint32_t data) {
  if (address == reg::kTempCfg) {
    config.temp_cfg = data & reg::kTempCfgFields;
    return true;
  }
  if (address < reg::kDieTemp || address >= reg::kDieTempEnd || (address & 3)) return false;
  // Bytes of dies at or above DIE_COUNT keep reading 0
  const unsigned first = (address - reg::kDieTemp);
  for (unsigned k = 0; k < 4; ++k) {
    const unsigned die = first + k;
    if (die < config.die_count) config.die_temp[die] = int(int8_t(uint8_t(data >> (8 * k))));
  }
  return true;
}

IntakeRegisters RefModel::intakeRegisters(uint64_t cycle) {
  size_t due = 0;
  while (due < intake_pending_.size() && intake_pending_[due].first <= cycle) intake_ = intake_pending_[due++].second;
  intake_pending_.erase(intake_pending_.begin(), intake_pending_.begin() + long(due));
  return intake_;
}

JobModel* RefModel::job(unsigned tag) {
  auto it = jobs_.find(tag);
  return it == jobs_.end() ? nullptr : &it->second;
}

// INTAKE
RefModel::Intake RefModel::request(const Request& request, uint64_t cycle, uint64_t usec) {
  tick(cycle, usec);
  packet_.open = true;
  const Intake result = intake(request, cycle, usec);
  const bool member = result == Intake::kAccepted && groupRead(request.tag, request.last, cycle);
  packet_.last = cycle;
  if (request.last) {
    if (member && packet_.group >= 0) groups_[unsigned(packet_.group)].closing_read = cycle;
    endPacket(cycle, GroupClose::kLast);
  }
  return result;
}

RefModel::Intake RefModel::intake(const Request& request, uint64_t cycle, uint64_t usec) {
  if (request.kind == kKindAbort) {
    JobModel* live_job = job(request.tag);
    if (!live_job) {
      ++count[kCntBadReq];
      return Intake::kBadRequest;
    }
    if (!live_job->abort_seen) {
      live_job->abort_seen = true;
      live_job->abort_cycle = cycle;
    }
    return Intake::kAbort;
  }
  if (request.kind != kKindRead) {
    ++count[kCntBadReq];
    return Intake::kBadRequest;
  }
  if (live(request.tag)) {
    ++count[kCntDupTag];
    return Intake::kDuplicate;
  }
  ++count[kCntRequests];

  const IntakeRegisters registers = intakeRegisters(cycle);
  JobModel j;
  j.request = request;
  j.zone = registers.zoneOf(request.wordline);
  j.interpolation = interpolationOf(registers, request.wordline);
  j.bank = active_bank;
  j.temp_delta = registers.tempDelta(request.die);
  j.term = temperatureTerms(banks[active_bank].temp_coef, j.temp_delta);
  j.accept_cycle = cycle;
  j.accept_usec = usec;
  j.deadline_usec = usec + (request.budget ? request.budget : config.time_budget);
  j.cache_key = cacheKey(request.die, request.block, j.zone);

  const std::vector<CacheLookup> outcomes = cache.lookup(j.cache_key, request.page_type, cycle);
  // The neighbour's set is read in the same cycle. Its open contents pair with every
  // outcome of the zone's set, which only widens what is accepted.
  const Interpolation& interpolation = j.interpolation;
  std::vector<CacheLookup> neighbours;
  const unsigned zone_set = cacheSet(j.cache_key);
  const unsigned neighbour_set = cacheSet(cacheKey(request.die, request.block, interpolation.other));
  const int zone_parity = cache.parityState(zone_set, cycle);
  const int neighbour_parity = interpolation.neighbour ? cache.parityState(neighbour_set, cycle) : 0;
  if (interpolation.neighbour && neighbour_parity != 1) {
    neighbours = cache.lookup(cacheKey(request.die, request.block, interpolation.other), request.page_type, cycle);
  }

  // Parity events of both sets, one count, and the clean-up of one set
  if (zone_parity) {
    parity_events.push_back({request.die, request.block, j.zone, request.tag, false, zone_parity == 1, cycle});
  }
  if (neighbour_parity) {
    parity_events.push_back(
        {request.die, request.block, interpolation.other, request.tag, true, neighbour_parity == 1, cycle});
  }
  if (zone_parity == 1 || neighbour_parity == 1) {
    ++count[kCntParity];
  } else if (zone_parity || neighbour_parity) {
    ++parity_open;
  }
  if (zone_parity) {
    cache.cleanParity(zone_set, cycle);
  } else if (neighbour_parity) {
    cache.cleanParity(neighbour_set, cycle);
  }
  const FirstReads first = addFirstReads(j, outcomes, neighbours, neighbour_parity == 2, registers.minConfidence());
  const bool any_hit = first.any_hit;
  const bool any_miss = first.any_miss;
  const bool any_applied = first.any_applied;
  const bool any_flat = first.any_flat;
  const bool all_moved = first.all_moved;
  const bool any_clamp = first.any_clamp;
  const bool all_clamp = first.all_clamp;
  const bool all_hits_clamp = first.all_hits_clamp;
  if (all_clamp) {
    ++prediction_clamps;
  } else if (any_clamp) {
    ++prediction_clamps_open;
  }
  if (any_hit) {
    ++interp.hits;
    interp.neighbour += interpolation.neighbour ? 1 : 0;
    interp.clamped += all_hits_clamp && !any_miss ? 1 : 0;
    if (any_applied && !any_flat && !any_miss) {
      interp.moved += all_moved ? 1 : 0;
      if (interpolation.extrapolate) {
        ++interp.extrapolated;
        ++(interpolation.other < j.zone ? interp.extrapolated_lower : interp.extrapolated_upper);
      } else {
        ++interp.applied;
        ++(interpolation.other < j.zone ? interp.lower : interp.upper);
      }
    } else if (any_applied) {
      ++interp.open;
    }
  }
  j.lookup_open = any_hit && any_miss;
  if (any_hit && any_miss) {
    ++hit_or_miss_open;
    ++lookups_open;
  } else if (any_hit) {
    ++count[kCntHit];
    ++hit_expected;
  } else {
    ++count[kCntMiss];
  }
  jobs_[request.tag] = j;
  return Intake::kAccepted;
}

// The first reads of a lookup: a ladder for each outcome of the zone's set, and with a
// neighbour one for each outcome of the neighbour's set that qualifies, under the job's bank,
// interpolation and term
RefModel::FirstReads RefModel::addFirstReads(JobModel& j, const std::vector<CacheLookup>& outcomes,
                                              const std::vector<CacheLookup>& neighbours, bool neighbour_open,
                                              unsigned min_confidence) const {
  const Request& request = j.request;
  const Interpolation& interpolation = j.interpolation;
  unsigned levels = 0;
  for (unsigned level : banks[j.bank].pageLevels(request.page_type)) levels |= 1u << level;
  FirstReads tally;
  auto addLadder = [&j](const Ladder& ladder) {
    for (const Ladder& l : j.ladders) {
      if (l.hit == ladder.hit && l.first_offsets == ladder.first_offsets &&
          (!l.hit || (l.hit_offsets == ladder.hit_offsets && l.first_clamp == ladder.first_clamp)))
        return;
    }
    j.ladders.push_back(ladder);
  };
  const std::array<LevelMapEntry, kQlcLevels>& level_map = banks[j.bank].level_map;
  for (const CacheLookup& outcome : outcomes) {
    Ladder ladder;
    ladder.hit = outcome.hit;
    ladder.hit_offsets = outcome.offsets;
    ladder.failing = request.mask;
    ladder.method = kMethodFirst;
    tally.any_hit |= outcome.hit;
    tally.any_miss |= !outcome.hit;

    // flat first read: the entry, or zero on a miss, plus the term on the page's levels
    WideLevels flat_values{};
    for (unsigned level = 0; level < kQlcLevels; ++level) {
      flat_values[level] = outcome.hit ? outcome.offsets[level] : 0;
      if ((levels >> level) & 1) flat_values[level] += j.term[level];
    }
    ladder.first_offsets = clampToRange(flat_values, level_map, levels, ladder.first_clamp);

    bool flat = !outcome.hit || neighbours.empty() || neighbour_open;
    for (const CacheLookup& neighbour : neighbours) {
      const bool qualifies = outcome.hit && neighbour.hit && outcome.confidence >= min_confidence &&
                             neighbour.confidence >= min_confidence;
      if (!qualifies) {
        flat = true;
        continue;
      }
      Ladder moved = ladder;
      moved.interpolated = true;
      moved.extrapolated = interpolation.extrapolate;
      const WideLevels interpolated = predictLevels(outcome.offsets, neighbour.offsets, interpolation.weight,
                                                    interpolation.extrapolate, levels);
      WideLevels target = interpolated;
      for (unsigned level = 0; level < kQlcLevels; ++level) {
        if ((levels >> level) & 1) target[level] += j.term[level];
      }
      moved.first_offsets = clampToRange(target, level_map, levels, moved.first_clamp);
      bool changed = false;
      for (unsigned level = 0; level < kQlcLevels; ++level) changed |= interpolated[level] != outcome.offsets[level];
      tally.all_moved &= changed;
      tally.any_applied = true;
      tally.any_clamp |= moved.first_clamp;
      tally.all_clamp &= moved.first_clamp;
      tally.all_hits_clamp &= moved.first_clamp;
      addLadder(moved);
    }
    if (flat) {
      tally.any_flat |= outcome.hit;
      tally.any_clamp |= ladder.first_clamp;
      tally.all_clamp &= ladder.first_clamp;
      if (outcome.hit) tally.all_hits_clamp &= ladder.first_clamp;
      addLadder(ladder);
    }
  }
  return tally;
}

void RefModel::erase(unsigned die, unsigned block, uint64_t cycle) { cache.erase(die, block, cycle); }

// LADDER
unsigned RefModel::classify(bool pass, unsigned corrected, unsigned ones,
                            bool syndrome_only) const {
  if (ones >= config.erased_ones) return kClassErased;
  if (ones <= config.pi_ones) return kClassInterrupted;
  if (syndrome_only) return pass ? kClassPass : kClassFail;
  if (pass && corrected > config.trust) return kClassUntrusted;
  return pass ? kClassPass : kClassFail;
}

LevelOffsets RefModel::stepOffsets(const Ladder& ladder, const JobModel& j) const {
  LevelOffsets offsets{};
  if (ladder.method == kMethodFirst) {
    offsets = ladder.first_offsets;
  } else if (ladder.method == kMethodDefault) {
    // the job's term, clamped as a predicted read
    bool clamped = false;
    unsigned levels = 0;
    for (unsigned level : banks[j.bank].pageLevels(j.request.page_type)) levels |= 1u << level;
    offsets = clampToRange(j.term, banks[j.bank].level_map, levels, clamped);
  } else if (ladder.method == kMethodValley) {
    offsets = ladder.valley_offsets;
  } else if (ladder.method == kMethodTable) {
    const TableBank& bank = banks[j.bank];
    const LevelOffsets& row = bank.retry[j.request.page_type][ladder.table_step - 1];
    for (unsigned level : bank.pageLevels(j.request.page_type)) {
      const LevelMapEntry& map = bank.level_map[level];
      offsets[level] = int8_t(clampLevel(int(row[level]), map));
    }
  }
  return offsets;
}

bool RefModel::defaultsClamp(const JobModel& j) const {
  unsigned levels = 0;
  for (unsigned level : banks[j.bank].pageLevels(j.request.page_type)) levels |= 1u << level;
  bool clamped = false;
  clampToRange(j.term, banks[j.bank].level_map, levels, clamped);
  return clamped;
}

namespace {

// Offsets as the die receives them through the page type's SET_OFFSETS template. A sign
// and magnitude field saturates its magnitude, so a 7-bit field sends -64 as -63.
LevelOffsets sentOffsets(const TableBank& bank, unsigned page_type, const LevelOffsets& offsets) {
  LevelOffsets sent = offsets;
  for (const Slot& slot : bank.templates[page_type & 3]) {
    if (slot.kind != kSlotLevel || slot.width == 0) continue;
    const unsigned level = slot.value & 15;
    if (level >= kQlcLevels) continue;
    const int value = offsets[level];
    if (slot.sign_magnitude) {
      const int largest = (1 << (slot.width - 1)) - 1;
      const int magnitude = std::min(std::abs(value), largest);
      sent[level] = int8_t(value < 0 ? -magnitude : magnitude);
    } else {
      sent[level] = int8_t(signExtend(uint64_t(value) & ((1u << slot.width) - 1), slot.width));
    }
  }
  return sent;
}

}  // namespace

std::string RefModel::onRead(unsigned tag, const LevelOffsets& die_offsets) {
  JobModel* j = job(tag);
  if (!j) return "READ for a tag that is not live";
  return readStep(*j, die_offsets);
}

std::string RefModel::readStep(JobModel& job, const LevelOffsets& die_offsets) {
  JobModel* j = &job;
  const TableBank& bank = banks[j->bank];
  const std::vector<unsigned> levels = bank.pageLevels(j->request.page_type);
  std::vector<Ladder> kept;
  std::string why;
  bool front = true;
  for (Ladder ladder : j->ladders) {
    const bool first_ladder = front;
    front = false;
    if (ladder.terminal) {
      if (why.empty())
        why = "READ after the ladder ended (" + std::string(statusName(ladder.status)) + ")";
      continue;
    }
    if (ladder.read_seen) {
      if (why.empty()) why = "second READ in one step";
      continue;
    }
    const LevelOffsets step = stepOffsets(ladder, *j);
    const LevelOffsets expected = sentOffsets(bank, j->request.page_type, step);
    bool same = true;
    for (unsigned level : levels) same &= expected[level] == die_offsets[level];
    if (!same) {
      if (why.empty()) {
        why = "READ at" + offsetsText(die_offsets, levels) + ", step expects" +
              offsetsText(expected, levels);
      }
      continue;
    }
    ladder.read_seen = true;
    ++ladder.reads;
    if (ladder.in_valley && ladder.final_read && !ladder.repeat) ladder.passed_before_final = ladder.failing == 0;
    if (first_ladder && !j->member && ladder.in_valley && ladder.final_read && !ladder.estimate_logged) {
      valley_estimates.push_back({j->request, die_offsets, ladder.fallback, ladder.estimate_earlier,
                                  ladder.passed_before_final, ladder.after_pass});
      ladder.estimate_logged = true;
    }
    ladder.ran_method = ladder.method;
    ladder.ran_table_step = ladder.table_step;
    if (ladder.method == kMethodValley) ladder.clamp |= ladder.step_clamp;
    if (ladder.method == kMethodTable) {
      const LevelOffsets& row = bank.retry[j->request.page_type][ladder.table_step - 1];
      // the legal range clamps, not the template's field
      for (unsigned level : levels) ladder.clamp |= row[level] != step[level];
    }
    kept.push_back(ladder);
  }
  if (kept.empty()) return why;
  j->ladders = kept;
  return "";
}

std::string RefModel::onDataOut(unsigned tag, unsigned mask, unsigned syndrome_mask,
                                unsigned step) {
  JobModel* j = job(tag);
  if (!j) return "DATA_OUT for a tag that is not live";
  return dataOutStep(*j, mask, syndrome_mask, step);
}

std::string RefModel::dataOutStep(JobModel& job, unsigned mask, unsigned syndrome_mask, unsigned step) {
  JobModel* j = &job;
  if (int(step) <= j->last_step_number) {
    std::ostringstream text;
    text << "step number " << step << " does not advance past " << j->last_step_number;
    return text.str();
  }
  j->last_step_number = int(step);
  std::vector<Ladder> kept;
  std::string why;
  for (Ladder ladder : j->ladders) {
    if (!ladder.read_seen || ladder.data_out_seen) {
      if (why.empty()) why = "DATA_OUT without its READ";
      continue;
    }
    const unsigned expected_syndrome = ladder.syndromeMask();
    if (mask != ladder.failing || syndrome_mask != expected_syndrome) {
      if (why.empty()) {
        std::ostringstream text;
        text << "DATA_OUT masks " << mask << "/" << syndrome_mask << ", expected " << ladder.failing
             << "/" << expected_syndrome;
        why = text.str();
      }
      continue;
    }
    ladder.data_out_seen = true;
    ladder.step_mask = mask | syndrome_mask;
    ladder.resolved = 0;
    ladder.erased = false;
    ladder.interrupted = false;
    kept.push_back(ladder);
  }
  if (kept.empty()) return why;
  j->ladders = kept;
  return "";
}

std::string RefModel::expectedDataOut(unsigned tag) const {
  auto it = jobs_.find(tag);
  if (it == jobs_.end()) return "none";
  std::ostringstream text;
  for (const Ladder& l : it->second.ladders) {
    text << "[method " << l.method << " table " << l.table_step << " failing " << l.failing
         << " passed " << l.passed << "]";
  }
  return text.str();
}

void RefModel::onDecode(unsigned tag, unsigned codeword, unsigned decode_class) {
  JobModel* j = job(tag);
  if (j) decodeStep(*j, codeword, decode_class);
}

void RefModel::decodeStep(JobModel& job, unsigned codeword, unsigned decode_class) {
  JobModel* j = &job;
  const unsigned bit = 1u << codeword;
  for (Ladder& ladder : j->ladders) {
    if (!ladder.data_out_seen || !(ladder.step_mask & bit) || (ladder.resolved & bit)) continue;
    ladder.resolved |= bit;
    // An erased or program-interrupted result ends the job also from a syndrome-only decode,
    // which is the only kind left once every codeword has passed
    if (decode_class == kClassErased) ladder.erased = true;
    if (decode_class == kClassInterrupted) ladder.interrupted = true;
    if (ladder.failing & bit) {
      if (decode_class == kClassPass) ladder.passed |= bit;
      if (decode_class == kClassUntrusted) ladder.untrusted = true;
    }
    if (ladder.resolved == ladder.step_mask) advance(ladder, *j);
  }
}

void RefModel::onTaint(unsigned tag, bool op_sent) {
  JobModel* j = job(tag);
  if (j) taintStep(*j, op_sent);
}

void RefModel::onStepOp(unsigned tag) {
  JobModel* j = job(tag);
  if (!j) return;
  for (Ladder& ladder : j->ladders) ladder.step_op_sent |= !ladder.terminal;
}

void RefModel::onOpFault(unsigned tag) {
  JobModel* j = job(tag);
  if (!j) return;
  for (Ladder& ladder : j->ladders) {
    if (ladder.fault_seen) continue;
    ladder.fault_seen = true;
    ladder.passed_at_fault = ladder.passedSearch();
    // The faulted op went out, so its step counts as a read even when its READ did not
    ladder.reads_at_fault = ladder.reads + (ladder.read_seen ? 0 : 1);
    ladder.clamp_at_fault = ladder.clamp;
    ladder.clamp_open_at_fault = !ladder.read_seen && ladder.method == kMethodValley && ladder.step_clamp;
  }
}

void RefModel::taintStep(JobModel& job, bool op_sent) {
  JobModel* j = &job;
  for (Ladder& ladder : j->ladders) {
    if (ladder.terminal) continue;
    if (op_sent && !ladder.read_seen) ++ladder.reads;
    ladder.step_op_sent = false;
    ladder.read_seen = false;
    ladder.data_out_seen = false;
    ladder.step_mask = 0;
    ladder.resolved = 0;
    ladder.metric_have = 0;
  }
}

namespace {

// Integer division rounded to nearest, halves away from zero
int64_t roundDivide(int64_t numerator, int64_t denominator) {
  if (denominator < 0) {
    numerator = -numerator;
    denominator = -denominator;
  }
  const int64_t magnitude = ((numerator < 0 ? -numerator : numerator) * 2 + denominator) / (2 * denominator);
  return numerator < 0 ? -magnitude : magnitude;
}

}  // namespace

void RefModel::onDecodeMetrics(unsigned tag, unsigned codeword, unsigned syndrome, unsigned ones) {
  JobModel* j = job(tag);
  if (j) decodeMetricsStep(*j, codeword, syndrome, ones);
}

void RefModel::decodeMetricsStep(JobModel& job, unsigned codeword, unsigned syndrome, unsigned ones) {
  JobModel* j = &job;
  const unsigned bit = 1u << codeword;
  for (Ladder& ladder : j->ladders) {
    if (!ladder.data_out_seen || !(ladder.step_mask & bit) || (ladder.resolved & bit)) continue;
    ladder.syndrome[codeword] = std::min(syndrome, 8191u);
    ladder.ones[codeword] = std::min(ones, 65535u);
    ladder.metric_have |= bit;
  }
}

// Offsets of the point t16 / 16 from an origin: one rounding of the product at 7 fraction
// bits, then the legal range
void RefModel::valleyOffsets(Ladder& ladder, const JobModel& j, const LevelOffsets& origin, int t16) {
  const TableBank& bank = banks[j.bank];
  LevelOffsets offsets = origin;
  ladder.step_clamp = false;
  for (unsigned level : bank.pageLevels(j.request.page_type)) {
    const LevelMapEntry& map = bank.level_map[level];
    int value = int(origin[level]) + int(roundDivide(int64_t(t16) * map.weight, 128));
    if (value < map.minimum || value > map.maximum) {
      value = clampLevel(value, map);
      ladder.step_clamp = true;
    }
    offsets[level] = int8_t(value);
  }
  ladder.valley_offsets = offsets;
}

namespace {

// Lowest metric from record first on, the earliest on a tie, or record first when none has one
size_t lowestRecord(const std::vector<Ladder::StepRecord>& records, size_t first) {
  size_t best = records.size();
  for (size_t n = first; n < records.size(); ++n) {
    if (!records[n].complete) continue;
    if (best == records.size() || records[n].metric < records[best].metric) best = n;
  }
  return best == records.size() ? first : best;
}

bool samePageLevels(const std::vector<unsigned>& levels, const LevelOffsets& a, const LevelOffsets& b) {
  for (unsigned level : levels) {
    if (a[level] != b[level]) return false;
  }
  return true;
}

}  // namespace

bool RefModel::startValley(Ladder& ladder, const JobModel& j, bool count) {
  if (ladder.records.empty()) return false;
  ladder.in_valley = true;
  ladder.final_read = false;
  ladder.repeat = false;
  ladder.estimate_earlier = false;
  ladder.estimate_logged = false;
  ladder.valley_probes = config.valleyProbes();
  ladder.valley_spacing = config.valleySpacing();
  ladder.steer_reads = config.valleySteerReads();
  ladder.first_jump = config.valleyFirstJump();
  ladder.largest_jump = config.valleyLargestJump();
  ladder.saturated_at = uint64_t(config.valley_sat & 0xffffu) * unsigned(__builtin_popcount(ladder.fixed));
  if (count) ++valley.searches;

  // A ladder saturated at every step with a metric starts at its last table step, and the
  // running minimum restarts there
  const size_t lowest = lowestRecord(ladder.records, 0);
  const Ladder::StepRecord& last = ladder.records.back();
  const bool all_saturated = ladder.records[lowest].complete && ladder.records[lowest].metric >= ladder.saturated_at;
  size_t origin = lowest;
  ladder.minimum_from = 0;
  if (last.table && last.complete && all_saturated) {
    origin = ladder.records.size() - 1;
    ladder.minimum_from = origin;
    if (count) {
      ++valley.start_last;
      ++valley.start_last_page[j.request.page_type & 3];
      valley.start_last_moved += lowest != origin ? 1 : 0;
    }
  }
  const Ladder::StepRecord& start = ladder.records[origin];
  ladder.steer_origin = start.offsets;
  ladder.line.assign(1, {0, origin});
  const bool saturated = start.complete && start.metric >= ladder.saturated_at;
  if (count && std::getenv("RRM_VALLEY_DEBUG")) {
    std::fprintf(stderr, "tag %u valley start: origin %zu metric %llu disparity %lld%s\n", j.request.tag, origin,
                 (unsigned long long)start.metric, (long long)start.disparity, start.complete ? "" : " (no metric)");
  }
  if (ladder.steer_reads == 0 || !start.complete || !saturated || start.disparity == 0) {
    return startFit(ladder, j, count);
  }
  ladder.steering = true;
  if (count) {
    ++valley.steered;
    ++valley.first_jumps;
  }
  const int move = 16 * std::min(ladder.first_jump, ladder.largest_jump) * ladder.valley_spacing;
  return proposeSteering(ladder, j, start.disparity > 0 ? move : -move, count);
}

// The next steering read at t16, or the fit when the move changes no level
bool RefModel::proposeSteering(Ladder& ladder, const JobModel& j, int t16, bool count) {
  const std::vector<unsigned> levels = banks[j.bank].pageLevels(j.request.page_type);
  const LevelOffsets& newest = ladder.records[ladder.line.back().record].offsets;
  valleyOffsets(ladder, j, ladder.steer_origin, t16);
  if (samePageLevels(levels, ladder.valley_offsets, newest)) {
    if (count) ++valley.end_no_change;
    ladder.steering = false;
    return startFit(ladder, j, count);
  }
  ladder.method = kMethodValley;
  ladder.steer_t16 = t16;
  if (count) {
    ++valley.steering_reads;
    valley.clamped += ladder.step_clamp ? 1 : 0;
  }
  if (count && std::getenv("RRM_VALLEY_DEBUG")) std::fprintf(stderr, "tag %u steer t16 %d\n", j.request.tag, t16);
  return true;
}

// After steering read k has reported: the end conditions, then the secant, the guard jump
// and the bracket
bool RefModel::nextSteeringRead(Ladder& ladder, const JobModel& j, bool count) {
  const Ladder::StepRecord& read = ladder.records.back();
  ladder.line.push_back({ladder.steer_t16, ladder.records.size() - 1});
  const unsigned k = unsigned(ladder.line.size() - 1);

  int positive = -1;
  int negative = -1;
  for (size_t n = 0; n < ladder.line.size(); ++n) {
    const Ladder::StepRecord& r = ladder.records[ladder.line[n].record];
    if (!r.complete) continue;
    if (r.disparity > 0) positive = int(n);
    if (r.disparity < 0) negative = int(n);
  }
  const bool bracket = positive >= 0 && negative >= 0;
  const int low = bracket ? std::min(ladder.line[positive].t16, ladder.line[negative].t16) : 0;
  const int high = bracket ? std::max(ladder.line[positive].t16, ladder.line[negative].t16) : 0;

  unsigned* end = nullptr;
  if (!read.complete) {
    end = &valley.end_no_metric;
  } else if (read.metric < ladder.saturated_at) {
    end = &valley.end_below;
  } else if (read.disparity == 0) {
    end = &valley.end_balanced;
  } else if (k == ladder.steer_reads) {
    end = &valley.end_reads;
  } else if (bracket && high - low <= 1) {
    end = &valley.end_bracket;
  }
  if (end) {
    if (count) ++*end;
    ladder.steering = false;
    return startFit(ladder, j, count);
  }

  const Ladder::StepRecord& before = ladder.records[ladder.line[k - 1].record];
  const int64_t t = ladder.line[k].t16;
  const int64_t delta = t - ladder.line[k - 1].t16;
  const int64_t d = read.disparity;
  const int64_t change = d - before.disparity;
  const int64_t largest = 16 * int64_t(ladder.largest_jump) * ladder.valley_spacing;
  int64_t candidate = 0;
  if (change == 0 || std::llabs(d * delta) >= largest * std::llabs(change)) {
    candidate = d > 0 ? t + largest : t - largest;
    if (count) ++valley.guard_jumps;
  } else {
    candidate = t - roundDivide(d * delta, change);
    if (count) ++valley.secants;
  }
  if (bracket && (candidate <= low || candidate >= high)) {
    const int64_t sum = int64_t(low) + int64_t(high);
    candidate = sum >= 0 ? sum / 2 : -((-sum + 1) / 2);
    if (count) ++valley.bracketed;
  }
  return proposeSteering(ladder, j, int(candidate), count);
}

// The fit's base is the running minimum when steering ends, and its first probe goes to
// the side of the lower flanking point of the steering line
bool RefModel::startFit(Ladder& ladder, const JobModel& j, bool count) {
  ladder.steering = false;
  const size_t base = lowestRecord(ladder.records, ladder.minimum_from);
  const Ladder::StepRecord& b = ladder.records[base];
  ladder.base_offsets = b.offsets;
  ladder.samples.assign(1, {0, b.complete, b.metric, b.offsets});
  ladder.probes_done = 0;

  int base_t16 = 0;
  for (const Ladder::LinePoint& p : ladder.line) {
    if (p.record == base) base_t16 = p.t16;
  }
  const Ladder::StepRecord* lower = nullptr;
  const Ladder::StepRecord* upper = nullptr;
  int lower_t16 = 0;
  int upper_t16 = 0;
  for (const Ladder::LinePoint& p : ladder.line) {
    const Ladder::StepRecord& r = ladder.records[p.record];
    if (!r.complete || p.record == base) continue;
    if (p.t16 < base_t16 && (!lower || p.t16 > lower_t16)) {
      lower = &r;
      lower_t16 = p.t16;
    }
    if (p.t16 > base_t16 && (!upper || p.t16 < upper_t16)) {
      upper = &r;
      upper_t16 = p.t16;
    }
  }
  bool by_flank = true;
  if (lower && upper && lower->metric != upper->metric) {
    ladder.first_side = lower->metric < upper->metric ? -1 : 1;
  } else if (lower && !upper) {
    ladder.first_side = -1;
  } else if (upper && !lower) {
    ladder.first_side = 1;
  } else {
    by_flank = false;
    ladder.first_side = b.complete && b.disparity > 0 ? 1 : -1;
  }
  if (count) {
    ++(ladder.first_side > 0 ? valley.first_up : valley.first_down);
    ++(by_flank ? valley.first_by_flank : valley.first_by_disparity);
  }
  if (count && std::getenv("RRM_VALLEY_DEBUG")) {
    std::fprintf(stderr, "tag %u fit base record %zu metric %llu t16 %d side %d records", j.request.tag, base,
                 (unsigned long long)b.metric, base_t16, ladder.first_side);
    for (const Ladder::StepRecord& r : ladder.records)
      std::fprintf(stderr, " %llu/%lld%s", (unsigned long long)r.metric, (long long)r.disparity, r.complete ? "" : "?");
    std::fprintf(stderr, "\n");
  }
  return nextProbe(ladder, j, count);
}

// Chooses the next probe, or the read at the estimate
bool RefModel::nextProbe(Ladder& ladder, const JobModel& j, bool count) {
  const std::vector<Ladder::Probe>& samples = ladder.samples;
  size_t centre = 0;
  bool have_centre = false;
  for (size_t n = 0; n < samples.size(); ++n) {
    if (!samples[n].has_metric) continue;
    if (!have_centre || samples[n].metric < samples[centre].metric) {
      centre = n;
      have_centre = true;
    }
  }
  const int c = samples[centre].position;
  const Ladder::Probe* minus = nullptr;
  const Ladder::Probe* plus = nullptr;
  for (const Ladder::Probe& sample : samples) {
    if (sample.position == c - 1) minus = &sample;
    if (sample.position == c + 1) plus = &sample;
  }
  ladder.method = kMethodValley;
  const int s = ladder.valley_spacing;
  if ((!minus || !plus) && ladder.probes_done < ladder.valley_probes) {
    ladder.probe_position = !minus && !plus ? c + ladder.first_side : (!minus ? c - 1 : c + 1);
    ladder.final_read = false;
    valleyOffsets(ladder, j, ladder.base_offsets, 16 * s * ladder.probe_position);
    if (count) {
      ++valley.probes;
      valley.clamped += ladder.step_clamp ? 1 : 0;
    }
    if (count && std::getenv("RRM_VALLEY_DEBUG")) {
      std::fprintf(stderr, "tag %u probe p %d samples", j.request.tag, ladder.probe_position);
      for (const Ladder::Probe& sample : samples)
        std::fprintf(stderr, " %d:%llu%s", sample.position, (unsigned long long)sample.metric, sample.has_metric ? "" : "?");
      std::fprintf(stderr, "\n");
    }
    return true;
  }

  // Fit, or the running minimum of the whole job
  const bool neighbours = minus && plus && minus->has_metric && plus->has_metric && have_centre;
  const int64_t curvature =
      neighbours ? int64_t(minus->metric) - 2 * int64_t(samples[centre].metric) + int64_t(plus->metric) : 0;
  const TableBank& bank = banks[j.bank];
  const std::vector<unsigned> levels = bank.pageLevels(j.request.page_type);
  const size_t best = lowestRecord(ladder.records, ladder.minimum_from);
  bool fallback = true;
  if (neighbours && curvature > 0) {
    // Round the whole of t* once, not just the correction term
    const int64_t t16 = roundDivide(
        16 * int64_t(s) * (2 * int64_t(c) * curvature + int64_t(minus->metric) - int64_t(plus->metric)), 2 * curvature);
    if (count && std::getenv("RRM_VALLEY_DEBUG")) std::fprintf(stderr, "tag %u estimate t16 %lld\n", j.request.tag, (long long)t16);
    valleyOffsets(ladder, j, ladder.base_offsets, int(t16));
    fallback = false;
  } else {
    valleyOffsets(ladder, j, ladder.records[best].offsets, 0);
  }
  if (count) {
    ++valley.fits;
    valley.concave += fallback && neighbours ? 1 : 0;
    valley.missing += fallback && !neighbours ? 1 : 0;
  }
  ladder.final_read = true;
  ladder.fallback = fallback;

  // An estimate at the base, a probe or the running minimum is read all the same
  bool earlier = samePageLevels(levels, ladder.valley_offsets, ladder.records[best].offsets);
  for (const Ladder::Probe& sample : samples) earlier |= samePageLevels(levels, ladder.valley_offsets, sample.offsets);
  ladder.estimate_earlier = earlier;
  if (count) {
    valley.at_earlier += earlier ? 1 : 0;
    valley.clamped += ladder.step_clamp ? 1 : 0;
  }
  return true;
}

void RefModel::advance(Ladder& ladder, const JobModel& j) {
  const bool count = !j.member && !j.ladders.empty() && &ladder == &j.ladders.front();
  const bool first_step = !ladder.failed_once;
  const unsigned failing_before = ladder.failing;
  ladder.failing &= ~ladder.passed;
  ladder.read_seen = false;
  ladder.data_out_seen = false;
  ladder.step_op_sent = false;
  if (ladder.erased || ladder.interrupted) {
    ladder.terminal = true;
    ladder.status = ladder.erased ? kErased : kProgramInterrupted;
    return;
  }

  // Metric record of the step, from the first failed read on
  if (first_step) ladder.fixed = ladder.failing;
  if (ladder.fixed) {
    Ladder::StepRecord record;
    record.offsets = stepOffsets(ladder, j);
    record.complete = (ladder.metric_have & ladder.fixed) == ladder.fixed;
    record.table = ladder.method == kMethodTable;
    record.decoded = ladder.metric_have;
    record.syndrome = ladder.syndrome;
    record.ones = ladder.ones;
    for (unsigned cw = 0; cw < kCodewordsPerPage; ++cw) {
      if (!((ladder.fixed >> cw) & 1)) continue;
      record.metric += ladder.syndrome[cw];
      if ((ladder.metric_have >> cw) & 1) {
        record.disparity += int64_t(ladder.ones[cw]) - int64_t(codeword_bits / 2);
      }
    }
    // A codeword of the fixed set whose decode timed out leaves the step without a
    // metric, and the block then records the largest metric of the field.
    if (!record.complete) {
      record.metric = kMetricMissing;
      record.disparity = 0;
    }
    if (count && ladder.in_valley && !record.complete) ++valley.timeouts;
    ladder.records.push_back(record);
    if (ladder.in_valley && !ladder.final_read && !ladder.steering) {
      ladder.samples.push_back({ladder.probe_position, record.complete, record.metric, record.offsets});
      ++ladder.probes_done;
    }
  }
  ladder.metric_have = 0;

  if (count && ladder.in_valley && ladder.steering && (failing_before & ladder.passed)) ++valley.pass_steering;
  const bool valley_on = valley_built && config.valleyEnabled();
  if (ladder.failing == 0) {
    if (failing_before) ladder.passed_usec = now_usec_;
    if (count && ladder.in_valley && failing_before) {
      ++(ladder.repeat       ? valley.pass_repeat
         : ladder.final_read ? valley.pass_final
         : ladder.steering   ? valley.pass_steering_last
                             : valley.pass_probe);
    }
    // A pass at the defaults or a table step goes on to the search, and a pass in the search
    // goes on to its estimate
    const bool at_defaults = ladder.method == kMethodDefault;
    const bool enter = !ladder.in_valley && valley_on && (at_defaults || ladder.method == kMethodTable);
    if (enter && startValley(ladder, j, count)) {
      ladder.after_pass = true;
      if (count) {
        ++valley.after_pass;
        valley.after_defaults += at_defaults ? 1 : 0;
      }
      return;
    }
    if (ladder.in_valley && !ladder.final_read) {
      if (ladder.steering) {
        nextSteeringRead(ladder, j, count);
      } else {
        nextProbe(ladder, j, count);
      }
      return;
    }
    ladder.terminal = true;
    ladder.status = kOk;
    ladder.pass_offsets = stepOffsets(ladder, j);
    if (count && ladder.in_valley && ladder.passed_before_final) ++valley.passed_complete;
    return;
  }
  ladder.failed_once = true;
  if (ladder.in_valley && ladder.final_read && !ladder.repeat) {
    // The repeat reads the estimate's offsets as they were clamped
    ladder.repeat = true;
    if (count) ++valley.repeats;
    return;
  }
  if (ladder.in_valley) {
    const bool more = ladder.final_read ? false
                      : ladder.steering ? nextSteeringRead(ladder, j, count)
                                        : nextProbe(ladder, j, count);
    if (!more) {
      ladder.terminal = true;
      ladder.status = kUncorrectable;
    }
    return;
  }
  const TableBank& bank = banks[j.bank];
  const unsigned steps = std::min(bank.length[j.request.page_type], config.step_budget);
  bool table_done = false;
  if (ladder.method == kMethodFirst && ladder.hit) {
    ladder.method = kMethodDefault;
  } else if (ladder.method == kMethodFirst || ladder.method == kMethodDefault) {
    if (steps >= 1) {
      ladder.method = kMethodTable;
      ladder.table_step = 1;
    } else {
      table_done = true;
    }
  } else if (ladder.method == kMethodTable && ladder.table_step < steps) {
    ++ladder.table_step;
  } else {
    table_done = true;
  }
  if (table_done && !(valley_on && startValley(ladder, j, count))) {
    ladder.terminal = true;
    ladder.status = kUncorrectable;
  }
}

// XOR MEMBER READS
namespace {

// Values of a history in force at some cycle from `from` to `to`. Empty when the history no
// longer reaches back to `from`.
template <typename T>
std::vector<T> inForce(const std::vector<std::pair<uint64_t, T>>& history, uint64_t from, uint64_t to) {
  std::vector<T> values;
  size_t first = history.size();
  for (size_t i = 0; i < history.size() && history[i].first <= from; ++i) first = i;
  for (size_t i = first; i < history.size() && history[i].first <= to; ++i) values.push_back(history[i].second);
  return values;
}

}  // namespace

bool RefModel::memberRequest(unsigned context, const Request& request, uint64_t from, uint64_t to) {
  members_.erase(context);
  ++member_tally.members;
  const std::vector<IntakeRegisters> states = inForce(intake_history_, from, to);
  // A commit in the cycles about the span may have reached the member's intake
  std::vector<unsigned> bank_list;
  for (unsigned bank : inForce(bank_history_, from > 2 ? from - 2 : 0, to + 2)) {
    if (std::find(bank_list.begin(), bank_list.end(), bank) == bank_list.end()) bank_list.push_back(bank);
  }
  MemberRead read;
  bool open = states.empty() || bank_list.empty();
  std::vector<unsigned> keys;
  for (const IntakeRegisters& registers : states) {
    for (unsigned bank : bank_list) {
      JobModel j;
      j.member = true;
      j.request = request;
      j.zone = registers.zoneOf(request.wordline);
      j.interpolation = interpolationOf(registers, request.wordline);
      j.bank = bank;
      j.temp_delta = registers.tempDelta(request.die);
      j.term = temperatureTerms(banks[bank].temp_coef, j.temp_delta);
      j.accept_cycle = to;
      j.cache_key = cacheKey(request.die, request.block, j.zone);
      keys.push_back(j.cache_key);
      open |= cache.changedSince(cacheSet(j.cache_key), from) || member_keys_.count(j.cache_key) != 0;
      const std::vector<CacheLookup> outcomes = cache.lookup(j.cache_key, request.page_type, to);
      std::vector<CacheLookup> neighbours;
      int neighbour_parity = 0;
      if (j.interpolation.neighbour) {
        const unsigned key = cacheKey(request.die, request.block, j.interpolation.other);
        open |= cache.changedSince(cacheSet(key), from) || member_keys_.count(key) != 0;
        neighbour_parity = cache.parityState(cacheSet(key), to);
        if (neighbour_parity != 1) neighbours = cache.lookup(key, request.page_type, to);
      }
      addFirstReads(j, outcomes, neighbours, neighbour_parity == 2, registers.minConfidence());
      read.candidates.push_back(j);
    }
  }
  member_keys_.insert(keys.begin(), keys.end());
  if (open) return false;
  members_[context] = read;
  ++member_tally.modelled;
  return true;
}

std::string RefModel::onMemberRead(unsigned context, const LevelOffsets& die_offsets) {
  auto it = members_.find(context);
  if (it == members_.end()) return "";
  std::vector<JobModel> kept;
  std::string why;
  for (JobModel j : it->second.candidates) {
    const std::string mismatch = readStep(j, die_offsets);
    if (mismatch.empty()) {
      kept.push_back(j);
    } else if (why.empty()) {
      std::ostringstream text;
      text << mismatch << " (bank " << j.bank << ", zone " << j.zone << ", T_die - T_ref " << j.temp_delta
           << ", term";
      for (unsigned level : banks[j.bank].pageLevels(j.request.page_type)) text << " L" << level << "=" << j.term[level];
      text << ", ladders " << j.ladders.size() << (j.ladders.empty() || !j.ladders.front().hit ? ", miss" : ", hit")
           << ")";
      why = text.str();
    }
  }
  if (kept.empty()) {
    members_.erase(it);
    return why;
  }
  it->second.candidates = kept;
  const JobModel& j = kept.front();
  const Ladder& l = j.ladders.front();
  if (l.ran_method == kMethodFirst) {
    ++member_tally.first_reads;
    member_tally.hits += l.hit ? 1 : 0;
    member_tally.clamped += l.first_clamp ? 1 : 0;
    bool term = false;
    for (unsigned level : banks[j.bank].pageLevels(j.request.page_type)) term |= j.term[level] != 0;
    member_tally.compensated += term ? 1 : 0;
  } else {
    ++member_tally.later_reads;
  }
  return "";
}

std::string RefModel::onMemberDataOut(unsigned context, unsigned mask, unsigned syndrome_mask, unsigned step) {
  auto it = members_.find(context);
  if (it == members_.end()) return "";
  MemberRead& read = it->second;
  // The member's codewords are its owner's failing ones, which its first DATA_OUT names
  if (!read.mask_known && syndrome_mask == 0) {
    for (JobModel& j : read.candidates) {
      j.request.mask = mask;
      for (Ladder& l : j.ladders) {
        if (!l.failed_once) l.failing = mask;
      }
    }
    read.mask_known = true;
  }
  std::vector<JobModel> kept;
  std::string why;
  for (JobModel j : read.candidates) {
    const std::string mismatch = dataOutStep(j, mask, syndrome_mask, step);
    if (mismatch.empty()) {
      kept.push_back(j);
    } else if (why.empty()) {
      why = mismatch;
    }
  }
  if (kept.empty()) {
    members_.erase(it);
    return why;
  }
  read.candidates = kept;
  return "";
}

void RefModel::onMemberDecodeMetrics(unsigned context, unsigned codeword, unsigned syndrome, unsigned ones) {
  auto it = members_.find(context);
  if (it == members_.end()) return;
  for (JobModel& j : it->second.candidates) decodeMetricsStep(j, codeword, syndrome, ones);
}

void RefModel::onMemberDecode(unsigned context, unsigned codeword, unsigned decode_class) {
  auto it = members_.find(context);
  if (it == members_.end()) return;
  for (JobModel& j : it->second.candidates) decodeStep(j, codeword, decode_class);
}

void RefModel::onMemberTaint(unsigned context, bool op_sent) {
  auto it = members_.find(context);
  if (it == members_.end()) return;
  for (JobModel& j : it->second.candidates) taintStep(j, op_sent);
}

// COMPLETION
bool RefModel::ladderMatches(const Ladder& l, const Completion& c, std::string& why) const {
  std::ostringstream text;
  if (!l.terminal) {
    text << "ladder still running (method " << l.method << ", table step " << l.table_step
         << ", failing " << l.failing << ")";
  } else if (c.status != l.status) {
    text << "status " << statusName(c.status) << ", expected " << statusName(l.status);
  } else if (c.pass != l.passed) {
    text << "pass mask " << c.pass << ", expected " << l.passed;
  } else if (c.method != l.method) {
    text << "method " << c.method << ", expected " << l.method;
  } else if (c.hit != l.hit) {
    text << "hit " << c.hit << ", expected " << l.hit;
  } else if (c.clamp != l.clamp) {
    text << "clamp " << c.clamp << ", expected " << l.clamp;
  } else if (c.untrusted != l.untrusted) {
    text << "untrusted " << c.untrusted << ", expected " << l.untrusted;
  } else if (c.reads != l.reads) {
    text << "read count " << c.reads << ", expected " << l.reads;
  } else if (c.table_step != l.table_step) {
    text << "table step " << c.table_step << ", expected " << l.table_step;
  } else {
    return true;
  }
  if (why.empty()) why = text.str();
  return false;
}

// A search whose codewords have all passed ends OK, with method 3 and no update, on an op
// fault of one of its steps, on the deadline, or when its die goes out of service
bool RefModel::earlyEndMatches(const Ladder& l, const JobModel& j, const Completion& c, uint64_t usec,
                               std::string& why) const {
  std::ostringstream text;
  const bool faulted = j.op_fault || j.op_error;
  unsigned reads = 0;
  bool clamp = false;
  bool clamp_open = false;
  bool method = c.method == kMethodValley;
  if (faulted) {
    if (!l.passed_at_fault) {
      if (why.empty()) why = std::string("completed OK after an op fault of its own, before every codeword passed");
      return false;
    }
    reads = l.reads_at_fault;
    clamp = l.clamp_at_fault;
    clamp_open = l.clamp_open_at_fault;
  } else {
    if (!l.passedSearch()) {
      if (why.empty()) {
        text << "ladder still running (method " << l.method << ", table step " << l.table_step << ", failing "
             << l.failing << ")";
        why = text.str();
      }
      return false;
    }
    if (usec + 2 < j.deadline_usec && !j.die_fault) {
      if (why.empty()) why = "search ended before its estimate with no op fault, no deadline and its die in service";
      return false;
    }
    reads = l.reads + (l.step_op_sent && !l.read_seen ? 1 : 0);
    clamp = l.clamp;
    clamp_open = !l.read_seen && l.method == kMethodValley && l.step_clamp;
    // Before any valley step of the search has read, the last step that ran may be the one
    // that passed
    method |= l.ran_method != kMethodValley && c.method == l.ran_method && c.table_step == l.ran_table_step;
  }
  if (c.pass != j.request.mask) {
    text << "pass mask " << c.pass << ", expected every codeword " << j.request.mask;
  } else if (!method) {
    text << "method " << c.method << ", expected " << kMethodValley;
  } else if (c.hit != l.hit) {
    text << "hit " << c.hit << ", expected " << l.hit;
  } else if (c.clamp != clamp && !(clamp_open && c.clamp)) {
    text << "clamp " << c.clamp << ", expected " << clamp;
  } else if (c.untrusted != l.untrusted) {
    text << "untrusted " << c.untrusted << ", expected " << l.untrusted;
  } else if (c.reads != reads) {
    text << "read count " << c.reads << ", expected " << reads;
  } else if (c.table_step != l.table_step) {
    text << "table step " << c.table_step << ", expected " << l.table_step;
  } else {
    return true;
  }
  if (why.empty()) why = text.str() + " (search ended early after every codeword passed)";
  return false;
}

// Whether a job that completed with a fault or deadline status had to complete OK, because
// its search had every codeword passed before the fault or the deadline
bool RefModel::mustPass(const JobModel& j, unsigned status) const {
  if (j.ladders.empty()) return false;
  const bool faulted = j.op_fault || j.op_error;
  for (const Ladder& l : j.ladders) {
    if (status == kOpError || status == kOpTimeout) {
      if (faulted ? !l.passed_at_fault : !l.passedSearch()) return false;
    } else if (status == kDeadline) {
      const bool passed = l.in_valley && l.failing == 0 && (!l.terminal || l.status == kOk);
      if (faulted || !passed || l.passed_usec + 2 >= j.deadline_usec) return false;
    } else {
      return false;
    }
  }
  return true;
}

void RefModel::applyUpdate(const JobModel& j, const Ladder& l, uint64_t cycle, bool optional) {
  if (!l.hit && l.method == kMethodFirst) return;  // healthy read, sends nothing
  CacheOp op;
  op.time = cycle;
  op.die = j.request.die;
  op.block = j.request.block;
  op.key = j.cache_key;
  op.page_type = j.request.page_type;
  for (unsigned level : banks[j.bank].pageLevels(j.request.page_type)) op.levels |= 1u << level;
  // A first-read pass after a hit confirms the zone's entry as the lookup returned it.
  // Any other pass sends its offsets less the term, which always fits 8 bits.
  if (l.method == kMethodFirst) {
    op.offsets = l.hit_offsets;
  } else {
    for (unsigned level = 0; level < kQlcLevels; ++level) {
      const int value = (op.levels >> level) & 1 ? int(l.pass_offsets[level]) - j.term[level] : l.pass_offsets[level];
      op.offsets[level] = int8_t(value);
    }
  }
  if (l.method == kMethodFirst && l.interpolated) ++interp.confirmed;
  op.lookup_time = j.accept_cycle;
  op.optional = optional;
  cache.update(op, cycle);
}

std::string RefModel::onCompletion(const Completion& c, uint64_t cycle, uint64_t usec) {
  JobModel* j = job(c.tag);
  if (!j) return "completion for a tag that is not live";
  std::string why;
  if (!c.reserved_clear) why = "reserved completion bits set";
  bool accepted = false;
  bool early_end = false;
  const Ladder* matched = nullptr;
  bool hit_possible = false;
  for (const Ladder& l : j->ladders) hit_possible |= l.hit == c.hit;

  switch (c.status) {
    case kOk:
    case kUncorrectable:
    case kErased:
    case kProgramInterrupted:
      if (j->op_fault || j->op_error) {
        why = std::string("completed ") + statusName(c.status) + " after an op fault of its own";
        if (c.status != kOk) break;
        why.clear();
      } else {
        for (const Ladder& l : j->ladders) {
          if (ladderMatches(l, c, why)) {
            matched = &l;
            accepted = true;
            break;
          }
        }
      }
      if (!accepted && c.status == kOk) {
        std::string early;
        for (const Ladder& l : j->ladders) {
          if (earlyEndMatches(l, *j, c, usec, early)) {
            accepted = true;
            early_end = true;
            break;
          }
        }
        if (!accepted && (j->op_fault || j->op_error || why.rfind("ladder still running", 0) == 0)) why = early;
      }
      break;
    case kAborted:
      accepted = j->abort_seen && hit_possible;
      if (!accepted) why = j->abort_seen ? "hit bit differs" : "ABORTED without an abort";
      break;
    case kDeadline:
      accepted = usec + 2 >= j->deadline_usec && hit_possible;
      if (!accepted) {
        std::ostringstream text;
        text << "DEADLINE at " << usec << " us, deadline " << j->deadline_usec << " us";
        why = text.str();
      }
      break;
    case kOpTimeout:
      accepted = (j->op_fault || j->die_fault) && hit_possible;
      if (!accepted) why = "OP_TIMEOUT with no fault on its ops or die";
      break;
    case kOpError:
      accepted = (j->op_error || j->op_error_open) && hit_possible;
      if (!accepted) why = "OP_ERROR with no failed op";
      break;
    default:
      why = std::string("unexpected status ") + statusName(c.status);
      break;
  }
  if (accepted && !matched && !early_end) {
    // The method field is the stage of the last step that ran, whatever the status
    bool consistent = false;
    bool comparable = false;
    for (const Ladder& l : j->ladders) {
      if (c.reads != l.reads || c.hit != l.hit) continue;
      comparable = true;
      // A step that was dispatched but whose READ never issued may count as run
      consistent |= c.method == l.method && c.table_step == l.table_step;
      if (l.reads == 0) {
        consistent |= c.method == kMethodNone || c.method == kMethodFirst;
      } else {
        consistent |= c.method == l.ran_method && c.table_step == l.ran_table_step;
      }
    }
    if (comparable && !consistent) {
      accepted = false;
      why = "method " + std::to_string(c.method) + " or table step " + std::to_string(c.table_step) +
            " is not the last step that ran";
    }
  }
  if (accepted && mustPass(*j, c.status)) {
    accepted = false;
    why = "every codeword had passed in the search, so the job completes OK";
  }
  if (accepted && (c.pass & ~j->request.mask)) {
    accepted = false;
    why = "pass mask outside the request mask";
  }
  if (accepted && !c.reserved_clear) accepted = false;
  // The deadline may meet the read at the estimate of a search whose codewords had all
  // passed before it, and then either ends the search or lets the estimate update
  if (accepted && matched && c.status == kOk) {
    applyUpdate(*j, *matched, cycle, matched->in_valley && matched->passed_before_final && usec + 2 >= j->deadline_usec);
  }
  if (accepted && early_end) {
    ++valley.ended_early;
    valley.ended_fault += j->op_fault || j->op_error ? 1 : 0;
  }
  ++count[kCntCompletions];
  groupCompletion(c, cycle);

  // A hit whose method is past the first read handed its step at the defaults to the scheduler
  if (c.hit && c.method != kMethodFirst && c.method != kMethodNone && defaultsClamp(*j)) ++prediction_clamps;
  if (!accepted) {
    std::ostringstream text;
    text << "tag " << c.tag << " " << statusName(c.status) << ": " << why;
    text << " | model " << expectedDataOut(c.tag);
    jobs_.erase(c.tag);
    return text.str();
  }
  jobs_.erase(c.tag);
  return "";
}

// MULTI-PLANE READS
void RefModel::tick(uint64_t cycle, uint64_t usec) {
  now_usec_ = usec;
  if ((cycle & 63) == 0) retireGroups(cycle);
  if (packet_.open && cycle > packet_.last + config.planeGap()) {
    endPacket(packet_.last + config.planeGap(), GroupClose::kGap);
  }
}

PlaneGroup* RefModel::groupOf(unsigned tag) {
  JobModel* j = job(tag);
  if (!j || j->group < 0) return nullptr;
  auto it = groups_.find(unsigned(j->group));
  return it == groups_.end() ? nullptr : &it->second;
}

// Membership of an accepted read, decided at its handshake. Returns true when the read
// opened or joined the packet's group.
bool RefModel::groupRead(unsigned tag, bool last, uint64_t cycle) {
  if (!config.planeIndependent()) return false;
  JobModel& j = jobs_[tag];
  const Request& r = j.request;
  if (!packet_.first_read) {
    packet_.first_read = true;
    if (last) return false;
    unsigned sure = 0;
    unsigned most = 0;
    slotsHeld(cycle, sure, most);
    if (sure >= kGroupSlots) {
      ++plane_singles;
      return false;
    }
    PlaneGroup g;
    g.id = next_group_++;
    g.die = r.die;
    g.wordline = r.wordline;
    g.page_type = r.page_type;
    g.bank = j.bank;
    g.host = r.host;
    g.certain = most < kGroupSlots;
    g.open_cycle = cycle;
    GroupMember m;
    m.tag = tag;
    m.plane = r.plane;
    m.join_cycle = cycle;
    m.hit = !j.lookup_open && !j.ladders.empty() && j.ladders.front().hit;
    m.open = !g.certain;
    m.maybe_done = m.open;
    g.members.push_back(m);
    if (!g.certain) {
      ++plane_singles_open;
      ++groups_open_slot;
    }
    ++groups_opened;
    j.group = int(g.id);
    j.grouped = true;
    j.place = 0;
    packet_.group = int(g.id);
    groups_[g.id] = g;
    return true;
  }

  auto it = packet_.group >= 0 ? groups_.find(unsigned(packet_.group)) : groups_.end();
  if (it == groups_.end() || it->second.closed()) {
    ++plane_singles;
    return false;
  }
  PlaneGroup& g = it->second;
  bool plane_taken = false;
  bool plane_open = false;  // taken only by members that may have left
  for (const GroupMember& m : g.members) {
    if (m.plane != r.plane) continue;
    if (m.open || m.maybe_done || m.left || m.done) {
      plane_open = true;
    } else {
      plane_taken = true;
    }
  }
  const bool fits = g.die == r.die && g.wordline == r.wordline && g.page_type == r.page_type && g.host == r.host &&
                    g.bank == j.bank && !plane_taken;
  if (!fits) {
    ++plane_singles;
    return false;
  }
  GroupMember m;
  m.tag = tag;
  m.plane = r.plane;
  m.join_cycle = cycle;
  m.hit = !j.lookup_open && !j.ladders.empty() && j.ladders.front().hit;
  m.open = !g.certain || plane_open || g.close_open;
  m.maybe_done = m.open;
  if (m.open) ++plane_singles_open;
  j.group = int(g.id);
  j.grouped = true;
  j.place = unsigned(g.members.size());
  g.members.push_back(m);
  if (g.members.size() == kPlaneGroupMembers) {
    bool all_certain = true;
    for (const GroupMember& member : g.members) all_certain &= !member.open;
    if (all_certain) {
      g.closing_read = cycle;
      closeGroup(g, cycle, GroupClose::kFourth);
      return true;
    }
    g.close_open = true;
  }
  return true;
}

void RefModel::endPacket(uint64_t cycle, GroupClose cause) {
  if (packet_.group >= 0) {
    auto it = groups_.find(unsigned(packet_.group));
    if (it != groups_.end() && !it->second.closed()) closeGroup(it->second, cycle, cause);
  }
  packet_ = Packet();
}

void RefModel::closeGroup(PlaneGroup& group, uint64_t cycle, GroupClose cause) {
  group.close = cause;
  group.close_cycle = cycle;
  if (cause != GroupClose::kLast && cause != GroupClose::kFourth) group.closing_read = 0;
}

// The pick is not seen at the ports, so a member whose abort or deadline came before the
// group's first op may have left, and any later one stays.
void RefModel::markMayLeave(PlaneGroup& group) {
  for (GroupMember& m : group.members) {
    const JobModel* j = job(m.tag);
    if (!j || m.done) continue;
    if (j->abort_seen || now_usec_ + 1 >= j->deadline_usec) {
      m.may_leave = true;
      m.maybe_done = true;
    }
  }
}

std::string RefModel::onGroupOp(unsigned tag, unsigned type, uint64_t cycle) {
  JobModel* j = job(tag);
  PlaneGroup* g = groupOf(tag);
  if (j && !g && type == kOpPlaneRead) return "tag " + std::to_string(tag) + ": PLANE_READ of a read in no group";
  if (!j || !g || type == kOpSense || type == kOpRestore) return "";
  GroupMember& m = g->members[j->place];
  if (m.done || m.left || g->ended || g->loose) return "";
  // A read that may have been taken singly shows its membership only by a PLANE_READ, or by
  // a READ or DATA_OUT that continues the group's operation
  if (m.open) {
    const bool grouped = type == kOpPlaneRead || (type == kOpRead && !g->operation.empty()) ||
                         (type == kOpDataOut && m.in_operation);
    if (!grouped) {
      if (type == kOpRead) {
        m.left = true;
        m.maybe_done = true;
      }
      return "";
    }
  }
  if (!g->first_op) {
    g->first_op = true;
    g->first_op_cycle = cycle;
    markMayLeave(*g);
  }
  std::ostringstream text;
  text << "tag " << tag << " (group on die " << g->die << ", member " << j->place << "): ";
  switch (type) {
    case kOpSetOffsets:
      if (!g->operation.empty()) return text.str() + "SET_OFFSETS after the group's first PLANE_READ";
      if (int(j->place) <= g->last_set_place) return text.str() + "SET_OFFSETS of members out of their order of arrival";
      g->last_set_place = int(j->place);
      m.set_offsets = true;
      return "";
    case kOpPlaneRead:
    case kOpRead: {
      const char* name = type == kOpRead ? "READ" : "PLANE_READ";
      if (g->read) return text.str() + name + " after the group's READ";
      if (!g->closed() && !g->close_open) return text.str() + name + " before the group closed";
      if (!g->operation.empty() && j->place <= g->operation.back()) {
        return text.str() + name + " out of the members' order of arrival";
      }
      g->operation.push_back(j->place);
      m.in_operation = true;
      if (type == kOpPlaneRead) return "";
      g->read = true;
      // Members certain to be in the group must be in its operation, and the others left it
      std::string why;
      for (GroupMember& other : g->members) {
        if (other.in_operation || other.done) continue;
        if (!other.open && !other.may_leave && why.empty()) {
          why = text.str() + "READ leaves member tag " + std::to_string(other.tag) + " out of the operation";
        }
        other.left = true;
        other.maybe_done = true;
      }
      return why;
    }
    case kOpDataOut:
      if (!g->read) return text.str() + "DATA_OUT before the group's READ";
      if (g->data_outs >= g->operation.size() || g->operation[g->data_outs] != j->place) {
        return text.str() + "DATA_OUT out of the operation's order";
      }
      ++g->data_outs;
      m.data_out = true;
      return "";
    default:
      return "";
  }
}

void RefModel::onGroupStatus(unsigned tag, unsigned type, bool ok, uint64_t cycle) {
  JobModel* j = job(tag);
  PlaneGroup* g = groupOf(tag);
  if (!j || !g || g->ended) return;
  GroupMember& self = g->members[j->place];
  if (self.done || self.left || g->loose) return;
  if (ok) {
    if (type == kOpDataOut && self.data_out) {
      self.done = true;
      self.done_cycle = cycle;
    }
    return;
  }
  // An op error ends the step of every member whose DATA_OUT status has not returned OK
  g->ended = true;
  for (GroupMember& m : g->members) {
    if (m.done || m.left) continue;
    JobModel* member = job(m.tag);
    if (!member) continue;
    if (m.join_cycle + kJoinWindow < cycle) {
      member->op_error = true;
    } else if (m.join_cycle <= cycle + kJoinWindow) {
      member->op_error_open = true;
    }
    if (m.data_out) {
      m.maybe_done = true;
    } else {
      m.done = true;
      m.done_cycle = cycle;
    }
  }
}

void RefModel::onGroupTimeout(unsigned tag, uint64_t cycle) {
  PlaneGroup* g = groupOf(tag);
  if (!g || g->ended) return;
  g->ended = true;
  for (GroupMember& m : g->members) {
    if (m.done || m.left) continue;
    JobModel* member = job(m.tag);
    if (member && m.join_cycle <= cycle && !m.open) member->op_fault = true;
    m.maybe_done = true;
  }
}

std::vector<std::pair<unsigned, bool>> RefModel::taintGroups(unsigned die, bool idle) {
  std::vector<std::pair<unsigned, bool>> tainted;
  for (auto& entry : groups_) {
    PlaneGroup& g = entry.second;
    if (g.die != die || g.ended) continue;
    bool pending = false;
    for (const GroupMember& m : g.members) pending |= !m.done && !m.left;
    if (!pending) continue;
    if (!g.first_op) {
      // It may hold the die with no op outstanding, or still wait for it
      if (idle) g.loose = true;
      continue;
    }
    g.ended = true;
    for (GroupMember& m : g.members) {
      if (m.done || m.left) continue;
      tainted.push_back({m.tag, m.set_offsets || m.in_operation});
      m.maybe_done = true;
    }
  }
  return tainted;
}

void RefModel::slotsHeld(uint64_t cycle, unsigned& sure, unsigned& most) {
  retireGroups(cycle);
  sure = 0;
  most = 0;
  for (const auto& entry : groups_) {
    const PlaneGroup& g = entry.second;
    bool all_done = g.closed();
    bool all_maybe = g.closed() || g.close_open;
    for (const GroupMember& m : g.members) {
      all_done &= m.done;
      all_maybe &= m.done || m.maybe_done;
    }
    ++most;
    if (g.certain && !all_done && !all_maybe) ++sure;
  }
}

GroupRecord recordOf(const PlaneGroup& g) {
  GroupRecord record;
  record.die = g.die;
  record.members = unsigned(g.members.size());
  record.operation = unsigned(g.operation.size());
  record.close = g.close;
  record.closing_read = g.closing_read;
  record.first_op = g.first_op;
  record.first_op_cycle = g.first_op_cycle;
  record.die_idle = g.die_idle;
  record.ended = g.ended || g.loose;
  record.all_hit = true;
  for (const GroupMember& m : g.members) record.all_hit &= m.hit && !m.open;
  return record;
}

// A group is freed for sure once it has closed and every member is done, plus the cycles
// that the slot takes to return
void RefModel::retireGroups(uint64_t cycle) {
  for (auto it = groups_.begin(); it != groups_.end();) {
    const PlaneGroup& g = it->second;
    bool all_done = g.closed();
    uint64_t last = g.close_cycle;
    for (const GroupMember& m : g.members) {
      all_done &= m.done;
      last = std::max(last, m.done_cycle);
    }
    if (!all_done || last + kSlotReturn > cycle) {
      ++it;
      continue;
    }
    for (const GroupMember& m : g.members) {
      JobModel* j = job(m.tag);
      if (j && j->group == int(g.id)) j->group = -1;
    }
    group_log.push_back(recordOf(g));
    it = groups_.erase(it);
  }
}

int RefModel::planeConfigRefused(uint64_t cycle) {
  if (!jobs_.empty()) return 1;
  unsigned sure = 0;
  unsigned most = 0;
  slotsHeld(cycle, sure, most);
  if (sure > 0) return 1;
  return most > 0 ? 2 : 0;
}

void RefModel::groupCompletion(const Completion& c, uint64_t cycle) {
  JobModel* j = job(c.tag);
  PlaneGroup* g = groupOf(c.tag);
  if (!j || !g) return;
  GroupMember& m = g->members[j->place];
  if (!m.done && !g->ended && !g->loose && !m.open) {
    const bool stopped = c.status == kAborted || c.status == kDeadline;
    const bool fault = c.status == kOpTimeout || c.status == kOpError;
    std::ostringstream text;
    text << "tag " << c.tag << " (group on die " << g->die << ", member " << j->place << ") completed "
         << statusName(c.status);
    if (m.in_operation && !m.data_out && !fault) {
      group_errors.push_back(text.str() + " inside its group step before its DATA_OUT");
    } else if (!m.in_operation && !m.may_leave && !fault && g->first_op) {
      group_errors.push_back(text.str() + " after its group was picked, without its ops");
    } else if ((m.left || !g->first_op) && !stopped && !fault) {
      group_errors.push_back(text.str() + " without the first step of its group");
    }
  }
  if (!m.done) {
    m.done = true;
    m.done_cycle = cycle;
  }
  j->group = -1;
  retireGroups(cycle);
}

}  // namespace rrm_dv
