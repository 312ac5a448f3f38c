// Cover points of the history cache update pipeline.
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

bind rrm_hcache_update rrm_hcache_cover u_rrm_hcache_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .eviction(apply && fresh && !(|free_ways)),
    .drop    (drop)
);
