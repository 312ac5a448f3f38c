// Steering update of the valley tracker: where a search starts, and the result of each steering read.
`include "rrm_widths.vh"

module rrm_valley_steer #(
    parameter integer POINTS = 8,
    parameter integer T_W = 16,
    parameter integer DISPARITY_W = 18,
    parameter integer SAT_W = 19
) (
    // RECORD
    input wire                       rec_start,
    input wire                       rec_table,
    input wire                       rec_new_job,
    input wire [  `RRM_METRIC_W-1:0] rec_metric,
    input wire [    DISPARITY_W-1:0] rec_disparity,
    input wire [`RRM_CW_COUNT_W-1:0] rec_codewords,
    input wire [            T_W-1:0] rec_t,

    // CONFIGURATION
    input wire [  `RRM_VALLEY_STEER_W-1:0] cfg_valley_steer,
    input wire [    `RRM_VALLEY_SAT_W-1:0] cfg_valley_sat,
    input wire [   `RRM_VALLEY_JUMP_W-1:0] cfg_valley_first_jump,
    input wire [   `RRM_VALLEY_JUMP_W-1:0] cfg_valley_max_jump,
    input wire [`RRM_VALLEY_SPACING_W-1:0] spacing,

    // JOB ENTRY
    input wire [       `RRM_METRIC_W-1:0] e_min_metric,
    input wire [               SAT_W-1:0] e_sat,
    input wire [ `RRM_VALLEY_STEER_W-1:0] e_reads,
    input wire [ `RRM_VALLEY_STEER_W-1:0] e_steer_limit,
    input wire [                 T_W-1:0] e_bpos,
    input wire                            e_bpos_v,
    input wire [                 T_W-1:0] e_bneg,
    input wire                            e_bneg_v,
    input wire [          POINTS*T_W-1:0] e_point_t,
    input wire [POINTS*`RRM_METRIC_W-1:0] e_point_m,
    input wire [              POINTS-1:0] e_point_v,

    // RUNNING MINIMUM AFTER THE RECORD
    input wire                   take_min,
    input wire [DISPARITY_W-1:0] min_disp,

    // START
    output wire             start_last,
    output wire [SAT_W-1:0] sat_total,
    output wire             start_steer,
    output wire [  T_W-1:0] start_t,

    // STEERING READ
    output wire [                 T_W-1:0] bpos,
    output wire                            bpos_v,
    output wire [                 T_W-1:0] bneg,
    output wire                            bneg_v,
    output wire                            steer_end,
    output wire [          POINTS*T_W-1:0] point_t_next,
    output wire [POINTS*`RRM_METRIC_W-1:0] point_m_next,
    output wire [              POINTS-1:0] point_v_next
);

  `include "rrm_defs.vh"

  localparam integer STEER_W = RRM_VALLEY_STEER_W;
  localparam integer JUMP_W = RRM_VALLEY_JUMP_W;
  localparam [RRM_METRIC_W-1:0] NO_METRIC = {RRM_METRIC_W{1'b1}};

  // SATURATION
  // Threshold times the codeword count, by shifts and adds
  assign sat_total = ({SAT_W{rec_codewords[0]}} & {3'b000, cfg_valley_sat}) +
      ({SAT_W{rec_codewords[1]}} & {2'b00, cfg_valley_sat, 1'b0}) +
      ({SAT_W{rec_codewords[2]}} & {1'b0, cfg_valley_sat, 2'b00});

  wire measured;
  wire rec_saturated;
  wire min_was_measured;
  wire min_was_saturated;
  wire min_saturated;

  assign measured = (rec_metric != NO_METRIC);
  assign rec_saturated = measured && ({{(SAT_W - RRM_METRIC_W) {1'b0}}, rec_metric} >= sat_total);
  assign min_was_measured = !rec_new_job && (e_min_metric != NO_METRIC);
  assign min_was_saturated = min_was_measured &&
      ({{(SAT_W - RRM_METRIC_W) {1'b0}}, e_min_metric} >= sat_total);
  assign min_saturated = take_min ? rec_saturated : min_was_saturated;

  // START
  // Every measured step so far is saturated when the lowest of them is, so the
  // last step's own compare and the old minimum's decide it without a chain.
  assign start_last = rec_start && rec_table && rec_saturated &&
      (!min_was_measured || min_was_saturated);

  assign start_steer = (cfg_valley_steer != {STEER_W{1'b0}}) && min_saturated &&
      (min_disp != {DISPARITY_W{1'b0}});

  // First move, in the sign of the start's disparity
  wire [JUMP_W-1:0] first_jump;
  wire [       7:0] first_move;
  wire [   T_W-1:0] first_t;

  assign first_jump = (cfg_valley_first_jump < cfg_valley_max_jump) ? cfg_valley_first_jump :
      cfg_valley_max_jump;
  assign first_move = first_jump * spacing;
  assign first_t = {{(T_W - 12) {1'b0}}, first_move, 4'b0000};
  assign start_t = min_disp[DISPARITY_W-1] ? -first_t : first_t;

  // STEERING READ
  wire                disp_zero;
  wire                disp_plus;
  wire                disp_minus;
  wire signed [T_W:0] bracket_span;
  wire                bracket_narrow;
  wire                steer_saturated;
  wire                reads_out;

  assign disp_zero = (rec_disparity == {DISPARITY_W{1'b0}});
  assign disp_minus = rec_disparity[DISPARITY_W-1];
  assign disp_plus = !disp_minus && !disp_zero;
  assign bpos = (measured && disp_plus) ? rec_t : e_bpos;
  assign bpos_v = e_bpos_v || (measured && disp_plus);
  assign bneg = (measured && disp_minus) ? rec_t : e_bneg;
  assign bneg_v = e_bneg_v || (measured && disp_minus);
  assign bracket_span = $signed({bpos[T_W-1], bpos}) - $signed({bneg[T_W-1], bneg});
  assign bracket_narrow = bpos_v && bneg_v && (bracket_span >= -1) && (bracket_span <= 1);
  assign steer_saturated = ({{(SAT_W - RRM_METRIC_W) {1'b0}}, rec_metric} >= e_sat);
  assign reads_out = (e_reads == e_steer_limit);
  assign steer_end = !measured || !steer_saturated || disp_zero || reads_out || bracket_narrow;

  genvar g;
  generate
    for (g = 0; g < POINTS; g = g + 1) begin : g_point
      assign point_t_next[g*T_W+:T_W] = (e_reads == g) ? rec_t : e_point_t[g*T_W+:T_W];
      assign point_m_next[g*RRM_METRIC_W+:RRM_METRIC_W] = (e_reads == g) ? rec_metric :
          e_point_m[g*RRM_METRIC_W+:RRM_METRIC_W];
      assign point_v_next[g] = (e_reads == g) ? measured : e_point_v[g];
    end
  endgenerate

endmodule
