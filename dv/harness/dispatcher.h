#pragma once

#include <cstdint>
#include <vector>

#include "rrm_fields.h"

namespace rrm_dv {

class TopEnv;

// Rates of the dispatcher's packets, per mille unless named otherwise
struct PacketMix {
  unsigned single_percent = 50;  // packets that are one single read
  unsigned short_pause = 50;     // per read of a packet, 1 to gap - 1 idle cycles before it
  unsigned long_pause = 30;      // gap to gap + 8 idle cycles, which end the packet
  unsigned misfit = 100;         // a read of another die, wordline, page type, host bit or a used plane
  unsigned abort = 30;
  unsigned duplicate = 20;
  unsigned bad = 10;             // a request of a reserved kind
  unsigned gap_end = 50;         // per packet, the last read leaves s_req_tlast clear
  unsigned abort_last = 20;      // per packet, an abort carries s_req_tlast
  unsigned dies = 128;
  unsigned first_stripe = 0;     // stripe s holds blocks 4s to 4s + 3, block b on plane b mod 4
  unsigned stripes = 4;
  unsigned wordlines = 64;
  unsigned host_percent = 75;
  unsigned budget = 0;
  bool all_codewords = false;
};

// One packet as the dispatcher built it
struct PacketPlan {
  std::vector<Request> transfers;
  unsigned reads = 0;    // reads of the page that the packet is about
  bool tlast = true;     // its last transfer carries s_req_tlast
};

// The FTL dispatcher of multi-plane reads. Block b lies in plane b mod 4, so a stripe is one
// block in each plane, and a packet reads one page of a stripe on distinct planes.
class PacketDispatcher {
 public:
  PacketDispatcher(TopEnv& env, const PacketMix& mix) : env_(env), mix_(mix) {}

  // Queues the next packet and returns what it holds. Nothing is queued when no tag is free.
  PacketPlan send();
  // A packet of the given planes on one page, back to back with s_req_tlast on its last read
  PacketPlan sendPage(unsigned die, unsigned stripe, unsigned wordline, unsigned page_type,
                      const std::vector<unsigned>& planes, bool host = true, unsigned mask = 0xf);

  static unsigned blockOf(unsigned stripe, unsigned plane) { return 4 * stripe + plane; }
  uint64_t packets = 0;
  uint64_t reads = 0;

 private:
  unsigned freeTag(const std::vector<Request>& planned);
  unsigned liveTag();
  bool draw(unsigned per_mille);
  Request read(unsigned tag, unsigned die, unsigned stripe, unsigned plane, unsigned wordline, unsigned page_type,
               bool host);

  TopEnv& env_;
  PacketMix mix_;
  int next_pace_ = -1;  // pause before the next packet, after one that ended at its gap
};

}  // namespace rrm_dv
