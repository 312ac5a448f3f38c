// Health monitor: refresh flags, error events and the firmware event queue.
`include "rrm_widths.vh"

module rrm_health #(
    parameter integer CTX_COUNT = 256
) (
    input wire clk,
    input wire rst_n,

    // DESCRIPTOR BROADCAST
    input wire                  desc_wr_valid,
    input wire [`RRM_CTX_W-1:0] desc_wr_ctx,
    input wire [`RRM_DSC_W-1:0] desc_wr_data,

    // LOOKUP RESULT
    input wire                   result_valid,
    input wire [ `RRM_CTX_W-1:0] result_ctx,
    input wire                   result_hit,
    input wire [`RRM_CONF_W-1:0] result_conf,

    // COMPLETION HANDSHAKE
    input wire                  m_cpl_tvalid,
    input wire                  m_cpl_tready,
    input wire [`RRM_CPL_W-1:0] m_cpl_tdata,

    // CACHE PARITY ERRORS
    input wire                     lookup_parity_valid,
    input wire [`RRM_HC_KEY_W-1:0] lookup_parity_key,
    input wire [   `RRM_CTX_W-1:0] lookup_parity_ctx,
    input wire                     nbr_parity_valid,
    input wire [`RRM_HC_KEY_W-1:0] nbr_parity_key,
    input wire [   `RRM_CTX_W-1:0] nbr_parity_ctx,
    input wire                     update_parity_valid,
    input wire [`RRM_HC_KEY_W-1:0] update_parity_key,

    // ERROR PULSES
    input wire                  corrupt_valid,
    input wire                  sense_error_valid,
    input wire [`RRM_CTX_W-1:0] sense_error_ctx,
    input wire                  bus_error_valid,
    input wire [`RRM_CTX_W-1:0] bus_error_ctx,

    // TABLE WRITES
    // The health word holds its two thresholds in the low bits.
    // verilator lint_off UNUSEDSIGNAL
    input wire                       tbl_wr_valid,
    input wire                       tbl_wr_bank,
    input wire [`RRM_APB_ADDR_W-1:0] tbl_wr_addr,
    input wire [`RRM_APB_DATA_W-1:0] tbl_wr_data,
    // verilator lint_on UNUSEDSIGNAL

    // EVENT QUEUE
    output wire                           event_valid,
    output wire [`RRM_HEALTH_EVENT_W-1:0] event_head,
    output wire [ `RRM_EVENT_LEVEL_W-1:0] event_level,
    output wire                           event_push,
    input  wire                           event_pop,

    // EVENT COUNTS
    output wire cnt_event_overflow,
    output wire cnt_refresh
);

  `include "rrm_defs.vh"

  localparam integer ADDR_W = $clog2(CTX_COUNT);
  localparam integer EVENT_W = `RRM_HEALTH_EVENT_W;
  localparam integer CODE_W = `RRM_EVENT_CODE_W;
  localparam integer DEPTH_W = `RRM_HEALTH_DEPTH_W;
  localparam integer FILTER_DEPTH = 8;
  localparam integer RECORD_DEPTH = CTX_COUNT;
  localparam integer PULSE_DEPTH = 63;
  localparam integer PULSE_COUNT_W = $clog2(PULSE_DEPTH + 1);
  localparam integer ERROR_DEPTH = 8;
  localparam integer PARITY_DEPTH = 32;
  localparam integer SOURCES = 6;

  // Completion events in code order.
  localparam integer CPL_KINDS = 6;
  localparam integer KIND_REFRESH = 0;
  localparam integer KIND_OP_TIMEOUT = 1;
  localparam integer KIND_OP_ERROR = 2;
  localparam integer KIND_CLAMP = 3;
  localparam integer KIND_UNTRUSTED = 4;
  localparam integer KIND_UNCORRECTABLE = 5;

  // Arbiter inputs.
  localparam integer SRC_COMPLETION = 0;
  localparam integer SRC_LOOKUP_PARITY = 1;
  localparam integer SRC_UPDATE_PARITY = 2;
  localparam integer SRC_CORRUPT = 3;
  localparam integer SRC_ERROR = 4;
  localparam integer SRC_NBR_PARITY = 5;

  localparam integer DESC_W = 1 + 1 + RRM_BLOCK_W + RRM_DIE_W;
  localparam integer PLACE_W = RRM_BLOCK_W + RRM_DIE_W;
  localparam integer RECORD_W = CPL_KINDS + RRM_CPL_READS_W + RRM_CPL_STATUS_W + RRM_CTX_W +
      PLACE_W;
  localparam integer ERROR_W = CODE_W + RRM_CTX_W;
  localparam integer LOOKUP_ERROR_W = RRM_KEY_W + RRM_CTX_W;
  localparam integer HEALTH_CONF_LSB = RRM_HEALTH_CONF_LSB;
  localparam [RRM_CTX_W-1:0] CTX_LIMIT = CTX_COUNT[RRM_CTX_W-1:0];

  // TABLE COPY
  reg  [               DEPTH_W-1:0] depth_reg               [0:1];
  reg  [            RRM_CONF_W-1:0] conf_limit_reg          [0:1];

  // COMPLETION PIPELINE
  wire                              cpl_fire;
  reg                               cpl_valid_reg;
  reg  [             RRM_TAG_W-1:0] cpl_tag_reg;
  reg  [      RRM_CPL_STATUS_W-1:0] cpl_status_reg;
  reg  [       RRM_CPL_READS_W-1:0] cpl_reads_reg;
  reg                               cpl_hit_reg;
  reg                               cpl_clamp_reg;
  reg                               cpl_untrusted_reg;
  wire [                DESC_W-1:0] cpl_desc;
  wire [            RRM_CONF_W-1:0] cpl_conf;
  wire                              cpl_host;
  wire                              cpl_bank;
  wire [           RRM_BLOCK_W-1:0] cpl_block;
  wire [             RRM_DIE_W-1:0] cpl_die;
  wire [               DEPTH_W-1:0] cpl_depth;
  wire [            RRM_CONF_W-1:0] cpl_conf_limit;
  wire                              deep_read;
  wire                              weak_hit;
  wire                              refresh_wanted;
  wire                              filter_match;
  wire                              refresh;
  wire [             CPL_KINDS-1:0] cpl_kinds;
  wire [              RECORD_W-1:0] record_in;

  // REFRESH FILTER
  reg  [          FILTER_DEPTH-1:0] filter_valid_reg;
  reg  [  FILTER_DEPTH*PLACE_W-1:0] filter_places_reg;
  wire [          FILTER_DEPTH-1:0] filter_hits;

  // COMPLETION RECORDS
  wire                              record_in_valid;
  wire                              record_in_ready;
  wire                              record_valid;
  wire                              record_pop;
  wire [              RECORD_W-1:0] record;
  // The staging levels are read only by the bound checker.
  // verilator lint_off UNUSEDSIGNAL
  wire [$clog2(RECORD_DEPTH+1)-1:0] record_level;
  reg  [             CPL_KINDS-1:0] record_done_reg;
  wire [             CPL_KINDS-1:0] record_left;
  reg  [             CPL_KINDS-1:0] record_first;
  wire [             CPL_KINDS-1:0] record_after;
  reg  [                CODE_W-1:0] record_code;
  wire [               EVENT_W-1:0] record_event;

  // PARITY ERRORS
  wire                              lookup_parity_ready;
  wire                              lookup_parity_out_valid;
  wire [        LOOKUP_ERROR_W-1:0] lookup_parity_out;
  wire [             RRM_KEY_W-1:0] lookup_parity_out_key;
  wire [             RRM_CTX_W-1:0] lookup_parity_out_ctx;
  wire                              update_parity_ready;
  wire                              update_parity_out_valid;
  wire [             RRM_KEY_W-1:0] update_parity_out_key;
  wire [$clog2(PARITY_DEPTH+1)-1:0] lookup_parity_level;
  wire [$clog2(PARITY_DEPTH+1)-1:0] update_parity_level;
  wire [               EVENT_W-1:0] lookup_parity_event;
  wire [               EVENT_W-1:0] update_parity_event;
  wire                              nbr_parity_ready;
  wire                              nbr_parity_out_valid;
  wire [        LOOKUP_ERROR_W-1:0] nbr_parity_out;
  wire [             RRM_KEY_W-1:0] nbr_parity_out_key;
  wire [             RRM_CTX_W-1:0] nbr_parity_out_ctx;
  wire [$clog2(PARITY_DEPTH+1)-1:0] nbr_parity_level;
  wire [               EVENT_W-1:0] nbr_parity_event;

  // CORRUPT STATUS
  reg  [         PULSE_COUNT_W-1:0] corrupt_pending_reg;
  wire                              corrupt_drop;
  wire [               EVENT_W-1:0] corrupt_event;

  // CONTEXT ERRORS
  wire                              sense_in_ready;
  wire                              sense_out_valid;
  wire [               ERROR_W-1:0] sense_out;
  wire                              bus_in_ready;
  wire                              bus_out_valid;
  wire [               ERROR_W-1:0] bus_out;
  wire [ $clog2(ERROR_DEPTH+1)-1:0] sense_level;
  wire [ $clog2(ERROR_DEPTH+1)-1:0] bus_level;
  // verilator lint_on UNUSEDSIGNAL
  wire                              sense_take;
  wire                              bus_take;
  reg                               lookup_valid_reg;
  reg  [               ERROR_W-1:0] lookup_error_reg;
  reg                               error_valid_reg;
  reg  [               ERROR_W-1:0] error_reg;
  reg  [               PLACE_W-1:0] error_place_reg;
  wire [               PLACE_W-1:0] lookup_place;
  wire                              lookup_in_range;
  wire                              error_free;
  wire                              lookup_free;
  wire                              lookup_move;
  wire [               EVENT_W-1:0] error_event;

  // EVENT QUEUE INPUT
  wire [               SOURCES-1:0] request;
  wire [               SOURCES-1:0] grant;
  wire                              grant_valid;
  reg  [               EVENT_W-1:0] queue_in;
  wire                              queue_in_ready;
  wire                              queue_push;
  wire                              queue_drop;
  wire                              staging_drop;

  genvar i;

  // TABLE COPY
  always @(posedge clk) begin
    if (!rst_n) begin
      depth_reg[0]      <= {DEPTH_W{1'b0}};
      depth_reg[1]      <= {DEPTH_W{1'b0}};
      conf_limit_reg[0] <= {RRM_CONF_W{1'b0}};
      conf_limit_reg[1] <= {RRM_CONF_W{1'b0}};
    end else if (tbl_wr_valid && (tbl_wr_addr == RRM_TBL_HEALTH)) begin
      depth_reg[tbl_wr_bank]      <= tbl_wr_data[DEPTH_W-1:0];
      conf_limit_reg[tbl_wr_bank] <= tbl_wr_data[HEALTH_CONF_LSB+:RRM_CONF_W];
    end
  end

  // CONTEXT RECORDS
  // Two copies of the descriptor fields give the completion path and the
  // error path a read port each. Member contexts never reach the completion
  // port and are not stored.
  wire desc_write;
  wire [DESC_W-1:0] desc_word;
  wire result_write;

  assign desc_write = desc_wr_valid && (desc_wr_ctx < CTX_LIMIT);
  assign desc_word = {
    desc_wr_data[RRM_DSC_HOST_BIT],
    desc_wr_data[RRM_DSC_BANK_BIT],
    desc_wr_data[RRM_DSC_BLOCK_LSB+:RRM_BLOCK_W],
    desc_wr_data[RRM_DSC_DIE_LSB+:RRM_DIE_W]
  };
  assign result_write = result_valid && (result_ctx < CTX_LIMIT);

  rrm_ram_1r1w #(
      .WIDTH(DESC_W),
      .DEPTH(CTX_COUNT)
  ) u_desc_cpl (
      .clk    (clk),
      .rd_en  (cpl_fire),
      .rd_addr(m_cpl_tdata[RRM_CPL_TAG_LSB+:ADDR_W]),
      .rd_data(cpl_desc),
      .wr_en  (desc_write),
      .wr_addr(desc_wr_ctx[ADDR_W-1:0]),
      .wr_data(desc_word)
  );

  rrm_ram_1r1w #(
      .WIDTH(RRM_CONF_W),
      .DEPTH(CTX_COUNT)
  ) u_conf (
      .clk    (clk),
      .rd_en  (cpl_fire),
      .rd_addr(m_cpl_tdata[RRM_CPL_TAG_LSB+:ADDR_W]),
      .rd_data(cpl_conf),
      .wr_en  (result_write),
      .wr_addr(result_ctx[ADDR_W-1:0]),
      .wr_data(result_hit ? result_conf : {RRM_CONF_W{1'b0}})
  );

  rrm_ram_1r1w #(
      .WIDTH(PLACE_W),
      .DEPTH(CTX_COUNT)
  ) u_desc_error (
      .clk    (clk),
      .rd_en  (sense_take || bus_take),
      .rd_addr(sense_take ? sense_out[ADDR_W-1:0] : bus_out[ADDR_W-1:0]),
      .rd_data(lookup_place),
      .wr_en  (desc_write),
      .wr_addr(desc_wr_ctx[ADDR_W-1:0]),
      .wr_data(desc_word[PLACE_W-1:0])
  );

  // COMPLETION CAPTURE
  assign cpl_fire = m_cpl_tvalid && m_cpl_tready;

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_valid_reg <= 1'b0;
    end else begin
      cpl_valid_reg <= cpl_fire;
    end
  end

  always @(posedge clk) begin
    if (cpl_fire) begin
      cpl_tag_reg       <= m_cpl_tdata[RRM_CPL_TAG_LSB+:RRM_TAG_W];
      cpl_status_reg    <= m_cpl_tdata[RRM_CPL_STATUS_LSB+:RRM_CPL_STATUS_W];
      cpl_reads_reg     <= m_cpl_tdata[RRM_CPL_READS_LSB+:RRM_CPL_READS_W];
      cpl_hit_reg       <= m_cpl_tdata[RRM_CPL_HIT_BIT];
      cpl_clamp_reg     <= m_cpl_tdata[RRM_CPL_CLAMP_BIT];
      cpl_untrusted_reg <= m_cpl_tdata[RRM_CPL_UNTRUSTED_BIT];
    end
  end

  // REFRESH DECISION
  assign {cpl_host, cpl_bank, cpl_block, cpl_die} = cpl_desc;
  assign cpl_depth = depth_reg[cpl_bank];
  assign cpl_conf_limit = conf_limit_reg[cpl_bank];

  assign deep_read = (cpl_depth != {DEPTH_W{1'b0}}) && (cpl_reads_reg >= cpl_depth);
  assign weak_hit = cpl_hit_reg && (cpl_conf <= cpl_conf_limit) &&
                    (cpl_reads_reg > {{(RRM_CPL_READS_W - 1) {1'b0}}, 1'b1});
  assign refresh_wanted = cpl_valid_reg && cpl_host && (deep_read || weak_hit);

  generate
    for (i = 0; i < FILTER_DEPTH; i = i + 1) begin : g_filter_hit
      assign filter_hits[i] = filter_valid_reg[i] &&
                              (filter_places_reg[i*PLACE_W+:PLACE_W] == {cpl_block, cpl_die});
    end
  endgenerate

  assign filter_match = |filter_hits;
  assign refresh = refresh_wanted && !filter_match;

  // The newest flag enters at entry 0 and the oldest falls out of the last.
  always @(posedge clk) begin
    if (!rst_n) begin
      filter_valid_reg <= {FILTER_DEPTH{1'b0}};
    end else if (refresh) begin
      filter_valid_reg <= {filter_valid_reg[FILTER_DEPTH-2:0], 1'b1};
    end
  end

  always @(posedge clk) begin
    if (refresh) begin
      filter_places_reg <= {filter_places_reg[(FILTER_DEPTH-1)*PLACE_W-1:0], cpl_block, cpl_die};
    end
  end

  // COMPLETION EVENTS
  assign cpl_kinds[KIND_REFRESH] = refresh;
  assign cpl_kinds[KIND_OP_TIMEOUT] = (cpl_status_reg == RRM_ST_OP_TIMEOUT);
  assign cpl_kinds[KIND_OP_ERROR] = (cpl_status_reg == RRM_ST_OP_ERROR);
  assign cpl_kinds[KIND_CLAMP] = cpl_clamp_reg;
  assign cpl_kinds[KIND_UNTRUSTED] = cpl_untrusted_reg;
  assign cpl_kinds[KIND_UNCORRECTABLE] = (cpl_status_reg == RRM_ST_UNCORRECTABLE);

  assign record_in_valid = cpl_valid_reg && (cpl_kinds != {CPL_KINDS{1'b0}});
  assign record_in = {
    cpl_kinds,
    cpl_reads_reg,
    cpl_status_reg,
    {{(RRM_CTX_W - RRM_TAG_W) {1'b0}}, cpl_tag_reg},
    cpl_block,
    cpl_die
  };

  rrm_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(RECORD_DEPTH)
  ) u_records (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (record_in_valid),
      .in_ready (record_in_ready),
      .in_data  (record_in),
      .out_valid(record_valid),
      .out_ready(record_pop),
      .out_data (record),
      .level    (record_level)
  );

  // One event of the head record per grant, lowest kind first.
  assign record_left = record[RECORD_W-1-:CPL_KINDS] & ~record_done_reg;

  integer kind;
  always @(*) begin
    record_first = {CPL_KINDS{1'b0}};
    record_code  = RRM_EV_UNCORRECTABLE;
    for (kind = CPL_KINDS - 1; kind >= 0; kind = kind - 1) begin
      if (record_left[kind]) begin
        record_first = {CPL_KINDS{1'b0}};
        record_first[kind] = 1'b1;
        case (kind)
          KIND_REFRESH: record_code = RRM_EV_REFRESH;
          KIND_OP_TIMEOUT: record_code = RRM_EV_OP_TIMEOUT;
          KIND_OP_ERROR: record_code = RRM_EV_OP_ERROR;
          KIND_CLAMP: record_code = RRM_EV_CLAMP;
          KIND_UNTRUSTED: record_code = RRM_EV_UNTRUSTED;
          default: record_code = RRM_EV_UNCORRECTABLE;
        endcase
      end
    end
  end

  assign record_after = record_left & ~record_first;
  assign record_pop   = grant_valid && grant[SRC_COMPLETION] && (record_after == {CPL_KINDS{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      record_done_reg <= {CPL_KINDS{1'b0}};
    end else if (record_pop) begin
      record_done_reg <= {CPL_KINDS{1'b0}};
    end else if (grant_valid && grant[SRC_COMPLETION]) begin
      record_done_reg <= record_done_reg | record_first;
    end
  end

  assign record_event = {
    {(EVENT_W - RRM_EV_READS_LSB - RRM_CPL_READS_W) {1'b0}},
    record[RECORD_W-CPL_KINDS-1-:RRM_CPL_READS_W+RRM_CPL_STATUS_W+RRM_CTX_W+PLACE_W],
    record_code
  };

  // PARITY ERRORS
  // Keys are {die, block, zone}, and events put the block above the die. A lookup can
  // report its own set and the neighbour's set in the cycle in which the update
  // pipeline reports too, so each of the three has its own staging buffer.
  rrm_fifo #(
      .WIDTH(LOOKUP_ERROR_W),
      .DEPTH(PARITY_DEPTH)
  ) u_lookup_parity (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lookup_parity_valid),
      .in_ready (lookup_parity_ready),
      .in_data  ({lookup_parity_ctx, lookup_parity_key}),
      .out_valid(lookup_parity_out_valid),
      .out_ready(grant_valid && grant[SRC_LOOKUP_PARITY]),
      .out_data (lookup_parity_out),
      .level    (lookup_parity_level)
  );

  rrm_fifo #(
      .WIDTH(RRM_KEY_W),
      .DEPTH(PARITY_DEPTH)
  ) u_update_parity (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (update_parity_valid),
      .in_ready (update_parity_ready),
      .in_data  (update_parity_key),
      .out_valid(update_parity_out_valid),
      .out_ready(grant_valid && grant[SRC_UPDATE_PARITY]),
      .out_data (update_parity_out_key),
      .level    (update_parity_level)
  );

  rrm_fifo #(
      .WIDTH(LOOKUP_ERROR_W),
      .DEPTH(PARITY_DEPTH)
  ) u_nbr_parity (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (nbr_parity_valid),
      .in_ready (nbr_parity_ready),
      .in_data  ({nbr_parity_ctx, nbr_parity_key}),
      .out_valid(nbr_parity_out_valid),
      .out_ready(grant_valid && grant[SRC_NBR_PARITY]),
      .out_data (nbr_parity_out),
      .level    (nbr_parity_level)
  );

  assign lookup_parity_out_key = lookup_parity_out[RRM_KEY_W-1:0];
  assign lookup_parity_out_ctx = lookup_parity_out[RRM_KEY_W+:RRM_CTX_W];

  assign lookup_parity_event = {
    {(EVENT_W - RRM_EV_ZONE_LSB - RRM_ZONE_W) {1'b0}},
    lookup_parity_out_key[RRM_ZONE_W-1:0],
    1'b0,
    {(RRM_CPL_READS_W + RRM_CPL_STATUS_W) {1'b0}},
    lookup_parity_out_ctx,
    lookup_parity_out_key[RRM_ZONE_W+:RRM_BLOCK_W],
    lookup_parity_out_key[RRM_KEY_W-1-:RRM_DIE_W],
    RRM_EV_PARITY
  };
  assign nbr_parity_out_key = nbr_parity_out[RRM_KEY_W-1:0];
  assign nbr_parity_out_ctx = nbr_parity_out[RRM_KEY_W+:RRM_CTX_W];

  assign nbr_parity_event = {
    {(EVENT_W - RRM_EV_ZONE_LSB - RRM_ZONE_W) {1'b0}},
    nbr_parity_out_key[RRM_ZONE_W-1:0],
    1'b0,
    {(RRM_CPL_READS_W + RRM_CPL_STATUS_W) {1'b0}},
    nbr_parity_out_ctx,
    nbr_parity_out_key[RRM_ZONE_W+:RRM_BLOCK_W],
    nbr_parity_out_key[RRM_KEY_W-1-:RRM_DIE_W],
    RRM_EV_PARITY
  };
  assign update_parity_event = {
    {(EVENT_W - RRM_EV_ZONE_LSB - RRM_ZONE_W) {1'b0}},
    update_parity_out_key[RRM_ZONE_W-1:0],
    1'b0,
    {(RRM_CPL_READS_W + RRM_CPL_STATUS_W) {1'b0}},
    RRM_CTX_NONE,
    update_parity_out_key[RRM_ZONE_W+:RRM_BLOCK_W],
    update_parity_out_key[RRM_KEY_W-1-:RRM_DIE_W],
    RRM_EV_PARITY
  };

  // CORRUPT STATUS
  // A corrupt status names no die that can be trusted, so only the number of
  // such events is kept and each goes out with the die-unknown bit.
  assign corrupt_drop = corrupt_valid && (corrupt_pending_reg == PULSE_DEPTH[PULSE_COUNT_W-1:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      corrupt_pending_reg <= {PULSE_COUNT_W{1'b0}};
    end else begin
      corrupt_pending_reg <= corrupt_pending_reg + {{(PULSE_COUNT_W - 1) {1'b0}},
                                                    corrupt_valid && !corrupt_drop} -
                             {{(PULSE_COUNT_W - 1) {1'b0}}, grant_valid && grant[SRC_CORRUPT]};
    end
  end

  assign corrupt_event = {
    {(EVENT_W - RRM_EV_DIE_UNKNOWN_BIT - 1) {1'b0}},
    1'b1,
    {(RRM_CPL_READS_W + RRM_CPL_STATUS_W) {1'b0}},
    RRM_CTX_NONE,
    {PLACE_W{1'b0}},
    RRM_EV_CORRUPT_STATUS
  };

  // CONTEXT ERRORS
  rrm_fifo #(
      .WIDTH(ERROR_W),
      .DEPTH(ERROR_DEPTH)
  ) u_sense_errors (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sense_error_valid),
      .in_ready (sense_in_ready),
      .in_data  ({RRM_EV_SENSE_ERROR, sense_error_ctx}),
      .out_valid(sense_out_valid),
      .out_ready(sense_take),
      .out_data (sense_out),
      .level    (sense_level)
  );

  rrm_fifo #(
      .WIDTH(ERROR_W),
      .DEPTH(ERROR_DEPTH)
  ) u_bus_errors (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bus_error_valid),
      .in_ready (bus_in_ready),
      .in_data  ({RRM_EV_BUS_ERROR, bus_error_ctx}),
      .out_valid(bus_out_valid),
      .out_ready(bus_take),
      .out_data (bus_out),
      .level    (bus_level)
  );

  // Two stages: the place lookup, then the event waiting for its grant.
  assign error_free = !error_valid_reg || (grant_valid && grant[SRC_ERROR]);
  assign lookup_move = lookup_valid_reg && error_free;
  assign lookup_free = !lookup_valid_reg || lookup_move;
  assign sense_take = sense_out_valid && lookup_free;
  assign bus_take = bus_out_valid && !sense_out_valid && lookup_free;

  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid_reg <= 1'b0;
      error_valid_reg  <= 1'b0;
    end else begin
      if (lookup_free) begin
        lookup_valid_reg <= sense_take || bus_take;
      end
      if (error_free) begin
        error_valid_reg <= lookup_move;
      end
    end
  end

  always @(posedge clk) begin
    if (sense_take || bus_take) begin
      lookup_error_reg <= sense_take ? sense_out : bus_out;
    end
    if (lookup_move) begin
      error_reg       <= lookup_error_reg;
      error_place_reg <= lookup_in_range ? lookup_place : {PLACE_W{1'b0}};
    end
  end

  assign lookup_in_range = (lookup_error_reg[RRM_CTX_W-1:0] < CTX_LIMIT);

  assign error_event = {
    {(EVENT_W - RRM_EV_STATUS_LSB) {1'b0}},
    error_reg[RRM_CTX_W-1:0],
    error_place_reg,
    error_reg[ERROR_W-1-:CODE_W]
  };

  // EVENT QUEUE
  assign request[SRC_COMPLETION] = record_valid;
  assign request[SRC_LOOKUP_PARITY] = lookup_parity_out_valid;
  assign request[SRC_UPDATE_PARITY] = update_parity_out_valid;
  assign request[SRC_CORRUPT] = (corrupt_pending_reg != {PULSE_COUNT_W{1'b0}});
  assign request[SRC_ERROR] = error_valid_reg;
  assign request[SRC_NBR_PARITY] = nbr_parity_out_valid;

  rrm_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (grant_valid),
      .grant      (grant),
      .grant_valid(grant_valid)
  );

  always @(*) begin
    if (grant[SRC_LOOKUP_PARITY]) begin
      queue_in = lookup_parity_event;
    end else if (grant[SRC_NBR_PARITY]) begin
      queue_in = nbr_parity_event;
    end else if (grant[SRC_UPDATE_PARITY]) begin
      queue_in = update_parity_event;
    end else if (grant[SRC_CORRUPT]) begin
      queue_in = corrupt_event;
    end else if (grant[SRC_ERROR]) begin
      queue_in = error_event;
    end else begin
      queue_in = record_event;
    end
  end

  rrm_fifo #(
      .WIDTH(EVENT_W),
      .DEPTH(RRM_EVENT_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grant_valid),
      .in_ready (queue_in_ready),
      .in_data  (queue_in),
      .out_valid(event_valid),
      .out_ready(event_pop),
      .out_data (event_head),
      .level    (event_level)
  );

  // OVERFLOW
  // An event lost in a full staging buffer counts as an overflow of the queue,
  // because firmware sees the same gap in the event stream.
  assign queue_push = grant_valid && queue_in_ready;
  assign queue_drop = grant_valid && !queue_in_ready;
  assign staging_drop = (record_in_valid && !record_in_ready) ||
                        (lookup_parity_valid && !lookup_parity_ready) ||
                        (nbr_parity_valid && !nbr_parity_ready) ||
                        (update_parity_valid && !update_parity_ready) || corrupt_drop ||
                        (sense_error_valid && !sense_in_ready) ||
                        (bus_error_valid && !bus_in_ready);

  assign event_push = queue_push;
  assign cnt_event_overflow = queue_drop || staging_drop;
  assign cnt_refresh = refresh;

endmodule
