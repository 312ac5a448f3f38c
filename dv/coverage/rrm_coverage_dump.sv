// Clears the model's coverage counts when its first reset ends, and hands them to the collector when the model ends.
module rrm_coverage_dump (
    input wire clk,
    input wire rst_n
);

  import "DPI-C" context function void rrm_coverage_start();
  import "DPI-C" context function void rrm_coverage_release();
  import "DPI-C" context function void rrm_coverage_collect(input bit released);

  // verilator coverage_off
  bit reset_seen = 1'b0;  // a clock edge found rst_n low
  bit released = 1'b0;  // counts cleared at the end of the first reset

  initial rrm_coverage_start();

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // The counts are cleared as rst_n rises, before the first clock edge that runs out of
  // reset. A testbench that raises rst_n in the same evaluation as that edge loses the
  // points of that one edge, because the order of the two blocks within it is not defined.
  always @(posedge rst_n) begin
    if (reset_seen && !released) begin
      rrm_coverage_release();
      released = 1'b1;
    end
  end

  final rrm_coverage_collect(released);
  // verilator coverage_on

endmodule
