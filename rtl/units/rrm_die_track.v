// Read offsets of the 15 levels of every die and plane, with a known bit each.
`include "rrm_widths.vh"

module rrm_die_track #(
    parameter integer DIE_COUNT = 128,
    parameter integer DIE_IDX_W = (DIE_COUNT > 1) ? $clog2(DIE_COUNT) : 1
) (
    input wire clk,
    input wire rst_n,

    // SET_OFFSETS AND RESTORE ISSUE
    input wire                      wr_valid,
    input wire [     DIE_IDX_W-1:0] wr_die,
    input wire [  `RRM_PLANE_W-1:0] wr_plane,
    input wire                      wr_all_planes,
    input wire [   `RRM_LEVELS-1:0] wr_mask,
    input wire [`RRM_OFFSETS_W-1:0] wr_offsets,

    // LEVELS CONFIRMED BY A STATUS OK
    input wire [   DIE_COUNT-1:0] ok_hit,
    input wire [`RRM_PLANE_W-1:0] ok_plane,
    input wire                    ok_all_planes,
    input wire [ `RRM_LEVELS-1:0] ok_mask,

    // WHOLE-DIE INVALIDATION
    input wire [DIE_COUNT-1:0] error_clear_hit,
    input wire                 timeout_clear_valid,
    input wire [DIE_IDX_W-1:0] timeout_clear_die,
    input wire                 command_clear_valid,
    input wire [DIE_IDX_W-1:0] command_clear_die,

    // COMPARE AT ISSUE
    input  wire [     DIE_IDX_W-1:0] cmp_die,
    input  wire [  `RRM_PLANE_W-1:0] cmp_plane,
    input  wire [   `RRM_LEVELS-1:0] cmp_mask,
    input  wire [`RRM_OFFSETS_W-1:0] cmp_offsets,
    output wire                      cmp_match,

    // COMPARE OF A GROUP MEMBER'S FIRST READ AS IT ARRIVES
    input  wire [     DIE_IDX_W-1:0] check_die,
    input  wire [  `RRM_PLANE_W-1:0] check_plane,
    input  wire [   `RRM_LEVELS-1:0] check_mask,
    input  wire [`RRM_OFFSETS_W-1:0] check_offsets,
    output wire                      check_match,

    // DIES AND PLANES HOLDING KNOWN LEVELS
    output wire [            DIE_COUNT-1:0] nonzero_known,
    output wire [DIE_COUNT*`RRM_PLANES-1:0] plane_nonzero,
    output wire [DIE_COUNT*`RRM_PLANES-1:0] plane_zero
);

  `include "rrm_defs.vh"

  // Entry e holds die e / 4 and plane e % 4.
  localparam integer ENTRIES = DIE_COUNT * RRM_PLANES;
  localparam integer ENTRY_IDX_W = DIE_IDX_W + RRM_PLANE_W;
  localparam integer ENTRY_SPAN = 1 << ENTRY_IDX_W;

  wire [    ENTRIES-1:0] wr_hit;
  wire [    ENTRIES-1:0] ok_entry;
  wire [  DIE_COUNT-1:0] status_clear_hit;
  reg  [  DIE_COUNT-1:0] timeout_clear_reg;
  wire [ RRM_LEVELS-1:0] level_match;
  wire [ RRM_LEVELS-1:0] check_level_match;
  wire [ RRM_LEVELS-1:0] level_nonzero_next[0:ENTRIES-1];
  wire [ RRM_LEVELS-1:0] level_zero_next   [0:ENTRIES-1];
  reg  [    ENTRIES-1:0] nonzero_reg;
  reg  [    ENTRIES-1:0] zero_reg;
  wire [ENTRY_IDX_W-1:0] cmp_entry;
  wire [ENTRY_IDX_W-1:0] check_entry;

  genvar die;
  genvar entry;
  genvar level;

  assign cmp_entry   = {cmp_die, cmp_plane};
  assign check_entry = {check_die, check_plane};

  // DIE DECODE
  generate
    for (die = 0; die < DIE_COUNT; die = die + 1) begin : g_die_hit
      assign status_clear_hit[die] = error_clear_hit[die] ||
          (command_clear_valid && (command_clear_die == die));

      // The timeout clear comes late in the cycle from the op timer sweep, so it
      // is registered per die and applied to the known bits a cycle later. Until
      // then the registered strobe masks the known bits and the level flags,
      // and every reader sees the values of an immediate clear.
      always @(posedge clk) begin
        if (!rst_n) begin
          timeout_clear_reg[die] <= 1'b0;
        end else begin
          timeout_clear_reg[die] <= timeout_clear_valid && (timeout_clear_die == die);
        end
      end
    end

    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry_hit
      localparam integer EDIE = entry / RRM_PLANES;
      localparam [DIE_IDX_W-1:0] EDIE_INDEX = EDIE[DIE_IDX_W-1:0];
      localparam integer EPLANE = entry % RRM_PLANES;
      localparam [RRM_PLANE_W-1:0] EPLANE_INDEX = EPLANE[RRM_PLANE_W-1:0];
      assign wr_hit[entry] = wr_valid && (wr_die == EDIE_INDEX) &&
          (wr_all_planes || (wr_plane == EPLANE_INDEX));
      assign ok_entry[entry] = ok_hit[EDIE] && (ok_all_planes || (ok_plane == EPLANE_INDEX));
    end
  endgenerate

  // Padded copies of the per-die strobes, so that no index passes the end.
  localparam integer DIE_SPAN = 1 << DIE_IDX_W;

  wire [  DIE_SPAN-1:0] status_clear_padded;
  wire [  DIE_SPAN-1:0] timeout_clear_padded;
  wire [ENTRY_SPAN-1:0] ok_entry_padded;

  generate
    if (DIE_SPAN > DIE_COUNT) begin : g_pad
      assign status_clear_padded  = {{(DIE_SPAN - DIE_COUNT) {1'b0}}, status_clear_hit};
      assign timeout_clear_padded = {{(DIE_SPAN - DIE_COUNT) {1'b0}}, timeout_clear_reg};
      assign ok_entry_padded      = {{(ENTRY_SPAN - ENTRIES) {1'b0}}, ok_entry};
    end else begin : g_no_pad
      assign status_clear_padded  = status_clear_hit;
      assign timeout_clear_padded = timeout_clear_reg;
      assign ok_entry_padded      = ok_entry;
    end
  endgenerate

  // LEVEL ARRAYS
  // A SET_OFFSETS writes its values at issue with the known bit clear, and the
  // status OK only sets the known bits, so the status path keeps no offsets.
  generate
    for (level = 0; level < RRM_LEVELS; level = level + 1) begin : g_level
      reg  [ RRM_OFS_W-1:0] value_reg    [   0:ENTRIES-1];
      reg  [   ENTRIES-1:0] known_reg;
      wire [   ENTRIES-1:0] known_next;
      wire [ RRM_OFS_W-1:0] value_padded [0:ENTRY_SPAN-1];
      wire [ENTRY_SPAN-1:0] known_padded;
      wire                  cmp_known;
      wire                  check_known;

      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
        localparam integer EDIE = entry / RRM_PLANES;

        always @(posedge clk) begin
          if (wr_hit[entry] && wr_mask[level]) begin
            value_reg[entry] <= wr_offsets[level*RRM_OFS_W+:RRM_OFS_W];
          end
        end

        assign known_next[entry] = !status_clear_hit[EDIE] && !(wr_hit[entry] && wr_mask[level]) &&
            ((known_reg[entry] && !timeout_clear_reg[EDIE]) || (ok_entry[entry] && ok_mask[level]));

        always @(posedge clk) begin
          if (!rst_n) begin
            known_reg[entry] <= 1'b0;
          end else begin
            known_reg[entry] <= known_next[entry];
          end
        end

        // A write clears the known bit, so the old value may stand in for the next one.
        assign level_nonzero_next[entry][level] = known_next[entry] &&
            (value_reg[entry] != {RRM_OFS_W{1'b0}});
        assign level_zero_next[entry][level] = known_next[entry] &&
            (value_reg[entry] == {RRM_OFS_W{1'b0}});
      end

      for (entry = 0; entry < ENTRY_SPAN; entry = entry + 1) begin : g_padded
        if (entry < ENTRIES) begin : g_entry
          assign value_padded[entry] = value_reg[entry];
          assign known_padded[entry] = known_reg[entry];
        end else begin : g_zero
          assign value_padded[entry] = {RRM_OFS_W{1'b0}};
          assign known_padded[entry] = 1'b0;
        end
      end

      // A clear or confirm in the compare cycle is seen by the compare. A die in
      // the issue stage never waits for an op, so the timeout clear never meets
      // the issue compare, in this cycle or delayed, and is left out of it.
      assign cmp_known = !status_clear_padded[cmp_die] &&
          (known_padded[cmp_entry] || (ok_entry_padded[cmp_entry] && ok_mask[level]));
      assign level_match[level] = !cmp_mask[level] || (cmp_known &&
          (value_padded[cmp_entry] == cmp_offsets[level*RRM_OFS_W+:RRM_OFS_W]));

      // A member's die may have the group's op outstanding, so this compare
      // also sees the delayed timeout clear.
      assign check_known = !status_clear_padded[check_die] && !timeout_clear_padded[check_die] &&
          (known_padded[check_entry] || (ok_entry_padded[check_entry] && ok_mask[level]));
      assign check_level_match[level] = !check_mask[level] || (check_known &&
          (value_padded[check_entry] == check_offsets[level*RRM_OFS_W+:RRM_OFS_W]));
    end
  endgenerate

  assign cmp_match   = &level_match;
  assign check_match = &check_level_match;

  // LEVEL FLAGS
  // The flags are taken from the next state of the levels, so they are
  // registered without lagging them and RESTORE never sees a level already
  // cleared.
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_flags
      localparam integer EDIE = entry / RRM_PLANES;

      always @(posedge clk) begin
        if (!rst_n) begin
          nonzero_reg[entry] <= 1'b0;
          zero_reg[entry]    <= 1'b0;
        end else begin
          nonzero_reg[entry] <= |level_nonzero_next[entry];
          zero_reg[entry]    <= &level_zero_next[entry];
        end
      end

      assign plane_nonzero[entry] = nonzero_reg[entry] && !timeout_clear_reg[EDIE];
      assign plane_zero[entry]    = zero_reg[entry] && !timeout_clear_reg[EDIE];
    end

    for (die = 0; die < DIE_COUNT; die = die + 1) begin : g_nonzero
      assign nonzero_known[die] = |plane_nonzero[die*RRM_PLANES+:RRM_PLANES];
    end
  endgenerate

endmodule
