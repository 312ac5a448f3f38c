// Event queue, repeat filter and staging checks for every rrm_health instance.
`include "rrm_widths.vh"

module rrm_health_checker #(
    parameter integer FILTER_DEPTH = 8,
    parameter integer PLACE_W = 21,
    parameter integer LEVEL_W = 7,
    parameter integer QUEUE_DEPTH = 64,
    parameter integer PULSE_COUNT_W = 6,
    parameter integer PULSE_DEPTH = 63,
    parameter integer EVENT_W = 64,
    parameter integer PARITY_DEPTH = 32,
    parameter integer PARITY_LEVEL_W = 6,
    parameter integer SOURCES = 6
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
    input wire [       PULSE_COUNT_W-1:0] corrupt_pending_reg,
    input wire                            queue_push,
    input wire [             EVENT_W-1:0] queue_in,
    input wire                            nbr_parity_valid,
    input wire                            nbr_parity_ready,
    input wire [      PARITY_LEVEL_W-1:0] nbr_parity_level,
    input wire [             SOURCES-1:0] grant,
    input wire                            grant_valid,
    input wire                            cnt_event_overflow
);

  localparam [3:0] CODE_CORRUPT = 4'd4;
  localparam [3:0] CODE_PARITY = 4'd5;

  wire [3:0] push_code = queue_in[3:0];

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

  // EVENT FORMAT
  // Only a corrupt status leaves its die unknown, and only parity events carry a zone.
  a_die_unknown_only_corrupt :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push |-> queue_in[46] == (push_code == CODE_CORRUPT));

  a_unknown_die_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push && queue_in[46] |-> queue_in[24:4] == 21'd0);

  a_zone_only_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push && (push_code != CODE_PARITY) |-> queue_in[48:47] == 2'd0);

  a_upper_bits_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push |-> queue_in[EVENT_W-1:49] == {(EVENT_W - 49) {1'b0}});

  c_corrupt_event :
  cover property (@(posedge clk) disable iff (!rst_n) queue_push && push_code == CODE_CORRUPT);

  c_parity_event :
  cover property (@(posedge clk) disable iff (!rst_n) queue_push && push_code == CODE_PARITY);

  // STAGING
  a_corrupt_bound :
  assert property (@(posedge clk) disable iff (!rst_n) corrupt_pending_reg <= PULSE_DEPTH);

  a_nbr_parity_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      nbr_parity_valid && (nbr_parity_level < PARITY_DEPTH) |-> nbr_parity_ready);

  a_nbr_parity_loss_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      nbr_parity_valid && !nbr_parity_ready |-> cnt_event_overflow);

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(grant) && (grant_valid == (grant != {SOURCES{1'b0}})));

endmodule

bind rrm_health rrm_health_checker #(
    .FILTER_DEPTH (FILTER_DEPTH),
    .PLACE_W      (PLACE_W),
    .LEVEL_W      (`RRM_EVENT_LEVEL_W),
    .QUEUE_DEPTH  (RRM_EVENT_DEPTH),
    .PULSE_COUNT_W(PULSE_COUNT_W),
    .PULSE_DEPTH  (PULSE_DEPTH),
    .EVENT_W      (EVENT_W),
    .PARITY_DEPTH (PARITY_DEPTH),
    .PARITY_LEVEL_W($clog2(PARITY_DEPTH + 1)),
    .SOURCES      (SOURCES)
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
    .corrupt_pending_reg(corrupt_pending_reg),
    .queue_push         (queue_push),
    .queue_in           (queue_in),
    .nbr_parity_valid   (nbr_parity_valid),
    .nbr_parity_ready   (nbr_parity_ready),
    .nbr_parity_level   (nbr_parity_level),
    .grant              (grant),
    .grant_valid        (grant_valid),
    .cnt_event_overflow (cnt_event_overflow)
);
