#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <map>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "qlc_channel.h"
#include "rrm_fields.h"

namespace rrm_dv {

// FIRMWARE STATE
struct LevelMapEntry {
  unsigned page_type = 0;
  bool polarity = false;
  int minimum = -64;
  int maximum = 63;
  int weight = 0;
};

struct TableBank {
  std::array<std::array<LevelOffsets, 48>, kPageTypes> retry{};
  std::array<unsigned, kPageTypes> length{};
  std::array<LevelMapEntry, kQlcLevels> level_map{};
  std::array<std::vector<Slot>, 8> templates;
  std::array<int, kQlcLevels> temp_coef{};  // k_L, 1/64 step per degree
  std::vector<Slot> plane_read;             // PLANE_READ template

  std::vector<unsigned> pageLevels(unsigned page_type) const;
};

struct ScalarConfig {
  unsigned ctrl = 0;
  unsigned step_budget = 8;
  unsigned time_budget = 10000;
  unsigned op_timeout = 200;
  unsigned dec_deadline = 100;
  unsigned trust = 400;
  unsigned erased_ones = 36800;
  unsigned pi_ones = 64;
  unsigned sched = 0x1008;
  std::array<unsigned, 3> zone = {192, 384, 576};
  unsigned usec_div = 320;
  unsigned valley_cfg = 0x123;
  unsigned valley_sat = 0xffff;
  unsigned wl_last = 1023;
  unsigned interp_cfg = 0x200;
  unsigned temp_cfg = 0x1900;
  unsigned plane_cfg = 0x1000;
  unsigned die_count = 128;  // DIE_COUNT of the build
  std::array<int, 128> die_temp;

  ScalarConfig() { die_temp.fill(25); }

  unsigned valleyProbes() const { return std::min(5u, std::max(3u, valley_cfg & 7u)); }
  int valleySpacing() const { return (valley_cfg >> 4) & 15u ? int((valley_cfg >> 4) & 15u) : 1; }
  bool valleyEnabled() const { return (valley_cfg >> 8) & 1u; }
  unsigned valleySteerReads() const { return (valley_cfg >> 12) & 7u; }
  int valleyFirstJump() const { return (valley_cfg >> 16) & 15u ? int((valley_cfg >> 16) & 15u) : 1; }
  int valleyLargestJump() const { return (valley_cfg >> 24) & 15u ? int((valley_cfg >> 24) & 15u) : 1; }
  bool planeIndependent() const { return plane_cfg & 1u; }
  unsigned planeGap() const { return (plane_cfg >> 8) & 0xffu ? (plane_cfg >> 8) & 0xffu : 1u; }
};

// ZONE0 to ZONE2, WL_LAST, INTERP_CFG, TEMP_CFG and DIE_TEMP as a request sees them. A write
// reaches requests taken from the fourth cycle after its APB access cycle.
struct IntakeRegisters {
  std::array<unsigned, 3> zone = {192, 384, 576};
  unsigned wl_last = 1023;
  unsigned interp_cfg = 0x200;
  unsigned temp_cfg = 0x1900;
  std::array<int, 128> die_temp;

  IntakeRegisters() { die_temp.fill(25); }
  bool tempEnabled() const { return temp_cfg & 1u; }
  int tempRef() const { return int(int8_t(uint8_t(temp_cfg >> 8))); }
  // T_die - T_ref of a die, 0 with compensation disabled
  int tempDelta(unsigned die) const { return tempEnabled() ? die_temp[die & 127] - tempRef() : 0; }

  bool interpEnabled() const { return interp_cfg & 1u; }
  bool edgeEnabled() const { return (interp_cfg >> 1) & 1u; }
  unsigned minConfidence() const { return (interp_cfg >> 8) & 15u; }
  unsigned zoneOf(unsigned wordline) const;
};

// Neighbour and weight of a read at one wordline
struct Interpolation {
  bool neighbour = false;
  bool extrapolate = false;  // the neighbour lies on the read's other side
  unsigned zone = 0;
  unsigned other = 0;  // the neighbour's zone
  unsigned weight = 0;  // t, sixteenths
};

Interpolation interpolationOf(const IntakeRegisters& registers, unsigned wordline);
// z + round((n - z) * t / 16) on the levels of the mask, halves away from zero
LevelOffsets interpolate(const LevelOffsets& zone, const LevelOffsets& neighbour, unsigned weight, unsigned levels);

// PREDICTED READS
using WideLevels = std::array<int, kQlcLevels>;

// z + r or, extrapolating, z - r, at full width on the levels of the mask. Other levels keep z.
WideLevels predictLevels(const LevelOffsets& zone, const LevelOffsets& neighbour, unsigned weight, bool extrapolate,
                         unsigned levels);
// Below the legal minimum reads the minimum, otherwise above the maximum reads the maximum.
// Sets clamped when any level of the mask moved.
LevelOffsets clampToRange(const WideLevels& values, const std::array<LevelMapEntry, kQlcLevels>& level_map,
                          unsigned levels, bool& clamped);

// TEMPERATURE COMPENSATION
// sat7(round(k * delta / 64)), halves away from zero
int temperatureTerm(int coefficient, int delta);
// The term of every level for a bank's coefficients
WideLevels temperatureTerms(const std::array<int, kQlcLevels>& coefficients, int delta);

// DRAIN SPAN
// A write that lowers DEC_DEADLINE holds the drain span at its value before the write
// until the write's microsecond plus that value plus 1. Times are whole microseconds since
// reset, so the modulo 2^16 of usec_count does not apply here.
struct DrainSpan {
  bool held = false;
  unsigned held_value = 0;
  uint64_t end_usec = 0;

  unsigned at(unsigned dec_deadline, uint64_t usec) const {
    return held && usec < end_usec ? std::max(held_value, dec_deadline) : dec_deadline;
  }
  void write(unsigned old_dec_deadline, unsigned new_dec_deadline, uint64_t usec) {
    if (new_dec_deadline >= old_dec_deadline) return;
    held_value = at(old_dec_deadline, usec);
    end_usec = usec + held_value + 1;
    held = true;
  }
};

enum DecodeClass : unsigned {
  kClassPass = 0,
  kClassFail = 1,
  kClassUntrusted = 2,
  kClassErased = 3,
  kClassInterrupted = 4,
};

// HISTORY CACHE
constexpr unsigned kCacheWays = 8;
constexpr unsigned kCacheSetBits = 10;
constexpr unsigned kGenerationSlotBits = 11;

unsigned cacheKey(unsigned die, unsigned block, unsigned zone);
unsigned cacheSet(unsigned key);
unsigned generationSlot(unsigned die, unsigned block);

struct CacheWay {
  bool valid = false;
  unsigned key = 0;
  std::array<bool, kPageTypes> page_valid{};
  LevelOffsets offsets{};
  unsigned confidence = 0;
  unsigned age = 0;
  bool operator==(const CacheWay& o) const {
    return valid == o.valid && key == o.key && page_valid == o.page_valid && offsets == o.offsets &&
           confidence == o.confidence && age == o.age;
  }
};

using CacheSet = std::array<CacheWay, kCacheWays>;

struct CacheOp {
  uint64_t time = 0;
  bool erase = false;
  unsigned die = 0;
  unsigned block = 0;
  // update fields
  unsigned key = 0;
  unsigned page_type = 0;
  unsigned levels = 0;  // mask of the page type's levels
  LevelOffsets offsets{};
  uint64_t lookup_time = 0;
  bool optional = false;  // the block may or may not send it
};

struct CacheLookup {
  bool hit = false;
  LevelOffsets offsets{};
  unsigned confidence = 0;
  bool operator==(const CacheLookup& o) const {
    return hit == o.hit && (!hit || (offsets == o.offsets && confidence == o.confidence));
  }
};

// The cache of one build, kept as the set of contents that the specification allows.
// Each set keeps the candidate contents before a short log of recent updates and erases,
// and every order of that log which the landing delay allows is replayed on demand.
class CacheModel {
 public:
  // Cycles an update or erase may take from its port handshake until it lands
  unsigned landing_window = 24;

  void reset();
  std::vector<CacheLookup> lookup(unsigned key, unsigned page_type, uint64_t now);
  void update(const CacheOp& op, uint64_t now);
  void erase(unsigned die, unsigned block, uint64_t now);
  // Lands every logged operation, for counter checks at the end of a run
  void settle();
  // Clears the way that holds a key, as a parity error and its clean-up do, once every
  // operation on its set has landed. Returns the way, or -1 when the set is still open or
  // its contents do not agree on one way.
  int failWay(unsigned key, uint64_t now);
  // As failWay, and the set then holds a tag parity error that every lookup reading it
  // finds, until a clean-up or an update of the set removes it
  int poisonWay(unsigned key, uint64_t now);
  // 0 clean, 1 failed, 2 either (a clean-up may or may not have landed)
  int parityState(unsigned set, uint64_t now) const;
  void cleanParity(unsigned set, uint64_t now);
  // Whether an update or erase of the set may have landed at or after `since`
  bool changedSince(unsigned set, uint64_t since) const;

  uint64_t drops = 0;          // updates dropped for a moved generation
  uint64_t drops_open = 0;     // updates that the landing order may or may not drop
  // Coverage tallies, taken along the handshake order
  uint64_t evictions = 0;      // valid ways taken by an update of another key
  uint64_t merges = 0;         // updates into a present key of another page type
  uint64_t invalidations = 0;  // valid ways cleared by an erase
  size_t largest_candidates = 1;
  std::string fault;           // set when the model gives up on a set

 private:
  struct SetLog {
    std::vector<CacheSet> base;
    std::vector<CacheOp> ops;
  };

  static CacheSet freshSet();
  SetLog& log(unsigned set);
  int generationDrop(const CacheOp& op) const;  // 0 kept, 1 dropped, 2 either
  int dropState(const CacheOp& op) const;       // as generationDrop, with optional updates
  void apply(std::vector<CacheSet>& states, const CacheOp& op, bool count);
  std::vector<CacheSet> replay(const SetLog& log, size_t count, std::vector<std::vector<CacheSet>>* views,
                               uint64_t view_from);
  void collapse(unsigned set, uint64_t now);

  std::unordered_map<unsigned, SetLog> sets_;
  std::unordered_map<unsigned, std::vector<uint64_t>> slot_erases_;
  std::unordered_map<unsigned, uint64_t> changed_;  // set -> handshake of its last update or erase
  std::unordered_map<unsigned, uint64_t> parity_;   // set -> cycle of its clean-up, kParityHeld while failed
};

// One way the job may be running. A job keeps several only while an outcome that the
// specification leaves free (lookup against a concurrent update) is still open.
struct Ladder {
  bool hit = false;
  LevelOffsets hit_offsets{};
  LevelOffsets first_offsets{};  // the first read after its clamp, hit or miss
  bool first_clamp = false;      // a prediction clamp of the first read
  bool interpolated = false;     // the neighbour qualified
  bool extrapolated = false;     // and lies on the read's other side
  bool generation_valid = true;
  unsigned method = kMethodFirst;
  unsigned table_step = 0;
  LevelOffsets offsets{};
  unsigned passed = 0;
  unsigned failing = 0;
  bool failed_once = false;
  bool clamp = false;
  bool step_clamp = false;
  bool untrusted = false;
  unsigned reads = 0;
  unsigned ran_method = kMethodNone;  // stage and table step of the last step whose READ ran
  unsigned ran_table_step = 0;
  bool terminal = false;
  unsigned status = kOk;
  LevelOffsets pass_offsets{};
  // valley search
  unsigned fixed = 0;  // codewords of the mask that failed the first read
  struct StepRecord {
    LevelOffsets offsets{};
    uint64_t metric = 0;
    int64_t disparity = 0;
    bool complete = true;
    bool table = false;    // a table step
    unsigned decoded = 0;  // codewords of the step with metrics
    std::array<unsigned, kCodewordsPerPage> syndrome{};
    std::array<unsigned, kCodewordsPerPage> ones{};
  };
  std::vector<StepRecord> records;  // every ended step from the first failed read on
  size_t minimum_from = 0;          // first record of the running minimum
  bool in_valley = false;
  bool final_read = false;
  bool repeat = false;            // the second read at the estimate
  bool estimate_earlier = false;  // the estimate equals the base, a probe or the running minimum
  bool estimate_logged = false;   // in valley_estimates, also when a die-invalidate repeats its read
  bool after_pass = false;        // entered on a pass at the defaults or a table step
  bool passed_before_final = false;  // every codeword had passed when the estimate was read
  uint64_t passed_usec = 0;       // microsecond at which the last failing codeword passed
  // VALLEY_CFG and VALLEY_SAT as the search started
  unsigned valley_probes = 3;
  int valley_spacing = 1;
  unsigned steer_reads = 0;
  int first_jump = 1;
  int largest_jump = 1;
  uint64_t saturated_at = 0;  // threshold times the fixed set's codeword count
  // steering, t in sixteenths from the origin S
  struct LinePoint {
    int t16 = 0;
    size_t record = 0;
  };
  bool steering = false;
  LevelOffsets steer_origin{};
  std::vector<LinePoint> line;
  int steer_t16 = 0;
  // fit around the base B, positions in spacings
  struct Probe {
    int position = 0;
    bool has_metric = true;
    uint64_t metric = 0;
    LevelOffsets offsets{};
  };
  LevelOffsets base_offsets{};
  std::vector<Probe> samples;  // the base first, then the probes in reading order
  int first_side = 1;
  int probe_position = 0;
  unsigned probes_done = 0;
  LevelOffsets valley_offsets{};
  bool fallback = false;
  // The search of a job whose codewords have all passed ends early on an op fault of one of
  // its steps. The ladder is kept as it stood at the job's first op fault, because decodes of
  // a timed-out DATA_OUT still reach the model and the block leaves them out.
  bool fault_seen = false;
  bool passed_at_fault = false;
  unsigned reads_at_fault = 0;
  bool clamp_at_fault = false;
  bool clamp_open_at_fault = false;  // the faulted step's valley read had not gone out
  // current step
  bool step_op_sent = false;  // an op of the step went out on m_op
  bool read_seen = false;
  bool data_out_seen = false;
  unsigned step_mask = 0;
  unsigned resolved = 0;
  bool erased = false;
  bool interrupted = false;
  std::array<unsigned, kCodewordsPerPage> syndrome{};
  std::array<unsigned, kCodewordsPerPage> ones{};
  unsigned metric_have = 0;

  // In the valley search with every codeword passed, so that the rest of the search serves
  // the cache update alone
  bool passedSearch() const { return in_valley && failing == 0 && !terminal; }

  // Codewords of the fixed set that passed since the first read. A codeword that passed at
  // the first read is never decoded again.
  unsigned syndromeMask() const { return failed_once ? passed & fixed : 0; }
};

struct JobModel {
  Request request;
  unsigned zone = 0;
  unsigned bank = 0;
  uint64_t accept_cycle = 0;
  uint64_t accept_usec = 0;
  uint64_t deadline_usec = 0;
  int generation = -1;
  int last_step_number = -1;
  std::vector<Ladder> ladders;
  bool abort_seen = false;
  uint64_t abort_cycle = 0;
  bool op_fault = false;   // an op of this job timed out or was not answered in time
  bool op_error = false;   // a sequencer reported failure for an op of this job
  bool die_fault = false;  // its die was out of service while it lived
  int data_out_dec = -1;   // DEC_DEADLINE at its last DATA_OUT
  uint64_t ladder_end_cycle = 0;  // when a ladder of the job first ended UNCORRECTABLE
  unsigned cache_key = 0;
  bool lookup_open = false;  // the lookup may have hit or missed
  Interpolation interpolation;
  int temp_delta = 0;  // T_die - T_ref as sampled, 0 when disabled
  WideLevels term{};   // c_L of every level, kept until the job completes
  bool member = false;  // an XOR member read, whose ladder counts in no tally
  int group = -1;      // multi-plane group while the job is one of its members
  bool grouped = false;  // it joined a group, which lengthens its completion bound
  unsigned place = 0;  // order of arrival in the group
  bool op_error_open = false;  // joined about when its group step failed, so OP_ERROR is allowed
};

// MULTI-PLANE READS
constexpr unsigned kGroupSlots = 128;
constexpr unsigned kPlaneGroupMembers = 4;
// Cycles from a slot's release to the cycle in which intake can surely allocate it again
constexpr uint64_t kSlotReturn = 16;
// A read that joins this close to the status that ends its group step may reach the
// scheduler before or after the end
constexpr uint64_t kJoinWindow = 8;

struct GroupMember {
  unsigned tag = 0;
  unsigned plane = 0;
  uint64_t join_cycle = 0;
  bool open = false;          // the read may have joined or been taken singly
  bool hit = false;           // its lookup hit for sure
  bool may_leave = false;     // an abort or deadline came before the group's first op
  bool left = false;          // it left before the group's READ
  bool set_offsets = false;   // a SET_OFFSETS of the group step carried it
  bool in_operation = false;  // its PLANE_READ or READ went out
  bool data_out = false;      // its DATA_OUT went out
  bool done = false;          // no longer in the group, for sure
  bool maybe_done = false;    // it may have left already
  uint64_t done_cycle = 0;
};

enum class GroupClose : unsigned { kOpen, kLast, kFourth, kGap, kReset };

struct PlaneGroup {
  unsigned id = 0;
  unsigned die = 0;
  unsigned wordline = 0;
  unsigned page_type = 0;
  unsigned bank = 0;
  bool host = true;
  bool certain = true;  // its slot was free for sure, so the group exists
  std::vector<GroupMember> members;
  uint64_t open_cycle = 0;
  GroupClose close = GroupClose::kOpen;
  bool close_open = false;    // an open member may have been its fourth, which closes it
  uint64_t close_cycle = 0;
  uint64_t closing_read = 0;  // handshake of its s_req_tlast member or fourth member, 0 if none
  bool first_op = false;
  uint64_t first_op_cycle = 0;
  int last_set_place = -1;
  std::vector<unsigned> operation;  // places in PLANE_READ and READ order
  bool read = false;
  size_t data_outs = 0;
  bool ended = false;  // the step ended on an error, a timeout or a die-invalidate
  bool loose = false;  // a die-invalidate may have met it before its first op
  bool die_idle = false;

  bool closed() const { return close != GroupClose::kOpen; }
};

struct GroupRecord;
GroupRecord recordOf(const PlaneGroup& group);

// A group as it was freed
struct GroupRecord {
  unsigned die = 0;
  unsigned members = 0;
  unsigned operation = 0;  // members read by its multi-plane operation
  GroupClose close = GroupClose::kOpen;
  uint64_t closing_read = 0;
  bool first_op = false;
  uint64_t first_op_cycle = 0;
  bool all_hit = false;
  bool die_idle = false;
  bool ended = false;
};

class RefModel {
 public:
  RefModel();

  // Firmware state, written by the harness as its APB writes complete
  ScalarConfig config;
  DrainSpan drain;
  unsigned drainSpan(uint64_t usec) const { return drain.at(config.dec_deadline, usec); }
  std::array<TableBank, 2> banks;
  unsigned active_bank = 0;
  // A commit whose APB access completed at a cycle makes the shadow bank active
  void commitBank(uint64_t cycle);

  CacheModel cache;

  // The valley search follows the table steps when VALLEY_CFG.enable is set. Clearing this
  // ends the ladder after the table steps whatever the register holds, for a build
  // without the valley tracker.
  bool valley_built = true;
  unsigned codeword_bits = 36864;  // CW_BITS of the block, for the disparity

  // VALLEY OBSERVATIONS
  struct ValleyEstimate {
    Request request;
    LevelOffsets offsets{};  // the offsets the die held at the final read
    bool fallback = false;
    bool earlier = false;  // the estimate equalled the base, a probe or the running minimum
    bool passed_before = false;  // every codeword had passed before this read
    bool after_pass = false;     // the search began on a pass at the defaults or a table step
  };
  std::vector<ValleyEstimate> valley_estimates;
  struct ValleyTally {
    unsigned searches = 0;
    unsigned probes = 0;
    unsigned first_up = 0;    // first probe at +s
    unsigned first_down = 0;  // first probe at -s
    unsigned first_by_flank = 0;     // first probe side from the flanking metrics
    unsigned first_by_disparity = 0;  // from the base's disparity
    unsigned fits = 0;
    unsigned concave = 0;     // both neighbours, curvature zero or less
    unsigned missing = 0;     // a neighbour missing or without a metric
    unsigned clamped = 0;     // searches with a clamped read
    unsigned at_earlier = 0;  // estimate equal to the base, a probe or the running minimum
    unsigned repeats = 0;     // second reads at the estimate
    unsigned pass_probe = 0;  // last failing codeword passed at a probe
    unsigned pass_final = 0;
    unsigned pass_repeat = 0;
    unsigned after_pass = 0;      // searches begun on a pass at the defaults or a table step
    unsigned after_defaults = 0;  // of those, at the defaults after a failed hit
    unsigned passed_complete = 0;  // OK at the estimate with every codeword passed before it
    unsigned ended_early = 0;     // OK with no update after an op fault or the deadline
    unsigned ended_fault = 0;     // of those, on an op fault
    // steering
    unsigned steered = 0;          // searches whose steering ran
    unsigned steering_reads = 0;
    unsigned first_jumps = 0;
    unsigned secants = 0;
    unsigned guard_jumps = 0;      // largest jump without a division
    unsigned bracketed = 0;        // candidate outside the bracket, midpoint taken
    unsigned end_below = 0;        // read under the saturation threshold
    unsigned end_balanced = 0;     // disparity zero
    unsigned end_reads = 0;        // steering reads used up
    unsigned end_bracket = 0;      // bracket ends 1/16 apart
    unsigned end_no_change = 0;    // move changes no level
    unsigned end_no_metric = 0;    // steering read without a metric
    unsigned start_last = 0;       // searches started at the last table step after a saturated ladder
    unsigned start_last_moved = 0;  // of those, searches whose running minimum lay before it
    std::array<unsigned, kPageTypes> start_last_page{};
    unsigned timeouts = 0;         // valley-stage steps without a metric
    unsigned pass_steering = 0;    // a codeword passed at a steering read
    unsigned pass_steering_last = 0;  // the last failing codeword did
  } valley;

  // Zone of a wordline under the latest register writes
  unsigned zoneOf(unsigned wordline) const;

  // Read of a register offset that these models cover (TEMP_CFG, DIE_TEMP, PLANE_CFG and the
  // unmapped ranges 0x0F4 to 0x0FC and 0x184 to 0x3FFC) under the latest writes. Returns
  // false for any other offset.
  bool registerRead(uint16_t address, uint32_t& value, bool& slverr) const;
  // A write of TEMP_CFG or DIE_TEMP into config, false for any other offset. The caller
  // passes its APB access cycle on to intakeWrite.
  bool temperatureWrite(uint16_t address, uint32_t data);
  // Registers of requests taken at a cycle, and a write of ZONE0 to ZONE2, WL_LAST or
  // INTERP_CFG into config whose APB access cycle was access_cycle
  IntakeRegisters intakeRegisters(uint64_t cycle);
  void intakeWrite(uint64_t access_cycle);

  // Cache parity events that lookups raise, in intake order
  struct ParityEvent {
    unsigned die = 0;
    unsigned block = 0;
    unsigned zone = 0;
    unsigned context = 0;
    bool neighbour = false;  // found in the neighbour's set
    bool certain = true;     // false when a clean-up of the set may have landed first
    uint64_t cycle = 0;
  };
  std::vector<ParityEvent> parity_events;
  uint64_t parity_open = 0;  // lookups whose count in COUNTER 10 is open

  // Interpolation tallies over accepted reads that hit
  struct InterpTally {
    uint64_t hits = 0;
    uint64_t neighbour = 0;     // hits with a neighbour zone
    uint64_t applied = 0;       // an interpolating neighbour qualified on every outcome
    uint64_t extrapolated = 0;  // an extrapolating neighbour did
    uint64_t open = 0;          // it qualified on some outcomes only
    uint64_t moved = 0;         // a level moved on every outcome
    uint64_t lower = 0;         // toward the zone below
    uint64_t upper = 0;
    uint64_t extrapolated_lower = 0;  // away from the zone below
    uint64_t extrapolated_upper = 0;
    uint64_t clamped = 0;       // hits whose first read is a prediction clamp on every outcome
    uint64_t confirmed = 0;     // first-read passes after an interpolated or extrapolated first read
  } interp;

  // COUNTER 26, prediction clamps. A first read counts at its lookup and a read at the
  // defaults when its step is handed to the scheduler, which the completion's method shows.
  uint64_t prediction_clamps = 0;
  uint64_t prediction_clamps_open = 0;  // lookups whose outcomes disagree on the clamp

  // MULTI-PLANE READS
  // Packets end and groups close by their gap as time passes
  void tick(uint64_t cycle, uint64_t usec);
  PlaneGroup* groupOf(unsigned tag);
  const std::map<unsigned, PlaneGroup>& groups() const { return groups_; }
  // An op of a live job's step on m_op. Returns an empty string or the reason for a mismatch.
  std::string onGroupOp(unsigned tag, unsigned type, uint64_t cycle);
  // A status taken for an op of a group member, OK or failed
  void onGroupStatus(unsigned tag, unsigned type, bool ok, uint64_t cycle);
  // An op of a member's group step that will time out, at its issue
  void onGroupTimeout(unsigned tag, uint64_t cycle);
  // A die-invalidate of a die that a group step may hold. Returns the members whose step it
  // taints, each with whether an op of its step had gone out. With idle set no op is
  // outstanding, so a group that has sent no op yet may hold the die and may be tainted.
  std::vector<std::pair<unsigned, bool>> taintGroups(unsigned die, bool idle);
  // Slots held for sure, and held or about to return
  void slotsHeld(uint64_t cycle, unsigned& sure, unsigned& most);
  // Whether a PLANE_CFG write in this cycle is refused for the jobs and slots: 0 accepted,
  // 1 refused, 2 either. The dies' ops are the caller's.
  int planeConfigRefused(uint64_t cycle);
  void planeConfigWrite(uint32_t value) { config.plane_cfg = value & reg::kPlaneCfgFields; }

  uint64_t plane_singles = 0;       // COUNTER 28
  uint64_t plane_singles_open = 0;  // reads that it may or may not count
  uint64_t groups_opened = 0;
  uint64_t groups_open_slot = 0;    // first reads whose slot was open
  std::vector<GroupRecord> group_log;
  std::vector<std::string> group_errors;  // mismatches found outside an op, for the harness to report

  bool live(unsigned tag) const { return jobs_.count(tag) != 0; }
  JobModel* job(unsigned tag);
  const std::map<unsigned, JobModel>& jobs() const { return jobs_; }

  // INTAKE
  enum class Intake { kAccepted, kDuplicate, kAbort, kBadRequest };
  Intake request(const Request& request, uint64_t cycle, uint64_t usec);
  void erase(unsigned die, unsigned block, uint64_t cycle);

  // LADDER EVENTS, each returns an empty string or the reason for a mismatch
  std::string onRead(unsigned tag, const LevelOffsets& die_offsets);
  std::string onDataOut(unsigned tag, unsigned mask, unsigned syndrome_mask, unsigned step);
  void onDecode(unsigned tag, unsigned codeword, unsigned decode_class);
  // Initial syndrome weight and ones count of a decode, ahead of its onDecode
  void onDecodeMetrics(unsigned tag, unsigned codeword, unsigned syndrome, unsigned ones);
  // Any op of the job's current step on m_op
  void onStepOp(unsigned tag);
  // An op of the job that will fail or time out, at its issue
  void onOpFault(unsigned tag);
  // A die-invalidate met the job's step while an op of it was outstanding. The step is
  // repeated at the same offsets, and counts as a read when an op of it had gone out.
  void onTaint(unsigned tag, bool op_sent);
  std::string expectedDataOut(unsigned tag) const;

  // XOR MEMBER READS
  // A member read runs the ladder without soft read and XOR recovery, and its intake, lookup
  // and completion do not show at the ports. The harness starts a member with the span in
  // which its intake lay: from the end of its owner's hard ladder to the member's first op.
  // Every register state (boundaries, WL_LAST, INTERP_CFG, TEMP_CFG and DIE_TEMP) and every
  // bank in force in that span gives a candidate job, and every outcome of the lookup at the
  // first op a ladder of it. A member whose zone's or neighbour's set changed in the span, or
  // whose key an earlier member read may have updated, is left unchecked and memberRequest
  // returns false. The member's codeword mask is taken from its first DATA_OUT.
  bool memberRequest(unsigned context, const Request& request, uint64_t from, uint64_t to);
  bool memberModelled(unsigned context) const { return members_.count(context) != 0; }
  // Each returns an empty string or the reason for a mismatch. A member that mismatches is
  // dropped, so that one fault is reported once.
  std::string onMemberRead(unsigned context, const LevelOffsets& die_offsets);
  std::string onMemberDataOut(unsigned context, unsigned mask, unsigned syndrome_mask, unsigned step);
  void onMemberDecodeMetrics(unsigned context, unsigned codeword, unsigned syndrome, unsigned ones);
  void onMemberDecode(unsigned context, unsigned codeword, unsigned decode_class);
  void onMemberTaint(unsigned context, bool op_sent);
  void endMember(unsigned context) { members_.erase(context); }
  struct MemberTally {
    uint64_t members = 0;      // member reads started
    uint64_t modelled = 0;     // of them checked
    uint64_t first_reads = 0;  // READs of a member's first step checked
    uint64_t hits = 0;         // of them after a hit
    uint64_t compensated = 0;  // of them with a non-zero term on a level of the page type
    uint64_t clamped = 0;      // of them a prediction clamp
    uint64_t later_reads = 0;  // READs of later steps checked
  } member_tally;

  // COMPLETION
  std::string onCompletion(const Completion& completion, uint64_t cycle, uint64_t usec);
  void reset();

  // Expected register counters
  std::array<uint64_t, kCounters> count{};
  uint64_t hit_or_miss_open = 0;
  uint64_t hit_expected = 0;  // lookups that must hit
  uint64_t lookups_open = 0;  // lookups that may hit or miss

  unsigned classify(bool pass, unsigned corrected, unsigned ones, bool syndrome_only) const;
  LevelOffsets stepOffsets(const Ladder& ladder, const JobModel& job) const;
  // Whether the job's read at the defaults is a prediction clamp
  bool defaultsClamp(const JobModel& job) const;

 private:
  void advance(Ladder& ladder, const JobModel& job);
  bool startValley(Ladder& ladder, const JobModel& job, bool count);
  bool nextSteeringRead(Ladder& ladder, const JobModel& job, bool count);
  bool proposeSteering(Ladder& ladder, const JobModel& job, int t16, bool count);
  bool startFit(Ladder& ladder, const JobModel& job, bool count);
  bool nextProbe(Ladder& ladder, const JobModel& job, bool count);
  void valleyOffsets(Ladder& ladder, const JobModel& job, const LevelOffsets& origin, int t16);
  bool ladderMatches(const Ladder& ladder, const Completion& c, std::string& why) const;
  bool earlyEndMatches(const Ladder& ladder, const JobModel& job, const Completion& c, uint64_t usec,
                       std::string& why) const;
  bool mustPass(const JobModel& job, unsigned status) const;
  void applyUpdate(const JobModel& job, const Ladder& ladder, uint64_t cycle, bool optional = false);
  Intake intake(const Request& request, uint64_t cycle, uint64_t usec);
  bool groupRead(unsigned tag, bool last, uint64_t cycle);
  void endPacket(uint64_t cycle, GroupClose cause);
  void closeGroup(PlaneGroup& group, uint64_t cycle, GroupClose cause);
  void groupCompletion(const Completion& completion, uint64_t cycle);
  void retireGroups(uint64_t cycle);
  void markMayLeave(PlaneGroup& group);

  struct Packet {
    bool open = false;
    uint64_t last = 0;
    bool first_read = false;  // its first accepted read has arrived
    int group = -1;
  };
  Packet packet_;
  std::map<unsigned, PlaneGroup> groups_;
  unsigned next_group_ = 0;
  uint64_t now_usec_ = 0;

  // First reads of a lookup, added to the job as ladders
  struct FirstReads {
    bool any_hit = false;
    bool any_miss = false;
    bool any_applied = false;  // a neighbour qualified on some outcome
    bool any_flat = false;     // a hit read the entry as it stands on some outcome
    bool all_moved = true;
    bool any_clamp = false;
    bool all_clamp = true;
    bool all_hits_clamp = true;
  };
  FirstReads addFirstReads(JobModel& job, const std::vector<CacheLookup>& outcomes,
                           const std::vector<CacheLookup>& neighbours, bool neighbour_open,
                           unsigned min_confidence) const;
  // Ladder events of one job, a host or background read or a member read
  std::string readStep(JobModel& job, const LevelOffsets& die_offsets);
  std::string dataOutStep(JobModel& job, unsigned mask, unsigned syndrome_mask, unsigned step);
  void decodeMetricsStep(JobModel& job, unsigned codeword, unsigned syndrome, unsigned ones);
  void decodeStep(JobModel& job, unsigned codeword, unsigned decode_class);
  void taintStep(JobModel& job, bool op_sent);

  std::map<unsigned, JobModel> jobs_;
  IntakeRegisters intake_;
  std::vector<std::pair<uint64_t, IntakeRegisters>> intake_pending_;
  // Every register state of intake from the cycle it takes effect, and every active bank
  // from the cycle of its commit, for member reads whose intake the ports do not show
  std::vector<std::pair<uint64_t, IntakeRegisters>> intake_history_;
  std::vector<std::pair<uint64_t, unsigned>> bank_history_;
  struct MemberRead {
    std::vector<JobModel> candidates;
    bool mask_known = false;
  };
  std::map<unsigned, MemberRead> members_;
  std::set<unsigned> member_keys_;  // cache keys of member reads, which may have sent updates
  std::array<unsigned, 256> ctx_generation_{};
  std::array<bool, 256> generation_known_{};
};

}  // namespace rrm_dv
