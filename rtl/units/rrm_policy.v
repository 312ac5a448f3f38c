// Retry policy engine: event intake, per-job decision pipeline and output queues.
`include "rrm_widths.vh"

module rrm_policy #(
    parameter integer CTX_COUNT = 256,
    parameter integer XOR_EN = 1,
    parameter integer SOFT_EN = 1,
    parameter integer CW_BITS = 36864
) (
    input wire clk,
    input wire rst_n,

    // LOOKUP RESULTS
    input wire                      result_valid,
    input wire [    `RRM_CTX_W-1:0] result_ctx,
    input wire [    `RRM_GEN_W-1:0] result_gen,
    input wire [    `RRM_DIE_W-1:0] result_die,
    input wire                      result_host,
    input wire [     `RRM_PT_W-1:0] result_pt,
    input wire [ `RRM_CW_COUNT-1:0] result_cwmask,
    input wire                      result_hit,
    input wire [`RRM_OFFSETS_W-1:0] result_offsets,
    input wire [   `RRM_CONF_W-1:0] result_conf,
    input wire [ `RRM_BLKGEN_W-1:0] result_blkgen,

    // DESCRIPTOR BROADCAST
    input wire                  desc_wr_valid,
    input wire [`RRM_CTX_W-1:0] desc_wr_ctx,
    input wire [`RRM_DSC_W-1:0] desc_wr_data,

    // STEP ENQUEUE
    output wire                        step_valid,
    input  wire                        step_ready,
    output wire [      `RRM_CTX_W-1:0] step_ctx,
    output wire [      `RRM_GEN_W-1:0] step_gen,
    output wire [     `RRM_STEP_W-1:0] step_num,
    output wire [      `RRM_DIE_W-1:0] step_die,
    output wire                        step_host,
    output wire [       `RRM_PT_W-1:0] step_pt,
    output wire [  `RRM_OFFSETS_W-1:0] step_offsets,
    output wire [   `RRM_CW_COUNT-1:0] step_mask,
    output wire [   `RRM_CW_COUNT-1:0] step_syn_mask,
    output wire                        step_soft,
    output wire [    `RRM_SENSE_W-1:0] step_senses,
    output wire [    `RRM_SLOTS_W-1:0] step_slots,
    output wire [`RRM_SLOT_GENS_W-1:0] step_slot_gens,

    // STEP EVENTS
    input  wire                        sev_valid,
    output wire                        sev_ready,
    input  wire [      `RRM_CTX_W-1:0] sev_ctx,
    input  wire [      `RRM_GEN_W-1:0] sev_gen,
    input  wire [     `RRM_STEP_W-1:0] sev_step,
    input  wire [ `RRM_STEP_RES_W-1:0] sev_result,
    input  wire                        sev_issued,
    input  wire                        sev_data_out,
    input  wire [`RRM_USEC_PORT_W-1:0] sev_deadline,

    // REMOVAL REQUESTS
    output wire                  rm_valid,
    input  wire                  rm_ready,
    output wire [`RRM_CTX_W-1:0] rm_ctx,
    output wire [`RRM_GEN_W-1:0] rm_gen,

    // DECODE EVENTS
    input  wire                     dev_valid,
    output wire                     dev_ready,
    input  wire [   `RRM_CTX_W-1:0] dev_ctx,
    input  wire [   `RRM_GEN_W-1:0] dev_gen,
    input  wire [  `RRM_STEP_W-1:0] dev_step,
    input  wire [`RRM_CW_IDX_W-1:0] dev_cw,
    input  wire [ `RRM_CLASS_W-1:0] dev_class,
    input  wire                     dev_soft,
    input  wire [  `RRM_CORR_W-1:0] dev_corr,
    input  wire [  `RRM_SYND_W-1:0] dev_synd,
    input  wire [  `RRM_ONES_W-1:0] dev_ones,
    input  wire                     dev_synonly,

    // DECODE EXPECTATIONS
    output wire                   exp_valid,
    output wire [ `RRM_CTX_W-1:0] exp_ctx,
    output wire [ `RRM_GEN_W-1:0] exp_gen,
    output wire [`RRM_STEP_W-1:0] exp_step,
    output wire                   exp_open,

    // TIMER EVENTS
    input  wire                   tev_valid,
    output wire                   tev_ready,
    input  wire [ `RRM_CTX_W-1:0] tev_ctx,
    input  wire [ `RRM_GEN_W-1:0] tev_gen,
    input  wire                   tev_kind,
    input  wire [`RRM_STEP_W-1:0] tev_step,

    // DECODE TIMER ARM
    output wire                        arm_valid,
    output wire [      `RRM_CTX_W-1:0] arm_ctx,
    output wire [     `RRM_STEP_W-1:0] arm_step,
    output wire                        arm_on,
    output wire [`RRM_USEC_PORT_W-1:0] arm_deadline,

    // ABORTS
    input  wire                  abt_valid,
    output wire                  abt_ready,
    input  wire [`RRM_CTX_W-1:0] abt_ctx,
    input  wire [`RRM_GEN_W-1:0] abt_gen,

    // COMPLETIONS
    output wire                         cmp_valid,
    output wire [       `RRM_CTX_W-1:0] cmp_ctx,
    output wire [       `RRM_GEN_W-1:0] cmp_gen,
    output wire [`RRM_CPL_STATUS_W-1:0] cmp_status,
    output wire [    `RRM_CW_COUNT-1:0] cmp_pass,
    output wire [`RRM_CPL_METHOD_W-1:0] cmp_method,
    output wire                         cmp_hit,
    output wire                         cmp_clamp,
    output wire                         cmp_untrusted,
    output wire [ `RRM_CPL_READS_W-1:0] cmp_reads,
    output wire [      `RRM_STEP_W-1:0] cmp_step,
    output wire                         cmp_update,
    output wire [      `RRM_LEVELS-1:0] cmp_upd_levels,
    output wire [   `RRM_OFFSETS_W-1:0] cmp_upd_offsets,
    output wire [    `RRM_BLKGEN_W-1:0] cmp_upd_blkgen,

    // TABLE WRITES
    input wire                       tbl_wr_valid,
    input wire                       tbl_wr_bank,
    input wire [`RRM_APB_ADDR_W-1:0] tbl_wr_addr,
    input wire [`RRM_APB_DATA_W-1:0] tbl_wr_data,

    // CONFIGURATION AND COUNTS
    input  wire [`RRM_STEP_W-1:0] cfg_step_budget,
    input  wire                   cfg_valley_enable,
    input  wire                   cfg_refine,
    output wire                   cnt_clamp,
    output wire                   cnt_soft,

    // VALLEY RECORDS
    output wire                        vrec_valid,
    output wire [`RRM_VREC_KIND_W-1:0] vrec_kind,
    output wire [      `RRM_CTX_W-1:0] vrec_ctx,
    output wire [      `RRM_GEN_W-1:0] vrec_gen,
    output wire [     `RRM_STEP_W-1:0] vrec_step,
    output wire [       `RRM_PT_W-1:0] vrec_pt,
    output wire                        vrec_bank,
    output wire                        vrec_table,
    output wire [   `RRM_METRIC_W-1:0] vrec_metric,
    output wire [ `RRM_FAILBITS_W-1:0] vrec_failbits,
    output wire [`RRM_DISPARITY_W-1:0] vrec_disparity,
    output wire [ `RRM_CW_COUNT_W-1:0] vrec_codewords,
    output wire [  `RRM_OFFSETS_W-1:0] vrec_offsets,

    // VALLEY PROPOSALS
    input  wire                         vprop_valid,
    output wire                         vprop_ready,
    input  wire [       `RRM_CTX_W-1:0] vprop_ctx,
    input  wire [       `RRM_GEN_W-1:0] vprop_gen,
    input  wire [`RRM_VPROP_KIND_W-1:0] vprop_kind,
    input  wire [   `RRM_OFFSETS_W-1:0] vprop_offsets,
    input  wire                         vprop_clamp,
    input  wire                         vprop_fallback,

    // SOFT REQUESTS
    output wire                        sreq_valid,
    output wire [`RRM_SREQ_KIND_W-1:0] sreq_kind,
    output wire [      `RRM_CTX_W-1:0] sreq_ctx,
    output wire [      `RRM_GEN_W-1:0] sreq_gen,
    output wire [   `RRM_CW_COUNT-1:0] sreq_mask,
    output wire [   `RRM_CW_COUNT-1:0] sreq_pass,
    output wire [       `RRM_PT_W-1:0] sreq_pt,
    output wire                        sreq_bank,
    output wire [      `RRM_BUF_W-1:0] sreq_buf,

    // SOFT EVENTS
    input  wire                        sfev_valid,
    output wire                        sfev_ready,
    input  wire [      `RRM_CTX_W-1:0] sfev_ctx,
    input  wire [      `RRM_GEN_W-1:0] sfev_gen,
    input  wire [`RRM_SFEV_KIND_W-1:0] sfev_kind,
    input  wire [    `RRM_SLOTS_W-1:0] sfev_slots,
    input  wire [`RRM_SLOT_GENS_W-1:0] sfev_slot_gens,
    input  wire [   `RRM_CW_COUNT-1:0] sfev_failed,
    input  wire [`RRM_USEC_PORT_W-1:0] sfev_deadline,
    input  wire [    `RRM_SENSE_W-1:0] sfev_senses,

    // XOR REQUESTS
    output wire                         xreq_valid,
    output wire [ `RRM_XREQ_KIND_W-1:0] xreq_kind,
    output wire [       `RRM_CTX_W-1:0] xreq_ctx,
    output wire [       `RRM_GEN_W-1:0] xreq_gen,
    output wire [`RRM_CPL_STATUS_W-1:0] xreq_status,
    output wire [       `RRM_DIE_W-1:0] xreq_die,
    output wire [     `RRM_PLANE_W-1:0] xreq_plane,
    output wire [     `RRM_BLOCK_W-1:0] xreq_block,
    output wire [        `RRM_WL_W-1:0] xreq_wl,
    output wire [        `RRM_PT_W-1:0] xreq_pt,
    output wire [    `RRM_CW_COUNT-1:0] xreq_mask,
    output wire [       `RRM_BUF_W-1:0] xreq_buf,
    output wire                         xreq_bank,

    // XOR EVENTS
    input  wire                         xev_valid,
    output wire                         xev_ready,
    input  wire [       `RRM_CTX_W-1:0] xev_ctx,
    input  wire [       `RRM_GEN_W-1:0] xev_gen,
    input  wire [  `RRM_XEV_KIND_W-1:0] xev_kind,
    input  wire [`RRM_CPL_STATUS_W-1:0] xev_status,
    input  wire [    `RRM_CW_COUNT-1:0] xev_pass
);

  `include "rrm_defs.vh"

  localparam integer CTX_TOTAL = CTX_COUNT + ((XOR_EN != 0) ? RRM_MEMBER_CTX : 0);
  localparam integer CTX_AW = $clog2(CTX_TOTAL);
  localparam integer IN_DEPTH = 4;
  localparam integer IN_LEVEL_W = $clog2(IN_DEPTH + 1);
  localparam integer OUT_LEVEL_W = $clog2(CTX_TOTAL + 1);
  localparam integer CUR_W = RRM_OFFSETS_W + 1;
  localparam integer STATUS_W = RRM_CPL_STATUS_W;
  localparam integer DISP_W = `RRM_DISPARITY_W;
  localparam integer FAILBITS_W = `RRM_FAILBITS_W;
  localparam integer SLOTS_W = `RRM_SLOTS_W;
  localparam integer SLOT_GENS_W = `RRM_SLOT_GENS_W;
  localparam integer VPROP_KIND_W = `RRM_VPROP_KIND_W;
  localparam integer SFEV_KIND_W = `RRM_SFEV_KIND_W;
  localparam integer XEV_KIND_W = `RRM_XEV_KIND_W;

  // EVENT SOURCES
  localparam integer SOURCES = 7;
  localparam integer SRC_STEP = 0;
  localparam integer SRC_DECODE = 1;
  localparam integer SRC_TIMER = 2;
  localparam integer SRC_ABORT = 3;
  localparam integer SRC_VALLEY = 4;
  localparam integer SRC_SOFT = 5;
  localparam integer SRC_XOR = 6;

  localparam integer SEV_W = RRM_CTX_W + RRM_GEN_W + RRM_STEP_W + RRM_STEP_RES_W + 2 +
      RRM_USEC_PORT_W;
  localparam integer DEV_W = RRM_CTX_W + RRM_GEN_W + RRM_STEP_W + RRM_CW_IDX_W + RRM_CLASS_W +
      RRM_CORR_W + RRM_SYND_W + RRM_ONES_W + 1;
  localparam integer TEV_W = RRM_CTX_W + RRM_GEN_W + 1 + RRM_STEP_W;
  localparam integer ABT_W = RRM_CTX_W + RRM_GEN_W;
  localparam integer VPROP_W = RRM_CTX_W + RRM_GEN_W + VPROP_KIND_W + RRM_OFFSETS_W + 1;
  localparam integer SFEV_W = RRM_CTX_W + RRM_GEN_W + SFEV_KIND_W + SLOTS_W + SLOT_GENS_W +
      RRM_CW_COUNT + RRM_USEC_PORT_W;
  localparam integer XEV_W = RRM_CTX_W + RRM_GEN_W + XEV_KIND_W + STATUS_W + RRM_CW_COUNT;
  localparam integer STEPQ_W = RRM_CTX_W + RRM_GEN_W + RRM_STEP_W + RRM_DIE_W + 1 + RRM_PT_W +
      RRM_OFFSETS_W + 2 * RRM_CW_COUNT + 1 + RRM_SENSE_W + SLOTS_W + SLOT_GENS_W;
  localparam integer RMQ_W = RRM_CTX_W + RRM_GEN_W;
  localparam integer XDESC_W = RRM_PLANE_W + RRM_BLOCK_W + RRM_WL_W + RRM_BUF_W;

  // INPUT QUEUES
  wire [   SOURCES-1:0] head_valid;
  wire [   SOURCES-1:0] head_pop;
  wire [     SEV_W-1:0] sev_head;
  wire [     DEV_W-1:0] dev_head;
  wire [     TEV_W-1:0] tev_head;
  wire [     ABT_W-1:0] abt_head;
  wire [   VPROP_W-1:0] vprop_head;
  wire [    SFEV_W-1:0] sfev_head;
  wire [     XEV_W-1:0] xev_head;
  wire [IN_LEVEL_W-1:0] sev_level;
  wire [IN_LEVEL_W-1:0] dev_level;
  wire [IN_LEVEL_W-1:0] tev_level;
  wire [IN_LEVEL_W-1:0] abt_level;
  wire [IN_LEVEL_W-1:0] vprop_level;
  wire [IN_LEVEL_W-1:0] sfev_level;
  wire [IN_LEVEL_W-1:0] xev_level;

  rrm_fifo #(
      .WIDTH(SEV_W),
      .DEPTH(IN_DEPTH)
  ) u_sev_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sev_valid),
      .in_ready (sev_ready),
      .in_data  ({sev_ctx, sev_gen, sev_step, sev_result, sev_issued, sev_data_out, sev_deadline}),
      .out_valid(head_valid[SRC_STEP]),
      .out_ready(head_pop[SRC_STEP]),
      .out_data (sev_head),
      .level    (sev_level)
  );

  rrm_fifo #(
      .WIDTH(DEV_W),
      .DEPTH(IN_DEPTH)
  ) u_dev_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dev_valid),
      .in_ready(dev_ready),
      .in_data({
        dev_ctx, dev_gen, dev_step, dev_cw, dev_class, dev_corr, dev_synd, dev_ones, dev_synonly
      }),
      .out_valid(head_valid[SRC_DECODE]),
      .out_ready(head_pop[SRC_DECODE]),
      .out_data(dev_head),
      .level(dev_level)
  );

  rrm_fifo #(
      .WIDTH(TEV_W),
      .DEPTH(IN_DEPTH)
  ) u_tev_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tev_valid),
      .in_ready (tev_ready),
      .in_data  ({tev_ctx, tev_gen, tev_kind, tev_step}),
      .out_valid(head_valid[SRC_TIMER]),
      .out_ready(head_pop[SRC_TIMER]),
      .out_data (tev_head),
      .level    (tev_level)
  );

  rrm_fifo #(
      .WIDTH(ABT_W),
      .DEPTH(IN_DEPTH)
  ) u_abt_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (abt_valid),
      .in_ready (abt_ready),
      .in_data  ({abt_ctx, abt_gen}),
      .out_valid(head_valid[SRC_ABORT]),
      .out_ready(head_pop[SRC_ABORT]),
      .out_data (abt_head),
      .level    (abt_level)
  );

  rrm_fifo #(
      .WIDTH(VPROP_W),
      .DEPTH(IN_DEPTH)
  ) u_vprop_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (vprop_valid),
      .in_ready (vprop_ready),
      .in_data  ({vprop_ctx, vprop_gen, vprop_kind, vprop_offsets, vprop_clamp}),
      .out_valid(head_valid[SRC_VALLEY]),
      .out_ready(head_pop[SRC_VALLEY]),
      .out_data (vprop_head),
      .level    (vprop_level)
  );

  // A GRANT has no deadline, so its sense count rides to stage 3 in the
  // deadline field and sets the soft step's senses there.
  wire [RRM_USEC_PORT_W-1:0] sfev_time;

  assign sfev_time = (sfev_kind == RRM_SFEV_GRANT) ?
      {{(RRM_USEC_PORT_W - RRM_SENSE_W) {1'b0}}, sfev_senses} : sfev_deadline;

  generate
    if (SOFT_EN != 0) begin : g_sfev
      rrm_fifo #(
          .WIDTH(SFEV_W),
          .DEPTH(IN_DEPTH)
      ) u_sfev_fifo (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(sfev_valid),
          .in_ready(sfev_ready),
          .in_data({
            sfev_ctx, sfev_gen, sfev_kind, sfev_slots, sfev_slot_gens, sfev_failed, sfev_time
          }),
          .out_valid(head_valid[SRC_SOFT]),
          .out_ready(head_pop[SRC_SOFT]),
          .out_data(sfev_head),
          .level(sfev_level)
      );
    end else begin : g_no_sfev
      assign sfev_ready = 1'b0;
      assign head_valid[SRC_SOFT] = 1'b0;
      assign sfev_head = {SFEV_W{1'b0}};
      assign sfev_level = {IN_LEVEL_W{1'b0}};
      wire unused_sfev = ^{
        sfev_time,
        sfev_valid,
        sfev_ctx,
        sfev_gen,
        sfev_kind,
        sfev_slots,
        sfev_slot_gens,
        sfev_failed,
        sfev_deadline,
        sfev_senses
      };
    end

    if (XOR_EN != 0) begin : g_xev
      rrm_fifo #(
          .WIDTH(XEV_W),
          .DEPTH(IN_DEPTH)
      ) u_xev_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (xev_valid),
          .in_ready (xev_ready),
          .in_data  ({xev_ctx, xev_gen, xev_kind, xev_status, xev_pass}),
          .out_valid(head_valid[SRC_XOR]),
          .out_ready(head_pop[SRC_XOR]),
          .out_data (xev_head),
          .level    (xev_level)
      );
    end else begin : g_no_xev
      assign xev_ready = 1'b0;
      assign head_valid[SRC_XOR] = 1'b0;
      assign xev_head = {XEV_W{1'b0}};
      assign xev_level = {IN_LEVEL_W{1'b0}};
      wire unused_xev = ^{xev_valid, xev_ctx, xev_gen, xev_kind, xev_status, xev_pass};
    end
  endgenerate

  // HEAD FIELDS
  wire [ RRM_CTX_W-1:0] head_ctx [0:SOURCES-1];
  wire [ RRM_GEN_W-1:0] head_gen [0:SOURCES-1];
  wire [RRM_STEP_W-1:0] head_step[0:SOURCES-1];

  assign head_ctx[SRC_STEP] = sev_head[SEV_W-1-:RRM_CTX_W];
  assign head_gen[SRC_STEP] = sev_head[SEV_W-1-RRM_CTX_W-:RRM_GEN_W];
  assign head_step[SRC_STEP] = sev_head[SEV_W-1-RRM_CTX_W-RRM_GEN_W-:RRM_STEP_W];
  assign head_ctx[SRC_DECODE] = dev_head[DEV_W-1-:RRM_CTX_W];
  assign head_gen[SRC_DECODE] = dev_head[DEV_W-1-RRM_CTX_W-:RRM_GEN_W];
  assign head_step[SRC_DECODE] = dev_head[DEV_W-1-RRM_CTX_W-RRM_GEN_W-:RRM_STEP_W];
  assign head_ctx[SRC_TIMER] = tev_head[TEV_W-1-:RRM_CTX_W];
  assign head_gen[SRC_TIMER] = tev_head[TEV_W-1-RRM_CTX_W-:RRM_GEN_W];
  assign head_step[SRC_TIMER] = tev_head[RRM_STEP_W-1:0];
  assign {head_ctx[SRC_ABORT], head_gen[SRC_ABORT]} = abt_head;
  assign head_step[SRC_ABORT] = {RRM_STEP_W{1'b0}};
  assign head_ctx[SRC_VALLEY] = vprop_head[VPROP_W-1-:RRM_CTX_W];
  assign head_gen[SRC_VALLEY] = vprop_head[VPROP_W-1-RRM_CTX_W-:RRM_GEN_W];
  assign head_step[SRC_VALLEY] = {RRM_STEP_W{1'b0}};
  assign head_ctx[SRC_SOFT] = sfev_head[SFEV_W-1-:RRM_CTX_W];
  assign head_gen[SRC_SOFT] = sfev_head[SFEV_W-1-RRM_CTX_W-:RRM_GEN_W];
  assign head_step[SRC_SOFT] = {RRM_STEP_W{1'b0}};
  assign head_ctx[SRC_XOR] = xev_head[XEV_W-1-:RRM_CTX_W];
  assign head_gen[SRC_XOR] = xev_head[XEV_W-1-RRM_CTX_W-:RRM_GEN_W];
  assign head_step[SRC_XOR] = {RRM_STEP_W{1'b0}};

  // HOLD BACK AND ARBITRATION
  // An event waits while an earlier event of its context is in the read stage
  // or in stages 1 to 3 (job state is written in stage 2, current offsets in
  // stage 3).
  reg                  p_valid_reg;
  reg  [RRM_CTX_W-1:0] p_ctx_reg;
  reg                  s1_valid_reg;
  reg  [RRM_CTX_W-1:0] s1_ctx_reg;
  reg                  s2_valid_reg;
  reg  [RRM_CTX_W-1:0] s2_ctx_reg;
  reg                  s3_valid_reg;
  reg  [RRM_CTX_W-1:0] s3_ctx_reg;
  wire [  SOURCES-1:0] blocked;
  wire [  SOURCES-1:0] request;
  wire [  SOURCES-1:0] grant;
  wire                 grant_valid;

  genvar src;
  generate
    for (src = 0; src < SOURCES; src = src + 1) begin : g_hold
      assign blocked[src] = (p_valid_reg && (head_ctx[src] == p_ctx_reg)) ||
                            (s1_valid_reg && (head_ctx[src] == s1_ctx_reg)) ||
                            (s2_valid_reg && (head_ctx[src] == s2_ctx_reg)) ||
                            (s3_valid_reg && (head_ctx[src] == s3_ctx_reg));
    end
  endgenerate

  assign request  = head_valid & ~blocked;
  assign head_pop = grant & {SOURCES{grant_valid}};

  rrm_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (grant_valid),
      .grant      (grant),
      .grant_valid(grant_valid)
  );

  // STAGE 0: EVENT SELECT
  reg     [ RRM_CTX_W-1:0] pick_ctx;
  reg     [ RRM_GEN_W-1:0] pick_gen;
  reg     [RRM_STEP_W-1:0] pick_step;
  integer                  k;

  always @* begin
    pick_ctx  = {RRM_CTX_W{1'b0}};
    pick_gen  = {RRM_GEN_W{1'b0}};
    pick_step = {RRM_STEP_W{1'b0}};
    for (k = 0; k < SOURCES; k = k + 1) begin
      if (grant[k]) begin
        pick_ctx  = head_ctx[k];
        pick_gen  = head_gen[k];
        pick_step = head_step[k];
      end
    end
  end

  // CURRENT STEP OFFSETS
  wire [ CUR_W-1:0] cur_rd;
  wire              cur_wr_en;
  wire [ CUR_W-1:0] cur_wr_data;
  wire [CTX_AW-1:0] cur_wr_addr;

  rrm_ram_1r1w #(
      .WIDTH(CUR_W),
      .DEPTH(CTX_TOTAL)
  ) u_cur_ram (
      .clk    (clk),
      .rd_en  (p_valid_reg),
      .rd_addr(p_ctx_reg[CTX_AW-1:0]),
      .rd_data(cur_rd),
      .wr_en  (cur_wr_en),
      .wr_addr(cur_wr_addr),
      .wr_data(cur_wr_data)
  );

  // READ STAGE
  // The grant is registered before the arrays are read, which keeps the
  // arbitration off the array read paths. Each source's fields are taken
  // straight from its queue head, and only the granted source's fields are
  // read downstream.
  reg [        SOURCES-1:0] p_source_reg;
  reg [      RRM_GEN_W-1:0] p_gen_reg;
  reg [     RRM_STEP_W-1:0] p_step_reg;
  reg [ RRM_STEP_RES_W-1:0] p_result_reg;
  reg                       p_issued_reg;
  reg                       p_data_out_reg;
  reg [RRM_USEC_PORT_W-1:0] p_deadline_reg;
  reg [   RRM_CW_IDX_W-1:0] p_cw_reg;
  reg [    RRM_CLASS_W-1:0] p_class_reg;
  reg [     RRM_CORR_W-1:0] p_corr_reg;
  reg [     RRM_SYND_W-1:0] p_synd_reg;
  reg [     RRM_ONES_W-1:0] p_ones_reg;
  reg                       p_synonly_reg;
  reg                       p_decode_timer_reg;
  reg [   VPROP_KIND_W-1:0] p_prop_kind_reg;
  reg [  RRM_OFFSETS_W-1:0] p_prop_offsets_reg;
  reg                       p_prop_clamp_reg;
  reg [    SFEV_KIND_W-1:0] p_sfev_kind_reg;
  reg [        SLOTS_W-1:0] p_slots_reg;
  reg [    SLOT_GENS_W-1:0] p_slot_gens_reg;
  reg [   RRM_CW_COUNT-1:0] p_failed_reg;
  reg [     XEV_KIND_W-1:0] p_xev_kind_reg;
  reg [       STATUS_W-1:0] p_xev_status_reg;
  reg [   RRM_CW_COUNT-1:0] p_xev_pass_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p_valid_reg <= 1'b0;
    end else begin
      p_valid_reg <= grant_valid;
    end
  end

  always @(posedge clk) begin
    if (grant_valid) begin
      p_source_reg <= grant;
      p_ctx_reg <= pick_ctx;
      p_gen_reg <= pick_gen;
      p_step_reg <= pick_step;
      p_result_reg <= sev_head[RRM_USEC_PORT_W+2+:RRM_STEP_RES_W];
      p_issued_reg <= sev_head[RRM_USEC_PORT_W+1];
      p_data_out_reg <= sev_head[RRM_USEC_PORT_W];
      p_deadline_reg <= grant[SRC_SOFT] ? sfev_head[0+:RRM_USEC_PORT_W] :
          sev_head[0+:RRM_USEC_PORT_W];
      {p_cw_reg, p_class_reg, p_corr_reg, p_synd_reg, p_ones_reg, p_synonly_reg} <=
          dev_head[DEV_W-RRM_CTX_W-RRM_GEN_W-RRM_STEP_W-1:0];
      p_decode_timer_reg <= tev_head[RRM_STEP_W];
      {p_prop_kind_reg, p_prop_offsets_reg, p_prop_clamp_reg} <=
          vprop_head[VPROP_W-RRM_CTX_W-RRM_GEN_W-1:0];
      {p_sfev_kind_reg, p_slots_reg, p_slot_gens_reg, p_failed_reg} <=
          sfev_head[SFEV_W-RRM_CTX_W-RRM_GEN_W-1:RRM_USEC_PORT_W];
      {p_xev_kind_reg, p_xev_status_reg, p_xev_pass_reg} <= xev_head[XEV_W-RRM_CTX_W-RRM_GEN_W-1:0];
    end
  end

  // STAGE 1: DECISION
  reg [        SOURCES-1:0] s1_source_reg;
  reg [      RRM_GEN_W-1:0] s1_gen_reg;
  reg [     RRM_STEP_W-1:0] s1_step_reg;
  reg [ RRM_STEP_RES_W-1:0] s1_result_reg;
  reg                       s1_issued_reg;
  reg                       s1_data_out_reg;
  reg [RRM_USEC_PORT_W-1:0] s1_deadline_reg;
  reg [   RRM_CW_IDX_W-1:0] s1_cw_reg;
  reg [    RRM_CLASS_W-1:0] s1_class_reg;
  reg [     RRM_CORR_W-1:0] s1_corr_reg;
  reg [     RRM_SYND_W-1:0] s1_synd_reg;
  reg [     RRM_ONES_W-1:0] s1_ones_reg;
  reg                       s1_synonly_reg;
  reg                       s1_decode_timer_reg;
  reg [   VPROP_KIND_W-1:0] s1_prop_kind_reg;
  reg [  RRM_OFFSETS_W-1:0] s1_prop_offsets_reg;
  reg                       s1_prop_clamp_reg;
  reg [    SFEV_KIND_W-1:0] s1_sfev_kind_reg;
  reg [        SLOTS_W-1:0] s1_slots_reg;
  reg [    SLOT_GENS_W-1:0] s1_slot_gens_reg;
  reg [   RRM_CW_COUNT-1:0] s1_failed_reg;
  reg [     XEV_KIND_W-1:0] s1_xev_kind_reg;
  reg [       STATUS_W-1:0] s1_xev_status_reg;
  reg [   RRM_CW_COUNT-1:0] s1_xev_pass_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= p_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (p_valid_reg) begin
      s1_source_reg <= p_source_reg;
      s1_ctx_reg <= p_ctx_reg;
      s1_gen_reg <= p_gen_reg;
      s1_step_reg <= p_step_reg;
      s1_result_reg <= p_result_reg;
      s1_issued_reg <= p_issued_reg;
      s1_data_out_reg <= p_data_out_reg;
      s1_deadline_reg <= p_deadline_reg;
      s1_cw_reg <= p_cw_reg;
      s1_class_reg <= p_class_reg;
      s1_corr_reg <= p_corr_reg;
      s1_synd_reg <= p_synd_reg;
      s1_ones_reg <= p_ones_reg;
      s1_synonly_reg <= p_synonly_reg;
      s1_decode_timer_reg <= p_decode_timer_reg;
      s1_prop_kind_reg <= p_prop_kind_reg;
      s1_prop_offsets_reg <= p_prop_offsets_reg;
      s1_prop_clamp_reg <= p_prop_clamp_reg;
      s1_sfev_kind_reg <= p_sfev_kind_reg;
      s1_slots_reg <= p_slots_reg;
      s1_slot_gens_reg <= p_slot_gens_reg;
      s1_failed_reg <= p_failed_reg;
      s1_xev_kind_reg <= p_xev_kind_reg;
      s1_xev_status_reg <= p_xev_status_reg;
      s1_xev_pass_reg <= p_xev_pass_reg;
    end
  end

  wire                        len_bank;
  wire [        RRM_PT_W-1:0] len_pt;
  wire [      RRM_STEP_W-1:0] len_steps;
  wire [       RRM_DIE_W-1:0] job_die;
  wire                        job_host;
  wire [        RRM_PT_W-1:0] job_pt;
  wire                        job_bank;
  wire [   RRM_OFFSETS_W-1:0] start_offsets;
  wire [    RRM_CW_COUNT-1:0] job_mask;
  wire                        ended_first;
  wire                        act_dispatch;
  wire                        act_sel_table;
  wire                        act_sel_same;
  wire                        act_sel_proposal;
  wire                        act_soft_step;
  wire                        act_new_first;
  wire [      RRM_STEP_W-1:0] act_step_num;
  wire [      RRM_STEP_W-1:0] act_tbl_index;
  wire [    RRM_CW_COUNT-1:0] act_mask;
  wire                        act_remove;
  wire                        act_complete;
  wire [        STATUS_W-1:0] act_status;
  wire [    RRM_CW_COUNT-1:0] act_pass;
  wire [RRM_CPL_METHOD_W-1:0] act_method;
  wire                        act_hit;
  wire                        act_untrusted;
  wire [ RRM_CPL_READS_W-1:0] act_reads;
  wire [      RRM_STEP_W-1:0] act_tbl_step;
  wire [    RRM_BLKGEN_W-1:0] act_blkgen;
  wire                        act_exp_open;
  wire                        act_arm;
  wire                        act_arm_on;
  wire [      RRM_STEP_W-1:0] act_arm_step;
  wire                        act_vrec;
  wire                        act_vrec_start;
  wire                        act_vrec_probe;
  wire [    RRM_METRIC_W-1:0] act_metric;
  wire [      FAILBITS_W-1:0] act_failbits;
  wire [          DISP_W-1:0] act_disparity;
  wire [    RRM_CW_COUNT-1:0] act_fixed;
  wire                        act_sreq;
  wire                        act_sreq_ask;
  wire                        act_sreq_refine;
  wire [    RRM_CW_COUNT-1:0] act_sreq_mask;
  wire [    RRM_CW_COUNT-1:0] act_sreq_pass;
  wire                        act_xreq;
  wire                        act_xreq_abort;
  wire [        STATUS_W-1:0] act_xreq_status;
  wire [    RRM_CW_COUNT-1:0] act_xreq_mask;

  rrm_policy_job #(
      .CTX_COUNT(CTX_COUNT),
      .XOR_EN   (XOR_EN),
      .SOFT_EN  (SOFT_EN),
      .CW_BITS  (CW_BITS)
  ) u_job (
      .clk              (clk),
      .rst_n            (rst_n),
      .result_valid     (result_valid),
      .result_ctx       (result_ctx),
      .result_gen       (result_gen),
      .result_hit       (result_hit),
      .result_offsets   (result_offsets),
      .result_blkgen    (result_blkgen),
      .desc_wr_valid    (desc_wr_valid),
      .desc_wr_ctx      (desc_wr_ctx),
      .desc_wr_data     (desc_wr_data),
      .rd_en            (p_valid_reg),
      .rd_ctx           (p_ctx_reg),
      .ev_valid         (s1_valid_reg),
      .ev_is_step       (s1_source_reg[SRC_STEP]),
      .ev_is_decode     (s1_source_reg[SRC_DECODE]),
      .ev_is_timer      (s1_source_reg[SRC_TIMER]),
      .ev_is_abort      (s1_source_reg[SRC_ABORT]),
      .ev_is_proposal   (s1_source_reg[SRC_VALLEY]),
      .ev_is_soft       (s1_source_reg[SRC_SOFT]),
      .ev_is_xor        (s1_source_reg[SRC_XOR]),
      .ev_ctx           (s1_ctx_reg),
      .ev_gen           (s1_gen_reg),
      .ev_step          (s1_step_reg),
      .ev_result        (s1_result_reg),
      .ev_issued        (s1_issued_reg),
      .ev_data_out      (s1_data_out_reg),
      .ev_cw            (s1_cw_reg),
      .ev_class         (s1_class_reg),
      .ev_corr          (s1_corr_reg),
      .ev_synd          (s1_synd_reg),
      .ev_ones          (s1_ones_reg),
      .ev_synonly       (s1_synonly_reg),
      .ev_decode_timer  (s1_decode_timer_reg == RRM_TIMER_DECODE),
      .ev_probe         (s1_prop_kind_reg == RRM_VPROP_PROBE),
      .ev_final         (s1_prop_kind_reg == RRM_VPROP_FINAL),
      .ev_grant         (s1_sfev_kind_reg == RRM_SFEV_GRANT),
      .ev_readout       (s1_sfev_kind_reg == RRM_SFEV_READOUT),
      .ev_released      (s1_sfev_kind_reg == RRM_SFEV_RELEASED),
      .ev_failed        (s1_failed_reg),
      .ev_xor_done      (s1_xev_kind_reg == RRM_XEV_DONE),
      .ev_xor_status    (s1_xev_status_reg),
      .ev_xor_pass      (s1_xev_pass_reg),
      .cfg_step_budget  (cfg_step_budget),
      .cfg_valley_enable(cfg_valley_enable),
      .cfg_refine       (cfg_refine),
      .len_bank         (len_bank),
      .len_pt           (len_pt),
      .len_steps        (len_steps),
      .job_die          (job_die),
      .job_host         (job_host),
      .job_pt           (job_pt),
      .job_bank         (job_bank),
      .start_offsets    (start_offsets),
      .job_mask         (job_mask),
      .ended_first      (ended_first),
      .act_dispatch     (act_dispatch),
      .act_sel_table    (act_sel_table),
      .act_sel_same     (act_sel_same),
      .act_sel_proposal (act_sel_proposal),
      .act_soft_step    (act_soft_step),
      .act_new_first    (act_new_first),
      .act_step_num     (act_step_num),
      .act_tbl_index    (act_tbl_index),
      .act_mask         (act_mask),
      .act_remove       (act_remove),
      .act_complete     (act_complete),
      .act_status       (act_status),
      .act_pass         (act_pass),
      .act_method       (act_method),
      .act_hit          (act_hit),
      .act_untrusted    (act_untrusted),
      .act_reads        (act_reads),
      .act_tbl_step     (act_tbl_step),
      .act_blkgen       (act_blkgen),
      .act_exp_open     (act_exp_open),
      .act_arm          (act_arm),
      .act_arm_on       (act_arm_on),
      .act_arm_step     (act_arm_step),
      .act_vrec         (act_vrec),
      .act_vrec_start   (act_vrec_start),
      .act_vrec_probe   (act_vrec_probe),
      .act_metric       (act_metric),
      .act_failbits     (act_failbits),
      .act_disparity    (act_disparity),
      .act_fixed        (act_fixed),
      .act_sreq         (act_sreq),
      .act_sreq_ask     (act_sreq_ask),
      .act_sreq_refine  (act_sreq_refine),
      .act_sreq_mask    (act_sreq_mask),
      .act_sreq_pass    (act_sreq_pass),
      .act_xreq         (act_xreq),
      .act_xreq_abort   (act_xreq_abort),
      .act_xreq_status  (act_xreq_status),
      .act_xreq_mask    (act_xreq_mask)
  );

  // STAGE 2: TABLE READ
  reg                        s2_dispatch_reg;
  reg                        s2_sel_table_reg;
  reg                        s2_sel_same_reg;
  reg                        s2_sel_proposal_reg;
  reg                        s2_soft_step_reg;
  reg                        s2_new_first_reg;
  reg [       RRM_GEN_W-1:0] s2_gen_reg;
  reg [      RRM_STEP_W-1:0] s2_ev_step_reg;
  reg [      RRM_STEP_W-1:0] s2_arm_step_reg;
  reg [      RRM_STEP_W-1:0] s2_step_num_reg;
  reg [      RRM_STEP_W-1:0] s2_tbl_index_reg;
  reg [       RRM_DIE_W-1:0] s2_die_reg;
  reg                        s2_host_reg;
  reg [        RRM_PT_W-1:0] s2_pt_reg;
  reg                        s2_bank_reg;
  reg [    RRM_CW_COUNT-1:0] s2_mask_reg;
  reg [    RRM_CW_COUNT-1:0] s2_job_mask_reg;
  reg                        s2_remove_reg;
  reg                        s2_complete_reg;
  reg [        STATUS_W-1:0] s2_status_reg;
  reg [    RRM_CW_COUNT-1:0] s2_pass_reg;
  reg [RRM_CPL_METHOD_W-1:0] s2_method_reg;
  reg                        s2_hit_reg;
  reg                        s2_untrusted_reg;
  reg [ RRM_CPL_READS_W-1:0] s2_reads_reg;
  reg [      RRM_STEP_W-1:0] s2_tbl_step_reg;
  reg [    RRM_BLKGEN_W-1:0] s2_blkgen_reg;
  reg                        s2_exp_open_reg;
  reg                        s2_arm_reg;
  reg                        s2_arm_on_reg;
  reg [ RRM_USEC_PORT_W-1:0] s2_deadline_reg;
  reg                        s2_vrec_reg;
  reg                        s2_vrec_start_reg;
  reg                        s2_vrec_probe_reg;
  reg [    RRM_METRIC_W-1:0] s2_metric_reg;
  reg [      FAILBITS_W-1:0] s2_failbits_reg;
  reg [          DISP_W-1:0] s2_disparity_reg;
  reg [    RRM_CW_COUNT-1:0] s2_fixed_reg;
  reg [   RRM_OFFSETS_W-1:0] s2_ended_offsets_reg;
  reg                        s2_clamp_old_reg;
  reg [   RRM_OFFSETS_W-1:0] s2_prop_offsets_reg;
  reg                        s2_prop_clamp_reg;
  reg [         SLOTS_W-1:0] s2_slots_reg;
  reg [     SLOT_GENS_W-1:0] s2_slot_gens_reg;
  reg                        s2_sreq_reg;
  reg                        s2_sreq_ask_reg;
  reg                        s2_sreq_refine_reg;
  reg [    RRM_CW_COUNT-1:0] s2_sreq_mask_reg;
  reg [    RRM_CW_COUNT-1:0] s2_sreq_pass_reg;
  reg                        s2_xreq_reg;
  reg                        s2_xreq_abort_reg;
  reg [        STATUS_W-1:0] s2_xreq_status_reg;
  reg [    RRM_CW_COUNT-1:0] s2_xreq_mask_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg    <= 1'b0;
      s2_dispatch_reg <= 1'b0;
      s2_remove_reg   <= 1'b0;
      s2_complete_reg <= 1'b0;
      s2_arm_reg      <= 1'b0;
      s2_vrec_reg     <= 1'b0;
      s2_sreq_reg     <= 1'b0;
      s2_xreq_reg     <= 1'b0;
    end else begin
      s2_valid_reg    <= s1_valid_reg;
      s2_dispatch_reg <= act_dispatch;
      s2_remove_reg   <= act_remove;
      s2_complete_reg <= act_complete;
      s2_arm_reg      <= act_arm;
      s2_vrec_reg     <= act_vrec;
      s2_sreq_reg     <= act_sreq;
      s2_xreq_reg     <= act_xreq;
    end
  end

  always @(posedge clk) begin
    s2_ctx_reg           <= s1_ctx_reg;
    s2_gen_reg           <= s1_gen_reg;
    s2_ev_step_reg       <= s1_step_reg;
    s2_arm_step_reg      <= act_arm_step;
    s2_sel_table_reg     <= act_sel_table;
    s2_sel_same_reg      <= act_sel_same;
    s2_sel_proposal_reg  <= act_sel_proposal;
    s2_soft_step_reg     <= act_soft_step;
    s2_new_first_reg     <= act_new_first;
    s2_step_num_reg      <= act_step_num;
    s2_tbl_index_reg     <= act_tbl_index;
    s2_die_reg           <= job_die;
    s2_host_reg          <= job_host;
    s2_pt_reg            <= job_pt;
    s2_bank_reg          <= job_bank;
    s2_mask_reg          <= act_mask;
    s2_job_mask_reg      <= job_mask;
    s2_status_reg        <= act_status;
    s2_pass_reg          <= act_pass;
    s2_method_reg        <= act_method;
    s2_hit_reg           <= act_hit;
    s2_untrusted_reg     <= act_untrusted;
    s2_reads_reg         <= act_reads;
    s2_tbl_step_reg      <= act_tbl_step;
    s2_blkgen_reg        <= act_blkgen;
    s2_exp_open_reg      <= act_exp_open;
    s2_arm_on_reg        <= act_arm_on;
    s2_deadline_reg      <= s1_deadline_reg;
    s2_vrec_start_reg    <= act_vrec_start;
    s2_vrec_probe_reg    <= act_vrec_probe;
    s2_metric_reg        <= act_metric;
    s2_failbits_reg      <= act_failbits;
    s2_disparity_reg     <= act_disparity;
    s2_fixed_reg         <= act_fixed;
    s2_ended_offsets_reg <= ended_first ? start_offsets : cur_rd[RRM_OFFSETS_W-1:0];
    s2_clamp_old_reg     <= !ended_first && cur_rd[RRM_OFFSETS_W];
    s2_prop_offsets_reg  <= s1_prop_offsets_reg;
    s2_prop_clamp_reg    <= s1_prop_clamp_reg;
    s2_slots_reg         <= s1_slots_reg;
    s2_slot_gens_reg     <= s1_slot_gens_reg;
    s2_sreq_ask_reg      <= act_sreq_ask;
    s2_sreq_refine_reg   <= act_sreq_refine;
    s2_sreq_mask_reg     <= act_sreq_mask;
    s2_sreq_pass_reg     <= act_sreq_pass;
    s2_xreq_abort_reg    <= act_xreq_abort;
    s2_xreq_status_reg   <= act_xreq_status;
    s2_xreq_mask_reg     <= act_xreq_mask;
  end

  wire [RRM_OFFSETS_W-1:0] tbl_offsets;
  wire                     tbl_clamp;
  wire [   RRM_LEVELS-1:0] tbl_levels;

  rrm_policy_tables u_tables (
      .clk         (clk),
      .rst_n       (rst_n),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr_bank (tbl_wr_bank),
      .tbl_wr_addr (tbl_wr_addr),
      .tbl_wr_data (tbl_wr_data),
      .len_bank    (len_bank),
      .len_pt      (len_pt),
      .len_steps   (len_steps),
      .rd_en       (s2_dispatch_reg && s2_sel_table_reg),
      .rd_bank     (s2_bank_reg),
      .rd_pt       (s2_pt_reg),
      .rd_index    (s2_tbl_index_reg),
      .rd_offsets  (tbl_offsets),
      .rd_clamp    (tbl_clamp),
      .rd_levels   (tbl_levels)
  );

  // STRIPE AND BUFFER FIELDS
  // Read in stage 2 so that the words meet their event at the output registers.
  wire [XDESC_W-1:0] xdesc_rd;
  wire [ CTX_AW-1:0] desc_addr;
  wire               desc_in_range;

  assign desc_addr = desc_wr_ctx[CTX_AW-1:0];
  assign desc_in_range = ({1'b0, desc_wr_ctx} < CTX_TOTAL[RRM_CTX_W:0]);

  rrm_ram_1r1w #(
      .WIDTH(XDESC_W),
      .DEPTH(CTX_TOTAL)
  ) u_xdesc_ram (
      .clk(clk),
      .rd_en(s2_valid_reg),
      .rd_addr(s2_ctx_reg[CTX_AW-1:0]),
      .rd_data(xdesc_rd),
      .wr_en(desc_wr_valid && desc_in_range),
      .wr_addr(desc_addr),
      .wr_data({
        desc_wr_data[RRM_DSC_PLANE_LSB+:RRM_PLANE_W],
        desc_wr_data[RRM_DSC_BLOCK_LSB+:RRM_BLOCK_W],
        desc_wr_data[RRM_DSC_WL_LSB+:RRM_WL_W],
        desc_wr_data[RRM_DSC_BUF_LSB+:RRM_BUF_W]
      })
  );

  // STAGE 2 DERIVED FIELDS
  // The syndrome-only mask, the cache update flag and the expectation write
  // follow from stage 2 words, which keeps them off the state read loop. A
  // completing job keeps the stage of its last step, so the method stands in
  // for it.
  wire [RRM_CW_COUNT-1:0] s2_syn_mask;
  wire                    s2_update;
  wire                    s2_exp;

  assign s2_syn_mask = s2_soft_step_reg ? {RRM_CW_COUNT{1'b0}} : (s2_job_mask_reg & ~s2_mask_reg);
  assign s2_update = s2_complete_reg && (s2_status_reg == RRM_ST_OK) &&
      (s2_method_reg != RRM_METHOD_XOR) && (s2_method_reg != RRM_METHOD_SOFT) &&
      (s2_hit_reg || (s2_method_reg != RRM_METHOD_FIRST));
  assign s2_exp = s2_dispatch_reg || s2_complete_reg;

  // STAGE 3: OUTPUTS
  reg                            s3_dispatch_reg;
  reg                            s3_sel_table_reg;
  reg                            s3_sel_same_reg;
  reg                            s3_sel_proposal_reg;
  reg                            s3_soft_step_reg;
  reg                            s3_new_first_reg;
  reg     [       RRM_GEN_W-1:0] s3_gen_reg;
  reg     [      RRM_STEP_W-1:0] s3_ev_step_reg;
  reg     [      RRM_STEP_W-1:0] s3_arm_step_reg;
  reg     [      RRM_STEP_W-1:0] s3_step_num_reg;
  reg     [       RRM_DIE_W-1:0] s3_die_reg;
  reg                            s3_host_reg;
  reg     [        RRM_PT_W-1:0] s3_pt_reg;
  reg                            s3_bank_reg;
  reg     [    RRM_CW_COUNT-1:0] s3_mask_reg;
  reg     [    RRM_CW_COUNT-1:0] s3_syn_mask_reg;
  reg                            s3_remove_reg;
  reg                            s3_complete_reg;
  reg     [        STATUS_W-1:0] s3_status_reg;
  reg     [    RRM_CW_COUNT-1:0] s3_pass_reg;
  reg     [RRM_CPL_METHOD_W-1:0] s3_method_reg;
  reg                            s3_hit_reg;
  reg                            s3_untrusted_reg;
  reg     [ RRM_CPL_READS_W-1:0] s3_reads_reg;
  reg     [      RRM_STEP_W-1:0] s3_tbl_step_reg;
  reg                            s3_update_reg;
  reg     [    RRM_BLKGEN_W-1:0] s3_blkgen_reg;
  reg                            s3_exp_reg;
  reg                            s3_exp_open_reg;
  reg                            s3_arm_reg;
  reg                            s3_arm_on_reg;
  reg     [ RRM_USEC_PORT_W-1:0] s3_deadline_reg;
  reg                            s3_vrec_reg;
  reg                            s3_vrec_start_reg;
  reg                            s3_vrec_probe_reg;
  reg     [    RRM_METRIC_W-1:0] s3_metric_reg;
  reg     [      FAILBITS_W-1:0] s3_failbits_reg;
  reg     [          DISP_W-1:0] s3_disparity_reg;
  reg     [  RRM_CW_COUNT_W-1:0] s3_codewords_reg;

  // Codewords of the fixed set, counted after the decision's register
  reg     [  RRM_CW_COUNT_W-1:0] s2_codewords;
  integer                        cw;

  always @* begin
    s2_codewords = {RRM_CW_COUNT_W{1'b0}};
    for (cw = 0; cw < RRM_CW_COUNT; cw = cw + 1) begin
      s2_codewords = s2_codewords + {{(RRM_CW_COUNT_W - 1) {1'b0}}, s2_fixed_reg[cw]};
    end
  end
  reg [RRM_OFFSETS_W-1:0] s3_ended_offsets_reg;
  reg                     s3_clamp_old_reg;
  reg [RRM_OFFSETS_W-1:0] s3_prop_offsets_reg;
  reg                     s3_prop_clamp_reg;
  reg [      SLOTS_W-1:0] s3_slots_reg;
  reg [  SLOT_GENS_W-1:0] s3_slot_gens_reg;
  reg                     s3_sreq_reg;
  reg                     s3_sreq_ask_reg;
  reg                     s3_sreq_refine_reg;
  reg [ RRM_CW_COUNT-1:0] s3_sreq_mask_reg;
  reg [ RRM_CW_COUNT-1:0] s3_sreq_pass_reg;
  reg                     s3_xreq_reg;
  reg                     s3_xreq_abort_reg;
  reg [     STATUS_W-1:0] s3_xreq_status_reg;
  reg [ RRM_CW_COUNT-1:0] s3_xreq_mask_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg    <= 1'b0;
      s3_dispatch_reg <= 1'b0;
      s3_remove_reg   <= 1'b0;
      s3_complete_reg <= 1'b0;
      s3_exp_reg      <= 1'b0;
      s3_arm_reg      <= 1'b0;
      s3_vrec_reg     <= 1'b0;
      s3_sreq_reg     <= 1'b0;
      s3_xreq_reg     <= 1'b0;
    end else begin
      s3_valid_reg    <= s2_valid_reg;
      s3_dispatch_reg <= s2_dispatch_reg;
      s3_remove_reg   <= s2_remove_reg;
      s3_complete_reg <= s2_complete_reg;
      s3_exp_reg      <= s2_exp;
      s3_arm_reg      <= s2_arm_reg;
      s3_vrec_reg     <= s2_vrec_reg;
      s3_sreq_reg     <= s2_sreq_reg;
      s3_xreq_reg     <= s2_xreq_reg;
    end
  end

  always @(posedge clk) begin
    s3_ctx_reg           <= s2_ctx_reg;
    s3_gen_reg           <= s2_gen_reg;
    s3_ev_step_reg       <= s2_ev_step_reg;
    s3_arm_step_reg      <= s2_arm_step_reg;
    s3_sel_table_reg     <= s2_sel_table_reg;
    s3_sel_same_reg      <= s2_sel_same_reg;
    s3_sel_proposal_reg  <= s2_sel_proposal_reg;
    s3_soft_step_reg     <= s2_soft_step_reg;
    s3_new_first_reg     <= s2_new_first_reg;
    s3_step_num_reg      <= s2_step_num_reg;
    s3_die_reg           <= s2_die_reg;
    s3_host_reg          <= s2_host_reg;
    s3_pt_reg            <= s2_pt_reg;
    s3_bank_reg          <= s2_bank_reg;
    s3_mask_reg          <= s2_mask_reg;
    s3_syn_mask_reg      <= s2_syn_mask;
    s3_status_reg        <= s2_status_reg;
    s3_pass_reg          <= s2_pass_reg;
    s3_method_reg        <= s2_method_reg;
    s3_hit_reg           <= s2_hit_reg;
    s3_untrusted_reg     <= s2_untrusted_reg;
    s3_reads_reg         <= s2_reads_reg;
    s3_tbl_step_reg      <= s2_tbl_step_reg;
    s3_update_reg        <= s2_update;
    s3_blkgen_reg        <= s2_blkgen_reg;
    s3_exp_open_reg      <= s2_exp_open_reg;
    s3_arm_on_reg        <= s2_arm_on_reg;
    s3_deadline_reg      <= s2_deadline_reg;
    s3_vrec_start_reg    <= s2_vrec_start_reg;
    s3_vrec_probe_reg    <= s2_vrec_probe_reg;
    s3_metric_reg        <= s2_metric_reg;
    s3_failbits_reg      <= s2_failbits_reg;
    s3_disparity_reg     <= s2_disparity_reg;
    s3_codewords_reg     <= s2_codewords;
    s3_ended_offsets_reg <= s2_ended_offsets_reg;
    s3_clamp_old_reg     <= s2_clamp_old_reg;
    s3_prop_offsets_reg  <= s2_prop_offsets_reg;
    s3_prop_clamp_reg    <= s2_prop_clamp_reg;
    s3_slots_reg         <= s2_slots_reg;
    s3_slot_gens_reg     <= s2_slot_gens_reg;
    s3_sreq_ask_reg      <= s2_sreq_ask_reg;
    s3_sreq_refine_reg   <= s2_sreq_refine_reg;
    s3_sreq_mask_reg     <= s2_sreq_mask_reg;
    s3_sreq_pass_reg     <= s2_sreq_pass_reg;
    s3_xreq_abort_reg    <= s2_xreq_abort_reg;
    s3_xreq_status_reg   <= s2_xreq_status_reg;
    s3_xreq_mask_reg     <= s2_xreq_mask_reg;
  end

  reg  [RRM_OFFSETS_W-1:0] step_offsets_next;
  wire                     clamp_now;
  wire                     prop_clamp_now;

  always @* begin
    if (s3_sel_table_reg) begin
      step_offsets_next = tbl_offsets;
    end else if (s3_sel_proposal_reg) begin
      step_offsets_next = s3_prop_offsets_reg;
    end else if (s3_sel_same_reg) begin
      step_offsets_next = s3_ended_offsets_reg;
    end else begin
      step_offsets_next = {RRM_OFFSETS_W{1'b0}};
    end
  end

  assign clamp_now      = s3_dispatch_reg && s3_sel_table_reg && tbl_clamp;
  assign prop_clamp_now = s3_dispatch_reg && s3_sel_proposal_reg && s3_prop_clamp_reg;

  // A tainted first step re-issues the start record offsets, so the array
  // keeps no word for it and a later read falls back to the start record.
  assign cur_wr_en      = s3_dispatch_reg && !s3_new_first_reg;
  assign cur_wr_addr    = s3_ctx_reg[CTX_AW-1:0];
  assign cur_wr_data    = {s3_clamp_old_reg || clamp_now || prop_clamp_now, step_offsets_next};

  // STEP QUEUE
  wire [    STEPQ_W-1:0] stepq_in;
  wire [    STEPQ_W-1:0] stepq_out;
  wire                   stepq_in_ready;
  wire [OUT_LEVEL_W-1:0] stepq_level;

  assign stepq_in = {
    s3_ctx_reg,
    s3_gen_reg,
    s3_step_num_reg,
    s3_die_reg,
    s3_host_reg,
    s3_pt_reg,
    step_offsets_next,
    s3_mask_reg,
    s3_syn_mask_reg,
    s3_soft_step_reg,
    s3_soft_step_reg ? s3_deadline_reg[RRM_SENSE_W-1:0] : {RRM_SENSE_W{1'b0}},
    s3_soft_step_reg ? s3_slots_reg : {SLOTS_W{1'b0}},
    s3_soft_step_reg ? s3_slot_gens_reg : {SLOT_GENS_W{1'b0}}
  };

  rrm_fifo #(
      .WIDTH(STEPQ_W),
      .DEPTH(CTX_TOTAL)
  ) u_step_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s3_dispatch_reg),
      .in_ready (stepq_in_ready),
      .in_data  (stepq_in),
      .out_valid(step_valid),
      .out_ready(step_ready),
      .out_data (stepq_out),
      .level    (stepq_level)
  );

  assign {step_ctx, step_gen, step_num, step_die, step_host, step_pt, step_offsets, step_mask,
          step_syn_mask, step_soft, step_senses, step_slots, step_slot_gens} = stepq_out;

  // REMOVAL QUEUE
  wire [      RMQ_W-1:0] rmq_out;
  wire                   rmq_in_ready;
  wire [OUT_LEVEL_W-1:0] rmq_level;

  rrm_fifo #(
      .WIDTH(RMQ_W),
      .DEPTH(CTX_TOTAL)
  ) u_rm_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s3_remove_reg),
      .in_ready (rmq_in_ready),
      .in_data  ({s3_ctx_reg, s3_gen_reg}),
      .out_valid(rm_valid),
      .out_ready(rm_ready),
      .out_data (rmq_out),
      .level    (rmq_level)
  );

  assign {rm_ctx, rm_gen} = rmq_out;

  // SIDE OUTPUT REGISTERS
  reg                         cmp_valid_reg;
  reg  [       RRM_CTX_W-1:0] cmp_ctx_reg;
  reg  [       RRM_GEN_W-1:0] cmp_gen_reg;
  reg  [        STATUS_W-1:0] cmp_status_reg;
  reg  [    RRM_CW_COUNT-1:0] cmp_pass_reg;
  reg  [RRM_CPL_METHOD_W-1:0] cmp_method_reg;
  reg                         cmp_hit_reg;
  reg                         cmp_clamp_reg;
  reg                         cmp_untrusted_reg;
  reg  [ RRM_CPL_READS_W-1:0] cmp_reads_reg;
  reg  [      RRM_STEP_W-1:0] cmp_step_reg;
  reg                         cmp_update_reg;
  reg  [      RRM_LEVELS-1:0] cmp_upd_levels_reg;
  reg  [   RRM_OFFSETS_W-1:0] cmp_upd_offsets_reg;
  reg  [    RRM_BLKGEN_W-1:0] cmp_upd_blkgen_reg;
  reg                         exp_valid_reg;
  reg  [       RRM_CTX_W-1:0] exp_ctx_reg;
  reg  [       RRM_GEN_W-1:0] exp_gen_reg;
  reg  [      RRM_STEP_W-1:0] exp_step_reg;
  reg                         exp_open_reg;
  reg                         arm_valid_reg;
  reg  [       RRM_CTX_W-1:0] arm_ctx_reg;
  reg  [      RRM_STEP_W-1:0] arm_step_reg;
  reg                         arm_on_reg;
  reg  [ RRM_USEC_PORT_W-1:0] arm_deadline_reg;
  reg                         vrec_valid_reg;
  reg  [ RRM_VREC_KIND_W-1:0] vrec_kind_reg;
  reg  [       RRM_CTX_W-1:0] vrec_ctx_reg;
  reg  [       RRM_GEN_W-1:0] vrec_gen_reg;
  reg  [      RRM_STEP_W-1:0] vrec_step_reg;
  reg  [        RRM_PT_W-1:0] vrec_pt_reg;
  reg                         vrec_bank_reg;
  reg  [    RRM_METRIC_W-1:0] vrec_metric_reg;
  reg  [      FAILBITS_W-1:0] vrec_failbits_reg;
  reg  [          DISP_W-1:0] vrec_disparity_reg;
  reg  [  RRM_CW_COUNT_W-1:0] vrec_codewords_reg;
  reg  [   RRM_OFFSETS_W-1:0] vrec_offsets_reg;
  reg                         vrec_table_reg;  // a table step was read, this one included
  reg                         sreq_valid_reg;
  reg  [ RRM_SREQ_KIND_W-1:0] sreq_kind_reg;
  reg  [       RRM_CTX_W-1:0] sreq_ctx_reg;
  reg  [       RRM_GEN_W-1:0] sreq_gen_reg;
  reg  [    RRM_CW_COUNT-1:0] sreq_mask_reg;
  reg  [    RRM_CW_COUNT-1:0] sreq_pass_reg;
  reg  [        RRM_PT_W-1:0] sreq_pt_reg;
  reg                         sreq_bank_reg;
  reg  [       RRM_BUF_W-1:0] sreq_buf_reg;
  reg                         xreq_valid_reg;
  reg  [ RRM_XREQ_KIND_W-1:0] xreq_kind_reg;
  reg  [       RRM_CTX_W-1:0] xreq_ctx_reg;
  reg  [       RRM_GEN_W-1:0] xreq_gen_reg;
  reg  [        STATUS_W-1:0] xreq_status_reg;
  reg  [       RRM_DIE_W-1:0] xreq_die_reg;
  reg  [     RRM_PLANE_W-1:0] xreq_plane_reg;
  reg  [     RRM_BLOCK_W-1:0] xreq_block_reg;
  reg  [        RRM_WL_W-1:0] xreq_wl_reg;
  reg  [        RRM_PT_W-1:0] xreq_pt_reg;
  reg  [    RRM_CW_COUNT-1:0] xreq_mask_reg;
  reg  [       RRM_BUF_W-1:0] xreq_buf_reg;
  reg                         xreq_bank_reg;
  reg                         cnt_clamp_reg;
  reg                         cnt_soft_reg;

  // FIRST STEP EXPECTATIONS
  // The first step goes from the cache straight to the scheduler, so its
  // expectation is opened here from the start record. Stage 3 writes go
  // first, which keeps a closing write ahead of the next allocation's open.
  wire [           RMQ_W-1:0] firstq_out;
  wire                        firstq_valid;
  wire                        firstq_pop;
  wire                        firstq_in_ready;
  wire [     OUT_LEVEL_W-1:0] firstq_level;
  wire                        first_in_range;

  assign first_in_range = ({1'b0, result_ctx} < CTX_TOTAL[RRM_CTX_W:0]);
  assign firstq_pop = firstq_valid && !s3_exp_reg;

  rrm_fifo #(
      .WIDTH(RMQ_W),
      .DEPTH(CTX_TOTAL)
  ) u_first_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (result_valid && first_in_range),
      .in_ready (firstq_in_ready),
      .in_data  ({result_ctx, result_gen}),
      .out_valid(firstq_valid),
      .out_ready(firstq_pop),
      .out_data (firstq_out),
      .level    (firstq_level)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      cmp_valid_reg  <= 1'b0;
      exp_valid_reg  <= 1'b0;
      arm_valid_reg  <= 1'b0;
      vrec_valid_reg <= 1'b0;
      sreq_valid_reg <= 1'b0;
      xreq_valid_reg <= 1'b0;
      cnt_clamp_reg  <= 1'b0;
      cnt_soft_reg   <= 1'b0;
    end else begin
      cmp_valid_reg  <= s3_complete_reg;
      exp_valid_reg  <= s3_exp_reg || firstq_valid;
      arm_valid_reg  <= s3_arm_reg;
      vrec_valid_reg <= s3_vrec_reg;
      sreq_valid_reg <= s3_sreq_reg;
      xreq_valid_reg <= s3_xreq_reg;
      cnt_clamp_reg  <= clamp_now;
      cnt_soft_reg   <= s3_sreq_reg && s3_sreq_ask_reg;
    end
  end

  always @(posedge clk) begin
    cmp_ctx_reg         <= s3_ctx_reg;
    cmp_gen_reg         <= s3_gen_reg;
    cmp_status_reg      <= s3_status_reg;
    cmp_pass_reg        <= s3_pass_reg;
    cmp_method_reg      <= s3_method_reg;
    cmp_hit_reg         <= s3_hit_reg;
    cmp_clamp_reg       <= s3_clamp_old_reg;
    cmp_untrusted_reg   <= s3_untrusted_reg;
    cmp_reads_reg       <= s3_reads_reg;
    cmp_step_reg        <= s3_tbl_step_reg;
    cmp_update_reg      <= s3_update_reg;
    cmp_upd_levels_reg  <= tbl_levels;
    cmp_upd_offsets_reg <= s3_ended_offsets_reg;
    cmp_upd_blkgen_reg  <= s3_blkgen_reg;
    if (s3_exp_reg) begin
      exp_ctx_reg  <= s3_ctx_reg;
      exp_gen_reg  <= s3_gen_reg;
      exp_step_reg <= s3_step_num_reg;
      exp_open_reg <= s3_exp_open_reg;
    end else begin
      {exp_ctx_reg, exp_gen_reg} <= firstq_out;
      exp_step_reg <= {RRM_STEP_W{1'b0}};
      exp_open_reg <= 1'b1;
    end
    arm_ctx_reg        <= s3_ctx_reg;
    arm_step_reg       <= s3_arm_step_reg;
    arm_on_reg         <= s3_arm_on_reg;
    arm_deadline_reg   <= s3_deadline_reg;
    vrec_ctx_reg       <= s3_ctx_reg;
    vrec_gen_reg       <= s3_gen_reg;
    vrec_step_reg      <= s3_ev_step_reg;
    vrec_pt_reg        <= s3_pt_reg;
    vrec_bank_reg      <= s3_bank_reg;
    vrec_metric_reg    <= s3_metric_reg;
    vrec_failbits_reg  <= s3_failbits_reg;
    vrec_disparity_reg <= s3_disparity_reg;
    vrec_codewords_reg <= s3_codewords_reg;
    vrec_offsets_reg   <= s3_ended_offsets_reg;
    vrec_table_reg     <= (s3_tbl_step_reg != {RRM_STEP_W{1'b0}});
    if (s3_vrec_start_reg) begin
      vrec_kind_reg <= RRM_VREC_START;
    end else if (s3_vrec_probe_reg) begin
      vrec_kind_reg <= RRM_VREC_PROBE;
    end else begin
      vrec_kind_reg <= RRM_VREC_STEP;
    end
    sreq_ctx_reg <= s3_ctx_reg;
    sreq_gen_reg <= s3_gen_reg;
    if (s3_sreq_ask_reg) begin
      sreq_kind_reg <= RRM_SREQ_ASK;
    end else if (s3_sreq_refine_reg) begin
      sreq_kind_reg <= RRM_SREQ_REFINE;
    end else begin
      sreq_kind_reg <= RRM_SREQ_RELEASE;
    end
    sreq_mask_reg <= s3_sreq_mask_reg;
    sreq_pass_reg <= s3_sreq_pass_reg;
    sreq_pt_reg <= s3_pt_reg;
    sreq_bank_reg <= s3_bank_reg;
    sreq_buf_reg <= xdesc_rd[0+:RRM_BUF_W];
    xreq_kind_reg <= s3_xreq_abort_reg ? RRM_XREQ_ABORT : RRM_XREQ_START;
    xreq_ctx_reg <= s3_ctx_reg;
    xreq_gen_reg <= s3_gen_reg;
    xreq_status_reg <= s3_xreq_status_reg;
    xreq_die_reg <= s3_die_reg;
    {xreq_plane_reg, xreq_block_reg, xreq_wl_reg, xreq_buf_reg} <= xdesc_rd;
    xreq_pt_reg <= s3_pt_reg;
    xreq_mask_reg <= s3_xreq_mask_reg;
    xreq_bank_reg <= s3_bank_reg;
  end

  assign cmp_valid       = cmp_valid_reg;
  assign cmp_ctx         = cmp_ctx_reg;
  assign cmp_gen         = cmp_gen_reg;
  assign cmp_status      = cmp_status_reg;
  assign cmp_pass        = cmp_pass_reg;
  assign cmp_method      = cmp_method_reg;
  assign cmp_hit         = cmp_hit_reg;
  assign cmp_clamp       = cmp_clamp_reg;
  assign cmp_untrusted   = cmp_untrusted_reg;
  assign cmp_reads       = cmp_reads_reg;
  assign cmp_step        = cmp_step_reg;
  assign cmp_update      = cmp_update_reg;
  assign cmp_upd_levels  = cmp_upd_levels_reg;
  assign cmp_upd_offsets = cmp_upd_offsets_reg;
  assign cmp_upd_blkgen  = cmp_upd_blkgen_reg;
  assign exp_valid       = exp_valid_reg;
  assign exp_ctx         = exp_ctx_reg;
  assign exp_gen         = exp_gen_reg;
  assign exp_step        = exp_step_reg;
  assign exp_open        = exp_open_reg;
  assign arm_valid       = arm_valid_reg;
  assign arm_ctx         = arm_ctx_reg;
  assign arm_step        = arm_step_reg;
  assign arm_on          = arm_on_reg;
  assign arm_deadline    = arm_deadline_reg;
  assign vrec_valid      = vrec_valid_reg;
  assign vrec_kind       = vrec_kind_reg;
  assign vrec_ctx        = vrec_ctx_reg;
  assign vrec_gen        = vrec_gen_reg;
  assign vrec_step       = vrec_step_reg;
  assign vrec_pt         = vrec_pt_reg;
  assign vrec_bank       = vrec_bank_reg;
  assign vrec_metric     = vrec_metric_reg;
  assign vrec_failbits   = vrec_failbits_reg;
  assign vrec_disparity  = vrec_disparity_reg;
  assign vrec_codewords  = vrec_codewords_reg;
  assign vrec_offsets    = vrec_offsets_reg;
  assign vrec_table      = vrec_table_reg;
  assign sreq_valid      = sreq_valid_reg;
  assign sreq_kind       = sreq_kind_reg;
  assign sreq_ctx        = sreq_ctx_reg;
  assign sreq_gen        = sreq_gen_reg;
  assign sreq_mask       = sreq_mask_reg;
  assign sreq_pass       = sreq_pass_reg;
  assign sreq_pt         = sreq_pt_reg;
  assign sreq_bank       = sreq_bank_reg;
  assign sreq_buf        = sreq_buf_reg;
  assign xreq_valid      = xreq_valid_reg;
  assign xreq_kind       = xreq_kind_reg;
  assign xreq_ctx        = xreq_ctx_reg;
  assign xreq_gen        = xreq_gen_reg;
  assign xreq_status     = xreq_status_reg;
  assign xreq_die        = xreq_die_reg;
  assign xreq_plane      = xreq_plane_reg;
  assign xreq_block      = xreq_block_reg;
  assign xreq_wl         = xreq_wl_reg;
  assign xreq_pt         = xreq_pt_reg;
  assign xreq_mask       = xreq_mask_reg;
  assign xreq_buf        = xreq_buf_reg;
  assign xreq_bank       = xreq_bank_reg;
  assign cnt_clamp       = cnt_clamp_reg;
  assign cnt_soft        = cnt_soft_reg;

  // Fields carried by the channels that this unit does not read
  wire unused_ok = ^{
    result_die,
    result_host,
    result_pt,
    result_cwmask,
    result_conf,
    dev_soft,
    vprop_fallback,
    stepq_in_ready,
    rmq_in_ready,
    firstq_in_ready,
    firstq_level,
    stepq_level,
    rmq_level,
    sev_level,
    dev_level,
    tev_level,
    abt_level,
    vprop_level,
    sfev_level,
    xev_level
  };

endmodule
