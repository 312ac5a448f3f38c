// Group channels between intake, the cache and the scheduler, the plane mode and the plane of each op.
`include "rrm_widths.vh"

module rrm_top_group_checker (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        lookup_valid,
    input wire                        lookup_grp,
    input wire [      `RRM_GRP_W-1:0] lookup_grp_slot,
    input wire [`RRM_GRP_PLACE_W-1:0] lookup_grp_place,
    input wire                        result_valid,
    input wire                        result_grp,
    input wire [      `RRM_GRP_W-1:0] result_grp_slot,
    input wire [`RRM_GRP_PLACE_W-1:0] result_grp_place,
    input wire                        grp_close_valid,
    input wire [      `RRM_GRP_W-1:0] grp_close_slot,
    input wire                        grp_free_valid,
    input wire [      `RRM_GRP_W-1:0] grp_free_slot,
    input wire                        cfg_plane_independent,
    input wire [`RRM_PLANE_GAP_W-1:0] cfg_plane_gap,
    input wire                        plane_busy_jobs,
    input wire                        plane_busy_sched,
    input wire                        desc_wr_valid,
    input wire [      `RRM_CTX_W-1:0] desc_wr_ctx,
    input wire [      `RRM_DSC_W-1:0] desc_wr_data,
    input wire                        m_op_tvalid,
    input wire                        m_op_tready,
    input wire [      `RRM_OPU_W-1:0] m_op_tuser,
    input wire                        m_op_tlast,
    input wire                        plane_cfg_write,
    input wire                        read_taken_only
);

  `include "rrm_defs.vh"

  localparam integer SLOTS = RRM_GRP_SLOTS;
  localparam integer INDEX_SPAN = 1 << RRM_CTX_W;

  // SLOT MIRROR
  // A slot opens with the lookup of its first member, closes with its close and is free again
  // after the scheduler returns it.
  reg [SLOTS-1:0] open_reg;
  reg [SLOTS-1:0] closed_reg;
  reg [RRM_PLANE_W-1:0] plane_reg[0:INDEX_SPAN-1];
  reg first_beat_reg;

  wire opening = lookup_valid && lookup_grp && (lookup_grp_place == {RRM_GRP_PLACE_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg       <= {SLOTS{1'b0}};
      closed_reg     <= {SLOTS{1'b0}};
      first_beat_reg <= 1'b1;
    end else begin
      if (grp_free_valid) begin
        open_reg[grp_free_slot]   <= 1'b0;
        closed_reg[grp_free_slot] <= 1'b0;
      end
      if (grp_close_valid) begin
        closed_reg[grp_close_slot] <= 1'b1;
      end
      if (opening) begin
        open_reg[lookup_grp_slot] <= 1'b1;
      end
      if (m_op_tvalid && m_op_tready) begin
        first_beat_reg <= m_op_tlast;
      end
    end
  end

  always @(posedge clk) begin
    if (desc_wr_valid) begin
      plane_reg[desc_wr_ctx] <= desc_wr_data[RRM_DSC_PLANE_LSB+:RRM_PLANE_W];
    end
  end

  // GROUP CHANNELS
  a_result_keeps_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n, 2) && result_valid |-> (result_grp == $past(
      lookup_grp, 2
  )) && (!result_grp || ((result_grp_slot == $past(
      lookup_grp_slot, 2
  )) && (result_grp_place == $past(
      lookup_grp_place, 2
  )))));

  a_open_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) opening |-> !open_reg[lookup_grp_slot]);

  a_member_of_open_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid && lookup_grp && !opening |->
      open_reg[lookup_grp_slot] && !closed_reg[lookup_grp_slot]);

  // A member's result reaches the scheduler no later than the close of its group.
  a_result_not_after_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && result_grp |-> !closed_reg[result_grp_slot]);

  a_close_open_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_close_valid |-> open_reg[grp_close_slot] && !closed_reg[grp_close_slot]);

  a_free_closed_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_free_valid |-> open_reg[grp_free_slot] &&
                         (closed_reg[grp_free_slot] ||
                          (grp_close_valid && (grp_close_slot == grp_free_slot))));

  // PLANE MODE
  a_plane_mode_changes_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && ($changed(cfg_plane_independent) || $changed(cfg_plane_gap)) |->
      $past(!plane_busy_jobs && !plane_busy_sched));

  // A read in the access cycle alone refuses the write.
  plane_cfg_refused_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      plane_cfg_write && plane_busy_jobs && !plane_busy_sched && read_taken_only);

  a_no_group_die_wide :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cfg_plane_independent |-> !(lookup_valid && lookup_grp));

  // PLANE OF EACH OP
  // A job's op names the plane of the job's request.
  wire [RRM_CTX_W-1:0] op_ctx = m_op_tuser[RRM_OPU_CTX_LSB+:RRM_CTX_W];

  a_op_plane_of_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_op_tvalid && first_beat_reg && (op_ctx != RRM_CTX_NONE) |->
      m_op_tuser[RRM_OPU_PLANE_LSB+:RRM_PLANE_W] == plane_reg[op_ctx]);

  a_die_wide_restore_plane :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_op_tvalid && !cfg_plane_independent && (op_ctx == RRM_CTX_NONE) |->
      m_op_tuser[RRM_OPU_PLANE_LSB+:RRM_PLANE_W] == {RRM_PLANE_W{1'b0}});

endmodule

bind rrm_top rrm_top_group_checker u_rrm_top_group_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .lookup_valid         (lookup_valid),
    .lookup_grp           (lookup_grp),
    .lookup_grp_slot      (lookup_grp_slot),
    .lookup_grp_place     (lookup_grp_place),
    .result_valid         (result_valid),
    .result_grp           (result_grp),
    .result_grp_slot      (result_grp_slot),
    .result_grp_place     (result_grp_place),
    .grp_close_valid      (grp_close_valid),
    .grp_close_slot       (grp_close_slot),
    .grp_free_valid       (grp_free_valid),
    .grp_free_slot        (grp_free_slot),
    .cfg_plane_independent(cfg_plane_independent),
    .cfg_plane_gap        (cfg_plane_gap),
    .plane_busy_jobs      (plane_busy_jobs),
    .plane_busy_sched     (plane_busy_sched),
    .desc_wr_valid        (desc_wr_valid),
    .desc_wr_ctx          (desc_wr_ctx),
    .desc_wr_data         (desc_wr_data),
    .m_op_tvalid          (m_op_tvalid),
    .m_op_tready          (m_op_tready),
    .m_op_tuser           (m_op_tuser),
    .m_op_tlast           (m_op_tlast),
    .plane_cfg_write      (u_regs.wr_access && (u_regs.s_apb_paddr == RRM_REG_PLANE_CFG)),
    .read_taken_only      (u_jobs.u_intake.take && u_jobs.u_intake.is_read &&
                           u_jobs.u_intake.req_in_range && !u_jobs.u_intake.slots_held &&
                           !(|u_jobs.live_vector) && !u_jobs.u_intake.desc_valid_reg)
);
