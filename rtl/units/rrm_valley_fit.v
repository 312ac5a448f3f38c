// Valley fit engine: secant and vertex on one divider, offsets of a proposal and their clamp.
`include "rrm_widths.vh"

module rrm_valley_fit #(
    parameter integer ACTION_W = 612
) (
    input wire clk,
    input wire rst_n,

    // ACTIONS FROM THE JOB PIPELINE
    input  wire                action_valid,
    output wire                action_ready,
    input  wire [ACTION_W-1:0] action_data,

    // LEVEL MAP, BANK 1 ABOVE BANK 0
    input wire [ 2*`RRM_LEVELS*`RRM_PT_W-1:0] lmap_pt,
    input wire [2*`RRM_LEVELS*`RRM_OFS_W-1:0] lmap_min,
    input wire [2*`RRM_LEVELS*`RRM_OFS_W-1:0] lmap_max,
    input wire [         2*`RRM_LEVELS*7-1:0] lmap_weight,

    // VALLEY PROPOSALS
    output wire                         vprop_valid,
    input  wire                         vprop_ready,
    output wire [       `RRM_CTX_W-1:0] vprop_ctx,
    output wire [       `RRM_GEN_W-1:0] vprop_gen,
    output wire [`RRM_VPROP_KIND_W-1:0] vprop_kind,
    output wire [   `RRM_OFFSETS_W-1:0] vprop_offsets,
    output wire                         vprop_clamp,
    output wire                         vprop_fallback,

    // PROPOSAL WRITE-BACK TO THE JOB PIPELINE
    output wire                       wb_valid,
    output wire [     `RRM_CTX_W-1:0] wb_ctx,
    output wire                       wb_probe,
    output wire                       wb_side,
    output wire [`RRM_VALLEY_T_W-1:0] wb_t
);

  `include "rrm_defs.vh"

  localparam integer TYPE_W = RRM_VACT_TYPE_W;
  localparam integer POS_W = RRM_VPOS_W;
  localparam integer WEIGHT_W = RRM_LMAP_WEIGHT_W;
  localparam integer T_W = RRM_VALLEY_T_W;  // shift in 1/16 valley shifts, signed
  localparam integer D_W = `RRM_DISPARITY_W;
  localparam integer JUMP_W = RRM_VALLEY_JUMP_W;
  localparam integer PROD_W = T_W + WEIGHT_W;  // 7 fraction bits
  localparam integer SUM_W = PROD_W - 7 + 2;
  localparam integer QUOT_W = 12;  // secant move below 16 * 15 * 15
  localparam integer VERTEX_STEPS = 7;  // vertex offset below 8 * spacing
  localparam integer NUM_W = 32;
  localparam integer DEN_W = D_W + 1;
  localparam integer SHIFT_W = DEN_W + QUOT_W - 1;
  localparam integer DD_W = D_W + T_W + 1;  // disparity times shift difference
  localparam integer MOVE_W = 12;  // largest move in 1/16 shifts

  // STAGE CONTROL
  reg  f1_valid_reg;
  reg  fb_valid_reg;
  reg  fc_valid_reg;
  reg  f2_valid_reg;
  reg  f3_valid_reg;
  reg  f4_valid_reg;
  reg  f5_valid_reg;
  reg  out_valid_reg;
  wire move;
  wire f2_done;
  wire f2_take;
  wire fc_take;
  wire fb_take;
  wire f1_take;

  assign move         = !out_valid_reg || vprop_ready;
  assign f2_take      = !f2_valid_reg || (f2_done && move);
  assign fc_take      = !fc_valid_reg || f2_take;
  assign fb_take      = !fb_valid_reg || fc_take;
  assign f1_take      = !f1_valid_reg || fb_take;
  assign action_ready = f1_take;

  // STAGE F1: ACTION
  reg [ACTION_W-1:0] f1_action_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      f1_valid_reg <= 1'b0;
    end else if (f1_take) begin
      f1_valid_reg <= action_valid;
    end
  end

  always @(posedge clk) begin
    if (f1_take) begin
      f1_action_reg <= action_data;
    end
  end

  wire [      TYPE_W-1:0] f1_type;
  wire [             3:0] f1_spacing;
  wire [RRM_METRIC_W-1:0] f1_mminus;
  wire [RRM_METRIC_W-1:0] f1_mcentre;
  wire [RRM_METRIC_W-1:0] f1_mplus;
  wire [      JUMP_W-1:0] f1_jump;
  wire [         T_W-1:0] f1_t;
  wire [         D_W-1:0] f1_d;
  wire [         T_W-1:0] f1_t_prev;
  wire [         D_W-1:0] f1_d_prev;

  assign f1_type    = f1_action_reg[RRM_VACT_TYPE+:TYPE_W];
  assign f1_spacing = f1_action_reg[RRM_VACT_SPACING+:RRM_VALLEY_SPACING_W];
  assign f1_mminus  = f1_action_reg[RRM_VACT_MMINUS+:RRM_METRIC_W];
  assign f1_mcentre = f1_action_reg[RRM_VACT_MCENTRE+:RRM_METRIC_W];
  assign f1_mplus   = f1_action_reg[RRM_VACT_MPLUS+:RRM_METRIC_W];
  assign f1_jump    = f1_action_reg[RRM_VACT_JUMP+:JUMP_W];
  assign f1_t       = f1_action_reg[RRM_VACT_T+:T_W];
  assign f1_d       = f1_action_reg[RRM_VACT_D+:D_W];
  assign f1_t_prev  = f1_action_reg[RRM_VACT_T_PREV+:T_W];
  assign f1_d_prev  = f1_action_reg[RRM_VACT_D_PREV+:D_W];

  // Vertex differences and numerator
  wire signed [RRM_METRIC_W:0] diff;
  wire signed [RRM_METRIC_W+1:0] curvature;
  wire [RRM_METRIC_W-1:0] diff_abs;
  wire convex;
  wire [RRM_METRIC_W+3:0] scaled;

  // A neighbour without a metric carries all ones and makes the fit degenerate.
  assign diff = $signed({1'b0, f1_mminus}) - $signed({1'b0, f1_mplus});
  assign curvature = $signed(
      {2'b00, f1_mminus}
  ) + $signed(
      {2'b00, f1_mplus}
  ) - $signed(
      {1'b0, f1_mcentre, 1'b0}
  );
  assign diff_abs = diff[RRM_METRIC_W] ? (~diff[RRM_METRIC_W-1:0] + 1'b1) : diff[RRM_METRIC_W-1:0];
  assign convex = (f1_type == RRM_VACT_FIT) && !curvature[RRM_METRIC_W+1] &&
      (curvature != {(RRM_METRIC_W + 2) {1'b0}}) && (f1_mminus != {RRM_METRIC_W{1'b1}}) &&
      (f1_mplus != {RRM_METRIC_W{1'b1}});
  assign scaled = diff_abs * f1_spacing;

  // Secant differences and the largest move
  wire signed [T_W:0] delta_t;
  wire signed [D_W:0] delta_d;
  wire        [D_W:0] delta_d_abs;
  wire        [  7:0] jump_shifts;

  assign delta_t = $signed({f1_t[T_W-1], f1_t}) - $signed({f1_t_prev[T_W-1], f1_t_prev});
  assign delta_d = $signed({f1_d[D_W-1], f1_d}) - $signed({f1_d_prev[D_W-1], f1_d_prev});
  assign delta_d_abs = delta_d[D_W] ? (~delta_d + 1'b1) : delta_d;
  assign jump_shifts = f1_jump * f1_spacing;

  // STAGE FB: DIFFERENCES
  reg        [    ACTION_W-1:0] fb_action_reg;
  reg                           fb_convex_reg;
  reg        [RRM_METRIC_W+3:0] fb_scaled_reg;
  reg                           fb_diff_negative_reg;
  reg        [RRM_METRIC_W+1:0] fb_curvature_reg;
  reg signed [           T_W:0] fb_delta_t_reg;
  reg        [           D_W:0] fb_delta_d_abs_reg;
  reg                           fb_delta_d_negative_reg;
  reg                           fb_delta_d_zero_reg;
  reg        [      MOVE_W-1:0] fb_move_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fb_valid_reg <= 1'b0;
    end else if (fb_take) begin
      fb_valid_reg <= f1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (fb_take) begin
      fb_action_reg           <= f1_action_reg;
      fb_convex_reg           <= convex;
      fb_scaled_reg           <= scaled;
      fb_diff_negative_reg    <= diff[RRM_METRIC_W];
      fb_curvature_reg        <= curvature;
      fb_delta_t_reg          <= delta_t;
      fb_delta_d_abs_reg      <= delta_d_abs;
      fb_delta_d_negative_reg <= delta_d[D_W];
      fb_delta_d_zero_reg     <= (delta_d == {(D_W + 1) {1'b0}});
      fb_move_reg             <= {jump_shifts, 4'b0000};
    end
  end

  // Guard products
  wire signed [     D_W-1:0] fb_d;
  wire signed [    DD_W-1:0] dd_product;
  wire        [MOVE_W+D_W:0] limit_product;

  assign fb_d = fb_action_reg[RRM_VACT_D+:D_W];
  assign dd_product = fb_d * fb_delta_t_reg;
  assign limit_product = fb_move_reg * fb_delta_d_abs_reg;

  // STAGE FC: PRODUCTS
  reg        [    ACTION_W-1:0] fc_action_reg;
  reg                           fc_convex_reg;
  reg        [RRM_METRIC_W+3:0] fc_scaled_reg;
  reg                           fc_diff_negative_reg;
  reg        [RRM_METRIC_W+1:0] fc_curvature_reg;
  reg signed [        DD_W-1:0] fc_dd_reg;
  reg        [    MOVE_W+D_W:0] fc_limit_reg;
  reg        [           D_W:0] fc_delta_d_abs_reg;
  reg                           fc_delta_d_negative_reg;
  reg                           fc_delta_d_zero_reg;
  reg        [      MOVE_W-1:0] fc_move_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fc_valid_reg <= 1'b0;
    end else if (fc_take) begin
      fc_valid_reg <= fb_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (fc_take) begin
      fc_action_reg           <= fb_action_reg;
      fc_convex_reg           <= fb_convex_reg;
      fc_scaled_reg           <= fb_scaled_reg;
      fc_diff_negative_reg    <= fb_diff_negative_reg;
      fc_curvature_reg        <= fb_curvature_reg;
      fc_dd_reg               <= dd_product;
      fc_limit_reg            <= limit_product;
      fc_delta_d_abs_reg      <= fb_delta_d_abs_reg;
      fc_delta_d_negative_reg <= fb_delta_d_negative_reg;
      fc_delta_d_zero_reg     <= fb_delta_d_zero_reg;
      fc_move_reg             <= fb_move_reg;
    end
  end

  // Guard and divider operands
  wire        [TYPE_W-1:0] fc_type;
  wire                     fc_steer;
  wire                     fc_direct;
  wire        [   T_W-1:0] fc_t;
  wire                     fc_d_negative;
  wire        [  DD_W-1:0] dd_abs;
  wire                     guard_jump;
  wire                     secant;
  wire signed [   T_W-1:0] jump_t;
  wire signed [   T_W-1:0] centre_t16;
  wire        [ POS_W-1:0] fc_pos;

  assign fc_type = fc_action_reg[RRM_VACT_TYPE+:TYPE_W];
  assign fc_steer = (fc_type == RRM_VACT_STEER);
  assign fc_direct = fc_action_reg[RRM_VACT_DIRECT];
  assign fc_t = fc_action_reg[RRM_VACT_T+:T_W];
  assign fc_d_negative = fc_action_reg[RRM_VACT_D+D_W-1];
  assign fc_pos = fc_action_reg[RRM_VACT_POS+:POS_W];
  assign dd_abs = fc_dd_reg[DD_W-1] ? (~fc_dd_reg + 1'b1) : fc_dd_reg;

  // The move is the largest jump, with nothing divided, whenever the quotient
  // would reach it, so the quotient always fits its width.
  assign guard_jump = fc_steer && !fc_direct &&
      (fc_delta_d_zero_reg || ({{(NUM_W + 8 - DD_W) {1'b0}}, dd_abs} >=
                               {{(NUM_W + 8 - (MOVE_W + D_W + 1)) {1'b0}}, fc_limit_reg}));
  assign secant = fc_steer && !fc_direct && !guard_jump;
  assign jump_t = fc_d_negative ? -$signed(
      {{(T_W - MOVE_W) {1'b0}}, fc_move_reg}
  ) : $signed(
      {{(T_W - MOVE_W) {1'b0}}, fc_move_reg}
  );
  assign centre_t16 = $signed(
      fc_pos
  ) * $signed(
      {1'b0, fc_action_reg[RRM_VACT_SPACING+:RRM_VALLEY_SPACING_W], 4'b0000}
  );

  // STAGE F2: DIVIDER
  // One restoring step per cycle, 7 for a vertex and 12 for a secant.
  reg        [   NUM_W-1:0] f2_rem_reg;
  reg        [ SHIFT_W-1:0] f2_den_shift_reg;
  reg        [   DEN_W-1:0] f2_den_reg;
  reg        [  QUOT_W-1:0] f2_quot_reg;
  reg        [         3:0] f2_steps_reg;
  reg                       f2_divide_reg;
  reg                       f2_secant_reg;
  reg                       f2_guard_reg;
  reg                       f2_negative_reg;
  reg signed [     T_W-1:0] f2_t16_reg;
  reg                       f2_fallback_reg;
  reg        [ACTION_W-1:0] f2_action_reg;
  wire                      rem_fits;

  assign f2_done  = !f2_divide_reg || (f2_steps_reg == 4'd0);
  assign rem_fits = ({{(NUM_W - SHIFT_W) {1'b0}}, f2_den_shift_reg} <= f2_rem_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      f2_valid_reg  <= 1'b0;
      f2_divide_reg <= 1'b0;
      f2_steps_reg  <= 4'd0;
    end else if (f2_take) begin
      f2_valid_reg  <= fc_valid_reg;
      f2_divide_reg <= fc_valid_reg && (fc_convex_reg || secant);
      f2_steps_reg  <= secant ? QUOT_W[3:0] : VERTEX_STEPS[3:0];
    end else if (!f2_done) begin
      f2_steps_reg <= f2_steps_reg - 4'd1;
    end
  end

  always @(posedge clk) begin
    if (f2_take) begin
      if (secant) begin
        f2_rem_reg       <= dd_abs[NUM_W-1:0];
        f2_den_shift_reg <= {fc_delta_d_abs_reg, {(QUOT_W - 1) {1'b0}}};
        f2_den_reg       <= fc_delta_d_abs_reg;
        f2_negative_reg  <= fc_dd_reg[DD_W-1] ^ fc_delta_d_negative_reg;
        f2_t16_reg       <= $signed(fc_t);
      end else begin
        f2_rem_reg <= {{(NUM_W - RRM_METRIC_W - 7) {1'b0}}, fc_scaled_reg, 3'b000};
        f2_den_shift_reg <= {
          {(SHIFT_W - (RRM_METRIC_W + 2) - VERTEX_STEPS + 1) {1'b0}},
          fc_curvature_reg,
          {(VERTEX_STEPS - 1) {1'b0}}
        };
        f2_den_reg <= {{(DEN_W - RRM_METRIC_W - 2) {1'b0}}, fc_curvature_reg};
        f2_negative_reg <= fc_diff_negative_reg;
        f2_t16_reg <= fc_steer ? (fc_direct ? $signed(fc_t) : $signed(fc_t) + jump_t) : centre_t16;
      end
      f2_quot_reg     <= {QUOT_W{1'b0}};
      f2_secant_reg   <= secant;
      f2_guard_reg    <= guard_jump;
      f2_fallback_reg <= (fc_type != RRM_VACT_PROBE) && !fc_steer && !fc_convex_reg;
      f2_action_reg   <= fc_action_reg;
    end else if (!f2_done) begin
      if (rem_fits) begin
        f2_rem_reg <= f2_rem_reg - {{(NUM_W - SHIFT_W) {1'b0}}, f2_den_shift_reg};
      end
      f2_quot_reg      <= {f2_quot_reg[QUOT_W-2:0], rem_fits};
      f2_den_shift_reg <= f2_den_shift_reg >> 1;
    end
  end

  // Vertex in 1/16 steps, the shift rounded halves away from zero. A secant
  // quotient is rounded the same way on its own and then subtracted.
  wire signed [T_W-1:0] quot_signed;
  wire signed [T_W-1:0] vertex_floor;
  wire [NUM_W:0] rem_twice;
  wire rem_zero;
  wire rem_half;
  wire rem_above;
  wire vertex_nonneg;
  wire vertex_nonpos;
  wire [QUOT_W:0] quot_rounded;
  wire signed [T_W-1:0] secant_t16;
  reg signed [T_W-1:0] vertex_t16;

  assign quot_signed = $signed({{(T_W - QUOT_W) {1'b0}}, f2_quot_reg});
  assign vertex_floor = f2_negative_reg ? f2_t16_reg - quot_signed : f2_t16_reg + quot_signed;
  assign rem_twice = {f2_rem_reg, 1'b0};
  assign rem_zero = (f2_rem_reg == {NUM_W{1'b0}});
  assign rem_half = (rem_twice == {{(NUM_W + 1 - DEN_W) {1'b0}}, f2_den_reg});
  assign rem_above = (rem_twice > {{(NUM_W + 1 - DEN_W) {1'b0}}, f2_den_reg});
  assign vertex_nonneg = !vertex_floor[T_W-1];
  assign vertex_nonpos = vertex_floor[T_W-1] || (vertex_floor == {T_W{1'b0}});
  assign quot_rounded = {1'b0, f2_quot_reg} + {{QUOT_W{1'b0}}, (rem_above || rem_half)};
  assign secant_t16 = f2_negative_reg ? f2_t16_reg + $signed(
      {{(T_W - QUOT_W - 1) {1'b0}}, quot_rounded}
  ) : f2_t16_reg - $signed(
      {{(T_W - QUOT_W - 1) {1'b0}}, quot_rounded}
  );

  always @* begin
    vertex_t16 = vertex_floor;
    if (!rem_zero) begin
      if (!f2_negative_reg) begin
        if (rem_above || (rem_half && vertex_nonneg)) begin
          vertex_t16 = vertex_floor + 1'b1;
        end
      end else begin
        if (rem_above || (rem_half && vertex_nonpos)) begin
          vertex_t16 = vertex_floor - 1'b1;
        end
      end
    end
  end

  // STAGE F3: SHIFT OF THE PROPOSAL
  reg signed  [     T_W-1:0] f3_t16_reg;
  reg                        f3_fallback_reg;
  reg                        f3_secant_reg;
  reg                        f3_guard_reg;
  reg         [ACTION_W-1:0] f3_action_reg;
  wire signed [     T_W-1:0] f2_shift;

  // A probe sits at a whole position, a fallback reads the running minimum as it is.
  assign f2_shift = f2_fallback_reg ? {T_W{1'b0}} : f2_secant_reg ? secant_t16 :
      f2_divide_reg ? vertex_t16 : f2_t16_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      f3_valid_reg <= 1'b0;
    end else if (move) begin
      f3_valid_reg <= f2_valid_reg && f2_done;
    end
  end

  always @(posedge clk) begin
    if (move) begin
      f3_t16_reg      <= f2_shift;
      f3_fallback_reg <= f2_fallback_reg;
      f3_secant_reg   <= f2_secant_reg;
      f3_guard_reg    <= f2_guard_reg;
      f3_action_reg   <= f2_action_reg;
    end
  end

  wire [  TYPE_W-1:0] f3_type;
  wire [RRM_PT_W-1:0] f3_pt;
  wire                f3_bank;
  wire [         3:0] f3_spacing;
  wire [   POS_W-1:0] f3_lo;
  wire                f3_steer;

  assign f3_type    = f3_action_reg[RRM_VACT_TYPE+:TYPE_W];
  assign f3_pt      = f3_action_reg[RRM_VACT_PT+:RRM_PT_W];
  assign f3_bank    = f3_action_reg[RRM_VACT_BANK];
  assign f3_spacing = f3_action_reg[RRM_VACT_SPACING+:RRM_VALLEY_SPACING_W];
  assign f3_lo      = f3_action_reg[RRM_VACT_LO+:POS_W];
  assign f3_steer   = (f3_type == RRM_VACT_STEER);

  // Bracket: a candidate on or past an end moves to the midpoint
  wire signed [T_W-1:0] bpos;
  wire signed [T_W-1:0] bneg;
  wire                  bracket;
  wire signed [T_W-1:0] bracket_lo;
  wire signed [T_W-1:0] bracket_hi;
  wire signed [  T_W:0] bracket_sum;
  wire                  bracket_out;
  wire signed [T_W-1:0] shift_t16;

  assign bpos = f3_action_reg[RRM_VACT_BPOS+:T_W];
  assign bneg = f3_action_reg[RRM_VACT_BNEG+:T_W];
  assign bracket = f3_steer && f3_action_reg[RRM_VACT_BPOS_V] && f3_action_reg[RRM_VACT_BNEG_V];
  assign bracket_lo = (bpos < bneg) ? bpos : bneg;
  assign bracket_hi = (bpos < bneg) ? bneg : bpos;
  assign bracket_sum = $signed({bpos[T_W-1], bpos}) + $signed({bneg[T_W-1], bneg});
  assign bracket_out = bracket && ((f3_t16_reg <= bracket_lo) || (f3_t16_reg >= bracket_hi));
  assign shift_t16 = bracket_out ? bracket_sum[T_W:1] : f3_t16_reg;

  // Level map of the job's bank
  reg [RRM_LEVELS-1:0] level_in_pt;
  reg [RRM_LEVELS*WEIGHT_W-1:0] level_weight;
  reg [RRM_LEVELS*RRM_OFS_W-1:0] level_min;
  reg [RRM_LEVELS*RRM_OFS_W-1:0] level_max;
  integer level;
  integer index;

  always @* begin
    for (level = 0; level < RRM_LEVELS; level = level + 1) begin
      index = level + (f3_bank ? RRM_LEVELS : 0);
      level_in_pt[level] = (lmap_pt[index*RRM_PT_W+:RRM_PT_W] == f3_pt);
      level_weight[level*WEIGHT_W+:WEIGHT_W] = lmap_weight[index*WEIGHT_W+:WEIGHT_W];
      level_min[level*RRM_OFS_W+:RRM_OFS_W] = lmap_min[index*RRM_OFS_W+:RRM_OFS_W];
      level_max[level*RRM_OFS_W+:RRM_OFS_W] = lmap_max[index*RRM_OFS_W+:RRM_OFS_W];
    end
  end

  // Products of the proposal's shift and of the first probe's position, 7 fraction bits
  reg signed [PROD_W-1:0] estimate_product[0:RRM_LEVELS-1];
  reg signed [PROD_W-1:0] probe_product[0:RRM_LEVELS-1];
  wire signed [T_W-1:0] probe_t16;

  assign probe_t16 = $signed(f3_lo) * $signed({1'b0, f3_spacing, 4'b0000});

  always @* begin
    for (level = 0; level < RRM_LEVELS; level = level + 1) begin
      estimate_product[level] = shift_t16 * $signed(level_weight[level*WEIGHT_W+:WEIGHT_W]);
      probe_product[level] = probe_t16 * $signed(level_weight[level*WEIGHT_W+:WEIGHT_W]);
    end
  end

  // STAGE F4: PRODUCTS
  reg signed [PROD_W-1:0] f4_estimate_product_reg[0:RRM_LEVELS-1];
  reg signed [PROD_W-1:0] f4_probe_product_reg[0:RRM_LEVELS-1];
  reg [RRM_LEVELS-1:0] f4_in_pt_reg;
  reg [RRM_LEVELS*RRM_OFS_W-1:0] f4_min_level_reg;
  reg [RRM_LEVELS*RRM_OFS_W-1:0] f4_max_level_reg;
  reg f4_fallback_reg;
  reg signed [T_W-1:0] f4_t16_reg;
  reg f4_secant_reg;
  reg f4_guard_reg;
  reg f4_bracket_reg;
  reg [ACTION_W-1:0] f4_action_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      f4_valid_reg <= 1'b0;
    end else if (move) begin
      f4_valid_reg <= f3_valid_reg;
    end
  end

  integer p;
  always @(posedge clk) begin
    if (move) begin
      for (p = 0; p < RRM_LEVELS; p = p + 1) begin
        f4_estimate_product_reg[p] <= estimate_product[p];
        f4_probe_product_reg[p]    <= probe_product[p];
      end
      f4_in_pt_reg     <= level_in_pt;
      f4_min_level_reg <= level_min;
      f4_max_level_reg <= level_max;
      f4_fallback_reg  <= f3_fallback_reg;
      f4_t16_reg       <= shift_t16;
      f4_secant_reg    <= f3_secant_reg;
      f4_guard_reg     <= f3_guard_reg;
      f4_bracket_reg   <= bracket_out;
      f4_action_reg    <= f3_action_reg;
    end
  end

  wire                     f4_steer;
  wire [RRM_OFFSETS_W-1:0] f4_base;
  wire [RRM_OFFSETS_W-1:0] f4_min;

  assign f4_steer = (f4_action_reg[RRM_VACT_TYPE+:TYPE_W] == RRM_VACT_STEER);
  assign f4_base  = f4_action_reg[RRM_VACT_BASE+:RRM_OFFSETS_W];
  assign f4_min   = f4_action_reg[RRM_VACT_MIN+:RRM_OFFSETS_W];

  // Round, add and clamp
  reg [RRM_OFFSETS_W-1:0] estimate_ofs;
  reg [RRM_LEVELS-1:0] estimate_clamped;
  reg [RRM_OFFSETS_W-1:0] probe_ofs;
  reg [RRM_LEVELS-1:0] first_clamped;
  reg [PROD_W-1:0] magnitude;
  reg signed [SUM_W-1:0] rounded;
  reg signed [SUM_W-1:0] sum;
  reg signed [SUM_W-1:0] low;
  reg signed [SUM_W-1:0] high;
  reg [RRM_OFS_W-1:0] lane_base;

  always @* begin
    estimate_ofs = {RRM_OFFSETS_W{1'b0}};
    estimate_clamped = {RRM_LEVELS{1'b0}};
    probe_ofs = {RRM_OFFSETS_W{1'b0}};
    first_clamped = {RRM_LEVELS{1'b0}};
    for (level = 0; level < RRM_LEVELS; level = level + 1) begin
      low = {
        {(SUM_W - RRM_OFS_W) {f4_min_level_reg[level*RRM_OFS_W+RRM_OFS_W-1]}},
        f4_min_level_reg[level*RRM_OFS_W+:RRM_OFS_W]
      };
      high = {
        {(SUM_W - RRM_OFS_W) {f4_max_level_reg[level*RRM_OFS_W+RRM_OFS_W-1]}},
        f4_max_level_reg[level*RRM_OFS_W+:RRM_OFS_W]
      };

      // Estimate lane
      lane_base = f4_fallback_reg ? f4_min[level*RRM_OFS_W+:RRM_OFS_W] :
          f4_base[level*RRM_OFS_W+:RRM_OFS_W];
      if (f4_estimate_product_reg[level] < 0) begin
        magnitude = (-f4_estimate_product_reg[level]) + 64;
        rounded   = -$signed({2'b00, magnitude[PROD_W-1:7]});
      end else begin
        magnitude = f4_estimate_product_reg[level] + 64;
        rounded   = $signed({2'b00, magnitude[PROD_W-1:7]});
      end
      sum = $signed({{(SUM_W - RRM_OFS_W) {lane_base[RRM_OFS_W-1]}}, lane_base}) + rounded;
      if (!f4_in_pt_reg[level]) begin
        estimate_ofs[level*RRM_OFS_W+:RRM_OFS_W] = f4_base[level*RRM_OFS_W+:RRM_OFS_W];
      end else if (sum < low) begin
        estimate_ofs[level*RRM_OFS_W+:RRM_OFS_W] = low[RRM_OFS_W-1:0];
        estimate_clamped[level] = 1'b1;
      end else if (sum > high) begin
        estimate_ofs[level*RRM_OFS_W+:RRM_OFS_W] = high[RRM_OFS_W-1:0];
        estimate_clamped[level] = 1'b1;
      end else begin
        estimate_ofs[level*RRM_OFS_W+:RRM_OFS_W] = sum[RRM_OFS_W-1:0];
      end

      // Probe lane, the first probe that replaces a steering move that changes
      // no level, from the running minimum
      lane_base = f4_min[level*RRM_OFS_W+:RRM_OFS_W];
      if (f4_probe_product_reg[level] < 0) begin
        magnitude = (-f4_probe_product_reg[level]) + 64;
        rounded   = -$signed({2'b00, magnitude[PROD_W-1:7]});
      end else begin
        magnitude = f4_probe_product_reg[level] + 64;
        rounded   = $signed({2'b00, magnitude[PROD_W-1:7]});
      end
      sum = $signed({{(SUM_W - RRM_OFS_W) {lane_base[RRM_OFS_W-1]}}, lane_base}) + rounded;
      if (!f4_in_pt_reg[level]) begin
        probe_ofs[level*RRM_OFS_W+:RRM_OFS_W] = lane_base;
      end else if (sum < low) begin
        probe_ofs[level*RRM_OFS_W+:RRM_OFS_W] = low[RRM_OFS_W-1:0];
        first_clamped[level] = 1'b1;
      end else if (sum > high) begin
        probe_ofs[level*RRM_OFS_W+:RRM_OFS_W] = high[RRM_OFS_W-1:0];
        first_clamped[level] = 1'b1;
      end else begin
        probe_ofs[level*RRM_OFS_W+:RRM_OFS_W] = sum[RRM_OFS_W-1:0];
      end
    end
  end

  // STAGE F5: OFFSETS
  reg [RRM_OFFSETS_W-1:0] f5_estimate_reg;
  reg [RRM_LEVELS-1:0] f5_clamped_reg;
  reg [RRM_LEVELS-1:0] f5_first_clamped_reg;
  reg [RRM_OFFSETS_W-1:0] f5_probe_reg;
  reg [RRM_LEVELS-1:0] f5_in_pt_reg;
  reg f5_fallback_reg;
  reg signed [T_W-1:0] f5_t16_reg;
  reg f5_secant_reg;
  reg f5_guard_reg;
  reg f5_bracket_reg;
  reg [ACTION_W-1:0] f5_action_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      f5_valid_reg <= 1'b0;
    end else if (move) begin
      f5_valid_reg <= f4_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (move) begin
      f5_estimate_reg      <= estimate_ofs;
      f5_clamped_reg       <= estimate_clamped & f4_in_pt_reg;
      f5_first_clamped_reg <= first_clamped & f4_in_pt_reg;
      f5_probe_reg         <= probe_ofs;
      f5_in_pt_reg         <= f4_in_pt_reg;
      f5_fallback_reg      <= f4_fallback_reg;
      f5_t16_reg           <= f4_t16_reg;
      f5_secant_reg        <= f4_secant_reg;
      f5_guard_reg         <= f4_guard_reg;
      f5_bracket_reg       <= f4_bracket_reg;
      f5_action_reg        <= f4_action_reg;
    end
  end

  wire [       TYPE_W-1:0] f5_type;
  wire                     f5_steer;
  wire [RRM_OFFSETS_W-1:0] f5_last;

  assign f5_type  = f5_action_reg[RRM_VACT_TYPE+:TYPE_W];
  assign f5_steer = (f5_type == RRM_VACT_STEER);
  assign f5_last  = f5_action_reg[RRM_VACT_LAST+:RRM_OFFSETS_W];

  // A steering move that changes no level of the page type gives way to the
  // first probe. An estimate is read even where it equals an earlier read.
  reg [RRM_OFFSETS_W-1:0] read_mask;
  reg no_change;
  reg [1:0] kind;
  reg [RRM_OFFSETS_W-1:0] proposal_ofs;
  reg proposal_clamp;

  always @* begin
    for (level = 0; level < RRM_LEVELS; level = level + 1) begin
      read_mask[level*RRM_OFS_W+:RRM_OFS_W] = {RRM_OFS_W{f5_in_pt_reg[level]}};
    end
    no_change = f5_steer && (((f5_estimate_reg ^ f5_last) & read_mask) == {RRM_OFFSETS_W{1'b0}});
    if ((f5_type == RRM_VACT_PROBE) || f5_steer) begin
      kind = RRM_VPROP_PROBE;
    end else if (f5_type == RRM_VACT_ORPHAN) begin
      kind = RRM_VPROP_NONE;
    end else begin
      kind = RRM_VPROP_FINAL;
    end
    if (no_change) begin
      proposal_ofs   = f5_probe_reg;
      proposal_clamp = |f5_first_clamped_reg;
    end else begin
      proposal_ofs   = f5_estimate_reg;
      proposal_clamp = |f5_clamped_reg;
    end
  end

  // OUTPUT REGISTER AND WRITE-BACK
  reg [    RRM_CTX_W-1:0] out_ctx_reg;
  reg [    RRM_GEN_W-1:0] out_gen_reg;
  reg [              1:0] out_kind_reg;
  reg [RRM_OFFSETS_W-1:0] out_offsets_reg;
  reg                     out_clamp_reg;
  reg                     out_fallback_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (move) begin
      out_valid_reg <= f5_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (move) begin
      out_ctx_reg      <= f5_action_reg[RRM_VACT_CTX+:RRM_CTX_W];
      out_gen_reg      <= f5_action_reg[RRM_VACT_GEN+:RRM_GEN_W];
      out_kind_reg     <= kind;
      out_offsets_reg  <= proposal_ofs;
      out_clamp_reg    <= proposal_clamp;
      out_fallback_reg <= f5_fallback_reg;
    end
  end

  assign wb_valid       = move && f5_valid_reg;
  assign wb_ctx         = f5_action_reg[RRM_VACT_CTX+:RRM_CTX_W];
  assign wb_probe       = !f5_steer || no_change;
  assign wb_side        = f5_steer ? f5_action_reg[RRM_VACT_SIDE] : !f5_t16_reg[T_W-1];
  assign wb_t           = f5_t16_reg;

  assign vprop_valid    = out_valid_reg;
  assign vprop_ctx      = out_ctx_reg;
  assign vprop_gen      = out_gen_reg;
  assign vprop_kind     = out_kind_reg;
  assign vprop_offsets  = out_offsets_reg;
  assign vprop_clamp    = out_clamp_reg;
  assign vprop_fallback = out_fallback_reg;

  // Flags read by the bound checker
  wire unused_ok = ^{magnitude[6:0], bracket_sum[0], f5_secant_reg, f5_guard_reg, f5_bracket_reg, f3_steer,
                     f4_steer};

endmodule
