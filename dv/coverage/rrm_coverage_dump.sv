// Hands the model's coverage counts to the coverage build's collector when the model ends.
module rrm_coverage_dump;

  import "DPI-C" context function void rrm_coverage_collect();

  final rrm_coverage_collect();

endmodule
