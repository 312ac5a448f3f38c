// Handshake, burst and slot-ownership checks for the soft path.
module rrm_soft_checker #(
    parameter integer SLOTS = 8
) (
    input wire             clk,
    input wire             rst_n,
    input wire             s_sense_tready,
    input wire             m_llr_tvalid,
    input wire             m_llr_tready,
    input wire [    255:0] m_llr_tdata,
    input wire [     95:0] m_llr_tuser,
    input wire             m_llr_tlast,
    input wire             sfev_valid,
    input wire             sfev_ready,
    input wire [      8:0] sfev_ctx,
    input wire [      3:0] sfev_gen,
    input wire [      1:0] sfev_kind,
    input wire [     11:0] sfev_slots,
    input wire [     15:0] sfev_slot_gens,
    input wire             axc0_arvalid,
    input wire             axc0_arready,
    input wire [     47:0] axc0_araddr,
    input wire [      7:0] axc0_arlen,
    input wire             axc0_rready,
    input wire [SLOTS-1:0] bank_wr_en,
    input wire [SLOTS-1:0] slot_read_owner,
    input wire [SLOTS-1:0] slot_refining,
    input wire             line_push,
    input wire             line_room,
    input wire             offer_valid,
    input wire             offer_take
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

endmodule

bind rrm_soft rrm_soft_checker #(
    .SLOTS(SLOTS)
) u_rrm_soft_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_sense_tready (s_sense_tready),
    .m_llr_tvalid   (m_llr_tvalid),
    .m_llr_tready   (m_llr_tready),
    .m_llr_tdata    (m_llr_tdata),
    .m_llr_tuser    (m_llr_tuser),
    .m_llr_tlast    (m_llr_tlast),
    .sfev_valid     (sfev_valid),
    .sfev_ready     (sfev_ready),
    .sfev_ctx       (sfev_ctx),
    .sfev_gen       (sfev_gen),
    .sfev_kind      (sfev_kind),
    .sfev_slots     (sfev_slots),
    .sfev_slot_gens (sfev_slot_gens),
    .axc0_arvalid   (axc0_arvalid),
    .axc0_arready   (axc0_arready),
    .axc0_araddr    (axc0_araddr),
    .axc0_arlen     (axc0_arlen),
    .axc0_rready    (axc0_rready),
    .bank_wr_en     (bank_wr_en),
    .slot_read_owner(slot_read_owner),
    .slot_refining  (slot_refining),
    .line_push      (u_readout.inflight_reg),
    .line_room      (u_readout.lq_in_ready),
    .offer_valid    (offer_valid),
    .offer_take     (offer_take)
);
