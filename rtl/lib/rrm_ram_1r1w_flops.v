// Behavioural 1R1W array with a registered read, used for small arrays and in simulation.
module rrm_ram_1r1w_flops #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 64,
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

  localparam [ADDR_W:0] DEPTH_LIMIT = DEPTH[ADDR_W:0];

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_reg;

  always @(posedge clk) begin
    if (wr_en) begin
      mem_reg[wr_addr] <= wr_data;
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data_reg <= ({1'b0, rd_addr} < DEPTH_LIMIT) ? mem_reg[rd_addr] : {WIDTH{1'b0}};
    end
  end

  assign rd_data = rd_data_reg;

`ifdef RRM_SIM_BACKDOOR
  // Test hook of the simulation model: flips one stored bit.
  task backdoor_flip;
    input [ADDR_W-1:0] address;
    input integer bit_index;
    begin
      mem_reg[address][bit_index] = ~mem_reg[address][bit_index];
    end
  endtask
`endif

endmodule
