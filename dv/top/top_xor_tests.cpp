#include <algorithm>
#include <cstdio>
#include <map>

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
    env.send(readRequest(i, die, 700 + i, 30 + i, i % 4));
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
  const Request first = readRequest(0, kStripes[0][0], 800, 12, 1);
  AxiMemory::Injection inject;
  inject.write = write;
  inject.first = first.buffer + 4608;
  inject.last = first.buffer + 2 * 4608 - 1;
  inject.resp = write ? kRespSlvErr : kRespDecErr;
  inject.count = 1;
  env.axi.injections.push_back(inject);
  for (unsigned i = 0; i < 3; ++i) env.send(readRequest(i, kStripes[i][0], 800 + i, 12, 1));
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
    env.send(readRequest(i, die, 900 + i, 40 + i, i % 4));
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
  env.send(readRequest(4, stripe[2], 321, 17, 3, 0xf, true, deadline ? 500 : 0));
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
  env.send(readRequest(9, stripe[1], 444, 21, 0));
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
  env.send(readRequest(1, 88, 10, 10, 0));
  env.send(readRequest(2, 90, 10, 10, 1));
  env.send(readRequest(3, kStripes[3][0], 10, 10, 2));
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
    env.send(readRequest(i, kStripes[i][3], 55, 5, i));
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
  env.send(readRequest(7, kStripes[0][1], 56, 6, 2));
  env.drain(3000000);
  const bool reached = mid && expectCompletion(env, 7, kOk, kMethodXor);
  env.checkSoftCounters();
  return softFinish(env, reached, "");
}

// A SLOW MEMBER AND THE JOB'S OWN DEADLINE
// One member's statuses are held, so that member ends late. A member runs to the job's own
// deadline, not to TIME_BUDGET. Held past TIME_BUDGET but released before the job's
// deadline, the member completes and the stripe rebuilds. Held past the job's deadline,
// the job completes DEADLINE, and only once the slow member has ended.
TestResult xorSlowMember(uint64_t seed, bool deadline_first) {
  EnvOptions o = softOptions(seed);
  o.config.op_timeout = 6000;
  o.config.time_budget = deadline_first ? 6000 : 300;
  TopEnv env(o);
  if (!softBringUp(env) || !loadStripes(env)) return softFinish(env, false, "bring-up");
  const std::vector<unsigned>& stripe = kStripes[unsigned(seed % 4)];
  const unsigned die = stripe[0];
  const unsigned slow = stripe[1 + unsigned(seed / 4 % 3)];
  const unsigned tag = 6;
  const unsigned budget = deadline_first ? 700 : 4000;
  failEverywhere(env, die, 0x1u << (seed % 4));
  env.hold_die_status.insert(slow);
  env.send(readRequest(tag, die, 520, 9, unsigned(seed % 4), 0xf, true, budget));

  // the slow member holds its die
  uint64_t member_op = 0;
  const bool held = env.runUntil(
      [&] {
        for (const OpRecord& op : env.ops) {
          if (op.header.ctx >= kMemberBase && op.header.die == slow) {
            member_op = op.cycle;
            return true;
          }
        }
        return false;
      },
      2000000, "the slow member's first op");
  const JobModel* j = env.model.job(tag);
  const uint64_t job_deadline = j ? j->deadline_usec : 0;
  const uint64_t member_usec = env.usec();
  const uint64_t release_usec = deadline_first ? job_deadline + 150 : member_usec + o.config.time_budget + 400;
  uint64_t deadline_cycle = 0;
  if (deadline_first) {
    env.runUntil([&] { return env.usec() > job_deadline || lastCompletion(env, tag); }, 20000000, "job deadline");
    deadline_cycle = env.cycle();
  }
  env.runUntil([&] { return env.usec() >= release_usec || lastCompletion(env, tag); }, 20000000, "release time");
  if (lastCompletion(env, tag)) env.error("job completed while its slow member held its die");
  const uint64_t release_cycle = env.cycle();
  env.hold_die_status.clear();
  env.drain(4000000);

  // the stripe ran when the deadline passed, or the member ended past TIME_BUDGET with
  // time left for the rebuild
  bool reached = held && j;
  if (deadline_first) {
    reached &= member_usec < job_deadline;
  } else {
    reached &= release_usec + 500 < job_deadline;
  }
  if (deadline_first) {
    reached &= expectCompletion(env, tag, kDeadline, kMethodXor);
    // no XOR burst starts once the sweep has found the deadline and the stop has gone
    // through the policy and the AXI register stages
    const uint64_t stop_slack = 600;
    for (const AxiMemory::Burst& b : env.axi.history) {
      if (((b.id >> 3) & 1) && b.cycle > deadline_cycle + stop_slack) {
        env.error(std::string("XOR ") + (b.write ? "write" : "read") + " burst at cycle " + std::to_string(b.cycle) +
                  ", the job's deadline passed at cycle " + std::to_string(deadline_cycle));
        break;
      }
    }
  } else {
    reached &= expectCompletion(env, tag, kOk, kMethodXor);
    if (env.xor_checked == 0) env.error("no rebuilt codeword was compared");
  }
  if (completionCycle(env, tag) <= release_cycle) env.error("job completed before its slow member was released");
  env.checkSoftCounters();
  char text[160];
  std::snprintf(text, sizeof text, "member die %u held from %llu us to %llu us, job deadline %llu us, TIME_BUDGET %u us",
                slow, static_cast<unsigned long long>(member_usec), static_cast<unsigned long long>(release_usec),
                static_cast<unsigned long long>(job_deadline), o.config.time_budget);
  return softFinish(env, reached, text);
}

TestResult testXorSlowMember(uint64_t seed) { return xorSlowMember(seed, false); }
TestResult testXorMemberDeadline(uint64_t seed) { return xorSlowMember(seed, true); }

// MEMBER LOOKUPS COUNT APART FROM HOST HITS AND MISSES
// Two host reads recover at table step 1 and leave entries: one on a member die for the
// stripe's page type, one on another member die for another page type. The rebuild then
// sees one member hit and two member misses, which the cache model predicts, and HIT and
// MISS show the host lookups alone.
TestResult testXorMemberLookups(uint64_t seed) {
  TopEnv env(softOptions(seed, 2));
  if (!softBringUp(env) || !loadStripes(env)) return softFinish(env, false, "bring-up");
  const std::vector<unsigned>& stripe = kStripes[unsigned(seed % 4)];
  const unsigned pt = unsigned(seed % 4);
  const unsigned block = 610;
  const unsigned wordline = 21;
  env.hard_fail_count[stripe[1]] = 1;
  env.send(readRequest(1, stripe[1], block, wordline, pt));
  env.drain(1000000);
  env.hard_fail_count[stripe[2]] = 1;
  env.send(readRequest(2, stripe[2], block, wordline, (pt + 1) % 4));
  env.drain(1000000);
  bool reached = expectCompletion(env, 1, kOk, kMethodTable) & expectCompletion(env, 2, kOk, kMethodTable);

  failEverywhere(env, stripe[0], 0x6);
  env.send(readRequest(3, stripe[0], block, wordline, pt));
  env.drain(3000000);
  reached &= expectCompletion(env, 3, kOk, kMethodXor);
  if (env.member_allocations != 3 || env.member_hits != 1 || env.member_lookups_open != 0) {
    env.error("cache model sees " + std::to_string(env.member_hits) + " hits of " +
              std::to_string(env.member_allocations) + " members, the case needs 1 of 3");
    reached = false;
  }
  const uint32_t host_hits = counter(env, kCntHit);
  const uint32_t host_misses = counter(env, kCntMiss);
  const uint32_t member_hits = counter(env, kCntMemberHit);
  const uint32_t member_misses = counter(env, kCntMemberMiss);
  if (host_hits != env.model.count[kCntHit] || host_misses != env.model.count[kCntMiss] || env.model.hit_or_miss_open) {
    env.error("HIT " + std::to_string(host_hits) + " MISS " + std::to_string(host_misses) + ", host lookups " +
              std::to_string(env.model.count[kCntHit]) + " hits " + std::to_string(env.model.count[kCntMiss]) + " misses");
  }
  if (member_hits != env.member_hits || member_misses != env.member_allocations - env.member_hits) {
    env.error("member HIT " + std::to_string(member_hits) + " MISS " + std::to_string(member_misses) + ", model " +
              std::to_string(env.member_hits) + " and " + std::to_string(env.member_allocations - env.member_hits));
  }
  env.checkSoftCounters();
  return softFinish(env, reached,
                    "host " + std::to_string(host_hits) + "/" + std::to_string(host_misses) + ", members " +
                        std::to_string(member_hits) + "/" + std::to_string(member_misses));
}

// MEMBERS SENT AFTER THE JOB'S DEADLINE
// A stripe of sixteen dies holds fifteen of the sixteen member contexts while its member
// statuses are held, so the stripe under test reads its members one at a time through the
// last context. Its first member is held too and let go close to the job's deadline, so
// that the next member is sent around the time the deadline passes. A member sent after the
// deadline is accepted and ends at the deadline sweep, the job completes DEADLINE with
// method 5 once every member has ended, and no XOR burst starts once the stop has gone
// through. The window between the deadline and the stop depends on where the deadline sweep
// stands when the deadline passes, and can be a few cycles wide. The test runs the case
// again with the release and the budget moved until a member falls into it.
TestResult lateMemberRound(uint64_t seed, int64_t offset, unsigned budget, unsigned& late) {
  EnvOptions o = softOptions(seed);
  o.config.op_timeout = 3000;
  // fixed op, decode and memory timing, so that a member context frees at a steady time
  o.set_min = o.set_max = 10;
  o.read_min = o.read_max = 40;
  o.data_out_min = o.data_out_max = 20;
  o.decode_min = o.decode_max = 40;
  o.opst_gap = 0;
  o.hdec_gap = 0;
  o.axi_stall = 0;
  TopEnv env(o);
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  std::vector<unsigned> wide;
  for (unsigned d = 64; d < 80; ++d) wide.push_back(d);
  const bool stripes = softCommit(env, [&env, &wide] {
    for (unsigned g = 0; g < kStripes.size(); ++g) env.writeStripe(g, kStripes[g]);
    env.writeStripe(5, wide);
  });
  if (!stripes) return softFinish(env, false, "commit");

  // the wide stripe holds fifteen member contexts
  const unsigned wide_tag = 1;
  failEverywhere(env, wide[0], 0x1);
  for (unsigned i = 1; i < wide.size(); ++i) env.hold_die_status.insert(wide[i]);
  env.send(readRequest(wide_tag, wide[0], 300, 12, 1));
  bool reached = env.runUntil([&] { return env.member_allocations >= 15; }, 2000000, "wide stripe's members");

  // the job under test reads its first member, which is held
  const std::vector<unsigned>& stripe = kStripes[unsigned(seed % 4)];
  const unsigned tag = 2;
  failEverywhere(env, stripe[0], 0x1u << (seed % 4));
  for (unsigned i = 1; i < stripe.size(); ++i) env.hold_die_status.insert(stripe[i]);
  env.send(readRequest(tag, stripe[0], 310, 14, unsigned(seed % 4), 0xf, true, budget));
  reached &= env.runUntil([&] { return env.member_allocations >= 16; }, 2000000, "first member of the job under test");
  const JobModel* job = env.model.job(tag);
  if (!reached || !job) return softFinish(env, false, "job under test not in XOR recovery");
  const uint64_t deadline = job->deadline_usec;
  const uint64_t usec = env.model.config.usec_div;
  const uint64_t expected_pass = env.cycle() + (deadline + 1 - env.usec()) * usec;
  const uint64_t release = uint64_t(std::max<int64_t>(int64_t(env.cycle()), int64_t(expected_pass) + offset));
  uint64_t passed = 0;  // first cycle with the deadline passed
  auto watch = [&] {
    if (!passed && env.usec() > deadline) passed = env.cycle();
  };
  env.runUntil([&] { watch(); return env.cycle() >= release; }, 1000000, "release time");
  if (lastCompletion(env, tag)) env.error("job completed while its first member held its die");
  for (unsigned i = 1; i < stripe.size(); ++i) env.hold_die_status.erase(stripe[i]);
  env.runUntil([&] { watch(); return passed != 0 && !env.model.job(tag); }, 3000000, "job under test completes");
  env.send(softAbort(wide_tag));
  env.hold_die_status.clear();
  env.drain(3000000);

  reached &= expectCompletion(env, wide_tag, kAborted, kAfterSoft);
  reached &= expectCompletion(env, tag, kDeadline, kMethodXor);

  // members of the job under test, by their first op
  std::map<unsigned, uint64_t> first_op;
  std::map<unsigned, uint64_t> last_read;
  for (const OpRecord& op : env.ops) {
    const unsigned d = op.header.die;
    if (op.header.ctx < kMemberBase || d == stripe[0] || std::find(stripe.begin(), stripe.end(), d) == stripe.end()) {
      continue;
    }
    if (!first_op.count(d)) first_op[d] = op.cycle;
    if (op.header.type == kOpRead) last_read[d] = op.cycle;
  }
  // The member's first op follows its intake within the first-op bound. A member sent after
  // the deadline starts no step once the sweep, one context per cycle, has visited it.
  const uint64_t first_op_bound = 16;
  const uint64_t sweep = 272 + 64;
  late = 0;
  for (const auto& entry : first_op) {
    if (entry.second <= passed + first_op_bound) continue;
    ++late;
    if (last_read[entry.first] > entry.second + sweep) {
      env.error("member on die " + std::to_string(entry.first) + " sent after the deadline at cycle " +
                std::to_string(entry.second) + " made a READ at cycle " + std::to_string(last_read[entry.first]));
    }
  }
  const uint64_t stop_slack = 600;
  for (const AxiMemory::Burst& b : env.axi.history) {
    if (((b.id >> 3) & 1) && b.cycle > passed + stop_slack && b.cycle < completionCycle(env, tag)) {
      env.error(std::string("XOR ") + (b.write ? "write" : "read") + " burst at cycle " + std::to_string(b.cycle) +
                ", the deadline passed at cycle " + std::to_string(passed));
      break;
    }
  }
  env.checkSoftCounters();
  char text[160];
  std::snprintf(text, sizeof text, "first member let go %lld cycles from the deadline, %zu members sent, %u after it",
                static_cast<long long>(int64_t(release) - int64_t(passed)), first_op.size(), late);
  return softFinish(env, reached, text);
}

// A member context is free again about 300 cycles after its member's statuses go. A budget
// one microsecond longer moves the deadline 32 cycles against the 272-cycle sweep.
TestResult testXorLateMember(uint64_t seed) {
  TestResult total;
  total.pass = true;
  unsigned late = 0;
  for (unsigned round = 0; round < 18 && late == 0 && total.pass; ++round) {
    const int64_t offset = -300 + int64_t(seed % 4) * 10 + int64_t(round / 9) * 40;
    const unsigned budget = 150 + unsigned(seed + round) % 9;
    const TestResult r = lateMemberRound(seed + round, offset, budget, late);
    total.pass = r.pass;
    total.cycles += r.cycles;
    total.note = "round " + std::to_string(round + 1) + ": " + r.note;
  }
  if (late == 0) {
    total.pass = false;
    total.note += ", no member was sent after the deadline";
  }
  return total;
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
TestRegistration r10("xor_slow_member", testXorSlowMember);
TestRegistration r11("xor_member_deadline", testXorMemberDeadline);
TestRegistration r12("xor_member_lookups", testXorMemberLookups);
TestRegistration r13("xor_late_member", testXorLateMember);

}  // namespace

}  // namespace rrm_dv
