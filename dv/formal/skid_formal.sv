// Formal harness for rrm_skid: a tracked word leaves once, in order and unchanged.
module skid_formal #(
    parameter integer WIDTH = 4
) (
    input wire             clk,
    input wire             reset_pulse,
    input wire             in_valid,
    input wire [WIDTH-1:0] in_data,
    input wire             out_ready,
    input wire             track_pick
);

  // RESET AT START, THEN AT WILL
  reg  started_reg = 1'b0;
  wire rst_n = started_reg && !reset_pulse;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire             in_ready;
  wire             out_valid;
  wire [WIDTH-1:0] out_data;

  rrm_skid #(
      .WIDTH(WIDTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  // OCCUPANCY MODEL
  reg [1:0] held_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= 2'd0;
    end else begin
      held_reg <= held_reg + {1'b0, push} - {1'b0, pop};
    end
  end

  // TRACKED WORD
  reg              tracking_reg;
  reg              tracked_out_reg;
  reg  [WIDTH-1:0] track_data_reg;
  reg  [      1:0] ahead_reg;
  reg              out_held_reg = 1'b0;
  reg  [WIDTH-1:0] out_data_last_reg;

  wire             track_start = push && track_pick && !tracking_reg && !tracked_out_reg;
  wire             tracked_pop = tracking_reg && pop && (ahead_reg == 2'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      tracking_reg    <= 1'b0;
      tracked_out_reg <= 1'b0;
    end else begin
      if (track_start) begin
        tracking_reg   <= 1'b1;
        track_data_reg <= in_data;
        ahead_reg      <= held_reg - {1'b0, pop};
      end
      if (tracking_reg && pop) begin
        if (ahead_reg == 2'd0) begin
          tracking_reg    <= 1'b0;
          tracked_out_reg <= 1'b1;
        end else begin
          ahead_reg <= ahead_reg - 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    out_held_reg      <= rst_n && out_valid && !out_ready;
    out_data_last_reg <= out_data;
  end

  // PROPERTIES
  always @* begin
    if (rst_n && started_reg) begin
      a_held_bound : assert (held_reg <= 2'd2);
      a_full_not_ready : assert (!(held_reg == 2'd2 && in_ready));
      a_valid_when_held : assert (out_valid == (held_reg != 2'd0));
      if (tracked_pop) begin
        a_tracked_data : assert (out_data == track_data_reg);
      end
      if (tracking_reg) begin
        a_tracked_inside : assert (ahead_reg < held_reg);
      end
      if (out_held_reg) begin
        a_out_held : assert (out_valid && out_data == out_data_last_reg);
      end
    end
  end

endmodule
