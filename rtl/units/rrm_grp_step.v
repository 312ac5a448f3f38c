// Group step of a multi-plane read on the die it holds: member checks, op order, status and end.
`include "rrm_widths.vh"

module rrm_grp_step #(
    parameter integer DIE_COUNT = 128,
    parameter integer CTX_TOTAL = 272,
    parameter integer DIE_IDX_W = (DIE_COUNT > 1) ? $clog2(DIE_COUNT) : 1
) (
    input wire clk,
    input wire rst_n,

    // TAKE
    input wire                  pick_fire,
    input wire [ DIE_COUNT-1:0] pick_grant,
    input wire [ DIE_COUNT-1:0] pick_take_select,
    input wire [`RRM_CTX_W-1:0] pick_node,

    // MEMBERS SEEN, JOINED AND CLOSED
    input wire                        result_valid,
    input wire                        result_grp,
    input wire [      `RRM_GRP_W-1:0] result_grp_slot,
    input wire [`RRM_GRP_PLACE_W-1:0] result_grp_place,
    input wire [       DIE_IDX_W-1:0] result_die,
    input wire [    `RRM_PLANE_W-1:0] result_plane,
    input wire [     `RRM_LEVELS-1:0] result_levels,
    input wire                        join_valid,
    input wire                        join_live,
    input wire [      `RRM_GRP_W-1:0] join_slot,
    input wire [`RRM_GRP_PLACE_W-1:0] join_place,
    input wire [      `RRM_CTX_W-1:0] join_ctx,
    input wire [       DIE_IDX_W-1:0] join_die,
    input wire                        grp_close_valid,
    input wire [      `RRM_GRP_W-1:0] grp_close_slot,
    input wire [       DIE_IDX_W-1:0] close_die,

    // FIRST READS CHECKED AS THEY ARRIVE
    input  wire                        first_valid,
    input  wire [  `RRM_OFFSETS_W-1:0] first_offsets,
    output wire [       DIE_IDX_W-1:0] check_die,
    output wire [    `RRM_PLANE_W-1:0] check_plane,
    output wire [     `RRM_LEVELS-1:0] check_mask,
    output wire [  `RRM_OFFSETS_W-1:0] check_offsets,
    input  wire                        check_match,
    output wire                        arrive_valid,
    output wire                        arrive_ok,
    output wire [      `RRM_GRP_W-1:0] arrive_slot,
    output wire [`RRM_GRP_PLACE_W-1:0] arrive_place,

    // SLOT CONTENTS AT THE TAKE
    input wire [           `RRM_GRP_MEMBERS-1:0] load_seen,
    input wire [           `RRM_GRP_MEMBERS-1:0] load_joined,
    input wire [           `RRM_GRP_MEMBERS-1:0] load_live,
    input wire [           `RRM_GRP_MEMBERS-1:0] load_checked,
    input wire [`RRM_GRP_MEMBERS*`RRM_CTX_W-1:0] load_ctx,
    input wire                                   load_closed,

    // DIE STATE
    input wire [DIE_COUNT-1:0] wait_state,
    input wire [DIE_COUNT-1:0] taint_state,
    input wire [DIE_COUNT-1:0] out_of_service,

    // ISSUE STAGE
    input wire                        issue_group,
    input wire                        issue_take,
    input wire                        issue_done,
    input wire [       DIE_IDX_W-1:0] issue_die,
    input wire [      `RRM_GRP_W-1:0] issue_slot,
    input wire [`RRM_GRP_PLACE_W-1:0] issue_place,
    input wire                        issue_match,

    // DECISION FOR THE ISSUE DIE
    output wire                       group_op,
    output wire [ `RRM_OP_TYPE_W-1:0] group_type,
    output wire                       group_event,
    output wire [`RRM_STEP_RES_W-1:0] group_ev_result,
    output wire                       group_ev_issued,
    output wire                       group_ev_data_out,
    output wire                       group_release,
    output wire                       group_multi,

    // STATUS AND OP TIMEOUT OF A GROUP'S OP
    input wire                       status_done_valid,
    input wire                       status_end_valid,
    input wire [      DIE_IDX_W-1:0] status_die,
    input wire [`RRM_STEP_RES_W-1:0] status_end_result,
    input wire                       sweep_fire,
    input wire [      DIE_IDX_W-1:0] sweep_die,

    // PER-DIE VIEW FOR THE PICKER AND THE DIE STATE
    output wire [                 DIE_COUNT-1:0] group_own,
    output wire [                 DIE_COUNT-1:0] group_work,
    output wire [                 DIE_COUNT-1:0] group_first,
    output wire [                 DIE_COUNT-1:0] group_dout,
    output wire [                 DIE_COUNT-1:0] group_final,
    output wire [      DIE_COUNT*`RRM_CTX_W-1:0] group_ctx,
    output wire [DIE_COUNT*`RRM_GRP_PLACE_W-1:0] group_place,

    // END OF A GROUP STEP, BY SLOT
    output wire [             2:0] end_begin_valid,
    output wire [3*`RRM_GRP_W-1:0] end_begin_slot,
    output wire [             1:0] end_done_valid,
    output wire [2*`RRM_GRP_W-1:0] end_done_slot
);

  `include "rrm_defs.vh"

  localparam integer MEMBERS = RRM_GRP_MEMBERS;
  localparam integer PLACE_W = RRM_GRP_PLACE_W;
  localparam [RRM_CTX_W-1:0] FIRST_NODE = CTX_TOTAL[RRM_CTX_W-1:0];
  localparam integer DIE_SPAN = 1 << DIE_IDX_W;

  // PHASES OF A GROUP STEP
  localparam integer PHASE_W = 3;
  localparam [PHASE_W-1:0] PHASE_WAIT = 3'd0;  // nothing to give, or the last status pending
  localparam [PHASE_W-1:0] PHASE_CHECK = 3'd1;  // a member's plane still to be checked
  localparam [PHASE_W-1:0] PHASE_READ = 3'd2;  // PLANE_READs and the READ
  localparam [PHASE_W-1:0] PHASE_DATA_OUT = 3'd3;
  localparam [PHASE_W-1:0] PHASE_EMPTY = 3'd4;  // closed with no member left
  localparam [PHASE_W-1:0] PHASE_TAINT = 3'd5;  // die-invalidate with no op outstanding
  localparam [PHASE_W-1:0] PHASE_END = 3'd6;  // members ended one event at a time

  // Lowest member in a mask, 0 when there is none
  function [PLACE_W-1:0] lowest;
    input [MEMBERS-1:0] mask;
    integer index;
    begin
      lowest = {PLACE_W{1'b0}};
      for (index = MEMBERS - 1; index >= 0; index = index - 1) begin
        if (mask[index]) begin
          lowest = index[PLACE_W-1:0];
        end
      end
    end
  endfunction

  // Next phase and member of a group step. Members whose first read is being
  // checked as it arrives count as checked, so the first PLANE_READ can be
  // picked in that cycle; its issue waits for the check's result.
  function [PHASE_W+PLACE_W-1:0] target;
    input ending;
    input tainted;
    input closed;
    input [MEMBERS-1:0] seen;
    input [MEMBERS-1:0] live;
    input [MEMBERS-1:0] checked;
    input [MEMBERS-1:0] pending;
    input [MEMBERS-1:0] read_sent;
    input [MEMBERS-1:0] dout_sent;
    input [MEMBERS-1:0] ended;
    reg [PLACE_W-1:0] pick;
    reg [PHASE_W-1:0] phase;
    begin
      pick  = lowest(live & ~ended);
      phase = PHASE_END;
      if (!ending) begin
        if (tainted) begin
          phase = PHASE_TAINT;
        end else if (|(live & ~checked & ~pending)) begin
          phase = PHASE_CHECK;
          pick  = lowest(live & ~checked & ~pending);
        end else if (!closed || ((seen & ~live & ~ended) != {MEMBERS{1'b0}})) begin
          phase = PHASE_WAIT;
        end else if (|(live & ~read_sent)) begin
          phase = PHASE_READ;
          pick  = lowest(live & ~read_sent);
        end else if (|(live & ~dout_sent)) begin
          phase = PHASE_DATA_OUT;
          pick  = lowest(live & ~dout_sent);
        end else if (live == {MEMBERS{1'b0}}) begin
          phase = PHASE_EMPTY;
        end else begin
          phase = PHASE_WAIT;
        end
      end
      target = {phase, pick};
    end
  endfunction

  // PER-DIE COPY OF THE GROUP THAT HOLDS THE DIE
  // A member is live once joined and not removed before the take. Members
  // removed before the take are kept as ended, so that a seen member that is
  // not live still counts as joined.
  reg  [      DIE_COUNT-1:0] own_reg;
  reg  [      DIE_COUNT-1:0] loaded_reg;
  reg  [      DIE_COUNT-1:0] closed_reg;
  reg  [      DIE_COUNT-1:0] end_reg;
  reg  [      DIE_COUNT-1:0] final_reg;
  reg  [ RRM_STEP_RES_W-1:0] end_result_reg[0:DIE_COUNT-1];
  reg  [      RRM_GRP_W-1:0] slot_reg      [0:DIE_COUNT-1];
  reg  [        PLACE_W-1:0] out_place_reg [0:DIE_COUNT-1];
  reg  [        MEMBERS-1:0] seen_reg      [0:DIE_COUNT-1];
  reg  [        MEMBERS-1:0] live_reg      [0:DIE_COUNT-1];
  reg  [        MEMBERS-1:0] checked_reg   [0:DIE_COUNT-1];
  reg  [        MEMBERS-1:0] pending_reg   [0:DIE_COUNT-1];
  reg  [        MEMBERS-1:0] read_sent_reg [0:DIE_COUNT-1];
  reg  [        MEMBERS-1:0] dout_sent_reg [0:DIE_COUNT-1];
  reg  [        MEMBERS-1:0] ended_reg     [0:DIE_COUNT-1];
  reg  [        MEMBERS-1:0] issued_reg    [0:DIE_COUNT-1];
  reg  [      RRM_CTX_W-1:0] ctx_reg       [0:DIE_COUNT-1] [0:MEMBERS-1];
  wire [PHASE_W+PLACE_W-1:0] die_target    [ 0:DIE_SPAN-1];

  wire [      RRM_GRP_W-1:0] take_slot;
  wire                       load_valid;

  assign take_slot = pick_node[RRM_GRP_W-1:0] - FIRST_NODE[RRM_GRP_W-1:0];

  // ARRIVAL CHECK
  // The result names the member's slot, place and die a cycle before its
  // first read. The check counts only while the group holds the die, or takes
  // it in the cycle of the check, because no other op can then reach the die.
  reg                    arrive_stage_reg;
  reg  [  RRM_GRP_W-1:0] arrive_slot_reg;
  reg  [    PLACE_W-1:0] arrive_place_reg;
  reg  [  DIE_IDX_W-1:0] arrive_die_reg;
  reg  [RRM_PLANE_W-1:0] arrive_plane_reg;
  reg  [ RRM_LEVELS-1:0] arrive_levels_reg;
  wire [   DIE_SPAN-1:0] own_padded;
  wire [   DIE_SPAN-1:0] end_padded;
  wire [   DIE_SPAN-1:0] loaded_padded;
  wire [  RRM_GRP_W-1:0] slot_padded       [0:DIE_SPAN-1];
  wire                   arrive_held;
  wire                   arrive_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      arrive_stage_reg <= 1'b0;
    end else begin
      arrive_stage_reg <= result_valid && result_grp;
    end
  end

  always @(posedge clk) begin
    if (result_valid) begin
      arrive_slot_reg   <= result_grp_slot;
      arrive_place_reg  <= result_grp_place;
      arrive_die_reg    <= result_die;
      arrive_plane_reg  <= result_plane;
      arrive_levels_reg <= result_levels;
    end
  end

  assign check_die = arrive_die_reg;
  assign check_plane = arrive_plane_reg;
  assign check_mask = arrive_levels_reg;
  assign check_offsets = first_offsets;
  assign arrive_held = own_padded[arrive_die_reg] && !end_padded[arrive_die_reg] &&
      (slot_padded[arrive_die_reg] == arrive_slot_reg);
  assign arrive_take = pick_fire && pick_grant[arrive_die_reg] && pick_take_select[arrive_die_reg] &&
      (take_slot == arrive_slot_reg);
  assign arrive_valid = arrive_stage_reg && first_valid;
  assign arrive_ok = check_match && (arrive_held || arrive_take);
  assign arrive_slot = arrive_slot_reg;
  assign arrive_place = arrive_place_reg;

  // EVENTS OF THIS CYCLE BY PLACE
  wire [MEMBERS-1:0] seen_bit;
  wire [MEMBERS-1:0] join_bit;
  wire [MEMBERS-1:0] arrive_bit;

  assign seen_bit   = {{(MEMBERS - 1) {1'b0}}, 1'b1} << result_grp_place;
  assign join_bit   = {{(MEMBERS - 1) {1'b0}}, 1'b1} << join_place;
  assign arrive_bit = {{(MEMBERS - 1) {1'b0}}, 1'b1} << arrive_place_reg;

  // SLOT CONTENTS MERGED WITH THIS CYCLE'S EVENTS, FOR A TAKE
  wire               merge_seen_hit;
  wire               merge_join_hit;
  wire               merge_close_hit;
  wire               merge_arrive_hit;
  wire [MEMBERS-1:0] merge_seen;
  wire [MEMBERS-1:0] merge_live;
  wire [MEMBERS-1:0] merge_ended;
  wire [MEMBERS-1:0] merge_checked;
  wire [MEMBERS-1:0] merge_pending;
  wire               merge_closed;

  assign merge_seen_hit = result_valid && result_grp && (result_grp_slot == issue_slot);
  assign merge_join_hit = join_valid && (join_slot == issue_slot);
  assign merge_close_hit = grp_close_valid && (grp_close_slot == issue_slot);
  // Only a group that already holds its die can meet its own take here.
  assign merge_arrive_hit = arrive_valid && check_match && arrive_held &&
      (arrive_slot_reg == issue_slot);
  assign merge_seen = load_seen | (merge_seen_hit ? seen_bit : {MEMBERS{1'b0}});
  assign merge_live = (load_joined & load_live) |
      ((merge_join_hit && join_live) ? join_bit : {MEMBERS{1'b0}});
  assign merge_ended = (load_joined & ~load_live) |
      ((merge_join_hit && !join_live) ? join_bit : {MEMBERS{1'b0}});
  assign merge_checked = load_checked | (merge_arrive_hit ? arrive_bit : {MEMBERS{1'b0}});
  assign merge_pending = merge_seen_hit ? seen_bit : {MEMBERS{1'b0}};
  assign merge_closed = load_closed || merge_close_hit;

  // ISSUE DECISION
  wire [       DIE_SPAN-1:0] final_padded;
  wire [       DIE_SPAN-1:0] wait_padded;
  wire [       DIE_SPAN-1:0] oos_padded;
  wire [ RRM_STEP_RES_W-1:0] end_result_padded[0:DIE_SPAN-1];
  wire [        MEMBERS-1:0] live_padded      [0:DIE_SPAN-1];
  wire [        MEMBERS-1:0] checked_padded   [0:DIE_SPAN-1];
  wire [        MEMBERS-1:0] read_sent_padded [0:DIE_SPAN-1];
  wire [        MEMBERS-1:0] dout_sent_padded [0:DIE_SPAN-1];
  wire [        MEMBERS-1:0] ended_padded     [0:DIE_SPAN-1];
  wire [        MEMBERS-1:0] issued_padded    [0:DIE_SPAN-1];

  wire [PHASE_W+PLACE_W-1:0] take_target;
  wire [PHASE_W+PLACE_W-1:0] now_target;
  wire [        PHASE_W-1:0] now_phase;
  wire [        PLACE_W-1:0] now_place;
  wire [        MEMBERS-1:0] now_live;
  wire [        MEMBERS-1:0] now_checked;
  wire [        MEMBERS-1:0] now_read_sent;
  wire [        MEMBERS-1:0] now_dout_sent;
  wire [        MEMBERS-1:0] now_ended;
  wire [        MEMBERS-1:0] now_issued;
  wire [        MEMBERS-1:0] place_bit;
  wire [        PLACE_W-1:0] last_live;
  wire                       now_cancel;
  wire                       now_last;
  wire                       take_drain;

  assign take_target = target(
      1'b0,
      1'b0,
      merge_closed,
      merge_seen,
      merge_live,
      merge_checked,
      merge_pending,
      {MEMBERS{1'b0}},
      {MEMBERS{1'b0}},
      merge_ended
  );
  assign take_drain = issue_take && oos_padded[issue_die];
  assign now_target = issue_take ? take_target : die_target[issue_die];
  assign now_phase = take_drain ? PHASE_END : now_target[PLACE_W+:PHASE_W];
  assign now_place = now_target[PLACE_W-1:0];
  assign now_live = issue_take ? merge_live : live_padded[issue_die];
  assign now_checked = issue_take ? merge_checked : checked_padded[issue_die];
  assign now_read_sent = issue_take ? {MEMBERS{1'b0}} : read_sent_padded[issue_die];
  assign now_dout_sent = issue_take ? {MEMBERS{1'b0}} : dout_sent_padded[issue_die];
  assign now_ended = issue_take ? merge_ended : ended_padded[issue_die];
  assign now_issued = issue_take ? {MEMBERS{1'b0}} : issued_padded[issue_die];
  assign place_bit = {{(MEMBERS - 1) {1'b0}}, 1'b1} << now_place;

  // The highest live member reads last and takes the READ.
  function [PLACE_W-1:0] highest;
    input [MEMBERS-1:0] mask;
    integer index;
    begin
      highest = {PLACE_W{1'b0}};
      for (index = 0; index < MEMBERS; index = index + 1) begin
        if (mask[index]) begin
          highest = index[PLACE_W-1:0];
        end
      end
    end
  endfunction

  assign last_live = highest(now_live);

  // A pick whose member is no longer the target, or whose die took an op
  // since, gives nothing. A take reads the member that linked the group.
  assign now_cancel = wait_padded[issue_die] || (!take_drain && (now_place != issue_place)) ||
      ((now_phase == PHASE_READ) && (|(now_live & ~now_checked)));

  reg                     decide_op;
  reg [RRM_OP_TYPE_W-1:0] decide_type;
  reg                     decide_event;
  reg                     decide_release;

  always @(*) begin
    decide_op      = 1'b0;
    decide_type    = RRM_OP_SET_OFFSETS;
    decide_event   = 1'b0;
    decide_release = 1'b0;
    if (!now_cancel) begin
      case (now_phase)
        PHASE_END: begin
          decide_event = !take_drain && (|(now_live & ~now_ended));
          decide_release = !take_drain && ((now_live & ~now_ended & ~place_bit) == {MEMBERS{1'b0}});
        end
        PHASE_CHECK: begin
          decide_op = !issue_match;
        end
        // Every plane was checked and only a die-invalidate can change it now,
        // which taints the step. A compare that meets the invalidate in its own
        // cycle gives nothing, because no SET_OFFSETS may follow a PLANE_READ.
        PHASE_READ: begin
          decide_op   = issue_match;
          decide_type = (last_live == now_place) ? RRM_OP_READ : RRM_OP_PLANE_READ;
        end
        PHASE_DATA_OUT: begin
          decide_op   = 1'b1;
          decide_type = RRM_OP_DATA_OUT;
        end
        PHASE_EMPTY: begin
          decide_release = 1'b1;
        end
        default: begin
          decide_op = 1'b0;
        end
      endcase
    end
  end

  assign now_last = ((now_live & ~now_dout_sent & ~place_bit) == {MEMBERS{1'b0}});

  assign group_op = decide_op;
  assign group_type = decide_type;
  assign group_event = decide_event;
  assign group_release = decide_release;
  assign group_ev_result = end_result_padded[issue_die];
  assign group_ev_issued = |(now_issued & place_bit);
  assign group_ev_data_out = |(now_dout_sent & place_bit);
  assign group_multi = |(now_live & now_read_sent);
  assign load_valid = issue_take && issue_done;

  // Effects of the decision, applied when the issue stage completes
  wire issue_apply;
  wire apply_checked;
  wire apply_read;
  wire apply_dout;
  wire apply_ended;
  wire apply_taint;

  assign issue_apply = issue_group && issue_done && !now_cancel;
  assign apply_checked = issue_apply && (now_phase == PHASE_CHECK);
  assign apply_read = issue_apply && (now_phase == PHASE_READ) && decide_op;
  assign apply_dout = issue_apply && (now_phase == PHASE_DATA_OUT);
  assign apply_ended = issue_apply && decide_event;
  assign apply_taint = issue_apply && (now_phase == PHASE_TAINT);

  // PER-DIE STATE
  genvar die;
  generate
    for (die = 0; die < DIE_SPAN; die = die + 1) begin : g_padded
      if (die < DIE_COUNT) begin : g_entry
        assign own_padded[die] = own_reg[die];
        assign end_padded[die] = end_reg[die];
        assign loaded_padded[die] = loaded_reg[die];
        assign final_padded[die] = final_reg[die];
        assign wait_padded[die] = wait_state[die];
        assign oos_padded[die] = out_of_service[die];
        assign slot_padded[die] = slot_reg[die];
        assign end_result_padded[die] = end_result_reg[die];
        assign live_padded[die] = live_reg[die];
        assign checked_padded[die] = checked_reg[die];
        assign read_sent_padded[die] = read_sent_reg[die];
        assign dout_sent_padded[die] = dout_sent_reg[die];
        assign ended_padded[die] = ended_reg[die];
        assign issued_padded[die] = issued_reg[die];
        assign die_target[die] = target(
            end_reg[die],
            taint_state[die],
            closed_reg[die],
            seen_reg[die],
            live_reg[die],
            checked_reg[die],
            pending_reg[die],
            read_sent_reg[die],
            dout_sent_reg[die],
            ended_reg[die]
        );
      end else begin : g_zero
        assign own_padded[die] = 1'b0;
        assign end_padded[die] = 1'b0;
        assign loaded_padded[die] = 1'b0;
        assign final_padded[die] = 1'b0;
        assign wait_padded[die] = 1'b0;
        assign oos_padded[die] = 1'b0;
        assign slot_padded[die] = {RRM_GRP_W{1'b0}};
        assign end_result_padded[die] = RRM_STEP_DONE;
        assign live_padded[die] = {MEMBERS{1'b0}};
        assign checked_padded[die] = {MEMBERS{1'b0}};
        assign read_sent_padded[die] = {MEMBERS{1'b0}};
        assign dout_sent_padded[die] = {MEMBERS{1'b0}};
        assign ended_padded[die] = {MEMBERS{1'b0}};
        assign issued_padded[die] = {MEMBERS{1'b0}};
        assign die_target[die] = {PHASE_WAIT, {PLACE_W{1'b0}}};
      end
    end

    for (die = 0; die < DIE_COUNT; die = die + 1) begin : g_die
      wire               take_hit;
      wire               load_hit;
      wire               apply_hit;
      wire               held;
      wire               seen_hit;
      wire               join_hit;
      wire               close_hit;
      wire               arrive_hit;
      wire               status_done_hit;
      wire               status_end_hit;
      wire               sweep_hit;
      wire               release_hit;
      wire [PHASE_W-1:0] phase;
      wire [PLACE_W-1:0] place_now;

      assign take_hit = pick_fire && pick_grant[die] && pick_take_select[die];
      assign load_hit = load_valid && (issue_die == die);
      assign apply_hit = issue_apply && (issue_die == die);
      assign held = own_reg[die] && loaded_reg[die];
      assign seen_hit = held && result_valid && result_grp && (result_grp_slot == slot_reg[die]);
      assign join_hit = held && join_valid && (join_die == die) && (join_slot == slot_reg[die]);
      assign close_hit = held && grp_close_valid && (close_die == die) &&
          (grp_close_slot == slot_reg[die]);
      assign arrive_hit = held && arrive_valid && (arrive_die_reg == die) &&
          (arrive_slot_reg == slot_reg[die]);
      assign status_done_hit = held && status_done_valid && (status_die == die);
      assign status_end_hit = held && status_end_valid && (status_die == die);
      assign sweep_hit = held && sweep_fire && (sweep_die == die);
      assign release_hit = (apply_hit && decide_release) || (status_done_hit && final_reg[die]);
      assign phase = die_target[die][PLACE_W+:PHASE_W];
      assign place_now = die_target[die][PLACE_W-1:0];

      always @(posedge clk) begin
        if (!rst_n) begin
          own_reg[die]    <= 1'b0;
          loaded_reg[die] <= 1'b0;
          end_reg[die]    <= 1'b0;
          final_reg[die]  <= 1'b0;
        end else begin
          if (take_hit) begin
            own_reg[die]    <= 1'b1;
            loaded_reg[die] <= 1'b0;
            end_reg[die]    <= 1'b0;
            final_reg[die]  <= 1'b0;
          end
          if (load_hit) begin
            loaded_reg[die] <= 1'b1;
          end
          if ((load_hit && take_drain) || (apply_hit && apply_taint) || status_end_hit ||
              sweep_hit) begin
            end_reg[die] <= 1'b1;
          end
          if (apply_hit && apply_dout) begin
            final_reg[die] <= now_last;
          end
          if (release_hit) begin
            own_reg[die]    <= 1'b0;
            loaded_reg[die] <= 1'b0;
            end_reg[die]    <= 1'b0;
            final_reg[die]  <= 1'b0;
          end
        end
      end

      // The first end of a group step sets its result.
      always @(posedge clk) begin
        if (take_hit) begin
          slot_reg[die] <= take_slot;
        end
        if (!end_reg[die]) begin
          if (load_hit && take_drain) begin
            end_result_reg[die] <= RRM_STEP_OP_TIMEOUT;
          end else if (sweep_hit) begin
            end_result_reg[die] <= RRM_STEP_OP_TIMEOUT;
          end else if (status_end_hit) begin
            end_result_reg[die] <= status_end_result;
          end else if (apply_hit && apply_taint) begin
            end_result_reg[die] <= RRM_STEP_TAINTED;
          end
        end
        if (apply_hit && apply_dout) begin
          out_place_reg[die] <= now_place;
        end
      end

      // Member flags
      // A take starts from the slot's members merged with this cycle's
      // events, and the decision of the take applies on top.
      wire [MEMBERS-1:0] base_seen;
      wire [MEMBERS-1:0] base_live;
      wire [MEMBERS-1:0] base_checked;
      wire [MEMBERS-1:0] base_pending;
      wire [MEMBERS-1:0] base_read_sent;
      wire [MEMBERS-1:0] base_dout_sent;
      wire [MEMBERS-1:0] base_ended;
      wire [MEMBERS-1:0] base_issued;
      wire [MEMBERS-1:0] done_bit;

      assign base_seen = load_hit ? merge_seen : seen_reg[die];
      assign base_live = load_hit ? merge_live : live_reg[die];
      assign base_checked = load_hit ? merge_checked : checked_reg[die];
      assign base_pending = load_hit ? merge_pending : pending_reg[die];
      assign base_read_sent = load_hit ? {MEMBERS{1'b0}} : read_sent_reg[die];
      assign base_dout_sent = load_hit ? {MEMBERS{1'b0}} : dout_sent_reg[die];
      assign base_ended = load_hit ? merge_ended : ended_reg[die];
      assign base_issued = load_hit ? {MEMBERS{1'b0}} : issued_reg[die];
      assign done_bit = {{(MEMBERS - 1) {1'b0}}, 1'b1} << out_place_reg[die];

      always @(posedge clk) begin
        closed_reg[die] <= load_hit ? merge_closed : (closed_reg[die] || close_hit);
        seen_reg[die] <= base_seen | (seen_hit ? seen_bit : {MEMBERS{1'b0}});
        pending_reg[die] <= (base_pending | (seen_hit ? seen_bit : {MEMBERS{1'b0}})) &
            ~(arrive_hit ? arrive_bit : {MEMBERS{1'b0}});
        checked_reg[die] <= base_checked |
            ((arrive_hit && arrive_ok) ? arrive_bit : {MEMBERS{1'b0}}) |
            ((apply_hit && apply_checked) ? place_bit : {MEMBERS{1'b0}});
        live_reg[die] <= base_live | ((join_hit && join_live) ? join_bit : {MEMBERS{1'b0}});
        read_sent_reg[die] <= base_read_sent |
            ((apply_hit && apply_read) ? place_bit : {MEMBERS{1'b0}});
        dout_sent_reg[die] <= base_dout_sent |
            ((apply_hit && apply_dout) ? place_bit : {MEMBERS{1'b0}});
        issued_reg[die] <= base_issued | ((apply_hit && decide_op) ? place_bit : {MEMBERS{1'b0}});
        ended_reg[die] <= base_ended | ((join_hit && !join_live) ? join_bit : {MEMBERS{1'b0}}) |
            ((apply_hit && apply_ended) ? place_bit : {MEMBERS{1'b0}}) |
            (status_done_hit ? done_bit : {MEMBERS{1'b0}});
      end

      integer member;
      always @(posedge clk) begin
        for (member = 0; member < MEMBERS; member = member + 1) begin
          if (load_hit) begin
            ctx_reg[die][member] <= (merge_join_hit && (join_place == member[PLACE_W-1:0])) ? join_ctx :
                load_ctx[member*RRM_CTX_W+:RRM_CTX_W];
          end else if (join_hit && (join_place == member[PLACE_W-1:0])) begin
            ctx_reg[die][member] <= join_ctx;
          end
        end
      end

      // PICKER VIEW
      assign group_own[die] = own_reg[die];
      assign group_work[die] = held && (phase != PHASE_WAIT);
      assign group_first[die] = (phase == PHASE_CHECK) ||
          ((phase == PHASE_READ) && !(|(live_reg[die] & read_sent_reg[die])));
      assign group_dout[die] = (phase == PHASE_DATA_OUT);
      assign group_final[die] = final_reg[die];
      assign group_ctx[die*RRM_CTX_W+:RRM_CTX_W] = ctx_reg[die][place_now];
      assign group_place[die*PLACE_W+:PLACE_W] = place_now;
    end
  endgenerate

  // END NOTICES TO THE SLOTS
  // A group step that ends early stops taking members at once. The slot is
  // done when the die is released.
  assign end_begin_valid[0] = (load_valid && take_drain) || (issue_apply && apply_taint);
  assign end_begin_slot[0+:RRM_GRP_W] = issue_take ? issue_slot : slot_padded[issue_die];
  assign end_begin_valid[1] = status_end_valid && own_padded[status_die] &&
      loaded_padded[status_die];
  assign end_begin_slot[RRM_GRP_W+:RRM_GRP_W] = slot_padded[status_die];
  assign end_begin_valid[2] = sweep_fire && own_padded[sweep_die] && loaded_padded[sweep_die];
  assign end_begin_slot[2*RRM_GRP_W+:RRM_GRP_W] = slot_padded[sweep_die];
  assign end_done_valid[0] = issue_apply && decide_release;
  assign end_done_slot[0+:RRM_GRP_W] = issue_take ? issue_slot : slot_padded[issue_die];
  assign end_done_valid[1] = status_done_valid && own_padded[status_die] &&
      loaded_padded[status_die] && final_padded[status_die];
  assign end_done_slot[RRM_GRP_W+:RRM_GRP_W] = slot_padded[status_die];

endmodule
