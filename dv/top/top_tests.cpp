#include "top_tests.h"

#include <algorithm>
#include <cstdio>
#include <map>
#include <random>
#include <sstream>

#include "valley_bench.h"

namespace rrm_dv {

bool g_lean_build = false;
bool g_verbose = false;

namespace {

// COMMON SET-UP
bool writeValleySat(TopEnv& env, unsigned value) {
  bool refused = true;
  env.apbWrite(reg::kValleySat, value, [&env, &refused, value](bool slverr) {
    refused = slverr;
    if (!slverr) env.model.config.valley_sat = value & 0xffff;
  });
  env.apbDrain();
  return !refused;
}

bool bringUp(TopEnv& env) {
  env.resetDut(8);
  if (!env.waitReady()) return false;
  if (!env.loadFirmware()) return false;
  writeValleyConfig(env, 0x023);
  return true;
}

Request abortRequest(unsigned tag) {
  Request r;
  r.tag = tag;
  r.kind = kKindAbort;
  return r;
}

unsigned countIf(const TopEnv& env, bool (*predicate)(const Completion&)) {
  unsigned n = 0;
  for (const Completion& c : env.completions) n += predicate(c) ? 1 : 0;
  return n;
}

unsigned bitCount(unsigned mask) {
  unsigned n = 0;
  for (; mask; mask &= mask - 1) ++n;
  return n;
}

// Codewords of a completion whose trusted pass decoded onto a codeword other than the
// written one. They count as failures in every figure.
unsigned wrongPasses(const TopEnv& env, const Completion& c) {
  auto it = env.miscorrected_passes.find(c.tag);
  return it == env.miscorrected_passes.end() ? 0 : it->second & c.pass;
}

bool measurementValleyBringUp(TopEnv& env, bool single_step);
TableBank measurementTables(const TopEnv& env, bool single_step);
void useMeasurementChannel(TopEnv& env);

// Valley search of the measurement runs: five probes one shift apart, seven steering reads
// with jumps of two shifts, and the saturation threshold per codeword of the fixed set.
// The values come from the search study of the test plan.
constexpr unsigned kMeasureValleyConfig = 0x02027115;
constexpr unsigned kMeasureValleySat = 1850;

// The measurement runs tick the microsecond every 320 cycles, as the block does at
// 320 MHz, because the decoder models answer in cycles and a shorter microsecond would
// make decode deadlines miss that the chip never misses.
constexpr unsigned kMeasureUsecDiv = 320;

// A read decodes on its first read when it completes OK at its first step, trusted and
// without a miscorrected pass, whether it hit or missed.
bool firstReadSuccess(const TopEnv& env, const Completion& c) {
  return c.status == kOk && c.method == kMethodFirst && !c.untrusted && wrongPasses(env, c) == 0;
}

// RANDOM TRAFFIC
struct Traffic {
  unsigned jobs = 200;
  unsigned dies = 128;
  unsigned blocks = 6;
  unsigned send_percent = 30;
  unsigned duplicate_permil = 10;
  unsigned abort_permil = 10;
  unsigned bad_permil = 5;
  unsigned budget = 0;
  unsigned reuse_percent = 40;  // reads that go back to a zone read before
  std::vector<Request> recent;
  // Crowded sets: more keys than ways in a few cache sets, so that entries are evicted
  unsigned crowd_percent = 0;  // reads that go to a crowded key
  unsigned erase_permil = 0;   // erases of a crowded key's block, per request drawn
  std::vector<unsigned> crowd_keys;
  std::map<unsigned, Request> sent;  // last read sent per tag
};

// Keys of one cache set on the test's dies, in blocks from 256 up so that they meet no
// other traffic. The set index folds {die, block, zone}, so the zone and the low bits of
// the block follow from the die, the high block bits and the set.
std::vector<unsigned> crowdKeys(std::mt19937_64& rng, unsigned set, unsigned count, unsigned dies) {
  std::vector<unsigned> keys;
  for (unsigned attempt = 0; keys.size() < count && attempt < 1000; ++attempt) {
    const unsigned die = unsigned(rng() % dies);
    const unsigned high = 1 + unsigned(rng() % 63);
    const unsigned folded = set ^ high ^ ((die & 0xf) << 6) ^ (die >> 4);
    const unsigned block = (high << 8) | (folded >> 2);
    const unsigned key = cacheKey(die, block, folded & 3);
    if (cacheSet(key) != set) continue;
    if (std::find(keys.begin(), keys.end(), key) == keys.end()) keys.push_back(key);
  }
  return keys;
}

unsigned keyDie(unsigned key) { return (key >> 16) & 0x7f; }
unsigned keyBlock(unsigned key) { return (key >> 2) & 0x3fff; }
unsigned keyZone(unsigned key) { return key & 3; }

void addCrowd(TopEnv& env, Traffic& t, unsigned sets, unsigned keys_per_set) {
  for (unsigned n = 0; n < sets; ++n) {
    const unsigned set = unsigned(env.rng() % (1u << kCacheSetBits));
    for (unsigned key : crowdKeys(env.rng, set, keys_per_set, t.dies)) {
      t.crowd_keys.push_back(key);
      // mostly recovered by the early table steps, some deeper
      env.channel.setRetention(keyDie(key), keyBlock(key), env.rng() % 4 ? 1.5 : 3.0);
    }
  }
}

double retentionOf(unsigned block) {
  static const double table[] = {0.0, 0.7, 1.5, 3.0, 0.0, 40.0};
  return table[block % 6];
}

unsigned pickBlock(std::mt19937_64& rng, unsigned blocks) {
  // the uncorrectable block is rare, because its jobs cost most decodes
  const unsigned draw = unsigned(rng() % 100);
  if (draw < 3 && blocks > 5) return 5;
  return unsigned(rng() % std::min(blocks, 5u));
}

void setRetention(TopEnv& env, unsigned dies, unsigned blocks) {
  for (unsigned d = 0; d < dies; ++d) {
    for (unsigned b = 0; b < blocks; ++b) env.channel.setRetention(d, b, retentionOf(b));
  }
}

unsigned freeTag(TopEnv& env) {
  for (unsigned attempt = 0; attempt < 512; ++attempt) {
    const unsigned tag = unsigned(env.rng() % 256);
    if (!env.model.live(tag) && !env.tagQueued(tag)) return tag;
  }
  return 256;
}

unsigned liveTag(TopEnv& env) {
  if (env.model.jobs().empty()) return 256;
  auto it = env.model.jobs().begin();
  std::advance(it, long(env.rng() % env.model.jobs().size()));
  return it->first;
}

void randomTraffic(TopEnv& env, Traffic& t, unsigned& sent) {
  while (sent < t.jobs && env.errors() < 20) {
    if (env.pendingRequests() < 4 && env.rng() % 100 < t.send_percent) {
      if (!t.crowd_keys.empty() && env.rng() % 1000 < t.erase_permil) {
        // mostly the block of a recent recovery, which is likely to hold an entry
        unsigned key = t.crowd_keys[env.rng() % t.crowd_keys.size()];
        for (size_t n = env.completions.size(), looked = 0; n > 0 && looked < 8; --n, ++looked) {
          const Completion& c = env.completions[n - 1];
          auto it = t.sent.find(c.tag);
          if (c.status == kOk && it != t.sent.end() && it->second.block >= 256 && env.rng() % 4 != 0) {
            key = cacheKey(it->second.die, it->second.block, env.model.zoneOf(it->second.wordline));
            break;
          }
        }
        env.sendErase(keyDie(key), keyBlock(key));
      }
      const unsigned roll = unsigned(env.rng() % 1000);
      if (roll < t.duplicate_permil) {
        const unsigned tag = liveTag(env);
        if (tag < 256) env.send(readRequest(tag, unsigned(env.rng() % t.dies), 0, 1, 0));
      } else if (roll < t.duplicate_permil + t.abort_permil) {
        const unsigned tag = liveTag(env);
        if (tag < 256) env.send(abortRequest(tag));
      } else if (roll < t.duplicate_permil + t.abort_permil + t.bad_permil) {
        Request r = abortRequest(unsigned(env.rng() % 256));
        if (env.rng() % 2) r.kind = 2 + unsigned(env.rng() % 2);
        if (!env.model.live(r.tag) && !env.tagQueued(r.tag)) env.send(r);
      } else {
        const unsigned tag = freeTag(env);
        if (tag < 256) {
          unsigned die = unsigned(env.rng() % t.dies);
          unsigned block = pickBlock(env.rng, t.blocks);
          unsigned wordline = unsigned(env.rng() % 64);
          if (!t.crowd_keys.empty() && env.rng() % 100 < t.crowd_percent) {
            const unsigned key = t.crowd_keys[env.rng() % t.crowd_keys.size()];
            die = keyDie(key);
            block = keyBlock(key);
            wordline = keyZone(key) * 16 + unsigned(env.rng() % 16);
          } else if (!t.recent.empty() && env.rng() % 100 < t.reuse_percent) {
            const Request& old = t.recent[env.rng() % t.recent.size()];
            die = old.die;
            block = old.block;
            wordline = (old.wordline & ~15u) | unsigned(env.rng() % 16);
          }
          const unsigned mask = 1 + unsigned(env.rng() % 15);
          const Request r = readRequest(tag, die, block, wordline, unsigned(env.rng() % 4), mask,
                                        env.rng() % 4 != 0, t.budget);
          env.send(r);
          t.sent[tag] = r;
          if (t.recent.size() < 24) {
            t.recent.push_back(r);
          } else {
            t.recent[env.rng() % t.recent.size()] = r;
          }
          ++sent;
        }
      }
    }
    env.tick();
  }
}

// TESTS
TestResult testMainPath(uint64_t seed) {
  TopEnv env(baseOptions(seed));
  if (!bringUp(env)) return finish(env, false, "bring-up");
  env.channel.setRetention(1, 10, 0.0);
  env.channel.setRetention(2, 20, 1.5);
  env.channel.setRetention(3, 30, 40.0);
  env.channel.markWordline(4, 0, 40, 5, PageState::kErased);
  env.channel.markWordline(4, 0, 40, 6, PageState::kInterrupted);

  // healthy reads miss, pass at the defaults and allocate nothing
  for (unsigned pt = 0; pt < 4; ++pt) env.send(readRequest(pt, 1, 10, 3, pt));
  env.drain(400000);
  // aged zone recovers through the table, then hits
  for (unsigned pt = 0; pt < 4; ++pt) env.send(readRequest(10 + pt, 2, 20, 20, pt));
  env.drain(800000);
  for (unsigned pt = 0; pt < 4; ++pt) env.send(readRequest(14 + pt, 2, 20, 25, pt));
  env.drain(800000);
  for (unsigned pt = 0; pt < 4; ++pt) env.send(readRequest(18 + pt, 2, 20, 26, pt, 0x5));
  // uncorrectable, erased and program-interrupted
  env.send(readRequest(30, 3, 30, 2, 2));
  env.send(readRequest(40, 4, 40, 5, 1));
  env.send(readRequest(41, 4, 40, 6, 3));
  env.drain(2000000);
  for (unsigned pt = 0; pt < 4; ++pt) env.send(readRequest(50 + pt, 1, 10, 4, pt));

  env.drain(400000);
  unsigned hits = 0;
  for (unsigned tag = 14; tag < 22; ++tag) {
    const Completion* c = completionOf(env, tag);
    hits += c && c->hit ? 1 : 0;
  }
  const Completion* unc = completionOf(env, 30);
  const Completion* erased = completionOf(env, 40);
  const Completion* interrupted = completionOf(env, 41);
  const unsigned table_passes = countIf(env, [](const Completion& c) {
    return c.status == kOk && c.method == kMethodTable;
  });
  const bool scenario = hits == 8 && unc && unc->status == kUncorrectable && erased &&
                        erased->status == kErased && interrupted &&
                        interrupted->status == kProgramInterrupted && table_passes >= 2;
  return finish(env, scenario, std::to_string(hits) + " of 8 warm reads hit, " +
                                   std::to_string(table_passes) + " table recoveries");
}

TestResult testFourPageTypes(uint64_t seed) {
  TopEnv env(baseOptions(seed));
  if (!bringUp(env)) return finish(env, false, "bring-up");
  env.channel.setRetention(7, 70, 1.5);
  for (unsigned pt = 0; pt < 4; ++pt) env.send(readRequest(pt, 7, 70, 33 + pt, pt));
  env.drain(1000000);
  unsigned recovered = 0;
  for (unsigned pt = 0; pt < 4; ++pt) {
    const Completion* c = completionOf(env, pt);
    recovered += c && c->status == kOk && c->method != kMethodFirst ? 1 : 0;
  }
  for (unsigned pt = 0; pt < 4; ++pt) env.send(readRequest(4 + pt, 7, 70, 40 + pt, pt));
  env.drain(1000000);
  unsigned hits = 0;
  for (unsigned pt = 0; pt < 4; ++pt) {
    const Completion* c = completionOf(env, 4 + pt);
    hits += c && c->hit ? 1 : 0;
  }
  return finish(env, recovered == 4 && hits == 4,
                std::to_string(recovered) + " recovered concurrently, " + std::to_string(hits) + " hits after");
}

TestResult testBackToBackHits(uint64_t seed) {
  EnvOptions o = baseOptions(seed);
  o.req_gap = 0;
  TopEnv env(o);
  if (!bringUp(env)) return finish(env, false, "bring-up");
  env.channel.setRetention(9, 90, 1.5);
  env.send(readRequest(0, 9, 90, 3, 0));
  env.send(readRequest(1, 9, 90, 4, 2));
  env.drain(1000000);
  for (unsigned i = 0; i < 8; ++i) env.send(readRequest(10 + i, 9, 90, 5 + i, i % 2 ? 2 : 0, 0x3));
  env.drain(1000000);
  unsigned hits = 0;
  for (unsigned i = 0; i < 8; ++i) {
    const Completion* c = completionOf(env, 10 + i);
    hits += c && c->hit ? 1 : 0;
  }
  // Both page types' levels stay known on the die, so at most one SET_OFFSETS each
  unsigned set_offsets = 0;
  for (const OpRecord& op : env.ops) {
    set_offsets += op.header.ctx >= 10 && op.header.ctx < 18 && op.header.type == kOpSetOffsets ? 1 : 0;
  }
  return finish(env, hits == 8 && set_offsets <= 2,
                std::to_string(hits) + " back-to-back hits, " + std::to_string(set_offsets) + " SET_OFFSETS");
}

TestResult testHitWorse(uint64_t seed) {
  TopEnv env(baseOptions(seed));
  if (!bringUp(env)) return finish(env, false, "bring-up");
  env.channel.setRetention(11, 110, 3.0);
  env.send(readRequest(0, 11, 110, 20, 3));
  env.drain(1000000);
  // the block is rewritten without an erase notify, so the cached offsets now hurt
  env.channel.setRetention(11, 110, 0.0);
  env.send(readRequest(1, 11, 110, 21, 3));
  env.drain(1000000);
  env.send(readRequest(2, 11, 110, 22, 3));
  env.drain(1000000);
  const Completion* worse = completionOf(env, 1);
  const Completion* after = completionOf(env, 2);
  const bool scenario = worse && worse->hit && worse->method == kMethodDefault && worse->status == kOk &&
                        after && after->hit && after->method == kMethodFirst;
  return finish(env, scenario, "");
}

TestResult testEraseRace(uint64_t seed) {
  TopEnv env(baseOptions(seed));
  if (!bringUp(env)) return finish(env, false, "bring-up");
  env.channel.setRetention(12, 120, 3.0);
  env.channel.setRetention(12, 121, 1.5);

  // erase after lookup, while the retry runs
  env.send(readRequest(0, 12, 120, 3, 3));
  env.runUntil([&] { return env.first_op_cycle.count(0) != 0; }, 100000, "first op of tag 0");
  env.run(400);
  env.sendErase(12, 120);
  env.drain(1000000);
  env.send(readRequest(1, 12, 120, 4, 3));
  env.drain(1000000);

  // erase before lookup
  env.send(readRequest(2, 12, 121, 40, 1));
  env.drain(1000000);
  env.sendErase(12, 121);
  env.run(50);
  env.send(readRequest(3, 12, 121, 41, 1));
  env.drain(1000000);

  const Completion* in_flight = completionOf(env, 0);
  const Completion* after = completionOf(env, 1);
  const Completion* warmed = completionOf(env, 2);
  const Completion* erased = completionOf(env, 3);
  env.model.cache.settle();
  const uint32_t drops = env.readRegister(uint16_t(reg::kCounterBase + 4 * kCntUpdateDrop));
  const bool scenario = in_flight && in_flight->status == kOk && in_flight->method != kMethodFirst && after &&
                        !after->hit && warmed && warmed->status == kOk && erased && !erased->hit;
  return finish(env, scenario, std::to_string(drops) + " updates dropped");
}

TestResult testUntrustedClamp(uint64_t seed) {
  EnvOptions o = baseOptions(seed);
  o.config.trust = 3;
  TopEnv env(o);
  env.resetDut(8);
  env.waitReady();
  TableBank bank = env.defaultTables();
  bank.level_map[14].minimum = -30;
  bank.level_map[13].minimum = -30;
  env.writeScalars(o.config);
  env.loadTables(bank);
  env.loadSoftFirmware();
  env.apbDrain();
  env.commitBank();
  writeValleyConfig(env, 0x023);
  env.channel.setRetention(13, 130, 0.4);
  env.channel.setRetention(13, 131, 3.0);
  env.apbWrite(reg::kIrqEnable, 1u << kIrqUntrusted);
  for (unsigned i = 0; i < 4; ++i) env.send(readRequest(i, 13, 130, 10 + i, i));
  env.send(readRequest(4, 13, 131, 10, 3));
  env.send(readRequest(5, 13, 131, 50, 2));
  env.drain(2000000);
  const unsigned untrusted = countIf(env, [](const Completion& c) { return c.untrusted; });
  const unsigned clamped = countIf(env, [](const Completion& c) { return c.clamp; });
  const bool irq = env.irq();
  const uint32_t status = env.readRegister(reg::kIrqStatus);
  if (untrusted && (!irq || !((status >> kIrqUntrusted) & 1))) env.error("untrusted pass raised no interrupt");
  env.apbWrite(reg::kIrqStatus, 1u << kIrqUntrusted);
  env.apbDrain();
  env.run(4);
  if (env.irq()) env.error("irq stays high after IRQ_STATUS is cleared");
  return finish(env, untrusted > 0 && clamped > 0,
                std::to_string(untrusted) + " untrusted, " + std::to_string(clamped) + " clamped");
}

// CODEWORDS THAT PASS AT THE FIRST READ
// A codeword that passes at the job's first read is never decoded again, and a codeword
// that fails it and passes later is decoded syndrome-only from then on. Each codeword of a
// case gets a clean hard input from a given step on (0 the first read of a miss, k table
// step k) and a heavy one before, and every DATA_OUT of the case is checked against masks
// formed from that plan as well as against the model.
struct FirstPassCase {
  unsigned tag = 0;
  unsigned die = 0;
  unsigned block = 0;
  unsigned page_type = 0;
  unsigned mask = 0;
  std::array<int, kCodewordsPerPage> clean_from{};  // -1 never
};

// Index of the step whose offsets the page's levels hold: 0 at zero, k at table step k after
// the clamp, -1 otherwise
int stepOfOffsets(const TableBank& bank, const std::vector<unsigned>& levels, unsigned page_type,
                  const LevelOffsets& offsets) {
  auto holds = [&](const LevelOffsets& row) {
    for (unsigned level : levels) {
      const LevelMapEntry& range = bank.level_map[level];
      const int value = std::max(int(range.minimum), std::min(int(range.maximum), int(row[level])));
      if (offsets[level] != value) return false;
    }
    return true;
  };
  if (holds(LevelOffsets{})) return 0;
  for (unsigned k = 1; k <= bank.length[page_type]; ++k) {
    if (holds(bank.retry[page_type][k - 1])) return int(k);
  }
  return -1;
}

std::string maskText(unsigned mask) {
  char text[8];
  std::snprintf(text, sizeof text, "0x%x", mask);
  return text;
}

TestResult testSyndromeFirstPass(uint64_t seed) {
  TopEnv env(baseOptions(seed));
  if (!bringUp(env)) return finish(env, false, "bring-up");
  const TableBank bank = env.defaultTables();
  const unsigned page_type = unsigned(seed % 4);
  std::vector<FirstPassCase> cases(2);
  cases[0].tag = 3;
  cases[0].die = 20 + unsigned(seed % 8);
  cases[0].block = 300;
  cases[0].page_type = page_type;
  cases[0].mask = 0x3;
  cases[0].clean_from = {1, 0, -1, -1};
  cases[1].tag = 4;
  cases[1].die = 40 + unsigned(seed % 8);
  cases[1].block = 301;
  cases[1].page_type = (page_type + 1) % 4;
  cases[1].mask = 0xf;
  cases[1].clean_from = {1, 2, 0, 0};

  std::map<unsigned, unsigned> unmatched;  // die -> reads at offsets of no planned step
  env.read_hook = [&](const QlcAddress& a, const LevelOffsets& offsets, std::vector<uint64_t>& input, unsigned&) {
    for (const FirstPassCase& c : cases) {
      if (a.die != c.die || a.block != c.block) continue;
      const int step = stepOfOffsets(bank, env.channel.pageLevels(a.page_type), a.page_type, offsets);
      if (step < 0) ++unmatched[a.die];
      const int from = c.clean_from[a.codeword];
      const bool clean = step >= 0 && from >= 0 && step >= from;
      const unsigned bits = env.code().codewordBits();
      const unsigned weight = clean ? 4 : bits / 4;
      std::mt19937_64 draw((uint64_t(a.die) << 32) ^ (uint64_t(step + 1) << 8) ^ a.codeword);
      std::fill(input.begin(), input.end(), 0);
      for (unsigned k = 0; k < weight; ++k) {
        const unsigned bit = unsigned(draw() % bits);
        input[bit / 64] |= 1ULL << (bit % 64);
      }
      return;
    }
  };

  for (const FirstPassCase& c : cases) {
    env.send(readRequest(c.tag, c.die, c.block, 8, c.page_type, c.mask));
    env.drain(1000000);
  }

  bool scenario = true;
  std::ostringstream note;
  for (const FirstPassCase& c : cases) {
    // masks of step s from the plan
    unsigned fixed = 0;
    int last_step = 0;
    for (unsigned cw = 0; cw < kCodewordsPerPage; ++cw) {
      if (!((c.mask >> cw) & 1)) continue;
      if (c.clean_from[cw] != 0) fixed |= 1u << cw;
      last_step = std::max(last_step, c.clean_from[cw]);
    }
    auto expected = [&](int step, unsigned& normal, unsigned& syndrome) {
      unsigned passed = 0;
      for (unsigned cw = 0; cw < kCodewordsPerPage; ++cw) {
        if (((c.mask >> cw) & 1) && c.clean_from[cw] >= 0 && c.clean_from[cw] < step) passed |= 1u << cw;
      }
      normal = c.mask & ~passed;
      syndrome = step == 0 ? 0 : passed & fixed;
    };

    note << (c.tag == cases.front().tag ? "" : ",") << " mask " << maskText(c.mask) << ":";
    int step = 0;
    for (const OpRecord& op : env.ops) {
      if (op.header.ctx != c.tag || op.header.type != kOpDataOut) continue;
      unsigned normal = 0, syndrome = 0;
      expected(step, normal, syndrome);
      if (op.decode_mask != normal || op.syndrome_mask != syndrome) {
        env.error("tag " + std::to_string(c.tag) + " step " + std::to_string(step) + ": DATA_OUT masks normal " +
                  maskText(op.decode_mask) + " syndrome-only " + maskText(op.syndrome_mask) + ", expected " +
                  maskText(normal) + " and " + maskText(syndrome));
      }
      note << " " << maskText(op.decode_mask) << "/" << maskText(op.syndrome_mask);
      ++step;
    }
    const Completion* done = completionOf(env, c.tag);
    const bool recovered = done && done->status == kOk && done->pass == c.mask && done->method == kMethodTable &&
                           int(done->table_step) == last_step;
    if (!recovered) {
      env.error("tag " + std::to_string(c.tag) + " did not recover at table step " + std::to_string(last_step));
    }
    scenario &= recovered && step == last_step + 1 && unmatched[c.die] == 0;
  }
  return finish(env, scenario, "DATA_OUT masks normal/syndrome-only by step," + note.str());
}

std::string valleyNote(const TopEnv& env);

std::string cacheNote(const TopEnv& env) {
  const CacheModel& cache = env.model.cache;
  std::ostringstream text;
  text << env.model.hit_expected << " sure hits, " << env.model.lookups_open << " open lookups, "
       << cache.evictions << " evictions, " << cache.merges << " page-type merges, " << cache.invalidations
       << " ways erased, " << cache.drops << " updates dropped, at most " << cache.largest_candidates
       << " open contents of a set";
  return text.str();
}

// Trust threshold against real miscorrections. At the default offsets the hard input of
// two blocks is a codeword of the code other than the written data, with a few bits
// flipped, and the min-sum decoder converges onto it. With the threshold below the flipped
// count the pass is untrusted and the ladder goes on to the table steps, which read the
// real data. With the threshold above it, the pass is trusted and the harness counts it as
// a miscorrection.
TestResult testTrustMiscorrection(uint64_t seed) {
  EnvOptions o = baseOptions(seed);
  o.config.trust = 20;
  TopEnv env(o);
  if (!bringUp(env)) return finish(env, false, "bring-up");
  const unsigned die = 70;
  const unsigned caught_block = 700;
  const unsigned trusted_block = 701;
  const unsigned flipped = 30;
  env.channel.setRetention(die, caught_block, 1.0);
  env.channel.setRetention(die, trusted_block, 1.0);
  std::vector<std::vector<uint64_t>> other(kCodewordsPerPage);
  for (unsigned cw = 0; cw < kCodewordsPerPage; ++cw) other[cw] = env.code().randomCodeword(seed * 8 + cw + 1);

  MinSumDecoder decoder(env.code());
  unsigned hooked = 0;
  unsigned decoder_miscorrected = 0;
  unsigned fewest_corrected = ~0u;
  unsigned most_corrected = 0;
  env.read_hook = [&](const QlcAddress& a, const LevelOffsets& offsets, std::vector<uint64_t>& input, unsigned&) {
    if (a.die != die || (a.block != caught_block && a.block != trusted_block)) return;
    for (unsigned level : env.channel.pageLevels(a.page_type)) {
      if (offsets[level] != 0) return;
    }
    std::vector<uint64_t> word = other[a.codeword];
    std::mt19937_64 draw(a.block * 4096 + a.wordline * 16 + a.page_type * 4 + a.codeword);
    for (unsigned k = 0; k < flipped;) {
      const unsigned bit = unsigned(draw() % env.code().codewordBits());
      if ((word[bit / 64] ^ other[a.codeword][bit / 64]) >> (bit % 64) & 1) continue;
      word[bit / 64] ^= 1ULL << (bit % 64);
      ++k;
    }
    input = word;
    ++hooked;
    const DecodeResult check = decoder.decodeHard(input);
    if (check.pass && check.miscorrected) {
      ++decoder_miscorrected;
      fewest_corrected = std::min(fewest_corrected, check.corrected_bits);
      most_corrected = std::max(most_corrected, check.corrected_bits);
    }
  };
  env.apbWrite(reg::kIrqEnable, 1u << kIrqUntrusted);

  // Threshold below the flipped count
  for (unsigned pt = 0; pt < kPageTypes; ++pt) env.send(readRequest(pt, die, caught_block, 5 + pt, pt));
  env.drain(2000000);
  unsigned caught = 0;
  for (unsigned pt = 0; pt < kPageTypes; ++pt) {
    const Completion* c = completionOf(env, pt);
    caught += c && c->untrusted && c->method != kMethodFirst && env.miscorrected_passes.count(pt) == 0 ? 1 : 0;
  }
  if (caught && !env.irq()) env.error("untrusted miscorrection raised no interrupt");

  // Threshold above it: the block trusts the pass, and only the harness can tell
  env.apbWrite(reg::kTrust, flipped + 10);
  env.apbDrain();
  for (unsigned pt = 0; pt < kPageTypes; ++pt) env.send(readRequest(10 + pt, die, trusted_block, 40 + pt, pt));
  env.drain(2000000);
  unsigned counted = 0;
  for (unsigned pt = 0; pt < kPageTypes; ++pt) {
    const Completion* c = completionOf(env, 10 + pt);
    if (c && c->status == kOk && c->method == kMethodFirst && bitCount(wrongPasses(env, *c)) == kCodewordsPerPage &&
        !firstReadSuccess(env, *c)) {
      ++counted;
    }
  }
  std::ostringstream note;
  note << hooked << " miscorrecting inputs, " << decoder_miscorrected << " decoded onto the other codeword with "
       << fewest_corrected << " to " << most_corrected << " corrected bits, "
       << caught << " of 4 jobs caught by the threshold, " << counted << " of 4 trusted miscorrections counted";
  const bool scenario = decoder_miscorrected == hooked && hooked >= 32 && fewest_corrected > o.config.trust &&
                        most_corrected < flipped + 10 && caught == 4 && counted == 4;
  return finish(env, scenario, note.str());
}

// Random traffic with two crowded cache sets and erases of their blocks. Every lookup is
// checked against the cache model, hits and misses alike.
TestResult testRandom(uint64_t seed) {
  TopEnv env(baseOptions(seed));
  if (!bringUp(env)) return finish(env, false, "bring-up");
  Traffic t;
  t.jobs = 500;
  t.dies = 32;
  t.send_percent = 8;
  t.crowd_percent = 75;
  t.erase_permil = 40;
  setRetention(env, t.dies, t.blocks);
  addCrowd(env, t, 3, 12);
  unsigned sent = 0;
  randomTraffic(env, t, sent);
  env.drain(2000000);
  env.model.cache.settle();
  const unsigned ok = countIf(env, [](const Completion& c) { return c.status == kOk; });
  const unsigned hits = countIf(env, [](const Completion& c) { return c.hit; });
  const CacheModel& cache = env.model.cache;
  const bool scenario = ok > 100 && env.model.hit_expected >= 40 && cache.evictions >= 10 && cache.merges >= 10 &&
                        cache.invalidations >= 5;
  return finish(env, scenario, std::to_string(ok) + " OK, " + std::to_string(hits) + " hits, " + cacheNote(env));
}

// The same traffic with the valley search on, in the build without soft read, so that
// searches meet hits, evictions, erases, aborts and duplicate tags. Every read recovered at a
// table step searches on to its estimate, so more erases fall between a lookup and its
// update. The run takes more reads and more keys per crowded set than the random test to keep
// its hits and evictions.
TestResult testRandomValley(uint64_t seed) {
  TopEnv env(baseOptions(seed));
  if (!bringUp(env)) return finish(env, false, "bring-up");
  if (!g_lean_build) env.error("the valley ladder of the model ends without soft read (--lean)");
  env.model.valley_built = true;
  if (!writeValleyConfig(env, 0x123)) env.error("VALLEY_CFG write refused");
  Traffic t;
  t.jobs = 900;
  t.dies = 32;
  t.send_percent = 8;
  t.crowd_percent = 75;
  t.erase_permil = 40;
  setRetention(env, t.dies, t.blocks);
  addCrowd(env, t, 3, 16);
  // a third of the crowded blocks aged past the table's reach
  for (size_t n = 0; n < t.crowd_keys.size(); n += 3) {
    env.channel.setRetention(keyDie(t.crowd_keys[n]), keyBlock(t.crowd_keys[n]), 9.0);
  }
  unsigned sent = 0;
  randomTraffic(env, t, sent);
  env.drain(2000000);
  env.model.cache.settle();
  const unsigned ok = countIf(env, [](const Completion& c) { return c.status == kOk; });
  const RefModel::ValleyTally& v = env.model.valley;
  const bool scenario = ok > 100 && v.searches >= 5 && env.model.hit_expected >= 40 && env.model.cache.evictions >= 10;
  return finish(env, scenario, std::to_string(ok) + " OK, " + cacheNote(env) + "; " + valleyNote(env));
}

TestResult testFaults(uint64_t seed) {
  EnvOptions o = baseOptions(seed);
  // four times the test plan's rates, so that every fault shows up in a short run
  o.faults.stall = 8000;
  o.faults.timeout = 2000;
  o.faults.corrupt = 2000;
  o.faults.late = 2000;
  o.faults.error = 2000;
  o.faults.decode_late = 2000;
  TopEnv env(o);
  if (!bringUp(env)) return finish(env, false, "bring-up");
  Traffic t;
  t.jobs = 250;
  t.dies = 64;
  setRetention(env, t.dies, t.blocks);
  unsigned sent = 0;
  randomTraffic(env, t, sent);
  env.drain(3000000);
  const unsigned injected = env.timeouts_injected + env.corrupt_injected + env.late_statuses + env.errors_injected;
  std::ostringstream note;
  note << env.timeouts_injected << " timeouts, " << env.corrupt_injected << " corrupt, " << env.late_statuses
       << " late, " << env.errors_injected << " errors, " << env.late_decodes << " late decodes";
  return finish(env, injected >= 3, note.str(), 3000000);
}

TestResult testFaultsPlan(uint64_t seed) {
  EnvOptions o = baseOptions(seed);
  o.faults.stall = 2000;
  o.faults.timeout = 500;
  o.faults.corrupt = 500;
  o.faults.late = 500;
  o.faults.decode_late = 500;
  TopEnv env(o);
  if (!bringUp(env)) return finish(env, false, "bring-up");
  Traffic t;
  t.jobs = 400;
  t.dies = 64;
  setRetention(env, t.dies, t.blocks);
  unsigned sent = 0;
  randomTraffic(env, t, sent);
  std::ostringstream note;
  note << env.timeouts_injected << " timeouts, " << env.corrupt_injected << " corrupt, " << env.late_statuses
       << " late, " << env.late_decodes << " late decodes";
  return finish(env, env.timeouts_injected + env.corrupt_injected + env.late_statuses >= 1, note.str(), 3000000);
}

TestResult testLateDecodes(uint64_t seed) {
  EnvOptions o = baseOptions(seed);
  o.faults.decode_late = 25000;
  o.faults.decode_drop = 5000;
  o.faults.late = 3000;
  TopEnv env(o);
  if (!bringUp(env)) return finish(env, false, "bring-up");
  Traffic t;
  t.jobs = 150;
  t.dies = 32;
  setRetention(env, t.dies, t.blocks);
  unsigned sent = 0;
  randomTraffic(env, t, sent);
  return finish(env, env.late_decodes >= 10 && env.dropped_decodes >= 1,
                std::to_string(env.late_decodes) + " late decodes, " + std::to_string(env.dropped_decodes) +
                    " decodes never reported");
}

TestResult testStuckChannel(uint64_t seed) {
  TopEnv env(baseOptions(seed));
  if (!bringUp(env)) return finish(env, false, "bring-up");
  Traffic t;
  t.jobs = 80;
  t.blocks = 3;
  setRetention(env, t.dies, t.blocks);
  unsigned sent = 0;
  randomTraffic(env, t, sent);
  env.stickChannel(5);
  const size_t before = env.completions.size();
  t.jobs = 220;
  randomTraffic(env, t, sent);
  env.run(env.model.config.op_timeout * env.model.config.usec_div + 2000);
  size_t others = 0;
  size_t timeouts = 0;
  for (size_t i = before; i < env.completions.size(); ++i) {
    const Completion& c = env.completions[i];
    if (c.status == kOpTimeout) ++timeouts;
    if (c.status == kOk) ++others;
  }
  env.unstickChannel(5);
  t.jobs = 300;
  randomTraffic(env, t, sent);
  return finish(env, others > 50 && timeouts > 0,
                std::to_string(others) + " OK while stuck, " + std::to_string(timeouts) + " timed out");
}

TestResult testAbortDeadline(uint64_t seed) {
  EnvOptions o = baseOptions(seed);
  o.read_min = 200;
  o.read_max = 400;
  TopEnv env(o);
  if (!bringUp(env)) return finish(env, false, "bring-up");
  env.channel.setRetention(20, 200, 40.0);
  env.channel.setRetention(23, 230, 40.0);
  env.channel.setRetention(21, 210, 3.0);
  env.channel.setRetention(22, 220, 3.0);

  // queued behind a long job on die 20
  env.send(readRequest(0, 20, 200, 1, 3));
  env.send(readRequest(1, 20, 200, 2, 3));
  env.send(readRequest(2, 20, 200, 3, 3));
  env.send(readRequest(6, 20, 200, 4, 3, 0xf, true, 20));
  env.runUntil([&] { return env.accept_cycle.count(2) != 0; }, 10000, "tag 2 accepted");
  env.send(abortRequest(2));

  // holding its die
  env.send(readRequest(3, 21, 210, 1, 3));
  env.runUntil([&] { return env.first_op_cycle.count(3) != 0; }, 10000, "first op of tag 3");
  env.send(abortRequest(3));

  // waiting for its decodes
  env.send(readRequest(4, 22, 220, 1, 3));
  env.runUntil(
      [&] {
        for (const OpRecord& op : env.ops) {
          if (op.header.ctx == 4 && op.header.type == kOpDataOut) return true;
        }
        return false;
      },
      50000, "DATA_OUT of tag 4");
  env.send(abortRequest(4));

  // abort right behind its own read, before any op
  env.send(readRequest(7, 24, 210, 1, 3));
  env.send(abortRequest(7));

  // deadline while it runs
  env.send(readRequest(5, 23, 230, 1, 3, 0xf, true, 30));
  env.drain(3000000);

  const Completion* queued = completionOf(env, 2);
  const Completion* holding = completionOf(env, 3);
  const Completion* decoding = completionOf(env, 4);
  const Completion* running_deadline = completionOf(env, 5);
  const Completion* queued_deadline = completionOf(env, 6);
  const Completion* at_intake = completionOf(env, 7);
  uint64_t queued_latency = 0;
  for (size_t i = 0; i < env.completions.size(); ++i) {
    if (env.completions[i].tag == 2) queued_latency = env.completion_cycles[i] - env.accept_cycle[2];
  }
  const bool scenario = queued && queued->status == kAborted && holding && decoding && running_deadline &&
                        running_deadline->status == kDeadline && queued_deadline &&
                        queued_deadline->status == kDeadline && at_intake;
  std::ostringstream note;
  note << "abort-to-completion max " << env.abort_latency_max << " cycles, queued abort "
       << queued_latency << " cycles after accept, deadline-to-completion max " << env.deadline_lateness_max
       << " us";
  // An abort of a queued job completes at once; we allow for m_cpl backpressure
  if (queued && queued->status == kAborted && queued_latency > 100) env.error("queued abort took too long");
  const uint64_t bound = env.model.config.op_timeout + env.model.config.dec_deadline + 3;
  if (env.deadline_lateness_max > bound) env.error("deadline-to-completion above the bound");
  if (env.abort_latency_max > bound * env.model.config.usec_div) env.error("abort-to-completion above the bound");
  if (holding) note << ", holding " << statusName(holding->status);
  if (decoding) note << ", decoding " << statusName(decoding->status);
  if (at_intake) note << ", at intake " << statusName(at_intake->status);
  return finish(env, scenario, note.str(), 3000000);
}

// Budgets short enough that deadlines fall in every phase of a job
TestResult testDeadlines(uint64_t seed) {
  TopEnv env(baseOptions(seed));
  if (!bringUp(env)) return finish(env, false, "bring-up");
  Traffic t;
  t.jobs = 200;
  t.dies = 16;
  t.budget = 40;
  t.send_percent = 20;
  setRetention(env, t.dies, t.blocks);
  unsigned sent = 0;
  randomTraffic(env, t, sent);
  env.drain(2000000);
  const unsigned deadlines = countIf(env, [](const Completion& c) { return c.status == kDeadline; });
  const unsigned ok = countIf(env, [](const Completion& c) { return c.status == kOk; });
  std::ostringstream note;
  note << deadlines << " DEADLINE, " << ok << " OK, deadline-to-completion max " << env.deadline_lateness_max
       << " us";
  const uint64_t bound = env.model.config.op_timeout + env.model.config.dec_deadline + 3;
  if (env.deadline_lateness_max > bound) env.error("deadline-to-completion above the bound");
  return finish(env, deadlines >= 10 && ok >= 10, note.str());
}

// Removals back to back in the die scheduler. Reads wait behind six held dies, aborts of
// queued jobs arrive in consecutive cycles, and queued jobs pass their deadlines meanwhile.
TestResult testAbortBurst(uint64_t seed) {
  EnvOptions o = baseOptions(seed);
  o.req_gap = 0;
  TopEnv env(o);
  if (!bringUp(env)) return finish(env, false, "bring-up");
  const ScalarConfig& c = env.model.config;

  // QUEUES ON HELD DIES
  const std::vector<unsigned> dies = {8, 24, 9, 41, 57, 10};
  const std::vector<unsigned> lengths = {40, 28, 14, 8, 4, 2};
  // The deadline tags lie 32 contexts apart, so that once their deadlines have passed the
  // sweep finds one every 32 to 48 cycles, inside the burst.
  const std::vector<unsigned> deadline_tags = {5, 37, 69, 101, 133, 165, 197, 229};
  const std::vector<unsigned> free_tags = {250, 253};
  const unsigned deadline_budget = 12;
  for (unsigned die : dies) {
    env.channel.setRetention(die, 100 + die, 0.0);
    env.channel.setRetention(die, 200 + die, 1.5);
    env.hold_die_status.insert(die);
  }

  std::map<unsigned, std::vector<unsigned>> queue_of;  // die -> tags in the order sent
  std::map<unsigned, unsigned> die_of;
  unsigned next_tag = 0;
  auto takeTag = [&] {
    while (std::find(deadline_tags.begin(), deadline_tags.end(), next_tag) != deadline_tags.end()) ++next_tag;
    return next_tag++;
  };
  auto sendRead = [&](unsigned tag, unsigned die, unsigned budget) {
    const unsigned block = env.rng() % 4 ? 100 + die : 200 + die;
    const unsigned mask = 1 + unsigned(env.rng() % 15);
    env.send(readRequest(tag, die, block, unsigned(env.rng() % 64), unsigned(env.rng() % 4), mask,
                         env.rng() % 10 < 7, budget));
    queue_of[die].push_back(tag);
    die_of[tag] = die;
  };
  for (unsigned round = 0; round < lengths.front(); ++round) {
    for (size_t d = 0; d < dies.size(); ++d) {
      if (round < lengths[d]) sendRead(takeTag(), dies[d], 0);
    }
  }
  for (size_t n = 0; n < deadline_tags.size(); ++n) sendRead(deadline_tags[n], dies[n % 4], deadline_budget);
  env.runUntil([&] { return env.pendingRequests() == 0; }, 20000, "reads taken");
  env.run(200);

  // one job per die holds it with its first op outstanding, and every other job waits
  std::set<unsigned> holders;
  std::map<unsigned, bool> expected_hit;
  for (const auto& entry : die_of) {
    const JobModel* j = env.model.job(entry.first);
    if (!j) {
      env.error("tag " + std::to_string(entry.first) + " not accepted");
      continue;
    }
    const bool hit = j->ladders.front().hit;
    for (const Ladder& l : j->ladders) {
      if (l.hit != hit) env.error("tag " + std::to_string(entry.first) + " has an open lookup");
    }
    expected_hit[entry.first] = hit;
    if (env.first_op_cycle.count(entry.first)) holders.insert(entry.first);
  }
  for (unsigned die : dies) {
    unsigned count = 0;
    for (unsigned tag : queue_of[die]) count += holders.count(tag) ? 1 : 0;
    if (count != 1) env.error("die " + std::to_string(die) + " has " + std::to_string(count) + " jobs with ops");
  }
  uint64_t hold_start = ~0ULL;
  for (unsigned tag : holders) hold_start = std::min(hold_start, env.first_op_cycle[tag]);

  // ABORTS TO SEND
  // Runs of reads sent one after another on a die are aborted in the order sent and against
  // it, so that each removal meets a link that the one before it has just rewritten.
  std::vector<std::vector<unsigned>> runs;
  std::set<unsigned> aborted;
  for (unsigned die : dies) {
    std::vector<unsigned> queued;
    for (unsigned tag : queue_of[die]) {
      const bool deadline = std::find(deadline_tags.begin(), deadline_tags.end(), tag) != deadline_tags.end();
      if (!holders.count(tag) && !deadline) queued.push_back(tag);
    }
    const size_t n = queued.size();
    if (n >= 12) {
      runs.push_back({queued.begin(), queued.begin() + long(n / 5)});
      std::vector<unsigned> middle(queued.begin() + long(2 * n / 5), queued.begin() + long(3 * n / 5));
      std::reverse(middle.begin(), middle.end());
      runs.push_back(middle);
      runs.push_back({queued.end() - 3, queued.end()});
    } else {
      for (unsigned tag : queued) {
        if (env.rng() % 2) runs.push_back({tag});
      }
    }
  }
  std::shuffle(runs.begin(), runs.end(), env.rng);
  std::vector<unsigned> burst;
  for (const auto& run : runs) {
    for (unsigned tag : run) {
      burst.push_back(tag);
      aborted.insert(tag);
    }
  }
  // aborts of free tags and repeats, in the second half of the burst
  const std::vector<unsigned> repeats = {burst[1], burst[burst.size() / 3]};
  auto insertLate = [&](unsigned tag) {
    const size_t at = burst.size() / 2 + size_t(env.rng() % (burst.size() / 2));
    burst.insert(burst.begin() + long(at), tag);
  };
  for (unsigned tag : free_tags) insertLate(tag);
  for (unsigned tag : repeats) insertLate(tag);

  // BURST AT THE DEADLINES
  uint64_t first_deadline = ~0ULL;
  for (unsigned tag : deadline_tags) {
    const JobModel* j = env.model.job(tag);
    if (j) first_deadline = std::min(first_deadline, j->deadline_usec);
  }
  const bool before_deadlines = env.usec() <= first_deadline;
  env.runUntil([&] { return env.usec() > first_deadline; }, 20000, "first deadline");
  for (unsigned tag : burst) {
    Request r = abortRequest(tag);
    r.pace = 0;
    env.send(r);
  }
  const uint64_t burst_start = env.cycle();
  const uint64_t stalls_before = env.req_stall_cycles;
  unsigned run_length = 0;
  unsigned longest_run = 0;
  while (env.pendingRequests() > 0 && env.cycle() < burst_start + 2000) {
    const size_t pending = env.pendingRequests();
    env.tick();
    run_length = env.pendingRequests() < pending ? run_length + 1 : 0;
    longest_run = std::max(longest_run, run_length);
  }
  const uint64_t burst_end = env.cycle();
  const uint64_t refused = env.req_stall_cycles - stalls_before;

  auto completionsOf = [&env](unsigned tag) {
    std::vector<size_t> found;
    for (size_t i = 0; i < env.completions.size(); ++i) {
      if (env.completions[i].tag == tag) found.push_back(i);
    }
    return found;
  };
  auto stopped = [&](unsigned tag) {
    return aborted.count(tag) != 0 ||
           std::find(deadline_tags.begin(), deadline_tags.end(), tag) != deadline_tags.end();
  };
  env.runUntil(
      [&] {
        for (const auto& entry : die_of) {
          if (stopped(entry.first) && completionsOf(entry.first).empty()) return false;
        }
        return true;
      },
      3000, "completions of the stopped jobs");

  // STOPPED JOBS, DIES STILL HELD
  // A job stopped while its step waits for its die completes at once, with method 0 because
  // its first step has run, no read and no pass.
  unsigned deadlines_in_burst = 0;
  uint64_t last_stop = 0;
  for (const auto& entry : die_of) {
    const unsigned tag = entry.first;
    const std::vector<size_t> found = completionsOf(tag);
    const std::string name = "tag " + std::to_string(tag);
    if (!stopped(tag)) {
      if (!found.empty()) env.error(name + " completed while its die was held");
      continue;
    }
    if (found.size() != 1) {
      env.error(name + " has " + std::to_string(found.size()) + " completions while its die is held");
      continue;
    }
    const Completion& done = env.completions[found[0]];
    const unsigned status = aborted.count(tag) ? kAborted : kDeadline;
    if (done.status != status || done.pass != 0 || done.method != kMethodFirst || done.reads != 0 ||
        done.table_step != 0 || done.clamp || done.untrusted || done.hit != expected_hit[tag]) {
      std::ostringstream text;
      text << name << " completed " << statusName(done.status) << " pass " << done.pass << " method "
           << done.method << " reads " << done.reads << " step " << done.table_step << " clamp " << done.clamp
           << " untrusted " << done.untrusted << " hit " << done.hit << ", expected " << statusName(status)
           << " method " << kMethodFirst << " with no read and hit " << expected_hit[tag];
      env.error(text.str());
    }
    const uint64_t at = env.completion_cycles[found[0]];
    if (status == kAborted) last_stop = std::max(last_stop, at);
    if (status == kDeadline && at >= burst_start && at <= burst_end + 64) ++deadlines_in_burst;
  }
  if (!((env.readRegister(reg::kIrqStatus) >> kIrqBadReq) & 1)) env.error("aborts of free tags raised no interrupt");
  env.checkCounters();
  if (env.cycle() >= hold_start + uint64_t(c.op_timeout) * c.usec_div) {
    env.error("the held dies reached the op timeout");
  }

  // RELEASE
  const uint64_t release = env.cycle();
  env.hold_die_status.clear();
  env.drain(2000000);
  unsigned ok = 0;
  for (const auto& entry : die_of) {
    const unsigned tag = entry.first;
    const std::vector<size_t> found = completionsOf(tag);
    const std::string name = "tag " + std::to_string(tag);
    if (found.size() != 1) {
      env.error(name + " has " + std::to_string(found.size()) + " completions");
      continue;
    }
    for (const OpRecord& op : env.ops) {
      if (stopped(tag) && op.header.ctx == tag) {
        env.error(name + " sent an op after it was stopped in its die queue");
        break;
      }
    }
    if (stopped(tag)) continue;
    const Completion& done = env.completions[found[0]];
    if (env.completion_cycles[found[0]] < release || done.status == kAborted || done.status == kDeadline ||
        done.reads == 0) {
      env.error(name + " completed " + std::string(statusName(done.status)) + " with " + std::to_string(done.reads) +
                " reads, expected a normal completion after the release");
    }
    ok += done.status == kOk ? 1 : 0;
  }

  // abort and deadline bounds
  const uint64_t bound = c.op_timeout + c.dec_deadline + 3;
  if (env.abort_latency_max > bound * c.usec_div) env.error("abort-to-completion above the bound");
  if (env.deadline_lateness_max > bound) env.error("deadline-to-completion above the bound");
  if (env.abort_latency.size() != aborted.size()) {
    env.error(std::to_string(env.abort_latency.size()) + " aborts measured, " + std::to_string(aborted.size()) +
              " jobs aborted");
  }

  std::ostringstream note;
  note << aborted.size() << " queued jobs aborted, " << burst.size() << " aborts with " << longest_run
       << " in consecutive cycles and " << refused << " cycles refused, " << deadlines_in_burst
       << " deadlines completed in the burst, abort-to-completion max " << env.abort_latency_max
       << " cycles, last aborted job " << (last_stop > burst_start ? last_stop - burst_start : 0)
       << " cycles after the first abort, " << ok << " OK after the release";
  const bool scenario = before_deadlines && aborted.size() >= 36 && longest_run >= 32 && deadlines_in_burst >= 1;
  return finish(env, scenario, note.str());
}

TestResult testTableCommit(uint64_t seed) {
  TopEnv env(baseOptions(seed));
  if (!bringUp(env)) return finish(env, false, "bring-up");
  env.channel.setRetention(30, 300, 3.0);
  env.channel.setRetention(31, 310, 3.0);
  for (unsigned pt = 0; pt < 4; ++pt) env.send(readRequest(pt, 30, 300, 5 + pt, pt));
  env.runUntil([&] { return env.first_op_cycle.size() >= 4; }, 100000, "first ops");
  env.run(300);

  // new table in the free shadow bank: steps in the other order
  TableBank bank = env.defaultTables();
  for (unsigned pt = 0; pt < 4; ++pt) {
    for (unsigned s = 0; s < kRetrySteps; ++s) bank.retry[pt][s] = retryStep(kRetrySteps - 1 - s);
  }
  env.loadTables(bank);
  env.loadSoftFirmware();
  env.apbDrain();
  const bool committed = env.commitBank();
  bool refused_write = false;
  bool refused_commit = false;
  const uint32_t bank_status = env.readRegister(reg::kBank);
  env.apbWrite(reg::kRetryLength, 8, [&](bool slverr) { refused_write = slverr; });
  env.apbDrain();
  env.apbWrite(reg::kBank, 1, [&](bool slverr) { refused_commit = slverr; });
  env.apbDrain();
  const bool jobs_running = env.liveJobs() > 0;
  for (unsigned pt = 0; pt < 4; ++pt) env.send(readRequest(4 + pt, 31, 310, 5 + pt, pt));
  env.drain(2000000);
  const uint32_t bank_idle = env.readRegister(reg::kBank);
  bool accepted_later = false;
  env.apbWrite(reg::kRetryLength, 8, [&](bool slverr) { accepted_later = !slverr; });
  env.apbDrain();
  if (jobs_running) {
    if (!((bank_status >> 1) & 1)) env.error("BANK.shadow_busy clear while old-bank jobs run");
    if (!refused_write) env.error("table write to a busy shadow bank accepted");
    if (!refused_commit) env.error("commit with a busy shadow bank accepted");
  }
  if ((bank_idle >> 1) & 1) env.error("BANK.shadow_busy set with no jobs");
  if (!accepted_later) env.error("table write refused after the old bank drained");
  return finish(env, committed && jobs_running, "");
}

TestResult testRegisters(uint64_t seed) {
  TopEnv env(baseOptions(seed));
  env.resetDut(8);
  struct Reset {
    uint16_t address;
    uint32_t value;
    const char* name;
  };
  const Reset resets[] = {
      {reg::kId, reg::kIdValue, "ID"},      {reg::kCtrl, 0, "CTRL"},
      {reg::kBank, 0, "BANK"},              {reg::kStepBudget, 8, "STEP_BUDGET"},
      {reg::kTimeBudget, 10000, "TIME_BUDGET"}, {reg::kOpTimeout, 200, "OP_TIMEOUT"},
      {reg::kDecDeadline, 100, "DEC_DEADLINE"}, {reg::kTrust, 400, "TRUST"},
      {reg::kErasedOnes, 36800, "ERASED_ONES"}, {reg::kPiOnes, 64, "PI_ONES"},
      {reg::kSched, 0x1008, "SCHED"},       {reg::kZone0, 192, "ZONE0"},
      {reg::kZone1, 384, "ZONE1"},          {reg::kZone2, 576, "ZONE2"},
      {reg::kUsecDiv, 320, "USEC_DIV"},     {reg::kIrqStatus, 0, "IRQ_STATUS"},
      {reg::kIrqEnable, 0, "IRQ_ENABLE"},   {reg::kStatus, 0, "STATUS"},
      {reg::kValleyCfg, 0x123, "VALLEY_CFG"},  {reg::kValleySat, 0xffff, "VALLEY_SAT"},
      {reg::kVersion, reg::kVersionValue, "VERSION"},
      {reg::kWlLast, reg::kWlLastReset, "WL_LAST"}, {reg::kInterpCfg, reg::kInterpCfgReset, "INTERP_CFG"},
      {reg::kTempCfg, reg::kTempCfgReset, "TEMP_CFG"}, {reg::kPlaneCfg, reg::kPlaneCfgReset, "PLANE_CFG"},
  };
  for (const Reset& r : resets) {
    bool slverr = false;
    const uint32_t value = env.readRegister(r.address, &slverr);
    if (value != r.value || slverr) {
      env.error(std::string(r.name) + " reads " + std::to_string(value) + " after reset, expected " +
                std::to_string(r.value));
    }
  }
  for (unsigned w = 0; w < 32; ++w) {
    bool slverr = false;
    const uint32_t value = env.readRegister(uint16_t(reg::kDieTemp + 4 * w), &slverr);
    if (value != 0x19191919 || slverr) {
      env.error("DIE_TEMP word " + std::to_string(w) + " reads " + std::to_string(value) + " after reset");
    }
  }
  const uint32_t build = env.readRegister(reg::kBuild);
  const uint32_t expected_build = 128 | (g_lean_build ? 0 : (3u << 24));
  if (build != expected_build) env.error("BUILD reads " + std::to_string(build));
  // COUNTER 0 to 28, the last at 0x0F0
  for (unsigned n = 0; n <= kCntPlaneSingle; ++n) {
    bool slverr = false;
    if (env.readRegister(uint16_t(reg::kCounterBase + 4 * n), &slverr) != 0 || slverr) {
      env.error("counter " + std::to_string(n) + " not zero or refused after reset");
    }
  }

  // refused accesses
  auto refused = [&](uint16_t address, uint32_t data, unsigned strobe, const char* what) {
    bool slverr = false;
    env.apbWrite(address, data, [&](bool e) { slverr = e; }, strobe);
    env.apbDrain();
    if (!slverr) env.error(std::string(what) + " got no PSLVERR");
  };
  refused(reg::kId, 0, 0xf, "write to ID");
  refused(reg::kBuild, 0, 0xf, "write to BUILD");
  refused(reg::kVersion, 0x0200, 0xf, "write to VERSION");
  refused(0x00f4, 1, 0xf, "write to unmapped offset 0x0F4");
  refused(0x00fc, 1, 0xf, "write to unmapped offset 0x0FC");
  refused(0x0184, 1, 0xf, "write to unmapped offset 0x184");
  refused(0x3ffc, 1, 0xf, "write to unmapped offset 0x3FFC");
  refused(uint16_t(reg::kDieTemp + 1), 1, 0xf, "unaligned write into DIE_TEMP");
  refused(uint16_t(reg::kDieTemp + 4), 1, 0x1, "partial-strobe write to DIE_TEMP");
  refused(reg::kTrust, 7, 0x3, "partial-strobe write");
  refused(uint16_t(reg::kTrust + 2), 7, 0xf, "unaligned write");
  refused(reg::kDieCmd, 5, 0xf, "DIE_CMD with command 0");
  if (env.readRegister(reg::kTrust) != 400) env.error("partial-strobe write changed TRUST");
  bool slverr = false;
  const uint32_t version = env.readRegister(reg::kVersion, &slverr);
  if (version != reg::kVersionValue || slverr) env.error("VERSION reads " + std::to_string(version) + " after a write");
  for (uint16_t address : {uint16_t(0x00f4), uint16_t(0x00f8), uint16_t(0x00fc), uint16_t(0x0184), uint16_t(0x0188),
                           uint16_t(0x0200), uint16_t(0x1000), uint16_t(0x3ffc)}) {
    const uint32_t value = env.readRegister(address, &slverr);
    if (!slverr || value != 0) {
      env.error("read of unmapped offset " + std::to_string(address) + " gave no PSLVERR or non-zero data");
    }
  }
  if (env.readRegister(uint16_t(reg::kDieTemp + 4), &slverr) != 0x19191919 || slverr) {
    env.error("DIE_TEMP word 1 changed by a refused write");
  }
  if (env.readRegister(reg::kLevelMap, &slverr) != 0 || slverr) env.error("table window read not 0 without error");
  if (env.readRegister(reg::kDieCmd, &slverr) != 0 || slverr) env.error("DIE_CMD read not 0 without error");
  env.readRegister(uint16_t(reg::kTrust + 1), &slverr);
  if (!slverr) env.error("unaligned read got no PSLVERR");

  // read-write fields
  struct Field {
    uint16_t address;
    uint32_t mask;
  };
  const Field fields[] = {{reg::kCtrl, 0x1},          {reg::kStepBudget, 0x3f}, {reg::kTimeBudget, 0xffff},
                          {reg::kOpTimeout, 0xffff},  {reg::kDecDeadline, 0xffff}, {reg::kTrust, 0xfff},
                          {reg::kErasedOnes, 0xffff}, {reg::kPiOnes, 0xffff},   {reg::kSched, 0xffff},
                          {reg::kZone0, 0x3ff},       {reg::kZone1, 0x3ff},     {reg::kZone2, 0x3ff},
                          {reg::kIrqEnable, 0xfff},   {reg::kValleyCfg, kValleyCfgFields},
                          {reg::kValleySat, 0xffff},  {reg::kWlLast, 0x3ff},    {reg::kInterpCfg, reg::kInterpCfgFields},
                          {reg::kTempCfg, reg::kTempCfgFields}};
  for (const Field& f : fields) {
    const uint32_t pattern = 0xa5a5a5a5u & f.mask;
    env.apbWrite(f.address, pattern | ~f.mask);
    env.apbDrain();
    const uint32_t value = env.readRegister(f.address);
    if (value != pattern) {
      env.error("register " + std::to_string(f.address) + " reads " + std::to_string(value) +
                " after writing " + std::to_string(pattern | ~f.mask));
    }
  }

  // the edge bit, which the pattern above leaves clear
  env.apbWrite(reg::kInterpCfg, 0x5a5a5a5au);
  env.apbDrain();
  const uint32_t interp_cfg = env.readRegister(reg::kInterpCfg);
  if (interp_cfg != 0xa02) env.error("INTERP_CFG reads " + std::to_string(interp_cfg) + " after writing 0x5A5A5A5A");
  env.apbWrite(reg::kInterpCfg, reg::kInterpCfgReset);
  env.apbDrain();

  // TEMP_CFG with T_ref negative, then back to its reset value
  env.apbWrite(reg::kTempCfg, 0x5a5a9c5bu);
  env.apbDrain();
  const uint32_t temp_cfg = env.readRegister(reg::kTempCfg);
  if (temp_cfg != 0x9c01) env.error("TEMP_CFG reads " + std::to_string(temp_cfg) + " after writing 0x5A5A9C5B");
  env.apbWrite(reg::kTempCfg, reg::kTempCfgReset);
  env.apbDrain();

  // DIE_TEMP: each word read in the access right after its write, whose value reaches the
  // units only three cycles later, then every word again
  std::array<uint32_t, 32> temperatures{};
  for (unsigned w = 0; w < 32; ++w) {
    temperatures[w] = 0x80ff7f00u ^ (0x01030507u * (w + 1));
    const uint16_t address = uint16_t(reg::kDieTemp + 4 * w);
    env.apbWrite(address, temperatures[w]);
    env.apbRead(address, [&env, w, expected = temperatures[w]](uint32_t data, bool error) {
      if (data != expected || error) {
        env.error("DIE_TEMP word " + std::to_string(w) + " reads " + std::to_string(data) +
                  " in the access after its write of " + std::to_string(expected));
      }
    });
  }
  env.apbDrain();
  for (unsigned w = 0; w < 32; ++w) {
    const uint32_t value = env.readRegister(uint16_t(reg::kDieTemp + 4 * w));
    if (value != temperatures[w]) env.error("DIE_TEMP word " + std::to_string(w) + " reads " + std::to_string(value));
  }
  // two writes of one word back to back, then the read
  env.apbWrite(reg::kDieTemp, 0x11223344u);
  env.apbWrite(reg::kDieTemp, 0xe0d0c0b0u);
  env.apbRead(reg::kDieTemp, [&env](uint32_t data, bool) {
    if (data != 0xe0d0c0b0u) env.error("DIE_TEMP word 0 reads " + std::to_string(data) + " after two writes");
  });
  env.apbDrain();
  for (unsigned w = 0; w < 32; ++w) env.apbWrite(uint16_t(reg::kDieTemp + 4 * w), 0x19191919);
  env.apbDrain();

  // interrupt from a duplicate tag, cleared by W1C
  env.waitReady();
  env.loadFirmware();
  writeValleyConfig(env, 0x023);
  env.apbWrite(reg::kIrqEnable, 1u << kIrqDupTag);
  env.apbDrain();
  if (env.irq()) env.error("irq high with nothing pending");
  env.channel.setRetention(40, 400, 40.0);
  env.send(readRequest(7, 40, 400, 1, 3));
  env.send(readRequest(7, 41, 400, 1, 0));
  env.runUntil([&] { return env.pendingRequests() == 0; }, 10000, "requests taken");
  env.run(8);
  const uint32_t status = env.readRegister(reg::kIrqStatus);
  if (!(status & 1) || !env.irq()) env.error("duplicate tag raised no interrupt");
  env.apbWrite(reg::kIrqStatus, 1);
  env.apbDrain();
  env.run(2);
  if (env.irq() || (env.readRegister(reg::kIrqStatus) & 1)) env.error("IRQ_STATUS write of one did not clear");
  env.drain(2000000);

  // counters clear on write
  env.checkCounters();
  env.apbWrite(uint16_t(reg::kCounterBase + 4 * kCntCompletions), 0);
  env.apbDrain();
  if (env.readRegister(uint16_t(reg::kCounterBase + 4 * kCntCompletions)) != 0) {
    env.error("counter write did not clear it");
  }
  env.model.count[kCntCompletions] = 0;
  return finish(env, true, "");
}

TestResult testResetTraffic(uint64_t seed) {
  TopEnv env(baseOptions(seed));
  if (!bringUp(env)) return finish(env, false, "bring-up");
  Traffic t;
  t.jobs = 60;
  t.dies = 48;
  setRetention(env, t.dies, t.blocks);
  unsigned resets = 0;
  for (unsigned round = 0; round < 3; ++round) {
    unsigned sent = 0;
    randomTraffic(env, t, sent);
    env.run(200 + env.rng() % 800);
    if (round < 2) {
      if (env.liveJobs() > 0) ++resets;
      env.resetDut(2 + unsigned(env.rng() % 12));
      if (!env.waitReady() || !env.loadFirmware()) break;
      writeValleyConfig(env, 0x023);
    }
  }
  return finish(env, resets >= 1, std::to_string(resets) + " resets with jobs live");
}

TestResult testFirstCycle(uint64_t seed) {
  EnvOptions o = baseOptions(seed);
  o.req_gap = 0;
  TopEnv env(o);
  if (!bringUp(env)) return finish(env, false, "bring-up");
  env.send(readRequest(1, 2, 3, 4, 1));
  env.run(100);
  env.resetDut(6);

  // every port in the first cycle after reset
  OpStatus stale;
  stale.ctx = 5;
  stale.die = 3;
  stale.type = kOpRead;
  env.injectStatus(stale, false);
  DecodeReport report;
  report.ctx = 6;
  report.ones = 2000;
  env.injectReport(report);
  env.send(readRequest(9, 2, 3, 4, 1));
  env.sendErase(0, 999);
  uint32_t id = 0;
  env.apbRead(reg::kId, [&](uint32_t data, bool) { id = data; });
  env.first_cycle_probe = true;
  env.tick();
  if (!env.opstAccepted()) env.error("s_opst not accepted in the first cycle after reset");
  if (!env.hdecAccepted()) env.error("s_hdec not accepted in the first cycle after reset");
  env.tick();
  if (env.apbBusy()) env.error("APB access not completed in the first two cycles after reset");
  if (id != reg::kIdValue) env.error("ID read in the first cycle after reset gave " + std::to_string(id));
  env.writeScalars(o.config);
  env.loadTables(env.defaultTables());
  env.loadSoftFirmware();
  env.apbWrite(reg::kBank, 1);
  env.apbDrain();
  writeValleyConfig(env, 0x023);
  env.apbDrain();
  env.waitReady();
  env.drain(1000000);
  const uint32_t stale_status = env.readRegister(uint16_t(reg::kCounterBase + 4 * kCntStaleStatus));
  const uint32_t stale_decode = env.readRegister(uint16_t(reg::kCounterBase + 4 * kCntStaleDecode));
  if (stale_status != 1) env.error("STALE_STATUS reads " + std::to_string(stale_status) + ", expected 1");
  if (stale_decode != 1) env.error("STALE_DECODE reads " + std::to_string(stale_decode) + ", expected 1");
  const Completion* c = completionOf(env, 9);
  const bool completed = c && c->status == kOk;

  // VERSION in the first cycle after a second reset
  env.resetDut(6);
  uint32_t version = 0;
  bool version_error = true;
  env.apbRead(reg::kVersion, [&](uint32_t data, bool slverr) {
    version = data;
    version_error = slverr;
  });
  env.first_cycle_probe = true;
  env.tick();
  env.tick();
  if (env.apbBusy()) env.error("VERSION read not completed in the first two cycles after reset");
  if (version != reg::kVersionValue || version_error) {
    env.error("VERSION read in the first cycle after reset gave " + std::to_string(version) +
              (version_error ? " with PSLVERR" : ""));
  }
  return finish(env, completed, "");
}

TestResult testRestore(uint64_t seed, bool both_banks) {
  TopEnv env(baseOptions(seed));
  if (!bringUp(env)) return finish(env, false, "bring-up");
  if (both_banks && !env.loadFirmware()) return finish(env, false, "second bank");
  env.channel.setRetention(50, 500, 1.5);
  env.send(readRequest(0, 50, 500, 1, 2));
  env.drain(1000000);
  env.apbWrite(reg::kDieCmd, 50 | (kDieRestore << 8));
  env.run(2000);
  // the die loses its offsets, which firmware reports with an invalidate
  env.apbWrite(reg::kDieCmd, 50 | (kDieInvalidate << 8), [&env](bool) { env.scrambleDie(50); });
  env.run(200);
  env.send(readRequest(1, 50, 500, 2, 2));
  env.drain(1000000);
  // automatic restore when the die goes idle
  env.apbWrite(reg::kCtrl, 1);
  env.apbDrain();
  env.send(readRequest(2, 50, 500, 3, 2));
  env.drain(1000000);
  env.run(3000);
  unsigned restores = 0;
  for (const OpRecord& op : env.ops) restores += op.header.type == kOpRestore ? 1 : 0;
  env.send(readRequest(3, 50, 500, 4, 2));
  return finish(env, restores >= 2, std::to_string(restores) + " RESTORE ops");
}

// A die-invalidate while an op of the job holding the die is outstanding. Every level
// becomes unknown and stays unknown when the held status returns OK, and the step is
// repeated at the same offsets under a new step number: SET_OFFSETS again, then READ.
struct TaintCase {
  unsigned tag = 0;
  unsigned die = 0;
  unsigned op_type = kOpSetOffsets;
  unsigned op_index = 0;  // which op of that type in the job
  size_t invalidate_op = 0;
  bool reached = false;
};

void taintAt(TopEnv& env, TaintCase& t) {
  const auto count_ops = [&] {
    unsigned n = 0;
    for (const OpRecord& op : env.ops) n += op.header.ctx == t.tag && op.header.type == t.op_type ? 1 : 0;
    return n;
  };
  env.runUntil([&] { return env.accept_cycle.count(t.tag) != 0; }, 20000, "read accepted");
  const bool seen = env.runUntil([&] { return count_ops() > t.op_index || !env.model.live(t.tag); }, 400000,
                                 "op to taint");
  if (!seen || !env.model.live(t.tag)) return;
  env.hold_status = true;
  bool refused = true;
  env.apbWrite(reg::kDieCmd, t.die | (kDieInvalidate << 8), [&](bool slverr) {
    refused = slverr;
    env.forgetLevels(t.die);
    env.model.onTaint(t.tag, true);
  });
  env.apbDrain();
  if (refused) env.error("DIE_CMD invalidate refused");
  t.invalidate_op = env.ops.size();
  t.reached = env.model.live(t.tag);
  env.run(200);
  env.hold_status = false;
}

TestResult testInvalidateOutstanding(uint64_t seed) {
  TopEnv env(baseOptions(seed));
  if (!bringUp(env)) return finish(env, false, "bring-up");
  std::vector<TaintCase> cases(3);
  cases[0].tag = 0;
  cases[0].die = 60;
  cases[0].op_type = kOpSetOffsets;  // the first step's SET_OFFSETS
  cases[1].tag = 1;
  cases[1].die = 61;
  cases[1].op_type = kOpRead;  // the READ of table step 2
  cases[1].op_index = 2;
  cases[2].tag = 2;
  cases[2].die = 62;
  cases[2].op_type = kOpSetOffsets;  // a table step's SET_OFFSETS
  cases[2].op_index = 2;
  for (TaintCase& t : cases) {
    env.channel.setRetention(t.die, 600 + t.die, 3.0);
    env.send(readRequest(t.tag, t.die, 600 + t.die, 21, 3));
    taintAt(env, t);
    env.drain(1000000);
  }

  unsigned reached = 0;
  std::ostringstream note;
  for (const TaintCase& t : cases) {
    if (!t.reached) continue;
    ++reached;
    // The first op of the job after the invalidate must set the offsets again
    unsigned first_type = 99;
    for (size_t n = t.invalidate_op; n < env.ops.size() && first_type == 99; ++n) {
      if (env.ops[n].header.ctx == t.tag) first_type = env.ops[n].header.type;
    }
    if (first_type != kOpSetOffsets) {
      env.error("tag " + std::to_string(t.tag) + ": first op after the invalidate has type " +
                std::to_string(first_type) + ", expected SET_OFFSETS");
    }
    const Completion* c = completionOf(env, t.tag);
    if (!c) continue;
    note << " tag " << t.tag << " " << statusName(c->status) << " reads " << c->reads << ";";
  }
  return finish(env, reached == cases.size(), std::to_string(reached) + " of 3 steps tainted;" + note.str());
}

// VALLEY STAGE
std::string valleyNote(const TopEnv& env) {
  const RefModel::ValleyTally& v = env.model.valley;
  std::ostringstream text;
  text << v.searches << " searches, " << v.probes << " probes (first up " << v.first_up << ", down " << v.first_down
       << "), " << v.fits << " estimates (" << v.concave << " flat or concave, " << v.missing
       << " with a neighbour missing), " << v.clamped << " clamped, " << v.at_earlier << " at an earlier read, "
       << v.repeats << " repeats, passes " << v.pass_probe << " at a probe, " << v.pass_final << " at the estimate and "
       << v.pass_repeat << " at the repeat, " << v.after_pass << " begun on a pass (" << v.after_defaults
       << " at the defaults), " << v.passed_complete << " completed at an estimate after every codeword passed, "
       << v.ended_early << " ended early (" << v.ended_fault << " on an op fault)";
  return text.str();
}

// Recovery at the estimate and a pass at a probe that goes on to the estimate, steering to
// both sides, a flat landscape and a monotone one that runs out of probes. Every probe and estimate is checked on m_op
// against the model, and every completion field on m_cpl.
TestResult testValleyPaths(uint64_t seed) {
  TopEnv env(valleyOptions(seed));
  if (!valleyBringUp(env)) return finish(env, false, "bring-up");
  std::vector<Landscape> landscapes;
  auto add = [&](unsigned die, int level7, unsigned floor, unsigned slope) -> Landscape& {
    Landscape l;
    l.die = die;
    l.block = 800 + die;
    l.target = lsbTarget(level7);
    l.floor = floor;
    l.slope = slope;
    landscapes.push_back(l);
    return landscapes.back();
  };
  add(80, -39, 30, 8);                      // fit lands on the target
  add(81, -36, 20, 8);                      // passes at the first probe, then reads the estimate
  add(82, 0, 80, 0).flat = true;            // flat, estimate is the first failed read
  add(83, -60, 30, 2);                      // better at every probe, runs out
  Landscape& up = add(84, -24, 34, 10);     // first probe upward
  up.use_ones = true;
  up.ones_bias = 800;
  Landscape& down = add(85, -39, 30, 8);    // first probe downward from a negative disparity
  down.use_ones = true;
  down.ones_bias = -800;
  // Codeword 0 passes at the first read, so it is outside the fixed set: its syndrome and
  // its low ones count must not enter the metrics or the disparity, which points upward.
  Landscape& outside = add(86, -24, 34, 10);
  outside.use_ones = true;
  outside.ones_bias = 100;
  outside.easy = 1;
  installLandscapes(env, &landscapes);
  for (size_t n = 0; n < landscapes.size(); ++n) {
    env.send(readRequest(unsigned(n), landscapes[n].die, landscapes[n].block, 3 + unsigned(n), 0));
  }
  env.drain(3000000);
  const RefModel::ValleyTally& v = env.model.valley;
  const bool scenario = v.searches >= 7 && v.pass_final >= 1 && v.pass_probe >= 1 && v.first_up >= 2 &&
                        v.first_down >= 1 && v.concave >= 1 && v.missing >= 1 && v.at_earlier >= 1;
  return finish(env, scenario, valleyNote(env));
}

// Legal ranges that cut the search at both ends. LSB level 7 may not go below -38, and CSB
// starts from a table step at +10 with a first probe upward into a ceiling.
TestResult testValleyClamp(uint64_t seed) {
  TopEnv env(valleyOptions(seed));
  TableBank bank = env.defaultTables();
  bank.level_map[7].minimum = -38;
  bank.level_map[3].maximum = 12;
  bank.level_map[11].maximum = 14;
  bank.length[1] = 1;
  bank.retry[1][0] = LevelOffsets{};
  bank.retry[1][0][3] = 10;
  bank.retry[1][0][11] = 10;
  if (!valleyBringUp(env, &bank)) return finish(env, false, "bring-up");
  std::vector<Landscape> landscapes;
  Landscape low;
  low.die = 90;
  low.block = 900;
  low.target = lsbTarget(-44);
  low.floor = 30;
  low.slope = 8;
  landscapes.push_back(low);
  Landscape high;
  high.die = 91;
  high.block = 910;
  high.target[3] = 20;
  high.target[11] = 30;
  high.floor = 30;
  high.slope = 4;
  high.use_ones = true;
  high.ones_bias = 500;
  landscapes.push_back(high);
  installLandscapes(env, &landscapes);
  env.send(readRequest(0, 90, 900, 5, 0));
  env.send(readRequest(1, 91, 910, 5, 1));
  env.drain(3000000);
  const Completion* c_low = completionOf(env, 0);
  const Completion* c_high = completionOf(env, 1);
  const bool scenario = env.model.valley.clamped >= 2 && c_low && c_low->clamp && c_high && c_high->clamp;
  return finish(env, scenario, valleyNote(env));
}

// An abort and a deadline that land while the job probes, and a table reload with a commit
// while searches run. Running jobs keep their bank, later jobs take the new weights.
TestResult testValleyInterrupts(uint64_t seed) {
  TopEnv env(evenStepOptions(seed));
  if (!valleyBringUp(env)) return finish(env, false, "bring-up");
  std::vector<Landscape> landscapes;
  for (unsigned die = 100; die < 108; ++die) {
    Landscape l;
    l.die = die;
    l.block = 1000 + die;
    l.floor = 80;
    l.flat = true;
    landscapes.push_back(l);
  }
  installLandscapes(env, &landscapes);
  const auto reads_of = [&](unsigned tag) {
    unsigned n = 0;
    for (const OpRecord& op : env.ops) n += op.header.ctx == tag && op.header.type == kOpRead ? 1 : 0;
    return n;
  };

  // Timing of a whole flat ladder, for the deadline case
  env.send(readRequest(0, 100, 1100, 1, 0));
  env.runUntil([&] { return env.accept_cycle.count(0) != 0; }, 20000, "read accepted");
  const uint64_t start_usec = env.usec();
  uint64_t probe_usec = 0;
  env.runUntil([&] { return reads_of(0) >= 10 || !env.model.live(0); }, 2000000, "first probe of tag 0");
  probe_usec = env.usec() - start_usec + 4;
  env.drain(2000000);

  // Abort after the first probe, deadline just after the first probe's READ
  env.send(readRequest(1, 101, 1101, 1, 0));
  env.send(readRequest(2, 102, 1102, 1, 0, 0xf, true, unsigned(probe_usec)));
  env.runUntil([&] { return env.accept_cycle.count(1) != 0; }, 20000, "read accepted");
  env.runUntil([&] { return reads_of(1) >= 10 || !env.model.live(1); }, 2000000, "first probe of tag 1");
  env.send(abortRequest(1));

  // Reload the tables while jobs search: steeper weights in the new bank
  for (unsigned tag = 3; tag < 6; ++tag) env.send(readRequest(tag, 100 + tag, 1100 + tag, 1, 0));
  env.runUntil([&] { return env.accept_cycle.count(3) != 0; }, 20000, "read accepted");
  env.runUntil([&] { return reads_of(3) >= 10 || !env.model.live(3); }, 2000000, "first probe of tag 3");
  TableBank bank = env.defaultTables();
  for (unsigned level = 0; level < kQlcLevels; ++level) bank.level_map[level].weight = 56;
  env.loadTables(bank);
  env.loadSoftFirmware();
  env.apbDrain();
  const bool committed = env.commitBank();
  const bool searching = env.model.live(3) && env.model.live(4);
  for (unsigned tag = 6; tag < 8; ++tag) env.send(readRequest(tag, 100 + tag, 1100 + tag, 1, 0));
  env.drain(3000000);

  const Completion* aborted = completionOf(env, 1);
  const Completion* expired = completionOf(env, 2);
  const bool scenario = aborted && aborted->status == kAborted && aborted->method == kMethodValley && expired &&
                        expired->status == kDeadline && expired->method == kMethodValley && committed && searching;
  std::ostringstream note;
  note << "abort " << (aborted ? statusName(aborted->status) : "none") << " method "
       << (aborted ? aborted->method : 9) << ", deadline " << (expired ? statusName(expired->status) : "none")
       << " method " << (expired ? expired->method : 9) << " at a " << probe_usec << " us budget, commit "
       << (committed ? "taken" : "refused") << (searching ? " while searching" : "") << "; " << valleyNote(env);
  return finish(env, scenario, note.str());
}

// A zone learned at one target, then the page moves: the next read hits, fails at the cached
// offsets and at the defaults, runs the table, and recovers in the valley stage.
TestResult testValleyHitWorse(uint64_t seed) {
  TopEnv env(valleyOptions(seed));
  if (!valleyBringUp(env)) return finish(env, false, "bring-up");
  std::vector<Landscape> landscapes(1);
  landscapes[0].die = 110;
  landscapes[0].block = 1210;
  landscapes[0].target = lsbTarget(-36);
  landscapes[0].floor = 20;
  landscapes[0].slope = 8;
  installLandscapes(env, &landscapes);
  env.send(readRequest(0, 110, 1210, 20, 0));
  env.drain(2000000);
  landscapes[0].target = lsbTarget(-39);
  landscapes[0].floor = 30;
  env.send(readRequest(1, 110, 1210, 21, 0));
  env.drain(2000000);
  const Completion* warm = completionOf(env, 0);
  const Completion* worse = completionOf(env, 1);
  const bool scenario = warm && warm->status == kOk && !warm->hit && worse && worse->hit &&
                        worse->status == kOk && worse->method == kMethodValley;
  std::ostringstream note;
  if (worse) note << "second read " << statusName(worse->status) << " hit " << worse->hit << " method " << worse->method;
  return finish(env, scenario, note.str() + "; " + valleyNote(env));
}

// STEERING
// VALLEY_CFG of the steering cases: five probes one shift apart, with steering reads and
// jumps in shifts
unsigned steeringConfig(unsigned reads, unsigned first_jump, unsigned largest_jump) {
  return 0x115 | (reads << 12) | (first_jump << 16) | (largest_jump << 24);
}

constexpr unsigned kSteeringSat = 200;  // of 512 checks per 4,608-bit codeword

// One table step with level 7 at +6, so that an LSB page far below it starts saturated
TableBank steeringTables(const TopEnv& env) {
  TableBank bank = env.defaultTables();
  for (unsigned pt = 0; pt < kPageTypes; ++pt) {
    bank.length[pt] = 1;
    bank.retry[pt][0] = LevelOffsets{};
    for (unsigned level : env.channel.pageLevels(pt)) bank.retry[pt][0][level] = 6;
  }
  return bank;
}

bool steeringBringUp(TopEnv& env, const TableBank& bank, unsigned config) {
  if (!valleyBringUp(env, &bank)) return false;
  if (!writeValleyConfig(env, config)) env.error("VALLEY_CFG write refused");
  if (!writeValleySat(env, kSteeringSat)) env.error("VALLEY_SAT write refused");
  return env.errors() == 0;
}

// A page whose metric is lowest with every level at target, and whose ones count balances
// there too unless ones_target is moved
Landscape steeringLandscape(unsigned die, unsigned page_type, const QlcChannel& channel, int target) {
  Landscape l;
  l.die = die;
  l.block = 1300 + die;
  for (unsigned level : channel.pageLevels(page_type)) {
    l.target[level] = int8_t(target);
    l.ones_target[level] = int8_t(target);
  }
  l.floor = 4;
  l.slope = 6;
  l.use_ones = true;
  l.ones_slope = 20;
  return l;
}

std::string steeringNote(const TopEnv& env) {
  const RefModel::ValleyTally& v = env.model.valley;
  std::ostringstream text;
  text << v.steered << " steered, " << v.steering_reads << " steering reads (" << v.first_jumps << " first jumps, "
       << v.secants << " secants, " << v.guard_jumps << " guard jumps, " << v.bracketed
       << " bracket midpoints), ends: " << v.end_below << " below, " << v.end_balanced << " balanced, "
       << v.end_reads << " reads used, " << v.end_bracket << " bracket closed, " << v.end_no_change
       << " no change, " << v.end_no_metric << " no metric; passes " << v.pass_steering << " at a steering read ("
       << v.pass_steering_last << " last); first probe by flank " << v.first_by_flank << ", by disparity "
       << v.first_by_disparity << "; " << valleyNote(env);
  return text.str();
}

bool steeringNow(TopEnv& env, unsigned tag, size_t reads_done) {
  const Ladder* l = frontLadder(env, tag);
  return l && l->in_valley && l->steering && l->line.size() > reads_done;
}

// Steering cases one search at a time, each with its own VALLEY_CFG: secant and guard
// jumps, a capped disparity that needs the bracket, a balance above a still saturated
// valley, steering reads running out, a legal range that stops the moves, a codeword that
// passes at a steering read, a bracket closed to 1/16, and a job whose last codeword
// passes at a steering read and goes on to its estimate.
TestResult testValleySteering(uint64_t seed) {
  TopEnv env(valleyOptions(seed));
  // The CSB levels move together and stop at -15
  TableBank bank = steeringTables(env);
  for (unsigned level : {3u, 11u}) {
    bank.level_map[level].weight = 40;
    bank.level_map[level].minimum = -15;
  }
  // The MSB page moves level 1 alone, by almost 8 steps per shift, so that points 1/16
  // apart read different offsets
  for (unsigned level : {5u, 9u, 13u}) bank.level_map[level].weight = 0;
  bank.level_map[1].weight = 63;
  if (!steeringBringUp(env, bank, steeringConfig(7, 2, 4))) return finish(env, false, "bring-up");
  std::vector<Landscape> landscapes;
  landscapes.reserve(16);
  installLandscapes(env, &landscapes);
  unsigned tag = 0;
  const auto search = [&](const Landscape& l, unsigned page_type, unsigned config, unsigned mask) {
    landscapes.push_back(l);
    if (!writeValleyConfig(env, config)) env.error("VALLEY_CFG write refused");
    env.send(readRequest(tag, l.die, l.block, 3 + tag, page_type, mask));
    env.drain(3000000);
    return completionOf(env, tag++);
  };

  // secant and guard jumps from a linear disparity
  search(steeringLandscape(120, 0, env.channel, -40), 0, steeringConfig(7, 2, 4), 0xf);
  // a disparity that only gives its sign, on a page saturated everywhere: equal
  // disparities, then a bracket and its midpoints
  Landscape capped = steeringLandscape(121, 0, env.channel, -40);
  capped.ones_cap = 20;
  capped.ones_target[7] = -44;
  capped.floor = 110;
  search(capped, 0, steeringConfig(7, 2, 6), 0xf);
  // balance at -20 while the metric is still saturated there
  Landscape balance = steeringLandscape(122, 0, env.channel, -40);
  balance.ones_target[7] = -20;
  balance.slope = 8;
  search(balance, 0, steeringConfig(7, 2, 4), 0xf);
  // two steering reads, far from the valley
  search(steeringLandscape(123, 0, env.channel, -55), 0, steeringConfig(2, 1, 1), 0xf);
  // a CSB page whose legal range ends at -15 while its valley lies at -40
  Landscape floor = steeringLandscape(124, 1, env.channel, -40);
  search(floor, 1, steeringConfig(7, 2, 4), 0xf);
  // codeword 0 passes at a steering read, the others never pass
  Landscape partial = steeringLandscape(125, 0, env.channel, -40);
  partial.extra = {0, 60, 60, 60};
  search(partial, 0, steeringConfig(7, 2, 4), 0xf);
  // a disparity of one sign below offset 30 and the other above, never zero, on a page
  // saturated everywhere: bisection until the bracket ends are 1/16 apart
  Landscape narrow = steeringLandscape(118, 2, env.channel, 0);
  narrow.target[1] = -40;
  narrow.ones_target[1] = 30;
  narrow.ones_cap = 20;
  narrow.ones_bias = 10;
  narrow.floor = 130;
  search(narrow, 2, steeringConfig(7, 1, 3), 0xf);
  // a single codeword that passes at a steering read, after which the search goes on
  const Completion* single = search(steeringLandscape(126, 0, env.channel, -40), 0, steeringConfig(7, 2, 4), 0x1);

  const RefModel::ValleyTally& v = env.model.valley;
  const bool scenario = v.steered >= 6 && v.first_jumps >= 6 && v.secants >= 1 && v.guard_jumps >= 1 &&
                        v.bracketed >= 1 && v.end_below >= 1 && v.end_balanced >= 1 && v.end_reads >= 1 &&
                        v.end_bracket >= 1 &&
                        v.end_no_change >= 1 && v.pass_steering >= 2 && v.pass_steering_last >= 1 && single &&
                        single->status == kOk && single->method == kMethodValley;
  return finish(env, scenario, steeringNote(env));
}

// A decode that misses its deadline at the second steering read, and another at the first
// probe of a search. Neither step has a metric, so the first ends steering and the second
// leaves the fit without that neighbour.
TestResult testValleySteeringTimeout(uint64_t seed) {
  TopEnv env(valleyOptions(seed));
  if (!steeringBringUp(env, steeringTables(env), steeringConfig(7, 2, 4))) return finish(env, false, "bring-up");
  // The second page never decodes, so that its search reaches the probes
  std::vector<Landscape> landscapes = {steeringLandscape(127, 0, env.channel, -40),
                                       steeringLandscape(119, 0, env.channel, -40)};
  landscapes[1].extra = {80, 80, 80, 80};
  installLandscapes(env, &landscapes);
  bool at_steering = false;
  bool at_probe = false;
  env.drop_decode_hook = [&](unsigned ctx, unsigned codeword) {
    const Ladder* l = frontLadder(env, ctx);
    if (!l || !l->in_valley || l->final_read) return false;
    if (ctx == 0 && !at_steering && codeword == 1 && l->steering && l->line.size() == 2) {
      at_steering = true;
      return true;
    }
    if (ctx == 1 && !at_probe && codeword == 2 && !l->steering && l->samples.size() == 1) {
      at_probe = true;
      return true;
    }
    return false;
  };
  env.send(readRequest(0, 127, 1427, 3, 0));
  env.send(readRequest(1, 119, 1419, 4, 0));
  env.drain(4000000);
  const bool scenario = at_steering && at_probe && env.model.valley.end_no_metric >= 1 && env.model.valley.missing >= 1;
  return finish(env, scenario, steeringNote(env));
}

// A saturated ladder whose defaults read is lower than its table step. The search starts at
// the table step, and the running minimum restarts there. The first steering read moves a
// single shift and stays above the defaults read, and the second loses a decode, which ends
// steering. The fit's base must then be the table step or the first steering read, on the
// steering line, and never the defaults read. The table step sits at +16 and the slope is
// low, so that the metrics stay apart below the point where the syndrome weight levels off.
TestResult testValleyStartTimeout(uint64_t seed) {
  TopEnv env(valleyOptions(seed));
  TableBank bank = steeringTables(env);
  bank.retry[0][0][7] = 16;
  if (!steeringBringUp(env, bank, steeringConfig(7, 1, 4))) return finish(env, false, "bring-up");
  if (!writeValleySat(env, 150)) env.error("VALLEY_SAT write refused");
  Landscape page = steeringLandscape(117, 0, env.channel, -40);
  page.slope = 2;
  std::vector<Landscape> landscapes = {page};
  installLandscapes(env, &landscapes);
  bool dropped = false;
  bool defaults_lower = false;
  bool base_on_line = false;
  env.drop_decode_hook = [&](unsigned ctx, unsigned codeword) {
    const Ladder* l = frontLadder(env, ctx);
    if (!l || !l->in_valley || l->final_read || ctx != 0) return false;
    if (!dropped && codeword == 1 && l->steering && l->line.size() == 2 && l->records.size() == 3) {
      const Ladder::StepRecord& defaults = l->records[0];
      const Ladder::StepRecord& table = l->records[1];
      defaults_lower = defaults.complete && table.complete && table.table && defaults.metric < table.metric &&
                       defaults.metric >= l->saturated_at && l->records[2].metric > defaults.metric;
      dropped = true;
      return true;
    }
    if (dropped && !l->steering && l->samples.size() == 1 && l->records.size() == 4) {
      const size_t base = l->records[2].metric < l->records[1].metric ? 2 : 1;
      base_on_line = l->base_offsets == l->records[base].offsets && l->base_offsets != l->records[0].offsets;
    }
    return false;
  };
  env.send(readRequest(0, 117, 1417, 5, 0));
  env.drain(4000000);
  const RefModel::ValleyTally& v = env.model.valley;
  const bool scenario = dropped && defaults_lower && base_on_line && v.start_last_moved == 1 &&
                        v.end_no_metric == 1 && completionOf(env, 0);
  std::ostringstream note;
  note << (defaults_lower ? "defaults read lower than the saturated table step" : "defaults read not lower")
       << ", steering read 2 " << (dropped ? "timed out" : "not dropped") << ", base "
       << (base_on_line ? "on the steering line" : "off the steering line") << "; " << steeringNote(env);
  return finish(env, scenario, note.str());
}

// Abort, deadline and erase notify while a job steers. Steps are long and even, so that a
// time budget taken from one job ends another in the same steering read.
TestResult testValleySteeringInterrupts(uint64_t seed) {
  TopEnv env(evenStepOptions(seed));
  if (!steeringBringUp(env, steeringTables(env), steeringConfig(7, 1, 1))) return finish(env, false, "bring-up");
  std::vector<Landscape> landscapes;
  for (unsigned die = 100; die < 105; ++die) landscapes.push_back(steeringLandscape(die, 0, env.channel, -45));
  installLandscapes(env, &landscapes);

  // time from acceptance to the third steering read
  env.send(readRequest(0, 100, 1400, 1, 0));
  env.runUntil([&] { return env.accept_cycle.count(0) != 0; }, 20000, "read accepted");
  const uint64_t start_usec = env.usec();
  env.runUntil([&] { return steeringNow(env, 0, 3) || !env.model.live(0); }, 2000000, "third steering read of tag 0");
  const uint64_t steer_usec = env.usec() - start_usec;
  env.drain(2000000);

  // abort at the second steering read
  env.send(readRequest(1, 101, 1401, 1, 0));
  waitAccepted(env, 1);
  env.runUntil([&] { return steeringNow(env, 1, 2) || !env.model.live(1); }, 2000000, "steering of tag 1");
  const bool abort_steering = steeringNow(env, 1, 2);
  env.send(abortRequest(1));
  env.drain(2000000);

  // the time budget runs out in the third steering read
  bool deadline_steering = false;
  env.send(readRequest(2, 102, 1402, 1, 0, 0xf, true, unsigned(steer_usec + 2)));
  waitAccepted(env, 2);
  env.runUntil(
      [&] {
        if (env.model.live(2)) deadline_steering = steeringNow(env, 2, 1);
        return !env.model.live(2);
      },
      2000000, "deadline of tag 2");
  env.drain(2000000);

  // an erase of the block while it steers, then a read of the same zone
  env.send(readRequest(3, 103, 1403, 1, 0));
  waitAccepted(env, 3);
  env.runUntil([&] { return steeringNow(env, 3, 2) || !env.model.live(3); }, 2000000, "steering of tag 3");
  const bool erase_steering = steeringNow(env, 3, 2);
  env.sendErase(103, 1403);
  env.drain(3000000);
  env.send(readRequest(4, 103, 1403, 2, 0));
  env.drain(3000000);

  const Completion* aborted = completionOf(env, 1);
  const Completion* expired = completionOf(env, 2);
  const Completion* erased = completionOf(env, 3);
  const bool scenario = abort_steering && aborted && aborted->status == kAborted &&
                        aborted->method == kMethodValley && deadline_steering && expired &&
                        expired->status == kDeadline && expired->method == kMethodValley && erase_steering &&
                        erased && completionOf(env, 4);
  std::ostringstream note;
  note << "abort " << (abort_steering ? "while steering " : "") << (aborted ? statusName(aborted->status) : "none")
       << ", deadline " << (deadline_steering ? "while steering " : "")
       << (expired ? statusName(expired->status) : "none") << " at a " << steer_usec + 2
       << " us budget, erase " << (erase_steering ? "while steering" : "not while steering") << " then " << (erased ? statusName(erased->status) : "none") << "; "
       << steeringNote(env);
  return finish(env, scenario, note.str());
}

// A bank commit while searches steer, with new weights for later jobs, then a reset while
// searches run, an APB read and a request in the first cycle after it, and a search on the
// fresh block.
TestResult testValleySteeringReset(uint64_t seed) {
  EnvOptions o = valleyOptions(seed);
  o.req_gap = 0;
  TopEnv env(o);
  const TableBank first = steeringTables(env);
  if (!steeringBringUp(env, first, steeringConfig(7, 2, 4))) return finish(env, false, "bring-up");
  std::vector<Landscape> landscapes;
  for (unsigned die = 100; die < 112; ++die) landscapes.push_back(steeringLandscape(die, 0, env.channel, -40));
  installLandscapes(env, &landscapes);
  for (unsigned tag = 0; tag < 4; ++tag) env.send(readRequest(tag, 100 + tag, 1400 + tag, 1, 0));
  waitAccepted(env, 1);
  env.runUntil([&] { return steeringNow(env, 0, 0) && steeringNow(env, 1, 0); }, 2000000, "steering of tags 0 and 1");
  const bool commit_steering = steeringNow(env, 0, 0) && steeringNow(env, 1, 0);
  TableBank second = first;
  second.level_map[7].weight = 40;
  env.loadTables(second);
  env.loadSoftFirmware();
  env.apbDrain();
  const bool committed = env.commitBank();
  for (unsigned tag = 4; tag < 6; ++tag) env.send(readRequest(tag, 100 + tag, 1400 + tag, 1, 0));
  env.drain(3000000);
  const unsigned before_reset = unsigned(env.completions.size());

  for (unsigned tag = 6; tag < 10; ++tag) env.send(readRequest(tag, 100 + tag, 1400 + tag, 1, 0));
  waitAccepted(env, 6);
  env.runUntil([&] { return steeringNow(env, 6, 0) || !env.model.live(6); }, 2000000, "steering of tag 6");
  const bool reset_steering = steeringNow(env, 6, 0);
  env.resetDut(4);
  // Tables are undefined after reset, so no request goes in before they are loaded again
  uint32_t id = 0;
  env.apbRead(reg::kId, [&](uint32_t data, bool) { id = data; });
  env.first_cycle_probe = true;
  env.tick();
  env.tick();
  if (env.apbBusy()) env.error("APB access not completed in the first two cycles after reset");
  if (id != reg::kIdValue) env.error("ID read in the first cycle after reset gave " + std::to_string(id));
  if (!env.waitReady()) env.error("s_req not ready after the reset sweep");
  env.writeScalars(o.config);
  env.loadTables(first);
  env.loadSoftFirmware();
  env.apbDrain();
  if (!env.commitBank()) env.error("bank commit refused after reset");
  if (!writeValleyConfig(env, steeringConfig(7, 2, 4))) env.error("VALLEY_CFG write refused");
  if (!writeValleySat(env, kSteeringSat)) env.error("VALLEY_SAT write refused");
  env.send(readRequest(10, 110, 1410, 1, 0));
  env.send(readRequest(11, 111, 1411, 1, 0));
  env.drain(3000000);
  const Completion* after = completionOf(env, 11);
  const bool scenario = commit_steering && committed && before_reset == 6 && reset_steering && after &&
                        env.model.valley.steered >= 7;
  std::ostringstream note;
  note << "commit " << (committed ? "taken" : "refused") << (commit_steering ? " while steering" : "")
       << ", reset " << (reset_steering ? "while steering" : "not while steering") << ", search after reset "
       << (after ? statusName(after->status) : "none") << "; " << steeringNote(env);
  return finish(env, scenario, note.str());
}

// Searches of the valley run's one-step table for every page type on the channel model, with
// the measurement firmware's direction and steering. The saturation threshold keeps the
// measurement's share of the checks of a 4,608-bit codeword.
TestResult testValleyStart(uint64_t seed) {
  EnvOptions o = valleyOptions(seed);
  o.config.erased_ones = 4592;
  TopEnv env(o);
  if (!g_lean_build) env.error("the valley ladder of the model ends without soft read (--lean)");
  useMeasurementChannel(env);
  TableBank bank = measurementTables(env, true);
  if (!valleyBringUp(env, &bank)) return finish(env, false, "bring-up");
  env.apbWrite(reg::kStepBudget, 1);
  env.apbDrain();
  env.model.config.step_budget = 1;
  if (!writeValleyConfig(env, kMeasureValleyConfig)) env.error("VALLEY_CFG write refused");
  if (!writeValleySat(env, kMeasureValleySat * 512 / 4096)) env.error("VALLEY_SAT write refused");
  std::array<unsigned, kPageTypes> searched{};
  unsigned cases = 0;
  unsigned near = 0;
  for (unsigned round = 0; round < 2; ++round) {
    for (unsigned tag = 0; tag < 16; ++tag) {
      const unsigned die = unsigned(env.rng() % 128);
      const unsigned block = 3000 + 16 * round + tag;
      env.channel.setRetention(die, block, round == 0 ? 5.0 : 3.0);
      env.send(readRequest(tag, die, block, unsigned(env.rng() % 64), tag % kPageTypes));
    }
    env.drain(6000000);
  }
  for (const RefModel::ValleyEstimate& e : env.model.valley_estimates) {
    QlcAddress a;
    a.die = e.request.die;
    a.plane = e.request.plane;
    a.block = e.request.block;
    a.wordline = e.request.wordline;
    a.page_type = e.request.page_type;
    ++searched[a.page_type];
    const LevelOffsets best = env.channel.minErrorOffsets(a);
    for (unsigned level : env.channel.pageLevels(a.page_type)) {
      ++cases;
      near += std::abs(int(e.offsets[level]) - int(best[level])) <= 2 ? 1 : 0;
    }
  }
  // Every page type starts a search at its saturated table step
  const RefModel::ValleyTally& v = env.model.valley;
  bool every_page = true;
  for (unsigned pt = 0; pt < kPageTypes; ++pt) every_page &= searched[pt] >= 1 && v.start_last_page[pt] >= 1;
  std::ostringstream note;
  note << "searches by page type " << searched[0] << "/" << searched[1] << "/" << searched[2] << "/" << searched[3]
       << ", started at the table step " << v.start_last_page[0] << "/" << v.start_last_page[1] << "/"
       << v.start_last_page[2] << "/" << v.start_last_page[3] << " (" << v.start_last_moved
       << " with a lower step before it), " << near << " of " << cases << " levels within 2 steps (information); "
       << steeringNote(env);
  return finish(env, every_page && v.start_last_moved >= 1 && v.steered >= 4, note.str());
}

// REPEAT AT THE ESTIMATE
bool repeatOutstanding(TopEnv& env, unsigned tag) {
  const Ladder* l = frontLadder(env, tag);
  return l && l->in_valley && l->repeat && l->read_seen;
}

// The repeat's READ is out and its status has not come back
bool repeatReadOpen(TopEnv& env, unsigned tag) {
  if (!repeatOutstanding(env, tag)) return false;
  for (auto it = env.ops.rbegin(); it != env.ops.rend(); ++it) {
    if (it->header.ctx == tag && it->header.type == kOpRead) return it->status_cycle == 0;
  }
  return false;
}

std::string repeatNote(const TopEnv& env) {
  const RefModel::ValleyTally& v = env.model.valley;
  std::ostringstream text;
  text << v.at_earlier << " estimates at an earlier read, " << v.repeats << " repeats, " << v.pass_final
       << " passes at the estimate and " << v.pass_repeat << " at the repeat";
  return text.str();
}

// An estimate at the job's first failed read is read and repeated, and the job completes
// UNCORRECTABLE. A second page fails every valley decode up to the repeat and passes
// there, completing OK at the estimate's offsets, and a later read of its zone hits them.
TestResult testValleyRepeat(uint64_t seed) {
  TopEnv env(valleyOptions(seed));
  if (!valleyBringUp(env)) return finish(env, false, "bring-up");
  Landscape fit;
  fit.die = 41;
  fit.block = 1541;
  fit.target = lsbTarget(-39);
  fit.floor = 30;
  fit.slope = 8;
  std::vector<Landscape> landscapes = {flatPage(40), fit};
  installLandscapes(env, &landscapes);
  const auto page_hook = env.read_hook;
  std::map<unsigned, LevelOffsets> first_read;  // wordline -> offsets of its first decoded read
  env.read_hook = [&](const QlcAddress& a, const LevelOffsets& offsets, std::vector<uint64_t>& input,
                      unsigned& ones) {
    first_read.emplace(a.wordline, offsets);
    page_hook(a, offsets, input, ones);
  };
  env.fail_decode_hook = [&env](unsigned ctx) {
    const Ladder* l = frontLadder(env, ctx);
    return ctx == 1 && l && l->in_valley && !l->repeat;
  };

  env.send(readRequest(0, 40, 1540, 3, 0));
  env.drain(3000000);
  const unsigned earlier = env.model.valley.at_earlier;
  env.send(readRequest(1, 41, 1541, 4, 0));
  env.drain(3000000);
  LevelOffsets estimate{};
  const bool have_estimate = estimateOf(env, 1, estimate);
  // wordlines 4 and 9 share zone 0
  env.send(readRequest(2, 41, 1541, 9, 0));
  env.drain(2000000);

  const Completion* flat = completionOf(env, 0);
  const Completion* repeated = completionOf(env, 1);
  const Completion* later = completionOf(env, 2);
  const bool later_at_estimate =
      have_estimate && first_read.count(9) && samePageOffsets(env, 0, first_read[9], estimate);
  const RefModel::ValleyTally& v = env.model.valley;
  const bool scenario = earlier >= 1 && v.repeats >= 2 && v.pass_repeat >= 1 && flat &&
                        flat->status == kUncorrectable && flat->method == kMethodValley && repeated &&
                        repeated->status == kOk && repeated->method == kMethodValley && later && later->hit &&
                        later->status == kOk && later->method == kMethodFirst && later_at_estimate;
  std::ostringstream note;
  note << "flat page " << (flat ? statusName(flat->status) : "none") << " reads " << (flat ? flat->reads : 0)
       << ", repeated page " << (repeated ? statusName(repeated->status) : "none") << " method "
       << (repeated ? repeated->method : 9) << ", later read " << (later && later->hit ? "hit " : "missed ")
       << (later_at_estimate ? "at the estimate" : "off the estimate") << "; " << repeatNote(env);
  return finish(env, scenario, note.str());
}

// An abort and a deadline while the repeat's READ is out, and a die-invalidate of the read
// at the estimate and of the repeat. Steps are long and even, so that a time budget taken
// from one job ends another in the same step.
TestResult testValleyRepeatInterrupts(uint64_t seed) {
  TopEnv env(evenStepOptions(seed));
  if (!valleyBringUp(env)) return finish(env, false, "bring-up");
  std::vector<Landscape> landscapes;
  for (unsigned die = 42; die < 46; ++die) landscapes.push_back(flatPage(die));
  installLandscapes(env, &landscapes);

  // abort once the repeat's READ is out, timing the ladder up to it
  env.send(readRequest(0, 42, 1542, 1, 0));
  waitAccepted(env, 0);
  const uint64_t start_usec = env.usec();
  env.runUntil([&] { return repeatOutstanding(env, 0) || !env.model.live(0); }, 3000000, "repeat of tag 0");
  const uint64_t repeat_usec = env.usec() - start_usec;
  const bool abort_repeat = repeatReadOpen(env, 0);
  const unsigned abort_reads = abort_repeat ? frontLadder(env, 0)->reads : 0;
  env.send(abortRequest(0));
  env.drain(2000000);

  // the time budget runs out 6 us into the repeat's READ, which takes about 13 us
  bool deadline_passed = false;
  bool deadline_repeat = false;
  env.send(readRequest(1, 43, 1543, 1, 0, 0xf, true, unsigned(repeat_usec + 6)));
  waitAccepted(env, 1);
  env.runUntil(
      [&] {
        const JobModel* j = env.model.job(1);
        if (j && !deadline_passed && env.usec() >= j->deadline_usec) {
          deadline_passed = true;
          deadline_repeat = repeatReadOpen(env, 1);
        }
        return !j;
      },
      3000000, "deadline of tag 1");
  env.drain(2000000);

  // a die-invalidate of the READ at the estimate and of the repeat's READ: each is read
  // again at the same offsets
  const auto invalidate_at = [&](unsigned tag, unsigned die, bool at_repeat) {
    env.send(readRequest(tag, die, 1500 + die, 1, 0));
    waitAccepted(env, tag);
    env.runUntil(
        [&] {
          const Ladder* l = frontLadder(env, tag);
          return !l || (l->in_valley && l->final_read && l->repeat == at_repeat && l->read_seen);
        },
        3000000, "READ to invalidate");
    if (!env.model.live(tag)) return false;
    env.hold_status = true;
    env.invalidateDie(die);
    env.apbDrain();
    env.run(200);
    env.hold_status = false;
    env.drain(3000000);
    return true;
  };
  const bool estimate_tainted = invalidate_at(2, 44, false);
  const bool repeat_tainted = invalidate_at(3, 45, true);
  const Completion* aborted = completionOf(env, 0);
  const Completion* expired = completionOf(env, 1);
  const Completion* estimate_done = completionOf(env, 2);
  const Completion* repeat_done = completionOf(env, 3);

  const bool scenario = abort_repeat && aborted && aborted->status == kAborted &&
                        aborted->method == kMethodValley && aborted->reads == abort_reads && deadline_repeat &&
                        expired && expired->status == kDeadline && expired->method == kMethodValley &&
                        env.model.valley.repeats >= 4 && estimate_tainted && repeat_tainted &&
                        estimate_done && estimate_done->status == kUncorrectable && repeat_done &&
                        repeat_done->status == kUncorrectable;
  std::ostringstream note;
  note << "abort " << (abort_repeat ? "in the repeat " : "") << (aborted ? statusName(aborted->status) : "none")
       << " reads " << (aborted ? aborted->reads : 0) << " of " << abort_reads << ", deadline "
       << (deadline_repeat ? "in the repeat " : "") << (expired ? statusName(expired->status) : "none") << " at a "
       << repeat_usec + 6 << " us budget, invalidate at the estimate "
       << (estimate_done ? statusName(estimate_done->status) : "none") << " reads "
       << (estimate_done ? estimate_done->reads : 0) << ", at the repeat "
       << (repeat_done ? statusName(repeat_done->status) : "none") << " reads " << (repeat_done ? repeat_done->reads : 0)
       << "; " << repeatNote(env);
  return finish(env, scenario, note.str());
}

// The build with soft read: a page that fails at the estimate and at its repeat goes on to
// the soft step, whose SET_OFFSETS and SENSEs are at the estimate's offsets.
TestResult testValleyRepeatSoft(uint64_t seed) {
  TopEnv env(valleyOptions(seed));
  if (g_lean_build) env.error("the soft step needs the build with soft read");
  if (!valleyBringUp(env)) return finish(env, false, "bring-up");
  std::vector<Landscape> landscapes = {flatPage(46)};
  installLandscapes(env, &landscapes);
  env.send(readRequest(0, 46, 1546, 2, 0));
  env.drain(4000000);
  LevelOffsets estimate{};
  const bool have_estimate = estimateOf(env, 0, estimate);
  const bool sensed = env.sense_offsets.count(0) != 0;
  const bool at_estimate = have_estimate && sensed && samePageOffsets(env, 0, env.sense_offsets[0], estimate);
  const Completion* c = completionOf(env, 0);
  const RefModel::ValleyTally& v = env.model.valley;
  const bool scenario = v.at_earlier >= 1 && v.repeats >= 1 && at_estimate && c;
  std::ostringstream note;
  note << "soft step " << (sensed ? (at_estimate ? "sensed at the estimate" : "sensed off the estimate") : "not sensed")
       << ", completion " << (c ? statusName(c->status) : "none") << " method " << (c ? c->method : 9) << "; "
       << repeatNote(env);
  return finish(env, scenario, note.str(), 4000000);
}

// SEARCH AFTER A PASS
// LSB pages on the default tables. Level 7 of table step k reads at tableLevel7(k), the
// valley weight moves it 3 steps per shift and VALLEY_CFG 0x123 probes 2 shifts apart, so
// the probes of a search sit 6 steps either side of its base.
int tableLevel7(unsigned step) { return step == 0 ? 0 : retryStep(step - 1)[7]; }

// A page that fails the defaults and the table steps before `step` and passes at `step`
// (31 error bits), 3 steps above its floor. The probe 6 steps below the base reads the same
// error pattern as the base, so the fit puts the estimate on the floor, 3 steps from the
// read that passed.
Landscape passingPage(unsigned die, unsigned step) {
  Landscape l;
  l.die = die;
  l.block = 1600 + die;
  l.target = lsbTarget(tableLevel7(step) - 3);
  l.floor = 4;
  l.slope = 9;
  return l;
}

bool inPassedSearch(TopEnv& env, unsigned tag) {
  const Ladder* l = frontLadder(env, tag);
  return l && l->passedSearch();
}

// In a search whose codewords have all passed, at its probe `probe` (1 for the first)
bool atProbe(TopEnv& env, unsigned tag, size_t probe) {
  const Ladder* l = frontLadder(env, tag);
  return l && l->passedSearch() && !l->steering && !l->final_read && l->samples.size() == probe;
}

bool atEstimate(TopEnv& env, unsigned tag) {
  const Ladder* l = frontLadder(env, tag);
  return l && l->passedSearch() && l->final_read;
}

// Level 7 of the first READ of each wordline of a die, as the die held it
using FirstReads = std::map<std::pair<unsigned, unsigned>, int>;

void recordFirstReads(TopEnv& env, FirstReads& first) {
  const auto hook = env.read_hook;
  env.read_hook = [hook, &first](const QlcAddress& a, const LevelOffsets& offsets, std::vector<uint64_t>& input,
                                 unsigned& ones) {
    first.emplace(std::make_pair(a.die, a.wordline), int(offsets[7]));
    hook(a, offsets, input, ones);
  };
}

std::string passNote(const TopEnv& env) {
  const RefModel::ValleyTally& v = env.model.valley;
  std::ostringstream text;
  text << v.after_pass << " searches begun on a pass (" << v.after_defaults << " at the defaults), "
       << v.passed_complete << " completed at an estimate after every codeword passed, " << v.ended_early
       << " ended early (" << v.ended_fault << " on an op fault), passes " << v.pass_steering_last
       << " at a steering read, " << v.pass_probe << " at a probe and " << v.pass_final << " at the estimate";
  return text.str();
}

// Passes at table steps 1 to 8 and at the defaults after a failed hit. With the search on,
// each job searches to its estimate and completes OK with method 3, and a later hit of its
// zone reads the estimate 3 steps below the read that passed. With the search off, each
// completes at its pass and the later hit reads the offsets of that pass.
TestResult testValleyAfterPass(uint64_t seed) {
  TopEnv env(valleyOptions(seed));
  if (!valleyBringUp(env)) return finish(env, false, "bring-up");
  std::vector<Landscape> landscapes;
  landscapes.reserve(32);
  installLandscapes(env, &landscapes);
  FirstReads first;
  recordFirstReads(env, first);
  std::ostringstream note;
  unsigned checked = 0;
  const auto expect = [&](unsigned tag, unsigned status, unsigned method, unsigned table_step, bool hit,
                          const char* what) {
    const Completion* c = completionOf(env, tag);
    if (!c || c->status != status || c->method != method || c->table_step != table_step || c->hit != hit ||
        (status == kOk && c->pass != 0xf)) {
      std::ostringstream text;
      text << "tag " << tag << " (" << what << "): ";
      if (c) {
        text << statusName(c->status) << " method " << c->method << " table step " << c->table_step << " hit "
             << c->hit << " pass " << c->pass;
      } else {
        text << "no completion";
      }
      text << ", expected " << statusName(status) << " method " << method << " table step " << table_step
           << " hit " << hit;
      env.error(text.str());
      return;
    }
    ++checked;
  };
  const auto expectFirstRead = [&](unsigned die, unsigned wordline, int level7, const char* what) {
    const auto it = first.find({die, wordline});
    if (it == first.end() || it->second != level7) {
      env.error(std::string("later hit of the zone ") + what + " on die " + std::to_string(die) +
                " reads level 7 at " + (it == first.end() ? std::string("nothing") : std::to_string(it->second)) +
                ", expected " + std::to_string(level7));
      return;
    }
    ++checked;
  };

  for (unsigned round = 0; round < 2; ++round) {
    const bool search = round == 0;
    if (!writeValleyConfig(env, search ? 0x123 : 0x023)) env.error("VALLEY_CFG write refused");
    const unsigned die0 = search ? 60 : 70;
    const unsigned tag0 = search ? 0 : 20;
    const unsigned defaults_die = die0 + kRetrySteps;
    const unsigned method = search ? kMethodValley : kMethodTable;

    // a pass at each table step, and a zone taught at table step 2 for the defaults case
    for (unsigned step = 1; step <= kRetrySteps; ++step) landscapes.push_back(passingPage(die0 + step - 1, step));
    landscapes.push_back(passingPage(defaults_die, 2));
    for (unsigned step = 1; step <= kRetrySteps + 1; ++step) {
      const Landscape& l = landscapes[landscapes.size() - kRetrySteps - 1 + step - 1];
      env.send(readRequest(tag0 + step - 1, l.die, l.block, 3, 0));
    }
    env.drain(4000000);
    for (unsigned step = 1; step <= kRetrySteps; ++step) {
      expect(tag0 + step - 1, kOk, method, step, false, search ? "table pass, search on" : "table pass, search off");
    }
    expect(tag0 + kRetrySteps, kOk, method, 2, false, "teaching read");

    // the page moves so that its entry fails and the defaults pass
    Landscape& moved = landscapes.back();
    moved.target = lsbTarget(3);
    env.send(readRequest(tag0 + 9, defaults_die, moved.block, 4, 0));
    env.drain(4000000);
    expect(tag0 + 9, kOk, search ? kMethodValley : kMethodDefault, 0, true,
           search ? "defaults pass, search on" : "defaults pass, search off");

    // later hits of every zone, at the estimate with the search on and at the pass without
    for (unsigned step = 1; step <= kRetrySteps; ++step) {
      const Landscape& l = landscapes[landscapes.size() - kRetrySteps - 1 + step - 1];
      env.send(readRequest(tag0 + 9 + step, l.die, l.block, 9, 0));
    }
    env.send(readRequest(tag0 + 18, defaults_die, moved.block, 5, 0));
    env.drain(4000000);
    for (unsigned step = 1; step <= kRetrySteps; ++step) {
      expect(tag0 + 9 + step, kOk, kMethodFirst, 0, true, "later hit");
      expectFirstRead(die0 + step - 1, 9, tableLevel7(step) - (search ? 3 : 0), search ? "after a search" : "after a pass");
    }
    expect(tag0 + 18, kOk, kMethodFirst, 0, true, "later hit of the defaults case");
    expectFirstRead(defaults_die, 5, search ? 3 : 0, search ? "after a search from the defaults" : "after a pass at the defaults");
  }
  const RefModel::ValleyTally& v = env.model.valley;
  const bool scenario = checked == 2 * (3 * kRetrySteps + 4) && v.after_pass >= kRetrySteps + 2 && v.after_defaults >= 1 &&
                        v.passed_complete >= kRetrySteps + 2;
  note << checked << " completions and first reads as expected; " << passNote(env);
  return finish(env, scenario, note.str());
}

// A pass at a probe and at a steering read: the search goes on to its estimate, which a later
// hit of the zone reads. The probe case fails the one table step and passes at the probe 3
// steps below the defaults, 3 steps above its floor. The steering cases are the
// valley_steering pages whose codewords pass while the search steers, with all four
// codewords and with one.
TestResult testValleyPassInSearch(uint64_t seed) {
  TopEnv env(valleyOptions(seed));
  if (!steeringBringUp(env, steeringTables(env), steeringConfig(7, 2, 4))) return finish(env, false, "bring-up");
  std::vector<Landscape> landscapes;
  Landscape probe;
  probe.die = 30;
  probe.block = 1630;
  probe.target = lsbTarget(-9);
  probe.floor = 4;
  probe.slope = 10;
  landscapes.push_back(probe);
  landscapes.push_back(steeringLandscape(31, 0, env.channel, -40));
  landscapes.push_back(steeringLandscape(32, 0, env.channel, -40));
  installLandscapes(env, &landscapes);
  FirstReads first;
  recordFirstReads(env, first);

  // The probe case fits five probes one shift apart without steering
  struct Case {
    unsigned tag;
    unsigned mask;
    unsigned config;
    const char* what;
  };
  const RefModel::ValleyTally& v = env.model.valley;
  const std::vector<Case> cases = {{0, 0xf, 0x115, "probe"},
                                   {1, 0xf, steeringConfig(7, 2, 4), "steering read"},
                                   {2, 0x1, steeringConfig(7, 2, 4), "steering read, one codeword"}};
  unsigned passed_probe = 0;
  unsigned passed_steering = 0;
  unsigned reached = 0;
  std::ostringstream note;
  for (size_t n = 0; n < cases.size(); ++n) {
    const Case& k = cases[n];
    const Landscape& l = landscapes[n];
    const unsigned probe_before = v.pass_probe;
    const unsigned steering_before = v.pass_steering_last;
    if (!writeValleyConfig(env, k.config)) env.error("VALLEY_CFG write refused");
    env.send(readRequest(k.tag, l.die, l.block, 3, 0, k.mask));
    env.drain(3000000);
    passed_probe += v.pass_probe - probe_before;
    passed_steering += v.pass_steering_last - steering_before;
    const bool at_probe = v.pass_probe > probe_before;
    const bool at_steering = v.pass_steering_last > steering_before;
    LevelOffsets estimate{};
    bool passed_before = false;
    for (const RefModel::ValleyEstimate& e : env.model.valley_estimates) {
      if (e.request.tag != k.tag || e.request.die != l.die) continue;
      estimate = e.offsets;
      passed_before = e.passed_before && !e.after_pass;
    }
    const Completion* found = completionOf(env, k.tag);
    const Completion c = found ? *found : Completion();
    const bool done = found && c.status == kOk && c.method == kMethodValley && c.pass == k.mask;
    env.send(readRequest(10 + k.tag, l.die, l.block, 9, 0, k.mask));
    env.drain(2000000);
    const Completion* later = completionOf(env, 10 + k.tag);
    const auto read = first.find({l.die, 9});
    const bool later_at_estimate =
        later && later->hit && read != first.end() && passed_before && read->second == int(estimate[7]);
    note << k.what << ": " << (found ? statusName(c.status) : "none") << " method " << (found ? c.method : 9)
         << " reads " << (found ? c.reads : 0) << ", passed " << (at_probe ? "at a probe" : at_steering ? "at a steering read" : "elsewhere")
         << (passed_before ? " before the estimate" : "") << ", later hit "
         << (later_at_estimate ? "at the estimate" : "off the estimate") << "; ";
    if (!done) env.error(std::string("the ") + k.what + " case did not complete OK with method 3 and its mask passed");
    if (!later_at_estimate) env.error(std::string("the later hit of the ") + k.what + " case does not read the estimate");
    reached += (n == 0 ? at_probe : at_steering) && passed_before && done && later_at_estimate ? 1 : 0;
  }
  const bool scenario = reached == cases.size() && passed_probe >= 1 && passed_steering >= 2;
  note << steeringNote(env);
  return finish(env, scenario, note.str());
}

// Faults in searches whose codewords have all passed at table step 2. An op error of a probe's
// READ and of the estimate's DATA_OUT, an op timeout of a probe's DATA_OUT, the deadline in a
// probe's READ and while the next step waits for its die complete OK with method 3, every
// codeword passed and no cache update, so a later read of the zone misses. An abort completes
// ABORTED, a die-invalidate of a probe repeats it and the job updates at its estimate, and an
// erased or program-interrupted page ends the job ERASED or PROGRAM_INTERRUPTED. A batch of
// searches whose last probes end together meets its deadlines while the jobs wait for the
// tracker's estimate.
TestResult testValleyAfterPassFaults(uint64_t seed) {
  EnvOptions o = evenStepOptions(seed);
  o.config.erased_ones = 4592;
  TopEnv env(o);
  if (!valleyBringUp(env)) return finish(env, false, "bring-up");
  std::vector<Landscape> landscapes;
  landscapes.reserve(64);
  installLandscapes(env, &landscapes);
  std::ostringstream note;
  const auto start = [&](unsigned tag, unsigned die, unsigned budget = 0) {
    landscapes.push_back(passingPage(die, 2));
    env.send(readRequest(tag, die, 1600 + die, 3, 0, 0xf, true, budget));
    waitAccepted(env, tag);
  };
  const auto reachedWhile = [&](unsigned tag, const std::function<bool()>& state, const char* what) {
    return env.runUntil([&] { return state() || !env.model.live(tag); }, 3000000, what) && env.model.live(tag);
  };

  // timing of a whole search after a pass, for the deadlines
  start(0, 40);
  const uint64_t start_usec = env.usec();
  reachedWhile(0, [&] { return atProbe(env, 0, 2) && frontLadder(env, 0)->read_seen; }, "second probe of tag 0");
  const uint64_t second_read_usec = env.usec() - start_usec;
  reachedWhile(0, [&] { return atEstimate(env, 0); }, "estimate of tag 0");
  const uint64_t estimate_usec = env.usec() - start_usec;
  env.drain(2000000);

  // op error of the first probe's READ
  start(1, 41);
  bool error_probe = reachedWhile(1, [&] { return atProbe(env, 1, 1) && !frontLadder(env, 1)->read_seen; }, "probe of tag 1");
  if (error_probe) env.forced_faults.push_back({41, kOpRead, 5, 1});

  // op error of the estimate's DATA_OUT
  start(2, 42);
  bool error_estimate = reachedWhile(2, [&] { return atEstimate(env, 2) && !frontLadder(env, 2)->read_seen; }, "estimate of tag 2");
  if (error_estimate) env.forced_faults.push_back({42, kOpDataOut, 5, 1});

  // op timeout of the second probe's DATA_OUT, whose decodes still report
  start(3, 43);
  bool timeout_probe = reachedWhile(3, [&] { return atProbe(env, 3, 2) && !frontLadder(env, 3)->read_seen; }, "probe of tag 3");
  if (timeout_probe) env.forced_faults.push_back({43, kOpDataOut, 2, 1});
  env.drain(3000000);

  // the deadline 6 us into the second probe's READ, which takes about 13 us
  bool deadline_passed = false;
  bool deadline_in_read = false;
  start(4, 44, unsigned(second_read_usec + 6));
  env.runUntil(
      [&] {
        const JobModel* j = env.model.job(4);
        if (j && !deadline_passed && env.usec() >= j->deadline_usec) {
          deadline_passed = true;
          const Ladder* l = frontLadder(env, 4);
          deadline_in_read = l && l->passedSearch() && !l->final_read && l->read_seen;
        }
        return !j;
      },
      3000000, "deadline of tag 4");

  // the deadline while the estimate waits for its die: a read of another block takes the die
  // after the second probe, and its op's status is held back until the job has completed
  start(5, 45, unsigned(estimate_usec + 20));
  Landscape other = flatPage(45);
  other.block = 1700;
  landscapes.push_back(other);
  bool waited = reachedWhile(5, [&] { return atProbe(env, 5, 2) && frontLadder(env, 5)->data_out_seen; }, "probe of tag 5");
  env.send(readRequest(6, 45, 1700, 3, 0));
  bool die_taken = false;
  bool estimate_queued = false;
  env.runUntil(
      [&] {
        if (!die_taken) {
          for (const OpRecord& op : env.ops) die_taken |= op.header.ctx == 6;
          if (die_taken) env.hold_die_status.insert(45);
        }
        const Ladder* l = frontLadder(env, 5);
        if (l && l->passedSearch() && l->final_read && !l->step_op_sent) estimate_queued = true;
        return !env.model.live(5);
      },
      3000000, "deadline of tag 5");
  env.hold_die_status.erase(45);
  waited &= die_taken && estimate_queued;
  env.drain(3000000);

  // abort in the second probe
  start(7, 47);
  const bool abort_probe = reachedWhile(7, [&] { return atProbe(env, 7, 2) && frontLadder(env, 7)->read_seen; }, "probe of tag 7");
  if (abort_probe) env.send(abortRequest(7));

  // die-invalidate of the first probe's READ
  start(8, 48);
  bool tainted = reachedWhile(8, [&] { return atProbe(env, 8, 1) && frontLadder(env, 8)->read_seen; }, "probe of tag 8");
  size_t taint_op = env.ops.size();
  if (tainted) {
    env.hold_status = true;
    env.invalidateDie(48);
    env.apbDrain();
    taint_op = env.ops.size();
    env.run(200);
    env.hold_status = false;
  }

  // an erased and a program-interrupted page once the search has begun
  start(9, 49);
  const bool erased = reachedWhile(9, [&] { return inPassedSearch(env, 9); }, "search of tag 9");
  if (erased) env.channel.markWordline(49, 0, 1649, 3, PageState::kErased);
  start(10, 50);
  const bool interrupted = reachedWhile(10, [&] { return inPassedSearch(env, 10); }, "search of tag 10");
  if (interrupted) env.channel.markWordline(50, 0, 1650, 3, PageState::kInterrupted);
  env.drain(3000000);

  // A batch whose second probes end together. Each die's DATA_OUT status is held until every
  // job's is out, and the dies are let go in four waves of eight from the first deadline on,
  // a quarter of the deadline sweep apart, so that the estimates queue at the tracker while
  // the sweep finds the deadlines at every phase. A step ends at the later of its status and
  // its last decode.
  const unsigned batch = 32;
  const unsigned waves = 4;
  std::map<unsigned, size_t> held;        // tag -> its held DATA_OUT in env.ops
  std::map<unsigned, uint64_t> decoded;   // tag -> cycle at which the model saw the step's last decode
  std::map<unsigned, uint64_t> next_op;   // tag -> cycle of the estimate's first op
  std::map<unsigned, uint64_t> done_cycle;
  for (unsigned n = 0; n < batch; ++n) {
    landscapes.push_back(passingPage(n, 2));
    env.send(readRequest(100 + n, n, 1600 + n, 3, 0, 0xf, true, unsigned(estimate_usec + 60)));
  }
  waitAccepted(env, 100 + batch - 1);
  size_t seen_ops = env.ops.size();
  const auto watchBatch = [&] {
    for (; seen_ops < env.ops.size(); ++seen_ops) {
      const OpRecord& op = env.ops[seen_ops];
      const unsigned tag = op.header.ctx;
      if (tag < 100 || tag >= 100 + batch) continue;
      if (held.count(tag) && !next_op.count(tag)) next_op[tag] = op.cycle;
      if (op.header.type == kOpDataOut && atProbe(env, tag, 2) && !held.count(tag)) {
        env.hold_die_status.insert(op.header.die);
        held[tag] = seen_ops;
      }
    }
    for (unsigned n = 0; n < batch; ++n) {
      const unsigned tag = 100 + n;
      const JobModel* j = env.model.job(tag);
      if (!j) {
        done_cycle.emplace(tag, env.cycle());
        continue;
      }
      if (held.count(tag) && atEstimate(env, tag)) decoded.emplace(tag, env.cycle());
    }
  };
  env.runUntil(
      [&] {
        watchBatch();
        return held.size() == batch || done_cycle.size() == batch;
      },
      3000000, "second probes of the batch");
  uint64_t first_deadline = ~0ULL;
  for (unsigned n = 0; n < batch; ++n) {
    const JobModel* j = env.model.job(100 + n);
    if (j) first_deadline = std::min(first_deadline, j->deadline_usec);
  }
  if (first_deadline != ~0ULL) {
    env.runUntil([&] { return env.usec() > first_deadline; }, 3000000, "the batch's first deadline");
  }
  for (unsigned wave = 0; wave < waves; ++wave) {
    for (unsigned n = wave; n < batch; n += waves) env.hold_die_status.erase(n);
    for (unsigned c = 0; c < 272 / waves; ++c) {
      watchBatch();
      env.tick();
    }
  }
  env.runUntil(
      [&] {
        watchBatch();
        return done_cycle.size() == batch;
      },
      3000000, "completions of the batch");
  unsigned in_wait = 0;
  unsigned batch_early = 0;
  uint64_t longest_wait = 0;
  for (const auto& entry : held) {
    const unsigned tag = entry.first;
    const uint64_t status = env.ops[entry.second].status_cycle;
    if (!status || !decoded.count(tag)) continue;
    const uint64_t ended = std::max(status, decoded[tag]);
    const auto op = next_op.find(tag);
    const uint64_t until = op != next_op.end() ? op->second : done_cycle[tag];
    longest_wait = std::max(longest_wait, until - std::min(until, ended));
    const Completion* c = completionOf(env, tag);
    const bool early = c && c->status == kOk && c->method == kMethodValley && op == next_op.end();
    batch_early += early ? 1 : 0;
    // Completed after its step had ended and before the estimate's first op
    in_wait += early && done_cycle[tag] > ended ? 1 : 0;
  }
  env.drain(3000000);

  // later reads of the zones that must hold no entry, and of the tainted job's zone
  const std::vector<unsigned> no_update = {1, 2, 3, 4, 5, 7};
  for (unsigned tag : no_update) env.send(readRequest(20 + tag, 40 + tag, 1600 + 40 + tag, 9, 0));
  env.send(readRequest(28, 48, 1648, 9, 0));
  env.drain(3000000);

  unsigned reached = 0;
  const auto expect = [&](unsigned tag, bool state, unsigned status, const char* what) {
    const Completion* c = completionOf(env, tag);
    const Completion* later = completionOf(env, 20 + tag);
    bool ok = state && c && c->status == status;
    if (ok && status == kOk) ok = c->method == kMethodValley && c->pass == 0xf;
    if (ok && tag != 8 && status != kErased && status != kProgramInterrupted) ok = later && !later->hit;
    if (ok && tag == 8) ok = later && later->hit && later->method == kMethodFirst;
    note << what << " " << (state ? "" : "(not reached) ") << (c ? statusName(c->status) : "none") << " method "
         << (c ? c->method : 9) << " pass " << (c ? c->pass : 0) << " reads " << (c ? c->reads : 0);
    if (later) note << ", later read " << (later->hit ? "hit" : "missed");
    note << "; ";
    if (state && !ok) env.error(std::string("tag ") + std::to_string(tag) + " (" + what + ") did not end as the interface states");
    reached += ok ? 1 : 0;
  };
  expect(1, error_probe, kOk, "op error at a probe");
  expect(2, error_estimate, kOk, "op error at the estimate");
  expect(3, timeout_probe, kOk, "op timeout at a probe");
  expect(4, deadline_in_read, kOk, "deadline in a probe's READ");
  expect(5, waited, kOk, "deadline while the estimate waits for its die");
  expect(7, abort_probe, kAborted, "abort in a probe");
  expect(8, tainted, kOk, "die-invalidate of a probe");
  expect(9, erased, kErased, "erased page");
  expect(10, interrupted, kProgramInterrupted, "program-interrupted page");
  unsigned first_type = 99;
  for (size_t n = taint_op; n < env.ops.size() && first_type == 99; ++n) {
    if (env.ops[n].header.ctx == 8) first_type = env.ops[n].header.type;
  }
  if (tainted && first_type != kOpSetOffsets) env.error("first op of tag 8 after the invalidate is not a SET_OFFSETS");
  note << batch_early << " of " << batch << " batch jobs ended before their estimate, " << in_wait
       << " of them after their step had ended (longest wait for the estimate " << longest_wait << " cycles); "
       << passNote(env);
  const bool scenario = reached == 9 && env.model.valley.ended_fault >= 3;
  return finish(env, scenario, note.str());
}

// REQUEST TO FIRST OP
// A key of die `die` in zone 0 of block 600, taught by a table step, and a later read that hits it
void teachKey(TopEnv& env, unsigned tag, unsigned die) {
  env.channel.setRetention(die, 600, 3.0);
  env.send(readRequest(tag, die, 600, 1, 0, 0x1));
}

Request hitRequest(TopEnv& env, unsigned tag, unsigned die, bool host) {
  return readRequest(tag, die, 600, 2 + unsigned(env.rng() % 14), 0, 0x1, host);
}

// Worst and mean cycles from request to first op, with an error above 10 cycles
struct LatencyFigures {
  uint64_t worst = 0;
  double mean = 0;
  std::string spread;  // cycles:reads
};

LatencyFigures latencyFigures(TopEnv& env, const std::vector<uint64_t>& latency, const std::string& what) {
  LatencyFigures figures;
  std::map<uint64_t, unsigned> histogram;
  for (uint64_t l : latency) {
    ++histogram[l];
    figures.mean += double(l);
    figures.worst = std::max(figures.worst, l);
  }
  if (!latency.empty()) figures.mean /= double(latency.size());
  for (const auto& bin : histogram) {
    figures.spread += " " + std::to_string(bin.first) + ":" + std::to_string(bin.second);
  }
  if (figures.worst > 10) {
    env.error("request to first op took " + std::to_string(figures.worst) + " cycles on " + what + " (cycles:reads" +
              figures.spread + ")");
  }
  return figures;
}

TestResult testLatency(uint64_t seed, unsigned measured_target, unsigned codeword_bits, bool background) {
  EnvOptions o = baseOptions(seed);
  o.config.usec_div = kMeasureUsecDiv;
  o.codeword_bits = codeword_bits;
  o.op_stall = 0;
  o.cpl_stall = 0;
  o.req_gap = 0;
  if (codeword_bits > 4608) o.config.erased_ones = codeword_bits - 64;
  TopEnv env(o);
  if (!bringUp(env)) return finish(env, false, "bring-up");
  const unsigned warm_dies = 32;
  for (unsigned d = 0; d < warm_dies; ++d) teachKey(env, d, d);
  env.drain(2000000);

  std::vector<uint64_t> latency;
  std::map<unsigned, bool> measured;
  std::map<unsigned, uint64_t> first_op_latency;
  size_t seen_completions = env.completions.size();
  unsigned next_measured = 0;
  uint64_t last_send = 0;
  const uint64_t limit = env.cycle() + 400ULL * measured_target + 200000;
  while (latency.size() < measured_target && env.errors() < 10) {
    if (env.cycle() > limit) {
      env.error("watchdog: " + std::to_string(latency.size()) + " hit latencies measured");
      break;
    }
    // background misses on dies 64 to 127
    if (background && env.pendingRequests() == 0 && env.liveJobs() < 100 && env.rng() % 3 == 0) {
      const unsigned tag = 64 + unsigned(env.rng() % 192);
      if (!env.model.live(tag) && !env.tagQueued(tag)) {
        env.send(readRequest(tag, 64 + unsigned(env.rng() % 64), 601, unsigned(env.rng() % 64),
                             unsigned(env.rng() % 4), 0x1));
      }
    }
    if (env.pendingRequests() == 0 && env.cycle() > last_send + 20) {
      const unsigned die = next_measured % warm_dies;
      const unsigned tag = die + 32;
      if (env.dieIdle(die) && !env.model.live(tag) && !measured.count(tag)) {
        env.send(hitRequest(env, tag, die, true));
        measured[tag] = false;
        last_send = env.cycle();
      }
      ++next_measured;
    }
    env.tick();
    // a first op is counted once the completion shows the read hit
    for (auto it = measured.begin(); it != measured.end();) {
      const unsigned tag = it->first;
      if (!it->second && env.first_op_cycle.count(tag) && env.accept_cycle.count(tag) &&
          env.model.live(tag)) {
        first_op_latency[tag] = env.first_op_cycle[tag] - env.accept_cycle[tag];
        it->second = true;
      }
      ++it;
    }
    for (; seen_completions < env.completions.size(); ++seen_completions) {
      const Completion& c = env.completions[seen_completions];
      auto it = measured.find(c.tag);
      if (it == measured.end() || !it->second) continue;
      if (c.hit) latency.push_back(first_op_latency[c.tag]);
      measured.erase(it);
    }
  }
  env.drain(2000000);
  const LatencyFigures figures = latencyFigures(env, latency, "a hit");
  const unsigned hits = countIf(env, [](const Completion& c) { return c.hit && c.tag >= 32 && c.tag < 64; });
  char note[160];
  std::snprintf(note, sizeof note, "hit latency over %zu reads: max %llu, mean %.2f cycles, %u hits", latency.size(),
                static_cast<unsigned long long>(figures.worst), figures.mean, hits);
  return finish(env, latency.size() >= measured_target && hits >= latency.size() * 9 / 10, note);
}

// FIRST OP OF A HIT BEHIND FIRST STEPS OF OTHER DIES
// Keys taught by a table step on 32 dies. In each round the hit's die and six other dies
// are idle, and six reads of those dies and then the hit are offered on seven consecutive
// cycles, with m_op always ready. A round is sent as soon as the previous one is taken, so
// s_req is busy on every cycle and first steps of other dies wait in the block. The other
// dies lie above the keys' dies or below them, and their reads are background misses that
// pass at their first read, or host reads that hit or miss.
struct BehindForm {
  bool host = false;  // the hit and the other reads are host reads
  bool others_lower = false;
};

TestResult latencyBehindFirst(uint64_t seed, const BehindForm& form) {
  EnvOptions o = baseOptions(seed);
  o.config.usec_div = kMeasureUsecDiv;
  o.op_stall = 0;
  o.cpl_stall = 0;
  o.req_gap = 0;
  TopEnv env(o);
  if (!bringUp(env)) return finish(env, false, "bring-up");
  const unsigned keys = 32;
  const unsigned others = 96;
  const unsigned key_die = form.others_lower ? others : 0;
  const unsigned other_die = form.others_lower ? 0 : keys;

  // TEACHING
  // Host reads of the other dies may hit, so their keys are taught too
  const unsigned teach_count = form.host ? keys + others : keys;
  for (unsigned i = 0; i < teach_count; ++i) teachKey(env, i, i < keys ? key_die + i : other_die + i - keys);
  env.drain(4000000);
  unsigned taught = 0;
  for (unsigned i = 0; i < teach_count; ++i) {
    const Completion* c = completionOf(env, i);
    taught += c && c->status == kOk && c->method == kMethodTable ? 1 : 0;
  }

  // ROUNDS
  std::vector<std::pair<unsigned, uint64_t>> sent;  // tag and handshake, seven per round
  unsigned consecutive = 0;
  auto free_tag = [&env](unsigned low) {
    for (unsigned tag = low; tag < 256; ++tag) {
      if (!env.model.live(tag) && !env.tagQueued(tag)) return tag;
    }
    return 256u;
  };
  std::vector<unsigned> dies;
  auto idle_others = [&] {
    dies.clear();
    for (unsigned d = 0; d < others; ++d) {
      if (env.dieIdle(other_die + d)) dies.push_back(other_die + d);
    }
    return dies.size() >= 6;
  };
  for (unsigned round = 0; round < keys && env.errors() < 10; ++round) {
    const unsigned hit_die = key_die + round;
    if (!env.runUntil([&] { return env.dieIdle(hit_die) && idle_others(); }, 200000, "six idle dies")) break;
    std::shuffle(dies.begin(), dies.end(), env.rng);
    std::vector<unsigned> tags;
    for (unsigned k = 0; k < 7; ++k) {
      const unsigned tag = free_tag(k == 6 ? 128 : 160);
      Request r;
      if (k == 6) {
        r = hitRequest(env, tag, hit_die, form.host);
      } else if (form.host && env.rng() % 2 == 0) {
        r = hitRequest(env, tag, dies[k], true);
      } else {
        r = readRequest(tag, dies[k], 601 + round, unsigned(env.rng() % 64), unsigned(env.rng() % 4), 0x1, form.host);
      }
      r.pace = 0;
      env.send(r);
      tags.push_back(tag);
    }
    env.runUntil([&] { return env.pendingRequests() == 0; }, 100000, "the round taken");
    bool in_a_row = true;
    for (size_t k = 0; k < tags.size(); ++k) {
      in_a_row &= env.accept_cycle.count(tags[k]) && env.accept_cycle[tags[k]] == env.accept_cycle[tags[0]] + k;
      sent.push_back({tags[k], env.accept_cycle.count(tags[k]) ? env.accept_cycle[tags[k]] : 0});
    }
    consecutive += in_a_row ? 1 : 0;
  }
  env.drain(2000000);

  // A tag serves several rounds, so a read takes the first op and completion of its tag after its handshake
  std::vector<uint64_t> latency;
  unsigned hits = 0, first_pass_others = 0, other_hits = 0;
  for (size_t n = 0; n < sent.size(); ++n) {
    const Completion* c = nullptr;
    for (size_t i = 0; i < env.completions.size() && !c; ++i) {
      if (env.completions[i].tag == sent[n].first && env.completion_cycles[i] > sent[n].second) c = &env.completions[i];
    }
    if (n % 7 != 6) {
      first_pass_others += c && c->status == kOk && c->method == kMethodFirst && !c->hit ? 1 : 0;
      other_hits += c && c->hit ? 1 : 0;
      continue;
    }
    hits += c && c->hit ? 1 : 0;
    for (const OpRecord& op : env.ops) {
      if (op.header.ctx == sent[n].first && op.cycle > sent[n].second) {
        latency.push_back(op.cycle - sent[n].second);
        break;
      }
    }
  }
  const LatencyFigures figures = latencyFigures(env, latency, "a hit behind six first steps");
  if (consecutive != keys) env.error(std::to_string(keys - consecutive) + " rounds not taken on consecutive cycles");
  char note[320];
  std::snprintf(note, sizeof note,
                "hit latency over %zu reads: max %llu, mean %.2f cycles (cycles:reads%s), %u of %u keys taught by a "
                "table step, %u other reads passed at a first read that missed, %u hit",
                latency.size(), static_cast<unsigned long long>(figures.worst), figures.mean, figures.spread.c_str(),
                taught, teach_count, first_pass_others, other_hits);
  return finish(env, taught == teach_count && hits == keys && consecutive == keys, note);
}

TestResult testLatencyBehindFirst(uint64_t seed) { return latencyBehindFirst(seed, {false, false}); }
TestResult testLatencyBehindFirstLow(uint64_t seed) { return latencyBehindFirst(seed, {false, true}); }
TestResult testLatencyBehindHost(uint64_t seed) { return latencyBehindFirst(seed, {true, false}); }
TestResult testLatencyBehindHostLow(uint64_t seed) { return latencyBehindFirst(seed, {true, true}); }

TestResult testThroughput(uint64_t seed) {
  EnvOptions o = baseOptions(seed);
  o.op_stall = 0;
  o.req_gap = 0;
  TopEnv env(o);
  if (!bringUp(env)) return finish(env, false, "bring-up");
  env.hold_status = true;
  const uint64_t stalls_first = env.req_stall_cycles;
  for (unsigned d = 0; d < 128; ++d) env.send(readRequest(d, d, 700, 1, 0, 0x1));
  env.runUntil([&] { return env.ops.size() >= 128; }, 20000, "one op on every die");
  const uint64_t stalls_before = env.req_stall_cycles;
  const uint64_t start = env.cycle();
  for (unsigned tag = 128; tag < 256; ++tag) env.send(readRequest(tag, unsigned(env.rng() % 128), 701, 2, 1, 0x1));
  env.runUntil([&] { return env.pendingRequests() == 0; }, 20000, "every request accepted");
  const uint64_t cycles = env.cycle() - start;
  const uint64_t stalls = env.req_stall_cycles - stalls_before;
  const uint64_t stalls_all = env.req_stall_cycles - stalls_first;
  if (stalls_all != stalls) env.error("s_req refused " + std::to_string(stalls_all - stalls) + " cycles before the dies were busy");
  env.hold_status = false;
  if (stalls) env.error("s_req refused " + std::to_string(stalls) + " cycles while all dies were busy");
  char note[120];
  std::snprintf(note, sizeof note, "128 reads accepted in %llu cycles with all 128 dies busy, %llu refused cycles",
                static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(stalls));
  return finish(env, env.ops.size() >= 128, note);
}

// MEASUREMENT RUNS
constexpr unsigned kFullCodewordBits = 36864;
constexpr unsigned kCacheEntries = 1024 * 8;
constexpr unsigned kZoneWordlines = 16;
constexpr unsigned kSettings = 3;
constexpr double kMeasureRetention[kSettings] = {1.0, 3.0, 5.0};

EnvOptions measureOptions(uint64_t seed) {
  EnvOptions o = baseOptions(seed);
  o.config.usec_div = kMeasureUsecDiv;
  o.codeword_bits = kFullCodewordBits;
  o.req_gap = 0;
  o.config.erased_ones = kFullCodewordBits - 64;
  // A pass needs a syndrome weight under a third of the checks, which caps its corrected
  // bits far below the largest threshold, so every correct decode is trusted.
  o.config.trust = 4095;
  return o;
}

// The test seed varies addresses and timing, while the channel keeps seed 1.
void useMeasurementChannel(TopEnv& env) {
  QlcSettings settings = env.channel.settings();
  settings.seed = 1;
  env.channel = QlcChannel(settings);
}


double percentOf(unsigned part, unsigned whole) { return whole ? 100.0 * part / whole : 0.0; }


// Runs until every read sent has completed. With first_failing given, it notes for each
// tag the codewords that failed the job's first step.
// With moved given, it notes for each tag whether its first read moved a level off the
// zone's entry on every outcome.
// With termed given, it notes for each tag whether its temperature term is non-zero on a
// level of its page type.
bool settle(TopEnv& env, std::map<unsigned, unsigned>* first_failing, std::map<unsigned, bool>* moved = nullptr,
            std::map<unsigned, bool>* termed = nullptr) {
  const bool done = env.runUntil(
      [&] {
        if (termed) {
          for (const auto& entry : env.model.jobs()) {
            if (termed->count(entry.first)) continue;
            const JobModel& j = entry.second;
            bool any = false;
            for (unsigned level : env.model.banks[j.bank].pageLevels(j.request.page_type)) any |= j.term[level] != 0;
            (*termed)[entry.first] = any;
          }
        }
        if (moved) {
          for (const auto& entry : env.model.jobs()) {
            if (entry.second.ladders.empty() || moved->count(entry.first)) continue;
            bool all = true;
            for (const Ladder& ladder : entry.second.ladders) all &= ladder.hit && ladder.first_offsets != ladder.hit_offsets;
            (*moved)[entry.first] = all;
          }
        }
        if (first_failing) {
          for (const auto& entry : env.model.jobs()) {
            if (entry.second.ladders.empty() || first_failing->count(entry.first)) continue;
            const Ladder& ladder = entry.second.ladders.front();
            if (ladder.failed_once) (*first_failing)[entry.first] = ladder.failing;
          }
        }
        return env.pendingRequests() == 0 && env.liveJobs() == 0;
      },
      3000000, "every measured read completed");
  env.run(64);
  return done;
}

// RECOVERY TRACE
// With RRM_RECOVERY_TRACE set, every job that loses a codeword (2: every job that searches)
// is printed to stderr step by step, against the channel's minimum-error offsets, with the
// decodes of its lost codewords at those offsets and along the team direction.
struct TraceDecode {
  bool syndrome_only = false;
  bool pass = false;
  unsigned syndrome = 0;
  unsigned ones = 0;
};

struct TraceStep {
  std::string kind;
  LevelOffsets offsets{};
  uint64_t nonce = 0;
  std::map<unsigned, TraceDecode> decodes;
};

struct RecoveryTrace {
  unsigned level = 0;
  std::map<unsigned, std::vector<TraceStep>> steps;  // per tag, this batch
};

std::string traceKind(const Ladder& l) {
  char text[64];
  switch (l.method) {
    case kMethodFirst:
      return "first";
    case kMethodDefault:
      return "defaults";
    case kMethodTable:
      std::snprintf(text, sizeof text, "table %u", l.table_step);
      return text;
    case kMethodValley:
      if (l.steering) {
        std::snprintf(text, sizeof text, "steer t=%+.4f", l.steer_t16 / 16.0);
      } else if (l.final_read) {
        std::snprintf(text, sizeof text, "estimate%s", l.fallback ? " (fallback)" : "");
      } else {
        std::snprintf(text, sizeof text, "probe p=%+d", l.probe_position);
      }
      return text;
    default:
      return "other";
  }
}

void installRecoveryTrace(TopEnv& env, RecoveryTrace& trace) {
  const char* value = std::getenv("RRM_RECOVERY_TRACE");
  trace.level = value ? unsigned(std::max(1, std::atoi(value))) : 0;
  if (!trace.level) return;
  env.decode_trace_hook = [&env, &trace](unsigned ctx, unsigned cw, const LevelOffsets& offsets, uint64_t nonce,
                                         bool syndrome_only, bool pass, unsigned syndrome, unsigned ones) {
    const JobModel* j = env.model.job(ctx);
    std::vector<TraceStep>& steps = trace.steps[ctx];
    if (steps.empty() || steps.back().nonce != nonce) {
      steps.emplace_back();
      steps.back().kind = j && !j->ladders.empty() ? traceKind(j->ladders.front()) : "?";
      steps.back().offsets = offsets;
      steps.back().nonce = nonce;
    }
    steps.back().decodes[cw] = {syndrome_only, pass, syndrome, ones};
  };
}

void printRecoveryTrace(TopEnv& env, const RecoveryTrace& trace, const Request& request, double retention,
                        unsigned failed, unsigned recovered) {
  const auto found = trace.steps.find(request.tag);
  if (found == trace.steps.end()) return;
  const std::vector<TraceStep>& steps = found->second;
  bool searched = false;
  for (const TraceStep& step : steps) searched |= step.kind.compare(0, 5, "steer") == 0 || step.kind[0] == 'p';
  const unsigned lost = failed & ~recovered;
  if (!lost && !(trace.level >= 2 && searched)) return;
  QlcAddress a;
  a.die = request.die;
  a.plane = request.plane;
  a.block = request.block;
  a.wordline = request.wordline;
  a.page_type = request.page_type;
  const std::vector<unsigned>& levels = env.channel.pageLevels(a.page_type);
  const LevelOffsets best = env.channel.minErrorOffsets(a);
  const unsigned half = env.channel.codewordBits() / 2;
  std::fprintf(stderr, "TRACE r=%.0f die %u block %u wl %u pt %u fixed %x lost %x\n", retention, a.die, a.block,
               a.wordline, a.page_type, failed, lost);
  auto printOffsets = [&](const LevelOffsets& o) {
    for (unsigned level : levels) std::fprintf(stderr, " %4d", int(o[level]));
  };
  std::fprintf(stderr, "  %-22s", "min-error");
  printOffsets(best);
  std::fprintf(stderr, "   ber %.3f%%\n", 100.0 * env.channel.pageErrorRate(a, best));
  for (const TraceStep& step : steps) {
    std::fprintf(stderr, "  %-22s", step.kind.c_str());
    printOffsets(step.offsets);
    long metric = 0;
    long disparity = 0;
    bool complete = true;
    for (unsigned cw = 0; cw < kCodewordsPerPage; ++cw) {
      if (!((failed >> cw) & 1)) continue;
      const auto d = step.decodes.find(cw);
      if (d == step.decodes.end()) {
        complete = false;
        continue;
      }
      metric += d->second.syndrome;
      disparity += long(d->second.ones) - long(half);
    }
    std::fprintf(stderr, "   ber %.3f%% metric %ld%s disp %+ld |", 100.0 * env.channel.pageErrorRate(a, step.offsets),
                 metric, complete ? "" : "?", disparity);
    for (const auto& d : step.decodes) {
      std::fprintf(stderr, " cw%u %s%u/%+ld", d.first,
                   d.second.syndrome_only ? "s" : d.second.pass ? "P" : "F", d.second.syndrome,
                   long(d.second.ones) - long(half));
    }
    std::fprintf(stderr, "\n");
  }

  for (const RefModel::ValleyEstimate& e : env.model.valley_estimates) {
    if (e.request.tag != request.tag || e.request.block != request.block) continue;
    std::fprintf(stderr, "  %-22s", e.passed_before ? "end (estimate, passed)" : "end (estimate read)");
    printOffsets(e.offsets);
    std::fprintf(stderr, "   ber %.3f%%%s\n", 100.0 * env.channel.pageErrorRate(a, e.offsets),
                 e.fallback ? " fallback" : "");
  }

  // The lost codewords at their minimum-error offsets, and along the team direction
  MinSumDecoder decoder(env.code());
  constexpr unsigned kNonces = 8;
  for (unsigned cw = 0; cw < kCodewordsPerPage; ++cw) {
    if (!((lost >> cw) & 1)) continue;
    a.codeword = cw;
    unsigned at_best = 0;
    unsigned syndrome_sum = 0;
    for (unsigned n = 0; n < kNonces; ++n) {
      const ReadResult read = env.channel.read(a, best, 0, (1ull << 40) + n);
      const DecodeResult result = decoder.decodeHard(read.errors);
      at_best += result.pass && !result.miscorrected ? 1 : 0;
      syndrome_sum += result.initial_syndrome_weight;
    }
    std::fprintf(stderr, "  cw%u at min-error: %u of %u reads decode, mean syndrome %u; along the line:", cw, at_best,
                 kNonces, syndrome_sum / kNonces);
    for (int shift = -72; shift <= -20; shift += 2) {
      const LevelOffsets o = alongDirection(shift);
      unsigned passes = 0;
      unsigned weight = 0;
      for (unsigned n = 0; n < 4; ++n) {
        const ReadResult read = env.channel.read(a, o, 0, (1ull << 41) + n);
        const DecodeResult result = decoder.decodeHard(read.errors);
        passes += result.pass && !result.miscorrected ? 1 : 0;
        weight += result.initial_syndrome_weight;
      }
      if (passes || shift % 8 == 0) std::fprintf(stderr, " %d:%u/%u", shift, passes, weight / 4);
    }
    std::fprintf(stderr, "\n");
  }
}

struct WarmZone {
  unsigned die = 0;
  unsigned block = 0;
  unsigned zone = 0;
  unsigned wordline = 0;
  unsigned taught = 0;  // page types whose warming read wrote the entry
};

struct WarmTally {
  unsigned tried = 0;
  unsigned warmed = 0;          // zones with at least one recovered warming read
  unsigned warming_failed = 0;  // warming reads that did not complete OK
  unsigned reads = 0;
  unsigned first = 0;
  unsigned single_reads = 0;
  unsigned single_first = 0;
  unsigned page_reads = 0;
  unsigned page_first = 0;
  unsigned hits = 0;
  unsigned miscorrected = 0;
  unsigned blocks = 0;
  unsigned confirm_reads = 0;
  unsigned confirm_first = 0;
  unsigned moved_reads = 0;  // first read moved off the zone's entry
  unsigned moved_first = 0;
  unsigned termed_reads = 0;  // a non-zero temperature term on a level of the page type
  unsigned termed_first = 0;
  unsigned untaught_reads = 0;  // the zone's warming read of the page type wrote nothing
  unsigned untaught_first = 0;
};


// Warms zones of fresh blocks aged to the setting with one read of each page type at one
// wordline. A zone counts once any of its warming reads was recovered past its first read,
// which wrote the zone's entry.
std::vector<WarmZone> warmZones(TopEnv& env, double retention, unsigned first_block, unsigned wanted,
                                WarmTally& tally) {
  const unsigned zones_per_batch = 32;
  std::vector<WarmZone> warmed;
  while (warmed.size() < wanted && tally.tried < 4 * wanted && env.errors() == 0) {
    std::vector<WarmZone> batch;
    while (batch.size() < zones_per_batch && warmed.size() + batch.size() < wanted) {
      WarmZone z;
      z.die = unsigned(env.rng() % 128);
      z.block = first_block + tally.tried;
      z.zone = unsigned(env.rng() % 4);
      z.wordline = z.zone * kZoneWordlines + unsigned(env.rng() % kZoneWordlines);
      env.channel.setRetention(z.die, z.block, retention);
      const unsigned tag = unsigned(batch.size()) * kPageTypes;
      for (unsigned pt = 0; pt < kPageTypes; ++pt) env.send(readRequest(tag + pt, z.die, z.block, z.wordline, pt));
      batch.push_back(z);
      ++tally.tried;
    }
    env.miscorrected_passes.clear();
    const size_t seen = env.completions.size();
    settle(env, nullptr);

    std::vector<bool> recovered(batch.size(), false);
    for (size_t n = seen; n < env.completions.size(); ++n) {
      const Completion& c = env.completions[n];
      const bool good = c.status == kOk && !c.untrusted && c.method != kMethodFirst && wrongPasses(env, c) == 0;
      if (good && c.tag / kPageTypes < batch.size()) {
        recovered[c.tag / kPageTypes] = true;
        batch[c.tag / kPageTypes].taught |= 1u << (c.tag % kPageTypes);
      }
      tally.warming_failed += c.status != kOk ? 1 : 0;
    }
    for (size_t i = 0; i < batch.size(); ++i) {
      if (recovered[i]) warmed.push_back(batch[i]);
    }
  }
  tally.warmed = unsigned(warmed.size());
  return warmed;
}

// Every read of a zone goes to another wordline of it, after every warming read of the
// zone completed. Page types are random, and every other read takes all four codewords.
void measureWarmZones(TopEnv& env, const std::vector<WarmZone>& zones, unsigned reads_per_zone, WarmTally& tally) {
  const unsigned zones_per_batch = 256 / reads_per_zone;
  for (size_t first = 0; first < zones.size() && env.errors() == 0; first += zones_per_batch) {
    std::map<unsigned, bool> single_codeword;
    std::map<unsigned, bool> untaught;
    unsigned tag = 0;
    for (size_t k = first; k < std::min(zones.size(), first + zones_per_batch); ++k) {
      const WarmZone& z = zones[k];
      for (unsigned n = 0; n < reads_per_zone; ++n) {
        unsigned wordline = z.zone * kZoneWordlines + unsigned(env.rng() % (kZoneWordlines - 1));
        if (wordline >= z.wordline) ++wordline;
        const unsigned page_type = unsigned(env.rng() % kPageTypes);
        const bool single = n % 2 == 0;
        const unsigned mask = single ? 1u << unsigned(env.rng() % kCodewordsPerPage) : 0xfu;
        env.send(readRequest(tag, z.die, z.block, wordline, page_type, mask));
        untaught[tag] = !((z.taught >> page_type) & 1);
        single_codeword[tag++] = single;
      }
    }
    env.miscorrected_passes.clear();
    const size_t seen = env.completions.size();
    std::map<unsigned, bool> moved;
    std::map<unsigned, bool> termed;
    settle(env, nullptr, &moved, &termed);

    for (size_t n = seen; n < env.completions.size(); ++n) {
      const Completion& c = env.completions[n];
      const bool success = firstReadSuccess(env, c);
      if (termed[c.tag]) {
        ++tally.termed_reads;
        tally.termed_first += success ? 1 : 0;
      }
      if (moved[c.tag]) {
        ++tally.moved_reads;
        tally.moved_first += success ? 1 : 0;
      }
      tally.miscorrected += bitCount(wrongPasses(env, c));
      tally.hits += c.hit ? 1 : 0;
      ++tally.reads;
      tally.first += success ? 1 : 0;
      if (untaught[c.tag]) {
        ++tally.untaught_reads;
        tally.untaught_first += success ? 1 : 0;
      }
      if (single_codeword[c.tag]) {
        ++tally.single_reads;
        tally.single_first += success ? 1 : 0;
      } else {
        ++tally.page_reads;
        tally.page_first += success ? 1 : 0;
      }
    }
  }
}

// With a warm cache, at least 90% of the reads to zones that had a recovered read decode
// on their first read, at each retention setting.
TestResult warmCache(uint64_t seed, unsigned zones_per_setting, unsigned reads_per_zone, unsigned reads_needed) {
  TopEnv env(measureOptions(seed));
  useMeasurementChannel(env);
  if (!g_lean_build) env.error("the warm-cache run uses the build without soft read and XOR recovery (--lean)");
  if (!measurementValleyBringUp(env, false)) return finish(env, false, "bring-up");

  bool met = true;
  unsigned zones_total = 0;
  std::ostringstream rates;
  for (unsigned s = 0; s < kSettings; ++s) {
    const double retention = kMeasureRetention[s];
    WarmTally tally;
    const std::vector<WarmZone> warmed = warmZones(env, retention, 1000 * (s + 1), zones_per_setting, tally);
    measureWarmZones(env, warmed, reads_per_zone, tally);
    zones_total += tally.warmed;

    const double rate = percentOf(tally.first, tally.reads);
    met &= tally.reads >= reads_needed && tally.first * 10 >= tally.reads * 9;
    std::printf("  warm cache r = %.0f: %u of %u reads decode on the first read (%.1f%%), one-codeword %u of %u, "
                "four-codeword %u of %u, %u hits, %u miscorrected passes counted as failures\n",
                retention, tally.first, tally.reads, rate, tally.single_first, tally.single_reads, tally.page_first,
                tally.page_reads, tally.hits, tally.miscorrected);
    std::printf("  warm cache r = %.0f: %u zones with a recovered read of %u tried, %u warming reads not OK\n",
                retention, tally.warmed, tally.tried, tally.warming_failed);
    std::printf("  warm cache r = %.0f: %u measured reads of a page type whose warming read wrote nothing, %u of them "
                "decode on the first read\n",
                retention, tally.untaught_reads, tally.untaught_first);
    std::fflush(stdout);
    char rate_text[16];
    std::snprintf(rate_text, sizeof rate_text, "%.1f%%", rate);
    rates << (s == 0 ? "" : ", ") << rate_text << " of " << tally.reads;
  }
  met &= zones_total < kCacheEntries;
  return finish(env, met, "first-read rate " + rates.str() + " reads at r = 1, 3, 5, target 90%");
}

TestResult testWarmCache(uint64_t seed) { return warmCache(seed, 64, 16, 500); }
TestResult testWarmCacheShort(uint64_t seed) { return warmCache(seed, 6, 12, 60); }

// WARM CACHE ACROSS A TEMPERATURE SWING
constexpr int kTempProgram = 40;
constexpr int kTempCold = 10;
constexpr int kTempHot = 70;
constexpr uint32_t kTempCfgEnabled = 0x1901;  // T_ref at its reset value of 25

// Even dies are warmed cold and measured hot, odd dies the other way round.
std::array<int, 128> dieTemperatures(bool measuring) {
  std::array<int, 128> degrees{};
  for (unsigned die = 0; die < degrees.size(); ++die) degrees[die] = (die % 2 == 0) == measuring ? kTempHot : kTempCold;
  return degrees;
}

// Every die reads at its new temperature from the fourth cycle after its DIE_TEMP write on
void changeDieTemperatures(TopEnv& env, bool measuring) {
  env.setDieTemperatures(dieTemperatures(measuring));
  env.apbDrain();
  env.run(8);
}

// The measurement firmware with the channel's coefficients in the bank it commits
bool temperatureBringUp(TopEnv& env) {
  env.resetDut(8);
  if (!env.waitReady()) return false;
  env.writeScalars(env.options.config);
  TableBank bank = measurementTables(env, false);
  bank.temp_coef = temperatureLevelCoefficients(env.channel.settings());
  env.loadTables(bank);
  env.loadSoftFirmware();
  env.apbDrain();
  if (!env.commitBank()) env.error("bank commit refused");
  env.model.valley_built = true;
  if (!writeValleyConfig(env, kMeasureValleyConfig)) env.error("VALLEY_CFG write refused");
  if (!writeValleySat(env, kMeasureValleySat)) env.error("VALLEY_SAT write refused");
  bool refused = false;
  const uint32_t temp_cfg = env.readRegister(reg::kTempCfg, &refused);
  if (refused || temp_cfg != env.options.config.temp_cfg) env.error("TEMP_CFG reads " + std::to_string(temp_cfg));
  return env.errors() == 0;
}

// The warm-cache measurement with blocks programmed at 40 degrees, warmed at one die
// temperature and measured at another, with compensation enabled or disabled throughout.
TestResult warmCacheTemp(uint64_t seed, unsigned zones_per_setting, unsigned reads_per_zone, unsigned reads_needed,
                         bool enable, bool target) {
  EnvOptions options = measureOptions(seed);
  options.config.temp_cfg = enable ? kTempCfgEnabled : reg::kTempCfgReset;
  TopEnv env(options);
  QlcSettings settings = env.channel.settings();
  settings.seed = 1;
  settings.temperature_coefficient = temperatureRunCoefficients();
  env.channel = QlcChannel(settings);
  env.channel.setDefaultProgramTemperature(kTempProgram);
  if (!g_lean_build) env.error("the warm-cache run uses the build without soft read and XOR recovery (--lean)");
  if (!temperatureBringUp(env)) return finish(env, false, "bring-up");

  bool met = true;
  unsigned zones_total = 0;
  std::ostringstream rates;
  for (unsigned s = 0; s < kSettings; ++s) {
    const double retention = kMeasureRetention[s];
    WarmTally tally;
    changeDieTemperatures(env, false);
    const std::vector<WarmZone> warmed = warmZones(env, retention, 1000 * (s + 1), zones_per_setting, tally);
    changeDieTemperatures(env, true);
    const uint64_t clamps_before = env.model.prediction_clamps;
    measureWarmZones(env, warmed, reads_per_zone, tally);
    zones_total += tally.warmed;

    const double rate = percentOf(tally.first, tally.reads);
    met &= tally.reads >= reads_needed;
    if (target) met &= tally.first * 10 >= tally.reads * 9;
    if (enable) met &= tally.termed_reads > 0;
    std::printf("  warm cache temperature r = %.0f: %u of %u reads decode on the first read (%.1f%%), one-codeword %u "
                "of %u, four-codeword %u of %u, %u hits, %u miscorrected passes counted as failures\n",
                retention, tally.first, tally.reads, rate, tally.single_first, tally.single_reads, tally.page_first,
                tally.page_reads, tally.hits, tally.miscorrected);
    std::printf("  warm cache temperature r = %.0f: %u zones with a recovered read of %u tried, %u warming reads not "
                "OK, %u measured reads with a non-zero term (%u of them decode on the first read), %llu prediction "
                "clamps\n",
                retention, tally.warmed, tally.tried, tally.warming_failed, tally.termed_reads, tally.termed_first,
                static_cast<unsigned long long>(env.model.prediction_clamps - clamps_before));
    std::printf("  warm cache temperature r = %.0f: %u measured reads of a page type whose warming read wrote "
                "nothing, %u of them decode on the first read\n",
                retention, tally.untaught_reads, tally.untaught_first);
    std::fflush(stdout);
    char rate_text[16];
    std::snprintf(rate_text, sizeof rate_text, "%.1f%%", rate);
    rates << (s == 0 ? "" : ", ") << rate_text << " of " << tally.reads;
  }
  met &= zones_total < kCacheEntries;
  return finish(env, met,
                std::string(enable ? "compensated" : "uncompensated") + " first-read rate " + rates.str() +
                    " reads at r = 1, 3, 5" + (target ? ", target 90%" : ", for information"));
}

TestResult testWarmCacheTemp(uint64_t seed) { return warmCacheTemp(seed, 64, 16, 500, true, true); }
TestResult testWarmCacheTempShort(uint64_t seed) { return warmCacheTemp(seed, 6, 12, 60, true, true); }
TestResult testWarmCacheTempFlat(uint64_t seed) { return warmCacheTemp(seed, 64, 16, 500, false, false); }

// WARM CACHE WITH THE WORDLINE PROFILE
constexpr unsigned kBlockLastWordline = 63;
constexpr unsigned kZonesPerBlock = 4;
constexpr unsigned kProfileBlocksPerBatch = 8;

unsigned centreWordline(unsigned zone) { return zone * kZoneWordlines + (kZoneWordlines - 1) / 2; }

void useProfileChannel(TopEnv& env) {
  QlcSettings settings = env.channel.settings();
  settings.seed = 1;
  settings.wordline_profile = true;
  env.channel = QlcChannel(settings);
}

bool writeChecked(TopEnv& env, uint16_t address, uint32_t value) {
  bool refused = true;
  env.apbWrite(address, value, [&refused](bool slverr) { refused = slverr; });
  env.apbDrain();
  return !refused;
}

// Warms every zone of fresh blocks aged to the setting, with one read of each page type at
// the zone's centre wordline, until enough zones have an entry. Each zone with an entry is
// then read once more there, all four codewords, with a page type that it recovered. A
// first-read pass confirms the entry and raises its confidence to 2. With spread given, each
// zone is taught at a wordline drawn from it instead of its centre.
std::vector<WarmZone> warmBlocks(TopEnv& env, double retention, unsigned first_block, unsigned wanted,
                                 WarmTally& tally, std::mt19937* spread) {
  std::vector<WarmZone> warmed;
  RecoveryTrace trace;
  installRecoveryTrace(env, trace);
  while (warmed.size() < wanted && tally.tried < 4 * wanted && env.errors() == 0) {
    trace.steps.clear();
    const unsigned missing = unsigned(wanted - warmed.size());
    const unsigned blocks = std::min(kProfileBlocksPerBatch, (missing + kZonesPerBlock - 1) / kZonesPerBlock);
    std::vector<WarmZone> batch;
    for (unsigned b = 0; b < blocks; ++b) {
      const unsigned die = unsigned(env.rng() % 128);
      const unsigned block = first_block + tally.blocks++;
      env.channel.setRetention(die, block, retention);
      for (unsigned zone = 0; zone < kZonesPerBlock; ++zone) {
        WarmZone z;
        z.die = die;
        z.block = block;
        z.zone = zone;
        z.wordline = spread ? zone * kZoneWordlines + unsigned((*spread)() % kZoneWordlines) : centreWordline(zone);
        const unsigned tag = unsigned(batch.size()) * kPageTypes;
        for (unsigned pt = 0; pt < kPageTypes; ++pt) env.send(readRequest(tag + pt, die, block, z.wordline, pt));
        batch.push_back(z);
        ++tally.tried;
      }
    }
    env.miscorrected_passes.clear();
    size_t seen = env.completions.size();
    std::map<unsigned, unsigned> first_failing;
    settle(env, &first_failing);

    std::vector<int> recovered(batch.size(), -1);  // a page type that wrote the entry
    for (size_t n = seen; n < env.completions.size(); ++n) {
      const Completion& c = env.completions[n];
      if (trace.level && c.tag / kPageTypes < batch.size()) {
        const WarmZone& z = batch[c.tag / kPageTypes];
        const unsigned failed = first_failing.count(c.tag) ? first_failing[c.tag] : 0;
        printRecoveryTrace(env, trace, readRequest(c.tag, z.die, z.block, z.wordline, c.tag % kPageTypes), retention,
                           failed, c.status == kOk && !c.untrusted ? failed & c.pass & ~wrongPasses(env, c) : 0);
      }
      const bool good = c.status == kOk && !c.untrusted && c.method != kMethodFirst && wrongPasses(env, c) == 0;
      const size_t index = c.tag / kPageTypes;
      if (good && index < batch.size() && recovered[index] < 0) recovered[index] = int(c.tag % kPageTypes);
      if (good && index < batch.size()) batch[index].taught |= 1u << (c.tag % kPageTypes);
      tally.warming_failed += c.status != kOk ? 1 : 0;
    }

    // confirming reads, not measured
    std::map<unsigned, size_t> confirm;
    for (size_t i = 0; i < batch.size(); ++i) {
      if (recovered[i] < 0) continue;
      const unsigned tag = unsigned(confirm.size());
      env.send(readRequest(tag, batch[i].die, batch[i].block, batch[i].wordline, unsigned(recovered[i])));
      confirm[tag] = i;
    }
    env.miscorrected_passes.clear();
    seen = env.completions.size();
    settle(env, nullptr);
    for (size_t n = seen; n < env.completions.size(); ++n) {
      const Completion& c = env.completions[n];
      if (!confirm.count(c.tag)) continue;
      ++tally.confirm_reads;
      tally.confirm_first += firstReadSuccess(env, c) ? 1 : 0;
    }
    for (size_t i = 0; i < batch.size(); ++i) {
      if (recovered[i] >= 0 && warmed.size() < wanted) warmed.push_back(batch[i]);
    }
  }
  env.decode_trace_hook = nullptr;
  tally.warmed = unsigned(warmed.size());
  return warmed;
}

// The warm-cache measurement on the channel with the wordline profile. The target runs set
// INTERP_CFG.enable and INTERP_CFG.edge, and the runs for information set both or neither.
// The spread runs teach each zone at a wordline drawn from it rather than its centre.
struct ProfileRun {
  const char* label = "";
  bool enable = false;
  bool edge = false;
  bool spread = false;
  bool target = false;
};

constexpr unsigned kSpreadSeed = 1;

TestResult warmCacheProfile(uint64_t seed, unsigned zones_per_setting, unsigned reads_per_zone, unsigned reads_needed,
                            const ProfileRun& run) {
  TopEnv env(measureOptions(seed));
  useProfileChannel(env);
  if (!g_lean_build) env.error("the warm-cache run uses the build without soft read and XOR recovery (--lean)");
  if (!measurementValleyBringUp(env, false)) return finish(env, false, "bring-up");
  const uint32_t interp_cfg =
      reg::kInterpCfgReset | (run.enable ? reg::kInterpEnable : 0) | (run.edge ? reg::kInterpEdge : 0);
  if (!writeChecked(env, reg::kWlLast, kBlockLastWordline)) env.error("WL_LAST write refused");
  if (!writeChecked(env, reg::kInterpCfg, interp_cfg)) env.error("INTERP_CFG write refused");
  if (env.errors()) return finish(env, false, "bring-up");
  env.run(16);

  std::mt19937 spread(kSpreadSeed);
  const char* label = run.label;
  bool met = true;
  unsigned zones_total = 0;
  std::ostringstream rates;
  for (unsigned s = 0; s < kSettings; ++s) {
    const double retention = kMeasureRetention[s];
    WarmTally tally;
    const std::vector<WarmZone> warmed =
        warmBlocks(env, retention, 1000 * (s + 1), zones_per_setting, tally, run.spread ? &spread : nullptr);
    const RefModel::InterpTally before = env.model.interp;
    measureWarmZones(env, warmed, reads_per_zone, tally);
    const RefModel::InterpTally& after = env.model.interp;
    zones_total += tally.warmed;

    const double rate = percentOf(tally.first, tally.reads);
    met &= tally.reads >= reads_needed && (!run.target || tally.first * 10 >= tally.reads * 9);
    std::printf("  %s r = %.0f: %u of %u reads decode on the first read (%.1f%%), one-codeword %u of %u, "
                "four-codeword %u of %u, %u hits, %u miscorrected passes counted as failures\n",
                label, retention, tally.first, tally.reads, rate, tally.single_first, tally.single_reads,
                tally.page_first, tally.page_reads, tally.hits, tally.miscorrected);
    std::printf("  %s r = %.0f: %u zones with a recovered read of %u tried in %u blocks, %u warming reads not OK, "
                "%u of %u confirming reads decode on the first read\n",
                label, retention, tally.warmed, tally.tried, tally.blocks, tally.warming_failed, tally.confirm_first,
                tally.confirm_reads);
    std::printf("  %s r = %.0f: %u of %u reads whose first read moved off the zone's entry decode on the first read\n",
                label, retention, tally.moved_first, tally.moved_reads);
    std::printf("  %s r = %.0f: %u measured reads of a page type whose warming read wrote nothing, %u of them "
                "decode on the first read\n",
                label, retention, tally.untaught_reads, tally.untaught_first);
    auto delta = [](uint64_t later, uint64_t earlier) { return (unsigned long long)(later - earlier); };
    std::printf("  %s r = %.0f: of %llu measured hits %llu have a neighbour zone, %llu interpolate (%llu toward the "
                "zone below, %llu above), %llu extrapolate (%llu from the zone below, %llu above), %llu moving a "
                "level, %llu open, %llu prediction clamps\n",
                label, retention, delta(after.hits, before.hits), delta(after.neighbour, before.neighbour),
                delta(after.applied, before.applied), delta(after.lower, before.lower),
                delta(after.upper, before.upper), delta(after.extrapolated, before.extrapolated),
                delta(after.extrapolated_lower, before.extrapolated_lower),
                delta(after.extrapolated_upper, before.extrapolated_upper), delta(after.moved, before.moved),
                delta(after.open, before.open), delta(after.clamped, before.clamped));
    std::fflush(stdout);
    if (run.enable && after.applied == before.applied) {
      std::printf("  %s r = %.0f: no measured read interpolated\n", label, retention);
      met = false;
    }
    if (run.enable && run.edge && after.extrapolated == before.extrapolated) {
      std::printf("  %s r = %.0f: no measured read extrapolated\n", label, retention);
      met = false;
    }
    char rate_text[16];
    std::snprintf(rate_text, sizeof rate_text, "%.1f%%", rate);
    rates << (s == 0 ? "" : ", ") << rate_text << " of " << tally.reads;
  }
  met &= zones_total < kCacheEntries;
  char bits[64];
  std::snprintf(bits, sizeof bits, ", INTERP_CFG 0x%03x", unsigned(interp_cfg));
  return finish(env, met,
                "first-read rate " + rates.str() + " reads at r = 1, 3, 5" + bits +
                    (run.target ? ", target 90%" : ", for information"));
}

const ProfileRun kProfileTarget = {"warm cache profile", true, true, false, true};
const ProfileRun kProfileFlat = {"warm cache profile flat", false, false, false, false};
const ProfileRun kProfileSpread = {"warm cache profile spread", true, true, true, false};
const ProfileRun kProfileSpreadFlat = {"warm cache profile spread flat", false, false, true, false};

TestResult testWarmCacheProfile(uint64_t seed) { return warmCacheProfile(seed, 64, 16, 500, kProfileTarget); }
TestResult testWarmCacheProfileShort(uint64_t seed) { return warmCacheProfile(seed, 6, 12, 60, kProfileTarget); }
TestResult testWarmCacheProfileFlat(uint64_t seed) { return warmCacheProfile(seed, 64, 16, 500, kProfileFlat); }
TestResult testWarmCacheProfileSpread(uint64_t seed) { return warmCacheProfile(seed, 64, 16, 500, kProfileSpread); }
TestResult testWarmCacheProfileSpreadFlat(uint64_t seed) {
  return warmCacheProfile(seed, 64, 16, 500, kProfileSpreadFlat);
}

// Each zone is read once with all four codewords, so every first read uses the defaults.
TestResult testTableRecovery(uint64_t seed) {
  TopEnv env(measureOptions(seed));
  useMeasurementChannel(env);
  if (!g_lean_build) env.error("the table recovery run needs the build without soft read and XOR recovery (--lean)");
  if (!measurementValleyBringUp(env, false)) return finish(env, false, "bring-up");
  if (!writeValleyConfig(env, kMeasureValleyConfig & ~0x100u)) env.error("VALLEY_CFG write refused");
  const unsigned failing_needed = 700;
  const unsigned reads_per_batch = 128;
  const unsigned reads_limit = 2048;

  bool collected = true;
  std::ostringstream fractions;
  for (unsigned s = 0; s < kSettings; ++s) {
    const double retention = kMeasureRetention[s];
    unsigned block = 5000 + 1000 * s;
    unsigned reads = 0;
    unsigned failing = 0;
    unsigned recovered = 0;
    unsigned miscorrected = 0;
    while (failing < failing_needed && reads < reads_limit && env.errors() == 0) {
      env.miscorrected_passes.clear();
      for (unsigned tag = 0; tag < reads_per_batch; ++tag) {
        const unsigned die = unsigned(env.rng() % 128);
        const unsigned wordline = unsigned(env.rng() % 64);
        env.channel.setRetention(die, block, retention);
        env.send(readRequest(tag, die, block, wordline, tag % kPageTypes));
        ++block;
      }
      reads += reads_per_batch;
      std::map<unsigned, unsigned> first_failing;
      const size_t seen = env.completions.size();
      settle(env, &first_failing);

      for (size_t n = seen; n < env.completions.size(); ++n) {
        const Completion& c = env.completions[n];
        const auto it = first_failing.find(c.tag);
        const unsigned failed = it == first_failing.end() ? 0 : it->second;
        failing += bitCount(failed);
        const unsigned wrong = wrongPasses(env, c);
        miscorrected += bitCount(wrong);
        if (!c.untrusted) recovered += bitCount(failed & c.pass & ~wrong);
      }
    }
    collected &= failing >= failing_needed;
    const double fraction = percentOf(recovered, failing);
    std::printf("  table recovery r = %.0f: %u of %u codewords fail at default offsets, %u of them (%.2f%%) "
                "recovered within 8 table steps, %u miscorrected passes counted as failures (information only, "
                "not the requirement's figure)\n",
                retention, failing, reads * kCodewordsPerPage, recovered, fraction, miscorrected);
    std::fflush(stdout);
    char fraction_text[16];
    std::snprintf(fraction_text, sizeof fraction_text, "%.2f%%", fraction);
    fractions << (s == 0 ? "" : ", ") << fraction_text;
  }
  return finish(env, collected,
                "table recovery " + fractions.str() + " at r = 1, 3, 5, for information only");
}

// RECOVERY AND VALLEY ACCURACY
// Firmware of the measurement runs with the valley search: the team table, and the team
// direction in eighths, negative for the LSB level and positive for the others so that a
// positive shift lowers each page's ones count.

int measurementWeight(unsigned level) {
  const int eighths = (7 * 8 * kValleyWeight[level] * 2 + 32) / 64;
  return level == 7 ? -eighths : eighths;
}

// Every level takes the full range of the 7-bit offset field
TableBank measurementTables(const TopEnv& env, bool single_step) {
  TableBank bank = env.defaultTables();
  for (unsigned level = 0; level < kQlcLevels; ++level) {
    bank.level_map[level].weight = measurementWeight(level);
    bank.level_map[level].minimum = -64;
    bank.level_map[level].maximum = 63;
  }
  if (single_step) {
    for (unsigned pt = 0; pt < kPageTypes; ++pt) {
      bank.length[pt] = 1;
      bank.retry[pt][0] = alongDirection(-14);
    }
  }
  return bank;
}

struct RecoveryTally {
  unsigned reads = 0;
  unsigned failing = 0;
  unsigned recovered = 0;
  unsigned miscorrected = 0;
  unsigned cases = 0;
  unsigned accurate = 0;
  unsigned searches = 0;
  // searches whose codewords had all passed before the estimate, included above
  unsigned passed_searches = 0;
  unsigned passed_cases = 0;
  unsigned passed_accurate = 0;
  unsigned searches_after_pass = 0;  // begun on a pass at the defaults or a table step
  unsigned passed_in_search = 0;     // last failing codeword passed at a steering read or a probe
};

// Reads of fresh zones aged to the setting, all four codewords. A codeword fails at default
// offsets when its first decode fails, and is recovered when it passes, trusted and onto
// the written data, in a hard step. The lean build has no soft read or XOR recovery, so
// every pass of the completion is such a pass.
void recoveryRun(TopEnv& env, double retention, unsigned first_block, unsigned failing_needed, unsigned reads_limit,
                 RecoveryTally& tally) {
  const unsigned reads_per_batch = std::min(128u, reads_limit);
  unsigned block = first_block;
  RecoveryTrace trace;
  installRecoveryTrace(env, trace);
  std::map<unsigned, Request> sent;
  while (tally.failing < failing_needed && tally.reads < reads_limit && env.errors() == 0) {
    env.miscorrected_passes.clear();
    env.model.valley_estimates.clear();
    trace.steps.clear();
    for (unsigned tag = 0; tag < reads_per_batch; ++tag) {
      const unsigned die = unsigned(env.rng() % 128);
      const unsigned wordline = unsigned(env.rng() % 64);
      env.channel.setRetention(die, block, retention);
      sent[tag] = readRequest(tag, die, block, wordline, tag % kPageTypes);
      env.send(sent[tag]);
      ++block;
    }
    tally.reads += reads_per_batch;
    std::map<unsigned, unsigned> first_failing;
    const size_t seen = env.completions.size();
    settle(env, &first_failing);

    for (size_t n = seen; n < env.completions.size(); ++n) {
      const Completion& c = env.completions[n];
      const auto it = first_failing.find(c.tag);
      const unsigned failed = it == first_failing.end() ? 0 : it->second;
      tally.failing += bitCount(failed);
      const unsigned wrong = wrongPasses(env, c);
      tally.miscorrected += bitCount(wrong);
      if (!c.untrusted) tally.recovered += bitCount(failed & c.pass & ~wrong);
      if (trace.level) {
        printRecoveryTrace(env, trace, sent[c.tag], retention, failed, c.untrusted ? 0 : failed & c.pass & ~wrong);
      }
    }

    // Each level of every completed search against the channel's minimum-error offset
    for (const RefModel::ValleyEstimate& e : env.model.valley_estimates) {
      QlcAddress a;
      a.die = e.request.die;
      a.plane = e.request.plane;
      a.block = e.request.block;
      a.wordline = e.request.wordline;
      a.page_type = e.request.page_type;
      const LevelOffsets best = env.channel.minErrorOffsets(a);
      ++tally.searches;
      if (g_verbose) {
        std::printf("  search die %u block %u wl %u pt %u %s%s:", a.die, a.block, a.wordline, a.page_type,
                    e.fallback ? "fallback" : "fit", e.earlier ? ", at an earlier read" : "");
        for (unsigned level : env.channel.pageLevels(a.page_type)) {
          std::printf(" L%u %d/%d", level, int(e.offsets[level]), int(best[level]));
        }
        std::printf("\n");
      }
      tally.passed_searches += e.passed_before ? 1 : 0;
      tally.searches_after_pass += e.after_pass ? 1 : 0;
      for (unsigned level : env.channel.pageLevels(a.page_type)) {
        const unsigned near = std::abs(int(e.offsets[level]) - int(best[level])) <= 2 ? 1 : 0;
        ++tally.cases;
        tally.accurate += near;
        tally.passed_cases += e.passed_before ? 1 : 0;
        tally.passed_accurate += e.passed_before ? near : 0;
      }
      tally.passed_in_search += e.passed_before && !e.after_pass ? 1 : 0;
    }
  }
  env.decode_trace_hook = nullptr;
}

bool measurementValleyBringUp(TopEnv& env, bool single_step) {
  env.resetDut(8);
  if (!env.waitReady()) return false;
  env.writeScalars(env.options.config);
  if (single_step) env.apbWrite(reg::kStepBudget, 1);
  env.loadTables(measurementTables(env, single_step));
  env.loadSoftFirmware();
  env.apbDrain();
  if (single_step) env.model.config.step_budget = 1;
  if (!env.commitBank()) env.error("bank commit refused");
  env.model.valley_built = true;
  if (!writeValleyConfig(env, kMeasureValleyConfig)) env.error("VALLEY_CFG write refused");
  if (!writeValleySat(env, kMeasureValleySat)) env.error("VALLEY_SAT write refused");
  return env.errors() == 0;
}

// At least 99.5% of the codewords that fail at default offsets are recovered within the
// table steps plus the valley search, at r = 1, 3 and 5.
TestResult recovery(uint64_t seed, const std::vector<double>& settings, unsigned failing_needed, unsigned reads_limit) {
  TopEnv env(measureOptions(seed));
  useMeasurementChannel(env);
  if (!g_lean_build) env.error("the recovery run needs the build without soft read and XOR recovery (--lean)");
  if (!measurementValleyBringUp(env, false)) return finish(env, false, "bring-up");
  bool met = true;
  RecoveryTally all;
  std::ostringstream fractions;
  for (size_t s = 0; s < settings.size(); ++s) {
    RecoveryTally tally;
    recoveryRun(env, settings[s], 5000 + 1000 * unsigned(s), failing_needed, reads_limit, tally);
    met &= tally.failing >= failing_needed && tally.recovered * 1000 >= tally.failing * 995;
    all.cases += tally.cases;
    all.accurate += tally.accurate;
    all.searches += tally.searches;
    const double fraction = percentOf(tally.recovered, tally.failing);
    std::printf("  recovery r = %.0f: %u of %u codewords fail at default offsets, %u of them (%.2f%%) recovered "
                "within 8 table steps plus valley search, %u miscorrected passes counted as failures, %u valley "
                "searches\n",
                settings[s], tally.failing, tally.reads * kCodewordsPerPage, tally.recovered, fraction,
                tally.miscorrected, tally.searches);
    std::fflush(stdout);
    char text[16];
    std::snprintf(text, sizeof text, "%.2f%%", fraction);
    fractions << (s == 0 ? "" : ", ") << text;
  }
  std::ostringstream note;
  note << "recovered " << fractions.str() << ", target 99.5%; " << valleyNote(env);
  return finish(env, met, note.str());
}

// The valley estimate lies within 2 DAC steps of the level's minimum-error offset in at
// least 95% of cases, over the recovery run's searches and a run with a one-step table.
// A case is a search read to its estimate. In the whole-search mode every normal decode of
// the valley stage reports failed, with its true syndrome weight and ones count. The
// first-pass mode keeps the decodes, so codewords pass at steering reads and probes and are
// decoded syndrome-only from then on, and the search still reads its estimate.
enum class ValleyCases { kWholeSearch, kFirstPass };

TestResult valleyAccuracy(uint64_t seed, unsigned recovery_reads, unsigned valley_reads, unsigned searches_needed,
                          ValleyCases mode, bool judged) {
  TopEnv env(measureOptions(seed));
  useMeasurementChannel(env);
  if (!g_lean_build) env.error("the valley accuracy run needs the build without soft read and XOR recovery (--lean)");
  const bool whole = mode == ValleyCases::kWholeSearch;
  if (whole) {
    env.fail_decode_hook = [&env](unsigned ctx) {
      const JobModel* j = env.model.job(ctx);
      return j && !j->ladders.empty() && j->ladders.front().in_valley;
    };
  }
  const char* const run_name = whole ? "whole search" : "first pass";
  RecoveryTally total;
  auto report = [&](const char* run, double retention, const RecoveryTally& tally) {
    std::printf("  %s, %s r = %.0f: %u searches, %u of %u levels within 2 steps (%.1f%%); %u of them with every "
                "codeword passed before the estimate (%u begun on a pass), %u of %u levels within 2 steps\n",
                run_name, run, retention, tally.searches, tally.accurate, tally.cases,
                percentOf(tally.accurate, tally.cases), tally.passed_searches, tally.searches_after_pass,
                tally.passed_accurate, tally.passed_cases);
    std::fflush(stdout);
    total.cases += tally.cases;
    total.accurate += tally.accurate;
    total.searches += tally.searches;
    total.passed_searches += tally.passed_searches;
    total.passed_cases += tally.passed_cases;
    total.passed_accurate += tally.passed_accurate;
    total.searches_after_pass += tally.searches_after_pass;
    total.passed_in_search += tally.passed_in_search;
  };
  if (recovery_reads && measurementValleyBringUp(env, false)) {
    for (unsigned s = 0; s < kSettings; ++s) {
      RecoveryTally tally;
      recoveryRun(env, kMeasureRetention[s], 5000 + 1000 * s, ~0u, recovery_reads, tally);
      report("recovery run", kMeasureRetention[s], tally);
    }
  }
  if (measurementValleyBringUp(env, true)) {
    const double settings[] = {3.0, 5.0};
    for (unsigned s = 0; s < 2; ++s) {
      RecoveryTally tally;
      recoveryRun(env, settings[s], 20000 + 1000 * s, ~0u, valley_reads, tally);
      report("valley run", settings[s], tally);
    }
  }
  // With every normal decode of the search failed, only a search begun on a pass has every
  // codeword passed at its estimate
  if (whole && total.passed_in_search) {
    env.error(std::to_string(total.passed_in_search) +
              " searches passed at a steering read or a probe with every valley decode failed");
  }
  const bool met = total.searches >= searches_needed && total.accurate * 100 >= total.cases * 95;
  const RefModel::ValleyTally& v = env.model.valley;
  char note[480];
  std::snprintf(note, sizeof note,
                "%s: %u of %u levels within 2 steps (%.1f%%) over %u searches, %s; %u searches with every "
                "codeword passed before the estimate (%u of %u levels within 2 steps), %u begun on a pass; %u "
                "started at the last table step (%u with a lower step before it), %u valley steps without a metric",
                run_name, total.accurate, total.cases, percentOf(total.accurate, total.cases), total.searches,
                judged ? "target 95%" : "for information", total.passed_searches, total.passed_accurate,
                total.passed_cases, total.searches_after_pass, v.start_last, v.start_last_moved, v.timeouts);
  return finish(env, judged ? met : total.searches > 0, note);
}

TestResult testRecovery(uint64_t seed) { return recovery(seed, {1.0, 3.0, 5.0}, 700, 2048); }
TestResult testRecoveryShort(uint64_t seed) { return recovery(seed, {5.0}, 40, 16); }
TestResult testValleyAccuracy(uint64_t seed) {
  return valleyAccuracy(seed, 512, 256, 400, ValleyCases::kWholeSearch, true);
}
TestResult testValleyAccuracyWholeShort(uint64_t seed) {
  return valleyAccuracy(seed, 0, 16, 24, ValleyCases::kWholeSearch, true);
}
TestResult testValleyFirstPass(uint64_t seed) {
  return valleyAccuracy(seed, 512, 256, 400, ValleyCases::kFirstPass, false);
}
TestResult testValleyAccuracyShort(uint64_t seed) {
  return valleyAccuracy(seed, 0, 12, 12, ValleyCases::kFirstPass, true);
}

TestResult testQuiet(uint64_t seed) {
  TopEnv env(baseOptions(seed));
  env.resetDut(8);
  env.run(5000);
  const bool quiet = env.ops.empty() && env.completions.empty();
  if (!quiet) env.error("ops or completions with no request");
  TestResult result;
  result.cycles = env.cycle();
  result.pass = env.errors() == 0;
  return result;
}

TestResult testRestoreActive(uint64_t seed) { return testRestore(seed, false); }

// The same test with both banks loaded, so that the result does not depend on the bank a RESTORE uses
TestResult testRestoreBothBanks(uint64_t seed) { return testRestore(seed, true); }

TestResult testLatencyShort(uint64_t seed) { return testLatency(seed, 150, 4608, true); }
TestResult testLatencyQuiet(uint64_t seed) { return testLatency(seed, 100, 4608, false); }
TestResult testLatencyFull(uint64_t seed) { return testLatency(seed, 1000, 36864, true); }

}  // namespace

const std::vector<TestEntry>& topTests() {
  static const std::vector<TestEntry> tests = {
      {"quiet", testQuiet},
      {"main_path", testMainPath},
      {"four_page_types", testFourPageTypes},
      {"back_to_back_hits", testBackToBackHits},
      {"hit_worse", testHitWorse},
      {"erase_race", testEraseRace},
      {"untrusted_clamp", testUntrustedClamp},
      {"syndrome_first_pass", testSyndromeFirstPass},
      {"trust_miscorrection", testTrustMiscorrection},
      {"random", testRandom},
      {"random_valley", testRandomValley},
      {"faults", testFaults},
      {"faults_plan", testFaultsPlan},
      {"late_decodes", testLateDecodes},
      {"stuck_channel", testStuckChannel},
      {"abort_deadline", testAbortDeadline},
      {"deadlines", testDeadlines},
      {"abort_burst", testAbortBurst},
      {"table_commit", testTableCommit},
      {"registers", testRegisters},
      {"reset_traffic", testResetTraffic},
      {"first_cycle", testFirstCycle},
      {"restore", testRestoreActive},
      {"restore_both_banks", testRestoreBothBanks},
      {"invalidate_outstanding", testInvalidateOutstanding},
      {"valley_paths", testValleyPaths},
      {"valley_clamp", testValleyClamp},
      {"valley_interrupts", testValleyInterrupts},
      {"valley_hit_worse", testValleyHitWorse},
      {"valley_steering", testValleySteering},
      {"valley_steering_timeout", testValleySteeringTimeout},
      {"valley_steering_interrupts", testValleySteeringInterrupts},
      {"valley_steering_reset", testValleySteeringReset},
      {"valley_start", testValleyStart},
      {"valley_start_timeout", testValleyStartTimeout},
      {"valley_repeat", testValleyRepeat},
      {"valley_repeat_interrupts", testValleyRepeatInterrupts},
      {"valley_repeat_soft", testValleyRepeatSoft},
      {"valley_after_pass", testValleyAfterPass},
      {"valley_pass_in_search", testValleyPassInSearch},
      {"valley_after_pass_faults", testValleyAfterPassFaults},
      {"latency", testLatencyShort},
      {"latency_quiet", testLatencyQuiet},
      {"latency_behind_first", testLatencyBehindFirst},
      {"latency_behind_first_low", testLatencyBehindFirstLow},
      {"latency_behind_host", testLatencyBehindHost},
      {"latency_behind_host_low", testLatencyBehindHostLow},
      {"throughput", testThroughput},
      {"latency_full", testLatencyFull},
      {"warm_cache", testWarmCache},
      {"warm_cache_short", testWarmCacheShort},
      {"warm_cache_temp", testWarmCacheTemp},
      {"warm_cache_temp_short", testWarmCacheTempShort},
      {"warm_cache_temp_flat", testWarmCacheTempFlat},
      {"warm_cache_profile", testWarmCacheProfile},
      {"warm_cache_profile_short", testWarmCacheProfileShort},
      {"warm_cache_profile_flat", testWarmCacheProfileFlat},
      {"warm_cache_profile_spread", testWarmCacheProfileSpread},
      {"warm_cache_profile_spread_flat", testWarmCacheProfileSpreadFlat},
      {"table_recovery", testTableRecovery},
      {"recovery", testRecovery},
      {"recovery_short", testRecoveryShort},
      {"valley_accuracy", testValleyAccuracy},
      {"valley_accuracy_short", testValleyAccuracyShort},
      {"valley_accuracy_whole_short", testValleyAccuracyWholeShort},
      {"valley_first_pass", testValleyFirstPass},
  };
  return tests;
}

}  // namespace rrm_dv
