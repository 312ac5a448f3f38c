const
  JOB_COUNT: 2;                   -- in per-plane mode the two jobs read planes 0 and 1 and form the group
  VALUE_COUNT: 2;                 -- offset values, 0 is the default
  PLANE_COUNT: 2;
  DIE_RESETS: 1;                  -- firmware die resets in a per-plane run

  -- The stated bypass, and the same-cycle priorities that this model asked
  -- for. The design is all true. False shows the race.
  COMPARE_BYPASS: true;           -- a tracker write in the compare cycle is seen by the compare
  SWEEP_YIELDS: true;             -- a timeout write yields to a status in the intake stage, and rechecks the op
  QUEUE_PORT_ORDER: true;         -- removal of a job or member popped in the same cycle answers ALREADY_PICKED
  INVALIDATE_WINS: true;          -- die-invalidate's unknown write wins over the intake's known write
  JOIN_BEFORE_CLOSE: true;        -- a member's result is taken before a close of the same cycle
  READ_WAITS: true;               -- the first PLANE_READ waits for the close and every member checked
  GROUP_TAINT: true;              -- the taint bit covers the group step while nothing is in flight

type
  JobId: 0..JOB_COUNT-1;
  Owner: 0..JOB_COUNT;            -- JOB_COUNT stands for the group
  NodeId: 0..JOB_COUNT;           -- queue node, JOB_COUNT is the group's own node
  Value: 0..VALUE_COUNT-1;
  Plane: 0..PLANE_COUNT-1;
  Place: 0..PLANE_COUNT;          -- member place, PLANE_COUNT when past the last
  OpKind: enum { OP_SET, OP_PREAD, OP_READ, OP_DOUT };
  Op: record
    kind: OpKind;
    who: JobId;
    plane: Plane;
    value: Value;                 -- SET writes it, a read checks it (model only), DOUT none
  end;
  -- register loaded at the end of the cycle: ELIG cycle 4, PICKED 5, COMPARED 6, FIELDS 7, MOP 8
  Stage: enum { ST_NONE, ST_ELIG, ST_PICKED, ST_COMPARED, ST_FIELDS, ST_MOP };
  DieMode: enum { DIE_IDLE, DIE_OWNED, DIE_OUT };
  Event: enum { EV_DONE, EV_TIMEOUT, EV_ERROR, EV_TAINTED, EV_REMOVED, EV_PICKED };
  PolicyState: enum { P_FREE, P_STEP, P_ABORTING, P_ABORT_ENDED, P_PICKED };
  Result: enum { RES_OK, RES_FAIL };
  Take: 0..2*JOB_COUNT;           -- policy request taken this cycle: none, enqueue j, remove j
  GroupState: enum { GS_NONE, GS_QUEUED, GS_OWNS, GS_ENDED };
  GroupPhase: enum { G_CHECK, G_READ, G_DOUT };

var
  per_plane: boolean;             -- PLANE_CFG.independent, fixed for the run

  -- DIE, CHANNEL AND FIRMWARE
  die_value: array [Plane] of Value;
  die_page: array [Plane] of JobId;
  noted: array [Plane] of boolean;  -- planes named by a PLANE_READ since the last READ
  noted_value: array [Plane] of Value;
  noted_ended: boolean;           -- the step of the noted PLANE_READ has ended (model only)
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
  trk_known: array [Plane] of boolean;
  trk_value: array [Plane] of Value;
  die_mode: DieMode;
  owner: Owner;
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
  queue: array [NodeId] of NodeId;
  queue_len: 0..JOB_COUNT+1;
  set_done: boolean;

  -- GROUP
  grp_state: GroupState;
  grp_open: boolean;
  grp_live: array [Plane] of boolean;
  grp_phase: GroupPhase;
  grp_next: Place;                -- place checked, read or read out next

  -- JOBS
  job: array [JobId] of record
    pol: PolicyState;
    value: Value;
    dout_next: boolean;           -- scheduler's single-step progress
    in_group: boolean;            -- the step is a member's part of the group step
    enq_req: boolean;             -- policy to scheduler requests
    member_req: boolean;          -- the request is a first read sent in a packet
    rm_req: boolean;
    bad: boolean;
    events: array [0..1] of Event;
    event_count: 0..2;
  end;

  -- PER-PLANE RUN BOUNDS, model only
  sent: array [JobId] of boolean; -- one packet
  resets_left: 0..DIE_RESETS;

-- HELPERS

function in_queue(n: NodeId): boolean;
begin
  for i: NodeId do
    if i < queue_len then
      if queue[i] = n then return true; end;
    end;
  end;
  return false;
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
  if !found then error "unlink of a node not in the queue"; end;
  queue_len := queue_len - 1;
  undefine queue[queue_len];
end;

procedure enqueue(n: NodeId);
begin
  if in_queue(n) then error "node queued twice"; end;
  queue[queue_len] := n;
  queue_len := queue_len + 1;
end;

procedure push_event(j: JobId; e: Event);
begin
  if job[j].event_count = 2 then error "scheduler event FIFO overflow"; end;
  job[j].events[job[j].event_count] := e;
  job[j].event_count := job[j].event_count + 1;
end;

procedure end_job_step(j: JobId; e: Event);
begin
  undefine job[j].dout_next;
  job[j].in_group := false;
  push_event(j, e);
end;

function member_count(): 0..PLANE_COUNT;
var n: 0..PLANE_COUNT;
begin
  n := 0;
  for p: Plane do
    if grp_live[p] then n := n + 1; end;
  end;
  return n;
end;

function next_place(p: Place): Place;
begin
  for q: Plane do
    if q >= p & grp_live[q] then return q; end;
  end;
  return PLANE_COUNT;
end;

function last_place(): Place;
var l: Place;
begin
  l := PLANE_COUNT;
  for p: Plane do
    if grp_live[p] then l := p; end;
  end;
  return l;
end;

function group_step_of(j: JobId): boolean;
begin
  return die_mode = DIE_OWNED & owner = JOB_COUNT & job[j].in_group;
end;

procedure abandon_notes();
begin
  if exists p: Plane do noted[p] end then noted_ended := true; end;
end;

procedure group_gone();
begin
  grp_state := GS_NONE;
  grp_open := false;
  undefine grp_live;
  undefine grp_phase;
  undefine grp_next;
end;

-- The group keeps its state until it is closed and then its step has ended
-- or no member is left.
procedure group_check();
begin
  if grp_state != GS_NONE & !grp_open then
    if grp_state = GS_ENDED then
      group_gone();
    elsif grp_state = GS_QUEUED & member_count() = 0 then
      if in_queue(JOB_COUNT) then unlink(JOB_COUNT); end;
      group_gone();
    end;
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

procedure mark_bad(w: JobId);
begin
  if die_mode = DIE_OWNED then
    if owner = w | group_step_of(w) then job[w].bad := true; end;
  end;
end;

procedure reset_block();
begin
  undefine die_page;
  abandon_notes();
  clear_channel();
  wire_valid := false;
  undefine wire_op;
  undefine wire_res;
  release_pending := false;
  for p: Plane do
    trk_known[p] := false;
    undefine trk_value[p];
  end;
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
  group_gone();
  for j: JobId do
    undefine job[j];
    job[j].pol := P_FREE;
    job[j].in_group := false;
    job[j].enq_req := false;
    job[j].rm_req := false;
    job[j].event_count := 0;
  end;
end;

ruleset mode: boolean; v: Value do startstate "power up"
begin
  per_plane := mode;
  for p: Plane do
    die_value[p] := v;
    noted[p] := false;
  end;
  undefine noted_value;
  fw_reset_pending := false;
  reset_block();
  noted_ended := false;
  for j: JobId do sent[j] := false; end;
  resets_left := DIE_RESETS;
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
-- expired, m_op ready, the policy request taken and the group close.
ruleset inv: boolean; sweep: boolean; ready: boolean; take: Take; close: boolean do
  rule "clock"
    (inv -> fw_reset_pending)
    & (sweep -> (out_valid & die_mode = DIE_OWNED & !sweep_hit))
    & (ready -> stage = ST_MOP)
    & (take = 0 ? !any_takeable() : takeable(take))
    & (close -> grp_open)
  ==>
  var
    old_mode: DieMode;
    old_owner: Owner;
    old_stage: Stage;
    old_out_valid: boolean;
    old_taint: boolean;
    old_pending: boolean;
    old_known: array [Plane] of boolean;
    old_value: array [Plane] of Value;
    old_open: boolean;
    old_gstate: GroupState;
    old_live: array [Plane] of boolean;
    matched: boolean;
    step_end: boolean;
    end_event: Event;
    timeout: boolean;
    known_write: boolean;
    known_plane: Plane;
    written_value: Value;
    unknown_write: boolean;
    pop: boolean;
    popped: NodeId;
    rm_job: JobId;
    cmp_known: boolean;
    cmp_value: Value;
    p: Place;
    op: Op;
    joined: boolean;
  begin
    old_mode := die_mode;
    if !isundefined(owner) then old_owner := owner; end;
    old_stage := stage;
    old_out_valid := out_valid;
    old_taint := taint;
    old_pending := fw_reset_pending;
    for q: Plane do
      old_known[q] := trk_known[q];
      if trk_known[q] then old_value[q] := trk_value[q]; end;
    end;
    old_open := grp_open;
    old_gstate := grp_state;
    if grp_state != GS_NONE then
      for q: Plane do old_live[q] := grp_live[q]; end;
    end;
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
          cover "group tainted at its status" old_owner = JOB_COUNT;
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
            known_plane := intake_op.plane;
            written_value := intake_op.value;
            set_done := true;
          case OP_PREAD:
            grp_next := next_place(grp_next + 1);
          case OP_READ:
            if old_owner = JOB_COUNT then
              grp_phase := G_DOUT;
              grp_next := next_place(0);
            else
              job[old_owner].dout_next := true;
            end;
          case OP_DOUT:
            if old_owner = JOB_COUNT then
              end_job_step(intake_op.who, EV_DONE);
              grp_next := next_place(grp_next + 1);
              step_end := grp_next = PLANE_COUNT;
            else
              step_end := true;
            end;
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
      if step_end & old_owner != JOB_COUNT then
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
        if owner = JOB_COUNT then
          for q: Plane do
            if grp_live[q] then
              if job[q].in_group then end_job_step(q, end_event); end;
            end;
          end;
          grp_state := GS_ENDED;
          undefine grp_phase;
          undefine grp_next;
          abandon_notes();
        else
          end_job_step(owner, end_event);
        end;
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
      for q: Plane do
        if q = known_plane | !per_plane then
          trk_known[q] := true;
          trk_value[q] := written_value;
        end;
      end;
    end;
    if unknown_write & !(known_write & !INVALIDATE_WINS) then
      for q: Plane do
        trk_known[q] := false;
        undefine trk_value[q];
      end;
    end;
    if inv & old_mode = DIE_OWNED & !step_end then
      if GROUP_TAINT | old_owner != JOB_COUNT | old_out_valid | old_stage = ST_COMPARED
         | old_stage = ST_FIELDS | old_stage = ST_MOP then
        taint := true;
      end;
    end;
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
        if queue[0] = JOB_COUNT & member_count() = 0 then
          cover "empty group at the queue head" true;
          stage := ST_NONE;
        else
          pop := true;
          popped := queue[0];
          die_mode := DIE_OWNED;
          stage := ST_PICKED;
          if popped = JOB_COUNT then
            owner := JOB_COUNT;
            grp_state := GS_OWNS;
            grp_phase := G_CHECK;
            grp_next := 0;
          else
            owner := popped;
          end;
        end;
      elsif old_mode = DIE_OWNED then
        stage := ST_PICKED;
      else
        cover "pick finds the queue empty" true;
        stage := ST_NONE;
      end;
    case ST_PICKED:
      if old_taint then
        cover "step tainted between ops" true;
        cover "group tainted between ops" old_owner = JOB_COUNT;
        stage := ST_NONE;
        if old_owner = JOB_COUNT then
          for q: Plane do
            if grp_live[q] then
              if job[q].in_group then end_job_step(q, EV_TAINTED); end;
            end;
          end;
          grp_state := GS_ENDED;
          undefine grp_phase;
          undefine grp_next;
          abandon_notes();
        else
          end_job_step(old_owner, EV_TAINTED);
        end;
        undefine owner;
        die_mode := DIE_IDLE;
        undefine die_page;
        taint := false;
        set_done := false;
      else
        undefine op;
        if old_owner = JOB_COUNT then
          -- group step, one member checked a cycle
          if grp_phase = G_CHECK then
            p := grp_next;
            if p < PLANE_COUNT then
              if old_live[p] then
                cmp_known := (COMPARE_BYPASS ? trk_known[p] : old_known[p]);
                if cmp_known then
                  cmp_value := (COMPARE_BYPASS ? trk_value[p] : old_value[p]);
                  cmp_known := cmp_value = job[p].value;
                end;
                if cmp_known then
                  grp_next := p + 1;
                  set_done := false;
                else
                  if set_done then error "SET_OFFSETS repeated within one step"; end;
                  op.kind := OP_SET;
                  op.who := p;
                  op.plane := p;
                  op.value := job[p].value;
                  if per_plane then
                    trk_known[p] := false;
                    undefine trk_value[p];
                  end;
                end;
              elsif p = 0 | !old_open | !READ_WAITS then
                grp_next := p + 1;
              else
                cover "group waits for its second member" true;
              end;
            elsif old_open & READ_WAITS then
              cover "group waits for its close" true;
            else
              grp_phase := G_READ;
              grp_next := next_place(0);
            end;
          end;

          -- The reads rely on the checks, which the taint keeps valid.
          if grp_phase = G_READ & isundefined(op.kind) then
            p := grp_next;
            if !(old_known[p] & old_value[p] = job[p].value) then
              error "a member's plane lacks its offsets at its PLANE_READ or READ";
            end;
            op.kind := (p = last_place() ? OP_READ : OP_PREAD);
            op.who := p;
            op.plane := p;
            op.value := job[p].value;
            cover "group issues a PLANE_READ" op.kind = OP_PREAD;
          elsif grp_phase = G_DOUT then
            op.kind := OP_DOUT;
            op.who := grp_next;
            op.plane := grp_next;
          end;
        else
          op.who := old_owner;
          op.plane := old_owner;
          if COMPARE_BYPASS then
            cmp_known := trk_known[old_owner];
            if cmp_known then cmp_value := trk_value[old_owner]; end;
          else
            cmp_known := old_known[old_owner];
            if cmp_known then cmp_value := old_value[old_owner]; end;
          end;
          if job[old_owner].dout_next then
            op.kind := OP_DOUT;
          elsif cmp_known & cmp_value = job[old_owner].value then
            op.kind := OP_READ;
            op.value := job[old_owner].value;
          else
            if set_done then error "SET_OFFSETS repeated within one step"; end;
            op.kind := OP_SET;
            op.value := job[old_owner].value;
            for q: Plane do
              if q = old_owner | !per_plane then
                trk_known[q] := false;
                undefine trk_value[q];
              end;
            end;
          end;
        end;
        if isundefined(op.kind) then
          stage := ST_PICKED;
        else
          if op.kind != OP_SET then set_done := false; end;
          pipe_op := op;
          pipe_excused := old_pending;
          stage := ST_COMPARED;
        end;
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
      if popped = JOB_COUNT then
        for q: Plane do
          if grp_live[q] then end_job_step(q, EV_TIMEOUT); end;
        end;
        grp_state := GS_ENDED;
        abandon_notes();
        cover "queued group failed on a die out of service" true;
      else
        end_job_step(popped, EV_TIMEOUT);
      end;
      cover "queued job failed on a die out of service" true;
    end;
    if take > JOB_COUNT then
      rm_job := take - 1 - JOB_COUNT;
      job[rm_job].rm_req := false;
      if job[rm_job].in_group & old_gstate = GS_QUEUED
         & !(QUEUE_PORT_ORDER & pop & popped = JOB_COUNT) then
        -- without QUEUE_PORT_ORDER the pop keeps the member and the removal still answers
        if !(pop & popped = JOB_COUNT) then
          grp_live[rm_job] := false;
          job[rm_job].in_group := false;
        end;
        push_event(rm_job, EV_REMOVED);
        cover "member leaves its group" true;
      elsif in_queue(rm_job) & !(QUEUE_PORT_ORDER & pop & popped = rm_job) then
        if !(pop & popped = rm_job) then
          unlink(rm_job);
          undefine job[rm_job].dout_next;
        end;
        push_event(rm_job, EV_REMOVED);
        cover "REMOVED" true;
      else
        push_event(rm_job, EV_PICKED);
        cover "removal meets a pop in the same cycle" pop & (popped = rm_job | popped = JOB_COUNT);
        cover "removal meets the pick of its group" pop & popped = JOB_COUNT;
      end;
    end;
    if pop then
      if in_queue(popped) then unlink(popped); end;
    end;

    -- MEMBER RESULT AND GROUP CLOSE
    joined := false;
    if take >= 1 & take <= JOB_COUNT then
      job[take - 1].enq_req := false;
      if job[take - 1].member_req & per_plane & take - 1 = 0 & grp_state = GS_NONE then
        grp_state := GS_QUEUED;
        grp_open := true;
        grp_live[0] := true;
        grp_live[1] := false;
        job[0].in_group := true;
        enqueue(JOB_COUNT);
      elsif job[take - 1].member_req & per_plane & take - 1 = 1 & grp_open
            & grp_state != GS_ENDED then
        if JOIN_BEFORE_CLOSE | !close then
          joined := true;
          grp_live[1] := true;
          job[1].in_group := true;
          cover "member joins a picked group" grp_state = GS_OWNS;
          cover "member joins as the group closes" close;
        end;
        -- otherwise the member reaches a group that the close has just shut
      else
        enqueue(take - 1);
      end;
      job[take - 1].member_req := false;
    end;
    if close then
      grp_open := false;
      cover "group closes before its second member" !grp_live[1] & !joined;
    end;
    group_check();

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

-- In per-plane mode each job sends one read, in one packet.
ruleset j: JobId; v: Value do
  rule "request arrives"
    job[j].pol = P_FREE & !(per_plane & sent[j])
  ==>
  begin
    sent[j] := true;
    job[j].pol := P_STEP;
    job[j].value := v;
    job[j].dout_next := false;
    job[j].bad := false;
    job[j].enq_req := true;
    job[j].member_req := per_plane;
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
    !fw_reset_pending & !(per_plane & resets_left = 0)
  ==>
  begin
    if per_plane then resets_left := resets_left - 1; end;
    for p: Plane do
      die_value[p] := v;
      noted[p] := false;
    end;
    undefine die_page;
    undefine noted_value;
    noted_ended := false;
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

-- The channel ends a multi-plane operation whose step has ended before the
-- next op, as in the message model.
procedure end_noted();
begin
  for p: Plane do noted[p] := false; end;
  undefine noted_value;
  noted_ended := false;
end;

rule "sequencer runs the op"
  chan_valid & !chan_done
==>
var op: Op;
begin
  op := chan_op;
  if die_mode = DIE_OWNED then
    if owner = JOB_COUNT then
      if !group_step_of(op.who) then error "an op runs while another owner holds the die"; end;
    elsif owner != op.who then
      error "an op runs while another owner holds the die";
    end;
  end;

  -- MULTI-PLANE OPERATION IN PROGRESS
  if exists p: Plane do noted[p] end then
    if noted_ended then
      if op.kind = OP_READ & group_step_of(op.who) then
        error "READ completes the multi-plane operation of an ended step";
      end;
      end_noted();
    elsif op.kind != OP_READ then
      error "op other than a READ runs between a PLANE_READ and its READ";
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
    noted[op.plane] := true;
    noted_value[op.plane] := op.value;
    if !group_step_of(op.who) then noted_ended := true; end;
  case OP_READ:
    for p: Plane do
      if noted[p] then
        if die_value[p] != noted_value[p] then
          if !chan_excused then error "PLANE_READ plane read at offsets other than its member's"; end;
          mark_bad(p);
        end;
        die_page[p] := p;
      end;
    end;
    end_noted();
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

ruleset res: Result; v: Value do
  rule "sequencer answers"
    chan_valid & !wire_valid
    & (res = RES_OK -> chan_done)
    & ((chan_done | chan_op.kind != OP_SET) -> v = 0)
    & !(fw_reset_pending & chan_after_reset)
  ==>
  begin
    if !chan_done & chan_op.kind = OP_SET then
      for p: Plane do
        if p = chan_op.plane | !per_plane then die_value[p] := v; end;
      end;
      undefine die_page;
    end;
    wire_valid := true;
    wire_op := chan_op;
    wire_res := res;
    clear_channel();
  end;
end;

procedure complete(j: JobId);
begin
  if job[j].event_count != 0 then error "completion with scheduler events pending"; end;
  if in_queue(j) | (die_mode = DIE_OWNED & owner = j) | job[j].in_group then
    error "completion of a job the scheduler still holds";
  end;
  undefine job[j];
  job[j].pol := P_FREE;
  job[j].in_group := false;
  job[j].enq_req := false;
  job[j].rm_req := false;
  job[j].event_count := 0;
end;

ruleset j: JobId do
  rule "policy takes event"
    job[j].event_count > 0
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
          error "step reported done after a read at other offsets";
        end;
        complete(j);
      case EV_TAINTED:
        -- same offsets under a new step number as a single read
        job[j].dout_next := false;
        job[j].bad := false;
        job[j].enq_req := true;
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
        job[j].pol := P_ABORT_ENDED;
      end;
    case P_ABORT_ENDED, P_PICKED:
      if job[j].pol = P_ABORT_ENDED & e != EV_PICKED then
        error "unexpected scheduler event after the step ended";
      end;
      if job[j].pol = P_PICKED & (e = EV_PICKED | e = EV_REMOVED) then
        error "second removal answer";
      end;
      complete(j);
    case P_FREE:
      error "event for a free context";
    end;
  end;
end;

-- PROPERTIES

invariant "tracker agrees with the die"
  forall p: Plane do
    trk_known[p] -> (die_value[p] = trk_value[p] | fw_reset_pending)
  end;

invariant "owner and mode agree"
  (die_mode = DIE_OWNED) = !isundefined(owner);

invariant "one op in flight"
  (die_mode = DIE_IDLE -> (!out_valid & (stage = ST_NONE | stage = ST_ELIG)))
  & (die_mode = DIE_OUT -> (out_valid & stage = ST_NONE))
  & (out_valid -> stage = ST_NONE)
  & ((die_mode = DIE_OWNED & out_valid & owner != JOB_COUNT) -> out_op.who = owner)
  & ((die_mode = DIE_OWNED & out_valid & owner = JOB_COUNT) -> group_step_of(out_op.who));

invariant "a job is queued or owns the die, not both"
  forall j: JobId do
    !(in_queue(j) & die_mode = DIE_OWNED & (owner = j | group_step_of(j)))
  end;

invariant "queue has no duplicates"
  forall i: NodeId do forall k: NodeId do
    (i < k & k < queue_len) -> queue[i] != queue[k]
  end end;

invariant "every live job is held somewhere"
  forall j: JobId do
    (job[j].pol = P_FREE
       -> (!job[j].enq_req & !job[j].rm_req & job[j].event_count = 0 & !in_queue(j)
           & !job[j].in_group & !(die_mode = DIE_OWNED & owner = j)))
    & (job[j].in_group
       -> (grp_state != GS_NONE & grp_live[j]
           & ((grp_state = GS_QUEUED & in_queue(JOB_COUNT)) | group_step_of(j))))
    & (job[j].pol = P_STEP
       -> (job[j].enq_req | in_queue(j) | (die_mode = DIE_OWNED & owner = j)
           | job[j].in_group | job[j].event_count > 0))
    & ((job[j].pol = P_ABORTING | job[j].pol = P_ABORT_ENDED)
       -> (job[j].rm_req | job[j].event_count > 0))
    & (job[j].pol = P_PICKED
       -> ((die_mode = DIE_OWNED & owner = j) | job[j].in_group | job[j].event_count > 0))
  end;
