#include <cstdio>
#include <string>
#include <vector>

#include "../ref_model.h"
#include "test_check.h"

using namespace rrm_dv;

namespace {

constexpr uint32_t kIndependent = 0x1001;  // gap 16

Request readOf(unsigned tag, unsigned plane, bool last, unsigned die = 3, unsigned wordline = 20,
               unsigned page_type = 1, bool host = true) {
  Request r;
  r.tag = tag;
  r.die = die;
  r.plane = plane;
  r.block = 40 + plane;
  r.wordline = wordline;
  r.page_type = page_type;
  r.host = host;
  r.last = last;
  return r;
}

Request abortOf(unsigned tag, bool last = false) {
  Request r;
  r.tag = tag;
  r.kind = kKindAbort;
  r.last = last;
  return r;
}

// A model with the given PLANE_CFG and every transfer at its own cycle
struct Bench {
  RefModel model;
  uint64_t cycle = 100;

  explicit Bench(uint32_t plane_cfg) { model.planeConfigWrite(plane_cfg); }
  RefModel::Intake send(const Request& r, unsigned idle = 0) {
    cycle += 1 + idle;
    const uint64_t now = cycle;
    return model.request(r, now, now / 32);
  }
  void wait(unsigned cycles) {
    for (unsigned n = 0; n < cycles; ++n) {
      ++cycle;
      model.tick(cycle, cycle / 32);
    }
  }
  int groupOf(unsigned tag) {
    const JobModel* j = model.job(tag);
    return j ? j->group : -2;
  }
  const PlaneGroup* group(unsigned tag) { return model.groupOf(tag); }
  std::string op(unsigned tag, unsigned type) { return model.onGroupOp(tag, type, ++cycle); }
  void complete(unsigned tag, unsigned status) {
    Completion c;
    c.tag = tag;
    c.status = status;
    c.method = kMethodNone;
    ++cycle;
    model.onCompletion(c, cycle, cycle / 32);
  }
};

bool noErrors(Bench& b) {
  const bool clean = b.model.group_errors.empty();
  for (const std::string& why : b.model.group_errors) std::printf("  group error: %s\n", why.c_str());
  b.model.group_errors.clear();
  return clean;
}

}  // namespace

int main() {
  TestCount count;

  // Die-wide mode ignores s_req_tlast, so nothing groups and nothing counts
  {
    Bench b(reg::kPlaneCfgReset);
    for (unsigned n = 0; n < 4; ++n) b.send(readOf(n, n, n == 3));
    b.send(readOf(9, 0, false));
    count.check(b.model.groups_opened == 0 && b.model.plane_singles == 0 && b.groupOf(0) == -1,
                "die-wide mode forms no group and counts no single read");
  }

  // Four reads of one page: the fourth member closes the group
  {
    Bench b(kIndependent);
    for (unsigned n = 0; n < 4; ++n) b.send(readOf(n, n, n == 3));
    const PlaneGroup* g = b.group(0);
    bool same = g != nullptr;
    for (unsigned n = 1; n < 4; ++n) same &= b.groupOf(n) == b.groupOf(0);
    count.check(same && g->members.size() == 4 && g->close == GroupClose::kFourth && g->closing_read == b.cycle,
                "four back-to-back reads of one page form one group closed by its fourth member");
    count.check(b.model.plane_singles == 0, "members do not count in COUNTER 28");
    b.send(readOf(4, 0, true));
    count.check(b.groupOf(4) == -1 && b.model.plane_singles == 0,
                "a packet of one with s_req_tlast after it is an ordinary single read");
  }

  // Two members closed by s_req_tlast, and reads that do not fit
  {
    Bench b(kIndependent);
    b.send(readOf(10, 2, false));
    b.send(readOf(11, 2, false));                     // same plane
    b.send(readOf(12, 0, false, 4));                  // another die
    b.send(readOf(13, 0, false, 3, 21));              // another wordline
    b.send(readOf(14, 0, false, 3, 20, 2));           // another page type
    b.send(readOf(15, 0, false, 3, 20, 1, false));    // another host bit
    b.send(readOf(16, 1, true));
    const PlaneGroup* g = b.group(10);
    count.check(g && g->members.size() == 2 && b.groupOf(16) == b.groupOf(10) && g->close == GroupClose::kLast &&
                    g->closing_read == b.cycle,
                "a group of two closed by s_req_tlast on its second member");
    count.check(b.model.plane_singles == 5, "five reads that do not fit count in COUNTER 28");
  }

  // The gap: a transfer gap cycles after the last one is in the packet, one more starts a new one
  for (unsigned gap : {16u, 3u, 0u}) {
    Bench b(1u | (gap << 8));
    const unsigned effective = gap ? gap : 1;
    b.send(readOf(20, 0, false));
    b.send(readOf(21, 1, false), effective - 1);
    const uint64_t second = b.cycle;
    b.send(readOf(22, 2, false), effective);
    const PlaneGroup* first = b.group(20);
    const PlaneGroup* next = b.group(22);
    char name[96];
    std::snprintf(name, sizeof name, "gap %u: a transfer %u cycles later joins, one %u cycles later starts a packet",
                  gap, effective, effective + 1);
    count.check(first && b.groupOf(21) == b.groupOf(20) && next && b.groupOf(22) != b.groupOf(20) &&
                    first->close == GroupClose::kGap && first->close_cycle == second + effective &&
                    first->closing_read == 0,
                name);
  }

  // Dropped requests and aborts are never members, and s_req_tlast on an abort ends the packet
  {
    Bench b(kIndependent);
    b.send(readOf(30, 0, false));
    Request bad = readOf(31, 1, false);
    bad.kind = kKindReserved;
    b.send(bad);
    b.send(readOf(30, 1, false));  // duplicate tag
    b.send(abortOf(77));           // not live
    b.send(readOf(32, 1, false));
    b.send(abortOf(30, true));
    const PlaneGroup* g = b.group(30);
    count.check(g && g->members.size() == 2 && b.groupOf(32) == b.groupOf(30) && g->close == GroupClose::kLast &&
                    g->closing_read == 0 && b.model.count[kCntDupTag] == 1 && b.model.plane_singles == 0,
                "a bad request, a duplicate, an abort and s_req_tlast on an abort join nothing");
    b.send(readOf(33, 2, true));
    count.check(b.groupOf(33) == -1 && b.model.plane_singles == 0, "the next read starts a packet of its own");
  }

  // A fifth read after four members, and a read bound to the other bank
  {
    Bench b(kIndependent);
    for (unsigned n = 0; n < 4; ++n) b.send(readOf(40 + n, n, false));
    b.send(readOf(44, 0, false, 3, 20, 1));
    b.send(readOf(45, 1, true, 3, 20, 1));
    count.check(b.groupOf(44) == -1 && b.groupOf(45) == -1 && b.model.plane_singles == 2,
                "reads after a group's fourth member are taken singly");
    b.send(readOf(50, 0, false));
    b.model.active_bank ^= 1;
    b.send(readOf(51, 1, true));
    count.check(b.groupOf(51) == -1 && b.model.plane_singles == 3, "a read bound to the other bank is taken singly");
  }

  // 128 slots: groups held open by live members, then one packet more
  {
    Bench b(kIndependent);
    for (unsigned n = 0; n < kGroupSlots; ++n) {
      b.send(readOf(n, 0, false, n % 128));
      b.wait(20);  // closed by its gap, its member still live
    }
    unsigned sure = 0;
    unsigned most = 0;
    b.model.slotsHeld(b.cycle, sure, most);
    count.check(sure == kGroupSlots, "128 closed groups with live members hold every slot");
    b.send(readOf(200, 1, false, 5));
    b.send(readOf(201, 2, true, 5));
    count.check(b.groupOf(200) == -1 && b.groupOf(201) == -1 && b.model.plane_singles == 2,
                "with every slot held the first read of a packet and the rest are taken singly");
    count.check(b.model.planeConfigRefused(b.cycle) == 1, "a PLANE_CFG write is refused while contexts are live");
    // A member's abort before its group's first op frees the slot once it completes
    b.send(abortOf(0, true));
    b.complete(0, kAborted);
    b.model.slotsHeld(b.cycle, sure, most);
    const bool returning = sure == kGroupSlots - 1;
    b.wait(unsigned(kSlotReturn));
    b.model.slotsHeld(b.cycle, sure, most);
    count.check(returning && sure == kGroupSlots - 1 && most == kGroupSlots - 1,
                "the slot of a group whose member left returns after the free list's delay");
    b.send(readOf(202, 1, false, 6));
    count.check(b.groupOf(202) >= 0, "a freed slot opens the next packet's group");
  }

  // The order of a group step
  {
    Bench b(kIndependent);
    for (unsigned n = 0; n < 3; ++n) b.send(readOf(60 + n, n, n == 2));
    const uint64_t closing = b.cycle;
    b.wait(4);
    std::string why;
    for (unsigned tag : {60u, 62u}) why += b.op(tag, kOpSetOffsets);
    why += b.op(60, kOpPlaneRead);
    why += b.op(61, kOpPlaneRead);
    why += b.op(62, kOpRead);
    for (unsigned tag : {60u, 61u, 62u}) why += b.op(tag, kOpDataOut);
    if (!why.empty()) std::printf("  %s\n", why.c_str());
    count.check(why.empty(), "SET_OFFSETS, PLANE_READs, READ and DATA_OUTs in the order of arrival");
    const GroupRecord record = recordOf(*b.group(60));
    count.check(record.closing_read == closing && record.first_op && record.first_op_cycle == closing + 5 &&
                    record.operation == 3 && !record.all_hit,
                "the group's record holds its closing read and its first op for the packet latency");
    for (unsigned tag : {60u, 61u, 62u}) b.model.onGroupStatus(tag, kOpDataOut, true, ++b.cycle);
    b.wait(unsigned(kSlotReturn) + 1);
    unsigned sure = 0;
    unsigned most = 0;
    b.model.slotsHeld(b.cycle, sure, most);
    count.check(most == 0 && b.model.group_log.size() == 1 && b.model.group_log.back().operation == 3,
                "the group is freed after the status of its last DATA_OUT");
  }
  {
    Bench b(kIndependent);
    for (unsigned n = 0; n < 3; ++n) b.send(readOf(70 + n, n, false));
    const bool in_order = b.op(70, kOpSetOffsets).empty() && b.op(72, kOpSetOffsets).empty();
    count.check(in_order && !b.op(71, kOpSetOffsets).empty(), "a SET_OFFSETS out of the order of arrival fails");
    count.check(!b.op(70, kOpPlaneRead).empty(), "a PLANE_READ before the group closed fails");
  }
  {
    Bench b(kIndependent);
    for (unsigned n = 0; n < 3; ++n) b.send(readOf(80 + n, n, n == 2));
    b.op(80, kOpPlaneRead);
    count.check(!b.op(82, kOpRead).empty(), "a READ that leaves a member out of the operation fails");
  }
  {
    Bench b(kIndependent);
    for (unsigned n = 0; n < 2; ++n) b.send(readOf(90 + n, n, n == 1));
    b.op(90, kOpPlaneRead);
    b.op(91, kOpRead);
    count.check(!b.op(91, kOpDataOut).empty(), "DATA_OUTs out of the operation's order fail");
  }

  // Aborts before and after the group's first op
  {
    Bench b(kIndependent);
    for (unsigned n = 0; n < 3; ++n) b.send(readOf(100 + n, n, n == 2));
    b.send(abortOf(101));
    std::string why = b.op(100, kOpPlaneRead);
    why += b.op(102, kOpRead);
    if (!why.empty()) std::printf("  %s\n", why.c_str());
    b.complete(101, kAborted);
    count.check(why.empty() && noErrors(b), "a member aborted before the first op may leave its group");
  }
  {
    Bench b(kIndependent);
    for (unsigned n = 0; n < 3; ++n) b.send(readOf(110 + n, n, n == 2));
    b.op(110, kOpSetOffsets);
    b.send(abortOf(111));
    b.complete(111, kAborted);
    count.check(!b.model.group_errors.empty(), "a member aborted after the first op may not leave before its DATA_OUT");
    b.model.group_errors.clear();
  }
  {
    Bench b(kIndependent);
    b.send(readOf(115, 0, true));
    count.check(!b.op(115, kOpPlaneRead).empty(), "a PLANE_READ of a single read fails");
  }

  // A die-invalidate taints the members whose DATA_OUT status has not returned OK
  {
    Bench b(kIndependent);
    for (unsigned n = 0; n < 3; ++n) b.send(readOf(130 + n, n, n == 2));
    b.op(130, kOpPlaneRead);
    b.op(131, kOpPlaneRead);
    b.op(132, kOpRead);
    b.op(130, kOpDataOut);
    b.model.onGroupStatus(130, kOpDataOut, true, ++b.cycle);
    b.op(131, kOpDataOut);
    const auto tainted = b.model.taintGroups(3, false);
    count.check(tainted.size() == 2 && tainted[0].first == 131 && tainted[0].second && tainted[1].first == 132,
                "a die-invalidate taints the members after the last DATA_OUT status that returned OK");
    count.check(b.op(132, kOpSetOffsets).empty() && b.op(132, kOpRead).empty(),
                "a tainted member repeats its read as a single read");
    for (unsigned n = 0; n < 2; ++n) b.send(readOf(140 + n, n, n == 1, 9));
    count.check(b.model.taintGroups(9, false).empty() && !b.group(140)->loose && b.model.taintGroups(9, true).empty() &&
                    b.group(140)->loose,
                "a group that has sent no op is met only when no op is outstanding on its die");
  }

  // An op error ends the step of every member whose DATA_OUT status has not returned OK
  {
    Bench b(0xff01);
    for (unsigned n = 0; n < 3; ++n) b.send(readOf(120 + n, n, false));
    b.wait(40);
    b.send(readOf(123, 3, true));
    b.op(120, kOpSetOffsets);
    b.model.onGroupStatus(120, kOpSetOffsets, false, b.cycle + 2);
    count.check(b.model.job(120)->op_error && b.model.job(121)->op_error && b.model.job(122)->op_error,
                "an op error marks the members that joined before it");
    count.check(!b.model.job(123)->op_error && b.model.job(123)->op_error_open,
                "a member that joined just before the failed status may complete either way");
  }
  return count.finish();
}
