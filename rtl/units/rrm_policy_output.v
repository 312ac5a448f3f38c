// Output stage of the policy engine: stage 3 of the step path, the step and removal queues,
// decode expectations, timer arms and clamp counts.
`include "rrm_widths.vh"

module rrm_policy_output #(
    parameter integer CTX_TOTAL = 272
) (
    input wire clk,
    input wire rst_n,

    // STAGE 2
    input wire                        s2_valid,
    input wire [      `RRM_CTX_W-1:0] s2_ctx,
    input wire [      `RRM_GEN_W-1:0] s2_gen,
    input wire                        s2_dispatch,
    input wire                        s2_sel_table,
    input wire                        s2_sel_same,
    input wire                        s2_sel_proposal,
    input wire                        s2_soft_step,
    input wire                        s2_new_first,
    input wire [     `RRM_STEP_W-1:0] s2_step_num,
    input wire [      `RRM_DIE_W-1:0] s2_die,
    input wire                        s2_host,
    input wire [       `RRM_PT_W-1:0] s2_pt,
    input wire [   `RRM_CW_COUNT-1:0] s2_mask,
    input wire [   `RRM_CW_COUNT-1:0] s2_fixed,
    input wire                        s2_remove,
    input wire                        s2_complete,
    input wire                        s2_exp_open,
    input wire                        s2_arm,
    input wire                        s2_arm_on,
    input wire [     `RRM_STEP_W-1:0] s2_arm_step,
    input wire                        s2_arm_drain,
    input wire [`RRM_USEC_PORT_W-1:0] s2_deadline,
    input wire [  `RRM_OFFSETS_W-1:0] s2_ended_offsets,
    input wire                        s2_clamp_old,
    input wire [  `RRM_OFFSETS_W-1:0] s2_prop_offsets,
    input wire                        s2_prop_clamp,
    input wire [    `RRM_SLOTS_W-1:0] s2_slots,
    input wire [`RRM_SLOT_GENS_W-1:0] s2_slot_gens,

    // TABLE WORDS
    input wire [`RRM_OFFSETS_W-1:0] tbl_offsets,
    input wire                      tbl_clamp,
    input wire [`RRM_OFFSETS_W-1:0] defaults_offsets,
    input wire                      defaults_clamp,

    // STAGE 3 AND CURRENT STEP OFFSETS
    output wire                         s3_valid,
    output wire [       `RRM_CTX_W-1:0] s3_ctx,
    output wire [       `RRM_GEN_W-1:0] s3_gen,
    output wire [       `RRM_DIE_W-1:0] s3_die,
    output wire [        `RRM_PT_W-1:0] s3_pt,
    output wire                         s3_clamp_old,
    output wire [   `RRM_OFFSETS_W-1:0] s3_ended_offsets,
    output wire                         cur_wr_en,
    output wire [$clog2(CTX_TOTAL)-1:0] cur_wr_addr,
    output wire [     `RRM_OFFSETS_W:0] cur_wr_data,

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

    // REMOVAL REQUESTS
    output wire                  rm_valid,
    input  wire                  rm_ready,
    output wire [`RRM_CTX_W-1:0] rm_ctx,
    output wire [`RRM_GEN_W-1:0] rm_gen,

    // DECODE EXPECTATIONS
    output wire                   exp_valid,
    output wire [ `RRM_CTX_W-1:0] exp_ctx,
    output wire [ `RRM_GEN_W-1:0] exp_gen,
    output wire [`RRM_STEP_W-1:0] exp_step,
    output wire                   exp_open,

    // DECODE TIMER ARM
    output wire                        arm_valid,
    output wire [      `RRM_CTX_W-1:0] arm_ctx,
    output wire [     `RRM_STEP_W-1:0] arm_step,
    output wire                        arm_on,
    output wire [`RRM_USEC_PORT_W-1:0] arm_deadline,
    output wire                        arm_drain,

    // COUNTS
    output wire cnt_clamp,
    output wire cnt_pred_clamp_defaults
);

  `include "rrm_defs.vh"

  localparam integer CTX_AW = $clog2(CTX_TOTAL);
  localparam integer OUT_LEVEL_W = $clog2(CTX_TOTAL + 1);
  localparam integer SLOTS_W = `RRM_SLOTS_W;
  localparam integer SLOT_GENS_W = `RRM_SLOT_GENS_W;
  localparam integer STEPQ_W = RRM_CTX_W + RRM_GEN_W + RRM_STEP_W + RRM_DIE_W + 1 + RRM_PT_W +
      RRM_OFFSETS_W + 2 * RRM_CW_COUNT + 1 + RRM_SENSE_W + SLOTS_W + SLOT_GENS_W;
  localparam integer RMQ_W = RRM_CTX_W + RRM_GEN_W;

  // STAGE 2 DERIVED FIELDS
  // The syndrome-only mask and the expectation write follow from stage 2 words,
  // which keeps them off the state read loop. Only codewords of the fixed set
  // that have passed since are decoded syndrome-only, and a codeword that
  // passed at the first read is left out.
  wire [RRM_CW_COUNT-1:0] s2_syn_mask;
  wire                    s2_exp;

  assign s2_syn_mask = s2_soft_step ? {RRM_CW_COUNT{1'b0}} : (s2_fixed & ~s2_mask);
  assign s2_exp = s2_dispatch || s2_complete;

  // STAGE 3: OUTPUTS
  reg                       s3_valid_reg;
  reg [      RRM_CTX_W-1:0] s3_ctx_reg;
  reg                       s3_dispatch_reg;
  reg                       s3_sel_table_reg;
  reg                       s3_sel_same_reg;
  reg                       s3_sel_proposal_reg;
  reg                       s3_soft_step_reg;
  reg                       s3_new_first_reg;
  reg [      RRM_GEN_W-1:0] s3_gen_reg;
  reg [     RRM_STEP_W-1:0] s3_arm_step_reg;
  reg [     RRM_STEP_W-1:0] s3_step_num_reg;
  reg [      RRM_DIE_W-1:0] s3_die_reg;
  reg                       s3_host_reg;
  reg [       RRM_PT_W-1:0] s3_pt_reg;
  reg [   RRM_CW_COUNT-1:0] s3_mask_reg;
  reg [   RRM_CW_COUNT-1:0] s3_syn_mask_reg;
  reg                       s3_remove_reg;
  reg                       s3_exp_reg;
  reg                       s3_exp_open_reg;
  reg                       s3_arm_reg;
  reg                       s3_arm_on_reg;
  reg                       s3_arm_drain_reg;
  reg [RRM_USEC_PORT_W-1:0] s3_deadline_reg;
  reg [  RRM_OFFSETS_W-1:0] s3_ended_offsets_reg;
  reg                       s3_clamp_old_reg;
  reg [  RRM_OFFSETS_W-1:0] s3_prop_offsets_reg;
  reg                       s3_prop_clamp_reg;
  reg [        SLOTS_W-1:0] s3_slots_reg;
  reg [    SLOT_GENS_W-1:0] s3_slot_gens_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg    <= 1'b0;
      s3_dispatch_reg <= 1'b0;
      s3_remove_reg   <= 1'b0;
      s3_exp_reg      <= 1'b0;
      s3_arm_reg      <= 1'b0;
    end else begin
      s3_valid_reg    <= s2_valid;
      s3_dispatch_reg <= s2_dispatch;
      s3_remove_reg   <= s2_remove;
      s3_exp_reg      <= s2_exp;
      s3_arm_reg      <= s2_arm;
    end
  end

  always @(posedge clk) begin
    s3_ctx_reg           <= s2_ctx;
    s3_gen_reg           <= s2_gen;
    s3_arm_step_reg      <= s2_arm_step;
    s3_sel_table_reg     <= s2_sel_table;
    s3_sel_same_reg      <= s2_sel_same;
    s3_sel_proposal_reg  <= s2_sel_proposal;
    s3_soft_step_reg     <= s2_soft_step;
    s3_new_first_reg     <= s2_new_first;
    s3_step_num_reg      <= s2_step_num;
    s3_die_reg           <= s2_die;
    s3_host_reg          <= s2_host;
    s3_pt_reg            <= s2_pt;
    s3_mask_reg          <= s2_mask;
    s3_syn_mask_reg      <= s2_syn_mask;
    s3_exp_open_reg      <= s2_exp_open;
    s3_arm_on_reg        <= s2_arm_on;
    s3_arm_drain_reg     <= s2_arm_drain;
    s3_deadline_reg      <= s2_deadline;
    s3_ended_offsets_reg <= s2_ended_offsets;
    s3_clamp_old_reg     <= s2_clamp_old;
    s3_prop_offsets_reg  <= s2_prop_offsets;
    s3_prop_clamp_reg    <= s2_prop_clamp;
    s3_slots_reg         <= s2_slots;
    s3_slot_gens_reg     <= s2_slot_gens;
  end

  reg  [RRM_OFFSETS_W-1:0] step_offsets_next;
  wire                     defaults_step;
  wire                     clamp_now;
  wire                     prop_clamp_now;
  wire                     pred_clamp_now;

  // A dispatch with no source selected is the read at the defaults
  assign defaults_step = !s3_sel_table_reg && !s3_sel_proposal_reg && !s3_sel_same_reg;

  always @* begin
    if (s3_sel_table_reg) begin
      step_offsets_next = tbl_offsets;
    end else if (s3_sel_proposal_reg) begin
      step_offsets_next = s3_prop_offsets_reg;
    end else if (s3_sel_same_reg) begin
      step_offsets_next = s3_ended_offsets_reg;
    end else begin
      step_offsets_next = defaults_offsets;
    end
  end

  assign clamp_now      = s3_dispatch_reg && s3_sel_table_reg && tbl_clamp;
  assign prop_clamp_now = s3_dispatch_reg && s3_sel_proposal_reg && s3_prop_clamp_reg;

  // A clamped read at the defaults is a prediction clamp, so it counts apart
  // and never reaches the array's clamp flag, which becomes the completion's
  // clamp bit. A repeat after a taint takes its offsets from the array and is
  // not counted again.
  assign pred_clamp_now = s3_dispatch_reg && defaults_step && defaults_clamp;

  // A tainted first step re-issues the first read's offsets, so the array
  // keeps no word for it and a later read falls back to the first read's.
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
  reg                       exp_valid_reg;
  reg [      RRM_CTX_W-1:0] exp_ctx_reg;
  reg [      RRM_GEN_W-1:0] exp_gen_reg;
  reg [     RRM_STEP_W-1:0] exp_step_reg;
  reg                       exp_open_reg;
  reg                       arm_valid_reg;
  reg [      RRM_CTX_W-1:0] arm_ctx_reg;
  reg [     RRM_STEP_W-1:0] arm_step_reg;
  reg                       arm_on_reg;
  reg [RRM_USEC_PORT_W-1:0] arm_deadline_reg;
  reg                       arm_drain_reg;
  reg                       cnt_clamp_reg;
  reg                       pred_clamp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      exp_valid_reg  <= 1'b0;
      arm_valid_reg  <= 1'b0;
      cnt_clamp_reg  <= 1'b0;
      pred_clamp_reg <= 1'b0;
    end else begin
      exp_valid_reg  <= s3_exp_reg;
      arm_valid_reg  <= s3_arm_reg;
      cnt_clamp_reg  <= clamp_now;
      pred_clamp_reg <= pred_clamp_now;
    end
  end

  assign cnt_pred_clamp_defaults = pred_clamp_reg;

  always @(posedge clk) begin
    exp_ctx_reg      <= s3_ctx_reg;
    exp_gen_reg      <= s3_gen_reg;
    exp_step_reg     <= s3_step_num_reg;
    exp_open_reg     <= s3_exp_open_reg;
    arm_ctx_reg      <= s3_ctx_reg;
    arm_step_reg     <= s3_arm_step_reg;
    arm_on_reg       <= s3_arm_on_reg;
    arm_deadline_reg <= s3_deadline_reg;
    arm_drain_reg    <= s3_arm_drain_reg;
  end

  assign exp_valid        = exp_valid_reg;
  assign exp_ctx          = exp_ctx_reg;
  assign exp_gen          = exp_gen_reg;
  assign exp_step         = exp_step_reg;
  assign exp_open         = exp_open_reg;
  assign arm_valid        = arm_valid_reg;
  assign arm_ctx          = arm_ctx_reg;
  assign arm_step         = arm_step_reg;
  assign arm_on           = arm_on_reg;
  assign arm_deadline     = arm_deadline_reg;
  assign arm_drain        = arm_drain_reg;
  assign cnt_clamp        = cnt_clamp_reg;
  assign s3_valid         = s3_valid_reg;
  assign s3_ctx           = s3_ctx_reg;
  assign s3_gen           = s3_gen_reg;
  assign s3_die           = s3_die_reg;
  assign s3_pt            = s3_pt_reg;
  assign s3_clamp_old     = s3_clamp_old_reg;
  assign s3_ended_offsets = s3_ended_offsets_reg;

  // Queue room is checked by assertions, and levels are not read here
  wire unused_ok = ^{stepq_in_ready, rmq_in_ready, stepq_level, rmq_level};

endmodule
