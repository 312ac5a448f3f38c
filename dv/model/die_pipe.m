const
  JOB_COUNT: 2;
  VALUE_COUNT: 2;                 -- offset values, 0 is the default

  -- The stated bypass, and the three same-cycle priorities that this model
  -- asked for. The design is all true. False shows the race.
  COMPARE_BYPASS: true;           -- a tracker write in the compare cycle is seen by the compare
  SWEEP_YIELDS: true;             -- a timeout write yields to a status in the intake stage, and rechecks the op
  QUEUE_PORT_ORDER: true;         -- removal of a job popped in the same cycle answers ALREADY_PICKED
  INVALIDATE_WINS: true;          -- die-invalidate's unknown write wins over the intake's known write

type
  JobId: 0..JOB_COUNT-1;
  Value: 0..VALUE_COUNT-1;
  OpKind: enum { OP_SET, OP_READ, OP_DOUT };
  Op: record
    kind: OpKind;
    who: JobId;
    value: Value;                 -- SET writes it, READ checks it (model only), DOUT none
  end;
  -- register loaded at the end of the cycle: ELIG cycle 4, PICKED 5, COMPARED 6, FIELDS 7, MOP 8
  Stage: enum { ST_NONE, ST_ELIG, ST_PICKED, ST_COMPARED, ST_FIELDS, ST_MOP };
  DieMode: enum { DIE_IDLE, DIE_OWNED, DIE_OUT };
  Event: enum { EV_DONE, EV_TIMEOUT, EV_ERROR, EV_TAINTED, EV_REMOVED, EV_PICKED };
  PolicyState: enum { P_FREE, P_STEP, P_ABORTING, P_ABORT_ENDED, P_PICKED };
  Result: enum { RES_OK, RES_FAIL };
  Take: 0..2*JOB_COUNT;           -- policy request taken this cycle: none, enqueue j, remove j

var
  -- DIE, CHANNEL AND FIRMWARE
  die_value: Value;
  die_page: JobId;
  chan_valid: boolean;
  chan_op: Op;
  chan_done: boolean;
  chan_excused: boolean;
  chan_after_reset: boolean;
  wire_valid: boolean;            -- s_opst beat presented, taken at the next clock
  wire_op: Op;
  wire_res: Result;
  fw_reset_pending: boolean;
  release_pending: boolean;       -- die-release write, taken at the next clock

  -- BLOCK REGISTERS
  trk_known: boolean;
  trk_value: Value;
  die_mode: DieMode;
  owner: JobId;
  stage: Stage;
  pipe_op: Op;                    -- decided at the compare
  pipe_excused: boolean;          -- a die reset the block was not told of came before the compare (model only)
  out_valid: boolean;
  out_op: Op;
  taint: boolean;
  intake_valid: boolean;          -- status registered at its handshake
  intake_op: Op;
  intake_res: Result;
  sweep_hit: boolean;             -- the sweep found the op expired last cycle
  queue: array [JobId] of JobId;
  queue_len: 0..JOB_COUNT;
  set_done: boolean;

  -- JOBS
  job: array [JobId] of record
    pol: PolicyState;
    value: Value;
    dout_next: boolean;           -- scheduler's step progress
    enq_req: boolean;             -- policy to scheduler requests
    rm_req: boolean;
    bad: boolean;
    events: array [0..1] of Event;
    event_count: 0..2;
  end;

-- HELPERS

function in_queue(j: JobId): boolean;
begin
  for i: JobId do
    if i < queue_len then
      if queue[i] = j then return true; end;
    end;
  end;
  return false;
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
  if !found then error "unlink of a job not in the queue"; end;
  queue_len := queue_len - 1;
  undefine queue[queue_len];
end;

procedure push_event(j: JobId; e: Event);
begin
  if job[j].event_count = 2 then error "scheduler event FIFO overflow"; end;
  job[j].events[job[j].event_count] := e;
  job[j].event_count := job[j].event_count + 1;
end;

procedure clear_channel();
begin
  chan_valid := false;
  undefine chan_op;
  chan_done := false;
  chan_excused := false;
  chan_after_reset := false;
end;

procedure mark_bad(w: JobId);
begin
  if die_mode = DIE_OWNED then
    if owner = w then job[w].bad := true; end;
  end;
end;

procedure reset_block();
begin
  undefine die_page;
  clear_channel();
  wire_valid := false;
  undefine wire_op;
  undefine wire_res;
  release_pending := false;
  trk_known := false;
  undefine trk_value;
  die_mode := DIE_IDLE;
  undefine owner;
  stage := ST_NONE;
  undefine pipe_op;
  pipe_excused := false;
  out_valid := false;
  undefine out_op;
  taint := false;
  intake_valid := false;
  undefine intake_op;
  undefine intake_res;
  sweep_hit := false;
  undefine queue;
  queue_len := 0;
  set_done := false;
  for j: JobId do
    undefine job[j];
    job[j].pol := P_FREE;
    job[j].enq_req := false;
    job[j].rm_req := false;
    job[j].event_count := 0;
  end;
end;

ruleset v: Value do startstate "power up"
begin
  die_value := v;
  fw_reset_pending := false;
  reset_block();
end; end;

-- CLOCK

-- The policy's requests reach the scheduler in order, one a cycle, so a
-- removal never passes the same job's enqueue.
function takeable(t: Take): boolean;
begin
  if t = 0 then return false; end;
  if t <= JOB_COUNT then return job[t - 1].enq_req; end;
  return job[t - 1 - JOB_COUNT].rm_req & !job[t - 1 - JOB_COUNT].enq_req;
end;

function any_takeable(): boolean;
begin
  return exists t: Take do takeable(t) end;
end;

-- Every block register is written here from the values it had at the start
-- of the cycle. Inputs: die-invalidate strobe, the sweep finding the op
-- expired, m_op ready, and the policy request taken.
ruleset inv: boolean; sweep: boolean; ready: boolean; take: Take do
  rule "clock"
    (inv -> fw_reset_pending)
    & (sweep -> (out_valid & die_mode = DIE_OWNED & !sweep_hit))
    & (ready -> stage = ST_MOP)
    & (take = 0 ? !any_takeable() : takeable(take))
  ==>
  var
    old_mode: DieMode;
    old_owner: JobId;
    old_stage: Stage;
    old_out_valid: boolean;
    old_taint: boolean;
    old_pending: boolean;
    old_known: boolean;
    old_value: Value;
    matched: boolean;
    step_end: boolean;
    end_event: Event;
    end_owner: JobId;
    timeout: boolean;
    known_write: boolean;
    written_value: Value;
    unknown_write: boolean;
    pop: boolean;
    popped: JobId;
    rm_job: JobId;
    cmp_known: boolean;
    op: Op;
  begin
    old_mode := die_mode;
    if !isundefined(owner) then old_owner := owner; end;
    old_stage := stage;
    old_out_valid := out_valid;
    old_taint := taint;
    old_pending := fw_reset_pending;
    old_known := trk_known;
    if trk_known then old_value := trk_value; end;
    step_end := false;
    known_write := false;
    unknown_write := false;
    timeout := false;
    pop := false;

    -- STATUS INTAKE, the cycle after the handshake
    matched := false;
    if intake_valid then
      if out_valid then
        matched := out_op.kind = intake_op.kind & out_op.who = intake_op.who;
      end;
      if !matched then
        cover "stale status dropped" true;
      elsif old_mode = DIE_OUT then
        cover "late status returns the die" true;
        out_valid := false;
        undefine out_op;
        die_mode := DIE_IDLE;
      else
        out_valid := false;
        undefine out_op;
        if old_taint then
          cover "step tainted at its status" true;
          step_end := true;
          end_event := EV_TAINTED;
        elsif intake_res = RES_FAIL then
          unknown_write := true;
          step_end := true;
          end_event := EV_ERROR;
        else
          switch intake_op.kind
          case OP_SET:
            known_write := true;
            written_value := intake_op.value;
            set_done := true;
          case OP_READ:
            job[old_owner].dout_next := true;
          case OP_DOUT:
            step_end := true;
            end_event := EV_DONE;
          end;
        end;
      end;
    end;

    -- TIMEOUT WRITE, the cycle after the sweep read
    if sweep_hit then
      if SWEEP_YIELDS then
        timeout := old_out_valid & old_mode = DIE_OWNED & !matched;
        cover "timeout yields to a status" matched;
      else
        timeout := true;
      end;
    end;
    if timeout then
      unknown_write := true;
      if step_end then
        -- only without SWEEP_YIELDS: both report
        push_event(old_owner, end_event);
      end;
      step_end := true;
      end_event := EV_TIMEOUT;
    end;
    sweep_hit := sweep;

    -- STEP END
    if step_end then
      if !isundefined(owner) then
        end_owner := owner;
        undefine job[end_owner].dout_next;
        push_event(end_owner, end_event);
      end;
      undefine owner;
      set_done := false;
      if timeout then
        die_mode := DIE_OUT;
      else
        die_mode := DIE_IDLE;
        undefine die_page;
      end;
    end;

    -- DIE-RELEASE
    if release_pending then
      release_pending := false;
      if die_mode = DIE_OUT then
        out_valid := false;
        undefine out_op;
        die_mode := DIE_IDLE;
        undefine die_page;
      else
        cover "release after the late status" true;
      end;
    end;

    -- TRACKER WRITES
    if inv then
      fw_reset_pending := false;
      unknown_write := true;
      set_done := false;
    end;
    if known_write & !(INVALIDATE_WINS & inv) then
      trk_known := true;
      trk_value := written_value;
    end;
    if unknown_write & !(known_write & !INVALIDATE_WINS) then
      trk_known := false;
      undefine trk_value;
    end;
    if inv & old_mode = DIE_OWNED & !step_end then taint := true; end;
    if step_end then taint := false; end;

    -- ISSUE PIPELINE
    switch old_stage
    case ST_NONE:
      if (old_mode = DIE_IDLE & queue_len > 0)
         | (old_mode = DIE_OWNED & !old_out_valid & !step_end) then
        stage := ST_ELIG;
      end;
    case ST_ELIG:
      if old_mode = DIE_IDLE & queue_len > 0 then
        pop := true;
        popped := queue[0];
        die_mode := DIE_OWNED;
        owner := popped;
        stage := ST_PICKED;
      elsif old_mode = DIE_OWNED then
        stage := ST_PICKED;
      else
        cover "pick finds the queue empty" true;
        stage := ST_NONE;
      end;
    case ST_PICKED:
      if COMPARE_BYPASS then
        cmp_known := trk_known;
      else
        cmp_known := old_known;
      end;
      if old_taint then
        cover "step tainted between ops" true;
        stage := ST_NONE;
        end_owner := old_owner;
        undefine job[end_owner].dout_next;
        push_event(end_owner, EV_TAINTED);
        undefine owner;
        die_mode := DIE_IDLE;
        undefine die_page;
        taint := false;
        set_done := false;
      else
        op.who := old_owner;
        if job[old_owner].dout_next then
          op.kind := OP_DOUT;
        elsif cmp_known & (COMPARE_BYPASS ? trk_value : old_value) = job[old_owner].value then
          op.kind := OP_READ;
          op.value := job[old_owner].value;
        else
          if set_done then error "SET_OFFSETS repeated within one step"; end;
          op.kind := OP_SET;
          op.value := job[old_owner].value;
          trk_known := false;
          undefine trk_value;
        end;
        if op.kind != OP_SET then set_done := false; end;
        pipe_op := op;
        pipe_excused := old_pending;
        stage := ST_COMPARED;
      end;
    case ST_COMPARED:
      stage := ST_FIELDS;
    case ST_FIELDS:
      stage := ST_MOP;
    case ST_MOP:
      if ready then
        if out_valid then error "second op outstanding on the die"; end;
        if chan_valid then error "descriptor sent to a die whose channel buffer is still full"; end;
        out_valid := true;
        out_op := pipe_op;
        chan_valid := true;
        chan_op := pipe_op;
        chan_done := false;
        chan_excused := pipe_excused;
        chan_after_reset := false;
        undefine pipe_op;
        pipe_excused := false;
        stage := ST_NONE;
      end;
    end;

    -- QUEUE PORT: pick or flush pop, removal, enqueue
    if old_mode = DIE_OUT & queue_len > 0 then
      pop := true;
      popped := queue[0];
      undefine job[popped].dout_next;
      push_event(popped, EV_TIMEOUT);
      cover "queued job failed on a die out of service" true;
    end;
    if take > JOB_COUNT then
      rm_job := take - 1 - JOB_COUNT;
      job[rm_job].rm_req := false;
      if in_queue(rm_job) & !(QUEUE_PORT_ORDER & pop & popped = rm_job) then
        -- without QUEUE_PORT_ORDER the pop keeps the job and the removal still answers
        if !(pop & popped = rm_job) then
          unlink(rm_job);
          undefine job[rm_job].dout_next;
        end;
        push_event(rm_job, EV_REMOVED);
        cover "REMOVED" true;
      else
        push_event(rm_job, EV_PICKED);
        cover "removal meets a pop in the same cycle" pop & popped = rm_job;
      end;
    end;
    if pop then
      if in_queue(popped) then unlink(popped); end;
    end;
    if take >= 1 & take <= JOB_COUNT then
      job[take - 1].enq_req := false;
      queue[queue_len] := take - 1;
      queue_len := queue_len + 1;
    end;

    -- STATUS HANDSHAKE, s_opst always ready
    if wire_valid then
      intake_valid := true;
      intake_op := wire_op;
      intake_res := wire_res;
      wire_valid := false;
      undefine wire_op;
      undefine wire_res;
    else
      intake_valid := false;
      undefine intake_op;
      undefine intake_res;
    end;
  end;
end;

-- ENVIRONMENT

ruleset j: JobId; v: Value do
  rule "request arrives"
    job[j].pol = P_FREE
  ==>
  begin
    job[j].pol := P_STEP;
    job[j].value := v;
    job[j].dout_next := false;
    job[j].bad := false;
    job[j].enq_req := true;
  end;
end;

ruleset j: JobId do
  rule "abort or deadline"
    job[j].pol = P_STEP
  ==>
  begin
    job[j].pol := P_ABORTING;
    job[j].rm_req := true;
  end;
end;

ruleset v: Value do
  rule "firmware resets the die"
    !fw_reset_pending
  ==>
  begin
    die_value := v;
    undefine die_page;
    fw_reset_pending := true;
    if chan_valid then chan_excused := true; end;
    if !isundefined(pipe_op.kind) then pipe_excused := true; end;
  end;
end;

rule "firmware die-release"
  die_mode = DIE_OUT & !release_pending
==>
begin
  clear_channel();
  release_pending := true;
end;

-- The die keeps its offsets and firmware its pending write.
rule "reset"
  true
==>
begin
  reset_block();
end;

rule "sequencer runs the op"
  chan_valid & !chan_done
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

ruleset res: Result; v: Value do
  rule "sequencer answers"
    chan_valid & !wire_valid
    & (res = RES_OK -> chan_done)
    & ((chan_done | chan_op.kind != OP_SET) -> v = 0)
    & !(fw_reset_pending & chan_after_reset)
  ==>
  begin
    if !chan_done & chan_op.kind = OP_SET then
      die_value := v;
      undefine die_page;
    end;
    wire_valid := true;
    wire_op := chan_op;
    wire_res := res;
    clear_channel();
  end;
end;

ruleset j: JobId; go_on: boolean; v: Value do
  rule "policy takes event"
    job[j].event_count > 0
    & ((job[j].pol = P_STEP & job[j].events[0] != EV_TAINTED
        & job[j].events[0] != EV_REMOVED & job[j].events[0] != EV_PICKED)
       | (!go_on & v = 0))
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
          job[j].value := v;
          job[j].dout_next := false;
          job[j].bad := false;
          job[j].enq_req := true;
        else
          if job[j].event_count != 0 then error "completion with scheduler events pending"; end;
          if in_queue(j) | (die_mode = DIE_OWNED & owner = j) then
            error "completion of a job the scheduler still holds";
          end;
          undefine job[j];
          job[j].pol := P_FREE;
          job[j].enq_req := false;
          job[j].rm_req := false;
          job[j].event_count := 0;
        end;
      case EV_TAINTED:
        job[j].dout_next := false;
        job[j].bad := false;
        job[j].enq_req := true;
      else
        error "removal answer with no removal request";
      end;
    case P_ABORTING:
      switch e
      case EV_REMOVED:
        if job[j].event_count != 0 then error "completion with scheduler events pending"; end;
        if in_queue(j) | (die_mode = DIE_OWNED & owner = j) then
          error "completion of a job the scheduler still holds";
        end;
        undefine job[j];
        job[j].pol := P_FREE;
        job[j].enq_req := false;
        job[j].rm_req := false;
        job[j].event_count := 0;
      case EV_PICKED:
        job[j].pol := P_PICKED;
      else
        job[j].pol := P_ABORT_ENDED;
      end;
    case P_ABORT_ENDED, P_PICKED:
      if job[j].pol = P_ABORT_ENDED & e != EV_PICKED then
        error "unexpected scheduler event after the step ended";
      end;
      if job[j].pol = P_PICKED & (e = EV_PICKED | e = EV_REMOVED) then
        error "second removal answer";
      end;
      if job[j].event_count != 0 then error "completion with scheduler events pending"; end;
      if in_queue(j) | (die_mode = DIE_OWNED & owner = j) then
        error "completion of a job the scheduler still holds";
      end;
      undefine job[j];
      job[j].pol := P_FREE;
      job[j].enq_req := false;
      job[j].rm_req := false;
      job[j].event_count := 0;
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

invariant "one op in flight"
  (die_mode = DIE_IDLE -> (!out_valid & (stage = ST_NONE | stage = ST_ELIG)))
  & (die_mode = DIE_OUT -> (out_valid & stage = ST_NONE))
  & (out_valid -> stage = ST_NONE)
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
       -> (!job[j].enq_req & !job[j].rm_req & job[j].event_count = 0 & !in_queue(j)
           & !(die_mode = DIE_OWNED & owner = j)))
    & (job[j].pol = P_STEP
       -> (job[j].enq_req | in_queue(j) | (die_mode = DIE_OWNED & owner = j) | job[j].event_count > 0))
    & ((job[j].pol = P_ABORTING | job[j].pol = P_ABORT_ENDED)
       -> (job[j].rm_req | job[j].event_count > 0))
    & (job[j].pol = P_PICKED
       -> ((die_mode = DIE_OWNED & owner = j) | job[j].event_count > 0))
  end;
