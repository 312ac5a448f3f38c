// AXI4 master shared by the refinement read-back (client 0) and XOR recovery (client 1).
`include "rrm_widths.vh"

module rrm_axi (
    input wire clk,
    input wire rst_n,

    // CLIENT 0 READ
    input  wire                       axc0_arvalid,
    output wire                       axc0_arready,
    input  wire [`RRM_AXI_ADDR_W-1:0] axc0_araddr,
    input  wire [ `RRM_AXI_LEN_W-1:0] axc0_arlen,
    output wire                       axc0_rvalid,
    input  wire                       axc0_rready,
    output wire [`RRM_AXI_DATA_W-1:0] axc0_rdata,
    output wire [`RRM_AXI_RESP_W-1:0] axc0_rresp,
    output wire                       axc0_rlast,

    // CLIENT 0 WRITE
    input  wire                       axc0_awvalid,
    output wire                       axc0_awready,
    input  wire [`RRM_AXI_ADDR_W-1:0] axc0_awaddr,
    input  wire [ `RRM_AXI_LEN_W-1:0] axc0_awlen,
    input  wire                       axc0_wvalid,
    output wire                       axc0_wready,
    input  wire [`RRM_AXI_DATA_W-1:0] axc0_wdata,
    input  wire                       axc0_wlast,
    output wire                       axc0_bvalid,
    input  wire                       axc0_bready,
    output wire [`RRM_AXI_RESP_W-1:0] axc0_bresp,

    // CLIENT 1 READ
    input  wire                       axc1_arvalid,
    output wire                       axc1_arready,
    input  wire [`RRM_AXI_ADDR_W-1:0] axc1_araddr,
    input  wire [ `RRM_AXI_LEN_W-1:0] axc1_arlen,
    output wire                       axc1_rvalid,
    input  wire                       axc1_rready,
    output wire [`RRM_AXI_DATA_W-1:0] axc1_rdata,
    output wire [`RRM_AXI_RESP_W-1:0] axc1_rresp,
    output wire                       axc1_rlast,

    // CLIENT 1 WRITE
    input  wire                       axc1_awvalid,
    output wire                       axc1_awready,
    input  wire [`RRM_AXI_ADDR_W-1:0] axc1_awaddr,
    input  wire [ `RRM_AXI_LEN_W-1:0] axc1_awlen,
    input  wire                       axc1_wvalid,
    output wire                       axc1_wready,
    input  wire [`RRM_AXI_DATA_W-1:0] axc1_wdata,
    input  wire                       axc1_wlast,
    output wire                       axc1_bvalid,
    input  wire                       axc1_bready,
    output wire [`RRM_AXI_RESP_W-1:0] axc1_bresp,

    // AXI4 MASTER
    output wire [   `RRM_AXI_ID_W-1:0] m_axi_awid,
    output wire [ `RRM_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [  `RRM_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [ `RRM_AXI_SIZE_W-1:0] m_axi_awsize,
    output wire [`RRM_AXI_BURST_W-1:0] m_axi_awburst,
    output wire                        m_axi_awvalid,
    input  wire                        m_axi_awready,
    output wire [ `RRM_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [ `RRM_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                        m_axi_wlast,
    output wire                        m_axi_wvalid,
    input  wire                        m_axi_wready,
    input  wire [   `RRM_AXI_ID_W-1:0] m_axi_bid,
    input  wire [ `RRM_AXI_RESP_W-1:0] m_axi_bresp,
    input  wire                        m_axi_bvalid,
    output wire                        m_axi_bready,
    output wire [   `RRM_AXI_ID_W-1:0] m_axi_arid,
    output wire [ `RRM_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [  `RRM_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [ `RRM_AXI_SIZE_W-1:0] m_axi_arsize,
    output wire [`RRM_AXI_BURST_W-1:0] m_axi_arburst,
    output wire                        m_axi_arvalid,
    input  wire                        m_axi_arready,
    input  wire [   `RRM_AXI_ID_W-1:0] m_axi_rid,
    input  wire [ `RRM_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [ `RRM_AXI_RESP_W-1:0] m_axi_rresp,
    input  wire                        m_axi_rlast,
    input  wire                        m_axi_rvalid,
    output wire                        m_axi_rready
);

  `include "rrm_defs.vh"

  localparam integer LEN_W = `RRM_AXI_LEN_W;
  localparam integer STRB_W = `RRM_AXI_STRB_W;
  localparam integer CLIENT_BIT = RRM_AXI_ID_W - 1;
  localparam integer ADDR_REQ_W = RRM_AXI_ID_W + RRM_AXI_ADDR_W + LEN_W;
  localparam integer RESP_W = `RRM_AXI_RESP_W;
  localparam integer R_W = RRM_AXI_ID_W + RRM_AXI_DATA_W + RESP_W + 1;
  localparam integer W_W = RRM_AXI_DATA_W + 1;
  localparam integer B_W = RRM_AXI_ID_W + RESP_W;
  localparam integer ORDER_DEPTH = 4;
  localparam integer ORDER_LEVEL_W = $clog2(ORDER_DEPTH + 1);
  localparam [2:0] BEAT_SIZE = 3'd5;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [RRM_AXI_ID_W-1:0] ID_CLIENT0 = {RRM_AXI_ID_W{1'b0}};
  localparam [RRM_AXI_ID_W-1:0] ID_CLIENT1 = {1'b1, {(RRM_AXI_ID_W - 1) {1'b0}}};

  // READ ADDRESS ARBITRATION
  wire [           1:0] ar_request;
  wire [           1:0] ar_grant;
  wire                  ar_grant_valid;
  wire                  ar_in_ready;
  wire                  ar_take;
  wire [ADDR_REQ_W-1:0] ar_in_data;
  wire [ADDR_REQ_W-1:0] ar_out_data;

  assign ar_request = rst_n ? {axc1_arvalid, axc0_arvalid} : 2'b00;
  assign ar_take = rst_n && ar_grant_valid && ar_in_ready;
  assign axc0_arready = ar_take && ar_grant[0];
  assign axc1_arready = ar_take && ar_grant[1];
  assign ar_in_data = ar_grant[1] ? {ID_CLIENT1, axc1_araddr, axc1_arlen} :
                                    {ID_CLIENT0, axc0_araddr, axc0_arlen};

  rrm_rr_arb #(
      .N(2)
  ) u_ar_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ar_request),
      .advance    (ar_take),
      .grant      (ar_grant),
      .grant_valid(ar_grant_valid)
  );

  rrm_skid #(
      .WIDTH(ADDR_REQ_W)
  ) u_ar_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_take),
      .in_ready (ar_in_ready),
      .in_data  (ar_in_data),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data (ar_out_data)
  );

  assign m_axi_arid = ar_out_data[RRM_AXI_ADDR_W+LEN_W+:RRM_AXI_ID_W];
  assign m_axi_araddr = ar_out_data[LEN_W+:RRM_AXI_ADDR_W];
  assign m_axi_arlen = ar_out_data[0+:LEN_W];
  assign m_axi_arsize = BEAT_SIZE;
  assign m_axi_arburst = BURST_INCR;

  // READ DATA ROUTING
  wire           r_in_ready;
  wire           r_out_valid;
  wire           r_out_ready;
  wire [R_W-1:0] r_out_data;
  wire           r_client;

  assign m_axi_rready = rst_n && r_in_ready;

  rrm_skid #(
      .WIDTH(R_W)
  ) u_r_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_axi_rvalid && m_axi_rready),
      .in_ready (r_in_ready),
      .in_data  ({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}),
      .out_valid(r_out_valid),
      .out_ready(r_out_ready),
      .out_data (r_out_data)
  );

  assign r_client = r_out_data[RRM_AXI_DATA_W+RESP_W+1+CLIENT_BIT];
  assign r_out_ready = r_client ? axc1_rready : axc0_rready;
  assign axc0_rvalid = r_out_valid && !r_client;
  assign axc1_rvalid = r_out_valid && r_client;
  assign axc0_rdata = r_out_data[RESP_W+1+:RRM_AXI_DATA_W];
  assign axc1_rdata = r_out_data[RESP_W+1+:RRM_AXI_DATA_W];
  assign axc0_rresp = r_out_data[1+:RESP_W];
  assign axc1_rresp = r_out_data[1+:RESP_W];
  assign axc0_rlast = r_out_data[0];
  assign axc1_rlast = r_out_data[0];

  // WRITE ADDRESS ARBITRATION
  // Every granted AW pushes its client into the order queue, and the W mux
  // follows the head of that queue, so W beats leave in AW grant order.
  wire [              1:0] aw_request;
  wire [              1:0] aw_grant;
  wire                     aw_grant_valid;
  wire                     aw_in_ready;
  wire                     aw_take;
  wire [   ADDR_REQ_W-1:0] aw_in_data;
  wire [   ADDR_REQ_W-1:0] aw_out_data;
  wire                     order_in_ready;
  wire                     order_out_valid;
  wire                     order_out_ready;
  wire                     order_client;
  // verilator lint_off UNUSEDSIGNAL
  wire [ORDER_LEVEL_W-1:0] order_level;
  // verilator lint_on UNUSEDSIGNAL

  assign aw_request = rst_n ? {axc1_awvalid, axc0_awvalid} : 2'b00;
  assign aw_take = rst_n && aw_grant_valid && aw_in_ready && order_in_ready;
  assign axc0_awready = aw_take && aw_grant[0];
  assign axc1_awready = aw_take && aw_grant[1];
  assign aw_in_data = aw_grant[1] ? {ID_CLIENT1, axc1_awaddr, axc1_awlen} :
                                    {ID_CLIENT0, axc0_awaddr, axc0_awlen};

  rrm_rr_arb #(
      .N(2)
  ) u_aw_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (aw_request),
      .advance    (aw_take),
      .grant      (aw_grant),
      .grant_valid(aw_grant_valid)
  );

  rrm_skid #(
      .WIDTH(ADDR_REQ_W)
  ) u_aw_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_take),
      .in_ready (aw_in_ready),
      .in_data  (aw_in_data),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data (aw_out_data)
  );

  assign m_axi_awid = aw_out_data[RRM_AXI_ADDR_W+LEN_W+:RRM_AXI_ID_W];
  assign m_axi_awaddr = aw_out_data[LEN_W+:RRM_AXI_ADDR_W];
  assign m_axi_awlen = aw_out_data[0+:LEN_W];
  assign m_axi_awsize = BEAT_SIZE;
  assign m_axi_awburst = BURST_INCR;

  rrm_fifo #(
      .WIDTH(1),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_take),
      .in_ready (order_in_ready),
      .in_data  (aw_grant[1]),
      .out_valid(order_out_valid),
      .out_ready(order_out_ready),
      .out_data (order_client),
      .level    (order_level)
  );

  // WRITE DATA
  wire           w_in_valid;
  wire           w_in_ready;
  wire           w_take;
  wire [W_W-1:0] w_in_data;
  wire [W_W-1:0] w_out_data;

  assign w_in_valid = rst_n && order_out_valid && (order_client ? axc1_wvalid : axc0_wvalid);
  assign w_take = w_in_valid && w_in_ready;
  assign axc0_wready = w_take && !order_client;
  assign axc1_wready = w_take && order_client;
  assign w_in_data = order_client ? {axc1_wdata, axc1_wlast} : {axc0_wdata, axc0_wlast};
  assign order_out_ready = w_take && w_in_data[0];

  rrm_skid #(
      .WIDTH(W_W)
  ) u_w_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_take),
      .in_ready (w_in_ready),
      .in_data  (w_in_data),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data (w_out_data)
  );

  assign m_axi_wdata = w_out_data[1+:RRM_AXI_DATA_W];
  assign m_axi_wlast = w_out_data[0];
  assign m_axi_wstrb = {STRB_W{1'b1}};

  // WRITE RESPONSE ROUTING
  wire           b_in_ready;
  wire           b_out_valid;
  wire           b_out_ready;
  wire [B_W-1:0] b_out_data;
  wire           b_client;

  assign m_axi_bready = rst_n && b_in_ready;

  rrm_skid #(
      .WIDTH(B_W)
  ) u_b_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_axi_bvalid && m_axi_bready),
      .in_ready (b_in_ready),
      .in_data  ({m_axi_bid, m_axi_bresp}),
      .out_valid(b_out_valid),
      .out_ready(b_out_ready),
      .out_data (b_out_data)
  );

  assign b_client = b_out_data[RESP_W+CLIENT_BIT];
  assign b_out_ready = b_client ? axc1_bready : axc0_bready;
  assign axc0_bvalid = b_out_valid && !b_client;
  assign axc1_bvalid = b_out_valid && b_client;
  assign axc0_bresp = b_out_data[0+:RESP_W];
  assign axc1_bresp = b_out_data[0+:RESP_W];

endmodule
