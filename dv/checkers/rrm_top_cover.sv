// Cover points seen at the ports and job records of the read-recovery manager.
`include "rrm_widths.vh"

module rrm_top_cover (
    input wire clk,
    input wire rst_n,

    input wire                  m_cpl_tvalid,
    input wire                  m_cpl_tready,
    input wire [`RRM_CPL_W-1:0] m_cpl_tdata,

    input wire                  m_op_tvalid,
    input wire                  m_op_tready,
    input wire                  m_op_tlast,
    input wire [`RRM_OPU_W-1:0] m_op_tuser,

    input wire                    s_erase_valid,
    input wire                    s_erase_ready,
    input wire [`RRM_ERASE_W-1:0] s_erase_data,

    input wire [`RRM_CNT_COUNT-1:0] cnt_event,

    input wire                    lookup_valid,
    input wire [  `RRM_CTX_W-1:0] lookup_ctx,
    input wire [  `RRM_DIE_W-1:0] lookup_die,
    input wire [`RRM_BLOCK_W-1:0] lookup_block,
    input wire [ `RRM_ZONE_W-1:0] lookup_zone,
    input wire [   `RRM_PT_W-1:0] lookup_pt,

    input wire                         cmp_valid,
    input wire [       `RRM_CTX_W-1:0] cmp_ctx,
    input wire [`RRM_CPL_STATUS_W-1:0] cmp_status,
    input wire [`RRM_CPL_METHOD_W-1:0] cmp_method
);

  `include "rrm_defs.vh"

  localparam integer CTX_SLOTS = 1 << `RRM_CTX_W;

  // COMPLETION FIELDS
  wire                        cpl_fire;
  wire [RRM_CPL_STATUS_W-1:0] cpl_status;
  wire [RRM_CPL_METHOD_W-1:0] cpl_method;
  wire                        cpl_hit;
  wire [      RRM_STEP_W-1:0] cpl_step;
  wire                        cpl_ok;

  assign cpl_fire = m_cpl_tvalid && m_cpl_tready;
  assign cpl_status = m_cpl_tdata[RRM_CPL_STATUS_LSB+:RRM_CPL_STATUS_W];
  assign cpl_method = m_cpl_tdata[RRM_CPL_METHOD_LSB+:RRM_CPL_METHOD_W];
  assign cpl_hit = m_cpl_tdata[RRM_CPL_HIT_BIT];
  assign cpl_step = m_cpl_tdata[RRM_CPL_STEP_LSB+:RRM_STEP_W];
  assign cpl_ok = cpl_fire && (cpl_status == RRM_ST_OK);

  // JOB RECORDS
  // A job is in retry once a second READ of its context has been sent.
  reg                       live                [0:CTX_SLOTS-1];
  reg     [            1:0] reads               [0:CTX_SLOTS-1];
  reg     [  RRM_DIE_W-1:0] die                 [0:CTX_SLOTS-1];
  reg     [RRM_BLOCK_W-1:0] block               [0:CTX_SLOTS-1];
  reg     [ RRM_ZONE_W-1:0] zone                [0:CTX_SLOTS-1];
  reg     [   RRM_PT_W-1:0] page_type           [0:CTX_SLOTS-1];
  reg                       recovered           [0:CTX_SLOTS-1];
  longint                   started             [0:CTX_SLOTS-1];
  longint                   ended               [0:CTX_SLOTS-1];
  longint                   cycle;

  reg                       erase_in_retry;
  reg                       reset_in_retry_seen;
  reg                       four_types;

  wire                      op_read;
  wire    [  RRM_CTX_W-1:0] op_ctx;

  assign op_read = m_op_tvalid && m_op_tready && m_op_tlast &&
      (m_op_tuser[RRM_OPU_TYPE_LSB+:RRM_OP_TYPE_W] == RRM_OP_READ);
  assign op_ctx = m_op_tuser[RRM_OPU_CTX_LSB+:RRM_CTX_W];

  integer index;
  integer other;
  integer kind;
  longint last_start;
  longint first_end;
  reg found;
  reg all_found;

  initial begin
    cycle = 0;
    for (index = 0; index < CTX_SLOTS; index = index + 1) begin
      live[index]      = 1'b0;
      recovered[index] = 1'b0;
      reads[index]     = 2'd0;
      started[index]   = 0;
      ended[index]     = 0;
    end
  end

  always @(posedge clk) begin
    cycle               <= cycle + 1;
    erase_in_retry      <= 1'b0;
    reset_in_retry_seen <= 1'b0;
    four_types          <= 1'b0;
    if (!rst_n) begin
      for (index = 0; index < CTX_SLOTS; index = index + 1) begin
        if (live[index] && (reads[index] == 2'd2)) reset_in_retry_seen <= 1'b1;
        live[index] = 1'b0;
      end
    end else begin
      if (op_read && live[op_ctx] && (reads[op_ctx] != 2'd2)) begin
        reads[op_ctx] = reads[op_ctx] + 2'd1;
      end

      if (s_erase_valid && s_erase_ready) begin
        for (index = 0; index < CTX_SLOTS; index = index + 1) begin
          if (live[index] && (reads[index] == 2'd2) &&
              (die[index] == s_erase_data[RRM_ERASE_DIE_LSB+:RRM_DIE_W]) &&
              (block[index] == s_erase_data[RRM_ERASE_BLOCK_LSB+:RRM_BLOCK_W])) begin
            erase_in_retry <= 1'b1;
          end
        end
      end

      // Four page types of one zone recovered with lifetimes that overlap
      if (cmp_valid) begin
        live[cmp_ctx]      = 1'b0;
        recovered[cmp_ctx] = (cmp_status == RRM_ST_OK) && (cmp_method != RRM_METHOD_FIRST);
        ended[cmp_ctx]     = cycle;
        if (recovered[cmp_ctx]) begin
          all_found  = 1'b1;
          last_start = started[cmp_ctx];
          first_end  = cycle;
          for (kind = 0; kind < 4; kind = kind + 1) begin
            if (kind != page_type[cmp_ctx]) begin
              found = 1'b0;
              for (other = 0; other < CTX_SLOTS; other = other + 1) begin
                if (!found && recovered[other] && (page_type[other] == kind) &&
                    (die[other] == die[cmp_ctx]) && (block[other] == block[cmp_ctx]) &&
                    (zone[other] == zone[cmp_ctx]) && (ended[other] > started[cmp_ctx])) begin
                  found = 1'b1;
                  if (started[other] > last_start) last_start = started[other];
                  if (ended[other] < first_end) first_end = ended[other];
                end
              end
              all_found = all_found && found;
            end
          end
          if (all_found && (last_start < first_end)) four_types <= 1'b1;
        end
      end

      if (lookup_valid) begin
        live[lookup_ctx]      = 1'b1;
        recovered[lookup_ctx] = 1'b0;
        reads[lookup_ctx]     = 2'd0;
        die[lookup_ctx]       = lookup_die;
        block[lookup_ctx]     = lookup_block;
        zone[lookup_ctx]      = lookup_zone;
        page_type[lookup_ctx] = lookup_pt;
        started[lookup_ctx]   = cycle;
      end
    end
  end

  // LADDER OUTCOMES
  hit_first_read_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_ok && cpl_hit && (cpl_method == RRM_METHOD_FIRST));

  hit_worse_than_default :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_ok && cpl_hit && (cpl_method == RRM_METHOD_DEFAULT));

  miss_default_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_ok && !cpl_hit && (cpl_method == RRM_METHOD_FIRST));

  table_step_pass_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_ok && (cpl_method == RRM_METHOD_TABLE) && (cpl_step == 6'd1));

  table_step_pass_2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_ok && (cpl_method == RRM_METHOD_TABLE) && (cpl_step == 6'd2));

  table_step_pass_3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_ok && (cpl_method == RRM_METHOD_TABLE) && (cpl_step == 6'd3));

  table_step_pass_4 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_ok && (cpl_method == RRM_METHOD_TABLE) && (cpl_step == 6'd4));

  table_step_pass_5 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_ok && (cpl_method == RRM_METHOD_TABLE) && (cpl_step == 6'd5));

  table_step_pass_6 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_ok && (cpl_method == RRM_METHOD_TABLE) && (cpl_step == 6'd6));

  table_step_pass_7 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_ok && (cpl_method == RRM_METHOD_TABLE) && (cpl_step == 6'd7));

  table_step_pass_8 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_ok && (cpl_method == RRM_METHOD_TABLE) && (cpl_step == 6'd8));

  soft_pass :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_ok && (cpl_method == RRM_METHOD_SOFT));

  xor_pass :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_ok && (cpl_method == RRM_METHOD_XOR));

  uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_fire && (cpl_status == RRM_ST_UNCORRECTABLE));

  erased_page :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_fire && (cpl_status == RRM_ST_ERASED));

  interrupted_page :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && (cpl_status == RRM_ST_PROGRAM_INTERRUPTED));

  deadline :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_fire && (cpl_status == RRM_ST_DEADLINE));

  completion_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_cpl_tvalid && !m_cpl_tready);

  restore :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_op_tvalid && m_op_tready && (m_op_tuser[RRM_OPU_TYPE_LSB+:RRM_OP_TYPE_W] == RRM_OP_RESTORE));

  // EVENT COUNTS
  untrusted_pass :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_event[RRM_CNT_UNTRUSTED]);

  table_clamp :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_event[RRM_CNT_CLAMP]);

  op_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_event[RRM_CNT_OP_TIMEOUT]);

  corrupt_status :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_event[RRM_CNT_CORRUPT_STATUS]);

  late_decode :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_event[RRM_CNT_STALE_DECODE]);

  stale_sense :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_event[RRM_CNT_STALE_SENSE]);

  live_tag_reuse :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_event[RRM_CNT_DUP_TAG]);

  refresh_flag :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_event[RRM_CNT_REFRESH]);

  event_queue_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_event[RRM_CNT_EVENT_OVERFLOW]);

  // JOB RECORDS
  erase_during_retry :
  cover property (@(posedge clk) disable iff (!rst_n) erase_in_retry);

  four_page_types_one_zone :
  cover property (@(posedge clk) disable iff (!rst_n) four_types);

  // Sampled in the cycle after the reset was seen, which may still be in reset
  reset_in_retry :
  cover property (@(posedge clk) reset_in_retry_seen);

endmodule

bind rrm_top rrm_top_cover u_rrm_top_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_cpl_tvalid (m_cpl_tvalid),
    .m_cpl_tready (m_cpl_tready),
    .m_cpl_tdata  (m_cpl_tdata),
    .m_op_tvalid  (m_op_tvalid),
    .m_op_tready  (m_op_tready),
    .m_op_tlast   (m_op_tlast),
    .m_op_tuser   (m_op_tuser),
    .s_erase_valid(s_erase_valid),
    .s_erase_ready(s_erase_ready),
    .s_erase_data (s_erase_data),
    .cnt_event    (cnt_event),
    .lookup_valid (lookup_valid),
    .lookup_ctx   (lookup_ctx),
    .lookup_die   (lookup_die),
    .lookup_block (lookup_block),
    .lookup_zone  (lookup_zone),
    .lookup_pt    (lookup_pt),
    .cmp_valid    (cmp_valid),
    .cmp_ctx      (cmp_ctx),
    .cmp_status   (cmp_status),
    .cmp_method   (cmp_method)
);
