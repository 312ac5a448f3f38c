// Event queues, hold-back and arbitration of the policy engine, up to its decision stage registers.
`include "rrm_widths.vh"

module rrm_policy_intake #(
    parameter integer XOR_EN  = 1,
    parameter integer SOFT_EN = 1
) (
    input wire clk,
    input wire rst_n,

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

    // DECODE EVENTS
    input  wire                     dev_valid,
    output wire                     dev_ready,
    input  wire [   `RRM_CTX_W-1:0] dev_ctx,
    input  wire [   `RRM_GEN_W-1:0] dev_gen,
    input  wire [  `RRM_STEP_W-1:0] dev_step,
    input  wire [`RRM_CW_IDX_W-1:0] dev_cw,
    input  wire [ `RRM_CLASS_W-1:0] dev_class,
    input  wire [  `RRM_CORR_W-1:0] dev_corr,
    input  wire [  `RRM_SYND_W-1:0] dev_synd,
    input  wire [  `RRM_ONES_W-1:0] dev_ones,
    input  wire                     dev_synonly,

    // TIMER EVENTS
    input  wire                   tev_valid,
    output wire                   tev_ready,
    input  wire [ `RRM_CTX_W-1:0] tev_ctx,
    input  wire [ `RRM_GEN_W-1:0] tev_gen,
    input  wire                   tev_kind,
    input  wire [`RRM_STEP_W-1:0] tev_step,

    // ABORTS
    input  wire                  abt_valid,
    output wire                  abt_ready,
    input  wire [`RRM_CTX_W-1:0] abt_ctx,
    input  wire [`RRM_GEN_W-1:0] abt_gen,

    // VALLEY PROPOSALS
    input  wire                         vprop_valid,
    output wire                         vprop_ready,
    input  wire [       `RRM_CTX_W-1:0] vprop_ctx,
    input  wire [       `RRM_GEN_W-1:0] vprop_gen,
    input  wire [`RRM_VPROP_KIND_W-1:0] vprop_kind,
    input  wire [   `RRM_OFFSETS_W-1:0] vprop_offsets,
    input  wire                         vprop_clamp,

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

    // XOR EVENTS
    input  wire                         xev_valid,
    output wire                         xev_ready,
    input  wire [       `RRM_CTX_W-1:0] xev_ctx,
    input  wire [       `RRM_GEN_W-1:0] xev_gen,
    input  wire [  `RRM_XEV_KIND_W-1:0] xev_kind,
    input  wire [`RRM_CPL_STATUS_W-1:0] xev_status,
    input  wire [    `RRM_CW_COUNT-1:0] xev_pass,

    // LATER STAGES
    input wire                  s2_valid,
    input wire [`RRM_CTX_W-1:0] s2_ctx,
    input wire                  s3_valid,
    input wire [`RRM_CTX_W-1:0] s3_ctx,

    // READ STAGE
    output wire                  p_valid,
    output wire [`RRM_CTX_W-1:0] p_ctx,

    // STAGE 1 EVENT
    output wire                         s1_valid,
    output wire                         s1_is_step,
    output wire                         s1_is_decode,
    output wire                         s1_is_timer,
    output wire                         s1_is_abort,
    output wire                         s1_is_proposal,
    output wire                         s1_is_soft,
    output wire                         s1_is_xor,
    output wire [       `RRM_CTX_W-1:0] s1_ctx,
    output wire [       `RRM_GEN_W-1:0] s1_gen,
    output wire [      `RRM_STEP_W-1:0] s1_step,
    output wire [  `RRM_STEP_RES_W-1:0] s1_result,
    output wire                         s1_issued,
    output wire                         s1_data_out,
    output wire [ `RRM_USEC_PORT_W-1:0] s1_deadline,
    output wire [    `RRM_CW_IDX_W-1:0] s1_cw,
    output wire [     `RRM_CLASS_W-1:0] s1_class,
    output wire [      `RRM_CORR_W-1:0] s1_corr,
    output wire [      `RRM_SYND_W-1:0] s1_synd,
    output wire [      `RRM_ONES_W-1:0] s1_ones,
    output wire                         s1_synonly,
    output wire                         s1_decode_timer,
    output wire [`RRM_VPROP_KIND_W-1:0] s1_prop_kind,
    output wire [   `RRM_OFFSETS_W-1:0] s1_prop_offsets,
    output wire                         s1_prop_clamp,
    output wire [ `RRM_SFEV_KIND_W-1:0] s1_sfev_kind,
    output wire [     `RRM_SLOTS_W-1:0] s1_slots,
    output wire [ `RRM_SLOT_GENS_W-1:0] s1_slot_gens,
    output wire [    `RRM_CW_COUNT-1:0] s1_failed,
    output wire [  `RRM_XEV_KIND_W-1:0] s1_xev_kind,
    output wire [`RRM_CPL_STATUS_W-1:0] s1_xev_status,
    output wire [    `RRM_CW_COUNT-1:0] s1_xev_pass
);

  `include "rrm_defs.vh"

  localparam integer IN_DEPTH = 4;
  localparam integer IN_LEVEL_W = $clog2(IN_DEPTH + 1);
  localparam integer STATUS_W = RRM_CPL_STATUS_W;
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
  wire [  SOURCES-1:0] blocked;
  wire [  SOURCES-1:0] request;
  wire [  SOURCES-1:0] grant;
  wire                 grant_valid;

  genvar src;
  generate
    for (src = 0; src < SOURCES; src = src + 1) begin : g_hold
      assign blocked[src] = (p_valid_reg && (head_ctx[src] == p_ctx_reg)) ||
                            (s1_valid_reg && (head_ctx[src] == s1_ctx_reg)) ||
                            (s2_valid && (head_ctx[src] == s2_ctx)) ||
                            (s3_valid && (head_ctx[src] == s3_ctx));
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

  // STAGE 1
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

  // OUTPUTS
  assign p_valid         = p_valid_reg;
  assign p_ctx           = p_ctx_reg;
  assign s1_valid        = s1_valid_reg;
  assign s1_is_step      = s1_source_reg[SRC_STEP];
  assign s1_is_decode    = s1_source_reg[SRC_DECODE];
  assign s1_is_timer     = s1_source_reg[SRC_TIMER];
  assign s1_is_abort     = s1_source_reg[SRC_ABORT];
  assign s1_is_proposal  = s1_source_reg[SRC_VALLEY];
  assign s1_is_soft      = s1_source_reg[SRC_SOFT];
  assign s1_is_xor       = s1_source_reg[SRC_XOR];
  assign s1_ctx          = s1_ctx_reg;
  assign s1_gen          = s1_gen_reg;
  assign s1_step         = s1_step_reg;
  assign s1_result       = s1_result_reg;
  assign s1_issued       = s1_issued_reg;
  assign s1_data_out     = s1_data_out_reg;
  assign s1_deadline     = s1_deadline_reg;
  assign s1_cw           = s1_cw_reg;
  assign s1_class        = s1_class_reg;
  assign s1_corr         = s1_corr_reg;
  assign s1_synd         = s1_synd_reg;
  assign s1_ones         = s1_ones_reg;
  assign s1_synonly      = s1_synonly_reg;
  assign s1_decode_timer = s1_decode_timer_reg;
  assign s1_prop_kind    = s1_prop_kind_reg;
  assign s1_prop_offsets = s1_prop_offsets_reg;
  assign s1_prop_clamp   = s1_prop_clamp_reg;
  assign s1_sfev_kind    = s1_sfev_kind_reg;
  assign s1_slots        = s1_slots_reg;
  assign s1_slot_gens    = s1_slot_gens_reg;
  assign s1_failed       = s1_failed_reg;
  assign s1_xev_kind     = s1_xev_kind_reg;
  assign s1_xev_status   = s1_xev_status_reg;
  assign s1_xev_pass     = s1_xev_pass_reg;

  // Queue levels are not read here
  wire unused_ok = ^{sev_level, dev_level, tev_level, abt_level, vprop_level, sfev_level, xev_level};

endmodule
