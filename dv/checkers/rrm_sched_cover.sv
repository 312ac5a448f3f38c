// Cover points of the die scheduler.
module rrm_sched_cover (
    input wire clk,
    input wire rst_n,
    input wire abort_in_queue,
    input wire abort_owner,
    input wire all_busy
);

  abort_queued :
  cover property (@(posedge clk) disable iff (!rst_n) abort_in_queue);

  abort_holding_die :
  cover property (@(posedge clk) disable iff (!rst_n) abort_owner);

  all_dies_busy :
  cover property (@(posedge clk) disable iff (!rst_n) all_busy);

endmodule

module rrm_die_pick_cover (
    input wire clk,
    input wire rst_n,
    input wire aged,
    input wire first_before_lower,
    input wire first_old_waiting
);

  background_aged :
  cover property (@(posedge clk) disable iff (!rst_n) aged);

  first_step_before_lower_die :
  cover property (@(posedge clk) disable iff (!rst_n) first_before_lower);

  first_steps_past_window :
  cover property (@(posedge clk) disable iff (!rst_n) first_old_waiting);

endmodule

module rrm_die_issue_cover (
    input wire clk,
    input wire rst_n,
    input wire first_forward,
    input wire first_stored
);

  first_read_forwarded :
  cover property (@(posedge clk) disable iff (!rst_n) first_forward);

  first_read_from_array :
  cover property (@(posedge clk) disable iff (!rst_n) first_stored);

endmodule

module rrm_die_state_cover (
    input wire clk,
    input wire rst_n,
    input wire soft_timeout,
    input wire late
);

  op_timeout_in_soft :
  cover property (@(posedge clk) disable iff (!rst_n) soft_timeout);

  late_status :
  cover property (@(posedge clk) disable iff (!rst_n) late);

endmodule

// All dies busy counts only in the full 128-die build.
bind rrm_die_sched rrm_sched_cover u_rrm_sched_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .abort_in_queue(u_events.rm_stage_done && u_events.rm_found),
    .abort_owner   (u_events.rm_stage_valid_reg && !u_events.rm_hold && !u_events.rm_found &&
                    !u_events.rm_moved && u_events.rm_owner),
    .all_busy      (result_valid && (DIE_COUNT == 128) && (&(own_state | pipe_state | wait_state)))
);

// A background pick while the die's host queue waits is the host burst bound at work.
// A young first step picked while an eligible one of a lower die waits shows the
// arrival order at work, and a pick from the top count while another first step
// waits shows the round robin of those past the window.
// A first step issued from the pick in the cycle its first read was written
// takes the forwarded word, and a later one reads the array.
bind rrm_die_pick rrm_die_pick_cover u_rrm_die_pick_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .aged              (pick_fire && !use_first && ((grant & use_bg & host_valid) != 0)),
    .first_before_lower(pick_fire && use_first && ((young_grant & grant) != 0) &&
                        ((eligible_first & ~grant & (grant - 1'b1)) != 0)),
    .first_old_waiting (pick_fire && use_first && ((old_grant & grant) != 0) &&
                        ((eligible_first & ~grant) != 0))
);

bind rrm_die_issue rrm_die_issue_cover u_rrm_die_issue_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .first_forward(issue_valid && issue_is_job && issue_first && bypass_hit),
    .first_stored (issue_valid && issue_is_job && issue_first && !bypass_hit)
);

bind rrm_die_state rrm_die_state_cover u_rrm_die_state_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .soft_timeout(sweep_fire && own_soft_reg[sweep_reg]),
    .late        (status_match && out_of_service_reg[status_die])
);

module rrm_grp_cover (
    input wire clk,
    input wire rst_n,
    input wire read_two,
    input wire read_three,
    input wire read_four,
    input wire read_alone,
    input wire emptied_unlink,
    input wire taint_before,
    input wire taint_between,
    input wire taint_after,
    input wire taint_waiting,
    input wire op_error,
    input wire op_timeout,
    input wire restore_auto,
    input wire restore_command,
    input wire restore_none,
    input wire member_after_end,
    input wire member_removed_open,
    input wire set_offsets_open,
    input wire member_abort_held,
    input wire member_all_busy
);

  group_of_two :
  cover property (@(posedge clk) disable iff (!rst_n) read_two);

  group_of_three :
  cover property (@(posedge clk) disable iff (!rst_n) read_three);

  group_of_four :
  cover property (@(posedge clk) disable iff (!rst_n) read_four);

  group_left_with_one :
  cover property (@(posedge clk) disable iff (!rst_n) read_alone);

  open_group_emptied_then_closed :
  cover property (@(posedge clk) disable iff (!rst_n) emptied_unlink);

  taint_before_data_outs :
  cover property (@(posedge clk) disable iff (!rst_n) taint_before);

  taint_between_data_outs :
  cover property (@(posedge clk) disable iff (!rst_n) taint_between);

  taint_at_last_data_out :
  cover property (@(posedge clk) disable iff (!rst_n) taint_after);

  taint_with_no_op_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) taint_waiting);

  op_error_in_group_step :
  cover property (@(posedge clk) disable iff (!rst_n) op_error);

  op_timeout_in_group_step :
  cover property (@(posedge clk) disable iff (!rst_n) op_timeout);

  restore_plane_auto :
  cover property (@(posedge clk) disable iff (!rst_n) restore_auto);

  restore_plane_command :
  cover property (@(posedge clk) disable iff (!rst_n) restore_command);

  restore_command_none_needed :
  cover property (@(posedge clk) disable iff (!rst_n) restore_none);

  member_reaches_ended_group :
  cover property (@(posedge clk) disable iff (!rst_n) member_after_end);

  member_removed_from_open_group :
  cover property (@(posedge clk) disable iff (!rst_n) member_removed_open);

  plane_set_offsets_open :
  cover property (@(posedge clk) disable iff (!rst_n) set_offsets_open);

  plane_member_abort_held :
  cover property (@(posedge clk) disable iff (!rst_n) member_abort_held);

  plane_all_dies_busy :
  cover property (@(posedge clk) disable iff (!rst_n) member_all_busy);

endmodule

// The size of a group shows at its READ, as the members that sent a PLANE_READ.
// A taint ends a group step before its DATA_OUTs, between them or at the last one.
bind rrm_die_sched rrm_grp_cover u_rrm_grp_cover (
    .clk                (clk),
    .rst_n              (rst_n),
    .read_two           (issue_op_fire && issue_group && (issue_type == RRM_OP_READ) &&
                         ($countones(u_step.now_read_sent & u_step.now_live) == 1)),
    .read_three         (issue_op_fire && issue_group && (issue_type == RRM_OP_READ) &&
                         ($countones(u_step.now_read_sent & u_step.now_live) == 2)),
    .read_four          (issue_op_fire && issue_group && (issue_type == RRM_OP_READ) &&
                         ($countones(u_step.now_read_sent & u_step.now_live) == 3)),
    .read_alone         (issue_op_fire && issue_group && (issue_type == RRM_OP_READ) && !group_multi),
    .emptied_unlink     (unlink_done),
    .taint_before       (status_end_valid && (status_end_result == RRM_STEP_TAINTED) &&
                         (u_step.dout_sent_reg[status_group_die] == '0)),
    .taint_between      (status_end_valid && (status_end_result == RRM_STEP_TAINTED) &&
                         (u_step.dout_sent_reg[status_group_die] != '0) &&
                         !u_step.final_reg[status_group_die]),
    .taint_after        (status_end_valid && (status_end_result == RRM_STEP_TAINTED) &&
                         u_step.final_reg[status_group_die]),
    .taint_waiting      (u_step.issue_apply && u_step.apply_taint),
    .op_error           (status_end_valid && (status_end_result == RRM_STEP_OP_ERROR)),
    .op_timeout         (sweep_fire && group_own[sweep_die]),
    .restore_auto       (issue_op_fire && issue_restore && !issue_all_planes && !restore_request[issue_die]),
    .restore_command    (issue_op_fire && issue_restore && !issue_all_planes && restore_request[issue_die] &&
                         (issue_plane != '0)),
    .restore_none       (u_state.command_restore && cfg_plane_independent &&
                         (plane_zero[command_die*RRM_PLANES+:RRM_PLANES] == '1)),
    .member_after_end   (u_enqueue.front_grp && !u_enqueue.front_member),
    .member_removed_open(remove_valid),
    .set_offsets_open   (issue_op_fire && issue_group && (issue_type == RRM_OP_SET_OFFSETS) &&
                         !u_step.closed_reg[issue_die]),
    .member_abort_held  (u_events.rm_ev_valid && u_events.rm_member && u_events.look_held),
    .member_all_busy    (result_valid && result_grp && (DIE_COUNT == 128) &&
                         (&(own_state | pipe_state | wait_state)))
);
