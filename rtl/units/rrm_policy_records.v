// Per-context arrays of the policy engine: start records, first-read offsets, descriptors and job state.
`include "rrm_widths.vh"

module rrm_policy_records #(
    parameter integer CTX_TOTAL = 272,
    parameter integer STATE_W   = 64
) (
    input wire clk,
    input wire rst_n,

    // START RECORDS
    input wire                         result_valid,
    input wire [       `RRM_CTX_W-1:0] result_ctx,
    input wire [       `RRM_GEN_W-1:0] result_gen,
    input wire                         result_hit,
    input wire [`RRM_HC_OFFSETS_W-1:0] result_offsets,
    input wire [`RRM_TEMP_TERMS_W-1:0] result_temp,
    input wire [    `RRM_BLKGEN_W-1:0] result_blkgen,

    // FIRST READ OFFSETS
    input wire                      first_valid,
    input wire [    `RRM_CTX_W-1:0] first_ctx,
    input wire [`RRM_OFFSETS_W-1:0] first_offsets,

    // DESCRIPTOR COPY
    input wire                  desc_wr_valid,
    input wire [`RRM_CTX_W-1:0] desc_wr_ctx,
    input wire [`RRM_DSC_W-1:0] desc_wr_data,

    // READ
    input wire                  rd_en,
    input wire [`RRM_CTX_W-1:0] rd_ctx,

    // STATE WRITE
    input wire                  state_wr_en,
    input wire [`RRM_CTX_W-1:0] state_wr_ctx,
    input wire [   STATE_W-1:0] state_wr_data,

    // READ DATA
    output wire                         start_valid,
    output wire [       `RRM_GEN_W-1:0] start_gen,
    output wire                         start_hit,
    output wire [`RRM_HC_OFFSETS_W-1:0] start_offsets,
    output wire [`RRM_TEMP_TERMS_W-1:0] start_temp,
    output wire [    `RRM_BLKGEN_W-1:0] start_blkgen,
    output wire [   `RRM_OFFSETS_W-1:0] first_offsets_rd,
    output wire [       `RRM_DIE_W-1:0] job_die,
    output wire                         job_host,
    output wire [        `RRM_PT_W-1:0] job_pt,
    output wire                         job_bank,
    output wire [    `RRM_CW_COUNT-1:0] job_mask,
    output wire                         state_valid,
    output wire [          STATE_W-1:0] state_rd
);

  `include "rrm_defs.vh"

  localparam integer CTX_AW = $clog2(CTX_TOTAL);
  localparam [RRM_CTX_W:0] CTX_LIMIT = CTX_TOTAL[RRM_CTX_W:0];
  localparam integer START_W = RRM_GEN_W + 1 + RRM_TEMP_TERMS_W + RRM_HC_OFFSETS_W + RRM_BLKGEN_W;
  localparam integer DESC_W = RRM_DIE_W + 1 + RRM_PT_W + RRM_CW_COUNT + 1;

  wire [CTX_AW-1:0] rd_addr;
  wire [CTX_AW-1:0] result_addr;
  wire [CTX_AW-1:0] first_addr;
  wire [CTX_AW-1:0] desc_addr;
  wire              rd_in_range;
  wire              result_in_range;
  wire              first_in_range;
  wire              desc_in_range;

  assign rd_addr = rd_ctx[CTX_AW-1:0];
  assign result_addr = result_ctx[CTX_AW-1:0];
  assign first_addr = first_ctx[CTX_AW-1:0];
  assign desc_addr = desc_wr_ctx[CTX_AW-1:0];
  assign rd_in_range = ({1'b0, rd_ctx} < CTX_LIMIT);
  assign result_in_range = ({1'b0, result_ctx} < CTX_LIMIT);
  assign first_in_range = ({1'b0, first_ctx} < CTX_LIMIT);
  assign desc_in_range = ({1'b0, desc_wr_ctx} < CTX_LIMIT);

  // START RECORD ARRAY
  wire [  START_W-1:0] start_ram_rd;
  wire [  START_W-1:0] start_rd;
  reg  [CTX_TOTAL-1:0] start_valid_reg;

  rrm_ram_1r1w #(
      .WIDTH(START_W),
      .DEPTH(CTX_TOTAL)
  ) u_start_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(start_ram_rd),
      .wr_en  (result_valid && result_in_range),
      .wr_addr(result_addr),
      .wr_data({result_blkgen, result_offsets, result_temp, result_hit, result_gen})
  );

  // FIRST READ OFFSET ARRAY
  wire [RRM_OFFSETS_W-1:0] first_ram_rd;

  rrm_ram_1r1w #(
      .WIDTH(RRM_OFFSETS_W),
      .DEPTH(CTX_TOTAL)
  ) u_first_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(first_ram_rd),
      .wr_en  (first_valid && first_in_range),
      .wr_addr(first_addr),
      .wr_data(first_offsets)
  );

  // DESCRIPTOR ARRAY
  wire [DESC_W-1:0] desc_rd;

  rrm_ram_1r1w #(
      .WIDTH(DESC_W),
      .DEPTH(CTX_TOTAL)
  ) u_desc_ram (
      .clk(clk),
      .rd_en(rd_en),
      .rd_addr(rd_addr),
      .rd_data(desc_rd),
      .wr_en(desc_wr_valid && desc_in_range),
      .wr_addr(desc_addr),
      .wr_data({
        desc_wr_data[RRM_DSC_BANK_BIT],
        desc_wr_data[RRM_DSC_CWMASK_LSB+:RRM_CW_COUNT],
        desc_wr_data[RRM_DSC_PT_LSB+:RRM_PT_W],
        desc_wr_data[RRM_DSC_HOST_BIT],
        desc_wr_data[RRM_DSC_DIE_LSB+:RRM_DIE_W]
      })
  );

  // JOB STATE ARRAY
  // The decision's write is registered and lands while its event is in
  // stage 2. The hold-back keeps the context's next event out of the read
  // stage until stage 3 has passed, so no read sees the old word.
  reg [  STATE_W-1:0] state_wr_reg;
  reg                 state_wr_en_reg;
  reg [   CTX_AW-1:0] state_wr_addr_reg;
  reg [CTX_TOTAL-1:0] state_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_wr_en_reg <= 1'b0;
    end else begin
      state_wr_en_reg <= state_wr_en;
    end
  end

  always @(posedge clk) begin
    state_wr_reg      <= state_wr_data;
    state_wr_addr_reg <= state_wr_ctx[CTX_AW-1:0];
  end

  rrm_ram_1r1w #(
      .WIDTH(STATE_W),
      .DEPTH(CTX_TOTAL)
  ) u_state_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(state_rd),
      .wr_en  (state_wr_en_reg),
      .wr_addr(state_wr_addr_reg),
      .wr_data(state_wr_reg)
  );

  // VALID BITS
  reg               rd_in_range_reg;
  reg               start_valid_rd_reg;
  reg               state_valid_rd_reg;

  // A start record written in the cycle of its read is forwarded, because the
  // array returns the old word then. This keeps the lookup result out of the
  // event arbitration path.
  reg               start_fwd_reg;
  reg [START_W-1:0] start_fwd_data_reg;

  always @(posedge clk) begin
    if (rd_en) begin
      start_fwd_reg <= result_valid && result_in_range && (result_ctx == rd_ctx);
    end
    if (result_valid) begin
      start_fwd_data_reg <= {result_blkgen, result_offsets, result_temp, result_hit, result_gen};
    end
  end

  assign start_rd = start_fwd_reg ? start_fwd_data_reg : start_ram_rd;

  // The first read's offsets come a cycle after the start record. A read in
  // the cycle of their write takes the forwarded word. A read in the cycle of
  // the start record is in stage 1 when they arrive, so it takes them from the
  // port, which carries that context then.
  reg                     first_fwd_reg;
  reg [RRM_OFFSETS_W-1:0] first_fwd_data_reg;

  always @(posedge clk) begin
    if (rd_en) begin
      first_fwd_reg <= first_valid && first_in_range && (first_ctx == rd_ctx);
    end
    if (first_valid) begin
      first_fwd_data_reg <= first_offsets;
    end
  end

  assign first_offsets_rd = start_fwd_reg ? first_offsets :
      (first_fwd_reg ? first_fwd_data_reg : first_ram_rd);

  always @(posedge clk) begin
    if (!rst_n) begin
      start_valid_reg <= {CTX_TOTAL{1'b0}};
      state_valid_reg <= {CTX_TOTAL{1'b0}};
    end else begin
      if (result_valid && result_in_range) begin
        start_valid_reg[result_addr] <= 1'b1;
      end
      if (state_wr_en_reg) begin
        state_valid_reg[state_wr_addr_reg] <= 1'b1;
      end
    end
  end

  // The valid bits have fewer rows than the address reaches, so reads are guarded.
  wire start_valid_bit;
  wire state_valid_bit;

  assign start_valid_bit = ({{(RRM_CTX_W + 1 - CTX_AW) {1'b0}}, rd_addr} < CTX_LIMIT) ? start_valid_reg[rd_addr] : 1'b0;
  assign state_valid_bit = ({{(RRM_CTX_W + 1 - CTX_AW) {1'b0}}, rd_addr} < CTX_LIMIT) ? state_valid_reg[rd_addr] : 1'b0;

  always @(posedge clk) begin
    if (rd_en) begin
      rd_in_range_reg <= rd_in_range;
      start_valid_rd_reg <= rd_in_range && (start_valid_bit || (result_valid && (result_ctx == rd_ctx)));
      state_valid_rd_reg <= rd_in_range && state_valid_bit;
    end
  end

  assign start_valid = rd_in_range_reg && start_valid_rd_reg;
  assign state_valid = state_valid_rd_reg;

  // RECORD FIELDS
  assign start_gen = start_rd[0+:RRM_GEN_W];
  assign start_hit = start_rd[RRM_GEN_W];
  assign start_temp = start_rd[RRM_GEN_W+1+:RRM_TEMP_TERMS_W];
  assign start_offsets = start_rd[RRM_GEN_W+1+RRM_TEMP_TERMS_W+:RRM_HC_OFFSETS_W];
  assign start_blkgen = start_rd[RRM_GEN_W+1+RRM_TEMP_TERMS_W+RRM_HC_OFFSETS_W+:RRM_BLKGEN_W];

  assign job_die = desc_rd[0+:RRM_DIE_W];
  assign job_host = desc_rd[RRM_DIE_W];
  assign job_pt = desc_rd[RRM_DIE_W+1+:RRM_PT_W];
  assign job_mask = desc_rd[RRM_DIE_W+1+RRM_PT_W+:RRM_CW_COUNT];
  assign job_bank = desc_rd[DESC_W-1];

  // Upper context bits are unused when the context count is a power of two
  wire unused_ok = ^state_wr_ctx;

endmodule
