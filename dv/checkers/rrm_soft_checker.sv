// Handshake, burst and slot-ownership checks for the soft path.
module rrm_soft_checker #(
    parameter integer SLOTS = 8
) (
    input wire               clk,
    input wire               rst_n,
    input wire               s_sense_tvalid,
    input wire               s_sense_tready,
    input wire [       15:0] s_sense_tuser,
    input wire               s_sense_tlast,
    input wire               m_llr_tvalid,
    input wire               m_llr_tready,
    input wire [      255:0] m_llr_tdata,
    input wire [       95:0] m_llr_tuser,
    input wire               m_llr_tlast,
    input wire               sfev_valid,
    input wire               sfev_ready,
    input wire [        8:0] sfev_ctx,
    input wire [        3:0] sfev_gen,
    input wire [        1:0] sfev_kind,
    input wire [       11:0] sfev_slots,
    input wire [       15:0] sfev_slot_gens,
    input wire               axc0_arvalid,
    input wire               axc0_arready,
    input wire [       47:0] axc0_araddr,
    input wire [        7:0] axc0_arlen,
    input wire               axc0_rready,
    input wire [  SLOTS-1:0] bank_wr_en,
    input wire [      767:0] bank_wr_data,
    input wire [  SLOTS-1:0] slot_collect,
    input wire [3*SLOTS-1:0] slot_senses,
    input wire [4*SLOTS-1:0] slot_gen,
    input wire               sense_take,
    input wire               sense_write,
    input wire               sense_first_beat,
    input wire [        2:0] sense_slot,
    input wire [        2:0] sense_index,
    input wire [      255:0] sense_data,
    input wire               sense_length_error,
    input wire               sense_error,
    input wire               pkt_end_valid,
    input wire               pkt_end_bad,
    input wire [  SLOTS-1:0] slot_read_owner,
    input wire [  SLOTS-1:0] slot_refining,
    input wire               line_push,
    input wire               line_room,
    input wire               offer_valid,
    input wire               offer_take,
    input wire               refine_request,
    input wire [  SLOTS-1:0] refine_hit,
    input wire [  SLOTS-1:0] refine_waiting,
    input wire [  SLOTS-1:0] refine_running,
    input wire [  SLOTS-1:0] readout_busy,
    input wire [  SLOTS-1:0] readout_start,
    input wire [  SLOTS-1:0] slot_refine_wait,
    input wire               rf_pick_valid,
    input wire [  SLOTS-1:0] rf_pick_slots,
    input wire               r_fire,
    input wire               r_last,
    input wire [        1:0] r_resp,
    input wire               axi_error,
    input wire               r_stop,
    input wire               r_line_open,
    input wire               count_valid,
    input wire [        8:0] count_cells       [8],
    input wire [        8:0] count_ones        [8]
);

  // READY IN RESET
  a_sense_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_sense_tready);

  a_llr_idle_after_reset :
  assert property (@(posedge clk) !rst_n |=> !m_llr_tvalid);

  a_event_idle_after_reset :
  assert property (@(posedge clk) !rst_n |=> !sfev_valid);

  a_ar_idle_after_reset :
  assert property (@(posedge clk) !rst_n |=> !axc0_arvalid && !axc0_rready);

  // HANDSHAKES
  a_llr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_llr_tvalid && !m_llr_tready |=> m_llr_tvalid && $stable(
      m_llr_tdata
  ) && $stable(
      m_llr_tuser
  ) && $stable(
      m_llr_tlast
  ));

  a_event_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sfev_valid && !sfev_ready |=> sfev_valid && $stable(
      sfev_ctx
  ) && $stable(
      sfev_gen
  ) && $stable(
      sfev_kind
  ) && $stable(
      sfev_slots
  ) && $stable(
      sfev_slot_gens
  ));

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      axc0_arvalid && !axc0_arready |=> axc0_arvalid && $stable(
      axc0_araddr
  ) && $stable(
      axc0_arlen
  ));

  // BURSTS
  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) axc0_arvalid |-> axc0_araddr[4:0] == 5'd0);

  a_ar_within_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      axc0_arvalid |-> ({1'b0, axc0_araddr[11:0]} + {axc0_arlen, 5'd0} + 13'd32) <= 13'h1000);

  // SLOT BANKS
  a_one_bank_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_wr_en));

  a_one_read_owner :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_read_owner & slot_refining) == '0);

  // The read credit keeps room in the line queue for every returning line.
  a_line_room :
  assert property (@(posedge clk) disable iff (!rst_n) line_push |-> line_room);

  // A grant is taken only while the wait list offers it.
  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) offer_take |-> offer_valid);

  // SENSE INDICES
  // Kept here from the packets that the combiner takes: the indices seen, the
  // number of packets taken in the slot's current grant, and whether one of
  // them had the wrong length. A short packet leaves lines of the previous
  // owner behind, which is harmless because its slot has failed.
  logic [      7:0] seen_model        [SLOTS];
  logic [      3:0] taken_model       [SLOTS];
  logic [SLOTS-1:0] length_model;
  logic [      2:0] take_senses;
  logic             take_repeat;
  logic             take_over;
  logic             take_first;
  logic             packet_index_bad;
  logic             packet_first;
  logic             take_delayed;
  logic [      2:0] take_slot_delayed;
  logic [      1:0] packet_errors;

  assign take_senses = slot_senses[3*sense_slot+:3];
  assign take_over   = sense_index >= take_senses;
  assign take_repeat = !take_over && seen_model[sense_slot][sense_index];
  assign take_first  = taken_model[sense_slot] == 4'd0;

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (!rst_n || !slot_collect[s]) begin
        seen_model[s]   <= '0;
        taken_model[s]  <= '0;
        length_model[s] <= 1'b0;
      end else begin
        if (sense_take && (sense_slot == 3'(s))) begin
          if (!take_over) seen_model[s][sense_index] <= 1'b1;
          taken_model[s] <= taken_model[s] + 4'd1;
        end
        if (sense_length_error && (sense_slot == 3'(s))) length_model[s] <= 1'b1;
      end
    end
    if (sense_take) begin
      packet_index_bad <= take_over || take_repeat;
      packet_first     <= take_first;
    end
    take_delayed      <= rst_n && sense_take;
    take_slot_delayed <= sense_slot;
    if (!rst_n) begin
      packet_errors <= '0;
    end else if (take_delayed) begin
      packet_errors <= {1'b0, sense_error};
    end else if (sense_error && (packet_errors != 2'd3)) begin
      packet_errors <= packet_errors + 2'd1;
    end
  end

  // A repeated or out-of-range index fails the slot with one sense error.
  a_bad_index_error :
  assert property (@(posedge clk) disable iff (!rst_n) sense_take && (take_over || take_repeat) |=> sense_error);

  a_bad_index_end :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_end_valid && packet_index_bad |-> pkt_end_bad);

  a_one_error_per_packet :
  assert property (@(posedge clk) disable iff (!rst_n) sense_error && !take_delayed |-> packet_errors == 2'd0);

  // BIN WRITES
  // The beats of the last two cycles, from the packet headers on s_sense. A bin
  // write names one slot, comes from a recent beat for that slot, and that beat's
  // generation is the slot's generation when the write lands.
  logic       beat;
  logic       in_packet;
  logic [2:0] packet_slot;
  logic [3:0] packet_gen;
  logic [2:0] beat_slot;
  logic [3:0] beat_gen;
  logic [1:0] recent_valid;
  logic [2:0] recent_slot   [2];
  logic [3:0] recent_gen    [2];
  logic       write_owned;
  logic       write_current;

  assign beat      = s_sense_tvalid && s_sense_tready;
  assign beat_slot = in_packet ? packet_slot : s_sense_tuser[2:0];
  assign beat_gen  = in_packet ? packet_gen : s_sense_tuser[6:3];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet    <= 1'b0;
      recent_valid <= '0;
    end else begin
      if (beat) begin
        in_packet   <= !s_sense_tlast;
        packet_slot <= beat_slot;
        packet_gen  <= beat_gen;
      end
      recent_valid <= {recent_valid[0], beat};
    end
    recent_slot[0] <= beat_slot;
    recent_gen[0]  <= beat_gen;
    recent_slot[1] <= recent_slot[0];
    recent_gen[1]  <= recent_gen[0];
  end

  always_comb begin
    write_owned = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      if (bank_wr_en[s] && !((recent_valid[0] && (recent_slot[0] == 3'(s)) &&
                              (recent_gen[0] == slot_gen[4*s+:4])) ||
                             (recent_valid[1] && (recent_slot[1] == 3'(s)) &&
                              (recent_gen[1] == slot_gen[4*s+:4])))) begin
        write_owned = 1'b0;
      end
    end
  end

  a_write_present_gen :
  assert property (@(posedge clk) disable iff (!rst_n) write_owned);

  // The write stage holds the beat taken two cycles ago.
  assign write_current = recent_gen[1] == slot_gen[4*recent_slot[1]+:4];

  // The first packet of a grant writes its own bits and nothing else, unless its
  // slot was released as it was taken, and no bin ever counts more senses than
  // its slot has taken.
  logic         first_write;
  logic [255:0] first_data;
  logic         first_mismatch;
  logic         bin_over;
  logic [  3:0] write_taken;

  always_ff @(posedge clk) begin
    first_write <= rst_n && sense_write && (sense_first_beat ? take_first : packet_first);
    first_data  <= sense_data;
  end

  always_comb begin
    first_mismatch = 1'b0;
    bin_over = 1'b0;
    write_taken = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (bank_wr_en[s]) write_taken = taken_model[s];
    end
    for (int b = 0; b < 256; b++) begin
      if (bank_wr_data[3*b+:3] != {2'b00, first_data[b]}) first_mismatch = 1'b1;
      if ({1'b0, bank_wr_data[3*b+:3]} > write_taken) bin_over = 1'b1;
    end
  end

  a_first_packet_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_write && write_current |-> (bank_wr_en != '0) && !first_mismatch);

  a_bins_within_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((bank_wr_en & ~length_model) != '0) |-> !bin_over);

  c_first_not_index_0 :
  cover property (@(posedge clk) disable iff (!rst_n) sense_take && take_first && (sense_index != 3'd0));

  c_repeat_index :
  cover property (@(posedge clk) disable iff (!rst_n) sense_take && take_repeat);

  c_index_over :
  cover property (@(posedge clk) disable iff (!rst_n) sense_take && take_over);

  c_take_behind_take :
  cover property (@(posedge clk) disable iff (!rst_n)
      sense_take && take_delayed && (sense_slot == take_slot_delayed));

  c_bad_index_and_length :
  cover property (@(posedge clk) disable iff (!rst_n)
      sense_length_error && (sense_first_beat ? (take_over || take_repeat) : packet_index_bad));

  // REFINEMENT READ-BACK
  // The count never stalls, so a beat that is not drained must have a line of
  // its codeword to pair with.
  a_beat_has_line :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire && !r_stop |-> r_line_open);

  // AXI ERRORS
  // The checker keeps its own flag of a burst with an error beat. Every such
  // burst pulses the error count once, in the cycle after its last beat, and
  // nothing else does.
  logic burst_failed;
  logic burst_ends_failed;

  assign burst_ends_failed = r_fire && r_last && (burst_failed || (r_resp != 2'b00));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_failed <= 1'b0;
    end else if (r_fire) begin
      burst_failed <= !r_last && (burst_failed || (r_resp != 2'b00));
    end
  end

  a_axi_error_once_per_burst :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> axi_error == $past(burst_ends_failed));

  c_error_beats_in_one_burst :
  cover property (@(posedge clk) disable iff (!rst_n) r_fire && burst_failed && (r_resp != 2'b00));

  c_error_bursts_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) axi_error && burst_ends_failed);

  // Every counted beat spreads its 256 cells over the bins.
  logic [11:0] beat_cells_sum;
  logic        beat_ones_over;
  always_comb begin
    beat_cells_sum = '0;
    beat_ones_over = 1'b0;
    for (int b = 0; b < 8; b++) begin
      beat_cells_sum = beat_cells_sum + 12'(count_cells[b]);
      if (count_ones[b] > count_cells[b]) beat_ones_over = 1'b1;
    end
  end

  a_beat_cells :
  assert property (@(posedge clk) disable iff (!rst_n) count_valid |-> beat_cells_sum == 12'd256);

  a_beat_ones :
  assert property (@(posedge clk) disable iff (!rst_n) count_valid |-> !beat_ones_over);

  // REFINE ORDER
  // Each slot is stamped with the number of its REFINE, and the engine takes
  // a job only when no waiting slot carries an earlier stamp.
  // A REFINE moves a slot into the wait unless it already waits or is
  // refined, or its codeword is on its way out on m_llr, which frees it.
  logic [SLOTS-1:0] refine_enter;
  assign refine_enter = refine_hit & ~refine_waiting & ~refine_running & ~readout_busy & ~readout_start;

  logic [31:0] refine_count;
  logic [31:0] refine_stamp  [SLOTS];
  logic [31:0] pick_stamp;
  logic        pick_found;
  logic        pick_mixed;
  logic        older_waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refine_count <= '0;
    end else if (refine_request) begin
      refine_count <= refine_count + 32'd1;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (refine_enter[s]) refine_stamp[s] <= refine_count;
    end
  end

  always_comb begin
    pick_stamp = '0;
    pick_found = 1'b0;
    pick_mixed = 1'b0;
    older_waiting = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (rf_pick_slots[s]) begin
        if (pick_found && (refine_stamp[s] != pick_stamp)) pick_mixed = 1'b1;
        pick_stamp = refine_stamp[s];
        pick_found = 1'b1;
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_refine_wait[s] && (refine_stamp[s] < pick_stamp)) older_waiting = 1'b1;
    end
  end

  a_pick_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      rf_pick_valid |-> pick_found && ((rf_pick_slots & ~slot_refine_wait) == '0));

  a_pick_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) rf_pick_valid |-> !pick_mixed);

  a_pick_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) rf_pick_valid |-> !older_waiting);

endmodule

bind rrm_soft rrm_soft_checker #(
    .SLOTS(SLOTS)
) u_rrm_soft_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_sense_tvalid    (s_sense_tvalid),
    .s_sense_tready    (s_sense_tready),
    .s_sense_tuser     (s_sense_tuser),
    .s_sense_tlast     (s_sense_tlast),
    .m_llr_tvalid      (m_llr_tvalid),
    .m_llr_tready      (m_llr_tready),
    .m_llr_tdata       (m_llr_tdata),
    .m_llr_tuser       (m_llr_tuser),
    .m_llr_tlast       (m_llr_tlast),
    .sfev_valid        (sfev_valid),
    .sfev_ready        (sfev_ready),
    .sfev_ctx          (sfev_ctx),
    .sfev_gen          (sfev_gen),
    .sfev_kind         (sfev_kind),
    .sfev_slots        (sfev_slots),
    .sfev_slot_gens    (sfev_slot_gens),
    .axc0_arvalid      (axc0_arvalid),
    .axc0_arready      (axc0_arready),
    .axc0_araddr       (axc0_araddr),
    .axc0_arlen        (axc0_arlen),
    .axc0_rready       (axc0_rready),
    .bank_wr_en        (bank_wr_en),
    .bank_wr_data      (bank_wr_data),
    .slot_collect      (slot_collect),
    .slot_senses       (slot_senses),
    .slot_gen          (slot_gen),
    .sense_take        (u_combine.take_first),
    .sense_write       (u_combine.write_now),
    .sense_first_beat  (u_combine.s1_first_reg),
    .sense_slot        (u_combine.s1_slot_reg),
    .sense_index       (u_combine.s1_index_reg),
    .sense_data        (u_combine.s1_data_reg),
    .sense_length_error(u_combine.length_error),
    .sense_error       (sense_error_valid),
    .pkt_end_valid     (pkt_end_valid),
    .pkt_end_bad       (pkt_end_bad),
    .slot_read_owner   (slot_read_owner),
    .slot_refining     (slot_refining),
    .line_push         (u_readout.inflight_reg),
    .line_room         (u_readout.lq_in_ready),
    .offer_valid       (offer_valid),
    .offer_take        (offer_take),
    .refine_request    (u_slots.req_refine),
    .refine_hit        (u_slots.refine_hit),
    .refine_waiting    (u_slots.is_refine_wait),
    .refine_running    (u_slots.is_refining),
    .readout_busy      (u_slots.is_reading),
    .readout_start     (u_slots.ro_start_hit),
    .slot_refine_wait  (slot_refine_wait),
    .rf_pick_valid     (rf_pick_valid),
    .rf_pick_slots     (rf_pick_slots),
    .r_fire            (u_refine.r_fire),
    .r_last            (axc0_rlast),
    .r_resp            (axc0_rresp),
    .axi_error         (cnt_axi_error),
    .r_stop            (u_refine.stop_reg),
    .r_line_open       (u_refine.r_active_reg),
    .count_valid       (u_refine.u_count.beat_valid_reg),
    .count_cells       (u_refine.u_count.beat_cells_reg),
    .count_ones        (u_refine.u_count.beat_ones_reg)
);
