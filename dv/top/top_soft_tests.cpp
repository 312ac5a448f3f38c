#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <map>

#include "../harness/soft_bench.h"
#include "top_tests.h"

namespace rrm_dv {

namespace {

// RECOVERY BY SOFT READ
// Every hard decode of the chosen codewords fails, so the job reaches the soft read with
// exactly those codewords and must recover them there.
TestResult softRecovery(uint64_t seed, unsigned failing_count) {
  TopEnv env(softOptions(seed));
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  unsigned jobs_ok = 0;
  for (unsigned round = 0; round < 3; ++round) {
    const unsigned die = 8 + round * 17;
    unsigned mask = 0;
    while (maskCount(mask) < failing_count) mask |= 1u << (env.rng() % 4);
    env.hard_fail_die[die] = mask;
    const unsigned tag = 10 + round;
    env.send(readRequest(tag, die, 100 + round, 5 + round, unsigned(env.rng() % 4)));
    env.drain(400000);
    jobs_ok += expectCompletion(env, tag, kOk, kMethodSoft) ? 1 : 0;
    // refinement reads every decoded codeword back
    const Request r = readRequest(tag, die, 0, 0, 0);
    for (unsigned cw = 0; cw < 4; ++cw) {
      if (!((mask >> cw) & 1)) continue;
      const uint64_t first = r.buffer + uint64_t(cw) * (env.options.dut_codeword_bits / 8);
      if (!env.axi.touched(0, first, first + 31, 0)) {
        env.error("codeword " + std::to_string(cw) + " of tag " + std::to_string(tag) + " was not read back for refinement");
      }
    }
  }
  env.checkSoftCounters();
  return softFinish(env, jobs_ok == 3,
                    std::to_string(env.soft_decodes) + " soft decodes, " + std::to_string(env.refinements) + " refinements");
}

TestResult testSoftOne(uint64_t seed) { return softRecovery(seed, 1); }
TestResult testSoftTwo(uint64_t seed) { return softRecovery(seed, 2); }
TestResult testSoftFour(uint64_t seed) { return softRecovery(seed, 4); }

// MORE SOFT JOBS THAN SLOTS, COMPLETIONS HELD
TestResult testSoftSlots(uint64_t seed) {
  EnvOptions o = softOptions(seed);
  o.cpl_stall = 100;
  TopEnv env(o);
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  const unsigned jobs = 10;
  unsigned demand = 0;
  for (unsigned i = 0; i < jobs; ++i) {
    const unsigned die = 3 + 7 * i;
    const unsigned mask = 1u + unsigned(env.rng() % 15);
    demand += maskCount(mask);
    env.hard_fail_die[die] = 0xf;
    env.send(readRequest(i, die, 40 + i, 3, unsigned(env.rng() % 4), mask));
  }
  // completions stay held until the soft path has had to queue jobs for slots
  env.runUntil([&] { return env.soft_decodes >= 8; }, 1500000, "eight soft decodes with m_cpl held");
  env.run(20000);
  if (!env.completions.empty()) env.error("a completion passed m_cpl while it was held not ready");
  env.options.cpl_stall = 20;
  env.drain(2000000);
  unsigned ok = 0;
  for (unsigned i = 0; i < jobs; ++i) ok += expectCompletion(env, i, kOk, kMethodSoft) ? 1 : 0;
  if (env.slots_in_use_max > kSoftSlots) env.error("more than 8 slots held");
  env.checkSoftCounters();
  return softFinish(env, ok == jobs && demand > kSoftSlots && env.slots_in_use_max == kSoftSlots,
                    std::to_string(demand) + " slots asked, at most " + std::to_string(env.slots_in_use_max) + " held");
}

// AN OP TIMEOUT IN THE MIDDLE OF A SOFT READ
TestResult testSoftOpTimeout(uint64_t seed) {
  TopEnv env(softOptions(seed));
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  const unsigned die = 21;
  env.hard_fail_die[die] = 0x6;
  ForcedFault f;
  f.die = die;
  f.type = kOpSense;
  f.fault = 2;
  f.count = 1;
  if (seed & 1) f.type = kOpDataOut;
  env.forced_faults.push_back(f);
  env.send(readRequest(5, die, 77, 9, 1));
  env.drain(3000000);
  bool reached = expectCompletion(env, 5, kOpTimeout);
  // the slots came free: the next soft job on another die recovers
  env.hard_fail_die[40] = 0xf;
  env.send(readRequest(6, 40, 78, 9, 2));
  env.drain(1000000);
  reached &= expectCompletion(env, 6, kOk, kMethodSoft);
  return softFinish(env, reached, "");
}

// STALE AND WRONG-LENGTH SENSE PACKETS
TestResult testSoftBadPackets(uint64_t seed) {
  TopEnv env(softOptions(seed));
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  env.apbWrite(reg::kIrqEnable, (1u << kIrqSenseError) | (1u << kIrqEvent));
  env.apbDrain();
  const unsigned die = 30;
  env.hard_fail_die[die] = 0x3;
  env.inject_stale_sense = 2;
  env.inject_bad_length = 1;
  env.send(readRequest(1, die, 12, 7, 3));
  env.drain(1000000);
  // one codeword's slot failed and the die has no stripe, so the job ends uncorrectable
  // after an XOR engine has taken it and found no stripe (method 5)
  bool reached = expectCompletion(env, 1, kUncorrectable, kMethodXor);
  const uint32_t irq = env.readRegister(reg::kIrqStatus);
  if (!((irq >> kIrqSenseError) & 1) || !env.irq()) env.error("no sense-error interrupt");
  bool sense_event = false;
  for (const HealthEvent& e : popEvents(env)) sense_event |= e.code == kEvSenseError && e.die == die;
  if (!sense_event) env.error("no sense-error event for die " + std::to_string(die));
  env.apbWrite(reg::kIrqStatus, 0xfff);
  env.apbDrain();
  env.run(2);
  if (env.irq()) env.error("irq still high after IRQ_STATUS was cleared");

  // a stale packet alone does nothing to a running job
  env.inject_stale_sense = 1;
  env.hard_fail_die[31] = 0x1;
  env.send(readRequest(2, 31, 13, 7, 0));
  env.drain(1000000);
  reached &= expectCompletion(env, 2, kOk, kMethodSoft);
  env.checkSoftCounters();
  return softFinish(env, reached, "");
}

// A SOFT DECODE AT AND PAST ITS DEADLINE
// In time: the decoder reports in the last microsecond before its deadline and the job
// completes by soft read. Too late: the decoder never reports or writes, and the job must
// not complete or start XOR on the buffer before the deadline plus 2 us. XOR then rebuilds
// the codeword over garbage and the buffer is compared with the written data.
TestResult testSoftLateDecode(uint64_t seed, bool missed) {
  TopEnv env(softOptions(seed));
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  const std::vector<unsigned> stripe = {50, 66, 82, 98};
  if (!softCommit(env, [&] { env.writeStripe(2, stripe); })) return softFinish(env, false, "stripe commit");
  env.hard_fail_die[50] = 0x4;
  if (missed) {
    env.drop_soft = 1;
  } else {
    env.slow_soft = 1;
  }
  const Request r = readRequest(3, 50, 200, 20, 2);
  env.send(r);
  env.drain(3000000);
  bool reached = expectCompletion(env, 3, kOk, missed ? kMethodXor : kMethodSoft);
  const uint64_t guard = env.late_soft_deadline + 2;
  const uint64_t done = completionCycle(env, 3);
  const uint64_t guard_cycle = env.cycle() - (env.usec() - guard) * env.model.config.usec_div;
  if (env.late_soft_tag != 3 || env.late_soft_deadline == 0) {
    reached = false;
  } else if (done < guard_cycle && missed) {
    env.error("job completed before its soft decode deadline plus 2 us");
  }
  if (missed) {
    const uint64_t first = r.buffer + 2 * (env.options.dut_codeword_bits / 8);
    const uint64_t last = first + env.options.dut_codeword_bits / 8 - 1;
    for (const AxiMemory::Burst& b : env.axi.history) {
      if (((b.id >> 3) & 1) && b.cycle < guard_cycle && b.address <= last && first <= b.address + 32 * b.beats - 1) {
        env.error("XOR touched the buffer before the soft decode deadline plus 2 us");
        break;
      }
    }
    if (env.xor_checked == 0) env.error("no rebuilt codeword was compared");
  }
  return softFinish(env, reached, std::to_string(env.xor_checked) + " codewords compared");
}

TestResult testSoftLateInTime(uint64_t seed) { return testSoftLateDecode(seed, false); }
TestResult testSoftMissedDeadline(uint64_t seed) { return testSoftLateDecode(seed, true); }

// ABORT AND DEADLINE IN EVERY PHASE OF THE SOFT READ
enum SoftPhase { kPhaseWait, kPhaseSense, kPhaseReadout, kPhaseRefine };

TestResult softStop(uint64_t seed, SoftPhase phase, bool deadline) {
  // Decode and op timers far beyond the job's budget, so the job stays in its phase.
  // The slot holders' readout is held on m_llr, which keeps their slots without an op timeout.
  EnvOptions o = softOptions(seed);
  o.config.op_timeout = 1000;
  o.config.dec_deadline = 900;
  TopEnv env(o);
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  // a refinement that never times out, so the job stays in that phase
  env.apbWrite(soft_reg::kSoftCfg, 0xffff0105u);
  env.apbDrain();
  if (phase == kPhaseWait) {
    // two jobs of four failing codewords hold every slot
    for (unsigned i = 0; i < 2; ++i) {
      env.hard_fail_die[60 + i] = 0xf;
      env.send(readRequest(20 + i, 60 + i, 5, 5, i));
    }
    env.options.llr_stall = 100;
    env.runUntil([&] { return env.slotsInUse() == kSoftSlots; }, 1000000, "slots taken");
  } else if (phase == kPhaseSense) {
    env.hold_sense = true;
  } else if (phase == kPhaseReadout) {
    env.options.llr_stall = 100;
  } else {
    env.axi.options.stall = 100;
  }
  const unsigned die = 70;
  const unsigned tag = 30;
  env.hard_fail_die[die] = 0x3;
  env.send(readRequest(tag, die, 9, 9, 0, 0xf, true, deadline ? 400 : 0));
  auto in_phase = [&]() -> bool {
    const JobModel* j = env.model.job(tag);
    auto it = env.soft.find(tag);
    const bool tail = it != env.soft.end() && j && it->second.generation == j->generation;
    switch (phase) {
      case kPhaseWait:
        return j && !j->ladders.empty() && j->ladders.front().terminal && !tail;
      case kPhaseSense:
        return tail && it->second.senses >= 1;
      case kPhaseReadout:
        return tail && it->second.packets[0] == env.soft_fw.senses() && it->second.packets[1] == env.soft_fw.senses();
      case kPhaseRefine:
        return tail && it->second.refine_open;
    }
    return false;
  };
  bool reached_phase = env.runUntil(in_phase, 2000000, "phase reached");
  if (phase == kPhaseWait && reached_phase) {
    // past the step end as the block sees it, so the job has asked for slots and counts in SOFT
    env.run(2 * env.model.config.usec_div + 272 + 200);
    reached_phase = in_phase();
  }
  if (reached_phase && lastCompletion(env, tag)) env.error("job completed before the phase");
  if (!deadline) env.send(softAbort(tag));
  env.runUntil([&] { return lastCompletion(env, tag) != nullptr; }, 2000000, "completion");
  bool reached = reached_phase && expectCompletion(env, tag, deadline ? kDeadline : kAborted);
  env.hold_sense = false;
  env.options.llr_stall = 25;
  env.axi.options.stall = 30;
  env.drain(3000000);
  // packets held back while the job was stopped go out now, after its completion
  env.runUntil([&] { return env.pendingSense() == 0; }, 100000, "held sense packets sent");
  env.run(64);
  env.checkSoftCounters();
  return softFinish(env, reached, "STALE_SENSE " + std::to_string(counter(env, kCntStaleSense)));
}

TestResult testSoftAbortWait(uint64_t seed) { return softStop(seed, kPhaseWait, false); }
TestResult testSoftAbortSense(uint64_t seed) { return softStop(seed, kPhaseSense, false); }
TestResult testSoftAbortReadout(uint64_t seed) { return softStop(seed, kPhaseReadout, false); }
TestResult testSoftAbortRefine(uint64_t seed) { return softStop(seed, kPhaseRefine, false); }
TestResult testSoftDeadlineWait(uint64_t seed) { return softStop(seed, kPhaseWait, true); }
TestResult testSoftDeadlineSense(uint64_t seed) { return softStop(seed, kPhaseSense, true); }
TestResult testSoftDeadlineReadout(uint64_t seed) { return softStop(seed, kPhaseReadout, true); }
TestResult testSoftDeadlineRefine(uint64_t seed) { return softStop(seed, kPhaseRefine, true); }

// BACKPRESSURE ON S_SENSE AND M_LLR
TestResult testSoftBackpressure(uint64_t seed) {
  // readout at 30% of the port rate needs about 60 us per codeword at this clock
  EnvOptions o = softOptions(seed);
  o.config.time_budget = 12000;
  o.config.op_timeout = 3000;
  o.config.dec_deadline = 2000;
  o.sense_gap = 60;
  o.llr_stall = 70;
  o.sdec_gap = 50;
  TopEnv env(o);
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  const unsigned jobs = 10;
  for (unsigned i = 0; i < jobs; ++i) {
    const unsigned die = 100 + i;
    env.hard_fail_die[die] = 1u + unsigned(env.rng() % 15);
    env.send(readRequest(40 + i, die, 3 + i, 2 * i, i % 4));
  }
  env.drain(4000000);
  unsigned ok = 0;
  for (unsigned i = 0; i < jobs; ++i) ok += expectCompletion(env, 40 + i, kOk, kMethodSoft) ? 1 : 0;
  env.checkSoftCounters();
  return softFinish(env, ok == jobs, std::to_string(env.sense_beats) + " sense beats, " +
                                         std::to_string(env.llr_beats) + " LLR beats");
}

// RESET IN MID-SOFT TRAFFIC
TestResult testSoftReset(uint64_t seed) {
  TopEnv env(softOptions(seed));
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  for (unsigned i = 0; i < 6; ++i) {
    env.hard_fail_die[i * 9 + 2] = 0xf;
    env.send(readRequest(i, i * 9 + 2, 7, 7, i % 4));
  }
  env.runUntil([&] { return env.llr_beats > 100; }, 2000000, "LLR readout under way");
  const bool mid = env.llr_beats > 100 && env.liveJobs() > 0;
  env.resetDut(3 + unsigned(env.rng() % 8));

  // first cycle after reset: an APB read, a soft result and a sense packet for a free slot
  uint32_t id = 0;
  env.apbRead(reg::kId, [&](uint32_t data, bool) { id = data; });
  DecodeReport report;
  report.ctx = 6;
  report.ones = 2000;
  env.injectSoftReport(report);
  env.injectSensePacket(3, 5, 1, 0);
  env.first_cycle_probe = true;
  env.tick();
  env.tick();
  if (id != reg::kIdValue) env.error("ID read in the first cycle after reset gave " + std::to_string(id));
  env.run(400);
  const uint32_t stale_decode = counter(env, kCntStaleDecode);
  if (stale_decode != 1) env.error("STALE_DECODE reads " + std::to_string(stale_decode) + " after a soft result of no job");
  if (!softFirmware(env)) return softFinish(env, false, "firmware after reset");
  env.hard_fail_die[90] = 0x5;
  env.send(readRequest(12, 90, 8, 8, 1));
  env.drain(1000000);
  bool reached = mid && expectCompletion(env, 12, kOk, kMethodSoft);
  env.checkSoftCounters();
  return softFinish(env, reached, "");
}

// INGRESS RATE WITH EIGHT SOFT JOBS IN FLIGHT
TestResult softIngress(uint64_t seed, unsigned jobs) {
  EnvOptions o = softOptions(seed);
  // a target measurement, so the block's own microsecond
  o.config.usec_div = 320;
  o.sense_gap = 0;
  o.llr_stall = 0;
  o.sdec_gap = 0;
  o.cpl_stall = 0;
  o.op_stall = 0;
  o.decode_min = 8;
  o.decode_max = 24;
  TopEnv env(o);
  env.axi.options.always_ready = true;
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  // the rate of the sense port alone, without refinement reads
  env.apbWrite(soft_reg::kSoftCfg, 0x00320005);
  env.apbDrain();
  unsigned sent = 0;
  unsigned next_tag = 0;
  std::vector<bool> busy(128, false);
  auto offer = [&] {
    while (sent < jobs && env.liveJobs() + env.pendingRequests() < 10) {
      unsigned die = 0;
      for (unsigned d = 0; d < 128; ++d) {
        const unsigned c = (sent * 13 + d) % 128;
        if (env.dieIdle(c) && !env.tagQueued(next_tag)) {
          die = c;
          break;
        }
      }
      env.hard_fail_die[die] = 0x1;
      env.send(readRequest(next_tag, die, 300 + sent, sent % 64, sent % 4, 0x1));
      next_tag = (next_tag + 1) % 200;
      ++sent;
    }
  };
  const bool done = env.runUntil(
      [&] {
        offer();
        return sent == jobs && env.liveJobs() == 0 && env.pendingRequests() == 0;
      },
      uint64_t(jobs) * 20000, "soft jobs completed");
  uint64_t beats = env.full_window_beats;
  uint64_t cycles = env.full_window_cycles;
  if (env.window_first != 0) {
    beats += env.window_beats;
    cycles += env.window_last - env.window_first + 1;
  }
  const double rate = cycles ? double(beats) / double(cycles) : 0.0;
  char text[160];
  std::snprintf(text, sizeof text, "ingress %.4f over %llu beats with all 8 slots held, %u jobs", rate,
                static_cast<unsigned long long>(beats), jobs);
  if (rate < 0.95) env.error(std::string("soft ingress below 95%: ") + text);
  return softFinish(env, done && beats >= 144 * 8, text);
}

TestResult testSoftIngressShort(uint64_t seed) { return softIngress(seed, 40); }
TestResult testSoftIngressFull(uint64_t seed) { return softIngress(seed, 400); }

// LLR TABLES AGAINST THE EXACT GAUSSIAN LLRS
// Firmware loads a table computed at a reference address. Every LLR of the first soft read
// must equal its entry (the harness checks every cell), and after a trusted soft pass the
// refined table, seen through the LLRs of a second soft read of the same page type, must
// stay within the bound of the test plan.
TestResult testLlrBound(uint64_t seed) {
  TopEnv env(softOptions(seed, 2));
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  const unsigned pt = unsigned(seed % 4);
  QlcAddress reference;
  reference.die = 44;
  reference.block = 500;
  reference.wordline = 10;
  reference.page_type = pt;
  env.channel.setRetention(44, 500, 1.0);
  env.channel.setRetention(45, 500, 1.0);
  // the job's last hard step is table step 2 (t = -14), so firmware computes at that step
  const LevelOffsets offsets = retryStep(1);
  const std::vector<double> exact = env.channel.exactBinLlr(reference, offsets, senseDeltas(5));
  const std::array<int, kLlrBins> table = llrTable(env.channel, reference, offsets, 5);
  for (unsigned b = 0; b < exact.size(); ++b) {
    const double clipped = std::max(-7.0, std::min(7.0, exact[b] / kLlrStep));
    if (std::fabs(table[b] - clipped) > 0.5 + 1e-9) {
      env.error("firmware LLR of bin " + std::to_string(b) + " is " + std::to_string(table[b]) + ", exact " +
                std::to_string(exact[b]));
    }
  }
  if (!softCommit(env, [&] { env.writeLlrTable(pt, table); })) return softFinish(env, false, "commit");

  env.hard_fail_die[44] = 0xf;
  env.send(readRequest(1, 44, 500, 10, pt));
  env.drain(1000000);
  bool reached = expectCompletion(env, 1, kOk, kMethodSoft) && env.refinements == 1;
  const auto before_low = env.soft_fw.llr_low[env.model.active_bank][pt];
  const auto before_high = env.soft_fw.llr_high[env.model.active_bank][pt];
  env.hard_fail_die[45] = 0xf;
  env.send(readRequest(2, 45, 500, 11, pt));
  env.drain(1000000);
  reached &= expectCompletion(env, 2, kOk, kMethodSoft);
  std::string moved;
  const auto& after = env.soft_fw.llr_low[env.model.active_bank][pt];
  for (unsigned b = 0; b < kLlrBins; ++b) {
    if (before_low[b] != before_high[b]) moved += " bin " + std::to_string(b) + " now " + std::to_string(after[b]);
  }
  return softFinish(env, reached, moved.empty() ? "no bin open to refinement" : "refined:" + moved);
}

// SENSE PACKETS THAT NEVER ARRIVE
// The channel answers every SENSE and soft DATA_OUT of two jobs with an OK status but sends
// no packet. Once the die step has ended, the decode timer must end the soft step within
// DEC_DEADLINE plus 2 us: the job without a stripe completes UNCORRECTABLE, the job on a
// stripe goes on to XOR recovery, and their slots serve a later job.
TestResult testSoftLostSenses(uint64_t seed) {
  TopEnv env(softOptions(seed));
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  const std::vector<unsigned> stripe = {52, 68, 84, 100};
  if (!softCommit(env, [&] { env.writeStripe(3, stripe); })) return softFinish(env, false, "stripe commit");
  const unsigned alone_tag = 4, alone_die = 37;
  const unsigned stripe_tag = 9, stripe_die = 52;
  for (unsigned tag : {alone_tag, stripe_tag}) {
    const unsigned die = tag == alone_tag ? alone_die : stripe_die;
    env.hard_fail_die[die] = 0xf;
    env.lose_sense_tags.insert(tag);
    env.send(readRequest(tag, die, 120, 6, unsigned(env.rng() % 4)));
  }
  const bool held = env.runUntil([&] { return env.slotsInUse() == kSoftSlots; }, 1000000, "every slot held");

  // a later job of four codewords needs the slots of one of them
  const unsigned later_tag = 14;
  env.hard_fail_die[45] = 0xf;
  env.send(readRequest(later_tag, 45, 121, 7, unsigned(env.rng() % 4)));
  env.drain(3000000);

  bool reached = held && env.lost_sense_packets >= 8;
  reached &= expectCompletion(env, alone_tag, kUncorrectable, kAfterSoft);
  reached &= expectCompletion(env, stripe_tag, kOk, kMethodXor);
  reached &= expectCompletion(env, later_tag, kOk, kMethodSoft);

  // The timer is armed when the last status is taken and runs in whole microseconds. When
  // it expires, the slots are released and the drain runs for DEC_DEADLINE plus 4 us more.
  const uint64_t usec = env.model.config.usec_div;
  const uint64_t deadline = env.model.config.dec_deadline;
  const uint64_t slack = 4;  // us for the release and the completion to leave the block
  // each timer fires when the context sweep, one context per cycle, next reaches the job
  const uint64_t sweep = 272;
  const uint64_t earliest = 2 * deadline + 2;
  const uint64_t latest = 2 * deadline + 6 + slack;
  auto window = [&](unsigned tag, uint64_t seen, const std::string& what) {
    const uint64_t last_status = env.status_cycle.count(tag) ? env.status_cycle[tag] : 0;
    if (last_status == 0 || seen == 0) {
      env.error("tag " + std::to_string(tag) + ": no last status or no " + what);
      return;
    }
    if (seen < last_status + earliest * usec || seen > last_status + latest * usec + 2 * sweep) {
      env.error("tag " + std::to_string(tag) + ": " + what + " " + std::to_string(seen - last_status) +
                " cycles after its last op status, expected " + std::to_string(earliest) + " to " +
                std::to_string(latest) + " us and two context sweeps after");
    }
  };
  if (g_verbose) {
    for (const OpRecord& op : env.ops) {
      if (op.header.ctx == alone_tag || op.header.ctx == stripe_tag) {
        std::printf("  op tag %u type %u die %u at %llu\n", op.header.ctx, op.header.type, op.header.die,
                    static_cast<unsigned long long>(op.cycle));
      }
    }
    std::printf("  last status tag %u at %llu, tag %u at %llu\n", alone_tag,
                static_cast<unsigned long long>(env.status_cycle[alone_tag]), stripe_tag,
                static_cast<unsigned long long>(env.status_cycle[stripe_tag]));
  }
  window(alone_tag, completionCycle(env, alone_tag), "completion");
  uint64_t first_member = 0;
  for (const OpRecord& op : env.ops) {
    if (op.header.ctx >= kMemberBase && op.cycle > env.status_cycle[stripe_tag]) {
      first_member = op.cycle;
      break;
    }
  }
  window(stripe_tag, first_member, "first member op");
  if (env.xor_checked == 0) env.error("no rebuilt codeword was compared");
  if (env.slotsInUse() != 0) env.error(std::to_string(env.slotsInUse()) + " slots still held at the end");
  env.checkSoftCounters();
  return softFinish(env, reached, std::to_string(env.lost_sense_packets) + " sense packets lost");
}

// REFINEMENT TIMEOUT
// With the memory holding every ready low, no read beat returns, so a refinement cannot
// finish and must time out: each job counts once, raises the interrupt, completes OK with
// method 4 and leaves the table as it was. Then with the memory running, a short timeout
// may or may not drop the refinement, and the harness allows either.
TestResult testSoftRefineTimeout(uint64_t seed) {
  TopEnv env(softOptions(seed));
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  const unsigned pt = unsigned(seed % 4);
  const unsigned bank = env.model.active_bank;
  env.apbWrite(soft_reg::kSoftCfg, (2u << 16) | 0x105);
  env.apbDrain();

  // two jobs of four codewords, the memory held
  const auto table_before = env.soft_fw.llr_set[bank][pt];
  env.axi.options.stall = 100;
  const uint64_t read_beats = env.axi.read_beats;
  for (unsigned i = 0; i < 2; ++i) {
    env.hard_fail_die[10 + i] = 0xf;
    env.send(readRequest(20 + i, 10 + i, 60 + i, 4, pt));
  }
  env.runUntil([&] { return lastCompletion(env, 20) && lastCompletion(env, 21); }, 1500000, "both held jobs done");
  bool reached = expectCompletion(env, 20, kOk, kMethodSoft) & expectCompletion(env, 21, kOk, kMethodSoft);
  reached &= env.axi.read_beats == read_beats && env.refinements == 2;
  const uint32_t held_timeouts = counter(env, kCntRefineTimeout);
  if (held_timeouts != 2) {
    env.error("REFINE_TIMEOUT reads " + std::to_string(held_timeouts) + " after two refinements against a held memory");
  }
  uint32_t irq = env.readRegister(reg::kIrqStatus);
  if (!((irq >> kIrqRefineTimeout) & 1)) env.error("no refinement-timeout interrupt");
  env.apbWrite(reg::kIrqStatus, 1u << kIrqRefineTimeout);
  env.apbDrain();
  if ((env.readRegister(reg::kIrqStatus) >> kIrqRefineTimeout) & 1) env.error("refinement-timeout interrupt not cleared");
  // nothing was read, so nothing may have been written
  for (unsigned b = 0; b < kLlrBins; ++b) env.soft_fw.setEntry(bank, pt, b, table_before[b]);
  env.axi.options.stall = 30;
  env.run(20000);

  // every slot is free again: a job of four codewords reads the unchanged table, and its
  // refinement against the running memory may complete or time out
  env.apbWrite(soft_reg::kSoftCfg, (20u << 16) | 0x105);
  env.apbDrain();
  env.hard_fail_die[12] = 0xf;
  env.send(readRequest(22, 12, 62, 4, pt));
  env.drain(1500000);
  reached &= expectCompletion(env, 22, kOk, kMethodSoft);
  env.hard_fail_die[13] = 0x3;
  env.send(readRequest(23, 13, 63, 4, pt, 0x3));
  env.drain(1500000);
  reached &= expectCompletion(env, 23, kOk, kMethodSoft);
  const uint32_t timeouts = counter(env, kCntRefineTimeout);
  irq = env.readRegister(reg::kIrqStatus);
  if (((irq >> kIrqRefineTimeout) & 1) != (timeouts > held_timeouts ? 1u : 0u)) {
    env.error("refinement-timeout interrupt " + std::to_string((irq >> kIrqRefineTimeout) & 1) + " with REFINE_TIMEOUT " +
              std::to_string(held_timeouts) + " then " + std::to_string(timeouts));
  }
  if (env.slotsInUse() != 0) env.error(std::to_string(env.slotsInUse()) + " slots still held at the end");
  env.checkSoftCounters();
  return softFinish(env, reached, std::to_string(timeouts) + " refinement timeouts of " +
                                      std::to_string(env.refinements) + " refinements");
}

// AN AXI ERROR RESPONSE DURING REFINEMENT
// The error ends the refinement without a table write, and the job completes OK by soft
// read with its slots free. The response still counts in COUNTER 18, once per failing burst
// however many of its beats carry the error, and sets interrupt bit 10. Event 10 belongs to
// XOR recovery, so none is queued. The first job fails its first read-back burst, and the
// second two bursts, with the memory answering late so that both are out when the first
// error returns. The table is loaded with halved entries, which a refinement would move,
// and a last soft read of the same page type shows through its LLRs that it kept them.
TestResult testSoftRefineSlverr(uint64_t seed) {
  TopEnv env(softOptions(seed));
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  const unsigned pt = unsigned(seed % 4);

  // Halved entries still decode, and a refinement would move them toward the full ones
  std::array<int, kLlrBins> halved{};
  for (unsigned b = 0; b < kLlrBins; ++b) halved[b] = env.soft_fw.llr_low[env.model.active_bank][pt][b] / 2;
  if (!softCommit(env, [&] { env.writeLlrTable(pt, halved); })) return softFinish(env, false, "commit");
  const unsigned bank = env.model.active_bank;
  env.apbWrite(soft_reg::kSoftCfg, (400u << 16) | 0x105);
  env.apbWrite(reg::kIrqEnable, 1u << kIrqAxiError);
  env.apbDrain();
  env.axi.options.read_delay_max = 200;
  const auto table_before = env.soft_fw.llr_set[bank][pt];
  const uint64_t span = 4ULL * (env.options.dut_codeword_bits / 8);

  bool reached = true;
  std::string seen;
  const unsigned failing_bursts[] = {1, 2};
  for (unsigned round = 0; round < 2; ++round) {
    const unsigned tag = 12 + round;
    const unsigned die = 30 + round * 9 + unsigned(seed % 8);
    const unsigned mask = round == 0 ? 0x1 : 0x3;
    const Request request = readRequest(tag, die, 70 + round, 6, pt, mask);
    AxiMemory::Injection injection;
    injection.first = request.buffer;
    injection.last = request.buffer + span - 1;
    injection.resp = kRespSlvErr;
    injection.count = failing_bursts[round];
    env.axi.injections.push_back(injection);
    const size_t history_from = env.axi.history.size();
    const uint32_t counted_before = counter(env, kCntAxiError);
    env.hard_fail_die[die] = mask;
    env.send(request);
    env.drain(1500000);
    reached &= expectCompletion(env, tag, kOk, kMethodSoft);

    unsigned failed = 0, error_beats = 0;
    for (size_t i = history_from; i < env.axi.history.size(); ++i) {
      const AxiMemory::Burst& b = env.axi.history[i];
      if (b.write || ((b.id >> 3) & 1) || b.resp == kRespOkay) continue;
      ++failed;
      error_beats += b.beats;
    }
    const bool refined = std::any_of(env.refine_log.begin(), env.refine_log.end(),
                                     [tag](const RefineRecord& r) { return r.tag == tag; });
    if (!refined) env.error("tag " + std::to_string(tag) + " never opened a refinement");
    if (failed != failing_bursts[round] || error_beats <= failed) {
      env.error("tag " + std::to_string(tag) + ": " + std::to_string(failed) + " read-back bursts failed with " +
                std::to_string(error_beats) + " error beats, the case needs " + std::to_string(failing_bursts[round]) +
                " bursts of more than one beat");
      reached = false;
    }

    const uint32_t counted = counter(env, kCntAxiError) - counted_before;
    if (counted != failed) {
      env.error("COUNTER 18 rose by " + std::to_string(counted) + " after " + std::to_string(failed) +
                " failing refinement bursts");
    }
    const uint32_t irq = env.readRegister(reg::kIrqStatus);
    if (!((irq >> kIrqAxiError) & 1) || !env.irq()) {
      env.error("no AXI error interrupt after a refinement read error (IRQ_STATUS " + std::to_string(irq) + ")");
    }
    env.apbWrite(reg::kIrqStatus, 1u << kIrqAxiError);
    env.apbDrain();
    for (const HealthEvent& e : popEvents(env)) {
      if (e.code == kEvBusError) {
        env.error("bus-error event for context " + std::to_string(e.ctx) + " during refinement");
      }
    }
    if (env.slotsInUse() != 0) {
      env.error(std::to_string(env.slotsInUse()) + " slots still held after tag " + std::to_string(tag));
    }
    seen += (round ? ", " : "") + std::to_string(failed) + " failing bursts (" + std::to_string(error_beats) +
            " error beats) counted " + std::to_string(counted);
  }

  // The table as firmware loaded it. This job refines without an error, and the next one
  // shows which entries a table write moves.
  for (unsigned b = 0; b < kLlrBins; ++b) env.soft_fw.setEntry(bank, pt, b, table_before[b]);
  for (unsigned i = 0; i < 2; ++i) {
    const unsigned check_die = 60 + 9 * i + unsigned(seed % 8);
    env.hard_fail_die[check_die] = 0x1;
    env.send(readRequest(20 + i, check_die, 80 + i, 6, pt, 0x1));
    env.drain(1500000);
    reached &= expectCompletion(env, 20 + i, kOk, kMethodSoft);
  }
  unsigned moved = 0;
  for (unsigned b = 0; b < kLlrBins; ++b) {
    const int low = env.soft_fw.llr_low[bank][pt][b];
    moved += low == env.soft_fw.llr_high[bank][pt][b] && low != halved[b] ? 1 : 0;
  }
  if (moved == 0) {
    env.error("no entry moved after a refinement without an error, so the check of the unwritten table shows nothing");
    reached = false;
  }
  env.checkSoftCounters();
  return softFinish(env, reached,
                    seen + ", " + std::to_string(moved) + " entries moved by a refinement without an error");
}

// ORDER OF WAITING REFINEMENTS
// The memory holds the first job's read-back while later jobs reach their trusted pass.
// Once it runs again, the engine must serve the waiting jobs one at a time in the order of
// their REFINE, seen as the order of their last soft passes. A job whose soft decode fails
// frees a low slot between two of them, so that a later REFINE holds a lower slot.
TestResult testSoftRefineOrder(uint64_t seed) {
  EnvOptions o = softOptions(seed);
  o.config.time_budget = 8000;
  TopEnv env(o);
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  env.apbWrite(soft_reg::kSoftCfg, 0xffff0105u);
  env.apbDrain();
  env.axi.options.stall = 100;
  // tags out of numeric order, so that serving by context number would show
  const std::vector<unsigned> tags = {12, 5, 17, 3, 9};
  const unsigned failing_tag = 20;
  std::map<unsigned, int> slot;
  auto start = [&](unsigned tag, unsigned die) {
    env.hard_fail_die[die] = 1u << (env.rng() % 4);
    env.send(readRequest(tag, die, 90 + die, 12, unsigned(env.rng() % 4)));
  };
  auto refining = [&](unsigned tag) {
    const bool open = env.runUntil(
        [&] {
          auto it = env.soft.find(tag);
          return it != env.soft.end() && it->second.refine_open;
        },
        600000, "trusted soft pass");
    if (open) {
      for (int s : env.soft[tag].slot) slot[tag] = std::max(slot[tag], s);
    }
    return open;
  };
  bool queued = true;
  start(tags[0], 70);
  queued &= refining(tags[0]);
  env.soft_fail_die[71] = 0xf;
  start(failing_tag, 71);
  env.runUntil([&] { return env.slotsInUse() == 2; }, 600000, "slot of the failing job");
  start(tags[1], 72);
  queued &= refining(tags[1]);
  env.runUntil([&] { return lastCompletion(env, failing_tag) != nullptr; }, 1500000, "failing job done");
  for (size_t i = 2; i < tags.size(); ++i) {
    start(tags[i], 70 + 3 * unsigned(i));
    queued &= refining(tags[i]);
  }
  for (unsigned tag : tags) queued &= env.soft.count(tag) && env.soft[tag].refine_open;
  const bool lower_slot = slot[tags[2]] < slot[tags[1]];
  env.axi.options.stall = 30;
  env.drain(3000000);
  bool reached = queued && lower_slot && expectCompletion(env, failing_tag, kUncorrectable, kAfterSoft);
  for (unsigned tag : tags) reached &= expectCompletion(env, tag, kOk, kMethodSoft);

  // first read of each job's buffer, and no read of a job after the next one has started
  const uint64_t span = 4ULL * (env.options.dut_codeword_bits / 8);
  std::vector<unsigned> served;
  for (const AxiMemory::Burst& b : env.axi.history) {
    if (b.write || ((b.id >> 3) & 1)) continue;
    for (unsigned tag : tags) {
      const uint64_t buffer = readRequest(tag, 0, 0, 0, 0).buffer;
      if (b.address < buffer || b.address >= buffer + span) continue;
      auto seen = std::find(served.begin(), served.end(), tag);
      if (seen == served.end()) {
        served.push_back(tag);
      } else if (seen + 1 != served.end()) {
        env.error("refinement read of tag " + std::to_string(tag) + " at cycle " + std::to_string(b.cycle) +
                  " after the engine moved on to tag " + std::to_string(served.back()));
      }
    }
  }
  std::map<unsigned, uint64_t> pass;
  for (const RefineRecord& r : env.refine_log) pass[r.tag] = r.pass_cycle;
  // passes a few cycles apart may reach the engine either way round
  const uint64_t tie = 8;
  std::string order;
  for (size_t i = 0; i < served.size(); ++i) {
    order += (i ? " " : "") + std::to_string(served[i]);
    for (size_t k = i + 1; k < served.size(); ++k) {
      if (pass[served[k]] + tie < pass[served[i]]) {
        env.error("tag " + std::to_string(served[i]) + " (pass at " + std::to_string(pass[served[i]]) +
                  ") refined before tag " + std::to_string(served[k]) + " (pass at " + std::to_string(pass[served[k]]) + ")");
      }
    }
  }
  if (served.size() != tags.size()) env.error(std::to_string(served.size()) + " of " + std::to_string(tags.size()) + " jobs read back");
  env.checkSoftCounters();
  std::string slots;
  for (unsigned tag : tags) slots += " " + std::to_string(slot[tag]);
  return softFinish(env, reached, "served " + order + ", slots" + slots);
}

// REFINEMENT AND XOR RECOVERY ON THE SHARED M_AXI
// Soft jobs refine while XOR jobs of two stripes rebuild, under the memory's backpressure
// and its reordering of read bursts across IDs. A second wave of soft reads checks the
// refined tables.
TestResult testSoftXorAxi(uint64_t seed) {
  EnvOptions o = softOptions(seed);
  o.config.time_budget = 4000;
  TopEnv env(o);
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  if (!softCommit(env, [&] {
        env.writeStripe(4, {20, 36, 52, 68});
        env.writeStripe(5, {24, 40, 56, 72});
        env.apbWrite(soft_reg::kSoftCfg, (1000u << 16) | 0x105);
      })) {
    return softFinish(env, false, "stripe commit");
  }
  std::vector<unsigned> xor_tags, soft_tags;
  unsigned rebuilt = 0;
  for (unsigned i = 0; i < 2; ++i) {
    const unsigned die = i == 0 ? 36 : 56;
    const unsigned mask = 1u + unsigned(env.rng() % 15);
    env.hard_fail_die[die] = mask;
    env.soft_fail_die[die] = mask;
    rebuilt += maskCount(mask);
    xor_tags.push_back(30 + i);
    env.send(readRequest(30 + i, die, 140 + i, 20, unsigned(env.rng() % 4)));
  }
  for (unsigned i = 0; i < 6; ++i) {
    const unsigned die = 90 + i;
    env.hard_fail_die[die] = 1u + unsigned(env.rng() % 15);
    soft_tags.push_back(40 + i);
    env.send(readRequest(40 + i, die, 150 + i, 21, i % 4));
  }
  env.drain(3000000);
  bool reached = true;
  for (unsigned tag : xor_tags) reached &= expectCompletion(env, tag, kOk, kMethodXor);
  for (unsigned tag : soft_tags) reached &= expectCompletion(env, tag, kOk, kMethodSoft);
  if (env.xor_checked != rebuilt) {
    env.error(std::to_string(env.xor_checked) + " rebuilt codewords compared, " + std::to_string(rebuilt) + " expected");
  }
  // refinement reads while XOR bursts were in flight
  uint64_t xor_first = ~0ULL, xor_last = 0;
  for (const AxiMemory::Burst& b : env.axi.history) {
    if (!((b.id >> 3) & 1)) continue;
    xor_first = std::min(xor_first, b.cycle);
    xor_last = std::max(xor_last, b.cycle);
  }
  unsigned overlapped = 0;
  for (const AxiMemory::Burst& b : env.axi.history) {
    overlapped += !((b.id >> 3) & 1) && b.cycle > xor_first && b.cycle < xor_last ? 1 : 0;
  }

  // the refined tables through a second soft read of every page type
  const uint64_t refined = env.refinements;
  for (unsigned pt = 0; pt < 4; ++pt) {
    env.hard_fail_die[100 + pt] = 0xf;
    env.send(readRequest(50 + pt, 100 + pt, 160 + pt, 22, pt));
  }
  env.drain(3000000);
  for (unsigned pt = 0; pt < 4; ++pt) reached &= expectCompletion(env, 50 + pt, kOk, kMethodSoft);
  env.checkSoftCounters();
  return softFinish(env, reached && overlapped > 0 && refined >= soft_tags.size(),
                    std::to_string(overlapped) + " refinement bursts among XOR bursts, " + std::to_string(refined) +
                        " refinements in the first wave");
}

// A STOP BEFORE THE HARD LADDER ENDS
// The status of the job's only hard DATA_OUT is held, the abort arrives, and the decodes
// report and fail. The step ends when the status returns, and the job completes ABORTED
// without a soft step, so it sends no SENSE and does not count in SOFT.
TestResult testSoftAbortHardEnd(uint64_t seed) {
  TopEnv env(softOptions(seed));
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  const unsigned tag = 17, die = 40 + unsigned(seed % 16);
  env.hard_fail_die[die] = 0xf;
  env.send(readRequest(tag, die, 60, 9, unsigned(seed % 4)));
  bool reached = env.runUntil(
      [&] {
        for (const OpRecord& op : env.ops) {
          if (op.header.ctx == tag && op.header.type == kOpDataOut) return true;
        }
        return false;
      },
      1000000, "hard DATA_OUT");
  env.hold_die_status.insert(die);
  env.run(20);
  env.send(softAbort(tag));
  reached &= env.runUntil(
      [&] {
        const JobModel* j = env.model.job(tag);
        return j && j->ladder_end_cycle != 0;
      },
      1000000, "hard ladder ended");
  env.run(4 * env.model.config.usec_div);
  reached &= lastCompletion(env, tag) == nullptr;
  env.hold_die_status.clear();
  env.drain(1000000);
  reached &= expectCompletion(env, tag, kAborted);
  for (const OpRecord& op : env.ops) {
    if (op.header.ctx == tag && op.header.type == kOpSense) env.error("SENSE of an aborted job");
  }
  const uint32_t soft_reads = counter(env, kCntSoft);
  if (soft_reads != 0) env.error("SOFT reads " + std::to_string(soft_reads) + ", expected 0");
  env.checkSoftCounters();
  return softFinish(env, reached, "");
}

// SLOT INTEGRITY
// A first job of four codewords takes slots 0 to 3 and recovers by soft read, so its bins
// stay behind in them. The job under test fails two codewords, which take the lowest of
// those slots, and the channel answers the soft DATA_OUTs of the lower one as the case
// asks. The harness takes packets as the specification does, starts each slot's bins
// from zero at its grant and checks every LLR against them, so a readout that carries
// the previous owner's bins fails.
enum SenseCase { kSenseRepeat, kSenseLostFirst, kSenseOrder, kSenseIndexHigh };

TestResult senseCase(uint64_t seed, SenseCase sense_case) {
  TopEnv env(softOptions(seed));
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  const unsigned die = 33;
  const bool stripe = (seed & 1) != 0;
  const unsigned senses = sense_case == kSenseIndexHigh && (seed & 2) ? 3 : 5;
  if (!softCommit(env, [&] {
        if (stripe) env.writeStripe(6, {die, 49, 65});
        env.apbWrite(soft_reg::kSoftCfg, 0x00320100u | senses);
        if (senses == 5) return;
        // deltas and LLR tables of three senses
        const std::vector<int> deltas = senseDeltas(senses);
        for (unsigned k = 0; k < deltas.size(); ++k) {
          env.apbWrite(uint16_t(soft_reg::kSenseDelta + 4 * k), uint32_t(deltas[k]) & 0x7f);
        }
        for (unsigned page_type = 0; page_type < kPageTypes; ++page_type) {
          QlcAddress reference;
          reference.die = 127;
          reference.block = 16383;
          reference.page_type = page_type;
          env.writeLlrTable(page_type, llrTable(env.channel, reference, LevelOffsets{}, senses));
        }
      })) {
    return softFinish(env, false, "firmware");
  }
  env.apbWrite(reg::kIrqEnable, 1u << kIrqSenseError);
  env.apbDrain();
  const unsigned pt = unsigned(seed % 4);

  // previous owner of the low slots
  const unsigned first_tag = 7;
  env.hard_fail_die[20] = 0xf;
  env.send(readRequest(first_tag, 20, 310, 4, pt));
  std::array<int, 4> first_slots{{-1, -1, -1, -1}};
  env.runUntil(
      [&] {
        auto it = env.soft.find(first_tag);
        if (it != env.soft.end()) first_slots = it->second.slot;
        return it != env.soft.end() && it->second.packets[3] > 0;
      },
      1000000, "first job sensing");
  env.drain(1000000);
  bool reached = expectCompletion(env, first_tag, kOk, kMethodSoft);

  // the case, on the lower failing codeword
  const unsigned tag = 12;
  const unsigned block = 311;
  const unsigned mask = seed & 4 ? 0x5 : 0x3;
  const unsigned target = 0;
  std::vector<unsigned> order(senses);
  for (unsigned k = 0; k < senses; ++k) order[k] = k;
  unsigned chosen = 0;
  bool fails = true;
  switch (sense_case) {
    case kSenseRepeat:
      // a copy after the slot's last sense is stale, not bad
      chosen = unsigned(seed / 8 % senses);
      fails = chosen + 1 < senses;
      break;
    case kSenseLostFirst:
      chosen = 1 + unsigned(seed / 8 % (senses - 1));
      break;
    case kSenseOrder:
      fails = false;
      do {
        std::shuffle(order.begin(), order.end(), env.rng);
      } while (order[0] == 0);
      break;
    case kSenseIndexHigh:
      chosen = unsigned(seed / 8 % senses);
      break;
  }
  const unsigned high_index = senses + unsigned(seed % (8 - senses));
  int target_slot = -1;
  env.sense_answer = [&](unsigned t, unsigned cw, unsigned sense, SenseAnswer& answer) {
    if (t != tag) return;
    auto it = env.soft.find(t);
    if (cw == target && it != env.soft.end()) target_slot = it->second.slot[cw];
    if (sense_case == kSenseOrder) {
      answer.index = order[sense];
      return;
    }
    if (cw != target) return;
    switch (sense_case) {
      case kSenseRepeat:
        // a copy that is also short still counts once
        if (sense == chosen) answer.copies.push_back(sense);
        answer.short_copies = (seed & 16) != 0;
        break;
      case kSenseLostFirst:
        answer.lost = sense == 0;
        if (sense == chosen) answer.copies.push_back(sense);
        break;
      case kSenseIndexHigh:
        if (sense == chosen) answer.index = high_index;
        break;
      default:
        break;
    }
  };
  const uint64_t bad_before = env.extra_count[kCntBadSense];
  const uint64_t stale_before = env.extra_count[kCntStaleSense];
  env.hard_fail_die[die] = mask;
  env.send(readRequest(tag, die, block, 4, pt, 0xf));
  env.drain(1500000);
  env.sense_answer = nullptr;

  // the slot failed or was read out, and the job went on as the specification says
  if (fails) {
    reached &= expectCompletion(env, tag, stripe ? kOk : kUncorrectable, kMethodXor);
  } else {
    reached &= expectCompletion(env, tag, kOk, kMethodSoft);
  }
  const uint64_t bad = env.extra_count[kCntBadSense] - bad_before;
  const uint64_t stale = env.extra_count[kCntStaleSense] - stale_before;
  // a repeat leaves one packet past the slot's senses, the lost packet's place is taken
  const uint64_t expected_stale = sense_case == kSenseRepeat ? 1 : 0;
  if (bad != (fails ? 1u : 0u) || stale != expected_stale) {
    env.error("model takes " + std::to_string(bad) + " bad and " + std::to_string(stale) + " stale packets, case gives " +
              std::to_string(fails ? 1 : 0) + " and " + std::to_string(expected_stale));
  }
  if (target_slot < 0 || std::find(first_slots.begin(), first_slots.end(), target_slot) == first_slots.end()) {
    env.error("slot " + std::to_string(target_slot) + " of the case was not held by the first job");
    reached = false;
  }

  // sense error: interrupt, event and counter, or none of them
  const uint32_t irq = env.readRegister(reg::kIrqStatus);
  if (((irq >> kIrqSenseError) & 1) != (fails ? 1u : 0u) || env.irq() != fails) {
    env.error("sense-error interrupt " + std::to_string((irq >> kIrqSenseError) & 1) + ", expected " +
              std::to_string(fails ? 1 : 0));
  }
  unsigned sense_events = 0;
  for (const HealthEvent& e : popEvents(env)) {
    if (e.code != kEvSenseError) continue;
    ++sense_events;
    if (e.die != die || e.ctx != tag || e.block != block || e.status != 0 || e.reads != 0 || e.die_unknown || e.zone ||
        e.spare) {
      env.error("sense-error event die " + std::to_string(e.die) + " ctx " + std::to_string(e.ctx) + " block " +
                std::to_string(e.block) + ", expected die " + std::to_string(die) + " ctx " + std::to_string(tag) +
                " block " + std::to_string(block));
    }
  }
  if (sense_events != (fails ? 1u : 0u)) env.error(std::to_string(sense_events) + " sense-error events");

  // A failed slot completes the slot's senses, so the job moves on without waiting for
  // its decode timer
  std::string moved;
  if (fails && env.status_cycle.count(tag)) {
    uint64_t next = completionCycle(env, tag);
    for (const OpRecord& op : env.ops) {
      if (op.header.ctx >= kMemberBase && op.cycle > env.status_cycle[tag]) {
        next = std::min(next, op.cycle);
        break;
      }
    }
    moved = ", moved on " + std::to_string(next - env.status_cycle[tag]) + " cycles after the last status";
    const uint64_t limit = env.model.config.dec_deadline / 2 * env.model.config.usec_div;
    if (next > env.status_cycle[tag] + limit) {
      env.error("the job moved on " + std::to_string(next - env.status_cycle[tag]) +
                " cycles after its last soft status, as if it waited for its decode timer");
    }
  }

  // refined entries, if any, through a later soft read of the page type
  env.hard_fail_die[21] = 0xf;
  env.send(readRequest(14, 21, 312, 4, pt));
  env.drain(1000000);
  reached &= expectCompletion(env, 14, kOk, kMethodSoft);
  env.checkSoftCounters();
  if (env.slotsInUse() != 0) env.error(std::to_string(env.slotsInUse()) + " slots still held at the end");
  std::string what = std::to_string(senses) + " senses, ";
  switch (sense_case) {
    case kSenseRepeat:
      what += "index " + std::to_string(chosen) + " repeated" + (seed & 16 ? " in a short packet" : "");
      break;
    case kSenseLostFirst: what += "index 0 lost, " + std::to_string(chosen) + " repeated"; break;
    case kSenseOrder: {
      what += "order";
      for (unsigned k : order) what += " " + std::to_string(k);
      break;
    }
    case kSenseIndexHigh: what += "index " + std::to_string(high_index) + " for sense " + std::to_string(chosen); break;
  }
  what += stripe ? ", stripe" : ", no stripe";
  return softFinish(env, reached, what + ", slot " + std::to_string(target_slot) + moved);
}

TestResult testSenseRepeat(uint64_t seed) { return senseCase(seed, kSenseRepeat); }
TestResult testSenseLostFirst(uint64_t seed) { return senseCase(seed, kSenseLostFirst); }
TestResult testSenseOrder(uint64_t seed) { return senseCase(seed, kSenseOrder); }
TestResult testSenseIndexHigh(uint64_t seed) { return senseCase(seed, kSenseIndexHigh); }

// A SENSE PACKET THAT MEETS ITS SLOT'S RELEASE
// The channel returns the status of the job's last soft DATA_OUT at once and sends its
// packet later, close to the release of the slot: the decode timer's expiry, an abort sent
// around the packet, or the job's deadline. A die without a stripe group ends a failed soft
// read UNCORRECTABLE with method 5. A packet the slot takes before the release
// completes its senses, and one that arrives after it counts in STALE_SENSE. Close to the
// release either may happen, and the harness allows both.
enum SenseRaceStop { kRaceTimer, kRaceAbort, kRaceDeadline };

TestResult senseRace(uint64_t seed, SenseRaceStop stop) {
  EnvOptions o = softOptions(seed);
  if (stop == kRaceTimer) o.config.dec_deadline = 60;
  o.llr_stall = 0;
  TopEnv env(o);
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  const unsigned tag = 12, die = 33 + unsigned(seed % 8);
  const unsigned budget = stop == kRaceDeadline ? 200 : 0;
  const uint64_t usec = env.model.config.usec_div;
  const int64_t offset = int64_t(env.rng() % 1000) - 400;  // cycles from the expected release
  int64_t offset_applied = offset;
  uint64_t offer = 0;
  env.sense_answer = [&](unsigned ctx, unsigned, unsigned sense, SenseAnswer& answer) {
    if (ctx != tag || sense + 1 != env.soft_fw.senses()) return;
    uint64_t release = env.cycle() + 600;
    if (stop == kRaceAbort) offset_applied = 0;
    if (stop == kRaceTimer) release = env.cycle() + (env.model.config.dec_deadline + 2) * usec;
    if (stop == kRaceDeadline) release = env.accept_cycle[tag] + (budget + 1) * usec;
    offer = uint64_t(std::max<int64_t>(int64_t(env.cycle()) + 1, int64_t(release) + offset_applied));
    answer.offer_cycle = offer;
    if (g_verbose) {
      std::printf("  last soft DATA_OUT at %llu, release expected at %llu, packet offered at %llu\n",
                  static_cast<unsigned long long>(env.cycle()), static_cast<unsigned long long>(release),
                  static_cast<unsigned long long>(offer));
    }
  };
  env.hard_fail_die[die] = 0x1;
  env.send(readRequest(tag, die, 40, 9, unsigned(seed % 4), 0x1, true, budget));
  bool reached = env.runUntil([&] { return offer != 0; }, 1000000, "last soft DATA_OUT");
  // the abort goes out around the packet, whose offer time is fixed
  if (stop == kRaceAbort) {
    const uint64_t abort_cycle = uint64_t(std::max<int64_t>(int64_t(env.cycle()), int64_t(offer) + offset));
    env.runUntil([&] { return env.cycle() >= abort_cycle; }, 100000, "abort time");
    env.send(softAbort(tag));
  }
  env.drain(3000000);
  // a packet offered after the completion still goes out
  env.runUntil([&] { return env.cycle() > offer + 400 && env.pendingSense() == 0; }, 100000, "packet sent");
  const unsigned expected = stop == kRaceAbort ? kAborted : stop == kRaceDeadline ? kDeadline : kUncorrectable;
  const Completion* c = lastCompletion(env, tag);
  const uint32_t stale = counter(env, kCntStaleSense);
  const bool open = env.stale_sense_open != 0;
  const bool dropped = env.extra_count[kCntStaleSense] != 0;
  if (!c) {
    env.error("tag " + std::to_string(tag) + " never completed");
    reached = false;
  } else if (stop == kRaceTimer) {
    // Taken before the release, the packet completes the senses and the readout recovers the
    // codeword. Dropped, the codeword fails. Taken in the race, the timer may still win.
    const bool soft_ok = c->status == kOk && c->method == kMethodSoft;
    const bool failed = c->status == kUncorrectable && (c->method == kMethodSoft || c->method == kMethodXor);
    if ((!open && !dropped && !soft_ok) || ((dropped || stale != 0) && !failed) || (!soft_ok && !failed)) {
      env.error("tag " + std::to_string(tag) + " completed " + statusName(c->status) + " method " +
                std::to_string(c->method) + " with STALE_SENSE " + std::to_string(stale) + ", packet " +
                (open ? "in the race" : dropped ? "after the release" : "before the release"));
    }
  } else {
    reached &= expectCompletion(env, tag, expected);
  }
  env.checkSoftCounters();
  const std::string when = open ? "in the race" : dropped ? "after the release" : "before the release";
  return softFinish(env, reached, "packet " + when + " (" + std::to_string(offset) + " cycles), STALE_SENSE " +
                                      std::to_string(stale));
}

// A DEADLINE WHILE ONE SLOT IS READ OUT AND ANOTHER WAITS FOR SENSES
// Two failing codewords. The last packet of codeword 0 arrives shortly before the job's
// deadline and its LLRs leave slowly, and the last packet of codeword 1 arrives after the
// deadline, so the stop meets the soft step while slot 0 is on m_llr and before READOUT.
// The job completes DEADLINE once its soft step has ended.
TestResult testSenseSplitDeadline(uint64_t seed) {
  EnvOptions o = softOptions(seed);
  o.llr_stall = 90;
  TopEnv env(o);
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  const unsigned tag = 12, die = 33 + unsigned(seed % 8);
  const unsigned budget = 200;
  const uint64_t usec = env.model.config.usec_div;
  std::array<uint64_t, 2> offer{};
  env.sense_answer = [&](unsigned ctx, unsigned cw, unsigned sense, SenseAnswer& answer) {
    if (ctx != tag || cw > 1 || sense + 1 != env.soft_fw.senses()) return;
    const int64_t release = int64_t(env.accept_cycle[tag] + (budget + 1) * usec);
    const int64_t spread = int64_t(env.rng() % 300);
    const int64_t at = cw == 0 ? release - 200 - spread : release + 300 + spread;
    offer[cw] = uint64_t(std::max<int64_t>(int64_t(env.cycle()) + 1, at));
    answer.offer_cycle = offer[cw];
  };
  env.hard_fail_die[die] = 0x3;
  env.send(readRequest(tag, die, 40, 9, unsigned(seed % 4), 0x3, true, budget));
  bool reached = env.runUntil([&] { return offer[0] != 0 && offer[1] != 0; }, 1000000, "last soft DATA_OUTs");
  env.drain(3000000);
  env.runUntil([&] { return env.cycle() > offer[1] + 400 && env.pendingSense() == 0; }, 100000, "packets sent");
  reached &= expectCompletion(env, tag, kDeadline);
  env.checkSoftCounters();
  return softFinish(env, reached, "packets offered at " + std::to_string(offer[0]) + " and " +
                                      std::to_string(offer[1]) + ", STALE_SENSE " +
                                      std::to_string(counter(env, kCntStaleSense)));
}

// A LOST SLOT WHILE AN EARLIER SLOT IS DECODED
// Two failing codewords whose op statuses return at once. The last packet of codeword 0
// comes well after its status, so slot 0 is read out with a decode deadline later than the
// timer armed at the die event, and its decoder reports just before that deadline. Every
// packet of codeword 1 is lost, so READOUT never comes and the timer fires first. The job
// must not complete or start XOR recovery while slot 0's decode can still write the buffer.
// Odd seeds give the die a stripe group.
TestResult testSoftLostSecondSlot(uint64_t seed) {
  EnvOptions o = softOptions(seed);
  o.config.dec_deadline = 60;
  o.llr_stall = 0;
  TopEnv env(o);
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  const unsigned tag = 12, die = 33 + unsigned(seed % 8);
  const bool stripe = (seed & 1) != 0;
  if (stripe && !softCommit(env, [&] { env.writeStripe(6, {die, 49, 65}); })) {
    return softFinish(env, false, "stripe commit");
  }
  const uint64_t usec = env.model.config.usec_div;
  uint64_t offer = 0;
  unsigned lost = 0;
  env.sense_answer = [&](unsigned ctx, unsigned cw, unsigned sense, SenseAnswer& answer) {
    if (ctx != tag) return;
    if (cw == 1) {
      answer.lost = true;
      ++lost;
      return;
    }
    if (cw != 0 || sense + 1 != env.soft_fw.senses()) return;
    // half the decode window after the status, so slot 0's deadline lies past the timer
    offer = env.cycle() + (env.model.config.dec_deadline / 2 + env.rng() % 8) * usec;
    answer.offer_cycle = offer;
  };
  env.slow_soft = 1;
  env.hard_fail_die[die] = 0x3;
  env.send(readRequest(tag, die, 40, 9, unsigned(seed % 4), 0x3));
  bool reached = env.runUntil([&] { return offer != 0; }, 1000000, "last soft DATA_OUT of codeword 0");
  env.drain(3000000);
  reached &= env.late_soft_tag == tag && env.late_soft_deadline != 0 && lost == env.soft_fw.senses();
  reached &= expectCompletion(env, tag, stripe ? kOk : kUncorrectable, stripe ? kMethodXor : kAfterSoft);
  const uint64_t guard = env.late_soft_deadline + 2;
  const uint64_t done = completionCycle(env, tag);
  const uint64_t guard_cycle = env.cycle() - (env.usec() - guard) * usec;
  if (done < guard_cycle) env.error("job completed before slot 0's soft decode deadline plus 2 us");
  env.checkSoftCounters();
  return softFinish(env, reached, std::string(stripe ? "stripe" : "no stripe") + ", packet of codeword 0 at " +
                                      std::to_string(offer) + ", completion at " + std::to_string(done));
}

// DRAIN SPAN AFTER DEC_DEADLINE IS LOWERED
// Two failing codewords. Every packet of codeword 0 comes well after its status, so slot 0
// gets its senses late in the die step's decode window and its decode deadline, formed with
// the high DEC_DEADLINE, lies past the timer. The soft decoder writes that codeword's buffer
// in the last cycles of the deadline's microsecond. Every packet of codeword 1 is lost, so
// the timer fires before READOUT and the drain starts. Firmware changes DEC_DEADLINE after
// slot 0's last sense and before the release, and the drain must run for the span the model
// holds: the job may not complete or start XOR recovery before the late write, and moves on
// within that span plus the sweeps. Odd seeds give the die a stripe group. The last case
// sends a second job once the hold has ended, whose drain runs for the lowered value.
enum DrainCase { kDrainLower, kDrainLowerTwice, kDrainRaise, kDrainAfter };

int16_t usecDelta(uint64_t later, uint64_t earlier) { return int16_t(uint16_t(later - earlier)); }

TestResult drainSpan(uint64_t seed, DrainCase drain_case) {
  EnvOptions o = softOptions(seed);
  o.llr_stall = 0;
  TopEnv env(o);
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  const unsigned tag = 12, die = 33 + unsigned(seed % 8);
  const bool stripe = (seed & 1) != 0;
  if (stripe && !softCommit(env, [&] { env.writeStripe(6, {die, 49, 65}); })) {
    return softFinish(env, false, "stripe commit");
  }
  const uint64_t usec = env.model.config.usec_div;
  const unsigned high = env.model.config.dec_deadline;
  const unsigned low = 20;
  const unsigned raised = seed & 2 ? high + 70 : high - 100;
  const uint64_t sweep_usec = (272 + usec - 1) / usec;
  const unsigned second_tag = 13, second_die = 20;
  uint64_t offer = 0;
  unsigned lost = 0;
  env.sense_answer = [&](unsigned ctx, unsigned cw, unsigned, SenseAnswer& answer) {
    if (ctx == second_tag) {
      answer.lost = true;
      ++lost;
    }
    if (ctx != tag) return;
    if (cw == 1) {
      answer.lost = true;
      ++lost;
      return;
    }
    // every packet of codeword 0 at once, late in the die step's decode window
    if (offer == 0) offer = env.cycle() + (high * 4 / 5 + env.rng() % 8) * usec;
    answer.offer_cycle = offer;
  };
  env.latest_soft = 1;
  env.hard_fail_die[die] = 0x3;
  env.send(readRequest(tag, die, 40, 9, unsigned(seed % 4), 0x3));
  bool reached = env.runUntil(
      [&] {
        auto it = env.soft.find(tag);
        return it != env.soft.end() && it->second.packets[0] == env.soft_fw.senses();
      },
      1000000, "last sense of codeword 0");
  if (!reached) return softFinish(env, false, "no late senses");
  const uint64_t timer = env.usec() + usecDelta(unsigned(env.soft[tag].data_out_deadline), env.usecRaw());

  // firmware changes DEC_DEADLINE before the timer fires
  auto write = [&](unsigned value) {
    env.apbWrite(reg::kDecDeadline, value);
    env.apbDrain();
  };
  switch (drain_case) {
    case kDrainLower:
    case kDrainAfter:
      write(low);
      break;
    case kDrainLowerTwice:
      write(high - 130);
      env.run(20 * usec);
      write(low);
      break;
    case kDrainRaise:
      write(low);
      env.run(20 * usec);
      write(raised);
      break;
  }
  reached &= env.usec() + 1 < timer + 2;
  const unsigned span = env.model.drainSpan(timer + 2);
  reached &= span == env.model.drainSpan(timer + 2 + sweep_usec + 1);
  const uint64_t accept_usec = env.usec() - (env.cycle() - env.accept_cycle[tag]) / usec;
  env.drain(3000000);

  // the usec_count of a past cycle, to within one microsecond
  auto usecAt = [&](uint64_t cycle) { return env.usec() - (env.cycle() - cycle) / usec; };
  // Released once the timer expires, at its deadline plus 2 us and within a sweep. The drain
  // is armed at the release plus the span plus 2 us and expires 2 us later, within a sweep.
  auto window = [&](unsigned job, uint64_t job_timer, unsigned job_span, bool to_xor) {
    uint64_t moved = completionCycle(env, job);
    if (to_xor) {
      moved = 0;
      for (const OpRecord& op : env.ops) {
        if (op.header.ctx >= kMemberBase && env.status_cycle.count(job) && op.cycle > env.status_cycle[job]) {
          moved = op.cycle;
          break;
        }
      }
    }
    if (moved == 0) {
      env.error("tag " + std::to_string(job) + " never moved on from its soft step");
      return uint64_t(0);
    }
    const uint64_t seen = usecAt(moved);
    const uint64_t earliest = job_timer + job_span + 6;
    const uint64_t latest = earliest + 2 * sweep_usec + 4;
    if (seen + 1 < earliest || seen > latest) {
      env.error("tag " + std::to_string(job) + " moved on at " + std::to_string(seen) + " us, drain span " +
                std::to_string(job_span) + " us after a timer due at " + std::to_string(job_timer) +
                " us gives " + std::to_string(earliest) + " to " + std::to_string(latest) + " us");
    }
    return moved;
  };

  reached &= env.late_soft_tag == tag && env.late_soft_deadline != 0 && lost == env.soft_fw.senses();
  reached &= expectCompletion(env, tag, stripe ? kOk : kUncorrectable, stripe ? kMethodXor : kAfterSoft);
  const uint64_t moved = window(tag, timer, span, stripe);
  // a job that ended too early leaves the late write still to come
  env.runUntil([&] { return env.usec() > env.late_soft_deadline + 1; }, 100000, "slot 0's decode deadline");
  if (env.late_soft_write_cycle == 0) {
    env.error("the late soft decode of codeword 0 never went out");
    reached = false;
  } else if (moved != 0 && moved <= env.late_soft_write_cycle) {
    env.error("tag " + std::to_string(tag) + (stripe ? " started XOR recovery" : " completed") + " at cycle " +
              std::to_string(moved) + ", before slot 0's decode wrote its buffer at cycle " +
              std::to_string(env.late_soft_write_cycle) + " in its deadline's microsecond " +
              std::to_string(env.late_soft_deadline));
  }

  // completion bound: time budget, OP_TIMEOUT, a decode timeout at the DEC_DEADLINE of the
  // last DATA_OUT, 1 us, then one drain span and 3 us, with two sweeps on top at this clock
  const uint64_t bound = accept_usec + env.options.config.time_budget + env.options.config.op_timeout + high + 2 + 1 +
                         span + 3 + 2 * sweep_usec;
  const uint64_t done = completionCycle(env, tag);
  if (done != 0 && usecAt(done) > bound) {
    env.error("tag " + std::to_string(tag) + " completed at " + std::to_string(usecAt(done)) + " us, bound " +
              std::to_string(bound) + " us");
  }

  // a second job once the hold has ended drains for the lowered DEC_DEADLINE
  unsigned second_span = 0;
  if (drain_case == kDrainAfter) {
    env.runUntil([&] { return env.model.drainSpan(env.usec()) == low; }, 1000000, "end of the hold");
    const unsigned before = lost;
    env.hard_fail_die[second_die] = 0x1;
    env.send(readRequest(second_tag, second_die, 41, 9, unsigned(seed % 4), 0x1));
    reached &= env.runUntil([&] { return lost == before + env.soft_fw.senses(); }, 1000000, "second job's DATA_OUTs");
    const uint64_t second_timer =
        env.usec() + usecDelta(unsigned(env.soft[second_tag].data_out_deadline), env.usecRaw());
    second_span = env.model.drainSpan(second_timer + 2);
    reached &= second_span == low;
    env.drain(1000000);
    reached &= expectCompletion(env, second_tag, kUncorrectable, kAfterSoft);
    window(second_tag, second_timer, second_span, false);
  }

  // counters of this path: one soft read per job, XOR only with a stripe, no stale or bad
  // sense packet, and a soft result that arrives during the drain is not stale
  const unsigned jobs = drain_case == kDrainAfter ? 2 : 1;
  const uint32_t soft_reads = counter(env, kCntSoft);
  const uint32_t recoveries = counter(env, kCntXor);
  const uint32_t stale_decode = counter(env, kCntStaleDecode);
  const uint32_t stale_sense = counter(env, kCntStaleSense);
  const uint32_t bad_sense = counter(env, kCntBadSense);
  if (soft_reads != jobs || recoveries != (stripe ? 1u : 0u) || stale_decode != 0 || stale_sense != 0 ||
      bad_sense != 0) {
    env.error("counters SOFT " + std::to_string(soft_reads) + " XOR " + std::to_string(recoveries) +
              " STALE_DECODE " + std::to_string(stale_decode) + " STALE_SENSE " + std::to_string(stale_sense) +
              " BAD_SENSE " + std::to_string(bad_sense) + ", expected " + std::to_string(jobs) + ", " +
              std::to_string(stripe ? 1 : 0) + ", 0, 0 and 0");
  }
  env.checkSoftCounters();
  std::string note = std::string(stripe ? "stripe" : "no stripe") + ", span " + std::to_string(span) +
                     " us, slot 0 deadline " + std::to_string(env.late_soft_deadline) + " us, timer " +
                     std::to_string(timer) + " us, moved on at " + std::to_string(moved ? usecAt(moved) : 0) + " us";
  if (drain_case == kDrainAfter) note += ", second span " + std::to_string(second_span) + " us";
  return softFinish(env, reached, note);
}

TestResult testDrainSpan(uint64_t seed) { return drainSpan(seed, kDrainLower); }
TestResult testDrainSpanTwice(uint64_t seed) { return drainSpan(seed, kDrainLowerTwice); }
TestResult testDrainSpanRaise(uint64_t seed) { return drainSpan(seed, kDrainRaise); }
TestResult testDrainSpanAfter(uint64_t seed) { return drainSpan(seed, kDrainAfter); }

TestResult testSenseRaceTimer(uint64_t seed) { return senseRace(seed, kRaceTimer); }
TestResult testSenseRaceAbort(uint64_t seed) { return senseRace(seed, kRaceAbort); }
TestResult testSenseRaceDeadline(uint64_t seed) { return senseRace(seed, kRaceDeadline); }

// SOFT_CFG.SENSES REWRITTEN WHILE SOFT JOBS WAIT AND START
// Sixteen jobs ask for more than the 8 slots while firmware rewrites SOFT_CFG.senses, in
// bursts of back-to-back writes between quiet spans. Every sense delta is 0, so all senses
// of a cell read alike and its bin is 0 or the job's count, and the LLR table gives every
// count an entry of its own. The harness fixes each job's count from its SENSEs and checks
// it against the values in force from the end of its hard ladder to its first SENSE.
TestResult testSoftSensesWrite(uint64_t seed) {
  TopEnv env(softOptions(seed));
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  const uint32_t soft_cfg = 0x00320000u;  // refinement off
  if (!softCommit(env, [&] {
        for (unsigned k = 0; k < kSenseDeltas; ++k) env.apbWrite(uint16_t(soft_reg::kSenseDelta + 4 * k), 0);
        for (unsigned page_type = 0; page_type < kPageTypes; ++page_type) {
          env.writeLlrTable(page_type, {{4, -3, -4, -5, -6, -7, 0, 0}});
        }
        env.apbWrite(soft_reg::kSoftCfg, soft_cfg | 3);
      })) {
    return softFinish(env, false, "firmware");
  }

  // ten jobs at once, six more within 30,000 cycles
  const unsigned jobs = 16, first_tag = 20;
  std::vector<uint64_t> send_cycle(jobs);
  std::vector<unsigned> masks(jobs);
  unsigned demand = 0;
  for (unsigned i = 0; i < jobs; ++i) {
    send_cycle[i] = i < 10 ? 0 : env.cycle() + env.rng() % 30000;
    masks[i] = 1u + unsigned(env.rng() % 15);
    demand += maskCount(masks[i]);
    env.hard_fail_die[2 + 7 * i] = 0xf;
  }

  // Writer: bursts of 4 to 40 writes between quiet spans of 200 to 2,500 cycles. Half of
  // the hard ladder ends, soft readouts and completions start a burst, so that writes meet
  // the grants that follow them and the first SENSEs after those, while other jobs keep
  // one count in force from their ladder end to their first SENSE.
  const unsigned cycle_values[] = {0, 1, 3, 5, 7};
  unsigned written_values = 0, next_value = 0, burst_left = 0, writes = 0;
  uint64_t next_write = env.cycle();
  unsigned sent = 0;
  std::vector<bool> ladder_ended(jobs, false);
  size_t completions_seen = env.completions.size();
  uint64_t decodes_seen = env.soft_decodes;
  const uint64_t limit = env.cycle() + 2500000;
  while (env.cycle() < limit && (sent < jobs || env.liveJobs() > 0 || env.pendingRequests() > 0)) {
    for (unsigned i = 0; i < jobs; ++i) {
      if (send_cycle[i] == ~0ULL || env.cycle() < send_cycle[i]) continue;
      env.send(readRequest(first_tag + i, 2 + 7 * i, 200 + i, 6, unsigned(env.rng() % 4), masks[i], true, 30000));
      send_cycle[i] = ~0ULL;
      ++sent;
    }
    bool event = env.completions.size() > completions_seen || env.soft_decodes > decodes_seen;
    for (unsigned i = 0; i < jobs; ++i) {
      const JobModel* j = env.model.job(first_tag + i);
      if (ladder_ended[i] || !j || j->ladder_end_cycle == 0) continue;
      ladder_ended[i] = true;
      event = true;
    }
    if (event && env.rng() % 2 == 0) {
      burst_left = std::max(burst_left, 20u + unsigned(env.rng() % 21));
      next_write = std::min(next_write, env.cycle());
    }
    completions_seen = env.completions.size();
    decodes_seen = env.soft_decodes;
    if (env.apbIdle() && env.cycle() >= next_write) {
      const unsigned value = env.rng() % 3 == 0 ? unsigned(env.rng() % 8) : cycle_values[next_value++ % 5];
      env.apbWrite(soft_reg::kSoftCfg, soft_cfg | value, [&env](bool slverr) {
        if (slverr) env.error("SOFT_CFG write refused");
      });
      written_values |= 1u << value;
      ++writes;
      if (burst_left == 0 && env.rng() % 2 == 0) burst_left = 4 + unsigned(env.rng() % 37);
      if (burst_left > 0) {
        --burst_left;
        next_write = env.cycle() + env.rng() % 4;
      } else {
        next_write = env.cycle() + 200 + env.rng() % 2301;
      }
    }
    env.tick();
  }
  env.drain(1000000);

  // each job: one completion, one count in every slot, every codeword read out
  unsigned ok = 0, counts = 0, open_windows = 0, waited = 0, waited_written = 0, written_late = 0;
  const uint64_t wait_span = 2000;
  const uint64_t late_span = 8;
  for (unsigned i = 0; i < jobs; ++i) {
    const unsigned tag = first_tag + i;
    const std::string who = "tag " + std::to_string(tag) + ": ";
    unsigned seen = 0;
    for (const Completion& c : env.completions) seen += c.tag == tag ? 1 : 0;
    if (seen != 1) env.error(who + std::to_string(seen) + " completions");
    const SoftStepRecord* record = nullptr;
    for (const SoftStepRecord& r : env.soft_steps) {
      if (r.completion.tag == tag) record = &r;
    }
    if (!record) {
      env.error(who + "completed without a soft step");
      continue;
    }
    const SoftTail& t = record->tail;
    const unsigned n = t.senses;
    if (t.senses_granted == 0 || n != t.senses_granted || !((t.senses_allowed >> n) & 1)) {
      env.error(who + std::to_string(n) + " SENSEs, grant of " + std::to_string(t.senses_granted) + ", allowed mask " +
                std::to_string(t.senses_allowed));
    }
    counts |= 1u << n;
    for (unsigned cw = 0; cw < 4; ++cw) {
      if (!((t.failing >> cw) & 1)) continue;
      const std::string slot = who + "codeword " + std::to_string(cw) + " ";
      if (t.data_outs[cw] != n || t.data_out_indices[cw] != (1u << n) - 1) {
        env.error(slot + std::to_string(t.data_outs[cw]) + " soft DATA_OUTs with indices mask " +
                  std::to_string(t.data_out_indices[cw]) + " in a step of " + std::to_string(n) + " SENSEs");
      }
      if (t.taken[cw] != n || t.packets[cw] != n) {
        env.error(slot + "took " + std::to_string(t.packets[cw]) + " good of " + std::to_string(t.taken[cw]) +
                  " packets, " + std::to_string(n) + " senses");
      }
      if (!((t.read_out >> cw) & 1) || !((t.soft_reported >> cw) & 1)) env.error(slot + "not read out and decoded");
    }
    if (t.bad_length) env.error(who + "bad sense packets for codewords " + std::to_string(t.bad_length));
    const bool passed = (t.soft_pass & t.failing) == t.failing;
    if (expectCompletion(env, tag, passed ? kOk : kUncorrectable, passed ? kMethodSoft : kAfterSoft) && passed) ++ok;

    // where the writes landed
    unsigned inside = 0;
    bool late = false;
    for (const auto& entry : env.senses_log) {
      inside += entry.first > t.window_start && entry.first < t.window_end ? 1 : 0;
      late |= entry.first < t.window_end && entry.first + late_span >= t.window_end;
    }
    open_windows += maskCount(t.senses_allowed) > 1 ? 1 : 0;
    if (t.window_end > t.window_start + wait_span) {
      ++waited;
      waited_written += inside ? 1 : 0;
    }
    written_late += late ? 1 : 0;
  }

  // no packet was lost, stale or bad
  if (env.lost_sense_packets || env.stale_sense_open || env.extra_count[kCntStaleSense] ||
      env.extra_count[kCntBadSense]) {
    env.error("harness saw lost, racing, stale or bad sense packets");
  }
  const uint32_t stale = counter(env, kCntStaleSense), bad = counter(env, kCntBadSense);
  if (stale || bad) env.error("STALE_SENSE " + std::to_string(stale) + ", BAD_SENSE " + std::to_string(bad));
  env.checkSoftCounters();
  if (env.slotsInUse() != 0) env.error(std::to_string(env.slotsInUse()) + " slots still held at the end");

  const unsigned required = (1u << 0) | (1u << 1) | (1u << 3) | (1u << 5) | (1u << 7);
  const bool reached = sent == jobs && demand > kSoftSlots && (written_values & required) == required &&
                       waited_written > 0 && written_late > 0;
  std::string used;
  for (unsigned k = 1; k <= 5; ++k) used += (counts >> k) & 1 ? " " + std::to_string(k) : "";
  return softFinish(env, reached,
                    std::to_string(writes) + " writes, " + std::to_string(demand) + " slots asked, " +
                        std::to_string(ok) + " of " + std::to_string(jobs) + " OK, counts" + used + ", " +
                        std::to_string(open_windows) + " jobs with more than one count allowed, " +
                        std::to_string(waited_written) + " of " + std::to_string(waited) +
                        " jobs over 2,000 cycles from ladder end to first SENSE written during it, " +
                        std::to_string(written_late) + " jobs written to in the last " +
                        std::to_string(late_span) + " cycles before a first SENSE");
}

TestRegistration r1("soft_one_cw", testSoftOne);
TestRegistration r2("soft_two_cw", testSoftTwo);
TestRegistration r3("soft_four_cw", testSoftFour);
TestRegistration r4("soft_slots", testSoftSlots);
TestRegistration r5("soft_op_timeout", testSoftOpTimeout);
TestRegistration r6("soft_bad_packets", testSoftBadPackets);
TestRegistration r7("soft_late_decode", testSoftLateInTime);
TestRegistration r8("soft_missed_deadline", testSoftMissedDeadline);
TestRegistration r9("soft_abort_wait", testSoftAbortWait);
TestRegistration r10("soft_abort_sense", testSoftAbortSense);
TestRegistration r11("soft_abort_readout", testSoftAbortReadout);
TestRegistration r12("soft_abort_refine", testSoftAbortRefine);
TestRegistration r13("soft_deadline_wait", testSoftDeadlineWait);
TestRegistration r14("soft_deadline_sense", testSoftDeadlineSense);
TestRegistration r15("soft_deadline_readout", testSoftDeadlineReadout);
TestRegistration r16("soft_deadline_refine", testSoftDeadlineRefine);
TestRegistration r17("soft_backpressure", testSoftBackpressure);
TestRegistration r18("soft_reset", testSoftReset);
TestRegistration r19("soft_ingress", testSoftIngressShort);
TestRegistration r20("soft_ingress_full", testSoftIngressFull);
TestRegistration r21("llr_bound", testLlrBound);
TestRegistration r22("soft_lost_senses", testSoftLostSenses);
TestRegistration r23("soft_refine_timeout", testSoftRefineTimeout);
TestRegistration r24("soft_refine_order", testSoftRefineOrder);
TestRegistration r25("soft_xor_axi", testSoftXorAxi);
TestRegistration r26("soft_sense_repeat", testSenseRepeat);
TestRegistration r27("soft_sense_lost_first", testSenseLostFirst);
TestRegistration r28("soft_sense_order", testSenseOrder);
TestRegistration r29("soft_sense_index_high", testSenseIndexHigh);
TestRegistration r30("soft_release_race", testSenseRaceTimer);
TestRegistration r31("soft_abort_sense_race", testSenseRaceAbort);
TestRegistration r32("soft_deadline_sense_race", testSenseRaceDeadline);
TestRegistration r33("soft_deadline_split_readout", testSenseSplitDeadline);
TestRegistration r34("soft_lost_second_slot", testSoftLostSecondSlot);
TestRegistration r35("soft_drain_span", testDrainSpan);
TestRegistration r36("soft_drain_span_twice", testDrainSpanTwice);
TestRegistration r37("soft_drain_span_raise", testDrainSpanRaise);
TestRegistration r38("soft_drain_span_after", testDrainSpanAfter);
TestRegistration r39("soft_abort_hard_end", testSoftAbortHardEnd);
TestRegistration r40("soft_senses_write", testSoftSensesWrite);
TestRegistration r41("soft_refine_slverr", testSoftRefineSlverr);

}  // namespace

}  // namespace rrm_dv
