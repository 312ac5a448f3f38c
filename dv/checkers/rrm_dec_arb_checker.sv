// Handshake and filter checks for the decoder arbiter.
`include "rrm_widths.vh"

module rrm_dec_arb_checker #(
    parameter integer SOFT_EN = 1,
    parameter integer DEV_W   = 67
) (
    input wire             clk,
    input wire             rst_n,
    input wire             s_hdec_valid,
    input wire             s_hdec_ready,
    input wire             s_sdec_valid,
    input wire             s_sdec_ready,
    input wire             dev_valid,
    input wire             dev_ready,
    input wire             dev_soft,
    input wire             taken_soft,
    input wire [DEV_W-1:0] dev_bundle,
    input wire             push,
    input wire             push_ready,
    input wire             cnt_stale_decode,
    input wire             cnt_untrusted
);

  // ONE RESULT PER CYCLE
  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s_hdec_valid && s_hdec_ready && s_sdec_valid && s_sdec_ready));

  a_soft_off :
  assert property (@(posedge clk) disable iff (!rst_n) (SOFT_EN == 0) |-> !s_sdec_ready);

  a_soft_event_only_when_built :
  assert property (@(posedge clk) disable iff (!rst_n) dev_valid && dev_soft |-> (SOFT_EN != 0));

  // A result keeps the mark of the port it came from
  a_soft_marked :
  assert property (@(posedge clk) disable iff (!rst_n) s_sdec_valid && s_sdec_ready |=> taken_soft);

  a_hard_marked :
  assert property (@(posedge clk) disable iff (!rst_n) s_hdec_valid && s_hdec_ready |=> !taken_soft);

  // EVENT QUEUE NEVER REFUSES
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_ready);

  // DEV HANDSHAKE
  a_dev_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dev_valid && !dev_ready |=> dev_valid && $stable(
      dev_bundle
  ));

  // COUNTS FOLLOW A TAKEN RESULT
  a_stale_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_stale_decode |-> $past(
      s_hdec_valid && s_hdec_ready || s_sdec_valid && s_sdec_ready, 2
  ));

  a_untrusted_not_stale :
  assert property (@(posedge clk) disable iff (!rst_n) !(cnt_untrusted && cnt_stale_decode));

endmodule

bind rrm_dec_arb rrm_dec_arb_checker #(
    .SOFT_EN(SOFT_EN),
    .DEV_W  (DEV_W)
) u_rrm_dec_arb_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_hdec_valid    (s_hdec_valid),
    .s_hdec_ready    (s_hdec_ready),
    .s_sdec_valid    (s_sdec_valid),
    .s_sdec_ready    (s_sdec_ready),
    .dev_valid       (dev_valid),
    .dev_ready       (dev_ready),
    .dev_soft        (dev_soft),
    .taken_soft      (a_soft_reg),
    .dev_bundle      (out_data),
    .push            (push),
    .push_ready      (push_ready),
    .cnt_stale_decode(cnt_stale_decode),
    .cnt_untrusted   (cnt_untrusted)
);
