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
    output wire                             cfg_temp_enable,
    output wire [          `RRM_TEMP_W-1:0] cfg_temp_ref,
    output wire [`RRM_TEMP_W*DIE_COUNT-1:0] cfg_die_temp,
    output wire                             active_bank,
    output wire                             cfg_plane_independent,
    output wire [     `RRM_PLANE_GAP_W-1:0] cfg_plane_gap,

    // PLANE MODE REFUSAL
    input wire plane_busy_jobs,
    input wire plane_busy_sched,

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
    input  wire                      cnt_refine_axi_error,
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
  localparam integer BUILD_COUNT_W = 16;
  localparam integer BUILD_SOFT_BIT = 24;
  localparam integer BUILD_XOR_BIT = 25;
  localparam integer BANK_BUSY_BIT = 1;
  localparam integer EVENT_W = `RRM_HEALTH_EVENT_W;
  localparam integer EVENT_LEVEL_W = `RRM_EVENT_LEVEL_W;
  localparam integer EVENT_OVERFLOW_BIT = 16;
  localparam [`RRM_APB_STRB_W-1:0] FULL_STROBE = {`RRM_APB_STRB_W{1'b1}};
  localparam [RRM_DIE_W:0] DIE_LIMIT = DIE_COUNT[RRM_DIE_W:0];
  localparam [`RRM_APB_ADDR_W-1:0] COUNTER_END = RRM_REG_COUNTER_BASE +
      RRM_CNT_COUNT[`RRM_APB_ADDR_W-1:0] * 4 - 1;

  // STATUS REGISTERS
  reg [RRM_IRQ_W-1:0] irq_status_reg;
  reg [RRM_IRQ_W-1:0] irq_enable_reg;
  reg event_overflow_reg;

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
  wire die_temp_hit;
  wire bank_refused;
  wire table_refused;
  wire die_cmd_refused;
  wire plane_refused;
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
  wire [DATA_W-1:0] cfg_read_data;
  wire [DATA_W-1:0] temp_read_data;

  assign access = rst_n && s_apb_psel && s_apb_penable;
  assign wr_access = access && s_apb_pwrite;
  assign rd_access = access && !s_apb_pwrite;

  assign aligned = (s_apb_paddr[WORD_LSB-1:0] == {WORD_LSB{1'b0}});
  assign counter_hit = aligned && (s_apb_paddr >= RRM_REG_COUNTER_BASE) &&
                       (s_apb_paddr <= COUNTER_END);
  assign table_hit = aligned && (s_apb_paddr >= RRM_REG_TABLE_BASE) &&
                     (s_apb_paddr <= RRM_REG_TABLE_END);
  assign die_temp_hit = aligned && (s_apb_paddr >= RRM_REG_DIE_TEMP) &&
                        (s_apb_paddr <= RRM_REG_DIE_TEMP_END);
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
      RRM_REG_INTERP_CFG, RRM_REG_TEMP_CFG, RRM_REG_PLANE_CFG:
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

  // PLANE MODE GUARD
  // A read taken in the access cycle counts as a live job, so it refuses the write.
  assign plane_refused = (s_apb_paddr == RRM_REG_PLANE_CFG) &&
                         (plane_busy_jobs || plane_busy_sched);

  // ERROR RESPONSE
  assign access_error = !((aligned && register_hit) || counter_hit || die_temp_hit || table_hit) ||
                        (s_apb_pwrite && ((s_apb_pstrb != FULL_STROBE) || read_only_hit ||
                                          bank_refused || table_refused || die_cmd_refused ||
                                          plane_refused));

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
        RRM_REG_BANK: begin
          read_data[0] = active_bank_reg;
          read_data[BANK_BUSY_BIT] = shadow_busy;
        end
        RRM_REG_IRQ_STATUS: read_data[RRM_IRQ_W-1:0] = irq_status_reg;
        RRM_REG_IRQ_ENABLE: read_data[RRM_IRQ_W-1:0] = irq_enable_reg;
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
        default: read_data = cfg_read_data | temp_read_data;
      endcase
    end
  end

  // SETTINGS
  rrm_regs_cfg u_cfg (
      .clk                  (clk),
      .rst_n                (rst_n),
      .write                (wr_ok),
      .address              (s_apb_paddr),
      .write_data           (s_apb_pwdata),
      .read_data            (cfg_read_data),
      .usec_tick            (usec_tick),
      .usec_count           (usec_count),
      .cfg_auto_restore     (cfg_auto_restore),
      .cfg_step_budget      (cfg_step_budget),
      .cfg_time_budget      (cfg_time_budget),
      .cfg_op_timeout       (cfg_op_timeout),
      .cfg_dec_deadline     (cfg_dec_deadline),
      .cfg_drain_span       (cfg_drain_span),
      .cfg_trust            (cfg_trust),
      .cfg_erased_ones      (cfg_erased_ones),
      .cfg_pi_ones          (cfg_pi_ones),
      .cfg_host_burst       (cfg_host_burst),
      .cfg_first_age        (cfg_first_age),
      .cfg_zone0            (cfg_zone0),
      .cfg_zone1            (cfg_zone1),
      .cfg_zone2            (cfg_zone2),
      .cfg_wl_last          (cfg_wl_last),
      .cfg_interp_enable    (cfg_interp_enable),
      .cfg_interp_edge      (cfg_interp_edge),
      .cfg_interp_min_conf  (cfg_interp_min_conf),
      .cfg_usec_div         (cfg_usec_div),
      .cfg_soft_senses      (cfg_soft_senses),
      .cfg_refine           (cfg_refine),
      .cfg_refine_timeout   (cfg_refine_timeout),
      .cfg_valley_enable    (cfg_valley_enable),
      .cfg_valley_probes    (cfg_valley_probes),
      .cfg_valley_spacing   (cfg_valley_spacing),
      .cfg_valley_steer     (cfg_valley_steer),
      .cfg_valley_first_jump(cfg_valley_first_jump),
      .cfg_valley_max_jump  (cfg_valley_max_jump),
      .cfg_valley_sat       (cfg_valley_sat),
      .cfg_scratch          (cfg_scratch),
      .cfg_plane_independent(cfg_plane_independent),
      .cfg_plane_gap        (cfg_plane_gap)
  );

  // TEMPERATURES
  rrm_regs_temp #(
      .DIE_COUNT(DIE_COUNT)
  ) u_temp (
      .clk            (clk),
      .rst_n          (rst_n),
      .write          (wr_ok),
      .address        (s_apb_paddr),
      .write_data     (s_apb_pwdata),
      .read_data      (temp_read_data),
      .cfg_temp_enable(cfg_temp_enable),
      .cfg_temp_ref   (cfg_temp_ref),
      .cfg_die_temp   (cfg_die_temp)
  );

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
  assign irq_set[RRM_IRQ_AXI_ERROR] = cnt_event[RRM_CNT_AXI_ERROR] || cnt_refine_axi_error;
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

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_enable_reg <= {RRM_IRQ_W{1'b0}};
    end else if (wr_ok && (s_apb_paddr == RRM_REG_IRQ_ENABLE)) begin
      irq_enable_reg <= s_apb_pwdata[RRM_IRQ_W-1:0];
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
  // The prediction-clamp and AXI error counters take a second event, so they
  // can add two. XOR recovery and the refinement read-back both report AXI errors.
  genvar counter;
  generate
    for (counter = 0; counter < RRM_CNT_COUNT; counter = counter + 1) begin : g_counter
      wire clear;
      wire second;
      wire second_axi_error;
      wire [1:0] events;
      wire [CNT_W:0] sum;

      assign clear = wr_ok && counter_hit && (counter_index == counter);
      assign second = (counter == RRM_CNT_PRED_CLAMP) && cnt_pred_clamp_defaults;
      assign second_axi_error = (counter == RRM_CNT_AXI_ERROR) && cnt_refine_axi_error;
      assign events = {1'b0, cnt_event[counter]} + {1'b0, second || second_axi_error};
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

  // OUTPUTS
  // PREADY follows the reset directly, so no transfer completes in reset and
  // the first access after reset sees no wait state.
  assign s_apb_pready = rst_n;
  assign s_apb_prdata = rd_access ? read_data : {DATA_W{1'b0}};
  assign s_apb_pslverr = access && access_error;

  assign active_bank = active_bank_reg;

  assign tbl_wr_valid = tbl_wr_valid_reg;
  assign tbl_wr_bank = tbl_wr_bank_reg;
  assign tbl_wr_addr = tbl_wr_addr_reg;
  assign tbl_wr_data = tbl_wr_data_reg;

  assign die_cmd_valid = die_cmd_valid_reg;
  assign die_cmd_die = die_cmd_die_reg;
  assign die_cmd_op = die_cmd_op_reg;

endmodule
