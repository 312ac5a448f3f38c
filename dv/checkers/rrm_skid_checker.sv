// Handshake checks for every rrm_skid instance.
module rrm_skid_checker #(
    parameter integer WIDTH = 32
) (
    input wire             clk,
    input wire             rst_n,
    input wire             in_valid,
    input wire             in_ready,
    input wire [WIDTH-1:0] in_data,
    input wire             out_valid,
    input wire             out_ready,
    input wire [WIDTH-1:0] out_data
);

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(out_data));

  a_not_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !out_valid);

  // OCCUPANCY AND TRACKED WORD
  // As in the FIFO checker, the next word pushed while none is tracked must leave
  // unchanged after the words ahead of it.
  wire             push = in_valid && in_ready;
  wire             pop = out_valid && out_ready;
  reg  [      1:0] held_reg;
  reg              tracking_reg;
  reg  [WIDTH-1:0] track_data_reg;
  reg  [      1:0] ahead_reg;
  wire             track_start = push && !tracking_reg;
  wire             tracked_pop = tracking_reg && pop && (ahead_reg == 2'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg     <= 2'd0;
      tracking_reg <= 1'b0;
    end else begin
      held_reg <= held_reg + {1'b0, push} - {1'b0, pop};
      if (track_start) begin
        tracking_reg   <= 1'b1;
        track_data_reg <= in_data;
        ahead_reg      <= held_reg - {1'b0, pop};
      end else if (tracking_reg && pop) begin
        tracking_reg <= (ahead_reg != 2'd0);
        ahead_reg    <= ahead_reg - 1'b1;
      end
    end
  end

  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held_reg <= 2'd2);

  a_full_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) held_reg == 2'd2 |-> !in_ready);

  a_valid_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (held_reg != 2'd0));

  a_tracked_data :
  assert property (@(posedge clk) disable iff (!rst_n) tracked_pop |-> out_data == track_data_reg);

  a_tracked_inside :
  assert property (@(posedge clk) disable iff (!rst_n) tracking_reg |-> ahead_reg < held_reg);

endmodule

bind rrm_skid rrm_skid_checker #(
    .WIDTH(WIDTH)
) u_rrm_skid_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
