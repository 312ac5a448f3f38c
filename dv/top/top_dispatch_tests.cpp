#include "../harness/plane_bench.h"
#include "top_tests.h"

namespace rrm_dv {

namespace {

// THE DISPATCHER MODEL'S RANDOM TRAFFIC
// Its packets on the stripes of a few dies, so that groups meet each other, single reads,
// aborts, duplicate tags and packets that end at their gap, each checked by the harness's
// reference model of packets and groups.
constexpr double kStripeRetention[] = {0.0, 0.7, 1.5, 3.0, 1.5, 0.7, 40.0};
constexpr unsigned kStripeSettings = 7;

struct PlaneTraffic {
  unsigned reads = 400;
  unsigned dies = 16;
  unsigned stripes = 7;
  unsigned send_percent = 10;
};

void planeTraffic(TopEnv& env, PacketDispatcher& dispatcher, const PlaneTraffic& t) {
  while (dispatcher.reads < t.reads && env.errors() < 20) {
    if (env.pendingRequests() < 4 && env.rng() % 100 < t.send_percent) dispatcher.send();
    env.tick();
  }
}

// The gap of a run comes from its seed: the reset value, the smallest gaps and a long one
unsigned gapOf(uint64_t seed) {
  static const unsigned gaps[] = {16, 1, 0, 3, 40};
  return gaps[seed % 5];
}

TestResult dispatchRandom(uint64_t seed, bool independent, const FaultRates& faults) {
  EnvOptions o = planeOptions(seed, independent, gapOf(seed));
  o.faults = faults;
  TopEnv env(o);
  usePlaneChannel(env, seed);
  if (!planeBringUp(env)) return planeFinish(env, false, "bring-up");
  PlaneTraffic t;
  ageStripes(env, t.dies, 0, t.stripes, kStripeRetention, kStripeSettings);
  PacketMix mix;
  mix.dies = t.dies;
  mix.stripes = t.stripes;
  PacketDispatcher dispatcher(env, mix);
  planeTraffic(env, dispatcher, t);
  env.drain(3000000);

  unsigned ok = 0;
  for (const Completion& c : env.completions) ok += c.status == kOk ? 1 : 0;
  bool scenario = ok > 100 && dispatcher.packets > 100;
  if (independent) scenario &= env.plane_ops >= 20 && env.model.plane_singles >= 10;
  if (!independent) scenario &= env.plane_ops == 0 && env.model.groups_opened == 0;
  std::ostringstream note;
  note << "gap " << gapOf(seed) << ", " << dispatcher.packets << " packets, " << ok << " OK, " << groupNote(env);
  const unsigned injected = env.timeouts_injected + env.corrupt_injected + env.late_statuses + env.errors_injected;
  if (injected) {
    note << ", " << env.timeouts_injected << " timeouts, " << env.corrupt_injected << " corrupt, "
         << env.late_statuses << " late, " << env.errors_injected << " errors";
  }
  return planeFinish(env, scenario, note.str(), 3000000);
}

TestResult testDispatchRandom(uint64_t seed) { return dispatchRandom(seed, true, FaultRates()); }

// The same traffic with PLANE_CFG.independent clear: s_req_tlast is ignored and every read
// runs singly, with one set of offsets per die
TestResult testDispatchWide(uint64_t seed) { return dispatchRandom(seed, false, FaultRates()); }

// Four times the test plan's fault rates, so that group steps meet op errors, timeouts and
// corrupt or late statuses
TestResult testDispatchFaults(uint64_t seed) {
  FaultRates f;
  f.stall = 8000;
  f.timeout = 2000;
  f.corrupt = 2000;
  f.late = 2000;
  f.error = 2000;
  f.decode_late = 2000;
  return dispatchRandom(seed, true, f);
}

TestRegistration dispatch_random_registration("dispatch_random", testDispatchRandom);
TestRegistration dispatch_wide_registration("dispatch_wide", testDispatchWide);
TestRegistration dispatch_faults_registration("dispatch_faults", testDispatchFaults);

}  // namespace

}  // namespace rrm_dv
