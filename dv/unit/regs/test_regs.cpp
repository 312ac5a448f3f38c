#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vrrm_regs_tb.h"
#include "verilated.h"

#include "../../../sw/include/rrm_regs.h"
#include "../../harness/tests/test_check.h"

using rrm_dv::TestCount;

namespace {

struct Scalar {
  unsigned address;
  uint32_t mask;
  uint32_t reset;
};

const Scalar kScalars[] = {
    {RRM_REG_CTRL, RRM_CTRL_AUTO_RESTORE, 0},
    {RRM_REG_STEP_BUDGET, RRM_STEP_BUDGET_MASK, RRM_STEP_BUDGET_RESET},
    {RRM_REG_TIME_BUDGET, RRM_TIME_BUDGET_MASK, RRM_TIME_BUDGET_RESET},
    {RRM_REG_OP_TIMEOUT, RRM_OP_TIMEOUT_MASK, RRM_OP_TIMEOUT_RESET},
    {RRM_REG_DEC_DEADLINE, RRM_DEC_DEADLINE_MASK, RRM_DEC_DEADLINE_RESET},
    {RRM_REG_TRUST, RRM_TRUST_MASK, RRM_TRUST_RESET},
    {RRM_REG_ERASED_ONES, RRM_ERASED_ONES_MASK, RRM_ERASED_ONES_RESET},
    {RRM_REG_PI_ONES, RRM_PI_ONES_MASK, RRM_PI_ONES_RESET},
    {RRM_REG_SCHED, 0xFFFFu,
     (RRM_HOST_BURST_RESET << RRM_SCHED_HOST_BURST_SHIFT) |
         (RRM_FIRST_AGE_RESET << RRM_SCHED_FIRST_AGE_SHIFT)},
    {RRM_REG_ZONE0, RRM_ZONE_MASK, RRM_ZONE0_RESET},
    {RRM_REG_ZONE1, RRM_ZONE_MASK, RRM_ZONE1_RESET},
    {RRM_REG_ZONE2, RRM_ZONE_MASK, RRM_ZONE2_RESET},
    {RRM_REG_USEC_DIV, RRM_USEC_DIV_MASK, RRM_USEC_DIV_RESET},
    {RRM_REG_IRQ_ENABLE, RRM_IRQ_ALL, 0},
    {RRM_REG_SOFT_CFG, 0xFFFF0107u, 0x00320105u},
    {RRM_REG_VALLEY_CFG, 0x0F0F71F7u, 0x00000123u},
    {RRM_REG_XOR_SCRATCH_LO, 0xFFFFFFE0u, 0},
    {RRM_REG_XOR_SCRATCH_HI, 0x0000FFFFu, 0},
    {RRM_REG_VALLEY_SAT, RRM_VALLEY_SAT_THRESHOLD_MASK, RRM_VALLEY_SAT_RESET},
    {RRM_REG_WL_LAST, RRM_WL_LAST_MASK, RRM_WL_LAST_RESET},
    {RRM_REG_INTERP_CFG,
     RRM_INTERP_CFG_ENABLE | RRM_INTERP_CFG_EDGE |
         (RRM_INTERP_CFG_MIN_CONF_MASK << RRM_INTERP_CFG_MIN_CONF_SHIFT),
     RRM_INTERP_CFG_RESET},
    {RRM_REG_TEMP_CFG, RRM_TEMP_CFG_ENABLE | (RRM_TEMP_CFG_REF_MASK << RRM_TEMP_CFG_REF_SHIFT),
     RRM_TEMP_CFG_RESET},
    {RRM_REG_PLANE_CFG,
     RRM_PLANE_CFG_INDEPENDENT | (RRM_PLANE_CFG_GAP_MASK << RRM_PLANE_CFG_GAP_SHIFT),
     RRM_PLANE_CFG_RESET},
};
constexpr unsigned kDecDeadline = 4;
constexpr unsigned kSoftCfg = 14;
constexpr unsigned kValleyCfg = 15;
constexpr unsigned kScratchLo = 16;
constexpr unsigned kScratchHi = 17;
constexpr unsigned kValleySat = 18;
constexpr unsigned kWlLast = 19;
constexpr unsigned kInterpCfg = 20;
constexpr unsigned kTempCfg = 21;
constexpr unsigned kPlaneCfg = 22;
constexpr unsigned kScalarCount = sizeof kScalars / sizeof kScalars[0];

// A DIE_TEMP write reaches cfg_die_temp in the fourth cycle after its access.
constexpr unsigned kDieTempDelay = 4;

// Bytes of a DIE_TEMP word that hold a die of the build.
uint32_t presentBytes(unsigned die_count, unsigned word) {
  uint32_t mask = 0;
  for (unsigned i = 0; i < RRM_DIE_TEMP_DIES_PER_WORD; ++i)
    if (word * RRM_DIE_TEMP_DIES_PER_WORD + i < die_count) mask |= RRM_DIE_TEMP_MASK << (8 * i);
  return mask;
}

// Interrupt bit raised by each counter event, or none.
uint32_t irqForCounter(unsigned counter) {
  switch (counter) {
    case RRM_CNT_DUP_TAG: return RRM_IRQ_DUP_TAG;
    case RRM_CNT_OP_TIMEOUT: return RRM_IRQ_OP_TIMEOUT;
    case RRM_CNT_CORRUPT_STATUS: return RRM_IRQ_CORRUPT_STATUS;
    case RRM_CNT_PARITY: return RRM_IRQ_PARITY;
    case RRM_CNT_OP_ERROR: return RRM_IRQ_OP_ERROR;
    case RRM_CNT_UNTRUSTED: return RRM_IRQ_UNTRUSTED;
    case RRM_CNT_BAD_REQ: return RRM_IRQ_BAD_REQ;
    case RRM_CNT_EVENT_OVERFLOW: return RRM_IRQ_EVENT_OVERFLOW;
    case RRM_CNT_BAD_SENSE: return RRM_IRQ_SENSE_ERROR;
    case RRM_CNT_AXI_ERROR: return RRM_IRQ_AXI_ERROR;
    case RRM_CNT_REFINE_TIMEOUT: return RRM_IRQ_REFINE_TIMEOUT;
    default: return 0;
  }
}

struct Inputs {
  bool rst_n = true;
  bool psel = false, penable = false, pwrite = false;
  unsigned paddr = 0;
  uint32_t pwdata = 0;
  unsigned pstrb = 0xF;
  bool bind_valid = false, bind_bank = false, release_valid = false, release_bank = false;
  uint32_t cnt_event = 0;
  bool pred_clamp_defaults = false;  // second event of the prediction-clamp counter
  bool refine_axi_error = false;     // second event of the AXI error counter
  bool event_push = false;
  bool event_valid = false;
  uint64_t event_head = 0;
  unsigned event_level = 0;
  bool preload_valid = false;
  unsigned preload_index = 0;
  uint32_t preload_value = 0;
  bool plane_busy_jobs = false;
  bool plane_busy_sched = false;
};

struct Outputs {
  bool pready = false;
  uint32_t prdata = 0;
  bool pslverr = false;
  bool irq = false;
  bool active_bank = false;
  bool tbl_wr_valid = false, tbl_wr_bank = false;
  unsigned tbl_wr_addr = 0;
  uint32_t tbl_wr_data = 0;
  bool die_cmd_valid = false;
  unsigned die_cmd_die = 0, die_cmd_op = 0;
  bool usec_tick = false;
  unsigned usec_now = 0;
  bool event_pop = false;
  unsigned drain_span = 0;
  uint32_t scalar[kScalarCount] = {};
  uint32_t die_temp[RRM_DIE_TEMP_WORDS] = {};  // as cfg_die_temp shows it
};

// REFERENCE MODEL
class Model {
 public:
  Model(unsigned die_count, bool soft_en, bool xor_en)
      : die_count_(die_count), soft_en_(soft_en), xor_en_(xor_en) {
    reset();
  }

  void reset() {
    for (unsigned i = 0; i < kScalarCount; ++i) scalar_[i] = kScalars[i].reset;
    for (auto& c : counter_) c = 0;
    irq_status_ = 0;
    overflow_ = false;
    active_ = false;
    bound_[0] = bound_[1] = 0;
    tbl_valid_ = false;
    die_valid_ = false;
    div_count_ = 0;
    usec_now_ = 0;
    tick_ = false;
    hold_ = false;
    held_ = 0;
    hold_end_ = 0;
    for (unsigned w = 0; w < RRM_DIE_TEMP_WORDS; ++w) {
      die_temp_[w] = RRM_DIE_TEMP_RESET & presentBytes(die_count_, w);
      die_temp_out_[w] = die_temp_[w];
    }
    pending_.clear();
  }

  unsigned bound(unsigned bank) const { return bound_[bank]; }
  bool active() const { return active_; }
  uint32_t counter(unsigned n) const { return counter_[n]; }

  int scalarIndex(unsigned address) const {
    for (unsigned i = 0; i < kScalarCount; ++i)
      if (kScalars[i].address == address) return int(i);
    return -1;
  }

  bool shadowBusy(const Inputs& in) const {
    const bool shadow = !active_;
    return bound_[shadow] != 0 || (in.bind_valid && in.bind_bank == shadow);
  }

  static bool isTable(unsigned a) { return a >= RRM_REG_TABLE_BASE && a <= RRM_REG_TABLE_END; }
  static bool isDieTemp(unsigned a) {
    return a >= RRM_REG_DIE_TEMP_BASE && a <= RRM_REG_DIE_TEMP_END;
  }
  static bool isCounter(unsigned a) {
    return a >= RRM_REG_COUNTER(0) && a < RRM_REG_COUNTER(RRM_CNT_COUNT);
  }

  bool error(const Inputs& in) const {
    const unsigned a = in.paddr;
    const bool event_register =
        a == RRM_REG_EVENT_STATUS || a == RRM_REG_EVENT_LO || a == RRM_REG_EVENT_HI;
    const bool mapped = (a & 3) == 0 && (a <= RRM_REG_VALLEY_SAT || a == RRM_REG_VERSION ||
                                         a == RRM_REG_WL_LAST || a == RRM_REG_INTERP_CFG ||
                                         a == RRM_REG_TEMP_CFG || a == RRM_REG_PLANE_CFG ||
                                         isDieTemp(a) ||
                                         event_register || isCounter(a) || isTable(a));
    if (!mapped) return true;
    if (!in.pwrite) return false;
    if (in.pstrb != 0xF) return true;
    if (a == RRM_REG_ID || a == RRM_REG_BUILD || a == RRM_REG_STATUS || a == RRM_REG_VERSION)
      return true;
    if (a == RRM_REG_EVENT_LO || a == RRM_REG_EVENT_HI) return true;
    if (a == RRM_REG_BANK && (in.pwdata & RRM_BANK_COMMIT) && shadowBusy(in)) return true;
    if (isTable(a) && shadowBusy(in)) return true;
    if (a == RRM_REG_PLANE_CFG && (in.plane_busy_jobs || in.plane_busy_sched)) return true;
    if (a == RRM_REG_DIE_CMD) {
      const unsigned die = (in.pwdata >> RRM_DIE_CMD_DIE_SHIFT) & RRM_DIE_CMD_DIE_MASK;
      const unsigned op = (in.pwdata >> RRM_DIE_CMD_OP_SHIFT) & RRM_DIE_CMD_OP_MASK;
      if (op == 0 || die >= die_count_) return true;
    }
    return false;
  }

  uint32_t readValue(const Inputs& in) const {
    const unsigned a = in.paddr;
    if (isCounter(a)) return counter_[(a - RRM_REG_COUNTER_BASE) / 4];
    if (isDieTemp(a)) return die_temp_[(a - RRM_REG_DIE_TEMP_BASE) / 4];
    const int index = scalarIndex(a);
    if (index >= 0) return scalar_[index];
    switch (a) {
      case RRM_REG_ID: return RRM_ID_VALUE;
      case RRM_REG_VERSION: return RRM_VERSION_VALUE;
      case RRM_REG_BUILD:
        return (die_count_ & RRM_BUILD_DIE_COUNT_MASK) | (soft_en_ ? RRM_BUILD_SOFT_EN : 0) |
               (xor_en_ ? RRM_BUILD_XOR_EN : 0);
      case RRM_REG_BANK:
        return (active_ ? RRM_BANK_ACTIVE : 0) | (shadowBusy(in) ? RRM_BANK_SHADOW_BUSY : 0);
      case RRM_REG_IRQ_STATUS: return irq_status_;
      case RRM_REG_EVENT_STATUS:
        return (in.event_level & RRM_EVENT_STATUS_COUNT_MASK) |
               (overflow_ ? RRM_EVENT_STATUS_OVERFLOW : 0);
      case RRM_REG_EVENT_LO: return in.event_valid ? uint32_t(in.event_head) : 0;
      case RRM_REG_EVENT_HI: return in.event_valid ? uint32_t(in.event_head >> 32) : 0;
      default: return 0;
    }
  }

  Outputs outputs(const Inputs& in) const {
    Outputs out;
    const bool access = in.rst_n && in.psel && in.penable;
    out.pready = in.rst_n;
    out.pslverr = access && error(in);
    out.prdata = (access && !in.pwrite && !out.pslverr) ? readValue(in) : 0;
    out.irq = (irq_status_ & scalar_[scalarIndex(RRM_REG_IRQ_ENABLE)]) != 0;
    out.active_bank = active_;
    out.tbl_wr_valid = tbl_valid_;
    out.tbl_wr_bank = tbl_bank_;
    out.tbl_wr_addr = tbl_addr_;
    out.tbl_wr_data = tbl_data_;
    out.die_cmd_valid = die_valid_;
    out.die_cmd_die = die_die_;
    out.die_cmd_op = die_op_;
    out.usec_tick = tick_;
    out.usec_now = usec_now_;
    out.event_pop = access && !in.pwrite && !out.pslverr && in.paddr == RRM_REG_EVENT_HI &&
                    in.event_valid;
    out.drain_span = drainSpan();
    for (unsigned i = 0; i < kScalarCount; ++i) out.scalar[i] = scalar_[i];
    for (unsigned w = 0; w < RRM_DIE_TEMP_WORDS; ++w) out.die_temp[w] = die_temp_out_[w];
    return out;
  }

  // The span is DEC_DEADLINE, or the larger of the held value and DEC_DEADLINE
  // while a hold lasts.
  unsigned drainSpan() const {
    const unsigned deadline = scalar_[kDecDeadline];
    return hold_ && held_ > deadline ? held_ : deadline;
  }

  void step(const Inputs& in) {
    if (!in.rst_n) {
      reset();
      return;
    }
    const bool access = in.psel && in.penable;
    const bool write_ok = access && in.pwrite && !error(in);
    const unsigned a = in.paddr;
    const unsigned usec_count = usec_now_ & 0xFFFFu;

    // A lowering write holds the span at its value just before the write until
    // usec_count reaches the write's microsecond plus that value plus 1.
    if (write_ok && a == RRM_REG_DEC_DEADLINE &&
        (in.pwdata & RRM_DEC_DEADLINE_MASK) < scalar_[kDecDeadline]) {
      held_ = drainSpan();
      hold_end_ = (usec_count + held_ + 1) & 0xFFFFu;
      hold_ = true;
    }

    // DIE TEMPERATURES
    // Reads see a write at once, the output four cycles after its access.
    for (auto& write : pending_) {
      if (--write.cycles_left == 0) die_temp_out_[write.word] = write.data;
    }
    while (!pending_.empty() && pending_.front().cycles_left == 0) pending_.pop_front();
    if (write_ok && isDieTemp(a)) {
      const unsigned word = (a - RRM_REG_DIE_TEMP_BASE) / 4;
      die_temp_[word] = in.pwdata & presentBytes(die_count_, word);
      pending_.push_back({kDieTempDelay - 1, word, die_temp_[word]});
    }

    // TIME BASE
    const unsigned div = scalar_[scalarIndex(RRM_REG_USEC_DIV)];
    const bool wrap = div_count_ + 1 >= div;
    tick_ = wrap;
    if (wrap) {
      div_count_ = 0;
      usec_now_ = (usec_now_ + 1) & 0xFFFFF;
    } else {
      ++div_count_;
    }
    const unsigned usec_next = usec_now_ & 0xFFFFu;
    if (hold_ && usec_next != usec_count && usec_next == hold_end_) hold_ = false;

    // BROADCASTS
    tbl_valid_ = write_ok && isTable(a);
    if (tbl_valid_) {
      tbl_bank_ = !active_;
      tbl_addr_ = a;
      tbl_data_ = in.pwdata;
    }
    die_valid_ = write_ok && a == RRM_REG_DIE_CMD;
    if (die_valid_) {
      die_die_ = (in.pwdata >> RRM_DIE_CMD_DIE_SHIFT) & RRM_DIE_CMD_DIE_MASK;
      die_op_ = (in.pwdata >> RRM_DIE_CMD_OP_SHIFT) & RRM_DIE_CMD_OP_MASK;
    }

    // INTERRUPTS
    uint32_t set = in.event_push ? RRM_IRQ_HEALTH : 0;
    for (unsigned n = 0; n < RRM_CNT_COUNT; ++n)
      if ((in.cnt_event >> n) & 1) set |= irqForCounter(n);
    if (in.refine_axi_error) set |= RRM_IRQ_AXI_ERROR;
    if (write_ok && a == RRM_REG_IRQ_STATUS) irq_status_ &= ~in.pwdata;
    irq_status_ = (irq_status_ | set) & RRM_IRQ_ALL;

    // COUNTERS
    // The prediction-clamp counter counts first reads and reads at the defaults,
    // and the AXI error counter the errors of XOR recovery and of refinement, so
    // each can add two in a cycle.
    for (unsigned n = 0; n < RRM_CNT_COUNT; ++n) {
      uint64_t events = (in.cnt_event >> n) & 1;
      if (n == RRM_CNT_PRED_CLAMP && in.pred_clamp_defaults) ++events;
      if (n == RRM_CNT_AXI_ERROR && in.refine_axi_error) ++events;
      if (write_ok && a == RRM_REG_COUNTER(n)) {
        counter_[n] = uint32_t(events);
      } else {
        counter_[n] = uint32_t(std::min<uint64_t>(counter_[n] + events, 0xFFFFFFFFull));
      }
    }
    if (in.preload_valid) counter_[in.preload_index] = in.preload_value;

    // EVENT QUEUE OVERFLOW, SET WINS OVER CLEAR
    if (write_ok && a == RRM_REG_EVENT_STATUS && (in.pwdata & RRM_EVENT_STATUS_OVERFLOW))
      overflow_ = false;
    if ((in.cnt_event >> RRM_CNT_EVENT_OVERFLOW) & 1) overflow_ = true;

    // BANKS
    for (unsigned bank = 0; bank < 2; ++bank) {
      if (in.bind_valid && in.bind_bank == bank) ++bound_[bank];
      if (in.release_valid && in.release_bank == bank) --bound_[bank];
    }
    if (write_ok && a == RRM_REG_BANK && (in.pwdata & RRM_BANK_COMMIT)) active_ = !active_;

    // SCALARS
    const int index = scalarIndex(a);
    if (write_ok && index >= 0) scalar_[index] = in.pwdata & kScalars[index].mask;
  }

 private:
  unsigned die_count_;
  bool soft_en_, xor_en_;
  uint32_t scalar_[kScalarCount];
  uint32_t counter_[RRM_CNT_COUNT];
  uint32_t irq_status_;
  bool overflow_;
  bool active_;
  unsigned bound_[2];
  bool tbl_valid_, tbl_bank_ = false;
  unsigned tbl_addr_ = 0;
  uint32_t tbl_data_ = 0;
  bool die_valid_;
  unsigned die_die_ = 0, die_op_ = 0;
  unsigned div_count_;
  unsigned usec_now_;
  bool tick_;
  bool hold_;
  unsigned held_;
  unsigned hold_end_;
  struct PendingWrite {
    unsigned cycles_left;
    unsigned word;
    uint32_t data;
  };
  uint32_t die_temp_[RRM_DIE_TEMP_WORDS];
  uint32_t die_temp_out_[RRM_DIE_TEMP_WORDS];
  std::deque<PendingWrite> pending_;
};

struct Transfer {
  bool write = false;
  unsigned address = 0;
  uint32_t data = 0;
  unsigned strobe = 0xF;
  unsigned gap = 0;  // idle cycles before the setup phase, when no random gap is set
  // Results.
  bool done = false;
  uint32_t read_data = 0;
  bool error = false;
  unsigned usec_count = 0;  // microsecond of the access phase
  uint64_t setup_cycle = 0;
  uint64_t done_cycle = 0;
};

// TESTBENCH
class Bench {
 public:
  Bench(VerilatedContext* context, unsigned die_count, bool soft_en, bool xor_en, uint32_t seed)
      : top_(new Vrrm_regs_tb{context}),
        model_(die_count, soft_en, xor_en),
        die_count_(die_count),
        rng(seed) {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->eval();
  }
  ~Bench() { top_->final(); }

  TestCount count;
  std::mt19937 rng;
  uint64_t cycle = 0;
  uint64_t transfers = 0;
  uint64_t errors_seen = 0;

  // Random side traffic, in events per 1000 cycles.
  unsigned event_rate = 0;
  unsigned bind_rate = 0;
  unsigned release_rate = 0;
  unsigned shadow_bind_rate = 0;
  unsigned gap_max = 0;

  // Inputs forced by a directed step.
  uint32_t force_events = 0;
  bool force_defaults = false;
  bool force_refine_axi_error = false;
  bool force_push = false;
  std::deque<uint64_t> events;  // the event queue as the health monitor shows it
  uint64_t pops = 0;
  bool force_bind = false, force_bind_bank = false;
  bool force_release = false, force_release_bank = false;
  bool force_preload = false;
  unsigned preload_index = 0;
  uint32_t preload_value = 0;
  // Plane busy inputs: set in every cycle, in the access phase only, in the setup phase only,
  // or at random at the rate below.
  enum class Busy { kNone, kAlways, kAccess, kSetup };
  Busy busy_jobs = Busy::kNone;
  Busy busy_sched = Busy::kNone;
  unsigned plane_busy_rate = 0;

  Model& model() { return model_; }
  Vrrm_regs_tb& dut() { return *top_; }
  unsigned usecCount() const { return top_->usec_now & 0xFFFFu; }

  unsigned random(unsigned limit) { return unsigned(rng() % limit); }

  // One clock cycle with the given reset level.
  void cycleOnce(bool rst_n) {
    Inputs in;
    in.rst_n = rst_n;
    driveApb(in);
    driveSide(in);
    apply(in);
    top_->eval();
    compare(in);

    if (rst_n && in.psel && in.penable && top_->s_apb_pready && current_) {
      current_->done = true;
      current_->read_data = top_->s_apb_prdata;
      current_->error = top_->s_apb_pslverr;
      current_->usec_count = top_->usec_now & 0xFFFFu;
      current_->done_cycle = cycle;
      errors_seen += current_->error;
      ++transfers;
      current_.reset();
      phase_ = Phase::kIdle;
      gap_ = gap_max ? random(gap_max + 1) : 0;
      if (!gap_max && !queue_.empty()) gap_ = queue_.front()->gap;
    } else if (in.psel && !in.penable) {
      phase_ = Phase::kAccess;
    }
    if (in.event_push && events.size() < RRM_EVENT_DEPTH)
      events.push_back((uint64_t(rng()) << 32 | rng()) & 0x3FFFFFFFFFFFull);
    if (bool(top_->event_pop) && !events.empty()) {
      events.pop_front();
      ++pops;
    }
    model_.step(in);
    tick();
  }

  // Runs one transfer to completion and returns it.
  Transfer run(Transfer t, unsigned limit = 100) {
    auto shared = std::make_shared<Transfer>(t);
    queue_.push_back(shared);
    for (unsigned i = 0; i < limit && !shared->done; ++i) cycleOnce(true);
    count.check(shared->done, "transfer completes");
    return *shared;
  }

  uint32_t read(unsigned address, bool expect_error = false) {
    Transfer t;
    t.address = address;
    const Transfer r = run(t);
    count.check(r.error == expect_error, "read response " + std::to_string(address));
    count.check(r.done_cycle == r.setup_cycle + 1, "read has no wait state");
    return r.read_data;
  }

  bool write(unsigned address, uint32_t data, unsigned strobe = 0xF) {
    Transfer t;
    t.write = true;
    t.address = address;
    t.data = data;
    t.strobe = strobe;
    const Transfer r = run(t);
    count.check(r.done_cycle == r.setup_cycle + 1, "write has no wait state");
    return !r.error;
  }

  void queue(const Transfer& t) { queue_.push_back(std::make_shared<Transfer>(t)); }
  std::shared_ptr<Transfer> queueShared(const Transfer& t) {
    queue_.push_back(std::make_shared<Transfer>(t));
    return queue_.back();
  }
  unsigned dieCount() const { return die_count_; }
  uint32_t dieTempOutput(unsigned word) const { return top_->cfg_die_temp[word]; }
  bool busy() const { return current_ != nullptr || !queue_.empty(); }

  void idle(unsigned cycles) {
    for (unsigned i = 0; i < cycles; ++i) cycleOnce(true);
  }

  // Reset with the APB master in one of three states: idle, in a setup
  // phase, or in an access phase that it holds through the reset.
  void reset(unsigned cycles, unsigned apb_state, unsigned held_address = RRM_REG_ID) {
    current_.reset();
    queue_.clear();
    phase_ = Phase::kIdle;
    gap_ = 0;
    if (apb_state != 0) {
      auto held = std::make_shared<Transfer>();
      held->address = held_address;
      current_ = held;
      phase_ = apb_state == 1 ? Phase::kSetup : Phase::kAccess;
      held_in_reset_ = held;
    }
    for (unsigned i = 0; i < cycles; ++i) {
      cycleOnce(false);
      if (apb_state == 1) phase_ = Phase::kSetup;
    }
  }

  std::shared_ptr<Transfer> held_in_reset_;

 private:
  enum class Phase { kIdle, kSetup, kAccess };

  void driveApb(Inputs& in) {
    if (phase_ == Phase::kIdle) {
      if (gap_ > 0) {
        --gap_;
      } else if (!current_ && !queue_.empty()) {
        current_ = queue_.front();
        queue_.pop_front();
        phase_ = Phase::kSetup;
      }
    }
    if (phase_ == Phase::kIdle || !current_) {
      in.psel = false;
      in.penable = false;
      in.paddr = rng() & 0xFFFF;
      in.pwrite = random(2);
      in.pwdata = rng();
      in.pstrb = random(16);
      return;
    }
    in.psel = true;
    in.penable = phase_ == Phase::kAccess;
    in.pwrite = current_->write;
    in.paddr = current_->address;
    in.pwdata = current_->write ? current_->data : rng();
    in.pstrb = current_->write ? current_->strobe : 0;
    if (phase_ == Phase::kSetup) current_->setup_cycle = cycle;
  }

  void driveSide(Inputs& in) {
    in.cnt_event = force_events;
    in.event_push = force_push;
    for (unsigned n = 0; n < RRM_CNT_COUNT; ++n)
      if (event_rate && random(1000) < event_rate) in.cnt_event |= 1u << n;
    in.pred_clamp_defaults = force_defaults || (event_rate && random(1000) < event_rate);
    in.refine_axi_error = force_refine_axi_error || (event_rate && random(1000) < event_rate);
    if (event_rate && random(1000) < event_rate) in.event_push = true;
    in.event_valid = !events.empty();
    in.event_head = events.empty() ? (uint64_t(rng()) << 32 | rng()) : events.front();
    in.event_level = unsigned(events.size());

    const bool active = model_.active();
    in.bind_valid = force_bind;
    in.bind_bank = force_bind_bank;
    if (!force_bind && bind_rate && random(1000) < bind_rate) {
      in.bind_valid = true;
      in.bind_bank = (shadow_bind_rate && random(1000) < shadow_bind_rate) ? !active : active;
    }
    in.release_valid = force_release;
    in.release_bank = force_release_bank;
    if (!force_release && release_rate && random(1000) < release_rate) {
      const bool bank = random(2);
      if (model_.bound(bank) > 0) {
        in.release_valid = true;
        in.release_bank = bank;
      }
    }
    in.preload_valid = force_preload;
    in.preload_index = preload_index;
    in.preload_value = preload_value;
    in.plane_busy_jobs = busyNow(busy_jobs);
    in.plane_busy_sched = busyNow(busy_sched);
  }

  bool busyNow(Busy mode) {
    if (plane_busy_rate && random(1000) < plane_busy_rate) return true;
    switch (mode) {
      case Busy::kAlways: return true;
      case Busy::kAccess: return phase_ == Phase::kAccess;
      case Busy::kSetup: return phase_ == Phase::kSetup;
      default: return false;
    }
  }

  void apply(const Inputs& in) {
    top_->rst_n = in.rst_n;
    top_->s_apb_psel = in.psel;
    top_->s_apb_penable = in.penable;
    top_->s_apb_pwrite = in.pwrite;
    top_->s_apb_paddr = in.paddr;
    top_->s_apb_pwdata = in.pwdata;
    top_->s_apb_pstrb = in.pstrb;
    top_->s_apb_pprot = random(8);
    top_->bind_valid = in.bind_valid;
    top_->bind_bank = in.bind_bank;
    top_->release_valid = in.release_valid;
    top_->release_bank = in.release_bank;
    top_->cnt_event = in.cnt_event;
    top_->cnt_pred_clamp_defaults = in.pred_clamp_defaults;
    top_->cnt_refine_axi_error = in.refine_axi_error;
    top_->event_push = in.event_push;
    top_->event_valid = in.event_valid;
    top_->event_head = in.event_head;
    top_->event_level = in.event_level;
    top_->preload_valid = in.preload_valid;
    top_->preload_index = in.preload_index;
    top_->preload_value = in.preload_value;
    top_->plane_busy_jobs = in.plane_busy_jobs;
    top_->plane_busy_sched = in.plane_busy_sched;
  }

  void compare(const Inputs& in) {
    const Outputs want = model_.outputs(in);
    Vrrm_regs_tb& d = *top_;
    // State before the first reset edge is random and is not compared.
    if (!initialized_) {
      count.check(!d.s_apb_pready && !d.s_apb_pslverr, "no response before the first reset");
      if (!in.rst_n) initialized_ = true;
      return;
    }
    bool ok = true;
    auto expect = [&](bool good, const char* what) {
      if (!good && mismatches_ < 20) {
        std::printf("cycle %llu: %s differs (addr %04x write %d)\n", (unsigned long long)cycle,
                    what, in.paddr, in.pwrite);
        ++mismatches_;
      }
      ok = ok && good;
    };
    expect(bool(d.s_apb_pready) == want.pready, "pready");
    expect(bool(d.s_apb_pslverr) == want.pslverr, "pslverr");
    if (in.psel && in.penable && !in.pwrite && in.rst_n) expect(d.s_apb_prdata == want.prdata, "prdata");
    expect(bool(d.irq) == want.irq, "irq");
    expect(bool(d.active_bank) == want.active_bank, "active_bank");
    expect(bool(d.tbl_wr_valid) == want.tbl_wr_valid, "tbl_wr_valid");
    if (want.tbl_wr_valid) {
      expect(bool(d.tbl_wr_bank) == want.tbl_wr_bank, "tbl_wr_bank");
      expect(d.tbl_wr_addr == want.tbl_wr_addr, "tbl_wr_addr");
      expect(d.tbl_wr_data == want.tbl_wr_data, "tbl_wr_data");
    }
    expect(bool(d.die_cmd_valid) == want.die_cmd_valid, "die_cmd_valid");
    if (want.die_cmd_valid) {
      expect(d.die_cmd_die == want.die_cmd_die, "die_cmd_die");
      expect(d.die_cmd_op == want.die_cmd_op, "die_cmd_op");
    }
    expect(bool(d.usec_tick) == want.usec_tick, "usec_tick");
    expect(d.usec_now == want.usec_now, "usec_now");
    expect(bool(d.event_pop) == want.event_pop, "event_pop");

    // Configuration outputs against the register values.
    const uint32_t* s = want.scalar;
    expect(d.cfg_auto_restore == s[0], "cfg_auto_restore");
    expect(d.cfg_step_budget == s[1], "cfg_step_budget");
    expect(d.cfg_time_budget == s[2], "cfg_time_budget");
    expect(d.cfg_op_timeout == s[3], "cfg_op_timeout");
    expect(d.cfg_dec_deadline == s[4], "cfg_dec_deadline");
    expect(d.cfg_drain_span == want.drain_span, "cfg_drain_span");
    expect(d.cfg_trust == s[5], "cfg_trust");
    expect(d.cfg_erased_ones == s[6], "cfg_erased_ones");
    expect(d.cfg_pi_ones == s[7], "cfg_pi_ones");
    expect(d.cfg_host_burst == ((s[8] >> RRM_SCHED_HOST_BURST_SHIFT) & RRM_SCHED_HOST_BURST_MASK),
           "cfg_host_burst");
    expect(d.cfg_first_age == ((s[8] >> RRM_SCHED_FIRST_AGE_SHIFT) & RRM_SCHED_FIRST_AGE_MASK),
           "cfg_first_age");
    expect(d.cfg_zone0 == s[9], "cfg_zone0");
    expect(d.cfg_zone1 == s[10], "cfg_zone1");
    expect(d.cfg_zone2 == s[11], "cfg_zone2");
    expect(d.cfg_usec_div == s[12], "cfg_usec_div");
    expect(d.cfg_wl_last == s[kWlLast], "cfg_wl_last");
    expect(bool(d.cfg_interp_enable) == bool(s[kInterpCfg] & RRM_INTERP_CFG_ENABLE),
           "cfg_interp_enable");
    expect(bool(d.cfg_interp_edge) == bool(s[kInterpCfg] & RRM_INTERP_CFG_EDGE), "cfg_interp_edge");
    expect(d.cfg_interp_min_conf ==
               ((s[kInterpCfg] >> RRM_INTERP_CFG_MIN_CONF_SHIFT) & RRM_INTERP_CFG_MIN_CONF_MASK),
           "cfg_interp_min_conf");

    // Settings of the new stages: out-of-range values reach the units clamped.
    const unsigned senses = (s[kSoftCfg] >> RRM_SOFT_CFG_SENSES_SHIFT) & RRM_SOFT_CFG_SENSES_MASK;
    const unsigned probes =
        (s[kValleyCfg] >> RRM_VALLEY_CFG_PROBES_SHIFT) & RRM_VALLEY_CFG_PROBES_MASK;
    const unsigned spacing =
        (s[kValleyCfg] >> RRM_VALLEY_CFG_SPACING_SHIFT) & RRM_VALLEY_CFG_SPACING_MASK;
    expect(d.cfg_soft_senses == (senses == 0 ? 1u : senses > 5 ? 5u : senses), "cfg_soft_senses");
    expect(bool(d.cfg_refine) == bool(s[kSoftCfg] & RRM_SOFT_CFG_REFINE), "cfg_refine");
    expect(d.cfg_refine_timeout == (s[kSoftCfg] >> RRM_SOFT_CFG_TIMEOUT_SHIFT), "cfg_refine_timeout");
    expect(bool(d.cfg_valley_enable) == bool(s[kValleyCfg] & RRM_VALLEY_CFG_ENABLE),
           "cfg_valley_enable");
    expect(d.cfg_valley_probes == (probes < 3 ? 3u : probes > 5 ? 5u : probes), "cfg_valley_probes");
    expect(d.cfg_valley_spacing == (spacing == 0 ? 1u : spacing), "cfg_valley_spacing");
    const unsigned first_jump =
        (s[kValleyCfg] >> RRM_VALLEY_CFG_FIRST_JUMP_SHIFT) & RRM_VALLEY_CFG_FIRST_JUMP_MASK;
    const unsigned max_jump =
        (s[kValleyCfg] >> RRM_VALLEY_CFG_MAX_JUMP_SHIFT) & RRM_VALLEY_CFG_MAX_JUMP_MASK;
    expect(d.cfg_valley_steer ==
               ((s[kValleyCfg] >> RRM_VALLEY_CFG_STEER_SHIFT) & RRM_VALLEY_CFG_STEER_MASK),
           "cfg_valley_steer");
    expect(d.cfg_valley_first_jump == (first_jump == 0 ? 1u : first_jump), "cfg_valley_first_jump");
    expect(d.cfg_valley_max_jump == (max_jump == 0 ? 1u : max_jump), "cfg_valley_max_jump");
    expect(d.cfg_valley_sat == s[kValleySat], "cfg_valley_sat");
    expect(uint64_t(d.cfg_scratch) == ((uint64_t(s[kScratchHi]) << 32) | s[kScratchLo]),
           "cfg_scratch");
    expect(bool(d.cfg_temp_enable) == bool(s[kTempCfg] & RRM_TEMP_CFG_ENABLE), "cfg_temp_enable");
    expect(d.cfg_temp_ref == ((s[kTempCfg] >> RRM_TEMP_CFG_REF_SHIFT) & RRM_TEMP_CFG_REF_MASK),
           "cfg_temp_ref");
    for (unsigned w = 0; w * RRM_DIE_TEMP_DIES_PER_WORD < die_count_; ++w)
      expect(d.cfg_die_temp[w] == want.die_temp[w], "cfg_die_temp");
    expect(bool(d.cfg_plane_independent) == bool(s[kPlaneCfg] & RRM_PLANE_CFG_INDEPENDENT),
           "cfg_plane_independent");
    expect(d.cfg_plane_gap == ((s[kPlaneCfg] >> RRM_PLANE_CFG_GAP_SHIFT) & RRM_PLANE_CFG_GAP_MASK),
           "cfg_plane_gap");
    ++compared_;
    if (!ok) ++cycle_failures_;
  }

 public:
  bool finishCompare() {
    return count.check(cycle_failures_ == 0,
                       "cycle model agrees on " + std::to_string(compared_) + " cycles");
  }

 private:
  void tick() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    ++cycle;
  }

  std::unique_ptr<Vrrm_regs_tb> top_;
  Model model_;
  unsigned die_count_;
  std::deque<std::shared_ptr<Transfer>> queue_;
  std::shared_ptr<Transfer> current_;
  Phase phase_ = Phase::kIdle;
  unsigned gap_ = 0;
  uint64_t compared_ = 0;
  uint64_t cycle_failures_ = 0;
  unsigned mismatches_ = 0;
  bool initialized_ = false;
};

// DRAIN SPAN
// Expected values follow the Registers section: a write that lowers
// DEC_DEADLINE holds the span at its value just before the write until
// usec_count reaches the write's microsecond plus that value plus 1.
Transfer writeDeadline(Bench& bench, unsigned value) {
  Transfer t;
  t.write = true;
  t.address = RRM_REG_DEC_DEADLINE;
  t.data = value;
  const Transfer r = bench.run(t);
  bench.count.check(!r.error, "DEC_DEADLINE write " + std::to_string(value));
  return r;
}

unsigned holdEnd(const Transfer& write, unsigned held) {
  return (write.usec_count + held + 1) & 0xFFFFu;
}

// Runs from the cycle after a write until usec_count steps onto the end. The
// span must read before the end and after from that cycle on.
void watchHold(Bench& bench, unsigned from, unsigned end, unsigned before, unsigned after,
               const std::string& what) {
  unsigned previous = from;
  bool held = true;
  bool ended = false;
  const uint64_t limit = bench.cycle + 0x10002ull * 4;
  while (bench.cycle < limit) {
    const unsigned now = bench.usecCount();
    if (now != previous && now == end) {
      ended = true;
      break;
    }
    held = held && bench.dut().cfg_drain_span == before;
    previous = now;
    bench.idle(1);
  }
  bench.count.check(ended, what + ": usec_count reaches the end");
  bench.count.check(held, what + ": span held until the end");
  bench.count.check(bench.dut().cfg_drain_span == after, what + ": span at the end");
  bench.idle(1);
  bench.count.check(bench.dut().cfg_drain_span == after, what + ": span after the end");
}

void testDrainSpan(Bench& bench) {
  TestCount& count = bench.count;
  bench.reset(3, 0);
  count.check(bench.write(RRM_REG_USEC_DIV, 4), "USEC_DIV 4");
  count.check(bench.dut().cfg_drain_span == RRM_DEC_DEADLINE_RESET, "span at reset");

  // Lower once.
  {
    const Transfer w = writeDeadline(bench, 40);
    count.check(bench.dut().cfg_dec_deadline == 40, "lowered DEC_DEADLINE applies at once");
    watchHold(bench, w.usec_count, holdEnd(w, RRM_DEC_DEADLINE_RESET), RRM_DEC_DEADLINE_RESET, 40,
              "lower once");
  }

  // A write of the same value starts no hold and leaves a hold's end alone.
  {
    writeDeadline(bench, 40);
    bench.idle(1);
    count.check(bench.dut().cfg_drain_span == 40, "same value without a hold");
    const Transfer w = writeDeadline(bench, 25);
    bench.idle(4 * 9);
    writeDeadline(bench, 25);
    watchHold(bench, w.usec_count, holdEnd(w, 40), 40, 25, "same value during a hold");
  }

  // Lower twice: the second write takes the held value as its old value.
  {
    writeDeadline(bench, 100);
    const Transfer first = writeDeadline(bench, 60);
    bench.idle(4 * 30);
    const Transfer second = writeDeadline(bench, 20);
    const unsigned first_end = holdEnd(first, 100);
    const unsigned second_end = holdEnd(second, 100);
    count.check(first_end != second_end, "second lowering moves the end");
    watchHold(bench, second.usec_count, second_end, 100, 20, "lower twice");
  }

  // Raise during a hold, first below the held value and then above it.
  {
    writeDeadline(bench, 100);
    const Transfer w = writeDeadline(bench, 40);
    bench.idle(4 * 10);
    writeDeadline(bench, 70);
    bench.idle(1);
    count.check(bench.dut().cfg_drain_span == 100, "raise below the held value keeps it");
    watchHold(bench, w.usec_count, holdEnd(w, 100), 100, 70, "raise below the held value");

    const Transfer lower = writeDeadline(bench, 30);
    bench.idle(4 * 5);
    writeDeadline(bench, 90);
    bench.idle(1);
    count.check(bench.dut().cfg_drain_span == 90, "raise above the held value applies at once");
    watchHold(bench, lower.usec_count, holdEnd(lower, 70), 90, 90, "raise above the held value");

    // A lowering write after a raise holds the larger of the two.
    writeDeadline(bench, 10);
    bench.idle(4 * 5);
    writeDeadline(bench, 150);
    const Transfer last = writeDeadline(bench, 5);
    watchHold(bench, last.usec_count, holdEnd(last, 150), 150, 5, "lower after a raise");
  }

  // Reset during a hold.
  {
    writeDeadline(bench, 300);
    writeDeadline(bench, 50);
    bench.idle(4 * 20);
    count.check(bench.dut().cfg_drain_span == 300, "hold before reset");
    bench.reset(2, 0);
    bench.idle(1);
    count.check(bench.dut().cfg_drain_span == RRM_DEC_DEADLINE_RESET, "reset ends the hold");
  }

  // Wrap of usec_count, with a tick in every cycle.
  {
    count.check(bench.write(RRM_REG_USEC_DIV, 1), "USEC_DIV 1");
    while (bench.usecCount() != 0xFFC0u) bench.idle(1);
    const Transfer w = writeDeadline(bench, 12);
    const unsigned end = holdEnd(w, RRM_DEC_DEADLINE_RESET);
    count.check(end < w.usec_count, "hold end wraps");
    watchHold(bench, w.usec_count, end, RRM_DEC_DEADLINE_RESET, 12, "wrap");

    // A held value of 0xFFFF ends at the write's own microsecond, 2^16 us later.
    writeDeadline(bench, 0xFFFF);
    const Transfer full = writeDeadline(bench, 7);
    const uint64_t start = bench.cycle;
    watchHold(bench, full.usec_count, holdEnd(full, 0xFFFF), 0xFFFF, 7, "full-range hold");
    count.check(bench.cycle - start >= 0xFFFFu, "full-range hold lasts 2^16 us");
  }

  count.check(bench.write(RRM_REG_USEC_DIV, RRM_USEC_DIV_RESET), "USEC_DIV restore");
  writeDeadline(bench, RRM_DEC_DEADLINE_RESET);
}

// PREDICTION CLAMPS
// COUNTER 26 at 0x0E8 counts first reads and reads at the defaults, two at once
// when both come in one cycle, saturates and is cleared by a write that keeps the
// events of its own cycle.
void pulseClamps(Bench& bench, bool first, bool defaults, unsigned cycles = 1) {
  bench.force_events = first ? 1u << RRM_CNT_PRED_CLAMP : 0;
  bench.force_defaults = defaults;
  bench.idle(cycles);
  bench.force_events = 0;
  bench.force_defaults = false;
}

void clearClampsWith(Bench& bench, bool first, bool defaults) {
  Transfer t;
  t.write = true;
  t.address = 0x0E8;
  bench.queue(t);
  bench.force_events = first ? 1u << RRM_CNT_PRED_CLAMP : 0;
  bench.force_defaults = defaults;
  while (bench.busy()) bench.idle(1);
  bench.force_events = 0;
  bench.force_defaults = false;
}

void preloadClamps(Bench& bench, uint32_t value) {
  bench.preload_index = RRM_CNT_PRED_CLAMP;
  bench.preload_value = value;
  bench.force_preload = true;
  bench.idle(1);
  bench.force_preload = false;
}

void testPredictionClamps(Bench& bench) {
  TestCount& count = bench.count;
  count.check(RRM_REG_COUNTER(RRM_CNT_PRED_CLAMP) == 0x0E8u, "COUNTER 26 sits at 0x0E8");
  count.check(bench.write(0x0E8, 0), "COUNTER 26 cleared");
  count.check(bench.read(0x0E8) == 0, "COUNTER 26 reads zero after the clear");
  bench.read(0x0F4, true);
  count.check(!bench.write(0x0F4, 0), "write to 0x0F4 refused");

  count.check(bench.write(RRM_REG_IRQ_STATUS, RRM_IRQ_ALL), "interrupts cleared");
  const uint32_t table_clamps = bench.read(RRM_REG_COUNTER(RRM_CNT_CLAMP));
  pulseClamps(bench, true, false, 3);
  count.check(bench.read(0x0E8) == 3, "first reads count one each");
  pulseClamps(bench, false, true, 4);
  count.check(bench.read(0x0E8) == 7, "reads at the defaults count one each");
  pulseClamps(bench, true, true, 5);
  count.check(bench.read(0x0E8) == 17, "both in one cycle add two");
  count.check(bench.read(RRM_REG_COUNTER(RRM_CNT_CLAMP)) == table_clamps &&
                  bench.read(RRM_REG_IRQ_STATUS) == 0,
              "prediction clamps leave COUNTER 11 and the interrupts alone");

  clearClampsWith(bench, true, true);
  count.check(bench.read(0x0E8) == 2, "both events in the clearing cycle are kept");
  clearClampsWith(bench, false, true);
  count.check(bench.read(0x0E8) == 1, "a read at the defaults in the clearing cycle is kept");
  clearClampsWith(bench, true, false);
  count.check(bench.read(0x0E8) == 1, "a first read in the clearing cycle is kept");
  clearClampsWith(bench, false, false);
  count.check(bench.read(0x0E8) == 0, "a quiet clear reads zero");

  preloadClamps(bench, 0xFFFFFFFDu);
  pulseClamps(bench, true, true);
  count.check(bench.read(0x0E8) == 0xFFFFFFFFu, "two from 2^32 - 3 reach the top");
  preloadClamps(bench, 0xFFFFFFFEu);
  pulseClamps(bench, true, true);
  count.check(bench.read(0x0E8) == 0xFFFFFFFFu, "two from 2^32 - 2 saturate");
  pulseClamps(bench, true, true, 3);
  pulseClamps(bench, false, true, 2);
  count.check(bench.read(0x0E8) == 0xFFFFFFFFu, "a saturated counter stays");
  preloadClamps(bench, 0xFFFFFFFEu);
  pulseClamps(bench, false, true);
  count.check(bench.read(0x0E8) == 0xFFFFFFFFu, "one from 2^32 - 2 reaches the top");
  clearClampsWith(bench, true, true);
  count.check(bench.read(0x0E8) == 2, "a saturated counter clears and keeps both events");
  count.check(bench.write(0x0E8, 0), "COUNTER 26 cleared again");
}

// TEMPERATURES
// Expected values follow the Registers section. TEMP_CFG keeps [0] and [15:8],
// DIE_TEMP holds a byte per die and reads 0 for dies at or above DIE_COUNT,
// reads see a write at once and cfg_die_temp takes it in the fourth cycle after
// its access.
std::shared_ptr<Transfer> queueWrite(Bench& bench, unsigned address, uint32_t data,
                                     unsigned gap = 0) {
  Transfer t;
  t.write = true;
  t.address = address;
  t.data = data;
  t.gap = gap;
  return bench.queueShared(t);
}

std::shared_ptr<Transfer> queueRead(Bench& bench, unsigned address, unsigned gap = 0) {
  Transfer t;
  t.address = address;
  t.gap = gap;
  return bench.queueShared(t);
}

// Runs the queued transfers and a few cycles more, keeping the output word of
// every DIE_TEMP word as each cycle showed it.
struct OutputTrace {
  std::vector<uint64_t> cycles;
  std::vector<std::vector<uint32_t>> words;
};

// AXI ERRORS
// COUNTER 18 counts the failing bursts of XOR recovery and of the refinement
// read-back, two at once when both report in one cycle, and either raises
// interrupt bit 10.
void pulseAxiErrors(Bench& bench, bool xor_error, bool refine_error, unsigned cycles = 1) {
  bench.force_events = xor_error ? 1u << RRM_CNT_AXI_ERROR : 0;
  bench.force_refine_axi_error = refine_error;
  bench.idle(cycles);
  bench.force_events = 0;
  bench.force_refine_axi_error = false;
}

void testAxiErrors(Bench& bench) {
  TestCount& count = bench.count;
  const unsigned address = RRM_REG_COUNTER(RRM_CNT_AXI_ERROR);
  count.check(address == 0x0C8u, "COUNTER 18 sits at 0x0C8");
  count.check(bench.write(address, 0), "COUNTER 18 cleared");
  count.check(bench.write(RRM_REG_IRQ_STATUS, RRM_IRQ_ALL), "interrupts cleared");

  pulseAxiErrors(bench, false, true);
  count.check(bench.read(address) == 1, "a refinement error counts");
  count.check(bench.read(RRM_REG_IRQ_STATUS) == (1u << 10), "a refinement error sets interrupt bit 10");
  count.check(bench.write(RRM_REG_IRQ_STATUS, 1u << 10), "interrupt bit 10 cleared");

  pulseAxiErrors(bench, false, true, 3);
  count.check(bench.read(address) == 4, "refinement errors count one each");
  pulseAxiErrors(bench, true, false, 2);
  count.check(bench.read(address) == 6, "XOR errors count one each");
  pulseAxiErrors(bench, true, true, 4);
  count.check(bench.read(address) == 14, "both in one cycle add two");
  count.check(bench.read(RRM_REG_IRQ_STATUS) == (1u << 10), "AXI errors set interrupt bit 10 alone");

  Transfer t;
  t.write = true;
  t.address = address;
  bench.queue(t);
  bench.force_events = 1u << RRM_CNT_AXI_ERROR;
  bench.force_refine_axi_error = true;
  while (bench.busy()) bench.idle(1);
  bench.force_events = 0;
  bench.force_refine_axi_error = false;
  count.check(bench.read(address) == 2, "both errors in the clearing cycle are kept");

  count.check(bench.write(address, 0), "COUNTER 18 cleared again");
  count.check(bench.write(RRM_REG_IRQ_STATUS, RRM_IRQ_ALL), "interrupts cleared again");
}

OutputTrace traceDieTemp(Bench& bench, unsigned extra) {
  OutputTrace trace;
  const unsigned words = (bench.dieCount() + 3) / 4;
  auto sample = [&] {
    trace.cycles.push_back(bench.cycle);
    std::vector<uint32_t> now(words);
    for (unsigned w = 0; w < words; ++w) now[w] = bench.dieTempOutput(w);
    trace.words.push_back(now);
  };
  sample();
  while (bench.busy()) {
    bench.idle(1);
    sample();
  }
  for (unsigned i = 0; i < extra; ++i) {
    bench.idle(1);
    sample();
  }
  return trace;
}

// The value a word must show in a cycle, from the writes to it and their access cycles.
uint32_t expectedOutput(uint32_t before, unsigned word, unsigned die_count, uint64_t cycle,
                        const std::vector<std::shared_ptr<Transfer>>& writes) {
  uint32_t value = before;
  for (const auto& w : writes)
    if (w->done && !w->error && (w->address - RRM_REG_DIE_TEMP_BASE) / 4 == word &&
        cycle >= w->done_cycle + kDieTempDelay)
      value = w->data & presentBytes(die_count, word);
  return value;
}

bool traceMatches(const OutputTrace& trace, unsigned word, uint32_t before, unsigned die_count,
                  const std::vector<std::shared_ptr<Transfer>>& writes) {
  bool ok = true;
  for (size_t i = 0; i < trace.cycles.size(); ++i)
    ok = ok && trace.words[i][word] ==
                   expectedOutput(before, word, die_count, trace.cycles[i], writes);
  return ok;
}

void testTemperatures(Bench& bench) {
  TestCount& count = bench.count;
  const unsigned die_count = bench.dieCount();
  const unsigned last_word = (die_count - 1) / 4;
  bench.reset(3, 0);

  // Reset values
  count.check(bench.read(RRM_REG_TEMP_CFG) == 0x00001900u, "TEMP_CFG reset");
  count.check(!bench.dut().cfg_temp_enable && bench.dut().cfg_temp_ref == 25,
              "temperature settings at reset: disabled, T_ref 25");
  for (unsigned w = 0; w < RRM_DIE_TEMP_WORDS; ++w) {
    const uint32_t want = 0x19191919u & presentBytes(die_count, w);
    count.check(bench.read(RRM_REG_DIE_TEMP(w)) == want, "DIE_TEMP reset, word " + std::to_string(w));
  }
  {
    bool all = true;
    for (unsigned die = 0; die < die_count; ++die)
      all = all && ((bench.dieTempOutput(die / 4) >> (8 * (die % 4))) & 0xFFu) == 25;
    count.check(all, "every die at 25 degrees after reset");
  }

  // TEMP_CFG fields and the cycle of its outputs
  count.check(bench.write(RRM_REG_TEMP_CFG, 0xFFFFFFFFu), "TEMP_CFG write all ones");
  count.check(bench.read(RRM_REG_TEMP_CFG) == 0x0000FF01u, "TEMP_CFG keeps [0] and [15:8]");
  count.check(bench.dut().cfg_temp_enable && bench.dut().cfg_temp_ref == 0xFF,
              "TEMP_CFG drives enable and T_ref of -1");
  count.check(bench.write(RRM_REG_TEMP_CFG, 0x00008000u), "TEMP_CFG write, T_ref -128");
  count.check(!bench.dut().cfg_temp_enable && bench.dut().cfg_temp_ref == 0x80,
              "TEMP_CFG clear enable, T_ref -128");
  {
    const auto w = queueWrite(bench, RRM_REG_TEMP_CFG, 0x00002D01u);
    bool enable_before = false;
    unsigned ref_before = 0;
    while (!w->done) {
      enable_before = bench.dut().cfg_temp_enable;
      ref_before = bench.dut().cfg_temp_ref;
      bench.idle(1);
    }
    count.check(!enable_before && ref_before == 0x80, "TEMP_CFG outputs old in the access cycle");
    count.check(bench.dut().cfg_temp_enable && bench.dut().cfg_temp_ref == 45,
                "TEMP_CFG outputs new in the cycle after the access");
  }
  count.check(bench.write(RRM_REG_TEMP_CFG, RRM_TEMP_CFG_RESET), "TEMP_CFG restore");

  // DIE_TEMP readback of every word
  for (unsigned w = 0; w < RRM_DIE_TEMP_WORDS; ++w) {
    const uint32_t value = bench.rng();
    count.check(bench.write(RRM_REG_DIE_TEMP(w), value), "DIE_TEMP write accepted");
    count.check(bench.read(RRM_REG_DIE_TEMP(w)) == (value & presentBytes(die_count, w)),
                "DIE_TEMP reads back, word " + std::to_string(w));
  }
  bench.idle(kDieTempDelay);

  // The cycle at which cfg_die_temp changes, for the first, a middle and the last word
  for (unsigned word : {0u, last_word / 2, last_word}) {
    const uint32_t before = bench.dieTempOutput(word);
    const uint32_t value = ~before;
    std::vector<std::shared_ptr<Transfer>> writes = {
        queueWrite(bench, RRM_REG_DIE_TEMP(word), value)};
    const OutputTrace trace = traceDieTemp(bench, 8);
    count.check(traceMatches(trace, word, before, die_count, writes),
                "cfg_die_temp changes in the fourth cycle after the access, word " +
                    std::to_string(word));
    const uint64_t access = writes[0]->done_cycle;
    bool exact = false;
    for (size_t i = 0; i < trace.cycles.size(); ++i) {
      if (trace.cycles[i] == access + 3)
        exact = trace.words[i][word] == before;
      if (trace.cycles[i] == access + 4)
        exact = exact && trace.words[i][word] == (value & presentBytes(die_count, word));
    }
    count.check(exact, "old value in cycle N+3, new in N+4");
    bool others = true;
    for (size_t i = 0; i < trace.cycles.size(); ++i)
      for (unsigned w = 0; w <= last_word; ++w)
        if (w != word) others = others && trace.words[i][w] == trace.words[0][w];
    count.check(others, "other words keep their values");
  }

  // Readback in every cycle after a write, each gap lands the read on a
  // different stage of the delay or on the array
  for (unsigned gap = 0; gap < 5; ++gap) {
    const unsigned word = gap % (last_word + 1);
    const uint32_t value = bench.rng();
    const auto w = queueWrite(bench, RRM_REG_DIE_TEMP(word), value);
    const auto r = queueRead(bench, RRM_REG_DIE_TEMP(word), gap);
    const auto other = queueRead(bench, RRM_REG_DIE_TEMP((word + 1) % (last_word + 1)));
    while (bench.busy()) bench.idle(1);
    count.check(r->done_cycle == w->done_cycle + 2 + gap, "read lands where the gap puts it");
    count.check(!r->error && r->read_data == (value & presentBytes(die_count, word)),
                "DIE_TEMP read " + std::to_string(2 + gap) + " cycles after the write");
    count.check(!other->error, "read of the next word");
  }
  bench.idle(kDieTempDelay);

  // Back-to-back writes to one word, then to two words
  {
    const unsigned word = last_word;
    const uint32_t before = bench.dieTempOutput(word);
    std::vector<std::shared_ptr<Transfer>> writes = {
        queueWrite(bench, RRM_REG_DIE_TEMP(word), 0x11223344u),
        queueWrite(bench, RRM_REG_DIE_TEMP(word), 0x55667788u)};
    const auto first = queueRead(bench, RRM_REG_DIE_TEMP(word));
    const auto second = queueRead(bench, RRM_REG_DIE_TEMP(word));
    const OutputTrace trace = traceDieTemp(bench, 8);
    const uint32_t mask = presentBytes(die_count, word);
    count.check(writes[1]->done_cycle == writes[0]->done_cycle + 2, "writes back to back");
    count.check(first->read_data == (0x55667788u & mask) && second->read_data == first->read_data,
                "reads after back-to-back writes to one word return the second");
    count.check(traceMatches(trace, word, before, die_count, writes),
                "back-to-back writes to one word land two cycles apart");
  }
  {
    const unsigned a = 0, b = last_word;
    const uint32_t before_a = bench.dieTempOutput(a), before_b = bench.dieTempOutput(b);
    std::vector<std::shared_ptr<Transfer>> writes = {
        queueWrite(bench, RRM_REG_DIE_TEMP(a), 0xE7F60019u),
        queueWrite(bench, RRM_REG_DIE_TEMP(b), 0x807F01FFu),
        queueWrite(bench, RRM_REG_DIE_TEMP(a), 0x0A0B0C0Du)};
    const auto read_b = queueRead(bench, RRM_REG_DIE_TEMP(b));
    const auto read_a = queueRead(bench, RRM_REG_DIE_TEMP(a));
    const OutputTrace trace = traceDieTemp(bench, 8);
    count.check(read_a->read_data == 0x0A0B0C0Du &&
                    read_b->read_data == (0x807F01FFu & presentBytes(die_count, b)),
                "reads after back-to-back writes to two words");
    count.check(traceMatches(trace, a, before_a, die_count, writes) &&
                    traceMatches(trace, b, before_b, die_count, writes),
                "back-to-back writes to two words land in order");
  }

  // Reads held through a reset return the reset value, also with a write in flight
  for (unsigned apb_state : {1u, 2u}) {
    const unsigned word = last_word;
    const uint32_t reset_value = 0x19191919u & presentBytes(die_count, word);
    count.check(bench.write(RRM_REG_DIE_TEMP(word), 0x01020304u), "write before the reset");
    bench.idle(kDieTempDelay);
    queueWrite(bench, RRM_REG_DIE_TEMP(word), 0x05060708u);
    while (bench.busy()) bench.idle(1);
    bench.reset(1, apb_state, RRM_REG_DIE_TEMP(word));
    bench.idle(apb_state == 1 ? 2 : 1);
    count.check(bench.held_in_reset_->done && !bench.held_in_reset_->error &&
                    bench.held_in_reset_->read_data == reset_value,
                "DIE_TEMP read held through reset returns the reset value");
  }

  // Dies at or above DIE_COUNT
  if (die_count < RRM_DIE_TEMP_WORDS * 4) {
    const unsigned word = die_count / 4;
    count.check(bench.write(RRM_REG_DIE_TEMP(word), 0xA5B6C7D8u), "write to a word past the dies");
    count.check(bench.read(RRM_REG_DIE_TEMP(word)) == (0xA5B6C7D8u & presentBytes(die_count, word)),
                "bytes past DIE_COUNT read 0");
    count.check(bench.write(RRM_REG_DIE_TEMP(RRM_DIE_TEMP_WORDS - 1), 0xFFFFFFFFu),
                "write to the last word accepted");
    count.check(bench.read(RRM_REG_DIE_TEMP(RRM_DIE_TEMP_WORDS - 1)) ==
                    presentBytes(die_count, RRM_DIE_TEMP_WORDS - 1),
                "the last word reads only its dies");
    bench.idle(kDieTempDelay);
    if (die_count % 4)
      count.check(bench.dieTempOutput(word) == (0xA5B6C7D8u & presentBytes(die_count, word)),
                  "present dies of a partial word take the write");
  }

  // Unmapped and unaligned offsets around the new registers
  for (unsigned address : {0x0F4u, 0x0F8u, 0x0FCu, 0x184u, 0x188u, 0x1FCu, 0x200u,
                           0x1000u, 0x3FF8u, 0x3FFCu, 0x101u, 0x102u, 0x17Du, 0x07Du, 0x07Eu}) {
    count.check(bench.read(address, true) == 0, "unmapped read returns 0");
    count.check(!bench.write(address, 0x12345678u), "unmapped write refused");
  }
  bench.read(RRM_REG_TEMP_CFG, false);
  bench.read(RRM_REG_DIE_TEMP(0), false);
  bench.read(RRM_REG_DIE_TEMP(RRM_DIE_TEMP_WORDS - 1), false);

  // PSTRB other than 0xF
  {
    const uint32_t word_before = bench.read(RRM_REG_DIE_TEMP(1));
    const uint32_t cfg_before = bench.read(RRM_REG_TEMP_CFG);
    const uint32_t output_before = bench.dieTempOutput(1);
    bool refused = true;
    for (unsigned strobe = 0; strobe < 0xF; ++strobe) {
      refused = refused && !bench.write(RRM_REG_DIE_TEMP(1), ~word_before, strobe);
      refused = refused && !bench.write(RRM_REG_TEMP_CFG, ~cfg_before, strobe);
    }
    bench.idle(kDieTempDelay + 1);
    count.check(refused, "partial strobes to DIE_TEMP and TEMP_CFG refused");
    count.check(bench.read(RRM_REG_DIE_TEMP(1)) == word_before &&
                    bench.read(RRM_REG_TEMP_CFG) == cfg_before &&
                    bench.dieTempOutput(1) == output_before,
                "refused writes change no temperature");
  }

  // Coefficient table: broadcast to the shadow bank, refused while it is busy
  {
    const bool shadow = !bench.model().active();
    bool broadcast = true;
    for (unsigned level = 0; level < RRM_LEVELS; ++level) {
      const uint32_t k = uint8_t(int(level) * 17 - 128);
      const unsigned address = RRM_TBL_TEMP_COEF_ENTRY(level);
      broadcast = broadcast && bench.write(address, k);
      broadcast = broadcast && bench.dut().tbl_wr_valid && bench.dut().tbl_wr_addr == address &&
                  bench.dut().tbl_wr_data == k && bool(bench.dut().tbl_wr_bank) == shadow;
      bench.idle(1);
      broadcast = broadcast && !bench.dut().tbl_wr_valid;
    }
    count.check(RRM_TBL_TEMP_COEF_ENTRY(14) == 0x5D38u, "coefficient of level 14 at 0x5D38");
    count.check(broadcast, "coefficient writes broadcast to the shadow bank");
    count.check(bench.read(RRM_TBL_TEMP_COEF) == 0, "coefficients read 0");
    count.check(!bench.write(RRM_TBL_TEMP_COEF, 0x40, 0x1), "partial coefficient write refused");

    bench.force_bind = true;
    bench.force_bind_bank = shadow;
    bench.idle(1);
    bench.force_bind = false;
    count.check(!bench.write(RRM_TBL_TEMP_COEF_ENTRY(3), 0x7F), "coefficient refused, shadow busy");
    count.check(!bench.dut().tbl_wr_valid, "refused coefficient is not broadcast");
    bench.force_release = true;
    bench.force_release_bank = shadow;
    bench.idle(1);
    bench.force_release = false;
    count.check(bench.write(RRM_TBL_TEMP_COEF_ENTRY(3), 0x7F), "coefficient accepted after release");
    count.check(bench.dut().tbl_wr_valid && bench.dut().tbl_wr_data == 0x7F, "and broadcast");
  }

  bench.reset(2, 0);
}

// PLANE_CFG
// The mode reads back as written and reaches intake and the scheduler one cycle after its
// access. A write is refused while the job unit or the scheduler reports the block busy in the
// access cycle, whatever it writes.
void testPlaneCfg(Bench& bench) {
  TestCount& count = bench.count;
  using Busy = Bench::Busy;
  count.check(bench.read(RRM_REG_PLANE_CFG) == RRM_PLANE_CFG_RESET, "PLANE_CFG reset value");
  count.check(!bench.dut().cfg_plane_independent && bench.dut().cfg_plane_gap == 16,
              "plane mode at reset: die-wide, gap 16");

  count.check(bench.write(RRM_REG_PLANE_CFG, 0xFFFFFFFFu), "PLANE_CFG write all ones");
  count.check(bench.read(RRM_REG_PLANE_CFG) == 0x0000FF01u, "PLANE_CFG keeps [0] and [15:8]");
  count.check(bench.write(RRM_REG_PLANE_CFG, 0x00000001u), "PLANE_CFG gap 0");
  count.check(bench.dut().cfg_plane_independent && bench.dut().cfg_plane_gap == 0,
              "a gap of 0 reaches intake as written");

  // The outputs follow in the cycle after the access.
  {
    Transfer t;
    t.write = true;
    t.address = RRM_REG_PLANE_CFG;
    t.data = 0x00002A00u;
    auto shared = bench.queueShared(t);
    bool before = true;
    while (!shared->done) {
      before = before && bench.dut().cfg_plane_independent && bench.dut().cfg_plane_gap == 0;
      bench.idle(1);
    }
    count.check(before, "plane mode unchanged up to the access");
    count.check(!bench.dut().cfg_plane_independent && bench.dut().cfg_plane_gap == 0x2A,
                "plane mode changed in the cycle after the access");
  }

  const Busy modes[] = {Busy::kAlways, Busy::kAccess};
  for (Busy mode : modes) {
    for (unsigned source = 0; source < 3; ++source) {
      bench.busy_jobs = (source & 1) == 0 ? mode : Busy::kNone;
      bench.busy_sched = source >= 1 ? mode : Busy::kNone;
      const uint32_t before = bench.read(RRM_REG_PLANE_CFG);
      count.check(!bench.write(RRM_REG_PLANE_CFG, 0x00000301u), "PLANE_CFG refused while busy");
      count.check(!bench.write(RRM_REG_PLANE_CFG, before), "unchanged PLANE_CFG refused while busy");
      count.check(bench.read(RRM_REG_PLANE_CFG) == before && !bench.dut().cfg_plane_independent,
                  "refused PLANE_CFG changes nothing");
    }
  }
  bench.busy_jobs = Busy::kSetup;
  bench.busy_sched = Busy::kSetup;
  count.check(bench.write(RRM_REG_PLANE_CFG, 0x00000301u), "busy in the setup phase only");
  count.check(bench.read(RRM_REG_PLANE_CFG) == 0x00000301u, "and the write takes effect");
  bench.busy_jobs = Busy::kAlways;
  bench.busy_sched = Busy::kAlways;
  count.check(bench.read(RRM_REG_PLANE_CFG) == 0x00000301u, "PLANE_CFG reads while busy");
  count.check(bench.write(RRM_REG_CTRL, 0), "other registers write while busy");
  bench.busy_jobs = Busy::kNone;
  bench.busy_sched = Busy::kNone;
  count.check(!bench.write(RRM_REG_PLANE_CFG, 0x1, 0x1), "partial strobe to PLANE_CFG refused");

  // Counters 27 and 28 sit at 0x0EC and 0x0F0, and the map ends after them.
  count.check(RRM_REG_COUNTER(RRM_CNT_PLANE_OPS) == 0x0ECu &&
                  RRM_REG_COUNTER(RRM_CNT_PLANE_SINGLE) == 0x0F0u,
              "counters 27 and 28 at 0x0EC and 0x0F0");
  for (unsigned n : {RRM_CNT_PLANE_OPS, RRM_CNT_PLANE_SINGLE}) {
    count.check(bench.write(RRM_REG_COUNTER(n), 0), "plane counter cleared");
    for (unsigned i = 0; i < 3 + n - RRM_CNT_PLANE_OPS; ++i) {
      bench.force_events = 1u << n;
      bench.idle(1);
      bench.force_events = 0;
    }
    count.check(bench.read(RRM_REG_COUNTER(n)) == 3 + n - RRM_CNT_PLANE_OPS, "plane counter counts");
  }
  bench.read(0x0F4, true);
  bench.read(0x184, true);
  count.check(bench.write(RRM_REG_PLANE_CFG, RRM_PLANE_CFG_RESET), "PLANE_CFG restore");
}

unsigned randomAddress(Bench& bench) {
  const unsigned pick = bench.random(100);
  if (pick < 35) return bench.random(20) * 4;
  if (pick < 50) return RRM_REG_COUNTER(bench.random(RRM_CNT_COUNT));
  if (pick < 80) return RRM_REG_TABLE_BASE + 4 * bench.random(0x800);
  if (pick < 85) return RRM_REG_TABLE_BASE + bench.random(0x2000);
  if (pick < 88) return 0x50 + 4 * bench.random(12);
  if (pick < 90) return RRM_REG_DIE_TEMP_BASE + 4 * bench.random(36);
  if (pick < 92) return RRM_REG_PLANE_CFG;
  if (pick < 95) return RRM_REG_COUNTER(RRM_CNT_COUNT) + 4 * bench.random(64);
  return bench.rng() & 0xFFFF;
}

uint32_t randomData(Bench& bench, unsigned address) {
  if (address == RRM_REG_IRQ_STATUS || bench.random(4) == 0) return bench.rng();
  if (address == RRM_REG_BANK) return bench.random(4);
  if (address == RRM_REG_DIE_CMD) return bench.rng() & 0x3FF;
  return bench.rng();
}

}  // namespace

int main(int argc, char** argv) {
  unsigned die_count = 128;
  bool soft_en = true;
  bool xor_en = true;
  uint32_t seed = 1;
  unsigned random_transfers = 40000;
  for (int i = 1; i + 1 < argc; i += 2) {
    const std::string option = argv[i];
    const unsigned value = unsigned(std::strtoul(argv[i + 1], nullptr, 0));
    if (option == "--die-count") die_count = value;
    if (option == "--soft") soft_en = value != 0;
    if (option == "--xor") xor_en = value != 0;
    if (option == "--seed") seed = value;
    if (option == "--transfers") random_transfers = value;
  }

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randReset(2);
  Bench bench(context.get(), die_count, soft_en, xor_en, seed);
  TestCount& count = bench.count;
  constexpr uint64_t kWatchdog = 3000000;

  // RESET, FIRST ACCESS IN THE FIRST CYCLE AFTER RESET
  bench.reset(5, 0);
  count.check(bench.read(RRM_REG_ID) == RRM_ID_VALUE, "ID in the first access after reset");
  bench.reset(2, 0);
  {
    const uint32_t version = bench.read(RRM_REG_VERSION);
    count.check(version == RRM_VERSION_VALUE, "VERSION in the first access after reset");
    count.check(((version >> RRM_VERSION_MAJOR_SHIFT) & RRM_VERSION_MAJOR_MASK) == 1 &&
                    ((version >> RRM_VERSION_MINOR_SHIFT) & RRM_VERSION_MINOR_MASK) == 3,
                "VERSION reads release 1.3");
  }

  // RESET VALUES
  {
    const uint32_t build = bench.read(RRM_REG_BUILD);
    count.check((build & RRM_BUILD_DIE_COUNT_MASK) == die_count, "BUILD die count");
    count.check(bool(build & RRM_BUILD_SOFT_EN) == soft_en, "BUILD soft");
    count.check(bool(build & RRM_BUILD_XOR_EN) == xor_en, "BUILD xor");
    count.check(bench.read(RRM_REG_CTRL) == 0, "CTRL reset");
    count.check(bench.read(RRM_REG_BANK) == 0, "BANK reset");
    count.check(bench.read(RRM_REG_STEP_BUDGET) == 8, "STEP_BUDGET reset");
    count.check(bench.read(RRM_REG_TIME_BUDGET) == 10000, "TIME_BUDGET reset");
    count.check(bench.read(RRM_REG_OP_TIMEOUT) == 200, "OP_TIMEOUT reset");
    count.check(bench.read(RRM_REG_DEC_DEADLINE) == 100, "DEC_DEADLINE reset");
    count.check(bench.read(RRM_REG_TRUST) == 400, "TRUST reset");
    count.check(bench.read(RRM_REG_ERASED_ONES) == 36800, "ERASED_ONES reset");
    count.check(bench.read(RRM_REG_PI_ONES) == 64, "PI_ONES reset");
    count.check(bench.read(RRM_REG_SCHED) == (8u | (16u << 8)), "SCHED reset");
    count.check(bench.read(RRM_REG_ZONE0) == 192, "ZONE0 reset");
    count.check(bench.read(RRM_REG_ZONE1) == 384, "ZONE1 reset");
    count.check(bench.read(RRM_REG_ZONE2) == 576, "ZONE2 reset");
    count.check(bench.read(RRM_REG_USEC_DIV) == 320, "USEC_DIV reset");
    count.check(bench.read(RRM_REG_IRQ_STATUS) == 0, "IRQ_STATUS reset");
    count.check(bench.read(RRM_REG_IRQ_ENABLE) == 0, "IRQ_ENABLE reset");
    count.check(bench.read(RRM_REG_DIE_CMD) == 0, "DIE_CMD reads zero");
    count.check(bench.read(RRM_REG_STATUS) == 0, "STATUS reset");
    count.check(bench.read(RRM_REG_SOFT_CFG) == 0x00320105u, "SOFT_CFG reset");
    count.check(bench.read(RRM_REG_VALLEY_CFG) == 0x00000123u, "VALLEY_CFG reset");
    count.check(bench.read(RRM_REG_XOR_SCRATCH_LO) == 0, "XOR_SCRATCH_LO reset");
    count.check(bench.read(RRM_REG_XOR_SCRATCH_HI) == 0, "XOR_SCRATCH_HI reset");
    count.check(bench.read(RRM_REG_WL_LAST) == 1023, "WL_LAST reset");
    count.check(bench.read(RRM_REG_INTERP_CFG) == 0x00000200u, "INTERP_CFG reset");
    count.check(bench.dut().cfg_wl_last == 1023 && !bench.dut().cfg_interp_enable &&
                    !bench.dut().cfg_interp_edge && bench.dut().cfg_interp_min_conf == 2,
                "interpolation settings at reset: last wordline 1023, disabled, no edge, "
                "confidence 2");
    count.check(bench.read(RRM_REG_EVENT_STATUS) == 0, "EVENT_STATUS reset");
    count.check(bench.read(RRM_REG_EVENT_LO) == 0, "EVENT_LO reset");
    count.check(bench.read(RRM_REG_EVENT_HI) == 0, "EVENT_HI reset");
    count.check(bench.dut().cfg_soft_senses == 5 && bench.dut().cfg_refine &&
                    bench.dut().cfg_refine_timeout == 50,
                "soft settings at reset: 5 senses, refine, 50 us");
    count.check(bench.dut().cfg_valley_probes == 3 && bench.dut().cfg_valley_spacing == 2 &&
                    bench.dut().cfg_valley_enable,
                "valley settings at reset: 3 probes, spacing 2, enabled");
    count.check(bench.dut().cfg_scratch == 0, "scratch address at reset");
    for (unsigned n = 0; n < RRM_CNT_COUNT; ++n)
      count.check(bench.read(RRM_REG_COUNTER(n)) == 0, "counter reset " + std::to_string(n));
    count.check(bench.read(RRM_TBL_TEMPLATE) == 0, "table window reads zero");
  }

  // READ AND WRITE OF EVERY SCALAR
  for (const Scalar& s : kScalars) {
    count.check(bench.write(s.address, 0xFFFFFFFFu), "scalar write all ones");
    count.check(bench.read(s.address) == s.mask, "scalar keeps its field bits");
    const uint32_t value = bench.rng();
    count.check(bench.write(s.address, value), "scalar write random");
    count.check(bench.read(s.address) == (value & s.mask), "scalar reads back");
    count.check(bench.write(s.address, s.reset), "scalar restore");
  }
  count.check(bench.write(RRM_REG_USEC_DIV, RRM_USEC_DIV_RESET), "USEC_DIV restore");

  // READ-ONLY, UNMAPPED AND PARTIAL STROBES
  count.check(!bench.write(RRM_REG_ID, 0), "write to ID refused");
  count.check(!bench.write(RRM_REG_BUILD, 0), "write to BUILD refused");
  count.check(!bench.write(RRM_REG_STATUS, 0), "write to STATUS refused");
  count.check(!bench.write(RRM_REG_VERSION, 0), "write to VERSION refused");
  count.check(!bench.write(RRM_REG_VERSION, ~RRM_VERSION_VALUE), "second write to VERSION refused");
  count.check(bench.read(RRM_REG_ID) == RRM_ID_VALUE, "ID unchanged");
  count.check(bench.read(RRM_REG_VERSION) == RRM_VERSION_VALUE, "VERSION unchanged");
  bench.read(RRM_REG_EVENT_STATUS + 1, true);
  bench.read(RRM_REG_COUNTER(RRM_CNT_COUNT), true);
  bench.read(0x3FFC, true);
  bench.read(0x6000, true);
  bench.read(0xFFFC, true);
  bench.read(RRM_REG_TRUST + 2, true);
  count.check(!bench.write(RRM_REG_WL_LAST + 2, 1), "unaligned write to WL_LAST refused");
  count.check(!bench.write(RRM_REG_INTERP_CFG, 0x101, 0x1), "partial strobe to INTERP_CFG refused");

  // WL_LAST AND INTERP_CFG
  // Both answer without an error.
  bench.read(RRM_REG_WL_LAST, false);
  bench.read(RRM_REG_INTERP_CFG, false);
  count.check(bench.write(RRM_REG_WL_LAST, 0xFFFFFC00u), "WL_LAST write of the bits above the field");
  count.check(bench.read(RRM_REG_WL_LAST) == 0 && bench.dut().cfg_wl_last == 0,
              "WL_LAST drops the bits above [9:0]");
  count.check(bench.write(RRM_REG_WL_LAST, 517), "WL_LAST write");
  count.check(bench.read(RRM_REG_WL_LAST) == 517 && bench.dut().cfg_wl_last == 517,
              "WL_LAST reads back and drives its output");
  count.check(bench.write(RRM_REG_INTERP_CFG, 0xFFFFF0FCu), "INTERP_CFG write outside the fields");
  count.check(bench.read(RRM_REG_INTERP_CFG) == 0 && !bench.dut().cfg_interp_enable &&
                  !bench.dut().cfg_interp_edge && bench.dut().cfg_interp_min_conf == 0,
              "INTERP_CFG drops the bits outside [1:0] and [11:8]");
  count.check(bench.write(RRM_REG_INTERP_CFG, RRM_INTERP_CFG_EDGE), "INTERP_CFG edge alone");
  count.check(bench.read(RRM_REG_INTERP_CFG) == RRM_INTERP_CFG_EDGE &&
                  bench.dut().cfg_interp_edge && !bench.dut().cfg_interp_enable,
              "INTERP_CFG edge reads back and drives its output alone");
  count.check(bench.write(RRM_REG_INTERP_CFG, 0x00000503u), "INTERP_CFG enable and edge");
  count.check(bench.read(RRM_REG_INTERP_CFG) == 0x00000503u && bench.dut().cfg_interp_edge &&
                  bench.dut().cfg_interp_enable && bench.dut().cfg_interp_min_conf == 5,
              "INTERP_CFG enable, edge and confidence read back");
  count.check(!bench.write(RRM_REG_INTERP_CFG, 0x0, 0x7), "partial strobe to INTERP_CFG refused");
  count.check(bench.dut().cfg_interp_edge, "refused INTERP_CFG write keeps the edge bit");
  count.check(bench.write(RRM_REG_INTERP_CFG, 0x00000D01u), "INTERP_CFG write");
  count.check(bench.read(RRM_REG_INTERP_CFG) == 0x00000D01u && bench.dut().cfg_interp_enable &&
                  bench.dut().cfg_interp_min_conf == 13,
              "INTERP_CFG reads back and drives its outputs");
  count.check(bench.write(RRM_REG_INTERP_CFG, 0x00000F00u), "INTERP_CFG write, enable clear");
  count.check(!bench.dut().cfg_interp_enable && !bench.dut().cfg_interp_edge &&
                  bench.dut().cfg_interp_min_conf == 15,
              "INTERP_CFG enable clear keeps the confidence field");
  count.check(bench.write(RRM_REG_WL_LAST, RRM_WL_LAST_RESET), "WL_LAST restore");
  count.check(bench.write(RRM_REG_INTERP_CFG, RRM_INTERP_CFG_RESET), "INTERP_CFG restore");
  count.check(bench.read(RRM_REG_VERSION) == 0x00000103u, "VERSION stays at release 1.3");
  count.check(!bench.write(RRM_REG_EVENT_LO, 1), "write to EVENT_LO refused");
  count.check(!bench.write(RRM_REG_EVENT_HI, 1), "write to EVENT_HI refused");
  count.check(!bench.write(0x6000, 1), "write past the table window refused");
  count.check(!bench.write(RRM_REG_TRUST + 1, 1), "unaligned write refused");
  count.check(!bench.write(RRM_REG_TRUST, 0x123, 0x3), "partial strobe refused");
  count.check(!bench.write(RRM_REG_TRUST, 0x123, 0x0), "empty strobe refused");
  count.check(bench.read(RRM_REG_TRUST) == 400, "refused writes change nothing");
  count.check(!bench.write(RRM_TBL_TEMPLATE, 0x55, 0x7), "partial table write refused");

  // COUNTERS, SATURATION AND CLEAR
  for (unsigned n = 0; n < RRM_CNT_COUNT; ++n) {
    const unsigned pulses = 1 + n;
    for (unsigned i = 0; i < pulses; ++i) {
      bench.force_events = 1u << n;
      bench.idle(1);
      bench.force_events = 0;
      bench.idle(bench.random(3));
    }
    count.check(bench.read(RRM_REG_COUNTER(n)) == pulses, "counter counts " + std::to_string(n));
  }
  bench.force_events = (1u << RRM_CNT_COUNT) - 1;
  bench.idle(10);
  bench.force_events = 0;
  count.check(bench.read(RRM_REG_COUNTER(3)) == 14, "counters count together");
  bench.preload_index = 5;
  bench.preload_value = 0xFFFFFFFDu;
  bench.force_preload = true;
  bench.idle(1);
  bench.force_preload = false;
  count.check(bench.read(RRM_REG_COUNTER(5)) == 0xFFFFFFFDu, "counter preload");
  bench.force_events = 1u << 5;
  bench.idle(5);
  bench.force_events = 0;
  count.check(bench.read(RRM_REG_COUNTER(5)) == 0xFFFFFFFFu, "counter saturates");
  count.check(bench.write(RRM_REG_COUNTER(5), 0x1234), "counter write accepted");
  count.check(bench.read(RRM_REG_COUNTER(5)) == 0, "counter write clears");
  count.check(bench.read(RRM_REG_COUNTER(4)) == 15, "other counters untouched");
  {
    // An event in the cycle of the clearing write is kept.
    Transfer t;
    t.write = true;
    t.address = RRM_REG_COUNTER(6);
    bench.queue(t);
    bench.force_events = 1u << 6;
    while (bench.busy()) bench.idle(1);
    bench.force_events = 0;
    count.check(bench.read(RRM_REG_COUNTER(6)) == 1, "event during clear counted");
  }
  testPredictionClamps(bench);
  testAxiErrors(bench);

  // INTERRUPTS
  count.check(bench.write(RRM_REG_IRQ_STATUS, RRM_IRQ_ALL), "clear all interrupts");
  count.check(bench.read(RRM_REG_IRQ_STATUS) == 0, "interrupts clear");
  count.check(!bench.dut().irq, "irq low with nothing pending");
  {
    struct Source {
      unsigned counter;
      uint32_t bit;
    };
    const Source sources[] = {
        {RRM_CNT_DUP_TAG, RRM_IRQ_DUP_TAG},       {RRM_CNT_OP_TIMEOUT, RRM_IRQ_OP_TIMEOUT},
        {RRM_CNT_CORRUPT_STATUS, RRM_IRQ_CORRUPT_STATUS}, {RRM_CNT_PARITY, RRM_IRQ_PARITY},
        {RRM_CNT_OP_ERROR, RRM_IRQ_OP_ERROR},     {RRM_CNT_UNTRUSTED, RRM_IRQ_UNTRUSTED},
        {RRM_CNT_BAD_REQ, RRM_IRQ_BAD_REQ},
        {RRM_CNT_EVENT_OVERFLOW, 1u << 8},        {RRM_CNT_BAD_SENSE, 1u << 9},
        {RRM_CNT_AXI_ERROR, 1u << 10},            {RRM_CNT_REFINE_TIMEOUT, 1u << 11},
    };
    for (const Source& source : sources) {
      bench.force_events = 1u << source.counter;
      bench.idle(1);
      bench.force_events = 0;
      count.check(bench.read(RRM_REG_IRQ_STATUS) == source.bit, "interrupt source sets its bit");
      count.check(!bench.dut().irq, "masked interrupt keeps irq low");
      count.check(bench.write(RRM_REG_IRQ_ENABLE, source.bit), "enable one interrupt");
      bench.idle(1);
      count.check(bench.dut().irq, "enabled interrupt raises irq");
      count.check(bench.write(RRM_REG_IRQ_STATUS, ~source.bit), "W1C of other bits");
      count.check(bench.dut().irq, "W1C of other bits keeps irq");
      count.check(bench.write(RRM_REG_IRQ_STATUS, source.bit), "W1C of the bit");
      bench.idle(1);
      count.check(!bench.dut().irq, "irq drops after W1C");
      count.check(bench.write(RRM_REG_IRQ_ENABLE, 0), "disable");
    }
    const unsigned quiet[] = {RRM_CNT_REQUESTS, RRM_CNT_COMPLETIONS, RRM_CNT_STALE_STATUS,
                              RRM_CNT_STALE_DECODE, RRM_CNT_CLAMP, RRM_CNT_HIT, RRM_CNT_MISS,
                              RRM_CNT_UPDATE_DROP, RRM_CNT_STALE_SENSE, RRM_CNT_REFRESH,
                              RRM_CNT_VALLEY, RRM_CNT_SOFT, RRM_CNT_XOR};
    for (unsigned counter : quiet) bench.force_events |= 1u << counter;
    bench.idle(1);
    bench.force_events = 0;
    count.check(bench.read(RRM_REG_IRQ_STATUS) == 0, "other counters raise no interrupt");
    bench.force_push = true;
    bench.idle(1);
    bench.force_push = false;
    count.check(bench.read(RRM_REG_IRQ_STATUS) == (1u << 7), "event push sets bit 7");
    count.check(bench.write(RRM_REG_IRQ_ENABLE, 0xFFFFFFFFu), "enable all");
    count.check(bench.read(RRM_REG_IRQ_ENABLE) == 0xFFFu, "IRQ_ENABLE holds 12 bits");
    bench.idle(1);
    count.check(bench.dut().irq, "health raises irq");
    count.check(bench.write(RRM_REG_IRQ_STATUS, RRM_IRQ_ALL), "clear health");
    count.check(bench.write(RRM_REG_IRQ_ENABLE, 0), "disable all");
  }

  // EVENT QUEUE WINDOW
  count.check(bench.write(RRM_REG_EVENT_STATUS, RRM_EVENT_STATUS_OVERFLOW), "clear overflow");
  count.check(bench.write(RRM_REG_IRQ_STATUS, RRM_IRQ_ALL), "clear interrupts");
  {
    const uint64_t first = 0x0000123456789ABCull;
    const uint64_t second = 0x00003FEDCBA98765ull;
    bench.events.clear();  // the push of the interrupt test left one event behind
    bench.events.push_back(first);
    bench.events.push_back(second);
    bench.idle(1);
    count.check(bench.read(RRM_REG_EVENT_STATUS) == 2, "EVENT_STATUS counts queued events");
    count.check(bench.read(RRM_REG_EVENT_LO) == 0x56789ABCu, "EVENT_LO shows the oldest");
    count.check(bench.read(RRM_REG_EVENT_LO) == 0x56789ABCu, "EVENT_LO read does not pop");
    const uint64_t pops = bench.pops;
    count.check(bench.read(RRM_REG_EVENT_HI) == 0x00001234u, "EVENT_HI shows the oldest");
    count.check(bench.pops == pops + 1, "EVENT_HI read pops one event");
    count.check(bench.read(RRM_REG_EVENT_LO) == 0xCBA98765u, "next event after the pop");
    count.check(bench.read(RRM_REG_EVENT_HI) == 0x00003FEDu, "next EVENT_HI");
    count.check(bench.events.empty(), "queue drained");
    count.check(bench.read(RRM_REG_EVENT_LO) == 0 && bench.read(RRM_REG_EVENT_HI) == 0,
                "empty queue reads zero");
    count.check(bench.pops == pops + 2, "read of an empty EVENT_HI pops nothing");
    count.check(!bench.write(RRM_REG_EVENT_HI, 0), "EVENT_HI is read-only");

    // Overflow: sticky, cleared by writing one, an overflow in the clearing cycle is kept.
    bench.force_events = 1u << RRM_CNT_EVENT_OVERFLOW;
    bench.idle(1);
    bench.force_events = 0;
    bench.idle(3);
    count.check(bench.read(RRM_REG_EVENT_STATUS) == RRM_EVENT_STATUS_OVERFLOW, "overflow sticky");
    count.check(bench.write(RRM_REG_EVENT_STATUS, 0), "write of zero to EVENT_STATUS");
    count.check(bench.read(RRM_REG_EVENT_STATUS) == RRM_EVENT_STATUS_OVERFLOW,
                "write of zero keeps overflow");
    count.check(bench.write(RRM_REG_EVENT_STATUS, RRM_EVENT_STATUS_OVERFLOW), "W1C overflow");
    count.check(bench.read(RRM_REG_EVENT_STATUS) == 0, "overflow cleared");
    Transfer t;
    t.write = true;
    t.address = RRM_REG_EVENT_STATUS;
    t.data = RRM_EVENT_STATUS_OVERFLOW;
    bench.queue(t);
    bench.force_events = 1u << RRM_CNT_EVENT_OVERFLOW;
    while (bench.busy()) bench.idle(1);
    bench.force_events = 0;
    count.check(bench.read(RRM_REG_EVENT_STATUS) == RRM_EVENT_STATUS_OVERFLOW,
                "overflow in the clearing cycle is kept");
    count.check(bench.write(RRM_REG_EVENT_STATUS, RRM_EVENT_STATUS_OVERFLOW), "W1C again");
    count.check(bench.write(RRM_REG_IRQ_STATUS, RRM_IRQ_ALL), "clear interrupts again");
  }

  // CLAMPED SETTINGS
  {
    const unsigned senses_in[] = {0, 1, 3, 5, 6, 7};
    const unsigned senses_out[] = {1, 1, 3, 5, 5, 5};
    for (unsigned i = 0; i < 6; ++i) {
      count.check(bench.write(RRM_REG_SOFT_CFG, senses_in[i]), "SOFT_CFG write");
      count.check(bench.read(RRM_REG_SOFT_CFG) == senses_in[i], "SOFT_CFG reads as written");
      count.check(bench.dut().cfg_soft_senses == senses_out[i], "senses clamped to 1 to 5");
    }
    const unsigned probes_in[] = {0, 2, 3, 4, 5, 6, 7};
    const unsigned probes_out[] = {3, 3, 3, 4, 5, 5, 5};
    for (unsigned i = 0; i < 7; ++i) {
      count.check(bench.write(RRM_REG_VALLEY_CFG, probes_in[i] | (i << 4)), "VALLEY_CFG write");
      count.check(bench.dut().cfg_valley_probes == probes_out[i], "probes clamped to 3 to 5");
      count.check(bench.dut().cfg_valley_spacing == (i == 0 ? 1u : i), "spacing 0 taken as 1");
    }
    count.check(bench.write(RRM_REG_XOR_SCRATCH_LO, 0xFFFFFFFFu), "scratch low write");
    count.check(bench.write(RRM_REG_XOR_SCRATCH_HI, 0xFFFFFFFFu), "scratch high write");
    count.check(bench.read(RRM_REG_XOR_SCRATCH_LO) == 0xFFFFFFE0u, "scratch low bits read zero");
    count.check(bench.dut().cfg_scratch == 0xFFFFFFFFFFE0ull, "scratch address is 32-byte aligned");
    count.check(bench.write(RRM_REG_SOFT_CFG, 0x00320105u), "SOFT_CFG restore");
    count.check(bench.write(RRM_REG_VALLEY_CFG, 0x00000123u), "VALLEY_CFG restore");
    count.check(bench.write(RRM_REG_XOR_SCRATCH_LO, 0), "scratch restore");
    count.check(bench.write(RRM_REG_XOR_SCRATCH_HI, 0), "scratch restore");
  }

  // NEW TABLES IN THE WINDOW
  {
    const unsigned tables[] = {RRM_TBL_DIE_GROUP + 4 * 127, RRM_TBL_GROUP_MEMBER + 0x40 * 15 + 60,
                               RRM_TBL_HEALTH, RRM_TBL_LLR + 4 * 31};
    for (unsigned address : tables) {
      count.check(bench.write(address, 0x1234), "table write to idle shadow");
      count.check(bench.read(address) == 0, "table reads zero");
    }
  }

  // DIE COMMANDS
  count.check(bench.write(RRM_REG_DIE_CMD, RRM_DIE_CMD(die_count - 1, RRM_DIE_CMD_RESTORE)),
              "die command accepted");
  count.check(!bench.write(RRM_REG_DIE_CMD, RRM_DIE_CMD(3, 0)), "die command op 0 refused");
  if (die_count < 128)
    count.check(!bench.write(RRM_REG_DIE_CMD, RRM_DIE_CMD(die_count, RRM_DIE_CMD_RELEASE)),
                "die command past the die count refused");

  // BANK COMMIT AND SHADOW WRITES
  count.check(bench.write(RRM_TBL_TEMPLATE_SLOT(1, 2), 0xABCDE), "table write to idle shadow");
  count.check(bench.write(RRM_REG_BANK, 0), "BANK write without commit");
  count.check(bench.read(RRM_REG_BANK) == 0, "no commit without bit 0");
  count.check(bench.write(RRM_REG_BANK, RRM_BANK_COMMIT), "commit with idle shadow");
  count.check(bench.read(RRM_REG_BANK) == RRM_BANK_ACTIVE, "bank 1 active");
  bench.force_bind = true;
  bench.force_bind_bank = true;
  bench.idle(3);
  bench.force_bind = false;
  count.check(bench.write(RRM_REG_BANK, RRM_BANK_COMMIT), "commit with jobs on the active bank");
  count.check(bench.read(RRM_REG_BANK) == RRM_BANK_SHADOW_BUSY, "bank 0 active, shadow busy");
  count.check(!bench.write(RRM_TBL_TEMPLATE, 1), "table write to busy shadow refused");
  count.check(!bench.write(RRM_REG_BANK, RRM_BANK_COMMIT), "commit while shadow busy refused");
  count.check(bench.read(RRM_REG_BANK) == RRM_BANK_SHADOW_BUSY, "refused commit changes nothing");
  bench.force_release = true;
  bench.force_release_bank = true;
  bench.force_bind = true;
  bench.force_bind_bank = false;
  bench.idle(2);
  bench.force_bind = false;
  bench.force_release = false;
  count.check(bench.read(RRM_REG_BANK) == RRM_BANK_SHADOW_BUSY, "bind and release together");
  bench.force_release = true;
  bench.idle(1);
  bench.force_release = false;
  count.check(bench.read(RRM_REG_BANK) == 0, "shadow idle after the last release");
  count.check(bench.write(RRM_TBL_TEMPLATE, 7), "table write after release");
  {
    // A bind to the shadow bank in the cycle of the write refuses it.
    Transfer t;
    t.write = true;
    t.address = RRM_TBL_SENSE_DELTA;
    bench.queue(t);
    bench.idle(1);
    bench.force_bind = true;
    bench.force_bind_bank = true;
    bench.idle(1);
    bench.force_bind = false;
    while (bench.busy()) bench.idle(1);
    count.check(bench.model().bound(1) == 1, "bind to the shadow counted");
    bench.force_release = true;
    bench.force_release_bank = true;
    bench.idle(1);
    bench.force_release = false;
  }

  // TIME BASE
  {
    const unsigned divisors[] = {320, 1, 0, 2, 7, 1023};
    for (unsigned div : divisors) {
      count.check(bench.write(RRM_REG_USEC_DIV, div), "USEC_DIV write");
      bench.idle(1100);
      uint64_t last = 0;
      unsigned ticks = 0;
      bool periodic = true;
      for (unsigned i = 0; i < 4 * (div > 1 ? div : 1) + 2; ++i) {
        if (bench.dut().usec_tick) {
          if (ticks > 0) periodic = periodic && (bench.cycle - last) == (div > 1 ? div : 1);
          last = bench.cycle;
          ++ticks;
        }
        bench.idle(1);
      }
      count.check(periodic && ticks >= 4, "usec_tick period " + std::to_string(div));
    }
    count.check(bench.write(RRM_REG_USEC_DIV, 320), "USEC_DIV back to 320");
  }

  testDrainSpan(bench);
  testTemperatures(bench);
  testPlaneCfg(bench);

  // RANDOM TRAFFIC WITH RESETS
  bench.event_rate = 20;
  bench.bind_rate = 150;
  bench.release_rate = 300;
  bench.shadow_bind_rate = 20;
  bench.gap_max = 3;
  bench.plane_busy_rate = 300;
  unsigned resets = 0;
  unsigned reset_access_checks = 0;
  uint64_t issued = 0;
  while (issued < random_transfers && bench.cycle < kWatchdog) {
    for (unsigned i = 0; i < 64; ++i) {
      Transfer t;
      t.write = bench.random(2);
      t.address = randomAddress(bench);
      t.data = randomData(bench, t.address);
      t.strobe = bench.random(10) == 0 ? bench.random(16) : 0xF;
      bench.queue(t);
      ++issued;
    }
    if (bench.random(4) == 0) {
      Transfer t;
      t.write = true;
      t.address = RRM_REG_BANK;
      t.data = RRM_BANK_COMMIT;
      bench.queue(t);
    }
    const unsigned phase = bench.random(3);
    bench.bind_rate = phase == 0 ? 0 : 150;
    bench.release_rate = phase == 2 ? 50 : 300;
    while (bench.busy()) bench.idle(1);

    if (bench.random(6) == 0) {
      // Reset in mid-traffic, then an access starting in the first cycle after it.
      const unsigned apb_state = bench.random(3);
      bench.reset(1 + bench.random(4), apb_state);
      ++resets;
      if (apb_state == 2) {
        bench.idle(1);
        count.check(bench.held_in_reset_->done && bench.held_in_reset_->read_data == RRM_ID_VALUE,
                    "access held through reset completes in the first cycle after it");
      } else if (apb_state == 1) {
        bench.idle(2);
        count.check(bench.held_in_reset_->done && bench.held_in_reset_->read_data == RRM_ID_VALUE,
                    "setup held through reset completes without a wait state");
      } else {
        count.check(bench.read(RRM_REG_STEP_BUDGET) == 8, "first access after reset");
      }
      ++reset_access_checks;
    }
  }
  bench.event_rate = 0;
  bench.bind_rate = 0;
  bench.idle(10);
  count.check(bench.cycle < kWatchdog, "random traffic within the cycle watchdog");
  count.check(resets > 0 && reset_access_checks == resets, "resets under traffic exercised");
  bench.finishCompare();

  std::printf("regs: %llu transfers, %llu error responses, %llu cycles, %u resets\n",
              (unsigned long long)bench.transfers, (unsigned long long)bench.errors_seen,
              (unsigned long long)bench.cycle, resets);
  return count.finish();
}
