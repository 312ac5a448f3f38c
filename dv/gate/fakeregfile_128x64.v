// Simulation model of the 128x64 register-file macro, one read and one write port.
module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  localparam integer DEPTH = 128;

  reg     [63:0] mem_reg[0:DEPTH-1];
  integer        word;

  // WRITE
  // An unknown enable or address may have written any word it can reach, so
  // those words become unknown rather than keep a value the macro may have lost.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem_reg[waddr_in] <= (mem_reg[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (word = 0; word < DEPTH; word = word + 1) begin
        if (^waddr_in === 1'bx || waddr_in == word) begin
          mem_reg[word] <= {64{1'bx}};
        end
      end
    end
  end

  // READ
  // The word is taken at the clock edge, so a read of the word being written
  // in the same cycle returns the old word. The output holds while ren_in is low.
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= mem_reg[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {64{1'bx}};
    end
  end

endmodule
