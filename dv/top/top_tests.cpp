#include "top_tests.h"

#include <algorithm>
#include <cstdio>
#include <map>
#include <sstream>

#include "../harness/top_env.h"

namespace rrm_dv {

bool g_lean_build = false;
bool g_verbose = false;

namespace {

// COMMON SET-UP
EnvOptions baseOptions(uint64_t seed) {
  EnvOptions o;
  o.seed = seed;
  o.verbose = g_verbose;
  o.config.usec_div = 32;
  o.config.op_timeout = 200;
  o.config.dec_deadline = 60;
  o.config.time_budget = 4000;
  o.config.trust = 400;
  o.config.erased_ones = 4592;
  o.config.pi_ones = 16;
  o.config.zone = {16, 32, 48};
  o.config.step_budget = 8;
  return o;
}

bool bringUp(TopEnv& env) {
  env.resetDut(8);
  if (!env.waitReady()) return false;
  return env.loadFirmware();
}

Request readRequest(unsigned tag, unsigned die, unsigned block, unsigned wordline, unsigned page_type,
                    unsigned mask = 0xf, bool host = true, unsigned budget = 0) {
  Request r;
  r.tag = tag;
  r.kind = kKindRead;
  r.host = host;
  r.die = die;
  r.block = block;
  r.wordline = wordline;
  r.page_type = page_type;
  r.mask = mask;
  r.budget = budget;
  r.buffer = 0x100000ULL * (tag + 1);
  return r;
}

Request abortRequest(unsigned tag) {
  Request r;
  r.tag = tag;
  r.kind = kKindAbort;
  return r;
}

const Completion* completionOf(const TopEnv& env, unsigned tag) {
  for (auto it = env.completions.rbegin(); it != env.completions.rend(); ++it) {
    if (it->tag == tag) return &*it;
  }
  return nullptr;
}

unsigned countIf(const TopEnv& env, bool (*predicate)(const Completion&)) {
  unsigned n = 0;
  for (const Completion& c : env.completions) n += predicate(c) ? 1 : 0;
  return n;
}

// Ends a test: drain, compare the counters and collect what the test saw.
TestResult finish(TopEnv& env, bool scenario, const std::string& note, uint64_t drain_cycles = 2000000) {
  env.drain(drain_cycles);
  env.checkCounters();
  TestResult result;
  result.cycles = env.cycle();
  result.pass = env.errors() == 0 && scenario;
  std::ostringstream text;
  text << env.completions.size() << " completions";
  if (!note.empty()) text << ", " << note;
  if (!scenario) text << ", scenario not reached";
  if (env.errors()) text << ", " << env.errors() << " errors";
  result.note = text.str();
  return result;
}

// RANDOM TRAFFIC
struct Traffic {
  unsigned jobs = 200;
  unsigned dies = 128;
  unsigned blocks = 6;
  unsigned send_percent = 30;
  unsigned duplicate_permil = 10;
  unsigned abort_permil = 10;
  unsigned bad_permil = 5;
  unsigned budget = 0;
  unsigned reuse_percent = 40;  // reads that go back to a zone read before
  std::vector<Request> recent;
};

double retentionOf(unsigned block) {
  static const double table[] = {0.0, 0.7, 1.5, 3.0, 0.0, 40.0};
  return table[block % 6];
}

unsigned pickBlock(std::mt19937_64& rng, unsigned blocks) {
  // the uncorrectable block is rare, because its jobs cost most decodes
  const unsigned draw = unsigned(rng() % 100);
  if (draw < 3 && blocks > 5) return 5;
  return unsigned(rng() % std::min(blocks, 5u));
}

void setRetention(TopEnv& env, unsigned dies, unsigned blocks) {
  for (unsigned d = 0; d < dies; ++d) {
    for (unsigned b = 0; b < blocks; ++b) env.channel.setRetention(d, b, retentionOf(b));
  }
}

unsigned freeTag(TopEnv& env) {
  for (unsigned attempt = 0; attempt < 512; ++attempt) {
    const unsigned tag = unsigned(env.rng() % 256);
    if (!env.model.live(tag) && !env.tagQueued(tag)) return tag;
  }
  return 256;
}

unsigned liveTag(TopEnv& env) {
  if (env.model.jobs().empty()) return 256;
  auto it = env.model.jobs().begin();
  std::advance(it, long(env.rng() % env.model.jobs().size()));
  return it->first;
}

void randomTraffic(TopEnv& env, Traffic& t, unsigned& sent) {
  while (sent < t.jobs && env.errors() < 20) {
    if (env.pendingRequests() < 4 && env.rng() % 100 < t.send_percent) {
      const unsigned roll = unsigned(env.rng() % 1000);
      if (roll < t.duplicate_permil) {
        const unsigned tag = liveTag(env);
        if (tag < 256) env.send(readRequest(tag, unsigned(env.rng() % t.dies), 0, 1, 0));
      } else if (roll < t.duplicate_permil + t.abort_permil) {
        const unsigned tag = liveTag(env);
        if (tag < 256) env.send(abortRequest(tag));
      } else if (roll < t.duplicate_permil + t.abort_permil + t.bad_permil) {
        Request r = abortRequest(unsigned(env.rng() % 256));
        if (env.rng() % 2) r.kind = 2 + unsigned(env.rng() % 2);
        if (!env.model.live(r.tag) && !env.tagQueued(r.tag)) env.send(r);
      } else {
        const unsigned tag = freeTag(env);
        if (tag < 256) {
          unsigned die = unsigned(env.rng() % t.dies);
          unsigned block = pickBlock(env.rng, t.blocks);
          unsigned wordline = unsigned(env.rng() % 64);
          if (!t.recent.empty() && env.rng() % 100 < t.reuse_percent) {
            const Request& old = t.recent[env.rng() % t.recent.size()];
            die = old.die;
            block = old.block;
            wordline = (old.wordline & ~15u) | unsigned(env.rng() % 16);
          }
          const unsigned mask = 1 + unsigned(env.rng() % 15);
          const Request r = readRequest(tag, die, block, wordline, unsigned(env.rng() % 4), mask,
                                        env.rng() % 4 != 0, t.budget);
          env.send(r);
          if (t.recent.size() < 24) {
            t.recent.push_back(r);
          } else {
            t.recent[env.rng() % t.recent.size()] = r;
          }
          ++sent;
        }
      }
    }
    env.tick();
  }
}

// TESTS
TestResult testMainPath(uint64_t seed) {
  TopEnv env(baseOptions(seed));
  if (!bringUp(env)) return finish(env, false, "bring-up");
  env.channel.setRetention(1, 10, 0.0);
  env.channel.setRetention(2, 20, 1.5);
  env.channel.setRetention(3, 30, 40.0);
  env.channel.markWordline(4, 0, 40, 5, PageState::kErased);
  env.channel.markWordline(4, 0, 40, 6, PageState::kInterrupted);

  // healthy reads miss, pass at the defaults and allocate nothing
  for (unsigned pt = 0; pt < 4; ++pt) env.send(readRequest(pt, 1, 10, 3, pt));
  env.drain(400000);
  // aged zone recovers through the table, then hits
  for (unsigned pt = 0; pt < 4; ++pt) env.send(readRequest(10 + pt, 2, 20, 20, pt));
  env.drain(800000);
  for (unsigned pt = 0; pt < 4; ++pt) env.send(readRequest(14 + pt, 2, 20, 25, pt));
  env.drain(800000);
  for (unsigned pt = 0; pt < 4; ++pt) env.send(readRequest(18 + pt, 2, 20, 26, pt, 0x5));
  // uncorrectable, erased and program-interrupted
  env.send(readRequest(30, 3, 30, 2, 2));
  env.send(readRequest(40, 4, 40, 5, 1));
  env.send(readRequest(41, 4, 40, 6, 3));
  env.drain(2000000);
  for (unsigned pt = 0; pt < 4; ++pt) env.send(readRequest(50 + pt, 1, 10, 4, pt));

  env.drain(400000);
  unsigned hits = 0;
  for (unsigned tag = 14; tag < 22; ++tag) {
    const Completion* c = completionOf(env, tag);
    hits += c && c->hit ? 1 : 0;
  }
  const Completion* unc = completionOf(env, 30);
  const Completion* erased = completionOf(env, 40);
  const Completion* interrupted = completionOf(env, 41);
  const unsigned table_passes = countIf(env, [](const Completion& c) {
    return c.status == kOk && c.method == kMethodTable;
  });
  const bool scenario = hits == 8 && unc && unc->status == kUncorrectable && erased &&
                        erased->status == kErased && interrupted &&
                        interrupted->status == kProgramInterrupted && table_passes >= 2;
  return finish(env, scenario, std::to_string(hits) + " of 8 warm reads hit, " +
                                   std::to_string(table_passes) + " table recoveries");
}

TestResult testFourPageTypes(uint64_t seed) {
  TopEnv env(baseOptions(seed));
  if (!bringUp(env)) return finish(env, false, "bring-up");
  env.channel.setRetention(7, 70, 1.5);
  for (unsigned pt = 0; pt < 4; ++pt) env.send(readRequest(pt, 7, 70, 33 + pt, pt));
  env.drain(1000000);
  unsigned recovered = 0;
  for (unsigned pt = 0; pt < 4; ++pt) {
    const Completion* c = completionOf(env, pt);
    recovered += c && c->status == kOk && c->method != kMethodFirst ? 1 : 0;
  }
  for (unsigned pt = 0; pt < 4; ++pt) env.send(readRequest(4 + pt, 7, 70, 40 + pt, pt));
  env.drain(1000000);
  unsigned hits = 0;
  for (unsigned pt = 0; pt < 4; ++pt) {
    const Completion* c = completionOf(env, 4 + pt);
    hits += c && c->hit ? 1 : 0;
  }
  return finish(env, recovered == 4 && hits == 4,
                std::to_string(recovered) + " recovered concurrently, " + std::to_string(hits) + " hits after");
}

TestResult testBackToBackHits(uint64_t seed) {
  EnvOptions o = baseOptions(seed);
  o.req_gap = 0;
  TopEnv env(o);
  if (!bringUp(env)) return finish(env, false, "bring-up");
  env.channel.setRetention(9, 90, 1.5);
  env.send(readRequest(0, 9, 90, 3, 0));
  env.send(readRequest(1, 9, 90, 4, 2));
  env.drain(1000000);
  for (unsigned i = 0; i < 8; ++i) env.send(readRequest(10 + i, 9, 90, 5 + i, i % 2 ? 2 : 0, 0x3));
  env.drain(1000000);
  unsigned hits = 0;
  for (unsigned i = 0; i < 8; ++i) {
    const Completion* c = completionOf(env, 10 + i);
    hits += c && c->hit ? 1 : 0;
  }
  // Both page types' levels stay known on the die, so at most one SET_OFFSETS each
  unsigned set_offsets = 0;
  for (const OpRecord& op : env.ops) {
    set_offsets += op.header.ctx >= 10 && op.header.ctx < 18 && op.header.type == kOpSetOffsets ? 1 : 0;
  }
  return finish(env, hits == 8 && set_offsets <= 2,
                std::to_string(hits) + " back-to-back hits, " + std::to_string(set_offsets) + " SET_OFFSETS");
}

TestResult testHitWorse(uint64_t seed) {
  TopEnv env(baseOptions(seed));
  if (!bringUp(env)) return finish(env, false, "bring-up");
  env.channel.setRetention(11, 110, 3.0);
  env.send(readRequest(0, 11, 110, 20, 3));
  env.drain(1000000);
  // the block is rewritten without an erase notify, so the cached offsets now hurt
  env.channel.setRetention(11, 110, 0.0);
  env.send(readRequest(1, 11, 110, 21, 3));
  env.drain(1000000);
  env.send(readRequest(2, 11, 110, 22, 3));
  env.drain(1000000);
  const Completion* worse = completionOf(env, 1);
  const Completion* after = completionOf(env, 2);
  const bool scenario = worse && worse->hit && worse->method == kMethodDefault && worse->status == kOk &&
                        after && after->hit && after->method == kMethodFirst;
  return finish(env, scenario, "");
}

TestResult testEraseRace(uint64_t seed) {
  TopEnv env(baseOptions(seed));
  if (!bringUp(env)) return finish(env, false, "bring-up");
  env.channel.setRetention(12, 120, 3.0);
  env.channel.setRetention(12, 121, 1.5);

  // erase after lookup, while the retry runs
  env.send(readRequest(0, 12, 120, 3, 3));
  env.runUntil([&] { return env.first_op_cycle.count(0) != 0; }, 100000, "first op of tag 0");
  env.run(400);
  env.sendErase(12, 120);
  env.drain(1000000);
  env.send(readRequest(1, 12, 120, 4, 3));
  env.drain(1000000);

  // erase before lookup
  env.send(readRequest(2, 12, 121, 40, 1));
  env.drain(1000000);
  env.sendErase(12, 121);
  env.run(50);
  env.send(readRequest(3, 12, 121, 41, 1));
  env.drain(1000000);

  const Completion* in_flight = completionOf(env, 0);
  const Completion* after = completionOf(env, 1);
  const Completion* warmed = completionOf(env, 2);
  const Completion* erased = completionOf(env, 3);
  const uint32_t drops = env.readRegister(uint16_t(reg::kCounterBase + 4 * kCntUpdateDrop));
  if (drops != env.model.count[kCntUpdateDrop]) {
    env.error("UPDATE_DROP reads " + std::to_string(drops) + ", model " +
              std::to_string(env.model.count[kCntUpdateDrop]));
  }
  const bool scenario = in_flight && in_flight->status == kOk && in_flight->method != kMethodFirst && after &&
                        !after->hit && warmed && warmed->status == kOk && erased && !erased->hit;
  return finish(env, scenario, std::to_string(drops) + " updates dropped");
}

TestResult testUntrustedClamp(uint64_t seed) {
  EnvOptions o = baseOptions(seed);
  o.config.trust = 3;
  TopEnv env(o);
  env.resetDut(8);
  env.waitReady();
  TableBank bank = env.defaultTables();
  bank.level_map[14].minimum = -30;
  bank.level_map[13].minimum = -30;
  env.writeScalars(o.config);
  env.loadTables(bank);
  env.apbDrain();
  env.commitBank();
  env.channel.setRetention(13, 130, 0.4);
  env.channel.setRetention(13, 131, 3.0);
  env.apbWrite(reg::kIrqEnable, 1u << kIrqUntrusted);
  for (unsigned i = 0; i < 4; ++i) env.send(readRequest(i, 13, 130, 10 + i, i));
  env.send(readRequest(4, 13, 131, 10, 3));
  env.send(readRequest(5, 13, 131, 50, 2));
  env.drain(2000000);
  const unsigned untrusted = countIf(env, [](const Completion& c) { return c.untrusted; });
  const unsigned clamped = countIf(env, [](const Completion& c) { return c.clamp; });
  const bool irq = env.irq();
  const uint32_t status = env.readRegister(reg::kIrqStatus);
  if (untrusted && (!irq || !((status >> kIrqUntrusted) & 1))) env.error("untrusted pass raised no interrupt");
  env.apbWrite(reg::kIrqStatus, 1u << kIrqUntrusted);
  env.apbDrain();
  env.run(4);
  if (env.irq()) env.error("irq stays high after IRQ_STATUS is cleared");
  return finish(env, untrusted > 0 && clamped > 0,
                std::to_string(untrusted) + " untrusted, " + std::to_string(clamped) + " clamped");
}

TestResult testRandom(uint64_t seed) {
  TopEnv env(baseOptions(seed));
  if (!bringUp(env)) return finish(env, false, "bring-up");
  Traffic t;
  t.jobs = 300;
  t.dies = 32;
  t.send_percent = 8;
  setRetention(env, t.dies, t.blocks);
  unsigned sent = 0;
  randomTraffic(env, t, sent);
  env.drain(2000000);
  const unsigned ok = countIf(env, [](const Completion& c) { return c.status == kOk; });
  const unsigned hits = countIf(env, [](const Completion& c) { return c.hit; });
  return finish(env, ok > 100 && hits > 0, std::to_string(ok) + " OK, " + std::to_string(hits) + " hits of " +
                                    std::to_string(env.model.hit_expected) + " entries found by the model");
}

TestResult testFaults(uint64_t seed) {
  EnvOptions o = baseOptions(seed);
  // four times the test plan's rates, so that every fault shows up in a short run
  o.faults.stall = 8000;
  o.faults.timeout = 2000;
  o.faults.corrupt = 2000;
  o.faults.late = 2000;
  o.faults.error = 2000;
  o.faults.decode_late = 2000;
  TopEnv env(o);
  if (!bringUp(env)) return finish(env, false, "bring-up");
  Traffic t;
  t.jobs = 250;
  t.dies = 64;
  setRetention(env, t.dies, t.blocks);
  unsigned sent = 0;
  randomTraffic(env, t, sent);
  env.drain(3000000);
  const unsigned injected = env.timeouts_injected + env.corrupt_injected + env.late_statuses + env.errors_injected;
  std::ostringstream note;
  note << env.timeouts_injected << " timeouts, " << env.corrupt_injected << " corrupt, " << env.late_statuses
       << " late, " << env.errors_injected << " errors, " << env.late_decodes << " late decodes";
  return finish(env, injected >= 3, note.str(), 3000000);
}

TestResult testFaultsPlan(uint64_t seed) {
  EnvOptions o = baseOptions(seed);
  o.faults.stall = 2000;
  o.faults.timeout = 500;
  o.faults.corrupt = 500;
  o.faults.late = 500;
  o.faults.decode_late = 500;
  TopEnv env(o);
  if (!bringUp(env)) return finish(env, false, "bring-up");
  Traffic t;
  t.jobs = 400;
  t.dies = 64;
  setRetention(env, t.dies, t.blocks);
  unsigned sent = 0;
  randomTraffic(env, t, sent);
  std::ostringstream note;
  note << env.timeouts_injected << " timeouts, " << env.corrupt_injected << " corrupt, " << env.late_statuses
       << " late, " << env.late_decodes << " late decodes";
  return finish(env, env.timeouts_injected + env.corrupt_injected + env.late_statuses >= 1, note.str(), 3000000);
}

TestResult testLateDecodes(uint64_t seed) {
  EnvOptions o = baseOptions(seed);
  o.faults.decode_late = 25000;
  o.faults.decode_drop = 5000;
  o.faults.late = 3000;
  TopEnv env(o);
  if (!bringUp(env)) return finish(env, false, "bring-up");
  Traffic t;
  t.jobs = 150;
  t.dies = 32;
  setRetention(env, t.dies, t.blocks);
  unsigned sent = 0;
  randomTraffic(env, t, sent);
  return finish(env, env.late_decodes >= 10 && env.dropped_decodes >= 1,
                std::to_string(env.late_decodes) + " late decodes, " + std::to_string(env.dropped_decodes) +
                    " decodes never reported");
}

TestResult testStuckChannel(uint64_t seed) {
  TopEnv env(baseOptions(seed));
  if (!bringUp(env)) return finish(env, false, "bring-up");
  Traffic t;
  t.jobs = 80;
  t.blocks = 3;
  setRetention(env, t.dies, t.blocks);
  unsigned sent = 0;
  randomTraffic(env, t, sent);
  env.stickChannel(5);
  const size_t before = env.completions.size();
  t.jobs = 220;
  randomTraffic(env, t, sent);
  env.run(env.model.config.op_timeout * env.model.config.usec_div + 2000);
  size_t others = 0;
  size_t timeouts = 0;
  for (size_t i = before; i < env.completions.size(); ++i) {
    const Completion& c = env.completions[i];
    if (c.status == kOpTimeout) ++timeouts;
    if (c.status == kOk) ++others;
  }
  env.unstickChannel(5);
  t.jobs = 300;
  randomTraffic(env, t, sent);
  return finish(env, others > 50 && timeouts > 0,
                std::to_string(others) + " OK while stuck, " + std::to_string(timeouts) + " timed out");
}

TestResult testAbortDeadline(uint64_t seed) {
  EnvOptions o = baseOptions(seed);
  o.read_min = 200;
  o.read_max = 400;
  TopEnv env(o);
  if (!bringUp(env)) return finish(env, false, "bring-up");
  env.channel.setRetention(20, 200, 40.0);
  env.channel.setRetention(23, 230, 40.0);
  env.channel.setRetention(21, 210, 3.0);
  env.channel.setRetention(22, 220, 3.0);

  // queued behind a long job on die 20
  env.send(readRequest(0, 20, 200, 1, 3));
  env.send(readRequest(1, 20, 200, 2, 3));
  env.send(readRequest(2, 20, 200, 3, 3));
  env.send(readRequest(6, 20, 200, 4, 3, 0xf, true, 20));
  env.runUntil([&] { return env.accept_cycle.count(2) != 0; }, 10000, "tag 2 accepted");
  env.send(abortRequest(2));

  // holding its die
  env.send(readRequest(3, 21, 210, 1, 3));
  env.runUntil([&] { return env.first_op_cycle.count(3) != 0; }, 10000, "first op of tag 3");
  env.send(abortRequest(3));

  // waiting for its decodes
  env.send(readRequest(4, 22, 220, 1, 3));
  env.runUntil(
      [&] {
        for (const OpRecord& op : env.ops) {
          if (op.header.ctx == 4 && op.header.type == kOpDataOut) return true;
        }
        return false;
      },
      50000, "DATA_OUT of tag 4");
  env.send(abortRequest(4));

  // abort right behind its own read, before any op
  env.send(readRequest(7, 24, 210, 1, 3));
  env.send(abortRequest(7));

  // deadline while it runs
  env.send(readRequest(5, 23, 230, 1, 3, 0xf, true, 30));
  env.drain(3000000);

  const Completion* queued = completionOf(env, 2);
  const Completion* holding = completionOf(env, 3);
  const Completion* decoding = completionOf(env, 4);
  const Completion* running_deadline = completionOf(env, 5);
  const Completion* queued_deadline = completionOf(env, 6);
  const Completion* at_intake = completionOf(env, 7);
  uint64_t queued_latency = 0;
  for (size_t i = 0; i < env.completions.size(); ++i) {
    if (env.completions[i].tag == 2) queued_latency = env.completion_cycles[i] - env.accept_cycle[2];
  }
  const bool scenario = queued && queued->status == kAborted && holding && decoding && running_deadline &&
                        running_deadline->status == kDeadline && queued_deadline &&
                        queued_deadline->status == kDeadline && at_intake;
  std::ostringstream note;
  note << "abort-to-completion max " << env.abort_latency_max << " cycles, queued abort "
       << queued_latency << " cycles after accept, deadline-to-completion max " << env.deadline_lateness_max
       << " us";
  // An abort of a queued job completes at once; we allow for m_cpl backpressure
  if (queued && queued->status == kAborted && queued_latency > 100) env.error("queued abort took too long");
  const uint64_t bound = env.model.config.op_timeout + env.model.config.dec_deadline + 3;
  if (env.deadline_lateness_max > bound) env.error("deadline-to-completion above the bound");
  if (env.abort_latency_max > bound * env.model.config.usec_div) env.error("abort-to-completion above the bound");
  if (holding) note << ", holding " << statusName(holding->status);
  if (decoding) note << ", decoding " << statusName(decoding->status);
  if (at_intake) note << ", at intake " << statusName(at_intake->status);
  return finish(env, scenario, note.str(), 3000000);
}

// Budgets short enough that deadlines fall in every phase of a job
TestResult testDeadlines(uint64_t seed) {
  TopEnv env(baseOptions(seed));
  if (!bringUp(env)) return finish(env, false, "bring-up");
  Traffic t;
  t.jobs = 200;
  t.dies = 16;
  t.budget = 40;
  t.send_percent = 20;
  setRetention(env, t.dies, t.blocks);
  unsigned sent = 0;
  randomTraffic(env, t, sent);
  env.drain(2000000);
  const unsigned deadlines = countIf(env, [](const Completion& c) { return c.status == kDeadline; });
  const unsigned ok = countIf(env, [](const Completion& c) { return c.status == kOk; });
  std::ostringstream note;
  note << deadlines << " DEADLINE, " << ok << " OK, deadline-to-completion max " << env.deadline_lateness_max
       << " us";
  const uint64_t bound = env.model.config.op_timeout + env.model.config.dec_deadline + 3;
  if (env.deadline_lateness_max > bound) env.error("deadline-to-completion above the bound");
  return finish(env, deadlines >= 10 && ok >= 10, note.str());
}

TestResult testTableCommit(uint64_t seed) {
  TopEnv env(baseOptions(seed));
  if (!bringUp(env)) return finish(env, false, "bring-up");
  env.channel.setRetention(30, 300, 3.0);
  env.channel.setRetention(31, 310, 3.0);
  for (unsigned pt = 0; pt < 4; ++pt) env.send(readRequest(pt, 30, 300, 5 + pt, pt));
  env.runUntil([&] { return env.first_op_cycle.size() >= 4; }, 100000, "first ops");
  env.run(300);

  // new table in the free shadow bank: steps in the other order
  TableBank bank = env.defaultTables();
  for (unsigned pt = 0; pt < 4; ++pt) {
    for (unsigned s = 0; s < kRetrySteps; ++s) bank.retry[pt][s] = retryStep(kRetrySteps - 1 - s);
  }
  env.loadTables(bank);
  env.apbDrain();
  const bool committed = env.commitBank();
  bool refused_write = false;
  bool refused_commit = false;
  const uint32_t bank_status = env.readRegister(reg::kBank);
  env.apbWrite(reg::kRetryLength, 8, [&](bool slverr) { refused_write = slverr; });
  env.apbDrain();
  env.apbWrite(reg::kBank, 1, [&](bool slverr) { refused_commit = slverr; });
  env.apbDrain();
  const bool jobs_running = env.liveJobs() > 0;
  for (unsigned pt = 0; pt < 4; ++pt) env.send(readRequest(4 + pt, 31, 310, 5 + pt, pt));
  env.drain(2000000);
  const uint32_t bank_idle = env.readRegister(reg::kBank);
  bool accepted_later = false;
  env.apbWrite(reg::kRetryLength, 8, [&](bool slverr) { accepted_later = !slverr; });
  env.apbDrain();
  if (jobs_running) {
    if (!((bank_status >> 1) & 1)) env.error("BANK.shadow_busy clear while old-bank jobs run");
    if (!refused_write) env.error("table write to a busy shadow bank accepted");
    if (!refused_commit) env.error("commit with a busy shadow bank accepted");
  }
  if ((bank_idle >> 1) & 1) env.error("BANK.shadow_busy set with no jobs");
  if (!accepted_later) env.error("table write refused after the old bank drained");
  return finish(env, committed && jobs_running, "");
}

TestResult testRegisters(uint64_t seed) {
  TopEnv env(baseOptions(seed));
  env.resetDut(8);
  struct Reset {
    uint16_t address;
    uint32_t value;
    const char* name;
  };
  const Reset resets[] = {
      {reg::kId, reg::kIdValue, "ID"},      {reg::kCtrl, 0, "CTRL"},
      {reg::kBank, 0, "BANK"},              {reg::kStepBudget, 8, "STEP_BUDGET"},
      {reg::kTimeBudget, 10000, "TIME_BUDGET"}, {reg::kOpTimeout, 200, "OP_TIMEOUT"},
      {reg::kDecDeadline, 100, "DEC_DEADLINE"}, {reg::kTrust, 400, "TRUST"},
      {reg::kErasedOnes, 36800, "ERASED_ONES"}, {reg::kPiOnes, 64, "PI_ONES"},
      {reg::kSched, 0x1008, "SCHED"},       {reg::kZone0, 192, "ZONE0"},
      {reg::kZone1, 384, "ZONE1"},          {reg::kZone2, 576, "ZONE2"},
      {reg::kUsecDiv, 320, "USEC_DIV"},     {reg::kIrqStatus, 0, "IRQ_STATUS"},
      {reg::kIrqEnable, 0, "IRQ_ENABLE"},   {reg::kStatus, 0, "STATUS"},
  };
  for (const Reset& r : resets) {
    bool slverr = false;
    const uint32_t value = env.readRegister(r.address, &slverr);
    if (value != r.value || slverr) {
      env.error(std::string(r.name) + " reads " + std::to_string(value) + " after reset, expected " +
                std::to_string(r.value));
    }
  }
  const uint32_t build = env.readRegister(reg::kBuild);
  const uint32_t expected_build = 128 | (g_lean_build ? 0 : (3u << 24));
  if (build != expected_build) env.error("BUILD reads " + std::to_string(build));
  for (unsigned n = 0; n < kCounters; ++n) {
    if (env.readRegister(uint16_t(reg::kCounterBase + 4 * n)) != 0) env.error("counter not zero after reset");
  }

  // refused accesses
  auto refused = [&](uint16_t address, uint32_t data, unsigned strobe, const char* what) {
    bool slverr = false;
    env.apbWrite(address, data, [&](bool e) { slverr = e; }, strobe);
    env.apbDrain();
    if (!slverr) env.error(std::string(what) + " got no PSLVERR");
  };
  refused(reg::kId, 0, 0xf, "write to ID");
  refused(reg::kBuild, 0, 0xf, "write to BUILD");
  refused(0x0100, 1, 0xf, "write to an unmapped offset");
  refused(reg::kTrust, 7, 0x3, "partial-strobe write");
  refused(uint16_t(reg::kTrust + 2), 7, 0xf, "unaligned write");
  refused(reg::kDieCmd, 5, 0xf, "DIE_CMD with command 0");
  if (env.readRegister(reg::kTrust) != 400) env.error("partial-strobe write changed TRUST");
  bool slverr = false;
  const uint32_t unmapped = env.readRegister(0x0104, &slverr);
  if (!slverr || unmapped != 0) env.error("unmapped read gave no PSLVERR or non-zero data");
  if (env.readRegister(reg::kLevelMap, &slverr) != 0 || slverr) env.error("table window read not 0 without error");
  if (env.readRegister(reg::kDieCmd, &slverr) != 0 || slverr) env.error("DIE_CMD read not 0 without error");
  env.readRegister(uint16_t(reg::kTrust + 1), &slverr);
  if (!slverr) env.error("unaligned read got no PSLVERR");

  // read-write fields
  struct Field {
    uint16_t address;
    uint32_t mask;
  };
  const Field fields[] = {{reg::kCtrl, 0x1},          {reg::kStepBudget, 0x3f}, {reg::kTimeBudget, 0xffff},
                          {reg::kOpTimeout, 0xffff},  {reg::kDecDeadline, 0xffff}, {reg::kTrust, 0xfff},
                          {reg::kErasedOnes, 0xffff}, {reg::kPiOnes, 0xffff},   {reg::kSched, 0xffff},
                          {reg::kZone0, 0x3ff},       {reg::kZone1, 0x3ff},     {reg::kZone2, 0x3ff},
                          {reg::kIrqEnable, 0xff}};
  for (const Field& f : fields) {
    const uint32_t pattern = 0xa5a5a5a5u & f.mask;
    env.apbWrite(f.address, pattern | ~f.mask);
    env.apbDrain();
    const uint32_t value = env.readRegister(f.address);
    if (value != pattern) {
      env.error("register " + std::to_string(f.address) + " reads " + std::to_string(value) +
                " after writing " + std::to_string(pattern | ~f.mask));
    }
  }

  // interrupt from a duplicate tag, cleared by W1C
  env.waitReady();
  env.loadFirmware();
  env.apbWrite(reg::kIrqEnable, 1u << kIrqDupTag);
  env.apbDrain();
  if (env.irq()) env.error("irq high with nothing pending");
  env.channel.setRetention(40, 400, 40.0);
  env.send(readRequest(7, 40, 400, 1, 3));
  env.send(readRequest(7, 41, 400, 1, 0));
  env.runUntil([&] { return env.pendingRequests() == 0; }, 10000, "requests taken");
  env.run(8);
  const uint32_t status = env.readRegister(reg::kIrqStatus);
  if (!(status & 1) || !env.irq()) env.error("duplicate tag raised no interrupt");
  env.apbWrite(reg::kIrqStatus, 1);
  env.apbDrain();
  env.run(2);
  if (env.irq() || (env.readRegister(reg::kIrqStatus) & 1)) env.error("IRQ_STATUS write of one did not clear");
  env.drain(2000000);

  // counters clear on write
  env.checkCounters();
  env.apbWrite(uint16_t(reg::kCounterBase + 4 * kCntCompletions), 0);
  env.apbDrain();
  if (env.readRegister(uint16_t(reg::kCounterBase + 4 * kCntCompletions)) != 0) {
    env.error("counter write did not clear it");
  }
  env.model.count[kCntCompletions] = 0;
  return finish(env, true, "");
}

TestResult testResetTraffic(uint64_t seed) {
  TopEnv env(baseOptions(seed));
  if (!bringUp(env)) return finish(env, false, "bring-up");
  Traffic t;
  t.jobs = 60;
  t.dies = 48;
  setRetention(env, t.dies, t.blocks);
  unsigned resets = 0;
  for (unsigned round = 0; round < 3; ++round) {
    unsigned sent = 0;
    randomTraffic(env, t, sent);
    env.run(200 + env.rng() % 800);
    if (round < 2) {
      if (env.liveJobs() > 0) ++resets;
      env.resetDut(2 + unsigned(env.rng() % 12));
      if (!env.waitReady() || !env.loadFirmware()) break;
    }
  }
  return finish(env, resets >= 1, std::to_string(resets) + " resets with jobs live");
}

TestResult testFirstCycle(uint64_t seed) {
  EnvOptions o = baseOptions(seed);
  o.req_gap = 0;
  TopEnv env(o);
  if (!bringUp(env)) return finish(env, false, "bring-up");
  env.send(readRequest(1, 2, 3, 4, 1));
  env.run(100);
  env.resetDut(6);

  // every port in the first cycle after reset
  OpStatus stale;
  stale.ctx = 5;
  stale.die = 3;
  stale.type = kOpRead;
  env.injectStatus(stale, false);
  DecodeReport report;
  report.ctx = 6;
  report.ones = 2000;
  env.injectReport(report);
  env.send(readRequest(9, 2, 3, 4, 1));
  env.sendErase(0, 999);
  uint32_t id = 0;
  env.apbRead(reg::kId, [&](uint32_t data, bool) { id = data; });
  env.first_cycle_probe = true;
  env.tick();
  if (!env.opstAccepted()) env.error("s_opst not accepted in the first cycle after reset");
  if (!env.hdecAccepted()) env.error("s_hdec not accepted in the first cycle after reset");
  env.tick();
  if (env.apbBusy()) env.error("APB access not completed in the first two cycles after reset");
  if (id != reg::kIdValue) env.error("ID read in the first cycle after reset gave " + std::to_string(id));
  env.writeScalars(o.config);
  env.loadTables(env.defaultTables());
  env.apbWrite(reg::kBank, 1);
  env.apbDrain();
  env.waitReady();
  env.drain(1000000);
  const uint32_t stale_status = env.readRegister(uint16_t(reg::kCounterBase + 4 * kCntStaleStatus));
  const uint32_t stale_decode = env.readRegister(uint16_t(reg::kCounterBase + 4 * kCntStaleDecode));
  if (stale_status != 1) env.error("STALE_STATUS reads " + std::to_string(stale_status) + ", expected 1");
  if (stale_decode != 1) env.error("STALE_DECODE reads " + std::to_string(stale_decode) + ", expected 1");
  const Completion* c = completionOf(env, 9);
  return finish(env, c && c->status == kOk, "");
}

TestResult testRestore(uint64_t seed, bool both_banks) {
  TopEnv env(baseOptions(seed));
  if (!bringUp(env)) return finish(env, false, "bring-up");
  if (both_banks && !env.loadFirmware()) return finish(env, false, "second bank");
  env.channel.setRetention(50, 500, 1.5);
  env.send(readRequest(0, 50, 500, 1, 2));
  env.drain(1000000);
  env.apbWrite(reg::kDieCmd, 50 | (kDieRestore << 8));
  env.run(2000);
  // the die loses its offsets, which firmware reports with an invalidate
  env.apbWrite(reg::kDieCmd, 50 | (kDieInvalidate << 8), [&env](bool) { env.scrambleDie(50); });
  env.run(200);
  env.send(readRequest(1, 50, 500, 2, 2));
  env.drain(1000000);
  // automatic restore when the die goes idle
  env.apbWrite(reg::kCtrl, 1);
  env.apbDrain();
  env.send(readRequest(2, 50, 500, 3, 2));
  env.drain(1000000);
  env.run(3000);
  unsigned restores = 0;
  for (const OpRecord& op : env.ops) restores += op.header.type == kOpRestore ? 1 : 0;
  env.send(readRequest(3, 50, 500, 4, 2));
  return finish(env, restores >= 2, std::to_string(restores) + " RESTORE ops");
}

TestResult testLatency(uint64_t seed, unsigned measured_target, unsigned codeword_bits, bool background) {
  EnvOptions o = baseOptions(seed);
  o.codeword_bits = codeword_bits;
  o.op_stall = 0;
  o.cpl_stall = 0;
  o.req_gap = 0;
  if (codeword_bits > 4608) o.config.erased_ones = codeword_bits - 64;
  TopEnv env(o);
  if (!bringUp(env)) return finish(env, false, "bring-up");
  const unsigned warm_dies = 32;
  for (unsigned d = 0; d < warm_dies; ++d) {
    env.channel.setRetention(d, 600, 3.0);
    env.send(readRequest(d, d, 600, 1, 0, 0x1));
  }
  env.drain(2000000);

  std::vector<uint64_t> latency;
  std::map<unsigned, bool> measured;
  std::map<unsigned, uint64_t> first_op_latency;
  size_t seen_completions = env.completions.size();
  unsigned next_measured = 0;
  uint64_t last_send = 0;
  const uint64_t limit = env.cycle() + 400ULL * measured_target + 200000;
  while (latency.size() < measured_target && env.errors() < 10) {
    if (env.cycle() > limit) {
      env.error("watchdog: " + std::to_string(latency.size()) + " hit latencies measured");
      break;
    }
    // background misses on dies 64 to 127
    if (background && env.pendingRequests() == 0 && env.liveJobs() < 100 && env.rng() % 3 == 0) {
      const unsigned tag = 64 + unsigned(env.rng() % 192);
      if (!env.model.live(tag) && !env.tagQueued(tag)) {
        env.send(readRequest(tag, 64 + unsigned(env.rng() % 64), 601, unsigned(env.rng() % 64),
                             unsigned(env.rng() % 4), 0x1));
      }
    }
    if (env.pendingRequests() == 0 && env.cycle() > last_send + 20) {
      const unsigned die = next_measured % warm_dies;
      const unsigned tag = die + 32;
      if (env.dieIdle(die) && !env.model.live(tag) && !measured.count(tag)) {
        env.send(readRequest(tag, die, 600, 2 + unsigned(env.rng() % 14), 0, 0x1));
        measured[tag] = false;
        last_send = env.cycle();
      }
      ++next_measured;
    }
    env.tick();
    // a first op is counted once the completion shows the read hit
    for (auto it = measured.begin(); it != measured.end();) {
      const unsigned tag = it->first;
      if (!it->second && env.first_op_cycle.count(tag) && env.accept_cycle.count(tag) &&
          env.model.live(tag)) {
        first_op_latency[tag] = env.first_op_cycle[tag] - env.accept_cycle[tag];
        it->second = true;
      }
      ++it;
    }
    for (; seen_completions < env.completions.size(); ++seen_completions) {
      const Completion& c = env.completions[seen_completions];
      auto it = measured.find(c.tag);
      if (it == measured.end() || !it->second) continue;
      if (c.hit) latency.push_back(first_op_latency[c.tag]);
      measured.erase(it);
    }
  }
  env.drain(2000000);
  const uint64_t worst = latency.empty() ? 0 : *std::max_element(latency.begin(), latency.end());
  double mean = 0;
  for (uint64_t l : latency) mean += double(l);
  if (!latency.empty()) mean /= double(latency.size());
  if (worst > 10) {
    std::map<uint64_t, unsigned> histogram;
    for (uint64_t l : latency) ++histogram[l];
    std::string text;
    for (const auto& bin : histogram) text += " " + std::to_string(bin.first) + ":" + std::to_string(bin.second);
    env.error("request to first op took " + std::to_string(worst) + " cycles on a hit (cycles:reads" + text + ")");
  }
  const unsigned hits = countIf(env, [](const Completion& c) { return c.hit && c.tag >= 32 && c.tag < 64; });
  char note[160];
  std::snprintf(note, sizeof note, "hit latency over %zu reads: max %llu, mean %.2f cycles, %u hits", latency.size(),
                static_cast<unsigned long long>(worst), mean, hits);
  return finish(env, latency.size() >= measured_target && hits >= latency.size() * 9 / 10, note);
}

TestResult testThroughput(uint64_t seed) {
  EnvOptions o = baseOptions(seed);
  o.op_stall = 0;
  o.req_gap = 0;
  TopEnv env(o);
  if (!bringUp(env)) return finish(env, false, "bring-up");
  env.hold_status = true;
  const uint64_t stalls_first = env.req_stall_cycles;
  for (unsigned d = 0; d < 128; ++d) env.send(readRequest(d, d, 700, 1, 0, 0x1));
  env.runUntil([&] { return env.ops.size() >= 128; }, 20000, "one op on every die");
  const uint64_t stalls_before = env.req_stall_cycles;
  const uint64_t start = env.cycle();
  for (unsigned tag = 128; tag < 256; ++tag) env.send(readRequest(tag, unsigned(env.rng() % 128), 701, 2, 1, 0x1));
  env.runUntil([&] { return env.pendingRequests() == 0; }, 20000, "every request accepted");
  const uint64_t cycles = env.cycle() - start;
  const uint64_t stalls = env.req_stall_cycles - stalls_before;
  const uint64_t stalls_all = env.req_stall_cycles - stalls_first;
  if (stalls_all != stalls) env.error("s_req refused " + std::to_string(stalls_all - stalls) + " cycles before the dies were busy");
  env.hold_status = false;
  if (stalls) env.error("s_req refused " + std::to_string(stalls) + " cycles while all dies were busy");
  char note[120];
  std::snprintf(note, sizeof note, "128 reads accepted in %llu cycles with all 128 dies busy, %llu refused cycles",
                static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(stalls));
  return finish(env, env.ops.size() >= 128, note);
}

// MEASUREMENT RUNS
constexpr unsigned kFullCodewordBits = 36864;
constexpr unsigned kCacheEntries = 1024 * 8;
constexpr unsigned kZoneWordlines = 16;
constexpr unsigned kSettings = 3;
constexpr double kMeasureRetention[kSettings] = {1.0, 3.0, 5.0};

EnvOptions measureOptions(uint64_t seed) {
  EnvOptions o = baseOptions(seed);
  o.codeword_bits = kFullCodewordBits;
  o.req_gap = 0;
  o.config.erased_ones = kFullCodewordBits - 64;
  // A pass needs a syndrome weight under a third of the checks, which caps its corrected
  // bits far below the largest threshold, so every correct decode is trusted.
  o.config.trust = 4095;
  return o;
}

// The test seed varies addresses and timing, while the channel keeps seed 1.
void useMeasurementChannel(TopEnv& env) {
  QlcSettings settings = env.channel.settings();
  settings.seed = 1;
  env.channel = QlcChannel(settings);
}

unsigned bitCount(unsigned mask) {
  unsigned n = 0;
  for (; mask; mask &= mask - 1) ++n;
  return n;
}

double percentOf(unsigned part, unsigned whole) { return whole ? 100.0 * part / whole : 0.0; }

// Runs until every read sent has completed. With first_failing given, it notes for each
// tag the codewords that failed the job's first step.
bool settle(TopEnv& env, std::map<unsigned, unsigned>* first_failing) {
  const bool done = env.runUntil(
      [&] {
        if (first_failing) {
          for (const auto& entry : env.model.jobs()) {
            if (entry.second.ladders.empty() || first_failing->count(entry.first)) continue;
            const Ladder& ladder = entry.second.ladders.front();
            if (ladder.failed_once) (*first_failing)[entry.first] = ladder.failing;
          }
        }
        return env.pendingRequests() == 0 && env.liveJobs() == 0;
      },
      3000000, "every measured read completed");
  env.run(64);
  return done;
}

struct WarmZone {
  unsigned die = 0;
  unsigned block = 0;
  unsigned zone = 0;
  unsigned wordline = 0;
};

struct WarmTally {
  unsigned tried = 0;
  unsigned warmed = 0;
  unsigned passed_default = 0;  // warming reads that wrote nothing
  unsigned failed = 0;          // warming reads that did not complete OK
  unsigned single_reads = 0;
  unsigned single_first = 0;
  unsigned page_reads = 0;
  unsigned page_first = 0;
  unsigned misses = 0;
};

// Warms zones of fresh blocks aged to the setting until enough of them hold offsets for all
// four page types. A warming read that passes at the defaults writes nothing, so its zone
// is not counted as warmed.
std::vector<WarmZone> warmZones(TopEnv& env, double retention, unsigned first_block, unsigned wanted,
                                WarmTally& tally) {
  const unsigned zones_per_batch = 32;
  std::vector<WarmZone> warmed;
  while (warmed.size() < wanted && tally.tried < 4 * wanted && env.errors() == 0) {
    std::vector<WarmZone> batch;
    while (batch.size() < zones_per_batch && warmed.size() + batch.size() < wanted) {
      WarmZone z;
      z.die = unsigned(env.rng() % 128);
      z.block = first_block + tally.tried;
      z.zone = unsigned(env.rng() % 4);
      z.wordline = z.zone * kZoneWordlines + unsigned(env.rng() % kZoneWordlines);
      env.channel.setRetention(z.die, z.block, retention);
      const unsigned tag = unsigned(batch.size()) * kPageTypes;
      for (unsigned pt = 0; pt < kPageTypes; ++pt) env.send(readRequest(tag + pt, z.die, z.block, z.wordline, pt));
      batch.push_back(z);
      ++tally.tried;
    }
    const size_t seen = env.completions.size();
    settle(env, nullptr);

    std::vector<unsigned> written(batch.size(), 0);
    for (size_t n = seen; n < env.completions.size(); ++n) {
      const Completion& c = env.completions[n];
      const bool recovered = c.status == kOk && !c.untrusted && c.method != kMethodFirst;
      if (recovered && c.tag / kPageTypes < batch.size()) ++written[c.tag / kPageTypes];
      tally.passed_default += c.status == kOk && c.method == kMethodFirst ? 1 : 0;
      tally.failed += c.status != kOk ? 1 : 0;
    }
    for (size_t i = 0; i < batch.size(); ++i) {
      if (written[i] == kPageTypes) warmed.push_back(batch[i]);
    }
  }
  tally.warmed = unsigned(warmed.size());
  return warmed;
}

// Every read of a zone is sent in one burst, so each looks up the entry the warming left.
void measureWarmZones(TopEnv& env, const std::vector<WarmZone>& zones, unsigned single_per_zone,
                      unsigned page_per_zone, WarmTally& tally) {
  const unsigned zones_per_batch = 256 / (single_per_zone + page_per_zone);
  for (size_t first = 0; first < zones.size() && env.errors() == 0; first += zones_per_batch) {
    std::map<unsigned, bool> single_codeword;
    unsigned tag = 0;
    for (size_t k = first; k < std::min(zones.size(), first + zones_per_batch); ++k) {
      const WarmZone& z = zones[k];
      std::vector<unsigned> others;
      for (unsigned w = z.zone * kZoneWordlines; w < (z.zone + 1) * kZoneWordlines; ++w) {
        if (w != z.wordline) others.push_back(w);
      }
      std::shuffle(others.begin(), others.end(), env.rng);
      for (unsigned n = 0; n < single_per_zone; ++n) {
        const unsigned page_type = unsigned(env.rng() % kPageTypes);
        const unsigned codeword = unsigned(env.rng() % kCodewordsPerPage);
        env.send(readRequest(tag, z.die, z.block, others[n], page_type, 1u << codeword));
        single_codeword[tag++] = true;
      }
      std::shuffle(others.begin(), others.end(), env.rng);
      for (unsigned n = 0; n < page_per_zone; ++n) {
        const unsigned page_type = unsigned(env.rng() % kPageTypes);
        env.send(readRequest(tag, z.die, z.block, others[n], page_type));
        single_codeword[tag++] = false;
      }
    }
    const size_t seen = env.completions.size();
    settle(env, nullptr);

    for (size_t n = seen; n < env.completions.size(); ++n) {
      const Completion& c = env.completions[n];
      const bool first_read = c.hit && c.status == kOk && c.method == kMethodFirst && !c.untrusted;
      tally.misses += c.hit ? 0 : 1;
      if (single_codeword[c.tag]) {
        ++tally.single_reads;
        tally.single_first += first_read ? 1 : 0;
      } else {
        ++tally.page_reads;
        tally.page_first += first_read ? 1 : 0;
      }
    }
  }
}

TestResult testWarmCache(uint64_t seed) {
  TopEnv env(measureOptions(seed));
  useMeasurementChannel(env);
  if (!bringUp(env)) return finish(env, false, "bring-up");
  const unsigned zones_per_setting = 64;
  const unsigned single_per_zone = 10;
  const unsigned page_per_zone = 8;
  const unsigned reads_needed = 500;

  bool met = true;
  unsigned zones_total = 0;
  std::ostringstream rates;
  std::ostringstream reads;
  std::ostringstream zones;
  for (unsigned s = 0; s < kSettings; ++s) {
    const double retention = kMeasureRetention[s];
    WarmTally tally;
    const std::vector<WarmZone> warmed = warmZones(env, retention, 1000 * (s + 1), zones_per_setting, tally);
    measureWarmZones(env, warmed, single_per_zone, page_per_zone, tally);
    zones_total += tally.warmed;

    const double rate = percentOf(tally.single_first, tally.single_reads);
    met &= tally.single_reads >= reads_needed && tally.single_first * 10 >= tally.single_reads * 9;
    std::printf("  warm cache r = %.0f: %u of %u one-codeword reads decode on the first read (%.1f%%), "
                "%u reads missed the cache\n",
                retention, tally.single_first, tally.single_reads, rate, tally.misses);
    std::printf("  warm cache r = %.0f: %u zones warmed of %u tried, of %u warming reads %u passed at default "
                "offsets and wrote nothing, %u did not complete OK\n",
                retention, tally.warmed, tally.tried, tally.tried * kPageTypes, tally.passed_default, tally.failed);
    std::printf("  warm cache r = %.0f: %u of %u four-codeword reads decode on the first read (%.1f%%), "
                "not held to the target\n",
                retention, tally.page_first, tally.page_reads, percentOf(tally.page_first, tally.page_reads));
    std::fflush(stdout);
    char rate_text[16];
    std::snprintf(rate_text, sizeof rate_text, "%.1f%%", rate);
    const char* separator = s == 0 ? "" : ", ";
    rates << separator << rate_text;
    reads << separator << tally.single_reads;
    zones << separator << tally.warmed;
  }
  met &= zones_total < kCacheEntries;
  return finish(env, met,
                "first-read rate " + rates.str() + " at r = 1, 3, 5 over " + reads.str() + " reads in " +
                    zones.str() + " warmed zones, target 90%");
}

// Each zone is read once with all four codewords, so every first read uses the defaults.
TestResult testTableRecovery(uint64_t seed) {
  TopEnv env(measureOptions(seed));
  useMeasurementChannel(env);
  if (!bringUp(env)) return finish(env, false, "bring-up");
  const unsigned failing_needed = 700;
  const unsigned reads_per_batch = 128;
  const unsigned reads_limit = 2048;

  bool collected = true;
  std::ostringstream fractions;
  for (unsigned s = 0; s < kSettings; ++s) {
    const double retention = kMeasureRetention[s];
    unsigned block = 5000 + 1000 * s;
    unsigned reads = 0;
    unsigned failing = 0;
    unsigned recovered = 0;
    while (failing < failing_needed && reads < reads_limit && env.errors() == 0) {
      for (unsigned tag = 0; tag < reads_per_batch; ++tag) {
        const unsigned die = unsigned(env.rng() % 128);
        const unsigned wordline = unsigned(env.rng() % 64);
        env.channel.setRetention(die, block, retention);
        env.send(readRequest(tag, die, block, wordline, tag % kPageTypes));
        ++block;
      }
      reads += reads_per_batch;
      std::map<unsigned, unsigned> first_failing;
      const size_t seen = env.completions.size();
      settle(env, &first_failing);

      for (size_t n = seen; n < env.completions.size(); ++n) {
        const Completion& c = env.completions[n];
        const auto it = first_failing.find(c.tag);
        const unsigned failed = it == first_failing.end() ? 0 : it->second;
        failing += bitCount(failed);
        if (!c.untrusted) recovered += bitCount(failed & c.pass);
      }
    }
    collected &= failing >= failing_needed;
    const double fraction = percentOf(recovered, failing);
    std::printf("  table recovery r = %.0f: %u of %u codewords fail at default offsets, %u of them (%.2f%%) "
                "recovered within 8 table steps (information only, the valley search is not built, so this "
                "is not the requirement's figure)\n",
                retention, failing, reads * kCodewordsPerPage, recovered, fraction);
    std::fflush(stdout);
    char fraction_text[16];
    std::snprintf(fraction_text, sizeof fraction_text, "%.2f%%", fraction);
    fractions << (s == 0 ? "" : ", ") << fraction_text;
  }
  return finish(env, collected,
                "table recovery " + fractions.str() + " at r = 1, 3, 5, for information only");
}

TestResult testQuiet(uint64_t seed) {
  TopEnv env(baseOptions(seed));
  env.resetDut(8);
  env.run(5000);
  const bool quiet = env.ops.empty() && env.completions.empty();
  if (!quiet) env.error("ops or completions with no request");
  TestResult result;
  result.cycles = env.cycle();
  result.pass = env.errors() == 0;
  return result;
}

TestResult testRestoreActive(uint64_t seed) { return testRestore(seed, false); }

// The same test with both banks loaded, so that the result does not depend on the bank a RESTORE uses
TestResult testRestoreBothBanks(uint64_t seed) { return testRestore(seed, true); }

TestResult testLatencyShort(uint64_t seed) { return testLatency(seed, 150, 4608, true); }
TestResult testLatencyQuiet(uint64_t seed) { return testLatency(seed, 100, 4608, false); }
TestResult testLatencyFull(uint64_t seed) { return testLatency(seed, 1000, 36864, true); }

}  // namespace

const std::vector<TestEntry>& topTests() {
  static const std::vector<TestEntry> tests = {
      {"quiet", testQuiet},
      {"main_path", testMainPath},
      {"four_page_types", testFourPageTypes},
      {"back_to_back_hits", testBackToBackHits},
      {"hit_worse", testHitWorse},
      {"erase_race", testEraseRace},
      {"untrusted_clamp", testUntrustedClamp},
      {"random", testRandom},
      {"faults", testFaults},
      {"faults_plan", testFaultsPlan},
      {"late_decodes", testLateDecodes},
      {"stuck_channel", testStuckChannel},
      {"abort_deadline", testAbortDeadline},
      {"deadlines", testDeadlines},
      {"table_commit", testTableCommit},
      {"registers", testRegisters},
      {"reset_traffic", testResetTraffic},
      {"first_cycle", testFirstCycle},
      {"restore", testRestoreActive},
      {"restore_both_banks", testRestoreBothBanks},
      {"latency", testLatencyShort},
      {"latency_quiet", testLatencyQuiet},
      {"throughput", testThroughput},
      {"latency_full", testLatencyFull},
      {"warm_cache", testWarmCache},
      {"table_recovery", testTableRecovery},
  };
  return tests;
}

}  // namespace rrm_dv
