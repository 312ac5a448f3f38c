// Die picker of the die scheduler, with first-step priority and its aging bound.
`include "rrm_widths.vh"

module rrm_die_pick #(
    parameter integer DIE_COUNT = 128,
    parameter integer DIE_IDX_W = (DIE_COUNT > 1) ? $clog2(DIE_COUNT) : 1
) (
    input wire clk,
    input wire rst_n,

    // DIE STATE
    input wire [DIE_COUNT-1:0] own_state,
    input wire [DIE_COUNT-1:0] pipe_state,
    input wire [DIE_COUNT-1:0] wait_state,
    input wire [DIE_COUNT-1:0] out_of_service,
    input wire [DIE_COUNT-1:0] fresh_state,
    input wire [DIE_COUNT-1:0] restore_request,
    input wire [DIE_COUNT-1:0] burst_full,
    input wire [DIE_COUNT-1:0] phase_state,
    input wire [DIE_COUNT-1:0] nonzero_known,
    input wire [DIE_COUNT-1:0] host_valid,
    input wire [DIE_COUNT-1:0] bg_valid,
    input wire [DIE_COUNT-1:0] rm_block,

    // GROUP STEPS
    input wire [                 DIE_COUNT-1:0] group_own,
    input wire [                 DIE_COUNT-1:0] group_work,
    input wire [                 DIE_COUNT-1:0] group_first,
    input wire [                 DIE_COUNT-1:0] group_dout,
    input wire [      DIE_COUNT*`RRM_CTX_W-1:0] group_ctx,
    input wire [DIE_COUNT*`RRM_GRP_PLACE_W-1:0] group_place,

    // QUEUE HEADS
    input wire [DIE_COUNT*`RRM_CTX_W-1:0] die_head,
    input wire [DIE_COUNT*`RRM_CTX_W-1:0] die_head_node,
    input wire [           DIE_COUNT-1:0] die_head_group,
    input wire [DIE_COUNT*`RRM_CTX_W-1:0] own_ctx,

    // FIRST-STEP ARRIVALS
    input wire                 enq_first,
    input wire                 enq_hit,
    input wire                 enq_member,
    input wire [DIE_IDX_W-1:0] enq_die,

    // PICK
    output wire                        pick_fire,
    output wire [       DIE_COUNT-1:0] pick_grant,
    output wire [       DIE_COUNT-1:0] pick_bg_select,
    output wire [       DIE_COUNT-1:0] pick_new_select,
    output wire [       DIE_COUNT-1:0] pick_take_select,
    output wire [       DIE_COUNT-1:0] pick_restore_select,
    output wire [       DIE_COUNT-1:0] pick_drain_select,
    output wire                        pop_valid,
    output wire [       DIE_IDX_W-1:0] pick_index,
    output wire [      `RRM_CTX_W-1:0] pick_ctx,
    output wire                        pick_cont,
    output wire                        pick_restore,
    output wire                        pick_drain,
    output wire                        pick_group,
    output wire [      `RRM_CTX_W-1:0] pick_node,
    output wire [`RRM_GRP_PLACE_W-1:0] pick_place,
    output wire                        pick_two,

    // STAGES AHEAD OF M_OP
    input wire                    issue_free,
    input wire                    issue_two,
    input wire                    issue_busy,
    input wire                    opq_busy,
    input wire                    opq_two,
    input wire [`RRM_DRAIN_W-1:0] cmd_drain,

    // CONFIGURATION
    input wire [`RRM_FIRST_AGE_W-1:0] cfg_first_age,
    input wire                        cfg_auto_restore
);

  `include "rrm_defs.vh"

  // DRAIN LIMIT
  // Cycles from a pick until m_op has sent everything picked so far, with one beat per
  // cycle and each op no earlier than its stage allows. A first op picked in the next
  // cycle reaches m_op in cycle 10 of its request budget while this is seven or less. The
  // limit is six, because a full command builder can stall the issue stage for a cycle
  // and a first op that misses that cycle may also lose one to another first op.
  localparam integer DRAIN_W = 4;
  localparam [DRAIN_W-1:0] DRAIN_LIMIT = 4'd6;
  localparam [DRAIN_W-1:0] OPQ_AT = 4'd2;
  localparam [DRAIN_W-1:0] ISSUE_AT = 4'd3;
  localparam [DRAIN_W-1:0] PICK_AT = 4'd4;
  localparam [DRAIN_W-1:0] BEAT_ONE = 4'd1;
  localparam [DRAIN_W-1:0] BEAT_TWO = 4'd2;

  // PICKER

  wire [       DIE_COUNT-1:0] idle;
  wire [       DIE_COUNT-1:0] use_bg;
  wire [       DIE_COUNT-1:0] queue_any;
  wire [       DIE_COUNT-1:0] restore_want;
  wire [       DIE_COUNT-1:0] eligible_cont;
  wire [       DIE_COUNT-1:0] eligible;
  wire [       DIE_COUNT-1:0] eligible_first;
  wire [       DIE_COUNT-1:0] two_beat;
  wire [       DIE_COUNT-1:0] first_grant;
  wire [       DIE_COUNT-1:0] normal_grant;
  wire [       DIE_COUNT-1:0] grant;
  wire                        first_any;
  wire [       DIE_COUNT-1:0] other_all;
  wire [       DIE_COUNT-1:0] other_one;
  wire                        other_any;
  wire                        other_wait;
  wire                        use_first;
  wire [       DIE_COUNT-1:0] cont_single;
  wire [       DIE_COUNT-1:0] cont_group;
  wire [       DIE_COUNT-1:0] head_group;
  wire [       DIE_COUNT-1:0] restore_kind;
  wire [       DIE_COUNT-1:0] take_kind;
  wire [       DIE_COUNT-1:0] drain_kind;
  wire [       DIE_COUNT-1:0] new_kind;
  reg  [`RRM_FIRST_AGE_W-1:0] first_age_reg;
  wire [         DRAIN_W-1:0] drain_opq;
  wire [         DRAIN_W-1:0] drain_issue;
  wire [         DRAIN_W-1:0] drain_pick;
  wire                        room_one;
  wire                        room_two;

  // AUTO-RESTORE COPIES
  // CTRL.auto_restore reaches every die's pick. One copy per group of dies
  // keeps that net short, so the pick starts from a local flop. A write
  // therefore takes effect one cycle after the register changes. The copies
  // are kept apart, because synthesis would otherwise join equal registers.
  localparam integer RESTORE_GROUP = 16;
  localparam integer RESTORE_COPIES = (DIE_COUNT + RESTORE_GROUP - 1) / RESTORE_GROUP;

  (* keep *) reg [RESTORE_COPIES-1:0] auto_restore_reg;
  wire [DIE_COUNT-1:0] auto_restore;

  always @(posedge clk) begin
    if (!rst_n) begin
      auto_restore_reg <= {RESTORE_COPIES{1'b0}};
    end else begin
      auto_restore_reg <= {RESTORE_COPIES{cfg_auto_restore}};
    end
  end

  genvar copy_die;
  generate
    for (copy_die = 0; copy_die < DIE_COUNT; copy_die = copy_die + 1) begin : g_auto_restore
      assign auto_restore[copy_die] = auto_restore_reg[copy_die/RESTORE_GROUP];
    end
  endgenerate

  genvar die;
  generate
    for (die = 0; die < DIE_COUNT; die = die + 1) begin : g_eligible
      assign head_group[die] = die_head_group[die];
      assign use_bg[die] = bg_valid[die] && (!host_valid[die] || burst_full[die]);
      assign eligible_first[die] = eligible[die] && ((idle[die] && fresh_state[die] &&
          !out_of_service[die] && !restore_want[die]) || (cont_group[die] && group_first[die]));
    end
  endgenerate

  assign idle = ~own_state & ~pipe_state & ~wait_state;
  assign queue_any = host_valid | bg_valid;
  assign restore_want = ~out_of_service &
      (restore_request | (auto_restore & nonzero_known & ~queue_any));
  // A group that holds its die is picked only when it has an op or an event
  // to give, and an ending group also on a die out of service.
  assign cont_single = own_state & ~group_own & ~pipe_state & ~wait_state & ~out_of_service;
  assign cont_group = group_own & group_work & ~pipe_state & ~wait_state;
  assign eligible_cont = cont_single | cont_group;
  assign eligible = (eligible_cont | (idle & (restore_want | queue_any))) & ~rm_block;

  // Drain limit for other picks
  // First ops are never held here, and a drained or tainted job counts as one beat.
  assign two_beat = (cont_single & phase_state) | (cont_group & group_dout) |
      (~eligible_cont & restore_want);
  assign drain_opq = !opq_busy ? {1'b0, cmd_drain} :
      (({1'b0, cmd_drain} > OPQ_AT) ? {1'b0, cmd_drain} : OPQ_AT) +
      (opq_two ? BEAT_TWO : BEAT_ONE);
  assign drain_issue = !issue_busy ? drain_opq :
      ((drain_opq > ISSUE_AT) ? drain_opq : ISSUE_AT) + (issue_two ? BEAT_TWO : BEAT_ONE);
  assign drain_pick = (drain_issue > PICK_AT) ? drain_issue : PICK_AT;
  assign room_one = (drain_pick + BEAT_ONE <= DRAIN_LIMIT);
  assign room_two = (drain_pick + BEAT_TWO <= DRAIN_LIMIT);

  // Other dies held by the drain limit still age the first ops, and once the bound is
  // reached the picker waits for the limit rather than take another first op.
  assign other_all = eligible & ~eligible_first;
  assign other_one = other_all & ~two_beat;
  assign other_wait = |other_all;
  assign use_first = first_any && ((first_age_reg < cfg_first_age) || !other_wait);
  assign grant = use_first ? first_grant : normal_grant;
  assign pick_fire = (use_first || other_any) && issue_free;

  // FIRST STEPS IN ARRIVAL ORDER
  // Each die counts the cycles since the first step that made it eligible arrived,
  // up to the top count. At most one first step arrives per cycle, so no two dies
  // below the top share a count, and the die of the highest count found among the
  // eligible ones is the oldest. Dies at the top are older than all others and go
  // round robin, which also keeps them from starving one another.
  // Hits go ahead of misses, and each of the two runs the same order on its own.
  // A miss first step arrives at up to one per cycle, which is the rate of m_op, so
  // a hit that took its turn behind them could wait out its budget.
  localparam integer ARRIVAL_W = `RRM_ARRIVAL_W;
  localparam integer ARRIVAL_SPAN = 1 << ARRIVAL_W;
  localparam [ARRIVAL_W-1:0] ARRIVAL_TOP = {ARRIVAL_W{1'b1}};

  reg  [                    ARRIVAL_W-1:0] arrival_reg   [0:DIE_COUNT-1];
  reg  [                    DIE_COUNT-1:0] hit_reg;
  wire [                    DIE_COUNT-1:0] arrive;
  wire [                    DIE_COUNT-1:0] join_first;
  wire [                    DIE_COUNT-1:0] first_hit;
  wire [                    DIE_COUNT-1:0] first_miss;
  wire [                    DIE_COUNT-1:0] old_hit;
  wire [                    DIE_COUNT-1:0] old_miss;
  wire [                    DIE_COUNT-1:0] old_hit_grant;
  wire [                    DIE_COUNT-1:0] old_miss_grant;
  wire                                     old_hit_any;
  wire                                     old_miss_any;
  wire [                    DIE_COUNT-1:0] old_grant;
  wire [                    DIE_COUNT-1:0] young_grant;
  wire [(ARRIVAL_SPAN-1)*DIE_COUNT-1:0] hit_class;
  wire [(ARRIVAL_SPAN-1)*DIE_COUNT-1:0] miss_class;
  wire [                 ARRIVAL_SPAN-1:0] hit_class_any;
  wire [                 ARRIVAL_SPAN-1:0] miss_class_any;
  wire [                 ARRIVAL_SPAN-1:0] hit_lead;
  wire [                 ARRIVAL_SPAN-1:0] miss_lead;
  wire                                     hit_any;
  genvar age_die;
  genvar count;
  genvar class_die;

  // A first step that arrives while another still waits on its idle die keeps the
  // count, and the die then ranks as a hit when either step is one. A group ranks
  // by its first member, so its later members never change the rank.
  generate
    for (age_die = 0; age_die < DIE_COUNT; age_die = age_die + 1) begin : g_arrival
      assign arrive[age_die] = enq_first && (enq_die == age_die) &&
          !(fresh_state[age_die] && queue_any[age_die]);
      assign join_first[age_die] = enq_first && (enq_die == age_die) &&
          fresh_state[age_die] && queue_any[age_die];
      assign first_hit[age_die] = eligible_first[age_die] && hit_reg[age_die];
      assign first_miss[age_die] = eligible_first[age_die] && !hit_reg[age_die];
      assign old_hit[age_die] = first_hit[age_die] && (arrival_reg[age_die] == ARRIVAL_TOP);
      assign old_miss[age_die] = first_miss[age_die] && (arrival_reg[age_die] == ARRIVAL_TOP);
      assign young_grant[age_die] = eligible_first[age_die] && (hit_reg[age_die] ?
          hit_lead[arrival_reg[age_die]] : miss_lead[arrival_reg[age_die]]);

      always @(posedge clk) begin
        if (!rst_n) begin
          arrival_reg[age_die] <= ARRIVAL_TOP;
          hit_reg[age_die] <= 1'b0;
        end else begin
          if (arrive[age_die]) begin
            arrival_reg[age_die] <= {ARRIVAL_W{1'b0}};
          end else if (arrival_reg[age_die] != ARRIVAL_TOP) begin
            arrival_reg[age_die] <= arrival_reg[age_die] + 1'b1;
          end
          if (arrive[age_die] && !group_own[age_die]) begin
            hit_reg[age_die] <= enq_hit;
          end else if (join_first[age_die] && enq_hit && !enq_member) begin
            hit_reg[age_die] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  // A count below the top leads its class when no eligible die of the class has a
  // higher one. The top never leads, so a young grant never names a die at the top.
  generate
    for (count = 0; count < ARRIVAL_SPAN - 1; count = count + 1) begin : g_class
      for (class_die = 0; class_die < DIE_COUNT; class_die = class_die + 1) begin : g_member
        assign hit_class[count*DIE_COUNT+class_die] = first_hit[class_die] &&
            (arrival_reg[class_die] == count);
        assign miss_class[count*DIE_COUNT+class_die] = first_miss[class_die] &&
            (arrival_reg[class_die] == count);
      end
      assign hit_class_any[count] = |hit_class[count*DIE_COUNT+:DIE_COUNT];
      assign miss_class_any[count] = |miss_class[count*DIE_COUNT+:DIE_COUNT];
      assign hit_lead[count] = !old_hit_any && !(|(hit_class_any >> (count + 1)));
      assign miss_lead[count] = !hit_any && !old_miss_any &&
          !(|(miss_class_any >> (count + 1)));
    end
  endgenerate

  assign hit_class_any[ARRIVAL_SPAN-1]  = 1'b0;
  assign miss_class_any[ARRIVAL_SPAN-1] = 1'b0;
  assign hit_lead[ARRIVAL_SPAN-1] = 1'b0;
  assign miss_lead[ARRIVAL_SPAN-1] = 1'b0;
  assign hit_any = old_hit_any || (|hit_class_any);

  rrm_rr_arb #(
      .N(DIE_COUNT)
  ) u_hit_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (old_hit),
      .advance    (pick_fire && use_first),
      .grant      (old_hit_grant),
      .grant_valid(old_hit_any)
  );

  rrm_rr_arb #(
      .N(DIE_COUNT)
  ) u_miss_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (old_miss),
      .advance    (pick_fire && use_first && !hit_any),
      .grant      (old_miss_grant),
      .grant_valid(old_miss_any)
  );

  assign old_grant = old_hit_grant | (old_miss_grant & {DIE_COUNT{!hit_any}});
  assign first_grant = old_grant | young_grant;
  assign first_any = |eligible_first;

  // Round robin of other picks
  // Every other die, and the one-beat dies alone, are searched from one shared
  // pointer, and the drain limit only selects between the two grants. The drain time
  // of the command builder then reaches the final select and not the search. The
  // result equals one round robin over the dies that have room.
  reg  [DIE_COUNT-1:0] other_mask_reg;
  wire [DIE_COUNT-1:0] all_grant;
  wire [DIE_COUNT-1:0] all_mask_next;
  wire [DIE_COUNT-1:0] one_grant;
  wire [DIE_COUNT-1:0] one_mask_next;

  rrm_rr_search #(
      .N(DIE_COUNT)
  ) u_all_search (
      .request  (other_all),
      .mask     (other_mask_reg),
      .grant    (all_grant),
      .mask_next(all_mask_next)
  );

  rrm_rr_search #(
      .N(DIE_COUNT)
  ) u_one_search (
      .request  (other_one),
      .mask     (other_mask_reg),
      .grant    (one_grant),
      .mask_next(one_mask_next)
  );

  assign normal_grant = room_two ? all_grant : room_one ? one_grant : {DIE_COUNT{1'b0}};
  assign other_any = room_two ? (|other_all) : (room_one && (|other_one));

  always @(posedge clk) begin
    if (!rst_n) begin
      other_mask_reg <= {DIE_COUNT{1'b1}};
    end else if (pick_fire && !use_first) begin
      other_mask_reg <= room_two ? all_mask_next : one_mask_next;
    end
  end

  // Bounded priority of first ops
  always @(posedge clk) begin
    if (!rst_n) begin
      first_age_reg <= {`RRM_FIRST_AGE_W{1'b0}};
    end else if (pick_fire) begin
      if (!use_first) begin
        first_age_reg <= {`RRM_FIRST_AGE_W{1'b0}};
      end else if (other_wait && (first_age_reg != {`RRM_FIRST_AGE_W{1'b1}})) begin
        first_age_reg <= first_age_reg + 1'b1;
      end
    end
  end

  // The kind of a pick is known per die ahead of the grant. The one-hot grant
  // then selects the flags and the queue heads directly, and the die state
  // takes the per-die kinds, so no selected value is broadcast to all dies.
  // The encoded index only goes into the issue stage register.
  // A group at the head takes its die even when the die is out of service,
  // and then ends its members at once.
  assign restore_kind = ~eligible_cont & restore_want;
  assign take_kind = ~eligible_cont & ~restore_want & head_group;
  assign drain_kind = ~eligible_cont & ~restore_want & ~head_group & out_of_service;
  assign new_kind = ~eligible_cont & ~restore_want & ~head_group & ~out_of_service;

  assign pick_grant = grant;
  assign pick_bg_select = use_bg;
  assign pick_new_select = new_kind;
  assign pick_take_select = take_kind;
  assign pick_restore_select = restore_kind;
  assign pick_drain_select = drain_kind;

  // CANDIDATE FIELDS
  // The fields of the first-op grant and of the other grant are gathered
  // apart, and use_first only chooses between the two finished words. It
  // comes late and reaches every die, so it must not lie in front of the
  // gathering. Each die offers its owner context or its queue head ahead of
  // the grant, so a context is one AND-OR over the dies.
  wire [      2*DIE_COUNT-1:0] candidate_grant;
  wire [                  1:0] candidate_cont;
  wire [                  1:0] candidate_restore;
  wire [                  1:0] candidate_drain;
  wire [                  1:0] candidate_group;
  wire [                  1:0] candidate_two;
  wire [      2*DIE_IDX_W-1:0] candidate_index;
  wire [      2*RRM_CTX_W-1:0] candidate_ctx;
  wire [      2*RRM_CTX_W-1:0] candidate_node;
  wire [2*RRM_GRP_PLACE_W-1:0] candidate_place;
  wire                         choice;

  assign candidate_grant = {normal_grant, first_grant};

  genvar candidate;
  generate
    for (candidate = 0; candidate < 2; candidate = candidate + 1) begin : g_candidate
      wire    [      DIE_COUNT-1:0] one_hot;
      reg     [      DIE_IDX_W-1:0] index;
      reg     [      RRM_CTX_W-1:0] ctx;
      reg     [      RRM_CTX_W-1:0] node;
      reg     [RRM_GRP_PLACE_W-1:0] place;
      integer                       bit_die;

      assign one_hot = candidate_grant[candidate*DIE_COUNT+:DIE_COUNT];
      assign candidate_cont[candidate] = |(one_hot & eligible_cont);
      assign candidate_restore[candidate] = |(one_hot & restore_kind);
      assign candidate_drain[candidate] = |(one_hot & drain_kind);
      assign candidate_group[candidate] = |(one_hot & (cont_group | take_kind));
      assign candidate_two[candidate] = |(one_hot & two_beat);

      always @(*) begin
        index = {DIE_IDX_W{1'b0}};
        ctx   = {RRM_CTX_W{1'b0}};
        node  = {RRM_CTX_W{1'b0}};
        place = {RRM_GRP_PLACE_W{1'b0}};
        for (bit_die = 0; bit_die < DIE_COUNT; bit_die = bit_die + 1) begin
          if (one_hot[bit_die]) begin
            index = index | bit_die[DIE_IDX_W-1:0];
          end
          ctx = ctx | ({RRM_CTX_W{one_hot[bit_die]}} &
              (cont_group[bit_die] ? group_ctx[bit_die*RRM_CTX_W+:RRM_CTX_W] :
              cont_single[bit_die] ? own_ctx[bit_die*RRM_CTX_W+:RRM_CTX_W] :
              die_head[bit_die*RRM_CTX_W+:RRM_CTX_W]));
          node = node | ({RRM_CTX_W{one_hot[bit_die]}} &
              die_head_node[bit_die*RRM_CTX_W+:RRM_CTX_W]);
          place = place | ({RRM_GRP_PLACE_W{one_hot[bit_die]}} &
              group_place[bit_die*RRM_GRP_PLACE_W+:RRM_GRP_PLACE_W]);
        end
      end

      assign candidate_index[candidate*DIE_IDX_W+:DIE_IDX_W] = index;
      assign candidate_ctx[candidate*RRM_CTX_W+:RRM_CTX_W] = ctx;
      assign candidate_node[candidate*RRM_CTX_W+:RRM_CTX_W] = node;
      assign candidate_place[candidate*RRM_GRP_PLACE_W+:RRM_GRP_PLACE_W] = place;
    end
  endgenerate

  assign choice = !use_first;
  assign pick_cont = candidate_cont[choice];
  assign pick_restore = candidate_restore[choice];
  assign pick_drain = candidate_drain[choice];
  assign pick_group = candidate_group[choice];
  assign pick_two = candidate_two[choice];
  assign pop_valid = pick_fire && !pick_cont && !pick_restore;
  assign pick_index = candidate_index[choice*DIE_IDX_W+:DIE_IDX_W];
  assign pick_ctx = candidate_ctx[choice*RRM_CTX_W+:RRM_CTX_W];
  assign pick_node = candidate_node[choice*RRM_CTX_W+:RRM_CTX_W];
  assign pick_place = candidate_place[choice*RRM_GRP_PLACE_W+:RRM_GRP_PLACE_W];

endmodule
