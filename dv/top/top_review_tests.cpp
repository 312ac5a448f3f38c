#include <algorithm>
#include <cstdio>
#include <string>

#include "../harness/soft_bench.h"
#include "top_tests.h"

namespace rrm_dv {

namespace {

// A WRONG-LENGTH PACKET OF A RELEASED SLOT
// The first job's last sense packet is held back until its slot has been released by the
// sense wait timeout and granted to a second job, and it then arrives with the wrong length
// and the first job's slot generation. The second job's last packet comes after it, so the
// slot is still collecting when the stale packet arrives. The stale packet counts only in
// STALE_SENSE: no BAD_SENSE, no sense error and no failed slot for the second job.
TestResult testStaleWrongLength(uint64_t seed) {
  EnvOptions o = softOptions(seed);
  o.llr_stall = 0;
  TopEnv env(o);
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  env.apbWrite(reg::kIrqEnable, (1u << kIrqSenseError) | (1u << kIrqEvent));
  env.apbDrain();

  const unsigned first_tag = 12, first_die = 33 + unsigned(seed % 8);
  const unsigned next_tag = 13, next_die = 50 + unsigned(seed % 8);
  const uint64_t usec = env.model.config.usec_div;

  // The sense wait, the drain and the step to XOR recovery take about 520 us after the last
  // DATA_OUT. The second job is sent so that its senses start shortly before the stale packet.
  const uint64_t hold = (env.model.config.dec_deadline * 2 + 300) * usec;
  const uint64_t lead = 150 * usec;
  uint64_t late_offer = 0;
  int first_slot = -1, first_gen = -1, next_slot = -1, next_gen = -1;
  uint64_t next_first_data_out = 0, next_last_offer = 0;
  env.sense_answer = [&](unsigned ctx, unsigned cw, unsigned sense, SenseAnswer& answer) {
    const unsigned last = env.soft_fw.senses() - 1;
    if (ctx == first_tag && sense == last) {
      late_offer = env.cycle() + hold;
      answer.offer_cycle = late_offer;
      env.inject_bad_length = 1;
      first_slot = env.soft[ctx].slot[cw];
      first_gen = env.soft[ctx].slot_gen[cw];
    }
    if (ctx == next_tag) {
      if (next_first_data_out == 0) {
        next_first_data_out = env.cycle();
        next_slot = env.soft[ctx].slot[cw];
        next_gen = env.soft[ctx].slot_gen[cw];
      }
      if (sense == last) {
        next_last_offer = std::max(env.cycle() + 1, late_offer + 200);
        answer.offer_cycle = next_last_offer;
      }
    }
  };

  env.hard_fail_die[first_die] = 0x1;
  env.send(readRequest(first_tag, first_die, 40, 9, unsigned(seed % 4), 0x1));
  bool reached = env.runUntil([&] { return late_offer != 0; }, 1000000, "last soft DATA_OUT of the first job");
  reached &= env.runUntil([&] { return lastCompletion(env, first_tag) != nullptr; }, 200000,
                          "completion of the first job");
  reached &= expectCompletion(env, first_tag, kUncorrectable, kAfterSoft);
  if (env.cycle() + lead > late_offer) {
    env.error("first job completed " + std::to_string(env.cycle()) + ", too close to the stale packet at " +
              std::to_string(late_offer));
    reached = false;
  }

  env.runUntil([&] { return env.cycle() + lead >= late_offer; }, late_offer, "send time of the second job");
  env.hard_fail_die[next_die] = 0x1;
  env.send(readRequest(next_tag, next_die, 41, 9, unsigned(seed / 4 % 4), 0x1));
  env.drain(3000000);
  env.runUntil([&] { return env.pendingSense() == 0; }, 100000, "sense packets sent");

  // the case: the second job holds the first job's slot under a new generation when the packet comes
  const bool same_slot = first_slot >= 0 && next_slot == first_slot && next_gen != first_gen;
  const bool granted_before = next_first_data_out != 0 && next_first_data_out < late_offer;
  const bool collecting = next_last_offer > late_offer;
  if (g_verbose) {
    std::printf("  second job's first DATA_OUT at %llu, stale packet offered at %llu, second job's last packet at %llu\n",
                static_cast<unsigned long long>(next_first_data_out), static_cast<unsigned long long>(late_offer),
                static_cast<unsigned long long>(next_last_offer));
  }
  if (!same_slot) {
    env.error("second job took slot " + std::to_string(next_slot) + " generation " + std::to_string(next_gen) +
              ", first job had slot " + std::to_string(first_slot) + " generation " + std::to_string(first_gen));
  }
  if (!granted_before || !collecting) {
    env.error("second job's first DATA_OUT at " + std::to_string(next_first_data_out) + " and last packet at " +
              std::to_string(next_last_offer) + ", stale packet at " + std::to_string(late_offer));
  }
  reached &= same_slot && granted_before && collecting;
  reached &= expectCompletion(env, next_tag, kOk, kMethodSoft);

  // dropped as stale, with no sense error
  const uint32_t bad = counter(env, kCntBadSense);
  const uint32_t stale = counter(env, kCntStaleSense);
  if (bad != 0) env.error("BAD_SENSE reads " + std::to_string(bad) + " after a stale packet of the wrong length");
  if (stale == 0) env.error("STALE_SENSE did not count the stale packet");
  const uint32_t irq = env.readRegister(reg::kIrqStatus);
  if ((irq >> kIrqSenseError) & 1) env.error("sense-error interrupt raised");
  for (const HealthEvent& e : popEvents(env)) {
    if (e.code == kEvSenseError) {
      env.error("sense-error event for context " + std::to_string(e.ctx) + " die " + std::to_string(e.die));
    }
  }
  env.checkSoftCounters();
  return softFinish(env, reached, "slot " + std::to_string(first_slot) + " generations " +
                                      std::to_string(first_gen) + " and " + std::to_string(next_gen) +
                                      ", STALE_SENSE " + std::to_string(stale));
}

TestRegistration r1("soft_stale_wrong_length", testStaleWrongLength);

}  // namespace

}  // namespace rrm_dv
