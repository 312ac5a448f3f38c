// Die scheduler: enqueue slot, per-die queues, removals and step events around the picker and die state.
`include "rrm_widths.vh"

module rrm_die_sched #(
    parameter integer DIE_COUNT = 128,
    parameter integer CTX_COUNT = 256,
    parameter integer XOR_EN = 1
) (
    input wire clk,
    input wire rst_n,

    // DESCRIPTOR BROADCAST
    input wire                  desc_wr_valid,
    input wire [`RRM_CTX_W-1:0] desc_wr_ctx,
    input wire [`RRM_DSC_W-1:0] desc_wr_data,

    // LOOKUP RESULT (FIRST STEPS)
    input  wire                        result_valid,
    input  wire [      `RRM_CTX_W-1:0] result_ctx,
    input  wire [      `RRM_GEN_W-1:0] result_gen,
    input  wire [      `RRM_DIE_W-1:0] result_die,
    input  wire                        result_host,
    input  wire [       `RRM_PT_W-1:0] result_pt,
    input  wire [   `RRM_CW_COUNT-1:0] result_cwmask,
    input  wire                        result_hit,
    input  wire [     `RRM_CONF_W-1:0] result_conf,
    input  wire [   `RRM_BLKGEN_W-1:0] result_blkgen,
    input  wire                        result_grp,
    input  wire [      `RRM_GRP_W-1:0] result_grp_slot,
    input  wire [`RRM_GRP_PLACE_W-1:0] result_grp_place,
    output wire                        first_room,

    // FIRST-READ OFFSETS
    input wire                      first_valid,
    input wire [    `RRM_CTX_W-1:0] first_ctx,
    input wire [`RRM_OFFSETS_W-1:0] first_offsets,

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

    // GROUP CLOSE AND FREE
    input  wire                  grp_close_valid,
    input  wire [`RRM_GRP_W-1:0] grp_close_slot,
    output wire                  grp_free_valid,
    output wire [`RRM_GRP_W-1:0] grp_free_slot,

    // STEP EVENTS
    output wire                        sev_valid,
    input  wire                        sev_ready,
    output wire [      `RRM_CTX_W-1:0] sev_ctx,
    output wire [      `RRM_GEN_W-1:0] sev_gen,
    output wire [     `RRM_STEP_W-1:0] sev_step,
    output wire [ `RRM_STEP_RES_W-1:0] sev_result,
    output wire                        sev_issued,
    output wire                        sev_data_out,
    output wire [`RRM_USEC_PORT_W-1:0] sev_deadline,

    // REMOVAL REQUESTS
    input  wire                  rm_valid,
    output wire                  rm_ready,
    input  wire [`RRM_CTX_W-1:0] rm_ctx,
    input  wire [`RRM_GEN_W-1:0] rm_gen,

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

    // OP SENT AND DRAIN TIME OF THE COMMAND BUILDER
    input wire                    op_sent_valid,
    input wire [  `RRM_DIE_W-1:0] op_sent_die,
    input wire [`RRM_DRAIN_W-1:0] cmd_drain,

    // OP STATUS
    input  wire                   s_opst_tvalid,
    output wire                   s_opst_tready,
    input  wire [`RRM_OPST_W-1:0] s_opst_tdata,

    // DIE COMMANDS
    input wire                      die_cmd_valid,
    input wire [    `RRM_DIE_W-1:0] die_cmd_die,
    input wire [`RRM_DIE_CMD_W-1:0] die_cmd_op,

    // TABLE WRITES
    input wire                       tbl_wr_valid,
    input wire                       tbl_wr_bank,
    input wire [`RRM_APB_ADDR_W-1:0] tbl_wr_addr,
    input wire [`RRM_APB_DATA_W-1:0] tbl_wr_data,

    // CONFIGURATION AND TIME
    input wire [`RRM_HOST_BURST_W-1:0] cfg_host_burst,
    input wire [ `RRM_FIRST_AGE_W-1:0] cfg_first_age,
    input wire [`RRM_OP_TIMEOUT_W-1:0] cfg_op_timeout,
    input wire [ `RRM_USEC_PORT_W-1:0] cfg_dec_deadline,
    input wire                         cfg_auto_restore,
    input wire                         cfg_plane_independent,
    input wire                         active_bank,
    input wire                         usec_tick,
    input wire [      `RRM_USEC_W-1:0] usec_now,

    // EVENT COUNTS
    output wire cnt_stale_status,
    output wire cnt_corrupt_status,
    output wire cnt_op_timeout,
    output wire cnt_op_error,
    output wire cnt_plane_ops,

    // PLANE MODE GUARD
    output wire plane_busy_sched
);

  `include "rrm_defs.vh"

  localparam integer CTX_TOTAL = CTX_COUNT + ((XOR_EN != 0) ? RRM_MEMBER_CTX : 0);
  localparam integer DIE_IDX_W = (DIE_COUNT > 1) ? $clog2(DIE_COUNT) : 1;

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

  // DECLARATIONS SHARED BY THE STAGES

  // Enqueue record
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

  // Queues
  wire [                 DIE_COUNT-1:0] host_valid;
  wire [                 DIE_COUNT-1:0] bg_valid;
  wire [       DIE_COUNT*RRM_CTX_W-1:0] die_head;
  wire [                 DIE_IDX_W-1:0] accept_die;
  wire                                  look_queued;
  wire [                 DIE_IDX_W-1:0] look_die;
  wire [                 RRM_GEN_W-1:0] look_gen;
  wire [                RRM_STEP_W-1:0] look_step;

  // Die state
  wire [                 DIE_COUNT-1:0] own_state;
  wire [                 DIE_COUNT-1:0] pipe_state;
  wire [                 DIE_COUNT-1:0] wait_state;
  wire [                 DIE_COUNT-1:0] out_of_service;
  wire [                 DIE_COUNT-1:0] taint_state;
  wire [                 DIE_COUNT-1:0] fresh_state;
  wire [                 DIE_COUNT-1:0] restore_request;
  wire [                 DIE_COUNT-1:0] burst_full;
  wire [                 DIE_COUNT-1:0] phase_state;
  wire [                 DIE_COUNT-1:0] nonzero_known;
  wire [       DIE_COUNT*RRM_CTX_W-1:0] own_ctx;
  wire                                  look_own;
  wire                                  look_own_restore;
  wire [                 RRM_CTX_W-1:0] look_own_ctx;

  // Pick and issue
  wire                                  pick_fire;
  wire [                 DIE_COUNT-1:0] pick_grant;
  wire [                 DIE_COUNT-1:0] pick_bg_select;
  wire [                 DIE_COUNT-1:0] pick_new_select;
  wire [                 DIE_COUNT-1:0] pick_restore_select;
  wire [                 DIE_COUNT-1:0] pick_drain_select;
  wire                                  pop_valid;
  wire [                 DIE_COUNT-1:0] pop_busy;
  wire                                  issue_valid;
  wire [                 DIE_IDX_W-1:0] issue_die;
  wire [                 RRM_CTX_W-1:0] issue_ctx;
  wire                                  issue_restore;
  wire                                  issue_is_job;
  wire                                  issue_done;
  wire                                  issue_op_fire;
  wire                                  issue_release;
  wire [             RRM_OP_TYPE_W-1:0] issue_type;
  wire [                 RRM_GEN_W-1:0] issue_gen;
  wire [                RRM_STEP_W-1:0] issue_step;
  wire                                  issue_soft;
  wire [              RRM_CW_COUNT-1:0] issue_mask;
  wire [               RRM_SENSE_W-1:0] issue_senses;
  wire [                 RRM_SEQ_W-1:0] issue_seq;
  wire [           RRM_USEC_PORT_W-1:0] issue_deadline;
  wire [                RRM_LEVELS-1:0] issue_level_mask;
  wire [             RRM_OFFSETS_W-1:0] issue_offsets;
  wire [               RRM_SENSE_W-1:0] issue_die_sense;
  wire [              RRM_CW_IDX_W-1:0] issue_die_codeword;
  wire [                 RRM_SEQ_W-1:0] issue_die_seq;
  wire [           RRM_USEC_PORT_W-1:0] issue_die_deadline;
  wire                                  issue_die_data_out;
  wire                                  issue_die_issued;

  // Tracker
  wire                                  issue_match;
  wire                                  issue_set_valid;
  wire [                RRM_LEVELS-1:0] issue_set_mask;
  wire [             RRM_OFFSETS_W-1:0] issue_set_offsets;
  wire [                 DIE_COUNT-1:0] track_ok_hit;
  wire [                 DIE_COUNT-1:0] track_error_hit;
  wire [                RRM_LEVELS-1:0] status_set_mask;
  wire                                  sweep_fire;
  wire [                 DIE_IDX_W-1:0] sweep_die;
  wire                                  command_invalidate;
  wire [                 DIE_IDX_W-1:0] command_die;

  // Removal stage
  reg                                   rm_stage_valid_reg;
  reg  [                 RRM_CTX_W-1:0] rm_stage_ctx_reg;
  reg  [                 RRM_GEN_W-1:0] rm_stage_gen_reg;
  reg  [                 DIE_IDX_W-1:0] rm_stage_die_reg;
  wire                                  rm_found;
  wire                                  rm_moved;
  wire                                  rm_answer;
  wire                                  rm_stage_done;
  reg  [                 DIE_COUNT-1:0] rm_block_reg;
  wire                                  rm_stage_valid_next;
  wire [                 DIE_IDX_W-1:0] rm_stage_die_next;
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
  wire                                  die_ev_valid;
  wire [                 RRM_CTX_W-1:0] die_ev_ctx;
  wire [                 RRM_GEN_W-1:0] die_ev_gen;
  wire [                RRM_STEP_W-1:0] die_ev_step;
  wire [           RRM_USEC_PORT_W-1:0] die_ev_deadline;
  wire                                  die_ev_data_out;
  wire                                  die_ev_issued;
  wire [            RRM_STEP_RES_W-1:0] die_ev_result;
  wire                                  issue_ev_valid;
  wire                                  issue_ev_grant;
  wire [                 RRM_CTX_W-1:0] issue_ev_ctx;
  wire [                 RRM_GEN_W-1:0] issue_ev_gen;
  wire [                RRM_STEP_W-1:0] issue_ev_step;
  wire [           RRM_USEC_PORT_W-1:0] issue_ev_deadline;
  wire                                  issue_ev_data_out;
  wire                                  issue_ev_issued;
  wire [            RRM_STEP_RES_W-1:0] issue_ev_result;
  wire                                  rm_ev_valid;
  wire                                  drop_ev_grant;
  wire                                  rm_ev_grant;

  // ENQUEUE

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

  // QUEUES

  rrm_die_queue #(
      .DIE_COUNT(DIE_COUNT),
      .CTX_TOTAL(CTX_TOTAL)
  ) u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .enq_valid    (enq_valid),
      .enq_ctx      (enq_ctx),
      .enq_die      (enq_die),
      .enq_bg       (enq_bg),
      .enq_gen      (enq_gen),
      .enq_step     (enq_step),
      .pop_valid    (pop_valid),
      .pop_grant    (pick_grant),
      .pop_bg_select(pick_bg_select),
      .die_head     (die_head),
      .pop_busy     (pop_busy),
      .unlink_valid (rm_stage_done && rm_found),
      .unlink_ctx   (rm_stage_ctx_reg),
      .accept_ctx   (rm_ctx),
      .accept_die   (accept_die),
      .look_ctx     (rm_stage_ctx_reg),
      .look_queued  (look_queued),
      .look_die     (look_die),
      .look_gen     (look_gen),
      .look_step    (look_step),
      .host_valid   (host_valid),
      .bg_valid     (bg_valid)
  );

  // PICKER, ISSUE AND OP REQUESTS

  rrm_die_pick #(
      .DIE_COUNT(DIE_COUNT),
      .CTX_TOTAL(CTX_TOTAL)
  ) u_pick (
      .clk                (clk),
      .rst_n              (rst_n),
      .desc_wr_valid      (desc_wr_valid),
      .desc_wr_ctx        (desc_wr_ctx),
      .desc_wr_bank       (desc_wr_data[RRM_DSC_BANK_BIT]),
      .desc_wr_plane      (desc_wr_data[RRM_DSC_PLANE_LSB+:RRM_PLANE_W]),
      .tbl_wr_valid       (tbl_wr_valid),
      .tbl_wr_bank        (tbl_wr_bank),
      .tbl_wr_addr        (tbl_wr_addr),
      .tbl_wr_data        (tbl_wr_data),
      .enq_valid          (enq_valid),
      .enq_first          (enq_first),
      .enq_ctx            (enq_ctx),
      .enq_gen            (enq_gen),
      .enq_step           (enq_step),
      .enq_pt             (enq_pt),
      .enq_offsets        (enq_offsets),
      .enq_mask           (enq_mask),
      .enq_syn_mask       (enq_syn_mask),
      .enq_soft           (enq_soft),
      .enq_senses         (enq_senses),
      .enq_slots          (enq_slots),
      .enq_slot_gens      (enq_slot_gens),
      .first_valid        (first_valid),
      .first_ctx          (first_ctx),
      .first_offsets      (first_offsets),
      .own_state          (own_state),
      .pipe_state         (pipe_state),
      .wait_state         (wait_state),
      .out_of_service     (out_of_service),
      .taint_state        (taint_state),
      .fresh_state        (fresh_state),
      .restore_request    (restore_request),
      .burst_full         (burst_full),
      .phase_state        (phase_state),
      .nonzero_known      (nonzero_known),
      .host_valid         (host_valid),
      .bg_valid           (bg_valid),
      .rm_block           (rm_block_reg),
      .pick_fire          (pick_fire),
      .pick_grant         (pick_grant),
      .pick_bg_select     (pick_bg_select),
      .pick_new_select    (pick_new_select),
      .pick_restore_select(pick_restore_select),
      .pick_drain_select  (pick_drain_select),
      .pop_valid          (pop_valid),
      .die_head           (die_head),
      .own_ctx            (own_ctx),
      .issue_valid        (issue_valid),
      .issue_die          (issue_die),
      .issue_ctx          (issue_ctx),
      .issue_restore      (issue_restore),
      .issue_is_job       (issue_is_job),
      .issue_done         (issue_done),
      .issue_op_fire      (issue_op_fire),
      .issue_release      (issue_release),
      .issue_type         (issue_type),
      .issue_gen          (issue_gen),
      .issue_step         (issue_step),
      .issue_soft         (issue_soft),
      .issue_mask         (issue_mask),
      .issue_senses       (issue_senses),
      .issue_seq          (issue_seq),
      .issue_deadline     (issue_deadline),
      .issue_level_mask   (issue_level_mask),
      .issue_offsets      (issue_offsets),
      .issue_die_sense    (issue_die_sense),
      .issue_die_codeword (issue_die_codeword),
      .issue_die_seq      (issue_die_seq),
      .issue_die_deadline (issue_die_deadline),
      .issue_die_data_out (issue_die_data_out),
      .issue_die_issued   (issue_die_issued),
      .issue_match        (issue_match),
      .issue_set_valid    (issue_set_valid),
      .issue_set_mask     (issue_set_mask),
      .issue_set_offsets  (issue_set_offsets),
      .issue_ev_valid     (issue_ev_valid),
      .issue_ev_grant     (issue_ev_grant),
      .issue_ev_ctx       (issue_ev_ctx),
      .issue_ev_gen       (issue_ev_gen),
      .issue_ev_step      (issue_ev_step),
      .issue_ev_deadline  (issue_ev_deadline),
      .issue_ev_data_out  (issue_ev_data_out),
      .issue_ev_issued    (issue_ev_issued),
      .issue_ev_result    (issue_ev_result),
      .opq_valid          (opq_valid),
      .opq_ready          (opq_ready),
      .opq_ctx            (opq_ctx),
      .opq_gen            (opq_gen),
      .opq_seq            (opq_seq),
      .opq_type           (opq_type),
      .opq_die            (opq_die),
      .opq_plane          (opq_plane),
      .opq_pt             (opq_pt),
      .opq_bank           (opq_bank),
      .opq_step           (opq_step),
      .opq_offsets        (opq_offsets),
      .opq_mask           (opq_mask),
      .opq_syn_mask       (opq_syn_mask),
      .opq_soft           (opq_soft),
      .opq_slot           (opq_slot),
      .opq_slot_gen       (opq_slot_gen),
      .opq_sense          (opq_sense),
      .opq_deadline       (opq_deadline),
      .cmd_drain          (cmd_drain),
      .active_bank        (active_bank),
      .cfg_first_age      (cfg_first_age),
      .cfg_dec_deadline   (cfg_dec_deadline),
      .cfg_auto_restore   (cfg_auto_restore),
      .usec_low           (usec_now[RRM_USEC_PORT_W-1:0])
  );

  // DIE STATE, STATUS INTAKE AND OP TIMERS

  rrm_die_state #(
      .DIE_COUNT(DIE_COUNT)
  ) u_state (
      .clk                (clk),
      .rst_n              (rst_n),
      .pick_fire          (pick_fire),
      .pick_grant         (pick_grant),
      .pick_new_select    (pick_new_select),
      .pick_restore_select(pick_restore_select),
      .pick_drain_select  (pick_drain_select),
      .pick_bg_select     (pick_bg_select),
      .die_head           (die_head),
      .own_ctx            (own_ctx),
      .issue_done         (issue_done),
      .issue_op_fire      (issue_op_fire),
      .issue_release      (issue_release),
      .issue_die          (issue_die),
      .issue_ctx          (issue_ctx),
      .issue_restore      (issue_restore),
      .issue_is_job       (issue_is_job),
      .issue_type         (issue_type),
      .issue_gen          (issue_gen),
      .issue_step         (issue_step),
      .issue_soft         (issue_soft),
      .issue_mask         (issue_mask),
      .issue_senses       (issue_senses),
      .issue_seq          (issue_seq),
      .issue_deadline     (issue_deadline),
      .issue_set_mask     (issue_set_mask),
      .issue_die_sense    (issue_die_sense),
      .issue_die_codeword (issue_die_codeword),
      .issue_die_seq      (issue_die_seq),
      .issue_die_deadline (issue_die_deadline),
      .issue_die_data_out (issue_die_data_out),
      .issue_die_issued   (issue_die_issued),
      .opq_valid          (opq_valid),
      .opq_ready          (opq_ready),
      .opq_die            (opq_die),
      .op_sent_valid      (op_sent_valid),
      .op_sent_die        (op_sent_die),
      .enq_first          (enq_first),
      .enq_die            (enq_die),
      .bg_valid           (bg_valid),
      .s_opst_tvalid      (s_opst_tvalid),
      .s_opst_tready      (s_opst_tready),
      .s_opst_tdata       (s_opst_tdata),
      .die_cmd_valid      (die_cmd_valid),
      .die_cmd_die        (die_cmd_die),
      .die_cmd_op         (die_cmd_op),
      .own_state          (own_state),
      .pipe_state         (pipe_state),
      .wait_state         (wait_state),
      .out_of_service     (out_of_service),
      .taint_state        (taint_state),
      .fresh_state        (fresh_state),
      .restore_request    (restore_request),
      .burst_full         (burst_full),
      .phase_state        (phase_state),
      .look_die           (look_die),
      .look_own           (look_own),
      .look_own_restore   (look_own_restore),
      .look_own_ctx       (look_own_ctx),
      .track_ok_hit       (track_ok_hit),
      .track_error_hit    (track_error_hit),
      .status_set_mask    (status_set_mask),
      .sweep_fire         (sweep_fire),
      .sweep_die          (sweep_die),
      .command_invalidate (command_invalidate),
      .command_die        (command_die),
      .ev_room            (ev_in_ready),
      .die_ev_valid       (die_ev_valid),
      .die_ev_ctx         (die_ev_ctx),
      .die_ev_gen         (die_ev_gen),
      .die_ev_step        (die_ev_step),
      .die_ev_deadline    (die_ev_deadline),
      .die_ev_data_out    (die_ev_data_out),
      .die_ev_issued      (die_ev_issued),
      .die_ev_result      (die_ev_result),
      .cfg_host_burst     (cfg_host_burst),
      .cfg_op_timeout     (cfg_op_timeout),
      .usec_now           (usec_now),
      .cnt_stale_status   (cnt_stale_status),
      .cnt_corrupt_status (cnt_corrupt_status),
      .cnt_op_timeout     (cnt_op_timeout),
      .cnt_op_error       (cnt_op_error)
  );

  // TRACKER

  rrm_die_track #(
      .DIE_COUNT(DIE_COUNT)
  ) u_track (
      .clk                (clk),
      .rst_n              (rst_n),
      .wr_valid           (issue_set_valid),
      .wr_die             (issue_die),
      .wr_mask            (issue_set_mask),
      .wr_offsets         (issue_set_offsets),
      .ok_hit             (track_ok_hit),
      .ok_mask            (status_set_mask),
      .error_clear_hit    (track_error_hit),
      .timeout_clear_valid(sweep_fire),
      .timeout_clear_die  (sweep_die),
      .command_clear_valid(command_invalidate),
      .command_clear_die  (command_die),
      .cmp_die            (issue_die),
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
  // A stage whose die was picked in the cycle of the accept waits one cycle for
  // the queue head to move, because an unlink must not meet that move.
  wire rm_queued;
  wire rm_owner;
  wire rm_in_issue;
  wire rm_hold;

  assign rm_ready = !rm_stage_valid_reg || rm_stage_done;
  assign rm_queued = look_queued && (look_gen == rm_stage_gen_reg);
  assign rm_found = rm_queued && (look_die == rm_stage_die_reg);
  assign rm_moved = rm_queued && (look_die != rm_stage_die_reg);
  assign rm_owner = look_own && !look_own_restore && (look_own_ctx == rm_stage_ctx_reg);
  assign rm_in_issue = issue_valid && !issue_restore && (issue_ctx == rm_stage_ctx_reg);
  assign rm_answer = rm_found || (!rm_moved && (rm_owner || rm_in_issue));
  assign rm_hold = |(pop_busy & rm_block_reg);
  assign rm_ev_valid = rm_stage_valid_reg && !rm_hold && rm_answer;
  assign rm_stage_done = rm_stage_valid_reg && !rm_hold && (rm_answer ? rm_ev_grant : !rm_moved);
  assign pend_set_valid = rm_stage_valid_reg && !rm_hold && !rm_answer && !rm_moved;

  assign rm_stage_valid_next = rm_ready ? rm_valid : rm_stage_valid_reg;
  assign rm_stage_die_next = (rm_valid && rm_ready) ? accept_die :
      (rm_stage_valid_reg && !rm_hold && rm_moved) ? look_die : rm_stage_die_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rm_stage_valid_reg <= 1'b0;
    end else begin
      rm_stage_valid_reg <= rm_stage_valid_next;
    end
  end

  always @(posedge clk) begin
    if (rm_valid && rm_ready) begin
      rm_stage_ctx_reg <= rm_ctx;
      rm_stage_gen_reg <= rm_gen;
    end
    rm_stage_die_reg <= rm_stage_die_next;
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

  // The die of the removal stage is blocked at the picker. The block is decoded
  // from the next state of the stage and registered, so the picker reads one
  // flop per die instead of a compare on the wide die register.
  genvar die;
  generate
    for (die = 0; die < DIE_COUNT; die = die + 1) begin : g_rm_block
      always @(posedge clk) begin
        if (!rst_n) begin
          rm_block_reg[die] <= 1'b0;
        end else begin
          rm_block_reg[die] <= rm_stage_valid_next && (rm_stage_die_next == die);
        end
      end
    end
  endgenerate

  // GROUP SLOTS
  // Groups are not formed yet: no slot is ever freed and every read runs singly.
  // verilator lint_off UNUSEDSIGNAL
  wire group_inputs_unused;
  // verilator lint_on UNUSEDSIGNAL

  assign group_inputs_unused = ^{
    result_grp,
    result_grp_slot,
    result_grp_place,
    grp_close_valid,
    grp_close_slot,
    cfg_plane_independent
  };
  assign grp_free_valid = 1'b0;
  assign grp_free_slot = {RRM_GRP_W{1'b0}};
  assign cnt_plane_ops = 1'b0;

  // PLANE MODE GUARD
  assign plane_busy_sched = |(own_state | pipe_state | wait_state | out_of_service);

  // STEP EVENTS
  // Die events come first, then the issue stage, dropped steps and removal answers.

  wire                  ev_push;
  wire [      EV_W-1:0] ev_in_data;
  wire [      EV_W-1:0] die_ev_data;
  wire [      EV_W-1:0] issue_ev_data;
  wire [      EV_W-1:0] drop_ev_data;
  wire [      EV_W-1:0] rm_ev_data;
  wire [      EV_W-1:0] ev_out_data;
  wire [EV_LEVEL_W-1:0] ev_level;

  assign die_ev_data = {
    die_ev_ctx,
    die_ev_gen,
    die_ev_step,
    die_ev_deadline,
    die_ev_data_out,
    die_ev_issued,
    die_ev_result
  };
  assign issue_ev_data = {
    issue_ev_ctx,
    issue_ev_gen,
    issue_ev_step,
    issue_ev_deadline,
    issue_ev_data_out,
    issue_ev_issued,
    issue_ev_result
  };
  assign drop_ev_data = {
    drop_ev_ctx_reg,
    drop_ev_gen_reg,
    drop_ev_step_reg,
    {RRM_USEC_PORT_W{1'b0}},
    2'b00,
    RRM_STEP_REMOVED
  };
  assign rm_ev_data = {
    rm_stage_ctx_reg,
    rm_stage_gen_reg,
    look_step,
    {RRM_USEC_PORT_W{1'b0}},
    2'b00,
    rm_found ? RRM_STEP_REMOVED : RRM_STEP_NOT_QUEUED
  };

  assign issue_ev_grant = ev_in_ready && !die_ev_valid;
  assign drop_ev_grant = issue_ev_grant && !issue_ev_valid;
  assign rm_ev_grant = drop_ev_grant && !drop_ev_valid_reg;
  assign ev_push = die_ev_valid || (issue_ev_valid && issue_ev_grant) ||
      (drop_ev_valid_reg && drop_ev_grant) || (rm_ev_valid && rm_ev_grant);
  assign ev_in_data = die_ev_valid ? die_ev_data : issue_ev_valid ? issue_ev_data :
      drop_ev_valid_reg ? drop_ev_data : rm_ev_data;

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

endmodule
