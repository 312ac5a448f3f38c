// Soft slot table: grants, sense progress, readout and refinement phases, releases and events to the policy.
`include "rrm_widths.vh"

module rrm_soft_slots #(
    parameter integer CW_BITS = 36864,
    parameter integer SLOTS   = 1 << `RRM_SLOT_W
) (
    input wire clk,
    input wire rst_n,

    // REGISTERED SOFT REQUEST
    input wire                        req_valid,
    input wire [`RRM_SREQ_KIND_W-1:0] req_kind,
    input wire [      `RRM_CTX_W-1:0] req_ctx,
    input wire [      `RRM_GEN_W-1:0] req_gen,
    input wire [   `RRM_CW_COUNT-1:0] req_pass,

    // OLDEST WAITING JOB
    input  wire                     offer_valid,
    output wire                     offer_take,
    input  wire [   `RRM_CTX_W-1:0] offer_ctx,
    input  wire [   `RRM_GEN_W-1:0] offer_gen,
    input  wire [`RRM_CW_COUNT-1:0] offer_mask,
    input  wire [    `RRM_PT_W-1:0] offer_pt,
    input  wire                     offer_bank,
    input  wire [   `RRM_BUF_W-1:0] offer_buf,

    // CONFIGURATION AND TIME
    input wire [ `RRM_SENSE_W-1:0] cfg_soft_senses,
    input wire                     cfg_refine,
    input wire [`RRM_BUDGET_W-1:0] cfg_refine_timeout,
    input wire [`RRM_BUDGET_W-1:0] cfg_dec_deadline,
    input wire [  `RRM_USEC_W-1:0] usec_now,
    input wire                     usec_tick,

    // PACKET ENDS FROM THE COMBINER
    input wire                      pkt_end_valid,
    input wire [   `RRM_SLOT_W-1:0] pkt_end_slot,
    input wire [`RRM_SLOTGEN_W-1:0] pkt_end_gen,
    input wire                      pkt_end_bad,
    input wire [   `RRM_STEP_W-1:0] pkt_end_step,

    // READOUT
    input wire                   ro_start_valid,
    input wire [`RRM_SLOT_W-1:0] ro_start_slot,
    input wire                   ro_end_valid,
    input wire [`RRM_SLOT_W-1:0] ro_end_slot,

    // REFINEMENT
    input  wire                  rf_pick_valid,
    input  wire [     SLOTS-1:0] rf_pick_slots,
    input  wire                  rf_done_valid,
    output wire                  rf_done_ready,
    input  wire [     SLOTS-1:0] rf_done_slots,
    input  wire [`RRM_CTX_W-1:0] rf_done_ctx,
    input  wire [`RRM_GEN_W-1:0] rf_done_gen,

    // SLOT PHASES AND FIELDS
    output wire [                    SLOTS-1:0] slot_collect,
    output wire [                    SLOTS-1:0] slot_last,
    output wire [                    SLOTS-1:0] slot_ready,
    output wire [                    SLOTS-1:0] slot_read_owner,
    output wire [                    SLOTS-1:0] slot_refine_wait,
    output wire [                    SLOTS-1:0] slot_refining,
    output wire [                    SLOTS-1:0] slot_pass,
    output wire [     SLOTS*`RRM_SLOTGEN_W-1:0] slot_gen,
    output wire [         SLOTS*`RRM_CTX_W-1:0] slot_ctx,
    output wire [         SLOTS*`RRM_GEN_W-1:0] slot_jgen,
    output wire [      SLOTS*`RRM_CW_IDX_W-1:0] slot_cw,
    output wire [        SLOTS*`RRM_STEP_W-1:0] slot_step,
    output wire [SLOTS*`RRM_DEC_DEADLINE_W-1:0] slot_deadline,
    output wire [         SLOTS*`RRM_BUF_W-1:0] slot_buf,
    output wire [          SLOTS*`RRM_PT_W-1:0] slot_pt,
    output wire [                    SLOTS-1:0] slot_bank,
    output wire [              SLOTS*SLOTS-1:0] slot_group,
    output wire [       SLOTS*`RRM_SENSE_W-1:0] slot_senses,

    // EVENTS TO THE POLICY
    output wire                           sfev_valid,
    input  wire                           sfev_ready,
    output wire [         `RRM_CTX_W-1:0] sfev_ctx,
    output wire [         `RRM_GEN_W-1:0] sfev_gen,
    output wire [   `RRM_SFEV_KIND_W-1:0] sfev_kind,
    output wire [       `RRM_SLOTS_W-1:0] sfev_slots,
    output wire [   `RRM_SLOT_GENS_W-1:0] sfev_slot_gens,
    output wire [      `RRM_CW_COUNT-1:0] sfev_failed,
    output wire [`RRM_DEC_DEADLINE_W-1:0] sfev_deadline,
    output wire [       `RRM_SENSE_W-1:0] sfev_senses,

    // COUNTS
    output wire cnt_refine_timeout
);

  `include "rrm_defs.vh"

  localparam integer CW_BYTES = CW_BITS / 8;
  localparam integer DEADLINE_W = `RRM_DEC_DEADLINE_W;
  localparam [RRM_SENSE_W-1:0] SENSES_MIN = 1;
  localparam [RRM_SENSE_W-1:0] SENSES_MAX = RRM_SENSE_MAX[RRM_SENSE_W-1:0];

  // SLOT PHASES
  localparam integer PHASE_W = 3;
  localparam [PHASE_W-1:0] PHASE_FREE = 3'd0;
  localparam [PHASE_W-1:0] PHASE_COLLECT = 3'd1;
  localparam [PHASE_W-1:0] PHASE_READY = 3'd2;
  localparam [PHASE_W-1:0] PHASE_READING = 3'd3;
  localparam [PHASE_W-1:0] PHASE_HELD = 3'd4;
  localparam [PHASE_W-1:0] PHASE_DRAIN = 3'd5;
  localparam [PHASE_W-1:0] PHASE_REFINE_WAIT = 3'd6;
  localparam [PHASE_W-1:0] PHASE_REFINING = 3'd7;

  // EVENT ENTRY
  localparam integer EV_DEADLINE_LSB = 0;
  localparam integer EV_FAILED_LSB = EV_DEADLINE_LSB + DEADLINE_W;
  localparam integer EV_GENS_LSB = EV_FAILED_LSB + RRM_CW_COUNT;
  localparam integer EV_SLOTS_LSB = EV_GENS_LSB + `RRM_SLOT_GENS_W;
  localparam integer EV_KIND_LSB = EV_SLOTS_LSB + `RRM_SLOTS_W;
  localparam integer EV_GEN_LSB = EV_KIND_LSB + RRM_SFEV_KIND_W;
  localparam integer EV_CTX_LSB = EV_GEN_LSB + RRM_GEN_W;
  localparam integer EV_W = EV_CTX_LSB + RRM_CTX_W;
  localparam integer EV_DEPTH = 4;

  integer                          s;
  integer                          t;
  integer                          cw;

  // SLOT STATE
  reg     [           PHASE_W-1:0] phase_reg         [       0:SLOTS-1];
  reg     [     RRM_SLOTGEN_W-1:0] gen_reg           [       0:SLOTS-1];
  reg     [       RRM_SENSE_W-1:0] count_reg         [       0:SLOTS-1];
  reg     [             SLOTS-1:0] failed_reg;
  reg     [             SLOTS-1:0] pending_reg;
  reg     [             SLOTS-1:0] expired_reg;
  reg     [             SLOTS-1:0] pass_reg;
  reg     [         RRM_CTX_W-1:0] ctx_reg           [       0:SLOTS-1];
  reg     [         RRM_GEN_W-1:0] jgen_reg          [       0:SLOTS-1];
  reg     [      RRM_CW_IDX_W-1:0] cw_reg            [       0:SLOTS-1];
  reg     [        RRM_STEP_W-1:0] step_reg          [       0:SLOTS-1];
  reg     [        DEADLINE_W-1:0] deadline_reg      [       0:SLOTS-1];
  reg     [         RRM_BUF_W-1:0] buf_reg           [       0:SLOTS-1];
  reg     [          RRM_PT_W-1:0] pt_reg            [       0:SLOTS-1];
  reg     [             SLOTS-1:0] bank_reg;
  reg     [             SLOTS-1:0] group_reg         [       0:SLOTS-1];
  reg     [       RRM_SENSE_W-1:0] senses_reg        [       0:SLOTS-1];
  reg     [        RRM_USEC_W-1:0] stamp_reg         [       0:SLOTS-1];
  reg                              timeout_count_reg;

  // PHASE VECTORS
  reg     [             SLOTS-1:0] is_free;
  reg     [             SLOTS-1:0] is_collect;
  reg     [             SLOTS-1:0] is_last;
  reg     [             SLOTS-1:0] is_ready;
  reg     [             SLOTS-1:0] is_reading;
  reg     [             SLOTS-1:0] is_drain;
  reg     [             SLOTS-1:0] is_refine_wait;
  reg     [             SLOTS-1:0] is_refining;
  reg     [             SLOTS-1:0] is_held;

  // REQUEST MATCHES
  reg     [             SLOTS-1:0] job_match;
  wire                             req_release;
  wire                             req_refine;
  wire    [             SLOTS-1:0] release_hit;
  wire    [             SLOTS-1:0] refine_hit;

  // GRANT ASSIGNMENT
  reg     [             SLOTS-1:0] free_left;
  reg     [             SLOTS-1:0] grant_take;
  reg     [        RRM_SLOT_W-1:0] cw_slot           [0:RRM_CW_COUNT-1];
  reg                              assign_ok;
  reg                              slot_found;
  reg     [      `RRM_SLOTS_W-1:0] grant_slots;
  reg     [  `RRM_SLOT_GENS_W-1:0] grant_gens;
  reg     [      RRM_CW_IDX_W-1:0] take_cw           [       0:SLOTS-1];
  wire    [       RRM_SENSE_W-1:0] senses_now;

  // PACKET ENDS
  wire    [             SLOTS-1:0] pkt_hit;
  reg     [             SLOTS-1:0] pkt_complete;
  reg     [             SLOTS-1:0] sibling_complete;

  // READOUT EVENTS
  reg     [             SLOTS-1:0] readout_cand;
  reg     [        RRM_SLOT_W-1:0] readout_slot;
  reg                              readout_any;

  // TIMEOUTS
  reg     [             SLOTS-1:0] timeout_cand;
  reg     [        RRM_SLOT_W-1:0] timeout_slot;
  reg                              timeout_any;
  wire    [             SLOTS-1:0] timeout_slots;
  wire    [             SLOTS-1:0] done_slots;
  wire                             done_live;

  // EVENT PUSH
  wire                             ev_in_ready;
  wire                             push_done;
  wire                             push_timeout;
  wire                             push_readout;
  wire                             push_grant;
  reg     [             SLOTS-1:0] ev_mask;
  reg     [      `RRM_SLOTS_W-1:0] ev_slots;
  reg     [  `RRM_SLOT_GENS_W-1:0] ev_gens;
  reg     [      RRM_CW_COUNT-1:0] ev_failed;
  reg     [              EV_W-1:0] ev_entry;
  wire    [              EV_W-1:0] ev_out;
  wire    [$clog2(EV_DEPTH+1)-1:0] ev_level;
  wire    [             SLOTS-1:0] ro_start_hit;
  wire    [             SLOTS-1:0] ro_end_hit;
  wire    [             SLOTS-1:0] rf_pick_hit;
  wire    [             SLOTS-1:0] rf_done_hit;
  wire    [             SLOTS-1:0] timeout_hit;

  // PHASE DECODE
  always @* begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      is_free[s] = (phase_reg[s] == PHASE_FREE);
      is_collect[s] = (phase_reg[s] == PHASE_COLLECT);
      is_ready[s] = (phase_reg[s] == PHASE_READY);
      is_reading[s] = (phase_reg[s] == PHASE_READING);
      is_drain[s] = (phase_reg[s] == PHASE_DRAIN);
      is_refine_wait[s] = (phase_reg[s] == PHASE_REFINE_WAIT);
      is_refining[s] = (phase_reg[s] == PHASE_REFINING);
      is_held[s] = (phase_reg[s] == PHASE_HELD);
      job_match[s]      = !is_free[s] && !is_drain[s] && (ctx_reg[s] == req_ctx) &&
          (jgen_reg[s] == req_gen);
    end
  end

  // An ASK also frees what the job still holds. A soft step repeated after a
  // die-invalidate gives up its slots and asks again, and the one request
  // keeps the release ahead of the wait list's entry for the job.
  assign req_release = req_valid && ((req_kind == RRM_SREQ_RELEASE) || (req_kind == RRM_SREQ_ASK));
  assign req_refine  = req_valid && (req_kind == RRM_SREQ_REFINE);
  assign release_hit = job_match & {SLOTS{req_release}};
  assign refine_hit  = job_match & {SLOTS{req_refine}};

  // GRANT ASSIGNMENT
  // Codeword i takes the lowest free slot left after codewords below i.
  always @* begin
    free_left   = is_free;
    grant_take  = {SLOTS{1'b0}};
    assign_ok   = 1'b1;
    grant_slots = {`RRM_SLOTS_W{1'b0}};
    grant_gens  = {`RRM_SLOT_GENS_W{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      take_cw[s] = {RRM_CW_IDX_W{1'b0}};
    end
    for (cw = 0; cw < RRM_CW_COUNT; cw = cw + 1) begin
      cw_slot[cw] = {RRM_SLOT_W{1'b0}};
      slot_found  = 1'b0;
      for (s = SLOTS - 1; s >= 0; s = s - 1) begin
        if (free_left[s]) begin
          cw_slot[cw] = s[RRM_SLOT_W-1:0];
          slot_found  = 1'b1;
        end
      end
      if (offer_mask[cw]) begin
        if (slot_found) begin
          free_left[cw_slot[cw]] = 1'b0;
          grant_take[cw_slot[cw]] = 1'b1;
          take_cw[cw_slot[cw]] = cw[RRM_CW_IDX_W-1:0];
          grant_slots[RRM_SLOT_W*cw+:RRM_SLOT_W] = cw_slot[cw];
          grant_gens[RRM_SLOTGEN_W*cw+:RRM_SLOTGEN_W] = gen_reg[cw_slot[cw]];
        end else begin
          assign_ok = 1'b0;
        end
      end
    end
  end

  assign senses_now = (cfg_soft_senses < SENSES_MIN) ? SENSES_MIN :
      (cfg_soft_senses > SENSES_MAX) ? SENSES_MAX : cfg_soft_senses;

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_hit
      assign pkt_hit[g] = pkt_end_valid && (pkt_end_slot == g) && is_collect[g] &&
          (gen_reg[g] == pkt_end_gen);
      assign ro_start_hit[g] = ro_start_valid && (ro_start_slot == g);
      assign ro_end_hit[g] = ro_end_valid && (ro_end_slot == g);
      assign rf_pick_hit[g] = rf_pick_valid && rf_pick_slots[g] && is_refine_wait[g];
      assign rf_done_hit[g] = push_done && done_slots[g];
      assign timeout_hit[g] = push_timeout && timeout_slots[g];
    end
  endgenerate

  always @* begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      is_last[s] = (count_reg[s] + 1'b1 == senses_reg[s]);
    end
  end

  always @* begin
    pkt_complete = {SLOTS{1'b0}};
    sibling_complete = {SLOTS{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      pkt_complete[s] = pkt_hit[s] && is_last[s];
    end
    for (s = 0; s < SLOTS; s = s + 1) begin
      for (t = 0; t < SLOTS; t = t + 1) begin
        if (pkt_complete[t] && (t != s) && group_reg[t][s]) begin
          sibling_complete[s] = 1'b1;
        end
      end
    end
  end

  // READOUT EVENT
  // Only the slot of a job that completed last keeps its pending flag, so the
  // event carries the deadline of the last sense.
  always @* begin
    readout_cand = {SLOTS{1'b0}};
    readout_slot = {RRM_SLOT_W{1'b0}};
    readout_any  = 1'b0;
    for (s = 0; s < SLOTS; s = s + 1) begin
      readout_cand[s] = pending_reg[s] && !is_collect[s] && !is_free[s] && !is_drain[s] &&
          ((group_reg[s] & is_collect) == {SLOTS{1'b0}});
    end
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (readout_cand[s]) begin
        readout_slot = s[RRM_SLOT_W-1:0];
        readout_any  = 1'b1;
      end
    end
  end

  // REFINEMENT TIMEOUTS
  always @* begin
    timeout_cand = expired_reg & (is_refine_wait | is_refining);
    timeout_slot = {RRM_SLOT_W{1'b0}};
    timeout_any  = 1'b0;
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (timeout_cand[s]) begin
        timeout_slot = s[RRM_SLOT_W-1:0];
        timeout_any  = 1'b1;
      end
    end
  end

  assign timeout_slots = group_reg[timeout_slot] & (is_refine_wait | is_refining);
  assign done_slots = rf_done_slots & is_refining;
  assign done_live = (done_slots != {SLOTS{1'b0}});

  // EVENT PUSH
  // One event a cycle: a finished refinement first, then a timeout, then a
  // readout, then a grant. The others wait for a later cycle.
  assign push_done = rf_done_valid && done_live && ev_in_ready;
  assign rf_done_ready = !done_live || ev_in_ready;
  assign push_timeout = timeout_any && ev_in_ready && !(rf_done_valid && done_live);
  assign push_readout = readout_any && ev_in_ready && !(rf_done_valid && done_live) && !timeout_any;
  assign push_grant = offer_valid && assign_ok && ev_in_ready &&
      !(rf_done_valid && done_live) && !timeout_any && !readout_any;
  assign offer_take = push_grant;

  always @* begin
    if (rf_done_valid && done_live) begin
      ev_mask = done_slots;
    end else if (timeout_any) begin
      ev_mask = timeout_slots;
    end else begin
      ev_mask = group_reg[readout_slot];
    end
    ev_slots  = {`RRM_SLOTS_W{1'b0}};
    ev_gens   = {`RRM_SLOT_GENS_W{1'b0}};
    ev_failed = {RRM_CW_COUNT{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (ev_mask[s]) begin
        ev_slots[RRM_SLOT_W*cw_reg[s]+:RRM_SLOT_W] = s[RRM_SLOT_W-1:0];
        ev_gens[RRM_SLOTGEN_W*cw_reg[s]+:RRM_SLOTGEN_W] = gen_reg[s];
        ev_failed[cw_reg[s]] = failed_reg[s];
      end
    end
    if (rf_done_valid && done_live) begin
      ev_entry = {
        rf_done_ctx,
        rf_done_gen,
        RRM_SFEV_RELEASED,
        ev_slots,
        ev_gens,
        ev_failed,
        {DEADLINE_W{1'b0}}
      };
    end else if (timeout_any) begin
      ev_entry = {
        ctx_reg[timeout_slot],
        jgen_reg[timeout_slot],
        RRM_SFEV_RELEASED,
        ev_slots,
        ev_gens,
        ev_failed,
        {DEADLINE_W{1'b0}}
      };
    end else if (readout_any) begin
      ev_entry = {
        ctx_reg[readout_slot],
        jgen_reg[readout_slot],
        RRM_SFEV_READOUT,
        ev_slots,
        ev_gens,
        ev_failed,
        deadline_reg[readout_slot]
      };
    end else begin
      ev_entry = {
        offer_ctx,
        offer_gen,
        RRM_SFEV_GRANT,
        grant_slots,
        grant_gens,
        {RRM_CW_COUNT{1'b0}},
        {{(DEADLINE_W - RRM_SENSE_W) {1'b0}}, senses_now}
      };
    end
  end

  rrm_fifo #(
      .WIDTH(EV_W),
      .DEPTH(EV_DEPTH)
  ) u_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_done || push_timeout || push_readout || push_grant),
      .in_ready (ev_in_ready),
      .in_data  (ev_entry),
      .out_valid(sfev_valid),
      .out_ready(sfev_ready),
      .out_data (ev_out),
      .level    (ev_level)
  );

  // The arbitration above pushes only while the queue has room.
  wire unused_ok = ^ev_level;

  assign sfev_ctx = ev_out[EV_CTX_LSB+:RRM_CTX_W];
  assign sfev_gen = ev_out[EV_GEN_LSB+:RRM_GEN_W];
  assign sfev_kind = ev_out[EV_KIND_LSB+:RRM_SFEV_KIND_W];
  assign sfev_slots = ev_out[EV_SLOTS_LSB+:`RRM_SLOTS_W];
  assign sfev_slot_gens = ev_out[EV_GENS_LSB+:`RRM_SLOT_GENS_W];
  assign sfev_failed = ev_out[EV_FAILED_LSB+:RRM_CW_COUNT];
  // A GRANT carries the sense count in the queue's deadline field.
  assign sfev_deadline = (sfev_kind == RRM_SFEV_GRANT) ? {DEADLINE_W{1'b0}} :
      ev_out[EV_DEADLINE_LSB+:DEADLINE_W];
  assign sfev_senses = (sfev_kind == RRM_SFEV_GRANT) ? ev_out[EV_DEADLINE_LSB+:RRM_SENSE_W] :
      {RRM_SENSE_W{1'b0}};

  // PHASES
  // A release frees the slot at once and steps its generation. A slot whose
  // codeword is on its way out on m_llr drains first, because the beats of a
  // started packet cannot be withdrawn.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        phase_reg[s] <= PHASE_FREE;
        gen_reg[s]   <= {RRM_SLOTGEN_W{1'b0}};
        count_reg[s] <= {RRM_SENSE_W{1'b0}};
      end
      failed_reg <= {SLOTS{1'b0}};
      pending_reg <= {SLOTS{1'b0}};
      expired_reg <= {SLOTS{1'b0}};
      timeout_count_reg <= 1'b0;
    end else begin
      timeout_count_reg <= push_timeout;
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (release_hit[s] || (refine_hit[s] && (is_reading[s] || ro_start_hit[s]))) begin
          phase_reg[s] <= ((is_reading[s] && !ro_end_hit[s]) || ro_start_hit[s]) ?
              PHASE_DRAIN : PHASE_FREE;
          gen_reg[s] <= gen_reg[s] + 1'b1;
          pending_reg[s] <= 1'b0;
          expired_reg[s] <= 1'b0;
        end else if (timeout_hit[s] || rf_done_hit[s]) begin
          phase_reg[s] <= PHASE_FREE;
          gen_reg[s] <= gen_reg[s] + 1'b1;
          expired_reg[s] <= 1'b0;
        end else if (refine_hit[s]) begin
          if (!is_refine_wait[s] && !is_refining[s]) begin
            phase_reg[s]   <= PHASE_REFINE_WAIT;
            pending_reg[s] <= 1'b0;
            expired_reg[s] <= 1'b0;
          end
        end else begin
          if (ro_start_hit[s] && is_ready[s]) begin
            phase_reg[s] <= PHASE_READING;
          end
          if (ro_end_hit[s]) begin
            if (is_reading[s]) begin
              phase_reg[s] <= PHASE_HELD;
            end else if (is_drain[s]) begin
              phase_reg[s] <= PHASE_FREE;
            end
          end
          if (rf_pick_hit[s]) begin
            phase_reg[s] <= PHASE_REFINING;
          end
          if (pkt_hit[s]) begin
            count_reg[s]  <= count_reg[s] + 1'b1;
            failed_reg[s] <= failed_reg[s] || pkt_end_bad;
            if (pkt_complete[s]) begin
              phase_reg[s]   <= (failed_reg[s] || pkt_end_bad) ? PHASE_HELD : PHASE_READY;
              pending_reg[s] <= 1'b1;
            end
          end
          if (sibling_complete[s]) begin
            pending_reg[s] <= 1'b0;
          end
          if (push_readout && group_reg[readout_slot][s]) begin
            pending_reg[s] <= 1'b0;
          end
          if (push_grant && grant_take[s]) begin
            phase_reg[s]   <= PHASE_COLLECT;
            count_reg[s]   <= {RRM_SENSE_W{1'b0}};
            failed_reg[s]  <= 1'b0;
            pending_reg[s] <= 1'b0;
          end
          if (usec_tick) begin
            expired_reg[s] <= (is_refine_wait[s] || is_refining[s]) &&
                ((usec_now - stamp_reg[s]) > {{(RRM_USEC_W - RRM_BUDGET_W) {1'b0}}, cfg_refine_timeout});
          end
        end
      end
    end
  end

  // SLOT FIELDS
  always @(posedge clk) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (push_grant && grant_take[s]) begin
        ctx_reg[s] <= offer_ctx;
        jgen_reg[s] <= offer_gen;
        cw_reg[s] <= take_cw[s];
        pt_reg[s] <= offer_pt;
        bank_reg[s] <= offer_bank;
        buf_reg[s] <= offer_buf + CW_BYTES * take_cw[s];
        group_reg[s] <= grant_take;
        senses_reg[s] <= senses_now;
        deadline_reg[s] <= {DEADLINE_W{1'b0}};
      end
      if (pkt_hit[s]) begin
        step_reg[s] <= pkt_end_step;
        deadline_reg[s] <= usec_now[DEADLINE_W-1:0] + cfg_dec_deadline;
      end
      if (refine_hit[s] && !is_refine_wait[s] && !is_refining[s]) begin
        stamp_reg[s] <= usec_now;
        pass_reg[s]  <= cfg_refine && is_held[s] && !failed_reg[s] && req_pass[cw_reg[s]];
      end
    end
  end

  // OUTPUTS
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_out
      assign slot_gen[RRM_SLOTGEN_W*g+:RRM_SLOTGEN_W] = gen_reg[g];
      assign slot_ctx[RRM_CTX_W*g+:RRM_CTX_W] = ctx_reg[g];
      assign slot_jgen[RRM_GEN_W*g+:RRM_GEN_W] = jgen_reg[g];
      assign slot_cw[RRM_CW_IDX_W*g+:RRM_CW_IDX_W] = cw_reg[g];
      assign slot_step[RRM_STEP_W*g+:RRM_STEP_W] = step_reg[g];
      assign slot_deadline[DEADLINE_W*g+:DEADLINE_W] = deadline_reg[g];
      assign slot_buf[RRM_BUF_W*g+:RRM_BUF_W] = buf_reg[g];
      assign slot_pt[RRM_PT_W*g+:RRM_PT_W] = pt_reg[g];
      assign slot_group[SLOTS*g+:SLOTS] = group_reg[g];
      assign slot_senses[RRM_SENSE_W*g+:RRM_SENSE_W] = senses_reg[g];
    end
  endgenerate

  assign slot_collect = is_collect;
  assign slot_last = is_last;
  assign slot_ready = is_ready;
  assign slot_read_owner = is_reading | is_drain;
  assign slot_refine_wait = is_refine_wait;
  assign slot_refining = is_refining;
  assign slot_pass = pass_reg;
  assign slot_bank = bank_reg;
  assign cnt_refine_timeout = timeout_count_reg;

endmodule
