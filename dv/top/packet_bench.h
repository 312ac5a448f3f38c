#pragma once

#include <algorithm>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "../harness/soft_bench.h"
#include "top_tests.h"

namespace rrm_dv {

namespace plane {

// REGISTERS, OPS AND COUNTERS
constexpr unsigned kMembers = 4;  // members of a group at most

inline uint32_t planeCfg(bool independent, unsigned gap) {
  return (independent ? reg::kPlaneIndependent : 0u) | ((gap & 0xffu) << reg::kPlaneGapLsb);
}

inline uint16_t counterAddress(unsigned n) { return uint16_t(reg::kCounterBase + 4 * n); }

inline const char* opName(unsigned type) {
  static const char* names[8] = {"SET_OFFSETS", "READ", "SENSE", "DATA_OUT", "RESTORE", "PLANE_READ", "type 6",
                                 "type 7"};
  return names[type & 7];
}

// Time runs at 32 cycles per microsecond, as in the other directed tests
inline EnvOptions planeOptions(uint64_t seed) {
  EnvOptions o = baseOptions(seed);
  o.req_gap = 0;
  o.plane_template = true;
  return o;
}

inline Request planeRead(unsigned tag, unsigned die, unsigned plane, unsigned block, unsigned wordline,
                         unsigned page_type, bool last = true, unsigned mask = 0xf, bool host = true,
                         unsigned budget = 0) {
  Request r = readRequest(tag, die, (block & ~3u) | (plane & 3u), wordline, page_type, mask, host, budget);
  r.plane = plane;
  r.last = last;
  return r;
}

// Block b lies in plane b mod 4, so a stripe is the four blocks 4s to 4s + 3 of a die
inline unsigned stripeBlock(unsigned stripe, unsigned plane) { return 4 * stripe + plane; }

// One transfer on s_req as the harness took it
struct Transfer {
  uint64_t cycle = 0;
  uint64_t usec = 0;
  Request request;
  bool accepted = false;  // a read that allocated its context
  unsigned bank = 0;
  int group = -1;         // group it opened or joined
  bool counted = false;   // taken singly and counted in COUNTER 28
};

// A group as the interface forms it from the transfers
struct Group {
  unsigned die = 0;
  unsigned wordline = 0;
  unsigned page_type = 0;
  bool host = true;
  unsigned bank = 0;
  std::vector<unsigned> members;   // tags in order of arrival
  std::vector<unsigned> planes;
  std::vector<size_t> transfers;   // their transfers
  uint64_t opened = 0;
  uint64_t closed = 0;             // cycle after which the group takes no member
  bool open = true;
  bool by_gap = false;
  // filled in by the check
  std::vector<bool> left;          // left before the pick
  bool walked = false;
  bool complete = false;
  bool plane_op = false;           // its READ followed a PLANE_READ
  uint64_t first_op = 0;
  uint64_t first_read = 0;         // first PLANE_READ, or the READ of a group of one
};

// PACKET BENCH
// The bench offers every request through its own queue, so it knows the cycle of each
// handshake. It forms the packets and groups from the interface's rules, independently of
// the reference model, and checks the group steps on m_op and counters 27 and 28 against
// them.
class Bench {
 public:
  explicit Bench(TopEnv& environment) : env(environment) {}

  TopEnv& env;
  bool independent = false;
  unsigned gap = 16;
  bool faults_possible = false;  // group steps may end early
  std::vector<Transfer> transfers;
  std::vector<Group> groups;
  uint64_t singles = 0;          // COUNTER 28 since the last clear
  uint64_t plane_ops = 0;        // COUNTER 27 since the last clear, from the check
  size_t checked_groups = 0;
  std::function<bool()> slot_free;  // whether a group slot is free, when a test knows better
  std::vector<uint64_t> op_usec;     // microsecond of each op on m_op that the bench ticked through, 0 if not
  std::vector<uint64_t> cpl_usec;    // the same for each completion
  uint64_t void_before = 0;          // jobs taken before the last reset never complete

  // TRAFFIC
  void send(const Request& r) {
    env.send(r);
    queue_.push_back(r);
  }
  void packet(std::vector<Request> reads) {
    for (size_t i = 0; i < reads.size(); ++i) {
      reads[i].last = i + 1 == reads.size();
      send(reads[i]);
    }
  }
  void tick() {
    const uint64_t usec = env.usec();
    env.tick();
    while (op_usec.size() + 1 < env.ops.size()) op_usec.push_back(0);
    if (op_usec.size() < env.ops.size()) op_usec.push_back(usec);
    while (cpl_usec.size() + 1 < env.completions.size()) cpl_usec.push_back(0);
    if (cpl_usec.size() < env.completions.size()) cpl_usec.push_back(usec);
    noteHandshake(usec);
  }
  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) tick();
  }
  bool runUntil(const std::function<bool()>& done, uint64_t max_cycles, const char* what) {
    for (uint64_t i = 0; i < max_cycles; ++i) {
      if (done()) return true;
      tick();
    }
    if (done()) return true;
    env.error(std::string("watchdog: ") + what + " not reached");
    return false;
  }
  // Every queued request taken
  bool flush(uint64_t max_cycles = 200000) {
    return runUntil([this] { return queue_.empty(); }, max_cycles, "every request taken");
  }
  bool drain(uint64_t max_cycles = 3000000) {
    bool ok = flush();
    ok &= env.drain(max_cycles);
    return ok;
  }
  uint64_t lastHandshake() const { return transfers.empty() ? 0 : transfers.back().cycle; }

  // RESET
  void reset(unsigned cycles = 8) {
    queue_.clear();
    endPacket(env.cycle(), false);
    packet_ = PacketState();
    void_before = env.cycle();
    independent = false;
    gap = 16;
    singles = 0;
    plane_ops = 0;
    env.resetDut(cycles);
  }

  // FIRMWARE
  bool bringUp(bool plane_independent = true, unsigned plane_gap = 16) {
    reset(8);
    if (!env.waitReady()) return false;
    if (!env.loadFirmware()) return false;
    env.apbWrite(soft_reg::kValleyCfg, 0x023);
    env.apbDrain();
    return writeConfig(plane_independent, plane_gap, true);
  }

  // A PLANE_CFG write, checked against the expected answer. The bench's own view changes
  // only when the write is taken.
  bool writeConfig(bool plane_independent, unsigned plane_gap, bool expect_taken) {
    bool refused = true;
    bool done = false;
    const uint32_t value = planeCfg(plane_independent, plane_gap);
    env.writePlaneConfig(value, [&](bool slverr) {
      refused = slverr;
      done = true;
      if (!slverr) {
        independent = plane_independent;
        gap = plane_gap;
      }
    });
    runUntil([&] { return done; }, 100000, "PLANE_CFG write");
    if (refused == expect_taken) {
      env.error(std::string("PLANE_CFG write of ") + hexText(value) + (refused ? " refused" : " taken") +
                (expect_taken ? ", expected it taken" : ", expected PSLVERR"));
      return false;
    }
    return true;
  }

  uint32_t readCounter(unsigned n) {
    flush();
    return env.readRegister(counterAddress(n));
  }

  void clearPlaneCounters() {
    flush();
    env.apbWrite(counterAddress(kCntPlaneOps), 0);
    env.apbWrite(counterAddress(kCntPlaneSingle), 0);
    env.apbDrain();
    singles = 0;
    plane_ops = 0;
  }

  // GROUPS
  int groupOf(unsigned tag) const {
    for (size_t i = transfers.size(); i-- > 0;) {
      if (transfers[i].accepted && transfers[i].request.tag == tag) return transfers[i].group;
    }
    return -1;
  }
  const Transfer* transferOf(unsigned tag) const {
    for (size_t i = transfers.size(); i-- > 0;) {
      if (transfers[i].accepted && transfers[i].request.tag == tag) return &transfers[i];
    }
    return nullptr;
  }

  // The packet ends after `gap` cycles without a transfer
  void closeByGap() {
    const uint64_t gap_cycles = std::max(1u, gap);
    if (packet_.open && env.cycle() > packet_.last + gap_cycles) endPacket(packet_.last + gap_cycles, true);
  }

  unsigned heldSlots() const {
    unsigned held = 0;
    for (size_t n = checked_groups; n < groups.size(); ++n) {
      const Group& g = groups[n];
      if (g.opened < void_before) continue;
      bool live = g.open;
      for (size_t i = 0; i < g.members.size() && !live; ++i) live = jobInstanceLive(g.transfers[i]);
      held += live ? 1 : 0;
    }
    return held;
  }

  // Checks every group formed since the last check, once all their members completed.
  // Returns false when a group step on m_op differs from the rules.
  bool checkGroups() {
    closeByGap();
    bool ok = true;
    for (; checked_groups < groups.size(); ++checked_groups) {
      Group& g = groups[checked_groups];
      if (g.opened < void_before) continue;
      if (g.open) break;
      bool live = false;
      for (size_t i = 0; i < g.members.size(); ++i) live |= jobInstanceLive(g.transfers[i]);
      if (live) break;
      ok &= walkGroup(g);
    }
    ok &= checkSingles();
    return ok;
  }

  // Counters 27 and 28 against the bench
  bool checkPlaneCounters() {
    const uint32_t ops = readCounter(kCntPlaneOps);
    const uint32_t taken = readCounter(kCntPlaneSingle);
    bool ok = true;
    if (ops != plane_ops) {
      env.error("COUNTER 27 reads " + std::to_string(ops) + ", expected " + std::to_string(plane_ops) +
                " multi-plane operations");
      ok = false;
    }
    if (taken != singles) {
      env.error("COUNTER 28 reads " + std::to_string(taken) + ", expected " + std::to_string(singles) +
                " reads of packets taken singly");
      ok = false;
    }
    return ok;
  }

  TestResult finish(bool scenario, const std::string& note, uint64_t drain_cycles = 3000000) {
    drain(drain_cycles);
    env.checkCounters();
    checkGroups();
    if (checked_groups != groups.size()) env.error("groups left unchecked after the drain");
    checkPlaneCounters();
    TestResult result;
    result.cycles = env.cycle();
    result.pass = env.errors() == 0 && scenario;
    std::ostringstream text;
    text << env.completions.size() << " completions, " << groups.size() << " groups, " << plane_ops
         << " multi-plane reads, " << singles << " reads taken singly";
    if (!note.empty()) text << ", " << note;
    if (!scenario) text << ", scenario not reached";
    if (env.errors()) text << ", " << env.errors() << " errors";
    result.note = text.str();
    return result;
  }

  // Ops of one job instance, in order
  std::vector<const OpRecord*> jobOps(size_t transfer_index) const {
    indexRecords();
    std::vector<const OpRecord*> list;
    const Transfer& t = transfers[transfer_index];
    const uint64_t end = completionCycleOf(transfer_index);
    auto found = ops_by_ctx_.find(t.request.tag);
    if (found == ops_by_ctx_.end()) return list;
    for (size_t i : found->second) {
      const OpRecord& op = env.ops[i];
      if (op.cycle > t.cycle && op.cycle <= end) list.push_back(&op);
    }
    return list;
  }

  // Completion cycle of a job instance, the reset after it, or the end of time while it is live
  uint64_t completionCycleOf(size_t transfer_index) const {
    const size_t i = completionIndex(transfer_index);
    if (i < env.completions.size()) return env.completion_cycles[i];
    return transfers[transfer_index].cycle < void_before ? void_before : ~0ULL;
  }
  const Completion* completionOfTransfer(size_t transfer_index) const {
    const size_t i = completionIndex(transfer_index);
    return i < env.completions.size() ? &env.completions[i] : nullptr;
  }
  size_t completionIndex(size_t transfer_index) const {
    indexRecords();
    const Transfer& t = transfers[transfer_index];
    auto found = completions_by_tag_.find(t.request.tag);
    if (found != completions_by_tag_.end()) {
      for (size_t i : found->second) {
        if (env.completion_cycles[i] > t.cycle) return i;
      }
    }
    return env.completions.size();
  }
  size_t indexOf(const Transfer* t) const { return size_t(t - transfers.data()); }
  const Completion* completionOfTag(unsigned tag) const {
    const Transfer* t = transferOf(tag);
    return t ? completionOfTransfer(indexOf(t)) : nullptr;
  }
  bool jobInstanceLive(size_t transfer_index) const { return completionCycleOf(transfer_index) == ~0ULL; }

  static std::string hexText(uint64_t value) {
    char text[24];
    std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
    return text;
  }

 private:
  struct PacketState {
    bool open = false;
    uint64_t last = 0;
    bool any_accepted = false;
    int group = -1;
  };

  void noteHandshake(uint64_t usec) {
    if (queue_.size() <= env.pendingRequests()) return;
    if (queue_.size() > env.pendingRequests() + 1) {
      env.error("test bug: requests were taken while the bench was not ticking");
      while (queue_.size() > env.pendingRequests() + 1) queue_.pop_front();
    }
    Transfer t;
    t.cycle = env.cycle() - 1;
    t.usec = usec;
    t.request = queue_.front();
    queue_.pop_front();
    auto accepted = env.accept_cycle.find(t.request.tag);
    t.accepted = t.request.kind == kKindRead && accepted != env.accept_cycle.end() && accepted->second == t.cycle;
    if (t.accepted) {
      const JobModel* j = env.model.job(t.request.tag);
      t.bank = j ? j->bank : 0;
    }
    transfers.push_back(t);
    classify(transfers.size() - 1);
  }

  void endPacket(uint64_t cycle, bool by_gap) {
    if (packet_.group >= 0 && groups[size_t(packet_.group)].open) {
      Group& g = groups[size_t(packet_.group)];
      g.open = false;
      g.closed = cycle;
      g.by_gap = by_gap;
    }
    packet_ = PacketState();
  }

  bool fits(const Group& g, const Request& r, unsigned bank) const {
    return g.open && r.die == g.die && r.wordline == g.wordline && r.page_type == g.page_type &&
           r.host == g.host && bank == g.bank &&
           std::find(g.planes.begin(), g.planes.end(), r.plane) == g.planes.end();
  }

  void join(Group& g, size_t index) {
    Transfer& t = transfers[index];
    g.members.push_back(t.request.tag);
    g.planes.push_back(t.request.plane);
    g.transfers.push_back(index);
    if (g.members.size() == kMembers) {
      g.open = false;
      g.closed = t.cycle;
    }
  }

  void classify(size_t index) {
    Transfer& t = transfers[index];
    const Request& r = t.request;
    const uint64_t gap_cycles = std::max(1u, gap);
    if (packet_.open && t.cycle > packet_.last + gap_cycles) endPacket(packet_.last + gap_cycles, true);
    packet_.open = true;
    packet_.last = t.cycle;
    if (!independent) {
      packet_ = PacketState();
      return;
    }
    if (t.accepted) {
      if (!packet_.any_accepted) {
        packet_.any_accepted = true;
        const bool free = slot_free ? slot_free() : heldSlots() < kGroupSlots;
        if (!r.last && free) {
          Group g;
          g.die = r.die;
          g.wordline = r.wordline;
          g.page_type = r.page_type;
          g.host = r.host;
          g.bank = t.bank;
          g.opened = t.cycle;
          groups.push_back(g);
          packet_.group = int(groups.size() - 1);
          t.group = packet_.group;
          join(groups.back(), index);
        } else if (!r.last) {
          t.counted = true;
          ++singles;
        }
      } else if (packet_.group >= 0 && fits(groups[size_t(packet_.group)], r, t.bank)) {
        t.group = packet_.group;
        join(groups[size_t(packet_.group)], index);
      } else {
        t.counted = true;
        ++singles;
      }
    }
    if (r.last) endPacket(t.cycle, false);
  }

  // The group step on the die: SET_OFFSETS for members in order, a PLANE_READ for each
  // member but the last, a READ for the last, then a DATA_OUT for each in the same order.
  bool walkGroup(Group& g) {
    g.walked = true;
    g.left.assign(g.members.size(), false);
    std::vector<size_t> present;
    std::vector<std::vector<const OpRecord*>> member_ops(g.members.size());
    for (size_t i = 0; i < g.members.size(); ++i) {
      member_ops[i] = jobOps(g.transfers[i]);
      const Completion* c = completionOfTransfer(g.transfers[i]);
      const bool stopped = c && (c->status == kAborted || c->status == kDeadline);
      g.left[i] = stopped && member_ops[i].empty();
      if (!g.left[i]) present.push_back(i);
    }
    if (present.empty()) return true;

    // the die's ops from the first op of a present member
    std::vector<const OpRecord*> die_ops;
    size_t start = ~size_t(0);
    for (const OpRecord& op : env.ops) {
      if (op.header.die != g.die) continue;
      if (start == ~size_t(0)) {
        for (size_t i : present) {
          if (!member_ops[i].empty() && member_ops[i].front() == &op) start = 0;
        }
        if (start == ~size_t(0)) continue;
      }
      die_ops.push_back(&op);
    }
    if (die_ops.empty()) {
      if (!faults_possible) {
        env.error("group of tags " + memberText(g) + " on die " + std::to_string(g.die) + " sent no op");
        return false;
      }
      return true;
    }
    g.first_op = die_ops.front()->cycle;

    auto member_index = [&](const OpRecord* op) -> int {
      for (size_t k = 0; k < present.size(); ++k) {
        const size_t i = present[k];
        if (op->header.ctx != g.members[i]) continue;
        if (std::find(member_ops[i].begin(), member_ops[i].end(), op) != member_ops[i].end()) return int(k);
      }
      return -1;
    };

    const size_t members = present.size();
    size_t pos = 0;
    int last_set = -1;
    std::string why;
    // SET_OFFSETS in order of arrival, at most one per member
    while (pos < die_ops.size() && die_ops[pos]->header.type == kOpSetOffsets) {
      const int k = member_index(die_ops[pos]);
      if (k < 0 || k <= last_set) break;
      last_set = k;
      ++pos;
    }
    // PLANE_READ for all but the last, READ for the last
    size_t reads = 0;
    for (; reads < members && pos < die_ops.size(); ++reads, ++pos) {
      const OpRecord* op = die_ops[pos];
      const unsigned wanted = reads + 1 < members ? kOpPlaneRead : unsigned(kOpRead);
      if (member_index(op) != int(reads) || op->header.type != wanted) {
        why = "expected " + std::string(opName(wanted)) + " of tag " + std::to_string(g.members[present[reads]]) +
              ", saw " + opName(op->header.type) + " of context " + std::to_string(op->header.ctx);
        break;
      }
      if (reads == 0) g.first_read = op->cycle;
      if (op->cycle <= g.closed) {
        why = std::string(opName(op->header.type)) + " at cycle " + std::to_string(op->cycle) +
              " before the group closed at " + std::to_string(g.closed);
        break;
      }
    }
    if (why.empty() && reads == members) {
      g.plane_op = members > 1;
      if (members > 1) ++plane_ops;
    }
    // DATA_OUT in the same order
    size_t outs = 0;
    if (why.empty() && reads == members) {
      for (; outs < members && pos < die_ops.size(); ++outs, ++pos) {
        const OpRecord* op = die_ops[pos];
        if (member_index(op) != int(outs) || op->header.type != kOpDataOut) {
          why = "expected DATA_OUT of tag " + std::to_string(g.members[present[outs]]) + ", saw " +
                opName(op->header.type) + " of context " + std::to_string(op->header.ctx);
          break;
        }
      }
    }
    g.complete = why.empty() && reads == members && outs == members;
    if (why.empty() && !g.complete) why = "the step ended after " + std::to_string(pos) + " ops";

    // every op of a present member carries the plane of its request
    for (size_t i : present) {
      for (const OpRecord* op : member_ops[i]) {
        if (op->header.plane != g.planes[i]) {
          env.error("op " + std::string(opName(op->header.type)) + " of tag " + std::to_string(g.members[i]) +
                    " carries plane " + std::to_string(op->header.plane) + ", its request plane " +
                    std::to_string(g.planes[i]));
          break;
        }
      }
    }
    if (!g.complete && !faults_possible) {
      env.error("group of tags " + memberText(g) + " on die " + std::to_string(g.die) + ": " + why);
      return false;
    }
    return true;
  }

  // A read taken singly never sends a PLANE_READ
  bool checkSingles() {
    bool ok = true;
    for (; checked_singles_ < transfers.size(); ++checked_singles_) {
      const Transfer& t = transfers[checked_singles_];
      if (!t.accepted || t.cycle < void_before) continue;
      if (jobInstanceLive(checked_singles_)) break;
      const std::vector<const OpRecord*> list = jobOps(checked_singles_);
      for (const OpRecord* op : list) {
        if (op->header.plane != t.request.plane) {
          env.error("op " + std::string(opName(op->header.type)) + " of tag " + std::to_string(t.request.tag) +
                    " carries plane " + std::to_string(op->header.plane) + ", its request plane " +
                    std::to_string(t.request.plane));
          ok = false;
          break;
        }
      }
      if (t.group >= 0) continue;
      for (const OpRecord* op : list) {
        if (op->header.type == kOpPlaneRead) {
          env.error("tag " + std::to_string(t.request.tag) + ", taken singly, sent a PLANE_READ");
          ok = false;
          break;
        }
      }
    }
    return ok;
  }

  static std::string memberText(const Group& g) {
    std::string text;
    for (size_t i = 0; i < g.members.size(); ++i) {
      text += (i ? "," : "") + std::to_string(g.members[i]) + "/p" + std::to_string(g.planes[i]);
    }
    return text;
  }

  void indexRecords() const {
    for (; indexed_ops_ < env.ops.size(); ++indexed_ops_) ops_by_ctx_[env.ops[indexed_ops_].header.ctx].push_back(indexed_ops_);
    for (; indexed_completions_ < env.completions.size(); ++indexed_completions_) {
      completions_by_tag_[env.completions[indexed_completions_].tag].push_back(indexed_completions_);
    }
  }

  mutable std::map<unsigned, std::vector<size_t>> ops_by_ctx_;
  mutable std::map<unsigned, std::vector<size_t>> completions_by_tag_;
  mutable size_t indexed_ops_ = 0;
  mutable size_t indexed_completions_ = 0;
  std::deque<Request> queue_;
  PacketState packet_;
  size_t checked_singles_ = 0;
};

// ORDER OF OPS
// Index in env.ops of the first op of a context of a type at or after a position
inline size_t findOp(const TopEnv& env, unsigned ctx, unsigned type, size_t from = 0) {
  for (size_t i = from; i < env.ops.size(); ++i) {
    if (env.ops[i].header.ctx == ctx && env.ops[i].header.type == type) return i;
  }
  return env.ops.size();
}

inline unsigned countOps(const TopEnv& env, unsigned type, size_t from = 0) {
  unsigned n = 0;
  for (size_t i = from; i < env.ops.size(); ++i) n += env.ops[i].header.type == type ? 1 : 0;
  return n;
}

}  // namespace plane

}  // namespace rrm_dv
