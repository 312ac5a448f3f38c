// Host and background queues of every die as doubly linked lists through the contexts and group nodes.
`include "rrm_widths.vh"

module rrm_die_queue #(
    parameter integer DIE_COUNT = 128,
    parameter integer CTX_TOTAL = 272,
    parameter integer GRP_COUNT = 128,
    parameter integer DIE_IDX_W = (DIE_COUNT > 1) ? $clog2(DIE_COUNT) : 1,
    parameter integer CTX_IDX_W = $clog2(CTX_TOTAL)
) (
    input wire clk,
    input wire rst_n,

    // RECORD OF AN ENQUEUED STEP
    input wire                   enq_valid,
    input wire [ `RRM_CTX_W-1:0] enq_ctx,
    input wire [  DIE_IDX_W-1:0] enq_die,
    input wire                   enq_bg,
    input wire [ `RRM_GEN_W-1:0] enq_gen,
    input wire [`RRM_STEP_W-1:0] enq_step,

    // LINK AT THE TAIL: THE CONTEXT, OR ITS GROUP'S NODE
    input wire                  link_valid,
    input wire [`RRM_CTX_W-1:0] link_node,

    // POP AT THE HEAD
    input  wire                            pop_valid,
    input  wire [           DIE_COUNT-1:0] pop_grant,
    input  wire [           DIE_COUNT-1:0] pop_bg_select,
    output wire [DIE_COUNT*`RRM_CTX_W-1:0] die_head,
    output wire [DIE_COUNT*`RRM_CTX_W-1:0] die_head_node,
    output wire [           DIE_COUNT-1:0] die_head_group,
    output wire [           DIE_COUNT-1:0] pop_busy,

    // UNLINK FROM ANYWHERE
    input wire                  unlink_valid,
    input wire [`RRM_CTX_W-1:0] unlink_ctx,

    // CONTEXT LOOKUPS FOR REMOVAL
    input  wire [ `RRM_CTX_W-1:0] accept_ctx,
    output wire [  DIE_IDX_W-1:0] accept_die,
    input  wire [ `RRM_CTX_W-1:0] look_ctx,
    output wire                   look_queued,
    output wire [  DIE_IDX_W-1:0] look_die,
    output wire [ `RRM_GEN_W-1:0] look_gen,
    output wire [`RRM_STEP_W-1:0] look_step,

    // QUEUE STATE PER DIE
    output wire [DIE_COUNT-1:0] host_valid,
    output wire [DIE_COUNT-1:0] bg_valid
);

  `include "rrm_defs.vh"

  localparam integer QUEUES = 2 * DIE_COUNT;
  localparam integer QUEUE_IDX_W = DIE_IDX_W + 1;
  localparam integer NODE_TOTAL = CTX_TOTAL + GRP_COUNT;
  localparam integer NODE_IDX_W = $clog2(NODE_TOTAL);
  localparam [CTX_IDX_W:0] CTX_LIMIT = CTX_TOTAL[CTX_IDX_W:0];
  localparam [RRM_CTX_W-1:0] FIRST_NODE = CTX_TOTAL[RRM_CTX_W-1:0];
  localparam [NODE_IDX_W:0] NODE_INDEX_LIMIT = NODE_TOTAL[NODE_IDX_W:0];
  localparam [NODE_IDX_W:0] CTX_NODE_LIMIT = CTX_TOTAL[NODE_IDX_W:0];

  // PER-NODE STATE
  reg  [ NODE_TOTAL-1:0] queued_reg;
  reg  [  RRM_CTX_W-1:0] next_reg            [0:NODE_TOTAL-1];
  reg  [  RRM_CTX_W-1:0] prev_reg            [0:NODE_TOTAL-1];
  reg  [QUEUE_IDX_W-1:0] queue_reg           [0:NODE_TOTAL-1];
  reg  [  RRM_GEN_W-1:0] gen_reg             [ 0:CTX_TOTAL-1];
  reg  [ RRM_STEP_W-1:0] step_reg            [ 0:CTX_TOTAL-1];
  reg  [  RRM_CTX_W-1:0] alias_reg           [ 0:GRP_COUNT-1];  // member read at the take

  // PER-QUEUE STATE
  reg  [     QUEUES-1:0] valid_reg;
  reg  [  RRM_CTX_W-1:0] head_reg            [    0:QUEUES-1];
  reg  [  RRM_CTX_W-1:0] head_alias_reg      [    0:QUEUES-1];
  reg  [  RRM_CTX_W-1:0] tail_reg            [    0:QUEUES-1];

  wire [QUEUE_IDX_W-1:0] enq_queue;
  wire [     QUEUES-1:0] pop_select;
  wire [QUEUE_IDX_W-1:0] unlink_queue;
  wire [  RRM_CTX_W-1:0] enq_tail;
  wire                   enq_empty;
  wire [  RRM_CTX_W-1:0] pop_next;
  wire [  RRM_CTX_W-1:0] pop_next_alias;
  wire [  RRM_CTX_W-1:0] unlink_prev;
  wire [  RRM_CTX_W-1:0] unlink_next;
  wire [  RRM_CTX_W-1:0] unlink_next_alias;
  wire                   unlink_is_head;
  wire                   unlink_is_tail;
  wire [  RRM_CTX_W-1:0] link_alias;
  wire [ NODE_IDX_W-1:0] unlink_index;
  wire [ NODE_IDX_W-1:0] pop_index;
  wire [ NODE_IDX_W-1:0] link_index;
  reg                    pop_move_reg;
  reg  [     QUEUES-1:0] pop_move_select_reg;
  reg  [  RRM_CTX_W-1:0] pop_move_head;
  reg  [  DIE_COUNT-1:0] pop_busy_reg;
  wire [  CTX_IDX_W-1:0] look_index;
  wire [  CTX_IDX_W-1:0] enq_index;

  // NODE READS
  // The per-node arrays have fewer rows than the index can address. Every
  // read compares its index in place, so an index past the last row reads
  // zero rather than an undefined value.
  assign unlink_index = unlink_ctx[NODE_IDX_W-1:0];
  assign pop_index = pop_move_head[NODE_IDX_W-1:0];
  assign link_index = link_node[NODE_IDX_W-1:0];
  assign look_index = look_ctx[CTX_IDX_W-1:0];
  assign enq_index = enq_ctx[CTX_IDX_W-1:0];

  // GROUP NODE ALIAS
  // A queue head names the context that its pick reads. A group node names
  // the member whose step linked it, so the take reads that member's step.
  localparam integer GRP_IDX_W = (GRP_COUNT > 1) ? $clog2(GRP_COUNT) : 1;
  localparam integer GRP_SPAN = 1 << GRP_IDX_W;

  wire [GRP_SPAN*RRM_CTX_W-1:0] alias_padded;
  wire [GRP_IDX_W-1:0] pop_next_slot;
  wire [GRP_IDX_W-1:0] unlink_next_slot;

  genvar alias_row;
  generate
    for (alias_row = 0; alias_row < GRP_SPAN; alias_row = alias_row + 1) begin : g_alias_padded
      if (alias_row < GRP_COUNT) begin : g_entry
        assign alias_padded[alias_row*RRM_CTX_W+:RRM_CTX_W] = alias_reg[alias_row];
      end else begin : g_zero
        assign alias_padded[alias_row*RRM_CTX_W+:RRM_CTX_W] = {RRM_CTX_W{1'b0}};
      end
    end
  endgenerate

  // Group nodes are numbered after the contexts, so a slot is the low bits of the difference.
  assign pop_next_slot = pop_next[GRP_IDX_W-1:0] - FIRST_NODE[GRP_IDX_W-1:0];
  assign unlink_next_slot = unlink_next[GRP_IDX_W-1:0] - FIRST_NODE[GRP_IDX_W-1:0];

  // QUEUE READS
  // Reads at a queue index go through copies padded with zero rows to the
  // index range, so that no index passes the end when the die count is not a
  // power of two.
  localparam integer QUEUE_SPAN = 1 << QUEUE_IDX_W;

  wire [QUEUE_SPAN-1:0] valid_padded;
  wire [ RRM_CTX_W-1:0] head_padded  [0:QUEUE_SPAN-1];
  wire [ RRM_CTX_W-1:0] tail_padded  [0:QUEUE_SPAN-1];

  genvar queue_row;
  generate
    for (queue_row = 0; queue_row < QUEUE_SPAN; queue_row = queue_row + 1) begin : g_queue_padded
      if (queue_row < QUEUES) begin : g_entry
        assign valid_padded[queue_row] = valid_reg[queue_row];
        assign head_padded[queue_row]  = head_reg[queue_row];
        assign tail_padded[queue_row]  = tail_reg[queue_row];
      end else begin : g_zero
        assign valid_padded[queue_row] = 1'b0;
        assign head_padded[queue_row]  = {RRM_CTX_W{1'b0}};
        assign tail_padded[queue_row]  = {RRM_CTX_W{1'b0}};
      end
    end
  endgenerate

  assign enq_queue = {enq_die, enq_bg};
  assign unlink_queue = ({1'b0, unlink_index} < NODE_INDEX_LIMIT) ? queue_reg[unlink_index] :
      {QUEUE_IDX_W{1'b0}};

  assign enq_tail = tail_padded[enq_queue];
  assign enq_empty = !valid_padded[enq_queue];
  assign pop_next = ({1'b0, pop_index} < NODE_INDEX_LIMIT) ? next_reg[pop_index] :
      {RRM_CTX_W{1'b0}};
  assign unlink_prev = ({1'b0, unlink_index} < NODE_INDEX_LIMIT) ? prev_reg[unlink_index] :
      {RRM_CTX_W{1'b0}};
  assign unlink_next = ({1'b0, unlink_index} < NODE_INDEX_LIMIT) ? next_reg[unlink_index] :
      {RRM_CTX_W{1'b0}};
  assign unlink_is_head = (head_padded[unlink_queue] == unlink_ctx);
  assign unlink_is_tail = (tail_padded[unlink_queue] == unlink_ctx);
  assign pop_next_alias = (pop_next >= FIRST_NODE) ?
      alias_padded[pop_next_slot*RRM_CTX_W+:RRM_CTX_W] : pop_next;
  assign unlink_next_alias = (unlink_next >= FIRST_NODE) ?
      alias_padded[unlink_next_slot*RRM_CTX_W+:RRM_CTX_W] : unlink_next;
  assign link_alias = enq_ctx;

  // POP SELECTION
  // Each die names its queue ahead of the grant, so the picker selects the
  // popped context from these heads with its one-hot grant.
  genvar die;
  generate
    for (die = 0; die < DIE_COUNT; die = die + 1) begin : g_pop_select
      assign pop_select[2*die] = pop_grant[die] && !pop_bg_select[die];
      assign pop_select[2*die+1] = pop_grant[die] && pop_bg_select[die];
      assign die_head[die*RRM_CTX_W+:RRM_CTX_W] = pop_bg_select[die] ? head_alias_reg[2*die+1] :
          head_alias_reg[2*die];
      assign die_head_node[die*RRM_CTX_W+:RRM_CTX_W] = pop_bg_select[die] ? head_reg[2*die+1] :
          head_reg[2*die];
      assign die_head_group[die] = (pop_bg_select[die] ? valid_reg[2*die+1] : valid_reg[2*die]) &&
          (die_head_node[die*RRM_CTX_W+:RRM_CTX_W] >= FIRST_NODE);
    end
  endgenerate

  // DEFERRED HEAD MOVE
  // A pop takes its head in the pick cycle and moves the head to the successor
  // in the next cycle, from registers, so the successor lookup is off the pick
  // path. The membership bit of the popped context is cleared in that cycle
  // too, and the lookup for removals masks it until then. The picked die is
  // busy in that cycle and cannot pop again. A removal on that die waits for
  // the move (pop_busy), and an enqueue to the queue is merged as with a pop in
  // the same cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      pop_move_reg <= 1'b0;
      pop_busy_reg <= {DIE_COUNT{1'b0}};
    end else begin
      pop_move_reg <= pop_valid;
      pop_busy_reg <= {DIE_COUNT{pop_valid}} & pop_grant;
    end
  end

  always @(posedge clk) begin
    if (pop_valid) begin
      pop_move_select_reg <= pop_select;
    end
  end

  // The head of the popped queue still holds the popped context in this cycle.
  integer move_queue;
  always @(*) begin
    pop_move_head = {RRM_CTX_W{1'b0}};
    for (move_queue = 0; move_queue < QUEUES; move_queue = move_queue + 1) begin
      pop_move_head = pop_move_head | ({RRM_CTX_W{pop_move_select_reg[move_queue]}} &
          head_reg[move_queue]);
    end
  end

  assign pop_busy = pop_busy_reg;

  // The head's prev and the tail's next are never read, so pop and enqueue
  // leave them stale. The caller never unlinks on a die whose head moves or
  // that enqueues in the same cycle.

  // RECORDS AND LINKS
  always @(posedge clk) begin
    if (enq_valid) begin
      queue_reg[enq_ctx[NODE_IDX_W-1:0]] <= enq_queue;
      gen_reg[enq_index] <= enq_gen;
      step_reg[enq_index] <= enq_step;
    end
    if (link_valid) begin
      prev_reg[link_index]  <= enq_tail;
      queue_reg[link_index] <= enq_queue;
      if (!enq_empty) begin
        next_reg[enq_tail[NODE_IDX_W-1:0]] <= link_node;
      end
    end
    if (unlink_valid && !unlink_is_head) begin
      next_reg[unlink_prev[NODE_IDX_W-1:0]] <= unlink_next;
    end
    if (unlink_valid && !unlink_is_tail) begin
      prev_reg[unlink_next[NODE_IDX_W-1:0]] <= unlink_prev;
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < GRP_COUNT; slot = slot + 1) begin : g_alias
      always @(posedge clk) begin
        if (link_valid && (link_node == FIRST_NODE + slot)) begin
          alias_reg[slot] <= link_alias;
        end
      end
    end
  endgenerate

  // MEMBERSHIP
  always @(posedge clk) begin
    if (!rst_n) begin
      queued_reg <= {NODE_TOTAL{1'b0}};
    end else begin
      if (pop_move_reg) begin
        queued_reg[pop_index] <= 1'b0;
      end
      if (unlink_valid) begin
        queued_reg[unlink_index] <= 1'b0;
      end
      if (link_valid) begin
        queued_reg[link_index] <= 1'b1;
      end
    end
  end

  // HEADS AND TAILS
  // Each queue compares its own head and tail, with each other and with the
  // unlinked context, so its write enables need no mux through all queues.
  genvar queue;
  generate
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin : g_queue
      wire enq_hit;
      wire pop_hit;
      wire unlink_hit;
      wire unlink_head;
      wire unlink_tail;
      wire single;

      assign enq_hit = link_valid && (enq_queue == queue);
      assign pop_hit = pop_move_reg && pop_move_select_reg[queue];
      assign unlink_hit = unlink_valid && (unlink_queue == queue);
      assign unlink_head = (head_reg[queue] == unlink_ctx);
      assign unlink_tail = (tail_reg[queue] == unlink_ctx);
      assign single = (head_reg[queue] == tail_reg[queue]);

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg[queue] <= 1'b0;
        end else begin
          if (unlink_hit) begin
            if (unlink_head && unlink_tail) begin
              valid_reg[queue] <= 1'b0;
            end else begin
              if (unlink_head) begin
                head_reg[queue]       <= unlink_next;
                head_alias_reg[queue] <= unlink_next_alias;
              end
              if (unlink_tail) begin
                tail_reg[queue] <= unlink_prev;
              end
            end
          end

          if (pop_hit) begin
            if (single) begin
              valid_reg[queue] <= 1'b0;
            end else begin
              head_reg[queue]       <= pop_next;
              head_alias_reg[queue] <= pop_next_alias;
            end
          end

          // Enqueue last, so a pop of the only entry in the same cycle leaves the new one.
          if (enq_hit) begin
            valid_reg[queue] <= 1'b1;
            tail_reg[queue]  <= link_node;
            if (!valid_reg[queue] || (pop_hit && single)) begin
              head_reg[queue]       <= link_node;
              head_alias_reg[queue] <= link_alias;
            end
          end
        end
      end
    end
  endgenerate

  // LOOKUP
  // A removal looks up a context, and a group unlink its node. A member's
  // record names its group's queue.
  wire [NODE_IDX_W-1:0] look_node;
  wire [NODE_IDX_W-1:0] accept_node;

  assign look_node = look_ctx[NODE_IDX_W-1:0];
  assign accept_node = accept_ctx[NODE_IDX_W-1:0];
  assign accept_die = ({1'b0, accept_node} < CTX_NODE_LIMIT) ?
      queue_reg[accept_node][QUEUE_IDX_W-1:1] : {DIE_IDX_W{1'b0}};
  assign look_die = ({1'b0, look_node} < NODE_INDEX_LIMIT) ?
      queue_reg[look_node][QUEUE_IDX_W-1:1] : {DIE_IDX_W{1'b0}};
  assign look_queued = ({1'b0, look_node} < NODE_INDEX_LIMIT) ?
      (queued_reg[look_node] && !(pop_move_reg && (pop_move_head == look_ctx))) : 1'b0;
  assign look_gen = ({1'b0, look_index} < CTX_LIMIT) ? gen_reg[look_index] : {RRM_GEN_W{1'b0}};
  assign look_step = ({1'b0, look_index} < CTX_LIMIT) ? step_reg[look_index] : {RRM_STEP_W{1'b0}};

  // PER-DIE VIEW
  generate
    for (die = 0; die < DIE_COUNT; die = die + 1) begin : g_die
      assign host_valid[die] = valid_reg[2*die];
      assign bg_valid[die]   = valid_reg[2*die+1];
    end
  endgenerate

endmodule
