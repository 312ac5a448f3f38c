// History cache lookup: reads tag and data copy A and returns the entry two cycles after the request.
`include "rrm_widths.vh"

module rrm_hcache_lookup #(
    parameter integer CTX_COUNT = 256,
    parameter integer SET_W = 10,
    parameter integer GEN_INDEX_W = 11
) (
    input wire clk,
    input wire rst_n,

    // LOOKUP REQUEST
    input wire                     lookup_valid,
    input wire [   `RRM_CTX_W-1:0] lookup_ctx,
    input wire [   `RRM_GEN_W-1:0] lookup_gen,
    input wire [   `RRM_DIE_W-1:0] lookup_die,
    input wire [ `RRM_BLOCK_W-1:0] lookup_block,
    input wire [  `RRM_ZONE_W-1:0] lookup_zone,
    input wire [    `RRM_PT_W-1:0] lookup_pt,
    input wire                     lookup_host,
    input wire [`RRM_CW_COUNT-1:0] lookup_cwmask,

    // COPY A READ PORTS
    output wire                                   tag_rd_en,
    output wire [                      SET_W-1:0] tag_rd_addr,
    input  wire [         `RRM_HC_TAG_LINE_W-1:0] tag_rd_data,
    output wire                                   data_rd_en,
    output wire [                      SET_W-1:0] data_rd_addr,
    input  wire [`RRM_HC_WAYS*`RRM_HC_DATA_W-1:0] data_rd_data,
    output wire                                   gen_rd_en,
    output wire [                GEN_INDEX_W-1:0] gen_rd_addr,
    input  wire [              `RRM_BLKGEN_W-1:0] gen_rd_data,

    // LOOKUP RESULT
    output reg                      result_valid,
    output reg [    `RRM_CTX_W-1:0] result_ctx,
    output reg [    `RRM_GEN_W-1:0] result_gen,
    output reg [    `RRM_DIE_W-1:0] result_die,
    output reg                      result_host,
    output reg [     `RRM_PT_W-1:0] result_pt,
    output reg [ `RRM_CW_COUNT-1:0] result_cwmask,
    output reg                      result_hit,
    output reg [`RRM_OFFSETS_W-1:0] result_offsets,
    output reg [   `RRM_CONF_W-1:0] result_conf,
    output reg [ `RRM_BLKGEN_W-1:0] result_blkgen,

    // EVENTS
    output reg                     cnt_hit,
    output reg                     cnt_miss,
    output reg                     cnt_member_hit,
    output reg                     cnt_member_miss,
    output reg                     parity_error,
    output reg [`RRM_HC_KEY_W-1:0] error_key,
    output reg [   `RRM_CTX_W-1:0] error_ctx,

    // SCRUB OF FAILED WAYS
    output reg                    scrub_valid,
    output reg [       SET_W-1:0] scrub_set,
    output reg [`RRM_HC_WAYS-1:0] scrub_mask
);

  `include "rrm_defs.vh"

  // ENTRY LAYOUT
  localparam integer WAYS = `RRM_HC_WAYS;
  localparam integer TAG_VALID_BIT = 0;
  localparam integer TAG_KEY_LSB = 1;
  localparam integer TAG_PARITY_BIT = TAG_KEY_LSB + RRM_KEY_W;
  localparam integer TAG_WAY_W = TAG_PARITY_BIT + 1;
  localparam integer DATA_PT_LSB = RRM_OFFSETS_W;
  localparam integer DATA_CONF_LSB = DATA_PT_LSB + RRM_PT_COUNT;
  localparam integer DATA_PARITY_LSB = DATA_CONF_LSB + RRM_CONF_W;
  localparam integer DATA_FIELDS = RRM_LEVELS + 2;
  localparam integer DATA_W = DATA_PARITY_LSB + DATA_FIELDS;

  // REQUEST STAGE
  wire [       SET_W-1:0] set_index;
  wire [ GEN_INDEX_W-1:0] gen_index;

  reg                     req_valid_reg;
  reg  [   RRM_CTX_W-1:0] req_ctx_reg;
  reg  [   RRM_GEN_W-1:0] req_gen_reg;
  reg  [   RRM_DIE_W-1:0] req_die_reg;
  reg  [ RRM_BLOCK_W-1:0] req_block_reg;
  reg  [  RRM_ZONE_W-1:0] req_zone_reg;
  reg  [    RRM_PT_W-1:0] req_pt_reg;
  reg                     req_host_reg;
  reg  [RRM_CW_COUNT-1:0] req_cwmask_reg;
  reg  [       SET_W-1:0] req_set_reg;

  rrm_hcache_hash #(
      .SET_W      (SET_W),
      .GEN_INDEX_W(GEN_INDEX_W)
  ) u_hash (
      .die      (lookup_die),
      .block    (lookup_block),
      .zone     (lookup_zone),
      .set_index(set_index),
      .gen_index(gen_index)
  );

  assign tag_rd_en    = lookup_valid;
  assign tag_rd_addr  = set_index;
  assign data_rd_en   = lookup_valid;
  assign data_rd_addr = set_index;
  assign gen_rd_en    = lookup_valid;
  assign gen_rd_addr  = gen_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
    end else begin
      req_valid_reg <= lookup_valid;
    end
  end

  always @(posedge clk) begin
    if (lookup_valid) begin
      req_ctx_reg    <= lookup_ctx;
      req_gen_reg    <= lookup_gen;
      req_die_reg    <= lookup_die;
      req_block_reg  <= lookup_block;
      req_zone_reg   <= lookup_zone;
      req_pt_reg     <= lookup_pt;
      req_host_reg   <= lookup_host;
      req_cwmask_reg <= lookup_cwmask;
      req_set_reg    <= set_index;
    end
  end

  // WAY COMPARE
  wire    [RRM_KEY_W-1:0] req_key;
  reg     [     WAYS-1:0] tag_ok;
  reg     [     WAYS-1:0] way_match;
  reg     [     WAYS-1:0] hit_way;
  reg     [   DATA_W-1:0] hit_word;
  reg     [TAG_WAY_W-1:0] tag_way;
  integer                 w;

  assign req_key = {req_die_reg, req_block_reg, req_zone_reg};

  always @* begin
    for (w = 0; w < WAYS; w = w + 1) begin
      tag_way = tag_rd_data[w*TAG_WAY_W+:TAG_WAY_W];
      tag_ok[w] = ~^tag_way;
      way_match[w] = tag_ok[w] && tag_way[TAG_VALID_BIT] &&
          (tag_way[TAG_KEY_LSB+:RRM_KEY_W] == req_key);
    end
  end

  // Only one way can hold a key, so the lowest match is the match.
  always @* begin
    hit_way = way_match & ~(way_match - 1'b1);
  end

  always @* begin
    hit_word = {DATA_W{1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin
      hit_word = hit_word | (data_rd_data[w*DATA_W+:DATA_W] & {DATA_W{hit_way[w]}});
    end
  end

  // FIELD PARITY OF THE MATCHING WAY
  reg     [ DATA_FIELDS-1:0] field_ok;
  wire                       data_ok;
  wire    [RRM_PT_COUNT-1:0] hit_pt_valid;
  wire                       pt_valid;
  wire                       hit;
  wire                       any_error;
  wire    [        WAYS-1:0] failed_ways;
  integer                    level;

  always @* begin
    for (level = 0; level < RRM_LEVELS; level = level + 1) begin
      field_ok[level] = ~^{hit_word[DATA_PARITY_LSB+level], hit_word[level*RRM_OFS_W+:RRM_OFS_W]};
    end
    field_ok[RRM_LEVELS] = ~^{hit_word[DATA_PARITY_LSB+RRM_LEVELS],
                              hit_word[DATA_PT_LSB+:RRM_PT_COUNT]};
    field_ok[RRM_LEVELS+1] = ~^{hit_word[DATA_PARITY_LSB+RRM_LEVELS+1],
                                hit_word[DATA_CONF_LSB+:RRM_CONF_W]};
  end

  assign data_ok = &field_ok;
  assign hit_pt_valid = hit_word[DATA_PT_LSB+:RRM_PT_COUNT];
  assign pt_valid = hit_pt_valid[req_pt_reg];
  assign hit = (|way_match) && data_ok && pt_valid;
  assign failed_ways = ~tag_ok | (hit_way & {WAYS{!data_ok}});
  assign any_error = |failed_ways;

  // Lookups of XOR member reads count apart from those of the FTL's reads.
  wire member_lookup;

  assign member_lookup = (req_ctx_reg >= CTX_COUNT[RRM_CTX_W-1:0]);

  // RESULT REGISTER
  always @(posedge clk) begin
    if (!rst_n) begin
      result_valid    <= 1'b0;
      cnt_hit         <= 1'b0;
      cnt_miss        <= 1'b0;
      cnt_member_hit  <= 1'b0;
      cnt_member_miss <= 1'b0;
      parity_error    <= 1'b0;
      scrub_valid     <= 1'b0;
    end else begin
      result_valid    <= req_valid_reg;
      cnt_hit         <= req_valid_reg && !member_lookup && hit;
      cnt_miss        <= req_valid_reg && !member_lookup && !hit;
      cnt_member_hit  <= req_valid_reg && member_lookup && hit;
      cnt_member_miss <= req_valid_reg && member_lookup && !hit;
      parity_error    <= req_valid_reg && any_error;
      scrub_valid     <= req_valid_reg && any_error;
    end
  end

  always @(posedge clk) begin
    if (req_valid_reg) begin
      result_ctx     <= req_ctx_reg;
      result_gen     <= req_gen_reg;
      result_die     <= req_die_reg;
      result_host    <= req_host_reg;
      result_pt      <= req_pt_reg;
      result_cwmask  <= req_cwmask_reg;
      result_hit     <= hit;
      result_offsets <= hit ? hit_word[RRM_OFFSETS_W-1:0] : {RRM_OFFSETS_W{1'b0}};
      result_conf    <= hit ? hit_word[DATA_CONF_LSB+:RRM_CONF_W] : {RRM_CONF_W{1'b0}};
      result_blkgen  <= gen_rd_data;
      scrub_set      <= req_set_reg;
      scrub_mask     <= failed_ways;
      error_key      <= req_key;
      error_ctx      <= req_ctx_reg;
    end
  end

endmodule
