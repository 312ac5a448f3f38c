// Formal harness for rrm_soft_slots: one owner per slot generation, and all-or-none grants.
`include "rrm_widths.vh"

module slots_formal #(
    parameter integer SLOTS = 4
) (
    input wire                        clk,
    input wire                        reset_pulse,
    input wire [     `RRM_SLOT_W-1:0] track_pick,
    input wire                        req_valid,
    input wire [`RRM_SREQ_KIND_W-1:0] req_kind,
    input wire [      `RRM_CTX_W-1:0] req_ctx,
    input wire [      `RRM_GEN_W-1:0] req_gen,
    input wire [   `RRM_CW_COUNT-1:0] req_pass,
    input wire                        offer_valid,
    input wire [      `RRM_CTX_W-1:0] offer_ctx,
    input wire [      `RRM_GEN_W-1:0] offer_gen,
    input wire [   `RRM_CW_COUNT-1:0] offer_mask,
    input wire [    `RRM_SENSE_W-1:0] cfg_soft_senses,
    input wire                        cfg_refine,
    input wire [   `RRM_BUDGET_W-1:0] cfg_refine_timeout,
    input wire [     `RRM_USEC_W-1:0] usec_now,
    input wire                        usec_tick,
    input wire                        pkt_end_valid,
    input wire [     `RRM_SLOT_W-1:0] pkt_end_slot,
    input wire [  `RRM_SLOTGEN_W-1:0] pkt_end_gen,
    input wire                        pkt_end_bad,
    input wire                        ro_start_valid,
    input wire [     `RRM_SLOT_W-1:0] ro_start_slot,
    input wire                        ro_end_valid,
    input wire [     `RRM_SLOT_W-1:0] ro_end_slot,
    input wire                        rf_pick_valid,
    input wire [           SLOTS-1:0] rf_pick_slots,
    input wire                        rf_done_valid,
    input wire [           SLOTS-1:0] rf_done_slots,
    input wire                        sfev_ready
);

  `include "rrm_defs.vh"

  // RESET AT START, THEN AT WILL
  reg  started_reg = 1'b0;
  wire rst_n = started_reg && !reset_pulse;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire                            live = rst_n && started_reg;

  wire                            offer_take;
  wire [               SLOTS-1:0] slot_collect;
  wire [               SLOTS-1:0] slot_ready;
  wire [               SLOTS-1:0] slot_refine_wait;
  wire [               SLOTS-1:0] slot_refining;
  wire [SLOTS*`RRM_SLOTGEN_W-1:0] slot_gen;
  wire [    SLOTS*`RRM_CTX_W-1:0] slot_ctx;
  wire [    SLOTS*`RRM_GEN_W-1:0] slot_jgen;

  rrm_soft_slots #(
      .CW_BITS(4096),
      .SLOTS  (SLOTS)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .req_valid         (req_valid),
      .req_kind          (req_kind),
      .req_ctx           (req_ctx),
      .req_gen           (req_gen),
      .req_pass          (req_pass),
      .offer_valid       (offer_valid),
      .offer_take        (offer_take),
      .offer_ctx         (offer_ctx),
      .offer_gen         (offer_gen),
      .offer_mask        (offer_mask),
      .offer_pt          (2'd0),
      .offer_bank        (1'b0),
      .offer_buf         ({`RRM_BUF_W{1'b0}}),
      .cfg_soft_senses   (cfg_soft_senses),
      .cfg_refine        (cfg_refine),
      .cfg_refine_timeout(cfg_refine_timeout),
      .cfg_dec_deadline  ({`RRM_BUDGET_W{1'b0}}),
      .usec_now          (usec_now),
      .usec_tick         (usec_tick),
      .pkt_end_valid     (pkt_end_valid),
      .pkt_end_slot      (pkt_end_slot),
      .pkt_end_gen       (pkt_end_gen),
      .pkt_end_bad       (pkt_end_bad),
      .pkt_end_step      ({`RRM_STEP_W{1'b0}}),
      .ro_start_valid    (ro_start_valid),
      .ro_start_slot     (ro_start_slot),
      .ro_end_valid      (ro_end_valid),
      .ro_end_slot       (ro_end_slot),
      .rf_pick_valid     (rf_pick_valid),
      .rf_pick_slots     (rf_pick_slots),
      .rf_done_valid     (rf_done_valid),
      .rf_done_ready     (),
      .rf_done_slots     (rf_done_slots),
      .rf_done_ctx       ({`RRM_CTX_W{1'b0}}),
      .rf_done_gen       ({`RRM_GEN_W{1'b0}}),
      .slot_collect      (slot_collect),
      .slot_last         (),
      .slot_ready        (slot_ready),
      .slot_read_owner   (),
      .slot_refine_wait  (slot_refine_wait),
      .slot_refining     (slot_refining),
      .slot_pass         (),
      .slot_gen          (slot_gen),
      .slot_ctx          (slot_ctx),
      .slot_jgen         (slot_jgen),
      .slot_cw           (),
      .slot_step         (),
      .slot_deadline     (),
      .slot_buf          (),
      .slot_pt           (),
      .slot_bank         (),
      .slot_group        (),
      .sfev_valid        (),
      .sfev_ready        (sfev_ready),
      .sfev_ctx          (),
      .sfev_gen          (),
      .sfev_kind         (),
      .sfev_slots        (),
      .sfev_slot_gens    (),
      .sfev_failed       (),
      .sfev_deadline     (),
      .sfev_senses       (),
      .cnt_refine_timeout()
  );

  always @* begin
    assume (pkt_end_slot < SLOTS && ro_start_slot < SLOTS && ro_end_slot < SLOTS);
  end

  // TRACKED SLOT
  reg [`RRM_SLOT_W-1:0] track_reg;

  always @(posedge clk) begin
    track_reg <= started_reg ? track_reg : track_pick;
  end

  always @* begin
    assume (track_reg < SLOTS);
  end

  wire [        SLOTS-1:0] owned = slot_collect | slot_ready | slot_refine_wait | slot_refining;
  wire [RRM_SLOTGEN_W-1:0] track_gen = slot_gen[track_reg*RRM_SLOTGEN_W+:RRM_SLOTGEN_W];
  wire [    RRM_CTX_W-1:0] track_ctx = slot_ctx[track_reg*RRM_CTX_W+:RRM_CTX_W];
  wire [    RRM_GEN_W-1:0] track_jgen = slot_jgen[track_reg*RRM_GEN_W+:RRM_GEN_W];

  // Owner seen last in the slot's present generation.
  reg                      seen_reg;
  reg  [RRM_SLOTGEN_W-1:0] seen_gen_reg;
  reg  [    RRM_CTX_W-1:0] seen_ctx_reg;
  reg  [    RRM_GEN_W-1:0] seen_jgen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reg <= 1'b0;
    end else if (owned[track_reg]) begin
      seen_reg      <= 1'b1;
      seen_gen_reg  <= track_gen;
      seen_ctx_reg  <= track_ctx;
      seen_jgen_reg <= track_jgen;
    end else if (track_gen != seen_gen_reg) begin
      seen_reg <= 1'b0;
    end
  end

  // Grant of the cycle before.
  reg                    took_reg;
  reg [   RRM_CTX_W-1:0] took_ctx_reg;
  reg [   RRM_GEN_W-1:0] took_gen_reg;
  reg [RRM_CW_COUNT-1:0] took_mask_reg;
  reg [       SLOTS-1:0] collect_last_reg;
  reg [       SLOTS-1:0] owned_last_reg;
  reg                    after_reset_reg;

  always @(posedge clk) begin
    took_reg         <= live && offer_take;
    took_ctx_reg     <= offer_ctx;
    took_gen_reg     <= offer_gen;
    took_mask_reg    <= offer_mask;
    collect_last_reg <= slot_collect;
    owned_last_reg   <= owned;
    after_reset_reg  <= live;
  end

  wire    [SLOTS-1:0] fresh = slot_collect & ~collect_last_reg;
  reg     [      2:0] fresh_count;
  reg     [      2:0] mask_count;
  reg                 fresh_owner_ok;
  integer             index;

  always @* begin
    fresh_count = 3'd0;
    fresh_owner_ok = 1'b1;
    for (index = 0; index < SLOTS; index = index + 1) begin
      if (fresh[index]) begin
        fresh_count = fresh_count + 3'd1;
        if (slot_ctx[index*RRM_CTX_W+:RRM_CTX_W] != took_ctx_reg ||
            slot_jgen[index*RRM_GEN_W+:RRM_GEN_W] != took_gen_reg) begin
          fresh_owner_ok = 1'b0;
        end
      end
    end
    mask_count = {2'b00, took_mask_reg[0]} + {2'b00, took_mask_reg[1]} +
                 {2'b00, took_mask_reg[2]} + {2'b00, took_mask_reg[3]};
  end

  // PROPERTIES
  always @* begin
    if (live && after_reset_reg) begin
      a_one_owner_per_gen :
      assert (!(owned[track_reg] && seen_reg && track_gen == seen_gen_reg) ||
                                    (track_ctx == seen_ctx_reg && track_jgen == seen_jgen_reg));
      a_grant_all : assert (!took_reg || (fresh_count == mask_count && fresh_owner_ok));
      a_grant_none : assert (took_reg || fresh == {SLOTS{1'b0}});
      a_grant_free_slots : assert (!took_reg || (fresh & owned_last_reg) == {SLOTS{1'b0}});
    end
  end

endmodule
