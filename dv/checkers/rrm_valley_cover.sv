// Cover points of the valley tracker.
module rrm_valley_cover (
    input wire clk,
    input wire rst_n,
    input wire fallback,
    input wire extension
);

  valley_fallback :
  cover property (@(posedge clk) disable iff (!rst_n) fallback);

  valley_extension :
  cover property (@(posedge clk) disable iff (!rst_n) extension);

endmodule

// An extension probe lies two or more spacings from the start of the search.
bind rrm_valley rrm_valley_cover u_rrm_valley_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .fallback (vprop_valid && vprop_ready && vprop_fallback),
    .extension(s2_valid_reg && probe_ok && (need_low || need_high) && probes_left &&
               (($signed(next_pos) >= 2) || ($signed(next_pos) <= -2)))
);
