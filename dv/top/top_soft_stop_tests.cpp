#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "../harness/soft_bench.h"
#include "top_tests.h"

namespace rrm_dv {

namespace {

// FIRMWARE OF THE STOP TESTS
// Refinement off, SOFT_CFG.senses as asked, and LLR tables computed for that many senses at
// table step 1, where the ladder of a one-step budget leaves the die.
bool stopFirmware(TopEnv& env, unsigned senses, const std::vector<std::vector<unsigned>>& stripes) {
  return softCommit(env, [&] {
    const std::vector<int> deltas = senseDeltas(senses);
    for (unsigned k = 0; k < senses; ++k) {
      env.apbWrite(uint16_t(soft_reg::kSenseDelta + 4 * k), uint32_t(deltas[k]) & 0x7f);
    }
    for (unsigned page_type = 0; page_type < kPageTypes; ++page_type) {
      QlcAddress reference;
      reference.die = 127;
      reference.block = 16383;
      reference.page_type = page_type;
      env.writeLlrTable(page_type, llrTable(env.channel, reference, retryStep(0), senses));
    }
    for (unsigned group = 0; group < stripes.size(); ++group) env.writeStripe(group, stripes[group]);
    env.apbWrite(soft_reg::kSoftCfg, 0x00320000u | senses);
  });
}

// Index in env.ops of the job's n-th op of a type from its first SENSE on, -1 while none
long softOp(const TopEnv& env, unsigned tag, unsigned type, unsigned n) {
  bool soft = false;
  unsigned seen = 0;
  for (size_t i = 0; i < env.ops.size(); ++i) {
    const OpHeader& h = env.ops[i].header;
    if (h.ctx != tag) continue;
    soft |= h.type == kOpSense;
    if (!soft || h.type != type) continue;
    if (seen++ == n) return long(i);
  }
  return -1;
}

bool firstSense(TopEnv& env, unsigned tag) {
  return env.runUntil([&] { return softOp(env, tag, kOpSense, 0) >= 0 || lastCompletion(env, tag); }, 1000000,
                      "first SENSE") &&
         !lastCompletion(env, tag);
}

// Holds the status of the job's n-th soft op of a type, writes DIE_CMD invalidate for its die
// once `ready` holds, and lets the status go. Returns whether the op was still outstanding
// when the write completed.
bool invalidateAt(TopEnv& env, unsigned tag, unsigned die, unsigned type, unsigned n,
                  const std::function<bool()>& ready = nullptr) {
  long index = -1;
  const bool seen = env.runUntil(
      [&] {
        index = softOp(env, tag, type, n);
        return index >= 0 || lastCompletion(env, tag);
      },
      1000000, "op to invalidate");
  if (!seen || index < 0) return false;
  env.hold_die_status.insert(die);
  if (ready) env.runUntil(ready, 100000, "invalidate point");
  env.invalidateDie(die);
  env.apbDrain();
  const bool outstanding = env.ops[size_t(index)].status_cycle == 0;
  env.run(200);
  env.hold_die_status.erase(die);
  return outstanding;
}

const SoftStepRecord* stepRecord(const TopEnv& env, unsigned tag) {
  const SoftStepRecord* found = nullptr;
  for (const SoftStepRecord& r : env.soft_steps) {
    if (r.completion.tag == tag) found = &r;
  }
  return found;
}

// A move of a job past the end of its soft die step, in usec_count terms. A drain ends at
// the stop plus the span plus 4 us and is found by the context sweep. Without a drain the
// job moves on at once, and the same allowance of two sweeps and 4 us is given.
bool checkMove(TopEnv& env, unsigned tag, const std::string& what, uint64_t moved_cycle, uint64_t stop_usec,
               unsigned span, bool drain) {
  const uint64_t usec = env.model.config.usec_div;
  const uint64_t sweep_usec = (272 + usec - 1) / usec;
  const uint64_t seen = env.usec() - (env.cycle() - moved_cycle) / usec;
  const uint64_t earliest = drain ? stop_usec + span + 4 : stop_usec;
  const uint64_t latest = earliest + 2 * sweep_usec + 4;
  if (seen + 1 < earliest || seen > latest) {
    env.error("tag " + std::to_string(tag) + " " + what + " at " + std::to_string(seen) + " us, its soft die step ended at " +
              std::to_string(stop_usec) + " us" + (drain ? " with a drain span of " + std::to_string(span) + " us" : "") +
              ", expected " + std::to_string(earliest) + " to " + std::to_string(latest) + " us");
    return false;
  }
  return true;
}

// SOFT STEP MET BY A DIE-INVALIDATE
// One read per phase, its hard ladder failing at a one-step budget with codewords 0 and 1,
// two senses and soft decodes that pass. DIE_CMD invalidate meets the first SENSE, the soft
// DATA_OUT of codeword 0 at sense 0, the second SENSE, or the DATA_OUT of codeword 0 at sense
// 1 once its slot has both senses and is read out, with that decode slowed past the stop.
// The slots are released, a drain follows where a DATA_OUT went out, and the step runs again
// at the same offsets under a new step number, beginning with a SET_OFFSETS. The job then
// completes OK by soft read. Odd seeds give every die a stripe group, which must not start
// XOR recovery.
enum TaintPhase { kTaintFirstSense, kTaintFirstDataOut, kTaintSecondSense, kTaintReadout, kTaintPhases };

TestResult testSoftInvalidate(uint64_t seed) {
  TopEnv env(softOptions(seed, 1));
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  const bool stripe = (seed & 1) != 0;
  const unsigned first_die = 40 + unsigned(seed % 4);
  std::vector<std::vector<unsigned>> stripes;
  if (stripe) {
    for (unsigned p = 0; p < kTaintPhases; ++p) stripes.push_back({first_die + p, first_die + p + 16, first_die + p + 32});
  }
  if (!stopFirmware(env, 2, stripes)) return softFinish(env, false, "firmware");

  const char* const names[] = {"first SENSE", "DATA_OUT at sense 0", "second SENSE", "DATA_OUT at sense 1"};
  const unsigned decode_min = env.options.decode_min, decode_max = env.options.decode_max;
  unsigned reached = 0, moved = 0;
  std::string note;
  for (unsigned phase = 0; phase < kTaintPhases; ++phase) {
    const unsigned tag = 20 + phase, die = first_die + phase;
    env.hard_fail_die[die] = 0x3;
    env.send(readRequest(tag, die, 300 + phase, 11, unsigned(env.rng() % 4)));
    if (!firstSense(env, tag)) {
      env.error("tag " + std::to_string(tag) + " reached no soft step");
      continue;
    }
    bool outstanding = false;
    switch (phase) {
      case kTaintFirstSense:
        outstanding = invalidateAt(env, tag, die, kOpSense, 0);
        break;
      case kTaintFirstDataOut:
        outstanding = invalidateAt(env, tag, die, kOpDataOut, 0);
        break;
      case kTaintSecondSense:
        outstanding = invalidateAt(env, tag, die, kOpSense, 1);
        break;
      default: {
        // slot 0 has both senses and its readout has begun, its decode answering late
        env.options.decode_min = env.options.decode_max = 1500;
        const uint64_t beats = env.llr_beats;
        outstanding = invalidateAt(env, tag, die, kOpDataOut, 2, [&] {
          auto it = env.soft.find(tag);
          return it != env.soft.end() && it->second.packets[0] == 2 && env.llr_beats > beats;
        });
        break;
      }
    }
    env.drain(2000000);
    env.options.decode_min = decode_min;
    env.options.decode_max = decode_max;

    const bool ok = expectCompletion(env, tag, kOk, kMethodSoft);
    const SoftStepRecord* record = stepRecord(env, tag);
    if (const Completion* c = lastCompletion(env, tag)) {
      note += std::string(phase ? ", " : "") + names[phase] + " " + statusName(c->status) + " method " +
              std::to_string(c->method) + " reads " + std::to_string(c->reads);
    }
    if (!outstanding || !record || record->tail.repeats == 0) {
      env.error("tag " + std::to_string(tag) + ": invalidate at the " + names[phase] +
                (outstanding ? "" : " found the op no longer outstanding") +
                (record && record->tail.repeats == 0 ? ", and the soft step never repeated" : ""));
      continue;
    }
    ++reached;
    const SoftTail& t = record->tail;
    if (ok && checkMove(env, tag, "repeated its soft step", t.repeat_cycle, t.stop_usec, t.stop_span,
                        phase != kTaintFirstSense)) {
      ++moved;
    }
  }

  // one soft read per job, no XOR recovery, and no result of a discarded step is stale
  const uint32_t soft_reads = counter(env, kCntSoft);
  const uint32_t recoveries = counter(env, kCntXor);
  const uint32_t stale_decode = counter(env, kCntStaleDecode);
  if (soft_reads != kTaintPhases || recoveries != 0 || stale_decode != 0) {
    env.error("counters SOFT " + std::to_string(soft_reads) + " XOR " + std::to_string(recoveries) + " STALE_DECODE " +
              std::to_string(stale_decode) + ", expected " + std::to_string(kTaintPhases) + ", 0 and 0");
  }
  env.checkSoftCounters();
  if (env.slotsInUse() != 0) env.error(std::to_string(env.slotsInUse()) + " slots still held at the end");
  return softFinish(env, reached == kTaintPhases && moved == kTaintPhases,
                    std::string(stripe ? "stripe" : "no stripe") + ", " + note);
}

// SOFT STEP ENDED BY AN OP ERROR, AN OP TIMEOUT OR A DIE-INVALIDATE WITH A DECODE IN FLIGHT
// Codewords 0 and 2 fail their hard ladder at a one-step budget, one sense. The SENSE
// returns OK, the soft DATA_OUT of codeword 0 sends its sense packet and its slot is read
// out at once, and the soft decoder answers 1,500 cycles after the readout. The channel
// then ends that DATA_OUT about 800 cycles after it: a failure status, no status under a
// 30 us OP_TIMEOUT, or an OK status after DIE_CMD invalidate. The DATA_OUT of codeword 2
// never goes out. The step must drain before the job completes OP_ERROR or OP_TIMEOUT, or
// repeats and completes OK by soft read. A failure on the SENSE, with no DATA_OUT sent,
// completes at once. Odd seeds give every die a stripe group.
enum StopCase { kStopError, kStopTimeout, kStopTaint, kStopSense, kStopCases };

TestResult testSoftErrorDrain(uint64_t seed) {
  EnvOptions o = softOptions(seed, 1);
  o.llr_stall = 0;
  TopEnv env(o);
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  const bool stripe = (seed & 1) != 0;
  const unsigned first_die = 50 + unsigned(seed % 4);
  std::vector<std::vector<unsigned>> stripes;
  if (stripe) {
    for (unsigned c = 0; c < kStopCases; ++c) stripes.push_back({first_die + c, first_die + c + 16, first_die + c + 32});
  }
  if (!stopFirmware(env, 1, stripes)) return softFinish(env, false, "firmware");

  const char* const names[] = {"op error", "op timeout", "die-invalidate", "error on the SENSE"};
  const unsigned expected[] = {kOpError, kOpTimeout, kOk, kOpError};
  const unsigned op_timeout = env.model.config.op_timeout;
  const unsigned decode_min = env.options.decode_min, decode_max = env.options.decode_max;
  unsigned reached = 0, timed = 0;
  std::string note;
  for (unsigned c = 0; c < kStopCases; ++c) {
    const unsigned tag = 30 + c, die = first_die + c;
    if (c == kStopTimeout) {
      env.apbWrite(reg::kOpTimeout, 30);
      env.apbDrain();
    }
    ForcedFault fault;
    fault.die = die;
    fault.fault = c == kStopTimeout ? 2 : 5;
    if (c == kStopSense) {
      fault.type = kOpSense;
      env.forced_faults.push_back(fault);
    }
    env.hard_fail_die[die] = 0x5;
    env.send(readRequest(tag, die, 400 + c, 13, unsigned(env.rng() % 4), 0x5));
    if (!firstSense(env, tag)) {
      env.error("tag " + std::to_string(tag) + " reached no soft step");
      continue;
    }
    env.options.decode_min = env.options.decode_max = 1500;
    const uint64_t beats = env.llr_beats;
    auto read_out = [&] {
      auto it = env.soft.find(tag);
      return it != env.soft.end() && it->second.packets[0] == 1 && env.llr_beats > beats;
    };
    bool scenario = true;
    if (c == kStopError || c == kStopTimeout) {
      // the DATA_OUT of codeword 0 is the next one on the die
      fault.type = kOpDataOut;
      fault.send_data = true;
      fault.status_delay = 600;
      env.forced_faults.push_back(fault);
    } else if (c == kStopTaint) {
      scenario = invalidateAt(env, tag, die, kOpDataOut, 0, read_out);
    }
    env.drain(2000000);
    env.options.decode_min = decode_min;
    env.options.decode_max = decode_max;
    if (c == kStopTimeout) {
      env.apbWrite(reg::kOpTimeout, op_timeout);
      env.apbDrain();
    }

    const bool done = expectCompletion(env, tag, expected[c], kMethodSoft);
    const SoftStepRecord* record = stepRecord(env, tag);
    if (const Completion* completion = lastCompletion(env, tag)) {
      note += std::string(c ? ", " : "") + names[c] + " " + statusName(completion->status) + " method " +
              std::to_string(completion->method) + " reads " + std::to_string(completion->reads);
    }
    if (!record) {
      env.error("tag " + std::to_string(tag) + " completed without a soft step");
      continue;
    }
    const SoftTail& t = record->tail;
    unsigned data_outs = 0;
    for (unsigned cw = 0; cw < 4; ++cw) data_outs += t.data_outs[cw];
    if (c == kStopTaint) {
      scenario &= t.repeats == 1;
    } else {
      scenario &= t.stop != SoftStop::kNone && data_outs == (c == kStopSense ? 0u : 1u) &&
                  (c == kStopSense || (t.read_out & 1) != 0);
    }
    if (!scenario) {
      env.error("tag " + std::to_string(tag) + ": the " + names[c] + " did not meet the step as planned");
      continue;
    }
    ++reached;
    const uint64_t moved = c == kStopTaint ? t.repeat_cycle : record->cycle;
    const std::string what = c == kStopTaint ? "repeated its soft step" : "completed";
    if (done && checkMove(env, tag, what, moved, t.stop_usec, t.stop_span, c != kStopSense)) ++timed;
  }

  const uint32_t stale_decode = counter(env, kCntStaleDecode);
  if (stale_decode != 0) env.error("STALE_DECODE reads " + std::to_string(stale_decode) + ", expected 0");
  env.checkSoftCounters();
  if (env.slotsInUse() != 0) env.error(std::to_string(env.slotsInUse()) + " slots still held at the end");
  return softFinish(env, reached == kStopCases && timed == kStopCases,
                    std::string(stripe ? "stripe" : "no stripe") + ", " + note);
}

// READ COUNT OF A SOFT STEP WHOSE LAST STATUS NEVER RETURNS
// The hard ladder fails its first read and table step 1, one sense, OP_TIMEOUT 600 us and no
// stripe group. The channel sends the sense packet of the soft DATA_OUT and never its status,
// and the soft decode fails. The soft die step sent ops, so it counts in the read count.
TestResult testSoftReadCountLostStatus(uint64_t seed) {
  EnvOptions o = softOptions(seed, 1);
  o.config.op_timeout = 600;
  TopEnv env(o);
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  if (!stopFirmware(env, 1, {})) return softFinish(env, false, "firmware");
  const unsigned tag = 9, die = 60 + unsigned(seed % 8);
  const unsigned mask = 1u << (seed % 4);
  env.hard_fail_die[die] = mask;
  env.soft_fail_die[die] = mask;
  env.send(readRequest(tag, die, 500, 17, unsigned(env.rng() % 4), 0xf));
  bool reached = firstSense(env, tag);
  ForcedFault fault;
  fault.die = die;
  fault.type = kOpDataOut;
  fault.fault = 2;
  fault.send_data = true;
  env.forced_faults.push_back(fault);
  env.drain(3000000);
  reached &= expectCompletion(env, tag, kUncorrectable, kMethodXor);
  const SoftStepRecord* record = stepRecord(env, tag);
  reached &= record && record->tail.read_out == mask && record->tail.soft_reported == mask;
  env.checkSoftCounters();
  return softFinish(env, reached,
                    record ? "read count " + std::to_string(record->completion.reads) : std::string("no soft step"));
}

TestRegistration r1("soft_invalidate", testSoftInvalidate);
TestRegistration r2("soft_error_drain", testSoftErrorDrain);
TestRegistration r3("soft_read_count_lost_status", testSoftReadCountLostStatus);

}  // namespace

}  // namespace rrm_dv
