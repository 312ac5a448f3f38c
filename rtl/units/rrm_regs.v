// APB4 register file with bank commit, counters, interrupts and the event queue window.
`include "rrm_widths.vh"

module rrm_regs #(
    parameter integer DIE_COUNT = 128,
    parameter integer CTX_COUNT = 256,
    parameter integer SOFT_EN = 1,
    parameter integer XOR_EN = 1
) (
    input wire clk,
    input wire rst_n,

    // APB4 SLAVE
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

    // CONFIGURATION
    output wire                             cfg_auto_restore,
    output wire [          `RRM_STEP_W-1:0] cfg_step_budget,
    output wire [        `RRM_BUDGET_W-1:0] cfg_time_budget,
    output wire [    `RRM_OP_TIMEOUT_W-1:0] cfg_op_timeout,
    output wire [  `RRM_DEC_DEADLINE_W-1:0] cfg_dec_deadline,
    output wire [  `RRM_DEC_DEADLINE_W-1:0] cfg_drain_span,
    output wire [          `RRM_CORR_W-1:0] cfg_trust,
    output wire [          `RRM_ONES_W-1:0] cfg_erased_ones,
    output wire [          `RRM_ONES_W-1:0] cfg_pi_ones,
    output wire [    `RRM_HOST_BURST_W-1:0] cfg_host_burst,
    output wire [     `RRM_FIRST_AGE_W-1:0] cfg_first_age,
    output wire [      `RRM_ZONE_REG_W-1:0] cfg_zone0,
    output wire [      `RRM_ZONE_REG_W-1:0] cfg_zone1,
    output wire [      `RRM_ZONE_REG_W-1:0] cfg_zone2,
    output wire [      `RRM_ZONE_REG_W-1:0] cfg_wl_last,
    output wire                             cfg_interp_enable,
    output wire                             cfg_interp_edge,
    output wire [          `RRM_CONF_W-1:0] cfg_interp_min_conf,
    output wire [      `RRM_USEC_DIV_W-1:0] cfg_usec_div,
    output wire [   `RRM_SOFT_SENSES_W-1:0] cfg_soft_senses,
    output wire                             cfg_refine,
    output wire [`RRM_REFINE_TIMEOUT_W-1:0] cfg_refine_timeout,
    output wire                             cfg_valley_enable,
    output wire [ `RRM_VALLEY_PROBES_W-1:0] cfg_valley_probes,
    output wire [`RRM_VALLEY_SPACING_W-1:0] cfg_valley_spacing,
    output wire [  `RRM_VALLEY_STEER_W-1:0] cfg_valley_steer,
    output wire [   `RRM_VALLEY_JUMP_W-1:0] cfg_valley_first_jump,
    output wire [   `RRM_VALLEY_JUMP_W-1:0] cfg_valley_max_jump,
    output wire [    `RRM_VALLEY_SAT_W-1:0] cfg_valley_sat,
    output wire [           `RRM_BUF_W-1:0] cfg_scratch,
    output wire                             active_bank,

    // TABLE WRITES
    output wire                       tbl_wr_valid,
    output wire                       tbl_wr_bank,
    output wire [`RRM_APB_ADDR_W-1:0] tbl_wr_addr,
    output wire [`RRM_APB_DATA_W-1:0] tbl_wr_data,

    // DIE COMMANDS
    output wire                      die_cmd_valid,
    output wire [    `RRM_DIE_W-1:0] die_cmd_die,
    output wire [`RRM_DIE_CMD_W-1:0] die_cmd_op,

    // BANK ACCOUNTING
    input wire bind_valid,
    input wire bind_bank,
    input wire release_valid,
    input wire release_bank,

    // EVENT QUEUE
    input  wire                           event_valid,
    input  wire [`RRM_HEALTH_EVENT_W-1:0] event_head,
    input  wire [ `RRM_EVENT_LEVEL_W-1:0] event_level,
    input  wire                           event_push,
    output wire                           event_pop,

    // TIME
    input wire                        usec_tick,
    input wire [`RRM_USEC_PORT_W-1:0] usec_count,

    // EVENTS AND INTERRUPT
    input  wire [`RRM_CNT_COUNT-1:0] cnt_event,
    input  wire                      cnt_pred_clamp_defaults,
    output wire                      irq
);

  `include "rrm_defs.vh"

  localparam integer CTX_TOTAL = CTX_COUNT + ((XOR_EN != 0) ? RRM_MEMBER_CTX : 0);
  localparam integer BOUND_W = $clog2(CTX_TOTAL + 1);
  localparam integer DATA_W = `RRM_APB_DATA_W;
  localparam integer CNT_W = `RRM_CNT_VALUE_W;
  localparam integer CNT_IDX_W = $clog2(RRM_CNT_COUNT);
  localparam integer WORD_LSB = 2;
  localparam integer DIE_CMD_W = `RRM_DIE_CMD_W;
  localparam integer DIE_OP_LSB = 8;
  localparam integer AGE_LSB = 8;
  localparam integer BUILD_COUNT_W = 16;
  localparam integer BUILD_SOFT_BIT = 24;
  localparam integer BUILD_XOR_BIT = 25;
  localparam integer BANK_BUSY_BIT = 1;
  localparam integer SENSES_W = `RRM_SOFT_SENSES_W;
  localparam integer REFINE_TIMEOUT_W = `RRM_REFINE_TIMEOUT_W;
  localparam integer PROBES_W = `RRM_VALLEY_PROBES_W;
  localparam integer SPACING_W = `RRM_VALLEY_SPACING_W;
  localparam integer STEER_W = `RRM_VALLEY_STEER_W;
  localparam integer JUMP_W = `RRM_VALLEY_JUMP_W;
  localparam integer SAT_W = `RRM_VALLEY_SAT_W;
  localparam integer SCRATCH_ALIGN = 5;
  localparam integer SCRATCH_LO_W = DATA_W - SCRATCH_ALIGN;
  localparam integer SCRATCH_HI_W = RRM_BUF_W - DATA_W;
  localparam integer EVENT_W = `RRM_HEALTH_EVENT_W;
  localparam integer EVENT_LEVEL_W = `RRM_EVENT_LEVEL_W;
  localparam integer EVENT_OVERFLOW_BIT = 16;
  localparam integer DEADLINE_W = `RRM_DEC_DEADLINE_W;
  localparam [`RRM_APB_STRB_W-1:0] FULL_STROBE = {`RRM_APB_STRB_W{1'b1}};
  localparam [RRM_DIE_W:0] DIE_LIMIT = DIE_COUNT[RRM_DIE_W:0];
  localparam [`RRM_APB_ADDR_W-1:0] COUNTER_END = RRM_REG_COUNTER_BASE +
      RRM_CNT_COUNT[`RRM_APB_ADDR_W-1:0] * 4 - 1;

  // RESET VALUES
  localparam [RRM_STEP_W-1:0] STEP_BUDGET_RESET = 8;
  localparam [RRM_BUDGET_W-1:0] TIME_BUDGET_RESET = 10000;
  localparam [`RRM_OP_TIMEOUT_W-1:0] OP_TIMEOUT_RESET = 200;
  localparam [`RRM_DEC_DEADLINE_W-1:0] DEC_DEADLINE_RESET = 100;
  localparam [RRM_CORR_W-1:0] TRUST_RESET = 400;
  localparam [RRM_ONES_W-1:0] ERASED_ONES_RESET = 36800;
  localparam [RRM_ONES_W-1:0] PI_ONES_RESET = 64;
  localparam [`RRM_HOST_BURST_W-1:0] HOST_BURST_RESET = 8;
  localparam [`RRM_FIRST_AGE_W-1:0] FIRST_AGE_RESET = 16;
  localparam [`RRM_ZONE_REG_W-1:0] ZONE0_RESET = 192;
  localparam [`RRM_ZONE_REG_W-1:0] ZONE1_RESET = 384;
  localparam [`RRM_ZONE_REG_W-1:0] ZONE2_RESET = 576;
  localparam [`RRM_USEC_DIV_W-1:0] USEC_DIV_RESET = 320;
  localparam [SENSES_W-1:0] SENSES_RESET = RRM_SOFT_CFG_RESET[RRM_SOFT_SENSES_LSB+:SENSES_W];
  localparam REFINE_RESET = RRM_SOFT_CFG_RESET[RRM_SOFT_REFINE_BIT];
  localparam [REFINE_TIMEOUT_W-1:0] REFINE_TIMEOUT_RESET =
      RRM_SOFT_CFG_RESET[RRM_SOFT_TIMEOUT_LSB+:REFINE_TIMEOUT_W];
  localparam [PROBES_W-1:0] PROBES_RESET = RRM_VALLEY_CFG_RESET[RRM_VALLEY_PROBES_LSB+:PROBES_W];
  localparam [SPACING_W-1:0] SPACING_RESET =
      RRM_VALLEY_CFG_RESET[RRM_VALLEY_SPACING_LSB+:SPACING_W];
  localparam VALLEY_ENABLE_RESET = RRM_VALLEY_CFG_RESET[RRM_VALLEY_ENABLE_BIT];
  localparam [STEER_W-1:0] STEER_RESET = RRM_VALLEY_CFG_RESET[RRM_VALLEY_STEER_LSB+:STEER_W];
  localparam [JUMP_W-1:0] FIRST_JUMP_RESET =
      RRM_VALLEY_CFG_RESET[RRM_VALLEY_FIRST_JUMP_LSB+:JUMP_W];
  localparam [JUMP_W-1:0] MAX_JUMP_RESET = RRM_VALLEY_CFG_RESET[RRM_VALLEY_MAX_JUMP_LSB+:JUMP_W];
  localparam [SAT_W-1:0] SAT_RESET = RRM_VALLEY_SAT_RESET[SAT_W-1:0];
  localparam [`RRM_ZONE_REG_W-1:0] WL_LAST_RESET = RRM_WL_LAST_RESET[`RRM_ZONE_REG_W-1:0];
  localparam INTERP_ENABLE_RESET = RRM_INTERP_CFG_RESET[RRM_INTERP_ENABLE_BIT];
  localparam INTERP_EDGE_RESET = RRM_INTERP_CFG_RESET[RRM_INTERP_EDGE_BIT];
  localparam [RRM_CONF_W-1:0] MIN_CONF_RESET =
      RRM_INTERP_CFG_RESET[RRM_INTERP_MIN_CONF_LSB+:RRM_CONF_W];

  // LEGAL RANGES
  localparam [SENSES_W-1:0] SENSES_MIN = 1;
  localparam [SENSES_W-1:0] SENSES_MAX = RRM_SENSE_MAX[SENSES_W-1:0];
  localparam [PROBES_W-1:0] PROBES_MIN = 3;
  localparam [PROBES_W-1:0] PROBES_MAX = 5;
  localparam [SPACING_W-1:0] SPACING_MIN = 1;

  // SCALAR REGISTERS
  reg auto_restore_reg;
  reg [RRM_STEP_W-1:0] step_budget_reg;
  reg [RRM_BUDGET_W-1:0] time_budget_reg;
  reg [`RRM_OP_TIMEOUT_W-1:0] op_timeout_reg;
  reg [`RRM_DEC_DEADLINE_W-1:0] dec_deadline_reg;
  reg [RRM_CORR_W-1:0] trust_reg;
  reg [RRM_ONES_W-1:0] erased_ones_reg;
  reg [RRM_ONES_W-1:0] pi_ones_reg;
  reg [`RRM_HOST_BURST_W-1:0] host_burst_reg;
  reg [`RRM_FIRST_AGE_W-1:0] first_age_reg;
  reg [`RRM_ZONE_REG_W-1:0] zone0_reg;
  reg [`RRM_ZONE_REG_W-1:0] zone1_reg;
  reg [`RRM_ZONE_REG_W-1:0] zone2_reg;
  reg [`RRM_ZONE_REG_W-1:0] wl_last_reg;
  reg interp_enable_reg;
  reg interp_edge_reg;
  reg [RRM_CONF_W-1:0] min_conf_reg;
  reg [`RRM_USEC_DIV_W-1:0] usec_div_reg;
  reg [SENSES_W-1:0] senses_reg;
  reg refine_reg;
  reg [REFINE_TIMEOUT_W-1:0] refine_timeout_reg;
  reg [PROBES_W-1:0] probes_reg;
  reg [SPACING_W-1:0] spacing_reg;
  reg [STEER_W-1:0] steer_reg;
  reg [JUMP_W-1:0] first_jump_reg;
  reg [JUMP_W-1:0] max_jump_reg;
  reg [SAT_W-1:0] sat_reg;
  reg valley_enable_reg;
  reg [SCRATCH_LO_W-1:0] scratch_lo_reg;
  reg [SCRATCH_HI_W-1:0] scratch_hi_reg;
  reg [RRM_IRQ_W-1:0] irq_status_reg;
  reg [RRM_IRQ_W-1:0] irq_enable_reg;
  reg event_overflow_reg;

  // DRAIN SPAN HOLD
  reg hold_reg;
  reg hold_last_seen_reg;  // usec_count was at the last held microsecond
  reg [DEADLINE_W-1:0] hold_span_reg;
  reg [RRM_USEC_PORT_W-1:0] hold_last_reg;
  wire deadline_write;
  wire [DEADLINE_W-1:0] deadline_data;
  wire deadline_lowered;
  wire hold_live;
  wire [DEADLINE_W-1:0] drain_span;

  // BANKS
  reg active_bank_reg;
  reg [BOUND_W-1:0] bound_count_reg[0:1];
  wire shadow_bank;
  wire shadow_busy;

  // OUTPUT PULSES
  reg tbl_wr_valid_reg;
  reg tbl_wr_bank_reg;
  reg [RRM_APB_ADDR_W-1:0] tbl_wr_addr_reg;
  reg [DATA_W-1:0] tbl_wr_data_reg;
  reg die_cmd_valid_reg;
  reg [RRM_DIE_W-1:0] die_cmd_die_reg;
  reg [DIE_CMD_W-1:0] die_cmd_op_reg;

  // COUNTERS
  reg [CNT_W-1:0] counter_reg[0:RRM_CNT_COUNT-1];

  // ACCESS DECODE
  wire access;
  wire wr_access;
  wire rd_access;
  wire aligned;
  reg register_hit;
  reg read_only_hit;
  wire counter_hit;
  wire table_hit;
  wire bank_refused;
  wire table_refused;
  wire die_cmd_refused;
  wire access_error;
  wire wr_ok;
  wire rd_ok;
  wire [CNT_IDX_W-1:0] counter_index;
  wire [RRM_DIE_W-1:0] wr_die;
  wire [DIE_CMD_W-1:0] wr_die_op;
  reg [DATA_W-1:0] read_data;
  wire [RRM_CNT_COUNT*CNT_W-1:0] counter_terms;
  reg [CNT_W-1:0] counter_read;
  wire [RRM_IRQ_W-1:0] irq_set;
  wire [SENSES_W-1:0] senses_legal;
  wire [PROBES_W-1:0] probes_legal;
  wire [SPACING_W-1:0] spacing_legal;

  assign access = rst_n && s_apb_psel && s_apb_penable;
  assign wr_access = access && s_apb_pwrite;
  assign rd_access = access && !s_apb_pwrite;

  assign aligned = (s_apb_paddr[WORD_LSB-1:0] == {WORD_LSB{1'b0}});
  assign counter_hit = aligned && (s_apb_paddr >= RRM_REG_COUNTER_BASE) &&
                       (s_apb_paddr <= COUNTER_END);
  assign table_hit = aligned && (s_apb_paddr >= RRM_REG_TABLE_BASE) &&
                     (s_apb_paddr <= RRM_REG_TABLE_END);
  assign counter_index = s_apb_paddr[CNT_IDX_W+WORD_LSB-1:WORD_LSB];

  // REGISTER MAP
  always @(*) begin
    register_hit  = 1'b1;
    read_only_hit = 1'b0;
    case (s_apb_paddr)
      RRM_REG_ID, RRM_REG_BUILD, RRM_REG_STATUS, RRM_REG_VERSION, RRM_REG_EVENT_LO,
      RRM_REG_EVENT_HI:
      read_only_hit = 1'b1;
      RRM_REG_CTRL, RRM_REG_BANK, RRM_REG_STEP_BUDGET, RRM_REG_TIME_BUDGET, RRM_REG_OP_TIMEOUT,
      RRM_REG_DEC_DEADLINE, RRM_REG_TRUST, RRM_REG_ERASED_ONES, RRM_REG_PI_ONES, RRM_REG_SCHED,
      RRM_REG_ZONE0, RRM_REG_ZONE1, RRM_REG_ZONE2, RRM_REG_USEC_DIV, RRM_REG_IRQ_STATUS,
      RRM_REG_IRQ_ENABLE, RRM_REG_DIE_CMD, RRM_REG_SOFT_CFG, RRM_REG_VALLEY_CFG, RRM_REG_VALLEY_SAT,
      RRM_REG_XOR_SCRATCH_LO, RRM_REG_XOR_SCRATCH_HI, RRM_REG_EVENT_STATUS, RRM_REG_WL_LAST,
      RRM_REG_INTERP_CFG:
      register_hit = 1'b1;
      default: register_hit = 1'b0;
    endcase
  end

  // BANK STATE
  // A bind to the shadow bank in this cycle counts as busy, so a job that
  // sampled the active bank just before a commit is never overwritten.
  assign shadow_bank = !active_bank_reg;
  assign shadow_busy = (bound_count_reg[shadow_bank] != {BOUND_W{1'b0}}) ||
                       (bind_valid && (bind_bank == shadow_bank));

  assign wr_die = s_apb_pwdata[RRM_DIE_W-1:0];
  assign wr_die_op = s_apb_pwdata[DIE_OP_LSB+:DIE_CMD_W];

  assign bank_refused = (s_apb_paddr == RRM_REG_BANK) && s_apb_pwdata[0] && shadow_busy;
  assign table_refused = table_hit && shadow_busy;
  assign die_cmd_refused = (s_apb_paddr == RRM_REG_DIE_CMD) &&
                           ((wr_die_op == {DIE_CMD_W{1'b0}}) || ({1'b0, wr_die} >= DIE_LIMIT));

  // ERROR RESPONSE
  assign access_error = !((aligned && register_hit) || counter_hit || table_hit) ||
                        (s_apb_pwrite && ((s_apb_pstrb != FULL_STROBE) || read_only_hit ||
                                          bank_refused || table_refused || die_cmd_refused));

  assign wr_ok = wr_access && !access_error;
  assign rd_ok = rd_access && !access_error;

  // READ MUX
  // The counter index has room for 32 counters, so the counter read is an
  // AND-OR over the counters that exist.
  integer term;
  always @(*) begin
    counter_read = {CNT_W{1'b0}};
    for (term = 0; term < RRM_CNT_COUNT; term = term + 1) begin
      counter_read = counter_read | counter_terms[term*CNT_W+:CNT_W];
    end
  end

  always @(*) begin
    read_data = {DATA_W{1'b0}};
    if (counter_hit) begin
      read_data = counter_read;
    end else begin
      case (s_apb_paddr)
        RRM_REG_ID: read_data = RRM_ID_VALUE;
        RRM_REG_VERSION: read_data = RRM_VERSION_VALUE;
        RRM_REG_BUILD: begin
          read_data[BUILD_COUNT_W-1:0] = DIE_COUNT[BUILD_COUNT_W-1:0];
          read_data[BUILD_SOFT_BIT] = (SOFT_EN != 0);
          read_data[BUILD_XOR_BIT] = (XOR_EN != 0);
        end
        RRM_REG_CTRL: read_data[0] = auto_restore_reg;
        RRM_REG_BANK: begin
          read_data[0] = active_bank_reg;
          read_data[BANK_BUSY_BIT] = shadow_busy;
        end
        RRM_REG_STEP_BUDGET: read_data[RRM_STEP_W-1:0] = step_budget_reg;
        RRM_REG_TIME_BUDGET: read_data[RRM_BUDGET_W-1:0] = time_budget_reg;
        RRM_REG_OP_TIMEOUT: read_data[`RRM_OP_TIMEOUT_W-1:0] = op_timeout_reg;
        RRM_REG_DEC_DEADLINE: read_data[`RRM_DEC_DEADLINE_W-1:0] = dec_deadline_reg;
        RRM_REG_TRUST: read_data[RRM_CORR_W-1:0] = trust_reg;
        RRM_REG_ERASED_ONES: read_data[RRM_ONES_W-1:0] = erased_ones_reg;
        RRM_REG_PI_ONES: read_data[RRM_ONES_W-1:0] = pi_ones_reg;
        RRM_REG_SCHED: begin
          read_data[`RRM_HOST_BURST_W-1:0] = host_burst_reg;
          read_data[AGE_LSB+:`RRM_FIRST_AGE_W] = first_age_reg;
        end
        RRM_REG_ZONE0: read_data[`RRM_ZONE_REG_W-1:0] = zone0_reg;
        RRM_REG_ZONE1: read_data[`RRM_ZONE_REG_W-1:0] = zone1_reg;
        RRM_REG_ZONE2: read_data[`RRM_ZONE_REG_W-1:0] = zone2_reg;
        RRM_REG_USEC_DIV: read_data[`RRM_USEC_DIV_W-1:0] = usec_div_reg;
        RRM_REG_IRQ_STATUS: read_data[RRM_IRQ_W-1:0] = irq_status_reg;
        RRM_REG_IRQ_ENABLE: read_data[RRM_IRQ_W-1:0] = irq_enable_reg;
        RRM_REG_SOFT_CFG: begin
          read_data[RRM_SOFT_SENSES_LSB+:SENSES_W] = senses_reg;
          read_data[RRM_SOFT_REFINE_BIT] = refine_reg;
          read_data[RRM_SOFT_TIMEOUT_LSB+:REFINE_TIMEOUT_W] = refine_timeout_reg;
        end
        RRM_REG_VALLEY_CFG: begin
          read_data[RRM_VALLEY_PROBES_LSB+:PROBES_W] = probes_reg;
          read_data[RRM_VALLEY_SPACING_LSB+:SPACING_W] = spacing_reg;
          read_data[RRM_VALLEY_ENABLE_BIT] = valley_enable_reg;
          read_data[RRM_VALLEY_STEER_LSB+:STEER_W] = steer_reg;
          read_data[RRM_VALLEY_FIRST_JUMP_LSB+:JUMP_W] = first_jump_reg;
          read_data[RRM_VALLEY_MAX_JUMP_LSB+:JUMP_W] = max_jump_reg;
        end
        RRM_REG_VALLEY_SAT: read_data[SAT_W-1:0] = sat_reg;
        RRM_REG_WL_LAST: read_data[`RRM_ZONE_REG_W-1:0] = wl_last_reg;
        RRM_REG_INTERP_CFG: begin
          read_data[RRM_INTERP_ENABLE_BIT] = interp_enable_reg;
          read_data[RRM_INTERP_EDGE_BIT] = interp_edge_reg;
          read_data[RRM_INTERP_MIN_CONF_LSB+:RRM_CONF_W] = min_conf_reg;
        end
        RRM_REG_XOR_SCRATCH_LO: read_data[DATA_W-1:SCRATCH_ALIGN] = scratch_lo_reg;
        RRM_REG_XOR_SCRATCH_HI: read_data[SCRATCH_HI_W-1:0] = scratch_hi_reg;
        RRM_REG_EVENT_STATUS: begin
          read_data[EVENT_LEVEL_W-1:0]  = event_level;
          read_data[EVENT_OVERFLOW_BIT] = event_overflow_reg;
        end
        RRM_REG_EVENT_LO: begin
          if (event_valid) begin
            read_data = event_head[DATA_W-1:0];
          end
        end
        RRM_REG_EVENT_HI: begin
          if (event_valid) begin
            read_data = event_head[EVENT_W-1:DATA_W];
          end
        end
        default: read_data = {DATA_W{1'b0}};
      endcase
    end
  end

  // SCALAR WRITES
  always @(posedge clk) begin
    if (!rst_n) begin
      auto_restore_reg   <= 1'b0;
      step_budget_reg    <= STEP_BUDGET_RESET;
      time_budget_reg    <= TIME_BUDGET_RESET;
      op_timeout_reg     <= OP_TIMEOUT_RESET;
      dec_deadline_reg   <= DEC_DEADLINE_RESET;
      trust_reg          <= TRUST_RESET;
      erased_ones_reg    <= ERASED_ONES_RESET;
      pi_ones_reg        <= PI_ONES_RESET;
      host_burst_reg     <= HOST_BURST_RESET;
      first_age_reg      <= FIRST_AGE_RESET;
      zone0_reg          <= ZONE0_RESET;
      zone1_reg          <= ZONE1_RESET;
      zone2_reg          <= ZONE2_RESET;
      usec_div_reg       <= USEC_DIV_RESET;
      senses_reg         <= SENSES_RESET;
      refine_reg         <= REFINE_RESET;
      refine_timeout_reg <= REFINE_TIMEOUT_RESET;
      probes_reg         <= PROBES_RESET;
      spacing_reg        <= SPACING_RESET;
      valley_enable_reg  <= VALLEY_ENABLE_RESET;
      steer_reg          <= STEER_RESET;
      first_jump_reg     <= FIRST_JUMP_RESET;
      max_jump_reg       <= MAX_JUMP_RESET;
      sat_reg            <= SAT_RESET;
      wl_last_reg        <= WL_LAST_RESET;
      interp_enable_reg  <= INTERP_ENABLE_RESET;
      interp_edge_reg    <= INTERP_EDGE_RESET;
      min_conf_reg       <= MIN_CONF_RESET;
      scratch_lo_reg     <= {SCRATCH_LO_W{1'b0}};
      scratch_hi_reg     <= {SCRATCH_HI_W{1'b0}};
      irq_enable_reg     <= {RRM_IRQ_W{1'b0}};
    end else if (wr_ok) begin
      case (s_apb_paddr)
        RRM_REG_CTRL:           auto_restore_reg <= s_apb_pwdata[0];
        RRM_REG_STEP_BUDGET:    step_budget_reg <= s_apb_pwdata[RRM_STEP_W-1:0];
        RRM_REG_TIME_BUDGET:    time_budget_reg <= s_apb_pwdata[RRM_BUDGET_W-1:0];
        RRM_REG_OP_TIMEOUT:     op_timeout_reg <= s_apb_pwdata[`RRM_OP_TIMEOUT_W-1:0];
        RRM_REG_DEC_DEADLINE:   dec_deadline_reg <= s_apb_pwdata[`RRM_DEC_DEADLINE_W-1:0];
        RRM_REG_TRUST:          trust_reg <= s_apb_pwdata[RRM_CORR_W-1:0];
        RRM_REG_ERASED_ONES:    erased_ones_reg <= s_apb_pwdata[RRM_ONES_W-1:0];
        RRM_REG_PI_ONES:        pi_ones_reg <= s_apb_pwdata[RRM_ONES_W-1:0];
        RRM_REG_SCHED: begin
          host_burst_reg <= s_apb_pwdata[`RRM_HOST_BURST_W-1:0];
          first_age_reg  <= s_apb_pwdata[AGE_LSB+:`RRM_FIRST_AGE_W];
        end
        RRM_REG_ZONE0:          zone0_reg <= s_apb_pwdata[`RRM_ZONE_REG_W-1:0];
        RRM_REG_ZONE1:          zone1_reg <= s_apb_pwdata[`RRM_ZONE_REG_W-1:0];
        RRM_REG_ZONE2:          zone2_reg <= s_apb_pwdata[`RRM_ZONE_REG_W-1:0];
        RRM_REG_USEC_DIV:       usec_div_reg <= s_apb_pwdata[`RRM_USEC_DIV_W-1:0];
        RRM_REG_IRQ_ENABLE:     irq_enable_reg <= s_apb_pwdata[RRM_IRQ_W-1:0];
        RRM_REG_SOFT_CFG: begin
          senses_reg         <= s_apb_pwdata[RRM_SOFT_SENSES_LSB+:SENSES_W];
          refine_reg         <= s_apb_pwdata[RRM_SOFT_REFINE_BIT];
          refine_timeout_reg <= s_apb_pwdata[RRM_SOFT_TIMEOUT_LSB+:REFINE_TIMEOUT_W];
        end
        RRM_REG_VALLEY_CFG: begin
          probes_reg        <= s_apb_pwdata[RRM_VALLEY_PROBES_LSB+:PROBES_W];
          spacing_reg       <= s_apb_pwdata[RRM_VALLEY_SPACING_LSB+:SPACING_W];
          valley_enable_reg <= s_apb_pwdata[RRM_VALLEY_ENABLE_BIT];
          steer_reg         <= s_apb_pwdata[RRM_VALLEY_STEER_LSB+:STEER_W];
          first_jump_reg    <= s_apb_pwdata[RRM_VALLEY_FIRST_JUMP_LSB+:JUMP_W];
          max_jump_reg      <= s_apb_pwdata[RRM_VALLEY_MAX_JUMP_LSB+:JUMP_W];
        end
        RRM_REG_VALLEY_SAT:     sat_reg <= s_apb_pwdata[SAT_W-1:0];
        RRM_REG_WL_LAST:        wl_last_reg <= s_apb_pwdata[`RRM_ZONE_REG_W-1:0];
        RRM_REG_INTERP_CFG: begin
          interp_enable_reg <= s_apb_pwdata[RRM_INTERP_ENABLE_BIT];
          interp_edge_reg   <= s_apb_pwdata[RRM_INTERP_EDGE_BIT];
          min_conf_reg      <= s_apb_pwdata[RRM_INTERP_MIN_CONF_LSB+:RRM_CONF_W];
        end
        RRM_REG_XOR_SCRATCH_LO: scratch_lo_reg <= s_apb_pwdata[DATA_W-1:SCRATCH_ALIGN];
        RRM_REG_XOR_SCRATCH_HI: scratch_hi_reg <= s_apb_pwdata[SCRATCH_HI_W-1:0];
        default:                ;
      endcase
    end
  end

  // DRAIN SPAN
  // A write that lowers DEC_DEADLINE holds the span at its old value until
  // usec_count steps onto the write's microsecond plus that value plus 1. The
  // last held microsecond is matched a cycle ahead, so the tick alone ends the
  // hold, and a held span of 0xFFFF, whose end is the write's own microsecond,
  // still runs its full length.
  assign deadline_write = wr_ok && (s_apb_paddr == RRM_REG_DEC_DEADLINE);
  assign deadline_data = s_apb_pwdata[DEADLINE_W-1:0];
  assign deadline_lowered = deadline_write && (deadline_data < dec_deadline_reg);
  assign hold_live = hold_reg && !(usec_tick && hold_last_seen_reg);
  assign drain_span = hold_live ? hold_span_reg : dec_deadline_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_reg           <= 1'b0;
      hold_last_seen_reg <= 1'b0;
      hold_span_reg      <= DEC_DEADLINE_RESET;
      hold_last_reg      <= {RRM_USEC_PORT_W{1'b0}};
    end else begin
      hold_reg           <= hold_live || deadline_lowered;
      hold_last_seen_reg <= !deadline_lowered && (usec_count == hold_last_reg);
      if (deadline_lowered) begin
        hold_span_reg <= drain_span;
        hold_last_reg <= usec_count + drain_span;
      end else if (deadline_write && (deadline_data > hold_span_reg)) begin
        hold_span_reg <= deadline_data;
      end
    end
  end

  // INTERRUPT STATUS
  assign irq_set[RRM_IRQ_DUP_TAG] = cnt_event[RRM_CNT_DUP_TAG];
  assign irq_set[RRM_IRQ_OP_TIMEOUT] = cnt_event[RRM_CNT_OP_TIMEOUT];
  assign irq_set[RRM_IRQ_CORRUPT_STATUS] = cnt_event[RRM_CNT_CORRUPT_STATUS];
  assign irq_set[RRM_IRQ_PARITY] = cnt_event[RRM_CNT_PARITY];
  assign irq_set[RRM_IRQ_OP_ERROR] = cnt_event[RRM_CNT_OP_ERROR];
  assign irq_set[RRM_IRQ_UNTRUSTED] = cnt_event[RRM_CNT_UNTRUSTED];
  assign irq_set[RRM_IRQ_BAD_REQ] = cnt_event[RRM_CNT_BAD_REQ];
  assign irq_set[RRM_IRQ_HEALTH] = event_push;
  assign irq_set[RRM_IRQ_EVENT_OVERFLOW] = cnt_event[RRM_CNT_EVENT_OVERFLOW];
  assign irq_set[RRM_IRQ_SENSE_ERROR] = cnt_event[RRM_CNT_BAD_SENSE];
  assign irq_set[RRM_IRQ_AXI_ERROR] = cnt_event[RRM_CNT_AXI_ERROR];
  assign irq_set[RRM_IRQ_REFINE_TIMEOUT] = cnt_event[RRM_CNT_REFINE_TIMEOUT];

  // A new event wins over a clear in the same cycle, so no event is lost.
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {RRM_IRQ_W{1'b0}};
    end else if (wr_ok && (s_apb_paddr == RRM_REG_IRQ_STATUS)) begin
      irq_status_reg <= (irq_status_reg & ~s_apb_pwdata[RRM_IRQ_W-1:0]) | irq_set;
    end else begin
      irq_status_reg <= irq_status_reg | irq_set;
    end
  end

  assign irq = |(irq_status_reg & irq_enable_reg);

  // EVENT QUEUE STATUS
  always @(posedge clk) begin
    if (!rst_n) begin
      event_overflow_reg <= 1'b0;
    end else if (cnt_event[RRM_CNT_EVENT_OVERFLOW]) begin
      event_overflow_reg <= 1'b1;
    end else if (wr_ok && (s_apb_paddr == RRM_REG_EVENT_STATUS) &&
                 s_apb_pwdata[EVENT_OVERFLOW_BIT]) begin
      event_overflow_reg <= 1'b0;
    end
  end

  assign event_pop = rd_ok && (s_apb_paddr == RRM_REG_EVENT_HI) && event_valid;

  // EVENT COUNTERS
  // The prediction-clamp counter alone takes a second event, so it can add two.
  genvar counter;
  generate
    for (counter = 0; counter < RRM_CNT_COUNT; counter = counter + 1) begin : g_counter
      wire clear;
      wire second;
      wire [1:0] events;
      wire [CNT_W:0] sum;

      assign clear = wr_ok && counter_hit && (counter_index == counter);
      assign second = (counter == RRM_CNT_PRED_CLAMP) && cnt_pred_clamp_defaults;
      assign events = {1'b0, cnt_event[counter]} + {1'b0, second};
      assign sum = {1'b0, counter_reg[counter]} + {{(CNT_W - 1) {1'b0}}, events};
      assign counter_terms[counter*CNT_W+:CNT_W] =
          (counter_index == counter) ? counter_reg[counter] : {CNT_W{1'b0}};

      // A clearing write keeps the events of the same cycle.
      always @(posedge clk) begin
        if (!rst_n) begin
          counter_reg[counter] <= {CNT_W{1'b0}};
        end else if (clear) begin
          counter_reg[counter] <= {{(CNT_W - 2) {1'b0}}, events};
        end else if (events != 2'd0) begin
          counter_reg[counter] <= sum[CNT_W] ? {CNT_W{1'b1}} : sum[CNT_W-1:0];
        end
      end
    end
  endgenerate

  // BANK COMMIT AND ACCOUNTING
  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire bound;
      wire released;

      assign bound = bind_valid && (bind_bank == bank);
      assign released = release_valid && (release_bank == bank);

      always @(posedge clk) begin
        if (!rst_n) begin
          bound_count_reg[bank] <= {BOUND_W{1'b0}};
        end else if (bound && !released) begin
          bound_count_reg[bank] <= bound_count_reg[bank] + 1'b1;
        end else if (released && !bound) begin
          bound_count_reg[bank] <= bound_count_reg[bank] - 1'b1;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      active_bank_reg <= 1'b0;
    end else if (wr_ok && (s_apb_paddr == RRM_REG_BANK) && s_apb_pwdata[0]) begin
      active_bank_reg <= shadow_bank;
    end
  end

  // TABLE AND DIE COMMAND BROADCAST
  always @(posedge clk) begin
    if (!rst_n) begin
      tbl_wr_valid_reg  <= 1'b0;
      die_cmd_valid_reg <= 1'b0;
    end else begin
      tbl_wr_valid_reg  <= wr_ok && table_hit;
      die_cmd_valid_reg <= wr_ok && (s_apb_paddr == RRM_REG_DIE_CMD);
    end
  end

  always @(posedge clk) begin
    if (wr_ok && table_hit) begin
      tbl_wr_bank_reg <= shadow_bank;
      tbl_wr_addr_reg <= s_apb_paddr;
      tbl_wr_data_reg <= s_apb_pwdata;
    end
    if (wr_ok && (s_apb_paddr == RRM_REG_DIE_CMD)) begin
      die_cmd_die_reg <= wr_die;
      die_cmd_op_reg  <= wr_die_op;
    end
  end

  // LEGAL CONFIGURATION VALUES
  // Out-of-range fields read back as written and are clamped on the way to the
  // units, so every consumer sees the same value.
  assign senses_legal = (senses_reg < SENSES_MIN) ? SENSES_MIN :
                        (senses_reg > SENSES_MAX) ? SENSES_MAX : senses_reg;
  assign probes_legal = (probes_reg < PROBES_MIN) ? PROBES_MIN :
                        (probes_reg > PROBES_MAX) ? PROBES_MAX : probes_reg;
  assign spacing_legal = (spacing_reg < SPACING_MIN) ? SPACING_MIN : spacing_reg;

  // OUTPUTS
  // PREADY follows the reset directly, so no transfer completes in reset and
  // the first access after reset sees no wait state.
  assign s_apb_pready = rst_n;
  assign s_apb_prdata = rd_access ? read_data : {DATA_W{1'b0}};
  assign s_apb_pslverr = access && access_error;

  assign cfg_auto_restore = auto_restore_reg;
  assign cfg_step_budget = step_budget_reg;
  assign cfg_time_budget = time_budget_reg;
  assign cfg_op_timeout = op_timeout_reg;
  assign cfg_dec_deadline = dec_deadline_reg;
  assign cfg_drain_span = drain_span;
  assign cfg_trust = trust_reg;
  assign cfg_erased_ones = erased_ones_reg;
  assign cfg_pi_ones = pi_ones_reg;
  assign cfg_host_burst = host_burst_reg;
  assign cfg_first_age = first_age_reg;
  assign cfg_zone0 = zone0_reg;
  assign cfg_zone1 = zone1_reg;
  assign cfg_zone2 = zone2_reg;
  assign cfg_wl_last = wl_last_reg;
  assign cfg_interp_enable = interp_enable_reg;
  assign cfg_interp_edge = interp_edge_reg;
  assign cfg_interp_min_conf = min_conf_reg;
  assign cfg_usec_div = usec_div_reg;
  assign cfg_soft_senses = senses_legal;
  assign cfg_refine = refine_reg;
  assign cfg_refine_timeout = refine_timeout_reg;
  assign cfg_valley_enable = valley_enable_reg;
  assign cfg_valley_probes = probes_legal;
  assign cfg_valley_spacing = spacing_legal;
  assign cfg_valley_steer = steer_reg;
  assign cfg_valley_first_jump = (first_jump_reg == {JUMP_W{1'b0}}) ? {{(JUMP_W - 1) {1'b0}}, 1'b1} :
      first_jump_reg;
  assign cfg_valley_max_jump = (max_jump_reg == {JUMP_W{1'b0}}) ? {{(JUMP_W - 1) {1'b0}}, 1'b1} :
      max_jump_reg;
  assign cfg_valley_sat = sat_reg;
  assign cfg_scratch = {scratch_hi_reg, scratch_lo_reg, {SCRATCH_ALIGN{1'b0}}};
  assign active_bank = active_bank_reg;

  assign tbl_wr_valid = tbl_wr_valid_reg;
  assign tbl_wr_bank = tbl_wr_bank_reg;
  assign tbl_wr_addr = tbl_wr_addr_reg;
  assign tbl_wr_data = tbl_wr_data_reg;

  assign die_cmd_valid = die_cmd_valid_reg;
  assign die_cmd_die = die_cmd_die_reg;
  assign die_cmd_op = die_cmd_op_reg;

endmodule
