// Cover points of the history cache lookup and update pipelines.
`include "rrm_widths.vh"

module rrm_hcache_cover (
    input wire clk,
    input wire rst_n,
    input wire eviction,
    input wire drop
);

  lru_eviction :
  cover property (@(posedge clk) disable iff (!rst_n) eviction);

  stale_update_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) drop);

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
    input wire [`RRM_OFFSETS_W-1:0] zone_offsets,
    input wire [`RRM_OFFSETS_W-1:0] nbr_offsets,
    input wire [`RRM_INTERP_T_W-1:0] weight
);

  // Some level's extrapolated value lies outside the 7-bit offset range.
  function automatic bit wide_levels(input [`RRM_OFFSETS_W-1:0] zone,
                                     input [`RRM_OFFSETS_W-1:0] nbr, input int t);
    wide_levels = 1'b0;
    for (int level = 0; level < `RRM_LEVELS; level++) begin
      int z = $signed(zone[level*`RRM_OFS_W+:`RRM_OFS_W]);
      int n = $signed(nbr[level*`RRM_OFS_W+:`RRM_OFS_W]);
      int scaled = (z - n) * t;
      int value = z + ((scaled >= 0) ? (scaled + 8) / 16 : -((8 - scaled) / 16));
      if (value < -64 || value > 63) wide_levels = 1'b1;
    end
  endfunction

  wire first_wide = wide_levels(zone_offsets, nbr_offsets, weight);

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

endmodule

bind rrm_hcache_update rrm_hcache_cover u_rrm_hcache_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .eviction(apply && fresh && !(|free_ways)),
    .drop    (drop)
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
    .weight(interp_weight)
);
