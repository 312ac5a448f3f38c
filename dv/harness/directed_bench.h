#pragma once

#include <cstdint>

#include "top_env.h"

namespace rrm_dv {

extern bool g_verbose;

// COMMON SET-UP OF THE DIRECTED TESTS
// Time runs at 32 cycles per microsecond. The benches of the soft, plane and valley tests
// start from these scalars and change only what their tests need.
inline EnvOptions baseOptions(uint64_t seed) {
  EnvOptions o;
  o.seed = seed;
  o.verbose = g_verbose;
  o.config.usec_div = 32;
  o.config.op_timeout = 200;
  o.config.dec_deadline = 60;
  o.config.time_budget = 4000;
  o.config.trust = 400;
  o.config.erased_ones = 4592;
  o.config.pi_ones = 16;
  o.config.zone = {16, 32, 48};
  o.config.step_budget = 8;
  return o;
}

// A read request with its buffer set apart from every other tag's
inline Request readRequest(unsigned tag, unsigned die, unsigned block, unsigned wordline, unsigned page_type,
                           unsigned mask = 0xf, bool host = true, unsigned budget = 0) {
  Request r;
  r.tag = tag;
  r.kind = kKindRead;
  r.host = host;
  r.die = die;
  r.block = block;
  r.wordline = wordline;
  r.page_type = page_type;
  r.mask = mask;
  r.budget = budget;
  r.buffer = 0x100000ULL * (tag + 1);
  return r;
}

}  // namespace rrm_dv
