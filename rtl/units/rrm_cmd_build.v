// Expansion of scheduler op requests into m_op descriptors from the firmware templates.
`include "rrm_widths.vh"

module rrm_cmd_build #(
    parameter integer CTX_COUNT = 256,
    parameter integer XOR_EN = 1,
    parameter integer CW_BITS = 36864
) (
    input wire clk,
    input wire rst_n,

    // OP REQUESTS
    input  wire                        opq_valid,
    output wire                        opq_ready,
    input  wire [      `RRM_CTX_W-1:0] opq_ctx,
    input  wire [      `RRM_GEN_W-1:0] opq_gen,
    input  wire [      `RRM_SEQ_W-1:0] opq_seq,
    input  wire [  `RRM_OP_TYPE_W-1:0] opq_type,
    input  wire [      `RRM_DIE_W-1:0] opq_die,
    input  wire [    `RRM_PLANE_W-1:0] opq_plane,
    input  wire [       `RRM_PT_W-1:0] opq_pt,
    input  wire                        opq_bank,
    input  wire [     `RRM_STEP_W-1:0] opq_step,
    input  wire [  `RRM_OFFSETS_W-1:0] opq_offsets,
    input  wire [   `RRM_CW_COUNT-1:0] opq_mask,
    input  wire [   `RRM_CW_COUNT-1:0] opq_syn_mask,
    input  wire                        opq_soft,
    input  wire [     `RRM_SLOT_W-1:0] opq_slot,
    input  wire [  `RRM_SLOTGEN_W-1:0] opq_slot_gen,
    input  wire [    `RRM_SENSE_W-1:0] opq_sense,
    input  wire [`RRM_USEC_PORT_W-1:0] opq_deadline,

    // OP SENT AND DRAIN TIME
    output wire                    op_sent_valid,
    output wire [  `RRM_DIE_W-1:0] op_sent_die,
    output wire [`RRM_DRAIN_W-1:0] cmd_drain,

    // OP DESCRIPTORS
    output wire                   m_op_tvalid,
    input  wire                   m_op_tready,
    output reg  [  `RRM_OP_W-1:0] m_op_tdata,
    output wire [`RRM_CHAN_W-1:0] m_op_tdest,
    output wire [ `RRM_OPU_W-1:0] m_op_tuser,
    output wire                   m_op_tlast,

    // DESCRIPTOR BROADCAST
    input wire                  desc_wr_valid,
    input wire [`RRM_CTX_W-1:0] desc_wr_ctx,
    input wire [`RRM_DSC_W-1:0] desc_wr_data,

    // TABLE WRITES
    input wire                       tbl_wr_valid,
    input wire                       tbl_wr_bank,
    input wire [`RRM_APB_ADDR_W-1:0] tbl_wr_addr,
    input wire [`RRM_APB_DATA_W-1:0] tbl_wr_data
);

  `include "rrm_defs.vh"

  // SIZES
  localparam integer CTX_TOTAL = CTX_COUNT + ((XOR_EN != 0) ? RRM_MEMBER_CTX : 0);
  localparam integer DESC_ADDR_W = $clog2(CTX_TOTAL);
  localparam integer BYTE_W = 8;
  localparam integer COL_W = 16;
  localparam integer ROW_W = RRM_PLANE_W + RRM_BLOCK_W + RRM_WL_W + RRM_PT_W;
  localparam integer CW_BYTES = CW_BITS / 8;
  localparam integer CW_BYTES_2 = 2 * CW_BYTES;
  localparam integer CW_BYTES_3 = 3 * CW_BYTES;
  localparam [COL_W-1:0] COL_CW1 = CW_BYTES[COL_W-1:0];
  localparam [COL_W-1:0] COL_CW2 = CW_BYTES_2[COL_W-1:0];
  localparam [COL_W-1:0] COL_CW3 = CW_BYTES_3[COL_W-1:0];
  localparam integer TPL_IDX_W = RRM_TPL_IDX_W + 1;
  localparam integer TPL_ENTRIES = 2 * (RRM_TPL_COUNT + 1);
  localparam integer TPL_ADDR_W = $clog2(TPL_ENTRIES);
  localparam [TPL_IDX_W-1:0] TPL_PLANE_READ = RRM_TPL_COUNT[TPL_IDX_W-1:0];
  localparam integer DELTA_ADDR_W = 1 + RRM_SENSE_W;
  localparam integer SLOT_IDX_W = 4;
  localparam integer LEN_W = RRM_OP_COUNT_W;
  localparam [LEN_W-1:0] LEN_MAX = RRM_OP_SLOTS[LEN_W-1:0];
  localparam [LEN_W-1:0] BEAT0_MAX = RRM_OP_BEAT0_SLOTS[LEN_W-1:0];
  localparam [RRM_SENSE_W-1:0] DELTA_COUNT = RRM_SENSE_MAX[RRM_SENSE_W-1:0];

  // DESCRIPTOR COPY FIELDS
  localparam integer DC_PLANE_LSB = 0;
  localparam integer DC_BLOCK_LSB = DC_PLANE_LSB + RRM_PLANE_W;
  localparam integer DC_WL_LSB = DC_BLOCK_LSB + RRM_BLOCK_W;
  localparam integer DC_BUF_LSB = DC_WL_LSB + RRM_WL_W;
  localparam integer DC_W = DC_BUF_LSB + RRM_BUF_W;

  // OUTPUT QUEUE ENTRY
  localparam integer BEAT1_HIGH_W = RRM_OP_W - 32;
  localparam integer Q_BYTES_LSB = 0;
  localparam integer Q_COUNT_LSB = Q_BYTES_LSB + RRM_OP_SLOTS * BYTE_W;
  localparam integer Q_TWO_BIT = Q_COUNT_LSB + LEN_W;
  localparam integer Q_USER_LSB = Q_TWO_BIT + 1;
  localparam integer Q_HIGH_LSB = Q_USER_LSB + RRM_OPU_W;
  localparam integer Q_W = Q_HIGH_LSB + BEAT1_HIGH_W;
  localparam integer Q_DEPTH = 3;
  localparam integer Q_LEVEL_W = 2;
  localparam [Q_LEVEL_W:0] Q_CREDITS = Q_DEPTH[Q_LEVEL_W:0];
  localparam integer BEATS_W = 3;
  localparam [BEATS_W-1:0] BEATS_ONE = 3'd1;
  localparam [BEATS_W-1:0] BEATS_TWO = 3'd2;

  // TABLE WINDOW DECODE
  localparam integer TPL_REGION_LSB = 9;
  localparam integer LEN_REGION_LSB = 5;
  localparam integer PLANE_REGION_LSB = 6;

  // BUILD STAGE REGISTERS
  reg                        build_valid_reg;
  reg  [      RRM_CTX_W-1:0] build_ctx_reg;
  reg  [      RRM_GEN_W-1:0] build_gen_reg;
  reg  [      RRM_SEQ_W-1:0] build_seq_reg;
  reg  [  RRM_OP_TYPE_W-1:0] build_type_reg;
  reg  [      RRM_DIE_W-1:0] build_die_reg;
  reg  [    RRM_PLANE_W-1:0] build_plane_reg;
  reg  [       RRM_PT_W-1:0] build_pt_reg;
  reg  [     RRM_STEP_W-1:0] build_step_reg;
  reg  [  RRM_OFFSETS_W-1:0] build_offsets_reg;
  reg  [   RRM_CW_COUNT-1:0] build_mask_reg;
  reg  [   RRM_CW_COUNT-1:0] build_syn_mask_reg;
  reg                        build_soft_reg;
  reg  [     RRM_SLOT_W-1:0] build_slot_reg;
  reg  [  RRM_SLOTGEN_W-1:0] build_slot_gen_reg;
  reg  [    RRM_SENSE_W-1:0] build_sense_reg;
  reg                        build_ctx_none_reg;
  reg  [          COL_W-1:0] build_column_reg;
  reg  [RRM_USEC_PORT_W-1:0] build_deadline_reg;
  reg                        build_two_reg;

  // TABLE COPIES
  wire                       slot_region;
  wire                       len_region;
  wire                       plane_slot_region;
  wire                       plane_len_region;
  wire                       delta_region;
  wire                       word_aligned;
  wire [     TPL_ADDR_W-1:0] tpl_wr_addr;
  wire [     SLOT_IDX_W-1:0] slot_wr_index;
  wire [   DELTA_ADDR_W-1:0] delta_wr_addr;
  wire [          LEN_W-1:0] len_wr_data;

  assign word_aligned = (tbl_wr_addr[1:0] == 2'b00);
  assign slot_region = tbl_wr_valid && word_aligned &&
      (tbl_wr_addr[15:TPL_REGION_LSB] == RRM_TBL_TEMPLATE[15:TPL_REGION_LSB]);
  assign len_region = tbl_wr_valid && word_aligned &&
      (tbl_wr_addr[15:LEN_REGION_LSB] == RRM_TBL_TEMPLATE_LEN[15:LEN_REGION_LSB]);
  assign delta_region = tbl_wr_valid && word_aligned &&
      (tbl_wr_addr[15:LEN_REGION_LSB] == RRM_TBL_SENSE_DELTA[15:LEN_REGION_LSB]) &&
      (tbl_wr_addr[4:2] < DELTA_COUNT);

  // PLANE_READ has its own window past the eight templates and takes index 8.
  assign plane_slot_region = tbl_wr_valid && word_aligned &&
      (tbl_wr_addr[15:PLANE_REGION_LSB] == RRM_TBL_PLANE_TEMPLATE[15:PLANE_REGION_LSB]);
  assign plane_len_region = tbl_wr_valid && (tbl_wr_addr == RRM_TBL_PLANE_TEMPLATE_LEN);

  assign slot_wr_index = tbl_wr_addr[5:2];
  assign tpl_wr_addr = (plane_slot_region || plane_len_region) ? {TPL_PLANE_READ, tbl_wr_bank} :
                       slot_region ? {1'b0, tbl_wr_addr[8:6], tbl_wr_bank} :
                                     {1'b0, tbl_wr_addr[4:2], tbl_wr_bank};
  assign delta_wr_addr = {tbl_wr_bank, tbl_wr_addr[4:2]};

  // Lengths above 16 are stored as 16.
  assign len_wr_data = (tbl_wr_data > {{(32 - LEN_W) {1'b0}}, LEN_MAX}) ? LEN_MAX :
                                                                         tbl_wr_data[LEN_W-1:0];

  // REQUEST STAGE
  reg  [  Q_LEVEL_W:0] in_flight;
  wire [Q_LEVEL_W-1:0] queue_level;
  wire                 accept;
  reg  [TPL_IDX_W-1:0] tpl_index;
  wire                 ctx_none;
  wire                 accept_two;
  reg  [    COL_W-1:0] column_next;

  assign accept     = opq_valid && opq_ready;
  assign ctx_none   = (opq_ctx == RRM_CTX_NONE);
  assign accept_two = (opq_type == RRM_OP_DATA_OUT) || (opq_type == RRM_OP_RESTORE);

  always @(*) begin
    case (opq_type)
      RRM_OP_SET_OFFSETS: tpl_index = RRM_TPL_SET_BASE[TPL_IDX_W-1:0] + {2'b00, opq_pt};
      RRM_OP_SENSE: tpl_index = RRM_TPL_SENSE[TPL_IDX_W-1:0];
      RRM_OP_DATA_OUT: tpl_index = RRM_TPL_DATA_OUT[TPL_IDX_W-1:0];
      RRM_OP_RESTORE: tpl_index = RRM_TPL_RESTORE[TPL_IDX_W-1:0];
      RRM_OP_PLANE_READ: tpl_index = TPL_PLANE_READ;
      default: tpl_index = RRM_TPL_READ[TPL_IDX_W-1:0];
    endcase
  end

  // First codeword of the op, taken over both decode masks.
  always @(*) begin
    casez (opq_mask | opq_syn_mask)
      4'b???1: column_next = {COL_W{1'b0}};
      4'b??10: column_next = COL_CW1;
      4'b?100: column_next = COL_CW2;
      4'b1000: column_next = COL_CW3;
      default: column_next = {COL_W{1'b0}};
    endcase
  end

  // Credits cover the queue and the op in the build stage, so the build stage
  // never stalls and the RAM read data is used in the cycle it arrives.
  always @(*) begin
    in_flight = {1'b0, queue_level} + {{Q_LEVEL_W{1'b0}}, build_valid_reg};
  end

  assign opq_ready = (in_flight < Q_CREDITS);

  // TEMPLATE, DELTA AND DESCRIPTOR READS
  wire [RRM_SLOT_DESC_W-1:0] slot_word    [0:RRM_OP_SLOTS-1];
  wire [          LEN_W-1:0] tpl_len;
  wire [      RRM_OFS_W-1:0] sense_delta;
  wire [           DC_W-1:0] desc_word;
  wire [           DC_W-1:0] desc_wr_word;

  genvar slot;
  generate
    for (slot = 0; slot < RRM_OP_SLOTS; slot = slot + 1) begin : g_slot_ram
      rrm_ram_1r1w #(
          .WIDTH(RRM_SLOT_DESC_W),
          .DEPTH(TPL_ENTRIES)
      ) u_slot_ram (
          .clk    (clk),
          .rd_en  (accept),
          .rd_addr({tpl_index, opq_bank}),
          .rd_data(slot_word[slot]),
          .wr_en  ((slot_region || plane_slot_region) && (slot_wr_index == slot)),
          .wr_addr(tpl_wr_addr),
          .wr_data(tbl_wr_data[RRM_SLOT_DESC_W-1:0])
      );
    end
  endgenerate

  rrm_ram_1r1w #(
      .WIDTH(LEN_W),
      .DEPTH(TPL_ENTRIES)
  ) u_len_ram (
      .clk    (clk),
      .rd_en  (accept),
      .rd_addr({tpl_index, opq_bank}),
      .rd_data(tpl_len),
      .wr_en  (len_region || plane_len_region),
      .wr_addr(tpl_wr_addr),
      .wr_data(len_wr_data)
  );

  rrm_ram_1r1w #(
      .WIDTH(RRM_OFS_W),
      .DEPTH(1 << DELTA_ADDR_W)
  ) u_delta_ram (
      .clk    (clk),
      .rd_en  (accept),
      .rd_addr({opq_bank, opq_sense}),
      .rd_data(sense_delta),
      .wr_en  (delta_region),
      .wr_addr(delta_wr_addr),
      .wr_data(tbl_wr_data[RRM_OFS_W-1:0])
  );

  assign desc_wr_word[DC_PLANE_LSB+:RRM_PLANE_W] = desc_wr_data[RRM_DSC_PLANE_LSB+:RRM_PLANE_W];
  assign desc_wr_word[DC_BLOCK_LSB+:RRM_BLOCK_W] = desc_wr_data[RRM_DSC_BLOCK_LSB+:RRM_BLOCK_W];
  assign desc_wr_word[DC_WL_LSB+:RRM_WL_W] = desc_wr_data[RRM_DSC_WL_LSB+:RRM_WL_W];
  assign desc_wr_word[DC_BUF_LSB+:RRM_BUF_W] = desc_wr_data[RRM_DSC_BUF_LSB+:RRM_BUF_W];

  rrm_ram_1r1w #(
      .WIDTH(DC_W),
      .DEPTH(CTX_TOTAL)
  ) u_desc_ram (
      .clk    (clk),
      .rd_en  (accept && !ctx_none),
      .rd_addr(opq_ctx[DESC_ADDR_W-1:0]),
      .rd_data(desc_word),
      .wr_en  (desc_wr_valid),
      .wr_addr(desc_wr_ctx[DESC_ADDR_W-1:0]),
      .wr_data(desc_wr_word)
  );

  // BUILD STAGE
  always @(posedge clk) begin
    if (!rst_n) begin
      build_valid_reg <= 1'b0;
    end else begin
      build_valid_reg <= accept;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      build_ctx_reg      <= opq_ctx;
      build_gen_reg      <= opq_gen;
      build_seq_reg      <= opq_seq;
      build_type_reg     <= opq_type;
      build_die_reg      <= opq_die;
      build_plane_reg    <= opq_plane;
      build_pt_reg       <= opq_pt;
      build_step_reg     <= opq_step;
      build_offsets_reg  <= opq_offsets;
      build_mask_reg     <= opq_mask;
      build_syn_mask_reg <= opq_syn_mask;
      build_soft_reg     <= opq_soft;
      build_slot_reg     <= opq_slot;
      build_slot_gen_reg <= opq_slot_gen;
      build_sense_reg    <= opq_sense;
      build_ctx_none_reg <= ctx_none;
      build_column_reg   <= column_next;
      build_deadline_reg <= opq_deadline;
      build_two_reg      <= accept_two;
    end
  end

  // FIELD INSERTION
  wire [              ROW_W-1:0] row_address;
  wire [        RRM_PLANE_W-1:0] plane;
  wire [          RRM_BUF_W-1:0] buffer_address;
  wire                           data_out;
  wire                           two_beat;
  wire [RRM_OP_SLOTS*BYTE_W-1:0] slot_bytes;
  wire [          RRM_OPU_W-1:0] header;
  reg  [       BEAT1_HIGH_W-1:0] beat1_high;
  wire [                Q_W-1:0] queue_in;

  // A RESTORE has no job, so its address bytes hold only its plane, which is 0 for a
  // RESTORE of the whole die.
  assign plane = build_ctx_none_reg ? build_plane_reg : desc_word[DC_PLANE_LSB+:RRM_PLANE_W];
  assign row_address = build_ctx_none_reg ? {build_plane_reg, {(ROW_W - RRM_PLANE_W) {1'b0}}} :
      {desc_word[DC_PLANE_LSB+:RRM_PLANE_W], desc_word[DC_BLOCK_LSB+:RRM_BLOCK_W],
       desc_word[DC_WL_LSB+:RRM_WL_W], build_pt_reg};
  assign buffer_address = desc_word[DC_BUF_LSB+:RRM_BUF_W] +
                          {{(RRM_BUF_W - COL_W) {1'b0}}, build_column_reg};

  generate
    for (slot = 0; slot < RRM_OP_SLOTS; slot = slot + 1) begin : g_slot
      wire [BYTE_W-1:0] expanded;

      rrm_cmd_slot u_slot (
          .slot_word     (slot_word[slot]),
          .row_address   (row_address),
          .column_address(build_column_reg),
          .lun           (build_die_reg[RRM_DIE_W-1:RRM_CHAN_W]),
          .plane         (plane),
          .offsets       (build_offsets_reg),
          .sense_delta   (sense_delta),
          .slot_byte     (expanded)
      );

      // Slots past the template length are sent as zero.
      assign slot_bytes[slot*BYTE_W+:BYTE_W] = (slot < tpl_len) ? expanded : {BYTE_W{1'b0}};
    end
  endgenerate

  assign data_out = (build_type_reg == RRM_OP_DATA_OUT);
  assign two_beat = data_out || (tpl_len > BEAT0_MAX);

  assign header = {
    {(RRM_OPU_W - RRM_OPU_PLANE_LSB - RRM_PLANE_W) {1'b0}},
    build_plane_reg,
    build_die_reg,
    build_type_reg,
    build_seq_reg,
    build_gen_reg,
    build_ctx_reg
  };

  // Second beat above the last four slots, filled for DATA_OUT only.
  always @(*) begin
    beat1_high = {BEAT1_HIGH_W{1'b0}};
    if (data_out) begin
      beat1_high[RRM_OP_DO_MASK_LSB-32+:RRM_CW_COUNT] = build_mask_reg;
      beat1_high[RRM_OP_DO_SYN_LSB-32+:RRM_CW_COUNT] = build_syn_mask_reg;
      beat1_high[RRM_OP_DO_SOFT_BIT-32] = build_soft_reg;
      beat1_high[RRM_OP_DO_SLOT_LSB-32+:RRM_SLOT_W] = build_slot_reg;
      beat1_high[RRM_OP_DO_SLOTGEN_LSB-32+:RRM_SLOTGEN_W] = build_slot_gen_reg;
      beat1_high[RRM_OP_DO_SENSE_LSB-32+:RRM_SENSE_W] = build_sense_reg;
      beat1_high[RRM_OP_DO_STEP_LSB-32+:RRM_STEP_W] = build_step_reg;
      beat1_high[RRM_OP_DO_BUF_LSB-32+:RRM_BUF_W] = buffer_address;
      beat1_high[RRM_OP_DO_DEADLINE_LSB-32+:RRM_USEC_PORT_W] = build_deadline_reg;
    end
  end

  assign queue_in = {beat1_high, header, two_beat, tpl_len, slot_bytes};

  // OUTPUT QUEUE
  wire           queue_valid;
  wire           queue_pop;
  wire [Q_W-1:0] queue_out;
  wire           queue_in_ready;
  reg            beat_reg;
  wire           out_two_beat;

  rrm_fifo #(
      .WIDTH  (Q_W),
      .DEPTH  (Q_DEPTH),
      .LEVEL_W(Q_LEVEL_W)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (build_valid_reg),
      .in_ready (queue_in_ready),
      .in_data  (queue_in),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_out),
      .level    (queue_level)
  );

  assign out_two_beat = queue_out[Q_TWO_BIT];
  assign m_op_tvalid = queue_valid;
  assign m_op_tlast = !out_two_beat || beat_reg;
  assign m_op_tuser = queue_out[Q_USER_LSB+:RRM_OPU_W];
  assign m_op_tdest = queue_out[Q_USER_LSB+RRM_OPU_DIE_LSB+:RRM_CHAN_W];
  assign queue_pop = m_op_tready && m_op_tlast;

  always @(*) begin
    m_op_tdata = {RRM_OP_W{1'b0}};
    if (beat_reg) begin
      m_op_tdata[31:0] = queue_out[Q_BYTES_LSB+RRM_OP_BEAT0_SLOTS*BYTE_W+:32];
      m_op_tdata[RRM_OP_W-1:32] = queue_out[Q_HIGH_LSB+:BEAT1_HIGH_W];
    end else begin
      m_op_tdata[RRM_OP_BEAT0_SLOTS*BYTE_W-1:0] = queue_out[Q_BYTES_LSB+:RRM_OP_BEAT0_SLOTS*BYTE_W];
      m_op_tdata[RRM_OP_COUNT_LSB+:RRM_OP_COUNT_W] = queue_out[Q_COUNT_LSB+:LEN_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg <= 1'b0;
    end else if (m_op_tvalid && m_op_tready) begin
      beat_reg <= !m_op_tlast;
    end
  end

  assign op_sent_valid = m_op_tvalid && m_op_tready && m_op_tlast;
  assign op_sent_die   = queue_out[Q_USER_LSB+RRM_OPU_DIE_LSB+:RRM_DIE_W];

  // DRAIN TIME
  // Beats held count from an op's acceptance, as two for DATA_OUT and RESTORE and one
  // otherwise, which is how the scheduler counts them. The build stage corrects the
  // count once the template length is known, and every beat sent takes one off. An op
  // in the build stage behind an empty queue reaches m_op a cycle later. The drain time
  // is registered from the next state, so the scheduler's picker starts at a flop.
  reg  [BEATS_W-1:0] beats_reg;
  reg  [BEATS_W-1:0] drain_reg;
  wire [BEATS_W-1:0] beats_in;
  wire [BEATS_W-1:0] beats_next;
  wire [Q_LEVEL_W:0] queue_count_next;
  wire               beats_add;
  wire               beats_remove;
  wire               beat_sent;
  wire               queue_popped;
  wire               build_gap_next;

  assign beats_in = accept ? (accept_two ? BEATS_TWO : BEATS_ONE) : {BEATS_W{1'b0}};
  assign beats_add = build_valid_reg && two_beat && !build_two_reg;
  assign beats_remove = build_valid_reg && !two_beat && build_two_reg;
  assign beat_sent = m_op_tvalid && m_op_tready;
  assign beats_next = beats_reg + beats_in + {{(BEATS_W - 1) {1'b0}}, beats_add} -
      {{(BEATS_W - 1) {1'b0}}, beats_remove} - {{(BEATS_W - 1) {1'b0}}, beat_sent};

  assign queue_popped = queue_valid && queue_pop;
  assign queue_count_next = {1'b0, queue_level} + {{Q_LEVEL_W{1'b0}}, build_valid_reg} -
      {{Q_LEVEL_W{1'b0}}, queue_popped};
  assign build_gap_next = accept && (queue_count_next == {(Q_LEVEL_W + 1) {1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      beats_reg <= {BEATS_W{1'b0}};
      drain_reg <= {BEATS_W{1'b0}};
    end else begin
      beats_reg <= beats_next;
      drain_reg <= beats_next + {{(BEATS_W - 1) {1'b0}}, build_gap_next};
    end
  end

  assign cmd_drain = drain_reg;

endmodule
