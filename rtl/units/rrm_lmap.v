// Copy of the level map of both banks, taken from the table broadcast.
`include "rrm_widths.vh"

module rrm_lmap (
    input wire clk,
    input wire rst_n,

    // TABLE WRITES
    input wire                       tbl_wr_valid,
    input wire                       tbl_wr_bank,
    input wire [`RRM_APB_ADDR_W-1:0] tbl_wr_addr,
    input wire [`RRM_APB_DATA_W-1:0] tbl_wr_data,

    // LEVEL MAP, BANK 1 ABOVE BANK 0
    output wire [ 2*`RRM_LEVELS*`RRM_PT_W-1:0] lmap_pt,
    output wire [2*`RRM_LEVELS*`RRM_OFS_W-1:0] lmap_min,
    output wire [2*`RRM_LEVELS*`RRM_OFS_W-1:0] lmap_max,
    output wire [         2*`RRM_LEVELS*7-1:0] lmap_weight
);

  `include "rrm_defs.vh"

  localparam [9:0] LMAP_PAGE = RRM_TBL_LEVEL_MAP[15:6];
  localparam [3:0] LMAP_LAST = RRM_LEVELS[3:0] - 1'b1;
  localparam integer ENTRIES = 2 * RRM_LEVELS;

  // WRITE DECODE
  wire       wr_lmap;
  wire [3:0] wr_level;
  wire [4:0] wr_index;

  assign wr_level = tbl_wr_addr[5:2];
  assign wr_lmap  = tbl_wr_valid && (tbl_wr_addr[15:6] == LMAP_PAGE) && (wr_level <= LMAP_LAST);
  assign wr_index = {1'b0, wr_level} + (tbl_wr_bank ? RRM_LEVELS[4:0] : 5'd0);

  // ENTRIES
  reg     [         RRM_PT_W-1:0] pt_reg    [0:ENTRIES-1];
  reg     [        RRM_OFS_W-1:0] min_reg   [0:ENTRIES-1];
  reg     [        RRM_OFS_W-1:0] max_reg   [0:ENTRIES-1];
  reg     [RRM_LMAP_WEIGHT_W-1:0] weight_reg[0:ENTRIES-1];

  integer                         i;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        pt_reg[i]     <= {RRM_PT_W{1'b0}};
        min_reg[i]    <= {RRM_OFS_W{1'b0}};
        max_reg[i]    <= {RRM_OFS_W{1'b0}};
        weight_reg[i] <= {RRM_LMAP_WEIGHT_W{1'b0}};
      end
    end else if (wr_lmap) begin
      pt_reg[wr_index]     <= tbl_wr_data[RRM_LMAP_PT_LSB+:RRM_PT_W];
      min_reg[wr_index]    <= tbl_wr_data[RRM_LMAP_MIN_LSB+:RRM_OFS_W];
      max_reg[wr_index]    <= tbl_wr_data[RRM_LMAP_MAX_LSB+:RRM_OFS_W];
      weight_reg[wr_index] <= tbl_wr_data[RRM_LMAP_WEIGHT_LSB+:RRM_LMAP_WEIGHT_W];
    end
  end

  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      assign lmap_pt[e*RRM_PT_W+:RRM_PT_W]                       = pt_reg[e];
      assign lmap_min[e*RRM_OFS_W+:RRM_OFS_W]                    = min_reg[e];
      assign lmap_max[e*RRM_OFS_W+:RRM_OFS_W]                    = max_reg[e];
      assign lmap_weight[e*RRM_LMAP_WEIGHT_W+:RRM_LMAP_WEIGHT_W] = weight_reg[e];
    end
  endgenerate

  // Polarity and the reserved bits are read by the policy only.
  wire unused_ok = ^{tbl_wr_addr[1:0], tbl_wr_data[31], tbl_wr_data[23], tbl_wr_data[15], tbl_wr_data[7:2]};

endmodule
