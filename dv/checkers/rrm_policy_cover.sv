// Cover points of the retry ladder in the policy's job stage.
`include "rrm_widths.vh"

module rrm_policy_cover (
    input wire clk,
    input wire rst_n,
    input wire valley_estimate_pass,
    input wire probe_pass
);

  valley_pass :
  cover property (@(posedge clk) disable iff (!rst_n) valley_estimate_pass);

  pass_mid_search :
  cover property (@(posedge clk) disable iff (!rst_n) probe_pass);

endmodule

// A codeword passing at a probe while others still fail is decoded syndrome-only from
// the next step on.
bind rrm_policy_job rrm_policy_cover u_rrm_policy_cover (
    .clk(clk),
    .rst_n(rst_n),
    .valley_estimate_pass(act_complete && (act_status == RRM_ST_OK) &&
                          (act_method == RRM_METHOD_VALLEY) && cur[F_FINAL]),
    .probe_pass          (accept && ended && (fail == FAIL_NONE) &&
                          (cur[F_STAGE+:STAGE_W] == STAGE_VALLEY) && !cur[F_FINAL] &&
                          ((step_pass & ~cur[F_PASSED+:`RRM_CW_COUNT] & job_mask) != 0) &&
                          !all_passed)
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
    input wire [   `RRM_OFFSETS_W-1:0] cmp_upd_offsets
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
      assign level_moved[level] = cmp_upd_levels[level] &&
          (first_of_cmp[level*RRM_OFS_W+:RRM_OFS_W] != cmp_upd_offsets[level*RRM_OFS_W+:RRM_OFS_W]);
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
