// Round-robin arbiter with a one-hot grant and a pointer that moves past each accepted grant.
module rrm_rr_arb #(
    parameter integer N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] request,
    input  wire         advance,
    output wire [N-1:0] grant,
    output wire         grant_valid
);

  reg  [N-1:0] mask_reg;
  wire [N-1:0] mask_next;

  rrm_rr_search #(
      .N(N)
  ) u_search (
      .request  (request),
      .mask     (mask_reg),
      .grant    (grant),
      .mask_next(mask_next)
  );

  assign grant_valid = (request != {N{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {N{1'b1}};
    end else if (advance && grant_valid) begin
      mask_reg <= mask_next;
    end
  end

endmodule
