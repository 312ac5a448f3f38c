// Handshake, queue and fit checks for the valley tracker.
`include "rrm_widths.vh"

module rrm_valley_checker #(
    parameter integer CTX_TOTAL = 272
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             vrec_valid,
    input wire        [               1:0] vrec_kind,
    input wire                             vprop_valid,
    input wire                             vprop_ready,
    input wire        [    `RRM_CTX_W-1:0] vprop_ctx,
    input wire        [    `RRM_GEN_W-1:0] vprop_gen,
    input wire        [               1:0] vprop_kind,
    input wire        [`RRM_OFFSETS_W-1:0] vprop_offsets,
    input wire                             vprop_clamp,
    input wire                             vprop_fallback,
    input wire                             cnt_valley,
    input wire                             action_push,
    input wire                             action_in_ready,
    input wire                             divide_last,
    input wire        [              31:0] divide_rem,
    input wire        [              18:0] divide_den,
    input wire        [    `RRM_CTX_W-1:0] vrec_ctx,
    // Steering in the job pipeline
    input wire                             steer_result,
    input wire                             steer_end,
    input wire                             steer_no_metric,
    input wire                             steer_unsaturated,
    input wire                             steer_balanced,
    input wire                             steer_reads_out,
    input wire                             steer_narrow,
    input wire                             steer_start,
    // Start of a search
    input wire                             start_record,
    input wire                             start_table,
    input wire        [ `RRM_METRIC_W-1:0] start_metric,
    input wire        [`RRM_OFFSETS_W-1:0] start_offsets,
    input wire                             start_last,
    input wire                             start_earlier,
    input wire        [ `RRM_METRIC_W-1:0] base_metric,
    input wire        [`RRM_OFFSETS_W-1:0] base_offsets,
    input wire        [              18:0] start_threshold,
    // Steering in the fit engine
    input wire                             divide_load,
    input wire                             load_guard,
    input wire                             load_secant,
    input wire                             load_direct,
    input wire                             load_divide,
    input wire                             f4_valid,
    input wire                             f4_steer,
    input wire                             f4_direct,
    input wire                             f4_bracket_taken,
    input wire                             f4_bracket,
    input wire signed [              15:0] f4_t,
    input wire signed [              15:0] f4_t_newest,
    input wire signed [              15:0] f4_bpos,
    input wire signed [              15:0] f4_bneg,
    input wire        [               3:0] f4_jump,
    input wire        [               3:0] f4_spacing,
    input wire                             wb_valid,
    input wire        [    `RRM_CTX_W-1:0] wb_ctx,
    input wire                             wb_steer,
    input wire                             wb_no_change,
    // Allocation of a context
    input wire                             alloc_valid,
    input wire        [    `RRM_CTX_W-1:0] alloc_ctx
);

  localparam [1:0] VREC_START = 2'd1;
  localparam [1:0] VREC_PROBE = 2'd2;
  localparam [1:0] VPROP_PROBE = 2'd0;
  localparam [1:0] VPROP_FINAL = 2'd1;
  localparam [1:0] VPROP_NONE = 2'd2;
  localparam [`RRM_METRIC_W-1:0] NO_METRIC = {`RRM_METRIC_W{1'b1}};

  // PROPOSAL HANDSHAKE
  a_vprop_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      vprop_valid && !vprop_ready |=> vprop_valid && $stable(
      {vprop_ctx, vprop_gen, vprop_kind, vprop_offsets, vprop_clamp, vprop_fallback}
  ));

  a_vprop_kind :
  assert property (@(posedge clk) disable iff (!rst_n) vprop_valid |-> vprop_kind <= VPROP_NONE);

  a_probe_not_fallback :
  assert property (@(posedge clk) disable iff (!rst_n)
      vprop_valid && (vprop_kind == VPROP_PROBE) |-> !vprop_fallback);

  // ACTION QUEUE NEVER FULL
  a_action_room :
  assert property (@(posedge clk) disable iff (!rst_n) action_push |-> action_in_ready);

  // ONE ANSWER PER REQUEST
  // Requests are counted where they are pushed, so records cut off by a reset do not count.
  reg [15:0] open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 16'd0;
    end else begin
      open_reg <= open_reg + (action_push ? 16'd1 : 16'd0) - (vprop_valid && vprop_ready ? 16'd1 : 16'd0);
    end
  end

  a_answer_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) vprop_valid |-> open_reg != 16'd0);

  a_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n) open_reg <= CTX_TOTAL);

  // END OF A SEARCH
  // A search runs from its first answer to its FINAL, which is proposed also
  // where the estimate equals an earlier read. NONE answers only a record
  // that found no search of its job. An allocation ends the search of the
  // context's old job for NONE, while an answer to that job can still be
  // on its way, so FINAL is checked against a copy that allocations leave.
  reg  [ CTX_TOTAL-1:0] searching_reg;
  reg  [ CTX_TOTAL-1:0] answered_reg;
  reg  [`RRM_GEN_W-1:0] search_gen_reg[0:CTX_TOTAL-1];
  wire                  answer;
  wire                  gen_match;

  assign answer    = vprop_valid && vprop_ready;
  assign gen_match = (search_gen_reg[vprop_ctx] == vprop_gen);

  always @(posedge clk) begin
    if (!rst_n) begin
      searching_reg <= {CTX_TOTAL{1'b0}};
      answered_reg  <= {CTX_TOTAL{1'b0}};
    end else begin
      if (answer) begin
        searching_reg[vprop_ctx] <= (vprop_kind == VPROP_PROBE);
        answered_reg[vprop_ctx]  <= (vprop_kind == VPROP_PROBE);
      end
      if (alloc_valid) begin
        searching_reg[alloc_ctx] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (answer) begin
      search_gen_reg[vprop_ctx] <= vprop_gen;
    end
  end

  a_search_never_none :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer && (vprop_kind == VPROP_NONE) |-> !(searching_reg[vprop_ctx] && gen_match));

  a_final_ends_search :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer && (vprop_kind == VPROP_FINAL) |-> answered_reg[vprop_ctx] && gen_match);

  // SEARCH COUNT
  a_cnt_valley :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      rst_n, 2
  ) && $past(
      rst_n, 3
  ) |-> cnt_valley == $past(
      vrec_valid && (vrec_kind == VREC_START), 3
  ));

  a_request_push :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      rst_n, 2
  ) && $past(
      rst_n, 3
  ) && $past(
      rst_n, 4
  ) |-> action_push == $past(
      vrec_valid && (vrec_kind == VREC_START || vrec_kind == VREC_PROBE), 4
  ));

  // DIVIDER
  a_remainder_below_divisor :
  assert property (@(posedge clk) disable iff (!rst_n) divide_last |-> divide_rem < {13'd0, divide_den});

  // STEERING
  // The guard takes the largest jump and nothing is divided.
  a_guard_no_divide :
  assert property (@(posedge clk) disable iff (!rst_n) divide_load && load_guard |-> !load_divide);

  a_secant_divides :
  assert property (@(posedge clk) disable iff (!rst_n) divide_load && load_secant |-> load_divide);

  a_direct_no_divide :
  assert property (@(posedge clk) disable iff (!rst_n) divide_load && load_direct |-> !load_divide);

  // A steering move never exceeds the largest jump.
  wire [7:0] jump_shifts = {4'd0, f4_jump} * {4'd0, f4_spacing};
  wire [15:0] largest_move = {4'd0, jump_shifts, 4'd0};
  wire signed [16:0] move_t = f4_direct ? {f4_t[15], f4_t} : {f4_t[15], f4_t} - {f4_t_newest[15], f4_t_newest};
  wire [16:0] move_abs = move_t[16] ? -move_t : move_t;

  a_move_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      f4_valid && f4_steer |-> move_abs <= {1'b0, largest_move});

  // Once a bracket exists the next point lies strictly inside it.
  wire signed [15:0] bracket_lo = (f4_bpos < f4_bneg) ? f4_bpos : f4_bneg;
  wire signed [15:0] bracket_hi = (f4_bpos < f4_bneg) ? f4_bneg : f4_bpos;

  a_bracket_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      f4_valid && f4_steer && f4_bracket |-> (f4_t > bracket_lo) && (f4_t < bracket_hi));

  // The write-back of a proposal lands before the job's next probe record reads it.
  a_writeback_before_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_valid && vrec_valid && (vrec_kind == VREC_PROBE) |-> vrec_ctx != wb_ctx);

  // A steering result that ends steering names a reason.
  a_steer_end_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      steer_result && steer_end |->
      steer_no_metric || steer_unsaturated || steer_balanced || steer_reads_out || steer_narrow);

  // START OF A SEARCH
  // A start at the last step takes it as the base of everything that follows.
  a_start_last_base :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_record && start_last |->
      (base_metric == start_metric) && (base_offsets == start_offsets) && start_table &&
      (start_metric != NO_METRIC));

  // A start that keeps an earlier step is never a saturated ladder ending in a
  // measured table step.
  a_start_earlier_unsaturated :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_record && start_earlier |->
      !start_table || (start_metric == NO_METRIC) || ({3'd0, base_metric} < start_threshold));

  // STEERING COVERAGE
  c_steer_start :
  cover property (@(posedge clk) disable iff (!rst_n) steer_start);
  steer_first_jump :
  cover property (@(posedge clk) disable iff (!rst_n) divide_load && load_direct);
  steer_secant :
  cover property (@(posedge clk) disable iff (!rst_n) divide_load && load_secant);
  steer_guard_jump :
  cover property (@(posedge clk) disable iff (!rst_n) divide_load && load_guard);
  steer_bracket :
  cover property (@(posedge clk) disable iff (!rst_n) f4_valid && f4_steer && f4_bracket_taken);
  c_bracket_secant_inside :
  cover property (@(posedge clk) disable iff (!rst_n)
      f4_valid && f4_steer && f4_bracket && !f4_bracket_taken);
  steer_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) steer_result && steer_no_metric);
  steer_end_no_metric :
  cover property (@(posedge clk) disable iff (!rst_n) steer_result && steer_end && steer_no_metric);
  steer_end_below :
  cover property (@(posedge clk) disable iff (!rst_n) steer_result && steer_end && steer_unsaturated);
  steer_end_balanced :
  cover property (@(posedge clk) disable iff (!rst_n) steer_result && steer_end && steer_balanced);
  steer_end_reads :
  cover property (@(posedge clk) disable iff (!rst_n) steer_result && steer_end && steer_reads_out);
  steer_end_bracket :
  cover property (@(posedge clk) disable iff (!rst_n) steer_result && steer_end && steer_narrow);
  steer_end_no_change :
  cover property (@(posedge clk) disable iff (!rst_n) wb_valid && wb_steer && wb_no_change);

endmodule

bind rrm_valley rrm_valley_checker #(
    .CTX_TOTAL(CTX_TOTAL)
) u_rrm_valley_checker (
    .clk(clk),
    .rst_n(rst_n),
    .vrec_valid(vrec_valid),
    .vrec_kind(vrec_kind),
    .vprop_valid(vprop_valid),
    .vprop_ready(vprop_ready),
    .vprop_ctx(vprop_ctx),
    .vprop_gen(vprop_gen),
    .vprop_kind(vprop_kind),
    .vprop_offsets(vprop_offsets),
    .vprop_clamp(vprop_clamp),
    .vprop_fallback(vprop_fallback),
    .cnt_valley(cnt_valley),
    .action_push(s4_act_valid_reg),
    .action_in_ready(action_in_ready),
    .divide_last(u_fit.f2_valid_reg && u_fit.f2_divide_reg && (u_fit.f2_steps_reg == 4'd0)),
    .divide_rem(u_fit.f2_rem_reg),
    .divide_den(u_fit.f2_den_reg),
    .vrec_ctx(vrec_ctx),
    .steer_result(s2_valid_reg && steer_rec),
    .steer_end(steer_end),
    .steer_no_metric(!u_steer.measured),
    .steer_unsaturated(!u_steer.steer_saturated),
    .steer_balanced(u_steer.disp_zero),
    .steer_reads_out(u_steer.reads_out),
    .steer_narrow(u_steer.bracket_narrow),
    .steer_start(s2_valid_reg && start_rec && n_steer),
    .start_record(s2_valid_reg && start_rec),
    .start_table(s2_table_reg),
    .start_metric(s2_metric_reg),
    .start_offsets(s2_offsets_reg),
    .start_last(start_last),
    .start_earlier(!take_min),
    .base_metric(min_metric),
    .base_offsets(min_ofs),
    .start_threshold(sat_total),
    .divide_load(u_fit.f2_take && u_fit.fc_valid_reg),
    .load_guard(u_fit.guard_jump),
    .load_secant(u_fit.secant),
    .load_direct(u_fit.fc_steer && u_fit.fc_direct),
    .load_divide(u_fit.fc_convex_reg || u_fit.secant),
    .f4_valid(u_fit.f4_valid_reg && u_fit.move),
    .f4_steer(u_fit.f4_steer),
    .f4_direct(u_fit.f4_action_reg[RRM_VACT_DIRECT]),
    .f4_bracket_taken(u_fit.f4_bracket_reg),
    .f4_bracket(u_fit.f4_action_reg[RRM_VACT_BPOS_V] && u_fit.f4_action_reg[RRM_VACT_BNEG_V]),
    .f4_t(u_fit.f4_t16_reg),
    .f4_t_newest(u_fit.f4_action_reg[RRM_VACT_T+:16]),
    .f4_bpos(u_fit.f4_action_reg[RRM_VACT_BPOS+:16]),
    .f4_bneg(u_fit.f4_action_reg[RRM_VACT_BNEG+:16]),
    .f4_jump(u_fit.f4_action_reg[RRM_VACT_JUMP+:4]),
    .f4_spacing(u_fit.f4_action_reg[RRM_VACT_SPACING+:4]),
    .wb_valid(wb_valid),
    .wb_ctx(wb_ctx),
    .wb_steer(u_fit.f5_steer),
    .wb_no_change(u_fit.no_change),
    .alloc_valid(desc_wr_valid),
    .alloc_ctx(desc_wr_ctx)
);
