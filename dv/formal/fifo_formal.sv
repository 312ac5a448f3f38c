// Formal harness for rrm_fifo: a tracked word leaves once, in order and unchanged.
module fifo_formal #(
    parameter integer WIDTH = 4,
    parameter integer DEPTH = 4,
    parameter integer FLOP_BITS = 4096
) (
    input wire             clk,
    input wire             reset_pulse,
    input wire             in_valid,
    input wire [WIDTH-1:0] in_data,
    input wire             out_ready,
    input wire             track_pick
);

  localparam integer LEVEL_W = $clog2(DEPTH + 1);

  // RESET AT START, THEN AT WILL
  reg  started_reg = 1'b0;
  wire rst_n = started_reg && !reset_pulse;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire               in_ready;
  wire               out_valid;
  wire [  WIDTH-1:0] out_data;
  wire [LEVEL_W-1:0] level;

  rrm_fifo #(
      .WIDTH    (WIDTH),
      .DEPTH    (DEPTH),
      .FLOP_BITS(FLOP_BITS)
  ) dut (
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

  wire               push = in_valid && in_ready;
  wire               pop = out_valid && out_ready;

  // TRACKED WORD
  // One push, chosen freely, is followed through the queue. Its distance from the head
  // counts down on every pop, and it must leave with its own data when that reaches zero.
  reg                tracking_reg = 1'b0;
  reg                tracked_out_reg = 1'b0;
  reg  [  WIDTH-1:0] track_data_reg;
  reg  [LEVEL_W-1:0] ahead_reg;
  reg                pop_seen_reg = 1'b0;
  reg                pushed_reg = 1'b0;
  reg                in_held_reg = 1'b0;
  reg                out_held_reg = 1'b0;
  reg  [  WIDTH-1:0] out_data_last_reg;
  reg  [LEVEL_W-1:0] level_last_reg;
  reg  [        1:0] stall_reg = 2'd0;

  wire               track_start = push && track_pick && !tracking_reg && !tracked_out_reg;
  wire               tracked_pop = tracking_reg && pop && (ahead_reg == 0);

  always @(posedge clk) begin
    if (!rst_n) begin
      tracking_reg    <= 1'b0;
      tracked_out_reg <= 1'b0;
    end else begin
      if (track_start) begin
        tracking_reg   <= 1'b1;
        track_data_reg <= in_data;
        ahead_reg      <= level - {{(LEVEL_W - 1) {1'b0}}, pop};
      end
      if (tracking_reg && pop) begin
        if (ahead_reg == 0) begin
          tracking_reg    <= 1'b0;
          tracked_out_reg <= 1'b1;
        end else begin
          ahead_reg <= ahead_reg - 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    pop_seen_reg      <= rst_n && pop;
    pushed_reg        <= rst_n && push;
    out_held_reg      <= rst_n && out_valid && !out_ready;
    out_data_last_reg <= out_data;
    level_last_reg    <= level;
    in_held_reg       <= rst_n;
    stall_reg         <= (rst_n && level != 0 && !out_valid) ? stall_reg + 1'b1 : 2'd0;
  end

  // PROPERTIES
  always @* begin
    if (rst_n) begin
      a_level_bound : assert (level <= DEPTH);
      a_full_not_ready : assert (in_ready == (level != DEPTH));
      a_empty_not_valid : assert (!(level == 0 && out_valid));
      if (tracked_pop) begin
        a_tracked_data : assert (out_data == track_data_reg);
      end
      if (tracking_reg) begin
        a_tracked_inside : assert (ahead_reg < level);
      end
      if (out_held_reg) begin
        a_out_held : assert (out_valid && out_data == out_data_last_reg);
      end
      a_head_shown : assert (level == 0 || out_valid || stall_reg < 2'd2);
      if (in_held_reg) begin
        a_level_step :
        assert (level == level_last_reg + {{(LEVEL_W - 1) {1'b0}}, pushed_reg} -
                {{(LEVEL_W - 1) {1'b0}}, pop_seen_reg});
      end
    end
  end

endmodule
