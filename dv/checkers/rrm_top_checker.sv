// Port protocol checks for the read-recovery manager top level.
`include "rrm_widths.vh"

module rrm_top_checker (
    input wire clk,
    input wire rst_n,

    input wire         s_req_tvalid,
    input wire         s_req_tready,
    input wire [`RRM_REQ_W-1:0] s_req_tdata,

    input wire         m_cpl_tvalid,
    input wire         m_cpl_tready,
    input wire [`RRM_CPL_W-1:0] m_cpl_tdata,

    input wire         m_op_tvalid,
    input wire         m_op_tready,
    input wire [`RRM_OP_W-1:0] m_op_tdata,
    input wire [`RRM_CHAN_W-1:0] m_op_tdest,
    input wire [`RRM_OPU_W-1:0] m_op_tuser,
    input wire         m_op_tlast,

    input wire         s_opst_tvalid,
    input wire         s_opst_tready,
    input wire [`RRM_OPST_W-1:0] s_opst_tdata,

    input wire         s_sense_tvalid,
    input wire         s_sense_tready,
    input wire [`RRM_SENSE_DATA_W-1:0] s_sense_tdata,
    input wire [`RRM_SNS_USER_W-1:0] s_sense_tuser,
    input wire         s_sense_tlast,

    input wire         m_llr_tvalid,
    input wire         m_llr_tready,
    input wire [`RRM_LLR_DATA_W-1:0] m_llr_tdata,
    input wire [`RRM_LLR_USER_W-1:0] m_llr_tuser,
    input wire         m_llr_tlast,

    input wire        s_hdec_valid,
    input wire        s_hdec_ready,
    input wire [`RRM_DEC_W-1:0] s_hdec_data,
    input wire        s_sdec_valid,
    input wire        s_sdec_ready,
    input wire [`RRM_DEC_W-1:0] s_sdec_data,

    input wire        s_erase_valid,
    input wire        s_erase_ready,
    input wire [`RRM_ERASE_W-1:0] s_erase_data,

    input wire [`RRM_AXI_ID_W-1:0] m_axi_awid,
    input wire [`RRM_AXI_ADDR_W-1:0] m_axi_awaddr,
    input wire [`RRM_AXI_LEN_W-1:0] m_axi_awlen,
    input wire [`RRM_AXI_SIZE_W-1:0] m_axi_awsize,
    input wire [`RRM_AXI_BURST_W-1:0] m_axi_awburst,
    input wire         m_axi_awvalid,
    input wire         m_axi_awready,
    input wire [`RRM_AXI_DATA_W-1:0] m_axi_wdata,
    input wire [`RRM_AXI_STRB_W-1:0] m_axi_wstrb,
    input wire         m_axi_wlast,
    input wire         m_axi_wvalid,
    input wire         m_axi_wready,
    input wire [`RRM_AXI_ID_W-1:0] m_axi_bid,
    input wire [`RRM_AXI_RESP_W-1:0] m_axi_bresp,
    input wire         m_axi_bvalid,
    input wire         m_axi_bready,
    input wire [`RRM_AXI_ID_W-1:0] m_axi_arid,
    input wire [`RRM_AXI_ADDR_W-1:0] m_axi_araddr,
    input wire [`RRM_AXI_LEN_W-1:0] m_axi_arlen,
    input wire [`RRM_AXI_SIZE_W-1:0] m_axi_arsize,
    input wire [`RRM_AXI_BURST_W-1:0] m_axi_arburst,
    input wire         m_axi_arvalid,
    input wire         m_axi_arready,
    input wire [`RRM_AXI_ID_W-1:0] m_axi_rid,
    input wire [`RRM_AXI_DATA_W-1:0] m_axi_rdata,
    input wire [`RRM_AXI_RESP_W-1:0] m_axi_rresp,
    input wire         m_axi_rlast,
    input wire         m_axi_rvalid,
    input wire         m_axi_rready,

    input wire        s_apb_psel,
    input wire        s_apb_penable,
    input wire        s_apb_pwrite,
    input wire [`RRM_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [`RRM_APB_DATA_W-1:0] s_apb_pwdata,
    input wire [`RRM_APB_STRB_W-1:0] s_apb_pstrb,
    input wire [`RRM_APB_PROT_W-1:0] s_apb_pprot,
    input wire        s_apb_pready,
    input wire [`RRM_APB_DATA_W-1:0] s_apb_prdata,
    input wire        s_apb_pslverr,

    input wire irq
);

  // Checker state starts known, so the checks do not fire before the first reset
  reg seen_reset_reg;
  reg in_reset_reg;
  initial begin
    seen_reset_reg = 1'b0;
    in_reset_reg   = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reset_reg <= 1'b1;
    end
  end
  wire out_of_reset = rst_n && seen_reset_reg;

  // The first reset cycle is exempt, because a synchronously reset ready can still
  // show its value from before the reset edge.
  always @(posedge clk) begin
    in_reset_reg <= !rst_n;
  end
  wire reset_held = !rst_n && in_reset_reg;

  // AXI4-STREAM OUTPUTS
  a_cpl_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cpl_tvalid && !m_cpl_tready |=> m_cpl_tvalid && $stable(m_cpl_tdata));

  a_op_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_op_tvalid && !m_op_tready |=> m_op_tvalid && $stable(m_op_tdata)
      && $stable(m_op_tdest) && $stable(m_op_tuser) && $stable(m_op_tlast));

  a_llr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_llr_tvalid && !m_llr_tready |=> m_llr_tvalid && $stable(m_llr_tdata)
      && $stable(m_llr_tuser) && $stable(m_llr_tlast));

  // AXI4-STREAM AND VALID/READY INPUTS
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_req_tvalid && !s_req_tready |=> s_req_tvalid && $stable(s_req_tdata));

  a_opst_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_opst_tvalid && !s_opst_tready |=> s_opst_tvalid && $stable(s_opst_tdata));

  a_sense_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_sense_tvalid && !s_sense_tready |=> s_sense_tvalid && $stable(s_sense_tdata)
      && $stable(s_sense_tuser) && $stable(s_sense_tlast));

  a_hdec_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_hdec_valid && !s_hdec_ready |=> s_hdec_valid && $stable(s_hdec_data));

  a_sdec_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_sdec_valid && !s_sdec_ready |=> s_sdec_valid && $stable(s_sdec_data));

  a_erase_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_erase_valid && !s_erase_ready |=> s_erase_valid && $stable(s_erase_data));

  // Every channel has a descriptor buffer per die, so the status port never refuses
  a_opst_ready :
  assert property (@(posedge clk) out_of_reset |-> s_opst_tready);

  // NOTHING MOVES DURING RESET
  // Every ready is low from the first cycle of reset, because a transfer taken at
  // the reset edge would be lost by the logic being reset.
  a_reset_first_cycle_ready :
  assert property (@(posedge clk) !rst_n |->
      !s_req_tready && !s_opst_tready && !s_sense_tready && !s_hdec_ready
      && !s_sdec_ready && !s_erase_ready && !s_apb_pready && !m_axi_bready && !m_axi_rready);

  a_reset_inputs :
  assert property (@(posedge clk) reset_held |->
      !s_req_tready && !s_opst_tready && !s_sense_tready && !s_hdec_ready
      && !s_sdec_ready && !s_erase_ready && !s_apb_pready);

  a_reset_outputs :
  assert property (@(posedge clk) reset_held |->
      !m_cpl_tvalid && !m_op_tvalid && !m_llr_tvalid && !m_axi_awvalid
      && !m_axi_wvalid && !m_axi_arvalid);

  // OUTPUTS KNOWN
  a_irq_known :
  assert property (@(posedge clk) out_of_reset |-> !$isunknown(irq));

  a_valid_known :
  assert property (@(posedge clk) out_of_reset |->
      !$isunknown({m_cpl_tvalid, m_op_tvalid, m_llr_tvalid, m_axi_awvalid, m_axi_wvalid,
                   m_axi_arvalid, m_axi_bready, m_axi_rready, s_req_tready, s_opst_tready,
                   s_sense_tready, s_hdec_ready, s_sdec_ready, s_erase_ready}));

  // APB4
  a_apb_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_penable |-> s_apb_psel);

  a_apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);

  a_apb_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && s_apb_penable && !s_apb_pready |=> s_apb_psel && s_apb_penable
      && $stable(s_apb_paddr) && $stable(s_apb_pwrite) && $stable(s_apb_pwdata)
      && $stable(s_apb_pstrb) && $stable(s_apb_pprot));

  a_apb_setup_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !s_apb_penable |=> $stable(s_apb_paddr) && $stable(s_apb_pwrite)
      && $stable(s_apb_pwdata) && $stable(s_apb_pstrb) && $stable(s_apb_pprot));

  a_apb_access_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && s_apb_penable && s_apb_pready |=> !s_apb_penable);

  a_apb_response_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && s_apb_penable |-> !$isunknown(s_apb_pready));

  a_apb_read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && s_apb_penable && s_apb_pready && !s_apb_pwrite
      |-> !$isunknown({s_apb_prdata, s_apb_pslverr}));

  // AXI4 MASTER
  a_axi_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awid)
      && $stable(m_axi_awaddr) && $stable(m_axi_awlen) && $stable(m_axi_awsize)
      && $stable(m_axi_awburst));

  a_axi_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wdata)
      && $stable(m_axi_wstrb) && $stable(m_axi_wlast));

  a_axi_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(m_axi_arid)
      && $stable(m_axi_araddr) && $stable(m_axi_arlen) && $stable(m_axi_arsize)
      && $stable(m_axi_arburst));

  a_axi_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(m_axi_bid)
      && $stable(m_axi_bresp));

  a_axi_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid && $stable(m_axi_rid)
      && $stable(m_axi_rdata) && $stable(m_axi_rresp) && $stable(m_axi_rlast));

  // Bursts are incrementing, full width, and never cross 4 KiB
  wire [13:0] aw_end = {2'd0, m_axi_awaddr[11:0]} + ({6'd0, m_axi_awlen} + 14'd1) * 14'd32;
  wire [13:0] ar_end = {2'd0, m_axi_araddr[11:0]} + ({6'd0, m_axi_arlen} + 14'd1) * 14'd32;

  a_axi_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awburst == 2'b01 && m_axi_awsize == 3'd5 && aw_end <= 14'h1000);

  a_axi_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arburst == 2'b01 && m_axi_arsize == 3'd5 && ar_end <= 14'h1000);

endmodule

bind rrm_top rrm_top_checker u_rrm_top_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_req_tvalid  (s_req_tvalid),
    .s_req_tready  (s_req_tready),
    .s_req_tdata   (s_req_tdata),
    .m_cpl_tvalid  (m_cpl_tvalid),
    .m_cpl_tready  (m_cpl_tready),
    .m_cpl_tdata   (m_cpl_tdata),
    .m_op_tvalid   (m_op_tvalid),
    .m_op_tready   (m_op_tready),
    .m_op_tdata    (m_op_tdata),
    .m_op_tdest    (m_op_tdest),
    .m_op_tuser    (m_op_tuser),
    .m_op_tlast    (m_op_tlast),
    .s_opst_tvalid (s_opst_tvalid),
    .s_opst_tready (s_opst_tready),
    .s_opst_tdata  (s_opst_tdata),
    .s_sense_tvalid(s_sense_tvalid),
    .s_sense_tready(s_sense_tready),
    .s_sense_tdata (s_sense_tdata),
    .s_sense_tuser (s_sense_tuser),
    .s_sense_tlast (s_sense_tlast),
    .m_llr_tvalid  (m_llr_tvalid),
    .m_llr_tready  (m_llr_tready),
    .m_llr_tdata   (m_llr_tdata),
    .m_llr_tuser   (m_llr_tuser),
    .m_llr_tlast   (m_llr_tlast),
    .s_hdec_valid  (s_hdec_valid),
    .s_hdec_ready  (s_hdec_ready),
    .s_hdec_data   (s_hdec_data),
    .s_sdec_valid  (s_sdec_valid),
    .s_sdec_ready  (s_sdec_ready),
    .s_sdec_data   (s_sdec_data),
    .s_erase_valid (s_erase_valid),
    .s_erase_ready (s_erase_ready),
    .s_erase_data  (s_erase_data),
    .m_axi_awid    (m_axi_awid),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_awsize  (m_axi_awsize),
    .m_axi_awburst (m_axi_awburst),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wstrb   (m_axi_wstrb),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_bid     (m_axi_bid),
    .m_axi_bresp   (m_axi_bresp),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_arid    (m_axi_arid),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_arsize  (m_axi_arsize),
    .m_axi_arburst (m_axi_arburst),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_rid     (m_axi_rid),
    .m_axi_rdata   (m_axi_rdata),
    .m_axi_rresp   (m_axi_rresp),
    .m_axi_rlast   (m_axi_rlast),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready),
    .s_apb_psel    (s_apb_psel),
    .s_apb_penable (s_apb_penable),
    .s_apb_pwrite  (s_apb_pwrite),
    .s_apb_paddr   (s_apb_paddr),
    .s_apb_pwdata  (s_apb_pwdata),
    .s_apb_pstrb   (s_apb_pstrb),
    .s_apb_pprot   (s_apb_pprot),
    .s_apb_pready  (s_apb_pready),
    .s_apb_prdata  (s_apb_prdata),
    .s_apb_pslverr (s_apb_pslverr),
    .irq           (irq)
);
