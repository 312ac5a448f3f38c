// Job intake, context table and completion, wired together.
`include "rrm_widths.vh"

module rrm_jobs #(
    parameter integer DIE_COUNT = 128,
    parameter integer CTX_COUNT = 256,
    parameter integer XOR_EN = 1
) (
    input wire clk,
    input wire rst_n,

    // HOST REQUESTS
    input  wire                  s_req_tvalid,
    output wire                  s_req_tready,
    input  wire [`RRM_REQ_W-1:0] s_req_tdata,
    input  wire                  s_req_tlast,

    // HOST COMPLETIONS
    output wire                  m_cpl_tvalid,
    input  wire                  m_cpl_tready,
    output wire [`RRM_CPL_W-1:0] m_cpl_tdata,

    // ADMISSION
    input wire cache_ready,
    input wire first_room,

    // DESCRIPTOR BROADCAST
    output wire                  desc_wr_valid,
    output wire [`RRM_CTX_W-1:0] desc_wr_ctx,
    output wire [`RRM_DSC_W-1:0] desc_wr_data,

    // LOOKUP REQUEST
    output wire                         lookup_valid,
    output wire [       `RRM_CTX_W-1:0] lookup_ctx,
    output wire [       `RRM_GEN_W-1:0] lookup_gen,
    output wire [       `RRM_DIE_W-1:0] lookup_die,
    output wire [     `RRM_BLOCK_W-1:0] lookup_block,
    output wire [      `RRM_ZONE_W-1:0] lookup_zone,
    output wire [        `RRM_PT_W-1:0] lookup_pt,
    output wire                         lookup_host,
    output wire [    `RRM_CW_COUNT-1:0] lookup_cwmask,
    output wire                         lookup_nbr_valid,
    output wire                         lookup_extrap,
    output wire [      `RRM_ZONE_W-1:0] lookup_nbr_zone,
    output wire [  `RRM_INTERP_T_W-1:0] lookup_weight,
    output wire [      `RRM_CONF_W-1:0] lookup_min_conf,
    output wire                         lookup_bank,
    output wire [`RRM_TEMP_DELTA_W-1:0] lookup_temp_delta,
    output wire                         lookup_grp,
    output wire [       `RRM_GRP_W-1:0] lookup_grp_slot,
    output wire [ `RRM_GRP_PLACE_W-1:0] lookup_grp_place,

    // MULTI-PLANE GROUPS
    input  wire                  grp_free_valid,
    input  wire [`RRM_GRP_W-1:0] grp_free_slot,
    output wire                  grp_close_valid,
    output wire [`RRM_GRP_W-1:0] grp_close_slot,
    output wire                  plane_busy_jobs,

    // BANK ACCOUNTING
    output wire bind_valid,
    output wire bind_bank,
    output wire release_valid,
    output wire release_bank,

    // TIMER EVENTS
    output wire                   tev_valid,
    input  wire                   tev_ready,
    output wire [ `RRM_CTX_W-1:0] tev_ctx,
    output wire [ `RRM_GEN_W-1:0] tev_gen,
    output wire                   tev_kind,
    output wire [`RRM_STEP_W-1:0] tev_step,

    // DECODE TIMER ARM
    input wire                        arm_valid,
    input wire [      `RRM_CTX_W-1:0] arm_ctx,
    input wire [     `RRM_STEP_W-1:0] arm_step,
    input wire                        arm_on,
    input wire                        arm_drain,
    input wire [`RRM_USEC_PORT_W-1:0] arm_deadline,

    // ABORT EVENTS
    output wire                  abt_valid,
    input  wire                  abt_ready,
    output wire [`RRM_CTX_W-1:0] abt_ctx,
    output wire [`RRM_GEN_W-1:0] abt_gen,

    // COMPLETIONS FROM THE POLICY
    input wire                         cmp_valid,
    input wire [       `RRM_CTX_W-1:0] cmp_ctx,
    input wire [       `RRM_GEN_W-1:0] cmp_gen,
    input wire [`RRM_CPL_STATUS_W-1:0] cmp_status,
    input wire [  `RRM_CPL_PASS_W-1:0] cmp_pass,
    input wire [`RRM_CPL_METHOD_W-1:0] cmp_method,
    input wire                         cmp_hit,
    input wire                         cmp_clamp,
    input wire                         cmp_untrusted,
    input wire [ `RRM_CPL_READS_W-1:0] cmp_reads,
    input wire [      `RRM_STEP_W-1:0] cmp_step,
    input wire                         cmp_update,
    input wire [      `RRM_LEVELS-1:0] cmp_upd_levels,
    input wire [`RRM_HC_OFFSETS_W-1:0] cmp_upd_offsets,
    input wire [    `RRM_BLKGEN_W-1:0] cmp_upd_blkgen,

    // CACHE UPDATE
    output wire                         upd_valid,
    input  wire                         upd_ready,
    output wire [       `RRM_DIE_W-1:0] upd_die,
    output wire [     `RRM_BLOCK_W-1:0] upd_block,
    output wire [      `RRM_ZONE_W-1:0] upd_zone,
    output wire [        `RRM_PT_W-1:0] upd_pt,
    output wire [      `RRM_LEVELS-1:0] upd_levels,
    output wire [`RRM_HC_OFFSETS_W-1:0] upd_offsets,
    output wire [    `RRM_BLKGEN_W-1:0] upd_blkgen,

    // CONFIGURATION AND TIME
    input wire [      `RRM_ZONE_REG_W-1:0] cfg_zone0,
    input wire [      `RRM_ZONE_REG_W-1:0] cfg_zone1,
    input wire [      `RRM_ZONE_REG_W-1:0] cfg_zone2,
    input wire [      `RRM_ZONE_REG_W-1:0] cfg_wl_last,
    input wire                             cfg_interp_enable,
    input wire                             cfg_interp_edge,
    input wire [          `RRM_CONF_W-1:0] cfg_interp_min_conf,
    input wire                             cfg_temp_enable,
    input wire [          `RRM_TEMP_W-1:0] cfg_temp_ref,
    input wire [DIE_COUNT*`RRM_TEMP_W-1:0] cfg_die_temp,
    input wire [        `RRM_BUDGET_W-1:0] cfg_time_budget,
    input wire                             active_bank,
    input wire [          `RRM_USEC_W-1:0] usec_now,
    input wire [  `RRM_DEC_DEADLINE_W-1:0] cfg_drain_span,
    input wire                             cfg_plane_independent,
    input wire [     `RRM_PLANE_GAP_W-1:0] cfg_plane_gap,

    // EVENT COUNTS
    output wire cnt_requests,
    output wire cnt_completions,
    output wire cnt_dup_tag,
    output wire cnt_bad_req,
    output wire cnt_plane_single,

    // XOR MEMBER JOBS
    input  wire                         mreq_valid,
    output wire                         mreq_ready,
    input  wire [       `RRM_CTX_W-1:0] mreq_ctx,
    input  wire [       `RRM_REQ_W-1:0] mreq_data,
    input  wire [      `RRM_USEC_W-1:0] mreq_deadline,
    output wire                         xcpl_valid,
    input  wire                         xcpl_ready,
    output wire [       `RRM_CTX_W-1:0] xcpl_ctx,
    output wire [       `RRM_GEN_W-1:0] xcpl_gen,
    output wire [`RRM_CPL_STATUS_W-1:0] xcpl_status,
    output wire [  `RRM_CPL_PASS_W-1:0] xcpl_pass
);

  `include "rrm_defs.vh"

  localparam integer CTX_TOTAL = CTX_COUNT + ((XOR_EN != 0) ? RRM_MEMBER_CTX : 0);

  // INTERNAL CHANNELS
  wire [          CTX_TOTAL-1:0] live_vector;
  wire [RRM_GEN_W*CTX_TOTAL-1:0] gen_vector;
  wire                           alloc_valid;
  wire [          RRM_CTX_W-1:0] alloc_ctx;
  wire [          RRM_GEN_W-1:0] alloc_gen;
  wire [         RRM_USEC_W-1:0] alloc_deadline;
  wire                           free_valid;
  wire [          RRM_CTX_W-1:0] free_ctx;

  // INTAKE
  rrm_intake #(
      .DIE_COUNT(DIE_COUNT),
      .CTX_COUNT(CTX_COUNT),
      .XOR_EN   (XOR_EN),
      .CTX_TOTAL(CTX_TOTAL)
  ) u_intake (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_req_tvalid         (s_req_tvalid),
      .s_req_tready         (s_req_tready),
      .s_req_tdata          (s_req_tdata),
      .s_req_tlast          (s_req_tlast),
      .mreq_valid           (mreq_valid),
      .mreq_ready           (mreq_ready),
      .mreq_ctx             (mreq_ctx),
      .mreq_data            (mreq_data),
      .mreq_deadline        (mreq_deadline),
      .cache_ready          (cache_ready),
      .first_room           (first_room),
      .cfg_zone0            (cfg_zone0),
      .cfg_zone1            (cfg_zone1),
      .cfg_zone2            (cfg_zone2),
      .cfg_wl_last          (cfg_wl_last),
      .cfg_interp_enable    (cfg_interp_enable),
      .cfg_interp_edge      (cfg_interp_edge),
      .cfg_interp_min_conf  (cfg_interp_min_conf),
      .cfg_temp_enable      (cfg_temp_enable),
      .cfg_temp_ref         (cfg_temp_ref),
      .cfg_die_temp         (cfg_die_temp),
      .cfg_time_budget      (cfg_time_budget),
      .active_bank          (active_bank),
      .usec_now             (usec_now),
      .cfg_plane_independent(cfg_plane_independent),
      .cfg_plane_gap        (cfg_plane_gap),
      .live_vector          (live_vector),
      .gen_vector           (gen_vector),
      .alloc_valid          (alloc_valid),
      .alloc_ctx            (alloc_ctx),
      .alloc_gen            (alloc_gen),
      .alloc_deadline       (alloc_deadline),
      .desc_wr_valid        (desc_wr_valid),
      .desc_wr_ctx          (desc_wr_ctx),
      .desc_wr_data         (desc_wr_data),
      .lookup_valid         (lookup_valid),
      .lookup_ctx           (lookup_ctx),
      .lookup_gen           (lookup_gen),
      .lookup_die           (lookup_die),
      .lookup_block         (lookup_block),
      .lookup_zone          (lookup_zone),
      .lookup_pt            (lookup_pt),
      .lookup_host          (lookup_host),
      .lookup_cwmask        (lookup_cwmask),
      .lookup_nbr_valid     (lookup_nbr_valid),
      .lookup_extrap        (lookup_extrap),
      .lookup_nbr_zone      (lookup_nbr_zone),
      .lookup_weight        (lookup_weight),
      .lookup_min_conf      (lookup_min_conf),
      .lookup_bank          (lookup_bank),
      .lookup_temp_delta    (lookup_temp_delta),
      .lookup_grp           (lookup_grp),
      .lookup_grp_slot      (lookup_grp_slot),
      .lookup_grp_place     (lookup_grp_place),
      .grp_free_valid       (grp_free_valid),
      .grp_free_slot        (grp_free_slot),
      .grp_close_valid      (grp_close_valid),
      .grp_close_slot       (grp_close_slot),
      .plane_busy_jobs      (plane_busy_jobs),
      .bind_valid           (bind_valid),
      .bind_bank            (bind_bank),
      .abt_valid            (abt_valid),
      .abt_ready            (abt_ready),
      .abt_ctx              (abt_ctx),
      .abt_gen              (abt_gen),
      .cnt_requests         (cnt_requests),
      .cnt_dup_tag          (cnt_dup_tag),
      .cnt_bad_req          (cnt_bad_req),
      .cnt_plane_single     (cnt_plane_single)
  );

  // CONTEXT TABLE AND SWEEP
  rrm_ctx #(
      .CTX_TOTAL(CTX_TOTAL)
  ) u_ctx (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc_valid   (alloc_valid),
      .alloc_ctx     (alloc_ctx),
      .alloc_gen     (alloc_gen),
      .alloc_deadline(alloc_deadline),
      .free_valid    (free_valid),
      .free_ctx      (free_ctx),
      .live_vector   (live_vector),
      .gen_vector    (gen_vector),
      .arm_valid     (arm_valid),
      .arm_ctx       (arm_ctx),
      .arm_step      (arm_step),
      .arm_on        (arm_on),
      .arm_drain     (arm_drain),
      .arm_deadline  (arm_deadline),
      .tev_valid     (tev_valid),
      .tev_ready     (tev_ready),
      .tev_ctx       (tev_ctx),
      .tev_gen       (tev_gen),
      .tev_kind      (tev_kind),
      .tev_step      (tev_step),
      .usec_now      (usec_now),
      .cfg_drain_span(cfg_drain_span)
  );

  // COMPLETION
  rrm_cpl #(
      .CTX_COUNT(CTX_COUNT),
      .CTX_TOTAL(CTX_TOTAL)
  ) u_cpl (
      .clk            (clk),
      .rst_n          (rst_n),
      .desc_wr_valid  (desc_wr_valid),
      .desc_wr_ctx    (desc_wr_ctx),
      .desc_wr_data   (desc_wr_data),
      .cmp_valid      (cmp_valid),
      .cmp_ctx        (cmp_ctx),
      .cmp_gen        (cmp_gen),
      .cmp_status     (cmp_status),
      .cmp_pass       (cmp_pass),
      .cmp_method     (cmp_method),
      .cmp_hit        (cmp_hit),
      .cmp_clamp      (cmp_clamp),
      .cmp_untrusted  (cmp_untrusted),
      .cmp_reads      (cmp_reads),
      .cmp_step       (cmp_step),
      .cmp_update     (cmp_update),
      .cmp_upd_levels (cmp_upd_levels),
      .cmp_upd_offsets(cmp_upd_offsets),
      .cmp_upd_blkgen (cmp_upd_blkgen),
      .m_cpl_tvalid   (m_cpl_tvalid),
      .m_cpl_tready   (m_cpl_tready),
      .m_cpl_tdata    (m_cpl_tdata),
      .xcpl_valid     (xcpl_valid),
      .xcpl_ready     (xcpl_ready),
      .xcpl_ctx       (xcpl_ctx),
      .xcpl_gen       (xcpl_gen),
      .xcpl_status    (xcpl_status),
      .xcpl_pass      (xcpl_pass),
      .upd_valid      (upd_valid),
      .upd_ready      (upd_ready),
      .upd_die        (upd_die),
      .upd_block      (upd_block),
      .upd_zone       (upd_zone),
      .upd_pt         (upd_pt),
      .upd_levels     (upd_levels),
      .upd_offsets    (upd_offsets),
      .upd_blkgen     (upd_blkgen),
      .free_valid     (free_valid),
      .free_ctx       (free_ctx),
      .release_valid  (release_valid),
      .release_bank   (release_bank),
      .cnt_completions(cnt_completions)
  );

endmodule
