// AXI client of XOR recovery: merges the engines' bursts and returns R and B in issue order.
`include "rrm_widths.vh"

module rrm_xor_bus #(
    parameter integer ENGINES = 2
) (
    input wire clk,
    input wire rst_n,

    // ENGINE READS
    input  wire [                ENGINES-1:0] eng_ar_valid,
    output wire [                ENGINES-1:0] eng_ar_ready,
    input  wire [`RRM_AXI_ADDR_W*ENGINES-1:0] eng_ar_addr,
    input  wire [ `RRM_AXI_LEN_W*ENGINES-1:0] eng_ar_len,
    output wire [                ENGINES-1:0] eng_r_valid,
    output wire [        `RRM_AXI_DATA_W-1:0] r_beat_data,
    output wire [        `RRM_AXI_RESP_W-1:0] r_beat_resp,
    output wire                               r_beat_last,

    // ENGINE WRITES
    input  wire [                ENGINES-1:0] eng_aw_valid,
    output wire [                ENGINES-1:0] eng_aw_ready,
    input  wire [`RRM_AXI_ADDR_W*ENGINES-1:0] eng_aw_addr,
    input  wire [ `RRM_AXI_LEN_W*ENGINES-1:0] eng_aw_len,
    input  wire [                ENGINES-1:0] eng_w_valid,
    output wire [                ENGINES-1:0] eng_w_ready,
    input  wire [`RRM_AXI_DATA_W*ENGINES-1:0] eng_w_data,
    input  wire [                ENGINES-1:0] eng_w_last,
    output wire [                ENGINES-1:0] eng_b_valid,
    output wire [        `RRM_AXI_RESP_W-1:0] b_beat_resp,

    // AXI CLIENT 1
    output wire                       axc1_arvalid,
    input  wire                       axc1_arready,
    output wire [`RRM_AXI_ADDR_W-1:0] axc1_araddr,
    output wire [ `RRM_AXI_LEN_W-1:0] axc1_arlen,
    input  wire                       axc1_rvalid,
    output wire                       axc1_rready,
    input  wire [`RRM_AXI_DATA_W-1:0] axc1_rdata,
    input  wire [`RRM_AXI_RESP_W-1:0] axc1_rresp,
    input  wire                       axc1_rlast,
    output wire                       axc1_awvalid,
    input  wire                       axc1_awready,
    output wire [`RRM_AXI_ADDR_W-1:0] axc1_awaddr,
    output wire [ `RRM_AXI_LEN_W-1:0] axc1_awlen,
    output wire                       axc1_wvalid,
    input  wire                       axc1_wready,
    output wire [`RRM_AXI_DATA_W-1:0] axc1_wdata,
    output wire                       axc1_wlast,
    input  wire                       axc1_bvalid,
    output wire                       axc1_bready,
    input  wire [`RRM_AXI_RESP_W-1:0] axc1_bresp
);

  `include "rrm_defs.vh"

  localparam integer ADDR_W = RRM_AXI_ADDR_W;
  localparam integer DATA_W = RRM_AXI_DATA_W;
  localparam integer LEN_W = `RRM_AXI_LEN_W;
  localparam integer REQ_W = ADDR_W + LEN_W;
  localparam integer ENGINE_W = (ENGINES > 1) ? $clog2(ENGINES) : 1;
  localparam integer R_ORDER_DEPTH = 16;
  localparam integer W_ORDER_DEPTH = 4;
  localparam integer B_ORDER_DEPTH = 32;

  // Every XOR burst carries the same ID, so R and B return in issue order and
  // a queue of engine numbers per channel routes them.

  // The order queues have room for every burst an engine can have in flight,
  // so their levels are read only by the bound checker.
  // verilator lint_off UNUSEDSIGNAL
  wire [         4:0] r_order_level;
  wire [         2:0] w_order_level;
  wire [         5:0] b_order_level;
  // verilator lint_on UNUSEDSIGNAL

  // READ ADDRESS
  wire [ ENGINES-1:0] ar_grant;
  wire                ar_any;
  wire                ar_room;
  wire                r_order_room;
  wire                ar_take;
  wire [ENGINE_W-1:0] ar_engine;

  assign ar_take = rst_n && ar_any && ar_room && r_order_room;
  assign eng_ar_ready = ar_take ? ar_grant : {ENGINES{1'b0}};
  assign ar_engine = ar_grant[1];

  rrm_rr_arb #(
      .N(ENGINES)
  ) u_ar_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (eng_ar_valid),
      .advance    (ar_take),
      .grant      (ar_grant),
      .grant_valid(ar_any)
  );

  wire [REQ_W-1:0] ar_out;

  rrm_skid #(
      .WIDTH(REQ_W)
  ) u_ar_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_take),
      .in_ready (ar_room),
      .in_data  ({eng_ar_addr[ar_engine*ADDR_W+:ADDR_W], eng_ar_len[ar_engine*LEN_W+:LEN_W]}),
      .out_valid(axc1_arvalid),
      .out_ready(axc1_arready),
      .out_data (ar_out)
  );

  assign axc1_araddr = ar_out[LEN_W+:ADDR_W];
  assign axc1_arlen  = ar_out[0+:LEN_W];

  // READ DATA
  reg                 r_valid_reg;
  reg  [  DATA_W-1:0] r_data_reg;
  reg  [         1:0] r_resp_reg;
  reg                 r_last_reg;
  wire                r_order_valid;
  wire [ENGINE_W-1:0] r_order_engine;
  wire                r_order_pop;

  assign axc1_rready = rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
    end else begin
      r_valid_reg <= axc1_rvalid;
    end
  end

  always @(posedge clk) begin
    if (axc1_rvalid) begin
      r_data_reg <= axc1_rdata;
      r_resp_reg <= axc1_rresp;
      r_last_reg <= axc1_rlast;
    end
  end

  assign r_order_pop = r_valid_reg && r_last_reg && r_order_valid;

  rrm_fifo #(
      .WIDTH(ENGINE_W),
      .DEPTH(R_ORDER_DEPTH)
  ) u_r_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_take),
      .in_ready (r_order_room),
      .in_data  (ar_engine),
      .out_valid(r_order_valid),
      .out_ready(r_order_pop),
      .out_data (r_order_engine),
      .level    (r_order_level)
  );

  wire r_beat_valid;
  assign r_beat_valid = r_valid_reg && r_order_valid;
  assign r_beat_data = r_data_reg;
  assign r_beat_resp = r_resp_reg;
  assign r_beat_last = r_last_reg;
  assign eng_r_valid  = r_beat_valid ? ({{(ENGINES - 1) {1'b0}}, 1'b1} << r_order_engine) : {ENGINES{1'b0}};

  // WRITE ADDRESS
  wire [ ENGINES-1:0] aw_grant;
  wire                aw_any;
  wire                aw_room;
  wire                w_order_room;
  wire                b_order_room;
  wire                aw_take;
  wire [ENGINE_W-1:0] aw_engine;

  assign aw_take = rst_n && aw_any && aw_room && w_order_room && b_order_room;
  assign eng_aw_ready = aw_take ? aw_grant : {ENGINES{1'b0}};
  assign aw_engine = aw_grant[1];

  rrm_rr_arb #(
      .N(ENGINES)
  ) u_aw_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (eng_aw_valid),
      .advance    (aw_take),
      .grant      (aw_grant),
      .grant_valid(aw_any)
  );

  wire [REQ_W-1:0] aw_out;

  rrm_skid #(
      .WIDTH(REQ_W)
  ) u_aw_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_take),
      .in_ready (aw_room),
      .in_data  ({eng_aw_addr[aw_engine*ADDR_W+:ADDR_W], eng_aw_len[aw_engine*LEN_W+:LEN_W]}),
      .out_valid(axc1_awvalid),
      .out_ready(axc1_awready),
      .out_data (aw_out)
  );

  assign axc1_awaddr = aw_out[LEN_W+:ADDR_W];
  assign axc1_awlen  = aw_out[0+:LEN_W];

  // WRITE DATA
  wire                w_order_valid;
  wire [ENGINE_W-1:0] w_order_engine;
  wire                w_room;
  wire                w_take;
  wire                w_beat_last;

  assign w_take = rst_n && w_order_valid && w_room && eng_w_valid[w_order_engine];
  assign eng_w_ready = w_take ? ({{(ENGINES - 1) {1'b0}}, 1'b1} << w_order_engine) : {ENGINES{1'b0}};
  assign w_beat_last = eng_w_last[w_order_engine];

  rrm_fifo #(
      .WIDTH(ENGINE_W),
      .DEPTH(W_ORDER_DEPTH)
  ) u_w_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_take),
      .in_ready (w_order_room),
      .in_data  (aw_engine),
      .out_valid(w_order_valid),
      .out_ready(w_take && w_beat_last),
      .out_data (w_order_engine),
      .level    (w_order_level)
  );

  wire [DATA_W:0] w_out;

  rrm_skid #(
      .WIDTH(DATA_W + 1)
  ) u_w_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_take),
      .in_ready (w_room),
      .in_data  ({eng_w_data[w_order_engine*DATA_W+:DATA_W], w_beat_last}),
      .out_valid(axc1_wvalid),
      .out_ready(axc1_wready),
      .out_data (w_out)
  );

  assign axc1_wdata = w_out[1+:DATA_W];
  assign axc1_wlast = w_out[0];

  // WRITE RESPONSES
  reg                 b_valid_reg;
  reg  [         1:0] b_resp_reg;
  wire                b_order_valid;
  wire [ENGINE_W-1:0] b_order_engine;

  assign axc1_bready = rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= axc1_bvalid;
    end
  end

  always @(posedge clk) begin
    if (axc1_bvalid) begin
      b_resp_reg <= axc1_bresp;
    end
  end

  rrm_fifo #(
      .WIDTH(ENGINE_W),
      .DEPTH(B_ORDER_DEPTH)
  ) u_b_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_take),
      .in_ready (b_order_room),
      .in_data  (aw_engine),
      .out_valid(b_order_valid),
      .out_ready(b_valid_reg),
      .out_data (b_order_engine),
      .level    (b_order_level)
  );

  wire b_beat_valid;
  assign b_beat_valid = b_valid_reg && b_order_valid;
  assign b_beat_resp = b_resp_reg;
  assign eng_b_valid  = b_beat_valid ? ({{(ENGINES - 1) {1'b0}}, 1'b1} << b_order_engine) : {ENGINES{1'b0}};

endmodule
