// Retry policy engine: event intake, per-job decision pipeline and output queues.
`include "rrm_widths.vh"

module rrm_policy #(
    parameter integer CTX_COUNT = 256,
    parameter integer XOR_EN = 1,
    parameter integer SOFT_EN = 1,
    parameter integer CW_BITS = 36864
) (
    input wire clk,
    input wire rst_n,

    // LOOKUP RESULTS
    input wire                         result_valid,
    input wire [       `RRM_CTX_W-1:0] result_ctx,
    input wire [       `RRM_GEN_W-1:0] result_gen,
    input wire [       `RRM_DIE_W-1:0] result_die,
    input wire                         result_host,
    input wire [        `RRM_PT_W-1:0] result_pt,
    input wire [    `RRM_CW_COUNT-1:0] result_cwmask,
    input wire                         result_hit,
    input wire [`RRM_HC_OFFSETS_W-1:0] result_offsets,
    input wire [`RRM_TEMP_TERMS_W-1:0] result_temp,
    input wire [      `RRM_CONF_W-1:0] result_conf,
    input wire [    `RRM_BLKGEN_W-1:0] result_blkgen,

    // FIRST READ OFFSETS
    input wire                      first_valid,
    input wire [    `RRM_CTX_W-1:0] first_ctx,
    input wire [`RRM_OFFSETS_W-1:0] first_offsets,

    // DESCRIPTOR BROADCAST
    input wire                  desc_wr_valid,
    input wire [`RRM_CTX_W-1:0] desc_wr_ctx,
    input wire [`RRM_DSC_W-1:0] desc_wr_data,

    // STEP ENQUEUE
    output wire                        step_valid,
    input  wire                        step_ready,
    output wire [      `RRM_CTX_W-1:0] step_ctx,
    output wire [      `RRM_GEN_W-1:0] step_gen,
    output wire [     `RRM_STEP_W-1:0] step_num,
    output wire [      `RRM_DIE_W-1:0] step_die,
    output wire                        step_host,
    output wire [       `RRM_PT_W-1:0] step_pt,
    output wire [  `RRM_OFFSETS_W-1:0] step_offsets,
    output wire [   `RRM_CW_COUNT-1:0] step_mask,
    output wire [   `RRM_CW_COUNT-1:0] step_syn_mask,
    output wire                        step_soft,
    output wire [    `RRM_SENSE_W-1:0] step_senses,
    output wire [    `RRM_SLOTS_W-1:0] step_slots,
    output wire [`RRM_SLOT_GENS_W-1:0] step_slot_gens,

    // STEP EVENTS
    input  wire                        sev_valid,
    output wire                        sev_ready,
    input  wire [      `RRM_CTX_W-1:0] sev_ctx,
    input  wire [      `RRM_GEN_W-1:0] sev_gen,
    input  wire [     `RRM_STEP_W-1:0] sev_step,
    input  wire [ `RRM_STEP_RES_W-1:0] sev_result,
    input  wire                        sev_issued,
    input  wire                        sev_data_out,
    input  wire [`RRM_USEC_PORT_W-1:0] sev_deadline,

    // REMOVAL REQUESTS
    output wire                  rm_valid,
    input  wire                  rm_ready,
    output wire [`RRM_CTX_W-1:0] rm_ctx,
    output wire [`RRM_GEN_W-1:0] rm_gen,

    // DECODE EVENTS
    input  wire                     dev_valid,
    output wire                     dev_ready,
    input  wire [   `RRM_CTX_W-1:0] dev_ctx,
    input  wire [   `RRM_GEN_W-1:0] dev_gen,
    input  wire [  `RRM_STEP_W-1:0] dev_step,
    input  wire [`RRM_CW_IDX_W-1:0] dev_cw,
    input  wire [ `RRM_CLASS_W-1:0] dev_class,
    input  wire                     dev_soft,
    input  wire [  `RRM_CORR_W-1:0] dev_corr,
    input  wire [  `RRM_SYND_W-1:0] dev_synd,
    input  wire [  `RRM_ONES_W-1:0] dev_ones,
    input  wire                     dev_synonly,

    // DECODE EXPECTATIONS
    output wire                   exp_valid,
    output wire [ `RRM_CTX_W-1:0] exp_ctx,
    output wire [ `RRM_GEN_W-1:0] exp_gen,
    output wire [`RRM_STEP_W-1:0] exp_step,
    output wire                   exp_open,

    // TIMER EVENTS
    input  wire                   tev_valid,
    output wire                   tev_ready,
    input  wire [ `RRM_CTX_W-1:0] tev_ctx,
    input  wire [ `RRM_GEN_W-1:0] tev_gen,
    input  wire                   tev_kind,
    input  wire [`RRM_STEP_W-1:0] tev_step,

    // DECODE TIMER ARM
    output wire                        arm_valid,
    output wire [      `RRM_CTX_W-1:0] arm_ctx,
    output wire [     `RRM_STEP_W-1:0] arm_step,
    output wire                        arm_on,
    output wire [`RRM_USEC_PORT_W-1:0] arm_deadline,
    output wire                        arm_drain,

    // ABORTS
    input  wire                  abt_valid,
    output wire                  abt_ready,
    input  wire [`RRM_CTX_W-1:0] abt_ctx,
    input  wire [`RRM_GEN_W-1:0] abt_gen,

    // COMPLETIONS
    output wire                         cmp_valid,
    output wire [       `RRM_CTX_W-1:0] cmp_ctx,
    output wire [       `RRM_GEN_W-1:0] cmp_gen,
    output wire [`RRM_CPL_STATUS_W-1:0] cmp_status,
    output wire [    `RRM_CW_COUNT-1:0] cmp_pass,
    output wire [`RRM_CPL_METHOD_W-1:0] cmp_method,
    output wire                         cmp_hit,
    output wire                         cmp_clamp,
    output wire                         cmp_untrusted,
    output wire [ `RRM_CPL_READS_W-1:0] cmp_reads,
    output wire [      `RRM_STEP_W-1:0] cmp_step,
    output wire                         cmp_update,
    output wire [      `RRM_LEVELS-1:0] cmp_upd_levels,
    output wire [`RRM_HC_OFFSETS_W-1:0] cmp_upd_offsets,
    output wire [    `RRM_BLKGEN_W-1:0] cmp_upd_blkgen,

    // TABLE WRITES
    input wire                       tbl_wr_valid,
    input wire                       tbl_wr_bank,
    input wire [`RRM_APB_ADDR_W-1:0] tbl_wr_addr,
    input wire [`RRM_APB_DATA_W-1:0] tbl_wr_data,

    // CONFIGURATION AND COUNTS
    input  wire [`RRM_STEP_W-1:0] cfg_step_budget,
    input  wire                   cfg_valley_enable,
    input  wire                   cfg_refine,
    output wire                   cnt_clamp,
    output wire                   cnt_pred_clamp_defaults,
    output wire                   cnt_soft,

    // VALLEY RECORDS
    output wire                        vrec_valid,
    output wire [`RRM_VREC_KIND_W-1:0] vrec_kind,
    output wire [      `RRM_CTX_W-1:0] vrec_ctx,
    output wire [      `RRM_GEN_W-1:0] vrec_gen,
    output wire [     `RRM_STEP_W-1:0] vrec_step,
    output wire [       `RRM_PT_W-1:0] vrec_pt,
    output wire                        vrec_bank,
    output wire                        vrec_table,
    output wire [   `RRM_METRIC_W-1:0] vrec_metric,
    output wire [ `RRM_FAILBITS_W-1:0] vrec_failbits,
    output wire [`RRM_DISPARITY_W-1:0] vrec_disparity,
    output wire [ `RRM_CW_COUNT_W-1:0] vrec_codewords,
    output wire [  `RRM_OFFSETS_W-1:0] vrec_offsets,

    // VALLEY PROPOSALS
    input  wire                         vprop_valid,
    output wire                         vprop_ready,
    input  wire [       `RRM_CTX_W-1:0] vprop_ctx,
    input  wire [       `RRM_GEN_W-1:0] vprop_gen,
    input  wire [`RRM_VPROP_KIND_W-1:0] vprop_kind,
    input  wire [   `RRM_OFFSETS_W-1:0] vprop_offsets,
    input  wire                         vprop_clamp,
    input  wire                         vprop_fallback,

    // SOFT REQUESTS
    output wire                        sreq_valid,
    output wire [`RRM_SREQ_KIND_W-1:0] sreq_kind,
    output wire [      `RRM_CTX_W-1:0] sreq_ctx,
    output wire [      `RRM_GEN_W-1:0] sreq_gen,
    output wire [   `RRM_CW_COUNT-1:0] sreq_mask,
    output wire [   `RRM_CW_COUNT-1:0] sreq_pass,
    output wire [       `RRM_PT_W-1:0] sreq_pt,
    output wire                        sreq_bank,
    output wire [      `RRM_BUF_W-1:0] sreq_buf,

    // SOFT EVENTS
    input  wire                        sfev_valid,
    output wire                        sfev_ready,
    input  wire [      `RRM_CTX_W-1:0] sfev_ctx,
    input  wire [      `RRM_GEN_W-1:0] sfev_gen,
    input  wire [`RRM_SFEV_KIND_W-1:0] sfev_kind,
    input  wire [    `RRM_SLOTS_W-1:0] sfev_slots,
    input  wire [`RRM_SLOT_GENS_W-1:0] sfev_slot_gens,
    input  wire [   `RRM_CW_COUNT-1:0] sfev_failed,
    input  wire [`RRM_USEC_PORT_W-1:0] sfev_deadline,
    input  wire [    `RRM_SENSE_W-1:0] sfev_senses,

    // XOR REQUESTS
    output wire                         xreq_valid,
    output wire [ `RRM_XREQ_KIND_W-1:0] xreq_kind,
    output wire [       `RRM_CTX_W-1:0] xreq_ctx,
    output wire [       `RRM_GEN_W-1:0] xreq_gen,
    output wire [`RRM_CPL_STATUS_W-1:0] xreq_status,
    output wire [       `RRM_DIE_W-1:0] xreq_die,
    output wire [     `RRM_PLANE_W-1:0] xreq_plane,
    output wire [     `RRM_BLOCK_W-1:0] xreq_block,
    output wire [        `RRM_WL_W-1:0] xreq_wl,
    output wire [        `RRM_PT_W-1:0] xreq_pt,
    output wire [    `RRM_CW_COUNT-1:0] xreq_mask,
    output wire [       `RRM_BUF_W-1:0] xreq_buf,
    output wire                         xreq_bank,

    // XOR EVENTS
    input  wire                         xev_valid,
    output wire                         xev_ready,
    input  wire [       `RRM_CTX_W-1:0] xev_ctx,
    input  wire [       `RRM_GEN_W-1:0] xev_gen,
    input  wire [  `RRM_XEV_KIND_W-1:0] xev_kind,
    input  wire [`RRM_CPL_STATUS_W-1:0] xev_status,
    input  wire [    `RRM_CW_COUNT-1:0] xev_pass
);

  `include "rrm_defs.vh"

  localparam integer CTX_TOTAL = CTX_COUNT + ((XOR_EN != 0) ? RRM_MEMBER_CTX : 0);
  localparam integer CTX_AW = $clog2(CTX_TOTAL);
  localparam integer CUR_W = RRM_OFFSETS_W + 1;
  localparam integer STATUS_W = RRM_CPL_STATUS_W;
  localparam integer DISP_W = `RRM_DISPARITY_W;
  localparam integer FAILBITS_W = `RRM_FAILBITS_W;
  localparam integer SLOTS_W = `RRM_SLOTS_W;
  localparam integer SLOT_GENS_W = `RRM_SLOT_GENS_W;
  localparam integer XDESC_W = RRM_PLANE_W + RRM_BLOCK_W + RRM_WL_W + RRM_BUF_W;

  // EVENT INTAKE
  wire                        p_valid;
  wire [       RRM_CTX_W-1:0] p_ctx;
  wire                        s1_valid;
  wire                        s1_is_step;
  wire                        s1_is_decode;
  wire                        s1_is_timer;
  wire                        s1_is_abort;
  wire                        s1_is_proposal;
  wire                        s1_is_soft;
  wire                        s1_is_xor;
  wire [       RRM_CTX_W-1:0] s1_ctx;
  wire [       RRM_GEN_W-1:0] s1_gen;
  wire [      RRM_STEP_W-1:0] s1_step;
  wire [  RRM_STEP_RES_W-1:0] s1_result;
  wire                        s1_issued;
  wire                        s1_data_out;
  wire [ RRM_USEC_PORT_W-1:0] s1_deadline;
  wire [    RRM_CW_IDX_W-1:0] s1_cw;
  wire [     RRM_CLASS_W-1:0] s1_class;
  wire [      RRM_CORR_W-1:0] s1_corr;
  wire [      RRM_SYND_W-1:0] s1_synd;
  wire [      RRM_ONES_W-1:0] s1_ones;
  wire                        s1_synonly;
  wire                        s1_decode_timer;
  wire [RRM_VPROP_KIND_W-1:0] s1_prop_kind;
  wire [   RRM_OFFSETS_W-1:0] s1_prop_offsets;
  wire                        s1_prop_clamp;
  wire [ RRM_SFEV_KIND_W-1:0] s1_sfev_kind;
  wire [         SLOTS_W-1:0] s1_slots;
  wire [     SLOT_GENS_W-1:0] s1_slot_gens;
  wire [    RRM_CW_COUNT-1:0] s1_failed;
  wire [  RRM_XEV_KIND_W-1:0] s1_xev_kind;
  wire [        STATUS_W-1:0] s1_xev_status;
  wire [    RRM_CW_COUNT-1:0] s1_xev_pass;
  reg                         s2_valid_reg;
  reg  [       RRM_CTX_W-1:0] s2_ctx_reg;
  wire                        s3_valid;
  wire [       RRM_CTX_W-1:0] s3_ctx;

  rrm_policy_intake #(
      .XOR_EN (XOR_EN),
      .SOFT_EN(SOFT_EN)
  ) u_intake (
      .clk(clk),
      .rst_n(rst_n),
      .sev_valid(sev_valid),
      .sev_ready(sev_ready),
      .sev_ctx(sev_ctx),
      .sev_gen(sev_gen),
      .sev_step(sev_step),
      .sev_result(sev_result),
      .sev_issued(sev_issued),
      .sev_data_out(sev_data_out),
      .sev_deadline(sev_deadline),
      .dev_valid(dev_valid),
      .dev_ready(dev_ready),
      .dev_ctx(dev_ctx),
      .dev_gen(dev_gen),
      .dev_step(dev_step),
      .dev_cw(dev_cw),
      .dev_class(dev_class),
      .dev_corr(dev_corr),
      .dev_synd(dev_synd),
      .dev_ones(dev_ones),
      .dev_synonly(dev_synonly),
      .tev_valid(tev_valid),
      .tev_ready(tev_ready),
      .tev_ctx(tev_ctx),
      .tev_gen(tev_gen),
      .tev_kind(tev_kind),
      .tev_step(tev_step),
      .abt_valid(abt_valid),
      .abt_ready(abt_ready),
      .abt_ctx(abt_ctx),
      .abt_gen(abt_gen),
      .vprop_valid(vprop_valid),
      .vprop_ready(vprop_ready),
      .vprop_ctx(vprop_ctx),
      .vprop_gen(vprop_gen),
      .vprop_kind(vprop_kind),
      .vprop_offsets(vprop_offsets),
      .vprop_clamp(vprop_clamp),
      .sfev_valid(sfev_valid),
      .sfev_ready(sfev_ready),
      .sfev_ctx(sfev_ctx),
      .sfev_gen(sfev_gen),
      .sfev_kind(sfev_kind),
      .sfev_slots(sfev_slots),
      .sfev_slot_gens(sfev_slot_gens),
      .sfev_failed(sfev_failed),
      .sfev_deadline(sfev_deadline),
      .sfev_senses(sfev_senses),
      .xev_valid(xev_valid),
      .xev_ready(xev_ready),
      .xev_ctx(xev_ctx),
      .xev_gen(xev_gen),
      .xev_kind(xev_kind),
      .xev_status(xev_status),
      .xev_pass(xev_pass),
      .s2_valid(s2_valid_reg),
      .s2_ctx(s2_ctx_reg),
      .s3_valid(s3_valid),
      .s3_ctx(s3_ctx),
      .p_valid(p_valid),
      .p_ctx(p_ctx),
      .s1_valid(s1_valid),
      .s1_is_step(s1_is_step),
      .s1_is_decode(s1_is_decode),
      .s1_is_timer(s1_is_timer),
      .s1_is_abort(s1_is_abort),
      .s1_is_proposal(s1_is_proposal),
      .s1_is_soft(s1_is_soft),
      .s1_is_xor(s1_is_xor),
      .s1_ctx(s1_ctx),
      .s1_gen(s1_gen),
      .s1_step(s1_step),
      .s1_result(s1_result),
      .s1_issued(s1_issued),
      .s1_data_out(s1_data_out),
      .s1_deadline(s1_deadline),
      .s1_cw(s1_cw),
      .s1_class(s1_class),
      .s1_corr(s1_corr),
      .s1_synd(s1_synd),
      .s1_ones(s1_ones),
      .s1_synonly(s1_synonly),
      .s1_decode_timer(s1_decode_timer),
      .s1_prop_kind(s1_prop_kind),
      .s1_prop_offsets(s1_prop_offsets),
      .s1_prop_clamp(s1_prop_clamp),
      .s1_sfev_kind(s1_sfev_kind),
      .s1_slots(s1_slots),
      .s1_slot_gens(s1_slot_gens),
      .s1_failed(s1_failed),
      .s1_xev_kind(s1_xev_kind),
      .s1_xev_status(s1_xev_status),
      .s1_xev_pass(s1_xev_pass)
  );

  // CURRENT STEP OFFSETS
  wire [ CUR_W-1:0] cur_rd;
  wire              cur_wr_en;
  wire [ CUR_W-1:0] cur_wr_data;
  wire [CTX_AW-1:0] cur_wr_addr;

  rrm_ram_1r1w #(
      .WIDTH(CUR_W),
      .DEPTH(CTX_TOTAL)
  ) u_cur_ram (
      .clk    (clk),
      .rd_en  (p_valid),
      .rd_addr(p_ctx[CTX_AW-1:0]),
      .rd_data(cur_rd),
      .wr_en  (cur_wr_en),
      .wr_addr(cur_wr_addr),
      .wr_data(cur_wr_data)
  );

  // STAGE 1: DECISION
  wire                        len_bank;
  wire [        RRM_PT_W-1:0] len_pt;
  wire [      RRM_STEP_W-1:0] len_steps;
  wire [       RRM_DIE_W-1:0] job_die;
  wire                        job_host;
  wire [        RRM_PT_W-1:0] job_pt;
  wire                        job_bank;
  wire [RRM_HC_OFFSETS_W-1:0] start_offsets;
  wire [RRM_TEMP_TERMS_W-1:0] start_temp;
  wire [   RRM_OFFSETS_W-1:0] first_offsets_rd;
  wire                        ended_first;
  wire                        act_dispatch;
  wire                        act_sel_table;
  wire                        act_sel_same;
  wire                        act_sel_proposal;
  wire                        act_soft_step;
  wire                        act_new_first;
  wire [      RRM_STEP_W-1:0] act_step_num;
  wire [      RRM_STEP_W-1:0] act_tbl_index;
  wire [    RRM_CW_COUNT-1:0] act_mask;
  wire                        act_remove;
  wire                        act_complete;
  wire [        STATUS_W-1:0] act_status;
  wire [    RRM_CW_COUNT-1:0] act_pass;
  wire [RRM_CPL_METHOD_W-1:0] act_method;
  wire                        act_hit;
  wire                        act_untrusted;
  wire [ RRM_CPL_READS_W-1:0] act_reads;
  wire [      RRM_STEP_W-1:0] act_tbl_step;
  wire [    RRM_BLKGEN_W-1:0] act_blkgen;
  wire                        act_no_update;
  wire                        act_exp_open;
  wire                        act_arm;
  wire                        act_arm_on;
  wire [      RRM_STEP_W-1:0] act_arm_step;
  wire                        act_arm_drain;
  wire                        act_vrec;
  wire                        act_vrec_start;
  wire                        act_vrec_probe;
  wire [    RRM_METRIC_W-1:0] act_metric;
  wire [      FAILBITS_W-1:0] act_failbits;
  wire [          DISP_W-1:0] act_disparity;
  wire [    RRM_CW_COUNT-1:0] act_fixed;
  wire                        act_sreq;
  wire                        act_sreq_ask;
  wire                        act_sreq_again;
  wire                        act_sreq_refine;
  wire [    RRM_CW_COUNT-1:0] act_sreq_mask;
  wire [    RRM_CW_COUNT-1:0] act_sreq_pass;
  wire                        act_xreq;
  wire                        act_xreq_abort;
  wire [        STATUS_W-1:0] act_xreq_status;
  wire [    RRM_CW_COUNT-1:0] act_xreq_mask;

  rrm_policy_job #(
      .CTX_COUNT(CTX_COUNT),
      .XOR_EN   (XOR_EN),
      .SOFT_EN  (SOFT_EN),
      .CW_BITS  (CW_BITS)
  ) u_job (
      .clk              (clk),
      .rst_n            (rst_n),
      .result_valid     (result_valid),
      .result_ctx       (result_ctx),
      .result_gen       (result_gen),
      .result_hit       (result_hit),
      .result_offsets   (result_offsets),
      .result_temp      (result_temp),
      .result_blkgen    (result_blkgen),
      .first_valid      (first_valid),
      .first_ctx        (first_ctx),
      .first_offsets    (first_offsets),
      .desc_wr_valid    (desc_wr_valid),
      .desc_wr_ctx      (desc_wr_ctx),
      .desc_wr_data     (desc_wr_data),
      .rd_en            (p_valid),
      .rd_ctx           (p_ctx),
      .ev_valid         (s1_valid),
      .ev_is_step       (s1_is_step),
      .ev_is_decode     (s1_is_decode),
      .ev_is_timer      (s1_is_timer),
      .ev_is_abort      (s1_is_abort),
      .ev_is_proposal   (s1_is_proposal),
      .ev_is_soft       (s1_is_soft),
      .ev_is_xor        (s1_is_xor),
      .ev_ctx           (s1_ctx),
      .ev_gen           (s1_gen),
      .ev_step          (s1_step),
      .ev_result        (s1_result),
      .ev_issued        (s1_issued),
      .ev_data_out      (s1_data_out),
      .ev_cw            (s1_cw),
      .ev_class         (s1_class),
      .ev_corr          (s1_corr),
      .ev_synd          (s1_synd),
      .ev_ones          (s1_ones),
      .ev_synonly       (s1_synonly),
      .ev_decode_timer  (s1_decode_timer == RRM_TIMER_DECODE),
      .ev_probe         (s1_prop_kind == RRM_VPROP_PROBE),
      .ev_final         (s1_prop_kind == RRM_VPROP_FINAL),
      .ev_grant         (s1_sfev_kind == RRM_SFEV_GRANT),
      .ev_readout       (s1_sfev_kind == RRM_SFEV_READOUT),
      .ev_released      (s1_sfev_kind == RRM_SFEV_RELEASED),
      .ev_failed        (s1_failed),
      .ev_xor_done      (s1_xev_kind == RRM_XEV_DONE),
      .ev_xor_status    (s1_xev_status),
      .ev_xor_pass      (s1_xev_pass),
      .cfg_step_budget  (cfg_step_budget),
      .cfg_valley_enable(cfg_valley_enable),
      .cfg_refine       (cfg_refine),
      .len_bank         (len_bank),
      .len_pt           (len_pt),
      .len_steps        (len_steps),
      .job_die          (job_die),
      .job_host         (job_host),
      .job_pt           (job_pt),
      .job_bank         (job_bank),
      .start_offsets    (start_offsets),
      .start_temp       (start_temp),
      .first_offsets_rd (first_offsets_rd),
      .ended_first      (ended_first),
      .act_dispatch     (act_dispatch),
      .act_sel_table    (act_sel_table),
      .act_sel_same     (act_sel_same),
      .act_sel_proposal (act_sel_proposal),
      .act_soft_step    (act_soft_step),
      .act_new_first    (act_new_first),
      .act_step_num     (act_step_num),
      .act_tbl_index    (act_tbl_index),
      .act_mask         (act_mask),
      .act_remove       (act_remove),
      .act_complete     (act_complete),
      .act_status       (act_status),
      .act_pass         (act_pass),
      .act_method       (act_method),
      .act_hit          (act_hit),
      .act_untrusted    (act_untrusted),
      .act_reads        (act_reads),
      .act_tbl_step     (act_tbl_step),
      .act_blkgen       (act_blkgen),
      .act_no_update    (act_no_update),
      .act_exp_open     (act_exp_open),
      .act_arm          (act_arm),
      .act_arm_on       (act_arm_on),
      .act_arm_step     (act_arm_step),
      .act_arm_drain    (act_arm_drain),
      .act_vrec         (act_vrec),
      .act_vrec_start   (act_vrec_start),
      .act_vrec_probe   (act_vrec_probe),
      .act_metric       (act_metric),
      .act_failbits     (act_failbits),
      .act_disparity    (act_disparity),
      .act_fixed        (act_fixed),
      .act_sreq         (act_sreq),
      .act_sreq_ask     (act_sreq_ask),
      .act_sreq_again   (act_sreq_again),
      .act_sreq_refine  (act_sreq_refine),
      .act_sreq_mask    (act_sreq_mask),
      .act_sreq_pass    (act_sreq_pass),
      .act_xreq         (act_xreq),
      .act_xreq_abort   (act_xreq_abort),
      .act_xreq_status  (act_xreq_status),
      .act_xreq_mask    (act_xreq_mask)
  );


  // STAGE 2: TABLE READ
  reg                        s2_dispatch_reg;
  reg                        s2_sel_table_reg;
  reg                        s2_sel_same_reg;
  reg                        s2_sel_proposal_reg;
  reg                        s2_soft_step_reg;
  reg                        s2_new_first_reg;
  reg [       RRM_GEN_W-1:0] s2_gen_reg;
  reg [      RRM_STEP_W-1:0] s2_ev_step_reg;
  reg [      RRM_STEP_W-1:0] s2_arm_step_reg;
  reg [      RRM_STEP_W-1:0] s2_step_num_reg;
  reg [      RRM_STEP_W-1:0] s2_tbl_index_reg;
  reg [       RRM_DIE_W-1:0] s2_die_reg;
  reg                        s2_host_reg;
  reg [        RRM_PT_W-1:0] s2_pt_reg;
  reg                        s2_bank_reg;
  reg [    RRM_CW_COUNT-1:0] s2_mask_reg;
  reg                        s2_remove_reg;
  reg                        s2_complete_reg;
  reg [        STATUS_W-1:0] s2_status_reg;
  reg [    RRM_CW_COUNT-1:0] s2_pass_reg;
  reg [RRM_CPL_METHOD_W-1:0] s2_method_reg;
  reg                        s2_hit_reg;
  reg                        s2_untrusted_reg;
  reg [ RRM_CPL_READS_W-1:0] s2_reads_reg;
  reg [      RRM_STEP_W-1:0] s2_tbl_step_reg;
  reg [    RRM_BLKGEN_W-1:0] s2_blkgen_reg;
  reg                        s2_no_update_reg;
  reg                        s2_exp_open_reg;
  reg                        s2_arm_reg;
  reg                        s2_arm_on_reg;
  reg                        s2_arm_drain_reg;
  reg [ RRM_USEC_PORT_W-1:0] s2_deadline_reg;
  reg                        s2_vrec_reg;
  reg                        s2_vrec_start_reg;
  reg                        s2_vrec_probe_reg;
  reg [    RRM_METRIC_W-1:0] s2_metric_reg;
  reg [      FAILBITS_W-1:0] s2_failbits_reg;
  reg [          DISP_W-1:0] s2_disparity_reg;
  reg [    RRM_CW_COUNT-1:0] s2_fixed_reg;
  reg [   RRM_OFFSETS_W-1:0] s2_ended_offsets_reg;
  reg [RRM_HC_OFFSETS_W-1:0] s2_start_offsets_reg;
  reg [RRM_TEMP_TERMS_W-1:0] s2_start_temp_reg;
  reg                        s2_clamp_old_reg;
  reg [   RRM_OFFSETS_W-1:0] s2_prop_offsets_reg;
  reg                        s2_prop_clamp_reg;
  reg [         SLOTS_W-1:0] s2_slots_reg;
  reg [     SLOT_GENS_W-1:0] s2_slot_gens_reg;
  reg                        s2_sreq_reg;
  reg                        s2_sreq_ask_reg;
  reg                        s2_sreq_again_reg;
  reg                        s2_sreq_refine_reg;
  reg [    RRM_CW_COUNT-1:0] s2_sreq_mask_reg;
  reg [    RRM_CW_COUNT-1:0] s2_sreq_pass_reg;
  reg                        s2_xreq_reg;
  reg                        s2_xreq_abort_reg;
  reg [        STATUS_W-1:0] s2_xreq_status_reg;
  reg [    RRM_CW_COUNT-1:0] s2_xreq_mask_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg    <= 1'b0;
      s2_dispatch_reg <= 1'b0;
      s2_remove_reg   <= 1'b0;
      s2_complete_reg <= 1'b0;
      s2_arm_reg      <= 1'b0;
      s2_vrec_reg     <= 1'b0;
      s2_sreq_reg     <= 1'b0;
      s2_xreq_reg     <= 1'b0;
    end else begin
      s2_valid_reg    <= s1_valid;
      s2_dispatch_reg <= act_dispatch;
      s2_remove_reg   <= act_remove;
      s2_complete_reg <= act_complete;
      s2_arm_reg      <= act_arm;
      s2_vrec_reg     <= act_vrec;
      s2_sreq_reg     <= act_sreq;
      s2_xreq_reg     <= act_xreq;
    end
  end

  always @(posedge clk) begin
    s2_ctx_reg           <= s1_ctx;
    s2_gen_reg           <= s1_gen;
    s2_ev_step_reg       <= s1_step;
    s2_arm_step_reg      <= act_arm_step;
    s2_sel_table_reg     <= act_sel_table;
    s2_sel_same_reg      <= act_sel_same;
    s2_sel_proposal_reg  <= act_sel_proposal;
    s2_soft_step_reg     <= act_soft_step;
    s2_new_first_reg     <= act_new_first;
    s2_step_num_reg      <= act_step_num;
    s2_tbl_index_reg     <= act_tbl_index;
    s2_die_reg           <= job_die;
    s2_host_reg          <= job_host;
    s2_pt_reg            <= job_pt;
    s2_bank_reg          <= job_bank;
    s2_mask_reg          <= act_mask;
    s2_status_reg        <= act_status;
    s2_pass_reg          <= act_pass;
    s2_method_reg        <= act_method;
    s2_hit_reg           <= act_hit;
    s2_untrusted_reg     <= act_untrusted;
    s2_reads_reg         <= act_reads;
    s2_tbl_step_reg      <= act_tbl_step;
    s2_blkgen_reg        <= act_blkgen;
    s2_no_update_reg     <= act_no_update;
    s2_exp_open_reg      <= act_exp_open;
    s2_arm_on_reg        <= act_arm_on;
    s2_arm_drain_reg     <= act_arm_drain;
    s2_deadline_reg      <= s1_deadline;
    s2_vrec_start_reg    <= act_vrec_start;
    s2_vrec_probe_reg    <= act_vrec_probe;
    s2_metric_reg        <= act_metric;
    s2_failbits_reg      <= act_failbits;
    s2_disparity_reg     <= act_disparity;
    s2_fixed_reg         <= act_fixed;
    s2_ended_offsets_reg <= ended_first ? first_offsets_rd : cur_rd[RRM_OFFSETS_W-1:0];
    s2_start_offsets_reg <= start_offsets;
    s2_start_temp_reg    <= start_temp;
    s2_clamp_old_reg     <= !ended_first && cur_rd[RRM_OFFSETS_W];
    s2_prop_offsets_reg  <= s1_prop_offsets;
    s2_prop_clamp_reg    <= s1_prop_clamp;
    s2_slots_reg         <= s1_slots;
    s2_slot_gens_reg     <= s1_slot_gens;
    s2_sreq_ask_reg      <= act_sreq_ask;
    s2_sreq_again_reg    <= act_sreq_again;
    s2_sreq_refine_reg   <= act_sreq_refine;
    s2_sreq_mask_reg     <= act_sreq_mask;
    s2_sreq_pass_reg     <= act_sreq_pass;
    s2_xreq_abort_reg    <= act_xreq_abort;
    s2_xreq_status_reg   <= act_xreq_status;
    s2_xreq_mask_reg     <= act_xreq_mask;
  end

  wire [RRM_OFFSETS_W-1:0] tbl_offsets;
  wire                     tbl_clamp;
  wire [   RRM_LEVELS-1:0] tbl_levels;
  wire [RRM_OFFSETS_W-1:0] defaults_offsets;
  wire                     defaults_clamp;

  rrm_policy_tables u_tables (
      .clk             (clk),
      .rst_n           (rst_n),
      .tbl_wr_valid    (tbl_wr_valid),
      .tbl_wr_bank     (tbl_wr_bank),
      .tbl_wr_addr     (tbl_wr_addr),
      .tbl_wr_data     (tbl_wr_data),
      .len_bank        (len_bank),
      .len_pt          (len_pt),
      .len_steps       (len_steps),
      .rd_en           (s2_dispatch_reg && s2_sel_table_reg),
      .rd_bank         (s2_bank_reg),
      .rd_pt           (s2_pt_reg),
      .rd_index        (s2_tbl_index_reg),
      .rd_offsets      (tbl_offsets),
      .rd_clamp        (tbl_clamp),
      .rd_levels       (tbl_levels),
      .defaults_terms  (s2_start_temp_reg),
      .defaults_offsets(defaults_offsets),
      .defaults_clamp  (defaults_clamp)
  );

  // STRIPE AND BUFFER FIELDS
  // Read in stage 2 so that the words meet their event at the output registers.
  wire [XDESC_W-1:0] xdesc_rd;
  wire [ CTX_AW-1:0] desc_addr;
  wire               desc_in_range;

  assign desc_addr = desc_wr_ctx[CTX_AW-1:0];
  assign desc_in_range = ({1'b0, desc_wr_ctx} < CTX_TOTAL[RRM_CTX_W:0]);

  rrm_ram_1r1w #(
      .WIDTH(XDESC_W),
      .DEPTH(CTX_TOTAL)
  ) u_xdesc_ram (
      .clk(clk),
      .rd_en(s2_valid_reg),
      .rd_addr(s2_ctx_reg[CTX_AW-1:0]),
      .rd_data(xdesc_rd),
      .wr_en(desc_wr_valid && desc_in_range),
      .wr_addr(desc_addr),
      .wr_data({
        desc_wr_data[RRM_DSC_PLANE_LSB+:RRM_PLANE_W],
        desc_wr_data[RRM_DSC_BLOCK_LSB+:RRM_BLOCK_W],
        desc_wr_data[RRM_DSC_WL_LSB+:RRM_WL_W],
        desc_wr_data[RRM_DSC_BUF_LSB+:RRM_BUF_W]
      })
  );

  wire [RRM_PLANE_W-1:0] xdesc_plane;
  wire [RRM_BLOCK_W-1:0] xdesc_block;
  wire [   RRM_WL_W-1:0] xdesc_wl;
  wire [  RRM_BUF_W-1:0] xdesc_buf;

  assign {xdesc_plane, xdesc_block, xdesc_wl, xdesc_buf} = xdesc_rd;

  // Stage 3 words that the side records share with the step path
  wire [    RRM_GEN_W-1:0] s3_gen;
  wire [    RRM_DIE_W-1:0] s3_die;
  wire [     RRM_PT_W-1:0] s3_pt;
  wire                     s3_clamp_old;
  wire [RRM_OFFSETS_W-1:0] s3_ended_offsets;

  // OUTPUT STAGE
  rrm_policy_output #(
      .CTX_TOTAL(CTX_TOTAL)
  ) u_output (
      .clk(clk),
      .rst_n(rst_n),
      .s2_valid(s2_valid_reg),
      .s2_ctx(s2_ctx_reg),
      .s2_gen(s2_gen_reg),
      .s2_dispatch(s2_dispatch_reg),
      .s2_sel_table(s2_sel_table_reg),
      .s2_sel_same(s2_sel_same_reg),
      .s2_sel_proposal(s2_sel_proposal_reg),
      .s2_soft_step(s2_soft_step_reg),
      .s2_new_first(s2_new_first_reg),
      .s2_step_num(s2_step_num_reg),
      .s2_die(s2_die_reg),
      .s2_host(s2_host_reg),
      .s2_pt(s2_pt_reg),
      .s2_mask(s2_mask_reg),
      .s2_fixed(s2_fixed_reg),
      .s2_remove(s2_remove_reg),
      .s2_complete(s2_complete_reg),
      .s2_exp_open(s2_exp_open_reg),
      .s2_arm(s2_arm_reg),
      .s2_arm_on(s2_arm_on_reg),
      .s2_arm_step(s2_arm_step_reg),
      .s2_arm_drain(s2_arm_drain_reg),
      .s2_deadline(s2_deadline_reg),
      .s2_ended_offsets(s2_ended_offsets_reg),
      .s2_clamp_old(s2_clamp_old_reg),
      .s2_prop_offsets(s2_prop_offsets_reg),
      .s2_prop_clamp(s2_prop_clamp_reg),
      .s2_slots(s2_slots_reg),
      .s2_slot_gens(s2_slot_gens_reg),
      .tbl_offsets(tbl_offsets),
      .tbl_clamp(tbl_clamp),
      .defaults_offsets(defaults_offsets),
      .defaults_clamp(defaults_clamp),
      .s3_valid(s3_valid),
      .s3_ctx(s3_ctx),
      .s3_gen(s3_gen),
      .s3_die(s3_die),
      .s3_pt(s3_pt),
      .s3_clamp_old(s3_clamp_old),
      .s3_ended_offsets(s3_ended_offsets),
      .cur_wr_en(cur_wr_en),
      .cur_wr_addr(cur_wr_addr),
      .cur_wr_data(cur_wr_data),
      .step_valid(step_valid),
      .step_ready(step_ready),
      .step_ctx(step_ctx),
      .step_gen(step_gen),
      .step_num(step_num),
      .step_die(step_die),
      .step_host(step_host),
      .step_pt(step_pt),
      .step_offsets(step_offsets),
      .step_mask(step_mask),
      .step_syn_mask(step_syn_mask),
      .step_soft(step_soft),
      .step_senses(step_senses),
      .step_slots(step_slots),
      .step_slot_gens(step_slot_gens),
      .rm_valid(rm_valid),
      .rm_ready(rm_ready),
      .rm_ctx(rm_ctx),
      .rm_gen(rm_gen),
      .exp_valid(exp_valid),
      .exp_ctx(exp_ctx),
      .exp_gen(exp_gen),
      .exp_step(exp_step),
      .exp_open(exp_open),
      .arm_valid(arm_valid),
      .arm_ctx(arm_ctx),
      .arm_step(arm_step),
      .arm_on(arm_on),
      .arm_deadline(arm_deadline),
      .arm_drain(arm_drain),
      .cnt_clamp(cnt_clamp),
      .cnt_pred_clamp_defaults(cnt_pred_clamp_defaults)
  );

  // SIDE RECORDS
  rrm_policy_side u_side (
      .clk(clk),
      .rst_n(rst_n),
      .s2_ev_step(s2_ev_step_reg),
      .s2_bank(s2_bank_reg),
      .s2_complete(s2_complete_reg),
      .s2_status(s2_status_reg),
      .s2_pass(s2_pass_reg),
      .s2_method(s2_method_reg),
      .s2_hit(s2_hit_reg),
      .s2_untrusted(s2_untrusted_reg),
      .s2_reads(s2_reads_reg),
      .s2_tbl_step(s2_tbl_step_reg),
      .s2_blkgen(s2_blkgen_reg),
      .s2_no_update(s2_no_update_reg),
      .s2_vrec(s2_vrec_reg),
      .s2_vrec_start(s2_vrec_start_reg),
      .s2_vrec_probe(s2_vrec_probe_reg),
      .s2_metric(s2_metric_reg),
      .s2_failbits(s2_failbits_reg),
      .s2_disparity(s2_disparity_reg),
      .s2_fixed(s2_fixed_reg),
      .s2_ended_offsets(s2_ended_offsets_reg),
      .s2_start_offsets(s2_start_offsets_reg),
      .s2_start_temp(s2_start_temp_reg),
      .s2_sreq(s2_sreq_reg),
      .s2_sreq_ask(s2_sreq_ask_reg),
      .s2_sreq_again(s2_sreq_again_reg),
      .s2_sreq_refine(s2_sreq_refine_reg),
      .s2_sreq_mask(s2_sreq_mask_reg),
      .s2_sreq_pass(s2_sreq_pass_reg),
      .s2_xreq(s2_xreq_reg),
      .s2_xreq_abort(s2_xreq_abort_reg),
      .s2_xreq_status(s2_xreq_status_reg),
      .s2_xreq_mask(s2_xreq_mask_reg),
      .s3_ctx(s3_ctx),
      .s3_gen(s3_gen),
      .s3_die(s3_die),
      .s3_pt(s3_pt),
      .s3_clamp_old(s3_clamp_old),
      .s3_ended_offsets(s3_ended_offsets),
      .tbl_levels(tbl_levels),
      .xdesc_plane(xdesc_plane),
      .xdesc_block(xdesc_block),
      .xdesc_wl(xdesc_wl),
      .xdesc_buf(xdesc_buf),
      .cmp_valid(cmp_valid),
      .cmp_ctx(cmp_ctx),
      .cmp_gen(cmp_gen),
      .cmp_status(cmp_status),
      .cmp_pass(cmp_pass),
      .cmp_method(cmp_method),
      .cmp_hit(cmp_hit),
      .cmp_clamp(cmp_clamp),
      .cmp_untrusted(cmp_untrusted),
      .cmp_reads(cmp_reads),
      .cmp_step(cmp_step),
      .cmp_update(cmp_update),
      .cmp_upd_levels(cmp_upd_levels),
      .cmp_upd_offsets(cmp_upd_offsets),
      .cmp_upd_blkgen(cmp_upd_blkgen),
      .cnt_soft(cnt_soft),
      .vrec_valid(vrec_valid),
      .vrec_kind(vrec_kind),
      .vrec_ctx(vrec_ctx),
      .vrec_gen(vrec_gen),
      .vrec_step(vrec_step),
      .vrec_pt(vrec_pt),
      .vrec_bank(vrec_bank),
      .vrec_table(vrec_table),
      .vrec_metric(vrec_metric),
      .vrec_failbits(vrec_failbits),
      .vrec_disparity(vrec_disparity),
      .vrec_codewords(vrec_codewords),
      .vrec_offsets(vrec_offsets),
      .sreq_valid(sreq_valid),
      .sreq_kind(sreq_kind),
      .sreq_ctx(sreq_ctx),
      .sreq_gen(sreq_gen),
      .sreq_mask(sreq_mask),
      .sreq_pass(sreq_pass),
      .sreq_pt(sreq_pt),
      .sreq_bank(sreq_bank),
      .sreq_buf(sreq_buf),
      .xreq_valid(xreq_valid),
      .xreq_kind(xreq_kind),
      .xreq_ctx(xreq_ctx),
      .xreq_gen(xreq_gen),
      .xreq_status(xreq_status),
      .xreq_die(xreq_die),
      .xreq_plane(xreq_plane),
      .xreq_block(xreq_block),
      .xreq_wl(xreq_wl),
      .xreq_pt(xreq_pt),
      .xreq_mask(xreq_mask),
      .xreq_buf(xreq_buf),
      .xreq_bank(xreq_bank)
  );

  // Fields carried by the channels that this unit does not read
  wire unused_ok = ^{result_die, result_host, result_pt, result_cwmask, result_conf, dev_soft, vprop_fallback};

endmodule
