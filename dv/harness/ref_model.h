#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <string>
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
};

enum DecodeClass : unsigned {
  kClassPass = 0,
  kClassFail = 1,
  kClassUntrusted = 2,
  kClassErased = 3,
  kClassInterrupted = 4,
};

// CACHE KEY
struct ZoneKey {
  unsigned die = 0;
  unsigned block = 0;
  unsigned zone = 0;
  bool operator<(const ZoneKey& o) const {
    if (die != o.die) return die < o.die;
    if (block != o.block) return block < o.block;
    return zone < o.zone;
  }
};

// One way the job may be running. A job keeps several only while an outcome that the
// specification leaves free (lookup against a concurrent update) is still open.
struct Ladder {
  bool hit = false;
  LevelOffsets hit_offsets{};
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
  // current step
  bool read_seen = false;
  bool data_out_seen = false;
  unsigned step_mask = 0;
  unsigned resolved = 0;
  bool erased = false;
  bool interrupted = false;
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
  bool erased_after_lookup = false;
  unsigned blkgen = 0;
};

struct CacheEntry {
  LevelOffsets offsets{};
  std::array<bool, kPageTypes> valid{};
  unsigned blkgen = 0;
  uint64_t written_cycle = 0;
  // previous contents, visible to lookups inside the update window
  bool had_previous = false;
  LevelOffsets previous_offsets{};
  std::array<bool, kPageTypes> previous_valid{};
};

class RefModel {
 public:
  RefModel();

  // Firmware state, written by the harness as its APB writes complete
  ScalarConfig config;
  std::array<TableBank, 2> banks;
  unsigned active_bank = 0;

  // Cycles after an m_cpl handshake during which a lookup may see the old entry
  unsigned update_window = 24;
  // Lookups may miss where the test cannot rule out an eviction
  bool allow_eviction_miss = false;

  unsigned zoneOf(unsigned wordline) const;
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
  std::string expectedDataOut(unsigned tag) const;

  // COMPLETION
  std::string onCompletion(const Completion& completion, uint64_t cycle, uint64_t usec);
  void reset();

  // Expected register counters
  std::array<uint64_t, kCounters> count{};
  uint64_t hit_or_miss_open = 0;
  uint64_t hit_expected = 0;  // lookups where the model held a valid entry

  unsigned classify(bool pass, unsigned corrected, unsigned ones, bool syndrome_only) const;
  LevelOffsets stepOffsets(const Ladder& ladder, const JobModel& job) const;

 private:
  void advance(Ladder& ladder, const JobModel& job) const;
  bool ladderMatches(const Ladder& ladder, const Completion& c, std::string& why) const;
  void applyUpdate(const JobModel& job, const Ladder& ladder, uint64_t cycle);

  std::map<unsigned, JobModel> jobs_;
  std::map<ZoneKey, CacheEntry> cache_;
  std::map<std::pair<unsigned, unsigned>, unsigned> block_generation_;
  std::map<std::pair<unsigned, unsigned>, uint64_t> erase_cycle_;
  std::array<unsigned, 256> ctx_generation_{};
  std::array<bool, 256> generation_known_{};
};

}  // namespace rrm_dv
