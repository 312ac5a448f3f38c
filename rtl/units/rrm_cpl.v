// Completion queue with the descriptor copy that feeds cache updates and bank release.
`include "rrm_widths.vh"

module rrm_cpl #(
    parameter integer CTX_COUNT = 256,
    parameter integer CTX_TOTAL = 272
) (
    input wire clk,
    input wire rst_n,

    // DESCRIPTOR BROADCAST
    input wire                  desc_wr_valid,
    input wire [`RRM_CTX_W-1:0] desc_wr_ctx,
    input wire [`RRM_DSC_W-1:0] desc_wr_data,

    // COMPLETIONS FROM THE POLICY
    input wire                         cmp_valid,
    input wire [       `RRM_CTX_W-1:0] cmp_ctx,
    input wire [       `RRM_GEN_W-1:0] cmp_gen,
    input wire [`RRM_CPL_STATUS_W-1:0] cmp_status,
    input wire [  `RRM_CPL_PASS_W-1:0] cmp_pass,
    input wire [`RRM_CPL_METHOD_W-1:0] cmp_method,
    input wire                         cmp_hit,
    input wire                         cmp_clamp,
    input wire                         cmp_untrusted,
    input wire [ `RRM_CPL_READS_W-1:0] cmp_reads,
    input wire [      `RRM_STEP_W-1:0] cmp_step,
    input wire                         cmp_update,
    input wire [      `RRM_LEVELS-1:0] cmp_upd_levels,
    input wire [`RRM_HC_OFFSETS_W-1:0] cmp_upd_offsets,
    input wire [    `RRM_BLKGEN_W-1:0] cmp_upd_blkgen,

    // HOST COMPLETIONS
    output wire                  m_cpl_tvalid,
    input  wire                  m_cpl_tready,
    output wire [`RRM_CPL_W-1:0] m_cpl_tdata,

    // XOR MEMBER COMPLETIONS
    output wire                         xcpl_valid,
    input  wire                         xcpl_ready,
    output wire [       `RRM_CTX_W-1:0] xcpl_ctx,
    output wire [       `RRM_GEN_W-1:0] xcpl_gen,
    output wire [`RRM_CPL_STATUS_W-1:0] xcpl_status,
    output wire [  `RRM_CPL_PASS_W-1:0] xcpl_pass,

    // CACHE UPDATE
    output wire                         upd_valid,
    input  wire                         upd_ready,
    output wire [       `RRM_DIE_W-1:0] upd_die,
    output wire [     `RRM_BLOCK_W-1:0] upd_block,
    output wire [      `RRM_ZONE_W-1:0] upd_zone,
    output wire [        `RRM_PT_W-1:0] upd_pt,
    output wire [      `RRM_LEVELS-1:0] upd_levels,
    output wire [`RRM_HC_OFFSETS_W-1:0] upd_offsets,
    output wire [    `RRM_BLKGEN_W-1:0] upd_blkgen,

    // CONTEXT FREE AND BANK RELEASE
    output wire                  free_valid,
    output wire [`RRM_CTX_W-1:0] free_ctx,
    output wire                  release_valid,
    output wire                  release_bank,
    output wire                  cnt_completions
);

  `include "rrm_defs.vh"

  // DESCRIPTOR COPY FIELDS
  localparam integer CP_DIE_LSB = 0;
  localparam integer CP_BLOCK_LSB = CP_DIE_LSB + RRM_DIE_W;
  localparam integer CP_ZONE_LSB = CP_BLOCK_LSB + RRM_BLOCK_W;
  localparam integer CP_PT_LSB = CP_ZONE_LSB + RRM_ZONE_W;
  localparam integer CP_BANK_BIT = CP_PT_LSB + RRM_PT_W;
  localparam integer COPY_W = CP_BANK_BIT + 1;

  // UPDATE PAYLOAD FIELDS
  localparam integer UP_LEVELS_LSB = 0;
  localparam integer UP_OFFSETS_LSB = UP_LEVELS_LSB + RRM_LEVELS;
  localparam integer UP_BLKGEN_LSB = UP_OFFSETS_LSB + RRM_HC_OFFSETS_W;
  localparam integer UP_DIE_LSB = UP_BLKGEN_LSB + RRM_BLKGEN_W;
  localparam integer UP_BLOCK_LSB = UP_DIE_LSB + RRM_DIE_W;
  localparam integer UP_ZONE_LSB = UP_BLOCK_LSB + RRM_BLOCK_W;
  localparam integer UP_PT_LSB = UP_ZONE_LSB + RRM_ZONE_W;
  localparam integer UPD_W = UP_PT_LSB + RRM_PT_W;

  // QUEUE RECORD FIELDS
  localparam integer RC_CTX_LSB = 0;
  localparam integer RC_GEN_LSB = RC_CTX_LSB + RRM_CTX_W;
  localparam integer RC_STATUS_LSB = RC_GEN_LSB + RRM_GEN_W;
  localparam integer RC_PASS_LSB = RC_STATUS_LSB + RRM_CPL_STATUS_W;
  localparam integer RC_METHOD_LSB = RC_PASS_LSB + RRM_CW_COUNT;
  localparam integer RC_HIT_BIT = RC_METHOD_LSB + RRM_CPL_METHOD_W;
  localparam integer RC_CLAMP_BIT = RC_HIT_BIT + 1;
  localparam integer RC_UNTRUSTED_BIT = RC_CLAMP_BIT + 1;
  localparam integer RC_READS_LSB = RC_UNTRUSTED_BIT + 1;
  localparam integer RC_STEP_LSB = RC_READS_LSB + RRM_CPL_READS_W;
  localparam integer RC_UPDATE_BIT = RC_STEP_LSB + RRM_STEP_W;
  localparam integer RC_BANK_BIT = RC_UPDATE_BIT + 1;
  localparam integer RC_UPD_LSB = RC_BANK_BIT + 1;
  localparam integer RECORD_W = RC_UPD_LSB + UPD_W;

  localparam integer QUEUE_LEVEL_W = $clog2(CTX_TOTAL + 1);
  localparam integer ADDR_W = $clog2(CTX_TOTAL);
  localparam [RRM_CTX_W-1:0] MEMBER_FIRST = CTX_COUNT[RRM_CTX_W-1:0];

  // DESCRIPTOR COPY
  wire [COPY_W-1:0] copy_wr_data;
  wire [COPY_W-1:0] copy_rd_data;

  assign copy_wr_data[CP_DIE_LSB+:RRM_DIE_W] = desc_wr_data[RRM_DSC_DIE_LSB+:RRM_DIE_W];
  assign copy_wr_data[CP_BLOCK_LSB+:RRM_BLOCK_W] = desc_wr_data[RRM_DSC_BLOCK_LSB+:RRM_BLOCK_W];
  assign copy_wr_data[CP_ZONE_LSB+:RRM_ZONE_W] = desc_wr_data[RRM_DSC_ZONE_LSB+:RRM_ZONE_W];
  assign copy_wr_data[CP_PT_LSB+:RRM_PT_W] = desc_wr_data[RRM_DSC_PT_LSB+:RRM_PT_W];
  assign copy_wr_data[CP_BANK_BIT] = desc_wr_data[RRM_DSC_BANK_BIT];

  rrm_ram_1r1w #(
      .WIDTH(COPY_W),
      .DEPTH(CTX_TOTAL)
  ) u_copy_ram (
      .clk    (clk),
      .rd_en  (cmp_valid),
      .rd_addr(cmp_ctx[ADDR_W-1:0]),
      .rd_data(copy_rd_data),
      .wr_en  (desc_wr_valid),
      .wr_addr(desc_wr_ctx[ADDR_W-1:0]),
      .wr_data(copy_wr_data)
  );

  // COMPLETION REGISTER
  reg                         rec_valid_reg;
  reg                         forward_reg;
  reg  [          COPY_W-1:0] forward_data_reg;
  reg  [     RC_BANK_BIT-1:0] rec_fields_reg;
  reg  [      RRM_LEVELS-1:0] rec_levels_reg;
  reg  [RRM_HC_OFFSETS_W-1:0] rec_offsets_reg;
  reg  [    RRM_BLKGEN_W-1:0] rec_blkgen_reg;
  wire [          COPY_W-1:0] rec_copy;
  wire [        RECORD_W-1:0] rec_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_valid_reg <= 1'b0;
    end else begin
      rec_valid_reg <= cmp_valid;
    end
  end

  // A descriptor written in the same cycle is forwarded, because the copy returns the old word.
  always @(posedge clk) begin
    if (cmp_valid) begin
      forward_reg <= desc_wr_valid && (desc_wr_ctx == cmp_ctx);
      forward_data_reg <= copy_wr_data;
      rec_fields_reg <= {
        cmp_update,
        cmp_step,
        cmp_reads,
        cmp_untrusted,
        cmp_clamp,
        cmp_hit,
        cmp_method,
        cmp_pass,
        cmp_status,
        cmp_gen,
        cmp_ctx
      };
      rec_levels_reg <= cmp_upd_levels;
      rec_offsets_reg <= cmp_upd_offsets;
      rec_blkgen_reg <= cmp_upd_blkgen;
    end
  end

  assign rec_copy = forward_reg ? forward_data_reg : copy_rd_data;
  assign rec_data = {
    rec_copy[CP_PT_LSB+:RRM_PT_W],
    rec_copy[CP_ZONE_LSB+:RRM_ZONE_W],
    rec_copy[CP_BLOCK_LSB+:RRM_BLOCK_W],
    rec_copy[CP_DIE_LSB+:RRM_DIE_W],
    rec_blkgen_reg,
    rec_offsets_reg,
    rec_levels_reg,
    rec_copy[CP_BANK_BIT],
    rec_fields_reg
  };

  // COMPLETION QUEUE
  wire                     queue_in_ready;
  wire                     head_valid;
  wire                     head_pop;
  wire [     RECORD_W-1:0] head;
  wire [QUEUE_LEVEL_W-1:0] queue_level;

  rrm_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(CTX_TOTAL)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rec_valid_reg),
      .in_ready (queue_in_ready),
      .in_data  (rec_data),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .level    (queue_level)
  );

  // HEAD FIELDS
  wire [RRM_CTX_W-1:0] head_ctx;
  wire                 head_member;
  wire                 head_update;
  wire [    UPD_W-1:0] head_upd;

  assign head_ctx = head[RC_CTX_LSB+:RRM_CTX_W];
  assign head_member = (head_ctx >= MEMBER_FIRST);
  assign head_update = head[RC_UPDATE_BIT];
  assign head_upd = head[RC_UPD_LSB+:UPD_W];

  // The queue holds one record per context, so it is never full when the policy completes.
  wire             unused_ok = ^{queue_in_ready, queue_level};

  // HOST OUTPUT
  // An update record is first shown only while the cache can take the update, so both leave
  // together. If the cache drops ready after m_cpl is shown, the update waits in a pending
  // register and the next update record is held back until it has gone.
  reg              shown_reg;
  reg              pending_reg;
  reg  [UPD_W-1:0] pending_data_reg;
  wire             host_valid;
  wire             host_take;
  wire             member_take;
  wire             update_now;
  wire [UPD_W-1:0] upd_data;

  assign host_valid = rst_n && head_valid && !head_member &&
      (!head_update || shown_reg || (upd_ready && !pending_reg));
  assign host_take = host_valid && m_cpl_tready;
  assign member_take = xcpl_valid && xcpl_ready;
  assign head_pop = host_take || member_take;
  assign update_now = host_take && head_update;

  always @(posedge clk) begin
    if (!rst_n) begin
      shown_reg   <= 1'b0;
      pending_reg <= 1'b0;
    end else begin
      shown_reg   <= host_valid && !m_cpl_tready;
      pending_reg <= pending_reg ? !upd_ready : (update_now && !upd_ready);
    end
  end

  always @(posedge clk) begin
    if (!pending_reg) begin
      pending_data_reg <= head_upd;
    end
  end

  assign m_cpl_tvalid = host_valid;
  assign m_cpl_tdata[RRM_CPL_TAG_LSB+:RRM_TAG_W] = head_ctx[0+:RRM_TAG_W];
  assign m_cpl_tdata[RRM_CPL_STATUS_LSB+:RRM_CPL_STATUS_W] = head[RC_STATUS_LSB+:RRM_CPL_STATUS_W];
  assign m_cpl_tdata[RRM_CPL_PASS_LSB+:RRM_CW_COUNT] = head[RC_PASS_LSB+:RRM_CW_COUNT];
  assign m_cpl_tdata[RRM_CPL_METHOD_LSB+:RRM_CPL_METHOD_W] = head[RC_METHOD_LSB+:RRM_CPL_METHOD_W];
  assign m_cpl_tdata[RRM_CPL_HIT_BIT] = head[RC_HIT_BIT];
  assign m_cpl_tdata[RRM_CPL_CLAMP_BIT] = head[RC_CLAMP_BIT];
  assign m_cpl_tdata[RRM_CPL_UNTRUSTED_BIT] = head[RC_UNTRUSTED_BIT];
  assign m_cpl_tdata[RRM_CPL_UNTRUSTED_BIT+1+:RRM_CPL_READS_LSB-RRM_CPL_UNTRUSTED_BIT-1] =
      {(RRM_CPL_READS_LSB - RRM_CPL_UNTRUSTED_BIT - 1) {1'b0}};
  assign m_cpl_tdata[RRM_CPL_READS_LSB+:RRM_CPL_READS_W] = head[RC_READS_LSB+:RRM_CPL_READS_W];
  assign m_cpl_tdata[RRM_CPL_STEP_LSB+:RRM_STEP_W] = head[RC_STEP_LSB+:RRM_STEP_W];
  assign m_cpl_tdata[RRM_CPL_W-1:RRM_CPL_STEP_LSB+RRM_STEP_W] =
      {(RRM_CPL_W - RRM_CPL_STEP_LSB - RRM_STEP_W) {1'b0}};

  // CACHE UPDATE
  assign upd_valid = pending_reg || update_now;
  assign upd_data = pending_reg ? pending_data_reg : head_upd;
  assign upd_levels = upd_data[UP_LEVELS_LSB+:RRM_LEVELS];
  assign upd_offsets = upd_data[UP_OFFSETS_LSB+:RRM_HC_OFFSETS_W];
  assign upd_blkgen = upd_data[UP_BLKGEN_LSB+:RRM_BLKGEN_W];
  assign upd_die = upd_data[UP_DIE_LSB+:RRM_DIE_W];
  assign upd_block = upd_data[UP_BLOCK_LSB+:RRM_BLOCK_W];
  assign upd_zone = upd_data[UP_ZONE_LSB+:RRM_ZONE_W];
  assign upd_pt = upd_data[UP_PT_LSB+:RRM_PT_W];

  // MEMBER OUTPUT
  assign xcpl_valid = rst_n && head_valid && head_member;
  assign xcpl_ctx = head_ctx;
  assign xcpl_gen = head[RC_GEN_LSB+:RRM_GEN_W];
  assign xcpl_status = head[RC_STATUS_LSB+:RRM_CPL_STATUS_W];
  assign xcpl_pass = head[RC_PASS_LSB+:RRM_CW_COUNT];

  // FREE AND RELEASE
  reg release_valid_reg;
  reg release_bank_reg;
  reg cnt_completions_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      release_valid_reg   <= 1'b0;
      cnt_completions_reg <= 1'b0;
    end else begin
      release_valid_reg   <= head_pop;
      cnt_completions_reg <= host_take;
    end
  end

  always @(posedge clk) begin
    if (head_pop) begin
      release_bank_reg <= head[RC_BANK_BIT];
    end
  end

  assign free_valid = head_pop;
  assign free_ctx = head_ctx;
  assign release_valid = release_valid_reg;
  assign release_bank = release_bank_reg;
  assign cnt_completions = cnt_completions_reg;

endmodule
