#include <cmath>
#include <cstdio>
#include <string>

#include "../qlc_channel.h"
#include "../ref_model.h"
#include "test_check.h"

using namespace rrm_dv;

namespace {

// Coefficients of the temperature runs as the test plan fixes them
constexpr std::array<int, kQlcLevels> kPlanCoefficients = {-2, -3, -3, -4, -4, -4, -5, -5,
                                                           -5, -6, -6, -6, -7, -7, -8};

// TERM BY FLOATING POINT
// The quotient of an 8-bit coefficient and a 9-bit difference by 64 is exact in a double,
// and std::round takes halves away from zero.
int floatingTerm(int coefficient, int delta) {
  const double term = std::round(double(coefficient) * double(delta) / 64.0);
  if (term < -64.0) return -64;
  if (term > 63.0) return 63;
  return int(term);
}

// CHANNEL
QlcAddress addressOf(unsigned die, unsigned block, unsigned wordline) {
  QlcAddress address;
  address.die = die;
  address.block = block;
  address.wordline = wordline;
  address.page_type = 3;
  return address;
}

void checkEffectOff(TestCount& count) {
  QlcSettings settings;
  settings.codeword_bits = 4608;
  QlcChannel plain(settings);
  QlcChannel warmed(settings);
  plain.setRetention(3, 40, 3.0);
  warmed.setRetention(3, 40, 3.0);
  warmed.setDieTemperature(3, 70);
  warmed.setProgramTemperature(3, 40, -10);
  const QlcAddress address = addressOf(3, 40, 21);
  const LevelOffsets offsets = retryStep(3);
  const ReadResult a = plain.read(address, offsets, 0, 7);
  const ReadResult b = warmed.read(address, offsets, 0, 7);
  count.check(a.bits == b.bits && a.error_count == b.error_count, "with zero coefficients a die at 70 reads as at 25");
  count.check(plain.minErrorOffsets(address) == warmed.minErrorOffsets(address),
              "with zero coefficients the minimum-error offsets do not move");
}

// Each level's minimum-error offset, measured between a die at -15 and at 65 degrees over
// 24 blocks at each retention setting, moves by k_L / 64 steps per degree within 1 / 64.
// An offset at an end of the field has been cut short and does not measure the movement.
void checkMovement(TestCount& count, const std::array<int, kQlcLevels>& coefficients) {
  QlcSettings settings;
  settings.codeword_bits = 4608;
  settings.temperature_coefficient = temperatureRunCoefficients();
  QlcChannel channel(settings);
  const int cold = -15;
  const int hot = 65;
  const unsigned die = 9;
  std::array<double, kQlcLevels> sum{};
  std::array<unsigned, kQlcLevels> downward{};
  std::array<unsigned, kQlcLevels> samples{};
  for (double retention : {1.0, 3.0, 5.0}) {
    for (unsigned n = 0; n < 24; ++n) {
      const unsigned block = 100 + unsigned(retention) * 100 + n;
      channel.setRetention(die, block, retention);
      channel.setProgramTemperature(die, block, 25);
      const QlcAddress address = addressOf(die, block, (n * 7) % 64);
      channel.setDieTemperature(die, cold);
      const LevelOffsets at_cold = channel.minErrorOffsets(address);
      channel.setDieTemperature(die, hot);
      const LevelOffsets at_hot = channel.minErrorOffsets(address);
      for (unsigned level = 0; level < kQlcLevels; ++level) {
        const bool cut = at_cold[level] == kOffsetMin || at_cold[level] == kOffsetMax || at_hot[level] == kOffsetMin ||
                         at_hot[level] == kOffsetMax;
        if (cut) continue;
        const int movement = int(at_hot[level]) - int(at_cold[level]);
        sum[level] += movement;
        downward[level] += movement < 0 ? 1 : 0;
        ++samples[level];
      }
    }
  }
  for (unsigned level = 0; level < kQlcLevels; ++level) {
    const double measured = samples[level] ? 64.0 * sum[level] / samples[level] / double(hot - cold) : 0.0;
    std::printf("  level %2u: k %d, measured %.2f sixty-fourths of a step per degree, down in %u of %u blocks\n",
                level, coefficients[level], measured, downward[level], samples[level]);
    count.check(samples[level] >= 48, "level " + std::to_string(level) + " has two thirds of its blocks inside the field");
    count.check(std::fabs(measured - coefficients[level]) <= 1.0,
                "level " + std::to_string(level) + " moves by k_L / 64 steps per degree");
    count.check(downward[level] == samples[level], "level " + std::to_string(level) + " moves down on a warmer die");
  }
}

// REFERENCE MODEL
LevelMapEntry rangeOf(unsigned page_type, int minimum, int maximum) {
  LevelMapEntry entry;
  entry.page_type = page_type;
  entry.minimum = minimum;
  entry.maximum = maximum;
  return entry;
}

// The CSB page holds levels 3 and 11 with the whole field, and one table step
void prepareModel(RefModel& model, unsigned temp_cfg, int die_temperature) {
  model.reset();
  model.config = ScalarConfig();
  TableBank& bank = model.banks[0];
  for (unsigned level = 0; level < kQlcLevels; ++level) bank.level_map[level] = rangeOf(2, -64, 63);
  bank.level_map[3] = rangeOf(1, -64, 63);
  bank.level_map[11] = rangeOf(1, -64, 63);
  bank.length = {1, 1, 1, 1};
  bank.retry[1][0] = LevelOffsets{};
  bank.retry[1][0][3] = -60;
  bank.retry[1][0][11] = 50;
  bank.temp_coef = {};
  bank.temp_coef[3] = 127;
  bank.temp_coef[11] = -128;
  model.config.zone = {16, 32, 48};
  model.config.wl_last = 63;
  model.config.interp_cfg = 0x103;  // enable and edge, min_conf 1
  model.config.temp_cfg = temp_cfg;
  // The cases end a job at its pass and read its update there, so the valley search, which
  // would follow a pass at the defaults or a table step, is off
  model.config.valley_cfg &= ~(1u << 8);
  model.config.die_temp[2] = die_temperature;
  model.intakeWrite(0);
}

void teach(RefModel& model, unsigned block, unsigned zone, int level3, int level11, uint64_t& now) {
  CacheOp op;
  op.die = 2;
  op.block = block;
  op.key = cacheKey(2, block, zone);
  op.page_type = 1;
  op.levels = (1u << 3) | (1u << 11);
  op.offsets[3] = int8_t(level3);
  op.offsets[11] = int8_t(level11);
  now += 100;
  op.time = now;
  op.lookup_time = now;
  model.cache.update(op, now);
  now += 100;
}

Request readAt(unsigned tag, unsigned block, unsigned wordline) {
  Request r;
  r.tag = tag;
  r.die = 2;
  r.page_type = 1;
  r.mask = 1;
  r.block = block;
  r.wordline = wordline;
  return r;
}

LevelOffsets csb(int level3, int level11) {
  LevelOffsets offsets{};
  offsets[3] = int8_t(level3);
  offsets[11] = int8_t(level11);
  return offsets;
}

bool step(RefModel& model, unsigned tag, const LevelOffsets& levels, unsigned& step_number, bool pass) {
  const std::string why = model.onRead(tag, levels);
  if (!why.empty()) {
    std::printf("  %s\n", why.c_str());
    return false;
  }
  if (!model.onDataOut(tag, 1, 0, ++step_number).empty()) return false;
  model.onDecode(tag, 0, pass ? kClassPass : kClassFail);
  return true;
}

bool completes(RefModel& model, unsigned tag, unsigned method, bool hit, unsigned reads, unsigned table_step,
               uint64_t time) {
  Completion c;
  c.tag = tag;
  c.status = kOk;
  c.pass = 1;
  c.method = method;
  c.hit = hit;
  c.reads = reads;
  c.table_step = table_step;
  const std::string why = model.onCompletion(c, time, 0);
  if (!why.empty()) std::printf("  %s\n", why.c_str());
  return why.empty();
}

bool entryIs(RefModel& model, unsigned block, unsigned zone, int level3, int level11, unsigned confidence,
             uint64_t& now) {
  now += 100;
  model.cache.settle();
  const std::vector<CacheLookup> outcomes = model.cache.lookup(cacheKey(2, block, zone), 1, now);
  if (outcomes.size() != 1 || !outcomes.front().hit) return false;
  const CacheLookup& entry = outcomes.front();
  return entry.offsets[3] == level3 && entry.offsets[11] == level11 && entry.confidence == confidence;
}

void checkPredictions(TestCount& count) {
  RefModel model;
  uint64_t time = 1000;
  unsigned steps = 0;

  // die 2 at 35 degrees: c_3 = round(1270 / 64) = 20, c_11 = round(-1280 / 64) = -20
  prepareModel(model, 0x1901, 35);
  model.request(readAt(1, 10, 23), time, 0);
  const JobModel* miss = model.job(1);
  count.check(miss && miss->temp_delta == 10 && miss->term[3] == 20 && miss->term[11] == -20,
              "a request samples its die's difference and forms its terms");
  count.check(step(model, 1, csb(20, -20), steps, false), "a miss reads its terms");
  count.check(step(model, 1, csb(-60, 50), steps, true), "the table step adds no term");
  count.check(completes(model, 1, kMethodTable, false, 2, 1, time), "the miss passes at the table step");
  count.check(entryIs(model, 10, 1, -80, 70, 1, time), "the update sends -60 - 20 and 50 + 20 at 8 bits");

  // the entry read at the centre of zone 1 adds its terms back
  model.request(readAt(2, 10, 23), time, 0);
  count.check(step(model, 2, csb(-60, 50), steps, true), "a hit reads z + c");
  count.check(completes(model, 2, kMethodFirst, true, 1, 0, time), "the hit passes at its first read");
  count.check(entryIs(model, 10, 1, -80, 70, 2, time), "the first-read pass confirms z");

  // a miss that passes at its term sends nothing
  model.request(readAt(10, 18, 23), time, 0);
  count.check(step(model, 10, csb(20, -20), steps, true), "a second miss reads its terms");
  count.check(completes(model, 10, kMethodFirst, false, 1, 0, time), "and passes on its first read");
  time += 100;
  model.cache.settle();
  const std::vector<CacheLookup> absent = model.cache.lookup(cacheKey(2, 18, 1), 1, time);
  count.check(absent.size() == 1 && !absent.front().hit, "a miss that passes at its term sends no update");

  // z + c past the field, clamped and counted
  teach(model, 11, 1, 60, -60, time);
  const uint64_t clamps = model.prediction_clamps;
  model.request(readAt(3, 11, 23), time, 0);
  count.check(model.prediction_clamps == clamps + 1, "a hit at 80 and -80 is a prediction clamp");
  count.check(step(model, 3, csb(63, -64), steps, false), "and reads 63 and -64");
  count.check(step(model, 3, csb(20, -20), steps, true), "the read at the defaults after a failed hit reads c");
  count.check(completes(model, 3, kMethodDefault, true, 2, 0, time), "the hit passes at the defaults");
  count.check(entryIs(model, 11, 1, 0, 0, 1, time), "a pass at the defaults sends c - c");

  // extrapolation below the centre of zone 0 from zone 1: z - r + c
  teach(model, 12, 0, 10, -10, time);
  teach(model, 12, 1, 30, -30, time);
  model.request(readAt(4, 12, 0), time, 0);  // t = 7, r = round(20 * 7 / 16) = 9
  const JobModel* edge = model.job(4);
  count.check(edge && edge->ladders.size() == 1 && edge->ladders.front().extrapolated, "wordline 0 extrapolates");
  count.check(step(model, 4, csb(10 - 9 + 20, -10 + 9 - 20), steps, true), "an extrapolated hit reads z - r + c");
  count.check(completes(model, 4, kMethodFirst, true, 1, 0, time), "the extrapolated hit passes");
  count.check(entryIs(model, 12, 0, 10, -10, 2, time), "and confirms the zone's own levels");

  // a live job keeps its term when DIE_TEMP and TEMP_CFG change
  teach(model, 13, 1, 5, -5, time);
  model.request(readAt(5, 13, 23), time, 0);
  model.temperatureWrite(reg::kDieTemp, 0x19191919);
  model.temperatureWrite(reg::kTempCfg, 0x1900);
  model.intakeWrite(time);
  time += 10;
  count.check(step(model, 5, csb(25, -25), steps, false), "the hit of a live job reads z + c");
  count.check(step(model, 5, csb(20, -20), steps, false), "its read at the defaults keeps the term of its lookup");
  count.check(step(model, 5, csb(-60, 50), steps, true), "its table step has no term");
  count.check(completes(model, 5, kMethodTable, true, 3, 1, time), "it passes at the table step");
  count.check(entryIs(model, 13, 1, -80, 70, 1, time), "its update subtracts the term of its lookup");

  // compensation disabled: no term on a miss
  model.request(readAt(6, 14, 23), time, 0);
  const JobModel* disabled = model.job(6);
  count.check(disabled && disabled->term == WideLevels{}, "with enable clear every term is zero");
  count.check(step(model, 6, csb(0, 0), steps, true), "and a miss reads zero");
  count.check(completes(model, 6, kMethodFirst, false, 1, 0, time), "the miss passes");

  // the fourth cycle after the access
  prepareModel(model, 0x1901, 25);
  model.temperatureWrite(uint16_t(reg::kDieTemp), 0x19591919);  // die 2 at 89
  model.intakeWrite(5000);
  model.request(readAt(7, 15, 23), 5003, 0);
  model.request(readAt(8, 15, 23), 5004, 0);
  const JobModel* before = model.job(7);
  const JobModel* after = model.job(8);
  count.check(before && before->term[3] == 0, "a request in the third cycle after the write sees the old value");
  // 127 * 64 / 64 = 127 and -128 * 64 / 64 = -128, both saturated
  count.check(after && after->temp_delta == 64 && after->term[3] == 63 && after->term[11] == -64,
              "a request in the fourth cycle sees the new value, saturated");

  // T_ref below the die: a negative difference
  prepareModel(model, 0x7f01, -128);  // T_ref 127, die at -128
  model.request(readAt(9, 16, 23), time, 0);
  const JobModel* coldest = model.job(9);
  count.check(coldest && coldest->temp_delta == -255 && coldest->term[3] == -64 && coldest->term[11] == 63,
              "a difference of -255 saturates both ways");
}

void checkRegisters(TestCount& count) {
  RefModel model;
  uint32_t value = 0;
  bool slverr = false;
  count.check(model.registerRead(reg::kTempCfg, value, slverr) && value == 0x1900 && !slverr, "TEMP_CFG resets to 0x1900");
  for (unsigned word = 0; word < reg::kDieTempWords; ++word) {
    model.registerRead(uint16_t(reg::kDieTemp + 4 * word), value, slverr);
    if (!count.check(value == 0x19191919 && !slverr, "DIE_TEMP word " + std::to_string(word) + " resets to 25 each"))
      break;
  }
  model.temperatureWrite(reg::kTempCfg, 0xffffffff);
  count.check(model.registerRead(reg::kTempCfg, value, slverr) && value == 0xff01, "TEMP_CFG reads back its fields");
  model.temperatureWrite(uint16_t(reg::kDieTemp + 4), 0x80ff7f01);
  model.registerRead(uint16_t(reg::kDieTemp + 4), value, slverr);
  count.check(value == 0x80ff7f01, "DIE_TEMP reads back four signed bytes");

  model.config.die_count = 6;
  model.temperatureWrite(uint16_t(reg::kDieTemp + 4), 0x11223344);
  model.registerRead(uint16_t(reg::kDieTemp + 4), value, slverr);
  count.check(value == 0x00003344, "bytes of dies at or above DIE_COUNT read 0 and ignore writes");

  for (uint16_t address : {uint16_t(0x0f4), uint16_t(0x0fc), uint16_t(0x184), uint16_t(0x2000), uint16_t(0x3ffc),
                           uint16_t(0x102), uint16_t(0x182), uint16_t(0x07e)}) {
    const bool covered = model.registerRead(address, value, slverr);
    const bool refused = address == 0x07e ? !covered : covered && slverr && value == 0;
    count.check(refused, "offset " + std::to_string(address) + " is refused or left to the map");
  }
  count.check(!model.registerRead(0x0e8, value, slverr), "COUNTER 26 is not a temperature register");
  count.check(!model.registerRead(0x0ec, value, slverr) && !model.registerRead(0x0f0, value, slverr),
              "COUNTER 27 and 28 are left to the map");
  count.check(model.registerRead(reg::kPlaneCfg, value, slverr) && value == reg::kPlaneCfgReset && !slverr,
              "PLANE_CFG reads its reset value");
  count.check(!model.registerRead(reg::kRetry, value, slverr), "the table window is not a temperature register");
}

}  // namespace

int main() {
  TestCount count;

  // TERM ARITHMETIC
  unsigned differing = 0;
  for (int k = -128; k <= 127; ++k) {
    for (int delta = -255; delta <= 255; ++delta) differing += temperatureTerm(k, delta) != floatingTerm(k, delta);
  }
  count.check(differing == 0, "the term matches a floating-point calculation for every coefficient and difference");
  struct Worked {
    int k;
    int delta;
    int term;
  };
  const Worked worked[] = {
      {-128, -255, 63},  {127, 255, 63},   {-128, 255, -64}, {127, -255, -64}, {1, 32, 1},    {-1, 32, -1},
      {1, -32, -1},      {-1, -32, 1},     {3, 32, 2},       {-3, 32, -2},     {1, 31, 0},    {-1, 31, 0},
      {127, 32, 63}, {127, -32, -64},  {-127, 32, -64},  {43, 96, 63},     {-43, 96, -64}, {0, 255, 0},
      {-8, 45, -6},      {-8, -15, 2},     {-2, 45, -1},     {-2, -15, 0},     {5, -1, 0},    {-128, 1, -2},
  };
  for (const Worked& w : worked) {
    count.check(temperatureTerm(w.k, w.delta) == w.term,
                "term of k " + std::to_string(w.k) + " and difference " + std::to_string(w.delta));
  }

  // COEFFICIENTS
  QlcSettings settings;
  settings.temperature_coefficient = temperatureRunCoefficients();
  const std::array<int, kQlcLevels> derived = temperatureLevelCoefficients(settings);
  count.check(derived == kPlanCoefficients, "the derived coefficients are those of the test plan");

  // CHANNEL
  checkEffectOff(count);
  checkMovement(count, derived);

  // REFERENCE MODEL
  checkPredictions(count);
  checkRegisters(count);

  return count.finish();
}
