const
  JOB_COUNT: 2;
  VALUE_COUNT: 2;                 -- offset values, 0 is the default
  SEQ_COUNT: 1;                   -- op sequence numbers (16 in the RTL)
  SENSE_COUNT: 2;                 -- SENSE and DATA_OUT pairs in a soft step
  SOFT_STEPS: false;              -- policy may choose soft steps
  AUTO_RESTORE: true;

  -- Model-only switches. The design is all true. False plants the design
  -- without that rule, to show the counterexample that motivated it.
  MODEL_OUT_OF_SERVICE: true;     -- a timed-out op keeps the die until its status or a release
  MODEL_TAINT: true;              -- die-invalidate under an owner taints the step
  MODEL_INVALIDATE_ORDER: true;   -- firmware rule on die reset and die-invalidate

type
  JobId: 0..JOB_COUNT-1;
  Who: 0..JOB_COUNT;              -- JOB_COUNT stands for RESTORE
  Value: 0..VALUE_COUNT-1;
  Seq: 0..SEQ_COUNT-1;
  OpKind: enum { OP_SET, OP_READ, OP_DOUT };
  Op: record
    kind: OpKind;
    who: Who;
    seq: Seq;
    value: Value;                 -- SET writes it, READ checks it (model only), DOUT none
  end;
  DieMode: enum { DIE_IDLE, DIE_OWNED, DIE_OUT };
  Event: enum { EV_DONE, EV_TIMEOUT, EV_ERROR, EV_TAINTED, EV_REMOVED, EV_PICKED };
  PolicyState: enum { P_FREE, P_STEP, P_ABORTING, P_ABORT_ENDED, P_PICKED };
  Result: enum { RES_OK, RES_FAIL };

var
  -- DIE AND CHANNEL
  die_value: Value;
  die_page: Who;                  -- whose READ the page register holds, undefined if none
  chan_valid: boolean;            -- the channel's one descriptor buffer for this die
  chan_op: Op;
  chan_done: boolean;             -- the sequencer has run the op
  chan_excused: boolean;          -- a die reset not yet invalidated at issue, or during the op
  chan_after_reset: boolean;      -- the op ran after a die reset not yet invalidated

  -- FIRMWARE
  fw_reset_pending: boolean;      -- firmware reset the die, die-invalidate not yet written

  -- TRACKER
  trk_known: boolean;
  trk_value: Value;

  -- SCHEDULER
  die_mode: DieMode;
  owner: Who;
  out_valid: boolean;             -- the one outstanding op, also while out of service
  out_op: Op;
  taint: boolean;
  next_seq: Seq;
  restore_req: boolean;           -- firmware RESTORE waiting for the die
  queue: array [JobId] of JobId;  -- host queue, head at 0
  queue_len: 0..JOB_COUNT;
  set_done: boolean;              -- the owner's last op was a SET that returned OK

  -- JOBS
  job: array [JobId] of record
    pol: PolicyState;
    value: Value;
    soft: boolean;
    reads_left: 0..SENSE_COUNT;   -- scheduler's step progress, defined while queued or owner
    dout_next: boolean;
    rm_req: boolean;              -- removal request from the policy to the scheduler
    bad: boolean;                 -- a READ of this step ran at other offsets (model only)
    events: array [0..1] of Event;  -- scheduler to policy, in order
    event_count: 0..2;
  end;

  quiet: boolean;                 -- environment has stopped, for the progress check

-- QUEUE

function in_queue(j: JobId): boolean;
begin
  for i: JobId do
    if i < queue_len then
      if queue[i] = j then return true; end;
    end;
  end;
  return false;
end;

procedure enqueue(j: JobId);
begin
  assert !in_queue(j) "job queued twice";
  assert die_mode != DIE_OWNED | owner != j "owner queued again";
  queue[queue_len] := j;
  queue_len := queue_len + 1;
end;

procedure unlink(j: JobId);
var found: boolean;
begin
  found := false;
  for i: JobId do
    if i < queue_len then
      if queue[i] = j then found := true; end;
      if found & i + 1 < queue_len then queue[i] := queue[i + 1]; end;
    end;
  end;
  assert found "unlink of a job not in the queue";
  queue_len := queue_len - 1;
  undefine queue[queue_len];
end;

-- EVENTS

procedure push_event(j: JobId; e: Event);
begin
  assert job[j].event_count < 2 "scheduler event FIFO overflow";
  job[j].events[job[j].event_count] := e;
  job[j].event_count := job[j].event_count + 1;
end;

procedure clear_progress(j: JobId);
begin
  undefine job[j].reads_left;
  undefine job[j].dout_next;
end;

-- SCHEDULER

procedure tracker_unknown();
begin
  trk_known := false;
  undefine trk_value;
end;

procedure end_step(e: Event);
begin
  if owner != JOB_COUNT then
    push_event(owner, e);
    clear_progress(owner);
  end;
  die_mode := DIE_IDLE;
  undefine owner;
  taint := false;
  set_done := false;
end;

procedure clear_channel();
begin
  chan_valid := false;
  undefine chan_op;
  chan_done := false;
  chan_excused := false;
  chan_after_reset := false;
end;

procedure issue(kind: OpKind; v: Value);
begin
  assert !out_valid "second op outstanding on the die";
  if kind = OP_SET then
    if set_done then error "SET_OFFSETS repeated within one step"; end;
    tracker_unknown();
  end;
  set_done := false;
  out_valid := true;
  out_op.kind := kind;
  out_op.who := owner;
  out_op.seq := next_seq;
  if kind = OP_DOUT then undefine out_op.value; else out_op.value := v; end;
  next_seq := (next_seq + 1) % SEQ_COUNT;

  -- The channel accepts on its descriptor credit.
  if chan_valid then error "descriptor sent to a die whose channel buffer is still full"; end;
  chan_valid := true;
  chan_op := out_op;
  chan_done := false;
  chan_excused := fw_reset_pending;
  chan_after_reset := false;
end;

procedure take_status(op: Op; res: Result);
begin
  if out_valid & out_op.kind = op.kind & out_op.who = op.who & out_op.seq = op.seq then
    out_valid := false;
    undefine out_op;
    if die_mode = DIE_OUT then
      -- late status of the timed-out op: consumed, levels stay unknown
      cover "late status returns the die" true;
      die_mode := DIE_IDLE;
    elsif taint then
      cover "step tainted at its status" true;
      end_step(EV_TAINTED);
    elsif res = RES_FAIL then
      tracker_unknown();
      end_step(EV_ERROR);
    else
      switch op.kind
      case OP_SET:
        trk_known := true;
        trk_value := op.value;
        if owner = JOB_COUNT then end_step(EV_DONE); else set_done := true; end;
      case OP_READ:
        job[owner].dout_next := true;
      case OP_DOUT:
        job[owner].dout_next := false;
        job[owner].reads_left := job[owner].reads_left - 1;
        if job[owner].reads_left = 0 then end_step(EV_DONE); end;
      end;
    end;
    -- model only: nothing of the last step can still reach the page register
    if die_mode = DIE_IDLE then undefine die_page; end;
  else
    -- The design drops and counts a stale status. With decision 1 none can reach the block.
    if MODEL_OUT_OF_SERVICE then error "stale status reached the block"; end;
  end;
end;

-- POLICY

procedure new_step(j: JobId; v: Value; soft: boolean);
begin
  job[j].value := v;
  job[j].soft := soft;
  job[j].reads_left := (soft ? SENSE_COUNT : 1);
  job[j].dout_next := false;
  job[j].bad := false;
  enqueue(j);
end;

procedure complete(j: JobId);
begin
  assert job[j].event_count = 0 "completion with scheduler events pending";
  assert !job[j].rm_req "completion with a removal request pending";
  assert !in_queue(j) "completion of a queued job";
  assert die_mode != DIE_OWNED | owner != j "completion of the die owner";
  undefine job[j];
  job[j].pol := P_FREE;
  job[j].rm_req := false;
  job[j].event_count := 0;
end;

function policy_chooses(j: JobId): boolean;
begin
  return job[j].pol = P_STEP
       & job[j].events[0] != EV_TAINTED
       & job[j].events[0] != EV_REMOVED
       & job[j].events[0] != EV_PICKED;
end;

function is_step_end(e: Event): boolean;
begin
  return e = EV_DONE | e = EV_TIMEOUT | e = EV_ERROR | e = EV_TAINTED;
end;

procedure mark_bad(w: Who);
begin
  -- only the owner's current step, a stale op's step has already failed
  if die_mode = DIE_OWNED & w != JOB_COUNT then
    if owner = w then
      cover "op after a die reset, step to be discarded" true;
      job[w].bad := true;
    end;
  end;
end;

-- START

procedure reset_block();
begin
  undefine die_page;
  clear_channel();
  tracker_unknown();
  die_mode := DIE_IDLE;
  undefine owner;
  out_valid := false;
  undefine out_op;
  taint := false;
  next_seq := 0;
  restore_req := false;
  undefine queue;
  queue_len := 0;
  set_done := false;
  for j: JobId do
    undefine job[j];
    job[j].pol := P_FREE;
    job[j].rm_req := false;
    job[j].event_count := 0;
  end;
end;

ruleset v: Value do startstate "power up"
begin
  die_value := v;
  fw_reset_pending := false;
  reset_block();
  quiet := false;
end; end;

-- ENVIRONMENT: FTL, FIRMWARE, RESET

ruleset j: JobId; v: Value do
  rule "request arrives"
    !quiet & job[j].pol = P_FREE
  ==>
  begin
    job[j].pol := P_STEP;
    new_step(j, v, false);
  end;
end;

ruleset j: JobId do
  rule "abort or deadline"
    !quiet & job[j].pol = P_STEP
  ==>
  begin
    job[j].pol := P_ABORTING;
    job[j].rm_req := true;
  end;
end;

rule "firmware requests RESTORE"
  !quiet & !restore_req
==>
begin
  restore_req := true;
end;

ruleset v: Value do
  rule "firmware resets the die"
    !quiet & !fw_reset_pending
  ==>
  begin
    die_value := v;
    undefine die_page;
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

-- ENVIRONMENT: SEQUENCER

rule "sequencer runs the op"
  !quiet & chan_valid & !chan_done
==>
var op: Op;
begin
  op := chan_op;
  if die_mode = DIE_OWNED then
    if owner != op.who then error "an op runs while another owner holds the die"; end;
  end;
  switch op.kind
  case OP_SET:
    die_value := op.value;
    undefine die_page;
  case OP_READ:
    if die_value != op.value then
      if !chan_excused then error "READ runs at offsets other than its step's"; end;
      mark_bad(op.who);
    end;
    die_page := op.who;
  case OP_DOUT:
    if isundefined(die_page) then
      if !chan_excused then error "DATA_OUT runs with no READ in the page register"; end;
      mark_bad(op.who);
    elsif die_page != op.who then
      if !chan_excused then error "DATA_OUT runs after another owner's READ"; end;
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
      die_value := v;
      undefine die_page;
    end;
    clear_channel();
    if corrupt then
      cover "corrupt status dropped" true;
    else
      take_status(op, res);
    end;
  end;
end;

-- SCHEDULER RULES

rule "pick queue head"
  die_mode = DIE_IDLE & queue_len > 0
==>
var j: JobId;
begin
  j := queue[0];
  unlink(j);
  die_mode := DIE_OWNED;
  owner := j;
end;

rule "pick firmware RESTORE"
  die_mode = DIE_IDLE & restore_req
==>
begin
  restore_req := false;
  die_mode := DIE_OWNED;
  owner := JOB_COUNT;
end;

rule "auto RESTORE"
  AUTO_RESTORE & die_mode = DIE_IDLE & queue_len = 0 & !restore_req
  & trk_known & trk_value != 0
==>
begin
  cover "auto RESTORE" true;
  die_mode := DIE_OWNED;
  owner := JOB_COUNT;
end;

rule "issue next op"
  die_mode = DIE_OWNED & !out_valid
==>
begin
  if taint then
    cover "step tainted between ops" true;
    end_step(EV_TAINTED);
    undefine die_page;
  elsif owner = JOB_COUNT then
    issue(OP_SET, 0);
  elsif job[owner].dout_next then
    issue(OP_DOUT, 0);
  elsif trk_known & trk_value = job[owner].value then
    issue(OP_READ, job[owner].value);
  else
    issue(OP_SET, job[owner].value);
  end;
end;

rule "op timeout"
  die_mode = DIE_OWNED & out_valid
==>
begin
  tracker_unknown();
  end_step(EV_TIMEOUT);
  if MODEL_OUT_OF_SERVICE then
    die_mode := DIE_OUT;
  else
    out_valid := false;
    undefine out_op;
  end;
end;

rule "fail a job queued on a die out of service"
  die_mode = DIE_OUT & queue_len > 0
==>
var j: JobId;
begin
  j := queue[0];
  unlink(j);
  clear_progress(j);
  push_event(j, EV_TIMEOUT);
  cover "queued job failed on a die out of service" true;
end;

ruleset j: JobId do
  rule "scheduler takes removal request"
    job[j].rm_req
  ==>
  begin
    job[j].rm_req := false;
    if in_queue(j) then
      unlink(j);
      clear_progress(j);
      push_event(j, EV_REMOVED);
      cover "REMOVED" true;
    else
      push_event(j, EV_PICKED);
      cover "ALREADY_PICKED" true;
    end;
  end;
end;

-- POLICY RULES

ruleset j: JobId; go_on: boolean; v: Value; soft: boolean do
  rule "policy takes event"
    job[j].event_count > 0
    & (policy_chooses(j) | (!go_on & v = 0 & !soft))
    & (soft -> SOFT_STEPS)
  ==>
  var e: Event;
  begin
    e := job[j].events[0];
    if job[j].event_count = 2 then job[j].events[0] := job[j].events[1]; end;
    undefine job[j].events[job[j].event_count - 1];
    job[j].event_count := job[j].event_count - 1;

    switch job[j].pol
    case P_STEP:
      switch e
      case EV_DONE, EV_TIMEOUT, EV_ERROR:
        if e = EV_DONE & job[j].bad then
          error "step reported done after a READ at other offsets";
        end;
        if go_on then
          new_step(j, v, soft);
        else
          complete(j);
        end;
      case EV_TAINTED:
        -- same offsets under a new step number, results of the old step dropped
        new_step(j, job[j].value, job[j].soft);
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
end;

-- PROPERTIES

invariant "tracker agrees with the die"
  trk_known -> (die_value = trk_value | fw_reset_pending);

invariant "owner and mode agree"
  (die_mode = DIE_OWNED) = !isundefined(owner);

invariant "one op outstanding, owned by the owner"
  (die_mode = DIE_IDLE -> !out_valid)
  & (die_mode = DIE_OUT -> out_valid)
  & ((die_mode = DIE_OWNED & out_valid) -> out_op.who = owner);

invariant "a job is queued or owns the die, not both"
  forall j: JobId do
    !(in_queue(j) & die_mode = DIE_OWNED & owner = j)
  end;

invariant "queue has no duplicates"
  queue_len < 2 | queue[0] != queue[1];

invariant "every live job is held somewhere"
  forall j: JobId do
    (job[j].pol = P_FREE
       -> (job[j].event_count = 0 & !job[j].rm_req & !in_queue(j)
           & !(die_mode = DIE_OWNED & owner = j)))
    & (job[j].pol = P_STEP
       -> (in_queue(j) | (die_mode = DIE_OWNED & owner = j) | job[j].event_count > 0))
    & ((job[j].pol = P_ABORTING | job[j].pol = P_ABORT_ENDED)
       -> (job[j].rm_req | job[j].event_count > 0))
    & (job[j].pol = P_PICKED
       -> ((die_mode = DIE_OWNED & owner = j) | job[j].event_count > 0))
  end;

liveness "every job completes"
  forall j: JobId do job[j].pol = P_FREE end;

