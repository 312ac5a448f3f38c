// Two-entry skid buffer that registers both valid and ready.
module rrm_skid #(
    parameter integer WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data
);

  reg             out_valid_reg;
  reg [WIDTH-1:0] out_data_reg;
  reg             skid_valid_reg;
  reg [WIDTH-1:0] skid_data_reg;

  assign in_ready  = !skid_valid_reg;
  assign out_valid = out_valid_reg;
  assign out_data  = out_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg  <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else begin
      if (!out_valid_reg || out_ready) begin
        out_valid_reg  <= skid_valid_reg || in_valid;
        skid_valid_reg <= 1'b0;
      end else if (in_valid && !skid_valid_reg) begin
        skid_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!out_valid_reg || out_ready) begin
      out_data_reg <= skid_valid_reg ? skid_data_reg : in_data;
    end
    if (in_valid && !skid_valid_reg && out_valid_reg && !out_ready) begin
      skid_data_reg <= in_data;
    end
  end

endmodule
