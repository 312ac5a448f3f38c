const
  JOB_COUNT: 3;                   -- 0 and 1 read planes 0 and 1 as group members, 2 is the single job
  VALUE_COUNT: 2;                 -- offset values, 0 is the default
  PLANE_COUNT: 2;
  SEQ_COUNT: 1;                   -- op sequence numbers (16 in the RTL)
  AUTO_RESTORE: true;
  DIE_RESETS: 1;                  -- firmware die resets in a run
  RESTORE_REQUESTS: 1;            -- firmware RESTORE requests in a run

  -- Model-only switches. The design is all true. False plants the design
  -- without that rule, to show the counterexample that motivated it.
  MODEL_OUT_OF_SERVICE: true;     -- a timed-out op keeps the die until its status or a release
  MODEL_TAINT: true;              -- die-invalidate under an owner taints the step
  MODEL_INVALIDATE_ORDER: true;   -- firmware rule on die reset and die-invalidate
  MODEL_CHECK_ALL: true;          -- the first PLANE_READ waits until every member is checked and set
  MODEL_SLOT_LIFETIME: true;      -- an open group keeps its slot when its last member leaves
  MODEL_GROUP_NODE: true;         -- a group has a queue node of its own
  MODEL_TAINT_DEADLINE: true;     -- a tainted member whose DATA_OUT went out waits for its decode
  MODEL_ABANDON: true;            -- the channel ends a multi-plane operation whose step has ended

type
  JobId: 0..JOB_COUNT-1;
  Who: 0..JOB_COUNT;              -- JOB_COUNT stands for RESTORE
  Owner: 0..JOB_COUNT+1;          -- JOB_COUNT+1 stands for the group
  NodeId: 0..JOB_COUNT;           -- queue node, JOB_COUNT is the group's own node
  Value: 0..VALUE_COUNT-1;
  Plane: 0..PLANE_COUNT-1;
  Place: 0..PLANE_COUNT;          -- member place, PLANE_COUNT when past the last
  Seq: 0..SEQ_COUNT-1;
  OpKind: enum { OP_SET, OP_PREAD, OP_READ, OP_DOUT };
  Op: record
    kind: OpKind;
    who: Who;
    plane: Plane;                 -- every plane for a SET in die-wide mode
    seq: Seq;
    value: Value;                 -- SET writes it, a read checks it (model only), DOUT none
  end;
  DieMode: enum { DIE_IDLE, DIE_OWNED, DIE_OUT };
  Event: enum { EV_DONE, EV_TIMEOUT, EV_ERROR, EV_TAINTED, EV_REMOVED, EV_PICKED };
  PolicyState: enum { P_FREE, P_STEP, P_ABORTING, P_ABORT_ENDED, P_PICKED };
  Result: enum { RES_OK, RES_FAIL };
  SlotState: enum { SLOT_FREE, SLOT_OPEN, SLOT_CLOSED };
  GroupPhase: enum { G_QUEUED, G_CHECK, G_READ, G_DOUT, G_ENDED };

var
  per_plane: boolean;             -- PLANE_CFG.independent, fixed for the run

  -- DIE AND CHANNEL
  die_value: array [Plane] of Value;
  die_page: array [Plane] of Who; -- whose read each page register holds, undefined if none
  noted: array [Plane] of boolean;  -- planes named by a PLANE_READ since the last READ
  noted_who: array [Plane] of Who;
  noted_value: array [Plane] of Value;
  noted_ended: boolean;           -- the step of the noted PLANE_READ has ended (model only)
  chan_valid: boolean;            -- the channel's one descriptor buffer for this die
  chan_op: Op;
  chan_done: boolean;             -- the sequencer has run the op
  chan_excused: boolean;          -- a die reset not yet invalidated at issue, or during the op
  chan_after_reset: boolean;      -- the op ran after a die reset not yet invalidated

  -- FIRMWARE
  fw_reset_pending: boolean;      -- firmware reset the die, die-invalidate not yet written

  -- TRACKER
  trk_known: array [Plane] of boolean;
  trk_value: array [Plane] of Value;

  -- SCHEDULER
  die_mode: DieMode;
  owner: Owner;
  restore_plane: Plane;           -- plane of the RESTORE that owns the die
  out_valid: boolean;             -- the one outstanding op, also while out of service
  out_op: Op;
  taint: boolean;
  next_seq: Seq;
  restore_req: array [Plane] of boolean;  -- firmware RESTORE waiting, plane 0 for the die in die-wide mode
  queue: array [NodeId] of NodeId;  -- host queue, head at 0
  queue_len: 0..JOB_COUNT+1;
  set_done: boolean;              -- the last op was a SET for the step or member now checked

  -- GROUP SLOT AND INTAKE
  intake_open: boolean;           -- intake's packet holds an open group
  slot: SlotState;
  grp_live: array [Plane] of boolean;  -- member of each place joined and not left
  grp_phase: GroupPhase;
  grp_next: Place;                -- place checked, read or read out next

  -- JOBS
  job: array [JobId] of record
    pol: PolicyState;
    value: Value;
    plane: Plane;
    dout_next: boolean;           -- scheduler's single-step progress
    in_group: boolean;            -- the step is a member's part of the group step
    step_live: boolean;           -- the step has not yet ended (model only)
    dout_sent: boolean;           -- a DATA_OUT of the step went out
    dec_busy: boolean;            -- a decode of the job can still write its buffer
    rm_req: boolean;              -- removal request from the policy to the scheduler
    bad: boolean;                 -- a read of this step ran at other offsets (model only)
  end;

  -- ENVIRONMENT BOUNDS, model only
  sent: array [JobId] of boolean; -- one read of each context in a run
  resets_left: 0..DIE_RESETS;
  restores_left: 0..RESTORE_REQUESTS;
  quiet: boolean;                 -- environment has stopped, for the progress check

-- QUEUE

function in_queue(n: NodeId): boolean;
begin
  for i: NodeId do
    if i < queue_len then
      if queue[i] = n then return true; end;
    end;
  end;
  return false;
end;

procedure enqueue(n: NodeId);
begin
  assert !in_queue(n) "node queued twice";
  queue[queue_len] := n;
  queue_len := queue_len + 1;
end;

procedure unlink(n: NodeId);
var found: boolean;
begin
  found := false;
  for i: NodeId do
    if i < queue_len then
      if queue[i] = n then found := true; end;
      if found & i + 1 < queue_len then queue[i] := queue[i + 1]; end;
    end;
  end;
  assert found "unlink of a node not in the queue";
  queue_len := queue_len - 1;
  undefine queue[queue_len];
end;

-- GROUP STATE

function is_member(p: Plane): boolean;
begin
  return slot != SLOT_FREE & grp_live[p];
end;

function member_count(): 0..PLANE_COUNT;
var n: 0..PLANE_COUNT;
begin
  n := 0;
  for p: Plane do
    if is_member(p) then n := n + 1; end;
  end;
  return n;
end;

function next_place(p: Place): Place;
begin
  for q: Plane do
    if q >= p & is_member(q) then return q; end;
  end;
  return PLANE_COUNT;
end;

function last_place(): Place;
var l: Place;
begin
  l := PLANE_COUNT;
  for p: Plane do
    if is_member(p) then l := p; end;
  end;
  return l;
end;

function group_owns(): boolean;
begin
  return die_mode = DIE_OWNED & owner = JOB_COUNT + 1;
end;

function group_step_of(w: Who): boolean;
begin
  if w >= PLANE_COUNT then return false; end;
  return group_owns() & job[w].in_group;
end;

-- TRACKER

function holds(p: Plane; v: Value): boolean;
begin
  return trk_known[p] & trk_value[p] = v;
end;

procedure tracker_unknown();
begin
  for p: Plane do
    trk_known[p] := false;
    undefine trk_value[p];
  end;
end;

procedure tracker_clear(p: Plane);
begin
  for q: Plane do
    if q = p | !per_plane then
      trk_known[q] := false;
      undefine trk_value[q];
    end;
  end;
end;

procedure tracker_set(p: Plane; v: Value);
begin
  for q: Plane do
    if q = p | !per_plane then
      trk_known[q] := true;
      trk_value[q] := v;
    end;
  end;
end;

-- GROUP CHECKS

-- Where the checks stop: the first place whose plane lacks its member's
-- offsets, or whose member may still join, PLANE_COUNT if none.
function check_stop(): Place;
var p: Place;
begin
  p := grp_next;
  while p < PLANE_COUNT do
    if grp_live[p] then
      if !holds(p, job[p].value) then return p; end;
      if !MODEL_CHECK_ALL & slot = SLOT_CLOSED then return PLANE_COUNT; end;
    elsif slot = SLOT_OPEN then
      return p;
    end;
    p := p + 1;
  end;
  return p;
end;

function group_waits(): boolean;
var p: Place;
begin
  if taint | grp_phase != G_CHECK then return false; end;
  p := check_stop();
  if p < PLANE_COUNT then return !grp_live[p]; end;
  return slot = SLOT_OPEN;
end;

-- POLICY

procedure start_step(j: JobId; v: Value);
begin
  if job[j].dec_busy then error "read repeated while a decode of its last step can still write its buffer"; end;
  job[j].value := v;
  job[j].dout_next := false;
  job[j].in_group := false;
  job[j].step_live := true;
  job[j].dout_sent := false;
  job[j].bad := false;
end;

procedure new_step(j: JobId; v: Value);
begin
  start_step(j, v);
  enqueue(j);
end;

procedure complete(j: JobId);
begin
  assert !job[j].rm_req "completion with a removal request pending";
  assert !in_queue(j) "completion of a queued job";
  assert !job[j].step_live "completion with its step live";
  assert !(die_mode = DIE_OWNED & owner = j) "completion of the die owner";
  if job[j].dec_busy then error "completion while a decode can still write the buffer"; end;
  undefine job[j];
  job[j].pol := P_FREE;
  job[j].in_group := false;
  job[j].step_live := false;
  job[j].dec_busy := false;
  job[j].rm_req := false;
end;

function is_step_end(e: Event): boolean;
begin
  return e = EV_DONE | e = EV_TIMEOUT | e = EV_ERROR | e = EV_TAINTED;
end;

-- The policy takes each event as it is sent. After a step whose DATA_OUT
-- went out, it waits for that decode to report or pass its deadline.
procedure policy_event(j: JobId; e: Event; data_out: boolean);
begin
  if is_step_end(e) & data_out then job[j].dec_busy := false; end;
  switch job[j].pol
  case P_STEP:
    switch e
    case EV_DONE, EV_TIMEOUT, EV_ERROR:
      if e = EV_DONE & job[j].bad then
        error "step reported done after a read at other offsets";
      end;
      complete(j);
    case EV_TAINTED:
      -- same offsets under a new step number as a single read
      new_step(j, job[j].value);
    else
      error "removal answer with no removal request";
    end;
  case P_ABORTING:
    switch e
    case EV_REMOVED:
      complete(j);
    case EV_PICKED:
      job[j].pol := P_PICKED;
    else
      cover "step ended before the removal answer" true;
      job[j].pol := P_ABORT_ENDED;
    end;
  case P_ABORT_ENDED:
    if e = EV_PICKED then complete(j); else error "unexpected event after step end while aborting"; end;
  case P_PICKED:
    if is_step_end(e) then complete(j); else error "second removal answer"; end;
  case P_FREE:
    error "event for a free context";
  end;
end;

procedure end_job_step(j: JobId; e: Event);
var data_out: boolean;
begin
  if !job[j].step_live then error "a step ended twice"; end;
  data_out := job[j].dout_sent;
  if !MODEL_TAINT_DEADLINE & job[j].in_group & e = EV_TAINTED then data_out := false; end;
  job[j].step_live := false;
  job[j].in_group := false;
  job[j].dout_sent := false;
  undefine job[j].dout_next;
  policy_event(j, e, data_out);
end;

procedure mark_bad(w: Who);
begin
  -- only a step that holds the die, a stale op's step has already failed
  if w != JOB_COUNT & die_mode = DIE_OWNED then
    if owner = w | group_step_of(w) then
      cover "op after a die reset, step to be discarded" true;
      job[w].bad := true;
    end;
  end;
end;

-- SLOT

procedure free_slot();
begin
  if slot = SLOT_FREE then error "group slot freed twice"; end;
  slot := SLOT_FREE;
  undefine grp_live;
  undefine grp_phase;
  undefine grp_next;
end;

-- A slot lives until the group is closed and then its step has ended or no
-- member is left. An empty group still in the queue leaves it then.
procedure slot_check();
begin
  if slot = SLOT_CLOSED then
    if grp_phase = G_ENDED then
      free_slot();
    elsif member_count() = 0 then
      if in_queue(JOB_COUNT) then unlink(JOB_COUNT); end;
      free_slot();
    end;
  end;
end;

procedure leave_group(p: Plane);
begin
  grp_live[p] := false;
  if !MODEL_GROUP_NODE & p = 0 & in_queue(JOB_COUNT) then
    -- the group rides on its first member's node, which the removal unlinks
    unlink(JOB_COUNT);
  end;
  if !MODEL_SLOT_LIFETIME & member_count() = 0 then
    if in_queue(JOB_COUNT) then unlink(JOB_COUNT); end;
    free_slot();
  else
    slot_check();
  end;
end;

-- SCHEDULER

procedure release_die();
begin
  die_mode := DIE_IDLE;
  undefine owner;
  undefine restore_plane;
  taint := false;
  set_done := false;
end;

-- A PLANE_READ noted on the die with no READ after it is left to the channel
-- once its step has ended.
procedure abandon_notes();
begin
  if exists p: Plane do noted[p] end then noted_ended := true; end;
end;

procedure end_group(e: Event);
begin
  release_die();
  grp_phase := G_ENDED;
  undefine grp_next;
  for p: Plane do
    if is_member(p) then
      if job[p].in_group then end_job_step(p, e); end;
    end;
  end;
  abandon_notes();
  slot_check();
end;

procedure end_step(e: Event);
var w: Owner;
begin
  w := owner;
  if w = JOB_COUNT + 1 then
    end_group(e);
  else
    release_die();
    if w != JOB_COUNT then end_job_step(w, e); end;
  end;
end;

procedure clear_channel();
begin
  chan_valid := false;
  undefine chan_op;
  chan_done := false;
  chan_excused := false;
  chan_after_reset := false;
end;

procedure issue(kind: OpKind; w: Who; p: Plane; v: Value);
begin
  assert !out_valid "second op outstanding on the die";
  if kind = OP_SET then
    if set_done then error "SET_OFFSETS repeated within one step"; end;
    tracker_clear(p);
  end;
  set_done := false;
  out_valid := true;
  out_op.kind := kind;
  out_op.who := w;
  out_op.plane := p;
  out_op.seq := next_seq;
  if kind = OP_DOUT then
    undefine out_op.value;
    job[w].dout_sent := true;
    job[w].dec_busy := true;
  else
    out_op.value := v;
  end;
  next_seq := (next_seq + 1) % SEQ_COUNT;

  -- The channel accepts on its descriptor credit.
  if chan_valid then error "descriptor sent to a die whose channel buffer is still full"; end;
  chan_valid := true;
  chan_op := out_op;
  chan_done := false;
  chan_excused := fw_reset_pending;
  chan_after_reset := false;
end;

procedure issue_group();
var p: Place;
begin
  if grp_phase = G_CHECK then
    p := check_stop();
    if p != grp_next then set_done := false; end;
    grp_next := p;
    if p < PLANE_COUNT then
      issue(OP_SET, p, p, job[p].value);
    else
      grp_phase := G_READ;
      grp_next := next_place(0);
    end;
  end;

  if grp_phase = G_READ & !out_valid then
    p := grp_next;
    if !holds(p, job[p].value) then
      -- a single step's choice at issue, which the checks leave unreachable
      if MODEL_CHECK_ALL then error "PLANE_READ or READ fails its issue check"; end;
      issue(OP_SET, p, p, job[p].value);
    elsif p = last_place() then
      issue(OP_READ, p, p, job[p].value);
    else
      issue(OP_PREAD, p, p, job[p].value);
    end;
  elsif grp_phase = G_DOUT then
    issue(OP_DOUT, grp_next, grp_next, 0);
  end;
end;

procedure group_status_ok(op: Op);
begin
  switch op.kind
  case OP_SET:
    tracker_set(op.plane, op.value);
    set_done := true;
  case OP_PREAD:
    grp_next := next_place(grp_next + 1);
  case OP_READ:
    grp_phase := G_DOUT;
    grp_next := next_place(0);
  case OP_DOUT:
    grp_next := next_place(grp_next + 1);
    if grp_next = PLANE_COUNT then
      release_die();
      grp_phase := G_ENDED;
      undefine grp_next;
    end;
    end_job_step(op.who, EV_DONE);
    slot_check();
  end;
end;

procedure take_status(op: Op; res: Result);
begin
  if out_valid & out_op.kind = op.kind & out_op.who = op.who & out_op.seq = op.seq then
    out_valid := false;
    undefine out_op;
    if die_mode = DIE_OUT then
      -- late status of the timed-out op: consumed, levels stay unknown
      cover "late status returns the die" true;
      cover "late status of a PLANE_READ" op.kind = OP_PREAD;
      die_mode := DIE_IDLE;
    elsif taint then
      cover "step tainted at its status" true;
      cover "group tainted at a PLANE_READ status" op.kind = OP_PREAD;
      cover "group tainted at the first DATA_OUT status"
        group_owns() & op.kind = OP_DOUT & op.who = 0 & is_member(1);
      end_step(EV_TAINTED);
    elsif res = RES_FAIL then
      tracker_unknown();
      cover "group op error at the READ" group_owns() & op.kind = OP_READ & member_count() = 2;
      end_step(EV_ERROR);
    elsif group_owns() then
      group_status_ok(op);
    else
      switch op.kind
      case OP_SET:
        tracker_set(op.plane, op.value);
        if owner = JOB_COUNT then end_step(EV_DONE); else set_done := true; end;
      case OP_READ:
        job[owner].dout_next := true;
      case OP_DOUT:
        end_step(EV_DONE);
      else
        error "PLANE_READ status for a single step";
      end;
    end;
    -- model only: nothing of the last step can still reach the page registers
    if die_mode = DIE_IDLE then undefine die_page; end;
  else
    -- The design drops and counts a stale status. With the die out of service
    -- after a timeout none can reach the block.
    if MODEL_OUT_OF_SERVICE then error "stale status reached the block"; end;
  end;
end;

-- START

procedure reset_block();
begin
  clear_channel();
  abandon_notes();
  tracker_unknown();
  die_mode := DIE_IDLE;
  undefine owner;
  undefine restore_plane;
  out_valid := false;
  undefine out_op;
  taint := false;
  next_seq := 0;
  for p: Plane do restore_req[p] := false; end;
  undefine queue;
  queue_len := 0;
  set_done := false;
  intake_open := false;
  slot := SLOT_FREE;
  undefine grp_live;
  undefine grp_phase;
  undefine grp_next;
  for j: JobId do
    undefine job[j];
    job[j].pol := P_FREE;
    job[j].in_group := false;
    job[j].step_live := false;
    job[j].dec_busy := false;
    job[j].rm_req := false;
  end;
end;

ruleset mode: boolean; v: Value do startstate "power up"
begin
  per_plane := mode;
  for p: Plane do
    die_value[p] := v;
    noted[p] := false;
  end;
  undefine die_page;
  undefine noted_who;
  undefine noted_value;
  fw_reset_pending := false;
  reset_block();
  noted_ended := false;
  for j: JobId do sent[j] := false; end;
  resets_left := DIE_RESETS;
  restores_left := RESTORE_REQUESTS;
  quiet := false;
end; end;

-- ENVIRONMENT: FTL AND INTAKE

-- In die-wide mode a packet's reads are taken singly, and context 0 stands for them.
ruleset j: JobId; v: Value; p: Plane do
  rule "read taken singly"
    !quiet & !sent[j] & j != 1
    & (j = 0 -> (!per_plane & p = 0))
  ==>
  begin
    sent[j] := true;
    job[j].pol := P_STEP;
    job[j].plane := p;
    new_step(j, v);
  end;
end;

ruleset v: Value do
  rule "read opens a group"
    !quiet & per_plane & !sent[0]
  ==>
  begin
    sent[0] := true;
    job[0].pol := P_STEP;
    job[0].plane := 0;
    start_step(0, v);
    job[0].in_group := true;
    intake_open := true;
    slot := SLOT_OPEN;
    grp_live[0] := true;
    grp_live[1] := false;
    grp_phase := G_QUEUED;
    grp_next := 0;
    enqueue(JOB_COUNT);
  end;
end;

-- The read of plane 1 joins with s_req_tlast or without it.
ruleset last: boolean; v: Value do
  rule "read joins the open group"
    !quiet & !sent[1] & intake_open
  ==>
  begin
    if slot != SLOT_OPEN then error "a read joins a freed group slot"; end;
    sent[1] := true;
    job[1].pol := P_STEP;
    job[1].plane := 1;
    grp_live[1] := true;
    if grp_phase = G_ENDED then
      cover "member reaches a group step that has ended" true;
      new_step(1, v);
    else
      start_step(1, v);
      job[1].in_group := true;
      cover "member joins a picked group" grp_phase = G_CHECK;
      cover "member joins after the first member left" !grp_live[0];
    end;
    if last then
      intake_open := false;
      slot := SLOT_CLOSED;
      slot_check();
    end;
  end;
end;

rule "packet ends at its gap"
  intake_open
==>
begin
  intake_open := false;
  if slot = SLOT_FREE then error "a freed group slot is closed"; end;
  cover "group closes with no member" member_count() = 0;
  cover "group closes before its second member" !grp_live[1];
  slot := SLOT_CLOSED;
  slot_check();
end;

ruleset j: JobId do
  rule "abort or deadline of a member"
    !quiet & job[j].pol = P_STEP & j < PLANE_COUNT
  ==>
  begin
    job[j].pol := P_ABORTING;
    job[j].rm_req := true;
  end;
end;

-- ENVIRONMENT: FIRMWARE AND RESET

rule "firmware requests RESTORE"
  !quiet & restores_left > 0
==>
begin
  restores_left := restores_left - 1;
  if per_plane then
    for p: Plane do restore_req[p] := !holds(p, 0); end;
    cover "firmware RESTORE with nothing to restore" !(exists p: Plane do restore_req[p] end);
  else
    restore_req[0] := true;
  end;
end;

ruleset v: Value do
  rule "firmware resets the die"
    !quiet & !fw_reset_pending & resets_left > 0
  ==>
  begin
    resets_left := resets_left - 1;
    for p: Plane do
      die_value[p] := v;
      noted[p] := false;
    end;
    undefine die_page;
    undefine noted_who;
    undefine noted_value;
    noted_ended := false;
    fw_reset_pending := true;
    if chan_valid then chan_excused := true; end;
  end;
end;

rule "firmware die-invalidate"
  !quiet & fw_reset_pending
==>
begin
  fw_reset_pending := false;
  tracker_unknown();
  set_done := false;
  if MODEL_TAINT & die_mode = DIE_OWNED then taint := true; end;
end;

-- Firmware makes the channel discard the op, then reads the die's state, then
-- writes the release. Nothing can return the die to service in between, so the
-- three steps are one rule.
rule "firmware die-release"
  !quiet & die_mode = DIE_OUT
==>
begin
  cover "release with the op still in the channel" chan_valid;
  clear_channel();
  out_valid := false;
  undefine out_op;
  die_mode := DIE_IDLE;
  undefine die_page;
end;

-- The die keeps its offsets and firmware its pending write.
rule "reset"
  !quiet
==>
begin
  reset_block();
end;

rule "environment goes quiet"
  !quiet
==>
begin
  quiet := true;
end;

-- ENVIRONMENT: SEQUENCER AND DIE

procedure end_noted();
begin
  cover "channel ends a multi-plane operation whose step has ended" true;
  for p: Plane do noted[p] := false; end;
  undefine noted_who;
  undefine noted_value;
  noted_ended := false;
end;

rule "sequencer runs the op"
  !quiet & chan_valid & !chan_done
==>
var op: Op;
begin
  op := chan_op;
  if die_mode = DIE_OWNED then
    if group_owns() then
      if !group_step_of(op.who) then error "an op runs while another owner holds the die"; end;
    elsif owner != op.who then
      error "an op runs while another owner holds the die";
    end;
  end;

  -- MULTI-PLANE OPERATION IN PROGRESS
  if exists p: Plane do noted[p] end then
    if noted_ended & (op.kind = OP_READ | MODEL_ABANDON) then
      if op.kind = OP_READ & group_step_of(op.who) then
        error "READ completes the multi-plane operation of an ended step";
      end;
      end_noted();
    else
      switch op.kind
      case OP_SET: error "SET_OFFSETS runs between a PLANE_READ and its READ";
      case OP_DOUT: error "DATA_OUT runs between a PLANE_READ and its READ";
      case OP_PREAD: if noted_ended then error "PLANE_READ joins the multi-plane operation of an ended step"; end;
      case OP_READ:
      end;
    end;
  end;

  -- THE OP
  switch op.kind
  case OP_SET:
    for p: Plane do
      if p = op.plane | !per_plane then die_value[p] := op.value; end;
    end;
    undefine die_page;
  case OP_PREAD:
    if noted[op.plane] then error "two PLANE_READs name one plane"; end;
    noted[op.plane] := true;
    noted_who[op.plane] := op.who;
    noted_value[op.plane] := op.value;
    if !group_step_of(op.who) then noted_ended := true; end;
  case OP_READ:
    if noted[op.plane] then error "READ names a plane that a PLANE_READ named"; end;
    for p: Plane do
      if noted[p] then
        if die_value[p] != noted_value[p] then
          if !chan_excused then error "PLANE_READ plane read at offsets other than its member's"; end;
          mark_bad(noted_who[p]);
        end;
        die_page[p] := noted_who[p];
        cover "multi-plane read" true;
      end;
    end;
    for p: Plane do noted[p] := false; end;
    undefine noted_who;
    undefine noted_value;
    noted_ended := false;
    if die_value[op.plane] != op.value then
      if !chan_excused then error "READ runs at offsets other than its step's"; end;
      mark_bad(op.who);
    end;
    die_page[op.plane] := op.who;
  case OP_DOUT:
    if isundefined(die_page[op.plane]) then
      if !chan_excused then error "DATA_OUT runs with no read in the page register"; end;
      mark_bad(op.who);
    elsif die_page[op.plane] != op.who then
      if !chan_excused then error "DATA_OUT runs after another job's read"; end;
      mark_bad(op.who);
    end;
  end;
  chan_done := true;
  chan_after_reset := fw_reset_pending;
end;

-- An op that fails before it ran may leave a SET_OFFSETS half applied, so the
-- die can end at either value. A corrupt status fails its check byte.
ruleset res: Result; corrupt: boolean; v: Value do
  rule "sequencer answers"
    !quiet & chan_valid
    & (res = RES_OK -> chan_done)
    & ((chan_done | chan_op.kind != OP_SET) -> v = 0)
    & !(MODEL_INVALIDATE_ORDER & fw_reset_pending & chan_after_reset)
  ==>
  var op: Op;
  begin
    op := chan_op;
    if !chan_done & op.kind = OP_SET then
      cover "SET_OFFSETS failed part-way" v != op.value;
      for p: Plane do
        if p = op.plane | !per_plane then die_value[p] := v; end;
      end;
      undefine die_page;
    end;
    clear_channel();
    if corrupt then
      cover "corrupt status dropped" true;
      cover "corrupt status in a group step" group_owns();
    else
      take_status(op, res);
    end;
  end;
end;

-- SCHEDULER RULES

rule "pick queue head"
  die_mode = DIE_IDLE & queue_len > 0
  & (queue[0] = JOB_COUNT -> (grp_phase = G_QUEUED & member_count() > 0))
==>
var n: NodeId;
begin
  n := queue[0];
  unlink(n);
  die_mode := DIE_OWNED;
  if n = JOB_COUNT then
    cover "group picked while open" slot = SLOT_OPEN;
    owner := JOB_COUNT + 1;
    grp_phase := G_CHECK;
    grp_next := 0;
  else
    owner := n;
  end;
end;

ruleset p: Plane do
  rule "pick firmware RESTORE"
    die_mode = DIE_IDLE & restore_req[p]
    & forall q: Plane do q < p -> !restore_req[q] end
  ==>
  begin
    restore_req[p] := false;
    die_mode := DIE_OWNED;
    owner := JOB_COUNT;
    restore_plane := p;
    cover "firmware RESTORE of plane 1" p = 1;
  end;
end;

ruleset p: Plane do
  rule "auto RESTORE"
    AUTO_RESTORE & die_mode = DIE_IDLE & queue_len = 0
    & !(exists q: Plane do restore_req[q] end)
    & trk_known[p] & trk_value[p] != 0
    & forall q: Plane do q < p -> !(trk_known[q] & trk_value[q] != 0) end
    & (!per_plane -> p = 0)
  ==>
  begin
    cover "auto RESTORE" true;
    cover "auto RESTORE of plane 1" p = 1;
    die_mode := DIE_OWNED;
    owner := JOB_COUNT;
    restore_plane := p;
  end;
end;

rule "issue next op"
  die_mode = DIE_OWNED & !out_valid & !(group_owns() & group_waits())
==>
begin
  if taint then
    cover "step tainted between ops" true;
    cover "group tainted while it waits for its close" group_owns() & grp_phase = G_CHECK;
    end_step(EV_TAINTED);
    undefine die_page;
  elsif owner = JOB_COUNT then
    issue(OP_SET, JOB_COUNT, restore_plane, 0);
  elsif owner = JOB_COUNT + 1 then
    issue_group();
  elsif job[owner].dout_next then
    issue(OP_DOUT, owner, job[owner].plane, 0);
  elsif holds(job[owner].plane, job[owner].value) then
    issue(OP_READ, owner, job[owner].plane, job[owner].value);
  else
    issue(OP_SET, owner, job[owner].plane, job[owner].value);
  end;
end;

rule "op timeout"
  die_mode = DIE_OWNED & out_valid
==>
begin
  tracker_unknown();
  cover "group op timeout" group_owns();
  end_step(EV_TIMEOUT);
  if MODEL_OUT_OF_SERVICE then
    die_mode := DIE_OUT;
  else
    out_valid := false;
    undefine out_op;
  end;
end;

rule "fail a node queued on a die out of service"
  die_mode = DIE_OUT & queue_len > 0
==>
var n: NodeId;
begin
  n := queue[0];
  unlink(n);
  if n = JOB_COUNT then
    cover "queued group failed on a die out of service" true;
    grp_phase := G_ENDED;
    undefine grp_next;
    for p: Plane do
      if is_member(p) then end_job_step(p, EV_TIMEOUT); end;
    end;
    slot_check();
  else
    end_job_step(n, EV_TIMEOUT);
  end;
  cover "queued job failed on a die out of service" true;
end;

ruleset j: JobId do
  rule "scheduler takes removal request"
    job[j].rm_req
  ==>
  begin
    job[j].rm_req := false;
    if job[j].in_group & grp_phase = G_QUEUED then
      cover "member leaves an open group" slot = SLOT_OPEN;
      cover "member leaves a closed group" slot = SLOT_CLOSED;
      leave_group(j);
      end_job_step(j, EV_REMOVED);
    elsif in_queue(j) then
      unlink(j);
      end_job_step(j, EV_REMOVED);
      cover "REMOVED" true;
    else
      cover "ALREADY_PICKED" true;
      cover "member aborted after the pick" job[j].in_group;
      policy_event(j, EV_PICKED, false);
    end;
  end;
end;

-- PROPERTIES

invariant "tracker agrees with the die"
  forall p: Plane do
    trk_known[p] -> (die_value[p] = trk_value[p] | fw_reset_pending)
  end;

invariant "die-wide mode keeps one value"
  !per_plane -> (die_value[0] = die_value[1] | fw_reset_pending);

invariant "owner and mode agree"
  (die_mode = DIE_OWNED) = !isundefined(owner);

invariant "one op outstanding, owned by the owner"
  (die_mode = DIE_IDLE -> !out_valid)
  & (die_mode = DIE_OUT -> out_valid)
  & ((die_mode = DIE_OWNED & out_valid & !group_owns()) -> out_op.who = owner)
  & ((out_valid & group_owns()) -> group_step_of(out_op.who));

invariant "a job is queued or owns the die, not both"
  forall j: JobId do
    !(in_queue(j) & die_mode = DIE_OWNED & (owner = j | group_step_of(j)))
  end;

invariant "group state agrees with its slot"
  (slot = SLOT_FREE -> (!in_queue(JOB_COUNT) & !group_owns()))
  & (in_queue(JOB_COUNT) -> grp_phase = G_QUEUED)
  & (group_owns() -> (grp_phase = G_CHECK | grp_phase = G_READ | grp_phase = G_DOUT))
  & ((slot != SLOT_FREE & (grp_phase = G_CHECK | grp_phase = G_READ | grp_phase = G_DOUT)) -> group_owns())
  & ((slot != SLOT_FREE & grp_phase != G_QUEUED & grp_phase != G_CHECK) -> (slot = SLOT_CLOSED | grp_phase = G_ENDED));

invariant "every live job is held somewhere"
  forall j: JobId do
    (job[j].pol = P_FREE
       -> (!job[j].rm_req & !in_queue(j) & !job[j].step_live & !job[j].dec_busy
           & !(die_mode = DIE_OWNED & owner = j)))
    & (job[j].in_group -> (j < PLANE_COUNT & slot != SLOT_FREE & job[j].step_live & grp_live[j]))
    & (job[j].step_live
       -> (in_queue(j) | (die_mode = DIE_OWNED & (owner = j | group_step_of(j)))
           | (job[j].in_group & grp_phase = G_QUEUED & in_queue(JOB_COUNT))))
    & ((job[j].pol = P_STEP | job[j].pol = P_PICKED) -> job[j].step_live)
    & ((job[j].pol = P_ABORTING | job[j].pol = P_ABORT_ENDED) -> job[j].rm_req)
  end;

liveness "every job completes"
  forall j: JobId do job[j].pol = P_FREE end;
