#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vrrm_valley.h"
#include "verilated.h"

#include "../../harness/tests/test_check.h"
#include "valley_model.h"

using rrm_dv::TestCount;
using valley::kLevels;
using valley::Offsets;
using valley::Proposal;
using valley::Record;

namespace {

#ifdef VALLEY_CONTEXTS
constexpr int kContexts = VALLEY_CONTEXTS;
#else
constexpr int kContexts = 272;
#endif
constexpr int kReadyAlways = 0;
constexpr int kReadyRandom = 1;
constexpr int kReadyLongLow = 2;

const char* kindName(int kind) {
  switch (kind) {
    case valley::kPropProbe: return "PROBE";
    case valley::kPropFinal: return "FINAL";
    case valley::kPropNone: return "NONE";
    default: return "?";
  }
}

// Metric of a probe at shift t.
enum class Shape { kParabola, kLinear, kFlat, kRandom, kSaturated };

struct Job {
  int ctx = 0;
  int gen = 0;
  int pt = 0;
  int bank = 0;
  int table_left = 0;  // records before START, START included
  int table_from = 0;  // records before the first table step
  int sent = 0;        // records before START sent so far
  bool waiting = false;
  bool done = false;
  bool has_probe = false;
  double probe_t = 0.0;
  Offsets probe_offsets{};
  uint64_t next_cycle = 0;
  Shape shape = Shape::kParabola;
  double curve = 1.0;
  double centre = 0.0;
  int floor = 100;
  int noise = 0;
  int disparity_sign = 0;  // forced sign of the disparity, 0 for random
  std::vector<int> table_metrics;  // scripted table metrics, front first
  std::vector<int> table_disparity;
  std::vector<Offsets> table_offsets;
  std::map<int, int> probe_metrics;  // scripted metric by shift, replaces the shape
  int codewords = 1;
  double balance = 0.0;     // shift of a balanced ones count
  double slope = 2000.0;    // disparity per valley shift
  int cap = 65534;          // saturated metric
  double no_metric = 0.0;   // chance that a search read has no metric
  std::vector<std::pair<int, int>> reads;  // scripted metric and disparity per search read
  size_t read_index = 0;
  bool last_steer = false;
};

struct Coverage {
  int steer_starts = 0;
  int steer_reads = 0;
  int first_jumps = 0;
  int guards = 0;
  int secants = 0;
  int midpoints = 0;
  int inside = 0;
  int ended[7] = {0, 0, 0, 0, 0, 0, 0};
  int no_metric_steer = 0;
  int no_metric_probe = 0;
  int starts = 0;
  int start_last = 0;
  int restarted = 0;
  int probes = 0;
  int finals = 0;
  int nones = 0;
  int equal_finals = 0;  // estimates equal to an earlier read of the search
  int fits = 0;
  int fallbacks = 0;
  int clamps = 0;
  int first_plus = 0;
  int first_minus = 0;
  int extensions = 0;
  int orphans = 0;
  int stale = 0;
  int searches_by_probes[6] = {0, 0, 0, 0, 0, 0};
  int max_open = 0;
  int long_stalls = 0;
};

class Bench {
 public:
  Bench(int argc, char** argv, uint64_t seed) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    top_ = std::make_unique<Vrrm_valley>(context_.get());
  }

  ~Bench() { top_->final(); }

  TestCount tc;
  valley::Model model;
  Coverage cov;
  bool saturated_tables = false;  // table steps start saturated, so steering runs

  // CLOCK
  void step() {
    drive();
    top_->clk = 0;
    top_->eval();
    if (rst_n_) observe();
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    cycle_++;
    rec_has_ = false;
    tbl_has_ = false;
    cfg_pipe_[2] = cfg_pipe_[1];
    cfg_pipe_[1] = cfg_pipe_[0];
  }

  void reset(int cycles) {
    rst_n_ = false;
    for (int i = 0; i < cycles; i++) step();
    rst_n_ = true;
    model.reset();
    expect_.clear();
    pulses_.clear();
    jobs_.clear();
    probe_count_.clear();
  }

  uint64_t cycle() const { return cycle_; }
  std::mt19937_64& rng() { return rng_; }
  int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  bool chance(double p) { return std::bernoulli_distribution(p)(rng_); }

  // CONFIGURATION AND TABLES
  // The tracker samples the configuration two cycles after a record arrives, and the
  // saturation threshold one cycle after, so the ports follow the model that late.
  void setConfig(int probes, int spacing) {
    model.cfg_probes = probes;
    model.cfg_spacing = spacing;
    cfg_pipe_[0].probes = probes;
    cfg_pipe_[0].spacing = spacing;
  }

  // Steering fields as the registers hand them on, jumps of 0 already taken as 1
  void setSteer(int reads, int first_jump, int max_jump, int sat) {
    model.cfg_steer = reads;
    model.cfg_first_jump = first_jump;
    model.cfg_max_jump = max_jump;
    model.cfg_sat = sat;
    cfg_pipe_[0].steer = reads;
    cfg_pipe_[0].first_jump = first_jump == 0 ? 1 : first_jump;
    cfg_pipe_[0].max_jump = max_jump == 0 ? 1 : max_jump;
    cfg_pipe_[0].sat = sat;
  }

  void writeLevel(int bank, int level, int pt, int min, int max, int weight) {
    const uint32_t data = uint32_t(pt & 3) | (uint32_t(min & 0x7f) << 8) |
                          (uint32_t(max & 0x7f) << 16) | (uint32_t(weight & 0x7f) << 24) |
                          (uint32_t(uniform(0, 1)) << 2);
    tbl_has_ = true;
    tbl_bank_ = bank;
    tbl_addr_ = 0x5040 + 4 * level;
    tbl_data_ = data;
    model.tableWrite(bank, tbl_addr_, data);
    step();
  }

  // Level map with every page type present, random weights and ranges, some narrow.
  void loadRandomMap(bool narrow) {
    for (int bank = 0; bank < 2; bank++) {
      for (int level = 0; level < kLevels; level++) {
        const int pt = level < 4 ? level : uniform(0, 3);
        int min = narrow ? uniform(-20, 0) : uniform(-64, -30);
        int max = narrow ? uniform(0, 20) : uniform(30, 63);
        writeLevel(bank, level, pt, min, max, uniform(-64, 63));
      }
    }
  }

  // A level map like the one firmware loads for the measurement runs, with fractional weights.
  void loadTeamMap() {
    static const int kPt[kLevels] = {3, 2, 3, 1, 3, 2, 3, 0, 3, 2, 3, 1, 3, 2, 3};
    for (int bank = 0; bank < 2; bank++) {
      for (int level = 0; level < kLevels; level++) {
        writeLevel(bank, level, kPt[level], -64, 63, -std::min(56, 5 * level + 6));
      }
    }
  }

  // JOBS
  Job& newJob(int ctx) {
    Job job;
    job.ctx = ctx;
    job.gen = (gen_[ctx] + 1) & 15;
    gen_[ctx] = job.gen;
    allocs_.push_back(ctx);
    model.allocate(ctx);
    job.pt = uniform(0, 3);
    job.bank = uniform(0, 1);
    job.table_left = uniform(1, 6);
    job.table_from = uniform(0, job.table_left);
    job.next_cycle = cycle_ + allocs_.size() + uniform(0, 3);
    const int pick = uniform(0, 9);
    job.shape = pick < 5 ? Shape::kParabola
                : pick < 6 ? Shape::kLinear
                : pick < 7 ? Shape::kFlat
                : pick < 9 ? Shape::kRandom
                           : Shape::kSaturated;
    job.curve = std::ldexp(1.0, uniform(-4, 6)) * (1.0 + uniform(0, 99) / 100.0);
    job.centre = uniform(-80, 80) + uniform(0, 15) / 16.0;
    job.floor = uniform(0, 60000);
    job.noise = chance(0.5) ? 0 : uniform(1, 200);
    job.codewords = uniform(1, 4);
    job.balance = job.centre + uniform(-40, 40) / 8.0;
    job.slope = uniform(50, 4000);
    job.cap = uniform(20000, 65534);
    job.no_metric = chance(0.3) ? 0.1 : 0.0;
    jobs_[ctx] = job;
    return jobs_[ctx];
  }

  bool jobLive(int ctx) const { return jobs_.count(ctx) != 0 && !jobs_.at(ctx).done; }
  Job& job(int ctx) { return jobs_[ctx]; }
  void dropJob(int ctx) { jobs_.erase(ctx); }

  int probeMetric(const Job& job, double t) {
    auto scripted = job.probe_metrics.find(int(std::lround(t)));
    if (scripted != job.probe_metrics.end()) return scripted->second;
    if (job.no_metric > 0.0 && chance(job.no_metric)) return valley::kNoMetric;
    double m = 0.0;
    switch (job.shape) {
      case Shape::kParabola: m = job.floor + job.curve * (t - job.centre) * (t - job.centre); break;
      case Shape::kLinear: m = 30000.0 - 300.0 * t * (job.curve > 4 ? 1 : -1); break;
      case Shape::kFlat: m = job.floor; break;
      case Shape::kRandom: m = uniform(0, 65535); break;
      case Shape::kSaturated: m = 65535.0 - job.curve * (t - job.centre) * (t - job.centre); break;
    }
    if (job.noise) m += uniform(0, job.noise);
    return int(std::max(0.0, std::min(double(job.cap), std::round(m))));
  }

  int probeDisparity(const Job& job, double t) {
    const double d = job.slope * (job.balance - t) + (job.noise ? uniform(-job.noise, job.noise) : 0);
    return int(std::max(-131071.0, std::min(131071.0, std::round(d))));
  }

  Offsets randomOffsets() {
    Offsets o;
    for (int& v : o) v = uniform(-64, 63);
    return o;
  }

  // Build the next record of a job that is due, if any.
  bool nextRecord(Job& job, Record* r) {
    if (job.done || job.waiting || job.next_cycle > cycle_) return false;
    *r = Record{};
    r->ctx = job.ctx;
    r->gen = job.gen;
    r->step = uniform(0, 63);
    r->pt = job.pt;
    r->bank = job.bank;
    r->failbits = uniform(0, 16383);
    r->codewords = job.codewords;
    r->table = job.sent >= job.table_from;
    if (job.has_probe) {
      r->kind = valley::kRecProbe;
      if (job.read_index < job.reads.size()) {
        r->metric = job.reads[job.read_index].first;
        r->disparity = job.reads[job.read_index].second;
        job.read_index++;
      } else {
        r->metric = probeMetric(job, job.probe_t);
        r->disparity = probeDisparity(job, job.probe_t);
      }
      if (r->metric == valley::kNoMetric) {
        if (job.last_steer) cov.no_metric_steer++;
        else cov.no_metric_probe++;
      }
      r->offsets = job.probe_offsets;
      job.has_probe = false;
      job.waiting = true;
      return true;
    }
    const size_t index = job.table_metrics.empty() ? 0 : job.table_metrics.size() - job.table_left;
    if (!job.table_metrics.empty()) {
      r->metric = job.table_metrics[index];
      r->disparity = job.table_disparity[index];
      r->offsets = job.table_offsets[index];
    } else {
      r->metric = chance(0.2) ? last_metric_
                  : saturated_tables ? uniform(40000, 65534)
                                     : uniform(0, 65535);
      const int sign = job.disparity_sign != 0 ? job.disparity_sign : uniform(-1, 1);
      r->disparity = sign * uniform(1, 131071);
      r->offsets = randomOffsets();
    }
    // The policy never has more requests open than there are contexts, counting the
    // probe records it still owes
    if (job.table_left == 1 && openCount() + owedProbes() >= kContexts) return false;
    last_metric_ = r->metric;
    job.sent++;
    job.table_left--;
    r->kind = job.table_left == 0 ? valley::kRecStart : valley::kRecStep;
    if (job.table_left == 0) job.waiting = true;
    job.next_cycle = cycle_ + uniform(0, 2);
    return true;
  }

  // Send one record this cycle and update the model.
  void send(const Record& r) {
    rec_has_ = true;
    rec_ = r;
    Proposal p;
    if (model.apply(r, &p)) {
      expect_[r.ctx].push_back(p);
      if (r.kind == valley::kRecStart) {
        cov.starts++;
        if (p.start_last) cov.start_last++;
        if (p.restarted) cov.restarted++;
        pulses_.push_back(cycle_ + 3);
        probe_count_[r.ctx] = 0;
        if (!p.steer && p.probe_pos > 0) cov.first_plus++;
        if (!p.steer && p.probe_pos < 0) cov.first_minus++;
      }
    }
  }

  // One cycle of traffic from the live jobs, at most one record.
  void traffic() {
    if (jobs_.empty()) return;
    const int start = uniform(0, kContexts - 1);
    auto it = jobs_.lower_bound(start);
    for (size_t n = 0; n < jobs_.size(); n++, it++) {
      if (it == jobs_.end()) it = jobs_.begin();
      Record r;
      if (nextRecord(it->second, &r)) {
        send(r);
        return;
      }
    }
  }

  // Send an explicit record now, outside any job.
  void sendRaw(const Record& r) {
    send(r);
    step();
  }

  int openCount() const {
    int n = 0;
    for (const auto& e : expect_) n += int(e.second.size());
    return n;
  }

  int owedProbes() const {
    int n = 0;
    for (const auto& j : jobs_) n += j.second.has_probe ? 1 : 0;
    return n;
  }

  void setReady(int mode) { ready_mode_ = mode; }

  // Tables change only while no job is bound, so every job ends before a new map.
  void quiesce() {
    jobs_.clear();
    tc.check(drain(20000), "every proposal came out before a table change");
  }

  // Run until every expected proposal has come out.
  bool drain(int limit) {
    const int mode = ready_mode_;
    ready_mode_ = kReadyAlways;
    for (int i = 0; i < limit && openCount() > 0; i++) step();
    ready_mode_ = mode;
    return openCount() == 0;
  }

  // Answers to the jobs, filled in by observe().
  std::function<void(Job&, const Proposal&)> on_answer;

 private:
  void drive() {
    top_->rst_n = rst_n_;
    top_->desc_wr_valid = 0;
    if (!allocs_.empty() && rst_n_) {
      top_->desc_wr_valid = 1;
      top_->desc_wr_ctx = allocs_.front();
      allocs_.pop_front();
    }
    top_->vrec_valid = rec_has_;
    top_->vrec_kind = rec_.kind;
    top_->vrec_ctx = rec_.ctx;
    top_->vrec_gen = rec_.gen;
    top_->vrec_step = rec_.step;
    top_->vrec_pt = rec_.pt;
    top_->vrec_bank = rec_.bank;
    top_->vrec_table = rec_.table;
    top_->vrec_metric = rec_.metric;
    top_->vrec_failbits = rec_.failbits;
    top_->vrec_disparity = uint32_t(rec_.disparity) & 0x3ffff;
    top_->vrec_codewords = rec_.codewords;
    for (int w = 0; w < 4; w++) top_->vrec_offsets[w] = 0;
    for (int l = 0; l < kLevels; l++) {
      const uint32_t v = uint32_t(rec_.offsets[l]) & 0x7f;
      for (int b = 0; b < 7; b++) {
        if ((v >> b) & 1) {
          const int bit = 7 * l + b;
          top_->vrec_offsets[bit / 32] |= 1u << (bit % 32);
        }
      }
    }
    top_->tbl_wr_valid = tbl_has_;
    top_->tbl_wr_bank = tbl_bank_;
    top_->tbl_wr_addr = tbl_addr_;
    top_->tbl_wr_data = tbl_data_;

    bool ready = true;
    if (ready_mode_ == kReadyRandom) {
      ready = chance(0.4);
    } else if (ready_mode_ == kReadyLongLow) {
      if (stall_left_ == 0 && chance(0.002)) {
        stall_left_ = uniform(200, 3000);
        cov.long_stalls++;
      }
      if (stall_left_ > 0) {
        stall_left_--;
        ready = false;
      }
    }
    top_->vprop_ready = ready;

    top_->cfg_valley_probes = cfg_pipe_[2].probes;
    top_->cfg_valley_spacing = cfg_pipe_[2].spacing;
    top_->cfg_valley_steer = cfg_pipe_[2].steer;
    top_->cfg_valley_first_jump = cfg_pipe_[2].first_jump;
    top_->cfg_valley_max_jump = cfg_pipe_[2].max_jump;
    top_->cfg_valley_sat = cfg_pipe_[1].sat;
  }

  Offsets outputOffsets() const {
    Offsets o;
    for (int l = 0; l < kLevels; l++) {
      uint32_t v = 0;
      for (int b = 0; b < 7; b++) {
        const int bit = 7 * l + b;
        v |= ((top_->vprop_offsets[bit / 32] >> (bit % 32)) & 1u) << b;
      }
      o[l] = valley::Model::signExtend(v, 7);
    }
    return o;
  }

  void observe() {
    // Search counter, exactly three cycles after each START
    const bool pulse_due = !pulses_.empty() && pulses_.front() == cycle_;
    if (pulse_due) pulses_.pop_front();
    tc.check(bool(top_->cnt_valley) == pulse_due,
             "cnt_valley at cycle " + std::to_string(cycle_));

    cov.max_open = std::max(cov.max_open, openCount());
    if (!(top_->vprop_valid && top_->vprop_ready)) return;

    const int ctx = top_->vprop_ctx;
    const int gen = top_->vprop_gen;
    const std::string where = "proposal ctx " + std::to_string(ctx) + " gen " +
                              std::to_string(gen) + " at cycle " + std::to_string(cycle_);
    auto it = expect_.find(ctx);
    if (!tc.check(it != expect_.end() && !it->second.empty(), where + ": none expected")) return;
    const Proposal p = it->second.front();
    it->second.pop_front();
    if (it->second.empty()) expect_.erase(it);

    const int kind = top_->vprop_kind;
    const bool fallback = top_->vprop_fallback;
    const bool clamp = top_->vprop_clamp;
    const Offsets got = outputOffsets();

    tc.check(gen == p.gen, where + ": generation, expected " + std::to_string(p.gen));
    tc.check(kind == p.kind, where + ": kind " + kindName(kind) + ", expected " + kindName(p.kind));
    tc.check(fallback == p.fallback, where + ": fallback flag");
    if (!p.orphan) {
      bool same = true;
      std::string detail;
      for (int l = 0; l < kLevels; l++) {
        if (got[l] != p.offsets[l]) {
          same = false;
          detail += " L" + std::to_string(l) + " " + std::to_string(got[l]) + "/" +
                    std::to_string(p.offsets[l]);
        }
      }
      tc.check(same, where + ": offsets (got/expected)" + detail);
      tc.check(clamp == p.clamp, where + ": clamp flag");
    }

    // Fixed-point bound against the unrounded vertex, on levels inside their range
    if (p.fitted) {
      for (int l = 0; l < kLevels; l++) {
        if (!p.read[l] || p.clamped[l]) continue;
        const double error = std::fabs(got[l] - p.exact[l]);
        tc.check(error <= p.allowance[l] + 1e-9,
                 where + ": level " + std::to_string(l) + " is " + std::to_string(error) +
                     " from the vertex");
      }
    }

    // Coverage
    switch (kind) {
      case valley::kPropProbe: cov.probes++; break;
      case valley::kPropFinal:
        cov.finals++;
        cov.equal_finals += p.equal_read ? 1 : 0;
        break;
      default: cov.nones++; break;
    }
    if (p.fitted) cov.fits++;
    if (p.steer) cov.steer_reads++;
    if (p.first_jump && p.steer) cov.steer_starts++;
    if (p.first_jump) cov.first_jumps++;
    if (p.guard) cov.guards++;
    if (p.secant) cov.secants++;
    if (p.midpoint) cov.midpoints++;
    if (p.bracket && !p.midpoint) cov.inside++;
    cov.ended[int(p.ended)]++;
    if (p.fallback && !p.orphan) cov.fallbacks++;
    if (p.orphan) cov.orphans++;
    if (p.clamp) cov.clamps++;
    if (p.kind == valley::kPropProbe && !p.steer) {
      probe_count_[ctx]++;
      if (probe_count_[ctx] >= 2 && std::abs(p.probe_pos) >= 2) cov.extensions++;
    } else if (!p.orphan) {
      const int used = probe_count_[ctx];
      if (used >= 1 && used <= 5) cov.searches_by_probes[used]++;
    }

    // Hand the answer to its job
    auto job = jobs_.find(ctx);
    if (job == jobs_.end() || job->second.gen != gen || !job->second.waiting) {
      cov.stale++;
      return;
    }
    Job& j = job->second;
    j.waiting = false;
    if (p.kind == valley::kPropProbe) {
      j.has_probe = true;
      j.probe_t = p.x;
      j.last_steer = p.steer;
      j.probe_offsets = p.offsets;
      j.next_cycle = cycle_ + uniform(0, 20);
    } else {
      j.done = true;
    }
    if (on_answer) on_answer(j, p);
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vrrm_valley> top_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  bool rst_n_ = false;
  bool rec_has_ = false;
  std::deque<int> allocs_;  // allocations to broadcast, one a cycle
  Record rec_;
  bool tbl_has_ = false;
  int tbl_bank_ = 0;
  unsigned tbl_addr_ = 0;
  uint32_t tbl_data_ = 0;
  int ready_mode_ = kReadyAlways;
  struct Config {
    int probes = 3;
    int spacing = 2;
    int steer = 0;
    int first_jump = 1;
    int max_jump = 1;
    int sat = 0xffff;
  };
  Config cfg_pipe_[3];
  int stall_left_ = 0;
  int last_metric_ = 0;
  std::map<int, std::deque<Proposal>> expect_;
  std::deque<uint64_t> pulses_;
  std::map<int, Job> jobs_;
  std::map<int, int> gen_;
  std::map<int, int> probe_count_;
};

// DIRECTED CASES

// Running minimum over table steps: the earliest of two equal minima is the base.
void testRunningMinimum(Bench& b) {
  b.setConfig(3, 2);
  const int metrics[] = {500, 300, 400, 300, 350, 450};
  Job& j = b.newJob(5);
  j.pt = 3;
  j.bank = 0;
  j.table_left = 6;
  j.next_cycle = b.cycle();
  j.shape = Shape::kParabola;
  j.centre = 1.3;
  j.curve = 20.0;
  j.floor = 100;
  for (int i = 0; i < 6; i++) {
    j.table_metrics.push_back(metrics[i]);
    j.table_disparity.push_back(i == 1 ? 7 : -7);
    j.table_offsets.push_back(b.randomOffsets());
  }
  for (int i = 0; i < 400 && b.jobLive(5); i++) {
    b.traffic();
    b.step();
  }
  b.tc.check(!b.jobLive(5), "running minimum: search finished");
  b.dropJob(5);
}

// First probe side follows the sign of the base disparity, zero counting as negative.
void testDisparitySides(Bench& b) {
  b.setConfig(4, 3);
  const int before_plus = b.cov.first_plus;
  const int before_minus = b.cov.first_minus;
  const int signs[] = {1, -1, 0};
  for (int k = 0; k < 3; k++) {
    const int ctx = 20 + k;
    Job& j = b.newJob(ctx);
    j.table_left = 1;
    j.table_metrics = {1000};
    j.table_disparity = {signs[k] * 5};
    j.table_offsets = {b.randomOffsets()};
    j.next_cycle = b.cycle();
    for (int i = 0; i < 400 && b.jobLive(ctx); i++) {
      b.traffic();
      b.step();
    }
    b.dropJob(ctx);
  }
  b.tc.check(b.cov.first_plus == before_plus + 1, "disparity: one search went to +s");
  b.tc.check(b.cov.first_minus == before_minus + 2, "disparity: zero and negative went to -s");
}

// Minimum at the end of the sampled range and beyond, for 3, 4 and 5 probes.
void testExtensions(Bench& b) {
  for (int probes = 0; probes < 8; probes++) {
    b.setConfig(probes, probes == 0 ? 0 : (probes % 3) + 1);
    for (int k = 0; k < 4; k++) {
      const int ctx = 40 + k;
      Job& j = b.newJob(ctx);
      j.table_left = 2;
      j.table_metrics = {5000, 4000};
      j.table_disparity = {-9, 9};
      j.table_offsets = {b.randomOffsets(), b.randomOffsets()};
      j.shape = k == 3 ? Shape::kLinear : Shape::kParabola;
      j.centre = (k + 1) * 2.5;
      j.curve = 8.0;
      j.floor = 1000;
      j.noise = 0;
      j.next_cycle = b.cycle();
    }
    for (int i = 0; i < 2000; i++) {
      bool live = false;
      for (int k = 0; k < 4; k++) live |= b.jobLive(40 + k);
      if (!live) break;
      b.traffic();
      b.step();
    }
    for (int k = 0; k < 4; k++) {
      b.tc.check(!b.jobLive(40 + k), "extension: search finished");
      b.dropJob(40 + k);
    }
  }
}

// Flat metrics give a curvature of zero, and a minimum at a range end runs out of probes.
void testFallbacks(Bench& b) {
  b.setConfig(3, 1);
  const int before = b.cov.fallbacks;
  Job& flat = b.newJob(60);
  flat.table_left = 1;
  flat.table_metrics = {700};
  flat.table_disparity = {3};
  flat.table_offsets = {b.randomOffsets()};
  flat.shape = Shape::kFlat;
  flat.floor = 700;
  flat.noise = 0;
  flat.next_cycle = b.cycle();
  Job& edge = b.newJob(61);
  edge.table_left = 1;
  edge.table_metrics = {40000};
  edge.table_disparity = {3};
  edge.table_offsets = {b.randomOffsets()};
  edge.shape = Shape::kLinear;
  edge.curve = 8.0;
  edge.noise = 0;
  edge.next_cycle = b.cycle();
  for (int i = 0; i < 600 && (b.jobLive(60) || b.jobLive(61)); i++) {
    b.traffic();
    b.step();
  }
  b.tc.check(b.cov.fallbacks >= before + 2, "fallback: flat and edge searches fell back");
  b.dropJob(60);
  b.dropJob(61);
}

// The same search twice, the second time after an extra table step read at the first
// estimate. The second search ends with FINAL at the offsets of that table step.
void testEarlierTableStep(Bench& b) {
  b.setConfig(3, 2);
  const Offsets base = b.randomOffsets();
  Offsets estimate{};
  bool finished = false;
  b.on_answer = [&](Job& j, const Proposal& p) {
    if (j.ctx == 80 && p.kind == valley::kPropFinal) {
      estimate = p.offsets;
      finished = true;
    }
  };
  auto script = [&](int ctx, const std::vector<int>& metrics, const std::vector<Offsets>& offsets) {
    Job& j = b.newJob(ctx);
    j.pt = 3;
    j.bank = 0;
    j.table_left = int(metrics.size());
    j.table_metrics = metrics;
    j.table_disparity.assign(metrics.size(), 4);
    j.table_offsets = offsets;
    j.shape = Shape::kParabola;
    j.centre = 1.7;
    j.curve = 30.0;
    j.floor = 200;
    j.noise = 0;
    j.next_cycle = b.cycle();
    for (int i = 0; i < 600 && b.jobLive(ctx); i++) {
      b.traffic();
      b.step();
    }
    b.dropJob(ctx);
  };
  script(80, {1000}, {base});
  b.on_answer = nullptr;
  b.tc.check(finished, "earlier table step: first search ends with FINAL");
  if (finished) script(81, {9000, 1000}, {estimate, base});
}

// Two searches on one context sixteen allocations apart, so both jobs carry the
// same generation. The allocations between them send no record, and only the
// allocation itself can tell the tracker that the second job starts afresh.
void testGenerationWrap(Bench& b) {
  b.setConfig(3, 2);
  bool answered = false;
  b.on_answer = [&](Job& j, const Proposal&) {
    if (j.ctx == 83) answered = true;
  };
  auto search = [&](int metric, const Offsets& offsets) {
    Job& j = b.newJob(83);
    j.pt = 3;
    j.bank = 0;
    j.table_left = 1;
    j.table_metrics = {metric};
    j.table_disparity = {4};
    j.table_offsets = {offsets};
    j.shape = Shape::kParabola;
    j.centre = 1.7;
    j.curve = 30.0;
    j.floor = 200;
    j.noise = 0;
    j.next_cycle = b.cycle() + 2;
    for (int i = 0; i < 600 && b.jobLive(83); i++) {
      b.traffic();
      b.step();
    }
    b.dropJob(83);
  };
  search(100, b.randomOffsets());
  for (int i = 0; i < 15; i++) {
    b.newJob(83);
    b.dropJob(83);
    b.step();
  }
  answered = false;
  search(9000, b.randomOffsets());
  b.on_answer = nullptr;
  b.tc.check(answered, "generation wrap: the second job was answered");
}

// Vertices exactly half-way between two 1/16 steps, on a map whose page type 3 holds
// every level with weights -8 to 6, so a half rounded the wrong way moves a level.
void testExactHalves(Bench& b) {
  b.quiesce();
  for (int bank = 0; bank < 2; bank++) {
    for (int level = 0; level < kLevels; level++) b.writeLevel(bank, level, 3, -64, 63, (level - 8) * 8);
  }
  struct Case {
    int spacing;
    int start_metric;
    std::map<int, int> metrics;
  };
  // Vertex at +1/32, at -1/32 and at 2 - 1/32 of a DAC shift
  const Case cases[] = {
      {1, 1000, {{1, 1015}, {-1, 1017}}},
      {1, 1000, {{1, 1017}, {-1, 1015}}},
      {2, 1031, {{2, 1000}, {4, 1033}}},
  };
  const int before = b.cov.fits;
  for (const Case& c : cases) {
    b.setConfig(3, c.spacing);
    Job& j = b.newJob(90);
    j.pt = 3;
    j.table_left = 1;
    j.table_metrics = {c.start_metric};
    j.table_disparity = {5};
    j.table_offsets = {Offsets{}};
    j.probe_metrics = c.metrics;
    j.next_cycle = b.cycle() + 4;
    for (int i = 0; i < 400 && b.jobLive(90); i++) {
      b.traffic();
      b.step();
    }
    b.dropJob(90);
  }
  b.tc.check(b.cov.fits == before + 3, "exact halves: three fits");
  b.quiesce();
  b.loadRandomMap(false);
}

// A probe record without a search is answered with NONE.
void testOrphanProbe(Bench& b) {
  Record r;
  r.kind = valley::kRecProbe;
  r.ctx = 70;
  r.gen = 9;
  r.metric = 123;
  r.offsets = b.randomOffsets();
  const int before = b.cov.orphans;
  b.sendRaw(r);
  b.tc.check(b.drain(200), "orphan probe: answered");
  b.tc.check(b.cov.orphans == before + 1, "orphan probe: NONE with fallback");
}

// STEERING CASES

// One job on a context with a table step at shift 0, run until it is answered.
Job& steerJob(Bench& b, int ctx, int metric, int disparity, int codewords) {
  Job& j = b.newJob(ctx);
  j.pt = 3;
  j.bank = 0;
  j.table_left = 1;
  j.table_metrics = {metric};
  j.table_disparity = {disparity};
  j.table_offsets = {Offsets{}};
  j.codewords = codewords;
  j.noise = 0;
  j.no_metric = 0.0;
  j.next_cycle = b.cycle() + 2;
  return j;
}

void runJob(Bench& b, int ctx, const std::string& name) {
  for (int i = 0; i < 4000 && b.jobLive(ctx); i++) {
    b.traffic();
    b.step();
  }
  b.tc.check(!b.jobLive(ctx), name + ": search finished");
  b.dropJob(ctx);
}

// A map whose page type 3 holds every level with fractional weights of one sign,
// wide ranges, so that steering moves every level the same way.
void loadSteerMap(Bench& b) {
  b.quiesce();
  for (int bank = 0; bank < 2; bank++) {
    for (int level = 0; level < kLevels; level++) {
      b.writeLevel(bank, level, 3, -64, 63, -(3 + 3 * level));
    }
  }
}

// Starts far from the valley on both sides: steering walks in from saturation.
void testFarStarts(Bench& b) {
  b.setConfig(3, 2);
  b.setSteer(7, 2, 4, 4000);
  for (int side = -1; side <= 1; side += 2) {
    const int before = b.cov.ended[int(valley::SteerEnd::kUnsaturated)];
    const int reads = b.cov.steer_reads;
    Job& j = steerJob(b, 100, 60000, side * 20000, 2);
    j.shape = Shape::kParabola;
    j.centre = side * 40.0;
    j.curve = 20.0;
    j.floor = 500;
    j.cap = 60000;
    j.balance = side * 44.0;
    j.slope = 400.0;
    runJob(b, 100, "far start");
    b.tc.check(b.cov.steer_reads >= reads + 2, "far start: several steering reads");
    b.tc.check(b.cov.ended[int(valley::SteerEnd::kUnsaturated)] == before + 1,
               "far start: steering ended below the threshold");
  }
}

// Scripted reads: the disparities give a bracket, an overshoot, equal and nearly
// equal pairs, and the largest jump at both signs.
void testScriptedSteering(Bench& b) {
  struct Case {
    const char* name;
    int start_disparity;
    std::vector<std::pair<int, int>> reads;
  };
  const int sat = 50000;
  const Case cases[] = {
      {"bracket and overshoot", 9000, {{60000, 7000}, {60000, -20000}, {60000, 3000}, {60000, -100},
                                       {60000, 50}, {1000, 10}}},
      {"equal disparities", 9000, {{60000, 9000}, {60000, 9000}, {60000, 8999}, {1000, 5}}},
      {"largest jump up", 9000, {{60000, 8990}, {60000, 8980}, {60000, 8970}, {1000, 5}}},
      {"largest jump down", -9000, {{60000, -8990}, {60000, -8980}, {60000, -8970}, {1000, 5}}},
      {"balanced read", 9000, {{60000, 0}}},
      {"reads run out", -9000, {{60000, -8000}, {60000, -7000}, {60000, -6000}, {60000, -5000},
                                {60000, -4000}, {60000, -3000}, {60000, -2000}}},
      {"no metric while steering", 9000, {{60000, 5000}, {valley::kNoMetric, 100}}},
      {"no metric at a probe", 9000, {{1000, 5000}, {valley::kNoMetric, 0}, {2000, 0}, {3000, 0}}},
  };
  for (const Case& c : cases) {
    b.setConfig(4, 1);
    b.setSteer(7, 1, 3, sat / 4);
    Job& j = steerJob(b, 110, 60000, c.start_disparity, 4);
    j.reads = c.reads;
    j.shape = Shape::kFlat;
    j.floor = 30000;
    runJob(b, 110, c.name);
  }
  b.tc.check(b.cov.guards > 0, "scripted: the guard took the largest jump");
  b.tc.check(b.cov.secants > 0, "scripted: a secant step");
  b.tc.check(b.cov.midpoints > 0, "scripted: a midpoint kept the bracket");
  b.tc.check(b.cov.ended[int(valley::SteerEnd::kBalanced)] > 0, "scripted: a balanced read");
  b.tc.check(b.cov.ended[int(valley::SteerEnd::kReadsOut)] > 0, "scripted: reads ran out");
  b.tc.check(b.cov.ended[int(valley::SteerEnd::kNoMetric)] > 0, "scripted: a read without metric");
  b.tc.check(b.cov.no_metric_probe > 0, "scripted: a probe without metric");
}

// The threshold scales with the codeword count: the same start steers with one
// codeword and does not with four.
void testCodewordCount(Bench& b) {
  b.setConfig(3, 2);
  b.setSteer(3, 1, 2, 10000);
  const int before = b.cov.steer_starts;
  steerJob(b, 120, 20000, 5000, 1);
  runJob(b, 120, "one codeword");
  b.tc.check(b.cov.steer_starts == before + 1, "one codeword: steering ran");
  steerJob(b, 121, 20000, 5000, 4);
  runJob(b, 121, "four codewords");
  b.tc.check(b.cov.steer_starts == before + 1, "four codewords: no steering");
  b.setSteer(0, 1, 2, 0);
  steerJob(b, 122, 20000, 5000, 1);
  runJob(b, 122, "zero steering reads");
  b.tc.check(b.cov.steer_starts == before + 1, "zero steering reads: no steering");
}

// Moves that change no level after clamping end steering without a read.
void testClampedSteering(Bench& b) {
  b.quiesce();
  for (int bank = 0; bank < 2; bank++) {
    for (int level = 0; level < kLevels; level++) b.writeLevel(bank, level, 3, -3, 3, -8);
  }
  b.setConfig(3, 1);
  for (int side = -1; side <= 1; side += 2) {
    b.setSteer(7, 4, 4, 1000);
    Offsets start{};
    start.fill(side * 3);
    Job& j = steerJob(b, 130, 60000, -side * 9000, 1);
    j.table_offsets = {start};
    j.shape = Shape::kFlat;
    j.floor = 60000;
    j.cap = 60000;
    j.balance = side * 100.0;
    runJob(b, 130, "clamped steering");
  }
  b.tc.check(b.cov.ended[int(valley::SteerEnd::kNoChange)] >= 2,
             "clamped steering: moves that changed no level ended steering at both ends");
}

// Where a search starts. A ladder whose every measured step is saturated starts at its
// last step when that is a table step with a metric, and the running minimum restarts
// there. Every other ladder starts at its best step.
void testStartRule(Bench& b) {
  struct Step {
    int metric;
    int disparity;
    int offset;  // every level of the step reads here
    bool table;
  };
  struct Case {
    const char* name;
    int steer;
    int codewords;
    std::vector<Step> ladder;
    std::vector<std::pair<int, int>> reads;
    bool start_last;
    bool restarted;
    bool steers;
  };
  const int none = valley::kNoMetric;
  const Case cases[] = {
      {"defaults lowest, a steering read times out", 7, 1,
       {{58000, 3000, 0, false}, {61000, -9000, 10, true}}, {{60000, -5000}, {none, 0}}, true,
       true, true},
      {"defaults lowest, no steering reads", 0, 1,
       {{58000, 3000, 0, false}, {61000, -9000, 10, true}}, {}, true, true, false},
      {"last table step without a metric", 7, 1,
       {{60000, 5000, 0, false}, {62000, 4000, 5, true}, {none, 0, 10, true}}, {{1000, 10}},
       false, false, true},
      {"budget 0 after a hit", 7, 1, {{59000, -4000, 0, false}, {61000, 4000, 7, false}},
       {{1000, 10}}, false, false, true},
      {"budget 0 after a miss", 7, 1, {{60000, 5000, 3, false}}, {{1000, 10}}, false, false, true},
      {"unsaturated best step", 7, 1, {{30000, 2000, 0, false}, {60000, -9000, 10, true}}, {},
       false, false, false},
      {"unsaturated with two codewords", 7, 2,
       {{58000, 3000, 0, false}, {62000, -9000, 10, true}}, {}, false, false, false},
      {"equal saturated metrics", 7, 1, {{61000, 3000, 0, true}, {61000, -3000, 10, true}},
       {{1000, 10}}, true, true, true},
      {"last step at the threshold", 7, 1, {{52000, 3000, 0, false}, {50000, -9000, 10, true}},
       {{1000, 10}}, true, false, true},
      {"earlier step at the threshold", 7, 1, {{50000, 3000, 0, false}, {52000, -9000, 10, true}},
       {{1000, 10}}, true, true, true},
      {"earlier steps without a metric", 7, 1,
       {{none, 0, 0, false}, {none, 0, 4, true}, {60000, 5000, 10, true}}, {{1000, 10}}, true,
       false, true},
  };
  loadSteerMap(b);
  const int sat = 50000;
  for (const Case& c : cases) {
    b.setConfig(3, 2);
    b.setSteer(c.steer, 1, 3, c.codewords == 1 ? sat : 30000);
    std::vector<Proposal> answers;
    b.on_answer = [&](Job& j, const Proposal& p) {
      if (j.ctx == 140) answers.push_back(p);
    };
    Job& j = steerJob(b, 140, 0, 0, c.codewords);
    j.table_left = int(c.ladder.size());
    j.table_from = int(c.ladder.size());
    j.table_metrics.clear();
    j.table_disparity.clear();
    j.table_offsets.clear();
    for (size_t i = 0; i < c.ladder.size(); i++) {
      const Step& step = c.ladder[i];
      if (step.table && j.table_from == int(c.ladder.size())) j.table_from = int(i);
      Offsets o;
      o.fill(step.offset);
      j.table_metrics.push_back(step.metric);
      j.table_disparity.push_back(step.disparity);
      j.table_offsets.push_back(o);
    }
    j.reads = c.reads;
    j.shape = Shape::kFlat;
    j.floor = 64000;
    j.cap = 64000;
    runJob(b, 140, c.name);
    b.on_answer = nullptr;
    const std::string name = std::string("start rule, ") + c.name;
    if (!b.tc.check(answers.size() >= 2, name + ": answered")) continue;
    b.tc.check(answers[0].start_last == c.start_last, name + ": start at the last step");
    b.tc.check(answers[0].restarted == c.restarted, name + ": running minimum restarted");
    b.tc.check(answers[0].steer == c.steers, name + ": steering ran");
    // Flat probes around the base put the vertex on it, so the search ends on the
    // base's offsets: the first steering read here, the table step without steering.
    const Proposal& last = answers.back();
    if (c.start_last && c.steers && c.reads.size() == 2) {
      b.tc.check(last.kind == valley::kPropFinal && last.offsets == answers[0].offsets,
                 name + ": the search ends at the steering read, not at the lower defaults read");
    }
    if (c.start_last && !c.steers) {
      Offsets table;
      table.fill(c.ladder.back().offset);
      b.tc.check(last.kind == valley::kPropFinal && last.offsets == table,
                 name + ": the search ends at the table step, not at the lower defaults read");
    }
  }
}

// RANDOM TRAFFIC
struct RandomSettings {
  int cycles = 20000;
  int contexts = kContexts;
  int ready_mode = kReadyAlways;
  double abandon = 0.0;   // chance per cycle that a waiting job is replaced
  int reset_at = -1;      // cycle of a reset in the middle, or -1
  bool narrow_map = false;
  bool steer = false;
};

void runRandom(Bench& b, const RandomSettings& s, const std::string& name) {
  b.setReady(s.ready_mode);
  const uint64_t end = b.cycle() + s.cycles;
  const uint64_t reset_cycle = s.reset_at < 0 ? ~0ull : b.cycle() + s.reset_at;
  bool reset_done = false;
  while (b.cycle() < end) {
    // Keep most contexts busy with jobs
    const int ctx = b.uniform(0, s.contexts - 1);
    if (!b.jobLive(ctx)) b.newJob(ctx);
    if (b.cycle() % 5000 == 0) {
      std::printf("%s: cycle %llu, open requests %d\n", name.c_str(),
                  (unsigned long long)b.cycle(), b.openCount());
    }
    if (s.abandon > 0.0 && b.chance(s.abandon)) {
      const int victim = b.uniform(0, s.contexts - 1);
      if (b.jobLive(victim) && b.job(victim).waiting) b.newJob(victim);
    }
    b.setConfig(b.chance(0.001) ? b.uniform(0, 7) : b.model.cfg_probes,
                b.chance(0.001) ? b.uniform(0, 15) : b.model.cfg_spacing);
    if (s.steer && b.chance(0.001)) {
      b.setSteer(b.uniform(0, 7), b.uniform(0, 15), b.uniform(0, 15), b.uniform(2000, 12000));
    }

    if (!reset_done && b.cycle() >= reset_cycle) {
      reset_done = true;
      b.reset(b.uniform(1, 5));
      // A START in the first cycle after reset, on the map that reset cleared
      Job& j = b.newJob(ctx);
      j.table_left = 1;
      j.next_cycle = b.cycle();
      b.traffic();
      b.step();
      b.tc.check(b.drain(200), name + ": answer after reset");
      b.dropJob(ctx);
      if (s.narrow_map) {
        b.loadRandomMap(true);
      } else {
        b.loadRandomMap(false);
      }
      b.setReady(s.ready_mode);
      continue;
    }
    b.traffic();
    b.step();
  }
  b.tc.check(b.drain(20000), name + ": every proposal came out");
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  for (int i = 1; i + 1 < argc; i++) {
    if (std::string(argv[i]) == "--seed") seed = std::strtoull(argv[i + 1], nullptr, 10);
  }
  Bench b(argc, argv, seed);
  b.reset(4);
  b.loadRandomMap(false);

  testRunningMinimum(b);
  testDisparitySides(b);
  testExtensions(b);
  testFallbacks(b);
  testOrphanProbe(b);
  testEarlierTableStep(b);
  testGenerationWrap(b);
  testExactHalves(b);

  // Steering
  loadSteerMap(b);
  testFarStarts(b);
  testScriptedSteering(b);
  testCodewordCount(b);
  testClampedSteering(b);
  testStartRule(b);
  b.setSteer(0, 1, 1, 0xffff);
  b.quiesce();
  b.loadRandomMap(false);

  // Clamping at both ends of narrow ranges
  b.quiesce();
  b.loadRandomMap(true);
  RandomSettings narrow;
  narrow.cycles = 20000;
  narrow.contexts = 32;
  runRandom(b, narrow, "narrow ranges");

  // Interleaved jobs one record per cycle, with the team map
  b.quiesce();
  b.loadTeamMap();
  RandomSettings team;
  team.cycles = 20000;
  runRandom(b, team, "team map");

  // Random ready and new generations in the middle of searches
  b.quiesce();
  b.loadRandomMap(false);
  RandomSettings busy;
  busy.cycles = 40000;
  busy.ready_mode = kReadyRandom;
  busy.abandon = 0.01;
  runRandom(b, busy, "random ready");

  // Long stalls of the proposal output, then a reset in the middle of traffic
  RandomSettings stall;
  stall.cycles = 60000;
  stall.ready_mode = kReadyLongLow;
  stall.abandon = 0.002;
  stall.reset_at = 30000;
  runRandom(b, stall, "long stalls and reset");

  // Steering under random traffic, every context busy, so the divider queues
  b.quiesce();
  b.loadRandomMap(false);
  b.saturated_tables = true;
  b.setSteer(5, 2, 6, 6000);
  RandomSettings steer;
  steer.cycles = 60000;
  steer.ready_mode = kReadyRandom;
  steer.abandon = 0.005;
  steer.steer = true;
  runRandom(b, steer, "steering");
  b.quiesce();
  b.loadRandomMap(true);
  b.setSteer(7, 3, 8, 4000);
  RandomSettings steer_narrow;
  steer_narrow.cycles = 30000;
  steer_narrow.contexts = 64;
  steer_narrow.steer = true;
  runRandom(b, steer_narrow, "steering, narrow ranges");
  b.saturated_tables = false;

  // Coverage of the cases the test plan asks for
  const Coverage& c = b.cov;
  std::printf("coverage: starts %d probes %d finals %d (%d equal to an earlier read) nones %d fits %d fallbacks %d "
              "clamps %d\n",
              c.starts, c.probes, c.finals, c.equal_finals, c.nones, c.fits, c.fallbacks, c.clamps);
  std::printf("coverage: first +s %d first -s %d extensions %d orphans %d stale %d stalls %d "
              "max open %d\n",
              c.first_plus, c.first_minus, c.extensions, c.orphans, c.stale, c.long_stalls,
              c.max_open);
  std::printf("coverage: searches ending after 1..5 probes %d %d %d %d %d\n",
              c.searches_by_probes[1], c.searches_by_probes[2], c.searches_by_probes[3],
              c.searches_by_probes[4], c.searches_by_probes[5]);
  std::printf("coverage: starts at the last step %d, with the minimum restarted %d\n",
              c.start_last, c.restarted);
  std::printf("coverage: steering starts %d reads %d first jumps %d guards %d secants %d "
              "midpoints %d inside %d\n",
              c.steer_starts, c.steer_reads, c.first_jumps, c.guards, c.secants, c.midpoints,
              c.inside);
  std::printf("coverage: steering ended by no metric %d unsaturated %d balanced %d reads out %d "
              "narrow %d no change %d; reads without metric at steering %d at probes %d\n",
              c.ended[1], c.ended[2], c.ended[3], c.ended[4], c.ended[5], c.ended[6],
              c.no_metric_steer, c.no_metric_probe);
  b.tc.check(c.steer_reads > 1000, "coverage: steering reads");
  b.tc.check(c.guards > 100 && c.secants > 100, "coverage: guard jumps and secant steps");
  b.tc.check(c.midpoints > 20 && c.inside > 20, "coverage: bracket midpoints and secants inside");
  for (int e = 1; e <= 6; e++) {
    b.tc.check(c.ended[e] > 0, "coverage: steering ended by reason " + std::to_string(e));
  }
  b.tc.check(c.no_metric_steer > 20 && c.no_metric_probe > 20, "coverage: reads without metric");
  b.tc.check(c.start_last > 500 && c.restarted > 100,
             "coverage: starts at the last step, with the minimum restarted");
  b.tc.check(c.fits > 100, "coverage: fits");
  b.tc.check(c.fallbacks > 100, "coverage: fallbacks");
  b.tc.check(c.finals > 50 && c.equal_finals > 50, "coverage: FINAL, also at offsets already read");
  b.tc.check(c.clamps > 50, "coverage: clamps");
  b.tc.check(c.first_plus > 50 && c.first_minus > 50, "coverage: both first sides");
  b.tc.check(c.extensions > 50, "coverage: extension probes");
  b.tc.check(c.searches_by_probes[3] > 10 && c.searches_by_probes[4] > 10 &&
                 c.searches_by_probes[5] > 10,
             "coverage: searches of 3, 4 and 5 probes");
  b.tc.check(c.stale > 10, "coverage: answers to replaced generations");
  b.tc.check(c.long_stalls > 5, "coverage: long output stalls");
  b.tc.check(c.max_open > 100, "coverage: many open requests at once");
  return b.tc.finish();
}
