// Read-recovery and read-retry manager top level.
module rrm_top #(
    parameter integer DIE_COUNT = 128,
    parameter integer CTX_COUNT = 256,
    parameter integer CACHE_SETS = 1024,
    parameter integer CW_BITS = 36864,
    parameter integer SOFT_EN = 1,
    parameter integer XOR_EN = 1
) (
    input wire clk,
    input wire rst_n,

    // READ AND ABORT REQUESTS
    input  wire         s_req_tvalid,
    output wire         s_req_tready,
    input  wire [127:0] s_req_tdata,

    // COMPLETIONS
    output wire         m_cpl_tvalid,
    input  wire         m_cpl_tready,
    output wire [127:0] m_cpl_tdata,

    // OP DESCRIPTORS
    output wire         m_op_tvalid,
    input  wire         m_op_tready,
    output wire [127:0] m_op_tdata,
    output wire [  3:0] m_op_tdest,
    output wire [ 31:0] m_op_tuser,
    output wire         m_op_tlast,

    // OP STATUS
    input  wire         s_opst_tvalid,
    output wire         s_opst_tready,
    input  wire [127:0] s_opst_tdata,

    // SOFT-SENSE DATA
    input  wire         s_sense_tvalid,
    output wire         s_sense_tready,
    input  wire [255:0] s_sense_tdata,
    input  wire [ 15:0] s_sense_tuser,
    input  wire         s_sense_tlast,

    // LLRS TO THE SOFT DECODER
    output wire         m_llr_tvalid,
    input  wire         m_llr_tready,
    output wire [255:0] m_llr_tdata,
    output wire [ 95:0] m_llr_tuser,
    output wire         m_llr_tlast,

    // DECODER RESULTS
    input  wire        s_hdec_valid,
    output wire        s_hdec_ready,
    input  wire [63:0] s_hdec_data,
    input  wire        s_sdec_valid,
    output wire        s_sdec_ready,
    input  wire [63:0] s_sdec_data,

    // ERASE NOTIFY
    input  wire        s_erase_valid,
    output wire        s_erase_ready,
    input  wire [23:0] s_erase_data,

    // BUFFER MEMORY
    output wire [  3:0] m_axi_awid,
    output wire [ 47:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [255:0] m_axi_wdata,
    output wire [ 31:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    input  wire [  3:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    output wire [  3:0] m_axi_arid,
    output wire [ 47:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    input  wire [  3:0] m_axi_rid,
    input  wire [255:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,

    // REGISTERS
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [15:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire        s_apb_pready,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pslverr,

    // TIME BASE AND INTERRUPT
    output wire [15:0] usec_count,
    output wire        irq
);

`include "rrm_defs.vh"

endmodule
