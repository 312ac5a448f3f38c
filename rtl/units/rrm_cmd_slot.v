// Expansion of one template slot into its command byte.
`include "rrm_widths.vh"

module rrm_cmd_slot (
    input wire [`RRM_SLOT_DESC_W-1:0] slot_word,
    input wire [`RRM_ROW_ADDR_W-1:0] row_address,
    input wire [`RRM_COL_ADDR_W-1:0] column_address,
    input wire [`RRM_LUN_W-1:0] lun,
    input wire [`RRM_PLANE_W-1:0] plane,
    input wire [`RRM_OFFSETS_W-1:0] offsets,
    input wire [`RRM_OFS_W-1:0] sense_delta,
    output reg [`RRM_BYTE_W-1:0] slot_byte
);

  `include "rrm_defs.vh"

  localparam integer BYTE_W = 8;
  localparam integer WIDTH_FIELD_W = 3;
  localparam integer SHIFT_W = 3;
  localparam integer LUN_W = RRM_DIE_W - RRM_CHAN_W;

  wire [                 BYTE_W-1:0] value;
  wire [        RRM_SLOT_KIND_W-1:0] kind;
  wire                               sign_magnitude;
  wire [          WIDTH_FIELD_W-1:0] width_field;
  wire [                SHIFT_W-1:0] shift;
  wire [        RRM_LEVEL_IDX_W-1:0] level;

  wire [RRM_OFFSETS_W+RRM_OFS_W-1:0] offsets_padded;
  wire [              RRM_OFS_W-1:0] level_offset;
  wire [              RRM_OFS_W-1:0] number;
  wire                               negative;
  wire [              RRM_OFS_W-1:0] magnitude;
  wire [                 BYTE_W-1:0] field_mask;
  wire [                 BYTE_W-1:0] magnitude_max;
  wire [                 BYTE_W-1:0] magnitude_sat;
  wire [                 BYTE_W-1:0] sign_bit;
  wire [                 BYTE_W-1:0] field;
  wire [                 BYTE_W-1:0] shifted;
  reg  [                 BYTE_W-1:0] address_byte;

  // SLOT FIELDS
  assign value = slot_word[RRM_SLOT_VALUE_LSB+BYTE_W-1:RRM_SLOT_VALUE_LSB];
  assign kind = slot_word[RRM_SLOT_KIND_LSB+RRM_SLOT_KIND_W-1:RRM_SLOT_KIND_LSB];
  assign sign_magnitude = slot_word[RRM_SLOT_ENC_BIT];
  assign width_field = slot_word[RRM_SLOT_WIDTH_LSB+WIDTH_FIELD_W-1:RRM_SLOT_WIDTH_LSB];
  assign shift = slot_word[RRM_SLOT_SHIFT_LSB+SHIFT_W-1:RRM_SLOT_SHIFT_LSB];
  assign level = value[RRM_LEVEL_IDX_W-1:0];

  // LEVEL SELECT
  // Level index 15 names no level and reads as offset zero.
  assign offsets_padded = {{RRM_OFS_W{1'b0}}, offsets};
  assign level_offset = offsets_padded[level*RRM_OFS_W+:RRM_OFS_W];

  assign number = (kind == RRM_SLOT_DELTA) ? sense_delta : level_offset;

  // FIELD ENCODING
  assign negative = number[RRM_OFS_W-1];
  assign magnitude = negative ? (~number + 1'b1) : number;
  assign field_mask = 8'hFF >> (3'd7 - width_field);
  assign magnitude_max = field_mask >> 1;
  assign magnitude_sat = ({1'b0, magnitude} > magnitude_max) ? magnitude_max : {1'b0, magnitude};
  assign sign_bit = negative ? (magnitude_max + 1'b1) : {BYTE_W{1'b0}};

  assign field = sign_magnitude ? (sign_bit | magnitude_sat) : ({negative, number} & field_mask);
  assign shifted = field << shift;

  // ADDRESS BYTES
  always @(*) begin
    case (value[2:0])
      RRM_ADDR_ROW0: address_byte = row_address[7:0];
      RRM_ADDR_ROW1: address_byte = row_address[15:8];
      RRM_ADDR_ROW2: address_byte = row_address[23:16];
      RRM_ADDR_ROW3: address_byte = {4'd0, row_address[27:24]};
      RRM_ADDR_COL0: address_byte = column_address[7:0];
      RRM_ADDR_COL1: address_byte = column_address[15:8];
      RRM_ADDR_LUN: address_byte = {{(BYTE_W - LUN_W) {1'b0}}, lun};
      default: address_byte = {{(BYTE_W - RRM_PLANE_W) {1'b0}}, plane};
    endcase
  end

  // BYTE SELECT
  always @(*) begin
    case (kind)
      RRM_SLOT_CONST: slot_byte = value;
      RRM_SLOT_ADDR: slot_byte = address_byte;
      RRM_SLOT_LEVEL: slot_byte = shifted;
      RRM_SLOT_DELTA: slot_byte = shifted;
      default: slot_byte = {BYTE_W{1'b0}};
    endcase
  end

endmodule
