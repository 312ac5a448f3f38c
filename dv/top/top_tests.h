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

// Tests kept in other files add themselves here through a static TestRegistration.
std::vector<TestEntry>& registeredTests();

struct TestRegistration {
  TestRegistration(const char* name, TestFunction run) { registeredTests().push_back({name, run}); }
};

const TestEntry* findTest(const std::string& name);

}  // namespace rrm_dv
