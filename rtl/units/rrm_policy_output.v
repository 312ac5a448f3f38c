// Output stage of the policy engine: stage 3, the step, removal and first-step queues and the side outputs.
`include "rrm_widths.vh"

module rrm_policy_output #(
    parameter integer CTX_TOTAL = 272
) (
    input wire clk,
    input wire rst_n,

    // LOOKUP RESULTS
    input wire                  result_valid,
    input wire [`RRM_CTX_W-1:0] result_ctx,
    input wire [`RRM_GEN_W-1:0] result_gen,

    // STAGE 2
    input wire                         s2_valid,
    input wire [       `RRM_CTX_W-1:0] s2_ctx,
    input wire [       `RRM_GEN_W-1:0] s2_gen,
    input wire [      `RRM_STEP_W-1:0] s2_ev_step,
    input wire                         s2_dispatch,
    input wire                         s2_sel_table,
    input wire                         s2_sel_same,
    input wire                         s2_sel_proposal,
    input wire                         s2_soft_step,
    input wire                         s2_new_first,
    input wire [      `RRM_STEP_W-1:0] s2_step_num,
    input wire [       `RRM_DIE_W-1:0] s2_die,
    input wire                         s2_host,
    input wire [        `RRM_PT_W-1:0] s2_pt,
    input wire                         s2_bank,
    input wire [    `RRM_CW_COUNT-1:0] s2_mask,
    input wire [    `RRM_CW_COUNT-1:0] s2_job_mask,
    input wire                         s2_remove,
    input wire                         s2_complete,
    input wire [`RRM_CPL_STATUS_W-1:0] s2_status,
    input wire [    `RRM_CW_COUNT-1:0] s2_pass,
    input wire [`RRM_CPL_METHOD_W-1:0] s2_method,
    input wire                         s2_hit,
    input wire                         s2_untrusted,
    input wire [ `RRM_CPL_READS_W-1:0] s2_reads,
    input wire [      `RRM_STEP_W-1:0] s2_tbl_step,
    input wire [    `RRM_BLKGEN_W-1:0] s2_blkgen,
    input wire                         s2_exp_open,
    input wire                         s2_arm,
    input wire                         s2_arm_on,
    input wire [      `RRM_STEP_W-1:0] s2_arm_step,
    input wire                         s2_arm_drain,
    input wire [ `RRM_USEC_PORT_W-1:0] s2_deadline,
    input wire                         s2_vrec,
    input wire                         s2_vrec_start,
    input wire                         s2_vrec_probe,
    input wire [    `RRM_METRIC_W-1:0] s2_metric,
    input wire [  `RRM_FAILBITS_W-1:0] s2_failbits,
    input wire [ `RRM_DISPARITY_W-1:0] s2_disparity,
    input wire [    `RRM_CW_COUNT-1:0] s2_fixed,
    input wire [   `RRM_OFFSETS_W-1:0] s2_ended_offsets,
    input wire [`RRM_HC_OFFSETS_W-1:0] s2_start_offsets,
    input wire [`RRM_TEMP_TERMS_W-1:0] s2_start_temp,
    input wire                         s2_clamp_old,
    input wire [   `RRM_OFFSETS_W-1:0] s2_prop_offsets,
    input wire                         s2_prop_clamp,
    input wire [     `RRM_SLOTS_W-1:0] s2_slots,
    input wire [ `RRM_SLOT_GENS_W-1:0] s2_slot_gens,
    input wire                         s2_sreq,
    input wire                         s2_sreq_ask,
    input wire                         s2_sreq_refine,
    input wire [    `RRM_CW_COUNT-1:0] s2_sreq_mask,
    input wire [    `RRM_CW_COUNT-1:0] s2_sreq_pass,
    input wire                         s2_xreq,
    input wire                         s2_xreq_abort,
    input wire [`RRM_CPL_STATUS_W-1:0] s2_xreq_status,
    input wire [    `RRM_CW_COUNT-1:0] s2_xreq_mask,

    // TABLE AND STRIPE WORDS
    input wire [`RRM_OFFSETS_W-1:0] tbl_offsets,
    input wire                      tbl_clamp,
    input wire [   `RRM_LEVELS-1:0] tbl_levels,
    input wire [`RRM_OFFSETS_W-1:0] defaults_offsets,
    input wire                      defaults_clamp,
    input wire [  `RRM_PLANE_W-1:0] xdesc_plane,
    input wire [  `RRM_BLOCK_W-1:0] xdesc_block,
    input wire [     `RRM_WL_W-1:0] xdesc_wl,
    input wire [    `RRM_BUF_W-1:0] xdesc_buf,

    // STAGE 3 AND CURRENT STEP OFFSETS
    output wire                         s3_valid,
    output wire [       `RRM_CTX_W-1:0] s3_ctx,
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
    output wire [`RRM_HC_OFFSETS_W-1:0] cmp_upd_offsets,
    output wire [    `RRM_BLKGEN_W-1:0] cmp_upd_blkgen,

    // COUNTS
    output wire cnt_clamp,
    output wire cnt_pred_clamp_defaults,
    output wire cnt_soft,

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
    output wire                         xreq_bank
);

  `include "rrm_defs.vh"

  localparam integer CTX_AW = $clog2(CTX_TOTAL);
  localparam integer OUT_LEVEL_W = $clog2(CTX_TOTAL + 1);
  localparam integer STATUS_W = RRM_CPL_STATUS_W;
  localparam integer DISP_W = `RRM_DISPARITY_W;
  localparam integer FAILBITS_W = `RRM_FAILBITS_W;
  localparam integer SLOTS_W = `RRM_SLOTS_W;
  localparam integer SLOT_GENS_W = `RRM_SLOT_GENS_W;
  localparam integer STEPQ_W = RRM_CTX_W + RRM_GEN_W + RRM_STEP_W + RRM_DIE_W + 1 + RRM_PT_W +
      RRM_OFFSETS_W + 2 * RRM_CW_COUNT + 1 + RRM_SENSE_W + SLOTS_W + SLOT_GENS_W;
  localparam integer RMQ_W = RRM_CTX_W + RRM_GEN_W;
  localparam integer TERM_W = RRM_TEMP_TERMS_W / RRM_LEVELS;

  // STAGE 2 DERIVED FIELDS
  // The syndrome-only mask, the cache update flag and the expectation write
  // follow from stage 2 words, which keeps them off the state read loop. A
  // completing job keeps the stage of its last step, so the method stands in
  // for it.
  wire [RRM_CW_COUNT-1:0] s2_syn_mask;
  wire                    s2_update;
  wire                    s2_first_update;
  wire                    s2_exp;

  assign s2_syn_mask = s2_soft_step ? {RRM_CW_COUNT{1'b0}} : (s2_job_mask & ~s2_mask);
  assign s2_update = s2_complete && (s2_status == RRM_ST_OK) &&
      (s2_method != RRM_METHOD_XOR) && (s2_method != RRM_METHOD_SOFT) &&
      (s2_hit || (s2_method != RRM_METHOD_FIRST));
  assign s2_exp = s2_dispatch || s2_complete;

  // A first-read pass after a hit sends the start record's offsets, the zone
  // entry's own, in place of the offsets that the read used.
  assign s2_first_update = s2_update && (s2_method == RRM_METHOD_FIRST);

  // CACHE UPDATE LEVELS
  // Every other update takes the job's temperature term off the offsets that
  // recovered it. Both lie in the 7-bit range, so the 8-bit difference never
  // saturates.
  reg     [RRM_HC_OFFSETS_W-1:0] s2_upd_offsets;
  reg     [    RRM_HC_OFS_W-1:0] upd_read;
  reg     [    RRM_HC_OFS_W-1:0] upd_term;
  integer                        upd_level;

  always @* begin
    s2_upd_offsets = {RRM_HC_OFFSETS_W{1'b0}};
    upd_read       = {RRM_HC_OFS_W{1'b0}};
    upd_term       = {RRM_HC_OFS_W{1'b0}};
    for (upd_level = 0; upd_level < RRM_LEVELS; upd_level = upd_level + 1) begin
      upd_read = {
        {(RRM_HC_OFS_W - RRM_OFS_W) {s2_ended_offsets[upd_level*RRM_OFS_W+RRM_OFS_W-1]}},
        s2_ended_offsets[upd_level*RRM_OFS_W+:RRM_OFS_W]
      };
      upd_term = {
        {(RRM_HC_OFS_W - TERM_W) {s2_start_temp[upd_level*TERM_W+TERM_W-1]}},
        s2_start_temp[upd_level*TERM_W+:TERM_W]
      };
      s2_upd_offsets[upd_level*RRM_HC_OFS_W+:RRM_HC_OFS_W] = upd_read - upd_term;
    end
    if (s2_first_update) begin
      s2_upd_offsets = s2_start_offsets;
    end
  end

  // STAGE 3: OUTPUTS
  reg                            s3_valid_reg;
  reg     [       RRM_CTX_W-1:0] s3_ctx_reg;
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
  reg     [RRM_HC_OFFSETS_W-1:0] s3_upd_offsets_reg;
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
  reg                            s3_arm_drain_reg;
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
      s2_codewords = s2_codewords + {{(RRM_CW_COUNT_W - 1) {1'b0}}, s2_fixed[cw]};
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
      s3_valid_reg    <= s2_valid;
      s3_dispatch_reg <= s2_dispatch;
      s3_remove_reg   <= s2_remove;
      s3_complete_reg <= s2_complete;
      s3_exp_reg      <= s2_exp;
      s3_arm_reg      <= s2_arm;
      s3_vrec_reg     <= s2_vrec;
      s3_sreq_reg     <= s2_sreq;
      s3_xreq_reg     <= s2_xreq;
    end
  end

  always @(posedge clk) begin
    s3_ctx_reg           <= s2_ctx;
    s3_gen_reg           <= s2_gen;
    s3_ev_step_reg       <= s2_ev_step;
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
    s3_bank_reg          <= s2_bank;
    s3_mask_reg          <= s2_mask;
    s3_syn_mask_reg      <= s2_syn_mask;
    s3_status_reg        <= s2_status;
    s3_pass_reg          <= s2_pass;
    s3_method_reg        <= s2_method;
    s3_hit_reg           <= s2_hit;
    s3_untrusted_reg     <= s2_untrusted;
    s3_reads_reg         <= s2_reads;
    s3_tbl_step_reg      <= s2_tbl_step;
    s3_update_reg        <= s2_update;
    s3_blkgen_reg        <= s2_blkgen;
    s3_exp_open_reg      <= s2_exp_open;
    s3_arm_on_reg        <= s2_arm_on;
    s3_arm_drain_reg     <= s2_arm_drain;
    s3_deadline_reg      <= s2_deadline;
    s3_vrec_start_reg    <= s2_vrec_start;
    s3_vrec_probe_reg    <= s2_vrec_probe;
    s3_metric_reg        <= s2_metric;
    s3_failbits_reg      <= s2_failbits;
    s3_disparity_reg     <= s2_disparity;
    s3_codewords_reg     <= s2_codewords;
    s3_ended_offsets_reg <= s2_ended_offsets;
    s3_upd_offsets_reg   <= s2_upd_offsets;
    s3_clamp_old_reg     <= s2_clamp_old;
    s3_prop_offsets_reg  <= s2_prop_offsets;
    s3_prop_clamp_reg    <= s2_prop_clamp;
    s3_slots_reg         <= s2_slots;
    s3_slot_gens_reg     <= s2_slot_gens;
    s3_sreq_ask_reg      <= s2_sreq_ask;
    s3_sreq_refine_reg   <= s2_sreq_refine;
    s3_sreq_mask_reg     <= s2_sreq_mask;
    s3_sreq_pass_reg     <= s2_sreq_pass;
    s3_xreq_abort_reg    <= s2_xreq_abort;
    s3_xreq_status_reg   <= s2_xreq_status;
    s3_xreq_mask_reg     <= s2_xreq_mask;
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
  reg  [RRM_HC_OFFSETS_W-1:0] cmp_upd_offsets_reg;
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
  reg                         arm_drain_reg;
  reg                         vrec_valid_reg;
  reg  [ RRM_VREC_KIND_W-1:0] vrec_kind_reg;
  reg  [       RRM_CTX_W-1:0] vrec_ctx_reg;
  reg  [       RRM_GEN_W-1:0] vrec_gen_reg;
  reg  [      RRM_STEP_W-1:0] vrec_step_reg;
  reg  [        RRM_PT_W-1:0] vrec_pt_reg;
  reg                         vrec_bank_reg;
  reg                         vrec_table_reg;  // a table step was read, this one included
  reg  [    RRM_METRIC_W-1:0] vrec_metric_reg;
  reg  [      FAILBITS_W-1:0] vrec_failbits_reg;
  reg  [          DISP_W-1:0] vrec_disparity_reg;
  reg  [  RRM_CW_COUNT_W-1:0] vrec_codewords_reg;
  reg  [   RRM_OFFSETS_W-1:0] vrec_offsets_reg;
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
  reg                         pred_clamp_reg;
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
      pred_clamp_reg <= 1'b0;
      cnt_soft_reg   <= 1'b0;
    end else begin
      cmp_valid_reg  <= s3_complete_reg;
      exp_valid_reg  <= s3_exp_reg || firstq_valid;
      arm_valid_reg  <= s3_arm_reg;
      vrec_valid_reg <= s3_vrec_reg;
      sreq_valid_reg <= s3_sreq_reg;
      xreq_valid_reg <= s3_xreq_reg;
      cnt_clamp_reg  <= clamp_now;
      pred_clamp_reg <= pred_clamp_now;
      cnt_soft_reg   <= s3_sreq_reg && s3_sreq_ask_reg;
    end
  end

  assign cnt_pred_clamp_defaults = pred_clamp_reg;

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
    cmp_upd_offsets_reg <= s3_upd_offsets_reg;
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
    arm_drain_reg      <= s3_arm_drain_reg;
    vrec_ctx_reg       <= s3_ctx_reg;
    vrec_gen_reg       <= s3_gen_reg;
    vrec_step_reg      <= s3_ev_step_reg;
    vrec_pt_reg        <= s3_pt_reg;
    vrec_bank_reg      <= s3_bank_reg;
    vrec_table_reg     <= (s3_tbl_step_reg != {RRM_STEP_W{1'b0}});
    vrec_metric_reg    <= s3_metric_reg;
    vrec_failbits_reg  <= s3_failbits_reg;
    vrec_disparity_reg <= s3_disparity_reg;
    vrec_codewords_reg <= s3_codewords_reg;
    vrec_offsets_reg   <= s3_ended_offsets_reg;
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
    sreq_buf_reg <= xdesc_buf;
    xreq_kind_reg <= s3_xreq_abort_reg ? RRM_XREQ_ABORT : RRM_XREQ_START;
    xreq_ctx_reg <= s3_ctx_reg;
    xreq_gen_reg <= s3_gen_reg;
    xreq_status_reg <= s3_xreq_status_reg;
    xreq_die_reg <= s3_die_reg;
    xreq_plane_reg <= xdesc_plane;
    xreq_block_reg <= xdesc_block;
    xreq_wl_reg <= xdesc_wl;
    xreq_buf_reg <= xdesc_buf;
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
  assign arm_drain       = arm_drain_reg;
  assign vrec_valid      = vrec_valid_reg;
  assign vrec_kind       = vrec_kind_reg;
  assign vrec_ctx        = vrec_ctx_reg;
  assign vrec_gen        = vrec_gen_reg;
  assign vrec_step       = vrec_step_reg;
  assign vrec_pt         = vrec_pt_reg;
  assign vrec_bank       = vrec_bank_reg;
  assign vrec_table      = vrec_table_reg;
  assign vrec_metric     = vrec_metric_reg;
  assign vrec_failbits   = vrec_failbits_reg;
  assign vrec_disparity  = vrec_disparity_reg;
  assign vrec_codewords  = vrec_codewords_reg;
  assign vrec_offsets    = vrec_offsets_reg;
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
  assign s3_valid        = s3_valid_reg;
  assign s3_ctx          = s3_ctx_reg;

  // Queue room is checked by assertions, and levels are not read here
  wire unused_ok = ^{
    stepq_in_ready, rmq_in_ready, firstq_in_ready, stepq_level, rmq_level, firstq_level
  };

endmodule
