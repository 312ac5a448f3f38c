// Issue stage of the die scheduler: step and first-read stores, op decision and op request register.
`include "rrm_widths.vh"

module rrm_die_issue #(
    parameter integer DIE_COUNT = 128,
    parameter integer CTX_TOTAL = 272,
    parameter integer DIE_IDX_W = (DIE_COUNT > 1) ? $clog2(DIE_COUNT) : 1,
    parameter integer CTX_IDX_W = $clog2(CTX_TOTAL)
) (
    input wire clk,
    input wire rst_n,

    // DESCRIPTOR BANK BITS
    input wire                  desc_wr_valid,
    input wire [`RRM_CTX_W-1:0] desc_wr_ctx,
    input wire                  desc_wr_bank,

    // TABLE WRITES
    input wire                       tbl_wr_valid,
    input wire                       tbl_wr_bank,
    input wire [`RRM_APB_ADDR_W-1:0] tbl_wr_addr,
    input wire [`RRM_APB_DATA_W-1:0] tbl_wr_data,

    // LEVELS OF A LOOKUP RESULT'S PAGE TYPE
    input  wire [ `RRM_CTX_W-1:0] result_ctx,
    input  wire [  `RRM_PT_W-1:0] result_pt,
    output wire [`RRM_LEVELS-1:0] result_levels,

    // ENQUEUE RECORD
    input wire                        enq_valid,
    input wire                        enq_first,
    input wire [      `RRM_CTX_W-1:0] enq_ctx,
    input wire [      `RRM_GEN_W-1:0] enq_gen,
    input wire [     `RRM_STEP_W-1:0] enq_step,
    input wire [    `RRM_PLANE_W-1:0] enq_plane,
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

    // PICK
    input  wire                        pick_fire,
    input  wire [       DIE_IDX_W-1:0] pick_index,
    input  wire [      `RRM_CTX_W-1:0] pick_ctx,
    input  wire                        pick_cont,
    input  wire                        pick_restore,
    input  wire                        pick_drain,
    input  wire                        pick_group,
    input  wire [      `RRM_CTX_W-1:0] pick_node,
    input  wire [`RRM_GRP_PLACE_W-1:0] pick_place,
    input  wire                        pick_two,
    output wire                        issue_free,
    output wire                        issue_two,
    output wire                        opq_two,

    // DIE STATE OF THE ISSUE DIE
    input wire [DIE_COUNT-1:0] taint_state,
    input wire [DIE_COUNT-1:0] phase_state,
    input wire [DIE_COUNT*`RRM_PLANES-1:0] restore_planes,
    input wire [DIE_COUNT*`RRM_PLANES-1:0] plane_nonzero,

    // ISSUE STAGE
    output wire                        issue_valid,
    output wire [       DIE_IDX_W-1:0] issue_die,
    output wire [      `RRM_CTX_W-1:0] issue_ctx,
    output wire                        issue_restore,
    output wire                        issue_is_job,
    output wire                        issue_group,
    output wire                        issue_take,
    output wire [      `RRM_GRP_W-1:0] issue_slot,
    output wire [`RRM_GRP_PLACE_W-1:0] issue_place,
    output wire                        issue_done,
    output wire                        issue_op_fire,
    output wire                        issue_release,
    output wire [  `RRM_OP_TYPE_W-1:0] issue_type,
    output wire [      `RRM_GEN_W-1:0] issue_gen,
    output wire [     `RRM_STEP_W-1:0] issue_step,
    output wire [    `RRM_PLANE_W-1:0] issue_plane,
    output wire                        issue_all_planes,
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

    // GROUP STEP DECISION FOR THE ISSUE DIE
    input wire                       group_op,
    input wire [ `RRM_OP_TYPE_W-1:0] group_type,
    input wire                       group_event,
    input wire [`RRM_STEP_RES_W-1:0] group_ev_result,
    input wire                       group_ev_issued,
    input wire                       group_ev_data_out,
    input wire                       group_release,
    input wire                       group_multi,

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

    // CONFIGURATION AND TIME
    input wire                        active_bank,
    input wire                        cfg_plane_independent,
    input wire [`RRM_USEC_PORT_W-1:0] cfg_dec_deadline,
    input wire [`RRM_USEC_PORT_W-1:0] usec_low,

    // MULTI-PLANE OPERATIONS
    output wire cnt_plane_ops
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
  localparam integer ST_PLANE_LSB = ST_FIRST_BIT + 1;
  localparam integer ST_W = ST_PLANE_LSB + RRM_PLANE_W;
  localparam [CTX_IDX_W:0] CTX_LIMIT = CTX_TOTAL[CTX_IDX_W:0];

  // ISSUE KINDS
  localparam integer KIND_W = 2;
  localparam [KIND_W-1:0] KIND_NEW = 2'd0;
  localparam [KIND_W-1:0] KIND_CONT = 2'd1;
  localparam [KIND_W-1:0] KIND_RESTORE = 2'd2;
  localparam [KIND_W-1:0] KIND_DRAIN = 2'd3;

  localparam [RRM_LEVELS-1:0] ALL_LEVELS = {RRM_LEVELS{1'b1}};
  localparam [RRM_SEQ_W-1:0] SEQ_ONE = 1;

  // DESCRIPTOR BANK AND LEVEL MAP

  reg  [          CTX_TOTAL-1:0] bank_reg;
  wire [RRM_LEVELS*RRM_PT_W-1:0] level_pt [0:1];

  always @(posedge clk) begin
    if (desc_wr_valid) begin
      bank_reg[desc_wr_ctx[CTX_IDX_W-1:0]] <= desc_wr_bank;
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

  wire [ST_W-1:0] enq_word;
  wire            store_rd_en;
  wire [ST_W-1:0] store_rd_data;

  assign enq_word = {
    enq_plane,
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

  // A RESTORE reads nothing, and a member's ops read its own step.
  assign store_rd_en = pick_fire && !pick_restore;

  rrm_ram_1r1w #(
      .WIDTH (ST_W),
      .DEPTH (CTX_TOTAL),
      .ADDR_W(CTX_IDX_W)
  ) u_step_store (
      .clk    (clk),
      .rd_en  (store_rd_en),
      .rd_addr(pick_ctx[CTX_IDX_W-1:0]),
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
      .rd_addr(pick_ctx[CTX_IDX_W-1:0]),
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

  reg                        issue_valid_reg;
  reg  [      DIE_IDX_W-1:0] issue_die_reg;
  reg  [      RRM_CTX_W-1:0] issue_ctx_reg;
  reg  [         KIND_W-1:0] issue_kind_reg;
  reg                        issue_group_reg;
  reg  [      RRM_CTX_W-1:0] issue_node_reg;
  reg  [RRM_GRP_PLACE_W-1:0] issue_place_reg;
  reg                        issue_two_reg;

  reg                        opq_valid_reg;
  reg                        opq_two_reg;
  reg  [      RRM_CTX_W-1:0] opq_ctx_reg;
  reg  [      RRM_GEN_W-1:0] opq_gen_reg;
  reg  [      RRM_SEQ_W-1:0] opq_seq_reg;
  reg  [  RRM_OP_TYPE_W-1:0] opq_type_reg;
  reg  [      DIE_IDX_W-1:0] opq_die_reg;
  reg  [    RRM_PLANE_W-1:0] opq_plane_reg;
  reg  [       RRM_PT_W-1:0] opq_pt_reg;
  reg                        opq_bank_reg;
  reg  [     RRM_STEP_W-1:0] opq_step_reg;
  reg  [  RRM_OFFSETS_W-1:0] opq_offsets_reg;
  reg  [   RRM_CW_COUNT-1:0] opq_mask_reg;
  reg  [   RRM_CW_COUNT-1:0] opq_syn_mask_reg;
  reg                        opq_soft_reg;
  reg  [     RRM_SLOT_W-1:0] opq_slot_reg;
  reg  [  RRM_SLOTGEN_W-1:0] opq_slot_gen_reg;
  reg  [    RRM_SENSE_W-1:0] opq_sense_reg;
  reg  [RRM_USEC_PORT_W-1:0] opq_deadline_reg;
  reg                        plane_ops_reg;
  wire                       issue_done_now;

  assign issue_free = !issue_valid_reg || issue_done_now;
  assign issue_two  = issue_two_reg;
  assign opq_two    = opq_two_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_reg <= 1'b0;
    end else if (issue_free) begin
      issue_valid_reg <= pick_fire;
    end
  end

  always @(posedge clk) begin
    if (pick_fire && issue_free) begin
      issue_die_reg <= pick_index;
      issue_ctx_reg <= pick_ctx;
      issue_kind_reg  <= pick_cont ? KIND_CONT : pick_restore ? KIND_RESTORE :
          pick_drain ? KIND_DRAIN : KIND_NEW;
      issue_group_reg <= pick_group;
      issue_node_reg <= pick_node;
      issue_place_reg <= pick_cont ? pick_place : {RRM_GRP_PLACE_W{1'b0}};
      issue_two_reg <= pick_two;
    end
  end

  // STEP FIELDS

  wire                                  issue_first;
  wire [              RRM_CW_COUNT-1:0] issue_syn_mask;
  wire [   RRM_CW_COUNT*RRM_SLOT_W-1:0] issue_slots;
  wire [RRM_CW_COUNT*RRM_SLOTGEN_W-1:0] issue_slot_gens;
  wire [                  RRM_PT_W-1:0] issue_pt;
  wire                                  issue_bank;
  wire [               RRM_PLANE_W-1:0] step_plane;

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
  assign step_plane = store_rd_data[ST_PLANE_LSB+:RRM_PLANE_W];
  // The bank bits have fewer rows than the index can address, so the read is guarded.
  assign issue_bank = ({1'b0, issue_ctx_reg[CTX_IDX_W-1:0]} < CTX_LIMIT) ?
      bank_reg[issue_ctx_reg[CTX_IDX_W-1:0]] : 1'b0;

  generate
    for (level = 0; level < RRM_LEVELS; level = level + 1) begin : g_issue_levels
      assign issue_level_mask[level] = (level_pt[issue_bank][level*RRM_PT_W+:RRM_PT_W] == issue_pt);
    end
  endgenerate

  // A member's first read is checked as it arrives, on the levels of its bank and page type.
  wire result_bank;

  assign result_bank = ({1'b0, result_ctx[CTX_IDX_W-1:0]} < CTX_LIMIT) ?
      bank_reg[result_ctx[CTX_IDX_W-1:0]] : 1'b0;

  generate
    for (level = 0; level < RRM_LEVELS; level = level + 1) begin : g_result_levels
      assign result_levels[level] = (level_pt[result_bank][level*RRM_PT_W+:RRM_PT_W] == result_pt);
    end
  endgenerate

  // PER-DIE READS
  // Padded with zeros to the die index range, so that no index passes the end.
  localparam integer DIE_SPAN = 1 << DIE_IDX_W;

  wire [           DIE_SPAN-1:0] taint_padded;
  wire [           DIE_SPAN-1:0] phase_padded;
  wire [DIE_SPAN*RRM_PLANES-1:0] request_padded;
  wire [DIE_SPAN*RRM_PLANES-1:0] nonzero_padded;

  generate
    if (DIE_SPAN > DIE_COUNT) begin : g_pad
      assign taint_padded   = {{(DIE_SPAN - DIE_COUNT) {1'b0}}, taint_state};
      assign phase_padded   = {{(DIE_SPAN - DIE_COUNT) {1'b0}}, phase_state};
      assign request_padded = {{((DIE_SPAN - DIE_COUNT) * RRM_PLANES) {1'b0}}, restore_planes};
      assign nonzero_padded = {{((DIE_SPAN - DIE_COUNT) * RRM_PLANES) {1'b0}}, plane_nonzero};
    end else begin : g_no_pad
      assign taint_padded   = taint_state;
      assign phase_padded   = phase_state;
      assign request_padded = restore_planes;
      assign nonzero_padded = plane_nonzero;
    end
  endgenerate

  // RESTORE PLANE
  // Per-plane RESTOREs go out lowest plane first, a firmware request ahead of
  // an automatic one. A die-wide RESTORE names plane 0 and writes every plane.
  wire [RRM_PLANES-1:0] request_planes;
  wire [RRM_PLANES-1:0] nonzero_planes;
  wire [RRM_PLANES-1:0] restore_choice;
  reg [RRM_PLANE_W-1:0] restore_plane;
  integer plane_index;

  assign request_planes = request_padded[issue_die_reg*RRM_PLANES+:RRM_PLANES];
  assign nonzero_planes = nonzero_padded[issue_die_reg*RRM_PLANES+:RRM_PLANES];
  assign restore_choice = (|request_planes) ? request_planes : nonzero_planes;

  always @(*) begin
    restore_plane = {RRM_PLANE_W{1'b0}};
    for (plane_index = RRM_PLANES - 1; plane_index >= 0; plane_index = plane_index - 1) begin
      if (restore_choice[plane_index]) begin
        restore_plane = plane_index[RRM_PLANE_W-1:0];
      end
    end
  end

  // OP DECISION

  wire issue_tainted;
  wire issue_is_op;
  wire issue_is_event;
  wire issue_is_set;
  wire issue_data_out;
  wire issue_none;
  wire opq_load_ok;
  wire issue_drain;
  wire [RRM_OP_TYPE_W-1:0] job_type;

  assign issue_valid = issue_valid_reg;
  assign issue_die = issue_die_reg;
  assign issue_ctx = issue_ctx_reg;
  assign issue_group = issue_valid_reg && issue_group_reg;
  assign issue_take = issue_group && (issue_kind_reg != KIND_CONT);
  // Group nodes are numbered after the contexts.
  assign issue_slot = issue_node_reg[RRM_GRP_W-1:0] - CTX_TOTAL[RRM_GRP_W-1:0];
  assign issue_place = issue_place_reg;
  assign issue_restore = (issue_kind_reg == KIND_RESTORE);
  assign issue_drain = (issue_kind_reg == KIND_DRAIN);
  assign issue_is_job = (issue_kind_reg == KIND_NEW) || (issue_kind_reg == KIND_CONT);
  assign issue_tainted = issue_is_job && !issue_group_reg && taint_padded[issue_die_reg];
  assign issue_is_op = issue_group_reg ? group_op : (issue_restore || (issue_is_job && !issue_tainted));
  assign issue_is_event = issue_group_reg ? group_event : !issue_is_op;
  assign issue_none = issue_group_reg && !group_op && !group_event;
  assign job_type = phase_padded[issue_die_reg] ? RRM_OP_DATA_OUT :
      !issue_match ? RRM_OP_SET_OFFSETS : issue_soft ? RRM_OP_SENSE : RRM_OP_READ;
  assign issue_type = issue_restore ? RRM_OP_RESTORE : issue_group_reg ? group_type : job_type;
  assign issue_is_set = (issue_type == RRM_OP_SET_OFFSETS) || (issue_type == RRM_OP_RESTORE);
  assign issue_data_out = (issue_type == RRM_OP_DATA_OUT);
  assign issue_seq = issue_die_seq + SEQ_ONE;
  assign issue_deadline = issue_data_out ? usec_low + cfg_dec_deadline : {RRM_USEC_PORT_W{1'b0}};
  assign issue_plane = issue_restore ? (cfg_plane_independent ? restore_plane : {RRM_PLANE_W{1'b0}}) :
      step_plane;
  assign issue_all_planes = !cfg_plane_independent;

  assign opq_load_ok = !opq_valid_reg || opq_ready;
  assign issue_op_fire = issue_valid_reg && issue_is_op && opq_load_ok;
  assign issue_ev_valid = issue_valid_reg && issue_is_event;
  assign issue_done_now = issue_op_fire || (issue_ev_valid && issue_ev_grant) ||
      (issue_valid_reg && issue_none);
  assign issue_done = issue_done_now;
  assign issue_release = issue_valid_reg && (issue_group_reg ? (group_release && issue_done_now) :
      (issue_ev_valid && issue_ev_grant && issue_tainted));

  // A RESTORE writes every level with zero.
  assign issue_set_valid = issue_op_fire && issue_is_set;
  assign issue_set_mask = issue_restore ? ALL_LEVELS : issue_level_mask;
  assign issue_set_offsets = issue_restore ? {RRM_OFFSETS_W{1'b0}} : issue_offsets;

  // A drained job never had an op, and a tainted one reports the ops it had.
  assign issue_ev_ctx = issue_ctx_reg;
  assign issue_ev_gen = issue_gen;
  assign issue_ev_step = issue_step;
  assign issue_ev_deadline = (issue_drain || (issue_group_reg && !group_ev_data_out)) ?
      {RRM_USEC_PORT_W{1'b0}} : issue_die_deadline;
  assign issue_ev_data_out = issue_group_reg ? group_ev_data_out :
      (!issue_drain && issue_die_data_out);
  assign issue_ev_issued = issue_group_reg ? group_ev_issued : (!issue_drain && issue_die_issued);
  assign issue_ev_result = issue_group_reg ? group_ev_result :
      issue_drain ? RRM_STEP_OP_TIMEOUT : RRM_STEP_TAINTED;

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
      opq_plane_reg    <= issue_plane;
      if (issue_restore) begin
        opq_ctx_reg      <= RRM_CTX_NONE;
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

  // A READ that ends a multi-plane operation is counted as it goes out.
  always @(posedge clk) begin
    if (!rst_n) begin
      plane_ops_reg <= 1'b0;
    end else begin
      plane_ops_reg <= issue_op_fire && issue_group_reg && (group_type == RRM_OP_READ) &&
          group_multi;
    end
  end

  assign cnt_plane_ops = plane_ops_reg;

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
