// Die scheduler: per-die queues, die picker, op sequencing, status intake and op timers.
module rrm_die_sched #(
    parameter integer DIE_COUNT = 128,
    parameter integer CTX_COUNT = 256,
    parameter integer XOR_EN = 1
) (
    input wire clk,
    input wire rst_n,

    // DESCRIPTOR BROADCAST
    input wire         desc_wr_valid,
    input wire [  8:0] desc_wr_ctx,
    input wire [110:0] desc_wr_data,

    // LOOKUP RESULT (FIRST STEPS)
    input  wire         result_valid,
    input  wire [  8:0] result_ctx,
    input  wire [  3:0] result_gen,
    input  wire [  6:0] result_die,
    input  wire         result_host,
    input  wire [  1:0] result_pt,
    input  wire [  3:0] result_cwmask,
    input  wire         result_hit,
    input  wire [104:0] result_offsets,
    input  wire [  3:0] result_conf,
    input  wire [  7:0] result_blkgen,
    output wire         first_room,

    // POLICY STEPS
    input  wire         step_valid,
    output wire         step_ready,
    input  wire [  8:0] step_ctx,
    input  wire [  3:0] step_gen,
    input  wire [  5:0] step_num,
    input  wire [  6:0] step_die,
    input  wire         step_host,
    input  wire [  1:0] step_pt,
    input  wire [104:0] step_offsets,
    input  wire [  3:0] step_mask,
    input  wire [  3:0] step_syn_mask,
    input  wire         step_soft,
    input  wire [  2:0] step_senses,
    input  wire [ 11:0] step_slots,
    input  wire [ 15:0] step_slot_gens,

    // STEP EVENTS
    output wire        sev_valid,
    input  wire        sev_ready,
    output wire [ 8:0] sev_ctx,
    output wire [ 3:0] sev_gen,
    output wire [ 5:0] sev_step,
    output wire [ 2:0] sev_result,
    output wire        sev_issued,
    output wire        sev_data_out,
    output wire [15:0] sev_deadline,

    // REMOVAL REQUESTS
    input  wire       rm_valid,
    output wire       rm_ready,
    input  wire [8:0] rm_ctx,
    input  wire [3:0] rm_gen,

    // OP REQUESTS
    output wire         opq_valid,
    input  wire         opq_ready,
    output wire [  8:0] opq_ctx,
    output wire [  3:0] opq_gen,
    output wire [  3:0] opq_seq,
    output wire [  2:0] opq_type,
    output wire [  6:0] opq_die,
    output wire [  1:0] opq_pt,
    output wire         opq_bank,
    output wire [  5:0] opq_step,
    output wire [104:0] opq_offsets,
    output wire [  3:0] opq_mask,
    output wire [  3:0] opq_syn_mask,
    output wire         opq_soft,
    output wire [  2:0] opq_slot,
    output wire [  3:0] opq_slot_gen,
    output wire [  2:0] opq_sense,
    output wire [ 15:0] opq_deadline,

    // OP SENT
    input wire       op_sent_valid,
    input wire [6:0] op_sent_die,

    // OP STATUS
    input  wire         s_opst_tvalid,
    output wire         s_opst_tready,
    input  wire [127:0] s_opst_tdata,

    // DIE COMMANDS
    input wire       die_cmd_valid,
    input wire [6:0] die_cmd_die,
    input wire [1:0] die_cmd_op,

    // TABLE WRITES
    input wire        tbl_wr_valid,
    input wire        tbl_wr_bank,
    input wire [15:0] tbl_wr_addr,
    input wire [31:0] tbl_wr_data,

    // CONFIGURATION AND TIME
    input wire [ 7:0] cfg_host_burst,
    input wire [ 7:0] cfg_first_age,
    input wire [15:0] cfg_op_timeout,
    input wire [15:0] cfg_dec_deadline,
    input wire        cfg_auto_restore,
    input wire        usec_tick,
    input wire [19:0] usec_now,

    // EVENT COUNTS
    output wire cnt_stale_status,
    output wire cnt_corrupt_status,
    output wire cnt_op_timeout,
    output wire cnt_op_error
);

  `include "rrm_defs.vh"

  localparam integer CTX_TOTAL = CTX_COUNT + ((XOR_EN != 0) ? RRM_MEMBER_CTX : 0);
  localparam integer DIE_IDX_W = (DIE_COUNT > 1) ? $clog2(DIE_COUNT) : 1;
  localparam integer CTX_IDX_W = $clog2(CTX_TOTAL);
  localparam integer LAST_DIE_INDEX = DIE_COUNT - 1;
  localparam [DIE_IDX_W-1:0] LAST_DIE = LAST_DIE_INDEX[DIE_IDX_W-1:0];
  localparam [RRM_DIE_W:0] DIE_LIMIT = DIE_COUNT[RRM_DIE_W:0];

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
  localparam integer ST_W = ST_GEN_LSB + RRM_GEN_W;

  // STEP EVENT WORD
  localparam integer EV_RESULT_LSB = 0;
  localparam integer EV_ISSUED_BIT = EV_RESULT_LSB + RRM_STEP_RES_W;
  localparam integer EV_DATA_OUT_BIT = EV_ISSUED_BIT + 1;
  localparam integer EV_DEADLINE_LSB = EV_DATA_OUT_BIT + 1;
  localparam integer EV_STEP_LSB = EV_DEADLINE_LSB + RRM_USEC_PORT_W;
  localparam integer EV_GEN_LSB = EV_STEP_LSB + RRM_STEP_W;
  localparam integer EV_CTX_LSB = EV_GEN_LSB + RRM_GEN_W;
  localparam integer EV_W = EV_CTX_LSB + RRM_CTX_W;
  localparam integer EV_DEPTH = 2 * CTX_TOTAL;
  localparam integer EV_LEVEL_W = $clog2(EV_DEPTH + 1);

  // ISSUE KINDS
  localparam [1:0] KIND_NEW = 2'd0;
  localparam [1:0] KIND_CONT = 2'd1;
  localparam [1:0] KIND_RESTORE = 2'd2;
  localparam [1:0] KIND_DRAIN = 2'd3;

  // DIE PHASES
  localparam PHASE_ACCESS = 1'b0;
  localparam PHASE_DATA_OUT = 1'b1;

  localparam [RRM_LEVELS-1:0] ALL_LEVELS = {RRM_LEVELS{1'b1}};
  localparam [RRM_SEQ_W-1:0] SEQ_ONE = 1;

  // CRC-8 OF THE FIRST FOUR STATUS BYTES
  function [7:0] status_crc;
    input [31:0] data;
    integer byte_index;
    integer bit_index;
    reg [7:0] crc;
    begin
      crc = 8'h00;
      for (byte_index = 0; byte_index < 4; byte_index = byte_index + 1) begin
        crc = crc ^ data[byte_index*8+:8];
        for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
          crc = crc[7] ? ((crc << 1) ^ RRM_CHECK_POLY) : (crc << 1);
        end
      end
      status_crc = crc;
    end
  endfunction

  // LOWEST CODEWORD ABOVE A POSITION
  function [RRM_CW_COUNT:0] next_codeword;
    input [RRM_CW_COUNT-1:0] mask;
    input [RRM_CW_IDX_W:0] start;
    integer index;
    reg found;
    begin
      found = 1'b0;
      next_codeword = {(RRM_CW_COUNT + 1) {1'b0}};
      for (index = RRM_CW_COUNT - 1; index >= 0; index = index - 1) begin
        if (mask[index] && (index >= start)) begin
          found = 1'b1;
          next_codeword[RRM_CW_IDX_W-1:0] = index[RRM_CW_IDX_W-1:0];
        end
      end
      next_codeword[RRM_CW_COUNT] = found;
    end
  endfunction

  // DESCRIPTOR COPY AND LEVEL MAP

  reg  [          CTX_TOTAL-1:0] bank_reg;
  wire [RRM_LEVELS*RRM_PT_W-1:0] level_pt [0:1];

  always @(posedge clk) begin
    if (desc_wr_valid) begin
      bank_reg[desc_wr_ctx[CTX_IDX_W-1:0]] <= desc_wr_data[RRM_DSC_BANK_BIT];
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

  // DECLARATIONS SHARED BY THE STAGES

  // Per-die state
  reg  [                 DIE_COUNT-1:0] own_reg;
  reg  [                 DIE_COUNT-1:0] own_restore_reg;
  reg  [                 DIE_COUNT-1:0] pipe_reg;
  reg  [                 DIE_COUNT-1:0] wait_reg;
  reg  [                 DIE_COUNT-1:0] timer_run_reg;
  reg  [                 DIE_COUNT-1:0] record_valid_reg;
  reg  [                 DIE_COUNT-1:0] out_of_service_reg;
  reg  [                 DIE_COUNT-1:0] taint_reg;
  reg  [                 DIE_COUNT-1:0] restore_req_reg;
  reg  [                 DIE_COUNT-1:0] fresh_reg;
  reg  [                 DIE_COUNT-1:0] phase_reg;
  reg  [                 DIE_COUNT-1:0] own_issued_reg;
  reg  [                 DIE_COUNT-1:0] own_data_out_reg;
  reg  [           RRM_USEC_PORT_W-1:0] own_deadline_reg   [0:DIE_COUNT-1];
  reg  [                 RRM_CTX_W-1:0] own_ctx_reg        [0:DIE_COUNT-1];
  reg  [                 RRM_GEN_W-1:0] own_gen_reg        [0:DIE_COUNT-1];
  reg  [                RRM_STEP_W-1:0] own_step_reg       [0:DIE_COUNT-1];
  reg  [                 DIE_COUNT-1:0] own_soft_reg;
  reg  [              RRM_CW_COUNT-1:0] own_mask_reg       [0:DIE_COUNT-1];
  reg  [               RRM_SENSE_W-1:0] own_senses_reg     [0:DIE_COUNT-1];
  reg  [               RRM_SENSE_W-1:0] sense_reg          [0:DIE_COUNT-1];
  reg  [              RRM_CW_IDX_W-1:0] codeword_reg       [0:DIE_COUNT-1];
  reg  [                 RRM_SEQ_W-1:0] seq_reg            [0:DIE_COUNT-1];
  reg  [                 RRM_CTX_W-1:0] record_ctx_reg     [0:DIE_COUNT-1];
  reg  [                 RRM_GEN_W-1:0] record_gen_reg     [0:DIE_COUNT-1];
  reg  [             RRM_OP_TYPE_W-1:0] record_type_reg    [0:DIE_COUNT-1];
  reg  [                RRM_LEVELS-1:0] set_mask_reg       [0:DIE_COUNT-1];
  reg  [                RRM_USEC_W-1:0] stamp_reg          [0:DIE_COUNT-1];
  reg  [                           7:0] burst_reg          [0:DIE_COUNT-1];

  // Queue module view
  wire [                 DIE_COUNT-1:0] host_valid;
  wire [                 DIE_COUNT-1:0] bg_valid;
  wire [                 RRM_CTX_W-1:0] pop_ctx;
  wire [                 DIE_IDX_W-1:0] accept_die;
  wire                                  look_queued;
  wire [                 DIE_IDX_W-1:0] look_die;
  wire [                 RRM_GEN_W-1:0] look_gen;
  wire [                RRM_STEP_W-1:0] look_step;
  wire [                 DIE_COUNT-1:0] nonzero_known;

  // Removal stage
  reg                                   rm_stage_valid_reg;
  reg  [                 RRM_CTX_W-1:0] rm_stage_ctx_reg;
  reg  [                 RRM_GEN_W-1:0] rm_stage_gen_reg;
  reg  [                 DIE_IDX_W-1:0] rm_stage_die_reg;
  wire                                  rm_found;
  wire                                  rm_moved;
  wire                                  rm_answer;
  wire                                  rm_stage_done;
  wire [                 DIE_COUNT-1:0] rm_block;
  wire                                  pend_set_valid;
  wire                                  drop_valid;
  wire [                 RRM_CTX_W-1:0] drop_ctx;
  wire [                 RRM_GEN_W-1:0] drop_gen;
  wire [                RRM_STEP_W-1:0] drop_step;
  reg                                   drop_ev_valid_reg;
  reg  [                 RRM_CTX_W-1:0] drop_ev_ctx_reg;
  reg  [                 RRM_GEN_W-1:0] drop_ev_gen_reg;
  reg  [                RRM_STEP_W-1:0] drop_ev_step_reg;

  // Event merge
  wire                                  ev_in_ready;
  wire                                  status_ev_valid;
  wire [                      EV_W-1:0] status_ev_data;
  wire                                  sweep_ev_valid;
  wire [                      EV_W-1:0] sweep_ev_data;
  wire                                  issue_ev_valid;
  wire [                      EV_W-1:0] issue_ev_data;
  wire                                  rm_ev_valid;
  wire [                      EV_W-1:0] rm_ev_data;
  wire [                      EV_W-1:0] drop_ev_data;
  wire                                  sweep_ev_grant;
  wire                                  issue_ev_grant;
  wire                                  drop_ev_grant;
  wire                                  rm_ev_grant;

  // ENQUEUE

  wire                                  enq_valid;
  wire                                  enq_first;
  wire [                 RRM_CTX_W-1:0] enq_ctx;
  wire [                 DIE_IDX_W-1:0] enq_die;
  wire                                  enq_bg;
  wire [                 RRM_GEN_W-1:0] enq_gen;
  wire [                RRM_STEP_W-1:0] enq_step;
  wire [                  RRM_PT_W-1:0] enq_pt;
  wire [             RRM_OFFSETS_W-1:0] enq_offsets;
  wire [              RRM_CW_COUNT-1:0] enq_mask;
  wire [              RRM_CW_COUNT-1:0] enq_syn_mask;
  wire                                  enq_soft;
  wire [               RRM_SENSE_W-1:0] enq_senses;
  wire [   RRM_CW_COUNT*RRM_SLOT_W-1:0] enq_slots;
  wire [RRM_CW_COUNT*RRM_SLOTGEN_W-1:0] enq_slot_gens;
  wire [                      ST_W-1:0] enq_word;

  rrm_die_enqueue #(
      .DIE_COUNT(DIE_COUNT),
      .CTX_TOTAL(CTX_TOTAL)
  ) u_enqueue (
      .clk           (clk),
      .rst_n         (rst_n),
      .result_valid  (result_valid),
      .result_ctx    (result_ctx),
      .result_gen    (result_gen),
      .result_die    (result_die),
      .result_host   (result_host),
      .result_pt     (result_pt),
      .result_cwmask (result_cwmask),
      .result_offsets(result_offsets),
      .first_room    (first_room),
      .step_valid    (step_valid),
      .step_ready    (step_ready),
      .step_ctx      (step_ctx),
      .step_gen      (step_gen),
      .step_num      (step_num),
      .step_die      (step_die),
      .step_host     (step_host),
      .step_pt       (step_pt),
      .step_offsets  (step_offsets),
      .step_mask     (step_mask),
      .step_syn_mask (step_syn_mask),
      .step_soft     (step_soft),
      .step_senses   (step_senses),
      .step_slots    (step_slots),
      .step_slot_gens(step_slot_gens),
      .block_valid   (rm_stage_valid_reg),
      .block_die     (rm_stage_die_reg),
      .block_ctx     (rm_stage_ctx_reg),
      .pend_set_valid(pend_set_valid),
      .pend_set_ctx  (rm_stage_ctx_reg),
      .pend_set_gen  (rm_stage_gen_reg),
      .drop_ready    (!drop_ev_valid_reg),
      .drop_valid    (drop_valid),
      .drop_ctx      (drop_ctx),
      .drop_gen      (drop_gen),
      .drop_step     (drop_step),
      .cfg_first_age (cfg_first_age),
      .enq_valid     (enq_valid),
      .enq_first     (enq_first),
      .enq_ctx       (enq_ctx),
      .enq_die       (enq_die),
      .enq_bg        (enq_bg),
      .enq_gen       (enq_gen),
      .enq_step      (enq_step),
      .enq_pt        (enq_pt),
      .enq_offsets   (enq_offsets),
      .enq_mask      (enq_mask),
      .enq_syn_mask  (enq_syn_mask),
      .enq_soft      (enq_soft),
      .enq_senses    (enq_senses),
      .enq_slots     (enq_slots),
      .enq_slot_gens (enq_slot_gens)
  );

  assign enq_word = {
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

  // STEP STORE

  wire                 store_rd_en;
  wire [RRM_CTX_W-1:0] store_rd_ctx;
  wire [     ST_W-1:0] store_rd_data;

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

  // QUEUES

  wire                 pop_valid;
  wire [DIE_IDX_W-1:0] pick_die;
  wire                 pick_bg;

  rrm_die_queue #(
      .DIE_COUNT(DIE_COUNT),
      .CTX_TOTAL(CTX_TOTAL)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .enq_valid   (enq_valid),
      .enq_ctx     (enq_ctx),
      .enq_die     (enq_die),
      .enq_bg      (enq_bg),
      .enq_gen     (enq_gen),
      .enq_step    (enq_step),
      .pop_valid   (pop_valid),
      .pop_die     (pick_die),
      .pop_bg      (pick_bg),
      .pop_ctx     (pop_ctx),
      .unlink_valid(rm_stage_done && rm_found),
      .unlink_ctx  (rm_stage_ctx_reg),
      .accept_ctx  (rm_ctx),
      .accept_die  (accept_die),
      .look_ctx    (rm_stage_ctx_reg),
      .look_queued (look_queued),
      .look_die    (look_die),
      .look_gen    (look_gen),
      .look_step   (look_step),
      .host_valid  (host_valid),
      .bg_valid    (bg_valid)
  );

  // PICKER

  wire [DIE_COUNT-1:0] idle;
  wire [DIE_COUNT-1:0] use_bg;
  wire [DIE_COUNT-1:0] queue_any;
  wire [DIE_COUNT-1:0] restore_want;
  wire [DIE_COUNT-1:0] eligible_cont;
  wire [DIE_COUNT-1:0] eligible;
  wire [DIE_COUNT-1:0] eligible_first;
  wire [DIE_COUNT-1:0] first_grant;
  wire [DIE_COUNT-1:0] normal_grant;
  wire [DIE_COUNT-1:0] grant;
  wire                 first_any;
  wire [DIE_COUNT-1:0] eligible_other;
  wire                 other_any;
  wire                 use_first;
  wire                 pick_fire;
  wire                 pick_cont;
  wire                 pick_restore;
  wire [          1:0] pick_kind;
  wire [RRM_CTX_W-1:0] pick_ctx;
  reg  [DIE_IDX_W-1:0] grant_index;
  reg  [          7:0] first_age_reg;
  wire                 issue_free;

  genvar die;
  generate
    for (die = 0; die < DIE_COUNT; die = die + 1) begin : g_eligible
      assign use_bg[die] = bg_valid[die] && (!host_valid[die] || (burst_reg[die] >= cfg_host_burst));
      assign eligible_first[die] = eligible[die] && idle[die] && fresh_reg[die] &&
          !out_of_service_reg[die] && !restore_want[die];
    end
  endgenerate

  assign idle = ~own_reg & ~pipe_reg & ~wait_reg;
  assign queue_any = host_valid | bg_valid;
  assign restore_want = ~out_of_service_reg &
      (restore_req_reg | ({DIE_COUNT{cfg_auto_restore}} & nonzero_known & ~queue_any));
  assign eligible_cont = own_reg & ~pipe_reg & ~wait_reg & ~out_of_service_reg;
  assign eligible = (eligible_cont | (idle & (restore_want | queue_any))) & ~rm_block;

  assign eligible_other = eligible & ~eligible_first;
  assign use_first = first_any && ((first_age_reg < cfg_first_age) || !other_any);
  assign grant = use_first ? first_grant : normal_grant;
  assign pick_fire = (first_any || other_any) && issue_free;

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

  rrm_rr_arb #(
      .N(DIE_COUNT)
  ) u_normal_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (eligible_other),
      .advance    (pick_fire && !use_first),
      .grant      (normal_grant),
      .grant_valid(other_any)
  );

  // Bounded priority of first ops
  always @(posedge clk) begin
    if (!rst_n) begin
      first_age_reg <= 8'd0;
    end else if (pick_fire) begin
      if (!use_first) begin
        first_age_reg <= 8'd0;
      end else if (other_any && (first_age_reg != 8'hFF)) begin
        first_age_reg <= first_age_reg + 8'd1;
      end
    end
  end

  integer grant_bit;
  always @(*) begin
    grant_index = {DIE_IDX_W{1'b0}};
    for (grant_bit = 0; grant_bit < DIE_COUNT; grant_bit = grant_bit + 1) begin
      if (grant[grant_bit]) begin
        grant_index = grant_index | grant_bit[DIE_IDX_W-1:0];
      end
    end
  end

  assign pick_die = grant_index;
  assign pick_cont = eligible_cont[pick_die];
  assign pick_restore = !pick_cont && restore_want[pick_die];
  assign pick_bg = use_bg[pick_die];
  assign pick_kind = pick_cont ? KIND_CONT : pick_restore ? KIND_RESTORE :
      out_of_service_reg[pick_die] ? KIND_DRAIN : KIND_NEW;
  assign pop_valid = pick_fire && !pick_cont && !pick_restore;
  assign pick_ctx = pick_cont ? own_ctx_reg[pick_die] : pop_ctx;
  assign store_rd_en = pick_fire && !pick_restore;
  assign store_rd_ctx = pick_ctx;

  // ISSUE

  reg                                   issue_valid_reg;
  reg  [                 DIE_IDX_W-1:0] issue_die_reg;
  reg  [                 RRM_CTX_W-1:0] issue_ctx_reg;
  reg  [                           1:0] issue_kind_reg;

  reg                                   opq_valid_reg;
  reg  [                 RRM_CTX_W-1:0] opq_ctx_reg;
  reg  [                 RRM_GEN_W-1:0] opq_gen_reg;
  reg  [                 RRM_SEQ_W-1:0] opq_seq_reg;
  reg  [             RRM_OP_TYPE_W-1:0] opq_type_reg;
  reg  [                 DIE_IDX_W-1:0] opq_die_reg;
  reg  [                  RRM_PT_W-1:0] opq_pt_reg;
  reg                                   opq_bank_reg;
  reg  [                RRM_STEP_W-1:0] opq_step_reg;
  reg  [             RRM_OFFSETS_W-1:0] opq_offsets_reg;
  reg  [              RRM_CW_COUNT-1:0] opq_mask_reg;
  reg  [              RRM_CW_COUNT-1:0] opq_syn_mask_reg;
  reg                                   opq_soft_reg;
  reg  [                RRM_SLOT_W-1:0] opq_slot_reg;
  reg  [             RRM_SLOTGEN_W-1:0] opq_slot_gen_reg;
  reg  [               RRM_SENSE_W-1:0] opq_sense_reg;
  reg  [           RRM_USEC_PORT_W-1:0] opq_deadline_reg;

  wire [             RRM_OFFSETS_W-1:0] issue_offsets;
  wire [              RRM_CW_COUNT-1:0] issue_mask;
  wire [              RRM_CW_COUNT-1:0] issue_syn_mask;
  wire [                RRM_STEP_W-1:0] issue_step;
  wire                                  issue_soft;
  wire [               RRM_SENSE_W-1:0] issue_senses;
  wire [   RRM_CW_COUNT*RRM_SLOT_W-1:0] issue_slots;
  wire [RRM_CW_COUNT*RRM_SLOTGEN_W-1:0] issue_slot_gens;
  wire [                  RRM_PT_W-1:0] issue_pt;
  wire [                 RRM_GEN_W-1:0] issue_gen;
  wire                                  issue_bank;
  wire [                RRM_LEVELS-1:0] issue_level_mask;
  wire                                  issue_match;
  wire                                  issue_is_job;
  wire                                  issue_tainted;
  wire                                  issue_is_op;
  wire                                  issue_is_set;
  wire [             RRM_OP_TYPE_W-1:0] issue_type;
  wire [              RRM_CW_IDX_W-1:0] issue_codeword;
  wire [               RRM_SENSE_W-1:0] issue_sense;
  wire                                  issue_done;
  wire                                  issue_op_fire;
  wire                                  issue_release;
  wire                                  opq_load_ok;
  wire [                 RRM_SEQ_W-1:0] issue_seq;
  wire [           RRM_USEC_PORT_W-1:0] issue_deadline;

  assign issue_offsets = store_rd_data[ST_OFFSETS_LSB+:RRM_OFFSETS_W];
  assign issue_mask = store_rd_data[ST_MASK_LSB+:RRM_CW_COUNT];
  assign issue_syn_mask = store_rd_data[ST_SYN_LSB+:RRM_CW_COUNT];
  assign issue_step = store_rd_data[ST_STEP_LSB+:RRM_STEP_W];
  assign issue_soft = store_rd_data[ST_SOFT_BIT];
  assign issue_senses = store_rd_data[ST_SENSES_LSB+:RRM_SENSE_W];
  assign issue_slots = store_rd_data[ST_SLOTS_LSB+:RRM_CW_COUNT*RRM_SLOT_W];
  assign issue_slot_gens = store_rd_data[ST_SLOTGENS_LSB+:RRM_CW_COUNT*RRM_SLOTGEN_W];
  assign issue_pt = store_rd_data[ST_PT_LSB+:RRM_PT_W];
  assign issue_gen = store_rd_data[ST_GEN_LSB+:RRM_GEN_W];
  assign issue_bank = bank_reg[issue_ctx_reg[CTX_IDX_W-1:0]];

  generate
    for (level = 0; level < RRM_LEVELS; level = level + 1) begin : g_issue_levels
      assign issue_level_mask[level] = (level_pt[issue_bank][level*RRM_PT_W+:RRM_PT_W] == issue_pt);
    end
  endgenerate


  assign issue_is_job = (issue_kind_reg == KIND_NEW) || (issue_kind_reg == KIND_CONT);
  assign issue_tainted = issue_is_job && taint_reg[issue_die_reg];
  assign issue_is_op = (issue_kind_reg == KIND_RESTORE) || (issue_is_job && !issue_tainted);
  assign issue_codeword = codeword_reg[issue_die_reg];
  assign issue_sense = sense_reg[issue_die_reg];
  assign issue_type = (issue_kind_reg == KIND_RESTORE) ? RRM_OP_RESTORE :
      (phase_reg[issue_die_reg] == PHASE_DATA_OUT) ? RRM_OP_DATA_OUT :
      !issue_match ? RRM_OP_SET_OFFSETS : issue_soft ? RRM_OP_SENSE : RRM_OP_READ;
  assign issue_is_set = (issue_type == RRM_OP_SET_OFFSETS) || (issue_type == RRM_OP_RESTORE);
  assign issue_seq = seq_reg[issue_die_reg] + SEQ_ONE;
  assign issue_deadline = (issue_type == RRM_OP_DATA_OUT) ?
      usec_now[RRM_USEC_PORT_W-1:0] + cfg_dec_deadline : {RRM_USEC_PORT_W{1'b0}};

  assign opq_load_ok = !opq_valid_reg || opq_ready;
  assign issue_op_fire = issue_valid_reg && issue_is_op && opq_load_ok;
  assign issue_ev_valid = issue_valid_reg && !issue_is_op;
  assign issue_done = issue_op_fire || (issue_ev_valid && issue_ev_grant);
  assign issue_release = issue_ev_valid && issue_ev_grant && issue_tainted;
  assign issue_free = !issue_valid_reg || issue_done;
  // A drained job never had an op, and a tainted one reports the ops it had.
  assign issue_ev_data = (issue_kind_reg == KIND_DRAIN) ? {
    issue_ctx_reg, issue_gen, issue_step, {RRM_USEC_PORT_W{1'b0}}, 2'b00, RRM_STEP_OP_TIMEOUT
  } : {
    issue_ctx_reg,
    issue_gen,
    issue_step,
    own_deadline_reg[issue_die_reg],
    own_data_out_reg[issue_die_reg],
    own_issued_reg[issue_die_reg],
    RRM_STEP_TAINTED
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_reg <= 1'b0;
    end else if (issue_free) begin
      issue_valid_reg <= pick_fire;
    end
  end

  always @(posedge clk) begin
    if (pick_fire && issue_free) begin
      issue_die_reg  <= pick_die;
      issue_ctx_reg  <= pick_ctx;
      issue_kind_reg <= pick_kind;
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

  always @(posedge clk) begin
    if (issue_op_fire) begin
      opq_die_reg      <= issue_die_reg;
      opq_type_reg     <= issue_type;
      opq_seq_reg      <= issue_seq;
      opq_deadline_reg <= issue_deadline;
      if (issue_kind_reg == KIND_RESTORE) begin
        opq_ctx_reg      <= RRM_CTX_NONE;
        opq_gen_reg      <= {RRM_GEN_W{1'b0}};
        opq_pt_reg       <= {RRM_PT_W{1'b0}};
        opq_bank_reg     <= 1'b0;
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
        opq_sense_reg    <= issue_sense;
        opq_slot_reg     <= issue_slots[issue_codeword*RRM_SLOT_W+:RRM_SLOT_W];
        opq_slot_gen_reg <= issue_slot_gens[issue_codeword*RRM_SLOTGEN_W+:RRM_SLOTGEN_W];
        if (issue_soft && (issue_type == RRM_OP_DATA_OUT)) begin
          opq_mask_reg     <= {{(RRM_CW_COUNT - 1) {1'b0}}, 1'b1} << issue_codeword;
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

  // STATUS INTAKE

  reg                       status_valid_reg;
  reg  [              39:0] status_data_reg;
  wire [     DIE_IDX_W-1:0] status_die;
  wire                      status_die_ok;
  wire                      status_crc_ok;
  wire                      status_match;
  wire                      status_live;
  wire                      status_ok;
  wire [ RRM_OP_TYPE_W-1:0] status_type;
  wire                      status_restore;
  wire                      status_tainted;
  wire                      status_release;
  wire                      status_advance;
  wire [RRM_STEP_RES_W-1:0] status_result;
  wire [    RRM_CW_COUNT:0] status_first_cw;
  wire [    RRM_CW_COUNT:0] status_next_cw;
  wire                      status_more_senses;
  wire                      status_next_phase;
  wire [   RRM_SENSE_W-1:0] status_next_sense;
  wire [  RRM_CW_IDX_W-1:0] status_next_codeword;
  wire                      track_ok_valid;
  wire                      track_error_valid;

  assign s_opst_tready = rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      status_valid_reg <= 1'b0;
    end else begin
      status_valid_reg <= s_opst_tvalid;
    end
  end

  always @(posedge clk) begin
    if (s_opst_tvalid) begin
      status_data_reg <= s_opst_tdata[39:0];
    end
  end

  assign status_die = status_data_reg[RRM_OPST_DIE_LSB+:DIE_IDX_W];
  assign status_die_ok = ({1'b0, status_data_reg[RRM_OPST_DIE_LSB+:RRM_DIE_W]} < DIE_LIMIT);
  assign status_type = status_data_reg[RRM_OPST_TYPE_LSB+:RRM_OP_TYPE_W];
  assign status_crc_ok = (status_crc(
      status_data_reg[31:0]
  ) == status_data_reg[RRM_OPST_CHECK_LSB+:8]);
  assign status_match = status_valid_reg && status_crc_ok && status_die_ok &&
      record_valid_reg[status_die] &&
      (record_ctx_reg[status_die] == status_data_reg[RRM_OPST_CTX_LSB+:RRM_CTX_W]) &&
      (record_gen_reg[status_die] == status_data_reg[RRM_OPST_GEN_LSB+:RRM_GEN_W]) &&
      (seq_reg[status_die] == status_data_reg[RRM_OPST_SEQ_LSB+:RRM_SEQ_W]) &&
      (record_type_reg[status_die] == status_type);
  assign status_live = status_match && !out_of_service_reg[status_die];
  assign status_ok = (status_data_reg[RRM_OPST_RESULT_LSB+:RRM_OPST_RESULT_W] == RRM_OPST_OK);
  assign status_restore = own_restore_reg[status_die];
  assign status_tainted = taint_reg[status_die];

  // Next position of a soft step
  assign status_first_cw = next_codeword(own_mask_reg[status_die], {(RRM_CW_IDX_W + 1) {1'b0}});
  assign status_next_cw = next_codeword(
      own_mask_reg[status_die], {1'b0, codeword_reg[status_die]} + 1'b1
  );
  assign status_more_senses = ({1'b0, sense_reg[status_die]} + 1'b1) <
      {1'b0, own_senses_reg[status_die]};

  // Step ends here unless another op of the step follows
  reg status_continue;
  reg status_phase_value;
  reg [RRM_SENSE_W-1:0] status_sense_value;
  reg [RRM_CW_IDX_W-1:0] status_codeword_value;
  always @(*) begin
    status_continue       = 1'b0;
    status_phase_value    = phase_reg[status_die];
    status_sense_value    = sense_reg[status_die];
    status_codeword_value = codeword_reg[status_die];
    case (status_type)
      RRM_OP_SET_OFFSETS: begin
        status_continue = 1'b1;
      end
      RRM_OP_READ: begin
        status_continue    = 1'b1;
        status_phase_value = PHASE_DATA_OUT;
      end
      RRM_OP_SENSE: begin
        if (status_first_cw[RRM_CW_COUNT]) begin
          status_continue       = 1'b1;
          status_phase_value    = PHASE_DATA_OUT;
          status_codeword_value = status_first_cw[RRM_CW_IDX_W-1:0];
        end else if (status_more_senses) begin
          status_continue    = 1'b1;
          status_sense_value = sense_reg[status_die] + 1'b1;
        end
      end
      RRM_OP_DATA_OUT: begin
        if (own_soft_reg[status_die] && status_next_cw[RRM_CW_COUNT]) begin
          status_continue       = 1'b1;
          status_codeword_value = status_next_cw[RRM_CW_IDX_W-1:0];
        end else if (own_soft_reg[status_die] && status_more_senses) begin
          status_continue    = 1'b1;
          status_phase_value = PHASE_ACCESS;
          status_sense_value = sense_reg[status_die] + 1'b1;
        end
      end
      default: begin
        status_continue = 1'b0;
      end
    endcase
  end

  assign status_advance = status_live && status_ok && !status_tainted && !status_restore &&
      status_continue;
  assign status_release = status_live && !status_advance;
  assign status_next_phase = status_phase_value;
  assign status_next_sense = status_sense_value;
  assign status_next_codeword = status_codeword_value;
  assign track_ok_valid = status_live && status_ok && !status_tainted &&
      ((status_type == RRM_OP_SET_OFFSETS) || (status_type == RRM_OP_RESTORE));
  assign track_error_valid = status_live && !status_ok;

  assign status_result = !status_ok ? RRM_STEP_OP_ERROR :
      status_tainted ? RRM_STEP_TAINTED : RRM_STEP_DONE;
  assign status_ev_valid = status_release && !status_restore;
  assign status_ev_data = {
    own_ctx_reg[status_die],
    own_gen_reg[status_die],
    own_step_reg[status_die],
    own_deadline_reg[status_die],
    own_data_out_reg[status_die],
    own_issued_reg[status_die],
    status_result
  };

  // OP TIMERS

  reg  [ DIE_IDX_W-1:0] sweep_reg;
  wire [RRM_USEC_W-1:0] sweep_age;
  wire                  sweep_expired;
  wire                  sweep_hold;
  wire                  sweep_fire;

  assign sweep_age = usec_now - stamp_reg[sweep_reg];
  assign sweep_expired = wait_reg[sweep_reg] && timer_run_reg[sweep_reg] &&
      (sweep_age > {{(RRM_USEC_W - 16) {1'b0}}, cfg_op_timeout});

  // A status for the swept die in the same cycle wins, and the sweep comes back to it.
  assign sweep_ev_valid = sweep_expired && !own_restore_reg[sweep_reg] &&
      !(status_valid_reg && (status_die == sweep_reg));
  assign sweep_hold = sweep_expired &&
      ((status_valid_reg && (status_die == sweep_reg)) || (sweep_ev_valid && !sweep_ev_grant));
  assign sweep_fire = sweep_expired && !sweep_hold;
  assign sweep_ev_data = {
    own_ctx_reg[sweep_reg],
    own_gen_reg[sweep_reg],
    own_step_reg[sweep_reg],
    own_deadline_reg[sweep_reg],
    own_data_out_reg[sweep_reg],
    own_issued_reg[sweep_reg],
    RRM_STEP_OP_TIMEOUT
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_reg <= {DIE_IDX_W{1'b0}};
    end else if (!sweep_hold) begin
      sweep_reg <= (sweep_reg == LAST_DIE) ? {DIE_IDX_W{1'b0}} : sweep_reg + 1'b1;
    end
  end

  // DIE COMMANDS

  wire [DIE_IDX_W-1:0] command_die;
  wire                 command_hit;
  wire                 command_invalidate;
  wire                 command_restore;
  wire                 command_release;

  assign command_die = die_cmd_die[DIE_IDX_W-1:0];
  assign command_hit = die_cmd_valid && ({1'b0, die_cmd_die} < DIE_LIMIT);
  assign command_invalidate = command_hit && (die_cmd_op == RRM_DIE_CMD_INVALIDATE);
  assign command_restore = command_hit && (die_cmd_op == RRM_DIE_CMD_RESTORE);
  assign command_release = command_hit && (die_cmd_op == RRM_DIE_CMD_RELEASE);

  // TRACKER

  rrm_die_track #(
      .DIE_COUNT(DIE_COUNT)
  ) u_track (
      .clk                (clk),
      .rst_n              (rst_n),
      .wr_valid           (issue_op_fire && issue_is_set),
      .wr_die             (issue_die_reg),
      .wr_mask            (issue_kind_reg == KIND_RESTORE ? ALL_LEVELS : issue_level_mask),
      .wr_offsets         (issue_kind_reg == KIND_RESTORE ? {RRM_OFFSETS_W{1'b0}} : issue_offsets),
      .ok_valid           (track_ok_valid),
      .ok_die             (status_die),
      .ok_mask            (set_mask_reg[status_die]),
      .error_clear_valid  (track_error_valid),
      .error_clear_die    (status_die),
      .timeout_clear_valid(sweep_fire),
      .timeout_clear_die  (sweep_reg),
      .command_clear_valid(command_invalidate),
      .command_clear_die  (command_die),
      .cmp_die            (issue_die_reg),
      .cmp_mask           (issue_level_mask),
      .cmp_offsets        (issue_offsets),
      .cmp_match          (issue_match),
      .nonzero_known      (nonzero_known)
  );

  // REMOVAL
  // NOT_QUEUED is answered only while the job holds its die or is in the issue
  // stage. A job found nowhere has its step still on the way, or already ended,
  // so the removal is left pending at the enqueue slot and answered when the
  // step arrives. A job enqueued in the cycle its removal was accepted may sit
  // on another die than the one blocked, and the stage then retries on that die.
  wire rm_queued;
  wire rm_owner;
  wire rm_in_issue;

  assign rm_ready = !rm_stage_valid_reg || rm_stage_done;
  assign rm_queued = look_queued && (look_gen == rm_stage_gen_reg);
  assign rm_found = rm_queued && (look_die == rm_stage_die_reg);
  assign rm_moved = rm_queued && (look_die != rm_stage_die_reg);
  assign rm_owner = own_reg[look_die] && !own_restore_reg[look_die] &&
      (own_ctx_reg[look_die] == rm_stage_ctx_reg);
  assign rm_in_issue = issue_valid_reg && (issue_kind_reg != KIND_RESTORE) &&
      (issue_ctx_reg == rm_stage_ctx_reg);
  assign rm_answer = rm_found || (!rm_moved && (rm_owner || rm_in_issue));
  assign rm_ev_valid = rm_stage_valid_reg && rm_answer;
  assign rm_stage_done = rm_stage_valid_reg && (rm_answer ? rm_ev_grant : !rm_moved);
  assign pend_set_valid = rm_stage_valid_reg && !rm_answer && !rm_moved;
  assign rm_ev_data = {
    rm_stage_ctx_reg,
    rm_stage_gen_reg,
    look_step,
    {RRM_USEC_PORT_W{1'b0}},
    2'b00,
    rm_found ? RRM_STEP_REMOVED : RRM_STEP_NOT_QUEUED
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      rm_stage_valid_reg <= 1'b0;
    end else if (rm_ready) begin
      rm_stage_valid_reg <= rm_valid;
    end
  end

  always @(posedge clk) begin
    if (rm_valid && rm_ready) begin
      rm_stage_ctx_reg <= rm_ctx;
      rm_stage_gen_reg <= rm_gen;
      rm_stage_die_reg <= accept_die;
    end else if (rm_stage_valid_reg && rm_moved) begin
      rm_stage_die_reg <= look_die;
    end
  end

  // Answer for a step dropped at the enqueue slot
  always @(posedge clk) begin
    if (!rst_n) begin
      drop_ev_valid_reg <= 1'b0;
    end else if (drop_valid) begin
      drop_ev_valid_reg <= 1'b1;
    end else if (drop_ev_grant) begin
      drop_ev_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (drop_valid) begin
      drop_ev_ctx_reg  <= drop_ctx;
      drop_ev_gen_reg  <= drop_gen;
      drop_ev_step_reg <= drop_step;
    end
  end

  assign drop_ev_data = {
    drop_ev_ctx_reg,
    drop_ev_gen_reg,
    drop_ev_step_reg,
    {RRM_USEC_PORT_W{1'b0}},
    2'b00,
    RRM_STEP_REMOVED
  };

  generate
    for (die = 0; die < DIE_COUNT; die = die + 1) begin : g_rm_block
      assign rm_block[die] = rm_stage_valid_reg && (rm_stage_die_reg == die);
    end
  endgenerate

  // STEP EVENTS

  wire                  ev_push;
  wire [      EV_W-1:0] ev_in_data;
  wire [      EV_W-1:0] ev_out_data;
  wire [EV_LEVEL_W-1:0] ev_level;

  assign sweep_ev_grant = ev_in_ready && !status_ev_valid;
  assign issue_ev_grant = ev_in_ready && !status_ev_valid && !sweep_ev_valid;
  assign drop_ev_grant = ev_in_ready && !status_ev_valid && !sweep_ev_valid && !issue_ev_valid;
  assign rm_ev_grant = ev_in_ready && !status_ev_valid && !sweep_ev_valid && !issue_ev_valid &&
      !drop_ev_valid_reg;
  assign ev_push = status_ev_valid || (sweep_ev_valid && sweep_ev_grant) ||
      (issue_ev_valid && issue_ev_grant) || (drop_ev_valid_reg && drop_ev_grant) ||
      (rm_ev_valid && rm_ev_grant);
  assign ev_in_data = status_ev_valid ? status_ev_data : sweep_ev_valid ? sweep_ev_data :
      issue_ev_valid ? issue_ev_data : drop_ev_valid_reg ? drop_ev_data : rm_ev_data;

  rrm_fifo #(
      .WIDTH(EV_W),
      .DEPTH(EV_DEPTH)
  ) u_event_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ev_push),
      .in_ready (ev_in_ready),
      .in_data  (ev_in_data),
      .out_valid(sev_valid),
      .out_ready(sev_ready),
      .out_data (ev_out_data),
      .level    (ev_level)
  );

  assign sev_ctx = ev_out_data[EV_CTX_LSB+:RRM_CTX_W];
  assign sev_gen = ev_out_data[EV_GEN_LSB+:RRM_GEN_W];
  assign sev_step = ev_out_data[EV_STEP_LSB+:RRM_STEP_W];
  assign sev_result = ev_out_data[EV_RESULT_LSB+:RRM_STEP_RES_W];
  assign sev_issued = ev_out_data[EV_ISSUED_BIT];
  assign sev_data_out = ev_out_data[EV_DATA_OUT_BIT];
  assign sev_deadline = ev_out_data[EV_DEADLINE_LSB+:RRM_USEC_PORT_W];

  // PER-DIE STATE

  wire opq_handshake;
  assign opq_handshake = opq_valid_reg && opq_ready;

  generate
    for (die = 0; die < DIE_COUNT; die = die + 1) begin : g_die
      wire pick_hit;
      wire issue_hit;
      wire issue_op_hit;
      wire status_hit;
      wire sweep_hit;
      wire release_hit;
      wire timer_start;

      assign pick_hit = pick_fire && (pick_die == die);
      assign issue_hit = issue_done && (issue_die_reg == die);
      assign issue_op_hit = issue_op_fire && (issue_die_reg == die);
      assign status_hit = status_match && (status_die == die);
      assign sweep_hit = sweep_fire && (sweep_reg == die);
      assign release_hit = (issue_release && (issue_die_reg == die)) ||
          (status_release && (status_die == die)) || sweep_hit;
      // The timer also starts at the request handshake, so an op whose sent
      // pulse is lost still times out. The sent pulse restarts it.
      assign timer_start = (opq_handshake && (opq_die_reg == die)) ||
          (op_sent_valid && (op_sent_die == die));

      // Control
      always @(posedge clk) begin
        if (!rst_n) begin
          own_reg[die]            <= 1'b0;
          own_restore_reg[die]    <= 1'b0;
          pipe_reg[die]           <= 1'b0;
          wait_reg[die]           <= 1'b0;
          timer_run_reg[die]      <= 1'b0;
          record_valid_reg[die]   <= 1'b0;
          out_of_service_reg[die] <= 1'b0;
          taint_reg[die]          <= 1'b0;
          restore_req_reg[die]    <= 1'b0;
          fresh_reg[die]          <= 1'b0;
          own_issued_reg[die]     <= 1'b0;
          own_data_out_reg[die]   <= 1'b0;
          phase_reg[die]          <= PHASE_ACCESS;
          sense_reg[die]          <= {RRM_SENSE_W{1'b0}};
          codeword_reg[die]       <= {RRM_CW_IDX_W{1'b0}};
          seq_reg[die]            <= {RRM_SEQ_W{1'b0}};
          burst_reg[die]          <= 8'd0;
        end else begin
          // Ownership
          if (pick_hit && (pick_kind == KIND_NEW)) begin
            own_reg[die]          <= 1'b1;
            own_issued_reg[die]   <= 1'b0;
            own_data_out_reg[die] <= 1'b0;
            phase_reg[die]        <= PHASE_ACCESS;
            sense_reg[die]        <= {RRM_SENSE_W{1'b0}};
          end
          if (issue_op_hit && issue_is_job) begin
            own_issued_reg[die] <= 1'b1;
          end
          if (issue_op_hit && issue_is_job && (issue_type == RRM_OP_DATA_OUT)) begin
            own_data_out_reg[die] <= 1'b1;
          end
          if (pick_hit && (pick_kind == KIND_RESTORE)) begin
            own_reg[die]         <= 1'b1;
            own_restore_reg[die] <= 1'b1;
          end
          if (release_hit) begin
            own_reg[die]         <= 1'b0;
            own_restore_reg[die] <= 1'b0;
          end

          // Pipeline and outstanding op
          if (pick_hit) begin
            pipe_reg[die] <= 1'b1;
          end
          if (issue_hit) begin
            pipe_reg[die] <= 1'b0;
          end
          if (issue_op_hit) begin
            wait_reg[die]         <= 1'b1;
            record_valid_reg[die] <= 1'b1;
            seq_reg[die]          <= issue_seq;
          end
          if (timer_start && wait_reg[die]) begin
            timer_run_reg[die] <= 1'b1;
          end
          if (status_hit || sweep_hit || issue_op_hit) begin
            timer_run_reg[die] <= 1'b0;
          end
          if (status_hit || sweep_hit) begin
            wait_reg[die] <= 1'b0;
          end
          if (status_hit || (command_release && (command_die == die))) begin
            record_valid_reg[die] <= 1'b0;
          end

          // Service
          if (sweep_hit) begin
            out_of_service_reg[die] <= 1'b1;
          end
          if ((status_hit && out_of_service_reg[die]) ||
              (command_release && (command_die == die))) begin
            out_of_service_reg[die] <= 1'b0;
          end

          // Taint from a die-invalidate while a job or restore holds the die.
          // An owner released in the same cycle has already ended its step,
          // so the taint must not carry over to the die's next job.
          if (release_hit) begin
            taint_reg[die] <= 1'b0;
          end
          if (command_invalidate && (command_die == die) && own_reg[die] && !release_hit) begin
            taint_reg[die] <= 1'b1;
          end

          // Only a first step that finds its die idle gets priority at the picker,
          // so first steps waiting behind busy dies do not delay a new one.
          if (pick_hit) begin
            fresh_reg[die] <= 1'b0;
          end
          if (enq_first && (enq_die == die) && idle[die]) begin
            fresh_reg[die] <= 1'b1;
          end

          // Restore request
          if (pick_hit && (pick_kind == KIND_RESTORE)) begin
            restore_req_reg[die] <= 1'b0;
          end
          if (command_restore && (command_die == die)) begin
            restore_req_reg[die] <= 1'b1;
          end

          // Step position
          if (status_hit && status_advance) begin
            phase_reg[die]    <= status_next_phase;
            sense_reg[die]    <= status_next_sense;
            codeword_reg[die] <= status_next_codeword;
          end

          // Host burst
          if (pick_hit && ((pick_kind == KIND_NEW) || (pick_kind == KIND_DRAIN))) begin
            if (pick_bg || !bg_valid[die]) begin
              burst_reg[die] <= 8'd0;
            end else if (burst_reg[die] != 8'hFF) begin
              burst_reg[die] <= burst_reg[die] + 8'd1;
            end
          end
        end
      end

      // Job and op record
      always @(posedge clk) begin
        if (pick_hit && (pick_kind == KIND_NEW)) begin
          own_ctx_reg[die] <= pop_ctx;
        end
        if (issue_op_hit) begin
          own_gen_reg[die]     <= issue_gen;
          own_step_reg[die]    <= issue_step;
          own_soft_reg[die]    <= issue_soft;
          own_mask_reg[die]    <= issue_mask;
          own_senses_reg[die]  <= issue_senses;
          record_ctx_reg[die]  <= (issue_kind_reg == KIND_RESTORE) ? RRM_CTX_NONE : issue_ctx_reg;
          record_gen_reg[die]  <= (issue_kind_reg == KIND_RESTORE) ? {RRM_GEN_W{1'b0}} : issue_gen;
          record_type_reg[die] <= issue_type;
          set_mask_reg[die]    <= (issue_kind_reg == KIND_RESTORE) ? ALL_LEVELS : issue_level_mask;
        end
        if (issue_op_hit && (issue_type == RRM_OP_DATA_OUT)) begin
          own_deadline_reg[die] <= issue_deadline;
        end
        if (timer_start) begin
          stamp_reg[die] <= usec_now;
        end
      end
    end
  endgenerate

  // EVENT COUNTS

  reg stale_reg;
  reg corrupt_reg;
  reg timeout_reg;
  reg error_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stale_reg   <= 1'b0;
      corrupt_reg <= 1'b0;
      timeout_reg <= 1'b0;
      error_reg   <= 1'b0;
    end else begin
      stale_reg   <= status_valid_reg && status_crc_ok && !status_match;
      corrupt_reg <= status_valid_reg && !status_crc_ok;
      timeout_reg <= sweep_fire;
      error_reg   <= track_error_valid;
    end
  end

  assign cnt_stale_status   = stale_reg;
  assign cnt_corrupt_status = corrupt_reg;
  assign cnt_op_timeout     = timeout_reg;
  assign cnt_op_error       = error_reg;

endmodule
