// History cache copy of the temperature coefficients of both banks.
`include "rrm_widths.vh"

module rrm_hcache_coef (
    input wire clk,
    input wire rst_n,

    // TABLE WRITES
    input wire                       tbl_wr_valid,
    input wire                       tbl_wr_bank,
    input wire [`RRM_APB_ADDR_W-1:0] tbl_wr_addr,
    input wire [`RRM_APB_DATA_W-1:0] tbl_wr_data,

    // COEFFICIENTS, BANK 1 ABOVE BANK 0
    output wire [2*`RRM_LEVELS*`RRM_TEMP_COEF_W-1:0] coef
);

  `include "rrm_defs.vh"

  localparam [9:0] COEF_PAGE = RRM_TBL_TEMP_COEF[15:6];
  localparam [3:0] COEF_LAST = RRM_LEVELS[3:0] - 1'b1;
  localparam integer ENTRIES = 2 * RRM_LEVELS;

  // WRITE DECODE
  wire       wr_coef;
  wire [3:0] wr_level;
  wire [4:0] wr_index;

  assign wr_level = tbl_wr_addr[5:2];
  assign wr_coef  = tbl_wr_valid && (tbl_wr_addr[15:6] == COEF_PAGE) && (wr_level <= COEF_LAST);
  assign wr_index = {1'b0, wr_level} + (tbl_wr_bank ? RRM_LEVELS[4:0] : 5'd0);

  // ENTRIES
  reg     [RRM_TEMP_COEF_W-1:0] coef_reg[0:ENTRIES-1];

  integer                       i;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        coef_reg[i] <= {RRM_TEMP_COEF_W{1'b0}};
      end
    end else if (wr_coef) begin
      coef_reg[wr_index] <= tbl_wr_data[RRM_TEMP_COEF_W-1:0];
    end
  end

  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      assign coef[e*RRM_TEMP_COEF_W+:RRM_TEMP_COEF_W] = coef_reg[e];
    end
  endgenerate

  wire unused_ok = ^{tbl_wr_addr[1:0], tbl_wr_data[`RRM_APB_DATA_W-1:RRM_TEMP_COEF_W]};

endmodule
