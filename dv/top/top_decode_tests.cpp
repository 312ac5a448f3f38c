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
  env.send(softRead(3, 12, 40, 7, 1));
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

}  // namespace

}  // namespace rrm_dv
