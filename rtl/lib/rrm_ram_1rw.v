// Single-port RAM with a registered read; a write cycle returns no data.
module rrm_ram_1rw #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 64,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              wr,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wr_data,
    output wire [ WIDTH-1:0] rd_data
);

  localparam [ADDR_W:0] DEPTH_LIMIT = DEPTH[ADDR_W:0];

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_reg;

  always @(posedge clk) begin
    if (en && wr) begin
      mem_reg[addr] <= wr_data;
    end
    if (en && !wr) begin
      rd_data_reg <= ({1'b0, addr} < DEPTH_LIMIT) ? mem_reg[addr] : {WIDTH{1'b0}};
    end
  end

  assign rd_data = rd_data_reg;

endmodule
