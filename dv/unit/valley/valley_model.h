#pragma once

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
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

using Offsets = std::array<int, kLevels>;

struct LevelEntry {
  int pt = 0;
  int min = 0;
  int max = 0;
  int weight = 0;
};

struct Record {
  int kind = kRecStep;
  int ctx = 0;
  int gen = 0;
  int step = 0;
  int pt = 0;
  int bank = 0;
  int metric = 0;
  int failbits = 0;
  int disparity = 0;
  Offsets offsets{};
};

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
  double t_exact = 0.0;   // vertex before rounding, in DAC shift units
  std::array<double, kLevels> exact{};  // base + t_exact * w before clamping
  std::array<bool, kLevels> read{};     // level belongs to the page type
  std::array<double, kLevels> allowance{};  // 1/2 DAC step plus |w| / 32
  std::array<bool, kLevels> clamped{};
  double probe_t = 0.0;            // shift of a PROBE proposal
};

inline int roundAway(double x) { return int(std::round(x)); }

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

// The valley search rule of the interface specification (section "Valley search") in
// double precision. Every step a job has read is kept, and samples are plain lists.
class Model {
 public:
  std::array<std::array<LevelEntry, kLevels>, 2> lmap{};
  int cfg_probes = 3;
  int cfg_spacing = 2;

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
    e.weight = signExtend((data >> 24) & 0xf, 4);
  }

  static int signExtend(uint32_t value, int bits) {
    const int shift = 32 - bits;
    return int(value << shift) >> shift;
  }

  // Shift t (in DAC shift units) of the pending probe of a context, for the stimulus.
  bool pendingShift(int ctx, int gen, double* t) const {
    auto it = jobs_.find(ctx);
    if (it == jobs_.end() || it->second.gen != gen || !it->second.active) return false;
    *t = double(it->second.pending * it->second.spacing);
    return true;
  }

  // Apply one record. Returns true with the expected answer for START and PROBE.
  bool apply(const Record& r, Proposal* out) {
    Job& job = jobs_[r.ctx];
    if (!job.valid || job.gen != r.gen) {
      job = Job{};
      job.valid = true;
      job.gen = r.gen;
      job.min = r;
    } else if (r.metric < job.min.metric) {
      job.min = r;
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
      job.base = job.min.offsets;
      job.samples.clear();
      job.samples.push_back({0, job.min.metric});
      job.search_steps.clear();
      job.search_steps.push_back(job.base);
      job.first_side = job.min.disparity > 0 ? 1 : -1;
      job.used = 1;
      job.pending = job.first_side;
      probeProposal(job, out);
      return true;
    }

    // PROBE
    if (!job.active) {
      out->kind = kPropNone;
      out->fallback = true;
      out->orphan = true;
      return true;
    }
    job.samples.push_back({job.pending, r.metric});

    // Centre: lowest metric, the earliest sample on a tie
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
      if (minus == nullptr && plus == nullptr) {
        job.pending = centre + job.first_side;
      } else {
        job.pending = minus == nullptr ? centre - 1 : centre + 1;
      }
      job.used++;
      probeProposal(job, out);
      return true;
    }

    job.active = false;
    const LevelMapRow& row = lmap[job.bank];
    bool fit = false;
    double t_exact = 0.0;
    if (minus != nullptr && plus != nullptr) {
      const double m_minus = minus->metric;
      const double m_zero = centre_metric;
      const double m_plus = plus->metric;
      const double curvature = m_minus - 2.0 * m_zero + m_plus;
      if (curvature > 0.0) {
        fit = true;
        t_exact = centre * job.spacing + job.spacing * (m_minus - m_plus) / (2.0 * curvature);
      }
    }

    Offsets estimate = job.base;
    out->fallback = !fit;
    if (fit) {
      const double t16 = std::round(t_exact * 16.0) / 16.0;
      out->fitted = true;
      out->t_exact = t_exact;
      for (int l = 0; l < kLevels; l++) {
        if (row[l].pt != job.pt) continue;
        out->read[l] = true;
        out->exact[l] = job.base[l] + t_exact * row[l].weight;
        out->allowance[l] = 0.5 + std::abs(row[l].weight) / 32.0;
        bool clamped = false;
        estimate[l] = clampLevel(job.base[l] + roundAway(t16 * row[l].weight), row[l], &clamped);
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

    // Already read: the base, a probe or the running minimum
    bool in_search = false;
    for (const Offsets& o : job.search_steps) in_search |= sameRead(o, estimate, job);
    in_search |= sameRead(job.min.offsets, estimate, job);
    out->kind = in_search ? kPropNone : kPropFinal;
    return true;
  }

 private:
  using LevelMapRow = std::array<LevelEntry, kLevels>;

  struct Sample {
    int pos;
    int metric;
  };

  struct Job {
    bool valid = false;
    int gen = 0;
    Record min;
    bool active = false;
    int pt = 0;
    int bank = 0;
    int spacing = 1;
    int limit = 3;
    int used = 0;
    int first_side = 1;
    int pending = 0;
    Offsets base{};
    std::vector<Sample> samples;
    std::vector<Offsets> search_steps;  // base and probes, as read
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

  void probeProposal(Job& job, Proposal* out) {
    const LevelMapRow& row = lmap[job.bank];
    const int t = job.pending * job.spacing;
    out->kind = kPropProbe;
    out->probe_t = t;
    out->offsets = job.base;
    for (int l = 0; l < kLevels; l++) {
      if (row[l].pt != job.pt) continue;
      out->read[l] = true;
      out->offsets[l] = clampLevel(job.base[l] + t * row[l].weight, row[l], &out->clamp);
    }
    job.search_steps.push_back(out->offsets);
  }

  std::map<int, Job> jobs_;
};

}  // namespace valley
