// APB4 register file with bank commit, counters and interrupts.
module rrm_regs #(
    parameter integer DIE_COUNT = 128,
    parameter integer CTX_COUNT = 256,
    parameter integer SOFT_EN = 1,
    parameter integer XOR_EN = 1
) (
    input wire clk,
    input wire rst_n,

    // APB4 SLAVE
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [15:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire        s_apb_pready,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pslverr,

    // CONFIGURATION
    output wire        cfg_auto_restore,
    output wire [ 5:0] cfg_step_budget,
    output wire [15:0] cfg_time_budget,
    output wire [15:0] cfg_op_timeout,
    output wire [15:0] cfg_dec_deadline,
    output wire [11:0] cfg_trust,
    output wire [15:0] cfg_erased_ones,
    output wire [15:0] cfg_pi_ones,
    output wire [ 7:0] cfg_host_burst,
    output wire [ 7:0] cfg_first_age,
    output wire [ 9:0] cfg_zone0,
    output wire [ 9:0] cfg_zone1,
    output wire [ 9:0] cfg_zone2,
    output wire [ 9:0] cfg_usec_div,
    output wire        active_bank,

    // TABLE WRITES
    output wire        tbl_wr_valid,
    output wire        tbl_wr_bank,
    output wire [15:0] tbl_wr_addr,
    output wire [31:0] tbl_wr_data,

    // DIE COMMANDS
    output wire       die_cmd_valid,
    output wire [6:0] die_cmd_die,
    output wire [1:0] die_cmd_op,

    // BANK ACCOUNTING
    input wire bind_valid,
    input wire bind_bank,
    input wire release_valid,
    input wire release_bank,

    // EVENTS AND INTERRUPT
    input  wire [15:0] cnt_event,
    input  wire        health_valid,
    output wire        irq
);

  `include "rrm_defs.vh"

  localparam integer CTX_TOTAL = CTX_COUNT + ((XOR_EN != 0) ? RRM_MEMBER_CTX : 0);
  localparam integer BOUND_W = $clog2(CTX_TOTAL + 1);
  localparam integer CNT_W = 32;
  localparam integer CNT_IDX_W = 4;
  localparam integer DIE_OP_LSB = 8;
  localparam integer AGE_LSB = 8;
  localparam integer BUILD_SOFT_BIT = 24;
  localparam integer BUILD_XOR_BIT = 25;
  localparam integer BANK_BUSY_BIT = 1;
  localparam [15:0] COUNTER_END = RRM_REG_COUNTER_BASE + 16'd4 * RRM_CNT_COUNT[15:0] - 16'd1;

  // RESET VALUES
  localparam [5:0] STEP_BUDGET_RESET = 6'd8;
  localparam [15:0] TIME_BUDGET_RESET = 16'd10000;
  localparam [15:0] OP_TIMEOUT_RESET = 16'd200;
  localparam [15:0] DEC_DEADLINE_RESET = 16'd100;
  localparam [11:0] TRUST_RESET = 12'd400;
  localparam [15:0] ERASED_ONES_RESET = 16'd36800;
  localparam [15:0] PI_ONES_RESET = 16'd64;
  localparam [7:0] HOST_BURST_RESET = 8'd8;
  localparam [7:0] FIRST_AGE_RESET = 8'd16;
  localparam [9:0] ZONE0_RESET = 10'd192;
  localparam [9:0] ZONE1_RESET = 10'd384;
  localparam [9:0] ZONE2_RESET = 10'd576;
  localparam [9:0] USEC_DIV_RESET = 10'd320;

  // SCALAR REGISTERS
  reg                       auto_restore_reg;
  reg  [    RRM_STEP_W-1:0] step_budget_reg;
  reg  [  RRM_BUDGET_W-1:0] time_budget_reg;
  reg  [  RRM_BUDGET_W-1:0] op_timeout_reg;
  reg  [  RRM_BUDGET_W-1:0] dec_deadline_reg;
  reg  [    RRM_CORR_W-1:0] trust_reg;
  reg  [    RRM_ONES_W-1:0] erased_ones_reg;
  reg  [    RRM_ONES_W-1:0] pi_ones_reg;
  reg  [               7:0] host_burst_reg;
  reg  [               7:0] first_age_reg;
  reg  [      RRM_WL_W-1:0] zone0_reg;
  reg  [      RRM_WL_W-1:0] zone1_reg;
  reg  [      RRM_WL_W-1:0] zone2_reg;
  reg  [               9:0] usec_div_reg;
  reg  [     RRM_IRQ_W-1:0] irq_status_reg;
  reg  [     RRM_IRQ_W-1:0] irq_enable_reg;

  // BANKS
  reg                       active_bank_reg;
  reg  [       BOUND_W-1:0] bound_count_reg   [              0:1];
  wire                      shadow_bank;
  wire                      shadow_busy;

  // OUTPUT PULSES
  reg                       tbl_wr_valid_reg;
  reg                       tbl_wr_bank_reg;
  reg  [RRM_APB_ADDR_W-1:0] tbl_wr_addr_reg;
  reg  [              31:0] tbl_wr_data_reg;
  reg                       die_cmd_valid_reg;
  reg  [     RRM_DIE_W-1:0] die_cmd_die_reg;
  reg  [               1:0] die_cmd_op_reg;

  // COUNTERS
  reg  [         CNT_W-1:0] counter_reg       [0:RRM_CNT_COUNT-1];

  // ACCESS DECODE
  wire                      access;
  wire                      wr_access;
  wire                      rd_access;
  wire                      aligned;
  wire                      scalar_hit;
  wire                      counter_hit;
  wire                      table_hit;
  wire                      read_only_hit;
  wire                      bank_refused;
  wire                      table_refused;
  wire                      die_cmd_refused;
  wire                      access_error;
  wire                      wr_ok;
  wire [     CNT_IDX_W-1:0] counter_index;
  reg  [              31:0] read_data;
  wire [     RRM_IRQ_W-1:0] irq_set;

  assign access = rst_n && s_apb_psel && s_apb_penable;
  assign wr_access = access && s_apb_pwrite;
  assign rd_access = access && !s_apb_pwrite;

  assign aligned = (s_apb_paddr[1:0] == 2'b00);
  assign scalar_hit = aligned && (s_apb_paddr <= RRM_REG_STATUS);
  assign counter_hit = aligned && (s_apb_paddr >= RRM_REG_COUNTER_BASE) &&
                       (s_apb_paddr <= COUNTER_END);
  assign table_hit = aligned && (s_apb_paddr >= RRM_REG_TABLE_BASE) &&
                     (s_apb_paddr <= RRM_REG_TABLE_END);
  assign counter_index = s_apb_paddr[CNT_IDX_W+1:2];

  assign read_only_hit = (s_apb_paddr == RRM_REG_ID) || (s_apb_paddr == RRM_REG_BUILD) ||
                         (s_apb_paddr == RRM_REG_STATUS);

  // BANK STATE
  // A bind to the shadow bank in this cycle counts as busy, so a job that
  // sampled the active bank just before a commit is never overwritten.
  assign shadow_bank = !active_bank_reg;
  assign shadow_busy = (bound_count_reg[shadow_bank] != {BOUND_W{1'b0}}) ||
                       (bind_valid && (bind_bank == shadow_bank));

  assign bank_refused = (s_apb_paddr == RRM_REG_BANK) && s_apb_pwdata[0] && shadow_busy;
  assign table_refused = table_hit && shadow_busy;
  assign die_cmd_refused = (s_apb_paddr == RRM_REG_DIE_CMD) &&
                           ((s_apb_pwdata[DIE_OP_LSB+1:DIE_OP_LSB] == 2'd0) ||
                            ({25'd0, s_apb_pwdata[RRM_DIE_W-1:0]} >= DIE_COUNT));

  // ERROR RESPONSE
  assign access_error = !(scalar_hit || counter_hit || table_hit) ||
                        (s_apb_pwrite && ((s_apb_pstrb != 4'hF) || read_only_hit ||
                                          bank_refused || table_refused || die_cmd_refused));

  assign wr_ok = wr_access && !access_error;

  // READ MUX
  always @(*) begin
    read_data = 32'd0;
    if (counter_hit) begin
      read_data = counter_reg[counter_index];
    end else begin
      case (s_apb_paddr)
        RRM_REG_ID: read_data = RRM_ID_VALUE;
        RRM_REG_BUILD: begin
          read_data[15:0] = DIE_COUNT[15:0];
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
        RRM_REG_OP_TIMEOUT: read_data[RRM_BUDGET_W-1:0] = op_timeout_reg;
        RRM_REG_DEC_DEADLINE: read_data[RRM_BUDGET_W-1:0] = dec_deadline_reg;
        RRM_REG_TRUST: read_data[RRM_CORR_W-1:0] = trust_reg;
        RRM_REG_ERASED_ONES: read_data[RRM_ONES_W-1:0] = erased_ones_reg;
        RRM_REG_PI_ONES: read_data[RRM_ONES_W-1:0] = pi_ones_reg;
        RRM_REG_SCHED: read_data[15:0] = {first_age_reg, host_burst_reg};
        RRM_REG_ZONE0: read_data[RRM_WL_W-1:0] = zone0_reg;
        RRM_REG_ZONE1: read_data[RRM_WL_W-1:0] = zone1_reg;
        RRM_REG_ZONE2: read_data[RRM_WL_W-1:0] = zone2_reg;
        RRM_REG_USEC_DIV: read_data[9:0] = usec_div_reg;
        RRM_REG_IRQ_STATUS: read_data[RRM_IRQ_W-1:0] = irq_status_reg;
        RRM_REG_IRQ_ENABLE: read_data[RRM_IRQ_W-1:0] = irq_enable_reg;
        default: read_data = 32'd0;
      endcase
    end
  end

  // SCALAR WRITES
  always @(posedge clk) begin
    if (!rst_n) begin
      auto_restore_reg <= 1'b0;
      step_budget_reg  <= STEP_BUDGET_RESET;
      time_budget_reg  <= TIME_BUDGET_RESET;
      op_timeout_reg   <= OP_TIMEOUT_RESET;
      dec_deadline_reg <= DEC_DEADLINE_RESET;
      trust_reg        <= TRUST_RESET;
      erased_ones_reg  <= ERASED_ONES_RESET;
      pi_ones_reg      <= PI_ONES_RESET;
      host_burst_reg   <= HOST_BURST_RESET;
      first_age_reg    <= FIRST_AGE_RESET;
      zone0_reg        <= ZONE0_RESET;
      zone1_reg        <= ZONE1_RESET;
      zone2_reg        <= ZONE2_RESET;
      usec_div_reg     <= USEC_DIV_RESET;
      irq_enable_reg   <= {RRM_IRQ_W{1'b0}};
    end else if (wr_ok) begin
      case (s_apb_paddr)
        RRM_REG_CTRL: auto_restore_reg <= s_apb_pwdata[0];
        RRM_REG_STEP_BUDGET: step_budget_reg <= s_apb_pwdata[RRM_STEP_W-1:0];
        RRM_REG_TIME_BUDGET: time_budget_reg <= s_apb_pwdata[RRM_BUDGET_W-1:0];
        RRM_REG_OP_TIMEOUT: op_timeout_reg <= s_apb_pwdata[RRM_BUDGET_W-1:0];
        RRM_REG_DEC_DEADLINE: dec_deadline_reg <= s_apb_pwdata[RRM_BUDGET_W-1:0];
        RRM_REG_TRUST: trust_reg <= s_apb_pwdata[RRM_CORR_W-1:0];
        RRM_REG_ERASED_ONES: erased_ones_reg <= s_apb_pwdata[RRM_ONES_W-1:0];
        RRM_REG_PI_ONES: pi_ones_reg <= s_apb_pwdata[RRM_ONES_W-1:0];
        RRM_REG_SCHED: begin
          host_burst_reg <= s_apb_pwdata[7:0];
          first_age_reg  <= s_apb_pwdata[AGE_LSB+7:AGE_LSB];
        end
        RRM_REG_ZONE0: zone0_reg <= s_apb_pwdata[RRM_WL_W-1:0];
        RRM_REG_ZONE1: zone1_reg <= s_apb_pwdata[RRM_WL_W-1:0];
        RRM_REG_ZONE2: zone2_reg <= s_apb_pwdata[RRM_WL_W-1:0];
        RRM_REG_USEC_DIV: usec_div_reg <= s_apb_pwdata[9:0];
        RRM_REG_IRQ_ENABLE: irq_enable_reg <= s_apb_pwdata[RRM_IRQ_W-1:0];
        default: ;
      endcase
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
  assign irq_set[RRM_IRQ_HEALTH] = health_valid;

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

  // EVENT COUNTERS
  genvar counter;
  generate
    for (counter = 0; counter < RRM_CNT_COUNT; counter = counter + 1) begin : g_counter
      wire clear;
      wire saturated;

      assign clear = wr_ok && counter_hit && (counter_index == counter);
      assign saturated = &counter_reg[counter];

      // A clearing write keeps an event of the same cycle.
      always @(posedge clk) begin
        if (!rst_n) begin
          counter_reg[counter] <= {CNT_W{1'b0}};
        end else if (clear) begin
          counter_reg[counter] <= {{(CNT_W - 1) {1'b0}}, cnt_event[counter]};
        end else if (cnt_event[counter] && !saturated) begin
          counter_reg[counter] <= counter_reg[counter] + 1'b1;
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
      die_cmd_die_reg <= s_apb_pwdata[RRM_DIE_W-1:0];
      die_cmd_op_reg  <= s_apb_pwdata[DIE_OP_LSB+1:DIE_OP_LSB];
    end
  end

  // OUTPUTS
  // PREADY follows the reset directly, so no transfer completes in reset and
  // the first access after reset sees no wait state.
  assign s_apb_pready = rst_n;
  assign s_apb_prdata = rd_access ? read_data : 32'd0;
  assign s_apb_pslverr = access && access_error;

  assign cfg_auto_restore = auto_restore_reg;
  assign cfg_step_budget = step_budget_reg;
  assign cfg_time_budget = time_budget_reg;
  assign cfg_op_timeout = op_timeout_reg;
  assign cfg_dec_deadline = dec_deadline_reg;
  assign cfg_trust = trust_reg;
  assign cfg_erased_ones = erased_ones_reg;
  assign cfg_pi_ones = pi_ones_reg;
  assign cfg_host_burst = host_burst_reg;
  assign cfg_first_age = first_age_reg;
  assign cfg_zone0 = zone0_reg;
  assign cfg_zone1 = zone1_reg;
  assign cfg_zone2 = zone2_reg;
  assign cfg_usec_div = usec_div_reg;
  assign active_bank = active_bank_reg;

  assign tbl_wr_valid = tbl_wr_valid_reg;
  assign tbl_wr_bank = tbl_wr_bank_reg;
  assign tbl_wr_addr = tbl_wr_addr_reg;
  assign tbl_wr_data = tbl_wr_data_reg;

  assign die_cmd_valid = die_cmd_valid_reg;
  assign die_cmd_die = die_cmd_die_reg;
  assign die_cmd_op = die_cmd_op_reg;

endmodule
