// Per-job recovery state of the policy engine and the decision for one event.
module rrm_policy_job #(
    parameter integer CTX_COUNT = 256,
    parameter integer XOR_EN = 1
) (
    input wire clk,
    input wire rst_n,

    // START RECORDS
    input wire         result_valid,
    input wire [  8:0] result_ctx,
    input wire [  3:0] result_gen,
    input wire         result_hit,
    input wire [104:0] result_offsets,
    input wire [  7:0] result_blkgen,

    // DESCRIPTOR COPY
    input wire         desc_wr_valid,
    input wire [  8:0] desc_wr_ctx,
    input wire [110:0] desc_wr_data,

    // STATE READ
    input wire       rd_en,
    input wire [8:0] rd_ctx,

    // EVENT
    input wire        ev_valid,
    input wire [ 1:0] ev_source,
    input wire [ 8:0] ev_ctx,
    input wire [ 3:0] ev_gen,
    input wire [ 5:0] ev_step,
    input wire [ 2:0] ev_code,
    input wire        ev_issued,
    input wire        ev_data_out,
    input wire [ 1:0] ev_cw,
    input wire [ 2:0] ev_class,
    input wire [12:0] ev_synd,
    input wire        ev_synonly,

    // BUDGET AND TABLE LENGTH
    input  wire [5:0] cfg_step_budget,
    output wire       len_bank,
    output wire [1:0] len_pt,
    input  wire [5:0] len_steps,

    // JOB FIELDS
    output wire [  6:0] job_die,
    output wire         job_host,
    output wire [  1:0] job_pt,
    output wire         job_bank,
    output wire [104:0] start_offsets,
    output wire         ended_first,

    // STEP DISPATCH
    output reg       act_dispatch,
    output reg [1:0] act_select,
    output reg       act_new_first,
    output reg [5:0] act_step_num,
    output reg [5:0] act_tbl_index,
    output reg [3:0] act_mask,
    output reg [3:0] act_syn_mask,

    // REMOVAL
    output reg act_remove,

    // COMPLETION
    output reg       act_complete,
    output reg [3:0] act_status,
    output reg [3:0] act_pass,
    output reg [2:0] act_method,
    output reg       act_hit,
    output reg       act_untrusted,
    output reg [7:0] act_reads,
    output reg [5:0] act_tbl_step,
    output reg       act_update,
    output reg [7:0] act_blkgen,

    // SIDE OUTPUTS
    output reg        act_exp,
    output reg        act_exp_open,
    output reg        act_arm,
    output reg        act_arm_on,
    output reg        act_vrec,
    output reg [15:0] act_metric
);

  `include "rrm_defs.vh"

  localparam integer CTX_TOTAL = CTX_COUNT + ((XOR_EN != 0) ? RRM_MEMBER_CTX : 0);
  localparam integer CTX_AW = $clog2(CTX_TOTAL);
  localparam [RRM_CTX_W:0] CTX_LIMIT = CTX_TOTAL[RRM_CTX_W:0];

  // EVENT SOURCES
  localparam [1:0] SRC_STEP = 2'd0;
  localparam [1:0] SRC_DECODE = 2'd1;
  localparam [1:0] SRC_TIMER = 2'd2;
  localparam [1:0] SRC_ABORT = 2'd3;

  // OFFSET SELECT
  localparam [1:0] SEL_ZERO = 2'd0;
  localparam [1:0] SEL_TABLE = 2'd1;
  localparam [1:0] SEL_SAME = 2'd2;

  // LADDER STAGES
  localparam [1:0] STAGE_FIRST = 2'd0;
  localparam [1:0] STAGE_DEFAULT = 2'd1;
  localparam [1:0] STAGE_TABLE = 2'd2;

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
  localparam integer F_STEP = F_STAGE + 2;
  localparam integer F_TBL = F_STEP + RRM_STEP_W;
  localparam integer F_READS = F_TBL + RRM_STEP_W;
  localparam integer F_PASSED = F_READS + 8;
  localparam integer F_UNTR = F_PASSED + RRM_CW_COUNT;
  localparam integer F_RCVD = F_UNTR + 1;
  localparam integer F_DIE_DONE = F_RCVD + RRM_CW_COUNT;
  localparam integer F_FAIL = F_DIE_DONE + 1;
  localparam integer F_ARMED = F_FAIL + 2;
  localparam integer F_FIRED = F_ARMED + 1;
  localparam integer F_METRIC = F_FIRED + 1;
  localparam integer F_STEP_PASS = F_METRIC + RRM_METRIC_W;
  localparam integer F_STEP_UNTR = F_STEP_PASS + RRM_CW_COUNT;
  localparam integer F_STEP_END = F_STEP_UNTR + 1;
  localparam integer F_BEST = F_STEP_END + 2;
  localparam integer F_BEST_STAGE = F_BEST + RRM_METRIC_W;
  localparam integer F_BEST_TBL = F_BEST_STAGE + 2;
  localparam integer F_STOP = F_BEST_TBL + RRM_STEP_W;
  localparam integer F_RM_SENT = F_STOP + 2;
  localparam integer STATE_W = F_RM_SENT + 1;

  localparam integer START_W = RRM_GEN_W + 1 + RRM_OFFSETS_W + RRM_BLKGEN_W;
  localparam integer DESC_W = RRM_DIE_W + 1 + RRM_PT_W + RRM_CW_COUNT + 1;

  wire [CTX_AW-1:0] rd_addr;
  wire [CTX_AW-1:0] ev_addr;
  wire [CTX_AW-1:0] result_addr;
  wire [CTX_AW-1:0] desc_addr;
  wire              rd_in_range;
  wire              result_in_range;
  wire              desc_in_range;

  assign rd_addr = rd_ctx[CTX_AW-1:0];
  assign ev_addr = ev_ctx[CTX_AW-1:0];
  assign result_addr = result_ctx[CTX_AW-1:0];
  assign desc_addr = desc_wr_ctx[CTX_AW-1:0];
  assign rd_in_range = ({1'b0, rd_ctx} < CTX_LIMIT);
  assign result_in_range = ({1'b0, result_ctx} < CTX_LIMIT);
  assign desc_in_range = ({1'b0, desc_wr_ctx} < CTX_LIMIT);

  // START RECORD ARRAY
  wire [  START_W-1:0] start_rd;
  reg  [CTX_TOTAL-1:0] start_valid_reg;

  rrm_ram_1r1w #(
      .WIDTH(START_W),
      .DEPTH(CTX_TOTAL)
  ) u_start_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(start_rd),
      .wr_en  (result_valid && result_in_range),
      .wr_addr(result_addr),
      .wr_data({result_blkgen, result_offsets, result_hit, result_gen})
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
  wire [  STATE_W-1:0] state_rd;
  reg  [  STATE_W-1:0] state_wr;
  reg                  state_wr_en;
  reg  [CTX_TOTAL-1:0] state_valid_reg;

  rrm_ram_1r1w #(
      .WIDTH(STATE_W),
      .DEPTH(CTX_TOTAL)
  ) u_state_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(state_rd),
      .wr_en  (state_wr_en),
      .wr_addr(ev_addr),
      .wr_data(state_wr)
  );

  // VALID BITS
  reg rd_in_range_reg;
  reg start_valid_rd_reg;
  reg state_valid_rd_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_valid_reg <= {CTX_TOTAL{1'b0}};
      state_valid_reg <= {CTX_TOTAL{1'b0}};
    end else begin
      if (result_valid && result_in_range) begin
        start_valid_reg[result_addr] <= 1'b1;
      end
      if (state_wr_en) begin
        state_valid_reg[ev_addr] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      rd_in_range_reg    <= rd_in_range;
      start_valid_rd_reg <= rd_in_range && start_valid_reg[rd_addr];
      state_valid_rd_reg <= rd_in_range && state_valid_reg[rd_addr];
    end
  end

  // RECORD FIELDS
  wire [   RRM_GEN_W-1:0] start_gen;
  wire                    start_hit;
  wire [RRM_BLKGEN_W-1:0] start_blkgen;
  wire [RRM_CW_COUNT-1:0] job_mask;

  assign start_gen = start_rd[0+:RRM_GEN_W];
  assign start_hit = start_rd[RRM_GEN_W];
  assign start_offsets = start_rd[RRM_GEN_W+1+:RRM_OFFSETS_W];
  assign start_blkgen = start_rd[RRM_GEN_W+1+RRM_OFFSETS_W+:RRM_BLKGEN_W];

  assign job_die = desc_rd[0+:RRM_DIE_W];
  assign job_host = desc_rd[RRM_DIE_W];
  assign job_pt = desc_rd[RRM_DIE_W+1+:RRM_PT_W];
  assign job_mask = desc_rd[RRM_DIE_W+1+RRM_PT_W+:RRM_CW_COUNT];
  assign job_bank = desc_rd[DESC_W-1];

  assign len_bank = job_bank;
  assign len_pt = job_pt;

  // FRESH STATE
  // A job starts clean when its valid bit is clear or the stored generation
  // is an older allocation of the context.
  wire live;
  wire accept;
  wire fresh;
  wire [STATE_W-1:0] init;
  wire [STATE_W-1:0] cur;

  assign live = ev_valid && rd_in_range_reg && start_valid_rd_reg && (start_gen == ev_gen);
  assign fresh = !state_valid_rd_reg || (state_rd[F_GEN+:RRM_GEN_W] != ev_gen);

  assign init = {
    1'b0,  // rm sent
    STOP_NONE,
    {RRM_STEP_W{1'b0}},  // best table step
    STAGE_FIRST,
    {RRM_METRIC_W{1'b1}},  // best metric
    END_NONE,
    1'b0,  // step untrusted
    {RRM_CW_COUNT{1'b0}},  // step passes
    {RRM_METRIC_W{1'b0}},  // metric
    1'b0,  // fired
    1'b0,  // armed
    FAIL_NONE,
    1'b0,  // die done
    {RRM_CW_COUNT{1'b0}},  // received
    1'b0,  // untrusted
    {RRM_CW_COUNT{1'b0}},  // passed
    8'd0,  // reads
    {RRM_STEP_W{1'b0}},  // table step
    {RRM_STEP_W{1'b0}},  // step number
    STAGE_FIRST,
    1'b0,  // done
    ev_gen
  };
  assign cur = fresh ? init : state_rd;
  assign accept = live && !cur[F_DONE];
  assign ended_first = (cur[F_STAGE+:2] == STAGE_FIRST);

  // DECISION
  reg [             1:0] stage;
  reg [  RRM_STEP_W-1:0] step_num;
  reg [  RRM_STEP_W-1:0] tbl_step;
  reg [             7:0] reads;
  reg [RRM_CW_COUNT-1:0] passed;
  reg                    untrusted;
  reg [RRM_CW_COUNT-1:0] received;
  reg                    die_done;
  reg [             1:0] fail;
  reg                    armed;
  reg                    fired;
  reg [RRM_METRIC_W-1:0] metric;
  reg [RRM_CW_COUNT-1:0] step_pass;
  reg                    step_untrusted;
  reg [             1:0] step_end;
  reg [RRM_METRIC_W-1:0] best;
  reg [             1:0] best_stage;
  reg [  RRM_STEP_W-1:0] best_tbl;
  reg [             1:0] stop;
  reg                    rm_sent;
  reg                    done;

  reg                    die_event;
  reg                    decode_event;
  reg                    timer_event;
  reg                    removed;
  reg                    no_decodes;
  reg                    ended;
  reg                    all_received;
  reg [  RRM_STEP_W-1:0] next_tbl;
  reg [             5:0] table_limit;
  reg [             3:0] end_status;
  reg                    finish;

  always @* begin
    stage          = cur[F_STAGE+:2];
    step_num       = cur[F_STEP+:RRM_STEP_W];
    tbl_step       = cur[F_TBL+:RRM_STEP_W];
    reads          = cur[F_READS+:8];
    passed         = cur[F_PASSED+:RRM_CW_COUNT];
    untrusted      = cur[F_UNTR];
    received       = cur[F_RCVD+:RRM_CW_COUNT];
    die_done       = cur[F_DIE_DONE];
    fail           = cur[F_FAIL+:2];
    armed          = cur[F_ARMED];
    fired          = cur[F_FIRED];
    metric         = cur[F_METRIC+:RRM_METRIC_W];
    step_pass      = cur[F_STEP_PASS+:RRM_CW_COUNT];
    step_untrusted = cur[F_STEP_UNTR];
    step_end       = cur[F_STEP_END+:2];
    best           = cur[F_BEST+:RRM_METRIC_W];
    best_stage     = cur[F_BEST_STAGE+:2];
    best_tbl       = cur[F_BEST_TBL+:RRM_STEP_W];
    stop           = cur[F_STOP+:2];
    rm_sent        = cur[F_RM_SENT];
    done           = cur[F_DONE];

    die_event      = 1'b0;
    decode_event   = 1'b0;
    timer_event    = 1'b0;
    removed        = 1'b0;
    no_decodes     = 1'b0;
    ended          = 1'b0;
    finish         = 1'b0;
    end_status     = RRM_ST_OK;
    next_tbl       = {RRM_STEP_W{1'b0}};
    table_limit    = (len_steps < cfg_step_budget) ? len_steps : cfg_step_budget;

    act_dispatch   = 1'b0;
    act_select     = SEL_ZERO;
    act_new_first  = 1'b0;
    act_step_num   = {RRM_STEP_W{1'b0}};
    act_tbl_index  = {RRM_STEP_W{1'b0}};
    act_mask       = {RRM_CW_COUNT{1'b0}};
    act_syn_mask   = {RRM_CW_COUNT{1'b0}};
    act_remove     = 1'b0;
    act_complete   = 1'b0;
    act_status     = RRM_ST_OK;
    act_pass       = {RRM_CW_COUNT{1'b0}};
    act_method     = RRM_METHOD_NONE;
    act_hit        = start_hit;
    act_untrusted  = 1'b0;
    act_reads      = reads;
    act_tbl_step   = tbl_step;
    act_update     = 1'b0;
    act_blkgen     = start_blkgen;
    act_exp        = 1'b0;
    act_exp_open   = 1'b0;
    act_arm        = 1'b0;
    act_arm_on     = 1'b0;
    act_vrec       = 1'b0;
    act_metric     = metric;
    state_wr_en    = accept;

    // EVENT
    case (ev_source)
      SRC_STEP: begin
        if (ev_code == RRM_STEP_REMOVED) begin
          removed = (stop != STOP_NONE);
        end else if (ev_code == RRM_STEP_NOT_QUEUED) begin
          removed = 1'b0;
        end else if ((ev_step == step_num) && !die_done) begin
          die_done   = 1'b1;
          die_event  = 1'b1;
          no_decodes = !ev_data_out;
          if (ev_issued && (reads != 8'hFF)) begin
            reads = reads + 1'b1;
          end
          case (ev_code)
            RRM_STEP_OP_TIMEOUT: fail = FAIL_TIMEOUT;
            RRM_STEP_OP_ERROR:   fail = FAIL_ERROR;
            RRM_STEP_TAINTED:    fail = FAIL_TAINTED;
            default:             fail = FAIL_NONE;
          endcase
        end
      end
      SRC_DECODE: begin
        if ((ev_step == step_num) && !received[ev_cw] && job_mask[ev_cw]) begin
          received[ev_cw] = 1'b1;
          decode_event    = 1'b1;
          metric          = metric + {{(RRM_METRIC_W - RRM_SYND_W) {1'b0}}, ev_synd};
          if (!ev_synonly) begin
            case (ev_class)
              RRM_CLASS_PASS: step_pass[ev_cw] = 1'b1;
              RRM_CLASS_UNTRUSTED: step_untrusted = 1'b1;
              RRM_CLASS_ERASED: step_end = END_ERASED;
              RRM_CLASS_PROGRAM_INTERRUPTED: step_end = END_PI;
              default: ;
            endcase
          end
        end
      end
      SRC_TIMER: begin
        if (ev_code[0] == RRM_TIMER_DECODE) begin
          if ((ev_step == step_num) && armed && !fired) begin
            fired       = 1'b1;
            timer_event = 1'b1;
          end
        end else if (stop == STOP_NONE) begin
          stop = STOP_DEADLINE;
          if (!die_done && !rm_sent) begin
            rm_sent    = 1'b1;
            act_remove = 1'b1;
          end
        end
      end
      SRC_ABORT: begin
        if (stop == STOP_NONE) begin
          stop = STOP_ABORT;
          if (!die_done && !rm_sent) begin
            rm_sent    = 1'b1;
            act_remove = 1'b1;
          end
        end
      end
    endcase

    // STEP END
    // A die step that never sent its DATA_OUT started no decode, so it ends
    // with its die event and the decode timer stays off.
    all_received = ((received & job_mask) == job_mask);
    if (die_event && !all_received && !no_decodes) begin
      armed      = 1'b1;
      act_arm    = 1'b1;
      act_arm_on = 1'b1;
    end
    ended = timer_event || no_decodes || ((die_event || decode_event) && die_done && all_received);
    if (ended && armed && !fired) begin
      act_arm = 1'b1;
    end

    // Results of a die step that failed or was tainted are never merged.
    if (ended && (fail == FAIL_NONE)) begin
      passed    = passed | step_pass;
      untrusted = untrusted | step_untrusted;
      act_vrec  = 1'b1;
      if (metric < best) begin
        best       = metric;
        best_stage = stage;
        best_tbl   = tbl_step;
      end
    end
    act_metric = metric;

    // NEXT ACTION
    if (removed) begin
      finish     = 1'b1;
      end_status = (stop == STOP_ABORT) ? RRM_ST_ABORTED : RRM_ST_DEADLINE;
    end else if (ended) begin
      if (stop != STOP_NONE) begin
        finish     = 1'b1;
        end_status = (stop == STOP_ABORT) ? RRM_ST_ABORTED : RRM_ST_DEADLINE;
      end else if (fail == FAIL_TIMEOUT) begin
        finish     = 1'b1;
        end_status = RRM_ST_OP_TIMEOUT;
      end else if (fail == FAIL_ERROR) begin
        finish     = 1'b1;
        end_status = RRM_ST_OP_ERROR;
      end else if (fail == FAIL_TAINTED) begin
        act_dispatch  = 1'b1;
        act_select    = SEL_SAME;
        act_new_first = (stage == STAGE_FIRST);
      end else if (step_end == END_ERASED) begin
        finish     = 1'b1;
        end_status = RRM_ST_ERASED;
      end else if (step_end == END_PI) begin
        finish     = 1'b1;
        end_status = RRM_ST_PROGRAM_INTERRUPTED;
      end else if ((passed & job_mask) == job_mask) begin
        finish     = 1'b1;
        end_status = RRM_ST_OK;
      end else if ((stage == STAGE_FIRST) && start_hit) begin
        act_dispatch = 1'b1;
        act_select   = SEL_ZERO;
        stage        = STAGE_DEFAULT;
      end else begin
        next_tbl = (stage == STAGE_TABLE) ? tbl_step + 1'b1 : {{(RRM_STEP_W - 1) {1'b0}}, 1'b1};
        if (next_tbl <= table_limit) begin
          act_dispatch = 1'b1;
          act_select   = SEL_TABLE;
          stage        = STAGE_TABLE;
          tbl_step     = next_tbl;
        end else begin
          finish     = 1'b1;
          end_status = RRM_ST_UNCORRECTABLE;
        end
      end
    end

    // DISPATCH
    if (act_dispatch) begin
      step_num       = step_num + 1'b1;
      received       = {RRM_CW_COUNT{1'b0}};
      die_done       = 1'b0;
      fail           = FAIL_NONE;
      armed          = 1'b0;
      fired          = 1'b0;
      metric         = {RRM_METRIC_W{1'b0}};
      step_pass      = {RRM_CW_COUNT{1'b0}};
      step_untrusted = 1'b0;
      step_end       = END_NONE;
      act_step_num   = step_num;
      act_tbl_index  = tbl_step - 1'b1;
      act_mask       = job_mask & ~passed;
      act_syn_mask   = job_mask & passed;
      act_exp        = 1'b1;
      act_exp_open   = 1'b1;
    end

    // COMPLETE
    if (finish) begin
      done          = 1'b1;
      act_complete  = 1'b1;
      act_status    = end_status;
      act_pass      = passed & job_mask;
      act_untrusted = untrusted;
      act_reads     = reads;
      act_tbl_step  = tbl_step;
      act_update    = (end_status == RRM_ST_OK) && (start_hit || (stage != STAGE_FIRST));
      act_exp       = 1'b1;
      act_exp_open  = 1'b0;
      case (stage)
        STAGE_FIRST:   act_method = RRM_METHOD_FIRST;
        STAGE_DEFAULT: act_method = RRM_METHOD_DEFAULT;
        default:       act_method = RRM_METHOD_TABLE;
      endcase
    end

    state_wr = {
      rm_sent,
      stop,
      best_tbl,
      best_stage,
      best,
      step_end,
      step_untrusted,
      step_pass,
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
      stage,
      done,
      ev_gen
    };

    if (!accept) begin
      act_dispatch = 1'b0;
      act_remove   = 1'b0;
      act_complete = 1'b0;
      act_exp      = 1'b0;
      act_arm      = 1'b0;
      act_vrec     = 1'b0;
    end
  end

  // Upper context bits are unused when the context count is a power of two
  wire unused_ok = ^ev_ctx;

endmodule
