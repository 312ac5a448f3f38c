// Read-write settings of the register file and the drain-span hold.
`include "rrm_widths.vh"

module rrm_regs_cfg (
    input wire clk,
    input wire rst_n,

    // REGISTER ACCESS
    input  wire                       write,
    input  wire [`RRM_APB_ADDR_W-1:0] address,
    input  wire [`RRM_APB_DATA_W-1:0] write_data,
    output reg  [`RRM_APB_DATA_W-1:0] read_data,

    // TIME
    input wire                        usec_tick,
    input wire [`RRM_USEC_PORT_W-1:0] usec_count,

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
    output wire                             cfg_plane_independent,
    output wire [     `RRM_PLANE_GAP_W-1:0] cfg_plane_gap
);

  `include "rrm_defs.vh"

  localparam integer DATA_W = `RRM_APB_DATA_W;
  localparam integer AGE_LSB = 8;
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
  localparam integer DEADLINE_W = `RRM_DEC_DEADLINE_W;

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
  localparam INDEPENDENT_RESET = RRM_PLANE_CFG_RESET[RRM_PLANE_INDEPENDENT_BIT];
  localparam [RRM_PLANE_GAP_W-1:0] GAP_RESET =
      RRM_PLANE_CFG_RESET[RRM_PLANE_GAP_LSB+:RRM_PLANE_GAP_W];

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
  reg independent_reg;
  reg [RRM_PLANE_GAP_W-1:0] gap_reg;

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

  wire [SENSES_W-1:0] senses_legal;
  wire [PROBES_W-1:0] probes_legal;
  wire [SPACING_W-1:0] spacing_legal;

  // READBACK
  always @(*) begin
    read_data = {DATA_W{1'b0}};
    case (address)
      RRM_REG_CTRL: read_data[0] = auto_restore_reg;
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
      RRM_REG_PLANE_CFG: begin
        read_data[RRM_PLANE_INDEPENDENT_BIT] = independent_reg;
        read_data[RRM_PLANE_GAP_LSB+:RRM_PLANE_GAP_W] = gap_reg;
      end
      default: read_data = {DATA_W{1'b0}};
    endcase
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
      independent_reg    <= INDEPENDENT_RESET;
      gap_reg            <= GAP_RESET;
    end else if (write) begin
      case (address)
        RRM_REG_CTRL:           auto_restore_reg <= write_data[0];
        RRM_REG_STEP_BUDGET:    step_budget_reg <= write_data[RRM_STEP_W-1:0];
        RRM_REG_TIME_BUDGET:    time_budget_reg <= write_data[RRM_BUDGET_W-1:0];
        RRM_REG_OP_TIMEOUT:     op_timeout_reg <= write_data[`RRM_OP_TIMEOUT_W-1:0];
        RRM_REG_DEC_DEADLINE:   dec_deadline_reg <= write_data[`RRM_DEC_DEADLINE_W-1:0];
        RRM_REG_TRUST:          trust_reg <= write_data[RRM_CORR_W-1:0];
        RRM_REG_ERASED_ONES:    erased_ones_reg <= write_data[RRM_ONES_W-1:0];
        RRM_REG_PI_ONES:        pi_ones_reg <= write_data[RRM_ONES_W-1:0];
        RRM_REG_SCHED: begin
          host_burst_reg <= write_data[`RRM_HOST_BURST_W-1:0];
          first_age_reg  <= write_data[AGE_LSB+:`RRM_FIRST_AGE_W];
        end
        RRM_REG_ZONE0:          zone0_reg <= write_data[`RRM_ZONE_REG_W-1:0];
        RRM_REG_ZONE1:          zone1_reg <= write_data[`RRM_ZONE_REG_W-1:0];
        RRM_REG_ZONE2:          zone2_reg <= write_data[`RRM_ZONE_REG_W-1:0];
        RRM_REG_USEC_DIV:       usec_div_reg <= write_data[`RRM_USEC_DIV_W-1:0];
        RRM_REG_SOFT_CFG: begin
          senses_reg         <= write_data[RRM_SOFT_SENSES_LSB+:SENSES_W];
          refine_reg         <= write_data[RRM_SOFT_REFINE_BIT];
          refine_timeout_reg <= write_data[RRM_SOFT_TIMEOUT_LSB+:REFINE_TIMEOUT_W];
        end
        RRM_REG_VALLEY_CFG: begin
          probes_reg        <= write_data[RRM_VALLEY_PROBES_LSB+:PROBES_W];
          spacing_reg       <= write_data[RRM_VALLEY_SPACING_LSB+:SPACING_W];
          valley_enable_reg <= write_data[RRM_VALLEY_ENABLE_BIT];
          steer_reg         <= write_data[RRM_VALLEY_STEER_LSB+:STEER_W];
          first_jump_reg    <= write_data[RRM_VALLEY_FIRST_JUMP_LSB+:JUMP_W];
          max_jump_reg      <= write_data[RRM_VALLEY_MAX_JUMP_LSB+:JUMP_W];
        end
        RRM_REG_VALLEY_SAT:     sat_reg <= write_data[SAT_W-1:0];
        RRM_REG_WL_LAST:        wl_last_reg <= write_data[`RRM_ZONE_REG_W-1:0];
        RRM_REG_INTERP_CFG: begin
          interp_enable_reg <= write_data[RRM_INTERP_ENABLE_BIT];
          interp_edge_reg   <= write_data[RRM_INTERP_EDGE_BIT];
          min_conf_reg      <= write_data[RRM_INTERP_MIN_CONF_LSB+:RRM_CONF_W];
        end
        RRM_REG_XOR_SCRATCH_LO: scratch_lo_reg <= write_data[DATA_W-1:SCRATCH_ALIGN];
        RRM_REG_XOR_SCRATCH_HI: scratch_hi_reg <= write_data[SCRATCH_HI_W-1:0];
        RRM_REG_PLANE_CFG: begin
          independent_reg <= write_data[RRM_PLANE_INDEPENDENT_BIT];
          gap_reg         <= write_data[RRM_PLANE_GAP_LSB+:RRM_PLANE_GAP_W];
        end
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
  assign deadline_write = write && (address == RRM_REG_DEC_DEADLINE);
  assign deadline_data = write_data[DEADLINE_W-1:0];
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

  // LEGAL CONFIGURATION VALUES
  // Out-of-range fields read back as written and are clamped on the way to the
  // units, so every consumer sees the same value.
  assign senses_legal = (senses_reg < SENSES_MIN) ? SENSES_MIN :
                        (senses_reg > SENSES_MAX) ? SENSES_MAX : senses_reg;
  assign probes_legal = (probes_reg < PROBES_MIN) ? PROBES_MIN :
                        (probes_reg > PROBES_MAX) ? PROBES_MAX : probes_reg;
  assign spacing_legal = (spacing_reg < SPACING_MIN) ? SPACING_MIN : spacing_reg;

  // OUTPUTS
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
  assign cfg_plane_independent = independent_reg;
  assign cfg_plane_gap = gap_reg;

endmodule
