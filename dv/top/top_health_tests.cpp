#include <algorithm>
#include <cstdio>

#include "../harness/soft_bench.h"
#include "svdpi.h"
#include "top_tests.h"

// Exported by the backdoor module bound into the RTL builds. The netlist build has no such
// module and may link no DPI support, so these symbols are weak and a test that needs them
// fails there.
extern "C" void rrm_top_flip_cache_tag(int set_index, int bit_index) __attribute__((weak));
extern "C" void rrm_top_flip_cache_update_tag(int set_index, int bit_index) __attribute__((weak));
#pragma weak svGetScopeFromName
#pragma weak svSetScope

namespace rrm_dv {

namespace {

bool setHealth(TopEnv& env, unsigned depth, unsigned confidence) {
  return softCommit(env, [&] { env.apbWrite(soft_reg::kHealth, (depth & 0xff) | ((confidence & 0xf) << 8)); });
}

// One host read that fails `failures` DATA_OUTs first, so that its read count is failures + 1
void retryRead(TopEnv& env, unsigned tag, unsigned die, unsigned block, unsigned wordline, unsigned failures,
               bool host = true) {
  if (failures) env.hard_fail_count[die] = failures;
  env.send(readRequest(tag, die, block, wordline, tag % 4, 0xf, host));
  env.drain(1000000);
}

std::string eventText(const HealthEvent& e) {
  char text[96];
  std::snprintf(text, sizeof text, "code %u die %u block %u ctx %u status %u reads %u", e.code, e.die, e.block, e.ctx,
                e.status, e.reads);
  return text;
}

// REFRESH BY READ COUNT, AND THE REPEAT FILTER
// With no table steps, a job whose first read is made to fail recovers in the soft read
// with a read count of 2, and a job that passes its first read has a read count of 1.
TestResult testHealthDepth(uint64_t seed) {
  TopEnv env(softOptions(seed, 0));
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  const bool firmware = softCommit(env, [&env] {
    env.apbWrite(soft_reg::kHealth, 2);
    env.apbWrite(soft_reg::kSoftCfg, 0x00320005);  // no refinement
  });
  if (!firmware) return softFinish(env, false, "firmware");
  struct Expect {
    unsigned tag, die, block;
  };
  std::vector<Expect> flagged;
  unsigned tag = 0;
  auto read = [&](unsigned die, unsigned block, bool fail, bool flag, bool host = true) {
    retryRead(env, tag, die, block, 3 + tag % 10, fail ? 1 : 0, host);
    if (flag) flagged.push_back({tag, die, block});
    ++tag;
  };
  read(5, 100, true, true);          // two reads, flagged
  read(7, 102, false, false);        // one read
  read(8, 103, true, false, false);  // background, never flagged
  read(5, 100, true, false);         // repeat, filtered
  for (unsigned b = 0; b < 7; ++b) read(20 + b, 200 + b, true, true);
  read(5, 100, true, false);         // still among the last 8 flagged
  read(30, 300, true, true);
  read(5, 100, true, true);          // pushed out of the filter by 8 newer flags
  std::vector<HealthEvent> events;
  for (const HealthEvent& e : popEvents(env)) {
    if (e.code == kEvRefresh) events.push_back(e);
  }
  bool match = events.size() == flagged.size();
  for (size_t i = 0; i < events.size() && i < flagged.size(); ++i) {
    const HealthEvent& e = events[i];
    const Expect& x = flagged[i];
    if (e.die != x.die || e.block != x.block || e.ctx != x.tag || e.status != kOk || e.reads != 2) {
      env.error("refresh event " + std::to_string(i) + ": " + eventText(e) + ", expected tag " + std::to_string(x.tag) +
                " die " + std::to_string(x.die) + " block " + std::to_string(x.block) + " reads 2");
      match = false;
    }
  }
  if (events.size() != flagged.size()) {
    env.error(std::to_string(events.size()) + " refresh events, expected " + std::to_string(flagged.size()));
  }
  if (counter(env, kCntRefresh) != flagged.size()) env.error("REFRESH counter differs from the flags expected");
  return softFinish(env, match, std::to_string(flagged.size()) + " flags");
}

// REFRESH BY LOOKUP CONFIDENCE
TestResult testHealthConfidence(uint64_t seed) {
  TopEnv env(softOptions(seed, 2));
  if (!softBringUp(env) || !setHealth(env, 0, 1)) return softFinish(env, false, "bring-up");
  // A misses and recovers at table step 1, so its entry starts at confidence 1
  retryRead(env, 0, 40, 50, 2, 1);
  // B hits at confidence 1, fails its cached offsets and passes at the defaults: flagged
  env.send(readRequest(1, 40, 50, 5, 0));
  env.hard_fail_count[40] = 1;
  env.drain(1000000);
  // C hits and passes its first read: not flagged
  env.send(readRequest(2, 40, 50, 6, 0));
  env.drain(1000000);
  const Completion* b = lastCompletion(env, 1);
  const Completion* c = lastCompletion(env, 2);
  const bool reached = b && b->hit && b->reads == 2 && c && c->hit && c->reads == 1;
  const std::vector<HealthEvent> events = popEvents(env);
  unsigned refresh = 0;
  for (const HealthEvent& e : events) {
    if (e.code != kEvRefresh) continue;
    ++refresh;
    if (e.ctx != 1 || e.die != 40 || e.block != 50) env.error("refresh event " + eventText(e) + ", expected tag 1");
  }
  if (reached && refresh != 1) env.error(std::to_string(refresh) + " refresh events, expected 1");
  return softFinish(env, reached, "");
}

// EVENT QUEUE OVERFLOW
// With a read-count threshold of 1 every host completion flags its block, and each read
// goes to a block of its own, so every completion pushes one refresh event.
TestResult testHealthOverflow(uint64_t seed) {
  TopEnv env(softOptions(seed, 2));
  if (!softBringUp(env) || !setHealth(env, 1, 0)) return softFinish(env, false, "bring-up");
  env.apbWrite(reg::kIrqEnable, 1u << kIrqEventOverflow);
  env.apbDrain();
  const unsigned pushes = 70;
  for (unsigned i = 0; i < pushes; ++i) env.send(readRequest(i, i, 1000 + i, 1, i % 4));
  env.drain(2000000);
  env.run(200);
  const uint32_t status = env.readRegister(soft_reg::kEventStatus);
  if ((status & 0x7f) != 64 || !((status >> 16) & 1)) {
    env.error("EVENT_STATUS reads " + std::to_string(status) + " after " + std::to_string(pushes) + " pushes");
  }
  if (!env.irq() || !((env.readRegister(reg::kIrqStatus) >> kIrqEventOverflow) & 1)) env.error("no overflow interrupt");
  if (counter(env, kCntEventOverflow) != pushes - 64) env.error("EVENT_OVERFLOW counter differs");
  if (counter(env, kCntRefresh) != pushes) env.error("REFRESH counter differs");
  const std::vector<HealthEvent> events = popEvents(env);
  bool order = events.size() == 64 && env.completions.size() == pushes;
  for (size_t i = 0; order && i < events.size(); ++i) {
    const Completion& c = env.completions[i];
    if (events[i].code != kEvRefresh || events[i].ctx != c.tag || events[i].die != c.tag ||
        events[i].block != 1000 + c.tag || events[i].reads != c.reads) {
      env.error("event " + std::to_string(i) + ": " + eventText(events[i]) + ", completion " + std::to_string(i) +
                " was tag " + std::to_string(c.tag));
      order = false;
    }
  }
  if (env.readRegister(soft_reg::kEventLo) != 0 || env.readRegister(soft_reg::kEventHi) != 0) {
    env.error("empty event queue reads non-zero");
  }
  if (!((env.readRegister(soft_reg::kEventStatus) >> 16) & 1)) env.error("overflow did not stay set");
  env.apbWrite(soft_reg::kEventStatus, 1u << 16);
  env.apbDrain();
  if (env.readRegister(soft_reg::kEventStatus) != 0) env.error("overflow not cleared by writing one");
  return softFinish(env, order, "");
}

// EVERY INTERRUPT SOURCE SET, MASKED AND CLEARED
TestResult testHealthIrq(uint64_t seed) {
  TopEnv env(softOptions(seed, 2));
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  const uint32_t stripes_ok = softCommit(env, [&env] {
    env.writeStripe(1, {60, 76, 92});
    env.apbWrite(soft_reg::kSoftCfg, 0x00010105u);  // refinement timeout of 1 us
  });
  if (!stripes_ok) return softFinish(env, false, "firmware");
  // duplicate tag and bad request
  env.hold_die_status.insert(1);
  env.send(readRequest(1, 1, 1, 1, 0));
  env.send(readRequest(1, 2, 1, 1, 0));
  env.send(softAbort(77));
  env.run(3000);
  env.hold_die_status.clear();
  env.drain(1000000);
  // corrupt status
  OpStatus s;
  s.die = 4;
  s.type = kOpRead;
  env.injectStatus(s, true);
  // op timeout and op error
  env.forced_faults.push_back({10, kOpRead, 2, 1});
  env.forced_faults.push_back({11, kOpRead, 5, 1});
  env.send(readRequest(2, 10, 1, 1, 0));
  env.send(readRequest(3, 11, 1, 1, 0));
  // untrusted pass: every corrected bit is above the trust threshold, and the full retry
  // table reaches offsets where the aged page decodes with a few errors
  env.apbWrite(reg::kTrust, 0);
  env.apbWrite(reg::kStepBudget, 8);
  env.channel.setRetention(12, 1, 3.0);
  env.send(readRequest(4, 12, 1, 1, 2));
  env.drain(3000000);
  env.apbWrite(reg::kTrust, 400);
  env.apbWrite(reg::kStepBudget, 2);
  // event queue overflow: every corrupt status pushes an event
  for (unsigned i = 0; i < 70; ++i) {
    OpStatus corrupt;
    corrupt.die = 100;
    corrupt.type = kOpRead;
    env.injectStatus(corrupt, true);
  }
  env.runUntil([&] { return env.opstAccepted(); }, 100000, "statuses taken");
  // sense error
  env.inject_bad_length = 1;
  env.hard_fail_die[13] = 0x1;
  env.send(readRequest(5, 13, 1, 1, 0, 0x1));
  env.drain(1000000);
  // AXI error on an XOR stripe, and a refinement that times out against a stalled memory
  env.hard_fail_die[60] = 0x1;
  env.soft_fail_die[60] = 0x1;
  AxiMemory::Injection inject;
  inject.write = false;
  inject.first = 0;
  inject.last = ~0ULL;
  inject.resp = kRespSlvErr;
  env.axi.injections.push_back(inject);
  env.send(readRequest(6, 60, 1, 1, 0, 0x1));
  env.drain(2000000);
  env.hard_fail_die[14] = 0x1;
  env.axi.options.stall = 100;
  env.send(readRequest(7, 14, 1, 1, 0, 0x1));
  env.drain(2000000);
  env.axi.options.stall = 30;
  env.run(5000);

  const uint32_t expected = 0xff7;  // every source but the cache parity error
  const uint32_t status = env.readRegister(reg::kIrqStatus);
  if ((status & expected) != expected) {
    env.error("IRQ_STATUS reads " + std::to_string(status) + ", sources missing " + std::to_string(expected & ~status));
  }
  if (env.irq()) env.error("irq high with IRQ_ENABLE clear");
  for (unsigned bit = 0; bit < kIrqSources; ++bit) {
    if (!((expected >> bit) & 1)) continue;
    env.apbWrite(reg::kIrqEnable, 1u << bit);
    env.apbDrain();
    env.run(2);
    if (!env.irq() && ((status >> bit) & 1)) env.error("irq low with source " + std::to_string(bit) + " enabled");
    env.apbWrite(reg::kIrqStatus, 1u << bit);
    env.apbDrain();
    env.run(2);
    if (env.irq()) env.error("irq high after source " + std::to_string(bit) + " was cleared");
    if ((env.readRegister(reg::kIrqStatus) >> bit) & 1) env.error("source " + std::to_string(bit) + " did not clear");
  }
  env.apbWrite(reg::kIrqEnable, 0);
  return softFinish(env, (status & expected) == expected, "cache parity error has no port to raise it");
}

// A TABLE RELOAD AND A RESET WHILE RETRIES RUN
TestResult testHealthReload(uint64_t seed) {
  TopEnv env(softOptions(seed, 2));
  if (!softBringUp(env) || !setHealth(env, 0, 0)) return softFinish(env, false, "bring-up");
  // jobs bound to the bank with refresh off, still retrying when the new bank is committed
  for (unsigned i = 0; i < 4; ++i) {
    env.hard_fail_count[20 + i] = 2;
    env.hold_die_status.insert(20 + i);
    env.send(readRequest(i, 20 + i, 30 + i, 3, i));
  }
  env.run(3000);
  const bool running = env.liveJobs() == 4;
  env.loadTables(env.defaultTables());
  env.loadSoftFirmware();
  env.apbWrite(soft_reg::kValleyCfg, 0x023);
  env.apbWrite(soft_reg::kHealth, 1);
  env.apbDrain();
  if (!env.commitBank()) env.error("commit refused");
  env.hold_die_status.clear();
  env.drain(1000000);
  retryRead(env, 10, 40, 41, 3, 1);  // bound to the new bank: flagged
  std::vector<HealthEvent> events;
  for (const HealthEvent& e : popEvents(env)) {
    if (e.code == kEvRefresh) events.push_back(e);
  }
  if (events.size() != 1 || events[0].ctx != 10) {
    env.error(std::to_string(events.size()) + " refresh events after the reload, expected one for tag 10");
  }

  // reset while retries run
  for (unsigned i = 0; i < 4; ++i) {
    env.hard_fail_count[50 + i] = 2;
    env.send(readRequest(20 + i, 50 + i, 60 + i, 3, i));
  }
  env.run(1500);
  const bool retrying = env.liveJobs() > 0;
  env.resetDut(5);
  if (env.readRegister(soft_reg::kEventStatus) != 0 || env.readRegister(soft_reg::kEventLo) != 0 ||
      env.readRegister(reg::kIrqStatus) != 0) {
    env.error("event queue or interrupt status not clear after reset");
  }
  for (unsigned n = 0; n < kAllCounters; ++n) {
    if (counter(env, n) != 0) env.error("counter " + std::to_string(n) + " not zero after reset");
  }
  if (!softFirmware(env) || !setHealth(env, 1, 0)) return softFinish(env, false, "firmware after reset");
  retryRead(env, 30, 70, 71, 4, 0);
  events.clear();
  for (const HealthEvent& e : popEvents(env)) {
    if (e.code == kEvRefresh) events.push_back(e);
  }
  const Completion* last = lastCompletion(env, 30);
  if (events.size() != 1 || events[0].ctx != 30 || !last || events[0].reads != last->reads) {
    env.error(std::to_string(events.size()) + " events after reset, expected one refresh of tag 30");
  }
  return softFinish(env, running && retrying, "");
}

// REGISTERS OF THE NEW UNITS: RESET VALUES AND READ-BACK OF EVERY FIELD
TestResult testRegistersSoft(uint64_t seed) {
  TopEnv env(softOptions(seed, 2));
  env.resetDut(8);
  struct Reset {
    uint16_t address;
    uint32_t value;
    const char* name;
  };
  const Reset resets[] = {
      {reg::kId, reg::kIdValue, "ID"},        {reg::kCtrl, 0, "CTRL"},
      {reg::kBank, 0, "BANK"},                {reg::kStepBudget, 8, "STEP_BUDGET"},
      {reg::kTimeBudget, 10000, "TIME_BUDGET"}, {reg::kOpTimeout, 200, "OP_TIMEOUT"},
      {reg::kDecDeadline, 100, "DEC_DEADLINE"}, {reg::kTrust, 400, "TRUST"},
      {reg::kErasedOnes, 36800, "ERASED_ONES"}, {reg::kPiOnes, 64, "PI_ONES"},
      {reg::kSched, 0x1008, "SCHED"},         {reg::kZone0, 192, "ZONE0"},
      {reg::kZone1, 384, "ZONE1"},            {reg::kZone2, 576, "ZONE2"},
      {reg::kUsecDiv, 320, "USEC_DIV"},       {reg::kIrqStatus, 0, "IRQ_STATUS"},
      {reg::kIrqEnable, 0, "IRQ_ENABLE"},     {reg::kStatus, 0, "STATUS"},
      {soft_reg::kSoftCfg, soft_reg::kSoftCfgReset, "SOFT_CFG"},
      {soft_reg::kValleyCfg, soft_reg::kValleyCfgReset, "VALLEY_CFG"},
      {soft_reg::kScratchLo, 0, "XOR_SCRATCH_LO"}, {soft_reg::kScratchHi, 0, "XOR_SCRATCH_HI"},
      {soft_reg::kEventStatus, 0, "EVENT_STATUS"}, {soft_reg::kEventLo, 0, "EVENT_LO"},
      {soft_reg::kEventHi, 0, "EVENT_HI"},    {reg::kTempCfg, reg::kTempCfgReset, "TEMP_CFG"},
  };
  for (const Reset& r : resets) {
    bool slverr = false;
    const uint32_t value = env.readRegister(r.address, &slverr);
    if (value != r.value || slverr) {
      env.error(std::string(r.name) + " reads " + std::to_string(value) + " after reset, expected " +
                std::to_string(r.value) + (slverr ? " (PSLVERR)" : ""));
    }
  }
  // every die at 25 degrees, the reset value of T_ref
  const uint32_t die_temp_reset = uint32_t(reg::kDieTempReset) * 0x01010101u;
  for (unsigned w = 0; w < reg::kDieTempWords; ++w) {
    bool slverr = false;
    const uint32_t value = env.readRegister(uint16_t(reg::kDieTemp + 4 * w), &slverr);
    if (value != die_temp_reset || slverr) {
      env.error("DIE_TEMP word " + std::to_string(w) + " reads " + std::to_string(value) + " after reset" +
                (slverr ? " (PSLVERR)" : ""));
    }
  }
  const uint32_t build = env.readRegister(reg::kBuild);
  if (build != (128u | (g_lean_build ? 0 : 3u << 24))) env.error("BUILD reads " + std::to_string(build));
  // COUNTER 0 to 26, the last the prediction clamps at 0x0E8
  for (unsigned n = 0; n < kAllCounters; ++n) {
    bool slverr = false;
    if (env.readRegister(uint16_t(reg::kCounterBase + 4 * n), &slverr) != 0 || slverr) {
      env.error("counter " + std::to_string(n) + " not zero after reset");
    }
  }

  // read-write fields with two patterns each
  struct Field {
    uint16_t address;
    uint32_t mask;
    const char* name;
  };
  const Field fields[] = {{reg::kCtrl, 0x1, "CTRL"},
                          {reg::kStepBudget, 0x3f, "STEP_BUDGET"},
                          {reg::kTimeBudget, 0xffff, "TIME_BUDGET"},
                          {reg::kOpTimeout, 0xffff, "OP_TIMEOUT"},
                          {reg::kDecDeadline, 0xffff, "DEC_DEADLINE"},
                          {reg::kTrust, 0xfff, "TRUST"},
                          {reg::kErasedOnes, 0xffff, "ERASED_ONES"},
                          {reg::kPiOnes, 0xffff, "PI_ONES"},
                          {reg::kSched, 0xffff, "SCHED"},
                          {reg::kZone0, 0x3ff, "ZONE0"},
                          {reg::kZone1, 0x3ff, "ZONE1"},
                          {reg::kZone2, 0x3ff, "ZONE2"},
                          {reg::kIrqEnable, 0xfff, "IRQ_ENABLE"},
                          {soft_reg::kScratchLo, 0xffffffe0u, "XOR_SCRATCH_LO"},
                          {soft_reg::kScratchHi, 0xffff, "XOR_SCRATCH_HI"},
                          {reg::kTempCfg, reg::kTempCfgFields, "TEMP_CFG"}};
  for (const Field& f : fields) {
    for (uint32_t pattern : {0xa5a5a5a5u, 0x5a5a5a5au}) {
      env.apbWrite(f.address, pattern);
      env.apbDrain();
      const uint32_t value = env.readRegister(f.address);
      if (value != (pattern & f.mask)) {
        env.error(std::string(f.name) + " reads " + std::to_string(value) + " after writing " + std::to_string(pattern));
      }
    }
  }
  // DIE_TEMP: every byte of every word, both patterns, then back to the reset value
  for (unsigned w = 0; w < reg::kDieTempWords; ++w) {
    const uint16_t address = uint16_t(reg::kDieTemp + 4 * w);
    for (uint32_t pattern : {0xa5a5a5a5u ^ (0x01020304u * w), 0x5a5a5a5au ^ (0x04030201u * w)}) {
      env.apbWrite(address, pattern);
      env.apbDrain();
      const uint32_t value = env.readRegister(address);
      if (value != pattern) {
        env.error("DIE_TEMP word " + std::to_string(w) + " reads " + std::to_string(value) + " after writing " +
                  std::to_string(pattern));
      }
    }
    env.apbWrite(address, die_temp_reset);
  }
  env.apbWrite(reg::kTempCfg, reg::kTempCfgReset);
  env.apbDrain();
  for (unsigned w = 0; w < reg::kDieTempWords; ++w) {
    if (env.readRegister(uint16_t(reg::kDieTemp + 4 * w)) != die_temp_reset) {
      env.error("DIE_TEMP word " + std::to_string(w) + " does not read its reset value once written back");
    }
  }
  // fields whose legal range is narrower than the field: in-range values read back
  struct Value {
    uint16_t address;
    uint32_t written;
    const char* name;
  };
  const Value values[] = {{soft_reg::kSoftCfg, 0xbeef0103u, "SOFT_CFG"}, {soft_reg::kSoftCfg, 0x00070005u, "SOFT_CFG"},
                          {soft_reg::kValleyCfg, 0x1a4, "VALLEY_CFG"},   {soft_reg::kValleyCfg, 0x053, "VALLEY_CFG"}};
  for (const Value& v : values) {
    env.apbWrite(v.address, v.written);
    env.apbDrain();
    const uint32_t value = env.readRegister(v.address);
    if (value != v.written) {
      env.error(std::string(v.name) + " reads " + std::to_string(value) + " after writing " + std::to_string(v.written));
    }
  }

  // read-only registers refuse writes, tables read as zero
  for (uint16_t address : {soft_reg::kEventLo, soft_reg::kEventHi, reg::kStatus}) {
    bool slverr = false;
    env.apbWrite(address, 1, [&](bool e) { slverr = e; });
    env.apbDrain();
    if (!slverr) env.error("write to read-only offset " + std::to_string(address) + " got no PSLVERR");
  }
  for (uint16_t address : {soft_reg::kLlr, soft_reg::kSenseDelta, soft_reg::kDieGroup, soft_reg::kGroupMember,
                           soft_reg::kHealth}) {
    bool slverr = false;
    if (env.readRegister(address, &slverr) != 0 || slverr) {
      env.error("table offset " + std::to_string(address) + " does not read 0 without error");
    }
  }
  bool slverr = false;
  env.apbWrite(soft_reg::kEventStatus, 1u << 16, [&](bool e) { slverr = e; });
  env.apbDrain();
  if (slverr) env.error("EVENT_STATUS write of the overflow bit refused");

  // COUNTER 26 counts a miss whose first read, at the term of zero, is clamped to a legal range
  // of 5 to 20, and a write clears it
  env.waitReady();
  env.writeScalars(env.options.config);
  const bool narrowed = softCommit(env, [&env] {
    for (unsigned l = 0; l < kQlcLevels; ++l) {
      const LevelMapEntry e = env.defaultTables().level_map[l];
      env.apbWrite(uint16_t(reg::kLevelMap + 4 * l), (e.page_type & 3) | (uint32_t(e.polarity) << 2) | (5u << 8) |
                                                         (20u << 16) | ((uint32_t(e.weight) & 0x7f) << 24));
    }
  });
  if (!narrowed) return softFinish(env, false, "level map");
  env.send(readRequest(2, 6, 8, 10, 0, 0x1));
  env.drain(1000000);
  const uint32_t clamps = counter(env, kCntPredClamp);
  if (clamps == 0 || clamps != env.model.prediction_clamps) {
    env.error("COUNTER 26 reads " + std::to_string(clamps) + " after a clamped first read, model " +
              std::to_string(env.model.prediction_clamps));
  }
  env.apbWrite(uint16_t(reg::kCounterBase + 4 * kCntPredClamp), 0x5a5a5a5au);
  env.apbDrain();
  if (counter(env, kCntPredClamp) != 0) env.error("COUNTER 26 not cleared by a write");
  env.model.prediction_clamps = 0;
  env.model.prediction_clamps_open = 0;

  // counters of the new units clear on write
  if (g_lean_build) return softFinish(env, clamps != 0, "");
  if (!softFirmware(env)) return softFinish(env, false, "firmware");
  env.inject_stale_sense = 0;
  env.hard_fail_die[3] = 0x1;
  env.send(readRequest(1, 3, 4, 5, 0, 0x1));
  env.drain(1000000);
  if (counter(env, kCntSoft) != 1) env.error("SOFT counter reads " + std::to_string(counter(env, kCntSoft)));
  env.apbWrite(uint16_t(reg::kCounterBase + 4 * kCntSoft), 0);
  env.apbDrain();
  if (counter(env, kCntSoft) != 0) env.error("SOFT counter not cleared by a write");
  return softFinish(env, true, "");
}

// LEAN BUILD: NO SOFT READ, NO XOR, THE LADDER ENDS AFTER THE VALLEY SEARCH
TestResult testLeanLadder(uint64_t seed) {
  TopEnv env(softOptions(seed, 2));
  env.resetDut(8);
  if (!env.waitReady() || !env.loadFirmware()) return softFinish(env, false, "bring-up");
  for (unsigned i = 0; i < 3; ++i) {
    env.hard_fail_die[5 + 20 * i] = 0x1u << i;
    env.send(readRequest(i, 5 + 20 * i, 9, 9, i));
  }
  env.drain(2000000);
  unsigned ok = 0;
  for (unsigned i = 0; i < 3; ++i) ok += expectCompletion(env, i, kUncorrectable, kMethodValley) ? 1 : 0;
  const uint32_t build = env.readRegister(reg::kBuild);
  if ((build >> 24) & 3) env.error("BUILD shows the soft path or XOR in the lean build");
  return softFinish(env, g_lean_build && ok == 3, g_lean_build ? "" : "needs --lean");
}

// EVENTS THAT NAME NO DIE
// A corrupt status names no die it can trust, so its event sets the die-unknown bit with
// die 0, block 0 and context 511. An op error on die 0 raises an event that names die 0
// with the bit clear, which firmware must be able to tell apart. A cache parity error has
// no port that can raise it, so its event is left to the cache and health unit tests.
TestResult testHealthDieUnknown(uint64_t seed) {
  TopEnv env(softOptions(seed, 2));
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  env.apbWrite(reg::kIrqEnable, 1u << kIrqCorruptStatus);
  env.apbDrain();
  env.forced_faults.push_back({0, kOpRead, 5, 1});
  const unsigned block = 1 + unsigned(env.rng() % 16000);
  env.send(readRequest(3, 0, block, 2, 1));
  env.drain(1000000);
  bool reached = expectCompletion(env, 3, kOpError);
  OpStatus corrupt;
  corrupt.ctx = 5;
  corrupt.die = 9 + unsigned(seed % 100);
  corrupt.type = kOpRead;
  env.injectStatus(corrupt, true);
  env.runUntil([&] { return env.opstAccepted(); }, 100000, "corrupt status taken");
  env.run(200);
  if (!env.irq()) env.error("no corrupt-status interrupt");

  unsigned corrupt_events = 0, error_events = 0;
  for (const HealthEvent& e : popEvents(env)) {
    if (e.code == kEvCorruptStatus) {
      ++corrupt_events;
      if (!e.die_unknown || e.die != 0 || e.block != 0 || e.ctx != 511 || e.status != 0 || e.reads != 0 || e.zone ||
          e.spare) {
        env.error("corrupt-status event: " + eventText(e) + " die unknown " + std::to_string(e.die_unknown) +
                  " zone " + std::to_string(e.zone) + ", expected die unknown with die 0, block 0, context 511");
      }
    } else if (e.code == kEvOpError) {
      ++error_events;
      const Completion* c = lastCompletion(env, 3);
      if (e.die_unknown || e.die != 0 || e.block != block || e.ctx != 3 || e.status != kOpError ||
          (c && e.reads != c->reads) || e.zone || e.spare) {
        env.error("op-error event: " + eventText(e) + " die unknown " + std::to_string(e.die_unknown) +
                  ", expected die 0 named, block " + std::to_string(block) + ", context 3");
      }
    } else {
      env.error("unexpected event " + eventText(e));
    }
  }
  if (corrupt_events != 1 || error_events != 1) {
    env.error(std::to_string(corrupt_events) + " corrupt-status and " + std::to_string(error_events) +
              " op-error events, expected one of each");
    reached = false;
  }
  return softFinish(env, reached, "cache parity error has no port to raise it");
}

// CACHE PARITY ERROR FROM A FLIPPED TAG BIT
// Eight keys fill one set, one bit of one way's field in the lookup tag copy is inverted
// between clock edges, and a read of that key, which hit just before, must miss with one
// parity event carrying its key and context. Once the failed way is cleared it misses
// quietly, and the next new key of the set takes that way rather than the oldest one.
// A flip in the update copy is then found by the next update of the set.
constexpr unsigned kTagWayBits = 23 + 2;  // key, valid and parity of one way

bool flipCacheTag(TopEnv& env, bool update_copy, unsigned set_index, unsigned bit_index) {
  const svScope scope =
      svGetScopeFromName && svSetScope ? svGetScopeFromName("TOP.rrm_top.u_rrm_top_backdoor") : nullptr;
  if (!scope || !rrm_top_flip_cache_tag || !rrm_top_flip_cache_update_tag) {
    env.error("this build has no cache backdoor");
    return false;
  }
  svSetScope(scope);
  (update_copy ? rrm_top_flip_cache_update_tag : rrm_top_flip_cache_tag)(int(set_index), int(bit_index));
  return true;
}

unsigned zoneWordline(unsigned zone) { return zone * 16 + 5; }  // zone boundaries 16, 32 and 48

TestResult testHealthCacheParity(uint64_t seed) {
  TopEnv env(softOptions(seed, 2));
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  const unsigned page_type = unsigned(seed % 2);
  const unsigned target = unsigned(env.rng() % (1u << kCacheSetBits));
  struct Key {
    unsigned die, block, zone;
  };
  std::vector<Key> keys;
  for (unsigned i = 0; i < 10; ++i) {
    const unsigned die = (unsigned(seed) * 7 + i * 13) % 128;
    const unsigned zone = unsigned(env.rng() % 4);
    const unsigned start = unsigned(env.rng() % 16384);
    for (unsigned n = 0; n < 16384; ++n) {
      const unsigned block = (start + n) % 16384;
      if (cacheSet(cacheKey(die, block, zone)) == target) {
        keys.push_back({die, block, zone});
        break;
      }
    }
  }
  if (keys.size() != 10) return softFinish(env, false, "no keys for the set");

  // fill the set: each job misses, fails its first read and passes at table step 1
  unsigned tag = 0;
  auto read = [&](const Key& k, bool fail) {
    if (fail) env.hard_fail_count[k.die] = 1;
    env.send(readRequest(tag, k.die, k.block, zoneWordline(k.zone), page_type));
    env.drain(1000000);
    return tag++;
  };
  // A fill whose page does not recover by the table steps sends no update, so it is read again
  auto fill = [&](const Key& k) {
    for (unsigned attempt = 0; attempt < 4; ++attempt) {
      const Completion* c = lastCompletion(env, read(k, true));
      if (c && c->status == kOk && c->method == kMethodTable) break;
    }
  };
  for (unsigned i = 0; i < 8; ++i) fill(keys[i]);
  env.run(200);

  // flip one bit of a way that is not the oldest
  const unsigned failed = 1 + unsigned(env.rng() % 7);
  const Key& k = keys[failed];
  const unsigned key = cacheKey(k.die, k.block, k.zone);
  const unsigned before_tag = read(k, false);
  env.run(200);
  const Completion* before = lastCompletion(env, before_tag);
  if (!before || !before->hit) env.error("the key missed before its bit was flipped");
  const int way = env.model.cache.failWay(key, env.cycle());
  if (way < 0) return softFinish(env, false, "model does not place the key in one way");
  const unsigned bit = unsigned(way) * kTagWayBits + unsigned(env.rng() % kTagWayBits);
  popEvents(env);
  env.apbWrite(reg::kIrqStatus, 0xfff);
  env.apbWrite(reg::kIrqEnable, 1u << kIrqParity);
  env.apbDrain();
  const uint32_t misses_before = counter(env, kCntMiss);
  const uint32_t hits_before = counter(env, kCntHit);
  if (env.irq()) env.error("irq high before the parity error");
  if (!flipCacheTag(env, false, target, bit)) return softFinish(env, false, "backdoor");

  // the lookup that finds it
  const unsigned lookup_tag = read(k, false);
  env.run(200);
  const Completion* c = lastCompletion(env, lookup_tag);
  if (!c || c->hit) env.error("lookup of the failed way did not complete as a miss");
  if (counter(env, kCntMiss) != misses_before + 1 || counter(env, kCntHit) != hits_before) {
    env.error("HIT and MISS counters did not count one miss for the failed lookup");
  }
  if (!env.irq()) env.error("irq low after the parity error with its enable set");
  const uint32_t status = env.readRegister(reg::kIrqStatus);
  if (!((status >> kIrqParity) & 1)) env.error("IRQ_STATUS reads " + std::to_string(status) + " without the parity bit");
  unsigned lookup_events = 0, cleanup_events = 0, other_events = 0;
  for (const HealthEvent& e : popEvents(env)) {
    if (e.code != kEvParity) continue;
    const bool named = e.die == k.die && e.block == k.block && e.zone == k.zone && !e.die_unknown &&
                       e.status == 0 && e.reads == 0 && e.spare == 0;
    if (named && e.ctx == lookup_tag) {
      ++lookup_events;
    } else if (named && e.ctx == 511) {
      ++cleanup_events;  // the clean-up of the failed way may find it too
    } else {
      ++other_events;
      env.error("parity event " + eventText(e) + " zone " + std::to_string(e.zone) + ", expected die " +
                std::to_string(k.die) + " block " + std::to_string(k.block) + " zone " + std::to_string(k.zone) +
                " context " + std::to_string(lookup_tag) + " or 511");
    }
  }
  if (lookup_events != 1 || cleanup_events > 1) {
    env.error(std::to_string(lookup_events) + " parity events of the lookup and " + std::to_string(cleanup_events) +
              " of the clean-up, expected one and at most one");
  }
  const uint32_t parity_count = counter(env, kCntParity);
  if (parity_count != lookup_events + cleanup_events + other_events) {
    env.error("PARITY counter reads " + std::to_string(parity_count) + " for " +
              std::to_string(lookup_events + cleanup_events + other_events) + " events");
  }
  env.apbWrite(reg::kIrqStatus, 1u << kIrqParity);
  env.apbDrain();
  env.run(2);
  if (env.irq()) env.error("irq high after the parity bit was cleared");

  // the cleared way misses without an event, and a new key takes it instead of the oldest
  const unsigned again_tag = read(k, false);
  fill(keys[8]);
  const unsigned oldest_tag = read(keys[0], false);
  const unsigned newest_tag = read(keys[8], false);
  env.run(200);
  const Completion* again = lastCompletion(env, again_tag);
  const Completion* oldest = lastCompletion(env, oldest_tag);
  const Completion* newest = lastCompletion(env, newest_tag);
  if (!again || again->hit) env.error("the cleared way hit");
  if (!oldest || !oldest->hit) env.error("the oldest way was evicted instead of the failed one");
  if (!newest || !newest->hit) env.error("the new key of the set missed");
  for (const HealthEvent& e : popEvents(env)) {
    if (e.code == kEvParity) env.error("parity event after the clean-up: " + eventText(e));
  }
  if (counter(env, kCntParity) != parity_count) env.error("PARITY counter moved after the clean-up");

  // A bit of another way flipped in the update copy, which lookups do not read. The next
  // update of the set finds it, raises the event with its own key and context 511, and
  // takes that way. The model clears the way at once, so no lookup of its key comes between.
  unsigned other = failed;
  while (other == failed) other = 1 + unsigned(env.rng() % 7);
  const Key& g = keys[other];
  const int update_way = env.model.cache.failWay(cacheKey(g.die, g.block, g.zone), env.cycle());
  if (update_way < 0) return softFinish(env, false, "model does not place the second key in one way");
  const unsigned update_bit = unsigned(update_way) * kTagWayBits + unsigned(env.rng() % kTagWayBits);
  if (!flipCacheTag(env, true, target, update_bit)) return softFinish(env, false, "backdoor");
  fill(keys[9]);
  env.run(200);
  unsigned update_events = 0;
  for (const HealthEvent& e : popEvents(env)) {
    if (e.code != kEvParity) continue;
    const Key& n = keys[9];
    if (e.die == n.die && e.block == n.block && e.zone == n.zone && e.ctx == 511 && !e.die_unknown &&
        e.status == 0 && e.reads == 0 && e.spare == 0) {
      ++update_events;
    } else {
      env.error("parity event " + eventText(e) + " zone " + std::to_string(e.zone) + ", expected die " +
                std::to_string(n.die) + " block " + std::to_string(n.block) + " zone " + std::to_string(n.zone) +
                " context 511");
    }
  }
  if (update_events != 1) env.error(std::to_string(update_events) + " parity events of the update, expected one");
  if (counter(env, kCntParity) != parity_count + update_events) env.error("PARITY counter differs after the update");
  if (!((env.readRegister(reg::kIrqStatus) >> kIrqParity) & 1)) env.error("no parity interrupt after the update");
  for (const Key& each : keys) read(each, false);  // the model judges every hit bit
  env.run(200);
  const Completion* lost = lastCompletion(env, tag - 10 + other);
  if (!lost || lost->hit) env.error("the way failed in the update copy still hit");
  char note[128];
  std::snprintf(note, sizeof note, "set %u ways %d and %d, bits %u and %u, %u clean-up events", target, way,
                update_way, bit, update_bit, cleanup_events);
  return softFinish(env, lookup_events == 1 && update_events == 1, note);
}

TestRegistration r1("health_depth", testHealthDepth);
TestRegistration r2("health_confidence", testHealthConfidence);
TestRegistration r3("health_overflow", testHealthOverflow);
TestRegistration r4("health_irq", testHealthIrq);
TestRegistration r5("health_reload", testHealthReload);
TestRegistration r6("registers_soft", testRegistersSoft);
TestRegistration r7("lean_ladder", testLeanLadder);
TestRegistration r8("health_die_unknown", testHealthDieUnknown);
TestRegistration r9("health_parity", testHealthCacheParity);

}  // namespace

}  // namespace rrm_dv
