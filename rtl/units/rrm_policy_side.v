// Side records of the policy engine, from stage 2 to their output registers.
`include "rrm_widths.vh"

module rrm_policy_side (
    input wire clk,
    input wire rst_n,

    // STAGE 2
    input wire [      `RRM_STEP_W-1:0] s2_ev_step,
    input wire                         s2_bank,
    input wire                         s2_complete,
    input wire [`RRM_CPL_STATUS_W-1:0] s2_status,
    input wire [    `RRM_CW_COUNT-1:0] s2_pass,
    input wire [`RRM_CPL_METHOD_W-1:0] s2_method,
    input wire                         s2_hit,
    input wire                         s2_untrusted,
    input wire [ `RRM_CPL_READS_W-1:0] s2_reads,
    input wire [      `RRM_STEP_W-1:0] s2_tbl_step,
    input wire [    `RRM_BLKGEN_W-1:0] s2_blkgen,
    input wire                         s2_no_update,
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
    input wire                         s2_sreq,
    input wire                         s2_sreq_ask,
    input wire                         s2_sreq_again,
    input wire                         s2_sreq_refine,
    input wire [    `RRM_CW_COUNT-1:0] s2_sreq_mask,
    input wire [    `RRM_CW_COUNT-1:0] s2_sreq_pass,
    input wire                         s2_xreq,
    input wire                         s2_xreq_abort,
    input wire [`RRM_CPL_STATUS_W-1:0] s2_xreq_status,
    input wire [    `RRM_CW_COUNT-1:0] s2_xreq_mask,

    // STAGE 3 WORDS FROM THE OUTPUT STAGE
    input wire [    `RRM_CTX_W-1:0] s3_ctx,
    input wire [    `RRM_GEN_W-1:0] s3_gen,
    input wire [    `RRM_DIE_W-1:0] s3_die,
    input wire [     `RRM_PT_W-1:0] s3_pt,
    input wire                      s3_clamp_old,
    input wire [`RRM_OFFSETS_W-1:0] s3_ended_offsets,

    // TABLE AND STRIPE WORDS
    input wire [ `RRM_LEVELS-1:0] tbl_levels,
    input wire [`RRM_PLANE_W-1:0] xdesc_plane,
    input wire [`RRM_BLOCK_W-1:0] xdesc_block,
    input wire [   `RRM_WL_W-1:0] xdesc_wl,
    input wire [  `RRM_BUF_W-1:0] xdesc_buf,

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

    // SOFT ASK COUNT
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

  localparam integer STATUS_W = RRM_CPL_STATUS_W;
  localparam integer DISP_W = `RRM_DISPARITY_W;
  localparam integer FAILBITS_W = `RRM_FAILBITS_W;
  localparam integer TERM_W = RRM_TEMP_TERMS_W / RRM_LEVELS;

  // STAGE 2 DERIVED FIELDS
  // The cache update flag follows from stage 2 words, which keeps it off the
  // state read loop. A completing job keeps the stage of its last step, so the
  // method stands in for it. A search cut short after every codeword passed
  // flags its completion, because its last step is not the estimate.
  wire s2_update;
  wire s2_first_update;

  assign s2_update = s2_complete && (s2_status == RRM_ST_OK) && !s2_no_update &&
      (s2_method != RRM_METHOD_XOR) && (s2_method != RRM_METHOD_SOFT) &&
      (s2_hit || (s2_method != RRM_METHOD_FIRST));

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

  // STAGE 3: RECORD FIELDS
  reg     [      RRM_STEP_W-1:0] s3_ev_step_reg;
  reg                            s3_bank_reg;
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
  reg                            s3_vrec_reg;
  reg                            s3_vrec_start_reg;
  reg                            s3_vrec_probe_reg;
  reg     [    RRM_METRIC_W-1:0] s3_metric_reg;
  reg     [      FAILBITS_W-1:0] s3_failbits_reg;
  reg     [          DISP_W-1:0] s3_disparity_reg;
  reg     [  RRM_CW_COUNT_W-1:0] s3_codewords_reg;
  reg                            s3_sreq_reg;
  reg                            s3_sreq_ask_reg;
  reg                            s3_sreq_again_reg;
  reg                            s3_sreq_refine_reg;
  reg     [    RRM_CW_COUNT-1:0] s3_sreq_mask_reg;
  reg     [    RRM_CW_COUNT-1:0] s3_sreq_pass_reg;
  reg                            s3_xreq_reg;
  reg                            s3_xreq_abort_reg;
  reg     [        STATUS_W-1:0] s3_xreq_status_reg;
  reg     [    RRM_CW_COUNT-1:0] s3_xreq_mask_reg;

  // Codewords of the fixed set, counted after the decision's register
  reg     [  RRM_CW_COUNT_W-1:0] s2_codewords;
  integer                        cw;

  always @* begin
    s2_codewords = {RRM_CW_COUNT_W{1'b0}};
    for (cw = 0; cw < RRM_CW_COUNT; cw = cw + 1) begin
      s2_codewords = s2_codewords + {{(RRM_CW_COUNT_W - 1) {1'b0}}, s2_fixed[cw]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_complete_reg <= 1'b0;
      s3_vrec_reg     <= 1'b0;
      s3_sreq_reg     <= 1'b0;
      s3_xreq_reg     <= 1'b0;
    end else begin
      s3_complete_reg <= s2_complete;
      s3_vrec_reg     <= s2_vrec;
      s3_sreq_reg     <= s2_sreq;
      s3_xreq_reg     <= s2_xreq;
    end
  end

  always @(posedge clk) begin
    s3_ev_step_reg     <= s2_ev_step;
    s3_bank_reg        <= s2_bank;
    s3_status_reg      <= s2_status;
    s3_pass_reg        <= s2_pass;
    s3_method_reg      <= s2_method;
    s3_hit_reg         <= s2_hit;
    s3_untrusted_reg   <= s2_untrusted;
    s3_reads_reg       <= s2_reads;
    s3_tbl_step_reg    <= s2_tbl_step;
    s3_update_reg      <= s2_update;
    s3_blkgen_reg      <= s2_blkgen;
    s3_vrec_start_reg  <= s2_vrec_start;
    s3_vrec_probe_reg  <= s2_vrec_probe;
    s3_metric_reg      <= s2_metric;
    s3_failbits_reg    <= s2_failbits;
    s3_disparity_reg   <= s2_disparity;
    s3_codewords_reg   <= s2_codewords;
    s3_upd_offsets_reg <= s2_upd_offsets;
    s3_sreq_ask_reg    <= s2_sreq_ask;
    s3_sreq_again_reg  <= s2_sreq_again;
    s3_sreq_refine_reg <= s2_sreq_refine;
    s3_sreq_mask_reg   <= s2_sreq_mask;
    s3_sreq_pass_reg   <= s2_sreq_pass;
    s3_xreq_abort_reg  <= s2_xreq_abort;
    s3_xreq_status_reg <= s2_xreq_status;
    s3_xreq_mask_reg   <= s2_xreq_mask;
  end

  // SIDE OUTPUT REGISTERS
  reg                        cmp_valid_reg;
  reg [       RRM_CTX_W-1:0] cmp_ctx_reg;
  reg [       RRM_GEN_W-1:0] cmp_gen_reg;
  reg [        STATUS_W-1:0] cmp_status_reg;
  reg [    RRM_CW_COUNT-1:0] cmp_pass_reg;
  reg [RRM_CPL_METHOD_W-1:0] cmp_method_reg;
  reg                        cmp_hit_reg;
  reg                        cmp_clamp_reg;
  reg                        cmp_untrusted_reg;
  reg [ RRM_CPL_READS_W-1:0] cmp_reads_reg;
  reg [      RRM_STEP_W-1:0] cmp_step_reg;
  reg                        cmp_update_reg;
  reg [      RRM_LEVELS-1:0] cmp_upd_levels_reg;
  reg [RRM_HC_OFFSETS_W-1:0] cmp_upd_offsets_reg;
  reg [    RRM_BLKGEN_W-1:0] cmp_upd_blkgen_reg;
  reg                        vrec_valid_reg;
  reg [ RRM_VREC_KIND_W-1:0] vrec_kind_reg;
  reg [       RRM_CTX_W-1:0] vrec_ctx_reg;
  reg [       RRM_GEN_W-1:0] vrec_gen_reg;
  reg [      RRM_STEP_W-1:0] vrec_step_reg;
  reg [        RRM_PT_W-1:0] vrec_pt_reg;
  reg                        vrec_bank_reg;
  reg                        vrec_table_reg;  // a table step was read, this one included
  reg [    RRM_METRIC_W-1:0] vrec_metric_reg;
  reg [      FAILBITS_W-1:0] vrec_failbits_reg;
  reg [          DISP_W-1:0] vrec_disparity_reg;
  reg [  RRM_CW_COUNT_W-1:0] vrec_codewords_reg;
  reg [   RRM_OFFSETS_W-1:0] vrec_offsets_reg;
  reg                        sreq_valid_reg;
  reg [ RRM_SREQ_KIND_W-1:0] sreq_kind_reg;
  reg [       RRM_CTX_W-1:0] sreq_ctx_reg;
  reg [       RRM_GEN_W-1:0] sreq_gen_reg;
  reg [    RRM_CW_COUNT-1:0] sreq_mask_reg;
  reg [    RRM_CW_COUNT-1:0] sreq_pass_reg;
  reg [        RRM_PT_W-1:0] sreq_pt_reg;
  reg                        sreq_bank_reg;
  reg [       RRM_BUF_W-1:0] sreq_buf_reg;
  reg                        xreq_valid_reg;
  reg [ RRM_XREQ_KIND_W-1:0] xreq_kind_reg;
  reg [       RRM_CTX_W-1:0] xreq_ctx_reg;
  reg [       RRM_GEN_W-1:0] xreq_gen_reg;
  reg [        STATUS_W-1:0] xreq_status_reg;
  reg [       RRM_DIE_W-1:0] xreq_die_reg;
  reg [     RRM_PLANE_W-1:0] xreq_plane_reg;
  reg [     RRM_BLOCK_W-1:0] xreq_block_reg;
  reg [        RRM_WL_W-1:0] xreq_wl_reg;
  reg [        RRM_PT_W-1:0] xreq_pt_reg;
  reg [    RRM_CW_COUNT-1:0] xreq_mask_reg;
  reg [       RRM_BUF_W-1:0] xreq_buf_reg;
  reg                        xreq_bank_reg;
  reg                        cnt_soft_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmp_valid_reg  <= 1'b0;
      vrec_valid_reg <= 1'b0;
      sreq_valid_reg <= 1'b0;
      xreq_valid_reg <= 1'b0;
      cnt_soft_reg   <= 1'b0;
    end else begin
      cmp_valid_reg  <= s3_complete_reg;
      vrec_valid_reg <= s3_vrec_reg;
      sreq_valid_reg <= s3_sreq_reg;
      xreq_valid_reg <= s3_xreq_reg;
      cnt_soft_reg   <= s3_sreq_reg && s3_sreq_ask_reg && !s3_sreq_again_reg;
    end
  end

  always @(posedge clk) begin
    cmp_ctx_reg         <= s3_ctx;
    cmp_gen_reg         <= s3_gen;
    cmp_status_reg      <= s3_status_reg;
    cmp_pass_reg        <= s3_pass_reg;
    cmp_method_reg      <= s3_method_reg;
    cmp_hit_reg         <= s3_hit_reg;
    cmp_clamp_reg       <= s3_clamp_old;
    cmp_untrusted_reg   <= s3_untrusted_reg;
    cmp_reads_reg       <= s3_reads_reg;
    cmp_step_reg        <= s3_tbl_step_reg;
    cmp_update_reg      <= s3_update_reg;
    cmp_upd_levels_reg  <= tbl_levels;
    cmp_upd_offsets_reg <= s3_upd_offsets_reg;
    cmp_upd_blkgen_reg  <= s3_blkgen_reg;
    vrec_ctx_reg        <= s3_ctx;
    vrec_gen_reg        <= s3_gen;
    vrec_step_reg       <= s3_ev_step_reg;
    vrec_pt_reg         <= s3_pt;
    vrec_bank_reg       <= s3_bank_reg;
    vrec_table_reg      <= (s3_tbl_step_reg != {RRM_STEP_W{1'b0}});
    vrec_metric_reg     <= s3_metric_reg;
    vrec_failbits_reg   <= s3_failbits_reg;
    vrec_disparity_reg  <= s3_disparity_reg;
    vrec_codewords_reg  <= s3_codewords_reg;
    vrec_offsets_reg    <= s3_ended_offsets;
    if (s3_vrec_start_reg) begin
      vrec_kind_reg <= RRM_VREC_START;
    end else if (s3_vrec_probe_reg) begin
      vrec_kind_reg <= RRM_VREC_PROBE;
    end else begin
      vrec_kind_reg <= RRM_VREC_STEP;
    end
    sreq_ctx_reg <= s3_ctx;
    sreq_gen_reg <= s3_gen;
    if (s3_sreq_ask_reg) begin
      sreq_kind_reg <= RRM_SREQ_ASK;
    end else if (s3_sreq_refine_reg) begin
      sreq_kind_reg <= RRM_SREQ_REFINE;
    end else begin
      sreq_kind_reg <= RRM_SREQ_RELEASE;
    end
    sreq_mask_reg <= s3_sreq_mask_reg;
    sreq_pass_reg <= s3_sreq_pass_reg;
    sreq_pt_reg <= s3_pt;
    sreq_bank_reg <= s3_bank_reg;
    sreq_buf_reg <= xdesc_buf;
    xreq_kind_reg <= s3_xreq_abort_reg ? RRM_XREQ_ABORT : RRM_XREQ_START;
    xreq_ctx_reg <= s3_ctx;
    xreq_gen_reg <= s3_gen;
    xreq_status_reg <= s3_xreq_status_reg;
    xreq_die_reg <= s3_die;
    xreq_plane_reg <= xdesc_plane;
    xreq_block_reg <= xdesc_block;
    xreq_wl_reg <= xdesc_wl;
    xreq_buf_reg <= xdesc_buf;
    xreq_pt_reg <= s3_pt;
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
  assign cnt_soft        = cnt_soft_reg;

endmodule
