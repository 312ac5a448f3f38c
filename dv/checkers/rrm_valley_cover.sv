// Cover points of the valley tracker.
module rrm_valley_cover (
    input wire       clk,
    input wire       rst_n,
    input wire       fallback,
    input wire       probe_next,
    input wire [3:0] next_pos,
    input wire       start_last,
    input wire       start_restart,
    input wire       start_steer,
    input wire       fit_at_minimum
);

  wire signed [3:0] position;

  assign position = next_pos;

  valley_fallback :
  cover property (@(posedge clk) disable iff (!rst_n) fallback);

  // An extension probe lies two or more spacings from the start of the search.
  valley_extension :
  cover property (@(posedge clk) disable iff (!rst_n)
      probe_next && ((position >= 2) || (position <= -2)));


  // A saturated ladder starts at its last table step.
  valley_start_last :
  cover property (@(posedge clk) disable iff (!rst_n) start_last);

  // The same, where an earlier step held the running minimum and gives it up.
  valley_start_restart :
  cover property (@(posedge clk) disable iff (!rst_n) start_restart);

  valley_start_last_steer :
  cover property (@(posedge clk) disable iff (!rst_n) start_last && start_steer);

  // A fitted estimate that moves no level off the running minimum is still read.
  valley_fit_at_minimum :
  cover property (@(posedge clk) disable iff (!rst_n) fit_at_minimum);

endmodule

bind rrm_valley rrm_valley_cover u_rrm_valley_cover (
    .clk(clk),
    .rst_n(rst_n),
    .fallback(vprop_valid && vprop_ready && vprop_fallback),
    .probe_next(s2_valid_reg && probe_ok && (need_low || need_high) && probes_left),
    .next_pos(next_pos),
    .start_last(s2_valid_reg && start_last),
    .start_restart(s2_valid_reg && start_last && !new_job && (e_min_metric <= s2_metric_reg)),
    .start_steer(start_steer),
    .fit_at_minimum(u_fit.move && u_fit.f5_valid_reg && (u_fit.kind == RRM_VPROP_FINAL) &&
                    !u_fit.f5_fallback_reg &&
                    (((u_fit.f5_estimate_reg ^ u_fit.f5_action_reg[RRM_VACT_MIN+:RRM_OFFSETS_W]) &
                      u_fit.read_mask) == {RRM_OFFSETS_W{1'b0}}))
);
