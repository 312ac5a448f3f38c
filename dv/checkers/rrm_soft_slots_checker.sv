// Slot ownership and grant checks for the soft slot table.
`include "rrm_widths.vh"

module rrm_soft_slots_checker #(
    parameter integer SLOTS = 8
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            offer_take,
    input wire [          `RRM_CTX_W-1:0] offer_ctx,
    input wire [          `RRM_GEN_W-1:0] offer_gen,
    input wire [       `RRM_CW_COUNT-1:0] offer_mask,
    input wire [               SLOTS-1:0] slot_collect,
    input wire [               SLOTS-1:0] slot_ready,
    input wire [               SLOTS-1:0] slot_refine_wait,
    input wire [               SLOTS-1:0] slot_refining,
    input wire [SLOTS*`RRM_SLOTGEN_W-1:0] slot_gen,
    input wire [    SLOTS*`RRM_CTX_W-1:0] slot_ctx,
    input wire [    SLOTS*`RRM_GEN_W-1:0] slot_jgen
);

  `include "rrm_defs.vh"

  wire [SLOTS-1:0] owned = slot_collect | slot_ready | slot_refine_wait | slot_refining;

  // ONE OWNER PER GENERATION
  // The owner seen last in a slot's present generation is the only one it may show.
  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire [RRM_SLOTGEN_W-1:0] gen = slot_gen[slot*RRM_SLOTGEN_W+:RRM_SLOTGEN_W];
      wire [    RRM_CTX_W-1:0] ctx = slot_ctx[slot*RRM_CTX_W+:RRM_CTX_W];
      wire [    RRM_GEN_W-1:0] jgen = slot_jgen[slot*RRM_GEN_W+:RRM_GEN_W];
      reg                      seen_reg;
      reg  [RRM_SLOTGEN_W-1:0] seen_gen_reg;
      reg  [    RRM_CTX_W-1:0] seen_ctx_reg;
      reg  [    RRM_GEN_W-1:0] seen_jgen_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          seen_reg <= 1'b0;
        end else if (owned[slot]) begin
          seen_reg      <= 1'b1;
          seen_gen_reg  <= gen;
          seen_ctx_reg  <= ctx;
          seen_jgen_reg <= jgen;
        end else if (gen != seen_gen_reg) begin
          seen_reg <= 1'b0;
        end
      end

      a_one_owner_per_gen :
      assert property (@(posedge clk) disable iff (!rst_n)
          owned[slot] && seen_reg && (gen == seen_gen_reg) |->
          (ctx == seen_ctx_reg) && (jgen == seen_jgen_reg));
    end
  endgenerate

  // GRANTS
  // A grant takes one free slot for every codeword of the mask, or none at all.
  reg                    took_reg;
  reg [   RRM_CTX_W-1:0] took_ctx_reg;
  reg [   RRM_GEN_W-1:0] took_gen_reg;
  reg [RRM_CW_COUNT-1:0] took_mask_reg;
  reg [       SLOTS-1:0] collect_last_reg;
  reg [       SLOTS-1:0] owned_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      took_reg         <= 1'b0;
      collect_last_reg <= {SLOTS{1'b0}};
      owned_last_reg   <= {SLOTS{1'b0}};
    end else begin
      took_reg         <= offer_take;
      collect_last_reg <= slot_collect;
      owned_last_reg   <= owned;
    end
    took_ctx_reg  <= offer_ctx;
    took_gen_reg  <= offer_gen;
    took_mask_reg <= offer_mask;
  end

  wire    [SLOTS-1:0] fresh = slot_collect & ~collect_last_reg;
  reg     [      3:0] fresh_count;
  reg                 fresh_owner_ok;
  integer             index;

  always @* begin
    fresh_count = 4'd0;
    fresh_owner_ok = 1'b1;
    for (index = 0; index < SLOTS; index = index + 1) begin
      if (fresh[index]) begin
        fresh_count = fresh_count + 4'd1;
        if ((slot_ctx[index*RRM_CTX_W+:RRM_CTX_W] != took_ctx_reg) ||
            (slot_jgen[index*RRM_GEN_W+:RRM_GEN_W] != took_gen_reg)) begin
          fresh_owner_ok = 1'b0;
        end
      end
    end
  end

  a_grant_all :
  assert property (@(posedge clk) disable iff (!rst_n) took_reg |-> (fresh_count == $countones(
      took_mask_reg
  )) && fresh_owner_ok);

  a_grant_none :
  assert property (@(posedge clk) disable iff (!rst_n) !took_reg |-> fresh == {SLOTS{1'b0}});

  a_grant_free_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      took_reg |-> (fresh & owned_last_reg) == {SLOTS{1'b0}});

endmodule

bind rrm_soft_slots rrm_soft_slots_checker #(
    .SLOTS(SLOTS)
) u_rrm_soft_slots_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .offer_take      (offer_take),
    .offer_ctx       (offer_ctx),
    .offer_gen       (offer_gen),
    .offer_mask      (offer_mask),
    .slot_collect    (slot_collect),
    .slot_ready      (slot_ready),
    .slot_refine_wait(slot_refine_wait),
    .slot_refining   (slot_refining),
    .slot_gen        (slot_gen),
    .slot_ctx        (slot_ctx),
    .slot_jgen       (slot_jgen)
);
