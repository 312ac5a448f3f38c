// Reset values of control registers that no port shows in the cycles after reset.

// XOR RECOVERY
module rrm_xor_reset_checker (
    input wire clk,
    input wire rst_n,
    input wire member_owner_any
);

  // Member owners are read only while a member is busy, so only this check sees a bad reset value.
  a_member_owner_reset :
  assert property (@(posedge clk) !rst_n |=> !member_owner_any);

endmodule

bind rrm_xor rrm_xor_reset_checker u_xor_reset_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .member_owner_any(|member_owner_reg)
);

// CONTEXT TABLE
module rrm_ctx_reset_checker (
    input wire clk,
    input wire rst_n,
    input wire deadline_done_any
);

  // A deadline-fired bit is read only while its context is live, and every allocation clears it.
  a_deadline_done_reset :
  assert property (@(posedge clk) !rst_n |=> !deadline_done_any);

endmodule

bind rrm_ctx rrm_ctx_reset_checker u_ctx_reset_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .deadline_done_any(|deadline_done_reg)
);
