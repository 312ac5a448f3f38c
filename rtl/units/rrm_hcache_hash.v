// Set and block-generation indexes of the history cache, each an XOR fold of the key bits.
`include "rrm_widths.vh"

module rrm_hcache_hash #(
    parameter integer SET_W = 10,
    parameter integer GEN_INDEX_W = 11
) (
    input  wire [  `RRM_DIE_W-1:0] die,
    input  wire [`RRM_BLOCK_W-1:0] block,
    input  wire [ `RRM_ZONE_W-1:0] zone,
    output reg  [       SET_W-1:0] set_index,
    output reg  [ GEN_INDEX_W-1:0] gen_index
);

  `include "rrm_defs.vh"

  localparam integer BLOCK_KEY_W = RRM_DIE_W + RRM_BLOCK_W;

  wire [  RRM_KEY_W-1:0] key;
  wire [BLOCK_KEY_W-1:0] block_key;

  assign key       = {die, block, zone};
  assign block_key = {die, block};

  // Bit i of the key lands on bit (i mod width) of the index. The zone sits in
  // the lowest key bits and no other bit of a block's key moves, so the four
  // zones of one block always fall in four different sets.
  integer i;

  always @* begin
    set_index = {SET_W{1'b0}};
    for (i = 0; i < RRM_KEY_W; i = i + 1) begin
      set_index[i%SET_W] = set_index[i%SET_W] ^ key[i];
    end
  end

  always @* begin
    gen_index = {GEN_INDEX_W{1'b0}};
    for (i = 0; i < BLOCK_KEY_W; i = i + 1) begin
      gen_index[i%GEN_INDEX_W] = gen_index[i%GEN_INDEX_W] ^ block_key[i];
    end
  end

endmodule
