// Soft slot wait list: jobs that asked for slots, oldest first, removable from the middle.
`include "rrm_widths.vh"

module rrm_soft_wait #(
    parameter integer CTX_COUNT = 256,
    parameter integer XOR_EN = 1
) (
    input wire clk,
    input wire rst_n,

    // REGISTERED SOFT REQUEST
    input wire                        req_valid,
    input wire [`RRM_SREQ_KIND_W-1:0] req_kind,
    input wire [      `RRM_CTX_W-1:0] req_ctx,
    input wire [      `RRM_GEN_W-1:0] req_gen,
    input wire [   `RRM_CW_COUNT-1:0] req_mask,
    input wire [       `RRM_PT_W-1:0] req_pt,
    input wire                        req_bank,
    input wire [      `RRM_BUF_W-1:0] req_buf,

    // OLDEST JOB OFFERED FOR A GRANT
    output wire                     offer_valid,
    input  wire                     offer_take,
    output wire [   `RRM_CTX_W-1:0] offer_ctx,
    output wire [   `RRM_GEN_W-1:0] offer_gen,
    output wire [`RRM_CW_COUNT-1:0] offer_mask,
    output wire [    `RRM_PT_W-1:0] offer_pt,
    output wire                     offer_bank,
    output wire [   `RRM_BUF_W-1:0] offer_buf
);

  `include "rrm_defs.vh"

  // Member contexts never ask, but the list is sized for every context the
  // build has so that no request can find it full.
  localparam integer CTX_TOTAL = CTX_COUNT + ((XOR_EN != 0) ? RRM_MEMBER_CTX : 0);
  localparam integer IDX_W = (CTX_TOTAL > 1) ? $clog2(CTX_TOTAL) : 1;
  localparam integer INDEX_SPAN = 1 << IDX_W;
  localparam integer JOB_W = RRM_GEN_W + RRM_CW_COUNT + RRM_PT_W + 1 + RRM_BUF_W;
  localparam integer JOB_BUF_LSB = 0;
  localparam integer JOB_BANK_BIT = JOB_BUF_LSB + RRM_BUF_W;
  localparam integer JOB_PT_LSB = JOB_BANK_BIT + 1;
  localparam integer JOB_MASK_LSB = JOB_PT_LSB + RRM_PT_W;
  localparam integer JOB_GEN_LSB = JOB_MASK_LSB + RRM_CW_COUNT;

  localparam [1:0] OFFER_IDLE = 2'd0;
  localparam [1:0] OFFER_READ = 2'd1;
  localparam [1:0] OFFER_HOLD = 2'd2;

  // LIST STATE
  reg  [    IDX_W-1:0] next_reg        [0:CTX_TOTAL-1];
  reg  [    IDX_W-1:0] prev_reg        [0:CTX_TOTAL-1];
  reg  [RRM_GEN_W-1:0] wait_gen_reg    [0:CTX_TOTAL-1];
  reg  [CTX_TOTAL-1:0] waiting_reg;
  reg  [    IDX_W-1:0] head_reg;
  reg  [    IDX_W-1:0] tail_reg;
  reg                  empty_reg;

  // OFFER STATE
  reg  [          1:0] offer_state_reg;
  reg  [    IDX_W-1:0] offer_ctx_reg;
  wire [    IDX_W-1:0] req_index;
  reg  [    JOB_W-1:0] offer_job_reg;
  wire [    JOB_W-1:0] job_rd_data;

  wire                 ask;
  wire                 drop;
  wire                 pop;
  wire                 unlink;
  wire [    IDX_W-1:0] unlink_ctx;
  wire [    IDX_W-1:0] unlink_prev;
  wire [    IDX_W-1:0] unlink_next;
  wire                 unlink_head;
  wire                 unlink_tail;
  wire                 read_head;

  // CONTEXT INDEX
  // Contexts above the build's count never reach the soft path.
  assign req_index = req_ctx[IDX_W-1:0];

  generate
    if (IDX_W < RRM_CTX_W) begin : g_narrow
      assign offer_ctx = {{(RRM_CTX_W - IDX_W) {1'b0}}, offer_ctx_reg};
      wire unused_ok = ^req_ctx[RRM_CTX_W-1:IDX_W];
    end else begin : g_full
      assign offer_ctx = offer_ctx_reg;
    end
  endgenerate

  // PADDED READS
  // The list is read through copies padded with zero entries up to the whole
  // index range, so that no index passes the end.
  wire [INDEX_SPAN-1:0] waiting_padded;
  wire [     IDX_W-1:0] next_padded    [0:INDEX_SPAN-1];
  wire [     IDX_W-1:0] prev_padded    [0:INDEX_SPAN-1];
  wire [ RRM_GEN_W-1:0] wait_gen_padded[0:INDEX_SPAN-1];

  genvar index;
  generate
    for (index = 0; index < INDEX_SPAN; index = index + 1) begin : g_padded
      if (index < CTX_TOTAL) begin : g_entry
        assign waiting_padded[index]  = waiting_reg[index];
        assign next_padded[index]     = next_reg[index];
        assign prev_padded[index]     = prev_reg[index];
        assign wait_gen_padded[index] = wait_gen_reg[index];
      end else begin : g_zero
        assign waiting_padded[index]  = 1'b0;
        assign next_padded[index]     = {IDX_W{1'b0}};
        assign prev_padded[index]     = {IDX_W{1'b0}};
        assign wait_gen_padded[index] = {RRM_GEN_W{1'b0}};
      end
    end
  endgenerate

  // LIST OPERATIONS
  // A request and a pop never share a cycle, so at most one link changes.
  assign ask = req_valid && (req_kind == RRM_SREQ_ASK) && !waiting_padded[req_index];
  assign drop = req_valid && (req_kind == RRM_SREQ_RELEASE) && waiting_padded[req_index] &&
      (wait_gen_padded[req_index] == req_gen);
  assign pop = offer_valid && offer_take;
  assign unlink = drop || pop;

  // UNLINK NEIGHBOURS
  // A pop is offered only in a cycle without a request, so the request valid
  // picks the context whose links are read, and the drop decision, which
  // needs its own list lookup, only enables the update.
  assign unlink_ctx = req_valid ? req_index : head_reg;
  assign unlink_prev = prev_padded[unlink_ctx];
  assign unlink_next = next_padded[unlink_ctx];
  assign unlink_head = (unlink_ctx == head_reg);
  assign unlink_tail = (unlink_ctx == tail_reg);

  always @(posedge clk) begin
    if (ask) begin
      if (!empty_reg) begin
        next_reg[tail_reg] <= req_index;
      end
      prev_reg[req_index] <= tail_reg;
      wait_gen_reg[req_index] <= req_gen;
    end
    if (unlink) begin
      if (!unlink_head) begin
        next_reg[unlink_prev] <= unlink_next;
      end
      if (!unlink_tail) begin
        prev_reg[unlink_next] <= unlink_prev;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_reg <= {CTX_TOTAL{1'b0}};
      head_reg    <= {IDX_W{1'b0}};
      tail_reg    <= {IDX_W{1'b0}};
      empty_reg   <= 1'b1;
    end else begin
      if (ask) begin
        waiting_reg[req_index] <= 1'b1;
        tail_reg <= req_index;
        empty_reg <= 1'b0;
        if (empty_reg) begin
          head_reg <= req_index;
        end
      end
      if (unlink) begin
        waiting_reg[unlink_ctx] <= 1'b0;
        if (unlink_head && unlink_tail) begin
          empty_reg <= 1'b1;
        end else begin
          if (unlink_head) begin
            head_reg <= unlink_next;
          end
          if (unlink_tail) begin
            tail_reg <= unlink_prev;
          end
        end
      end
    end
  end

  // JOB DETAILS
  rrm_ram_1r1w #(
      .WIDTH(JOB_W),
      .DEPTH(CTX_TOTAL)
  ) u_jobs (
      .clk    (clk),
      .rd_en  (read_head),
      .rd_addr(head_reg),
      .rd_data(job_rd_data),
      .wr_en  (ask),
      .wr_addr(req_index),
      .wr_data({req_gen, req_mask, req_pt, req_bank, req_buf})
  );

  // OFFER
  // Only the removal of the head changes the offered job. A new request joins
  // at the tail, and a context already waiting cannot ask again, so the head's
  // details stay as read. The take waits for a cycle without a request, so
  // that a pop never meets another change of the links.
  assign read_head = (offer_state_reg == OFFER_IDLE) && !empty_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      offer_state_reg <= OFFER_IDLE;
    end else if ((drop && unlink_head) || pop) begin
      offer_state_reg <= OFFER_IDLE;
    end else begin
      case (offer_state_reg)
        OFFER_IDLE: begin
          if (read_head) begin
            offer_state_reg <= OFFER_READ;
          end
        end
        OFFER_READ: begin
          offer_state_reg <= OFFER_HOLD;
        end
        default: begin
          offer_state_reg <= offer_state_reg;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (read_head) begin
      offer_ctx_reg <= head_reg;
    end
    if (offer_state_reg == OFFER_READ) begin
      offer_job_reg <= job_rd_data;
    end
  end

  assign offer_valid = (offer_state_reg == OFFER_HOLD) && !req_valid;
  assign offer_gen = offer_job_reg[JOB_GEN_LSB+:RRM_GEN_W];
  assign offer_mask = offer_job_reg[JOB_MASK_LSB+:RRM_CW_COUNT];
  assign offer_pt = offer_job_reg[JOB_PT_LSB+:RRM_PT_W];
  assign offer_bank = offer_job_reg[JOB_BANK_BIT];
  assign offer_buf = offer_job_reg[JOB_BUF_LSB+:RRM_BUF_W];

endmodule
