// Valley fit engine: vertex division, offsets of a probe or estimate, clamp and the already-read check.
`include "rrm_widths.vh"

module rrm_valley_fit #(
    parameter integer ACTION_W = 292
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
    input wire [         2*`RRM_LEVELS*4-1:0] lmap_weight,

    // VALLEY PROPOSALS
    output wire                         vprop_valid,
    input  wire                         vprop_ready,
    output wire [       `RRM_CTX_W-1:0] vprop_ctx,
    output wire [       `RRM_GEN_W-1:0] vprop_gen,
    output wire [`RRM_VPROP_KIND_W-1:0] vprop_kind,
    output wire [   `RRM_OFFSETS_W-1:0] vprop_offsets,
    output wire                         vprop_clamp,
    output wire                         vprop_fallback
);

  `include "rrm_defs.vh"

  localparam integer POS_W = 4;
  localparam integer WEIGHT_W = RRM_LMAP_WEIGHT_W;
  localparam integer T_W = 13;  // shift in 1/16 spacing units, signed
  localparam integer PROD_W = T_W + WEIGHT_W;
  localparam integer SUM_W = 13;
  localparam integer CAND = 6;  // sampled positions lo to lo + 5
  localparam integer QUOT_W = 7;  // quotient is at most 8 * spacing
  localparam integer NUM_W = 24;
  localparam integer DEN_W = 17;

  // ACTION FIELDS
  localparam integer A_CTX = 0;
  localparam integer A_GEN = A_CTX + RRM_CTX_W;
  localparam integer A_TYPE = A_GEN + RRM_GEN_W;
  localparam integer A_PT = A_TYPE + 2;
  localparam integer A_BANK = A_PT + RRM_PT_W;
  localparam integer A_SPACING = A_BANK + 1;
  localparam integer A_POS = A_SPACING + RRM_VALLEY_SPACING_W;
  localparam integer A_LO = A_POS + POS_W;
  localparam integer A_HI = A_LO + POS_W;
  localparam integer A_MMINUS = A_HI + POS_W;
  localparam integer A_MCENTRE = A_MMINUS + RRM_METRIC_W;
  localparam integer A_MPLUS = A_MCENTRE + RRM_METRIC_W;
  localparam integer A_BASE = A_MPLUS + RRM_METRIC_W;
  localparam integer A_MIN = A_BASE + RRM_OFFSETS_W;

  localparam [1:0] ACT_PROBE = 2'd0;
  localparam [1:0] ACT_FIT = 2'd1;
  localparam [1:0] ACT_ORPHAN = 2'd3;

  // STAGE CONTROL
  reg  f1_valid_reg;
  reg  f2_valid_reg;
  reg  f3_valid_reg;
  reg  f4_valid_reg;
  reg  f5_valid_reg;
  reg  out_valid_reg;
  wire move;
  wire f2_done;
  wire f2_take;
  wire f1_take;

  assign move         = !out_valid_reg || vprop_ready;
  assign f2_take      = !f2_valid_reg || (f2_done && move);
  assign f1_take      = !f1_valid_reg || f2_take;
  assign action_ready = f1_take;

  // STAGE F1: ACTION
  reg [    RRM_CTX_W-1:0] f1_ctx_reg;
  reg [    RRM_GEN_W-1:0] f1_gen_reg;
  reg [              1:0] f1_type_reg;
  reg [     RRM_PT_W-1:0] f1_pt_reg;
  reg                     f1_bank_reg;
  reg [              3:0] f1_spacing_reg;
  reg [        POS_W-1:0] f1_pos_reg;
  reg [        POS_W-1:0] f1_lo_reg;
  reg [        POS_W-1:0] f1_hi_reg;
  reg [ RRM_METRIC_W-1:0] f1_mminus_reg;
  reg [ RRM_METRIC_W-1:0] f1_mcentre_reg;
  reg [ RRM_METRIC_W-1:0] f1_mplus_reg;
  reg [RRM_OFFSETS_W-1:0] f1_base_reg;
  reg [RRM_OFFSETS_W-1:0] f1_min_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      f1_valid_reg <= 1'b0;
    end else if (f1_take) begin
      f1_valid_reg <= action_valid;
    end
  end

  always @(posedge clk) begin
    if (f1_take) begin
      f1_ctx_reg     <= action_data[A_CTX+:RRM_CTX_W];
      f1_gen_reg     <= action_data[A_GEN+:RRM_GEN_W];
      f1_type_reg    <= action_data[A_TYPE+:2];
      f1_pt_reg      <= action_data[A_PT+:RRM_PT_W];
      f1_bank_reg    <= action_data[A_BANK];
      f1_spacing_reg <= action_data[A_SPACING+:RRM_VALLEY_SPACING_W];
      f1_pos_reg     <= action_data[A_POS+:POS_W];
      f1_lo_reg      <= action_data[A_LO+:POS_W];
      f1_hi_reg      <= action_data[A_HI+:POS_W];
      f1_mminus_reg  <= action_data[A_MMINUS+:RRM_METRIC_W];
      f1_mcentre_reg <= action_data[A_MCENTRE+:RRM_METRIC_W];
      f1_mplus_reg   <= action_data[A_MPLUS+:RRM_METRIC_W];
      f1_base_reg    <= action_data[A_BASE+:RRM_OFFSETS_W];
      f1_min_reg     <= action_data[A_MIN+:RRM_OFFSETS_W];
    end
  end

  // Differences and numerator
  wire signed [RRM_METRIC_W:0] diff;
  wire signed [RRM_METRIC_W+1:0] curvature;
  wire [RRM_METRIC_W-1:0] diff_abs;
  wire convex;
  wire [RRM_METRIC_W+3:0] scaled;
  wire [NUM_W-1:0] numerator;
  wire signed [T_W-1:0] centre_t16;

  assign diff = $signed({1'b0, f1_mminus_reg}) - $signed({1'b0, f1_mplus_reg});
  assign curvature = $signed(
      {2'b00, f1_mminus_reg}
  ) + $signed(
      {2'b00, f1_mplus_reg}
  ) - $signed(
      {1'b0, f1_mcentre_reg, 1'b0}
  );
  assign diff_abs = diff[RRM_METRIC_W] ? (~diff[RRM_METRIC_W-1:0] + 1'b1) : diff[RRM_METRIC_W-1:0];
  assign convex = (f1_type_reg == ACT_FIT) && !curvature[RRM_METRIC_W+1] &&
      (curvature != {(RRM_METRIC_W + 2) {1'b0}});
  assign scaled = diff_abs * f1_spacing_reg;
  assign numerator = {1'b0, scaled, 3'b000};
  assign centre_t16 = $signed(f1_pos_reg) * $signed({1'b0, f1_spacing_reg, 4'b0000});

  // STAGE F2: DIVIDER
  // The quotient fits in 7 bits because |diff| never exceeds the curvature, so
  // one restoring step per cycle finishes in 7 cycles.
  reg        [        NUM_W-1:0] f2_rem_reg;
  reg        [ DEN_W+QUOT_W-2:0] f2_den_shift_reg;
  reg        [        DEN_W-1:0] f2_den_reg;
  reg        [       QUOT_W-1:0] f2_quot_reg;
  reg        [              2:0] f2_steps_reg;
  reg                            f2_divide_reg;
  reg                            f2_negative_reg;
  reg signed [          T_W-1:0] f2_t16_reg;
  reg                            f2_fallback_reg;
  reg        [              1:0] f2_type_reg;
  reg        [    RRM_CTX_W-1:0] f2_ctx_reg;
  reg        [    RRM_GEN_W-1:0] f2_gen_reg;
  reg        [     RRM_PT_W-1:0] f2_pt_reg;
  reg                            f2_bank_reg;
  reg        [              3:0] f2_spacing_reg;
  reg        [        POS_W-1:0] f2_lo_reg;
  reg        [        POS_W-1:0] f2_hi_reg;
  reg        [RRM_OFFSETS_W-1:0] f2_base_reg;
  reg        [RRM_OFFSETS_W-1:0] f2_min_reg;
  wire                           rem_fits;

  assign f2_done  = !f2_divide_reg || (f2_steps_reg == 3'd0);
  assign rem_fits = ({1'b0, f2_den_shift_reg} <= f2_rem_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      f2_valid_reg  <= 1'b0;
      f2_divide_reg <= 1'b0;
      f2_steps_reg  <= 3'd0;
    end else if (f2_take) begin
      f2_valid_reg  <= f1_valid_reg;
      f2_divide_reg <= f1_valid_reg && convex;
      f2_steps_reg  <= QUOT_W[2:0];
    end else if (!f2_done) begin
      f2_steps_reg <= f2_steps_reg - 3'd1;
    end
  end

  always @(posedge clk) begin
    if (f2_take) begin
      f2_rem_reg       <= numerator;
      f2_den_shift_reg <= {curvature[DEN_W-1:0], {(QUOT_W - 1) {1'b0}}};
      f2_den_reg       <= curvature[DEN_W-1:0];
      f2_quot_reg      <= {QUOT_W{1'b0}};
      f2_negative_reg  <= diff[RRM_METRIC_W];
      f2_t16_reg       <= centre_t16;
      f2_fallback_reg  <= (f1_type_reg != ACT_PROBE) && !convex;
      f2_type_reg      <= f1_type_reg;
      f2_ctx_reg       <= f1_ctx_reg;
      f2_gen_reg       <= f1_gen_reg;
      f2_pt_reg        <= f1_pt_reg;
      f2_bank_reg      <= f1_bank_reg;
      f2_spacing_reg   <= f1_spacing_reg;
      f2_lo_reg        <= f1_lo_reg;
      f2_hi_reg        <= f1_hi_reg;
      f2_base_reg      <= f1_base_reg;
      f2_min_reg       <= f1_min_reg;
    end else if (!f2_done) begin
      if (rem_fits) begin
        f2_rem_reg <= f2_rem_reg - {1'b0, f2_den_shift_reg};
      end
      f2_quot_reg      <= {f2_quot_reg[QUOT_W-2:0], rem_fits};
      f2_den_shift_reg <= f2_den_shift_reg >> 1;
    end
  end

  // Vertex in 1/16 spacing units, halves away from zero
  wire signed [T_W-1:0] quot_signed;
  wire signed [T_W-1:0] vertex_floor;
  wire [NUM_W:0] rem_twice;
  wire rem_zero;
  wire rem_half;
  wire rem_above;
  wire vertex_nonneg;
  wire vertex_nonpos;
  reg signed [T_W-1:0] vertex_t16;

  assign quot_signed = $signed({{(T_W - QUOT_W) {1'b0}}, f2_quot_reg});
  assign vertex_floor = f2_negative_reg ? f2_t16_reg - quot_signed : f2_t16_reg + quot_signed;
  assign rem_twice = {f2_rem_reg, 1'b0};
  assign rem_zero = (f2_rem_reg == {NUM_W{1'b0}});
  assign rem_half = (rem_twice == {{(NUM_W + 1 - DEN_W) {1'b0}}, f2_den_reg});
  assign rem_above = (rem_twice > {{(NUM_W + 1 - DEN_W) {1'b0}}, f2_den_reg});
  assign vertex_nonneg = !vertex_floor[T_W-1];
  assign vertex_nonpos = vertex_floor[T_W-1] || (vertex_floor == {T_W{1'b0}});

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

  // STAGE F3: SHIFT OF THE ESTIMATE
  reg signed  [          T_W-1:0] f3_t16_reg;
  reg                             f3_fallback_reg;
  reg         [              1:0] f3_type_reg;
  reg         [    RRM_CTX_W-1:0] f3_ctx_reg;
  reg         [    RRM_GEN_W-1:0] f3_gen_reg;
  reg         [     RRM_PT_W-1:0] f3_pt_reg;
  reg                             f3_bank_reg;
  reg         [              3:0] f3_spacing_reg;
  reg         [        POS_W-1:0] f3_lo_reg;
  reg         [        POS_W-1:0] f3_hi_reg;
  reg         [RRM_OFFSETS_W-1:0] f3_base_reg;
  reg         [RRM_OFFSETS_W-1:0] f3_min_reg;
  wire signed [          T_W-1:0] f2_shift;

  // A probe sits at a whole position, a fallback reads the running minimum as it is.
  assign f2_shift = f2_fallback_reg ? {T_W{1'b0}} : f2_divide_reg ? vertex_t16 : f2_t16_reg;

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
      f3_type_reg     <= f2_type_reg;
      f3_ctx_reg      <= f2_ctx_reg;
      f3_gen_reg      <= f2_gen_reg;
      f3_pt_reg       <= f2_pt_reg;
      f3_bank_reg     <= f2_bank_reg;
      f3_spacing_reg  <= f2_spacing_reg;
      f3_lo_reg       <= f2_lo_reg;
      f3_hi_reg       <= f2_hi_reg;
      f3_base_reg     <= f2_base_reg;
      f3_min_reg      <= f2_min_reg;
    end
  end

  // Level map of the job's bank
  reg [RRM_LEVELS-1:0] level_in_pt;
  reg [RRM_LEVELS*WEIGHT_W-1:0] level_weight;
  reg [RRM_LEVELS*RRM_OFS_W-1:0] level_min;
  reg [RRM_LEVELS*RRM_OFS_W-1:0] level_max;
  integer level;
  integer index;

  always @* begin
    for (level = 0; level < RRM_LEVELS; level = level + 1) begin
      index = level + (f3_bank_reg ? RRM_LEVELS : 0);
      level_in_pt[level] = (lmap_pt[index*RRM_PT_W+:RRM_PT_W] == f3_pt_reg);
      level_weight[level*WEIGHT_W+:WEIGHT_W] = lmap_weight[index*WEIGHT_W+:WEIGHT_W];
      level_min[level*RRM_OFS_W+:RRM_OFS_W] = lmap_min[index*RRM_OFS_W+:RRM_OFS_W];
      level_max[level*RRM_OFS_W+:RRM_OFS_W] = lmap_max[index*RRM_OFS_W+:RRM_OFS_W];
    end
  end

  // Products of the estimate and of every sampled position
  reg signed [PROD_W-1:0] estimate_product[0:RRM_LEVELS-1];
  reg signed [SUM_W-1:0] sampled_product[0:CAND*RRM_LEVELS-1];
  reg [CAND-1:0] sampled_valid;
  reg signed [POS_W:0] position;
  reg signed [9:0] position_t;
  integer cand;

  always @* begin
    for (cand = 0; cand < CAND; cand = cand + 1) begin
      position = $signed({f3_lo_reg[POS_W-1], f3_lo_reg}) + $signed({1'b0, cand[POS_W-1:0]});
      position_t = position * $signed({1'b0, f3_spacing_reg});
      sampled_valid[cand] = (f3_type_reg != ACT_PROBE) && (f3_type_reg != ACT_ORPHAN) &&
          (position <= $signed({f3_hi_reg[POS_W-1], f3_hi_reg})) && (position != 0);
      for (level = 0; level < RRM_LEVELS; level = level + 1) begin
        sampled_product[cand*RRM_LEVELS+level] = position_t *
            $signed(level_weight[level*WEIGHT_W+:WEIGHT_W]);
      end
    end
    for (level = 0; level < RRM_LEVELS; level = level + 1) begin
      estimate_product[level] = f3_t16_reg * $signed(level_weight[level*WEIGHT_W+:WEIGHT_W]);
    end
  end

  // STAGE F4: PRODUCTS
  reg signed [PROD_W-1:0] f4_estimate_product_reg[0:RRM_LEVELS-1];
  reg signed [SUM_W-1:0] f4_sampled_product_reg[0:CAND*RRM_LEVELS-1];
  reg [CAND-1:0] f4_sampled_valid_reg;
  reg [RRM_LEVELS-1:0] f4_in_pt_reg;
  reg [RRM_LEVELS*RRM_OFS_W-1:0] f4_min_level_reg;
  reg [RRM_LEVELS*RRM_OFS_W-1:0] f4_max_level_reg;
  reg f4_fallback_reg;
  reg [1:0] f4_type_reg;
  reg [RRM_CTX_W-1:0] f4_ctx_reg;
  reg [RRM_GEN_W-1:0] f4_gen_reg;
  reg [RRM_OFFSETS_W-1:0] f4_base_reg;
  reg [RRM_OFFSETS_W-1:0] f4_min_reg;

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
      end
      for (p = 0; p < CAND * RRM_LEVELS; p = p + 1) begin
        f4_sampled_product_reg[p] <= sampled_product[p];
      end
      f4_sampled_valid_reg <= sampled_valid;
      f4_in_pt_reg         <= level_in_pt;
      f4_min_level_reg     <= level_min;
      f4_max_level_reg     <= level_max;
      f4_fallback_reg      <= f3_fallback_reg;
      f4_type_reg          <= f3_type_reg;
      f4_ctx_reg           <= f3_ctx_reg;
      f4_gen_reg           <= f3_gen_reg;
      f4_base_reg          <= f3_base_reg;
      f4_min_reg           <= f3_min_reg;
    end
  end

  // Round, add and clamp
  reg [RRM_OFFSETS_W-1:0] estimate_ofs;
  reg [RRM_LEVELS-1:0] estimate_clamped;
  reg [CAND*RRM_OFFSETS_W-1:0] sampled_ofs;
  reg signed [PROD_W-1:0] magnitude;
  reg signed [SUM_W-1:0] rounded;
  reg signed [SUM_W-1:0] sum;
  reg signed [SUM_W-1:0] low;
  reg signed [SUM_W-1:0] high;
  reg [RRM_OFS_W-1:0] lane_base;

  always @* begin
    estimate_ofs = {RRM_OFFSETS_W{1'b0}};
    estimate_clamped = {RRM_LEVELS{1'b0}};
    sampled_ofs = {(CAND * RRM_OFFSETS_W) {1'b0}};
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
      lane_base = f4_fallback_reg ? f4_min_reg[level*RRM_OFS_W+:RRM_OFS_W] :
          f4_base_reg[level*RRM_OFS_W+:RRM_OFS_W];
      if (f4_estimate_product_reg[level] < 0) begin
        magnitude = (-f4_estimate_product_reg[level]) + 8;
        rounded   = -$signed(magnitude[PROD_W-1:4]);
      end else begin
        magnitude = f4_estimate_product_reg[level] + 8;
        rounded   = $signed(magnitude[PROD_W-1:4]);
      end
      sum = $signed({{(SUM_W - RRM_OFS_W) {lane_base[RRM_OFS_W-1]}}, lane_base}) + rounded;
      if (!f4_in_pt_reg[level]) begin
        estimate_ofs[level*RRM_OFS_W+:RRM_OFS_W] = f4_base_reg[level*RRM_OFS_W+:RRM_OFS_W];
      end else if (sum < low) begin
        estimate_ofs[level*RRM_OFS_W+:RRM_OFS_W] = low[RRM_OFS_W-1:0];
        estimate_clamped[level] = 1'b1;
      end else if (sum > high) begin
        estimate_ofs[level*RRM_OFS_W+:RRM_OFS_W] = high[RRM_OFS_W-1:0];
        estimate_clamped[level] = 1'b1;
      end else begin
        estimate_ofs[level*RRM_OFS_W+:RRM_OFS_W] = sum[RRM_OFS_W-1:0];
      end

      // Sampled lanes
      lane_base = f4_base_reg[level*RRM_OFS_W+:RRM_OFS_W];
      for (cand = 0; cand < CAND; cand = cand + 1) begin
        sum = $signed({{(SUM_W - RRM_OFS_W) {lane_base[RRM_OFS_W-1]}}, lane_base}) +
            f4_sampled_product_reg[cand*RRM_LEVELS+level];
        if (sum < low) begin
          sampled_ofs[cand*RRM_OFFSETS_W+level*RRM_OFS_W+:RRM_OFS_W] = low[RRM_OFS_W-1:0];
        end else if (sum > high) begin
          sampled_ofs[cand*RRM_OFFSETS_W+level*RRM_OFS_W+:RRM_OFS_W] = high[RRM_OFS_W-1:0];
        end else begin
          sampled_ofs[cand*RRM_OFFSETS_W+level*RRM_OFS_W+:RRM_OFS_W] = sum[RRM_OFS_W-1:0];
        end
      end
    end
  end

  // STAGE F5: OFFSETS
  reg [RRM_OFFSETS_W-1:0] f5_estimate_reg;
  reg [RRM_LEVELS-1:0] f5_clamped_reg;
  reg [CAND*RRM_OFFSETS_W-1:0] f5_sampled_reg;
  reg [CAND-1:0] f5_sampled_valid_reg;
  reg [RRM_LEVELS-1:0] f5_in_pt_reg;
  reg f5_fallback_reg;
  reg [1:0] f5_type_reg;
  reg [RRM_CTX_W-1:0] f5_ctx_reg;
  reg [RRM_GEN_W-1:0] f5_gen_reg;
  reg [RRM_OFFSETS_W-1:0] f5_base_reg;
  reg [RRM_OFFSETS_W-1:0] f5_min_reg;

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
      f5_sampled_reg       <= sampled_ofs;
      f5_sampled_valid_reg <= f4_sampled_valid_reg;
      f5_in_pt_reg         <= f4_in_pt_reg;
      f5_fallback_reg      <= f4_fallback_reg;
      f5_type_reg          <= f4_type_reg;
      f5_ctx_reg           <= f4_ctx_reg;
      f5_gen_reg           <= f4_gen_reg;
      f5_base_reg          <= f4_base_reg;
      f5_min_reg           <= f4_min_reg;
    end
  end

  // Already-read check over the levels that are read
  reg [RRM_OFFSETS_W-1:0] read_mask;
  reg [CAND-1:0] equal_sampled;
  reg equal_base;
  reg equal_min;
  reg already_read;
  reg [1:0] kind;

  always @* begin
    for (level = 0; level < RRM_LEVELS; level = level + 1) begin
      read_mask[level*RRM_OFS_W+:RRM_OFS_W] = {RRM_OFS_W{f5_in_pt_reg[level]}};
    end
    equal_base = ((f5_estimate_reg ^ f5_base_reg) & read_mask) == {RRM_OFFSETS_W{1'b0}};
    equal_min  = ((f5_estimate_reg ^ f5_min_reg) & read_mask) == {RRM_OFFSETS_W{1'b0}};
    for (cand = 0; cand < CAND; cand = cand + 1) begin
      equal_sampled[cand] = f5_sampled_valid_reg[cand] &&
          (((f5_estimate_reg ^ f5_sampled_reg[cand*RRM_OFFSETS_W+:RRM_OFFSETS_W]) & read_mask) ==
           {RRM_OFFSETS_W{1'b0}});
    end
    already_read = equal_base || equal_min || (|equal_sampled);
    if (f5_type_reg == ACT_PROBE) begin
      kind = RRM_VPROP_PROBE;
    end else if ((f5_type_reg == ACT_ORPHAN) || already_read) begin
      kind = RRM_VPROP_NONE;
    end else begin
      kind = RRM_VPROP_FINAL;
    end
  end

  // OUTPUT REGISTER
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
      out_ctx_reg      <= f5_ctx_reg;
      out_gen_reg      <= f5_gen_reg;
      out_kind_reg     <= kind;
      out_offsets_reg  <= f5_estimate_reg;
      out_clamp_reg    <= |f5_clamped_reg;
      out_fallback_reg <= f5_fallback_reg;
    end
  end

  assign vprop_valid    = out_valid_reg;
  assign vprop_ctx      = out_ctx_reg;
  assign vprop_gen      = out_gen_reg;
  assign vprop_kind     = out_kind_reg;
  assign vprop_offsets  = out_offsets_reg;
  assign vprop_clamp    = out_clamp_reg;
  assign vprop_fallback = out_fallback_reg;

  wire unused_ok = ^magnitude[3:0];

endmodule
