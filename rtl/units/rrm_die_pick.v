// Die picker, issue stage and op request register of the die scheduler.
`include "rrm_widths.vh"

module rrm_die_pick #(
    parameter integer DIE_COUNT = 128,
    parameter integer CTX_TOTAL = 272,
    parameter integer DIE_IDX_W = (DIE_COUNT > 1) ? $clog2(DIE_COUNT) : 1,
    parameter integer CTX_IDX_W = $clog2(CTX_TOTAL)
) (
    input wire clk,
    input wire rst_n,

    // DESCRIPTOR BANK AND PLANE
    input wire                    desc_wr_valid,
    input wire [  `RRM_CTX_W-1:0] desc_wr_ctx,
    input wire                    desc_wr_bank,
    input wire [`RRM_PLANE_W-1:0] desc_wr_plane,

    // TABLE WRITES
    input wire                       tbl_wr_valid,
    input wire                       tbl_wr_bank,
    input wire [`RRM_APB_ADDR_W-1:0] tbl_wr_addr,
    input wire [`RRM_APB_DATA_W-1:0] tbl_wr_data,

    // ENQUEUE RECORD
    input wire                        enq_valid,
    input wire                        enq_first,
    input wire [      `RRM_CTX_W-1:0] enq_ctx,
    input wire [      `RRM_GEN_W-1:0] enq_gen,
    input wire [     `RRM_STEP_W-1:0] enq_step,
    input wire [       `RRM_PT_W-1:0] enq_pt,
    input wire [  `RRM_OFFSETS_W-1:0] enq_offsets,
    input wire [   `RRM_CW_COUNT-1:0] enq_mask,
    input wire [   `RRM_CW_COUNT-1:0] enq_syn_mask,
    input wire                        enq_soft,
    input wire [    `RRM_SENSE_W-1:0] enq_senses,
    input wire [    `RRM_SLOTS_W-1:0] enq_slots,
    input wire [`RRM_SLOT_GENS_W-1:0] enq_slot_gens,

    // FIRST-READ OFFSETS, A CYCLE AFTER THE LOOKUP RESULT
    input wire                      first_valid,
    input wire [    `RRM_CTX_W-1:0] first_ctx,
    input wire [`RRM_OFFSETS_W-1:0] first_offsets,

    // DIE STATE
    input wire [DIE_COUNT-1:0] own_state,
    input wire [DIE_COUNT-1:0] pipe_state,
    input wire [DIE_COUNT-1:0] wait_state,
    input wire [DIE_COUNT-1:0] out_of_service,
    input wire [DIE_COUNT-1:0] taint_state,
    input wire [DIE_COUNT-1:0] fresh_state,
    input wire [DIE_COUNT-1:0] restore_request,
    input wire [DIE_COUNT-1:0] burst_full,
    input wire [DIE_COUNT-1:0] phase_state,
    input wire [DIE_COUNT-1:0] nonzero_known,
    input wire [DIE_COUNT-1:0] host_valid,
    input wire [DIE_COUNT-1:0] bg_valid,
    input wire [DIE_COUNT-1:0] rm_block,

    // PICK
    output wire                            pick_fire,
    output wire [           DIE_COUNT-1:0] pick_grant,
    output wire [           DIE_COUNT-1:0] pick_bg_select,
    output wire [           DIE_COUNT-1:0] pick_new_select,
    output wire [           DIE_COUNT-1:0] pick_restore_select,
    output wire [           DIE_COUNT-1:0] pick_drain_select,
    output wire                            pop_valid,
    input  wire [DIE_COUNT*`RRM_CTX_W-1:0] die_head,
    input  wire [DIE_COUNT*`RRM_CTX_W-1:0] own_ctx,

    // ISSUE STAGE
    output wire                        issue_valid,
    output wire [       DIE_IDX_W-1:0] issue_die,
    output wire [      `RRM_CTX_W-1:0] issue_ctx,
    output wire                        issue_restore,
    output wire                        issue_is_job,
    output wire                        issue_done,
    output wire                        issue_op_fire,
    output wire                        issue_release,
    output wire [  `RRM_OP_TYPE_W-1:0] issue_type,
    output wire [      `RRM_GEN_W-1:0] issue_gen,
    output wire [     `RRM_STEP_W-1:0] issue_step,
    output wire                        issue_soft,
    output wire [   `RRM_CW_COUNT-1:0] issue_mask,
    output wire [    `RRM_SENSE_W-1:0] issue_senses,
    output wire [      `RRM_SEQ_W-1:0] issue_seq,
    output wire [`RRM_USEC_PORT_W-1:0] issue_deadline,
    output wire [     `RRM_LEVELS-1:0] issue_level_mask,
    output wire [  `RRM_OFFSETS_W-1:0] issue_offsets,

    // RECORD OF THE ISSUE DIE
    input wire [    `RRM_SENSE_W-1:0] issue_die_sense,
    input wire [   `RRM_CW_IDX_W-1:0] issue_die_codeword,
    input wire [      `RRM_SEQ_W-1:0] issue_die_seq,
    input wire [`RRM_USEC_PORT_W-1:0] issue_die_deadline,
    input wire                        issue_die_data_out,
    input wire                        issue_die_issued,

    // TRACKER
    input  wire                      issue_match,
    output wire                      issue_set_valid,
    output wire [   `RRM_LEVELS-1:0] issue_set_mask,
    output wire [`RRM_OFFSETS_W-1:0] issue_set_offsets,

    // ISSUE EVENTS
    output wire                        issue_ev_valid,
    input  wire                        issue_ev_grant,
    output wire [      `RRM_CTX_W-1:0] issue_ev_ctx,
    output wire [      `RRM_GEN_W-1:0] issue_ev_gen,
    output wire [     `RRM_STEP_W-1:0] issue_ev_step,
    output wire [`RRM_USEC_PORT_W-1:0] issue_ev_deadline,
    output wire                        issue_ev_data_out,
    output wire                        issue_ev_issued,
    output wire [ `RRM_STEP_RES_W-1:0] issue_ev_result,

    // OP REQUESTS
    output wire                        opq_valid,
    input  wire                        opq_ready,
    output wire [      `RRM_CTX_W-1:0] opq_ctx,
    output wire [      `RRM_GEN_W-1:0] opq_gen,
    output wire [      `RRM_SEQ_W-1:0] opq_seq,
    output wire [  `RRM_OP_TYPE_W-1:0] opq_type,
    output wire [      `RRM_DIE_W-1:0] opq_die,
    output wire [    `RRM_PLANE_W-1:0] opq_plane,
    output wire [       `RRM_PT_W-1:0] opq_pt,
    output wire                        opq_bank,
    output wire [     `RRM_STEP_W-1:0] opq_step,
    output wire [  `RRM_OFFSETS_W-1:0] opq_offsets,
    output wire [   `RRM_CW_COUNT-1:0] opq_mask,
    output wire [   `RRM_CW_COUNT-1:0] opq_syn_mask,
    output wire                        opq_soft,
    output wire [     `RRM_SLOT_W-1:0] opq_slot,
    output wire [  `RRM_SLOTGEN_W-1:0] opq_slot_gen,
    output wire [    `RRM_SENSE_W-1:0] opq_sense,
    output wire [`RRM_USEC_PORT_W-1:0] opq_deadline,

    // DRAIN TIME OF THE COMMAND BUILDER
    input wire [`RRM_DRAIN_W-1:0] cmd_drain,

    // CONFIGURATION AND TIME
    input wire                        active_bank,
    input wire [`RRM_FIRST_AGE_W-1:0] cfg_first_age,
    input wire [`RRM_USEC_PORT_W-1:0] cfg_dec_deadline,
    input wire                        cfg_auto_restore,
    input wire [`RRM_USEC_PORT_W-1:0] usec_low
);

  `include "rrm_defs.vh"

  // STEP STORE WORD
  localparam integer ST_OFFSETS_LSB = 0;
  localparam integer ST_MASK_LSB = ST_OFFSETS_LSB + RRM_OFFSETS_W;
  localparam integer ST_SYN_LSB = ST_MASK_LSB + RRM_CW_COUNT;
  localparam integer ST_STEP_LSB = ST_SYN_LSB + RRM_CW_COUNT;
  localparam integer ST_SOFT_BIT = ST_STEP_LSB + RRM_STEP_W;
  localparam integer ST_SENSES_LSB = ST_SOFT_BIT + 1;
  localparam integer ST_SLOTS_LSB = ST_SENSES_LSB + RRM_SENSE_W;
  localparam integer ST_SLOTGENS_LSB = ST_SLOTS_LSB + RRM_CW_COUNT * RRM_SLOT_W;
  localparam integer ST_PT_LSB = ST_SLOTGENS_LSB + RRM_CW_COUNT * RRM_SLOTGEN_W;
  localparam integer ST_GEN_LSB = ST_PT_LSB + RRM_PT_W;
  localparam integer ST_FIRST_BIT = ST_GEN_LSB + RRM_GEN_W;
  localparam integer ST_W = ST_FIRST_BIT + 1;
  localparam [CTX_IDX_W:0] CTX_LIMIT = CTX_TOTAL[CTX_IDX_W:0];

  // ISSUE KINDS
  localparam integer KIND_W = 2;
  localparam [KIND_W-1:0] KIND_NEW = 2'd0;
  localparam [KIND_W-1:0] KIND_CONT = 2'd1;
  localparam [KIND_W-1:0] KIND_RESTORE = 2'd2;
  localparam [KIND_W-1:0] KIND_DRAIN = 2'd3;

  // DRAIN LIMIT
  // Cycles from a pick until m_op has sent everything picked so far, with one beat per
  // cycle and each op no earlier than its stage allows. A first op picked in the next
  // cycle reaches m_op in cycle 10 of its request budget while this is seven or less. The
  // limit is six, because a full command builder can stall the issue stage for a cycle
  // and a first op that misses that cycle may also lose one to another first op.
  localparam integer DRAIN_W = 4;
  localparam [DRAIN_W-1:0] DRAIN_LIMIT = 4'd6;
  localparam [DRAIN_W-1:0] OPQ_AT = 4'd2;
  localparam [DRAIN_W-1:0] ISSUE_AT = 4'd3;
  localparam [DRAIN_W-1:0] PICK_AT = 4'd4;
  localparam [DRAIN_W-1:0] BEAT_ONE = 4'd1;
  localparam [DRAIN_W-1:0] BEAT_TWO = 4'd2;

  localparam [RRM_LEVELS-1:0] ALL_LEVELS = {RRM_LEVELS{1'b1}};
  localparam [RRM_SEQ_W-1:0] SEQ_ONE = 1;

  // DESCRIPTOR BANK AND LEVEL MAP

  reg  [          CTX_TOTAL-1:0] bank_reg;
  reg  [        RRM_PLANE_W-1:0] plane_reg[0:CTX_TOTAL-1];
  wire [RRM_LEVELS*RRM_PT_W-1:0] level_pt [          0:1];

  always @(posedge clk) begin
    if (desc_wr_valid) begin
      bank_reg[desc_wr_ctx[CTX_IDX_W-1:0]]  <= desc_wr_bank;
      plane_reg[desc_wr_ctx[CTX_IDX_W-1:0]] <= desc_wr_plane;
    end
  end

  genvar level;
  generate
    for (level = 0; level < RRM_LEVELS; level = level + 1) begin : g_level_map
      localparam [15:0] LEVEL_ADDR = RRM_TBL_LEVEL_MAP + 4 * level;
      reg [RRM_PT_W-1:0] bank0_reg;
      reg [RRM_PT_W-1:0] bank1_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          bank0_reg <= {RRM_PT_W{1'b0}};
          bank1_reg <= {RRM_PT_W{1'b0}};
        end else if (tbl_wr_valid && (tbl_wr_addr == LEVEL_ADDR)) begin
          if (tbl_wr_bank) begin
            bank1_reg <= tbl_wr_data[RRM_LMAP_PT_LSB+:RRM_PT_W];
          end else begin
            bank0_reg <= tbl_wr_data[RRM_LMAP_PT_LSB+:RRM_PT_W];
          end
        end
      end

      assign level_pt[0][level*RRM_PT_W+:RRM_PT_W] = bank0_reg;
      assign level_pt[1][level*RRM_PT_W+:RRM_PT_W] = bank1_reg;
    end
  endgenerate

  // STEP STORE

  wire [     ST_W-1:0] enq_word;
  wire                 store_rd_en;
  wire [RRM_CTX_W-1:0] store_rd_ctx;
  wire [     ST_W-1:0] store_rd_data;

  assign enq_word = {
    enq_first,
    enq_gen,
    enq_pt,
    enq_slot_gens,
    enq_slots,
    enq_senses,
    enq_soft,
    enq_step,
    enq_syn_mask,
    enq_mask,
    enq_offsets
  };

  rrm_ram_1r1w #(
      .WIDTH (ST_W),
      .DEPTH (CTX_TOTAL),
      .ADDR_W(CTX_IDX_W)
  ) u_step_store (
      .clk    (clk),
      .rd_en  (store_rd_en),
      .rd_addr(store_rd_ctx[CTX_IDX_W-1:0]),
      .rd_data(store_rd_data),
      .wr_en  (enq_valid),
      .wr_addr(enq_ctx[CTX_IDX_W-1:0]),
      .wr_data(enq_word)
  );

  // FIRST-READ OFFSETS
  // The offsets of a first step arrive a cycle after its enqueue, in the cycle
  // of its earliest pick, and are written here by first_valid alone. A read in
  // the write cycle returns the old word, so the write of that cycle is kept
  // beside the read and replaces the word when the contexts match.
  wire [RRM_OFFSETS_W-1:0] first_rd_data;
  reg                      bypass_valid_reg;
  reg  [    RRM_CTX_W-1:0] bypass_ctx_reg;
  reg  [RRM_OFFSETS_W-1:0] bypass_offsets_reg;
  wire                     bypass_hit;
  wire [RRM_OFFSETS_W-1:0] issue_first_offsets;

  rrm_ram_1r1w #(
      .WIDTH (RRM_OFFSETS_W),
      .DEPTH (CTX_TOTAL),
      .ADDR_W(CTX_IDX_W)
  ) u_first_store (
      .clk    (clk),
      .rd_en  (store_rd_en),
      .rd_addr(store_rd_ctx[CTX_IDX_W-1:0]),
      .rd_data(first_rd_data),
      .wr_en  (first_valid),
      .wr_addr(first_ctx[CTX_IDX_W-1:0]),
      .wr_data(first_offsets)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      bypass_valid_reg <= 1'b0;
    end else if (store_rd_en) begin
      bypass_valid_reg <= first_valid;
    end
  end

  always @(posedge clk) begin
    if (store_rd_en) begin
      bypass_ctx_reg     <= first_ctx;
      bypass_offsets_reg <= first_offsets;
    end
  end

  // STAGE REGISTERS

  reg                         issue_valid_reg;
  reg  [       DIE_IDX_W-1:0] issue_die_reg;
  reg  [       RRM_CTX_W-1:0] issue_ctx_reg;
  reg  [          KIND_W-1:0] issue_kind_reg;
  reg                         issue_two_reg;

  reg                         opq_valid_reg;
  reg                         opq_two_reg;
  reg  [       RRM_CTX_W-1:0] opq_ctx_reg;
  reg  [       RRM_GEN_W-1:0] opq_gen_reg;
  reg  [       RRM_SEQ_W-1:0] opq_seq_reg;
  reg  [   RRM_OP_TYPE_W-1:0] opq_type_reg;
  reg  [       DIE_IDX_W-1:0] opq_die_reg;
  reg  [     RRM_PLANE_W-1:0] opq_plane_reg;
  reg  [        RRM_PT_W-1:0] opq_pt_reg;
  reg                         opq_bank_reg;
  reg  [      RRM_STEP_W-1:0] opq_step_reg;
  reg  [   RRM_OFFSETS_W-1:0] opq_offsets_reg;
  reg  [    RRM_CW_COUNT-1:0] opq_mask_reg;
  reg  [    RRM_CW_COUNT-1:0] opq_syn_mask_reg;
  reg                         opq_soft_reg;
  reg  [      RRM_SLOT_W-1:0] opq_slot_reg;
  reg  [   RRM_SLOTGEN_W-1:0] opq_slot_gen_reg;
  reg  [     RRM_SENSE_W-1:0] opq_sense_reg;
  reg  [ RRM_USEC_PORT_W-1:0] opq_deadline_reg;

  // PICKER

  wire [       DIE_COUNT-1:0] idle;
  wire [       DIE_COUNT-1:0] use_bg;
  wire [       DIE_COUNT-1:0] queue_any;
  wire [       DIE_COUNT-1:0] restore_want;
  wire [       DIE_COUNT-1:0] eligible_cont;
  wire [       DIE_COUNT-1:0] eligible;
  wire [       DIE_COUNT-1:0] eligible_first;
  wire [       DIE_COUNT-1:0] two_beat;
  wire [       DIE_COUNT-1:0] first_grant;
  wire [       DIE_COUNT-1:0] normal_grant;
  wire [       DIE_COUNT-1:0] grant;
  wire                        first_any;
  wire [       DIE_COUNT-1:0] other_all;
  wire [       DIE_COUNT-1:0] other_one;
  wire                        other_any;
  wire                        other_wait;
  wire                        use_first;
  wire                        pick_cont;
  wire                        pick_restore;
  wire [       DIE_COUNT-1:0] restore_kind;
  wire [       DIE_COUNT-1:0] drain_kind;
  wire [       DIE_COUNT-1:0] new_kind;
  wire [          KIND_W-1:0] pick_kind;
  wire [       RRM_CTX_W-1:0] pick_ctx;
  wire [       DIE_IDX_W-1:0] grant_index;
  reg  [`RRM_FIRST_AGE_W-1:0] first_age_reg;
  wire                        issue_free;
  wire [         DRAIN_W-1:0] drain_opq;
  wire [         DRAIN_W-1:0] drain_issue;
  wire [         DRAIN_W-1:0] drain_pick;
  wire                        room_one;
  wire                        room_two;

  // AUTO-RESTORE COPIES
  // CTRL.auto_restore reaches every die's pick. One copy per group of dies
  // keeps that net short, so the pick starts from a local flop. A write
  // therefore takes effect one cycle after the register changes. The copies
  // are kept apart, because synthesis would otherwise join equal registers.
  localparam integer RESTORE_GROUP = 16;
  localparam integer RESTORE_COPIES = (DIE_COUNT + RESTORE_GROUP - 1) / RESTORE_GROUP;

  (* keep *) reg [RESTORE_COPIES-1:0] auto_restore_reg;
  wire [DIE_COUNT-1:0] auto_restore;

  always @(posedge clk) begin
    if (!rst_n) begin
      auto_restore_reg <= {RESTORE_COPIES{1'b0}};
    end else begin
      auto_restore_reg <= {RESTORE_COPIES{cfg_auto_restore}};
    end
  end

  genvar copy_die;
  generate
    for (copy_die = 0; copy_die < DIE_COUNT; copy_die = copy_die + 1) begin : g_auto_restore
      assign auto_restore[copy_die] = auto_restore_reg[copy_die/RESTORE_GROUP];
    end
  endgenerate

  genvar die;
  generate
    for (die = 0; die < DIE_COUNT; die = die + 1) begin : g_eligible
      assign use_bg[die] = bg_valid[die] && (!host_valid[die] || burst_full[die]);
      assign eligible_first[die] = eligible[die] && idle[die] && fresh_state[die] &&
          !out_of_service[die] && !restore_want[die];
    end
  endgenerate

  assign idle = ~own_state & ~pipe_state & ~wait_state;
  assign queue_any = host_valid | bg_valid;
  assign restore_want = ~out_of_service &
      (restore_request | (auto_restore & nonzero_known & ~queue_any));
  assign eligible_cont = own_state & ~pipe_state & ~wait_state & ~out_of_service;
  assign eligible = (eligible_cont | (idle & (restore_want | queue_any))) & ~rm_block;

  // Drain limit for other picks
  // First ops are never held here, and a drained or tainted job counts as one beat.
  assign two_beat = (eligible_cont & phase_state) | (~eligible_cont & restore_want);
  assign drain_opq = !opq_valid_reg ? {1'b0, cmd_drain} :
      (({1'b0, cmd_drain} > OPQ_AT) ? {1'b0, cmd_drain} : OPQ_AT) +
      (opq_two_reg ? BEAT_TWO : BEAT_ONE);
  assign drain_issue = !issue_valid_reg ? drain_opq :
      ((drain_opq > ISSUE_AT) ? drain_opq : ISSUE_AT) + (issue_two_reg ? BEAT_TWO : BEAT_ONE);
  assign drain_pick = (drain_issue > PICK_AT) ? drain_issue : PICK_AT;
  assign room_one = (drain_pick + BEAT_ONE <= DRAIN_LIMIT);
  assign room_two = (drain_pick + BEAT_TWO <= DRAIN_LIMIT);

  // Other dies held by the drain limit still age the first ops, and once the bound is
  // reached the picker waits for the limit rather than take another first op.
  assign other_all = eligible & ~eligible_first;
  assign other_one = other_all & ~two_beat;
  assign other_wait = |other_all;
  assign use_first = first_any && ((first_age_reg < cfg_first_age) || !other_wait);
  assign grant = use_first ? first_grant : normal_grant;
  assign pick_fire = (use_first || other_any) && issue_free;

  rrm_rr_arb #(
      .N(DIE_COUNT)
  ) u_first_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (eligible_first),
      .advance    (pick_fire && use_first),
      .grant      (first_grant),
      .grant_valid(first_any)
  );

  // Round robin of other picks
  // Every other die, and the one-beat dies alone, are searched from one shared
  // pointer, and the drain limit only selects between the two grants. The drain time
  // of the command builder then reaches the final select and not the search. The
  // result equals one round robin over the dies that have room.
  reg  [DIE_COUNT-1:0] other_mask_reg;
  wire [DIE_COUNT-1:0] all_grant;
  wire [DIE_COUNT-1:0] all_mask_next;
  wire [DIE_COUNT-1:0] one_grant;
  wire [DIE_COUNT-1:0] one_mask_next;

  rrm_rr_search #(
      .N(DIE_COUNT)
  ) u_all_search (
      .request  (other_all),
      .mask     (other_mask_reg),
      .grant    (all_grant),
      .mask_next(all_mask_next)
  );

  rrm_rr_search #(
      .N(DIE_COUNT)
  ) u_one_search (
      .request  (other_one),
      .mask     (other_mask_reg),
      .grant    (one_grant),
      .mask_next(one_mask_next)
  );

  assign normal_grant = room_two ? all_grant : room_one ? one_grant : {DIE_COUNT{1'b0}};
  assign other_any = room_two ? (|other_all) : (room_one && (|other_one));

  always @(posedge clk) begin
    if (!rst_n) begin
      other_mask_reg <= {DIE_COUNT{1'b1}};
    end else if (pick_fire && !use_first) begin
      other_mask_reg <= room_two ? all_mask_next : one_mask_next;
    end
  end

  // Bounded priority of first ops
  always @(posedge clk) begin
    if (!rst_n) begin
      first_age_reg <= {`RRM_FIRST_AGE_W{1'b0}};
    end else if (pick_fire) begin
      if (!use_first) begin
        first_age_reg <= {`RRM_FIRST_AGE_W{1'b0}};
      end else if (other_wait && (first_age_reg != {`RRM_FIRST_AGE_W{1'b1}})) begin
        first_age_reg <= first_age_reg + 1'b1;
      end
    end
  end

  // The kind of a pick is known per die ahead of the grant. The one-hot grant
  // then selects the flags and the queue heads directly, and the die state
  // takes the per-die kinds, so no selected value is broadcast to all dies.
  // The encoded index only goes into the issue stage register.
  assign restore_kind = ~eligible_cont & restore_want;
  assign drain_kind = ~eligible_cont & ~restore_want & out_of_service;
  assign new_kind = ~eligible_cont & ~restore_want & ~out_of_service;

  assign pick_grant = grant;
  assign pick_bg_select = use_bg;
  assign pick_new_select = new_kind;
  assign pick_restore_select = restore_kind;
  assign pick_drain_select = drain_kind;

  // CANDIDATE FIELDS
  // The fields of the first-op grant and of the other grant are gathered
  // apart, and use_first only chooses between the two finished words. It
  // comes late and reaches every die, so it must not lie in front of the
  // gathering. Each die offers its owner context or its queue head ahead of
  // the grant, so a context is one AND-OR over the dies.
  wire [2*DIE_COUNT-1:0] candidate_grant;
  wire [            1:0] candidate_cont;
  wire [            1:0] candidate_restore;
  wire [            1:0] candidate_drain;
  wire [            1:0] candidate_two;
  wire [2*DIE_IDX_W-1:0] candidate_index;
  wire [2*RRM_CTX_W-1:0] candidate_ctx;
  wire                   choice;

  assign candidate_grant = {normal_grant, first_grant};

  genvar candidate;
  generate
    for (candidate = 0; candidate < 2; candidate = candidate + 1) begin : g_candidate
      wire    [DIE_COUNT-1:0] one_hot;
      reg     [DIE_IDX_W-1:0] index;
      reg     [RRM_CTX_W-1:0] ctx;
      integer                 bit_die;

      assign one_hot = candidate_grant[candidate*DIE_COUNT+:DIE_COUNT];
      assign candidate_cont[candidate] = |(one_hot & eligible_cont);
      assign candidate_restore[candidate] = |(one_hot & restore_kind);
      assign candidate_drain[candidate] = |(one_hot & drain_kind);
      assign candidate_two[candidate] = |(one_hot & two_beat);

      always @(*) begin
        index = {DIE_IDX_W{1'b0}};
        ctx   = {RRM_CTX_W{1'b0}};
        for (bit_die = 0; bit_die < DIE_COUNT; bit_die = bit_die + 1) begin
          if (one_hot[bit_die]) begin
            index = index | bit_die[DIE_IDX_W-1:0];
          end
          ctx = ctx | ({RRM_CTX_W{one_hot[bit_die]}} &
              (eligible_cont[bit_die] ? own_ctx[bit_die*RRM_CTX_W+:RRM_CTX_W] :
              die_head[bit_die*RRM_CTX_W+:RRM_CTX_W]));
        end
      end

      assign candidate_index[candidate*DIE_IDX_W+:DIE_IDX_W] = index;
      assign candidate_ctx[candidate*RRM_CTX_W+:RRM_CTX_W]   = ctx;
    end
  endgenerate

  assign choice = !use_first;
  assign pick_cont = candidate_cont[choice];
  assign pick_restore = candidate_restore[choice];
  assign pick_kind = pick_cont ? KIND_CONT : pick_restore ? KIND_RESTORE :
      candidate_drain[choice] ? KIND_DRAIN : KIND_NEW;
  assign pop_valid = pick_fire && !pick_cont && !pick_restore;
  assign grant_index = candidate_index[choice*DIE_IDX_W+:DIE_IDX_W];
  assign pick_ctx = candidate_ctx[choice*RRM_CTX_W+:RRM_CTX_W];
  assign store_rd_en = pick_fire && !pick_restore;
  assign store_rd_ctx = pick_ctx;

  // ISSUE

  wire                                  issue_first;
  wire [              RRM_CW_COUNT-1:0] issue_syn_mask;
  wire [   RRM_CW_COUNT*RRM_SLOT_W-1:0] issue_slots;
  wire [RRM_CW_COUNT*RRM_SLOTGEN_W-1:0] issue_slot_gens;
  wire [                  RRM_PT_W-1:0] issue_pt;
  wire                                  issue_bank;
  wire [               RRM_PLANE_W-1:0] issue_plane;
  wire                                  issue_tainted;
  wire                                  issue_is_op;
  wire                                  issue_is_set;
  wire                                  issue_data_out;
  wire                                  opq_load_ok;

  assign issue_first = store_rd_data[ST_FIRST_BIT];
  assign bypass_hit = bypass_valid_reg && (bypass_ctx_reg == issue_ctx_reg);
  assign issue_first_offsets = bypass_hit ? bypass_offsets_reg : first_rd_data;
  assign issue_offsets = issue_first ? issue_first_offsets :
      store_rd_data[ST_OFFSETS_LSB+:RRM_OFFSETS_W];
  assign issue_mask = store_rd_data[ST_MASK_LSB+:RRM_CW_COUNT];
  assign issue_syn_mask = store_rd_data[ST_SYN_LSB+:RRM_CW_COUNT];
  assign issue_step = store_rd_data[ST_STEP_LSB+:RRM_STEP_W];
  assign issue_soft = store_rd_data[ST_SOFT_BIT];
  assign issue_senses = store_rd_data[ST_SENSES_LSB+:RRM_SENSE_W];
  assign issue_slots = store_rd_data[ST_SLOTS_LSB+:RRM_CW_COUNT*RRM_SLOT_W];
  assign issue_slot_gens = store_rd_data[ST_SLOTGENS_LSB+:RRM_CW_COUNT*RRM_SLOTGEN_W];
  assign issue_pt = store_rd_data[ST_PT_LSB+:RRM_PT_W];
  assign issue_gen = store_rd_data[ST_GEN_LSB+:RRM_GEN_W];
  // The bank bits have fewer rows than the index can address, so the read is guarded.
  assign issue_bank = ({1'b0, issue_ctx_reg[CTX_IDX_W-1:0]} < CTX_LIMIT) ?
      bank_reg[issue_ctx_reg[CTX_IDX_W-1:0]] : 1'b0;
  assign issue_plane = ({1'b0, issue_ctx_reg[CTX_IDX_W-1:0]} < CTX_LIMIT) ?
      plane_reg[issue_ctx_reg[CTX_IDX_W-1:0]] : {RRM_PLANE_W{1'b0}};

  generate
    for (level = 0; level < RRM_LEVELS; level = level + 1) begin : g_issue_levels
      assign issue_level_mask[level] = (level_pt[issue_bank][level*RRM_PT_W+:RRM_PT_W] == issue_pt);
    end
  endgenerate

  // Padded with zeros to the die index range, so that no index passes the end.
  localparam integer DIE_SPAN = 1 << DIE_IDX_W;

  wire [DIE_SPAN-1:0] taint_padded;
  wire [DIE_SPAN-1:0] phase_padded;

  generate
    if (DIE_SPAN > DIE_COUNT) begin : g_pad
      assign taint_padded = {{(DIE_SPAN - DIE_COUNT) {1'b0}}, taint_state};
      assign phase_padded = {{(DIE_SPAN - DIE_COUNT) {1'b0}}, phase_state};
    end else begin : g_no_pad
      assign taint_padded = taint_state;
      assign phase_padded = phase_state;
    end
  endgenerate

  assign issue_valid = issue_valid_reg;
  assign issue_die = issue_die_reg;
  assign issue_ctx = issue_ctx_reg;
  assign issue_restore = (issue_kind_reg == KIND_RESTORE);
  assign issue_is_job = (issue_kind_reg == KIND_NEW) || (issue_kind_reg == KIND_CONT);
  assign issue_tainted = issue_is_job && taint_padded[issue_die_reg];
  assign issue_is_op = issue_restore || (issue_is_job && !issue_tainted);
  assign issue_type = issue_restore ? RRM_OP_RESTORE :
      phase_padded[issue_die_reg] ? RRM_OP_DATA_OUT :
      !issue_match ? RRM_OP_SET_OFFSETS : issue_soft ? RRM_OP_SENSE : RRM_OP_READ;
  assign issue_is_set = (issue_type == RRM_OP_SET_OFFSETS) || (issue_type == RRM_OP_RESTORE);
  assign issue_data_out = (issue_type == RRM_OP_DATA_OUT);
  assign issue_seq = issue_die_seq + SEQ_ONE;
  assign issue_deadline = issue_data_out ? usec_low + cfg_dec_deadline : {RRM_USEC_PORT_W{1'b0}};

  assign opq_load_ok = !opq_valid_reg || opq_ready;
  assign issue_op_fire = issue_valid_reg && issue_is_op && opq_load_ok;
  assign issue_ev_valid = issue_valid_reg && !issue_is_op;
  assign issue_done = issue_op_fire || (issue_ev_valid && issue_ev_grant);
  assign issue_release = issue_ev_valid && issue_ev_grant && issue_tainted;
  assign issue_free = !issue_valid_reg || issue_done;

  // A RESTORE writes every level with zero.
  assign issue_set_valid = issue_op_fire && issue_is_set;
  assign issue_set_mask = issue_restore ? ALL_LEVELS : issue_level_mask;
  assign issue_set_offsets = issue_restore ? {RRM_OFFSETS_W{1'b0}} : issue_offsets;

  // A drained job never had an op, and a tainted one reports the ops it had.
  assign issue_ev_ctx = issue_ctx_reg;
  assign issue_ev_gen = issue_gen;
  assign issue_ev_step = issue_step;
  assign issue_ev_deadline = (issue_kind_reg == KIND_DRAIN) ? {RRM_USEC_PORT_W{1'b0}} :
      issue_die_deadline;
  assign issue_ev_data_out = (issue_kind_reg != KIND_DRAIN) && issue_die_data_out;
  assign issue_ev_issued = (issue_kind_reg != KIND_DRAIN) && issue_die_issued;
  assign issue_ev_result = (issue_kind_reg == KIND_DRAIN) ? RRM_STEP_OP_TIMEOUT : RRM_STEP_TAINTED;

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_reg <= 1'b0;
    end else if (issue_free) begin
      issue_valid_reg <= pick_fire;
    end
  end

  always @(posedge clk) begin
    if (pick_fire && issue_free) begin
      issue_die_reg  <= grant_index;
      issue_ctx_reg  <= pick_ctx;
      issue_kind_reg <= pick_kind;
      issue_two_reg  <= candidate_two[choice];
    end
  end

  // OP REQUEST REGISTER
  always @(posedge clk) begin
    if (!rst_n) begin
      opq_valid_reg <= 1'b0;
    end else if (opq_load_ok) begin
      opq_valid_reg <= issue_op_fire;
    end
  end

  // A RESTORE belongs to no job and takes the templates of the bank active when it issues.
  always @(posedge clk) begin
    if (issue_op_fire) begin
      opq_die_reg      <= issue_die_reg;
      opq_type_reg     <= issue_type;
      opq_two_reg      <= issue_data_out || issue_restore;
      opq_seq_reg      <= issue_seq;
      opq_deadline_reg <= issue_deadline;
      if (issue_restore) begin
        opq_ctx_reg      <= RRM_CTX_NONE;
        opq_plane_reg    <= {RRM_PLANE_W{1'b0}};
        opq_gen_reg      <= {RRM_GEN_W{1'b0}};
        opq_pt_reg       <= {RRM_PT_W{1'b0}};
        opq_bank_reg     <= active_bank;
        opq_step_reg     <= {RRM_STEP_W{1'b0}};
        opq_offsets_reg  <= {RRM_OFFSETS_W{1'b0}};
        opq_mask_reg     <= {RRM_CW_COUNT{1'b0}};
        opq_syn_mask_reg <= {RRM_CW_COUNT{1'b0}};
        opq_soft_reg     <= 1'b0;
        opq_slot_reg     <= {RRM_SLOT_W{1'b0}};
        opq_slot_gen_reg <= {RRM_SLOTGEN_W{1'b0}};
        opq_sense_reg    <= {RRM_SENSE_W{1'b0}};
      end else begin
        opq_ctx_reg      <= issue_ctx_reg;
        opq_plane_reg    <= issue_plane;
        opq_gen_reg      <= issue_gen;
        opq_pt_reg       <= issue_pt;
        opq_bank_reg     <= issue_bank;
        opq_step_reg     <= issue_step;
        opq_offsets_reg  <= issue_offsets;
        opq_soft_reg     <= issue_soft;
        opq_sense_reg    <= issue_die_sense;
        opq_slot_reg     <= issue_slots[issue_die_codeword*RRM_SLOT_W+:RRM_SLOT_W];
        opq_slot_gen_reg <= issue_slot_gens[issue_die_codeword*RRM_SLOTGEN_W+:RRM_SLOTGEN_W];
        if (issue_soft && issue_data_out) begin
          opq_mask_reg     <= {{(RRM_CW_COUNT - 1) {1'b0}}, 1'b1} << issue_die_codeword;
          opq_syn_mask_reg <= {RRM_CW_COUNT{1'b0}};
        end else begin
          opq_mask_reg     <= issue_mask;
          opq_syn_mask_reg <= issue_syn_mask;
        end
      end
    end
  end

  assign opq_valid = opq_valid_reg;
  assign opq_ctx = opq_ctx_reg;
  assign opq_gen = opq_gen_reg;
  assign opq_seq = opq_seq_reg;
  assign opq_type = opq_type_reg;
  assign opq_die = {{(RRM_DIE_W - DIE_IDX_W) {1'b0}}, opq_die_reg};
  assign opq_plane = opq_plane_reg;
  assign opq_pt = opq_pt_reg;
  assign opq_bank = opq_bank_reg;
  assign opq_step = opq_step_reg;
  assign opq_offsets = opq_offsets_reg;
  assign opq_mask = opq_mask_reg;
  assign opq_syn_mask = opq_syn_mask_reg;
  assign opq_soft = opq_soft_reg;
  assign opq_slot = opq_slot_reg;
  assign opq_slot_gen = opq_slot_gen_reg;
  assign opq_sense = opq_sense_reg;
  assign opq_deadline = opq_deadline_reg;

endmodule
