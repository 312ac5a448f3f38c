// Tests of per-plane offsets and multi-plane group steps, included by sched_tb.cpp.
// Every expected sequence comes from the rules of Multi-plane reads in the
// interface specification, applied to what the test set up.

// COMMON STEPS

std::vector<int> ops_on_die(const Env& env, int die, size_t start, std::vector<int>* planes = nullptr,
                            std::vector<int>* ctxs = nullptr) {
  std::vector<int> types;
  for (size_t i = start; i < env.op_log.size(); ++i) {
    const Op& op = env.op_log[i];
    if (op.die != die) continue;
    types.push_back(op.type);
    if (planes) planes->push_back(op.plane);
    if (ctxs) ctxs->push_back(op.ctx);
  }
  return types;
}

size_t ops_count_on(const Env& env, int die) {
  size_t count = 0;
  for (const Op& op : env.op_log) count += op.die == die;
  return count;
}

// Lets the die run until it has taken count ops in all, then holds its statuses.
// The status of the last op comes at least two cycles later, so it is held.
bool run_to_op(Env& env, int die, size_t count) {
  env.release_held(die);
  bool reached = env.run_until([&] { return ops_count_on(env, die) >= count; }, 2000);
  env.held_dies.push_back(die);
  return reached;
}

// The op sequence of a group step on planes whose offsets are known or not.
std::vector<int> group_sequence(size_t members, const std::vector<bool>& needs_set) {
  std::vector<int> types;
  for (size_t i = 0; i < members; ++i)
    if (needs_set[i]) types.push_back(OP_SET);
  for (size_t i = 0; i + 1 < members; ++i) types.push_back(OP_PLANE_READ);
  types.push_back(OP_READ);
  for (size_t i = 0; i < members; ++i) types.push_back(OP_DATA_OUT);
  return types;
}

int frees_of(const Env& env, int slot, uint64_t since = 0) {
  int count = 0;
  for (const auto& entry : env.free_log) count += entry.second == slot && entry.first >= since;
  return count;
}

std::vector<int> plane_list(int count, int first = 0) {
  std::vector<int> planes;
  for (int i = 0; i < count; ++i) planes.push_back((first + i) % kPlanes);
  return planes;
}

std::vector<Offsets> offsets_list(int count, int base) {
  std::vector<Offsets> offsets;
  for (int i = 0; i < count; ++i) offsets.push_back(flat_offsets(base + 3 * i));
  return offsets;
}

bool all_done(const Env& env, const std::vector<int>& ctxs) {
  for (int ctx : ctxs)
    if (ctx < 0 || env.job(ctx).step_open) return false;
  return true;
}

// PER-PLANE TRACKER
// With PLANE_CFG.independent set, a SET_OFFSETS on one plane leaves the others
// unknown. With it clear, it sets every plane of the die.
void test_plane_tracker() {
  Env env(401);
  env.policy_auto = false;
  env.force_bank = 0;
  env.cfg_plane_independent = true;
  env.reset();
  std::vector<std::string> errors;
  Offsets a = flat_offsets(6), b = flat_offsets(-4);
  std::vector<int> types;
  int die = 2;
  auto run = [&](int plane, const Offsets& offsets) {
    size_t start = env.op_log.size();
    int ctx = env.start_job(die, true, 1, offsets, 0x1, false, -1, plane);
    env.run_until([&] { return !env.job(ctx).step_open; }, 1000);
    types = types_since(env, ctx, start);
    int result = env.job(ctx).last_result;
    env.finish_job(ctx);
    return result;
  };
  struct Case {
    bool independent;
    int plane;
    Offsets offsets;
    bool set;
  };
  // The expected SET follows from the planes each earlier SET wrote.
  std::vector<Case> cases = {{true, 0, a, true},  {true, 1, a, true},  {true, 0, a, false}, {true, 1, a, false},
                             {true, 1, b, true},  {true, 0, a, false}, {false, 2, b, true}, {false, 3, b, false},
                             {false, 0, b, false}, {true, 3, a, true}, {true, 2, b, false}};
  std::string note;
  for (const Case& item : cases) {
    env.cfg_plane_independent = item.independent;
    int result = run(item.plane, item.offsets);
    bool set = !types.empty() && types.front() == OP_SET;
    note += (set ? "S" : "R");
    expect(errors, result == SR_DONE && set == item.set,
           format("plane %d in %s mode ran %s, expected %s first", item.plane, item.independent ? "per-plane" : "die-wide",
                  trace_text(types).c_str(), item.set ? "SET" : "READ"));
  }
  merge_errors(errors, env.errors, "");
  report("plane_tracker", errors, true, note);
}

// PER-PLANE RESTORE
// DIE_CMD restore restores each plane with a level not known to be zero, lowest
// first, and none when all are known zero. Auto-restore restores the planes that
// hold a known non-zero level. Die-wide mode sends one RESTORE for the die.
void test_plane_restore() {
  Env env(402);
  env.policy_auto = false;
  env.force_bank = 0;
  env.cfg_plane_independent = true;
  env.reset();
  std::vector<std::string> errors;
  int die = 4;
  auto restores = [&](size_t start) {
    std::vector<int> planes;
    for (size_t i = start; i < env.op_log.size(); ++i)
      if (env.op_log[i].type == OP_RESTORE && env.op_log[i].die == die) planes.push_back(env.op_log[i].plane);
    return planes;
  };
  auto text = [](const std::vector<int>& planes) {
    std::string out;
    for (int plane : planes) out += std::to_string(plane);
    return out.empty() ? std::string("none") : out;
  };
  std::string note;

  // Every level unknown after reset: all four planes
  size_t start = env.op_log.size();
  env.die_command(die, CMD_RESTORE);
  env.run(200);
  std::vector<int> got = restores(start);
  expect(errors, got == std::vector<int>({0, 1, 2, 3}), "unknown die restored planes " + text(got));
  note += "unknown: " + text(got);

  // All known zero: nothing
  start = env.op_log.size();
  env.die_command(die, CMD_RESTORE);
  env.run(100);
  got = restores(start);
  expect(errors, got.empty(), "die known zero restored planes " + text(got));
  note += ", zero: " + text(got);

  // A job leaves non-zero levels on plane 2
  int ctx = env.start_job(die, true, 0, flat_offsets(9), 0x1, false, -1, 2);
  env.run_until([&] { return !env.job(ctx).step_open; }, 1000);
  env.finish_job(ctx);
  start = env.op_log.size();
  env.die_command(die, CMD_RESTORE);
  env.run(100);
  got = restores(start);
  expect(errors, got == std::vector<int>({2}), "plane 2 non-zero restored planes " + text(got));
  note += ", plane 2 set: " + text(got);

  // Auto-restore: planes 3 and 1 left non-zero, restored in plane order once idle
  int other = 5;
  env.die_command(other, CMD_RESTORE);
  env.run(200);
  int first = env.start_job(other, true, 0, flat_offsets(-7), 0x1, false, -1, 3);
  int second = env.start_job(other, true, 0, flat_offsets(5), 0x1, false, -1, 1);
  start = env.op_log.size();
  env.cfg_auto_restore = true;
  env.run_until([&] { return !env.job(first).step_open && !env.job(second).step_open; }, 2000);
  env.run(200);
  env.cfg_auto_restore = false;
  std::vector<int> auto_planes;
  for (size_t i = start; i < env.op_log.size(); ++i)
    if (env.op_log[i].type == OP_RESTORE && env.op_log[i].die == other) auto_planes.push_back(env.op_log[i].plane);
  expect(errors, auto_planes == std::vector<int>({1, 3}), "auto-restore planes " + text(auto_planes));
  note += ", auto: " + text(auto_planes);
  env.finish_job(first);
  env.finish_job(second);

  // Die-wide mode: one RESTORE of the whole die, which names plane 0
  env.cfg_plane_independent = false;
  start = env.op_log.size();
  env.die_command(die, CMD_RESTORE);
  env.run(100);
  got = restores(start);
  expect(errors, got == std::vector<int>({0}), "die-wide restore planes " + text(got));
  note += ", die-wide: " + text(got);
  merge_errors(errors, env.errors, "");
  report("plane_restore", errors, true, note);
}

// GROUPS OF TWO, THREE AND FOUR
// On unknown planes every member sets its plane first, in order of arrival.
// Again on the same offsets, the group reads at once. Mixed planes set only the
// unknown ones. Each group frees its slot once and counts one multi-plane op.
void test_group_sizes() {
  Env env(403);
  env.policy_auto = false;
  env.force_bank = 0;
  env.cfg_plane_independent = true;
  env.reset();
  std::vector<std::string> errors;
  std::string note;
  int plane_ops = 0;
  for (int size = 2; size <= 4; ++size) {
    int die = 6 + size;
    for (int round = 0; round < 3; ++round) {
      std::vector<int> planes = plane_list(size, size);
      std::vector<Offsets> offsets = offsets_list(size, 2 * size);
      std::vector<bool> needs_set(size, round == 0);
      // Round 2 moves the middle member's plane to new offsets
      if (round == 2) {
        offsets[size / 2] = flat_offsets(-11);
        needs_set[size / 2] = true;
      }
      size_t start = env.op_log.size();
      uint64_t since = env.cycle;
      std::vector<int> ctxs = env.start_packet(die, true, 1, planes, offsets, 0x3);
      int slot = env.slot_of(ctxs.front());
      env.run_until([&] { return all_done(env, ctxs); }, 3000);
      env.run(10);
      std::vector<int> ctx_order;
      std::vector<int> types = ops_on_die(env, die, start, nullptr, &ctx_order);
      std::vector<int> expected = group_sequence(size, needs_set);
      // Expected member of each op, from the same rules
      std::vector<int> expected_ctx;
      for (int i = 0; i < size; ++i)
        if (needs_set[i]) expected_ctx.push_back(ctxs[i]);
      for (int i = 0; i < size; ++i) expected_ctx.push_back(ctxs[i]);
      for (int i = 0; i < size; ++i) expected_ctx.push_back(ctxs[i]);
      bool done = true;
      for (int ctx : ctxs) done = done && env.job(ctx).last_result == SR_DONE;
      expect(errors, types == expected && ctx_order == expected_ctx && done,
             format("group of %d round %d ran %s", size, round, trace_text(types).c_str()));
      expect(errors, frees_of(env, slot, since) == 1, format("group of %d round %d freed slot %d %d times", size, round,
                                                            slot, frees_of(env, slot, since)));
      ++plane_ops;
      for (int ctx : ctxs) env.finish_job(ctx);
    }
    note += std::to_string(size) + ": ok ";
  }
  expect(errors, env.count_plane_ops == plane_ops,
         format("multi-plane op count %d, expected %d", env.count_plane_ops, plane_ops));
  merge_errors(errors, env.errors, "");
  report("group_sizes", errors, true, note);
}

// Review case 47: a member's deadline inside an open packet, then the rest of the
// packet, then another packet. The slot stays held until the group closes and
// ends, the late member runs, and the next packet takes the slot again.
void test_group_slot_lifetime() {
  Env env(404);
  env.policy_auto = false;
  env.cfg_plane_independent = true;
  env.reset();
  std::vector<std::string> errors;
  int die = 3;
  env.held_dies.push_back(die);
  int holder = env.start_job(die, true, 0, flat_offsets(1), 0x1);
  env.run(20);
  std::vector<int> first = env.start_packet(die, true, 2, {0}, {flat_offsets(4)}, 0x1, false);
  int slot = env.slot_of(first[0]);
  env.run(20);
  env.remove_job(first[0]);
  env.run(40);
  expect(errors, env.job(first[0]).last_result == SR_REMOVED, "first member not removed at once");
  expect(errors, frees_of(env, slot) == 0, "slot freed while its group was open");
  env.finish_job(first[0]);
  int late = env.join_packet(slot, 1, flat_offsets(8), true);
  env.run(30);
  expect(errors, frees_of(env, slot) == 0, "slot freed before the late member's step");
  env.release_held(die);
  env.run_until([&] { return !env.job(late).step_open && !env.job(holder).step_open; }, 3000);
  env.run(10);
  std::vector<int> types = ops_of(env, late);
  expect(errors, env.job(late).last_result == SR_DONE && !types.empty() && types.back() == OP_DATA_OUT &&
                     std::find(types.begin(), types.end(), OP_PLANE_READ) == types.end(),
         "late member ran " + trace_text(types) + ", expected a single read's step");
  expect(errors, frees_of(env, slot) == 1, format("slot freed %d times after the late member", frees_of(env, slot)));
  env.finish_job(late);
  env.finish_job(holder);
  // The next packet takes the freed slot
  uint64_t since = env.cycle;
  std::vector<int> next = env.start_packet(die, true, 2, {2, 3}, offsets_list(2, 5), 0x1);
  env.run_until([&] { return all_done(env, next); }, 3000);
  env.run(10);
  expect(errors, env.slot_of(next[0]) == slot, "the next packet did not reuse the slot");
  expect(errors, env.job(next[0]).last_result == SR_DONE && env.job(next[1]).last_result == SR_DONE,
         "next packet did not complete");
  expect(errors, frees_of(env, slot, since) == 1, "next packet's slot not freed once");
  merge_errors(errors, env.errors, "");
  report("case47_slot_lifetime", errors, true, "late member: " + trace_text(types));
}

// Review case 48: the first member of a waiting group is aborted and its tag is
// reused at once on another die. The group keeps its own queue node.
void test_group_abort_reuse() {
  Env env(405);
  env.policy_auto = false;
  env.cfg_plane_independent = true;
  env.reset();
  std::vector<std::string> errors;
  int die = 3, other = 5;
  env.held_dies.push_back(die);
  int holder = env.start_job(die, true, 0, flat_offsets(1), 0x1);
  env.run(20);
  std::vector<int> group = env.start_packet(die, true, 1, {0, 1}, offsets_list(2, 3), 0x3);
  int behind = env.start_job(die, true, 0, flat_offsets(2), 0x1);
  env.run(20);
  int tag = group[0];
  env.remove_job(tag);
  env.run_until([&] { return !env.job(tag).step_open; }, 200);
  expect(errors, env.job(tag).last_result == SR_REMOVED, "first member not removed");
  env.finish_job(tag);
  int reused = env.start_job(other, true, 2, flat_offsets(6), 0x1, false, tag);
  expect(errors, reused == tag, "tag not free for reuse");
  env.run_until([&] { return !env.job(reused).step_open; }, 1000);
  expect(errors, env.job(reused).last_result == SR_DONE, "reused tag did not complete on its die");
  env.release_held(die);
  env.run_until([&] { return all_done(env, {group[1], behind, holder}); }, 3000);
  bool cross = false;
  for (const Op& op : env.op_log) cross = cross || (op.ctx == tag && op.die == die);
  std::vector<int> types = ops_of(env, group[1]);
  expect(errors, env.job(group[1]).last_result == SR_DONE && std::find(types.begin(), types.end(), OP_READ) != types.end(),
         "remaining member ran " + trace_text(types));
  expect(errors, env.job(behind).last_result == SR_DONE, "job behind the group did not run");
  expect(errors, !cross, "reused tag issued on the group's die");
  merge_errors(errors, env.errors, "");
  report("case48_abort_reuse", errors, true, "remaining member: " + trace_text(types));
}

// Review case 49: die-invalidate before, between and after the DATA_OUTs of a
// four-plane group. Members whose DATA_OUT has not gone out end TAINTED without
// a deadline, the one whose DATA_OUT is outstanding ends TAINTED with it, and
// those whose DATA_OUT returned have ended DONE.
void test_group_taint() {
  std::vector<std::string> errors;
  std::string note;
  // Op count at which the die is stopped: 0 the group waits open with no op,
  // 4 the READ is outstanding, 7 the third DATA_OUT, 8 the last DATA_OUT.
  for (int stop : {0, 4, 7, 8}) {
    Env env(410 + stop);
    env.policy_auto = false;
    env.force_bank = 0;
    env.cfg_plane_independent = true;
    env.reset();
    int die = 5;
    std::vector<int> planes = plane_list(4);
    std::vector<Offsets> offsets = offsets_list(4, 1);
    // Warm the planes so that the step has no SET_OFFSETS
    std::vector<int> warm = env.start_packet(die, true, 1, planes, offsets, 0x3);
    env.run_until([&] { return all_done(env, warm); }, 3000);
    for (int ctx : warm) env.finish_job(ctx);
    size_t start = ops_count_on(env, die);
    std::vector<int> ctxs;
    if (stop == 0) {
      ctxs = env.start_packet(die, true, 1, {0, 1, 2}, {offsets[0], offsets[1], offsets[2]}, 0x3, false);
      env.run(30);
    } else {
      env.held_dies.push_back(die);
      ctxs = env.start_packet(die, true, 1, planes, offsets, 0x3);
      run_to_op(env, die, start + stop);
    }
    uint64_t invalidate_cycle = env.cycle;
    env.die_command(die, CMD_INVALIDATE);
    env.run(5);
    env.release_held(die);
    if (stop == 0) env.close_group(env.slot_of(ctxs[0]));
    env.run_until([&] { return all_done(env, ctxs); }, 3000);
    std::string line = std::to_string(stop) + ":";
    for (size_t i = 0; i < ctxs.size(); ++i) {
      const Job& job = env.job(ctxs[i]);
      // Expected from the ops sent before the invalidate
      bool dout_sent = stop >= 5 + static_cast<int>(i);
      bool dout_back = stop >= 6 + static_cast<int>(i);
      int expected = dout_back ? SR_DONE : SR_TAINTED;
      std::vector<EventRecord> events = events_of(env, ctxs[i]);
      const EventRecord* last = events.empty() ? nullptr : &events.back();
      const Op* dout = op_since(env, ctxs[i], OP_DATA_OUT, 0);
      bool ok = last && last->result == expected && last->data_out == dout_sent && events.size() == 1 &&
                (!dout_sent || (dout && last->deadline == dout->deadline));
      if (dout_sent && !dout_back) ok = ok && last && last->cycle > invalidate_cycle;
      expect(errors, ok, format("stop %d member %zu ended %s data_out %d, expected %s data_out %d", stop, i,
                                result_name(job.last_result), last ? last->data_out : -1, result_name(expected),
                                dout_sent));
      line += result_name(job.last_result)[0];
    }
    note += line + " ";
    merge_errors(errors, env.errors, format("stop %d: ", stop));
  }
  report("case49_taint_data_outs", errors, true, note);
}

// Review case 50: back-to-back packets of four hits on idle dies whose planes
// hold their offsets, with single reads to other dies between them. The first
// op of each group must reach the op request register within five cycles of
// the closing read's result, which is ten cycles from its handshake to m_op.
// Packets of two close while the group's take is in flight, so they also show
// a first member whose check was made as it arrived in the cycle of the take.
void test_group_latency(const char* name, int members, int seed) {
  Env env(seed);
  env.policy_auto = false;
  env.force_bank = 0;
  env.cfg_plane_independent = true;
  env.reset();
  std::vector<std::string> errors;
  std::vector<int> planes = plane_list(members);
  const int groups = 6;
  std::vector<std::vector<Offsets>> offsets;
  // Warm every die's planes
  for (int g = 0; g < groups; ++g) {
    offsets.push_back(offsets_list(members, g));
    std::vector<int> warm = env.start_packet(g, true, g % 4, planes, offsets[g], 0x1);
    env.run_until([&] { return all_done(env, warm); }, 3000);
    for (int ctx : warm) env.finish_job(ctx);
  }
  env.run(50);
  std::vector<std::vector<int>> packets;
  std::vector<int> singles;
  for (int g = 0; g < groups; ++g) {
    packets.push_back(env.start_packet(g, true, g % 4, planes, offsets[g], 0x1));
    singles.push_back(env.start_job(8 + g, true, 0, flat_offsets(0), 0x1));
    singles.push_back(env.start_job(8 + ((g + 3) % 8), true, 1, flat_offsets(2), 0x1));
  }
  env.run(400);
  int worst = 0;
  std::string note;
  for (const auto& packet : packets) {
    uint64_t closing = env.job(packet.back()).result_cycle;
    uint64_t first = ~0ull;
    for (int ctx : packet)
      if (env.job(ctx).first_opq_cycle) first = std::min(first, env.job(ctx).first_opq_cycle);
    int latency = first == ~0ull ? 999 : static_cast<int>(first - closing);
    worst = std::max(worst, latency);
    note += std::to_string(latency) + " ";
    const Op* op = nullptr;
    for (const Op& entry : env.op_log)
      if (entry.ctx == packet.front() && !op) op = &entry;
    expect(errors, op && op->type == OP_PLANE_READ, "first op of a warm group is not its PLANE_READ");
  }
  expect(errors, worst <= 5, format("worst first op %d cycles after the closing result", worst));
  env.run_until([&] { return env.idle(); }, 5000);
  merge_errors(errors, env.errors, "");
  report(name, errors, true, "closing result to opq_valid: " + note);
}

// Op error and op timeout inside a group step. Every member whose DATA_OUT status
// has not returned OK ends with the error, and every plane of the die becomes
// unknown.
void test_group_errors() {
  std::vector<std::string> errors;
  std::string note;
  struct Case {
    int type;
    bool timeout;
    int skip;  // ops of the type that pass before the one that fails
  };
  for (Case item : {Case{OP_PLANE_READ, false, 0}, Case{OP_DATA_OUT, false, 0}, Case{OP_DATA_OUT, false, 2},
                    Case{OP_READ, true, 0}, Case{OP_DATA_OUT, true, 2}}) {
    Env env(420 + item.type + 10 * item.timeout + 100 * item.skip);
    env.policy_auto = false;
    env.force_bank = 0;
    env.cfg_plane_independent = true;
    env.cfg_op_timeout = 20;
    env.reset();
    int die = 7;
    std::vector<int> planes = plane_list(3, 1);
    std::vector<Offsets> offsets = offsets_list(3, 4);
    std::vector<int> warm = env.start_packet(die, true, 2, planes, offsets, 0x1);
    env.run_until([&] { return all_done(env, warm); }, 3000);
    for (int ctx : warm) env.finish_job(ctx);
    env.fail_die = die;
    env.fail_skip = item.skip;
    if (item.timeout) env.withhold_type = item.type;
    else env.fail_type = item.type;
    size_t start = env.op_log.size();
    std::vector<int> ctxs = env.start_packet(die, true, 2, planes, offsets, 0x1);
    env.run_until([&] { return all_done(env, ctxs); }, 6000);
    std::string line = std::string(op_name(item.type)) + " " + std::to_string(item.skip + 1) +
                       (item.timeout ? " timeout:" : " error:");
    // Members whose DATA_OUT returned before the failing op ended DONE, and the
    // others end with the failure.
    for (size_t i = 0; i < ctxs.size(); ++i) {
      int ctx = ctxs[i];
      bool returned = item.type == OP_DATA_OUT && static_cast<int>(i) < item.skip;
      int expected = returned ? SR_DONE : item.timeout ? SR_TIMEOUT : SR_ERROR;
      std::vector<EventRecord> events = events_of(env, ctx);
      bool ok = events.size() == 1 && events.back().result == expected;
      expect(errors, ok, format("%s member %d ended %s", line.c_str(), ctx,
                                events.empty() ? "none" : result_name(events.back().result)));
      line += result_name(env.job(ctx).last_result)[0];
    }
    expect(errors, types_since(env, ctxs[0], start).size() >= 1, "no op of the group went out");
    if (item.timeout) {
      // Firmware releases the die, and a new group sets every plane again
      env.die_command(die, CMD_RELEASE);
      env.run(20);
    }
    for (int ctx : ctxs) env.finish_job(ctx);
    size_t again = env.op_log.size();
    std::vector<int> next = env.start_packet(die, true, 2, planes, offsets, 0x1);
    env.run_until([&] { return all_done(env, next); }, 3000);
    std::vector<int> types = ops_on_die(env, die, again);
    expect(errors, types == group_sequence(3, {true, true, true}),
           line + " next group ran " + trace_text(types) + ", expected a SET on every plane");
    note += line + " ";
    merge_errors(errors, env.errors, line + " ");
  }
  report("group_error_timeout", errors, true, note);
}

// A member whose first step reaches a group that has ended runs singly, and the
// group frees its slot when it closes.
void test_group_member_after_end() {
  Env env(407);
  env.policy_auto = false;
  env.cfg_plane_independent = true;
  env.reset();
  std::vector<std::string> errors;
  int die = 9;
  std::vector<int> ctxs = env.start_packet(die, true, 1, {0, 1}, offsets_list(2, 2), 0x1, false);
  int slot = env.slot_of(ctxs[0]);
  env.run(40);
  env.die_command(die, CMD_INVALIDATE);
  env.run(30);
  expect(errors, env.job(ctxs[0]).last_result == SR_TAINTED && env.job(ctxs[1]).last_result == SR_TAINTED,
         "open group not tainted at once");
  expect(errors, frees_of(env, slot) == 0, "open group's slot freed before its close");
  int late = env.join_packet(slot, 2, flat_offsets(7), true);
  env.run_until([&] { return !env.job(late).step_open; }, 2000);
  env.run(10);
  std::vector<int> types = ops_of(env, late);
  expect(errors, env.job(late).last_result == SR_DONE && !types.empty() && types.back() == OP_DATA_OUT &&
                     std::find(types.begin(), types.end(), OP_PLANE_READ) == types.end(),
         "late member ran " + trace_text(types));
  expect(errors, frees_of(env, slot) == 1, format("slot freed %d times", frees_of(env, slot)));
  merge_errors(errors, env.errors, "");
  report("group_member_after_end", errors, true, "late member: " + trace_text(types));
}

// An op timeout found by the timer sweep ends an open group's step, and the group
// takes no member from then on. Ops of other dies held in front of the op request
// register keep the group from sending its step events, so it still holds the die
// when firmware releases the die and a late member arrives. That member runs as a
// single read once the group has let the die go.
void test_group_member_after_timeout() {
  Env env(409);
  env.policy_auto = false;
  env.cfg_plane_independent = true;
  env.cfg_op_timeout = 20;
  env.reset();
  std::vector<std::string> errors;
  int die = 6;
  // No status returns from the die's channel
  env.stuck_channel = die % kChannels;
  std::vector<int> ctxs = env.start_packet(die, true, 1, {0, 1}, offsets_list(2, 2), 0x1, false);
  int slot = env.slot_of(ctxs[0]);
  bool sent = env.run_until([&] { return ops_count_on(env, die) == 1; }, 200);
  expect(errors, sent, "open group sent no SET_OFFSETS");
  uint64_t set_cycle = env.cycle;

  // Two ops of other dies fill the op request register and the issue stage
  env.opq_ready_pct = 0;
  std::vector<int> others = {env.start_job(3, true, 0, flat_offsets(1), 0x1),
                             env.start_job(4, true, 0, flat_offsets(1), 0x1)};
  // Past the timeout by two sweeps, each visiting every die once in kDies cycles
  env.run(static_cast<int>(set_cycle + (env.cfg_op_timeout + 2) * kUsecPeriod + 2 * kDies - env.cycle));
  std::vector<int> group_ops = ops_on_die(env, die, 0);
  expect(errors, group_ops == std::vector<int>{OP_SET}, "open group ran " + trace_text(group_ops));

  // Released while the group still holds the die
  env.stuck_channel = -1;
  env.die_command(die, CMD_RELEASE);
  env.run(10);
  int late = env.join_packet(slot, 2, flat_offsets(9), true);
  env.run(20);
  expect(errors, env.job(ctxs[0]).step_open && env.job(ctxs[1]).step_open,
         "group step ended before the late member arrived, so the case misses its window");
  env.opq_ready_pct = 100;
  bool completed = env.run_until([&] { return all_done(env, ctxs) && all_done(env, others) && all_done(env, {late}); },
                                 3000);
  env.run(10);
  expect(errors, completed, "steps not done");
  for (int ctx : ctxs) {
    std::vector<EventRecord> events = events_of(env, ctx);
    expect(errors, events.size() == 1 && events.back().result == SR_TIMEOUT,
           format("member %d ended %s", ctx, events.empty() ? "none" : result_name(events.back().result)));
  }
  std::vector<int> types = ops_of(env, late);
  std::vector<EventRecord> events = events_of(env, late);
  expect(errors, events.size() == 1 && events.back().result == SR_DONE,
         format("late member ended %s", events.empty() ? "none" : result_name(events.back().result)));
  expect(errors, types == std::vector<int>{OP_SET, OP_READ, OP_DATA_OUT}, "late member ran " + trace_text(types));
  expect(errors, frees_of(env, slot) == 1, format("slot freed %d times", frees_of(env, slot)));
  merge_errors(errors, env.errors, "");
  report("group_member_after_timeout", errors, true, "late member: " + trace_text(types));
}

// An open group emptied by aborts before its take stays in the queue, and its
// close takes it out and frees the slot while the die is still busy. A closed
// group that loses its last member frees its slot at once.
void test_group_emptied() {
  Env env(408);
  env.policy_auto = false;
  env.cfg_plane_independent = true;
  env.cfg_op_timeout = 400;
  env.reset();
  std::vector<std::string> errors;
  int die = 11;
  env.held_dies.push_back(die);
  int holder = env.start_job(die, true, 0, flat_offsets(1), 0x1);
  env.run(20);
  std::vector<int> open = env.start_packet(die, true, 2, {0, 1}, offsets_list(2, 3), 0x1, false);
  int behind = env.start_job(die, true, 0, flat_offsets(4), 0x1);
  int slot = env.slot_of(open[0]);
  env.run(20);
  env.remove_job(open[0]);
  env.run(10);
  env.remove_job(open[1]);
  env.run(30);
  expect(errors, env.job(open[0]).last_result == SR_REMOVED && env.job(open[1]).last_result == SR_REMOVED,
         "members not removed");
  expect(errors, frees_of(env, slot) == 0, "open group freed before its close");
  uint64_t close_cycle = env.cycle;
  env.close_group(slot);
  env.run(20);
  uint64_t free_cycle = 0;
  for (const auto& entry : env.free_log)
    if (entry.second == slot) free_cycle = entry.first;
  expect(errors, frees_of(env, slot) == 1 && free_cycle > close_cycle && free_cycle < close_cycle + 12,
         format("emptied group freed %d times, %d cycles after its close", frees_of(env, slot),
                static_cast<int>(free_cycle - close_cycle)));
  // A closed group that loses its last member
  uint64_t second_since = env.cycle;
  std::vector<int> closed = env.start_packet(die, true, 2, {2, 3}, offsets_list(2, 6), 0x1);
  int second_slot = env.slot_of(closed[0]);
  env.run(20);
  env.remove_job(closed[0]);
  env.run(10);
  env.remove_job(closed[1]);
  env.run(20);
  expect(errors, frees_of(env, second_slot, second_since) == 1,
         format("closed group not freed when its last member left: %s %s, slot %d", 
                events_text(events_of(env, closed[0])).c_str(), events_text(events_of(env, closed[1])).c_str(),
                second_slot));
  env.release_held(die);
  env.run_until([&] { return all_done(env, {holder, behind}); }, 3000);
  expect(errors, env.job(behind).last_result == SR_DONE, "job behind the emptied groups did not run");
  merge_errors(errors, env.errors, "");
  report("group_emptied", errors, true,
         format("freed %d cycles after the close", static_cast<int>(free_cycle - close_cycle)));
}

// Random packets beside single reads with every fault, backpressure, removals
// and die-invalidates, in per-plane mode. The bench's die model reads each
// noted plane at its own offsets at the READ.
void test_group_random(uint32_t seed) {
  Env env(seed);
  env.cfg_plane_independent = true;
  env.cfg_op_timeout = 30;
  env.cfg_host_burst = 3;
  env.cfg_first_age = 4;
  env.opq_ready_pct = 70;
  env.sev_ready_pct = 70;
  env.fail_pct = 2;
  env.corrupt_pct = 1;
  env.withhold_pct = 1;
  env.stale_pct = 2;
  env.invalidate_pct = 1;
  env.rm_pct = 4;
  env.soft_pct = 10;
  env.reset();
  int packets = 0;
  for (int i = 0; i < 15000; ++i) {
    if (env.chance(10)) {
      if (env.chance(40)) {
        int size = env.rand_range(2, 4);
        std::vector<int> planes = plane_list(size, env.rand_range(0, 3));
        std::vector<Offsets> offsets;
        for (int m = 0; m < size; ++m) offsets.push_back(env.random_offsets(3));
        bool close = env.chance(85);
        std::vector<int> ctxs = env.start_packet(env.rand_range(0, kDies - 1), env.chance(60), env.rand_range(0, 3),
                                                 planes, offsets, env.rand_range(1, 15), close);
        if (!ctxs.empty() && !close) env.close_group(env.slot_of(ctxs[0]));
        packets += !ctxs.empty();
      } else {
        env.start_job(env.rand_range(0, kDies - 1), env.chance(60), env.rand_range(0, 3), env.random_offsets(4),
                      env.rand_range(1, 15), false, -1, env.rand_range(0, 3));
      }
    }
    if (i % 3000 == 2999) env.die_command(env.rand_range(0, kDies - 1), CMD_RESTORE);
    env.step_cycle();
  }
  env.invalidate_pct = 0;
  env.run_until([&] { return env.idle(); }, 20000);
  env.run(100);
  int held = 0;
  for (int slot = 0; slot < kSlots; ++slot) held += env.groups[slot].used && !env.groups[slot].freed;
  char note[320];
  std::snprintf(note, sizeof(note),
                "%d packets, %d multi-plane ops, %d steps done, %zu ops, timeouts %d, error %d/%d, slots held at the end %d",
                packets, env.count_plane_ops, env.jobs_done, env.op_log.size(), env.count_timeout, env.count_error,
                env.expect_error, held);
  bool ok = env.idle() && env.count_error == env.expect_error && held == 0 && env.count_plane_ops > 0;
  if (!env.idle()) env.errors.push_back("steps still open: " + std::to_string(env.open_steps()));
  report(("group_random_seed_" + std::to_string(seed)).c_str(), env, ok, note);
}

// A member whose DATA_OUT returned takes its next step on the die at once, and a
// later DATA_OUT of its group fails. The member's step has ended DONE, its next step
// waits for the group, and only the later members end OP_ERROR.
void test_group_error_next_step() {
  Env env(430);
  env.policy_auto = false;
  env.force_bank = 0;
  env.cfg_plane_independent = true;
  env.reset();
  std::vector<std::string> errors;
  int die = 6;
  std::vector<int> planes = plane_list(4);
  std::vector<Offsets> offsets = offsets_list(4, 2);
  std::vector<int> warm = env.start_packet(die, true, 1, planes, offsets, 0x1);
  env.run_until([&] { return all_done(env, warm); }, 3000);
  for (int ctx : warm) env.finish_job(ctx);
  env.fail_die = die;
  env.fail_type = OP_DATA_OUT;
  env.fail_skip = 2;
  std::vector<int> ctxs = env.start_packet(die, true, 1, planes, offsets, 0x1);
  std::vector<bool> stepped(4, false);
  env.run_until([&] {
    for (int i = 0; i < 2; ++i)
      if (!stepped[i] && !env.job(ctxs[i]).step_open) {
        stepped[i] = true;
        env.submit_step(ctxs[i], env.next_step(ctxs[i], true));
      }
    return stepped[0] && stepped[1] && all_done(env, ctxs);
  }, 6000);
  std::string note;
  for (size_t i = 0; i < ctxs.size(); ++i) {
    std::vector<EventRecord> events = events_of(env, ctxs[i]);
    int expected_first = i < 2 ? SR_DONE : SR_ERROR;
    bool ok = !events.empty() && events.front().result == expected_first && events.front().step == 0;
    if (i < 2) ok = ok && events.size() == 2 && events.back().step == 1;
    else ok = ok && events.size() == 1;
    expect(errors, ok, format("member %zu: %s", i, events_text(events).c_str()));
    note += events_text(events) + " ";
  }
  merge_errors(errors, env.errors, "");
  report("group_error_after_next_step", errors, true, note);
}

// A group's take is picked among the first steps of single reads, by the arrival
// of its first member. A packet on a low die arrives between single reads on
// higher dies while the op request is held, and its first op must go out after
// the singles that arrived before it and ahead of those that came after. Its
// planes hold other offsets than its first reads, so the take itself sends the
// first member's SET_OFFSETS. The request is let go with the last result, within
// the seven cycles of arrival order.
void test_group_arrival_order() {
  Env env(417);
  env.policy_auto = false;
  env.force_bank = 0;
  env.cfg_plane_independent = true;
  env.reset();
  std::vector<std::string> errors;
  const int top = kDies - 1;
  const int low = 1;
  std::vector<int> planes = plane_list(2);
  std::vector<int> warm = env.start_packet(low, true, 1, planes, offsets_list(2, 4), 0x1);
  env.run_until([&] { return all_done(env, warm); }, 3000);
  for (int ctx : warm) env.finish_job(ctx);
  env.run(50);

  size_t start = env.op_log.size();
  env.opq_ready_pct = 0;
  std::vector<std::vector<int>> units;
  units.push_back({env.start_job(top - 3, false, 0, flat_offsets(1), 0x1)});
  units.push_back({env.start_job(top - 2, false, 0, flat_offsets(2), 0x1)});
  units.push_back(env.start_packet(low, true, 1, planes, offsets_list(2, 9), 0x1));
  units.push_back({env.start_job(top - 1, false, 0, flat_offsets(3), 0x1)});
  units.push_back({env.start_job(top, false, 0, flat_offsets(4), 0x1)});
  env.run_until([&] { return env.job(units.back().front()).result_cycle != 0; }, 100);
  env.opq_ready_pct = 100;
  std::vector<int> all;
  for (const auto& unit : units) all.insert(all.end(), unit.begin(), unit.end());
  env.run_until([&] { return all_done(env, all); }, 3000);

  // Position of each unit's first op in the op log
  std::vector<size_t> first(units.size(), ~size_t(0));
  for (size_t i = start; i < env.op_log.size(); ++i)
    for (size_t u = 0; u < units.size(); ++u)
      if (first[u] == ~size_t(0) && std::find(units[u].begin(), units[u].end(), env.op_log[i].ctx) != units[u].end())
        first[u] = i;
  std::string note;
  for (size_t u = 0; u < units.size(); ++u) {
    expect(errors, first[u] != ~size_t(0), format("unit %zu sent no op", u));
    expect(errors, u == 0 || first[u] > first[u - 1], format("unit %zu sent its first op before unit %zu", u, u - 1));
    note += format("%s%d", u ? " " : "", env.job(units[u].front()).step.die);
  }
  const Op* lead = first_op_since(env, units[2].front(), start);
  expect(errors, lead && lead->type == OP_SET, "first op of the group is not its first member's SET_OFFSETS");
  expect(errors, all_done(env, all), "steps left open");
  merge_errors(errors, env.errors, "");
  report("group_arrival_order", errors, true, "dies in arrival order " + note);
}

void run_plane_tests() {
  test_group_arrival_order();
  test_group_error_next_step();
  test_plane_tracker();
  test_plane_restore();
  test_group_sizes();
  test_group_slot_lifetime();
  test_group_abort_reuse();
  test_group_taint();
  test_group_latency("case50_group_latency", 4, 406);
  test_group_latency("group_latency_pairs", 2, 416);
  test_group_errors();
  test_group_member_after_end();
  test_group_member_after_timeout();
  test_group_emptied();
  test_group_random(501);
  test_group_random(502);
  // SCHED_SOAK=n adds n more seeds of the random group test, for soak runs by hand.
  int soak = std::getenv("SCHED_SOAK") ? std::atoi(std::getenv("SCHED_SOAK")) : 0;
  for (int seed = 0; seed < soak; ++seed) test_group_random(1000 + seed);
}
