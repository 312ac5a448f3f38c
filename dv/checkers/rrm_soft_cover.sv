// Cover points of the soft slot table.
module rrm_soft_cover (
    input wire clk,
    input wire rst_n,
    input wire waiting,
    input wire refined
);

  soft_wait :
  cover property (@(posedge clk) disable iff (!rst_n) waiting);

  soft_refinement :
  cover property (@(posedge clk) disable iff (!rst_n) refined);

endmodule

bind rrm_soft_slots rrm_soft_cover u_rrm_soft_cover (
    .clk    (clk),
    .rst_n  (rst_n),
    .waiting(offer_valid && !assign_ok),
    .refined(push_done)
);
