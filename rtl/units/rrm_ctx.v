// Context table: live bits, generations, and the deadline and decode-timeout sweep.
`include "rrm_widths.vh"

module rrm_ctx #(
    parameter integer CTX_TOTAL = 272
) (
    input wire clk,
    input wire rst_n,

    // ALLOCATION AND FREE
    input wire                   alloc_valid,
    input wire [ `RRM_CTX_W-1:0] alloc_ctx,
    input wire [ `RRM_GEN_W-1:0] alloc_gen,
    input wire [`RRM_USEC_W-1:0] alloc_deadline,
    input wire                   free_valid,
    input wire [ `RRM_CTX_W-1:0] free_ctx,

    // CONTEXT STATE
    output wire [CTX_TOTAL-1:0] live_vector,
    output wire [`RRM_GEN_W*CTX_TOTAL-1:0] gen_vector,

    // DECODE TIMER ARM
    input wire                        arm_valid,
    input wire [      `RRM_CTX_W-1:0] arm_ctx,
    input wire [     `RRM_STEP_W-1:0] arm_step,
    input wire                        arm_on,
    input wire                        arm_drain,
    input wire [`RRM_USEC_PORT_W-1:0] arm_deadline,

    // TIMER EVENTS
    output wire                   tev_valid,
    input  wire                   tev_ready,
    output wire [ `RRM_CTX_W-1:0] tev_ctx,
    output wire [ `RRM_GEN_W-1:0] tev_gen,
    output wire                   tev_kind,
    output wire [`RRM_STEP_W-1:0] tev_step,

    // TIME AND DRAIN SPAN
    input wire [        `RRM_USEC_W-1:0] usec_now,
    input wire [`RRM_DEC_DEADLINE_W-1:0] cfg_drain_span
);

  `include "rrm_defs.vh"

  localparam integer EXPIRY_W = RRM_USEC_PORT_W;
  localparam integer STAMP_W = EXPIRY_W + RRM_STEP_W;
  localparam integer ADDR_W = $clog2(CTX_TOTAL);
  localparam integer INDEX_SPAN = 1 << RRM_CTX_W;
  localparam integer PAD_W = INDEX_SPAN - CTX_TOTAL;
  localparam integer LAST_INDEX = CTX_TOTAL - 1;
  localparam [RRM_CTX_W-1:0] LAST_CTX = LAST_INDEX[RRM_CTX_W-1:0];
  localparam [CTX_TOTAL-1:0] ONE_HOT_BASE = {{(CTX_TOTAL - 1) {1'b0}}, 1'b1};
  localparam [EXPIRY_W-1:0] DRAIN_MARGIN_US = 2;

  // CONTEXT STATE REGISTERS
  reg [CTX_TOTAL-1:0] live_reg;
  reg [CTX_TOTAL-1:0] deadline_done_reg;  // deadline event raised for this allocation
  reg [CTX_TOTAL-1:0] armed_reg;
  reg [RRM_GEN_W-1:0] gen_reg[0:CTX_TOTAL-1];

  // WRITE DECODE
  wire [CTX_TOTAL-1:0] alloc_hot;
  wire [CTX_TOTAL-1:0] free_hot;
  wire [CTX_TOTAL-1:0] arm_hot;
  wire [CTX_TOTAL-1:0] fire_deadline_hot;
  wire [CTX_TOTAL-1:0] fire_decode_hot;
  wire [CTX_TOTAL-1:0] arm_on_hot;
  wire [CTX_TOTAL-1:0] live_next;
  wire [CTX_TOTAL-1:0] deadline_done_next;
  wire [CTX_TOTAL-1:0] armed_next;

  assign alloc_hot = alloc_valid ? (ONE_HOT_BASE << alloc_ctx) : {CTX_TOTAL{1'b0}};
  assign free_hot = free_valid ? (ONE_HOT_BASE << free_ctx) : {CTX_TOTAL{1'b0}};
  assign arm_hot = arm_valid ? (ONE_HOT_BASE << arm_ctx) : {CTX_TOTAL{1'b0}};
  assign arm_on_hot = arm_on ? arm_hot : {CTX_TOTAL{1'b0}};

  // An arm in the same cycle as a decode event for the same context wins, because the
  // sweep drops the decode check of any context armed in that cycle.
  assign live_next = (live_reg & ~free_hot) | alloc_hot;
  assign deadline_done_next = (deadline_done_reg | fire_deadline_hot) & ~alloc_hot;
  assign armed_next = (armed_reg & ~fire_decode_hot & ~alloc_hot & ~arm_hot) | arm_on_hot;

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg          <= {CTX_TOTAL{1'b0}};
      deadline_done_reg <= {CTX_TOTAL{1'b0}};
      armed_reg         <= {CTX_TOTAL{1'b0}};
    end else begin
      live_reg          <= live_next;
      deadline_done_reg <= deadline_done_next;
      armed_reg         <= armed_next;
    end
  end

  genvar index;
  generate
    for (index = 0; index < CTX_TOTAL; index = index + 1) begin : g_gen
      always @(posedge clk) begin
        if (!rst_n) begin
          gen_reg[index] <= {RRM_GEN_W{1'b0}};
        end else if (alloc_hot[index]) begin
          gen_reg[index] <= alloc_gen;
        end
      end

      assign gen_vector[index*RRM_GEN_W+:RRM_GEN_W] = gen_reg[index];
    end
  endgenerate

  assign live_vector = live_reg;

  // TIMER ARRAYS
  wire                  hold;
  reg  [ RRM_CTX_W-1:0] sweep_ptr_reg;
  reg                   s1_valid_reg;
  reg  [ RRM_CTX_W-1:0] s1_ctx_reg;
  wire [    ADDR_W-1:0] read_ctx;
  wire [RRM_USEC_W-1:0] deadline_rd;
  wire [   STAMP_W-1:0] stamp_rd;
  reg  [  EXPIRY_W-1:0] drain_deadline_reg;
  wire [  EXPIRY_W-1:0] timer_deadline;
  wire [  EXPIRY_W-1:0] arm_expiry;

  // Hold re-reads the context in stage 1, so the sweep never depends on a RAM keeping its output.
  assign read_ctx = hold ? s1_ctx_reg[ADDR_W-1:0] : sweep_ptr_reg[ADDR_W-1:0];

  rrm_ram_1r1w #(
      .WIDTH(RRM_USEC_W),
      .DEPTH(CTX_TOTAL)
  ) u_deadline_ram (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(read_ctx),
      .rd_data(deadline_rd),
      .wr_en  (alloc_valid),
      .wr_addr(alloc_ctx[ADDR_W-1:0]),
      .wr_data(alloc_deadline)
  );

  // SOFT DRAIN DEADLINE
  // The policy has no deadline to give the drain after a sense-wait timeout,
  // so a drain arm runs against the release time plus the drain span, which
  // bounds the deadline of every readout that started before the slots were
  // freed. The sum is registered a cycle ahead, and the 2 us margin covers the
  // cycles from this register to the release in the slot table at any divider.
  always @(posedge clk) begin
    drain_deadline_reg <= usec_now[EXPIRY_W-1:0] + cfg_drain_span + DRAIN_MARGIN_US;
  end

  assign timer_deadline = arm_drain ? drain_deadline_reg : arm_deadline;

  // The decoder may write its buffer until the deadline sent in the DATA_OUT,
  // so the timer runs against that deadline and not against the register.
  assign arm_expiry = timer_deadline + RRM_DECODE_GUARD_US[EXPIRY_W-1:0];

  rrm_ram_1r1w #(
      .WIDTH(STAMP_W),
      .DEPTH(CTX_TOTAL)
  ) u_stamp_ram (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(read_ctx),
      .rd_data(stamp_rd),
      .wr_en  (arm_valid && arm_on),
      .wr_addr(arm_ctx[ADDR_W-1:0]),
      .wr_data({arm_step, arm_expiry})
  );

  // STALE ENTRY KILL
  // A read returns the word before a same-cycle write, and a later write makes the entry
  // stale. An allocation rewrites the deadline, so it drops the whole visit of its context
  // until the next pass, as a free does in stage 2. An arm rewrites only the decode stamp,
  // so it drops only the decode check and the deadline check of the visit still goes ahead.
  wire                 visit_kill_ptr;
  wire                 visit_kill_s1;
  wire                 visit_kill_s2;
  wire                 arm_kill_ptr;
  wire                 arm_kill_s1;
  wire                 arm_kill_s2;
  reg                  s2_valid_reg;
  reg                  s1_stamp_valid_reg;
  reg                  s2_stamp_valid_reg;
  reg  [RRM_CTX_W-1:0] s2_ctx_reg;

  assign visit_kill_ptr = alloc_valid && (alloc_ctx == sweep_ptr_reg);
  assign visit_kill_s1 = alloc_valid && (alloc_ctx == s1_ctx_reg);
  assign visit_kill_s2 = (alloc_valid && (alloc_ctx == s2_ctx_reg)) ||
                         (free_valid && (free_ctx == s2_ctx_reg));

  assign arm_kill_ptr = arm_valid && (arm_ctx == sweep_ptr_reg);
  assign arm_kill_s1 = arm_valid && (arm_ctx == s1_ctx_reg);
  assign arm_kill_s2 = arm_valid && (arm_ctx == s2_ctx_reg);

  // STAGE 1 COMPARE
  wire [RRM_USEC_W-1:0] deadline_diff;
  wire [  EXPIRY_W-1:0] decode_diff;
  wire                  s1_deadline_past;
  wire                  s1_decode_late;

  // Deadline passed when now minus deadline is positive as a signed 20-bit number.
  assign deadline_diff = usec_now - deadline_rd;
  assign s1_deadline_past = !deadline_diff[RRM_USEC_W-1] && (deadline_diff != {RRM_USEC_W{1'b0}});

  // Decode expiry reached when now minus expiry is zero or positive as a signed 16-bit number.
  assign decode_diff = usec_now[EXPIRY_W-1:0] - stamp_rd[0+:EXPIRY_W];
  assign s1_decode_late = !decode_diff[EXPIRY_W-1];

  // STAGE 2 DECISION
  reg                             s2_deadline_past_reg;
  reg                             s2_decode_late_reg;
  reg  [          RRM_STEP_W-1:0] s2_step_reg;
  wire                            s2_live;
  wire                            deadline_due;
  wire                            decode_due;
  wire                            event_found;
  wire                            load_event;

  // Padded copies let a 9-bit context index every vector without running off its end.
  wire [          INDEX_SPAN-1:0] live_padded;
  wire [          INDEX_SPAN-1:0] done_padded;
  wire [          INDEX_SPAN-1:0] armed_padded;
  wire [RRM_GEN_W*INDEX_SPAN-1:0] gen_padded;

  assign live_padded = {{PAD_W{1'b0}}, live_reg};
  assign done_padded = {{PAD_W{1'b0}}, deadline_done_reg};
  assign armed_padded = {{PAD_W{1'b0}}, armed_reg};
  assign gen_padded = {{(RRM_GEN_W * PAD_W) {1'b0}}, gen_vector};

  assign s2_live = s2_valid_reg && !visit_kill_s2 && live_padded[s2_ctx_reg];
  assign deadline_due = s2_live && s2_deadline_past_reg && !done_padded[s2_ctx_reg];
  assign decode_due = s2_live && s2_stamp_valid_reg && !arm_kill_s2 &&
                      s2_decode_late_reg && armed_padded[s2_ctx_reg];
  assign event_found = deadline_due || decode_due;
  assign load_event = !hold && event_found;

  // A deadline goes out first, and a decode timeout due in the same visit waits one pass.
  assign fire_deadline_hot = (load_event && deadline_due) ?
      (ONE_HOT_BASE << s2_ctx_reg) : {CTX_TOTAL{1'b0}};
  assign fire_decode_hot = (load_event && !deadline_due) ?
      (ONE_HOT_BASE << s2_ctx_reg) : {CTX_TOTAL{1'b0}};

  // SWEEP PIPELINE
  reg                  tev_valid_reg;
  reg [ RRM_CTX_W-1:0] tev_ctx_reg;
  reg [ RRM_GEN_W-1:0] tev_gen_reg;
  reg                  tev_kind_reg;
  reg [RRM_STEP_W-1:0] tev_step_reg;

  assign hold = tev_valid_reg && !tev_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_ptr_reg       <= {RRM_CTX_W{1'b0}};
      s1_valid_reg        <= 1'b0;
      s2_valid_reg        <= 1'b0;
      s1_stamp_valid_reg  <= 1'b0;
      s2_stamp_valid_reg  <= 1'b0;
      tev_valid_reg       <= 1'b0;
    end else if (hold) begin
      s1_valid_reg        <= s1_valid_reg && !visit_kill_s1;
      s2_valid_reg        <= s2_valid_reg && !visit_kill_s2;
      s1_stamp_valid_reg  <= s1_stamp_valid_reg && !arm_kill_s1;
      s2_stamp_valid_reg  <= s2_stamp_valid_reg && !arm_kill_s2;
    end else begin
      sweep_ptr_reg       <= (sweep_ptr_reg == LAST_CTX) ? {RRM_CTX_W{1'b0}} : sweep_ptr_reg + 1'b1;
      s1_valid_reg        <= !visit_kill_ptr;
      s2_valid_reg        <= s1_valid_reg && !visit_kill_s1;
      s1_stamp_valid_reg  <= !arm_kill_ptr;
      s2_stamp_valid_reg  <= s1_stamp_valid_reg && !arm_kill_s1;
      tev_valid_reg       <= event_found;
    end
  end

  always @(posedge clk) begin
    if (!hold) begin
      s1_ctx_reg           <= sweep_ptr_reg;
      s2_ctx_reg           <= s1_ctx_reg;
      s2_deadline_past_reg <= s1_deadline_past;
      s2_decode_late_reg   <= s1_decode_late;
      s2_step_reg          <= stamp_rd[EXPIRY_W+:RRM_STEP_W];
    end
    if (load_event) begin
      tev_ctx_reg  <= s2_ctx_reg;
      tev_gen_reg  <= gen_padded[s2_ctx_reg*RRM_GEN_W+:RRM_GEN_W];
      tev_kind_reg <= deadline_due ? RRM_TIMER_DEADLINE : RRM_TIMER_DECODE;
      tev_step_reg <= deadline_due ? {RRM_STEP_W{1'b0}} : s2_step_reg;
    end
  end

  assign tev_valid = tev_valid_reg;
  assign tev_ctx   = tev_ctx_reg;
  assign tev_gen   = tev_gen_reg;
  assign tev_kind  = tev_kind_reg;
  assign tev_step  = tev_step_reg;

endmodule
