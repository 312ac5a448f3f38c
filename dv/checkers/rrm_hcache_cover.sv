// Cover points of the history cache lookup and update pipelines.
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
    input wire weight_zero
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
    .weight_zero(req_weight_reg == 0)
);
