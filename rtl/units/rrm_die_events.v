// Removal stage and step event queue of the die scheduler.
`include "rrm_widths.vh"

module rrm_die_events #(
    parameter integer DIE_COUNT = 128,
    parameter integer CTX_TOTAL = 272,
    parameter integer DIE_IDX_W = (DIE_COUNT > 1) ? $clog2(DIE_COUNT) : 1
) (
    input wire clk,
    input wire rst_n,

    // REMOVAL REQUESTS
    input  wire                  rm_valid,
    output wire                  rm_ready,
    input  wire [`RRM_CTX_W-1:0] rm_ctx,
    input  wire [`RRM_GEN_W-1:0] rm_gen,

    // REMOVAL STAGE
    output wire                  stage_valid,
    output wire [`RRM_CTX_W-1:0] stage_ctx,
    output wire [`RRM_GEN_W-1:0] stage_gen,
    output wire [ DIE_IDX_W-1:0] stage_die,
    output wire [ DIE_COUNT-1:0] rm_block,
    output wire                  pend_set_valid,
    output wire                  unlink_valid,

    // QUEUE LOOKUPS
    output wire [ `RRM_CTX_W-1:0] accept_ctx,
    input  wire [  DIE_IDX_W-1:0] accept_die,
    input  wire                   look_queued,
    input  wire [  DIE_IDX_W-1:0] look_die,
    input  wire [ `RRM_GEN_W-1:0] look_gen,
    input  wire [`RRM_STEP_W-1:0] look_step,
    input  wire [  DIE_COUNT-1:0] pop_busy,

    // OWNER OF THE STAGE'S DIE AND THE ISSUE STAGE
    input wire                  look_own,
    input wire                  look_own_restore,
    input wire                  look_own_group,
    input wire [`RRM_CTX_W-1:0] look_own_ctx,
    input wire                  issue_valid,
    input wire                  issue_restore,
    input wire                  issue_group,
    input wire [`RRM_CTX_W-1:0] issue_ctx,

    // GROUP MEMBERS AND GROUP NODES
    input  wire                  look_member,
    input  wire                  look_held,
    output wire                  remove_valid,
    input  wire                  unlink_want,
    input  wire [`RRM_GRP_W-1:0] unlink_slot,
    input  wire [ DIE_IDX_W-1:0] unlink_die,
    output wire                  unlink_accept,
    output wire                  unlink_done,
    output wire [`RRM_GRP_W-1:0] unlink_done_slot,

    // STEPS DROPPED AT THE ENQUEUE SLOT
    input  wire                   drop_valid,
    output wire                   drop_ready,
    input  wire [ `RRM_CTX_W-1:0] drop_ctx,
    input  wire [ `RRM_GEN_W-1:0] drop_gen,
    input  wire [`RRM_STEP_W-1:0] drop_step,

    // DIE AND ISSUE EVENTS
    output wire                        ev_room,
    input  wire                        die_ev_valid,
    input  wire [      `RRM_CTX_W-1:0] die_ev_ctx,
    input  wire [      `RRM_GEN_W-1:0] die_ev_gen,
    input  wire [     `RRM_STEP_W-1:0] die_ev_step,
    input  wire [`RRM_USEC_PORT_W-1:0] die_ev_deadline,
    input  wire                        die_ev_data_out,
    input  wire                        die_ev_issued,
    input  wire [ `RRM_STEP_RES_W-1:0] die_ev_result,
    input  wire                        issue_ev_valid,
    output wire                        issue_ev_grant,
    input  wire [      `RRM_CTX_W-1:0] issue_ev_ctx,
    input  wire [      `RRM_GEN_W-1:0] issue_ev_gen,
    input  wire [     `RRM_STEP_W-1:0] issue_ev_step,
    input  wire [`RRM_USEC_PORT_W-1:0] issue_ev_deadline,
    input  wire                        issue_ev_data_out,
    input  wire                        issue_ev_issued,
    input  wire [ `RRM_STEP_RES_W-1:0] issue_ev_result,

    // A STEP EVENT ENDS A MEMBER'S MEMBERSHIP
    output wire                  ev_clear_valid,
    output wire [`RRM_CTX_W-1:0] ev_clear_ctx,

    // STEP EVENTS
    output wire                        sev_valid,
    input  wire                        sev_ready,
    output wire [      `RRM_CTX_W-1:0] sev_ctx,
    output wire [      `RRM_GEN_W-1:0] sev_gen,
    output wire [     `RRM_STEP_W-1:0] sev_step,
    output wire [ `RRM_STEP_RES_W-1:0] sev_result,
    output wire                        sev_issued,
    output wire                        sev_data_out,
    output wire [`RRM_USEC_PORT_W-1:0] sev_deadline
);

  `include "rrm_defs.vh"

  localparam [RRM_CTX_W-1:0] FIRST_NODE = CTX_TOTAL[RRM_CTX_W-1:0];

  // STEP EVENT WORD
  localparam integer EV_RESULT_LSB = 0;
  localparam integer EV_ISSUED_BIT = EV_RESULT_LSB + RRM_STEP_RES_W;
  localparam integer EV_DATA_OUT_BIT = EV_ISSUED_BIT + 1;
  localparam integer EV_DEADLINE_LSB = EV_DATA_OUT_BIT + 1;
  localparam integer EV_STEP_LSB = EV_DEADLINE_LSB + RRM_USEC_PORT_W;
  localparam integer EV_GEN_LSB = EV_STEP_LSB + RRM_STEP_W;
  localparam integer EV_CTX_LSB = EV_GEN_LSB + RRM_GEN_W;
  localparam integer EV_W = EV_CTX_LSB + RRM_CTX_W;
  localparam integer EV_DEPTH = 2 * CTX_TOTAL;
  localparam integer EV_LEVEL_W = $clog2(EV_DEPTH + 1);

  reg                   rm_stage_valid_reg;
  reg                   rm_stage_unlink_reg;
  reg  [ RRM_CTX_W-1:0] rm_stage_ctx_reg;
  reg  [ RRM_GEN_W-1:0] rm_stage_gen_reg;
  reg  [ DIE_IDX_W-1:0] rm_stage_die_reg;
  reg  [ DIE_COUNT-1:0] rm_block_reg;
  reg                   rm_held_valid_reg;
  reg  [ RRM_CTX_W-1:0] rm_held_ctx_reg;
  reg  [ RRM_GEN_W-1:0] rm_held_gen_reg;
  wire                  rm_load;
  wire [ RRM_CTX_W-1:0] rm_load_ctx;
  wire [ RRM_GEN_W-1:0] rm_load_gen;
  wire                  rm_stage_valid_next;
  wire [ DIE_IDX_W-1:0] rm_stage_die_next;
  wire                  rm_stage_free;
  wire                  rm_stage_done;
  wire                  rm_found;
  wire                  rm_moved;
  wire                  rm_answer;
  wire                  rm_removed;
  wire                  rm_member_free;
  wire                  rm_ev_valid;
  wire                  rm_ev_grant;
  reg                   drop_ev_valid_reg;
  reg  [ RRM_CTX_W-1:0] drop_ev_ctx_reg;
  reg  [ RRM_GEN_W-1:0] drop_ev_gen_reg;
  reg  [RRM_STEP_W-1:0] drop_ev_step_reg;
  wire                  drop_ev_grant;
  wire                  ev_push;
  wire                  ev_in_ready;
  wire [      EV_W-1:0] ev_in_data;

  assign stage_valid = rm_stage_valid_reg;
  assign stage_ctx = rm_stage_ctx_reg;
  assign stage_gen = rm_stage_gen_reg;
  assign stage_die = rm_stage_die_reg;
  assign rm_block = rm_block_reg;
  assign unlink_valid = rm_stage_done && rm_found;
  assign remove_valid = rm_stage_done && rm_member_free;
  assign unlink_done = rm_stage_done && rm_stage_unlink_reg && rm_found;
  // Group nodes are numbered after the contexts.
  assign unlink_done_slot = rm_stage_ctx_reg[RRM_GRP_W-1:0] - FIRST_NODE[RRM_GRP_W-1:0];
  assign drop_ready = !drop_ev_valid_reg;
  assign ev_room = ev_in_ready;
  assign ev_clear_valid = ev_push && (ev_in_data[EV_RESULT_LSB+:RRM_STEP_RES_W] != RRM_STEP_NOT_QUEUED);
  assign ev_clear_ctx = ev_in_data[EV_CTX_LSB+:RRM_CTX_W];

  // REMOVAL HOLDING REGISTER
  // rm_ready is driven by a flop, because a ready from the stage's lookups is
  // too deep for the output port. A removal that the stage cannot take at once
  // waits here and enters in the first cycle the stage is free of unlinks, so
  // the stage takes every removal in the same cycle as without the register.
  // The queue looks up the die of the removal that enters.
  assign rm_ready = !rm_held_valid_reg;
  assign rm_load = rm_stage_free && !unlink_want && (rm_held_valid_reg || rm_valid);
  assign rm_load_ctx = rm_held_valid_reg ? rm_held_ctx_reg : rm_ctx;
  assign rm_load_gen = rm_held_valid_reg ? rm_held_gen_reg : rm_gen;
  assign accept_ctx = rm_load_ctx;

  always @(posedge clk) begin
    if (!rst_n) begin
      rm_held_valid_reg <= 1'b0;
    end else begin
      rm_held_valid_reg <= (rm_held_valid_reg || rm_valid) && !rm_load;
    end
  end

  always @(posedge clk) begin
    if (rm_valid && rm_ready) begin
      rm_held_ctx_reg <= rm_ctx;
      rm_held_gen_reg <= rm_gen;
    end
  end

  // REMOVAL STAGE
  // NOT_QUEUED is answered only while the job holds its die or is in the issue
  // stage. A job found nowhere has its step still on the way, or already ended,
  // so the removal is left pending at the enqueue slot and answered when the
  // step arrives. A job enqueued in the cycle its removal was accepted may sit
  // on another die than the one blocked, and the stage then retries on that die.
  // A stage whose die was picked in the cycle of the accept waits one cycle for
  // the queue head to move, because an unlink must not meet that move.
  // A member of a group is removed while its group waits in the queue, and
  // stays in the group step once the group has taken its die. The stage also
  // unlinks the node of a closed group whose members have all left, ahead of
  // removals, and answers nothing for it.
  wire rm_queued;
  wire rm_member;
  wire rm_owner;
  wire rm_in_issue;
  wire rm_hold;

  assign rm_stage_free = !rm_stage_valid_reg || rm_stage_done;
  assign unlink_accept = rm_stage_free && unlink_want;
  assign rm_queued = look_queued && (rm_stage_unlink_reg || (look_gen == rm_stage_gen_reg));
  assign rm_member = !rm_stage_unlink_reg && look_member && (look_gen == rm_stage_gen_reg);
  assign rm_found = rm_queued && (look_die == rm_stage_die_reg);
  assign rm_moved = (rm_queued || rm_member) && (look_die != rm_stage_die_reg);
  assign rm_member_free = rm_member && !look_held && !rm_moved;
  assign rm_owner = look_own && !look_own_restore && !look_own_group &&
      (look_own_ctx == rm_stage_ctx_reg);
  assign rm_in_issue = issue_valid && !issue_restore && !issue_group &&
      (issue_ctx == rm_stage_ctx_reg);
  assign rm_removed = rm_found || rm_member_free;
  assign rm_answer = !rm_stage_unlink_reg &&
      (rm_removed || (!rm_moved && (rm_owner || rm_in_issue || (rm_member && look_held))));
  assign rm_hold = |(pop_busy & rm_block_reg);
  assign rm_ev_valid = rm_stage_valid_reg && !rm_hold && rm_answer;
  assign rm_stage_done = rm_stage_valid_reg && !rm_hold &&
      (rm_stage_unlink_reg || (rm_answer ? rm_ev_grant : !rm_moved));
  assign pend_set_valid = rm_stage_valid_reg && !rm_hold && !rm_stage_unlink_reg && !rm_answer &&
      !rm_moved;

  assign rm_stage_valid_next = rm_stage_free ?
      (rm_held_valid_reg || rm_valid || unlink_want) : rm_stage_valid_reg;
  assign rm_stage_die_next = unlink_accept ? unlink_die : rm_load ? accept_die :
      (rm_stage_valid_reg && !rm_hold && rm_moved) ? look_die : rm_stage_die_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rm_stage_valid_reg <= 1'b0;
    end else begin
      rm_stage_valid_reg <= rm_stage_valid_next;
    end
  end

  always @(posedge clk) begin
    if (unlink_accept || rm_load) begin
      rm_stage_unlink_reg <= unlink_accept;
      rm_stage_ctx_reg <= unlink_accept ?
          FIRST_NODE + {{(RRM_CTX_W - RRM_GRP_W) {1'b0}}, unlink_slot} : rm_load_ctx;
      rm_stage_gen_reg <= unlink_accept ? {RRM_GEN_W{1'b0}} : rm_load_gen;
    end
    rm_stage_die_reg <= rm_stage_die_next;
  end

  // Answer for a step dropped at the enqueue slot
  always @(posedge clk) begin
    if (!rst_n) begin
      drop_ev_valid_reg <= 1'b0;
    end else if (drop_valid) begin
      drop_ev_valid_reg <= 1'b1;
    end else if (drop_ev_grant) begin
      drop_ev_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (drop_valid) begin
      drop_ev_ctx_reg  <= drop_ctx;
      drop_ev_gen_reg  <= drop_gen;
      drop_ev_step_reg <= drop_step;
    end
  end

  // The die of the removal stage is blocked at the picker. The block is decoded
  // from the next state of the stage and registered, so the picker reads one
  // flop per die instead of a compare on the wide die register.
  genvar die;
  generate
    for (die = 0; die < DIE_COUNT; die = die + 1) begin : g_rm_block
      always @(posedge clk) begin
        if (!rst_n) begin
          rm_block_reg[die] <= 1'b0;
        end else begin
          rm_block_reg[die] <= rm_stage_valid_next && (rm_stage_die_next == die);
        end
      end
    end
  endgenerate

  // STEP EVENTS
  // Die events come first, then the issue stage, dropped steps and removal answers.

  wire [      EV_W-1:0] die_ev_data;
  wire [      EV_W-1:0] issue_ev_data;
  wire [      EV_W-1:0] drop_ev_data;
  wire [      EV_W-1:0] rm_ev_data;
  wire [      EV_W-1:0] ev_out_data;
  wire [EV_LEVEL_W-1:0] ev_level;

  assign die_ev_data = {
    die_ev_ctx,
    die_ev_gen,
    die_ev_step,
    die_ev_deadline,
    die_ev_data_out,
    die_ev_issued,
    die_ev_result
  };
  assign issue_ev_data = {
    issue_ev_ctx,
    issue_ev_gen,
    issue_ev_step,
    issue_ev_deadline,
    issue_ev_data_out,
    issue_ev_issued,
    issue_ev_result
  };
  assign drop_ev_data = {
    drop_ev_ctx_reg,
    drop_ev_gen_reg,
    drop_ev_step_reg,
    {RRM_USEC_PORT_W{1'b0}},
    2'b00,
    RRM_STEP_REMOVED
  };
  assign rm_ev_data = {
    rm_stage_ctx_reg,
    rm_stage_gen_reg,
    look_step,
    {RRM_USEC_PORT_W{1'b0}},
    2'b00,
    rm_removed ? RRM_STEP_REMOVED : RRM_STEP_NOT_QUEUED
  };

  assign issue_ev_grant = ev_in_ready && !die_ev_valid;
  assign drop_ev_grant = issue_ev_grant && !issue_ev_valid;
  assign rm_ev_grant = drop_ev_grant && !drop_ev_valid_reg;
  assign ev_push = die_ev_valid || (issue_ev_valid && issue_ev_grant) ||
      (drop_ev_valid_reg && drop_ev_grant) || (rm_ev_valid && rm_ev_grant);
  assign ev_in_data = die_ev_valid ? die_ev_data : issue_ev_valid ? issue_ev_data :
      drop_ev_valid_reg ? drop_ev_data : rm_ev_data;

  rrm_fifo #(
      .WIDTH(EV_W),
      .DEPTH(EV_DEPTH)
  ) u_event_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ev_push),
      .in_ready (ev_in_ready),
      .in_data  (ev_in_data),
      .out_valid(sev_valid),
      .out_ready(sev_ready),
      .out_data (ev_out_data),
      .level    (ev_level)
  );

  assign sev_ctx = ev_out_data[EV_CTX_LSB+:RRM_CTX_W];
  assign sev_gen = ev_out_data[EV_GEN_LSB+:RRM_GEN_W];
  assign sev_step = ev_out_data[EV_STEP_LSB+:RRM_STEP_W];
  assign sev_result = ev_out_data[EV_RESULT_LSB+:RRM_STEP_RES_W];
  assign sev_issued = ev_out_data[EV_ISSUED_BIT];
  assign sev_data_out = ev_out_data[EV_DATA_OUT_BIT];
  assign sev_deadline = ev_out_data[EV_DEADLINE_LSB+:RRM_USEC_PORT_W];

endmodule
