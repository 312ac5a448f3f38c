// Decoder result intake: hard and soft merge, stale-id filter and classification.
`include "rrm_widths.vh"

module rrm_dec_arb #(
    parameter integer SOFT_EN = 1,
    parameter integer CTX_COUNT = 256,
    parameter integer XOR_EN = 1
) (
    input wire clk,
    input wire rst_n,

    // HARD DECODER RESULTS
    input  wire                  s_hdec_valid,
    output wire                  s_hdec_ready,
    input  wire [`RRM_DEC_W-1:0] s_hdec_data,

    // SOFT DECODER RESULTS
    input  wire                  s_sdec_valid,
    output wire                  s_sdec_ready,
    input  wire [`RRM_DEC_W-1:0] s_sdec_data,

    // LOOKUP RESULTS
    input wire                  result_valid,
    input wire [`RRM_CTX_W-1:0] result_ctx,
    input wire [`RRM_GEN_W-1:0] result_gen,

    // EXPECTATION WRITES
    input wire                   exp_valid,
    input wire [ `RRM_CTX_W-1:0] exp_ctx,
    input wire [ `RRM_GEN_W-1:0] exp_gen,
    input wire [`RRM_STEP_W-1:0] exp_step,
    input wire                   exp_open,

    // DECODE EVENTS
    output wire                     dev_valid,
    input  wire                     dev_ready,
    output wire [   `RRM_CTX_W-1:0] dev_ctx,
    output wire [   `RRM_GEN_W-1:0] dev_gen,
    output wire [  `RRM_STEP_W-1:0] dev_step,
    output wire [`RRM_CW_IDX_W-1:0] dev_cw,
    output wire [ `RRM_CLASS_W-1:0] dev_class,
    output wire                     dev_soft,
    output wire [  `RRM_CORR_W-1:0] dev_corr,
    output wire [  `RRM_SYND_W-1:0] dev_synd,
    output wire [  `RRM_ONES_W-1:0] dev_ones,
    output wire                     dev_synonly,

    // CONFIGURATION
    input wire [`RRM_CORR_W-1:0] cfg_trust,
    input wire [`RRM_ONES_W-1:0] cfg_erased_ones,
    input wire [`RRM_ONES_W-1:0] cfg_pi_ones,

    // EVENT COUNTS
    output wire cnt_stale_decode,
    output wire cnt_untrusted
);

  `include "rrm_defs.vh"

  localparam integer CTX_TOTAL = CTX_COUNT + ((XOR_EN != 0) ? RRM_MEMBER_CTX : 0);
  localparam integer CTX_AW = $clog2(CTX_TOTAL);
  localparam [RRM_CTX_W:0] CTX_LIMIT = CTX_TOTAL[RRM_CTX_W:0];
  localparam integer REC_W = RRM_GEN_W + RRM_STEP_W;
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam [OUT_LEVEL_W-1:0] OUT_LAST_FREE = OUT_DEPTH[OUT_LEVEL_W-1:0] - 1'b1;
  localparam integer DEV_W = RRM_CTX_W + RRM_GEN_W + RRM_STEP_W + RRM_CW_IDX_W + RRM_CLASS_W + 1 +
      RRM_CORR_W + RRM_SYND_W + RRM_ONES_W + 1;
  localparam integer SOFT_PORT = (SOFT_EN != 0) ? 1 : 0;

  reg                    a_valid_reg;

  // PORT SELECT
  wire [            1:0] request;
  wire [            1:0] grant;
  wire                   grant_valid;
  wire                   room;
  wire                   take;
  wire [  RRM_DEC_W-1:0] take_data;
  wire [  RRM_CTX_W-1:0] take_ctx;
  wire [     CTX_AW-1:0] take_addr;
  wire                   take_in_range;
  wire [OUT_LEVEL_W-1:0] out_level;

  assign request = {s_sdec_valid && (SOFT_PORT == 1), s_hdec_valid};
  assign room = (out_level + {{(OUT_LEVEL_W - 1) {1'b0}}, a_valid_reg}) <= OUT_LAST_FREE;
  assign take = rst_n && room && grant_valid;
  assign s_hdec_ready = rst_n && room && grant[0];
  assign s_sdec_ready = rst_n && room && grant[1] && (SOFT_PORT == 1);
  assign take_data = grant[1] ? s_sdec_data : s_hdec_data;
  assign take_ctx = take_data[RRM_DEC_CTX_LSB+:RRM_CTX_W];
  assign take_addr = take_ctx[CTX_AW-1:0];
  assign take_in_range = ({1'b0, take_ctx} < CTX_LIMIT);

  rrm_rr_arb #(
      .N(2)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (take),
      .grant      (grant),
      .grant_valid(grant_valid)
  );

  // EXPECTATION RECORDS
  // Step 0 opens in a record of its own, one register after the lookup result,
  // because the first step reaches the die without passing through the policy.
  // The policy reads no event of a job before its lookup result and writes the
  // close in the cycle its completion leaves, so a close always lands before the
  // next open of its context and every stage-3 write of a job after its open.
  reg                  first_valid_reg;
  reg  [RRM_CTX_W-1:0] first_ctx_reg;
  reg  [RRM_GEN_W-1:0] first_gen_reg;
  reg  [CTX_TOTAL-1:0] open_reg;
  reg  [CTX_TOTAL-1:0] first_live_reg;  // step 0 record holds the live expectation
  wire [    REC_W-1:0] rec_rd_data;
  wire [RRM_GEN_W-1:0] first_rd_data;
  wire [   CTX_AW-1:0] exp_addr;
  wire                 exp_in_range;
  wire                 exp_write;
  wire [   CTX_AW-1:0] first_addr;
  wire                 first_in_range;
  wire                 first_write;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_valid_reg <= 1'b0;
    end else begin
      first_valid_reg <= result_valid;
    end
  end

  always @(posedge clk) begin
    first_ctx_reg <= result_ctx;
    first_gen_reg <= result_gen;
  end

  assign exp_addr = exp_ctx[CTX_AW-1:0];
  assign exp_in_range = ({1'b0, exp_ctx} < CTX_LIMIT);
  assign exp_write = exp_valid && exp_in_range;
  assign first_addr = first_ctx_reg[CTX_AW-1:0];
  assign first_in_range = ({1'b0, first_ctx_reg} < CTX_LIMIT);
  assign first_write = first_valid_reg && first_in_range;

  rrm_ram_1r1w #(
      .WIDTH(REC_W),
      .DEPTH(CTX_TOTAL)
  ) u_rec_ram (
      .clk    (clk),
      .rd_en  (take),
      .rd_addr(take_addr),
      .rd_data(rec_rd_data),
      .wr_en  (exp_write),
      .wr_addr(exp_addr),
      .wr_data({exp_gen, exp_step})
  );

  rrm_ram_1r1w #(
      .WIDTH(RRM_GEN_W),
      .DEPTH(CTX_TOTAL)
  ) u_first_ram (
      .clk    (clk),
      .rd_en  (take),
      .rd_addr(take_addr),
      .rd_data(first_rd_data),
      .wr_en  (first_write),
      .wr_addr(first_addr),
      .wr_data(first_gen_reg)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg       <= {CTX_TOTAL{1'b0}};
      first_live_reg <= {CTX_TOTAL{1'b0}};
    end else begin
      if (first_write) begin
        open_reg[first_addr]       <= 1'b1;
        first_live_reg[first_addr] <= 1'b1;
      end
      if (exp_write) begin
        open_reg[exp_addr]       <= exp_open;
        first_live_reg[exp_addr] <= 1'b0;
      end
    end
  end

  // The bit arrays have fewer rows than the address reaches, so reads are guarded.
  wire take_row;
  wire open_bit;
  wire first_live_bit;

  assign take_row = ({{(RRM_CTX_W + 1 - CTX_AW) {1'b0}}, take_addr} < CTX_LIMIT);
  assign open_bit = take_row ? open_reg[take_addr] : 1'b0;
  assign first_live_bit = take_row ? first_live_reg[take_addr] : 1'b0;

  // STAGE A: RECORD READ
  // The record RAMs return the old word when either port writes the context
  // in the cycle a result is taken, so both writes are forwarded.
  reg [RRM_DEC_W-1:0] a_data_reg;
  reg                 a_soft_reg;
  reg                 a_in_range_reg;
  reg                 a_open_reg;
  reg                 a_first_live_reg;
  reg                 a_fwd_reg;
  reg [    REC_W-1:0] a_fwd_rec_reg;
  reg                 a_fwd_open_reg;
  reg                 a_fwd_first_reg;
  reg [RRM_GEN_W-1:0] a_fwd_first_gen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= take;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      a_data_reg <= take_data;
      a_soft_reg <= grant[1];
      a_in_range_reg <= take_in_range;
      a_open_reg <= take_in_range && open_bit;
      a_first_live_reg <= first_live_bit;
      a_fwd_reg <= exp_valid && (exp_ctx == take_ctx);
      a_fwd_rec_reg <= {exp_gen, exp_step};
      a_fwd_open_reg <= exp_open;
      a_fwd_first_reg <= first_valid_reg && (first_ctx_reg == take_ctx);
      a_fwd_first_gen_reg <= first_gen_reg;
    end
  end

  // STALE FILTER
  wire [   RRM_CTX_W-1:0] a_ctx;
  wire [   RRM_GEN_W-1:0] a_gen;
  wire [  RRM_STEP_W-1:0] a_step;
  wire [RRM_CW_IDX_W-1:0] a_cw;
  wire                    a_pass;
  wire [  RRM_CORR_W-1:0] a_corr;
  wire [  RRM_SYND_W-1:0] a_synd;
  wire [  RRM_ONES_W-1:0] a_ones;
  wire                    a_synonly;
  wire                    a_first;
  wire [   RRM_GEN_W-1:0] a_first_gen;
  wire [       REC_W-1:0] a_first_rec;
  wire [       REC_W-1:0] a_rec;
  wire                    a_open;
  wire                    a_stale;

  assign a_ctx       = a_data_reg[RRM_DEC_CTX_LSB+:RRM_CTX_W];
  assign a_gen       = a_data_reg[RRM_DEC_GEN_LSB+:RRM_GEN_W];
  assign a_step      = a_data_reg[RRM_DEC_STEP_LSB+:RRM_STEP_W];
  assign a_cw        = a_data_reg[RRM_DEC_CW_LSB+:RRM_CW_IDX_W];
  assign a_pass      = a_data_reg[RRM_DEC_PASS_BIT];
  assign a_corr      = a_data_reg[RRM_DEC_CORR_LSB+:RRM_CORR_W];
  assign a_synd      = a_data_reg[RRM_DEC_SYND_LSB+:RRM_SYND_W];
  assign a_ones      = a_data_reg[RRM_DEC_ONES_LSB+:RRM_ONES_W];
  assign a_synonly   = a_data_reg[RRM_DEC_SYNONLY_BIT];

  assign a_first     = a_fwd_first_reg || a_first_live_reg;
  assign a_first_gen = a_fwd_first_reg ? a_fwd_first_gen_reg : first_rd_data;
  assign a_first_rec = {a_first_gen, {RRM_STEP_W{1'b0}}};
  assign a_rec       = a_fwd_reg ? a_fwd_rec_reg : (a_first ? a_first_rec : rec_rd_data);
  assign a_open      = a_fwd_reg ? a_fwd_open_reg : (a_fwd_first_reg || a_open_reg);
  assign a_stale     = !a_in_range_reg || !a_open || (a_rec != {a_gen, a_step});

  // CLASSIFICATION
  // An all-zero page is a valid codeword and decodes as a pass, so the
  // ones-count checks come ahead of the pass bit.
  reg [RRM_CLASS_W-1:0] a_class;

  always @* begin
    if (a_ones >= cfg_erased_ones) begin
      a_class = RRM_CLASS_ERASED;
    end else if (a_ones <= cfg_pi_ones) begin
      a_class = RRM_CLASS_PROGRAM_INTERRUPTED;
    end else if (a_pass && (a_corr > cfg_trust)) begin
      a_class = RRM_CLASS_UNTRUSTED;
    end else if (a_pass) begin
      a_class = RRM_CLASS_PASS;
    end else begin
      a_class = RRM_CLASS_FAIL;
    end
  end

  // EVENT QUEUE
  wire             push;
  wire [DEV_W-1:0] push_data;
  wire [DEV_W-1:0] out_data;
  wire             push_ready;

  assign push = a_valid_reg && !a_stale;
  assign push_data = {
    a_ctx, a_gen, a_step, a_cw, a_class, a_soft_reg, a_corr, a_synd, a_ones, a_synonly
  };

  rrm_fifo #(
      .WIDTH(DEV_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (push_ready),
      .in_data  (push_data),
      .out_valid(dev_valid),
      .out_ready(dev_ready),
      .out_data (out_data),
      .level    (out_level)
  );

  assign {dev_ctx, dev_gen, dev_step, dev_cw, dev_class, dev_soft, dev_corr, dev_synd, dev_ones,
          dev_synonly} = out_data;

  // COUNTS
  reg stale_reg;
  reg untrusted_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stale_reg     <= 1'b0;
      untrusted_reg <= 1'b0;
    end else begin
      stale_reg     <= a_valid_reg && a_stale;
      untrusted_reg <= push && (a_class == RRM_CLASS_UNTRUSTED);
    end
  end

  assign cnt_stale_decode = stale_reg;
  assign cnt_untrusted = untrusted_reg;

  wire unused_ok = push_ready;

endmodule
