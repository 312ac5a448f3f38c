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

  // TRACKED WORD
  // The next word pushed while none is tracked is followed to the head. Its distance
  // from the head counts down on every pop, and it must leave with its own data.
  wire               push = in_valid && in_ready;
  wire               pop = out_valid && out_ready;
  reg                tracking_reg;
  reg  [  WIDTH-1:0] track_data_reg;
  reg  [LEVEL_W-1:0] ahead_reg;
  wire               track_start = push && !tracking_reg;
  wire               tracked_pop = tracking_reg && pop && (ahead_reg == {LEVEL_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      tracking_reg <= 1'b0;
    end else if (track_start) begin
      tracking_reg   <= 1'b1;
      track_data_reg <= in_data;
      ahead_reg      <= level - {{(LEVEL_W - 1) {1'b0}}, pop};
    end else if (tracking_reg && pop) begin
      tracking_reg <= (ahead_reg != {LEVEL_W{1'b0}});
      ahead_reg    <= ahead_reg - 1'b1;
    end
  end

  a_tracked_data :
  assert property (@(posedge clk) disable iff (!rst_n) tracked_pop |-> out_data == track_data_reg);

  a_tracked_inside :
  assert property (@(posedge clk) disable iff (!rst_n) tracking_reg |-> ahead_reg < level);

  a_ready_unless_full :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (level != DEPTH));

  // The RAM form shows a new head two cycles after the push that made it.
  a_head_shown :
  assert property (@(posedge clk) disable iff (!rst_n)
      (level != 0 && !out_valid) [* 2] |=> level == 0 || out_valid);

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
