#include <algorithm>
#include <cstdio>
#include <map>
#include <numeric>
#include <sstream>
#include <set>
#include <string>
#include <vector>

#include "packet_bench.h"

namespace rrm_dv {

namespace plane {

namespace {

// COMMON STEPS
std::vector<unsigned> shuffledPlanes(TopEnv& env) {
  std::vector<unsigned> planes = {0, 1, 2, 3};
  for (unsigned i = 3; i > 0; --i) std::swap(planes[i], planes[env.rng() % (i + 1)]);
  return planes;
}

unsigned randomMask(TopEnv& env) { return 1 + unsigned(env.rng() % 15); }

// The bench formed the group the test meant to build
bool expectGroup(Bench& b, const std::vector<unsigned>& tags) {
  const int g = b.groupOf(tags.front());
  if (g < 0 || b.groups[size_t(g)].members != tags) {
    std::string text;
    if (g >= 0) {
      for (unsigned t : b.groups[size_t(g)].members) text += " " + std::to_string(t);
    }
    b.env.error("scenario: tag " + std::to_string(tags.front()) + " is not in the group the test built (members" +
                text + ")");
    return false;
  }
  return true;
}

bool expectSingle(Bench& b, unsigned tag, bool counted) {
  const Transfer* t = b.transferOf(tag);
  if (!t || t->group >= 0 || t->counted != counted) {
    b.env.error("scenario: tag " + std::to_string(tag) + " is not taken singly" +
                (counted ? " and counted" : " without a count") + " as the test meant");
    return false;
  }
  return true;
}

// Sends a request so that its handshake falls in a given cycle, and reports whether it did
bool sendAt(Bench& b, const Request& r, uint64_t cycle) {
  if (b.env.cycle() > cycle) {
    b.env.error("scenario: cycle " + std::to_string(cycle) + " already passed");
    return false;
  }
  b.run(cycle - b.env.cycle());
  b.send(r);
  b.flush();
  if (b.lastHandshake() != cycle) {
    b.env.error("scenario: tag " + std::to_string(r.tag) + " taken in cycle " + std::to_string(b.lastHandshake()) +
                ", meant for " + std::to_string(cycle));
    return false;
  }
  return true;
}

// A single read whose statuses the sequencer keeps back holds the die with its first op
bool blockDie(Bench& b, unsigned die, unsigned tag, unsigned block) {
  b.env.hold_die_status.insert(die);
  b.send(planeRead(tag, die, 0, block, 3, 0, true, 0x1));
  return b.runUntil([&] { return b.env.first_op_cycle.count(tag) != 0; }, 20000, "first op of the blocking read");
}

void releaseDie(Bench& b, unsigned die) { b.env.hold_die_status.erase(die); }

bool completedWith(Bench& b, unsigned tag, unsigned status) {
  const Transfer* t = b.transferOf(tag);
  if (!t) return false;
  const size_t index = size_t(t - b.transfers.data());
  const Completion* c = b.completionOfTransfer(index);
  if (!c) {
    b.env.error("tag " + std::to_string(tag) + " has not completed");
    return false;
  }
  if (c->status != status) {
    b.env.error("tag " + std::to_string(tag) + " completed " + statusName(c->status) + ", expected " +
                statusName(status));
    return false;
  }
  return true;
}

// Options of the tests that hold a die for a while
EnvOptions holdingOptions(uint64_t seed) {
  EnvOptions o = planeOptions(seed);
  o.config.op_timeout = 1000;
  return o;
}

// GROUPS OF TWO, THREE AND FOUR
// Packets on idle dies, then members spread in time around the gap, a group closed by its
// fourth member with a fifth read behind it, groups of one, and a gap of 0 and of 255.
TestResult testGroups(uint64_t seed) {
  TopEnv env(planeOptions(seed));
  Bench b(env);
  if (!b.bringUp(true, 16)) return b.finish(false, "bring-up");
  bool built = true;
  unsigned tag = 0;
  unsigned die_index = 0;
  const unsigned first_die = unsigned(seed * 13 % 64);
  auto next_die = [&] { return (first_die + 5 * die_index++) % 128; };
  for (unsigned d = 0; d < 128; ++d) env.channel.setRetention(d, 103, 1.5);

  // back to back, every size, host and background
  for (unsigned size = 2; size <= kMembers; ++size) {
    for (unsigned n = 0; n < 3; ++n) {
      const unsigned die = next_die();
      const std::vector<unsigned> planes = shuffledPlanes(env);
      const unsigned wordline = unsigned(env.rng() % 64);
      const unsigned page_type = unsigned(env.rng() % 4);
      std::vector<Request> reads;
      std::vector<unsigned> tags;
      for (unsigned k = 0; k < size; ++k) {
        reads.push_back(planeRead(tag, die, planes[k], stripeBlock(25, planes[k]), wordline, page_type, false,
                                  randomMask(env), n != 1));
        tags.push_back(tag++);
      }
      b.packet(reads);
      b.flush();
      built &= expectGroup(b, tags);
    }
  }
  b.drain();

  // a pause of exactly the gap keeps the packet open, one cycle more ends it
  {
    const unsigned die = next_die();
    const unsigned t0 = tag;
    b.send(planeRead(t0, die, 0, 200, 20, 1, false));
    b.flush();
    const uint64_t first = b.lastHandshake();
    built &= sendAt(b, planeRead(t0 + 1, die, 1, 201, 20, 1, false), first + 16);
    built &= sendAt(b, planeRead(t0 + 2, die, 2, 202, 20, 1, false), first + 16 + 17);
    built &= sendAt(b, planeRead(t0 + 3, die, 3, 203, 20, 1, true), first + 16 + 17 + 5);
    built &= expectGroup(b, {t0, t0 + 1});
    built &= expectGroup(b, {t0 + 2, t0 + 3});
    tag += 4;
  }

  // the fourth member closes the group, so a fifth read of the packet is taken singly
  {
    const unsigned die = next_die();
    const unsigned t0 = tag;
    std::vector<Request> reads;
    for (unsigned k = 0; k < 4; ++k) reads.push_back(planeRead(t0 + k, die, 3 - k, 300 + k, 40, 2, false));
    reads.push_back(planeRead(t0 + 4, die, 1, 310, 40, 2, false));
    reads.push_back(planeRead(t0 + 5, die, 0, 311, 41, 2, true));
    b.packet(reads);
    b.flush();
    built &= expectGroup(b, {t0, t0 + 1, t0 + 2, t0 + 3});
    built &= expectSingle(b, t0 + 4, true);
    built &= expectSingle(b, t0 + 5, true);
    tag += 6;
  }

  // groups of one: closed by the gap, and by a read of another die that carries TLAST
  {
    const unsigned die = next_die();
    const unsigned other = next_die();
    const unsigned t0 = tag;
    b.send(planeRead(t0, die, 2, 402, 50, 3, false));
    b.flush();
    b.run(40);
    b.packet({planeRead(t0 + 1, die, 1, 401, 51, 3), planeRead(t0 + 2, other, 1, 401, 51, 3)});
    b.flush();
    built &= expectGroup(b, {t0});
    built &= expectGroup(b, {t0 + 1});
    built &= expectSingle(b, t0 + 2, true);
    tag += 3;
  }
  b.drain();

  // a gap of 0 acts as 1
  if (!b.writeConfig(true, 0, true)) built = false;
  {
    const unsigned die = next_die();
    const unsigned t0 = tag;
    b.send(planeRead(t0, die, 0, 500, 9, 0, false));
    b.flush();
    const uint64_t first = b.lastHandshake();
    built &= sendAt(b, planeRead(t0 + 1, die, 1, 501, 9, 0, false), first + 1);
    built &= sendAt(b, planeRead(t0 + 2, die, 2, 502, 9, 0, false), first + 3);
    built &= sendAt(b, planeRead(t0 + 3, die, 3, 503, 9, 0, true), first + 4);
    built &= expectGroup(b, {t0, t0 + 1});
    built &= expectGroup(b, {t0 + 2, t0 + 3});
    tag += 4;
  }
  b.drain();

  // a gap of 255 holds the packet through a long pause
  if (!b.writeConfig(true, 255, true)) built = false;
  {
    const unsigned die = next_die();
    const unsigned t0 = tag;
    b.send(planeRead(t0, die, 3, 603, 60, 1, false, 0xf, false));
    b.flush();
    const uint64_t first = b.lastHandshake();
    built &= sendAt(b, planeRead(t0 + 1, die, 0, 600, 60, 1, false, 0x3, false), first + 200);
    built &= sendAt(b, planeRead(t0 + 2, die, 1, 601, 60, 1, true, 0xc, false), first + 200 + 255);
    built &= expectGroup(b, {t0, t0 + 1, t0 + 2});
    tag += 3;
  }
  return b.finish(built, "");
}

// EVERY REASON TO TAKE A READ SINGLY
// Each packet opens a group with its first read, offers a read that does not fit, then a
// read that fits and carries TLAST. Dropped requests and aborts inside packets are never
// members, and an abort of a member after the pick leaves it in the group step.
TestResult testSingles(uint64_t seed) {
  TopEnv env(planeOptions(seed));
  Bench b(env);
  if (!b.bringUp(true, 16)) return b.finish(false, "bring-up");
  bool built = true;
  const unsigned base_die = unsigned(seed * 7 % 100);
  unsigned tag = 10;
  bool stayed = false;
  struct Case {
    const char* name;
    std::function<void(Request&)> change;
  };
  const std::vector<Case> cases = {
      {"other die", [](Request& r) { r.die = (r.die + 17) % 128; }},
      {"other wordline", [](Request& r) { r.wordline ^= 1; }},
      {"other page type", [](Request& r) { r.page_type = (r.page_type + 1) % 4; }},
      {"other host bit", [](Request& r) { r.host = !r.host; }},
      {"same plane", [](Request& r) { r.plane = 0; r.block = 700; }},
  };
  unsigned n = 0;
  for (const Case& c : cases) {
    const unsigned die = (base_die + 3 * n) % 128;
    const unsigned page_type = n % 4;
    const bool host = n % 2 == 0;
    Request misfit = planeRead(tag + 1, die, 1, 701, 33, page_type, false, 0xf, host);
    c.change(misfit);
    b.packet({planeRead(tag, die, 0, 700, 33, page_type, false, 0xf, host), misfit,
              planeRead(tag + 2, die, 2, 702, 33, page_type, true, 0xf, host)});
    b.flush();
    if (!expectGroup(b, {tag, tag + 2}) || !expectSingle(b, tag + 1, true)) {
      env.error(std::string("scenario: case ") + c.name);
      built = false;
    }
    tag += 3;
    ++n;
  }
  b.drain();

  // a duplicate tag, an abort of a free tag and a reserved kind inside a packet
  {
    const unsigned die = (base_die + 40) % 128;
    Request duplicate = planeRead(tag, die, 1, 801, 12, 3, false);
    Request stray = softAbort(tag + 50);
    stray.last = false;
    Request reserved = softAbort(tag + 51);
    reserved.kind = 2;
    reserved.last = false;
    b.packet({planeRead(tag, die, 0, 800, 12, 3, false), duplicate, stray, reserved,
              planeRead(tag + 1, die, 1, 801, 12, 3, true)});
    b.flush();
    built &= expectGroup(b, {tag, tag + 1});
    tag += 2;
  }

  // a dropped first transfer, so the first accepted read opens the group
  {
    const unsigned die = (base_die + 41) % 128;
    Request stray = softAbort(tag + 60);
    stray.last = false;
    b.packet({stray, planeRead(tag, die, 3, 903, 13, 0, false), planeRead(tag + 1, die, 2, 902, 13, 0, true)});
    b.flush();
    built &= expectGroup(b, {tag, tag + 1});
    tag += 2;
  }

  // a first accepted read with TLAST is an ordinary single read, not counted
  {
    const unsigned die = (base_die + 42) % 128;
    Request stray = softAbort(tag + 70);
    stray.last = false;
    b.packet({stray, planeRead(tag, die, 3, 913, 14, 0, true)});
    b.flush();
    built &= expectSingle(b, tag, false);
    tag += 1;
  }

  // an abort of a member once the group holds the die, and a read of the aborted tag, in
  // the same packet. The die is idle, so the group is picked at its first member.
  {
    const unsigned die = (base_die + 43) % 128;
    Request abort = softAbort(tag);
    abort.last = false;
    Request again = planeRead(tag, die, 2, 922, 15, 1, false);
    b.send(planeRead(tag, die, 0, 920, 15, 1, false));
    b.send(planeRead(tag + 1, die, 1, 921, 15, 1, false));
    b.flush();
    b.run(12);
    b.packet({abort, again, planeRead(tag + 2, die, 3, 923, 15, 1, true)});
    b.flush();
    built &= expectGroup(b, {tag, tag + 1, tag + 2});
    b.drain();
    built &= completedWith(b, tag, kAborted);
    const Transfer* member = b.transferOf(tag);
    stayed = member && !b.jobOps(size_t(member - b.transfers.data())).empty();
    tag += 3;
  }
  b.drain();
  return b.finish(built, stayed ? "the aborted member stayed in its group step" : "the aborted member left before the pick");
}

// A COMMIT INSIDE A PACKET
// Reads bound to the new bank after the commit are taken singly, whether or not they would
// fit each other, and a packet wholly after the commit forms a group on the new bank.
TestResult testCommitInPacket(uint64_t seed) {
  TopEnv env(planeOptions(seed));
  Bench b(env);
  if (!b.bringUp(true, 255)) return b.finish(false, "bring-up");
  bool built = true;
  const unsigned die = 20 + unsigned(seed % 50);
  unsigned tag = 0;

  for (unsigned round = 0; round < 3; ++round) {
    // the shadow bank gets the same firmware
    env.loadTables(env.defaultTables());
    env.loadSoftFirmware();
    b.flush();
    env.apbDrain();
    const unsigned split = 1 + round;  // reads before the commit
    std::vector<unsigned> tags;
    for (unsigned k = 0; k < split; ++k) {
      b.send(planeRead(tag, die, k, 1000 + k, 25 + round, round, false));
      tags.push_back(tag++);
    }
    b.flush();
    b.run(20);
    bool committed = false;
    env.apbWrite(reg::kBank, 1, [&](bool slverr) { committed = !slverr; });
    b.runUntil([&] { return env.apbIdle(); }, 10000, "commit");
    if (!committed) env.error("commit refused");
    b.run(10);
    std::vector<Request> rest;
    for (unsigned k = split; k < kPlanes; ++k) rest.push_back(planeRead(tag + k - split, die, k, 1000 + k, 25 + round,
                                                                        round, k + 1 == kPlanes));
    for (const Request& r : rest) b.send(r);
    b.flush();
    if (split > 1) {
      built &= expectGroup(b, tags);
    } else {
      built &= expectGroup(b, {tags.front()});
    }
    for (unsigned k = split; k < kPlanes; ++k) {
      const Transfer* before = b.transferOf(tags.front());
      const Transfer* after = b.transferOf(tag);
      if (!before || !after || before->bank == after->bank) {
        env.error("scenario: the reads of round " + std::to_string(round) + " did not bind to two banks");
        built = false;
      }
      built &= expectSingle(b, tag, true);
      ++tag;
    }
    b.drain();

    // a whole packet on the new bank
    std::vector<Request> reads;
    std::vector<unsigned> whole;
    for (unsigned k = 0; k < kPlanes; ++k) {
      reads.push_back(planeRead(tag, die, k, 1000 + k, 30 + round, round, false));
      whole.push_back(tag++);
    }
    b.packet(reads);
    b.flush();
    built &= expectGroup(b, whole);
    b.drain();
  }
  return b.finish(built, "");
}

// PLANE_CFG WRITES
// Refused while a context is live, in the cycle of a read's handshake, while a group slot is
// held and while an op is outstanding. Taken when idle, with the read after the access
// running under the new value. In die-wide mode packets are ignored.
TestResult testConfigWrites(uint64_t seed) {
  EnvOptions o = holdingOptions(seed);
  o.decode_min = 300;
  o.decode_max = 400;
  TopEnv env(o);
  Bench b(env);
  b.reset(8);
  if (!env.waitReady() || !env.loadFirmware()) return b.finish(false, "bring-up");
  env.apbWrite(soft_reg::kValleyCfg, 0x023);
  env.apbDrain();
  bool built = true;
  const unsigned die = 30 + unsigned(seed % 40);

  // reset value, and fields read back as written
  bool slverr = false;
  uint32_t value = env.readRegister(reg::kPlaneCfg, &slverr);
  if (value != reg::kPlaneCfgReset || slverr) env.error("PLANE_CFG reads " + Bench::hexText(value) + " after reset");
  bool refused = false;
  env.apbWrite(reg::kPlaneCfg, 0xffffffffu, [&](bool e) { refused = e; });
  env.apbDrain();
  value = env.readRegister(reg::kPlaneCfg);
  if (refused || value != 0x0000ff01) env.error("PLANE_CFG of all ones reads back " + Bench::hexText(value));
  b.independent = true;
  b.gap = 255;
  built &= b.writeConfig(false, 16, true);
  value = env.readRegister(reg::kPlaneCfg);
  if (value != reg::kPlaneCfgReset) env.error("PLANE_CFG reads " + Bench::hexText(value) + " after writing its reset value");

  // die-wide mode: packets are ignored and COUNTER 28 stays at zero
  unsigned tag = 0;
  for (unsigned n = 0; n < 3; ++n) {
    std::vector<Request> reads;
    for (unsigned k = 0; k < kPlanes; ++k) reads.push_back(planeRead(tag++, (die + n) % 128, k, 1100 + k, 5, n, false));
    b.packet(reads);
  }
  b.drain();
  const unsigned before_plane_reads = countOps(env, kOpPlaneRead);
  if (before_plane_reads != 0) env.error("PLANE_READ issued in die-wide mode");
  if (!b.groups.empty()) built = false;
  b.checkPlaneCounters();

  // a live context: a single read waiting for its slow decodes
  b.send(planeRead(tag, die, 1, 1200, 3, 0));
  b.flush();
  b.runUntil([&] { return findOp(env, tag, kOpDataOut) < env.ops.size(); }, 20000, "DATA_OUT of the read");
  b.run(120);
  built &= env.model.live(tag);
  built &= b.writeConfig(true, 16, false);
  b.drain();
  ++tag;

  // an op outstanding with no context live: a RESTORE whose status is held
  env.hold_die_status.insert(die);
  env.apbWrite(reg::kDieCmd, die | (kDieRestore << 8));
  b.runUntil([&] { return findOp(env, kCtxNone, kOpRestore) < env.ops.size(); }, 20000, "RESTORE");
  built &= env.liveJobs() == 0;
  built &= b.writeConfig(true, 16, false);
  releaseDie(b, die);
  b.drain();

  // a read in the access cycle of the write: refused, and the read runs in die-wide mode
  {
    refused = false;
    env.apbWrite(reg::kPlaneCfg, planeCfg(true, 16), [&](bool e) {
      refused = e;
      if (!e) b.independent = true;
    });
    b.tick();
    b.send(planeRead(tag, die, 2, 1202, 4, 1, false));
    b.tick();
    b.runUntil([&] { return env.apbIdle(); }, 100, "PLANE_CFG write");
    if (b.transfers.empty() || b.transfers.back().request.tag != tag) {
      env.error("scenario: the read was not taken in the access cycle");
      built = false;
    }
    if (!refused) env.error("PLANE_CFG write taken in the cycle of a read's handshake");
    b.send(planeRead(tag + 1, die, 3, 1203, 4, 1, true));
    b.drain();
    tag += 2;
  }

  // a held slot with no member left: a group of one whose member is aborted before the
  // pick while its packet is still open, behind a RESTORE that holds the die. The die is
  // invalidated first, so that a restore in per-plane mode has planes to restore.
  {
    built &= b.writeConfig(true, 255, true);
    env.invalidateDie(die);
    b.runUntil([&] { return env.apbIdle(); }, 1000, "invalidate");
    env.hold_die_status.insert(die);
    env.apbWrite(reg::kDieCmd, die | (kDieRestore << 8));
    const size_t restore_from = env.ops.size();
    b.runUntil([&] { return findOp(env, kCtxNone, kOpRestore, restore_from) < env.ops.size(); }, 20000, "RESTORE");
    b.send(planeRead(tag, die, 0, 1300, 6, 2, false));
    b.flush();
    Request abort = softAbort(tag);
    abort.last = false;
    b.send(abort);
    b.flush();
    b.runUntil([&] { return !env.model.live(tag); }, 2000, "abort of the member");
    built &= b.writeConfig(false, 16, false);
    releaseDie(b, die);
    b.run(300);  // the gap ends the packet
    b.drain();
    built &= completedWith(b, tag, kAborted);
    ++tag;
  }

  // taken when idle, and the read in the cycle after the access runs under the new value
  {
    built &= b.writeConfig(false, 16, true);
    b.drain();
    bool taken = false;
    env.apbWrite(reg::kPlaneCfg, planeCfg(true, 16), [&](bool e) {
      taken = !e;
      if (!e) {
        b.independent = true;
        b.gap = 16;
      }
    });
    b.tick();
    b.tick();
    b.send(planeRead(tag, die, 0, 1400, 7, 3, false));
    b.tick();
    if (!taken || !env.apbIdle()) {
      env.error("PLANE_CFG write refused on an idle block");
      built = false;
    }
    b.send(planeRead(tag + 1, die, 2, 1402, 7, 3, true));
    b.flush();
    built &= expectGroup(b, {tag, tag + 1});
    tag += 2;
  }
  return b.finish(built, "");
}

// MEMBERS THAT LEAVE AN OPEN GROUP
// The die is held by a read whose status is kept back, so the group waits in its queue. Its
// first member passes its deadline (first round) or is aborted (second round) while the
// packet is still open, kept open by reads of another die and aborts of free tags. The rest
// of the packet then joins the group, another packet forms a second group on the die, and
// four more packets wait on other held dies at once, so that a slot freed twice would be
// shared by two of them. Last, a first member leaves and three more join, which closes the
// group at four joins.
TestResult testOpenLeave(uint64_t seed) {
  TopEnv env(holdingOptions(seed));
  Bench b(env);
  if (!b.bringUp(true, 64)) return b.finish(false, "bring-up");
  bool built = true;
  const unsigned die = 8 + unsigned(seed % 20);
  const unsigned filler_die = die + 40;
  unsigned filler_tag = 100;
  unsigned left_at_release = 0;

  for (unsigned round = 0; round < 2; ++round) {
    const unsigned blocker = 200 + round;
    built &= blockDie(b, die, blocker, 50 + round);
    const unsigned first = 10 * round;
    const bool deadline = round == 0;
    b.send(planeRead(first, die, 0, 60, 5 + round, 1, false, 0xf, true, deadline ? 2 : 0));
    b.flush();
    b.run(10);
    if (!deadline) {
      Request abort = softAbort(first);
      abort.last = false;
      b.send(abort);
      b.flush();
    }
    for (unsigned n = 0; n < 60 && env.model.live(first); ++n) {
      b.run(20);
      if (n % 2 == 0) {
        b.send(planeRead(filler_tag++, filler_die, n % 4, 70, 9, 2, false, 0x1));
      } else {
        Request stray = softAbort(250);
        stray.last = false;
        b.send(stray);
      }
      b.flush();
    }
    built &= completedWith(b, first, deadline ? kDeadline : kAborted);
    if (env.first_op_cycle.count(blocker) && env.model.live(blocker)) ++left_at_release;

    b.send(planeRead(first + 1, die, 1, 61, 5 + round, 1, true));
    b.flush();
    built &= expectGroup(b, {first, first + 1});
    b.packet({planeRead(first + 2, die, 2, 62, 20 + round, 3, false), planeRead(first + 3, die, 3, 63, 20 + round, 3)});
    b.flush();
    built &= expectGroup(b, {first + 2, first + 3});

    // more groups waiting at once on other held dies
    std::vector<unsigned> others;
    for (unsigned k = 0; k < 4; ++k) {
      const unsigned other = (die + 60 + 3 * k) % 128;
      others.push_back(other);
      built &= blockDie(b, other, 210 + 10 * round + k, 80 + k);
      const unsigned t0 = 20 + 20 * round + 4 * k;
      b.packet({planeRead(t0, other, k % 4, 90, 30, k, false), planeRead(t0 + 1, other, (k + 1) % 4, 91, 30, k, false),
                planeRead(t0 + 2, other, (k + 2) % 4, 92, 30, k)});
      b.flush();
      built &= expectGroup(b, {t0, t0 + 1, t0 + 2});
    }
    releaseDie(b, die);
    for (unsigned other : others) releaseDie(b, other);
    b.drain();
  }

  // a member that left still counts toward the four, so a read of its plane after three
  // more members is taken singly
  built &= blockDie(b, die, 202, 52);
  b.send(planeRead(60, die, 0, 64, 7, 0, false));
  Request abort = softAbort(60);
  abort.last = false;
  b.send(abort);
  b.flush();
  b.runUntil([&] { return !env.model.live(60); }, 2000, "abort of the first member");
  b.packet({planeRead(61, die, 1, 65, 7, 0, false), planeRead(62, die, 2, 66, 7, 0, false),
            planeRead(63, die, 3, 67, 7, 0, false), planeRead(64, die, 0, 64, 7, 0)});
  b.flush();
  built &= expectGroup(b, {60, 61, 62, 63}) && expectSingle(b, 64, true);
  releaseDie(b, die);
  b.drain();
  return b.finish(built && left_at_release == 2, std::to_string(filler_tag - 100) + " reads of another die inside the packets");
}

// AN ABORTED FIRST MEMBER AND ITS TAG AT ONCE ON ANOTHER DIE
// A group of two waits on a held die with a single read behind it. Its first member is
// aborted, and its tag is sent again on another die in the cycle after its completion, as a
// single read in the first round and as the first member of a new group in the second. The
// held die is then released.
TestResult testAbortReuse(uint64_t seed) {
  EnvOptions o = holdingOptions(seed);
  o.cpl_stall = 0;
  TopEnv env(o);
  Bench b(env);
  if (!b.bringUp(true, 16)) return b.finish(false, "bring-up");
  bool built = true;
  for (unsigned round = 0; round < 2; ++round) {
    const unsigned held = (3 + 16 * round + unsigned(seed % 8)) % 128;
    const unsigned other = (held + 2) % 128;
    const unsigned blocker = 200 + round;
    const size_t from = env.ops.size();
    built &= blockDie(b, held, blocker, 40);
    b.packet({planeRead(10, held, 0, 41, 7, 2, false), planeRead(11, held, 1, 42, 7, 2)});
    b.send(planeRead(12, held, 2, 43, 8, 2));
    b.flush();
    built &= expectGroup(b, {10, 11});
    b.run(30);
    Request abort = softAbort(10);
    b.send(abort);
    b.flush();
    b.runUntil([&] { return !env.model.live(10); }, 5000, "completion of the aborted member");
    if (round == 0) {
      b.send(planeRead(10, other, 2, 44, 9, 1));
    } else {
      b.packet({planeRead(10, other, 0, 45, 9, 1, false), planeRead(13, other, 3, 46, 9, 1)});
    }
    b.flush();
    const Transfer* again = b.transferOf(10);
    if (!again || again->cycle != env.completion_cycles.back() + 1) {
      env.error("scenario: tag 10 not sent again in the cycle after its completion");
      built = false;
    }
    if (round == 1) built &= expectGroup(b, {10, 13});
    b.runUntil([&] { return !env.model.live(10) && !env.model.live(13); }, 200000, "reads on the other die");
    if (findOp(env, 11, kOpRead, from) < env.ops.size() || findOp(env, 12, kOpRead, from) < env.ops.size() ||
        !env.model.live(11) || !env.model.live(12)) {
      env.error("tags 11 and 12 moved while their die was held");
    }
    releaseDie(b, held);
    b.drain();
    built &= completedWith(b, 10, kOk) && completedWith(b, 11, kOk) && completedWith(b, 12, kOk);
  }
  return b.finish(built, "");
}

// DIE-INVALIDATE AROUND THE DATA_OUTS OF A GROUP
// A four-plane group on an idle die meets a die-invalidate while one op of its step is
// outstanding, its status held back for 100 cycles. Members whose DATA_OUT had not gone out
// repeat as single reads with SET_OFFSETS first. A member whose DATA_OUT was outstanding has
// decodes that never report, so it must wait for its decode deadline before it repeats. An
// invalidate after the last DATA_OUT status taints nothing.
struct TaintPoint {
  const char* name;
  unsigned type;   // op that is outstanding at the invalidate
  unsigned place;  // member whose op it is, in order of arrival
  bool after_status = false;
};

TestResult testInvalidate(uint64_t seed) {
  EnvOptions o = holdingOptions(seed);
  o.config.dec_deadline = 150;
  TopEnv env(o);
  Bench b(env);
  if (!b.bringUp(true, 16)) return b.finish(false, "bring-up");
  bool built = true;
  const std::vector<TaintPoint> points = {
      {"first SET_OFFSETS", kOpSetOffsets, 0},   {"second PLANE_READ", kOpPlaneRead, 1},
      {"READ", kOpRead, 3},                      {"first DATA_OUT", kOpDataOut, 0},
      {"third DATA_OUT", kOpDataOut, 2},         {"last DATA_OUT", kOpDataOut, 3},
      {"after the last status", kOpDataOut, 3, true}};
  std::set<unsigned> slow;  // members whose first decodes never report
  env.drop_decode_hook = [&](unsigned ctx, unsigned) {
    if (!slow.count(ctx)) return false;
    unsigned outs = 0;
    for (const OpRecord& op : env.ops) outs += op.header.ctx == ctx && op.header.type == kOpDataOut ? 1 : 0;
    return outs == 1;
  };
  unsigned tag_base = 0;
  unsigned waited = 0;
  for (size_t n = 0; n < points.size(); ++n) {
    const TaintPoint& p = points[n];
    const unsigned die = (16 + 9 * unsigned(n) + unsigned(seed % 9)) % 128;
    const std::vector<unsigned> planes = shuffledPlanes(env);
    std::vector<unsigned> tags;
    std::vector<Request> reads;
    for (unsigned k = 0; k < kPlanes; ++k) {
      tags.push_back(tag_base + k);
      reads.push_back(planeRead(tag_base + k, die, planes[k], stripeBlock(75, planes[k]), 12, unsigned(n % 4), false));
    }
    tag_base += 8;
    slow.clear();
    if (p.type == kOpDataOut && !p.after_status) slow.insert(tags[p.place]);
    const size_t from = env.ops.size();
    b.packet(reads);
    b.flush();
    built &= expectGroup(b, tags);

    // hold the die's statuses from the op to taint on
    const unsigned target = tags[p.place];
    size_t at = env.ops.size();
    b.runUntil([&] { return (at = findOp(env, target, p.type, from)) < env.ops.size(); }, 200000, p.name);
    if (p.after_status) {
      b.runUntil([&] { auto s = env.status_cycle.find(target); return s != env.status_cycle.end() && s->second > env.ops[at].cycle; },
                 20000, "status of the last DATA_OUT");
    } else {
      env.hold_die_status.insert(die);
    }
    bool refused = true;
    env.apbWrite(reg::kDieCmd, die | (kDieInvalidate << 8), [&](bool slverr) {
      refused = slverr;
      env.dieInvalidated(die);
    });
    b.runUntil([&] { return env.apbIdle(); }, 1000, "invalidate");
    if (refused) env.error("DIE_CMD invalidate refused");
    const size_t invalidated = env.ops.size();
    b.run(100);
    releaseDie(b, die);
    b.runUntil([&] { return env.liveJobs() == 0; }, 400000, "members completed");

    // members whose DATA_OUT had not gone out repeat as single reads, with SET_OFFSETS first
    for (unsigned k = 0; k < kPlanes && !p.after_status; ++k) {
      const bool out = p.type == kOpDataOut && k <= p.place;
      const size_t next = findOp(env, tags[k], kOpRead, invalidated);
      const size_t plane_read = findOp(env, tags[k], kOpPlaneRead, invalidated);
      if (plane_read < env.ops.size()) {
        env.error(std::string(p.name) + ": tag " + std::to_string(tags[k]) + " sent a PLANE_READ after the invalidate");
      }
      if (out && k < p.place) continue;  // its DATA_OUT status had returned
      size_t first_after = env.ops.size();
      for (size_t i = invalidated; i < env.ops.size() && first_after == env.ops.size(); ++i) {
        if (env.ops[i].header.ctx == tags[k]) first_after = i;
      }
      if (next >= env.ops.size() || first_after >= env.ops.size() ||
          env.ops[first_after].header.type != kOpSetOffsets) {
        env.error(std::string(p.name) + ": tag " + std::to_string(tags[k]) +
                  " did not repeat its read with SET_OFFSETS first");
        continue;
      }
      if (out && k == p.place) {
        // its decode reports never, so it waits for the decode deadline of its DATA_OUT
        const size_t data_out = findOp(env, tags[k], kOpDataOut, from);
        const uint64_t issued = data_out < b.op_usec.size() ? b.op_usec[data_out] : 0;
        const uint64_t repeated = first_after < b.op_usec.size() ? b.op_usec[first_after] : 0;
        if (issued == 0 || repeated == 0) {
          built = false;
        } else if (repeated < issued + env.model.config.dec_deadline) {
          env.error(std::string(p.name) + ": tag " + std::to_string(tags[k]) + " repeated at " +
                    std::to_string(repeated) + " us, before the decode deadline of its DATA_OUT at " +
                    std::to_string(issued + env.model.config.dec_deadline) + " us");
        } else {
          ++waited;
        }
      }
    }
    if (p.after_status) {
      for (unsigned tag : tags) {
        const Completion* done = b.completionOfTag(tag);
        if (findOp(env, tag, kOpRead, invalidated) < env.ops.size() && done && done->method == kMethodFirst) {
          env.error("after the last status: tag " + std::to_string(tag) + " read again though its step had ended");
        }
      }
    }
    b.faults_possible = true;
    b.checkGroups();
    b.faults_possible = false;
  }
  return b.finish(built && waited == 3, std::to_string(waited) + " members waited for their decode deadline");
}

// A MEMBER WHOSE DEADLINE PASSES JUST AFTER THE PICK
// Every op of the group step takes close to an op timeout, so a member held to the end of the
// step completes well past a single job's bound. It must complete within its budget plus
// twelve op timeouts, the gap, one decode timeout and 1 us. The members arrive 200 cycles
// apart, so the group is picked at its first member and held open for 600 cycles.
TestResult testMemberBound(uint64_t seed) {
  EnvOptions o = planeOptions(seed);
  o.config.usec_div = 320;
  o.config.op_timeout = 10;
  o.config.dec_deadline = 5;
  o.set_min = 2600;
  o.set_max = 2900;
  o.read_min = 2600;
  o.read_max = 2900;
  o.data_out_min = 2600;
  o.data_out_max = 2900;
  o.decode_min = 100;
  o.decode_max = 600;
  o.opst_gap = 0;
  TopEnv env(o);
  Bench b(env);
  const unsigned gap = 255;
  if (!b.bringUp(true, gap)) return b.finish(false, "bring-up");
  bool built = true;
  unsigned beyond_single = 0;
  unsigned in_step = 0;
  const ScalarConfig& c = env.model.config;
  const uint64_t group_extra =
      12 * uint64_t(c.op_timeout) + (gap + c.usec_div - 1) / c.usec_div + c.dec_deadline + 2 + 1;
  const uint64_t single_extra = uint64_t(c.op_timeout) + c.dec_deadline + 2 + 1;
  const unsigned budget = 3;
  for (unsigned round = 0; round < 2; ++round) {
    const unsigned die = (40 + 7 * round + unsigned(seed % 7)) % 128;
    std::vector<unsigned> tags;
    for (unsigned k = 0; k < kPlanes; ++k) {
      const bool short_budget = round == 1 || k == 0;
      const Request r = planeRead(10 * round + k, die, k, stripeBlock(125, k), 3, round, k + 1 == kPlanes, 0xf, true,
                                  short_budget ? budget : 0);
      tags.push_back(r.tag);
      if (k > 0) b.run(200);
      b.send(r);
      b.flush();
    }
    built &= expectGroup(b, tags);
    b.runUntil([&] { return env.liveJobs() == 0; }, 4000000, "members completed");

    uint64_t first_op = ~0ULL, last_data_out = 0;
    for (size_t i = 0; i < env.ops.size(); ++i) {
      const OpRecord& op = env.ops[i];
      if (std::find(tags.begin(), tags.end(), op.header.ctx) == tags.end() || i >= b.op_usec.size()) continue;
      first_op = std::min(first_op, b.op_usec[i]);
      if (op.header.type == kOpDataOut) last_data_out = std::max(last_data_out, b.op_usec[i]);
    }
    for (unsigned k = 0; k < kPlanes; ++k) {
      if (!(round == 1 || k == 0)) continue;
      const Transfer* t = b.transferOf(tags[k]);
      if (!t) continue;
      const size_t index = b.completionIndex(b.indexOf(t));
      if (index >= env.completions.size() || index >= b.cpl_usec.size()) {
        built = false;
        continue;
      }
      built &= completedWith(b, tags[k], kDeadline);
      const uint64_t deadline = t->usec + budget;
      if (deadline >= first_op && deadline < last_data_out) ++in_step;
      const uint64_t completed = b.cpl_usec[index];
      if (completed > deadline + 1 + group_extra) {
        env.error("tag " + std::to_string(tags[k]) + " completed at " + std::to_string(completed) +
                  " us, past the group member's bound of " + std::to_string(deadline + 1 + group_extra) + " us");
      }
      if (completed > deadline + 1 + single_extra) ++beyond_single;
    }
  }
  return b.finish(built && in_step == 5 && beyond_single > 0,
                  std::to_string(in_step) + " deadlines inside the group step, " + std::to_string(beyond_single) +
                      " members completed past a single job's bound");
}

// GROUP SLOTS RUN OUT
// Eight dies are held. 128 packets of one read each, ended by their gaps, leave 128 groups
// of one waiting. The next packets find no slot, so their reads are taken singly and
// counted, on held and idle dies alike. Aborting the members of 16 groups frees their slots
// at once, and the next packet forms a group again. After the dies are released every slot
// is free, and four packets of four form groups.
TestResult testSlots(uint64_t seed) {
  TopEnv env(holdingOptions(seed));
  Bench b(env);
  if (!b.bringUp(true, 16)) return b.finish(false, "bring-up");
  bool built = true;
  std::vector<unsigned> held;
  for (unsigned k = 0; k < 8; ++k) {
    const unsigned die = (unsigned(seed % 16) + 16 * k) % 128;
    held.push_back(die);
    built &= blockDie(b, die, 240 + k, 20 + k);
  }
  for (unsigned tag = 0; tag < kGroupSlots; ++tag) {
    b.send(planeRead(tag, held[tag % 8], tag % 4, 100 + tag, tag % 64, tag % 4, false, 0x1));
    b.flush();
    b.run(17);
    built &= expectGroup(b, {tag});
  }
  if (b.heldSlots() != kGroupSlots) built = false;

  // no slot: a packet on a held die and one on an idle die
  const unsigned idle = (held[0] + 5) % 128;
  b.packet({planeRead(128, held[0], 0, 300, 5, 0, false), planeRead(129, held[0], 1, 301, 5, 0)});
  b.packet({planeRead(130, idle, 2, 302, 6, 1, false), planeRead(131, idle, 3, 303, 6, 1, false),
            planeRead(132, idle, 0, 304, 6, 1)});
  b.flush();
  for (unsigned tag = 128; tag <= 132; ++tag) built &= expectSingle(b, tag, true);
  b.runUntil([&] { return !env.model.live(130) && !env.model.live(131) && !env.model.live(132); }, 200000,
             "reads on the idle die");

  // members of the groups on the first held die leave, and their slots are freed
  for (unsigned tag = 0; tag < kGroupSlots; tag += 8) b.send(softAbort(tag));
  b.flush();
  b.runUntil([&] {
    for (unsigned tag = 0; tag < kGroupSlots; tag += 8) {
      if (env.model.live(tag)) return false;
    }
    return true;
  }, 20000, "aborted members completed");
  if (b.heldSlots() != kGroupSlots - 16) built = false;
  b.packet({planeRead(133, held[1], 0, 305, 7, 2, false), planeRead(134, held[1], 1, 306, 7, 2)});
  b.flush();
  built &= expectGroup(b, {133, 134});

  for (unsigned die : held) releaseDie(b, die);
  b.drain();

  // every slot free again
  for (unsigned n = 0; n < 4; ++n) {
    std::vector<Request> reads;
    std::vector<unsigned> tags;
    for (unsigned k = 0; k < kPlanes; ++k) {
      reads.push_back(planeRead(n * 4 + k, held[n], k, 400 + k, 9, n, false));
      tags.push_back(n * 4 + k);
    }
    b.packet(reads);
    b.flush();
    built &= expectGroup(b, tags);
  }
  return b.finish(built, "");
}

// RESTORE PER PLANE
// A die-command restore after reset restores all four planes in order, and then nothing
// while every level is known to be zero. A read on one plane that passes at a table step
// leaves that plane non-zero, and the next restore names only it. With auto-restore, a group
// on two planes that both pass at a table step leaves exactly those planes to restore when
// the die goes idle. In die-wide mode a restore is one op for the die.
std::vector<unsigned> restorePlanes(const TopEnv& env, unsigned die, size_t from) {
  std::vector<unsigned> planes;
  for (size_t i = from; i < env.ops.size(); ++i) {
    const OpRecord& op = env.ops[i];
    if (op.header.type == kOpRestore && op.header.die == die) planes.push_back(op.header.plane);
  }
  return planes;
}

bool expectRestores(TopEnv& env, unsigned die, size_t from, const std::vector<unsigned>& expected, const char* what) {
  const std::vector<unsigned> planes = restorePlanes(env, die, from);
  if (planes != expected) {
    std::string seen, wanted;
    for (unsigned p : planes) seen += " " + std::to_string(p);
    for (unsigned p : expected) wanted += " " + std::to_string(p);
    env.error(std::string(what) + ": RESTORE planes" + (seen.empty() ? " none" : seen) + ", expected" +
              (wanted.empty() ? " none" : wanted));
    return false;
  }
  return true;
}

bool dieRestore(Bench& b, unsigned die) {
  bool refused = true;
  b.env.apbWrite(reg::kDieCmd, die | (kDieRestore << 8), [&](bool slverr) { refused = slverr; });
  b.runUntil([&] { return b.env.apbIdle(); }, 1000, "DIE_CMD restore");
  b.run(1500);
  if (refused) b.env.error("DIE_CMD restore refused");
  return !refused;
}

TestResult testRestore(uint64_t seed) {
  TopEnv env(planeOptions(seed));
  Bench b(env);
  if (!b.bringUp(true, 16)) return b.finish(false, "bring-up");
  bool built = true;
  const unsigned die = 50 + unsigned(seed % 30);

  size_t from = env.ops.size();
  built &= dieRestore(b, die);
  built &= expectRestores(env, die, from, {0, 1, 2, 3}, "restore after reset");
  from = env.ops.size();
  built &= dieRestore(b, die);
  built &= expectRestores(env, die, from, {}, "restore of a die known to be zero");

  env.hard_fail_count[die] = 1;
  b.send(planeRead(0, die, 2, 600, 9, 1));
  b.drain();
  const Completion* c = b.completionOfTag(0);
  built &= c && c->status == kOk && c->method == kMethodTable;
  from = env.ops.size();
  built &= dieRestore(b, die);
  built &= expectRestores(env, die, from, {2}, "restore after a table step on plane 2");

  env.apbWrite(reg::kCtrl, 1);
  env.apbDrain();
  env.model.config.ctrl = 1;
  from = env.ops.size();
  env.hard_fail_count[die] = 2;
  b.packet({planeRead(1, die, 3, 603, 10, 2, false), planeRead(2, die, 1, 601, 10, 2)});
  b.drain();
  b.run(2000);
  built &= expectGroup(b, {1, 2});
  for (unsigned tag : {1u, 2u}) {
    c = b.completionOfTag(tag);
    built &= c && c->status == kOk && c->method == kMethodTable;
  }
  std::vector<unsigned> planes = restorePlanes(env, die, from);
  std::sort(planes.begin(), planes.end());
  if (planes != std::vector<unsigned>{1, 3}) {
    std::string seen;
    for (unsigned p : planes) seen += " " + std::to_string(p);
    env.error("auto-restore after table steps on planes 1 and 3 restored planes" + seen);
  }

  // die-wide mode
  env.apbWrite(reg::kCtrl, 0);
  env.apbDrain();
  env.model.config.ctrl = 0;
  b.run(100);
  built &= b.writeConfig(false, 16, true);
  const unsigned other = (die + 1) % 128;
  from = env.ops.size();
  built &= dieRestore(b, other);
  built &= expectRestores(env, other, from, {0}, "die-wide restore");
  return b.finish(built, "");
}

// TWO GROUPS ON ONE DIE
// Behind a held die: a host group, a background group, a host single read and a host
// group. Host comes before background and each queue keeps its order, so the die runs the
// first host group, the single read, the second host group and then the background group.
// On an idle die, a second packet arriving while the first group's step runs waits for it.
TestResult testTwoGroups(uint64_t seed) {
  TopEnv env(holdingOptions(seed));
  Bench b(env);
  if (!b.bringUp(true, 16)) return b.finish(false, "bring-up");
  bool built = true;
  const unsigned die = 70 + unsigned(seed % 40);
  built &= blockDie(b, die, 200, 10);
  b.packet({planeRead(0, die, 0, 20, 10, 0, false), planeRead(1, die, 1, 21, 10, 0)});
  b.packet({planeRead(2, die, 2, 22, 20, 1, false, 0xf, false), planeRead(3, die, 3, 23, 20, 1, true, 0xf, false)});
  b.send(planeRead(4, die, 1, 24, 30, 2));
  b.packet({planeRead(5, die, 3, 25, 40, 3, false), planeRead(6, die, 0, 26, 40, 3)});
  b.flush();
  built &= expectGroup(b, {0, 1}) && expectGroup(b, {2, 3}) && expectGroup(b, {5, 6}) && expectSingle(b, 4, false);
  b.run(50);
  releaseDie(b, die);
  b.drain();
  auto first_op = [&](std::vector<unsigned> tags) {
    uint64_t first = ~0ULL;
    for (unsigned tag : tags) {
      const Transfer* t = b.transferOf(tag);
      if (!t) continue;
      const std::vector<const OpRecord*> ops = b.jobOps(b.indexOf(t));
      if (!ops.empty()) first = std::min(first, ops.front()->cycle);
    }
    return first;
  };
  const uint64_t host_group = first_op({0, 1}), single = first_op({4}), second = first_op({5, 6});
  const uint64_t background = first_op({2, 3});
  if (!(host_group < single && single < second && second < background)) {
    env.error("die order: host group at " + std::to_string(host_group) + ", single at " + std::to_string(single) +
              ", second host group at " + std::to_string(second) + ", background group at " +
              std::to_string(background));
  }

  // a second packet while the first group's step runs
  const unsigned idle = (die + 1) % 128;
  b.packet({planeRead(10, idle, 0, 30, 5, 1, false), planeRead(11, idle, 1, 31, 5, 1, false),
            planeRead(12, idle, 2, 32, 5, 1)});
  b.flush();
  b.runUntil([&] { return env.first_op_cycle.count(10) != 0; }, 1000, "first op of the first group");
  b.packet({planeRead(13, idle, 3, 33, 6, 1, false), planeRead(14, idle, 1, 31, 6, 1)});
  b.flush();
  built &= expectGroup(b, {10, 11, 12}) && expectGroup(b, {13, 14});
  return b.finish(built, "");
}

// OP ERRORS, TIMEOUTS AND A CORRUPT STATUS IN A GROUP STEP
// A fault forced on one op of a four-plane group. Members whose DATA_OUT status has not
// returned OK end with the op's error, the others complete as their decodes say. A group on
// the die afterwards sets every plane's offsets again.
struct FaultCase {
  const char* name;
  unsigned type;
  unsigned fault;        // 2 timeout, 3 corrupt status, 5 error
  unsigned after_outs;   // DATA_OUTs that go out before the fault is armed
  unsigned status;       // completion of the members from the faulted one on
};

TestResult testGroupFaults(uint64_t seed) {
  TopEnv env(planeOptions(seed));
  Bench b(env);
  if (!b.bringUp(true, 16)) return b.finish(false, "bring-up");
  b.faults_possible = true;
  bool built = true;
  const std::vector<FaultCase> cases = {
      {"error at a SET_OFFSETS", kOpSetOffsets, 5, 0, kOpError},
      {"error at a PLANE_READ", kOpPlaneRead, 5, 0, kOpError},
      {"timeout at a PLANE_READ", kOpPlaneRead, 2, 0, kOpTimeout},
      {"error at the READ", kOpRead, 5, 0, kOpError},
      {"corrupt status of the READ", kOpRead, 3, 0, kOpTimeout},
      {"error at the first DATA_OUT", kOpDataOut, 5, 0, kOpError},
      {"error at the third DATA_OUT", kOpDataOut, 5, 2, kOpError},
      {"timeout at the last DATA_OUT", kOpDataOut, 2, 3, kOpTimeout},
  };
  unsigned tag = 0;
  unsigned matched = 0;
  for (size_t n = 0; n < cases.size(); ++n) {
    const FaultCase& f = cases[n];
    const unsigned die = (5 + 11 * unsigned(n) + unsigned(seed % 11)) % 128;
    std::vector<Request> reads;
    std::vector<unsigned> tags;
    const std::vector<unsigned> planes = shuffledPlanes(env);
    for (unsigned k = 0; k < kPlanes; ++k) {
      reads.push_back(planeRead(tag, die, planes[k], stripeBlock(10, planes[k]), 17, unsigned(n % 4), false));
      tags.push_back(tag++);
    }
    const size_t from = env.ops.size();
    if (f.after_outs == 0) env.forced_faults.push_back({die, f.type, f.fault, 1});
    b.packet(reads);
    b.flush();
    built &= expectGroup(b, tags);
    if (f.after_outs > 0) {
      // arm the fault once the status of the DATA_OUT before it has returned, because a
      // DATA_OUT of two beats reaches the sequencer only with its second
      size_t before = env.ops.size();
      b.runUntil([&] {
        before = findOp(env, tags[f.after_outs - 1], kOpDataOut, from);
        return before < env.ops.size() && env.ops[before].status_cycle != 0;
      }, 200000, "status of the DATA_OUT before the fault");
      env.forced_faults.push_back({die, f.type, f.fault, 1});
    }
    b.runUntil([&] { return env.liveJobs() == 0; }, 2000000, "members completed");
    bool as_expected = true;
    for (unsigned k = 0; k < kPlanes; ++k) {
      const Completion* c = b.completionOfTag(tags[k]);
      const bool faulted = k >= f.after_outs;
      if (!c || (faulted && c->status != f.status) || (!faulted && c->status != kOk)) {
        env.error(std::string(f.name) + ": member " + std::to_string(k) + " completed " +
                  (c ? statusName(c->status) : "never") + ", expected " + statusName(faulted ? f.status : kOk));
        as_expected = false;
      }
    }
    matched += as_expected ? 1 : 0;
    b.drain();
    b.run(4 * env.model.config.op_timeout * env.model.config.usec_div);

    // every plane of the die is unknown, so the next group sets each member's offsets
    std::vector<Request> again;
    std::vector<unsigned> again_tags;
    for (unsigned k = 0; k < kPlanes; ++k) {
      again.push_back(planeRead(tag, die, planes[k], stripeBlock(10, planes[k]), 17, unsigned(n % 4), false));
      again_tags.push_back(tag++);
    }
    const size_t again_from = env.ops.size();
    b.packet(again);
    b.drain();
    built &= expectGroup(b, again_tags);
    for (unsigned t : again_tags) {
      if (findOp(env, t, kOpSetOffsets, again_from) >= env.ops.size()) {
        env.error(std::string(f.name) + ": tag " + std::to_string(t) + " read a plane after the fault without SET_OFFSETS");
      }
    }
    tag %= 200;
  }
  return b.finish(built && matched == cases.size(), std::to_string(matched) + " of " + std::to_string(cases.size()) +
                                                        " fault cases as expected");
}

// RESET IN THE MIDDLE OF A PACKET
// Two reads of a packet are taken, one group waits on a held die and another is in its
// step, and the block is reset. PLANE_CFG and counters 27 and 28 read their reset values in
// the first cycle after it. PLANE_CFG is written during the sweep, and a packet offered from
// the first cycle after reset forms a group of its own reads only.
TestResult testReset(uint64_t seed) {
  TopEnv env(holdingOptions(seed));
  Bench b(env);
  if (!b.bringUp(true, 16)) return b.finish(false, "bring-up");
  bool built = true;
  const unsigned die = 90 + unsigned(seed % 30);
  const unsigned held = (die + 3) % 128;
  built &= blockDie(b, held, 200, 5);
  b.packet({planeRead(10, held, 0, 6, 1, 0, false), planeRead(11, held, 1, 7, 1, 0)});
  b.packet({planeRead(12, (die + 5) % 128, 0, 8, 2, 1, false), planeRead(13, (die + 5) % 128, 2, 9, 2, 1)});
  b.flush();
  b.run(5);
  b.send(planeRead(0, die, 0, 30, 4, 2, false));
  b.send(planeRead(1, die, 1, 31, 4, 2, false));
  b.flush();
  b.run(3);
  releaseDie(b, held);
  b.reset(6);

  uint32_t config = 0, ops_count = 1, singles_count = 1;
  env.apbRead(reg::kPlaneCfg, [&](uint32_t data, bool) { config = data; });
  env.apbRead(counterAddress(kCntPlaneOps), [&](uint32_t data, bool) { ops_count = data; });
  env.apbRead(counterAddress(kCntPlaneSingle), [&](uint32_t data, bool) { singles_count = data; });
  env.first_cycle_probe = true;
  b.tick();
  b.tick();
  if (config != reg::kPlaneCfgReset) env.error("PLANE_CFG reads " + Bench::hexText(config) + " in the first cycle after reset");
  b.runUntil([&] { return env.apbIdle(); }, 100, "counter reads");
  if (ops_count != 0 || singles_count != 0) env.error("counters 27 and 28 not zero after reset");

  // the packet waits at s_req from the first cycle while firmware loads during the sweep
  b.packet({planeRead(0, die, 2, 32, 4, 2, false), planeRead(1, die, 3, 33, 4, 2)});
  env.writeScalars(env.options.config);
  env.loadTables(env.defaultTables());
  env.loadSoftFirmware();
  env.apbWrite(reg::kBank, 1);
  env.apbWrite(soft_reg::kValleyCfg, 0x023);
  bool written = false;
  env.apbWrite(reg::kPlaneCfg, planeCfg(true, 16), [&](bool slverr) {
    written = !slverr;
    if (!slverr) b.independent = true;
  });
  b.runUntil([&] { return env.apbIdle(); }, 200000, "firmware during the sweep");
  if (!written) env.error("PLANE_CFG write refused during the sweep");
  if (env.sReqReady()) {
    env.error("scenario: the sweep ended before the firmware was loaded");
    built = false;
  }
  b.flush();
  built &= expectGroup(b, {0, 1});
  b.drain();
  for (unsigned tag : {0u, 1u}) {
    if (findOp(env, tag, kOpSetOffsets, 0) >= env.ops.size()) built = false;
  }
  return b.finish(built, "");
}

// SOFT READ AND XOR RECOVERY OF A MEMBER
// A member whose hard decodes all fail runs its later steps singly on its own plane: the soft
// read passes in the first test, and in the second the soft decodes of its die fail too, so
// XOR recovery rebuilds it. During that recovery a packet on a die of the stripe is kept open
// while the member reads are taken in, and they never join its group.
bool softPlaneBringUp(Bench& b) {
  b.reset(8);
  if (!softFirmware(b.env)) return false;
  return b.writeConfig(true, 16, true);
}

unsigned opsOfType(const Bench& b, unsigned tag, unsigned type) {
  const Transfer* t = b.transferOf(tag);
  if (!t) return 0;
  unsigned n = 0;
  for (const OpRecord* op : b.jobOps(b.indexOf(t))) n += op->header.type == type ? 1 : 0;
  return n;
}

TestResult testSoftMember(uint64_t seed) {
  EnvOptions o = softOptions(seed);
  o.req_gap = 0;
  o.plane_template = true;
  TopEnv env(o);
  Bench b(env);
  if (g_lean_build) env.error("the soft read of a member needs the build with the soft path");
  if (!softPlaneBringUp(b)) return b.finish(false, "bring-up");
  bool built = true;
  std::set<unsigned> failing;
  env.fail_decode_hook = [&](unsigned ctx) { return failing.count(ctx) != 0; };
  for (unsigned round = 0; round < 2; ++round) {
    const unsigned die = (20 + 9 * round + unsigned(seed % 9)) % 128;
    const std::vector<unsigned> planes = shuffledPlanes(env);
    const unsigned t0 = 10 * round;
    std::vector<Request> reads;
    std::vector<unsigned> tags;
    for (unsigned k = 0; k < 3; ++k) {
      reads.push_back(planeRead(t0 + k, die, planes[k], stripeBlock(15, planes[k]), 20 + round, round + 1, false));
      tags.push_back(t0 + k);
    }
    const unsigned soft_member = round == 0 ? tags[1] : tags[2];
    failing = {soft_member};
    b.packet(reads);
    b.flush();
    built &= expectGroup(b, tags);
    b.drain();
    for (unsigned tag : tags) {
      const Completion* c = b.completionOfTag(tag);
      const unsigned method = tag == soft_member ? unsigned(kMethodSoft) : unsigned(kMethodFirst);
      if (!c || c->status != kOk || c->method != method) {
        env.error("tag " + std::to_string(tag) + " completed " + (c ? statusName(c->status) : "never") + " method " +
                  std::to_string(c ? c->method : 9) + ", expected OK method " + std::to_string(method));
        built = false;
      }
    }
    if (opsOfType(b, soft_member, kOpSense) == 0) built = false;
    if (opsOfType(b, soft_member, kOpPlaneRead) != (soft_member == tags.back() ? 0u : 1u)) {
      env.error("tag " + std::to_string(soft_member) + " sent a PLANE_READ outside its group step");
    }
  }
  env.checkSoftCounters();
  return b.finish(built, "");
}

TestResult testXorMember(uint64_t seed) {
  EnvOptions o = softOptions(seed);
  o.req_gap = 0;
  o.plane_template = true;
  TopEnv env(o);
  Bench b(env);
  if (g_lean_build) env.error("XOR recovery of a member needs the build with XOR recovery");
  if (!softPlaneBringUp(b)) return b.finish(false, "bring-up");
  const unsigned die = 2 + unsigned(seed % 12);
  const std::vector<unsigned> stripe = {die, die + 16, die + 32, die + 48};
  if (!softCommit(env, [&] { env.writeStripe(0, stripe); })) return b.finish(false, "stripe");
  bool built = true;
  built &= b.writeConfig(true, 255, true);

  const unsigned failing = 1;
  env.fail_decode_hook = [&](unsigned ctx) { return ctx == failing; };
  env.soft_fail_die[die] = 0xf;
  b.packet({planeRead(0, die, 0, 70, 33, 2, false), planeRead(failing, die, 1, 71, 33, 2, false),
            planeRead(2, die, 2, 72, 33, 2)});
  b.flush();
  built &= expectGroup(b, {0, failing, 2});

  // a packet on a die of the stripe, open while the member reads are taken in
  b.runUntil([&] { return opsOfType(b, failing, kOpSense) > 0; }, 400000, "soft step of the failing member");
  const unsigned stripe_die = stripe[1];
  b.send(planeRead(20, stripe_die, 2, 80, 33, 2, false));
  b.flush();
  const uint64_t opened = env.cycle();
  while (env.members.size() < 2 && env.cycle() < opened + 200000 && env.errors() == 0) {
    b.run(100);
    Request stray = softAbort(250);
    stray.last = false;
    b.send(stray);
    b.flush();
  }
  for (unsigned n = 0; n < 3; ++n) {
    b.run(100);
    Request stray = softAbort(250);
    stray.last = false;
    b.send(stray);
    b.flush();
  }
  b.send(planeRead(21, stripe_die, 3, 81, 33, 2));
  b.flush();
  built &= expectGroup(b, {20, 21});
  b.drain();
  const Completion* c = b.completionOfTag(failing);
  if (!c || c->status != kOk || c->method != kMethodXor) {
    env.error("the failing member completed " + std::string(c ? statusName(c->status) : "never") + ", expected OK by XOR");
    built = false;
  }
  bool member_on_stripe_die = false;
  for (const OpRecord& op : env.ops) {
    member_on_stripe_die |= op.header.ctx >= kMemberBase && op.header.die == stripe_die;
  }
  built &= member_on_stripe_die && env.members.size() >= 2;
  env.checkSoftCounters();
  return b.finish(built, std::to_string(env.xor_checked) + " codewords rebuilt");
}

// RANDOM TRAFFIC WITH PACKETS
// Packets of one to five reads with members spread around the gap, reads that do not fit,
// duplicate tags, aborts of live tags and bad requests inside packets, single reads between
// them, short budgets, and with faults op errors, timeouts, late and corrupt statuses and
// late decodes. Completions, counters and every group step are checked.
struct PacketMix {
  unsigned packets = 150;
  unsigned dies = 24;
  unsigned blocks = 5;
  unsigned misfit_percent = 15;
  unsigned duplicate_percent = 3;
  unsigned abort_percent = 5;
  unsigned bad_percent = 3;
  unsigned short_budget_percent = 5;
  unsigned spread_percent = 30;  // packets whose members arrive apart
};

unsigned freePlaneTag(Bench& b, const std::set<unsigned>& taken) {
  for (unsigned attempt = 0; attempt < 512; ++attempt) {
    const unsigned tag = unsigned(b.env.rng() % 250);
    if (!b.env.model.live(tag) && !b.env.tagQueued(tag) && !taken.count(tag)) return tag;
  }
  return 256;
}

void randomPackets(Bench& b, const PacketMix& mix, unsigned& packets) {
  TopEnv& env = b.env;
  while (packets < mix.packets && env.errors() < 20) {
    b.run(1 + env.rng() % 30);
    if (env.liveJobs() > 150 || b.heldSlots() > 100) continue;
    const unsigned die = unsigned(env.rng() % mix.dies);
    const unsigned block = unsigned(env.rng() % mix.blocks);
    const unsigned wordline = unsigned(env.rng() % 64);
    const unsigned page_type = unsigned(env.rng() % 4);
    const bool host = env.rng() % 4 != 0;
    const unsigned size = 1 + unsigned(env.rng() % 5);
    const bool spread = env.rng() % 100 < mix.spread_percent;
    const std::vector<unsigned> planes = shuffledPlanes(env);
    std::set<unsigned> taken;
    std::vector<Request> transfers;
    for (unsigned k = 0; k < size; ++k) {
      const unsigned tag = freePlaneTag(b, taken);
      if (tag >= 256) break;
      taken.insert(tag);
      const unsigned budget = env.rng() % 100 < mix.short_budget_percent ? 20 + unsigned(env.rng() % 40) : 0;
      Request r = planeRead(tag, die, planes[k % kPlanes], stripeBlock(block, planes[k % kPlanes]), wordline,
                            page_type, false, randomMask(env), host, budget);
      if (env.rng() % 100 < mix.misfit_percent) {
        switch (env.rng() % 5) {
          case 0: r.die = unsigned(env.rng() % mix.dies); break;
          case 1: r.wordline = unsigned(env.rng() % 64); break;
          case 2: r.page_type = unsigned(env.rng() % 4); break;
          case 3: r.host = !r.host; break;
          default:
            r.plane = planes[0];
            r.block = stripeBlock(block, planes[0]);
            break;
        }
      }
      transfers.push_back(r);
      const unsigned roll = unsigned(env.rng() % 100);
      if (roll < mix.duplicate_percent && !env.model.jobs().empty()) {
        auto it = env.model.jobs().begin();
        std::advance(it, long(env.rng() % env.model.jobs().size()));
        Request dup = planeRead(it->first, die, planes[(k + 1) % kPlanes], 1, wordline, page_type, false);
        transfers.push_back(dup);
      } else if (roll < mix.duplicate_percent + mix.abort_percent && !env.model.jobs().empty()) {
        // never a member of this packet, whose later reads could then take its plane
        auto it = env.model.jobs().begin();
        std::advance(it, long(env.rng() % env.model.jobs().size()));
        if (!taken.count(it->first)) {
          Request abort = softAbort(it->first);
          abort.last = false;
          transfers.push_back(abort);
        }
      } else if (roll < mix.duplicate_percent + mix.abort_percent + mix.bad_percent) {
        Request bad = softAbort(250 + unsigned(env.rng() % 6));
        bad.last = false;
        if (env.rng() % 2) bad.kind = 2 + unsigned(env.rng() % 2);
        transfers.push_back(bad);
      }
    }
    if (transfers.empty()) continue;
    // the last transfer carries TLAST, except in packets left to end by their gap
    const bool by_gap = env.rng() % 8 == 0;
    for (size_t k = 0; k < transfers.size(); ++k) transfers[k].last = !by_gap && k + 1 == transfers.size();
    for (const Request& r : transfers) {
      if (spread) b.run(env.rng() % (b.gap + 4));
      b.send(r);
      b.flush();
    }
    if (by_gap) b.run(std::max(1u, b.gap) + 1);
    ++packets;
    if (packets % 16 == 0) b.checkGroups();
  }
}

TestResult planeRandom(uint64_t seed, bool faults, unsigned packets_wanted) {
  EnvOptions o = planeOptions(seed);
  if (faults) {
    o.faults.stall = 8000;
    o.faults.timeout = 2000;
    o.faults.corrupt = 2000;
    o.faults.late = 2000;
    o.faults.error = 2000;
    o.faults.decode_late = 2000;
  }
  TopEnv env(o);
  Bench b(env);
  const unsigned gap = 4 + unsigned(seed % 29);
  if (!b.bringUp(true, gap)) return b.finish(false, "bring-up");
  b.faults_possible = faults;
  PacketMix mix;
  mix.packets = packets_wanted;
  static const double retention[] = {0.0, 0.7, 1.5, 3.0, 0.0};
  for (unsigned d = 0; d < mix.dies; ++d) {
    for (unsigned stripe = 0; stripe < mix.blocks; ++stripe) {
      for (unsigned p = 0; p < kPlanes; ++p) env.channel.setRetention(d, stripeBlock(stripe, p), retention[stripe % 5]);
    }
  }
  unsigned packets = 0;
  randomPackets(b, mix, packets);
  b.drain();
  unsigned multi = 0;
  for (const Group& g : b.groups) multi += g.members.size() > 1 ? 1 : 0;
  std::ostringstream note;
  note << "gap " << gap << ", " << multi << " groups of two or more";
  if (faults) {
    note << ", " << env.timeouts_injected << " timeouts, " << env.corrupt_injected << " corrupt, " << env.late_statuses
         << " late, " << env.errors_injected << " errors";
  }
  const bool injected = !faults || env.timeouts_injected + env.corrupt_injected + env.errors_injected >= 3;
  return b.finish(packets >= packets_wanted && multi >= packets_wanted / 4 && injected, note.str());
}

TestResult testRandomPackets(uint64_t seed) { return planeRandom(seed, false, 200); }
TestResult testRandomPacketFaults(uint64_t seed) { return planeRandom(seed, true, 150); }

// GROUP LATENCY
// Packets of four hits on idle dies whose planes hold their offsets, some with a read of
// another idle die inside them, single reads to other dies between them, and background
// misses on dies 64 to 127. The first op of a group must be accepted within 10 cycles of
// the handshake of the read that closes it, and every single read hit within 10 cycles of
// its own.
constexpr unsigned kWarmDies = 32;
constexpr unsigned kLatencyStripe = 150;

TestResult planeLatency(uint64_t seed, unsigned groups_wanted, unsigned codeword_bits) {
  EnvOptions o = planeOptions(seed);
  o.config.usec_div = 320;
  o.codeword_bits = codeword_bits;
  o.op_stall = 0;
  o.cpl_stall = 0;
  if (codeword_bits > 4608) o.config.erased_ones = codeword_bits - 64;
  TopEnv env(o);
  Bench b(env);
  if (!b.bringUp(true, 16)) return b.finish(false, "bring-up");

  // an entry for every plane's block, taught by a read that passes past its first read
  for (unsigned d = 0; d < kWarmDies; ++d) {
    for (unsigned p = 0; p < kPlanes; ++p) {
      env.channel.setRetention(d, stripeBlock(kLatencyStripe, p), 3.0);
      b.send(planeRead(d * kPlanes + p, d, p, stripeBlock(kLatencyStripe, p), 1, 0, true, 0x1));
    }
  }
  b.drain();

  struct Measured {
    int group = -1;
    size_t single = ~size_t(0);
  };
  std::vector<Measured> pending;
  std::vector<uint64_t> group_latency, single_latency, plane_read_latency;
  unsigned early_set_offsets = 0;
  unsigned next_die = 0;
  uint64_t last_send = 0;
  std::set<unsigned> taken;
  auto free_tag = [&](unsigned low, unsigned high) {
    for (unsigned attempt = 0; attempt < 400; ++attempt) {
      const unsigned tag = low + unsigned(env.rng() % (high - low));
      if (!env.model.live(tag) && !env.tagQueued(tag) && !taken.count(tag)) return tag;
    }
    return 256u;
  };
  auto all_hit = [&](const std::vector<size_t>& indices) {
    for (size_t i : indices) {
      const Completion* c = b.completionOfTransfer(i);
      if (!c || !c->hit) return false;
    }
    return true;
  };
  auto first_op_of = [&](size_t index) -> uint64_t {
    const std::vector<const OpRecord*> ops = b.jobOps(index);
    return ops.empty() ? ~uint64_t(0) : ops.front()->cycle;
  };

  const uint64_t limit = env.cycle() + 2000ULL * groups_wanted + 400000;
  while (group_latency.size() < groups_wanted && env.errors() < 10) {
    if (env.cycle() > limit) {
      env.error("watchdog: " + std::to_string(group_latency.size()) + " group latencies measured");
      break;
    }
    // background misses
    if (env.pendingRequests() == 0 && env.liveJobs() < 80 && env.rng() % 3 == 0) {
      const unsigned tag = free_tag(128, 250);
      if (tag < 256) {
        b.send(planeRead(tag, 64 + unsigned(env.rng() % 64), unsigned(env.rng() % 4), 601, unsigned(env.rng() % 64),
                         unsigned(env.rng() % 4), true, 0x1));
      }
    }
    if (env.pendingRequests() == 0 && env.cycle() > last_send + 30) {
      const unsigned die = next_die++ % kWarmDies;
      const unsigned other = (die + 1 + unsigned(env.rng() % (kWarmDies - 1))) % kWarmDies;
      taken.clear();
      std::vector<unsigned> tags;
      for (unsigned k = 0; k < kPlanes; ++k) {
        tags.push_back(free_tag(0, 128));
        taken.insert(tags.back());
      }
      const unsigned single_tag = free_tag(0, 128);
      if (env.dieIdle(die) && env.dieIdle(other) && single_tag < 256 &&
          std::all_of(tags.begin(), tags.end(), [](unsigned t) { return t < 256; })) {
        const std::vector<unsigned> planes = shuffledPlanes(env);
        const unsigned wordline = 2 + unsigned(env.rng() % 14);
        std::vector<Request> reads;
        for (unsigned k = 0; k < kPlanes; ++k) {
          reads.push_back(planeRead(tags[k], die, planes[k], stripeBlock(kLatencyStripe, planes[k]), wordline, 0, false, 0x1));
        }
        const unsigned single_plane = unsigned(env.rng() % kPlanes);
        Request single = planeRead(single_tag, other, single_plane, stripeBlock(kLatencyStripe, single_plane),
                                   2 + unsigned(env.rng() % 14), 0, true, 0x1);
        // inside the packet after its first read, which opens the group, or after the packet
        const unsigned where = 1 + unsigned(env.rng() % 4);
        const size_t before = b.transfers.size();
        if (where == 4) {
          b.packet(reads);
          b.send(single);
        } else {
          reads.back().last = true;
          for (unsigned k = 0; k < kPlanes; ++k) {
            if (k == where) {
              single.last = false;
              b.send(single);
            }
            b.send(reads[k]);
          }
        }
        b.flush();
        Measured m;
        m.group = b.groupOf(tags.front());
        for (size_t i = before; i < b.transfers.size(); ++i) {
          if (b.transfers[i].request.tag == single_tag) m.single = i;
        }
        if (m.group < 0 || b.groups[size_t(m.group)].members.size() != kPlanes) {
          env.error("scenario: a packet of four did not form a group of four");
        } else {
          pending.push_back(m);
        }
        last_send = env.cycle();
      }
    }
    b.tick();

    for (auto it = pending.begin(); it != pending.end();) {
      const Group& g = b.groups[size_t(it->group)];
      bool done = it->single == ~size_t(0) || !b.jobInstanceLive(it->single);
      for (size_t i : g.transfers) done &= !b.jobInstanceLive(i);
      if (!done) {
        ++it;
        continue;
      }
      if (all_hit(g.transfers)) {
        uint64_t first = ~uint64_t(0), first_read = ~uint64_t(0);
        for (size_t i : g.transfers) {
          first = std::min(first, first_op_of(i));
          for (const OpRecord* op : b.jobOps(i)) {
            if (op->header.type == kOpPlaneRead) first_read = std::min(first_read, op->cycle);
          }
        }
        const uint64_t closed = b.transfers[g.transfers.back()].cycle;
        group_latency.push_back(first > closed ? first - closed : 0);
        if (first < closed) ++early_set_offsets;
        if (first_read != ~uint64_t(0)) plane_read_latency.push_back(first_read > closed ? first_read - closed : 0);
      }
      if (it->single != ~size_t(0) && all_hit({it->single})) {
        const uint64_t first = first_op_of(it->single);
        if (first != ~uint64_t(0)) single_latency.push_back(first - b.transfers[it->single].cycle);
      }
      it = pending.erase(it);
    }
  }

  auto worst = [](const std::vector<uint64_t>& v) { return v.empty() ? 0 : *std::max_element(v.begin(), v.end()); };
  auto mean = [](const std::vector<uint64_t>& v) {
    return v.empty() ? 0.0 : double(std::accumulate(v.begin(), v.end(), uint64_t(0))) / double(v.size());
  };
  auto histogram = [](const std::vector<uint64_t>& v) {
    std::map<uint64_t, unsigned> bins;
    for (uint64_t l : v) ++bins[l];
    std::string text;
    for (const auto& bin : bins) text += " " + std::to_string(bin.first) + ":" + std::to_string(bin.second);
    return text;
  };
  if (worst(group_latency) > 10) {
    env.error("closing read to first op of a group took " + std::to_string(worst(group_latency)) +
              " cycles (cycles:groups" + histogram(group_latency) + ")");
  }
  if (worst(single_latency) > 10) {
    env.error("request to first op of a single read took " + std::to_string(worst(single_latency)) +
              " cycles on a hit (cycles:reads" + histogram(single_latency) + ")");
  }
  char note[240];
  std::snprintf(note, sizeof note,
                "group latency over %zu groups: max %llu, mean %.2f cycles (%u first ops before the close); first "
                "PLANE_READ mean %.2f; single reads %zu, max %llu",
                group_latency.size(), static_cast<unsigned long long>(worst(group_latency)), mean(group_latency),
                early_set_offsets, mean(plane_read_latency), single_latency.size(),
                static_cast<unsigned long long>(worst(single_latency)));
  return b.finish(group_latency.size() >= groups_wanted && single_latency.size() >= groups_wanted / 2, note);
}

TestResult testPlaneLatency(uint64_t seed) { return planeLatency(seed, 100, 4608); }
TestResult testPlaneLatencyFull(uint64_t seed) { return planeLatency(seed, 1000, 36864); }

// ONE REQUEST PER CYCLE WITH PACKETS
// Every die holds an op whose status is kept back. Packets of two to four reads and single
// reads then arrive on every cycle, and s_req must take each of them.
TestResult testPlaneThroughput(uint64_t seed) {
  EnvOptions o = planeOptions(seed);
  o.op_stall = 0;
  TopEnv env(o);
  Bench b(env);
  if (!b.bringUp(true, 16)) return b.finish(false, "bring-up");
  env.hold_status = true;
  for (unsigned d = 0; d < 128; ++d) b.send(planeRead(d, d, d % 4, 700, 1, 0, true, 0x1));
  b.runUntil([&] { return env.ops.size() >= 128; }, 20000, "one op on every die");
  const uint64_t stalls_before = env.req_stall_cycles;
  const size_t first = b.transfers.size();
  unsigned tag = 128;
  while (tag < 256) {
    const unsigned die = unsigned(env.rng() % 128);
    const unsigned size = std::min(256u - tag, 1 + unsigned(env.rng() % 4));
    const std::vector<unsigned> planes = shuffledPlanes(env);
    std::vector<Request> reads;
    for (unsigned k = 0; k < size; ++k) reads.push_back(planeRead(tag++, die, planes[k], 701, 2, 1, false, 0x1));
    b.packet(reads);
  }
  b.flush();
  const uint64_t cycles = b.transfers.back().cycle - b.transfers[first].cycle + 1;
  const uint64_t stalls = env.req_stall_cycles - stalls_before;
  if (stalls) env.error("s_req refused " + std::to_string(stalls) + " cycles while all dies were busy");
  env.hold_status = false;
  unsigned grouped = 0;
  for (const Group& g : b.groups) grouped += g.members.size() > 1 ? 1 : 0;
  char note[120];
  std::snprintf(note, sizeof note, "128 reads in %u groups of two or more taken in %llu cycles, %llu refused", grouped,
                static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(stalls));
  return b.finish(grouped >= 20 && cycles == 128, note);
}

// WARM CACHE ON FOUR-PLANE GROUP READS
// The warm-cache figure with every measured read a member of a four-plane packet, on the
// channel with the per-plane shift. A stripe zone is warmed by one packet per page type at
// one wordline and counts once each plane recovered a warming read past its first read.
// Die-wide mode sends the same packets, which then run singly, for information.
constexpr unsigned kZoneWordlines = 16;
constexpr double kMeasureRetention[3] = {1.0, 3.0, 5.0};
constexpr unsigned kMeasureValleyConfig = 0x02027115;
constexpr unsigned kMeasureValleySat = 1850;
constexpr unsigned kCacheEntries = 8192;

struct StripeZone {
  unsigned die = 0;
  unsigned stripe = 0;
  unsigned zone = 0;
  unsigned wordline = 0;
};

struct PlaneTally {
  unsigned tried = 0;
  unsigned warmed = 0;
  unsigned reads = 0;
  unsigned first = 0;
  unsigned hits = 0;
  unsigned in_four = 0;     // measured reads that ran in a group of four
  unsigned in_smaller = 0;  // in a group of two or three
  unsigned single = 0;
  uint64_t read_ops = 0;
  uint64_t plane_read_ops = 0;
  uint64_t busy_cycles = 0;
  unsigned miscorrected = 0;
};

int measurementWeight(unsigned level) {
  const int eighths = (7 * 8 * kValleyWeight[level] * 2 + 32) / 64;
  return level == 7 ? -eighths : eighths;
}

bool measurementBringUp(Bench& b, bool independent) {
  TopEnv& env = b.env;
  b.reset(8);
  if (!env.waitReady()) return false;
  env.writeScalars(env.options.config);
  TableBank bank = env.defaultTables();
  for (unsigned level = 0; level < kQlcLevels; ++level) {
    bank.level_map[level].weight = measurementWeight(level);
    bank.level_map[level].minimum = -64;
    bank.level_map[level].maximum = 63;
  }
  env.loadTables(bank);
  env.loadSoftFirmware();
  env.apbDrain();
  if (!env.commitBank()) env.error("bank commit refused");
  env.model.valley_built = true;
  bool refused = false;
  env.apbWrite(soft_reg::kValleyCfg, kMeasureValleyConfig, [&](bool e) {
    refused |= e;
    if (!e) env.model.config.valley_cfg = kMeasureValleyConfig;
  });
  env.apbWrite(reg::kValleySat, kMeasureValleySat, [&](bool e) {
    refused |= e;
    if (!e) env.model.config.valley_sat = kMeasureValleySat;
  });
  env.apbDrain();
  if (refused) env.error("valley registers refused");
  return b.writeConfig(independent, 16, true) && env.errors() == 0;
}

unsigned wrongPasses(const TopEnv& env, const Completion& c) {
  auto it = env.miscorrected_passes.find(c.tag);
  return it == env.miscorrected_passes.end() ? 0 : it->second & c.pass;
}

bool settleAll(Bench& b) {
  const bool done = b.runUntil([&] { return b.env.pendingRequests() == 0 && b.env.liveJobs() == 0; }, 4000000,
                               "every read completed");
  b.run(64);
  return done;
}

std::vector<StripeZone> warmStripeZones(Bench& b, double retention, unsigned first_stripe, unsigned wanted,
                                        PlaneTally& tally) {
  TopEnv& env = b.env;
  const unsigned zones_per_batch = 15;
  const unsigned reads_per_zone = kPlanes * kPageTypes;
  std::vector<StripeZone> warmed;
  while (warmed.size() < wanted && tally.tried < 4 * wanted && env.errors() == 0) {
    std::vector<StripeZone> batch;
    const size_t first_transfer = b.transfers.size();
    while (batch.size() < zones_per_batch && warmed.size() + batch.size() < wanted) {
      StripeZone z;
      z.die = unsigned(env.rng() % 128);
      z.stripe = first_stripe + tally.tried;
      z.zone = unsigned(env.rng() % 4);
      z.wordline = z.zone * kZoneWordlines + unsigned(env.rng() % kZoneWordlines);
      const unsigned tag = unsigned(batch.size()) * reads_per_zone;
      for (unsigned p = 0; p < kPlanes; ++p) env.channel.setRetention(z.die, stripeBlock(z.stripe, p), retention);
      for (unsigned pt = 0; pt < kPageTypes; ++pt) {
        std::vector<Request> reads;
        for (unsigned p = 0; p < kPlanes; ++p) {
          reads.push_back(planeRead(tag + pt * kPlanes + p, z.die, p, stripeBlock(z.stripe, p), z.wordline, pt, false));
        }
        b.packet(reads);
      }
      batch.push_back(z);
      ++tally.tried;
    }
    env.miscorrected_passes.clear();
    settleAll(b);
    std::vector<unsigned> recovered(batch.size(), 0);
    for (size_t i = first_transfer; i < b.transfers.size(); ++i) {
      const Completion* c = b.completionOfTransfer(i);
      const unsigned tag = b.transfers[i].request.tag;
      if (!c || tag / reads_per_zone >= batch.size()) continue;
      const bool good = c->status == kOk && !c->untrusted && c->method != kMethodFirst && wrongPasses(env, *c) == 0;
      if (good) recovered[tag / reads_per_zone] |= 1u << b.transfers[i].request.plane;
    }
    for (size_t i = 0; i < batch.size(); ++i) {
      if (recovered[i] == 0xf) warmed.push_back(batch[i]);
    }
    b.checkGroups();
  }
  tally.warmed = unsigned(warmed.size());
  return warmed;
}

void measureStripeZones(Bench& b, const std::vector<StripeZone>& zones, unsigned packets_per_zone,
                        PlaneTally& tally) {
  TopEnv& env = b.env;
  const unsigned zones_per_batch = std::max(1u, 60 / packets_per_zone);
  for (size_t first = 0; first < zones.size() && env.errors() == 0; first += zones_per_batch) {
    const size_t first_transfer = b.transfers.size();
    unsigned tag = 0;
    for (size_t k = first; k < std::min(zones.size(), first + zones_per_batch); ++k) {
      const StripeZone& z = zones[k];
      for (unsigned n = 0; n < packets_per_zone; ++n) {
        unsigned wordline = z.zone * kZoneWordlines + unsigned(env.rng() % (kZoneWordlines - 1));
        if (wordline >= z.wordline) ++wordline;
        const unsigned page_type = unsigned(env.rng() % kPageTypes);
        const bool single = n % 2 == 0;
        std::vector<Request> reads;
        for (unsigned p = 0; p < kPlanes; ++p) {
          const unsigned mask = single ? 1u << unsigned(env.rng() % kCodewordsPerPage) : 0xfu;
          reads.push_back(planeRead(tag++, z.die, p, stripeBlock(z.stripe, p), wordline, page_type, false, mask));
        }
        b.packet(reads);
      }
    }
    env.miscorrected_passes.clear();
    settleAll(b);
    b.checkGroups();
    for (size_t i = first_transfer; i < b.transfers.size(); ++i) {
      const Transfer& t = b.transfers[i];
      const Completion* c = b.completionOfTransfer(i);
      if (!t.accepted || !c) continue;
      ++tally.reads;
      tally.first += c->status == kOk && c->method == kMethodFirst && !c->untrusted && wrongPasses(env, *c) == 0 ? 1 : 0;
      tally.hits += c->hit ? 1 : 0;
      tally.miscorrected += maskCount(wrongPasses(env, *c));
      const Group* g = t.group >= 0 ? &b.groups[size_t(t.group)] : nullptr;
      const size_t ran = g && g->walked && g->plane_op ? g->members.size() - size_t(std::count(g->left.begin(), g->left.end(), true)) : 1;
      if (ran == kPlanes) {
        ++tally.in_four;
      } else if (ran > 1) {
        ++tally.in_smaller;
      } else {
        ++tally.single;
      }
      for (const OpRecord* op : b.jobOps(i)) {
        tally.read_ops += op->header.type == kOpRead ? 1 : 0;
        tally.plane_read_ops += op->header.type == kOpPlaneRead ? 1 : 0;
        if (op->status_cycle > op->cycle) tally.busy_cycles += op->status_cycle - op->cycle;
      }
    }
  }
}

TestResult warmCachePlanes(uint64_t seed, unsigned zones_per_setting, unsigned packets_per_zone, unsigned reads_needed,
                           bool independent) {
  EnvOptions o = planeOptions(seed);
  o.config.usec_div = 320;
  o.codeword_bits = 36864;
  o.config.erased_ones = 36864 - 64;
  o.config.trust = 4095;
  TopEnv env(o);
  QlcSettings settings = env.channel.settings();
  settings.seed = 1;
  settings.plane_variation = kPlaneVariation;
  env.channel = QlcChannel(settings);
  Bench b(env);
  if (!g_lean_build) env.error("the warm-cache run uses the build without soft read and XOR recovery (--lean)");
  if (!measurementBringUp(b, independent)) return b.finish(false, "bring-up");

  bool met = true;
  unsigned plane_zones = 0;
  std::ostringstream rates;
  const char* mode = independent ? "per-plane" : "die-wide";
  for (unsigned s = 0; s < 3; ++s) {
    const double retention = kMeasureRetention[s];
    PlaneTally tally;
    const std::vector<StripeZone> zones = warmStripeZones(b, retention, 1000 * (s + 1), zones_per_setting, tally);
    measureStripeZones(b, zones, packets_per_zone, tally);
    plane_zones += kPlanes * tally.warmed;
    const double rate = tally.reads ? 100.0 * tally.first / tally.reads : 0.0;
    const double reads = tally.reads ? double(tally.reads) : 1.0;
    met &= tally.reads >= reads_needed;
    if (independent) met &= tally.first * 10 >= tally.reads * 9 && tally.in_four * 10 >= tally.reads * 9;
    std::printf("  warm cache on planes, %s, r = %.0f: %u of %u reads decode on the first read (%.1f%%), %u hits, "
                "%u miscorrected passes counted as failures, %u of %u stripe zones recovered\n",
                mode, retention, tally.first, tally.reads, rate, tally.hits, tally.miscorrected, tally.warmed,
                tally.tried);
    std::printf("  warm cache on planes, %s, r = %.0f: %u reads in groups of four, %u in smaller groups, %u single; "
                "%.3f READ and %.3f PLANE_READ ops and %.1f die busy cycles per read\n",
                mode, retention, tally.in_four, tally.in_smaller, tally.single, double(tally.read_ops) / reads,
                double(tally.plane_read_ops) / reads, double(tally.busy_cycles) / reads);
    std::fflush(stdout);
    char text[48];
    std::snprintf(text, sizeof text, "%.1f%% of %u", rate, tally.reads);
    rates << (s == 0 ? "" : ", ") << text;
  }
  met &= plane_zones < kCacheEntries;
  return b.finish(met, std::string(mode) + " mode, first-read rate " + rates.str() + " at r = 1, 3, 5" +
                           (independent ? ", target 90%" : ", for information"));
}

TestResult testWarmCachePlanes(uint64_t seed) { return warmCachePlanes(seed, 64, 4, 500, true); }
TestResult testWarmCachePlanesShort(uint64_t seed) { return warmCachePlanes(seed, 6, 3, 60, true); }
TestResult testWarmCachePlanesWide(uint64_t seed) { return warmCachePlanes(seed, 64, 4, 500, false); }

TestRegistration r_groups("plane_groups", testGroups);
TestRegistration r_singles("plane_singles", testSingles);
TestRegistration r_commit("plane_commit", testCommitInPacket);
TestRegistration r_config("plane_config", testConfigWrites);
TestRegistration r_open_leave("plane_open_leave", testOpenLeave);
TestRegistration r_abort_reuse("plane_abort_reuse", testAbortReuse);
TestRegistration r_invalidate("plane_invalidate", testInvalidate);
TestRegistration r_member_bound("plane_member_bound", testMemberBound);
TestRegistration r_slots("plane_slots", testSlots);
TestRegistration r_restore("plane_restore", testRestore);
TestRegistration r_two_groups("plane_two_groups", testTwoGroups);
TestRegistration r_faults("plane_group_faults", testGroupFaults);
TestRegistration r_reset("plane_reset", testReset);
TestRegistration r_soft("plane_soft_member", testSoftMember);
TestRegistration r_xor("plane_xor_member", testXorMember);
TestRegistration r_random("plane_random", testRandomPackets);
TestRegistration r_random_faults("plane_random_faults", testRandomPacketFaults);
TestRegistration r_latency("plane_latency", testPlaneLatency);
TestRegistration r_latency_full("plane_latency_full", testPlaneLatencyFull);
TestRegistration r_throughput("plane_throughput", testPlaneThroughput);
TestRegistration r_warm("warm_cache_planes", testWarmCachePlanes);
TestRegistration r_warm_short("warm_cache_planes_short", testWarmCachePlanesShort);
TestRegistration r_warm_wide("warm_cache_planes_wide", testWarmCachePlanesWide);

}  // namespace

}  // namespace plane

}  // namespace rrm_dv
