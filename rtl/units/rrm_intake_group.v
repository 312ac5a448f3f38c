// Multi-plane packets on s_req: group membership, the packet gap and the group slot free list.
`include "rrm_widths.vh"

module rrm_intake_group (
    input wire clk,
    input wire rst_n,

    // REQUEST CYCLE
    input wire                  transfer,
    input wire                  last,
    input wire                  read_taken,
    input wire [`RRM_REQ_W-1:0] request,
    input wire                  bank,

    // CONFIGURATION
    input wire                        cfg_plane_independent,
    input wire [`RRM_PLANE_GAP_W-1:0] cfg_plane_gap,

    // SLOT RETURN
    input wire                  grp_free_valid,
    input wire [`RRM_GRP_W-1:0] grp_free_slot,

    // LOOKUP FIELDS
    output wire                        lookup_grp,
    output wire [      `RRM_GRP_W-1:0] lookup_grp_slot,
    output wire [`RRM_GRP_PLACE_W-1:0] lookup_grp_place,

    // GROUP CLOSE
    output wire                  grp_close_valid,
    output wire [`RRM_GRP_W-1:0] grp_close_slot,

    // STATUS AND EVENTS
    output wire slots_held,
    output wire cnt_plane_single
);

  `include "rrm_defs.vh"

  localparam integer GAP_W = RRM_PLANE_GAP_W;
  localparam integer PLACE_W = RRM_GRP_PLACE_W;
  localparam integer COUNT_W = RRM_GRP_W + 1;
  localparam [COUNT_W-1:0] SLOT_COUNT = RRM_GRP_SLOTS[COUNT_W-1:0];
  localparam integer LAST_MEMBER = RRM_GRP_MEMBERS - 1;
  localparam [PLACE_W-1:0] LAST_PLACE = LAST_MEMBER[PLACE_W-1:0];
  localparam [GAP_W-1:0] GAP_ONE = 1;
  localparam [RRM_PLANES-1:0] PLANE_ONE = 1;
  localparam integer CLOSE_DELAY = 3;

  // REQUEST FIELDS
  wire [ RRM_DIE_W-1:0] req_die;
  wire [  RRM_WL_W-1:0] req_wl;
  wire [  RRM_PT_W-1:0] req_pt;
  wire                  req_host;
  wire [RRM_PLANES-1:0] req_plane_hot;

  assign req_die = request[RRM_REQ_DIE_LSB+:RRM_DIE_W];
  assign req_wl = request[RRM_REQ_WL_LSB+:RRM_WL_W];
  assign req_pt = request[RRM_REQ_PT_LSB+:RRM_PT_W];
  assign req_host = request[RRM_REQ_HOST_BIT];
  assign req_plane_hot = PLANE_ONE << request[RRM_REQ_PLANE_LSB+:RRM_PLANE_W];

  // PACKET AND GROUP STATE
  reg                   packet_reg;  // a packet is in progress
  reg                   read_seen_reg;  // the packet has taken its first read
  reg  [     GAP_W-1:0] gap_left_reg;
  reg                   open_reg;
  reg  [ RRM_GRP_W-1:0] group_slot_reg;
  reg  [ RRM_DIE_W-1:0] group_die_reg;
  reg  [  RRM_WL_W-1:0] group_wl_reg;
  reg  [  RRM_PT_W-1:0] group_pt_reg;
  reg                   group_host_reg;
  reg                   group_bank_reg;
  reg  [RRM_PLANES-1:0] plane_mask_reg;
  reg  [   PLACE_W-1:0] members_reg;  // place of the next member

  // FREE LIST
  // Slots that were never taken since reset are counted, not queued, so reset
  // frees all of them at once. A slot that the scheduler returns is queued.
  reg  [   COUNT_W-1:0] fresh_reg;
  reg  [   COUNT_W-1:0] held_reg;
  wire                  fresh_left;
  wire                  returned_valid;
  wire [ RRM_GRP_W-1:0] returned_slot;
  wire                  returned_pop;
  wire                  slot_free;
  wire [ RRM_GRP_W-1:0] new_slot;

  assign fresh_left = (fresh_reg != SLOT_COUNT);
  assign slot_free  = fresh_left || returned_valid;
  assign new_slot   = fresh_left ? fresh_reg[RRM_GRP_W-1:0] : returned_slot;

  // MEMBERSHIP
  // Every compare works on the request fields and the group registers, beside
  // the tag check, and the accepted read only gates the results.
  wire             later;
  wire             first_read;
  wire             later_read;
  wire             match;
  wire             opening;
  wire             joining;
  wire             single;
  wire             packet_end;
  wire             gap_end;
  wire             closing;
  wire [GAP_W-1:0] gap_load;

  assign later = packet_reg && read_seen_reg;
  assign first_read = read_taken && !later;
  assign later_read = read_taken && later;
  assign match = (req_die == group_die_reg) && (req_wl == group_wl_reg) &&
                 (req_pt == group_pt_reg) && (req_host == group_host_reg) &&
                 (bank == group_bank_reg) && !(|(req_plane_hot & plane_mask_reg));

  assign opening = cfg_plane_independent && first_read && !last && slot_free;
  assign joining = open_reg && later_read && match;
  assign single = cfg_plane_independent && read_taken && !opening && !joining &&
                  !(first_read && last);

  assign gap_end = packet_reg && !transfer && (gap_left_reg == GAP_ONE);
  assign packet_end = (transfer && last) || gap_end || !cfg_plane_independent;
  assign closing = open_reg && (packet_end || (joining && (members_reg == LAST_PLACE)));
  assign gap_load = (cfg_plane_gap == {GAP_W{1'b0}}) ? GAP_ONE : cfg_plane_gap;

  // PACKET
  // Die-wide mode keeps no packet, so the first transfer after the mode is set
  // starts one.
  always @(posedge clk) begin
    if (!rst_n || !cfg_plane_independent) begin
      packet_reg    <= 1'b0;
      read_seen_reg <= 1'b0;
      gap_left_reg  <= {GAP_W{1'b0}};
    end else if (transfer) begin
      packet_reg    <= !last;
      read_seen_reg <= !last && (later || read_taken);
      gap_left_reg  <= gap_load;
    end else if (packet_reg) begin
      packet_reg    <= !gap_end;
      read_seen_reg <= read_seen_reg && !gap_end;
      gap_left_reg  <= gap_left_reg - GAP_ONE;
    end
  end

  // OPEN GROUP
  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg       <= 1'b0;
      plane_mask_reg <= {RRM_PLANES{1'b0}};
      members_reg    <= {PLACE_W{1'b0}};
    end else if (opening) begin
      open_reg       <= 1'b1;
      plane_mask_reg <= req_plane_hot;
      members_reg    <= {{(PLACE_W - 1) {1'b0}}, 1'b1};
    end else begin
      open_reg <= open_reg && !closing;
      if (joining) begin
        plane_mask_reg <= plane_mask_reg | req_plane_hot;
        members_reg    <= members_reg + 1'b1;
      end
    end
  end

  // The fields load in every cycle without an open group, so the accepted read does not
  // reach their enables.
  always @(posedge clk) begin
    if (!open_reg) begin
      group_slot_reg <= new_slot;
      group_die_reg  <= req_die;
      group_wl_reg   <= req_wl;
      group_pt_reg   <= req_pt;
      group_host_reg <= req_host;
      group_bank_reg <= bank;
    end
  end

  // LOOKUP FIELDS
  reg                 member_reg;
  reg [RRM_GRP_W-1:0] member_slot_reg;
  reg [  PLACE_W-1:0] member_place_reg;
  reg                 single_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      member_reg <= 1'b0;
      single_reg <= 1'b0;
    end else begin
      member_reg <= opening || joining;
      single_reg <= single;
    end
  end

  // With a group open a read can only join it, and without one it can only open one.
  always @(posedge clk) begin
    member_slot_reg  <= open_reg ? group_slot_reg : new_slot;
    member_place_reg <= open_reg ? members_reg : {PLACE_W{1'b0}};
  end

  // CLOSE DELAY
  // A close leaves three cycles after its decision, in the cycle of the lookup
  // result of a member taken in the same cycle, so the scheduler never sees a
  // close before the result of the group's last member.
  reg [CLOSE_DELAY-1:0] close_valid_reg;
  reg [RRM_GRP_W-1:0] close_slot_reg[0:CLOSE_DELAY-1];
  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      close_valid_reg <= {CLOSE_DELAY{1'b0}};
    end else begin
      close_valid_reg <= {close_valid_reg[CLOSE_DELAY-2:0], closing};
    end
  end

  always @(posedge clk) begin
    close_slot_reg[0] <= group_slot_reg;
    for (stage = 1; stage < CLOSE_DELAY; stage = stage + 1) begin
      close_slot_reg[stage] <= close_slot_reg[stage-1];
    end
  end

  // SLOT ACCOUNTING
  assign returned_pop = opening && !fresh_left;

  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_reg <= {COUNT_W{1'b0}};
      held_reg  <= {COUNT_W{1'b0}};
    end else begin
      if (opening && fresh_left) begin
        fresh_reg <= fresh_reg + 1'b1;
      end
      held_reg <= held_reg + {{(COUNT_W - 1) {1'b0}}, opening} -
                  {{(COUNT_W - 1) {1'b0}}, grp_free_valid};
    end
  end

  // The queue has room for every slot, so a returned slot always finds a place.
  wire returned_in_ready;
  wire [COUNT_W-1:0] returned_level;

  rrm_fifo #(
      .WIDTH(RRM_GRP_W),
      .DEPTH(RRM_GRP_SLOTS)
  ) u_returned (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grp_free_valid),
      .in_ready (returned_in_ready),
      .in_data  (grp_free_slot),
      .out_valid(returned_valid),
      .out_ready(returned_pop),
      .out_data (returned_slot),
      .level    (returned_level)
  );

  // OUTPUTS
  assign lookup_grp = member_reg;
  assign lookup_grp_slot = member_slot_reg;
  assign lookup_grp_place = member_place_reg;
  assign grp_close_valid = close_valid_reg[CLOSE_DELAY-1];
  assign grp_close_slot = close_slot_reg[CLOSE_DELAY-1];
  assign slots_held = (held_reg != {COUNT_W{1'b0}});
  assign cnt_plane_single = single_reg;

  wire unused_ok = returned_in_ready ^ (|returned_level);

endmodule
