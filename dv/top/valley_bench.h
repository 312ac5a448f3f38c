#pragma once

#include <algorithm>
#include <array>
#include <cstdlib>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "../harness/directed_bench.h"
#include "../harness/top_env.h"
#include "top_tests.h"

namespace rrm_dv {

extern bool g_lean_build;

// VALLEY_CFG for the run. Tests that do not check the valley stage turn it off, so that
// their ladders end after the table steps whether or not the block carries the tracker.
inline bool writeValleyConfig(TopEnv& env, unsigned value) {
  bool refused = true;
  env.apbWrite(reg::kValleyCfg, value, [&env, &refused, value](bool slverr) {
    refused = slverr;
    if (!slverr) env.model.config.valley_cfg = value;
  });
  env.apbDrain();
  return !refused;
}

inline const Completion* completionOf(const TopEnv& env, unsigned tag) {
  for (auto it = env.completions.rbegin(); it != env.completions.rend(); ++it) {
    if (it->tag == tag) return &*it;
  }
  return nullptr;
}

// Ends a test: drain, compare the counters and collect what the test saw.
// UPDATE_DROP must lie between the updates the model drops for sure and those it may drop.
inline void checkUpdateDrops(TopEnv& env) {
  CacheModel& cache = env.model.cache;
  cache.settle();
  const uint32_t drops = env.readRegister(uint16_t(reg::kCounterBase + 4 * kCntUpdateDrop));
  if (drops < cache.drops || drops > cache.drops + cache.drops_open) {
    env.error("UPDATE_DROP reads " + std::to_string(drops) + ", model " + std::to_string(cache.drops) + " and " +
              std::to_string(cache.drops_open) + " open");
  }
  if (!cache.fault.empty()) env.error(cache.fault);
}

inline TestResult finish(TopEnv& env, bool scenario, const std::string& note, uint64_t drain_cycles = 2000000) {
  env.drain(drain_cycles);
  env.checkCounters();
  checkUpdateDrops(env);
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

// VALLEY STAGE
// Synthetic channels for directed valley cases. On one die and block, the hard input of a
// codeword is a fixed error pattern whose weight grows with the distance of the page's
// levels from a target, so that the metric landscape along the search is known in shape.
// The decoder and the block see ordinary reads; only the error pattern is made up.
struct Landscape {
  unsigned die = 0;
  unsigned block = 0;
  LevelOffsets target{};
  unsigned floor = 30;  // error bits at the target
  unsigned slope = 8;   // error bits per DAC step of distance
  bool flat = false;
  int ones_bias = 0;    // with use_ones, the ones count is CW_BITS / 2 plus this
  bool use_ones = false;
  unsigned easy = 0;    // codewords that pass everywhere, with ones count CW_BITS / 2 - 2000
  // With ones_slope set, the ones count moves by ones_slope per DAC step that the page's
  // levels lie below ones_target, at most ones_cap either way
  int ones_slope = 0;
  int ones_cap = 1 << 20;
  LevelOffsets ones_target{};
  std::array<unsigned, kCodewordsPerPage> extra{};  // error bits added per codeword
};

inline void installLandscapes(TopEnv& env, std::vector<Landscape>* landscapes) {
  env.read_hook = [&env, landscapes](const QlcAddress& a, const LevelOffsets& offsets, std::vector<uint64_t>& input,
                                     unsigned& ones) {
    for (const Landscape& l : *landscapes) {
      if (a.die != l.die || a.block != l.block) continue;
      unsigned distance = 0;
      for (unsigned level : env.channel.pageLevels(a.page_type)) {
        distance += unsigned(std::abs(int(offsets[level]) - int(l.target[level])));
      }
      const unsigned bits = env.code().codewordBits();
      const bool easy = (l.easy >> a.codeword) & 1;
      const unsigned weight =
          easy ? 4 : std::min(bits / 4, (l.flat ? l.floor : l.floor + l.slope * distance) + l.extra[a.codeword]);
      std::vector<unsigned> order(bits);
      for (unsigned i = 0; i < bits; ++i) order[i] = i;
      std::mt19937_64 draw((uint64_t(a.die) << 40) ^ (uint64_t(a.block) << 20) ^ (a.wordline << 4) ^
                           (a.page_type << 2) ^ a.codeword);
      std::fill(input.begin(), input.end(), 0);
      for (unsigned k = 0; k < weight; ++k) {
        std::swap(order[k], order[k + unsigned(draw() % (bits - k))]);
        input[order[k] / 64] |= 1ULL << (order[k] % 64);
      }
      int below = 0;
      for (unsigned level : env.channel.pageLevels(a.page_type)) below += int(l.ones_target[level]) - int(offsets[level]);
      const int tilt = std::max(-l.ones_cap, std::min(l.ones_cap, l.ones_slope * below));
      if (l.use_ones) ones = unsigned(int(env.model.codeword_bits / 2) + (easy ? -2000 : l.ones_bias + tilt));
      return;
    }
  };
}

inline LevelOffsets lsbTarget(int level7) {
  LevelOffsets t{};
  t[7] = int8_t(level7);
  return t;
}

inline EnvOptions valleyOptions(uint64_t seed) {
  EnvOptions o = baseOptions(seed);
  o.config.erased_ones = 65535;  // the steering cases report ones counts near CW_BITS / 2
  return o;
}

// Long steps with little jitter, so that a time budget taken from one job ends another in
// the same step
inline EnvOptions evenStepOptions(uint64_t seed) {
  EnvOptions o = valleyOptions(seed);
  o.read_min = 400;
  o.read_max = 420;
  o.decode_min = 50;
  o.decode_max = 60;
  o.data_out_min = 10;
  o.data_out_max = 12;
  o.set_min = 10;
  o.set_max = 12;
  return o;
}

inline bool valleyBringUp(TopEnv& env, const TableBank* bank = nullptr) {
  env.resetDut(8);
  if (!env.waitReady()) return false;
  env.writeScalars(env.options.config);
  env.loadTables(bank ? *bank : env.defaultTables());
  env.loadSoftFirmware();
  env.apbDrain();
  if (!env.commitBank()) env.error("bank commit refused");
  env.model.valley_built = true;
  if (!writeValleyConfig(env, 0x123)) env.error("VALLEY_CFG write refused");
  return env.errors() == 0;
}

// The front ladder of a live job, for hooks that act at one step of the search
inline const Ladder* frontLadder(TopEnv& env, unsigned tag) {
  JobModel* j = env.model.job(tag);
  return j && !j->ladders.empty() ? &j->ladders.front() : nullptr;
}

inline void waitAccepted(TopEnv& env, unsigned tag) {
  env.runUntil([&] { return env.accept_cycle.count(tag) != 0; }, 20000, "read accepted");
}

// REPEAT AT THE ESTIMATE
// A page whose every read has the same error pattern fails everywhere. Its fit is flat, so
// the estimate is the running minimum, the job's first failed read.
inline Landscape flatPage(unsigned die) {
  Landscape l;
  l.die = die;
  l.block = 1500 + die;
  l.floor = 80;
  l.flat = true;
  return l;
}

inline bool samePageOffsets(const TopEnv& env, unsigned page_type, const LevelOffsets& a, const LevelOffsets& b) {
  for (unsigned level : env.channel.pageLevels(page_type)) {
    if (a[level] != b[level]) return false;
  }
  return true;
}

// Offsets of the job's read at the estimate, as the die held them
inline bool estimateOf(const TopEnv& env, unsigned tag, LevelOffsets& offsets) {
  bool found = false;
  for (const RefModel::ValleyEstimate& e : env.model.valley_estimates) {
    if (e.request.tag != tag) continue;
    offsets = e.offsets;
    found = true;
  }
  return found;
}

}  // namespace rrm_dv
