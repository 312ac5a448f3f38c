// Pipeline, queue and completion checks for the retry policy engine.
`include "rrm_widths.vh"

module rrm_policy_checker #(
    parameter integer CTX_TOTAL = 272,
    parameter integer SOFT_EN = 1,
    parameter integer XOR_EN = 1
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         step_valid,
    input wire                         step_ready,
    input wire [       `RRM_CTX_W-1:0] step_ctx,
    input wire [      `RRM_STEP_W-1:0] step_num,
    input wire                         step_soft,
    input wire [   `RRM_OFFSETS_W-1:0] step_offsets,
    input wire                         rm_valid,
    input wire                         rm_ready,
    input wire [       `RRM_CTX_W-1:0] rm_ctx,
    input wire [       `RRM_GEN_W-1:0] rm_gen,
    input wire                         result_valid,
    input wire [       `RRM_CTX_W-1:0] result_ctx,
    input wire [`RRM_HC_OFFSETS_W-1:0] result_offsets,
    input wire [`RRM_TEMP_TERMS_W-1:0] result_temp,
    input wire                         first_valid,
    input wire [       `RRM_CTX_W-1:0] first_ctx,
    input wire [   `RRM_OFFSETS_W-1:0] first_offsets,
    input wire                         cmp_valid,
    input wire [       `RRM_CTX_W-1:0] cmp_ctx,
    input wire [       `RRM_GEN_W-1:0] cmp_gen,
    input wire [`RRM_CPL_STATUS_W-1:0] cmp_status,
    input wire [`RRM_CPL_METHOD_W-1:0] cmp_method,
    input wire                         cmp_clamp,
    input wire                         cmp_update,
    input wire [      `RRM_LEVELS-1:0] cmp_upd_levels,
    input wire [`RRM_HC_OFFSETS_W-1:0] cmp_upd_offsets,
    input wire                         vrec_valid,
    input wire [       `RRM_CTX_W-1:0] vrec_ctx,
    input wire [   `RRM_OFFSETS_W-1:0] vrec_offsets,
    input wire [ `RRM_VREC_KIND_W-1:0] vrec_kind,
    input wire                         vprop_valid,
    input wire                         vprop_ready,
    input wire [       `RRM_CTX_W-1:0] vprop_ctx,
    input wire [       `RRM_GEN_W-1:0] vprop_gen,
    input wire [`RRM_VPROP_KIND_W-1:0] vprop_kind,
    input wire [   `RRM_OFFSETS_W-1:0] vprop_offsets,
    input wire                         sreq_valid,
    input wire [ `RRM_SREQ_KIND_W-1:0] sreq_kind,
    input wire [       `RRM_CTX_W-1:0] sreq_ctx,
    input wire                         xreq_valid,
    input wire [ `RRM_XREQ_KIND_W-1:0] xreq_kind,
    input wire [`RRM_CPL_STATUS_W-1:0] xreq_status,
    input wire                         cnt_soft
);

  `include "rrm_defs.vh"

  // LATER STAGES ONLY WHERE BUILT
  a_no_soft_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (SOFT_EN == 0) |-> !(step_valid && step_soft) && !sreq_valid);

  a_no_xor :
  assert property (@(posedge clk) disable iff (!rst_n) (XOR_EN == 0) |-> !xreq_valid);

  a_xor_abort_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      xreq_valid && (xreq_kind == RRM_XREQ_ABORT) |->
      (xreq_status == RRM_ST_ABORTED) || (xreq_status == RRM_ST_DEADLINE));

  // HANDSHAKES
  a_step_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_valid && !step_ready |=> step_valid && $stable(
      step_ctx
  ) && $stable(
      step_num
  ));

  a_rm_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rm_valid && !rm_ready |=> rm_valid && $stable(
      rm_ctx
  ) && $stable(
      rm_gen
  ));

  // CACHE UPDATE ONLY ON SUCCESS
  a_update_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_valid && cmp_update |-> cmp_status == RRM_ST_OK);

  // Only a table value or a valley read sets the clamp bit, never a prediction clamp
  a_no_clamp_before_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_valid && ((cmp_method == RRM_METHOD_FIRST) || (cmp_method == RRM_METHOD_DEFAULT)) |->
      !cmp_clamp);

  // Offsets alone did not decode a soft or XOR recovery
  a_no_update_soft_xor :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_valid && cmp_update |-> (cmp_method != RRM_METHOD_SOFT) && (cmp_method != RRM_METHOD_XOR));

  // ONE COMPLETION PER ALLOCATION
  // A start record marks a new allocation of the context and clears its entry.
  localparam integer CTX_AW = $clog2(CTX_TOTAL);

  reg [CTX_TOTAL-1:0] completed_reg;
  reg [RRM_GEN_W-1:0] completed_gen_reg[0:CTX_TOTAL-1];
  reg                 repeat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      completed_reg <= {CTX_TOTAL{1'b0}};
      repeat_reg    <= 1'b0;
    end else begin
      repeat_reg <= 1'b0;
      if (cmp_valid && (cmp_ctx < CTX_TOTAL)) begin
        repeat_reg <= completed_reg[cmp_ctx[CTX_AW-1:0]] &&
            (completed_gen_reg[cmp_ctx[CTX_AW-1:0]] == cmp_gen);
        completed_reg[cmp_ctx[CTX_AW-1:0]] <= 1'b1;
        completed_gen_reg[cmp_ctx[CTX_AW-1:0]] <= cmp_gen;
      end
      if (result_valid && (result_ctx < CTX_TOTAL)) begin
        completed_reg[result_ctx[CTX_AW-1:0]] <= 1'b0;
      end
    end
  end

  a_once_per_allocation :
  assert property (@(posedge clk) disable iff (!rst_n) !repeat_reg);

  // SOFT READ COUNT
  // A job counts at its first ask for slots. The ask of a soft step repeated
  // after a die-invalidate does not count again.
  reg [CTX_TOTAL-1:0] asked_reg;
  wire                ask_seen;

  assign ask_seen = sreq_valid && (sreq_kind == RRM_SREQ_ASK) && (sreq_ctx < CTX_TOTAL);

  always @(posedge clk) begin
    if (!rst_n) begin
      asked_reg <= {CTX_TOTAL{1'b0}};
    end else begin
      if (ask_seen) begin
        asked_reg[sreq_ctx[CTX_AW-1:0]] <= 1'b1;
      end
      if (result_valid && (result_ctx < CTX_TOTAL)) begin
        asked_reg[result_ctx[CTX_AW-1:0]] <= 1'b0;
      end
    end
  end

  a_soft_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_soft == (ask_seen && !asked_reg[sreq_ctx[CTX_AW-1:0]]));

  // FIRST READ OFFSETS
  a_first_follows_result :
  assert property (@(posedge clk) disable iff (!rst_n) first_valid == $past(result_valid));

  a_first_context :
  assert property (@(posedge clk) disable iff (!rst_n) first_valid |-> first_ctx == $past(
      result_ctx
  ));

  // Copies per context of the zone entry and of the first read. The first
  // record of an allocation is that of its first read, since a first step that
  // ends without a record either completes the job or is repeated as it was.
  reg [RRM_HC_OFFSETS_W-1:0] zone_copy_reg        [0:CTX_TOTAL-1];
  reg [RRM_TEMP_TERMS_W-1:0] term_copy_reg        [0:CTX_TOTAL-1];
  reg [   RRM_OFFSETS_W-1:0] first_copy_reg       [0:CTX_TOTAL-1];
  reg [   RRM_OFFSETS_W-1:0] step_copy_reg        [0:CTX_TOTAL-1];
  reg [       CTX_TOTAL-1:0] first_record_due_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_record_due_reg <= {CTX_TOTAL{1'b0}};
    end else begin
      if (vrec_valid && (vrec_ctx < CTX_TOTAL)) begin
        first_record_due_reg[vrec_ctx[CTX_AW-1:0]] <= 1'b0;
      end
      if (result_valid && (result_ctx < CTX_TOTAL)) begin
        first_record_due_reg[result_ctx[CTX_AW-1:0]] <= 1'b1;
      end
    end
    if (result_valid && (result_ctx < CTX_TOTAL)) begin
      zone_copy_reg[result_ctx[CTX_AW-1:0]] <= result_offsets;
      term_copy_reg[result_ctx[CTX_AW-1:0]] <= result_temp;
    end
    if (step_valid && step_ready && (step_ctx < CTX_TOTAL)) begin
      step_copy_reg[step_ctx[CTX_AW-1:0]] <= step_offsets;
    end
    if (first_valid && (first_ctx < CTX_TOTAL)) begin
      first_copy_reg[first_ctx[CTX_AW-1:0]] <= first_offsets;
    end
  end

  // The step that recovered a job is the last one the scheduler took for its
  // context, because the job ends only after that step has ended.
  localparam integer TERM_W = RRM_TEMP_TERMS_W / RRM_LEVELS;

  wire [RRM_HC_OFFSETS_W-1:0] upd_level_mask;
  wire [RRM_HC_OFFSETS_W-1:0] read_less_term;
  wire [   RRM_OFFSETS_W-1:0] step_of_cmp;
  wire [RRM_TEMP_TERMS_W-1:0] term_of_cmp;

  assign step_of_cmp = (cmp_ctx < CTX_TOTAL) ? step_copy_reg[cmp_ctx[CTX_AW-1:0]] : {RRM_OFFSETS_W{1'b0}};
  assign term_of_cmp = (cmp_ctx < CTX_TOTAL) ? term_copy_reg[cmp_ctx[CTX_AW-1:0]] : {RRM_TEMP_TERMS_W{1'b0}};

  genvar level;
  generate
    for (level = 0; level < RRM_LEVELS; level = level + 1) begin : g_upd_mask
      assign upd_level_mask[level*RRM_HC_OFS_W+:RRM_HC_OFS_W] = {RRM_HC_OFS_W{cmp_upd_levels[level]}};
      assign read_less_term[level*RRM_HC_OFS_W+:RRM_HC_OFS_W] = RRM_HC_OFS_W'($signed(
          step_of_cmp[level*RRM_OFS_W+:RRM_OFS_W]
      )) - RRM_HC_OFS_W'($signed(
          term_of_cmp[level*TERM_W+:TERM_W]
      ));
    end
  endgenerate

  // A first-read pass sends the zone entry's own levels, never the corrected ones
  a_first_pass_sends_zone :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_valid && cmp_update && (cmp_method == RRM_METHOD_FIRST) && (cmp_ctx < CTX_TOTAL) |->
      ((cmp_upd_offsets ^ zone_copy_reg[cmp_ctx[CTX_AW-1:0]]) & upd_level_mask) == 0);

  // Every other update is the recovering read less the job's temperature term
  a_update_less_term :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_valid && cmp_update && (cmp_method != RRM_METHOD_FIRST) && (cmp_ctx < CTX_TOTAL) |->
      ((cmp_upd_offsets ^ read_less_term) & upd_level_mask) == 0);

  a_first_record_read_offsets :
  assert property (@(posedge clk) disable iff (!rst_n)
      vrec_valid && (vrec_ctx < CTX_TOTAL) && first_record_due_reg[vrec_ctx[CTX_AW-1:0]] |->
      vrec_offsets == first_copy_reg[vrec_ctx[CTX_AW-1:0]]);

  // UPDATE AFTER A VALLEY SEARCH
  // Per context: a START record was sent, and the FINAL proposal last taken
  // with its generation and offsets.
  reg [       CTX_TOTAL-1:0] searched_reg;
  reg [       CTX_TOTAL-1:0] estimate_seen_reg;
  reg [       RRM_GEN_W-1:0] estimate_gen_reg    [0:CTX_TOTAL-1];
  reg [   RRM_OFFSETS_W-1:0] estimate_copy_reg   [0:CTX_TOTAL-1];
  wire                       estimate_taken;

  assign estimate_taken = vprop_valid && vprop_ready && (vprop_kind == RRM_VPROP_FINAL) &&
      (vprop_ctx < CTX_TOTAL);

  always @(posedge clk) begin
    if (!rst_n) begin
      searched_reg      <= {CTX_TOTAL{1'b0}};
      estimate_seen_reg <= {CTX_TOTAL{1'b0}};
    end else begin
      if (vrec_valid && (vrec_kind == RRM_VREC_START) && (vrec_ctx < CTX_TOTAL)) begin
        searched_reg[vrec_ctx[CTX_AW-1:0]] <= 1'b1;
      end
      if (estimate_taken) begin
        estimate_seen_reg[vprop_ctx[CTX_AW-1:0]] <= 1'b1;
      end
      if (result_valid && (result_ctx < CTX_TOTAL)) begin
        searched_reg[result_ctx[CTX_AW-1:0]]      <= 1'b0;
        estimate_seen_reg[result_ctx[CTX_AW-1:0]] <= 1'b0;
      end
    end
    if (estimate_taken) begin
      estimate_gen_reg[vprop_ctx[CTX_AW-1:0]]  <= vprop_gen;
      estimate_copy_reg[vprop_ctx[CTX_AW-1:0]] <= vprop_offsets;
    end
  end

  wire                     cmp_searched;
  wire                     cmp_estimate_read;
  wire [RRM_OFFSETS_W-1:0] estimate_diff;
  wire [   RRM_LEVELS-1:0] estimate_level_diff;

  assign cmp_searched = (cmp_ctx < CTX_TOTAL) && searched_reg[cmp_ctx[CTX_AW-1:0]];
  assign cmp_estimate_read = (cmp_ctx < CTX_TOTAL) && estimate_seen_reg[cmp_ctx[CTX_AW-1:0]] &&
      (estimate_gen_reg[cmp_ctx[CTX_AW-1:0]] == cmp_gen);
  assign estimate_diff = (cmp_ctx < CTX_TOTAL) ?
      (step_of_cmp ^ estimate_copy_reg[cmp_ctx[CTX_AW-1:0]]) : {RRM_OFFSETS_W{1'b0}};

  generate
    for (level = 0; level < RRM_LEVELS; level = level + 1) begin : g_estimate_diff
      assign estimate_level_diff[level] = cmp_upd_levels[level] &&
          (estimate_diff[level*RRM_OFS_W+:RRM_OFS_W] != {RRM_OFS_W{1'b0}});
    end
  endgenerate

  // A job whose search ran updates only from its estimate or the repeat of it,
  // never from the step at which its last failing codeword passed.
  a_search_updates_at_estimate :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_valid && cmp_update && (cmp_searched || (cmp_method == RRM_METHOD_VALLEY)) |->
      (cmp_method == RRM_METHOD_VALLEY) && cmp_estimate_read && (estimate_level_diff == 0));

endmodule

bind rrm_policy rrm_policy_checker #(
    .CTX_TOTAL(CTX_TOTAL),
    .SOFT_EN  (SOFT_EN),
    .XOR_EN   (XOR_EN)
) u_rrm_policy_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .step_valid     (step_valid),
    .step_ready     (step_ready),
    .step_ctx       (step_ctx),
    .step_num       (step_num),
    .step_soft      (step_soft),
    .step_offsets   (step_offsets),
    .rm_valid       (rm_valid),
    .rm_ready       (rm_ready),
    .rm_ctx         (rm_ctx),
    .rm_gen         (rm_gen),
    .result_valid   (result_valid),
    .result_ctx     (result_ctx),
    .result_offsets (result_offsets),
    .result_temp    (result_temp),
    .first_valid    (first_valid),
    .first_ctx      (first_ctx),
    .first_offsets  (first_offsets),
    .cmp_valid      (cmp_valid),
    .cmp_ctx        (cmp_ctx),
    .cmp_gen        (cmp_gen),
    .cmp_status     (cmp_status),
    .cmp_method     (cmp_method),
    .cmp_clamp      (cmp_clamp),
    .cmp_update     (cmp_update),
    .cmp_upd_levels (cmp_upd_levels),
    .cmp_upd_offsets(cmp_upd_offsets),
    .vrec_valid     (vrec_valid),
    .vrec_ctx       (vrec_ctx),
    .vrec_offsets   (vrec_offsets),
    .vrec_kind      (vrec_kind),
    .vprop_valid    (vprop_valid),
    .vprop_ready    (vprop_ready),
    .vprop_ctx      (vprop_ctx),
    .vprop_gen      (vprop_gen),
    .vprop_kind     (vprop_kind),
    .vprop_offsets  (vprop_offsets),
    .sreq_valid     (sreq_valid),
    .sreq_kind      (sreq_kind),
    .sreq_ctx       (sreq_ctx),
    .xreq_valid     (xreq_valid),
    .xreq_kind      (xreq_kind),
    .xreq_status    (xreq_status),
    .cnt_soft       (cnt_soft)
);

// Hold-back of the event intake: one event per job in flight.
module rrm_policy_intake_checker (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  grant_valid,
    input wire [`RRM_CTX_W-1:0] pick_ctx,
    input wire                  p_valid,
    input wire [`RRM_CTX_W-1:0] p_ctx,
    input wire                  s1_valid,
    input wire [`RRM_CTX_W-1:0] s1_ctx,
    input wire                  s2_valid,
    input wire [`RRM_CTX_W-1:0] s2_ctx,
    input wire                  s3_valid,
    input wire [`RRM_CTX_W-1:0] s3_ctx
);

  // ONE EVENT PER JOB IN FLIGHT
  a_no_overlap_read :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid && p_valid |-> pick_ctx != p_ctx);

  a_no_overlap_s1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && s1_valid |-> pick_ctx != s1_ctx);

  a_no_overlap_s2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && s2_valid |-> pick_ctx != s2_ctx);

  a_no_overlap_s3 :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && s3_valid |-> pick_ctx != s3_ctx);

endmodule

bind rrm_policy_intake rrm_policy_intake_checker u_rrm_policy_intake_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .grant_valid(grant_valid),
    .pick_ctx   (pick_ctx),
    .p_valid    (p_valid_reg),
    .p_ctx      (p_ctx_reg),
    .s1_valid   (s1_valid_reg),
    .s1_ctx     (s1_ctx_reg),
    .s2_valid   (s2_valid),
    .s2_ctx     (s2_ctx),
    .s3_valid   (s3_valid),
    .s3_ctx     (s3_ctx)
);

// Actions of stage 3 and room in the output queues.
module rrm_policy_output_checker (
    input wire clk,
    input wire rst_n,
    input wire s3_dispatch,
    input wire s3_remove,
    input wire s3_complete,
    input wire s3_sreq,
    input wire s3_xreq,
    input wire first_update,
    input wire s2_dispatch,
    input wire s2_vrec,
    input wire stepq_in_ready,
    input wire rmq_in_ready
);

  // ONE MAIN ACTION PER EVENT
  a_one_action :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {s3_dispatch, s3_remove, s3_complete, s3_xreq}
  ));

  // A soft request never travels with a step or a removal
  a_soft_request_alone :
  assert property (@(posedge clk) disable iff (!rst_n) s3_sreq |-> !s3_dispatch && !s3_remove);

  // A first-read pass dispatches nothing and sends no record
  a_first_update_alone :
  assert property (@(posedge clk) disable iff (!rst_n) first_update |-> !s2_dispatch && !s2_vrec);

  // OUTPUT QUEUES NEVER FULL
  a_step_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) s3_dispatch |-> stepq_in_ready);

  a_rm_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) s3_remove |-> rmq_in_ready);

endmodule

bind rrm_policy rrm_policy_output_checker u_rrm_policy_output_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .s3_dispatch    (u_output.s3_dispatch_reg),
    .s3_remove      (u_output.s3_remove_reg),
    .s3_complete    (u_side.s3_complete_reg),
    .s3_sreq        (u_side.s3_sreq_reg),
    .s3_xreq        (u_side.s3_xreq_reg),
    .first_update   (u_side.s2_first_update),
    .s2_dispatch    (s2_dispatch_reg),
    .s2_vrec        (s2_vrec_reg),
    .stepq_in_ready (u_output.stepq_in_ready),
    .rmq_in_ready   (u_output.rmq_in_ready)
);

// Prediction clamp of the read at the defaults.
module rrm_policy_defaults_checker (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         defaults_dispatch,
    input wire [   `RRM_OFFSETS_W-1:0] defaults_offsets,
    input wire [`RRM_TEMP_TERMS_W-1:0] terms,
    input wire [      `RRM_LEVELS-1:0] levels,
    input wire                         pred_clamp
);

  `include "rrm_defs.vh"

  localparam integer TERM_W = RRM_TEMP_TERMS_W / RRM_LEVELS;

  // A level of the page type leaves the job's term only when the clamp moves
  // it, so the count follows the offsets that the step carries.
  wire [RRM_LEVELS-1:0] level_moved;

  genvar level;
  generate
    for (level = 0; level < RRM_LEVELS; level = level + 1) begin : g_moved
      assign level_moved[level] = levels[level] &&
          (defaults_offsets[level*RRM_OFS_W+:RRM_OFS_W] != terms[level*TERM_W+:TERM_W]);
    end
  endgenerate

  reg pred_clamp_due_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pred_clamp_due_reg <= 1'b0;
    end else begin
      pred_clamp_due_reg <= defaults_dispatch && (level_moved != {RRM_LEVELS{1'b0}});
    end
  end

  a_pred_clamp_defaults :
  assert property (@(posedge clk) disable iff (!rst_n) pred_clamp == pred_clamp_due_reg);

endmodule

bind rrm_policy rrm_policy_defaults_checker u_rrm_policy_defaults_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .defaults_dispatch(u_output.s3_dispatch_reg && u_output.defaults_step),
    .defaults_offsets (u_output.step_offsets_next),
    .terms            (u_tables.clamp_terms_reg),
    .levels           (u_tables.levels),
    .pred_clamp       (cnt_pred_clamp_defaults)
);

// Job decision checks of a soft step between its die event and READOUT.
module rrm_policy_job_checker (
    input wire clk,
    input wire rst_n,
    input wire write,
    input wire wait_before,
    input wire wait_after,
    input wire armed_after,
    input wire fired_after,
    input wire timer_fired,
    input wire arm,
    input wire arm_on,
    input wire arm_drain,
    input wire release_slots,
    input wire soft_ran_before,
    input wire complete,
    input wire step_ended,
    input wire drain_before,
    input wire drain_after,
    input wire drain_fired,
    input wire xor_request,
    input wire ask,
    input wire ask_again,
    input wire failed_wait,
    input wire data_out,
    input wire soft_tainted
);

  // SENSE WAIT BOUNDED BY ITS TIMER
  a_sense_wait_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
      write && wait_after |-> armed_after && !fired_after);

  a_sense_wait_arm_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      write && wait_after && !wait_before |-> arm && arm_on);

  a_sense_wait_timeout_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      write && wait_before && timer_fired |-> !wait_after && release_slots);

  // A slot can be on m_llr before READOUT, so a job whose soft die step has
  // ended completes only once that step has ended too, whatever stop it met.
  a_soft_step_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
      write && soft_ran_before && complete |-> step_ended);

  // DRAIN AFTER A SENSE WAIT TIMEOUT
  a_sense_wait_timeout_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      write && wait_before && timer_fired |->
      drain_after && arm && arm_on && arm_drain && release_slots && !complete && !xor_request);

  a_drain_holds_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      write && drain_before && (complete || xor_request || ask) |-> drain_fired);

  // DRAIN AFTER A FAILED OR TAINTED DIE STEP
  // A slot can be with the soft decoder once a DATA_OUT has gone out, so the
  // job frees its slots and neither completes nor asks again before the drain.
  a_failed_soft_step_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
      write && failed_wait && data_out |->
      drain_after && arm && arm_on && arm_drain && release_slots && !complete && !ask && !xor_request);

  a_failed_soft_step_no_data_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      write && failed_wait && !data_out |-> !drain_after && !arm_drain && (complete || ask_again));

  // Only a tainted soft step asks again, and the repeat is an ask like any other.
  a_ask_again_taint :
  assert property (@(posedge clk) disable iff (!rst_n)
      write && ask_again |-> ask && soft_tainted && !complete && !xor_request);

  // The top level runs an arm flagged as a drain against the release time.
  a_drain_flag_only_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      write && arm && arm_drain |->
      arm_on && release_slots && ((wait_before && timer_fired) || (failed_wait && data_out)));

endmodule

bind rrm_policy_job rrm_policy_job_checker u_rrm_policy_job_checker (
    .clk(clk),
    .rst_n(rst_n),
    .write(state_wr_en),
    .wait_before((cur[F_STAGE+:STAGE_W] == STAGE_SOFT) && (cur[F_PHASE+:PHASE_W] == PHASE_STEP) &&
                 cur[F_DIE_DONE] && !cur[F_READOUT] && !cur[F_DONE]),
    .wait_after((state_wr[F_STAGE+:STAGE_W] == STAGE_SOFT) &&
                (state_wr[F_PHASE+:PHASE_W] == PHASE_STEP) && state_wr[F_DIE_DONE] &&
                !state_wr[F_READOUT] && !state_wr[F_DONE]),
    .armed_after(state_wr[F_ARMED]),
    .fired_after(state_wr[F_FIRED]),
    .timer_fired(timer_event),
    .arm(act_arm),
    .arm_on(act_arm_on),
    .arm_drain(act_arm_drain),
    .release_slots(act_sreq && !act_sreq_ask && !act_sreq_refine),
    .soft_ran_before((cur[F_STAGE+:STAGE_W] == STAGE_SOFT) && (cur[F_PHASE+:PHASE_W] == PHASE_STEP) &&
                     cur[F_DIE_DONE] && !cur[F_DONE]),
    .complete(act_complete),
    .step_ended(ended),
    .drain_before((cur[F_PHASE+:PHASE_W] == PHASE_DRAIN) && !cur[F_DONE]),
    .drain_after((state_wr[F_PHASE+:PHASE_W] == PHASE_DRAIN) && !state_wr[F_DONE]),
    .drain_fired(drain_event),
    .xor_request(act_xreq),
    .ask(act_sreq && act_sreq_ask),
    .ask_again(act_sreq && act_sreq_again),
    .failed_wait(soft_step && die_event && !outcome_readout && (outcome_fail != FAIL_NONE)),
    .data_out(ev_data_out),
    .soft_tainted(soft_step && (outcome_fail == FAIL_TAINTED))
);

// Valley checks of the job stage: a failed read at the estimate is read once more.
module rrm_policy_valley_checker (
    input wire clk,
    input wire rst_n,
    input wire write,
    input wire estimate_ended,
    input wire repeated_before,
    input wire repeated_after,
    input wire failing,
    input wire dispatch,
    input wire same_offsets,
    input wire proposal,
    input wire complete,
    input wire later_stage
);

  a_repeat_kept :
  assert property (@(posedge clk) disable iff (!rst_n) write && repeated_before |-> repeated_after);

  a_repeat_after_estimate :
  assert property (@(posedge clk) disable iff (!rst_n)
      write && !repeated_before && repeated_after |->
      estimate_ended && failing && dispatch && same_offsets && !proposal);

  a_estimate_failed_repeats :
  assert property (@(posedge clk) disable iff (!rst_n)
      write && estimate_ended && failing && !repeated_before |->
      repeated_after && dispatch && same_offsets && !complete && !later_stage);

  a_repeat_failed_ends_search :
  assert property (@(posedge clk) disable iff (!rst_n)
      write && estimate_ended && failing && repeated_before |-> !dispatch && (complete || later_stage));

endmodule

// The estimate has ended cleanly: no op failure, taint, stop, erased or
// program-interrupted page. Its failure and end class are read from the
// outcome copies, because the re-read of a tainted step is dispatched in the
// same decision and clears the job's own fields.
bind rrm_policy_job rrm_policy_valley_checker u_rrm_policy_valley_checker (
    .clk(clk),
    .rst_n(rst_n),
    .write(state_wr_en),
    .estimate_ended(ended && (cur[F_STAGE+:STAGE_W] == STAGE_VALLEY) && cur[F_FINAL] &&
                    (outcome_fail == FAIL_NONE) && (outcome_step_end == END_NONE) &&
                    (cur[F_STOP+:2] == STOP_NONE) && !cur[F_DONE]),
    .repeated_before(cur[F_REPEATED]),
    .repeated_after(state_wr[F_REPEATED]),
    .failing(!all_passed),
    .dispatch(act_dispatch),
    .same_offsets(act_sel_same),
    .proposal(act_sel_proposal),
    .complete(act_complete),
    .later_stage(act_sreq || act_xreq)
);

// Search checks of the job stage after every codeword of the job has passed.
module rrm_policy_search_checker (
    input wire clk,
    input wire rst_n,
    input wire write,
    input wire live_before,
    input wire record,
    input wire all_passed,
    input wire stop_before,
    input wire stage_pass,
    input wire stage_search,
    input wire valley_enable,
    input wire settled_before,
    input wire estimate_ended,
    input wire start_record,
    input wire probe_record,
    input wire proposal_after,
    input wire dispatch,
    input wire complete,
    input wire status_ok,
    input wire status_stopped,
    input wire method_valley,
    input wire no_update,
    input wire later_stage
);

  // A pass at the defaults or a table step starts the search
  a_pass_starts_search :
  assert property (@(posedge clk) disable iff (!rst_n)
      write && live_before && record && all_passed && !stop_before && stage_pass && valley_enable |->
      start_record && proposal_after && !complete && !dispatch);

  // A pass at a steering read or a probe asks for the next point
  a_pass_goes_on :
  assert property (@(posedge clk) disable iff (!rst_n)
      write && live_before && record && all_passed && !stop_before && stage_search |->
      probe_record && proposal_after && !complete && !dispatch);

  // Such a job completes OK in the valley stage, aborted, erased or interrupted.
  a_settled_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      write && settled_before && complete |-> (status_ok && method_valley) || status_stopped);

  a_settled_no_later_stage :
  assert property (@(posedge clk) disable iff (!rst_n) write && settled_before |-> !later_stage);

  // Only the end of the estimate or its repeat sends the update
  a_settled_update_at_estimate :
  assert property (@(posedge clk) disable iff (!rst_n)
      write && settled_before && complete && status_ok && !no_update |-> estimate_ended);

  a_no_update_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      write && complete && no_update |-> settled_before && status_ok && method_valley);

endmodule

// The record flag stands for a hard step that ended cleanly, since DISPATCH
// rewrites the step's own failure fields.
bind rrm_policy_job rrm_policy_search_checker u_rrm_policy_search_checker (
    .clk(clk),
    .rst_n(rst_n),
    .write(state_wr_en),
    .live_before(!cur[F_DONE]),
    .record(act_vrec),
    .all_passed(all_passed),
    .stop_before(cur[F_STOP+:2] != STOP_NONE),
    .stage_pass((cur[F_STAGE+:STAGE_W] == STAGE_DEFAULT) || (cur[F_STAGE+:STAGE_W] == STAGE_TABLE)),
    .stage_search((cur[F_STAGE+:STAGE_W] == STAGE_VALLEY) && !cur[F_FINAL]),
    .valley_enable(cfg_valley_enable),
    .settled_before(!cur[F_DONE] && ((cur[F_PASSED+:`RRM_CW_COUNT] & job_mask) == job_mask) &&
                    ((cur[F_STAGE+:STAGE_W] == STAGE_VALLEY) ||
                     (cur[F_PHASE+:PHASE_W] == PHASE_PROPOSAL))),
    .estimate_ended(ended && (cur[F_STAGE+:STAGE_W] == STAGE_VALLEY) && cur[F_FINAL] &&
                    (cur[F_STOP+:2] == STOP_NONE)),
    .start_record(act_vrec && act_vrec_start),
    .probe_record(act_vrec && act_vrec_probe),
    .proposal_after(state_wr[F_PHASE+:PHASE_W] == PHASE_PROPOSAL),
    .dispatch(act_dispatch),
    .complete(act_complete),
    .status_ok(act_status == RRM_ST_OK),
    .status_stopped((act_status == RRM_ST_ABORTED) || (act_status == RRM_ST_ERASED) ||
                    (act_status == RRM_ST_PROGRAM_INTERRUPTED)),
    .method_valley(act_method == RRM_METHOD_VALLEY),
    .no_update(act_no_update),
    .later_stage(act_sreq || act_xreq)
);
