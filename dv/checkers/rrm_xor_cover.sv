// Cover points of the XOR wait list.
module rrm_xor_cover (
    input wire clk,
    input wire rst_n,
    input wire waiting
);

  xor_wait :
  cover property (@(posedge clk) disable iff (!rst_n) waiting);

endmodule

bind rrm_xor_wait rrm_xor_cover u_rrm_xor_cover (
    .clk    (clk),
    .rst_n  (rst_n),
    .waiting(pick_any && !pick_room)
);
