#pragma once

#include <array>
#include <cstdint>
#include <vector>

namespace rrm_dv {

// WIDE VALUES
// A little-endian array of 32-bit words, the layout of a Verilator wide port.
template <unsigned Words>
struct Wide {
  std::array<uint32_t, Words> word{};

  uint64_t get(unsigned lsb, unsigned width) const {
    uint64_t value = 0;
    for (unsigned i = 0; i < width; ++i) {
      const unsigned bit = lsb + i;
      value |= uint64_t((word[bit / 32] >> (bit % 32)) & 1u) << i;
    }
    return value;
  }

  void set(unsigned lsb, unsigned width, uint64_t value) {
    for (unsigned i = 0; i < width; ++i) {
      const unsigned bit = lsb + i;
      const uint32_t mask = 1u << (bit % 32);
      if ((value >> i) & 1u) {
        word[bit / 32] |= mask;
      } else {
        word[bit / 32] &= ~mask;
      }
    }
  }

  bool operator==(const Wide& other) const { return word == other.word; }
  bool operator!=(const Wide& other) const { return word != other.word; }
};

using Beat128 = Wide<4>;

template <typename Port, unsigned Words>
void toPort(Port& port, const Wide<Words>& value) {
  for (unsigned i = 0; i < Words; ++i) port[i] = value.word[i];
}

template <unsigned Words, typename Port>
Wide<Words> fromPort(const Port& port) {
  Wide<Words> value;
  for (unsigned i = 0; i < Words; ++i) value.word[i] = port[i];
  return value;
}

inline uint64_t field(uint64_t value, unsigned lsb, unsigned width) {
  return (value >> lsb) & (width >= 64 ? ~0ULL : ((1ULL << width) - 1));
}

inline int signExtend(uint64_t value, unsigned width) {
  const uint64_t sign = 1ULL << (width - 1);
  value &= (1ULL << width) - 1;
  return int(int64_t(value ^ sign) - int64_t(sign));
}

// STATUS CHECK BYTE
// CRC-8, polynomial 0x07, initial 0, no reflection, no final XOR.
inline uint8_t crc8(const uint8_t* bytes, unsigned count) {
  uint8_t crc = 0;
  for (unsigned i = 0; i < count; ++i) {
    crc ^= bytes[i];
    for (int bit = 0; bit < 8; ++bit) {
      crc = (crc & 0x80) ? uint8_t((crc << 1) ^ 0x07) : uint8_t(crc << 1);
    }
  }
  return crc;
}

// REQUEST
enum ReqKind : unsigned { kKindRead = 0, kKindAbort = 1, kKindReserved = 2 };

struct Request {
  unsigned tag = 0;
  unsigned kind = kKindRead;
  bool host = true;
  unsigned die = 0;
  unsigned plane = 0;
  unsigned page_type = 0;
  unsigned mask = 0xf;
  unsigned block = 0;
  unsigned wordline = 0;
  unsigned budget = 0;
  uint64_t buffer = 0;
  bool last = true;  // s_req_tlast, set on a single read
  // Idle cycles after the previous s_req handshake before the request is offered. Negative
  // leaves the offer to the harness's random gap.
  int pace = -1;

  Beat128 encode() const {
    Beat128 beat;
    beat.set(0, 8, tag);
    beat.set(8, 2, kind);
    beat.set(10, 1, host);
    beat.set(16, 7, die);
    beat.set(24, 2, plane);
    beat.set(26, 2, page_type);
    beat.set(28, 4, mask);
    beat.set(32, 14, block);
    beat.set(48, 10, wordline);
    beat.set(64, 16, budget);
    beat.set(80, 48, buffer);
    return beat;
  }
};

// COMPLETION
enum Status : unsigned {
  kOk = 0,
  kUncorrectable = 1,
  kErased = 2,
  kProgramInterrupted = 3,
  kAborted = 4,
  kOpTimeout = 5,
  kOpError = 6,
  kDeadline = 7,
  kBusError = 8,
};

enum Method : unsigned {
  kMethodFirst = 0,
  kMethodDefault = 1,
  kMethodTable = 2,
  kMethodValley = 3,
  kMethodSoft = 4,
  kMethodXor = 5,
  kMethodNone = 7,
};

const char* statusName(unsigned status);

struct Completion {
  unsigned tag = 0;
  unsigned status = 0;
  unsigned pass = 0;
  unsigned method = 0;
  bool hit = false;
  bool clamp = false;
  bool untrusted = false;
  unsigned reads = 0;
  unsigned table_step = 0;
  bool reserved_clear = true;

  static Completion decode(const Beat128& beat) {
    Completion c;
    c.tag = unsigned(beat.get(0, 8));
    c.status = unsigned(beat.get(8, 4));
    c.pass = unsigned(beat.get(12, 4));
    c.method = unsigned(beat.get(16, 3));
    c.hit = beat.get(19, 1);
    c.clamp = beat.get(20, 1);
    c.untrusted = beat.get(21, 1);
    c.reads = unsigned(beat.get(24, 8));
    c.table_step = unsigned(beat.get(32, 6));
    c.reserved_clear = beat.get(22, 2) == 0 && beat.get(38, 26) == 0 && beat.get(64, 64) == 0;
    return c;
  }
};

// OP DESCRIPTORS
enum OpType : unsigned {
  kOpSetOffsets = 0,
  kOpRead = 1,
  kOpSense = 2,
  kOpDataOut = 3,
  kOpRestore = 4,
  kOpPlaneRead = 5,
};

constexpr unsigned kCtxNone = 511;

struct OpHeader {
  unsigned ctx = 0;
  unsigned gen = 0;
  unsigned seq = 0;
  unsigned type = 0;
  unsigned die = 0;
  unsigned plane = 0;

  static OpHeader decode(uint32_t tuser) {
    OpHeader h;
    h.ctx = tuser & 0x1ff;
    h.gen = (tuser >> 9) & 0xf;
    h.seq = (tuser >> 13) & 0xf;
    h.type = (tuser >> 17) & 0x7;
    h.die = (tuser >> 20) & 0x7f;
    h.plane = (tuser >> 27) & 0x3;
    return h;
  }
};

struct OpDescriptor {
  OpHeader header;
  unsigned channel = 0;
  unsigned beats = 0;
  unsigned slot_count = 0;
  std::array<uint8_t, 16> bytes{};
  // DATA_OUT fields
  unsigned decode_mask = 0;
  unsigned syndrome_mask = 0;
  bool soft = false;
  unsigned soft_fields = 0;
  unsigned step = 0;
  uint64_t buffer = 0;
  unsigned deadline = 0;
  bool reserved_clear = true;
};

struct OpStatus {
  unsigned ctx = 0;
  unsigned gen = 0;
  unsigned seq = 0;
  unsigned type = 0;
  unsigned die = 0;
  unsigned result = 0;

  Beat128 encode(bool corrupt) const {
    Beat128 beat;
    beat.set(0, 9, ctx);
    beat.set(9, 4, gen);
    beat.set(13, 4, seq);
    beat.set(17, 3, type);
    beat.set(20, 7, die);
    beat.set(27, 2, result);
    uint8_t bytes[4];
    for (unsigned i = 0; i < 4; ++i) bytes[i] = uint8_t(beat.get(8 * i, 8));
    uint8_t check = crc8(bytes, 4);
    if (corrupt) check ^= 0x5a;
    beat.set(32, 8, check);
    return beat;
  }
};

// DECODER RESULT
struct DecodeReport {
  unsigned ctx = 0;
  unsigned gen = 0;
  unsigned step = 0;
  unsigned codeword = 0;
  bool pass = false;
  unsigned corrected = 0;
  unsigned syndrome = 0;
  unsigned ones = 0;
  bool syndrome_only = false;

  uint64_t encode() const {
    uint64_t v = 0;
    v |= uint64_t(ctx & 0x1ff);
    v |= uint64_t(gen & 0xf) << 9;
    v |= uint64_t(step & 0x3f) << 13;
    v |= uint64_t(codeword & 0x3) << 19;
    v |= uint64_t(pass) << 21;
    v |= uint64_t(corrected > 4095 ? 4095 : corrected) << 22;
    v |= uint64_t(syndrome > 8191 ? 8191 : syndrome) << 34;
    v |= uint64_t(ones > 65535 ? 65535 : ones) << 47;
    v |= uint64_t(syndrome_only) << 63;
    return v;
  }
};

// REGISTER MAP
namespace reg {
constexpr uint16_t kId = 0x000;
constexpr uint16_t kBuild = 0x004;
constexpr uint16_t kCtrl = 0x008;
constexpr uint16_t kBank = 0x00c;
constexpr uint16_t kStepBudget = 0x010;
constexpr uint16_t kTimeBudget = 0x014;
constexpr uint16_t kOpTimeout = 0x018;
constexpr uint16_t kDecDeadline = 0x01c;
constexpr uint16_t kTrust = 0x020;
constexpr uint16_t kErasedOnes = 0x024;
constexpr uint16_t kPiOnes = 0x028;
constexpr uint16_t kSched = 0x02c;
constexpr uint16_t kZone0 = 0x030;
constexpr uint16_t kZone1 = 0x034;
constexpr uint16_t kZone2 = 0x038;
constexpr uint16_t kUsecDiv = 0x03c;
constexpr uint16_t kIrqStatus = 0x040;
constexpr uint16_t kIrqEnable = 0x044;
constexpr uint16_t kDieCmd = 0x048;
constexpr uint16_t kStatus = 0x04c;
constexpr uint16_t kVersion = 0x064;
constexpr uint16_t kWlLast = 0x068;
constexpr uint16_t kInterpCfg = 0x06c;
constexpr uint16_t kTempCfg = 0x07c;
constexpr uint16_t kCounterBase = 0x080;
constexpr uint16_t kDieTemp = 0x100;  // four dies a word, 32 words
constexpr uint16_t kDieTempEnd = 0x180;
constexpr uint16_t kPlaneCfg = 0x180;

constexpr uint16_t kRetry = 0x4000;
constexpr uint16_t kRetryLength = 0x5000;
constexpr uint16_t kLevelMap = 0x5040;
constexpr uint16_t kTemplate = 0x5200;
constexpr uint16_t kTemplateLength = 0x5400;
constexpr uint16_t kTempCoef = 0x5d00;  // k_L at 4 * L, signed in [7:0]
constexpr uint16_t kPlaneTemplate = 0x5e00;
constexpr uint16_t kPlaneTemplateLength = 0x5e40;

constexpr uint32_t kIdValue = 0x52524d01;
constexpr uint32_t kVersionValue = 0x00000103;  // release 1.3
constexpr uint32_t kWlLastReset = 1023;
constexpr uint32_t kInterpCfgReset = 0x200;
constexpr uint32_t kInterpCfgFields = 0xf03;
constexpr uint32_t kInterpEnable = 1u << 0;
constexpr uint32_t kInterpEdge = 1u << 1;
constexpr uint32_t kTempCfgReset = 0x1900;  // disabled, T_ref 25
constexpr uint32_t kTempCfgFields = 0xff01;
constexpr uint32_t kTempEnable = 1u << 0;
constexpr unsigned kTempRefLsb = 8;
constexpr int kDieTempReset = 25;
constexpr unsigned kDieTempWords = 32;
constexpr unsigned kInterpMinConfShift = 8;
constexpr uint32_t kPlaneCfgReset = 0x1000;  // one set of offsets per die, gap 16
constexpr uint32_t kPlaneCfgFields = 0xff01;
constexpr uint32_t kPlaneIndependent = 1u << 0;
constexpr unsigned kPlaneGapLsb = 8;
}  // namespace reg

enum Counter : unsigned {
  kCntRequests = 0,
  kCntCompletions = 1,
  kCntDupTag = 2,
  kCntBadReq = 3,
  kCntStaleStatus = 4,
  kCntCorruptStatus = 5,
  kCntOpTimeout = 6,
  kCntOpError = 7,
  kCntStaleDecode = 8,
  kCntUntrusted = 9,
  kCntParity = 10,
  kCntClamp = 11,
  kCntHit = 12,
  kCntMiss = 13,
  kCntUpdateDrop = 14,
  kCntStaleSense = 15,
  kCounters = 16,
};

constexpr unsigned kCntPredClamp = 26;  // prediction clamps, checked apart from the model's count array
constexpr unsigned kCntPlaneOps = 27;     // READs that end a multi-plane operation
constexpr unsigned kCntPlaneSingle = 28;  // reads of a packet taken singly

enum IrqBit : unsigned {
  kIrqDupTag = 0,
  kIrqOpTimeout = 1,
  kIrqCorruptStatus = 2,
  kIrqParity = 3,
  kIrqOpError = 4,
  kIrqUntrusted = 5,
  kIrqBadReq = 6,
};

enum DieCommand : unsigned { kDieInvalidate = 1, kDieRestore = 2, kDieRelease = 3 };

// TEMPLATE SLOTS
enum SlotKind : unsigned { kSlotConst = 0, kSlotAddr = 1, kSlotLevel = 2, kSlotDelta = 3 };

struct Slot {
  unsigned kind = kSlotConst;
  unsigned value = 0;
  bool sign_magnitude = false;
  unsigned width = 8;
  unsigned shift = 0;

  uint32_t encode() const {
    return (value & 0xff) | ((kind & 7) << 8) | (uint32_t(sign_magnitude) << 11) |
           (((width - 1) & 7) << 12) | ((shift & 7) << 15);
  }
};

}  // namespace rrm_dv

// VALLEY SEARCH REGISTER
namespace rrm_dv {
namespace reg {
constexpr uint16_t kValleyCfg = 0x054;
constexpr uint16_t kValleySat = 0x060;
}  // namespace reg
constexpr uint32_t kValleyCfgFields = 0x0f0f71f7;  // probes, spacing, enable, steering reads and jumps
}  // namespace rrm_dv
