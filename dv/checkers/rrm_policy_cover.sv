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
