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
  wire [N-1:0] masked;
  wire [N-1:0] masked_grant;
  wire [N-1:0] plain_grant;

  // Lowest set bit above the last grant, else the lowest set bit overall
  assign masked       = request & mask_reg;
  assign masked_grant = masked & (~masked + 1'b1);
  assign plain_grant  = request & (~request + 1'b1);
  assign grant        = (masked != {N{1'b0}}) ? masked_grant : plain_grant;
  assign grant_valid  = (request != {N{1'b0}});

  // Thermometer of positions strictly above the granted one
  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {N{1'b1}};
    end else if (advance && grant_valid) begin
      mask_reg <= ~((grant << 1) - 1'b1);
    end
  end

endmodule
