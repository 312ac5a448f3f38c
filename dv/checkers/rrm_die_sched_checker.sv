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
    input wire [    `RRM_PLANE_W-1:0] opq_plane,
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

    input wire                         desc_wr_valid,
    input wire [       `RRM_CTX_W-1:0] desc_wr_ctx,
    input wire                         result_valid,
    input wire [       `RRM_CTX_W-1:0] result_ctx,
    input wire                         result_hit,
    input wire                         first_valid,
    input wire [       `RRM_CTX_W-1:0] first_ctx,
    input wire [   `RRM_OFFSETS_W-1:0] first_offsets,
    input wire                         enq_valid,
    input wire                         enq_first,
    input wire [       `RRM_CTX_W-1:0] enq_ctx,
    input wire                         rm_valid,
    input wire                         rm_ready,
    input wire [       `RRM_CTX_W-1:0] rm_ctx,
    input wire                         s_opst_tvalid,
    input wire [      `RRM_OPST_W-1:0] s_opst_tdata,
    input wire                         op_sent_valid,
    input wire [       `RRM_DIE_W-1:0] op_sent_die,
    input wire                         die_cmd_valid,
    input wire [       `RRM_DIE_W-1:0] die_cmd_die,
    input wire [   `RRM_DIE_CMD_W-1:0] die_cmd_op,
    input wire                         tbl_wr_valid,
    input wire                         tbl_wr_bank,
    input wire [  `RRM_APB_ADDR_W-1:0] tbl_wr_addr,
    input wire [  `RRM_APB_DATA_W-1:0] tbl_wr_data,
    input wire [`RRM_OP_TIMEOUT_W-1:0] cfg_op_timeout,
    input wire                         cfg_plane_independent,
    input wire [      `RRM_USEC_W-1:0] usec_now,
    input wire                         cnt_op_timeout,

    input wire                             issue_valid,
    input wire                             issue_op_fire,
    input wire                             issue_is_job,
    input wire [           `RRM_CTX_W-1:0] issue_ctx,
    input wire [       `RRM_OFFSETS_W-1:0] issue_offsets,
    input wire [            DIE_IDX_W-1:0] issue_die,
    input wire [            DIE_COUNT-1:0] wait_state,
    input wire [            DIE_COUNT-1:0] own_state,
    input wire [            DIE_COUNT-1:0] out_of_service,
    input wire [            DIE_COUNT-1:0] taint_state,    input wire [            DIE_COUNT-1:0] group_own,
    input wire                             issue_take,
    input wire                             take_member_live,
    input wire                             sweep_fire,
    input wire [            DIE_IDX_W-1:0] sweep_die,
    input wire                             pick_fire,
    input wire [            DIE_COUNT-1:0] grant,
    input wire [            DIE_COUNT-1:0] eligible,
    input wire                             use_first,
    input wire                             room_one,
    input wire                             room_two,
    input wire [            DIE_COUNT-1:0] two_beat,
    input wire [            DIE_COUNT-1:0] eligible_first,
    input wire [            DIE_COUNT-1:0] fresh_state,
    input wire [            DIE_COUNT-1:0] queue_any,
    input wire [            DIE_IDX_W-1:0] enq_die,
    input wire                             enq_member,
    input wire [            DIE_COUNT-1:0] track_ok_hit,
    input wire [            DIE_COUNT-1:0] track_error_hit,
    input wire                             fb_push,
    input wire                             fb_in_ready,
    input wire                             ev_push,
    input wire                             ev_in_ready,
    input wire                             rm_held_valid,
    input wire                             rm_load,
    input wire [`RRM_LEVELS*`RRM_PT_W-1:0] level_pt_map
);

  `include "rrm_defs.vh"

  // TRACKER VIEW OF THE REQUESTED DIE AND PLANE
  wire [               RRM_LEVELS-1:0] level_known;
  wire [               RRM_LEVELS-1:0] level_equal;
  wire [               RRM_LEVELS-1:0] level_used;
  wire [                DIE_IDX_W-1:0] opq_die_index;
  wire [DIE_IDX_W+RRM_PLANE_W-1:0] opq_entry;

  assign opq_die_index = opq_die[DIE_IDX_W-1:0];
  assign opq_entry = {opq_die_index, opq_plane};

  genvar level;
  generate
    for (level = 0; level < RRM_LEVELS; level = level + 1) begin : g_level
      assign level_known[level] = u_track.g_level[level].known_reg[opq_entry];
      assign level_equal[level] = (u_track.g_level[level].value_reg[opq_entry] ==
                                   opq_offsets[level*RRM_OFS_W+:RRM_OFS_W]);
      assign level_used[level] = (level_pt_map[level*RRM_PT_W+:RRM_PT_W] == opq_pt);
    end
  endgenerate

  wire opq_first_cycle;
  wire opq_access;

  assign opq_access = (opq_type == RRM_OP_READ) || (opq_type == RRM_OP_SENSE) ||
      (opq_type == RRM_OP_PLANE_READ);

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

  // REMOVAL HOLDING REGISTER
  // Removals taken at the port and removals entering the stage are counted
  // apart. The register is full exactly while one taken removal has not yet
  // entered, and it is empty when reset ends.
  wire rm_take = rm_valid && rm_ready;
  reg [31:0] rm_taken_count_reg;
  reg [31:0] rm_loaded_count_reg;
  wire [31:0] rm_waiting = rm_taken_count_reg - rm_loaded_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rm_taken_count_reg  <= 32'd0;
      rm_loaded_count_reg <= 32'd0;
    end else begin
      rm_taken_count_reg  <= rm_taken_count_reg + {31'd0, rm_take};
      rm_loaded_count_reg <= rm_loaded_count_reg + {31'd0, rm_load};
    end
  end

  a_removal_held_when_taken :
  assert property (@(posedge clk) disable iff (!rst_n) rm_held_valid == (rm_waiting == 32'd1));

  a_removal_loaded_when_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      rm_load |-> (rm_waiting == 32'd1) || rm_take);

  a_removal_ready_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> rm_ready);

  // ONE OP PER DIE
  a_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) issue_op_fire |-> !wait_state[issue_die]);

  // The tracker leaves the op timeout clear out of its compare, which relies on this.
  a_issue_not_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) issue_op_fire |-> !wait_state[issue_die]);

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

  // FIRST-READ OFFSETS
  // The cache gives every result's first read in the next cycle, with its
  // context. A first step in the issue stage compares the offsets that its
  // context's first read wrote, and that first read must already have come.
  localparam integer CTX_SPAN = 1 << RRM_CTX_W;

  reg                     result_last_reg;
  reg [    RRM_CTX_W-1:0] result_ctx_last_reg;
  reg [     CTX_SPAN-1:0] first_step_reg;
  reg [     CTX_SPAN-1:0] first_written_reg;
  reg [RRM_OFFSETS_W-1:0] first_shadow_reg    [0:CTX_SPAN-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      result_last_reg   <= 1'b0;
      first_step_reg    <= {CTX_SPAN{1'b0}};
      first_written_reg <= {CTX_SPAN{1'b0}};
    end else begin
      result_last_reg <= result_valid;
      if (result_valid) begin
        first_written_reg[result_ctx] <= 1'b0;
      end
      if (first_valid) begin
        first_written_reg[first_ctx] <= 1'b1;
      end
      if (enq_valid) begin
        first_step_reg[enq_ctx] <= enq_first;
      end
    end
    result_ctx_last_reg <= result_ctx;
    if (first_valid) begin
      first_shadow_reg[first_ctx] <= first_offsets;
    end
  end

  a_first_after_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      (first_valid == result_last_reg) && (!first_valid || (first_ctx == result_ctx_last_reg)));  // A take reads the member that linked its group, which may have left and
  // whose context may already be another job's. The take then uses nothing it read.
  a_first_offsets_at_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_is_job && first_step_reg[issue_ctx] && !(issue_take && !take_member_live) |->
      first_written_reg[issue_ctx] && (issue_offsets == first_shadow_reg[issue_ctx]));

  // PICKER
  a_grant_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) pick_fire |-> $onehot(grant));

  a_grant_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) pick_fire |-> (grant & ~eligible) == '0);

  // A pick other than a first op fits its beats under the drain limit.
  a_other_pick_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_fire && !use_first |-> room_two || (room_one && ((grant & two_beat) == '0)));

  // FIRST STEPS, HITS AHEAD OF MISSES
  // Each die is stamped with the cycle of the first step that made it eligible,
  // which is any first step but one that finds another still waiting on its idle
  // die, and ranks as a hit from the lookup result of that step. A step that joins
  // a waiting one makes the die a hit when it is one, unless it is a group member,
  // and a member that joins a group holding its die changes nothing. A first-op
  // pick never takes a miss while a hit waits, and never passes over an older
  // eligible first step of its own kind, unless the picked one has itself waited
  // out the window, past which the oldest of a kind go round robin. Reset leaves
  // every die past the window.
  localparam integer ARRIVAL_WINDOW = (1 << `RRM_ARRIVAL_W) - 1;

  reg     [         31:0] now_reg;
  reg     [         31:0] arrival_stamp_reg[0:DIE_COUNT-1];
  reg     [DIE_COUNT-1:0] die_hit_reg;
  reg     [ CTX_SPAN-1:0] ctx_hit_reg;
  reg     [         31:0] granted_stamp;
  wire                    granted_hit;
  wire                    enq_join;
  wire                    enq_hit;
  wire    [DIE_COUNT-1:0] passed_over;
  wire    [DIE_COUNT-1:0] older_miss;
  integer                 stamp_die;

  assign enq_join = fresh_state[enq_die] && queue_any[enq_die];

  // A result can be taken in its own cycle, before its flag is stored.
  assign enq_hit = (result_valid && (result_ctx == enq_ctx)) ? result_hit : ctx_hit_reg[enq_ctx];

  always @(posedge clk) begin
    if (result_valid) begin
      ctx_hit_reg[result_ctx] <= result_hit;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg <= ARRIVAL_WINDOW + 1;
      die_hit_reg <= {DIE_COUNT{1'b0}};
      for (stamp_die = 0; stamp_die < DIE_COUNT; stamp_die = stamp_die + 1) begin
        arrival_stamp_reg[stamp_die] <= 32'd0;
      end
    end else begin
      now_reg <= now_reg + 1;
      if (enq_first && !enq_join) begin
        arrival_stamp_reg[enq_die] <= now_reg;
      end
      if (enq_first && !enq_join && !group_own[enq_die]) begin
        die_hit_reg[enq_die] <= enq_hit;
      end
      if (enq_first && enq_join && enq_hit && !enq_member) begin
        die_hit_reg[enq_die] <= 1'b1;
      end
    end
  end

  always @(*) begin
    granted_stamp = 32'd0;
    for (stamp_die = 0; stamp_die < DIE_COUNT; stamp_die = stamp_die + 1) begin
      if (grant[stamp_die]) begin
        granted_stamp = granted_stamp | arrival_stamp_reg[stamp_die];
      end
    end
  end

  assign granted_hit = |(grant & die_hit_reg);

  genvar order_die;
  generate
    for (order_die = 0; order_die < DIE_COUNT; order_die = order_die + 1) begin : g_order
      assign passed_over[order_die] = eligible_first[order_die] && !grant[order_die] &&
          (die_hit_reg[order_die] == granted_hit) &&
          (arrival_stamp_reg[order_die] < granted_stamp);
      assign older_miss[order_die] = eligible_first[order_die] && !die_hit_reg[order_die] &&
          (arrival_stamp_reg[order_die] < granted_stamp);
    end
  endgenerate

  a_first_hit_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_fire && use_first && !granted_hit |-> (eligible_first & die_hit_reg) == '0);

  a_first_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_fire && use_first && (now_reg - granted_stamp <= ARRIVAL_WINDOW) |-> passed_over == '0);

  first_hit_before_older_miss :
  cover property (@(posedge clk) disable iff (!rst_n)
      pick_fire && use_first && granted_hit && (older_miss != '0));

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
      {opq_ctx, opq_gen, opq_seq, opq_type, opq_die, opq_plane, opq_pt, opq_bank, opq_step}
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

  // DIE MODEL FROM THE PORTS
  // Each die's op as handed over, the levels it holds after the statuses seen, and
  // the job that set or read it. The formal harness of the scheduler keeps the same
  // model for one die and one level.
  localparam integer SWEEP_LIMIT = DIE_COUNT + 2;

  function [7:0] status_check;
    input [31:0] word;
    integer step;
    reg [7:0] crc;
    begin
      crc = 8'd0;
      for (step = 0; step < 32; step = step + 1) begin
        crc = {crc[6:0], 1'b0} ^ ((crc[7] ^ word[(step/8)*8+7-(step%8)]) ? 8'h07 : 8'h00);
      end
      status_check = crc;
    end
  endfunction

  reg [RRM_PT_W-1:0] map_reg[0:1][0:RRM_LEVELS-1];
  reg [DIE_COUNT-1:0] out_valid_reg;
  reg [DIE_COUNT-1:0] out_released_reg;
  reg [RRM_CTX_W-1:0] out_ctx_reg[0:DIE_COUNT-1];
  reg [RRM_GEN_W-1:0] out_gen_reg[0:DIE_COUNT-1];
  reg [RRM_SEQ_W-1:0] out_seq_reg[0:DIE_COUNT-1];
  reg [RRM_OP_TYPE_W-1:0] out_type_reg[0:DIE_COUNT-1];
  reg [RRM_LEVELS-1:0] out_set_reg[0:DIE_COUNT-1];
  reg [RRM_PLANE_W-1:0] out_plane_reg[0:DIE_COUNT-1];
  reg [DIE_COUNT-1:0] out_all_reg;
  reg [RRM_OFFSETS_W-1:0] out_value_reg[0:DIE_COUNT-1];
  reg [RRM_USEC_W-1:0] out_stamp_reg[0:DIE_COUNT-1];
  reg [RRM_LEVELS-1:0] known_reg[0:DIE_COUNT*RRM_PLANES-1];
  reg [RRM_OFFSETS_W-1:0] value_reg[0:DIE_COUNT*RRM_PLANES-1];
  reg [DIE_COUNT-1:0] held_reg;
  reg [DIE_COUNT-1:0] taint_reg;
  reg [RRM_CTX_W-1:0] held_ctx_reg[0:DIE_COUNT-1];
  reg [RRM_GEN_W-1:0] held_gen_reg[0:DIE_COUNT-1];
  reg [511:0] removed_reg;
  reg timeout_seen_reg;
  reg [DIE_COUNT-1:0] told_reg;
  reg [7:0] overdue_reg[0:DIE_COUNT-1];

  wire [31:0] status_word = s_opst_tdata[31:0];
  wire [DIE_IDX_W-1:0] status_die = s_opst_tdata[RRM_OPST_DIE_LSB+:DIE_IDX_W];
  wire [DIE_IDX_W-1:0] command_die = die_cmd_die[DIE_IDX_W-1:0];
  wire [DIE_IDX_W-1:0] sent_die = op_sent_die[DIE_IDX_W-1:0];
  wire status_good = s_opst_tvalid && (s_opst_tdata[RRM_OPST_CHECK_LSB+:8] == status_check(
      status_word
  )) && ({1'b0, s_opst_tdata[RRM_OPST_DIE_LSB+:RRM_DIE_W]} < DIE_COUNT);
  wire                  status_matches = status_good && out_valid_reg[status_die] &&
      (s_opst_tdata[RRM_OPST_CTX_LSB+:RRM_CTX_W] == out_ctx_reg[status_die]) &&
      (s_opst_tdata[RRM_OPST_GEN_LSB+:RRM_GEN_W] == out_gen_reg[status_die]) &&
      (s_opst_tdata[RRM_OPST_SEQ_LSB+:RRM_SEQ_W] == out_seq_reg[status_die]) &&
      (s_opst_tdata[RRM_OPST_TYPE_LSB+:RRM_OP_TYPE_W] == out_type_reg[status_die]);
  wire status_ok = (s_opst_tdata[RRM_OPST_RESULT_LSB+:2] == RRM_OPST_OK);
  wire opq_take = opq_valid && opq_ready;
  wire opq_sets = (opq_type == RRM_OP_SET_OFFSETS) || (opq_type == RRM_OP_RESTORE);
  reg [RRM_LEVELS-1:0] opq_levels;
  reg model_levels_ok;
  integer level_index;
  integer die_index;
  integer plane_index;
  integer entry_index;

  always @* begin
    model_levels_ok = 1'b1;
    for (level_index = 0; level_index < RRM_LEVELS; level_index = level_index + 1) begin
      opq_levels[level_index] = (map_reg[opq_bank][level_index] == opq_pt);
      if (opq_levels[level_index] && !(known_reg[opq_entry][level_index] &&
          (value_reg[opq_entry][level_index*RRM_OFS_W+:RRM_OFS_W] ==
           opq_offsets[level_index*RRM_OFS_W+:RRM_OFS_W]))) begin
        model_levels_ok = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (level_index = 0; level_index < RRM_LEVELS; level_index = level_index + 1) begin
        map_reg[0][level_index] <= {RRM_PT_W{1'b0}};
        map_reg[1][level_index] <= {RRM_PT_W{1'b0}};
      end
    end else if (tbl_wr_valid && (tbl_wr_addr >= RRM_TBL_LEVEL_MAP) &&
                 (tbl_wr_addr < RRM_TBL_LEVEL_MAP + 4 * RRM_LEVELS)) begin
      map_reg[tbl_wr_bank][(tbl_wr_addr-RRM_TBL_LEVEL_MAP)>>2] <= tbl_wr_data[RRM_LMAP_PT_LSB+:RRM_PT_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg    <= {DIE_COUNT{1'b0}};
      out_released_reg <= {DIE_COUNT{1'b0}};
      held_reg         <= {DIE_COUNT{1'b0}};
      taint_reg        <= {DIE_COUNT{1'b0}};
      told_reg         <= {DIE_COUNT{1'b0}};
      timeout_seen_reg <= 1'b0;
      removed_reg      <= 512'd0;
      for (die_index = 0; die_index < DIE_COUNT; die_index = die_index + 1) begin
        overdue_reg[die_index] <= 8'd0;
      end
      for (entry_index = 0; entry_index < DIE_COUNT * RRM_PLANES; entry_index = entry_index + 1) begin
        known_reg[entry_index] <= {RRM_LEVELS{1'b0}};
      end
    end else begin
      if (cnt_op_timeout) begin
        timeout_seen_reg <= 1'b1;
      end

      // status
      if (status_matches) begin
        out_valid_reg[status_die] <= 1'b0;
        for (plane_index = 0; plane_index < RRM_PLANES; plane_index = plane_index + 1) begin
          entry_index = status_die * RRM_PLANES + plane_index;
          if (!status_ok) begin
            known_reg[entry_index] <= {RRM_LEVELS{1'b0}};
          end else if (out_all_reg[status_die] || (out_plane_reg[status_die] == plane_index)) begin
            known_reg[entry_index] <= known_reg[entry_index] | out_set_reg[status_die];
            for (level_index = 0; level_index < RRM_LEVELS; level_index = level_index + 1) begin
              if (out_set_reg[status_die][level_index]) begin
                value_reg[entry_index][level_index*RRM_OFS_W+:RRM_OFS_W] <=
                    out_value_reg[status_die][level_index*RRM_OFS_W+:RRM_OFS_W];
              end
            end
          end
        end
        // A group's next op may be another member's, which the group checker covers.
        held_reg[status_die] <= status_ok && !taint_reg[status_die] && !group_own[status_die] &&
            !removed_reg[out_ctx_reg[status_die]] &&
            !(rm_take && (rm_ctx == out_ctx_reg[status_die])) &&
            (out_type_reg[status_die] != RRM_OP_DATA_OUT) &&
            (out_type_reg[status_die] != RRM_OP_RESTORE);
        held_ctx_reg[status_die] <= out_ctx_reg[status_die];
        held_gen_reg[status_die] <= out_gen_reg[status_die];
      end

      // timer restarts when the last beat goes out
      if (op_sent_valid && ({1'b0, op_sent_die} < DIE_COUNT)) begin
        out_stamp_reg[sent_die] <= usec_now;
      end

      if (rm_take) begin
        removed_reg[rm_ctx] <= 1'b1;
      end
      if (desc_wr_valid) begin
        removed_reg[desc_wr_ctx] <= 1'b0;
      end

      // A removal ends the job's step after its present op. A job may own its die
      // before its first op goes out, so a taint stays until the TAINTED event.
      for (die_index = 0; die_index < DIE_COUNT; die_index = die_index + 1) begin
        if (sev_valid && (sev_result == RRM_STEP_TAINTED) &&
            (sev_ctx == out_ctx_reg[die_index])) begin
          taint_reg[die_index] <= 1'b0;
        end
        if ((rm_take && (rm_ctx == held_ctx_reg[die_index])) ||
            (desc_wr_valid && (desc_wr_ctx == held_ctx_reg[die_index]))) begin
          held_reg[die_index] <= 1'b0;
        end
        if (rm_take && out_valid_reg[die_index] && (rm_ctx == out_ctx_reg[die_index])) begin
          taint_reg[die_index] <= 1'b1;
        end
      end

      // die commands
      if (die_cmd_valid && ({1'b0, die_cmd_die} < DIE_COUNT)) begin
        held_reg[command_die] <= 1'b0;
        if (die_cmd_op == RRM_DIE_CMD_INVALIDATE) begin
          for (plane_index = 0; plane_index < RRM_PLANES; plane_index = plane_index + 1) begin
            known_reg[command_die*RRM_PLANES+plane_index] <= {RRM_LEVELS{1'b0}};
          end
          taint_reg[command_die] <= 1'b1;
        end
        if (die_cmd_op == RRM_DIE_CMD_RELEASE) begin
          out_released_reg[command_die] <= 1'b1;
        end
      end

      // op handed over
      if (opq_take) begin
        out_valid_reg[opq_die_index] <= 1'b1;
        out_released_reg[opq_die_index] <= 1'b0;
        out_ctx_reg[opq_die_index] <= opq_ctx;
        out_gen_reg[opq_die_index] <= opq_gen;
        out_seq_reg[opq_die_index] <= opq_seq;
        out_type_reg[opq_die_index] <= opq_type;
        out_stamp_reg[opq_die_index] <= usec_now;
        out_set_reg[opq_die_index]      <= (opq_type == RRM_OP_RESTORE) ? {RRM_LEVELS{1'b1}} :
            (opq_type == RRM_OP_SET_OFFSETS) ? opq_levels : {RRM_LEVELS{1'b0}};
        out_value_reg[opq_die_index] <= opq_offsets;
        out_plane_reg[opq_die_index] <= opq_plane;
        out_all_reg[opq_die_index] <= !cfg_plane_independent;
        held_reg[opq_die_index] <= 1'b0;
        taint_reg[opq_die_index] <= (die_cmd_valid && (command_die == opq_die_index) &&
            (die_cmd_op == RRM_DIE_CMD_INVALIDATE)) || (rm_take && (rm_ctx == opq_ctx)) ||
            (taint_reg[opq_die_index] && (opq_type != RRM_OP_RESTORE));
        told_reg[opq_die_index] <= 1'b0;
        for (plane_index = 0; plane_index < RRM_PLANES; plane_index = plane_index + 1) begin
          entry_index = opq_die_index * RRM_PLANES + plane_index;
          if (!cfg_plane_independent || (opq_plane == plane_index)) begin
            if (opq_type == RRM_OP_RESTORE) begin
              known_reg[entry_index] <= {RRM_LEVELS{1'b0}};
            end else if (opq_type == RRM_OP_SET_OFFSETS) begin
              known_reg[entry_index] <= known_reg[entry_index] & ~opq_levels;
            end
          end
        end
      end

      // progress
      for (die_index = 0; die_index < DIE_COUNT; die_index = die_index + 1) begin
        if ((opq_take && opq_die_index == die_index) || told_reg[die_index] ||
            !out_valid_reg[die_index] || out_released_reg[die_index]) begin
          overdue_reg[die_index] <= 8'd0;
        end else if ((sev_valid && (sev_result == RRM_STEP_OP_TIMEOUT) &&
                      (sev_ctx == out_ctx_reg[die_index]) && (sev_gen == out_gen_reg[die_index])) ||
                     (group_own[die_index] && sweep_fire && (sweep_die == die_index))) begin
          // A group's members are told one at a time after the sweep ends its step.
          told_reg[die_index] <= 1'b1;
        end else if ((out_ctx_reg[die_index] != RRM_CTX_NONE) && sev_ready && !sev_valid &&
                     ((usec_now - out_stamp_reg[die_index]) >
                      {{(RRM_USEC_W - `RRM_OP_TIMEOUT_W) {1'b0}}, cfg_op_timeout}) &&
                     (overdue_reg[die_index] != 8'hFF)) begin
          overdue_reg[die_index] <= overdue_reg[die_index] + 8'd1;
        end
      end
    end
  end

  // MULTI-PLANE OPERATIONS
  // Each PLANE_READ of a group step is noted with its plane, levels and offsets until
  // the READ that ends the operation. That READ may go out only while every noted plane
  // still holds the offsets of its own member, and nothing but PLANE_READs and the READ
  // comes between. A released group gives up what it noted.
  localparam integer NOTES = RRM_GRP_MEMBERS - 1;

  reg [NOTES-1:0] note_valid_reg[0:DIE_COUNT-1];
  reg [RRM_PLANE_W-1:0] note_plane_reg[0:DIE_COUNT-1][0:NOTES-1];
  reg [RRM_LEVELS-1:0] note_levels_reg[0:DIE_COUNT-1][0:NOTES-1];
  reg [RRM_OFFSETS_W-1:0] note_offsets_reg[0:DIE_COUNT-1][0:NOTES-1];
  reg notes_ok;
  reg notes_plane_free;
  reg [DIE_IDX_W+RRM_PLANE_W-1:0] note_entry;
  integer note_index;

  always @* begin
    notes_ok = 1'b1;
    notes_plane_free = 1'b1;
    for (note_index = 0; note_index < NOTES; note_index = note_index + 1) begin
      if (note_valid_reg[opq_die_index][note_index]) begin
        note_entry = {opq_die_index, note_plane_reg[opq_die_index][note_index]};
        if (note_plane_reg[opq_die_index][note_index] == opq_plane) begin
          notes_plane_free = 1'b0;
        end
        for (level_index = 0; level_index < RRM_LEVELS; level_index = level_index + 1) begin
          if (note_levels_reg[opq_die_index][note_index][level_index] &&
              !(known_reg[note_entry][level_index] &&
                (value_reg[note_entry][level_index*RRM_OFS_W+:RRM_OFS_W] ==
                 note_offsets_reg[opq_die_index][note_index][level_index*RRM_OFS_W+:RRM_OFS_W]))) begin
            notes_ok = 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (die_index = 0; die_index < DIE_COUNT; die_index = die_index + 1) begin
        note_valid_reg[die_index] <= {NOTES{1'b0}};
      end
    end else begin
      for (die_index = 0; die_index < DIE_COUNT; die_index = die_index + 1) begin
        if (!group_own[die_index]) begin
          note_valid_reg[die_index] <= {NOTES{1'b0}};
        end
      end
      if (opq_take && (opq_type == RRM_OP_READ)) begin
        note_valid_reg[opq_die_index] <= {NOTES{1'b0}};
      end
      if (opq_take && (opq_type == RRM_OP_PLANE_READ)) begin
        for (note_index = NOTES - 1; note_index >= 0; note_index = note_index - 1) begin
          if (!note_valid_reg[opq_die_index][note_index] &&
              ((note_index == 0) || note_valid_reg[opq_die_index][note_index-1])) begin
            note_valid_reg[opq_die_index][note_index] <= 1'b1;
            note_plane_reg[opq_die_index][note_index] <= opq_plane;
            note_levels_reg[opq_die_index][note_index] <= opq_levels;
            note_offsets_reg[opq_die_index][note_index] <= opq_offsets;
          end
        end
      end
    end
  end

  a_read_members_hold_offsets :
  assert property (@(posedge clk) disable iff (!rst_n)
      opq_first_cycle && (opq_type == RRM_OP_READ) |-> notes_ok);

  a_nothing_inside_multi_plane :
  assert property (@(posedge clk) disable iff (!rst_n)
      opq_first_cycle && (note_valid_reg[opq_die_index] != '0) |->
      (opq_type == RRM_OP_PLANE_READ) || (opq_type == RRM_OP_READ))
  else $error("die %0d op type %0d ctx %0d inside a multi-plane operation", opq_die_index, opq_type,
              opq_ctx);

  a_planes_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      opq_first_cycle && ((opq_type == RRM_OP_PLANE_READ) || (opq_type == RRM_OP_READ)) |->
      notes_plane_free);

  a_no_fourth_note :
  assert property (@(posedge clk) disable iff (!rst_n)
      opq_first_cycle && (opq_type == RRM_OP_PLANE_READ) |-> !(&note_valid_reg[opq_die_index]));

  reg overdue_ok;
always @* begin
    overdue_ok = 1'b1;
    for (die_index = 0; die_index < DIE_COUNT; die_index = die_index + 1) begin
      if (overdue_reg[die_index] > SWEEP_LIMIT) begin
        overdue_ok = 1'b0;
      end
    end
  end

  a_port_levels :
  assert property (@(posedge clk) disable iff (!rst_n)
      opq_first_cycle && opq_access |-> model_levels_ok);

  a_port_one_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      opq_first_cycle |-> !out_valid_reg[opq_die_index] || out_released_reg[opq_die_index]);

  a_port_owner_keeps_die :
  assert property (@(posedge clk) disable iff (!rst_n)
      opq_first_cycle && held_reg[opq_die_index] && !timeout_seen_reg |->
      (opq_ctx == held_ctx_reg[opq_die_index]) && (opq_gen == held_gen_reg[opq_die_index]) &&
      (opq_type != RRM_OP_RESTORE));

  // Counted only while the policy is ready and no step event waits, so a queue of
  // events cannot hold the sweep back.
  a_port_timeout_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) overdue_ok);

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
    .opq_plane      (opq_plane),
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
    .desc_wr_valid  (desc_wr_valid),
    .desc_wr_ctx    (desc_wr_ctx),
    .result_valid   (result_valid),
    .result_ctx     (result_ctx),
    .result_hit     (result_hit),
    .first_valid    (first_valid),
    .first_ctx      (first_ctx),
    .first_offsets  (first_offsets),
    .enq_valid      (enq_valid),
    .enq_first      (enq_first),
    .enq_ctx        (enq_ctx),
    .rm_valid       (rm_valid),
    .rm_ready       (rm_ready),
    .rm_ctx         (rm_ctx),
    .s_opst_tvalid  (s_opst_tvalid),
    .s_opst_tdata   (s_opst_tdata),
    .op_sent_valid  (op_sent_valid),
    .op_sent_die    (op_sent_die),
    .die_cmd_valid  (die_cmd_valid),
    .die_cmd_die    (die_cmd_die),
    .die_cmd_op     (die_cmd_op),
    .tbl_wr_valid   (tbl_wr_valid),
    .tbl_wr_bank    (tbl_wr_bank),
    .tbl_wr_addr    (tbl_wr_addr),
    .tbl_wr_data    (tbl_wr_data),
    .cfg_op_timeout (cfg_op_timeout),
    .cfg_plane_independent(cfg_plane_independent),
    .usec_now       (usec_now),
    .cnt_op_timeout (cnt_op_timeout),
    .issue_valid    (issue_valid),
    .issue_op_fire  (issue_op_fire),
    .issue_is_job   (issue_is_job),
    .issue_ctx      (issue_ctx),
    .issue_offsets  (issue_offsets),
    .issue_die      (issue_die),
    .wait_state     (wait_state),
    .own_state      (own_state),
    .out_of_service (out_of_service),
    .taint_state    (taint_state),    .group_own      (group_own),
    .issue_take     (issue_take),
    .take_member_live(u_step.merge_live[0]),
    .sweep_fire     (sweep_fire),
    .sweep_die      (sweep_die),
    .pick_fire      (pick_fire),
    .grant          (u_pick.grant),
    .eligible       (u_pick.eligible),
    .use_first      (u_pick.use_first),
    .room_one       (u_pick.room_one),
    .room_two       (u_pick.room_two),
    .two_beat       (u_pick.two_beat),
    .eligible_first (u_pick.eligible_first),
    .fresh_state    (fresh_state),
    .queue_any      (u_pick.queue_any),
    .enq_die        (enq_die),
    .enq_member     (join_valid),
    .track_ok_hit   (track_ok_hit),
    .track_error_hit(track_error_hit),
    .fb_push        (u_enqueue.fb_push),
    .fb_in_ready    (u_enqueue.fb_in_ready),
    .ev_push        (u_events.ev_push),
    .ev_in_ready    (u_events.ev_in_ready),
    .rm_held_valid  (u_events.rm_held_valid_reg),
    .rm_load        (u_events.rm_load),
    .level_pt_map   (u_issue.level_pt[opq_bank])
);

// Group slots, group nodes and the dies that groups hold.
module rrm_grp_checker #(
    parameter integer DIE_COUNT = 128,
    parameter integer GRP_COUNT = 128
) (
    input wire clk,
    input wire rst_n,

    input wire                        result_valid,
    input wire                        result_grp,
    input wire [      `RRM_GRP_W-1:0] result_grp_slot,
    input wire [`RRM_GRP_PLACE_W-1:0] result_grp_place,
    input wire                        grp_close_valid,
    input wire [      `RRM_GRP_W-1:0] grp_close_slot,
    input wire                        grp_free_valid,
    input wire [      `RRM_GRP_W-1:0] grp_free_slot,
    input wire                        link_valid,
    input wire                        link_linked,
    input wire                        opq_valid,
    input wire                        opq_ready,
    input wire [      `RRM_CTX_W-1:0] opq_ctx,
    input wire [  `RRM_OP_TYPE_W-1:0] opq_type,
    input wire [      `RRM_DIE_W-1:0] opq_die,
    input wire [       DIE_COUNT-1:0] group_own,
    input wire                        cnt_plane_ops,
    input wire                        read_multi
);

  `include "rrm_defs.vh"

  localparam integer DIE_IDX_W = (DIE_COUNT > 1) ? $clog2(DIE_COUNT) : 1;
  localparam integer SLOT_SPAN = 1 << `RRM_GRP_W;

  // SLOT LIFETIME AT THE PORTS
  // A slot opens with the result of its first member and comes back once, closed.
  reg [SLOT_SPAN-1:0] open_reg;
  reg [SLOT_SPAN-1:0] closed_reg;
  wire opening = result_valid && result_grp && (result_grp_place == {`RRM_GRP_PLACE_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg   <= {SLOT_SPAN{1'b0}};
      closed_reg <= {SLOT_SPAN{1'b0}};
    end else begin
      if (grp_free_valid) begin
        open_reg[grp_free_slot]   <= 1'b0;
        closed_reg[grp_free_slot] <= 1'b0;
      end
      if (opening) begin
        open_reg[result_grp_slot] <= 1'b1;
      end
      if (grp_close_valid) begin
        closed_reg[grp_close_slot] <= 1'b1;
      end
    end
  end

  a_slot_one_group :
  assert property (@(posedge clk) disable iff (!rst_n) opening |-> !open_reg[result_grp_slot]);

  a_member_of_open_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && result_grp && !opening |->
      open_reg[result_grp_slot] && !closed_reg[result_grp_slot]);

  a_close_open_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_close_valid |-> open_reg[grp_close_slot] && !closed_reg[grp_close_slot]);

  a_free_once_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_free_valid |-> open_reg[grp_free_slot] && closed_reg[grp_free_slot]);

  a_free_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) grp_free_valid |-> (grp_free_slot < GRP_COUNT));

  // DIES HELD BY GROUPS
  // A slot holds at most one die, and its slot is not freed while it does.
  reg                 slot_shared;
  reg                 freed_held;
  reg [SLOT_SPAN-1:0] holding;
  integer die_index;

  always @* begin
    slot_shared = 1'b0;
    freed_held  = 1'b0;
    holding     = {SLOT_SPAN{1'b0}};
    for (die_index = 0; die_index < DIE_COUNT; die_index = die_index + 1) begin
      if (group_own[die_index]) begin
        if (holding[u_step.slot_reg[die_index]]) begin
          slot_shared = 1'b1;
        end
        holding[u_step.slot_reg[die_index]] = 1'b1;
      end
    end
    freed_held = grp_free_valid && holding[grp_free_slot];
  end

  a_slot_one_die :
  assert property (@(posedge clk) disable iff (!rst_n) !slot_shared);

  a_free_not_holding :
  assert property (@(posedge clk) disable iff (!rst_n) !freed_held);

  // A queue node is never linked while it is linked.
  a_node_linked_once :
  assert property (@(posedge clk) disable iff (!rst_n) link_valid |-> !link_linked);

  // An op on a die that a group holds names one of the group's members.
  reg                 opq_held_reg;
  reg                 member_op;
  wire [DIE_IDX_W-1:0] opq_die_index = opq_die[DIE_IDX_W-1:0];
  integer member;

  always @(posedge clk) begin
    if (!rst_n) begin
      opq_held_reg <= 1'b0;
    end else begin
      opq_held_reg <= opq_valid && !opq_ready;
    end
  end

  always @* begin
    member_op = 1'b0;
    for (member = 0; member < RRM_GRP_MEMBERS; member = member + 1) begin
      if (u_step.live_reg[opq_die_index][member] &&
          (u_step.ctx_reg[opq_die_index][member] == opq_ctx)) begin
        member_op = 1'b1;
      end
    end
  end

  a_group_op_of_member :
  assert property (@(posedge clk) disable iff (!rst_n)
      opq_valid && !opq_held_reg && group_own[opq_die_index] |-> member_op);

  a_plane_read_in_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      opq_valid && (opq_type == RRM_OP_PLANE_READ) |-> group_own[opq_die_index]);

  // The multi-plane count follows a READ that ends a multi-plane operation.
  a_plane_ops_count :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_plane_ops |-> $past(read_multi));

endmodule

bind rrm_die_sched rrm_grp_checker #(
    .DIE_COUNT(DIE_COUNT),
    .GRP_COUNT(GRP_COUNT)
) u_rrm_grp_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .result_valid    (result_valid),
    .result_grp      (result_grp),
    .result_grp_slot (result_grp_slot),
    .result_grp_place(result_grp_place),
    .grp_close_valid (grp_close_valid),
    .grp_close_slot  (grp_close_slot),
    .grp_free_valid  (grp_free_valid),
    .grp_free_slot   (grp_free_slot),
    .link_valid      (link_valid),
    .link_linked     (u_queue.queued_reg[link_node] &&
                      !(u_queue.pop_move_reg && (u_queue.pop_move_head == link_node))),
    .opq_valid       (opq_valid),
    .opq_ready       (opq_ready),
    .opq_ctx         (opq_ctx),
    .opq_type        (opq_type),
    .opq_die         (opq_die),
    .group_own       (group_own),
    .cnt_plane_ops   (cnt_plane_ops),
    .read_multi      (issue_op_fire && issue_group && (issue_type == RRM_OP_READ) && group_multi)
);
