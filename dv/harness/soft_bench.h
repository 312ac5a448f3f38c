#pragma once

#include <cstdint>
#include <functional>
#include <sstream>
#include <string>
#include <vector>

#include "../top/top_tests.h"
#include "directed_bench.h"
#include "top_env.h"

namespace rrm_dv {

extern bool g_lean_build;

// Common set-up of the soft, XOR and health tests. Time runs at 32 cycles per microsecond.
// With no table steps a failing job reads at the default offsets, where the firmware's LLR
// table was computed.
inline EnvOptions softOptions(uint64_t seed, unsigned step_budget = 0) {
  EnvOptions o = baseOptions(seed);
  // LLR readout of four codewords under m_llr backpressure takes about 100 us at this clock
  o.config.op_timeout = 400;
  o.config.dec_deadline = 250;
  o.config.time_budget = 1500;
  o.config.step_budget = step_budget;
  return o;
}

// Reset, firmware, and the valley stage switched off so that a failing job goes from its
// table steps straight to the soft read.
inline bool softFirmware(TopEnv& env, bool valley = false) {
  env.strict_soft_tables = true;
  if (!env.waitReady()) return false;
  env.writeScalars(env.options.config);
  env.loadTables(env.defaultTables());
  env.loadSoftFirmware();
  env.apbWrite(soft_reg::kValleyCfg, valley ? soft_reg::kValleyCfgReset : 0x023);
  if (!env.apbDrain(200000)) return false;
  if (!env.commitBank()) {
    env.error("bank commit refused");
    return false;
  }
  return true;
}

// Loads the whole firmware into the shadow bank, then `extra`, and commits
inline bool softCommit(TopEnv& env, const std::function<void()>& extra, bool valley = false) {
  env.loadTables(env.defaultTables());
  env.loadSoftFirmware();
  env.apbWrite(soft_reg::kValleyCfg, valley ? soft_reg::kValleyCfgReset : 0x023);
  if (extra) extra();
  if (!env.apbDrain(200000)) return false;
  if (!env.commitBank()) {
    env.error("bank commit refused");
    return false;
  }
  return true;
}

inline bool softBringUp(TopEnv& env, bool valley = false) {
  env.resetDut(8);
  return softFirmware(env, valley);
}

inline Request softAbort(unsigned tag) {
  Request r;
  r.tag = tag;
  r.kind = kKindAbort;
  return r;
}

inline const Completion* lastCompletion(const TopEnv& env, unsigned tag) {
  for (auto it = env.completions.rbegin(); it != env.completions.rend(); ++it) {
    if (it->tag == tag) return &*it;
  }
  return nullptr;
}

inline uint64_t completionCycle(const TopEnv& env, unsigned tag) {
  for (size_t i = env.completions.size(); i-- > 0;) {
    if (env.completions[i].tag == tag) return env.completion_cycles[i];
  }
  return 0;
}

// Checks one completion's status and method (any method when negative, 4 or 5 when
// kAfterSoft), and reports what was seen otherwise
constexpr int kAfterSoft = -2;

inline bool expectCompletion(TopEnv& env, unsigned tag, unsigned status, int method = -1) {
  const Completion* c = lastCompletion(env, tag);
  if (!c) {
    env.error("tag " + std::to_string(tag) + " never completed");
    return false;
  }
  const bool method_ok = method == kAfterSoft ? (c->method == kMethodSoft || c->method == kMethodXor)
                                             : (method < 0 || c->method == unsigned(method));
  if (c->status != status || !method_ok) {
    env.error("tag " + std::to_string(tag) + " completed " + statusName(c->status) + " method " +
              std::to_string(c->method) + ", expected " + statusName(status) +
              (method >= 0 ? " method " + std::to_string(method) : std::string()));
    return false;
  }
  return true;
}

inline uint32_t counter(TopEnv& env, unsigned n) { return env.readRegister(uint16_t(reg::kCounterBase + 4 * n)); }

inline std::vector<HealthEvent> popEvents(TopEnv& env, unsigned limit = 80) {
  std::vector<HealthEvent> events;
  for (unsigned i = 0; i < limit; ++i) {
    const uint32_t status = env.readRegister(soft_reg::kEventStatus);
    if ((status & 0x7f) == 0) break;
    const uint32_t low = env.readRegister(soft_reg::kEventLo);
    const uint32_t high = env.readRegister(soft_reg::kEventHi);
    events.push_back(HealthEvent::decode(low, high));
  }
  return events;
}

inline TestResult softFinish(TopEnv& env, bool scenario, const std::string& note, uint64_t drain_cycles = 2000000) {
  env.drain(drain_cycles);
  env.checkCounters();
  TestResult result;
  result.cycles = env.cycle();
  result.pass = env.errors() == 0 && scenario;
  std::ostringstream text;
  text << env.completions.size() << " completions";
  if (!note.empty()) text << ", " << note;
  const RefModel::MemberTally& m = env.model.member_tally;
  if (m.members) {
    text << ", member reads checked for " << m.modelled << " of " << m.members << " members: " << m.first_reads
         << " first reads (" << m.hits << " hits, " << m.compensated << " with a term, " << m.clamped << " clamped), "
         << m.later_reads << " later";
  }
  if (!scenario) text << ", scenario not reached";
  if (env.errors()) text << ", " << env.errors() << " errors";
  result.note = text.str();
  return result;
}

inline unsigned maskCount(unsigned mask) {
  unsigned n = 0;
  for (; mask; mask &= mask - 1) ++n;
  return n;
}

}  // namespace rrm_dv
