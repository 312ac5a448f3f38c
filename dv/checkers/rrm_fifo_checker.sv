// Handshake and occupancy checks for every rrm_fifo instance.
module rrm_fifo_checker #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 4,
    parameter integer LEVEL_W = 3
) (
    input wire               clk,
    input wire               rst_n,
    input wire               in_valid,
    input wire               in_ready,
    input wire [  WIDTH-1:0] in_data,
    input wire               out_valid,
    input wire               out_ready,
    input wire [  WIDTH-1:0] out_data,
    input wire [LEVEL_W-1:0] level
);

  // OCCUPANCY
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) level <= DEPTH);

  a_full_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (level == DEPTH) |-> !in_ready);

  a_empty_not_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (level == 0) |-> !out_valid);

  // OUTPUT HELD UNTIL TAKEN
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(out_data));

  // NOTHING OUT WITHOUT SOMETHING IN
  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> level == $past(level) + ($past(in_valid && in_ready) ? 1 : 0)
                                     - ($past(out_valid && out_ready) ? 1 : 0));

endmodule

bind rrm_fifo rrm_fifo_checker #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .LEVEL_W(LEVEL_W)
) u_rrm_fifo_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .level    (level)
);
