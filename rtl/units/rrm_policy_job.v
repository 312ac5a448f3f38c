// Decision of the policy engine for one event of a job.
`include "rrm_widths.vh"

module rrm_policy_job #(
    parameter integer CTX_COUNT = 256,
    parameter integer XOR_EN = 1,
    parameter integer SOFT_EN = 1,
    parameter integer CW_BITS = 36864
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

    // STATE READ
    input wire                  rd_en,
    input wire [`RRM_CTX_W-1:0] rd_ctx,

    // EVENT
    input wire                         ev_valid,
    input wire                         ev_is_step,
    input wire                         ev_is_decode,
    input wire                         ev_is_timer,
    input wire                         ev_is_abort,
    input wire                         ev_is_proposal,
    input wire                         ev_is_soft,
    input wire                         ev_is_xor,
    input wire [       `RRM_CTX_W-1:0] ev_ctx,
    input wire [       `RRM_GEN_W-1:0] ev_gen,
    input wire [      `RRM_STEP_W-1:0] ev_step,
    input wire [  `RRM_STEP_RES_W-1:0] ev_result,
    input wire                         ev_issued,
    input wire                         ev_data_out,
    input wire [    `RRM_CW_IDX_W-1:0] ev_cw,
    input wire [     `RRM_CLASS_W-1:0] ev_class,
    input wire [      `RRM_CORR_W-1:0] ev_corr,
    input wire [      `RRM_SYND_W-1:0] ev_synd,
    input wire [      `RRM_ONES_W-1:0] ev_ones,
    input wire                         ev_synonly,
    input wire                         ev_decode_timer,
    input wire                         ev_probe,
    input wire                         ev_final,
    input wire                         ev_grant,
    input wire                         ev_readout,
    input wire                         ev_released,
    input wire [    `RRM_CW_COUNT-1:0] ev_failed,
    input wire                         ev_xor_done,
    input wire [`RRM_CPL_STATUS_W-1:0] ev_xor_status,
    input wire [    `RRM_CW_COUNT-1:0] ev_xor_pass,

    // CONFIGURATION AND TABLE LENGTH
    input  wire [`RRM_STEP_W-1:0] cfg_step_budget,
    input  wire                   cfg_valley_enable,
    input  wire                   cfg_refine,
    output wire                   len_bank,
    output wire [  `RRM_PT_W-1:0] len_pt,
    input  wire [`RRM_STEP_W-1:0] len_steps,

    // JOB FIELDS
    output wire [       `RRM_DIE_W-1:0] job_die,
    output wire                         job_host,
    output wire [        `RRM_PT_W-1:0] job_pt,
    output wire                         job_bank,
    output wire [`RRM_HC_OFFSETS_W-1:0] start_offsets,
    output wire [`RRM_TEMP_TERMS_W-1:0] start_temp,
    output wire [   `RRM_OFFSETS_W-1:0] first_offsets_rd,
    output wire                         ended_first,

    // STEP DISPATCH
    output reg                     act_dispatch,
    output reg                     act_sel_table,
    output reg                     act_sel_same,
    output reg                     act_sel_proposal,
    output reg                     act_soft_step,
    output reg                     act_new_first,
    output reg [  `RRM_STEP_W-1:0] act_step_num,
    output reg [  `RRM_STEP_W-1:0] act_tbl_index,
    output reg [`RRM_CW_COUNT-1:0] act_mask,

    // REMOVAL
    output reg act_remove,

    // COMPLETION
    output reg                         act_complete,
    output reg [`RRM_CPL_STATUS_W-1:0] act_status,
    output reg [    `RRM_CW_COUNT-1:0] act_pass,
    output reg [`RRM_CPL_METHOD_W-1:0] act_method,
    output reg                         act_hit,
    output reg                         act_untrusted,
    output reg [ `RRM_CPL_READS_W-1:0] act_reads,
    output reg [      `RRM_STEP_W-1:0] act_tbl_step,
    output reg [    `RRM_BLKGEN_W-1:0] act_blkgen,
    output reg                         act_no_update,

    // DECODE EXPECTATION AND TIMER
    output reg                   act_exp_open,
    output reg                   act_arm,
    output reg                   act_arm_on,
    output reg [`RRM_STEP_W-1:0] act_arm_step,
    output reg                   act_arm_drain,

    // VALLEY RECORD
    output reg                        act_vrec,
    output reg                        act_vrec_start,
    output reg                        act_vrec_probe,
    output reg [   `RRM_METRIC_W-1:0] act_metric,
    output reg [ `RRM_FAILBITS_W-1:0] act_failbits,
    output reg [`RRM_DISPARITY_W-1:0] act_disparity,
    output reg [   `RRM_CW_COUNT-1:0] act_fixed,

    // SOFT AND XOR REQUESTS
    output reg                         act_sreq,
    output reg                         act_sreq_ask,
    output reg                         act_sreq_again,
    output reg                         act_sreq_refine,
    output reg [    `RRM_CW_COUNT-1:0] act_sreq_mask,
    output reg [    `RRM_CW_COUNT-1:0] act_sreq_pass,
    output reg                         act_xreq,
    output reg                         act_xreq_abort,
    output reg [`RRM_CPL_STATUS_W-1:0] act_xreq_status,
    output reg [    `RRM_CW_COUNT-1:0] act_xreq_mask
);

  `include "rrm_defs.vh"

  localparam integer CTX_TOTAL = CTX_COUNT + ((XOR_EN != 0) ? RRM_MEMBER_CTX : 0);
  localparam [RRM_CTX_W:0] MEMBER_FIRST = CTX_COUNT[RRM_CTX_W:0];
  localparam integer DISP_W = `RRM_DISPARITY_W;
  localparam integer FAILBITS_W = `RRM_FAILBITS_W;
  localparam integer HALF_CW = CW_BITS / 2;
  localparam [DISP_W-1:0] DISP_HALF = HALF_CW[DISP_W-1:0];
  localparam integer STAGE_W = RRM_CPL_METHOD_W;
  localparam integer PHASE_W = 3;
  localparam integer READS_W = RRM_CPL_READS_W;
  localparam integer STATUS_W = RRM_CPL_STATUS_W;
  localparam [READS_W-1:0] READS_MAX = {READS_W{1'b1}};

  // LADDER STAGES (THE METHOD OF THEIR STEPS)
  localparam [STAGE_W-1:0] STAGE_FIRST = RRM_METHOD_FIRST;
  localparam [STAGE_W-1:0] STAGE_DEFAULT = RRM_METHOD_DEFAULT;
  localparam [STAGE_W-1:0] STAGE_TABLE = RRM_METHOD_TABLE;
  localparam [STAGE_W-1:0] STAGE_VALLEY = RRM_METHOD_VALLEY;
  localparam [STAGE_W-1:0] STAGE_SOFT = RRM_METHOD_SOFT;

  // WAIT PHASES
  localparam [PHASE_W-1:0] PHASE_STEP = 3'd0;
  localparam [PHASE_W-1:0] PHASE_PROPOSAL = 3'd1;
  localparam [PHASE_W-1:0] PHASE_SLOTS = 3'd2;
  localparam [PHASE_W-1:0] PHASE_REFINE = 3'd3;
  localparam [PHASE_W-1:0] PHASE_XOR = 3'd4;
  localparam [PHASE_W-1:0] PHASE_DRAIN = 3'd5;

  // DIE STEP FAILURES
  localparam [1:0] FAIL_NONE = 2'd0;
  localparam [1:0] FAIL_TIMEOUT = 2'd1;
  localparam [1:0] FAIL_ERROR = 2'd2;
  localparam [1:0] FAIL_TAINTED = 2'd3;

  // END CLASSES
  localparam [1:0] END_NONE = 2'd0;
  localparam [1:0] END_ERASED = 2'd1;
  localparam [1:0] END_PI = 2'd2;

  // PENDING STOPS
  localparam [1:0] STOP_NONE = 2'd0;
  localparam [1:0] STOP_ABORT = 2'd1;
  localparam [1:0] STOP_DEADLINE = 2'd2;

  // STATE FIELDS
  localparam integer F_GEN = 0;
  localparam integer F_DONE = F_GEN + RRM_GEN_W;
  localparam integer F_STAGE = F_DONE + 1;
  localparam integer F_PHASE = F_STAGE + STAGE_W;
  localparam integer F_STEP = F_PHASE + PHASE_W;
  localparam integer F_TBL = F_STEP + RRM_STEP_W;
  localparam integer F_READS = F_TBL + RRM_STEP_W;
  localparam integer F_PASSED = F_READS + READS_W;
  localparam integer F_UNTR = F_PASSED + RRM_CW_COUNT;
  localparam integer F_RCVD = F_UNTR + 1;
  localparam integer F_DIE_DONE = F_RCVD + RRM_CW_COUNT;
  localparam integer F_FAIL = F_DIE_DONE + 1;
  localparam integer F_ARMED = F_FAIL + 2;
  localparam integer F_FIRED = F_ARMED + 1;
  localparam integer F_METRIC = F_FIRED + 1;
  localparam integer F_DISP = F_METRIC + RRM_METRIC_W;
  localparam integer F_FAILBITS = F_DISP + DISP_W;
  localparam integer F_STEP_PASS = F_FAILBITS + FAILBITS_W;
  localparam integer F_STEP_UNTR = F_STEP_PASS + RRM_CW_COUNT;
  localparam integer F_STEP_END = F_STEP_UNTR + 1;
  localparam integer F_STOP = F_STEP_END + 2;
  localparam integer F_RM_SENT = F_STOP + 2;
  localparam integer F_FINAL = F_RM_SENT + 1;
  localparam integer F_READOUT = F_FINAL + 1;
  localparam integer F_FIXED = F_READOUT + 1;
  localparam integer F_XOR_RAN = F_FIXED + RRM_CW_COUNT;
  localparam integer F_REPEATED = F_XOR_RAN + 1;
  localparam integer STATE_W = F_REPEATED + 1;

  // CONTEXT ARRAYS
  wire [RRM_CW_COUNT-1:0] job_mask;
  wire                    start_valid;
  wire [   RRM_GEN_W-1:0] start_gen;
  wire                    start_hit;
  wire [RRM_BLKGEN_W-1:0] start_blkgen;
  wire                    state_valid;
  wire [     STATE_W-1:0] state_rd;
  reg  [     STATE_W-1:0] state_wr;
  reg                     state_wr_en;

  rrm_policy_records #(
      .CTX_TOTAL(CTX_TOTAL),
      .STATE_W  (STATE_W)
  ) u_records (
      .clk             (clk),
      .rst_n           (rst_n),
      .result_valid    (result_valid),
      .result_ctx      (result_ctx),
      .result_gen      (result_gen),
      .result_hit      (result_hit),
      .result_offsets  (result_offsets),
      .result_temp     (result_temp),
      .result_blkgen   (result_blkgen),
      .first_valid     (first_valid),
      .first_ctx       (first_ctx),
      .first_offsets   (first_offsets),
      .desc_wr_valid   (desc_wr_valid),
      .desc_wr_ctx     (desc_wr_ctx),
      .desc_wr_data    (desc_wr_data),
      .rd_en           (rd_en),
      .rd_ctx          (rd_ctx),
      .state_wr_en     (state_wr_en),
      .state_wr_ctx    (ev_ctx),
      .state_wr_data   (state_wr),
      .start_valid     (start_valid),
      .start_gen       (start_gen),
      .start_hit       (start_hit),
      .start_offsets   (start_offsets),
      .start_temp      (start_temp),
      .start_blkgen    (start_blkgen),
      .first_offsets_rd(first_offsets_rd),
      .job_die         (job_die),
      .job_host        (job_host),
      .job_pt          (job_pt),
      .job_bank        (job_bank),
      .job_mask        (job_mask),
      .state_valid     (state_valid),
      .state_rd        (state_rd)
  );

  assign len_bank = job_bank;
  assign len_pt   = job_pt;

  // FRESH STATE
  // A job starts clean when its valid bit is clear or the stored generation
  // is an older allocation of the context.
  wire               live;
  wire               accept;
  wire               fresh;
  wire               member;
  wire [STATE_W-1:0] init;
  wire [STATE_W-1:0] cur;

  assign live = ev_valid && start_valid && (start_gen == ev_gen);
  assign fresh = !state_valid || (state_rd[F_GEN+:RRM_GEN_W] != ev_gen);
  assign member = ({1'b0, ev_ctx} >= MEMBER_FIRST);

  assign init = {
    1'b0,  // estimate repeated
    1'b0,  // stripe engine granted
    {RRM_CW_COUNT{1'b1}},  // fixed codeword set
    1'b0,  // readout
    1'b0,  // final read
    1'b0,  // rm sent
    STOP_NONE,
    END_NONE,
    1'b0,  // step untrusted
    {RRM_CW_COUNT{1'b0}},  // step passes
    {FAILBITS_W{1'b0}},
    {DISP_W{1'b0}},
    {RRM_METRIC_W{1'b0}},
    1'b0,  // fired
    1'b0,  // armed
    FAIL_NONE,
    1'b0,  // die done
    {RRM_CW_COUNT{1'b0}},  // received
    1'b0,  // untrusted
    {RRM_CW_COUNT{1'b0}},  // passed
    {READS_W{1'b0}},
    {RRM_STEP_W{1'b0}},  // table step
    {RRM_STEP_W{1'b0}},  // step number
    PHASE_STEP,
    STAGE_FIRST,
    1'b0,  // done
    ev_gen
  };
  assign cur = fresh ? init : state_rd;
  assign accept = live && !cur[F_DONE];
  assign ended_first = (cur[F_STAGE+:STAGE_W] == STAGE_FIRST);

  // SENSE WAIT TIMER TAG
  // The timer armed at the die event of a soft step carries the step number
  // plus one. A soft step is the last step of its job, so no later step takes
  // that number, and a timeout of that arming is told apart from one armed by
  // READOUT. The decrement runs from the event register, off the state read.
  wire [RRM_STEP_W-1:0] ev_step_before;

  assign ev_step_before = ev_step - 1'b1;

  // DECISION
  reg [     STAGE_W-1:0] stage;
  reg [     PHASE_W-1:0] phase;
  reg [  RRM_STEP_W-1:0] step_num;
  reg [  RRM_STEP_W-1:0] tbl_step;
  reg [     READS_W-1:0] reads;
  reg [RRM_CW_COUNT-1:0] passed;
  reg                    untrusted;
  reg [RRM_CW_COUNT-1:0] received;
  reg                    die_done;
  reg [             1:0] fail;
  reg                    armed;
  reg                    fired;
  reg [RRM_METRIC_W-1:0] metric;
  reg [      DISP_W-1:0] disparity;
  reg [  FAILBITS_W-1:0] failbits;
  reg [RRM_CW_COUNT-1:0] step_pass;
  reg                    step_untrusted;
  reg [             1:0] step_end;
  reg [             1:0] stop;
  reg                    rm_sent;
  reg                    final_read;
  reg                    repeated;
  reg                    readout;
  reg [RRM_CW_COUNT-1:0] fixed;
  reg                    first_step;
  reg                    settled;
  reg                    in_fixed;
  reg                    xor_ran;
  reg                    done;

  reg                    soft_step;
  reg [RRM_CW_COUNT-1:0] step_set;
  reg                    die_event;
  reg                    decode_event;
  reg                    timer_event;
  reg                    readout_event;
  reg                    drain_start;
  reg                    drain_event;
  reg                    sense_wait;
  reg                    timer_match;
  reg                    new_stop;
  reg                    removed;
  reg                    no_decodes;
  reg                    ended;
  reg                    all_received;
  reg                    all_passed;
  reg                    table_stage;
  reg                    next_ladder;
  reg                    start_search;
  reg                    search_cut;
  reg                    after_valley;
  reg                    after_soft;
  reg                    ask_again;
  reg                    read_sent;
  reg                    release_slots;
  reg [    STATUS_W-1:0] fail_status;
  reg [  RRM_STEP_W-1:0] next_tbl;
  reg [  RRM_STEP_W-1:0] table_limit;
  reg [    STATUS_W-1:0] end_status;
  reg [     STAGE_W-1:0] end_method;
  reg                    finish;

  // STEP OUTCOME FOR THE BOUND CHECKERS
  reg [             1:0] outcome_fail;
  reg [             1:0] outcome_step_end;
  reg                    outcome_readout;
  reg [RRM_CW_COUNT-1:0] outcome_step_pass;

  always @* begin
    stage            = cur[F_STAGE+:STAGE_W];
    phase            = cur[F_PHASE+:PHASE_W];
    step_num         = cur[F_STEP+:RRM_STEP_W];
    tbl_step         = cur[F_TBL+:RRM_STEP_W];
    reads            = cur[F_READS+:READS_W];
    passed           = cur[F_PASSED+:RRM_CW_COUNT];
    untrusted        = cur[F_UNTR];
    received         = cur[F_RCVD+:RRM_CW_COUNT];
    die_done         = cur[F_DIE_DONE];
    fail             = cur[F_FAIL+:2];
    armed            = cur[F_ARMED];
    fired            = cur[F_FIRED];
    metric           = cur[F_METRIC+:RRM_METRIC_W];
    disparity        = cur[F_DISP+:DISP_W];
    failbits         = cur[F_FAILBITS+:FAILBITS_W];
    step_pass        = cur[F_STEP_PASS+:RRM_CW_COUNT];
    step_untrusted   = cur[F_STEP_UNTR];
    step_end         = cur[F_STEP_END+:2];
    stop             = cur[F_STOP+:2];
    rm_sent          = cur[F_RM_SENT];
    final_read       = cur[F_FINAL];
    repeated         = cur[F_REPEATED];
    readout          = cur[F_READOUT];
    fixed            = cur[F_FIXED+:RRM_CW_COUNT];
    xor_ran          = cur[F_XOR_RAN];
    done             = cur[F_DONE];

    soft_step        = (stage == STAGE_SOFT);
    sense_wait       = soft_step && !readout;
    timer_match      = sense_wait ? (ev_step_before == step_num) : (ev_step == step_num);
    first_step       = (stage == STAGE_FIRST);
    settled          = ((passed & job_mask) == job_mask) &&
        ((stage == STAGE_VALLEY) || (phase == PHASE_PROPOSAL));
    step_set         = soft_step ? (job_mask & ~passed) : (job_mask & fixed);
    in_fixed         = 1'b0;
    die_event        = 1'b0;
    decode_event     = 1'b0;
    timer_event      = 1'b0;
    readout_event    = 1'b0;
    drain_start      = 1'b0;
    drain_event      = 1'b0;
    new_stop         = 1'b0;
    removed          = 1'b0;
    no_decodes       = 1'b0;
    ended            = 1'b0;
    finish           = 1'b0;
    next_ladder      = 1'b0;
    start_search     = 1'b0;
    search_cut       = 1'b0;
    after_valley     = 1'b0;
    after_soft       = 1'b0;
    ask_again        = 1'b0;
    read_sent        = 1'b0;
    release_slots    = 1'b0;
    end_status       = RRM_ST_OK;
    end_method       = stage;
    table_stage      = (stage == STAGE_FIRST) || (stage == STAGE_DEFAULT) || (stage == STAGE_TABLE);
    next_tbl         = {RRM_STEP_W{1'b0}};
    table_limit      = (len_steps < cfg_step_budget) ? len_steps : cfg_step_budget;

    act_dispatch     = 1'b0;
    act_sel_table    = 1'b0;
    act_sel_same     = 1'b0;
    act_sel_proposal = 1'b0;
    act_soft_step    = 1'b0;
    act_new_first    = 1'b0;
    act_step_num     = {RRM_STEP_W{1'b0}};
    act_tbl_index    = {RRM_STEP_W{1'b0}};
    act_mask         = {RRM_CW_COUNT{1'b0}};
    act_remove       = 1'b0;
    act_complete     = 1'b0;
    act_status       = RRM_ST_OK;
    act_pass         = {RRM_CW_COUNT{1'b0}};
    act_method       = RRM_METHOD_NONE;
    act_hit          = start_hit;
    act_untrusted    = 1'b0;
    act_reads        = reads;
    act_tbl_step     = tbl_step;
    act_blkgen       = start_blkgen;
    act_no_update    = 1'b0;
    act_exp_open     = 1'b0;
    act_arm          = 1'b0;
    act_arm_on       = 1'b0;
    act_arm_step     = step_num;
    act_arm_drain    = 1'b0;
    act_vrec         = 1'b0;
    act_vrec_start   = 1'b0;
    act_vrec_probe   = 1'b0;
    act_metric       = metric;
    act_failbits     = failbits;
    act_disparity    = disparity;
    act_fixed        = {RRM_CW_COUNT{1'b0}};
    act_sreq         = 1'b0;
    act_sreq_ask     = 1'b0;
    act_sreq_again   = 1'b0;
    act_sreq_refine  = 1'b0;
    act_sreq_mask    = {RRM_CW_COUNT{1'b0}};
    act_sreq_pass    = {RRM_CW_COUNT{1'b0}};
    act_xreq         = 1'b0;
    act_xreq_abort   = 1'b0;
    act_xreq_status  = RRM_ST_ABORTED;
    act_xreq_mask    = {RRM_CW_COUNT{1'b0}};
    state_wr_en      = accept;

    // EVENT
    if (ev_is_step) begin
      if (ev_result == RRM_STEP_REMOVED) begin
        removed = (stop != STOP_NONE) && (phase == PHASE_STEP);
      end else if (ev_result == RRM_STEP_NOT_QUEUED) begin
        removed = 1'b0;
      end else if ((phase == PHASE_STEP) && (ev_step == step_num) && !die_done) begin
        die_done   = 1'b1;
        die_event  = 1'b1;
        no_decodes = !ev_data_out;
        read_sent  = ev_issued;
        case (ev_result)
          RRM_STEP_OP_TIMEOUT: fail = FAIL_TIMEOUT;
          RRM_STEP_OP_ERROR:   fail = FAIL_ERROR;
          RRM_STEP_TAINTED:    fail = FAIL_TAINTED;
          default:             fail = FAIL_NONE;
        endcase
      end
    end

    if (ev_is_decode) begin
      if ((phase == PHASE_STEP) && (ev_step == step_num) && !received[ev_cw] && step_set[ev_cw]) begin
        received[ev_cw] = 1'b1;
        decode_event    = 1'b1;
        // The metric covers the fixed set, the codewords that failed the
        // first read. A later step decodes no other codeword.
        in_fixed = !first_step || (ev_class != RRM_CLASS_PASS);
        if (in_fixed) begin
          metric    = metric + {{(RRM_METRIC_W - RRM_SYND_W) {1'b0}}, ev_synd};
          disparity = disparity + {{(DISP_W - RRM_ONES_W) {1'b0}}, ev_ones} - DISP_HALF;
        end
        if (in_fixed && (ev_class == RRM_CLASS_PASS)) begin
          failbits = failbits + {{(FAILBITS_W - RRM_CORR_W) {1'b0}}, ev_corr};
        end
        // A syndrome-only decode passes nothing, but it still shows an erased
        // or interrupted page, and once every codeword has passed it is the
        // only decode a step has.
        case (ev_class)
          RRM_CLASS_PASS: step_pass[ev_cw] = !ev_synonly;
          RRM_CLASS_UNTRUSTED: step_untrusted = step_untrusted || !ev_synonly;
          RRM_CLASS_ERASED: step_end = END_ERASED;
          RRM_CLASS_PROGRAM_INTERRUPTED: step_end = END_PI;
          default: ;
        endcase
      end
    end

    if (ev_is_timer) begin
      if (ev_decode_timer) begin
        if ((phase == PHASE_STEP) && timer_match && armed && !fired) begin
          fired       = 1'b1;
          timer_event = 1'b1;
        end else if ((phase == PHASE_DRAIN) && (ev_step_before == step_num) && armed && !fired) begin
          fired       = 1'b1;
          drain_event = 1'b1;
        end
      end else if (stop == STOP_NONE) begin
        stop     = STOP_DEADLINE;
        new_stop = 1'b1;
      end
    end

    if (ev_is_abort && (stop == STOP_NONE)) begin
      stop     = STOP_ABORT;
      new_stop = 1'b1;
    end

    // A soft die step has no decode until its slots are read out. A failed
    // slot is never read out, so it counts as a failed decode here.
    if (ev_is_soft && ev_readout && soft_step && (phase == PHASE_STEP) && !readout) begin
      readout       = 1'b1;
      readout_event = 1'b1;
      received      = received | (ev_failed & step_set);
    end

    // STEP OUTCOME
    // A dispatch below clears these fields for the next step, so the checkers
    // take the step's own outcome from these copies.
    outcome_fail      = fail;
    outcome_step_end  = step_end;
    outcome_readout   = readout;
    outcome_step_pass = step_pass;

    // STEP END
    all_received = ((received & step_set) == step_set);
    if (soft_step) begin
      // The die event arms the timer against the last DATA_OUT's deadline, so
      // a step whose sense packets never arrive still ends. READOUT re-arms it
      // against the deadline of the slots.
      if (die_event && !readout && (fail == FAIL_NONE) && !no_decodes) begin
        armed        = 1'b1;
        act_arm      = 1'b1;
        act_arm_on   = 1'b1;
        act_arm_step = step_num + 1'b1;
      end
      if (readout_event && !all_received) begin
        armed      = 1'b1;
        act_arm    = 1'b1;
        act_arm_on = 1'b1;
      end

      // A slot is read out once its own senses are in, so a slot of the job
      // can be with the soft decoder when the sense wait times out. The slots
      // are released at once and the timer is armed again under the same tag,
      // flagged as a drain, which the top level runs against the release time.
      // A die step that fails or is tainted before READOUT drains in the same
      // way once a DATA_OUT has gone out, and its failure waits in the state.
      if ((timer_event && sense_wait) ||
          (die_event && !readout && (fail != FAIL_NONE) && !no_decodes)) begin
        drain_start   = 1'b1;
        armed         = 1'b1;
        fired         = 1'b0;
        act_arm       = 1'b1;
        act_arm_on    = 1'b1;
        act_arm_step  = step_num + 1'b1;
        act_arm_drain = 1'b1;
      end
      ended = (timer_event && !sense_wait) || (die_event && !readout && no_decodes) ||
          ((die_event || readout_event || decode_event) && die_done && readout && all_received);
    end else begin
      // A die step that never sent its DATA_OUT started no decode, so it
      // ends with its die event and the decode timer stays off.
      if (die_event && !all_received && !no_decodes) begin
        armed      = 1'b1;
        act_arm    = 1'b1;
        act_arm_on = 1'b1;
      end
      ended = timer_event || no_decodes || ((die_event || decode_event) && die_done && all_received);
    end
    if (ended && armed && !fired) begin
      act_arm = 1'b1;
    end

    // READ COUNT
    // The timer armed by READOUT can end a soft step ahead of its die event.
    // READOUT proves that ops went out, so the step counts here, and its late
    // die event finds the job gone on.
    if ((read_sent || (ended && soft_step && !die_done)) && (reads != READS_MAX)) begin
      reads = reads + 1'b1;
    end

    // Results of a die step that failed or was tainted are never merged.
    if ((ended || drain_start) && (fail == FAIL_NONE)) begin
      passed    = passed | step_pass;
      untrusted = untrusted | step_untrusted;
      if (first_step) begin
        fixed = job_mask & ~step_pass;
      end
    end
    all_passed    = ((passed & job_mask) == job_mask);
    act_metric    = metric;
    act_failbits  = failbits;
    act_disparity = disparity;

    act_fixed     = fixed & job_mask;

    // A step whose decode timer fired before a codeword of the fixed set
    // reported has no metric, and its partial sum would look like a valley.
    // Its record carries the largest metric, so it never becomes the minimum.
    if ((fixed & job_mask & ~received) != {RRM_CW_COUNT{1'b0}}) begin
      act_metric = {RRM_METRIC_W{1'b1}};
    end

    // Every ended hard step from the first failed read on is a record,
    // except a step that ends the job erased or program-interrupted.
    if (ended && (fail == FAIL_NONE) && !soft_step && (step_end == END_NONE) &&
        !(first_step && all_passed)) begin
      act_vrec = 1'b1;
    end

    // NEXT ACTION
    fail_status = (fail == FAIL_TIMEOUT) ? RRM_ST_OP_TIMEOUT : RRM_ST_OP_ERROR;
    if (removed) begin
      finish        = 1'b1;
      release_slots = soft_step;
    end else if (drain_start) begin
      release_slots = 1'b1;
      phase         = PHASE_DRAIN;
    end else if (drain_event) begin
      if (stop != STOP_NONE) begin
        finish = 1'b1;
      end else if ((fail == FAIL_TIMEOUT) || (fail == FAIL_ERROR)) begin
        finish     = 1'b1;
        end_status = fail_status;
      end else if (fail == FAIL_TAINTED) begin
        ask_again = 1'b1;
      end else begin
        after_soft = 1'b1;
      end
    end else if (ended) begin
      release_slots = soft_step;
      if (stop != STOP_NONE) begin
        finish = 1'b1;
      end else if ((fail == FAIL_TIMEOUT) || (fail == FAIL_ERROR)) begin
        finish     = 1'b1;
        end_status = fail_status;
        search_cut = settled;
      end else if ((fail == FAIL_TAINTED) && soft_step) begin
        ask_again = 1'b1;
      end else if (fail == FAIL_TAINTED) begin
        act_dispatch  = 1'b1;
        act_sel_same  = 1'b1;
        act_new_first = (stage == STAGE_FIRST);
      end else if (step_end == END_ERASED) begin
        finish     = 1'b1;
        end_status = RRM_ST_ERASED;
      end else if (step_end == END_PI) begin
        finish     = 1'b1;
        end_status = RRM_ST_PROGRAM_INTERRUPTED;
      end else if (all_passed && soft_step && cfg_refine) begin
        release_slots   = 1'b0;
        act_sreq        = 1'b1;
        act_sreq_refine = 1'b1;
        act_sreq_pass   = step_pass & step_set;
        phase           = PHASE_REFINE;
      end else if (all_passed && cfg_valley_enable &&
                   ((stage == STAGE_DEFAULT) || (stage == STAGE_TABLE))) begin
        // The ladder stops at the near edge of the offsets that decode, so
        // the search runs on to its estimate, which the cache update takes.
        start_search = 1'b1;
      end else if (all_passed && ((stage != STAGE_VALLEY) || final_read)) begin
        finish = 1'b1;
      end else if (soft_step) begin
        after_soft = 1'b1;
      end else if ((stage == STAGE_FIRST) && start_hit) begin
        act_dispatch = 1'b1;
        stage        = STAGE_DEFAULT;
      end else if (table_stage) begin
        next_ladder = 1'b1;
      end else if (!final_read) begin
        act_vrec_probe = 1'b1;
        phase          = PHASE_PROPOSAL;
      end else if (!repeated) begin
        // Near the valley floor a codeword can fail one read and pass the
        // next on read noise alone, so the estimate is read a second time.
        act_dispatch = 1'b1;
        act_sel_same = 1'b1;
        repeated     = 1'b1;
      end else begin
        after_valley = 1'b1;
      end
    end else if (ev_is_proposal && (phase == PHASE_PROPOSAL)) begin
      if (ev_probe || ev_final) begin
        act_dispatch     = 1'b1;
        act_sel_proposal = 1'b1;
        stage            = STAGE_VALLEY;
        final_read       = ev_final;
      end else if (settled) begin
        finish     = 1'b1;
        search_cut = 1'b1;
      end else begin
        after_valley = 1'b1;
      end
    end else if (ev_is_soft && ev_grant && (phase == PHASE_SLOTS)) begin
      act_dispatch  = 1'b1;
      act_sel_same  = 1'b1;
      act_soft_step = 1'b1;
      stage         = STAGE_SOFT;
    end else if (ev_is_soft && ev_released && (phase == PHASE_REFINE)) begin
      finish = 1'b1;
    end else if (ev_is_xor && !ev_xor_done && (phase == PHASE_XOR)) begin
      xor_ran = 1'b1;
    end else if (ev_is_xor && ev_xor_done && (phase == PHASE_XOR)) begin
      // The method is XOR only when an engine ran the stripe. A die without a
      // stripe group is answered at once and keeps the method of its last step.
      finish = 1'b1;
      passed = passed | ev_xor_pass;
      if (stop == STOP_NONE) begin
        end_status = ev_xor_status;
      end
      if (xor_ran) begin
        end_method = RRM_METHOD_XOR;
      end
    end else if (new_stop) begin
      // Stops that need no step to end: a job waiting for a proposal or for
      // slots, or refining, holds nothing that must drain. A soft step that
      // still waits for READOUT is left to end as any step does, because a
      // slot is read out once its own senses are in, and READOUT can trail the
      // stop, so a soft decode of the job may already be under way.
      case (phase)
        PHASE_STEP: begin
          if (!die_done && !rm_sent) begin
            rm_sent    = 1'b1;
            act_remove = 1'b1;
          end
        end
        PHASE_PROPOSAL: finish = 1'b1;
        PHASE_SLOTS, PHASE_REFINE: begin
          finish        = 1'b1;
          release_slots = 1'b1;
        end
        PHASE_XOR: begin
          act_xreq        = 1'b1;
          act_xreq_abort  = 1'b1;
          act_xreq_status = (stop == STOP_ABORT) ? RRM_ST_ABORTED : RRM_ST_DEADLINE;
        end
        default:        ;
      endcase
    end

    // TABLE STEPS, THEN VALLEY SEARCH
    if (next_ladder) begin
      next_tbl = (stage == STAGE_TABLE) ? tbl_step + 1'b1 : {{(RRM_STEP_W - 1) {1'b0}}, 1'b1};
      if (next_tbl <= table_limit) begin
        // Entry next_tbl - 1, taken from the old step to keep the adder chain short
        act_tbl_index = (stage == STAGE_TABLE) ? tbl_step : {RRM_STEP_W{1'b0}};
        act_dispatch  = 1'b1;
        act_sel_table = 1'b1;
        stage         = STAGE_TABLE;
        tbl_step      = next_tbl;
      end else if (cfg_valley_enable) begin
        start_search = 1'b1;
      end else begin
        after_valley = 1'b1;
      end
    end

    if (start_search) begin
      act_vrec_start = 1'b1;
      phase          = PHASE_PROPOSAL;
    end

    // SOFT READ, THEN XOR RECOVERY
    // A tainted soft step asks again with the same mask, since its passes were
    // not merged. The ask also frees any slot the job still holds, and it is
    // flagged so that the soft read count takes the job once.
    if ((after_valley || ask_again) && (SOFT_EN != 0) && !member) begin
      act_sreq       = 1'b1;
      act_sreq_ask   = 1'b1;
      act_sreq_again = ask_again;
      phase          = PHASE_SLOTS;
    end else if ((after_valley || after_soft) && (XOR_EN != 0) && !member) begin
      act_xreq = 1'b1;
      phase    = PHASE_XOR;
    end else if (after_valley || after_soft) begin
      finish     = 1'b1;
      end_status = RRM_ST_UNCORRECTABLE;
    end

    if (release_slots) begin
      act_sreq = 1'b1;
    end
    act_sreq_mask = job_mask & ~passed;
    act_xreq_mask = job_mask & ~passed;

    // DISPATCH
    if (act_dispatch) begin
      step_num       = step_num + 1'b1;
      phase          = PHASE_STEP;
      received       = {RRM_CW_COUNT{1'b0}};
      die_done       = 1'b0;
      fail           = FAIL_NONE;
      armed          = 1'b0;
      fired          = 1'b0;
      metric         = {RRM_METRIC_W{1'b0}};
      disparity      = {DISP_W{1'b0}};
      failbits       = {FAILBITS_W{1'b0}};
      step_pass      = {RRM_CW_COUNT{1'b0}};
      step_untrusted = 1'b0;
      step_end       = END_NONE;
      readout        = 1'b0;
      act_step_num   = step_num;
      act_mask       = job_mask & ~passed;
      act_exp_open   = 1'b1;
    end

    // COMPLETE
    if (finish) begin
      if (stop != STOP_NONE) begin
        end_status = (stop == STOP_ABORT) ? RRM_ST_ABORTED : RRM_ST_DEADLINE;
      end
      // Once every codeword has passed, the rest of the search serves the
      // cache update alone. An op fault, a NONE or the deadline ends it, and
      // the job completes OK without an update.
      if (search_cut || (settled && (stop == STOP_DEADLINE))) begin
        end_status    = RRM_ST_OK;
        end_method    = STAGE_VALLEY;
        act_no_update = 1'b1;
      end
      done = 1'b1;
      act_complete = 1'b1;
      act_status = end_status;
      act_pass = passed & job_mask;
      act_untrusted = untrusted;
      act_reads = reads;
      act_tbl_step = tbl_step;
      act_method = end_method;
      act_exp_open = 1'b0;
    end

    state_wr = {
      repeated,
      xor_ran,
      fixed,
      readout,
      final_read,
      rm_sent,
      stop,
      step_end,
      step_untrusted,
      step_pass,
      failbits,
      disparity,
      metric,
      fired,
      armed,
      fail,
      die_done,
      received,
      untrusted,
      passed,
      reads,
      tbl_step,
      step_num,
      phase,
      stage,
      done,
      ev_gen
    };

    if (!accept) begin
      act_dispatch = 1'b0;
      act_remove   = 1'b0;
      act_complete = 1'b0;
      act_arm      = 1'b0;
      act_vrec     = 1'b0;
      act_sreq     = 1'b0;
      act_xreq     = 1'b0;
    end
  end

endmodule
