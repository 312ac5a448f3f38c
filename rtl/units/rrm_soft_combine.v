// Soft-sense combiner: adds each s_sense beat into one bin line of its slot bank, one beat a cycle.
`include "rrm_widths.vh"

module rrm_soft_combine #(
    parameter integer CW_BITS = 36864,
    parameter integer SLOTS = 1 << `RRM_SLOT_W,
    parameter integer LINES = CW_BITS / `RRM_SENSE_DATA_W,
    parameter integer LINE_ADDR_W = (LINES > 1) ? $clog2(LINES) : 1,
    parameter integer LINE_W = `RRM_SENSE_DATA_W * `RRM_SENSE_W
) (
    input wire clk,
    input wire rst_n,

    // SOFT-SENSE DATA
    input  wire                         s_sense_tvalid,
    output wire                         s_sense_tready,
    input  wire [`RRM_SENSE_DATA_W-1:0] s_sense_tdata,
    input  wire [  `RRM_SNS_USER_W-1:0] s_sense_tuser,
    input  wire                         s_sense_tlast,

    // SLOT PHASES
    input wire [               SLOTS-1:0] slot_collect,
    input wire [               SLOTS-1:0] slot_last,
    input wire [SLOTS*`RRM_SLOTGEN_W-1:0] slot_gen,
    input wire [    SLOTS*`RRM_CTX_W-1:0] slot_ctx,
    input wire [  SLOTS*`RRM_SENSE_W-1:0] slot_senses,

    // BANK READ REQUEST AND DATA
    output wire                    rd_valid,
    output wire [ `RRM_SLOT_W-1:0] rd_slot,
    output wire [ LINE_ADDR_W-1:0] rd_addr,
    input  wire [SLOTS*LINE_W-1:0] rd_data,

    // BANK WRITE
    output wire [      SLOTS-1:0] wr_en,
    output wire [LINE_ADDR_W-1:0] wr_addr,
    output wire [     LINE_W-1:0] wr_data,

    // PACKET ENDS
    output wire                      pkt_end_valid,
    output wire [   `RRM_SLOT_W-1:0] pkt_end_slot,
    output wire [`RRM_SLOTGEN_W-1:0] pkt_end_gen,
    output wire                      pkt_end_bad,
    output wire [   `RRM_STEP_W-1:0] pkt_end_step,

    // EVENTS
    output wire                  cnt_stale_sense,
    output wire                  cnt_bad_sense,
    output wire                  sense_error_valid,
    output wire [`RRM_CTX_W-1:0] sense_error_ctx
);

  `include "rrm_defs.vh"

  localparam integer BINS = RRM_SENSE_DATA_W;
  localparam integer BIN_W = RRM_SENSE_W;
  localparam integer BEAT_W = $clog2(LINES + 1);
  localparam integer LAST_INDEX = LINES - 1;
  localparam [BEAT_W-1:0] BEAT_LAST = LAST_INDEX[BEAT_W-1:0];
  localparam [BEAT_W-1:0] BEAT_OVER = LINES[BEAT_W-1:0];
  localparam integer SEEN_W = 1 << RRM_SENSE_W;

  integer                     i;

  // INGRESS STAGE
  reg     [       BEAT_W-1:0] beat_reg;
  reg     [   RRM_SLOT_W-1:0] pkt_slot_reg;
  reg     [RRM_SLOTGEN_W-1:0] pkt_gen_reg;
  reg     [   RRM_STEP_W-1:0] pkt_step_reg;
  reg     [  RRM_SENSE_W-1:0] pkt_index_reg;
  reg                         pkt_fresh_reg;
  wire                        beat;
  wire                        first;
  wire    [   RRM_SLOT_W-1:0] head_slot;
  wire    [RRM_SLOTGEN_W-1:0] head_gen;
  wire    [   RRM_STEP_W-1:0] head_step;
  wire    [  RRM_SENSE_W-1:0] head_index;
  wire                        head_fresh;
  wire                        head_unseen;

  // SENSE INDICES TAKEN PER SLOT
  reg     [       SEEN_W-1:0] seen_reg      [0:SLOTS-1];
  wire    [       SEEN_W-1:0] s1_seen;
  wire    [  RRM_SENSE_W-1:0] s1_senses;
  wire                        index_over;
  wire                        index_repeat;
  wire                        take_first;
  wire                        mark_seen;

  // READ STAGE
  reg                         s1_valid_reg;
  reg                         s1_first_reg;
  reg                         s1_last_reg;
  reg                         s1_over_reg;
  reg                         s1_early_reg;
  reg                         s1_late_reg;
  reg                         s1_fresh_reg;
  reg     [  RRM_SENSE_W-1:0] s1_index_reg;
  reg     [   RRM_SLOT_W-1:0] s1_slot_reg;
  reg     [RRM_SLOTGEN_W-1:0] s1_gen_reg;
  reg     [   RRM_STEP_W-1:0] s1_step_reg;
  reg     [  LINE_ADDR_W-1:0] s1_line_reg;
  reg     [         BINS-1:0] s1_data_reg;
  reg                         drop_reg;
  reg                         bad_reg;
  wire                        closing;
  wire                        slot_ok;
  wire                        drop_now;
  wire                        live;
  wire                        was_bad;
  wire                        length_error;
  wire                        index_error;
  wire                        bad_now;
  wire                        write_now;
  wire                        forward2;
  wire                        forward3;
  wire    [       LINE_W-1:0] old_line;
  reg     [       LINE_W-1:0] base_line;
  reg     [       LINE_W-1:0] sum_line;

  // WRITE STAGE AND THE WRITE BEFORE IT
  reg                         s2_we_reg;
  reg     [   RRM_SLOT_W-1:0] s2_slot_reg;
  reg     [RRM_SLOTGEN_W-1:0] s2_gen_reg;
  wire                        s2_write;
  reg     [  LINE_ADDR_W-1:0] s2_line_reg;
  reg     [       LINE_W-1:0] s2_data_reg;
  reg                         s3_we_reg;
  reg     [   RRM_SLOT_W-1:0] s3_slot_reg;
  reg     [  LINE_ADDR_W-1:0] s3_line_reg;
  reg     [       LINE_W-1:0] s3_data_reg;
  reg                         end_valid_reg;
  reg     [   RRM_SLOT_W-1:0] end_slot_reg;
  reg     [RRM_SLOTGEN_W-1:0] end_gen_reg;
  reg                         end_bad_reg;
  reg     [   RRM_STEP_W-1:0] end_step_reg;
  reg                         stale_reg;
  reg                         error_reg;
  reg     [    RRM_CTX_W-1:0] error_ctx_reg;

  // INGRESS
  // The combiner never stalls, so it is ready whenever it is out of reset.
  assign s_sense_tready = rst_n;
  assign beat = s_sense_tvalid && s_sense_tready;
  assign first = (beat_reg == {BEAT_W{1'b0}});
  assign head_slot = first ? s_sense_tuser[RRM_SNS_SLOT_LSB+:RRM_SLOT_W] : pkt_slot_reg;
  assign head_gen = first ? s_sense_tuser[RRM_SNS_SLOTGEN_LSB+:RRM_SLOTGEN_W] : pkt_gen_reg;
  assign head_step = first ? s_sense_tuser[RRM_SNS_STEP_LSB+:RRM_STEP_W] : pkt_step_reg;
  assign head_index = first ? s_sense_tuser[RRM_SNS_SENSE_LSB+:RRM_SENSE_W] : pkt_index_reg;

  // FIRST PACKET OF A GRANT
  // A slot that is not collecting yet can at most be granted before the
  // packet reaches the checks, so its packet starts from zero. One-beat
  // packets back to back need the mark that the checks make in this cycle.
  assign head_unseen = !slot_collect[head_slot] ||
      ((seen_reg[head_slot] == {SEEN_W{1'b0}}) && !(mark_seen && (s1_slot_reg == head_slot)));
  assign head_fresh = first ? head_unseen : pkt_fresh_reg;

  assign rd_valid = beat && (beat_reg < BEAT_OVER);
  assign rd_slot = head_slot;
  assign rd_addr = beat_reg[LINE_ADDR_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg <= {BEAT_W{1'b0}};
    end else if (beat) begin
      if (s_sense_tlast) begin
        beat_reg <= {BEAT_W{1'b0}};
      end else if (beat_reg != BEAT_OVER) begin
        beat_reg <= beat_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (beat && first) begin
      pkt_slot_reg  <= head_slot;
      pkt_gen_reg   <= head_gen;
      pkt_step_reg  <= head_step;
      pkt_index_reg <= head_index;
      pkt_fresh_reg <= head_fresh;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= beat;
    end
  end

  always @(posedge clk) begin
    if (beat) begin
      s1_first_reg <= first;
      s1_last_reg  <= s_sense_tlast;
      s1_over_reg  <= (beat_reg == BEAT_OVER);
      s1_early_reg <= s_sense_tlast && (beat_reg != BEAT_LAST) && (beat_reg != BEAT_OVER);
      s1_late_reg  <= !s_sense_tlast && (beat_reg == BEAT_LAST);
      s1_fresh_reg <= head_fresh;
      s1_index_reg <= head_index;
      s1_slot_reg  <= head_slot;
      s1_gen_reg   <= head_gen;
      s1_step_reg  <= head_step;
      s1_line_reg  <= beat_reg[LINE_ADDR_W-1:0];
      s1_data_reg  <= s_sense_tdata;
    end
  end

  // PACKET CHECKS
  // The first beat decides whether the packet is taken. Each later beat is
  // checked again, so a release in mid-packet stops its writes and its length
  // error, which would otherwise name the slot's next owner.
  // The end of a packet reaches the slot table two cycles after its last beat.
  // A packet that starts right behind the one that completes its slot still
  // sees the slot collecting, so the end in flight closes the slot here.
  assign closing = end_valid_reg && (end_slot_reg == s1_slot_reg) && slot_last[s1_slot_reg];
  assign slot_ok = slot_collect[s1_slot_reg] && !closing &&
      (slot_gen[RRM_SLOTGEN_W*s1_slot_reg+:RRM_SLOTGEN_W] == s1_gen_reg);
  assign drop_now = s1_first_reg ? !slot_ok : drop_reg;
  assign live = s1_valid_reg && !drop_now && slot_ok;
  assign write_now = live && !s1_over_reg;

  // SENSE INDEX CHECKS
  // Each index is taken once per grant and must lie below the grant's sense
  // count. A packet that breaks either rule fails its slot like one of the
  // wrong length, and one that is bad twice over still counts once.
  assign s1_seen = seen_reg[s1_slot_reg];
  assign s1_senses = slot_senses[RRM_SENSE_W*s1_slot_reg+:RRM_SENSE_W];
  assign index_over = (s1_index_reg >= s1_senses);
  assign index_repeat = !index_over && s1_seen[s1_index_reg];
  assign take_first = live && s1_first_reg;
  assign mark_seen = take_first && !index_over;

  assign was_bad = !s1_first_reg && bad_reg;
  assign length_error = live && (s1_early_reg || s1_late_reg);
  assign index_error = take_first && (index_over || index_repeat);
  assign bad_now = was_bad || length_error || index_error;

  always @(posedge clk) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (!rst_n || !slot_collect[i]) begin
        seen_reg[i] <= {SEEN_W{1'b0}};
      end else if (mark_seen && (s1_slot_reg == i[RRM_SLOT_W-1:0])) begin
        seen_reg[i][s1_index_reg] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_reg <= 1'b0;
      bad_reg  <= 1'b0;
    end else if (s1_valid_reg) begin
      drop_reg <= drop_now;
      bad_reg  <= bad_now;
    end
  end

  // READ-MODIFY-WRITE
  // A line read before the write of the same line has landed takes the newer
  // data: from the write stage if it writes now, else from the write of the
  // cycle before.
  assign old_line = rd_data[LINE_W*s1_slot_reg+:LINE_W];
  assign forward2 = s2_write && (s2_slot_reg == s1_slot_reg) && (s2_line_reg == s1_line_reg);
  assign forward3 = s3_we_reg && (s3_slot_reg == s1_slot_reg) && (s3_line_reg == s1_line_reg);

  always @* begin
    if (s1_fresh_reg) begin
      base_line = {LINE_W{1'b0}};
    end else if (forward2) begin
      base_line = s2_data_reg;
    end else if (forward3) begin
      base_line = s3_data_reg;
    end else begin
      base_line = old_line;
    end
    for (i = 0; i < BINS; i = i + 1) begin
      sum_line[BIN_W*i+:BIN_W] = base_line[BIN_W*i+:BIN_W] + {{(BIN_W - 1) {1'b0}}, s1_data_reg[i]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_we_reg     <= 1'b0;
      s3_we_reg     <= 1'b0;
      end_valid_reg <= 1'b0;
      stale_reg     <= 1'b0;
      error_reg     <= 1'b0;
    end else begin
      s2_we_reg     <= write_now;
      s3_we_reg     <= s2_write;
      end_valid_reg <= s1_valid_reg && s1_last_reg && !drop_now;
      stale_reg     <= s1_valid_reg && s1_first_reg && !slot_ok;
      error_reg     <= (length_error || index_error) && !was_bad;
    end
  end

  always @(posedge clk) begin
    s2_slot_reg   <= s1_slot_reg;
    s2_gen_reg    <= s1_gen_reg;
    s2_line_reg   <= s1_line_reg;
    s2_data_reg   <= sum_line;
    s3_slot_reg   <= s2_slot_reg;
    s3_line_reg   <= s2_line_reg;
    s3_data_reg   <= s2_data_reg;
    end_slot_reg  <= s1_slot_reg;
    end_gen_reg   <= s1_gen_reg;
    end_bad_reg   <= bad_now;
    end_step_reg  <= s1_step_reg;
    error_ctx_reg <= slot_ctx[RRM_CTX_W*s1_slot_reg+:RRM_CTX_W];
  end

  // WRITE CHECK
  // A beat that passed the slot check in the cycle its slot was released would
  // write into the next generation, so the write stage compares the generation again.
  assign s2_write = s2_we_reg && (slot_gen[RRM_SLOTGEN_W*s2_slot_reg+:RRM_SLOTGEN_W] == s2_gen_reg);

  // OUTPUTS
  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_wr
      assign wr_en[g] = s2_write && (s2_slot_reg == g);
    end
  endgenerate

  assign wr_addr = s2_line_reg;
  assign wr_data = s2_data_reg;
  assign pkt_end_valid = end_valid_reg;
  assign pkt_end_slot = end_slot_reg;
  assign pkt_end_gen = end_gen_reg;
  assign pkt_end_bad = end_bad_reg;
  assign pkt_end_step = end_step_reg;
  assign cnt_stale_sense = stale_reg;
  assign cnt_bad_sense = error_reg;
  assign sense_error_valid = error_reg;
  assign sense_error_ctx = error_ctx_reg;

endmodule
