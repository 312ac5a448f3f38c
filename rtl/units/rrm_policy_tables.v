// Policy copy of the retry tables, step counts and level map, with the clamp on read.
`include "rrm_widths.vh"

module rrm_policy_tables (
    input wire clk,
    input wire rst_n,

    // TABLE WRITES
    input wire                       tbl_wr_valid,
    input wire                       tbl_wr_bank,
    input wire [`RRM_APB_ADDR_W-1:0] tbl_wr_addr,
    input wire [`RRM_APB_DATA_W-1:0] tbl_wr_data,

    // STEP COUNT LOOKUP
    input  wire                   len_bank,
    input  wire [  `RRM_PT_W-1:0] len_pt,
    output wire [`RRM_STEP_W-1:0] len_steps,

    // RETRY STEP READ
    input  wire                      rd_en,
    input  wire                      rd_bank,
    input  wire [     `RRM_PT_W-1:0] rd_pt,
    input  wire [   `RRM_STEP_W-1:0] rd_index,
    output wire [`RRM_OFFSETS_W-1:0] rd_offsets,
    output wire                      rd_clamp,
    output wire [   `RRM_LEVELS-1:0] rd_levels,

    // READ AT THE DEFAULTS
    input  wire [`RRM_TEMP_TERMS_W-1:0] defaults_terms,
    output wire [   `RRM_OFFSETS_W-1:0] defaults_offsets,
    output wire                         defaults_clamp
);

  `include "rrm_defs.vh"

  localparam integer WORDS = 4;
  localparam integer WORD_IDX_W = 2;
  localparam integer LMAP_IDX_W = RRM_LEVEL_IDX_W + 1;
  localparam integer STEP_IDX_W = RRM_RETRY_STEP_IDX_W;
  localparam integer WORD_LEVELS = 4;
  localparam integer WORD_W = WORD_LEVELS * RRM_OFS_W;
  localparam integer ENTRIES = 2 * RRM_PT_COUNT * RRM_RETRY_STEPS;
  localparam integer ENTRY_W = $clog2(ENTRIES);
  localparam [STEP_IDX_W-1:0] STEPS_MAX = RRM_RETRY_STEPS[STEP_IDX_W-1:0];
  localparam [3:0] RETRY_PAGE = RRM_TBL_RETRY[15:12];
  localparam [11:0] LEN_PAGE = RRM_TBL_RETRY_LEN[15:4];
  localparam [9:0] LMAP_PAGE = RRM_TBL_LEVEL_MAP[15:6];
  localparam [LMAP_IDX_W-1:0] LMAP_BANK1 = RRM_LEVELS[LMAP_IDX_W-1:0];
  localparam [RRM_LEVEL_IDX_W-1:0] LMAP_LAST = RRM_LEVELS[RRM_LEVEL_IDX_W-1:0] - 1'b1;
  localparam integer TERM_W = RRM_TEMP_TERMS_W / RRM_LEVELS;

  // WRITE REGISTER
  // Table writes come from APB and take effect a cycle later, which keeps the
  // port's input delay off the entry adder and the macro write enables.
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

  // WRITE DECODE
  wire                       wr_retry;
  wire                       wr_len;
  wire                       wr_lmap;
  wire [       RRM_PT_W-1:0] wr_pt;
  wire [     STEP_IDX_W-1:0] wr_step;
  wire [     WORD_IDX_W-1:0] wr_word;
  wire [        ENTRY_W-1:0] wr_entry;
  wire [         WORD_W-1:0] wr_levels;
  wire [RRM_LEVEL_IDX_W-1:0] wr_level;

  assign wr_pt = wr_addr_reg[11:10];
  assign wr_step = wr_addr_reg[9:4];
  assign wr_word = wr_addr_reg[3:2];
  assign wr_level = wr_addr_reg[5:2];
  assign wr_retry = wr_valid_reg && (wr_addr_reg[15:12] == RETRY_PAGE) && (wr_step < STEPS_MAX);
  assign wr_len = wr_valid_reg && (wr_addr_reg[15:4] == LEN_PAGE);
  assign wr_lmap = wr_valid_reg && (wr_addr_reg[15:6] == LMAP_PAGE) && (wr_level <= LMAP_LAST);
  assign wr_levels = {wr_data_reg[30:24], wr_data_reg[22:16], wr_data_reg[14:8], wr_data_reg[6:0]};

  // Entry is bank * 192 + page type * 48 + step, with the multiply by 48 as two shifts
  wire [ENTRY_W-1:0] wr_slice;
  wire [ENTRY_W-1:0] rd_slice;
  wire [ENTRY_W-1:0] rd_entry;

  assign wr_slice = {{(ENTRY_W - 3) {1'b0}}, wr_bank_reg, wr_pt};
  assign rd_slice = {{(ENTRY_W - 3) {1'b0}}, rd_bank, rd_pt};
  assign wr_entry = (wr_slice << 5) + (wr_slice << 4) + {{(ENTRY_W - RRM_RETRY_STEP_IDX_W) {1'b0}}, wr_step};
  assign rd_entry = (rd_slice << 5) + (rd_slice << 4) + {{(ENTRY_W - RRM_RETRY_STEP_IDX_W) {1'b0}}, rd_index};

  // RETRY STEP ARRAYS
  wire [WORDS*WORD_W-1:0] rd_words;

  genvar w;
  generate
    for (w = 0; w < WORDS; w = w + 1) begin : g_word
      rrm_ram_1r1w #(
          .WIDTH(WORD_W),
          .DEPTH(ENTRIES)
      ) u_ram (
          .clk    (clk),
          .rd_en  (rd_en),
          .rd_addr(rd_entry),
          .rd_data(rd_words[w*WORD_W+:WORD_W]),
          .wr_en  (wr_retry && (wr_word == w)),
          .wr_addr(wr_entry),
          .wr_data(wr_levels)
      );
    end
  endgenerate

  // STEP COUNTS AND LEVEL MAP
  reg [STEP_IDX_W-1:0] len_reg[0:2*RRM_PT_COUNT-1];
  reg [RRM_PT_W-1:0] lmap_pt_reg[0:2*RRM_LEVELS-1];
  reg [RRM_OFS_W-1:0] lmap_min_reg[0:2*RRM_LEVELS-1];
  reg [RRM_OFS_W-1:0] lmap_max_reg[0:2*RRM_LEVELS-1];

  wire [LMAP_IDX_W-1:0] lmap_wr_index;

  assign lmap_wr_index = {1'b0, wr_level} + (wr_bank_reg ? LMAP_BANK1 : {LMAP_IDX_W{1'b0}});

  integer i;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < 2 * RRM_PT_COUNT; i = i + 1) begin
        len_reg[i] <= {STEP_IDX_W{1'b0}};
      end
      for (i = 0; i < 2 * RRM_LEVELS; i = i + 1) begin
        lmap_pt_reg[i]  <= {RRM_PT_W{1'b0}};
        lmap_min_reg[i] <= {RRM_OFS_W{1'b0}};
        lmap_max_reg[i] <= {RRM_OFS_W{1'b0}};
      end
    end else begin
      if (wr_len) begin
        len_reg[{wr_bank_reg, wr_addr_reg[3:2]}] <= wr_data_reg[STEP_IDX_W-1:0];
      end
      if (wr_lmap) begin
        lmap_pt_reg[lmap_wr_index]  <= wr_data_reg[RRM_LMAP_PT_LSB+:RRM_PT_W];
        lmap_min_reg[lmap_wr_index] <= wr_data_reg[RRM_LMAP_MIN_LSB+:RRM_OFS_W];
        lmap_max_reg[lmap_wr_index] <= wr_data_reg[RRM_LMAP_MAX_LSB+:RRM_OFS_W];
      end
    end
  end

  wire [STEP_IDX_W-1:0] len_raw;

  assign len_raw   = len_reg[{len_bank, len_pt}];
  assign len_steps = (len_raw > STEPS_MAX) ? STEPS_MAX : len_raw;

  // CLAMP
  reg                        clamp_bank_reg;
  reg [        RRM_PT_W-1:0] clamp_pt_reg;
  reg [RRM_TEMP_TERMS_W-1:0] clamp_terms_reg;

  always @(posedge clk) begin
    clamp_bank_reg  <= rd_bank;
    clamp_pt_reg    <= rd_pt;
    clamp_terms_reg <= defaults_terms;
  end

  reg     [RRM_OFFSETS_W-1:0] offsets;
  reg     [   RRM_LEVELS-1:0] levels;
  reg     [   RRM_LEVELS-1:0] clamped;
  reg     [RRM_OFFSETS_W-1:0] term_offsets;
  reg     [   RRM_LEVELS-1:0] term_clamped;
  reg     [    RRM_OFS_W-1:0] raw;
  reg     [    RRM_OFS_W-1:0] term;
  reg     [    RRM_OFS_W-1:0] low;
  reg     [    RRM_OFS_W-1:0] high;
  reg     [   LMAP_IDX_W-1:0] lmap_index;
  integer                     level;

  always @* begin
    offsets      = {RRM_OFFSETS_W{1'b0}};
    levels       = {RRM_LEVELS{1'b0}};
    clamped      = {RRM_LEVELS{1'b0}};
    term_offsets = {RRM_OFFSETS_W{1'b0}};
    term_clamped = {RRM_LEVELS{1'b0}};
    raw          = {RRM_OFS_W{1'b0}};
    term         = {RRM_OFS_W{1'b0}};
    low          = {RRM_OFS_W{1'b0}};
    high         = {RRM_OFS_W{1'b0}};
    lmap_index   = {LMAP_IDX_W{1'b0}};
    for (level = 0; level < RRM_LEVELS; level = level + 1) begin
      lmap_index = level[LMAP_IDX_W-1:0] + (clamp_bank_reg ? LMAP_BANK1 : {LMAP_IDX_W{1'b0}});
      raw = rd_words[level*RRM_OFS_W+:RRM_OFS_W];
      term = clamp_terms_reg[level*TERM_W+:TERM_W];
      low = lmap_min_reg[lmap_index];
      high = lmap_max_reg[lmap_index];
      if (lmap_pt_reg[lmap_index] == clamp_pt_reg) begin
        levels[level] = 1'b1;
        if ($signed(raw) < $signed(low)) begin
          offsets[level*RRM_OFS_W+:RRM_OFS_W] = low;
          clamped[level] = 1'b1;
        end else if ($signed(raw) > $signed(high)) begin
          offsets[level*RRM_OFS_W+:RRM_OFS_W] = high;
          clamped[level] = 1'b1;
        end else begin
          offsets[level*RRM_OFS_W+:RRM_OFS_W] = raw;
        end

        // Defaults, the same rule applied to the job's temperature term
        if ($signed(term) < $signed(low)) begin
          term_offsets[level*RRM_OFS_W+:RRM_OFS_W] = low;
          term_clamped[level] = 1'b1;
        end else if ($signed(term) > $signed(high)) begin
          term_offsets[level*RRM_OFS_W+:RRM_OFS_W] = high;
          term_clamped[level] = 1'b1;
        end else begin
          term_offsets[level*RRM_OFS_W+:RRM_OFS_W] = term;
        end
      end
    end
  end

  assign rd_offsets       = offsets;
  assign rd_clamp         = |clamped;
  assign rd_levels        = levels;
  assign defaults_offsets = term_offsets;
  assign defaults_clamp   = |term_clamped;

  wire unused_ok = ^{wr_addr_reg[1:0], wr_data_reg[31], wr_data_reg[23], wr_data_reg[15],
                     wr_data_reg[7]};

endmodule
