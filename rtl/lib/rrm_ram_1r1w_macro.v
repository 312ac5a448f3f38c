// 1R1W array tiled from 128x64 register-file macros.
module rrm_ram_1r1w_macro #(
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

  localparam integer TILE_DEPTH = 128;
  localparam integer TILE_WIDTH = 64;
  localparam integer TILE_ADDR_W = 7;
  localparam integer ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam integer COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer ROW_SPAN = 1 << ROW_W;
  localparam integer PAD_WIDTH = COLS * TILE_WIDTH;

  wire [PAD_WIDTH-1:0] wr_data_pad;
  wire [PAD_WIDTH-1:0] row_data[0:ROW_SPAN-1];
  wire [ROW_W-1:0] rd_row;
  wire [ROW_W-1:0] wr_row;
  reg [ROW_W-1:0] rd_row_reg;

  assign wr_data_pad = {{(PAD_WIDTH - WIDTH) {1'b0}}, wr_data};

  generate
    if (ROWS > 1) begin : g_rows
      assign rd_row = rd_addr[ADDR_W-1:TILE_ADDR_W];
      assign wr_row = wr_addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign rd_row = 1'b0;
      assign wr_row = 1'b0;
    end
  endgenerate

  always @(posedge clk) begin
    if (rd_en) begin
      rd_row_reg <= rd_row;
    end
  end

  genvar row;
  genvar col;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      for (col = 0; col < COLS; col = col + 1) begin : g_col
        fakeregfile_128x64 u_tile (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (rd_en && (rd_row == row)),
            .raddr_in (rd_addr[TILE_ADDR_W-1:0]),
            .rdata_out(row_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
            .wen_in   (wr_en && (wr_row == row)),
            .waddr_in (wr_addr[TILE_ADDR_W-1:0]),
            .wdata_in (wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in ({TILE_WIDTH{1'b1}})
        );
      end
    end
  endgenerate

  // ZERO ROWS
  // The registered row select spans a power of two, so the rows above the
  // last tile read zero and no value of the select passes the end.
  generate
    for (row = ROWS; row < ROW_SPAN; row = row + 1) begin : g_zero_row
      assign row_data[row] = {PAD_WIDTH{1'b0}};
    end
  endgenerate

  assign rd_data = row_data[rd_row_reg][WIDTH-1:0];

endmodule
