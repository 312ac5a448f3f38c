// Round-robin search: the lowest request at or above a pointer mask, else the lowest request.
module rrm_rr_search #(
    parameter integer N = 4
) (
    input  wire [N-1:0] request,
    input  wire [N-1:0] mask,
    output wire [N-1:0] grant,
    output wire [N-1:0] mask_next
);

  localparam integer STAGES = (N > 1) ? $clog2(N) : 1;

  wire [           N-1:0] masked;
  wire                    masked_any;
  wire [(STAGES+1)*N-1:0] masked_prefix;
  wire [(STAGES+1)*N-1:0] request_prefix;
  wire [           N-1:0] masked_below;
  wire [           N-1:0] request_below;

  genvar stage;
  genvar i;

  // PREFIX OR OF THE LOWER POSITIONS
  // Bit i of the last stage is set when some request lies below position i.
  // The trees find the lowest set bit in log2(N) gates, without the carry chain
  // of a subtract-and-mask.
  assign masked = request & mask;
  assign masked_prefix[N-1:0] = masked << 1;
  assign request_prefix[N-1:0] = request << 1;

  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      for (i = 0; i < N; i = i + 1) begin : g_bit
        if (i >= (1 << stage)) begin : g_merge
          assign masked_prefix[(stage+1)*N+i] = masked_prefix[stage*N+i] |
                                                masked_prefix[stage*N+i-(1<<stage)];
          assign request_prefix[(stage+1)*N+i] = request_prefix[stage*N+i] |
                                                 request_prefix[stage*N+i-(1<<stage)];
        end else begin : g_pass
          assign masked_prefix[(stage+1)*N+i]  = masked_prefix[stage*N+i];
          assign request_prefix[(stage+1)*N+i] = request_prefix[stage*N+i];
        end
      end
    end
  endgenerate

  assign masked_below  = masked_prefix[STAGES*N+:N];
  assign request_below = request_prefix[STAGES*N+:N];

  // Lowest set bit above the last grant, else the lowest set bit overall
  assign masked_any    = (masked != {N{1'b0}});
  assign grant         = masked_any ? (masked & ~masked_below) : (request & ~request_below);

  // Thermometer of positions strictly above the granted one
  // A position lies above the grant exactly when a request of the same set lies
  // below it, so the next mask comes from the prefix and not from the grant.
  assign mask_next     = masked_any ? masked_below : request_below;

endmodule
