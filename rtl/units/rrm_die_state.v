// Per-die state of the die scheduler: ownership, op record, status intake, op timers and die commands.
`include "rrm_widths.vh"

module rrm_die_state #(
    parameter integer DIE_COUNT = 128,
    parameter integer DIE_IDX_W = (DIE_COUNT > 1) ? $clog2(DIE_COUNT) : 1
) (
    input wire clk,
    input wire rst_n,

    // PICK
    input  wire                            pick_fire,
    input  wire [           DIE_COUNT-1:0] pick_grant,
    input  wire [           DIE_COUNT-1:0] pick_new_select,
    input  wire [           DIE_COUNT-1:0] pick_take_select,
    input  wire [           DIE_COUNT-1:0] pick_restore_select,
    input  wire [           DIE_COUNT-1:0] pick_drain_select,
    input  wire [           DIE_COUNT-1:0] pick_bg_select,
    input  wire [DIE_COUNT*`RRM_CTX_W-1:0] die_head,
    output wire [DIE_COUNT*`RRM_CTX_W-1:0] own_ctx,

    // ISSUE
    input wire                        issue_done,
    input wire                        issue_op_fire,
    input wire                        issue_release,
    input wire [       DIE_IDX_W-1:0] issue_die,
    input wire [      `RRM_CTX_W-1:0] issue_ctx,
    input wire                        issue_restore,
    input wire                        issue_is_job,
    input wire [  `RRM_OP_TYPE_W-1:0] issue_type,
    input wire [    `RRM_PLANE_W-1:0] issue_plane,
    input wire                        issue_all_planes,
    input wire [      `RRM_GEN_W-1:0] issue_gen,
    input wire [     `RRM_STEP_W-1:0] issue_step,
    input wire                        issue_soft,
    input wire [   `RRM_CW_COUNT-1:0] issue_mask,
    input wire [    `RRM_SENSE_W-1:0] issue_senses,
    input wire [      `RRM_SEQ_W-1:0] issue_seq,
    input wire [`RRM_USEC_PORT_W-1:0] issue_deadline,
    input wire [     `RRM_LEVELS-1:0] issue_set_mask,

    // RECORD OF THE ISSUE DIE
    output wire [    `RRM_SENSE_W-1:0] issue_die_sense,
    output wire [   `RRM_CW_IDX_W-1:0] issue_die_codeword,
    output wire [      `RRM_SEQ_W-1:0] issue_die_seq,
    output wire [`RRM_USEC_PORT_W-1:0] issue_die_deadline,
    output wire                        issue_die_data_out,
    output wire                        issue_die_issued,

    // OP REQUEST HANDSHAKE AND OP SENT
    input wire                  opq_valid,
    input wire                  opq_ready,
    input wire [`RRM_DIE_W-1:0] opq_die,
    input wire                  op_sent_valid,
    input wire [`RRM_DIE_W-1:0] op_sent_die,

    // FIRST STEPS AND QUEUES
    input wire                 enq_first,
    input wire [DIE_IDX_W-1:0] enq_die,
    input wire [DIE_COUNT-1:0] bg_valid,

    // OP STATUS
    input  wire                   s_opst_tvalid,
    output wire                   s_opst_tready,
    input  wire [`RRM_OPST_W-1:0] s_opst_tdata,

    // DIE COMMANDS
    input wire                      die_cmd_valid,
    input wire [    `RRM_DIE_W-1:0] die_cmd_die,
    input wire [`RRM_DIE_CMD_W-1:0] die_cmd_op,

    // GROUP STEPS
    input  wire [      DIE_COUNT-1:0] group_own,
    input  wire [      DIE_COUNT-1:0] group_final,
    output wire                       status_done_valid,
    output wire                       status_end_valid,
    output wire [      DIE_IDX_W-1:0] status_group_die,
    output wire [`RRM_STEP_RES_W-1:0] status_end_result,

    // PER-PLANE RESTORE REQUESTS
    input  wire                             cfg_plane_independent,
    input  wire [DIE_COUNT*`RRM_PLANES-1:0] plane_zero,
    output wire [DIE_COUNT*`RRM_PLANES-1:0] restore_planes,

    // DIE STATE
    output wire [DIE_COUNT-1:0] own_state,
    output wire [DIE_COUNT-1:0] pipe_state,
    output wire [DIE_COUNT-1:0] wait_state,
    output wire [DIE_COUNT-1:0] out_of_service,
    output wire [DIE_COUNT-1:0] taint_state,
    output wire [DIE_COUNT-1:0] fresh_state,
    output wire [DIE_COUNT-1:0] restore_request,
    output wire [DIE_COUNT-1:0] burst_full,
    output wire [DIE_COUNT-1:0] phase_state,

    // OWNER OF THE DIE IN THE REMOVAL STAGE
    input  wire [ DIE_IDX_W-1:0] look_die,
    output wire                  look_own,
    output wire                  look_own_restore,
    output wire                  look_own_group,
    output wire [`RRM_CTX_W-1:0] look_own_ctx,

    // TRACKER UPDATES
    output wire [   DIE_COUNT-1:0] track_ok_hit,
    output wire [   DIE_COUNT-1:0] track_error_hit,
    output wire [ `RRM_LEVELS-1:0] status_set_mask,
    output wire [`RRM_PLANE_W-1:0] status_plane,
    output wire                    status_all_planes,
    output wire                    sweep_fire,
    output wire [   DIE_IDX_W-1:0] sweep_die,
    output wire                    command_invalidate,
    output wire [   DIE_IDX_W-1:0] command_die,

    // DIE EVENTS
    input  wire                        ev_room,
    output wire                        die_ev_valid,
    output wire [      `RRM_CTX_W-1:0] die_ev_ctx,
    output wire [      `RRM_GEN_W-1:0] die_ev_gen,
    output wire [     `RRM_STEP_W-1:0] die_ev_step,
    output wire [`RRM_USEC_PORT_W-1:0] die_ev_deadline,
    output wire                        die_ev_data_out,
    output wire                        die_ev_issued,
    output wire [ `RRM_STEP_RES_W-1:0] die_ev_result,

    // CONFIGURATION AND TIME
    input wire [`RRM_HOST_BURST_W-1:0] cfg_host_burst,
    input wire [`RRM_OP_TIMEOUT_W-1:0] cfg_op_timeout,
    input wire [`RRM_USEC_W-1:0] usec_now,

    // EVENT COUNTS
    output wire cnt_stale_status,
    output wire cnt_corrupt_status,
    output wire cnt_op_timeout,
    output wire cnt_op_error
);

  `include "rrm_defs.vh"

  localparam integer LAST_DIE_INDEX = DIE_COUNT - 1;
  localparam [DIE_IDX_W-1:0] LAST_DIE = LAST_DIE_INDEX[DIE_IDX_W-1:0];
  localparam [RRM_DIE_W:0] DIE_LIMIT = DIE_COUNT[RRM_DIE_W:0];

  // DIE PHASES
  localparam PHASE_ACCESS = 1'b0;
  localparam PHASE_DATA_OUT = 1'b1;

  // STATUS CHECK BYTE
  localparam integer BYTE_W = `RRM_BYTE_W;
  localparam integer CHECKED_W = RRM_OPST_CHECK_LSB;
  localparam integer CHECKED_BYTES = CHECKED_W / BYTE_W;
  localparam integer STATUS_KEPT_W = RRM_OPST_RESULT_LSB + RRM_OPST_RESULT_W;

  // CRC-8 OF THE FIRST FOUR STATUS BYTES
  function [BYTE_W-1:0] status_crc;
    input [CHECKED_W-1:0] data;
    integer byte_index;
    integer bit_index;
    reg [BYTE_W-1:0] crc;
    begin
      crc = {BYTE_W{1'b0}};
      for (byte_index = 0; byte_index < CHECKED_BYTES; byte_index = byte_index + 1) begin
        crc = crc ^ data[byte_index*BYTE_W+:BYTE_W];
        for (bit_index = 0; bit_index < BYTE_W; bit_index = bit_index + 1) begin
          crc = crc[BYTE_W-1] ? ((crc << 1) ^ RRM_CHECK_POLY) : (crc << 1);
        end
      end
      status_crc = crc;
    end
  endfunction

  // LOWEST CODEWORD ABOVE A POSITION
  function [RRM_CW_COUNT:0] next_codeword;
    input [RRM_CW_COUNT-1:0] mask;
    input [RRM_CW_IDX_W:0] start;
    integer index;
    reg found;
    begin
      found = 1'b0;
      next_codeword = {(RRM_CW_COUNT + 1) {1'b0}};
      for (index = RRM_CW_COUNT - 1; index >= 0; index = index - 1) begin
        if (mask[index] && (index >= start)) begin
          found = 1'b1;
          next_codeword[RRM_CW_IDX_W-1:0] = index[RRM_CW_IDX_W-1:0];
        end
      end
      next_codeword[RRM_CW_COUNT] = found;
    end
  endfunction

  // PER-DIE STATE
  reg  [        DIE_COUNT-1:0] own_reg;
  reg  [        DIE_COUNT-1:0] own_restore_reg;
  reg  [        DIE_COUNT-1:0] pipe_reg;
  reg  [        DIE_COUNT-1:0] wait_reg;
  reg  [        DIE_COUNT-1:0] timer_run_reg;
  reg  [        DIE_COUNT-1:0] record_valid_reg;
  reg  [        DIE_COUNT-1:0] out_of_service_reg;
  reg  [        DIE_COUNT-1:0] taint_reg;
  reg  [       RRM_PLANES-1:0] restore_req_reg    [0:DIE_COUNT-1];
  reg  [        DIE_COUNT-1:0] record_all_reg;
  reg  [      RRM_PLANE_W-1:0] record_plane_reg   [0:DIE_COUNT-1];
  reg  [        DIE_COUNT-1:0] fresh_reg;
  reg  [        DIE_COUNT-1:0] phase_reg;
  reg  [        DIE_COUNT-1:0] own_issued_reg;
  reg  [        DIE_COUNT-1:0] own_data_out_reg;
  reg  [  RRM_USEC_PORT_W-1:0] own_deadline_reg   [0:DIE_COUNT-1];
  reg  [        RRM_CTX_W-1:0] own_ctx_reg        [0:DIE_COUNT-1];
  reg  [        RRM_GEN_W-1:0] own_gen_reg        [0:DIE_COUNT-1];
  reg  [       RRM_STEP_W-1:0] own_step_reg       [0:DIE_COUNT-1];
  reg  [        DIE_COUNT-1:0] own_soft_reg;
  reg  [     RRM_CW_COUNT-1:0] own_mask_reg       [0:DIE_COUNT-1];
  reg  [      RRM_SENSE_W-1:0] own_senses_reg     [0:DIE_COUNT-1];
  reg  [      RRM_SENSE_W-1:0] sense_reg          [0:DIE_COUNT-1];
  reg  [     RRM_CW_IDX_W-1:0] codeword_reg       [0:DIE_COUNT-1];
  reg  [        RRM_SEQ_W-1:0] seq_reg            [0:DIE_COUNT-1];
  reg  [        RRM_CTX_W-1:0] record_ctx_reg     [0:DIE_COUNT-1];
  reg  [        RRM_GEN_W-1:0] record_gen_reg     [0:DIE_COUNT-1];
  reg  [    RRM_OP_TYPE_W-1:0] record_type_reg    [0:DIE_COUNT-1];
  reg  [       RRM_LEVELS-1:0] set_mask_reg       [0:DIE_COUNT-1];
  reg  [       RRM_USEC_W-1:0] stamp_reg          [0:DIE_COUNT-1];
  reg  [`RRM_HOST_BURST_W-1:0] burst_reg          [0:DIE_COUNT-1];

  wire [        DIE_COUNT-1:0] idle;

  assign idle = ~own_reg & ~pipe_reg & ~wait_reg;

  assign own_state = own_reg;
  assign pipe_state = pipe_reg;
  assign wait_state = wait_reg;
  assign out_of_service = out_of_service_reg;
  assign taint_state = taint_reg;
  assign fresh_state = fresh_reg;
  assign phase_state = phase_reg;

  genvar die;
  generate
    for (die = 0; die < DIE_COUNT; die = die + 1) begin : g_burst_full
      assign burst_full[die] = (burst_reg[die] >= cfg_host_burst);
      assign restore_request[die] = |restore_req_reg[die];
      assign restore_planes[die*RRM_PLANES+:RRM_PLANES] = restore_req_reg[die];
    end
  endgenerate

  // PADDED READS
  // Every read at a die index goes through a copy padded with zero rows to
  // the whole index range, so that no index passes the end when the die
  // count is not a power of two.
  localparam integer DIE_SPAN = 1 << DIE_IDX_W;

  wire [       DIE_SPAN-1:0] own_padded;
  wire [       DIE_SPAN-1:0] own_restore_padded;
  wire [       DIE_SPAN-1:0] group_padded;
  wire [       DIE_SPAN-1:0] final_padded;
  wire [       DIE_SPAN-1:0] record_all_padded;
  wire [    RRM_PLANE_W-1:0] record_plane_padded   [0:DIE_SPAN-1];
  wire [       DIE_SPAN-1:0] record_valid_padded;
  wire [       DIE_SPAN-1:0] out_of_service_padded;
  wire [       DIE_SPAN-1:0] taint_padded;
  wire [       DIE_SPAN-1:0] phase_padded;
  wire [       DIE_SPAN-1:0] own_issued_padded;
  wire [       DIE_SPAN-1:0] own_data_out_padded;
  wire [       DIE_SPAN-1:0] own_soft_padded;
  wire [       DIE_SPAN-1:0] timer_run_padded;
  wire [       DIE_SPAN-1:0] wait_padded;
  wire [    RRM_SENSE_W-1:0] sense_padded          [0:DIE_SPAN-1];
  wire [   RRM_CW_IDX_W-1:0] codeword_padded       [0:DIE_SPAN-1];
  wire [      RRM_SEQ_W-1:0] seq_padded            [0:DIE_SPAN-1];
  wire [RRM_USEC_PORT_W-1:0] own_deadline_padded   [0:DIE_SPAN-1];
  wire [      RRM_CTX_W-1:0] own_ctx_padded        [0:DIE_SPAN-1];
  wire [      RRM_GEN_W-1:0] own_gen_padded        [0:DIE_SPAN-1];
  wire [     RRM_STEP_W-1:0] own_step_padded       [0:DIE_SPAN-1];
  wire [   RRM_CW_COUNT-1:0] own_mask_padded       [0:DIE_SPAN-1];
  wire [    RRM_SENSE_W-1:0] own_senses_padded     [0:DIE_SPAN-1];
  wire [      RRM_CTX_W-1:0] record_ctx_padded     [0:DIE_SPAN-1];
  wire [      RRM_GEN_W-1:0] record_gen_padded     [0:DIE_SPAN-1];
  wire [  RRM_OP_TYPE_W-1:0] record_type_padded    [0:DIE_SPAN-1];
  wire [     RRM_LEVELS-1:0] set_mask_padded       [0:DIE_SPAN-1];
  wire [     RRM_USEC_W-1:0] stamp_padded          [0:DIE_SPAN-1];

  generate
    for (die = 0; die < DIE_SPAN; die = die + 1) begin : g_padded
      if (die < DIE_COUNT) begin : g_entry
        assign own_padded[die] = own_reg[die];
        assign own_restore_padded[die] = own_restore_reg[die];
        assign group_padded[die] = group_own[die];
        assign final_padded[die] = group_final[die];
        assign record_all_padded[die] = record_all_reg[die];
        assign record_plane_padded[die] = record_plane_reg[die];
        assign record_valid_padded[die] = record_valid_reg[die];
        assign out_of_service_padded[die] = out_of_service_reg[die];
        assign taint_padded[die] = taint_reg[die];
        assign phase_padded[die] = phase_reg[die];
        assign own_issued_padded[die] = own_issued_reg[die];
        assign own_data_out_padded[die] = own_data_out_reg[die];
        assign own_soft_padded[die] = own_soft_reg[die];
        assign timer_run_padded[die] = timer_run_reg[die];
        assign wait_padded[die] = wait_reg[die];
        assign sense_padded[die] = sense_reg[die];
        assign codeword_padded[die] = codeword_reg[die];
        assign seq_padded[die] = seq_reg[die];
        assign own_deadline_padded[die] = own_deadline_reg[die];
        assign own_ctx_padded[die] = own_ctx_reg[die];
        assign own_gen_padded[die] = own_gen_reg[die];
        assign own_step_padded[die] = own_step_reg[die];
        assign own_mask_padded[die] = own_mask_reg[die];
        assign own_senses_padded[die] = own_senses_reg[die];
        assign record_ctx_padded[die] = record_ctx_reg[die];
        assign record_gen_padded[die] = record_gen_reg[die];
        assign record_type_padded[die] = record_type_reg[die];
        assign set_mask_padded[die] = set_mask_reg[die];
        assign stamp_padded[die] = stamp_reg[die];
      end else begin : g_zero
        assign own_padded[die] = 1'b0;
        assign own_restore_padded[die] = 1'b0;
        assign group_padded[die] = 1'b0;
        assign final_padded[die] = 1'b0;
        assign record_all_padded[die] = 1'b0;
        assign record_plane_padded[die] = {RRM_PLANE_W{1'b0}};
        assign record_valid_padded[die] = 1'b0;
        assign out_of_service_padded[die] = 1'b0;
        assign taint_padded[die] = 1'b0;
        assign phase_padded[die] = 1'b0;
        assign own_issued_padded[die] = 1'b0;
        assign own_data_out_padded[die] = 1'b0;
        assign own_soft_padded[die] = 1'b0;
        assign timer_run_padded[die] = 1'b0;
        assign wait_padded[die] = 1'b0;
        assign sense_padded[die] = {RRM_SENSE_W{1'b0}};
        assign codeword_padded[die] = {RRM_CW_IDX_W{1'b0}};
        assign seq_padded[die] = {RRM_SEQ_W{1'b0}};
        assign own_deadline_padded[die] = {RRM_USEC_PORT_W{1'b0}};
        assign own_ctx_padded[die] = {RRM_CTX_W{1'b0}};
        assign own_gen_padded[die] = {RRM_GEN_W{1'b0}};
        assign own_step_padded[die] = {RRM_STEP_W{1'b0}};
        assign own_mask_padded[die] = {RRM_CW_COUNT{1'b0}};
        assign own_senses_padded[die] = {RRM_SENSE_W{1'b0}};
        assign record_ctx_padded[die] = {RRM_CTX_W{1'b0}};
        assign record_gen_padded[die] = {RRM_GEN_W{1'b0}};
        assign record_type_padded[die] = {RRM_OP_TYPE_W{1'b0}};
        assign set_mask_padded[die] = {RRM_LEVELS{1'b0}};
        assign stamp_padded[die] = {RRM_USEC_W{1'b0}};
      end
    end
  endgenerate

  // RECORD READS
  generate
    for (die = 0; die < DIE_COUNT; die = die + 1) begin : g_own_ctx
      assign own_ctx[die*RRM_CTX_W+:RRM_CTX_W] = own_ctx_reg[die];
    end
  endgenerate

  assign issue_die_sense = sense_padded[issue_die];
  assign issue_die_codeword = codeword_padded[issue_die];
  assign issue_die_seq = seq_padded[issue_die];
  assign issue_die_deadline = own_deadline_padded[issue_die];
  assign issue_die_data_out = own_data_out_padded[issue_die];
  assign issue_die_issued = own_issued_padded[issue_die];

  assign look_own = own_padded[look_die];
  assign look_own_restore = own_restore_padded[look_die];
  assign look_own_group = group_padded[look_die];
  assign look_own_ctx = own_ctx_padded[look_die];

  // STATUS INTAKE

  reg                       status_valid_reg;
  reg  [ STATUS_KEPT_W-1:0] status_data_reg;
  wire [     DIE_IDX_W-1:0] status_die;
  wire                      status_die_ok;
  reg                       status_crc_ok_reg;
  wire                      status_crc_ok;
  wire                      status_match;
  wire                      status_live;
  wire                      status_ok;
  wire [ RRM_OP_TYPE_W-1:0] status_type;
  wire                      status_restore;
  wire                      status_group;
  wire                      status_tainted;
  wire                      status_release;
  wire                      status_advance;
  wire [RRM_STEP_RES_W-1:0] status_result;
  wire [    RRM_CW_COUNT:0] status_first_cw;
  wire [    RRM_CW_COUNT:0] status_next_cw;
  wire                      status_more_senses;
  wire                      status_ev_valid;
  wire                      status_checked;
  wire                      status_set_type;
  wire [     DIE_COUNT-1:0] status_record_hit;

  assign s_opst_tready = rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      status_valid_reg <= 1'b0;
    end else begin
      status_valid_reg <= s_opst_tvalid;
    end
  end

  // The check byte is tested as the beat arrives, so the match logic starts
  // from a register.
  always @(posedge clk) begin
    if (s_opst_tvalid) begin
      status_data_reg <= s_opst_tdata[STATUS_KEPT_W-1:0];
      status_crc_ok_reg <= (status_crc(
          s_opst_tdata[CHECKED_W-1:0]
      ) == s_opst_tdata[RRM_OPST_CHECK_LSB+:BYTE_W]);
    end
  end

  assign status_die = status_data_reg[RRM_OPST_DIE_LSB+:DIE_IDX_W];
  assign status_die_ok = ({1'b0, status_data_reg[RRM_OPST_DIE_LSB+:RRM_DIE_W]} < DIE_LIMIT);
  assign status_type = status_data_reg[RRM_OPST_TYPE_LSB+:RRM_OP_TYPE_W];
  assign status_crc_ok = status_crc_ok_reg;
  assign status_match = status_valid_reg && status_crc_ok && status_die_ok &&
      record_valid_padded[status_die] &&
      (record_ctx_padded[status_die] == status_data_reg[RRM_OPST_CTX_LSB+:RRM_CTX_W]) &&
      (record_gen_padded[status_die] == status_data_reg[RRM_OPST_GEN_LSB+:RRM_GEN_W]) &&
      (seq_padded[status_die] == status_data_reg[RRM_OPST_SEQ_LSB+:RRM_SEQ_W]) &&
      (record_type_padded[status_die] == status_type);
  assign status_live = status_match && !out_of_service_padded[status_die];
  assign status_ok = (status_data_reg[RRM_OPST_RESULT_LSB+:RRM_OPST_RESULT_W] == RRM_OPST_OK);
  assign status_restore = own_restore_padded[status_die];
  assign status_tainted = taint_padded[status_die];
  assign status_set_mask = set_mask_padded[status_die];
  assign status_plane = record_plane_padded[status_die];
  assign status_all_planes = record_all_padded[status_die];
  assign status_group = group_padded[status_die];

  // Next position of a soft step
  assign status_first_cw = next_codeword(own_mask_padded[status_die], {(RRM_CW_IDX_W + 1) {1'b0}});
  assign status_next_cw = next_codeword(
      own_mask_padded[status_die], {1'b0, codeword_padded[status_die]} + 1'b1
  );
  assign status_more_senses = ({1'b0, sense_padded[status_die]} + 1'b1) <
      {1'b0, own_senses_padded[status_die]};

  // Step ends here unless another op of the step follows
  reg status_continue;
  reg status_phase_value;
  reg [RRM_SENSE_W-1:0] status_sense_value;
  reg [RRM_CW_IDX_W-1:0] status_codeword_value;
  always @(*) begin
    status_continue       = 1'b0;
    status_phase_value    = phase_padded[status_die];
    status_sense_value    = sense_padded[status_die];
    status_codeword_value = codeword_padded[status_die];
    case (status_type)
      RRM_OP_SET_OFFSETS: begin
        status_continue = 1'b1;
      end
      RRM_OP_READ: begin
        status_continue    = 1'b1;
        status_phase_value = PHASE_DATA_OUT;
      end
      RRM_OP_SENSE: begin
        if (status_first_cw[RRM_CW_COUNT]) begin
          status_continue       = 1'b1;
          status_phase_value    = PHASE_DATA_OUT;
          status_codeword_value = status_first_cw[RRM_CW_IDX_W-1:0];
        end else if (status_more_senses) begin
          status_continue    = 1'b1;
          status_sense_value = sense_padded[status_die] + 1'b1;
        end
      end
      RRM_OP_DATA_OUT: begin
        if (own_soft_padded[status_die] && status_next_cw[RRM_CW_COUNT]) begin
          status_continue       = 1'b1;
          status_codeword_value = status_next_cw[RRM_CW_IDX_W-1:0];
        end else if (own_soft_padded[status_die] && status_more_senses) begin
          status_continue    = 1'b1;
          status_phase_value = PHASE_ACCESS;
          status_sense_value = sense_padded[status_die] + 1'b1;
        end
      end
      default: begin
        status_continue = 1'b0;
      end
    endcase
  end

  // A group's step goes on until the status of its last DATA_OUT. An op
  // error or a taint ends it through the issue stage, one member at a time,
  // which releases the die.
  assign status_advance = status_live && status_ok && !status_tainted && !status_restore &&
      (status_group ? !((status_type == RRM_OP_DATA_OUT) && final_padded[status_die]) :
      status_continue);
  assign status_release = status_live && !status_advance &&
      !(status_group && (!status_ok || status_tainted));
  assign status_done_valid = status_live && status_group && status_ok && !status_tainted &&
      (status_type == RRM_OP_DATA_OUT);
  assign status_end_valid = status_live && status_group && (!status_ok || status_tainted);
  assign status_group_die = status_die;
  assign status_end_result = !status_ok ? RRM_STEP_OP_ERROR : RRM_STEP_TAINTED;

  // Tracker updates
  // Each die compares the status with its own op record, so the level bits of the
  // tracker do not wait for the record of the status die to be selected.
  assign status_checked = status_valid_reg && status_crc_ok && status_die_ok;
  assign status_set_type = (status_type == RRM_OP_SET_OFFSETS) || (status_type == RRM_OP_RESTORE);

  generate
    for (die = 0; die < DIE_COUNT; die = die + 1) begin : g_status_hit
      assign status_record_hit[die] = status_checked && (status_die == die) &&
          record_valid_reg[die] && !out_of_service_reg[die] &&
          (record_ctx_reg[die] == status_data_reg[RRM_OPST_CTX_LSB+:RRM_CTX_W]) &&
          (record_gen_reg[die] == status_data_reg[RRM_OPST_GEN_LSB+:RRM_GEN_W]) &&
          (seq_reg[die] == status_data_reg[RRM_OPST_SEQ_LSB+:RRM_SEQ_W]) &&
          (record_type_reg[die] == status_type);
      assign track_ok_hit[die] = status_record_hit[die] && status_ok && !taint_reg[die] &&
          status_set_type;
      assign track_error_hit[die] = status_record_hit[die] && !status_ok;
    end
  endgenerate

  assign status_result = !status_ok ? RRM_STEP_OP_ERROR :
      status_tainted ? RRM_STEP_TAINTED : RRM_STEP_DONE;
  assign status_ev_valid = status_group ? status_done_valid : (status_release && !status_restore);

  // OP TIMERS

  reg  [ DIE_IDX_W-1:0] sweep_reg;
  wire [RRM_USEC_W-1:0] sweep_age;
  wire                  sweep_expired;
  wire                  sweep_ev_valid;
  wire                  sweep_ev_grant;
  wire                  sweep_hold;

  assign sweep_die = sweep_reg;
  assign sweep_age = usec_now - stamp_padded[sweep_reg];
  assign sweep_expired = wait_padded[sweep_reg] && timer_run_padded[sweep_reg] &&
      (sweep_age > {{(RRM_USEC_W - 16) {1'b0}}, cfg_op_timeout});

  // A status for the swept die in the same cycle wins, and the sweep comes back to it.
  assign sweep_ev_valid = sweep_expired && !own_restore_padded[sweep_reg] &&
      !group_padded[sweep_reg] &&
      !(status_valid_reg && (status_die == sweep_reg));
  assign sweep_ev_grant = ev_room && !status_ev_valid;
  assign sweep_hold = sweep_expired &&
      ((status_valid_reg && (status_die == sweep_reg)) || (sweep_ev_valid && !sweep_ev_grant));
  assign sweep_fire = sweep_expired && !sweep_hold;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_reg <= {DIE_IDX_W{1'b0}};
    end else if (!sweep_hold) begin
      sweep_reg <= (sweep_reg == LAST_DIE) ? {DIE_IDX_W{1'b0}} : sweep_reg + 1'b1;
    end
  end

  // DIE EVENTS
  // A status event always has room, and a timeout waits for it.
  wire [DIE_IDX_W-1:0] event_die;

  assign die_ev_valid = status_ev_valid || (sweep_ev_valid && sweep_ev_grant);
  assign event_die = status_ev_valid ? status_die : sweep_reg;
  assign die_ev_ctx = group_padded[event_die] ? record_ctx_padded[event_die] :
      own_ctx_padded[event_die];
  assign die_ev_gen = own_gen_padded[event_die];
  assign die_ev_step = own_step_padded[event_die];
  assign die_ev_deadline = own_deadline_padded[event_die];
  assign die_ev_data_out = own_data_out_padded[event_die];
  assign die_ev_issued = own_issued_padded[event_die];
  assign die_ev_result = status_ev_valid ? status_result : RRM_STEP_OP_TIMEOUT;

  // DIE COMMANDS

  wire command_hit;
  wire command_restore;
  wire command_release;

  assign command_die = die_cmd_die[DIE_IDX_W-1:0];
  assign command_hit = die_cmd_valid && ({1'b0, die_cmd_die} < DIE_LIMIT);
  assign command_invalidate = command_hit && (die_cmd_op == RRM_DIE_CMD_INVALIDATE);
  assign command_restore = command_hit && (die_cmd_op == RRM_DIE_CMD_RESTORE);
  assign command_release = command_hit && (die_cmd_op == RRM_DIE_CMD_RELEASE);

  // PER-DIE UPDATES

  wire opq_handshake;
  assign opq_handshake = opq_valid && opq_ready;

  generate
    for (die = 0; die < DIE_COUNT; die = die + 1) begin : g_die
      wire pick_hit;
      wire issue_hit;
      wire issue_op_hit;
      wire status_hit;
      wire sweep_hit;
      wire release_hit;
      wire command_release_hit;
      wire timer_start;

      assign pick_hit = pick_fire && pick_grant[die];
      assign issue_hit = issue_done && (issue_die == die);
      assign issue_op_hit = issue_op_fire && (issue_die == die);
      assign status_hit = status_match && (status_die == die);
      assign sweep_hit = sweep_fire && (sweep_reg == die);
      assign release_hit = (issue_release && (issue_die == die)) ||
          (status_release && (status_die == die)) || (sweep_hit && !group_own[die]);
      // A DIE_CMD release counts only for a die already out of service. One that
      // meets the timeout's sweep is dropped, because firmware cannot yet have
      // seen the die stop and the op may still sit in the channel.
      assign command_release_hit = command_release && (command_die == die) &&
          out_of_service_reg[die];
      // The timer also starts at the request handshake, so an op whose sent
      // pulse is lost still times out. The sent pulse restarts it.
      assign timer_start = (opq_handshake && (opq_die == die)) ||
          (op_sent_valid && (op_sent_die == die));

      // Control
      always @(posedge clk) begin
        if (!rst_n) begin
          own_reg[die]            <= 1'b0;
          own_restore_reg[die]    <= 1'b0;
          pipe_reg[die]           <= 1'b0;
          wait_reg[die]           <= 1'b0;
          timer_run_reg[die]      <= 1'b0;
          record_valid_reg[die]   <= 1'b0;
          out_of_service_reg[die] <= 1'b0;
          taint_reg[die]          <= 1'b0;
          restore_req_reg[die]    <= {RRM_PLANES{1'b0}};
          record_all_reg[die]     <= 1'b0;
          fresh_reg[die]          <= 1'b0;
          own_issued_reg[die]     <= 1'b0;
          own_data_out_reg[die]   <= 1'b0;
          phase_reg[die]          <= PHASE_ACCESS;
          sense_reg[die]          <= {RRM_SENSE_W{1'b0}};
          codeword_reg[die]       <= {RRM_CW_IDX_W{1'b0}};
          seq_reg[die]            <= {RRM_SEQ_W{1'b0}};
          burst_reg[die]          <= {`RRM_HOST_BURST_W{1'b0}};
        end else begin
          // Ownership
          if (pick_hit && (pick_new_select[die] || pick_take_select[die])) begin
            own_reg[die]          <= 1'b1;
            own_issued_reg[die]   <= 1'b0;
            own_data_out_reg[die] <= 1'b0;
            phase_reg[die]        <= PHASE_ACCESS;
            sense_reg[die]        <= {RRM_SENSE_W{1'b0}};
          end
          if (issue_op_hit && issue_is_job) begin
            own_issued_reg[die] <= 1'b1;
          end
          if (issue_op_hit && issue_is_job && (issue_type == RRM_OP_DATA_OUT)) begin
            own_data_out_reg[die] <= 1'b1;
          end
          if (pick_hit && pick_restore_select[die]) begin
            own_reg[die]         <= 1'b1;
            own_restore_reg[die] <= 1'b1;
          end
          if (release_hit) begin
            own_reg[die]         <= 1'b0;
            own_restore_reg[die] <= 1'b0;
          end

          // Pipeline and outstanding op
          if (pick_hit) begin
            pipe_reg[die] <= 1'b1;
          end
          if (issue_hit) begin
            pipe_reg[die] <= 1'b0;
          end
          if (issue_op_hit) begin
            wait_reg[die]         <= 1'b1;
            record_valid_reg[die] <= 1'b1;
            seq_reg[die]          <= issue_seq;
          end
          if (timer_start && wait_reg[die]) begin
            timer_run_reg[die] <= 1'b1;
          end
          if (status_hit || sweep_hit || issue_op_hit) begin
            timer_run_reg[die] <= 1'b0;
          end
          if (status_hit || sweep_hit) begin
            wait_reg[die] <= 1'b0;
          end
          if (status_hit || command_release_hit) begin
            record_valid_reg[die] <= 1'b0;
          end

          // Service
          if (sweep_hit) begin
            out_of_service_reg[die] <= 1'b1;
          end
          if ((status_hit && out_of_service_reg[die]) || command_release_hit) begin
            out_of_service_reg[die] <= 1'b0;
          end

          // Taint from a die-invalidate while a job or restore holds the die.
          // An owner released in the same cycle has already ended its step,
          // so the taint must not carry over to the die's next job.
          if (release_hit) begin
            taint_reg[die] <= 1'b0;
          end
          if (command_invalidate && (command_die == die) && own_reg[die] && !release_hit) begin
            taint_reg[die] <= 1'b1;
          end

          // Only a first step that finds its die idle gets priority at the picker,
          // so first steps waiting behind busy dies do not delay a new one.
          if (pick_hit) begin
            fresh_reg[die] <= 1'b0;
          end
          if (enq_first && (enq_die == die) && idle[die]) begin
            fresh_reg[die] <= 1'b1;
          end

          // Restore request
          // Per plane, every plane with a level not known to be zero is
          // restored, and none when all are known zero. A die-wide RESTORE
          // is one op. Each RESTORE clears its plane as it issues.
          if (issue_op_hit && issue_restore) begin
            restore_req_reg[die] <= issue_all_planes ? {RRM_PLANES{1'b0}} :
                (restore_req_reg[die] & ~({{(RRM_PLANES - 1) {1'b0}}, 1'b1} << issue_plane));
          end
          if (command_restore && (command_die == die)) begin
            restore_req_reg[die] <= restore_req_reg[die] | (cfg_plane_independent ?
                ~plane_zero[die*RRM_PLANES+:RRM_PLANES] : {{(RRM_PLANES - 1) {1'b0}}, 1'b1});
          end
          if (issue_op_hit) begin
            record_all_reg[die] <= issue_all_planes;
          end

          // Step position
          if (status_hit && status_advance) begin
            phase_reg[die]    <= status_phase_value;
            sense_reg[die]    <= status_sense_value;
            codeword_reg[die] <= status_codeword_value;
          end

          // Host burst
          if (pick_hit && (pick_new_select[die] || pick_take_select[die] ||
                           pick_drain_select[die])) begin
            if (pick_bg_select[die] || !bg_valid[die]) begin
              burst_reg[die] <= {`RRM_HOST_BURST_W{1'b0}};
            end else if (burst_reg[die] != {`RRM_HOST_BURST_W{1'b1}}) begin
              burst_reg[die] <= burst_reg[die] + 1'b1;
            end
          end
        end
      end

      // Job and op record
      always @(posedge clk) begin
        if (pick_hit && pick_new_select[die]) begin
          own_ctx_reg[die] <= die_head[die*RRM_CTX_W+:RRM_CTX_W];
        end
        if (issue_op_hit) begin
          own_gen_reg[die]      <= issue_gen;
          own_step_reg[die]     <= issue_step;
          own_soft_reg[die]     <= issue_soft;
          own_mask_reg[die]     <= issue_mask;
          own_senses_reg[die]   <= issue_senses;
          record_ctx_reg[die]   <= issue_restore ? RRM_CTX_NONE : issue_ctx;
          record_gen_reg[die]   <= issue_restore ? {RRM_GEN_W{1'b0}} : issue_gen;
          record_type_reg[die]  <= issue_type;
          set_mask_reg[die]     <= issue_set_mask;
          record_plane_reg[die] <= issue_plane;
        end
        if (issue_op_hit && (issue_type == RRM_OP_DATA_OUT)) begin
          own_deadline_reg[die] <= issue_deadline;
        end
        if (timer_start) begin
          stamp_reg[die] <= usec_now;
        end
      end
    end
  endgenerate

  // EVENT COUNTS

  reg stale_reg;
  reg corrupt_reg;
  reg timeout_reg;
  reg error_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stale_reg   <= 1'b0;
      corrupt_reg <= 1'b0;
      timeout_reg <= 1'b0;
      error_reg   <= 1'b0;
    end else begin
      stale_reg   <= status_valid_reg && status_crc_ok && !status_match;
      corrupt_reg <= status_valid_reg && !status_crc_ok;
      timeout_reg <= sweep_fire;
      error_reg   <= status_live && !status_ok;
    end
  end

  assign cnt_stale_status   = stale_reg;
  assign cnt_corrupt_status = corrupt_reg;
  assign cnt_op_timeout     = timeout_reg;
  assign cnt_op_error       = error_reg;

endmodule
