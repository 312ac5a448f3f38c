// XOR recovery: event and member channel handshakes, member context use and engine bookkeeping.
module rrm_xor_checker (
    input wire clk,
    input wire rst_n,

    // EVENTS
    input wire       xev_valid,
    input wire       xev_ready,
    input wire [8:0] xev_ctx,
    input wire [3:0] xev_gen,
    input wire       xev_kind,
    input wire [3:0] xev_status,
    input wire [3:0] xev_pass,

    // MEMBER JOBS
    input wire         mreq_valid,
    input wire         mreq_ready,
    input wire [  8:0] mreq_ctx,
    input wire [127:0] mreq_data,
    input wire         xcpl_valid,
    input wire         xcpl_ready,
    input wire [  8:0] xcpl_ctx,
    input wire         xcpl_match,

    // AXI CLIENT
    input wire        axc1_arvalid,
    input wire        axc1_arready,
    input wire [47:0] axc1_araddr,
    input wire [ 7:0] axc1_arlen,
    input wire        axc1_awvalid,
    input wire        axc1_awready,
    input wire [47:0] axc1_awaddr,
    input wire [ 7:0] axc1_awlen,
    input wire        axc1_bvalid,
    input wire        axc1_wvalid,
    input wire        axc1_wready,
    input wire        axc1_rready,
    input wire        axc1_bready
);

  localparam [1:0] KIND_READ = 2'd0;
  localparam [1:0] KIND_ABORT = 2'd1;

  // HANDSHAKES
  a_xev_held :
  assert property (@(posedge clk) disable iff (!rst_n) xev_valid && !xev_ready |=>
      xev_valid && $stable(
      xev_ctx
  ) && $stable(
      xev_gen
  ) && $stable(
      xev_kind
  ) && $stable(
      xev_status
  ) && $stable(
      xev_pass
  ));

  a_mreq_held :
  assert property (@(posedge clk) disable iff (!rst_n) mreq_valid && !mreq_ready |=>
      mreq_valid && $stable(
      mreq_ctx
  ) && $stable(
      mreq_data
  ));

  a_axc1_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (axc1_arvalid && !axc1_arready |=> axc1_arvalid) and
      (axc1_awvalid && !axc1_awready |=> axc1_awvalid) and
      (axc1_wvalid && !axc1_wready |=> axc1_wvalid));

  a_no_accept_in_reset :
  assert property (@(posedge clk) !rst_n |-> !xcpl_ready && !axc1_rready && !axc1_bready);

  a_quiet_after_reset :
  assert property (@(posedge clk) !rst_n |=> !xev_valid && !mreq_valid && !axc1_arvalid &&
      !axc1_awvalid && !axc1_wvalid);

  // MEMBER WORDS
  a_mreq_member_ctx :
  assert property (@(posedge clk) disable iff (!rst_n) mreq_valid |->
      (mreq_ctx >= 9'd256) && (mreq_ctx < 9'd272) && (mreq_data[7:0] == mreq_ctx[7:0]) &&
      ((mreq_data[9:8] == KIND_READ) || (mreq_data[9:8] == KIND_ABORT)));

  a_mreq_background :
  assert property (@(posedge clk) disable iff (!rst_n) mreq_valid && (mreq_data[9:8] == KIND_READ) |->
      !mreq_data[10] && (mreq_data[31:28] != 4'd0));

  // Every member completion matches the context and generation of a read in flight.
  a_xcpl_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      xcpl_valid && xcpl_ready && (xcpl_ctx >= 9'd256) && (xcpl_ctx < 9'd272) |-> xcpl_match);

  a_xev_pass_on_ok :
  assert property (@(posedge clk) disable iff (!rst_n) xev_valid && (xev_status != 4'd0) |->
      xev_pass == 4'd0);

  // MEMBER CONTEXT USE
  // A member context is read again only after its completion returned, and
  // aborted only while its read is outstanding.
  logic [15:0] outstanding;
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 16'd0;
    end else begin
      logic [15:0] next;
      next = outstanding;
      if (xcpl_valid && xcpl_ready && (xcpl_ctx >= 9'd256) && (xcpl_ctx < 9'd272)) begin
        a_xcpl_outstanding : assert (outstanding[xcpl_ctx[3:0]]);
        next[xcpl_ctx[3:0]] = 1'b0;
      end
      if (mreq_valid && mreq_ready && (mreq_data[9:8] == KIND_READ)) begin
        a_member_free : assert (!outstanding[mreq_ctx[3:0]]);
        next[mreq_ctx[3:0]] = 1'b1;
      end
      if (mreq_valid && mreq_ready && (mreq_data[9:8] == KIND_ABORT)) begin
        a_abort_outstanding : assert (outstanding[mreq_ctx[3:0]]);
        a_abort_not_completing : assert (!(xcpl_valid && xcpl_ready && (xcpl_ctx == mreq_ctx)));
      end
      outstanding <= next;
    end
  end

  a_member_one_stripe :
  assert property (@(posedge clk) disable iff (!rst_n)
      mreq_valid && (mreq_data[9:8] == KIND_READ) |-> !outstanding[mreq_ctx[3:0]]);

  // WRITES AWAITING THEIR RESPONSE
  // Bursts wait here in address order until their B, and no read may cover a byte of
  // one of them. The formal harness checks the same for one tracked beat address.
  logic [47:0] write_base                                                              [0:15];
  logic [48:0] write_end                                                               [0:15];
  logic [ 4:0] write_count;
  logic [ 3:0] write_head;
  logic        read_overlaps;
  wire  [48:0] read_end = {1'b0, axc1_araddr} + ({41'd0, axc1_arlen} + 49'd1) * 49'd32;
  wire         write_take = axc1_awvalid && axc1_awready;
  wire         response_take = axc1_bvalid && axc1_bready;

  always @* begin
    read_overlaps = 1'b0;
    for (int entry = 0; entry < 16; entry++) begin
      if ((entry < write_count) &&
          ({1'b0, axc1_araddr} < write_end[4'(write_head+entry)]) &&
          (read_end > {1'b0, write_base[4'(write_head+entry)]})) begin
        read_overlaps = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_count <= 5'd0;
      write_head  <= 4'd0;
    end else begin
      if (write_take) begin
        write_base[4'(write_head+write_count)] <= axc1_awaddr;
        write_end[4'(write_head+write_count)] <= {1'b0, axc1_awaddr} +
            ({41'd0, axc1_awlen} + 49'd1) * 49'd32;
      end
      if (response_take) begin
        write_head <= write_head + 4'd1;
      end
      write_count <= write_count + 5'(write_take) - 5'(response_take);
    end
  end

  a_write_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) write_count <= 5'd16);

  a_read_after_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      axc1_arvalid && axc1_arready |-> !read_overlaps);

endmodule

bind rrm_xor rrm_xor_checker u_rrm_xor_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .xev_valid   (xev_valid),
    .xev_ready   (xev_ready),
    .xev_ctx     (xev_ctx),
    .xev_gen     (xev_gen),
    .xev_kind    (xev_kind),
    .xev_status  (xev_status),
    .xev_pass    (xev_pass),
    .mreq_valid  (mreq_valid),
    .mreq_ready  (mreq_ready),
    .mreq_ctx    (mreq_ctx),
    .mreq_data   (mreq_data),
    .xcpl_valid  (xcpl_valid),
    .xcpl_ready  (xcpl_ready),
    .xcpl_ctx    (xcpl_ctx),
    .xcpl_match  (xcpl_match),
    .axc1_arvalid(axc1_arvalid),
    .axc1_arready(axc1_arready),
    .axc1_araddr (axc1_araddr),
    .axc1_arlen  (axc1_arlen),
    .axc1_awvalid(axc1_awvalid),
    .axc1_awready(axc1_awready),
    .axc1_awaddr (axc1_awaddr),
    .axc1_awlen  (axc1_awlen),
    .axc1_bvalid (axc1_bvalid),
    .axc1_wvalid (axc1_wvalid),
    .axc1_wready (axc1_wready),
    .axc1_rready (axc1_rready),
    .axc1_bready (axc1_bready)
);

// Engine bookkeeping: queues never overflow, and DONE leaves only after every burst and member is back.
module rrm_xor_engine_checker (
    input wire       clk,
    input wire       rst_n,
    input wire       rinfo_push,
    input wire       rinfo_room,
    input wire       r_valid,
    input wire       rinfo_valid,
    input wire       out_push,
    input wire       out_room,
    input wire       ev_valid,
    input wire       ev_kind,
    input wire [3:0] ar_outstanding,
    input wire [3:0] b_outstanding,
    input wire       owned_any,
    input wire       w_valid,
    input wire       b_valid
);

  a_rinfo_room :
  assert property (@(posedge clk) disable iff (!rst_n) rinfo_push |-> rinfo_room);

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> rinfo_valid);

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_room);

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> b_outstanding != 4'd0);

  a_done_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) ev_valid && ev_kind |->
      (ar_outstanding == 4'd0) && (b_outstanding == 4'd0) && !owned_any && !w_valid);

endmodule

bind rrm_xor_engine rrm_xor_engine_checker u_rrm_xor_engine_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .rinfo_push    (ar_take),
    .rinfo_room    (rinfo_room),
    .r_valid       (r_valid),
    .rinfo_valid   (rinfo_valid),
    .out_push      (drain_pending_reg),
    .out_room      (out_room),
    .ev_valid      (ev_valid),
    .ev_kind       (ev_kind),
    .ar_outstanding(ar_outstanding_reg),
    .b_outstanding (b_outstanding_reg),
    .owned_any     (owned_any),
    .w_valid       (w_valid),
    .b_valid       (b_valid)
);

// Wait list: the answer queue never overflows, and a pick names one waiting context.
module rrm_xor_wait_checker #(
    parameter integer CTX_COUNT = 256,
    parameter integer CTX_AW = 8
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 done_push,
    input wire                 done_room,
    input wire                 load_valid,
    input wire                 pick_room,
    input wire                 pick,
    input wire [   CTX_AW-1:0] pick_index,
    input wire [CTX_COUNT-1:0] pick_grant,
    input wire [CTX_COUNT-1:0] waiting
);

  a_done_room :
  assert property (@(posedge clk) disable iff (!rst_n) done_push |-> done_room);

  a_load_has_engine :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> pick_room);

  a_pick_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> waiting[pick_index]);

  a_pick_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick ? (pick_grant == ({{(CTX_COUNT - 1) {1'b0}}, 1'b1} << pick_index)) :
             (pick_grant == {CTX_COUNT{1'b0}}));

endmodule

bind rrm_xor_wait rrm_xor_wait_checker #(
    .CTX_COUNT(CTX_COUNT),
    .CTX_AW   (CTX_AW)
) u_rrm_xor_wait_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .done_push (done_push_reg),
    .done_room (done_room),
    .load_valid(load_valid),
    .pick_room (pick_room),
    .pick      (pick),
    .pick_index(pick_index),
    .pick_grant(pick_grant),
    .waiting   (waiting_reg)
);

// Client order queues: R and B never arrive without a burst to route them to.
module rrm_xor_bus_checker (
    input wire clk,
    input wire rst_n,
    input wire r_valid,
    input wire r_order_valid,
    input wire b_valid,
    input wire b_order_valid
);

  a_r_routed :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> r_order_valid);

  a_b_routed :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> b_order_valid);

endmodule

bind rrm_xor_bus rrm_xor_bus_checker u_rrm_xor_bus_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .r_valid      (r_valid_reg),
    .r_order_valid(r_order_valid),
    .b_valid      (b_valid_reg),
    .b_order_valid(b_order_valid)
);
