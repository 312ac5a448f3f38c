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
    input wire parity_miss_seen
);

  parity_miss :
  cover property (@(posedge clk) disable iff (!rst_n) parity_miss_seen);

endmodule

bind rrm_hcache_update rrm_hcache_cover u_rrm_hcache_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .eviction(apply && fresh && !(|free_ways)),
    .drop    (drop)
);

bind rrm_hcache_lookup rrm_hcache_lookup_cover u_rrm_hcache_lookup_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .parity_miss_seen(parity_error && cnt_miss)
);
