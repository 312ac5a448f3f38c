// Handshake checks for every rrm_skid instance.
module rrm_skid_checker #(
    parameter integer WIDTH = 32
) (
    input wire             clk,
    input wire             rst_n,
    input wire             in_valid,
    input wire             in_ready,
    input wire             out_valid,
    input wire             out_ready,
    input wire [WIDTH-1:0] out_data
);

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(out_data));

  a_not_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !out_valid);

endmodule

bind rrm_skid rrm_skid_checker #(
    .WIDTH(WIDTH)
) u_rrm_skid_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
