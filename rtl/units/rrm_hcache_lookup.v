// History cache lookup: reads the zone's and the neighbour's set in copy A and forms the clamped first read.
`include "rrm_widths.vh"

module rrm_hcache_lookup #(
    parameter integer CTX_COUNT = 256,
    parameter integer SET_W = 10,
    parameter integer GEN_INDEX_W = 11
) (
    input wire clk,
    input wire rst_n,

    // LOOKUP REQUEST
    input wire                         lookup_valid,
    input wire [       `RRM_CTX_W-1:0] lookup_ctx,
    input wire [       `RRM_GEN_W-1:0] lookup_gen,
    input wire [       `RRM_DIE_W-1:0] lookup_die,
    input wire [     `RRM_BLOCK_W-1:0] lookup_block,
    input wire [      `RRM_ZONE_W-1:0] lookup_zone,
    input wire [        `RRM_PT_W-1:0] lookup_pt,
    input wire                         lookup_host,
    input wire [    `RRM_CW_COUNT-1:0] lookup_cwmask,
    input wire                         lookup_nbr_valid,
    input wire [      `RRM_ZONE_W-1:0] lookup_nbr_zone,
    input wire [  `RRM_INTERP_T_W-1:0] lookup_weight,
    input wire [      `RRM_CONF_W-1:0] lookup_min_conf,
    input wire                         lookup_extrap,
    input wire                         lookup_bank,
    input wire [`RRM_TEMP_DELTA_W-1:0] lookup_temp_delta,
    input wire                         lookup_grp,
    input wire [       `RRM_GRP_W-1:0] lookup_grp_slot,
    input wire [ `RRM_GRP_PLACE_W-1:0] lookup_grp_place,

    // TABLE WRITES
    input wire                       tbl_wr_valid,
    input wire                       tbl_wr_bank,
    input wire [`RRM_APB_ADDR_W-1:0] tbl_wr_addr,
    input wire [`RRM_APB_DATA_W-1:0] tbl_wr_data,

    // COPY A READ PORTS, EVEN AND ODD SETS
    output wire                                   even_rd_en,
    output wire [                      SET_W-2:0] even_rd_addr,
    input  wire [         `RRM_HC_TAG_LINE_W-1:0] even_tag_rd_data,
    input  wire [`RRM_HC_WAYS*`RRM_HC_DATA_W-1:0] even_data_rd_data,
    output wire                                   odd_rd_en,
    output wire [                      SET_W-2:0] odd_rd_addr,
    input  wire [         `RRM_HC_TAG_LINE_W-1:0] odd_tag_rd_data,
    input  wire [`RRM_HC_WAYS*`RRM_HC_DATA_W-1:0] odd_data_rd_data,
    output wire                                   gen_rd_en,
    output wire [                GEN_INDEX_W-1:0] gen_rd_addr,
    input  wire [              `RRM_BLKGEN_W-1:0] gen_rd_data,

    // LOOKUP RESULT
    output reg                         result_valid,
    output reg [       `RRM_CTX_W-1:0] result_ctx,
    output reg [       `RRM_GEN_W-1:0] result_gen,
    output reg [       `RRM_DIE_W-1:0] result_die,
    output reg                         result_host,
    output reg [        `RRM_PT_W-1:0] result_pt,
    output reg [    `RRM_CW_COUNT-1:0] result_cwmask,
    output reg                         result_hit,
    output reg [`RRM_HC_OFFSETS_W-1:0] result_offsets,
    output reg [`RRM_TEMP_TERMS_W-1:0] result_temp,
    output reg [      `RRM_CONF_W-1:0] result_conf,
    output reg [    `RRM_BLKGEN_W-1:0] result_blkgen,
    output reg                         result_grp,
    output reg [       `RRM_GRP_W-1:0] result_grp_slot,
    output reg [ `RRM_GRP_PLACE_W-1:0] result_grp_place,

    // FIRST READ OFFSETS
    output reg                      first_valid,
    output reg [    `RRM_CTX_W-1:0] first_ctx,
    output reg [`RRM_OFFSETS_W-1:0] first_offsets,

    // EVENTS
    output reg                      cnt_hit,
    output reg                      cnt_miss,
    output reg                      cnt_member_hit,
    output reg                      cnt_member_miss,
    output reg                      cnt_pred_clamp,
    output reg                      parity_error,
    output wire [`RRM_HC_KEY_W-1:0] error_key,
    output reg  [   `RRM_CTX_W-1:0] error_ctx,
    output reg                      nbr_parity_error,
    output wire [`RRM_HC_KEY_W-1:0] nbr_error_key,

    // SCRUB OF FAILED WAYS
    output wire                     scrub_valid,
    output wire [        SET_W-1:0] scrub_set,
    output wire [ `RRM_HC_WAYS-1:0] scrub_mask,
    output wire [`RRM_HC_KEY_W-1:0] scrub_key
);

  `include "rrm_defs.vh"

  // ENTRY LAYOUT
  localparam integer WAYS = `RRM_HC_WAYS;
  localparam integer TAG_VALID_BIT = 0;
  localparam integer TAG_KEY_LSB = 1;
  localparam integer TAG_PARITY_BIT = TAG_KEY_LSB + RRM_KEY_W;
  localparam integer TAG_WAY_W = TAG_PARITY_BIT + 1;
  localparam integer TAG_LINE_W = WAYS * TAG_WAY_W;
  localparam integer DATA_PT_LSB = RRM_HC_OFFSETS_W;
  localparam integer DATA_CONF_LSB = DATA_PT_LSB + RRM_PT_COUNT;
  localparam integer DATA_PARITY_LSB = DATA_CONF_LSB + RRM_CONF_W;
  localparam integer DATA_FIELDS = RRM_LEVELS + 2;
  localparam integer DATA_W = DATA_PARITY_LSB + DATA_FIELDS;
  localparam integer BLOCK_KEY_W = RRM_KEY_W - RRM_ZONE_W;

  // FIRST READ WIDTHS
  // An entry is 8 bits and the term 7, and an extrapolated sum reaches about
  // +-430 before the clamp.
  localparam integer ENTRY_W = RRM_HC_OFS_W;
  localparam integer TERM_W = RRM_TEMP_TERMS_W / RRM_LEVELS;
  localparam integer DIFF_W = ENTRY_W + 1;
  localparam integer PRODUCT_W = DIFF_W + RRM_INTERP_T_W;
  localparam integer FRACTION_W = 4;
  localparam integer STEP_W = DIFF_W;
  localparam integer SUM_W = ENTRY_W + 2;

  // REQUEST STAGE
  wire [         SET_W-1:0] set_index;
  wire [   GEN_INDEX_W-1:0] gen_index;
  wire [         SET_W-2:0] zone_row;
  wire [         SET_W-2:0] nbr_row;
  wire                      zone_odd;

  reg                       req_valid_reg;
  reg  [     RRM_CTX_W-1:0] req_ctx_reg;
  reg  [     RRM_GEN_W-1:0] req_gen_reg;
  reg  [     RRM_DIE_W-1:0] req_die_reg;
  reg  [   RRM_BLOCK_W-1:0] req_block_reg;
  reg  [    RRM_ZONE_W-1:0] req_zone_reg;
  reg  [      RRM_PT_W-1:0] req_pt_reg;
  reg                       req_host_reg;
  reg  [  RRM_CW_COUNT-1:0] req_cwmask_reg;
  reg  [         SET_W-1:0] req_set_reg;
  reg                       req_nbr_valid_reg;
  reg  [    RRM_ZONE_W-1:0] req_nbr_zone_reg;
  reg  [RRM_INTERP_T_W-1:0] req_weight_reg;
  reg  [    RRM_CONF_W-1:0] req_min_conf_reg;
  reg                       req_extrap_reg;
  reg                       req_bank_reg;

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

  // The zone sits in the lowest key bits and the fold moves no other bit, so
  // the neighbour's set differs from the zone's only in its low two bits. An
  // adjacent zone always flips bit 0, which puts the neighbour in the other
  // half, and only bit 1 of the zones can move its row.
  assign zone_odd = set_index[0];
  assign zone_row = set_index[SET_W-1:1];
  assign nbr_row = {set_index[SET_W-1:2], set_index[1] ^ lookup_zone[1] ^ lookup_nbr_zone[1]};

  assign even_rd_en   = lookup_valid && (!zone_odd || lookup_nbr_valid);
  assign even_rd_addr = zone_odd ? nbr_row : zone_row;
  assign odd_rd_en    = lookup_valid && (zone_odd || lookup_nbr_valid);
  assign odd_rd_addr  = zone_odd ? zone_row : nbr_row;
  assign gen_rd_en    = lookup_valid;
  assign gen_rd_addr  = gen_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg     <= 1'b0;
      req_nbr_valid_reg <= 1'b0;
    end else begin
      req_valid_reg     <= lookup_valid;
      req_nbr_valid_reg <= lookup_valid && lookup_nbr_valid;
    end
  end

  always @(posedge clk) begin
    if (lookup_valid) begin
      req_ctx_reg      <= lookup_ctx;
      req_gen_reg      <= lookup_gen;
      req_die_reg      <= lookup_die;
      req_block_reg    <= lookup_block;
      req_zone_reg     <= lookup_zone;
      req_pt_reg       <= lookup_pt;
      req_host_reg     <= lookup_host;
      req_cwmask_reg   <= lookup_cwmask;
      req_set_reg      <= set_index;
      req_nbr_zone_reg <= lookup_nbr_zone;
      req_weight_reg   <= lookup_weight;
      req_min_conf_reg <= lookup_min_conf;
      req_extrap_reg   <= lookup_extrap;
      req_bank_reg     <= lookup_bank;
    end
  end

  // GROUP FIELDS
  // Intake alone decides membership, so the lookup only carries them.
  reg                       req_grp_reg;
  reg [      RRM_GRP_W-1:0] req_grp_slot_reg;
  reg [RRM_GRP_PLACE_W-1:0] req_grp_place_reg;

  always @(posedge clk) begin
    if (lookup_valid) begin
      req_grp_reg       <= lookup_grp;
      req_grp_slot_reg  <= lookup_grp_slot;
      req_grp_place_reg <= lookup_grp_place;
    end
    if (req_valid_reg) begin
      result_grp       <= req_grp_reg;
      result_grp_slot  <= req_grp_slot_reg;
      result_grp_place <= req_grp_place_reg;
    end
  end

  // TABLE WRITE REGISTER
  reg                       wr_valid_reg;
  reg                       wr_bank_reg;
  reg [`RRM_APB_ADDR_W-1:0] wr_addr_reg;
  reg [`RRM_APB_DATA_W-1:0] wr_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_reg <= 1'b0;
    end else begin
      wr_valid_reg <= tbl_wr_valid;
    end
  end

  always @(posedge clk) begin
    if (tbl_wr_valid) begin
      wr_bank_reg <= tbl_wr_bank;
      wr_addr_reg <= tbl_wr_addr;
      wr_data_reg <= tbl_wr_data;
    end
  end

  // LEVEL MAP AND COEFFICIENT COPIES
  wire [2*RRM_LEVELS*RRM_PT_W-1:0] lmap_pt;
  wire [2*RRM_LEVELS*RRM_OFS_W-1:0] lmap_min;
  wire [2*RRM_LEVELS*RRM_OFS_W-1:0] lmap_max;
  wire [2*RRM_LEVELS*RRM_LMAP_WEIGHT_W-1:0] lmap_weight;
  wire [2*RRM_LEVELS*RRM_TEMP_COEF_W-1:0] coef;

  rrm_lmap u_lmap (
      .clk         (clk),
      .rst_n       (rst_n),
      .tbl_wr_valid(wr_valid_reg),
      .tbl_wr_bank (wr_bank_reg),
      .tbl_wr_addr (wr_addr_reg),
      .tbl_wr_data (wr_data_reg),
      .lmap_pt     (lmap_pt),
      .lmap_min    (lmap_min),
      .lmap_max    (lmap_max),
      .lmap_weight (lmap_weight)
  );

  rrm_hcache_coef u_coef (
      .clk         (clk),
      .rst_n       (rst_n),
      .tbl_wr_valid(wr_valid_reg),
      .tbl_wr_bank (wr_bank_reg),
      .tbl_wr_addr (wr_addr_reg),
      .tbl_wr_data (wr_data_reg),
      .coef        (coef)
  );

  // The valley weights are read by the valley tracker only.
  wire unused_weight = ^lmap_weight;

  // TEMPERATURE TERM
  wire [RRM_TEMP_TERMS_W-1:0] terms;

  rrm_hcache_temp u_temp (
      .clk              (clk),
      .lookup_valid     (lookup_valid),
      .lookup_bank      (lookup_bank),
      .lookup_temp_delta(lookup_temp_delta),
      .coef             (coef),
      .terms            (terms)
  );

  // HALF SELECT
  wire [ TAG_LINE_W-1:0] zone_line;
  wire [WAYS*DATA_W-1:0] zone_words;
  wire [ TAG_LINE_W-1:0] nbr_line;
  wire [WAYS*DATA_W-1:0] nbr_words;

  assign zone_line  = req_set_reg[0] ? odd_tag_rd_data : even_tag_rd_data;
  assign zone_words = req_set_reg[0] ? odd_data_rd_data : even_data_rd_data;
  assign nbr_line   = req_set_reg[0] ? even_tag_rd_data : odd_tag_rd_data;
  assign nbr_words  = req_set_reg[0] ? even_data_rd_data : odd_data_rd_data;

  // WAY COMPARE
  wire    [RRM_KEY_W-1:0] req_key;
  wire    [RRM_KEY_W-1:0] nbr_key;
  reg     [     WAYS-1:0] tag_ok;
  reg     [     WAYS-1:0] way_match;
  reg     [     WAYS-1:0] hit_way;
  reg     [   DATA_W-1:0] hit_word;
  reg     [     WAYS-1:0] nbr_tag_ok;
  reg     [     WAYS-1:0] nbr_way_match;
  reg     [     WAYS-1:0] nbr_hit_way;
  reg     [   DATA_W-1:0] nbr_word;
  reg     [TAG_WAY_W-1:0] tag_way;
  reg     [TAG_WAY_W-1:0] nbr_tag_way;
  integer                 w;

  assign req_key = {req_die_reg, req_block_reg, req_zone_reg};
  assign nbr_key = {req_die_reg, req_block_reg, req_nbr_zone_reg};

  always @* begin
    for (w = 0; w < WAYS; w = w + 1) begin
      tag_way = zone_line[w*TAG_WAY_W+:TAG_WAY_W];
      tag_ok[w] = ~^tag_way;
      way_match[w] = tag_ok[w] && tag_way[TAG_VALID_BIT] &&
          (tag_way[TAG_KEY_LSB+:RRM_KEY_W] == req_key);
      nbr_tag_way = nbr_line[w*TAG_WAY_W+:TAG_WAY_W];
      nbr_tag_ok[w] = ~^nbr_tag_way;
      nbr_way_match[w] = nbr_tag_ok[w] && nbr_tag_way[TAG_VALID_BIT] &&
          (nbr_tag_way[TAG_KEY_LSB+:RRM_KEY_W] == nbr_key);
    end
  end

  // Only one way can hold a key, so the lowest match is the match.
  always @* begin
    hit_way     = way_match & ~(way_match - 1'b1);
    nbr_hit_way = nbr_way_match & ~(nbr_way_match - 1'b1);
  end

  always @* begin
    hit_word = {DATA_W{1'b0}};
    nbr_word = {DATA_W{1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin
      hit_word = hit_word | (zone_words[w*DATA_W+:DATA_W] & {DATA_W{hit_way[w]}});
      nbr_word = nbr_word | (nbr_words[w*DATA_W+:DATA_W] & {DATA_W{nbr_hit_way[w]}});
    end
  end

  // FIELD PARITY OF THE MATCHING WAYS
  reg     [DATA_FIELDS-1:0] field_ok;
  reg     [DATA_FIELDS-1:0] nbr_field_ok;
  integer                   level;

  always @* begin
    for (level = 0; level < RRM_LEVELS; level = level + 1) begin
      field_ok[level] = ~^{hit_word[DATA_PARITY_LSB+level], hit_word[level*ENTRY_W+:ENTRY_W]};
      nbr_field_ok[level] = ~^{nbr_word[DATA_PARITY_LSB+level], nbr_word[level*ENTRY_W+:ENTRY_W]};
    end
    field_ok[RRM_LEVELS] = ~^{hit_word[DATA_PARITY_LSB+RRM_LEVELS],
                              hit_word[DATA_PT_LSB+:RRM_PT_COUNT]};
    field_ok[RRM_LEVELS+1] = ~^{hit_word[DATA_PARITY_LSB+RRM_LEVELS+1],
                                hit_word[DATA_CONF_LSB+:RRM_CONF_W]};
    nbr_field_ok[RRM_LEVELS] = ~^{nbr_word[DATA_PARITY_LSB+RRM_LEVELS],
                                  nbr_word[DATA_PT_LSB+:RRM_PT_COUNT]};
    nbr_field_ok[RRM_LEVELS+1] = ~^{nbr_word[DATA_PARITY_LSB+RRM_LEVELS+1],
                                    nbr_word[DATA_CONF_LSB+:RRM_CONF_W]};
  end

  // ZONE ENTRY
  wire                    data_ok;
  wire [RRM_PT_COUNT-1:0] hit_pt_valid;
  wire                    pt_valid;
  wire                    hit;
  wire [  RRM_CONF_W-1:0] hit_conf;
  wire                    any_error;
  wire [        WAYS-1:0] failed_ways;

  assign data_ok = &field_ok;
  assign hit_pt_valid = hit_word[DATA_PT_LSB+:RRM_PT_COUNT];
  assign pt_valid = hit_pt_valid[req_pt_reg];
  assign hit = (|way_match) && data_ok && pt_valid;
  assign hit_conf = hit_word[DATA_CONF_LSB+:RRM_CONF_W];
  assign failed_ways = ~tag_ok | (hit_way & {WAYS{!data_ok}});
  assign any_error = |failed_ways;

  // NEIGHBOUR ENTRY
  wire                    nbr_data_ok;
  wire [RRM_PT_COUNT-1:0] nbr_pt_valid;
  wire                    nbr_pt_ok;
  wire [  RRM_CONF_W-1:0] nbr_conf;
  wire                    nbr_conf_ok;
  wire                    zone_conf_ok;
  wire [        WAYS-1:0] nbr_failed_ways;
  wire                    nbr_error;

  assign nbr_data_ok = &nbr_field_ok;
  assign nbr_pt_valid = nbr_word[DATA_PT_LSB+:RRM_PT_COUNT];
  assign nbr_pt_ok = nbr_pt_valid[req_pt_reg];
  assign nbr_conf = nbr_word[DATA_CONF_LSB+:RRM_CONF_W];
  assign nbr_conf_ok = (nbr_conf >= req_min_conf_reg);
  assign zone_conf_ok = (hit_conf >= req_min_conf_reg);
  assign nbr_failed_ways = (~nbr_tag_ok | (nbr_hit_way & {WAYS{!nbr_data_ok}})) &
      {WAYS{req_nbr_valid_reg}};
  assign nbr_error = |nbr_failed_ways;

  // Lookups of XOR member reads count apart from those of the FTL's reads.
  wire member_lookup;

  assign member_lookup = (req_ctx_reg >= CTX_COUNT[RRM_CTX_W-1:0]);

  // LEGAL RANGES OF THE JOB'S BANK AND PAGE TYPE
  // The ranges are picked here, from registers only, so that the first-read
  // stage holds no more than the arithmetic and the compare.
  reg     [   RRM_LEVELS-1:0] pt_levels;
  reg     [RRM_OFFSETS_W-1:0] level_low;
  reg     [RRM_OFFSETS_W-1:0] level_high;
  integer                     entry;

  always @* begin
    pt_levels  = {RRM_LEVELS{1'b0}};
    level_low  = {RRM_OFFSETS_W{1'b0}};
    level_high = {RRM_OFFSETS_W{1'b0}};
    for (level = 0; level < RRM_LEVELS; level = level + 1) begin
      entry = req_bank_reg ? level + RRM_LEVELS : level;
      pt_levels[level] = (lmap_pt[entry*RRM_PT_W+:RRM_PT_W] == req_pt_reg);
      level_low[level*RRM_OFS_W+:RRM_OFS_W] = lmap_min[entry*RRM_OFS_W+:RRM_OFS_W];
      level_high[level*RRM_OFS_W+:RRM_OFS_W] = lmap_max[entry*RRM_OFS_W+:RRM_OFS_W];
    end
  end

  // RESULT REGISTER
  reg [     BLOCK_KEY_W-1:0] error_block_key_reg;
  reg [      RRM_ZONE_W-1:0] error_zone_reg;
  reg [      RRM_ZONE_W-1:0] nbr_error_zone_reg;
  reg [           SET_W-1:0] error_set_reg;
  reg [            WAYS-1:0] failed_ways_reg;
  reg [            WAYS-1:0] nbr_failed_ways_reg;
  reg                        nbr_usable_reg;
  reg                        zone_conf_ok_reg;
  reg [  RRM_INTERP_T_W-1:0] interp_weight_reg;
  reg [RRM_HC_OFFSETS_W-1:0] nbr_offsets_reg;
  reg                        extrap_reg;
  reg [      RRM_LEVELS-1:0] pt_levels_reg;
  reg [   RRM_OFFSETS_W-1:0] level_low_reg;
  reg [   RRM_OFFSETS_W-1:0] level_high_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      result_valid     <= 1'b0;
      cnt_hit          <= 1'b0;
      cnt_miss         <= 1'b0;
      cnt_member_hit   <= 1'b0;
      cnt_member_miss  <= 1'b0;
      parity_error     <= 1'b0;
      nbr_parity_error <= 1'b0;
    end else begin
      result_valid     <= req_valid_reg;
      cnt_hit          <= req_valid_reg && !member_lookup && hit;
      cnt_miss         <= req_valid_reg && !member_lookup && !hit;
      cnt_member_hit   <= req_valid_reg && member_lookup && hit;
      cnt_member_miss  <= req_valid_reg && member_lookup && !hit;
      parity_error     <= req_valid_reg && any_error;
      nbr_parity_error <= nbr_error;
    end
  end

  always @(posedge clk) begin
    if (req_valid_reg) begin
      result_ctx          <= req_ctx_reg;
      result_gen          <= req_gen_reg;
      result_die          <= req_die_reg;
      result_host         <= req_host_reg;
      result_pt           <= req_pt_reg;
      result_cwmask       <= req_cwmask_reg;
      result_hit          <= hit;
      result_offsets      <= hit ? hit_word[RRM_HC_OFFSETS_W-1:0] : {RRM_HC_OFFSETS_W{1'b0}};
      result_temp         <= terms;
      result_conf         <= hit ? hit_conf : {RRM_CONF_W{1'b0}};
      result_blkgen       <= gen_rd_data;
      error_set_reg       <= req_set_reg;
      failed_ways_reg     <= failed_ways;
      nbr_failed_ways_reg <= nbr_failed_ways;
      error_block_key_reg <= {req_die_reg, req_block_reg};
      error_zone_reg      <= req_zone_reg;
      nbr_error_zone_reg  <= req_nbr_zone_reg;
      error_ctx           <= req_ctx_reg;
      nbr_usable_reg      <= req_nbr_valid_reg && (|nbr_way_match) && nbr_pt_ok && nbr_conf_ok;
      zone_conf_ok_reg    <= zone_conf_ok;
      interp_weight_reg   <= req_weight_reg;
      nbr_offsets_reg     <= nbr_word[RRM_HC_OFFSETS_W-1:0];
      extrap_reg          <= req_extrap_reg;
      pt_levels_reg       <= pt_levels;
      level_low_reg       <= level_low;
      level_high_reg      <= level_high;
    end
  end

  assign error_key = {error_block_key_reg, error_zone_reg};
  assign nbr_error_key = {error_block_key_reg, nbr_error_zone_reg};

  // SCRUB REQUEST
  // The zone set's failed ways are cleaned up first, and the neighbour's set
  // only when the zone's set has none. The choice is made after the result
  // register, because the parity check already ends the compare cycle.
  wire [RRM_ZONE_W-1:0] scrub_zone;

  assign scrub_valid = parity_error || nbr_parity_error;
  assign scrub_zone = parity_error ? error_zone_reg : nbr_error_zone_reg;
  assign scrub_set = {
    error_set_reg[SET_W-1:RRM_ZONE_W], error_set_reg[RRM_ZONE_W-1:0] ^ error_zone_reg ^ scrub_zone
  };
  assign scrub_mask = parity_error ? failed_ways_reg : nbr_failed_ways_reg;
  assign scrub_key = {error_block_key_reg, scrub_zone};

  // FIRST READ
  // Each level moves by r = round((n - z) * t / 16), halves away from zero,
  // toward the neighbour when interpolating and away from it when
  // extrapolating. Rounding is odd-symmetric, so z - r is formed as
  // z + round((z - n) * t / 16) by swapping the subtractor's operands. The
  // product's fraction gives a carry into the sum when it is at least one
  // half, or more than one half for a negative product.
  //
  // The term c is added beside the clamp rather than ahead of it: the moved
  // value u = z +- r is compared with the bounds less c, which come from
  // registers and are ready early, while u + c is formed in parallel.
  reg        [       ENTRY_W-1:0] zone_offset;
  reg        [       ENTRY_W-1:0] nbr_offset;
  reg signed [        DIFF_W-1:0] difference;
  reg signed [     PRODUCT_W-1:0] product;
  reg        [        STEP_W-1:0] step;
  reg                             negative;
  reg                             round_up;
  reg signed [         SUM_W-1:0] moved;
  reg signed [         SUM_W-1:0] term;
  reg        [     RRM_OFS_W-1:0] sum;
  reg signed [         SUM_W-1:0] low;
  reg signed [         SUM_W-1:0] high;
  reg        [ RRM_OFFSETS_W-1:0] clamped_offsets;
  reg        [    RRM_LEVELS-1:0] clamp_low;
  reg        [    RRM_LEVELS-1:0] clamp_high;
  wire                            interp;
  wire       [RRM_INTERP_T_W-1:0] interp_weight;

  // The neighbour's checks are joined here rather than in the compare cycle,
  // which the parity checks already fill. A data error in the neighbour's way
  // is one of its set's parity errors, so it needs no term of its own.
  assign interp = result_hit && nbr_usable_reg && !nbr_parity_error && zone_conf_ok_reg;
  assign interp_weight = interp ? interp_weight_reg : {RRM_INTERP_T_W{1'b0}};

  always @* begin
    clamped_offsets = {RRM_OFFSETS_W{1'b0}};
    clamp_low = {RRM_LEVELS{1'b0}};
    clamp_high = {RRM_LEVELS{1'b0}};
    for (level = 0; level < RRM_LEVELS; level = level + 1) begin
      zone_offset = result_offsets[level*ENTRY_W+:ENTRY_W];
      nbr_offset  = nbr_offsets_reg[level*ENTRY_W+:ENTRY_W];
      if (extrap_reg) begin
        difference = {zone_offset[ENTRY_W-1], zone_offset} - {nbr_offset[ENTRY_W-1], nbr_offset};
      end else begin
        difference = {nbr_offset[ENTRY_W-1], nbr_offset} - {zone_offset[ENTRY_W-1], zone_offset};
      end
      product = difference * $signed({1'b0, interp_weight});
      step = product[FRACTION_W+:STEP_W];
      negative = product[PRODUCT_W-1];
      round_up = product[FRACTION_W-1] && (!negative || (|product[FRACTION_W-2:0]));
      moved = $signed({{(SUM_W - ENTRY_W) {zone_offset[ENTRY_W-1]}}, zone_offset}) + $signed(
          {{(SUM_W - STEP_W) {step[STEP_W-1]}}, step}) + $signed({{(SUM_W - 1) {1'b0}}, round_up});
      term = $signed(
          {
            {(SUM_W - TERM_W) {result_temp[level*TERM_W+TERM_W-1]}},
            result_temp[level*TERM_W+:TERM_W]
          }
      );
      // Only the low bits of a value inside its range are kept, and a level
      // of another page type is not used.
      sum = moved[RRM_OFS_W-1:0] + term[RRM_OFS_W-1:0];
      low = $signed(
          {
            {(SUM_W - RRM_OFS_W) {level_low_reg[level*RRM_OFS_W+RRM_OFS_W-1]}},
            level_low_reg[level*RRM_OFS_W+:RRM_OFS_W]
          }
      );
      high = $signed(
          {
            {(SUM_W - RRM_OFS_W) {level_high_reg[level*RRM_OFS_W+RRM_OFS_W-1]}},
            level_high_reg[level*RRM_OFS_W+:RRM_OFS_W]
          }
      );
      clamped_offsets[level*RRM_OFS_W+:RRM_OFS_W] = sum;
      if (pt_levels_reg[level]) begin
        if (moved < low - term) begin
          clamped_offsets[level*RRM_OFS_W+:RRM_OFS_W] = low[RRM_OFS_W-1:0];
          clamp_low[level] = 1'b1;
        end else if (moved > high - term) begin
          clamped_offsets[level*RRM_OFS_W+:RRM_OFS_W] = high[RRM_OFS_W-1:0];
          clamp_high[level] = 1'b1;
        end
      end
    end
  end

  // FIRST READ REGISTER
  always @(posedge clk) begin
    if (!rst_n) begin
      first_valid    <= 1'b0;
      cnt_pred_clamp <= 1'b0;
    end else begin
      first_valid    <= result_valid;
      cnt_pred_clamp <= result_valid && (|(clamp_low | clamp_high));
    end
  end

  always @(posedge clk) begin
    if (result_valid) begin
      first_ctx     <= result_ctx;
      first_offsets <= clamped_offsets;
    end
  end

endmodule
