// Cover points of the table banks, the prediction-clamp counter, the die temperatures and the plane mode.
module rrm_regs_cover (
    input wire clk,
    input wire rst_n,
    input wire commit_bound,
    input wire write_refused,
    input wire both_clamps,
    input wire clamp_clear_events,
    input wire die_temp_read_setup,
    input wire [2:0] die_temp_match,
    input wire die_temp_two_words_pending,
    input wire die_temp_one_word_twice,
    input wire die_temp_absent_dies,
    input wire coefficient_refused,
    input wire plane_write,
    input wire plane_refused,
    input wire plane_busy_jobs,
    input wire plane_busy_sched,
    input wire plane_changed
);

  table_commit_in_retry :
  cover property (@(posedge clk) disable iff (!rst_n) commit_bound);

  shadow_write_refused :
  cover property (@(posedge clk) disable iff (!rst_n) write_refused);

  pred_clamp_add_two :
  cover property (@(posedge clk) disable iff (!rst_n) both_clamps);

  pred_clamp_clear_kept :
  cover property (@(posedge clk) disable iff (!rst_n) clamp_clear_events);

  // DIE TEMPERATURES
  // A read takes its word in its setup cycle from the newest pending write.
  die_temp_read_forward_stage0 :
  cover property (@(posedge clk) disable iff (!rst_n) die_temp_read_setup && die_temp_match[0]);

  die_temp_read_forward_stage1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      die_temp_read_setup && die_temp_match[1] && !die_temp_match[0]);

  die_temp_read_forward_stage2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      die_temp_read_setup && die_temp_match[2] && !die_temp_match[1] && !die_temp_match[0]);

  die_temp_two_words_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) die_temp_two_words_pending);

  die_temp_one_word_twice_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) die_temp_one_word_twice);

  die_temp_write_past_die_count :
  cover property (@(posedge clk) disable iff (!rst_n) die_temp_absent_dies);

  temp_coefficient_refused :
  cover property (@(posedge clk) disable iff (!rst_n) coefficient_refused);

  // PLANE MODE
  plane_cfg_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      plane_write && plane_refused && plane_busy_jobs && !plane_busy_sched);

  plane_cfg_refused_sched :
  cover property (@(posedge clk) disable iff (!rst_n)
      plane_write && plane_refused && plane_busy_sched && !plane_busy_jobs);

  plane_cfg_accepted :
  cover property (@(posedge clk) disable iff (!rst_n) plane_write && !plane_refused && plane_changed);

endmodule

bind rrm_regs rrm_regs_cover u_rrm_regs_cover (
    .clk(clk),
    .rst_n(rst_n),
    .commit_bound (wr_ok && (s_apb_paddr == RRM_REG_BANK) && s_apb_pwdata[0] &&
                   (bound_count_reg[active_bank_reg] != 0)),
    .write_refused(wr_access && table_refused),
    .both_clamps(cnt_event[RRM_CNT_PRED_CLAMP] && cnt_pred_clamp_defaults),
    .clamp_clear_events(wr_ok && counter_hit && (counter_index == RRM_CNT_PRED_CLAMP) &&
                        (cnt_event[RRM_CNT_PRED_CLAMP] || cnt_pred_clamp_defaults)),
    .die_temp_read_setup(s_apb_psel && !s_apb_penable && !s_apb_pwrite && die_temp_hit),
    .die_temp_match({
      u_temp.pending_valid_reg[2] && (u_temp.pending_word_reg[2] == u_temp.word),
      u_temp.pending_valid_reg[1] && (u_temp.pending_word_reg[1] == u_temp.word),
      u_temp.pending_valid_reg[0] && (u_temp.pending_word_reg[0] == u_temp.word)
    }),
    .die_temp_two_words_pending(u_temp.pending_valid_reg[0] && u_temp.pending_valid_reg[2] &&
                                (u_temp.pending_word_reg[0] != u_temp.pending_word_reg[2])),
    .die_temp_one_word_twice(u_temp.pending_valid_reg[0] && u_temp.pending_valid_reg[2] &&
                             (u_temp.pending_word_reg[0] == u_temp.pending_word_reg[2])),
    .die_temp_absent_dies(wr_ok && die_temp_hit &&
                          ({u_temp.word, 2'b11} >= DIE_COUNT[RRM_DIE_W:0])),
    .coefficient_refused(wr_access && table_refused && (s_apb_paddr >= RRM_TBL_TEMP_COEF) &&
                         (s_apb_paddr < RRM_TBL_TEMP_COEF + 16'h003C)),
    .plane_write(wr_access && (s_apb_paddr == RRM_REG_PLANE_CFG) && (s_apb_pstrb == 4'hF)),
    .plane_refused(plane_refused),
    .plane_busy_jobs(plane_busy_jobs),
    .plane_busy_sched(plane_busy_sched),
    .plane_changed(s_apb_pwdata[15:0] != {cfg_plane_gap, 7'd0, cfg_plane_independent})
);
