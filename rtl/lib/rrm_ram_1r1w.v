// Simple dual-port RAM with one read and one write port and a registered read.
module rrm_ram_1r1w #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 64,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

  // A read of the address being written in the same cycle returns the old
  // word. Callers that need the new word forward it themselves.

`ifdef RRM_USE_MACROS
  generate
    if (WIDTH * DEPTH > 4096) begin : g_macro
      rrm_ram_1r1w_macro #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_macro (
          .clk    (clk),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data)
      );
    end else begin : g_flops
      rrm_ram_1r1w_flops #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_flops (
          .clk    (clk),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data)
      );
    end
  endgenerate
`else
  rrm_ram_1r1w_flops #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_flops (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );
`endif

endmodule
