// XOR wait list: one waiting bit and one descriptor per context, round-robin pick, answers to early aborts.
`include "rrm_widths.vh"

module rrm_xor_wait #(
    parameter integer CTX_COUNT = 256,
    parameter integer JOB_W = 100
) (
    input wire clk,
    input wire rst_n,

    // XOR REQUESTS
    input wire                         xreq_valid,
    input wire [ `RRM_XREQ_KIND_W-1:0] xreq_kind,
    input wire [       `RRM_CTX_W-1:0] xreq_ctx,
    input wire [       `RRM_GEN_W-1:0] xreq_gen,
    input wire [`RRM_CPL_STATUS_W-1:0] xreq_status,
    input wire [            JOB_W-1:0] xreq_job,

    // ABORT MATCHES IN THE ENGINES
    input wire engine_abort_hit,

    // PICK TO A FREE ENGINE
    input  wire                  pick_room,
    output wire                  load_valid,
    output wire [     JOB_W-1:0] load_job,
    output wire [`RRM_CTX_W-1:0] load_ctx,

    // IMMEDIATE DONE EVENTS
    output wire                         done_valid,
    input  wire                         done_ready,
    output wire [       `RRM_CTX_W-1:0] done_ctx,
    output wire [       `RRM_GEN_W-1:0] done_gen,
    output wire [`RRM_CPL_STATUS_W-1:0] done_status
);

  `include "rrm_defs.vh"

  localparam integer CTX_AW = $clog2(CTX_COUNT);
  localparam integer GROUP_SIZE = 16;
  localparam integer LANE_AW = 4;
  localparam integer GROUPS = CTX_COUNT / GROUP_SIZE;
  localparam integer GROUP_AW = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam integer DONE_W = RRM_CTX_W + RRM_GEN_W + RRM_CPL_STATUS_W;
  localparam integer DONE_LEVEL_W = $clog2(CTX_COUNT + 1);

  // REQUEST DECODE
  wire              start_take;
  wire              abort_take;
  wire [CTX_AW-1:0] req_index;

  assign start_take = rst_n && xreq_valid && (xreq_kind == RRM_XREQ_START);
  assign abort_take = rst_n && xreq_valid && (xreq_kind == RRM_XREQ_ABORT);
  assign req_index  = xreq_ctx[CTX_AW-1:0];

  // WAITING BITS AND PICK
  reg     [ CTX_COUNT-1:0] waiting_reg;
  reg                      pipe_valid_reg;
  reg     [    CTX_AW-1:0] pipe_index_reg;
  wire    [ CTX_COUNT-1:0] req_hot;
  wire    [ CTX_COUNT-1:0] pick_grant;
  wire                     pick_any;
  wire                     pick_open;
  wire                     pick;
  wire    [    CTX_AW-1:0] pick_index;
  wire                     abort_waiting;
  wire                     abort_picked;
  wire                     abort_pipe;
  wire                     abort_missed;
  wire    [ CTX_COUNT-1:0] start_hot;
  wire    [ CTX_COUNT-1:0] clear_hot;

  // Round robin over groups of 16 contexts, then within the granted group,
  // because one arbiter across every context is too deep for the clock. Every
  // group is arbitrated against the one lane pointer at the same time as the
  // group arbiter runs, and the group grant only selects among the results.
  wire    [    GROUPS-1:0] group_request;
  wire    [    GROUPS-1:0] group_grant;
  wire    [ CTX_COUNT-1:0] group_lane_grant;
  wire    [ CTX_COUNT-1:0] group_lane_next;
  reg     [GROUP_SIZE-1:0] lane_mask_reg;
  reg     [GROUP_SIZE-1:0] lane_grant_or;
  reg     [GROUP_SIZE-1:0] lane_mask_next;
  reg     [  GROUP_AW-1:0] group_index_or;
  reg     [   LANE_AW-1:0] lane_index_or;
  integer                  index;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      wire [GROUP_SIZE-1:0] lanes;

      assign lanes = waiting_reg[group*GROUP_SIZE+:GROUP_SIZE];
      assign group_request[group] = |lanes;

      rrm_rr_search #(
          .N(GROUP_SIZE)
      ) u_lane_search (
          .request  (lanes),
          .mask     (lane_mask_reg),
          .grant    (group_lane_grant[group*GROUP_SIZE+:GROUP_SIZE]),
          .mask_next(group_lane_next[group*GROUP_SIZE+:GROUP_SIZE])
      );

      // The enable comes before the lane select, so the pick signal does not fan out to every context.
      assign pick_grant[group*GROUP_SIZE+:GROUP_SIZE] =
          (group_grant[group] && pick_open) ? group_lane_grant[group*GROUP_SIZE+:GROUP_SIZE] :
          {GROUP_SIZE{1'b0}};
    end
  endgenerate

  rrm_rr_arb #(
      .N(GROUPS)
  ) u_group_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (group_request),
      .advance    (pick),
      .grant      (group_grant),
      .grant_valid(pick_any)
  );

  always @(*) begin
    group_index_or = {GROUP_AW{1'b0}};
    lane_grant_or  = {GROUP_SIZE{1'b0}};
    lane_mask_next = {GROUP_SIZE{1'b0}};
    for (index = 0; index < GROUPS; index = index + 1) begin
      if (group_grant[index]) begin
        group_index_or = group_index_or | index[GROUP_AW-1:0];
        lane_grant_or  = lane_grant_or | group_lane_grant[index*GROUP_SIZE+:GROUP_SIZE];
        lane_mask_next = lane_mask_next | group_lane_next[index*GROUP_SIZE+:GROUP_SIZE];
      end
    end
  end

  always @(*) begin
    lane_index_or = {LANE_AW{1'b0}};
    for (index = 0; index < GROUP_SIZE; index = index + 1) begin
      if (lane_grant_or[index]) begin
        lane_index_or = lane_index_or | index[LANE_AW-1:0];
      end
    end
  end

  // Lane pointer, moved past each picked lane
  always @(posedge clk) begin
    if (!rst_n) begin
      lane_mask_reg <= {GROUP_SIZE{1'b1}};
    end else if (pick) begin
      lane_mask_reg <= lane_mask_next;
    end
  end

  assign pick_index = {group_index_or, lane_index_or};

  // A pick needs a free engine that no earlier pick has claimed.
  assign pick_open = rst_n && pick_room && !pipe_valid_reg;
  assign pick = pick_open && pick_any;

  // WAITING BITS PADDED
  // Padded with zeros to the whole index range, so that no look passes the end.
  localparam integer INDEX_SPAN = 1 << CTX_AW;

  wire [INDEX_SPAN-1:0] waiting_padded;

  generate
    if (INDEX_SPAN > CTX_COUNT) begin : g_pad
      assign waiting_padded = {{(INDEX_SPAN - CTX_COUNT) {1'b0}}, waiting_reg};
    end else begin : g_no_pad
      assign waiting_padded = waiting_reg;
    end
  endgenerate

  // The picked context is always waiting, so a match with it needs no look at its bit.
  assign req_hot = {{(CTX_COUNT - 1) {1'b0}}, 1'b1} << req_index;
  assign abort_waiting = abort_take && waiting_padded[req_index];
  assign abort_picked = abort_take && pick && (pick_index == req_index);
  assign abort_pipe = abort_take && pipe_valid_reg && (pipe_index_reg == req_index);
  assign abort_missed = abort_take && !waiting_padded[req_index] && !abort_pipe && !engine_abort_hit;

  // An abort clears its bit without a look at it either.
  assign start_hot = start_take ? req_hot : {CTX_COUNT{1'b0}};
  assign clear_hot = pick_grant | (abort_take ? req_hot : {CTX_COUNT{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_reg    <= {CTX_COUNT{1'b0}};
      pipe_valid_reg <= 1'b0;
    end else begin
      waiting_reg    <= (waiting_reg & ~clear_hot) | start_hot;
      pipe_valid_reg <= pick && !abort_picked;
    end
  end

  always @(posedge clk) begin
    if (pick) begin
      pipe_index_reg <= pick_index;
    end
  end

  // DESCRIPTORS
  rrm_ram_1r1w #(
      .WIDTH(JOB_W),
      .DEPTH(CTX_COUNT)
  ) u_jobs (
      .clk    (clk),
      .rd_en  (pick),
      .rd_addr(pick_index),
      .rd_data(load_job),
      .wr_en  (start_take),
      .wr_addr(req_index),
      .wr_data(xreq_job)
  );

  // An abort that meets the pick in the pipe cancels the load and is answered here.
  assign load_valid = pipe_valid_reg && !abort_pipe;
  assign load_ctx   = {{(RRM_CTX_W - CTX_AW) {1'b0}}, pipe_index_reg};

  // DONE QUEUE
  // One entry per abort that finds no engine, so the depth covers every context.
  wire                    done_push;
  wire [      DONE_W-1:0] done_data;

  // The queue cannot fill, so its room and level are read only by the bound checker.
  // verilator lint_off UNUSEDSIGNAL
  wire                    done_room;
  wire [DONE_LEVEL_W-1:0] done_level;
  // verilator lint_on UNUSEDSIGNAL

  assign done_push = abort_waiting || abort_pipe || abort_missed;

  // Answers are registered on their way into the queue. The waiting bit of the
  // aborted context comes through a select over every context, which leaves no
  // time for the queue's counters in the same cycle.
  reg              done_push_reg;
  reg [DONE_W-1:0] done_entry_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_push_reg <= 1'b0;
    end else begin
      done_push_reg <= done_push;
    end
  end

  always @(posedge clk) begin
    if (done_push) begin
      done_entry_reg <= {xreq_ctx, xreq_gen, xreq_status};
    end
  end

  rrm_fifo #(
      .WIDTH(DONE_W),
      .DEPTH(CTX_COUNT)
  ) u_done (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_push_reg),
      .in_ready (done_room),
      .in_data  (done_entry_reg),
      .out_valid(done_valid),
      .out_ready(done_ready),
      .out_data (done_data),
      .level    (done_level)
  );

  assign done_ctx = done_data[RRM_GEN_W+RRM_CPL_STATUS_W+:RRM_CTX_W];
  assign done_gen = done_data[RRM_CPL_STATUS_W+:RRM_GEN_W];
  assign done_status = done_data[0+:RRM_CPL_STATUS_W];

endmodule
