#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <sstream>
#include <string>
#include <unistd.h>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"
#include "verilated_syms.h"

namespace {

// Counts of every model that ran in this process, keyed as in the coverage data
std::map<std::string, uint64_t>& counts() {
  static std::map<std::string, uint64_t> table;
  return table;
}

std::string& outputFile() {
  static std::string name;
  return name;
}

// Models alive per context, and whether the context was zeroed since its model started
struct ContextState {
  int live = 0;
  bool released = false;
};

std::map<const VerilatedContext*, ContextState>& contexts() {
  static std::map<const VerilatedContext*, ContextState> table;
  return table;
}

uint64_t g_models_released = 0;
uint64_t g_models_unreleased = 0;

// The report requires this point in every run's data and takes its count as the number
// of models whose counts start at the end of their first reset.
const char kReleaseKey[] =
    "\001t\002reset_release\001f\002dv/coverage/rrm_coverage_dump.sv\001l\0020\001o\002models";

void writeAll() {
  const std::string& name = outputFile();
  if (g_models_unreleased > 0 || g_models_released == 0) {
    std::fprintf(stderr, "coverage: %llu models ended before their first reset was released, %llu after, no data written\n",
                 static_cast<unsigned long long>(g_models_unreleased),
                 static_cast<unsigned long long>(g_models_released));
    std::remove(name.c_str());
    std::_Exit(2);
  }
  const std::string partial = name + ".part";
  std::ofstream out(partial);
  out << "# SystemC::Coverage-3\n";
  for (const auto& item : counts()) out << "C '" << item.first << "' " << item.second << "\n";
  out << "C '" << kReleaseKey << "' " << g_models_released << "\n";
  out.close();
  if (!out || std::rename(partial.c_str(), name.c_str()) != 0) {
    std::fprintf(stderr, "coverage: cannot write %s\n", name.c_str());
    std::_Exit(2);
  }
}

void addFile(const std::string& name) {
  std::ifstream in(name);
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    const size_t open = line.find('\'');
    const size_t close = line.rfind('\'');
    if (line.compare(0, 2, "C ") != 0 || open == std::string::npos || close <= open) {
      std::fprintf(stderr, "coverage: unexpected line in %s: %s\n", name.c_str(), line.c_str());
      std::exit(2);
    }
    counts()[line.substr(open + 1, close - open - 1)] += std::strtoull(line.c_str() + close + 1, nullptr, 10);
  }
}

const VerilatedScope* callerScope() { return static_cast<const VerilatedScope*>(svGetScope()); }

void openOutput() {
  if (!outputFile().empty()) return;
  const char* name = std::getenv("RRM_COVERAGE_FILE");
  if (!name || !*name) {
    std::fprintf(stderr, "coverage: RRM_COVERAGE_FILE is not set\n");
    std::exit(2);
  }
  outputFile() = name;

  // The tables must be built before the handler is registered, so they are destroyed after it runs.
  counts();
  contexts();
  std::atexit(writeAll);
}

}  // namespace

extern "C" void rrm_coverage_start() {
  openOutput();
  ContextState& state = contexts()[callerScope()->contextp()];
  ++state.live;
  state.released = false;
}

// Zeroing works on the whole context, so it must hold this model alone.
extern "C" void rrm_coverage_release() {
  const VerilatedScope* scope = callerScope();
  ContextState& state = contexts()[scope->contextp()];
  if (state.live != 1) {
    std::fprintf(stderr, "coverage: %s shares its context with another model, so its counts cannot be cleared alone\n",
                 scope->name());
    ++g_models_unreleased;
    std::exit(2);
  }
  scope->contextp()->coveragep()->zero();
  state.released = true;
}

// The counters live in the model, so they are read at its final blocks, before the
// harness deletes it, and the context's list is cleared because a later model of the
// same context would otherwise be written together with dangling counters.
extern "C" void rrm_coverage_collect(svBit released) {
  openOutput();
  const VerilatedScope* scope = callerScope();
  VerilatedCovContext* coverage = scope->contextp()->coveragep();
  ContextState& state = contexts()[scope->contextp()];
  if (released && state.released) {
    const std::string snapshot = outputFile() + "." + std::to_string(getpid()) + ".tmp";
    coverage->write(snapshot);
    addFile(snapshot);
    std::remove(snapshot.c_str());
    ++g_models_released;
  } else {
    std::fprintf(stderr, "coverage: %s ended before its first reset was released\n", scope->name());
    ++g_models_unreleased;
  }
  coverage->clear();
  --state.live;
  state.released = false;
}
