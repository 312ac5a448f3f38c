// Request intake: tag check at the port, then allocation and descriptor broadcast from registers.
`include "rrm_widths.vh"

module rrm_intake #(
    parameter integer DIE_COUNT = 128,
    parameter integer CTX_COUNT = 256,
    parameter integer XOR_EN = 1,
    parameter integer CTX_TOTAL = 272
) (
    input wire clk,
    input wire rst_n,

    // HOST REQUESTS
    input  wire                  s_req_tvalid,
    output wire                  s_req_tready,
    input  wire [`RRM_REQ_W-1:0] s_req_tdata,
    input  wire                  s_req_tlast,

    // XOR MEMBER REQUESTS
    input  wire                   mreq_valid,
    output wire                   mreq_ready,
    input  wire [ `RRM_CTX_W-1:0] mreq_ctx,
    input  wire [ `RRM_REQ_W-1:0] mreq_data,
    input  wire [`RRM_USEC_W-1:0] mreq_deadline,

    // ADMISSION
    input wire cache_ready,
    input wire first_room,

    // CONFIGURATION AND TIME
    input wire [      `RRM_ZONE_REG_W-1:0] cfg_zone0,
    input wire [      `RRM_ZONE_REG_W-1:0] cfg_zone1,
    input wire [      `RRM_ZONE_REG_W-1:0] cfg_zone2,
    input wire [      `RRM_ZONE_REG_W-1:0] cfg_wl_last,
    input wire                             cfg_interp_enable,
    input wire                             cfg_interp_edge,
    input wire [          `RRM_CONF_W-1:0] cfg_interp_min_conf,
    input wire                             cfg_temp_enable,
    input wire [          `RRM_TEMP_W-1:0] cfg_temp_ref,
    input wire [DIE_COUNT*`RRM_TEMP_W-1:0] cfg_die_temp,
    input wire [        `RRM_BUDGET_W-1:0] cfg_time_budget,
    input wire                             active_bank,
    input wire [          `RRM_USEC_W-1:0] usec_now,
    input wire                             cfg_plane_independent,
    input wire [     `RRM_PLANE_GAP_W-1:0] cfg_plane_gap,

    // CONTEXT TABLE
    input  wire [           CTX_TOTAL-1:0] live_vector,
    input  wire [`RRM_GEN_W*CTX_TOTAL-1:0] gen_vector,
    output wire                            alloc_valid,
    output wire [          `RRM_CTX_W-1:0] alloc_ctx,
    output wire [          `RRM_GEN_W-1:0] alloc_gen,
    output wire [         `RRM_USEC_W-1:0] alloc_deadline,

    // DESCRIPTOR BROADCAST
    output wire                  desc_wr_valid,
    output wire [`RRM_CTX_W-1:0] desc_wr_ctx,
    output wire [`RRM_DSC_W-1:0] desc_wr_data,

    // LOOKUP REQUEST
    output wire                         lookup_valid,
    output wire [       `RRM_CTX_W-1:0] lookup_ctx,
    output wire [       `RRM_GEN_W-1:0] lookup_gen,
    output wire [       `RRM_DIE_W-1:0] lookup_die,
    output wire [     `RRM_BLOCK_W-1:0] lookup_block,
    output wire [      `RRM_ZONE_W-1:0] lookup_zone,
    output wire [        `RRM_PT_W-1:0] lookup_pt,
    output wire                         lookup_host,
    output wire [    `RRM_CW_COUNT-1:0] lookup_cwmask,
    output wire                         lookup_nbr_valid,
    output wire                         lookup_extrap,
    output wire [      `RRM_ZONE_W-1:0] lookup_nbr_zone,
    output wire [  `RRM_INTERP_T_W-1:0] lookup_weight,
    output wire [      `RRM_CONF_W-1:0] lookup_min_conf,
    output wire                         lookup_bank,
    output wire [`RRM_TEMP_DELTA_W-1:0] lookup_temp_delta,
    output wire                         lookup_grp,
    output wire [       `RRM_GRP_W-1:0] lookup_grp_slot,
    output wire [ `RRM_GRP_PLACE_W-1:0] lookup_grp_place,

    // MULTI-PLANE GROUPS
    input  wire                  grp_free_valid,
    input  wire [`RRM_GRP_W-1:0] grp_free_slot,
    output wire                  grp_close_valid,
    output wire [`RRM_GRP_W-1:0] grp_close_slot,
    output wire                  plane_busy_jobs,

    // BANK BINDING
    output wire bind_valid,
    output wire bind_bank,

    // ABORT EVENTS
    output wire                  abt_valid,
    input  wire                  abt_ready,
    output wire [`RRM_CTX_W-1:0] abt_ctx,
    output wire [`RRM_GEN_W-1:0] abt_gen,

    // EVENT COUNTS
    output wire cnt_requests,
    output wire cnt_dup_tag,
    output wire cnt_bad_req,
    output wire cnt_plane_single
);

  `include "rrm_defs.vh"

  localparam integer ABT_W = RRM_CTX_W + RRM_GEN_W;
  localparam integer ABT_LEVEL_W = $clog2(CTX_TOTAL + 1);
  localparam [RRM_CTX_W-1:0] MEMBER_FIRST = CTX_COUNT[RRM_CTX_W-1:0];
  localparam [RRM_CTX_W:0] CTX_LIMIT = CTX_TOTAL[RRM_CTX_W:0];
  localparam [RRM_DIE_W:0] DIE_LIMIT = DIE_COUNT[RRM_DIE_W:0];
  localparam integer INDEX_SPAN = 1 << RRM_CTX_W;
  localparam integer TAG_SPAN = 1 << RRM_TAG_W;
  localparam integer PAD_W = INDEX_SPAN - CTX_TOTAL;
  localparam integer ABT_ADMIT_COUNT = CTX_TOTAL - 1;
  localparam [ABT_LEVEL_W-1:0] ABT_ADMIT_LEVEL = ABT_ADMIT_COUNT[ABT_LEVEL_W-1:0];

  // ZONE GEOMETRY
  localparam integer BOUND_W = `RRM_ZONE_REG_W;
  localparam integer CENTRE_W = BOUND_W + 1;  // signed
  localparam integer DIST_W = BOUND_W + 1;
  localparam integer T_W = RRM_INTERP_T_W;
  localparam integer SCALED_W = DIST_W + T_W;
  localparam integer STEP_COUNT = (1 << T_W) - 1;
  localparam integer ODD_COUNT = (STEP_COUNT + 1) / 2;
  localparam integer ZONE_COUNT = 4;
  localparam integer PAIR_COUNT = ZONE_COUNT - 1;
  localparam integer ODD_BITS = ODD_COUNT * SCALED_W;

  // TEMPERATURE
  localparam integer TEMP_W = RRM_TEMP_W;
  localparam integer DELTA_W = RRM_TEMP_DELTA_W;
  localparam integer DIE_SPAN = 1 << RRM_DIE_W;

  // ADMISSION
  wire abt_room;
  wire admit;
  wire member_take;
  wire member_sel;
  wire host_take;
  wire take;

  // Member requests go first because the XOR engine waits on them, and they are few.
  assign admit = rst_n && cache_ready && first_room && abt_room;
  assign mreq_ready = (XOR_EN != 0) && admit;
  assign s_req_tready = admit && !((XOR_EN != 0) && mreq_valid);
  assign member_take = mreq_valid && mreq_ready;
  assign host_take = s_req_tvalid && s_req_tready;
  assign take = member_take || host_take;

  // A waiting member request blocks the host port, so it alone selects the
  // request fields. The admission inputs then reach only the valid bits, not the
  // deadline adder behind the field multiplexers.
  assign member_sel = (XOR_EN != 0) && mreq_valid;

  // BROADCAST AND ABORT STATE
  reg                       desc_valid_reg;
  reg  [     RRM_CTX_W-1:0] desc_ctx_reg;
  reg  [     RRM_GEN_W-1:0] desc_gen_reg;  // generation before the allocation
  reg  [     RRM_DSC_W-1:0] desc_data_reg;
  reg                       abt_push_reg;
  reg                       cnt_requests_reg;
  reg                       cnt_dup_tag_reg;
  reg                       cnt_bad_req_reg;
  reg                       nbr_valid_reg;
  reg  [    RRM_ZONE_W-1:0] nbr_zone_reg;
  reg                       extrap_reg;
  reg                       side_above_reg;
  reg  [      CENTRE_W-1:0] centre_reg;
  reg  [      ODD_BITS-1:0] odds_sent_reg;
  reg  [    RRM_CONF_W-1:0] min_conf_sent_reg;
  reg  [       DELTA_W-1:0] temp_delta_reg;  // signed

  // REQUEST SELECT
  wire [     RRM_REQ_W-1:0] req_data;
  wire [     RRM_CTX_W-1:0] req_ctx;
  wire [     RRM_TAG_W-1:0] host_tag;
  wire [RRM_REQ_KIND_W-1:0] req_kind;
  wire                      host_tag_ok;
  wire                      member_ctx_ok;
  wire                      req_in_range;
  wire                      req_pending;
  wire                      req_live;
  wire [     RRM_GEN_W-1:0] req_gen;

  assign req_data = member_sel ? mreq_data : s_req_tdata;
  assign host_tag = s_req_tdata[RRM_REQ_TAG_LSB+:RRM_TAG_W];
  assign req_ctx  = member_sel ? mreq_ctx : {{(RRM_CTX_W - RRM_TAG_W) {1'b0}}, host_tag};
  assign req_kind = req_data[RRM_REQ_KIND_LSB+:RRM_REQ_KIND_W];

  // Padded copies let a 9-bit context index every vector without running off its end.
  wire [          INDEX_SPAN-1:0] live_padded;
  wire [RRM_GEN_W*INDEX_SPAN-1:0] gen_padded;

  assign live_padded = {{PAD_W{1'b0}}, live_vector};
  assign gen_padded = {{(RRM_GEN_W * PAD_W) {1'b0}}, gen_vector};

  // A member request must name a reserved context, never a host tag.
  assign member_ctx_ok = (mreq_ctx >= MEMBER_FIRST) && ({1'b0, mreq_ctx} < CTX_LIMIT);

  // HOST TAG RANGE
  // A host tag at or above CTX_COUNT would land on a member context or past the
  // table. Only a build with fewer contexts than tags has the compare, so the
  // full-size port keeps its timing.
  generate
    if (CTX_COUNT < TAG_SPAN) begin : g_tag_check
      localparam [RRM_TAG_W-1:0] TAG_LIMIT = CTX_COUNT[RRM_TAG_W-1:0];
      assign host_tag_ok = (host_tag < TAG_LIMIT);
    end else begin : g_tag_all
      assign host_tag_ok = 1'b1;
    end
  endgenerate

  assign req_in_range = member_sel ? member_ctx_ok : host_tag_ok;

  // The context table is written a cycle after the tag check, so the allocation
  // still in the broadcast registers counts as live, with its new generation.
  assign req_pending = desc_valid_reg && (desc_ctx_reg == req_ctx);
  assign req_live = req_in_range && (live_padded[req_ctx] || req_pending);
  assign req_gen = req_pending ? alloc_gen : gen_padded[req_ctx*RRM_GEN_W+:RRM_GEN_W];

  // REQUEST CLASSES
  // A read for a die the build does not have is refused like a reserved kind,
  // because its die index would be truncated onto another die.
  wire die_ok;
  wire is_read;
  wire is_abort;
  wire alloc_take;
  wire dup_read;
  wire abort_live;
  wire bad_request;

  assign die_ok = ({1'b0, req_data[RRM_REQ_DIE_LSB+:RRM_DIE_W]} < DIE_LIMIT);
  assign is_read = (req_kind == RRM_KIND_READ) && die_ok;
  assign is_abort = (req_kind == RRM_KIND_ABORT);
  assign alloc_take = take && req_in_range && is_read && !req_live;
  assign dup_read = take && req_in_range && is_read && req_live;
  assign abort_live = take && is_abort && req_live;
  assign bad_request = take && !(is_read && req_in_range) && !abort_live;

  // MULTI-PLANE PACKETS
  // A member read is not a transfer on s_req, and it blocks the host port, so
  // only a host handshake reaches the packet.
  wire slots_held;

  rrm_intake_group u_group (
      .clk                  (clk),
      .rst_n                (rst_n),
      .transfer             (host_take),
      .last                 (s_req_tlast),
      .read_taken           (host_take && alloc_take),
      .request              (s_req_tdata),
      .bank                 (active_bank),
      .cfg_plane_independent(cfg_plane_independent),
      .cfg_plane_gap        (cfg_plane_gap),
      .grp_free_valid       (grp_free_valid),
      .grp_free_slot        (grp_free_slot),
      .lookup_grp           (lookup_grp),
      .lookup_grp_slot      (lookup_grp_slot),
      .lookup_grp_place     (lookup_grp_place),
      .grp_close_valid      (grp_close_valid),
      .grp_close_slot       (grp_close_slot),
      .slots_held           (slots_held),
      .cnt_plane_single     (cnt_plane_single)
  );

  // A read taken now and an allocation still in the broadcast registers are not
  // in the live vector yet. A read whose tag is live adds nothing.
  assign plane_busy_jobs = slots_held || (|live_vector) || desc_valid_reg ||
                           (take && is_read && req_in_range);

  // COMMITTED REGISTER STATE
  wire [          3*BOUND_W-1:0] committed_bounds;
  wire                           committed_enable;
  wire                           committed_edge;
  wire [         RRM_CONF_W-1:0] committed_min_conf;
  wire [ZONE_COUNT*CENTRE_W-1:0] committed_centres;
  wire [         PAIR_COUNT-1:0] committed_pair_ok;
  wire [PAIR_COUNT*ODD_BITS-1:0] committed_odds;
  wire                           committed_temp_enable;
  wire [             TEMP_W-1:0] committed_temp_ref;

  rrm_intake_state #(
      .CENTRES_W(ZONE_COUNT * CENTRE_W),
      .ODDS_W   (PAIR_COUNT * ODD_BITS)
  ) u_state (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_zone0            (cfg_zone0),
      .cfg_zone1            (cfg_zone1),
      .cfg_zone2            (cfg_zone2),
      .cfg_wl_last          (cfg_wl_last),
      .cfg_interp_enable    (cfg_interp_enable),
      .cfg_interp_edge      (cfg_interp_edge),
      .cfg_interp_min_conf  (cfg_interp_min_conf),
      .cfg_temp_enable      (cfg_temp_enable),
      .cfg_temp_ref         (cfg_temp_ref),
      .committed_bounds     (committed_bounds),
      .committed_enable     (committed_enable),
      .committed_edge       (committed_edge),
      .committed_min_conf   (committed_min_conf),
      .committed_centres    (committed_centres),
      .committed_pair_ok    (committed_pair_ok),
      .committed_odds       (committed_odds),
      .committed_temp_enable(committed_temp_enable),
      .committed_temp_ref   (committed_temp_ref)
  );

  // DESCRIPTOR FIELDS
  wire [   RRM_WL_W-1:0] req_wl;
  wire [ RRM_ZONE_W-1:0] req_zone;
  wire [RRM_BUDGET_W-1:0] host_budget;
  wire [RRM_BUDGET_W-1:0] budget;
  wire [ RRM_USEC_W-1:0] host_deadline;
  wire [ RRM_USEC_W-1:0] deadline;
  wire [  RRM_DSC_W-1:0] descriptor;

  assign req_wl = req_data[RRM_REQ_WL_LSB+:RRM_WL_W];
  assign req_zone = (req_wl >= committed_bounds[2*BOUND_W+:BOUND_W]) ? 2'd3 :
                    (req_wl >= committed_bounds[BOUND_W+:BOUND_W]) ? 2'd2 :
                    (req_wl >= committed_bounds[0+:BOUND_W]) ? 2'd1 : 2'd0;
  // A member read runs to the deadline of the job it serves.
  assign host_budget = s_req_tdata[RRM_REQ_BUDGET_LSB+:RRM_BUDGET_W];
  assign budget = (host_budget != {RRM_BUDGET_W{1'b0}}) ? host_budget : cfg_time_budget;
  assign host_deadline = usec_now + {{(RRM_USEC_W - RRM_BUDGET_W) {1'b0}}, budget};
  assign deadline = member_sel ? mreq_deadline : host_deadline;

  assign descriptor[RRM_DSC_DIE_LSB+:RRM_DIE_W] = req_data[RRM_REQ_DIE_LSB+:RRM_DIE_W];
  assign descriptor[RRM_DSC_PLANE_LSB+:RRM_PLANE_W] = req_data[RRM_REQ_PLANE_LSB+:RRM_PLANE_W];
  assign descriptor[RRM_DSC_BLOCK_LSB+:RRM_BLOCK_W] = req_data[RRM_REQ_BLOCK_LSB+:RRM_BLOCK_W];
  assign descriptor[RRM_DSC_WL_LSB+:RRM_WL_W] = req_wl;
  assign descriptor[RRM_DSC_ZONE_LSB+:RRM_ZONE_W] = req_zone;
  assign descriptor[RRM_DSC_PT_LSB+:RRM_PT_W] = req_data[RRM_REQ_PT_LSB+:RRM_PT_W];
  assign descriptor[RRM_DSC_CWMASK_LSB+:RRM_CW_COUNT] = req_data[RRM_REQ_CWMASK_LSB+:RRM_CW_COUNT];
  assign descriptor[RRM_DSC_HOST_BIT] = req_data[RRM_REQ_HOST_BIT];
  assign descriptor[RRM_DSC_BANK_BIT] = active_bank;
  assign descriptor[RRM_DSC_DEADLINE_LSB+:RRM_USEC_W] = deadline;
  assign descriptor[RRM_DSC_BUF_LSB+:RRM_BUF_W] = req_data[RRM_REQ_BUF_LSB+:RRM_BUF_W];

  // NEIGHBOUR DECISION
  // The wordline meets all four centres at once and the zone only selects the
  // results, so the port path holds one compare and a multiplexer. A read takes
  // the zone on its own side when that pairs, else with the edge bit the zone on
  // its other side, from which it extrapolates.
  wire [ZONE_COUNT-1:0] below_centre;
  wire [ZONE_COUNT-1:0] above_centre;
  wire [ZONE_COUNT-1:0] lower_ok;
  wire [ZONE_COUNT-1:0] upper_ok;
  wire [ZONE_COUNT-1:0] zone_found;
  wire [ZONE_COUNT-1:0] zone_up;  // neighbour above the zone
  wire [ZONE_COUNT-1:0] zone_extrap;
  wire                  side_above;
  wire                  nbr_found;
  wire                  nbr_up;
  wire                  nbr_extrap;
  wire [RRM_ZONE_W-1:0] nbr_zone;
  wire [PAIR_COUNT-1:0] pair_select;
  reg  [  CENTRE_W-1:0] zone_centre;
  reg  [  ODD_BITS-1:0] pair_odds;

  genvar zone_index;
  genvar pair_index;
  generate
    for (zone_index = 0; zone_index < ZONE_COUNT; zone_index = zone_index + 1) begin : g_side
      wire [CENTRE_W-1:0] centre;
      wire [CENTRE_W-1:0] wordline;

      assign centre = committed_centres[zone_index*CENTRE_W+:CENTRE_W];
      assign wordline = {{(CENTRE_W - RRM_WL_W) {1'b0}}, req_wl};
      assign below_centre[zone_index] = ($signed(wordline) < $signed(centre));
      assign above_centre[zone_index] = ($signed(wordline) > $signed(centre));

      assign zone_found[zone_index] =
          (below_centre[zone_index] && (lower_ok[zone_index] ||
                                        (committed_edge && upper_ok[zone_index]))) ||
          (above_centre[zone_index] && (upper_ok[zone_index] ||
                                        (committed_edge && lower_ok[zone_index])));
      assign zone_up[zone_index] = above_centre[zone_index] ? upper_ok[zone_index] :
                                                              !lower_ok[zone_index];
      assign zone_extrap[zone_index] = above_centre[zone_index] ? !upper_ok[zone_index] :
                                                                  !lower_ok[zone_index];
    end

    for (pair_index = 0; pair_index < PAIR_COUNT; pair_index = pair_index + 1) begin : g_select
      assign pair_select[pair_index] = nbr_up ? (req_zone == pair_index) :
                                                (req_zone == pair_index + 1);
    end
  endgenerate

  assign lower_ok = {committed_pair_ok, 1'b0};
  assign upper_ok = {1'b0, committed_pair_ok};
  assign side_above = above_centre[req_zone];
  assign nbr_found = committed_enable && zone_found[req_zone];
  assign nbr_up = zone_up[req_zone];
  assign nbr_extrap = zone_extrap[req_zone];
  assign nbr_zone = nbr_up ? req_zone + 1'b1 : req_zone - 1'b1;

  always @(*) begin
    case (req_zone)
      2'd0: zone_centre = committed_centres[0+:CENTRE_W];
      2'd1: zone_centre = committed_centres[CENTRE_W+:CENTRE_W];
      2'd2: zone_centre = committed_centres[2*CENTRE_W+:CENTRE_W];
      default: zone_centre = committed_centres[3*CENTRE_W+:CENTRE_W];
    endcase
  end

  // A read without a neighbour sends no multiples, so its weight is 0 and the lookup
  // never carries the multiples of a pair that does not pair.
  integer pair_term;
  always @(*) begin
    pair_odds = {ODD_BITS{1'b0}};
    for (pair_term = 0; pair_term < PAIR_COUNT; pair_term = pair_term + 1) begin
      pair_odds = pair_odds | ({ODD_BITS{nbr_found && pair_select[pair_term]}} &
                               committed_odds[pair_term*ODD_BITS+:ODD_BITS]);
    end
  end

  // DIE TEMPERATURE
  // DIE_TEMP reaches this port three stages late already, so the request's byte is
  // selected straight from it in the take cycle, beside the committed TEMP_CFG. The
  // difference is formed in the same cycle, so the cache's products start at a register.
  wire [TEMP_W*DIE_SPAN-1:0] die_temp_padded;
  wire [      RRM_DIE_W-1:0] req_die;
  wire [         TEMP_W-1:0] req_die_temp;
  wire [        DELTA_W-1:0] temp_delta;

  generate
    if (DIE_COUNT < DIE_SPAN) begin : g_temp_pad
      assign die_temp_padded = {{(TEMP_W * (DIE_SPAN - DIE_COUNT)) {1'b0}}, cfg_die_temp};
    end else begin : g_temp_full
      assign die_temp_padded = cfg_die_temp;
    end
  endgenerate

  assign req_die = req_data[RRM_REQ_DIE_LSB+:RRM_DIE_W];
  assign req_die_temp = die_temp_padded[req_die*TEMP_W+:TEMP_W];
  assign temp_delta = committed_temp_enable ?
      {req_die_temp[TEMP_W-1], req_die_temp} - {committed_temp_ref[TEMP_W-1], committed_temp_ref} :
      {DELTA_W{1'b0}};

  // BROADCAST REGISTERS
  // The fields load in every cycle, so the port reaches no enable tree. Only the
  // valid bits follow the tag check.
  always @(posedge clk) begin
    if (!rst_n) begin
      desc_valid_reg   <= 1'b0;
      abt_push_reg     <= 1'b0;
      cnt_requests_reg <= 1'b0;
      cnt_dup_tag_reg  <= 1'b0;
      cnt_bad_req_reg  <= 1'b0;
      nbr_valid_reg    <= 1'b0;
    end else begin
      desc_valid_reg   <= alloc_take;
      abt_push_reg     <= abort_live;
      cnt_requests_reg <= alloc_take && host_take;
      cnt_dup_tag_reg  <= dup_read;
      cnt_bad_req_reg  <= bad_request;
      nbr_valid_reg    <= nbr_found;
    end
  end

  always @(posedge clk) begin
    desc_ctx_reg      <= req_ctx;
    desc_gen_reg      <= req_gen;
    desc_data_reg     <= descriptor;
    nbr_zone_reg      <= nbr_zone;
    extrap_reg        <= nbr_extrap;
    side_above_reg    <= side_above;
    centre_reg        <= zone_centre;
    odds_sent_reg     <= pair_odds;
    min_conf_sent_reg <= committed_min_conf;
    temp_delta_reg    <= temp_delta;
  end

  // INTERPOLATION WEIGHT
  // The weight is the number of multiples k * D, k from 1 to 15, at or below
  // 16 d, with D of the chosen pair and d on the read's own side. The multiples
  // rise with k, so the compares form a thermometer code and its top edge gives
  // the count.
  wire [RRM_WL_W-1:0] sent_wl;
  wire [CENTRE_W-1:0] sent_wl_ext;
  wire [  DIST_W-1:0] rise;
  wire [  DIST_W-1:0] fall;
  wire [  DIST_W-1:0] offset;
  wire [SCALED_W-1:0] scaled;
  wire [STEP_COUNT:1] reached;
  reg  [     T_W-1:0] weight;

  assign sent_wl = desc_data_reg[RRM_DSC_WL_LSB+:RRM_WL_W];
  assign sent_wl_ext = {{(CENTRE_W - RRM_WL_W) {1'b0}}, sent_wl};
  assign rise = sent_wl_ext - centre_reg;
  assign fall = centre_reg - sent_wl_ext;
  assign offset = side_above_reg ? rise : fall;
  assign scaled = {offset, {T_W{1'b0}}};

  genvar step_index;
  generate
    for (step_index = 1; step_index <= STEP_COUNT; step_index = step_index + 1) begin : g_step
      localparam integer SHIFT = (step_index % 2 == 1) ? 0 : (step_index % 4 == 2) ? 1 :
                                 (step_index % 8 == 4) ? 2 : 3;
      localparam integer ODD = (step_index >> SHIFT) / 2;
      wire [SCALED_W-1:0] odd_multiple;
      wire [SCALED_W-1:0] multiple;

      assign odd_multiple = odds_sent_reg[ODD*SCALED_W+:SCALED_W];
      assign multiple = odd_multiple << SHIFT;
      assign reached[step_index] = (multiple <= scaled);
    end
  endgenerate

  integer step_term;
  always @(*) begin
    weight = {T_W{1'b0}};
    for (step_term = 1; step_term < STEP_COUNT; step_term = step_term + 1) begin
      if (reached[step_term] && !reached[step_term+1]) begin
        weight = weight | step_term[T_W-1:0];
      end
    end
    if (reached[STEP_COUNT]) begin
      weight = STEP_COUNT[T_W-1:0];
    end
  end

  // CONTEXT TABLE WRITE
  // The table is written from the broadcast registers, so the decode to every
  // context starts at a register and not at the port.
  assign alloc_valid = desc_valid_reg;
  assign alloc_ctx = desc_ctx_reg;
  assign alloc_gen = desc_gen_reg + 1'b1;
  assign alloc_deadline = desc_data_reg[RRM_DSC_DEADLINE_LSB+:RRM_USEC_W];

  assign desc_wr_valid = desc_valid_reg;
  assign desc_wr_ctx = desc_ctx_reg;
  assign desc_wr_data = desc_data_reg;

  assign lookup_valid = desc_valid_reg;
  assign lookup_ctx = desc_ctx_reg;
  assign lookup_gen = alloc_gen;
  assign lookup_die = desc_data_reg[RRM_DSC_DIE_LSB+:RRM_DIE_W];
  assign lookup_block = desc_data_reg[RRM_DSC_BLOCK_LSB+:RRM_BLOCK_W];
  assign lookup_zone = desc_data_reg[RRM_DSC_ZONE_LSB+:RRM_ZONE_W];
  assign lookup_pt = desc_data_reg[RRM_DSC_PT_LSB+:RRM_PT_W];
  assign lookup_host = desc_data_reg[RRM_DSC_HOST_BIT];
  assign lookup_cwmask = desc_data_reg[RRM_DSC_CWMASK_LSB+:RRM_CW_COUNT];
  assign lookup_nbr_valid = desc_valid_reg && nbr_valid_reg;
  assign lookup_extrap = lookup_nbr_valid && extrap_reg;
  assign lookup_nbr_zone = nbr_zone_reg;
  assign lookup_weight = lookup_nbr_valid ? weight : {T_W{1'b0}};
  assign lookup_min_conf = min_conf_sent_reg;
  assign lookup_bank = desc_data_reg[RRM_DSC_BANK_BIT];
  assign lookup_temp_delta = temp_delta_reg;

  assign bind_valid = desc_valid_reg;
  assign bind_bank = desc_data_reg[RRM_DSC_BANK_BIT];

  assign cnt_requests = cnt_requests_reg;
  assign cnt_dup_tag = cnt_dup_tag_reg;
  assign cnt_bad_req = cnt_bad_req_reg;

  // ABORT QUEUE
  // Sized for one abort per context. Repeated aborts of one tag can still fill it, and intake
  // then stops accepting requests until the policy drains it, so no abort is dropped. An
  // abort enters the queue a cycle after its tag check, so intake admits a request only
  // while two entries are free.
  wire                   abt_in_ready;
  wire [      ABT_W-1:0] abt_data;
  wire [ABT_LEVEL_W-1:0] abt_level;

  assign abt_room = (abt_level < ABT_ADMIT_LEVEL);

  rrm_fifo #(
      .WIDTH(ABT_W),
      .DEPTH(CTX_TOTAL)
  ) u_abt_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (abt_push_reg),
      .in_ready (abt_in_ready),
      .in_data  ({desc_gen_reg, desc_ctx_reg}),
      .out_valid(abt_valid),
      .out_ready(abt_ready),
      .out_data (abt_data),
      .level    (abt_level)
  );

  assign abt_ctx = abt_data[0+:RRM_CTX_W];
  assign abt_gen = abt_data[RRM_CTX_W+:RRM_GEN_W];

  wire unused_ok = abt_in_ready;

endmodule
