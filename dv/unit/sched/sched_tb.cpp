#include "Vrrm_die_sched.h"
#include "verilated.h"

#include <algorithm>
#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#ifndef TB_DIE_COUNT
#define TB_DIE_COUNT 16
#endif
#ifndef TB_CTX_TOTAL
#define TB_CTX_TOTAL 80
#endif

namespace {

// ENCODINGS FROM THE SHARED DEFINITIONS
constexpr int kLevels = 15;
constexpr int kCtxNone = 0x1FF;
enum OpType { OP_SET = 0, OP_READ = 1, OP_SENSE = 2, OP_DATA_OUT = 3, OP_RESTORE = 4, OP_PLANE_READ = 5 };
enum StepResult { SR_DONE = 0, SR_TIMEOUT = 1, SR_ERROR = 2, SR_TAINTED = 3, SR_REMOVED = 4, SR_NOT_QUEUED = 5 };
enum DieCmd { CMD_INVALIDATE = 1, CMD_RESTORE = 2, CMD_RELEASE = 3 };
constexpr uint16_t kLevelMapAddr = 0x5040;
constexpr int kDies = TB_DIE_COUNT;
constexpr int kContexts = TB_CTX_TOTAL;
constexpr int kUsecPeriod = 4;
constexpr int kChannels = 4;
constexpr int kPlanes = 4;
constexpr int kSlots = 128;
constexpr int kMembers = 4;

const char* op_name(int type) {
  static const char* names[] = {"SET", "READ", "SENSE", "DATA_OUT", "RESTORE", "PLANE_READ", "?", "?"};
  return names[type & 7];
}

uint8_t crc8(uint32_t word) {
  uint8_t crc = 0;
  for (int byte = 0; byte < 4; ++byte) {
    crc ^= static_cast<uint8_t>(word >> (8 * byte));
    for (int bit = 0; bit < 8; ++bit) crc = (crc & 0x80) ? static_cast<uint8_t>((crc << 1) ^ 0x07) : static_cast<uint8_t>(crc << 1);
  }
  return crc;
}

void put_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) words[bit / 32] |= mask;
    else words[bit / 32] &= ~mask;
  }
}

uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    value |= static_cast<uint64_t>((words[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

struct Offsets {
  int level[kLevels] = {};
  bool operator==(const Offsets& other) const {
    for (int i = 0; i < kLevels; ++i)
      if (level[i] != other.level[i]) return false;
    return true;
  }
};

void pack_offsets(uint32_t* words, const Offsets& offsets) {
  for (int i = 0; i < kLevels; ++i) put_bits(words, 7 * i, 7, static_cast<uint64_t>(offsets.level[i] & 0x7F));
}

Offsets unpack_offsets(const uint32_t* words) {
  Offsets offsets;
  for (int i = 0; i < kLevels; ++i) {
    int raw = static_cast<int>(get_bits(words, 7 * i, 7));
    offsets.level[i] = (raw & 0x40) ? raw - 128 : raw;
  }
  return offsets;
}

// MODEL RECORDS
struct Step {
  int num = 0;
  int die = 0;
  bool host = true;
  int pt = 0;
  Offsets offsets;
  int mask = 0;
  int syn = 0;
  bool soft = false;
  int senses = 0;
  int slots[4] = {};
  int slot_gens[4] = {};
};

struct Job {
  bool live = false;
  int gen = 0;
  bool bank = false;
  bool step_open = false;
  bool step_submitted = false;
  Step step;
  int phase = 0;
  int sense = 0;
  int codeword = 0;
  bool op_out = false;
  int ops_issued = 0;
  bool bad_read = false;
  bool expect_done = false;
  bool fail_sent = false;
  bool withheld = false;
  bool invalidated = false;
  bool rm_sent = false;
  bool oos_seen = false;
  int steps_done = 0;
  uint64_t result_cycle = 0;
  bool measure = false;
  bool first_op_seen = false;
  bool fresh = false;
  int last_result = -1;
  bool data_out = false;
  int deadline = 0;
  bool expect_removed = false;
  int plane = 0;
  int slot = -1;  // group slot while the first step is a group member's
  int place = 0;
  uint64_t first_opq_cycle = 0;
};

struct Op {
  uint64_t cycle;
  int die, type, ctx, gen, seq, step, pt, bank, mask, syn, soft, slot, slot_gen, sense, deadline, plane;
  uint64_t decided;  // the issue cycle, a cycle before the request first showed
  Offsets offsets;
};

struct PendingStatus {
  uint64_t due;
  Op op;
  int result;  // 0 OK, 1 FAIL
  bool corrupt;
};

struct Die {
  Offsets real[kPlanes];
  std::vector<int> noted;  // members whose PLANE_READ the die holds for the next READ
  uint64_t reset_cycle = 0;  // ops decided before this cycle reached the die before its reset
  bool busy = false;
  Op out{};
  int last_seq = 0;
  uint64_t continue_since = 0;
  bool withheld = false;
  bool out_of_service = false;
  uint64_t service_cycle = 0;
  int restore_allowed = 0;  // planes a DIE_CMD restore may still restore
  bool reset_pending = false;  // die reset, block not told yet
};

struct EventRecord {
  int ctx, result, step;
  bool issued, data_out;
  int deadline;
  uint64_t cycle = 0;
};

struct StatusBeat {
  uint64_t cycle;
  Op op;
  int result;
  bool corrupt;
};

// A group as intake formed it: the tb decides membership and closes it.
struct Group {
  bool used = false;
  bool closed = false;
  bool freed = false;
  int die = 0;
  std::vector<int> members;  // contexts in order of arrival
  uint64_t close_cycle = 0;
};

struct Stats {
  int passed = 0;
  int failed = 0;
};

Stats g_stats;

Offsets flat_offsets(int value) {
  Offsets offsets;
  for (int i = 0; i < kLevels; ++i) offsets.level[i] = value;
  return offsets;
}

// TEST ENVIRONMENT
class Env {
 public:
  explicit Env(uint32_t seed) : rng_(seed) {
    dut_ = new Vrrm_die_sched;
    for (int i = 0; i < kContexts; ++i) free_ctx_.push_back(i);
    for (int die = 0; die < kDies; ++die)
      for (int plane = 0; plane < kPlanes; ++plane)
        for (int i = 0; i < kLevels; ++i) dies_[die].real[plane].level[i] = rand_range(-60, 60);
    for (int slot = kSlots - 1; slot >= 0; --slot) free_slots_.push_back(slot);
    for (int bank = 0; bank < 2; ++bank)
      for (int i = 0; i < kLevels; ++i) level_pt_[bank][i] = (i + bank) % 4;
  }
  ~Env() {
    dut_->final();
    delete dut_;
  }

  // Configuration and knobs
  int cfg_host_burst = 4;
  int cfg_first_age = 8;
  int cfg_op_timeout = 30;
  int cfg_dec_deadline = 100;
  bool cfg_auto_restore = false;
  int opq_ready_pct = 100;
  int sev_ready_pct = 100;
  int status_min = 2;
  int status_max = 12;
  int fail_pct = 0;
  int corrupt_pct = 0;
  int withhold_pct = 0;
  int stale_pct = 0;
  int invalidate_pct = 0;
  int rm_pct = 0;
  bool hold_steps = false;
  int stuck_channel = -1;
  bool policy_auto = true;
  int max_steps = 6;
  int soft_pct = 0;
  int offset_variants = 3;
  int force_bank = -1;
  bool lookup_hit = true;  // result_hit of the next requests
  int active_bank = 0;
  int cmd_drain = 0;
  bool cfg_plane_independent = false;
  int fail_type = -1;      // the next op of this type on fail_die fails
  int fail_skip = 0;       // after this many ops of the type have passed
  int withhold_type = -1;  // the next op of this type on fail_die loses its status
  int fail_die = -1;
  std::vector<int> held_dies;

  // Results
  std::vector<Op> op_log;
  std::vector<std::string> errors;
  std::vector<std::pair<int, int>> events;  // ctx, result
  std::vector<EventRecord> event_log;
  std::vector<StatusBeat> status_log;
  std::vector<std::pair<uint64_t, int>> rm_log;  // cycle, ctx
  int removals_unanswered = 0;
  int count_stale = 0;
  int count_corrupt = 0;
  int count_timeout = 0;
  int count_error = 0;
  int expect_stale = 0;
  int expect_corrupt = 0;
  int expect_error = 0;
  int jobs_done = 0;
  std::vector<int> latencies;
  int first_run = 0;
  int first_run_max = 0;
  uint64_t cycle = 0;
  Group groups[kSlots];
  std::vector<std::pair<uint64_t, int>> free_log;  // cycle, slot
  int count_plane_ops = 0;

  Vrrm_die_sched* dut() { return dut_; }

  int rand_range(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  bool chance(int pct) { return rand_range(0, 99) < pct; }

  void error(const std::string& text) {
    if (errors.size() < 20) {
      char buffer[64];
      std::snprintf(buffer, sizeof(buffer), "cycle %llu: ", static_cast<unsigned long long>(cycle));
      errors.push_back(buffer + text);
    }
  }

  // Reset and table load
  void reset() {
    Vrrm_die_sched* d = dut_;
    clear_inputs();
    d->rst_n = 0;
    for (int i = 0; i < 4; ++i) tick();
    d->rst_n = 1;
    load_tables();
  }

  // Firmware loads the level map of both banks after every reset
  void load_tables() {
    Vrrm_die_sched* d = dut_;
    for (int bank = 0; bank < 2; ++bank) {
      for (int level = 0; level < kLevels; ++level) {
        d->tbl_wr_valid = 1;
        d->tbl_wr_bank = bank;
        d->tbl_wr_addr = kLevelMapAddr + 4 * level;
        d->tbl_wr_data = 0xABCD0000u | (0x4u) | static_cast<uint32_t>(level_pt_[bank][level]);
        tick();
      }
    }
    d->tbl_wr_valid = 0;
    tick();
  }

  // Reset in mid-traffic: every job and op is void, the dies keep their offsets.
  void reset_midway(int cycles) {
    for (int i = 0; i < kContexts; ++i) {
      jobs_[i] = Job();
      rm_outstanding_[i] = 0;
      rm_deferred_[i] = false;
      free_pending_[i] = false;
    }
    free_ctx_.clear();
    for (int i = 0; i < kContexts; ++i) free_ctx_.push_back(i);
    requests_.clear();
    inflight_.clear();
    step_queue_.clear();
    rm_queue_.clear();
    cmd_queue_.clear();
    raw_cmd_queue_.clear();
    op_sent_.clear();
    statuses_.clear();
    withheld_.clear();
    raw_status_.clear();
    opq_held_ = false;
    opq_first_usec_ = 0;
    for (int die = 0; die < kDies; ++die) {
      Die kept = dies_[die];
      dies_[die] = Die();
      for (int plane = 0; plane < kPlanes; ++plane) dies_[die].real[plane] = kept.real[plane];
    }
    for (int slot = 0; slot < kSlots; ++slot) groups[slot] = Group();
    free_slots_.clear();
    for (int slot = kSlots - 1; slot >= 0; --slot) free_slots_.push_back(slot);
    close_queue_.clear();
    Vrrm_die_sched* d = dut_;
    clear_inputs();
    d->rst_n = 0;
    for (int i = 0; i < cycles; ++i) {
      d->clk = 0;
      d->eval();
      if (d->s_opst_tready) error("s_opst_tready high in reset");
      tick();
    }
    d->rst_n = 1;
  }

  // Level mask of a page type in a bank
  int level_mask(bool bank, int pt) const {
    int mask = 0;
    for (int i = 0; i < kLevels; ++i)
      if (level_pt_[bank][i] == pt) mask |= 1 << i;
    return mask;
  }

  // The cache's first read carries a pattern of its own on the levels that
  // the page type does not use, unique to the job, so that a first op read
  // from the policy's offsets or from another job's first read is caught. Its
  // page type's levels are the ones the test asks for.
  Offsets first_read_offsets(const Offsets& base, bool bank, int pt) {
    Offsets offsets = base;
    int serial = ++first_serial_;
    int unused = 0;
    for (int i = 0; i < kLevels; ++i) {
      if (level_pt_[bank][i] == pt) continue;
      int chunk = (unused < 3) ? (serial >> (5 * unused)) : (serial * 7 + unused);
      offsets.level[i] = 32 + (chunk & 31);
      ++unused;
    }
    return offsets;
  }

  // Policy steps keep their page type's levels and fill the others from the
  // policy's range, so they never carry a first read's pattern.
  Offsets policy_offsets(const Offsets& base, bool bank, int pt) const {
    Offsets offsets = base;
    for (int i = 0; i < kLevels; ++i)
      if (level_pt_[bank][i] != pt) offsets.level[i] = ((i * 11 + 7) % 41) - 20;
    return offsets;
  }

  Offsets random_offsets(int variant_limit) {
    Offsets offsets;
    int variant = rand_range(0, variant_limit - 1);
    for (int i = 0; i < kLevels; ++i) offsets.level[i] = (variant == 0) ? 0 : ((i * 7 + variant * 13) % 41) - 20;
    return offsets;
  }

  // Start a job: the request is accepted when first_room is high, as the jobs unit does.
  int start_job(int die, bool host, int pt, const Offsets& offsets, int mask, bool measure = false,
                int want_ctx = -1, int plane = 0, int slot = -1, int place = 0, bool close = false) {
    if (free_ctx_.empty()) return -1;
    Request request;
    request.ctx = free_ctx_.front();
    if (want_ctx >= 0) {
      auto it = std::find(free_ctx_.begin(), free_ctx_.end(), want_ctx);
      if (it == free_ctx_.end()) return -1;
      request.ctx = want_ctx;
      free_ctx_.erase(it);
    } else {
      free_ctx_.pop_front();
    }
    request.die = die;
    request.host = host;
    request.pt = pt;
    request.mask = mask;
    request.bank = (force_bank >= 0) ? (force_bank != 0) : chance(50);
    request.offsets = first_read_offsets(offsets, request.bank, pt);
    request.measure = measure;
    request.hit = lookup_hit;
    request.plane = plane;
    request.slot = slot;
    request.place = place;
    request.close = close;
    Job& job = jobs_[request.ctx];
    job = Job();
    job.live = true;
    job.gen = (gen_[request.ctx] = (gen_[request.ctx] + 1) & 15);
    job.bank = request.bank;
    job.step_open = true;
    job.step.num = 0;
    job.step.die = die;
    job.step.host = host;
    job.step.pt = pt;
    job.step.offsets = request.offsets;
    job.step.mask = mask;
    job.measure = measure;
    job.plane = plane;
    job.slot = slot;
    job.place = place;
    if (slot >= 0) {
      Group& group = groups[slot];
      group.die = die;
      group.members.push_back(request.ctx);
    }
    requests_.push_back(request);
    return request.ctx;
  }

  // A packet of reads of one page on several planes, one request per cycle as the
  // jobs unit takes them. Intake's part: the first read takes a free slot, each
  // later read joins, and the last one closes the group unless the test closes it.
  std::vector<int> start_packet(int die, bool host, int pt, const std::vector<int>& planes,
                                const std::vector<Offsets>& offsets, int mask, bool close = true,
                                bool measure = false) {
    std::vector<int> ctxs;
    if (free_slots_.empty() || free_ctx_.size() < planes.size()) return ctxs;
    int slot = free_slots_.back();
    free_slots_.pop_back();
    groups[slot] = Group();
    groups[slot].used = true;
    int saved_bank = force_bank;
    if (force_bank < 0) force_bank = chance(50);
    for (size_t i = 0; i < planes.size(); ++i) {
      bool last = i + 1 == planes.size();
      int ctx = start_job(die, host, pt, offsets[i], mask, measure, -1, planes[i], slot, static_cast<int>(i),
                          close && last);
      ctxs.push_back(ctx);
    }
    force_bank = saved_bank;
    return ctxs;
  }
  int slot_of(int ctx) const { return jobs_[ctx].slot; }
  // A later read of an open packet joins its group, with the first member's page.
  int join_packet(int slot, int plane, const Offsets& offsets, bool close) {
    Group& group = groups[slot];
    if (group.members.empty()) return -1;
    const Job& first = jobs_[group.members.front()];
    int saved_bank = force_bank;
    force_bank = first.bank;
    int ctx = start_job(group.die, first.step.host, first.step.pt, offsets, first.step.mask, false, -1, plane, slot,
                        static_cast<int>(group.members.size()), close);
    force_bank = saved_bank;
    return ctx;
  }
  // Intake closes a group by its gap: the pulse comes after the last member's result.
  void close_group(int slot) { close_queue_.push_back({cycle, slot}); }
  bool slot_free(int slot) const {
    return std::find(free_slots_.begin(), free_slots_.end(), slot) != free_slots_.end();
  }
  void set_plane_offsets(int die, int plane, const Offsets& offsets) { dies_[die].real[plane] = offsets; }

  // Policy step through step_
  void submit_step(int ctx, const Step& step) {
    Job& job = jobs_[ctx];
    job.step = step;
    job.step.offsets = policy_offsets(step.offsets, job.bank, step.pt);
    job.step_open = true;
    job.step_submitted = false;
    job.phase = 0;
    job.sense = 0;
    job.codeword = 0;
    job.op_out = false;
    job.ops_issued = 0;
    job.bad_read = false;
    job.expect_done = false;
    job.fail_sent = false;
    job.withheld = false;
    job.invalidated = false;
    job.rm_sent = false;
    job.oos_seen = false;
    job.first_op_seen = false;
    job.data_out = false;
    job.deadline = 0;
    job.expect_removed = false;
    job.slot = -1;
    // A removal that found no step of the job waits for this one.
    if (rm_deferred_[ctx]) {
      rm_deferred_[ctx] = false;
      job.rm_sent = true;
      job.expect_removed = true;
      ++rm_outstanding_[ctx];
      rm_gen_[ctx] = job.gen;
    }
    step_queue_.push_back(ctx);
  }

  Step next_step(int ctx, bool same_offsets) {
    Job& job = jobs_[ctx];
    Step step = job.step;
    step.num = (job.step.num + 1) & 63;
    if (!same_offsets) step.offsets = random_offsets(offset_variants);
    step.soft = chance(soft_pct);
    if (step.soft) {
      step.mask = rand_range(1, 15);
      step.syn = 0;
      step.senses = rand_range(1, 5);
      for (int i = 0; i < 4; ++i) {
        step.slots[i] = rand_range(0, 7);
        step.slot_gens[i] = rand_range(0, 15);
      }
    } else {
      step.mask = rand_range(1, 15);
      step.syn = rand_range(0, 15) & ~step.mask;
      step.senses = 0;
    }
    return step;
  }

  void remove_job(int ctx) { rm_queue_.push_back(ctx); }
  // An op error or a lost status of a group step ends every member still in it.
  void mark_group(int ctx, bool Job::*flag) {
    const Job& owner = jobs_[ctx];
    if (owner.slot < 0 || owner.step.num != 0) {
      jobs_[ctx].*flag = true;
      return;
    }
    for (int member : groups[owner.slot].members) {
      Job& job = jobs_[member];
      if (job.live && job.step_open && job.slot == owner.slot && job.step.num == 0 && job.step.die == owner.step.die)
        job.*flag = true;
    }
  }
  // Firmware resets the die now and writes die-invalidate later. Until then the
  // status of every op that runs on the die is held, as the ordering rule requires.
  void die_reset(int die) {
    scramble(die);
    dies_[die].reset_pending = true;
  }
  // Firmware reset the die: its offsets change and it forgets the PLANE_READs it noted.
  void scramble(int die) {
    dies_[die].noted.clear();
    dies_[die].reset_cycle = cycle + 1;
    for (int plane = 0; plane < kPlanes; ++plane)
      for (int i = 0; i < kLevels; ++i) dies_[die].real[plane].level[i] = rand_range(-64, 63);
  }
  // The op's status races the timeout, so either end of the step is legal.
  void accept_timeout(int ctx) { jobs_[ctx].withheld = true; }
  void die_command(int die, int op) { cmd_queue_.push_back({die, op}); }
  // A command that the model does not follow, for a test that states the outcome itself.
  void die_command_raw(int die, int op) { raw_cmd_queue_.push_back({die, op}); }
  // The model's side of a release that took effect: the channel gave the op up.
  void model_release(int die) {
    Die& state = dies_[die];
    state.out_of_service = false;
    state.service_cycle = cycle;
    state.busy = false;
    state.withheld = false;
    state.noted.clear();
    for (auto it = withheld_.begin(); it != withheld_.end();)
      if (it->op.die == die) it = withheld_.erase(it);
      else ++it;
  }
  void release_held(int die) {
    for (auto it = held_dies.begin(); it != held_dies.end();)
      if (*it == die) it = held_dies.erase(it);
      else ++it;
  }
  void send_raw_status(const Op& op, int result, bool corrupt) { raw_status_.push_back({cycle, op, result, corrupt}); }
  const Job& job(int ctx) const { return jobs_[ctx]; }
  const Die& die_state(int die) const { return dies_[die]; }
  std::vector<PendingStatus>& withheld_list() { return withheld_; }
  void finish_job(int ctx) {
    jobs_[ctx].live = false;
    rm_deferred_[ctx] = false;
    if (rm_outstanding_[ctx]) free_pending_[ctx] = true;
    else free_ctx_.push_back(ctx);
  }
  bool idle() const {
    for (int i = 0; i < kContexts; ++i)
      if (jobs_[i].live && jobs_[i].step_open) return false;
    return requests_.empty() && inflight_.empty() && step_queue_.empty() && rm_queue_.empty();
  }
  bool die_has_open_step(int die) const {
    for (int i = 0; i < kContexts; ++i)
      if (jobs_[i].live && jobs_[i].step_open && jobs_[i].step.die == die) return true;
    return false;
  }
  void hold_withheld(int die) {
    for (auto& status : withheld_)
      if (status.op.die == die) status.due = ~0ull;
  }
  void deliver_withheld(int die) {
    for (auto& status : withheld_)
      if (status.op.die == die) status.due = cycle;
  }
  std::vector<uint64_t> accept_cycles;
  size_t ops_of_count(int ctx) const {
    size_t count = 0;
    for (const Op& op : op_log) count += op.ctx == ctx;
    return count;
  }
  int open_steps() const {
    int count = 0;
    for (int i = 0; i < kContexts; ++i) count += jobs_[i].live && jobs_[i].step_open;
    return count;
  }

  // One clock cycle with all models
  void step_cycle();

  void run(int cycles) {
    for (int i = 0; i < cycles; ++i) step_cycle();
  }

  bool run_until(const std::function<bool()>& done, int limit) {
    for (int i = 0; i < limit; ++i) {
      if (done()) return true;
      step_cycle();
    }
    return done();
  }

 private:
  struct Request {
    int ctx, die, pt, mask;
    bool host, bank, measure;
    Offsets offsets;
    bool hit = true;
    int plane = 0;
    int slot = -1;
    int place = 0;
    bool close = false;
  };
  struct Inflight {
    uint64_t cycle;
    Request request;
  };

  std::mt19937 rng_;
  Vrrm_die_sched* dut_;
  Job jobs_[kContexts];
  int gen_[kContexts] = {};
  int rm_outstanding_[kContexts] = {};
  bool rm_deferred_[kContexts] = {};
  int rm_gen_[kContexts] = {};
  bool free_pending_[kContexts] = {};
  Die dies_[kDies];
  int level_pt_[2][kLevels];
  std::deque<int> free_ctx_;
  std::deque<Request> requests_;
  std::deque<Inflight> inflight_;
  std::deque<int> step_queue_;
  std::deque<int> rm_queue_;
  std::deque<std::pair<int, int>> cmd_queue_;
  std::deque<std::pair<int, int>> raw_cmd_queue_;
  std::deque<std::pair<uint64_t, int>> op_sent_;
  std::vector<PendingStatus> statuses_;
  std::vector<PendingStatus> withheld_;
  std::vector<PendingStatus> raw_status_;
  uint64_t usec_ = 0;
  bool opq_held_ = false;
  uint64_t opq_first_usec_ = 0;
  uint64_t opq_first_cycle_ = 0;
  int first_serial_ = 0;
  // A debugging aid: SCHED_TRACE_DIE names a die whose ops and statuses are printed.
  int trace_die_ = std::getenv("SCHED_TRACE_DIE") ? std::atoi(std::getenv("SCHED_TRACE_DIE")) : -1;
  std::vector<int> free_slots_;
  std::deque<std::pair<uint64_t, int>> close_queue_;

  void clear_inputs() {
    Vrrm_die_sched* d = dut_;
    d->desc_wr_valid = 0;
    d->result_valid = 0;
    d->first_valid = 0;
    d->step_valid = 0;
    d->rm_valid = 0;
    d->opq_ready = 0;
    d->sev_ready = 0;
    d->op_sent_valid = 0;
    d->s_opst_tvalid = 0;
    d->die_cmd_valid = 0;
    d->tbl_wr_valid = 0;
    d->usec_tick = 0;
    d->result_grp = 0;
    d->grp_close_valid = 0;
  }

  void tick() {
    drive_config();
    dut_->clk = 0;
    dut_->eval();
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    ++cycle;
  }

  void drive_config() {
    Vrrm_die_sched* d = dut_;
    d->cfg_host_burst = cfg_host_burst;
    d->cfg_first_age = cfg_first_age;
    d->cfg_op_timeout = cfg_op_timeout;
    d->cfg_dec_deadline = cfg_dec_deadline;
    d->cfg_auto_restore = cfg_auto_restore;
    d->active_bank = active_bank;
    d->cmd_drain = cmd_drain;
    d->cfg_plane_independent = cfg_plane_independent;
    d->usec_tick = (cycle % kUsecPeriod) == 0;
    if (d->usec_tick) usec_ = (usec_ + 1) & 0xFFFFF;
    d->usec_now = static_cast<uint32_t>(usec_);
  }

  void drive_request_side();
  void drive_policy_side();
  void drive_channel_side();
  void observe_opq();
  void observe_sev();
  void execute_status(PendingStatus& status);
  void check_access(const Op& op, Job& job);
  bool status_allowed(int die) const;
  uint64_t safe_late_cycle(uint64_t sent) const {
    return sent + static_cast<uint64_t>(cfg_op_timeout + 3) * kUsecPeriod + 2 * kDies + 16;
  }
};

void Env::drive_request_side() {
  Vrrm_die_sched* d = dut_;
  // Cache result three cycles after the request handshake, first read one cycle later
  d->desc_wr_valid = 0;
  d->result_valid = 0;
  d->first_valid = 0;
  d->result_grp = 0;
  d->grp_close_valid = 0;
  // Between first reads the port carries a value no job uses.
  d->first_ctx = static_cast<uint32_t>(cycle % kContexts);
  uint32_t idle_words[4] = {};
  pack_offsets(idle_words, flat_offsets(-64 + static_cast<int>(cycle & 15)));
  for (int i = 0; i < 4; ++i) d->first_offsets[i] = idle_words[i];
  for (auto& flight : inflight_) {
    const Request& r = flight.request;
    if (flight.cycle + 1 == cycle) {
      d->desc_wr_valid = 1;
      d->desc_wr_ctx = r.ctx;
      uint32_t words[4] = {};
      put_bits(words, 0, 7, static_cast<uint64_t>(r.die));
      put_bits(words, 7, 2, static_cast<uint64_t>(r.plane));
      put_bits(words, 42, 1, r.bank);
      for (int i = 0; i < 4; ++i) d->desc_wr_data[i] = words[i];
    }
    if (flight.cycle + 3 == cycle) {
      d->result_valid = 1;
      d->result_ctx = r.ctx;
      d->result_gen = jobs_[r.ctx].gen;
      d->result_die = r.die;
      d->result_host = r.host;
      d->result_pt = r.pt;
      d->result_cwmask = r.mask;
      d->result_hit = r.hit;
      d->result_conf = 0;
      d->result_blkgen = 0;
      d->result_grp = r.slot >= 0;
      d->result_grp_slot = r.slot >= 0 ? r.slot : 0;
      d->result_grp_place = r.place;
      // The close comes with the closing member's result, after its result is taken.
      if (r.slot >= 0 && r.close) {
        d->grp_close_valid = 1;
        d->grp_close_slot = r.slot;
        groups[r.slot].closed = true;
        groups[r.slot].close_cycle = cycle;
      }
      jobs_[r.ctx].result_cycle = cycle;
      jobs_[r.ctx].fresh = true;
      for (int other = 0; other < kContexts; ++other)
        if (other != r.ctx && jobs_[other].live && jobs_[other].step_open && jobs_[other].step.die == r.die)
          jobs_[r.ctx].fresh = false;
      jobs_[r.ctx].step_submitted = true;
    }
    if (flight.cycle + 4 == cycle) {
      d->first_valid = 1;
      d->first_ctx = r.ctx;
      uint32_t words[4] = {};
      pack_offsets(words, r.offsets);
      for (int i = 0; i < 4; ++i) d->first_offsets[i] = words[i];
    }
  }
  while (!inflight_.empty() && inflight_.front().cycle + 4 <= cycle) inflight_.pop_front();
  // A close without a member of its own, never in the cycle of another close
  if (!d->grp_close_valid && !close_queue_.empty() && close_queue_.front().first <= cycle) {
    int slot = close_queue_.front().second;
    bool pending = false;
    for (const auto& flight : inflight_) pending = pending || flight.request.slot == slot;
    for (const auto& request : requests_) pending = pending || request.slot == slot;
    if (!pending) {
      close_queue_.pop_front();
      d->grp_close_valid = 1;
      d->grp_close_slot = slot;
      groups[slot].closed = true;
      groups[slot].close_cycle = cycle;
    }
  }
}

void Env::drive_policy_side() {
  Vrrm_die_sched* d = dut_;
  if (!step_queue_.empty() && !hold_steps) {
    int ctx = step_queue_.front();
    const Job& job = jobs_[ctx];
    d->step_valid = 1;
    d->step_ctx = ctx;
    d->step_gen = job.gen;
    d->step_num = job.step.num;
    d->step_die = job.step.die;
    d->step_host = job.step.host;
    d->step_pt = job.step.pt;
    uint32_t words[4] = {};
    pack_offsets(words, job.step.offsets);
    for (int i = 0; i < 4; ++i) d->step_offsets[i] = words[i];
    d->step_mask = job.step.mask;
    d->step_syn_mask = job.step.syn;
    d->step_soft = job.step.soft;
    d->step_senses = job.step.senses;
    int slots = 0, gens = 0;
    for (int i = 0; i < 4; ++i) {
      slots |= job.step.slots[i] << (3 * i);
      gens |= job.step.slot_gens[i] << (4 * i);
    }
    d->step_slots = slots;
    d->step_slot_gens = gens;
  } else {
    d->step_valid = 0;
  }
  if (!rm_queue_.empty()) {
    int ctx = rm_queue_.front();
    d->rm_valid = 1;
    d->rm_ctx = ctx;
    d->rm_gen = jobs_[ctx].gen;
  } else {
    d->rm_valid = 0;
  }
  d->sev_ready = chance(sev_ready_pct);
}

bool Env::status_allowed(int die) const {
  if (dies_[die].reset_pending) return false;
  for (int held : held_dies)
    if (held == die) return false;
  return true;
}

void Env::drive_channel_side() {
  Vrrm_die_sched* d = dut_;
  // Op sent pulses
  d->op_sent_valid = 0;
  if (!op_sent_.empty() && op_sent_.front().first <= cycle) {
    d->op_sent_valid = 1;
    d->op_sent_die = op_sent_.front().second;
    op_sent_.pop_front();
  }

  // Die commands
  d->die_cmd_valid = 0;
  if (!raw_cmd_queue_.empty()) {
    d->die_cmd_valid = 1;
    d->die_cmd_die = raw_cmd_queue_.front().first;
    d->die_cmd_op = raw_cmd_queue_.front().second;
    raw_cmd_queue_.pop_front();
  } else if (!cmd_queue_.empty()) {
    auto command = cmd_queue_.front();
    cmd_queue_.pop_front();
    d->die_cmd_valid = 1;
    d->die_cmd_die = command.first;
    d->die_cmd_op = command.second;
    Die& die = dies_[command.first];
    if (command.first == trace_die_)
      std::printf("  trace %llu: command %d\n", static_cast<unsigned long long>(cycle), command.second);
    if (command.second == CMD_INVALIDATE) {
      if (!die.reset_pending) scramble(command.first);
      die.reset_pending = false;
      for (int ctx = 0; ctx < kContexts; ++ctx)
        if (jobs_[ctx].live && jobs_[ctx].step_open && jobs_[ctx].step.die == command.first) jobs_[ctx].invalidated = true;
    } else if (command.second == CMD_RESTORE) {
      die.restore_allowed |= cfg_plane_independent ? 0xF : 0x1;
    } else if (command.second == CMD_RELEASE) {
      model_release(command.first);
    }
  } else if (invalidate_pct && chance(invalidate_pct)) {
    cmd_queue_.push_back({rand_range(0, kDies - 1), CMD_INVALIDATE});
  }

  // Status beats, one per cycle
  d->s_opst_tvalid = 0;
  PendingStatus* chosen = nullptr;
  size_t chosen_index = 0;
  bool from_raw = false;
  if (!raw_status_.empty()) {
    chosen = &raw_status_.front();
    from_raw = true;
  } else {
    for (size_t i = 0; i < statuses_.size(); ++i) {
      if (statuses_[i].due <= cycle && status_allowed(statuses_[i].op.die)) {
        chosen = &statuses_[i];
        chosen_index = i;
        break;
      }
    }
    if (!chosen) {
      for (size_t i = 0; i < withheld_.size(); ++i) {
        if (withheld_[i].due <= cycle && status_allowed(withheld_[i].op.die)) {
          chosen = &withheld_[i];
          chosen_index = i + 1000000;
          break;
        }
      }
    }
  }
  if (chosen) {
    PendingStatus status = *chosen;
    if (from_raw) raw_status_.erase(raw_status_.begin());
    else if (chosen_index >= 1000000) withheld_.erase(withheld_.begin() + (chosen_index - 1000000));
    else statuses_.erase(statuses_.begin() + chosen_index);

    uint32_t low = 0;
    low |= static_cast<uint32_t>(status.op.ctx & 0x1FF);
    low |= static_cast<uint32_t>(status.op.gen & 15) << 9;
    low |= static_cast<uint32_t>(status.op.seq & 15) << 13;
    low |= static_cast<uint32_t>(status.op.type & 7) << 17;
    low |= static_cast<uint32_t>(status.op.die & 127) << 20;
    low |= static_cast<uint32_t>(status.result & 3) << 27;
    uint8_t check = crc8(low);
    if (status.corrupt) check ^= static_cast<uint8_t>(1u << rand_range(0, 7));
    d->s_opst_tvalid = 1;
    uint32_t words[4] = {low, check, 0, 0};
    for (int i = 0; i < 4; ++i) d->s_opst_tdata[i] = words[i];
    status_log.push_back({cycle, status.op, status.result, status.corrupt});
    if (status.op.die == trace_die_)
      std::printf("  trace %llu: status %s ctx %d result %d corrupt %d\n", static_cast<unsigned long long>(cycle),
                  op_name(status.op.type), status.op.ctx, status.result, status.corrupt);
    if (!from_raw) execute_status(status);
  }
}

// The die executes the op when its status leaves the channel.
void Env::execute_status(PendingStatus& status) {
  const Op& op = status.op;
  Die& die = dies_[op.die];
  bool late = status.due == 0 ? false : die.withheld && die.out_of_service;
  // Per-plane mode writes the op's plane, die-wide mode every plane.
  for (int plane = 0; plane < kPlanes; ++plane) {
    if (cfg_plane_independent && plane != op.plane) continue;
    if (op.type == OP_SET && status.result == 0) {
      int mask = level_mask(op.bank, op.pt);
      for (int i = 0; i < kLevels; ++i)
        if (mask & (1 << i)) die.real[plane].level[i] = op.offsets.level[i];
    } else if (op.type == OP_SET) {
      for (int i = 0; i < kLevels; ++i) die.real[plane].level[i] = rand_range(-64, 63);
    } else if (op.type == OP_RESTORE && status.result == 0) {
      for (int i = 0; i < kLevels; ++i) die.real[plane].level[i] = 0;
    }
  }
  // A failed or lost op drops what the die had noted for its READ.
  if (status.result != 0 || status.corrupt) die.noted.clear();
  if (status.corrupt) {
    // Dropped by the scheduler: the op will time out.
    die.withheld = true;
    die.out_of_service = true;
    ++expect_corrupt;
    if (op.ctx != kCtxNone && jobs_[op.ctx].live && jobs_[op.ctx].gen == op.gen) mark_group(op.ctx, &Job::withheld);
    PendingStatus again = status;
    again.corrupt = false;
    again.due = safe_late_cycle(cycle);
    withheld_.push_back(again);
    return;
  }
  if (late) {
    // Late status of a timed-out op: consumed, die back in service
    die.noted.clear();
    die.withheld = false;
    die.out_of_service = false;
    die.busy = false;
    die.service_cycle = cycle;
    return;
  }
  die.busy = false;
  if (op.ctx == kCtxNone) {
    if (status.result != 0) ++expect_error;
    return;
  }
  Job& job = jobs_[op.ctx];
  if (!job.live || job.gen != op.gen) return;
  job.op_out = false;
  if (status.result != 0) {
    mark_group(op.ctx, &Job::fail_sent);
    ++expect_error;
    return;
  }
  if (!job.expect_done) die.continue_since = cycle;
  switch (op.type) {
    case OP_SET:
      break;
    case OP_PLANE_READ:      // An op decided in the cycle of a die-invalidate or earlier belongs to the
      // die before its reset. The interface leaves open what a reset die does
      // with a PLANE_READ that reaches it later, and this bench drops it.
      if (op.decided >= die.reset_cycle) die.noted.push_back(op.ctx);
      job.phase = 2;
      break;
    case OP_READ:
    case OP_SENSE: {
      // The READ reads every noted plane at that plane's offsets.
      for (int noted : die.noted) {
        Job& member = jobs_[noted];
        int member_mask = level_mask(member.bank, member.step.pt);
        for (int i = 0; i < kLevels; ++i)
          if ((member_mask & (1 << i)) && die.real[member.plane].level[i] != member.step.offsets.level[i])
            member.bad_read = true;
        member.phase = 1;
      }
      die.noted.clear();
      int mask = level_mask(job.bank, job.step.pt);
      for (int i = 0; i < kLevels; ++i)
        if ((mask & (1 << i)) && die.real[job.plane].level[i] != job.step.offsets.level[i]) job.bad_read = true;
      job.phase = 1;
      if (op.type == OP_SENSE) {
        int first = -1;
        for (int i = 0; i < 4; ++i)
          if ((job.step.mask >> i) & 1) {
            first = i;
            break;
          }
        if (first >= 0) job.codeword = first;
        else if (job.sense + 1 < job.step.senses) {
          job.phase = 0;
          ++job.sense;
        } else {
          job.expect_done = true;
        }
      }
      break;
    }
    case OP_DATA_OUT:
      if (!job.step.soft) {
        job.expect_done = true;
      } else {
        int next = -1;
        for (int i = job.codeword + 1; i < 4; ++i)
          if ((job.step.mask >> i) & 1) {
            next = i;
            break;
          }
        if (next >= 0) job.codeword = next;
        else if (job.sense + 1 < job.step.senses) {
          job.phase = 0;
          ++job.sense;
        } else {
          job.expect_done = true;
        }
      }
      break;
    default:
      break;
  }
  if (job.expect_done) die.continue_since = 0;
}

void Env::check_access(const Op& op, Job& job) {
  const Step& step = job.step;
  char text[200];
  if (op.step != step.num || op.pt != step.pt || op.bank != job.bank || !(op.offsets == step.offsets)) {
    std::snprintf(text, sizeof(text), "op %s ctx %d carries step %d pt %d bank %d, expected step %d pt %d bank %d or other offsets",
                  op_name(op.type), op.ctx, op.step, op.pt, op.bank, step.num, step.pt, job.bank);
    error(text);
  }
  if (job.expect_done) {
    std::snprintf(text, sizeof(text), "op %s ctx %d after the step's last op", op_name(op.type), op.ctx);
    error(text);
    return;
  }
  if (op.plane != job.plane) {
    std::snprintf(text, sizeof(text), "op %s ctx %d names plane %d, its request plane %d", op_name(op.type), op.ctx,
                  op.plane, job.plane);
    error(text);
  }
  if (job.phase == 2) {
    std::snprintf(text, sizeof(text), "op %s ctx %d while its PLANE_READ waits for the READ", op_name(op.type), op.ctx);
    error(text);
    return;
  }
  if (job.phase == 0) {
    if (op.type == OP_SET) return;
    if (op.type == OP_PLANE_READ && job.slot >= 0 && step.num == 0) return;
    int expected = step.soft ? OP_SENSE : OP_READ;
    if (op.type != expected || (step.soft && op.sense != job.sense)) {
      std::snprintf(text, sizeof(text), "ctx %d expected SET or %s(sense %d), got %s(sense %d)", op.ctx, op_name(expected),
                    job.sense, op_name(op.type), op.sense);
      error(text);
    }
    return;
  }
  if (op.type != OP_DATA_OUT) {
    std::snprintf(text, sizeof(text), "ctx %d expected DATA_OUT, got %s", op.ctx, op_name(op.type));
    error(text);
    return;
  }
  if (!step.soft) {
    if (op.mask != step.mask || op.syn != step.syn || op.soft) {
      std::snprintf(text, sizeof(text), "ctx %d hard DATA_OUT mask %x syn %x soft %d, expected %x %x", op.ctx, op.mask, op.syn,
                    op.soft, step.mask, step.syn);
      error(text);
    }
    // A first step comes from the lookup result, which names no slot, and the
    // slot fields of its hard DATA_OUT are unused and so zero.
    if (step.num == 0 && (op.slot != 0 || op.slot_gen != 0)) {
      std::snprintf(text, sizeof(text), "ctx %d first-step DATA_OUT names slot %d gen %d", op.ctx, op.slot, op.slot_gen);
      error(text);
    }
  } else {
    int cw = job.codeword;
    if (op.mask != (1 << cw) || !op.soft || op.slot != step.slots[cw] || op.slot_gen != step.slot_gens[cw] ||
        op.sense != job.sense) {
      std::snprintf(text, sizeof(text), "ctx %d soft DATA_OUT mask %x slot %d gen %d sense %d, expected cw %d slot %d gen %d sense %d",
                    op.ctx, op.mask, op.slot, op.slot_gen, op.sense, cw, step.slots[cw], step.slot_gens[cw], job.sense);
      error(text);
    }
  }
}

void Env::observe_opq() {
  Vrrm_die_sched* d = dut_;
  if (d->opq_valid && !opq_held_) {
    opq_first_usec_ = usec_;
    opq_first_cycle_ = cycle;
    // First cycle of a request: latency of a measured first op
    int ctx = d->opq_ctx;
    if (ctx < kContexts && jobs_[ctx].live && jobs_[ctx].first_opq_cycle == 0) jobs_[ctx].first_opq_cycle = cycle;
    if (ctx < kContexts && jobs_[ctx].live && jobs_[ctx].measure && !jobs_[ctx].first_op_seen && jobs_[ctx].step.num == 0) {
      jobs_[ctx].first_op_seen = true;
      latencies.push_back(static_cast<int>(cycle - jobs_[ctx].result_cycle));
    }
  }
  if (!(d->opq_valid && d->opq_ready)) {
    opq_held_ = d->opq_valid;
    return;
  }
  opq_held_ = false;
  Op op;
  op.cycle = cycle;
  op.die = d->opq_die;
  op.type = d->opq_type;
  op.ctx = d->opq_ctx;
  op.gen = d->opq_gen;
  op.seq = d->opq_seq;
  op.step = d->opq_step;
  op.pt = d->opq_pt;
  op.bank = d->opq_bank;
  op.mask = d->opq_mask;
  op.syn = d->opq_syn_mask;
  op.soft = d->opq_soft;
  op.slot = d->opq_slot;
  op.slot_gen = d->opq_slot_gen;
  op.sense = d->opq_sense;
  op.deadline = d->opq_deadline;
  op.plane = d->opq_plane;
  op.decided = opq_first_cycle_ - 1;
  uint32_t words[4];
  for (int i = 0; i < 4; ++i) words[i] = d->opq_offsets[i];
  op.offsets = unpack_offsets(words);
  op_log.push_back(op);
  if (op.die == trace_die_)
    std::printf("  trace %llu: op %s ctx %d gen %d plane %d seq %d\n", static_cast<unsigned long long>(cycle),
                op_name(op.type), op.ctx, op.gen, op.plane, op.seq);

  char text[200];
  if (op.die >= kDies) {
    error("op to a die out of range");
    return;
  }
  // The decode deadline is taken when the request is loaded, a cycle before it shows.
  if (op.type == OP_DATA_OUT) {
    int newest = static_cast<int>((opq_first_usec_ + cfg_dec_deadline) & 0xFFFF);
    int older = static_cast<int>((opq_first_usec_ + 0xFFFF + cfg_dec_deadline) & 0xFFFF);
    if (op.deadline != newest && op.deadline != older) {
      std::snprintf(text, sizeof(text), "DATA_OUT deadline %d, expected %d or %d", op.deadline, newest, older);
      error(text);
    }
  } else if (op.deadline != 0) {
    error("deadline on an op other than DATA_OUT");
  }
  Die& die = dies_[op.die];
  if (die.busy) {
    std::snprintf(text, sizeof(text), "die %d got %s while an op is outstanding", op.die, op_name(op.type));
    error(text);
  }
  if (die.out_of_service) {
    std::snprintf(text, sizeof(text), "die %d got %s while out of service", op.die, op_name(op.type));
    error(text);
  }
  if (op.seq != ((die.last_seq + 1) & 15)) {
    std::snprintf(text, sizeof(text), "die %d op seq %d after %d", op.die, op.seq, die.last_seq);
    error(text);
  }
  die.last_seq = op.seq;
  // No SET_OFFSETS between a PLANE_READ and its READ, and one PLANE_READ per plane.
  if (!die.noted.empty() && (op.type == OP_SET || op.type == OP_RESTORE || op.type == OP_SENSE ||
                             op.type == OP_DATA_OUT)) {
    std::snprintf(text, sizeof(text), "die %d got %s between a PLANE_READ and its READ", op.die, op_name(op.type));
    error(text);
  }
  if (op.type == OP_PLANE_READ || op.type == OP_READ) {
    for (int noted : die.noted)
      if (jobs_[noted].plane == op.plane) {
        std::snprintf(text, sizeof(text), "die %d: %s on plane %d already noted", op.die, op_name(op.type), op.plane);
        error(text);
      }
  }
  if (op.type == OP_RESTORE && !cfg_plane_independent && op.plane != 0) error("die-wide RESTORE names a plane");
  die.busy = true;
  die.out = op;
  die.continue_since = 0;

  // Consecutive first ops while another die's next op waits
  bool first_op = op.ctx < kContexts && jobs_[op.ctx].live && jobs_[op.ctx].step.num == 0 &&
                  jobs_[op.ctx].ops_issued == 0 && jobs_[op.ctx].fresh;
  bool waiting = false;
  for (int other = 0; other < kDies; ++other)
    if (dies_[other].continue_since && cycle > dies_[other].continue_since + 6) waiting = true;
  if (!first_op) first_run = 0;
  else if (waiting) first_run_max = std::max(first_run_max, ++first_run);

  if (op.type == OP_RESTORE) {
    if (op.ctx != kCtxNone) error("RESTORE with a context");
    // Every other job field is zero
    bool zero_offsets = op.offsets == Offsets{};
    if (op.gen || op.pt || op.step || !zero_offsets || op.mask || op.syn || op.soft || op.slot || op.slot_gen ||
        op.sense) {
      std::snprintf(text, sizeof(text),
                    "die %d RESTORE with gen %d pt %d step %d offsets %s mask %d syndrome mask %d soft %d slot %d "
                    "slot gen %d sense %d",
                    op.die, op.gen, op.pt, op.step, zero_offsets ? "zero" : "set", op.mask, op.syn, op.soft, op.slot,
                    op.slot_gen, op.sense);
      error(text);
    }
    if (!((die.restore_allowed >> op.plane) & 1) && !cfg_auto_restore) error("RESTORE without a request");
    die.restore_allowed &= cfg_plane_independent ? ~(1 << op.plane) : 0;
  } else {
    if (op.ctx >= kContexts || !jobs_[op.ctx].live || jobs_[op.ctx].gen != op.gen || !jobs_[op.ctx].step_open ||
        jobs_[op.ctx].step.die != op.die || jobs_[op.ctx].op_out) {
      std::snprintf(text, sizeof(text), "op %s for ctx %d gen %d die %d has no matching open step", op_name(op.type), op.ctx,
                    op.gen, op.die);
      error(text);
      return;
    }
    Job& job = jobs_[op.ctx];
    check_access(op, job);
    job.op_out = true;
    ++job.ops_issued;
    if (op.type == OP_DATA_OUT) {
      job.data_out = true;
      job.deadline = op.deadline;
    }
  }

  // Channel: op sent, then status unless faulted
  op_sent_.push_back({cycle + static_cast<uint64_t>(rand_range(1, 3)), op.die});
  PendingStatus status{cycle + static_cast<uint64_t>(rand_range(status_min, status_max)), op, 0, false};
  bool stuck = (op.die % kChannels) == stuck_channel;
  bool withhold_now = op.type == withhold_type && op.die == fail_die && fail_skip == 0;
  if (op.type == withhold_type && op.die == fail_die && fail_skip > 0) --fail_skip;
  if (withhold_now) withhold_type = -1;
  if (stuck || withhold_now || chance(withhold_pct)) {
    die.withheld = true;
    die.out_of_service = true;
    if (op.ctx != kCtxNone) mark_group(op.ctx, &Job::withheld);
    status.due = stuck ? ~0ull : safe_late_cycle(cycle + 3);
    withheld_.push_back(status);
    return;
  }
  if (op.type == fail_type && op.die == fail_die && fail_skip > 0) {
    --fail_skip;
  } else if (op.type == fail_type && op.die == fail_die) {
    status.result = 1;
    fail_type = -1;
  } else if (chance(fail_pct)) {
    status.result = 1;
  } else if (chance(corrupt_pct)) {
    status.corrupt = true;
  }
  statuses_.push_back(status);
  if (chance(stale_pct)) {
    PendingStatus stale = status;
    stale.op.gen ^= 8;
    stale.corrupt = false;
    stale.due += 1;
    raw_status_.push_back(stale);
    ++expect_stale;
  }
}

void Env::observe_sev() {
  Vrrm_die_sched* d = dut_;
  if (!(d->sev_valid && d->sev_ready)) return;
  int ctx = d->sev_ctx;
  int gen = d->sev_gen;
  int step = d->sev_step;
  int result = d->sev_result;
  bool issued = d->sev_issued;
  bool data_out = d->sev_data_out;
  int deadline = d->sev_deadline;
  events.push_back({ctx, result});
  if (ctx < kContexts && jobs_[ctx].step.die == trace_die_)
    std::printf("  trace %llu: event %d ctx %d issued %d data_out %d\n", static_cast<unsigned long long>(cycle), result,
                ctx, issued, data_out);
  event_log.push_back({ctx, result, step, issued, data_out, deadline, cycle});
  char text[200];
  if (result == SR_NOT_QUEUED || result == SR_REMOVED) {
    if (issued || data_out) error("removal answer with ops of the step");
    if (ctx >= kContexts || rm_outstanding_[ctx] == 0 || rm_gen_[ctx] != gen) {
      std::snprintf(text, sizeof(text), "removal answer %d for ctx %d gen %d without a removal", result, ctx, gen);
      error(text);
      return;
    }
    if (--rm_outstanding_[ctx] == 0 && free_pending_[ctx]) {
      free_pending_[ctx] = false;
      free_ctx_.push_back(ctx);
    }
    if (result == SR_NOT_QUEUED) return;
  }
  if (ctx >= kContexts || !jobs_[ctx].live || jobs_[ctx].gen != gen) {
    std::snprintf(text, sizeof(text), "event %d for ctx %d gen %d with no live job", result, ctx, gen);
    error(text);
    return;
  }
  Job& job = jobs_[ctx];
  if (!job.step_open || step != job.step.num) {
    std::snprintf(text, sizeof(text), "event %d for ctx %d step %d, open %d step %d", result, ctx, step, job.step_open,
                  job.step.num);
    error(text);
    return;
  }
  const Die& die = dies_[job.step.die];
  if (result != SR_REMOVED) {
    if (issued != (job.ops_issued > 0) || data_out != job.data_out) {
      std::snprintf(text, sizeof(text), "event %d for ctx %d: issued %d data_out %d, model %d %d", result, ctx, issued,
                    data_out, job.ops_issued > 0, job.data_out);
      error(text);
    }
    if (data_out && deadline != job.deadline) {
      std::snprintf(text, sizeof(text), "event %d for ctx %d: deadline %d, DATA_OUT carried %d", result, ctx, deadline,
                    job.deadline);
      error(text);
    }
    if (job.expect_removed) {
      std::snprintf(text, sizeof(text), "ctx %d step %d ran although a removal waited for it", ctx, step);
      error(text);
    }
    // A removal still unanswered when the step ends found nothing and waits for the job's next step.
    if (rm_outstanding_[ctx] > 0) {
      --rm_outstanding_[ctx];
      rm_deferred_[ctx] = true;
      ++removals_unanswered;
    }
  }
  switch (result) {
    case SR_DONE:
      if (!job.expect_done) {
        std::snprintf(text, sizeof(text), "DONE for ctx %d before its last op", ctx);
        error(text);
      }
      if (job.bad_read) {
        std::snprintf(text, sizeof(text), "DONE for ctx %d step %d that read at other offsets", ctx, step);
        error(text);
      }
      ++jobs_done;
      break;
    case SR_TIMEOUT:
      if (!job.withheld && !job.oos_seen) {
        std::snprintf(text, sizeof(text), "OP_TIMEOUT for ctx %d with no lost status", ctx);
        error(text);
      }
      if (!job.withheld && job.ops_issued) error("queued job on a stopped die issued ops before OP_TIMEOUT");
      break;
    case SR_ERROR:
      if (!job.fail_sent) error("OP_ERROR without a failed status");
      break;
    case SR_TAINTED:
      if (!job.invalidated) error("TAINTED without a die-invalidate");
      break;
    case SR_REMOVED:
      if (!job.rm_sent) error("REMOVED without a removal");
      if (job.ops_issued) error("REMOVED after the step issued ops");
      job.rm_sent = false;
      break;
    default:
      error("unknown step result");
  }
  if (job.op_out && result != SR_TIMEOUT) error("step ended with an op outstanding");
  job.op_out = false;
  job.step_open = false;
  if (result != SR_REMOVED) dies_[job.step.die].continue_since = 0;
  job.last_result = result;
  ++job.steps_done;
  if (!policy_auto) return;
  if (result == SR_REMOVED || job.steps_done >= max_steps || chance(25)) {
    finish_job(ctx);
    return;
  }
  bool retry = (result != SR_DONE);
  submit_step(ctx, next_step(ctx, retry));
}

void Env::step_cycle() {
  Vrrm_die_sched* d = dut_;
  drive_config();
  drive_request_side();
  drive_policy_side();
  drive_channel_side();
  d->opq_ready = chance(opq_ready_pct);
  d->clk = 0;
  d->eval();

  // Jobs unit: a request is accepted while first_room is high.
  if (!requests_.empty() && d->first_room) {
    inflight_.push_back({cycle, requests_.front()});
    accept_cycles.push_back(cycle);
    requests_.pop_front();
  }
  if (d->step_valid && d->step_ready) {
    jobs_[step_queue_.front()].step_submitted = true;
    step_queue_.pop_front();
  }
  if (d->rm_valid && d->rm_ready) {
    // A removal of a job with no open step is never answered, or waits for its next step.
    int ctx = rm_queue_.front();
    Job& job = jobs_[ctx];
    rm_log.push_back({cycle, ctx});
    if (!job.live) {
      ++removals_unanswered;
    } else if (!job.step_open) {
      rm_deferred_[ctx] = true;
    } else {
      job.rm_sent = true;
      ++rm_outstanding_[ctx];
      rm_gen_[ctx] = job.gen;
    }
    rm_queue_.pop_front();
  }
  observe_opq();
  observe_sev();
  count_stale += d->cnt_stale_status;
  count_corrupt += d->cnt_corrupt_status;
  count_timeout += d->cnt_op_timeout;
  count_error += d->cnt_op_error;
  count_plane_ops += d->cnt_plane_ops;
  // Group slots come back once closed, and only once.
  if (d->grp_free_valid) {
    int slot = d->grp_free_slot;
    Group& group = groups[slot];
    free_log.push_back({cycle, slot});
    char text[120];
    if (!group.used || !group.closed || group.freed) {
      std::snprintf(text, sizeof(text), "slot %d freed while used %d closed %d freed %d", slot, group.used, group.closed,
                    group.freed);
      error(text);
    } else {
      group.freed = true;
      free_slots_.push_back(slot);
    }
  }

  // Steps that waited on a die out of service may end in OP_TIMEOUT
  for (int ctx = 0; ctx < kContexts; ++ctx)
    if (jobs_[ctx].live && jobs_[ctx].step_open && dies_[jobs_[ctx].step.die].out_of_service) jobs_[ctx].oos_seen = true;

  // Random removals of open steps
  if (rm_pct && chance(rm_pct) && rm_queue_.empty()) {
    int ctx = rand_range(0, kContexts - 1);
    if (jobs_[ctx].live && jobs_[ctx].step_open && !jobs_[ctx].rm_sent) rm_queue_.push_back(ctx);
  }

  d->clk = 1;
  d->eval();
  d->clk = 0;
  d->eval();
  ++cycle;
}

// TEST HELPERS
void report(const char* name, const std::vector<std::string>& errors, bool extra_ok, const std::string& note = "") {
  bool ok = errors.empty() && extra_ok;
  std::printf("%s %s%s%s\n", ok ? "PASS" : "FAIL", name, note.empty() ? "" : ": ", note.c_str());
  for (const auto& text : errors) std::printf("    %s\n", text.c_str());
  if (ok) ++g_stats.passed;
  else ++g_stats.failed;
}

void report(const char* name, Env& env, bool extra_ok, const std::string& note = "") {
  report(name, env.errors, extra_ok, note);
}

std::vector<int> ops_of(const Env& env, int ctx) {
  std::vector<int> types;
  for (const Op& op : env.op_log)
    if (op.ctx == ctx) types.push_back(op.type);
  return types;
}

std::string trace_text(const std::vector<int>& types) {
  std::string text;
  for (int type : types) {
    if (!text.empty()) text += " ";
    text += op_name(type);
  }
  return text;
}

// TESTS

// A first step to an idle die reaches opq three cycles after the result.
void test_latency_idle() {
  Env env(11);
  env.policy_auto = false;
  env.reset();
  std::vector<int> ctxs;
  for (int i = 0; i < 12; ++i) {
    ctxs.push_back(env.start_job(i % kDies, true, i % 4, env.random_offsets(3), 0xF, true));
    env.run(30);
  }
  env.run(100);
  bool ok = env.latencies.size() == 12;
  int worst = 0;
  for (int latency : env.latencies) {
    worst = std::max(worst, latency);
    ok = ok && latency == 3;
  }
  report("latency_idle", env, ok, "result to opq_valid " + std::to_string(worst) + " cycles");
}

// Review row 12: two hits to one idle die with different offsets.
void test_back_to_back_hits() {
  Env env(12);
  env.policy_auto = false;
  env.force_bank = 0;
  env.reset();
  // Warm the die to offsets A
  Offsets a = flat_offsets(5), b = flat_offsets(-9);
  int warm = env.start_job(3, true, 1, a, 0x3);
  env.run_until([&] { return !env.job(warm).step_open; }, 400);
  env.finish_job(warm);
  int first = env.start_job(3, true, 1, a, 0x1);
  int second = env.start_job(3, true, 1, b, 0x2);
  int third = env.start_job(3, true, 1, a, 0x4);
  env.run_until([&] { return env.idle(); }, 2000);
  std::string note = trace_text(ops_of(env, first)) + " | " + trace_text(ops_of(env, second)) + " | " + trace_text(ops_of(env, third));
  bool ok = env.job(first).last_result == SR_DONE && env.job(second).last_result == SR_DONE &&
            env.job(third).last_result == SR_DONE;
  ok = ok && ops_of(env, first).front() == OP_READ && ops_of(env, second).front() == OP_SET &&
       ops_of(env, third).front() == OP_SET;
  report("back_to_back_hits", env, ok, note);
}

// Host queue first, background after cfg_host_burst host grants.
void test_host_burst() {
  Env env(13);
  env.policy_auto = false;
  env.cfg_host_burst = 2;
  env.reset();
  env.held_dies.push_back(0);
  int holder = env.start_job(0, true, 0, flat_offsets(0), 1);
  env.run(20);
  std::vector<int> host, bg;
  for (int i = 0; i < 5; ++i) host.push_back(env.start_job(0, true, 0, flat_offsets(0), 1));
  for (int i = 0; i < 3; ++i) bg.push_back(env.start_job(0, false, 0, flat_offsets(0), 1));
  env.run(40);
  env.release_held(0);
  env.run_until([&] { return env.idle(); }, 3000);

  // Model order: host first, background after the burst while it waits
  std::vector<int> expected;
  size_t h = 0, g = 0;
  int burst = 0;
  while (h < host.size() || g < bg.size()) {
    bool use_bg = g < bg.size() && (h >= host.size() || burst >= env.cfg_host_burst);
    if (use_bg) {
      expected.push_back(bg[g++]);
      burst = 0;
    } else {
      expected.push_back(host[h++]);
      burst = (g < bg.size()) ? burst + 1 : 0;
    }
  }
  std::vector<int> order;
  for (const Op& op : env.op_log)
    if (op.ctx != holder && op.die == 0 && op.ctx < kContexts) {
      bool seen = false;
      for (int ctx : order) seen = seen || ctx == op.ctx;
      if (!seen) order.push_back(op.ctx);
    }
  std::string note;
  for (int ctx : order) note += std::to_string(ctx) + " ";
  report("host_burst", env, order == expected, "order " + note);
}

// Review row 9: unlink from head, middle and tail, and a removal of the owner.
void test_unlink() {
  Env env(14);
  env.policy_auto = false;
  env.reset();
  env.held_dies.push_back(2);
  int owner = env.start_job(2, true, 0, flat_offsets(1), 1);
  env.run(20);
  std::vector<int> queued;
  for (int i = 0; i < 5; ++i) queued.push_back(env.start_job(2, true, 0, flat_offsets(1), 1));
  env.run(20);
  env.remove_job(queued[2]);
  env.run(10);
  env.remove_job(queued[0]);
  env.run(10);
  env.remove_job(queued[4]);
  env.run(10);
  env.remove_job(owner);
  env.run(10);
  // Enqueue behind the new tail
  queued.push_back(env.start_job(2, true, 0, flat_offsets(1), 1));
  queued.push_back(env.start_job(2, true, 0, flat_offsets(1), 1));
  env.run(20);
  env.release_held(2);
  env.run_until([&] { return env.idle(); }, 2000);
  bool ok = env.job(queued[2]).last_result == SR_REMOVED && env.job(queued[0]).last_result == SR_REMOVED &&
            env.job(queued[4]).last_result == SR_REMOVED && env.job(owner).last_result == SR_DONE &&
            env.job(queued[1]).last_result == SR_DONE && env.job(queued[3]).last_result == SR_DONE;
  int not_queued = 0;
  for (auto& event : env.events) not_queued += event.first == owner && event.second == SR_NOT_QUEUED;
  ok = ok && not_queued == 1;
  // Remaining jobs run in queue order
  std::vector<int> order;
  for (const Op& op : env.op_log)
    if (op.ctx != owner && (order.empty() || order.back() != op.ctx)) order.push_back(op.ctx);
  std::vector<int> expected = {queued[1], queued[3], queued[5], queued[6]};
  ok = ok && order == expected;
  report("unlink_head_middle_tail", env, ok);
}

// Review row 6: a SET_OFFSETS times out and its late OK must not satisfy the next one.
void test_set_timeout_late_ok(bool release_first) {
  Env env(15 + release_first);
  env.policy_auto = false;
  env.cfg_op_timeout = 20;
  env.reset();
  int die = 5;
  env.withhold_pct = 100;
  int ctx = env.start_job(die, true, 2, flat_offsets(7), 0x1);
  env.run_until([&] { return !env.op_log.empty(); }, 100);
  env.withhold_pct = 0;
  env.hold_withheld(die);
  env.run_until([&] { return !env.job(ctx).step_open; }, 2000);
  bool ok = env.job(ctx).last_result == SR_TIMEOUT;
  Op first_set = env.op_log.back();
  ok = ok && first_set.type == OP_SET && first_set.ctx == ctx;

  Step step = env.job(ctx).step;
  step.num = 1;
  step.offsets = flat_offsets(-3);
  if (release_first) {
    // Firmware confirms the op was discarded
    env.die_command(die, CMD_RELEASE);
    env.run(4);
  } else {
    // Still out of service: the step ends without an op
    env.submit_step(ctx, step);
    env.run_until([&] { return !env.job(ctx).step_open; }, 200);
    ok = ok && env.job(ctx).last_result == SR_TIMEOUT && env.job(ctx).ops_issued == 0;
    env.deliver_withheld(die);
    env.run(6);
    step.num = 2;
  }
  int stale_before = env.count_stale;
  env.held_dies.push_back(die);
  env.submit_step(ctx, step);
  env.run(30);
  // The next SET is outstanding when the first one's OK shows up again
  Op second_set = env.op_log.back();
  ok = ok && second_set.type == OP_SET && second_set.ctx == ctx && second_set.step == step.num;
  env.send_raw_status(first_set, 0, false);
  env.run(20);
  bool no_read = env.op_log.back().seq == second_set.seq;
  env.release_held(die);
  env.run_until([&] { return !env.job(ctx).step_open; }, 500);
  ok = ok && no_read && env.job(ctx).last_result == SR_DONE && env.count_stale == stale_before + 1;
  report(release_first ? "row6_late_ok_after_release" : "row6_late_ok_out_of_service", env, ok,
         trace_text(ops_of(env, ctx)));
}

// Review row 8: one channel stuck, its dies time out and leave service, others run.
void test_stuck_channel() {
  Env env(21);
  env.cfg_op_timeout = 25;
  env.stuck_channel = 1;
  env.opq_ready_pct = 80;
  env.sev_ready_pct = 80;
  env.reset();
  int started = 0;
  for (int i = 0; i < 4000; ++i) {
    if (env.chance(15)) started += env.start_job(env.rand_range(0, kDies - 1), env.chance(70), env.rand_range(0, 3),
                                                 env.random_offsets(3), env.rand_range(1, 15)) >= 0;
    env.step_cycle();
  }
  env.run_until([&] { return env.idle(); }, 5000);
  // Each stuck die takes exactly one op, which times out
  int stuck_ops[kDies] = {};
  int stuck_dies = 0, extra = 0;
  for (const Op& op : env.op_log)
    if (op.die % kChannels == 1) ++stuck_ops[op.die];
  for (int die = 1; die < kDies; die += kChannels) {
    stuck_dies += stuck_ops[die] > 0;
    extra += stuck_ops[die] > 1;
  }
  int done_other = env.jobs_done;
  int timeouts_stuck = env.count_timeout;
  bool ok = env.idle() && done_other > 200 && extra == 0 && stuck_dies > kDies / kChannels / 2 &&
            timeouts_stuck == stuck_dies;
  // Firmware releases the stuck dies and they run again
  env.stuck_channel = -1;
  for (int die = 1; die < kDies; die += kChannels) env.die_command(die, CMD_RELEASE);
  env.run(10);
  int before = env.jobs_done;
  for (int i = 0; i < 8; ++i) env.start_job(1 + kChannels * (i % (kDies / kChannels)), true, 0, env.random_offsets(3), 1);
  env.run_until([&] { return env.idle(); }, 5000);
  ok = ok && env.jobs_done > before;
  report("row8_stuck_channel", env, ok,
         std::to_string(done_other) + " steps done elsewhere, " + std::to_string(timeouts_stuck) + " op timeouts");
}

// Corrupt and mismatched status, op error
void test_bad_status() {
  Env env(22);
  env.cfg_op_timeout = 20;
  env.corrupt_pct = 5;
  env.stale_pct = 10;
  env.fail_pct = 5;
  env.reset();
  for (int i = 0; i < 6000; ++i) {
    if (env.chance(10)) env.start_job(env.rand_range(0, kDies - 1), env.chance(70), env.rand_range(0, 3), env.random_offsets(3),
                                      env.rand_range(1, 15));
    env.step_cycle();
  }
  env.run_until([&] { return env.idle(); }, 8000);
  bool ok = env.idle() && env.count_stale == env.expect_stale && env.count_corrupt == env.expect_corrupt &&
            env.count_error == env.expect_error && env.count_timeout == env.expect_corrupt;
  char note[200];
  std::snprintf(note, sizeof(note), "stale %d/%d corrupt %d/%d error %d/%d timeout %d", env.count_stale, env.expect_stale,
                env.count_corrupt, env.expect_corrupt, env.count_error, env.expect_error, env.count_timeout);
  report("corrupt_stale_error_status", env, ok, note);
}

// Soft die steps with 1, 2 and 4 codewords
void test_soft() {
  Env env(23);
  env.policy_auto = false;
  env.reset();
  bool ok = true;
  std::string note;
  int masks[3] = {0x4, 0x9, 0xF};
  for (int m = 0; m < 3; ++m) {
    int ctx = env.start_job(4, true, 3, flat_offsets(2), 0xF);
    env.run_until([&] { return !env.job(ctx).step_open; }, 500);
    Step step = env.job(ctx).step;
    step.num = 1;
    step.soft = true;
    step.mask = masks[m];
    step.syn = 0;
    step.senses = 3;
    for (int i = 0; i < 4; ++i) {
      step.slots[i] = (i + m) & 7;
      step.slot_gens[i] = (3 * i + m) & 15;
    }
    size_t log_start = env.op_log.size();
    env.submit_step(ctx, step);
    env.run_until([&] { return !env.job(ctx).step_open; }, 2000);
    int codewords = __builtin_popcount(masks[m]);
    int ops = static_cast<int>(env.op_log.size() - log_start);
    ok = ok && env.job(ctx).last_result == SR_DONE && ops == step.senses * (1 + codewords);
    note += std::to_string(codewords) + " cw: " + std::to_string(ops) + " ops; ";
    env.finish_job(ctx);
  }
  report("soft_step_1_2_4_codewords", env, ok, note);
}

// Die-invalidate during an outstanding SET_OFFSETS
void test_invalidate_during_set() {
  Env env(24);
  env.policy_auto = false;
  env.reset();
  int die = 6;
  env.held_dies.push_back(die);
  int ctx = env.start_job(die, true, 1, flat_offsets(4), 0x3);
  env.run(20);
  bool ok = env.op_log.size() == 1 && env.op_log[0].type == OP_SET;
  env.die_command(die, CMD_INVALIDATE);
  env.run(4);
  env.release_held(die);
  env.run_until([&] { return !env.job(ctx).step_open; }, 400);
  ok = ok && env.job(ctx).last_result == SR_TAINTED;
  Step step = env.job(ctx).step;
  step.num = 1;
  size_t start = env.op_log.size();
  env.submit_step(ctx, step);
  env.run_until([&] { return !env.job(ctx).step_open; }, 400);
  ok = ok && env.job(ctx).last_result == SR_DONE && env.op_log.size() > start && env.op_log[start].type == OP_SET;
  report("invalidate_during_set", env, ok, trace_text(ops_of(env, ctx)));
}

// Firmware and automatic RESTORE
void test_restore() {
  Env env(25);
  env.policy_auto = false;
  env.reset();
  env.die_command(7, CMD_RESTORE);
  env.run(30);
  bool ok = !env.op_log.empty() && env.op_log.back().type == OP_RESTORE && env.op_log.back().die == 7;
  // All levels now known zero: a zero-offset job reads at once
  int ctx = env.start_job(7, true, 0, flat_offsets(0), 1);
  env.run_until([&] { return !env.job(ctx).step_open; }, 400);
  ok = ok && ops_of(env, ctx).front() == OP_READ;
  // Auto restore after a job left non-zero offsets on an idle die
  env.cfg_auto_restore = true;
  int other = env.start_job(8, true, 0, flat_offsets(3), 1);
  env.run_until([&] { return !env.job(other).step_open; }, 400);
  env.run(40);
  ok = ok && env.op_log.back().type == OP_RESTORE && env.op_log.back().die == 8;
  report("restore_firmware_and_auto", env, ok);
}

// A RESTORE belongs to no job and takes the bank that is active when it issues.
void test_restore_active_bank() {
  Env env(31);
  env.policy_auto = false;
  env.force_bank = 1;
  env.reset();
  env.active_bank = 1;
  env.die_command(7, CMD_RESTORE);
  env.run(30);
  const Op* idle_restore = nullptr;
  for (const Op& op : env.op_log)
    if (op.type == OP_RESTORE && op.die == 7) idle_restore = &op;
  bool ok = idle_restore && idle_restore->bank == 1;
  // Asked for while a job of bank 1 holds the die, issued after a commit to bank 0
  env.held_dies.push_back(9);
  int ctx = env.start_job(9, true, 0, flat_offsets(2), 1);
  env.run(20);
  env.die_command(9, CMD_RESTORE);
  env.run(10);
  env.active_bank = 0;
  uint64_t commit_cycle = env.cycle;
  env.release_held(9);
  env.run_until([&] { return !env.job(ctx).step_open; }, 400);
  env.run(40);
  const Op* held_restore = nullptr;
  for (const Op& op : env.op_log)
    if (op.type == OP_RESTORE && op.die == 9) held_restore = &op;
  bool job_bank = true;
  for (const Op& op : env.op_log)
    if (op.ctx == ctx && op.bank != 1) job_bank = false;
  ok = ok && held_restore && held_restore->cycle > commit_cycle && held_restore->bank == 0 && job_bank &&
       env.job(ctx).last_result == SR_DONE;
  char note[120];
  std::snprintf(note, sizeof(note), "idle die bank %d, after the job bank %d", idle_restore ? idle_restore->bank : -1,
                held_restore ? held_restore->bank : -1);
  report("restore_active_bank", env, ok, note);
}

// Other picks wait while the command builder's drain time leaves a first op no room.
// At a drain of 5 cycles a one-beat op may still go and a DATA_OUT may not, at 7
// only first ops go, and at 4 everything goes.
void test_drain_limit() {
  Env env(32);
  env.policy_auto = false;
  env.force_bank = 0;
  env.reset();
  env.cmd_drain = 5;
  int ctx = env.start_job(4, true, 1, flat_offsets(3), 0x3);
  env.run(120);
  std::string held = trace_text(ops_of(env, ctx));
  bool ok = ops_of(env, ctx) == std::vector<int>{OP_SET, OP_READ} && env.job(ctx).step_open;
  env.cmd_drain = 7;
  int other = env.start_job(5, true, 1, flat_offsets(3), 0x1);
  env.run(120);
  std::string blocked = trace_text(ops_of(env, other));
  ok = ok && ops_of(env, other) == std::vector<int>{OP_SET} && ops_of(env, ctx).size() == 2;
  env.cmd_drain = 4;
  env.run_until([&] { return !env.job(ctx).step_open && !env.job(other).step_open; }, 400);
  ok = ok && env.job(ctx).last_result == SR_DONE && env.job(other).last_result == SR_DONE &&
       ops_of(env, ctx) == std::vector<int>{OP_SET, OP_READ, OP_DATA_OUT} &&
       ops_of(env, other) == std::vector<int>{OP_SET, OP_READ, OP_DATA_OUT};
  report("drain_limit", env, ok, "drain 5: " + held + " | drain 7, new job: " + blocked);
}

// Review row 13: first op latency under background traffic
void test_latency_loaded() {
  Env env(26);
  env.soft_pct = 20;
  env.max_steps = 2;
  env.status_min = 4;
  env.status_max = 30;
  env.reset();
  for (int i = 0; i < 6000; ++i) {
    // Background traffic on half the dies, measured first steps on the other half
    if (env.chance(40)) env.start_job(env.rand_range(0, kDies / 2 - 1), env.chance(50), env.rand_range(0, 3),
                                      env.random_offsets(3), env.rand_range(1, 15));
    if (env.chance(10)) {
      int die = kDies / 2 + env.rand_range(0, kDies / 2 - 1);
      if (!env.die_has_open_step(die)) env.start_job(die, true, env.rand_range(0, 3), env.random_offsets(3), 0xF, true);
    }
    env.step_cycle();
  }
  env.run_until([&] { return env.idle(); }, 8000);
  int worst = 0;
  int over = 0;
  long total = 0;
  for (int latency : env.latencies) {
    worst = std::max(worst, latency);
    over += latency > 3;
    total += latency;
  }
  // A second first op picked in the same cycle waits one cycle, inside the budget's spare cycle.
  char note[160];
  std::snprintf(note, sizeof(note), "%zu first ops, worst %d cycles, %d above 3, mean %.2f", env.latencies.size(), worst, over,
                env.latencies.empty() ? 0.0 : static_cast<double>(total) / env.latencies.size());
  report("row13_first_op_latency_loaded", env, env.idle() && env.latencies.size() > 20 && worst <= 4, note);
}

// Bounded priority of first ops over waiting next ops
void test_first_age() {
  Env env(28);
  env.cfg_first_age = 2;
  env.status_min = 2;
  env.status_max = 6;
  env.max_steps = 1;
  env.reset();
  for (int i = 0; i < 8000; ++i) {
    // Continuing steps on the low dies, a stream of first steps on the high ones
    if (env.chance(30)) env.start_job(env.rand_range(0, kDies / 2 - 1), true, env.rand_range(0, 3), env.random_offsets(3), 3);
    for (int tries = 0; tries < 2; ++tries) {
      int die = kDies / 2 + env.rand_range(0, kDies / 2 - 1);
      if (!env.die_has_open_step(die)) env.start_job(die, true, env.rand_range(0, 3), env.random_offsets(3), 1);
    }
    env.step_cycle();
  }
  env.run_until([&] { return env.idle(); }, 8000);
  char note[120];
  std::snprintf(note, sizeof(note), "longest run of first ops past a waiting die %d (bound %d)", env.first_run_max,
                env.cfg_first_age);
  report("first_op_aging_bound", env, env.idle() && env.first_run_max >= 1 && env.first_run_max <= env.cfg_first_age, note);
}

// Sustained first-step rate with every die busy
void test_first_rate() {
  Env env(27);
  env.policy_auto = false;
  env.status_min = 100;
  env.status_max = 150;
  env.cfg_op_timeout = 200;
  env.reset();
  int started = 0;
  for (int i = 0; i < kContexts; ++i)
    started += env.start_job(env.rand_range(0, kDies - 1), true, 0, env.random_offsets(3), 1) >= 0;
  env.run_until([&] { return env.idle(); }, 40000);
  double rate = 0.0;
  if (env.accept_cycles.size() > 1)
    rate = static_cast<double>(env.accept_cycles.size()) /
           static_cast<double>(env.accept_cycles.back() - env.accept_cycles.front() + 1);
  char note[120];
  std::snprintf(note, sizeof(note), "%zu first steps accepted at %.2f per cycle", env.accept_cycles.size(), rate);
  report("first_step_rate", env, env.idle() && started == kContexts && rate > 0.99, note);
}

// Reset under traffic, then a stale status in the first cycle after reset
void test_reset_midway() {
  Env env(29);
  env.cfg_op_timeout = 30;
  env.opq_ready_pct = 80;
  env.soft_pct = 20;
  env.rm_pct = 3;
  env.reset();
  for (int i = 0; i < 3000; ++i) {
    if (env.chance(15)) env.start_job(env.rand_range(0, kDies - 1), env.chance(60), env.rand_range(0, 3),
                                      env.random_offsets(3), env.rand_range(1, 15));
    env.step_cycle();
  }
  int before = env.jobs_done;
  env.reset_midway(5);
  Op old{};
  old.die = 3;
  old.seq = 1;
  old.type = OP_SET;
  env.send_raw_status(old, 0, false);
  int stale_before = env.count_stale;
  env.run(4);
  bool ok = env.count_stale == stale_before + 1;
  env.load_tables();
  for (int i = 0; i < 3000; ++i) {
    if (env.chance(15)) env.start_job(env.rand_range(0, kDies - 1), env.chance(60), env.rand_range(0, 3),
                                      env.random_offsets(3), env.rand_range(1, 15));
    env.step_cycle();
  }
  env.run_until([&] { return env.idle(); }, 8000);
  ok = ok && env.idle() && env.jobs_done > before + 100;
  report("reset_under_traffic", env, ok);
}

// Random traffic with every fault, backpressure and removals
void test_random(uint32_t seed) {
  Env env(seed);
  env.cfg_op_timeout = 30;
  env.cfg_host_burst = 3;
  env.cfg_first_age = 4;
  env.opq_ready_pct = 70;
  env.sev_ready_pct = 70;
  env.fail_pct = 2;
  env.corrupt_pct = 2;
  env.withhold_pct = 2;
  env.stale_pct = 3;
  env.invalidate_pct = 1;
  env.rm_pct = 5;
  env.soft_pct = 25;
  env.reset();
  for (int i = 0; i < 15000; ++i) {
    if (env.chance(12)) env.start_job(env.rand_range(0, kDies - 1), env.chance(60), env.rand_range(0, 3),
                                      env.random_offsets(4), env.rand_range(1, 15));
    if (i % 3000 == 2999) env.die_command(env.rand_range(0, kDies - 1), CMD_RESTORE);
    env.step_cycle();
  }
  env.invalidate_pct = 0;
  env.run_until([&] { return env.idle(); }, 20000);
  char note[320];
  int removed = 0;
  for (const auto& event : env.events) removed += event.second == SR_REMOVED;
  std::snprintf(note, sizeof(note),
                "%d steps done, %zu ops, %zu events, timeouts %d, stale %d/%d corrupt %d/%d error %d/%d, removed %d, "
                "removals after the step ended %d",
                env.jobs_done, env.op_log.size(), env.events.size(), env.count_timeout, env.count_stale, env.expect_stale,
                env.count_corrupt, env.expect_corrupt, env.count_error, env.expect_error, removed, env.removals_unanswered);
  bool ok = env.idle() && env.count_stale == env.expect_stale && env.count_corrupt == env.expect_corrupt &&
            env.count_error == env.expect_error;
  if (!env.idle()) env.errors.push_back("steps still open: " + std::to_string(env.open_steps()));
  report(("random_seed_" + std::to_string(seed)).c_str(), env, ok, note);
}


// A die-invalidate in the cycle the owner's last status releases the die
// taints nothing, so the next job on the die runs its step.
void test_invalidate_at_release() {
  Env env(35);
  env.policy_auto = false;
  env.reset();
  int die = 8;
  int first = env.start_job(die, true, 0, flat_offsets(4), 0x1);
  env.run_until([&] { return !env.op_log.empty() && env.op_log.back().ctx == first && env.op_log.back().type == OP_DATA_OUT; },
                400);
  env.held_dies.push_back(die);
  int second = env.start_job(die, true, 0, flat_offsets(-4), 0x1);
  env.run(20);
  // Status beat in one cycle, its release and the command in the next
  env.release_held(die);
  env.step_cycle();
  env.die_command(die, CMD_INVALIDATE);
  env.run_until([&] { return !env.job(first).step_open && !env.job(second).step_open; }, 600);
  bool ok = env.job(first).last_result == SR_DONE && env.job(second).last_result == SR_DONE &&
            env.job(second).ops_issued > 0;
  report("invalidate_at_release", env, ok, trace_text(ops_of(env, second)));
}

// Removal while the job's next step still sits in the policy's step queue:
// the step is dropped when it arrives and the job is answered REMOVED then.
void test_removal_step_in_policy_queue() {
  Env env(31);
  env.policy_auto = false;
  env.reset();
  int ctx = env.start_job(3, true, 1, flat_offsets(2), 0x3);
  env.run_until([&] { return !env.job(ctx).step_open; }, 400);
  bool ok = env.job(ctx).last_result == SR_DONE;
  Step step = env.job(ctx).step;
  step.num = 1;
  step.offsets = flat_offsets(-5);
  size_t ops_before = env.op_log.size();
  env.hold_steps = true;
  env.submit_step(ctx, step);
  env.remove_job(ctx);
  env.run(40);
  int answers_while_held = 0;
  for (const auto& event : env.event_log) answers_while_held += event.ctx == ctx && event.result == SR_NOT_QUEUED;
  env.hold_steps = false;
  env.run_until([&] { return !env.job(ctx).step_open; }, 400);
  env.run(10);
  ok = ok && answers_while_held == 0 && env.job(ctx).last_result == SR_REMOVED && env.op_log.size() == ops_before;
  report("removal_step_in_policy_queue", env, ok,
         "result " + std::to_string(env.job(ctx).last_result) + ", " +
             std::to_string(env.op_log.size() - ops_before) + " ops after the removal");
}

// Removal while the job's next step waits in the enqueue slot behind a stream of first steps.
void test_removal_step_behind_first_steps() {
  Env env(32);
  env.policy_auto = false;
  env.cfg_first_age = 200;
  env.reset();
  int ctx = env.start_job(2, true, 0, flat_offsets(1), 0x1);
  env.run_until([&] { return !env.job(ctx).step_open; }, 400);
  bool ok = env.job(ctx).last_result == SR_DONE;
  for (int i = 0; i < 48; ++i) env.start_job(3 + i % (kDies - 3), true, 0, flat_offsets(0), 0x1);
  env.run(6);
  Step step = env.job(ctx).step;
  step.num = 1;
  size_t ops_before = env.ops_of_count(ctx);
  env.submit_step(ctx, step);
  env.run(3);
  env.remove_job(ctx);
  bool waiting_at_removal = false;
  for (int i = 0; i < 100 && !env.job(ctx).rm_sent; ++i) {
    env.step_cycle();
    if (env.job(ctx).rm_sent) waiting_at_removal = !env.job(ctx).step_submitted && env.dut()->step_valid;
  }
  env.run_until([&] { return !env.job(ctx).step_open; }, 1000);
  ok = ok && waiting_at_removal && env.job(ctx).last_result == SR_REMOVED && env.ops_of_count(ctx) == ops_before;
  report("removal_step_behind_first_steps", env, ok,
         std::string(waiting_at_removal ? "step waiting" : "step not waiting") + " at the removal, result " +
             std::to_string(env.job(ctx).last_result));
}

// A removal that arrives after the job's step ended leaves a pending bit. It
// is never answered, and the next allocation of the context runs normally.
void test_removal_after_step_end() {
  Env env(33);
  env.policy_auto = false;
  env.reset();
  int ctx = env.start_job(4, true, 2, flat_offsets(3), 0x5);
  env.sev_ready_pct = 0;
  env.run_until([&] { return env.dut()->sev_valid; }, 400);
  env.remove_job(ctx);
  env.run(30);
  env.sev_ready_pct = 100;
  env.run_until([&] { return !env.job(ctx).step_open; }, 400);
  bool ok = env.job(ctx).last_result == SR_DONE;
  env.finish_job(ctx);
  env.run(10);
  int answers = 0;
  for (const auto& event : env.event_log)
    answers += event.ctx == ctx && (event.result == SR_NOT_QUEUED || event.result == SR_REMOVED);
  int again = env.start_job(4, true, 2, flat_offsets(3), 0x5, false, ctx);
  env.run_until([&] { return !env.job(again).step_open; }, 400);
  ok = ok && again == ctx && answers == 0 && env.job(ctx).last_result == SR_DONE && env.job(ctx).ops_issued > 0;
  report("removal_after_step_end", env, ok, std::to_string(answers) + " answers to the late removal");
}

// Step event flags: a step that fails before its DATA_OUT, a job drained from a
// die out of service, and a DATA_OUT deadline kept when the register changes.
void test_step_event_flags() {
  Env env(34);
  env.policy_auto = false;
  env.cfg_op_timeout = 20;
  env.cfg_dec_deadline = 300;
  env.reset();
  auto last_event = [&](int ctx) {
    EventRecord found{-1, -1, -1, false, false, 0};
    for (const auto& event : env.event_log)
      if (event.ctx == ctx) found = event;
    return found;
  };
  // SET_OFFSETS fails: one op out, no DATA_OUT
  env.fail_pct = 100;
  int failed = env.start_job(5, true, 1, flat_offsets(9), 0xF);
  env.run_until([&] { return !env.job(failed).step_open; }, 400);
  env.fail_pct = 0;
  EventRecord a = last_event(failed);
  bool ok = a.result == SR_ERROR && a.issued && !a.data_out;
  // The die stops answering: its job times out with an op out, the next is drained without one
  env.withhold_pct = 100;
  int stuck = env.start_job(6, true, 1, flat_offsets(9), 0xF);
  env.run_until([&] { return !env.op_log.empty() && env.op_log.back().ctx == stuck; }, 400);
  env.withhold_pct = 0;
  env.hold_withheld(6);
  int drained = env.start_job(6, true, 1, flat_offsets(9), 0xF);
  env.run_until([&] { return !env.job(stuck).step_open && !env.job(drained).step_open; }, 2000);
  EventRecord b = last_event(stuck);
  EventRecord c = last_event(drained);
  ok = ok && b.result == SR_TIMEOUT && b.issued && !b.data_out;
  ok = ok && c.result == SR_TIMEOUT && !c.issued && !c.data_out && env.job(drained).ops_issued == 0;
  // A full step: the event reports the DATA_OUT deadline even after the register drops
  int full = env.start_job(7, true, 0, flat_offsets(0), 0x3);
  env.run_until([&] { return !env.op_log.empty() && env.op_log.back().ctx == full && env.op_log.back().type == OP_DATA_OUT; },
                400);
  int sent = env.op_log.back().deadline;
  env.cfg_dec_deadline = 5;
  env.run_until([&] { return !env.job(full).step_open; }, 400);
  EventRecord e = last_event(full);
  ok = ok && e.result == SR_DONE && e.issued && e.data_out && e.deadline == sent;
  char note[160];
  std::snprintf(note, sizeof(note), "SET error %d/%d, timeout %d/%d, drained %d/%d, done %d/%d deadline %d", a.issued,
                a.data_out, b.issued, b.data_out, c.issued, c.data_out, e.issued, e.data_out, e.deadline);
  report("step_event_flags", env, ok, note);
}

// PROTOCOL MODEL CASES

const char* result_name(int result) {
  static const char* names[] = {"DONE", "OP_TIMEOUT", "OP_ERROR", "TAINTED", "REMOVED", "NOT_QUEUED", "?", "?"};
  return result < 0 ? "none" : names[result & 7];
}

std::string format(const char* pattern, ...) {
  char buffer[400];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(buffer, sizeof(buffer), pattern, args);
  va_end(args);
  return buffer;
}

void expect(std::vector<std::string>& errors, bool condition, const std::string& text) {
  if (!condition) errors.push_back(text);
}

void merge_errors(std::vector<std::string>& into, const std::vector<std::string>& from, const std::string& prefix) {
  for (const auto& text : from) into.push_back(prefix + text);
}

// Runs to an absolute cycle, calling each action at the start of its cycle
using Action = std::pair<uint64_t, std::function<void()>>;

void run_with(Env& env, std::vector<Action> actions, uint64_t end) {
  std::stable_sort(actions.begin(), actions.end(), [](const Action& a, const Action& b) { return a.first < b.first; });
  size_t next = 0;
  while (env.cycle < end) {
    while (next < actions.size() && actions[next].first <= env.cycle) actions[next++].second();
    env.step_cycle();
  }
}

std::vector<int> types_since(const Env& env, int ctx, size_t start) {
  std::vector<int> types;
  for (size_t i = start; i < env.op_log.size(); ++i)
    if (env.op_log[i].ctx == ctx) types.push_back(env.op_log[i].type);
  return types;
}

const Op* op_since(const Env& env, int ctx, int type, size_t start) {
  for (size_t i = start; i < env.op_log.size(); ++i)
    if (env.op_log[i].ctx == ctx && env.op_log[i].type == type) return &env.op_log[i];
  return nullptr;
}

const StatusBeat* beat_of(const Env& env, int ctx, int type) {
  const StatusBeat* found = nullptr;
  for (const StatusBeat& beat : env.status_log)
    if (beat.op.ctx == ctx && beat.op.type == type) found = &beat;
  return found;
}

std::vector<EventRecord> events_of(const Env& env, int ctx) {
  std::vector<EventRecord> found;
  for (const EventRecord& event : env.event_log)
    if (event.ctx == ctx) found.push_back(event);
  return found;
}

std::vector<EventRecord> events_since(const Env& env, int ctx, uint64_t cycle) {
  std::vector<EventRecord> found;
  for (const EventRecord& event : env.event_log)
    if (event.ctx == ctx && event.cycle >= cycle) found.push_back(event);
  return found;
}

int count_results(const std::vector<EventRecord>& events, int result) {
  int count = 0;
  for (const EventRecord& event : events) count += event.result == result;
  return count;
}

// Step-end events and REMOVED each complete the job in the policy, so exactly one
// must arrive, and a NOT_QUEUED must come before it.
void expect_one_completion(std::vector<std::string>& errors, const std::vector<EventRecord>& events) {
  int ends = 0;
  for (const EventRecord& event : events) {
    if (event.result == SR_NOT_QUEUED) {
      expect(errors, ends == 0, format("NOT_QUEUED at cycle %llu after the job's completion",
                                       static_cast<unsigned long long>(event.cycle)));
      continue;
    }
    ++ends;
  }
  expect(errors, ends == 1, format("%d completing events, expected exactly one", ends));
}

std::string events_text(const std::vector<EventRecord>& events) {
  std::string text;
  for (const EventRecord& event : events) text += (text.empty() ? "" : "+") + std::string(result_name(event.result));
  return text.empty() ? "none" : text;
}

// One job on the die, run to its step end. Returns the result, -1 if the step did not end.
int run_job(Env& env, int die, int pt, const Offsets& offsets, std::vector<int>* types) {
  size_t start = env.op_log.size();
  int ctx = env.start_job(die, true, pt, offsets, 0x1);
  if (ctx < 0) return -1;
  bool ended = env.run_until([&] { return !env.job(ctx).step_open; }, 2000);
  if (types) *types = types_since(env, ctx, start);
  int result = ended ? env.job(ctx).last_result : -1;
  env.finish_job(ctx);
  return result;
}

// Every level known at the offsets: in bank 0 the four page types cover the 15 levels.
void warm_die(Env& env, int die, const Offsets& offsets) {
  for (int pt = 0; pt < 4; ++pt) {
    int result = run_job(env, die, pt, offsets, nullptr);
    expect(env.errors, result == SR_DONE, format("warm-up of die %d page type %d ended %s", die, pt, result_name(result)));
  }
}

// A job of each page type at offsets the tracker held before must start with SET_OFFSETS.
void expect_all_unknown(Env& env, int die, const std::array<Offsets, 4>& offsets, int skip_pt = -1) {
  for (int pt = 0; pt < 4; ++pt) {
    if (pt == skip_pt) continue;
    std::vector<int> types;
    int result = run_job(env, die, pt, offsets[pt], &types);
    expect(env.errors, result == SR_DONE && !types.empty() && types.front() == OP_SET,
           format("die %d page type %d at its former offsets ran %s and ended %s, expected SET first and DONE", die, pt,
                  trace_text(types).c_str(), result_name(result)));
  }
}

// The same offsets under a new step number must start with SET_OFFSETS and finish.
void expect_reissue_sets(Env& env, int ctx) {
  Step step = env.job(ctx).step;
  step.num = (step.num + 1) & 63;
  size_t start = env.op_log.size();
  env.submit_step(ctx, step);
  env.run_until([&] { return !env.job(ctx).step_open; }, 1000);
  std::vector<int> types = types_since(env, ctx, start);
  expect(env.errors, env.job(ctx).last_result == SR_DONE && !types.empty() && types.front() == OP_SET,
         format("re-issued step ran %s and ended %s, expected SET first and DONE", trace_text(types).c_str(),
                result_name(env.job(ctx).step_open ? -1 : env.job(ctx).last_result)));
}

// Directed case 1: a stuck SET_OFFSETS takes the die out of service, queued and new
// jobs end without an op, and the late OK brings it back with every level unknown.
void test_stuck_set_late_status() {
  Env env(41);
  env.policy_auto = false;
  env.force_bank = 0;
  env.cfg_op_timeout = 20;
  env.reset();
  const int die = 5;
  Offsets warm = flat_offsets(-2), a = flat_offsets(6);
  warm_die(env, die, warm);

  size_t mark = env.op_log.size();
  env.withhold_pct = 100;
  int j0 = env.start_job(die, true, 0, a, 0x1);
  int j1 = env.start_job(die, true, 0, flat_offsets(0), 0x1);
  env.run_until([&] { return !types_since(env, j0, mark).empty(); }, 200);
  env.withhold_pct = 0;
  env.hold_withheld(die);
  size_t after_stuck = env.op_log.size();
  Op stuck = env.op_log.back();
  expect(env.errors, stuck.ctx == j0 && stuck.type == OP_SET, "J0's first op is not SET_OFFSETS");
  env.run_until([&] { return !env.job(j0).step_open && !env.job(j1).step_open; }, 3000);
  expect(env.errors, env.job(j0).last_result == SR_TIMEOUT, "J0 did not end OP_TIMEOUT");
  expect(env.errors, env.job(j1).last_result == SR_TIMEOUT && types_since(env, j1, mark).empty(),
         "J1 did not end OP_TIMEOUT without an op");

  // New job while out of service
  int j2 = env.start_job(die, true, 0, a, 0x1);
  env.run_until([&] { return !env.job(j2).step_open; }, 400);
  expect(env.errors, env.job(j2).last_result == SR_TIMEOUT && types_since(env, j2, mark).empty(),
         "J2 did not end OP_TIMEOUT without an op");
  int ops_to_die = 0;
  for (size_t i = after_stuck; i < env.op_log.size(); ++i) ops_to_die += env.op_log[i].die == die;
  expect(env.errors, ops_to_die == 0, format("%d descriptors to the die while out of service", ops_to_die));
  expect(env.errors, env.count_timeout == 1, format("%d op timeouts counted, expected 1", env.count_timeout));
  env.finish_job(j0);
  env.finish_job(j1);
  env.finish_job(j2);

  // Late OK of the stuck op
  int stale_before = env.count_stale;
  size_t beats = env.status_log.size();
  env.deliver_withheld(die);
  env.run(10);
  bool delivered = env.status_log.size() == beats + 1 && env.status_log.back().op.seq == stuck.seq;
  expect(env.errors, delivered, "late status of the stuck op not sent");
  expect(env.errors, env.count_stale == stale_before, "late status counted as stale");
  expect_all_unknown(env, die, {a, warm, warm, warm});
  report("pm1_stuck_set_late_status", env, true, "J3 and later page types start with SET");
}

// Directed case 2: the channel drops the stuck op and firmware releases the die.
void test_stuck_op_release() {
  Env env(42);
  env.policy_auto = false;
  env.force_bank = 0;
  env.cfg_op_timeout = 20;
  env.reset();
  const int die = 6;
  Offsets warm = flat_offsets(9), a = flat_offsets(-7);
  warm_die(env, die, warm);

  size_t mark = env.op_log.size();
  env.withhold_pct = 100;
  int j0 = env.start_job(die, true, 2, a, 0x1);
  env.run_until([&] { return !types_since(env, j0, mark).empty(); }, 200);
  env.withhold_pct = 0;
  env.hold_withheld(die);
  env.run_until([&] { return !env.job(j0).step_open; }, 3000);
  expect(env.errors, env.job(j0).last_result == SR_TIMEOUT, "J0 did not end OP_TIMEOUT");
  env.finish_job(j0);
  env.run(3 * kUsecPeriod * env.cfg_op_timeout);
  int j1 = env.start_job(die, true, 2, a, 0x1);
  env.run_until([&] { return !env.job(j1).step_open; }, 400);
  expect(env.errors, env.job(j1).last_result == SR_TIMEOUT && types_since(env, j1, mark).empty(),
         "J1 did not end OP_TIMEOUT without an op before the release");
  env.finish_job(j1);

  int stale_before = env.count_stale;
  env.die_command(die, CMD_RELEASE);
  env.run(4);
  expect_all_unknown(env, die, {warm, warm, a, warm});
  expect(env.errors, env.count_stale == stale_before, "stale status after the release");
  report("pm2_stuck_op_release", env, true);
}

// Directed case 3: a corrupt status is dropped, the op times out, and the die
// stays out of service until firmware releases it.
void test_corrupt_status_until_release() {
  Env env(43);
  env.policy_auto = false;
  env.force_bank = 0;
  env.cfg_op_timeout = 20;
  env.reset();
  const int die = 7;
  Offsets warm = flat_offsets(1), a = flat_offsets(12);
  warm_die(env, die, warm);

  size_t mark = env.op_log.size();
  size_t beats = env.status_log.size();
  env.corrupt_pct = 100;
  int j0 = env.start_job(die, true, 1, a, 0x1);
  env.run_until([&] { return !types_since(env, j0, mark).empty(); }, 200);
  env.corrupt_pct = 0;
  env.run_until([&] { return env.status_log.size() > beats; }, 200);
  // The channel never sends this status again.
  env.hold_withheld(die);
  bool corrupt_sent = env.status_log.size() == beats + 1 && env.status_log.back().corrupt &&
                      env.status_log.back().op.type == OP_SET;
  expect(env.errors, corrupt_sent, "no corrupt SET_OFFSETS status sent");
  env.run_until([&] { return !env.job(j0).step_open; }, 3000);
  expect(env.errors, env.job(j0).last_result == SR_TIMEOUT, "J0 did not end OP_TIMEOUT");
  expect(env.errors, env.count_corrupt == 1 && env.count_timeout == 1,
         format("corrupt %d timeouts %d, expected 1 and 1", env.count_corrupt, env.count_timeout));
  env.finish_job(j0);

  env.run(3 * kUsecPeriod * env.cfg_op_timeout);
  int j1 = env.start_job(die, true, 1, a, 0x1);
  env.run_until([&] { return !env.job(j1).step_open; }, 400);
  expect(env.errors, env.job(j1).last_result == SR_TIMEOUT && types_since(env, j1, mark).empty(),
         "J1 did not end OP_TIMEOUT without an op before the release");
  env.finish_job(j1);

  env.die_command(die, CMD_RELEASE);
  env.run(4);
  expect_all_unknown(env, die, {warm, a, warm, warm});
  report("pm3_corrupt_status_until_release", env, true);
}

// Directed case 5: die reset and die-invalidate after the READ's OK status and
// before the DATA_OUT issues. The command builder's drain time holds the DATA_OUT
// until the invalidate is in, then a sweep places the invalidate around the status.
void test_reset_between_read_and_data_out() {
  const int die = 8;
  const Offsets a = flat_offsets(-11);
  std::vector<std::string> errors;
  std::string note;

  // Held DATA_OUT
  {
    Env env(44);
    env.policy_auto = false;
    env.force_bank = 0;
    env.reset();
    expect(env.errors, run_job(env, die, 1, a, nullptr) == SR_DONE, "warm-up step did not finish");
    env.held_dies.push_back(die);
    size_t mark = env.op_log.size();
    int j0 = env.start_job(die, true, 1, a, 0x1);
    env.run_until([&] { return !types_since(env, j0, mark).empty(); }, 200);
    env.cmd_drain = 7;
    env.release_held(die);
    env.run_until([&] { return beat_of(env, j0, OP_READ) != nullptr; }, 200);
    env.run(8);
    expect(env.errors, types_since(env, j0, mark) == std::vector<int>{OP_READ} && env.job(j0).step_open,
           "DATA_OUT not held by the drain time");
    env.die_command(die, CMD_INVALIDATE);
    env.run(4);
    env.cmd_drain = 0;
    env.run_until([&] { return !env.job(j0).step_open; }, 400);
    std::vector<int> types = types_since(env, j0, mark);
    int result = env.job(j0).last_result;
    expect(env.errors, result == SR_TAINTED && types == std::vector<int>{OP_READ},
           format("held DATA_OUT: ran %s, ended %s, expected READ only and TAINTED", trace_text(types).c_str(),
                  result_name(result)));
    expect_reissue_sets(env, j0);
    merge_errors(errors, env.errors, "held: ");
    note = "held: " + trace_text(types) + " " + result_name(result);
  }

  // Invalidate from two cycles before the READ status handshake to three after it
  bool saw_without = false, saw_with = false;
  note += ", sweep:";
  for (int offset = -2; offset <= 3; ++offset) {
    Env env(45);
    env.policy_auto = false;
    env.force_bank = 0;
    env.reset();
    expect(env.errors, run_job(env, die, 1, a, nullptr) == SR_DONE, "warm-up step did not finish");
    env.held_dies.push_back(die);
    size_t mark = env.op_log.size();
    int j0 = env.start_job(die, true, 1, a, 0x1);
    env.run_until([&] { return !types_since(env, j0, mark).empty(); }, 200);
    uint64_t handshake = env.cycle + 16;
    uint64_t invalidate = handshake + offset;
    run_with(env, {{handshake, [&] { env.release_held(die); }}, {invalidate, [&] { env.die_command(die, CMD_INVALIDATE); }}},
             handshake + 8);
    env.run_until([&] { return !env.job(j0).step_open; }, 400);
    const StatusBeat* read_beat = beat_of(env, j0, OP_READ);
    expect(env.errors, read_beat && read_beat->cycle == handshake, "READ status not handshaken in the planned cycle");
    expect(env.errors, env.job(j0).last_result == SR_TAINTED,
           format("ended %s, expected TAINTED", result_name(env.job(j0).last_result)));
    const Op* data_out = op_since(env, j0, OP_DATA_OUT, mark);
    if (data_out) {
      saw_with = true;
      expect(env.errors, data_out->cycle <= invalidate + 1,
             format("DATA_OUT requested in cycle %llu, decided after the invalidate of cycle %llu",
                    static_cast<unsigned long long>(data_out->cycle), static_cast<unsigned long long>(invalidate)));
    } else {
      saw_without = true;
    }
    expect_reissue_sets(env, j0);
    merge_errors(errors, env.errors, format("sweep offset %+d: ", offset));
    note += format(" %+d:%s", offset, data_out ? "READ,DATA_OUT" : "READ");
  }
  expect(errors, saw_without && saw_with, "sweep did not reach both sides of the DATA_OUT issue");
  report("pm5_reset_between_read_and_data_out", errors, true, note);
}

// Directed case 6: the SET_OFFSETS OK returns after the die reset and before its
// die-invalidate. Firmware holds the READ's status until the invalidate is written.
void test_invalidate_order_held_read() {
  Env env(46);
  env.policy_auto = false;
  env.force_bank = 0;
  env.reset();
  const int die = 9;
  const Offsets a = flat_offsets(4);
  size_t mark = env.op_log.size();
  int j0 = env.start_job(die, true, 2, a, 0x3);
  env.run_until([&] { return beat_of(env, j0, OP_SET) != nullptr; }, 200);
  expect(env.errors, beat_of(env, j0, OP_SET) && beat_of(env, j0, OP_SET)->result == 0, "no OK status of the SET_OFFSETS");
  env.die_reset(die);
  env.run(40);
  std::vector<int> before = types_since(env, j0, mark);
  expect(env.errors, before == std::vector<int>{OP_SET, OP_READ},
         "ops before the invalidate: " + trace_text(before) + ", expected SET READ");
  expect(env.errors, beat_of(env, j0, OP_READ) == nullptr, "READ status sent before the die-invalidate");
  uint64_t invalidate = env.cycle;
  env.die_command(die, CMD_INVALIDATE);
  env.run_until([&] { return !env.job(j0).step_open; }, 400);
  const StatusBeat* read_beat = beat_of(env, j0, OP_READ);
  expect(env.errors, read_beat && read_beat->cycle >= invalidate, "READ status not after the die-invalidate");
  std::vector<int> types = types_since(env, j0, mark);
  int result = env.job(j0).last_result;
  expect(env.errors, result == SR_TAINTED && types == std::vector<int>{OP_SET, OP_READ},
         format("ran %s, ended %s, expected SET READ and TAINTED", trace_text(types).c_str(), result_name(result)));
  expect_reissue_sets(env, j0);
  report("pm6_invalidate_order_held_read", env, true, trace_text(types) + " " + result_name(result));
}

// Directed case 7: the op status handshake against the sweep that finds the op
// expired, from two cycles before to two after. The sweep cycle is taken from a
// run in which the status never comes.
void test_status_against_sweep(bool failure) {
  const int die = 3;
  const uint32_t seed = failure ? 48 : 47;
  struct Run {
    std::vector<std::string> errors;
    int result = -1;
    uint64_t sweep = 0;
  };
  auto run = [&](bool deliver, uint64_t handshake) {
    Run out;
    Env env(seed);
    env.policy_auto = false;
    env.force_bank = 0;
    env.cfg_op_timeout = 12;
    env.reset();
    env.held_dies.push_back(die);
    env.fail_pct = failure ? 100 : 0;
    size_t mark = env.op_log.size();
    int j0 = env.start_job(die, true, 1, flat_offsets(3), 0x1);
    env.run_until([&] { return !types_since(env, j0, mark).empty(); }, 200);
    env.fail_pct = 0;
    env.accept_timeout(j0);
    for (int i = 0; i < 2000 && env.job(j0).step_open; ++i) {
      if (deliver && env.cycle == handshake) env.release_held(die);
      int timeouts = env.count_timeout;
      env.step_cycle();
      // The counter pulse follows the sweep cycle by one.
      if (env.count_timeout > timeouts && !out.sweep) out.sweep = env.cycle - 2;
      if (!deliver && out.sweep) return out;
    }
    env.run(30);
    std::vector<EventRecord> events = events_of(env, j0);
    out.result = events.empty() ? -1 : events.front().result;
    const StatusBeat* beat = beat_of(env, j0, env.op_log[mark].type);
    expect(out.errors, beat && beat->cycle == handshake, "status not handshaken in the planned cycle");
    expect(out.errors, events.size() == 1, format("%zu step events, expected one: %s", events.size(), events_text(events).c_str()));
    expect(out.errors, env.count_stale == 0, "status counted as stale");
    if (out.result == SR_TIMEOUT) {
      expect(out.errors, env.count_timeout == 1 && env.count_error == 0,
             format("timeouts %d errors %d after OP_TIMEOUT", env.count_timeout, env.count_error));
    } else {
      int wanted = failure ? SR_ERROR : SR_DONE;
      expect(out.errors, out.result == wanted && env.count_timeout == 0,
             format("ended %s with %d timeouts, expected %s or OP_TIMEOUT", result_name(out.result), env.count_timeout,
                    result_name(wanted)));
    }
    // Back in service: the next job runs its ops
    env.finish_job(j0);
    std::vector<int> types;
    int next = run_job(env, die, 1, flat_offsets(-5), &types);
    expect(out.errors, next == SR_DONE && !types.empty(),
           format("next job ran %s and ended %s, expected ops and DONE", trace_text(types).c_str(), result_name(next)));
    merge_errors(out.errors, env.errors, "");
    return out;
  };

  std::vector<std::string> errors;
  Run calibration = run(false, 0);
  expect(errors, calibration.sweep != 0, "the op never timed out without its status");
  std::string note = format("sweep in cycle %llu:", static_cast<unsigned long long>(calibration.sweep));
  bool saw_status = false, saw_timeout = false;
  for (int offset = -2; offset <= 2 && calibration.sweep; ++offset) {
    Run out = run(true, calibration.sweep + offset);
    saw_timeout = saw_timeout || out.result == SR_TIMEOUT;
    saw_status = saw_status || (out.result >= 0 && out.result != SR_TIMEOUT);
    merge_errors(errors, out.errors, format("handshake %+d: ", offset));
    note += format(" %+d:%s", offset, result_name(out.result));
  }
  expect(errors, saw_status && saw_timeout, "sweep did not reach both outcomes");
  report(failure ? "pm7_error_status_against_sweep" : "pm7_ok_status_against_sweep", errors, true, note);
}

// Release against the timeout: firmware writes DIE_CMD release from two cycles before
// the sweep that times the stuck op out to two after. A release that meets the die
// in service, in the sweep's own cycle too, is dropped and the die stays out of
// service. One written after the sweep brings it back.
void test_release_against_sweep() {
  const int die = 9 % kDies;
  struct Run {
    std::vector<std::string> errors;
    bool back = false;
    bool ran = false;
    uint64_t sweep = 0;
  };
  auto run = [&](bool release, uint64_t command) {
    Run out;
    Env env(57);
    env.policy_auto = false;
    env.force_bank = 0;
    env.cfg_op_timeout = 12;
    env.reset();
    size_t mark = env.op_log.size();
    env.withhold_pct = 100;
    int j0 = env.start_job(die, true, 1, flat_offsets(3), 0x1);
    env.run_until([&] { return !types_since(env, j0, mark).empty(); }, 200);
    env.withhold_pct = 0;
    env.hold_withheld(die);
    for (int i = 0; i < 2000 && env.job(j0).step_open; ++i) {
      if (release && env.cycle == command) env.die_command_raw(die, CMD_RELEASE);
      int timeouts = env.count_timeout;
      env.step_cycle();
      if (env.count_timeout > timeouts && !out.sweep) out.sweep = env.cycle - 2;
      if (!release && out.sweep) return out;
    }
    env.run(10);
    expect(out.errors, env.job(j0).last_result == SR_TIMEOUT && env.count_timeout == 1,
           format("J0 ended %s with %d timeouts, expected OP_TIMEOUT and one", result_name(env.job(j0).last_result),
                  env.count_timeout));
    env.finish_job(j0);

    // The next job shows whether the die came back. The model takes the release
    // only where the specification applies it.
    out.back = release && command > out.sweep;
    if (out.back) env.model_release(die);
    size_t after = env.op_log.size();
    int j1 = env.start_job(die, true, 1, flat_offsets(-5), 0x1);
    env.run_until([&] { return !env.job(j1).step_open; }, 2000);
    std::vector<int> types = types_since(env, j1, after);
    int result = env.job(j1).step_open ? -1 : env.job(j1).last_result;
    out.ran = !types.empty();
    if (out.back) {
      expect(out.errors, result == SR_DONE && !types.empty(),
             format("J1 ran %s and ended %s, expected ops and DONE", trace_text(types).c_str(), result_name(result)));
    } else {
      expect(out.errors, result == SR_TIMEOUT && types.empty(),
             format("J1 ran %s and ended %s, expected OP_TIMEOUT without an op", trace_text(types).c_str(),
                    result_name(result)));
    }
    env.finish_job(j1);

    // A release of the die out of service always brings it back.
    if (!out.back) {
      env.die_command(die, CMD_RELEASE);
      env.run(4);
      std::vector<int> later;
      int next = run_job(env, die, 1, flat_offsets(-5), &later);
      expect(out.errors, next == SR_DONE && !later.empty(),
             format("job after the second release ran %s and ended %s, expected ops and DONE", trace_text(later).c_str(),
                    result_name(next)));
    }
    expect(out.errors, env.count_stale == 0, format("%d stale statuses", env.count_stale));
    merge_errors(out.errors, env.errors, "");
    return out;
  };

  std::vector<std::string> errors;
  Run calibration = run(false, 0);
  expect(errors, calibration.sweep != 0, "the op never timed out");
  std::string note = format("sweep in cycle %llu:", static_cast<unsigned long long>(calibration.sweep));
  for (int offset = -2; offset <= 2 && calibration.sweep; ++offset) {
    Run out = run(true, calibration.sweep + offset);
    expect(out.errors, out.sweep == calibration.sweep,
           format("sweep moved to cycle %llu", static_cast<unsigned long long>(out.sweep)));
    merge_errors(errors, out.errors, format("release %+d: ", offset));
    note += format(" %+d:%s", offset, out.ran ? "released" : "dropped");
  }
  report("release_against_sweep", errors, true, note);
}

// A release of a die in service is dropped: the outstanding op keeps its record, so
// its status ends the step and is not counted as stale.
void test_release_in_service() {
  Env env(58);
  env.policy_auto = false;
  env.force_bank = 0;
  env.cfg_op_timeout = 200;
  env.reset();
  const int die = 10 % kDies;
  size_t mark = env.op_log.size();
  env.held_dies.push_back(die);
  int j0 = env.start_job(die, true, 2, flat_offsets(8), 0x1);
  env.run_until([&] { return !types_since(env, j0, mark).empty(); }, 200);
  env.run(20);
  expect(env.errors, types_since(env, j0, mark).size() == 1 && env.job(j0).step_open,
         "J0's first op not outstanding");
  env.die_command_raw(die, CMD_RELEASE);
  env.run(4);
  env.release_held(die);
  env.run_until([&] { return !env.job(j0).step_open; }, 2000);
  std::vector<int> types = types_since(env, j0, mark);
  int result = env.job(j0).step_open ? -1 : env.job(j0).last_result;
  expect(env.errors, result == SR_DONE && env.count_stale == 0 && env.count_timeout == 0,
         format("J0 ran %s and ended %s with %d stale statuses and %d timeouts, expected DONE and none",
                trace_text(types).c_str(), result_name(result), env.count_stale, env.count_timeout));
  report("release_in_service", env, true, trace_text(types));
}

// Sweep outcome of a removal: REMOVED alone before the critical cycle, the step's
// own end from it on, either one at the critical cycle itself.
void expect_removal_side(std::vector<std::string>& errors, int offset, const std::string& text, const char* late) {
  bool removed = text == "REMOVED";
  if (offset < -1) expect(errors, removed, format("got %s, expected REMOVED", text.c_str()));
  if (offset >= 0) expect(errors, !removed, format("got %s, expected %s", text.c_str(), late));
}

// Directed case 8: removal of a first step around its pick, which per the first-op
// path falls in the cycle after the lookup result. The removal stage acts in the
// cycle after the handshake, so a handshake one cycle before the pick meets the
// pick itself. The context is either new or comes from a step on the same die.
void test_removal_in_pick_cycle() {
  const int die = 6;
  struct Run {
    std::vector<std::string> errors;
    std::string text;
    uint64_t result_cycle = 0;
    uint64_t first_op = 0;
  };
  auto run = [&](bool reused, bool remove, uint64_t removal) {
    Run out;
    Env env(49);
    env.policy_auto = false;
    env.force_bank = 0;
    env.reset();
    int previous = -1;
    if (reused) {
      previous = env.start_job(die, true, 0, flat_offsets(2), 0x1);
      env.run_until([&] { return !env.job(previous).step_open; }, 400);
      env.finish_job(previous);
    }
    env.run(5);
    size_t mark = env.op_log.size();
    uint64_t start = env.cycle;
    int j0 = env.start_job(die, true, 0, flat_offsets(2), 0x1, false, previous);
    std::vector<Action> actions;
    if (remove) actions.push_back({removal, [&] { env.remove_job(j0); }});
    run_with(env, actions, env.cycle + 30);
    env.run_until([&] { return !env.job(j0).step_open; }, 400);
    env.run(20);
    out.result_cycle = env.job(j0).result_cycle;
    out.first_op = env.op_log.size() > mark ? env.op_log[mark].cycle : 0;
    std::vector<EventRecord> events = events_since(env, j0, start);
    out.text = events_text(events);
    if (remove) {
      expect(out.errors, !env.rm_log.empty() && env.rm_log.front().first == removal, "removal not taken in the planned cycle");
      expect_one_completion(out.errors, events);
      if (count_results(events, SR_REMOVED)) {
        expect(out.errors, events.size() == 1 && env.op_log.size() == mark, "REMOVED with ops or other events");
      } else {
        expect(out.errors, count_results(events, SR_NOT_QUEUED) == 1 && count_results(events, SR_DONE) == 1,
               "expected NOT_QUEUED and DONE, got " + out.text);
      }
    }
    merge_errors(out.errors, env.errors, "");
    return out;
  };

  std::vector<std::string> errors;
  std::string note;
  for (int reused = 0; reused < 2; ++reused) {
    Run calibration = run(reused, false, 0);
    uint64_t pick = calibration.result_cycle + 1;
    expect(errors, calibration.first_op == calibration.result_cycle + 3, "first op not three cycles after the result");
    note += reused ? "; context from the same die:" : "new context:";
    for (int offset = -2; offset <= 2; ++offset) {
      Run out = run(reused, true, pick + offset);
      expect_removal_side(out.errors, offset, out.text, "NOT_QUEUED and the step's DONE");
      merge_errors(errors, out.errors, format("%s, removal %+d: ", reused ? "reused" : "new", offset));
      note += format(" %+d:%s", offset, out.text.c_str());
    }
  }
  report("pm8_removal_in_pick_cycle", errors, true, note);
}

// Directed case 9: removal of a job on a die out of service, around the pick that
// flushes it with OP_TIMEOUT. The context is new or the one of the timed-out job.
void test_removal_in_flush_cycle() {
  const int die = 7;
  struct Run {
    std::vector<std::string> errors;
    std::string text;
    uint64_t result_cycle = 0;
  };
  auto run = [&](bool reused, bool remove, uint64_t removal) {
    Run out;
    Env env(50);
    env.policy_auto = false;
    env.force_bank = 0;
    env.cfg_op_timeout = 12;
    env.reset();
    env.withhold_pct = 100;
    int j0 = env.start_job(die, true, 0, flat_offsets(1), 0x1);
    env.run_until([&] { return !env.op_log.empty(); }, 200);
    env.withhold_pct = 0;
    env.hold_withheld(die);
    env.run_until([&] { return !env.job(j0).step_open; }, 2000);
    expect(out.errors, env.job(j0).last_result == SR_TIMEOUT, "J0 did not time out");
    env.finish_job(j0);
    env.run(10);
    size_t ops = env.op_log.size();
    uint64_t start = env.cycle;
    int j1 = env.start_job(die, true, 0, flat_offsets(1), 0x1, false, reused ? j0 : -1);
    std::vector<Action> actions;
    if (remove) actions.push_back({removal, [&] { env.remove_job(j1); }});
    run_with(env, actions, env.cycle + 30);
    env.run_until([&] { return !env.job(j1).step_open; }, 400);
    env.run(20);
    out.result_cycle = env.job(j1).result_cycle;
    std::vector<EventRecord> events = events_since(env, j1, start);
    out.text = events_text(events);
    expect(out.errors, env.op_log.size() == ops, "op issued to the die out of service");
    if (remove) {
      expect(out.errors, !env.rm_log.empty() && env.rm_log.front().first == removal, "removal not taken in the planned cycle");
      expect_one_completion(out.errors, events);
      if (count_results(events, SR_REMOVED)) {
        expect(out.errors, events.size() == 1, "REMOVED with other events: " + out.text);
      } else {
        expect(out.errors, count_results(events, SR_TIMEOUT) == 1, "expected one OP_TIMEOUT, got " + out.text);
      }
    }
    merge_errors(out.errors, env.errors, "");
    return out;
  };

  std::vector<std::string> errors;
  std::string note;
  for (int reused = 0; reused < 2; ++reused) {
    Run calibration = run(reused, false, 0);
    expect(errors, calibration.text == "OP_TIMEOUT", "flushed job ended " + calibration.text);
    uint64_t pick = calibration.result_cycle + 1;
    note += reused ? "; context of the timed-out job:" : "new context:";
    for (int offset = -2; offset <= 2; ++offset) {
      Run out = run(reused, true, pick + offset);
      expect_removal_side(out.errors, offset, out.text, "OP_TIMEOUT and no REMOVED");
      merge_errors(errors, out.errors, format("%s, removal %+d: ", reused ? "reused" : "new", offset));
      note += format(" %+d:%s", offset, out.text.c_str());
    }
  }
  report("pm9_removal_in_flush_cycle", errors, true, note);
}

// Directed case 10: die-invalidate around the intake of a SET_OFFSETS OK, the
// intake itself being the cycle after the handshake.
void test_invalidate_in_intake_cycle() {
  const int die = 10;
  const Offsets a = flat_offsets(-3), b = flat_offsets(5);
  std::vector<std::string> errors;
  std::string note = "invalidate against the handshake:";
  for (int offset = -2; offset <= 2; ++offset) {
    Env env(51);
    env.policy_auto = false;
    env.force_bank = 0;
    env.reset();
    warm_die(env, die, a);
    env.held_dies.push_back(die);
    size_t mark = env.op_log.size();
    int j0 = env.start_job(die, true, 2, b, 0x3);
    env.run_until([&] { return !types_since(env, j0, mark).empty(); }, 200);
    uint64_t handshake = env.cycle + 16;
    run_with(env,
             {{handshake, [&] { env.release_held(die); }},
              {handshake + offset, [&] { env.die_command(die, CMD_INVALIDATE); }}},
             handshake + 8);
    env.run_until([&] { return !env.job(j0).step_open; }, 400);
    const StatusBeat* set_beat = beat_of(env, j0, OP_SET);
    expect(env.errors, set_beat && set_beat->cycle == handshake && set_beat->result == 0,
           "SET_OFFSETS OK not handshaken in the planned cycle");
    std::vector<int> types = types_since(env, j0, mark);
    expect(env.errors, env.job(j0).last_result == SR_TAINTED,
           format("ran %s, ended %s, expected TAINTED", trace_text(types).c_str(), result_name(env.job(j0).last_result)));
    note += format(" %+d:%s", offset, result_name(env.job(j0).last_result));
    expect_reissue_sets(env, j0);
    expect_all_unknown(env, die, {a, a, b, a}, 2);
    merge_errors(errors, env.errors, format("invalidate %+d: ", offset));
  }
  report("pm10_invalidate_in_intake_cycle", errors, true, note);
}

// Directed case 11: die-invalidate around the tracker compare of a READ whose
// level is known and equal. The compare is two cycles after the lookup result.
void test_invalidate_in_compare_cycle() {
  const int die = 11;
  const Offsets a = flat_offsets(7);
  struct Run {
    std::vector<std::string> errors;
    int first = -1;
    int result = -1;
    uint64_t result_cycle = 0;
    uint64_t first_cycle = 0;
  };
  auto run = [&](bool invalidate, uint64_t when) {
    Run out;
    Env env(52);
    env.policy_auto = false;
    env.force_bank = 0;
    env.reset();
    expect(env.errors, run_job(env, die, 3, a, nullptr) == SR_DONE, "warm-up step did not finish");
    env.run(4);
    size_t mark = env.op_log.size();
    int j0 = env.start_job(die, true, 3, a, 0x1);
    std::vector<Action> actions;
    if (invalidate) actions.push_back({when, [&] { env.die_command(die, CMD_INVALIDATE); }});
    run_with(env, actions, env.cycle + 20);
    env.run_until([&] { return !env.job(j0).step_open; }, 400);
    out.result_cycle = env.job(j0).result_cycle;
    out.result = env.job(j0).last_result;
    if (env.op_log.size() > mark) {
      out.first = env.op_log[mark].type;
      out.first_cycle = env.op_log[mark].cycle;
    }
    if (invalidate && out.result == SR_TAINTED) expect_reissue_sets(env, j0);
    merge_errors(out.errors, env.errors, "");
    return out;
  };

  std::vector<std::string> errors;
  Run calibration = run(false, 0);
  expect(errors, calibration.first == OP_READ && calibration.first_cycle == calibration.result_cycle + 3,
         "the known level did not give a READ three cycles after the result");
  uint64_t compare = calibration.result_cycle + 2;
  std::string note = "invalidate against the compare:";
  for (int offset = -2; offset <= 2; ++offset) {
    Run out = run(true, compare + offset);
    // Before the compare the level is already unknown. In the compare cycle the
    // bypass turns the READ into a SET_OFFSETS. After it the READ has gone out.
    int wanted_first = offset <= 0 ? OP_SET : OP_READ;
    expect(out.errors, out.first == wanted_first,
           format("first op %s, expected %s", out.first < 0 ? "none" : op_name(out.first), op_name(wanted_first)));
    if (offset >= 0) {
      expect(out.errors, out.result == SR_TAINTED, format("ended %s, expected TAINTED", result_name(out.result)));
    } else {
      expect(out.errors, out.result == SR_DONE || out.result == SR_TAINTED,
             format("ended %s, expected DONE or TAINTED", result_name(out.result)));
    }
    merge_errors(errors, out.errors, format("invalidate %+d: ", offset));
    note += format(" %+d:%s,%s", offset, out.first < 0 ? "none" : op_name(out.first), result_name(out.result));
  }
  report("pm11_invalidate_in_compare_cycle", errors, true, note);
}

// Directed case 12: removal around the last DATA_OUT status of the step.
void test_removal_after_last_status() {
  const int die = 12 % kDies;
  std::vector<std::string> errors;
  std::string note = "removal against the handshake:";
  for (int offset = -2; offset <= 2; ++offset) {
    Env env(53);
    env.policy_auto = false;
    env.force_bank = 0;
    env.reset();
    size_t mark = env.op_log.size();
    int j0 = env.start_job(die, true, 0, flat_offsets(1), 0x1);
    env.run_until([&] { return beat_of(env, j0, OP_READ) != nullptr; }, 400);
    env.held_dies.push_back(die);
    env.run_until([&] { return op_since(env, j0, OP_DATA_OUT, mark) != nullptr; }, 400);
    uint64_t handshake = env.cycle + 16;
    run_with(env, {{handshake, [&] { env.release_held(die); }}, {handshake + offset, [&] { env.remove_job(j0); }}},
             handshake + 8);
    env.run_until([&] { return !env.job(j0).step_open; }, 400);
    env.run(20);
    const StatusBeat* beat = beat_of(env, j0, OP_DATA_OUT);
    expect(env.errors, beat && beat->cycle == handshake, "DATA_OUT status not handshaken in the planned cycle");
    expect(env.errors, !env.rm_log.empty() && env.rm_log.front().first == handshake + offset,
           "removal not taken in the planned cycle");
    std::vector<EventRecord> events = events_of(env, j0);
    expect_one_completion(env.errors, events);
    expect(env.errors, count_results(events, SR_DONE) == 1 && count_results(events, SR_REMOVED) == 0,
           "expected DONE and no REMOVED, got " + events_text(events));
    note += format(" %+d:%s", offset, events_text(events).c_str());
    // The next allocation of the context is not touched by the removal.
    env.finish_job(j0);
    env.run(10);
    size_t again_mark = env.op_log.size();
    int again = env.start_job(die, true, 0, flat_offsets(1), 0x1, false, j0);
    env.run_until([&] { return again >= 0 && !env.job(again).step_open; }, 400);
    expect(env.errors, again == j0 && env.job(j0).last_result == SR_DONE && !types_since(env, j0, again_mark).empty(),
           "next allocation of the context did not run");
    merge_errors(errors, env.errors, format("removal %+d: ", offset));
  }
  report("pm12_removal_after_last_status", errors, true, note);
}

// Directed case 13: die reset and die-invalidate while the READ waits for opq_ready.
void test_invalidate_in_opq_hold() {
  Env env(54);
  env.policy_auto = false;
  env.force_bank = 0;
  env.reset();
  const int die = 13 % kDies;
  const Offsets a = flat_offsets(-6);
  expect(env.errors, run_job(env, die, 1, a, nullptr) == SR_DONE, "warm-up step did not finish");
  env.opq_ready_pct = 0;
  size_t mark = env.op_log.size();
  int j0 = env.start_job(die, true, 1, a, 0x1);
  env.run(12);
  Vrrm_die_sched* d = env.dut();
  expect(env.errors, d->opq_valid && d->opq_type == OP_READ && static_cast<int>(d->opq_ctx) == j0,
         "J0's READ not held in the op request register");
  env.die_command(die, CMD_INVALIDATE);
  env.run(6);
  env.opq_ready_pct = 100;
  env.run_until([&] { return !env.job(j0).step_open; }, 400);
  std::vector<int> types = types_since(env, j0, mark);
  int result = env.job(j0).last_result;
  expect(env.errors, result == SR_TAINTED && types == std::vector<int>{OP_READ},
         format("ran %s, ended %s, expected READ and TAINTED", trace_text(types).c_str(), result_name(result)));
  expect_reissue_sets(env, j0);
  report("pm13_invalidate_in_opq_hold", env, true, trace_text(types) + " " + result_name(result));
}

// Directed case 14: automatic RESTORE against a new job, with the job's lookup
// result swept around the cycle in which the die goes idle.
void test_auto_restore_against_request() {
  const int die = 14 % kDies;
  const Offsets a = flat_offsets(4);
  std::vector<std::string> errors;
  std::string note = "result against the last status:";
  bool saw_restore_first = false, saw_job_first = false;
  for (int offset = -2; offset <= 3; ++offset) {
    Env env(55);
    env.policy_auto = false;
    env.force_bank = 0;
    env.cfg_auto_restore = true;
    env.reset();
    size_t mark = env.op_log.size();
    int j0 = env.start_job(die, true, 0, a, 0x1);
    env.run_until([&] { return beat_of(env, j0, OP_READ) != nullptr; }, 400);
    env.held_dies.push_back(die);
    env.run_until([&] { return op_since(env, j0, OP_DATA_OUT, mark) != nullptr; }, 400);
    uint64_t handshake = env.cycle + 16;
    int j1 = -1;
    run_with(env,
             {{handshake, [&] { env.release_held(die); }},
              {handshake + offset - 3, [&] { j1 = env.start_job(die, true, 0, a, 0x1); }}},
             handshake + 12);
    env.run_until([&] { return !env.job(j0).step_open && !env.job(j1).step_open; }, 600);
    env.run(40);
    expect(env.errors, env.job(j1).result_cycle == handshake + offset, "J1's result not in the planned cycle");
    expect(env.errors, env.job(j0).last_result == SR_DONE && env.job(j1).last_result == SR_DONE,
           format("J0 ended %s and J1 %s, expected DONE", result_name(env.job(j0).last_result),
                  result_name(env.job(j1).last_result)));

    // Order on the die after J0's DATA_OUT
    size_t first_j1 = 0, last_j1 = 0, restore = 0;
    bool any_j1 = false, any_restore = false;
    for (size_t i = mark; i < env.op_log.size(); ++i) {
      const Op& op = env.op_log[i];
      if (op.ctx == j1) {
        if (!any_j1) first_j1 = i;
        last_j1 = i;
        any_j1 = true;
      } else if (op.type == OP_RESTORE && !any_restore) {
        restore = i;
        any_restore = true;
      }
    }
    expect(env.errors, any_j1, "J1 issued no op");
    bool restore_first = any_restore && any_j1 && restore < first_j1;
    if (any_j1) {
      int wanted = restore_first ? OP_SET : OP_READ;
      expect(env.errors, env.op_log[first_j1].type == wanted,
             format("J1 starts with %s, expected %s", op_name(env.op_log[first_j1].type), op_name(wanted)));
      for (size_t i = first_j1; i <= last_j1; ++i)
        expect(env.errors, env.op_log[i].ctx == j1, format("%s inside J1's step", op_name(env.op_log[i].type)));
    }
    saw_restore_first = saw_restore_first || restore_first;
    saw_job_first = saw_job_first || (any_j1 && !restore_first);
    note += format(" %+d:%s", offset, restore_first ? "RESTORE,J1" : "J1");
    merge_errors(errors, env.errors, format("result %+d: ", offset));
  }
  expect(errors, saw_restore_first && saw_job_first, "sweep did not reach both orders");
  report("pm14_auto_restore_against_request", errors, true, note);
}

// Directed case 15: reset with J0's READ outstanding and J1 queued.
void test_reset_mid_step() {
  Env env(56);
  env.policy_auto = false;
  env.force_bank = 0;
  env.reset();
  const int die = 15 % kDies;
  const Offsets a = flat_offsets(3);
  warm_die(env, die, a);
  env.held_dies.push_back(die);
  size_t mark = env.op_log.size();
  int j0 = env.start_job(die, true, 0, a, 0x1);
  int j1 = env.start_job(die, true, 1, a, 0x1);
  env.run_until([&] { return !types_since(env, j0, mark).empty(); }, 200);
  env.run(10);
  expect(env.errors, types_since(env, j0, mark) == std::vector<int>{OP_READ} && types_since(env, j1, mark).empty() &&
                         env.job(j0).step_open && env.job(j1).step_open,
         "J0's READ not outstanding with J1 queued");
  size_t events = env.event_log.size();
  env.reset_midway(5);
  env.release_held(die);
  env.load_tables();
  env.run(60);
  expect(env.errors, env.event_log.size() == events, "step event after reset");
  size_t after = env.op_log.size();
  expect_all_unknown(env, die, {a, a, a, a});
  expect(env.errors, env.op_log.size() > after && env.op_log[after].type == OP_SET, "first op after reset is not SET_OFFSETS");
  report("pm15_reset_mid_step", env, true);
}

// Removal of jobs that hold their die with an op outstanding, under contexts
// other than 0 and, at full size, above 127. Each removal must be answered
// NOT_QUEUED while the op is out, and the step must then end with its own DONE,
// exactly once each.
void test_removal_of_owners() {
  Env env(57);
  env.policy_auto = false;
  env.force_bank = 0;
  env.reset();
  std::vector<int> contexts;
  for (int ctx : {1, 45, 127, 128, 200, 255, kContexts - 1})
    if (ctx < kContexts && std::find(contexts.begin(), contexts.end(), ctx) == contexts.end()) contexts.push_back(ctx);

  // One owner per die, its status held
  std::vector<int> dies;
  for (size_t i = 0; i < contexts.size(); ++i) {
    int die = static_cast<int>(i + 1) % kDies;
    dies.push_back(die);
    env.held_dies.push_back(die);
    int ctx = env.start_job(die, true, static_cast<int>(i % 4), flat_offsets(static_cast<int>(i) - 3), 0x1, false,
                            contexts[i]);
    expect(env.errors, ctx == contexts[i], format("context %d not allocated", contexts[i]));
  }
  bool all_out = env.run_until(
      [&] {
        for (int ctx : contexts)
          if (!env.job(ctx).op_out) return false;
        return true;
      },
      400);
  expect(env.errors, all_out, "not every job has an op outstanding");

  // Removals while every op is out
  uint64_t start = env.cycle;
  for (int ctx : contexts) env.remove_job(ctx);
  env.run_until([&] { return env.rm_log.size() == contexts.size(); }, 200);
  env.run(30);
  for (int ctx : contexts) {
    std::vector<EventRecord> events = events_since(env, ctx, start);
    expect(env.errors, env.job(ctx).op_out && events.size() == 1 && events.front().result == SR_NOT_QUEUED,
           format("context %d with its op out: %s, expected NOT_QUEUED", ctx, events_text(events).c_str()));
  }

  // Release the dies and let every step end
  uint64_t release = env.cycle;
  for (int die : dies) env.release_held(die);
  env.run_until([&] { return env.idle(); }, 2000);
  env.run(20);
  std::string note;
  for (int ctx : contexts) {
    std::vector<EventRecord> events = events_since(env, ctx, start);
    std::vector<std::string> errors;
    expect_one_completion(errors, events);
    expect(errors,
           events.size() == 2 && events[0].result == SR_NOT_QUEUED && events[0].cycle < release &&
               events[1].result == SR_DONE && events[1].cycle >= release,
           "expected NOT_QUEUED before the release and DONE after it, got " + events_text(events));
    merge_errors(env.errors, errors, format("context %d: ", ctx));
    note += format("%s%d:%s", note.empty() ? "" : " ", ctx, events_text(events).c_str());
  }
  expect(env.errors, env.removals_unanswered == 0, format("%d removals unanswered", env.removals_unanswered));
  report("removal_of_owning_contexts", env, true, note);
}

// Removal around the pick of an upper context, as in directed case 8. The
// context ran a step on the die before, so its queue record names the die and
// the removal stage blocks the pick in time from a handshake one cycle before
// it. The context that differs from it only in one upper index bit waits
// meanwhile in another die's queue. Each offset must give the same answer as
// the run with the two contexts swapped. The pairs cover every index bit from
// 64 up and the last context.
void test_removal_in_pick_cycle_upper_contexts() {
  const int die = 6;
  const int other_die = 9;
  struct Run {
    std::vector<std::string> errors;
    std::string text;
    uint64_t result_cycle = 0;
    uint64_t first_op = 0;
  };
  auto run = [&](int job_ctx, int queued_ctx, bool remove, uint64_t removal) {
    Run out;
    Env env(58);
    env.policy_auto = false;
    env.force_bank = 0;
    env.reset();
    int previous = env.start_job(die, true, 0, flat_offsets(2), 0x1, false, job_ctx);
    env.run_until([&] { return !env.job(previous).step_open; }, 400);
    env.finish_job(previous);

    // Owner with its op out and the other context queued behind it
    env.held_dies.push_back(other_die);
    int owner = env.start_job(other_die, true, 1, flat_offsets(-4), 0x1);
    int waiting = env.start_job(other_die, true, 1, flat_offsets(-4), 0x1, false, queued_ctx);
    expect(out.errors, previous == job_ctx && waiting == queued_ctx, "contexts not allocated as planned");
    env.run_until([&] { return env.job(owner).op_out; }, 400);
    env.run(5);

    size_t mark = env.op_log.size();
    uint64_t start = env.cycle;
    int j0 = env.start_job(die, true, 0, flat_offsets(2), 0x1, false, job_ctx);
    std::vector<Action> actions;
    if (remove) actions.push_back({removal, [&] { env.remove_job(j0); }});
    run_with(env, actions, env.cycle + 30);
    env.run_until([&] { return !env.job(j0).step_open; }, 400);
    env.run(20);
    out.result_cycle = env.job(j0).result_cycle;
    for (size_t i = env.op_log.size(); i > mark; --i)
      if (env.op_log[i - 1].ctx == j0) out.first_op = env.op_log[i - 1].cycle;
    std::vector<EventRecord> events = events_since(env, j0, start);
    out.text = events_text(events);
    expect(out.errors, env.job(waiting).step_open && types_since(env, waiting, mark).empty(),
           "the other context left its queue before the release");
    if (remove) {
      expect(out.errors, !env.rm_log.empty() && env.rm_log.front().first == removal, "removal not taken in the planned cycle");
      expect_one_completion(out.errors, events);
      if (count_results(events, SR_REMOVED)) {
        expect(out.errors, events.size() == 1 && types_since(env, j0, mark).empty(), "REMOVED with ops or other events");
      } else {
        expect(out.errors, count_results(events, SR_NOT_QUEUED) == 1 && count_results(events, SR_DONE) == 1,
               "expected NOT_QUEUED and DONE, got " + out.text);
      }
    }

    // The other die runs its two jobs once released
    env.release_held(other_die);
    env.run_until([&] { return !env.job(owner).step_open && !env.job(waiting).step_open; }, 1000);
    expect(out.errors, env.job(owner).last_result == SR_DONE && env.job(waiting).last_result == SR_DONE,
           "jobs of the other die did not finish");
    merge_errors(out.errors, env.errors, "");
    return out;
  };

  std::vector<std::pair<int, int>> pairs;
  int top_bit = 64;
  for (int bit = 64; bit + 2 < kContexts; bit *= 2) {
    pairs.push_back({bit + 2, 2});
    top_bit = bit;
  }
  if (kContexts - 1 != top_bit + 2) pairs.push_back({kContexts - 1, kContexts - 1 - top_bit});

  std::vector<std::string> errors;
  std::string note;
  for (const auto& pair : pairs) {
    std::string text[2][5];
    for (int swapped = 0; swapped < 2; ++swapped) {
      int job_ctx = swapped ? pair.second : pair.first;
      int queued_ctx = swapped ? pair.first : pair.second;
      Run calibration = run(job_ctx, queued_ctx, false, 0);
      merge_errors(errors, calibration.errors, format("context %d, no removal: ", job_ctx));
      expect(errors, calibration.first_op == calibration.result_cycle + 3,
             format("context %d: first op not three cycles after the result", job_ctx));
      uint64_t pick = calibration.result_cycle + 1;
      note += format("%scontext %d:", note.empty() ? "" : "; ", job_ctx);
      for (int offset = -2; offset <= 2; ++offset) {
        Run out = run(job_ctx, queued_ctx, true, pick + offset);
        expect_removal_side(out.errors, offset, out.text, "NOT_QUEUED and the step's DONE");
        if (offset == -1) expect(out.errors, out.text == "REMOVED", "got " + out.text + ", expected REMOVED");
        merge_errors(errors, out.errors, format("context %d, removal %+d: ", job_ctx, offset));
        text[swapped][offset + 2] = out.text;
        note += format(" %+d:%s", offset, out.text.c_str());
      }
    }
    for (int offset = -2; offset <= 2; ++offset)
      expect(errors, text[0][offset + 2] == text[1][offset + 2],
             format("removal %+d: context %d got %s, context %d got %s", offset, pair.first,
                    text[0][offset + 2].c_str(), pair.second, text[1][offset + 2].c_str()));
  }
  report("removal_in_pick_cycle_upper_contexts", errors, true, note);
}

// FIRST-READ OFFSETS
// The cache gives a first step's offsets on first_* one cycle after its result.
// Each case below compares the first op of a first step with the first read
// the test drove for that job, on all 15 levels.
const Op* first_op_since(const Env& env, int ctx, size_t start) {
  for (size_t i = start; i < env.op_log.size(); ++i)
    if (env.op_log[i].ctx == ctx) return &env.op_log[i];
  return nullptr;
}

bool steps_closed(const Env& env, const std::vector<int>& ctxs) {
  for (int ctx : ctxs)
    if (env.job(ctx).step_open) return false;
  return true;
}

// Checks one first step and returns its latency from the result to the op, or -1.
int expect_first_read(Env& env, std::vector<std::string>& errors, int ctx, size_t start, int first_type = -1) {
  const Op* op = first_op_since(env, ctx, start);
  if (!op) {
    expect(errors, false, format("ctx %d sent no op", ctx));
    return -1;
  }
  expect(errors, op->step == 0 && op->offsets == env.job(ctx).step.offsets,
         format("ctx %d first op %s step %d carries other offsets than its first read", ctx, op_name(op->type), op->step));
  expect(errors, first_type < 0 || op->type == first_type,
         format("ctx %d first op %s, expected %s", ctx, op_name(op->type), op_name(first_type)));
  expect(errors, env.job(ctx).last_result == SR_DONE,
         format("ctx %d ended %s, expected DONE", ctx, result_name(env.job(ctx).last_result)));
  return static_cast<int>(op->cycle - env.job(ctx).result_cycle);
}

// A hit on an idle die is picked in the cycle its first read arrives, which is
// the cycle the first-read array is written. The context is reused, so a read
// of the array without the forward returns the previous job's first read.
void test_first_read_earliest_pick() {
  Env env(51);
  env.policy_auto = false;
  env.force_bank = 0;
  env.reset();
  std::vector<std::string> errors;
  const int die = 5;
  const int reused = 7;
  const Offsets asked[3] = {flat_offsets(6), flat_offsets(6), flat_offsets(-13)};
  const int first_type[3] = {OP_SET, OP_READ, OP_SET};
  std::string note;
  for (int round = 0; round < 3; ++round) {
    size_t start = env.op_log.size();
    int ctx = env.start_job(die, true, 2, asked[round], 0x1, false, reused);
    env.run_until([&] { return ctx >= 0 && !env.job(ctx).step_open; }, 400);
    expect(errors, ctx == reused, format("round %d took context %d", round, ctx));
    if (ctx != reused) break;
    int latency = expect_first_read(env, errors, ctx, start, first_type[round]);
    expect(errors, latency == 3, format("round %d: result to op %d cycles, expected 3", round, latency));
    note += format("%s%s in %d", round ? ", " : "", op_name(first_type[round]), latency);
    env.finish_job(ctx);
  }
  merge_errors(errors, env.errors, "");
  report("first_read_earliest_pick", errors, true, note);
}

// With cfg_first_age at zero a waiting policy step always takes the enqueue
// slot, so a result that meets k policy steps waits k cycles in the first-step
// buffer. With k = 1 the first step is enqueued in the cycle its first read is
// written and can be picked in the next.
void test_first_read_buffered() {
  Env env(52);
  env.policy_auto = false;
  env.force_bank = 0;
  env.cfg_first_age = 0;
  env.reset();
  std::vector<std::string> errors;
  std::vector<int> senders;
  for (int i = 0; i < 4; ++i) senders.push_back(env.start_job(8 + i, true, 0, flat_offsets(2), 0x1));
  env.run_until([&] { return steps_closed(env, senders); }, 600);
  std::string note;
  for (int waiting = 1; waiting <= 4; ++waiting) {
    env.hold_steps = true;
    for (int i = 0; i < waiting; ++i) {
      Step step = env.job(senders[i]).step;
      step.num = (step.num + 1) & 63;
      step.offsets = flat_offsets(-(waiting + i));
      env.submit_step(senders[i], step);
    }
    size_t start = env.op_log.size();
    int ctx = env.start_job(3, true, 1, flat_offsets(10 + waiting), 0x1);
    // Request taken, descriptor, lookup; the steps then meet the result in its cycle.
    env.run(3);
    env.hold_steps = false;
    std::vector<int> all(senders.begin(), senders.begin() + waiting);
    all.push_back(ctx);
    env.run_until([&] { return steps_closed(env, all); }, 800);
    int latency = expect_first_read(env, errors, ctx, start);
    expect(errors, latency >= 3 + waiting,
           format("behind %d steps: result to op %d cycles, expected %d or more", waiting, latency, 3 + waiting));
    for (int i = 0; i < waiting; ++i)
      expect(errors, env.job(senders[i]).last_result == SR_DONE, format("policy step of ctx %d did not finish", senders[i]));
    note += format("%sbehind %d: %d", waiting > 1 ? ", " : "", waiting, latency);
    env.finish_job(ctx);
  }
  merge_errors(errors, env.errors, "");
  report("first_read_buffered", errors, true, note);
}

// Hits in consecutive cycles. To one idle die the later ones wait in its queue.
// To separate idle dies each is picked in the cycle of its own first read, and
// the contexts of the first group are reused.
void test_first_read_back_to_back() {
  Env env(53);
  env.policy_auto = false;
  env.force_bank = 0;
  env.reset();
  std::vector<std::string> errors;
  std::vector<int> same;
  size_t start = env.op_log.size();
  for (int i = 0; i < 3; ++i) same.push_back(env.start_job(4, true, i, flat_offsets(3 * i - 4), 0x1));
  env.run_until([&] { return steps_closed(env, same); }, 800);
  std::string note = "one die:";
  for (size_t i = 0; i < same.size(); ++i) {
    int latency = expect_first_read(env, errors, same[i], start);
    expect(errors, i > 0 || latency == 3, format("first hit: result to op %d cycles, expected 3", latency));
    expect(errors, i == 0 || env.job(same[i]).result_cycle == env.job(same[i - 1]).result_cycle + 1,
           "results not in consecutive cycles");
    note += format(" %d", latency);
    env.finish_job(same[i]);
  }
  env.run(5);
  std::vector<int> spread;
  start = env.op_log.size();
  for (int i = 0; i < 4; ++i)
    spread.push_back(env.start_job(9 + i, true, 1, flat_offsets(i + 1), 0x1, false, i < 3 ? same[i] : -1));
  env.run_until([&] { return steps_closed(env, spread); }, 800);
  note += ", separate dies:";
  for (size_t i = 0; i < spread.size(); ++i) {
    int latency = expect_first_read(env, errors, spread[i], start);
    expect(errors, latency == 3, format("hit %zu: result to op %d cycles, expected 3", i, latency));
    expect(errors, i == 0 || env.job(spread[i]).result_cycle == env.job(spread[i - 1]).result_cycle + 1,
           "results not in consecutive cycles");
    note += format(" %d", latency);
  }
  merge_errors(errors, env.errors, "");
  report("first_read_back_to_back", errors, true, note);
}

// Policy steps that have waited cfg_first_age cycles take the enqueue slot from
// a stream of hits, which then wait in the first-step buffer, and the new ops of
// those steps take picks from first ops that have aged.
void test_first_read_behind_aged_steps() {
  Env env(54);
  env.policy_auto = false;
  env.force_bank = 0;
  env.cfg_first_age = 2;
  env.reset();
  std::vector<std::string> errors;
  const int senders_count = 4;
  const int hits = kDies - senders_count;
  std::vector<int> senders;
  for (int i = 0; i < senders_count; ++i) senders.push_back(env.start_job(i, true, 3, flat_offsets(-1), 0x1));
  env.run_until([&] { return steps_closed(env, senders); }, 600);
  env.hold_steps = true;
  for (int ctx : senders) {
    Step step = env.job(ctx).step;
    step.num = 1;
    step.offsets = flat_offsets(8);
    env.submit_step(ctx, step);
  }
  size_t start = env.op_log.size();
  std::vector<int> hit;
  for (int i = 0; i < hits; ++i) hit.push_back(env.start_job(senders_count + i, true, i % 4, flat_offsets(i % 24 - 12), 0x1));
  env.run(3);
  env.hold_steps = false;
  std::vector<int> all = hit;
  all.insert(all.end(), senders.begin(), senders.end());
  env.run_until([&] { return steps_closed(env, all); }, 2000);
  int waited = 0;
  int worst = 0;
  for (int ctx : hit) {
    int latency = expect_first_read(env, errors, ctx, start);
    waited += latency > 3;
    worst = std::max(worst, latency);
  }
  for (int ctx : senders)
    expect(errors, env.job(ctx).last_result == SR_DONE && env.job(ctx).step.num == 1,
           format("policy step of ctx %d did not finish", ctx));
  expect(errors, waited > 0, "no hit waited behind a policy step");
  merge_errors(errors, env.errors, "");
  report("first_read_behind_aged_steps", errors, true,
         format("%d hits, %d waited, worst %d cycles from result to op", hits, waited, worst));
}

// Order in which the first steps of ctxs sent their first op
std::vector<int> first_op_order(const Env& env, const std::vector<int>& ctxs, size_t start) {
  std::vector<int> order;
  for (size_t i = start; i < env.op_log.size(); ++i) {
    const Op& op = env.op_log[i];
    if (op.step != 0 || std::find(ctxs.begin(), ctxs.end(), op.ctx) == ctxs.end()) continue;
    if (std::find(order.begin(), order.end(), op.ctx) == order.end()) order.push_back(op.ctx);
  }
  return order;
}

std::string dies_text(const Env& env, const std::vector<int>& ctxs) {
  std::string text;
  for (int ctx : ctxs) text += (text.empty() ? "" : " ") + std::to_string(env.job(ctx).step.die);
  return text;
}

// First steps on idle dies that wait together for the issue stage go out in the
// order in which they arrived, whatever their die numbers. Background reads on
// high dies and host hits on low ones arrive in consecutive cycles while the op
// request is held, so all but the first two wait for the same picks. Host before
// background holds only between the queues of one die. The request is let go
// with the last result, so no step has waited the seven cycles after which first
// steps go round robin.
void test_first_arrival_order() {
  Env env(55);
  env.policy_auto = false;
  env.force_bank = 0;
  env.reset();
  std::vector<std::string> errors;
  const int top = kDies - 1;
  const std::vector<int> dies = {top - 6, top - 4, 2, top - 2, top - 1, 1, top};
  const std::vector<bool> host = {false, false, true, false, false, true, false};
  size_t start = env.op_log.size();
  env.opq_ready_pct = 0;
  std::vector<int> ctxs;
  for (size_t i = 0; i < dies.size(); ++i)
    ctxs.push_back(env.start_job(dies[i], host[i], 1, flat_offsets(static_cast<int>(i) - 3), 0x1));
  env.run_until([&] { return env.job(ctxs.back()).result_cycle != 0; }, 100);
  env.opq_ready_pct = 100;
  env.run_until([&] { return steps_closed(env, ctxs); }, 2000);
  for (size_t i = 1; i < ctxs.size(); ++i)
    expect(errors, env.job(ctxs[i]).result_cycle == env.job(ctxs[i - 1]).result_cycle + 1,
           "results not in consecutive cycles");
  for (int ctx : ctxs) expect_first_read(env, errors, ctx, start);
  std::vector<int> order = first_op_order(env, ctxs, start);
  expect(errors, order == ctxs, "first ops on dies " + dies_text(env, order) + ", arrival order " + dies_text(env, ctxs));
  merge_errors(errors, env.errors, "");
  report("first_arrival_order", errors, true, "dies in first-op order: " + dies_text(env, order));
}

// Two fillers first take the op request and the issue stage while the request is
// held, then the reads get their results in consecutive cycles. The first ops must
// go out in the order that expected_of gives for the reads' contexts.
void run_held_first_order(const char* name, uint64_t seed, const std::vector<int>& dies,
                          const std::vector<bool>& host, const std::vector<bool>& hit,
                          const std::function<std::vector<int>(const std::vector<int>&)>& expected_of) {
  Env env(seed);
  env.policy_auto = false;
  env.force_bank = 0;
  env.reset();
  std::vector<std::string> errors;
  size_t start = env.op_log.size();
  env.opq_ready_pct = 0;
  std::vector<int> fillers;
  for (int die : {4, 5}) fillers.push_back(env.start_job(die, true, 1, flat_offsets(2), 0x1));
  std::vector<int> ctxs;
  for (size_t i = 0; i < dies.size(); ++i) {
    env.lookup_hit = hit[i];
    ctxs.push_back(env.start_job(dies[i], host[i], 1, flat_offsets(static_cast<int>(i) - 3), 0x1));
  }
  env.lookup_hit = true;
  const std::vector<int> expected = expected_of(ctxs);
  env.run_until([&] { return env.job(ctxs.back()).result_cycle != 0; }, 100);
  env.opq_ready_pct = 100;
  std::vector<int> all = fillers;
  all.insert(all.end(), ctxs.begin(), ctxs.end());
  env.run_until([&] { return steps_closed(env, all); }, 2000);
  for (size_t i = 1; i < all.size(); ++i)
    expect(errors, env.job(all[i]).result_cycle == env.job(all[i - 1]).result_cycle + 1,
           "results not in consecutive cycles");
  for (int ctx : all) expect_first_read(env, errors, ctx, start);
  std::vector<int> filler_order = first_op_order(env, all, start);
  filler_order.resize(std::min(filler_order.size(), fillers.size()));
  expect(errors, filler_order == fillers, "the two fillers did not go out first");
  std::vector<int> order = first_op_order(env, ctxs, start);
  expect(errors, order == expected,
         "first ops on dies " + dies_text(env, order) + ", expected " + dies_text(env, expected));
  merge_errors(errors, env.errors, "");
  report(name, errors, true, "dies in first-op order: " + dies_text(env, order));
}

// First steps of hits go out ahead of those of misses, each kind in arrival
// order. The reads arrive on idle dies in consecutive cycles, younger hits
// among older misses. The request is let go with the last result, so none has
// waited the seven cycles after which first steps of a kind go round robin.
void test_first_hit_before_miss() {
  const int top = kDies - 1;
  const std::vector<bool> hit = {false, false, false, true, false, true, false};
  run_held_first_order("first_hit_before_miss", 57, {top - 6, top - 4, 2, 7, top - 2, 1, top},
                       {false, false, true, false, false, true, false}, hit,
                       [&hit](const std::vector<int>& ctxs) {
                         std::vector<int> hits, misses;
                         for (size_t i = 0; i < ctxs.size(); ++i) (hit[i] ? hits : misses).push_back(ctxs[i]);
                         hits.insert(hits.end(), misses.begin(), misses.end());
                         return hits;
                       });
}

// A hit that joins an idle die whose miss still waits goes out ahead of older
// misses on other dies. The miss waits in the die's background queue and the hit
// joins it in the host queue, and two jobs on one die run host before background,
// so the hit's first op is the first of all. The misses follow in arrival order,
// the one behind the hit last.
void test_first_hit_joins_miss() {
  const int top = kDies - 1;
  run_held_first_order("first_hit_joins_miss", 58, {2, top - 4, top, top}, {true, false, false, true},
                       {false, false, false, true}, [](const std::vector<int>& ctxs) {
                         return std::vector<int>{ctxs[3], ctxs[0], ctxs[1], ctxs[2]};
                       });
}

}  // namespace

#include "sched_plane_tests.h"

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  test_latency_idle();
  test_back_to_back_hits();
  test_host_burst();
  test_unlink();
  test_set_timeout_late_ok(false);
  test_set_timeout_late_ok(true);
  test_stuck_channel();
  test_bad_status();
  test_soft();
  test_invalidate_during_set();
  test_restore();
  test_restore_active_bank();
  test_latency_loaded();
  test_first_age();
  test_first_rate();
  test_drain_limit();
  test_reset_midway();
  test_invalidate_at_release();
  test_removal_step_in_policy_queue();
  test_removal_step_behind_first_steps();
  test_removal_after_step_end();
  test_step_event_flags();
  test_stuck_set_late_status();
  test_stuck_op_release();
  test_corrupt_status_until_release();
  test_reset_between_read_and_data_out();
  test_invalidate_order_held_read();
  test_status_against_sweep(false);
  test_status_against_sweep(true);
  test_release_against_sweep();
  test_release_in_service();
  test_removal_in_pick_cycle();
  test_removal_in_flush_cycle();
  test_invalidate_in_intake_cycle();
  test_invalidate_in_compare_cycle();
  test_removal_after_last_status();
  test_invalidate_in_opq_hold();
  test_auto_restore_against_request();
  test_reset_mid_step();
  test_removal_of_owners();
  test_removal_in_pick_cycle_upper_contexts();
  test_first_read_earliest_pick();
  test_first_read_buffered();
  test_first_read_back_to_back();
  test_first_read_behind_aged_steps();
  test_first_arrival_order();
  test_first_hit_before_miss();
  test_first_hit_joins_miss();
  test_random(101);
  test_random(202);
  run_plane_tests();
  std::printf("%d passed, %d failed\n", g_stats.passed, g_stats.failed);
  return g_stats.failed ? 1 : 0;
}
