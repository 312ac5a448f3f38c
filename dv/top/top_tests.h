#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace rrm_dv {

struct TestResult {
  bool pass = false;
  uint64_t cycles = 0;
  std::string note;
};

using TestFunction = TestResult (*)(uint64_t seed);

struct TestEntry {
  const char* name;
  TestFunction run;
};

const std::vector<TestEntry>& topTests();

}  // namespace rrm_dv
