#pragma once

#include <condition_variable>
#include <cstdint>
#include <deque>
#include <functional>
#include <mutex>
#include <thread>
#include <vector>

namespace rrm_dv {

// CODE CONSTANTS
constexpr unsigned kBaseRows = 16;
constexpr unsigned kBaseColumns = 144;
constexpr unsigned kColumnWeight = 4;
constexpr uint64_t kCodeSeed = 0x52524d4c44504331ULL;
constexpr unsigned kDefaultIterations = 20;

class LdpcCode {
 public:
  // The circulant size is codeword_bits / 144, and must be at least 16.
  explicit LdpcCode(unsigned codeword_bits = 36864, uint64_t seed = kCodeSeed);

  unsigned codewordBits() const { return circulant_ * kBaseColumns; }
  unsigned codewordWords() const { return (codewordBits() + 63) / 64; }
  unsigned checks() const { return circulant_ * kBaseRows; }
  unsigned circulant() const { return circulant_; }
  // Shift of the circulant at (row, column) of the base matrix, or -1 for a zero block.
  int shift(unsigned row, unsigned column) const { return shift_[row * kBaseColumns + column]; }

  // Unsatisfied checks of a packed bit vector (bit i in word i / 64, position i % 64).
  uint32_t syndromeWeight(const std::vector<uint64_t>& bits) const;

  // A codeword drawn uniformly from the code by solving the checks over GF(2). An error
  // pattern near it makes a decoder miscorrect onto it.
  std::vector<uint64_t> randomCodeword(uint64_t seed) const;

  // Expanded graph, one entry per edge, grouped by check.
  const std::vector<uint32_t>& checkStart() const { return check_start_; }
  const std::vector<uint32_t>& edgeVariable() const { return edge_variable_; }

 private:
  unsigned circulant_;
  std::vector<int> shift_;
  std::vector<uint32_t> check_start_;
  std::vector<uint32_t> edge_variable_;
};

struct DecodeResult {
  bool pass = false;            // every check satisfied within the iteration cap
  bool miscorrected = false;    // passed onto a codeword other than the written one
  uint32_t corrected_bits = 0;  // decoded bits that differ from the hard input
  uint32_t initial_syndrome_weight = 0;
  uint32_t iterations = 0;
};

// Layered normalized min-sum. Decoding works on the error pattern against the all-zero
// codeword, which is exact for a linear code and a symmetric decoder. Thread-safe.
class MinSumDecoder {
 public:
  explicit MinSumDecoder(const LdpcCode& code, unsigned max_iterations = kDefaultIterations);

  const LdpcCode& code() const { return code_; }
  unsigned maxIterations() const { return max_iterations_; }

  DecodeResult decodeHard(const std::vector<uint64_t>& error_pattern) const;
  uint32_t syndromeOnly(const std::vector<uint64_t>& error_pattern) const;

  // Per-bit 4-bit LLRs (-8..7), positive meaning bit 0 is more likely. When reference is
  // given, the sign of every LLR whose reference bit is 1 is flipped first, so the caller
  // can pass LLRs of the read data together with the written data.
  DecodeResult decodeSoft(const std::vector<int8_t>& llr,
                          const std::vector<uint64_t>* reference = nullptr) const;

 private:
  DecodeResult run(const std::vector<int16_t>& channel, uint32_t initial_syndrome,
                   bool hard_input) const;

  const LdpcCode& code_;
  unsigned max_iterations_;
};

// FIXED-SIZE WORKER POOL
class ThreadPool {
 public:
  explicit ThreadPool(unsigned threads = 0);  // 0 means one per hardware thread
  ~ThreadPool();
  ThreadPool(const ThreadPool&) = delete;
  ThreadPool& operator=(const ThreadPool&) = delete;

  unsigned size() const { return static_cast<unsigned>(workers_.size()); }
  void submit(std::function<void()> task);
  void wait();  // returns when every submitted task has finished
  void parallelFor(size_t count, const std::function<void(size_t)>& body);

 private:
  void work();

  std::vector<std::thread> workers_;
  std::deque<std::function<void()>> tasks_;
  std::mutex mutex_;
  std::condition_variable task_ready_;
  std::condition_variable idle_;
  size_t running_ = 0;
  bool stopping_ = false;
};

}  // namespace rrm_dv
