// Cover points of the retry ladder in the policy's job stage.
`include "rrm_widths.vh"

module rrm_policy_cover (
    input wire clk,
    input wire rst_n,
    input wire valley_estimate_pass,
    input wire valley_repeat,
    input wire repeat_pass,
    input wire probe_pass,
    input wire table_pass_search,
    input wire defaults_pass_search,
    input wire last_pass_mid_search,
    input wire passed_estimate_update,
    input wire passed_fault_end,
    input wire passed_deadline_end,
    input wire passed_none_end,
    input wire soft_drain_failed,
    input wire soft_drain_tainted,
    input wire soft_repeat
);

  valley_pass :
  cover property (@(posedge clk) disable iff (!rst_n) valley_estimate_pass);

  // A failed read at the estimate is read once more, and the job can pass there
  valley_estimate_repeat :
  cover property (@(posedge clk) disable iff (!rst_n) valley_repeat);

  valley_repeat_pass :
  cover property (@(posedge clk) disable iff (!rst_n) repeat_pass);

  pass_mid_search :
  cover property (@(posedge clk) disable iff (!rst_n) probe_pass);

  // The last failing codeword passes before the estimate, and the search goes on
  valley_after_table_pass :
  cover property (@(posedge clk) disable iff (!rst_n) table_pass_search);

  valley_after_defaults_pass :
  cover property (@(posedge clk) disable iff (!rst_n) defaults_pass_search);

  valley_last_pass_mid_search :
  cover property (@(posedge clk) disable iff (!rst_n) last_pass_mid_search);

  valley_passed_estimate_update :
  cover property (@(posedge clk) disable iff (!rst_n) passed_estimate_update);

  // A search whose codewords have all passed ends early, with no update
  valley_passed_fault :
  cover property (@(posedge clk) disable iff (!rst_n) passed_fault_end);

  valley_passed_deadline :
  cover property (@(posedge clk) disable iff (!rst_n) passed_deadline_end);

  valley_passed_none :
  cover property (@(posedge clk) disable iff (!rst_n) passed_none_end);

  // A soft die step that failed or was tainted after a DATA_OUT drains
  soft_failure_drain :
  cover property (@(posedge clk) disable iff (!rst_n) soft_drain_failed);

  soft_taint_drain :
  cover property (@(posedge clk) disable iff (!rst_n) soft_drain_tainted);

  // A soft step repeated after a taint
  soft_step_repeated :
  cover property (@(posedge clk) disable iff (!rst_n) soft_repeat);

endmodule

// A codeword passing at a probe while others still fail is decoded syndrome-only from
// the next step on.
bind rrm_policy_job rrm_policy_cover u_rrm_policy_cover (
    .clk(clk),
    .rst_n(rst_n),
    .valley_estimate_pass(act_complete && (act_status == RRM_ST_OK) && !act_no_update &&
                          (act_method == RRM_METHOD_VALLEY) && cur[F_FINAL] && !cur[F_REPEATED]),
    .valley_repeat(accept && act_dispatch && !cur[F_REPEATED] && state_wr[F_REPEATED]),
    .repeat_pass(act_complete && (act_status == RRM_ST_OK) && (act_method == RRM_METHOD_VALLEY) &&
                 !act_no_update && cur[F_REPEATED]),
    .probe_pass          (accept && ended && (outcome_fail == FAIL_NONE) &&
                          (cur[F_STAGE+:STAGE_W] == STAGE_VALLEY) && !cur[F_FINAL] &&
                          ((outcome_step_pass & ~cur[F_PASSED+:`RRM_CW_COUNT] & job_mask) != 0) &&
                          !all_passed),
    .table_pass_search(accept && act_vrec_start && all_passed &&
                       (cur[F_STAGE+:STAGE_W] == STAGE_TABLE)),
    .defaults_pass_search(accept && act_vrec_start && all_passed &&
                          (cur[F_STAGE+:STAGE_W] == STAGE_DEFAULT)),
    .last_pass_mid_search(accept && act_vrec_probe && all_passed &&
                          ((cur[F_PASSED+:`RRM_CW_COUNT] & job_mask) != job_mask)),
    .passed_estimate_update(accept && act_complete && settled && (act_status == RRM_ST_OK) &&
                            !act_no_update),
    .passed_fault_end(accept && act_complete && act_no_update && ended && (stop == STOP_NONE)),
    .passed_deadline_end(accept && act_complete && act_no_update && (stop == STOP_DEADLINE)),
    .passed_none_end(accept && act_complete && act_no_update && ev_is_proposal),
    .soft_drain_failed(accept && drain_start && die_event && (outcome_fail != FAIL_TAINTED)),
    .soft_drain_tainted(accept && drain_start && die_event && (outcome_fail == FAIL_TAINTED)),
    .soft_repeat(accept && act_dispatch && act_soft_step && (cur[F_STAGE+:STAGE_W] == STAGE_SOFT))
);

// Cover point of a first-read pass after an interpolated hit.
module rrm_policy_interp_cover #(
    parameter integer CTX_TOTAL = 272
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         first_valid,
    input wire [       `RRM_CTX_W-1:0] first_ctx,
    input wire [   `RRM_OFFSETS_W-1:0] first_offsets,
    input wire                         cmp_valid,
    input wire [       `RRM_CTX_W-1:0] cmp_ctx,
    input wire [`RRM_CPL_METHOD_W-1:0] cmp_method,
    input wire                         cmp_hit,
    input wire                         cmp_update,
    input wire [      `RRM_LEVELS-1:0] cmp_upd_levels,
    input wire [`RRM_HC_OFFSETS_W-1:0] cmp_upd_offsets
);

  `include "rrm_defs.vh"

  localparam integer CTX_AW = $clog2(CTX_TOTAL);

  reg  [RRM_OFFSETS_W-1:0] first_copy_reg[0:CTX_TOTAL-1];
  wire [RRM_OFFSETS_W-1:0] first_of_cmp;
  wire [   RRM_LEVELS-1:0] level_moved;

  always @(posedge clk) begin
    if (first_valid && (first_ctx < CTX_TOTAL)) begin
      first_copy_reg[first_ctx[CTX_AW-1:0]] <= first_offsets;
    end
  end

  assign first_of_cmp = (cmp_ctx < CTX_TOTAL) ? first_copy_reg[cmp_ctx[CTX_AW-1:0]] : {RRM_OFFSETS_W{1'b0}};

  genvar level;
  generate
    for (level = 0; level < RRM_LEVELS; level = level + 1) begin : g_moved
      assign level_moved[level] = cmp_upd_levels[level] && (RRM_HC_OFS_W'($signed(
          first_of_cmp[level*RRM_OFS_W+:RRM_OFS_W]
      )) != cmp_upd_offsets[level*RRM_HC_OFS_W+:RRM_HC_OFS_W]);
    end
  endgenerate

  interp_confirm :
  cover property (@(posedge clk) disable iff (!rst_n)
      cmp_valid && cmp_update && cmp_hit && (cmp_method == RRM_METHOD_FIRST) && (level_moved != 0));

endmodule

bind rrm_policy rrm_policy_interp_cover #(
    .CTX_TOTAL(CTX_TOTAL)
) u_rrm_policy_interp_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .first_valid    (first_valid),
    .first_ctx      (first_ctx),
    .first_offsets  (first_offsets),
    .cmp_valid      (cmp_valid),
    .cmp_ctx        (cmp_ctx),
    .cmp_method     (cmp_method),
    .cmp_hit        (cmp_hit),
    .cmp_update     (cmp_update),
    .cmp_upd_levels (cmp_upd_levels),
    .cmp_upd_offsets(cmp_upd_offsets)
);

// Cover points of the prediction clamp of the read at the defaults.
module rrm_policy_defaults_cover #(
    parameter integer CTX_TOTAL = 272
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         start_valid,
    input wire [       `RRM_CTX_W-1:0] start_ctx,
    input wire                         s3_ctx_valid,
    input wire [       `RRM_CTX_W-1:0] s3_ctx,
    input wire                         pred_clamp,
    input wire                         complete,
    input wire                         clamp_bit,
    input wire                         cmp_valid,
    input wire [`RRM_CPL_METHOD_W-1:0] cmp_method,
    input wire                         cmp_update,
    input wire [      `RRM_LEVELS-1:0] cmp_upd_levels,
    input wire [`RRM_HC_OFFSETS_W-1:0] cmp_upd_offsets
);

  `include "rrm_defs.vh"

  localparam integer CTX_AW = $clog2(CTX_TOTAL);

  // Jobs whose read at the defaults was clamped, cleared by the next allocation
  reg [CTX_TOTAL-1:0] clamped_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      clamped_reg <= {CTX_TOTAL{1'b0}};
    end else begin
      if (start_valid && (start_ctx < CTX_TOTAL)) begin
        clamped_reg[start_ctx[CTX_AW-1:0]] <= 1'b0;
      end
      if (pred_clamp && s3_ctx_valid) begin
        clamped_reg[s3_ctx[CTX_AW-1:0]] <= 1'b1;
      end
    end
  end

  wire [RRM_LEVELS-1:0] level_off_zero;

  genvar level;
  generate
    for (level = 0; level < RRM_LEVELS; level = level + 1) begin : g_off_zero
      assign level_off_zero[level] = cmp_upd_levels[level] &&
          (cmp_upd_offsets[level*RRM_HC_OFS_W+:RRM_HC_OFS_W] != {RRM_HC_OFS_W{1'b0}});
    end
  endgenerate

  defaults_clamped :
  cover property (@(posedge clk) disable iff (!rst_n) pred_clamp);

  defaults_clamped_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      cmp_valid && cmp_update && (cmp_method == RRM_METHOD_DEFAULT) && (level_off_zero != 0));

  defaults_clamped_table_clamp :
  cover property (@(posedge clk) disable iff (!rst_n)
      complete && clamp_bit && s3_ctx_valid && clamped_reg[s3_ctx[CTX_AW-1:0]]);

endmodule

bind rrm_policy rrm_policy_defaults_cover #(
    .CTX_TOTAL(CTX_TOTAL)
) u_rrm_policy_defaults_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .start_valid    (result_valid),
    .start_ctx      (result_ctx),
    .s3_ctx_valid   (u_output.s3_ctx_reg < CTX_TOTAL),
    .s3_ctx         (u_output.s3_ctx_reg),
    .pred_clamp     (u_output.pred_clamp_now),
    .complete       (u_side.s3_complete_reg),
    .clamp_bit      (u_output.s3_clamp_old_reg),
    .cmp_valid      (cmp_valid),
    .cmp_method     (cmp_method),
    .cmp_update     (cmp_update),
    .cmp_upd_levels (cmp_upd_levels),
    .cmp_upd_offsets(cmp_upd_offsets)
);

// Cover points of the temperature term in the read at the defaults and the cache update.
module rrm_policy_temp_cover (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         s2_defaults,
    input wire [`RRM_TEMP_TERMS_W-1:0] s2_terms,
    input wire                         s2_update,
    input wire                         s2_first_update,
    input wire                         s3_defaults,
    input wire                         defaults_clamp,
    input wire                         cmp_valid,
    input wire [`RRM_CPL_METHOD_W-1:0] cmp_method,
    input wire                         cmp_update,
    input wire [      `RRM_LEVELS-1:0] cmp_upd_levels,
    input wire [`RRM_HC_OFFSETS_W-1:0] cmp_upd_offsets
);

  `include "rrm_defs.vh"

  localparam [RRM_HC_OFS_W-1:0] WIDE_MAX = 8'sd127;
  localparam [RRM_HC_OFS_W-1:0] WIDE_MIN = -8'sd127;

  // Reads at the defaults dispatched at a non-zero term, one cycle on
  reg term_defaults_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      term_defaults_reg <= 1'b0;
    end else begin
      term_defaults_reg <= s2_defaults && (s2_terms != {RRM_TEMP_TERMS_W{1'b0}});
    end
  end

  // Levels of the update outside the 7-bit offset range, and at its far ends
  wire [RRM_LEVELS-1:0] level_wide;
  wire [RRM_LEVELS-1:0] level_extreme;

  genvar level;
  generate
    for (level = 0; level < RRM_LEVELS; level = level + 1) begin : g_wide
      wire [RRM_HC_OFS_W-1:0] value = cmp_upd_offsets[level*RRM_HC_OFS_W+:RRM_HC_OFS_W];
      assign level_wide[level] = cmp_upd_levels[level] && (value[RRM_HC_OFS_W-1] != value[RRM_HC_OFS_W-2]);
      assign level_extreme[level] = cmp_upd_levels[level] && ((value == WIDE_MAX) || (value == WIDE_MIN));
    end
  endgenerate

  temp_defaults_term :
  cover property (@(posedge clk) disable iff (!rst_n) term_defaults_reg && s3_defaults && !defaults_clamp);

  temp_defaults_term_clamped :
  cover property (@(posedge clk) disable iff (!rst_n) term_defaults_reg && s3_defaults && defaults_clamp);

  temp_update_term :
  cover property (@(posedge clk) disable iff (!rst_n)
      s2_update && !s2_first_update && (s2_terms != {RRM_TEMP_TERMS_W{1'b0}}));

  temp_update_wide :
  cover property (@(posedge clk) disable iff (!rst_n)
      cmp_valid && cmp_update && (cmp_method != RRM_METHOD_FIRST) && (level_wide != 0));

  temp_update_extreme :
  cover property (@(posedge clk) disable iff (!rst_n)
      cmp_valid && cmp_update && (cmp_method != RRM_METHOD_FIRST) && (level_extreme != 0));

  temp_confirm_wide :
  cover property (@(posedge clk) disable iff (!rst_n)
      cmp_valid && cmp_update && (cmp_method == RRM_METHOD_FIRST) && (level_wide != 0));

endmodule

bind rrm_policy rrm_policy_temp_cover u_rrm_policy_temp_cover (
    .clk(clk),
    .rst_n(rst_n),
    .s2_defaults(s2_dispatch_reg && !s2_sel_table_reg && !s2_sel_proposal_reg && !s2_sel_same_reg),
    .s2_terms(s2_start_temp_reg),
    .s2_update(u_side.s2_update),
    .s2_first_update(u_side.s2_first_update),
    .s3_defaults(u_output.s3_dispatch_reg && u_output.defaults_step),
    .defaults_clamp(defaults_clamp),
    .cmp_valid(cmp_valid),
    .cmp_method(cmp_method),
    .cmp_update(cmp_update),
    .cmp_upd_levels(cmp_upd_levels),
    .cmp_upd_offsets(cmp_upd_offsets)
);
