// Stream rules on m_op, op accounting and the expansion of PLANE_READ and RESTORE for every rrm_cmd_build instance.
`include "rrm_widths.vh"

module rrm_cmd_build_checker (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   opq_valid,
    input wire                   opq_ready,
    input wire                   op_sent_valid,
    input wire [ `RRM_DIE_W-1:0] op_sent_die,
    input wire                   m_op_tvalid,
    input wire                   m_op_tready,
    input wire [  `RRM_OP_W-1:0] m_op_tdata,
    input wire [`RRM_CHAN_W-1:0] m_op_tdest,
    input wire [ `RRM_OPU_W-1:0] m_op_tuser,
    input wire                   m_op_tlast,
    input wire                   queue_push,
    input wire                   queue_in_ready,
    input wire [`RRM_OP_TYPE_W-1:0] opq_type,
    input wire                   opq_bank,
    input wire [`RRM_PLANE_W-1:0] opq_plane,
    input wire [  `RRM_CTX_W-1:0] opq_ctx,
    input wire                   tbl_wr_valid,
    input wire                   tbl_wr_bank,
    input wire [`RRM_APB_ADDR_W-1:0] tbl_wr_addr,
    input wire [`RRM_APB_DATA_W-1:0] tbl_wr_data,
    input wire [    `RRM_OPU_W-1:0] build_header,
    input wire [              4:0] build_count,
    input wire [`RRM_ROW_ADDR_W-1:0] build_row,
    input wire [`RRM_PLANE_W-1:0] build_plane_byte
);

  `include "rrm_defs.vh"

  localparam integer CREDITS = 3;
  localparam integer CREDIT_W = $clog2(CREDITS + 1) + 1;

  reg                  first_beat_reg;
  reg  [RRM_OPU_W-1:0] header_reg;
  reg  [ CREDIT_W-1:0] outstanding_reg;

  wire                 beat;
  wire                 accept;

  assign beat   = m_op_tvalid && m_op_tready;
  assign accept = opq_valid && opq_ready;

  // CHECKER STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      first_beat_reg  <= 1'b1;
      outstanding_reg <= {CREDIT_W{1'b0}};
    end else begin
      if (beat) begin
        first_beat_reg <= m_op_tlast;
        header_reg     <= m_op_tuser;
      end
      outstanding_reg <= outstanding_reg + {{(CREDIT_W - 1) {1'b0}}, accept} -
          {{(CREDIT_W - 1) {1'b0}}, op_sent_valid};
    end
  end

  // STREAM RULES
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_op_tvalid && !m_op_tready |=> m_op_tvalid);

  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_op_tvalid && !m_op_tready |=> $stable(
      m_op_tdata
  ) && $stable(
      m_op_tuser
  ) && $stable(
      m_op_tdest
  ) && $stable(
      m_op_tlast
  ));

  a_dest_is_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_op_tvalid |-> m_op_tdest == m_op_tuser[RRM_OPU_DIE_LSB+:RRM_CHAN_W]);

  // DESCRIPTOR SHAPE
  a_data_out_two_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_op_tvalid && first_beat_reg &&
      (m_op_tuser[RRM_OPU_TYPE_LSB+:RRM_OP_TYPE_W] == RRM_OP_DATA_OUT) |-> !m_op_tlast);

  a_at_most_two_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_op_tvalid && !first_beat_reg |-> m_op_tlast);

  a_header_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_op_tvalid && !first_beat_reg |-> m_op_tuser == header_reg);

  a_long_template_two_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_op_tvalid && first_beat_reg &&
      (m_op_tdata[RRM_OP_COUNT_LSB+:RRM_OP_COUNT_W] > RRM_OP_BEAT0_SLOTS) |-> !m_op_tlast);

  // OP SENT ONCE PER DESCRIPTOR
  a_sent_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) op_sent_valid == (beat && m_op_tlast));

  a_sent_die :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_sent_valid |-> op_sent_die == m_op_tuser[RRM_OPU_DIE_LSB+:RRM_DIE_W]);

  a_sent_has_op :
  assert property (@(posedge clk) disable iff (!rst_n) op_sent_valid |-> outstanding_reg != {CREDIT_W{1'b0}});

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_reg <= CREDITS);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_in_ready);

  // PLANE_READ AND RESTORE OF ONE PLANE
  // The checker keeps the PLANE_READ template length of both banks from the table writes and
  // takes the length an op must expand from its bank when the op is accepted, as the template
  // read does. A RESTORE without a job carries only its plane in its address.
  localparam integer LEN_W = RRM_OP_COUNT_W;
  localparam integer ROW_W = `RRM_ROW_ADDR_W;
  reg [LEN_W-1:0] plane_len_reg[0:1];
  reg [LEN_W-1:0] expect_len_reg;
  reg [RRM_OP_TYPE_W-1:0] expect_type_reg;
  reg [RRM_PLANE_W-1:0] expect_plane_reg;
  reg expect_none_reg;
  reg expect_known_reg;
  reg [1:0] plane_len_known_reg = 2'b00;  // table contents are undefined until written

  always @(posedge clk) begin
    if (tbl_wr_valid && (tbl_wr_addr == RRM_TBL_PLANE_TEMPLATE_LEN)) begin
      plane_len_reg[tbl_wr_bank] <= (tbl_wr_data > 32'd16) ? 5'd16 : tbl_wr_data[LEN_W-1:0];
      plane_len_known_reg[tbl_wr_bank] <= 1'b1;
    end
    if (accept) begin
      expect_len_reg   <= plane_len_reg[opq_bank];
      expect_type_reg  <= opq_type;
      expect_plane_reg <= opq_plane;
      expect_none_reg  <= (opq_ctx == RRM_CTX_NONE);
      expect_known_reg <= plane_len_known_reg[opq_bank];
    end
  end

  a_header_type_and_plane :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push |-> (build_header[RRM_OPU_TYPE_LSB+:RRM_OP_TYPE_W] == expect_type_reg) &&
                     (build_header[RRM_OPU_PLANE_LSB+:RRM_PLANE_W] == expect_plane_reg) &&
                     (build_header[RRM_OPU_W-1:RRM_OPU_PLANE_LSB+RRM_PLANE_W] == 0));

  a_plane_read_template :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push && expect_known_reg && (expect_type_reg == RRM_OP_PLANE_READ) |->
      build_count == expect_len_reg);

  a_restore_plane_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push && expect_none_reg |->
      (build_row == {expect_plane_reg, {(ROW_W - RRM_PLANE_W) {1'b0}}}) &&
      (build_plane_byte == expect_plane_reg));

  plane_read_sent :
  cover property (@(posedge clk) disable iff (!rst_n)
      beat && first_beat_reg && (m_op_tuser[RRM_OPU_TYPE_LSB+:RRM_OP_TYPE_W] == RRM_OP_PLANE_READ));

  plane_read_two_beats :
  cover property (@(posedge clk) disable iff (!rst_n)
      queue_push && (expect_type_reg == RRM_OP_PLANE_READ) && (build_count > RRM_OP_BEAT0_SLOTS));

  plane_restore_one_plane :
  cover property (@(posedge clk) disable iff (!rst_n)
      queue_push && expect_none_reg && (expect_type_reg == RRM_OP_RESTORE) &&
      (expect_plane_reg != 2'd0));

endmodule

bind rrm_cmd_build rrm_cmd_build_checker u_rrm_cmd_build_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .opq_valid     (opq_valid),
    .opq_ready     (opq_ready),
    .op_sent_valid (op_sent_valid),
    .op_sent_die   (op_sent_die),
    .m_op_tvalid   (m_op_tvalid),
    .m_op_tready   (m_op_tready),
    .m_op_tdata    (m_op_tdata),
    .m_op_tdest    (m_op_tdest),
    .m_op_tuser    (m_op_tuser),
    .m_op_tlast    (m_op_tlast),
    .queue_push    (build_valid_reg),
    .queue_in_ready(queue_in_ready),
    .opq_type      (opq_type),
    .opq_bank      (opq_bank),
    .opq_plane     (opq_plane),
    .opq_ctx       (opq_ctx),
    .tbl_wr_valid  (tbl_wr_valid),
    .tbl_wr_bank   (tbl_wr_bank),
    .tbl_wr_addr   (tbl_wr_addr),
    .tbl_wr_data   (tbl_wr_data),
    .build_header  (header),
    .build_count   (tpl_len),
    .build_row     (row_address),
    .build_plane_byte(plane)
);
