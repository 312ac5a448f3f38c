#include "ldpc.h"

#include <algorithm>
#include <array>
#include <cstdlib>
#include <set>
#include <stdexcept>

namespace rrm_dv {

namespace {

// FIXED-POINT SCALES
constexpr int kSoftScale = 16;      // internal units per LLR step
constexpr int kHardMagnitude = 64;  // hard input, any value works for min-sum
constexpr int kPosteriorLimit = 1 << 14;
constexpr int kMessageLimit = 1 << 12;
constexpr unsigned kHopelessDenominator = 3;

uint64_t splitMix(uint64_t& state) {
  uint64_t z = (state += 0x9e3779b97f4a7c15ULL);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
  return z ^ (z >> 31);
}

inline bool bitAt(const std::vector<uint64_t>& bits, unsigned index) {
  return (bits[index >> 6] >> (index & 63)) & 1U;
}

int saturate(int value, int limit) { return std::max(-limit, std::min(limit, value)); }

}  // namespace

// CODE CONSTRUCTION
LdpcCode::LdpcCode(unsigned codeword_bits, uint64_t seed) {
  if (codeword_bits % kBaseColumns != 0 || codeword_bits / kBaseColumns < 16) {
    throw std::invalid_argument("codeword size must be 144 times a circulant of 16 or more");
  }
  circulant_ = codeword_bits / kBaseColumns;
  const unsigned z = circulant_;
  uint64_t state = seed;

  // Rows of each column, balancing row weights and row-pair overlaps
  std::vector<std::array<unsigned, kColumnWeight>> column_rows(kBaseColumns);
  std::array<unsigned, kBaseRows> row_weight{};
  std::array<std::array<unsigned, kBaseRows>, kBaseRows> pair_count{};
  for (unsigned column = 0; column < kBaseColumns; ++column) {
    std::array<bool, kBaseRows> taken{};
    for (unsigned k = 0; k < kColumnWeight; ++k) {
      uint64_t best_score = ~0ULL;
      unsigned best_row = 0;
      for (unsigned row = 0; row < kBaseRows; ++row) {
        if (taken[row]) continue;
        uint64_t overlap = 0;
        for (unsigned j = 0; j < k; ++j) overlap += pair_count[row][column_rows[column][j]];
        const uint64_t score =
            (uint64_t(row_weight[row]) << 40) + (overlap << 20) + (splitMix(state) & 0xfffff);
        if (score < best_score) {
          best_score = score;
          best_row = row;
        }
      }
      taken[best_row] = true;
      column_rows[column][k] = best_row;
      row_weight[best_row]++;
      for (unsigned j = 0; j < k; ++j) {
        pair_count[best_row][column_rows[column][j]]++;
        pair_count[column_rows[column][j]][best_row]++;
      }
    }
  }

  // Shifts, rejecting every four-cycle
  shift_.assign(kBaseRows * kBaseColumns, -1);
  std::vector<std::set<unsigned>> used_difference(kBaseRows * kBaseRows);
  for (unsigned column = 0; column < kBaseColumns; ++column) {
    const auto& rows = column_rows[column];
    for (unsigned attempt = 0;; ++attempt) {
      if (attempt > 100000) throw std::runtime_error("no four-cycle-free shift found");
      std::array<unsigned, kColumnWeight> shifts;
      for (unsigned k = 0; k < kColumnWeight; ++k)
        shifts[k] = static_cast<unsigned>(splitMix(state) % z);
      bool clean = true;
      for (unsigned a = 0; a < kColumnWeight && clean; ++a) {
        for (unsigned b = a + 1; b < kColumnWeight && clean; ++b) {
          const unsigned difference = (shifts[a] + z - shifts[b]) % z;
          const unsigned low = std::min(rows[a], rows[b]);
          const unsigned high = std::max(rows[a], rows[b]);
          const unsigned oriented = rows[a] == low ? difference : (z - difference) % z;
          if (used_difference[low * kBaseRows + high].count(oriented)) clean = false;
        }
      }
      if (!clean) continue;
      for (unsigned a = 0; a < kColumnWeight; ++a) {
        shift_[rows[a] * kBaseColumns + column] = static_cast<int>(shifts[a]);
        for (unsigned b = a + 1; b < kColumnWeight; ++b) {
          const unsigned difference = (shifts[a] + z - shifts[b]) % z;
          const unsigned low = std::min(rows[a], rows[b]);
          const unsigned high = std::max(rows[a], rows[b]);
          used_difference[low * kBaseRows + high].insert(rows[a] == low ? difference
                                                                        : (z - difference) % z);
        }
      }
      break;
    }
  }

  // Expanded graph
  check_start_.assign(checks() + 1, 0);
  edge_variable_.clear();
  for (unsigned row = 0; row < kBaseRows; ++row) {
    for (unsigned i = 0; i < z; ++i) {
      check_start_[row * z + i] = static_cast<uint32_t>(edge_variable_.size());
      for (unsigned column = 0; column < kBaseColumns; ++column) {
        const int s = shift_[row * kBaseColumns + column];
        if (s < 0) continue;
        edge_variable_.push_back(column * z + (i + static_cast<unsigned>(s)) % z);
      }
    }
  }
  check_start_[checks()] = static_cast<uint32_t>(edge_variable_.size());
}

std::vector<uint64_t> LdpcCode::randomCodeword(uint64_t seed) const {
  const unsigned n = codewordBits();
  const unsigned words = codewordWords();
  const unsigned m = checks();

  // Parity-check rows as bit vectors, reduced to echelon form
  std::vector<std::vector<uint64_t>> rows(m, std::vector<uint64_t>(words, 0));
  for (unsigned check = 0; check < m; ++check) {
    for (uint32_t e = check_start_[check]; e < check_start_[check + 1]; ++e) {
      const uint32_t v = edge_variable_[e];
      rows[check][v >> 6] ^= 1ULL << (v & 63);
    }
  }
  std::vector<unsigned> pivot_column;
  unsigned rank = 0;
  for (unsigned column = 0; column < n && rank < m; ++column) {
    unsigned found = rank;
    while (found < m && !bitAt(rows[found], column)) ++found;
    if (found == m) continue;
    std::swap(rows[rank], rows[found]);
    for (unsigned r = 0; r < m; ++r) {
      if (r == rank || !bitAt(rows[r], column)) continue;
      for (unsigned w = 0; w < words; ++w) rows[r][w] ^= rows[rank][w];
    }
    pivot_column.push_back(column);
    ++rank;
  }

  // Random free bits, then each pivot bit from its reduced row
  std::vector<uint64_t> word(words, 0);
  std::vector<bool> pivot(n, false);
  for (unsigned c : pivot_column) pivot[c] = true;
  uint64_t state = seed;
  for (unsigned v = 0; v < n; ++v) {
    if (!pivot[v] && (splitMix(state) & 1)) word[v >> 6] |= 1ULL << (v & 63);
  }
  for (unsigned r = 0; r < rank; ++r) {
    unsigned parity = 0;
    for (unsigned w = 0; w < words; ++w) {
      uint64_t x = rows[r][w] & word[w];
      parity ^= unsigned(__builtin_popcountll(x) & 1);
    }
    if (parity) word[pivot_column[r] >> 6] |= 1ULL << (pivot_column[r] & 63);
  }
  return word;
}

uint32_t LdpcCode::syndromeWeight(const std::vector<uint64_t>& bits) const {
  if (bits.size() < codewordWords()) throw std::invalid_argument("bit vector too short");
  uint32_t weight = 0;
  for (unsigned check = 0; check < checks(); ++check) {
    unsigned parity = 0;
    for (uint32_t e = check_start_[check]; e < check_start_[check + 1]; ++e) {
      parity ^= bitAt(bits, edge_variable_[e]);
    }
    weight += parity;
  }
  return weight;
}

// DECODER
MinSumDecoder::MinSumDecoder(const LdpcCode& code, unsigned max_iterations)
    : code_(code), max_iterations_(max_iterations) {}

uint32_t MinSumDecoder::syndromeOnly(const std::vector<uint64_t>& error_pattern) const {
  return code_.syndromeWeight(error_pattern);
}

DecodeResult MinSumDecoder::decodeHard(const std::vector<uint64_t>& error_pattern) const {
  const unsigned n = code_.codewordBits();
  if (error_pattern.size() < code_.codewordWords()) {
    throw std::invalid_argument("error pattern too short");
  }
  std::vector<int16_t> channel(n);
  for (unsigned v = 0; v < n; ++v) {
    channel[v] = bitAt(error_pattern, v) ? -kHardMagnitude : kHardMagnitude;
  }
  return run(channel, code_.syndromeWeight(error_pattern), true);
}

DecodeResult MinSumDecoder::decodeSoft(const std::vector<int8_t>& llr,
                                       const std::vector<uint64_t>* reference) const {
  const unsigned n = code_.codewordBits();
  if (llr.size() < n) throw std::invalid_argument("LLR vector too short");
  if (reference && reference->size() < code_.codewordWords()) {
    throw std::invalid_argument("reference too short");
  }
  std::vector<int16_t> channel(n);
  std::vector<uint64_t> hard(code_.codewordWords(), 0);
  for (unsigned v = 0; v < n; ++v) {
    int value = std::max(-8, std::min(7, static_cast<int>(llr[v])));
    if (reference && bitAt(*reference, v)) value = -value;
    channel[v] = static_cast<int16_t>(value * kSoftScale);
    if (value < 0) hard[v >> 6] |= 1ULL << (v & 63);
  }
  return run(channel, code_.syndromeWeight(hard), false);
}

// Check nodes are processed one at a time with the posterior updated at once, which is the
// layered schedule because the checks of one base row share no variable.
DecodeResult MinSumDecoder::run(const std::vector<int16_t>& channel, uint32_t initial_syndrome,
                                bool hard_input) const {
  const unsigned n = code_.codewordBits();
  const auto& start = code_.checkStart();
  const auto& variable = code_.edgeVariable();
  const unsigned checks = code_.checks();

  thread_local std::vector<int32_t> posterior_buffer;
  thread_local std::vector<int16_t> message_buffer;
  posterior_buffer.assign(channel.begin(), channel.end());
  message_buffer.assign(variable.size(), 0);
  int32_t* const posterior = posterior_buffer.data();
  int16_t* const message = message_buffer.data();
  const uint32_t* const edge = variable.data();
  std::vector<int32_t> incoming(kBaseColumns);

  DecodeResult result;
  result.initial_syndrome_weight = initial_syndrome;
  bool satisfied = initial_syndrome == 0;
  unsigned iteration = 0;

  // Skip iterating a hard input when a third of the checks fail, because min-sum never
  // converges from there on this code and a hopeless decode would cost the full cap.
  const bool hopeless = hard_input && uint64_t(initial_syndrome) * kHopelessDenominator > checks;

  while (!satisfied && !hopeless && iteration < max_iterations_) {
    ++iteration;
    for (unsigned check = 0; check < checks; ++check) {
      const uint32_t first = start[check];
      const uint32_t last = start[check + 1];
      int min1 = kMessageLimit * 4;
      int min2 = kMessageLimit * 4;
      uint32_t min_index = 0;
      unsigned sign = 0;
      for (uint32_t e = first; e < last; ++e) {
        const int q = posterior[edge[e]] - message[e];
        incoming[e - first] = q;
        const int magnitude = q < 0 ? -q : q;
        sign ^= q < 0;
        if (magnitude < min1) {
          min2 = min1;
          min1 = magnitude;
          min_index = e;
        } else if (magnitude < min2) {
          min2 = magnitude;
        }
      }
      // Normalized by 3/4
      const int out1 = std::min((min1 * 3) >> 2, kMessageLimit);
      const int out2 = std::min((min2 * 3) >> 2, kMessageLimit);
      for (uint32_t e = first; e < last; ++e) {
        const int q = incoming[e - first];
        const int magnitude = e == min_index ? out2 : out1;
        const bool negative = (sign ^ (q < 0)) != 0;
        const int r = negative ? -magnitude : magnitude;
        message[e] = static_cast<int16_t>(r);
        posterior[edge[e]] = saturate(q + r, kPosteriorLimit);
      }
    }

    satisfied = true;
    for (unsigned check = 0; check < checks && satisfied; ++check) {
      unsigned parity = 0;
      for (uint32_t e = start[check]; e < start[check + 1]; ++e) {
        parity ^= posterior[edge[e]] < 0;
      }
      satisfied = parity == 0;
    }
  }

  result.pass = satisfied;
  result.iterations = iteration;
  uint32_t corrected = 0;
  bool nonzero = false;
  for (unsigned v = 0; v < n; ++v) {
    const bool decoded = posterior[v] < 0;
    const bool input = channel[v] < 0;
    corrected += decoded != input;
    nonzero |= decoded;
  }
  result.corrected_bits = corrected;
  result.miscorrected = satisfied && nonzero;
  return result;
}

// THREAD POOL
ThreadPool::ThreadPool(unsigned threads) {
  if (threads == 0) threads = std::max(1U, std::thread::hardware_concurrency());
  for (unsigned i = 0; i < threads; ++i) workers_.emplace_back([this] { work(); });
}

ThreadPool::~ThreadPool() {
  {
    std::lock_guard<std::mutex> lock(mutex_);
    stopping_ = true;
  }
  task_ready_.notify_all();
  for (auto& worker : workers_) worker.join();
}

void ThreadPool::submit(std::function<void()> task) {
  {
    std::lock_guard<std::mutex> lock(mutex_);
    tasks_.push_back(std::move(task));
  }
  task_ready_.notify_one();
}

void ThreadPool::wait() {
  std::unique_lock<std::mutex> lock(mutex_);
  idle_.wait(lock, [this] { return tasks_.empty() && running_ == 0; });
}

void ThreadPool::parallelFor(size_t count, const std::function<void(size_t)>& body) {
  const size_t chunks = std::min<size_t>(count, size_t(size()) * 4);
  for (size_t c = 0; c < chunks; ++c) {
    submit([c, chunks, count, &body] {
      for (size_t i = c; i < count; i += chunks) body(i);
    });
  }
  wait();
}

void ThreadPool::work() {
  for (;;) {
    std::function<void()> task;
    {
      std::unique_lock<std::mutex> lock(mutex_);
      task_ready_.wait(lock, [this] { return stopping_ || !tasks_.empty(); });
      if (stopping_ && tasks_.empty()) return;
      task = std::move(tasks_.front());
      tasks_.pop_front();
      ++running_;
    }
    task();
    {
      std::lock_guard<std::mutex> lock(mutex_);
      --running_;
      if (tasks_.empty() && running_ == 0) idle_.notify_all();
    }
  }
}

}  // namespace rrm_dv
