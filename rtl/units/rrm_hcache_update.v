// History cache update pipeline: the only writer of tags, data, ages and block generations.
`include "rrm_widths.vh"

module rrm_hcache_update #(
    parameter integer SET_W = 10,
    parameter integer GEN_INDEX_W = 11
) (
    input wire clk,
    input wire rst_n,
    input wire enable,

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

    // SCRUB FROM THE LOOKUP
    input wire                     scrub_valid,
    input wire [        SET_W-1:0] scrub_set,
    input wire [ `RRM_HC_WAYS-1:0] scrub_mask,
    input wire [`RRM_HC_KEY_W-1:0] scrub_key,

    // COPY B READ PORTS
    output wire                                   tag_rd_en,
    output wire [                      SET_W-1:0] tag_rd_addr,
    input  wire [             `RRM_HC_LINE_W-1:0] tag_rd_data,
    output wire                                   data_rd_en,
    output wire [                      SET_W-1:0] data_rd_addr,
    input  wire [`RRM_HC_WAYS*`RRM_HC_DATA_W-1:0] data_rd_data,
    output wire                                   gen_rd_en,
    output wire [                GEN_INDEX_W-1:0] gen_rd_addr,
    input  wire [              `RRM_BLKGEN_W-1:0] gen_rd_data,

    // WRITE PORTS OF BOTH COPIES
    output wire                      tag_wr_en,
    output wire [         SET_W-1:0] tag_wr_addr,
    output wire [`RRM_HC_LINE_W-1:0] tag_wr_data,
    output wire [  `RRM_HC_WAYS-1:0] data_wr_en,
    output wire [         SET_W-1:0] data_wr_addr,
    output wire [`RRM_HC_DATA_W-1:0] data_wr_data,
    output wire                      gen_wr_en,
    output wire [   GEN_INDEX_W-1:0] gen_wr_addr,
    output wire [ `RRM_BLKGEN_W-1:0] gen_wr_data,

    // EVENTS
    output wire                     update_drop,
    output wire                     parity_error,
    output wire [`RRM_HC_KEY_W-1:0] parity_key
);

  `include "rrm_defs.vh"

  // ENTRY LAYOUT
  localparam integer WAYS = `RRM_HC_WAYS;
  localparam integer AGE_W = `RRM_HC_AGE_W;
  localparam [AGE_W-1:0] AGE_OLDEST = {AGE_W{1'b1}};
  localparam integer TAG_VALID_BIT = 0;
  localparam integer TAG_KEY_LSB = 1;
  localparam integer TAG_PARITY_BIT = TAG_KEY_LSB + RRM_KEY_W;
  localparam integer TAG_WAY_W = TAG_PARITY_BIT + 1;
  localparam integer TAG_LINE_W = WAYS * TAG_WAY_W;
  localparam integer LINE_W = TAG_LINE_W + WAYS * AGE_W;
  localparam integer DATA_PT_LSB = RRM_HC_OFFSETS_W;
  localparam integer DATA_CONF_LSB = DATA_PT_LSB + RRM_PT_COUNT;
  localparam integer DATA_PARITY_LSB = DATA_CONF_LSB + RRM_CONF_W;
  localparam integer DATA_FIELDS = RRM_LEVELS + 2;
  localparam integer DATA_W = DATA_PARITY_LSB + DATA_FIELDS;
  localparam [RRM_CONF_W-1:0] CONF_MAX = {RRM_CONF_W{1'b1}};
  localparam [RRM_CONF_W-1:0] CONF_FIRST = 1;

  // OP QUEUE ENTRY
  localparam integer OP_ERASE_BIT = 0;
  localparam integer OP_DIE_LSB = 1;
  localparam integer OP_BLOCK_LSB = OP_DIE_LSB + RRM_DIE_W;
  localparam integer OP_ZONE_LSB = OP_BLOCK_LSB + RRM_BLOCK_W;
  localparam integer OP_PT_LSB = OP_ZONE_LSB + RRM_ZONE_W;
  localparam integer OP_LEVELS_LSB = OP_PT_LSB + RRM_PT_W;
  localparam integer OP_OFFSETS_LSB = OP_LEVELS_LSB + RRM_LEVELS;
  localparam integer OP_BLKGEN_LSB = OP_OFFSETS_LSB + RRM_HC_OFFSETS_W;
  localparam integer OP_W = OP_BLKGEN_LSB + RRM_BLKGEN_W;
  localparam integer OP_QUEUE_DEPTH = 4;
  localparam integer OP_LEVEL_W = 3;

  // PIPELINE OP KINDS
  localparam integer KIND_W = 2;
  localparam [KIND_W-1:0] KIND_UPDATE = 2'd0;
  localparam [KIND_W-1:0] KIND_GEN_BUMP = 2'd1;
  localparam [KIND_W-1:0] KIND_INVALIDATE = 2'd2;
  localparam [KIND_W-1:0] KIND_SCRUB = 2'd3;

  // An erase clears one zone set in each of its first four slots and bumps
  // the generation in the last. A lookup that reads the new generation then
  // also reads the cleared ways, and a lookup that still hits the erased
  // entry reads the old generation, so its job's update is dropped.
  localparam integer SLOT_W = 3;
  localparam [SLOT_W-1:0] SLOT_LAST = 3'd4;

  // INPUT ARBITRATION
  // Both readies come from registers, granted a cycle ahead to at most one
  // side and only while the queue keeps a free entry. Neither then depends on
  // the other side's valid in the same cycle, which keeps the completion port
  // free of a combinational path from the erase port. An update gets the
  // grant unless an erase is waiting and has the turn.
  wire                  queue_in_ready;
  wire                  queue_out_valid;
  wire                  queue_pop;
  wire [      OP_W-1:0] queue_in_data;
  wire [      OP_W-1:0] queue_out_data;
  wire [OP_LEVEL_W-1:0] queue_level;
  wire [OP_LEVEL_W-1:0] level_next;
  wire                  room_next;
  wire                  update_waiting;
  wire                  erase_waiting;
  wire                  turn_next;
  wire                  erase_first;
  wire                  take_update;
  wire                  take_erase;
  reg                   erase_turn_reg;
  reg                   upd_grant_reg;
  reg                   erase_grant_reg;

  assign upd_ready = rst_n && upd_grant_reg && enable;
  assign s_erase_ready = rst_n && erase_grant_reg && enable;
  assign take_update = upd_valid && upd_ready;
  assign take_erase = s_erase_valid && s_erase_ready;

  assign level_next = queue_level + {{(OP_LEVEL_W - 1) {1'b0}}, take_update || take_erase} -
      {{(OP_LEVEL_W - 1) {1'b0}}, queue_pop};
  assign room_next = enable && (level_next < OP_QUEUE_DEPTH[OP_LEVEL_W-1:0]);
  assign update_waiting = upd_valid && !take_update;
  assign erase_waiting = s_erase_valid && !take_erase;
  assign turn_next = take_update || (erase_turn_reg && !take_erase);
  assign erase_first = erase_waiting && (turn_next || !update_waiting);

  assign queue_in_data = take_erase ?
      {{(OP_W - OP_ZONE_LSB) {1'b0}},
       s_erase_data[RRM_ERASE_BLOCK_LSB+:RRM_BLOCK_W],
       s_erase_data[RRM_ERASE_DIE_LSB+:RRM_DIE_W],
       1'b1} :
      {upd_blkgen, upd_offsets, upd_levels, upd_pt, upd_zone, upd_block, upd_die, 1'b0};

  always @(posedge clk) begin
    if (!rst_n) begin
      erase_turn_reg  <= 1'b0;
      upd_grant_reg   <= 1'b0;
      erase_grant_reg <= 1'b0;
    end else begin
      erase_turn_reg  <= turn_next;
      upd_grant_reg   <= room_next && !erase_first;
      erase_grant_reg <= room_next && erase_first;
    end
  end

  rrm_fifo #(
      .WIDTH  (OP_W),
      .DEPTH  (OP_QUEUE_DEPTH),
      .LEVEL_W(OP_LEVEL_W)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take_update || take_erase),
      .in_ready (queue_in_ready),
      .in_data  (queue_in_data),
      .out_valid(queue_out_valid),
      .out_ready(queue_pop),
      .out_data (queue_out_data),
      .level    (queue_level)
  );

  // ISSUE
  reg  [     SLOT_W-1:0] slot_reg;
  reg                    scrub_pending_reg;
  reg  [      SET_W-1:0] scrub_set_reg;
  reg  [       WAYS-1:0] scrub_mask_reg;
  reg  [  RRM_KEY_W-1:0] scrub_key_reg;
  wire                   head_erase;
  wire [  RRM_DIE_W-1:0] head_die;
  wire [RRM_BLOCK_W-1:0] head_block;
  wire [ RRM_ZONE_W-1:0] head_zone;
  wire [ RRM_ZONE_W-1:0] hash_zone;
  wire [      SET_W-1:0] hash_set;
  wire [GEN_INDEX_W-1:0] hash_gen_index;
  wire                   issue_scrub;
  wire                   issue_head;
  wire                   issue_valid;
  reg  [     KIND_W-1:0] issue_kind;
  wire [      SET_W-1:0] issue_set;
  wire                   issue_reads_set;

  assign head_erase = queue_out_data[OP_ERASE_BIT];
  assign head_die   = queue_out_data[OP_DIE_LSB+:RRM_DIE_W];
  assign head_block = queue_out_data[OP_BLOCK_LSB+:RRM_BLOCK_W];
  assign head_zone  = queue_out_data[OP_ZONE_LSB+:RRM_ZONE_W];
  assign hash_zone  = head_erase ? slot_reg[RRM_ZONE_W-1:0] : head_zone;

  rrm_hcache_hash #(
      .SET_W      (SET_W),
      .GEN_INDEX_W(GEN_INDEX_W)
  ) u_hash (
      .die      (head_die),
      .block    (head_block),
      .zone     (hash_zone),
      .set_index(hash_set),
      .gen_index(hash_gen_index)
  );

  // A scrub goes ahead of the queue, but never between the slots of an erase.
  assign issue_scrub = scrub_pending_reg && enable && (slot_reg == {SLOT_W{1'b0}});
  assign issue_head  = queue_out_valid && !issue_scrub;
  assign issue_valid = issue_scrub || issue_head;
  assign queue_pop   = issue_head && (!head_erase || (slot_reg == SLOT_LAST));
  assign issue_set   = issue_scrub ? scrub_set_reg : hash_set;

  always @* begin
    if (issue_scrub) begin
      issue_kind = KIND_SCRUB;
    end else if (!head_erase) begin
      issue_kind = KIND_UPDATE;
    end else if (slot_reg == SLOT_LAST) begin
      issue_kind = KIND_GEN_BUMP;
    end else begin
      issue_kind = KIND_INVALIDATE;
    end
  end

  assign issue_reads_set = issue_valid && (issue_kind != KIND_GEN_BUMP);
  assign tag_rd_en = issue_reads_set;
  assign tag_rd_addr = issue_set;
  assign data_rd_en = issue_reads_set;
  assign data_rd_addr = issue_set;
  assign gen_rd_en = issue_valid && ((issue_kind == KIND_UPDATE) || (issue_kind == KIND_GEN_BUMP));
  assign gen_rd_addr = hash_gen_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_reg <= {SLOT_W{1'b0}};
    end else if (issue_head && head_erase) begin
      slot_reg <= (slot_reg == SLOT_LAST) ? {SLOT_W{1'b0}} : slot_reg + 1'b1;
    end
  end

  // A scrub that arrives while another waits is dropped. The failed way stays
  // failed in copy A, so the next lookup of the set raises it again.
  wire scrub_load;

  assign scrub_load = scrub_valid && (!scrub_pending_reg || issue_scrub);

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_pending_reg <= 1'b0;
    end else if (scrub_load) begin
      scrub_pending_reg <= 1'b1;
    end else if (issue_scrub) begin
      scrub_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (scrub_load) begin
      scrub_set_reg  <= scrub_set;
      scrub_mask_reg <= scrub_mask;
      scrub_key_reg  <= scrub_key;
    end
  end

  // COMPARE AND MERGE STAGE REGISTERS
  reg                        c_valid_reg;
  reg [          KIND_W-1:0] c_kind_reg;
  reg [           SET_W-1:0] c_set_reg;
  reg [     GEN_INDEX_W-1:0] c_gen_index_reg;
  reg [       RRM_KEY_W-1:0] c_key_reg;
  reg [        RRM_PT_W-1:0] c_pt_reg;
  reg [      RRM_LEVELS-1:0] c_levels_reg;
  reg [RRM_HC_OFFSETS_W-1:0] c_offsets_reg;
  reg [    RRM_BLKGEN_W-1:0] c_blkgen_reg;
  reg [            WAYS-1:0] c_mask_reg;
  reg                        c_near_set_reg;
  reg                        c_far_set_reg;
  reg                        c_near_gen_reg;
  reg                        c_far_gen_reg;

  // WRITE STAGE AND HOLD REGISTERS
  reg                        w_tag_we_reg;
  reg [           SET_W-1:0] w_set_reg;
  reg [          LINE_W-1:0] w_line_reg;
  reg [            WAYS-1:0] w_data_we_reg;
  reg [          DATA_W-1:0] w_word_reg;
  reg                        w_gen_we_reg;
  reg [     GEN_INDEX_W-1:0] w_gen_index_reg;
  reg [    RRM_BLKGEN_W-1:0] w_gen_reg;
  reg                        w_drop_reg;
  reg                        w_parity_reg;
  reg [       RRM_KEY_W-1:0] w_key_reg;
  reg                        h_tag_we_reg;
  reg [          LINE_W-1:0] h_line_reg;
  reg [            WAYS-1:0] h_data_we_reg;
  reg [          DATA_W-1:0] h_word_reg;
  reg                        h_gen_we_reg;
  reg [    RRM_BLKGEN_W-1:0] h_gen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid_reg <= 1'b0;
    end else begin
      c_valid_reg <= issue_valid;
    end
  end

  always @(posedge clk) begin
    if (issue_valid) begin
      c_kind_reg      <= issue_kind;
      c_set_reg       <= issue_set;
      c_gen_index_reg <= hash_gen_index;
      c_key_reg       <= issue_scrub ? scrub_key_reg : {head_die, head_block, hash_zone};
      c_pt_reg        <= queue_out_data[OP_PT_LSB+:RRM_PT_W];
      c_levels_reg    <= queue_out_data[OP_LEVELS_LSB+:RRM_LEVELS];
      c_offsets_reg   <= queue_out_data[OP_OFFSETS_LSB+:RRM_HC_OFFSETS_W];
      c_blkgen_reg    <= queue_out_data[OP_BLKGEN_LSB+:RRM_BLKGEN_W];
      c_mask_reg      <= scrub_mask_reg;
      c_near_set_reg  <= (c_set_reg == issue_set);
      c_far_set_reg   <= (w_set_reg == issue_set);
      c_near_gen_reg  <= (c_gen_index_reg == hash_gen_index);
      c_far_gen_reg   <= (w_gen_index_reg == hash_gen_index);
    end
  end

  // FORWARDING
  // Near is the op one stage ahead, which writes in the next cycle. Far is the
  // op writing now, held one more cycle because a read in its write cycle
  // returns the old word. Both set and generation compares are made at issue.
  // Generations need it because the bump ends an erase, and an update of the
  // same block can issue in the next two cycles.
  wire                       near_line;
  wire                       far_line;
  wire    [      LINE_W-1:0] line;
  reg     [ WAYS*DATA_W-1:0] words;
  wire    [RRM_BLKGEN_W-1:0] gen_now;
  integer                    w;

  assign near_line = c_near_set_reg && w_tag_we_reg;
  assign far_line = c_far_set_reg && h_tag_we_reg;
  assign line = near_line ? w_line_reg : far_line ? h_line_reg : tag_rd_data;

  always @* begin
    for (w = 0; w < WAYS; w = w + 1) begin
      if (c_near_set_reg && w_data_we_reg[w]) begin
        words[w*DATA_W+:DATA_W] = w_word_reg;
      end else if (c_far_set_reg && h_data_we_reg[w]) begin
        words[w*DATA_W+:DATA_W] = h_word_reg;
      end else begin
        words[w*DATA_W+:DATA_W] = data_rd_data[w*DATA_W+:DATA_W];
      end
    end
  end

  assign gen_now = (c_near_gen_reg && w_gen_we_reg) ? w_gen_reg :
                   (c_far_gen_reg && h_gen_we_reg) ? h_gen_reg : gen_rd_data;

  // WAY STATE
  reg     [  TAG_WAY_W-1:0] tag_way;
  reg     [     DATA_W-1:0] word;
  reg     [       WAYS-1:0] tag_ok;
  reg     [       WAYS-1:0] data_ok;
  reg     [       WAYS-1:0] failed;
  reg     [       WAYS-1:0] live;
  reg     [       WAYS-1:0] key_match;
  reg     [       WAYS-1:0] block_match;
  reg     [       WAYS-1:0] oldest;
  reg     [DATA_FIELDS-1:0] field_ok;
  integer                   level;

  always @* begin
    for (w = 0; w < WAYS; w = w + 1) begin
      tag_way = line[w*TAG_WAY_W+:TAG_WAY_W];
      word = words[w*DATA_W+:DATA_W];
      for (level = 0; level < RRM_LEVELS; level = level + 1) begin
        field_ok[level] = ~^{word[DATA_PARITY_LSB+level], word[level*RRM_HC_OFS_W+:RRM_HC_OFS_W]};
      end
      field_ok[RRM_LEVELS] = ~^{word[DATA_PARITY_LSB+RRM_LEVELS], word[DATA_PT_LSB+:RRM_PT_COUNT]};
      field_ok[RRM_LEVELS+1] = ~^{word[DATA_PARITY_LSB+RRM_LEVELS+1],
                                  word[DATA_CONF_LSB+:RRM_CONF_W]};
      tag_ok[w] = ~^tag_way;
      data_ok[w] = &field_ok;
      failed[w] = !tag_ok[w] || (tag_way[TAG_VALID_BIT] && !data_ok[w]);
      live[w] = tag_way[TAG_VALID_BIT] && !failed[w];
      key_match[w] = live[w] && (tag_way[TAG_KEY_LSB+:RRM_KEY_W] == c_key_reg);
      block_match[w] = live[w] &&
          (tag_way[TAG_KEY_LSB+RRM_ZONE_W+:RRM_KEY_W-RRM_ZONE_W] ==
           c_key_reg[RRM_KEY_W-1:RRM_ZONE_W]);
      oldest[w] = (line[TAG_LINE_W+w*AGE_W+:AGE_W] == AGE_OLDEST);
    end
  end

  // WAY CHOICE
  // Invalid and failed ways go first, lowest number first, then the oldest.
  // A broken age permutation has no oldest way, and way 0 is taken then.
  wire [WAYS-1:0] free_ways;
  wire [WAYS-1:0] first_free;
  wire [WAYS-1:0] first_oldest;
  wire [WAYS-1:0] hit_way;
  wire [WAYS-1:0] victim;
  wire [WAYS-1:0] target;
  wire            fresh;

  assign free_ways = ~live;
  assign first_free = free_ways & ~(free_ways - 1'b1);
  assign first_oldest = oldest & ~(oldest - 1'b1);
  assign hit_way = key_match & ~(key_match - 1'b1);
  assign victim = (|free_ways) ? first_free :
                  (|oldest) ? first_oldest : {{(WAYS - 1) {1'b0}}, 1'b1};
  assign fresh = !(|key_match);
  assign target = fresh ? victim : hit_way;

  // The old word is only read when the key is present, so it is taken from
  // the hit way, which keeps the victim choice off the merge and the
  // confidence paths.
  reg [DATA_W-1:0] old_word;

  always @* begin
    old_word = {DATA_W{1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin
      old_word = old_word | (words[w*DATA_W+:DATA_W] & {DATA_W{hit_way[w]}});
    end
  end

  // SAME LEVELS AND YOUNGER AGES PER WAY
  // Both are worked out for every way beside the way choice, which then only
  // selects. A way is the same when it holds the update's page type with
  // exactly the update's levels. A way ages when it is younger than the way
  // being written.
  reg [WAYS-1:0] way_same;
  reg [WAYS-1:0] way_ages;
  reg [DATA_W-1:0] way_word;
  reg [RRM_PT_COUNT-1:0] way_pt_valid;
  integer v;

  always @* begin
    for (w = 0; w < WAYS; w = w + 1) begin
      way_word = words[w*DATA_W+:DATA_W];
      way_pt_valid = way_word[DATA_PT_LSB+:RRM_PT_COUNT];
      way_same[w] = way_pt_valid[c_pt_reg];
      for (level = 0; level < RRM_LEVELS; level = level + 1) begin
        if (c_levels_reg[level] && (way_word[level*RRM_HC_OFS_W+:RRM_HC_OFS_W] !=
                                    c_offsets_reg[level*RRM_HC_OFS_W+:RRM_HC_OFS_W])) begin
          way_same[w] = 1'b0;
        end
      end
      way_ages[w] = 1'b0;
      for (v = 0; v < WAYS; v = v + 1) begin
        if (target[v] && (line[TAG_LINE_W+w*AGE_W+:AGE_W] < line[TAG_LINE_W+v*AGE_W+:AGE_W])) begin
          way_ages[w] = 1'b1;
        end
      end
    end
  end

  // MERGE
  // The entry as it stands keeps the other page types' levels. A new entry
  // starts from zero offsets.
  wire                        is_update;
  wire                        drop;
  wire                        apply;
  reg  [RRM_HC_OFFSETS_W-1:0] new_offsets;
  wire [    RRM_PT_COUNT-1:0] old_pt_valid;
  wire [    RRM_PT_COUNT-1:0] new_pt_valid;
  wire [      RRM_CONF_W-1:0] old_conf;
  wire                        unchanged;
  wire [      RRM_CONF_W-1:0] new_conf;
  reg  [     DATA_FIELDS-1:0] new_parity;
  wire [          DATA_W-1:0] new_word;
  wire [       TAG_WAY_W-1:0] new_tag;

  assign is_update = c_valid_reg && (c_kind_reg == KIND_UPDATE);
  assign drop = is_update && (gen_now != c_blkgen_reg);
  assign apply = is_update && !drop;

  always @* begin
    for (level = 0; level < RRM_LEVELS; level = level + 1) begin
      if (c_levels_reg[level]) begin
        new_offsets[level*RRM_HC_OFS_W+:RRM_HC_OFS_W] = c_offsets_reg[level*RRM_HC_OFS_W+:RRM_HC_OFS_W];
      end else if (fresh) begin
        new_offsets[level*RRM_HC_OFS_W+:RRM_HC_OFS_W] = {RRM_HC_OFS_W{1'b0}};
      end else begin
        new_offsets[level*RRM_HC_OFS_W+:RRM_HC_OFS_W] = old_word[level*RRM_HC_OFS_W+:RRM_HC_OFS_W];
      end
    end
  end

  assign old_pt_valid = fresh ? {RRM_PT_COUNT{1'b0}} : old_word[DATA_PT_LSB+:RRM_PT_COUNT];
  assign new_pt_valid = old_pt_valid | ({{(RRM_PT_COUNT - 1) {1'b0}}, 1'b1} << c_pt_reg);
  assign old_conf = old_word[DATA_CONF_LSB+:RRM_CONF_W];
  assign unchanged = |(hit_way & way_same);
  assign new_conf = !unchanged ? CONF_FIRST : (old_conf == CONF_MAX) ? CONF_MAX : old_conf + 1'b1;

  always @* begin
    for (level = 0; level < RRM_LEVELS; level = level + 1) begin
      new_parity[level] = ^new_offsets[level*RRM_HC_OFS_W+:RRM_HC_OFS_W];
    end
    new_parity[RRM_LEVELS]   = ^new_pt_valid;
    new_parity[RRM_LEVELS+1] = ^new_conf;
  end

  assign new_word = {new_parity, new_conf, new_pt_valid, new_offsets};
  assign new_tag  = {^{c_key_reg, 1'b1}, c_key_reg, 1'b1};

  // NEW LINE
  reg  [  WAYS-1:0] clear_ways;
  reg  [LINE_W-1:0] new_line;
  reg  [ AGE_W-1:0] age;
  wire              set_op;

  assign set_op = c_valid_reg && (c_kind_reg != KIND_GEN_BUMP);

  always @* begin
    case (c_kind_reg)
      KIND_INVALIDATE: clear_ways = failed | block_match;
      KIND_SCRUB: clear_ways = failed | c_mask_reg;
      default: clear_ways = failed;
    endcase
  end

  always @* begin
    new_line = line;
    for (w = 0; w < WAYS; w = w + 1) begin
      age = line[TAG_LINE_W+w*AGE_W+:AGE_W];
      if (apply && target[w]) begin
        new_line[w*TAG_WAY_W+:TAG_WAY_W] = new_tag;
      end else if (clear_ways[w]) begin
        new_line[w*TAG_WAY_W+:TAG_WAY_W] = {TAG_WAY_W{1'b0}};
      end
      if (apply) begin
        if (target[w]) begin
          new_line[TAG_LINE_W+w*AGE_W+:AGE_W] = {AGE_W{1'b0}};
        end else if (way_ages[w]) begin
          new_line[TAG_LINE_W+w*AGE_W+:AGE_W] = age + 1'b1;
        end
      end
    end
  end

  // WRITE STAGE
  always @(posedge clk) begin
    if (!rst_n) begin
      w_tag_we_reg  <= 1'b0;
      w_data_we_reg <= {WAYS{1'b0}};
      w_gen_we_reg  <= 1'b0;
      w_drop_reg    <= 1'b0;
      w_parity_reg  <= 1'b0;
      h_tag_we_reg  <= 1'b0;
      h_data_we_reg <= {WAYS{1'b0}};
      h_gen_we_reg  <= 1'b0;
    end else begin
      w_tag_we_reg  <= set_op && (apply || (|clear_ways));
      w_data_we_reg <= target & {WAYS{apply}};
      w_gen_we_reg  <= c_valid_reg && (c_kind_reg == KIND_GEN_BUMP);
      w_drop_reg    <= drop;
      w_parity_reg  <= set_op && (|failed);
      h_tag_we_reg  <= w_tag_we_reg;
      h_data_we_reg <= w_data_we_reg;
      h_gen_we_reg  <= w_gen_we_reg;
    end
  end

  always @(posedge clk) begin
    w_set_reg       <= c_set_reg;
    w_line_reg      <= new_line;
    w_word_reg      <= new_word;
    w_gen_index_reg <= c_gen_index_reg;
    w_gen_reg       <= gen_now + 1'b1;
    w_key_reg       <= c_key_reg;
    h_line_reg      <= w_line_reg;
    h_word_reg      <= w_word_reg;
    h_gen_reg       <= w_gen_reg;
  end

  assign tag_wr_en = w_tag_we_reg;
  assign tag_wr_addr = w_set_reg;
  assign tag_wr_data = w_line_reg;
  assign data_wr_en = w_data_we_reg;
  assign data_wr_addr = w_set_reg;
  assign data_wr_data = w_word_reg;
  assign gen_wr_en = w_gen_we_reg;
  assign gen_wr_addr = w_gen_index_reg;
  assign gen_wr_data = w_gen_reg;
  assign update_drop = w_drop_reg;
  assign parity_error = w_parity_reg;
  assign parity_key = w_key_reg;

endmodule
