#include <algorithm>
#include <map>

#include "../harness/soft_bench.h"
#include "top_tests.h"

namespace rrm_dv {

namespace {

// DECODER RESULTS FOR CONTEXTS THE BLOCK DOES NOT HAVE
// Each is dropped and counted in STALE_DECODE, and a read in flight is untouched.
TestResult testDecodeForeignContext(uint64_t seed) {
  TopEnv env(softOptions(seed, 2));
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  const uint32_t stale_before = counter(env, kCntStaleDecode);

  env.hard_fail_die[12] = 0x1;
  env.send(readRequest(3, 12, 40, 7, 1));
  env.run(40);
  const unsigned foreign[] = {272, 300, 400, 511};
  for (unsigned ctx : foreign) {
    DecodeReport report;
    report.ctx = ctx;
    report.step = 1;
    report.ones = 2000;
    env.injectReport(report);
  }
  env.drain(1000000);

  const uint32_t stale_after = counter(env, kCntStaleDecode);
  if (stale_after - stale_before != 4) {
    env.error("STALE_DECODE rose by " + std::to_string(stale_after - stale_before) + ", expected 4");
  }
  const bool completed = lastCompletion(env, 3) != nullptr;
  if (!completed) env.error("the read in flight never completed");
  return softFinish(env, completed, "");
}

TestRegistration r1("decode_foreign_context", testDecodeForeignContext);

// RESULTS AHEAD OF THEIR DATA_OUT STATUS
// Background hits on 120 taught keys, sent whenever a tag is free in bursts of 600 cycles,
// with up to 240 jobs live. Each burst starts on a nearly empty block, so the hits' first
// steps crowd m_op. Statuses return 2 to 20 cycles after their op and results 1 to 30
// cycles after the DATA_OUT status, except that a quarter of the DATA_OUTs report 1 to 8
// cycles after the DATA_OUT, mostly ahead of its status. Each result belongs to its job's
// current step and must be taken.
constexpr unsigned kEarlyFirstDie = 1;
constexpr unsigned kEarlyDies = 120;
constexpr unsigned kEarlyBlock = 600;
constexpr unsigned kEarlyLive = 240;
constexpr uint64_t kEarlyTraffic = 8000;
constexpr uint64_t kEarlyBurst = 600;
constexpr uint64_t kEarlyPause = 1000;
constexpr unsigned kEarlyQuiet = 4;

EnvOptions earlyDecodeOptions(uint64_t seed) {
  EnvOptions o = softOptions(seed, 8);
  o.config.time_budget = 300;
  o.config.dec_deadline = 228;
  o.op_stall = 0;
  o.req_gap = 0;
  o.opst_gap = 0;
  o.hdec_gap = 0;
  o.set_min = o.read_min = o.data_out_min = 2;
  o.set_max = o.read_max = o.data_out_max = 20;
  o.decode_after_status = true;
  o.decode_min = 1;
  o.decode_max = 30;
  o.decode_early = 25;
  o.decode_early_min = 1;
  o.decode_early_max = 8;
  return o;
}

// Ops of one job, counted by type
struct JobOps {
  unsigned set_offsets = 0;
  unsigned reads = 0;
  unsigned data_outs = 0;
  unsigned others = 0;
};

TestResult testDecodeBeforeStatus(uint64_t seed) {
  TopEnv env(earlyDecodeOptions(seed));
  if (!softBringUp(env)) return softFinish(env, false, "bring-up");
  const uint32_t stale_before = counter(env, kCntStaleDecode);

  // Every codeword decodes unless a test forces it to fail
  env.read_hook = [](const QlcAddress&, const LevelOffsets&, std::vector<uint64_t>& input, unsigned&) {
    std::fill(input.begin(), input.end(), 0);
  };

  // TEACHING
  // The first read fails, so table step 1 passes and its offsets go into the cache
  for (unsigned d = kEarlyFirstDie; d < kEarlyFirstDie + kEarlyDies; ++d) {
    env.hard_fail_count[d] = 1;
    env.send(readRequest(d, d, kEarlyBlock, 1, 0, 0x1, false));
  }
  env.drain(400000);
  unsigned taught = 0;
  for (unsigned d = kEarlyFirstDie; d < kEarlyFirstDie + kEarlyDies; ++d) {
    const Completion* c = lastCompletion(env, d);
    const bool ok = c && c->status == kOk && c->method == kMethodTable && c->table_step == 1;
    if (!ok) env.error("key of die " + std::to_string(d) + " was not taught by table step 1");
    taught += ok ? 1 : 0;
  }
  const size_t taught_completions = env.completions.size();
  const uint32_t stale_taught = counter(env, kCntStaleDecode);

  // BACKGROUND HITS
  std::map<unsigned, JobOps> job_ops;
  size_t ops_seen = env.ops.size();
  size_t completions_seen = env.completions.size();
  unsigned sent = 0, checked = 0, bad_completions = 0, extra_ops = 0;
  unsigned live_max = 0;
  auto free_tag = [&env]() {
    for (unsigned attempt = 0; attempt < 64; ++attempt) {
      const unsigned tag = unsigned(env.rng() % 256);
      if (!env.model.live(tag) && !env.tagQueued(tag)) return tag;
    }
    return 256u;
  };
  auto judge = [&](bool sending) {
    for (; ops_seen < env.ops.size(); ++ops_seen) {
      const OpHeader& h = env.ops[ops_seen].header;
      if (h.ctx >= 256) continue;
      JobOps& n = job_ops[h.ctx];
      if (h.type == kOpSetOffsets) {
        ++n.set_offsets;
      } else if (h.type == kOpRead) {
        ++n.reads;
      } else if (h.type == kOpDataOut) {
        ++n.data_outs;
      } else {
        ++n.others;
      }
    }
    for (; completions_seen < env.completions.size(); ++completions_seen) {
      const Completion& c = env.completions[completions_seen];
      const JobOps n = job_ops[c.tag];
      job_ops.erase(c.tag);
      ++checked;
      if (c.status != kOk || c.method != kMethodFirst || c.reads != 1 || !c.hit || c.pass != 0x1) {
        if (++bad_completions <= 8) {
          env.error("tag " + std::to_string(c.tag) + " completed " + statusName(c.status) + " method " +
                    std::to_string(c.method) + " read count " + std::to_string(c.reads) + " hit " +
                    std::to_string(c.hit) + " pass " + std::to_string(c.pass) +
                    ", expected OK at its first read with read count 1");
        }
      }
      if (n.set_offsets > 1 || n.reads != 1 || n.data_outs != 1 || n.others) {
        if (++extra_ops <= 8) {
          env.error("tag " + std::to_string(c.tag) + " sent " + std::to_string(n.set_offsets) + " SET_OFFSETS, " +
                    std::to_string(n.reads) + " READs, " + std::to_string(n.data_outs) + " DATA_OUTs and " +
                    std::to_string(n.others) + " other ops");
        }
      }
    }
    if (!sending) return;
    live_max = std::max(live_max, env.liveJobs());
    if (env.pendingRequests() < 4 && env.liveJobs() + env.pendingRequests() < kEarlyLive) {
      const unsigned tag = free_tag();
      if (tag < 256) {
        const unsigned die = kEarlyFirstDie + unsigned(env.rng() % kEarlyDies);
        env.send(readRequest(tag, die, kEarlyBlock, unsigned(env.rng() % 16), 0, 0x1, false));
        ++sent;
      }
    }
  };
  const unsigned early_taught = env.decodes_before_status;
  const uint64_t traffic_end = env.cycle() + kEarlyTraffic;
  unsigned bursts = 0;
  while (env.cycle() < traffic_end && env.errors() < 20) {
    ++bursts;
    const uint64_t burst_end = std::min(traffic_end, env.cycle() + kEarlyBurst);
    while (env.cycle() < burst_end && env.errors() < 20) {
      judge(true);
      env.tick();
    }
    const uint64_t pause_end = std::min(traffic_end, env.cycle() + kEarlyPause);
    while (env.cycle() < pause_end && env.pendingRequests() + env.liveJobs() > kEarlyQuiet && env.errors() < 20) {
      judge(false);
      env.tick();
    }
  }
  env.runUntil(
      [&] {
        judge(false);
        return env.pendingRequests() == 0 && env.model.jobs().empty();
      },
      400000, "every hit completed");
  judge(false);

  const uint32_t stale_after = counter(env, kCntStaleDecode);
  const unsigned early = env.decodes_before_status - early_taught;
  if (stale_after != stale_before) {
    env.error("STALE_DECODE rose by " + std::to_string(stale_after - stale_before) + " (" +
              std::to_string(stale_taught - stale_before) + " while teaching), expected 0");
  }
  if (checked != env.completions.size() - taught_completions) env.error("completions left unjudged");
  std::ostringstream note;
  note << taught << " keys taught, " << sent << " hits in " << bursts << " bursts, at most " << live_max
       << " live, " << early << " results taken ahead of their DATA_OUT status, " << bad_completions
       << " not OK at the first read, " << extra_ops << " with ops beyond their step, STALE_DECODE "
       << stale_after - stale_before;
  const bool scenario = taught == kEarlyDies && live_max >= kEarlyLive * 9 / 10 && early >= 100;
  return softFinish(env, scenario, note.str());
}

TestRegistration r2("decode_before_status", testDecodeBeforeStatus);

}  // namespace

}  // namespace rrm_dv
