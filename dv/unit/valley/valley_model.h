#pragma once

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdlib>
#include <map>
#include <vector>

namespace valley {

constexpr int kLevels = 15;
constexpr int kRecStep = 0;
constexpr int kRecStart = 1;
constexpr int kRecProbe = 2;
constexpr int kPropProbe = 0;
constexpr int kPropFinal = 1;
constexpr int kPropNone = 2;
constexpr int kNoMetric = 65535;

using Offsets = std::array<int, kLevels>;

struct LevelEntry {
  int pt = 0;
  int min = 0;
  int max = 0;
  int weight = 0;  // eighths of a DAC step per unit of t
};

struct Record {
  int kind = kRecStep;
  int ctx = 0;
  int gen = 0;
  int step = 0;
  int pt = 0;
  int bank = 0;
  bool table = false;  // a table step of the job was read, this one included
  int metric = 0;
  int failbits = 0;
  int disparity = 0;
  int codewords = 1;
  Offsets offsets{};
};

// How steering ended, for coverage
enum class SteerEnd { kNone, kNoMetric, kUnsaturated, kBalanced, kReadsOut, kNarrow, kNoChange };

struct Proposal {
  int ctx = 0;
  int gen = 0;
  int kind = kPropProbe;
  Offsets offsets{};
  bool clamp = false;
  bool fallback = false;
  // Fit details for the bound check
  bool fitted = false;
  bool orphan = false;
  bool equal_read = false;  // an estimate equal to the base, a probe or the running minimum
  double t_exact = 0.0;                     // vertex before rounding, in valley shifts
  std::array<double, kLevels> exact{};      // base + t_exact * w before clamping
  std::array<bool, kLevels> read{};         // level belongs to the page type
  std::array<double, kLevels> allowance{};  // 1/2 DAC step plus |w| / 32
  std::array<bool, kLevels> clamped{};
  // Search details for the stimulus and coverage
  bool steer = false;   // a steering read
  double x = 0.0;       // shift of the read on the steering line, in valley shifts
  int probe_pos = 0;    // position of a probe in spacings
  bool first_jump = false;
  bool guard = false;
  bool secant = false;
  bool midpoint = false;
  bool bracket = false;
  bool start_last = false;  // the search starts at the job's last step
  bool restarted = false;   // and the running minimum moved there from an earlier step
  SteerEnd ended = SteerEnd::kNone;  // steering ended before this proposal
};

inline int clampLevel(int value, const LevelEntry& e, bool* clamped) {
  if (value < e.min) {
    *clamped = true;
    return e.min;
  }
  if (value > e.max) {
    *clamped = true;
    return e.max;
  }
  return value;
}

// a / b rounded to the nearest integer, halves away from zero
inline int64_t roundDiv(int64_t a, int64_t b) {
  const bool negative = (a < 0) != (b < 0);
  const int64_t mag = (2 * std::llabs(a) + std::llabs(b)) / (2 * std::llabs(b));
  return negative ? -mag : mag;
}

// The valley search rule of the interface specification (section "Valley search").
// The steering arithmetic is exact in integers as the rule defines it, and the
// vertex is kept in double precision beside its exact rounding for the bound check.
class Model {
 public:
  std::array<std::array<LevelEntry, kLevels>, 2> lmap{};
  int cfg_probes = 3;
  int cfg_spacing = 2;
  int cfg_steer = 0;
  int cfg_first_jump = 1;
  int cfg_max_jump = 1;
  int cfg_sat = 0xffff;

  // An allocation of the context: its next record starts a new job, whatever its generation.
  void allocate(int ctx) { jobs_.erase(ctx); }

  void reset() {
    jobs_.clear();
    for (auto& bank : lmap) bank.fill(LevelEntry{});
  }

  // Decode a table write the way firmware lays out a level map word.
  void tableWrite(int bank, unsigned address, uint32_t data) {
    if (address < 0x5040 || address >= 0x5040 + 4 * kLevels || (address & 3)) return;
    const int level = (address - 0x5040) / 4;
    LevelEntry& e = lmap[bank][level];
    e.pt = data & 3;
    e.min = signExtend((data >> 8) & 0x7f, 7);
    e.max = signExtend((data >> 16) & 0x7f, 7);
    e.weight = signExtend((data >> 24) & 0x7f, 7);
  }

  static int signExtend(uint32_t value, int bits) {
    const int shift = 32 - bits;
    return int(value << shift) >> shift;
  }

  // Apply one record. Returns true with the expected answer for START and PROBE.
  bool apply(const Record& r, Proposal* out) {
    Job& job = jobs_[r.ctx];
    const bool fresh = !job.valid || job.gen != r.gen;
    if (fresh) {
      job = Job{};
      job.valid = true;
      job.gen = r.gen;
    }
    const bool steer_rec = !fresh && r.kind == kRecProbe && job.active && job.steering;
    const bool took = fresh || r.metric < job.min.metric;
    if (fresh) {
      job.min = r;
      job.t_min = 0;
    } else if (r.metric < job.min.metric) {
      job.min = r;
      job.t_min = steer_rec ? job.pending_t : 0;
    }

    if (r.kind == kRecStep) return false;

    *out = Proposal{};
    out->ctx = r.ctx;
    out->gen = r.gen;

    if (r.kind == kRecStart) {
      job.active = true;
      job.pt = r.pt;
      job.bank = r.bank;
      job.spacing = cfg_spacing == 0 ? 1 : cfg_spacing;
      job.limit = std::min(5, std::max(3, cfg_probes));
      job.steer_limit = cfg_steer;
      job.max_jump = cfg_max_jump == 0 ? 1 : cfg_max_jump;
      const int first = std::min(cfg_first_jump == 0 ? 1 : cfg_first_jump, job.max_jump);
      job.sat = int64_t(cfg_sat) * r.codewords;
      // A ladder whose every measured step is saturated starts at its last step when
      // that is a table step with a metric, and the running minimum restarts there.
      if (r.table && r.metric != kNoMetric && job.min.metric >= job.sat) {
        out->start_last = true;
        out->restarted = !took;
        job.min = r;
      }
      job.origin = job.min.offsets;
      job.t_min = 0;
      job.points.clear();
      const bool measured = job.min.metric != kNoMetric;
      job.points.push_back({0, job.min.metric, measured});
      job.bpos_valid = measured && job.min.disparity > 0;
      job.bneg_valid = measured && job.min.disparity < 0;
      job.bpos = 0;
      job.bneg = 0;
      if (job.steer_limit > 0 && measured && job.min.metric >= job.sat && job.min.disparity != 0) {
        job.steering = true;
        job.reads = 1;
        job.t_last = 0;
        job.d_last = job.min.disparity;
        const int64_t t1 = (job.min.disparity > 0 ? 1 : -1) * int64_t(16 * first * job.spacing);
        out->first_jump = true;
        steerProposal(job, t1, job.min.offsets, out);
      } else {
        job.steering = false;
        startFit(job, out);
      }
      return true;
    }

    // PROBE
    if (fresh || !job.active) {
      out->kind = kPropNone;
      out->fallback = true;
      out->orphan = true;
      job.active = false;
      return true;
    }

    if (job.steering) {
      const int64_t t = job.pending_t;
      const int64_t d = r.disparity;
      const bool measured = r.metric != kNoMetric;
      job.points.push_back({t, r.metric, measured});
      if (measured && d > 0) {
        job.bpos = t;
        job.bpos_valid = true;
      }
      if (measured && d < 0) {
        job.bneg = t;
        job.bneg_valid = true;
      }
      const bool narrow =
          job.bpos_valid && job.bneg_valid && std::llabs(job.bpos - job.bneg) <= 1;
      SteerEnd end = SteerEnd::kNone;
      if (!measured) {
        end = SteerEnd::kNoMetric;
      } else if (r.metric < job.sat) {
        end = SteerEnd::kUnsaturated;
      } else if (d == 0) {
        end = SteerEnd::kBalanced;
      } else if (job.reads == job.steer_limit) {
        end = SteerEnd::kReadsOut;
      } else if (narrow) {
        end = SteerEnd::kNarrow;
      }
      if (end != SteerEnd::kNone) {
        job.steering = false;
        out->ended = end;
        startFit(job, out);
        return true;
      }

      // Next point: guard, secant, bracket
      const int64_t move = 16 * int64_t(job.max_jump) * job.spacing;
      const int64_t dd = d - job.d_last;
      const int64_t num = d * (t - job.t_last);
      int64_t cand;
      if (dd == 0 || std::llabs(num) >= move * std::llabs(dd)) {
        cand = t + (d > 0 ? move : -move);
        out->guard = true;
      } else {
        cand = t - roundDiv(num, dd);
        out->secant = true;
      }
      if (job.bpos_valid && job.bneg_valid) {
        out->bracket = true;
        const int64_t lo = std::min(job.bpos, job.bneg);
        const int64_t hi = std::max(job.bpos, job.bneg);
        if (cand <= lo || cand >= hi) {
          cand = (lo + hi) >> 1;
          out->midpoint = true;
        }
      }
      job.t_last = t;
      job.d_last = d;
      job.reads++;
      steerProposal(job, cand, r.offsets, out);
      return true;
    }

    // Probe of the fit
    job.samples.push_back({job.pending, r.metric});
    int centre = job.samples[0].pos;
    int centre_metric = job.samples[0].metric;
    for (const Sample& s : job.samples) {
      if (s.metric < centre_metric) {
        centre = s.pos;
        centre_metric = s.metric;
      }
    }
    const Sample* minus = find(job, centre - 1);
    const Sample* plus = find(job, centre + 1);

    if ((minus == nullptr || plus == nullptr) && job.used < job.limit) {
      job.pending = minus == nullptr ? centre - 1 : centre + 1;
      job.used++;
      probeProposal(job, out);
      return true;
    }

    job.active = false;
    const LevelMapRow& row = lmap[job.bank];
    bool fit = false;
    double t_exact = 0.0;
    int64_t t16 = 0;
    if (minus != nullptr && plus != nullptr && minus->metric != kNoMetric &&
        plus->metric != kNoMetric) {
      const int64_t m_minus = minus->metric;
      const int64_t m_zero = centre_metric;
      const int64_t m_plus = plus->metric;
      const int64_t curvature = m_minus - 2 * m_zero + m_plus;
      if (curvature > 0) {
        fit = true;
        const int64_t s = job.spacing;
        t_exact = double(centre * s) + double(s * (m_minus - m_plus)) / (2.0 * double(curvature));
        t16 = roundDiv(16 * s * (int64_t(centre) * 2 * curvature + (m_minus - m_plus)),
                       2 * curvature);
      }
    }

    Offsets estimate = job.base;
    out->fallback = !fit;
    if (fit) {
      out->fitted = true;
      out->t_exact = t_exact;
      for (int l = 0; l < kLevels; l++) {
        if (row[l].pt != job.pt) continue;
        out->read[l] = true;
        out->exact[l] = job.base[l] + t_exact * row[l].weight / 8.0;
        out->allowance[l] = 0.5 + std::abs(row[l].weight) / 256.0;
        bool clamped = false;
        estimate[l] = clampLevel(job.base[l] + int(roundDiv(t16 * row[l].weight, 128)), row[l],
                                 &clamped);
        out->clamped[l] = clamped;
        out->clamp |= clamped;
      }
    } else {
      for (int l = 0; l < kLevels; l++) {
        if (row[l].pt != job.pt) continue;
        out->read[l] = true;
        estimate[l] = clampLevel(job.min.offsets[l], row[l], &out->clamp);
      }
    }
    out->offsets = estimate;

    // An estimate equal to the base, a probe or the running minimum is read as well
    bool in_search = false;
    for (const Offsets& o : job.search_steps) in_search |= sameRead(o, estimate, job);
    in_search |= sameRead(job.min.offsets, estimate, job);
    out->equal_read = in_search;
    out->kind = kPropFinal;
    return true;
  }

 private:
  using LevelMapRow = std::array<LevelEntry, kLevels>;

  struct Sample {
    int pos;
    int metric;
  };

  struct Point {
    int64_t t;
    int metric;
    bool measured;
  };

  struct Job {
    bool valid = false;
    int gen = 0;
    Record min;
    int64_t t_min = 0;
    bool active = false;
    int pt = 0;
    int bank = 0;
    int spacing = 1;
    int limit = 3;
    int used = 0;
    int pending = 0;
    Offsets base{};
    std::vector<Sample> samples;
    std::vector<Offsets> search_steps;  // base and probes, as read
    // Steering
    bool steering = false;
    int steer_limit = 0;
    int max_jump = 1;
    int64_t sat = 0;
    int reads = 0;
    Offsets origin{};
    int64_t pending_t = 0;
    int64_t t_last = 0;
    int64_t d_last = 0;
    int64_t bpos = 0;
    int64_t bneg = 0;
    bool bpos_valid = false;
    bool bneg_valid = false;
    std::vector<Point> points;
    int64_t t_base = 0;
  };

  static const Sample* find(const Job& job, int pos) {
    for (const Sample& s : job.samples) {
      if (s.pos == pos) return &s;
    }
    return nullptr;
  }

  bool sameRead(const Offsets& a, const Offsets& b, const Job& job) const {
    for (int l = 0; l < kLevels; l++) {
      if (lmap[job.bank][l].pt == job.pt && a[l] != b[l]) return false;
    }
    return true;
  }

  // Offsets of the point t (1/16 shifts) from an origin
  Offsets pointOffsets(const Job& job, const Offsets& origin, int64_t t16, bool* clamp) const {
    const LevelMapRow& row = lmap[job.bank];
    Offsets o = origin;
    for (int l = 0; l < kLevels; l++) {
      if (row[l].pt != job.pt) continue;
      o[l] = clampLevel(origin[l] + int(roundDiv(t16 * row[l].weight, 128)), row[l], clamp);
    }
    return o;
  }

  void steerProposal(Job& job, int64_t t16, const Offsets& last, Proposal* out) {
    bool clamp = false;
    const Offsets o = pointOffsets(job, job.origin, t16, &clamp);
    if (sameRead(o, last, job)) {
      job.steering = false;
      out->ended = SteerEnd::kNoChange;
      startFit(job, out);
      return;
    }
    job.pending_t = t16;
    out->kind = kPropProbe;
    out->steer = true;
    out->x = double(t16) / 16.0;
    out->offsets = o;
    out->clamp = clamp;
    for (int l = 0; l < kLevels; l++) out->read[l] = lmap[job.bank][l].pt == job.pt;
  }

  // Fit from the running minimum, the first probe on the side of the lower flank
  void startFit(Job& job, Proposal* out) {
    job.base = job.min.offsets;
    job.t_base = job.t_min;
    job.samples.clear();
    job.samples.push_back({0, job.min.metric});
    job.search_steps.clear();
    job.search_steps.push_back(job.base);
    const Point* low = nullptr;
    const Point* high = nullptr;
    for (const Point& p : job.points) {
      if (!p.measured) continue;
      if (p.t < job.t_min && (low == nullptr || p.t > low->t)) low = &p;
      if (p.t > job.t_min && (high == nullptr || p.t < high->t)) high = &p;
    }
    int side;
    if (low != nullptr && high != nullptr && low->metric != high->metric) {
      side = high->metric < low->metric ? 1 : -1;
    } else if (low != nullptr && high == nullptr) {
      side = -1;
    } else if (low == nullptr && high != nullptr) {
      side = 1;
    } else {
      side = job.min.disparity > 0 && job.min.metric != kNoMetric ? 1 : -1;
    }
    job.used = 1;
    job.pending = side;
    probeProposal(job, out);
  }

  void probeProposal(Job& job, Proposal* out) {
    const int64_t t16 = int64_t(16) * job.pending * job.spacing;
    bool clamp = false;
    out->kind = kPropProbe;
    out->steer = false;
    out->probe_pos = job.pending;
    out->x = double(job.t_base) / 16.0 + double(job.pending * job.spacing);
    out->offsets = pointOffsets(job, job.base, t16, &clamp);
    out->clamp = clamp;
    for (int l = 0; l < kLevels; l++) out->read[l] = lmap[job.bank][l].pt == job.pt;
    job.search_steps.push_back(out->offsets);
  }

  std::map<int, Job> jobs_;
};

}  // namespace valley
