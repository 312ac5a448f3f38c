// Retry policy engine: event intake, per-job decision pipeline and output queues.
module rrm_policy #(
    parameter integer CTX_COUNT = 256,
    parameter integer XOR_EN = 1,
    parameter integer SOFT_EN = 1
) (
    input wire clk,
    input wire rst_n,

    // LOOKUP RESULTS
    input wire         result_valid,
    input wire [  8:0] result_ctx,
    input wire [  3:0] result_gen,
    input wire [  6:0] result_die,
    input wire         result_host,
    input wire [  1:0] result_pt,
    input wire [  3:0] result_cwmask,
    input wire         result_hit,
    input wire [104:0] result_offsets,
    input wire [  3:0] result_conf,
    input wire [  7:0] result_blkgen,

    // DESCRIPTOR BROADCAST
    input wire         desc_wr_valid,
    input wire [  8:0] desc_wr_ctx,
    input wire [110:0] desc_wr_data,

    // STEP ENQUEUE
    output wire         step_valid,
    input  wire         step_ready,
    output wire [  8:0] step_ctx,
    output wire [  3:0] step_gen,
    output wire [  5:0] step_num,
    output wire [  6:0] step_die,
    output wire         step_host,
    output wire [  1:0] step_pt,
    output wire [104:0] step_offsets,
    output wire [  3:0] step_mask,
    output wire [  3:0] step_syn_mask,
    output wire         step_soft,
    output wire [  2:0] step_senses,
    output wire [ 11:0] step_slots,
    output wire [ 15:0] step_slot_gens,

    // STEP EVENTS
    input  wire        sev_valid,
    output wire        sev_ready,
    input  wire [ 8:0] sev_ctx,
    input  wire [ 3:0] sev_gen,
    input  wire [ 5:0] sev_step,
    input  wire [ 2:0] sev_result,
    input  wire        sev_issued,
    input  wire        sev_data_out,
    input  wire [15:0] sev_deadline,

    // REMOVAL REQUESTS
    output wire       rm_valid,
    input  wire       rm_ready,
    output wire [8:0] rm_ctx,
    output wire [3:0] rm_gen,

    // DECODE EVENTS
    input  wire        dev_valid,
    output wire        dev_ready,
    input  wire [ 8:0] dev_ctx,
    input  wire [ 3:0] dev_gen,
    input  wire [ 5:0] dev_step,
    input  wire [ 1:0] dev_cw,
    input  wire [ 2:0] dev_class,
    input  wire        dev_soft,
    input  wire [11:0] dev_corr,
    input  wire [12:0] dev_synd,
    input  wire [15:0] dev_ones,
    input  wire        dev_synonly,

    // DECODE EXPECTATIONS
    output wire       exp_valid,
    output wire [8:0] exp_ctx,
    output wire [3:0] exp_gen,
    output wire [5:0] exp_step,
    output wire       exp_open,

    // TIMER EVENTS
    input  wire       tev_valid,
    output wire       tev_ready,
    input  wire [8:0] tev_ctx,
    input  wire [3:0] tev_gen,
    input  wire       tev_kind,
    input  wire [5:0] tev_step,

    // DECODE TIMER ARM
    output wire        arm_valid,
    output wire [ 8:0] arm_ctx,
    output wire [ 5:0] arm_step,
    output wire        arm_on,
    output wire [15:0] arm_deadline,

    // ABORTS
    input  wire       abt_valid,
    output wire       abt_ready,
    input  wire [8:0] abt_ctx,
    input  wire [3:0] abt_gen,

    // COMPLETIONS
    output wire         cmp_valid,
    output wire [  8:0] cmp_ctx,
    output wire [  3:0] cmp_gen,
    output wire [  3:0] cmp_status,
    output wire [  3:0] cmp_pass,
    output wire [  2:0] cmp_method,
    output wire         cmp_hit,
    output wire         cmp_clamp,
    output wire         cmp_untrusted,
    output wire [  7:0] cmp_reads,
    output wire [  5:0] cmp_step,
    output wire         cmp_update,
    output wire [ 14:0] cmp_upd_levels,
    output wire [104:0] cmp_upd_offsets,
    output wire [  7:0] cmp_upd_blkgen,

    // TABLE WRITES
    input wire        tbl_wr_valid,
    input wire        tbl_wr_bank,
    input wire [15:0] tbl_wr_addr,
    input wire [31:0] tbl_wr_data,

    // CONFIGURATION AND COUNTS
    input  wire [5:0] cfg_step_budget,
    output wire       cnt_clamp,

    // VALLEY METRIC RECORDS
    output wire         vrec_valid,
    output wire [  8:0] vrec_ctx,
    output wire [  3:0] vrec_gen,
    output wire [  5:0] vrec_step,
    output wire [ 15:0] vrec_metric,
    output wire [104:0] vrec_offsets
);

  `include "rrm_defs.vh"

  localparam integer CTX_TOTAL = CTX_COUNT + ((XOR_EN != 0) ? RRM_MEMBER_CTX : 0);
  localparam integer CTX_AW = $clog2(CTX_TOTAL);
  localparam integer IN_DEPTH = 4;
  localparam integer SOURCES = 4;
  localparam integer SEV_ID_W = RRM_CTX_W + RRM_GEN_W + RRM_STEP_W + RRM_STEP_RES_W;
  localparam integer SEV_W = SEV_ID_W + 2 + RRM_USEC_PORT_W;
  localparam integer DEV_W = RRM_CTX_W + RRM_GEN_W + RRM_STEP_W + RRM_CW_IDX_W + RRM_CLASS_W +
      RRM_SYND_W + 1;
  localparam integer TEV_W = RRM_CTX_W + RRM_GEN_W + 1 + RRM_STEP_W;
  localparam integer ABT_W = RRM_CTX_W + RRM_GEN_W;
  localparam integer STEPQ_W = RRM_CTX_W + RRM_GEN_W + RRM_STEP_W + RRM_DIE_W + 1 + RRM_PT_W +
      RRM_OFFSETS_W + 2 * RRM_CW_COUNT;
  localparam integer RMQ_W = RRM_CTX_W + RRM_GEN_W;
  localparam integer OUT_LEVEL_W = $clog2(CTX_TOTAL + 1);
  localparam integer IN_LEVEL_W = $clog2(IN_DEPTH + 1);
  localparam integer CUR_W = RRM_OFFSETS_W + 1;

  // OFFSET SELECT
  localparam [1:0] SEL_ZERO = 2'd0;
  localparam [1:0] SEL_TABLE = 2'd1;

  // INPUT QUEUES
  wire [SOURCES-1:0] head_valid;
  wire [SOURCES-1:0] head_pop;
  wire [SEV_W-1:0] sev_head;
  wire [DEV_W-1:0] dev_head;
  wire [TEV_W-1:0] tev_head;
  wire [ABT_W-1:0] abt_head;
  wire [IN_LEVEL_W-1:0] sev_level;
  wire [IN_LEVEL_W-1:0] dev_level;
  wire [IN_LEVEL_W-1:0] tev_level;
  wire [IN_LEVEL_W-1:0] abt_level;

  rrm_fifo #(
      .WIDTH(SEV_W),
      .DEPTH(IN_DEPTH)
  ) u_sev_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sev_valid),
      .in_ready (sev_ready),
      .in_data  ({sev_ctx, sev_gen, sev_step, sev_result, sev_issued, sev_data_out, sev_deadline}),
      .out_valid(head_valid[0]),
      .out_ready(head_pop[0]),
      .out_data (sev_head),
      .level    (sev_level)
  );

  rrm_fifo #(
      .WIDTH(DEV_W),
      .DEPTH(IN_DEPTH)
  ) u_dev_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dev_valid),
      .in_ready (dev_ready),
      .in_data  ({dev_ctx, dev_gen, dev_step, dev_cw, dev_class, dev_synd, dev_synonly}),
      .out_valid(head_valid[1]),
      .out_ready(head_pop[1]),
      .out_data (dev_head),
      .level    (dev_level)
  );

  rrm_fifo #(
      .WIDTH(TEV_W),
      .DEPTH(IN_DEPTH)
  ) u_tev_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tev_valid),
      .in_ready (tev_ready),
      .in_data  ({tev_ctx, tev_gen, tev_kind, tev_step}),
      .out_valid(head_valid[2]),
      .out_ready(head_pop[2]),
      .out_data (tev_head),
      .level    (tev_level)
  );

  rrm_fifo #(
      .WIDTH(ABT_W),
      .DEPTH(IN_DEPTH)
  ) u_abt_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (abt_valid),
      .in_ready (abt_ready),
      .in_data  ({abt_ctx, abt_gen}),
      .out_valid(head_valid[3]),
      .out_ready(head_pop[3]),
      .out_data (abt_head),
      .level    (abt_level)
  );

  // HEAD FIELDS
  wire [ RRM_CTX_W-1:0] head_ctx [0:SOURCES-1];
  wire [ RRM_GEN_W-1:0] head_gen [0:SOURCES-1];
  wire [RRM_STEP_W-1:0] head_step[0:SOURCES-1];
  wire [           2:0] head_code[0:SOURCES-1];

  assign {head_ctx[0], head_gen[0], head_step[0], head_code[0]} = sev_head[SEV_W-1-:SEV_ID_W];
  assign head_ctx[1] = dev_head[DEV_W-1-:RRM_CTX_W];
  assign head_gen[1] = dev_head[DEV_W-1-RRM_CTX_W-:RRM_GEN_W];
  assign head_step[1] = dev_head[DEV_W-1-RRM_CTX_W-RRM_GEN_W-:RRM_STEP_W];
  assign head_code[1] = 3'd0;
  assign head_ctx[2] = tev_head[TEV_W-1-:RRM_CTX_W];
  assign head_gen[2] = tev_head[TEV_W-1-RRM_CTX_W-:RRM_GEN_W];
  assign head_code[2] = {2'b00, tev_head[RRM_STEP_W]};
  assign head_step[2] = tev_head[RRM_STEP_W-1:0];
  assign {head_ctx[3], head_gen[3]} = abt_head;
  assign head_step[3] = {RRM_STEP_W{1'b0}};
  assign head_code[3] = 3'd0;

  // HOLD BACK AND ARBITRATION
  // An event waits while an earlier event of its context is in stages 1 to 3
  // (job state is written in stage 1, current offsets in stage 3), and in the
  // cycle its start record is written, since the arrays return old words then.
  reg                  s1_valid_reg;
  reg  [RRM_CTX_W-1:0] s1_ctx_reg;
  reg                  s2_valid_reg;
  reg  [RRM_CTX_W-1:0] s2_ctx_reg;
  reg                  s3_valid_reg;
  reg  [RRM_CTX_W-1:0] s3_ctx_reg;
  wire [  SOURCES-1:0] blocked;
  wire [  SOURCES-1:0] request;
  wire [  SOURCES-1:0] grant;
  wire                 grant_valid;

  genvar src;
  generate
    for (src = 0; src < SOURCES; src = src + 1) begin : g_hold
      assign blocked[src] = (s1_valid_reg && (head_ctx[src] == s1_ctx_reg)) ||
                            (s2_valid_reg && (head_ctx[src] == s2_ctx_reg)) ||
                            (s3_valid_reg && (head_ctx[src] == s3_ctx_reg)) ||
                            (result_valid && (head_ctx[src] == result_ctx));
    end
  endgenerate

  assign request  = head_valid & ~blocked;
  assign head_pop = grant & {SOURCES{grant_valid}};

  rrm_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (grant_valid),
      .grant      (grant),
      .grant_valid(grant_valid)
  );

  // STAGE 0: EVENT SELECT
  reg     [           1:0] pick_source;
  reg     [ RRM_CTX_W-1:0] pick_ctx;
  reg     [ RRM_GEN_W-1:0] pick_gen;
  reg     [RRM_STEP_W-1:0] pick_step;
  reg     [           2:0] pick_code;
  integer                  k;

  always @* begin
    pick_source = 2'd0;
    pick_ctx    = {RRM_CTX_W{1'b0}};
    pick_gen    = {RRM_GEN_W{1'b0}};
    pick_step   = {RRM_STEP_W{1'b0}};
    pick_code   = 3'd0;
    for (k = 0; k < SOURCES; k = k + 1) begin
      if (grant[k]) begin
        pick_source = k[1:0];
        pick_ctx    = head_ctx[k];
        pick_gen    = head_gen[k];
        pick_step   = head_step[k];
        pick_code   = head_code[k];
      end
    end
  end

  // CURRENT STEP OFFSETS
  wire [ CUR_W-1:0] cur_rd;
  wire              cur_wr_en;
  wire [ CUR_W-1:0] cur_wr_data;
  wire [CTX_AW-1:0] cur_wr_addr;

  rrm_ram_1r1w #(
      .WIDTH(CUR_W),
      .DEPTH(CTX_TOTAL)
  ) u_cur_ram (
      .clk    (clk),
      .rd_en  (grant_valid),
      .rd_addr(pick_ctx[CTX_AW-1:0]),
      .rd_data(cur_rd),
      .wr_en  (cur_wr_en),
      .wr_addr(cur_wr_addr),
      .wr_data(cur_wr_data)
  );

  // STAGE 1: DECISION
  reg [                1:0] s1_source_reg;
  reg [      RRM_GEN_W-1:0] s1_gen_reg;
  reg [     RRM_STEP_W-1:0] s1_step_reg;
  reg [                2:0] s1_code_reg;
  reg [   RRM_CW_IDX_W-1:0] s1_cw_reg;
  reg [    RRM_CLASS_W-1:0] s1_class_reg;
  reg [     RRM_SYND_W-1:0] s1_synd_reg;
  reg                       s1_synonly_reg;
  reg                       s1_issued_reg;
  reg                       s1_data_out_reg;
  reg [RRM_USEC_PORT_W-1:0] s1_deadline_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= grant_valid;
    end
  end

  always @(posedge clk) begin
    if (grant_valid) begin
      s1_source_reg   <= pick_source;
      s1_ctx_reg      <= pick_ctx;
      s1_gen_reg      <= pick_gen;
      s1_step_reg     <= pick_step;
      s1_code_reg     <= pick_code;
      s1_cw_reg       <= dev_head[RRM_SYND_W+1+RRM_CLASS_W+:RRM_CW_IDX_W];
      s1_class_reg    <= dev_head[RRM_SYND_W+1+:RRM_CLASS_W];
      s1_synd_reg     <= dev_head[1+:RRM_SYND_W];
      s1_synonly_reg  <= dev_head[0];
      s1_issued_reg   <= sev_head[RRM_USEC_PORT_W+1];
      s1_data_out_reg <= sev_head[RRM_USEC_PORT_W];
      s1_deadline_reg <= sev_head[0+:RRM_USEC_PORT_W];
    end
  end

  wire                     len_bank;
  wire [     RRM_PT_W-1:0] len_pt;
  wire [              5:0] len_steps;
  wire [    RRM_DIE_W-1:0] job_die;
  wire                     job_host;
  wire [     RRM_PT_W-1:0] job_pt;
  wire                     job_bank;
  wire [RRM_OFFSETS_W-1:0] start_offsets;
  wire                     ended_first;
  wire                     act_dispatch;
  wire [              1:0] act_select;
  wire                     act_new_first;
  wire [   RRM_STEP_W-1:0] act_step_num;
  wire [   RRM_STEP_W-1:0] act_tbl_index;
  wire [ RRM_CW_COUNT-1:0] act_mask;
  wire [ RRM_CW_COUNT-1:0] act_syn_mask;
  wire                     act_remove;
  wire                     act_complete;
  wire [              3:0] act_status;
  wire [ RRM_CW_COUNT-1:0] act_pass;
  wire [              2:0] act_method;
  wire                     act_hit;
  wire                     act_untrusted;
  wire [              7:0] act_reads;
  wire [   RRM_STEP_W-1:0] act_tbl_step;
  wire                     act_update;
  wire [ RRM_BLKGEN_W-1:0] act_blkgen;
  wire                     act_exp;
  wire                     act_exp_open;
  wire                     act_arm;
  wire                     act_arm_on;
  wire                     act_vrec;
  wire [ RRM_METRIC_W-1:0] act_metric;

  rrm_policy_job #(
      .CTX_COUNT(CTX_COUNT),
      .XOR_EN   (XOR_EN)
  ) u_job (
      .clk            (clk),
      .rst_n          (rst_n),
      .result_valid   (result_valid),
      .result_ctx     (result_ctx),
      .result_gen     (result_gen),
      .result_hit     (result_hit),
      .result_offsets (result_offsets),
      .result_blkgen  (result_blkgen),
      .desc_wr_valid  (desc_wr_valid),
      .desc_wr_ctx    (desc_wr_ctx),
      .desc_wr_data   (desc_wr_data),
      .rd_en          (grant_valid),
      .rd_ctx         (pick_ctx),
      .ev_valid       (s1_valid_reg),
      .ev_source      (s1_source_reg),
      .ev_ctx         (s1_ctx_reg),
      .ev_gen         (s1_gen_reg),
      .ev_step        (s1_step_reg),
      .ev_code        (s1_code_reg),
      .ev_issued      (s1_issued_reg),
      .ev_data_out    (s1_data_out_reg),
      .ev_cw          (s1_cw_reg),
      .ev_class       (s1_class_reg),
      .ev_synd        (s1_synd_reg),
      .ev_synonly     (s1_synonly_reg),
      .cfg_step_budget(cfg_step_budget),
      .len_bank       (len_bank),
      .len_pt         (len_pt),
      .len_steps      (len_steps),
      .job_die        (job_die),
      .job_host       (job_host),
      .job_pt         (job_pt),
      .job_bank       (job_bank),
      .start_offsets  (start_offsets),
      .ended_first    (ended_first),
      .act_dispatch   (act_dispatch),
      .act_select     (act_select),
      .act_new_first  (act_new_first),
      .act_step_num   (act_step_num),
      .act_tbl_index  (act_tbl_index),
      .act_mask       (act_mask),
      .act_syn_mask   (act_syn_mask),
      .act_remove     (act_remove),
      .act_complete   (act_complete),
      .act_status     (act_status),
      .act_pass       (act_pass),
      .act_method     (act_method),
      .act_hit        (act_hit),
      .act_untrusted  (act_untrusted),
      .act_reads      (act_reads),
      .act_tbl_step   (act_tbl_step),
      .act_update     (act_update),
      .act_blkgen     (act_blkgen),
      .act_exp        (act_exp),
      .act_exp_open   (act_exp_open),
      .act_arm        (act_arm),
      .act_arm_on     (act_arm_on),
      .act_vrec       (act_vrec),
      .act_metric     (act_metric)
  );

  // STAGE 2: TABLE READ
  reg                       s2_dispatch_reg;
  reg [                1:0] s2_select_reg;
  reg                       s2_new_first_reg;
  reg [      RRM_GEN_W-1:0] s2_gen_reg;
  reg [     RRM_STEP_W-1:0] s2_ev_step_reg;
  reg [     RRM_STEP_W-1:0] s2_step_num_reg;
  reg [     RRM_STEP_W-1:0] s2_tbl_index_reg;
  reg [      RRM_DIE_W-1:0] s2_die_reg;
  reg                       s2_host_reg;
  reg [       RRM_PT_W-1:0] s2_pt_reg;
  reg                       s2_bank_reg;
  reg [   RRM_CW_COUNT-1:0] s2_mask_reg;
  reg [   RRM_CW_COUNT-1:0] s2_syn_mask_reg;
  reg                       s2_remove_reg;
  reg                       s2_complete_reg;
  reg [                3:0] s2_status_reg;
  reg [   RRM_CW_COUNT-1:0] s2_pass_reg;
  reg [                2:0] s2_method_reg;
  reg                       s2_hit_reg;
  reg                       s2_untrusted_reg;
  reg [                7:0] s2_reads_reg;
  reg [     RRM_STEP_W-1:0] s2_tbl_step_reg;
  reg                       s2_update_reg;
  reg [   RRM_BLKGEN_W-1:0] s2_blkgen_reg;
  reg                       s2_exp_reg;
  reg                       s2_exp_open_reg;
  reg                       s2_arm_reg;
  reg                       s2_arm_on_reg;
  reg [RRM_USEC_PORT_W-1:0] s2_deadline_reg;
  reg                       s2_vrec_reg;
  reg [   RRM_METRIC_W-1:0] s2_metric_reg;
  reg [  RRM_OFFSETS_W-1:0] s2_ended_offsets_reg;
  reg                       s2_clamp_old_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg    <= 1'b0;
      s2_dispatch_reg <= 1'b0;
      s2_remove_reg   <= 1'b0;
      s2_complete_reg <= 1'b0;
      s2_exp_reg      <= 1'b0;
      s2_arm_reg      <= 1'b0;
      s2_vrec_reg     <= 1'b0;
    end else begin
      s2_valid_reg    <= s1_valid_reg;
      s2_dispatch_reg <= act_dispatch;
      s2_remove_reg   <= act_remove;
      s2_complete_reg <= act_complete;
      s2_exp_reg      <= act_exp;
      s2_arm_reg      <= act_arm;
      s2_vrec_reg     <= act_vrec;
    end
  end

  always @(posedge clk) begin
    s2_ctx_reg           <= s1_ctx_reg;
    s2_gen_reg           <= s1_gen_reg;
    s2_ev_step_reg       <= s1_step_reg;
    s2_select_reg        <= act_select;
    s2_new_first_reg     <= act_new_first;
    s2_step_num_reg      <= act_step_num;
    s2_tbl_index_reg     <= act_tbl_index;
    s2_die_reg           <= job_die;
    s2_host_reg          <= job_host;
    s2_pt_reg            <= job_pt;
    s2_bank_reg          <= job_bank;
    s2_mask_reg          <= act_mask;
    s2_syn_mask_reg      <= act_syn_mask;
    s2_status_reg        <= act_status;
    s2_pass_reg          <= act_pass;
    s2_method_reg        <= act_method;
    s2_hit_reg           <= act_hit;
    s2_untrusted_reg     <= act_untrusted;
    s2_reads_reg         <= act_reads;
    s2_tbl_step_reg      <= act_tbl_step;
    s2_update_reg        <= act_update;
    s2_blkgen_reg        <= act_blkgen;
    s2_exp_open_reg      <= act_exp_open;
    s2_arm_on_reg        <= act_arm_on;
    s2_deadline_reg      <= s1_deadline_reg;
    s2_metric_reg        <= act_metric;
    s2_ended_offsets_reg <= ended_first ? start_offsets : cur_rd[RRM_OFFSETS_W-1:0];
    s2_clamp_old_reg     <= !ended_first && cur_rd[RRM_OFFSETS_W];
  end

  wire [RRM_OFFSETS_W-1:0] tbl_offsets;
  wire                     tbl_clamp;
  wire [   RRM_LEVELS-1:0] tbl_levels;

  rrm_policy_tables u_tables (
      .clk         (clk),
      .rst_n       (rst_n),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr_bank (tbl_wr_bank),
      .tbl_wr_addr (tbl_wr_addr),
      .tbl_wr_data (tbl_wr_data),
      .len_bank    (len_bank),
      .len_pt      (len_pt),
      .len_steps   (len_steps),
      .rd_en       (s2_dispatch_reg && (s2_select_reg == SEL_TABLE)),
      .rd_bank     (s2_bank_reg),
      .rd_pt       (s2_pt_reg),
      .rd_index    (s2_tbl_index_reg),
      .rd_offsets  (tbl_offsets),
      .rd_clamp    (tbl_clamp),
      .rd_levels   (tbl_levels)
  );

  // STAGE 3: OUTPUTS
  reg                       s3_dispatch_reg;
  reg [                1:0] s3_select_reg;
  reg                       s3_new_first_reg;
  reg [      RRM_GEN_W-1:0] s3_gen_reg;
  reg [     RRM_STEP_W-1:0] s3_ev_step_reg;
  reg [     RRM_STEP_W-1:0] s3_step_num_reg;
  reg [      RRM_DIE_W-1:0] s3_die_reg;
  reg                       s3_host_reg;
  reg [       RRM_PT_W-1:0] s3_pt_reg;
  reg [   RRM_CW_COUNT-1:0] s3_mask_reg;
  reg [   RRM_CW_COUNT-1:0] s3_syn_mask_reg;
  reg                       s3_remove_reg;
  reg                       s3_complete_reg;
  reg [                3:0] s3_status_reg;
  reg [   RRM_CW_COUNT-1:0] s3_pass_reg;
  reg [                2:0] s3_method_reg;
  reg                       s3_hit_reg;
  reg                       s3_untrusted_reg;
  reg [                7:0] s3_reads_reg;
  reg [     RRM_STEP_W-1:0] s3_tbl_step_reg;
  reg                       s3_update_reg;
  reg [   RRM_BLKGEN_W-1:0] s3_blkgen_reg;
  reg                       s3_exp_reg;
  reg                       s3_exp_open_reg;
  reg                       s3_arm_reg;
  reg                       s3_arm_on_reg;
  reg [RRM_USEC_PORT_W-1:0] s3_deadline_reg;
  reg                       s3_vrec_reg;
  reg [   RRM_METRIC_W-1:0] s3_metric_reg;
  reg [  RRM_OFFSETS_W-1:0] s3_ended_offsets_reg;
  reg                       s3_clamp_old_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg    <= 1'b0;
      s3_dispatch_reg <= 1'b0;
      s3_remove_reg   <= 1'b0;
      s3_complete_reg <= 1'b0;
      s3_exp_reg      <= 1'b0;
      s3_arm_reg      <= 1'b0;
      s3_vrec_reg     <= 1'b0;
    end else begin
      s3_valid_reg    <= s2_valid_reg;
      s3_dispatch_reg <= s2_dispatch_reg;
      s3_remove_reg   <= s2_remove_reg;
      s3_complete_reg <= s2_complete_reg;
      s3_exp_reg      <= s2_exp_reg;
      s3_arm_reg      <= s2_arm_reg;
      s3_vrec_reg     <= s2_vrec_reg;
    end
  end

  always @(posedge clk) begin
    s3_ctx_reg           <= s2_ctx_reg;
    s3_gen_reg           <= s2_gen_reg;
    s3_ev_step_reg       <= s2_ev_step_reg;
    s3_select_reg        <= s2_select_reg;
    s3_new_first_reg     <= s2_new_first_reg;
    s3_step_num_reg      <= s2_step_num_reg;
    s3_die_reg           <= s2_die_reg;
    s3_host_reg          <= s2_host_reg;
    s3_pt_reg            <= s2_pt_reg;
    s3_mask_reg          <= s2_mask_reg;
    s3_syn_mask_reg      <= s2_syn_mask_reg;
    s3_status_reg        <= s2_status_reg;
    s3_pass_reg          <= s2_pass_reg;
    s3_method_reg        <= s2_method_reg;
    s3_hit_reg           <= s2_hit_reg;
    s3_untrusted_reg     <= s2_untrusted_reg;
    s3_reads_reg         <= s2_reads_reg;
    s3_tbl_step_reg      <= s2_tbl_step_reg;
    s3_update_reg        <= s2_update_reg;
    s3_blkgen_reg        <= s2_blkgen_reg;
    s3_exp_open_reg      <= s2_exp_open_reg;
    s3_arm_on_reg        <= s2_arm_on_reg;
    s3_deadline_reg      <= s2_deadline_reg;
    s3_metric_reg        <= s2_metric_reg;
    s3_ended_offsets_reg <= s2_ended_offsets_reg;
    s3_clamp_old_reg     <= s2_clamp_old_reg;
  end

  reg  [RRM_OFFSETS_W-1:0] step_offsets_next;
  wire                     clamp_now;

  always @* begin
    case (s3_select_reg)
      SEL_ZERO:  step_offsets_next = {RRM_OFFSETS_W{1'b0}};
      SEL_TABLE: step_offsets_next = tbl_offsets;
      default:   step_offsets_next = s3_ended_offsets_reg;
    endcase
  end

  assign clamp_now   = s3_dispatch_reg && (s3_select_reg == SEL_TABLE) && tbl_clamp;

  // A tainted first step re-issues the start record offsets, so the array
  // keeps no word for it and a later read falls back to the start record.
  assign cur_wr_en   = s3_dispatch_reg && !s3_new_first_reg;
  assign cur_wr_addr = s3_ctx_reg[CTX_AW-1:0];
  assign cur_wr_data = {s3_clamp_old_reg || clamp_now, step_offsets_next};

  // STEP QUEUE
  wire [    STEPQ_W-1:0] stepq_in;
  wire [    STEPQ_W-1:0] stepq_out;
  wire                   stepq_in_ready;
  wire [OUT_LEVEL_W-1:0] stepq_level;

  assign stepq_in = {
    s3_ctx_reg,
    s3_gen_reg,
    s3_step_num_reg,
    s3_die_reg,
    s3_host_reg,
    s3_pt_reg,
    step_offsets_next,
    s3_mask_reg,
    s3_syn_mask_reg
  };

  rrm_fifo #(
      .WIDTH(STEPQ_W),
      .DEPTH(CTX_TOTAL)
  ) u_step_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s3_dispatch_reg),
      .in_ready (stepq_in_ready),
      .in_data  (stepq_in),
      .out_valid(step_valid),
      .out_ready(step_ready),
      .out_data (stepq_out),
      .level    (stepq_level)
  );

  assign {step_ctx, step_gen, step_num, step_die, step_host, step_pt, step_offsets, step_mask,
          step_syn_mask} = stepq_out;
  assign step_soft = 1'b0;
  assign step_senses = {RRM_SENSE_W{1'b0}};
  assign step_slots = {RRM_CW_COUNT * RRM_SLOT_W{1'b0}};
  assign step_slot_gens = {RRM_CW_COUNT * RRM_SLOTGEN_W{1'b0}};

  // REMOVAL QUEUE
  wire [      RMQ_W-1:0] rmq_out;
  wire                   rmq_in_ready;
  wire [OUT_LEVEL_W-1:0] rmq_level;

  rrm_fifo #(
      .WIDTH(RMQ_W),
      .DEPTH(CTX_TOTAL)
  ) u_rm_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s3_remove_reg),
      .in_ready (rmq_in_ready),
      .in_data  ({s3_ctx_reg, s3_gen_reg}),
      .out_valid(rm_valid),
      .out_ready(rm_ready),
      .out_data (rmq_out),
      .level    (rmq_level)
  );

  assign {rm_ctx, rm_gen} = rmq_out;

  // SIDE OUTPUT REGISTERS
  reg                        cmp_valid_reg;
  reg  [      RRM_CTX_W-1:0] cmp_ctx_reg;
  reg  [      RRM_GEN_W-1:0] cmp_gen_reg;
  reg  [                3:0] cmp_status_reg;
  reg  [   RRM_CW_COUNT-1:0] cmp_pass_reg;
  reg  [                2:0] cmp_method_reg;
  reg                        cmp_hit_reg;
  reg                        cmp_clamp_reg;
  reg                        cmp_untrusted_reg;
  reg  [                7:0] cmp_reads_reg;
  reg  [     RRM_STEP_W-1:0] cmp_step_reg;
  reg                        cmp_update_reg;
  reg  [     RRM_LEVELS-1:0] cmp_upd_levels_reg;
  reg  [  RRM_OFFSETS_W-1:0] cmp_upd_offsets_reg;
  reg  [   RRM_BLKGEN_W-1:0] cmp_upd_blkgen_reg;
  reg                        exp_valid_reg;
  reg  [      RRM_CTX_W-1:0] exp_ctx_reg;
  reg  [      RRM_GEN_W-1:0] exp_gen_reg;
  reg  [     RRM_STEP_W-1:0] exp_step_reg;
  reg                        exp_open_reg;
  reg                        arm_valid_reg;
  reg  [      RRM_CTX_W-1:0] arm_ctx_reg;
  reg  [     RRM_STEP_W-1:0] arm_step_reg;
  reg                        arm_on_reg;
  reg  [RRM_USEC_PORT_W-1:0] arm_deadline_reg;
  reg                        vrec_valid_reg;
  reg  [      RRM_CTX_W-1:0] vrec_ctx_reg;
  reg  [      RRM_GEN_W-1:0] vrec_gen_reg;
  reg  [     RRM_STEP_W-1:0] vrec_step_reg;
  reg  [   RRM_METRIC_W-1:0] vrec_metric_reg;
  reg  [  RRM_OFFSETS_W-1:0] vrec_offsets_reg;
  reg                        cnt_clamp_reg;

  // FIRST STEP EXPECTATIONS
  // The first step goes from the cache straight to the scheduler, so its
  // expectation is opened here from the start record. Stage 3 writes go
  // first, which keeps a closing write ahead of the next allocation's open.
  wire [          RMQ_W-1:0] firstq_out;
  wire                       firstq_valid;
  wire                       firstq_pop;
  wire                       firstq_in_ready;
  wire [    OUT_LEVEL_W-1:0] firstq_level;
  wire                       first_in_range;

  assign first_in_range = ({1'b0, result_ctx} < CTX_TOTAL[RRM_CTX_W:0]);
  assign firstq_pop = firstq_valid && !s3_exp_reg;

  rrm_fifo #(
      .WIDTH(RMQ_W),
      .DEPTH(CTX_TOTAL)
  ) u_first_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (result_valid && first_in_range),
      .in_ready (firstq_in_ready),
      .in_data  ({result_ctx, result_gen}),
      .out_valid(firstq_valid),
      .out_ready(firstq_pop),
      .out_data (firstq_out),
      .level    (firstq_level)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      cmp_valid_reg  <= 1'b0;
      exp_valid_reg  <= 1'b0;
      arm_valid_reg  <= 1'b0;
      vrec_valid_reg <= 1'b0;
      cnt_clamp_reg  <= 1'b0;
    end else begin
      cmp_valid_reg  <= s3_complete_reg;
      exp_valid_reg  <= s3_exp_reg || firstq_valid;
      arm_valid_reg  <= s3_arm_reg;
      vrec_valid_reg <= s3_vrec_reg;
      cnt_clamp_reg  <= clamp_now;
    end
  end

  always @(posedge clk) begin
    cmp_ctx_reg         <= s3_ctx_reg;
    cmp_gen_reg         <= s3_gen_reg;
    cmp_status_reg      <= s3_status_reg;
    cmp_pass_reg        <= s3_pass_reg;
    cmp_method_reg      <= s3_method_reg;
    cmp_hit_reg         <= s3_hit_reg;
    cmp_clamp_reg       <= s3_clamp_old_reg;
    cmp_untrusted_reg   <= s3_untrusted_reg;
    cmp_reads_reg       <= s3_reads_reg;
    cmp_step_reg        <= s3_tbl_step_reg;
    cmp_update_reg      <= s3_update_reg;
    cmp_upd_levels_reg  <= tbl_levels;
    cmp_upd_offsets_reg <= s3_ended_offsets_reg;
    cmp_upd_blkgen_reg  <= s3_blkgen_reg;
    if (s3_exp_reg) begin
      exp_ctx_reg  <= s3_ctx_reg;
      exp_gen_reg  <= s3_gen_reg;
      exp_step_reg <= s3_step_num_reg;
      exp_open_reg <= s3_exp_open_reg;
    end else begin
      {exp_ctx_reg, exp_gen_reg} <= firstq_out;
      exp_step_reg <= {RRM_STEP_W{1'b0}};
      exp_open_reg <= 1'b1;
    end
    arm_ctx_reg      <= s3_ctx_reg;
    arm_step_reg     <= s3_ev_step_reg;
    arm_on_reg       <= s3_arm_on_reg;
    arm_deadline_reg <= s3_deadline_reg;
    vrec_ctx_reg     <= s3_ctx_reg;
    vrec_gen_reg     <= s3_gen_reg;
    vrec_step_reg    <= s3_ev_step_reg;
    vrec_metric_reg  <= s3_metric_reg;
    vrec_offsets_reg <= s3_ended_offsets_reg;
  end

  assign cmp_valid       = cmp_valid_reg;
  assign cmp_ctx         = cmp_ctx_reg;
  assign cmp_gen         = cmp_gen_reg;
  assign cmp_status      = cmp_status_reg;
  assign cmp_pass        = cmp_pass_reg;
  assign cmp_method      = cmp_method_reg;
  assign cmp_hit         = cmp_hit_reg;
  assign cmp_clamp       = cmp_clamp_reg;
  assign cmp_untrusted   = cmp_untrusted_reg;
  assign cmp_reads       = cmp_reads_reg;
  assign cmp_step        = cmp_step_reg;
  assign cmp_update      = cmp_update_reg;
  assign cmp_upd_levels  = cmp_upd_levels_reg;
  assign cmp_upd_offsets = cmp_upd_offsets_reg;
  assign cmp_upd_blkgen  = cmp_upd_blkgen_reg;
  assign exp_valid       = exp_valid_reg;
  assign exp_ctx         = exp_ctx_reg;
  assign exp_gen         = exp_gen_reg;
  assign exp_step        = exp_step_reg;
  assign exp_open        = exp_open_reg;
  assign arm_valid       = arm_valid_reg;
  assign arm_ctx         = arm_ctx_reg;
  assign arm_step        = arm_step_reg;
  assign arm_on          = arm_on_reg;
  assign arm_deadline    = arm_deadline_reg;
  assign vrec_valid      = vrec_valid_reg;
  assign vrec_ctx        = vrec_ctx_reg;
  assign vrec_gen        = vrec_gen_reg;
  assign vrec_step       = vrec_step_reg;
  assign vrec_metric     = vrec_metric_reg;
  assign vrec_offsets    = vrec_offsets_reg;
  assign cnt_clamp       = cnt_clamp_reg;

  // Fields carried by the channels that this landing does not read
  wire unused_ok = ^{
    result_die,
    result_host,
    result_pt,
    result_cwmask,
    result_conf,
    dev_soft,
    dev_corr,
    dev_ones,
    stepq_in_ready,
    rmq_in_ready,
    firstq_in_ready,
    firstq_level,
    stepq_level,
    rmq_level,
    sev_level,
    dev_level,
    tev_level,
    abt_level,
    SOFT_EN
  };

endmodule
