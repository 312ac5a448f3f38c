// Handshake and filter checks for the decoder arbiter.
`include "rrm_widths.vh"

module rrm_dec_arb_checker #(
    parameter integer SOFT_EN   = 1,
    parameter integer DEV_W     = 67,
    parameter integer CTX_TOTAL = 272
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
    input wire             cnt_untrusted,

    // RECORD WRITES AND THE FILTER
    input wire                   first_write,
    input wire [ `RRM_CTX_W-1:0] first_ctx,
    input wire [ `RRM_GEN_W-1:0] first_gen,
    input wire                   exp_write,
    input wire [ `RRM_CTX_W-1:0] exp_ctx,
    input wire [ `RRM_GEN_W-1:0] exp_gen,
    input wire [`RRM_STEP_W-1:0] exp_step,
    input wire                   exp_open,
    input wire                   take,
    input wire [ `RRM_CTX_W-1:0] take_ctx,
    input wire                   a_valid,
    input wire [ `RRM_GEN_W-1:0] a_gen,
    input wire [`RRM_STEP_W-1:0] a_step,
    input wire                   a_stale
);

  `include "rrm_defs.vh"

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

  localparam integer CTX_AW = $clog2(CTX_TOTAL);

  wire [CTX_AW-1:0] first_addr;
  wire [CTX_AW-1:0] exp_addr;
  wire [CTX_AW-1:0] take_addr;

  assign first_addr = first_ctx[CTX_AW-1:0];
  assign exp_addr   = exp_ctx[CTX_AW-1:0];
  assign take_addr  = take_ctx[CTX_AW-1:0];

  // RECORD OF EACH CONTEXT
  // One record per context, written by both ports, against which the two
  // records of the arbiter and their forwarding are checked.
  reg                      record_open[CTX_TOTAL];
  reg     [ RRM_GEN_W-1:0] record_gen [CTX_TOTAL];
  reg     [RRM_STEP_W-1:0] record_step[CTX_TOTAL];
  integer                  index;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < CTX_TOTAL; index = index + 1) begin
        record_open[index] <= 1'b0;
        record_gen[index]  <= {RRM_GEN_W{1'b0}};
        record_step[index] <= {RRM_STEP_W{1'b0}};
      end
    end else begin
      if (first_write) begin
        record_open[first_addr] <= 1'b1;
        record_gen[first_addr]  <= first_gen;
        record_step[first_addr] <= {RRM_STEP_W{1'b0}};
      end
      if (exp_write) begin
        record_open[exp_addr] <= exp_open;
        record_gen[exp_addr]  <= exp_gen;
        record_step[exp_addr] <= exp_step;
      end
    end
  end

  // ORDER OF THE TWO WRITE PORTS
  a_one_port_per_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(first_write && exp_write && (first_ctx == exp_ctx)));

  a_first_open_after_close :
  assert property (@(posedge clk) disable iff (!rst_n) first_write |-> !record_open[first_addr]);

  a_stage3_write_after_first_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp_write |-> record_open[exp_addr] && (record_gen[exp_addr] == exp_gen));

  // FILTER AGAINST THE RECORD
  // A result is judged against the record as it stands after the writes of
  // the cycle in which it is taken.
  reg                  want_valid_reg;
  reg                  want_open_reg;
  reg [ RRM_GEN_W-1:0] want_gen_reg;
  reg [RRM_STEP_W-1:0] want_step_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      want_valid_reg <= 1'b0;
    end else begin
      want_valid_reg <= take;
    end
    if (take) begin
      if (take_ctx >= CTX_TOTAL) begin
        want_open_reg <= 1'b0;
      end else if (exp_write && (exp_ctx == take_ctx)) begin
        want_open_reg <= exp_open;
        want_gen_reg  <= exp_gen;
        want_step_reg <= exp_step;
      end else if (first_write && (first_ctx == take_ctx)) begin
        want_open_reg <= 1'b1;
        want_gen_reg  <= first_gen;
        want_step_reg <= {RRM_STEP_W{1'b0}};
      end else begin
        want_open_reg <= record_open[take_addr];
        want_gen_reg  <= record_gen[take_addr];
        want_step_reg <= record_step[take_addr];
      end
    end
  end

  a_stale_by_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      a_valid |-> want_valid_reg &&
      (a_stale == (!want_open_reg || (want_gen_reg != a_gen) || (want_step_reg != a_step))));

endmodule

bind rrm_dec_arb rrm_dec_arb_checker #(
    .SOFT_EN  (SOFT_EN),
    .DEV_W    (DEV_W),
    .CTX_TOTAL(CTX_TOTAL)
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
    .cnt_untrusted   (cnt_untrusted),
    .first_write     (first_write),
    .first_ctx       (first_ctx_reg),
    .first_gen       (first_gen_reg),
    .exp_write       (exp_write),
    .exp_ctx         (exp_ctx),
    .exp_gen         (exp_gen),
    .exp_step        (exp_step),
    .exp_open        (exp_open),
    .take            (take),
    .take_ctx        (take_ctx),
    .a_valid         (a_valid_reg),
    .a_gen           (a_gen),
    .a_step          (a_step),
    .a_stale         (a_stale)
);
