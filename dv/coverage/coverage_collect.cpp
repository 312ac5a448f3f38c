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

void writeAll() {
  const std::string& name = outputFile();
  const std::string partial = name + ".part";
  std::ofstream out(partial);
  out << "# SystemC::Coverage-3\n";
  for (const auto& item : counts()) out << "C '" << item.first << "' " << item.second << "\n";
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

}  // namespace

// The counters live in the model, so they are read at its final blocks, before the
// harness deletes it, and the context's list is cleared because a later model of the
// same context would otherwise be written together with dangling counters.
extern "C" void rrm_coverage_collect() {
  if (outputFile().empty()) {
    const char* name = std::getenv("RRM_COVERAGE_FILE");
    if (!name || !*name) {
      std::fprintf(stderr, "coverage: RRM_COVERAGE_FILE is not set\n");
      std::exit(2);
    }
    outputFile() = name;

    // The table must be built before the handler is registered, so it is destroyed after the handler runs.
    counts();
    std::atexit(writeAll);
  }
  const VerilatedScope* scope = static_cast<const VerilatedScope*>(svGetScope());
  VerilatedCovContext* coverage = scope->contextp()->coveragep();
  const std::string snapshot = outputFile() + "." + std::to_string(getpid()) + ".tmp";
  coverage->write(snapshot);
  addFile(snapshot);
  std::remove(snapshot.c_str());
  coverage->clear();
}
