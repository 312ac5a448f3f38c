// Group slots of multi-plane reads: members before the take, close, free and the membership of each context.
`include "rrm_widths.vh"

module rrm_grp_slots #(
    parameter integer DIE_COUNT = 128,
    parameter integer CTX_TOTAL = 272,
    parameter integer GRP_COUNT = 128,
    parameter integer DIE_IDX_W = (DIE_COUNT > 1) ? $clog2(DIE_COUNT) : 1,
    parameter integer CTX_IDX_W = $clog2(CTX_TOTAL)
) (
    input wire clk,
    input wire rst_n,

    // MEMBERS SEEN AT THE LOOKUP RESULT
    input wire                        result_valid,
    input wire [       DIE_IDX_W-1:0] result_die,
    input wire                        result_grp,
    input wire [      `RRM_GRP_W-1:0] result_grp_slot,
    input wire [`RRM_GRP_PLACE_W-1:0] result_grp_place,

    // MEMBERS JOINED AT THE ENQUEUE SLOT
    input wire                        join_valid,
    input wire                        join_live,
    input wire [      `RRM_GRP_W-1:0] join_slot,
    input wire [`RRM_GRP_PLACE_W-1:0] join_place,
    input wire [      `RRM_CTX_W-1:0] join_ctx,
    input wire                        link_group,
    input wire                        enq_valid,

    // CLOSE
    input  wire                  grp_close_valid,
    input  wire [`RRM_GRP_W-1:0] grp_close_slot,
    output wire [ DIE_IDX_W-1:0] close_die,

    // FIRST READS CHECKED AS THEY ARRIVE
    input wire arrive_valid,
    input wire arrive_ok,
    input wire [`RRM_GRP_W-1:0] arrive_slot,
    input wire [`RRM_GRP_PLACE_W-1:0] arrive_place,  // TAKE: THE GROUP'S MEMBERS MOVE TO ITS DIE
    input wire take_valid,
    input wire [`RRM_GRP_W-1:0] take_slot,
    input wire [`RRM_GRP_W-1:0] load_slot,
    output wire [`RRM_GRP_MEMBERS-1:0] load_seen,
    output wire [`RRM_GRP_MEMBERS-1:0] load_joined,
    output wire [`RRM_GRP_MEMBERS-1:0] load_live,
    output wire [`RRM_GRP_MEMBERS-1:0] load_checked,
    output wire [`RRM_GRP_MEMBERS*`RRM_CTX_W-1:0] load_ctx,
    output wire load_closed,

    // END OF THE GROUP STEP
    input  wire [             2:0] end_begin_valid,
    input  wire [3*`RRM_GRP_W-1:0] end_begin_slot,
    input  wire [             1:0] end_done_valid,
    input  wire [2*`RRM_GRP_W-1:0] end_done_slot,
    output wire [   GRP_COUNT-1:0] slot_ended,

    // MEMBERS OF A GROUP THAT LOSES ALL OF THEM BEFORE THE TAKE LEAVE THE QUEUE
    output wire                  unlink_want,
    output wire [`RRM_GRP_W-1:0] unlink_slot,
    output wire [ DIE_IDX_W-1:0] unlink_die,
    input  wire                  unlink_accept,
    input  wire                  unlink_done,
    input  wire [`RRM_GRP_W-1:0] unlink_done_slot,

    // MEMBERSHIP FOR REMOVALS
    input  wire [`RRM_CTX_W-1:0] look_ctx,
    output wire                  look_member,
    output wire                  look_held,
    input  wire                  remove_valid,
    input  wire [`RRM_CTX_W-1:0] remove_ctx,
    input  wire                  ev_clear_valid,
    input  wire [`RRM_CTX_W-1:0] ev_clear_ctx,

    // FREE
    output wire                  grp_free_valid,
    output wire [`RRM_GRP_W-1:0] grp_free_slot
);

  `include "rrm_defs.vh"

  localparam integer MEMBERS = RRM_GRP_MEMBERS;
  localparam integer GRP_IDX_W = (GRP_COUNT > 1) ? $clog2(GRP_COUNT) : 1;
  localparam integer GRP_SPAN = 1 << RRM_GRP_W;  // padding of slot-indexed bits
  localparam integer CTX_SPAN = 1 << RRM_CTX_W;
  localparam [CTX_IDX_W:0] CTX_INDEX_LIMIT = CTX_TOTAL[CTX_IDX_W:0];

  // PER-SLOT STATE
  reg [GRP_COUNT-1:0] open_reg;
  reg [GRP_COUNT-1:0] closed_reg;
  reg [GRP_COUNT-1:0] linked_reg;
  reg [GRP_COUNT-1:0] taken_reg;
  reg [GRP_COUNT-1:0] ended_reg;  // step ended or ending, later members run singly
  reg [GRP_COUNT-1:0] done_reg;  // die released or node unlinked
  reg [GRP_COUNT-1:0] unlink_sent_reg;
  reg [DIE_IDX_W-1:0] die_reg[0:GRP_COUNT-1];
  reg [MEMBERS-1:0] seen_reg[0:GRP_COUNT-1];
  reg [MEMBERS-1:0] joined_reg[0:GRP_COUNT-1];
  reg [MEMBERS-1:0] live_reg[0:GRP_COUNT-1];
  reg [MEMBERS-1:0] checked_reg[0:GRP_COUNT-1];
  reg [RRM_CTX_W-1:0] ctx_reg[0:GRP_COUNT-1][0:MEMBERS-1];

  // PER-CONTEXT MEMBERSHIP
  reg [CTX_TOTAL-1:0] member_reg;
  reg [CTX_TOTAL-1:0] held_reg;
  reg [GRP_IDX_W-1:0] member_slot_reg[0:CTX_TOTAL-1];
  reg [RRM_GRP_PLACE_W-1:0] member_place_reg[0:CTX_TOTAL-1];

  wire [GRP_COUNT-1:0] free_ready;
  wire [GRP_COUNT-1:0] unlink_ready;
  reg grp_free_valid_reg;
  reg [RRM_GRP_W-1:0] grp_free_slot_reg;
  wire [GRP_COUNT-1:0] free_select;

  // Removal of a member before the take
  wire [GRP_IDX_W-1:0] remove_slot;
  wire [RRM_GRP_PLACE_W-1:0] remove_place;
  wire remove_hit;

  // Reads at a context index are guarded, so that no index passes the end.
  wire [CTX_IDX_W-1:0] remove_index;
  wire [CTX_SPAN-1:0] member_padded;
  wire [CTX_SPAN-1:0] held_padded;

  assign member_padded = {{(CTX_SPAN - CTX_TOTAL) {1'b0}}, member_reg};
  assign held_padded = {{(CTX_SPAN - CTX_TOTAL) {1'b0}}, held_reg};
  assign remove_index = remove_ctx[CTX_IDX_W-1:0];
  assign remove_hit = remove_valid && member_padded[remove_ctx];
  assign remove_slot = ({1'b0, remove_index} < CTX_INDEX_LIMIT) ? member_slot_reg[remove_index] :
      {GRP_IDX_W{1'b0}};
  assign remove_place = ({1'b0, remove_index} < CTX_INDEX_LIMIT) ?
      member_place_reg[remove_index] : {RRM_GRP_PLACE_W{1'b0}};

  genvar slot;
  genvar place;
  generate
    for (slot = 0; slot < GRP_COUNT; slot = slot + 1) begin : g_slot
      wire seen_hit;
      wire join_hit;
      wire close_hit;
      wire arrive_hit;
      wire take_hit;
      wire free_hit;

      assign seen_hit   = result_valid && result_grp && (result_grp_slot == slot);
      assign join_hit   = join_valid && (join_slot == slot);
      assign close_hit  = grp_close_valid && (grp_close_slot == slot);
      assign arrive_hit = arrive_valid && arrive_ok && (arrive_slot == slot);
      assign take_hit   = take_valid && (take_slot == slot);
      assign free_hit   = free_select[slot];

      always @(posedge clk) begin
        if (!rst_n) begin
          open_reg[slot]        <= 1'b0;
          closed_reg[slot]      <= 1'b0;
          linked_reg[slot]      <= 1'b0;
          taken_reg[slot]       <= 1'b0;
          ended_reg[slot]       <= 1'b0;
          done_reg[slot]        <= 1'b0;
          unlink_sent_reg[slot] <= 1'b0;
          seen_reg[slot]        <= {MEMBERS{1'b0}};
          joined_reg[slot]      <= {MEMBERS{1'b0}};
          live_reg[slot]        <= {MEMBERS{1'b0}};
          checked_reg[slot]     <= {MEMBERS{1'b0}};
        end else if (free_hit) begin
          open_reg[slot]        <= 1'b0;
          closed_reg[slot]      <= 1'b0;
          linked_reg[slot]      <= 1'b0;
          taken_reg[slot]       <= 1'b0;
          ended_reg[slot]       <= 1'b0;
          done_reg[slot]        <= 1'b0;
          unlink_sent_reg[slot] <= 1'b0;
          seen_reg[slot]        <= {MEMBERS{1'b0}};
          joined_reg[slot]      <= {MEMBERS{1'b0}};
          live_reg[slot]        <= {MEMBERS{1'b0}};
          checked_reg[slot]     <= {MEMBERS{1'b0}};
        end else begin
          if (seen_hit) begin
            open_reg[slot] <= 1'b1;
            seen_reg[slot][result_grp_place] <= 1'b1;
          end
          if (join_hit) begin
            joined_reg[slot][join_place] <= 1'b1;
            live_reg[slot][join_place]   <= join_live;
          end
          if (join_hit && link_group) begin
            linked_reg[slot] <= 1'b1;
          end
          if (remove_hit && (remove_slot == slot)) begin
            live_reg[slot][remove_place] <= 1'b0;
          end
          if (arrive_hit) begin
            checked_reg[slot][arrive_place] <= 1'b1;
          end
          if (close_hit) begin
            closed_reg[slot] <= 1'b1;
          end
          if (take_hit) begin
            taken_reg[slot] <= 1'b1;
          end
          if ((end_begin_valid[0] && (end_begin_slot[0+:RRM_GRP_W] == slot)) ||
              (end_begin_valid[1] && (end_begin_slot[RRM_GRP_W+:RRM_GRP_W] == slot)) ||
              (end_begin_valid[2] && (end_begin_slot[2*RRM_GRP_W+:RRM_GRP_W] == slot))) begin
            ended_reg[slot] <= 1'b1;
          end
          if ((end_done_valid[0] && (end_done_slot[0+:RRM_GRP_W] == slot)) ||
              (end_done_valid[1] && (end_done_slot[RRM_GRP_W+:RRM_GRP_W] == slot)) ||
              (unlink_done && (unlink_done_slot == slot))) begin
            ended_reg[slot] <= 1'b1;
            done_reg[slot]  <= 1'b1;
          end
          if (unlink_accept && (unlink_slot == slot)) begin
            unlink_sent_reg[slot] <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (seen_hit && (result_grp_place == {RRM_GRP_PLACE_W{1'b0}})) begin
          die_reg[slot] <= result_die;
        end
      end

      for (place = 0; place < MEMBERS; place = place + 1) begin : g_place
        always @(posedge clk) begin
          if (join_hit && (join_place == place)) begin
            ctx_reg[slot][place] <= join_ctx;
          end
        end
      end

      // A closed group whose members have all left before its take no longer
      // waits for one, so its node leaves the queue and the slot is freed.
      assign unlink_ready[slot] = open_reg[slot] && closed_reg[slot] && linked_reg[slot] &&
          !taken_reg[slot] && !done_reg[slot] && !unlink_sent_reg[slot] &&
          (seen_reg[slot] == joined_reg[slot]) && (live_reg[slot] == {MEMBERS{1'b0}});
      assign free_ready[slot] = open_reg[slot] && closed_reg[slot] && done_reg[slot];
      assign slot_ended[slot] = ended_reg[slot];
    end
  endgenerate

  // LOOKUPS BY SLOT
  // Each lookup is an AND-OR over the slots, so that no index passes the end.
  reg     [        DIE_IDX_W-1:0] close_die_value;
  reg     [        DIE_IDX_W-1:0] unlink_die_value;
  reg     [          MEMBERS-1:0] load_seen_value;
  reg     [          MEMBERS-1:0] load_joined_value;
  reg     [          MEMBERS-1:0] load_live_value;
  reg     [          MEMBERS-1:0] load_checked_value;
  reg     [MEMBERS*RRM_CTX_W-1:0] load_ctx_value;
  reg                             load_closed_value;
  reg     [        RRM_GRP_W-1:0] unlink_index;
  integer                         row;
  integer                         member;

  always @(*) begin
    close_die_value    = {DIE_IDX_W{1'b0}};
    unlink_die_value   = {DIE_IDX_W{1'b0}};
    load_seen_value    = {MEMBERS{1'b0}};
    load_joined_value  = {MEMBERS{1'b0}};
    load_live_value    = {MEMBERS{1'b0}};
    load_checked_value = {MEMBERS{1'b0}};
    load_ctx_value     = {(MEMBERS * RRM_CTX_W) {1'b0}};
    load_closed_value  = 1'b0;
    for (row = 0; row < GRP_COUNT; row = row + 1) begin
      close_die_value = close_die_value |
          ({DIE_IDX_W{grp_close_slot == row[RRM_GRP_W-1:0]}} & die_reg[row]);
      unlink_die_value = unlink_die_value |
          ({DIE_IDX_W{unlink_index == row[RRM_GRP_W-1:0]}} & die_reg[row]);
      if (load_slot == row[RRM_GRP_W-1:0]) begin
        load_seen_value    = load_seen_value | seen_reg[row];
        load_joined_value  = load_joined_value | joined_reg[row];
        load_live_value    = load_live_value | live_reg[row];
        load_checked_value = load_checked_value | checked_reg[row];
        load_closed_value  = load_closed_value | closed_reg[row];
        for (member = 0; member < MEMBERS; member = member + 1) begin
          load_ctx_value[member*RRM_CTX_W+:RRM_CTX_W] =
              load_ctx_value[member*RRM_CTX_W+:RRM_CTX_W] | ctx_reg[row][member];
        end
      end
    end
  end

  assign close_die = close_die_value;
  assign load_seen = load_seen_value;
  assign load_joined = load_joined_value;
  assign load_live = load_live_value;
  assign load_checked = load_checked_value;
  assign load_ctx = load_ctx_value;
  assign load_closed = load_closed_value;

  // UNLINK REQUEST
  // One slot at a time goes to the removal stage, lowest first.
  reg unlink_any;
  integer search;

  always @(*) begin
    unlink_index = {RRM_GRP_W{1'b0}};
    unlink_any   = 1'b0;
    for (search = GRP_COUNT - 1; search >= 0; search = search - 1) begin
      if (unlink_ready[search]) begin
        unlink_index = search[RRM_GRP_W-1:0];
        unlink_any   = 1'b1;
      end
    end
  end

  assign unlink_want = unlink_any;
  assign unlink_slot = unlink_index;
  assign unlink_die  = unlink_die_value;

  // FREE
  // At most one slot is freed per cycle, lowest first. Its state clears as
  // the pulse is registered, and the jobs unit takes it back a cycle later.
  reg [RRM_GRP_W-1:0] free_index;
  reg free_any;

  always @(*) begin
    free_index = {RRM_GRP_W{1'b0}};
    free_any   = 1'b0;
    for (search = GRP_COUNT - 1; search >= 0; search = search - 1) begin
      if (free_ready[search]) begin
        free_index = search[RRM_GRP_W-1:0];
        free_any   = 1'b1;
      end
    end
  end

  generate
    for (slot = 0; slot < GRP_COUNT; slot = slot + 1) begin : g_free_select
      assign free_select[slot] = free_any && (free_index == slot);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      grp_free_valid_reg <= 1'b0;
    end else begin
      grp_free_valid_reg <= free_any;
    end
  end

  always @(posedge clk) begin
    if (free_any) begin
      grp_free_slot_reg <= free_index;
    end
  end

  assign grp_free_valid = grp_free_valid_reg;
  assign grp_free_slot  = grp_free_slot_reg;  // MEMBERSHIP OF EACH CONTEXT
  // A context is a member from its join until its step event or its removal.
  // It is held once its group is picked to take the die, and a removal then
  // leaves it in the group step. The take may wait in the issue stage, so the
  // members are held from the pick and not from the load.
  wire [GRP_SPAN-1:0] taken_padded;

  assign taken_padded = {{(GRP_SPAN - GRP_COUNT) {1'b0}}, taken_reg};
  assign look_member  = member_padded[look_ctx];
  assign look_held    = held_padded[look_ctx];

  genvar ctx;
  generate
    for (ctx = 0; ctx < CTX_TOTAL; ctx = ctx + 1) begin : g_member
      wire join_hit;
      wire take_hit;

      assign join_hit = join_valid && join_live && (join_ctx == ctx);
      assign take_hit = take_valid && member_reg[ctx] &&
          (member_slot_reg[ctx] == take_slot[GRP_IDX_W-1:0]);

      always @(posedge clk) begin
        if (!rst_n) begin
          member_reg[ctx] <= 1'b0;
          held_reg[ctx]   <= 1'b0;
        end else begin
          if ((ev_clear_valid && (ev_clear_ctx == ctx)) ||
              (remove_valid && (remove_ctx == ctx)) ||
              (enq_valid && !join_valid && (join_ctx == ctx))) begin
            member_reg[ctx] <= 1'b0;
            held_reg[ctx]   <= 1'b0;
          end
          if (take_hit) begin
            held_reg[ctx] <= 1'b1;
          end
          if (join_hit) begin
            member_reg[ctx] <= 1'b1;
            held_reg[ctx]   <= taken_padded[join_slot] || (take_valid && (take_slot == join_slot));
          end
        end
      end

      always @(posedge clk) begin
        if (join_hit) begin
          member_slot_reg[ctx]  <= join_slot[GRP_IDX_W-1:0];
          member_place_reg[ctx] <= join_place;
        end
      end
    end
  endgenerate

endmodule
