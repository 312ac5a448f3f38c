// Formal harness for rrm_xor: member contexts serve one stripe, and a range is read only after its write response.
`include "rrm_widths.vh"

module xor_formal #(
    parameter integer CTX_COUNT = 32,
    parameter integer DIE_COUNT = 4,
    parameter integer CW_BITS   = 4096
) (
    input wire                         clk,
    input wire                         reset_pulse,
    input wire [  `RRM_AXI_ADDR_W-1:0] track_pick,
    input wire                         xreq_valid,
    input wire [ `RRM_XREQ_KIND_W-1:0] xreq_kind,
    input wire [       `RRM_CTX_W-1:0] xreq_ctx,
    input wire [       `RRM_GEN_W-1:0] xreq_gen,
    input wire [`RRM_CPL_STATUS_W-1:0] xreq_status,
    input wire [       `RRM_DIE_W-1:0] xreq_die,
    input wire [        `RRM_PT_W-1:0] xreq_pt,
    input wire [    `RRM_CW_COUNT-1:0] xreq_mask,
    input wire                         xreq_bank,
    input wire                         xev_ready,
    input wire                         mreq_ready,
    input wire                         xcpl_valid,
    input wire [                  3:0] xcpl_member,
    input wire [`RRM_CPL_STATUS_W-1:0] xcpl_status,
    input wire [  `RRM_CPL_PASS_W-1:0] xcpl_pass,
    input wire                         axc1_arready,
    input wire                         axc1_rvalid,
    input wire [  `RRM_AXI_RESP_W-1:0] axc1_rresp,
    input wire                         axc1_awready,
    input wire                         axc1_wready,
    input wire                         axc1_bvalid,
    input wire [  `RRM_AXI_RESP_W-1:0] axc1_bresp,
    input wire                         tbl_wr_valid,
    input wire                         tbl_wr_bank,
    input wire [  `RRM_APB_ADDR_W-1:0] tbl_wr_addr,
    input wire [  `RRM_APB_DATA_W-1:0] tbl_wr_data
);

  `include "rrm_defs.vh"

  localparam integer MEMBERS = RRM_MEMBER_CTX;
  localparam [RRM_CTX_W-1:0] MEMBER_FIRST = 9'd256;

  // RESET AT START, THEN AT WILL
  reg  started_reg = 1'b0;
  wire rst_n = started_reg && !reset_pulse;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire live = rst_n && started_reg;

  wire xev_valid;
  wire [`RRM_CTX_W-1:0] xev_ctx;
  wire [`RRM_XEV_KIND_W-1:0] xev_kind;
  wire mreq_valid;
  wire [`RRM_CTX_W-1:0] mreq_ctx;
  wire [`RRM_REQ_W-1:0] mreq_data;
  wire xcpl_ready;
  wire axc1_arvalid;
  wire [`RRM_AXI_ADDR_W-1:0] axc1_araddr;
  wire [`RRM_AXI_LEN_W-1:0] axc1_arlen;
  wire axc1_rready;
  wire axc1_rlast;
  wire axc1_awvalid;
  wire [`RRM_AXI_ADDR_W-1:0] axc1_awaddr;
  wire [`RRM_AXI_LEN_W-1:0] axc1_awlen;
  wire axc1_wvalid;
  wire axc1_wlast;
  wire axc1_bready;
  wire [`RRM_CTX_W-1:0] xcpl_ctx = MEMBER_FIRST + {5'd0, xcpl_member};

  // MEMBER GENERATIONS
  // The job unit steps a member context's generation at each allocation.
  reg [MEMBERS-1:0] in_use_reg;
  reg [RRM_GEN_W-1:0] member_gen_reg[0:MEMBERS-1];
  wire mreq_take = mreq_valid && mreq_ready;
  wire [3:0] mreq_member = mreq_ctx[3:0];
  wire mreq_read = (mreq_data[RRM_REQ_KIND_LSB+:2] == RRM_KIND_READ);
  wire xcpl_take = xcpl_valid && xcpl_ready;
  integer index;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_use_reg <= {MEMBERS{1'b0}};
      for (index = 0; index < MEMBERS; index = index + 1) begin
        member_gen_reg[index] <= {RRM_GEN_W{1'b0}};
      end
    end else begin
      if (xcpl_take) begin
        in_use_reg[xcpl_member] <= 1'b0;
      end
      if (mreq_take && mreq_read) begin
        in_use_reg[mreq_member]     <= 1'b1;
        member_gen_reg[mreq_member] <= member_gen_reg[mreq_member] + 1'b1;
      end
    end
  end

  // Completions hold until taken, and come only for a member read in flight.
  reg       xcpl_held_reg;
  reg [3:0] xcpl_member_last_reg;

  always @(posedge clk) begin
    xcpl_held_reg        <= live && xcpl_valid && !xcpl_ready;
    xcpl_member_last_reg <= xcpl_member;
  end

  // STRIPE JOBS
  reg [CTX_COUNT-1:0] job_busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_busy_reg <= {CTX_COUNT{1'b0}};
    end else begin
      if (xev_valid && xev_ready && xev_kind == RRM_XEV_DONE && xev_ctx < CTX_COUNT) begin
        job_busy_reg[xev_ctx] <= 1'b0;
      end
      if (xreq_valid && xreq_kind == RRM_XREQ_START) begin
        job_busy_reg[xreq_ctx] <= 1'b1;
      end
    end
  end

  // AXI RESPONDER
  // Read data follows the accepted bursts in order, and a write response follows
  // the last write beat of its burst.
  reg  [`RRM_AXI_LEN_W-1:0] ar_len_reg                                             [0:3];
  reg  [               2:0] ar_count_reg;
  reg  [               1:0] ar_head_reg;
  reg  [`RRM_AXI_LEN_W-1:0] r_beat_reg;
  reg  [               3:0] w_done_reg;
  reg  [               3:0] b_count_reg;
  wire                      ar_take = axc1_arvalid && axc1_arready;
  wire                      r_take = axc1_rvalid && axc1_rready;
  wire                      aw_take = axc1_awvalid && axc1_awready;
  wire                      w_last_take = axc1_wvalid && axc1_wready && axc1_wlast;
  wire                      b_take = axc1_bvalid && axc1_bready;
  wire                      r_last = (r_beat_reg == ar_len_reg[ar_head_reg]);

  assign axc1_rlast = r_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_count_reg <= 3'd0;
      ar_head_reg  <= 2'd0;
      r_beat_reg   <= {`RRM_AXI_LEN_W{1'b0}};
      w_done_reg   <= 4'd0;
    end else begin
      if (ar_take) begin
        ar_len_reg[ar_head_reg+ar_count_reg[1:0]] <= axc1_arlen;
      end
      if (r_take) begin
        r_beat_reg <= r_last ? {`RRM_AXI_LEN_W{1'b0}} : r_beat_reg + 1'b1;
        if (r_last) begin
          ar_head_reg <= ar_head_reg + 1'b1;
        end
      end
      ar_count_reg <= ar_count_reg + {2'b00, ar_take} - {2'b00, r_take && r_last};
      w_done_reg   <= w_done_reg + {3'd0, w_last_take} - {3'd0, b_take};
    end
  end

  // TRACKED BEAT ADDRESS
  reg [`RRM_AXI_ADDR_W-1:0] track_reg;
  reg [                3:0] aw_open_reg;
  reg                       write_pending_reg;
  reg [                3:0] b_ahead_reg;

  always @(posedge clk) begin
    track_reg <= started_reg ? track_reg : track_pick;
  end

  function covers;
    input [`RRM_AXI_ADDR_W-1:0] base;
    input [`RRM_AXI_LEN_W-1:0] len;
    input [`RRM_AXI_ADDR_W-1:0] address;
    reg [`RRM_AXI_ADDR_W:0] span_end;
    begin
      span_end = {1'b0, base} + ({{(`RRM_AXI_ADDR_W - `RRM_AXI_LEN_W) {1'b0}}, len} + 1'b1) * 32;
      covers   = (address >= base) && ({1'b0, address} < span_end);
    end
  endfunction

  wire aw_hits = aw_take && covers(axc1_awaddr, axc1_awlen, track_reg);
  wire ar_hits = ar_take && covers(axc1_araddr, axc1_arlen, track_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_open_reg       <= 4'd0;
      write_pending_reg <= 1'b0;
    end else begin
      aw_open_reg <= aw_open_reg + {3'd0, aw_take} - {3'd0, b_take};
      if (aw_hits) begin
        write_pending_reg <= 1'b1;
        b_ahead_reg       <= aw_open_reg - {3'd0, b_take};
      end else if (write_pending_reg && b_take) begin
        if (b_ahead_reg == 4'd0) begin
          write_pending_reg <= 1'b0;
        end else begin
          b_ahead_reg <= b_ahead_reg - 4'd1;
        end
      end
    end
  end

  // BUFFERS
  // Each tag has a buffer of its own, and the scratch region lies apart from them.
  wire [`RRM_BUF_W-1:0] xreq_buf = {{(`RRM_BUF_W - `RRM_CTX_W - 13) {1'b0}}, xreq_ctx, 13'd0};
  wire [`RRM_BUF_W-1:0] cfg_scratch = {1'b1, {(`RRM_BUF_W - 1) {1'b0}}};

  // ENVIRONMENT RULES
  always @* begin
    assume (track_reg[4:0] == 5'd0);
    if (live) begin
      if (xreq_valid) begin
        assume (xreq_ctx < CTX_COUNT);
        if (xreq_kind == RRM_XREQ_START) begin
          assume (!job_busy_reg[xreq_ctx]);
        end else begin
          assume (job_busy_reg[xreq_ctx]);
        end
      end
      if (xcpl_valid) begin
        assume (in_use_reg[xcpl_member]);
      end
      if (xcpl_held_reg) begin
        assume (xcpl_valid && xcpl_member == xcpl_member_last_reg);
      end
      if (axc1_rvalid) begin
        assume (ar_count_reg != 3'd0);
      end
      if (axc1_bvalid) begin
        assume (w_done_reg != 4'd0);
      end
      assume (ar_count_reg < 3'd4 || !axc1_arready);
    end
  end

  rrm_xor #(
      .CTX_COUNT(CTX_COUNT),
      .DIE_COUNT(DIE_COUNT),
      .CW_BITS  (CW_BITS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .xreq_valid     (xreq_valid),
      .xreq_kind      (xreq_kind),
      .xreq_ctx       (xreq_ctx),
      .xreq_gen       (xreq_gen),
      .xreq_status    (xreq_status),
      .xreq_die       (xreq_die),
      .xreq_plane     (2'd0),
      .xreq_block     (14'd0),
      .xreq_wl        (10'd0),
      .xreq_pt        (xreq_pt),
      .xreq_mask      (xreq_mask),
      .xreq_buf       (xreq_buf),
      .xreq_bank      (xreq_bank),
      .xev_valid      (xev_valid),
      .xev_ready      (xev_ready),
      .xev_ctx        (xev_ctx),
      .xev_gen        (),
      .xev_kind       (xev_kind),
      .xev_status     (),
      .xev_pass       (),
      .mreq_valid     (mreq_valid),
      .mreq_ready     (mreq_ready),
      .mreq_ctx       (mreq_ctx),
      .mreq_data      (mreq_data),
      .xcpl_valid     (xcpl_valid),
      .xcpl_ready     (xcpl_ready),
      .xcpl_ctx       (xcpl_ctx),
      .xcpl_gen       (member_gen_reg[xcpl_member]),
      .xcpl_status    (xcpl_status),
      .xcpl_pass      (xcpl_pass),
      .axc1_arvalid   (axc1_arvalid),
      .axc1_arready   (axc1_arready),
      .axc1_araddr    (axc1_araddr),
      .axc1_arlen     (axc1_arlen),
      .axc1_rvalid    (axc1_rvalid),
      .axc1_rready    (axc1_rready),
      .axc1_rdata     ({`RRM_AXI_DATA_W{1'b0}}),
      .axc1_rresp     (axc1_rresp),
      .axc1_rlast     (axc1_rlast),
      .axc1_awvalid   (axc1_awvalid),
      .axc1_awready   (axc1_awready),
      .axc1_awaddr    (axc1_awaddr),
      .axc1_awlen     (axc1_awlen),
      .axc1_wvalid    (axc1_wvalid),
      .axc1_wready    (axc1_wready),
      .axc1_wdata     (),
      .axc1_wlast     (axc1_wlast),
      .axc1_bvalid    (axc1_bvalid),
      .axc1_bready    (axc1_bready),
      .axc1_bresp     (axc1_bresp),
      .tbl_wr_valid   (tbl_wr_valid),
      .tbl_wr_bank    (tbl_wr_bank),
      .tbl_wr_addr    (tbl_wr_addr),
      .tbl_wr_data    (tbl_wr_data),
      .cfg_scratch    (cfg_scratch),
      .cnt_axi_error  (),
      .cnt_xor        (),
      .bus_error_valid(),
      .bus_error_ctx  ()
  );

  // PROPERTIES
  always @* begin
    if (live) begin
      a_member_one_stripe : assert (!(mreq_valid && mreq_read) || !in_use_reg[mreq_member]);
      a_member_in_pool : assert (!mreq_valid || mreq_ctx[8:4] == 5'b10000);
      a_read_after_response : assert (!ar_hits || !write_pending_reg);
    end
  end

  // REACHABILITY
  always @* begin
    if (live) begin
      c_second_member : cover (mreq_take && mreq_read && in_use_reg != {MEMBERS{1'b0}});
      c_first_read : cover (ar_take);
    end
  end

endmodule
