// Enqueue slot of the die scheduler, shared by first steps and policy steps.
`include "rrm_widths.vh"

module rrm_die_enqueue #(
    parameter integer DIE_COUNT = 128,
    parameter integer CTX_TOTAL = 272,
    parameter integer GRP_COUNT = 128,
    parameter integer DIE_IDX_W = (DIE_COUNT > 1) ? $clog2(DIE_COUNT) : 1,
    parameter integer CTX_IDX_W = $clog2(CTX_TOTAL)
) (
    input wire clk,
    input wire rst_n,

    // DESCRIPTOR PLANES
    input  wire                    desc_wr_valid,
    input  wire [  `RRM_CTX_W-1:0] desc_wr_ctx,
    input  wire [`RRM_PLANE_W-1:0] desc_wr_plane,
    output wire [`RRM_PLANE_W-1:0] result_plane,

    // FIRST STEPS FROM THE LOOKUP
    input  wire                        result_valid,
    input  wire [      `RRM_CTX_W-1:0] result_ctx,
    input  wire [      `RRM_GEN_W-1:0] result_gen,
    input  wire [      `RRM_DIE_W-1:0] result_die,
    input  wire                        result_host,
    input  wire [       `RRM_PT_W-1:0] result_pt,
    input  wire [   `RRM_CW_COUNT-1:0] result_cwmask,
    input  wire                        result_hit,
    input  wire                        result_grp,
    input  wire [      `RRM_GRP_W-1:0] result_grp_slot,
    input  wire [`RRM_GRP_PLACE_W-1:0] result_grp_place,
    output wire                        first_room,

    // POLICY STEPS
    input  wire                        step_valid,
    output wire                        step_ready,
    input  wire [      `RRM_CTX_W-1:0] step_ctx,
    input  wire [      `RRM_GEN_W-1:0] step_gen,
    input  wire [     `RRM_STEP_W-1:0] step_num,
    input  wire [      `RRM_DIE_W-1:0] step_die,
    input  wire                        step_host,
    input  wire [       `RRM_PT_W-1:0] step_pt,
    input  wire [  `RRM_OFFSETS_W-1:0] step_offsets,
    input  wire [   `RRM_CW_COUNT-1:0] step_mask,
    input  wire [   `RRM_CW_COUNT-1:0] step_syn_mask,
    input  wire                        step_soft,
    input  wire [    `RRM_SENSE_W-1:0] step_senses,
    input  wire [    `RRM_SLOTS_W-1:0] step_slots,
    input  wire [`RRM_SLOT_GENS_W-1:0] step_slot_gens,

    // DIE AND CONTEXT IN THE REMOVAL STAGE
    input wire                  block_valid,
    input wire [ DIE_IDX_W-1:0] block_die,
    input wire [`RRM_CTX_W-1:0] block_ctx,

    // REMOVALS WAITING FOR THEIR STEP
    input wire                  pend_set_valid,
    input wire [`RRM_CTX_W-1:0] pend_set_ctx,
    input wire [`RRM_GEN_W-1:0] pend_set_gen,

    // STEPS DROPPED FOR A WAITING REMOVAL
    input  wire                   drop_ready,
    output wire                   drop_valid,
    output wire [ `RRM_CTX_W-1:0] drop_ctx,
    output wire [ `RRM_GEN_W-1:0] drop_gen,
    output wire [`RRM_STEP_W-1:0] drop_step,

    input wire [`RRM_FIRST_AGE_W-1:0] cfg_first_age,

    // GROUPS WHOSE STEP HAS ENDED
    input wire [GRP_COUNT-1:0] slot_ended,

    // LINK AND GROUP JOIN
    output wire                        link_valid,
    output wire [      `RRM_CTX_W-1:0] link_node,
    output wire                        join_valid,
    output wire                        join_live,
    output wire [      `RRM_GRP_W-1:0] join_slot,
    output wire [`RRM_GRP_PLACE_W-1:0] join_place,

    // ENQUEUE
    output wire                        enq_valid,
    output wire                        enq_first,
    output wire                        enq_hit,
    output wire [      `RRM_CTX_W-1:0] enq_ctx,
    output wire [       DIE_IDX_W-1:0] enq_die,
    output wire                        enq_bg,
    output wire [      `RRM_GEN_W-1:0] enq_gen,
    output wire [     `RRM_STEP_W-1:0] enq_step,
    output wire [    `RRM_PLANE_W-1:0] enq_plane,
    output wire [       `RRM_PT_W-1:0] enq_pt,
    output wire [  `RRM_OFFSETS_W-1:0] enq_offsets,
    output wire [   `RRM_CW_COUNT-1:0] enq_mask,
    output wire [   `RRM_CW_COUNT-1:0] enq_syn_mask,
    output wire                        enq_soft,
    output wire [    `RRM_SENSE_W-1:0] enq_senses,
    output wire [    `RRM_SLOTS_W-1:0] enq_slots,
    output wire [`RRM_SLOT_GENS_W-1:0] enq_slot_gens
);

  `include "rrm_defs.vh"

  // FIRST-STEP BUFFER WORD
  localparam integer FB_CTX_LSB = 0;
  localparam integer FB_GEN_LSB = FB_CTX_LSB + RRM_CTX_W;
  localparam integer FB_DIE_LSB = FB_GEN_LSB + RRM_GEN_W;
  localparam integer FB_HOST_BIT = FB_DIE_LSB + RRM_DIE_W;
  localparam integer FB_PT_LSB = FB_HOST_BIT + 1;
  localparam integer FB_MASK_LSB = FB_PT_LSB + RRM_PT_W;
  localparam integer FB_HIT_BIT = FB_MASK_LSB + RRM_CW_COUNT;
  localparam integer FB_GRP_BIT = FB_HIT_BIT + 1;
  localparam integer FB_SLOT_LSB = FB_GRP_BIT + 1;
  localparam integer FB_PLACE_LSB = FB_SLOT_LSB + RRM_GRP_W;
  localparam integer FB_W = FB_PLACE_LSB + RRM_GRP_PLACE_W;
  localparam integer FB_DEPTH = 8;
  localparam integer FB_LEVEL_W = $clog2(FB_DEPTH + 1);
  localparam integer FB_ROOM = 4;
  localparam integer INDEX_SPAN = 1 << RRM_CTX_W;
  localparam integer PAD_W = INDEX_SPAN - CTX_TOTAL;
  localparam integer GRP_SPAN = 1 << RRM_GRP_W;
  localparam [RRM_CTX_W-1:0] FIRST_NODE = CTX_TOTAL[RRM_CTX_W-1:0];
  localparam [CTX_IDX_W:0] CTX_LIMIT = CTX_TOTAL[CTX_IDX_W:0];

  wire                        fb_in_ready;
  wire                        fb_valid;
  wire [            FB_W-1:0] fb_data;
  wire [      FB_LEVEL_W-1:0] fb_level;
  wire [            FB_W-1:0] result_word;
  wire [            FB_W-1:0] front_word;
  wire [       RRM_CTX_W-1:0] front_ctx;
  wire [       RRM_GEN_W-1:0] front_gen;
  wire                        fb_push;
  wire                        fb_pop;
  wire                        front_valid;
  wire                        first_drop;
  wire                        first_blocked;
  wire                        step_drop;
  wire                        step_blocked;
  wire                        first_candidate;
  wire                        step_aged;
  wire                        take_step;
  wire                        take_first;
  wire                        take_result;
  wire                        take_drop;
  reg  [`RRM_FIRST_AGE_W-1:0] step_age_reg;

  assign result_word = {
    result_grp_place,
    result_grp_slot,
    result_grp,
    result_hit,
    result_cwmask,
    result_pt,
    result_host,
    result_die,
    result_gen,
    result_ctx
  };

  // First steps keep their order, so a result waits behind the buffer.
  assign front_word = fb_valid ? fb_data : result_word;
  assign front_valid = fb_valid || result_valid;
  assign front_ctx = front_word[FB_CTX_LSB+:RRM_CTX_W];
  assign front_gen = front_word[FB_GEN_LSB+:RRM_GEN_W];

  // PENDING REMOVALS
  // A removal that found no step of its job leaves a bit here, and the job's
  // next step is dropped on arrival. Any step of the context clears the bit,
  // so a bit left by a job whose step had already ended dies with the next
  // allocation's first step, which carries a newer generation.
  reg  [          CTX_TOTAL-1:0] pend_reg;
  reg  [          RRM_GEN_W-1:0] pend_gen_reg  [0:CTX_TOTAL-1];
  wire [RRM_GEN_W*CTX_TOTAL-1:0] pend_gen_flat;

  genvar index;
  generate
    for (index = 0; index < CTX_TOTAL; index = index + 1) begin : g_pend_gen
      assign pend_gen_flat[index*RRM_GEN_W+:RRM_GEN_W] = pend_gen_reg[index];
    end
  endgenerate

  // Padded copies let a 9-bit context index the bits without running off their end.
  wire [          INDEX_SPAN-1:0] pend_padded;
  wire [RRM_GEN_W*INDEX_SPAN-1:0] pend_gen_padded;

  assign pend_padded = {{PAD_W{1'b0}}, pend_reg};
  assign pend_gen_padded = {{(RRM_GEN_W * PAD_W) {1'b0}}, pend_gen_flat};

  assign step_drop = pend_padded[step_ctx] &&
      (pend_gen_padded[step_ctx*RRM_GEN_W+:RRM_GEN_W] == step_gen);
  assign first_drop = pend_padded[front_ctx] &&
      (pend_gen_padded[front_ctx*RRM_GEN_W+:RRM_GEN_W] == front_gen);

  // SLOT CHOICE
  // The removal stage holds off steps of its die and of its context, and a
  // step to be dropped waits while the previous drop answer is still out.
  assign first_blocked = (block_valid && ((front_word[FB_DIE_LSB+:DIE_IDX_W] == block_die) ||
      (front_ctx == block_ctx))) || (first_drop && !drop_ready);
  assign step_blocked = (block_valid && ((step_die[DIE_IDX_W-1:0] == block_die) ||
      (step_ctx == block_ctx))) || (step_drop && !drop_ready);

  assign first_candidate = front_valid && !first_blocked;
  assign step_aged = (step_age_reg >= cfg_first_age);
  assign step_ready = !step_blocked && (step_aged || !first_candidate);
  assign take_step = step_valid && step_ready;
  assign take_first = first_candidate && !take_step;
  assign take_result = take_first && !fb_valid;
  assign fb_pop = take_first && fb_valid;
  assign fb_push = result_valid && !take_result;
  assign first_room = ((FB_DEPTH[FB_LEVEL_W-1:0] - fb_level) >= FB_ROOM[FB_LEVEL_W-1:0]);
  assign take_drop = take_step ? step_drop : (take_first && first_drop);

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_reg <= {CTX_TOTAL{1'b0}};
    end else begin
      if (take_step) begin
        pend_reg[step_ctx[CTX_IDX_W-1:0]] <= 1'b0;
      end
      if (take_first) begin
        pend_reg[front_ctx[CTX_IDX_W-1:0]] <= 1'b0;
      end
      if (pend_set_valid) begin
        pend_reg[pend_set_ctx[CTX_IDX_W-1:0]] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (pend_set_valid) begin
      pend_gen_reg[pend_set_ctx[CTX_IDX_W-1:0]] <= pend_set_gen;
    end
  end

  // POLICY STEP AGE
  always @(posedge clk) begin
    if (!rst_n) begin
      step_age_reg <= {`RRM_FIRST_AGE_W{1'b0}};
    end else if (!step_valid || step_ready) begin
      step_age_reg <= {`RRM_FIRST_AGE_W{1'b0}};
    end else if (step_age_reg != {`RRM_FIRST_AGE_W{1'b1}}) begin
      step_age_reg <= step_age_reg + 1'b1;
    end
  end

  // FIRST-STEP BUFFER
  rrm_fifo #(
      .WIDTH(FB_W),
      .DEPTH(FB_DEPTH)
  ) u_first_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fb_push),
      .in_ready (fb_in_ready),
      .in_data  (result_word),
      .out_valid(fb_valid),
      .out_ready(fb_pop),
      .out_data (fb_data),
      .level    (fb_level)
  );

  // PLANE OF EACH CONTEXT
  reg [RRM_PLANE_W-1:0] plane_reg[0:CTX_TOTAL-1];

  always @(posedge clk) begin
    if (desc_wr_valid) begin
      plane_reg[desc_wr_ctx[CTX_IDX_W-1:0]] <= desc_wr_plane;
    end
  end

  // GROUP MEMBERS
  // The first member links its group's node, even when its own step is
  // dropped, so that later members have a place in the queue. A member whose
  // group has already ended its step runs singly.
  wire                       front_grp;
  wire [      RRM_GRP_W-1:0] front_slot;
  wire [RRM_GRP_PLACE_W-1:0] front_place;
  wire [       GRP_SPAN-1:0] ended_padded;
  wire                       front_member;

  assign front_grp = take_first && front_word[FB_GRP_BIT];
  assign front_slot = front_word[FB_SLOT_LSB+:RRM_GRP_W];
  assign front_place = front_word[FB_PLACE_LSB+:RRM_GRP_PLACE_W];
  assign ended_padded = {{(GRP_SPAN - GRP_COUNT) {1'b0}}, slot_ended};
  assign front_member = front_grp && !ended_padded[front_slot];

  assign join_valid = front_member;
  assign join_live = !take_drop;
  assign join_slot = front_slot;
  assign join_place = front_place;
  assign link_valid = front_member ? (front_place == {RRM_GRP_PLACE_W{1'b0}}) : enq_valid;
  assign link_node = front_member ? FIRST_NODE + {{(RRM_CTX_W - RRM_GRP_W) {1'b0}}, front_slot} :
      enq_ctx;

  // ENQUEUE RECORD
  // A first step reads its offsets from the first-read array at issue, so its
  // offsets field in the step store is left as the policy port drives it.
  assign enq_valid = (take_step || take_first) && !take_drop;
  assign enq_first = take_first && !take_drop;
  assign enq_hit = front_word[FB_HIT_BIT];
  assign enq_ctx = take_step ? step_ctx : front_ctx;
  assign enq_die = take_step ? step_die[DIE_IDX_W-1:0] : front_word[FB_DIE_LSB+:DIE_IDX_W];
  assign enq_bg = take_step ? !step_host : !front_word[FB_HOST_BIT];
  assign enq_gen = take_step ? step_gen : front_gen;
  assign enq_step = take_step ? step_num : {RRM_STEP_W{1'b0}};
  assign result_plane = ({1'b0, result_ctx[CTX_IDX_W-1:0]} < CTX_LIMIT) ?
      plane_reg[result_ctx[CTX_IDX_W-1:0]] : {RRM_PLANE_W{1'b0}};
  assign enq_plane = ({1'b0, enq_ctx[CTX_IDX_W-1:0]} < CTX_LIMIT) ?
      plane_reg[enq_ctx[CTX_IDX_W-1:0]] : {RRM_PLANE_W{1'b0}};
  assign enq_pt = take_step ? step_pt : front_word[FB_PT_LSB+:RRM_PT_W];
  assign enq_offsets = step_offsets;
  assign enq_mask = take_step ? step_mask : front_word[FB_MASK_LSB+:RRM_CW_COUNT];
  assign enq_syn_mask = take_step ? step_syn_mask : {RRM_CW_COUNT{1'b0}};
  assign enq_soft = take_step && step_soft;
  assign enq_senses = take_step ? step_senses : {RRM_SENSE_W{1'b0}};
  assign enq_slots = take_step ? step_slots : {(RRM_CW_COUNT * RRM_SLOT_W) {1'b0}};
  assign enq_slot_gens = take_step ? step_slot_gens : {(RRM_CW_COUNT * RRM_SLOTGEN_W) {1'b0}};

  // DROP ANSWER
  assign drop_valid = take_drop;
  assign drop_ctx = enq_ctx;
  assign drop_gen = enq_gen;
  assign drop_step = enq_step;

endmodule
