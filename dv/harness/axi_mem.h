#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

class Vrrm_top;

namespace rrm_dv {

constexpr unsigned kAxiBeatBytes = 32;

enum AxiResp : unsigned { kRespOkay = 0, kRespSlvErr = 2, kRespDecErr = 3 };

struct AxiOptions {
  unsigned stall = 30;            // percent of cycles each ready is low and each response waits
  unsigned read_delay_max = 24;   // cycles from AR to the first R beat
  unsigned write_delay_max = 40;  // cycles from the last W beat to B
  bool always_ready = false;      // every ready high and no response gap
};

// AXI4 slave on m_axi with a sparse byte memory. A write lands in memory only when its
// response is sent, and a read takes its data when its beats are sent, so a read that the
// master issues before an earlier write's response sees the old data.
class AxiMemory {
 public:
  AxiMemory(uint64_t seed, const AxiOptions& options);

  AxiOptions options;
  std::function<void(const std::string&)> report;  // protocol errors go here

  // BUFFER CONTENTS
  uint8_t byte(uint64_t address) const;
  void write(uint64_t address, const uint8_t* data, size_t count);
  std::vector<uint8_t> read(uint64_t address, size_t count) const;
  void clear();  // back to garbage everywhere

  // ERROR INJECTION
  // Bursts that touch [first, last] get this response, once each for `count` bursts.
  struct Injection {
    bool write = false;
    uint64_t first = 0;
    uint64_t last = 0;
    unsigned resp = kRespSlvErr;
    unsigned count = 1;
  };
  std::vector<Injection> injections;

  // PORTS
  void drive(Vrrm_top& dut, bool in_reset);
  void sample(const Vrrm_top& dut, bool in_reset, uint64_t cycle);
  void reset();

  // OBSERVATIONS
  struct Burst {
    bool write = false;
    unsigned id = 0;
    uint64_t address = 0;
    unsigned beats = 0;
    uint64_t cycle = 0;
    unsigned resp = kRespOkay;
  };
  std::vector<Burst> history;
  unsigned errors_sent = 0;
  uint64_t read_beats = 0;
  uint64_t write_beats = 0;
  bool idle() const;
  // True when a burst of this requester (ID bit 3) touched [first, last] at or after `since`
  bool touched(unsigned requester, uint64_t first, uint64_t last, uint64_t since) const;

 private:
  struct WriteBurst {
    unsigned id = 0;
    uint64_t address = 0;
    unsigned beats = 0;
    unsigned received = 0;
    std::vector<uint8_t> data;
    uint64_t due = 0;
    unsigned resp = kRespOkay;
    uint64_t cycle = 0;
  };
  struct ReadBurst {
    unsigned id = 0;
    uint64_t address = 0;
    unsigned beats = 0;
    unsigned sent = 0;
    uint64_t due = 0;
    unsigned resp = kRespOkay;
  };
  struct Handshake {
    bool valid = false;
    uint64_t payload = 0;
  };

  bool stall();
  unsigned injected(bool write, uint64_t address, unsigned beats);
  void checkBurst(bool write, unsigned id, uint64_t address, unsigned len, unsigned size, unsigned burst);
  void hold(Handshake& h, bool valid, bool ready, uint64_t payload, const char* channel);

  std::mt19937_64 rng_;
  uint64_t garbage_seed_;
  std::unordered_map<uint64_t, std::vector<uint8_t>> pages_;  // 4 KiB pages, garbage until written

  struct WriteBeat {
    std::array<uint8_t, kAxiBeatBytes> data{};
    bool last = false;
  };
  void matchWrites(uint64_t cycle);

  std::deque<WriteBurst> aw_queue_;      // addresses waiting for data, in AW order
  std::deque<WriteBeat> w_queue_;        // data beats waiting for their address
  std::vector<WriteBurst> write_wait_;   // complete bursts waiting for their response
  std::vector<ReadBurst> read_wait_;
  bool b_valid_ = false;
  WriteBurst b_current_;
  bool r_valid_ = false;
  int r_index_ = -1;
  bool aw_ready_ = false, w_ready_ = false, ar_ready_ = false;
  Handshake aw_hold_, w_hold_, ar_hold_;
  uint64_t now_ = 0;
};

}  // namespace rrm_dv
