#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "axi_mem.h"
#include "ldpc.h"
#include "qlc_channel.h"
#include "ref_model.h"
#include "rrm_fields.h"
#include "soft_model.h"

class Vrrm_top;
class VerilatedContext;

namespace rrm_dv {

struct FaultRates {
  // per 100,000 ops or decodes
  unsigned stall = 0;
  unsigned timeout = 0;
  unsigned corrupt = 0;
  unsigned late = 0;
  unsigned error = 0;
  unsigned decode_late = 0;
  unsigned decode_drop = 0;  // the decoder misses its deadline and never reports
};

struct EnvOptions {
  uint64_t seed = 1;
  unsigned codeword_bits = 4608;
  unsigned dut_codeword_bits = 36864;
  unsigned die_count = 128;
  // percent of cycles an output's ready is low, and percent idle between input items
  unsigned cpl_stall = 25;
  unsigned op_stall = 15;
  unsigned axi_stall = 30;
  unsigned req_gap = 20;
  unsigned opst_gap = 10;
  unsigned hdec_gap = 10;
  unsigned sense_gap = 10;  // percent of cycles s_sense idles while it holds data
  unsigned llr_stall = 25;
  unsigned sdec_gap = 10;
  // sequencer and decoder timing, cycles
  unsigned set_min = 4, set_max = 24;
  unsigned read_min = 20, read_max = 80;
  unsigned data_out_min = 8, data_out_max = 40;
  unsigned decode_min = 10, decode_max = 160;
  // With decode_after_status set, decode_min and decode_max count from the DATA_OUT's status
  // rather than from the DATA_OUT. A decode_early percent of DATA_OUTs report from
  // decode_early_min to decode_early_max cycles after the DATA_OUT, mostly ahead of its status.
  bool decode_after_status = false;
  unsigned decode_early = 0;
  unsigned decode_early_min = 1, decode_early_max = 8;
  FaultRates faults;
  ScalarConfig config;
  bool plane_template = false;  // load the PLANE_READ template with PLANE_CFG.independent clear too
  uint64_t watchdog = 3000000;
  bool verbose = false;
};

// A fault forced onto the next ops of one type on one die
struct ForcedFault {
  unsigned die = 0;
  unsigned type = 0;
  unsigned fault = 0;  // 2 timeout, 5 error
  unsigned count = 1;
  bool send_data = false;     // the channel still sends the op's sense data
  unsigned status_delay = 0;  // cycles from that data to a failure status
};

// How a soft die step ended before its last status came back OK
enum class SoftStop : unsigned { kNone, kError, kTimeout, kTaint };

// What the harness saw of one job after its hard ladder ended
struct SoftTail {
  int generation = -1;
  unsigned bank = 0;
  bool started = false;      // an op of the soft step went out
  unsigned failing = 0;      // codewords that entered the soft read
  LevelOffsets offsets{};    // offsets of the job's last hard READ
  int step = -1;
  unsigned senses = 0;       // senses of the step seen on m_op
  uint64_t nonce = 0;
  std::array<int, 4> slot{{-1, -1, -1, -1}};
  std::array<int, 4> slot_gen{{-1, -1, -1, -1}};
  std::array<unsigned, 4> packets{};           // good sense packets taken per codeword
  std::array<unsigned, 4> taken{};             // packets taken per codeword, bad ones included
  std::array<unsigned, 4> indices{};           // sense indices taken per codeword, one bit each
  std::array<std::vector<uint8_t>, 4> bins;    // per harness cell, senses that read one
  std::array<unsigned, 4> last_sense_usec{};   // usec_count when the last packet ended
  std::array<unsigned, 4> last_sense_dec{};    // DEC_DEADLINE then
  unsigned drain_span_max = 0;  // largest drain span since the step's first SENSE
  int data_out_deadline = -1;  // decode deadline of the last soft DATA_OUT, in usec_count units
  unsigned bad_length = 0;   // codewords whose slot got a bad packet
  // The grant is not seen at the ports, so its sense count is known at the first SENSE only
  // when one value of SOFT_CFG.senses was in force from the ladder's end to that SENSE.
  // Otherwise it is fixed by the step's SENSEs at the first readout.
  unsigned senses_allowed = 0;  // clamped counts in force in that span, one bit each
  unsigned senses_granted = 0;  // the grant's count, 0 while open
  uint64_t window_start = 0;    // ladder end
  uint64_t window_end = 0;      // first SENSE on m_op
  std::array<unsigned, 4> data_outs{};         // soft DATA_OUTs per codeword
  std::array<unsigned, 4> data_out_indices{};  // sense indices they named, one bit each
  unsigned read_out = 0;     // codewords seen on m_llr
  unsigned soft_pass = 0;    // trusted soft passes
  unsigned soft_reported = 0;
  bool soft_untrusted = false;
  bool refine_open = false;
  uint64_t pass_usec = 0;         // trusted soft pass that opened the refinement
  unsigned refine_timeout = 0;    // SOFT_CFG.refine_timeout at that pass
  unsigned refine_serial = 0;
  size_t refine_record = 0;
  std::array<LlrSet, kLlrBins> refined{};  // entries if the refinement completes
  unsigned llr_mismatches = 0;
  // XOR recovery
  std::vector<std::pair<unsigned, int>> members;  // member contexts and generations seen for this job
  uint64_t xor_cycle = 0;         // first member op
  // die steps, stops and repeats
  unsigned die_steps = 0;         // soft die steps with an op on m_op, repeats included
  unsigned repeats = 0;
  bool data_out_sent = false;     // a soft DATA_OUT of the current die step went out
  bool taint_pending = false;     // a die-invalidate met an op of the step, whose status ends it
  uint64_t taint_cycle = 0;
  uint64_t timeout_cycle = 0;     // an op of the step times out from this cycle, 0 when none
  uint64_t timeout_usec = 0;
  SoftStop stop = SoftStop::kNone;
  bool stop_drains = false;       // a DATA_OUT had gone out and READOUT had not come
  uint64_t stop_cycle = 0;
  uint64_t stop_usec = 0;
  unsigned stop_span = 0;         // drain span at the stop
  bool repeat_due = false;        // discarded by a die-invalidate, so the step runs again
  int discarded_step = -1;        // step number of the last discarded step
  uint64_t repeat_cycle = 0;      // first op of the last repeat
};

// How the channel answers one soft DATA_OUT: the sense index it puts in TUSER, whether the
// packet is lost while the status returns OK, and the indices of copies sent after it
struct SenseAnswer {
  unsigned index = 0;
  bool lost = false;
  std::vector<unsigned> copies;
  bool short_copies = false;  // the copies end one beat early
  uint64_t offer_cycle = 0;   // when later than the status, the packet is offered from this cycle on
};

struct MemberJob {
  int generation = -1;
  unsigned owner = 0;  // tag of the job being rebuilt
  bool owned = false;
  std::vector<unsigned> candidates;  // jobs whose stripe holds the die, until the page tells them apart
  JobModel job;        // the member's address, for the op checks
  uint64_t first_op = 0;  // cycle of its first op, which follows its intake
};

// One refinement as the harness saw it, from the trusted pass that opened it
struct RefineRecord {
  unsigned tag = 0;
  uint64_t buffer = 0;
  uint64_t pass_cycle = 0;
  bool may_time_out = false;
  bool written = false;  // the job completed OK before the timer could fire, with no read error
};

// A job's soft step as the harness saw it when the job completed
struct SoftStepRecord {
  Completion completion;
  uint64_t cycle = 0;
  SoftTail tail;  // without the bins
};

struct OpRecord {
  uint64_t cycle = 0;
  OpHeader header;
  uint64_t status_cycle = 0;  // handshake of its matching status, 0 while none
  unsigned decode_mask = 0;   // DATA_OUT only
  unsigned syndrome_mask = 0;
  unsigned step = 0;
};

class TopEnv {
 public:
  explicit TopEnv(const EnvOptions& options);
  ~TopEnv();

  // CLOCK AND RESET
  void tick();
  void run(uint64_t cycles);
  bool runUntil(const std::function<bool()>& done, uint64_t max_cycles, const char* what);
  void resetDut(unsigned cycles = 8);
  bool waitReady(uint64_t max_cycles = 20000);
  uint64_t cycle() const { return cycle_; }
  uint64_t usec() const { return usec_; }
  unsigned usecRaw() const { return usec_raw_; }

  // FIRMWARE
  void apbWrite(uint16_t address, uint32_t data, std::function<void(bool)> done = nullptr,
                unsigned strobe = 0xf);
  void apbRead(uint16_t address, std::function<void(uint32_t, bool)> done);
  bool apbIdle() const { return apb_queue_.empty() && !apb_active_; }
  bool apbDrain(uint64_t max_cycles = 100000);
  uint32_t readRegister(uint16_t address, bool* error = nullptr);
  void writeScalars(const ScalarConfig& config);
  void loadTables(const TableBank& bank);
  // Writes every DIE_TEMP word and sets the channel's die temperatures to match. The reads
  // of a die see its new temperature at once, so callers change it only while it is idle.
  void setDieTemperatures(const std::array<int, 128>& degrees);
  bool commitBank();
  bool loadFirmware();
  TableBank defaultTables() const;

  // TRAFFIC
  void send(const Request& request);
  void sendErase(unsigned die, unsigned block);
  bool drain(uint64_t max_cycles);
  size_t pendingRequests() const { return req_queue_.size() + (req_valid_ ? 1 : 0); }
  bool tagQueued(unsigned tag) const;
  bool sReqReady() const;
  bool sReqValid() const { return req_valid_; }
  unsigned liveJobs() const { return unsigned(model.jobs().size()); }

  // DIRECT PORT ACTIONS
  void injectStatus(const OpStatus& status, bool corrupt);
  void injectReport(const DecodeReport& report);
  void stickChannel(unsigned channel_index);
  bool unstickChannel(unsigned channel_index);
  bool dieIdle(unsigned die) const;
  void scrambleDie(unsigned die);
  // A die-invalidate: every level unknown, and the outstanding op makes none known
  void forgetLevels(unsigned die);
  bool irq() const;
  bool opstAccepted() const { return !opst_valid_ && status_queue_.empty(); }
  bool hdecAccepted() const { return !hdec_valid_ && reports_.empty(); }
  bool apbBusy() const { return apb_active_; }

  // CHECKS
  void error(const std::string& message);
  unsigned errors() const { return errors_; }
  bool checkCounters();
  void checkBounds();

  // MULTI-PLANE READS
  // Writes PLANE_CFG and checks its PSLVERR against the jobs, group slots and ops in flight
  void writePlaneConfig(uint32_t value, std::function<void(bool)> done = nullptr);
  // A DIE_CMD invalidate of the die, its effects on the die model and the reference model
  // applied when the access completes
  void invalidateDie(unsigned die);
  // The same effects, for a test that writes DIE_CMD itself, from its access's completion
  void dieInvalidated(unsigned die);
  // Cycles from the handshake of the read that closed each group (by s_req_tlast or as its
  // fourth member) to the first m_op handshake of its group step, 0 when that op went out
  // first, for the groups whose members all hit while their die was idle
  std::vector<uint64_t> packetLatencies() const;
  uint64_t plane_ops = 0;                   // READs that ended a multi-plane operation, COUNTER 27
  std::map<unsigned, unsigned> plane_reads;  // tag -> pages its last READ sensed with its own

  // STATE FOR TESTS
  EnvOptions options;
  RefModel model;
  QlcChannel channel;
  std::mt19937_64 rng;

  std::map<unsigned, uint64_t> accept_cycle;    // tag -> s_req handshake cycle
  std::map<unsigned, uint64_t> first_op_cycle;  // tag -> first m_op beat of that job
  std::vector<Completion> completions;
  std::vector<uint64_t> completion_cycles;
  std::vector<OpRecord> ops;
  uint64_t req_stall_cycles = 0;  // cycles with a request offered and not taken
  uint64_t abort_latency_max = 0;
  std::vector<uint64_t> abort_latency;
  uint64_t deadline_lateness_max = 0;  // microseconds from deadline to completion
  bool stuck_channel[16] = {};
  bool first_cycle_probe = false;
  unsigned late_decodes = 0;
  unsigned decodes_before_status = 0;  // results of live jobs taken before their DATA_OUT's status
  unsigned dropped_decodes = 0;
  unsigned late_statuses = 0;
  unsigned timeouts_injected = 0;
  unsigned corrupt_injected = 0;
  unsigned errors_injected = 0;
  bool hold_status = false;  // sequencers keep every status back
  // Hard-decoder input of every DATA_OUT codeword (the error pattern of a programmed page)
  // and its ones count, which a test may replace
  std::function<void(const QlcAddress&, const LevelOffsets&, std::vector<uint64_t>&, unsigned&)> read_hook;
  // A hard decode for which this returns true never reports, as if it missed its deadline
  std::function<bool(unsigned ctx, unsigned codeword)> drop_decode_hook;
  // Normal hard decodes of a context for which this returns true fail, with their
  // syndrome weights and ones counts kept
  std::function<bool(unsigned ctx)> fail_decode_hook;
  // Every hard decode of a host job as the harness forms it, for traces
  std::function<void(unsigned ctx, unsigned codeword, const LevelOffsets& offsets, uint64_t nonce, bool syndrome_only,
                     bool pass, unsigned syndrome, unsigned ones)>
      decode_trace_hook;
  // Per context, codewords whose trusted hard pass decoded onto another codeword
  std::map<unsigned, unsigned> miscorrected_passes;
  const LdpcCode& code() const { return code_; }

  // SOFT PATH, XOR RECOVERY AND BUFFER
  bool soft_built = true;
  bool xor_built = true;
  bool strict_soft_tables = false;  // a refused write of a new table is an error
  SoftFirmware soft_fw;
  StripeData stripes;
  AxiMemory axi;
  std::map<unsigned, unsigned> hard_fail_die;   // die -> codewords whose hard decodes fail
  std::map<unsigned, unsigned> soft_fail_die;   // die -> codewords whose soft decodes fail
  std::map<unsigned, unsigned> hard_fail_count;  // die -> DATA_OUTs whose hard decodes all fail
  std::vector<ForcedFault> forced_faults;
  bool hold_sense = false;                 // s_sense offers nothing
  std::set<unsigned> hold_die_status;      // dies whose statuses are held back
  unsigned inject_stale_sense = 0;   // extra packets for a free slot or an old generation
  unsigned inject_bad_length = 0;    // next packets end early or late
  unsigned slow_soft = 0;            // next soft decodes report in the last microsecond
  unsigned latest_soft = 0;          // next soft decodes write and report late in the deadline's own microsecond
  unsigned drop_soft = 0;            // next soft decodes miss their deadline and never report
  std::map<unsigned, SoftTail> soft;  // tag -> soft and XOR stage
  std::map<unsigned, LevelOffsets> sense_offsets;  // tag -> offsets the die held at its last SENSE
  std::map<unsigned, MemberJob> members;
  std::array<uint64_t, kAllCounters> extra_count{};  // expected counters 15 to 23
  uint64_t sense_beats = 0;
  uint64_t llr_beats = 0;
  uint64_t soft_decodes = 0;
  uint64_t xor_checked = 0;          // codewords rebuilt by XOR and compared byte for byte
  uint64_t refinements = 0;
  std::vector<RefineRecord> refine_log;
  uint64_t refine_timeouts_possible = 0;  // refinements that ended when the timer could have fired
  std::set<unsigned> lose_sense_tags;     // jobs whose soft DATA_OUTs return a status and no packet
  // tag, codeword and sense of a soft DATA_OUT, and the channel's answer to it
  std::function<void(unsigned, unsigned, unsigned, SenseAnswer&)> sense_answer;
  uint64_t bad_index_packets = 0;         // taken packets with a repeated or out-of-range index
  uint64_t stale_after_senses = 0;        // packets of a live slot that already had its senses
  uint64_t stale_sense_open = 0;          // packets that met their slot's release, taken or dropped
  uint64_t soft_reads_open = 0;  // jobs stopped about when their hard ladder ended, counted or not
  uint64_t lost_sense_packets = 0;
  std::map<unsigned, uint64_t> status_cycle;  // context -> cycle of its last op status taken
  uint64_t member_allocations = 0;
  // member lookups judged against the cache model between the owner's intake and the member's first op
  uint64_t member_hits = 0;
  uint64_t member_lookups_open = 0;
  uint64_t member_lookups_judged = 0;
  unsigned slots_in_use_max = 0;
  // ingress window: beats and cycles while all 8 slots are held
  uint64_t full_window_beats = 0;
  uint64_t full_window_cycles = 0;
  uint64_t window_first = 0;   // first beat of the open window, 0 when none is open
  uint64_t window_last = 0;
  uint64_t window_beats = 0;
  uint64_t late_soft_deadline = 0;   // deadline of the last slowed soft decode, in usec
  unsigned late_soft_tag = 0;
  uint64_t late_soft_write_cycle = 0;  // when the last decode of latest_soft went out on s_sdec

  // Clamped SOFT_CFG.senses from reset on, with the cycle of each accepted write
  std::vector<std::pair<uint64_t, unsigned>> senses_log{{0, 5}};
  std::vector<SoftStepRecord> soft_steps;
  unsigned sensesInForce(uint64_t from, uint64_t to) const;

  void loadSoftFirmware();
  void injectSensePacket(unsigned slot, unsigned slot_gen, unsigned step, unsigned sense);
  void injectSoftReport(const DecodeReport& report);
  void writeLlrTable(unsigned page_type, const std::array<int, kLlrBins>& table);
  void writeStripe(unsigned group, const std::vector<unsigned>& dies);
  unsigned slotsInUse() const;
  unsigned softWaiting() const;
  size_t pendingSense() const { return sense_later_.size() + sense_queue_.size() + (sense_valid_ ? 1 : 0); }
  void checkSoftCounters();
  bool checkUnsentSoftStep(const Completion& c, const JobModel& j);
  // Earliest usec_count at which a soft step that ended on a failure, a timeout or a
  // die-invalidate may move on, 0 when no drain holds it
  uint64_t drainEnd(const SoftTail& tail) const;
  void checkMemberLookups();

 private:
  struct Pending {
    uint64_t due = 0;
    Beat128 beat;
    bool good = true;
    uint64_t token = 0;
  };
  struct Report {
    uint64_t due = 0;
    DecodeReport report;
    unsigned decode_class = 0;
    unsigned deadline = 0;
    bool write_buffer = false;  // a pass writes the codeword's data here before it reports
    bool at_deadline = false;   // offered only in the last cycles of the deadline's microsecond
    uint64_t buffer = 0;
    QlcAddress address;
  };
  struct PlanePage {
    bool valid = false;
    QlcAddress address;
    LevelOffsets offsets{};
    uint64_t nonce = 0;
    unsigned ctx = 0;
    unsigned bank = 0;
  };
  struct Die {
    std::array<LevelOffsets, kPlanes> offsets{};  // one set for every plane with PLANE_CFG.independent clear
    bool buffer_full = false;
    OpDescriptor buffered;
    bool busy = false;
    OpDescriptor current;
    uint64_t finish = 0;
    unsigned fault = 0;
    bool fault_data = false;      // a forced failure that still sends the op's sense data
    unsigned status_delay = 0;
    uint64_t token = 0;
    // the block's knowledge of the die's levels, as the ports show it
    std::array<unsigned, kPlanes> known_mask{};
    std::array<LevelOffsets, kPlanes> known{};
    unsigned issue_mask = 0;
    LevelOffsets issue_values{};
    unsigned issue_planes = 0;
    bool issue_faulted = false;
    // block's view of the outstanding op
    bool outstanding = false;
    uint64_t issue_cycle = 0;
    OpHeader issue_header;
    // out of service window
    bool out_of_service = false;
    uint64_t service_end = 0;
    size_t issue_record = 0;  // its entry in ops
    // planes noted by PLANE_READs, and the pages that the last READ sensed
    std::array<PlanePage, kPlanes> noted{};
    unsigned noted_count = 0;
    std::array<PlanePage, kPlanes> sensed{};
    int restore_plane = -1;  // plane of the last op when it was a RESTORE of one plane
  };
  struct ApbOp {
    bool write = false;
    uint16_t address = 0;
    uint32_t data = 0;
    unsigned strobe = 0xf;
    std::function<void(uint32_t, bool)> done;
  };

  void drive();
  void sample();
  void onOpBeat(const Beat128& data, uint32_t user, unsigned dest, bool last);
  void acceptOp(OpDescriptor& op);
  void startOp(unsigned die_index);
  void finishOp(unsigned die_index);
  void checkSlots(const OpDescriptor& op, const JobModel* job, LevelOffsets* levels,
                  unsigned* level_mask, const std::vector<Slot>* bank_slots = nullptr);
  void startDecodes(unsigned die_index, const OpDescriptor& op);
  // Fails the run when a level that a job's SET_OFFSETS writes reaches the die at an offset
  // other than that of the job's step in the reference model
  void checkSetOffsets(const OpDescriptor& op, const JobModel& job, const LevelOffsets& written,
                       unsigned written_mask);
  // Levels of the op and their values. Saturated gets the levels whose sign and magnitude
  // field holds its largest magnitude, which several intended values reach.
  unsigned decodeLevels(const OpDescriptor& op, LevelOffsets& values, unsigned* saturated = nullptr) const;
  void trackIssue(Die& die, const OpDescriptor& op, const JobModel* job);
  unsigned opPlanes(const OpHeader& header) const;
  void startPlaneRead(unsigned die_index, const OpDescriptor& op, const JobModel* job);
  void startRead(unsigned die_index, const OpDescriptor& op, JobModel* job, bool member);
  void reportGroupErrors();
  void advanceModels();
  unsigned pick(unsigned min, unsigned max);
  bool chance(unsigned per_100000);
  unsigned percent() { return unsigned(rng() % 100); }
  void markDieFault(unsigned die, uint64_t until);
  uint64_t usecCycles(uint64_t us) const { return us * model.config.usec_div; }
  void clearOutsideModels();

  // soft and XOR harness
  struct SensePacket {
    uint16_t user = 0;
    int tag = -1;
    unsigned codeword = 0;
    unsigned beats = 0;
    bool counted = true;   // a packet of a job's soft DATA_OUT, judged when it ends
    bool bad = false;      // wrong length
    int job_gen = -1;
    unsigned slot = 0;
    unsigned slot_gen = 0;
    unsigned index = 0;
    std::vector<unsigned> copies;  // indices of copies the channel sends after it
    bool short_copies = false;
    std::vector<uint64_t> bits;
    bool has_status = false;
    Pending status;
    unsigned status_delay = 0;   // cycles from the last beat to the status
    unsigned sent = 0;
    uint64_t offer_cycle = 0;
    bool first_held = false;     // the job held the slot at the first beat
    bool first_release = false;  // and its slots could already have been released
  };
  struct DieSense {
    bool valid = false;
    QlcAddress address;
    LevelOffsets offsets{};
    int delta = 0;
    uint64_t nonce = 0;
    unsigned index = 0;
  };
  void onSense(unsigned die_index, const OpDescriptor& op, JobModel* job);
  void onSoftDataOut(unsigned die_index, const OpDescriptor& op, JobModel* job);
  void onMemberOp(unsigned die_index, const OpDescriptor& op);
  void onSenseBeat();
  void onLlrBeat();
  void finishLlrPacket();
  void onSoftReport(const Report& report);
  bool refineMayHaveTimedOut(const SoftTail& t) const;
  bool refineReadError(const RefineRecord& record) const;
  void closeRefinement(SoftTail& t, const JobModel& j, unsigned status);
  void checkSoftQuiet(unsigned tag, int generation, const std::string& what);
  bool checkSoftCompletion(const Completion& c, JobModel* job);
  void noteLadderEnd(unsigned ctx);
  void judgeSoftCount(const Completion& c, const JobModel& job);
  void driveSoft();
  void sampleSoft();
  bool forcedFault(unsigned die_index, unsigned type, unsigned& fault, bool* send_data = nullptr,
                   unsigned* status_delay = nullptr);
  SoftTail& beginSoftTail(unsigned ctx, JobModel& job, unsigned die_index);
  void onSoftOp(const OpDescriptor& op, JobModel& job);
  void onSoftStatus(unsigned ctx, bool ok);
  void stopSoftStep(unsigned ctx, SoftTail& tail, SoftStop why, uint64_t usec);
  void tickSoft();
  bool readoutReached(const SoftTail& tail) const;
  void checkDrained(unsigned ctx, const SoftTail& tail, const std::string& what);
  unsigned dutBytes() const { return options.dut_codeword_bits / 8; }
  QlcAddress jobAddress(const JobModel& job, unsigned codeword) const;
  void writeDecoded(const QlcAddress& address, uint64_t buffer);

  std::vector<DieSense> die_sense_;
  std::deque<SensePacket> sense_queue_;
  std::deque<SensePacket> sense_later_;  // packets the channel sends after their status
  bool releaseOpen(const JobModel& job, const SoftTail& tail) const;
  unsigned stepSenses(const SoftTail& tail) const { return tail.senses_granted ? tail.senses_granted : tail.senses; }
  void fixStepSenses(SoftTail& tail, const std::string& who);
  std::map<unsigned, uint64_t> sense_issue_cycle_;  // context -> its last SENSE on m_op
  std::map<unsigned, SensePacket> die_packet_;  // die -> data of its soft DATA_OUT in progress
  bool sense_valid_ = false;
  bool sense_shown_ = false;
  SensePacket sense_current_;
  std::array<int, kSoftSlots> slot_owner_{};
  std::array<int, kSoftSlots> slot_gen_{};
  std::map<unsigned, LevelOffsets> last_read_;  // tag -> die offsets of its last READ
  // m_llr packet being received
  bool llr_open_ = false;
  Wide<3> llr_user_;
  unsigned llr_count_ = 0;
  int llr_tag_ = -1;
  unsigned llr_cw_ = 0;
  std::vector<int8_t> llr_input_;
  std::array<LlrSet, kLlrBins> llr_packet_set_{};  // entries the table could hold since the packet began
  bool llr_packet_settled_ = true;
  bool llr_ready_ = false;
  // s_sdec
  std::vector<Report> soft_reports_;
  bool sdec_valid_ = false;
  Report sdec_current_;

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vrrm_top> dut_;
  LdpcCode code_;
  MinSumDecoder decoder_;
  std::vector<Slot> templates_[8];
  std::vector<Slot> plane_template_;

  uint64_t cycle_ = 0;
  uint64_t usec_ = 0;
  unsigned usec_raw_ = 0;
  uint64_t usec_change_cycle_ = 0;
  bool in_reset_ = true;
  unsigned errors_ = 0;
  uint64_t nonce_ = 1;
  uint64_t token_ = 1;

  // s_req
  std::deque<Request> req_queue_;
  bool req_valid_ = false;
  Request req_current_;
  uint64_t req_handshake_cycle_ = 0;
  uint64_t last_status_cycle_ = 0;
  uint64_t last_completion_cycle_ = 0;
  // s_erase
  std::deque<std::pair<unsigned, unsigned>> erase_queue_;
  bool erase_valid_ = false;
  std::pair<unsigned, unsigned> erase_current_;
  // m_op
  bool op_partial_ = false;
  uint64_t op_first_beat_cycle_ = 0;
  OpDescriptor op_building_;
  bool op_ready_ = false;
  // s_opst
  std::vector<Pending> status_pending_;
  std::deque<Pending> status_queue_;
  bool opst_valid_ = false;
  Pending opst_current_;
  // s_hdec
  std::vector<Report> reports_;
  bool hdec_valid_ = false;
  Report hdec_current_;
  std::map<std::pair<unsigned, unsigned>, unsigned> open_decodes_;  // (ctx, gen) -> count
  // m_cpl
  bool cpl_ready_ = false;
  // APB
  std::deque<ApbOp> apb_queue_;
  bool apb_active_ = false;
  bool apb_access_ = false;
  ApbOp apb_current_;
  // outside models
  std::vector<Die> dies_;
  std::vector<unsigned> release_pending_;
  std::map<unsigned, bool> bound_reported_;
};

}  // namespace rrm_dv
