// Reset of the synthesized top from unknown register and memory contents.
`timescale 1ns / 1ps
`include "rrm_widths.vh"

module rrm_gate_reset_tb;

  localparam integer RESET_CYCLES = 8;
  localparam integer CHECK_CYCLES = 256;
  localparam integer CONTROLS = 17;

  reg clk;
  reg rst_n;
  reg s_req_tvalid;
  wire s_req_tready;
  reg [`RRM_REQ_W-1:0] s_req_tdata;
  wire m_cpl_tvalid;
  reg m_cpl_tready;
  wire [`RRM_CPL_W-1:0] m_cpl_tdata;
  wire m_op_tvalid;
  reg m_op_tready;
  wire [`RRM_OP_W-1:0] m_op_tdata;
  wire [`RRM_CHAN_W-1:0] m_op_tdest;
  wire [`RRM_OPU_W-1:0] m_op_tuser;
  wire m_op_tlast;
  reg s_opst_tvalid;
  wire s_opst_tready;
  reg [`RRM_OPST_W-1:0] s_opst_tdata;
  reg s_sense_tvalid;
  wire s_sense_tready;
  reg [`RRM_SENSE_DATA_W-1:0] s_sense_tdata;
  reg [`RRM_SNS_USER_W-1:0] s_sense_tuser;
  reg s_sense_tlast;
  wire m_llr_tvalid;
  reg m_llr_tready;
  wire [`RRM_LLR_DATA_W-1:0] m_llr_tdata;
  wire [`RRM_LLR_USER_W-1:0] m_llr_tuser;
  wire m_llr_tlast;
  reg s_hdec_valid;
  wire s_hdec_ready;
  reg [`RRM_DEC_W-1:0] s_hdec_data;
  reg s_sdec_valid;
  wire s_sdec_ready;
  reg [`RRM_DEC_W-1:0] s_sdec_data;
  reg s_erase_valid;
  wire s_erase_ready;
  reg [`RRM_ERASE_W-1:0] s_erase_data;
  wire [`RRM_AXI_ID_W-1:0] m_axi_awid;
  wire [`RRM_AXI_ADDR_W-1:0] m_axi_awaddr;
  wire [`RRM_AXI_LEN_W-1:0] m_axi_awlen;
  wire [`RRM_AXI_SIZE_W-1:0] m_axi_awsize;
  wire [`RRM_AXI_BURST_W-1:0] m_axi_awburst;
  wire m_axi_awvalid;
  reg m_axi_awready;
  wire [`RRM_AXI_DATA_W-1:0] m_axi_wdata;
  wire [`RRM_AXI_STRB_W-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  reg m_axi_wready;
  reg [`RRM_AXI_ID_W-1:0] m_axi_bid;
  reg [`RRM_AXI_RESP_W-1:0] m_axi_bresp;
  reg m_axi_bvalid;
  wire m_axi_bready;
  wire [`RRM_AXI_ID_W-1:0] m_axi_arid;
  wire [`RRM_AXI_ADDR_W-1:0] m_axi_araddr;
  wire [`RRM_AXI_LEN_W-1:0] m_axi_arlen;
  wire [`RRM_AXI_SIZE_W-1:0] m_axi_arsize;
  wire [`RRM_AXI_BURST_W-1:0] m_axi_arburst;
  wire m_axi_arvalid;
  reg m_axi_arready;
  reg [`RRM_AXI_ID_W-1:0] m_axi_rid;
  reg [`RRM_AXI_DATA_W-1:0] m_axi_rdata;
  reg [`RRM_AXI_RESP_W-1:0] m_axi_rresp;
  reg m_axi_rlast;
  reg m_axi_rvalid;
  wire m_axi_rready;
  reg s_apb_psel;
  reg s_apb_penable;
  reg s_apb_pwrite;
  reg [`RRM_APB_ADDR_W-1:0] s_apb_paddr;
  reg [`RRM_APB_DATA_W-1:0] s_apb_pwdata;
  reg [`RRM_APB_STRB_W-1:0] s_apb_pstrb;
  reg [`RRM_APB_PROT_W-1:0] s_apb_pprot;
  wire s_apb_pready;
  wire [`RRM_APB_DATA_W-1:0] s_apb_prdata;
  wire s_apb_pslverr;
  wire [`RRM_USEC_PORT_W-1:0] usec_count;
  wire irq;

  wire [CONTROLS-1:0] controls;
  integer cycle;
  integer failures;
  integer known_from;
  integer index;

  rrm_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_req_tvalid(s_req_tvalid),
      .s_req_tready(s_req_tready),
      .s_req_tdata(s_req_tdata),
      .m_cpl_tvalid(m_cpl_tvalid),
      .m_cpl_tready(m_cpl_tready),
      .m_cpl_tdata(m_cpl_tdata),
      .m_op_tvalid(m_op_tvalid),
      .m_op_tready(m_op_tready),
      .m_op_tdata(m_op_tdata),
      .m_op_tdest(m_op_tdest),
      .m_op_tuser(m_op_tuser),
      .m_op_tlast(m_op_tlast),
      .s_opst_tvalid(s_opst_tvalid),
      .s_opst_tready(s_opst_tready),
      .s_opst_tdata(s_opst_tdata),
      .s_sense_tvalid(s_sense_tvalid),
      .s_sense_tready(s_sense_tready),
      .s_sense_tdata(s_sense_tdata),
      .s_sense_tuser(s_sense_tuser),
      .s_sense_tlast(s_sense_tlast),
      .m_llr_tvalid(m_llr_tvalid),
      .m_llr_tready(m_llr_tready),
      .m_llr_tdata(m_llr_tdata),
      .m_llr_tuser(m_llr_tuser),
      .m_llr_tlast(m_llr_tlast),
      .s_hdec_valid(s_hdec_valid),
      .s_hdec_ready(s_hdec_ready),
      .s_hdec_data(s_hdec_data),
      .s_sdec_valid(s_sdec_valid),
      .s_sdec_ready(s_sdec_ready),
      .s_sdec_data(s_sdec_data),
      .s_erase_valid(s_erase_valid),
      .s_erase_ready(s_erase_ready),
      .s_erase_data(s_erase_data),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_pready(s_apb_pready),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .usec_count(usec_count),
      .irq(irq)
  );

  // CONTROL OUTPUTS
  assign controls = {
    s_req_tready,
    m_cpl_tvalid,
    m_op_tvalid,
    s_opst_tready,
    s_sense_tready,
    m_llr_tvalid,
    s_hdec_ready,
    s_sdec_ready,
    s_erase_ready,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    s_apb_pready,
    s_apb_pslverr,
    irq
  };

  always #1.5625 clk = ~clk;

  task report_unknown;
    input integer at_cycle;
    begin
      if ($isunknown(s_req_tready)) $display("  cycle %0d: s_req_tready unknown", at_cycle);
      if ($isunknown(m_cpl_tvalid)) $display("  cycle %0d: m_cpl_tvalid unknown", at_cycle);
      if ($isunknown(m_op_tvalid)) $display("  cycle %0d: m_op_tvalid unknown", at_cycle);
      if ($isunknown(s_opst_tready)) $display("  cycle %0d: s_opst_tready unknown", at_cycle);
      if ($isunknown(s_sense_tready)) $display("  cycle %0d: s_sense_tready unknown", at_cycle);
      if ($isunknown(m_llr_tvalid)) $display("  cycle %0d: m_llr_tvalid unknown", at_cycle);
      if ($isunknown(s_hdec_ready)) $display("  cycle %0d: s_hdec_ready unknown", at_cycle);
      if ($isunknown(s_sdec_ready)) $display("  cycle %0d: s_sdec_ready unknown", at_cycle);
      if ($isunknown(s_erase_ready)) $display("  cycle %0d: s_erase_ready unknown", at_cycle);
      if ($isunknown(m_axi_awvalid)) $display("  cycle %0d: m_axi_awvalid unknown", at_cycle);
      if ($isunknown(m_axi_wvalid)) $display("  cycle %0d: m_axi_wvalid unknown", at_cycle);
      if ($isunknown(m_axi_bready)) $display("  cycle %0d: m_axi_bready unknown", at_cycle);
      if ($isunknown(m_axi_arvalid)) $display("  cycle %0d: m_axi_arvalid unknown", at_cycle);
      if ($isunknown(m_axi_rready)) $display("  cycle %0d: m_axi_rready unknown", at_cycle);
      if ($isunknown(s_apb_pready)) $display("  cycle %0d: s_apb_pready unknown", at_cycle);
      if ($isunknown(s_apb_pslverr)) $display("  cycle %0d: s_apb_pslverr unknown", at_cycle);
      if ($isunknown(irq)) $display("  cycle %0d: irq unknown", at_cycle);
    end
  endtask

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    m_cpl_tready = 1'b1;
    m_op_tready = 1'b1;
    m_llr_tready = 1'b1;
    m_axi_awready = 1'b1;
    m_axi_wready = 1'b1;
    m_axi_arready = 1'b1;
    s_req_tvalid = 0;
    s_req_tdata = 0;
    s_opst_tvalid = 0;
    s_opst_tdata = 0;
    s_sense_tvalid = 0;
    s_sense_tdata = 0;
    s_sense_tuser = 0;
    s_sense_tlast = 0;
    s_hdec_valid = 0;
    s_hdec_data = 0;
    s_sdec_valid = 0;
    s_sdec_data = 0;
    s_erase_valid = 0;
    s_erase_data = 0;
    m_axi_bid = 0;
    m_axi_bresp = 0;
    m_axi_bvalid = 0;
    m_axi_rid = 0;
    m_axi_rdata = 0;
    m_axi_rresp = 0;
    m_axi_rlast = 0;
    m_axi_rvalid = 0;
    s_apb_psel = 0;
    s_apb_penable = 0;
    s_apb_pwrite = 0;
    s_apb_paddr = 0;
    s_apb_pwdata = 0;
    s_apb_pstrb = 0;
    s_apb_pprot = 0;
    failures = 0;
    known_from = -1;

    // RESET
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (!$isunknown(controls) && known_from < 0) known_from = cycle;
    end
    if ($isunknown(controls)) begin
      $display("controls unknown at the end of reset");
      report_unknown(RESET_CYCLES);
      failures = failures + 1;
    end

    // AFTER RESET
    rst_n = 1'b1;
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if ($isunknown(controls)) begin
        $display("controls unknown %0d cycles after reset", cycle + 1);
        report_unknown(RESET_CYCLES + cycle + 1);
        failures = failures + 1;
      end
    end

    if (failures == 0) begin
      $display("PASS %0d control outputs known from reset cycle %0d and for %0d cycles after reset",
               CONTROLS, known_from + 1, CHECK_CYCLES);
    end else begin
      $error("FAIL control outputs unknown in %0d checks", failures);
    end
    $finish;
  end

endmodule
