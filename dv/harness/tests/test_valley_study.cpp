#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <mutex>
#include <random>
#include <string>
#include <vector>

#include "../ldpc.h"
#include "../qlc_channel.h"
#include "test_check.h"

using namespace rrm_dv;

namespace {

// SEARCH SETTINGS
// Weights in eighths of a DAC step per unit of t, t in sixteenths, jumps in spacings,
// the saturation threshold per codeword of the fixed set.
struct SearchConfig {
  std::array<int, kQlcLevels> weight{};
  unsigned steer_reads = 7;
  unsigned first_jump = 2;
  unsigned largest_jump = 3;
  unsigned saturation = 1900;
  unsigned probes = 5;
  unsigned spacing = 1;
  bool start_last = true;  // start at the last table step after a saturated ladder
  unsigned timeouts_per_million = 0;  // decodes after the first read that miss their deadline
};

constexpr int kLegalMinimum = -64;
constexpr int kLegalMaximum = 63;
constexpr int kTableStart = -14;

int64_t roundDivide(int64_t numerator, int64_t denominator) {
  if (denominator < 0) {
    numerator = -numerator;
    denominator = -denominator;
  }
  const int64_t magnitude = (std::llabs(numerator) * 2 + denominator) / (2 * denominator);
  return numerator < 0 ? -magnitude : magnitude;
}

// Team direction 7 w(L) / 32 in eighths, halves away from zero, with a sign per page type
std::array<int, kQlcLevels> teamWeights(const QlcChannel& channel, const std::array<int, kPageTypes>& sign) {
  std::array<int, kQlcLevels> weight{};
  for (unsigned level = 0; level < kQlcLevels; ++level) {
    const int eighths = int(roundDivide(7 * 8 * int64_t(kValleyWeight[level]), 32));
    weight[level] = sign[channel.levelPageType(level)] * eighths;
  }
  return weight;
}

// ONE STEP OF A JOB
struct Point {
  int t16 = 0;  // position on the steering line, sixteenths of t
  LevelOffsets offsets{};
  uint64_t metric = 0;
  int64_t disparity = 0;
  bool complete = true;  // every decode of the fixed set reported
  bool table = false;
};

struct Reader {
  const QlcChannel& channel;
  const LdpcCode& code;
  bool memo = false;  // sweeps reuse a read of the same offsets so that settings compare fairly
  std::map<std::pair<unsigned, LevelOffsets>, std::pair<uint32_t, uint32_t>> cache;

  std::pair<uint32_t, uint32_t> readCodeword(const QlcAddress& a, const LevelOffsets& offsets, uint64_t nonce) {
    const auto key = std::make_pair(a.codeword, offsets);
    if (memo) {
      const auto it = cache.find(key);
      if (it != cache.end()) return it->second;
      nonce = 0;
      for (int8_t o : offsets) nonce = nonce * 131 + uint64_t(uint8_t(o));
    }
    const ReadResult r = channel.read(a, offsets, 0, nonce);
    const auto value = std::make_pair(code.syndromeWeight(r.errors), r.ones_count);
    if (memo) cache[key] = value;
    return value;
  }
};

struct Job {
  QlcAddress address;
  unsigned fixed = 0;
  uint64_t nonce = 100;
  std::vector<Point> records;
  std::mt19937_64 late{1};  // draws the decodes that miss their deadline
  unsigned timeouts_per_million = 0;
};

// A step in which a decode of the fixed set misses its deadline has no metric and no
// disparity, as in the block
Point readStep(Reader& reader, Job& job, const LevelOffsets& offsets, int t16, bool table = false) {
  Point p;
  p.t16 = t16;
  p.offsets = offsets;
  p.table = table;
  for (unsigned cw = 0; cw < kCodewordsPerPage; ++cw) {
    if (!((job.fixed >> cw) & 1)) continue;
    QlcAddress a = job.address;
    a.codeword = cw;
    const auto m = reader.readCodeword(a, offsets, job.nonce++);
    p.metric += m.first;
    p.disparity += int64_t(m.second) - int64_t(reader.channel.codewordBits() / 2);
    if (job.timeouts_per_million && job.late() % 1000000 < job.timeouts_per_million) p.complete = false;
  }
  if (!p.complete) {
    p.metric = 0;
    p.disparity = 0;
  }
  job.records.push_back(p);
  return p;
}

LevelOffsets along(const QlcChannel& channel, const SearchConfig& config, unsigned page_type,
                   const LevelOffsets& base, int t16) {
  LevelOffsets offsets = base;
  for (unsigned level : channel.pageLevels(page_type)) {
    const int value = int(base[level]) + int(roundDivide(int64_t(t16) * config.weight[level], 128));
    offsets[level] = int8_t(std::max(kLegalMinimum, std::min(kLegalMaximum, value)));
  }
  return offsets;
}

// Lowest metric from record first on, the earliest on a tie, or record first when none has one
size_t runningMinimum(const std::vector<Point>& records, size_t first) {
  size_t best = records.size();
  for (size_t n = first; n < records.size(); ++n) {
    if (!records[n].complete) continue;
    if (best == records.size() || records[n].metric < records[best].metric) best = n;
  }
  return best == records.size() ? first : best;
}

enum SteerEnd { kEndBelow, kEndReads, kEndNoChange, kEndNoMetric, kEndCount };

struct SearchResult {
  LevelOffsets estimate{};
  SteerEnd end = kEndBelow;
  unsigned steering_reads = 0;
  int landing_t16 = 0;        // last steering point
  int first_below_t16 = 0;    // first steering point under the threshold
  bool below_seen = false;
  bool fallback = false;
  bool started_last = false;
  unsigned secants = 0;
  unsigned guard_jumps = 0;
  unsigned bracketed = 0;
};

// WHOLE SEARCH
// Steering by the secant rule while the newest point is saturated, then three to five
// probes around the running minimum and the parabola vertex.
SearchResult search(Reader& reader, Job& job, const SearchConfig& config) {
  const QlcChannel& channel = reader.channel;
  const unsigned pt = job.address.page_type;
  const unsigned fixed_count = unsigned(__builtin_popcount(job.fixed));
  const uint64_t threshold = uint64_t(config.saturation) * fixed_count;
  const int s16 = 16 * int(std::max(1u, config.spacing));
  SearchResult result;

  // Start at the best step so far, or at the last table step after a saturated ladder,
  // where the running minimum then restarts
  const size_t lowest = runningMinimum(job.records, 0);
  const bool saturated = job.records[lowest].complete && job.records[lowest].metric >= threshold;
  size_t minimum_from = 0;
  size_t start = lowest;
  if (config.start_last && job.records.back().table && job.records.back().complete && saturated) {
    start = job.records.size() - 1;
    minimum_from = start;
    result.started_last = true;
  }
  const Point origin = job.records[start];
  std::vector<Point> line = {origin};
  std::vector<size_t> line_record = {start};
  line.front().t16 = 0;
  bool below = origin.metric < threshold;
  bool balanced = origin.disparity == 0;
  bool measured = origin.complete;
  int newest_positive = -1;  // newest points of each sign, for the bracket
  int newest_negative = -1;
  if (origin.disparity > 0) newest_positive = 0;
  if (origin.disparity < 0) newest_negative = 0;
  while (measured && !below && !balanced && result.steering_reads < config.steer_reads) {
    const Point& newest = line.back();
    const int sign = newest.disparity > 0 ? 1 : -1;
    const int64_t limit = int64_t(std::max(1u, config.largest_jump)) * s16;
    const bool bracket = newest_positive >= 0 && newest_negative >= 0;
    const int low = bracket ? std::min(line[newest_positive].t16, line[newest_negative].t16) : 0;
    const int high = bracket ? std::max(line[newest_positive].t16, line[newest_negative].t16) : 0;
    if (bracket && high - low <= 1) break;
    int next = 0;
    if (line.size() == 1) {
      next = sign * int(std::min<int64_t>(int64_t(std::max(1u, config.first_jump)) * s16, limit));
    } else {
      const Point& previous = line[line.size() - 2];
      const int64_t delta = newest.t16 - previous.t16;
      const int64_t change = newest.disparity - previous.disparity;
      if (change == 0 || std::llabs(newest.disparity * delta) >= limit * std::llabs(change)) {
        next = newest.t16 + sign * int(limit);
        ++result.guard_jumps;
      } else {
        next = newest.t16 - int(roundDivide(newest.disparity * delta, change));
        ++result.secants;
      }
    }
    if (bracket && (next <= low || next >= high)) {
      next = int(std::floor((low + high) / 2.0));
      ++result.bracketed;
    }

    const LevelOffsets offsets = along(channel, config, pt, origin.offsets, next);
    if (offsets == newest.offsets) {
      result.end = kEndNoChange;
      break;
    }
    line.push_back(readStep(reader, job, offsets, next));
    line_record.push_back(job.records.size() - 1);
    ++result.steering_reads;
    measured = line.back().complete;
    if (!measured) {
      result.end = kEndNoMetric;
      break;
    }
    if (line.back().disparity > 0) newest_positive = int(line.size() - 1);
    if (line.back().disparity < 0) newest_negative = int(line.size() - 1);
    balanced = line.back().disparity == 0;
    below = line.back().metric < threshold;
    if (below && !result.below_seen) {
      result.below_seen = true;
      result.first_below_t16 = next;
    }
  }
  if (!below && result.end != kEndNoChange && result.end != kEndNoMetric) result.end = kEndReads;
  result.landing_t16 = line.back().t16;

  // Fit around the running minimum, which is the start or a steering read
  const size_t base_index = runningMinimum(job.records, minimum_from);
  const Point base = job.records[base_index];
  int base_t16 = 0;
  for (size_t n = 0; n < line.size(); ++n) {
    if (line_record[n] == base_index) base_t16 = line[n].t16;
  }
  const Point* left = nullptr;
  const Point* right = nullptr;
  for (size_t n = 0; n < line.size(); ++n) {
    const Point& p = line[n];
    if (!p.complete || line_record[n] == base_index) continue;
    if (p.t16 < base_t16 && (!left || p.t16 > left->t16)) left = &p;
    if (p.t16 > base_t16 && (!right || p.t16 < right->t16)) right = &p;
  }
  int first_side = base.disparity > 0 ? 1 : -1;
  if (left && right && left->metric != right->metric) {
    first_side = right->metric < left->metric ? 1 : -1;
  } else if (left && !right) {
    first_side = -1;
  } else if (right && !left) {
    first_side = 1;
  }

  struct Sample {
    int position = 0;
    bool complete = true;
    uint64_t metric = 0;
  };
  std::vector<Sample> samples = {{0, base.complete, base.metric}};
  const unsigned probes = std::min(5u, std::max(3u, config.probes));
  unsigned done = 0;
  const int unit = int(std::max(1u, config.spacing));
  while (true) {
    size_t centre = 0;
    bool have_centre = false;
    for (size_t n = 0; n < samples.size(); ++n) {
      if (!samples[n].complete) continue;
      if (!have_centre || samples[n].metric < samples[centre].metric) centre = n;
      have_centre = true;
    }
    const int c = samples[centre].position;
    const Sample* minus_sample = nullptr;
    const Sample* plus_sample = nullptr;
    for (const Sample& sample : samples) {
      if (sample.position == c - unit) minus_sample = &sample;
      if (sample.position == c + unit) plus_sample = &sample;
    }
    const bool minus = minus_sample != nullptr;
    const bool plus = plus_sample != nullptr;
    if ((!minus || !plus) && done < probes) {
      const int t = !minus && !plus ? c + first_side * unit : (!minus ? c - unit : c + unit);
      const LevelOffsets offsets = along(channel, config, pt, base.offsets, 16 * t);
      const Point probe = readStep(reader, job, offsets, 16 * t);
      samples.push_back({t, probe.complete, probe.metric});
      ++done;
      continue;
    }
    const bool neighbours = have_centre && minus && plus && minus_sample->complete && plus_sample->complete;
    const int64_t m_minus = neighbours ? int64_t(minus_sample->metric) : 0;
    const int64_t m_plus = neighbours ? int64_t(plus_sample->metric) : 0;
    const int64_t curvature = neighbours ? m_minus - 2 * int64_t(samples[centre].metric) + m_plus : 0;
    if (curvature > 0) {
      const int64_t t16 = roundDivide(16 * (2 * int64_t(c) * curvature + int64_t(unit) * (m_minus - m_plus)), 2 * curvature);
      result.estimate = along(channel, config, pt, base.offsets, int(t16));
    } else {
      result.fallback = true;
      result.estimate = job.records[runningMinimum(job.records, minimum_from)].offsets;
    }
    break;
  }
  return result;
}

// CASES OF THE VALLEY RUN
struct Case {
  QlcAddress address;
  unsigned fixed = 0;
  bool searched = false;
  bool table_pass = false;  // the valley run would not search this one
};

struct Tally {
  unsigned searches = 0;
  unsigned levels = 0;
  unsigned near = 0;
  unsigned fallbacks = 0;
  unsigned started_last = 0;
  unsigned steps = 0;
  unsigned late_steps = 0;  // steps after the first read without a metric
  unsigned steering_reads = 0;
  std::array<unsigned, kEndCount> ends{};
  unsigned secants = 0;
  unsigned guard_jumps = 0;
  unsigned bracketed = 0;
  double landing = 0.0;
  double first_below = 0.0;
  unsigned below_seen = 0;
  void add(const Tally& o) {
    searches += o.searches;
    levels += o.levels;
    near += o.near;
    fallbacks += o.fallbacks;
    started_last += o.started_last;
    steps += o.steps;
    late_steps += o.late_steps;
    steering_reads += o.steering_reads;
    for (unsigned e = 0; e < kEndCount; ++e) ends[e] += o.ends[e];
    secants += o.secants;
    guard_jumps += o.guard_jumps;
    bracketed += o.bracketed;
    landing += o.landing;
    first_below += o.first_below;
    below_seen += o.below_seen;
  }
};

// Addresses of the valley run, with the codewords that fail the first read. Every job with
// a failing codeword searches, also one that the table step would pass, so that every
// setting holds searches. Those are marked and counted apart.
std::vector<Case> drawCases(QlcChannel& channel, const MinSumDecoder& decoder, ThreadPool& pool, double retention,
                            unsigned per_page_type, uint64_t seed) {
  std::mt19937_64 rng(seed);
  std::vector<Case> cases(per_page_type * kPageTypes);
  for (size_t i = 0; i < cases.size(); ++i) {
    QlcAddress& a = cases[i].address;
    a.die = unsigned(rng() % 128);
    a.plane = unsigned(rng() % 2);
    a.block = 2000 + unsigned(i);
    a.wordline = unsigned(rng() % channel.settings().wordlines_per_block);
    a.page_type = unsigned(i % kPageTypes);
    channel.setRetention(a.die, a.block, retention);
  }
  pool.parallelFor(cases.size(), [&](size_t i) {
    Case& c = cases[i];
    unsigned failing = 0;
    for (unsigned cw = 0; cw < kCodewordsPerPage; ++cw) {
      QlcAddress a = c.address;
      a.codeword = cw;
      if (!decoder.decodeHard(channel.read(a, LevelOffsets{}, 0, 1).errors).pass) c.fixed |= 1u << cw;
    }
    for (unsigned cw = 0; cw < kCodewordsPerPage; ++cw) {
      QlcAddress a = c.address;
      a.codeword = cw;
      if ((c.fixed >> cw) & 1 && !decoder.decodeHard(channel.read(a, alongDirection(kTableStart), 0, 2).errors).pass)
        failing |= 1u << cw;
    }
    c.searched = c.fixed != 0;
    c.table_pass = c.fixed != 0 && failing == 0;
  });
  return cases;
}

Tally runCases(const QlcChannel& channel, const LdpcCode& code, ThreadPool& pool, const std::vector<Case>& cases,
               const SearchConfig& config, bool memo, std::vector<std::map<std::pair<unsigned, LevelOffsets>,
                                                                          std::pair<uint32_t, uint32_t>>>* caches,
               std::array<Tally, kPageTypes>& per_page) {
  std::vector<Tally> tallies(cases.size());
  pool.parallelFor(cases.size(), [&](size_t i) {
    const Case& c = cases[i];
    if (!c.searched) return;
    Reader reader{channel, code, memo, {}};
    if (caches) reader.cache.swap((*caches)[i]);
    Job job;
    job.address = c.address;
    job.fixed = c.fixed;
    job.nonce = 1000 + 64 * i;
    job.late.seed(0x1a7e + i);
    readStep(reader, job, LevelOffsets{}, 0);
    job.timeouts_per_million = config.timeouts_per_million;
    readStep(reader, job, alongDirection(kTableStart), 0, true);
    const SearchResult r = search(reader, job, config);
    if (caches) reader.cache.swap((*caches)[i]);
    if (std::getenv("RRM_STUDY_VERBOSE")) {
      std::string text;
      char item[64];
      for (const Point& p : job.records) {
        std::snprintf(item, sizeof item, " %d:%llu/%lld", int(p.offsets[14] + p.offsets[7]), (unsigned long long)p.metric,
                      (long long)p.disparity);
        text += item;
      }
      text += " |";
      const LevelOffsets best = channel.minErrorOffsets(c.address);
      for (unsigned level : channel.pageLevels(c.address.page_type)) {
        std::snprintf(item, sizeof item, " %d/%d", int(r.estimate[level]), int(best[level]));
        text += item;
      }
      std::printf("   pt %u%s%s\n", c.address.page_type, r.fallback ? " fallback" : "", text.c_str());
    }

    Tally& t = tallies[i];
    t.searches = 1;
    const LevelOffsets best = channel.minErrorOffsets(c.address);
    for (unsigned level : channel.pageLevels(c.address.page_type)) {
      ++t.levels;
      t.near += std::abs(int(r.estimate[level]) - int(best[level])) <= 2 ? 1 : 0;
    }
    t.fallbacks = r.fallback;
    t.started_last = r.started_last;
    for (size_t n = 1; n < job.records.size(); ++n) {
      ++t.steps;
      t.late_steps += job.records[n].complete ? 0 : 1;
    }
    t.steering_reads = r.steering_reads;
    t.ends[r.end] = 1;
    t.secants = r.secants;
    t.guard_jumps = r.guard_jumps;
    t.bracketed = r.bracketed;
    t.landing = r.landing_t16 / 16.0;
    t.first_below = r.below_seen ? r.first_below_t16 / 16.0 : 0.0;
    t.below_seen = r.below_seen;
  });
  Tally total;
  for (auto& p : per_page) p = Tally();
  for (size_t i = 0; i < cases.size(); ++i) {
    total.add(tallies[i]);
    per_page[cases[i].address.page_type].add(tallies[i]);
  }
  return total;
}

// Where the disparity balances and the metric leaves saturation along the direction from
// the valley run's table step, averaged over a few addresses per page type.
void landingScan(const QlcChannel& channel, const LdpcCode& code, ThreadPool& pool, const std::vector<Case>& cases,
                 const SearchConfig& config, unsigned per_page_type, double retention) {
  constexpr int kReach = 8 * 16;
  constexpr int kStride = 4;
  struct Scan {
    double balance = NAN;
    double below = NAN;
    double best = NAN;
    std::vector<int> balance_error;
  };
  std::vector<Scan> scans(cases.size());
  std::vector<size_t> picked;
  std::array<unsigned, kPageTypes> taken{};
  for (size_t i = 0; i < cases.size(); ++i) {
    const unsigned pt = cases[i].address.page_type;
    if (cases[i].searched && taken[pt] < per_page_type) {
      picked.push_back(i);
      ++taken[pt];
    }
  }
  pool.parallelFor(picked.size(), [&](size_t k) {
    const size_t i = picked[k];
    const Case& c = cases[i];
    Reader reader{channel, code, false, {}};
    Job job;
    job.address = c.address;
    job.fixed = c.fixed;
    job.nonce = 500000 + 4096 * i;
    const LevelOffsets start = alongDirection(kTableStart);
    const unsigned fixed_count = unsigned(__builtin_popcount(c.fixed));
    Scan& scan = scans[i];
    // Scan towards the lowest exact page error, one read of the fixed set every quarter
    double lowest = 2.0;
    int side = 1;
    for (int t16 = -kReach; t16 <= kReach; t16 += kStride) {
      const double rate = channel.pageErrorRate(c.address, along(channel, config, c.address.page_type, start, t16));
      if (rate < lowest) {
        lowest = rate;
        scan.best = t16 / 16.0;
        side = t16 < 0 ? -1 : 1;
      }
    }
    Point previous;
    for (int step = 0; step * kStride <= kReach; ++step) {
      const int t16 = side * step * kStride;
      const LevelOffsets offsets = along(channel, config, c.address.page_type, start, t16);
      const Point p = readStep(reader, job, offsets, t16);
      if (step > 0 && std::isnan(scan.balance) && (previous.disparity > 0) != (p.disparity > 0)) {
        const double f = double(previous.disparity) / double(previous.disparity - p.disparity);
        scan.balance = (previous.t16 + f * (p.t16 - previous.t16)) / 16.0;
        const LevelOffsets best = channel.minErrorOffsets(c.address);
        for (unsigned level : channel.pageLevels(c.address.page_type))
          scan.balance_error.push_back(int(p.offsets[level]) - int(best[level]));
      }
      if (std::isnan(scan.below) && p.metric < uint64_t(config.saturation) * fixed_count) scan.below = t16 / 16.0;
      previous = p;
    }
  });
  for (unsigned pt = 0; pt < kPageTypes; ++pt) {
    double balance = 0.0;
    double below = 0.0;
    double best = 0.0;
    unsigned n_balance = 0;
    unsigned n_below = 0;
    unsigned n = 0;
    int worst = 0;
    for (size_t i : picked) {
      if (cases[i].address.page_type != pt) continue;
      const Scan& s = scans[i];
      ++n;
      best += s.best;
      if (!std::isnan(s.balance)) {
        balance += s.balance;
        ++n_balance;
        for (int e : s.balance_error) worst = std::abs(e) > std::abs(worst) ? e : worst;
      }
      if (!std::isnan(s.below)) {
        below += s.below;
        ++n_below;
      }
    }
    std::printf(
        "  r = %.0f page type %u: balance at t = %.2f (%u of %u), first point below saturation at t = %.2f "
        "(%u of %u), lowest page error at t = %.2f, largest level error at balance %+d steps\n",
        retention, pt, n_balance ? balance / n_balance : NAN, n_balance, n, n_below ? below / n_below : NAN, n_below, n,
        n ? best / n : NAN, worst);
  }
}

void printTally(const char* label, const Tally& t) {
  std::printf(
      "  %s: %u searches, %u of %u levels within 2 steps (%.1f%%), %u started at the table step, %u fallbacks, "
      "%.2f steering reads per search, ends %u/%u/%u/%u (below, reads, no change, no metric), %u secants, "
      "%u guard jumps, %u bracketed, mean landing t = %.2f, %u of %u steps without a metric\n",
      label, t.searches, t.near, t.levels, t.levels ? 100.0 * t.near / t.levels : 0.0, t.started_last, t.fallbacks,
      t.searches ? double(t.steering_reads) / t.searches : 0.0, t.ends[kEndBelow], t.ends[kEndReads],
      t.ends[kEndNoChange], t.ends[kEndNoMetric], t.secants, t.guard_jumps, t.bracketed,
      t.searches ? t.landing / t.searches : 0.0, t.late_steps, t.steps);
}

}  // namespace

// Without arguments the test checks the measurement firmware's values on a reduced
// sample. "sweep" compares other values on a shared set of reads.
int main(int argc, char** argv) {
  const bool sweep = argc > 1 && std::strcmp(argv[1], "sweep") == 0;
  const unsigned per_page_type = argc > 2 ? unsigned(std::atoi(argv[2])) : 24;
  const unsigned threads = argc > 3 ? unsigned(std::atoi(argv[3])) : 3;
  TestCount count;
  QlcChannel channel;
  LdpcCode code(channel.codewordBits());
  MinSumDecoder decoder(code);
  ThreadPool pool(threads);

  SearchConfig chosen;
  chosen.weight = teamWeights(channel, {-1, 1, 1, 1});
  chosen.steer_reads = 7;
  chosen.first_jump = 2;
  chosen.largest_jump = 2;
  chosen.saturation = 1850;
  chosen.probes = 5;
  chosen.spacing = 1;
  chosen.start_last = true;
  // The harness's decoders answer 10 to 160 cycles after their DATA_OUT, and at 320 cycles
  // per microsecond a 60 us deadline is 19,200 cycles, so none of them times out unless
  // thousands of reports queue at the decoder port. The checked search therefore loses no
  // decode. Two rates of lost decodes after the first read are reported for information.
  const unsigned timeout_rates[] = {5000, 50000};

  const double settings[] = {1.0, 3.0, 5.0};
  if (sweep) {
    std::vector<SearchConfig> configs;
    for (int last = 0; last < 2; ++last)
      for (unsigned first : {1u, 2u, 3u})
        for (unsigned largest : {2u, 3u, 4u})
          for (unsigned saturation : {1700u, 1850u, 1950u})
            for (unsigned probes : {3u, 5u}) {
              SearchConfig c = chosen;
              c.start_last = last;
              c.first_jump = first;
              c.largest_jump = std::max(first, largest);
              c.saturation = saturation;
              c.probes = probes;
              configs.push_back(c);
            }
    std::vector<std::vector<Case>> cases;
    std::vector<std::vector<std::map<std::pair<unsigned, LevelOffsets>, std::pair<uint32_t, uint32_t>>>> caches;
    for (unsigned s = 0; s < 3; ++s) {
      cases.push_back(drawCases(channel, decoder, pool, settings[s], per_page_type, 0x7a11e + s));
      caches.emplace_back(cases.back().size());
    }
    for (const SearchConfig& c : configs) {
      std::array<unsigned, kPageTypes> near{};
      std::array<unsigned, kPageTypes> levels{};
      Tally all;
      double worst = 100.0;
      for (unsigned s = 0; s < 3; ++s) {
        std::array<Tally, kPageTypes> per_page;
        all.add(runCases(channel, code, pool, cases[s], c, true, &caches[s], per_page));
        for (unsigned pt = 0; pt < kPageTypes; ++pt) {
          near[pt] += per_page[pt].near;
          levels[pt] += per_page[pt].levels;
          if (per_page[pt].levels) worst = std::min(worst, 100.0 * per_page[pt].near / per_page[pt].levels);
        }
      }
      std::printf("start %s first %u largest %u saturation %u probes %u: %.1f%% overall, worst case %.1f%%, %.2f reads,",
                  c.start_last ? "last" : "best", c.first_jump, c.largest_jump, c.saturation, c.probes,
                  100.0 * all.near / all.levels, worst, double(all.steering_reads) / all.searches);
      for (unsigned pt = 0; pt < kPageTypes; ++pt)
        std::printf(" pt%u %.1f%%", pt, levels[pt] ? 100.0 * near[pt] / levels[pt] : 0.0);
      std::printf("\n");
      std::fflush(stdout);
    }
    return 0;
  }

  std::printf("valley search from table step t = %d, %u reads per page type and setting\n", kTableStart,
              per_page_type);
  for (unsigned s = 0; s < 3; ++s) {
    const std::vector<Case> cases = drawCases(channel, decoder, pool, settings[s], per_page_type, 0x7a11e + s);
    std::array<Tally, kPageTypes> per_page;
    const Tally total = runCases(channel, code, pool, cases, chosen, false, nullptr, per_page);
    landingScan(channel, code, pool, cases, chosen, 4, settings[s]);
    char label[96];
    for (unsigned pt = 0; pt < kPageTypes; ++pt) {
      std::snprintf(label, sizeof label, "r = %.0f page type %u", settings[s], pt);
      printTally(label, per_page[pt]);
      std::snprintf(label, sizeof label, "r = %.0f page type %u: 95%% of levels within 2 steps", settings[s], pt);
      count.check(per_page[pt].levels > 0 && per_page[pt].near * 100 >= per_page[pt].levels * 95, label);
    }
    std::snprintf(label, sizeof label, "r = %.0f all page types", settings[s]);
    printTally(label, total);

    // For information: the start at the best step, and a higher timeout rate
    std::array<Tally, kPageTypes> other;
    SearchConfig best_start = chosen;
    best_start.start_last = false;
    std::snprintf(label, sizeof label, "r = %.0f all page types, start at the best step", settings[s]);
    printTally(label, runCases(channel, code, pool, cases, best_start, false, nullptr, other));
    for (unsigned rate : timeout_rates) {
      SearchConfig late = chosen;
      late.timeouts_per_million = rate;
      std::snprintf(label, sizeof label, "r = %.0f all page types, %.1f%% of decodes time out", settings[s],
                    rate / 10000.0);
      printTally(label, runCases(channel, code, pool, cases, late, false, nullptr, other));
      for (unsigned pt = 0; pt < kPageTypes; ++pt) {
        std::snprintf(label, sizeof label, "r = %.0f page type %u, %.1f%% of decodes time out", settings[s], pt,
                      rate / 10000.0);
        printTally(label, other[pt]);
      }
    }
    std::fflush(stdout);
  }
  return count.finish();
}
