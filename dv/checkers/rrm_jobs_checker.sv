// Handshake, liveness and exactly-once checks for the job intake and completion unit.
`include "rrm_widths.vh"

module rrm_jobs_checker #(
    parameter integer DIE_COUNT = 128,
    parameter integer CTX_COUNT = 256,
    parameter integer CTX_TOTAL = 272
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    s_req_tvalid,
    input wire                    s_req_tready,
    input wire [  `RRM_REQ_W-1:0] s_req_tdata,
    input wire                    m_cpl_tvalid,
    input wire                    m_cpl_tready,
    input wire [  `RRM_CPL_W-1:0] m_cpl_tdata,
    input wire                    cache_ready,
    input wire                    first_room,
    input wire                    mreq_valid,
    input wire                    mreq_ready,
    input wire [  `RRM_REQ_W-1:0] mreq_data,
    input wire                    xcpl_valid,
    input wire                    xcpl_ready,
    input wire [  `RRM_CTX_W-1:0] xcpl_ctx,
    input wire                    upd_valid,
    input wire                    upd_ready,
    input wire [  `RRM_DIE_W-1:0] upd_die,
    input wire [`RRM_BLOCK_W-1:0] upd_block,
    input wire [`RRM_HC_OFFSETS_W-1:0] upd_offsets,
    input wire                    tev_valid,
    input wire                    tev_ready,
    input wire [  `RRM_CTX_W-1:0] tev_ctx,
    input wire                    tev_kind,
    input wire                    abt_valid,
    input wire                    abt_ready,
    input wire [  `RRM_CTX_W-1:0] abt_ctx,
    input wire [  `RRM_GEN_W-1:0] abt_gen,
    input wire                    cmp_valid,
    input wire [  `RRM_CTX_W-1:0] cmp_ctx,
    input wire [  `RRM_GEN_W-1:0] cmp_gen,
    input wire                    desc_wr_valid,
    input wire [  `RRM_CTX_W-1:0] desc_wr_ctx,
    input wire                    lookup_valid,
    input wire                    bind_valid,
    input wire                    release_valid,
    input wire [   CTX_TOTAL-1:0] live_vector,
    input wire [ 4*CTX_TOTAL-1:0] gen_vector,
    input wire                    alloc_valid,
    input wire [  `RRM_CTX_W-1:0] alloc_ctx,
    input wire                    free_valid,
    input wire [  `RRM_CTX_W-1:0] free_ctx,
    input wire                    alloc_take,
    input wire                    dup_read,
    input wire                    bad_request,
    input wire                    abort_live,
    input wire                    abort_push,
    input wire                    abort_room,
    input wire [ `RRM_ZONE_W-1:0] lookup_zone,
    input wire                    lookup_nbr_valid,
    input wire                    lookup_extrap,
    input wire [ `RRM_ZONE_W-1:0] lookup_nbr_zone,
    input wire [`RRM_INTERP_T_W-1:0] lookup_weight,
    input wire [`RRM_ZONE_REG_W-1:0] cfg_zone0,
    input wire [`RRM_ZONE_REG_W-1:0] cfg_zone1,
    input wire [`RRM_ZONE_REG_W-1:0] cfg_zone2,
    input wire                    cfg_interp_enable,
    input wire                    cfg_interp_edge,
    input wire [ `RRM_CONF_W-1:0] cfg_interp_min_conf,
    input wire [3*`RRM_ZONE_REG_W-1:0] committed_bounds,
    input wire                    committed_enable,
    input wire                    committed_edge,
    input wire [ `RRM_CONF_W-1:0] committed_min_conf,
    input wire                    cfg_temp_enable,
    input wire [ `RRM_TEMP_W-1:0] cfg_temp_ref,
    input wire [DIE_COUNT*`RRM_TEMP_W-1:0] cfg_die_temp,
    input wire                    committed_temp_enable,
    input wire [ `RRM_TEMP_W-1:0] committed_temp_ref,
    input wire [`RRM_TEMP_DELTA_W-1:0] lookup_temp_delta,
    input wire                    packet_open
);

  `include "rrm_defs.vh"

  localparam integer INDEX_SPAN = 1 << RRM_CTX_W;
  localparam [RRM_CTX_W-1:0] MEMBER_FIRST = CTX_COUNT[RRM_CTX_W-1:0];
  localparam [RRM_CTX_W:0] CTX_LIMIT = CTX_TOTAL[RRM_CTX_W:0];

  wire [INDEX_SPAN-1:0] live_padded = {{(INDEX_SPAN - CTX_TOTAL) {1'b0}}, live_vector};
  wire [RRM_GEN_W*INDEX_SPAN-1:0] gen_padded = {
    {(RRM_GEN_W * (INDEX_SPAN - CTX_TOTAL)) {1'b0}}, gen_vector
  };
  wire [RRM_GEN_W-1:0] cmp_ctx_gen = gen_padded[cmp_ctx*RRM_GEN_W+:RRM_GEN_W];
  wire m_cpl_take = m_cpl_tvalid && m_cpl_tready;
  wire xcpl_take = xcpl_valid && xcpl_ready;

  // COMPLETIONS QUEUED PER CONTEXT
  reg [INDEX_SPAN-1:0] queued_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      queued_reg <= {INDEX_SPAN{1'b0}};
    end else begin
      if (free_valid) begin
        queued_reg[free_ctx] <= 1'b0;
      end
      if (cmp_valid) begin
        queued_reg[cmp_ctx] <= 1'b1;
      end
    end
  end

  // STREAM RULES
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_req_tvalid && !s_req_tready |=> s_req_tvalid && $stable(
      s_req_tdata
  ));

  a_cpl_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cpl_tvalid && !m_cpl_tready |=> m_cpl_tvalid && $stable(
      m_cpl_tdata
  ));

  a_xcpl_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      xcpl_valid && !xcpl_ready |=> xcpl_valid && $stable(
      xcpl_ctx
  ));

  a_upd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_valid && !upd_ready |=> upd_valid && $stable(
      upd_die
  ) && $stable(
      upd_block
  ));

  a_tev_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tev_valid && !tev_ready |=> tev_valid && $stable(
      tev_ctx
  ) && $stable(
      tev_kind
  ));

  a_abt_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      abt_valid && !abt_ready |=> abt_valid && $stable(
      abt_ctx
  ) && $stable(
      abt_gen
  ));

  // ADMISSION
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_req_tready && !mreq_ready);

  a_ready_waits_for_cache :
  assert property (@(posedge clk) !cache_ready |-> !s_req_tready && !mreq_ready);

  a_ready_waits_for_room :
  assert property (@(posedge clk) !first_room |-> !s_req_tready && !mreq_ready);

  // TAG CHECK AND BROADCAST REGISTERS
  // A request is judged in its handshake cycle. The context table, the broadcast
  // and the abort queue take the result from registers in the next cycle.
  wire host_take = s_req_tvalid && s_req_tready;
  wire member_take = mreq_valid && mreq_ready;
  wire request_take = host_take || member_take;

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) request_take |-> $onehot(
      {alloc_take, dup_read, bad_request, abort_live}
  ));

  a_no_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      !request_take |-> !alloc_take && !dup_read && !bad_request && !abort_live);

  a_broadcast_after_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_take |=> desc_wr_valid && lookup_valid && bind_valid);

  a_broadcast_only_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) desc_wr_valid |-> $past(alloc_take));

  a_broadcast_host_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_take && host_take |=> desc_wr_ctx == $past(
      {1'b0, s_req_tdata[RRM_REQ_TAG_LSB+:RRM_TAG_W]}
  ));

  a_abort_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) abort_push |-> $past(abort_live));

  a_abort_room :
  assert property (@(posedge clk) disable iff (!rst_n) abort_push |-> abort_room);

  // ALLOCATION
  a_alloc_free_context :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !live_padded[alloc_ctx]);

  a_table_with_broadcast :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid == desc_wr_valid);

  // COMPLETION
  a_cmp_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_valid |-> live_padded[cmp_ctx] && (cmp_gen == cmp_ctx_gen));

  a_cmp_once :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_valid |-> !queued_reg[cmp_ctx]);

  a_cpl_live :
  assert property (@(posedge clk) disable iff (!rst_n) m_cpl_tvalid |-> live_padded[{
    1'b0, m_cpl_tdata[RRM_CPL_TAG_LSB+:RRM_TAG_W]
  }]);

  a_xcpl_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      xcpl_valid |-> live_padded[xcpl_ctx] && (xcpl_ctx >= MEMBER_FIRST));

  a_free_after_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> queued_reg[free_ctx] && live_padded[free_ctx] && (m_cpl_take || xcpl_take));

  a_release_after_free :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |=> release_valid);

  a_abort_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) abt_valid |-> {1'b0, abt_ctx} < CTX_LIMIT);

  // CONTEXTS SEEN FROM THE PORTS
  // A context is live from its descriptor broadcast to its completion handshake. The
  // first context completed while none is tracked must leave within CTX_TOTAL + 4
  // cycles in which the host, the cache and the member sink are all ready.
  reg  [INDEX_SPAN-1:0] port_live_reg;
  reg                   track_valid_reg;
  reg  [ RRM_CTX_W-1:0] track_ctx_reg;
  reg  [           9:0] track_wait_reg;
  wire [ RRM_CTX_W-1:0] cpl_ctx = {1'b0, m_cpl_tdata[RRM_CPL_TAG_LSB+:RRM_TAG_W]};
  wire                  out_take = m_cpl_take || xcpl_take;
  wire [ RRM_CTX_W-1:0] out_ctx = m_cpl_take ? cpl_ctx : xcpl_ctx;

  always @(posedge clk) begin
    if (!rst_n) begin
      port_live_reg   <= {INDEX_SPAN{1'b0}};
      track_valid_reg <= 1'b0;
      track_wait_reg  <= 10'd0;
    end else begin
      if (out_take) begin
        port_live_reg[out_ctx] <= 1'b0;
      end
      if (desc_wr_valid) begin
        port_live_reg[desc_wr_ctx] <= 1'b1;
      end
      if (track_valid_reg && out_take && (out_ctx == track_ctx_reg)) begin
        track_valid_reg <= 1'b0;
        track_wait_reg  <= 10'd0;
      end else if (!track_valid_reg && cmp_valid) begin
        track_valid_reg <= 1'b1;
        track_ctx_reg   <= cmp_ctx;
        track_wait_reg  <= 10'd0;
      end else if (track_valid_reg && m_cpl_tready && upd_ready && xcpl_ready) begin
        track_wait_reg <= track_wait_reg + 10'd1;
      end
    end
  end

  // A request whose tag is live at its handshake, from the cycle of its broadcast up
  // to the cycle of its completion handshake, allocates nothing.
  wire [RRM_CTX_W-1:0] req_tag = {1'b0, s_req_tdata[RRM_REQ_TAG_LSB+:RRM_TAG_W]};
  wire tag_live = port_live_reg[req_tag] || (desc_wr_valid && (desc_wr_ctx == req_tag));

  a_live_tag_refused :
  assert property (@(posedge clk) disable iff (!rst_n) host_take && tag_live |=> !desc_wr_valid);

  // A host tag without a context is a bad request, whatever the context it would name holds.
  a_tag_over_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_take && (req_tag >= CTX_COUNT) |-> bad_request && !alloc_take && !abort_live);

  a_alloc_port_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_wr_valid |-> !port_live_reg[desc_wr_ctx]);

  a_cpl_port_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cpl_take |-> port_live_reg[cpl_ctx] && queued_reg[cpl_ctx]);

  a_cpl_delivered :
  assert property (@(posedge clk) disable iff (!rst_n) track_wait_reg <= CTX_TOTAL + 4);

  // WORDLINE NEIGHBOUR
  a_nbr_with_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_nbr_valid |-> lookup_valid);

  a_nbr_adjacent :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_nbr_valid |-> ((lookup_zone != 2'd3) && (lookup_nbr_zone == lookup_zone + 2'd1)) ||
                           ((lookup_zone != 2'd0) && (lookup_nbr_zone == lookup_zone - 2'd1)));

  a_weight_needs_nbr :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lookup_nbr_valid |-> lookup_weight == {`RRM_INTERP_T_W{1'b0}});

  a_extrap_needs_nbr :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_extrap |-> lookup_nbr_valid);

  // The request was judged a cycle before its lookup, under that cycle's state.
  a_extrap_needs_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && lookup_extrap |-> $past(committed_edge));

  // Requests see the register outputs of three cycles before.
  a_committed_three_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n, 1) && $past(rst_n, 2) && $past(rst_n, 3) |->
      (committed_bounds == $past({cfg_zone2, cfg_zone1, cfg_zone0}, 3)) &&
      (committed_enable == $past(cfg_interp_enable, 3)) &&
      (committed_edge == $past(cfg_interp_edge, 3)) &&
      (committed_min_conf == $past(cfg_interp_min_conf, 3)));

  // TEMPERATURE SAMPLING
  // A request takes its die's DIE_TEMP byte as the port shows it in the take cycle, and
  // TEMP_CFG from the committed state, which follows the register outputs by three cycles.
  localparam integer DIE_SPAN = 1 << RRM_DIE_W;
  localparam integer TEMP_W = RRM_TEMP_W;
  localparam integer DELTA_W = RRM_TEMP_DELTA_W;

  a_temp_committed_three_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n, 1) && $past(rst_n, 2) && $past(rst_n, 3) |->
      (committed_temp_enable == $past(cfg_temp_enable, 3)) &&
      (committed_temp_ref == $past(cfg_temp_ref, 3)));

  wire [TEMP_W*DIE_SPAN-1:0] die_temp_padded;
  generate
    if (DIE_COUNT < DIE_SPAN) begin : g_temp_pad
      assign die_temp_padded = {{(TEMP_W * (DIE_SPAN - DIE_COUNT)) {1'b0}}, cfg_die_temp};
    end else begin : g_temp_full
      assign die_temp_padded = cfg_die_temp;
    end
  endgenerate

  wire [RRM_DIE_W-1:0] take_die = member_take ? mreq_data[RRM_REQ_DIE_LSB+:RRM_DIE_W] :
                                                s_req_tdata[RRM_REQ_DIE_LSB+:RRM_DIE_W];
  wire [TEMP_W-1:0] take_temp = die_temp_padded[take_die*TEMP_W+:TEMP_W];
  wire signed [DELTA_W-1:0] take_delta = committed_temp_enable ?
      $signed({take_temp[TEMP_W-1], take_temp}) -
      $signed({committed_temp_ref[TEMP_W-1], committed_temp_ref}) : 0;

  reg                  taken_reg;
  reg  [RRM_DIE_W-1:0] taken_die_reg;
  reg  [   TEMP_W-1:0] taken_temp_reg;
  reg  [     TEMP_W:0] temp_cfg_last_reg;

  always @(posedge clk) begin
    taken_reg <= rst_n && alloc_take;
    taken_die_reg <= take_die;
    taken_temp_reg <= take_temp;
    temp_cfg_last_reg <= {committed_temp_enable, committed_temp_ref};
  end

  a_temp_delta :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_take |=> lookup_temp_delta == $past(take_delta));

  a_temp_delta_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_take && !committed_temp_enable |=> lookup_temp_delta == {DELTA_W{1'b0}});

  // TEMPERATURE COVER POINTS
  reg [TEMP_W*DIE_SPAN-1:0] die_temp_last_reg;

  always @(posedge clk) begin
    die_temp_last_reg <= die_temp_padded;
  end

  wire die_temp_moved = take_temp != die_temp_last_reg[take_die*TEMP_W+:TEMP_W];
  wire temp_cfg_moved = temp_cfg_last_reg != {committed_temp_enable, committed_temp_ref};

  temp_die_first_new :
  cover property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && alloc_take && die_temp_moved);

  temp_die_last_old :
  cover property (@(posedge clk) disable iff (!rst_n)
      taken_reg && (die_temp_padded[taken_die_reg*TEMP_W+:TEMP_W] != taken_temp_reg));

  temp_cfg_first_new :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && alloc_take && temp_cfg_moved);

  temp_disabled_masked :
  cover property (@(posedge clk) disable iff (!rst_n)
      alloc_take && !committed_temp_enable && (take_temp != committed_temp_ref));

  temp_delta_max :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup_valid && (lookup_temp_delta == 9'sd255));

  temp_delta_min :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup_valid && (lookup_temp_delta == -9'sd255));

  temp_member_sampled :
  cover property (@(posedge clk) disable iff (!rst_n)
      member_take && alloc_take && (take_delta != 0));

  // Update levels at both ends of the 8-bit range
  wire [RRM_LEVELS-1:0] upd_level_min;
  wire [RRM_LEVELS-1:0] upd_level_max;
  genvar level_index;
  generate
    for (level_index = 0; level_index < RRM_LEVELS; level_index = level_index + 1) begin : g_level
      wire [RRM_HC_OFS_W-1:0] level = upd_offsets[level_index*RRM_HC_OFS_W+:RRM_HC_OFS_W];
      assign upd_level_min[level_index] = level == 8'h80;
      assign upd_level_max[level_index] = level == 8'h7F;
    end
  endgenerate

  upd_offset_min :
  cover property (@(posedge clk) disable iff (!rst_n) upd_valid && upd_ready && |upd_level_min);

  upd_offset_max :
  cover property (@(posedge clk) disable iff (!rst_n) upd_valid && upd_ready && |upd_level_max);

  // EXTRAPOLATION COVER POINTS
  wire inner_zone = (lookup_zone == 2'd1) || (lookup_zone == 2'd2);

  extrap_zone0_lower :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_extrap && (lookup_zone == 2'd0));

  extrap_zone3_upper :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_extrap && (lookup_zone == 2'd3));

  extrap_inner_from_above :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup_extrap && inner_zone && (lookup_nbr_zone == lookup_zone + 2'd1));

  extrap_inner_from_below :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup_extrap && inner_zone && (lookup_nbr_zone == lookup_zone - 2'd1));

  extrap_weight_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup_extrap && (lookup_weight == {`RRM_INTERP_T_W{1'b1}}));

  // MULTI-PLANE PACKETS
  plane_xor_in_packet :
  cover property (@(posedge clk) disable iff (!rst_n) member_take && packet_open);

endmodule

bind rrm_jobs rrm_jobs_checker #(
    .DIE_COUNT(DIE_COUNT),
    .CTX_COUNT(CTX_COUNT),
    .CTX_TOTAL(CTX_TOTAL)
) u_rrm_jobs_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_req_tvalid (s_req_tvalid),
    .s_req_tready (s_req_tready),
    .s_req_tdata  (s_req_tdata),
    .m_cpl_tvalid (m_cpl_tvalid),
    .m_cpl_tready (m_cpl_tready),
    .m_cpl_tdata  (m_cpl_tdata),
    .cache_ready  (cache_ready),
    .first_room   (first_room),
    .mreq_valid   (mreq_valid),
    .mreq_ready   (mreq_ready),
    .mreq_data    (mreq_data),
    .xcpl_valid   (xcpl_valid),
    .xcpl_ready   (xcpl_ready),
    .xcpl_ctx     (xcpl_ctx),
    .upd_valid    (upd_valid),
    .upd_ready    (upd_ready),
    .upd_die      (upd_die),
    .upd_block    (upd_block),
    .upd_offsets  (upd_offsets),
    .tev_valid    (tev_valid),
    .tev_ready    (tev_ready),
    .tev_ctx      (tev_ctx),
    .tev_kind     (tev_kind),
    .abt_valid    (abt_valid),
    .abt_ready    (abt_ready),
    .abt_ctx      (abt_ctx),
    .abt_gen      (abt_gen),
    .cmp_valid    (cmp_valid),
    .cmp_ctx      (cmp_ctx),
    .cmp_gen      (cmp_gen),
    .desc_wr_valid(desc_wr_valid),
    .desc_wr_ctx  (desc_wr_ctx),
    .lookup_valid (lookup_valid),
    .bind_valid   (bind_valid),
    .release_valid(release_valid),
    .live_vector  (live_vector),
    .gen_vector   (gen_vector),
    .alloc_valid  (alloc_valid),
    .alloc_ctx    (alloc_ctx),
    .free_valid   (free_valid),
    .free_ctx     (free_ctx),
    .alloc_take   (u_intake.alloc_take),
    .dup_read     (u_intake.dup_read),
    .bad_request  (u_intake.bad_request),
    .abort_live   (u_intake.abort_live),
    .abort_push   (u_intake.abt_push_reg),
    .abort_room   (u_intake.abt_in_ready),
    .lookup_zone  (lookup_zone),
    .lookup_nbr_valid(lookup_nbr_valid),
    .lookup_extrap(lookup_extrap),
    .lookup_nbr_zone(lookup_nbr_zone),
    .lookup_weight(lookup_weight),
    .cfg_zone0    (cfg_zone0),
    .cfg_zone1    (cfg_zone1),
    .cfg_zone2    (cfg_zone2),
    .cfg_interp_enable(cfg_interp_enable),
    .cfg_interp_edge(cfg_interp_edge),
    .cfg_interp_min_conf(cfg_interp_min_conf),
    .committed_bounds(u_intake.u_state.bounds_reg),
    .committed_enable(u_intake.u_state.enable_reg),
    .committed_edge(u_intake.u_state.edge_reg),
    .committed_min_conf(u_intake.u_state.min_conf_reg),
    .cfg_temp_enable(cfg_temp_enable),
    .cfg_temp_ref (cfg_temp_ref),
    .cfg_die_temp (cfg_die_temp),
    .committed_temp_enable(u_intake.u_state.temp_enable_reg),
    .committed_temp_ref(u_intake.u_state.temp_ref_reg),
    .lookup_temp_delta(lookup_temp_delta),
    .packet_open  (u_intake.u_group.packet_reg)
);
