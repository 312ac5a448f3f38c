#include <cstdio>
#include <map>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "top_tests.h"
#include "valley_bench.h"

namespace rrm_dv {

namespace {

// DIE-INVALIDATE AT A DATA_OUT OF THE ESTIMATE
struct DataOutCase {
  unsigned tag;
  unsigned die;
  bool at_repeat;     // the repeat's DATA_OUT, else that of the read at the estimate
  bool after_status;  // once the DATA_OUT's status is back and while its decodes are out
  bool passes;        // the repeat decodes
  unsigned decode_min, decode_max;
};

// One hard DATA_OUT of a job, with the offsets its die sensed
struct HardStep {
  size_t op = 0;  // index in env.ops
  unsigned step = 0;
  LevelOffsets offsets{};
};

std::string stepText(const std::vector<HardStep>& steps, const LevelOffsets& estimate, const TopEnv& env) {
  std::ostringstream text;
  for (const HardStep& s : steps) {
    text << " " << s.step << (samePageOffsets(env, 0, s.offsets, estimate) ? "e" : "");
  }
  return text.str();
}

// Every read fails on the decoder but the repeat of a passing case, and the flat error
// pattern leaves a degenerate fit. The die's DIE_CMD invalidate is written by the test,
// so that the op record can be read in the access's own cycle. Statuses come 200 cycles
// after their op, which leaves the access well inside the DATA_OUT.
TestResult testValleyRepeatInvalidateData(uint64_t seed) {
  EnvOptions o = valleyOptions(seed);
  o.config.step_budget = 1;
  o.op_stall = 0;
  o.set_min = o.set_max = 200;
  o.read_min = o.read_max = 200;
  o.data_out_min = o.data_out_max = 200;
  TopEnv env(o);
  if (!valleyBringUp(env)) return finish(env, false, "bring-up");
  if (!writeValleyConfig(env, 0x113)) env.error("VALLEY_CFG write refused");

  // decodes report before the DATA_OUT's status in some cases and after it in others
  const std::vector<DataOutCase> cases = {
      {0, 60, false, false, false, 20, 40},   {1, 61, true, false, false, 300, 320},
      {2, 62, false, false, true, 300, 320},  {3, 63, true, false, true, 20, 40},
      {4, 64, false, true, false, 300, 320},
  };
  std::vector<Landscape> landscapes;
  for (const DataOutCase& c : cases) {
    Landscape page = flatPage(c.die);
    page.floor = 30;  // decodes on its own, so the hook decides every pass
    landscapes.push_back(page);
  }
  installLandscapes(env, &landscapes);
  std::map<unsigned, std::vector<LevelOffsets>> sensed;  // die -> offsets of each hard DATA_OUT
  const auto page_hook = env.read_hook;
  env.read_hook = [&](const QlcAddress& a, const LevelOffsets& offsets, std::vector<uint64_t>& input,
                      unsigned& ones) {
    if (a.codeword == 0) sensed[a.die].push_back(offsets);
    page_hook(a, offsets, input, ones);
  };
  std::set<unsigned> passing;
  env.fail_decode_hook = [&](unsigned ctx) {
    const Ladder* l = frontLadder(env, ctx);
    return !(l && l->in_valley && l->repeat && passing.count(ctx));
  };

  bool scenario = true;
  std::ostringstream note;
  for (const DataOutCase& c : cases) {
    env.options.decode_min = c.decode_min;
    env.options.decode_max = c.decode_max;
    if (c.passes) passing.insert(c.tag);
    const size_t first_op = env.ops.size();
    const unsigned repeats_before = env.model.valley.repeats;
    const std::string name = "tag " + std::to_string(c.tag);

    // DATA_OUT of the step
    env.send(readRequest(c.tag, c.die, 1500 + c.die, 2, 0, 0x7));
    waitAccepted(env, c.tag);
    const auto at_step = [&] {
      const Ladder* l = frontLadder(env, c.tag);
      return l && l->in_valley && l->final_read && l->repeat == c.at_repeat && l->data_out_seen;
    };
    env.runUntil([&] { return at_step() || !env.model.live(c.tag); }, 3000000, "DATA_OUT to invalidate");
    int data_out = -1;
    for (size_t i = first_op; i < env.ops.size(); ++i) {
      if (env.ops[i].header.ctx == c.tag && env.ops[i].header.type == kOpDataOut) data_out = int(i);
    }
    if (c.after_status) {
      env.runUntil([&] { return data_out < 0 || env.ops[size_t(data_out)].status_cycle != 0 || !at_step(); }, 20000,
                   "status of the DATA_OUT");
    }

    // invalidate
    bool outstanding = false;
    bool decodes_out = false;
    env.apbWrite(reg::kDieCmd, c.die | (kDieInvalidate << 8), [&](bool slverr) {
      if (slverr) env.error("DIE_CMD invalidate of die " + std::to_string(c.die) + " refused");
      outstanding = data_out >= 0 && env.ops[size_t(data_out)].status_cycle == 0;
      decodes_out = at_step();
      env.dieInvalidated(c.die);
    });
    env.apbDrain();
    const bool met = decodes_out && (c.after_status ? !outstanding : outstanding);
    if (!met) {
      env.error(name + ": the invalidate did not meet the " + (c.at_repeat ? "repeat's" : "estimate's") +
                " DATA_OUT " + (c.after_status ? "after its status" : "while outstanding"));
    }
    env.drain(4000000);

    // hard steps of the job, one DATA_OUT of every codeword per READ
    std::vector<HardStep> steps;
    unsigned reads = 0;
    bool paired = true;
    for (size_t i = first_op; i < env.ops.size(); ++i) {
      const OpRecord& op = env.ops[i];
      if (op.header.ctx != c.tag) continue;
      if (op.header.type == kOpSense) break;
      if (op.header.type == kOpRead) {
        paired &= reads == steps.size();
        ++reads;
      }
      if (op.header.type != kOpDataOut) continue;
      paired &= reads == steps.size() + 1 && (op.decode_mask | op.syndrome_mask) == 0x7;
      steps.push_back({i, op.step, {}});
    }
    const std::vector<LevelOffsets>& die_offsets = sensed[c.die];
    paired &= reads == steps.size() && die_offsets.size() == steps.size();
    if (!paired) {
      env.error(name + ": " + std::to_string(reads) + " READs, " + std::to_string(steps.size()) + " DATA_OUTs and " +
                std::to_string(die_offsets.size()) + " sensed pages do not pair up");
    }
    for (size_t k = 0; k < steps.size() && k < die_offsets.size(); ++k) steps[k].offsets = die_offsets[k];

    // the run at the estimate: the tainted step, its re-read and the other read of the pair
    LevelOffsets estimate{};
    const bool have_estimate = estimateOf(env, c.tag, estimate);
    size_t run = 0;
    while (run < steps.size() && samePageOffsets(env, 0, steps[steps.size() - 1 - run].offsets, estimate)) ++run;
    const size_t expected_run = c.after_status ? 2 : 3;
    bool reread = c.after_status;
    if (!c.after_status && steps.size() >= 3) {
      const size_t position = steps.size() - (c.at_repeat ? 2 : 3);
      reread = run == expected_run && steps[position].op == size_t(data_out) &&
               steps[position + 1].step != steps[position].step;
    }
    std::set<unsigned> numbers;
    for (size_t k = steps.size() - std::min(run, steps.size()); k < steps.size(); ++k) numbers.insert(steps[k].step);
    const unsigned repeats = env.model.valley.repeats - repeats_before;
    if (!have_estimate || run != expected_run || !reread || numbers.size() != run || repeats != 1) {
      env.error(name + ": steps" + stepText(steps, estimate, env) + " (e at the estimate), " +
                std::to_string(repeats) + " repeats, expected " + std::to_string(expected_run) +
                " reads at the estimate" + (c.after_status ? "" : " with the tainted one read again"));
    }

    // completion
    const Completion* done = completionOf(env, c.tag);
    bool ended = false;
    if (done && c.passes) {
      ended = done->status == kOk && done->method == kMethodValley && done->pass == 0x7 && done->reads == reads;
    } else if (done && g_lean_build) {
      ended = done->status == kUncorrectable && done->method == kMethodValley && done->reads == reads;
    } else if (done) {
      const bool sensed_here = env.sense_offsets.count(c.tag) != 0;
      ended = (done->method == kMethodSoft || done->method == kMethodXor) && sensed_here &&
              samePageOffsets(env, 0, env.sense_offsets[c.tag], estimate);
    }
    if (!ended) {
      env.error(name + ": completed " + (done ? statusName(done->status) : "never") + " method " +
                std::to_string(done ? done->method : 9) + " reads " + std::to_string(done ? done->reads : 0) + " of " +
                std::to_string(reads));
    }
    scenario &= met && ended;
    std::ostringstream line;
    line << name << (c.at_repeat ? " repeat" : " estimate") << (c.after_status ? " after status" : "") << " "
         << (done ? statusName(done->status) : "none") << " method " << (done ? done->method : 9) << " steps"
         << stepText(steps, estimate, env);
    note << " " << line.str() << ";";
    if (g_verbose) std::printf("  %s\n", line.str().c_str());
  }
  return finish(env, scenario, std::to_string(cases.size()) + " invalidates;" + note.str(), 4000000);
}

TestRegistration r1("valley_repeat_invalidate_data", testValleyRepeatInvalidateData);

}  // namespace

}  // namespace rrm_dv
