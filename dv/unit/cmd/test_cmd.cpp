#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vrrm_cmd_build.h"
#include "verilated.h"

#include "../../../sw/include/rrm_regs.h"
#include "../../harness/tests/test_check.h"

using rrm_dv::TestCount;

namespace {

// OP DESCRIPTOR LAYOUT
constexpr unsigned kTypeSetOffsets = 0;
constexpr unsigned kTypeRead = 1;
constexpr unsigned kTypeSense = 2;
constexpr unsigned kTypeDataOut = 3;
constexpr unsigned kTypeRestore = 4;
constexpr unsigned kTypePlaneRead = 5;
constexpr unsigned kTemplates = RRM_TPL_COUNT + 1;  // PLANE_READ has its own window
constexpr unsigned kPlaneReadTemplate = RRM_TPL_COUNT;
constexpr unsigned kCtxNone = 0x1FF;
constexpr unsigned kBeat0Slots = 12;
constexpr unsigned kSlots = 16;
constexpr unsigned kQueueCredits = 3;

// STATIC DESCRIPTOR FIELDS
constexpr unsigned kDscPlane = 7;
constexpr unsigned kDscBlock = 9;
constexpr unsigned kDscWordline = 23;
constexpr unsigned kDscBuffer = 63;
constexpr unsigned kDscWidth = 111;

using Word128 = std::array<uint32_t, 4>;

void setField(Word128& word, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned i = 0; i < width; ++i) {
    const unsigned bit = lsb + i;
    const uint32_t mask = 1u << (bit & 31);
    if ((value >> i) & 1) {
      word[bit >> 5] |= mask;
    } else {
      word[bit >> 5] &= ~mask;
    }
  }
}

uint64_t getField(const Word128& word, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; ++i) {
    const unsigned bit = lsb + i;
    value |= uint64_t((word[bit >> 5] >> (bit & 31)) & 1) << i;
  }
  return value;
}

std::string hex(const Word128& word) {
  char text[64];
  std::snprintf(text, sizeof text, "%08x_%08x_%08x_%08x", word[3], word[2], word[1], word[0]);
  return text;
}

struct Op {
  unsigned ctx = 0, gen = 0, seq = 0, type = 0, die = 0, plane = 0, pt = 0, bank = 0, step = 0;
  std::array<int, 15> offsets{};
  unsigned mask = 0, syn_mask = 0, soft = 0, slot = 0, slot_gen = 0, sense = 0, deadline = 0;
};

struct Descriptor {
  unsigned plane = 0, block = 0, wordline = 0;
  uint64_t buffer = 0;
};

struct Beat {
  Word128 data{};
  uint32_t user = 0;
  unsigned dest = 0;
  bool last = false;
};

struct Expected {
  std::vector<Beat> beats;
  unsigned die = 0;
  uint64_t accept_cycle = 0;
  uint64_t first_valid_cycle = 0;
  bool seen_valid = false;
};

// REFERENCE MODEL
struct Model {
  uint32_t slot[2][kTemplates][16] = {};
  unsigned length[2][kTemplates] = {};
  int delta[2][5] = {};
  std::vector<Descriptor> descriptors;
  unsigned cw_bytes = 4608;

  void tableWrite(unsigned bank, unsigned address, uint32_t data) {
    if (address & 3) return;
    if (address >= RRM_TBL_TEMPLATE && address < RRM_TBL_TEMPLATE + 8 * 0x40) {
      const unsigned offset = address - RRM_TBL_TEMPLATE;
      slot[bank][offset / 0x40][(offset % 0x40) / 4] = data & 0x3FFFF;
    } else if (address >= RRM_TBL_TEMPLATE_LEN && address < RRM_TBL_TEMPLATE_LEN + 8 * 4) {
      length[bank][(address - RRM_TBL_TEMPLATE_LEN) / 4] = data > 16 ? 16 : data;
    } else if (address >= RRM_TBL_PLANE_TEMPLATE && address < RRM_TBL_PLANE_TEMPLATE + 0x40) {
      slot[bank][kPlaneReadTemplate][(address - RRM_TBL_PLANE_TEMPLATE) / 4] = data & 0x3FFFF;
    } else if (address == RRM_TBL_PLANE_TEMPLATE_LEN) {
      length[bank][kPlaneReadTemplate] = data > 16 ? 16 : data;
    } else if (address >= RRM_TBL_SENSE_DELTA && address < RRM_TBL_SENSE_DELTA + 5 * 4) {
      const int raw = int(data & 0x7F);
      delta[bank][(address - RRM_TBL_SENSE_DELTA) / 4] = raw >= 64 ? raw - 128 : raw;
    }
  }

  static unsigned encode(int number, bool sign_magnitude, unsigned width) {
    if (!sign_magnitude) return unsigned(number) & ((1u << width) - 1);
    const unsigned magnitude_max = (1u << (width - 1)) - 1;
    unsigned magnitude = unsigned(number < 0 ? -number : number);
    if (magnitude > magnitude_max) magnitude = magnitude_max;
    return (number < 0 ? (1u << (width - 1)) : 0u) | magnitude;
  }

  unsigned templateIndex(const Op& op) const {
    switch (op.type) {
      case kTypeSetOffsets: return RRM_TPL_SET_OFFSETS(op.pt);
      case kTypeSense: return RRM_TPL_SENSE;
      case kTypeDataOut: return RRM_TPL_DATA_OUT;
      case kTypeRestore: return RRM_TPL_RESTORE;
      case kTypePlaneRead: return kPlaneReadTemplate;
      default: return RRM_TPL_READ;
    }
  }

  unsigned firstCodeword(const Op& op) const {
    const unsigned both = op.mask | op.syn_mask;
    for (unsigned i = 0; i < 4; ++i)
      if (both & (1u << i)) return i;
    return 0;
  }

  uint8_t slotByte(uint32_t word, const Op& op, const Descriptor& d) const {
    const unsigned value = word & 0xFF;
    const unsigned kind = (word >> 8) & 7;
    const bool sign_magnitude = (word >> 11) & 1;
    const unsigned width = ((word >> 12) & 7) + 1;
    const unsigned shift = (word >> 15) & 7;
    // An op without a job is a RESTORE, whose address is its plane alone: 0 for the whole die.
    const bool none = op.ctx == kCtxNone;
    const unsigned plane = none ? op.plane : d.plane;
    const uint32_t row =
        none ? (op.plane << 26) : (d.plane << 26) | (d.block << 12) | (d.wordline << 2) | op.pt;
    const unsigned column = firstCodeword(op) * cw_bytes;
    switch (kind) {
      case RRM_SLOT_CONST: return uint8_t(value);
      case RRM_SLOT_ADDR:
        switch (value & 7) {
          case RRM_ADDR_ROW0: return uint8_t(row);
          case RRM_ADDR_ROW1: return uint8_t(row >> 8);
          case RRM_ADDR_ROW2: return uint8_t(row >> 16);
          case RRM_ADDR_ROW3: return uint8_t(row >> 24);
          case RRM_ADDR_COL0: return uint8_t(column);
          case RRM_ADDR_COL1: return uint8_t(column >> 8);
          case RRM_ADDR_LUN: return uint8_t(op.die >> 4);
          default: return uint8_t(plane);
        }
      case RRM_SLOT_LEVEL: {
        const unsigned level = value & 15;
        const int number = level < 15 ? op.offsets[level] : 0;
        return uint8_t(encode(number, sign_magnitude, width) << shift);
      }
      case RRM_SLOT_DELTA:
        return uint8_t(encode(delta[op.bank][op.sense], sign_magnitude, width) << shift);
      default: return 0;
    }
  }

  std::vector<Beat> build(const Op& op) const {
    const Descriptor d = op.ctx == kCtxNone ? Descriptor{} : descriptors.at(op.ctx);
    const unsigned t = templateIndex(op);
    const unsigned count = length[op.bank][t];
    uint8_t bytes[kSlots] = {};
    for (unsigned s = 0; s < count; ++s) bytes[s] = slotByte(slot[op.bank][t][s], op, d);

    Beat first;
    first.user = op.ctx | (op.gen << 9) | (op.seq << 13) | (op.type << 17) | (op.die << 20) |
                 (op.plane << 27);
    first.dest = op.die & 15;
    for (unsigned s = 0; s < kBeat0Slots; ++s) setField(first.data, 8 * s, 8, bytes[s]);
    setField(first.data, 96, 5, count);
    const bool two = op.type == kTypeDataOut || count > kBeat0Slots;
    first.last = !two;
    std::vector<Beat> beats{first};
    if (two) {
      Beat second;
      second.user = first.user;
      second.dest = first.dest;
      second.last = true;
      for (unsigned s = kBeat0Slots; s < kSlots; ++s)
        setField(second.data, 8 * (s - kBeat0Slots), 8, bytes[s]);
      if (op.type == kTypeDataOut) {
        const uint64_t buffer =
            (d.buffer + uint64_t(firstCodeword(op)) * cw_bytes) & ((1ULL << 48) - 1);
        setField(second.data, 32, 4, op.mask);
        setField(second.data, 36, 4, op.syn_mask);
        setField(second.data, 40, 1, op.soft);
        setField(second.data, 41, 3, op.slot);
        setField(second.data, 44, 4, op.slot_gen);
        setField(second.data, 48, 3, op.sense);
        setField(second.data, 51, 6, op.step);
        setField(second.data, 64, 48, buffer);
        setField(second.data, 112, 16, op.deadline);
      }
      beats.push_back(second);
    }
    return beats;
  }
};

struct TableWrite {
  unsigned bank;
  unsigned address;
  uint32_t data;
};

struct DescWrite {
  unsigned ctx;
  Word128 data;
};

// TESTBENCH
class Bench {
 public:
  Bench(VerilatedContext* context, unsigned contexts, unsigned cw_bytes, uint32_t seed)
      : top_(new Vrrm_cmd_build{context}), rng_(seed), contexts_(contexts) {
    model_.cw_bytes = cw_bytes;
    model_.descriptors.resize(contexts);
    top_->clk = 0;
    top_->rst_n = 0;
    top_->eval();
  }

  ~Bench() { top_->final(); }

  TestCount count;
  std::mt19937 rng_;

  unsigned random(unsigned limit) { return unsigned(rng_() % limit); }

  // Ready policy for m_op: percent of cycles with TREADY high.
  unsigned ready_percent = 100;
  // Chance in percent that a new op is offered when none is pending.
  unsigned offer_percent = 100;
  // Op generator restriction.
  enum class Mix { kAny, kOneBeat, kDataOut };
  Mix mix = Mix::kAny;

  std::deque<TableWrite> table_writes;
  std::deque<DescWrite> desc_writes;

  uint64_t cycle = 0;
  uint64_t accepted = 0;
  uint64_t sent = 0;
  uint64_t beats_sent = 0;
  uint64_t latency_exact = 0;
  uint64_t latency_two = 0;

  void reset(unsigned cycles) {
    top_->rst_n = 0;
    pending_.reset();
    for (unsigned i = 0; i < cycles; ++i) {
      driveIdle();
      top_->eval();
      if (i > 0) count.check(!top_->m_op_tvalid, "m_op idle in reset");
      tick();
    }
    expected_.clear();
    beat_index_ = 0;
    outstanding_ = 0;
    last_done_cycle_ = 0;
    prev_valid_ = false;
    top_->rst_n = 1;
  }

  Op randomOp() {
    for (;;) {
      Op op;
      const unsigned pick = random(100);
      if (mix == Mix::kDataOut) {
        op.type = kTypeDataOut;
      } else if (pick < 25) {
        op.type = kTypeSetOffsets;
      } else if (pick < 38) {
        op.type = kTypeRead;
      } else if (pick < 48) {
        op.type = kTypePlaneRead;
      } else if (pick < 60) {
        op.type = kTypeSense;
      } else if (pick < 90) {
        op.type = kTypeDataOut;
      } else {
        op.type = kTypeRestore;
      }
      op.ctx = op.type == kTypeRestore ? kCtxNone : random(contexts_);
      op.gen = random(16);
      op.seq = random(16);
      op.die = random(128);
      op.plane = op.type == kTypeRestore && random(3) == 0 ? 0 : random(4);
      op.pt = random(4);
      op.bank = random(2);
      op.step = random(64);
      for (auto& offset : op.offsets) offset = op.type == kTypeRestore ? 0 : int(random(128)) - 64;
      op.mask = random(16);
      op.syn_mask = random(4) == 0 ? 0 : random(16);
      op.soft = random(2);
      op.slot = random(8);
      op.slot_gen = random(16);
      op.sense = random(5);
      op.deadline = op.type == kTypeDataOut ? random(0x10000) : 0;
      if (mix == Mix::kOneBeat) {
        if (op.type == kTypeDataOut) continue;
        if (model_.length[op.bank][model_.templateIndex(op)] > kBeat0Slots) continue;
      }
      return op;
    }
  }

  void offer(const Op& op) { pending_.reset(new Op(op)); }
  bool idle() const { return !pending_ && expected_.empty(); }
  size_t queued() const { return expected_.size(); }
  Model& model() { return model_; }

  bool check_ready_every_cycle = false;
  bool expect_exact_latency = true;

  void step() {
    if (!pending_ && random(100) < offer_percent) pending_.reset(new Op(randomOp()));
    drive();
    top_->eval();

    // DRAIN TIME
    // An op counts its beats still to send, except in the cycle after its
    // acceptance, when its type gives the count. One cycle more when that op
    // is the only one held, because the queue ahead of it is empty.
    {
      unsigned drain = 0;
      for (size_t i = 0; i < expected_.size(); ++i) {
        const Expected& e = expected_[i];
        if (e.accept_cycle + 1 == cycle) {
          const unsigned type = (e.beats.front().user >> 17) & 7;
          drain += (type == kTypeDataOut || type == kTypeRestore) ? 2 : 1;
          if (i == 0) ++drain;
        } else {
          drain += unsigned(e.beats.size()) - (i == 0 ? beat_index_ : 0);
        }
      }
      count.check(top_->cmd_drain == drain, "cmd_drain follows the beats held");
    }

    // REQUEST SIDE
    const bool ready_expected = outstanding_ < kQueueCredits;
    count.check(bool(top_->opq_ready) == ready_expected, "opq_ready follows credits");
    if (check_ready_every_cycle) count.check(top_->opq_ready, "opq_ready sustained");
    const bool accept = pending_ && top_->opq_ready;

    // OUTPUT SIDE
    checkStable();
    const bool valid = top_->m_op_tvalid;
    const bool ready = top_->m_op_tready;
    if (valid) {
      if (expected_.empty()) {
        count.check(false, "m_op beat with no op outstanding");
      } else {
        Expected& front = expected_.front();
        if (!front.seen_valid) {
          front.seen_valid = true;
          front.first_valid_cycle = cycle;
          const uint64_t earliest = std::max(front.accept_cycle + 2, last_done_cycle_ + 1);
          if (expect_exact_latency) {
            count.check(cycle == earliest, "descriptor valid as soon as built and queue head free");
          }
          if (cycle == front.accept_cycle + 2) ++latency_two;
          ++latency_exact;
        }
      }
    }
    const bool sent_expected = valid && ready && top_->m_op_tlast;
    count.check(bool(top_->op_sent_valid) == sent_expected, "op_sent on the last beat only");
    if (valid && ready && !expected_.empty()) {
      Expected& front = expected_.front();
      const Beat& want = front.beats[beat_index_];
      Word128 got;
      for (unsigned i = 0; i < 4; ++i) got[i] = top_->m_op_tdata[i];
      const bool data_ok = got == want.data;
      if (!data_ok) {
        std::printf("beat %u of op user=%08x: got %s want %s\n", beat_index_, want.user,
                    hex(got).c_str(), hex(want.data).c_str());
      }
      count.check(data_ok, "m_op tdata");
      count.check(top_->m_op_tuser == want.user, "m_op tuser");
      count.check(top_->m_op_tdest == want.dest, "m_op tdest");
      count.check(bool(top_->m_op_tlast) == want.last, "m_op tlast");
      if (top_->op_sent_valid) count.check(top_->op_sent_die == front.die, "op_sent die");
      ++beats_sent;
      ++beat_index_;
      if (beat_index_ == front.beats.size()) {
        beat_index_ = 0;
        expected_.pop_front();
        --outstanding_;
        last_done_cycle_ = cycle;
        ++sent;
      }
    }

    // MODEL UPDATE, READS BEFORE THE WRITES OF THIS CYCLE
    if (accept) {
      Expected e;
      e.beats = model_.build(*pending_);
      e.die = pending_->die;
      e.accept_cycle = cycle;
      expected_.push_back(e);
      ++outstanding_;
      ++accepted;
      pending_.reset();
    }
    if (top_->tbl_wr_valid) {
      model_.tableWrite(top_->tbl_wr_bank, top_->tbl_wr_addr, top_->tbl_wr_data);
      table_writes.pop_front();
    }
    if (top_->desc_wr_valid) {
      const DescWrite& w = desc_writes.front();
      Descriptor& d = model_.descriptors.at(w.ctx);
      d.plane = unsigned(getField(w.data, kDscPlane, 2));
      d.block = unsigned(getField(w.data, kDscBlock, 14));
      d.wordline = unsigned(getField(w.data, kDscWordline, 10));
      d.buffer = getField(w.data, kDscBuffer, 48);
      desc_writes.pop_front();
    }

    savePrevious();
    tick();
  }

  // Output stall watchdog: descriptors must keep moving while TREADY is offered.
  bool drain(unsigned limit) {
    const unsigned saved_offer = offer_percent;
    offer_percent = 0;
    for (unsigned i = 0; i < limit; ++i) {
      if (idle() && table_writes.empty() && desc_writes.empty()) {
        offer_percent = saved_offer;
        return true;
      }
      step();
    }
    offer_percent = saved_offer;
    return false;
  }

 private:
  void driveIdle() {
    top_->opq_valid = 0;
    top_->m_op_tready = 0;
    top_->tbl_wr_valid = 0;
    top_->desc_wr_valid = 0;
  }

  void drive() {
    top_->opq_valid = pending_ ? 1 : 0;
    const Op op = pending_ ? *pending_ : Op{};
    if (pending_ || random(2)) {
      top_->opq_ctx = op.ctx;
      top_->opq_gen = op.gen;
      top_->opq_seq = op.seq;
      top_->opq_type = op.type;
      top_->opq_die = op.die;
      top_->opq_plane = op.plane;
      top_->opq_pt = op.pt;
      top_->opq_bank = op.bank;
      top_->opq_step = op.step;
      Word128 offsets{};
      for (unsigned l = 0; l < 15; ++l) setField(offsets, 7 * l, 7, unsigned(op.offsets[l]) & 0x7F);
      for (unsigned i = 0; i < 4; ++i) top_->opq_offsets[i] = offsets[i];
      top_->opq_mask = op.mask;
      top_->opq_syn_mask = op.syn_mask;
      top_->opq_soft = op.soft;
      top_->opq_slot = op.slot;
      top_->opq_slot_gen = op.slot_gen;
      top_->opq_sense = op.sense;
      top_->opq_deadline = op.deadline;
    }
    top_->m_op_tready = random(100) < ready_percent ? 1 : 0;

    top_->tbl_wr_valid = 0;
    if (!table_writes.empty() && random(4) != 0) {
      const TableWrite& w = table_writes.front();
      top_->tbl_wr_valid = 1;
      top_->tbl_wr_bank = w.bank;
      top_->tbl_wr_addr = w.address;
      top_->tbl_wr_data = w.data;
    }
    top_->desc_wr_valid = 0;
    if (!desc_writes.empty() && random(4) != 0) {
      const DescWrite& w = desc_writes.front();
      top_->desc_wr_valid = 1;
      top_->desc_wr_ctx = w.ctx;
      for (unsigned i = 0; i < 4; ++i) top_->desc_wr_data[i] = w.data[i];
    }
  }

  void checkStable() {
    if (!prev_valid_ || prev_ready_) return;
    bool same = top_->m_op_tvalid && top_->m_op_tuser == prev_user_ &&
                top_->m_op_tdest == prev_dest_ && bool(top_->m_op_tlast) == prev_last_;
    for (unsigned i = 0; i < 4; ++i) same = same && top_->m_op_tdata[i] == prev_data_[i];
    count.check(same, "m_op held while not ready");
  }

  void savePrevious() {
    prev_valid_ = top_->m_op_tvalid;
    prev_ready_ = top_->m_op_tready;
    prev_user_ = top_->m_op_tuser;
    prev_dest_ = top_->m_op_tdest;
    prev_last_ = top_->m_op_tlast;
    for (unsigned i = 0; i < 4; ++i) prev_data_[i] = top_->m_op_tdata[i];
  }

  void tick() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    ++cycle;
  }

  std::unique_ptr<Vrrm_cmd_build> top_;
  Model model_;
  unsigned contexts_;
  std::unique_ptr<Op> pending_;
  std::deque<Expected> expected_;
  unsigned beat_index_ = 0;
  unsigned outstanding_ = 0;
  uint64_t last_done_cycle_ = 0;
  bool prev_valid_ = false;
  bool prev_ready_ = false;
  uint32_t prev_user_ = 0;
  unsigned prev_dest_ = 0;
  bool prev_last_ = false;
  Word128 prev_data_{};
};

uint32_t randomSlotWord(std::mt19937& rng) {
  const unsigned kind_pick = rng() % 20;
  const unsigned kind = kind_pick < 18 ? kind_pick % 4 : 4 + rng() % 4;
  uint32_t word = rng() & 0x3FFFF;
  word = (word & ~(7u << 8)) | (kind << 8);
  return word;
}

void loadTables(Bench& bench, unsigned bank, bool short_templates) {
  std::mt19937& rng = bench.rng_;
  for (unsigned t = 0; t < RRM_TPL_COUNT; ++t) {
    for (unsigned s = 0; s < RRM_TPL_SLOTS; ++s)
      bench.table_writes.push_back({bank, RRM_TBL_TEMPLATE_SLOT(t, s), randomSlotWord(rng) | (rng() & 0xFFFC0000u)});
    unsigned length = rng() % 17;
    if (short_templates && t < 5) length = rng() % 13;
    if (!short_templates && rng() % 5 == 0) length = 17 + rng() % 100;
    bench.table_writes.push_back({bank, RRM_TBL_TEMPLATE_LENGTH(t), length});
  }
  for (unsigned s = 0; s < RRM_TPL_SLOTS; ++s)
    bench.table_writes.push_back(
        {bank, RRM_TBL_PLANE_TEMPLATE_SLOT(s), randomSlotWord(rng) | (rng() & 0xFFFC0000u)});
  {
    unsigned length = short_templates ? rng() % 13 : rng() % 17;
    if (!short_templates && rng() % 5 == 0) length = 17 + rng() % 100;
    bench.table_writes.push_back({bank, RRM_TBL_PLANE_TEMPLATE_LEN, length});
  }
  for (unsigned s = 0; s < RRM_SENSE_DELTAS; ++s)
    bench.table_writes.push_back({bank, RRM_TBL_SENSE_DELTA_ENTRY(s), uint32_t(rng())});
}

void loadDescriptors(Bench& bench, unsigned contexts, unsigned number) {
  for (unsigned i = 0; i < number; ++i) {
    DescWrite w;
    w.ctx = number == contexts ? i : unsigned(bench.rng_() % contexts);
    for (auto& word : w.data) word = bench.rng_();
    setField(w.data, kDscWidth, 128 - kDscWidth, 0);
    bench.desc_writes.push_back(w);
  }
}

void noiseWrites(Bench& bench, unsigned number) {
  static const unsigned kOther[] = {RRM_TBL_RETRY, RRM_TBL_RETRY_LEN, RRM_TBL_LEVEL_MAP, RRM_TBL_LLR};
  for (unsigned i = 0; i < number; ++i) {
    const unsigned pick = bench.rng_() % 4;
    unsigned address;
    if (pick == 0) {
      address = kOther[bench.rng_() % 4] + 4 * (bench.rng_() % 16);
    } else if (pick == 1) {
      address = RRM_TBL_SENSE_DELTA_ENTRY(5 + bench.rng_() % 3);
    } else if (pick == 2) {
      // Past the PLANE_READ length word, and unaligned inside the PLANE_READ window
      address = bench.rng_() % 2 ? RRM_TBL_PLANE_TEMPLATE_LEN + 4 * (1 + bench.rng_() % 47)
                                 : RRM_TBL_PLANE_TEMPLATE + 1 + bench.rng_() % 0x42;
      if ((address & 3) == 0) address += 1;
    } else {
      address = RRM_TBL_TEMPLATE_SLOT(bench.rng_() % 8, bench.rng_() % 16) + 1 + bench.rng_() % 3;
    }
    bench.table_writes.push_back({bench.rng_() % 2, address, uint32_t(bench.rng_())});
  }
}

}  // namespace

int main(int argc, char** argv) {
  unsigned contexts = 272;
  unsigned cw_bytes = 4608;
  uint32_t seed = 1;
  unsigned random_ops = 20000;
  for (int i = 1; i + 1 < argc; i += 2) {
    const std::string option = argv[i];
    const unsigned value = unsigned(std::strtoul(argv[i + 1], nullptr, 0));
    if (option == "--contexts") contexts = value;
    if (option == "--cw-bytes") cw_bytes = value;
    if (option == "--seed") seed = value;
    if (option == "--ops") random_ops = value;
  }

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randReset(2);
  Bench bench(context.get(), contexts, cw_bytes, seed);
  TestCount& count = bench.count;
  constexpr uint64_t kWatchdog = 2000000;

  bench.reset(4);

  // TABLES AND DESCRIPTORS
  loadTables(bench, 0, true);
  loadTables(bench, 1, false);
  loadDescriptors(bench, contexts, contexts);
  bench.offer_percent = 0;
  count.check(bench.drain(20000), "table and descriptor load finishes");

  // SINGLE OPS, EXACT LATENCY
  bench.ready_percent = 100;
  for (unsigned i = 0; i < 200; ++i) {
    bench.offer(bench.randomOp());
    bench.step();
    for (unsigned j = 0; j < 3; ++j) bench.step();
  }
  count.check(bench.drain(100), "single ops drain");
  count.check(bench.latency_two == 200, "every lone op valid two cycles after its request");

  // PLANE_READ AND RESTORE OF ONE PLANE
  // A PLANE_READ expands its own template, beside the READ template of the same bank. A
  // RESTORE has no job, so its plane byte and row bits [27:26] hold its plane and the rest of
  // its row is zero.
  {
    const uint32_t addr[] = {RRM_ADDR_ROW0, RRM_ADDR_ROW1, RRM_ADDR_ROW2, RRM_ADDR_ROW3,
                             RRM_ADDR_PLANE, RRM_ADDR_LUN};
    for (unsigned bank = 0; bank < 2; ++bank) {
      bench.table_writes.push_back({bank, RRM_TBL_PLANE_TEMPLATE_SLOT(0), RRM_SLOT_CONST_BYTE(0x60 + bank)});
      bench.table_writes.push_back({bank, RRM_TBL_TEMPLATE_SLOT(RRM_TPL_RESTORE, 0), RRM_SLOT_CONST_BYTE(0xEF)});
      bench.table_writes.push_back({bank, RRM_TBL_TEMPLATE_SLOT(RRM_TPL_READ, 0), RRM_SLOT_CONST_BYTE(0x30)});
      for (unsigned s = 0; s < 6; ++s) {
        bench.table_writes.push_back({bank, RRM_TBL_PLANE_TEMPLATE_SLOT(s + 1), RRM_SLOT_ADDR_BYTE(addr[s])});
        bench.table_writes.push_back(
            {bank, RRM_TBL_TEMPLATE_SLOT(RRM_TPL_RESTORE, s + 1), RRM_SLOT_ADDR_BYTE(addr[s])});
      }
      bench.table_writes.push_back({bank, RRM_TBL_PLANE_TEMPLATE_LEN, 7 + 6 * bank});
      bench.table_writes.push_back({bank, RRM_TBL_TEMPLATE_LENGTH(RRM_TPL_RESTORE), 7});
      bench.table_writes.push_back({bank, RRM_TBL_TEMPLATE_LENGTH(RRM_TPL_READ), 1});
    }
    count.check(bench.drain(2000), "PLANE_READ and RESTORE templates load");
    unsigned planes_seen = 0;
    for (unsigned i = 0; i < 32; ++i) {
      Op op = bench.randomOp();
      op.type = i % 2 ? kTypeRestore : kTypePlaneRead;
      op.ctx = i % 2 ? kCtxNone : op.ctx;
      op.plane = (i / 2) % 4;
      op.bank = (i / 8) % 2;
      if (op.type == kTypeRestore) op.offsets.fill(0);
      const std::vector<Beat> beats = bench.model().build(op);
      const Word128& data = beats.front().data;
      if (op.type == kTypeRestore) {
        count.check(getField(data, 0, 8) == 0xEF && getField(data, 8, 24) == 0 &&
                        getField(data, 32, 8) == (op.plane << 2) && getField(data, 40, 8) == op.plane,
                    "RESTORE of one plane: row bits [27:26] and the plane byte hold its plane");
        if (op.plane != 0) ++planes_seen;
      } else {
        count.check(getField(data, 0, 8) == 0x60 + op.bank && getField(data, 96, 5) == 7 + 6 * op.bank,
                    "PLANE_READ takes its own template of its bank");
        count.check(beats.size() == (op.bank ? 2u : 1u), "a PLANE_READ over 12 slots takes two beats");
      }
      count.check(((beats.front().user >> 27) & 3) == op.plane, "TUSER carries the op's plane");
      bench.offer(op);
      bench.step();
      for (unsigned j = 0; j < 3; ++j) bench.step();
    }
    count.check(planes_seen == 12, "RESTOREs of planes 1 to 3");
    count.check(bench.drain(200), "PLANE_READ and RESTORE ops drain");
  }

  // SUSTAINED ONE-BEAT OPS
  bench.mix = Bench::Mix::kOneBeat;
  bench.offer_percent = 100;
  for (unsigned i = 0; i < 6; ++i) bench.step();
  {
    bench.check_ready_every_cycle = true;
    const uint64_t start_beats = bench.beats_sent;
    for (unsigned i = 0; i < 500; ++i) bench.step();
    bench.check_ready_every_cycle = false;
    count.check(bench.beats_sent - start_beats == 500, "one beat per cycle with one-beat ops");
  }
  count.check(bench.drain(100), "one-beat burst drains");

  // SUSTAINED DATA_OUT OPS
  bench.mix = Bench::Mix::kDataOut;
  bench.offer_percent = 100;
  for (unsigned i = 0; i < 6; ++i) bench.step();
  {
    const uint64_t start_beats = bench.beats_sent;
    for (unsigned i = 0; i < 500; ++i) bench.step();
    count.check(bench.beats_sent - start_beats == 500, "one beat per cycle with two-beat ops");
  }
  count.check(bench.drain(100), "two-beat burst drains");

  // RANDOM TRAFFIC WITH BACKPRESSURE, TABLE AND DESCRIPTOR UPDATES, RESETS
  bench.mix = Bench::Mix::kAny;
  static const unsigned kReady[] = {100, 90, 50, 10, 0, 75};
  static const unsigned kOffer[] = {100, 30, 80, 100, 50, 100};
  uint64_t target = bench.accepted + random_ops;
  unsigned phase = 0;
  unsigned resets = 0;
  while (bench.accepted < target && bench.cycle < kWatchdog) {
    bench.ready_percent = kReady[phase % 6];
    bench.offer_percent = kOffer[(phase / 6 + phase) % 6];
    if (phase % 5 == 1) loadTables(bench, bench.rng_() % 2, bench.rng_() % 2);
    if (phase % 3 == 0) loadDescriptors(bench, contexts, 20);
    if (phase % 4 == 2) noiseWrites(bench, 30);
    const unsigned length = 200 + bench.rng_() % 800;
    for (unsigned i = 0; i < length; ++i) bench.step();
    if (phase % 9 == 8) {
      // Reset in mid-traffic, then an op in the first cycle after reset.
      bench.table_writes.clear();
      bench.desc_writes.clear();
      bench.reset(2 + bench.rng_() % 4);
      ++resets;
      bench.ready_percent = 100;
      const uint64_t before = bench.latency_two;
      bench.offer(bench.randomOp());
      bench.step();
      bench.step();
      bench.step();
      count.check(bench.latency_two == before + 1, "op accepted in the first cycle after reset");
    }
    ++phase;
  }
  count.check(bench.cycle < kWatchdog, "random traffic within the cycle watchdog");
  bench.ready_percent = 100;
  count.check(bench.drain(1000), "random traffic drains");
  count.check(resets > 0, "reset under traffic exercised");

  std::printf("cmd: %llu ops, %llu beats, %llu cycles, %u resets\n",
              (unsigned long long)bench.sent, (unsigned long long)bench.beats_sent,
              (unsigned long long)bench.cycle, resets);
  return count.finish();
}
