#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "top_tests.h"
#include "verilated.h"

using namespace rrm_dv;

// Arguments are test names, each optionally followed by :seed, --lean, --verbose or --list.
namespace rrm_dv {
extern bool g_lean_build;
extern bool g_verbose;
}

std::vector<TestEntry>& rrm_dv::registeredTests() {
  static std::vector<TestEntry> tests;
  return tests;
}

const TestEntry* rrm_dv::findTest(const std::string& name) {
  for (const TestEntry& t : topTests()) {
    if (name == t.name) return &t;
  }
  for (const TestEntry& t : registeredTests()) {
    if (name == t.name) return &t;
  }
  return nullptr;
}

int main(int argc, char** argv) {
  int passed = 0;
  int failed = 0;
  int known_failed = 0;
  int selected = 0;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+verilator", 0) == 0) continue;
    if (arg == "--verbose") {
      g_verbose = true;
      continue;
    }
    if (arg == "--lean") {
      g_lean_build = true;
      continue;
    }
    if (arg == "--list") {
      for (const TestEntry& t : topTests()) std::printf("%s\n", t.name);
      for (const TestEntry& t : registeredTests()) std::printf("%s\n", t.name);
      return 0;
    }
    // A test listed in the known-issues list runs and reports, but its failure
    // does not fail the run.
    const bool known = arg.rfind("known:", 0) == 0;
    if (known) arg = arg.substr(6);
    uint64_t seed = 1;
    const size_t colon = arg.find(':');
    std::string name = arg.substr(0, colon);
    if (colon != std::string::npos) seed = std::strtoull(arg.c_str() + colon + 1, nullptr, 0);
    const TestEntry* entry = findTest(name);
    ++selected;
    if (!entry) {
      std::printf("FAIL %s: no such test\n", name.c_str());
      ++failed;
      continue;
    }
    std::fflush(stdout);
    const TestResult result = entry->run(seed);
    const char* verdict = result.pass ? "PASS" : known ? "KNOWN FAIL" : "FAIL";
    std::printf("%s %s seed %llu, %llu cycles%s%s\n", verdict, name.c_str(),
                static_cast<unsigned long long>(seed), static_cast<unsigned long long>(result.cycles),
                result.note.empty() ? "" : ", ", result.note.c_str());
    std::fflush(stdout);
    if (result.pass) {
      ++passed;
    } else if (known) {
      ++known_failed;
    } else {
      ++failed;
    }
  }
  if (known_failed > 0) std::printf("%d known failing (see the known-issues list)\n", known_failed);
  if (selected == 0) {
    std::printf("no test selected\n");
    failed = 1;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
