// Read-recovery and read-retry manager top level.
`include "rrm_widths.vh"

module rrm_top #(
    parameter integer DIE_COUNT = 128,
    parameter integer CTX_COUNT = 256,
    parameter integer CACHE_SETS = 1024,
    parameter integer CW_BITS = 36864,
    parameter integer SOFT_EN = 1,
    parameter integer XOR_EN = 1
) (
    input wire clk,
    input wire rst_n,

    // READ AND ABORT REQUESTS
    input  wire                  s_req_tvalid,
    output wire                  s_req_tready,
    input  wire [`RRM_REQ_W-1:0] s_req_tdata,
    input  wire                  s_req_tlast,

    // COMPLETIONS
    output wire                  m_cpl_tvalid,
    input  wire                  m_cpl_tready,
    output wire [`RRM_CPL_W-1:0] m_cpl_tdata,

    // OP DESCRIPTORS
    output wire                   m_op_tvalid,
    input  wire                   m_op_tready,
    output wire [  `RRM_OP_W-1:0] m_op_tdata,
    output wire [`RRM_CHAN_W-1:0] m_op_tdest,
    output wire [ `RRM_OPU_W-1:0] m_op_tuser,
    output wire                   m_op_tlast,

    // OP STATUS
    input  wire                   s_opst_tvalid,
    output wire                   s_opst_tready,
    input  wire [`RRM_OPST_W-1:0] s_opst_tdata,

    // SOFT-SENSE DATA
    input  wire                         s_sense_tvalid,
    output wire                         s_sense_tready,
    input  wire [`RRM_SENSE_DATA_W-1:0] s_sense_tdata,
    input  wire [  `RRM_SNS_USER_W-1:0] s_sense_tuser,
    input  wire                         s_sense_tlast,

    // LLRS TO THE SOFT DECODER
    output wire                       m_llr_tvalid,
    input  wire                       m_llr_tready,
    output wire [`RRM_LLR_DATA_W-1:0] m_llr_tdata,
    output wire [`RRM_LLR_USER_W-1:0] m_llr_tuser,
    output wire                       m_llr_tlast,

    // DECODER RESULTS
    input  wire                  s_hdec_valid,
    output wire                  s_hdec_ready,
    input  wire [`RRM_DEC_W-1:0] s_hdec_data,
    input  wire                  s_sdec_valid,
    output wire                  s_sdec_ready,
    input  wire [`RRM_DEC_W-1:0] s_sdec_data,

    // ERASE NOTIFY
    input  wire                    s_erase_valid,
    output wire                    s_erase_ready,
    input  wire [`RRM_ERASE_W-1:0] s_erase_data,

    // BUFFER MEMORY
    output wire [   `RRM_AXI_ID_W-1:0] m_axi_awid,
    output wire [ `RRM_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [  `RRM_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [ `RRM_AXI_SIZE_W-1:0] m_axi_awsize,
    output wire [`RRM_AXI_BURST_W-1:0] m_axi_awburst,
    output wire                        m_axi_awvalid,
    input  wire                        m_axi_awready,
    output wire [ `RRM_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [ `RRM_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                        m_axi_wlast,
    output wire                        m_axi_wvalid,
    input  wire                        m_axi_wready,
    input  wire [   `RRM_AXI_ID_W-1:0] m_axi_bid,
    input  wire [ `RRM_AXI_RESP_W-1:0] m_axi_bresp,
    input  wire                        m_axi_bvalid,
    output wire                        m_axi_bready,
    output wire [   `RRM_AXI_ID_W-1:0] m_axi_arid,
    output wire [ `RRM_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [  `RRM_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [ `RRM_AXI_SIZE_W-1:0] m_axi_arsize,
    output wire [`RRM_AXI_BURST_W-1:0] m_axi_arburst,
    output wire                        m_axi_arvalid,
    input  wire                        m_axi_arready,
    input  wire [   `RRM_AXI_ID_W-1:0] m_axi_rid,
    input  wire [ `RRM_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [ `RRM_AXI_RESP_W-1:0] m_axi_rresp,
    input  wire                        m_axi_rlast,
    input  wire                        m_axi_rvalid,
    output wire                        m_axi_rready,

    // REGISTERS
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`RRM_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`RRM_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [`RRM_APB_STRB_W-1:0] s_apb_pstrb,
    input  wire [`RRM_APB_PROT_W-1:0] s_apb_pprot,
    output wire                       s_apb_pready,
    output wire [`RRM_APB_DATA_W-1:0] s_apb_prdata,
    output wire                       s_apb_pslverr,

    // TIME BASE AND INTERRUPT
    output wire [`RRM_USEC_PORT_W-1:0] usec_count,
    output wire                        irq
);

  `include "rrm_defs.vh"

  // TIME BASE
  wire                                  usec_tick;
  wire [                RRM_USEC_W-1:0] usec_now;

  // CONFIGURATION
  wire                                  cfg_auto_restore;
  wire [                RRM_STEP_W-1:0] cfg_step_budget;
  wire [              RRM_BUDGET_W-1:0] cfg_time_budget;
  wire [              RRM_BUDGET_W-1:0] cfg_op_timeout;
  wire [              RRM_BUDGET_W-1:0] cfg_dec_deadline;
  wire [              RRM_BUDGET_W-1:0] cfg_drain_span;
  wire [                RRM_CORR_W-1:0] cfg_trust;
  wire [                RRM_ONES_W-1:0] cfg_erased_ones;
  wire [                RRM_ONES_W-1:0] cfg_pi_ones;
  wire [         `RRM_HOST_BURST_W-1:0] cfg_host_burst;
  wire [          `RRM_FIRST_AGE_W-1:0] cfg_first_age;
  wire [           `RRM_ZONE_REG_W-1:0] cfg_zone0;
  wire [           `RRM_ZONE_REG_W-1:0] cfg_zone1;
  wire [           `RRM_ZONE_REG_W-1:0] cfg_zone2;
  wire [           `RRM_ZONE_REG_W-1:0] cfg_wl_last;
  wire                                  cfg_interp_enable;
  wire                                  cfg_interp_edge;
  wire [                RRM_CONF_W-1:0] cfg_interp_min_conf;
  wire                                  cfg_temp_enable;
  wire [                RRM_TEMP_W-1:0] cfg_temp_ref;
  wire [      DIE_COUNT*RRM_TEMP_W-1:0] cfg_die_temp;
  wire [           `RRM_USEC_DIV_W-1:0] cfg_usec_div;
  wire                                  active_bank;
  wire [      `RRM_VALLEY_PROBES_W-1:0] cfg_valley_probes;
  wire [     `RRM_VALLEY_SPACING_W-1:0] cfg_valley_spacing;
  wire [       `RRM_VALLEY_STEER_W-1:0] cfg_valley_steer;
  wire [        `RRM_VALLEY_JUMP_W-1:0] cfg_valley_first_jump;
  wire [        `RRM_VALLEY_JUMP_W-1:0] cfg_valley_max_jump;
  wire [         `RRM_VALLEY_SAT_W-1:0] cfg_valley_sat;
  wire                                  cfg_valley_enable;
  wire                                  cfg_plane_independent;
  wire [           RRM_PLANE_GAP_W-1:0] cfg_plane_gap;
  wire                                  plane_busy_jobs;
  wire                                  plane_busy_sched;
  // Settings read only by the soft path and XOR recovery, which a build may leave out.
  // verilator lint_off UNUSEDSIGNAL
  wire [        `RRM_SOFT_SENSES_W-1:0] cfg_soft_senses;
  wire                                  cfg_refine;
  wire [     `RRM_REFINE_TIMEOUT_W-1:0] cfg_refine_timeout;
  wire [                `RRM_BUF_W-1:0] cfg_scratch;
  // verilator lint_on UNUSEDSIGNAL

  // TABLE WRITES AND DIE COMMANDS
  wire                                  tbl_wr_valid;
  wire                                  tbl_wr_bank;
  wire [            RRM_APB_ADDR_W-1:0] tbl_wr_addr;
  wire [           `RRM_APB_DATA_W-1:0] tbl_wr_data;
  wire                                  die_cmd_valid;
  wire [                 RRM_DIE_W-1:0] die_cmd_die;
  wire [            `RRM_DIE_CMD_W-1:0] die_cmd_op;

  // BANK ACCOUNTING AND EVENT COUNTS
  wire                                  bind_valid;
  wire                                  bind_bank;
  wire                                  release_valid;
  wire                                  release_bank;
  wire [             RRM_CNT_COUNT-1:0] cnt_event;
  wire                                  cnt_pred_clamp_defaults;
  wire                                  cnt_requests;
  wire                                  cnt_completions;
  wire                                  cnt_dup_tag;
  wire                                  cnt_bad_req;
  wire                                  cnt_stale_status;
  wire                                  cnt_corrupt_status;
  wire                                  cnt_op_timeout;
  wire                                  cnt_op_error;
  wire                                  cnt_stale_decode;
  wire                                  cnt_untrusted;
  wire                                  cnt_parity;
  wire                                  cnt_clamp;
  wire                                  cnt_hit;
  wire                                  cnt_miss;
  wire                                  cnt_member_hit;
  wire                                  cnt_member_miss;
  wire                                  cnt_pred_clamp;
  wire                                  cnt_update_drop;
  wire                                  cnt_event_overflow;
  wire                                  cnt_refresh;
  wire                                  cnt_plane_ops;
  wire                                  cnt_plane_single;

  // EVENT QUEUE
  wire                                  event_valid;
  wire [       `RRM_HEALTH_EVENT_W-1:0] event_head;
  wire [        `RRM_EVENT_LEVEL_W-1:0] event_level;
  wire                                  event_push;
  wire                                  event_pop;
  wire                                  sense_error_valid;
  wire [                 RRM_CTX_W-1:0] sense_error_ctx;
  wire                                  bus_error_valid;
  wire [                 RRM_CTX_W-1:0] bus_error_ctx;

  // DESCRIPTOR BROADCAST
  wire                                  desc_wr_valid;
  wire [                 RRM_CTX_W-1:0] desc_wr_ctx;
  wire [                 RRM_DSC_W-1:0] desc_wr_data;

  // LOOKUP
  wire                                  cache_ready;
  wire                                  first_room;
  wire                                  lookup_valid;
  wire [                 RRM_CTX_W-1:0] lookup_ctx;
  wire [                 RRM_GEN_W-1:0] lookup_gen;
  wire [                 RRM_DIE_W-1:0] lookup_die;
  wire [               RRM_BLOCK_W-1:0] lookup_block;
  wire [                RRM_ZONE_W-1:0] lookup_zone;
  wire [                  RRM_PT_W-1:0] lookup_pt;
  wire                                  lookup_host;
  wire [              RRM_CW_COUNT-1:0] lookup_cwmask;
  wire                                  lookup_nbr_valid;
  wire                                  lookup_extrap;
  wire [                RRM_ZONE_W-1:0] lookup_nbr_zone;
  wire [            RRM_INTERP_T_W-1:0] lookup_weight;
  wire [                RRM_CONF_W-1:0] lookup_min_conf;
  wire                                  lookup_bank;
  wire [          RRM_TEMP_DELTA_W-1:0] lookup_temp_delta;
  wire                                  lookup_grp;
  wire [                 RRM_GRP_W-1:0] lookup_grp_slot;
  wire [           RRM_GRP_PLACE_W-1:0] lookup_grp_place;
  wire                                  result_valid;
  wire [                 RRM_CTX_W-1:0] result_ctx;
  wire [                 RRM_GEN_W-1:0] result_gen;
  wire [                 RRM_DIE_W-1:0] result_die;
  wire                                  result_host;
  wire [                  RRM_PT_W-1:0] result_pt;
  wire [              RRM_CW_COUNT-1:0] result_cwmask;
  wire                                  result_hit;
  wire [          RRM_HC_OFFSETS_W-1:0] result_offsets;
  wire [          RRM_TEMP_TERMS_W-1:0] result_temp;
  wire [                RRM_CONF_W-1:0] result_conf;
  wire [              RRM_BLKGEN_W-1:0] result_blkgen;
  wire                                  result_grp;
  wire [                 RRM_GRP_W-1:0] result_grp_slot;
  wire [           RRM_GRP_PLACE_W-1:0] result_grp_place;

  // MULTI-PLANE GROUPS
  wire                                  grp_close_valid;
  wire [                 RRM_GRP_W-1:0] grp_close_slot;
  wire                                  grp_free_valid;
  wire [                 RRM_GRP_W-1:0] grp_free_slot;
  wire                                  first_valid;
  wire [                 RRM_CTX_W-1:0] first_ctx;
  wire [             RRM_OFFSETS_W-1:0] first_offsets;

  // CACHE UPDATE
  wire                                  upd_valid;
  wire                                  upd_ready;
  wire [                 RRM_DIE_W-1:0] upd_die;
  wire [               RRM_BLOCK_W-1:0] upd_block;
  wire [                RRM_ZONE_W-1:0] upd_zone;
  wire [                  RRM_PT_W-1:0] upd_pt;
  wire [                RRM_LEVELS-1:0] upd_levels;
  wire [          RRM_HC_OFFSETS_W-1:0] upd_offsets;
  wire [              RRM_BLKGEN_W-1:0] upd_blkgen;
  wire                                  lookup_parity_valid;
  wire [             `RRM_HC_KEY_W-1:0] lookup_parity_key;
  wire [                 RRM_CTX_W-1:0] lookup_parity_ctx;
  wire                                  nbr_parity_valid;
  wire [             `RRM_HC_KEY_W-1:0] nbr_parity_key;
  wire [                 RRM_CTX_W-1:0] nbr_parity_ctx;
  wire                                  update_parity_valid;
  wire [             `RRM_HC_KEY_W-1:0] update_parity_key;

  // STEP ENQUEUE AND STEP EVENTS
  wire                                  step_valid;
  wire                                  step_ready;
  wire [                 RRM_CTX_W-1:0] step_ctx;
  wire [                 RRM_GEN_W-1:0] step_gen;
  wire [                RRM_STEP_W-1:0] step_num;
  wire [                 RRM_DIE_W-1:0] step_die;
  wire                                  step_host;
  wire [                  RRM_PT_W-1:0] step_pt;
  wire [             RRM_OFFSETS_W-1:0] step_offsets;
  wire [              RRM_CW_COUNT-1:0] step_mask;
  wire [              RRM_CW_COUNT-1:0] step_syn_mask;
  wire                                  step_soft;
  wire [               RRM_SENSE_W-1:0] step_senses;
  wire [   RRM_CW_COUNT*RRM_SLOT_W-1:0] step_slots;
  wire [RRM_CW_COUNT*RRM_SLOTGEN_W-1:0] step_slot_gens;
  wire                                  sev_valid;
  wire                                  sev_ready;
  wire [                 RRM_CTX_W-1:0] sev_ctx;
  wire [                 RRM_GEN_W-1:0] sev_gen;
  wire [                RRM_STEP_W-1:0] sev_step;
  wire [            RRM_STEP_RES_W-1:0] sev_result;
  wire                                  sev_issued;
  wire                                  sev_data_out;
  wire [           RRM_USEC_PORT_W-1:0] sev_deadline;
  wire                                  rm_valid;
  wire                                  rm_ready;
  wire [                 RRM_CTX_W-1:0] rm_ctx;
  wire [                 RRM_GEN_W-1:0] rm_gen;

  // OP REQUESTS
  wire                                  opq_valid;
  wire                                  opq_ready;
  wire [                 RRM_CTX_W-1:0] opq_ctx;
  wire [                 RRM_GEN_W-1:0] opq_gen;
  wire [                 RRM_SEQ_W-1:0] opq_seq;
  wire [             RRM_OP_TYPE_W-1:0] opq_type;
  wire [                 RRM_DIE_W-1:0] opq_die;
  wire [               RRM_PLANE_W-1:0] opq_plane;
  wire [                  RRM_PT_W-1:0] opq_pt;
  wire                                  opq_bank;
  wire [                RRM_STEP_W-1:0] opq_step;
  wire [             RRM_OFFSETS_W-1:0] opq_offsets;
  wire [              RRM_CW_COUNT-1:0] opq_mask;
  wire [              RRM_CW_COUNT-1:0] opq_syn_mask;
  wire                                  opq_soft;
  wire [                RRM_SLOT_W-1:0] opq_slot;
  wire [             RRM_SLOTGEN_W-1:0] opq_slot_gen;
  wire [               RRM_SENSE_W-1:0] opq_sense;
  wire [           RRM_USEC_PORT_W-1:0] opq_deadline;
  wire                                  op_sent_valid;
  wire [                 RRM_DIE_W-1:0] op_sent_die;
  wire [              `RRM_DRAIN_W-1:0] cmd_drain;

  // DECODE EVENTS
  wire                                  dev_valid;
  wire                                  dev_ready;
  wire [                 RRM_CTX_W-1:0] dev_ctx;
  wire [                 RRM_GEN_W-1:0] dev_gen;
  wire [                RRM_STEP_W-1:0] dev_step;
  wire [              RRM_CW_IDX_W-1:0] dev_cw;
  wire [               RRM_CLASS_W-1:0] dev_class;
  wire                                  dev_soft;
  wire [                RRM_CORR_W-1:0] dev_corr;
  wire [                RRM_SYND_W-1:0] dev_synd;
  wire [                RRM_ONES_W-1:0] dev_ones;
  wire                                  dev_synonly;
  wire                                  exp_valid;
  wire [                 RRM_CTX_W-1:0] exp_ctx;
  wire [                 RRM_GEN_W-1:0] exp_gen;
  wire [                RRM_STEP_W-1:0] exp_step;
  wire                                  exp_open;

  // TIMERS AND ABORTS
  wire                                  tev_valid;
  wire                                  tev_ready;
  wire [                 RRM_CTX_W-1:0] tev_ctx;
  wire [                 RRM_GEN_W-1:0] tev_gen;
  wire                                  tev_kind;
  wire [                RRM_STEP_W-1:0] tev_step;
  wire                                  arm_valid;
  wire [                 RRM_CTX_W-1:0] arm_ctx;
  wire [                RRM_STEP_W-1:0] arm_step;
  wire                                  arm_on;
  wire [           RRM_USEC_PORT_W-1:0] arm_deadline;
  wire                                  arm_drain;
  wire                                  abt_valid;
  wire                                  abt_ready;
  wire [                 RRM_CTX_W-1:0] abt_ctx;
  wire [                 RRM_GEN_W-1:0] abt_gen;

  // COMPLETIONS
  wire                                  cmp_valid;
  wire [                 RRM_CTX_W-1:0] cmp_ctx;
  wire [                 RRM_GEN_W-1:0] cmp_gen;
  wire [          RRM_CPL_STATUS_W-1:0] cmp_status;
  wire [              RRM_CW_COUNT-1:0] cmp_pass;
  wire [          RRM_CPL_METHOD_W-1:0] cmp_method;
  wire                                  cmp_hit;
  wire                                  cmp_clamp;
  wire                                  cmp_untrusted;
  wire [           RRM_CPL_READS_W-1:0] cmp_reads;
  wire [                RRM_STEP_W-1:0] cmp_step;
  wire                                  cmp_update;
  wire [                RRM_LEVELS-1:0] cmp_upd_levels;
  wire [          RRM_HC_OFFSETS_W-1:0] cmp_upd_offsets;
  wire [              RRM_BLKGEN_W-1:0] cmp_upd_blkgen;

  // VALLEY RECORDS
  wire                                  vrec_valid;
  wire [                 RRM_CTX_W-1:0] vrec_ctx;
  wire [                 RRM_GEN_W-1:0] vrec_gen;
  wire [                RRM_STEP_W-1:0] vrec_step;
  wire [              RRM_METRIC_W-1:0] vrec_metric;
  wire [             RRM_OFFSETS_W-1:0] vrec_offsets;
  wire [           RRM_VREC_KIND_W-1:0] vrec_kind;
  wire [                  RRM_PT_W-1:0] vrec_pt;
  wire                                  vrec_bank;
  wire                                  vrec_table;
  wire [           `RRM_FAILBITS_W-1:0] vrec_failbits;
  wire [          `RRM_DISPARITY_W-1:0] vrec_disparity;
  wire [           `RRM_CW_COUNT_W-1:0] vrec_codewords;

  // VALLEY PROPOSALS
  wire                                  vprop_valid;
  wire                                  vprop_ready;
  wire [                 RRM_CTX_W-1:0] vprop_ctx;
  wire [                 RRM_GEN_W-1:0] vprop_gen;
  wire [          RRM_VPROP_KIND_W-1:0] vprop_kind;
  wire [             RRM_OFFSETS_W-1:0] vprop_offsets;
  wire                                  vprop_clamp;
  wire                                  vprop_fallback;
  wire                                  cnt_valley;

  // SOFT REQUESTS AND EVENTS
  // verilator lint_off UNUSEDSIGNAL
  wire                                  sreq_valid;
  wire [           RRM_SREQ_KIND_W-1:0] sreq_kind;
  wire [                 RRM_CTX_W-1:0] sreq_ctx;
  wire [                 RRM_GEN_W-1:0] sreq_gen;
  wire [              RRM_CW_COUNT-1:0] sreq_mask;
  wire [              RRM_CW_COUNT-1:0] sreq_pass;
  wire [                  RRM_PT_W-1:0] sreq_pt;
  wire                                  sreq_bank;
  wire [                 RRM_BUF_W-1:0] sreq_buf;
  // verilator lint_on UNUSEDSIGNAL
  wire                                  sfev_valid;
  // verilator lint_off UNUSEDSIGNAL
  wire                                  sfev_ready;
  // verilator lint_on UNUSEDSIGNAL
  wire [                 RRM_CTX_W-1:0] sfev_ctx;
  wire [                 RRM_GEN_W-1:0] sfev_gen;
  wire [           RRM_SFEV_KIND_W-1:0] sfev_kind;
  wire [              `RRM_SLOTS_W-1:0] sfev_slots;
  wire [          `RRM_SLOT_GENS_W-1:0] sfev_slot_gens;
  wire [              RRM_CW_COUNT-1:0] sfev_failed;
  wire [           RRM_USEC_PORT_W-1:0] sfev_deadline;
  wire [               RRM_SENSE_W-1:0] sfev_senses;
  wire                                  cnt_stale_sense;
  wire                                  cnt_bad_sense;
  wire                                  cnt_refine_timeout;
  wire                                  cnt_refine_axi_error;
  wire                                  cnt_soft;

  // XOR REQUESTS AND EVENTS
  // verilator lint_off UNUSEDSIGNAL
  wire                                  xreq_valid;
  wire [           RRM_XREQ_KIND_W-1:0] xreq_kind;
  wire [                 RRM_CTX_W-1:0] xreq_ctx;
  wire [                 RRM_GEN_W-1:0] xreq_gen;
  wire [          RRM_CPL_STATUS_W-1:0] xreq_status;
  wire [                 RRM_DIE_W-1:0] xreq_die;
  wire [               RRM_PLANE_W-1:0] xreq_plane;
  wire [               RRM_BLOCK_W-1:0] xreq_block;
  wire [                  RRM_WL_W-1:0] xreq_wl;
  wire [                  RRM_PT_W-1:0] xreq_pt;
  wire [              RRM_CW_COUNT-1:0] xreq_mask;
  wire [                 RRM_BUF_W-1:0] xreq_buf;
  wire                                  xreq_bank;
  // verilator lint_on UNUSEDSIGNAL
  wire                                  xev_valid;
  // verilator lint_off UNUSEDSIGNAL
  wire                                  xev_ready;
  // verilator lint_on UNUSEDSIGNAL
  wire [                 RRM_CTX_W-1:0] xev_ctx;
  wire [                 RRM_GEN_W-1:0] xev_gen;
  wire [            RRM_XEV_KIND_W-1:0] xev_kind;
  wire [          RRM_CPL_STATUS_W-1:0] xev_status;
  wire [              RRM_CW_COUNT-1:0] xev_pass;
  wire                                  cnt_axi_error;
  wire                                  cnt_xor;

  // AXI CLIENT 0 (REFINEMENT READ-BACK)
  // verilator lint_off UNUSEDSIGNAL
  wire                                  axc0_arvalid;
  wire [            RRM_AXI_ADDR_W-1:0] axc0_araddr;
  wire [            `RRM_AXI_LEN_W-1:0] axc0_arlen;
  wire                                  axc0_rready;
  wire                                  axc0_arready;
  wire                                  axc0_rvalid;
  wire [            RRM_AXI_DATA_W-1:0] axc0_rdata;
  wire [           `RRM_AXI_RESP_W-1:0] axc0_rresp;
  wire                                  axc0_rlast;
  // verilator lint_on UNUSEDSIGNAL

  // XOR MEMBER PORTS
  wire                                  mreq_valid;
  wire [                 RRM_CTX_W-1:0] mreq_ctx;
  wire [                 RRM_REQ_W-1:0] mreq_data;
  wire [                RRM_USEC_W-1:0] mreq_deadline;
  wire                                  xcpl_ready;
  // verilator lint_off UNUSEDSIGNAL
  wire                                  mreq_ready;
  wire                                  xcpl_valid;
  wire [                 RRM_CTX_W-1:0] xcpl_ctx;
  wire [                 RRM_GEN_W-1:0] xcpl_gen;
  wire [          RRM_CPL_STATUS_W-1:0] xcpl_status;
  wire [              RRM_CW_COUNT-1:0] xcpl_pass;
  // verilator lint_on UNUSEDSIGNAL

  // AXI CLIENT 1 (XOR RECOVERY)
  // verilator lint_off UNUSEDSIGNAL
  wire                                  axc1_arvalid;
  wire                                  axc1_arready;
  wire [            RRM_AXI_ADDR_W-1:0] axc1_araddr;
  wire [            `RRM_AXI_LEN_W-1:0] axc1_arlen;
  wire                                  axc1_rvalid;
  wire                                  axc1_rready;
  wire [            RRM_AXI_DATA_W-1:0] axc1_rdata;
  wire [           `RRM_AXI_RESP_W-1:0] axc1_rresp;
  wire                                  axc1_rlast;
  wire                                  axc1_awvalid;
  wire                                  axc1_awready;
  wire [            RRM_AXI_ADDR_W-1:0] axc1_awaddr;
  wire [            `RRM_AXI_LEN_W-1:0] axc1_awlen;
  wire                                  axc1_wvalid;
  wire                                  axc1_wready;
  wire [            RRM_AXI_DATA_W-1:0] axc1_wdata;
  wire                                  axc1_wlast;
  wire                                  axc1_bvalid;
  wire                                  axc1_bready;
  wire [           `RRM_AXI_RESP_W-1:0] axc1_bresp;
  // verilator lint_on UNUSEDSIGNAL

  // COUNTER VECTOR
  assign cnt_event[RRM_CNT_REQUESTS]       = cnt_requests;
  assign cnt_event[RRM_CNT_COMPLETIONS]    = cnt_completions;
  assign cnt_event[RRM_CNT_DUP_TAG]        = cnt_dup_tag;
  assign cnt_event[RRM_CNT_BAD_REQ]        = cnt_bad_req;
  assign cnt_event[RRM_CNT_STALE_STATUS]   = cnt_stale_status;
  assign cnt_event[RRM_CNT_CORRUPT_STATUS] = cnt_corrupt_status;
  assign cnt_event[RRM_CNT_OP_TIMEOUT]     = cnt_op_timeout;
  assign cnt_event[RRM_CNT_OP_ERROR]       = cnt_op_error;
  assign cnt_event[RRM_CNT_STALE_DECODE]   = cnt_stale_decode;
  assign cnt_event[RRM_CNT_UNTRUSTED]      = cnt_untrusted;
  assign cnt_event[RRM_CNT_PARITY]         = cnt_parity;
  assign cnt_event[RRM_CNT_CLAMP]          = cnt_clamp;
  assign cnt_event[RRM_CNT_HIT]            = cnt_hit;
  assign cnt_event[RRM_CNT_MISS]           = cnt_miss;
  assign cnt_event[RRM_CNT_UPDATE_DROP]    = cnt_update_drop;
  assign cnt_event[RRM_CNT_STALE_SENSE]    = cnt_stale_sense;
  assign cnt_event[RRM_CNT_BAD_SENSE]      = cnt_bad_sense;
  assign cnt_event[RRM_CNT_REFINE_TIMEOUT] = cnt_refine_timeout;
  assign cnt_event[RRM_CNT_AXI_ERROR]      = cnt_axi_error;
  assign cnt_event[RRM_CNT_EVENT_OVERFLOW] = cnt_event_overflow;
  assign cnt_event[RRM_CNT_REFRESH]        = cnt_refresh;
  assign cnt_event[RRM_CNT_VALLEY]         = cnt_valley;
  assign cnt_event[RRM_CNT_SOFT]           = cnt_soft;
  assign cnt_event[RRM_CNT_XOR]            = cnt_xor;
  assign cnt_event[RRM_CNT_MEMBER_HIT]     = cnt_member_hit;
  assign cnt_event[RRM_CNT_MEMBER_MISS]    = cnt_member_miss;
  assign cnt_event[RRM_CNT_PRED_CLAMP]     = cnt_pred_clamp;
  assign cnt_event[RRM_CNT_PLANE_OPS]      = cnt_plane_ops;
  assign cnt_event[RRM_CNT_PLANE_SINGLE]   = cnt_plane_single;

  assign usec_count                        = usec_now[RRM_USEC_PORT_W-1:0];

  // REGISTERS AND TIME BASE
  rrm_timebase u_timebase (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_usec_div(cfg_usec_div),
      .usec_tick   (usec_tick),
      .usec_now    (usec_now)
  );

  rrm_regs #(
      .DIE_COUNT(DIE_COUNT),
      .CTX_COUNT(CTX_COUNT),
      .SOFT_EN  (SOFT_EN),
      .XOR_EN   (XOR_EN)
  ) u_regs (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_apb_psel             (s_apb_psel),
      .s_apb_penable          (s_apb_penable),
      .s_apb_pwrite           (s_apb_pwrite),
      .s_apb_paddr            (s_apb_paddr),
      .s_apb_pwdata           (s_apb_pwdata),
      .s_apb_pstrb            (s_apb_pstrb),
      .s_apb_pprot            (s_apb_pprot),
      .s_apb_pready           (s_apb_pready),
      .s_apb_prdata           (s_apb_prdata),
      .s_apb_pslverr          (s_apb_pslverr),
      .cfg_auto_restore       (cfg_auto_restore),
      .cfg_step_budget        (cfg_step_budget),
      .cfg_time_budget        (cfg_time_budget),
      .cfg_op_timeout         (cfg_op_timeout),
      .cfg_dec_deadline       (cfg_dec_deadline),
      .cfg_drain_span         (cfg_drain_span),
      .cfg_trust              (cfg_trust),
      .cfg_erased_ones        (cfg_erased_ones),
      .cfg_pi_ones            (cfg_pi_ones),
      .cfg_host_burst         (cfg_host_burst),
      .cfg_first_age          (cfg_first_age),
      .cfg_zone0              (cfg_zone0),
      .cfg_zone1              (cfg_zone1),
      .cfg_zone2              (cfg_zone2),
      .cfg_wl_last            (cfg_wl_last),
      .cfg_interp_enable      (cfg_interp_enable),
      .cfg_interp_edge        (cfg_interp_edge),
      .cfg_interp_min_conf    (cfg_interp_min_conf),
      .cfg_usec_div           (cfg_usec_div),
      .cfg_soft_senses        (cfg_soft_senses),
      .cfg_refine             (cfg_refine),
      .cfg_refine_timeout     (cfg_refine_timeout),
      .cfg_valley_enable      (cfg_valley_enable),
      .cfg_valley_probes      (cfg_valley_probes),
      .cfg_valley_spacing     (cfg_valley_spacing),
      .cfg_valley_steer       (cfg_valley_steer),
      .cfg_valley_first_jump  (cfg_valley_first_jump),
      .cfg_valley_max_jump    (cfg_valley_max_jump),
      .cfg_valley_sat         (cfg_valley_sat),
      .cfg_scratch            (cfg_scratch),
      .cfg_temp_enable        (cfg_temp_enable),
      .cfg_temp_ref           (cfg_temp_ref),
      .cfg_die_temp           (cfg_die_temp),
      .active_bank            (active_bank),
      .cfg_plane_independent  (cfg_plane_independent),
      .cfg_plane_gap          (cfg_plane_gap),
      .plane_busy_jobs        (plane_busy_jobs),
      .plane_busy_sched       (plane_busy_sched),
      .tbl_wr_valid           (tbl_wr_valid),
      .tbl_wr_bank            (tbl_wr_bank),
      .tbl_wr_addr            (tbl_wr_addr),
      .tbl_wr_data            (tbl_wr_data),
      .die_cmd_valid          (die_cmd_valid),
      .die_cmd_die            (die_cmd_die),
      .die_cmd_op             (die_cmd_op),
      .bind_valid             (bind_valid),
      .bind_bank              (bind_bank),
      .release_valid          (release_valid),
      .release_bank           (release_bank),
      .event_valid            (event_valid),
      .event_head             (event_head),
      .event_level            (event_level),
      .event_push             (event_push),
      .event_pop              (event_pop),
      .usec_tick              (usec_tick),
      .usec_count             (usec_count),
      .cnt_event              (cnt_event),
      .cnt_pred_clamp_defaults(cnt_pred_clamp_defaults),
      .cnt_refine_axi_error   (cnt_refine_axi_error),
      .irq                    (irq)
  );

  // HEALTH MONITOR
  rrm_health #(
      .CTX_COUNT(CTX_COUNT)
  ) u_health (
      .clk                (clk),
      .rst_n              (rst_n),
      .desc_wr_valid      (desc_wr_valid),
      .desc_wr_ctx        (desc_wr_ctx),
      .desc_wr_data       (desc_wr_data),
      .result_valid       (result_valid),
      .result_ctx         (result_ctx),
      .result_hit         (result_hit),
      .result_conf        (result_conf),
      .m_cpl_tvalid       (m_cpl_tvalid),
      .m_cpl_tready       (m_cpl_tready),
      .m_cpl_tdata        (m_cpl_tdata),
      .lookup_parity_valid(lookup_parity_valid),
      .lookup_parity_key  (lookup_parity_key),
      .lookup_parity_ctx  (lookup_parity_ctx),
      .nbr_parity_valid   (nbr_parity_valid),
      .nbr_parity_key     (nbr_parity_key),
      .nbr_parity_ctx     (nbr_parity_ctx),
      .update_parity_valid(update_parity_valid),
      .update_parity_key  (update_parity_key),
      .corrupt_valid      (cnt_corrupt_status),
      .sense_error_valid  (sense_error_valid),
      .sense_error_ctx    (sense_error_ctx),
      .bus_error_valid    (bus_error_valid),
      .bus_error_ctx      (bus_error_ctx),
      .tbl_wr_valid       (tbl_wr_valid),
      .tbl_wr_bank        (tbl_wr_bank),
      .tbl_wr_addr        (tbl_wr_addr),
      .tbl_wr_data        (tbl_wr_data),
      .event_valid        (event_valid),
      .event_head         (event_head),
      .event_level        (event_level),
      .event_push         (event_push),
      .event_pop          (event_pop),
      .cnt_event_overflow (cnt_event_overflow),
      .cnt_refresh        (cnt_refresh)
  );

  // JOB INTAKE, CONTEXTS AND COMPLETION
  rrm_jobs #(
      .DIE_COUNT(DIE_COUNT),
      .CTX_COUNT(CTX_COUNT),
      .XOR_EN   (XOR_EN)
  ) u_jobs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_req_tvalid         (s_req_tvalid),
      .s_req_tready         (s_req_tready),
      .s_req_tdata          (s_req_tdata),
      .s_req_tlast          (s_req_tlast),
      .m_cpl_tvalid         (m_cpl_tvalid),
      .m_cpl_tready         (m_cpl_tready),
      .m_cpl_tdata          (m_cpl_tdata),
      .cache_ready          (cache_ready),
      .first_room           (first_room),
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
      .release_valid        (release_valid),
      .release_bank         (release_bank),
      .tev_valid            (tev_valid),
      .tev_ready            (tev_ready),
      .tev_ctx              (tev_ctx),
      .tev_gen              (tev_gen),
      .tev_kind             (tev_kind),
      .tev_step             (tev_step),
      .arm_valid            (arm_valid),
      .arm_ctx              (arm_ctx),
      .arm_step             (arm_step),
      .arm_on               (arm_on),
      .arm_drain            (arm_drain),
      .arm_deadline         (arm_deadline),
      .abt_valid            (abt_valid),
      .abt_ready            (abt_ready),
      .abt_ctx              (abt_ctx),
      .abt_gen              (abt_gen),
      .cmp_valid            (cmp_valid),
      .cmp_ctx              (cmp_ctx),
      .cmp_gen              (cmp_gen),
      .cmp_status           (cmp_status),
      .cmp_pass             (cmp_pass),
      .cmp_method           (cmp_method),
      .cmp_hit              (cmp_hit),
      .cmp_clamp            (cmp_clamp),
      .cmp_untrusted        (cmp_untrusted),
      .cmp_reads            (cmp_reads),
      .cmp_step             (cmp_step),
      .cmp_update           (cmp_update),
      .cmp_upd_levels       (cmp_upd_levels),
      .cmp_upd_offsets      (cmp_upd_offsets),
      .cmp_upd_blkgen       (cmp_upd_blkgen),
      .upd_valid            (upd_valid),
      .upd_ready            (upd_ready),
      .upd_die              (upd_die),
      .upd_block            (upd_block),
      .upd_zone             (upd_zone),
      .upd_pt               (upd_pt),
      .upd_levels           (upd_levels),
      .upd_offsets          (upd_offsets),
      .upd_blkgen           (upd_blkgen),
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
      .cfg_drain_span       (cfg_drain_span),
      .cfg_plane_independent(cfg_plane_independent),
      .cfg_plane_gap        (cfg_plane_gap),
      .cnt_requests         (cnt_requests),
      .cnt_completions      (cnt_completions),
      .cnt_dup_tag          (cnt_dup_tag),
      .cnt_bad_req          (cnt_bad_req),
      .cnt_plane_single     (cnt_plane_single),
      .mreq_valid           (mreq_valid),
      .mreq_ready           (mreq_ready),
      .mreq_ctx             (mreq_ctx),
      .mreq_data            (mreq_data),
      .mreq_deadline        (mreq_deadline),
      .xcpl_valid           (xcpl_valid),
      .xcpl_ready           (xcpl_ready),
      .xcpl_ctx             (xcpl_ctx),
      .xcpl_gen             (xcpl_gen),
      .xcpl_status          (xcpl_status),
      .xcpl_pass            (xcpl_pass)
  );

  // HISTORY CACHE
  rrm_hcache #(
      .CACHE_SETS(CACHE_SETS),
      .CTX_COUNT (CTX_COUNT)
  ) u_hcache (
      .clk                (clk),
      .rst_n              (rst_n),
      .lookup_valid       (lookup_valid),
      .lookup_ctx         (lookup_ctx),
      .lookup_gen         (lookup_gen),
      .lookup_die         (lookup_die),
      .lookup_block       (lookup_block),
      .lookup_zone        (lookup_zone),
      .lookup_pt          (lookup_pt),
      .lookup_host        (lookup_host),
      .lookup_cwmask      (lookup_cwmask),
      .lookup_nbr_valid   (lookup_nbr_valid),
      .lookup_nbr_zone    (lookup_nbr_zone),
      .lookup_weight      (lookup_weight),
      .lookup_min_conf    (lookup_min_conf),
      .lookup_extrap      (lookup_extrap),
      .lookup_bank        (lookup_bank),
      .lookup_temp_delta  (lookup_temp_delta),
      .lookup_grp         (lookup_grp),
      .lookup_grp_slot    (lookup_grp_slot),
      .lookup_grp_place   (lookup_grp_place),
      .tbl_wr_valid       (tbl_wr_valid),
      .tbl_wr_bank        (tbl_wr_bank),
      .tbl_wr_addr        (tbl_wr_addr),
      .tbl_wr_data        (tbl_wr_data),
      .result_valid       (result_valid),
      .result_ctx         (result_ctx),
      .result_gen         (result_gen),
      .result_die         (result_die),
      .result_host        (result_host),
      .result_pt          (result_pt),
      .result_cwmask      (result_cwmask),
      .result_hit         (result_hit),
      .result_offsets     (result_offsets),
      .result_temp        (result_temp),
      .result_conf        (result_conf),
      .result_blkgen      (result_blkgen),
      .result_grp         (result_grp),
      .result_grp_slot    (result_grp_slot),
      .result_grp_place   (result_grp_place),
      .first_valid        (first_valid),
      .first_ctx          (first_ctx),
      .first_offsets      (first_offsets),
      .upd_valid          (upd_valid),
      .upd_ready          (upd_ready),
      .upd_die            (upd_die),
      .upd_block          (upd_block),
      .upd_zone           (upd_zone),
      .upd_pt             (upd_pt),
      .upd_levels         (upd_levels),
      .upd_offsets        (upd_offsets),
      .upd_blkgen         (upd_blkgen),
      .s_erase_valid      (s_erase_valid),
      .s_erase_ready      (s_erase_ready),
      .s_erase_data       (s_erase_data),
      .cache_ready        (cache_ready),
      .cnt_hit            (cnt_hit),
      .cnt_miss           (cnt_miss),
      .cnt_member_hit     (cnt_member_hit),
      .cnt_member_miss    (cnt_member_miss),
      .cnt_pred_clamp     (cnt_pred_clamp),
      .cnt_parity         (cnt_parity),
      .cnt_update_drop    (cnt_update_drop),
      .lookup_parity_valid(lookup_parity_valid),
      .lookup_parity_key  (lookup_parity_key),
      .lookup_parity_ctx  (lookup_parity_ctx),
      .nbr_parity_valid   (nbr_parity_valid),
      .nbr_parity_key     (nbr_parity_key),
      .nbr_parity_ctx     (nbr_parity_ctx),
      .update_parity_valid(update_parity_valid),
      .update_parity_key  (update_parity_key)
  );

  // DIE SCHEDULER AND OFFSET TRACKER
  rrm_die_sched #(
      .DIE_COUNT(DIE_COUNT),
      .CTX_COUNT(CTX_COUNT),
      .XOR_EN   (XOR_EN)
  ) u_sched (
      .clk                  (clk),
      .rst_n                (rst_n),
      .desc_wr_valid        (desc_wr_valid),
      .desc_wr_ctx          (desc_wr_ctx),
      .desc_wr_data         (desc_wr_data),
      .result_valid         (result_valid),
      .result_ctx           (result_ctx),
      .result_gen           (result_gen),
      .result_die           (result_die),
      .result_host          (result_host),
      .result_pt            (result_pt),
      .result_cwmask        (result_cwmask),
      .result_hit           (result_hit),
      .result_conf          (result_conf),
      .result_blkgen        (result_blkgen),
      .result_grp           (result_grp),
      .result_grp_slot      (result_grp_slot),
      .result_grp_place     (result_grp_place),
      .first_valid          (first_valid),
      .first_ctx            (first_ctx),
      .first_offsets        (first_offsets),
      .first_room           (first_room),
      .step_valid           (step_valid),
      .step_ready           (step_ready),
      .step_ctx             (step_ctx),
      .step_gen             (step_gen),
      .step_num             (step_num),
      .step_die             (step_die),
      .step_host            (step_host),
      .step_pt              (step_pt),
      .step_offsets         (step_offsets),
      .step_mask            (step_mask),
      .step_syn_mask        (step_syn_mask),
      .step_soft            (step_soft),
      .step_senses          (step_senses),
      .step_slots           (step_slots),
      .step_slot_gens       (step_slot_gens),
      .grp_close_valid      (grp_close_valid),
      .grp_close_slot       (grp_close_slot),
      .grp_free_valid       (grp_free_valid),
      .grp_free_slot        (grp_free_slot),
      .sev_valid            (sev_valid),
      .sev_ready            (sev_ready),
      .sev_ctx              (sev_ctx),
      .sev_gen              (sev_gen),
      .sev_step             (sev_step),
      .sev_result           (sev_result),
      .sev_issued           (sev_issued),
      .sev_data_out         (sev_data_out),
      .sev_deadline         (sev_deadline),
      .rm_valid             (rm_valid),
      .rm_ready             (rm_ready),
      .rm_ctx               (rm_ctx),
      .rm_gen               (rm_gen),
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
      .op_sent_valid        (op_sent_valid),
      .op_sent_die          (op_sent_die),
      .cmd_drain            (cmd_drain),
      .s_opst_tvalid        (s_opst_tvalid),
      .s_opst_tready        (s_opst_tready),
      .s_opst_tdata         (s_opst_tdata),
      .die_cmd_valid        (die_cmd_valid),
      .die_cmd_die          (die_cmd_die),
      .die_cmd_op           (die_cmd_op),
      .tbl_wr_valid         (tbl_wr_valid),
      .tbl_wr_bank          (tbl_wr_bank),
      .tbl_wr_addr          (tbl_wr_addr),
      .tbl_wr_data          (tbl_wr_data),
      .cfg_host_burst       (cfg_host_burst),
      .cfg_first_age        (cfg_first_age),
      .cfg_op_timeout       (cfg_op_timeout),
      .cfg_dec_deadline     (cfg_dec_deadline),
      .cfg_auto_restore     (cfg_auto_restore),
      .cfg_plane_independent(cfg_plane_independent),
      .active_bank          (active_bank),
      .usec_tick            (usec_tick),
      .usec_now             (usec_now),
      .cnt_stale_status     (cnt_stale_status),
      .cnt_corrupt_status   (cnt_corrupt_status),
      .cnt_op_timeout       (cnt_op_timeout),
      .cnt_op_error         (cnt_op_error),
      .cnt_plane_ops        (cnt_plane_ops),
      .plane_busy_sched     (plane_busy_sched)
  );

  // COMMAND BUILDER
  rrm_cmd_build #(
      .CTX_COUNT(CTX_COUNT),
      .XOR_EN   (XOR_EN),
      .CW_BITS  (CW_BITS)
  ) u_cmd_build (
      .clk          (clk),
      .rst_n        (rst_n),
      .opq_valid    (opq_valid),
      .opq_ready    (opq_ready),
      .opq_ctx      (opq_ctx),
      .opq_gen      (opq_gen),
      .opq_seq      (opq_seq),
      .opq_type     (opq_type),
      .opq_die      (opq_die),
      .opq_plane    (opq_plane),
      .opq_pt       (opq_pt),
      .opq_bank     (opq_bank),
      .opq_step     (opq_step),
      .opq_offsets  (opq_offsets),
      .opq_mask     (opq_mask),
      .opq_syn_mask (opq_syn_mask),
      .opq_soft     (opq_soft),
      .opq_slot     (opq_slot),
      .opq_slot_gen (opq_slot_gen),
      .opq_sense    (opq_sense),
      .opq_deadline (opq_deadline),
      .op_sent_valid(op_sent_valid),
      .op_sent_die  (op_sent_die),
      .cmd_drain    (cmd_drain),
      .m_op_tvalid  (m_op_tvalid),
      .m_op_tready  (m_op_tready),
      .m_op_tdata   (m_op_tdata),
      .m_op_tdest   (m_op_tdest),
      .m_op_tuser   (m_op_tuser),
      .m_op_tlast   (m_op_tlast),
      .desc_wr_valid(desc_wr_valid),
      .desc_wr_ctx  (desc_wr_ctx),
      .desc_wr_data (desc_wr_data),
      .tbl_wr_valid (tbl_wr_valid),
      .tbl_wr_bank  (tbl_wr_bank),
      .tbl_wr_addr  (tbl_wr_addr),
      .tbl_wr_data  (tbl_wr_data)
  );

  // DECODER ARBITER
  rrm_dec_arb #(
      .CTX_COUNT(CTX_COUNT),
      .XOR_EN   (XOR_EN),
      .SOFT_EN  (SOFT_EN)
  ) u_dec_arb (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_hdec_valid    (s_hdec_valid),
      .s_hdec_ready    (s_hdec_ready),
      .s_hdec_data     (s_hdec_data),
      .s_sdec_valid    (s_sdec_valid),
      .s_sdec_ready    (s_sdec_ready),
      .s_sdec_data     (s_sdec_data),
      .result_valid    (result_valid),
      .result_ctx      (result_ctx),
      .result_gen      (result_gen),
      .exp_valid       (exp_valid),
      .exp_ctx         (exp_ctx),
      .exp_gen         (exp_gen),
      .exp_step        (exp_step),
      .exp_open        (exp_open),
      .dev_valid       (dev_valid),
      .dev_ready       (dev_ready),
      .dev_ctx         (dev_ctx),
      .dev_gen         (dev_gen),
      .dev_step        (dev_step),
      .dev_cw          (dev_cw),
      .dev_class       (dev_class),
      .dev_soft        (dev_soft),
      .dev_corr        (dev_corr),
      .dev_synd        (dev_synd),
      .dev_ones        (dev_ones),
      .dev_synonly     (dev_synonly),
      .cfg_trust       (cfg_trust),
      .cfg_erased_ones (cfg_erased_ones),
      .cfg_pi_ones     (cfg_pi_ones),
      .cnt_stale_decode(cnt_stale_decode),
      .cnt_untrusted   (cnt_untrusted)
  );

  // RETRY POLICY ENGINE
  rrm_policy #(
      .CTX_COUNT(CTX_COUNT),
      .XOR_EN   (XOR_EN),
      .SOFT_EN  (SOFT_EN),
      .CW_BITS  (CW_BITS)
  ) u_policy (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .result_valid           (result_valid),
      .result_ctx             (result_ctx),
      .result_gen             (result_gen),
      .result_die             (result_die),
      .result_host            (result_host),
      .result_pt              (result_pt),
      .result_cwmask          (result_cwmask),
      .result_hit             (result_hit),
      .result_offsets         (result_offsets),
      .result_temp            (result_temp),
      .result_conf            (result_conf),
      .result_blkgen          (result_blkgen),
      .first_valid            (first_valid),
      .first_ctx              (first_ctx),
      .first_offsets          (first_offsets),
      .desc_wr_valid          (desc_wr_valid),
      .desc_wr_ctx            (desc_wr_ctx),
      .desc_wr_data           (desc_wr_data),
      .step_valid             (step_valid),
      .step_ready             (step_ready),
      .step_ctx               (step_ctx),
      .step_gen               (step_gen),
      .step_num               (step_num),
      .step_die               (step_die),
      .step_host              (step_host),
      .step_pt                (step_pt),
      .step_offsets           (step_offsets),
      .step_mask              (step_mask),
      .step_syn_mask          (step_syn_mask),
      .step_soft              (step_soft),
      .step_senses            (step_senses),
      .step_slots             (step_slots),
      .step_slot_gens         (step_slot_gens),
      .sev_valid              (sev_valid),
      .sev_ready              (sev_ready),
      .sev_ctx                (sev_ctx),
      .sev_gen                (sev_gen),
      .sev_step               (sev_step),
      .sev_result             (sev_result),
      .sev_issued             (sev_issued),
      .sev_data_out           (sev_data_out),
      .sev_deadline           (sev_deadline),
      .rm_valid               (rm_valid),
      .rm_ready               (rm_ready),
      .rm_ctx                 (rm_ctx),
      .rm_gen                 (rm_gen),
      .dev_valid              (dev_valid),
      .dev_ready              (dev_ready),
      .dev_ctx                (dev_ctx),
      .dev_gen                (dev_gen),
      .dev_step               (dev_step),
      .dev_cw                 (dev_cw),
      .dev_class              (dev_class),
      .dev_soft               (dev_soft),
      .dev_corr               (dev_corr),
      .dev_synd               (dev_synd),
      .dev_ones               (dev_ones),
      .dev_synonly            (dev_synonly),
      .exp_valid              (exp_valid),
      .exp_ctx                (exp_ctx),
      .exp_gen                (exp_gen),
      .exp_step               (exp_step),
      .exp_open               (exp_open),
      .tev_valid              (tev_valid),
      .tev_ready              (tev_ready),
      .tev_ctx                (tev_ctx),
      .tev_gen                (tev_gen),
      .tev_kind               (tev_kind),
      .tev_step               (tev_step),
      .arm_valid              (arm_valid),
      .arm_ctx                (arm_ctx),
      .arm_step               (arm_step),
      .arm_on                 (arm_on),
      .arm_deadline           (arm_deadline),
      .arm_drain              (arm_drain),
      .abt_valid              (abt_valid),
      .abt_ready              (abt_ready),
      .abt_ctx                (abt_ctx),
      .abt_gen                (abt_gen),
      .cmp_valid              (cmp_valid),
      .cmp_ctx                (cmp_ctx),
      .cmp_gen                (cmp_gen),
      .cmp_status             (cmp_status),
      .cmp_pass               (cmp_pass),
      .cmp_method             (cmp_method),
      .cmp_hit                (cmp_hit),
      .cmp_clamp              (cmp_clamp),
      .cmp_untrusted          (cmp_untrusted),
      .cmp_reads              (cmp_reads),
      .cmp_step               (cmp_step),
      .cmp_update             (cmp_update),
      .cmp_upd_levels         (cmp_upd_levels),
      .cmp_upd_offsets        (cmp_upd_offsets),
      .cmp_upd_blkgen         (cmp_upd_blkgen),
      .tbl_wr_valid           (tbl_wr_valid),
      .tbl_wr_bank            (tbl_wr_bank),
      .tbl_wr_addr            (tbl_wr_addr),
      .tbl_wr_data            (tbl_wr_data),
      .cfg_step_budget        (cfg_step_budget),
      .cfg_valley_enable      (cfg_valley_enable),
      .cfg_refine             (cfg_refine),
      .cnt_clamp              (cnt_clamp),
      .cnt_pred_clamp_defaults(cnt_pred_clamp_defaults),
      .cnt_soft               (cnt_soft),
      .vrec_valid             (vrec_valid),
      .vrec_kind              (vrec_kind),
      .vrec_ctx               (vrec_ctx),
      .vrec_gen               (vrec_gen),
      .vrec_step              (vrec_step),
      .vrec_pt                (vrec_pt),
      .vrec_bank              (vrec_bank),
      .vrec_table             (vrec_table),
      .vrec_metric            (vrec_metric),
      .vrec_failbits          (vrec_failbits),
      .vrec_disparity         (vrec_disparity),
      .vrec_codewords         (vrec_codewords),
      .vrec_offsets           (vrec_offsets),
      .vprop_valid            (vprop_valid),
      .vprop_ready            (vprop_ready),
      .vprop_ctx              (vprop_ctx),
      .vprop_gen              (vprop_gen),
      .vprop_kind             (vprop_kind),
      .vprop_offsets          (vprop_offsets),
      .vprop_clamp            (vprop_clamp),
      .vprop_fallback         (vprop_fallback),
      .sreq_valid             (sreq_valid),
      .sreq_kind              (sreq_kind),
      .sreq_ctx               (sreq_ctx),
      .sreq_gen               (sreq_gen),
      .sreq_mask              (sreq_mask),
      .sreq_pass              (sreq_pass),
      .sreq_pt                (sreq_pt),
      .sreq_bank              (sreq_bank),
      .sreq_buf               (sreq_buf),
      .sfev_valid             (sfev_valid),
      .sfev_ready             (sfev_ready),
      .sfev_ctx               (sfev_ctx),
      .sfev_gen               (sfev_gen),
      .sfev_kind              (sfev_kind),
      .sfev_slots             (sfev_slots),
      .sfev_slot_gens         (sfev_slot_gens),
      .sfev_failed            (sfev_failed),
      .sfev_deadline          (sfev_deadline),
      .sfev_senses            (sfev_senses),
      .xreq_valid             (xreq_valid),
      .xreq_kind              (xreq_kind),
      .xreq_ctx               (xreq_ctx),
      .xreq_gen               (xreq_gen),
      .xreq_status            (xreq_status),
      .xreq_die               (xreq_die),
      .xreq_plane             (xreq_plane),
      .xreq_block             (xreq_block),
      .xreq_wl                (xreq_wl),
      .xreq_pt                (xreq_pt),
      .xreq_mask              (xreq_mask),
      .xreq_buf               (xreq_buf),
      .xreq_bank              (xreq_bank),
      .xev_valid              (xev_valid),
      .xev_ready              (xev_ready),
      .xev_ctx                (xev_ctx),
      .xev_gen                (xev_gen),
      .xev_kind               (xev_kind),
      .xev_status             (xev_status),
      .xev_pass               (xev_pass)
  );

  // VALLEY TRACKER
  rrm_valley #(
      .CTX_COUNT(CTX_COUNT),
      .XOR_EN   (XOR_EN)
  ) u_valley (
      .clk                  (clk),
      .rst_n                (rst_n),
      .desc_wr_valid        (desc_wr_valid),
      .desc_wr_ctx          (desc_wr_ctx),
      .vrec_valid           (vrec_valid),
      .vrec_kind            (vrec_kind),
      .vrec_ctx             (vrec_ctx),
      .vrec_gen             (vrec_gen),
      .vrec_step            (vrec_step),
      .vrec_pt              (vrec_pt),
      .vrec_bank            (vrec_bank),
      .vrec_table           (vrec_table),
      .vrec_metric          (vrec_metric),
      .vrec_failbits        (vrec_failbits),
      .vrec_disparity       (vrec_disparity),
      .vrec_codewords       (vrec_codewords),
      .vrec_offsets         (vrec_offsets),
      .vprop_valid          (vprop_valid),
      .vprop_ready          (vprop_ready),
      .vprop_ctx            (vprop_ctx),
      .vprop_gen            (vprop_gen),
      .vprop_kind           (vprop_kind),
      .vprop_offsets        (vprop_offsets),
      .vprop_clamp          (vprop_clamp),
      .vprop_fallback       (vprop_fallback),
      .tbl_wr_valid         (tbl_wr_valid),
      .tbl_wr_bank          (tbl_wr_bank),
      .tbl_wr_addr          (tbl_wr_addr),
      .tbl_wr_data          (tbl_wr_data),
      .cfg_valley_probes    (cfg_valley_probes),
      .cfg_valley_spacing   (cfg_valley_spacing),
      .cfg_valley_steer     (cfg_valley_steer),
      .cfg_valley_first_jump(cfg_valley_first_jump),
      .cfg_valley_max_jump  (cfg_valley_max_jump),
      .cfg_valley_sat       (cfg_valley_sat),
      .cnt_valley           (cnt_valley)
  );

  // SOFT PATH
  generate
    if (SOFT_EN != 0) begin : g_soft
      rrm_soft #(
          .CTX_COUNT(CTX_COUNT),
          .XOR_EN   (XOR_EN),
          .CW_BITS  (CW_BITS)
      ) u_soft (
          .clk               (clk),
          .rst_n             (rst_n),
          .s_sense_tvalid    (s_sense_tvalid),
          .s_sense_tready    (s_sense_tready),
          .s_sense_tdata     (s_sense_tdata),
          .s_sense_tuser     (s_sense_tuser),
          .s_sense_tlast     (s_sense_tlast),
          .m_llr_tvalid      (m_llr_tvalid),
          .m_llr_tready      (m_llr_tready),
          .m_llr_tdata       (m_llr_tdata),
          .m_llr_tuser       (m_llr_tuser),
          .m_llr_tlast       (m_llr_tlast),
          .sreq_valid        (sreq_valid),
          .sreq_kind         (sreq_kind),
          .sreq_ctx          (sreq_ctx),
          .sreq_gen          (sreq_gen),
          .sreq_mask         (sreq_mask),
          .sreq_pass         (sreq_pass),
          .sreq_pt           (sreq_pt),
          .sreq_bank         (sreq_bank),
          .sreq_buf          (sreq_buf),
          .sfev_valid        (sfev_valid),
          .sfev_ready        (sfev_ready),
          .sfev_ctx          (sfev_ctx),
          .sfev_gen          (sfev_gen),
          .sfev_kind         (sfev_kind),
          .sfev_slots        (sfev_slots),
          .sfev_slot_gens    (sfev_slot_gens),
          .sfev_failed       (sfev_failed),
          .sfev_deadline     (sfev_deadline),
          .sfev_senses       (sfev_senses),
          .axc0_arvalid      (axc0_arvalid),
          .axc0_arready      (axc0_arready),
          .axc0_araddr       (axc0_araddr),
          .axc0_arlen        (axc0_arlen),
          .axc0_rvalid       (axc0_rvalid),
          .axc0_rready       (axc0_rready),
          .axc0_rdata        (axc0_rdata),
          .axc0_rresp        (axc0_rresp),
          .axc0_rlast        (axc0_rlast),
          .tbl_wr_valid      (tbl_wr_valid),
          .tbl_wr_bank       (tbl_wr_bank),
          .tbl_wr_addr       (tbl_wr_addr),
          .tbl_wr_data       (tbl_wr_data),
          .cfg_soft_senses   (cfg_soft_senses),
          .cfg_refine        (cfg_refine),
          .cfg_refine_timeout(cfg_refine_timeout),
          .cfg_dec_deadline  (cfg_dec_deadline),
          .usec_now          (usec_now),
          .usec_tick         (usec_tick),
          .cnt_stale_sense   (cnt_stale_sense),
          .cnt_bad_sense     (cnt_bad_sense),
          .cnt_refine_timeout(cnt_refine_timeout),
          .cnt_axi_error     (cnt_refine_axi_error),
          .sense_error_valid (sense_error_valid),
          .sense_error_ctx   (sense_error_ctx)
      );
    end else begin : g_no_soft
      assign s_sense_tready     = 1'b0;
      assign m_llr_tvalid       = 1'b0;
      assign m_llr_tdata        = {RRM_LLR_DATA_W{1'b0}};
      assign m_llr_tuser        = {RRM_LLR_USER_W{1'b0}};
      assign m_llr_tlast        = 1'b0;
      assign sfev_valid         = 1'b0;
      assign sfev_ctx           = {RRM_CTX_W{1'b0}};
      assign sfev_gen           = {RRM_GEN_W{1'b0}};
      assign sfev_kind          = {RRM_SFEV_KIND_W{1'b0}};
      assign sfev_slots         = {`RRM_SLOTS_W{1'b0}};
      assign sfev_slot_gens     = {`RRM_SLOT_GENS_W{1'b0}};
      assign sfev_failed        = {RRM_CW_COUNT{1'b0}};
      assign sfev_deadline      = {RRM_USEC_PORT_W{1'b0}};
      assign sfev_senses        = {RRM_SENSE_W{1'b0}};
      assign axc0_arvalid       = 1'b0;
      assign axc0_araddr        = {RRM_AXI_ADDR_W{1'b0}};
      assign axc0_arlen         = {`RRM_AXI_LEN_W{1'b0}};
      assign axc0_rready        = 1'b0;
      assign cnt_stale_sense    = 1'b0;
      assign cnt_bad_sense      = 1'b0;
      assign cnt_refine_timeout = 1'b0;
      assign cnt_refine_axi_error = 1'b0;
      assign sense_error_valid  = 1'b0;
      assign sense_error_ctx    = {RRM_CTX_W{1'b0}};
    end
  endgenerate

  // XOR RECOVERY
  generate
    if (XOR_EN != 0) begin : g_xor
      rrm_xor #(
          .CTX_COUNT(CTX_COUNT),
          .DIE_COUNT(DIE_COUNT),
          .CW_BITS  (CW_BITS)
      ) u_xor (
          .clk            (clk),
          .rst_n          (rst_n),
          .xreq_valid     (xreq_valid),
          .xreq_kind      (xreq_kind),
          .xreq_ctx       (xreq_ctx),
          .xreq_gen       (xreq_gen),
          .xreq_status    (xreq_status),
          .xreq_die       (xreq_die),
          .xreq_plane     (xreq_plane),
          .xreq_block     (xreq_block),
          .xreq_wl        (xreq_wl),
          .xreq_pt        (xreq_pt),
          .xreq_mask      (xreq_mask),
          .xreq_buf       (xreq_buf),
          .xreq_bank      (xreq_bank),
          .xev_valid      (xev_valid),
          .xev_ready      (xev_ready),
          .xev_ctx        (xev_ctx),
          .xev_gen        (xev_gen),
          .xev_kind       (xev_kind),
          .xev_status     (xev_status),
          .xev_pass       (xev_pass),
          .mreq_valid     (mreq_valid),
          .mreq_ready     (mreq_ready),
          .mreq_ctx       (mreq_ctx),
          .mreq_data      (mreq_data),
          .mreq_deadline  (mreq_deadline),
          .desc_wr_valid  (desc_wr_valid),
          .desc_wr_ctx    (desc_wr_ctx),
          .desc_wr_data   (desc_wr_data),
          .xcpl_valid     (xcpl_valid),
          .xcpl_ready     (xcpl_ready),
          .xcpl_ctx       (xcpl_ctx),
          .xcpl_gen       (xcpl_gen),
          .xcpl_status    (xcpl_status),
          .xcpl_pass      (xcpl_pass),
          .axc1_arvalid   (axc1_arvalid),
          .axc1_arready   (axc1_arready),
          .axc1_araddr    (axc1_araddr),
          .axc1_arlen     (axc1_arlen),
          .axc1_rvalid    (axc1_rvalid),
          .axc1_rready    (axc1_rready),
          .axc1_rdata     (axc1_rdata),
          .axc1_rresp     (axc1_rresp),
          .axc1_rlast     (axc1_rlast),
          .axc1_awvalid   (axc1_awvalid),
          .axc1_awready   (axc1_awready),
          .axc1_awaddr    (axc1_awaddr),
          .axc1_awlen     (axc1_awlen),
          .axc1_wvalid    (axc1_wvalid),
          .axc1_wready    (axc1_wready),
          .axc1_wdata     (axc1_wdata),
          .axc1_wlast     (axc1_wlast),
          .axc1_bvalid    (axc1_bvalid),
          .axc1_bready    (axc1_bready),
          .axc1_bresp     (axc1_bresp),
          .tbl_wr_valid   (tbl_wr_valid),
          .tbl_wr_bank    (tbl_wr_bank),
          .tbl_wr_addr    (tbl_wr_addr),
          .tbl_wr_data    (tbl_wr_data),
          .cfg_scratch    (cfg_scratch),
          .cnt_axi_error  (cnt_axi_error),
          .cnt_xor        (cnt_xor),
          .bus_error_valid(bus_error_valid),
          .bus_error_ctx  (bus_error_ctx)
      );
    end else begin : g_no_xor
      assign xev_valid       = 1'b0;
      assign xev_ctx         = {RRM_CTX_W{1'b0}};
      assign xev_gen         = {RRM_GEN_W{1'b0}};
      assign xev_kind        = {RRM_XEV_KIND_W{1'b0}};
      assign xev_status      = {RRM_CPL_STATUS_W{1'b0}};
      assign xev_pass        = {RRM_CW_COUNT{1'b0}};
      assign mreq_valid      = 1'b0;
      assign mreq_ctx        = {RRM_CTX_W{1'b0}};
      assign mreq_data       = {RRM_REQ_W{1'b0}};
      assign mreq_deadline   = {RRM_USEC_W{1'b0}};
      assign xcpl_ready      = 1'b1;
      assign axc1_arvalid    = 1'b0;
      assign axc1_araddr     = {RRM_AXI_ADDR_W{1'b0}};
      assign axc1_arlen      = {`RRM_AXI_LEN_W{1'b0}};
      assign axc1_rready     = 1'b0;
      assign axc1_awvalid    = 1'b0;
      assign axc1_awaddr     = {RRM_AXI_ADDR_W{1'b0}};
      assign axc1_awlen      = {`RRM_AXI_LEN_W{1'b0}};
      assign axc1_wvalid     = 1'b0;
      assign axc1_wdata      = {RRM_AXI_DATA_W{1'b0}};
      assign axc1_wlast      = 1'b0;
      assign axc1_bready     = 1'b0;
      assign cnt_axi_error   = 1'b0;
      assign cnt_xor         = 1'b0;
      assign bus_error_valid = 1'b0;
      assign bus_error_ctx   = {RRM_CTX_W{1'b0}};
    end
  endgenerate

  // AXI MASTER
  // The refinement read-back never writes, so client 0 has its write channels
  // tied off. With both clients left out the port is idle and not ready.
  generate
    if ((SOFT_EN != 0) || (XOR_EN != 0)) begin : g_axi
      // verilator lint_off UNUSEDSIGNAL
      wire                       axc0_awready;
      wire                       axc0_wready;
      wire                       axc0_bvalid;
      wire [`RRM_AXI_RESP_W-1:0] axc0_bresp;
      // verilator lint_on UNUSEDSIGNAL

      rrm_axi u_axi (
          .clk          (clk),
          .rst_n        (rst_n),
          .axc0_arvalid (axc0_arvalid),
          .axc0_arready (axc0_arready),
          .axc0_araddr  (axc0_araddr),
          .axc0_arlen   (axc0_arlen),
          .axc0_rvalid  (axc0_rvalid),
          .axc0_rready  (axc0_rready),
          .axc0_rdata   (axc0_rdata),
          .axc0_rresp   (axc0_rresp),
          .axc0_rlast   (axc0_rlast),
          .axc0_awvalid (1'b0),
          .axc0_awready (axc0_awready),
          .axc0_awaddr  ({RRM_AXI_ADDR_W{1'b0}}),
          .axc0_awlen   ({`RRM_AXI_LEN_W{1'b0}}),
          .axc0_wvalid  (1'b0),
          .axc0_wready  (axc0_wready),
          .axc0_wdata   ({RRM_AXI_DATA_W{1'b0}}),
          .axc0_wlast   (1'b0),
          .axc0_bvalid  (axc0_bvalid),
          .axc0_bready  (1'b1),
          .axc0_bresp   (axc0_bresp),
          .axc1_arvalid (axc1_arvalid),
          .axc1_arready (axc1_arready),
          .axc1_araddr  (axc1_araddr),
          .axc1_arlen   (axc1_arlen),
          .axc1_rvalid  (axc1_rvalid),
          .axc1_rready  (axc1_rready),
          .axc1_rdata   (axc1_rdata),
          .axc1_rresp   (axc1_rresp),
          .axc1_rlast   (axc1_rlast),
          .axc1_awvalid (axc1_awvalid),
          .axc1_awready (axc1_awready),
          .axc1_awaddr  (axc1_awaddr),
          .axc1_awlen   (axc1_awlen),
          .axc1_wvalid  (axc1_wvalid),
          .axc1_wready  (axc1_wready),
          .axc1_wdata   (axc1_wdata),
          .axc1_wlast   (axc1_wlast),
          .axc1_bvalid  (axc1_bvalid),
          .axc1_bready  (axc1_bready),
          .axc1_bresp   (axc1_bresp),
          .m_axi_awid   (m_axi_awid),
          .m_axi_awaddr (m_axi_awaddr),
          .m_axi_awlen  (m_axi_awlen),
          .m_axi_awsize (m_axi_awsize),
          .m_axi_awburst(m_axi_awburst),
          .m_axi_awvalid(m_axi_awvalid),
          .m_axi_awready(m_axi_awready),
          .m_axi_wdata  (m_axi_wdata),
          .m_axi_wstrb  (m_axi_wstrb),
          .m_axi_wlast  (m_axi_wlast),
          .m_axi_wvalid (m_axi_wvalid),
          .m_axi_wready (m_axi_wready),
          .m_axi_bid    (m_axi_bid),
          .m_axi_bresp  (m_axi_bresp),
          .m_axi_bvalid (m_axi_bvalid),
          .m_axi_bready (m_axi_bready),
          .m_axi_arid   (m_axi_arid),
          .m_axi_araddr (m_axi_araddr),
          .m_axi_arlen  (m_axi_arlen),
          .m_axi_arsize (m_axi_arsize),
          .m_axi_arburst(m_axi_arburst),
          .m_axi_arvalid(m_axi_arvalid),
          .m_axi_arready(m_axi_arready),
          .m_axi_rid    (m_axi_rid),
          .m_axi_rdata  (m_axi_rdata),
          .m_axi_rresp  (m_axi_rresp),
          .m_axi_rlast  (m_axi_rlast),
          .m_axi_rvalid (m_axi_rvalid),
          .m_axi_rready (m_axi_rready)
      );
    end else begin : g_no_axi
      assign axc0_arready  = 1'b0;
      assign axc0_rvalid   = 1'b0;
      assign axc0_rdata    = {RRM_AXI_DATA_W{1'b0}};
      assign axc0_rresp    = {`RRM_AXI_RESP_W{1'b0}};
      assign axc0_rlast    = 1'b0;
      assign axc1_arready  = 1'b0;
      assign axc1_rvalid   = 1'b0;
      assign axc1_rdata    = {RRM_AXI_DATA_W{1'b0}};
      assign axc1_rresp    = {`RRM_AXI_RESP_W{1'b0}};
      assign axc1_rlast    = 1'b0;
      assign axc1_awready  = 1'b0;
      assign axc1_wready   = 1'b0;
      assign axc1_bvalid   = 1'b0;
      assign axc1_bresp    = {`RRM_AXI_RESP_W{1'b0}};
      assign m_axi_awid    = {RRM_AXI_ID_W{1'b0}};
      assign m_axi_awaddr  = {RRM_AXI_ADDR_W{1'b0}};
      assign m_axi_awlen   = {`RRM_AXI_LEN_W{1'b0}};
      assign m_axi_awsize  = {`RRM_AXI_SIZE_W{1'b0}};
      assign m_axi_awburst = {`RRM_AXI_BURST_W{1'b0}};
      assign m_axi_awvalid = 1'b0;
      assign m_axi_wdata   = {RRM_AXI_DATA_W{1'b0}};
      assign m_axi_wstrb   = {`RRM_AXI_STRB_W{1'b0}};
      assign m_axi_wlast   = 1'b0;
      assign m_axi_wvalid  = 1'b0;
      assign m_axi_bready  = 1'b0;
      assign m_axi_arid    = {RRM_AXI_ID_W{1'b0}};
      assign m_axi_araddr  = {RRM_AXI_ADDR_W{1'b0}};
      assign m_axi_arlen   = {`RRM_AXI_LEN_W{1'b0}};
      assign m_axi_arsize  = {`RRM_AXI_SIZE_W{1'b0}};
      assign m_axi_arburst = {`RRM_AXI_BURST_W{1'b0}};
      assign m_axi_arvalid = 1'b0;
      assign m_axi_rready  = 1'b0;
    end
  endgenerate

endmodule
