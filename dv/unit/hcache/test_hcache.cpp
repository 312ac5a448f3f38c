#include <cinttypes>
#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <optional>
#include <random>
#include <string>
#include <vector>

#include "Vrrm_hcache_tb.h"
#include "Vrrm_hcache_tb__Dpi.h"
#include "hcache_model.h"
#include "svdpi.h"
#include "verilated.h"

using hcache::CacheModel;
using hcache::Coefs;
using hcache::FullResult;
using hcache::Key;
using hcache::LevelMap;
using hcache::LevelRange;
using hcache::kLevels;
using hcache::kWays;
using hcache::LookupResult;
using hcache::Neighbour;
using hcache::Set;
using hcache::Terms;
using hcache::Update;

namespace {

#ifndef HCACHE_SETS
#define HCACHE_SETS 64
#endif

constexpr int kCacheSets = HCACHE_SETS;
constexpr int kSweepCycles = 2048;
constexpr uint32_t kHostContexts = 256;
constexpr int kTagWayBits = 25;
// An op accepted in cycle a writes in cycle a+3 at the earliest, and a lookup
// sees a write of its own cycle or later as old. Queueing can push the write
// out, and this bound covers a full queue of erases.
constexpr uint64_t kMinVisible = 3;
constexpr uint64_t kMaxVisible = 32;

constexpr int kArrayTagA = 0;
constexpr int kArrayTagB = 1;
constexpr int kArrayDataA = 2;
constexpr int kArrayDataB = 3;

// Page type of each level in the bench's level maps (1, 2, 6 and 6 levels).
constexpr int kMapPt[kLevels] = {3, 2, 3, 1, 2, 3, 2, 0, 3, 2, 2, 1, 3, 2, 3};
constexpr uint32_t kLevelMapBase = 0x5040;
constexpr uint32_t kCoefBase = 0x5D00;
// A table write is broadcast in one cycle and lands two cycles later.
constexpr int kTableWriteCycles = 4;

// Every set operation on the model is logged with the set and generation it
// touched, so that a lookup can be checked against any state its timing allows.
struct Step {
  uint64_t seq = 0;
  uint64_t accept_cycle = 0;
  uint64_t visible_cycle = 0;  // earliest lookup that may see the op
  int set_index = -1;
  Set set_before;
  int gen_index = -1;
  uint8_t gen_before = 0;
};

struct PendingLookup {
  uint64_t cycle = 0;
  Key key;
  Neighbour nbr;
  int bank = 0;
  LevelMap map{};
  int delta = 0;
  Terms terms{};
  int pt = 0;
  int ctx = 0;
  int gen = 0;
  bool host = false;
  int cwmask = 0;
  bool grp = false;  // group fields, which the cache only carries
  int grp_slot = 0;
  int grp_place = 0;
};

struct LookupDrive {
  Key key;
  int pt = 0;
  Neighbour nbr;
  bool nbr_noise = true;  // without a neighbour, drive its fields with noise
  int bank = 0;
  int delta = 0;  // die temperature less T_ref, 0 with compensation off
};

struct TableWrite {
  int bank = 0;
  uint32_t addr = 0;
  uint32_t data = 0;
};

// First-read offsets that a result allows, checked in the next cycle.
struct PendingFirst {
  uint64_t cycle = 0;
  int ctx = 0;
  std::vector<std::array<uint8_t, kLevels>> allowed;
  std::vector<bool> allowed_clamp;
  size_t seen_index = 0;
  uint64_t seen_epoch = 0;
};

// Update blkgen taken from the model when the update is first offered.
constexpr int kGenCurrent = -1;
constexpr int kGenStale = -2;

class Bench {
 public:
  explicit Bench(VerilatedContext* context)
      : top_(new Vrrm_hcache_tb(context)), model_(kCacheSets) {
    svSetScope(svGetScopeFromName("TOP.rrm_hcache_tb"));
  }

  ~Bench() { top_->final(); }

  // Each test starts with its own seed and a clean error count.
  void begin_test(uint32_t seed) {
    rng_.seed(seed);
    noise_rng_.seed(seed ^ 0x5bd1e995u);
    errors_ = 0;
    gap_percent_ = 0;
  }

  CacheModel& model() { return model_; }
  std::mt19937& rng() { return rng_; }
  uint64_t cycle() const { return cycle_; }
  int errors() const { return errors_; }
  void set_gap_rate(int percent) { gap_percent_ = percent; }

  void error(const char* fmt, ...) __attribute__((format(printf, 2, 3))) {
    if (errors_ < 20) {
      std::printf("  cycle %" PRIu64 ": ", cycle_);
      va_list args;
      va_start(args, fmt);
      std::vprintf(fmt, args);
      va_end(args);
      std::printf("\n");
    }
    ++errors_;
  }

  void check(bool condition, const char* what) {
    if (!condition) error("%s", what);
  }

  // RESET
  bool reset(bool load_maps = true) {
    model_.reset();
    steps_.clear();
    floor_seq_ = step_seq_;
    lookups_.clear();
    firsts_.clear();
    updates_.clear();
    erases_.clear();
    upd_offered_ = false;
    erase_offered_ = false;
    top_->rst_n = 0;
    idle_inputs();
    for (int i = 0; i < 4; ++i) tick_raw();
    top_->rst_n = 1;
    int waited = 0;
    while (true) {
      top_->clk = 0;
      top_->eval();
      if (top_->cache_ready) break;
      if (top_->upd_ready || top_->s_erase_ready) {
        error("ready during the reset sweep");
        return false;
      }
      top_->clk = 1;
      top_->eval();
      ++cycle_;
      if (++waited > kSweepCycles + 16) {
        error("cache_ready never rose");
        return false;
      }
    }
    idle_inputs();
    top_->clk = 0;
    top_->eval();
    if (waited < kSweepCycles) error("sweep took %d cycles, expected at least %d", waited, kSweepCycles);
    sweep_cycles_ = waited;
    counts_ = Counts{};
    for (auto& bank : coefs_) bank.fill(0);
    if (!load_maps) {
      // The copy resets every level to page type 0 with the range 0 to 0.
      for (int bank = 0; bank < 2; ++bank)
        for (int l = 0; l < kLevels; ++l) maps_[bank][l] = LevelRange{0, 0, 0};
      return true;
    }
    LevelMap full{};
    for (int l = 0; l < kLevels; ++l) full[l] = LevelRange{kMapPt[l], -64, 63};
    write_level_map(0, full);
    write_level_map(1, full);
    settle_tables();
    return true;
  }

  // LEVEL MAPS
  // Writes go out one per cycle and the bench's copy follows at once, so a
  // test lets them settle before a lookup uses the bank. Polarity and valley
  // weight carry noise from the noise stream, which leaves each test's own
  // stimulus as it was.
  void write_level(int bank, int level, const LevelRange& range) {
    TableWrite w;
    w.bank = bank;
    w.addr = kLevelMapBase + uint32_t(level) * 4;
    w.data = uint32_t(range.pt & 3) | (uint32_t(range.low & 0x7f) << 8) |
             (uint32_t(range.high & 0x7f) << 16) | (uint32_t(noise_rng_() & 1) << 2) |
             (uint32_t(noise_rng_() & 0x7f) << 24);
    table_writes_.push_back(w);
    maps_[bank][level] = range;
  }

  void write_level_map(int bank, const LevelMap& map) {
    for (int l = 0; l < kLevels; ++l) write_level(bank, l, map[l]);
  }

  // TEMPERATURE COEFFICIENTS
  // The bits above the coefficient carry noise.
  void write_coef(int bank, int level, int coef) {
    TableWrite w;
    w.bank = bank;
    w.addr = kCoefBase + uint32_t(level) * 4;
    w.data = uint32_t(coef & 0xff) | (uint32_t(noise_rng_() & 0xffffff) << 8);
    table_writes_.push_back(w);
    coefs_[bank][level] = coef;
  }

  void write_coefs(int bank, const Coefs& coefs) {
    for (int l = 0; l < kLevels; ++l) write_coef(bank, l, coefs[l]);
  }

  const Coefs& coefs(int bank) const { return coefs_[bank]; }

  void settle_tables() {
    while (!table_writes_.empty()) step();
    for (int i = 0; i < kTableWriteCycles; ++i) step();
  }

  const LevelMap& level_map(int bank) const { return maps_[bank]; }

  int sweep_cycles() const { return sweep_cycles_; }

  // STIMULUS QUEUES
  void push_update(const Update& u) { updates_.push_back(u); }
  void push_erase(const Key& block) { erases_.push_back(block); }
  size_t queued() const { return updates_.size() + erases_.size() + upd_offered_ + erase_offered_; }

  // One clock cycle, with an optional lookup.
  void step(const std::optional<LookupDrive>& lookup = std::nullopt) {
    idle_lookup();
    if (lookup) drive_lookup(*lookup);
    drive_table();
    drive_update();
    drive_erase();

    top_->clk = 0;
    top_->eval();
    if (probe_readies_) probe_readies();

    bool upd_accept = top_->upd_valid && top_->upd_ready;
    bool erase_accept = top_->s_erase_valid && top_->s_erase_ready;
    if (upd_accept) ++counts_.updates_accepted;
    if (erase_accept) ++counts_.erases_accepted;
    if (!top_->cache_ready) error("cache_ready fell");

    observe_outputs();

    if (upd_accept) {
      accept_update(offered_update_);
      upd_offered_ = false;
    }
    if (erase_accept) {
      accept_erase(offered_erase_);
      erase_offered_ = false;
    }

    top_->clk = 1;
    top_->eval();
    ++cycle_;
    trim_steps();
  }

  // Both readies must hold whatever the valids of this cycle, so each valid is
  // flipped with the clock low and the readies compared. The clock edge is not
  // touched, so the probe changes no state.
  void probe_readies() {
    const bool upd_ready = top_->upd_ready;
    const bool erase_ready = top_->s_erase_ready;
    const uint8_t upd_valid = top_->upd_valid;
    const uint8_t erase_valid = top_->s_erase_valid;
    for (int flip = 1; flip < 4; ++flip) {
      top_->upd_valid = upd_valid ^ uint8_t(flip & 1);
      top_->s_erase_valid = erase_valid ^ uint8_t(flip >> 1);
      top_->eval();
      if (bool(top_->upd_ready) != upd_ready) ++ready_changes_.upd;
      if (bool(top_->s_erase_ready) != erase_ready) ++ready_changes_.erase;
    }
    top_->upd_valid = upd_valid;
    top_->s_erase_valid = erase_valid;
    top_->eval();
    ++ready_changes_.probes;
  }

  struct ReadyChanges {
    uint64_t probes = 0;
    uint64_t upd = 0;
    uint64_t erase = 0;
  };
  void set_probe_readies(bool on) { probe_readies_ = on; }
  const ReadyChanges& ready_changes() const { return ready_changes_; }

  // Lookup results as the design returned them, with the cycle of the request.
  struct SeenLookup {
    uint64_t cycle;
    LookupResult result;
    bool nbr_parity = false;
    bool qualified = false;  // of the model state that the result matched
    bool first_seen = false;
    std::array<uint8_t, kLevels> first{};
    bool pred_clamp = false;
    Terms terms{};
  };
  const std::vector<SeenLookup>& seen_lookups() const { return seen_lookups_; }
  void clear_seen_lookups() {
    seen_lookups_.clear();
    ++seen_epoch_;
  }

  // Runs idle cycles until the queues are empty and the pipeline has drained.
  bool drain(uint64_t limit = 4000) {
    uint64_t start = cycle_;
    while (queued() > 0 || !lookups_.empty() || !firsts_.empty()) {
      step();
      if (cycle_ - start > limit) {
        error("drain watchdog");
        return false;
      }
    }
    for (uint64_t i = 0; i < kMaxVisible + 8; ++i) step();
    return true;
  }

  // Model result that the last checked lookup matched.
  LookupResult last_result() const { return last_result_; }
  FullResult last_full() const { return last_full_; }

  struct Counts {
    uint64_t lookups = 0;
    uint64_t group_results = 0;
    uint64_t hits = 0;
    uint64_t updates_accepted = 0;
    uint64_t erases_accepted = 0;
    uint64_t drops_expected = 0;
    uint64_t drops_seen = 0;
    uint64_t parity_expected = 0;
    uint64_t parity_seen = 0;
    uint64_t update_parity_seen = 0;
    uint64_t member_lookups = 0;
    uint64_t both_parity_seen = 0;
    uint64_t nbr_lookups = 0;
    uint64_t nbr_parity_seen = 0;
    uint64_t zone_and_nbr_parity_seen = 0;
    uint64_t interpolated = 0;  // first offsets that differ from the zone's
    uint64_t firsts_checked = 0;
    uint64_t extrapolated = 0;  // qualified lookups that extrapolate with a weight
    uint64_t pred_clamps = 0;
    uint64_t terms_checked = 0;
    uint64_t wide_sums = 0;  // first reads with a level of the page type outside -128 to +127
  };
  const Counts& counts() const { return counts_; }

  // BACKDOOR
  void flip(int array_id, int way, uint32_t set_index, int bit) {
    hcache_flip(array_id, way, int(set_index), bit);
    Set& s = model_.set(set_index);
    if (array_id == kArrayTagA) s.way[bit / kTagWayBits].tag_bad_a = true;
    if (array_id == kArrayTagB) s.way[bit / kTagWayBits].tag_bad_b = true;
    if (array_id == kArrayDataA) s.way[way].data_bad_a = true;
    if (array_id == kArrayDataB) s.way[way].data_bad_b = true;
  }

 private:
  void idle_lookup() {
    top_->lookup_valid = 0;
    top_->lookup_ctx = 0;
    top_->lookup_gen = 0;
    top_->lookup_die = 0;
    top_->lookup_block = 0;
    top_->lookup_zone = 0;
    top_->lookup_pt = 0;
    top_->lookup_host = 0;
    top_->lookup_cwmask = 0;
    top_->lookup_nbr_valid = 0;
    top_->lookup_nbr_zone = 0;
    top_->lookup_weight = 0;
    top_->lookup_min_conf = 0;
    top_->lookup_extrap = 0;
    top_->lookup_bank = 0;
    top_->lookup_temp_delta = 0;
    top_->lookup_grp = 0;
    top_->lookup_grp_slot = 0;
    top_->lookup_grp_place = 0;
  }

  void idle_inputs() {
    idle_lookup();
    top_->upd_valid = 0;
    top_->s_erase_valid = 0;
    top_->s_erase_data = 0;
    top_->tbl_wr_valid = 0;
  }

  void drive_table() {
    top_->tbl_wr_valid = 0;
    top_->tbl_wr_bank = 0;
    top_->tbl_wr_addr = 0;
    top_->tbl_wr_data = 0;
    if (table_writes_.empty()) return;
    const TableWrite& w = table_writes_.front();
    top_->tbl_wr_valid = 1;
    top_->tbl_wr_bank = w.bank;
    top_->tbl_wr_addr = w.addr;
    top_->tbl_wr_data = w.data;
    table_writes_.pop_front();
  }

  void tick_raw() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    ++cycle_;
  }

  void drive_lookup(const LookupDrive& l) {
    PendingLookup p;
    p.cycle = cycle_;
    p.key = l.key;
    p.pt = l.pt;
    p.nbr = l.nbr;
    p.bank = l.bank;
    p.map = maps_[l.bank];
    p.delta = l.delta;
    p.terms = hcache::temp_terms(coefs_[l.bank], l.delta);
    p.ctx = int(rng_() % 272);
    p.gen = int(rng_() % 16);
    p.host = rng_() & 1;
    p.cwmask = int(rng_() % 16);
    p.grp = noise_rng_() & 1;
    p.grp_slot = int(noise_rng_() % 128);
    p.grp_place = int(noise_rng_() % 4);
    top_->lookup_grp = p.grp;
    top_->lookup_grp_slot = p.grp_slot;
    top_->lookup_grp_place = p.grp_place;
    top_->lookup_valid = 1;
    top_->lookup_ctx = p.ctx;
    top_->lookup_gen = p.gen;
    top_->lookup_die = p.key.die;
    top_->lookup_block = p.key.block;
    top_->lookup_zone = p.key.zone;
    top_->lookup_pt = p.pt;
    top_->lookup_host = p.host;
    top_->lookup_cwmask = p.cwmask;
    // Without a neighbour the other fields carry noise, which must not matter.
    const bool given = p.nbr.valid || !l.nbr_noise;
    top_->lookup_nbr_valid = p.nbr.valid;
    top_->lookup_nbr_zone = given ? p.nbr.zone : int(noise_rng_() % 4);
    top_->lookup_weight = given ? p.nbr.weight : int(noise_rng_() % 16);
    top_->lookup_min_conf = given ? p.nbr.min_conf : int(noise_rng_() % 16);
    top_->lookup_extrap = given ? p.nbr.extrap : int(noise_rng_() % 2);
    top_->lookup_bank = p.bank;
    top_->lookup_temp_delta = uint32_t(p.delta) & 0x1ffu;
    if (p.nbr.valid) ++counts_.nbr_lookups;
    lookups_.push_back(p);
    ++counts_.lookups;
  }

  bool gap() { return gap_percent_ > 0 && int(rng_() % 100) < gap_percent_; }

  void drive_update() {
    if (!upd_offered_ && !updates_.empty() && !gap()) {
      offered_update_ = updates_.front();
      updates_.pop_front();
      if (offered_update_.blkgen == kGenCurrent) {
        offered_update_.blkgen = model_.gen_of(offered_update_.key);
      } else if (offered_update_.blkgen == kGenStale) {
        offered_update_.blkgen = uint8_t(model_.gen_of(offered_update_.key) - 1);
      }
      upd_offered_ = true;
    }
    top_->upd_valid = upd_offered_;
    if (!upd_offered_) return;
    const Update& u = offered_update_;
    top_->upd_die = u.key.die;
    top_->upd_block = u.key.block;
    top_->upd_zone = u.key.zone;
    top_->upd_pt = u.pt;
    top_->upd_levels = u.levels;
    top_->upd_blkgen = uint8_t(u.blkgen);
    for (int i = 0; i < 4; ++i) top_->upd_offsets[i] = 0;
    for (int l = 0; l < kLevels; ++l) {
      for (int b = 0; b < 8; ++b) {
        int bit = l * 8 + b;
        if ((u.offsets[l] >> b) & 1u) top_->upd_offsets[bit / 32] |= 1u << (bit % 32);
      }
    }
  }

  void drive_erase() {
    if (!erase_offered_ && !erases_.empty() && !gap()) {
      offered_erase_ = erases_.front();
      erases_.pop_front();
      erase_offered_ = true;
      erase_noise_ = rng_() & 7u;
    }
    top_->s_erase_valid = erase_offered_;
    if (!erase_offered_) return;
    // Reserved bits above the block are driven with noise.
    top_->s_erase_data = uint32_t(offered_erase_.die) | (uint32_t(offered_erase_.block) << 7) |
                         (erase_noise_ << 21);
  }

  void log_set(uint64_t accept, uint32_t set_index, int slot = 0) {
    Step s;
    s.seq = ++step_seq_;
    s.accept_cycle = accept;
    s.visible_cycle = accept + kMinVisible + uint64_t(slot);
    s.set_index = int(set_index);
    s.set_before = model_.set(set_index);
    steps_.push_back(s);
  }

  void log_gen(uint64_t accept, uint32_t gen_index, int slot) {
    Step s;
    s.seq = ++step_seq_;
    s.accept_cycle = accept;
    s.visible_cycle = accept + kMinVisible + uint64_t(slot);
    s.gen_index = int(gen_index);
    s.gen_before = model_.gen(gen_index);
    steps_.push_back(s);
  }

  void accept_update(const Update& u) {
    log_set(cycle_, model_.set_index(u.key));
    auto r = model_.update(u);
    if (r.dropped) ++counts_.drops_expected;
    if (r.parity_error) expect_update_parity(u.key);
  }

  // The four zone sets are cleared before the generation moves on, each in
  // its own slot, so no op of the erase is visible before its slot.
  void accept_erase(const Key& block) {
    for (int z = 0; z < 4; ++z) {
      Key k = block;
      k.zone = z;
      log_set(cycle_, model_.set_index(k), hcache::erase_zone_slot(z));
      auto r = model_.erase_zone(block, z);
      if (r.parity_error) expect_update_parity(k);
    }
    log_gen(cycle_, model_.gen_index(block), hcache::kEraseBumpSlot);
    model_.erase_generation(block);
  }

  // The clean-up of a lookup's failed ways reports under the lookup's key.
  void apply_scrub(const Key& key, uint8_t mask) {
    uint32_t set_index = model_.set_index(key);
    log_set(cycle_, set_index);
    auto r = model_.scrub(set_index, mask);
    if (r.parity_error) expect_update_parity(key);
  }

  // The update pipeline may report its ops out of order, because a scrub
  // overtakes queued ops, so its keys are matched as a multiset.
  void expect_update_parity(const Key& key) {
    ++counts_.parity_expected;
    update_parity_keys_.push_back(key);
  }

  static Key unpack_key(uint32_t packed) {
    return Key{int((packed >> 16) & 0x7f), int((packed >> 2) & 0x3fff), int(packed & 3)};
  }

  void observe_update_parity() {
    if (!top_->update_parity_valid) return;
    ++counts_.parity_seen;
    ++counts_.update_parity_seen;
    Key k = unpack_key(top_->update_parity_key);
    for (auto it = update_parity_keys_.begin(); it != update_parity_keys_.end(); ++it) {
      if (it->die == k.die && it->block == k.block && it->zone == k.zone) {
        update_parity_keys_.erase(it);
        return;
      }
    }
    error("update parity event for die %d block %d zone %d that no op of the model raised", k.die,
          k.block, k.zone);
  }

  void trim_steps() {
    while (!steps_.empty() && steps_.front().accept_cycle + kMaxVisible + 8 < cycle_) {
      steps_.pop_front();
    }
  }

  // Results of the lookup for every state between the oldest op that may still
  // be unwritten and the newest op that may already be written, newest first.
  // Each is tagged with the number of steps applied in it.
  struct Candidate {
    uint64_t seq;
    LookupResult result;
    FullResult full;
  };

  static Key nbr_key(const PendingLookup& p) { return Key{p.key.die, p.key.block, p.nbr.zone}; }

  Candidate evaluate(uint64_t seq, const PendingLookup& p, const Set& zone_set, const Set& nbr_set,
                     uint8_t gen) const {
    Candidate c;
    c.seq = seq;
    c.result = hcache::lookup_in(zone_set, gen, p.key, p.pt);
    LookupResult nbr;
    if (p.nbr.valid) nbr = hcache::lookup_in(nbr_set, gen, nbr_key(p), p.pt);
    c.full = hcache::combine(c.result, nbr, p.nbr, p.map, p.pt, p.terms);
    return c;
  }

  std::vector<Candidate> candidates(const PendingLookup& p) {
    std::vector<Candidate> out;
    uint64_t seq = step_seq_;
    uint32_t si = model_.set_index(p.key);
    uint32_t ni = p.nbr.valid ? model_.set_index(nbr_key(p)) : si;
    uint32_t gi = model_.gen_index(p.key);
    Set cur_set = model_.set(si);
    Set cur_nbr_set = model_.set(ni);
    uint8_t cur_gen = model_.gen(gi);
    for (auto it = steps_.rbegin(); it != steps_.rend(); ++it) {
      bool eligible = it->visible_cycle <= p.cycle;
      if (eligible && it->accept_cycle + kMaxVisible < p.cycle) break;
      if (eligible) out.push_back(evaluate(seq, p, cur_set, cur_nbr_set, cur_gen));
      if (it->set_index == int(si)) cur_set = it->set_before;
      if (it->set_index == int(ni)) cur_nbr_set = it->set_before;
      if (it->gen_index == int(gi)) cur_gen = it->gen_before;
      seq = it->seq - 1;
    }
    out.push_back(evaluate(seq, p, cur_set, cur_nbr_set, cur_gen));
    return out;
  }

  // The first-read offsets are due one cycle after their result.
  void observe_first() {
    bool expect = !firsts_.empty() && firsts_.front().cycle == cycle_;
    const bool pred_clamp = top_->cnt_pred_clamp;
    if (pred_clamp) ++counts_.pred_clamps;
    if (!top_->first_valid) {
      if (expect) error("no first-read offsets one cycle after the result");
      if (pred_clamp) error("prediction clamp pulse without first-read offsets");
      return;
    }
    if (!expect) {
      error("first-read offsets without a result one cycle earlier");
      return;
    }
    PendingFirst f = firsts_.front();
    firsts_.pop_front();
    std::array<uint8_t, kLevels> seen{};
    for (int l = 0; l < kLevels; ++l) {
      uint8_t v = 0;
      for (int b = 0; b < 7; ++b) {
        int bit = l * 7 + b;
        if ((top_->first_offsets[bit / 32] >> (bit % 32)) & 1u) v |= uint8_t(1u << b);
      }
      seen[l] = v;
    }
    ++counts_.firsts_checked;
    if (top_->first_ctx != uint32_t(f.ctx)) {
      error("first-read context %u, the result's %d", top_->first_ctx, f.ctx);
    }
    bool matched = false;
    bool offsets_matched = false;
    for (size_t i = 0; i < f.allowed.size(); ++i) {
      if (f.allowed[i] != seen) continue;
      offsets_matched = true;
      if (f.allowed_clamp[i] == pred_clamp) matched = true;
    }
    if (offsets_matched && !matched) {
      error("prediction clamp pulse %d on the first read of context %d, the model %s", pred_clamp, f.ctx,
            pred_clamp ? "clamps no level of the page type" : "clamps a level of the page type");
    }
    if (!offsets_matched) {
      const auto& e = f.allowed.front();
      int l = 0;
      while (l < kLevels - 1 && seen[l] == e[l]) ++l;
      error("first-read offsets of context %d differ from the model: level %d is %d, expected %d "
            "(%zu states allowed)",
            f.ctx, l, hcache::offset_value(seen[l]), hcache::offset_value(e[l]), f.allowed.size());
    }
    if (f.seen_epoch == seen_epoch_ && f.seen_index < seen_lookups_.size()) {
      seen_lookups_[f.seen_index].first = seen;
      seen_lookups_[f.seen_index].first_seen = true;
      seen_lookups_[f.seen_index].pred_clamp = pred_clamp;
    }
  }

  void observe_outputs() {
    if (top_->cnt_update_drop) ++counts_.drops_seen;
    if (top_->cnt_parity !=
        (top_->lookup_parity_valid || top_->nbr_parity_valid || top_->update_parity_valid)) {
      error("parity count pulse differs from the three event sources");
    }
    observe_first();
    // Member contexts (256 and up) count apart from host and background reads.
    bool member = top_->result_ctx >= kHostContexts;
    bool valid = top_->result_valid;
    if (top_->cnt_hit != (valid && !member && top_->result_hit)) error("cnt_hit pulse wrong");
    if (top_->cnt_miss != (valid && !member && !top_->result_hit)) error("cnt_miss pulse wrong");
    if (top_->cnt_member_hit != (valid && member && top_->result_hit)) {
      error("cnt_member_hit pulse wrong");
    }
    if (top_->cnt_member_miss != (valid && member && !top_->result_hit)) {
      error("cnt_member_miss pulse wrong");
    }
    if (valid && member) ++counts_.member_lookups;
    if (top_->lookup_parity_valid && !valid) error("lookup parity event without a result");
    if (top_->nbr_parity_valid && !valid) error("neighbour parity event without a result");
    if (top_->lookup_parity_valid && top_->nbr_parity_valid) ++counts_.zone_and_nbr_parity_seen;
    if (top_->lookup_parity_valid && top_->update_parity_valid) ++counts_.both_parity_seen;
    observe_update_parity();
    if (counts_.drops_seen > counts_.drops_expected) error("more update drops than the model allows");

    bool expect = !lookups_.empty() && lookups_.front().cycle + 2 == cycle_;
    if (!top_->result_valid) {
      if (expect) error("no result two cycles after the lookup");
      return;
    }
    if (!expect) {
      error("result without a lookup two cycles earlier");
      return;
    }
    PendingLookup p = lookups_.front();
    lookups_.pop_front();
    if (top_->result_ctx != p.ctx || top_->result_gen != p.gen || top_->result_die != p.key.die ||
        top_->result_host != p.host || top_->result_pt != p.pt || top_->result_cwmask != p.cwmask) {
      error("result identity fields differ from the lookup");
    }
    if (bool(top_->result_grp) != p.grp || top_->result_grp_slot != uint32_t(p.grp_slot) ||
        top_->result_grp_place != uint32_t(p.grp_place)) {
      error("result group fields differ from the lookup");
    }
    ++counts_.group_results;
    LookupResult seen;
    seen.hit = top_->result_hit;
    seen.conf = top_->result_conf;
    seen.blkgen = top_->result_blkgen;
    seen.parity_error = top_->lookup_parity_valid;
    if (seen.parity_error) {
      ++counts_.parity_seen;
      Key k = unpack_key(top_->lookup_parity_key);
      if (k.die != p.key.die || k.block != p.key.block || k.zone != p.key.zone ||
          top_->lookup_parity_ctx != uint32_t(p.ctx)) {
        error("lookup parity event names die %d block %d zone %d context %u, the lookup die %d "
              "block %d zone %d context %d",
              k.die, k.block, k.zone, top_->lookup_parity_ctx, p.key.die, p.key.block, p.key.zone,
              p.ctx);
      }
    }
    const bool nbr_parity = top_->nbr_parity_valid;
    if (nbr_parity) {
      ++counts_.parity_seen;
      ++counts_.nbr_parity_seen;
      Key k = unpack_key(top_->nbr_parity_key);
      if (!p.nbr.valid || k.die != p.key.die || k.block != p.key.block || k.zone != p.nbr.zone ||
          top_->nbr_parity_ctx != uint32_t(p.ctx)) {
        error("neighbour parity event names die %d block %d zone %d context %u, the lookup die %d "
              "block %d neighbour %s%d context %d",
              k.die, k.block, k.zone, top_->nbr_parity_ctx, p.key.die, p.key.block,
              p.nbr.valid ? "zone " : "none ", p.nbr.zone, p.ctx);
      }
    }
    for (int l = 0; l < kLevels; ++l) {
      uint8_t v = 0;
      for (int b = 0; b < 8; ++b) {
        int bit = l * 8 + b;
        if ((top_->result_offsets[bit / 32] >> (bit % 32)) & 1u) v |= uint8_t(1u << b);
      }
      seen.offsets[l] = v;
    }
    // The term goes out with every result, hit or miss.
    Terms seen_terms{};
    for (int l = 0; l < kLevels; ++l) {
      int v = 0;
      for (int b = 0; b < 7; ++b) {
        int bit = l * 7 + b;
        if ((top_->result_temp[bit / 32] >> (bit % 32)) & 1u) v |= 1 << b;
      }
      seen_terms[l] = (v & 0x40) ? v - 128 : v;
    }
    ++counts_.terms_checked;
    for (int l = 0; l < kLevels; ++l) {
      if (seen_terms[l] != p.terms[l]) {
        error("context %d bank %d delta %d: level %d term %d, expected %d (coefficient %d)", p.ctx,
              p.bank, p.delta, l, seen_terms[l], p.terms[l], coefs_[p.bank][l]);
        break;
      }
    }

    if (seen.hit) ++counts_.hits;
    seen_lookups_.push_back({p.cycle, seen, nbr_parity});
    seen_lookups_.back().terms = seen_terms;
    auto cands = candidates(p);
    // Ops are written in order, so the arrays only move forward: a lookup
    // may not match a state older than one an earlier lookup has proven.
    const Candidate* match = nullptr;
    bool older_match = false;
    for (auto it = cands.rbegin(); it != cands.rend(); ++it) {
      if (!(it->result == seen) || it->full.nbr.parity_error != nbr_parity) continue;
      if (it->seq < floor_seq_) {
        older_match = true;
        continue;
      }
      match = &*it;
      break;
    }
    if (!match && older_match) {
      error("lookup die %d block %d zone %d pt %d saw a state older than an earlier lookup", p.key.die,
            p.key.block, p.key.zone, p.pt);
      return;
    }
    if (!match) {
      const LookupResult& e = cands.front().result;
      error("lookup die %d block %d zone %d pt %d: hit %d conf %d blkgen %d neighbour parity %d, "
            "model hit %d conf %d blkgen %d neighbour parity %d (%zu candidates)",
            p.key.die, p.key.block, p.key.zone, p.pt, seen.hit, seen.conf, seen.blkgen, nbr_parity,
            e.hit, e.conf, e.blkgen, cands.front().full.nbr.parity_error, cands.size());
      return;
    }

    // Every state that gives this result may have given the first read too.
    PendingFirst f;
    f.cycle = cycle_ + 1;
    f.ctx = p.ctx;
    f.seen_index = seen_lookups_.size() - 1;
    f.seen_epoch = seen_epoch_;
    for (const Candidate& c : cands) {
      if (c.seq < match->seq || !(c.result == seen) || c.full.nbr.parity_error != nbr_parity) continue;
      f.allowed.push_back(c.full.first);
      f.allowed_clamp.push_back(c.full.clamped);
    }
    firsts_.push_back(f);
    if (!hcache::same_levels(match->full.first, match->result.offsets)) ++counts_.interpolated;
    for (int l = 0; l < kLevels; ++l) {
      if (p.map[l].pt == p.pt && (match->full.sum[l] < -128 || match->full.sum[l] > 127)) {
        ++counts_.wide_sums;
        break;
      }
    }
    if (match->full.qualified && p.nbr.extrap && p.nbr.weight != 0) ++counts_.extrapolated;

    floor_seq_ = std::max(floor_seq_, match->seq);
    last_result_ = match->result;
    last_full_ = match->full;
    seen_lookups_.back().qualified = match->full.qualified;
    if (match->result.parity_error) ++counts_.parity_expected;
    if (match->full.nbr.parity_error) ++counts_.parity_expected;

    // The zone set's failed ways are cleaned up ahead of the neighbour set's.
    if (match->result.parity_error) {
      apply_scrub(p.key, match->result.failed_mask);
    } else if (match->full.nbr.parity_error) {
      apply_scrub(nbr_key(p), match->full.nbr.failed_mask);
    }
  }

  std::unique_ptr<Vrrm_hcache_tb> top_;
  CacheModel model_;
  std::mt19937 rng_;
  std::mt19937 noise_rng_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  int gap_percent_ = 0;
  int sweep_cycles_ = 0;
  std::deque<Step> steps_;
  uint64_t step_seq_ = 0;
  uint64_t floor_seq_ = 0;
  std::deque<PendingLookup> lookups_;
  std::deque<Update> updates_;
  std::deque<Key> erases_;
  bool upd_offered_ = false;
  bool erase_offered_ = false;
  Update offered_update_;
  Key offered_erase_;
  uint32_t erase_noise_ = 0;
  LookupResult last_result_;
  FullResult last_full_;
  std::deque<PendingFirst> firsts_;
  uint64_t seen_epoch_ = 0;
  Counts counts_;
  bool probe_readies_ = false;
  ReadyChanges ready_changes_;
  std::vector<SeenLookup> seen_lookups_;
  std::vector<Key> update_parity_keys_;
  std::deque<TableWrite> table_writes_;
  std::array<LevelMap, 2> maps_{};
  std::array<Coefs, 2> coefs_{};
};

// HELPERS
Update make_update(const Key& key, int pt, uint16_t levels, int seed_value, int blkgen = kGenCurrent) {
  Update u;
  u.key = key;
  u.pt = pt;
  u.levels = levels;
  for (int l = 0; l < kLevels; ++l) u.offsets[l] = uint8_t((seed_value * 13 + l * 5 + pt) & 0xff);
  u.blkgen = blkgen;
  return u;
}

// Page-type level masks of a QLC part with a 1-2-6-6 Gray code.
constexpr uint16_t kPtLevels[4] = {0x0080, 0x0808, 0x2492, 0x5125};

LookupResult lookup_now(Bench& b, const Key& key, int pt) {
  b.step(LookupDrive{key, pt});
  b.step();
  b.step();
  return b.last_result();
}

std::vector<Key> keys_in_set(const CacheModel& m, uint32_t set_index, int count, int die) {
  std::vector<Key> keys;
  for (int block = 0; block < (1 << 14) && int(keys.size()) < count; ++block) {
    for (int zone = 0; zone < 4; ++zone) {
      Key k{die, block, zone};
      if (m.set_index(k) == set_index) {
        keys.push_back(k);
        break;
      }
    }
  }
  return keys;
}

bool finish(Bench& b, bool ok) {
  if (!b.drain()) ok = false;
  const auto& c = b.counts();
  if (c.drops_seen != c.drops_expected) {
    b.error("update drops: seen %" PRIu64 ", expected %" PRIu64, c.drops_seen, c.drops_expected);
  }
  if (c.parity_seen != c.parity_expected) {
    b.error("parity events: seen %" PRIu64 ", expected %" PRIu64, c.parity_seen, c.parity_expected);
  }
  if (c.member_lookups == 0 && c.lookups > 500) b.error("no lookup of a member context was checked");
  return ok && b.errors() == 0;
}

// TESTS
bool test_reset_sweep(Bench& b) {
  b.check(b.sweep_cycles() >= kSweepCycles, "sweep shorter than the generation table");
  for (int i = 0; i < 64; ++i) {
    Key k{int(b.rng()() % 128), int(b.rng()() % 16384), int(b.rng()() % 4)};
    LookupResult r = lookup_now(b, k, int(b.rng()() % 4));
    b.check(!r.hit && r.blkgen == 0, "lookup after reset hit or saw a generation");
  }
  return finish(b, true);
}

bool test_basic_hit(Bench& b) {
  Key k{3, 1234, 2};
  b.push_update(make_update(k, 1, kPtLevels[1], 7));
  b.drain();
  LookupResult r = lookup_now(b, k, 1);
  b.check(r.hit && r.conf == 1, "first update did not hit with confidence 1");
  r = lookup_now(b, k, 0);
  b.check(!r.hit, "other page type hit");
  b.push_update(make_update(k, 1, kPtLevels[1], 7));
  b.drain();
  r = lookup_now(b, k, 1);
  b.check(r.hit && r.conf == 2, "repeated update did not raise confidence");
  b.push_update(make_update(k, 1, kPtLevels[1], 8));
  b.drain();
  r = lookup_now(b, k, 1);
  b.check(r.hit && r.conf == 1, "changed offsets did not restart confidence");
  for (int i = 0; i < 20; ++i) b.push_update(make_update(k, 1, kPtLevels[1], 8));
  b.drain();
  r = lookup_now(b, k, 1);
  b.check(r.hit && r.conf == 15, "confidence did not saturate at 15");
  return finish(b, true);
}

// Design review row 3: lookups alone never allocate.
bool test_lookup_only(Bench& b) {
  std::vector<Key> keys;
  for (int i = 0; i < 200; ++i) keys.push_back({int(b.rng()() % 8), int(b.rng()() % 16384), int(b.rng()() % 4)});
  for (int i = 0; i < 3000; ++i) {
    b.step(LookupDrive{keys[b.rng()() % keys.size()], int(b.rng()() % 4)});
  }
  b.drain();
  b.check(b.counts().hits == 0, "a lookup hit without any update");
  for (const Key& k : keys) {
    for (int pt = 0; pt < 4; ++pt) {
      b.check(!lookup_now(b, k, pt).hit, "entry allocated by lookups");
    }
  }
  b.push_update(make_update(keys[0], 2, kPtLevels[2], 3));
  b.drain();
  b.check(lookup_now(b, keys[0], 2).hit, "update after lookups did not allocate");
  return finish(b, true);
}

// Design review row 2: page types of one zone updated back to back all survive.
bool test_page_type_merge(Bench& b) {
  Key k{9, 777, 1};
  for (int pt = 0; pt < 4; ++pt) b.push_update(make_update(k, pt, kPtLevels[pt], 20 + pt));
  for (int i = 0; i < 12; ++i) b.step(LookupDrive{k, i % 4});
  b.drain();
  std::array<uint8_t, kLevels> expected{};
  for (int pt = 0; pt < 4; ++pt) {
    Update u = make_update(k, pt, kPtLevels[pt], 20 + pt);
    for (int l = 0; l < kLevels; ++l) {
      if ((kPtLevels[pt] >> l) & 1u) expected[l] = u.offsets[l];
    }
  }
  for (int pt = 0; pt < 4; ++pt) {
    LookupResult r = lookup_now(b, k, pt);
    b.check(r.hit, "page type lost after concurrent updates");
    b.check(r.offsets == expected, "merged offsets wrong");
  }
  return finish(b, true);
}

// Back-to-back updates of one set, with lookups of that set every cycle.
bool test_forwarding(Bench& b) {
  auto keys = keys_in_set(b.model(), 5, 10, 2);
  for (int round = 0; round < 30; ++round) {
    for (int i = 0; i < 6; ++i) {
      const Key& k = keys[b.rng()() % keys.size()];
      int pt = int(b.rng()() % 4);
      b.push_update(make_update(k, pt, kPtLevels[pt], int(b.rng()() % 3)));
    }
    if (round % 7 == 3) b.push_erase(keys[b.rng()() % keys.size()]);
    for (int i = 0; i < 12; ++i) {
      b.step(LookupDrive{keys[b.rng()() % keys.size()], int(b.rng()() % 4)});
    }
  }
  b.drain();
  for (const Key& k : keys) {
    for (int pt = 0; pt < 4; ++pt) lookup_now(b, k, pt);
  }
  // Update then lookup of the same key on the next cycles.
  b.push_update(make_update(keys[0], 3, kPtLevels[3], 5));
  for (int i = 0; i < 8; ++i) b.step(LookupDrive{keys[0], 3});
  b.drain();
  b.check(lookup_now(b, keys[0], 3).hit, "update not visible after drain");
  return finish(b, true);
}

bool test_generation_drop(Bench& b) {
  Key k{4, 4000, 3};
  b.push_update(make_update(k, 0, kPtLevels[0], 1));
  b.drain();
  LookupResult r = lookup_now(b, k, 0);
  b.check(r.hit, "entry not written");
  int gen_at_lookup = r.blkgen;
  b.push_erase(Key{4, 4000, 0});
  b.drain();
  r = lookup_now(b, k, 0);
  b.check(!r.hit && r.blkgen == ((gen_at_lookup + 1) & 0xff), "erase did not invalidate or bump");
  b.push_update(make_update(k, 0, kPtLevels[0], 2, gen_at_lookup));
  b.drain();
  b.check(b.counts().drops_seen == 1, "late update not dropped");
  b.check(!lookup_now(b, k, 0).hit, "late update revived the entry");
  b.push_update(make_update(k, 0, kPtLevels[0], 2, (gen_at_lookup + 1) & 0xff));
  b.drain();
  b.check(lookup_now(b, k, 0).hit, "update with the new generation not applied");
  // Erase arriving while the update waits behind it.
  b.push_erase(Key{4, 4000, 0});
  b.push_update(make_update(k, 1, kPtLevels[1], 3, kGenStale));
  b.drain();
  return finish(b, true);
}

bool test_lru_order(Bench& b) {
  auto keys = keys_in_set(b.model(), 17, 10, 5);
  for (int i = 0; i < 8; ++i) b.push_update(make_update(keys[i], 0, kPtLevels[0], i));
  b.drain();
  b.push_update(make_update(keys[8], 0, kPtLevels[0], 8));
  b.drain();
  b.check(!lookup_now(b, keys[0], 0).hit, "oldest key not evicted");
  for (int i = 1; i < 9; ++i) b.check(lookup_now(b, keys[i], 0).hit, "younger key evicted");
  // Refresh key 1, so key 2 is the oldest now.
  b.push_update(make_update(keys[1], 0, kPtLevels[0], 1));
  b.push_update(make_update(keys[9], 0, kPtLevels[0], 9));
  b.drain();
  b.check(lookup_now(b, keys[1], 0).hit, "refreshed key evicted");
  b.check(!lookup_now(b, keys[2], 0).hit, "second oldest key not evicted");
  // Back-to-back fill of a second set, no gaps.
  auto more = keys_in_set(b.model(), 40, 12, 6);
  for (const Key& k : more) b.push_update(make_update(k, 2, kPtLevels[2], 4));
  b.drain();
  for (int i = 0; i < 12; ++i) b.check(lookup_now(b, more[i], 2).hit == (i >= 4), "back-to-back fill order");
  return finish(b, true);
}

// Design review row 17: 256 erases wrap the generation but the entry stays gone.
bool test_generation_wrap(Bench& b) {
  Key k{1, 99, 0};
  b.push_update(make_update(k, 2, kPtLevels[2], 6));
  b.drain();
  LookupResult r = lookup_now(b, k, 2);
  b.check(r.hit, "entry not written");
  int gen0 = r.blkgen;
  for (int i = 0; i < 256; ++i) b.push_erase(Key{1, 99, 0});
  b.drain(8000);
  r = lookup_now(b, k, 2);
  b.check(r.blkgen == gen0, "generation did not wrap to its old value");
  b.check(!r.hit, "wrapped generation revived the entry");
  return finish(b, true);
}

Key fill_set(Bench& b, uint32_t set_index, std::vector<Key>& keys) {
  keys = keys_in_set(b.model(), set_index, 9, 7);
  for (int i = 0; i < 8; ++i) b.push_update(make_update(keys[i], 1, kPtLevels[1], i));
  b.drain();
  return keys[3];
}

bool test_parity_tag_a(Bench& b) {
  std::vector<Key> keys;
  Key k = fill_set(b, 21, keys);
  uint32_t si = b.model().set_index(k);
  int way = b.model().way_of(k);
  b.flip(kArrayTagA, 0, si, way * kTagWayBits + 20);
  LookupResult r = lookup_now(b, k, 1);
  b.check(!r.hit && r.parity_error, "corrupt tag A not a parity miss");
  b.drain();
  b.check(!lookup_now(b, k, 1).hit, "scrubbed way still hits");
  // The scrubbed way is taken ahead of the oldest way.
  b.push_update(make_update(keys[8], 1, kPtLevels[1], 9));
  b.drain();
  b.check(b.model().way_of(keys[8]) == way, "model did not reuse the failed way");
  b.check(lookup_now(b, keys[0], 1).hit, "oldest way evicted instead of the failed one");
  b.check(lookup_now(b, keys[8], 1).hit, "new key missing");
  return finish(b, true);
}

bool test_parity_data_a(Bench& b) {
  std::vector<Key> keys;
  Key k = fill_set(b, 22, keys);
  uint32_t si = b.model().set_index(k);
  int way = b.model().way_of(k);
  b.flip(kArrayDataA, way, si, 110);
  LookupResult r = lookup_now(b, k, 1);
  b.check(!r.hit && r.parity_error, "corrupt data A not a parity miss");
  b.drain();
  b.check(lookup_now(b, keys[5], 1).hit, "neighbour lost");
  b.check(!lookup_now(b, k, 1).hit, "scrubbed way still hits");
  b.push_update(make_update(k, 1, kPtLevels[1], 3));
  b.drain();
  r = lookup_now(b, k, 1);
  b.check(r.hit && r.conf == 1, "reallocated entry wrong");
  return finish(b, true);
}

bool test_parity_tag_b(Bench& b) {
  std::vector<Key> keys;
  Key k = fill_set(b, 23, keys);
  uint32_t si = b.model().set_index(k);
  int way = b.model().way_of(k);
  b.flip(kArrayTagB, 0, si, way * kTagWayBits + 22);
  b.check(lookup_now(b, k, 1).hit, "copy A lookup hurt by a copy B fault");
  b.push_update(make_update(keys[8], 1, kPtLevels[1], 9));
  b.drain();
  b.check(b.counts().update_parity_seen == 1, "copy B fault not reported by the update pipeline");
  b.check(!lookup_now(b, k, 1).hit, "failed way not cleared");
  b.check(lookup_now(b, keys[0], 1).hit, "oldest way evicted instead of the failed one");
  return finish(b, true);
}

bool test_parity_data_b(Bench& b) {
  std::vector<Key> keys;
  Key k = fill_set(b, 24, keys);
  uint32_t si = b.model().set_index(k);
  int way = b.model().way_of(k);
  b.flip(kArrayDataB, way, si, 3);
  b.push_update(make_update(k, 2, kPtLevels[2], 4));
  b.drain();
  b.check(!lookup_now(b, k, 1).hit, "merge kept levels of a failed data word");
  LookupResult r = lookup_now(b, k, 2);
  b.check(r.hit && r.conf == 1, "reallocated entry wrong");
  // Erase also clears a failed way of another block in its sets.
  b.flip(kArrayTagB, 0, si, b.model().way_of(keys[6]) * kTagWayBits + 2);
  b.push_erase(Key{k.die, k.block, 0});
  b.drain();
  b.check(!lookup_now(b, keys[6], 1).hit, "erase did not clear the failed way");
  b.check(!lookup_now(b, k, 2).hit, "erase did not clear the block");
  return finish(b, true);
}

// Bit faults in both copies between bursts of traffic. Every parity event must
// name the lookup, update or erase that found it, which the bench checks.
bool test_parity_random_keys(Bench& b) {
  std::vector<Key> blocks;
  for (int i = 0; i < 48; ++i) blocks.push_back({int(b.rng()() % 4), int(b.rng()() % 16384), 0});
  for (int round = 0; round < 40; ++round) {
    b.drain();
    Key target = blocks[b.rng()() % blocks.size()];
    target.zone = int(b.rng()() % 4);
    uint32_t si = b.model().set_index(target);
    int array_id = int(b.rng()() % 4);
    int way = int(b.rng()() % 8);
    int bit = (array_id < kArrayDataA) ? way * kTagWayBits + int(b.rng()() % kTagWayBits)
                                       : int(b.rng()() % 130);
    b.flip(array_id, way, si, bit);
    for (int i = 0; i < 120; ++i) {
      if (b.queued() < 2 && b.rng()() % 100 < 30) {
        Key k = blocks[b.rng()() % blocks.size()];
        k.zone = int(b.rng()() % 4);
        int pt = int(b.rng()() % 4);
        b.push_update(make_update(k, pt, kPtLevels[pt], int(b.rng()() % 3)));
      }
      if (b.rng()() % 100 < 2) b.push_erase(blocks[b.rng()() % blocks.size()]);
      if (b.rng()() % 4 != 0) {
        Key k = (b.rng()() % 3 == 0) ? target : blocks[b.rng()() % blocks.size()];
        if (k.die != target.die || k.block != target.block) k.zone = int(b.rng()() % 4);
        b.step(LookupDrive{k, int(b.rng()() % 4)});
      } else {
        b.step();
      }
    }
  }
  bool ok = finish(b, true);
  const auto& c = b.counts();
  std::printf("  %" PRIu64 " parity events, %" PRIu64 " of them from the update pipeline\n",
              c.parity_seen, c.update_parity_seen);
  b.check(c.parity_seen > 20 && c.update_parity_seen > 5, "too few parity events to judge");
  return ok && b.errors() == 0;
}

// A lookup and an update that find parity errors in one cycle raise two events and
// one count pulse. The update is started at several distances ahead of a run of
// lookups of the same bad way, until the two pulses meet.
bool test_parity_both_sources(Bench& b) {
  const Key k{1, 777, 2};
  for (int delay = 0; delay < 12 && b.counts().both_parity_seen == 0; ++delay) {
    b.drain();
    b.push_update(make_update(k, 1, kPtLevels[1], 1));
    b.drain();
    uint32_t si = b.model().set_index(k);
    int way = b.model().way_of(k);
    b.flip(kArrayTagA, 0, si, way * kTagWayBits + 3);
    b.flip(kArrayTagB, 0, si, way * kTagWayBits + 3);
    b.push_update(make_update(k, 1, kPtLevels[1], 1));
    for (int i = 0; i < delay; ++i) b.step();
    for (int i = 0; i < 8; ++i) b.step(LookupDrive{k, 1});
  }
  bool ok = finish(b, true);
  b.check(b.counts().both_parity_seen > 0, "no cycle with parity events from both sources");
  return ok && b.errors() == 0;
}

// Random traffic on a small key pool, one lookup per cycle, updates and erases mixed.
bool run_random(Bench& b, int cycles, int update_percent, int erase_per_mille, int gap_percent) {
  std::vector<Key> blocks;
  for (int i = 0; i < 160; ++i) blocks.push_back({int(b.rng()() % 4), int(b.rng()() % 16384), 0});
  b.set_gap_rate(gap_percent);
  for (int i = 0; i < cycles; ++i) {
    if (b.queued() < 2 && int(b.rng()() % 100) < update_percent) {
      Key k = blocks[b.rng()() % blocks.size()];
      k.zone = int(b.rng()() % 4);
      int pt = int(b.rng()() % 4);
      int gen = (b.rng()() % 10 == 0) ? kGenStale : kGenCurrent;
      b.push_update(make_update(k, pt, kPtLevels[pt], int(b.rng()() % 3), gen));
    }
    if (int(b.rng()() % 1000) < erase_per_mille) b.push_erase(blocks[b.rng()() % blocks.size()]);
    if (b.rng()() % 10 != 0) {
      Key k = blocks[b.rng()() % blocks.size()];
      k.zone = int(b.rng()() % 4);
      b.step(LookupDrive{k, int(b.rng()() % 4)});
    } else {
      b.step();
    }
  }
  b.set_gap_rate(0);
  bool ok = finish(b, true);
  const auto& c = b.counts();
  std::printf("  %" PRIu64 " lookups (%" PRIu64 " hits), %" PRIu64 " updates, %" PRIu64
              " erases, %" PRIu64 " drops\n",
              c.lookups, c.hits, c.updates_accepted, c.erases_accepted, c.drops_seen);
  if (c.hits == 0 || c.drops_seen == 0) {
    b.error("random run did not reach hits and drops");
    ok = false;
  }
  return ok && b.errors() == 0;
}

bool test_random_a(Bench& b) { return run_random(b, 20000, 70, 10, 20); }
bool test_random_b(Bench& b) { return run_random(b, 20000, 95, 3, 0); }

// Design review row 14: one lookup and one update every cycle, erases mixed in.
bool test_sustained(Bench& b) {
  std::vector<Key> blocks;
  for (int i = 0; i < 100; ++i) blocks.push_back({int(b.rng()() % 4), int(b.rng()() % 16384), 0});
  const int cycles = 10000;
  uint64_t start_updates = b.counts().updates_accepted;
  uint64_t start_erases = b.counts().erases_accepted;
  for (int i = 0; i < cycles; ++i) {
    while (b.queued() < 3) {
      Key k = blocks[b.rng()() % blocks.size()];
      k.zone = int(b.rng()() % 4);
      int pt = int(b.rng()() % 4);
      b.push_update(make_update(k, pt, kPtLevels[pt], int(b.rng()() % 2)));
    }
    if (i % 100 == 50) b.push_erase(blocks[b.rng()() % blocks.size()]);
    Key k = blocks[b.rng()() % blocks.size()];
    k.zone = int(b.rng()() % 4);
    b.step(LookupDrive{k, int(b.rng()() % 4)});
  }
  uint64_t updates = b.counts().updates_accepted - start_updates;
  uint64_t erases = b.counts().erases_accepted - start_erases;
  std::printf("  %d cycles: %" PRIu64 " updates and %" PRIu64 " erases accepted\n", cycles, updates,
              erases);
  b.check(updates + 5 * erases + 8 >= uint64_t(cycles), "update throughput below one per free slot");
  b.check(erases >= uint64_t(cycles / 100) - 1, "erases starved");
  return finish(b, true);
}

// An erase, lookups of the erased entry at every cycle from its handshake to
// eight cycles after, then each lookup's job sends its update. A lookup that
// still hit the entry read the old generation, so its update must be dropped
// and its stale offsets must not come back.
bool test_erase_lookup_window(Bench& b) {
  const Key k{6, 2222, 2};
  const int pt = 1;
  const int offsets_max = 8;
  bool ok = true;
  b.push_update(make_update(k, pt, kPtLevels[pt], 40));
  b.drain();
  const LookupResult before = lookup_now(b, k, pt);
  b.check(before.hit, "entry not written before the erase");

  // Lookups every cycle from the erase offer on, to find the handshake cycle.
  b.clear_seen_lookups();
  b.push_erase(Key{k.die, k.block, 0});
  uint64_t handshake = 0;
  bool accepted = false;
  for (int i = 0; i < 40; ++i) {
    const uint64_t erases = b.counts().erases_accepted;
    const uint64_t cycle = b.cycle();
    b.step(LookupDrive{k, pt});
    if (!accepted && b.counts().erases_accepted != erases) {
      accepted = true;
      handshake = cycle;
    }
    if (accepted && cycle >= handshake + offsets_max) break;
  }
  b.step();
  b.step();
  b.check(accepted, "erase never accepted");

  // Each job whose lookup came at offset 0 to 8 sends its update, carrying the
  // generation and offsets it read. A job that missed sends fresh offsets.
  int hits = 0;
  int new_generation = 0;
  std::vector<Update> stale;
  for (const auto& seen : b.seen_lookups()) {
    if (seen.cycle < handshake || seen.cycle > handshake + offsets_max) continue;
    const int offset = int(seen.cycle - handshake);
    if (seen.result.hit && seen.result.blkgen != before.blkgen) {
      b.error("lookup at offset %d hit the erased entry with the new generation", offset);
      ok = false;
    }
    if (seen.result.blkgen != before.blkgen) ++new_generation;
    Update u = make_update(k, pt, kPtLevels[pt], 50 + offset, seen.result.blkgen);
    if (seen.result.hit) {
      ++hits;
      u.offsets = seen.result.offsets;
      stale.push_back(u);
    }
    b.push_update(u);
  }
  const uint64_t drops_before = b.counts().drops_seen;
  b.drain();
  const uint64_t old_generation = uint64_t(offsets_max + 1 - new_generation);
  if (b.counts().drops_seen - drops_before != old_generation) {
    b.error("%" PRIu64 " updates dropped, %" PRIu64 " jobs read the old generation",
            b.counts().drops_seen - drops_before, old_generation);
    ok = false;
  }
  const LookupResult after = lookup_now(b, k, pt);
  for (const Update& u : stale) {
    if (after.hit && after.offsets == u.offsets) {
      b.error("stale offsets of the erased entry came back");
      ok = false;
    }
  }
  if (hits == 0 || new_generation == 0) {
    b.error("window not covered: %d hits, %d lookups with the new generation", hits, new_generation);
    ok = false;
  }
  std::printf("  %d of %d lookups hit the erased entry, %d read the new generation\n", hits,
              offsets_max + 1, new_generation);
  return finish(b, ok);
}

// The erase clears zone sets 0 to 3 in consecutive slots and bumps the
// generation in the fifth. One zone is looked up at every cycle from the erase
// handshake on, once per zone with all four zones cached. Zone 0's first miss
// is measured, and zone z and the new generation must follow by their slot
// distance from zone 0.
bool test_erase_zone_order(Bench& b) {
  const Key block{11, 3030, 0};
  const int pt = 2;
  const int window = 16;
  bool ok = true;
  std::array<int, 4> first_miss{};
  std::array<int, 4> first_new_gen{};
  for (int zone = 0; zone < 4; ++zone) {
    for (int z = 0; z < 4; ++z) {
      b.push_update(make_update(Key{block.die, block.block, z}, pt, kPtLevels[pt], 60 + z));
    }
    b.drain();
    int cached = 0;
    for (int z = 0; z < 4; ++z) cached += lookup_now(b, Key{block.die, block.block, z}, pt).hit;
    b.check(cached == 4, "zone entries not all cached before the erase");
    b.clear_seen_lookups();
    lookup_now(b, Key{block.die, block.block, zone}, pt);
    const int old_gen = b.seen_lookups().back().result.blkgen;

    // Lookups every cycle from the erase offer on, to find the handshake cycle.
    const Key k{block.die, block.block, zone};
    b.clear_seen_lookups();
    b.push_erase(block);
    uint64_t handshake = 0;
    bool accepted = false;
    for (int i = 0; i < 40; ++i) {
      const uint64_t erases = b.counts().erases_accepted;
      const uint64_t cycle = b.cycle();
      b.step(LookupDrive{k, pt});
      if (!accepted && b.counts().erases_accepted != erases) {
        accepted = true;
        handshake = cycle;
      }
      if (accepted && cycle >= handshake + window) break;
    }
    b.step();
    b.step();
    b.check(accepted, "erase never accepted");

    // Hits and the old generation form a prefix of the window.
    first_miss[zone] = -1;
    first_new_gen[zone] = -1;
    for (const auto& seen : b.seen_lookups()) {
      if (seen.cycle < handshake || seen.cycle > handshake + window) continue;
      const int offset = int(seen.cycle - handshake);
      if (!seen.result.hit && first_miss[zone] < 0) first_miss[zone] = offset;
      if (seen.result.hit && first_miss[zone] >= 0) {
        b.error("zone %d hit again at offset %d after missing at %d", zone, offset, first_miss[zone]);
        ok = false;
      }
      const bool new_gen = seen.result.blkgen != old_gen;
      if (new_gen && first_new_gen[zone] < 0) first_new_gen[zone] = offset;
      if (!new_gen && first_new_gen[zone] >= 0) {
        b.error("zone %d read the old generation at offset %d after the new one", zone, offset);
        ok = false;
      }
    }
    if (first_miss[zone] <= 0 || first_new_gen[zone] < 0) {
      b.error("zone %d: first miss at offset %d, new generation at %d, window not covered", zone,
              first_miss[zone], first_new_gen[zone]);
      ok = false;
    }
    b.drain();
  }

  const int base = first_miss[0] - hcache::erase_zone_slot(0);
  for (int zone = 0; zone < 4; ++zone) {
    const int want_miss = base + hcache::erase_zone_slot(zone);
    const int want_gen = base + hcache::kEraseBumpSlot;
    if (first_miss[zone] != want_miss) {
      b.error("zone %d turned into a miss at offset %d, expected %d", zone, first_miss[zone], want_miss);
      ok = false;
    }
    if (first_new_gen[zone] != want_gen) {
      b.error("zone %d read the new generation from offset %d, expected %d", zone, first_new_gen[zone], want_gen);
      ok = false;
    }
  }
  std::printf("  first miss at offsets %d %d %d %d, new generation at %d\n", first_miss[0], first_miss[1],
              first_miss[2], first_miss[3], first_new_gen[0]);
  return finish(b, ok);
}

// Erases of other blocks bump every generation slot, the warm entries' slots
// included, and must leave the entries valid. A job that looks up after those
// erases reads the moved generation, so its update is kept.
bool test_unrelated_erases_keep_entries(Bench& b) {
  CacheModel& m = b.model();
  const int warm_count = 64;
  const int pt = 2;
  bool ok = true;

  // Warm entries of different blocks, never more than a set holds.
  std::vector<Key> warm;
  std::vector<int> set_fill(m.sets(), 0);
  for (int i = 0; int(warm.size()) < warm_count; ++i) {
    Key k{(i * 37) % 128, (300 + i * 211) % (1 << 14), i % 4};
    if (set_fill[m.set_index(k)] == kWays) continue;
    ++set_fill[m.set_index(k)];
    warm.push_back(k);
  }
  auto is_warm_block = [&](int die, int block) {
    for (const Key& k : warm) {
      if (k.die == die && k.block == block) return true;
    }
    return false;
  };
  for (int i = 0; i < warm_count; ++i) b.push_update(make_update(warm[i], pt, kPtLevels[pt], i));
  b.drain();
  std::vector<uint8_t> warm_gen;
  for (const Key& k : warm) {
    b.check(lookup_now(b, k, pt).hit, "warm entry missing before the erases");
    warm_gen.push_back(m.gen_of(k));
  }

  // One erase of another block for every generation slot.
  std::vector<Key> erased(hcache::kGenEntries);
  std::vector<bool> found(hcache::kGenEntries, false);
  int slots = 0;
  for (int die = 0; die < 128 && slots < hcache::kGenEntries; ++die) {
    for (int block = 0; block < (1 << 14) && slots < hcache::kGenEntries; ++block) {
      Key k{die, block, 0};
      const uint32_t gi = m.gen_index(k);
      if (found[gi] || is_warm_block(die, block)) continue;
      found[gi] = true;
      erased[gi] = k;
      ++slots;
    }
  }
  b.check(slots == hcache::kGenEntries, "no block found for some generation slot");
  const uint64_t drops_before = b.counts().drops_seen;
  for (const Key& k : erased) b.push_erase(k);
  b.drain(30000);
  int moved = 0;
  for (size_t i = 0; i < warm.size(); ++i) moved += m.gen_of(warm[i]) != warm_gen[i];
  b.check(moved == warm_count, "an erase missed the generation slot of a warm entry");

  // Every warm entry hits, and each job updates with the generation it read.
  // Hits and generations are taken from the design's results.
  int hits = 0;
  for (int i = 0; i < warm_count; ++i) {
    b.clear_seen_lookups();
    lookup_now(b, warm[i], pt);
    const LookupResult r = b.seen_lookups().back().result;
    if (r.hit) ++hits;
    b.push_update(make_update(warm[i], pt, kPtLevels[pt], 100 + i, r.blkgen));
  }
  b.drain();
  if (hits != warm_count) {
    b.error("%d of %d warm entries hit after 2048 unrelated erases", hits, warm_count);
    ok = false;
  }
  const uint64_t job_drops = b.counts().drops_seen - drops_before;
  if (job_drops != 0) {
    b.error("%" PRIu64 " updates of jobs whose blocks were not erased were dropped", job_drops);
    ok = false;
  }
  for (int i = 0; i < warm_count; ++i) {
    b.clear_seen_lookups();
    lookup_now(b, warm[i], pt);
    const LookupResult r = b.seen_lookups().back().result;
    const Update u = make_update(warm[i], pt, kPtLevels[pt], 100 + i);
    bool applied = r.hit;
    for (int l = 0; l < kLevels; ++l) {
      if (((kPtLevels[pt] >> l) & 1u) && r.offsets[l] != u.offsets[l]) applied = false;
    }
    if (!applied) {
      b.error("update of warm entry %d not applied", i);
      ok = false;
    }
  }

  // A job looks up, then another block of its generation slot is erased, then
  // the job updates. The slot moved, so the update is dropped although the
  // job's own block was not erased, and the entry keeps its old offsets.
  const Key& k = warm[0];
  b.clear_seen_lookups();
  lookup_now(b, k, pt);
  const LookupResult before = b.seen_lookups().back().result;
  Key other{};
  bool other_found = false;
  for (int die = 127; die >= 0 && !other_found; --die) {
    for (int block = (1 << 14) - 1; block >= 0 && !other_found; --block) {
      if (m.gen_index(Key{die, block, 0}) != m.gen_index(k) || is_warm_block(die, block)) continue;
      other = Key{die, block, 0};
      other_found = true;
    }
  }
  b.check(other_found, "no other block shares the generation slot");
  const uint64_t shared_before = b.counts().drops_seen;
  b.push_erase(other);
  b.drain();
  b.push_update(make_update(k, pt, kPtLevels[pt], 200, before.blkgen));
  b.drain();
  const bool dropped = b.counts().drops_seen != shared_before;
  b.clear_seen_lookups();
  lookup_now(b, k, pt);
  const LookupResult after = b.seen_lookups().back().result;
  b.check(after.hit && after.offsets == before.offsets, "entry changed by the erase of another block");
  std::printf("  %d of %d warm entries hit after %d erases of other blocks, %" PRIu64 " job updates dropped\n",
              hits, warm_count, hcache::kGenEntries, job_drops);
  std::printf("  update of die %d block %d after an erase of die %d block %d in its generation slot: %s\n",
              k.die, k.block, other.die, other.block,
              dropped ? "dropped (the slot is shared, known limitation)" : "applied");
  return finish(b, ok);
}

// Random traffic with both readies checked against flips of both valids in every cycle.
bool test_ready_independent_of_valid(Bench& b) {
  b.set_probe_readies(true);
  bool ok = run_random(b, 4000, 80, 40, 10);
  b.set_probe_readies(false);
  const auto& r = b.ready_changes();
  std::printf("  %" PRIu64 " cycles probed, upd_ready moved %" PRIu64 " times, s_erase_ready %" PRIu64
              " times\n",
              r.probes, r.upd, r.erase);
  if (r.upd != 0 || r.erase != 0) {
    b.error("a ready depends on a valid of the same cycle");
    ok = false;
  }
  return ok && b.errors() == 0;
}

// WORDLINE INTERPOLATION
Update make_offsets_update(const Key& key, int pt, const std::array<int, kLevels>& values) {
  Update u;
  u.key = key;
  u.pt = pt;
  u.levels = 0x7fff;
  for (int l = 0; l < kLevels; ++l) u.offsets[l] = uint8_t(values[l] & 0xff);
  u.blkgen = kGenCurrent;
  return u;
}

// A lookup followed by the cycles up to its first-read offsets.
const Bench::SeenLookup& lookup_first_now(Bench& b, const Key& key, int pt, const Neighbour& nbr,
                                          bool nbr_noise = true) {
  b.step(LookupDrive{key, pt, nbr, nbr_noise});
  for (int i = 0; i < 3; ++i) b.step();
  const Bench::SeenLookup& seen = b.seen_lookups().back();
  b.check(seen.first_seen, "first-read offsets of the last lookup not seen");
  return seen;
}

// Rounded (d * t / 16), halves away from zero, worked in doubles apart from the model.
int expected_correction(int difference, int weight) {
  const double exact = double(difference) * double(weight) / 16.0;
  const double magnitude = std::floor(std::fabs(exact) + 0.5);
  return exact < 0 ? -int(magnitude) : int(magnitude);
}

// Every difference from -127 to +127 at every weight from 0 to 15, fifteen
// differences to a pair of entries, toward the zone below and the zone above.
bool test_interp_arithmetic(Bench& b) {
  std::vector<int> differences;
  for (int d = -127; d <= 127; ++d) differences.push_back(d);
  std::shuffle(differences.begin(), differences.end(), b.rng());
  std::vector<std::array<bool, 255>> covered(16);
  for (auto& row : covered) row.fill(false);
  int pair = 0;
  for (size_t start = 0; start < differences.size(); start += kLevels, ++pair) {
    const int zone = 1 + (pair & 1);
    const int nbr_zone = (pair & 1) ? zone + 1 : zone - 1;
    const Key key{20 + pair % 3, 500 + pair, zone};
    const Key nbr_key{key.die, key.block, nbr_zone};
    std::array<int, kLevels> z{};
    std::array<int, kLevels> n{};
    for (int l = 0; l < kLevels; ++l) {
      const int d = (start + l < differences.size()) ? differences[start + l] : int(b.rng()() % 255) - 127;
      const int low = std::max(-64, -64 - d);
      const int high = std::min(63, 63 - d);
      z[l] = low + int(b.rng()() % uint32_t(high - low + 1));
      n[l] = z[l] + d;
    }
    b.push_update(make_offsets_update(key, 0, z));
    b.push_update(make_offsets_update(nbr_key, 0, n));
    b.drain();
    for (int t = 0; t < 16; ++t) {
      const auto& seen = lookup_first_now(b, key, 0, Neighbour{true, nbr_zone, t, 1});
      b.check(seen.result.hit && seen.qualified, "interpolation pair did not qualify");
      for (int l = 0; l < kLevels; ++l) {
        const int d = n[l] - z[l];
        const int want = z[l] + expected_correction(d, t);
        const int got = hcache::offset_value(seen.first[l]);
        if (got != want) {
          b.error("zone %d toward %d, weight %d, level %d: z %d n %d, first read %d, expected %d", zone,
                  nbr_zone, t, l, z[l], n[l], got, want);
        } else {
          covered[t][d + 127] = true;
        }
      }
    }
  }
  int missing = 0;
  for (const auto& row : covered) missing += int(std::count(row.begin(), row.end(), false));
  if (missing != 0) b.error("%d of 4080 weight and difference pairs not checked", missing);
  std::printf("  %d entry pairs, 4080 weight and difference pairs checked\n", pair);
  return finish(b, true);
}

// Each rule that keeps the correction at zero, one at a time, next to a
// lookup that does interpolate.
bool test_interp_qualification(Bench& b) {
  const Key z1{30, 4321, 1};
  const Key z2{30, 4321, 2};
  std::array<int, kLevels> low{};
  std::array<int, kLevels> high{};
  for (int l = 0; l < kLevels; ++l) {
    low[l] = -20 + l;
    high[l] = 30 - 2 * l;
  }
  // Zone 1 holds page types 0 and 1 at confidence 5, zone 2 page type 0 at 3.
  b.push_update(make_offsets_update(z1, 0, low));
  for (int i = 0; i < 5; ++i) b.push_update(make_offsets_update(z1, 1, low));
  for (int i = 0; i < 3; ++i) b.push_update(make_offsets_update(z2, 0, high));
  b.drain();
  b.check(lookup_now(b, z1, 0).conf == 5 && lookup_now(b, z2, 0).conf == 3, "set-up confidences wrong");

  struct Case {
    const char* name;
    Key key;
    int pt;
    Neighbour nbr;
    bool qualifies;
  };
  const Case cases[] = {
      {"toward the zone above", z1, 0, {true, 2, 8, 3}, true},
      {"toward the zone below", z2, 0, {true, 1, 8, 3}, true},
      {"no neighbour", z1, 0, {false, 2, 8, 0}, false},
      {"neighbour key missing", z1, 0, {true, 0, 8, 0}, false},
      {"neighbour without the page type", z1, 1, {true, 2, 8, 0}, false},
      {"neighbour below min_conf", z1, 0, {true, 2, 8, 4}, false},
      {"zone below min_conf", z2, 0, {true, 1, 8, 4}, false},
      {"both at min_conf", z2, 0, {true, 1, 8, 3}, true},
      {"weight zero", z1, 0, {true, 2, 0, 0}, true},
      {"zone miss", Key{30, 4321, 3}, 0, {true, 2, 8, 0}, false},
  };
  // Without a neighbour, the other fields name a neighbour that would
  // qualify, and the other half still holds zone 2's set from the case before.
  for (const Case& c : cases) {
    const auto& seen = lookup_first_now(b, c.key, c.pt, c.nbr, false);
    const bool zone_hit = c.key.zone != 3;
    if (seen.result.hit != zone_hit || seen.qualified != c.qualifies) {
      b.error("%s: hit %d qualified %d", c.name, seen.result.hit, seen.qualified);
    }
    const bool moved = !hcache::same_levels(seen.first, seen.result.offsets);
    const bool should_move = c.qualifies && c.nbr.weight != 0;
    if (moved != should_move) b.error("%s: first read %s the zone's offsets", c.name, moved ? "differs from" : "equals");
    if (!zone_hit && seen.first != std::array<uint8_t, kLevels>{}) b.error("%s: first read not zero", c.name);
  }
  return finish(b, true);
}

// Parity errors in the neighbour's set alone, and in both sets in one lookup.
bool test_interp_parity(Bench& b) {
  const Key zone{31, 777, 1};
  const Key nbr{31, 777, 2};
  std::array<int, kLevels> values{};
  for (int l = 0; l < kLevels; ++l) values[l] = 10 + l;
  b.push_update(make_offsets_update(zone, 0, values));
  for (int l = 0; l < kLevels; ++l) values[l] = -10 - 3 * l;
  b.push_update(make_offsets_update(nbr, 0, values));
  b.drain();
  const Neighbour toward{true, 2, 12, 1};
  CacheModel& m = b.model();
  const uint32_t zone_set = m.set_index(zone);
  const uint32_t nbr_set = m.set_index(nbr);
  b.check((zone_set ^ nbr_set) & 1u, "neighbour set in the zone's half");
  const int spare_way = kWays - 1;
  b.check(m.way_of(zone) != spare_way && m.way_of(nbr) != spare_way, "spare way in use");

  b.check(lookup_first_now(b, zone, 0, toward).qualified, "clean pair did not qualify");

  // Tag of an unused way in the neighbour's set.
  uint64_t parity_before = b.counts().nbr_parity_seen;
  b.flip(kArrayTagA, 0, nbr_set, spare_way * kTagWayBits + 4);
  const auto& tag_seen = lookup_first_now(b, zone, 0, toward);
  b.check(tag_seen.result.hit && !tag_seen.result.parity_error && tag_seen.nbr_parity,
          "neighbour tag error not a neighbour parity event beside a zone hit");
  b.check(!tag_seen.qualified && hcache::same_levels(tag_seen.first, tag_seen.result.offsets),
          "neighbour tag error did not zero the correction");
  b.check(b.counts().nbr_parity_seen == parity_before + 1, "neighbour parity events not one");
  b.drain();
  b.check(lookup_first_now(b, zone, 0, toward).qualified, "neighbour set not cleaned up");

  // Data of the neighbour's own way.
  b.flip(kArrayDataA, m.way_of(nbr), nbr_set, 40);
  const auto& data_seen = lookup_first_now(b, zone, 0, toward);
  b.check(data_seen.result.hit && data_seen.nbr_parity && !data_seen.qualified,
          "neighbour data error not a neighbour parity event beside a zone hit");
  b.drain();
  b.check(!lookup_now(b, nbr, 0).hit, "failed neighbour way not cleaned up");
  b.push_update(make_offsets_update(nbr, 0, values));
  b.drain();
  b.check(lookup_first_now(b, zone, 0, toward).qualified, "rewritten neighbour did not qualify");

  // Both sets in one lookup: two events, one count, the zone's set cleaned up.
  b.flip(kArrayTagA, 0, zone_set, spare_way * kTagWayBits + 9);
  b.flip(kArrayTagA, 0, nbr_set, spare_way * kTagWayBits + 11);
  const uint64_t both_before = b.counts().zone_and_nbr_parity_seen;
  const auto& both_seen = lookup_first_now(b, zone, 0, toward);
  b.check(both_seen.result.hit && both_seen.result.parity_error && both_seen.nbr_parity,
          "errors in both sets not two parity events");
  b.check(b.counts().zone_and_nbr_parity_seen == both_before + 1, "the two events not in one cycle");
  b.check(!both_seen.qualified, "correction not zero with errors in both sets");
  b.drain();
  const auto& after_seen = lookup_first_now(b, zone, 0, toward);
  b.check(!after_seen.result.parity_error && after_seen.nbr_parity,
          "clean-up did not take the zone's set ahead of the neighbour's");
  b.drain();
  const auto& clean_seen = lookup_first_now(b, zone, 0, toward);
  b.check(!clean_seen.result.parity_error && !clean_seen.nbr_parity && clean_seen.qualified,
          "sets not clean after two clean-ups");
  return finish(b, true);
}

// The neighbour is rewritten between lookups, and again while lookups run
// every cycle, so the first read follows whichever entry the lookup read.
bool test_interp_nbr_change(Bench& b) {
  const Key zone{32, 9000, 2};
  const Key nbr{32, 9000, 1};
  std::array<int, kLevels> z{};
  std::array<int, kLevels> n{};
  for (int l = 0; l < kLevels; ++l) {
    z[l] = 5 * l - 30;
    n[l] = 40 - 3 * l;
  }
  b.push_update(make_offsets_update(zone, 3, z));
  b.push_update(make_offsets_update(nbr, 3, n));
  b.drain();
  const Neighbour toward{true, 1, 7, 1};
  std::array<uint8_t, kLevels> first_before = lookup_first_now(b, zone, 3, toward).first;
  for (int l = 0; l < kLevels; ++l) {
    b.check(hcache::offset_value(first_before[l]) == z[l] + expected_correction(n[l] - z[l], 7),
            "first read before the change");
  }
  for (int l = 0; l < kLevels; ++l) n[l] = -n[l];
  b.push_update(make_offsets_update(nbr, 3, n));
  b.drain();
  std::array<uint8_t, kLevels> first_after = lookup_first_now(b, zone, 3, toward).first;
  for (int l = 0; l < kLevels; ++l) {
    b.check(hcache::offset_value(first_after[l]) == z[l] + expected_correction(n[l] - z[l], 7),
            "first read after the change");
  }
  // Changes in flight: rewrite, evict by erase and rewrite again under
  // lookups in every cycle. The bench accepts old or new neighbour entries.
  for (int round = 0; round < 6; ++round) {
    for (int l = 0; l < kLevels; ++l) n[l] = int(b.rng()() % 128) - 64;
    b.push_update(make_offsets_update(nbr, 3, n));
    if (round == 3) {
      b.push_erase(Key{nbr.die, nbr.block, 0});
      b.push_update(make_offsets_update(zone, 3, z));
      b.push_update(make_offsets_update(nbr, 3, n));
    }
    for (int i = 0; i < 16; ++i) b.step(LookupDrive{zone, 3, Neighbour{true, 1, i % 16, 1}});
  }
  return finish(b, true);
}

// Lookups in every cycle, most with a neighbour, with updates, erases and
// copy A bit faults mixed in.
bool test_interp_random(Bench& b) {
  std::vector<Key> blocks;
  for (int i = 0; i < 40; ++i) blocks.push_back({int(b.rng()() % 4), int(b.rng()() % 16384), 0});
  b.set_gap_rate(10);
  for (int i = 0; i < 20000; ++i) {
    if (b.queued() < 2 && b.rng()() % 100 < 60) {
      Key k = blocks[b.rng()() % blocks.size()];
      k.zone = int(b.rng()() % 4);
      int pt = int(b.rng()() % 4);
      int gen = (b.rng()() % 20 == 0) ? kGenStale : kGenCurrent;
      b.push_update(make_update(k, pt, kPtLevels[pt], int(b.rng()() % 3) + (k.zone << 2), gen));
    }
    if (b.rng()() % 1000 < 5) b.push_erase(blocks[b.rng()() % blocks.size()]);
    if (i % 1500 == 700) {
      Key k = blocks[b.rng()() % blocks.size()];
      k.zone = int(b.rng()() % 4);
      const int array_id = (b.rng()() & 1) ? kArrayTagA : kArrayDataA;
      const int way = int(b.rng()() % kWays);
      const int bit = array_id == kArrayTagA ? way * kTagWayBits + int(b.rng()() % kTagWayBits)
                                             : int(b.rng()() % 130);
      b.flip(array_id, way, b.model().set_index(k), bit);
    }
    Key k = blocks[b.rng()() % blocks.size()];
    k.zone = int(b.rng()() % 4);
    Neighbour nbr;
    if (b.rng()() % 10 < 8) {
      const bool below = (k.zone == 3) || (k.zone != 0 && (b.rng()() & 1));
      nbr = Neighbour{true, below ? k.zone - 1 : k.zone + 1, int(b.rng()() % 16), int(b.rng()() % 3)};
    }
    b.step(LookupDrive{k, int(b.rng()() % 4), nbr});
  }
  b.set_gap_rate(0);
  bool ok = finish(b, true);
  const auto& c = b.counts();
  std::printf("  %" PRIu64 " lookups (%" PRIu64 " with a neighbour, %" PRIu64 " hits), %" PRIu64
              " first reads interpolated, %" PRIu64 " neighbour parity events\n",
              c.lookups, c.nbr_lookups, c.hits, c.interpolated, c.nbr_parity_seen);
  b.check(c.firsts_checked == c.lookups, "not every lookup's first read was checked");
  b.check(c.group_results == c.lookups, "not every lookup's group fields were checked");
  b.check(c.interpolated > 500 && c.nbr_parity_seen > 0, "too few interpolations or neighbour errors to judge");
  return ok && b.errors() == 0;
}

// EDGE EXTRAPOLATION AND CLAMP
int expected_clamp(int value, int low, int high) {
  if (value < low) return low;
  if (value > high) return high;
  return value;
}

LevelMap uniform_map(int pt, int low, int high) {
  LevelMap map{};
  for (int l = 0; l < kLevels; ++l) map[l] = LevelRange{pt, low, high};
  return map;
}

LevelMap bench_map(int low, int high) {
  LevelMap map{};
  for (int l = 0; l < kLevels; ++l) map[l] = LevelRange{kMapPt[l], low, high};
  return map;
}

// First read of one level worked from the specification's formulas: z plus
// or minus the rounded correction, then the clamp when the level is the
// page type's. Without a qualified neighbour, weight is 0.
struct LevelExpect {
  int value;
  bool clamped;
};

LevelExpect expected_level(int z, int n, int weight, bool extrap, const LevelRange& range, int pt,
                           int term = 0) {
  const int correction = expected_correction(n - z, weight);
  const int predicted = (extrap ? z - correction : z + correction) + term;
  if (range.pt != pt) return {((predicted + 64) & 0x7f) - 64, false};
  const int value = expected_clamp(predicted, range.low, range.high);
  return {value, value != predicted};
}

// Checks a seen first read against the worked values, and the pulse.
void check_first(Bench& b, const char* name, const Bench::SeenLookup& seen,
                 const std::array<int, kLevels>& z, const std::array<int, kLevels>& n, int weight,
                 bool extrap, const LevelMap& map, int pt, const std::array<int, kLevels>& terms = {}) {
  bool any_clamp = false;
  for (int l = 0; l < kLevels; ++l) {
    const LevelExpect e = expected_level(z[l], n[l], weight, extrap, map[l], pt, terms[l]);
    any_clamp = any_clamp || e.clamped;
    const int got = hcache::offset_value(seen.first[l]);
    if (got != e.value) {
      b.error("%s: level %d (page type %d, range %d to %d) z %d n %d t %d %s c %d: first read %d, expected %d",
              name, l, map[l].pt, map[l].low, map[l].high, z[l], n[l], weight,
              extrap ? "away" : "toward", terms[l], got, e.value);
    }
  }
  if (seen.pred_clamp != any_clamp) {
    b.error("%s: prediction clamp pulse %d, expected %d", name, seen.pred_clamp, any_clamp);
  }
}

// Every difference from -127 to +127 at every weight from 0 to 15, read away
// from the neighbour, with every level in the page type and the full legal
// range of bank 1. Sums past the 7-bit range must read the range's end.
bool test_extrap_arithmetic(Bench& b) {
  const LevelMap map = uniform_map(0, -64, 63);
  b.write_level_map(1, map);
  b.write_level_map(0, uniform_map(1, 0, 0));
  b.settle_tables();
  std::vector<int> differences;
  for (int d = -127; d <= 127; ++d) differences.push_back(d);
  std::shuffle(differences.begin(), differences.end(), b.rng());
  std::vector<std::array<bool, 255>> covered(16);
  for (auto& row : covered) row.fill(false);
  int pair = 0;
  int wide = 0;
  for (size_t start = 0; start < differences.size(); start += kLevels, ++pair) {
    const int zone = (pair & 1) ? 0 : 3;
    const int nbr_zone = (pair & 1) ? 1 : 2;
    const Key key{40 + pair % 3, 700 + pair, zone};
    const Key nbr_key{key.die, key.block, nbr_zone};
    std::array<int, kLevels> z{};
    std::array<int, kLevels> n{};
    for (int l = 0; l < kLevels; ++l) {
      const int d = (start + l < differences.size()) ? differences[start + l] : int(b.rng()() % 255) - 127;
      const int low = std::max(-64, -64 - d);
      const int high = std::min(63, 63 - d);
      z[l] = low + int(b.rng()() % uint32_t(high - low + 1));
      n[l] = z[l] + d;
    }
    b.push_update(make_offsets_update(key, 0, z));
    b.push_update(make_offsets_update(nbr_key, 0, n));
    b.drain();
    for (int t = 0; t < 16; ++t) {
      Neighbour nbr{true, nbr_zone, t, 1, true};
      b.step(LookupDrive{key, 0, nbr, true, 1});
      for (int i = 0; i < 3; ++i) b.step();
      const auto& seen = b.seen_lookups().back();
      b.check(seen.first_seen && seen.result.hit && seen.qualified, "extrapolation pair did not qualify");
      check_first(b, "extrapolation", seen, z, n, t, true, map, 0);
      for (int l = 0; l < kLevels; ++l) {
        const int d = n[l] - z[l];
        const int predicted = z[l] - expected_correction(d, t);
        if (predicted < -64 || predicted > 63) ++wide;
        if (hcache::offset_value(seen.first[l]) == expected_clamp(predicted, -64, 63)) covered[t][d + 127] = true;
      }
    }
  }
  int missing = 0;
  for (const auto& row : covered) missing += int(std::count(row.begin(), row.end(), false));
  if (missing != 0) b.error("%d of 4080 weight and difference pairs not checked", missing);
  if (wide == 0) b.error("no extrapolated sum left the 7-bit range");
  std::printf("  %d entry pairs, 4080 weight and difference pairs checked, %d sums past the 7-bit range\n",
              pair, wide);
  return finish(b, true);
}

// Halves of both signs, toward and away from the neighbour, with values
// worked by hand: (n - z) * t / 16 of +-0.5, +-1.5 and +-2.5.
bool test_round_halves(Bench& b) {
  struct Case {
    int z;
    int n;
    int t;
    int toward;
    int away;
  };
  const Case cases[] = {
      {0, 1, 8, 1, -1},     {0, -1, 8, -1, 1},    {10, 13, 8, 12, 8},  {10, 7, 8, 8, 12},
      {-20, -15, 8, -17, -23}, {-20, -25, 8, -23, -17}, {5, 7, 4, 6, 4},  {5, 3, 4, 4, 6},
      {0, 8, 3, 2, -2},     {0, -8, 3, -2, 2},    {0, 8, 1, 1, -1},    {0, -8, 1, -1, 1},
      {1, 1, 15, 1, 1},     {0, 3, 15, 3, -3},
  };
  const int count = int(sizeof(cases) / sizeof(cases[0]));
  const Key zone{50, 100, 1};
  const Key below{50, 100, 0};
  // One pair of entries per case, every level the same, so the weight can differ.
  for (int i = 0; i < count; ++i) {
    const Case& c = cases[i];
    std::array<int, kLevels> z{};
    std::array<int, kLevels> n{};
    z.fill(c.z);
    n.fill(c.n);
    const Key key{zone.die, zone.block + i, zone.zone};
    const Key nbr_key{key.die, key.block, below.zone};
    b.push_update(make_offsets_update(key, 2, z));
    b.push_update(make_offsets_update(nbr_key, 2, n));
    b.drain();
    for (int away = 0; away < 2; ++away) {
      const auto& seen = lookup_first_now(b, key, 2, Neighbour{true, 0, c.t, 1, away != 0});
      const int want = away ? c.away : c.toward;
      for (int l = 0; l < kLevels; ++l) {
        if (hcache::offset_value(seen.first[l]) != want) {
          b.error("z %d n %d t %d %s: level %d reads %d, expected %d", c.z, c.n, c.t, away ? "away" : "toward",
                  l, hcache::offset_value(seen.first[l]), want);
          break;
        }
      }
      b.check(!seen.pred_clamp, "clamp pulse inside the full range");
    }
  }
  return finish(b, true);
}

// The clamp at both ends on a flat hit, an interpolated hit, an extrapolated
// hit and a miss, in bank 0 with narrow ranges and then in bank 1 with
// narrower ones. Levels of other page types are out of range as well and
// must be neither clamped nor counted.
bool test_clamp_ends(Bench& b) {
  LevelMap narrow = bench_map(-10, 10);
  // Two levels of page type 3 whose range leaves out zero, for the miss.
  narrow[0] = LevelRange{3, 5, 20};
  narrow[2] = LevelRange{3, -20, -5};
  b.write_level_map(0, narrow);
  b.settle_tables();

  const Key z1{60, 1234, 1};
  const Key z2{60, 1234, 2};
  std::array<int, kLevels> low{};
  std::array<int, kLevels> high{};
  for (int l = 0; l < kLevels; ++l) {
    low[l] = (l % 3 == 0) ? -30 : (l % 3 == 1 ? 0 : 25);
    high[l] = (l % 2 == 0) ? 40 : -40;
  }
  for (int pt = 0; pt < 4; ++pt) {
    b.push_update(make_offsets_update(z1, pt, low));
    b.push_update(make_offsets_update(z2, pt, high));
  }
  b.drain();
  std::array<int, kLevels> zero{};

  for (int pt = 0; pt < 4; ++pt) {
    const LevelMap& map = b.level_map(0);
    check_first(b, "flat hit", lookup_first_now(b, z1, pt, Neighbour{}), low, zero, 0, false, map, pt);
    check_first(b, "interpolated hit", lookup_first_now(b, z1, pt, Neighbour{true, 2, 11, 1, false}), low,
                high, 11, false, map, pt);
    check_first(b, "extrapolated hit", lookup_first_now(b, z2, pt, Neighbour{true, 1, 9, 1, true}), high,
                low, 9, true, map, pt);
    check_first(b, "miss", lookup_first_now(b, Key{60, 1234, 3}, pt, Neighbour{true, 2, 9, 1, true}), zero,
                zero, 0, false, map, pt);
  }

  // Page type 1 holds levels 3 and 11 at 0, which its range keeps, while
  // levels of other page types sit at -30 and 25.
  std::array<int, kLevels> mixed = low;
  mixed[3] = 0;
  mixed[11] = 0;
  const Key z0{60, 1234, 0};
  b.push_update(make_offsets_update(z0, 1, mixed));
  b.drain();
  const uint64_t clamps_before = b.counts().pred_clamps;
  const auto& quiet = lookup_first_now(b, z0, 1, Neighbour{});
  check_first(b, "other page types", quiet, mixed, zero, 0, false, b.level_map(0), 1);
  b.check(!quiet.pred_clamp && b.counts().pred_clamps == clamps_before,
          "levels of other page types were counted");

  // A narrower range in bank 1, used by bank 1's lookups while bank 0 keeps its own.
  b.write_level_map(1, bench_map(-3, 3));
  b.settle_tables();
  for (int pt = 0; pt < 4; ++pt) {
    b.step(LookupDrive{z1, pt, Neighbour{true, 2, 11, 1, false}, true, 1});
    for (int i = 0; i < 3; ++i) b.step();
    check_first(b, "bank 1", b.seen_lookups().back(), low, high, 11, false, b.level_map(1), pt);
    check_first(b, "bank 0 after bank 1's write", lookup_first_now(b, z1, pt, Neighbour{true, 2, 11, 1, false}),
                low, high, 11, false, b.level_map(0), pt);
  }
  return finish(b, true);
}

// Before firmware loads a level map after reset, first reads read zero on
// page type 0's levels and nothing counts as a prediction clamp.
bool test_level_map_reset(Bench& b) {
  if (!b.reset(false)) return false;
  std::array<int, kLevels> zero{};
  for (int bank = 0; bank < 2; ++bank) {
    for (int pt = 0; pt < 4; ++pt) {
      b.step(LookupDrive{Key{12, 345, pt}, pt, Neighbour{}, true, bank});
      for (int i = 0; i < 3; ++i) b.step();
      const auto& seen = b.seen_lookups().back();
      check_first(b, "miss before the level map", seen, zero, zero, 0, false, b.level_map(bank), pt);
      b.check(!seen.pred_clamp, "a miss before the level map counted as a prediction clamp");
    }
  }
  b.check(b.counts().pred_clamps == 0, "prediction clamps before the level map");
  return finish(b, true);
}

// Entries at -64 and +63 read at t = 15 both ways, a range of one value and a
// range with its minimum above its maximum.
bool test_clamp_extremes(Bench& b) {
  const Key lo{70, 42, 1};
  const Key hi{70, 42, 2};
  std::array<int, kLevels> bottom{};
  std::array<int, kLevels> top{};
  bottom.fill(-64);
  top.fill(63);
  for (int pt = 0; pt < 4; ++pt) {
    b.push_update(make_offsets_update(lo, pt, bottom));
    b.push_update(make_offsets_update(hi, pt, top));
  }
  b.drain();

  struct Range {
    const char* name;
    int low;
    int high;
  };
  const Range ranges[] = {
      {"full range", -64, 63}, {"one value", 7, 7}, {"one value at -64", -64, -64},
      {"minimum above maximum", 10, -10}, {"inside", -50, 50},
  };
  for (const Range& r : ranges) {
    b.write_level_map(0, bench_map(r.low, r.high));
    b.write_level_map(1, bench_map(-64, 63));
    b.settle_tables();
    const LevelMap& map = b.level_map(0);
    for (int pt = 0; pt < 4; ++pt) {
      for (int away = 0; away < 2; ++away) {
        check_first(b, r.name, lookup_first_now(b, lo, pt, Neighbour{true, 2, 15, 1, away != 0}), bottom, top, 15,
                    away != 0, map, pt);
        check_first(b, r.name, lookup_first_now(b, hi, pt, Neighbour{true, 1, 15, 1, away != 0}), top, bottom, 15,
                    away != 0, map, pt);
      }
      std::array<int, kLevels> zero{};
      check_first(b, r.name, lookup_first_now(b, Key{70, 43, 0}, pt, Neighbour{}), zero, zero, 0, false, map, pt);
    }
  }
  return finish(b, true);
}

// Lookups in every cycle with random ranges in both banks, random banks,
// neighbours on either side and extrapolation mixed in, checked against the
// model, pulse included. With the temperature on, both banks get random
// coefficients, most lookups a random delta and the entries 8-bit levels.
bool run_prediction_random(Bench& b, bool temperature) {
  for (int bank = 0; bank < 2; ++bank) {
    LevelMap map{};
    for (int l = 0; l < kLevels; ++l) {
      int a = int(b.rng()() % 128) - 64;
      int c = int(b.rng()() % 128) - 64;
      if (b.rng()() % 8 != 0 && a > c) std::swap(a, c);
      if (b.rng()() % 10 == 0) c = a;
      if (b.rng()() % 3 == 0) {
        a = -64;
        c = 63;
      }
      map[l] = LevelRange{int(b.rng()() % 4), a, c};
    }
    b.write_level_map(bank, map);
    if (temperature) {
      Coefs coefs{};
      for (int l = 0; l < kLevels; ++l) coefs[l] = int(b.rng()() % 256) - 128;
      b.write_coefs(bank, coefs);
    }
  }
  b.settle_tables();
  std::vector<Key> blocks;
  for (int i = 0; i < 30; ++i) blocks.push_back({int(b.rng()() % 4), int(b.rng()() % 16384), 0});
  b.set_gap_rate(10);
  for (int i = 0; i < 20000; ++i) {
    if (b.queued() < 2 && b.rng()() % 100 < 60) {
      Key k = blocks[b.rng()() % blocks.size()];
      k.zone = int(b.rng()() % 4);
      const int pt = int(b.rng()() % 4);
      std::array<int, kLevels> values{};
      for (int l = 0; l < kLevels; ++l) {
        values[l] = temperature ? int(b.rng()() % 256) - 128 : int(b.rng()() % 128) - 64;
      }
      Update u = make_offsets_update(k, pt, values);
      if (b.rng()() % 20 == 0) u.blkgen = kGenStale;
      b.push_update(u);
    }
    if (b.rng()() % 1000 < 3) b.push_erase(blocks[b.rng()() % blocks.size()]);
    Key k = blocks[b.rng()() % blocks.size()];
    k.zone = int(b.rng()() % 4);
    Neighbour nbr;
    if (b.rng()() % 10 < 8) {
      const bool below = (k.zone == 3) || (k.zone != 0 && (b.rng()() & 1));
      nbr = Neighbour{true, below ? k.zone - 1 : k.zone + 1, int(b.rng()() % 16), int(b.rng()() % 3),
                      (b.rng()() & 1) != 0};
    }
    const int pt = int(b.rng()() % 4);
    const int bank = int(b.rng()() & 1);
    int delta = 0;
    if (temperature && b.rng()() % 5 != 0) delta = int(b.rng()() % 511) - 255;
    b.step(LookupDrive{k, pt, nbr, true, bank, delta});
  }
  b.set_gap_rate(0);
  bool ok = finish(b, true);
  const auto& c = b.counts();
  std::printf("  %" PRIu64 " lookups, %" PRIu64 " hits, %" PRIu64 " extrapolated, %" PRIu64
              " prediction clamps, %" PRIu64 " sums outside -128 to +127\n",
              c.lookups, c.hits, c.extrapolated, c.pred_clamps, c.wide_sums);
  b.check(c.firsts_checked == c.lookups && c.terms_checked == c.lookups,
          "not every lookup's first read and term were checked");
  b.check(c.extrapolated > 500 && c.pred_clamps > 500 && c.pred_clamps < c.lookups,
          "too few extrapolations or clamps to judge");
  if (temperature) b.check(c.hits > 5000 && c.wide_sums > 500, "too few hits or wide sums to judge");
  return ok && b.errors() == 0;
}

bool test_clamp_random(Bench& b) { return run_prediction_random(b, false); }
bool test_temp_random(Bench& b) { return run_prediction_random(b, true); }

// TEMPERATURE COMPENSATION
// The term worked in integers, apart from the model: the magnitude of the
// product is rounded half up and the sign put back, then saturated.
int expected_term(int coef, int delta) {
  const int product = coef * delta;
  const int magnitude = (std::abs(product) + 32) / 64;
  const int rounded = product < 0 ? -magnitude : magnitude;
  return std::min(63, std::max(-64, rounded));
}

std::array<int, kLevels> expected_terms(const Coefs& coefs, int delta) {
  std::array<int, kLevels> t{};
  for (int l = 0; l < kLevels; ++l) t[l] = expected_term(coefs[l], delta);
  return t;
}

void check_terms(Bench& b, const char* name, const Bench::SeenLookup& seen, const Coefs& coefs, int delta) {
  for (int l = 0; l < kLevels; ++l) {
    const int want = expected_term(coefs[l], delta);
    if (seen.terms[l] != want) {
      b.error("%s: coefficient %d delta %d, level %d: term %d, expected %d", name, coefs[l], delta, l,
              seen.terms[l], want);
    }
  }
}

// Every coefficient from -128 to +127 at deltas that give halves of both
// signs, both saturations and zero, fifteen to a bank with the other bank
// loaded with different coefficients. The lookups miss, so each first read
// is the term itself under the full range.
bool test_temp_term_all(Bench& b) {
  const int deltas[] = {0, 1, -1, 2, -2, 3, -3, 31, -31, 33, -33, 64, -64, 100, -100, 127, -128, 255, -255};
  std::vector<int> coefs;
  for (int k = -128; k <= 127; ++k) coefs.push_back(k);
  std::shuffle(coefs.begin(), coefs.end(), b.rng());
  std::vector<std::array<bool, 19>> covered(256);
  for (auto& row : covered) row.fill(false);
  int halves_positive = 0;
  int halves_negative = 0;
  int saturated_high = 0;
  int saturated_low = 0;
  const std::array<int, kLevels> zero{};
  size_t next = 0;
  while (next < coefs.size()) {
    for (int bank = 0; bank < 2; ++bank) {
      Coefs c{};
      for (int l = 0; l < kLevels; ++l) {
        c[l] = next < coefs.size() ? coefs[next++] : int(b.rng()() % 256) - 128;
      }
      b.write_coefs(bank, c);
    }
    b.settle_tables();
    for (int bank = 0; bank < 2; ++bank) {
      const Coefs& c = b.coefs(bank);
      for (size_t d = 0; d < sizeof(deltas) / sizeof(deltas[0]); ++d) {
        const int delta = deltas[d];
        const int pt = int(b.rng()() % 4);
        b.step(LookupDrive{Key{90, int(b.rng()() % 16384), int(b.rng()() % 4)}, pt, Neighbour{}, true, bank,
                           delta});
        for (int i = 0; i < 3; ++i) b.step();
        const auto& seen = b.seen_lookups().back();
        b.check(!seen.result.hit, "a lookup of an empty cache hit");
        check_terms(b, "term", seen, c, delta);
        check_first(b, "miss with the term", seen, zero, zero, 0, false, b.level_map(bank), pt,
                    expected_terms(c, delta));
        for (int l = 0; l < kLevels; ++l) {
          const int product = c[l] * delta;
          if (seen.terms[l] == expected_term(c[l], delta)) covered[c[l] + 128][d] = true;
          if (product % 64 == 32) ++halves_positive;
          if (product % 64 == -32) ++halves_negative;
          if (product >= 64 * 63 + 32) ++saturated_high;
          if (product <= -(64 * 64 + 32)) ++saturated_low;
        }
      }
    }
  }
  int missing = 0;
  for (const auto& row : covered) missing += int(std::count(row.begin(), row.end(), false));
  if (missing != 0) b.error("%d of 4864 coefficient and delta pairs not checked", missing);
  std::printf("  4864 coefficient and delta pairs, %d positive and %d negative halves, %d saturated high, "
              "%d low\n",
              halves_positive, halves_negative, saturated_high, saturated_low);
  b.check(halves_positive > 0 && halves_negative > 0 && saturated_high > 0 && saturated_low > 0,
          "halves or saturations of a sign not reached");
  return finish(b, true);
}

// Levels at -128 and +127 and between go in through the update port and come
// back exactly. Values that differ only in bit 7 are different levels, so
// they restart the confidence where the same values count it up.
bool test_entry_8bit(Bench& b) {
  const Key key{100, 777, 2};
  struct Case {
    const char* name;
    int value;
    int conf;
  };
  const Case cases[] = {
      {"-128", -128, 1}, {"-128 again", -128, 2}, {"0, bit 7 apart", 0, 1}, {"0 again", 0, 2},
      {"+127", 127, 1}, {"-1, bit 7 apart", -1, 1}, {"-1 again", -1, 2}, {"-1 a third time", -1, 3},
      {"-65", -65, 1}, {"+64", 64, 1},
  };
  for (const Case& c : cases) {
    std::array<int, kLevels> values{};
    values.fill(c.value);
    b.push_update(make_offsets_update(key, 1, values));
    b.drain();
    const LookupResult r = lookup_now(b, key, 1);
    b.drain();
    bool exact = r.hit;
    for (int l = 0; l < kLevels; ++l) exact = exact && hcache::entry_value(r.offsets[l]) == c.value;
    if (!exact) b.error("%s: the entry does not read back exactly", c.name);
    if (r.conf != c.conf) b.error("%s: confidence %d, expected %d", c.name, r.conf, c.conf);
  }
  // A merge of another page type keeps the 8-bit levels of the first.
  std::array<int, kLevels> mixed{};
  for (int l = 0; l < kLevels; ++l) mixed[l] = (l & 1) ? -128 : 127;
  Update u = make_offsets_update(key, 2, mixed);
  u.levels = kPtLevels[2];
  b.push_update(u);
  b.drain();
  const LookupResult r = lookup_now(b, key, 2);
  for (int l = 0; l < kLevels; ++l) {
    const int want = ((kPtLevels[2] >> l) & 1u) ? mixed[l] : 64;
    if (hcache::entry_value(r.offsets[l]) != want) {
      b.error("merge: level %d reads %d, expected %d", l, hcache::entry_value(r.offsets[l]), want);
    }
  }
  return finish(b, true);
}

// Entries at the ends of the 8-bit range read at t = 15 both ways with terms
// at -64, 0 and +63, under the full range and a narrow one.
bool test_temp_sum_extremes(Bench& b) {
  const Key lo{71, 42, 1};
  const Key hi{71, 42, 2};
  std::array<int, kLevels> bottom{};
  std::array<int, kLevels> top{};
  for (int l = 0; l < kLevels; ++l) {
    bottom[l] = (l % 3 == 0) ? -128 : -127;
    top[l] = 127;
  }
  for (int pt = 0; pt < 4; ++pt) {
    b.push_update(make_offsets_update(lo, pt, bottom));
    b.push_update(make_offsets_update(hi, pt, top));
  }
  b.drain();
  Coefs high_coefs{};
  Coefs low_coefs{};
  high_coefs.fill(127);
  low_coefs.fill(-128);
  b.write_coefs(0, high_coefs);
  b.write_coefs(1, low_coefs);
  b.settle_tables();
  const int terms_wanted[] = {63, -64};
  for (int target = 0; target < 2; ++target) {
    const std::array<int, kLevels> want = expected_terms(b.coefs(target), 255);
    for (int l = 0; l < kLevels; ++l) b.check(want[l] == terms_wanted[target], "bench term not at its end");
  }
  const uint64_t wide_before = b.counts().wide_sums;
  for (int narrow = 0; narrow < 2; ++narrow) {
    for (int bank = 0; bank < 2; ++bank) {
      b.write_level_map(bank, narrow ? bench_map(-20, 20) : bench_map(-64, 63));
    }
    b.settle_tables();
    for (int bank = 0; bank < 2; ++bank) {
      for (int delta : {255, -255, 0}) {
        const std::array<int, kLevels> terms = expected_terms(b.coefs(bank), delta);
        for (int pt = 0; pt < 4; ++pt) {
          for (int away = 0; away < 2; ++away) {
            const char* name = narrow ? "narrow range" : "full range";
            b.step(LookupDrive{lo, pt, Neighbour{true, 2, 15, 1, away != 0}, true, bank, delta});
            for (int i = 0; i < 3; ++i) b.step();
            check_first(b, name, b.seen_lookups().back(), bottom, top, 15, away != 0, b.level_map(bank), pt,
                        terms);
            check_terms(b, name, b.seen_lookups().back(), b.coefs(bank), delta);
            b.step(LookupDrive{hi, pt, Neighbour{true, 1, 15, 1, away != 0}, true, bank, delta});
            for (int i = 0; i < 3; ++i) b.step();
            check_first(b, name, b.seen_lookups().back(), top, bottom, 15, away != 0, b.level_map(bank), pt,
                        terms);
          }
          b.step(LookupDrive{lo, pt, Neighbour{}, true, bank, delta});
          for (int i = 0; i < 3; ++i) b.step();
          check_first(b, "no neighbour", b.seen_lookups().back(), bottom, bottom, 0, false, b.level_map(bank), pt,
                      terms);
        }
      }
    }
  }
  const uint64_t wide = b.counts().wide_sums - wide_before;
  std::printf("  %" PRIu64 " first reads with a sum outside -128 to +127\n", wide);
  b.check(wide > 0, "no first read summed outside the 8-bit range");
  return finish(b, true);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  struct Test {
    const char* name;
    std::function<bool(Bench&)> run;
  };
  const std::vector<Test> tests = {
      {"reset_sweep", test_reset_sweep},
      {"basic_hit", test_basic_hit},
      {"lookup_only_never_allocates", test_lookup_only},
      {"page_type_merge", test_page_type_merge},
      {"forwarding", test_forwarding},
      {"generation_drop", test_generation_drop},
      {"lru_order", test_lru_order},
      {"generation_wrap", test_generation_wrap},
      {"parity_tag_a", test_parity_tag_a},
      {"parity_data_a", test_parity_data_a},
      {"parity_tag_b", test_parity_tag_b},
      {"parity_data_b", test_parity_data_b},
      {"parity_random_keys", test_parity_random_keys},
      {"parity_both_sources", test_parity_both_sources},
      {"random_mixed_a", test_random_a},
      {"random_mixed_b", test_random_b},
      {"sustained_throughput", test_sustained},
      {"erase_lookup_window", test_erase_lookup_window},
      {"ready_independent_of_valid", test_ready_independent_of_valid},
      {"unrelated_erases_keep_entries", test_unrelated_erases_keep_entries},
      {"erase_zone_order", test_erase_zone_order},
      {"interp_arithmetic", test_interp_arithmetic},
      {"interp_qualification", test_interp_qualification},
      {"interp_parity", test_interp_parity},
      {"interp_nbr_change", test_interp_nbr_change},
      {"interp_random", test_interp_random},
      {"extrap_arithmetic", test_extrap_arithmetic},
      {"round_halves", test_round_halves},
      {"clamp_ends", test_clamp_ends},
      {"clamp_extremes", test_clamp_extremes},
      {"clamp_random", test_clamp_random},
      {"level_map_reset", test_level_map_reset},
      {"temp_term_all", test_temp_term_all},
      {"entry_8bit", test_entry_8bit},
      {"temp_sum_extremes", test_temp_sum_extremes},
      {"temp_random", test_temp_random},
  };
  const char* only = std::getenv("HCACHE_TEST");
  std::string coverage_file = "coverage.dat";
  for (int i = 1; i < argc; ++i) {
    if (std::string(argv[i]) == "--coverage-file" && i + 1 < argc) coverage_file = argv[++i];
  }
  int passed = 0;
  int failed = 0;
  {
    Bench bench(Verilated::threadContextp());
    uint32_t seed = 1;
    for (const auto& t : tests) {
      ++seed;
      if (only && std::string(only) != t.name) continue;
      bench.begin_test(seed * 7919u);
      bool ok = bench.reset() && t.run(bench);
      std::printf("%s %s\n", ok ? "PASS" : "FAIL", t.name);
      if (ok) {
        ++passed;
      } else {
        ++failed;
      }
    }
#if VM_COVERAGE
    Verilated::threadContextp()->coveragep()->write(coverage_file.c_str());
#endif
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return (failed == 0 && passed > 0) ? 0 : 1;
}
