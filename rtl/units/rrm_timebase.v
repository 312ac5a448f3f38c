// Microsecond tick and free-running microsecond count.
`include "rrm_widths.vh"

module rrm_timebase (
    input wire clk,
    input wire rst_n,

    input wire [`RRM_USEC_DIV_W-1:0] cfg_usec_div,

    output wire                  usec_tick,
    output wire [`RRM_USEC_W-1:0] usec_now
);

  `include "rrm_defs.vh"

  localparam integer DIV_W = `RRM_USEC_DIV_W;

  reg  [     DIV_W-1:0] div_count_reg;
  reg  [RRM_USEC_W-1:0] usec_now_reg;
  reg                   usec_tick_reg;
  wire [       DIV_W:0] div_count_inc;
  wire                  wrap;

  // A divider of 0 or 1 ticks every cycle. Lowering the divider below the
  // running count wraps at once rather than waiting for the count to roll over.
  assign div_count_inc = {1'b0, div_count_reg} + 1'b1;
  assign wrap = (div_count_inc >= {1'b0, cfg_usec_div});

  always @(posedge clk) begin
    if (!rst_n) begin
      div_count_reg <= {DIV_W{1'b0}};
      usec_now_reg  <= {RRM_USEC_W{1'b0}};
      usec_tick_reg <= 1'b0;
    end else begin
      usec_tick_reg <= wrap;
      if (wrap) begin
        div_count_reg <= {DIV_W{1'b0}};
        usec_now_reg  <= usec_now_reg + 1'b1;
      end else begin
        div_count_reg <= div_count_inc[DIV_W-1:0];
      end
    end
  end

  assign usec_tick = usec_tick_reg;
  assign usec_now  = usec_now_reg;

endmodule
