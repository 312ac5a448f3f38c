// Refinement counts: cells and decoded ones per bin of each read-back beat, summed over a job.
`include "rrm_widths.vh"

module rrm_soft_count #(
    parameter integer ACC_W = 18,
    parameter integer CELLS = `RRM_AXI_DATA_W,
    parameter integer BIN_W = `RRM_SENSE_W,
    parameter integer BINS  = 1 << `RRM_SENSE_W
) (
    input wire clk,
    input wire rst_n,

    // BEATS
    input wire                   clear,
    input wire                   beat_valid,
    input wire [CELLS*BIN_W-1:0] beat_bins,
    input wire [      CELLS-1:0] beat_ones,

    // TOTALS
    output wire                  busy,
    output wire [BINS*ACC_W-1:0] cells_total,
    output wire [BINS*ACC_W-1:0] ones_total
);

  localparam integer GROUP_CELLS = 64;
  localparam integer GROUPS = CELLS / GROUP_CELLS;
  localparam integer GROUP_W = $clog2(GROUP_CELLS + 1);
  localparam integer BEAT_W = $clog2(CELLS + 1);

  integer b;
  integer g;
  integer c;

  // Pairwise adder tree over one group of cells, so that every level adds
  // narrow sums side by side and no sum ripples through the whole group.
  function [GROUP_W-1:0] count_group;
    input [GROUP_CELLS-1:0] bits;
    reg [GROUP_CELLS-1:0] sum2;  // 32 sums of 2 bits
    reg [47:0] sum4;  // 16 sums of 3 bits
    reg [31:0] sum8;  // 8 sums of 4 bits
    reg [19:0] sum16;  // 4 sums of 5 bits
    reg [11:0] sum32;  // 2 sums of 6 bits
    integer n;
    begin
      for (n = 0; n < 32; n = n + 1) begin
        sum2[2*n+:2] = {1'b0, bits[2*n]} + {1'b0, bits[2*n+1]};
      end
      for (n = 0; n < 16; n = n + 1) begin
        sum4[3*n+:3] = {1'b0, sum2[4*n+:2]} + {1'b0, sum2[4*n+2+:2]};
      end
      for (n = 0; n < 8; n = n + 1) begin
        sum8[4*n+:4] = {1'b0, sum4[6*n+:3]} + {1'b0, sum4[6*n+3+:3]};
      end
      for (n = 0; n < 4; n = n + 1) begin
        sum16[5*n+:5] = {1'b0, sum8[8*n+:4]} + {1'b0, sum8[8*n+4+:4]};
      end
      for (n = 0; n < 2; n = n + 1) begin
        sum32[6*n+:6] = {1'b0, sum16[10*n+:5]} + {1'b0, sum16[10*n+5+:5]};
      end
      count_group = {1'b0, sum32[0+:6]} + {1'b0, sum32[6+:6]};
    end
  endfunction

  // BIN MATCH
  reg [         CELLS-1:0] in_bin          [0:BINS-1];
  reg [         CELLS-1:0] one_in_bin      [0:BINS-1];

  // GROUP COUNTS
  reg                      group_valid_reg;
  reg [GROUPS*GROUP_W-1:0] group_cells_reg [0:BINS-1];
  reg [GROUPS*GROUP_W-1:0] group_ones_reg  [0:BINS-1];

  // BEAT COUNTS
  reg                      beat_valid_reg;
  reg [        BEAT_W-1:0] beat_cells      [0:BINS-1];
  reg [        BEAT_W-1:0] beat_ones_sum   [0:BINS-1];
  reg [        BEAT_W-1:0] beat_cells_reg  [0:BINS-1];
  reg [        BEAT_W-1:0] beat_ones_reg   [0:BINS-1];

  // JOB TOTALS
  reg [         ACC_W-1:0] cells_acc_reg   [0:BINS-1];
  reg [         ACC_W-1:0] ones_acc_reg    [0:BINS-1];

  // BIN MATCH
  always @* begin
    for (b = 0; b < BINS; b = b + 1) begin
      for (c = 0; c < CELLS; c = c + 1) begin
        in_bin[b][c] = (beat_bins[BIN_W*c+:BIN_W] == b[BIN_W-1:0]);
        one_in_bin[b][c] = in_bin[b][c] && beat_ones[c];
      end
    end
  end

  // GROUP COUNTS
  always @(posedge clk) begin
    if (!rst_n) begin
      group_valid_reg <= 1'b0;
      beat_valid_reg  <= 1'b0;
    end else begin
      group_valid_reg <= beat_valid;
      beat_valid_reg  <= group_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (beat_valid) begin
      for (b = 0; b < BINS; b = b + 1) begin
        for (g = 0; g < GROUPS; g = g + 1) begin
          group_cells_reg[b][GROUP_W*g+:GROUP_W] <= count_group(
              in_bin[b][GROUP_CELLS*g+:GROUP_CELLS]
          );
          group_ones_reg[b][GROUP_W*g+:GROUP_W] <= count_group(
              one_in_bin[b][GROUP_CELLS*g+:GROUP_CELLS]
          );
        end
      end
    end
  end

  // BEAT COUNTS
  always @* begin
    for (b = 0; b < BINS; b = b + 1) begin
      beat_cells[b] = {BEAT_W{1'b0}};
      beat_ones_sum[b] = {BEAT_W{1'b0}};
      for (g = 0; g < GROUPS; g = g + 1) begin
        beat_cells[b] = beat_cells[b] +
            {{(BEAT_W - GROUP_W) {1'b0}}, group_cells_reg[b][GROUP_W*g+:GROUP_W]};
        beat_ones_sum[b] = beat_ones_sum[b] +
            {{(BEAT_W - GROUP_W) {1'b0}}, group_ones_reg[b][GROUP_W*g+:GROUP_W]};
      end
    end
  end

  always @(posedge clk) begin
    if (group_valid_reg) begin
      for (b = 0; b < BINS; b = b + 1) begin
        beat_cells_reg[b] <= beat_cells[b];
        beat_ones_reg[b]  <= beat_ones_sum[b];
      end
    end
  end

  // JOB TOTALS
  always @(posedge clk) begin
    for (b = 0; b < BINS; b = b + 1) begin
      if (clear) begin
        cells_acc_reg[b] <= {ACC_W{1'b0}};
        ones_acc_reg[b]  <= {ACC_W{1'b0}};
      end else if (beat_valid_reg) begin
        cells_acc_reg[b] <= cells_acc_reg[b] + {{(ACC_W - BEAT_W) {1'b0}}, beat_cells_reg[b]};
        ones_acc_reg[b]  <= ones_acc_reg[b] + {{(ACC_W - BEAT_W) {1'b0}}, beat_ones_reg[b]};
      end
    end
  end

  // OUTPUTS
  genvar k;
  generate
    for (k = 0; k < BINS; k = k + 1) begin : g_total
      assign cells_total[ACC_W*k+:ACC_W] = cells_acc_reg[k];
      assign ones_total[ACC_W*k+:ACC_W]  = ones_acc_reg[k];
    end
  endgenerate

  assign busy = group_valid_reg || beat_valid_reg;

endmodule
