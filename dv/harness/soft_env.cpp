#include <algorithm>
#include <cmath>
#include <cstdio>

#include "Vrrm_top.h"
#include "top_env.h"

namespace rrm_dv {

namespace {

int16_t wrap16(uint64_t value) { return int16_t(uint16_t(value)); }

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

std::string setText(LlrSet set) {
  std::string text;
  for (int v = -8; v <= 7; ++v) {
    if (!((set >> (v + 8)) & 1)) continue;
    text += (text.empty() ? "" : " ") + std::to_string(v);
  }
  return text.empty() ? "nothing" : text;
}

unsigned lowestBit(unsigned mask) {
  unsigned bit = 0;
  while (mask && !((mask >> bit) & 1)) ++bit;
  return bit;
}

unsigned bitCount(unsigned mask) {
  unsigned n = 0;
  for (; mask; mask &= mask - 1) ++n;
  return n;
}

unsigned highestBit(unsigned mask) {
  unsigned bit = 0;
  while (mask >> (bit + 1)) ++bit;
  return bit;
}

std::string countText(unsigned mask) {
  std::string text;
  for (unsigned n = 0; n < 8; ++n) {
    if ((mask >> n) & 1) text += (text.empty() ? "" : " ") + std::to_string(n);
  }
  return text.empty() ? "none" : text;
}

const Ladder* endedLadder(const JobModel& job) {
  for (const Ladder& l : job.ladders) {
    if (l.terminal && l.status == kUncorrectable) return &l;
  }
  return nullptr;
}

}  // namespace

// FIRMWARE
void TopEnv::writeLlrTable(unsigned page_type, const std::array<int, kLlrBins>& table) {
  for (unsigned b = 0; b < kLlrBins; ++b) {
    apbWrite(uint16_t(soft_reg::kLlr + (page_type * kLlrBins + b) * 4), uint32_t(table[b]) & 0xf,
             [this](bool slverr) {
               if (slverr && strict_soft_tables) error("LLR table write refused");
             });
  }
}

void TopEnv::loadSoftFirmware() {
  auto refused = [this](bool slverr) {
    if (slverr && strict_soft_tables) error("soft, XOR or health table write refused");
  };
  apbWrite(soft_reg::kHealth, 0, refused);
  if (!soft_built && !xor_built) return;
  apbWrite(soft_reg::kSoftCfg, soft_reg::kSoftCfgReset, refused);
  const std::vector<int> deltas = senseDeltas(5);
  for (unsigned s = 0; s < kSenseDeltas; ++s) {
    apbWrite(uint16_t(soft_reg::kSenseDelta + 4 * s), uint32_t(deltas[s]) & 0x7f, refused);
  }
  // The table of a fresh block at the default offsets
  for (unsigned pt = 0; pt < kPageTypes; ++pt) {
    QlcAddress reference;
    reference.die = 127;
    reference.block = 16383;
    reference.page_type = pt;
    writeLlrTable(pt, llrTable(channel, reference, LevelOffsets{}, 5));
  }
  for (unsigned d = 0; d < 128; ++d) apbWrite(uint16_t(soft_reg::kDieGroup + 4 * d), 0, refused);
  apbWrite(soft_reg::kScratchLo, 0x40000000u, refused);
  apbWrite(soft_reg::kScratchHi, 0, refused);
}

void TopEnv::writeStripe(unsigned group, const std::vector<unsigned>& dies) {
  auto refused = [this](bool slverr) {
    if (slverr) error("stripe table write refused");
  };
  for (unsigned m = 0; m < kGroupMembers; ++m) {
    const uint32_t entry = m < dies.size() ? (dies[m] & 0x7f) | 0x100 : 0;
    apbWrite(uint16_t(soft_reg::kGroupMember + group * 0x40 + m * 4), entry, refused);
  }
  for (unsigned d : dies) apbWrite(uint16_t(soft_reg::kDieGroup + 4 * d), (group & 0xf) | 0x100, refused);
  stripes.setStripe(dies);
}

// A packet for a slot the test knows to be free or of another generation
void TopEnv::injectSensePacket(unsigned slot, unsigned slot_gen, unsigned step, unsigned sense) {
  SensePacket p;
  p.user = uint16_t((slot & 7) | ((slot_gen & 15) << 3) | ((step & 0x3f) << 7) | ((sense & 7) << 13));
  p.counted = false;
  p.beats = options.dut_codeword_bits / 256;
  p.bits.assign(channel.codewordWords(), 0x5555aaaa5555aaaaULL);
  sense_queue_.push_back(p);
  ++extra_count[kCntStaleSense];
}

void TopEnv::injectSoftReport(const DecodeReport& report) {
  Report r;
  r.report = report;
  r.decode_class = kClassFail;
  r.deadline = (usec_raw_ + 1000) & 0xffff;
  r.due = 0;
  soft_reports_.push_back(r);
}

// Whether the job's slots may have been released by now
bool TopEnv::releaseOpen(const JobModel& job, const SoftTail& tail) const {
  const bool timer = tail.data_out_deadline >= 0 && wrap16(usec_raw_ - uint64_t(tail.data_out_deadline) - 2) >= 0;
  return job.abort_seen || job.op_fault || job.die_fault || usec_ > job.deadline_usec || timer ||
         tail.stop != SoftStop::kNone || tail.taint_pending;
}

// A write is logged at its APB access and acts a cycle later, so the value that a write
// at `from` replaces still counts.
unsigned TopEnv::sensesInForce(uint64_t from, uint64_t to) const {
  unsigned mask = 0;
  for (size_t i = 0; i < senses_log.size() && senses_log[i].first <= to; ++i) {
    const bool replaced = i + 1 < senses_log.size() && senses_log[i + 1].first < from;
    if (!replaced) mask |= 1u << senses_log[i].second;
  }
  return mask;
}

// A slot is read out after its last sense, so by then the step has issued every SENSE
void TopEnv::fixStepSenses(SoftTail& t, const std::string& who) {
  if (!t.senses_granted) t.senses_granted = t.senses;
  if (t.senses != t.senses_granted || !((t.senses_allowed >> t.senses) & 1)) {
    error(who + "soft step of " + std::to_string(t.senses) + " SENSEs, grant of " + std::to_string(t.senses_granted) +
          ", SOFT_CFG.senses from the ladder end to the first SENSE " + countText(t.senses_allowed));
  }
}

// Live jobs past their hard ladder with no SENSE yet, which may have asked for slots
unsigned TopEnv::softWaiting() const {
  unsigned n = 0;
  for (const auto& entry : model.jobs()) {
    auto it = soft.find(entry.first);
    const bool started =
        it != soft.end() && it->second.started && it->second.generation == entry.second.generation;
    n += !started && endedLadder(entry.second) ? 1 : 0;
  }
  return n;
}

unsigned TopEnv::slotsInUse() const {
  unsigned n = 0;
  for (int owner : slot_owner_) n += owner >= 0 ? 1 : 0;
  return n;
}

void TopEnv::checkSoftCounters() {
  const unsigned checked[] = {kCntStaleSense, kCntBadSense, kCntSoft, kCntXor};
  const char* names[] = {"STALE_SENSE", "BAD_SENSE", "SOFT", "XOR"};
  for (unsigned i = 0; i < 4; ++i) {
    const uint32_t value = readRegister(uint16_t(reg::kCounterBase + 4 * checked[i]));
    uint64_t open = 0;
    if (checked[i] == kCntStaleSense) open = stale_sense_open;
    if (checked[i] == kCntSoft) open = soft_reads_open + softWaiting();
    if (value < extra_count[checked[i]] || value > extra_count[checked[i]] + open) {
      error(std::string("counter ") + names[i] + " reads " + std::to_string(value) + ", model " +
            std::to_string(extra_count[checked[i]]) + (open ? " plus up to " + std::to_string(open) : ""));
    }
  }

  // REFINE_TIMEOUT is checked against a range because the harness cannot see the REFINE.
  // A refinement may have timed out only when it ended, or is still open, at least
  // refine_timeout us after its trusted pass. One that ended later may equally have
  // finished just in time, so the count may fall short of that number but never exceed it.
  uint64_t possible = refine_timeouts_possible;
  for (const auto& entry : soft) {
    if (entry.second.refine_open && refineMayHaveTimedOut(entry.second)) ++possible;
  }
  const uint32_t timeouts = readRegister(uint16_t(reg::kCounterBase + 4 * kCntRefineTimeout));
  if (timeouts > possible) {
    error("counter REFINE_TIMEOUT reads " + std::to_string(timeouts) + ", at most " + std::to_string(possible) +
          " of " + std::to_string(refine_log.size()) + " refinements can have timed out");
  }
}

// Member lookups count in their own two counters. A member seen on m_op is judged against
// the cache model when its page becomes known, and a member aborted before its first op
// is not seen at all.
void TopEnv::checkMemberLookups() {
  const uint32_t hits = readRegister(uint16_t(reg::kCounterBase + 4 * kCntMemberHit));
  const uint32_t misses = readRegister(uint16_t(reg::kCounterBase + 4 * kCntMemberMiss));
  const uint64_t unseen = 16 * extra_count[kCntXor];
  const uint64_t open = member_lookups_open + (member_allocations - member_lookups_judged);
  const uint64_t lookups = uint64_t(hits) + misses;
  if (hits < member_hits || hits > member_hits + open + unseen || lookups < member_allocations ||
      lookups > member_allocations + unseen) {
    error("member lookup counters HIT " + std::to_string(hits) + " MISS " + std::to_string(misses) + ", model " +
          std::to_string(member_hits) + " hits of " + std::to_string(member_allocations) + " members seen, " +
          std::to_string(open) + " open, up to " + std::to_string(unseen) + " unseen");
  }
}

QlcAddress TopEnv::jobAddress(const JobModel& job, unsigned codeword) const {
  QlcAddress a;
  a.die = job.request.die;
  a.plane = job.request.plane;
  a.block = job.request.block;
  a.wordline = job.request.wordline;
  a.page_type = job.request.page_type;
  a.codeword = codeword;
  return a;
}

void TopEnv::writeDecoded(const QlcAddress& address, uint64_t buffer) {
  const std::vector<uint8_t> bytes = stripes.codeword(address, dutBytes());
  axi.write(buffer, bytes.data(), bytes.size());
}

bool TopEnv::forcedFault(unsigned index, unsigned type, unsigned& fault, bool* send_data, unsigned* status_delay) {
  for (ForcedFault& f : forced_faults) {
    if (f.count == 0 || f.die != index || f.type != type) continue;
    --f.count;
    fault = f.fault;
    if (send_data) *send_data = f.send_data;
    if (status_delay) *status_delay = f.status_delay;
    return true;
  }
  return false;
}

// SOFT DIE STEPS, STOPS AND REPEATS
// The tail opens at the first op of the soft step on m_op, a SET_OFFSETS or a SENSE, and
// that op fixes the end of the span in which the grant took SOFT_CFG.senses.
SoftTail& TopEnv::beginSoftTail(unsigned ctx, JobModel& j, unsigned index) {
  const Ladder* ended = endedLadder(j);
  SoftTail& t = soft[ctx];
  t = SoftTail();
  t.generation = j.generation;
  t.bank = j.bank;
  t.started = true;
  t.failing = ended ? ended->failing : j.request.mask;
  t.offsets = last_read_.count(ctx) ? last_read_[ctx] : dies_[index].offsets[j.request.plane & 3];
  t.nonce = nonce_++;
  t.window_start = j.ladder_end_cycle ? j.ladder_end_cycle : j.accept_cycle;
  t.window_end = cycle_;
  t.senses_allowed = sensesInForce(t.window_start, t.window_end);
  t.senses_granted = bitCount(t.senses_allowed) == 1 ? lowestBit(t.senses_allowed) : 0;
  t.drain_span_max = model.drainSpan(usec_);
  t.die_steps = 1;
  ++extra_count[kCntSoft];
  return t;
}

void TopEnv::onSoftOp(const OpDescriptor& op, JobModel& j) {
  const OpHeader& h = op.header;
  const bool soft_type = h.type == kOpSetOffsets || h.type == kOpSense || (h.type == kOpDataOut && op.soft);
  if (!soft_type || !endedLadder(j)) return;
  auto it = soft.find(h.ctx);
  if (it == soft.end() || !it->second.started || it->second.generation != j.generation) {
    // while a lookup outcome is open, another ladder may still send hard SET_OFFSETS
    for (const Ladder& ladder : j.ladders) {
      if (!ladder.terminal && h.type == kOpSetOffsets) return;
    }
    beginSoftTail(h.ctx, j, h.die);
    it = soft.find(h.ctx);
  } else if (it->second.repeat_due) {
    // the step discarded by a die-invalidate runs again under new slots
    SoftTail& t = it->second;
    const std::string who = "tag " + std::to_string(h.ctx) + " ";
    if (h.type != kOpSetOffsets) {
      error(who + "repeats its soft step with op type " + std::to_string(h.type) +
            " first, expected a SET_OFFSETS because every level of the die is unknown");
    }
    checkDrained(h.ctx, t, "repeated its soft step");
    checkSoftQuiet(h.ctx, j.generation, "repeated its soft step");
    for (int slot : t.slot) {
      if (slot >= 0 && slot_owner_[size_t(slot)] == int(h.ctx)) slot_owner_[size_t(slot)] = -1;
    }
    t.senses = 0;
    t.step = -1;
    t.packets.fill(0);
    t.taken.fill(0);
    t.indices.fill(0);
    t.data_outs.fill(0);
    t.data_out_indices.fill(0);
    for (auto& b : t.bins) b.clear();
    t.slot.fill(-1);
    t.slot_gen.fill(-1);
    t.read_out = 0;
    t.soft_pass = 0;
    t.soft_reported = 0;
    t.soft_untrusted = false;
    t.bad_length = 0;
    t.data_out_deadline = -1;
    t.nonce = nonce_++;
    t.window_start = t.stop_cycle;
    t.window_end = cycle_;
    t.senses_allowed = sensesInForce(t.window_start, t.window_end);
    t.senses_granted = bitCount(t.senses_allowed) == 1 ? lowestBit(t.senses_allowed) : 0;
    t.drain_span_max = std::max(t.drain_span_max, model.drainSpan(usec_));
    t.stop = SoftStop::kNone;
    t.stop_drains = false;
    t.repeat_due = false;
    t.data_out_sent = false;
    t.timeout_cycle = 0;
    t.repeat_cycle = cycle_;
    ++t.die_steps;
    ++t.repeats;
    if (options.verbose) {
      std::printf("  tag %u repeats its soft step at %llu\n", h.ctx, static_cast<unsigned long long>(cycle_));
    }
  }
  if (h.type == kOpDataOut) it->second.data_out_sent = true;
}

// READOUT is raised once the last slot of the job has all its senses, bad packets included
bool TopEnv::readoutReached(const SoftTail& t) const {
  const unsigned senses = stepSenses(t);
  if (senses == 0 || t.failing == 0) return false;
  for (unsigned cw = 0; cw < 4; ++cw) {
    if (((t.failing >> cw) & 1) && t.taken[cw] < senses) return false;
  }
  return true;
}

// A matching status of an op of the job. A failure ends the soft die step, and so does the
// status of the op that a die-invalidate met.
void TopEnv::onSoftStatus(unsigned ctx, bool ok) {
  auto it = soft.find(ctx);
  const JobModel* j = model.job(ctx);
  if (it == soft.end() || !j || !it->second.started || it->second.generation != j->generation) return;
  SoftTail& t = it->second;
  if (t.stop != SoftStop::kNone) return;
  if (!ok) {
    stopSoftStep(ctx, t, SoftStop::kError, usec_);
  } else if (t.taint_pending) {
    stopSoftStep(ctx, t, SoftStop::kTaint, usec_);
  }
}

// Before READOUT the slots are released at once, and a drain follows where a DATA_OUT went
// out. After READOUT the step ends as any soft step does.
void TopEnv::stopSoftStep(unsigned ctx, SoftTail& t, SoftStop why, uint64_t usec) {
  const bool readout = readoutReached(t);
  t.stop = why;
  t.stop_cycle = cycle_;
  t.stop_usec = usec;
  t.stop_span = model.drainSpan(usec);
  t.stop_drains = t.data_out_sent && !readout;
  t.taint_pending = false;
  t.timeout_cycle = 0;
  if (!readout) {
    for (int slot : t.slot) {
      if (slot >= 0 && slot_owner_[size_t(slot)] == int(ctx)) slot_owner_[size_t(slot)] = -1;
    }
  }
  if (why == SoftStop::kTaint) {
    t.repeat_due = true;
    t.discarded_step = t.step;
  }
  if (options.verbose) {
    static const char* const kNames[] = {"none", "an op error", "an op timeout", "a die-invalidate"};
    std::printf("  tag %u soft die step ends on %s at %llu us%s%s\n", ctx, kNames[unsigned(why)],
                static_cast<unsigned long long>(usec), readout ? ", after READOUT" : "",
                t.stop_drains ? ", drain follows" : "");
  }
}

// An op that will time out ends the step when the block's timer fires
void TopEnv::tickSoft() {
  for (auto& entry : soft) {
    SoftTail& t = entry.second;
    if (t.timeout_cycle != 0 && cycle_ >= t.timeout_cycle && t.stop == SoftStop::kNone) {
      stopSoftStep(entry.first, t, SoftStop::kTimeout, t.timeout_usec);
    }
  }
}

// The drain is armed at the release plus the span plus 2 us and expires 2 us later
uint64_t TopEnv::drainEnd(const SoftTail& t) const {
  if (t.stop == SoftStop::kNone || !t.stop_drains) return 0;
  return t.stop_usec + t.stop_span + 4;
}

void TopEnv::checkDrained(unsigned ctx, const SoftTail& t, const std::string& what) {
  const uint64_t end = drainEnd(t);
  // one microsecond for the edge between the harness's count and the block's
  if (end != 0 && usec_ + 1 < end) {
    error("tag " + std::to_string(ctx) + " " + what + " at " + std::to_string(usec_) +
          " us, before the drain that its soft step owes ends at " + std::to_string(end) + " us (stop at " +
          std::to_string(t.stop_usec) + " us, drain span " + std::to_string(t.stop_span) + " us)");
  }
}

// SOFT DIE STEP
void TopEnv::onSense(unsigned index, const OpDescriptor& op, JobModel* j) {
  const OpHeader& h = op.header;
  if (!j) {
    error("SENSE for context " + std::to_string(h.ctx) + " that is not live");
    return;
  }
  auto found = soft.find(h.ctx);
  if (found == soft.end() || !found->second.started || found->second.generation != j->generation) {
    if (!endedLadder(*j)) {
      error("tag " + std::to_string(h.ctx) + ": SENSE before its hard ladder ended | model " +
            model.expectedDataOut(h.ctx));
    }
    beginSoftTail(h.ctx, *j, index);
  }
  SoftTail& t = soft[h.ctx];
  if (t.senses >= (t.senses_granted ? t.senses_granted : highestBit(t.senses_allowed))) {
    error("tag " + std::to_string(h.ctx) + ": SENSE " + std::to_string(t.senses) + " past the count of its step" +
          (t.read_out ? ", after a readout" : ""));
  }
  // the soft step reads at the last hard READ
  for (unsigned level : channel.pageLevels(j->request.page_type)) {
    if (dies_[index].offsets[h.plane][level] != t.offsets[level]) {
      error("tag " + std::to_string(h.ctx) + ": SENSE with level " + std::to_string(level) + " at " +
            std::to_string(dies_[index].offsets[h.plane][level]) + ", last hard READ at " + std::to_string(t.offsets[level]));
      break;
    }
  }
  const int delta = int8_t(op.bytes[1]);
  const int expected = soft_fw.delta[t.bank][std::min(t.senses, kSenseDeltas - 1)];
  if (delta != expected) {
    error("tag " + std::to_string(h.ctx) + ": SENSE " + std::to_string(t.senses) + " at delta " +
          std::to_string(delta) + ", table holds " + std::to_string(expected));
  }
  sense_offsets[h.ctx] = dies_[index].offsets[h.plane];
  DieSense& s = die_sense_[index];
  s.valid = true;
  s.address = jobAddress(*j, 0);
  s.offsets = dies_[index].offsets[h.plane];
  s.delta = delta;
  s.nonce = t.nonce;
  s.index = t.senses;
  ++t.senses;
}

void TopEnv::onSoftDataOut(unsigned index, const OpDescriptor& op, JobModel* j) {
  const OpHeader& h = op.header;
  const std::string who = "tag " + std::to_string(h.ctx) + ": soft DATA_OUT ";
  auto it = soft.find(h.ctx);
  if (it == soft.end() || !it->second.started || it->second.generation != j->generation) {
    error(who + "before any SENSE of the job");
    return;
  }
  SoftTail& t = it->second;
  const unsigned slot = op.soft_fields & 7;
  const unsigned slot_gen = (op.soft_fields >> 3) & 15;
  const unsigned sense = (op.soft_fields >> 7) & 7;
  const DieSense& s = die_sense_[index];
  if (!s.valid) error(who + "with no SENSE on the die");
  if (sense != s.index) error(who + "names sense " + std::to_string(sense) + ", last SENSE was " + std::to_string(s.index));
  if (bitCount(op.decode_mask) != 1 || op.syndrome_mask != 0) {
    error(who + "masks " + std::to_string(op.decode_mask) + "/" + std::to_string(op.syndrome_mask) +
          ", expected one codeword");
    return;
  }
  const unsigned cw = lowestBit(op.decode_mask);
  if (!((t.failing >> cw) & 1)) {
    error(who + "for codeword " + std::to_string(cw) + " outside the failing set " + std::to_string(t.failing));
  }
  if (int(op.step) <= j->last_step_number) error(who + "step " + std::to_string(op.step) + " does not advance");
  if (t.step >= 0 && int(op.step) != t.step && sense != 0) error(who + "step number changes within the step");
  if (t.step < 0 && t.discarded_step >= 0 && int(op.step) <= t.discarded_step) {
    error(who + "step " + std::to_string(op.step) + " repeats a discarded step, " + std::to_string(t.discarded_step) +
          ", without a new step number");
  }
  t.step = int(op.step);
  ++t.data_outs[cw];
  t.data_out_indices[cw] |= 1u << sense;

  // slots: one per failing codeword, held by one job, a new generation on reuse
  if (t.slot[cw] < 0) {
    const int owner = slot_owner_[slot];
    if (owner >= 0 && owner != int(h.ctx)) {
      auto other = soft.find(unsigned(owner));
      const JobModel* oj = model.job(unsigned(owner));
      const bool finished = other == soft.end() || !oj || oj->generation != other->second.generation ||
                            (other->second.soft_reported | other->second.bad_length) ==
                                (other->second.failing & (other->second.read_out | other->second.bad_length));
      if (!finished) error(who + "takes slot " + std::to_string(slot) + " held by tag " + std::to_string(owner));
      if (other != soft.end()) {
        for (int& sl : other->second.slot) {
          if (sl == int(slot)) sl = -1;
        }
      }
    }
    if (slot_gen_[slot] == int(slot_gen) && owner != int(h.ctx)) {
      error(who + "reuses slot " + std::to_string(slot) + " without a new generation");
    }
    for (unsigned k = 0; k < 4; ++k) {
      if (k != cw && t.slot[k] == int(slot)) error(who + "gives one slot to two codewords");
    }
    t.slot[cw] = int(slot);
    t.slot_gen[cw] = int(slot_gen);
    slot_owner_[slot] = int(h.ctx);
    slot_gen_[slot] = int(slot_gen);
    slots_in_use_max = std::max(slots_in_use_max, slotsInUse());
  } else if (t.slot[cw] != int(slot) || t.slot_gen[cw] != int(slot_gen)) {
    error(who + "changes the slot of codeword " + std::to_string(cw));
  }
  const uint64_t buffer = (j->request.buffer + uint64_t(cw) * dutBytes()) & ((1ULL << 48) - 1);
  if (op.buffer != buffer) error(who + "buffer " + hex(op.buffer) + ", expected " + hex(buffer));

  SenseAnswer answer;
  answer.index = sense;
  if (sense_answer) sense_answer(h.ctx, cw, sense, answer);
  SensePacket p;
  p.user = uint16_t(slot | (slot_gen << 3) | ((op.step & 0x3f) << 7) | ((answer.index & 7) << 13));
  p.tag = int(h.ctx);
  p.job_gen = j->generation;
  p.slot = slot;
  p.slot_gen = slot_gen;
  p.index = answer.index & 7;
  p.copies = answer.copies;
  p.short_copies = answer.short_copies;
  p.offer_cycle = answer.offer_cycle;
  t.data_out_deadline = int(op.deadline);
  p.codeword = cw;
  p.beats = options.dut_codeword_bits / 256;
  QlcAddress a = s.address;
  a.codeword = cw;
  p.bits = channel.read(a, s.offsets, s.delta, s.nonce).bits;
  if (inject_bad_length > 0) {
    --inject_bad_length;
    p.bad = true;
    p.beats = (rng() & 1) ? p.beats - 1 - unsigned(rng() % 40) : p.beats + 1;
  }
  if (lose_sense_tags.count(h.ctx) || answer.lost) {
    // the channel answers the op with an OK status and no packet
    ++lost_sense_packets;
    return;
  }
  die_packet_[index] = p;
  if (inject_stale_sense > 0) {
    --inject_stale_sense;
    SensePacket stale = p;
    stale.bad = false;
    stale.counted = false;
    stale.beats = options.dut_codeword_bits / 256;
    stale.user = uint16_t((p.user & ~0x78u) | (((slot_gen + 8) & 15) << 3));
    sense_queue_.push_back(stale);
    ++extra_count[kCntStaleSense];
  }
}

// XOR MEMBER JOBS
void TopEnv::onMemberOp(unsigned die_index, const OpDescriptor& op) {
  const OpHeader& h = op.header;
  MemberJob& m = members[h.ctx];
  if (m.generation != int(h.gen)) {
    m = MemberJob();
    model.endMember(h.ctx);
    ++member_allocations;
    m.generation = int(h.gen);
    m.first_op = cycle_;
    m.job.generation = int(h.gen);
    m.job.request.die = die_index;
    for (auto& entry : soft) {
      const JobModel* j = model.job(entry.first);
      if (!j || j->generation != entry.second.generation) continue;
      const std::vector<unsigned> others = soft_fw.stripeOthers(j->bank, j->request.die);
      if (std::find(others.begin(), others.end(), die_index) != others.end()) m.candidates.push_back(entry.first);
    }
    if (m.candidates.empty()) {
      error("member context " + std::to_string(h.ctx) + " reads die " + std::to_string(die_index) +
            ", which is in the stripe of no job in recovery");
    }
  }
  if (!m.owned && !m.candidates.empty()) {
    // Two stripes of one group can run at once, so the page of the member's ops picks its job
    std::vector<unsigned> fit;
    for (unsigned tag : m.candidates) {
      const JobModel* j = model.job(tag);
      if (!j) continue;
      const Request& r = j->request;
      bool same = true;
      if (h.type == kOpSetOffsets && op.bytes[1] >= 0x80 && op.bytes[1] < 0x84) same = r.page_type == op.bytes[1] - 0x80u;
      if (h.type == kOpRead) {
        const uint32_t row = uint32_t(op.bytes[3]) | (uint32_t(op.bytes[4]) << 8) | (uint32_t(op.bytes[5]) << 16) |
                             (uint32_t(op.bytes[6]) << 24);
        same = row == ((uint32_t(r.plane & 3) << 26) | (uint32_t(r.block & 0x3fff) << 12) |
                       (uint32_t(r.wordline & 0x3ff) << 2) | (r.page_type & 3));
      }
      if (same) fit.push_back(tag);
    }
    if (fit.empty()) {
      error("member context " + std::to_string(h.ctx) + " op type " + std::to_string(h.type) +
            " fits the page of no job in recovery on its stripe");
      fit = m.candidates;
    }
    m.candidates = fit;
    SoftTail& owner = soft[fit.front()];
    const JobModel* j = model.job(fit.front());
    m.job.request = j->request;
    m.job.request.die = die_index;
    m.job.request.host = false;
    m.job.request.mask = owner.failing & ~owner.soft_pass;
    m.job.ladders.assign(1, Ladder());
    m.job.ladders.front().failing = m.job.request.mask;
    if (fit.size() == 1 || h.type == kOpRead) {
      m.owned = true;
      m.owner = fit.front();
      // The member was looked up at its intake, which the ports do not show. It lies between
      // the owner's intake and this first op, so a change of the set in that span leaves the
      // outcome open.
      const Request& r = m.job.request;
      const unsigned key = cacheKey(r.die, r.block, model.zoneOf(r.wordline));
      const std::vector<CacheLookup> outcomes = model.cache.lookup(key, r.page_type, cycle_);
      bool hit = false, miss = false;
      for (const CacheLookup& outcome : outcomes) (outcome.hit ? hit : miss) = true;
      if (model.cache.changedSince(cacheSet(key), j->accept_cycle)) hit = miss = true;
      if (hit && miss) ++member_lookups_open;
      if (hit && !miss) ++member_hits;
      ++member_lookups_judged;
      // The member's reads are checked against the reference model, from an intake that lies
      // after the owner's hard ladder ended and before this first op
      const uint64_t from = j->ladder_end_cycle ? j->ladder_end_cycle : j->accept_cycle;
      model.memberRequest(h.ctx, m.job.request, from, m.first_op);
      if (owner.members.empty()) {
        owner.xor_cycle = cycle_;
        ++extra_count[kCntXor];
        checkSoftQuiet(fit.front(), j->generation, "started XOR recovery");
        checkDrained(fit.front(), owner, "started XOR recovery");
        if (owner.repeat_due) {
          error("tag " + std::to_string(fit.front()) +
                " started XOR recovery instead of repeating the soft step that a die-invalidate discarded");
        }
      }
      owner.members.push_back({h.ctx, m.generation});
    }
  }
  if (options.verbose) {
    std::printf("  member op ctx %u gen %u type %u die %u masks %x/%x step %u at %llu\n", h.ctx, h.gen, h.type, die_index,
                op.decode_mask, op.syndrome_mask, op.step, static_cast<unsigned long long>(cycle_));
  }
  if (m.job.request.die != die_index) error("member context " + std::to_string(h.ctx) + " changes die");
  if (h.type == kOpRead) {
    // row address bytes of the READ template
    const uint32_t row = uint32_t(op.bytes[3]) | (uint32_t(op.bytes[4]) << 8) | (uint32_t(op.bytes[5]) << 16) |
                         (uint32_t(op.bytes[6]) << 24);
    const Request& r = m.job.request;
    const uint32_t expected = (uint32_t(r.plane & 3) << 26) | (uint32_t(r.block & 0x3fff) << 12) |
                              (uint32_t(r.wordline & 0x3ff) << 2) | (r.page_type & 3);
    if (row != expected) error("member READ row " + hex(row) + ", stripe page " + hex(expected));
  }
  if (h.type == kOpDataOut && ((op.decode_mask | op.syndrome_mask) & ~m.job.request.mask)) {
    error("member DATA_OUT decodes codewords outside the job's failing set");
  }
  if (h.type == kOpSense) error("member context " + std::to_string(h.ctx) + " issues a SENSE");
}

// PORTS
void TopEnv::driveSoft() {
  Vrrm_top& d = *dut_;
  const unsigned harness_bits = channel.codewordBits();

  // s_sense
  for (auto it = sense_later_.begin(); it != sense_later_.end();) {
    if (it->offer_cycle > cycle_) {
      ++it;
      continue;
    }
    sense_queue_.push_back(*it);
    it = sense_later_.erase(it);
  }
  if (!sense_valid_ && !in_reset_ && !hold_sense && !sense_queue_.empty()) {
    sense_current_ = sense_queue_.front();
    sense_queue_.pop_front();
    sense_valid_ = true;
    sense_shown_ = false;
  }
  if (sense_valid_ && !sense_shown_) sense_shown_ = first_cycle_probe || percent() >= options.sense_gap;
  d.s_sense_tvalid = sense_shown_;
  Wide<8> data;
  if (sense_shown_) {
    const unsigned beat = sense_current_.sent;
    for (unsigned k = 0; k < 256; ++k) {
      const unsigned cell = (beat * 256 + k) % harness_bits;
      if ((sense_current_.bits[cell / 64] >> (cell % 64)) & 1) data.word[k / 32] |= 1u << (k % 32);
    }
  }
  toPort(d.s_sense_tdata, data);
  d.s_sense_tuser = sense_shown_ ? sense_current_.user : 0;
  d.s_sense_tlast = sense_shown_ && sense_current_.sent + 1 == sense_current_.beats;

  // m_llr
  llr_ready_ = !in_reset_ && percent() >= options.llr_stall;
  d.m_llr_tready = llr_ready_;

  // s_sdec, presented before the decode deadline, or in the last cycles of the deadline's
  // own microsecond for a decode that writes as late as the deadline rule allows
  for (auto it = soft_reports_.begin(); it != soft_reports_.end();) {
    const int16_t left = wrap16(uint64_t(it->deadline) - usec_raw_);
    if (left < 0 || (left == 0 && !it->at_deadline)) {
      it = soft_reports_.erase(it);
    } else {
      ++it;
    }
  }
  const bool deadline_end = cycle_ + 8 >= usec_change_cycle_ + model.config.usec_div;
  if (!sdec_valid_ && !in_reset_) {
    const bool gap = first_cycle_probe || percent() >= options.sdec_gap;
    for (size_t i = 0; i < soft_reports_.size(); ++i) {
      const Report& r = soft_reports_[i];
      const bool in_deadline = wrap16(uint64_t(r.deadline) - usec_raw_) == 0 && deadline_end;
      if (r.at_deadline ? !in_deadline : (r.due > cycle_ || !gap)) continue;
      sdec_current_ = r;
      soft_reports_.erase(soft_reports_.begin() + long(i));
      sdec_valid_ = true;
      if (sdec_current_.at_deadline) late_soft_write_cycle = cycle_;
      if (sdec_current_.write_buffer && sdec_current_.report.pass) {
        writeDecoded(sdec_current_.address, sdec_current_.buffer);
      }
      break;
    }
  }
  d.s_sdec_valid = sdec_valid_;
  d.s_sdec_data = sdec_valid_ ? sdec_current_.report.encode() : 0;
}

void TopEnv::sampleSoft() {
  Vrrm_top& d = *dut_;
  if (sense_shown_ && d.s_sense_tready) {
    if (in_reset_) error("s_sense accepted during reset");
    onSenseBeat();
  }
  if (d.m_llr_tvalid && llr_ready_) {
    if (in_reset_) error("m_llr transfer during reset");
    onLlrBeat();
  }
  if (sdec_valid_ && d.s_sdec_ready) {
    if (in_reset_) error("s_sdec accepted during reset");
    onSoftReport(sdec_current_);
    if (wrap16(uint64_t(sdec_current_.deadline) - usec_raw_) < 0) {
      error("harness soft decoder reported past its deadline (s_sdec held not ready)");
    }
    sdec_valid_ = false;
  }
}

void TopEnv::onSenseBeat() {
  SensePacket& p = sense_current_;
  ++p.sent;
  ++sense_beats;
  sense_shown_ = false;
  if (slotsInUse() == kSoftSlots) {
    if (window_first == 0) {
      window_first = cycle_;
      window_beats = 0;
    }
    window_last = cycle_;
    ++window_beats;
  } else if (window_first != 0) {
    // a window ends: count its beats over the cycles from its first to its last beat
    full_window_beats += window_beats;
    full_window_cycles += window_last - window_first + 1;
    window_first = 0;
  }
  if (p.sent == 1 && p.tag >= 0 && p.counted) {
    auto first = soft.find(unsigned(p.tag));
    const JobModel* job = model.job(unsigned(p.tag));
    p.first_held = first != soft.end() && job && job->generation == p.job_gen &&
                   first->second.generation == p.job_gen && first->second.slot[p.codeword] == int(p.slot) &&
                   first->second.slot_gen[p.codeword] == int(p.slot_gen);
    p.first_release = p.first_held && releaseOpen(*job, first->second);
  }
  if (p.sent < p.beats) return;
  sense_valid_ = false;
  if (p.has_status) {
    Pending status = p.status;
    status.due = cycle_ + p.status_delay;
    status.good = true;
    status_pending_.push_back(status);
  }
  if (p.tag < 0 || !p.counted) return;

  // A packet is taken while its slot is held by the job that the DATA_OUT named and still
  // waits for senses. The slot is held at least until the job is aborted, passes its
  // deadline, has an op time out or its soft decode timer expires, and at most until its
  // completion. The specification does not say which beat of a packet meets the release,
  // so a packet with a beat in that window may be taken or dropped. The harness takes it,
  // so that a readout it completes is checked, and allows for it in STALE_SENSE.
  auto it = soft.find(unsigned(p.tag));
  const JobModel* j = model.job(unsigned(p.tag));
  const unsigned cw = p.codeword;
  const bool held = it != soft.end() && j && j->generation == p.job_gen && it->second.generation == p.job_gen &&
                    it->second.slot[cw] == int(p.slot) && it->second.slot_gen[cw] == int(p.slot_gen);
  // While the grant's count is open, the step's SENSEs so far are a lower bound of it
  unsigned wait_for = 0;
  if (held) {
    const SoftTail& t = it->second;
    wait_for = t.senses_granted;
    if (!wait_for && t.taken[cw] < t.senses) wait_for = t.senses;
    if (!wait_for) {
      error("tag " + std::to_string(p.tag) + ": sense packet past the " + std::to_string(t.senses) +
            " SENSEs of its step while the grant's count is open");
    }
  }
  const bool waiting = held && it->second.taken[cw] < wait_for;
  const bool racing = p.first_held && (p.first_release || !held || releaseOpen(*j, it->second));
  if (racing && (waiting || !held)) {
    ++stale_sense_open;
    if (!held) return;
  } else if (!waiting) {
    ++extra_count[kCntStaleSense];
    if (held) ++stale_after_senses;
    return;
  }
  SoftTail& t = it->second;
  const unsigned bit = 1u << cw;
  const bool index_high = p.index >= stepSenses(t);
  if (index_high && !t.senses_granted && p.index < highestBit(t.senses_allowed)) {
    error("tag " + std::to_string(p.tag) + ": sense index " + std::to_string(p.index) +
          " may be in range, the grant's count is open");
  }
  const bool index_bad = index_high || ((t.indices[cw] >> p.index) & 1);
  ++t.taken[cw];
  t.indices[cw] |= 1u << p.index;
  if (p.bad || index_bad) {
    t.bad_length |= bit;
    ++extra_count[kCntBadSense];
    if (index_bad) ++bad_index_packets;
    return;
  }

  // the first packet taken after the grant writes the bins, whatever its index
  std::vector<uint8_t>& bins = t.bins[cw];
  bins.resize(channel.codewordBits(), 0);
  for (unsigned cell = 0; cell < bins.size(); ++cell) bins[cell] += uint8_t((p.bits[cell / 64] >> (cell % 64)) & 1);
  ++t.packets[cw];
  t.last_sense_usec[cw] = usec_raw_;
  t.last_sense_dec[cw] = model.config.dec_deadline;
}

void TopEnv::onLlrBeat() {
  Vrrm_top& d = *dut_;
  const Wide<3> user = fromPort<3>(d.m_llr_tuser);
  const Wide<8> data = fromPort<8>(d.m_llr_tdata);
  const unsigned harness_bits = channel.codewordBits();
  if (!llr_open_) {
    llr_open_ = true;
    llr_user_ = user;
    llr_count_ = 0;
    llr_tag_ = -1;
    llr_input_.assign(harness_bits, 0);
    const unsigned ctx = unsigned(user.get(0, 9));
    const unsigned gen = unsigned(user.get(9, 4));
    const unsigned step = unsigned(user.get(13, 6));
    const unsigned cw = unsigned(user.get(19, 2));
    const unsigned deadline = unsigned(user.get(21, 16));
    const uint64_t buffer = user.get(37, 48);
    llr_cw_ = cw;
    if (options.verbose) {
      std::printf("  m_llr packet tag %u gen %u step %u cw %u deadline %u at %llu\n", ctx, gen, step, cw, deadline,
                  static_cast<unsigned long long>(cycle_));
    }
    const JobModel* j = ctx < 256 ? model.job(ctx) : nullptr;
    auto it = soft.find(ctx);
    const std::string who = "m_llr packet of tag " + std::to_string(ctx) + " codeword " + std::to_string(cw) + ": ";
    if (!j || int(gen) != j->generation || it == soft.end() || it->second.generation != j->generation) {
      // a packet held on the port since before its job ended is dead once its deadline has passed
      if (wrap16(uint64_t(deadline) - usec_raw_) > 0) error(who + "no job of that generation in soft read");
    } else {
      SoftTail& t = it->second;
      llr_tag_ = int(ctx);
      llr_packet_set_.fill(0);
      llr_packet_settled_ = true;
      if (!((t.failing >> cw) & 1)) error(who + "codeword not in the failing set");
      if ((t.bad_length >> cw) & 1) error(who + "read out after a sense packet of the wrong length");
      if ((t.read_out >> cw) & 1) error(who + "read out twice");
      fixStepSenses(t, who);
      if (t.packets[cw] != t.senses_granted) {
        error(who + "read out after " + std::to_string(t.packets[cw]) + " of " + std::to_string(t.senses_granted) +
              " senses");
      }
      if (int(step) != t.step) error(who + "step " + std::to_string(step) + ", soft step " + std::to_string(t.step));
      // the block sees the stop a few cycles after the status that the harness took
      if (t.stop != SoftStop::kNone && t.stop_drains && cycle_ > t.stop_cycle + 32) {
        error(who + "readout starts after its soft die step ended and released the slots");
      }
      const uint64_t expected_buffer = (j->request.buffer + uint64_t(cw) * dutBytes()) & ((1ULL << 48) - 1);
      if (buffer != expected_buffer) error(who + "buffer " + hex(buffer) + ", expected " + hex(expected_buffer));
      const int16_t slack = wrap16(uint64_t(deadline) - t.last_sense_usec[cw] - t.last_sense_dec[cw]);
      if (slack < 0 || slack > 2) {
        error(who + "deadline " + std::to_string(deadline) + ", last sense at " + std::to_string(t.last_sense_usec[cw]) +
              " us");
      }
      if (t.bins[cw].size() != harness_bits) llr_tag_ = -1;
    }
  } else if (user != llr_user_) {
    error("m_llr TUSER changes inside a packet");
  }
  if (llr_tag_ >= 0 && (!model.job(unsigned(llr_tag_)) || !soft.count(unsigned(llr_tag_)))) llr_tag_ = -1;
  if (llr_tag_ >= 0) {
    SoftTail& t = soft[unsigned(llr_tag_)];
    const JobModel* j = model.job(unsigned(llr_tag_));
    const unsigned pt = j->request.page_type;
    // The readout can run ahead of the port, so a packet may carry any entry that the table
    // could hold since the packet began. Only a packet with no refinement of its page type
    // open from its first beat on fixes the entries it shows.
    llr_packet_settled_ &= soft_fw.refine_open[t.bank][pt] == 0;
    for (unsigned b = 0; b < kLlrBins; ++b) llr_packet_set_[b] |= soft_fw.llr_set[t.bank][pt][b];
    for (unsigned k = 0; k < 64; ++k) {
      const unsigned cell = llr_count_ * 64 + k;
      const int value = signExtend(data.get(4 * k, 4), 4);
      const unsigned bin = t.bins[llr_cw_][cell % harness_bits];
      const LlrSet allowed = llr_packet_settled_ ? soft_fw.llr_set[t.bank][pt][bin] : llr_packet_set_[bin];
      if (!((allowed >> (value + 8)) & 1)) {
        if (++t.llr_mismatches <= 3) {
          error("m_llr tag " + std::to_string(llr_tag_) + " cell " + std::to_string(cell) + " bin " + std::to_string(bin) +
                " LLR " + std::to_string(value) + ", table allows " + setText(allowed));
        }
      } else if (llr_packet_settled_) {
        soft_fw.setEntry(t.bank, pt, bin, llrSpan(value, value));
      }
      if (cell < harness_bits) llr_input_[cell] = int8_t(value);
    }
  }
  ++llr_count_;
  ++llr_beats;
  if (d.m_llr_tlast) finishLlrPacket();
}

void TopEnv::finishLlrPacket() {
  llr_open_ = false;
  const unsigned beats = options.dut_codeword_bits / 64;
  if (llr_count_ != beats) {
    error("m_llr packet of " + std::to_string(llr_count_) + " beats, expected " + std::to_string(beats));
  }
  if (llr_tag_ < 0) return;
  SoftTail& t = soft[unsigned(llr_tag_)];
  const JobModel* j = model.job(unsigned(llr_tag_));
  t.read_out |= 1u << llr_cw_;
  const QlcAddress address = jobAddress(*j, llr_cw_);
  const std::vector<uint64_t> written = channel.writtenBits(address);
  DecodeResult result = decoder_.decodeSoft(llr_input_, &written);
  if (soft_fail_die.count(j->request.die) && ((soft_fail_die[j->request.die] >> llr_cw_) & 1)) result.pass = false;
  unsigned ones = 0;
  for (int8_t v : llr_input_) ones += v < 0 ? 1 : 0;
  Report r;
  r.report.ctx = unsigned(llr_tag_);
  r.report.gen = unsigned(j->generation);
  r.report.step = unsigned(llr_user_.get(13, 6));
  r.report.codeword = llr_cw_;
  r.report.pass = result.pass;
  r.report.corrected = result.corrected_bits;
  r.report.syndrome = result.initial_syndrome_weight;
  r.report.ones = ones;
  r.decode_class = model.classify(result.pass, std::min(result.corrected_bits, 4095u), ones, false);
  r.deadline = unsigned(llr_user_.get(21, 16));
  r.write_buffer = true;
  r.buffer = llr_user_.get(37, 48);
  r.address = address;
  r.due = cycle_ + pick(options.decode_min, options.decode_max);
  const uint64_t deadline_usec = usec_ + uint64_t(std::max<int>(0, wrap16(uint64_t(r.deadline) - usec_raw_)));
  if (drop_soft > 0) {
    --drop_soft;
    r.due = ~0ULL;
    late_soft_deadline = deadline_usec;
    late_soft_tag = unsigned(llr_tag_);
  } else if (slow_soft > 0) {
    --slow_soft;
    if (deadline_usec > usec_ + 1) r.due = cycle_ + usecCycles(deadline_usec - usec_ - 1) + 1;
    late_soft_deadline = deadline_usec;
    late_soft_tag = unsigned(llr_tag_);
  } else if (latest_soft > 0) {
    --latest_soft;
    r.at_deadline = true;
    late_soft_deadline = deadline_usec;
    late_soft_tag = unsigned(llr_tag_);
    late_soft_write_cycle = 0;
  }
  soft_reports_.push_back(r);
  ++soft_decodes;
}

void TopEnv::onSoftReport(const Report& r) {
  const unsigned ctx = r.report.ctx;
  JobModel* j = ctx < 256 ? model.job(ctx) : nullptr;
  auto it = soft.find(ctx);
  if (!j || j->generation != int(r.report.gen) || it == soft.end()) {
    if (ctx < 256) ++model.count[kCntStaleDecode];
    return;
  }
  SoftTail& t = it->second;
  const unsigned bit = 1u << r.report.codeword;
  if (options.verbose) {
    std::printf("  soft result tag %u cw %u step %u pass %u corrected %u class %u at %llu\n", ctx, r.report.codeword,
                r.report.step, unsigned(r.report.pass), r.report.corrected, r.decode_class,
                static_cast<unsigned long long>(cycle_));
  }
  // A result of a step that a failure, a timeout or a die-invalidate ended before READOUT, or
  // of a step discarded for its repeat, is ignored and not stale
  if (int(r.report.step) != t.step || t.repeat_due || (t.stop != SoftStop::kNone && t.stop_drains)) return;
  // Without every slot's senses there is no READOUT, so once the sense wait may have
  // timed out the slots may be released and the result may be dropped. It is not counted
  // as a pass, and a codeword that it passed may or may not be rebuilt by XOR recovery.
  bool senses_missing = false;
  for (unsigned cw = 0; cw < 4; ++cw) {
    if (((t.failing >> cw) & 1) && t.taken[cw] < stepSenses(t)) senses_missing = true;
  }
  const bool timer = t.data_out_deadline >= 0 && wrap16(usec_raw_ - uint64_t(t.data_out_deadline) - 2) >= 0;
  if (senses_missing && timer) return;
  t.soft_reported |= bit;
  if (r.decode_class == kClassPass) t.soft_pass |= bit;
  if (r.decode_class == kClassUntrusted) t.soft_untrusted = true;
  if ((t.failing & ~t.soft_pass) != 0 || !soft_fw.refine() || t.refine_open) return;

  // The table takes the refined set if the refinement completes and keeps its entry if it
  // is dropped. Until the completion tells them apart, both are allowed.
  const unsigned pt = j->request.page_type;
  std::vector<int> deltas;
  for (unsigned s = 0; s < stepSenses(t); ++s) deltas.push_back(soft_fw.delta[t.bank][s]);
  const std::vector<double> exact = channel.exactBinLlr(jobAddress(*j, 0), t.offsets, deltas);
  std::array<uint64_t, kLlrBins> zeros{}, ones{};
  for (unsigned cw = 0; cw < 4; ++cw) {
    if (!((t.failing >> cw) & 1) || t.bins[cw].empty()) continue;
    const std::vector<uint64_t> written = channel.writtenBits(jobAddress(*j, cw));
    for (unsigned cell = 0; cell < t.bins[cw].size(); ++cell) {
      const unsigned bin = t.bins[cw][cell];
      const bool one = (written[cell / 64] >> (cell % 64)) & 1;
      (one ? ones : zeros)[bin] += options.dut_codeword_bits / channel.codewordBits();
    }
  }
  for (unsigned b = 0; b < kLlrBins; ++b) {
    const LlrSet old = soft_fw.llr_set[t.bank][pt][b];
    t.refined[b] = old;
    if (zeros[b] + ones[b] == 0 || b >= exact.size()) continue;
    LlrSet refined = 0;
    if (zeros[b] < 256 || ones[b] < 256) {
      // Too few cells for the bound: the entry moves by the specification's blend
      // of its old value with round(log2(zeros + 1) - log2(ones + 1)), whose
      // fixed-point logarithm may round a near-half the other way.
      const double x = std::log2(double(zeros[b] + 1)) - std::log2(double(ones[b] + 1));
      const int est_low = std::max(-8, std::min(7, int(std::floor(x + 0.5 - 0.02))));
      const int est_high = std::max(-8, std::min(7, int(std::floor(x + 0.5 + 0.02))));
      for (int v = -8; v <= 7; ++v) {
        if (!((old >> (v + 8)) & 1)) continue;
        refined |= llrSpan(int(std::floor((v + est_low + 1) / 2.0)), int(std::floor((v + est_high + 1) / 2.0)));
      }
    } else {
      const double e = std::max(-7.0, std::min(7.0, exact[b] / kLlrStep));
      for (int v = -8; v <= 7; ++v) {
        if (!((old >> (v + 8)) & 1)) continue;
        refined |= llrSpan(int(std::floor(std::min(double(v), e))) - 1, int(std::ceil(std::max(double(v), e))) + 1);
      }
    }
    t.refined[b] = refined;
    soft_fw.setEntry(t.bank, pt, b, LlrSet(old | refined));
  }
  if (options.verbose) {
    for (unsigned b = 0; b < kLlrBins; ++b) {
      std::printf("  refine tag %u bank %u pt %u bin %u cells %llu/%llu exact %.2f range %d..%d set %04x\n", ctx, t.bank,
                  pt, b, static_cast<unsigned long long>(zeros[b]), static_cast<unsigned long long>(ones[b]),
                  b < exact.size() ? exact[b] : 0.0, soft_fw.llr_low[t.bank][pt][b], soft_fw.llr_high[t.bank][pt][b],
                  soft_fw.llr_set[t.bank][pt][b]);
    }
  }
  ++soft_fw.refine_open[t.bank][pt];
  t.refine_serial = ++soft_fw.refine_serial[t.bank][pt];
  t.refine_open = true;
  t.pass_usec = usec_;
  t.refine_timeout = soft_fw.refineTimeout();
  RefineRecord record;
  record.tag = ctx;
  record.buffer = j->request.buffer;
  record.pass_cycle = cycle_;
  refine_log.push_back(record);
  t.refine_record = refine_log.size() - 1;
  ++refinements;
}

// The refinement timer starts at the REFINE, which cannot come before the trusted pass that
// triggered it, so it cannot fire before refine_timeout us after that pass
bool TopEnv::refineMayHaveTimedOut(const SoftTail& t) const { return usec_ >= t.pass_usec + t.refine_timeout; }

bool TopEnv::refineReadError(const RefineRecord& record) const {
  const uint64_t first = record.buffer;
  const uint64_t last = record.buffer + 4 * uint64_t(dutBytes()) - 1;
  for (const AxiMemory::Burst& b : axi.history) {
    if (b.write || ((b.id >> 3) & 1) || b.cycle < record.pass_cycle || b.resp == kRespOkay) continue;
    if (b.address <= last && first <= b.address + uint64_t(kAxiBeatBytes) * b.beats - 1) return true;
  }
  return false;
}

// The end of a job's refinement. Only an OK completion before the timer could fire, with no
// error response on its reads, proves that the table was written. Otherwise the entries keep
// the union of their old and refined sets until a readout shows them.
void TopEnv::closeRefinement(SoftTail& t, const JobModel& j, unsigned status) {
  const unsigned pt = j.request.page_type;
  RefineRecord& record = refine_log[t.refine_record];
  record.may_time_out = refineMayHaveTimedOut(t);
  record.written = status == kOk && !record.may_time_out && !refineReadError(record);
  if (record.may_time_out) ++refine_timeouts_possible;
  --soft_fw.refine_open[t.bank][pt];
  t.refine_open = false;
  // Another refinement of the page type opened since may write after this one, so the sets stay wide
  if (record.written && soft_fw.refine_open[t.bank][pt] == 0 && soft_fw.refine_serial[t.bank][pt] == t.refine_serial) {
    for (unsigned b = 0; b < kLlrBins; ++b) soft_fw.setEntry(t.bank, pt, b, t.refined[b]);
  }
  if (options.verbose) {
    std::printf("  refinement of tag %u ends at %llu us, pass at %llu us, timeout %u us: %s\n", record.tag,
                static_cast<unsigned long long>(usec_), static_cast<unsigned long long>(t.pass_usec), t.refine_timeout,
                record.written ? "written" : "written or dropped");
  }
}

// COMPLETION OF A JOB THAT REACHED SOFT READ OR XOR RECOVERY
// A job may complete, and XOR recovery may start on its buffer, only when no soft decode
// of the job can still write that buffer.
void TopEnv::checkSoftQuiet(unsigned tag, int generation, const std::string& what) {
  for (const Report& r : soft_reports_) {
    if (r.report.ctx == tag && int(r.report.gen) == generation && wrap16(uint64_t(r.deadline) - usec_raw_) >= 0) {
      error("tag " + std::to_string(tag) + " " + what + " while a soft decode of codeword " +
            std::to_string(r.report.codeword) + " can still report before its deadline");
      break;
    }
  }
  if (sdec_valid_ && sdec_current_.report.ctx == tag && int(sdec_current_.report.gen) == generation) {
    error("tag " + std::to_string(tag) + " " + what + " while its soft result is on s_sdec");
  }
  // harmless once the decoder can no longer report on these LLRs
  if (llr_open_ && llr_tag_ == int(tag) && wrap16(llr_user_.get(21, 16) + 2 - usec_raw_) > 0) {
    error("tag " + std::to_string(tag) + " " + what + " while LLRs on m_llr can still be decoded in time");
  }
}

void TopEnv::noteLadderEnd(unsigned ctx) {
  JobModel* j = ctx < 256 ? model.job(ctx) : nullptr;
  if (j && j->ladder_end_cycle == 0 && endedLadder(*j)) j->ladder_end_cycle = cycle_;
}

// SOFT READS COUNTER
// A job counts in SOFT once its request for slots goes to the soft path, which follows the
// end of the step that ended its hard ladder, at its last decode result and op status. A
// job stopped without a SENSE therefore counts when the stop came after that step ended,
// and not when it came while the step still ran. The block sees the step end after the
// harness does, by up to a decode timeout's 2 us and a sweep where a decode missed its
// deadline, and a deadline stop waits for the sweep, so a stop close to the end may go
// either way.
void TopEnv::judgeSoftCount(const Completion& c, const JobModel& j) {
  const uint64_t usec_div = model.config.usec_div;
  const uint64_t sweep = 272;
  const uint64_t margin = 64;
  uint64_t step_end = j.ladder_end_cycle;
  if (status_cycle.count(c.tag) && status_cycle[c.tag] > j.accept_cycle) {
    step_end = std::max(step_end, status_cycle[c.tag]);
  }
  uint64_t stop_first = j.abort_cycle;
  uint64_t stop_last = j.abort_cycle;
  if (c.status == kDeadline) {
    const uint64_t deadline_cycle = cycle_ - std::min(cycle_, (usec_ - std::min(usec_, j.deadline_usec)) * usec_div);
    stop_first = deadline_cycle - std::min(deadline_cycle, usec_div);
    stop_last = deadline_cycle + usec_div + sweep;
  }
  const bool faulted = j.op_fault || j.die_fault || j.ladder_end_cycle == 0;
  if (!faulted && stop_last + margin < step_end) return;
  if (!faulted && stop_first > step_end + usecCycles(2) + sweep + margin) {
    ++extra_count[kCntSoft];
    return;
  }
  ++soft_reads_open;
}

// A soft step that was dispatched but sent no SENSE counts as run, as a hard step whose
// READ never issued does. Only a stop can end it there: an op timeout on its die, an abort
// or the deadline. The job entered its soft step, so counter 22 has counted it.
bool TopEnv::checkUnsentSoftStep(const Completion& c, const JobModel& j) {
  const Ladder& ended = *endedLadder(j);
  std::string why;
  switch (c.status) {
    case kOpTimeout:
      if (!j.op_fault && !j.die_fault) why = "OP_TIMEOUT with no fault on its ops or die";
      break;
    case kAborted:
      if (!j.abort_seen) why = "ABORTED without an abort";
      break;
    case kDeadline:
      if (usec_ + 2 < j.deadline_usec) {
        why = "DEADLINE at " + std::to_string(usec_) + " us, deadline " + std::to_string(j.deadline_usec) + " us";
      }
      break;
    default:
      why = std::string("method 4 without a SENSE");
      break;
  }
  if (why.empty() && c.reads != ended.reads) {
    why = "read count " + std::to_string(c.reads) + ", expected " + std::to_string(ended.reads);
  } else if (why.empty() && c.table_step != ended.table_step) {
    why = "table step " + std::to_string(c.table_step) + ", expected " + std::to_string(ended.table_step);
  }
  if (!why.empty()) {
    error("completion mismatch: tag " + std::to_string(c.tag) + " " + statusName(c.status) + ": " + why +
          " (soft step without a SENSE)");
  }
  ++extra_count[kCntSoft];

  // Hard ladder up to its end
  Completion hard = c;
  hard.method = ended.ran_method;
  hard.table_step = ended.ran_table_step;
  const std::string w = model.onCompletion(hard, cycle_, usec_);
  if (!w.empty()) error("completion mismatch in the hard ladder: " + w);
  return true;
}

bool TopEnv::checkSoftCompletion(const Completion& c, JobModel* j) {
  if (!j) return false;
  checkSoftQuiet(c.tag, j->generation, "completed");
  if (llr_open_ && llr_tag_ == int(c.tag)) llr_tag_ = -1;
  auto it = soft.find(c.tag);
  const bool tail = it != soft.end() && it->second.started && it->second.generation == j->generation;
  if (!tail) {
    if (it != soft.end()) soft.erase(it);
    if (soft_built && c.method == kMethodSoft && endedLadder(*j)) return checkUnsentSoftStep(c, *j);
    if (soft_built && (c.status == kAborted || c.status == kDeadline) && endedLadder(*j)) judgeSoftCount(c, *j);
    if (soft_built && c.status == kUncorrectable && !j->op_fault && !j->op_error) {
      error("tag " + std::to_string(c.tag) + " completed UNCORRECTABLE without a soft read");
    }
    return false;
  }
  SoftTail& t = it->second;
  for (int slot : t.slot) {
    if (slot >= 0 && slot_owner_[size_t(slot)] == int(c.tag)) slot_owner_[size_t(slot)] = -1;
  }
  if (t.refine_open) closeRefinement(t, *j, c.status);
  checkDrained(c.tag, t, "completed");

  const Ladder* ended = endedLadder(*j);
  const Ladder* any = ended ? ended : (j->ladders.empty() ? nullptr : &j->ladders.front());
  std::string why;
  const bool xor_ran = !t.members.empty();
  const unsigned left = t.failing & ~t.soft_pass;
  const bool stripe = xor_built && !soft_fw.stripeOthers(t.bank, j->request.die).empty();
  auto methods = [&](std::initializer_list<unsigned> allowed) {
    if (std::find(allowed.begin(), allowed.end(), c.method) == allowed.end() && why.empty()) {
      why = "method " + std::to_string(c.method) + " after a soft read";
    }
  };
  switch (c.status) {
    case kOk:
      if (c.method == kMethodSoft) {
        if (left) why = "OK by soft read with codewords " + std::to_string(left) + " never passing a soft decode";
      } else if (c.method == kMethodXor) {
        if (!xor_ran) why = "OK by XOR without a member read";
        for (unsigned cw = 0; cw < 4 && why.empty(); ++cw) {
          if (!((left >> cw) & 1)) continue;
          const uint64_t base = j->request.buffer + uint64_t(cw) * dutBytes();
          const std::vector<uint8_t> expected = stripes.codeword(jobAddress(*j, cw), dutBytes());
          const std::vector<uint8_t> seen = axi.read(base, dutBytes());
          unsigned wrong = 0, first = 0;
          for (unsigned i = 0; i < dutBytes(); ++i) {
            if (seen[i] != expected[i] && wrong++ == 0) first = i;
          }
          if (wrong) {
            why = "rebuilt codeword " + std::to_string(cw) + " differs from the written data in " + std::to_string(wrong) +
                  " bytes, first at byte " + std::to_string(first);
            if (options.verbose) {
              // what the members left in the scratch region, and what reached the buffer
              std::vector<uint8_t> folded(dutBytes(), 0);
              for (const auto& member : t.members) {
                const unsigned ctx = member.first;
                const uint64_t area = soft_fw.scratch + uint64_t(ctx - kMemberBase) * 4 * dutBytes() + cw * dutBytes();
                const std::vector<uint8_t> part = axi.read(area, dutBytes());
                for (unsigned i = 0; i < dutBytes(); ++i) folded[i] ^= part[i];
                QlcAddress member_address = jobAddress(members[ctx].job, cw);
                const std::vector<uint8_t> own = stripes.codeword(member_address, dutBytes());
                unsigned own_wrong = 0;
                for (unsigned i = 0; i < dutBytes(); ++i) own_wrong += own[i] != part[i] ? 1 : 0;
                std::printf("  member ctx %u die %u scratch %s, %u bytes differ from its data\n", ctx,
                            members[ctx].job.request.die, hex(area).c_str(), own_wrong);
              }
              unsigned folded_wrong = 0;
              for (unsigned i = 0; i < dutBytes(); ++i) folded_wrong += folded[i] != expected[i] ? 1 : 0;
              std::printf("  XOR of the member scratch areas differs in %u bytes\n", folded_wrong);
              for (const AxiMemory::Burst& burst : axi.history) {
                if (burst.cycle >= t.xor_cycle) {
                  std::printf("  %s id %u at %s beats %u cycle %llu resp %u\n", burst.write ? "W" : "R", burst.id,
                              hex(burst.address).c_str(), burst.beats, static_cast<unsigned long long>(burst.cycle),
                              burst.resp);
                }
              }
            }
          }
          ++xor_checked;
        }
      } else {
        why = "OK with method " + std::to_string(c.method) + " after a soft read";
      }
      if (c.pass != j->request.mask && why.empty()) why = "pass mask " + std::to_string(c.pass);
      break;
    case kUncorrectable:
      if (!left) why = "UNCORRECTABLE after every failing codeword passed a soft decode";
      if (stripe && !xor_ran && why.empty()) why = "UNCORRECTABLE with a stripe but no member read";
      methods({kMethodSoft, kMethodXor});
      break;
    case kBusError:
      if (!xor_ran || axi.errors_sent == 0) why = "BUS_ERROR without an error response";
      methods({kMethodSoft, kMethodXor});
      break;
    case kAborted:
      if (!j->abort_seen) why = "ABORTED without an abort";
      methods({kMethodSoft, kMethodXor});
      break;
    case kDeadline:
      if (usec_ + 2 < j->deadline_usec) why = "DEADLINE at " + std::to_string(usec_) + " us, deadline " +
                                             std::to_string(j->deadline_usec) + " us";
      methods({kMethodSoft, kMethodXor});
      break;
    case kOpTimeout:
      if (!j->op_fault && !j->die_fault) why = "OP_TIMEOUT with no fault on its ops or die";
      methods({kMethodSoft, kMethodXor});
      break;
    case kOpError:
      if (!j->op_error) why = "OP_ERROR with no failed op";
      methods({kMethodSoft, kMethodXor});
      break;
    default:
      why = std::string("unexpected status ") + statusName(c.status);
      break;
  }
  if (t.repeat_due && (c.status == kOk || c.status == kUncorrectable || c.status == kBusError) && why.empty()) {
    why = "its soft step was discarded by a die-invalidate and never repeated";
  }
  if (any && why.empty()) {
    // every soft die step that sent an op counts, a repeat after a die-invalidate included
    if (c.reads != any->reads + t.die_steps) {
      why = "read count " + std::to_string(c.reads) + ", expected " + std::to_string(any->reads + t.die_steps) +
            " with " + std::to_string(t.die_steps) + " soft die step" + (t.die_steps == 1 ? "" : "s");
    } else if (c.hit != any->hit) {
      why = "hit bit differs";
    } else if (c.table_step != any->table_step) {
      why = "table step " + std::to_string(c.table_step) + ", expected " + std::to_string(any->table_step);
    } else if (c.clamp != any->clamp) {
      why = "clamp bit differs";
    } else if ((c.status == kOk || c.status == kUncorrectable) && c.untrusted != (any->untrusted || t.soft_untrusted)) {
      why = "untrusted bit differs";
    }
  }
  if ((c.pass & ~j->request.mask) && why.empty()) why = "pass mask outside the request mask";
  if (!c.reserved_clear && why.empty()) why = "reserved completion bits set";
  // every member and every buffer access of the stripe has ended
  for (const auto& member : t.members) {
    const unsigned ctx = member.first;
    const MemberJob& m = members[ctx];
    if (m.generation != member.second) continue;  // ended, and the context serves another stripe now
    const Die& die = dies_[m.job.request.die];
    // an op the block has already timed out no longer holds the member
    const bool timed_out = cycle_ >= die.issue_cycle + usecCycles(model.config.op_timeout);
    if (die.outstanding && !timed_out && die.issue_header.ctx == ctx && int(die.issue_header.gen) == m.generation) {
      if (why.empty()) why = "completed while member context " + std::to_string(ctx) + " holds an op";
    }
    for (const Report& r : reports_) {
      if (r.report.ctx == ctx && int(r.report.gen) == m.generation && why.empty()) {
        why = "completed while a decode of member context " + std::to_string(ctx) + " is open";
      }
    }
  }
  if (!why.empty()) error("completion mismatch: tag " + std::to_string(c.tag) + " " + statusName(c.status) + ": " + why);

  // The reference model checks the hard ladder up to its end
  if (any) {
    Completion hard = c;
    if (c.status == kOk || c.status == kUncorrectable || c.status == kBusError) hard.status = kUncorrectable;
    hard.pass = any->passed;
    hard.method = c.status == kUncorrectable || hard.status == kUncorrectable ? any->method : any->ran_method;
    hard.table_step = hard.status == kUncorrectable ? any->table_step : any->ran_table_step;
    hard.untrusted = any->untrusted;
    hard.reads = any->reads;
    hard.hit = any->hit;
    hard.clamp = any->clamp;
    // An op of the soft step that has not yet timed out is no fault of the hard ladder. The
    // model retires the job here, so the flag need not be put back.
    if (t.timeout_cycle != 0 && hard.status == kUncorrectable) j->op_fault = false;
    const std::string w = model.onCompletion(hard, cycle_, usec_);
    if (!w.empty()) error("completion mismatch in the hard ladder: " + w);
  }
  SoftStepRecord record;
  record.completion = c;
  record.cycle = cycle_;
  record.tail = t;
  for (auto& b : record.tail.bins) b = std::vector<uint8_t>();
  soft_steps.push_back(record);
  soft.erase(it);
  return true;
}

}  // namespace rrm_dv
