// Cover points of the history cache lookup and update pipelines.
`include "rrm_widths.vh"

module rrm_hcache_cover (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         eviction,
    input wire                         drop,
    input wire                         apply,
    input wire [      `RRM_LEVELS-1:0] levels,
    input wire [`RRM_HC_OFFSETS_W-1:0] offsets
);

  // Some level that the update writes lies outside the 7-bit range.
  function automatic bit wide_update(input [`RRM_LEVELS-1:0] written,
                                     input [`RRM_HC_OFFSETS_W-1:0] values);
    wide_update = 1'b0;
    for (int level = 0; level < `RRM_LEVELS; level++) begin
      int value = $signed(values[level*`RRM_HC_OFS_W+:`RRM_HC_OFS_W]);
      if (written[level] && (value < -64 || value > 63)) wide_update = 1'b1;
    end
  endfunction

  lru_eviction :
  cover property (@(posedge clk) disable iff (!rst_n) eviction);

  stale_update_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) drop);

  update_wide_value :
  cover property (@(posedge clk) disable iff (!rst_n) apply && wide_update(levels, offsets));

endmodule

module rrm_hcache_temp_cover (
    input wire                                      clk,
    input wire                                      lookup_valid,
    input wire                                      lookup_bank,
    input wire [             `RRM_TEMP_DELTA_W-1:0] lookup_temp_delta,
    input wire [2*`RRM_LEVELS*`RRM_TEMP_COEF_W-1:0] coef
);

  // Exact product of each level with the coefficient of the lookup's bank.
  function automatic int product_of(input [2*`RRM_LEVELS*`RRM_TEMP_COEF_W-1:0] table_coef,
                                    input bit bank, input [`RRM_TEMP_DELTA_W-1:0] delta,
                                    input int level);
    int entry = bank ? level + `RRM_LEVELS : level;
    int k = $signed(table_coef[entry*`RRM_TEMP_COEF_W+:`RRM_TEMP_COEF_W]);
    int d = $signed(delta);
    product_of = k * d;
  endfunction

  // kind 0: above +63.5, 1: below -64.5, 2: a positive half, 3: a negative half
  function automatic bit any_level(input int kind,
                                   input [2*`RRM_LEVELS*`RRM_TEMP_COEF_W-1:0] table_coef,
                                   input bit bank, input [`RRM_TEMP_DELTA_W-1:0] delta);
    any_level = 1'b0;
    for (int level = 0; level < `RRM_LEVELS; level++) begin
      int product = product_of(table_coef, bank, delta, level);
      int half = ((product % 64) == 32) || ((product % 64) == -32);
      case (kind)
        0: if (product >= 64 * 63 + 32) any_level = 1'b1;
        1: if (product <= -(64 * 64 + 32)) any_level = 1'b1;
        2: if (product > 0 && half) any_level = 1'b1;
        default: if (product < 0 && half) any_level = 1'b1;
      endcase
    end
  endfunction

  temp_sat_high :
  cover property (@(posedge clk) lookup_valid && any_level(
      0, coef, lookup_bank, lookup_temp_delta
  ));

  temp_sat_low :
  cover property (@(posedge clk) lookup_valid && any_level(
      1, coef, lookup_bank, lookup_temp_delta
  ));

  temp_half_positive :
  cover property (@(posedge clk) lookup_valid && any_level(
      2, coef, lookup_bank, lookup_temp_delta
  ));

  temp_half_negative :
  cover property (@(posedge clk) lookup_valid && any_level(
      3, coef, lookup_bank, lookup_temp_delta
  ));

  temp_bank1_term :
  cover property (@(posedge clk) lookup_valid && lookup_bank && lookup_temp_delta != 0 &&
      coef[2*`RRM_LEVELS*`RRM_TEMP_COEF_W-1:`RRM_LEVELS*`RRM_TEMP_COEF_W] != 0);

endmodule

module rrm_hcache_lookup_cover (
    input wire clk,
    input wire rst_n,
    input wire parity_miss_seen,
    input wire lookup,
    input wire hit,
    input wire nbr_lookup,
    input wire nbr_below,
    input wire nbr_found,
    input wire nbr_pt_ok,
    input wire nbr_conf_ok,
    input wire zone_conf_ok,
    input wire zone_error,
    input wire nbr_error,
    input wire weight_zero,
    input wire first_lookup,
    input wire first_hit,
    input wire first_extrap,
    input wire first_weighted,
    input wire [`RRM_LEVELS-1:0] clamp_low,
    input wire [`RRM_LEVELS-1:0] clamp_high,
    input wire [`RRM_HC_OFFSETS_W-1:0] zone_offsets,
    input wire [`RRM_HC_OFFSETS_W-1:0] nbr_offsets,
    input wire [`RRM_TEMP_TERMS_W-1:0] terms,
    input wire [`RRM_LEVELS-1:0] pt_levels,
    input wire [`RRM_OFFSETS_W-1:0] level_low,
    input wire [`RRM_OFFSETS_W-1:0] level_high,
    input wire [`RRM_INTERP_T_W-1:0] weight
);

  localparam integer TERM_W = `RRM_TEMP_TERMS_W / `RRM_LEVELS;

  // Some level of the page type, moved by the weight and with the term added,
  // lies outside -limit - 1 to +limit. The weight is zero without a neighbour.
  function automatic bit wide_levels(
      input [`RRM_HC_OFFSETS_W-1:0] zone, input [`RRM_HC_OFFSETS_W-1:0] nbr,
      input [`RRM_TEMP_TERMS_W-1:0] level_terms, input [`RRM_LEVELS-1:0] levels, input int t,
      input bit away, input int limit);
    wide_levels = 1'b0;
    for (int level = 0; level < `RRM_LEVELS; level++) begin
      int z = $signed(zone[level*`RRM_HC_OFS_W+:`RRM_HC_OFS_W]);
      int n = $signed(nbr[level*`RRM_HC_OFS_W+:`RRM_HC_OFS_W]);
      int c = $signed(level_terms[level*TERM_W+:TERM_W]);
      int scaled = away ? (z - n) * t : (n - z) * t;
      int value = z + ((scaled >= 0) ? (scaled + 8) / 16 : -((8 - scaled) / 16)) + c;
      if (levels[level] && (value < -limit - 1 || value > limit)) wide_levels = 1'b1;
    end
  endfunction

  // Some level of the page type, moved by the weight, lies outside its legal
  // range. The term is left out.
  function automatic bit outside_range(
      input [`RRM_HC_OFFSETS_W-1:0] zone, input [`RRM_HC_OFFSETS_W-1:0] nbr,
      input [`RRM_LEVELS-1:0] levels, input int t, input bit away, input [`RRM_OFFSETS_W-1:0] low,
      input [`RRM_OFFSETS_W-1:0] high);
    outside_range = 1'b0;
    for (int level = 0; level < `RRM_LEVELS; level++) begin
      int z = $signed(zone[level*`RRM_HC_OFS_W+:`RRM_HC_OFS_W]);
      int n = $signed(nbr[level*`RRM_HC_OFS_W+:`RRM_HC_OFS_W]);
      int scaled = away ? (z - n) * t : (n - z) * t;
      int value = z + ((scaled >= 0) ? (scaled + 8) / 16 : -((8 - scaled) / 16));
      int minimum = $signed(low[level*`RRM_OFS_W+:`RRM_OFS_W]);
      int maximum = $signed(high[level*`RRM_OFS_W+:`RRM_OFS_W]);
      if (levels[level] && (value < minimum || value > maximum)) outside_range = 1'b1;
    end
  endfunction

  wire first_wide = wide_levels(
      zone_offsets, nbr_offsets, {`RRM_TEMP_TERMS_W{1'b0}}, {`RRM_LEVELS{1'b1}}, weight, 1'b1, 63
  );
  wire sum_wide = wide_levels(
      zone_offsets, nbr_offsets, terms, pt_levels, weight, first_extrap, 127
  );
  wire term_clamp = first_lookup && (|(clamp_low | clamp_high)) && !outside_range(
      zone_offsets, nbr_offsets, pt_levels, weight, first_extrap, level_low, level_high
  );

  parity_miss :
  cover property (@(posedge clk) disable iff (!rst_n) parity_miss_seen);

  // WORDLINE INTERPOLATION
  // Each reason for a zero correction is covered with the others ruled out.
  wire nbr_usable = nbr_lookup && hit && nbr_found && nbr_pt_ok && !nbr_error;
  wire interp = nbr_usable && nbr_conf_ok && zone_conf_ok;

  interp_lower :
  cover property (@(posedge clk) disable iff (!rst_n) interp && !weight_zero && nbr_below);

  interp_upper :
  cover property (@(posedge clk) disable iff (!rst_n) interp && !weight_zero && !nbr_below);

  interp_none :
  cover property (@(posedge clk) disable iff (!rst_n) lookup && hit && !nbr_lookup);

  interp_nbr_miss :
  cover property (@(posedge clk) disable iff (!rst_n) nbr_lookup && hit && !nbr_found && !nbr_error);

  interp_nbr_pt :
  cover property (@(posedge clk) disable iff (!rst_n)
      nbr_lookup && hit && nbr_found && !nbr_pt_ok && !nbr_error);

  interp_nbr_conf :
  cover property (@(posedge clk) disable iff (!rst_n) nbr_usable && zone_conf_ok && !nbr_conf_ok);

  interp_zone_conf :
  cover property (@(posedge clk) disable iff (!rst_n) nbr_usable && nbr_conf_ok && !zone_conf_ok);

  interp_nbr_parity :
  cover property (@(posedge clk) disable iff (!rst_n) nbr_lookup && hit && nbr_error);

  interp_double_parity :
  cover property (@(posedge clk) disable iff (!rst_n) lookup && zone_error && nbr_error);

  // EDGE EXTRAPOLATION AND CLAMP
  // These sample the first-read stage, a cycle after the compare.
  wire first_clamp = first_lookup && (|(clamp_low | clamp_high));

  extrap_first :
  cover property (@(posedge clk) disable iff (!rst_n) first_weighted && first_extrap);

  extrap_wide :
  cover property (@(posedge clk) disable iff (!rst_n) first_weighted && first_extrap && first_wide);

  clamp_min :
  cover property (@(posedge clk) disable iff (!rst_n) first_lookup && (|clamp_low));

  clamp_max :
  cover property (@(posedge clk) disable iff (!rst_n) first_lookup && (|clamp_high));

  clamp_both_ends :
  cover property (@(posedge clk) disable iff (!rst_n) first_lookup && (|clamp_low) && (|clamp_high));

  clamp_interp :
  cover property (@(posedge clk) disable iff (!rst_n) first_clamp && first_weighted && !first_extrap);

  clamp_extrap :
  cover property (@(posedge clk) disable iff (!rst_n) first_clamp && first_weighted && first_extrap);

  clamp_flat_hit :
  cover property (@(posedge clk) disable iff (!rst_n) first_clamp && first_hit && !first_weighted);

  clamp_miss :
  cover property (@(posedge clk) disable iff (!rst_n) first_clamp && !first_hit);

  // TEMPERATURE TERM
  first_sum_wide :
  cover property (@(posedge clk) disable iff (!rst_n) first_lookup && first_hit && sum_wide);

  clamp_term_only :
  cover property (@(posedge clk) disable iff (!rst_n) term_clamp && first_hit);

endmodule

bind rrm_hcache_update rrm_hcache_cover u_rrm_hcache_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .eviction(apply && fresh && !(|free_ways)),
    .drop    (drop),
    .apply   (apply),
    .levels  (c_levels_reg),
    .offsets (c_offsets_reg)
);

bind rrm_hcache_temp rrm_hcache_temp_cover u_rrm_hcache_temp_cover (
    .clk              (clk),
    .lookup_valid     (lookup_valid),
    .lookup_bank      (lookup_bank),
    .lookup_temp_delta(lookup_temp_delta),
    .coef             (coef)
);

bind rrm_hcache_lookup rrm_hcache_lookup_cover u_rrm_hcache_lookup_cover (
    .clk(clk),
    .rst_n(rst_n),
    .parity_miss_seen(parity_error && cnt_miss),
    .lookup(req_valid_reg),
    .hit(req_valid_reg && hit),
    .nbr_lookup(req_nbr_valid_reg),
    .nbr_below(req_nbr_zone_reg < req_zone_reg),
    .nbr_found((|nbr_way_match) && nbr_data_ok),
    .nbr_pt_ok(nbr_pt_ok),
    .nbr_conf_ok(nbr_conf_ok),
    .zone_conf_ok(zone_conf_ok),
    .zone_error(any_error),
    .nbr_error(nbr_error),
    .weight_zero(req_weight_reg == 0),
    .first_lookup(result_valid),
    .first_hit(result_valid && result_hit),
    .first_extrap(extrap_reg),
    .first_weighted(result_valid && interp_weight != 0),
    .clamp_low(clamp_low),
    .clamp_high(clamp_high),
    .zone_offsets(result_offsets),
    .nbr_offsets(nbr_offsets_reg),
    .terms(result_temp),
    .pt_levels(pt_levels_reg),
    .level_low(level_low_reg),
    .level_high(level_high_reg),
    .weight(interp_weight)
);
