// History cache of read offsets per die, block and zone, with block generations.
`include "rrm_widths.vh"

module rrm_hcache #(
    parameter integer CACHE_SETS = 1024,
    parameter integer CTX_COUNT  = 256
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

    // LOOKUP RESULT
    output wire                         result_valid,
    output wire [       `RRM_CTX_W-1:0] result_ctx,
    output wire [       `RRM_GEN_W-1:0] result_gen,
    output wire [       `RRM_DIE_W-1:0] result_die,
    output wire                         result_host,
    output wire [        `RRM_PT_W-1:0] result_pt,
    output wire [    `RRM_CW_COUNT-1:0] result_cwmask,
    output wire                         result_hit,
    output wire [`RRM_HC_OFFSETS_W-1:0] result_offsets,
    output wire [`RRM_TEMP_TERMS_W-1:0] result_temp,
    output wire [      `RRM_CONF_W-1:0] result_conf,
    output wire [    `RRM_BLKGEN_W-1:0] result_blkgen,
    output wire                         result_grp,
    output wire [       `RRM_GRP_W-1:0] result_grp_slot,
    output wire [ `RRM_GRP_PLACE_W-1:0] result_grp_place,

    // FIRST READ OFFSETS
    output wire                      first_valid,
    output wire [    `RRM_CTX_W-1:0] first_ctx,
    output wire [`RRM_OFFSETS_W-1:0] first_offsets,

    // CACHE UPDATE
    input  wire                         upd_valid,
    output wire                         upd_ready,
    input  wire [       `RRM_DIE_W-1:0] upd_die,
    input  wire [     `RRM_BLOCK_W-1:0] upd_block,
    input  wire [      `RRM_ZONE_W-1:0] upd_zone,
    input  wire [        `RRM_PT_W-1:0] upd_pt,
    input  wire [      `RRM_LEVELS-1:0] upd_levels,
    input  wire [`RRM_HC_OFFSETS_W-1:0] upd_offsets,
    input  wire [    `RRM_BLKGEN_W-1:0] upd_blkgen,

    // ERASE NOTIFY
    input  wire                    s_erase_valid,
    output wire                    s_erase_ready,
    input  wire [`RRM_ERASE_W-1:0] s_erase_data,

    // STATUS AND EVENTS
    output wire                     cache_ready,
    output wire                     cnt_hit,
    output wire                     cnt_miss,
    output wire                     cnt_member_hit,
    output wire                     cnt_member_miss,
    output wire                     cnt_pred_clamp,
    output wire                     cnt_parity,
    output wire                     cnt_update_drop,
    output wire                     lookup_parity_valid,
    output wire [`RRM_HC_KEY_W-1:0] lookup_parity_key,
    output wire [   `RRM_CTX_W-1:0] lookup_parity_ctx,
    output wire                     nbr_parity_valid,
    output wire [`RRM_HC_KEY_W-1:0] nbr_parity_key,
    output wire [   `RRM_CTX_W-1:0] nbr_parity_ctx,
    output wire                     update_parity_valid,
    output wire [`RRM_HC_KEY_W-1:0] update_parity_key
);

  `include "rrm_defs.vh"

  // ARRAY SIZES
  localparam integer WAYS = `RRM_HC_WAYS;
  localparam integer AGE_W = `RRM_HC_AGE_W;
  localparam integer SET_W = $clog2(CACHE_SETS);
  localparam integer HALF_SETS = CACHE_SETS / 2;
  localparam integer ROW_W = SET_W - 1;
  localparam integer GEN_ENTRIES = `RRM_HC_GEN_ENTRIES;
  localparam integer GEN_INDEX_W = `RRM_HC_GEN_INDEX_W;
  localparam integer TAG_WAY_W = RRM_KEY_W + 2;
  localparam integer TAG_LINE_W = WAYS * TAG_WAY_W;
  localparam integer LINE_W = TAG_LINE_W + WAYS * AGE_W;
  localparam integer DATA_W = RRM_HC_OFFSETS_W + RRM_PT_COUNT + RRM_CONF_W + RRM_LEVELS + 2;
  localparam integer SWEEP_COUNT = (CACHE_SETS > GEN_ENTRIES) ? CACHE_SETS : GEN_ENTRIES;
  localparam integer SWEEP_W = $clog2(SWEEP_COUNT);
  localparam integer SWEEP_LAST = SWEEP_COUNT - 1;
  localparam integer LAST_SET = CACHE_SETS - 1;
  localparam integer LAST_GEN = GEN_ENTRIES - 1;

  // Ages start as a permutation (way w has age w), which true LRU keeps.
  localparam [WAYS*AGE_W-1:0] SWEEP_AGES = {3'd7, 3'd6, 3'd5, 3'd4, 3'd3, 3'd2, 3'd1, 3'd0};

  // RESET SWEEP
  // Tag lines are written invalid and generations zero. Data words are not
  // swept, because nothing reads a data word whose tag way is invalid.
  reg  [SWEEP_W-1:0] sweep_addr_reg;
  reg                sweeping_reg;
  wire               sweep_tag;
  wire               sweep_gen;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_addr_reg <= {SWEEP_W{1'b0}};
      sweeping_reg   <= 1'b1;
    end else if (sweeping_reg) begin
      sweep_addr_reg <= sweep_addr_reg + 1'b1;
      if (sweep_addr_reg == SWEEP_LAST[SWEEP_W-1:0]) begin
        sweeping_reg <= 1'b0;
      end
    end
  end

  generate
    if (CACHE_SETS < SWEEP_COUNT) begin : g_sweep_sets
      assign sweep_tag = sweeping_reg && (sweep_addr_reg <= LAST_SET[SWEEP_W-1:0]);
    end else begin : g_sweep_all_sets
      assign sweep_tag = sweeping_reg;
    end
    if (GEN_ENTRIES < SWEEP_COUNT) begin : g_sweep_gens
      assign sweep_gen = sweeping_reg && (sweep_addr_reg <= LAST_GEN[SWEEP_W-1:0]);
    end else begin : g_sweep_all_gens
      assign sweep_gen = sweeping_reg;
    end
  endgenerate

  assign cache_ready = !sweeping_reg;

  // LOOKUP
  // Copy A is split by set index bit 0, so that a lookup reads the zone's set
  // and the neighbour's set, which always lies in the other half, in one cycle.
  wire                    even_rd_en;
  wire [       ROW_W-1:0] even_rd_addr;
  wire [  TAG_LINE_W-1:0] even_tag_rd_data;
  wire [ WAYS*DATA_W-1:0] even_data_rd_data;
  wire                    odd_rd_en;
  wire [       ROW_W-1:0] odd_rd_addr;
  wire [  TAG_LINE_W-1:0] odd_tag_rd_data;
  wire [ WAYS*DATA_W-1:0] odd_data_rd_data;
  wire                    gen_a_rd_en;
  wire [ GEN_INDEX_W-1:0] gen_a_rd_addr;
  wire [RRM_BLKGEN_W-1:0] gen_a_rd_data;
  wire                    lookup_parity;
  wire                    nbr_parity;
  wire                    scrub_valid;
  wire [       SET_W-1:0] scrub_set;
  wire [        WAYS-1:0] scrub_mask;
  wire [   RRM_KEY_W-1:0] scrub_key;

  rrm_hcache_lookup #(
      .CTX_COUNT  (CTX_COUNT),
      .SET_W      (SET_W),
      .GEN_INDEX_W(GEN_INDEX_W)
  ) u_lookup (
      .clk              (clk),
      .rst_n            (rst_n),
      .lookup_valid     (lookup_valid),
      .lookup_ctx       (lookup_ctx),
      .lookup_gen       (lookup_gen),
      .lookup_die       (lookup_die),
      .lookup_block     (lookup_block),
      .lookup_zone      (lookup_zone),
      .lookup_pt        (lookup_pt),
      .lookup_host      (lookup_host),
      .lookup_cwmask    (lookup_cwmask),
      .lookup_nbr_valid (lookup_nbr_valid),
      .lookup_nbr_zone  (lookup_nbr_zone),
      .lookup_weight    (lookup_weight),
      .lookup_min_conf  (lookup_min_conf),
      .lookup_extrap    (lookup_extrap),
      .lookup_bank      (lookup_bank),
      .lookup_temp_delta(lookup_temp_delta),
      .lookup_grp       (lookup_grp),
      .lookup_grp_slot  (lookup_grp_slot),
      .lookup_grp_place (lookup_grp_place),
      .tbl_wr_valid     (tbl_wr_valid),
      .tbl_wr_bank      (tbl_wr_bank),
      .tbl_wr_addr      (tbl_wr_addr),
      .tbl_wr_data      (tbl_wr_data),
      .even_rd_en       (even_rd_en),
      .even_rd_addr     (even_rd_addr),
      .even_tag_rd_data (even_tag_rd_data),
      .even_data_rd_data(even_data_rd_data),
      .odd_rd_en        (odd_rd_en),
      .odd_rd_addr      (odd_rd_addr),
      .odd_tag_rd_data  (odd_tag_rd_data),
      .odd_data_rd_data (odd_data_rd_data),
      .gen_rd_en        (gen_a_rd_en),
      .gen_rd_addr      (gen_a_rd_addr),
      .gen_rd_data      (gen_a_rd_data),
      .result_valid     (result_valid),
      .result_ctx       (result_ctx),
      .result_gen       (result_gen),
      .result_die       (result_die),
      .result_host      (result_host),
      .result_pt        (result_pt),
      .result_cwmask    (result_cwmask),
      .result_hit       (result_hit),
      .result_offsets   (result_offsets),
      .result_temp      (result_temp),
      .result_conf      (result_conf),
      .result_blkgen    (result_blkgen),
      .result_grp       (result_grp),
      .result_grp_slot  (result_grp_slot),
      .result_grp_place (result_grp_place),
      .first_valid      (first_valid),
      .first_ctx        (first_ctx),
      .first_offsets    (first_offsets),
      .cnt_hit          (cnt_hit),
      .cnt_miss         (cnt_miss),
      .cnt_member_hit   (cnt_member_hit),
      .cnt_member_miss  (cnt_member_miss),
      .cnt_pred_clamp   (cnt_pred_clamp),
      .parity_error     (lookup_parity),
      .error_key        (lookup_parity_key),
      .error_ctx        (lookup_parity_ctx),
      .nbr_parity_error (nbr_parity),
      .nbr_error_key    (nbr_parity_key),
      .scrub_valid      (scrub_valid),
      .scrub_set        (scrub_set),
      .scrub_mask       (scrub_mask),
      .scrub_key        (scrub_key)
  );

  // UPDATE PIPELINE
  wire                    tag_b_rd_en;
  wire [       SET_W-1:0] tag_b_rd_addr;
  wire [      LINE_W-1:0] tag_b_rd_data;
  wire                    data_b_rd_en;
  wire [       SET_W-1:0] data_b_rd_addr;
  wire [ WAYS*DATA_W-1:0] data_b_rd_data;
  wire                    gen_b_rd_en;
  wire [ GEN_INDEX_W-1:0] gen_b_rd_addr;
  wire [RRM_BLKGEN_W-1:0] gen_b_rd_data;
  wire                    pipe_tag_wr_en;
  wire [       SET_W-1:0] pipe_tag_wr_addr;
  wire [      LINE_W-1:0] pipe_tag_wr_data;
  wire [        WAYS-1:0] pipe_data_wr_en;
  wire [       SET_W-1:0] pipe_data_wr_addr;
  wire [      DATA_W-1:0] pipe_data_wr_data;
  wire                    pipe_gen_wr_en;
  wire [ GEN_INDEX_W-1:0] pipe_gen_wr_addr;
  wire [RRM_BLKGEN_W-1:0] pipe_gen_wr_data;
  wire                    update_parity;
  wire [   RRM_KEY_W-1:0] update_key;

  rrm_hcache_update #(
      .SET_W      (SET_W),
      .GEN_INDEX_W(GEN_INDEX_W)
  ) u_update (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (cache_ready),
      .upd_valid    (upd_valid),
      .upd_ready    (upd_ready),
      .upd_die      (upd_die),
      .upd_block    (upd_block),
      .upd_zone     (upd_zone),
      .upd_pt       (upd_pt),
      .upd_levels   (upd_levels),
      .upd_offsets  (upd_offsets),
      .upd_blkgen   (upd_blkgen),
      .s_erase_valid(s_erase_valid),
      .s_erase_ready(s_erase_ready),
      .s_erase_data (s_erase_data),
      .scrub_valid  (scrub_valid),
      .scrub_set    (scrub_set),
      .scrub_mask   (scrub_mask),
      .scrub_key    (scrub_key),
      .tag_rd_en    (tag_b_rd_en),
      .tag_rd_addr  (tag_b_rd_addr),
      .tag_rd_data  (tag_b_rd_data),
      .data_rd_en   (data_b_rd_en),
      .data_rd_addr (data_b_rd_addr),
      .data_rd_data (data_b_rd_data),
      .gen_rd_en    (gen_b_rd_en),
      .gen_rd_addr  (gen_b_rd_addr),
      .gen_rd_data  (gen_b_rd_data),
      .tag_wr_en    (pipe_tag_wr_en),
      .tag_wr_addr  (pipe_tag_wr_addr),
      .tag_wr_data  (pipe_tag_wr_data),
      .data_wr_en   (pipe_data_wr_en),
      .data_wr_addr (pipe_data_wr_addr),
      .data_wr_data (pipe_data_wr_data),
      .gen_wr_en    (pipe_gen_wr_en),
      .gen_wr_addr  (pipe_gen_wr_addr),
      .gen_wr_data  (pipe_gen_wr_data),
      .update_drop  (cnt_update_drop),
      .parity_error (update_parity),
      .parity_key   (update_key)
  );

  // Several sources can fire in one cycle. They count once but raise an
  // event each, because their keys differ.
  assign cnt_parity = lookup_parity || nbr_parity || update_parity;
  assign lookup_parity_valid = lookup_parity;
  assign nbr_parity_valid = nbr_parity;
  assign nbr_parity_ctx = lookup_parity_ctx;
  assign update_parity_valid = update_parity;
  assign update_parity_key = update_key;

  // WRITE PORTS
  wire                    tag_wr_en;
  wire [       SET_W-1:0] tag_wr_addr;
  wire [      LINE_W-1:0] tag_wr_data;
  wire                    gen_wr_en;
  wire [ GEN_INDEX_W-1:0] gen_wr_addr;
  wire [RRM_BLKGEN_W-1:0] gen_wr_data;

  assign tag_wr_en   = sweeping_reg ? sweep_tag : pipe_tag_wr_en;
  assign tag_wr_addr = sweeping_reg ? sweep_addr_reg[SET_W-1:0] : pipe_tag_wr_addr;
  assign tag_wr_data = sweeping_reg ? {SWEEP_AGES, {TAG_LINE_W{1'b0}}} : pipe_tag_wr_data;
  assign gen_wr_en   = sweeping_reg ? sweep_gen : pipe_gen_wr_en;
  assign gen_wr_addr = sweeping_reg ? sweep_addr_reg[GEN_INDEX_W-1:0] : pipe_gen_wr_addr;
  assign gen_wr_data = sweeping_reg ? {RRM_BLKGEN_W{1'b0}} : pipe_gen_wr_data;

  // HALF WRITE ENABLES
  wire            tag_even_wr_en;
  wire            tag_odd_wr_en;
  wire [WAYS-1:0] data_even_wr_en;
  wire [WAYS-1:0] data_odd_wr_en;

  assign tag_even_wr_en  = tag_wr_en && !tag_wr_addr[0];
  assign tag_odd_wr_en   = tag_wr_en && tag_wr_addr[0];
  assign data_even_wr_en = pipe_data_wr_en & {WAYS{!pipe_data_wr_addr[0]}};
  assign data_odd_wr_en  = pipe_data_wr_en & {WAYS{pipe_data_wr_addr[0]}};

  // TAG ARRAYS
  rrm_ram_1r1w #(
      .WIDTH(TAG_LINE_W),
      .DEPTH(HALF_SETS)
  ) u_tag_a_even (
      .clk    (clk),
      .rd_en  (even_rd_en),
      .rd_addr(even_rd_addr),
      .rd_data(even_tag_rd_data),
      .wr_en  (tag_even_wr_en),
      .wr_addr(tag_wr_addr[SET_W-1:1]),
      .wr_data(tag_wr_data[TAG_LINE_W-1:0])
  );

  rrm_ram_1r1w #(
      .WIDTH(TAG_LINE_W),
      .DEPTH(HALF_SETS)
  ) u_tag_a_odd (
      .clk    (clk),
      .rd_en  (odd_rd_en),
      .rd_addr(odd_rd_addr),
      .rd_data(odd_tag_rd_data),
      .wr_en  (tag_odd_wr_en),
      .wr_addr(tag_wr_addr[SET_W-1:1]),
      .wr_data(tag_wr_data[TAG_LINE_W-1:0])
  );

  rrm_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(CACHE_SETS)
  ) u_tag_b (
      .clk    (clk),
      .rd_en  (tag_b_rd_en),
      .rd_addr(tag_b_rd_addr),
      .rd_data(tag_b_rd_data),
      .wr_en  (tag_wr_en),
      .wr_addr(tag_wr_addr),
      .wr_data(tag_wr_data)
  );

  // DATA BANKS
  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_bank
      rrm_ram_1r1w #(
          .WIDTH(DATA_W),
          .DEPTH(HALF_SETS)
      ) u_data_a_even (
          .clk    (clk),
          .rd_en  (even_rd_en),
          .rd_addr(even_rd_addr),
          .rd_data(even_data_rd_data[way*DATA_W+:DATA_W]),
          .wr_en  (data_even_wr_en[way]),
          .wr_addr(pipe_data_wr_addr[SET_W-1:1]),
          .wr_data(pipe_data_wr_data)
      );

      rrm_ram_1r1w #(
          .WIDTH(DATA_W),
          .DEPTH(HALF_SETS)
      ) u_data_a_odd (
          .clk    (clk),
          .rd_en  (odd_rd_en),
          .rd_addr(odd_rd_addr),
          .rd_data(odd_data_rd_data[way*DATA_W+:DATA_W]),
          .wr_en  (data_odd_wr_en[way]),
          .wr_addr(pipe_data_wr_addr[SET_W-1:1]),
          .wr_data(pipe_data_wr_data)
      );

      rrm_ram_1r1w #(
          .WIDTH(DATA_W),
          .DEPTH(CACHE_SETS)
      ) u_data_b (
          .clk    (clk),
          .rd_en  (data_b_rd_en),
          .rd_addr(data_b_rd_addr),
          .rd_data(data_b_rd_data[way*DATA_W+:DATA_W]),
          .wr_en  (pipe_data_wr_en[way]),
          .wr_addr(pipe_data_wr_addr),
          .wr_data(pipe_data_wr_data)
      );
    end
  endgenerate

  // BLOCK GENERATIONS
  rrm_ram_1r1w #(
      .WIDTH(RRM_BLKGEN_W),
      .DEPTH(GEN_ENTRIES)
  ) u_gen_a (
      .clk    (clk),
      .rd_en  (gen_a_rd_en),
      .rd_addr(gen_a_rd_addr),
      .rd_data(gen_a_rd_data),
      .wr_en  (gen_wr_en),
      .wr_addr(gen_wr_addr),
      .wr_data(gen_wr_data)
  );

  rrm_ram_1r1w #(
      .WIDTH(RRM_BLKGEN_W),
      .DEPTH(GEN_ENTRIES)
  ) u_gen_b (
      .clk    (clk),
      .rd_en  (gen_b_rd_en),
      .rd_addr(gen_b_rd_addr),
      .rd_data(gen_b_rd_data),
      .wr_en  (gen_wr_en),
      .wr_addr(gen_wr_addr),
      .wr_data(gen_wr_data)
  );

endmodule
