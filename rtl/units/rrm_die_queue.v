// Host and background queues of every die as doubly linked lists through the contexts.
module rrm_die_queue #(
    parameter integer DIE_COUNT = 128,
    parameter integer CTX_TOTAL = 272,
    parameter integer DIE_IDX_W = (DIE_COUNT > 1) ? $clog2(DIE_COUNT) : 1,
    parameter integer CTX_IDX_W = $clog2(CTX_TOTAL)
) (
    input wire clk,
    input wire rst_n,

    // ENQUEUE AT THE TAIL
    input wire                 enq_valid,
    input wire [          8:0] enq_ctx,
    input wire [DIE_IDX_W-1:0] enq_die,
    input wire                 enq_bg,
    input wire [          3:0] enq_gen,
    input wire [          5:0] enq_step,

    // POP AT THE HEAD
    input  wire                 pop_valid,
    input  wire [DIE_IDX_W-1:0] pop_die,
    input  wire                 pop_bg,
    output wire [          8:0] pop_ctx,

    // UNLINK FROM ANYWHERE
    input wire       unlink_valid,
    input wire [8:0] unlink_ctx,

    // CONTEXT LOOKUPS FOR REMOVAL
    input  wire [          8:0] accept_ctx,
    output wire [DIE_IDX_W-1:0] accept_die,
    input  wire [          8:0] look_ctx,
    output wire                 look_queued,
    output wire [DIE_IDX_W-1:0] look_die,
    output wire [          3:0] look_gen,
    output wire [          5:0] look_step,

    // QUEUE STATE PER DIE
    output wire [DIE_COUNT-1:0] host_valid,
    output wire [DIE_COUNT-1:0] bg_valid
);

  `include "rrm_defs.vh"

  localparam integer QUEUES = 2 * DIE_COUNT;
  localparam integer QUEUE_IDX_W = DIE_IDX_W + 1;

  // PER-CONTEXT STATE
  reg  [  CTX_TOTAL-1:0] queued_reg;
  reg  [  RRM_CTX_W-1:0] next_reg       [0:CTX_TOTAL-1];
  reg  [  RRM_CTX_W-1:0] prev_reg       [0:CTX_TOTAL-1];
  reg  [QUEUE_IDX_W-1:0] queue_reg      [0:CTX_TOTAL-1];
  reg  [  RRM_GEN_W-1:0] gen_reg        [0:CTX_TOTAL-1];
  reg  [ RRM_STEP_W-1:0] step_reg       [0:CTX_TOTAL-1];

  // PER-QUEUE STATE
  reg  [     QUEUES-1:0] valid_reg;
  reg  [  RRM_CTX_W-1:0] head_reg       [   0:QUEUES-1];
  reg  [  RRM_CTX_W-1:0] tail_reg       [   0:QUEUES-1];

  wire [QUEUE_IDX_W-1:0] enq_queue;
  wire [QUEUE_IDX_W-1:0] pop_queue;
  wire [QUEUE_IDX_W-1:0] unlink_queue;
  wire [  RRM_CTX_W-1:0] enq_tail;
  wire                   enq_empty;
  wire [  RRM_CTX_W-1:0] pop_head;
  wire                   pop_last;
  wire [  RRM_CTX_W-1:0] pop_next;
  wire [  RRM_CTX_W-1:0] unlink_prev;
  wire [  RRM_CTX_W-1:0] unlink_next;
  wire                   unlink_is_head;
  wire                   unlink_is_tail;
  wire                   pop_with_enq;

  assign enq_queue      = {enq_die, enq_bg};
  assign pop_queue      = {pop_die, pop_bg};
  assign unlink_queue   = queue_reg[unlink_ctx[CTX_IDX_W-1:0]];

  assign enq_tail       = tail_reg[enq_queue];
  assign enq_empty      = !valid_reg[enq_queue];
  assign pop_head       = head_reg[pop_queue];
  assign pop_last       = (pop_head == tail_reg[pop_queue]);
  assign pop_next       = next_reg[pop_head[CTX_IDX_W-1:0]];
  assign pop_ctx        = pop_head;
  assign unlink_prev    = prev_reg[unlink_ctx[CTX_IDX_W-1:0]];
  assign unlink_next    = next_reg[unlink_ctx[CTX_IDX_W-1:0]];
  assign unlink_is_head = (head_reg[unlink_queue] == unlink_ctx);
  assign unlink_is_tail = (tail_reg[unlink_queue] == unlink_ctx);
  assign pop_with_enq   = enq_valid && pop_valid && (enq_queue == pop_queue);

  // The head's prev and the tail's next are never read, so pop and enqueue
  // leave them stale. The caller never unlinks on a die that pops or
  // enqueues in the same cycle.

  // LINKS
  always @(posedge clk) begin
    if (enq_valid) begin
      prev_reg[enq_ctx[CTX_IDX_W-1:0]]  <= enq_tail;
      queue_reg[enq_ctx[CTX_IDX_W-1:0]] <= enq_queue;
      gen_reg[enq_ctx[CTX_IDX_W-1:0]]   <= enq_gen;
      step_reg[enq_ctx[CTX_IDX_W-1:0]]  <= enq_step;
      if (!enq_empty) begin
        next_reg[enq_tail[CTX_IDX_W-1:0]] <= enq_ctx;
      end
    end
    if (unlink_valid && !unlink_is_head) begin
      next_reg[unlink_prev[CTX_IDX_W-1:0]] <= unlink_next;
    end
    if (unlink_valid && !unlink_is_tail) begin
      prev_reg[unlink_next[CTX_IDX_W-1:0]] <= unlink_prev;
    end
  end

  // MEMBERSHIP
  always @(posedge clk) begin
    if (!rst_n) begin
      queued_reg <= {CTX_TOTAL{1'b0}};
    end else begin
      if (pop_valid) begin
        queued_reg[pop_head[CTX_IDX_W-1:0]] <= 1'b0;
      end
      if (unlink_valid) begin
        queued_reg[unlink_ctx[CTX_IDX_W-1:0]] <= 1'b0;
      end
      if (enq_valid) begin
        queued_reg[enq_ctx[CTX_IDX_W-1:0]] <= 1'b1;
      end
    end
  end

  // HEADS AND TAILS
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {QUEUES{1'b0}};
    end else begin
      if (unlink_valid) begin
        if (unlink_is_head && unlink_is_tail) begin
          valid_reg[unlink_queue] <= 1'b0;
        end else begin
          if (unlink_is_head) begin
            head_reg[unlink_queue] <= unlink_next;
          end
          if (unlink_is_tail) begin
            tail_reg[unlink_queue] <= unlink_prev;
          end
        end
      end

      if (pop_valid) begin
        if (pop_last) begin
          valid_reg[pop_queue] <= 1'b0;
        end else begin
          head_reg[pop_queue] <= pop_next;
        end
      end

      // Enqueue last, so a pop of the only entry in the same cycle leaves the new one.
      if (enq_valid) begin
        valid_reg[enq_queue] <= 1'b1;
        tail_reg[enq_queue]  <= enq_ctx;
        if (enq_empty || (pop_with_enq && pop_last)) begin
          head_reg[enq_queue] <= enq_ctx;
        end
      end
    end
  end

  // LOOKUP
  assign accept_die  = queue_reg[accept_ctx[CTX_IDX_W-1:0]][QUEUE_IDX_W-1:1];
  assign look_queued = queued_reg[look_ctx[CTX_IDX_W-1:0]];
  assign look_die    = queue_reg[look_ctx[CTX_IDX_W-1:0]][QUEUE_IDX_W-1:1];
  assign look_gen    = gen_reg[look_ctx[CTX_IDX_W-1:0]];
  assign look_step   = step_reg[look_ctx[CTX_IDX_W-1:0]];

  // PER-DIE VIEW
  genvar die;
  generate
    for (die = 0; die < DIE_COUNT; die = die + 1) begin : g_die
      assign host_valid[die] = valid_reg[2*die];
      assign bg_valid[die]   = valid_reg[2*die+1];
    end
  endgenerate

endmodule
