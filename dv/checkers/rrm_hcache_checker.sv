// Handshake, latency and sweep checks for the history cache.
`include "rrm_widths.vh"

module rrm_hcache_checker #(
    parameter integer CTX_COUNT = 256
) (
    input wire clk,
    input wire rst_n,
    input wire lookup_valid,
    input wire [`RRM_CTX_W-1:0] lookup_ctx,
    input wire [`RRM_GEN_W-1:0] lookup_gen,
    input wire [`RRM_DIE_W-1:0] lookup_die,
    input wire [`RRM_PT_W-1:0] lookup_pt,
    input wire lookup_host,
    input wire [`RRM_CW_COUNT-1:0] lookup_cwmask,
    input wire [`RRM_ZONE_W-1:0] lookup_zone,
    input wire lookup_nbr_valid,
    input wire [`RRM_ZONE_W-1:0] lookup_nbr_zone,
    input wire [`RRM_TEMP_DELTA_W-1:0] lookup_temp_delta,
    input wire lookup_bank,
    input wire [2*`RRM_LEVELS*`RRM_TEMP_COEF_W-1:0] temp_coef,
    input wire result_valid,
    input wire [`RRM_CTX_W-1:0] result_ctx,
    input wire [`RRM_GEN_W-1:0] result_gen,
    input wire [`RRM_DIE_W-1:0] result_die,
    input wire result_host,
    input wire [`RRM_PT_W-1:0] result_pt,
    input wire [`RRM_CW_COUNT-1:0] result_cwmask,
    input wire result_hit,
    input wire [`RRM_HC_OFFSETS_W-1:0] result_offsets,
    input wire [`RRM_TEMP_TERMS_W-1:0] result_temp,
    input wire [`RRM_CONF_W-1:0] result_conf,
    input wire first_valid,
    input wire [`RRM_CTX_W-1:0] first_ctx,
    input wire [`RRM_OFFSETS_W-1:0] first_offsets,
    input wire [`RRM_INTERP_T_W-1:0] interp_weight,
    input wire [`RRM_HC_OFFSETS_W-1:0] nbr_offsets,
    input wire extrap,
    input wire [`RRM_LEVELS-1:0] pt_levels,
    input wire [`RRM_OFFSETS_W-1:0] level_low,
    input wire [`RRM_OFFSETS_W-1:0] level_high,
    input wire cnt_pred_clamp,
    input wire upd_valid,
    input wire upd_ready,
    input wire [`RRM_DIE_W+`RRM_BLOCK_W+`RRM_ZONE_W+`RRM_PT_W+`RRM_LEVELS+`RRM_HC_OFFSETS_W+`RRM_BLKGEN_W-1:0] upd_payload,
    input wire s_erase_valid,
    input wire s_erase_ready,
    input wire [`RRM_ERASE_W-1:0] s_erase_data,
    input wire cache_ready,
    input wire sweeping,
    input wire pipe_tag_wr_en,
    input wire pipe_gen_wr_en,
    input wire tag_b_rd_en,
    input wire gen_b_rd_en,
    input wire gen_wr_en,
    input wire [`RRM_HC_GEN_INDEX_W-1:0] gen_wr_addr,
    input wire [`RRM_BLKGEN_W-1:0] gen_wr_data,
    input wire queue_in_ready,
    input wire update_compare,
    input wire [`RRM_HC_GEN_INDEX_W-1:0] update_gen_index,
    input wire [`RRM_BLKGEN_W-1:0] update_gen,
    input wire cnt_hit,
    input wire cnt_miss,
    input wire cnt_member_hit,
    input wire cnt_member_miss,
    input wire cnt_parity,
    input wire lookup_parity_valid,
    input wire [`RRM_HC_KEY_W-1:0] lookup_parity_key,
    input wire [`RRM_CTX_W-1:0] lookup_parity_ctx,
    input wire nbr_parity_valid,
    input wire [`RRM_HC_KEY_W-1:0] nbr_parity_key,
    input wire [`RRM_CTX_W-1:0] nbr_parity_ctx,
    input wire update_parity_valid
);

  wire member_result = (result_ctx >= CTX_COUNT);

  localparam integer TERM_W = `RRM_TEMP_TERMS_W / `RRM_LEVELS;

  function automatic int level_value(input [`RRM_OFFSETS_W-1:0] a, input int level);
    level_value = $signed(a[level*`RRM_OFS_W+:`RRM_OFS_W]);
  endfunction

  function automatic int entry_value(input [`RRM_HC_OFFSETS_W-1:0] a, input int level);
    entry_value = $signed(a[level*`RRM_HC_OFS_W+:`RRM_HC_OFS_W]);
  endfunction

  function automatic int term_value(input [`RRM_TEMP_TERMS_W-1:0] a, input int level);
    term_value = $signed(a[level*TERM_W+:TERM_W]);
  endfunction

  // The entry plus the term, every level of the page type clamped to its
  // legal range, and the other levels cut to 7 bits.
  function automatic [`RRM_OFFSETS_W-1:0] clamp_levels(
      input [`RRM_HC_OFFSETS_W-1:0] a, input [`RRM_TEMP_TERMS_W-1:0] terms,
      input [`RRM_LEVELS-1:0] levels, input [`RRM_OFFSETS_W-1:0] low,
      input [`RRM_OFFSETS_W-1:0] high);
    for (int level = 0; level < `RRM_LEVELS; level++) begin
      int value = entry_value(a, level) + term_value(terms, level);
      clamp_levels[level*`RRM_OFS_W+:`RRM_OFS_W] = value[`RRM_OFS_W-1:0];
      if (levels[level]) begin
        if (value < level_value(low, level)) begin
          clamp_levels[level*`RRM_OFS_W+:`RRM_OFS_W] = low[level*`RRM_OFS_W+:`RRM_OFS_W];
        end else if (value > level_value(high, level)) begin
          clamp_levels[level*`RRM_OFS_W+:`RRM_OFS_W] = high[level*`RRM_OFS_W+:`RRM_OFS_W];
        end
      end
    end
  endfunction

  // Some level of the page type, entry plus term, lies outside its legal range.
  function automatic bit any_outside(input [`RRM_HC_OFFSETS_W-1:0] a,
                                     input [`RRM_TEMP_TERMS_W-1:0] terms,
                                     input [`RRM_LEVELS-1:0] levels, input [`RRM_OFFSETS_W-1:0] low,
                                     input [`RRM_OFFSETS_W-1:0] high);
    any_outside = 1'b0;
    for (int level = 0; level < `RRM_LEVELS; level++) begin
      int value = entry_value(a, level) + term_value(terms, level);
      if (levels[level] && (value < level_value(
              low, level
          ) || value > level_value(
              high, level
          ))) begin
        any_outside = 1'b1;
      end
    end
  endfunction

  // A first read with no level of the page type outside its range.
  function automatic bit first_inside(input [`RRM_OFFSETS_W-1:0] a, input [`RRM_LEVELS-1:0] levels,
                                      input [`RRM_OFFSETS_W-1:0] low,
                                      input [`RRM_OFFSETS_W-1:0] high);
    first_inside = 1'b1;
    for (int level = 0; level < `RRM_LEVELS; level++) begin
      int value = level_value(a, level);
      if (levels[level] && (value < level_value(
              low, level
          ) || value > level_value(
              high, level
          ))) begin
        first_inside = 1'b0;
      end
    end
  endfunction

  // Every level of the page type either sits at one of its bounds, or less
  // its term lies between z and n when interpolating, or on the far side of z
  // from n when extrapolating.
  function automatic bit levels_predicted(
      input [`RRM_OFFSETS_W-1:0] a, input [`RRM_HC_OFFSETS_W-1:0] zone,
      input [`RRM_HC_OFFSETS_W-1:0] nbr, input [`RRM_TEMP_TERMS_W-1:0] terms, input bit away,
      input [`RRM_LEVELS-1:0] levels, input [`RRM_OFFSETS_W-1:0] low,
      input [`RRM_OFFSETS_W-1:0] high);
    levels_predicted = 1'b1;
    for (int level = 0; level < `RRM_LEVELS; level++) begin
      int value = level_value(a, level);
      int moved = value - term_value(terms, level);
      int z = entry_value(zone, level);
      int n = entry_value(nbr, level);
      bit at_bound = value == level_value(low, level) || value == level_value(high, level);
      bit placed = away ? ((moved - z) * (n - z) <= 0) :
          (moved >= ((z < n) ? z : n) && moved <= ((z > n) ? z : n));
      if (levels[level] && !at_bound && !placed) levels_predicted = 1'b0;
    end
  endfunction

  // LOOKUP LATENCY
  a_result_after_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |-> ##2 result_valid);

  a_result_has_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> $past(lookup_valid, 2));

  a_result_echo :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> result_ctx == $past(
      lookup_ctx, 2
  ) && result_gen == $past(
      lookup_gen, 2
  ) && result_die == $past(
      lookup_die, 2
  ) && result_pt == $past(
      lookup_pt, 2
  ) && result_host == $past(
      lookup_host, 2
  ) && result_cwmask == $past(
      lookup_cwmask, 2
  ));

  a_miss_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && !result_hit |-> result_offsets == 120'd0 && result_conf == 4'd0);

  // EVENT PULSES
  a_hit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_hit == (result_valid && !member_result && result_hit));

  a_miss_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_miss == (result_valid && !member_result && !result_hit));

  a_member_hit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_member_hit == (result_valid && member_result && result_hit));

  a_member_miss_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_member_miss == (result_valid && member_result && !result_hit));

  a_parity_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_parity == (lookup_parity_valid || nbr_parity_valid || update_parity_valid));

  // A lookup's parity event names that lookup, which left two cycles earlier.
  a_lookup_parity_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_parity_valid |-> result_valid && lookup_parity_ctx == result_ctx &&
      lookup_parity_key[`RRM_HC_KEY_W-1-:`RRM_DIE_W] == result_die);

  // A neighbour's parity event carries the neighbour's zone and the lookup's context.
  a_nbr_parity_key :
  assert property (@(posedge clk) disable iff (!rst_n) nbr_parity_valid |-> result_valid && $past(
      lookup_nbr_valid, 2
  ) && nbr_parity_ctx == result_ctx && nbr_parity_key[`RRM_HC_KEY_W-1-:`RRM_DIE_W] == result_die &&
      nbr_parity_key[`RRM_ZONE_W-1:0] == $past(
      lookup_nbr_zone, 2
  ));

  c_nbr_and_zone_parity :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_parity_valid && nbr_parity_valid);

  // NEIGHBOUR ZONE
  a_nbr_adjacent :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid && lookup_nbr_valid |->
      ({1'b0, lookup_nbr_zone} == {1'b0, lookup_zone} + 3'd1) ||
      ({1'b0, lookup_zone} == {1'b0, lookup_nbr_zone} + 3'd1));

  // FIRST READ OFFSETS
  a_first_after_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |=> first_valid && first_ctx == $past(
      result_ctx
  ));

  a_first_has_result :
  assert property (@(posedge clk) disable iff (!rst_n) first_valid |-> $past(result_valid));

  // The first read with no move, of the result as it stands and of a miss.
  wire [`RRM_OFFSETS_W-1:0] first_unmoved = clamp_levels(
      result_offsets, result_temp, pt_levels, level_low, level_high
  );
  wire [`RRM_OFFSETS_W-1:0] first_of_miss = clamp_levels(
      {`RRM_HC_OFFSETS_W{1'b0}}, result_temp, pt_levels, level_low, level_high
  );

  // Without a neighbour the weight is zero as well. Both conditions are kept
  // so that a weight that leaks past its gate still fails.
  a_first_unweighted :
  assert property (@(posedge clk) disable iff (!rst_n) first_valid && (!$past(
      lookup_nbr_valid, 3
  ) || $past(
      interp_weight
  ) == 0) |-> first_offsets == $past(
      first_unmoved
  ));

  a_first_miss_term :
  assert property (@(posedge clk) disable iff (!rst_n) first_valid && !$past(
      result_hit
  ) |-> first_offsets == $past(
      first_of_miss
  ));

  a_first_predicted :
  assert property (@(posedge clk) disable iff (!rst_n) first_valid && $past(
      interp_weight
  ) != 0 |-> levels_predicted(
      first_offsets,
      $past(
          result_offsets
      ),
      $past(
          nbr_offsets
      ),
      $past(
          result_temp
      ),
      $past(
          extrap
      ),
      $past(
          pt_levels
      ),
      $past(
          level_low
      ),
      $past(
          level_high)
  ));

  // A clamp leaves a level at a bound, and a range that holds every value
  // of the page type means no clamp.
  a_pred_clamp_with_first :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_pred_clamp |-> first_valid);

  wire unmoved_outside = any_outside(result_offsets, result_temp, pt_levels, level_low, level_high);

  a_pred_clamp_unweighted :
  assert property (@(posedge clk) disable iff (!rst_n) first_valid && $past(
      interp_weight
  ) == 0 |-> cnt_pred_clamp == $past(
      unmoved_outside
  ));

  a_first_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) first_valid && !cnt_pred_clamp |-> first_inside(
      first_offsets, $past(pt_levels), $past(level_low), $past(level_high)
  ));

  // Every term is the coefficient of the lookup's bank times its delta, over
  // 64, rounded half away from zero and saturated, as the coefficients stood
  // in the cycle of the lookup.
  function automatic [`RRM_TEMP_TERMS_W-1:0] expected_terms(
      input [2*`RRM_LEVELS*`RRM_TEMP_COEF_W-1:0] coef, input bit bank,
      input [`RRM_TEMP_DELTA_W-1:0] delta);
    for (int level = 0; level < `RRM_LEVELS; level++) begin
      int entry = bank ? level + `RRM_LEVELS : level;
      int product = $signed(coef[entry*`RRM_TEMP_COEF_W+:`RRM_TEMP_COEF_W]) * $signed(delta);
      int magnitude = ((product < 0 ? -product : product) + 32) / 64;
      int term = product < 0 ? -magnitude : magnitude;
      if (term > 63) term = 63;
      if (term < -64) term = -64;
      expected_terms[level*TERM_W+:TERM_W] = term[TERM_W-1:0];
    end
  endfunction

  a_term_exact :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> result_temp == expected_terms(
      $past(temp_coef, 2), $past(lookup_bank, 2), $past(lookup_temp_delta, 2)
  ));

  c_member_lookup :
  cover property (@(posedge clk) disable iff (!rst_n) result_valid && member_result);

  c_both_parity :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_parity_valid && update_parity_valid);

  // INPUT HANDSHAKES
  a_upd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_valid && !upd_ready |=> upd_valid && $stable(
      upd_payload
  ));

  a_erase_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_erase_valid && !s_erase_ready |=> s_erase_valid && $stable(
      s_erase_data
  ));

  a_one_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(upd_valid && upd_ready && s_erase_valid && s_erase_ready));

  // RESET SWEEP
  a_ready_is_sweep_end :
  assert property (@(posedge clk) disable iff (!rst_n) cache_ready == !sweeping);

  a_ready_holds :
  assert property (@(posedge clk) disable iff (!rst_n) cache_ready |=> cache_ready);

  a_no_accept_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cache_ready |-> !upd_ready && !s_erase_ready);

  a_no_lookup_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) !cache_ready |-> !lookup_valid);

  a_no_pipe_write_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweeping |-> !pipe_tag_wr_en && !pipe_gen_wr_en);

  // OP QUEUE
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (upd_valid && upd_ready) || (s_erase_valid && s_erase_ready) |-> queue_in_ready);

  // ERASE ORDER
  // The bump reads its generation two cycles before the write, and the four
  // zone sets of its erase are read in the four cycles before that.
  reg [6:1] tag_read_past;
  reg [2:1] gen_read_past;

  always @(posedge clk) begin
    tag_read_past <= {tag_read_past[5:1], tag_b_rd_en};
    gen_read_past <= {gen_read_past[1], gen_b_rd_en};
  end

  a_generation_bump_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_gen_wr_en |-> gen_read_past[2] && (tag_read_past[6:2] == 5'b11110));

  // GENERATION SHADOW
  // An update compares against the newest generation of its block, including
  // a bump that is being written in the same cycle.
  reg [`RRM_BLKGEN_W-1:0] generation_shadow[0:`RRM_HC_GEN_ENTRIES-1];

  always @(posedge clk) begin
    if (gen_wr_en) begin
      generation_shadow[gen_wr_addr] <= gen_wr_data;
    end
  end

  wire [`RRM_BLKGEN_W-1:0] newest_generation = (gen_wr_en && (gen_wr_addr == update_gen_index)) ? gen_wr_data :
      generation_shadow[update_gen_index];

  a_no_generation_hazard :
  assert property (@(posedge clk) disable iff (!rst_n || sweeping)
      update_compare |-> update_gen == newest_generation);

endmodule

bind rrm_hcache rrm_hcache_checker #(
    .CTX_COUNT(CTX_COUNT)
) u_rrm_hcache_checker (
    .clk(clk),
    .rst_n(rst_n),
    .lookup_valid(lookup_valid),
    .lookup_ctx(lookup_ctx),
    .lookup_gen(lookup_gen),
    .lookup_die(lookup_die),
    .lookup_pt(lookup_pt),
    .lookup_host(lookup_host),
    .lookup_cwmask(lookup_cwmask),
    .lookup_zone(lookup_zone),
    .lookup_nbr_valid(lookup_nbr_valid),
    .lookup_nbr_zone(lookup_nbr_zone),
    .lookup_temp_delta(lookup_temp_delta),
    .lookup_bank(lookup_bank),
    .temp_coef(u_lookup.coef),
    .result_valid(result_valid),
    .result_ctx(result_ctx),
    .result_gen(result_gen),
    .result_die(result_die),
    .result_host(result_host),
    .result_pt(result_pt),
    .result_cwmask(result_cwmask),
    .result_hit(result_hit),
    .result_offsets(result_offsets),
    .result_temp(result_temp),
    .result_conf(result_conf),
    .first_valid(first_valid),
    .first_ctx(first_ctx),
    .first_offsets(first_offsets),
    .interp_weight(u_lookup.interp_weight),
    .nbr_offsets(u_lookup.nbr_offsets_reg),
    .extrap(u_lookup.extrap_reg),
    .pt_levels(u_lookup.pt_levels_reg),
    .level_low(u_lookup.level_low_reg),
    .level_high(u_lookup.level_high_reg),
    .cnt_pred_clamp(cnt_pred_clamp),
    .upd_valid(upd_valid),
    .upd_ready(upd_ready),
    .upd_payload({upd_die, upd_block, upd_zone, upd_pt, upd_levels, upd_offsets, upd_blkgen}),
    .s_erase_valid(s_erase_valid),
    .s_erase_ready(s_erase_ready),
    .s_erase_data(s_erase_data),
    .cache_ready(cache_ready),
    .sweeping(sweeping_reg),
    .pipe_tag_wr_en(pipe_tag_wr_en),
    .pipe_gen_wr_en(pipe_gen_wr_en),
    .tag_b_rd_en(tag_b_rd_en),
    .gen_b_rd_en(gen_b_rd_en),
    .gen_wr_en(gen_wr_en),
    .gen_wr_addr(gen_wr_addr),
    .gen_wr_data(gen_wr_data),
    .queue_in_ready(u_update.queue_in_ready),
    .update_compare(u_update.is_update),
    .update_gen_index(u_update.c_gen_index_reg),
    .update_gen(u_update.gen_now),
    .cnt_hit(cnt_hit),
    .cnt_miss(cnt_miss),
    .cnt_member_hit(cnt_member_hit),
    .cnt_member_miss(cnt_member_miss),
    .cnt_parity(cnt_parity),
    .lookup_parity_valid(lookup_parity_valid),
    .lookup_parity_key(lookup_parity_key),
    .lookup_parity_ctx(lookup_parity_ctx),
    .nbr_parity_valid(nbr_parity_valid),
    .nbr_parity_key(nbr_parity_key),
    .nbr_parity_ctx(nbr_parity_ctx),
    .update_parity_valid(update_parity_valid)
);
