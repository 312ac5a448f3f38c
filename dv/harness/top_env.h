#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "ldpc.h"
#include "qlc_channel.h"
#include "ref_model.h"
#include "rrm_fields.h"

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
  // sequencer and decoder timing, cycles
  unsigned set_min = 4, set_max = 24;
  unsigned read_min = 20, read_max = 80;
  unsigned data_out_min = 8, data_out_max = 40;
  unsigned decode_min = 10, decode_max = 160;
  FaultRates faults;
  ScalarConfig config;
  uint64_t watchdog = 3000000;
  bool verbose = false;
};

struct OpRecord {
  uint64_t cycle = 0;
  OpHeader header;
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

  // FIRMWARE
  void apbWrite(uint16_t address, uint32_t data, std::function<void(bool)> done = nullptr,
                unsigned strobe = 0xf);
  void apbRead(uint16_t address, std::function<void(uint32_t, bool)> done);
  bool apbIdle() const { return apb_queue_.empty() && !apb_active_; }
  bool apbDrain(uint64_t max_cycles = 100000);
  uint32_t readRegister(uint16_t address, bool* error = nullptr);
  void writeScalars(const ScalarConfig& config);
  void loadTables(const TableBank& bank);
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
  bool irq() const;
  bool opstAccepted() const { return !opst_valid_ && status_queue_.empty(); }
  bool hdecAccepted() const { return !hdec_valid_ && reports_.empty(); }
  bool apbBusy() const { return apb_active_; }

  // CHECKS
  void error(const std::string& message);
  unsigned errors() const { return errors_; }
  bool checkCounters();
  void checkBounds();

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
  unsigned dropped_decodes = 0;
  unsigned late_statuses = 0;
  unsigned timeouts_injected = 0;
  unsigned corrupt_injected = 0;
  unsigned errors_injected = 0;
  bool hold_status = false;  // sequencers keep every status back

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
  };
  struct Die {
    LevelOffsets offsets{};
    bool buffer_full = false;
    OpDescriptor buffered;
    bool busy = false;
    OpDescriptor current;
    uint64_t finish = 0;
    unsigned fault = 0;
    uint64_t token = 0;
    // the block's knowledge of the die's levels, as the ports show it
    unsigned known_mask = 0;
    LevelOffsets known{};
    unsigned issue_mask = 0;
    LevelOffsets issue_values{};
    bool issue_faulted = false;
    // block's view of the outstanding op
    bool outstanding = false;
    uint64_t issue_cycle = 0;
    OpHeader issue_header;
    // out of service window
    bool out_of_service = false;
    uint64_t service_end = 0;
    // last READ
    bool read_valid = false;
    QlcAddress read_address;
    LevelOffsets read_offsets{};
    uint64_t read_nonce = 0;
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
                  unsigned* level_mask);
  void startDecodes(unsigned die_index, const OpDescriptor& op);
  unsigned decodeLevels(const OpDescriptor& op, LevelOffsets& values) const;
  void trackIssue(Die& die, const OpDescriptor& op, const JobModel* job);
  void advanceModels();
  unsigned pick(unsigned min, unsigned max);
  bool chance(unsigned per_100000);
  unsigned percent() { return unsigned(rng() % 100); }
  void markDieFault(unsigned die, uint64_t until);
  uint64_t usecCycles(uint64_t us) const { return us * model.config.usec_div; }
  void clearOutsideModels();

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vrrm_top> dut_;
  LdpcCode code_;
  MinSumDecoder decoder_;
  std::vector<Slot> templates_[8];

  uint64_t cycle_ = 0;
  uint64_t usec_ = 0;
  unsigned usec_raw_ = 0;
  bool in_reset_ = true;
  unsigned errors_ = 0;
  uint64_t nonce_ = 1;
  uint64_t token_ = 1;

  // s_req
  std::deque<Request> req_queue_;
  bool req_valid_ = false;
  Request req_current_;
  // s_erase
  std::deque<std::pair<unsigned, unsigned>> erase_queue_;
  bool erase_valid_ = false;
  std::pair<unsigned, unsigned> erase_current_;
  // m_op
  bool op_partial_ = false;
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
