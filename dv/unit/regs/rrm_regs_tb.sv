// Register file and time base as wired at the top, with a counter preload for the saturation test.
`include "rrm_widths.vh"

module rrm_regs_tb #(
    parameter integer DIE_COUNT = 128,
    parameter integer CTX_COUNT = 256,
    parameter integer SOFT_EN = 1,
    parameter integer XOR_EN = 1
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input wire [`RRM_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [`RRM_APB_DATA_W-1:0] s_apb_pwdata,
    input wire [`RRM_APB_STRB_W-1:0] s_apb_pstrb,
    input wire [`RRM_APB_PROT_W-1:0] s_apb_pprot,
    output wire        s_apb_pready,
    output wire [`RRM_APB_DATA_W-1:0] s_apb_prdata,
    output wire        s_apb_pslverr,
    output wire        cfg_auto_restore,
    output wire [`RRM_STEP_W-1:0] cfg_step_budget,
    output wire [`RRM_BUDGET_W-1:0] cfg_time_budget,
    output wire [`RRM_OP_TIMEOUT_W-1:0] cfg_op_timeout,
    output wire [`RRM_DEC_DEADLINE_W-1:0] cfg_dec_deadline,
    output wire [`RRM_DEC_DEADLINE_W-1:0] cfg_drain_span,
    output wire [`RRM_CORR_W-1:0] cfg_trust,
    output wire [`RRM_ONES_W-1:0] cfg_erased_ones,
    output wire [`RRM_ONES_W-1:0] cfg_pi_ones,
    output wire [`RRM_HOST_BURST_W-1:0] cfg_host_burst,
    output wire [`RRM_FIRST_AGE_W-1:0] cfg_first_age,
    output wire [`RRM_ZONE_REG_W-1:0] cfg_zone0,
    output wire [`RRM_ZONE_REG_W-1:0] cfg_zone1,
    output wire [`RRM_ZONE_REG_W-1:0] cfg_zone2,
    output wire [`RRM_ZONE_REG_W-1:0] cfg_wl_last,
    output wire        cfg_interp_enable,
    output wire        cfg_interp_edge,
    output wire [`RRM_CONF_W-1:0] cfg_interp_min_conf,
    output wire [`RRM_USEC_DIV_W-1:0] cfg_usec_div,
    output wire [`RRM_SOFT_SENSES_W-1:0] cfg_soft_senses,
    output wire        cfg_refine,
    output wire [`RRM_REFINE_TIMEOUT_W-1:0] cfg_refine_timeout,
    output wire        cfg_valley_enable,
    output wire [`RRM_VALLEY_PROBES_W-1:0] cfg_valley_probes,
    output wire [`RRM_VALLEY_SPACING_W-1:0] cfg_valley_spacing,
    output wire [`RRM_VALLEY_STEER_W-1:0] cfg_valley_steer,
    output wire [`RRM_VALLEY_JUMP_W-1:0] cfg_valley_first_jump,
    output wire [`RRM_VALLEY_JUMP_W-1:0] cfg_valley_max_jump,
    output wire [`RRM_VALLEY_SAT_W-1:0] cfg_valley_sat,
    output wire [`RRM_BUF_W-1:0] cfg_scratch,
    output wire        active_bank,
    output wire        tbl_wr_valid,
    output wire        tbl_wr_bank,
    output wire [`RRM_APB_ADDR_W-1:0] tbl_wr_addr,
    output wire [`RRM_APB_DATA_W-1:0] tbl_wr_data,
    output wire        die_cmd_valid,
    output wire [`RRM_DIE_W-1:0] die_cmd_die,
    output wire [`RRM_DIE_CMD_W-1:0] die_cmd_op,
    input  wire        bind_valid,
    input  wire        bind_bank,
    input  wire        release_valid,
    input  wire        release_bank,
    input  wire        event_valid,
    input wire [`RRM_HEALTH_EVENT_W-1:0] event_head,
    input wire [`RRM_EVENT_LEVEL_W-1:0] event_level,
    input  wire        event_push,
    output wire        event_pop,
    input wire [`RRM_CNT_COUNT-1:0] cnt_event,
    input  wire        cnt_pred_clamp_defaults,
    output wire        irq,
    output wire        usec_tick,
    output wire [`RRM_USEC_W-1:0] usec_now,
    input  wire        preload_valid,
    input wire [$clog2(`RRM_CNT_COUNT)-1:0] preload_index,
    input wire [`RRM_CNT_VALUE_W-1:0] preload_value
);

  `include "rrm_defs.vh"

  rrm_regs #(
      .DIE_COUNT(DIE_COUNT),
      .CTX_COUNT(CTX_COUNT),
      .SOFT_EN  (SOFT_EN),
      .XOR_EN   (XOR_EN)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_apb_psel      (s_apb_psel),
      .s_apb_penable   (s_apb_penable),
      .s_apb_pwrite    (s_apb_pwrite),
      .s_apb_paddr     (s_apb_paddr),
      .s_apb_pwdata    (s_apb_pwdata),
      .s_apb_pstrb     (s_apb_pstrb),
      .s_apb_pprot     (s_apb_pprot),
      .s_apb_pready    (s_apb_pready),
      .s_apb_prdata    (s_apb_prdata),
      .s_apb_pslverr   (s_apb_pslverr),
      .cfg_auto_restore(cfg_auto_restore),
      .cfg_step_budget (cfg_step_budget),
      .cfg_time_budget (cfg_time_budget),
      .cfg_op_timeout  (cfg_op_timeout),
      .cfg_dec_deadline(cfg_dec_deadline),
      .cfg_drain_span  (cfg_drain_span),
      .cfg_trust       (cfg_trust),
      .cfg_erased_ones (cfg_erased_ones),
      .cfg_pi_ones     (cfg_pi_ones),
      .cfg_host_burst  (cfg_host_burst),
      .cfg_first_age   (cfg_first_age),
      .cfg_zone0       (cfg_zone0),
      .cfg_zone1       (cfg_zone1),
      .cfg_zone2       (cfg_zone2),
      .cfg_wl_last     (cfg_wl_last),
      .cfg_interp_enable(cfg_interp_enable),
      .cfg_interp_edge (cfg_interp_edge),
      .cfg_interp_min_conf(cfg_interp_min_conf),
      .cfg_usec_div    (cfg_usec_div),
      .cfg_soft_senses (cfg_soft_senses),
      .cfg_refine      (cfg_refine),
      .cfg_refine_timeout(cfg_refine_timeout),
      .cfg_valley_enable(cfg_valley_enable),
      .cfg_valley_probes(cfg_valley_probes),
      .cfg_valley_spacing(cfg_valley_spacing),
      .cfg_valley_steer(cfg_valley_steer),
      .cfg_valley_first_jump(cfg_valley_first_jump),
      .cfg_valley_max_jump(cfg_valley_max_jump),
      .cfg_valley_sat(cfg_valley_sat),
      .cfg_scratch     (cfg_scratch),
      .active_bank     (active_bank),
      .tbl_wr_valid    (tbl_wr_valid),
      .tbl_wr_bank     (tbl_wr_bank),
      .tbl_wr_addr     (tbl_wr_addr),
      .tbl_wr_data     (tbl_wr_data),
      .die_cmd_valid   (die_cmd_valid),
      .die_cmd_die     (die_cmd_die),
      .die_cmd_op      (die_cmd_op),
      .bind_valid      (bind_valid),
      .bind_bank       (bind_bank),
      .release_valid   (release_valid),
      .release_bank    (release_bank),
      .event_valid     (event_valid),
      .event_head      (event_head),
      .event_level     (event_level),
      .event_push      (event_push),
      .event_pop       (event_pop),
      .usec_tick       (usec_tick),
      .usec_count      (usec_now[`RRM_USEC_PORT_W-1:0]),
      .cnt_event       (cnt_event),
      .cnt_pred_clamp_defaults(cnt_pred_clamp_defaults),
      .irq             (irq)
  );

  rrm_timebase u_timebase (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_usec_div(cfg_usec_div),
      .usec_tick   (usec_tick),
      .usec_now    (usec_now)
  );

  // COUNTER PRELOAD
  // Counting to 2^32 is out of reach in simulation, so the testbench loads a
  // counter on the falling edge, after the rising-edge update.
  always @(negedge clk) begin
    if (preload_valid) begin
      u_regs.counter_reg[preload_index] = preload_value;
      if (preload_index == RRM_CNT_PRED_CLAMP) begin
        u_regs.u_rrm_regs_checker.pred_clamp_model_reg = preload_value;
      end
    end
  end

endmodule
