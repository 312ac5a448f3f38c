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
    input wire aged
);

  background_aged :
  cover property (@(posedge clk) disable iff (!rst_n) aged);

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
    .abort_in_queue(rm_stage_done && rm_found),
    .abort_owner   (rm_stage_valid_reg && !rm_hold && !rm_found && !rm_moved && rm_owner),
    .all_busy      (result_valid && (DIE_COUNT == 128) && (&(own_state | pipe_state | wait_state)))
);

// A background pick while the die's host queue waits is the host burst bound at work.
// A first step issued from the pick in the cycle its first read was written
// takes the forwarded word, and a later one reads the array.
bind rrm_die_pick rrm_die_pick_cover u_rrm_die_pick_cover (
    .clk  (clk),
    .rst_n(rst_n),
    .aged (pick_fire && !use_first && ((grant & use_bg & host_valid) != 0))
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
