// Formal harness for rrm_die_sched: tracked levels, one op per die, and die ownership.
`include "rrm_widths.vh"

module sched_formal #(
    parameter integer DIE_COUNT = 2,
    parameter integer CTX_COUNT = 2,
    parameter integer CHECKS = 7,
    parameter integer RELEASES = 1
) (
    input wire                         clk,
    input wire                         reset_pulse,
    input wire [                  3:0] track_level_pick,
    input wire [       `RRM_DIE_W-1:0] track_die_pick,
    input wire                         desc_wr_valid,
    input wire [       `RRM_CTX_W-1:0] desc_wr_ctx,
    input wire [       `RRM_DSC_W-1:0] desc_wr_data,
    input wire                         result_hit,
    input wire [      `RRM_CONF_W-1:0] result_conf,
    input wire [    `RRM_BLKGEN_W-1:0] result_blkgen,
    input wire [   `RRM_OFFSETS_W-1:0] first_offsets,
    input wire                         step_valid,
    input wire [       `RRM_CTX_W-1:0] step_ctx,
    input wire [      `RRM_STEP_W-1:0] step_num,
    input wire                         step_host,
    input wire [   `RRM_OFFSETS_W-1:0] step_offsets,
    input wire [    `RRM_CW_COUNT-1:0] step_mask,
    input wire [    `RRM_CW_COUNT-1:0] step_syn_mask,
    input wire                         step_soft,
    input wire [     `RRM_SENSE_W-1:0] step_senses,
    input wire [     `RRM_SLOTS_W-1:0] step_slots,
    input wire [ `RRM_SLOT_GENS_W-1:0] step_slot_gens,
    input wire                         sev_ready,
    input wire                         rm_valid,
    input wire [       `RRM_CTX_W-1:0] rm_ctx,
    input wire                         opq_ready,
    input wire                         op_sent_valid,
    input wire [       `RRM_DIE_W-1:0] op_sent_die,
    input wire [     `RRM_DRAIN_W-1:0] cmd_drain,
    input wire                         s_opst_tvalid,
    input wire [       `RRM_DIE_W-1:0] s_opst_die,
    input wire [                  1:0] s_opst_result,
    input wire                         s_opst_check_ok,
    input wire [                  7:0] s_opst_check_bad,
    input wire                         die_cmd_valid,
    input wire [       `RRM_DIE_W-1:0] die_cmd_die,
    input wire [   `RRM_DIE_CMD_W-1:0] die_cmd_op,
    input wire                         tbl_wr_valid,
    input wire                         tbl_wr_bank,
    input wire [  `RRM_APB_ADDR_W-1:0] tbl_wr_addr,
    input wire [  `RRM_APB_DATA_W-1:0] tbl_wr_data,
    input wire [`RRM_HOST_BURST_W-1:0] cfg_host_burst,
    input wire [ `RRM_FIRST_AGE_W-1:0] cfg_first_age,
    input wire [`RRM_OP_TIMEOUT_W-1:0] cfg_op_timeout,
    input wire [ `RRM_USEC_PORT_W-1:0] cfg_dec_deadline,
    input wire                         cfg_auto_restore,
    input wire                         active_bank,
    input wire                         usec_tick
);

  `include "rrm_defs.vh"

  localparam integer CTX_TOTAL = CTX_COUNT;

  // RESET AT START, THEN AT WILL
  reg  started_reg = 1'b0;
  wire rst_n = started_reg && !reset_pulse;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire live = rst_n && started_reg;

  // TIME BASE
  reg [RRM_USEC_W-1:0] usec_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      usec_now <= {RRM_USEC_W{1'b0}};
    end else if (usec_tick) begin
      usec_now <= usec_now + 1'b1;
    end
  end

  // TRACKED DIE AND LEVEL
  reg [RRM_DIE_W-1:0] track_die_reg;
  reg [          3:0] track_level_reg;

  always @(posedge clk) begin
    track_die_reg   <= started_reg ? track_die_reg : track_die_pick;
    track_level_reg <= started_reg ? track_level_reg : track_level_pick;
  end

  always @* begin
    assume (track_die_reg < DIE_COUNT);
    assume (track_level_reg < RRM_LEVELS);
  end

  // STATUS WORD
  // The check byte is right when s_opst_check_ok is set and any other value otherwise.
  function [7:0] crc8;
    input [31:0] word;
    integer step;
    reg [7:0] crc;
    begin
      crc = 8'd0;
      for (step = 0; step < 32; step = step + 1) begin
        crc = {crc[6:0], 1'b0} ^ ((crc[7] ^ word[(step/8)*8+7-(step%8)]) ? 8'h07 : 8'h00);
      end
      crc8 = crc;
    end
  endfunction

  // CHANNEL OP RECORDS
  // Each die's last op handed over, which the channel returns in its status.
  reg  [    DIE_COUNT-1:0] sent_reg;
  reg  [    RRM_CTX_W-1:0] rec_ctx_reg [0:DIE_COUNT-1];
  reg  [    RRM_GEN_W-1:0] rec_gen_reg [0:DIE_COUNT-1];
  reg  [    RRM_SEQ_W-1:0] rec_seq_reg [0:DIE_COUNT-1];
  reg  [RRM_OP_TYPE_W-1:0] rec_type_reg[0:DIE_COUNT-1];

  wire [             31:0] s_opst_word;

  assign s_opst_word[RRM_OPST_CTX_LSB+:RRM_CTX_W] = rec_ctx_reg[s_opst_die];
  assign s_opst_word[RRM_OPST_GEN_LSB+:RRM_GEN_W] = rec_gen_reg[s_opst_die];
  assign s_opst_word[RRM_OPST_SEQ_LSB+:RRM_SEQ_W] = rec_seq_reg[s_opst_die];
  assign s_opst_word[RRM_OPST_TYPE_LSB+:RRM_OP_TYPE_W] = rec_type_reg[s_opst_die];
  assign s_opst_word[RRM_OPST_DIE_LSB+:RRM_DIE_W] = s_opst_die;
  assign s_opst_word[RRM_OPST_RESULT_LSB+:RRM_OPST_RESULT_W] = s_opst_result;
  assign s_opst_word[31:RRM_OPST_RESULT_LSB+RRM_OPST_RESULT_W] = 3'd0;

  wire [7:0] check_right = crc8(s_opst_word);
  wire [7:0] check_byte = s_opst_check_ok ? check_right : s_opst_check_bad;
  wire [RRM_OPST_W-1:0] s_opst_tdata = {{(RRM_OPST_W - 40) {1'b0}}, check_byte, s_opst_word};

  // JOB MODEL
  // A context is allocated by a descriptor while it has no step, and its first step
  // arrives as a lookup result two cycles later, its first read one cycle after that.
  // A job has one step in the scheduler, from its descriptor or step handshake to the
  // step's closing event.
  reg [CTX_TOTAL-1:0] busy_reg;
  reg [CTX_TOTAL-1:0] alive_reg;
  reg [RRM_GEN_W-1:0] gen_reg[0:CTX_TOTAL-1];
  reg [RRM_DIE_W-1:0] die_reg[0:CTX_TOTAL-1];
  reg [RRM_PT_W-1:0] pt_reg[0:CTX_TOTAL-1];
  reg [CTX_TOTAL-1:0] bank_reg;
  reg [CTX_TOTAL-1:0] removed_reg;
  reg [1:0] result_pipe_reg;
  reg [RRM_CTX_W-1:0] result_ctx_pipe_reg[0:1];
  reg first_valid_reg;
  reg [RRM_CTX_W-1:0] first_ctx_reg;
  reg [1:0] first_pipe_reg;
  reg [RRM_CTX_W-1:0] first_ctx_pipe_reg[0:1];
  reg [2:0] room_pipe_reg;

  wire [RRM_CTX_W-1:0] result_ctx = result_ctx_pipe_reg[1];
  wire result_valid = result_pipe_reg[1];
  wire [RRM_CTX_W-1:0] first_ctx = first_ctx_reg;
  wire first_valid = first_valid_reg;
  wire first_room;
  wire step_ready;
  wire rm_ready;
  wire sev_valid;
  wire [RRM_CTX_W-1:0] sev_ctx;
  wire [RRM_GEN_W-1:0] sev_gen;
  wire [RRM_STEP_RES_W-1:0] sev_result;

  wire [RRM_DIE_W-1:0] desc_die = desc_wr_data[RRM_DSC_DIE_LSB+:RRM_DIE_W];
  wire [RRM_PT_W-1:0] desc_pt = desc_wr_data[RRM_DSC_PT_LSB+:RRM_PT_W];
  wire sev_take = sev_valid && sev_ready;
  wire sev_ends = sev_take && (sev_result != RRM_STEP_NOT_QUEUED);
  wire step_take = step_valid && step_ready;
  wire                  result_pending = (result_pipe_reg[0] && result_ctx_pipe_reg[0] == desc_wr_ctx) ||
                                         (result_pipe_reg[1] && result_ctx_pipe_reg[1] == desc_wr_ctx);

  integer index;
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg        <= {CTX_TOTAL{1'b0}};
      alive_reg       <= {CTX_TOTAL{1'b0}};
      removed_reg     <= {CTX_TOTAL{1'b0}};
      result_pipe_reg <= 2'b00;
      first_valid_reg <= 1'b0;
      first_pipe_reg  <= 2'b00;
      room_pipe_reg   <= 3'b000;
    end else begin
      result_pipe_reg        <= {result_pipe_reg[0], desc_wr_valid};
      result_ctx_pipe_reg[0] <= desc_wr_ctx;
      result_ctx_pipe_reg[1] <= result_ctx_pipe_reg[0];
      first_valid_reg        <= result_valid;
      first_ctx_reg          <= result_ctx;
      first_pipe_reg         <= {first_pipe_reg[0], first_valid};
      first_ctx_pipe_reg[0]  <= first_ctx;
      first_ctx_pipe_reg[1]  <= first_ctx_pipe_reg[0];
      room_pipe_reg          <= {room_pipe_reg[1:0], first_room};
      for (index = 0; index < CTX_TOTAL; index = index + 1) begin
        if (sev_ends && sev_ctx == index && sev_gen == gen_reg[index]) begin
          busy_reg[index] <= 1'b0;
        end
        if ((desc_wr_valid && desc_wr_ctx == index) || (step_take && step_ctx == index)) begin
          busy_reg[index] <= 1'b1;
        end
        if (rm_valid && rm_ready && rm_ctx == index) begin
          removed_reg[index] <= 1'b1;
        end
        if (desc_wr_valid && desc_wr_ctx == index) begin
          removed_reg[index] <= 1'b0;
          alive_reg[index] <= 1'b1;
          gen_reg[index]   <= gen_reg[index] + 1'b1;
          die_reg[index]   <= desc_die;
          pt_reg[index]    <= desc_pt;
          bank_reg[index]  <= desc_wr_data[RRM_DSC_BANK_BIT];
        end
      end
    end
  end

  // Steps and removals hold their words until taken.
  reg                 step_held_reg;
  reg [RRM_CTX_W-1:0] step_ctx_last_reg;
  reg                 rm_held_reg;
  reg [RRM_CTX_W-1:0] rm_ctx_last_reg;

  always @(posedge clk) begin
    step_held_reg     <= live && step_valid && !step_ready;
    step_ctx_last_reg <= step_ctx;
    rm_held_reg       <= live && rm_valid && !rm_ready;
    rm_ctx_last_reg   <= rm_ctx;
  end

  // OP MODEL OF THE TRACKED DIE
  wire                     opq_valid;
  wire [    RRM_CTX_W-1:0] opq_ctx;
  wire [    RRM_GEN_W-1:0] opq_gen;
  wire [    RRM_SEQ_W-1:0] opq_seq;
  wire [RRM_OP_TYPE_W-1:0] opq_type;
  wire [    RRM_DIE_W-1:0] opq_die;
  wire [     RRM_PT_W-1:0] opq_pt;
  wire                     opq_bank;
  wire [RRM_OFFSETS_W-1:0] opq_offsets;
  wire                     opq_take = opq_valid && opq_ready;
  reg                      opq_held_reg;
  reg  [    DIE_COUNT-1:0] at_builder_reg;

  always @(posedge clk) begin
    opq_held_reg <= live && opq_valid && !opq_ready;
  end

  wire opq_first = opq_valid && !opq_held_reg;
  wire opq_on_die = opq_die == track_die_reg;

  // Level map entry of the tracked level in both banks.
  reg [RRM_PT_W-1:0] map_reg[0:1];
  wire [15:0] map_addr = RRM_TBL_LEVEL_MAP + {10'd0, track_level_reg, 2'b00};

  always @(posedge clk) begin
    if (!rst_n) begin
      map_reg[0] <= {RRM_PT_W{1'b0}};
      map_reg[1] <= {RRM_PT_W{1'b0}};
    end else if (tbl_wr_valid && tbl_wr_addr == map_addr) begin
      map_reg[tbl_wr_bank] <= tbl_wr_data[RRM_LMAP_PT_LSB+:RRM_PT_W];
    end
  end

  wire [RRM_OFS_W-1:0] opq_level_value = opq_offsets >> (track_level_reg * RRM_OFS_W);
  wire opq_uses_level = (map_reg[opq_bank] == opq_pt);
  wire opq_sets = (opq_type == RRM_OP_SET_OFFSETS) || (opq_type == RRM_OP_RESTORE);
  wire opq_access = (opq_type == RRM_OP_READ) || (opq_type == RRM_OP_SENSE);

  // Outstanding op of the tracked die, as sent.
  reg out_valid_reg;
  reg out_released_reg;
  reg [RRM_CTX_W-1:0] out_ctx_reg;
  reg [RRM_GEN_W-1:0] out_gen_reg;
  reg [RRM_SEQ_W-1:0] out_seq_reg;
  reg [RRM_OP_TYPE_W-1:0] out_type_reg;
  reg out_sets_level_reg;
  reg [RRM_OFS_W-1:0] out_value_reg;

  reg [RRM_USEC_W-1:0] out_stamp_reg;

  // Level state of the tracked die and level as the die holds it.
  reg known_reg;
  reg [RRM_OFS_W-1:0] value_reg;

  // Job that holds the die between a SET_OFFSETS, READ or SENSE and its next op. A
  // die-invalidate or a removal ends the step after its present op. A job may own the
  // die before its first op goes out, so the taint stays until the TAINTED event or
  // a RESTORE, which no job owns.
  reg held_reg;
  reg taint_reg;
  reg [RRM_CTX_W-1:0] held_ctx_reg;
  reg [RRM_GEN_W-1:0] held_gen_reg;
  reg timeout_seen_reg;
  wire cnt_op_timeout;

  wire status_matches = s_opst_tvalid && s_opst_check_ok && out_valid_reg &&
      (s_opst_word[RRM_OPST_DIE_LSB+:RRM_DIE_W] == track_die_reg) &&
      (s_opst_word[RRM_OPST_CTX_LSB+:RRM_CTX_W] == out_ctx_reg) &&
      (s_opst_word[RRM_OPST_GEN_LSB+:RRM_GEN_W] == out_gen_reg) &&
      (s_opst_word[RRM_OPST_SEQ_LSB+:RRM_SEQ_W] == out_seq_reg) &&
      (s_opst_word[RRM_OPST_TYPE_LSB+:RRM_OP_TYPE_W] == out_type_reg);
  // A removed job ends its step after its present op.
  wire out_removed = |(removed_reg & ({{(CTX_TOTAL - 1) {1'b0}}, 1'b1} << out_ctx_reg)) ||
      (rm_valid && rm_ready && rm_ctx == out_ctx_reg);
  wire status_ok = s_opst_word[RRM_OPST_RESULT_LSB+:RRM_OPST_RESULT_W] == RRM_OPST_OK;
  wire command_on_die = die_cmd_valid && (die_cmd_die == track_die_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg    <= 1'b0;
      out_released_reg <= 1'b0;
      known_reg        <= 1'b0;
      held_reg         <= 1'b0;
      taint_reg        <= 1'b0;
      timeout_seen_reg <= 1'b0;
      at_builder_reg   <= {DIE_COUNT{1'b0}};
      sent_reg         <= {DIE_COUNT{1'b0}};
    end else begin
      if (cnt_op_timeout) begin
        timeout_seen_reg <= 1'b1;
      end
      for (index = 0; index < DIE_COUNT; index = index + 1) begin
        if (op_sent_valid && op_sent_die == index) begin
          at_builder_reg[index] <= 1'b0;
          sent_reg[index]       <= 1'b1;
        end
        if (s_opst_tvalid && s_opst_die == index) begin
          sent_reg[index] <= 1'b0;
        end
        if (opq_take && opq_die == index) begin
          at_builder_reg[index] <= 1'b1;
          sent_reg[index]       <= 1'b0;
          rec_ctx_reg[index]    <= opq_ctx;
          rec_gen_reg[index]    <= opq_gen;
          rec_seq_reg[index]    <= opq_seq;
          rec_type_reg[index]   <= opq_type;
        end
      end

      // status
      if (status_matches) begin
        out_valid_reg <= 1'b0;
        if (status_ok && out_sets_level_reg) begin
          known_reg <= 1'b1;
          value_reg <= out_value_reg;
        end
        if (!status_ok) begin
          known_reg <= 1'b0;
        end
        held_reg     <= status_ok && !taint_reg && !out_removed &&
                        (out_type_reg != RRM_OP_DATA_OUT) && (out_type_reg != RRM_OP_RESTORE);
        held_ctx_reg <= out_ctx_reg;
        held_gen_reg <= out_gen_reg;
      end

      // timer restarts when the last beat goes out
      if (op_sent_valid && op_sent_die == track_die_reg) begin
        out_stamp_reg <= usec_now;
      end

      if (sev_valid && sev_result == RRM_STEP_TAINTED && sev_ctx == out_ctx_reg) begin
        taint_reg <= 1'b0;
      end

      // A removal ends the job's step after its present op.
      if ((rm_valid && rm_ready && rm_ctx == held_ctx_reg) ||
          (desc_wr_valid && desc_wr_ctx == held_ctx_reg)) begin
        held_reg <= 1'b0;
      end
      if (rm_valid && rm_ready && out_valid_reg && rm_ctx == out_ctx_reg) begin
        taint_reg <= 1'b1;
      end

      // die commands
      if (command_on_die) begin
        held_reg <= 1'b0;
        if (die_cmd_op == RRM_DIE_CMD_INVALIDATE) begin
          known_reg <= 1'b0;
          taint_reg <= 1'b1;
        end
        if (die_cmd_op == RRM_DIE_CMD_RELEASE) begin
          out_released_reg <= 1'b1;
        end
      end

      // op handed over
      if (opq_take && opq_on_die) begin
        out_valid_reg <= 1'b1;
        out_released_reg <= 1'b0;
        out_ctx_reg <= opq_ctx;
        out_gen_reg <= opq_gen;
        out_seq_reg <= opq_seq;
        out_type_reg <= opq_type;
        out_stamp_reg <= usec_now;
        out_sets_level_reg <= opq_sets && (opq_uses_level || opq_type == RRM_OP_RESTORE);
        out_value_reg <= (opq_type == RRM_OP_RESTORE) ? {RRM_OFS_W{1'b0}} : opq_level_value;
        held_reg <= 1'b0;
        taint_reg          <= (command_on_die && die_cmd_op == RRM_DIE_CMD_INVALIDATE) ||
                              (rm_valid && rm_ready && rm_ctx == opq_ctx) ||
                              (taint_reg && opq_type != RRM_OP_RESTORE);
        if (opq_sets && (opq_uses_level || opq_type == RRM_OP_RESTORE)) begin
          known_reg <= 1'b0;
        end
      end
    end
  end

  // FIRST READS
  // The tracked level of each context's first read, and whether the context's step
  // is still its first step. A policy step of the context replaces it.
  reg [CTX_TOTAL-1:0] first_open_reg;
  reg [RRM_OFS_W-1:0] first_level_reg[0:CTX_TOTAL-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      first_open_reg <= {CTX_TOTAL{1'b0}};
    end else begin
      for (index = 0; index < CTX_TOTAL; index = index + 1) begin
        if (step_take && step_ctx == index) begin
          first_open_reg[index] <= 1'b0;
        end
        if (desc_wr_valid && desc_wr_ctx == index) begin
          first_open_reg[index] <= 1'b1;
        end
      end
    end
    for (index = 0; index < CTX_TOTAL; index = index + 1) begin
      if (first_valid && first_ctx == index) begin
        first_level_reg[index] <= first_offsets >> (track_level_reg * RRM_OFS_W);
      end
    end
  end

  wire opq_first_step = (opq_ctx < CTX_TOTAL) && first_open_reg[opq_ctx] &&
      (opq_gen == gen_reg[opq_ctx]) && (opq_type != RRM_OP_RESTORE);

  // ENVIRONMENT RULES
  always @* begin
    if (live) begin
      if (desc_wr_valid) begin
        assume (desc_wr_ctx < CTX_TOTAL);
        assume (!busy_reg[desc_wr_ctx] && !result_pending);
        assume (desc_die < DIE_COUNT);
        assume (room_pipe_reg[0]);
      end
      if (step_valid) begin
        assume (step_ctx < CTX_TOTAL);
        assume (alive_reg[step_ctx] && !busy_reg[step_ctx]);
        // A step reads at least one codeword, and a soft step senses one to five times.
        assume ((step_mask | step_syn_mask) != 0);
        assume (!step_soft || (step_mask != 0 && step_senses >= 1 && step_senses <= 5));
      end
      if (step_held_reg) begin
        assume (step_valid && step_ctx == step_ctx_last_reg);
      end
      if (rm_valid) begin
        assume (rm_ctx < CTX_TOTAL && alive_reg[rm_ctx]);
      end
      if (rm_held_reg) begin
        assume (rm_valid && rm_ctx == rm_ctx_last_reg);
      end
      if (op_sent_valid) begin
        assume (op_sent_die < DIE_COUNT && at_builder_reg[op_sent_die]);
      end
      assume (die_cmd_die < DIE_COUNT);

      // The channel answers an op once, after its last beat went out on m_op.
      if (s_opst_tvalid) begin
        assume (s_opst_die < DIE_COUNT && sent_reg[s_opst_die]);
        assume (s_opst_check_ok || s_opst_check_bad != check_right);
      end

      // Firmware writes only the shadow bank, and only once no job is bound to it.
      if (tbl_wr_valid) begin
        assume (tbl_wr_bank != active_bank);
        for (index = 0; index < CTX_TOTAL; index = index + 1) begin
          assume (!(alive_reg[index] && bank_reg[index] == tbl_wr_bank));
        end
        assume (!(desc_wr_valid && desc_wr_data[RRM_DSC_BANK_BIT] == tbl_wr_bank));
      end
    end
  end

  // Step fields other than the context follow the job, and are free otherwise.
  wire [RRM_GEN_W-1:0] step_gen = gen_reg[step_ctx];
  wire [RRM_DIE_W-1:0] step_die = die_reg[step_ctx];
  wire [ RRM_PT_W-1:0] step_pt = pt_reg[step_ctx];
  wire [RRM_GEN_W-1:0] rm_gen = gen_reg[rm_ctx];

  rrm_die_sched #(
      .DIE_COUNT(DIE_COUNT),
      .CTX_COUNT(CTX_COUNT),
      .XOR_EN   (0),
      .GRP_COUNT(2)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .desc_wr_valid     (desc_wr_valid),
      .desc_wr_ctx       (desc_wr_ctx),
      .desc_wr_data      (desc_wr_data),
      .result_valid      (result_valid),
      .result_ctx        (result_ctx),
      .result_gen        (gen_reg[result_ctx]),
      .result_die        (die_reg[result_ctx]),
      .result_host       (1'b1),
      .result_pt         (pt_reg[result_ctx]),
      .result_cwmask     (4'b0001),
      .result_hit        (result_hit),
      .result_conf       (result_conf),
      .result_blkgen     (result_blkgen),
      .result_grp        (1'b0),
      .result_grp_slot   ({RRM_GRP_W{1'b0}}),
      .result_grp_place  ({RRM_GRP_PLACE_W{1'b0}}),
      .grp_close_valid   (1'b0),
      .grp_close_slot    ({RRM_GRP_W{1'b0}}),
      .grp_free_valid    (),
      .grp_free_slot     (),
      .first_room        (first_room),
      .first_valid       (first_valid),
      .first_ctx         (first_ctx),
      .first_offsets     (first_offsets),
      .step_valid        (step_valid),
      .step_ready        (step_ready),
      .step_ctx          (step_ctx),
      .step_gen          (step_gen),
      .step_num          (step_num),
      .step_die          (step_die),
      .step_host         (step_host),
      .step_pt           (step_pt),
      .step_offsets      (step_offsets),
      .step_mask         (step_mask),
      .step_syn_mask     (step_syn_mask),
      .step_soft         (step_soft),
      .step_senses       (step_senses),
      .step_slots        (step_slots),
      .step_slot_gens    (step_slot_gens),
      .sev_valid         (sev_valid),
      .sev_ready         (sev_ready),
      .sev_ctx           (sev_ctx),
      .sev_gen           (sev_gen),
      .sev_step          (),
      .sev_result        (sev_result),
      .sev_issued        (),
      .sev_data_out      (),
      .sev_deadline      (),
      .rm_valid          (rm_valid),
      .rm_ready          (rm_ready),
      .rm_ctx            (rm_ctx),
      .rm_gen            (rm_gen),
      .opq_valid         (opq_valid),
      .opq_ready         (opq_ready),
      .opq_ctx           (opq_ctx),
      .opq_gen           (opq_gen),
      .opq_seq           (opq_seq),
      .opq_type          (opq_type),
      .opq_die           (opq_die),
      .opq_plane         (),
      .opq_pt            (opq_pt),
      .opq_bank          (opq_bank),
      .opq_step          (),
      .opq_offsets       (opq_offsets),
      .opq_mask          (),
      .opq_syn_mask      (),
      .opq_soft          (),
      .opq_slot          (),
      .opq_slot_gen      (),
      .opq_sense         (),
      .opq_deadline      (),
      .op_sent_valid     (op_sent_valid),
      .op_sent_die       (op_sent_die),
      .cmd_drain         (cmd_drain),
      .s_opst_tvalid     (s_opst_tvalid),
      .s_opst_tready     (),
      .s_opst_tdata      (s_opst_tdata),
      .die_cmd_valid     (die_cmd_valid),
      .die_cmd_die       (die_cmd_die),
      .die_cmd_op        (die_cmd_op),
      .tbl_wr_valid      (tbl_wr_valid),
      .tbl_wr_bank       (tbl_wr_bank),
      .tbl_wr_addr       (tbl_wr_addr),
      .tbl_wr_data       (tbl_wr_data),
      .cfg_host_burst    (cfg_host_burst),
      .cfg_first_age     (cfg_first_age),
      .cfg_op_timeout    (cfg_op_timeout),
      .cfg_dec_deadline  (cfg_dec_deadline),
      .cfg_auto_restore  (cfg_auto_restore),
      .cfg_plane_independent(1'b0),
      .active_bank       (active_bank),
      .usec_tick         (usec_tick),
      .usec_now          (usec_now),
      .cnt_stale_status  (),
      .cnt_corrupt_status(),
      .cnt_op_timeout    (cnt_op_timeout),
      .cnt_op_error      (),
      .cnt_plane_ops     (),
      .plane_busy_sched  ()
  );

  // PROPERTIES
  // An access names the levels its die holds, one op of a die is out at a time, and
  // a job that set or read the die keeps it, against a RESTORE too, for its next op.
  // CHECKS selects them: 1 levels, 2 one op, 4 ownership, 8 progress.
  always @* begin
    if (live && opq_first && opq_on_die) begin
      if (CHECKS & 1) begin
        a_access_levels :
        assert (!(opq_access && opq_uses_level) || (known_reg && value_reg == opq_level_value));
      end
      if (CHECKS & 2) begin
        a_one_op : assert (!out_valid_reg || out_released_reg);
      end
      if (CHECKS & 4) begin
        a_owner_keeps_die :
        assert (!held_reg || timeout_seen_reg ||
                                    (opq_ctx == held_ctx_reg && opq_gen == held_gen_reg &&
                                     opq_type != RRM_OP_RESTORE));
      end
    end
  end

  // Every op of a first step carries its context's first read, on every die.
  always @* begin
    if (live && opq_first && (CHECKS & 1)) begin
      a_first_read_offsets :
      assert (!opq_first_step || opq_level_value == first_level_reg[opq_ctx]);
    end
  end

  // Firmware that never releases a die.
  always @* begin
    if (RELEASES == 0) assume (!(die_cmd_valid && die_cmd_op == RRM_DIE_CMD_RELEASE));
  end

  // PROGRESS
  // A job op that has had no status for longer than the op timeout must end its step
  // with an OP_TIMEOUT event within one sweep of the dies, plus the event register.
  localparam integer SWEEP_LIMIT = DIE_COUNT + 2;

  reg [3:0] overdue_reg;
  reg timeout_told_reg;
  wire [RRM_USEC_W-1:0] out_age = usec_now - out_stamp_reg;
  wire overdue = out_valid_reg && !out_released_reg && (out_ctx_reg != RRM_CTX_NONE) &&
      (out_age > {{(RRM_USEC_W - `RRM_OP_TIMEOUT_W) {1'b0}}, cfg_op_timeout});
  wire timeout_event = sev_valid && (sev_result == RRM_STEP_OP_TIMEOUT) &&
      (sev_ctx == out_ctx_reg) && (sev_gen == out_gen_reg);

  always @(posedge clk) begin
    if (!rst_n || (opq_take && opq_on_die)) begin
      overdue_reg      <= 4'd0;
      timeout_told_reg <= 1'b0;
    end else begin
      if (timeout_event) begin
        timeout_told_reg <= 1'b1;
      end
      if (overdue && !timeout_told_reg && !timeout_event && overdue_reg != 4'hF) begin
        overdue_reg <= overdue_reg + 4'd1;
      end
    end
  end

  reg [`RRM_OP_TIMEOUT_W-1:0] cfg_op_timeout_last_reg;

  always @(posedge clk) begin
    cfg_op_timeout_last_reg <= cfg_op_timeout;
  end

  generate
    if (CHECKS & 8) begin : g_progress
      // The policy takes every step event, and the timeout register holds its value.
      always @* begin
        if (live) begin
          assume (sev_ready);
          assume (cfg_op_timeout == cfg_op_timeout_last_reg);
        end
      end

      always @* begin
        if (live) begin
          a_timeout_in_sweep : assert (overdue_reg <= SWEEP_LIMIT);
        end
      end
    end
  endgenerate

  // REACHABILITY
  always @* begin
    if (live && opq_first && opq_on_die) begin
      c_access_known : cover (opq_access && opq_uses_level && known_reg);
      c_owner_next_op : cover (held_reg && opq_type == RRM_OP_DATA_OUT);
    end
    if (live && opq_first) begin
      c_first_op_earliest :
      cover (opq_first_step && first_pipe_reg[1] && first_ctx_pipe_reg[1] == opq_ctx);
    end
    if (live) begin
      c_timeout_told : cover (timeout_event);
      c_overdue : cover (overdue_reg != 4'd0);
    end
  end

endmodule
