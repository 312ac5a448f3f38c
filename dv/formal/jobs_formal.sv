// Formal harness for rrm_jobs: a context is allocated only while free and completes once.
`include "rrm_widths.vh"

module jobs_formal #(
    parameter integer DIE_COUNT = 4,
    parameter integer CTX_COUNT = 4,
    parameter integer XOR_EN = 0
) (
    input wire                         clk,
    input wire                         reset_pulse,
    input wire [       `RRM_CTX_W-1:0] track_pick,
    input wire                         s_req_tvalid,
    input wire [       `RRM_REQ_W-1:0] s_req_tdata,
    input wire                         s_req_tlast,
    input wire                         m_cpl_tready,
    input wire                         cache_ready,
    input wire                         first_room,
    input wire                         tev_ready,
    input wire                         arm_valid,
    input wire [       `RRM_CTX_W-1:0] arm_ctx,
    input wire [      `RRM_STEP_W-1:0] arm_step,
    input wire                         arm_on,
    input wire                         arm_drain,
    input wire [ `RRM_USEC_PORT_W-1:0] arm_deadline,
    input wire                         abt_ready,
    input wire                         cmp_valid,
    input wire [       `RRM_CTX_W-1:0] cmp_ctx,
    input wire [       `RRM_GEN_W-1:0] cmp_gen,
    input wire [`RRM_CPL_STATUS_W-1:0] cmp_status,
    input wire [  `RRM_CPL_PASS_W-1:0] cmp_pass,
    input wire [`RRM_CPL_METHOD_W-1:0] cmp_method,
    input wire                         cmp_hit,
    input wire                         cmp_clamp,
    input wire                         cmp_untrusted,
    input wire [ `RRM_CPL_READS_W-1:0] cmp_reads,
    input wire [      `RRM_STEP_W-1:0] cmp_step,
    input wire                         cmp_update,
    input wire [      `RRM_LEVELS-1:0] cmp_upd_levels,
    input wire [`RRM_HC_OFFSETS_W-1:0] cmp_upd_offsets,
    input wire [    `RRM_BLKGEN_W-1:0] cmp_upd_blkgen,
    input wire                         upd_ready,
    input wire [  `RRM_ZONE_REG_W-1:0] cfg_zone0,
    input wire [  `RRM_ZONE_REG_W-1:0] cfg_zone1,
    input wire [  `RRM_ZONE_REG_W-1:0] cfg_zone2,
    input wire [  `RRM_ZONE_REG_W-1:0] cfg_wl_last,
    input wire                         cfg_interp_enable,
    input wire                         cfg_interp_edge,
    input wire [      `RRM_CONF_W-1:0] cfg_interp_min_conf,
    input wire                         cfg_temp_enable,
    input wire [      `RRM_TEMP_W-1:0] cfg_temp_ref,
    input wire [DIE_COUNT*`RRM_TEMP_W-1:0] cfg_die_temp,
    input wire [    `RRM_BUDGET_W-1:0] cfg_time_budget,
    input wire                         active_bank,
    input wire [      `RRM_USEC_W-1:0] usec_now,
    input wire [`RRM_DEC_DEADLINE_W-1:0] cfg_drain_span,
    input wire                         mreq_valid,
    input wire [       `RRM_CTX_W-1:0] mreq_ctx,
    input wire [       `RRM_REQ_W-1:0] mreq_data,
    input wire                         xcpl_ready
);

  `include "rrm_defs.vh"

  localparam integer CTX_TOTAL = CTX_COUNT + ((XOR_EN != 0) ? RRM_MEMBER_CTX : 0);
  localparam integer WAIT_LIMIT = CTX_TOTAL + 4;

  // RESET AT START, THEN AT WILL
  reg  started_reg = 1'b0;
  wire rst_n = started_reg && !reset_pulse;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // OUTPUTS
  wire                  s_req_tready;
  wire                  m_cpl_tvalid;
  wire [`RRM_CPL_W-1:0] m_cpl_tdata;
  wire                  desc_wr_valid;
  wire [`RRM_CTX_W-1:0] desc_wr_ctx;
  wire [`RRM_DSC_W-1:0] desc_wr_data;
  wire                  lookup_valid;
  wire [`RRM_CTX_W-1:0] lookup_ctx;
  wire [`RRM_GEN_W-1:0] lookup_gen;
  wire [`RRM_ZONE_W-1:0] lookup_zone;
  wire                  lookup_nbr_valid;
  wire                  lookup_extrap;
  wire [`RRM_ZONE_W-1:0] lookup_nbr_zone;
  wire [`RRM_INTERP_T_W-1:0] lookup_weight;
  wire                  upd_valid;
  wire                  xcpl_valid;
  wire [`RRM_CTX_W-1:0] xcpl_ctx;
  wire                  mreq_ready;
  wire                  cnt_dup_tag;
  wire                  cnt_bad_req;

  // The proofs run in die-wide mode and return no group slot, so the packet logic stays in its
  // reset state. Packets and slots are checked in simulation.
  rrm_jobs #(
      .DIE_COUNT(DIE_COUNT),
      .CTX_COUNT(CTX_COUNT),
      .XOR_EN   (XOR_EN)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_req_tvalid   (s_req_tvalid),
      .s_req_tready   (s_req_tready),
      .s_req_tdata    (s_req_tdata),
      .s_req_tlast    (s_req_tlast),
      .m_cpl_tvalid   (m_cpl_tvalid),
      .m_cpl_tready   (m_cpl_tready),
      .m_cpl_tdata    (m_cpl_tdata),
      .cache_ready    (cache_ready),
      .first_room     (first_room),
      .desc_wr_valid  (desc_wr_valid),
      .desc_wr_ctx    (desc_wr_ctx),
      .desc_wr_data   (desc_wr_data),
      .lookup_valid   (lookup_valid),
      .lookup_ctx     (lookup_ctx),
      .lookup_gen     (lookup_gen),
      .lookup_die     (),
      .lookup_block   (),
      .lookup_zone    (lookup_zone),
      .lookup_pt      (),
      .lookup_host    (),
      .lookup_cwmask  (),
      .lookup_nbr_valid(lookup_nbr_valid),
      .lookup_extrap  (lookup_extrap),
      .lookup_nbr_zone(lookup_nbr_zone),
      .lookup_weight  (lookup_weight),
      .lookup_min_conf(),
      .lookup_bank    (),
      .lookup_temp_delta(),
      .lookup_grp     (),
      .lookup_grp_slot(),
      .lookup_grp_place(),
      .grp_free_valid (1'b0),
      .grp_free_slot  ({`RRM_GRP_W{1'b0}}),
      .grp_close_valid(),
      .grp_close_slot (),
      .plane_busy_jobs(),
      .bind_valid     (),
      .bind_bank      (),
      .release_valid  (),
      .release_bank   (),
      .tev_valid      (),
      .tev_ready      (tev_ready),
      .tev_ctx        (),
      .tev_gen        (),
      .tev_kind       (),
      .tev_step       (),
      .arm_valid      (arm_valid),
      .arm_ctx        (arm_ctx),
      .arm_step       (arm_step),
      .arm_on         (arm_on),
      .arm_drain      (arm_drain),
      .arm_deadline   (arm_deadline),
      .abt_valid      (),
      .abt_ready      (abt_ready),
      .abt_ctx        (),
      .abt_gen        (),
      .cmp_valid      (cmp_valid),
      .cmp_ctx        (cmp_ctx),
      .cmp_gen        (cmp_gen),
      .cmp_status     (cmp_status),
      .cmp_pass       (cmp_pass),
      .cmp_method     (cmp_method),
      .cmp_hit        (cmp_hit),
      .cmp_clamp      (cmp_clamp),
      .cmp_untrusted  (cmp_untrusted),
      .cmp_reads      (cmp_reads),
      .cmp_step       (cmp_step),
      .cmp_update     (cmp_update),
      .cmp_upd_levels (cmp_upd_levels),
      .cmp_upd_offsets(cmp_upd_offsets),
      .cmp_upd_blkgen (cmp_upd_blkgen),
      .upd_valid      (upd_valid),
      .upd_ready      (upd_ready),
      .upd_die        (),
      .upd_block      (),
      .upd_zone       (),
      .upd_pt         (),
      .upd_levels     (),
      .upd_offsets    (),
      .upd_blkgen     (),
      .cfg_zone0      (cfg_zone0),
      .cfg_zone1      (cfg_zone1),
      .cfg_zone2      (cfg_zone2),
      .cfg_wl_last    (cfg_wl_last),
      .cfg_interp_enable(cfg_interp_enable),
      .cfg_interp_edge(cfg_interp_edge),
      .cfg_interp_min_conf(cfg_interp_min_conf),
      .cfg_temp_enable(cfg_temp_enable),
      .cfg_temp_ref   (cfg_temp_ref),
      .cfg_die_temp   (cfg_die_temp),
      .cfg_time_budget(cfg_time_budget),
      .active_bank    (active_bank),
      .usec_now       (usec_now),
      .cfg_drain_span (cfg_drain_span),
      .cfg_plane_independent(1'b0),
      .cfg_plane_gap  ({`RRM_PLANE_GAP_W{1'b0}}),
      .cnt_requests   (),
      .cnt_completions(),
      .cnt_dup_tag    (cnt_dup_tag),
      .cnt_bad_req    (cnt_bad_req),
      .cnt_plane_single(),
      .mreq_valid     (mreq_valid),
      .mreq_ready     (mreq_ready),
      .mreq_ctx       (mreq_ctx),
      .mreq_data      (mreq_data),
      .xcpl_valid     (xcpl_valid),
      .xcpl_ready     (xcpl_ready),
      .xcpl_ctx       (xcpl_ctx),
      .xcpl_gen       (),
      .xcpl_status    (),
      .xcpl_pass      ()
  );

  // CONTEXT MODEL FROM THE PORTS
  // A context is live from its descriptor broadcast to its completion handshake, and
  // completed from the policy's completion to the same handshake.
  wire    [RRM_CTX_W-1:0] cpl_ctx = {1'b0, m_cpl_tdata[RRM_CPL_TAG_LSB+:RRM_TAG_W]};
  wire                    cpl_take = m_cpl_tvalid && m_cpl_tready;
  wire                    xcpl_take = xcpl_valid && xcpl_ready;
  wire                    out_take = cpl_take || xcpl_take;
  wire    [RRM_CTX_W-1:0] out_ctx = cpl_take ? cpl_ctx : xcpl_ctx;

  reg     [CTX_TOTAL-1:0] live_reg;
  reg     [CTX_TOTAL-1:0] done_reg;
  reg     [RRM_GEN_W-1:0] gen_reg                                                   [0:CTX_TOTAL-1];

  integer                 index;
  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= {CTX_TOTAL{1'b0}};
      done_reg <= {CTX_TOTAL{1'b0}};
    end else begin
      for (index = 0; index < CTX_TOTAL; index = index + 1) begin
        if (out_take && out_ctx == index) begin
          live_reg[index] <= 1'b0;
          done_reg[index] <= 1'b0;
        end
        if (desc_wr_valid && desc_wr_ctx == index) begin
          live_reg[index] <= 1'b1;
          gen_reg[index]  <= lookup_gen;
        end
        if (cmp_valid && cmp_ctx == index) begin
          done_reg[index] <= 1'b1;
        end
      end
    end
  end

  wire cmp_known = (cmp_ctx < CTX_TOTAL) && live_reg[cmp_ctx] && !done_reg[cmp_ctx] &&
      (gen_reg[cmp_ctx] == cmp_gen);

  // POLICY RULES
  // The policy completes a live context of the current generation, once. The job
  // checker asserts this of the policy in simulation.
  always @* begin
    if (rst_n && started_reg && cmp_valid) assume (cmp_known);
  end

  // HOST TAG RANGE
  // A host request whose tag has no context is judged in the cycle after its handshake.
  wire [RRM_CTX_W-1:0] req_tag = {1'b0, s_req_tdata[RRM_REQ_TAG_LSB+:RRM_TAG_W]};
  wire                 host_take = s_req_tvalid && s_req_tready;
  reg                  tag_over_reg;

  always @(posedge clk) begin
    tag_over_reg <= rst_n && host_take && (req_tag >= CTX_COUNT);
  end

  // TRACKED CONTEXT
  // Counts the cycles in which the host and the cache are both ready while the tracked
  // context waits with its completion in the queue.
  reg [RRM_CTX_W-1:0] track_ctx_reg;
  reg [          7:0] wait_reg;

  always @(posedge clk) begin
    track_ctx_reg <= started_reg ? track_ctx_reg : track_pick;
  end

  wire track_waiting = (track_ctx_reg < CTX_TOTAL) && done_reg[track_ctx_reg];

  always @(posedge clk) begin
    if (!rst_n || !track_waiting) begin
      wait_reg <= 8'd0;
    end else if (m_cpl_tready && upd_ready && xcpl_ready && wait_reg != 8'hFF) begin
      wait_reg <= wait_reg + 8'd1;
    end
  end

  // PROPERTIES
  always @* begin
    if (rst_n && started_reg) begin
      a_alloc_free : assert (!desc_wr_valid || (desc_wr_ctx < CTX_TOTAL && !live_reg[desc_wr_ctx]));
      a_cpl_once : assert (!cpl_take || (cpl_ctx < CTX_COUNT && done_reg[cpl_ctx]));
      a_xcpl_once :
      assert (!xcpl_take || (xcpl_ctx >= CTX_COUNT && xcpl_ctx < CTX_TOTAL && done_reg[xcpl_ctx]));
      a_cpl_delivered : assert (wait_reg <= WAIT_LIMIT);
      a_tag_over_refused :
      assert (!tag_over_reg || (cnt_bad_req && !cnt_dup_tag && !desc_wr_valid));
      a_nbr_with_lookup : assert (!lookup_nbr_valid || lookup_valid);
      a_nbr_adjacent :
      assert (!lookup_nbr_valid ||
              ((lookup_zone != 2'd3) && (lookup_nbr_zone == lookup_zone + 2'd1)) ||
              ((lookup_zone != 2'd0) && (lookup_nbr_zone == lookup_zone - 2'd1)));
      a_weight_needs_nbr : assert (lookup_nbr_valid || (lookup_weight == 0));
      a_extrap_needs_nbr : assert (!lookup_extrap || lookup_nbr_valid);
    end
  end

  // REACHABILITY
  reg [1:0] member_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      member_done_reg <= 2'd0;
    end else if (xcpl_take && member_done_reg != 2'd3) begin
      member_done_reg <= member_done_reg + 2'd1;
    end
  end

  always @* begin
    if (rst_n && started_reg) begin
      c_host_completion : cover (cpl_take);
      c_three_members : cover (xcpl_take && member_done_reg == 2'd2);
    end
  end

endmodule
