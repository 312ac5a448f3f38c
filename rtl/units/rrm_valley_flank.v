// Side of the first valley probe from the steering points that flank the base.
`include "rrm_widths.vh"

module rrm_valley_flank #(
    parameter integer POINTS = 8,
    parameter integer T_W = 16,
    parameter integer DISPARITY_W = 18
) (
    input wire clk,

    // STEERING POINTS AND BASE, STAGE IN
    input wire [          POINTS*T_W-1:0] point_t,
    input wire [POINTS*`RRM_METRIC_W-1:0] point_metric,
    input wire [              POINTS-1:0] point_valid,
    input wire [                 T_W-1:0] base_t,
    input wire [         DISPARITY_W-1:0] base_disparity,

    // SIDE, ONE CYCLE LATER
    output wire side_plus,
    output wire flank_low_valid,
    output wire flank_high_valid
);

  `include "rrm_defs.vh"

  // POINTS AGAINST THE BASE AND EACH OTHER
  // A point wins a side when no other point on that side lies nearer the base.
  // Points at one shift resolve to the earliest.
  reg [POINTS-1:0] below;
  reg [POINTS-1:0] above;
  reg [POINTS-1:0] win_low;
  reg [POINTS-1:0] win_high;
  integer i;
  integer j;

  always @* begin
    for (i = 0; i < POINTS; i = i + 1) begin
      below[i] = point_valid[i] && ($signed(point_t[i*T_W+:T_W]) < $signed(base_t));
      above[i] = point_valid[i] && ($signed(point_t[i*T_W+:T_W]) > $signed(base_t));
    end
    for (i = 0; i < POINTS; i = i + 1) begin
      win_low[i]  = below[i];
      win_high[i] = above[i];
      for (j = 0; j < POINTS; j = j + 1) begin
        if (j != i) begin
          if (below[j] && (($signed(
                  point_t[j*T_W+:T_W]
              ) > $signed(
                  point_t[i*T_W+:T_W]
              )) || ((point_t[j*T_W+:T_W] == point_t[i*T_W+:T_W]) && (j < i)))) begin
            win_low[i] = 1'b0;
          end
          if (above[j] && (($signed(
                  point_t[j*T_W+:T_W]
              ) < $signed(
                  point_t[i*T_W+:T_W]
              )) || ((point_t[j*T_W+:T_W] == point_t[i*T_W+:T_W]) && (j < i)))) begin
            win_high[i] = 1'b0;
          end
        end
      end
    end
  end

  reg [             POINTS-1:0] win_low_reg;
  reg [             POINTS-1:0] win_high_reg;
  reg [POINTS*RRM_METRIC_W-1:0] metric_reg;
  reg                           disparity_plus_reg;

  always @(posedge clk) begin
    win_low_reg <= win_low;
    win_high_reg <= win_high;
    metric_reg <= point_metric;
    disparity_plus_reg <= !base_disparity[DISPARITY_W-1] && (base_disparity != {DISPARITY_W{1'b0}});
  end

  // FLANK METRICS AND SIDE
  reg [RRM_METRIC_W-1:0] metric_low;
  reg [RRM_METRIC_W-1:0] metric_high;
  reg                    side;

  always @* begin
    metric_low  = {RRM_METRIC_W{1'b0}};
    metric_high = {RRM_METRIC_W{1'b0}};
    for (i = 0; i < POINTS; i = i + 1) begin
      metric_low  = metric_low | ({RRM_METRIC_W{win_low_reg[i]}} & metric_reg[i*RRM_METRIC_W+:RRM_METRIC_W]);
      metric_high = metric_high | ({RRM_METRIC_W{win_high_reg[i]}} & metric_reg[i*RRM_METRIC_W+:RRM_METRIC_W]);
    end
    if ((|win_low_reg) && (|win_high_reg) && (metric_low != metric_high)) begin
      side = (metric_high < metric_low);
    end else if ((|win_low_reg) && !(|win_high_reg)) begin
      side = 1'b0;
    end else if (!(|win_low_reg) && (|win_high_reg)) begin
      side = 1'b1;
    end else begin
      side = disparity_plus_reg;
    end
  end

  assign side_plus        = side;
  assign flank_low_valid  = |win_low_reg;
  assign flank_high_valid = |win_high_reg;

endmodule
