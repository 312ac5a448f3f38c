// Committed register state of intake, three register stages behind the register file.
`include "rrm_widths.vh"

module rrm_intake_state #(
    parameter integer CENTRES_W = 4 * (`RRM_ZONE_REG_W + 1),
    parameter integer ODDS_W = 3 * (1 << (`RRM_INTERP_T_W - 1)) * (`RRM_ZONE_REG_W + 1 + `RRM_INTERP_T_W)
) (
    input wire clk,
    input wire rst_n,

    // REGISTER OUTPUTS
    input wire [`RRM_ZONE_REG_W-1:0] cfg_zone0,
    input wire [`RRM_ZONE_REG_W-1:0] cfg_zone1,
    input wire [`RRM_ZONE_REG_W-1:0] cfg_zone2,
    input wire [`RRM_ZONE_REG_W-1:0] cfg_wl_last,
    input wire                       cfg_interp_enable,
    input wire                       cfg_interp_edge,
    input wire [    `RRM_CONF_W-1:0] cfg_interp_min_conf,
    input wire                       cfg_temp_enable,
    input wire [    `RRM_TEMP_W-1:0] cfg_temp_ref,

    // COMMITTED STATE
    output wire [3*`RRM_ZONE_REG_W-1:0] committed_bounds,
    output wire                         committed_enable,
    output wire                         committed_edge,
    output wire [      `RRM_CONF_W-1:0] committed_min_conf,
    output wire [        CENTRES_W-1:0] committed_centres,
    output wire [                  2:0] committed_pair_ok,
    output wire [           ODDS_W-1:0] committed_odds,
    output wire                         committed_temp_enable,
    output wire [      `RRM_TEMP_W-1:0] committed_temp_ref
);

  `include "rrm_defs.vh"

  // ZONE GEOMETRY
  localparam integer BOUND_W = `RRM_ZONE_REG_W;
  localparam integer SUM_W = BOUND_W + 2;  // first plus last wordline, signed
  localparam integer CENTRE_W = SUM_W - 1;  // signed
  localparam integer DIST_W = BOUND_W + 1;
  localparam integer T_W = RRM_INTERP_T_W;
  localparam integer SCALED_W = DIST_W + T_W;
  localparam integer STEP_COUNT = (1 << T_W) - 1;
  localparam integer ODD_COUNT = (STEP_COUNT + 1) / 2;
  localparam integer ZONE_COUNT = 4;
  localparam integer PAIR_COUNT = ZONE_COUNT - 1;
  localparam integer ODD_BITS = ODD_COUNT * SCALED_W;

  // The committed state resets to the register file's reset values, so it is
  // valid in the first cycle after a reset of any length. Keep these in step with
  // the register file.
  localparam integer ZONE0_RESET = 192;
  localparam integer ZONE1_RESET = 384;
  localparam integer ZONE2_RESET = 576;
  localparam integer WL_LAST_RESET = RRM_WL_LAST_RESET;
  localparam ENABLE_RESET = RRM_INTERP_CFG_RESET[RRM_INTERP_ENABLE_BIT];
  localparam EDGE_RESET = RRM_INTERP_CFG_RESET[RRM_INTERP_EDGE_BIT];
  localparam [RRM_CONF_W-1:0] MIN_CONF_RESET =
      RRM_INTERP_CFG_RESET[RRM_INTERP_MIN_CONF_LSB+:RRM_CONF_W];
  localparam TEMP_ENABLE_RESET = RRM_TEMP_CFG_RESET[RRM_TEMP_ENABLE_BIT];
  localparam [RRM_TEMP_W-1:0] TEMP_REF_RESET = RRM_TEMP_CFG_RESET[RRM_TEMP_REF_LSB+:RRM_TEMP_W];
  localparam integer SUM0_RESET = ZONE0_RESET - 1;
  localparam integer SUM1_RESET = ZONE0_RESET + ZONE1_RESET - 1;
  localparam integer SUM2_RESET = ZONE1_RESET + ZONE2_RESET - 1;
  localparam integer SUM3_RESET = ZONE2_RESET + WL_LAST_RESET;
  localparam integer CENTRE0_RESET = SUM0_RESET >>> 1;
  localparam integer CENTRE1_RESET = SUM1_RESET >>> 1;
  localparam integer CENTRE2_RESET = SUM2_RESET >>> 1;
  localparam integer CENTRE3_RESET = SUM3_RESET >>> 1;
  localparam integer DIST0_RESET = CENTRE1_RESET - CENTRE0_RESET;
  localparam integer DIST1_RESET = CENTRE2_RESET - CENTRE1_RESET;
  localparam integer DIST2_RESET = CENTRE3_RESET - CENTRE2_RESET;
  localparam [3*BOUND_W-1:0] BOUNDS_RESET = {
    ZONE2_RESET[BOUND_W-1:0], ZONE1_RESET[BOUND_W-1:0], ZONE0_RESET[BOUND_W-1:0]
  };
  localparam [ZONE_COUNT-1:0] EMPTY_RESET = {
    WL_LAST_RESET < ZONE2_RESET,
    ZONE2_RESET <= ZONE1_RESET,
    ZONE1_RESET <= ZONE0_RESET,
    ZONE0_RESET == 0
  };
  localparam [ZONE_COUNT*CENTRE_W-1:0] CENTRES_RESET = {
    CENTRE3_RESET[CENTRE_W-1:0],
    CENTRE2_RESET[CENTRE_W-1:0],
    CENTRE1_RESET[CENTRE_W-1:0],
    CENTRE0_RESET[CENTRE_W-1:0]
  };
  localparam [PAIR_COUNT*DIST_W-1:0] DISTS_RESET = {
    DIST2_RESET[DIST_W-1:0], DIST1_RESET[DIST_W-1:0], DIST0_RESET[DIST_W-1:0]
  };
  localparam [PAIR_COUNT-1:0] PAIR_OK_RESET = {
    !EMPTY_RESET[2] && !EMPTY_RESET[3] && (DIST2_RESET > 0),
    !EMPTY_RESET[1] && !EMPTY_RESET[2] && (DIST1_RESET > 0),
    !EMPTY_RESET[0] && !EMPTY_RESET[1] && (DIST0_RESET > 0)
  };

  // STAGE REGISTERS
  // The boundaries, WL_LAST, INTERP_CFG and TEMP_CFG pass three register stages,
  // and every field takes all three, so a request sees one register state from the
  // fourth cycle after the write on. Stage 1 forms the centres and empty zones,
  // stage 2 the pair distances, stage 3 the odd multiples of each distance.
  reg  [          3*BOUND_W-1:0] bounds_s1_reg;
  reg                            enable_s1_reg;
  reg                            edge_s1_reg;
  reg  [         RRM_CONF_W-1:0] min_conf_s1_reg;
  reg  [ZONE_COUNT*CENTRE_W-1:0] centres_s1_reg;
  reg  [         ZONE_COUNT-1:0] empty_s1_reg;
  reg                            temp_enable_s1_reg;
  reg  [         RRM_TEMP_W-1:0] temp_ref_s1_reg;

  reg  [          3*BOUND_W-1:0] bounds_s2_reg;
  reg                            enable_s2_reg;
  reg                            edge_s2_reg;
  reg  [         RRM_CONF_W-1:0] min_conf_s2_reg;
  reg  [ZONE_COUNT*CENTRE_W-1:0] centres_s2_reg;
  reg  [  PAIR_COUNT*DIST_W-1:0] dists_s2_reg;
  reg  [         PAIR_COUNT-1:0] pair_ok_s2_reg;
  reg                            temp_enable_s2_reg;
  reg  [         RRM_TEMP_W-1:0] temp_ref_s2_reg;

  reg  [          3*BOUND_W-1:0] bounds_reg;
  reg                            enable_reg;
  reg                            edge_reg;
  reg  [         RRM_CONF_W-1:0] min_conf_reg;
  reg  [ZONE_COUNT*CENTRE_W-1:0] centres_reg;
  reg  [         PAIR_COUNT-1:0] pair_ok_reg;
  reg  [PAIR_COUNT*ODD_BITS-1:0] odds_reg;  // distance times 1, 3, 5 to 15
  reg                            temp_enable_reg;
  reg  [         RRM_TEMP_W-1:0] temp_ref_reg;

  // STAGE 1
  wire [          3*BOUND_W-1:0] cfg_bounds;
  wire [ZONE_COUNT*CENTRE_W-1:0] centres;
  wire [         ZONE_COUNT-1:0] empty;

  assign cfg_bounds = {cfg_zone2, cfg_zone1, cfg_zone0};

  genvar zone_index;
  generate
    for (zone_index = 0; zone_index < ZONE_COUNT; zone_index = zone_index + 1) begin : g_zone
      wire [SUM_W-1:0] first;
      wire [SUM_W-1:0] last;
      wire [SUM_W-1:0] sum;

      if (zone_index == 0) begin : g_first_zero
        assign first = {SUM_W{1'b0}};
      end else begin : g_first_bound
        assign first = {2'b00, cfg_bounds[(zone_index-1)*BOUND_W+:BOUND_W]};
      end

      if (zone_index == ZONE_COUNT - 1) begin : g_last_wl
        assign last = {2'b00, cfg_wl_last};
      end else begin : g_last_bound
        assign last = {2'b00, cfg_bounds[zone_index*BOUND_W+:BOUND_W]} - 1'b1;
      end

      // Halving toward minus infinity drops the lowest bit of the signed sum.
      assign sum = first + last;
      assign centres[zone_index*CENTRE_W+:CENTRE_W] = sum[SUM_W-1:1];
      wire unused_half = sum[0];
      assign empty[zone_index] = ($signed(last) < $signed(first));
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      bounds_s1_reg      <= BOUNDS_RESET;
      enable_s1_reg      <= ENABLE_RESET;
      edge_s1_reg        <= EDGE_RESET;
      min_conf_s1_reg    <= MIN_CONF_RESET;
      centres_s1_reg     <= CENTRES_RESET;
      empty_s1_reg       <= EMPTY_RESET;
      temp_enable_s1_reg <= TEMP_ENABLE_RESET;
      temp_ref_s1_reg    <= TEMP_REF_RESET;
    end else begin
      bounds_s1_reg      <= cfg_bounds;
      enable_s1_reg      <= cfg_interp_enable;
      edge_s1_reg        <= cfg_interp_edge;
      min_conf_s1_reg    <= cfg_interp_min_conf;
      centres_s1_reg     <= centres;
      empty_s1_reg       <= empty;
      temp_enable_s1_reg <= cfg_temp_enable;
      temp_ref_s1_reg    <= cfg_temp_ref;
    end
  end

  // STAGE 2
  // Both zones of a pair non-empty place the upper centre above the lower, so the
  // positive difference is the distance.
  wire [PAIR_COUNT*DIST_W-1:0] dists;
  wire [PAIR_COUNT-1:0] pair_ok;

  genvar pair_index;
  generate
    for (pair_index = 0; pair_index < PAIR_COUNT; pair_index = pair_index + 1) begin : g_pair
      wire [CENTRE_W:0] lower;
      wire [CENTRE_W:0] upper;
      wire [CENTRE_W:0] difference;

      assign lower = {
        centres_s1_reg[(pair_index+1)*CENTRE_W-1], centres_s1_reg[pair_index*CENTRE_W+:CENTRE_W]
      };
      assign upper = {
        centres_s1_reg[(pair_index+2)*CENTRE_W-1], centres_s1_reg[(pair_index+1)*CENTRE_W+:CENTRE_W]
      };
      assign difference = upper - lower;
      assign dists[pair_index*DIST_W+:DIST_W] = difference[DIST_W-1:0];
      assign pair_ok[pair_index] = !empty_s1_reg[pair_index] && !empty_s1_reg[pair_index+1] &&
                                   !difference[CENTRE_W] && (difference != {(CENTRE_W + 1) {1'b0}});
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      bounds_s2_reg      <= BOUNDS_RESET;
      enable_s2_reg      <= ENABLE_RESET;
      edge_s2_reg        <= EDGE_RESET;
      min_conf_s2_reg    <= MIN_CONF_RESET;
      centres_s2_reg     <= CENTRES_RESET;
      dists_s2_reg       <= DISTS_RESET;
      pair_ok_s2_reg     <= PAIR_OK_RESET;
      temp_enable_s2_reg <= TEMP_ENABLE_RESET;
      temp_ref_s2_reg    <= TEMP_REF_RESET;
    end else begin
      bounds_s2_reg      <= bounds_s1_reg;
      enable_s2_reg      <= enable_s1_reg;
      edge_s2_reg        <= edge_s1_reg;
      min_conf_s2_reg    <= min_conf_s1_reg;
      centres_s2_reg     <= centres_s1_reg;
      dists_s2_reg       <= dists;
      pair_ok_s2_reg     <= pair_ok;
      temp_enable_s2_reg <= temp_enable_s1_reg;
      temp_ref_s2_reg    <= temp_ref_s1_reg;
    end
  end

  // STAGE 3
  // Only the odd multiples are kept. An even multiple is an odd one shifted.
  wire [PAIR_COUNT*ODD_BITS-1:0] odds;
  wire [PAIR_COUNT*ODD_BITS-1:0] odds_reset;

  genvar odd_index;
  generate
    for (pair_index = 0; pair_index < PAIR_COUNT; pair_index = pair_index + 1) begin : g_multiples
      localparam integer DISTANCE_RESET = (pair_index == 0) ? DIST0_RESET :
                                          (pair_index == 1) ? DIST1_RESET : DIST2_RESET;
      wire [SCALED_W-1:0] distance;

      assign distance = {{T_W{1'b0}}, dists_s2_reg[pair_index*DIST_W+:DIST_W]};

      for (odd_index = 0; odd_index < ODD_COUNT; odd_index = odd_index + 1) begin : g_odd
        localparam integer FACTOR = 2 * odd_index + 1;
        localparam integer PRODUCT_RESET = FACTOR * DISTANCE_RESET;
        localparam [SCALED_W-1:0] FACTOR_VALUE = FACTOR[SCALED_W-1:0];
        localparam integer LSB = pair_index * ODD_BITS + odd_index * SCALED_W;

        assign odds[LSB+:SCALED_W] = distance * FACTOR_VALUE;
        assign odds_reset[LSB+:SCALED_W] = PRODUCT_RESET[SCALED_W-1:0];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      bounds_reg      <= BOUNDS_RESET;
      enable_reg      <= ENABLE_RESET;
      edge_reg        <= EDGE_RESET;
      min_conf_reg    <= MIN_CONF_RESET;
      centres_reg     <= CENTRES_RESET;
      pair_ok_reg     <= PAIR_OK_RESET;
      odds_reg        <= odds_reset;
      temp_enable_reg <= TEMP_ENABLE_RESET;
      temp_ref_reg    <= TEMP_REF_RESET;
    end else begin
      bounds_reg      <= bounds_s2_reg;
      enable_reg      <= enable_s2_reg;
      edge_reg        <= edge_s2_reg;
      min_conf_reg    <= min_conf_s2_reg;
      centres_reg     <= centres_s2_reg;
      pair_ok_reg     <= pair_ok_s2_reg;
      odds_reg        <= odds;
      temp_enable_reg <= temp_enable_s2_reg;
      temp_ref_reg    <= temp_ref_s2_reg;
    end
  end

  assign committed_bounds = bounds_reg;
  assign committed_enable = enable_reg;
  assign committed_edge = edge_reg;
  assign committed_min_conf = min_conf_reg;
  assign committed_centres = centres_reg;
  assign committed_pair_ok = pair_ok_reg;
  assign committed_odds = odds_reg;
  assign committed_temp_enable = temp_enable_reg;
  assign committed_temp_ref = temp_ref_reg;

endmodule
