#include "top_env.h"

#include <algorithm>
#include <cstdio>
#include <sstream>

#include "Vrrm_top.h"
#include "verilated.h"

namespace rrm_dv {

extern bool g_lean_build;

namespace {

constexpr unsigned kChannels = 16;
constexpr unsigned kServiceSlack = 96;  // cycles for a returned die to drain its queue

enum Fault : unsigned {
  kFaultNone,
  kFaultStall,
  kFaultTimeout,
  kFaultCorrupt,
  kFaultLate,
  kFaultError,
  kFaultDiscard,  // a timed-out op that the channel gives up
};

int16_t wrap16(uint64_t value) { return int16_t(uint16_t(value)); }

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

// TEAM TEMPLATES
// Byte values are the harness's own, and encode nothing of a real part.
std::vector<Slot> makeTemplate(unsigned index, const QlcChannel& channel) {
  auto constant = [](unsigned value) {
    Slot s;
    s.kind = kSlotConst;
    s.value = value;
    return s;
  };
  auto address = [](unsigned selector) {
    Slot s;
    s.kind = kSlotAddr;
    s.value = selector;
    return s;
  };
  auto level = [](unsigned which, bool sign_magnitude, unsigned width, unsigned shift) {
    Slot s;
    s.kind = kSlotLevel;
    s.value = which;
    s.sign_magnitude = sign_magnitude;
    s.width = width;
    s.shift = shift;
    return s;
  };
  std::vector<Slot> slots;
  if (index < 4) {
    // Every field carries the whole legal range of -64 to +63, so that a level reaches the
    // die at the offset of its step. A 7-bit sign and magnitude field stops at -63.
    static const bool sign_magnitude[4] = {false, true, false, true};
    static const unsigned width[4] = {8, 8, 7, 8};
    static const unsigned shift[4] = {0, 0, 1, 0};
    slots.push_back(constant(0xd5));
    slots.push_back(constant(0x80 + index));
    slots.push_back(address(6));
    for (unsigned l : channel.pageLevels(index)) {
      slots.push_back(level(l, sign_magnitude[index], width[index], shift[index]));
    }
  } else if (index == 4) {
    slots = {constant(0x00), address(4), address(5), address(0), address(1),
             address(2), address(3), address(6), constant(0x30)};
  } else if (index == 5) {
    Slot delta;
    delta.kind = kSlotDelta;
    slots = {constant(0x00), delta, address(0), address(1), address(2), address(3), constant(0x3a)};
  } else if (index == 6) {
    slots = {constant(0x05), address(4), address(5), address(0), address(1),
             address(2), address(3), address(7), constant(0xe0)};
  } else {
    slots.push_back(constant(0xd4));
    for (unsigned l = 0; l < kQlcLevels; ++l) slots.push_back(level(l, false, 8, 0));
  }
  return slots;
}

// Queue command and address of one plane of a multi-plane read
std::vector<Slot> makePlaneReadTemplate() {
  std::vector<Slot> slots;
  auto constant = [](unsigned value) {
    Slot s;
    s.kind = kSlotConst;
    s.value = value;
    return s;
  };
  slots.push_back(constant(0x00));
  for (unsigned selector : {0u, 1u, 2u, 3u, 7u, 6u}) {
    Slot s;
    s.kind = kSlotAddr;
    s.value = selector;
    slots.push_back(s);
  }
  slots.push_back(constant(0x32));
  return slots;
}

QlcSettings channelSettings(const EnvOptions& options) {
  QlcSettings settings;
  settings.seed = options.seed;
  settings.codeword_bits = options.codeword_bits;
  return settings;
}

}  // namespace

// CONSTRUCTION
TopEnv::TopEnv(const EnvOptions& opts)
    : options(opts),
      channel(channelSettings(opts)),
      rng(opts.seed * 0x9e3779b97f4a7c15ULL + 7),
      stripes(channel),
      axi(opts.seed, AxiOptions{opts.axi_stall}),
      context_(new VerilatedContext),
      code_(opts.codeword_bits),
      decoder_(code_) {
  context_->randReset(2);
  context_->randSeed(int(opts.seed % 1000003) + 1);
  context_->fatalOnError(false);
  context_->errorLimit(1000000);
  dut_.reset(new Vrrm_top(context_.get(), "TOP"));
  for (unsigned t = 0; t < 8; ++t) templates_[t] = makeTemplate(t, channel);
  plane_template_ = makePlaneReadTemplate();
  dies_.resize(options.die_count);
  die_sense_.resize(options.die_count);
  soft_built = !g_lean_build;
  xor_built = !g_lean_build;
  soft_fw.reset();
  slot_owner_.fill(-1);
  slot_gen_.fill(-1);
  axi.report = [this](const std::string& what) { error("m_axi: " + what); };
  for (Die& die : dies_) {
    for (auto& offset : die.offsets[0]) offset = int8_t(int(rng() % 41) - 20);
    for (unsigned p = 1; p < kPlanes; ++p) die.offsets[p] = die.offsets[0];
  }
  dut_->clk = 0;
  dut_->rst_n = 0;
  dut_->eval();
}

TopEnv::~TopEnv() { dut_->final(); }

void TopEnv::error(const std::string& message) {
  ++errors_;
  if (errors_ <= 40) {
    std::printf("  ERROR cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), message.c_str());
  }
}

unsigned TopEnv::pick(unsigned min, unsigned max) {
  return max <= min ? min : min + unsigned(rng() % (max - min + 1));
}

bool TopEnv::chance(unsigned per_100000) { return per_100000 && rng() % 100000 < per_100000; }

// CLOCK
void TopEnv::drive() {
  Vrrm_top& d = *dut_;
  d.rst_n = in_reset_ ? 0 : 1;

  // s_req
  if (!req_valid_ && !in_reset_ && !req_queue_.empty()) {
    const int pace = req_queue_.front().pace;
    const bool offer = pace >= 0 ? cycle_ >= req_handshake_cycle_ + 1 + uint64_t(pace)
                                 : first_cycle_probe || percent() >= options.req_gap;
    if (offer) {
      req_current_ = req_queue_.front();
      req_queue_.pop_front();
      req_valid_ = true;
    }
  }
  d.s_req_tvalid = req_valid_;
  d.s_req_tlast = req_valid_ && req_current_.last;
  toPort(d.s_req_tdata, req_valid_ ? req_current_.encode() : Beat128{});

  // s_erase
  if (!erase_valid_ && !in_reset_ && !erase_queue_.empty()) {
    erase_current_ = erase_queue_.front();
    erase_queue_.pop_front();
    erase_valid_ = true;
  }
  d.s_erase_valid = erase_valid_;
  d.s_erase_data = erase_valid_ ? (erase_current_.first & 0x7f) | ((erase_current_.second & 0x3fff) << 7) : 0;

  // s_opst
  if (!opst_valid_ && !in_reset_ && !status_queue_.empty() && (first_cycle_probe || percent() >= options.opst_gap)) {
    opst_current_ = status_queue_.front();
    status_queue_.pop_front();
    opst_valid_ = true;
  }
  d.s_opst_tvalid = opst_valid_;
  toPort(d.s_opst_tdata, opst_valid_ ? opst_current_.beat : Beat128{});

  // s_hdec, never presented at or after the decode deadline
  if (!hdec_valid_ && !in_reset_ && (first_cycle_probe || percent() >= options.hdec_gap)) {
    for (size_t i = 0; i < reports_.size(); ++i) {
      Report& r = reports_[i];
      if (r.due > cycle_) continue;
      if (wrap16(uint64_t(r.deadline) - usec_raw_) <= 0) continue;
      hdec_current_ = r;
      reports_.erase(reports_.begin() + long(i));
      hdec_valid_ = true;
      const Report& shown = hdec_current_;
      if (shown.write_buffer && shown.report.pass) writeDecoded(shown.address, shown.buffer);
      if (options.verbose && shown.report.ctx >= kMemberBase) {
        std::printf("  member decode ctx %u die %u cw %u pass %u buffer %s at %llu\n", shown.report.ctx,
                    shown.address.die, shown.report.codeword, unsigned(shown.report.pass), hex(shown.buffer).c_str(),
                    static_cast<unsigned long long>(cycle_));
      }
      break;
    }
  }
  d.s_hdec_valid = hdec_valid_;
  d.s_hdec_data = hdec_valid_ ? hdec_current_.report.encode() : 0;

  // soft sense data, soft decoder, buffer memory
  driveSoft();
  axi.drive(d, in_reset_);

  // output readies
  cpl_ready_ = percent() >= options.cpl_stall;
  d.m_cpl_tready = cpl_ready_;

  // APB
  if (!apb_active_ && !in_reset_ && !apb_queue_.empty()) {
    apb_current_ = apb_queue_.front();
    apb_queue_.pop_front();
    apb_active_ = true;
    apb_access_ = false;
  }
  d.s_apb_psel = apb_active_;
  d.s_apb_penable = apb_active_ && apb_access_;
  d.s_apb_pwrite = apb_active_ && apb_current_.write;
  d.s_apb_paddr = apb_active_ ? apb_current_.address : 0;
  d.s_apb_pwdata = apb_active_ ? apb_current_.data : 0;
  d.s_apb_pstrb = apb_active_ && apb_current_.write ? apb_current_.strobe : 0;
  d.s_apb_pprot = 0;
  first_cycle_probe = false;
}

void TopEnv::tick() {
  Vrrm_top& d = *dut_;
  drive();
  d.clk = 0;
  d.m_op_tready = 0;
  d.eval();

  // m_op ready depends on the die in the header: one free buffer per die
  op_ready_ = false;
  if (d.m_op_tvalid && !in_reset_) {
    const OpHeader h = OpHeader::decode(d.m_op_tuser);
    const bool die_free = h.die < dies_.size() && !dies_[h.die].buffer_full;
    op_ready_ = (op_partial_ || die_free) && percent() >= options.op_stall;
  }
  d.m_op_tready = op_ready_;
  d.eval();
  sample();

  context_->timeInc(1);
  d.clk = 1;
  d.eval();
  context_->timeInc(1);
  ++cycle_;

  if (context_->errorCount() != 0 || context_->gotError()) {
    context_->errorCount(0);
    context_->gotError(false);
    error("assertion failed in the bound checkers");
  }

  const unsigned raw = d.usec_count;
  if (raw != usec_raw_) usec_change_cycle_ = cycle_;
  if (in_reset_) {
    usec_raw_ = raw;
  } else {
    usec_ += uint16_t(raw - usec_raw_);
    usec_raw_ = raw;
  }
  if (!in_reset_) advanceModels();
  if ((cycle_ & 1023) == 0 && !in_reset_) checkBounds();
}

void TopEnv::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) tick();
}

bool TopEnv::runUntil(const std::function<bool()>& done, uint64_t max_cycles, const char* what) {
  const uint64_t limit = std::min(max_cycles, options.watchdog);
  for (uint64_t i = 0; i < limit; ++i) {
    if (done()) return true;
    tick();
  }
  if (done()) return true;
  error(std::string("watchdog: ") + what + " not reached");
  return false;
}

// SAMPLING
void TopEnv::sample() {
  Vrrm_top& d = *dut_;
  const bool out_of_reset = !in_reset_;

  if (out_of_reset) {
    if (!soft_built && d.m_llr_tvalid) error("m_llr valid in a build without the soft path");
    if (!soft_built && !xor_built &&
        (d.m_axi_awvalid || d.m_axi_wvalid || d.m_axi_arvalid || d.m_axi_bready || d.m_axi_rready)) {
      error("m_axi active in a build without the soft path and XOR recovery");
    }
    if (!soft_built && (d.s_sense_tready || d.s_sdec_ready)) {
      error("soft input ready in a build without the soft path");
    }
    if (!d.s_opst_tready) error("s_opst not ready out of reset");
  }
  axi.sample(d, in_reset_, cycle_);
  sampleSoft();

  // erase before request: a same-cycle pair is left open by the model
  if (erase_valid_ && d.s_erase_ready) {
    if (in_reset_) error("s_erase accepted during reset");
    model.erase(erase_current_.first, erase_current_.second, cycle_);
    erase_valid_ = false;
  }

  if (req_valid_) {
    if (d.s_req_tready) {
      if (in_reset_) error("s_req accepted during reset");
      const Request& r = req_current_;
      const bool idle = r.die < dies_.size() && dieIdle(r.die);
      const RefModel::Intake intake = model.request(r, cycle_, usec_);
      if (intake == RefModel::Intake::kAccepted) {
        accept_cycle[r.tag] = cycle_;
        first_op_cycle.erase(r.tag);
        plane_reads.erase(r.tag);
        if (r.die < dies_.size() && dies_[r.die].out_of_service) model.job(r.tag)->die_fault = true;
        PlaneGroup* group = model.groupOf(r.tag);
        if (group && model.job(r.tag)->place == 0) group->die_idle = idle;
      }
      req_handshake_cycle_ = cycle_;
      req_valid_ = false;
    } else if (!in_reset_) {
      ++req_stall_cycles;
    }
  }

  if (opst_valid_ && d.s_opst_tready) {
    if (in_reset_) error("s_opst accepted during reset");
    if (opst_current_.good) {
      OpHeader h;
      h.ctx = unsigned(opst_current_.beat.get(0, 9));
      h.gen = unsigned(opst_current_.beat.get(9, 4));
      h.seq = unsigned(opst_current_.beat.get(13, 4));
      h.type = unsigned(opst_current_.beat.get(17, 3));
      h.die = unsigned(opst_current_.beat.get(20, 7));
      if (h.die < dies_.size()) {
        Die& die = dies_[h.die];
        const bool matches = die.outstanding && die.issue_header.ctx == h.ctx &&
                             die.issue_header.gen == h.gen && die.issue_header.seq == h.seq &&
                             die.issue_header.type == h.type;
        if (matches) {
          die.outstanding = false;
          last_status_cycle_ = cycle_;
          status_cycle[h.ctx] = cycle_;
          if (die.issue_record < ops.size() && ops[die.issue_record].header.ctx == h.ctx &&
              ops[die.issue_record].header.seq == h.seq && ops[die.issue_record].status_cycle == 0) {
            ops[die.issue_record].status_cycle = cycle_;
          }
          const bool ok = opst_current_.beat.get(27, 2) == 0;
          if (!ok) {
            die.known_mask.fill(0);
          } else if (!die.issue_faulted) {
            for (unsigned p = 0; p < kPlanes; ++p) {
              if (!((die.issue_planes >> p) & 1)) continue;
              for (unsigned l = 0; l < kQlcLevels; ++l) {
                if ((die.issue_mask >> l) & 1) die.known[p][l] = die.issue_values[l];
              }
              die.known_mask[p] |= die.issue_mask;
            }
          }
          if (h.ctx < 256) model.onGroupStatus(h.ctx, h.type, ok, cycle_);
          if (h.ctx < 256 && soft_built) onSoftStatus(h.ctx, ok);
          if (opst_current_.beat.get(27, 2) == 1) ++model.count[kCntOpError];
        } else {
          ++model.count[kCntStaleStatus];
        }
        if (die.out_of_service && opst_current_.token == die.token) {
          die.service_end = cycle_ + kServiceSlack;
        }
      }
    } else {
      ++model.count[kCntCorruptStatus];
    }
    opst_valid_ = false;
  }

  if (hdec_valid_ && d.s_hdec_ready) {
    if (in_reset_) error("s_hdec accepted during reset");
    const DecodeReport& r = hdec_current_.report;
    auto key = std::make_pair(r.ctx, r.gen);
    if (open_decodes_[key] > 0) --open_decodes_[key];
    JobModel* j = r.ctx < 256 ? model.job(r.ctx) : nullptr;
    if (j && j->generation == int(r.gen)) {
      const Die* die = j->request.die < dies_.size() ? &dies_[j->request.die] : nullptr;
      if (die && die->outstanding && die->issue_header.type == kOpDataOut && die->issue_header.ctx == r.ctx &&
          die->issue_header.gen == r.gen) {
        ++decodes_before_status;
      }
      model.onDecodeMetrics(r.ctx, r.codeword, r.syndrome, r.ones);
      model.onDecode(r.ctx, r.codeword, hdec_current_.decode_class);
      noteLadderEnd(r.ctx);
    } else if (r.ctx < 256) {
      ++model.count[kCntStaleDecode];
    } else {
      auto member = members.find(r.ctx);
      if (member != members.end() && member->second.generation == int(r.gen)) {
        model.onMemberDecodeMetrics(r.ctx, r.codeword, r.syndrome, r.ones);
        model.onMemberDecode(r.ctx, r.codeword, hdec_current_.decode_class);
      }
    }
    if (wrap16(uint64_t(hdec_current_.deadline) - usec_raw_) < 0) {
      error("harness decoder reported past its deadline (s_hdec held not ready)");
    }
    hdec_valid_ = false;
  }

  if (d.m_op_tvalid && op_ready_) {
    if (in_reset_) error("m_op transfer during reset");
    onOpBeat(fromPort<4>(d.m_op_tdata), d.m_op_tuser, d.m_op_tdest, d.m_op_tlast);
  }

  if (d.m_cpl_tvalid && cpl_ready_) {
    if (in_reset_) error("m_cpl transfer during reset");
    const Completion c = Completion::decode(fromPort<4>(d.m_cpl_tdata));
    JobModel* j = model.job(c.tag);
    if (j) {
      // No completion while a decode of the job can still write its buffer
      for (const Report& r : reports_) {
        if (r.report.ctx == c.tag && int(r.report.gen) == j->generation &&
            wrap16(uint64_t(r.deadline) - usec_raw_) > 0) {
          error("tag " + std::to_string(c.tag) + " completed while a decode of codeword " +
                std::to_string(r.report.codeword) + " can still report before its deadline");
          break;
        }
      }
      if (hdec_valid_ && hdec_current_.report.ctx == c.tag && int(hdec_current_.report.gen) == j->generation) {
        error("tag " + std::to_string(c.tag) + " completed while its decode result is on s_hdec");
      }
      if (c.status == kDeadline) {
        const uint64_t late = usec_ > j->deadline_usec ? usec_ - j->deadline_usec : 0;
        deadline_lateness_max = std::max(deadline_lateness_max, late);
      }
      if (c.status == kAborted && j->abort_seen) {
        const uint64_t latency = cycle_ - j->abort_cycle;
        abort_latency.push_back(latency);
        abort_latency_max = std::max(abort_latency_max, latency);
      }
    }
    const std::string why = checkSoftCompletion(c, j) ? "" : model.onCompletion(c, cycle_, usec_);
    if (!why.empty()) error("completion mismatch: " + why);
    reportGroupErrors();
    completions.push_back(c);
    completion_cycles.push_back(cycle_);
    last_completion_cycle_ = cycle_;
    bound_reported_.erase(c.tag);
    if (options.verbose) {
      std::printf("  cpl tag %u %s pass %x method %u hit %u reads %u step %u at %llu\n", c.tag,
                  statusName(c.status), c.pass, c.method, c.hit, c.reads, c.table_step,
                  static_cast<unsigned long long>(cycle_));
    }
  }

  // APB access phase
  if (apb_active_) {
    if (apb_access_ && d.s_apb_pready) {
      if (in_reset_) error("APB access completed during reset");
      ApbOp op = apb_current_;
      const uint32_t data = d.s_apb_prdata;
      const bool slverr = d.s_apb_pslverr;
      apb_active_ = false;
      apb_access_ = false;
      if (op.done) op.done(data, slverr);
    } else {
      apb_access_ = true;
    }
  }
}

// OP DESCRIPTORS
void TopEnv::onOpBeat(const Beat128& data, uint32_t user, unsigned dest, bool last) {
  const OpHeader h = OpHeader::decode(user);
  if (!op_partial_) {
    op_building_ = OpDescriptor();
    op_building_.header = h;
    op_building_.channel = dest;
    op_building_.slot_count = unsigned(data.get(96, 5));
    for (unsigned i = 0; i < 12; ++i) op_building_.bytes[i] = uint8_t(data.get(8 * i, 8));
    op_building_.beats = 1;
    if (data.get(101, 27) != 0) op_building_.reserved_clear = false;
    for (unsigned i = std::min(op_building_.slot_count, 12u); i < 12; ++i) {
      if (op_building_.bytes[i] != 0) op_building_.reserved_clear = false;
    }
    op_first_beat_cycle_ = cycle_;
    if (h.ctx < 256) first_op_cycle.emplace(h.ctx, cycle_);
    if (h.ctx < 256 && h.type == kOpSense) sense_issue_cycle_[h.ctx] = cycle_;
    ops.push_back({cycle_, h});
  } else {
    if (h.ctx != op_building_.header.ctx || h.gen != op_building_.header.gen ||
        h.seq != op_building_.header.seq || h.type != op_building_.header.type ||
        h.die != op_building_.header.die || dest != op_building_.channel) {
      error("m_op header changes inside a descriptor");
    }
    for (unsigned i = 0; i < 4; ++i) op_building_.bytes[12 + i] = uint8_t(data.get(8 * i, 8));
    op_building_.decode_mask = unsigned(data.get(32, 4));
    op_building_.syndrome_mask = unsigned(data.get(36, 4));
    op_building_.soft = data.get(40, 1);
    op_building_.soft_fields = unsigned(data.get(41, 10));
    op_building_.step = unsigned(data.get(51, 6));
    op_building_.buffer = data.get(64, 48);
    op_building_.deadline = unsigned(data.get(112, 16));
    ++op_building_.beats;
    ops.back().decode_mask = op_building_.decode_mask;
    ops.back().syndrome_mask = op_building_.syndrome_mask;
    ops.back().step = op_building_.step;
    if (data.get(57, 7) != 0) op_building_.reserved_clear = false;
    if (h.type != kOpDataOut && data.get(32, 96) != 0) op_building_.reserved_clear = false;
    for (unsigned i = std::max(op_building_.slot_count, 12u); i < 16; ++i) {
      if (op_building_.bytes[i] != 0) op_building_.reserved_clear = false;
    }
  }
  if (!last) {
    if (op_building_.beats >= 2) {
      error("m_op descriptor longer than two beats");
    }
    op_partial_ = true;
    return;
  }
  op_partial_ = false;
  const bool needs_second = op_building_.slot_count > 12 || h.type == kOpDataOut;
  if (needs_second != (op_building_.beats == 2)) {
    error("m_op descriptor of type " + std::to_string(h.type) + " with " +
          std::to_string(op_building_.slot_count) + " slots has " +
          std::to_string(op_building_.beats) + " beats");
  }
  acceptOp(op_building_);
}

void TopEnv::acceptOp(OpDescriptor& op) {
  const OpHeader& h = op.header;
  if (h.die >= dies_.size()) {
    error("m_op for die " + std::to_string(h.die) + " outside the die count");
    return;
  }
  Die& die = dies_[h.die];
  if (op.channel != h.die % kChannels) error("m_op TDEST is not die mod 16");
  if (!op.reserved_clear) error("m_op reserved or unused bits set");
  if (die.outstanding && cycle_ - die.issue_cycle < usecCycles(model.config.op_timeout)) {
    error("second op issued to die " + std::to_string(h.die) + " while one is outstanding");
  }
  if (die.buffer_full) error("m_op accepted into a full die buffer");
  const bool member = xor_built && h.ctx >= kMemberBase && h.ctx < kMemberBase + kMemberContexts;
  trackIssue(die, op, h.ctx < 256 ? model.job(h.ctx) : nullptr);
  // COUNTER 27 counts at issue, when every PLANE_READ of the operation has reached the die
  if (h.type == kOpRead && die.noted_count) ++plane_ops;
  if (stuck_channel[h.die % kChannels]) {
    die.known_mask.fill(0);
    die.issue_faulted = true;
    JobModel* stuck_job = h.ctx < 256 ? model.job(h.ctx) : nullptr;
    if (stuck_job) {
      stuck_job->op_fault = true;
      model.onOpFault(h.ctx);
      model.onGroupTimeout(h.ctx, cycle_);
    }
    markDieFault(h.die, 0);
  }

  if (h.type == kOpRestore) {
    if (h.ctx != kCtxNone) error("RESTORE carries a context");
    if (!model.config.planeIndependent() && h.plane != 0) error("RESTORE of the whole die names a plane");
  } else if (member) {
    if (h.type == kOpPlaneRead) error("PLANE_READ for an XOR member read");
    onMemberOp(h.die, op);
  } else if (h.type > kOpPlaneRead) {
    error("m_op with reserved op type");
  } else {
    JobModel* j = h.ctx < 256 ? model.job(h.ctx) : nullptr;
    if (!j) {
      error("op type " + std::to_string(h.type) + " for context " + std::to_string(h.ctx) +
            " that is not live");
    } else {
      if (j->request.die != h.die) error("op for the wrong die");
      if (h.plane != (j->request.plane & 3)) {
        error("op type " + std::to_string(h.type) + " of tag " + std::to_string(h.ctx) + " names plane " +
              std::to_string(h.plane) + ", its request plane " + std::to_string(j->request.plane & 3));
      }
      if (j->generation < 0) {
        j->generation = int(h.gen);
      } else if (j->generation != int(h.gen)) {
        error("op generation changes within a job");
      }
      const std::string why = model.onGroupOp(h.ctx, h.type, op_first_beat_cycle_);
      if (!why.empty()) error(why);
      model.onStepOp(h.ctx);
      if (soft_built && j->generation == int(h.gen)) onSoftOp(op, *j);
    }
  }
  if (h.type == kOpDataOut) {
    const uint64_t expected = uint64_t(model.config.dec_deadline) + usec_raw_;
    const int16_t early = wrap16(expected - op.deadline);
    if (early < 0 || early > 4) {
      error("DATA_OUT deadline " + std::to_string(op.deadline) + ", expected about " +
            std::to_string(expected & 0xffff));
    }
    JobModel* j = h.ctx < 256 ? model.job(h.ctx) : nullptr;
    if (j) j->data_out_dec = int(model.config.dec_deadline);
    const unsigned masks = op.decode_mask | op.syndrome_mask;
    if (member && masks) {
      unsigned first = 0;
      while (!((masks >> first) & 1)) ++first;
      const uint64_t buffer = soft_fw.scratch + uint64_t(h.ctx - kMemberBase) * 4 * dutBytes() + first * dutBytes();
      if (op.buffer != (buffer & ((1ULL << 48) - 1))) {
        error("member DATA_OUT buffer " + hex(op.buffer) + ", expected " + hex(buffer));
      }
    } else if (j && masks) {
      unsigned first = 0;
      while (!((masks >> first) & 1)) ++first;
      const uint64_t buffer = j->request.buffer + uint64_t(first) * (options.dut_codeword_bits / 8);
      if (op.buffer != (buffer & ((1ULL << 48) - 1))) {
        error("DATA_OUT buffer " + hex(op.buffer) + ", expected " + hex(buffer));
      }
    }
    if (op.soft && (!soft_built || member)) error("DATA_OUT to a soft slot in a build or job without soft read");
    if (!op.soft && op.soft_fields != 0) error("DATA_OUT soft fields set for a hard decode");
    if (op.decode_mask & op.syndrome_mask) error("DATA_OUT masks overlap");
  }
  die.buffer_full = true;
  die.buffered = op;
  die.outstanding = true;
  die.issue_cycle = cycle_;
  die.issue_header = h;
  die.issue_record = ops.empty() ? 0 : ops.size() - 1;
}

void TopEnv::checkSlots(const OpDescriptor& op, const JobModel* job, LevelOffsets* levels,
                        unsigned* level_mask, const std::vector<Slot>* bank_slots) {
  unsigned index = 0;
  switch (op.header.type) {
    case kOpSetOffsets:
      index = op.bytes[1] >= 0x80 && op.bytes[1] < 0x84 ? op.bytes[1] - 0x80 : 0;
      if (job && index != job->request.page_type) error("SET_OFFSETS template of another page type");
      break;
    case kOpRead:
      index = 4;
      break;
    case kOpSense:
      index = 5;
      break;
    case kOpDataOut:
      index = 6;
      break;
    default:
      index = 7;
      break;
  }
  const std::vector<Slot>& slots =
      bank_slots ? *bank_slots : op.header.type == kOpPlaneRead ? plane_template_ : templates_[index];
  if (op.slot_count != slots.size()) {
    std::string bytes;
    for (unsigned i = 0; i < std::min(op.slot_count, 16u); ++i) bytes += " " + hex(op.bytes[i]);
    error("op type " + std::to_string(op.header.type) + " has " + std::to_string(op.slot_count) +
          " slots, template has " + std::to_string(slots.size()) + ", bytes" + bytes);
    return;
  }
  unsigned first_cw = 0;
  if (job) {
    unsigned masks = op.header.type == kOpDataOut ? (op.decode_mask | op.syndrome_mask) : 0;
    if (op.header.type == kOpRead) {
      for (const Ladder& l : job->ladders) {
        masks = l.failing | l.syndromeMask();
        break;
      }
    }
    while (masks && !((masks >> first_cw) & 1)) ++first_cw;
  }
  for (unsigned s = 0; s < slots.size(); ++s) {
    const Slot& slot = slots[s];
    const uint8_t byte = op.bytes[s];
    std::string what;
    if (slot.kind == kSlotConst) {
      if (byte != slot.value) what = "constant";
    } else if (slot.kind == kSlotAddr) {
      if (!job) {
        what = "address without a job";
      } else {
        const Request& r = job->request;
        const uint32_t row = (uint32_t(r.plane & 3) << 26) | (uint32_t(r.block & 0x3fff) << 12) |
                             (uint32_t(r.wordline & 0x3ff) << 2) | (r.page_type & 3);
        const uint32_t column = first_cw * (options.dut_codeword_bits / 8);
        unsigned expected = 0;
        switch (slot.value & 7) {
          case 0: case 1: case 2: case 3:
            expected = (row >> (8 * (slot.value & 3))) & 0xff;
            break;
          case 4:
            expected = column & 0xff;
            break;
          case 5:
            expected = (column >> 8) & 0xff;
            break;
          case 6:
            expected = r.die / kChannels;
            break;
          default:
            expected = r.plane;
            break;
        }
        const bool read_column = op.header.type == kOpRead && (slot.value & 7) >= 4 && (slot.value & 7) <= 5 && byte == 0;
        if (byte != expected && !read_column) {
          what = "address selector " + std::to_string(slot.value) + " expected " + hex(expected);
        }
      }
    } else if (slot.kind == kSlotLevel) {
      const unsigned mask = (1u << slot.width) - 1;
      const unsigned value_field = (byte >> slot.shift) & mask;
      if ((byte & ~(mask << slot.shift) & 0xff) != 0) what = "bits outside the level field";
      int value = 0;
      if (slot.sign_magnitude) {
        const unsigned magnitude = value_field & (mask >> 1);
        value = (value_field >> (slot.width - 1)) ? -int(magnitude) : int(magnitude);
      } else {
        value = signExtend(value_field, slot.width);
      }
      if (levels) (*levels)[slot.value & 15] = int8_t(value);
      if (level_mask) *level_mask |= 1u << (slot.value & 15);
    }
    if (!what.empty()) {
      error("op type " + std::to_string(op.header.type) + " slot " + std::to_string(s) + " byte " +
            hex(byte) + ": " + what);
    }
  }
}

// SEQUENCERS
void TopEnv::startOp(unsigned index) {
  Die& die = dies_[index];
  die.current = die.buffered;
  die.buffer_full = false;
  die.busy = true;
  const OpDescriptor& op = die.current;
  const OpHeader& h = op.header;
  JobModel* j = h.ctx < 256 ? model.job(h.ctx) : nullptr;
  if (j && j->generation != int(h.gen)) j = nullptr;
  auto member_it = members.find(h.ctx);
  const bool member = h.ctx >= kMemberBase && member_it != members.end();
  JobModel* slot_job = member ? &member_it->second.job : j;

  unsigned latency = 0;
  switch (h.type) {
    case kOpSetOffsets:
    case kOpRestore:
    case kOpPlaneRead:
      latency = pick(options.set_min, options.set_max);
      break;
    case kOpRead:
    case kOpSense:
      latency = pick(options.read_min, options.read_max);
      break;
    default:
      latency = pick(options.data_out_min, options.data_out_max);
      break;
  }

  // Fault draw, at most one per op
  die.fault = kFaultNone;
  if (h.type != kOpRestore) {
    const FaultRates& f = options.faults;
    const uint64_t draw = rng() % 100000;
    uint64_t edge = f.stall;
    if (draw < edge) {
      die.fault = kFaultStall;
    } else if (draw < (edge += f.timeout)) {
      die.fault = kFaultTimeout;
    } else if (draw < (edge += f.corrupt)) {
      die.fault = kFaultCorrupt;
    } else if (draw < (edge += f.late)) {
      die.fault = kFaultLate;
    } else if (draw < (edge += f.error)) {
      die.fault = kFaultError;
    }
  }
  unsigned forced = 0;
  die.fault_data = false;
  die.status_delay = 0;
  if (forcedFault(index, h.type, forced, &die.fault_data, &die.status_delay)) die.fault = forced;
  if (die.fault == kFaultStall) latency += pick(1, 4096);
  die.finish = cycle_ + latency;
  const bool faulted = die.fault != kFaultNone && die.fault != kFaultStall;
  if (faulted) {
    // the block will see an error or a timeout, after which nothing on the die is known
    die.known_mask.fill(0);
    die.issue_faulted = true;
  }
  if (faulted && j) {
    model.onOpFault(h.ctx);
    if (die.fault == kFaultError) {
      j->op_error = true;
    } else {
      j->op_fault = true;
      model.onGroupTimeout(h.ctx, cycle_);
      markDieFault(index, 0);
      // an op of a soft step ends the step when the block times it out
      auto tail = soft.find(h.ctx);
      if (tail != soft.end() && tail->second.started && tail->second.generation == j->generation) {
        tail->second.timeout_cycle = die.issue_cycle + usecCycles(model.config.op_timeout);
        tail->second.timeout_usec = usec_ - (cycle_ - die.issue_cycle) / model.config.usec_div + model.config.op_timeout;
      }
    }
  } else if (faulted && die.fault != kFaultError) {
    markDieFault(index, 0);
  }

  // Effects on the die
  if (die.noted_count && h.type != kOpPlaneRead && h.type != kOpRead) {
    error("op type " + std::to_string(h.type) + " on die " + std::to_string(index) +
          " between a PLANE_READ and its READ");
    for (PlanePage& page : die.noted) page.valid = false;
    die.noted_count = 0;
  }
  // A multi-plane operation must carry the templates of the bank its members are bound to
  const std::vector<Slot>* bank_slots = nullptr;
  if (j && !member && h.type == kOpPlaneRead) bank_slots = &model.banks[j->bank].plane_read;
  if (j && !member && h.type == kOpRead && die.noted_count) bank_slots = &model.banks[j->bank].templates[4];
  LevelOffsets written{};
  unsigned written_mask = 0;
  checkSlots(op, slot_job, &written, &written_mask, bank_slots);
  if (h.type == kOpSetOffsets && j && !member) checkSetOffsets(op, *j, written, written_mask);
  if (h.type == kOpSetOffsets || h.type == kOpRestore) {
    if (h.type == kOpRestore) {
      for (unsigned l = 0; l < kQlcLevels; ++l) {
        if (written[l] != 0) error("RESTORE level " + std::to_string(l) + " not zero");
      }
      if (written_mask != 0x7fff) error("RESTORE does not name every level");
    }
    const unsigned planes = opPlanes(h);
    for (unsigned l = 0; l < kQlcLevels; ++l) {
      if (!((written_mask >> l) & 1)) continue;
      // A failed or unanswered op leaves the die in a state nobody knows
      const int8_t value = faulted ? int8_t(int(rng() % 61) - 30) : written[l];
      for (unsigned p = 0; p < kPlanes; ++p) {
        if ((planes >> p) & 1) die.offsets[p][l] = value;
      }
    }
  } else if (h.type == kOpPlaneRead) {
    startPlaneRead(index, op, j);
  } else if (h.type == kOpRead) {
    startRead(index, op, j, member);
  } else if (h.type == kOpDataOut && member) {
    const std::string why = model.onMemberDataOut(h.ctx, op.decode_mask, op.syndrome_mask, op.step);
    if (!why.empty()) error("member context " + std::to_string(h.ctx) + " on die " + std::to_string(index) + ": " + why);
    if (die.fault != kFaultError) startDecodes(index, op);
  } else if (h.type == kOpSense) {
    if (!soft_built) error("SENSE issued in a build without the soft path");
    onSense(index, op, j);
  } else if (h.type == kOpDataOut && op.soft) {
    if (j) onSoftDataOut(index, op, j);
  } else if (h.type == kOpDataOut) {
    if (j) {
      const std::string why = model.onDataOut(h.ctx, op.decode_mask, op.syndrome_mask, op.step);
      if (!why.empty()) error("tag " + std::to_string(h.ctx) + ": " + why);
      // A data transfer that the sequencer reports as failed reaches no decoder
      if (die.fault != kFaultError) startDecodes(index, op);
    }
  }
  if (faulted) {
    for (PlanePage& page : die.noted) page.valid = false;
    die.noted_count = 0;
  }
}

// A PLANE_READ queues its plane, which the READ that ends the operation senses
void TopEnv::startPlaneRead(unsigned index, const OpDescriptor& op, const JobModel* j) {
  Die& die = dies_[index];
  const OpHeader& h = op.header;
  if (!model.config.planeIndependent()) {
    error("PLANE_READ on die " + std::to_string(index) + " with PLANE_CFG.independent clear");
  }
  if (!j) return;
  if (die.noted[h.plane].valid) {
    error("PLANE_READ of plane " + std::to_string(h.plane) + " on die " + std::to_string(index) +
          ", which a PLANE_READ of the same operation named");
    return;
  }
  for (const PlanePage& page : die.noted) {
    if (page.valid && page.bank != j->bank) {
      error("multi-plane operation on die " + std::to_string(index) + " mixes members of banks " +
            std::to_string(page.bank) + " and " + std::to_string(j->bank));
      break;
    }
  }
  PlanePage& page = die.noted[h.plane];
  page.valid = true;
  page.address.die = index;
  page.address.plane = h.plane;
  page.address.block = j->request.block;
  page.address.wordline = j->request.wordline;
  page.address.page_type = j->request.page_type;
  page.ctx = h.ctx;
  page.bank = j->bank;
  ++die.noted_count;
}

// A READ senses its own plane and every plane that PLANE_READs noted, each at that plane's
// offsets, which must be the step offsets of the member that reads it
void TopEnv::startRead(unsigned index, const OpDescriptor& op, JobModel* j, bool member) {
  Die& die = dies_[index];
  const OpHeader& h = op.header;
  for (PlanePage& page : die.sensed) page.valid = false;
  const JobModel* reader = member ? &members[h.ctx].job : j;
  const unsigned own = member ? (reader->request.plane & 3) : h.plane;
  const unsigned noted = die.noted_count;
  if (die.noted[own].valid) {
    error("READ of plane " + std::to_string(own) + " on die " + std::to_string(index) + ", which a PLANE_READ named");
    die.noted[own].valid = false;
  }
  for (unsigned p = 0; p < kPlanes; ++p) {
    PlanePage page = die.noted[p];
    if (!page.valid) continue;
    page.offsets = die.offsets[p];
    page.nonce = nonce_++;
    die.sensed[p] = page;
    last_read_[page.ctx] = die.offsets[p];
    if (!model.job(page.ctx)) {
      error("READ on die " + std::to_string(index) + " senses plane " + std::to_string(p) + " for tag " +
            std::to_string(page.ctx) + ", which is not live");
      continue;
    }
    if (j && page.bank != j->bank) {
      error("multi-plane operation on die " + std::to_string(index) + " ends in a READ of bank " +
            std::to_string(j->bank) + " after a PLANE_READ of bank " + std::to_string(page.bank));
    }
    const std::string why = model.onRead(page.ctx, die.offsets[p]);
    if (!why.empty()) error("tag " + std::to_string(page.ctx) + " plane " + std::to_string(p) + ": " + why);
    plane_reads[page.ctx] = noted + 1;
  }
  for (PlanePage& page : die.noted) page.valid = false;
  die.noted_count = 0;

  if (!member) last_read_[h.ctx] = die.offsets[own];
  if (member) {
    const std::string why = model.onMemberRead(h.ctx, die.offsets[own]);
    if (!why.empty()) error("member context " + std::to_string(h.ctx) + " on die " + std::to_string(index) + ": " + why);
  }
  if (member || j) {
    if (j && !member) {
      const std::string why = model.onRead(h.ctx, die.offsets[own]);
      if (!why.empty()) error("tag " + std::to_string(h.ctx) + ": " + why);
      plane_reads[h.ctx] = noted + 1;
    }
    PlanePage& page = die.sensed[own];
    page.valid = true;
    page.address.die = index;
    page.address.plane = reader->request.plane;
    page.address.block = reader->request.block;
    page.address.wordline = reader->request.wordline;
    page.address.page_type = reader->request.page_type;
    page.offsets = die.offsets[own];
    page.nonce = nonce_++;
    page.ctx = h.ctx;
    page.bank = j ? j->bank : 0;
  }
}

// The die must hold exactly the offsets of the step that the op carries. The reference
// model's READ check compares the die with the offsets that the template's field can carry,
// as the interface allows, so a firmware whose field cannot carry a legal offset (a 7-bit
// sign and magnitude field sends -64 as -63) would pass it unseen. This check takes the
// offsets of the step itself. The op belongs to a step of the job that has not yet read, on
// any of the ladders that the model keeps open. A job none of whose ladders waits for a READ
// is left to the READ check.
void TopEnv::checkSetOffsets(const OpDescriptor& op, const JobModel& j, const LevelOffsets& written,
                             unsigned written_mask) {
  unsigned page_mask = 0;
  for (unsigned level : model.banks[j.bank].pageLevels(j.request.page_type)) page_mask |= 1u << level;
  const unsigned mask = written_mask & page_mask;
  if (!mask) return;
  const Ladder* nearest = nullptr;
  LevelOffsets nearest_step{};
  unsigned nearest_differ = 0;
  for (const Ladder& ladder : j.ladders) {
    if (ladder.terminal || ladder.read_seen) continue;
    const LevelOffsets step = model.stepOffsets(ladder, j);
    unsigned differ = 0;
    for (unsigned l = 0; l < kQlcLevels; ++l) {
      if (((mask >> l) & 1) && step[l] != written[l]) differ |= 1u << l;
    }
    if (!differ) return;
    if (!nearest || __builtin_popcount(differ) < __builtin_popcount(nearest_differ)) {
      nearest = &ladder;
      nearest_step = step;
      nearest_differ = differ;
    }
  }
  if (!nearest) return;
  static const char* const kMethodNames[] = {"first read", "defaults", "table", "valley"};
  const unsigned index = op.bytes[1] >= 0x80 && op.bytes[1] < 0x84 ? op.bytes[1] - 0x80u : 7u;
  std::ostringstream text;
  text << "tag " << op.header.ctx << ": SET_OFFSETS to die " << op.header.die << " of a "
       << (nearest->method < 4 ? kMethodNames[nearest->method] : "other") << " step";
  if (nearest->method == kMethodTable) text << " (table step " << nearest->table_step << ")";
  text << " reaches the die at offsets other than the step's:";
  for (unsigned l = 0; l < kQlcLevels; ++l) {
    if (!((nearest_differ >> l) & 1)) continue;
    text << " level " << l << " at " << int(written[l]) << ", step " << int(nearest_step[l]);
    for (const Slot& slot : templates_[index]) {
      if (slot.kind != kSlotLevel || (slot.value & 15) != l) continue;
      text << " (template " << index << " field " << slot.width << "-bit "
           << (slot.sign_magnitude ? "sign and magnitude" : "two's complement") << ")";
      break;
    }
    text << ";";
  }
  text << " firmware's legal range and template must agree";
  error(text.str());
}

void TopEnv::markDieFault(unsigned index, uint64_t until) {
  Die& die = dies_[index];
  die.out_of_service = true;
  die.service_end = until;
  for (const auto& entry : model.jobs()) {
    if (entry.second.request.die == index) model.job(entry.first)->die_fault = true;
  }
}

void TopEnv::finishOp(unsigned index) {
  Die& die = dies_[index];
  const OpDescriptor& op = die.current;
  OpStatus status;
  status.ctx = op.header.ctx;
  status.gen = op.header.gen;
  status.seq = op.header.seq;
  status.type = op.header.type;
  status.die = op.header.die;
  status.result = die.fault == kFaultError ? 1 : 0;
  die.token = token_++;
  if (die.fault != kFaultNone && die.fault != kFaultStall && !die.fault_data) die_packet_.erase(index);
  const uint64_t timeout = usecCycles(model.config.op_timeout);
  const uint64_t late_due = die.issue_cycle + timeout + 256 + (rng() % (timeout * 8 / 10 + 1));
  auto push = [&](uint64_t due, bool corrupt) {
    Pending p;
    p.due = due;
    p.beat = status.encode(corrupt);
    p.good = !corrupt;
    p.token = die.token;
    status_pending_.push_back(p);
  };
  switch (die.fault) {
    case kFaultTimeout:
      ++timeouts_injected;
      if (die_packet_.count(index)) {
        sense_queue_.push_back(die_packet_[index]);
        die_packet_.erase(index);
      }
      // the channel gives the op up later, and firmware then releases the die
      die.finish = die.issue_cycle + 2 * timeout + 512;
      die.fault = kFaultDiscard;
      return;
    case kFaultDiscard:
      release_pending_.push_back(index);
      break;
    case kFaultCorrupt:
      ++corrupt_injected;
      push(cycle_, true);
      push(late_due, false);
      break;
    case kFaultLate:
      ++late_statuses;
      push(late_due, false);
      break;
    case kFaultError:
      ++errors_injected;
      if (die_packet_.count(index)) {
        // the failure follows the op's sense data
        SensePacket& packet = die_packet_[index];
        packet.status.beat = status.encode(false);
        packet.status.token = die.token;
        packet.has_status = true;
        packet.status_delay = die.status_delay;
        sense_queue_.push_back(packet);
        die_packet_.erase(index);
      } else {
        push(cycle_, false);
      }
      break;
    default:
      if (die_packet_.count(index) && die_packet_[index].offer_cycle > cycle_) {
        push(cycle_, false);
        sense_later_.push_back(die_packet_[index]);
        die_packet_.erase(index);
      } else if (die_packet_.count(index)) {
        // the status follows the last beat of the op's sense data
        SensePacket& packet = die_packet_[index];
        packet.status.beat = status.encode(false);
        packet.status.token = die.token;
        packet.has_status = true;
        sense_queue_.push_back(packet);
        for (unsigned copy_index : packet.copies) {
          SensePacket copy = packet;
          copy.has_status = false;
          copy.copies.clear();
          copy.index = copy_index & 7;
          copy.user = uint16_t((packet.user & 0x1fff) | (copy.index << 13));
          if (packet.short_copies) {
            copy.bad = true;
            copy.beats = packet.beats - 1;
          }
          sense_queue_.push_back(copy);
        }
        die_packet_.erase(index);
      } else {
        push(cycle_, false);
      }
      break;
  }
  die.busy = false;
}

// DECODER
void TopEnv::startDecodes(unsigned index, const OpDescriptor& op) {
  Die& die = dies_[index];
  const bool member = op.header.ctx >= kMemberBase;
  const JobModel* j = member ? &members[op.header.ctx].job : model.job(op.header.ctx);
  if (!j) {
    error("DATA_OUT with no READ of its page on the die");
    return;
  }
  const unsigned plane = member ? (j->request.plane & 3) : op.header.plane;
  const PlanePage& page = die.sensed[plane];
  if (!page.valid) {
    error("DATA_OUT of plane " + std::to_string(plane) + " on die " + std::to_string(index) +
          ", which the last READ did not sense");
    return;
  }
  if (page.address.block != j->request.block || page.address.wordline != j->request.wordline ||
      page.address.page_type != j->request.page_type) {
    error("DATA_OUT for a page other than the last READ of the die");
  }
  unsigned forced_fail = hard_fail_die.count(index) ? hard_fail_die[index] : 0;
  auto fail_count = hard_fail_count.find(index);
  if (fail_count != hard_fail_count.end() && fail_count->second > 0) {
    --fail_count->second;
    forced_fail = 0xf;
  }
  if (fail_decode_hook && !member && fail_decode_hook(op.header.ctx)) forced_fail = 0xf;
  const uint64_t deadline_usec = usec_ + uint64_t(std::max<int>(0, wrap16(uint64_t(op.deadline) - usec_raw_)));
  // Early answers are drawn per DATA_OUT. The draw is skipped when the option is off, so
  // that the random stream of every other run stays as it was.
  const bool early = options.decode_early && percent() < options.decode_early;
  const uint64_t decode_base = options.decode_after_status ? die.finish : cycle_;
  for (unsigned cw = 0; cw < kCodewordsPerPage; ++cw) {
    const bool normal = (op.decode_mask >> cw) & 1;
    const bool syndrome = (op.syndrome_mask >> cw) & 1;
    if (!normal && !syndrome) continue;
    QlcAddress address = page.address;
    address.codeword = cw;
    const ReadResult read = channel.read(address, page.offsets, 0, page.nonce);
    std::vector<uint64_t> input = read.state == PageState::kProgrammed ? read.errors : read.bits;
    unsigned ones = read.ones_count;
    if (read_hook) read_hook(address, page.offsets, input, ones);
    Report r;
    r.report.ctx = op.header.ctx;
    r.report.gen = op.header.gen;
    r.report.step = op.step;
    r.report.codeword = cw;
    r.report.ones = ones;
    r.report.syndrome_only = syndrome;
    bool decoded_onto_other = false;
    if (normal) {
      DecodeResult result = decoder_.decodeHard(input);
      decoded_onto_other = result.pass && result.miscorrected;
      if ((forced_fail >> cw) & 1) result.pass = false;
      r.report.pass = result.pass;
      r.report.corrected = result.corrected_bits;
      r.report.syndrome = result.initial_syndrome_weight;
    } else {
      r.report.syndrome = decoder_.syndromeOnly(input);
      r.report.pass = r.report.syndrome == 0;
    }
    r.decode_class = model.classify(r.report.pass, std::min(r.report.corrected, 4095u),
                                    std::min(r.report.ones, 65535u), syndrome);
    if (normal && decoded_onto_other && r.decode_class == kClassPass) miscorrected_passes[op.header.ctx] |= 1u << cw;
    if (decode_trace_hook && !member) {
      decode_trace_hook(op.header.ctx, cw, page.offsets, page.nonce, syndrome, r.report.pass, r.report.syndrome,
                        r.report.ones);
    }
    r.deadline = op.deadline;
    r.write_buffer = normal && member;
    r.buffer = op.buffer + uint64_t(cw - [&] {
                 unsigned first = 0;
                 while (!(((op.decode_mask | op.syndrome_mask) >> first) & 1)) ++first;
                 return first;
               }()) * dutBytes();
    r.address = address;
    r.due = early ? cycle_ + pick(options.decode_early_min, options.decode_early_max)
                  : decode_base + pick(options.decode_min, options.decode_max);
    if ((drop_decode_hook && !member && drop_decode_hook(op.header.ctx, cw)) || chance(options.faults.decode_drop)) {
      r.due = ~0ULL;
      ++dropped_decodes;
    } else if (chance(options.faults.decode_late)) {
      // just inside the deadline
      ++late_decodes;
      if (deadline_usec > usec_ + 1) r.due = cycle_ + usecCycles(deadline_usec - usec_ - 1);
    }
    reports_.push_back(r);
    ++open_decodes_[{r.report.ctx, r.report.gen}];
  }
}

// MODEL ADVANCE
void TopEnv::advanceModels() {
  model.tick(cycle_, usec_);
  if (!soft.empty()) tickSoft();
  reportGroupErrors();
  for (unsigned i = 0; i < dies_.size(); ++i) {
    Die& die = dies_[i];
    if (die.busy && cycle_ >= die.finish) finishOp(i);
    if (!die.busy && die.buffer_full && !stuck_channel[i % kChannels]) startOp(i);
    if (die.out_of_service && die.service_end != 0 && cycle_ >= die.service_end) {
      die.out_of_service = false;
      die.service_end = 0;
    }
  }

  if (!hold_status) {
    for (auto it = status_pending_.begin(); it != status_pending_.end();) {
      if (it->due <= cycle_ && !hold_die_status.count(unsigned(it->beat.get(20, 7)))) {
        status_queue_.push_back(*it);
        it = status_pending_.erase(it);
      } else {
        ++it;
      }
    }
  }

  // Reports that missed their deadline are never sent
  for (auto it = reports_.begin(); it != reports_.end();) {
    if (wrap16(uint64_t(it->deadline) - usec_raw_) <= 0) {
      JobModel* j = it->report.ctx < 256 ? model.job(it->report.ctx) : nullptr;
      if (j && j->generation == int(it->report.gen)) {
        model.onDecode(it->report.ctx, it->report.codeword, kClassFail);
        noteLadderEnd(it->report.ctx);
      }
      auto member = it->report.ctx >= kMemberBase ? members.find(it->report.ctx) : members.end();
      if (member != members.end() && member->second.generation == int(it->report.gen)) {
        model.onMemberDecode(it->report.ctx, it->report.codeword, kClassFail);
      }
      auto key = std::make_pair(it->report.ctx, it->report.gen);
      if (open_decodes_[key] > 0) --open_decodes_[key];
      it = reports_.erase(it);
    } else {
      ++it;
    }
  }

  for (unsigned index : release_pending_) {
    apbWrite(reg::kDieCmd, (index & 0x7f) | (kDieRelease << 8), [this, index](bool slverr) {
      if (slverr) error("DIE_CMD release refused");
      dies_[index].service_end = cycle_ + kServiceSlack;
    });
  }
  release_pending_.clear();
}

void TopEnv::checkBounds() {
  const ScalarConfig& c = model.config;
  for (const auto& entry : model.jobs()) {
    const JobModel& j = entry.second;
    // one decode timeout at the DEC_DEADLINE of the job's last DATA_OUT, and one drain
    // span and 3 us more for a soft step that may drain
    uint64_t extra = (j.data_out_dec >= 0 ? unsigned(j.data_out_dec) : c.dec_deadline) + 2 + 1;
    auto tail = soft.find(entry.first);
    if (tail != soft.end() && tail->second.started && tail->second.generation == j.generation) {
      extra += tail->second.drain_span_max + 3;
    }
    // A group member may stay for the twelve ops of its group step and the packet's gap
    const uint64_t op_timeouts = j.grouped ? 12 : 1;
    const uint64_t gap_usec = j.grouped ? (c.planeGap() + c.usec_div - 1) / std::max(1u, c.usec_div) : 0;
    uint64_t bound = j.deadline_usec + op_timeouts * c.op_timeout + gap_usec + extra + 4;
    if (j.die_fault || j.op_fault) bound += 2 * c.op_timeout + 64;  // a die back from a timeout
    if (usec_ > bound && !bound_reported_[entry.first]) {
      bound_reported_[entry.first] = true;
      error("tag " + std::to_string(entry.first) + " not completed within its bound (accepted at " +
            std::to_string(j.accept_usec) + " us, now " + std::to_string(usec_) + " us)");
    }
    if (j.abort_seen && !bound_reported_[entry.first]) {
      const uint64_t abort_bound = usecCycles(op_timeouts * c.op_timeout + gap_usec + extra + 4);
      if (cycle_ > j.abort_cycle + abort_bound + (j.die_fault ? usecCycles(2 * c.op_timeout) : 0)) {
        bound_reported_[entry.first] = true;
        error("tag " + std::to_string(entry.first) + " not completed within the abort bound");
      }
    }
  }
}

// RESET
void TopEnv::clearOutsideModels() {
  req_queue_.clear();
  req_valid_ = false;
  erase_queue_.clear();
  erase_valid_ = false;
  op_partial_ = false;
  status_pending_.clear();
  status_queue_.clear();
  opst_valid_ = false;
  reports_.clear();
  hdec_valid_ = false;
  open_decodes_.clear();
  apb_queue_.clear();
  apb_active_ = false;
  apb_access_ = false;
  release_pending_.clear();
  bound_reported_.clear();
  for (Die& die : dies_) {
    // The die keeps its offsets through a reset; everything in flight is gone
    die.buffer_full = false;
    die.busy = false;
    die.outstanding = false;
    die.out_of_service = false;
    die.service_end = 0;
    for (PlanePage& page : die.sensed) page.valid = false;
    for (PlanePage& page : die.noted) page.valid = false;
    die.noted_count = 0;
    die.restore_plane = -1;
    die.known_mask.fill(0);
  }
  plane_ops = 0;
  plane_reads.clear();
  accept_cycle.clear();
  first_op_cycle.clear();
  for (DieSense& s : die_sense_) s.valid = false;
  sense_queue_.clear();
  sense_later_.clear();
  die_packet_.clear();
  sense_valid_ = false;
  sense_shown_ = false;
  slot_owner_.fill(-1);
  slot_gen_.fill(-1);
  last_read_.clear();
  llr_open_ = false;
  soft_reports_.clear();
  sdec_valid_ = false;
  soft.clear();
  members.clear();
  axi.reset();
  soft_fw.reset();
  senses_log.assign(1, {cycle_, soft_fw.senses()});
  sense_issue_cycle_.clear();
  extra_count.fill(0);
  stale_sense_open = 0;
  soft_reads_open = 0;
  member_allocations = 0;
  member_hits = 0;
  member_lookups_open = 0;
  member_lookups_judged = 0;
  refine_timeouts_possible = 0;
}

void TopEnv::resetDut(unsigned cycles) {
  in_reset_ = true;
  clearOutsideModels();
  const ScalarConfig keep_scalars = ScalarConfig();
  model.reset();
  model.config = keep_scalars;
  model.active_bank = 0;
  for (unsigned i = 0; i < cycles; ++i) tick();
  in_reset_ = false;
}

bool TopEnv::waitReady(uint64_t max_cycles) {
  return runUntil([this] { return dut_->s_req_tready != 0; }, max_cycles, "s_req ready after the sweep");
}

// APB
void TopEnv::apbWrite(uint16_t address, uint32_t data, std::function<void(bool)> done, unsigned strobe) {
  ApbOp op;
  op.write = true;
  op.address = address;
  op.data = data;
  op.strobe = strobe;
  op.done = [this, address, data, strobe, done](uint32_t, bool slverr) {
    if (!slverr && strobe == 0xf) {
      ScalarConfig& c = model.config;
      TableBank& shadow = model.banks[model.active_bank ^ 1];
      switch (address) {
        case reg::kCtrl: c.ctrl = data & 1; break;
        case reg::kStepBudget: c.step_budget = data & 0x3f; break;
        case reg::kTimeBudget: c.time_budget = data & 0xffff; break;
        case reg::kOpTimeout: c.op_timeout = data & 0xffff; break;
        case reg::kDecDeadline:
          model.drain.write(c.dec_deadline, data & 0xffff, usec_);
          c.dec_deadline = data & 0xffff;
          for (auto& entry : soft) {
            SoftTail& t = entry.second;
            t.drain_span_max = std::max(t.drain_span_max, model.drainSpan(usec_));
          }
          break;
        case reg::kTrust: c.trust = data & 0xfff; break;
        case reg::kErasedOnes: c.erased_ones = data & 0xffff; break;
        case reg::kPiOnes: c.pi_ones = data & 0xffff; break;
        case reg::kSched: c.sched = data & 0xffff; break;
        case reg::kZone0:
        case reg::kZone1:
        case reg::kZone2:
          c.zone[(address - reg::kZone0) / 4] = data & 0x3ff;
          model.intakeWrite(cycle_);
          break;
        case reg::kWlLast:
          c.wl_last = data & 0x3ff;
          model.intakeWrite(cycle_);
          break;
        case reg::kInterpCfg:
          c.interp_cfg = data & reg::kInterpCfgFields;
          model.intakeWrite(cycle_);
          break;
        case reg::kTempCfg:
          model.temperatureWrite(address, data);
          model.intakeWrite(cycle_);
          break;
        case reg::kUsecDiv: c.usec_div = data & 0x3ff; break;
        case reg::kPlaneCfg: model.planeConfigWrite(data); break;
        case reg::kValleySat: c.valley_sat = data & 0xffff; break;
        case reg::kBank:
          if (data & 1) model.commitBank(cycle_);
          break;
        default:
          if (model.temperatureWrite(address, data)) {
            model.intakeWrite(cycle_);
          } else if (soft_fw.write(address, data, model.active_bank ^ 1)) {
            if (address == soft_reg::kValleyCfg) c.valley_cfg = data & kValleyCfgFields;
            if (address == soft_reg::kSoftCfg) senses_log.push_back({cycle_, soft_fw.senses()});
          } else if (address >= reg::kRetry && address < reg::kRetryLength) {
            const unsigned offset = address - reg::kRetry;
            const unsigned pt = offset / 0x400;
            const unsigned step = (offset % 0x400) / 0x10;
            const unsigned word = (offset % 0x10) / 4;
            for (unsigned k = 0; k < 4; ++k) {
              const unsigned level = 4 * word + k;
              if (level < kQlcLevels && step < 48) {
                shadow.retry[pt][step][level] = int8_t(signExtend((data >> (8 * k)) & 0x7f, 7));
              }
            }
          } else if (address >= reg::kRetryLength && address < reg::kRetryLength + 16) {
            shadow.length[(address - reg::kRetryLength) / 4] = data & 0x3f;
          } else if (address >= reg::kLevelMap && address < reg::kLevelMap + 60) {
            LevelMapEntry& e = shadow.level_map[(address - reg::kLevelMap) / 4];
            e.page_type = data & 3;
            e.polarity = (data >> 2) & 1;
            e.minimum = signExtend((data >> 8) & 0x7f, 7);
            e.maximum = signExtend((data >> 16) & 0x7f, 7);
            e.weight = signExtend((data >> 24) & 0x7f, 7);
          } else if (address >= reg::kTemplate && address < reg::kTemplate + 0x200) {
            const unsigned t = (address - reg::kTemplate) / 0x40;
            const unsigned s = ((address - reg::kTemplate) % 0x40) / 4;
            std::vector<Slot>& slots = shadow.templates[t];
            if (slots.size() <= s) slots.resize(s + 1);
            Slot& slot = slots[s];
            slot.value = data & 0xff;
            slot.kind = (data >> 8) & 7;
            slot.sign_magnitude = (data >> 11) & 1;
            slot.width = ((data >> 12) & 7) + 1;
            slot.shift = (data >> 15) & 7;
          } else if (address >= reg::kTemplateLength && address < reg::kTemplateLength + 32) {
            shadow.templates[(address - reg::kTemplateLength) / 4].resize(data & 0x1f);
          } else if (address >= reg::kTempCoef && address < reg::kTempCoef + 4 * kQlcLevels) {
            shadow.temp_coef[(address - reg::kTempCoef) / 4] = signExtend(data & 0xff, 8);
          } else if (address >= reg::kPlaneTemplate && address < reg::kPlaneTemplateLength) {
            const unsigned s = (address - reg::kPlaneTemplate) / 4;
            if (shadow.plane_read.size() <= s) shadow.plane_read.resize(s + 1);
            Slot& slot = shadow.plane_read[s];
            slot.value = data & 0xff;
            slot.kind = (data >> 8) & 7;
            slot.sign_magnitude = (data >> 11) & 1;
            slot.width = ((data >> 12) & 7) + 1;
            slot.shift = (data >> 15) & 7;
          } else if (address == reg::kPlaneTemplateLength) {
            shadow.plane_read.resize(data & 0x1f);
          }
          break;
      }
    }
    if (done) done(slverr);
  };
  apb_queue_.push_back(op);
}

void TopEnv::apbRead(uint16_t address, std::function<void(uint32_t, bool)> done) {
  ApbOp op;
  op.address = address;
  op.done = done;
  apb_queue_.push_back(op);
}

bool TopEnv::apbDrain(uint64_t max_cycles) {
  return runUntil([this] { return apbIdle(); }, max_cycles, "APB queue drained");
}

uint32_t TopEnv::readRegister(uint16_t address, bool* slverr) {
  uint32_t value = 0;
  bool failed = false;
  apbRead(address, [&](uint32_t data, bool e) {
    value = data;
    failed = e;
  });
  apbDrain();
  if (slverr) *slverr = failed;
  return value;
}

TableBank TopEnv::defaultTables() const {
  TableBank bank;
  for (unsigned l = 0; l < kQlcLevels; ++l) {
    LevelMapEntry& e = bank.level_map[l];
    e.page_type = channel.levelPageType(l);
    e.polarity = channel.levelPolarity(l);
    e.minimum = -60;
    e.maximum = 60;
    e.weight = 8 * std::min(7, kValleyWeight[l] / 5);  // whole steps, in eighths
  }
  for (unsigned pt = 0; pt < kPageTypes; ++pt) {
    bank.length[pt] = kRetrySteps;
    for (unsigned s = 0; s < kRetrySteps; ++s) bank.retry[pt][s] = retryStep(s);
  }
  for (unsigned t = 0; t < 8; ++t) bank.templates[t] = templates_[t];
  if (options.config.planeIndependent() || options.plane_template) bank.plane_read = plane_template_;
  return bank;
}

void TopEnv::writeScalars(const ScalarConfig& c) {
  apbWrite(reg::kUsecDiv, c.usec_div);
  apbWrite(reg::kCtrl, c.ctrl);
  apbWrite(reg::kStepBudget, c.step_budget);
  apbWrite(reg::kTimeBudget, c.time_budget);
  apbWrite(reg::kOpTimeout, c.op_timeout);
  apbWrite(reg::kDecDeadline, c.dec_deadline);
  apbWrite(reg::kTrust, c.trust);
  apbWrite(reg::kErasedOnes, c.erased_ones);
  apbWrite(reg::kPiOnes, c.pi_ones);
  apbWrite(reg::kSched, c.sched);
  apbWrite(reg::kZone0, c.zone[0]);
  apbWrite(reg::kZone1, c.zone[1]);
  apbWrite(reg::kZone2, c.zone[2]);
  // Left at their reset values unless a run names them, so that bring-up keeps its timing
  if (c.wl_last != reg::kWlLastReset) apbWrite(reg::kWlLast, c.wl_last);
  if (c.interp_cfg != reg::kInterpCfgReset) apbWrite(reg::kInterpCfg, c.interp_cfg);
  if (c.temp_cfg != reg::kTempCfgReset) apbWrite(reg::kTempCfg, c.temp_cfg);
  if (c.plane_cfg != reg::kPlaneCfgReset) writePlaneConfig(c.plane_cfg);
}

void TopEnv::setDieTemperatures(const std::array<int, 128>& degrees) {
  auto refused = [this](bool slverr) {
    if (slverr) error("DIE_TEMP write refused");
  };
  for (unsigned word = 0; word < reg::kDieTempWords; ++word) {
    uint32_t data = 0;
    for (unsigned k = 0; k < 4; ++k) data |= uint32_t(uint8_t(int8_t(degrees[4 * word + k]))) << (8 * k);
    apbWrite(uint16_t(reg::kDieTemp + 4 * word), data, refused);
  }
  for (unsigned die = 0; die < degrees.size(); ++die) channel.setDieTemperature(die, degrees[die]);
}

void TopEnv::loadTables(const TableBank& bank) {
  auto refused = [this](bool slverr) {
    if (slverr) error("table write refused");
  };
  for (unsigned pt = 0; pt < kPageTypes; ++pt) {
    for (unsigned s = 0; s < bank.length[pt]; ++s) {
      for (unsigned w = 0; w < 4; ++w) {
        uint32_t data = 0;
        for (unsigned k = 0; k < 4; ++k) {
          const unsigned level = 4 * w + k;
          if (level < kQlcLevels) data |= uint32_t(uint8_t(bank.retry[pt][s][level]) & 0x7f) << (8 * k);
        }
        apbWrite(uint16_t(reg::kRetry + pt * 0x400 + s * 0x10 + w * 4), data, refused);
      }
    }
    apbWrite(uint16_t(reg::kRetryLength + pt * 4), bank.length[pt], refused);
  }
  for (unsigned l = 0; l < kQlcLevels; ++l) {
    const LevelMapEntry& e = bank.level_map[l];
    const uint32_t data = (e.page_type & 3) | (uint32_t(e.polarity) << 2) |
                          ((uint32_t(e.minimum) & 0x7f) << 8) | ((uint32_t(e.maximum) & 0x7f) << 16) |
                          ((uint32_t(e.weight) & 0x7f) << 24);
    apbWrite(uint16_t(reg::kLevelMap + l * 4), data, refused);
  }
  for (unsigned t = 0; t < 8; ++t) {
    for (unsigned s = 0; s < bank.templates[t].size(); ++s) {
      apbWrite(uint16_t(reg::kTemplate + t * 0x40 + s * 4), bank.templates[t][s].encode(), refused);
    }
    apbWrite(uint16_t(reg::kTemplateLength + t * 4), unsigned(bank.templates[t].size()), refused);
  }
  // A bank without a PLANE_READ template leaves it unwritten, as do runs in die-wide mode
  for (unsigned s = 0; s < bank.plane_read.size(); ++s) {
    apbWrite(uint16_t(reg::kPlaneTemplate + s * 4), bank.plane_read[s].encode(), refused);
  }
  if (!bank.plane_read.empty()) apbWrite(reg::kPlaneTemplateLength, unsigned(bank.plane_read.size()), refused);
  // Zero coefficients are left unwritten, so that runs without compensation keep their timing
  bool coefficients = false;
  for (int k : bank.temp_coef) coefficients |= k != 0;
  for (unsigned l = 0; coefficients && l < kQlcLevels; ++l) {
    apbWrite(uint16_t(reg::kTempCoef + l * 4), uint32_t(uint8_t(int8_t(bank.temp_coef[l]))), refused);
  }
}

bool TopEnv::commitBank() {
  bool ok = false;
  apbWrite(reg::kBank, 1, [&ok](bool slverr) { ok = !slverr; });
  apbDrain();
  return ok;
}

bool TopEnv::loadFirmware() {
  writeScalars(options.config);
  loadTables(defaultTables());
  loadSoftFirmware();
  if (!apbDrain(200000)) return false;
  if (!commitBank()) {
    error("bank commit refused");
    return false;
  }
  return true;
}

// TRAFFIC
void TopEnv::send(const Request& request) { req_queue_.push_back(request); }

bool TopEnv::tagQueued(unsigned tag) const {
  if (req_valid_ && req_current_.tag == tag) return true;
  for (const Request& r : req_queue_) {
    if (r.tag == tag) return true;
  }
  return false;
}

void TopEnv::injectStatus(const OpStatus& status, bool corrupt) {
  Pending p;
  p.beat = status.encode(corrupt);
  p.good = !corrupt;
  status_queue_.push_back(p);
}

void TopEnv::injectReport(const DecodeReport& report) {
  Report r;
  r.report = report;
  r.decode_class = kClassFail;
  r.deadline = (usec_raw_ + 1000) & 0xffff;
  r.due = 0;
  reports_.push_back(r);
}

void TopEnv::stickChannel(unsigned channel_index) {
  stuck_channel[channel_index] = true;
  for (unsigned d = channel_index; d < dies_.size(); d += kChannels) markDieFault(d, 0);
}

bool TopEnv::unstickChannel(unsigned channel_index) {
  // Give every held descriptor time to time out in the block, then discard and release
  const uint64_t wait = usecCycles(model.config.op_timeout) + 1024;
  for (unsigned d = channel_index; d < dies_.size(); d += kChannels) {
    if (dies_[d].buffer_full && dies_[d].issue_cycle + wait > cycle_) run(dies_[d].issue_cycle + wait - cycle_);
  }
  stuck_channel[channel_index] = false;
  for (unsigned d = channel_index; d < dies_.size(); d += kChannels) {
    Die& die = dies_[d];
    if (die.buffer_full) {
      die.buffer_full = false;
      release_pending_.push_back(d);
    } else if (die.out_of_service && die.service_end == 0) {
      die.service_end = cycle_ + kServiceSlack;
    }
  }
  return true;
}

bool TopEnv::dieIdle(unsigned die) const {
  const Die& d = dies_[die];
  if (d.buffer_full || d.busy || d.outstanding) return false;
  for (const auto& entry : model.jobs()) {
    if (entry.second.request.die == die) return false;
  }
  return true;
}

// A die-invalidate resets the die, which drops a multi-plane operation in progress
void TopEnv::forgetLevels(unsigned die) {
  dies_[die].known_mask.fill(0);
  dies_[die].issue_faulted = true;
  for (PlanePage& page : dies_[die].noted) page.valid = false;
  dies_[die].noted_count = 0;
}

void TopEnv::scrambleDie(unsigned die) {
  for (auto& offset : dies_[die].offsets[0]) offset = int8_t(int(rng() % 41) - 20);
  for (unsigned p = 1; p < kPlanes; ++p) dies_[die].offsets[p] = dies_[die].offsets[0];
  dies_[die].known_mask.fill(0);
}

unsigned TopEnv::decodeLevels(const OpDescriptor& op, LevelOffsets& values, unsigned* saturated) const {
  unsigned index = 7;
  if (op.header.type == kOpSetOffsets) {
    if (op.bytes[1] < 0x80 || op.bytes[1] >= 0x84) return 0;
    index = op.bytes[1] - 0x80;
  }
  unsigned mask = 0;
  const std::vector<Slot>& slots = templates_[index];
  for (unsigned s = 0; s < slots.size() && s < 16; ++s) {
    const Slot& slot = slots[s];
    if (slot.kind != kSlotLevel) continue;
    const unsigned width_mask = (1u << slot.width) - 1;
    const unsigned value_field = (op.bytes[s] >> slot.shift) & width_mask;
    int value = 0;
    if (slot.sign_magnitude) {
      const unsigned magnitude = value_field & (width_mask >> 1);
      value = (value_field >> (slot.width - 1)) ? -int(magnitude) : int(magnitude);
      if (saturated && magnitude == (width_mask >> 1)) *saturated |= 1u << (slot.value & 15);
    } else {
      value = signExtend(value_field, slot.width);
    }
    values[slot.value & 15] = int8_t(value);
    mask |= 1u << (slot.value & 15);
  }
  return mask;
}

// Tracker rules seen at the port: a SET_OFFSETS only when a level is not known to hold the
// step's value, and a READ only when every level of the page is known. With
// PLANE_CFG.independent set every plane is tracked apart.
unsigned TopEnv::opPlanes(const OpHeader& h) const {
  return model.config.planeIndependent() ? 1u << h.plane : (1u << kPlanes) - 1;
}

void TopEnv::trackIssue(Die& die, const OpDescriptor& op, const JobModel* job) {
  const OpHeader& h = op.header;
  die.issue_mask = 0;
  die.issue_planes = 0;
  die.issue_faulted = false;
  const int restore_plane = die.restore_plane;
  die.restore_plane = -1;
  if (h.type == kOpSetOffsets || h.type == kOpRestore) {
    LevelOffsets values{};
    unsigned saturated = 0;
    const unsigned mask = decodeLevels(op, values, &saturated);
    const unsigned planes = opPlanes(h);
    // A saturated field hides the value the block meant (-64 and -63 both arrive as -63), so
    // the block may rightly rewrite a level that the port shows unchanged.
    if (h.type == kOpSetOffsets && mask != 0 && (die.known_mask[h.plane] & mask) == mask && !(saturated & mask)) {
      bool same = true;
      for (unsigned l = 0; l < kQlcLevels; ++l) {
        if ((mask >> l) & 1) same &= die.known[h.plane][l] == values[l];
      }
      if (same) {
        error("SET_OFFSETS to die " + std::to_string(h.die) + " plane " + std::to_string(h.plane) +
              " that is known to hold its offsets");
      }
    }
    if (h.type == kOpRestore && model.config.planeIndependent()) {
      // Both kinds of RESTORE take only a plane with a level not known to be zero, and the
      // planes of one die in increasing order
      bool zero = die.known_mask[h.plane] == (1u << kQlcLevels) - 1;
      for (unsigned l = 0; l < kQlcLevels && zero; ++l) zero &= die.known[h.plane][l] == 0;
      if (zero) {
        error("RESTORE of die " + std::to_string(h.die) + " plane " + std::to_string(h.plane) +
              ", whose levels are all known to be zero");
      }
      if (restore_plane >= int(h.plane)) {
        error("RESTORE of die " + std::to_string(h.die) + " plane " + std::to_string(h.plane) + " right after plane " +
              std::to_string(restore_plane));
      }
      die.restore_plane = int(h.plane);
    }
    for (unsigned p = 0; p < kPlanes; ++p) {
      if ((planes >> p) & 1) die.known_mask[p] &= ~mask;
    }
    die.issue_mask = mask;
    die.issue_values = values;
    die.issue_planes = planes;
  } else if ((h.type == kOpRead || h.type == kOpSense || h.type == kOpPlaneRead) && job) {
    for (unsigned level : model.banks[job->bank].pageLevels(job->request.page_type)) {
      if (!((die.known_mask[h.plane] >> level) & 1)) {
        error("op type " + std::to_string(h.type) + " on die " + std::to_string(h.die) + " plane " +
              std::to_string(h.plane) + " with level " + std::to_string(level) + " not known to the block");
        break;
      }
    }
  }
}

bool TopEnv::irq() const { return dut_->irq != 0; }

bool TopEnv::sReqReady() const { return dut_->s_req_tready != 0; }

void TopEnv::sendErase(unsigned die, unsigned block) { erase_queue_.push_back({die, block}); }

bool TopEnv::drain(uint64_t max_cycles) {
  // The last completion's cache update needs a few cycles before a lookup can rely on it
  const bool done = runUntil(
      [this] {
        return req_queue_.empty() && !req_valid_ && erase_queue_.empty() && !erase_valid_ &&
               model.jobs().empty() && apbIdle();
      },
      max_cycles, "every accepted read completed");
  run(64);
  return done;
}

bool TopEnv::checkCounters() {
  std::array<uint32_t, kCounters> value{};
  for (unsigned n = 0; n < kCounters; ++n) {
    apbRead(uint16_t(reg::kCounterBase + 4 * n), [&value, n](uint32_t data, bool) { value[n] = data; });
  }
  apbDrain();
  const unsigned before = errors_;
  auto expect = [&](unsigned n, const char* name) {
    if (value[n] != model.count[n]) {
      error(std::string("counter ") + name + " reads " + std::to_string(value[n]) + ", model " +
            std::to_string(model.count[n]));
    }
  };
  expect(kCntRequests, "REQUESTS");
  expect(kCntCompletions, "COMPLETIONS");
  expect(kCntDupTag, "DUP_TAG");
  expect(kCntBadReq, "BAD_REQ");
  expect(kCntCorruptStatus, "CORRUPT_STATUS");
  expect(kCntOpError, "OP_ERROR");
  // HIT and MISS count host and background lookups only
  const uint64_t lookups = value[kCntHit] + value[kCntMiss];
  if (value[kCntHit] < model.count[kCntHit] || value[kCntHit] > model.count[kCntHit] + model.hit_or_miss_open ||
      lookups != model.count[kCntRequests]) {
    error("counters HIT " + std::to_string(value[kCntHit]) + " MISS " + std::to_string(value[kCntMiss]) +
          ", model HIT " + std::to_string(model.count[kCntHit]) + " MISS " +
          std::to_string(model.count[kCntMiss]) + " open " + std::to_string(model.hit_or_miss_open));
  }
  checkMemberLookups();

  // COUNTER 27 from the ports and COUNTER 28 from the model
  const uint32_t plane_operations = readRegister(uint16_t(reg::kCounterBase + 4 * kCntPlaneOps));
  if (plane_operations != plane_ops) {
    error("counter PLANE_OPS reads " + std::to_string(plane_operations) + ", harness " + std::to_string(plane_ops));
  }
  const uint32_t singles = readRegister(uint16_t(reg::kCounterBase + 4 * kCntPlaneSingle));
  if (singles < model.plane_singles || singles > model.plane_singles + model.plane_singles_open) {
    error("counter PLANE_SINGLE reads " + std::to_string(singles) + ", model " + std::to_string(model.plane_singles) +
          " plus up to " + std::to_string(model.plane_singles_open));
  }

  // Member reads are looked up where the ports do not show it, so each may add a first
  // read and a read at the defaults.
  const uint32_t clamps = readRegister(uint16_t(reg::kCounterBase + 4 * kCntPredClamp));
  const uint64_t member_slack = 2 * (member_allocations + 16 * extra_count[kCntXor]);
  if (clamps < model.prediction_clamps ||
      clamps > model.prediction_clamps + model.prediction_clamps_open + member_slack) {
    error("counter PRED_CLAMP reads " + std::to_string(clamps) + ", model " +
          std::to_string(model.prediction_clamps) + " plus up to " +
          std::to_string(model.prediction_clamps_open + member_slack));
  }
  return errors_ == before;
}

// MULTI-PLANE READS
void TopEnv::reportGroupErrors() {
  for (const std::string& why : model.group_errors) error("group step: " + why);
  model.group_errors.clear();
}

void TopEnv::writePlaneConfig(uint32_t value, std::function<void(bool)> done) {
  apbWrite(reg::kPlaneCfg, value, [this, value, done](bool slverr) {
    // Refused while a context is live, a slot is held or a die has an op outstanding
    int refused = model.planeConfigRefused(cycle_);
    for (const Die& die : dies_) {
      if (!die.outstanding) continue;
      const uint64_t timeout = usecCycles(model.config.op_timeout);
      if (cycle_ < die.issue_cycle + timeout) {
        refused = 1;
      } else if (refused == 0) {
        refused = 2;  // the block's sweep may not have timed it out yet
      }
    }
    // A status or completion in the access cycle may or may not count
    if (refused == 0 && (last_status_cycle_ == cycle_ || last_completion_cycle_ == cycle_)) refused = 2;
    if (refused != 2 && slverr != (refused == 1)) {
      error("PLANE_CFG write of " + hex(value) + (slverr ? " refused" : " accepted") + ", expected " +
            (refused == 1 ? "refused" : "accepted"));
    }
    if (done) done(slverr);
  });
}

void TopEnv::invalidateDie(unsigned die) {
  apbWrite(reg::kDieCmd, (die & 0x7f) | (kDieInvalidate << 8), [this, die](bool slverr) {
    if (slverr) error("DIE_CMD invalidate of die " + std::to_string(die) + " refused");
    dieInvalidated(die);
  });
}

// The block taints the step that holds the die at its next op boundary. A group step taints
// every member whose DATA_OUT status has not returned OK. A single job is tainted only when an
// op of it is outstanding, as the tests that invalidate a single job's die arrange.
void TopEnv::dieInvalidated(unsigned die) {
  forgetLevels(die);
  const Die& d = dies_[die];
  const auto tainted = model.taintGroups(die, !d.outstanding);
  for (const auto& member : tainted) model.onTaint(member.first, member.second);
  if (!tainted.empty()) return;
  const unsigned ctx = d.issue_header.ctx;
  if (d.outstanding && ctx < 256 && model.live(ctx) && !model.groupOf(ctx)) {
    model.onTaint(ctx, true);
    // a soft step ends at the status of the op that the invalidate met, and runs again
    auto tail = soft.find(ctx);
    const JobModel* j = model.job(ctx);
    if (tail != soft.end() && tail->second.started && tail->second.generation == j->generation &&
        int(d.issue_header.gen) == j->generation && tail->second.stop == SoftStop::kNone) {
      tail->second.taint_pending = true;
      tail->second.taint_cycle = cycle_;
    }
  }
}

// Groups still held count as well, once their group step has sent its first op
std::vector<uint64_t> TopEnv::packetLatencies() const {
  std::vector<GroupRecord> records = model.group_log;
  for (const auto& entry : model.groups()) records.push_back(recordOf(entry.second));
  std::vector<uint64_t> latencies;
  for (const GroupRecord& g : records) {
    if (!g.closing_read || !g.first_op || !g.all_hit || !g.die_idle || g.ended) continue;
    latencies.push_back(g.first_op_cycle > g.closing_read ? g.first_op_cycle - g.closing_read : 0);
  }
  return latencies;
}

}  // namespace rrm_dv
