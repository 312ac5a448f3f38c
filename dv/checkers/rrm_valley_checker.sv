// Handshake, queue and fit checks for the valley tracker.
`include "rrm_widths.vh"

module rrm_valley_checker #(
    parameter integer CTX_TOTAL = 272
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      vrec_valid,
    input wire [               1:0] vrec_kind,
    input wire                      vprop_valid,
    input wire                      vprop_ready,
    input wire [    `RRM_CTX_W-1:0] vprop_ctx,
    input wire [    `RRM_GEN_W-1:0] vprop_gen,
    input wire [               1:0] vprop_kind,
    input wire [`RRM_OFFSETS_W-1:0] vprop_offsets,
    input wire                      vprop_clamp,
    input wire                      vprop_fallback,
    input wire                      cnt_valley,
    input wire                      action_push,
    input wire                      action_in_ready,
    input wire                      divide_last,
    input wire [              23:0] divide_rem,
    input wire [              16:0] divide_den
);

  localparam [1:0] VREC_START = 2'd1;
  localparam [1:0] VREC_PROBE = 2'd2;
  localparam [1:0] VPROP_PROBE = 2'd0;
  localparam [1:0] VPROP_NONE = 2'd2;

  // PROPOSAL HANDSHAKE
  a_vprop_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      vprop_valid && !vprop_ready |=> vprop_valid && $stable(
      {vprop_ctx, vprop_gen, vprop_kind, vprop_offsets, vprop_clamp, vprop_fallback}
  ));

  a_vprop_kind :
  assert property (@(posedge clk) disable iff (!rst_n) vprop_valid |-> vprop_kind <= VPROP_NONE);

  a_probe_not_fallback :
  assert property (@(posedge clk) disable iff (!rst_n)
      vprop_valid && (vprop_kind == VPROP_PROBE) |-> !vprop_fallback);

  // ACTION QUEUE NEVER FULL
  a_action_room :
  assert property (@(posedge clk) disable iff (!rst_n) action_push |-> action_in_ready);

  // ONE ANSWER PER REQUEST
  // Requests are counted where they are pushed, so records cut off by a reset do not count.
  reg [15:0] open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 16'd0;
    end else begin
      open_reg <= open_reg + (action_push ? 16'd1 : 16'd0) - (vprop_valid && vprop_ready ? 16'd1 : 16'd0);
    end
  end

  a_answer_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) vprop_valid |-> open_reg != 16'd0);

  a_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n) open_reg <= CTX_TOTAL);

  // SEARCH COUNT
  a_cnt_valley :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      rst_n, 2
  ) && $past(
      rst_n, 3
  ) |-> cnt_valley == $past(
      vrec_valid && (vrec_kind == VREC_START), 3
  ));

  a_request_push :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      rst_n, 2
  ) && $past(
      rst_n, 3
  ) |-> action_push == $past(
      vrec_valid && (vrec_kind == VREC_START || vrec_kind == VREC_PROBE), 3
  ));

  // DIVIDER
  a_remainder_below_divisor :
  assert property (@(posedge clk) disable iff (!rst_n) divide_last |-> divide_rem < {7'd0, divide_den});

endmodule

bind rrm_valley rrm_valley_checker #(
    .CTX_TOTAL(CTX_TOTAL)
) u_rrm_valley_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .vrec_valid     (vrec_valid),
    .vrec_kind      (vrec_kind),
    .vprop_valid    (vprop_valid),
    .vprop_ready    (vprop_ready),
    .vprop_ctx      (vprop_ctx),
    .vprop_gen      (vprop_gen),
    .vprop_kind     (vprop_kind),
    .vprop_offsets  (vprop_offsets),
    .vprop_clamp    (vprop_clamp),
    .vprop_fallback (vprop_fallback),
    .cnt_valley     (cnt_valley),
    .action_push    (s3_act_valid_reg),
    .action_in_ready(action_in_ready),
    .divide_last    (u_fit.f2_valid_reg && u_fit.f2_divide_reg && (u_fit.f2_steps_reg == 3'd0)),
    .divide_rem     (u_fit.f2_rem_reg),
    .divide_den     (u_fit.f2_den_reg)
);
