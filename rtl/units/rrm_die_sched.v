// Die scheduler: enqueue slot, per-die queues, removals and step events around the picker and die state.
`include "rrm_widths.vh"

module rrm_die_sched #(
    parameter integer DIE_COUNT = 128,
    parameter integer CTX_COUNT = 256,
    parameter integer XOR_EN = 1,
    parameter integer GRP_COUNT = `RRM_GRP_SLOTS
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


  // DECLARATIONS SHARED BY THE STAGES

  // Enqueue record, link and group join
  wire                                  enq_valid;
  wire                                  enq_first;
  wire                                  enq_hit;
  wire [                 RRM_CTX_W-1:0] enq_ctx;
  wire [                 DIE_IDX_W-1:0] enq_die;
  wire                                  enq_bg;
  wire [                 RRM_GEN_W-1:0] enq_gen;
  wire [                RRM_STEP_W-1:0] enq_step;
  wire [               RRM_PLANE_W-1:0] enq_plane;
  wire [                  RRM_PT_W-1:0] enq_pt;
  wire [             RRM_OFFSETS_W-1:0] enq_offsets;
  wire [              RRM_CW_COUNT-1:0] enq_mask;
  wire [              RRM_CW_COUNT-1:0] enq_syn_mask;
  wire                                  enq_soft;
  wire [               RRM_SENSE_W-1:0] enq_senses;
  wire [   RRM_CW_COUNT*RRM_SLOT_W-1:0] enq_slots;
  wire [RRM_CW_COUNT*RRM_SLOTGEN_W-1:0] enq_slot_gens;
  wire                                  link_valid;
  wire [                 RRM_CTX_W-1:0] link_node;
  wire                                  join_valid;
  wire                                  join_live;
  wire [                 RRM_GRP_W-1:0] join_slot;
  wire [           RRM_GRP_PLACE_W-1:0] join_place;
  wire [               RRM_PLANE_W-1:0] result_plane;
  wire [                RRM_LEVELS-1:0] result_levels;

  // Queues
  wire [                 DIE_COUNT-1:0] host_valid;
  wire [                 DIE_COUNT-1:0] bg_valid;
  wire [       DIE_COUNT*RRM_CTX_W-1:0] die_head;
  wire [       DIE_COUNT*RRM_CTX_W-1:0] die_head_node;
  wire [                 DIE_COUNT-1:0] die_head_group;
  wire [                 RRM_CTX_W-1:0] accept_ctx;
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
  wire [      DIE_COUNT*RRM_PLANES-1:0] restore_planes;
  wire [                 DIE_COUNT-1:0] burst_full;
  wire [                 DIE_COUNT-1:0] phase_state;
  wire [                 DIE_COUNT-1:0] nonzero_known;
  wire [      DIE_COUNT*RRM_PLANES-1:0] plane_nonzero;
  wire [      DIE_COUNT*RRM_PLANES-1:0] plane_zero;
  wire [       DIE_COUNT*RRM_CTX_W-1:0] own_ctx;
  wire                                  look_own;
  wire                                  look_own_restore;
  wire                                  look_own_group;
  wire [                 RRM_CTX_W-1:0] look_own_ctx;

  // Pick and issue
  wire                                  pick_fire;
  wire [                 DIE_COUNT-1:0] pick_grant;
  wire [                 DIE_COUNT-1:0] pick_bg_select;
  wire [                 DIE_COUNT-1:0] pick_new_select;
  wire [                 DIE_COUNT-1:0] pick_take_select;
  wire [                 DIE_COUNT-1:0] pick_restore_select;
  wire [                 DIE_COUNT-1:0] pick_drain_select;
  wire                                  pop_valid;
  wire [                 DIE_COUNT-1:0] pop_busy;
  wire [                 DIE_IDX_W-1:0] pick_index;
  wire [                 RRM_CTX_W-1:0] pick_ctx;
  wire                                  pick_cont;
  wire                                  pick_restore;
  wire                                  pick_drain;
  wire                                  pick_group;
  wire [                 RRM_CTX_W-1:0] pick_node;
  wire [           RRM_GRP_PLACE_W-1:0] pick_place;
  wire                                  pick_two;
  wire                                  issue_free;
  wire                                  issue_two;
  wire                                  opq_two;
  wire                                  issue_valid;
  wire [                 DIE_IDX_W-1:0] issue_die;
  wire [                 RRM_CTX_W-1:0] issue_ctx;
  wire                                  issue_restore;
  wire                                  issue_is_job;
  wire                                  issue_group;
  wire                                  issue_take;
  wire [                 RRM_GRP_W-1:0] issue_slot;
  wire [           RRM_GRP_PLACE_W-1:0] issue_place;
  wire                                  issue_done;
  wire                                  issue_op_fire;
  wire                                  issue_release;
  wire [             RRM_OP_TYPE_W-1:0] issue_type;
  wire [                 RRM_GEN_W-1:0] issue_gen;
  wire [                RRM_STEP_W-1:0] issue_step;
  wire [               RRM_PLANE_W-1:0] issue_plane;
  wire                                  issue_all_planes;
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

  // Group steps
  wire [                 DIE_COUNT-1:0] group_own;
  wire [                 DIE_COUNT-1:0] group_work;
  wire [                 DIE_COUNT-1:0] group_first;
  wire [                 DIE_COUNT-1:0] group_dout;
  wire [                 DIE_COUNT-1:0] group_final;
  wire [       DIE_COUNT*RRM_CTX_W-1:0] group_ctx;
  wire [ DIE_COUNT*RRM_GRP_PLACE_W-1:0] group_place;
  wire                                  group_op;
  wire [             RRM_OP_TYPE_W-1:0] group_type;
  wire                                  group_event;
  wire [            RRM_STEP_RES_W-1:0] group_ev_result;
  wire                                  group_ev_issued;
  wire                                  group_ev_data_out;
  wire                                  group_release;
  wire                                  group_multi;
  wire                                  status_done_valid;
  wire                                  status_end_valid;
  wire [                 DIE_IDX_W-1:0] status_group_die;
  wire [            RRM_STEP_RES_W-1:0] status_end_result;
  wire [                 GRP_COUNT-1:0] slot_ended;
  wire [                 DIE_IDX_W-1:0] close_die;
  wire                                  arrive_valid;
  wire                                  arrive_ok;
  wire [                 RRM_GRP_W-1:0] arrive_slot;
  wire [           RRM_GRP_PLACE_W-1:0] arrive_place;
  wire [           RRM_GRP_MEMBERS-1:0] load_seen;
  wire [           RRM_GRP_MEMBERS-1:0] load_joined;
  wire [           RRM_GRP_MEMBERS-1:0] load_live;
  wire [           RRM_GRP_MEMBERS-1:0] load_checked;
  wire [ RRM_GRP_MEMBERS*RRM_CTX_W-1:0] load_ctx;
  wire                                  load_closed;
  wire [                           2:0] end_begin_valid;
  wire [               3*RRM_GRP_W-1:0] end_begin_slot;
  wire [                           1:0] end_done_valid;
  wire [               2*RRM_GRP_W-1:0] end_done_slot;
  wire                                  unlink_want;
  wire [                 RRM_GRP_W-1:0] unlink_slot;
  wire [                 DIE_IDX_W-1:0] unlink_die;
  wire                                  look_member;
  wire                                  look_held;

  // Tracker
  wire                                  issue_match;
  wire                                  issue_set_valid;
  wire [                RRM_LEVELS-1:0] issue_set_mask;
  wire [             RRM_OFFSETS_W-1:0] issue_set_offsets;
  wire [                 DIE_COUNT-1:0] track_ok_hit;
  wire [                 DIE_COUNT-1:0] track_error_hit;
  wire [                RRM_LEVELS-1:0] status_set_mask;
  wire [               RRM_PLANE_W-1:0] status_plane;
  wire                                  status_all_planes;
  wire                                  sweep_fire;
  wire [                 DIE_IDX_W-1:0] sweep_die;
  wire                                  command_invalidate;
  wire [                 DIE_IDX_W-1:0] command_die;
  wire [                 DIE_IDX_W-1:0] check_die;
  wire [               RRM_PLANE_W-1:0] check_plane;
  wire [                RRM_LEVELS-1:0] check_mask;
  wire [             RRM_OFFSETS_W-1:0] check_offsets;
  wire                                  check_match;

  // Removal stage and events
  wire                                  rm_stage_valid;
  wire [                 RRM_CTX_W-1:0] rm_stage_ctx;
  wire [                 RRM_GEN_W-1:0] rm_stage_gen;
  wire [                 DIE_IDX_W-1:0] rm_stage_die;
  wire [                 DIE_COUNT-1:0] rm_block;
  wire                                  pend_set_valid;
  wire                                  unlink_valid;
  wire                                  remove_valid;
  wire                                  unlink_accept;
  wire                                  unlink_done;
  wire [                 RRM_GRP_W-1:0] unlink_done_slot;
  wire                                  drop_valid;
  wire                                  drop_ready;
  wire [                 RRM_CTX_W-1:0] drop_ctx;
  wire [                 RRM_GEN_W-1:0] drop_gen;
  wire [                RRM_STEP_W-1:0] drop_step;
  wire                                  ev_room;
  wire                                  ev_clear_valid;
  wire [                 RRM_CTX_W-1:0] ev_clear_ctx;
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

  // ENQUEUE

  rrm_die_enqueue #(
      .DIE_COUNT(DIE_COUNT),
      .CTX_TOTAL(CTX_TOTAL),
      .GRP_COUNT(GRP_COUNT)
  ) u_enqueue (
      .clk             (clk),
      .rst_n           (rst_n),
      .desc_wr_valid   (desc_wr_valid),
      .desc_wr_ctx     (desc_wr_ctx),
      .desc_wr_plane   (desc_wr_data[RRM_DSC_PLANE_LSB+:RRM_PLANE_W]),
      .result_plane    (result_plane),
      .result_valid    (result_valid),
      .result_ctx      (result_ctx),
      .result_gen      (result_gen),
      .result_die      (result_die),
      .result_host     (result_host),
      .result_pt       (result_pt),
      .result_cwmask   (result_cwmask),
      .result_hit      (result_hit),
      .result_grp      (result_grp),
      .result_grp_slot (result_grp_slot),
      .result_grp_place(result_grp_place),
      .first_room      (first_room),
      .step_valid      (step_valid),
      .step_ready      (step_ready),
      .step_ctx        (step_ctx),
      .step_gen        (step_gen),
      .step_num        (step_num),
      .step_die        (step_die),
      .step_host       (step_host),
      .step_pt         (step_pt),
      .step_offsets    (step_offsets),
      .step_mask       (step_mask),
      .step_syn_mask   (step_syn_mask),
      .step_soft       (step_soft),
      .step_senses     (step_senses),
      .step_slots      (step_slots),
      .step_slot_gens  (step_slot_gens),
      .block_valid     (rm_stage_valid),
      .block_die       (rm_stage_die),
      .block_ctx       (rm_stage_ctx),
      .pend_set_valid  (pend_set_valid),
      .pend_set_ctx    (rm_stage_ctx),
      .pend_set_gen    (rm_stage_gen),
      .drop_ready      (drop_ready),
      .drop_valid      (drop_valid),
      .drop_ctx        (drop_ctx),
      .drop_gen        (drop_gen),
      .drop_step       (drop_step),
      .cfg_first_age   (cfg_first_age),
      .slot_ended      (slot_ended),
      .link_valid      (link_valid),
      .link_node       (link_node),
      .join_valid      (join_valid),
      .join_live       (join_live),
      .join_slot       (join_slot),
      .join_place      (join_place),
      .enq_valid       (enq_valid),
      .enq_first       (enq_first),
      .enq_hit         (enq_hit),
      .enq_ctx         (enq_ctx),
      .enq_die         (enq_die),
      .enq_bg          (enq_bg),
      .enq_gen         (enq_gen),
      .enq_step        (enq_step),
      .enq_plane       (enq_plane),
      .enq_pt          (enq_pt),
      .enq_offsets     (enq_offsets),
      .enq_mask        (enq_mask),
      .enq_syn_mask    (enq_syn_mask),
      .enq_soft        (enq_soft),
      .enq_senses      (enq_senses),
      .enq_slots       (enq_slots),
      .enq_slot_gens   (enq_slot_gens)
  );

  // QUEUES

  rrm_die_queue #(
      .DIE_COUNT(DIE_COUNT),
      .CTX_TOTAL(CTX_TOTAL),
      .GRP_COUNT(GRP_COUNT)
  ) u_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .enq_valid     (enq_valid),
      .enq_ctx       (enq_ctx),
      .enq_die       (enq_die),
      .enq_bg        (enq_bg),
      .enq_gen       (enq_gen),
      .enq_step      (enq_step),
      .link_valid    (link_valid),
      .link_node     (link_node),
      .pop_valid     (pop_valid),
      .pop_grant     (pick_grant),
      .pop_bg_select (pick_bg_select),
      .die_head      (die_head),
      .die_head_node (die_head_node),
      .die_head_group(die_head_group),
      .pop_busy      (pop_busy),
      .unlink_valid  (unlink_valid),
      .unlink_ctx    (rm_stage_ctx),
      .accept_ctx    (accept_ctx),
      .accept_die    (accept_die),
      .look_ctx      (rm_stage_ctx),
      .look_queued   (look_queued),
      .look_die      (look_die),
      .look_gen      (look_gen),
      .look_step     (look_step),
      .host_valid    (host_valid),
      .bg_valid      (bg_valid)
  );

  // PICKER

  rrm_die_pick #(
      .DIE_COUNT(DIE_COUNT)
  ) u_pick (
      .clk                (clk),
      .rst_n              (rst_n),
      .own_state          (own_state),
      .pipe_state         (pipe_state),
      .wait_state         (wait_state),
      .out_of_service     (out_of_service),
      .fresh_state        (fresh_state),
      .restore_request    (restore_request),
      .burst_full         (burst_full),
      .phase_state        (phase_state),
      .nonzero_known      (nonzero_known),
      .host_valid         (host_valid),
      .bg_valid           (bg_valid),
      .rm_block           (rm_block),
      .group_own          (group_own),
      .group_work         (group_work),
      .group_first        (group_first),
      .group_dout         (group_dout),
      .group_ctx          (group_ctx),
      .group_place        (group_place),
      .die_head           (die_head),
      .die_head_node      (die_head_node),
      .die_head_group     (die_head_group),
      .own_ctx            (own_ctx),
      .enq_first          (enq_first),
      .enq_hit            (enq_hit),
      .enq_member         (join_valid),
      .enq_die            (enq_die),
      .pick_fire          (pick_fire),
      .pick_grant         (pick_grant),
      .pick_bg_select     (pick_bg_select),
      .pick_new_select    (pick_new_select),
      .pick_take_select   (pick_take_select),
      .pick_restore_select(pick_restore_select),
      .pick_drain_select  (pick_drain_select),
      .pop_valid          (pop_valid),
      .pick_index         (pick_index),
      .pick_ctx           (pick_ctx),
      .pick_cont          (pick_cont),
      .pick_restore       (pick_restore),
      .pick_drain         (pick_drain),
      .pick_group         (pick_group),
      .pick_node          (pick_node),
      .pick_place         (pick_place),
      .pick_two           (pick_two),
      .issue_free         (issue_free),
      .issue_two          (issue_two),
      .issue_busy         (issue_valid),
      .opq_busy           (opq_valid),
      .opq_two            (opq_two),
      .cmd_drain          (cmd_drain),
      .cfg_first_age      (cfg_first_age),
      .cfg_auto_restore   (cfg_auto_restore)
  );

  // ISSUE STAGE AND OP REQUESTS

  rrm_die_issue #(
      .DIE_COUNT(DIE_COUNT),
      .CTX_TOTAL(CTX_TOTAL)
  ) u_issue (
      .clk                  (clk),
      .rst_n                (rst_n),
      .desc_wr_valid        (desc_wr_valid),
      .desc_wr_ctx          (desc_wr_ctx),
      .desc_wr_bank         (desc_wr_data[RRM_DSC_BANK_BIT]),
      .tbl_wr_valid         (tbl_wr_valid),
      .tbl_wr_bank          (tbl_wr_bank),
      .tbl_wr_addr          (tbl_wr_addr),
      .tbl_wr_data          (tbl_wr_data),
      .result_ctx           (result_ctx),
      .result_pt            (result_pt),
      .result_levels        (result_levels),
      .enq_valid            (enq_valid),
      .enq_first            (enq_first),
      .enq_ctx              (enq_ctx),
      .enq_gen              (enq_gen),
      .enq_step             (enq_step),
      .enq_plane            (enq_plane),
      .enq_pt               (enq_pt),
      .enq_offsets          (enq_offsets),
      .enq_mask             (enq_mask),
      .enq_syn_mask         (enq_syn_mask),
      .enq_soft             (enq_soft),
      .enq_senses           (enq_senses),
      .enq_slots            (enq_slots),
      .enq_slot_gens        (enq_slot_gens),
      .first_valid          (first_valid),
      .first_ctx            (first_ctx),
      .first_offsets        (first_offsets),
      .pick_fire            (pick_fire),
      .pick_index           (pick_index),
      .pick_ctx             (pick_ctx),
      .pick_cont            (pick_cont),
      .pick_restore         (pick_restore),
      .pick_drain           (pick_drain),
      .pick_group           (pick_group),
      .pick_node            (pick_node),
      .pick_place           (pick_place),
      .pick_two             (pick_two),
      .issue_free           (issue_free),
      .issue_two            (issue_two),
      .opq_two              (opq_two),
      .taint_state          (taint_state),
      .phase_state          (phase_state),
      .restore_planes       (restore_planes),
      .plane_nonzero        (plane_nonzero),
      .issue_valid          (issue_valid),
      .issue_die            (issue_die),
      .issue_ctx            (issue_ctx),
      .issue_restore        (issue_restore),
      .issue_is_job         (issue_is_job),
      .issue_group          (issue_group),
      .issue_take           (issue_take),
      .issue_slot           (issue_slot),
      .issue_place          (issue_place),
      .issue_done           (issue_done),
      .issue_op_fire        (issue_op_fire),
      .issue_release        (issue_release),
      .issue_type           (issue_type),
      .issue_gen            (issue_gen),
      .issue_step           (issue_step),
      .issue_plane          (issue_plane),
      .issue_all_planes     (issue_all_planes),
      .issue_soft           (issue_soft),
      .issue_mask           (issue_mask),
      .issue_senses         (issue_senses),
      .issue_seq            (issue_seq),
      .issue_deadline       (issue_deadline),
      .issue_level_mask     (issue_level_mask),
      .issue_offsets        (issue_offsets),
      .issue_die_sense      (issue_die_sense),
      .issue_die_codeword   (issue_die_codeword),
      .issue_die_seq        (issue_die_seq),
      .issue_die_deadline   (issue_die_deadline),
      .issue_die_data_out   (issue_die_data_out),
      .issue_die_issued     (issue_die_issued),
      .group_op             (group_op),
      .group_type           (group_type),
      .group_event          (group_event),
      .group_ev_result      (group_ev_result),
      .group_ev_issued      (group_ev_issued),
      .group_ev_data_out    (group_ev_data_out),
      .group_release        (group_release),
      .group_multi          (group_multi),
      .issue_match          (issue_match),
      .issue_set_valid      (issue_set_valid),
      .issue_set_mask       (issue_set_mask),
      .issue_set_offsets    (issue_set_offsets),
      .issue_ev_valid       (issue_ev_valid),
      .issue_ev_grant       (issue_ev_grant),
      .issue_ev_ctx         (issue_ev_ctx),
      .issue_ev_gen         (issue_ev_gen),
      .issue_ev_step        (issue_ev_step),
      .issue_ev_deadline    (issue_ev_deadline),
      .issue_ev_data_out    (issue_ev_data_out),
      .issue_ev_issued      (issue_ev_issued),
      .issue_ev_result      (issue_ev_result),
      .opq_valid            (opq_valid),
      .opq_ready            (opq_ready),
      .opq_ctx              (opq_ctx),
      .opq_gen              (opq_gen),
      .opq_seq              (opq_seq),
      .opq_type             (opq_type),
      .opq_die              (opq_die),
      .opq_plane            (opq_plane),
      .opq_pt               (opq_pt),
      .opq_bank             (opq_bank),
      .opq_step             (opq_step),
      .opq_offsets          (opq_offsets),
      .opq_mask             (opq_mask),
      .opq_syn_mask         (opq_syn_mask),
      .opq_soft             (opq_soft),
      .opq_slot             (opq_slot),
      .opq_slot_gen         (opq_slot_gen),
      .opq_sense            (opq_sense),
      .opq_deadline         (opq_deadline),
      .active_bank          (active_bank),
      .cfg_plane_independent(cfg_plane_independent),
      .cfg_dec_deadline     (cfg_dec_deadline),
      .usec_low             (usec_now[RRM_USEC_PORT_W-1:0]),
      .cnt_plane_ops        (cnt_plane_ops)
  );

  // DIE STATE, STATUS INTAKE AND OP TIMERS

  rrm_die_state #(
      .DIE_COUNT(DIE_COUNT)
  ) u_state (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pick_fire            (pick_fire),
      .pick_grant           (pick_grant),
      .pick_new_select      (pick_new_select),
      .pick_take_select     (pick_take_select),
      .pick_restore_select  (pick_restore_select),
      .pick_drain_select    (pick_drain_select),
      .pick_bg_select       (pick_bg_select),
      .die_head             (die_head),
      .own_ctx              (own_ctx),
      .issue_done           (issue_done),
      .issue_op_fire        (issue_op_fire),
      .issue_release        (issue_release),
      .issue_die            (issue_die),
      .issue_ctx            (issue_ctx),
      .issue_restore        (issue_restore),
      .issue_is_job         (issue_is_job),
      .issue_type           (issue_type),
      .issue_plane          (issue_plane),
      .issue_all_planes     (issue_all_planes),
      .issue_gen            (issue_gen),
      .issue_step           (issue_step),
      .issue_soft           (issue_soft),
      .issue_mask           (issue_mask),
      .issue_senses         (issue_senses),
      .issue_seq            (issue_seq),
      .issue_deadline       (issue_deadline),
      .issue_set_mask       (issue_set_mask),
      .issue_die_sense      (issue_die_sense),
      .issue_die_codeword   (issue_die_codeword),
      .issue_die_seq        (issue_die_seq),
      .issue_die_deadline   (issue_die_deadline),
      .issue_die_data_out   (issue_die_data_out),
      .issue_die_issued     (issue_die_issued),
      .opq_valid            (opq_valid),
      .opq_ready            (opq_ready),
      .opq_die              (opq_die),
      .op_sent_valid        (op_sent_valid),
      .op_sent_die          (op_sent_die),
      .enq_first            (enq_first),
      .enq_die              (enq_die),
      .bg_valid             (bg_valid),
      .s_opst_tvalid        (s_opst_tvalid),
      .s_opst_tready        (s_opst_tready),
      .s_opst_tdata         (s_opst_tdata),
      .die_cmd_valid        (die_cmd_valid),
      .die_cmd_die          (die_cmd_die),
      .die_cmd_op           (die_cmd_op),
      .group_own            (group_own),
      .group_final          (group_final),
      .status_done_valid    (status_done_valid),
      .status_end_valid     (status_end_valid),
      .status_group_die     (status_group_die),
      .status_end_result    (status_end_result),
      .cfg_plane_independent(cfg_plane_independent),
      .plane_zero           (plane_zero),
      .restore_planes       (restore_planes),
      .own_state            (own_state),
      .pipe_state           (pipe_state),
      .wait_state           (wait_state),
      .out_of_service       (out_of_service),
      .taint_state          (taint_state),
      .fresh_state          (fresh_state),
      .restore_request      (restore_request),
      .burst_full           (burst_full),
      .phase_state          (phase_state),
      .look_die             (look_die),
      .look_own             (look_own),
      .look_own_restore     (look_own_restore),
      .look_own_group       (look_own_group),
      .look_own_ctx         (look_own_ctx),
      .track_ok_hit         (track_ok_hit),
      .track_error_hit      (track_error_hit),
      .status_set_mask      (status_set_mask),
      .status_plane         (status_plane),
      .status_all_planes    (status_all_planes),
      .sweep_fire           (sweep_fire),
      .sweep_die            (sweep_die),
      .command_invalidate   (command_invalidate),
      .command_die          (command_die),
      .ev_room              (ev_room),
      .die_ev_valid         (die_ev_valid),
      .die_ev_ctx           (die_ev_ctx),
      .die_ev_gen           (die_ev_gen),
      .die_ev_step          (die_ev_step),
      .die_ev_deadline      (die_ev_deadline),
      .die_ev_data_out      (die_ev_data_out),
      .die_ev_issued        (die_ev_issued),
      .die_ev_result        (die_ev_result),
      .cfg_host_burst       (cfg_host_burst),
      .cfg_op_timeout       (cfg_op_timeout),
      .usec_now             (usec_now),
      .cnt_stale_status     (cnt_stale_status),
      .cnt_corrupt_status   (cnt_corrupt_status),
      .cnt_op_timeout       (cnt_op_timeout),
      .cnt_op_error         (cnt_op_error)
  );

  // TRACKER

  rrm_die_track #(
      .DIE_COUNT(DIE_COUNT)
  ) u_track (
      .clk                (clk),
      .rst_n              (rst_n),
      .wr_valid           (issue_set_valid),
      .wr_die             (issue_die),
      .wr_plane           (issue_plane),
      .wr_all_planes      (issue_all_planes),
      .wr_mask            (issue_set_mask),
      .wr_offsets         (issue_set_offsets),
      .ok_hit             (track_ok_hit),
      .ok_plane           (status_plane),
      .ok_all_planes      (status_all_planes),
      .ok_mask            (status_set_mask),
      .error_clear_hit    (track_error_hit),
      .timeout_clear_valid(sweep_fire),
      .timeout_clear_die  (sweep_die),
      .command_clear_valid(command_invalidate),
      .command_clear_die  (command_die),
      .cmp_die            (issue_die),
      .cmp_plane          (issue_plane),
      .cmp_mask           (issue_level_mask),
      .cmp_offsets        (issue_offsets),
      .cmp_match          (issue_match),
      .check_die          (check_die),
      .check_plane        (check_plane),
      .check_mask         (check_mask),
      .check_offsets      (check_offsets),
      .check_match        (check_match),
      .nonzero_known      (nonzero_known),
      .plane_nonzero      (plane_nonzero),
      .plane_zero         (plane_zero)
  );

  // GROUP SLOTS

  rrm_grp_slots #(
      .DIE_COUNT(DIE_COUNT),
      .CTX_TOTAL(CTX_TOTAL),
      .GRP_COUNT(GRP_COUNT)
  ) u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .result_valid(result_valid),
      .result_die(result_die[DIE_IDX_W-1:0]),
      .result_grp(result_grp),
      .result_grp_slot(result_grp_slot),
      .result_grp_place(result_grp_place),
      .join_valid(join_valid),
      .join_live(join_live),
      .join_slot(join_slot),
      .join_place(join_place),
      .join_ctx(enq_ctx),
      .link_group(link_valid && join_valid),
      .enq_valid(enq_valid),
      .grp_close_valid(grp_close_valid),
      .grp_close_slot(grp_close_slot),
      .close_die(close_die),
      .arrive_valid(arrive_valid),
      .arrive_ok(arrive_ok),
      .arrive_slot(arrive_slot),
      .arrive_place(arrive_place),
      .take_valid(pick_fire && (|(pick_grant & pick_take_select))),
      .take_slot(pick_node[RRM_GRP_W-1:0] - CTX_TOTAL[RRM_GRP_W-1:0]),
      .load_slot(issue_slot),
      .load_seen(load_seen),
      .load_joined(load_joined),
      .load_live(load_live),
      .load_checked(load_checked),
      .load_ctx(load_ctx),
      .load_closed(load_closed),
      .end_begin_valid(end_begin_valid),
      .end_begin_slot(end_begin_slot),
      .end_done_valid(end_done_valid),
      .end_done_slot(end_done_slot),
      .slot_ended(slot_ended),
      .unlink_want(unlink_want),
      .unlink_slot(unlink_slot),
      .unlink_die(unlink_die),
      .unlink_accept(unlink_accept),
      .unlink_done(unlink_done),
      .unlink_done_slot(unlink_done_slot),
      .look_ctx(rm_stage_ctx),
      .look_member(look_member),
      .look_held(look_held),
      .remove_valid(remove_valid),
      .remove_ctx(rm_stage_ctx),
      .ev_clear_valid(ev_clear_valid),
      .ev_clear_ctx(ev_clear_ctx),
      .grp_free_valid(grp_free_valid),
      .grp_free_slot(grp_free_slot)
  );

  // GROUP STEPS

  rrm_grp_step #(
      .DIE_COUNT(DIE_COUNT),
      .CTX_TOTAL(CTX_TOTAL)
  ) u_step (
      .clk              (clk),
      .rst_n            (rst_n),
      .pick_fire        (pick_fire),
      .pick_grant       (pick_grant),
      .pick_take_select (pick_take_select),
      .pick_node        (pick_node),
      .result_valid     (result_valid),
      .result_grp       (result_grp),
      .result_grp_slot  (result_grp_slot),
      .result_grp_place (result_grp_place),
      .result_die       (result_die[DIE_IDX_W-1:0]),
      .result_plane     (result_plane),
      .result_levels    (result_levels),
      .join_valid       (join_valid),
      .join_live        (join_live),
      .join_slot        (join_slot),
      .join_place       (join_place),
      .join_ctx         (enq_ctx),
      .join_die         (enq_die),
      .grp_close_valid  (grp_close_valid),
      .grp_close_slot   (grp_close_slot),
      .close_die        (close_die),
      .first_valid      (first_valid),
      .first_offsets    (first_offsets),
      .check_die        (check_die),
      .check_plane      (check_plane),
      .check_mask       (check_mask),
      .check_offsets    (check_offsets),
      .check_match      (check_match),
      .arrive_valid     (arrive_valid),
      .arrive_ok        (arrive_ok),
      .arrive_slot      (arrive_slot),
      .arrive_place     (arrive_place),
      .load_seen        (load_seen),
      .load_joined      (load_joined),
      .load_live        (load_live),
      .load_checked     (load_checked),
      .load_ctx         (load_ctx),
      .load_closed      (load_closed),
      .wait_state       (wait_state),
      .taint_state      (taint_state),
      .out_of_service   (out_of_service),
      .issue_group      (issue_group),
      .issue_take       (issue_take),
      .issue_done       (issue_done),
      .issue_die        (issue_die),
      .issue_slot       (issue_slot),
      .issue_place      (issue_place),
      .issue_match      (issue_match),
      .group_op         (group_op),
      .group_type       (group_type),
      .group_event      (group_event),
      .group_ev_result  (group_ev_result),
      .group_ev_issued  (group_ev_issued),
      .group_ev_data_out(group_ev_data_out),
      .group_release    (group_release),
      .group_multi      (group_multi),
      .status_done_valid(status_done_valid),
      .status_end_valid (status_end_valid),
      .status_die       (status_group_die),
      .status_end_result(status_end_result),
      .sweep_fire       (sweep_fire),
      .sweep_die        (sweep_die),
      .group_own        (group_own),
      .group_work       (group_work),
      .group_first      (group_first),
      .group_dout       (group_dout),
      .group_final      (group_final),
      .group_ctx        (group_ctx),
      .group_place      (group_place),
      .end_begin_valid  (end_begin_valid),
      .end_begin_slot   (end_begin_slot),
      .end_done_valid   (end_done_valid),
      .end_done_slot    (end_done_slot)
  );

  // REMOVAL STAGE AND STEP EVENTS

  rrm_die_events #(
      .DIE_COUNT(DIE_COUNT),
      .CTX_TOTAL(CTX_TOTAL)
  ) u_events (
      .clk              (clk),
      .rst_n            (rst_n),
      .rm_valid         (rm_valid),
      .rm_ready         (rm_ready),
      .rm_ctx           (rm_ctx),
      .rm_gen           (rm_gen),
      .stage_valid      (rm_stage_valid),
      .stage_ctx        (rm_stage_ctx),
      .stage_gen        (rm_stage_gen),
      .stage_die        (rm_stage_die),
      .rm_block         (rm_block),
      .pend_set_valid   (pend_set_valid),
      .unlink_valid     (unlink_valid),
      .accept_ctx       (accept_ctx),
      .accept_die       (accept_die),
      .look_queued      (look_queued),
      .look_die         (look_die),
      .look_gen         (look_gen),
      .look_step        (look_step),
      .pop_busy         (pop_busy),
      .look_own         (look_own),
      .look_own_restore (look_own_restore),
      .look_own_group   (look_own_group),
      .look_own_ctx     (look_own_ctx),
      .issue_valid      (issue_valid),
      .issue_restore    (issue_restore),
      .issue_group      (issue_group),
      .issue_ctx        (issue_ctx),
      .look_member      (look_member),
      .look_held        (look_held),
      .remove_valid     (remove_valid),
      .unlink_want      (unlink_want),
      .unlink_slot      (unlink_slot),
      .unlink_die       (unlink_die),
      .unlink_accept    (unlink_accept),
      .unlink_done      (unlink_done),
      .unlink_done_slot (unlink_done_slot),
      .drop_valid       (drop_valid),
      .drop_ready       (drop_ready),
      .drop_ctx         (drop_ctx),
      .drop_gen         (drop_gen),
      .drop_step        (drop_step),
      .ev_room          (ev_room),
      .die_ev_valid     (die_ev_valid),
      .die_ev_ctx       (die_ev_ctx),
      .die_ev_gen       (die_ev_gen),
      .die_ev_step      (die_ev_step),
      .die_ev_deadline  (die_ev_deadline),
      .die_ev_data_out  (die_ev_data_out),
      .die_ev_issued    (die_ev_issued),
      .die_ev_result    (die_ev_result),
      .issue_ev_valid   (issue_ev_valid),
      .issue_ev_grant   (issue_ev_grant),
      .issue_ev_ctx     (issue_ev_ctx),
      .issue_ev_gen     (issue_ev_gen),
      .issue_ev_step    (issue_ev_step),
      .issue_ev_deadline(issue_ev_deadline),
      .issue_ev_data_out(issue_ev_data_out),
      .issue_ev_issued  (issue_ev_issued),
      .issue_ev_result  (issue_ev_result),
      .ev_clear_valid   (ev_clear_valid),
      .ev_clear_ctx     (ev_clear_ctx),
      .sev_valid        (sev_valid),
      .sev_ready        (sev_ready),
      .sev_ctx          (sev_ctx),
      .sev_gen          (sev_gen),
      .sev_step         (sev_step),
      .sev_result       (sev_result),
      .sev_issued       (sev_issued),
      .sev_data_out     (sev_data_out),
      .sev_deadline     (sev_deadline)
  );

  // PLANE MODE GUARD
  assign plane_busy_sched = |(own_state | pipe_state | wait_state | out_of_service);

endmodule
