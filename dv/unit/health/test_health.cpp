#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vrrm_health.h"
#include "verilated.h"

#include "../../harness/tests/test_check.h"

using rrm_dv::TestCount;

namespace {

// Field positions typed from the interface specification.
constexpr unsigned kCtxNone = 511;
constexpr unsigned kHealthTable = 0x5C00;
unsigned g_contexts = 256;  // the CTX_COUNT of the build

// Completion status values.
constexpr unsigned kOk = 0, kUncorrectable = 1, kErased = 2, kAborted = 4, kOpTimeout = 5,
                   kOpError = 6, kDeadline = 7, kBusError = 8;

// Event codes.
constexpr unsigned kEvRefresh = 1, kEvOpTimeout = 2, kEvOpError = 3, kEvCorrupt = 4,
                   kEvParity = 5, kEvClamp = 6, kEvUntrusted = 7, kEvUncorrectable = 8,
                   kEvSense = 9, kEvBus = 10;

struct Event {
  unsigned code = 0, die = 0, block = 0, ctx = 0, status = 0, reads = 0;
  unsigned die_unknown = 0, zone = 0, upper = 0;  // bits [46], [48:47] and [63:49]

  uint64_t word() const {
    return uint64_t(code & 0xF) | (uint64_t(die & 0x7F) << 4) | (uint64_t(block & 0x3FFF) << 11) |
           (uint64_t(ctx & 0x1FF) << 25) | (uint64_t(status & 0xF) << 34) |
           (uint64_t(reads & 0xFF) << 38) | (uint64_t(die_unknown & 1) << 46) |
           (uint64_t(zone & 3) << 47) | (uint64_t(upper) << 49);
  }
  static Event from(uint64_t w) {
    Event e;
    e.code = w & 0xF;
    e.die = (w >> 4) & 0x7F;
    e.block = (w >> 11) & 0x3FFF;
    e.ctx = (w >> 25) & 0x1FF;
    e.status = (w >> 34) & 0xF;
    e.reads = (w >> 38) & 0xFF;
    e.die_unknown = (w >> 46) & 1;
    e.zone = (w >> 47) & 3;
    e.upper = unsigned(w >> 49);
    return e;
  }
  std::string text() const {
    char buffer[160];
    std::snprintf(buffer, sizeof buffer,
                  "code %u die %u block %u zone %u ctx %u status %u reads %u unknown %u upper %u",
                  code, die, block, zone, ctx, status, reads, die_unknown, upper);
    return buffer;
  }
};

// A cache key as the cache sends it: {die, block, zone}.
struct CacheKey {
  unsigned die = 0, block = 0, zone = 0;
  uint32_t packed() const { return (die & 0x7F) << 16 | (block & 0x3FFF) << 2 | (zone & 3); }
};

struct Job {
  unsigned die = 0, block = 0;
  bool host = true, bank = false;
  bool hit = false;
  unsigned conf = 0;
};

struct Completion {
  unsigned tag = 0, status = kOk, reads = 1;
  bool hit = false, clamp = false, untrusted = false;
  unsigned method = 0, pass = 0;
};

// REFERENCE MODEL
// The refresh rule, the repeat filter and the event contents of the
// specification's health monitor section, in completion order.
class Model {
 public:
  void reset() {
    depth_[0] = depth_[1] = 0;
    conf_[0] = conf_[1] = 0;
    filter_.clear();
    completion_events.clear();
    parity_events.clear();
    nbr_events.clear();
    corrupt = 0;
    sense_events.clear();
    bus_events.clear();
    flagged = 0;
  }

  void table(bool bank, uint32_t word) {
    depth_[bank] = word & 0xFF;
    conf_[bank] = (word >> 8) & 0xF;
  }

  void job(unsigned ctx, const Job& job) { jobs_[ctx] = job; }
  void lookup(unsigned ctx, bool hit, unsigned conf) {
    jobs_[ctx].hit = hit;
    jobs_[ctx].conf = hit ? conf : 0;
  }

  void complete(const Completion& c) {
    const Job& job = jobs_[c.tag];
    const unsigned depth = depth_[job.bank];
    const bool deep = depth != 0 && c.reads >= depth;
    const bool weak = c.hit && job.conf <= conf_[job.bank] && c.reads > 1;
    bool refresh = false;
    if (job.host && (deep || weak)) {
      const unsigned place = job.die << 14 | job.block;
      bool seen = false;
      for (unsigned p : filter_) seen = seen || p == place;
      if (!seen) {
        refresh = true;
        filter_.push_front(place);
        if (filter_.size() > 8) filter_.pop_back();
        ++flagged;
      }
    }
    auto add = [&](unsigned code) {
      Event e;
      e.code = code;
      e.die = job.die;
      e.block = job.block;
      e.ctx = c.tag;
      e.status = c.status;
      e.reads = c.reads;
      completion_events.push_back(e);
    };
    if (refresh) add(kEvRefresh);
    if (c.status == kOpTimeout) add(kEvOpTimeout);
    if (c.status == kOpError) add(kEvOpError);
    if (c.clamp) add(kEvClamp);
    if (c.untrusted) add(kEvUntrusted);
    if (c.status == kUncorrectable) add(kEvUncorrectable);
  }

  // A lookup names its context, the update pipeline none. An error in the
  // neighbour's set carries the neighbour's key and the lookup's context.
  void parityError(const CacheKey& key, unsigned ctx, bool neighbour = false) {
    Event e;
    e.code = kEvParity;
    e.die = key.die;
    e.block = key.block;
    e.zone = key.zone;
    e.ctx = ctx;
    (neighbour ? nbr_events : parity_events).push_back(e);
  }

  void contextError(unsigned code, unsigned ctx) {
    Event e;
    e.code = code;
    e.ctx = ctx;
    if (ctx < g_contexts) {
      e.die = jobs_[ctx].die;
      e.block = jobs_[ctx].block;
    }
    (code == kEvSense ? sense_events : bus_events).push_back(e);
  }

  std::vector<Event> completion_events;
  std::vector<Event> sense_events;
  std::vector<Event> bus_events;
  std::vector<Event> parity_events;  // in the order they were raised
  std::vector<Event> nbr_events;     // neighbour's set, in the order they were raised
  unsigned corrupt = 0;
  unsigned flagged = 0;

 private:
  unsigned depth_[2] = {0, 0};
  unsigned conf_[2] = {0, 0};
  std::deque<unsigned> filter_;
  std::map<unsigned, Job> jobs_;
};

// TESTBENCH
class Bench {
 public:
  Bench(VerilatedContext* context, uint32_t seed) : top_(new Vrrm_health{context}), rng(seed) {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->eval();
  }
  ~Bench() { top_->final(); }

  TestCount count;
  std::mt19937 rng;
  Model model;
  uint64_t cycle = 0;

  unsigned pop_rate = 1000;  // pops per 1000 cycles with an event waiting
  unsigned ready_rate = 1000;
  std::vector<Event> popped;
  unsigned overflow_pulses = 0;
  unsigned refresh_pulses = 0;
  unsigned pushes = 0;
  unsigned max_level = 0;

  unsigned random(unsigned limit) { return unsigned(rng() % limit); }

  void reset() {
    top_->rst_n = 0;
    clearInputs();
    for (int i = 0; i < 3; ++i) tick();
    top_->rst_n = 1;
    model.reset();
    completions_.clear();
    pending_.clear();
    popped.clear();
    overflow_pulses = refresh_pulses = pushes = max_level = 0;
  }

  // Queued inputs, applied one per cycle each.
  void table(bool bank, uint32_t word) { pending_.push_back({Kind::kTable, bank, word, 0}); }
  void allocate(unsigned ctx, const Job& job) {
    uint32_t data = 0;
    data = ctx;
    Pending p{Kind::kDesc, false, data, 0};
    p.job = job;
    pending_.push_back(p);
  }
  void lookup(unsigned ctx, bool hit, unsigned conf) {
    Pending p{Kind::kResult, hit, ctx, conf};
    pending_.push_back(p);
  }
  void complete(const Completion& c) { completions_.push_back(c); }
  void pulse(unsigned code, unsigned ctx = 0) {
    Pending p{Kind::kPulse, false, code, ctx};
    if (code == kEvParity) {
      // A random source, key and lookup context.
      p.flag = random(2);
      p.key = randomKey();
      p.extra = random(g_contexts + 16);
    }
    pending_.push_back(p);
  }
  CacheKey randomKey() { return CacheKey{random(128), random(16384), random(4)}; }
  void pulseTogether() { pending_.push_back({Kind::kAllPulses, false, 0, 0}); }
  // A parity error in a lookup's neighbour set, with a corrupt status in the same cycle
  // when asked.
  void pulseNeighbour(const CacheKey& key, unsigned ctx, bool with_corrupt = false) {
    Pending p{Kind::kNeighbour, with_corrupt, 0, ctx};
    p.key = key;
    pending_.push_back(p);
  }
  // Both sets of one lookup and the update pipeline in one cycle.
  void pulseAllParity() { pending_.push_back({Kind::kAllParity, false, 0, 0}); }

  bool idle() const { return pending_.empty() && completions_.empty(); }

  void run(unsigned cycles) {
    for (unsigned i = 0; i < cycles; ++i) step();
  }
  // Runs until every input is applied and, while firmware pops, the queue is empty.
  void drain(unsigned limit = 100000) {
    for (unsigned i = 0; i < limit && !idle(); ++i) step();
    run(40);
    for (unsigned i = 0; i < limit && pop_rate && level() != 0; ++i) step();
  }

  unsigned level() {
    top_->eval();
    return top_->event_level;
  }

  // Compares every popped event against the model, source by source.
  void compare(const std::string& what) {
    std::vector<Event> from_completions, sense, bus, lookup_parity, update_parity;
    unsigned corrupt = 0;
    bool fields_ok = true;
    for (const Event& e : popped) {
      switch (e.code) {
        case kEvParity: (e.ctx == kCtxNone ? update_parity : lookup_parity).push_back(e); break;
        case kEvCorrupt:
          ++corrupt;
          fields_ok = fields_ok && e.die == 0 && e.block == 0 && e.ctx == kCtxNone &&
                      e.status == 0 && e.reads == 0 && e.die_unknown == 1 && e.zone == 0 &&
                      e.upper == 0;
          break;
        case kEvSense: sense.push_back(e); break;
        case kEvBus: bus.push_back(e); break;
        default: from_completions.push_back(e); break;
      }
    }
    std::vector<Event> want_lookup, want_update;
    for (const Event& e : model.parity_events) {
      (e.ctx == kCtxNone ? want_update : want_lookup).push_back(e);
    }
    count.check(fields_ok, what + ": corrupt events carry the die-unknown bit and no place");
    // The two lookup sources have buffers of their own, so their events may interleave,
    // each source in its own order.
    count.check(interleaves(lookup_parity, want_lookup, model.nbr_events),
                what + ": parity events of lookups, zone and neighbour sets (" +
                    std::to_string(lookup_parity.size()) + " of " +
                    std::to_string(want_lookup.size()) + " and " +
                    std::to_string(model.nbr_events.size()) + ")");
    compareStream(update_parity, want_update, what + ": parity events of the update pipeline");
    count.check(corrupt == model.corrupt, what + ": corrupt-status events " +
                                              std::to_string(corrupt) + " of " +
                                              std::to_string(model.corrupt));
    compareStream(from_completions, model.completion_events, what + ": completion events");
    compareStream(sense, model.sense_events, what + ": sense errors");
    compareStream(bus, model.bus_events, what + ": bus errors");
    count.check(refresh_pulses == model.flagged,
                what + ": refresh count " + std::to_string(refresh_pulses) + " of " +
                    std::to_string(model.flagged));
  }

 private:
  enum class Kind { kTable, kDesc, kResult, kPulse, kAllPulses, kNeighbour, kAllParity };
  struct Pending {
    Kind kind;
    bool flag;
    uint32_t value;
    unsigned extra;
    Job job;
    CacheKey key;
  };

  static bool interleaves(const std::vector<Event>& got, const std::vector<Event>& first,
                          const std::vector<Event>& second) {
    if (got.size() != first.size() + second.size()) return false;
    // reach[j]: got[0, i + j) is formed by first[0, i) and second[0, j)
    std::vector<char> reach(second.size() + 1, 0);
    for (size_t i = 0; i <= first.size(); ++i) {
      for (size_t j = 0; j <= second.size(); ++j) {
        if (i == 0 && j == 0) {
          reach[0] = 1;
          continue;
        }
        const uint64_t word = got[i + j - 1].word();
        const bool from_first = i > 0 && reach[j] && first[i - 1].word() == word;
        const bool from_second = j > 0 && reach[j - 1] && second[j - 1].word() == word;
        reach[j] = from_first || from_second;
      }
    }
    return reach[second.size()];
  }

  void compareStream(const std::vector<Event>& got, const std::vector<Event>& want,
                     const std::string& what) {
    bool ok = got.size() == want.size();
    size_t shown = 0;
    for (size_t i = 0; i < got.size() && i < want.size(); ++i) {
      if (got[i].word() != want[i].word()) {
        ok = false;
        if (shown++ < 5)
          std::printf("  %s %zu: got %s, want %s\n", what.c_str(), i, got[i].text().c_str(),
                      want[i].text().c_str());
      }
    }
    count.check(ok, what + " (" + std::to_string(got.size()) + " of " +
                        std::to_string(want.size()) + ")");
  }

  void clearInputs() {
    top_->desc_wr_valid = 0;
    top_->result_valid = 0;
    top_->m_cpl_tvalid = 0;
    top_->m_cpl_tready = 0;
    top_->lookup_parity_valid = 0;
    top_->nbr_parity_valid = 0;
    top_->update_parity_valid = 0;
    top_->corrupt_valid = 0;
    top_->sense_error_valid = 0;
    top_->bus_error_valid = 0;
    top_->tbl_wr_valid = 0;
    top_->event_pop = 0;
  }

  static void setWide(VlWide<4>& wide, const uint32_t words[4]) {
    for (int i = 0; i < 4; ++i) wide[i] = words[i];
  }

  void applyPending() {
    if (pending_.empty()) return;
    const Pending p = pending_.front();
    pending_.pop_front();
    switch (p.kind) {
      case Kind::kTable:
        top_->tbl_wr_valid = 1;
        top_->tbl_wr_bank = p.flag;
        top_->tbl_wr_addr = kHealthTable;
        top_->tbl_wr_data = p.value;
        model.table(p.flag, p.value);
        break;
      case Kind::kDesc: {
        // Descriptor fields: die [6:0], block [22:9], host [41], bank [42].
        uint32_t words[4] = {uint32_t(rng()), uint32_t(rng()), uint32_t(rng()),
                             uint32_t(rng() & 0x7FFF)};
        const uint64_t low = (uint64_t(words[1]) << 32) | words[0];
        uint64_t w = low;
        w &= ~uint64_t(0x7F);
        w |= p.job.die & 0x7F;
        w &= ~(uint64_t(0x3FFF) << 9);
        w |= uint64_t(p.job.block & 0x3FFF) << 9;
        w &= ~(uint64_t(3) << 41);
        w |= uint64_t(p.job.host) << 41;
        w |= uint64_t(p.job.bank) << 42;
        words[0] = uint32_t(w);
        words[1] = uint32_t(w >> 32);
        top_->desc_wr_valid = 1;
        top_->desc_wr_ctx = p.value;
        setWide(top_->desc_wr_data, words);
        if (p.value < g_contexts) model.job(p.value, p.job);
        break;
      }
      case Kind::kResult:
        top_->result_valid = 1;
        top_->result_ctx = p.value;
        top_->result_hit = p.flag;
        top_->result_conf = p.extra;
        if (p.value < g_contexts) model.lookup(p.value, p.flag, p.extra);
        break;
      case Kind::kPulse:
        if (p.value == kEvParity) {
          driveParity(p.flag, p.key, p.extra);
        } else if (p.value == kEvCorrupt) {
          top_->corrupt_valid = 1;
          ++model.corrupt;
        } else if (p.value == kEvSense) {
          top_->sense_error_valid = 1;
          top_->sense_error_ctx = p.extra;
          model.contextError(kEvSense, p.extra);
        } else {
          top_->bus_error_valid = 1;
          top_->bus_error_ctx = p.extra;
          model.contextError(kEvBus, p.extra);
        }
        break;
      case Kind::kAllPulses:
        driveParity(true, randomKey(), random(g_contexts + 16));
        driveParity(false, randomKey(), 0);
        top_->corrupt_valid = 1;
        top_->sense_error_valid = 1;
        top_->sense_error_ctx = 3;
        top_->bus_error_valid = 1;
        top_->bus_error_ctx = 4;
        ++model.corrupt;
        model.contextError(kEvSense, 3);
        model.contextError(kEvBus, 4);
        break;
      case Kind::kNeighbour:
        driveNeighbour(p.key, p.extra);
        if (p.flag) {
          top_->corrupt_valid = 1;
          ++model.corrupt;
        }
        break;
      case Kind::kAllParity: {
        const unsigned ctx = random(g_contexts + 16);
        CacheKey key = randomKey();
        driveParity(true, key, ctx);
        key.zone = key.zone == 3 ? 2 : key.zone + 1;
        driveNeighbour(key, ctx);
        driveParity(false, randomKey(), 0);
        break;
      }
    }
  }

  void driveNeighbour(const CacheKey& key, unsigned ctx) {
    top_->nbr_parity_valid = 1;
    top_->nbr_parity_key = key.packed();
    top_->nbr_parity_ctx = ctx;
    model.parityError(key, ctx, true);
  }

  void driveParity(bool lookup, const CacheKey& key, unsigned ctx) {
    if (lookup) {
      top_->lookup_parity_valid = 1;
      top_->lookup_parity_key = key.packed();
      top_->lookup_parity_ctx = ctx;
      model.parityError(key, ctx);
    } else {
      top_->update_parity_valid = 1;
      top_->update_parity_key = key.packed();
      model.parityError(key, kCtxNone);
    }
  }

  void step() {
    clearInputs();
    applyPending();

    // Completion port: valid held until ready.
    bool fire = false;
    if (!completions_.empty()) {
      const Completion& c = completions_.front();
      uint32_t words[4] = {0, 0, 0, 0};
      words[0] = (c.tag & 0xFF) | ((c.status & 0xF) << 8) | ((c.pass & 0xF) << 12) |
                 ((c.method & 7) << 16) | (uint32_t(c.hit) << 19) | (uint32_t(c.clamp) << 20) |
                 (uint32_t(c.untrusted) << 21) | ((c.reads & 0xFF) << 24);
      words[1] = random(64);
      top_->m_cpl_tvalid = 1;
      setWide(top_->m_cpl_tdata, words);
      top_->m_cpl_tready = random(1000) < ready_rate;
      fire = top_->m_cpl_tready;
    } else {
      top_->m_cpl_tready = random(2);
    }

    top_->eval();
    const bool pop = top_->event_valid && random(1000) < pop_rate;
    top_->event_pop = pop;
    top_->eval();
    if (pop) popped.push_back(Event::from(top_->event_head));
    overflow_pulses += top_->cnt_event_overflow;
    refresh_pulses += top_->cnt_refresh;
    pushes += top_->event_push;
    if (top_->event_level > max_level) max_level = top_->event_level;
    if (fire) {
      model.complete(completions_.front());
      completions_.pop_front();
    }
    tick();
  }

  void tick() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    ++cycle;
  }

  std::unique_ptr<Vrrm_health> top_;
  std::deque<Completion> completions_;
  std::deque<Pending> pending_;
};

Job makeJob(unsigned die, unsigned block, bool host = true, bool bank = false) {
  Job job;
  job.die = die;
  job.block = block;
  job.host = host;
  job.bank = bank;
  return job;
}

Completion makeCompletion(unsigned tag, unsigned reads, unsigned status = kOk, bool hit = false) {
  Completion c;
  c.tag = tag;
  c.reads = reads;
  c.status = status;
  c.hit = hit;
  return c;
}

}  // namespace

int main(int argc, char** argv) {
  uint32_t seed = 1;
  unsigned random_jobs = 20000;
  for (int i = 1; i + 1 < argc; i += 2) {
    const std::string option = argv[i];
    const unsigned value = unsigned(std::strtoul(argv[i + 1], nullptr, 0));
    if (option == "--seed") seed = value;
    if (option == "--jobs") random_jobs = value;
    if (option == "--contexts") g_contexts = value;
  }

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randReset(2);
  Bench bench(context.get(), seed);
  TestCount& count = bench.count;

  // THRESHOLDS AFTER RESET
  // Both banks read as 0 until firmware loads the table, which disables both rules.
  bench.reset();
  count.check(bench.level() == 0, "queue empty after reset");
  bench.allocate(1, makeJob(15, 105, true, false));
  bench.allocate(2, makeJob(16, 106, true, true));
  for (unsigned ctx = 1; ctx <= 2; ++ctx) bench.lookup(ctx, false, 0);
  bench.drain();
  bench.complete(makeCompletion(1, 255));
  bench.complete(makeCompletion(2, 255));
  bench.drain();
  count.check(bench.model.flagged == 0, "model flags nothing before the table is loaded");
  bench.compare("thresholds after reset");

  // DEPTH THRESHOLD
  bench.reset();
  count.check(bench.level() == 0, "queue empty after reset");
  bench.table(false, 4 | (3 << 8));
  bench.table(true, 0 | (15 << 8));
  bench.allocate(1, makeJob(10, 100));
  bench.allocate(2, makeJob(11, 101));
  bench.allocate(3, makeJob(12, 102));
  bench.allocate(4, makeJob(13, 103, false));
  bench.allocate(5, makeJob(14, 104, true, true));
  for (unsigned ctx = 1; ctx <= 5; ++ctx) bench.lookup(ctx, false, 0);
  bench.drain();
  bench.complete(makeCompletion(1, 3));   // below the depth
  bench.complete(makeCompletion(2, 4));   // at the depth
  bench.complete(makeCompletion(3, 9));   // above the depth
  bench.complete(makeCompletion(4, 20));  // background job, never flagged
  bench.complete(makeCompletion(5, 40));  // bank 1 has depth 0, which disables the rule
  bench.drain();
  count.check(bench.model.flagged == 2, "model flags the reads at and above the depth");
  bench.compare("depth threshold");

  // CONFIDENCE THRESHOLD
  bench.reset();
  bench.table(false, 0 | (3 << 8));
  for (unsigned ctx = 1; ctx <= 6; ++ctx) bench.allocate(ctx, makeJob(20 + ctx, 200 + ctx));
  bench.lookup(1, true, 3);   // at the limit, two reads: flagged
  bench.lookup(2, true, 4);   // above the limit
  bench.lookup(3, true, 0);   // at the limit but passed on its first read
  bench.lookup(4, false, 2);  // a miss carries no confidence
  bench.lookup(5, true, 2);   // flagged with an error status too
  bench.lookup(6, true, 1);
  bench.drain();
  bench.complete(makeCompletion(1, 2, kOk, true));
  bench.complete(makeCompletion(2, 2, kOk, true));
  bench.complete(makeCompletion(3, 1, kOk, true));
  bench.complete(makeCompletion(4, 5, kOk, false));
  bench.complete(makeCompletion(5, 3, kAborted, true));
  bench.complete(makeCompletion(6, 2, kDeadline, true));
  bench.drain();
  count.check(bench.model.flagged == 3, "model flags three weak hits");
  bench.compare("confidence threshold");

  // REPEAT FILTER
  bench.reset();
  bench.table(false, 1);
  for (unsigned ctx = 0; ctx < 12; ++ctx) {
    bench.allocate(ctx, makeJob(ctx % 4, 300 + ctx));
    bench.lookup(ctx, false, 0);
  }
  bench.drain();
  // Blocks 0 to 7 flag, their repeats drop, block 8 pushes block 0 out of the filter.
  for (unsigned ctx = 0; ctx < 8; ++ctx) bench.complete(makeCompletion(ctx, 1));
  for (unsigned ctx = 0; ctx < 8; ++ctx) bench.complete(makeCompletion(ctx, 2));
  bench.complete(makeCompletion(8, 1));
  bench.complete(makeCompletion(0, 1));
  bench.complete(makeCompletion(1, 1));
  bench.complete(makeCompletion(0, 1));
  bench.drain();
  count.check(bench.model.flagged == 11, "model filter: 8 blocks, block 8, blocks 0 and 1 again");
  bench.compare("repeat filter");
  {
    // Same block from another context: the filter keys on die and block.
    bench.allocate(20, makeJob(1, 301));
    bench.allocate(21, makeJob(2, 301));
    bench.lookup(20, false, 0);
    bench.lookup(21, false, 0);
    bench.drain();
    const unsigned before = bench.model.flagged;
    bench.complete(makeCompletion(20, 1));
    bench.complete(makeCompletion(21, 1));
    bench.drain();
    count.check(bench.model.flagged == before + 1, "model: a block on another die is a new flag");
    bench.compare("filter by die and block");
  }

  // EVENTS OF ONE COMPLETION IN CODE ORDER
  bench.reset();
  bench.table(false, 2);
  bench.allocate(7, makeJob(99, 16383));
  bench.lookup(7, false, 0);
  bench.drain();
  {
    Completion c = makeCompletion(7, 255, kOpTimeout);
    c.clamp = true;
    c.untrusted = true;
    bench.complete(c);
    c = makeCompletion(7, 3, kOpError);
    c.clamp = true;
    bench.complete(c);
    c = makeCompletion(7, 3, kUncorrectable);
    c.untrusted = true;
    bench.complete(c);
    bench.complete(makeCompletion(7, 1, kErased));
    bench.complete(makeCompletion(7, 1, kBusError));
    bench.drain();
  }
  count.check(bench.model.completion_events.size() == 8, "model: 4, 3, 2 and no events");
  bench.compare("code order");

  // PULSE SOURCES
  bench.reset();
  bench.allocate(3, makeJob(33, 3333));
  bench.allocate(4, makeJob(44, 4444));
  bench.drain();
  bench.pulse(kEvParity);
  bench.pulse(kEvCorrupt);
  bench.pulse(kEvSense, 3);
  bench.pulse(kEvBus, 4);
  bench.pulse(kEvBus, kCtxNone - 200);  // a member context has no stored place
  bench.pulseTogether();
  bench.pulseTogether();
  bench.drain();
  bench.compare("pulse sources");
  count.check(bench.overflow_pulses == 0, "no overflow from pulses");

  // QUEUE OVERFLOW AND POP
  bench.reset();
  bench.pop_rate = 0;
  for (unsigned i = 0; i < 80; ++i) {
    bench.pulse(kEvParity);
    bench.run(1);
  }
  bench.drain();
  count.check(bench.level() == 64, "queue holds 64 events");
  count.check(bench.pushes == 64, "64 pushes");
  count.check(bench.overflow_pulses == 16, "16 events dropped and counted, got " +
                                               std::to_string(bench.overflow_pulses));
  bench.pop_rate = 1000;
  bench.model.parity_events.resize(64);  // the first 64 entered, one every other cycle
  bench.drain();
  count.check(bench.level() == 0, "queue empties by pops");
  bench.compare("overflow");
  {
    // Pops free room, so the next events are taken again.
    bench.pop_rate = 300;
    bench.popped.clear();
    bench.model.parity_events.clear();
    const unsigned overflows = bench.overflow_pulses;
    for (unsigned i = 0; i < 30; ++i) {
      bench.pulse(kEvCorrupt);
      bench.run(3);
    }
    bench.drain();
    count.check(bench.overflow_pulses == overflows, "no overflow while firmware pops");
    bench.compare("after overflow");
  }

  // STAGING UNDER BURSTS
  bench.reset();
  bench.pop_rate = 1000;
  bench.table(false, 1);
  for (unsigned ctx = 0; ctx < 64; ++ctx) {
    bench.allocate(ctx, makeJob(ctx % 128, 1000 + ctx));
    bench.lookup(ctx, true, 0);
  }
  bench.drain();
  {
    // Back-to-back completions of four events each while firmware pops: the
    // staging buffer holds them, so nothing is lost.
    for (unsigned ctx = 0; ctx < 32; ++ctx) {
      Completion c = makeCompletion(ctx, 2, kOpTimeout, true);
      c.clamp = true;
      c.untrusted = true;
      bench.complete(c);
    }
    bench.drain();
    count.check(bench.model.completion_events.size() == 128, "model: 128 events in the burst");
    count.check(bench.overflow_pulses == 0, "burst with pops loses nothing");
    bench.compare("burst with pops");
  }
  {
    // The same burst with nobody popping: the first 64 events are kept and
    // the other 64 are dropped and counted one by one.
    bench.reset();
    bench.table(false, 1);
    for (unsigned ctx = 0; ctx < 64; ++ctx) {
      bench.allocate(ctx, makeJob(ctx % 128, 2000 + ctx));
      bench.lookup(ctx, true, 0);
    }
    bench.drain();
    bench.pop_rate = 0;
    for (unsigned ctx = 0; ctx < 32; ++ctx) {
      Completion c = makeCompletion(ctx, 2, kOpTimeout, true);
      c.clamp = true;
      c.untrusted = true;
      bench.complete(c);
    }
    bench.drain();
    bench.run(400);  // the staging buffer feeds the queue at one event per cycle
    count.check(bench.level() == 64, "burst fills the queue");
    count.check(bench.overflow_pulses == 64, "64 burst events dropped, got " +
                                                 std::to_string(bench.overflow_pulses));
    bench.pop_rate = 1000;
    bench.drain();
    bench.model.completion_events.resize(64);
    bench.compare("burst without pops keeps the oldest");
  }

  // NEIGHBOUR PARITY ALONE
  bench.reset();
  bench.pop_rate = 1000;
  bench.pulseNeighbour(CacheKey{77, 12345, 2}, 19);
  bench.drain();
  count.check(bench.popped.size() == 1 && bench.popped[0].code == kEvParity &&
                  bench.popped[0].die == 77 && bench.popped[0].block == 12345 &&
                  bench.popped[0].zone == 2 && bench.popped[0].ctx == 19 &&
                  bench.popped[0].status == 0 && bench.popped[0].reads == 0 &&
                  bench.popped[0].die_unknown == 0 && bench.popped[0].upper == 0,
              "neighbour parity event carries the neighbour's key and the lookup's context");
  bench.compare("neighbour parity alone");
  count.check(bench.overflow_pulses == 0, "no overflow from one neighbour event");

  // BOTH LOOKUP SETS AND THE UPDATE PIPELINE IN ONE CYCLE
  bench.reset();
  for (unsigned i = 0; i < 20; ++i) {
    bench.pulseAllParity();
    bench.run(1 + bench.random(4));
  }
  for (unsigned i = 0; i < 10; ++i) bench.pulseAllParity();  // in consecutive cycles
  bench.drain();
  count.check(bench.model.nbr_events.size() == 30 && bench.model.parity_events.size() == 60,
              "model: 30 cycles of three parity events");
  count.check(bench.pushes == 90, "every event of the three sources enters the queue, got " +
                                      std::to_string(bench.pushes));
  count.check(bench.overflow_pulses == 0, "no overflow with three parity sources at once");
  bench.compare("three parity sources in one cycle");

  // NEIGHBOUR STAGING BUFFER FULL
  // A neighbour event and a corrupt status in every cycle: the queue serves the
  // neighbour buffer at most every other cycle, so its 32 entries fill and later
  // events are lost and counted. The corrupt count stays below its 63 and loses nothing.
  bench.reset();
  bench.pop_rate = 1000;
  {
    const unsigned raised = 100;
    for (unsigned i = 0; i < raised; ++i) bench.pulseNeighbour(CacheKey{100, i, 1}, 5, true);
    bench.drain();
    std::vector<unsigned> kept;
    unsigned corrupt = 0;
    bool other = false;
    for (const Event& e : bench.popped) {
      if (e.code == kEvParity && e.die == 100) {
        kept.push_back(e.block);
      } else if (e.code == kEvCorrupt) {
        ++corrupt;
      } else {
        other = true;
      }
    }
    bool in_order = true;
    for (size_t k = 1; k < kept.size(); ++k) in_order = in_order && kept[k] > kept[k - 1];
    bool first_kept = kept.size() >= 32;
    for (unsigned k = 0; first_kept && k < 32; ++k) first_kept = kept[k] == k;
    const unsigned lost = raised - unsigned(kept.size());
    count.check(!other, "only neighbour and corrupt events");
    count.check(in_order, "kept neighbour events in the order raised");
    count.check(first_kept, "the first 32 neighbour events fit the buffer");
    count.check(lost > 0, "a full neighbour buffer loses events, lost " + std::to_string(lost));
    count.check(bench.overflow_pulses == lost,
                "each lost neighbour event counts as an overflow, " +
                    std::to_string(bench.overflow_pulses) + " for " + std::to_string(lost));
    count.check(corrupt == raised, "corrupt events all kept");
    std::printf("  neighbour buffer: %u raised, %zu kept, %u lost\n", raised, kept.size(), lost);
  }

  // RANDOM TRAFFIC WITH RESETS
  bench.reset();
  bench.pop_rate = 900;
  bench.ready_rate = 700;
  unsigned checked_rounds = 0;
  unsigned done = 0;
  std::vector<Job> jobs(g_contexts);
  while (done < random_jobs) {
    bench.table(false, bench.random(8) | (bench.random(16) << 8));
    bench.table(true, bench.random(8) | (bench.random(16) << 8));
    for (unsigned ctx = 0; ctx < g_contexts; ++ctx) {
      jobs[ctx] = makeJob(bench.random(128), bench.random(24), bench.random(4) != 0,
                          bench.random(2));
      bench.allocate(ctx, jobs[ctx]);
      bench.lookup(ctx, bench.random(2), bench.random(16));
    }
    bench.drain();
    for (unsigned i = 0; i < 400; ++i) {
      Completion c = makeCompletion(bench.random(g_contexts), 1 + bench.random(9));
      const unsigned statuses[] = {kOk, kOk, kOk, kOk, kUncorrectable, kOpTimeout, kOpError,
                                   kAborted, kDeadline, kErased, kBusError};
      c.status = statuses[bench.random(11)];
      c.hit = bench.random(2);
      c.clamp = bench.random(10) == 0;
      c.untrusted = bench.random(10) == 0;
      bench.complete(c);
      if (bench.random(40) == 0) bench.pulse(kEvParity);
      if (bench.random(60) == 0) bench.pulseNeighbour(bench.randomKey(), bench.random(g_contexts + 16));
      if (bench.random(120) == 0) bench.pulseAllParity();
      if (bench.random(40) == 0) bench.pulse(kEvCorrupt);
      if (bench.random(60) == 0) bench.pulse(kEvSense, bench.random(g_contexts + 16));
      if (bench.random(60) == 0) bench.pulse(kEvBus, bench.random(g_contexts + 16));
      bench.run(bench.random(3));
    }
    bench.drain();
    done += 400;
    count.check(bench.overflow_pulses == 0, "random round without overflow");
    bench.compare("random round " + std::to_string(checked_rounds));
    ++checked_rounds;
    if (bench.random(3) == 0) {
      // Reset with events queued; the queue and the filter start empty again.
      bench.pop_rate = 0;
      bench.pulse(kEvParity);
      bench.drain();
      bench.reset();
      count.check(bench.level() == 0, "queue empty after a reset in mid-traffic");
      bench.pop_rate = 900;
    } else {
      bench.popped.clear();
      bench.model.completion_events.clear();
      bench.model.sense_events.clear();
      bench.model.bus_events.clear();
      bench.model.parity_events.clear();
      bench.model.nbr_events.clear();
      bench.model.corrupt = 0;
      bench.model.flagged = 0;
      bench.refresh_pulses = 0;
    }
  }

  std::printf("health: %u random completions, %llu cycles\n", done,
              (unsigned long long)bench.cycle);
  return count.finish();
}
