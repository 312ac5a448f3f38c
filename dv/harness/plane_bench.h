#pragma once

#include <cstdint>
#include <sstream>
#include <string>

#include "../top/top_tests.h"
#include "directed_bench.h"
#include "dispatcher.h"
#include "top_env.h"

namespace rrm_dv {

// Common set-up of the multi-plane tests, at 32 cycles per microsecond. PLANE_CFG goes in
// with the scalars at bring-up, and every bank loaded carries the PLANE_READ template.
inline EnvOptions planeOptions(uint64_t seed, bool independent = true, unsigned gap = 16) {
  EnvOptions o = baseOptions(seed);
  o.config.plane_cfg = (independent ? reg::kPlaneIndependent : 0u) | ((gap & 0xffu) << reg::kPlaneGapLsb);
  o.plane_template = true;
  return o;
}

// The channel of the run with the per-plane shift of the test plan
inline void usePlaneChannel(TopEnv& env, uint64_t seed) {
  QlcSettings settings = env.channel.settings();
  settings.seed = seed;
  settings.plane_variation = kPlaneVariation;
  env.channel = QlcChannel(settings);
}

// Reset, firmware, and the valley stage off, so that ladders end after their table steps
inline bool planeBringUp(TopEnv& env) {
  env.resetDut(8);
  if (!env.waitReady()) return false;
  if (!env.loadFirmware()) return false;
  env.apbWrite(reg::kValleyCfg, 0x023, [&env](bool slverr) {
    if (slverr) env.error("VALLEY_CFG write refused");
  });
  return env.apbDrain();
}

// Every block of the stripes on the dies aged to the retention that its stripe draws
inline void ageStripes(TopEnv& env, unsigned dies, unsigned first_stripe, unsigned stripes, const double* retention,
                       unsigned settings) {
  for (unsigned die = 0; die < dies; ++die) {
    for (unsigned s = first_stripe; s < first_stripe + stripes; ++s) {
      for (unsigned plane = 0; plane < 4; ++plane) {
        env.channel.setRetention(die, PacketDispatcher::blockOf(s, plane), retention[s % settings]);
      }
    }
  }
}

inline TestResult planeFinish(TopEnv& env, bool scenario, const std::string& note, uint64_t drain_cycles = 2000000) {
  env.drain(drain_cycles);
  env.checkCounters();
  CacheModel& cache = env.model.cache;
  cache.settle();
  const uint32_t drops = env.readRegister(uint16_t(reg::kCounterBase + 4 * kCntUpdateDrop));
  if (drops < cache.drops || drops > cache.drops + cache.drops_open) {
    env.error("UPDATE_DROP reads " + std::to_string(drops) + ", model " + std::to_string(cache.drops) + " and " +
              std::to_string(cache.drops_open) + " open");
  }
  if (!cache.fault.empty()) env.error(cache.fault);
  TestResult result;
  result.cycles = env.cycle();
  result.pass = env.errors() == 0 && scenario;
  std::ostringstream text;
  text << env.completions.size() << " completions";
  if (!note.empty()) text << ", " << note;
  if (!scenario) text << ", scenario not reached";
  if (env.errors()) text << ", " << env.errors() << " errors";
  result.note = text.str();
  return result;
}

// Groups of the run by the size of their multi-plane operation, and the reads taken singly
inline std::string groupNote(const TopEnv& env) {
  unsigned by_size[5] = {};
  for (const GroupRecord& g : env.model.group_log) ++by_size[g.operation < 5 ? g.operation : 4];
  std::ostringstream text;
  text << env.model.groups_opened << " groups (operations of 1 to 4 members " << by_size[1] << "/" << by_size[2]
       << "/" << by_size[3] << "/" << by_size[4] << ", " << by_size[0] << " without one), " << env.plane_ops
       << " multi-plane READs, " << env.model.plane_singles << " reads of packets taken singly";
  return text.str();
}

}  // namespace rrm_dv
