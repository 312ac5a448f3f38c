// XOR stripe recovery: wait list, two stripe engines, member context pool and the AXI client.
`include "rrm_widths.vh"

module rrm_xor #(
    parameter integer CTX_COUNT = 256,
    parameter integer DIE_COUNT = 128,
    parameter integer CW_BITS   = 36864
) (
    input wire clk,
    input wire rst_n,

    // XOR REQUESTS
    input wire                         xreq_valid,
    input wire [ `RRM_XREQ_KIND_W-1:0] xreq_kind,
    input wire [       `RRM_CTX_W-1:0] xreq_ctx,
    input wire [       `RRM_GEN_W-1:0] xreq_gen,
    input wire [`RRM_CPL_STATUS_W-1:0] xreq_status,
    input wire [       `RRM_DIE_W-1:0] xreq_die,
    input wire [     `RRM_PLANE_W-1:0] xreq_plane,
    input wire [     `RRM_BLOCK_W-1:0] xreq_block,
    input wire [        `RRM_WL_W-1:0] xreq_wl,
    input wire [        `RRM_PT_W-1:0] xreq_pt,
    input wire [    `RRM_CW_COUNT-1:0] xreq_mask,
    input wire [       `RRM_BUF_W-1:0] xreq_buf,
    input wire                         xreq_bank,

    // XOR EVENTS
    output wire                         xev_valid,
    input  wire                         xev_ready,
    output wire [       `RRM_CTX_W-1:0] xev_ctx,
    output wire [       `RRM_GEN_W-1:0] xev_gen,
    output wire [  `RRM_XEV_KIND_W-1:0] xev_kind,
    output wire [`RRM_CPL_STATUS_W-1:0] xev_status,
    output wire [    `RRM_CW_COUNT-1:0] xev_pass,

    // MEMBER REQUESTS
    output wire                   mreq_valid,
    input  wire                   mreq_ready,
    output wire [ `RRM_CTX_W-1:0] mreq_ctx,
    output wire [ `RRM_REQ_W-1:0] mreq_data,
    output wire [`RRM_USEC_W-1:0] mreq_deadline,

    // DESCRIPTOR BROADCAST
    // Only the deadline of each host job is kept.
    // verilator lint_off UNUSEDSIGNAL
    input wire                  desc_wr_valid,
    input wire [`RRM_CTX_W-1:0] desc_wr_ctx,
    input wire [`RRM_DSC_W-1:0] desc_wr_data,
    // verilator lint_on UNUSEDSIGNAL

    // MEMBER COMPLETIONS
    input  wire                         xcpl_valid,
    output wire                         xcpl_ready,
    input  wire [       `RRM_CTX_W-1:0] xcpl_ctx,
    input  wire [       `RRM_GEN_W-1:0] xcpl_gen,
    input  wire [`RRM_CPL_STATUS_W-1:0] xcpl_status,
    input  wire [  `RRM_CPL_PASS_W-1:0] xcpl_pass,

    // AXI CLIENT 1
    output wire                       axc1_arvalid,
    input  wire                       axc1_arready,
    output wire [`RRM_AXI_ADDR_W-1:0] axc1_araddr,
    output wire [ `RRM_AXI_LEN_W-1:0] axc1_arlen,
    input  wire                       axc1_rvalid,
    output wire                       axc1_rready,
    input  wire [`RRM_AXI_DATA_W-1:0] axc1_rdata,
    input  wire [`RRM_AXI_RESP_W-1:0] axc1_rresp,
    input  wire                       axc1_rlast,
    output wire                       axc1_awvalid,
    input  wire                       axc1_awready,
    output wire [`RRM_AXI_ADDR_W-1:0] axc1_awaddr,
    output wire [ `RRM_AXI_LEN_W-1:0] axc1_awlen,
    output wire                       axc1_wvalid,
    input  wire                       axc1_wready,
    output wire [`RRM_AXI_DATA_W-1:0] axc1_wdata,
    output wire                       axc1_wlast,
    input  wire                       axc1_bvalid,
    output wire                       axc1_bready,
    input  wire [`RRM_AXI_RESP_W-1:0] axc1_bresp,

    // TABLE WRITES
    input wire                       tbl_wr_valid,
    input wire                       tbl_wr_bank,
    input wire [`RRM_APB_ADDR_W-1:0] tbl_wr_addr,
    input wire [`RRM_APB_DATA_W-1:0] tbl_wr_data,

    // CONFIGURATION
    input wire [`RRM_BUF_W-1:0] cfg_scratch,

    // EVENT PULSES
    output wire                  cnt_axi_error,
    output wire                  cnt_xor,
    output wire                  bus_error_valid,
    output wire [`RRM_CTX_W-1:0] bus_error_ctx
);

  `include "rrm_defs.vh"

  localparam integer ENGINES = 2;
  localparam integer MEMBERS = RRM_MEMBER_CTX;
  localparam integer MEMBER_W = 4;
  localparam integer ADDR_W = RRM_AXI_ADDR_W;
  localparam integer DATA_W = RRM_AXI_DATA_W;
  localparam integer LEN_W = `RRM_AXI_LEN_W;
  localparam integer STATUS_W = RRM_CPL_STATUS_W;
  localparam integer CW_BYTES = CW_BITS / 8;
  localparam integer SCRATCH_BYTES = 4 * CW_BYTES;
  localparam [ADDR_W-1:0] SCRATCH_STRIDE = {{(ADDR_W - 32) {1'b0}}, SCRATCH_BYTES[31:0]};
  localparam [RRM_CTX_W-1:0] MEMBER_FIRST = 9'd256;

  // JOB WORD FIELDS
  localparam integer JOB_BANK_LSB = 0;
  localparam integer JOB_BUF_LSB = JOB_BANK_LSB + 1;
  localparam integer JOB_MASK_LSB = JOB_BUF_LSB + RRM_BUF_W;
  localparam integer JOB_PT_LSB = JOB_MASK_LSB + RRM_CW_COUNT;
  localparam integer JOB_WL_LSB = JOB_PT_LSB + RRM_PT_W;
  localparam integer JOB_BLOCK_LSB = JOB_WL_LSB + RRM_WL_W;
  localparam integer JOB_PLANE_LSB = JOB_BLOCK_LSB + RRM_BLOCK_W;
  localparam integer JOB_DIE_LSB = JOB_PLANE_LSB + RRM_PLANE_W;
  localparam integer JOB_GEN_LSB = JOB_DIE_LSB + RRM_DIE_W;
  localparam integer JOB_W = JOB_GEN_LSB + RRM_GEN_W;

  // WAIT LIST
  wire [    JOB_W-1:0] xreq_job;
  wire                 engine_abort_hit;
  wire                 pick_room;
  wire                 load_valid;
  wire [    JOB_W-1:0] load_job;
  wire [RRM_CTX_W-1:0] load_ctx;
  wire                 wait_done_valid;
  wire                 wait_done_ready;
  wire [RRM_CTX_W-1:0] wait_done_ctx;
  wire [RRM_GEN_W-1:0] wait_done_gen;
  wire [ STATUS_W-1:0] wait_done_status;

  assign xreq_job = {
    xreq_gen, xreq_die, xreq_plane, xreq_block, xreq_wl, xreq_pt, xreq_mask, xreq_buf, xreq_bank
  };

  rrm_xor_wait #(
      .CTX_COUNT(CTX_COUNT),
      .JOB_W    (JOB_W)
  ) u_wait (
      .clk             (clk),
      .rst_n           (rst_n),
      .xreq_valid      (xreq_valid),
      .xreq_kind       (xreq_kind),
      .xreq_ctx        (xreq_ctx),
      .xreq_gen        (xreq_gen),
      .xreq_status     (xreq_status),
      .xreq_job        (xreq_job),
      .engine_abort_hit(engine_abort_hit),
      .pick_room       (pick_room),
      .load_valid      (load_valid),
      .load_job        (load_job),
      .load_ctx        (load_ctx),
      .done_valid      (wait_done_valid),
      .done_ready      (wait_done_ready),
      .done_ctx        (wait_done_ctx),
      .done_gen        (wait_done_gen),
      .done_status     (wait_done_status)
  );

  // ENGINE BUSES
  wire [             ENGINES-1:0] eng_idle;
  wire [             ENGINES-1:0] eng_busy;
  wire [             ENGINES-1:0] eng_load;
  wire [             ENGINES-1:0] eng_stopped;
  wire [             ENGINES-1:0] eng_abort;
  wire [   RRM_CTX_W*ENGINES-1:0] eng_ctx;
  wire [   RRM_GEN_W*ENGINES-1:0] eng_gen;
  wire [             ENGINES-1:0] eng_ev_valid;
  wire [             ENGINES-1:0] eng_ev_ready;
  wire [             ENGINES-1:0] eng_ev_kind;
  wire [    STATUS_W*ENGINES-1:0] eng_ev_status;
  wire [RRM_CW_COUNT*ENGINES-1:0] eng_ev_pass;
  wire [             ENGINES-1:0] eng_mread_valid;
  wire [             ENGINES-1:0] eng_mread_ready;
  wire [   RRM_DIE_W*ENGINES-1:0] eng_mread_die;
  wire [ RRM_PLANE_W*ENGINES-1:0] eng_mread_plane;
  wire [ RRM_BLOCK_W*ENGINES-1:0] eng_mread_block;
  wire [    RRM_WL_W*ENGINES-1:0] eng_mread_wl;
  wire [    RRM_PT_W*ENGINES-1:0] eng_mread_pt;
  wire [RRM_CW_COUNT*ENGINES-1:0] eng_mread_mask;
  wire [             ENGINES-1:0] eng_arrive;
  wire [     MEMBERS*ENGINES-1:0] eng_release;
  wire [             ENGINES-1:0] eng_owned;
  wire [             ENGINES-1:0] eng_ar_valid;
  wire [             ENGINES-1:0] eng_ar_ready;
  wire [      ADDR_W*ENGINES-1:0] eng_ar_addr;
  wire [       LEN_W*ENGINES-1:0] eng_ar_len;
  wire [             ENGINES-1:0] eng_r_valid;
  wire [             ENGINES-1:0] eng_aw_valid;
  wire [             ENGINES-1:0] eng_aw_ready;
  wire [      ADDR_W*ENGINES-1:0] eng_aw_addr;
  wire [       LEN_W*ENGINES-1:0] eng_aw_len;
  wire [             ENGINES-1:0] eng_w_valid;
  wire [             ENGINES-1:0] eng_w_ready;
  wire [      DATA_W*ENGINES-1:0] eng_w_data;
  wire [             ENGINES-1:0] eng_w_last;
  wire [             ENGINES-1:0] eng_b_valid;
  wire [             ENGINES-1:0] eng_axi_error;
  wire [             ENGINES-1:0] eng_bus_fault;
  wire [             ENGINES-1:0] eng_stripe_start;

  // Shared beats after the client registers
  wire [              DATA_W-1:0] r_beat_data;
  wire [     `RRM_AXI_RESP_W-1:0] r_beat_resp;
  wire                            r_beat_last;
  wire [     `RRM_AXI_RESP_W-1:0] b_beat_resp;

  // Member arrivals
  reg                             arrive_valid_reg;
  reg  [            MEMBER_W-1:0] arrive_member_reg;
  reg                             arrive_ok_reg;
  reg                             arrive_deadline_reg;
  reg                             arrive_engine_reg;

  // TABLES
  // One copy for both engines. Each RAM port goes to one engine per cycle,
  // alternating when both ask.
  wire [             ENGINES-1:0] eng_table_bank;
  wire [             ENGINES-1:0] eng_group_req;
  wire [   RRM_DIE_W*ENGINES-1:0] eng_group_die;
  wire [             ENGINES-1:0] eng_group_grant;
  wire [           4*ENGINES-1:0] eng_summary_group;
  wire [     MEMBERS*ENGINES-1:0] eng_summary_members;
  wire [             ENGINES-1:0] eng_summary_bad;
  wire [             ENGINES-1:0] eng_member_req;
  wire [    MEMBER_W*ENGINES-1:0] eng_member_index;
  wire [             ENGINES-1:0] eng_member_grant;
  wire                            group_valid;
  wire [                     3:0] group_index;
  wire                            member_valid;
  wire [           RRM_DIE_W-1:0] member_die;
  reg                             group_turn_reg;
  reg                             member_turn_reg;
  wire                            group_engine;
  wire                            member_engine;

  assign group_engine = eng_group_req[1] && (!eng_group_req[0] || group_turn_reg);
  assign member_engine = eng_member_req[1] && (!eng_member_req[0] || member_turn_reg);
  assign eng_group_grant = eng_group_req & (group_engine ? 2'b10 : 2'b01);
  assign eng_member_grant = eng_member_req & (member_engine ? 2'b10 : 2'b01);

  always @(posedge clk) begin
    if (!rst_n) begin
      group_turn_reg  <= 1'b0;
      member_turn_reg <= 1'b0;
    end else begin
      if (|eng_group_req) begin
        group_turn_reg <= !group_engine;
      end
      if (|eng_member_req) begin
        member_turn_reg <= !member_engine;
      end
    end
  end

  rrm_xor_tables #(
      .DIE_COUNT(DIE_COUNT),
      .PORTS    (ENGINES)
  ) u_tables (
      .clk            (clk),
      .rst_n          (rst_n),
      .tbl_wr_valid   (tbl_wr_valid),
      .tbl_wr_bank    (tbl_wr_bank),
      .tbl_wr_addr    (tbl_wr_addr),
      .tbl_wr_data    (tbl_wr_data),
      .group_rd_en    (|eng_group_req),
      .group_rd_bank  (eng_table_bank[group_engine]),
      .group_rd_die   (eng_group_die[group_engine*RRM_DIE_W+:RRM_DIE_W]),
      .group_valid    (group_valid),
      .group_index    (group_index),
      .summary_bank   (eng_table_bank),
      .summary_group  (eng_summary_group),
      .summary_members(eng_summary_members),
      .summary_bad    (eng_summary_bad),
      .member_rd_en   (|eng_member_req),
      .member_rd_bank (eng_table_bank[member_engine]),
      .member_rd_group(eng_summary_group[member_engine*4+:4]),
      .member_rd_index(eng_member_index[member_engine*MEMBER_W+:MEMBER_W]),
      .member_valid   (member_valid),
      .member_die     (member_die)
  );

  // The first idle engine takes the picked job.
  assign pick_room   = |eng_idle;
  assign eng_load[0] = load_valid && eng_idle[0];
  assign eng_load[1] = load_valid && !eng_idle[0] && eng_idle[1];

  // ABORT ROUTING
  genvar engine;
  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_engine
      assign eng_abort[engine] = xreq_valid && (xreq_kind == RRM_XREQ_ABORT) && eng_busy[engine] &&
          (eng_ctx[engine*RRM_CTX_W+:RRM_CTX_W] == xreq_ctx) &&
          (eng_gen[engine*RRM_GEN_W+:RRM_GEN_W] == xreq_gen);

      rrm_xor_engine #(
          .CW_BITS(CW_BITS)
      ) u_engine (
          .clk             (clk),
          .rst_n           (rst_n),
          .load_valid      (eng_load[engine]),
          .load_ctx        (load_ctx),
          .load_gen        (load_job[JOB_GEN_LSB+:RRM_GEN_W]),
          .load_die        (load_job[JOB_DIE_LSB+:RRM_DIE_W]),
          .load_plane      (load_job[JOB_PLANE_LSB+:RRM_PLANE_W]),
          .load_block      (load_job[JOB_BLOCK_LSB+:RRM_BLOCK_W]),
          .load_wl         (load_job[JOB_WL_LSB+:RRM_WL_W]),
          .load_pt         (load_job[JOB_PT_LSB+:RRM_PT_W]),
          .load_mask       (load_job[JOB_MASK_LSB+:RRM_CW_COUNT]),
          .load_buf        (load_job[JOB_BUF_LSB+:RRM_BUF_W]),
          .load_bank       (load_job[JOB_BANK_LSB]),
          .idle            (eng_idle[engine]),
          .busy            (eng_busy[engine]),
          .job_ctx         (eng_ctx[engine*RRM_CTX_W+:RRM_CTX_W]),
          .job_gen         (eng_gen[engine*RRM_GEN_W+:RRM_GEN_W]),
          .stopped         (eng_stopped[engine]),
          .abort_valid     (eng_abort[engine]),
          .abort_status    (xreq_status),
          .table_bank      (eng_table_bank[engine]),
          .group_req       (eng_group_req[engine]),
          .group_req_die   (eng_group_die[engine*RRM_DIE_W+:RRM_DIE_W]),
          .group_grant     (eng_group_grant[engine]),
          .group_valid     (group_valid),
          .group_index     (group_index),
          .summary_group   (eng_summary_group[engine*4+:4]),
          .summary_members (eng_summary_members[engine*MEMBERS+:MEMBERS]),
          .summary_bad     (eng_summary_bad[engine]),
          .member_req      (eng_member_req[engine]),
          .member_req_index(eng_member_index[engine*MEMBER_W+:MEMBER_W]),
          .member_grant    (eng_member_grant[engine]),
          .member_valid    (member_valid),
          .member_die      (member_die),
          .cfg_scratch     (cfg_scratch),
          .ev_valid        (eng_ev_valid[engine]),
          .ev_ready        (eng_ev_ready[engine]),
          .ev_kind         (eng_ev_kind[engine]),
          .ev_status       (eng_ev_status[engine*STATUS_W+:STATUS_W]),
          .ev_pass         (eng_ev_pass[engine*RRM_CW_COUNT+:RRM_CW_COUNT]),
          .mread_valid     (eng_mread_valid[engine]),
          .mread_ready     (eng_mread_ready[engine]),
          .mread_die       (eng_mread_die[engine*RRM_DIE_W+:RRM_DIE_W]),
          .mread_plane     (eng_mread_plane[engine*RRM_PLANE_W+:RRM_PLANE_W]),
          .mread_block     (eng_mread_block[engine*RRM_BLOCK_W+:RRM_BLOCK_W]),
          .mread_wl        (eng_mread_wl[engine*RRM_WL_W+:RRM_WL_W]),
          .mread_pt        (eng_mread_pt[engine*RRM_PT_W+:RRM_PT_W]),
          .mread_mask      (eng_mread_mask[engine*RRM_CW_COUNT+:RRM_CW_COUNT]),
          .arrive_valid    (eng_arrive[engine]),
          .arrive_member   (arrive_member_reg),
          .arrive_ok       (arrive_ok_reg),
          .arrive_deadline (arrive_deadline_reg),
          .release_mask    (eng_release[engine*MEMBERS+:MEMBERS]),
          .owned_any       (eng_owned[engine]),
          .ar_valid        (eng_ar_valid[engine]),
          .ar_ready        (eng_ar_ready[engine]),
          .ar_addr         (eng_ar_addr[engine*ADDR_W+:ADDR_W]),
          .ar_len          (eng_ar_len[engine*LEN_W+:LEN_W]),
          .r_valid         (eng_r_valid[engine]),
          .r_data          (r_beat_data),
          .r_resp          (r_beat_resp),
          .r_last          (r_beat_last),
          .aw_valid        (eng_aw_valid[engine]),
          .aw_ready        (eng_aw_ready[engine]),
          .aw_addr         (eng_aw_addr[engine*ADDR_W+:ADDR_W]),
          .aw_len          (eng_aw_len[engine*LEN_W+:LEN_W]),
          .w_valid         (eng_w_valid[engine]),
          .w_ready         (eng_w_ready[engine]),
          .w_data          (eng_w_data[engine*DATA_W+:DATA_W]),
          .w_last          (eng_w_last[engine]),
          .b_valid         (eng_b_valid[engine]),
          .b_resp          (b_beat_resp),
          .axi_error       (eng_axi_error[engine]),
          .bus_fault       (eng_bus_fault[engine]),
          .stripe_start    (eng_stripe_start[engine])
      );

      assign eng_arrive[engine] = arrive_valid_reg && (arrive_engine_reg == engine);
    end
  endgenerate

  assign engine_abort_hit = |eng_abort;

  // MEMBER CONTEXT POOL
  reg  [  MEMBERS-1:0] member_busy_reg;
  reg  [  MEMBERS-1:0] member_owner_reg;
  reg  [  MEMBERS-1:0] member_pending_reg;
  reg  [  MEMBERS-1:0] member_abort_sent_reg;
  reg  [RRM_GEN_W-1:0] member_gen_reg        [0:MEMBERS-1];
  reg                  mreq_valid_reg;
  reg  [RRM_CTX_W-1:0] mreq_ctx_reg;
  reg  [RRM_REQ_W-1:0] mreq_data_reg;
  reg                  mreq_abort_reg;
  wire                 mreq_free;
  wire [  MEMBERS-1:0] stopped_owner;
  wire [  MEMBERS-1:0] abort_wanted;
  wire [  MEMBERS-1:0] free_stop;
  wire [  MEMBERS-1:0] free_release;

  assign mreq_free = !mreq_valid_reg || mreq_ready;

  genvar member;
  generate
    for (member = 0; member < MEMBERS; member = member + 1) begin : g_member
      assign stopped_owner[member] = eng_stopped[member_owner_reg[member]];
      assign free_release[member]  = eng_release[member_owner_reg[member]*MEMBERS+member];
    end
  endgenerate

  assign eng_owned[0] = |(member_busy_reg & ~member_owner_reg);
  assign eng_owned[1] = |(member_busy_reg & member_owner_reg);

  // Completion intake, held off while an abort of the same context is offered,
  // so that an abort never reaches the job unit after its context was freed.
  wire                xcpl_take;
  wire                xcpl_member_range;
  wire [MEMBER_W-1:0] xcpl_member;
  wire                xcpl_match;
  wire                xcpl_ok;

  assign xcpl_ready = rst_n && !(mreq_valid_reg && mreq_abort_reg && (mreq_ctx_reg == xcpl_ctx));
  assign xcpl_take = xcpl_valid && xcpl_ready;
  assign xcpl_member = xcpl_ctx[MEMBER_W-1:0];
  assign xcpl_member_range = (xcpl_ctx[RRM_CTX_W-1:MEMBER_W] == MEMBER_FIRST[RRM_CTX_W-1:MEMBER_W]);
  assign xcpl_match = xcpl_take && xcpl_member_range && member_busy_reg[xcpl_member] &&
      member_pending_reg[xcpl_member] && (member_gen_reg[xcpl_member] == xcpl_gen);
  assign xcpl_ok = (xcpl_status == RRM_ST_OK) && (xcpl_pass != {`RRM_CPL_PASS_W{1'b0}});

  // Aborts of the remaining members of a stopped stripe
  reg     [MEMBER_W-1:0] abort_member;
  reg                    abort_found;
  reg     [MEMBER_W-1:0] free_member;
  reg                    free_found;
  integer                index;

  assign abort_wanted = member_busy_reg & member_pending_reg & ~member_abort_sent_reg & stopped_owner &
      ~((xcpl_take && xcpl_member_range) ? (16'd1 << xcpl_member) : 16'd0);

  always @(*) begin
    abort_member = {MEMBER_W{1'b0}};
    abort_found  = 1'b0;
    free_member  = {MEMBER_W{1'b0}};
    free_found   = 1'b0;
    for (index = MEMBERS - 1; index >= 0; index = index - 1) begin
      if (abort_wanted[index]) begin
        abort_member = index[MEMBER_W-1:0];
        abort_found  = 1'b1;
      end
      if (!member_busy_reg[index]) begin
        free_member = index[MEMBER_W-1:0];
        free_found  = 1'b1;
      end
    end
  end

  // Member reads, granted round robin between the engines
  wire [ENGINES-1:0] mread_grant;
  wire               mread_any;
  wire               mread_take;
  wire               abort_take;
  wire               mread_engine;

  assign abort_take = rst_n && mreq_free && abort_found;
  assign mread_take = rst_n && mreq_free && !abort_found && free_found && mread_any;
  assign mread_engine = mread_grant[1];
  assign eng_mread_ready = mread_take ? mread_grant : {ENGINES{1'b0}};

  rrm_rr_arb #(
      .N(ENGINES)
  ) u_mread_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (eng_mread_valid),
      .advance    (mread_take),
      .grant      (mread_grant),
      .grant_valid(mread_any)
  );

  wire [RRM_REQ_W-1:0] read_word;
  wire [RRM_REQ_W-1:0] abort_word;
  wire [   ADDR_W-1:0] member_buf;

  assign member_buf = cfg_scratch + SCRATCH_STRIDE * free_member;

  assign read_word[RRM_REQ_TAG_LSB+:RRM_TAG_W] = {{(RRM_TAG_W - MEMBER_W) {1'b0}}, free_member};
  assign read_word[RRM_REQ_KIND_LSB+:RRM_REQ_KIND_W] = RRM_KIND_READ;
  assign read_word[RRM_REQ_HOST_BIT] = 1'b0;
  assign read_word[RRM_REQ_DIE_LSB-1:RRM_REQ_HOST_BIT+1] = {(RRM_REQ_DIE_LSB - RRM_REQ_HOST_BIT - 1) {1'b0}};
  assign read_word[RRM_REQ_DIE_LSB+:RRM_DIE_W] = eng_mread_die[mread_engine*RRM_DIE_W+:RRM_DIE_W];
  assign read_word[RRM_REQ_PLANE_LSB-1:RRM_REQ_DIE_LSB+RRM_DIE_W] = 1'b0;
  assign read_word[RRM_REQ_PLANE_LSB+:RRM_PLANE_W] = eng_mread_plane[mread_engine*RRM_PLANE_W+:RRM_PLANE_W];
  assign read_word[RRM_REQ_PT_LSB+:RRM_PT_W] = eng_mread_pt[mread_engine*RRM_PT_W+:RRM_PT_W];
  assign read_word[RRM_REQ_CWMASK_LSB+:RRM_CW_COUNT] =
      eng_mread_mask[mread_engine*RRM_CW_COUNT+:RRM_CW_COUNT];
  assign read_word[RRM_REQ_BLOCK_LSB+:RRM_BLOCK_W] = eng_mread_block[mread_engine*RRM_BLOCK_W+:RRM_BLOCK_W];
  assign read_word[RRM_REQ_WL_LSB-1:RRM_REQ_BLOCK_LSB+RRM_BLOCK_W] =
      {(RRM_REQ_WL_LSB - RRM_REQ_BLOCK_LSB - RRM_BLOCK_W) {1'b0}};
  assign read_word[RRM_REQ_WL_LSB+:RRM_WL_W] = eng_mread_wl[mread_engine*RRM_WL_W+:RRM_WL_W];
  assign read_word[RRM_REQ_BUDGET_LSB-1:RRM_REQ_WL_LSB+RRM_WL_W] =
      {(RRM_REQ_BUDGET_LSB - RRM_REQ_WL_LSB - RRM_WL_W) {1'b0}};
  assign read_word[RRM_REQ_BUF_LSB-1:RRM_REQ_BUDGET_LSB] = {(RRM_REQ_BUF_LSB - RRM_REQ_BUDGET_LSB) {1'b0}};
  assign read_word[RRM_REQ_BUF_LSB+:RRM_BUF_W] = member_buf;

  assign abort_word = {
    {(RRM_REQ_W - RRM_REQ_KIND_LSB - RRM_REQ_KIND_W) {1'b0}},
    RRM_KIND_ABORT,
    {(RRM_TAG_W - MEMBER_W) {1'b0}},
    abort_member
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      mreq_valid_reg        <= 1'b0;
      mreq_abort_reg        <= 1'b0;
      member_busy_reg       <= {MEMBERS{1'b0}};
      member_owner_reg      <= {MEMBERS{1'b0}};
      member_pending_reg    <= {MEMBERS{1'b0}};
      member_abort_sent_reg <= {MEMBERS{1'b0}};
      arrive_valid_reg      <= 1'b0;
      for (index = 0; index < MEMBERS; index = index + 1) begin
        member_gen_reg[index] <= {RRM_GEN_W{1'b0}};
      end
    end else begin
      if (mreq_free) begin
        mreq_valid_reg <= abort_take || mread_take;
        mreq_abort_reg <= abort_take;
      end

      if (mread_take) begin
        member_owner_reg[free_member]      <= mread_engine;
        member_pending_reg[free_member]    <= 1'b1;
        member_abort_sent_reg[free_member] <= 1'b0;
        member_gen_reg[free_member]        <= member_gen_reg[free_member] + 1'b1;
      end
      if (abort_take) begin
        member_abort_sent_reg[abort_member] <= 1'b1;
      end

      // A failed member frees its context at once, and so does every member of a stopped stripe.
      if (xcpl_match) begin
        member_pending_reg[xcpl_member] <= 1'b0;
      end
      member_busy_reg <= (member_busy_reg & ~free_stop & ~free_release &
          ~((xcpl_match && !xcpl_ok) ? (16'd1 << xcpl_member) : 16'd0)) |
          (mread_take ? (16'd1 << free_member) : 16'd0);

      arrive_valid_reg <= xcpl_match;
    end
  end

  assign free_stop = member_busy_reg & ~member_pending_reg & stopped_owner;

  always @(posedge clk) begin
    if (mreq_free) begin
      mreq_ctx_reg  <= MEMBER_FIRST | {{(RRM_CTX_W - MEMBER_W) {1'b0}}, abort_take ? abort_member : free_member};
      mreq_data_reg <= abort_take ? abort_word : read_word;
    end
    if (xcpl_match) begin
      arrive_member_reg   <= xcpl_member;
      arrive_ok_reg       <= xcpl_ok;
      arrive_deadline_reg <= (xcpl_status == RRM_ST_DEADLINE);
      arrive_engine_reg   <= member_owner_reg[xcpl_member];
    end
  end

  assign mreq_valid = mreq_valid_reg;
  assign mreq_ctx   = mreq_ctx_reg;
  assign mreq_data  = mreq_data_reg;

  // JOB DEADLINES
  // A member read runs to its job's deadline. The read follows every free
  // cycle of the request register, so the word is ready with a member read,
  // and an abort does not use it.
  localparam integer HOST_ADDR_W = $clog2(CTX_COUNT);
  localparam [RRM_CTX_W-1:0] HOST_LIMIT = CTX_COUNT[RRM_CTX_W-1:0];

  wire [HOST_ADDR_W-1:0] deadline_ctx;

  assign deadline_ctx = eng_ctx[mread_engine*RRM_CTX_W+:HOST_ADDR_W];

  rrm_ram_1r1w #(
      .WIDTH(RRM_USEC_W),
      .DEPTH(CTX_COUNT)
  ) u_deadline (
      .clk    (clk),
      .rd_en  (mreq_free),
      .rd_addr(deadline_ctx),
      .rd_data(mreq_deadline),
      .wr_en  (desc_wr_valid && (desc_wr_ctx < HOST_LIMIT)),
      .wr_addr(desc_wr_ctx[HOST_ADDR_W-1:0]),
      .wr_data(desc_wr_data[RRM_DSC_DEADLINE_LSB+:RRM_USEC_W])
  );

  // EVENTS
  // Immediate answers and the two engines share the event register round robin.
  localparam integer EV_SOURCES = 3;
  reg                     xev_valid_reg;
  reg  [   RRM_CTX_W-1:0] xev_ctx_reg;
  reg  [   RRM_GEN_W-1:0] xev_gen_reg;
  reg                     xev_kind_reg;
  reg  [    STATUS_W-1:0] xev_status_reg;
  reg  [RRM_CW_COUNT-1:0] xev_pass_reg;
  wire [  EV_SOURCES-1:0] ev_request;
  wire [  EV_SOURCES-1:0] ev_grant;
  wire                    ev_any;
  wire                    ev_load;
  wire                    ev_engine;

  assign ev_request = {eng_ev_valid, wait_done_valid};
  assign ev_load = rst_n && ev_any && (!xev_valid_reg || xev_ready);
  assign wait_done_ready = ev_load && ev_grant[0];
  assign eng_ev_ready = ev_load ? ev_grant[EV_SOURCES-1:1] : {ENGINES{1'b0}};
  assign ev_engine = ev_grant[2];

  rrm_rr_arb #(
      .N(EV_SOURCES)
  ) u_ev_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ev_request),
      .advance    (ev_load),
      .grant      (ev_grant),
      .grant_valid(ev_any)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      xev_valid_reg <= 1'b0;
    end else begin
      if (ev_load) begin
        xev_valid_reg <= 1'b1;
      end else if (xev_ready) begin
        xev_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ev_load) begin
      if (ev_grant[0]) begin
        xev_ctx_reg    <= wait_done_ctx;
        xev_gen_reg    <= wait_done_gen;
        xev_kind_reg   <= RRM_XEV_DONE;
        xev_status_reg <= wait_done_status;
        xev_pass_reg   <= {RRM_CW_COUNT{1'b0}};
      end else begin
        xev_ctx_reg    <= eng_ctx[ev_engine*RRM_CTX_W+:RRM_CTX_W];
        xev_gen_reg    <= eng_gen[ev_engine*RRM_GEN_W+:RRM_GEN_W];
        xev_kind_reg   <= eng_ev_kind[ev_engine];
        xev_status_reg <= eng_ev_status[ev_engine*STATUS_W+:STATUS_W];
        xev_pass_reg   <= eng_ev_pass[ev_engine*RRM_CW_COUNT+:RRM_CW_COUNT];
      end
    end
  end

  assign xev_valid  = xev_valid_reg;
  assign xev_ctx    = xev_ctx_reg;
  assign xev_gen    = xev_gen_reg;
  assign xev_kind   = xev_kind_reg;
  assign xev_status = xev_status_reg;
  assign xev_pass   = xev_pass_reg;

  // AXI CLIENT
  rrm_xor_bus #(
      .ENGINES(ENGINES)
  ) u_bus (
      .clk         (clk),
      .rst_n       (rst_n),
      .eng_ar_valid(eng_ar_valid),
      .eng_ar_ready(eng_ar_ready),
      .eng_ar_addr (eng_ar_addr),
      .eng_ar_len  (eng_ar_len),
      .eng_r_valid (eng_r_valid),
      .r_beat_data (r_beat_data),
      .r_beat_resp (r_beat_resp),
      .r_beat_last (r_beat_last),
      .eng_aw_valid(eng_aw_valid),
      .eng_aw_ready(eng_aw_ready),
      .eng_aw_addr (eng_aw_addr),
      .eng_aw_len  (eng_aw_len),
      .eng_w_valid (eng_w_valid),
      .eng_w_ready (eng_w_ready),
      .eng_w_data  (eng_w_data),
      .eng_w_last  (eng_w_last),
      .eng_b_valid (eng_b_valid),
      .b_beat_resp (b_beat_resp),
      .axc1_arvalid(axc1_arvalid),
      .axc1_arready(axc1_arready),
      .axc1_araddr (axc1_araddr),
      .axc1_arlen  (axc1_arlen),
      .axc1_rvalid (axc1_rvalid),
      .axc1_rready (axc1_rready),
      .axc1_rdata  (axc1_rdata),
      .axc1_rresp  (axc1_rresp),
      .axc1_rlast  (axc1_rlast),
      .axc1_awvalid(axc1_awvalid),
      .axc1_awready(axc1_awready),
      .axc1_awaddr (axc1_awaddr),
      .axc1_awlen  (axc1_awlen),
      .axc1_wvalid (axc1_wvalid),
      .axc1_wready (axc1_wready),
      .axc1_wdata  (axc1_wdata),
      .axc1_wlast  (axc1_wlast),
      .axc1_bvalid (axc1_bvalid),
      .axc1_bready (axc1_bready),
      .axc1_bresp  (axc1_bresp)
  );

  // ERROR PULSES
  // Two engines can see an error in one cycle, so errors wait in a small count.
  reg  [          3:0] axi_error_count_reg;
  reg  [  ENGINES-1:0] bus_pending_reg;
  reg                  bus_error_valid_reg;
  reg  [RRM_CTX_W-1:0] bus_error_ctx_reg;
  wire [          1:0] axi_error_new;
  wire                 bus_send;
  wire                 bus_engine;
  wire [  ENGINES-1:0] bus_pending_all;

  wire [          4:0] axi_error_count_next;

  assign axi_error_new = {1'b0, eng_axi_error[0]} + {1'b0, eng_axi_error[1]};
  assign axi_error_count_next = {1'b0, axi_error_count_reg} + {3'd0, axi_error_new} -
      {4'd0, (axi_error_count_reg != 4'd0)};
  assign bus_pending_all = bus_pending_reg | eng_bus_fault;
  assign bus_send = |bus_pending_reg;
  assign bus_engine = !bus_pending_reg[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      axi_error_count_reg <= 4'd0;
      bus_pending_reg     <= {ENGINES{1'b0}};
      bus_error_valid_reg <= 1'b0;
    end else begin
      axi_error_count_reg <= axi_error_count_next[4] ? 4'hF : axi_error_count_next[3:0];
      bus_pending_reg     <= bus_pending_all & ~(bus_send ? (2'b01 << bus_engine) : 2'b00);
      bus_error_valid_reg <= bus_send;
    end
  end

  always @(posedge clk) begin
    if (bus_send) begin
      bus_error_ctx_reg <= eng_ctx[bus_engine*RRM_CTX_W+:RRM_CTX_W];
    end
  end

  assign cnt_axi_error = (axi_error_count_reg != 4'd0);

  // Stripes that pass the group check, one pulse each
  reg  [1:0] start_count_reg;
  wire [1:0] start_new;
  wire [2:0] start_count_next;

  assign start_new = {1'b0, eng_stripe_start[0]} + {1'b0, eng_stripe_start[1]};
  assign start_count_next = {1'b0, start_count_reg} + {1'b0, start_new} - {2'd0, (start_count_reg != 2'd0)};

  always @(posedge clk) begin
    if (!rst_n) begin
      start_count_reg <= 2'd0;
    end else begin
      start_count_reg <= start_count_next[2] ? 2'd3 : start_count_next[1:0];
    end
  end

  assign cnt_xor = (start_count_reg != 2'd0);
  assign bus_error_valid = bus_error_valid_reg;
  assign bus_error_ctx = bus_error_ctx_reg;

endmodule
