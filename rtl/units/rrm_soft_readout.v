// Soft readout: turns the bins of a finished slot into LLR beats on m_llr through the LLR table, one beat a cycle.
`include "rrm_widths.vh"

module rrm_soft_readout #(
    parameter integer CW_BITS = 36864,
    parameter integer SLOTS = 1 << `RRM_SLOT_W,
    parameter integer LINES = CW_BITS / `RRM_SENSE_DATA_W,
    parameter integer LINE_ADDR_W = (LINES > 1) ? $clog2(LINES) : 1,
    parameter integer LINE_W = `RRM_SENSE_DATA_W * `RRM_SENSE_W,
    parameter integer LLR_W = 4,
    parameter integer TABLE_W = 2 * (1 << `RRM_PT_W) * (1 << `RRM_SENSE_W) * LLR_W
) (
    input wire clk,
    input wire rst_n,

    // SLOTS READY FOR READOUT AND THEIR FIELDS
    input wire [                    SLOTS-1:0] slot_ready,
    input wire [         SLOTS*`RRM_CTX_W-1:0] slot_ctx,
    input wire [         SLOTS*`RRM_GEN_W-1:0] slot_jgen,
    input wire [      SLOTS*`RRM_CW_IDX_W-1:0] slot_cw,
    input wire [        SLOTS*`RRM_STEP_W-1:0] slot_step,
    input wire [SLOTS*`RRM_DEC_DEADLINE_W-1:0] slot_deadline,
    input wire [         SLOTS*`RRM_BUF_W-1:0] slot_buf,
    input wire [          SLOTS*`RRM_PT_W-1:0] slot_pt,
    input wire [                    SLOTS-1:0] slot_bank,

    // READOUT START AND END
    output wire                   ro_start_valid,
    output wire [`RRM_SLOT_W-1:0] ro_start_slot,
    output wire                   ro_end_valid,
    output wire [`RRM_SLOT_W-1:0] ro_end_slot,

    // BANK READ REQUEST AND DATA
    output wire                    rd_valid,
    output wire [ `RRM_SLOT_W-1:0] rd_slot,
    output wire [ LINE_ADDR_W-1:0] rd_addr,
    input  wire [SLOTS*LINE_W-1:0] rd_data,

    // LLRS
    output wire                       m_llr_tvalid,
    input  wire                       m_llr_tready,
    output wire [`RRM_LLR_DATA_W-1:0] m_llr_tdata,
    output wire [`RRM_LLR_USER_W-1:0] m_llr_tuser,
    output wire                       m_llr_tlast,

    // TABLE WRITES FROM THE REGISTERS
    input wire                       tbl_wr_valid,
    input wire                       tbl_wr_bank,
    input wire [`RRM_APB_ADDR_W-1:0] tbl_wr_addr,
    input wire [`RRM_APB_DATA_W-1:0] tbl_wr_data,

    // TABLE WRITES FROM REFINEMENT AND THE TABLE THEY BLEND INTO
    input  wire                    blend_valid,
    input  wire                    blend_bank,
    input  wire [   `RRM_PT_W-1:0] blend_pt,
    input  wire [`RRM_SENSE_W-1:0] blend_bin,
    input  wire [       LLR_W-1:0] blend_llr,
    output wire [     TABLE_W-1:0] llr_table
);

  `include "rrm_defs.vh"

  localparam integer BIN_W = RRM_SENSE_W;
  localparam integer ROW_ENTRIES = 1 << RRM_SENSE_W;
  localparam integer ROW_W = ROW_ENTRIES * LLR_W;
  localparam integer ENTRIES = TABLE_W / LLR_W;
  localparam integer ENTRY_W = 1 + RRM_PT_W + RRM_SENSE_W;
  localparam integer CELLS = RRM_LLR_DATA_W / LLR_W;
  localparam integer QUARTERS = LINE_W / (CELLS * BIN_W);
  localparam integer QUARTER_W = $clog2(QUARTERS);
  localparam integer QUARTER_INDEX = QUARTERS - 1;
  localparam integer LAST_INDEX = LINES - 1;
  localparam [QUARTER_W-1:0] QUARTER_LAST = QUARTER_INDEX[QUARTER_W-1:0];
  localparam [LINE_ADDR_W-1:0] LINE_LAST = LAST_INDEX[LINE_ADDR_W-1:0];
  localparam [8:0] TABLE_PAGE = RRM_TBL_LLR[15:7];

  // LINE QUEUE ENTRY
  localparam integer LQ_LINE_LSB = 0;
  localparam integer LQ_USER_LSB = LQ_LINE_LSB + LINE_W;
  localparam integer LQ_ROW_LSB = LQ_USER_LSB + RRM_LLR_USER_W;
  localparam integer LQ_LAST_BIT = LQ_ROW_LSB + ROW_W;
  localparam integer LQ_W = LQ_LAST_BIT + 1;
  localparam integer LQ_DEPTH = 2;

  integer                                   i;

  // LLR TABLE COPY
  reg     [                      LLR_W-1:0] llr_reg           [0:ENTRIES-1];
  wire    [                    ENTRY_W-1:0] tbl_entry;
  wire                                      tbl_hit;
  wire    [                    ENTRY_W-1:0] blend_entry;

  // ENGINE
  reg                                       active_reg;
  reg     [                 RRM_SLOT_W-1:0] slot_reg;
  reg     [                LINE_ADDR_W-1:0] line_reg;
  reg     [             RRM_LLR_USER_W-1:0] user_reg;
  reg     [                      ROW_W-1:0] row_reg;
  reg                                       inflight_reg;
  reg                                       inflight_last_reg;
  reg     [                 RRM_SLOT_W-1:0] inflight_slot_reg;
  reg     [             RRM_LLR_USER_W-1:0] inflight_user_reg;
  reg     [                      ROW_W-1:0] inflight_row_reg;
  wire    [                      SLOTS-1:0] pick_grant;
  wire                                      pick_valid;
  wire                                      start;
  reg     [                 RRM_SLOT_W-1:0] pick_slot;
  wire    [                    ENTRY_W-1:0] row_base;
  reg     [                      ROW_W-1:0] pick_row;
  wire                                      read_now;
  wire                                      read_last;

  // LINE QUEUE AND EXPANSION
  wire                                      lq_in_ready;
  wire                                      lq_valid;
  wire                                      lq_pop;
  wire    [                       LQ_W-1:0] lq_data;
  wire    [         $clog2(LQ_DEPTH+1)-1:0] lq_level;
  reg     [                  QUARTER_W-1:0] quarter_reg;
  wire    [                CELLS*BIN_W-1:0] quarter_bins;
  wire    [                      ROW_W-1:0] lq_row;
  reg     [             RRM_LLR_DATA_W-1:0] beat_llr;
  wire                                      beat_last;
  wire                                      out_in_ready;
  wire                                      advance;
  wire    [RRM_LLR_DATA_W+RRM_LLR_USER_W:0] out_data;

  // TABLE COPY
  // Firmware writes only a bank that no job is bound to, and refinement only
  // the bank of its own job, so the two never meet on one entry.
  assign tbl_hit = tbl_wr_valid && (tbl_wr_addr[15:7] == TABLE_PAGE);
  assign tbl_entry = {tbl_wr_bank, tbl_wr_addr[6:2]};
  assign blend_entry = {blend_bank, blend_pt, blend_bin};

  always @(posedge clk) begin
    if (blend_valid) begin
      llr_reg[blend_entry] <= blend_llr;
    end
    if (tbl_hit) begin
      llr_reg[tbl_entry] <= tbl_wr_data[LLR_W-1:0];
    end
  end

  genvar g;
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_table
      assign llr_table[LLR_W*g+:LLR_W] = llr_reg[g];
    end
  endgenerate

  // SLOT PICK
  rrm_rr_arb #(
      .N(SLOTS)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (slot_ready & {SLOTS{!active_reg || read_last}}),
      .advance    (start),
      .grant      (pick_grant),
      .grant_valid(pick_valid)
  );

  always @* begin
    pick_slot = {RRM_SLOT_W{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (pick_grant[i]) begin
        pick_slot = i[RRM_SLOT_W-1:0];
      end
    end
  end

  assign row_base = {
    slot_bank[pick_slot], slot_pt[RRM_PT_W*pick_slot+:RRM_PT_W], {RRM_SENSE_W{1'b0}}
  };

  always @* begin
    for (i = 0; i < ROW_ENTRIES; i = i + 1) begin
      pick_row[LLR_W*i+:LLR_W] = llr_reg[row_base+i[ENTRY_W-1:0]];
    end
  end

  // The next slot is picked in the cycle of the last read of the current one,
  // so reads run back to back across codewords.
  assign start = (!active_reg || read_last) && pick_valid;

  // LINE READS
  // A read is issued only while the line queue has room for its data, counting
  // the read still in flight, so a returning line is always taken.
  assign read_now = active_reg && (({1'b0, lq_level} + {{($clog2(
      LQ_DEPTH + 1
  )) {1'b0}}, inflight_reg}) < LQ_DEPTH[$clog2(
      LQ_DEPTH+1
  ):0]);
  assign read_last = read_now && (line_reg == LINE_LAST);

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg   <= 1'b0;
      inflight_reg <= 1'b0;
    end else begin
      inflight_reg <= read_now;
      if (start) begin
        active_reg <= 1'b1;
      end else if (read_last) begin
        active_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      slot_reg <= pick_slot;
      line_reg <= {LINE_ADDR_W{1'b0}};
      row_reg <= pick_row;
      user_reg <= {
        {(RRM_LLR_USER_W - RRM_LLR_BUF_LSB - RRM_BUF_W) {1'b0}},
        slot_buf[RRM_BUF_W*pick_slot+:RRM_BUF_W],
        slot_deadline[`RRM_DEC_DEADLINE_W*pick_slot+:`RRM_DEC_DEADLINE_W],
        slot_cw[RRM_CW_IDX_W*pick_slot+:RRM_CW_IDX_W],
        slot_step[RRM_STEP_W*pick_slot+:RRM_STEP_W],
        slot_jgen[RRM_GEN_W*pick_slot+:RRM_GEN_W],
        slot_ctx[RRM_CTX_W*pick_slot+:RRM_CTX_W]
      };
    end else if (read_now) begin
      line_reg <= line_reg + 1'b1;
    end
    inflight_last_reg <= read_last;
    if (read_now) begin
      inflight_slot_reg <= slot_reg;
      inflight_user_reg <= user_reg;
      inflight_row_reg  <= row_reg;
    end
  end

  assign rd_valid = read_now;
  assign rd_slot = slot_reg;
  assign rd_addr = line_reg;
  assign ro_start_valid = start;
  assign ro_start_slot = pick_slot;
  assign ro_end_valid = read_last;
  assign ro_end_slot = slot_reg;

  // LINE QUEUE
  rrm_fifo #(
      .WIDTH(LQ_W),
      .DEPTH(LQ_DEPTH)
  ) u_lines (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(inflight_reg),
      .in_ready(lq_in_ready),
      .in_data({
        inflight_last_reg,
        inflight_row_reg,
        inflight_user_reg,
        rd_data[LINE_W*inflight_slot_reg+:LINE_W]
      }),
      .out_valid(lq_valid),
      .out_ready(lq_pop),
      .out_data(lq_data),
      .level(lq_level)
  );

  // LLR LOOKUP
  assign quarter_bins = lq_data[LQ_LINE_LSB+CELLS*BIN_W*quarter_reg+:CELLS*BIN_W];
  assign lq_row = lq_data[LQ_ROW_LSB+:ROW_W];

  always @* begin
    for (i = 0; i < CELLS; i = i + 1) begin
      beat_llr[LLR_W*i+:LLR_W] = lq_row[LLR_W*quarter_bins[BIN_W*i+:BIN_W]+:LLR_W];
    end
  end

  assign beat_last = lq_data[LQ_LAST_BIT] && (quarter_reg == QUARTER_LAST);
  assign advance = lq_valid && out_in_ready;
  assign lq_pop = advance && (quarter_reg == QUARTER_LAST);

  always @(posedge clk) begin
    if (!rst_n) begin
      quarter_reg <= {QUARTER_W{1'b0}};
    end else if (advance) begin
      quarter_reg <= quarter_reg + 1'b1;
    end
  end

  rrm_skid #(
      .WIDTH(RRM_LLR_DATA_W + RRM_LLR_USER_W + 1)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lq_valid),
      .in_ready (out_in_ready),
      .in_data  ({beat_last, lq_data[LQ_USER_LSB+:RRM_LLR_USER_W], beat_llr}),
      .out_valid(m_llr_tvalid),
      .out_ready(m_llr_tready),
      .out_data (out_data)
  );

  // The read credit keeps room in the line queue, and a table word carries
  // its LLR in the low bits.
  wire unused_ok = ^{lq_in_ready, tbl_wr_addr[1:0], tbl_wr_data[`RRM_APB_DATA_W-1:LLR_W]};

  assign m_llr_tdata = out_data[RRM_LLR_DATA_W-1:0];
  assign m_llr_tuser = out_data[RRM_LLR_DATA_W+:RRM_LLR_USER_W];
  assign m_llr_tlast = out_data[RRM_LLR_DATA_W+RRM_LLR_USER_W];

endmodule
