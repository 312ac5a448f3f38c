#include <algorithm>
#include <cstdio>

#include "../harness/soft_bench.h"
#include "top_tests.h"

namespace rrm_dv {

namespace {

// Stripes of the XOR tests: four groups of four dies, the last die of each holding parity
const std::vector<std::vector<unsigned>> kStripes = {
    {10, 26, 42, 58}, {11, 27, 43, 59}, {12, 28, 44, 60}, {13, 29, 45, 61}};

bool loadStripes(TopEnv& env) {
  return softCommit(env, [&env] {
    for (unsigned g = 0; g < kStripes.size(); ++g) env.writeStripe(g, kStripes[g]);
  });
}

// A job whose codewords fail both the hard and the soft decodes, so only XOR can rebuild them
void failEverywhere(TopEnv& env, unsigned die, unsigned mask) {
  env.hard_fail_die[die] = mask;
  env.soft_fail_die[die] = mask;
}

// GARBAGE IN THE BUFFER, READS REORDERED AHEAD OF WRITES
TestResult testXorRebuild(uint64_t seed) {
  TopEnv env(softOptions(seed));
  if (!softBringUp(env) || !loadStripes(env)) return softFinish(env, false, "bring-up");
  unsigned ok = 0;
  for (unsigned i = 0; i < 4; ++i) {
    const unsigned die = kStripes[i][i % 4];
    const unsigned mask = i == 0 ? 0xf : 1u << (env.rng() % 4);
    failEverywhere(env, die, mask);
    env.send(softRead(i, die, 700 + i, 30 + i, i % 4));
    env.drain(3000000);
    ok += expectCompletion(env, i, kOk, kMethodXor) ? 1 : 0;
    env.hard_fail_die.erase(die);
    env.soft_fail_die.erase(die);
  }
  env.checkSoftCounters();
  return softFinish(env, ok == 4 && env.xor_checked >= 7, std::to_string(env.xor_checked) + " codewords compared");
}

// AN ERROR RESPONSE IN MID-STRIPE, THEN AT ONCE ANOTHER STRIPE
TestResult xorBusError(uint64_t seed, bool write) {
  TopEnv env(softOptions(seed));
  if (!softBringUp(env) || !loadStripes(env)) return softFinish(env, false, "bring-up");
  env.apbWrite(reg::kIrqEnable, 1u << kIrqAxiError);
  env.apbDrain();
  // job 0 meets the error, jobs 1 and 2 queue behind it for the two engines
  for (unsigned i = 0; i < 3; ++i) failEverywhere(env, kStripes[i][0], 0x3);
  const Request first = softRead(0, kStripes[0][0], 800, 12, 1);
  AxiMemory::Injection inject;
  inject.write = write;
  inject.first = first.buffer + 4608;
  inject.last = first.buffer + 2 * 4608 - 1;
  inject.resp = write ? kRespSlvErr : kRespDecErr;
  inject.count = 1;
  env.axi.injections.push_back(inject);
  for (unsigned i = 0; i < 3; ++i) env.send(softRead(i, kStripes[i][0], 800 + i, 12, 1));
  env.drain(4000000);
  bool reached = expectCompletion(env, 0, kBusError, kAfterSoft);
  reached &= expectCompletion(env, 1, kOk, kMethodXor);
  reached &= expectCompletion(env, 2, kOk, kMethodXor);
  const uint32_t irq = env.readRegister(reg::kIrqStatus);
  if (!((irq >> kIrqAxiError) & 1) || !env.irq()) env.error("no AXI error interrupt");
  if (counter(env, kCntAxiError) == 0) env.error("AXI_ERROR counter did not count");
  bool event = false;
  for (const HealthEvent& e : popEvents(env)) event |= e.code == kEvBusError;
  if (!event) env.error("no bus-error event");
  return softFinish(env, reached && env.axi.errors_sent == 1, "");
}

TestResult testXorSlvErr(uint64_t seed) { return xorBusError(seed, true); }
TestResult testXorDecErr(uint64_t seed) { return xorBusError(seed, false); }

// MORE XOR JOBS THAN ENGINES WHILE M_CPL IS HELD
TestResult testXorEngines(uint64_t seed) {
  EnvOptions o = softOptions(seed);
  o.cpl_stall = 100;
  TopEnv env(o);
  if (!softBringUp(env) || !loadStripes(env)) return softFinish(env, false, "bring-up");
  const unsigned jobs = 6;
  for (unsigned i = 0; i < jobs; ++i) {
    const unsigned die = kStripes[i % 4][(i / 4) + 1];
    failEverywhere(env, die, 0x1u << ((i / 4 + i % 4) % 4));
    env.send(softRead(i, die, 900 + i, 40 + i, i % 4));
  }
  env.runUntil([&] { return env.extra_count[kCntXor] >= 3; }, 3000000, "three stripes started");
  env.run(30000);
  if (!env.completions.empty()) env.error("a completion passed m_cpl while it was held not ready");
  env.options.cpl_stall = 25;
  env.drain(4000000);
  unsigned ok = 0;
  for (unsigned i = 0; i < jobs; ++i) ok += expectCompletion(env, i, kOk, kMethodXor) ? 1 : 0;
  env.checkSoftCounters();
  return softFinish(env, ok == jobs, std::to_string(env.xor_checked) + " codewords compared");
}

// ABORT AND DEADLINE PASSED ON TO THE MEMBERS
// The members' statuses are held, so the job sits in XOR recovery when the abort or the
// deadline arrives. It may complete only after every member has ended.
TestResult xorStop(uint64_t seed, bool deadline) {
  // member ops do not time out while the test holds their statuses
  EnvOptions o = softOptions(seed);
  o.config.op_timeout = 3000;
  TopEnv env(o);
  if (!softBringUp(env) || !loadStripes(env)) return softFinish(env, false, "bring-up");
  const std::vector<unsigned>& stripe = kStripes[1];
  failEverywhere(env, stripe[2], 0x5);
  for (unsigned d : stripe) {
    if (d != stripe[2]) env.hold_die_status.insert(d);
  }
  env.send(softRead(4, stripe[2], 321, 17, 3, 0xf, true, deadline ? 500 : 0));
  const bool in_xor = env.runUntil([&] { return env.extra_count[kCntXor] >= 1; }, 2000000, "XOR started");
  env.run(2000);
  if (!deadline) env.send(softAbort(4));
  env.runUntil([&] { return deadline ? env.model.job(4) && env.usec() > env.model.job(4)->deadline_usec + 10 : true; },
               3000000, "deadline passed");
  env.run(4000);
  if (lastCompletion(env, 4)) env.error("job completed while its members still hold their dies");
  env.hold_die_status.clear();
  env.drain(3000000);
  const bool reached = in_xor && expectCompletion(env, 4, deadline ? kDeadline : kAborted, kAfterSoft);
  return softFinish(env, reached, "");
}

TestResult testXorAbort(uint64_t seed) { return xorStop(seed, false); }
TestResult testXorDeadline(uint64_t seed) { return xorStop(seed, true); }

// AN ERASE OF THE STRIPE'S BLOCK DURING RECOVERY
TestResult testXorErase(uint64_t seed) {
  TopEnv env(softOptions(seed));
  if (!softBringUp(env) || !loadStripes(env)) return softFinish(env, false, "bring-up");
  const std::vector<unsigned>& stripe = kStripes[2];
  failEverywhere(env, stripe[1], 0x2);
  env.send(softRead(9, stripe[1], 444, 21, 0));
  const bool in_xor = env.runUntil([&] { return env.extra_count[kCntXor] >= 1; }, 2000000, "XOR started");
  // the notify only: the harness keeps the data, so the rebuilt page is still checked
  env.sendErase(stripe[1], 444);
  env.sendErase(stripe[3], 444);
  env.drain(3000000);
  const bool reached = in_xor && expectCompletion(env, 9, kOk, kMethodXor);
  return softFinish(env, reached && env.xor_checked == 1, "");
}

// NO STRIPE, A STRIPE OF ONE, AND A MEMBER THAT FAILS
TestResult testXorNoStripe(uint64_t seed) {
  TopEnv env(softOptions(seed));
  if (!softBringUp(env) || !loadStripes(env)) return softFinish(env, false, "bring-up");
  const bool stripes = softCommit(env, [&env] {
    for (unsigned g = 0; g < kStripes.size(); ++g) env.writeStripe(g, kStripes[g]);
    env.writeStripe(5, {90});
  });
  if (!stripes) return softFinish(env, false, "commit");
  failEverywhere(env, 88, 0x1);
  failEverywhere(env, 90, 0x1);
  failEverywhere(env, kStripes[3][0], 0x8);
  env.hard_fail_die[kStripes[3][2]] = 0x8;  // a member fails its ladder
  env.send(softRead(1, 88, 10, 10, 0));
  env.send(softRead(2, 90, 10, 10, 1));
  env.send(softRead(3, kStripes[3][0], 10, 10, 2));
  env.drain(3000000);
  bool reached = expectCompletion(env, 1, kUncorrectable, kMethodXor);
  reached &= expectCompletion(env, 2, kUncorrectable, kMethodXor);
  reached &= expectCompletion(env, 3, kUncorrectable, kAfterSoft);
  if (env.extra_count[kCntXor] != 1) env.error("XOR started for a die without a stripe of two");
  env.checkSoftCounters();
  return softFinish(env, reached, "");
}

// RESET IN MID-STRIPE
TestResult testXorReset(uint64_t seed) {
  TopEnv env(softOptions(seed));
  if (!softBringUp(env) || !loadStripes(env)) return softFinish(env, false, "bring-up");
  for (unsigned i = 0; i < 2; ++i) {
    failEverywhere(env, kStripes[i][3], 0xf);
    env.send(softRead(i, kStripes[i][3], 55, 5, i));
  }
  const bool mid = env.runUntil([&] { return env.axi.write_beats > 50; }, 3000000, "XOR writes under way");
  env.resetDut(2 + unsigned(env.rng() % 10));
  uint32_t id = 0;
  env.apbRead(reg::kId, [&](uint32_t data, bool) { id = data; });
  env.first_cycle_probe = true;
  env.tick();
  env.tick();
  if (id != reg::kIdValue) env.error("ID read in the first cycle after reset gave " + std::to_string(id));
  if (!softFirmware(env) || !loadStripes(env)) return softFinish(env, false, "firmware after reset");
  env.hard_fail_die.clear();
  env.soft_fail_die.clear();
  failEverywhere(env, kStripes[0][1], 0x4);
  env.send(softRead(7, kStripes[0][1], 56, 6, 2));
  env.drain(3000000);
  const bool reached = mid && expectCompletion(env, 7, kOk, kMethodXor);
  env.checkSoftCounters();
  return softFinish(env, reached, "");
}

TestRegistration r1("xor_rebuild", testXorRebuild);
TestRegistration r2("xor_slverr", testXorSlvErr);
TestRegistration r3("xor_decerr", testXorDecErr);
TestRegistration r4("xor_engines", testXorEngines);
TestRegistration r5("xor_abort", testXorAbort);
TestRegistration r6("xor_deadline", testXorDeadline);
TestRegistration r7("xor_erase", testXorErase);
TestRegistration r8("xor_no_stripe", testXorNoStripe);
TestRegistration r9("xor_reset", testXorReset);

}  // namespace

}  // namespace rrm_dv
