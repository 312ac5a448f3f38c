// Stream rules on m_op and op accounting for every rrm_cmd_build instance.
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
    input wire                   queue_in_ready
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
    .queue_in_ready(queue_in_ready)
);
