// Temperature term of every level of a lookup, from the coefficients of its bank.
`include "rrm_widths.vh"

module rrm_hcache_temp (
    input wire clk,

    // LOOKUP REQUEST
    input wire                         lookup_valid,
    input wire                         lookup_bank,
    input wire [`RRM_TEMP_DELTA_W-1:0] lookup_temp_delta,

    // COEFFICIENTS, BANK 1 ABOVE BANK 0
    input wire [2*`RRM_LEVELS*`RRM_TEMP_COEF_W-1:0] coef,

    // TERMS, ONE CYCLE AFTER THE REQUEST
    output reg [`RRM_TEMP_TERMS_W-1:0] terms
);

  `include "rrm_defs.vh"

  localparam integer COEF_W = RRM_TEMP_COEF_W;
  localparam integer DELTA_W = RRM_TEMP_DELTA_W;
  localparam integer FRACTION_W = RRM_TEMP_COEF_FRAC_W;
  localparam integer TERM_W = RRM_TEMP_TERMS_W / RRM_LEVELS;
  localparam integer PRODUCT_W = COEF_W + DELTA_W - 1;  // |k * delta| <= 128 * 255
  localparam integer QUOTIENT_W = PRODUCT_W - FRACTION_W + 1;
  localparam integer BANK1 = RRM_LEVELS * COEF_W;
  localparam signed [QUOTIENT_W-1:0] TERM_MAX = (1 <<< (TERM_W - 1)) - 1;
  localparam signed [QUOTIENT_W-1:0] TERM_MIN = -(1 <<< (TERM_W - 1));

  // PRODUCTS
  reg signed [   COEF_W-1:0] level_coef;
  reg signed [PRODUCT_W-1:0] product    [0:RRM_LEVELS-1];
  reg signed [PRODUCT_W-1:0] product_reg[0:RRM_LEVELS-1];
  integer                    level;

  always @* begin
    for (level = 0; level < RRM_LEVELS; level = level + 1) begin
      level_coef = lookup_bank ? coef[BANK1+level*COEF_W+:COEF_W] : coef[level*COEF_W+:COEF_W];
      product[level] = level_coef * $signed(lookup_temp_delta);
    end
  end

  always @(posedge clk) begin
    if (lookup_valid) begin
      for (level = 0; level < RRM_LEVELS; level = level + 1) begin
        product_reg[level] <= product[level];
      end
    end
  end

  // ROUNDING AND SATURATION
  // Halves round away from zero: the fraction carries in at one half or more
  // for a positive product and only above one half for a negative one.
  reg                         negative;
  reg                         round_up;
  reg signed [QUOTIENT_W-1:0] quotient;

  always @* begin
    terms = {RRM_TEMP_TERMS_W{1'b0}};
    for (level = 0; level < RRM_LEVELS; level = level + 1) begin
      negative = product_reg[level][PRODUCT_W-1];
      round_up = product_reg[level][FRACTION_W-1] &&
          (!negative || (|product_reg[level][FRACTION_W-2:0]));
      quotient = $signed({negative, product_reg[level][PRODUCT_W-1:FRACTION_W]}) +
          $signed({{(QUOTIENT_W - 1) {1'b0}}, round_up});
      if (quotient > TERM_MAX) begin
        terms[level*TERM_W+:TERM_W] = TERM_MAX[TERM_W-1:0];
      end else if (quotient < TERM_MIN) begin
        terms[level*TERM_W+:TERM_W] = TERM_MIN[TERM_W-1:0];
      end else begin
        terms[level*TERM_W+:TERM_W] = quotient[TERM_W-1:0];
      end
    end
  end

endmodule
