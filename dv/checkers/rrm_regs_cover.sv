// Cover points of the table banks and the prediction-clamp counter.
module rrm_regs_cover (
    input wire clk,
    input wire rst_n,
    input wire commit_bound,
    input wire write_refused,
    input wire both_clamps,
    input wire clamp_clear_events
);

  table_commit_in_retry :
  cover property (@(posedge clk) disable iff (!rst_n) commit_bound);

  shadow_write_refused :
  cover property (@(posedge clk) disable iff (!rst_n) write_refused);

  pred_clamp_add_two :
  cover property (@(posedge clk) disable iff (!rst_n) both_clamps);

  pred_clamp_clear_kept :
  cover property (@(posedge clk) disable iff (!rst_n) clamp_clear_events);

endmodule

bind rrm_regs rrm_regs_cover u_rrm_regs_cover (
    .clk(clk),
    .rst_n(rst_n),
    .commit_bound (wr_ok && (s_apb_paddr == RRM_REG_BANK) && s_apb_pwdata[0] &&
                   (bound_count_reg[active_bank_reg] != 0)),
    .write_refused(wr_access && table_refused),
    .both_clamps(cnt_event[RRM_CNT_PRED_CLAMP] && cnt_pred_clamp_defaults),
    .clamp_clear_events(wr_ok && counter_hit && (counter_index == RRM_CNT_PRED_CLAMP) &&
                        (cnt_event[RRM_CNT_PRED_CLAMP] || cnt_pred_clamp_defaults))
);
