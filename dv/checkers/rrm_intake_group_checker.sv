// Packet, group and slot invariants of multi-plane intake, with their cover points.
`include "rrm_widths.vh"

module rrm_intake_group_checker (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        transfer,
    input wire                        last,
    input wire                        read_taken,
    input wire [      `RRM_REQ_W-1:0] request,
    input wire                        bank,
    input wire                        cfg_plane_independent,
    input wire                        grp_free_valid,
    input wire [      `RRM_GRP_W-1:0] grp_free_slot,
    input wire                        lookup_grp,
    input wire [      `RRM_GRP_W-1:0] lookup_grp_slot,
    input wire [`RRM_GRP_PLACE_W-1:0] lookup_grp_place,
    input wire                        grp_close_valid,
    input wire [      `RRM_GRP_W-1:0] grp_close_slot,
    input wire                        slots_held,
    input wire                        cnt_plane_single,
    input wire                        opening,
    input wire                        joining,
    input wire                        single,
    input wire                        closing,
    input wire                        first_read,
    input wire                        later_read,
    input wire                        slot_free,
    input wire                        gap_end,
    input wire                        open_reg,
    input wire                        packet_reg,
    input wire                        read_seen_reg,
    input wire [      `RRM_GRP_W-1:0] new_slot,
    input wire [      `RRM_GRP_W-1:0] group_slot_reg,
    input wire [`RRM_GRP_PLACE_W-1:0] members_reg,
    input wire [      `RRM_DIE_W-1:0] group_die_reg,
    input wire [       `RRM_WL_W-1:0] group_wl_reg,
    input wire [       `RRM_PT_W-1:0] group_pt_reg,
    input wire                        group_host_reg,
    input wire                        group_bank_reg,
    input wire [     `RRM_PLANES-1:0] plane_mask_reg,
    input wire [    `RRM_GRP_W:0]     fresh_reg,
    input wire [    `RRM_GRP_W:0]     held_reg,
    input wire [    `RRM_GRP_W:0]     returned_level,
    input wire                        returned_in_ready
);

  `include "rrm_defs.vh"

  localparam integer SLOTS = RRM_GRP_SLOTS;
  localparam integer COUNT_W = RRM_GRP_W + 1;
  localparam integer STAMP_W = 32;

  // SLOT MIRROR
  // Each slot is free, open or closed and waiting for its free. A stamp keeps the cycle of the
  // last member lookup of each slot.
  reg [        SLOTS-1:0] held_model_reg;
  reg [        SLOTS-1:0] closed_model_reg;
  reg [      COUNT_W-1:0] held_count_reg;
  reg [      STAMP_W-1:0] cycle_reg;
  reg [      STAMP_W-1:0] member_stamp_reg                                [0:SLOTS-1];
  reg [RRM_GRP_PLACE_W:0] members_model_reg                               [0:SLOTS-1];
  reg                     packet_group_reg;  // the packet in progress has opened a group

  wire closing_free = grp_close_valid && grp_free_valid && (grp_close_slot == grp_free_slot);

  always @(posedge clk) begin
    if (!rst_n) begin
      held_model_reg   <= {SLOTS{1'b0}};
      closed_model_reg <= {SLOTS{1'b0}};
      held_count_reg   <= {COUNT_W{1'b0}};
      cycle_reg        <= {STAMP_W{1'b0}};
      packet_group_reg <= 1'b0;
    end else begin
      cycle_reg <= cycle_reg + 1'b1;
      if (grp_close_valid) begin
        closed_model_reg[grp_close_slot] <= 1'b1;
      end
      if (grp_free_valid) begin
        held_model_reg[grp_free_slot]   <= 1'b0;
        closed_model_reg[grp_free_slot] <= 1'b0;
      end
      if (opening) begin
        held_model_reg[new_slot] <= 1'b1;
      end
      held_count_reg <= held_count_reg + {{(COUNT_W - 1) {1'b0}}, opening} -
                        {{(COUNT_W - 1) {1'b0}}, grp_free_valid};
      if (!cfg_plane_independent || gap_end || (transfer && last)) begin
        packet_group_reg <= 1'b0;
      end else if (transfer) begin
        packet_group_reg <= (packet_reg && packet_group_reg) || opening;
      end
    end
  end

  always @(posedge clk) begin
    if (lookup_grp) begin
      member_stamp_reg[lookup_grp_slot] <= cycle_reg;
      members_model_reg[lookup_grp_slot] <= {1'b0, lookup_grp_place} + 1'b1;
    end
  end

  // FREE LIST
  a_open_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) opening |-> !held_model_reg[new_slot]);

  a_open_only_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) opening |-> slot_free);

  a_free_held_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_free_valid |-> held_model_reg[grp_free_slot] &&
                         (closed_model_reg[grp_free_slot] || closing_free));

  a_free_list_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      (RRM_GRP_SLOTS[COUNT_W-1:0] - fresh_reg) + returned_level + held_reg ==
          RRM_GRP_SLOTS[COUNT_W-1:0]);

  a_held_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (held_reg == held_count_reg) && (slots_held == (held_count_reg != {COUNT_W{1'b0}})));

  a_returned_room :
  assert property (@(posedge clk) disable iff (!rst_n) grp_free_valid |-> returned_in_ready);

  a_reset_frees_slots :
  assert property (@(posedge clk) !rst_n |=> !slots_held && !open_reg && !packet_reg);

  // MEMBERSHIP
  a_member_of_accepted_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      opening || joining || single |-> read_taken && cfg_plane_independent);

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({opening, joining, single}));

  // An open group lies inside a packet that has taken its first read, so a read that meets
  // an open group can only join it.
  a_open_in_packet :
  assert property (@(posedge clk) disable iff (!rst_n) open_reg |-> packet_reg && read_seen_reg);

  a_open_first_read :
  assert property (@(posedge clk) disable iff (!rst_n) opening |-> first_read && !last && !open_reg);

  a_join_open_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      joining |-> open_reg && later_read && !closed_model_reg[group_slot_reg] &&
                  held_model_reg[group_slot_reg]);

  a_join_new_plane :
  assert property (@(posedge clk) disable iff (!rst_n)
      joining |-> (plane_mask_reg & (4'b0001 << request[RRM_REQ_PLANE_LSB+:RRM_PLANE_W])) == 4'b0000);

  a_single_first_with_last :
  assert property (@(posedge clk) disable iff (!rst_n) single && first_read |-> !last && !slot_free);

  a_lookup_after_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      (opening || joining) |=> lookup_grp && (lookup_grp_place == $past(
      joining ? members_reg : 2'd0
  )) && (lookup_grp_slot == $past(
      joining ? group_slot_reg : new_slot
  )));

  a_lookup_only_after_decision :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_grp |-> $past(opening || joining));

  a_count_after_single :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_plane_single == $past(single && rst_n));

  a_places_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_grp && (lookup_grp_place != 2'd0) |->
      ({1'b0, lookup_grp_place} == members_model_reg[lookup_grp_slot]));

  a_die_wide_ignores_packets :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cfg_plane_independent |-> !opening && !joining && !single && !packet_reg);

  // CLOSE
  a_close_open_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_close_valid |-> held_model_reg[grp_close_slot] && !closed_model_reg[grp_close_slot]);

  a_close_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_close_valid == ($past(closing, 3) && $past(rst_n, 1) && $past(rst_n, 2)));

  a_close_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_close_valid |-> grp_close_slot == $past(group_slot_reg, 3));

  // A member's result follows its lookup by two cycles, so a close comes at least two cycles
  // after the group's last member lookup.
  a_close_not_before_last_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_close_valid |-> (cycle_reg - member_stamp_reg[grp_close_slot]) >= 2);

  a_close_with_closing_member :
  assert property (@(posedge clk) disable iff (!rst_n)
      closing && joining |-> ##3 grp_close_valid && $past(
      lookup_grp, 2
  ) && (grp_close_slot == $past(
      lookup_grp_slot, 2
  )));

  a_no_member_after_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_grp |-> !closed_model_reg[lookup_grp_slot] && !(grp_close_valid &&
                                                             (grp_close_slot == lookup_grp_slot)));

  // COVER POINTS
  wire [2:0] members_at_close = {1'b0, members_reg} + {2'b00, joining};
  wire other_die = request[RRM_REQ_DIE_LSB+:RRM_DIE_W] != group_die_reg;
  wire other_wordline = request[RRM_REQ_WL_LSB+:RRM_WL_W] != group_wl_reg;
  wire other_page_type = request[RRM_REQ_PT_LSB+:RRM_PT_W] != group_pt_reg;
  wire other_host = request[RRM_REQ_HOST_BIT] != group_host_reg;
  wire other_bank = bank != group_bank_reg;
  wire plane_taken = |(plane_mask_reg & (4'b0001 << request[RRM_REQ_PLANE_LSB+:RRM_PLANE_W]));
  wire same_fields = !other_die && !other_wordline && !other_page_type && !other_host && !other_bank;

  plane_closed_with_two :
  cover property (@(posedge clk) disable iff (!rst_n) closing && (members_at_close == 3'd2));

  plane_closed_with_three :
  cover property (@(posedge clk) disable iff (!rst_n) closing && (members_at_close == 3'd3));

  plane_closed_with_four :
  cover property (@(posedge clk) disable iff (!rst_n) closing && (members_at_close == 3'd4));

  plane_close_last :
  cover property (@(posedge clk) disable iff (!rst_n) closing && transfer && last);

  plane_close_fourth :
  cover property (@(posedge clk) disable iff (!rst_n)
      closing && joining && (members_reg == 2'd3) && !last);

  plane_close_gap :
  cover property (@(posedge clk) disable iff (!rst_n) closing && gap_end);

  plane_single_no_slot :
  cover property (@(posedge clk) disable iff (!rst_n) single && first_read && !slot_free);

  plane_single_no_slot_later :
  cover property (@(posedge clk) disable iff (!rst_n)
      single && later_read && !open_reg && !packet_group_reg);

  plane_single_closed :
  cover property (@(posedge clk) disable iff (!rst_n)
      single && later_read && !open_reg && packet_group_reg);

  plane_single_plane :
  cover property (@(posedge clk) disable iff (!rst_n)
      single && open_reg && same_fields && plane_taken);

  plane_single_die :
  cover property (@(posedge clk) disable iff (!rst_n) single && open_reg && other_die);

  plane_single_wordline :
  cover property (@(posedge clk) disable iff (!rst_n) single && open_reg && other_wordline);

  plane_single_page_type :
  cover property (@(posedge clk) disable iff (!rst_n) single && open_reg && other_page_type);

  plane_single_host :
  cover property (@(posedge clk) disable iff (!rst_n) single && open_reg && other_host);

  plane_single_bank :
  cover property (@(posedge clk) disable iff (!rst_n) single && open_reg && other_bank);

  plane_packet_after_reset :
  cover property (@(posedge clk) disable iff (!rst_n) $past(!rst_n) && opening);

  plane_slots_full :
  cover property (@(posedge clk) disable iff (!rst_n) held_reg == RRM_GRP_SLOTS[COUNT_W-1:0]);

  plane_packet_ignored :
  cover property (@(posedge clk) disable iff (!rst_n) transfer && !last && !cfg_plane_independent);

  // Reset clears the packet at the end of its first cycle.
  plane_reset_in_packet :
  cover property (@(posedge clk) $past(rst_n) && !rst_n && packet_reg);

  plane_open_on_returned_slot :
  cover property (@(posedge clk) disable iff (!rst_n)
      opening && (fresh_reg == RRM_GRP_SLOTS[COUNT_W-1:0]));

endmodule

bind rrm_intake_group rrm_intake_group_checker u_rrm_intake_group_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .transfer             (transfer),
    .last                 (last),
    .read_taken           (read_taken),
    .request              (request),
    .bank                 (bank),
    .cfg_plane_independent(cfg_plane_independent),
    .grp_free_valid       (grp_free_valid),
    .grp_free_slot        (grp_free_slot),
    .lookup_grp           (lookup_grp),
    .lookup_grp_slot      (lookup_grp_slot),
    .lookup_grp_place     (lookup_grp_place),
    .grp_close_valid      (grp_close_valid),
    .grp_close_slot       (grp_close_slot),
    .slots_held           (slots_held),
    .cnt_plane_single     (cnt_plane_single),
    .opening              (opening),
    .joining              (joining),
    .single               (single),
    .closing              (closing),
    .first_read           (first_read),
    .later_read           (later_read),
    .slot_free            (slot_free),
    .gap_end              (gap_end),
    .open_reg             (open_reg),
    .packet_reg           (packet_reg),
    .read_seen_reg        (read_seen_reg),
    .new_slot             (new_slot),
    .group_slot_reg       (group_slot_reg),
    .members_reg          (members_reg),
    .group_die_reg        (group_die_reg),
    .group_wl_reg         (group_wl_reg),
    .group_pt_reg         (group_pt_reg),
    .group_host_reg       (group_host_reg),
    .group_bank_reg       (group_bank_reg),
    .plane_mask_reg       (plane_mask_reg),
    .fresh_reg            (fresh_reg),
    .held_reg             (held_reg),
    .returned_level       (returned_level),
    .returned_in_ready    (returned_in_ready)
);
