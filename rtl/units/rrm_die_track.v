// Per-die read offsets of the 15 levels with a known bit each.
`include "rrm_widths.vh"

module rrm_die_track #(
    parameter integer DIE_COUNT = 128,
    parameter integer DIE_IDX_W = (DIE_COUNT > 1) ? $clog2(DIE_COUNT) : 1
) (
    input wire clk,
    input wire rst_n,

    // SET_OFFSETS ISSUE
    input wire                      wr_valid,
    input wire [     DIE_IDX_W-1:0] wr_die,
    input wire [   `RRM_LEVELS-1:0] wr_mask,
    input wire [`RRM_OFFSETS_W-1:0] wr_offsets,

    // LEVELS CONFIRMED BY A STATUS OK
    input wire [  DIE_COUNT-1:0] ok_hit,
    input wire [`RRM_LEVELS-1:0] ok_mask,

    // WHOLE-DIE INVALIDATION
    input wire [DIE_COUNT-1:0] error_clear_hit,
    input wire                 timeout_clear_valid,
    input wire [DIE_IDX_W-1:0] timeout_clear_die,
    input wire                 command_clear_valid,
    input wire [DIE_IDX_W-1:0] command_clear_die,

    // COMPARE AT ISSUE
    input  wire [     DIE_IDX_W-1:0] cmp_die,
    input  wire [   `RRM_LEVELS-1:0] cmp_mask,
    input  wire [`RRM_OFFSETS_W-1:0] cmp_offsets,
    output wire                      cmp_match,

    // DIES HOLDING A KNOWN NON-ZERO LEVEL
    output wire [DIE_COUNT-1:0] nonzero_known
);

  `include "rrm_defs.vh"

  wire [ DIE_COUNT-1:0] wr_hit;
  wire [ DIE_COUNT-1:0] status_clear_hit;
  reg  [ DIE_COUNT-1:0] timeout_clear_reg;
  wire [RRM_LEVELS-1:0] level_match;
  wire [RRM_LEVELS-1:0] level_nonzero_next[0:DIE_COUNT-1];
  reg  [ DIE_COUNT-1:0] nonzero_reg;

  genvar die;
  genvar level;

  // Reads at the compare die go through copies padded with zeros to the die
  // index range, so that no index passes the end.
  localparam integer DIE_SPAN = 1 << DIE_IDX_W;

  wire [DIE_SPAN-1:0] status_clear_padded;
  wire [DIE_SPAN-1:0] ok_hit_padded;

  generate
    if (DIE_SPAN > DIE_COUNT) begin : g_pad
      assign status_clear_padded = {{(DIE_SPAN - DIE_COUNT) {1'b0}}, status_clear_hit};
      assign ok_hit_padded = {{(DIE_SPAN - DIE_COUNT) {1'b0}}, ok_hit};
    end else begin : g_no_pad
      assign status_clear_padded = status_clear_hit;
      assign ok_hit_padded = ok_hit;
    end
  endgenerate

  // DIE DECODE
  generate
    for (die = 0; die < DIE_COUNT; die = die + 1) begin : g_die_hit
      assign wr_hit[die] = wr_valid && (wr_die == die);
      assign status_clear_hit[die] = error_clear_hit[die] ||
                                     (command_clear_valid && (command_clear_die == die));

      // The timeout clear comes late in the cycle from the op timer sweep, so it
      // is registered per die and applied to the known bits a cycle later. Until
      // then the registered strobe masks the known bits and the non-zero flag,
      // and every reader sees the values of an immediate clear.
      always @(posedge clk) begin
        if (!rst_n) begin
          timeout_clear_reg[die] <= 1'b0;
        end else begin
          timeout_clear_reg[die] <= timeout_clear_valid && (timeout_clear_die == die);
        end
      end
    end
  endgenerate

  // LEVEL ARRAYS
  // A SET_OFFSETS writes its values at issue with the known bit clear, and the
  // status OK only sets the known bits, so the status path keeps no offsets.
  generate
    for (level = 0; level < RRM_LEVELS; level = level + 1) begin : g_level
      reg  [RRM_OFS_W-1:0] value_reg    [0:DIE_COUNT-1];
      reg  [DIE_COUNT-1:0] known_reg;
      wire [DIE_COUNT-1:0] known_next;
      wire                 cmp_clear;
      wire                 cmp_known;
      wire [RRM_OFS_W-1:0] value_padded [ 0:DIE_SPAN-1];
      wire [ DIE_SPAN-1:0] known_padded;

      for (die = 0; die < DIE_COUNT; die = die + 1) begin : g_entry
        always @(posedge clk) begin
          if (wr_hit[die] && wr_mask[level]) begin
            value_reg[die] <= wr_offsets[level*RRM_OFS_W+:RRM_OFS_W];
          end
        end

        assign known_next[die] = !status_clear_hit[die] && !(wr_hit[die] && wr_mask[level]) &&
            ((known_reg[die] && !timeout_clear_reg[die]) || (ok_hit[die] && ok_mask[level]));

        always @(posedge clk) begin
          if (!rst_n) begin
            known_reg[die] <= 1'b0;
          end else begin
            known_reg[die] <= known_next[die];
          end
        end

        // A write clears the known bit, so the old value may stand in for the next one.
        assign level_nonzero_next[die][level] = known_next[die] &&
            (value_reg[die] != {RRM_OFS_W{1'b0}});
      end

      for (die = 0; die < DIE_SPAN; die = die + 1) begin : g_padded
        if (die < DIE_COUNT) begin : g_entry
          assign value_padded[die] = value_reg[die];
          assign known_padded[die] = known_reg[die];
        end else begin : g_zero
          assign value_padded[die] = {RRM_OFS_W{1'b0}};
          assign known_padded[die] = 1'b0;
        end
      end

      // A clear or confirm in the compare cycle is seen by the compare. A die in
      // the issue stage never waits for an op, so the timeout clear never meets
      // the compare, in this cycle or delayed, and is left out of it.
      assign cmp_clear = status_clear_padded[cmp_die];
      assign cmp_known = !cmp_clear &&
          (known_padded[cmp_die] || (ok_hit_padded[cmp_die] && ok_mask[level]));
      assign level_match[level] = !cmp_mask[level] || (cmp_known &&
          (value_padded[cmp_die] == cmp_offsets[level*RRM_OFS_W+:RRM_OFS_W]));
    end
  endgenerate

  assign cmp_match = &level_match;

  // NON-ZERO FLAG
  // The flag is taken from the next state of the levels, so it is registered
  // without lagging them and auto-RESTORE never sees a level already cleared.
  generate
    for (die = 0; die < DIE_COUNT; die = die + 1) begin : g_nonzero
      always @(posedge clk) begin
        if (!rst_n) begin
          nonzero_reg[die] <= 1'b0;
        end else begin
          nonzero_reg[die] <= |level_nonzero_next[die];
        end
      end
    end
  endgenerate

  assign nonzero_known = nonzero_reg & ~timeout_clear_reg;

endmodule
