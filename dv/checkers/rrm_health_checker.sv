// Event queue, repeat filter and staging checks for every rrm_health instance.
`include "rrm_widths.vh"

module rrm_health_checker #(
    parameter integer FILTER_DEPTH = 8,
    parameter integer PLACE_W = 21,
    parameter integer LEVEL_W = 7,
    parameter integer QUEUE_DEPTH = 64,
    parameter integer PULSE_COUNT_W = 6,
    parameter integer PULSE_DEPTH = 63
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            event_valid,
    input wire                            event_pop,
    input wire                            event_push,
    input wire [             LEVEL_W-1:0] event_level,
    input wire                            cnt_refresh,
    input wire                            cpl_valid_reg,
    input wire [        FILTER_DEPTH-1:0] filter_valid_reg,
    input wire [FILTER_DEPTH*PLACE_W-1:0] filter_places,
    input wire [       PULSE_COUNT_W-1:0] parity_pending_reg,
    input wire [       PULSE_COUNT_W-1:0] corrupt_pending_reg
);

  // EVENT QUEUE
  a_pop_needs_event :
  assert property (@(posedge clk) disable iff (!rst_n) event_pop |-> event_valid);

  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) event_level <= QUEUE_DEPTH);

  a_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_push |-> event_level < QUEUE_DEPTH);

  a_valid_follows_level :
  assert property (@(posedge clk) disable iff (!rst_n) event_valid == (event_level != 0));

  // REFRESH FILTER
  a_refresh_from_completion :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_refresh |-> cpl_valid_reg);

  a_filter_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((filter_valid_reg + 1'b1) & filter_valid_reg) == 0);

  genvar i, j;
  generate
    for (i = 0; i < FILTER_DEPTH; i = i + 1) begin : g_first
      for (j = i + 1; j < FILTER_DEPTH; j = j + 1) begin : g_second
        a_filter_unique :
        assert property (@(posedge clk) disable iff (!rst_n)
            filter_valid_reg[i] && filter_valid_reg[j] |->
            filter_places[i*PLACE_W+:PLACE_W] != filter_places[j*PLACE_W+:PLACE_W]);
      end
    end
  endgenerate

  // STAGING
  a_parity_bound :
  assert property (@(posedge clk) disable iff (!rst_n) parity_pending_reg <= PULSE_DEPTH);

  a_corrupt_bound :
  assert property (@(posedge clk) disable iff (!rst_n) corrupt_pending_reg <= PULSE_DEPTH);

endmodule

bind rrm_health rrm_health_checker #(
    .FILTER_DEPTH (FILTER_DEPTH),
    .PLACE_W      (PLACE_W),
    .LEVEL_W      (`RRM_EVENT_LEVEL_W),
    .QUEUE_DEPTH  (RRM_EVENT_DEPTH),
    .PULSE_COUNT_W(PULSE_COUNT_W),
    .PULSE_DEPTH  (PULSE_DEPTH)
) u_rrm_health_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .event_valid        (event_valid),
    .event_pop          (event_pop),
    .event_push         (event_push),
    .event_level        (event_level),
    .cnt_refresh        (cnt_refresh),
    .cpl_valid_reg      (cpl_valid_reg),
    .filter_valid_reg   (filter_valid_reg),
    .filter_places      (filter_places_reg),
    .parity_pending_reg (parity_pending_reg),
    .corrupt_pending_reg(corrupt_pending_reg)
);
