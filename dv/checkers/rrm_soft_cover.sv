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

// Cover points of the refinement engine.
module rrm_soft_refine_cover (
    input wire clk,
    input wire rst_n,
    input wire estimate_stop
);

  // A release or timeout frees the slots in the estimate stage before the
  // table write has started.
  soft_refine_estimate_stop :
  cover property (@(posedge clk) disable iff (!rst_n) estimate_stop);

endmodule

bind rrm_soft_slots rrm_soft_cover u_rrm_soft_cover (
    .clk    (clk),
    .rst_n  (rst_n),
    .waiting(offer_valid && !assign_ok),
    .refined(push_done)
);

bind rrm_soft_refine rrm_soft_refine_cover u_rrm_soft_refine_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .estimate_stop((state_reg == ENGINE_ESTIMATE) && released && !blend_started_reg)
);
