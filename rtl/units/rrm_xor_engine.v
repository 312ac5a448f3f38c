// XOR stripe engine: member walk, burst generation, read-XOR-write data path and completion accounting.
`include "rrm_widths.vh"

module rrm_xor_engine #(
    parameter integer CW_BITS = 36864
) (
    input wire clk,
    input wire rst_n,

    // JOB LOAD
    input  wire                     load_valid,
    input  wire [   `RRM_CTX_W-1:0] load_ctx,
    input  wire [   `RRM_GEN_W-1:0] load_gen,
    input  wire [   `RRM_DIE_W-1:0] load_die,
    input  wire [ `RRM_PLANE_W-1:0] load_plane,
    input  wire [ `RRM_BLOCK_W-1:0] load_block,
    input  wire [    `RRM_WL_W-1:0] load_wl,
    input  wire [    `RRM_PT_W-1:0] load_pt,
    input  wire [`RRM_CW_COUNT-1:0] load_mask,
    input  wire [   `RRM_BUF_W-1:0] load_buf,
    input  wire                     load_bank,
    output wire                     idle,
    output wire                     busy,
    output wire [   `RRM_CTX_W-1:0] job_ctx,
    output wire [   `RRM_GEN_W-1:0] job_gen,
    output wire                     stopped,

    // ABORT FROM THE POLICY
    input wire                         abort_valid,
    input wire [`RRM_CPL_STATUS_W-1:0] abort_status,

    // TABLE LOOKUPS
    output wire                  table_bank,
    output wire                  group_req,
    output wire [`RRM_DIE_W-1:0] group_req_die,
    input  wire                  group_grant,
    input  wire                  group_valid,
    input  wire [           3:0] group_index,
    output wire [           3:0] summary_group,
    input  wire [          15:0] summary_members,
    input  wire                  summary_bad,
    output wire                  member_req,
    output wire [           3:0] member_req_index,
    input  wire                  member_grant,
    input  wire                  member_valid,
    input  wire [`RRM_DIE_W-1:0] member_die,

    // CONFIGURATION
    input wire [`RRM_BUF_W-1:0] cfg_scratch,

    // EVENTS
    output wire                         ev_valid,
    input  wire                         ev_ready,
    output wire                         ev_kind,
    output wire [`RRM_CPL_STATUS_W-1:0] ev_status,
    output wire [    `RRM_CW_COUNT-1:0] ev_pass,

    // MEMBER READS
    output wire                     mread_valid,
    input  wire                     mread_ready,
    output wire [   `RRM_DIE_W-1:0] mread_die,
    output wire [ `RRM_PLANE_W-1:0] mread_plane,
    output wire [ `RRM_BLOCK_W-1:0] mread_block,
    output wire [    `RRM_WL_W-1:0] mread_wl,
    output wire [    `RRM_PT_W-1:0] mread_pt,
    output wire [`RRM_CW_COUNT-1:0] mread_mask,

    // MEMBER ARRIVALS AND RELEASES
    input  wire        arrive_valid,
    input  wire [ 3:0] arrive_member,
    input  wire        arrive_ok,
    input  wire        arrive_deadline,
    output wire [15:0] release_mask,
    input  wire        owned_any,

    // AXI READ
    output wire                       ar_valid,
    input  wire                       ar_ready,
    output wire [`RRM_AXI_ADDR_W-1:0] ar_addr,
    output wire [ `RRM_AXI_LEN_W-1:0] ar_len,
    input  wire                       r_valid,
    input  wire [`RRM_AXI_DATA_W-1:0] r_data,
    input  wire [`RRM_AXI_RESP_W-1:0] r_resp,
    input  wire                       r_last,

    // AXI WRITE
    output wire                       aw_valid,
    input  wire                       aw_ready,
    output wire [`RRM_AXI_ADDR_W-1:0] aw_addr,
    output wire [ `RRM_AXI_LEN_W-1:0] aw_len,
    output wire                       w_valid,
    input  wire                       w_ready,
    output wire [`RRM_AXI_DATA_W-1:0] w_data,
    output wire                       w_last,
    input  wire                       b_valid,
    input  wire [`RRM_AXI_RESP_W-1:0] b_resp,

    // EVENT PULSES
    output wire axi_error,
    output wire bus_fault,
    output wire stripe_start
);

  `include "rrm_defs.vh"

  localparam integer ADDR_W = RRM_AXI_ADDR_W;
  localparam integer DATA_W = RRM_AXI_DATA_W;
  localparam integer LEN_W = `RRM_AXI_LEN_W;
  localparam integer STATUS_W = RRM_CPL_STATUS_W;
  localparam integer CW_BYTES = CW_BITS / 8;
  localparam integer CW_BEATS = CW_BYTES / 32;
  localparam integer BEATS_W = $clog2(CW_BEATS + 1);
  localparam integer SLOT_BEATS = 16;
  localparam integer IDX_W = 4;
  localparam integer COUNT_W = 5;
  localparam integer OP_W = 12;
  localparam integer MEMBER_W = 4;
  localparam integer MEMBERS = 16;
  localparam integer RINFO_W = 1 + 1 + IDX_W;
  localparam integer RINFO_DEPTH = 8;
  localparam integer OUT_W = DATA_W + 1;
  localparam integer SCRATCH_BYTES = 4 * CW_BYTES;
  localparam [ADDR_W-1:0] CW_STRIDE = {{(ADDR_W - 32) {1'b0}}, CW_BYTES[31:0]};
  localparam [ADDR_W-1:0] SCRATCH_STRIDE = {{(ADDR_W - 32) {1'b0}}, SCRATCH_BYTES[31:0]};
  localparam [BEATS_W-1:0] CW_BEATS_FULL = CW_BEATS[BEATS_W-1:0];
  localparam [3:0] B_LIMIT = 4'd15;

  // SETUP STATES
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_GROUP = 4'd1;
  localparam [3:0] ST_CHECK = 4'd2;
  localparam [3:0] ST_COUNT = 4'd3;
  localparam [3:0] ST_WALK_READ = 4'd4;
  localparam [3:0] ST_WALK_CHECK = 4'd5;
  localparam [3:0] ST_WALK_SEND = 4'd6;
  localparam [3:0] ST_RUN = 4'd7;
  localparam [3:0] ST_FINISH = 4'd8;

  // GENERATOR STATES
  localparam [1:0] GEN_IDLE = 2'd0;
  localparam [1:0] GEN_BASE = 2'd1;
  localparam [1:0] GEN_EMIT = 2'd2;

  // READ PHASES OF AN OP
  localparam [1:0] PH_SCRATCH = 2'd0;
  localparam [1:0] PH_SPLIT = 2'd1;
  localparam [1:0] PH_JOB = 2'd2;

  // JOB REGISTERS
  reg [             3:0] state_reg;
  reg [   RRM_CTX_W-1:0] ctx_reg;
  reg [   RRM_GEN_W-1:0] gen_reg;
  reg [   RRM_DIE_W-1:0] die_reg;
  reg [ RRM_PLANE_W-1:0] plane_reg;
  reg [ RRM_BLOCK_W-1:0] block_reg;
  reg [    RRM_WL_W-1:0] wl_reg;
  reg [    RRM_PT_W-1:0] pt_reg;
  reg [RRM_CW_COUNT-1:0] mask_reg;
  reg [   RRM_BUF_W-1:0] buf_reg;
  reg                    bank_reg;
  reg                    stop_reg;
  reg [    STATUS_W-1:0] status_reg;

  // EVENT REGISTER
  reg                    ev_valid_reg;
  reg                    ev_kind_reg;

  // WALK
  reg [    MEMBER_W-1:0] walk_index_reg;
  reg [   RRM_DIE_W-1:0] walk_die_reg;
  reg [             3:0] group_reg;
  reg                    group_ok_reg;
  reg [     COUNT_W-1:0] members_total_reg;

  // TABLE LOOKUPS
  // The tables are shared with the other engine, so a lookup waits in its state until granted.
  assign table_bank = bank_reg;
  assign group_req = (state_reg == ST_GROUP);
  assign group_req_die = die_reg;
  assign summary_group = group_reg;
  assign member_req = (state_reg == ST_WALK_READ) && !stop_reg;
  assign member_req_index = walk_index_reg;

  // GROUP CHECK
  reg [COUNT_W-1:0] member_count;
  integer bit_index;
  always @(*) begin
    member_count = {COUNT_W{1'b0}};
    for (bit_index = 0; bit_index < MEMBERS; bit_index = bit_index + 1) begin
      member_count = member_count + {{(COUNT_W - 1) {1'b0}}, summary_members[bit_index]};
    end
  end

  // An unaligned buffer cannot be written with full strobes, so it fails like a missing group.
  wire group_unusable;
  assign group_unusable = !group_ok_reg || summary_bad || (member_count < 5'd2) ||
      (mask_reg == {RRM_CW_COUNT{1'b0}}) || (buf_reg[4:0] != 5'd0);

  wire member_present;
  wire walk_last;
  wire mread_take;
  assign member_present = summary_members[walk_index_reg] && member_valid && (member_die != die_reg);
  assign walk_last = (walk_index_reg == {MEMBER_W{1'b1}});
  assign mread_take = mread_valid && mread_ready;

  // MEMBER ARRIVALS
  reg  [MEMBERS-1:0] arrived_reg;
  wire               arrive_take;
  wire               member_fail;

  assign arrive_take = arrive_valid && arrive_ok && !stop_reg;
  assign member_fail = arrive_valid && !arrive_ok;

  // GENERATOR
  reg     [         1:0] gen_state_reg;
  reg     [MEMBER_W-1:0] gen_member_reg;
  reg                    gen_copy_reg;
  reg     [         1:0] gen_cw_reg;
  reg     [  ADDR_W-1:0] job_cursor_reg;
  reg     [  ADDR_W-1:0] scratch_cursor_reg;
  reg     [ BEATS_W-1:0] beats_left_reg;
  reg     [ COUNT_W-1:0] passes_started_reg;
  reg     [ COUNT_W-1:0] passes_emitted_reg;
  reg     [    OP_W-1:0] pass_ops_reg;
  reg     [    OP_W-1:0] pass_count_reg;
  reg     [MEMBER_W-1:0] pick_member;
  reg                    pick_found;
  integer                member_index;

  always @(*) begin
    pick_member = {MEMBER_W{1'b0}};
    pick_found  = 1'b0;
    for (member_index = MEMBERS - 1; member_index >= 0; member_index = member_index - 1) begin
      if (arrived_reg[member_index]) begin
        pick_member = member_index[MEMBER_W-1:0];
        pick_found  = 1'b1;
      end
    end
  end

  // Codeword after the current one in the failing mask.
  reg     [1:0] next_cw;
  reg           next_cw_found;
  reg     [1:0] first_cw;
  integer       cw_index;
  always @(*) begin
    next_cw = 2'd0;
    next_cw_found = 1'b0;
    first_cw = 2'd0;
    for (cw_index = RRM_CW_COUNT - 1; cw_index >= 0; cw_index = cw_index - 1) begin
      if (mask_reg[cw_index]) begin
        first_cw = cw_index[1:0];
      end
      if (mask_reg[cw_index] && (cw_index > gen_cw_reg)) begin
        next_cw = cw_index[1:0];
        next_cw_found = 1'b1;
      end
    end
  end

  // OP REGISTER
  reg                 op_valid_reg;
  reg  [         1:0] op_phase_reg;
  reg  [  ADDR_W-1:0] op_job_addr_reg;
  reg  [  ADDR_W-1:0] op_scratch_addr_reg;
  reg  [  ADDR_W-1:0] op_split_addr_reg;
  reg  [ COUNT_W-1:0] op_len_reg;
  reg  [ COUNT_W-1:0] op_first_len_reg;
  reg                 op_copy_reg;
  reg                 op_last_reg;
  reg  [MEMBER_W-1:0] op_member_reg;
  reg  [    OP_W-1:0] op_seq_reg;

  wire                gen_start;
  wire                emit;
  wire                op_done;
  wire [ COUNT_W-1:0] piece_room;
  wire [ BEATS_W-1:0] piece_room_wide;
  wire                beats_below;
  wire [ COUNT_W-1:0] emit_len;
  wire [         7:0] scratch_room;
  wire [ COUNT_W-1:0] emit_first_len;
  wire                emit_cw_end;
  wire                emit_pass_end;

  assign gen_start = (gen_state_reg == GEN_IDLE) && !stop_reg && pick_found;
  assign piece_room = 5'd16 - {1'b0, job_cursor_reg[8:5]};
  assign piece_room_wide = {{(BEATS_W - COUNT_W) {1'b0}}, piece_room};
  assign beats_below = (beats_left_reg < piece_room_wide);
  assign emit_len = beats_below ? beats_left_reg[COUNT_W-1:0] : piece_room;
  assign scratch_room = 8'd128 - {1'b0, scratch_cursor_reg[11:5]};
  assign emit_first_len = ({3'd0, emit_len} > scratch_room) ? scratch_room[COUNT_W-1:0] : emit_len;
  assign emit_cw_end = (beats_left_reg == {{(BEATS_W - COUNT_W) {1'b0}}, emit_len});
  assign emit_pass_end = emit_cw_end && !next_cw_found;
  assign emit = (gen_state_reg == GEN_EMIT) && !stop_reg && (!op_valid_reg || op_done);

  // SLOTS
  reg  [         1:0] slot_busy_reg;
  reg  [         1:0] slot_copy_reg;
  reg  [         1:0] slot_last_reg;
  reg  [ COUNT_W-1:0] slot_len_reg        [0:1];
  reg  [ COUNT_W-1:0] slot_scratch_cnt_reg[0:1];
  reg  [ COUNT_W-1:0] slot_job_cnt_reg    [0:1];
  reg  [MEMBER_W-1:0] slot_member_reg     [0:1];
  reg  [  ADDR_W-1:0] slot_addr_reg       [0:1];
  wire [         1:0] slot_ready;
  wire                op_slot;

  assign op_slot = op_seq_reg[0];
  assign slot_ready[0] = slot_busy_reg[0] && (slot_scratch_cnt_reg[0] == slot_len_reg[0]) &&
      (slot_copy_reg[0] || (slot_job_cnt_reg[0] == slot_len_reg[0]));
  assign slot_ready[1] = slot_busy_reg[1] && (slot_scratch_cnt_reg[1] == slot_len_reg[1]) &&
      (slot_copy_reg[1] || (slot_job_cnt_reg[1] == slot_len_reg[1]));

  // READ ISSUE
  reg  [OP_W-1:0] b_count_reg;
  reg  [     3:0] ar_outstanding_reg;
  reg  [     3:0] b_outstanding_reg;
  wire            rinfo_room;
  wire            written_ok;
  wire            ar_take;

  // The job read of op q waits for the write response of op q minus one pass, its last write.
  assign written_ok = (b_count_reg + pass_ops_reg) > op_seq_reg;

  assign ar_valid = op_valid_reg && !stop_reg && rinfo_room &&
      ((op_phase_reg == PH_SCRATCH) ? !slot_busy_reg[op_slot] : 1'b1) &&
      ((op_phase_reg == PH_JOB) ? written_ok : 1'b1);
  assign ar_take = ar_valid && ar_ready;
  assign ar_addr = (op_phase_reg == PH_SCRATCH) ? op_scratch_addr_reg :
                   (op_phase_reg == PH_SPLIT) ? op_split_addr_reg : op_job_addr_reg;

  wire [COUNT_W-1:0] burst_beats;
  wire [  IDX_W-1:0] burst_start;
  wire               phase_done;
  wire [        1:0] phase_next;

  assign burst_beats = (op_phase_reg == PH_SCRATCH) ? op_first_len_reg :
                       (op_phase_reg == PH_SPLIT) ? (op_len_reg - op_first_len_reg) : op_len_reg;
  assign burst_start = (op_phase_reg == PH_SPLIT) ? op_first_len_reg[IDX_W-1:0] : {IDX_W{1'b0}};
  assign ar_len = {{(LEN_W - COUNT_W) {1'b0}}, burst_beats - 1'b1};
  assign phase_next = ((op_phase_reg == PH_SCRATCH) && (op_first_len_reg != op_len_reg)) ?
      PH_SPLIT : PH_JOB;
  assign phase_done = (op_phase_reg == PH_JOB) || ((phase_next == PH_JOB) && op_copy_reg);
  assign op_done = ar_take && phase_done;

  // READ INFO QUEUE
  // The queues below cannot overflow or underflow by construction, so their
  // flags are read only by the bound checker.
  // verilator lint_off UNUSEDSIGNAL
  wire               rinfo_valid;
  wire [        3:0] rinfo_level;
  wire               out_room;
  // verilator lint_on UNUSEDSIGNAL
  wire [RINFO_W-1:0] rinfo_data;
  wire               rinfo_slot;
  wire               rinfo_job;
  wire [  IDX_W-1:0] rinfo_start;
  reg  [  IDX_W-1:0] r_beat_reg;
  wire               r_pop;

  assign r_pop = r_valid && r_last;

  rrm_fifo #(
      .WIDTH(RINFO_W),
      .DEPTH(RINFO_DEPTH)
  ) u_rinfo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_take),
      .in_ready (rinfo_room),
      .in_data  ({op_slot, (op_phase_reg == PH_JOB), burst_start}),
      .out_valid(rinfo_valid),
      .out_ready(r_pop),
      .out_data (rinfo_data),
      .level    (rinfo_level)
  );

  assign rinfo_slot  = rinfo_data[IDX_W+1];
  assign rinfo_job   = rinfo_data[IDX_W];
  assign rinfo_start = rinfo_data[0+:IDX_W];

  // READ DATA PIPELINE
  // Stage one reads the slot for a job beat, stage two XORs and writes back,
  // with a bypass when stage two writes the word that stage one reads.
  reg               r1_valid_reg;
  reg               r1_slot_reg;
  reg               r1_job_reg;
  reg  [ IDX_W-1:0] r1_idx_reg;
  reg  [DATA_W-1:0] r1_data_reg;
  reg               r1_bypass_reg;
  reg  [DATA_W-1:0] r1_bypass_data_reg;
  reg               r_burst_err_reg;
  wire [ IDX_W-1:0] r_idx;
  wire              r_err;
  wire [DATA_W-1:0] slot_rd_data       [0:1];
  wire [DATA_W-1:0] stage_word;
  wire [DATA_W-1:0] stage_result;
  wire              stage_bypass;

  assign r_idx = rinfo_start + r_beat_reg;
  assign r_err = r_valid && (r_resp != 2'b00);
  assign stage_word = r1_bypass_reg ? r1_bypass_data_reg : slot_rd_data[r1_slot_reg];
  assign stage_result = r1_job_reg ? (stage_word ^ r1_data_reg) : r1_data_reg;
  assign stage_bypass = r1_valid_reg && r_valid && (r1_slot_reg == rinfo_slot) && (r1_idx_reg == r_idx);

  // WRITE DRAIN
  reg                drain_active_reg;
  reg                drain_slot_reg;
  reg  [  IDX_W-1:0] drain_idx_reg;
  reg  [COUNT_W-1:0] drain_len_reg;
  reg                drain_pending_reg;
  reg                drain_pending_slot_reg;
  reg                drain_pending_last_reg;
  reg  [   OP_W-1:0] ops_written_reg;
  wire               out_valid;
  wire [        1:0] out_level;
  wire [  OUT_W-1:0] out_data;
  wire               drain_read;
  wire               drain_last;
  wire               write_slot;
  wire               aw_take;

  assign write_slot = ops_written_reg[0];
  assign aw_valid = !stop_reg && slot_ready[write_slot] && !drain_active_reg && (b_outstanding_reg != B_LIMIT);
  assign aw_take = aw_valid && aw_ready;
  assign aw_addr = slot_addr_reg[write_slot];
  assign aw_len = {{(LEN_W - COUNT_W) {1'b0}}, slot_len_reg[write_slot] - 1'b1};

  assign drain_read = drain_active_reg &&
      (({1'b0, out_level} + {2'b00, drain_pending_reg}) < 3'd2 + {2'b00, w_valid && w_ready});
  assign drain_last = ({1'b0, drain_idx_reg} == (drain_len_reg - 1'b1));

  // SLOT RAMS
  genvar slot;
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot
      wire fill_read;
      wire own_drain;
      wire write_here;

      assign fill_read  = r_valid && rinfo_job && (rinfo_slot == slot);
      assign own_drain  = drain_read && (drain_slot_reg == slot);
      assign write_here = r1_valid_reg && (r1_slot_reg == slot);

      rrm_ram_1r1w #(
          .WIDTH(DATA_W),
          .DEPTH(SLOT_BEATS)
      ) u_slot (
          .clk    (clk),
          .rd_en  (fill_read || own_drain),
          .rd_addr(own_drain ? drain_idx_reg : r_idx),
          .rd_data(slot_rd_data[slot]),
          .wr_en  (write_here),
          .wr_addr(r1_idx_reg),
          .wr_data(stage_result)
      );
    end
  endgenerate

  rrm_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(2)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (drain_pending_reg),
      .in_ready (out_room),
      .in_data  ({slot_rd_data[drain_pending_slot_reg], drain_pending_last_reg}),
      .out_valid(out_valid),
      .out_ready(w_ready),
      .out_data (out_data),
      .level    (out_level)
  );

  assign w_valid = out_valid;
  assign w_data  = out_data[1+:DATA_W];
  assign w_last  = out_data[0];

  // WRITE RESPONSES
  wire b_err;
  assign b_err = b_valid && (b_resp != 2'b00);

  // STOP CAUSES
  wire r_burst_err;
  wire axi_fail;
  wire no_members;
  wire unusable;
  wire stop_now;
  wire [STATUS_W-1:0] stop_status;

  assign r_burst_err = r_valid && r_last && (r_burst_err_reg || r_err);
  assign axi_fail = r_burst_err || b_err;
  assign unusable = (state_reg == ST_COUNT) && group_unusable;
  assign no_members = (state_reg == ST_WALK_CHECK) && !member_present && walk_last &&
      (members_total_reg == {COUNT_W{1'b0}});
  assign stop_now = busy && (state_reg != ST_FINISH) &&
      (abort_valid || axi_fail || member_fail || unusable || no_members);
  // A member shares its job's deadline, so its DEADLINE is the job's own.
  assign stop_status = abort_valid ? abort_status : axi_fail ? RRM_ST_BUS_ERROR :
      (member_fail && arrive_deadline) ? RRM_ST_DEADLINE : RRM_ST_UNCORRECTABLE;

  // COMPLETION
  wire quiet;
  wire finish_ok;
  wire finish_stop;
  wire finish;
  wire ev_take;

  assign quiet = (state_reg == ST_RUN) && (ar_outstanding_reg == 4'd0) && (b_outstanding_reg == 4'd0) &&
      !drain_active_reg && !drain_pending_reg && !out_valid && !owned_any;
  assign finish_ok = quiet && !stop_reg && (gen_state_reg == GEN_IDLE) && !op_valid_reg &&
      (passes_emitted_reg == members_total_reg) && (ops_written_reg == op_seq_reg) &&
      (slot_busy_reg == 2'b00);
  assign finish_stop = quiet && stop_reg;
  assign ev_take = ev_valid_reg && ev_ready;
  assign finish = (finish_ok || finish_stop) && (!ev_valid_reg || ev_take);

  // CONTROL
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg          <= ST_IDLE;
      stop_reg           <= 1'b0;
      status_reg         <= RRM_ST_OK;
      ev_valid_reg       <= 1'b0;
      ev_kind_reg        <= RRM_XEV_GRANT;
      members_total_reg  <= {COUNT_W{1'b0}};
      walk_index_reg     <= {MEMBER_W{1'b0}};
      arrived_reg        <= {MEMBERS{1'b0}};
      gen_state_reg      <= GEN_IDLE;
      passes_started_reg <= {COUNT_W{1'b0}};
      passes_emitted_reg <= {COUNT_W{1'b0}};
      pass_ops_reg       <= {OP_W{1'b0}};
      pass_count_reg     <= {OP_W{1'b0}};
      op_valid_reg       <= 1'b0;
      op_seq_reg         <= {OP_W{1'b0}};
      slot_busy_reg      <= 2'b00;
      b_count_reg        <= {OP_W{1'b0}};
      ar_outstanding_reg <= 4'd0;
      b_outstanding_reg  <= 4'd0;
      r_beat_reg         <= {IDX_W{1'b0}};
      r_burst_err_reg    <= 1'b0;
      r1_valid_reg       <= 1'b0;
      drain_active_reg   <= 1'b0;
      drain_pending_reg  <= 1'b0;
      ops_written_reg    <= {OP_W{1'b0}};
    end else begin

      // Events
      if (ev_take) begin
        ev_valid_reg <= 1'b0;
      end
      if (load_valid && (state_reg == ST_IDLE)) begin
        ev_valid_reg <= 1'b1;
        ev_kind_reg  <= RRM_XEV_GRANT;
      end
      if (finish && (state_reg == ST_RUN)) begin
        ev_valid_reg <= 1'b1;
        ev_kind_reg  <= RRM_XEV_DONE;
      end

      // Stop
      if (stop_now && !stop_reg) begin
        stop_reg   <= 1'b1;
        status_reg <= stop_status;
      end

      // Setup and walk
      case (state_reg)
        ST_IDLE: begin
          if (load_valid) begin
            state_reg          <= ST_GROUP;
            stop_reg           <= 1'b0;
            status_reg         <= RRM_ST_OK;
            members_total_reg  <= {COUNT_W{1'b0}};
            walk_index_reg     <= {MEMBER_W{1'b0}};
            passes_started_reg <= {COUNT_W{1'b0}};
            passes_emitted_reg <= {COUNT_W{1'b0}};
            pass_ops_reg       <= {OP_W{1'b0}};
            pass_count_reg     <= {OP_W{1'b0}};
            op_seq_reg         <= {OP_W{1'b0}};
            ops_written_reg    <= {OP_W{1'b0}};
            b_count_reg        <= {OP_W{1'b0}};
          end
        end
        ST_GROUP: begin
          if (group_grant) begin
            state_reg <= ST_CHECK;
          end
        end
        ST_CHECK: begin
          state_reg <= ST_COUNT;
        end
        ST_COUNT: begin
          state_reg <= ST_WALK_READ;
        end
        ST_WALK_READ: begin
          if (stop_reg) begin
            state_reg <= ST_RUN;
          end else if (member_grant) begin
            state_reg <= ST_WALK_CHECK;
          end
        end
        ST_WALK_CHECK: begin
          if (stop_reg) begin
            state_reg <= ST_RUN;
          end else if (member_present) begin
            walk_die_reg <= member_die;
            state_reg    <= ST_WALK_SEND;
          end else begin
            walk_index_reg <= walk_index_reg + 1'b1;
            state_reg      <= walk_last ? ST_RUN : ST_WALK_READ;
          end
        end
        ST_WALK_SEND: begin
          if (mread_take) begin
            members_total_reg <= members_total_reg + 1'b1;
            walk_index_reg    <= walk_index_reg + 1'b1;
            state_reg         <= walk_last ? ST_RUN : ST_WALK_READ;
          end else if (stop_reg) begin
            state_reg <= ST_RUN;
          end
        end
        ST_RUN: begin
          if (finish) begin
            state_reg <= ST_FINISH;
          end
        end
        default: begin
          if (ev_take) begin
            state_reg <= ST_IDLE;
          end
        end
      endcase

      // Arrivals
      if (stop_reg || stop_now) begin
        arrived_reg <= {MEMBERS{1'b0}};
      end else begin
        arrived_reg <= (arrived_reg & ~(gen_start ? (16'd1 << pick_member) : 16'd0)) |
            (arrive_take ? (16'd1 << arrive_member) : 16'd0);
      end

      // Generator
      if (stop_reg) begin
        gen_state_reg <= GEN_IDLE;
      end else begin
        case (gen_state_reg)
          GEN_IDLE: begin
            if (gen_start) begin
              gen_state_reg      <= GEN_BASE;
              gen_member_reg     <= pick_member;
              gen_copy_reg       <= (passes_started_reg == {COUNT_W{1'b0}});
              gen_cw_reg         <= first_cw;
              passes_started_reg <= passes_started_reg + 1'b1;
            end
          end
          GEN_BASE: begin
            gen_state_reg <= GEN_EMIT;
            job_cursor_reg <= buf_reg + CW_STRIDE * gen_cw_reg;
            scratch_cursor_reg <= cfg_scratch + SCRATCH_STRIDE * gen_member_reg + CW_STRIDE * gen_cw_reg;
            beats_left_reg <= CW_BEATS_FULL;
          end
          default: begin
            if (emit) begin
              job_cursor_reg <= job_cursor_reg + {{(ADDR_W - COUNT_W - 5) {1'b0}}, emit_len, 5'd0};
              scratch_cursor_reg <= scratch_cursor_reg + {{(ADDR_W - COUNT_W - 5) {1'b0}}, emit_len, 5'd0};
              beats_left_reg <= beats_left_reg - {{(BEATS_W - COUNT_W) {1'b0}}, emit_len};
              pass_count_reg <= emit_pass_end ? {OP_W{1'b0}} : pass_count_reg + 1'b1;
              if (emit_pass_end) begin
                gen_state_reg      <= GEN_IDLE;
                passes_emitted_reg <= passes_emitted_reg + 1'b1;
                if (gen_copy_reg) begin
                  pass_ops_reg <= pass_count_reg + 1'b1;
                end
              end else if (emit_cw_end) begin
                gen_state_reg <= GEN_BASE;
                gen_cw_reg    <= next_cw;
              end
            end
          end
        endcase
      end

      // Op register
      if (stop_reg) begin
        op_valid_reg <= 1'b0;
      end else if (emit) begin
        op_valid_reg <= 1'b1;
        op_phase_reg <= PH_SCRATCH;
        op_job_addr_reg <= job_cursor_reg;
        op_scratch_addr_reg <= scratch_cursor_reg;
        op_len_reg <= emit_len;
        op_first_len_reg <= emit_first_len;
        op_copy_reg <= gen_copy_reg;
        op_last_reg <= emit_pass_end;
        op_member_reg <= gen_member_reg;
      end else if (op_done) begin
        op_valid_reg <= 1'b0;
      end else if (ar_take) begin
        op_phase_reg <= phase_next;
      end
      if (op_done) begin
        op_seq_reg <= op_seq_reg + 1'b1;
      end

      // Outstanding bursts
      ar_outstanding_reg <= ar_outstanding_reg + {3'd0, ar_take} - {3'd0, r_pop};
      b_outstanding_reg  <= b_outstanding_reg + {3'd0, aw_take} - {3'd0, b_valid};
      if (b_valid) begin
        b_count_reg <= b_count_reg + 1'b1;
      end

      // Read beats
      if (r_valid) begin
        r_beat_reg      <= r_last ? {IDX_W{1'b0}} : r_beat_reg + 1'b1;
        r_burst_err_reg <= r_last ? 1'b0 : (r_burst_err_reg || r_err);
      end
      r1_valid_reg <= r_valid;

      // Slot fill and release
      if (ar_take && (op_phase_reg == PH_SCRATCH)) begin
        slot_busy_reg[op_slot] <= 1'b1;
      end
      if (drain_read && drain_last) begin
        slot_busy_reg[drain_slot_reg] <= 1'b0;
      end

      // Write drain
      drain_pending_reg <= drain_read;
      if (aw_take) begin
        drain_active_reg <= 1'b1;
        ops_written_reg  <= ops_written_reg + 1'b1;
      end else if (drain_read && drain_last) begin
        drain_active_reg <= 1'b0;
      end

      // A finished job leaves every slot free for the next one.
      if (state_reg == ST_FINISH) begin
        slot_busy_reg <= 2'b00;
      end
    end
  end

  // DATA REGISTERS
  integer slot_index;
  always @(posedge clk) begin
    if (load_valid && (state_reg == ST_IDLE)) begin
      ctx_reg   <= load_ctx;
      gen_reg   <= load_gen;
      die_reg   <= load_die;
      plane_reg <= load_plane;
      block_reg <= load_block;
      wl_reg    <= load_wl;
      pt_reg    <= load_pt;
      mask_reg  <= load_mask;
      buf_reg   <= load_buf;
      bank_reg  <= load_bank;
    end

    if (state_reg == ST_CHECK) begin
      group_reg    <= group_index;
      group_ok_reg <= group_valid;
    end

    // The split read is the second read of an op at the earliest, so its
    // address is added from the op register while the first read waits.
    if (op_valid_reg && (op_phase_reg == PH_SCRATCH)) begin
      op_split_addr_reg <= op_scratch_addr_reg + {{(ADDR_W - COUNT_W - 5) {1'b0}}, op_first_len_reg, 5'd0};
    end

    if (r_valid) begin
      r1_slot_reg        <= rinfo_slot;
      r1_job_reg         <= rinfo_job;
      r1_idx_reg         <= r_idx;
      r1_data_reg        <= r_data;
      r1_bypass_reg      <= stage_bypass;
      r1_bypass_data_reg <= stage_result;
    end

    if (ar_take && (op_phase_reg == PH_SCRATCH)) begin
      slot_len_reg[op_slot]         <= op_len_reg;
      slot_copy_reg[op_slot]        <= op_copy_reg;
      slot_last_reg[op_slot]        <= op_last_reg;
      slot_member_reg[op_slot]      <= op_member_reg;
      slot_addr_reg[op_slot]        <= op_job_addr_reg;
      slot_scratch_cnt_reg[op_slot] <= {COUNT_W{1'b0}};
      slot_job_cnt_reg[op_slot]     <= {COUNT_W{1'b0}};
    end

    for (slot_index = 0; slot_index < 2; slot_index = slot_index + 1) begin
      if (r1_valid_reg && (r1_slot_reg == slot_index[0])) begin
        if (r1_job_reg) begin
          slot_job_cnt_reg[slot_index] <= slot_job_cnt_reg[slot_index] + 1'b1;
        end else begin
          slot_scratch_cnt_reg[slot_index] <= slot_scratch_cnt_reg[slot_index] + 1'b1;
        end
      end
    end

    if (aw_take) begin
      drain_slot_reg <= write_slot;
      drain_idx_reg  <= {IDX_W{1'b0}};
      drain_len_reg  <= slot_len_reg[write_slot];
    end else if (drain_read) begin
      drain_idx_reg <= drain_idx_reg + 1'b1;
    end
    drain_pending_slot_reg <= drain_slot_reg;
    drain_pending_last_reg <= drain_last;
  end

  // MEMBER RELEASE
  // A member's scratch is free once the last scratch beat of its pass is in the slot.
  reg  [MEMBERS-1:0] release_reg;
  wire               scratch_done;

  assign scratch_done = r1_valid_reg && !r1_job_reg && slot_last_reg[r1_slot_reg] && !stop_reg &&
      ((slot_scratch_cnt_reg[r1_slot_reg] + 1'b1) == slot_len_reg[r1_slot_reg]);

  always @(posedge clk) begin
    if (!rst_n) begin
      release_reg <= {MEMBERS{1'b0}};
    end else begin
      release_reg <= scratch_done ? (16'd1 << slot_member_reg[r1_slot_reg]) : {MEMBERS{1'b0}};
    end
  end

  // OUTPUTS
  assign idle = (state_reg == ST_IDLE);
  assign busy = !idle;
  assign job_ctx = ctx_reg;
  assign job_gen = gen_reg;
  assign stopped = stop_reg;
  assign release_mask = release_reg;

  assign ev_valid = ev_valid_reg;
  assign ev_kind = ev_kind_reg;
  assign ev_status = (ev_kind_reg == RRM_XEV_DONE) ? status_reg : RRM_ST_OK;
  assign ev_pass = ((ev_kind_reg == RRM_XEV_DONE) && (status_reg == RRM_ST_OK)) ? mask_reg :
      {RRM_CW_COUNT{1'b0}};

  assign mread_valid = (state_reg == ST_WALK_SEND) && !stop_reg;
  assign mread_die = walk_die_reg;
  assign mread_plane = plane_reg;
  assign mread_block = block_reg;
  assign mread_wl = wl_reg;
  assign mread_pt = pt_reg;
  assign mread_mask = mask_reg;

  assign axi_error = axi_fail;
  assign bus_fault = stop_now && !stop_reg && !abort_valid && axi_fail;
  assign stripe_start = (state_reg == ST_COUNT) && !group_unusable && !stop_reg && !stop_now;

endmodule
