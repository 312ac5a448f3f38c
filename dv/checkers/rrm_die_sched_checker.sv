// Op ordering, tracker and handshake checks for the die scheduler.
`include "rrm_widths.vh"

module rrm_die_sched_checker #(
    parameter integer DIE_COUNT = 128,
    parameter integer DIE_IDX_W = 7
) (
    input wire clk,
    input wire rst_n,

    input wire                        opq_valid,
    input wire                        opq_ready,
    input wire [      `RRM_CTX_W-1:0] opq_ctx,
    input wire [      `RRM_GEN_W-1:0] opq_gen,
    input wire [      `RRM_SEQ_W-1:0] opq_seq,
    input wire [  `RRM_OP_TYPE_W-1:0] opq_type,
    input wire [      `RRM_DIE_W-1:0] opq_die,
    input wire [       `RRM_PT_W-1:0] opq_pt,
    input wire                        opq_bank,
    input wire [     `RRM_STEP_W-1:0] opq_step,
    input wire [  `RRM_OFFSETS_W-1:0] opq_offsets,
    input wire [   `RRM_CW_COUNT-1:0] opq_mask,
    input wire [   `RRM_CW_COUNT-1:0] opq_syn_mask,
    input wire                        opq_soft,
    input wire [     `RRM_SLOT_W-1:0] opq_slot,
    input wire [  `RRM_SLOTGEN_W-1:0] opq_slot_gen,
    input wire [    `RRM_SENSE_W-1:0] opq_sense,
    input wire [`RRM_USEC_PORT_W-1:0] opq_deadline,

    input wire                        sev_valid,
    input wire                        sev_ready,
    input wire [      `RRM_CTX_W-1:0] sev_ctx,
    input wire [      `RRM_GEN_W-1:0] sev_gen,
    input wire [     `RRM_STEP_W-1:0] sev_step,
    input wire [ `RRM_STEP_RES_W-1:0] sev_result,
    input wire                        sev_issued,
    input wire                        sev_data_out,
    input wire [`RRM_USEC_PORT_W-1:0] sev_deadline,

    input wire s_opst_tready,

    input wire                             issue_valid,
    input wire                             issue_op_fire,
    input wire [            DIE_IDX_W-1:0] issue_die,
    input wire [            DIE_COUNT-1:0] wait_state,
    input wire [            DIE_COUNT-1:0] own_state,
    input wire [            DIE_COUNT-1:0] out_of_service,
    input wire [            DIE_COUNT-1:0] taint_state,
    input wire                             pick_fire,
    input wire [            DIE_COUNT-1:0] grant,
    input wire [            DIE_COUNT-1:0] eligible,
    input wire                             use_first,
    input wire                             room_one,
    input wire                             room_two,
    input wire [            DIE_COUNT-1:0] two_beat,
    input wire [            DIE_COUNT-1:0] track_ok_hit,
    input wire [            DIE_COUNT-1:0] track_error_hit,
    input wire                             fb_push,
    input wire                             fb_in_ready,
    input wire                             ev_push,
    input wire                             ev_in_ready,
    input wire [`RRM_LEVELS*`RRM_PT_W-1:0] level_pt_map
);

  `include "rrm_defs.vh"

  // TRACKER VIEW OF THE REQUESTED DIE
  wire [RRM_LEVELS-1:0] level_known;
  wire [RRM_LEVELS-1:0] level_equal;
  wire [RRM_LEVELS-1:0] level_used;
  wire [ DIE_IDX_W-1:0] opq_die_index;

  assign opq_die_index = opq_die[DIE_IDX_W-1:0];

  genvar level;
  generate
    for (level = 0; level < RRM_LEVELS; level = level + 1) begin : g_level
      assign level_known[level] = u_track.g_level[level].known_reg[opq_die_index];
      assign level_equal[level] = (u_track.g_level[level].value_reg[opq_die_index] ==
                                   opq_offsets[level*RRM_OFS_W+:RRM_OFS_W]);
      assign level_used[level] = (level_pt_map[level*RRM_PT_W+:RRM_PT_W] == opq_pt);
    end
  endgenerate

  wire opq_first_cycle;
  wire opq_access;

  assign opq_access = (opq_type == RRM_OP_READ) || (opq_type == RRM_OP_SENSE);

  reg opq_held_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      opq_held_reg <= 1'b0;
    end else begin
      opq_held_reg <= opq_valid && !opq_ready;
    end
  end
  assign opq_first_cycle = opq_valid && !opq_held_reg;

  // TRACKER INVARIANT
  a_access_levels_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      opq_first_cycle && opq_access |-> &(~level_used | (level_known & level_equal)));

  // A held access may only lose its levels to a die-invalidate, which taints the step.
  a_held_access_tainted :
  assert property (@(posedge clk) disable iff (!rst_n)
      opq_valid && opq_access && !(&(~level_used | (level_known & level_equal)))
      |-> taint_state[opq_die_index]);

  // ONE OP PER DIE
  a_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) issue_op_fire |-> !wait_state[issue_die]);

  // The tracker leaves the op timeout clear out of its compare, which relies on this.
  a_issue_not_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> !wait_state[issue_die]);

  a_outstanding_owned :
  assert property (@(posedge clk) disable iff (!rst_n) (wait_state & ~own_state) == '0);

  a_no_op_out_of_service :
  assert property (@(posedge clk) disable iff (!rst_n)
      opq_valid |-> !out_of_service[opq_die_index]);

  a_request_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) opq_valid |-> wait_state[opq_die_index]);

  a_die_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) opq_valid |-> ({1'b0, opq_die} < DIE_COUNT));

  a_restore_identity :
  assert property (@(posedge clk) disable iff (!rst_n)
      opq_valid && (opq_type == RRM_OP_RESTORE) |-> (opq_ctx == RRM_CTX_NONE) && (opq_offsets == '0));

  // PICKER
  a_grant_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) pick_fire |-> $onehot(grant));

  a_grant_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) pick_fire |-> (grant & ~eligible) == '0);

  // A pick other than a first op fits its beats under the drain limit.
  a_other_pick_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_fire && !use_first |-> room_two || (room_one && ((grant & two_beat) == '0)));

  // STATUS INTAKE
  a_status_one_die :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(track_ok_hit | track_error_hit));

  // Only a die that waits for its op takes a status into the tracker.
  a_status_die_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((track_ok_hit | track_error_hit) & ~wait_state) == '0);

  // BUFFERS NEVER OVERFLOW
  a_first_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) fb_push |-> fb_in_ready);

  a_event_room :
  assert property (@(posedge clk) disable iff (!rst_n) ev_push |-> ev_in_ready);

  // HANDSHAKES
  a_opq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      opq_valid && !opq_ready |=> opq_valid &&
      $stable(
      {opq_ctx, opq_gen, opq_seq, opq_type, opq_die, opq_pt, opq_bank, opq_step}
  ) && $stable(
      {opq_offsets, opq_mask, opq_syn_mask, opq_soft, opq_slot, opq_slot_gen, opq_sense}
  ) && $stable(
      opq_deadline
  ));

  a_sev_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sev_valid && !sev_ready |=> sev_valid &&
      $stable(
      {sev_ctx, sev_gen, sev_step, sev_result, sev_issued, sev_data_out, sev_deadline}
  ));

  // STEP EVENT FLAGS
  // A DATA_OUT is an op of its step, and a removal answer or a dropped step had none.
  a_data_out_issued :
  assert property (@(posedge clk) disable iff (!rst_n) sev_valid && sev_data_out |-> sev_issued);

  a_removal_no_ops :
  assert property (@(posedge clk) disable iff (!rst_n)
      sev_valid && ((sev_result == RRM_STEP_REMOVED) || (sev_result == RRM_STEP_NOT_QUEUED))
      |-> !sev_issued);

  a_done_after_data_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      sev_valid && (sev_result == RRM_STEP_DONE) |-> sev_data_out);

  a_status_ready :
  assert property (@(posedge clk) rst_n |-> s_opst_tready);

endmodule

bind rrm_die_sched rrm_die_sched_checker #(
    .DIE_COUNT(DIE_COUNT),
    .DIE_IDX_W(DIE_IDX_W)
) u_rrm_die_sched_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .opq_valid      (opq_valid),
    .opq_ready      (opq_ready),
    .opq_ctx        (opq_ctx),
    .opq_gen        (opq_gen),
    .opq_seq        (opq_seq),
    .opq_type       (opq_type),
    .opq_die        (opq_die),
    .opq_pt         (opq_pt),
    .opq_bank       (opq_bank),
    .opq_step       (opq_step),
    .opq_offsets    (opq_offsets),
    .opq_mask       (opq_mask),
    .opq_syn_mask   (opq_syn_mask),
    .opq_soft       (opq_soft),
    .opq_slot       (opq_slot),
    .opq_slot_gen   (opq_slot_gen),
    .opq_sense      (opq_sense),
    .opq_deadline   (opq_deadline),
    .sev_valid      (sev_valid),
    .sev_ready      (sev_ready),
    .sev_ctx        (sev_ctx),
    .sev_gen        (sev_gen),
    .sev_step       (sev_step),
    .sev_result     (sev_result),
    .sev_issued     (sev_issued),
    .sev_data_out   (sev_data_out),
    .sev_deadline   (sev_deadline),
    .s_opst_tready  (s_opst_tready),
    .issue_valid    (issue_valid),
    .issue_op_fire  (issue_op_fire),
    .issue_die      (issue_die),
    .wait_state     (wait_state),
    .own_state      (own_state),
    .out_of_service (out_of_service),
    .taint_state    (taint_state),
    .pick_fire      (pick_fire),
    .grant          (u_pick.grant),
    .eligible       (u_pick.eligible),
    .use_first      (u_pick.use_first),
    .room_one       (u_pick.room_one),
    .room_two       (u_pick.room_two),
    .two_beat       (u_pick.two_beat),
    .track_ok_hit   (track_ok_hit),
    .track_error_hit(track_error_hit),
    .fb_push        (u_enqueue.fb_push),
    .fb_in_ready    (u_enqueue.fb_in_ready),
    .ev_push        (ev_push),
    .ev_in_ready    (ev_in_ready),
    .level_pt_map   (u_pick.level_pt[opq_bank])
);
