// Formal harness for rrm_soft_combine: bins are written only for the slot's present generation.
`include "rrm_widths.vh"

module combine_formal #(
    parameter integer SLOTS   = 8,
    parameter integer CW_BITS = 512
) (
    input wire                         clk,
    input wire                         reset_pulse,
    input wire                         s_sense_tvalid,
    input wire [`RRM_SENSE_DATA_W-1:0] s_sense_tdata,
    input wire [  `RRM_SNS_USER_W-1:0] s_sense_tuser,
    input wire                         s_sense_tlast,
    input wire [            SLOTS-1:0] slot_collect,
    input wire [            SLOTS-1:0] slot_last,
    input wire [            SLOTS-1:0] slot_step,
    input wire [ SLOTS*`RRM_CTX_W-1:0] slot_ctx
);

  `include "rrm_defs.vh"

  localparam integer LINES = CW_BITS / RRM_SENSE_DATA_W;
  localparam integer LINE_ADDR_W = (LINES > 1) ? $clog2(LINES) : 1;
  localparam integer LINE_W = RRM_SENSE_DATA_W * RRM_SENSE_W;

  // RESET AT START, THEN AT WILL
  reg  started_reg = 1'b0;
  wire rst_n = started_reg && !reset_pulse;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire live = rst_n && started_reg;

  // SLOT GENERATIONS
  // A generation steps by one when its slot is freed, at any cycle.
  reg [RRM_SLOTGEN_W-1:0] gen_reg[0:SLOTS-1];
  wire [SLOTS*RRM_SLOTGEN_W-1:0] slot_gen;
  integer index;

  always @(posedge clk) begin
    for (index = 0; index < SLOTS; index = index + 1) begin
      if (!rst_n) begin
        gen_reg[index] <= {RRM_SLOTGEN_W{1'b0}};
      end else if (slot_step[index]) begin
        gen_reg[index] <= gen_reg[index] + 1'b1;
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_gen
      assign slot_gen[g*RRM_SLOTGEN_W+:RRM_SLOTGEN_W] = gen_reg[g];
    end
  endgenerate

  wire [      SLOTS-1:0] wr_en;
  wire [LINE_ADDR_W-1:0] wr_addr;
  wire                   s_sense_tready;

  rrm_soft_combine #(
      .CW_BITS(CW_BITS),
      .SLOTS  (SLOTS)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_sense_tvalid   (s_sense_tvalid),
      .s_sense_tready   (s_sense_tready),
      .s_sense_tdata    (s_sense_tdata),
      .s_sense_tuser    (s_sense_tuser),
      .s_sense_tlast    (s_sense_tlast),
      .slot_collect     (slot_collect),
      .slot_last        (slot_last),
      .slot_gen         (slot_gen),
      .slot_ctx         (slot_ctx),
      .rd_valid         (),
      .rd_slot          (),
      .rd_addr          (),
      .rd_data          ({(SLOTS * LINE_W) {1'b0}}),
      .wr_en            (wr_en),
      .wr_addr          (wr_addr),
      .wr_data          (),
      .pkt_end_valid    (),
      .pkt_end_slot     (),
      .pkt_end_gen      (),
      .pkt_end_bad      (),
      .pkt_end_step     (),
      .cnt_stale_sense  (),
      .cnt_bad_sense    (),
      .sense_error_valid(),
      .sense_error_ctx  ()
  );

  // PACKET MODEL
  // The first beat after reset or after a TLAST carries the header.
  reg in_packet_reg;
  reg [RRM_SLOT_W-1:0] pkt_slot_reg;
  reg [RRM_SLOTGEN_W-1:0] pkt_gen_reg;
  wire beat = s_sense_tvalid && s_sense_tready;
  wire [   RRM_SLOT_W-1:0] beat_slot = in_packet_reg ? pkt_slot_reg :
      s_sense_tuser[RRM_SNS_SLOT_LSB+:RRM_SLOT_W];
  wire [RRM_SLOTGEN_W-1:0] beat_gen = in_packet_reg ? pkt_gen_reg :
      s_sense_tuser[RRM_SNS_SLOTGEN_LSB+:RRM_SLOTGEN_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      in_packet_reg <= 1'b0;
    end else if (beat) begin
      in_packet_reg <= !s_sense_tlast;
      pkt_slot_reg  <= beat_slot;
      pkt_gen_reg   <= beat_gen;
    end
  end

  always @* begin
    assume (s_sense_tuser[RRM_SNS_SLOT_LSB+:RRM_SLOT_W] < SLOTS);
  end

  // Beats of the last two cycles.
  reg [              1:0] recent_valid_reg;
  reg [   RRM_SLOT_W-1:0] recent_slot_reg  [0:1];
  reg [RRM_SLOTGEN_W-1:0] recent_gen_reg   [0:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      recent_valid_reg <= 2'b00;
    end else begin
      recent_valid_reg   <= {recent_valid_reg[0], beat};
      recent_slot_reg[0] <= beat_slot;
      recent_gen_reg[0]  <= beat_gen;
      recent_slot_reg[1] <= recent_slot_reg[0];
      recent_gen_reg[1]  <= recent_gen_reg[0];
    end
  end

  // PROPERTIES
  // A bin write names one slot, comes from a recent beat for that slot, and that beat's
  // generation is the slot's generation when the write lands.
  reg write_owned;
  always @* begin
    write_owned = 1'b1;
    for (index = 0; index < SLOTS; index = index + 1) begin
      if (wr_en[index] && !((recent_valid_reg[0] && recent_slot_reg[0] == index &&
                             recent_gen_reg[0] == gen_reg[index]) ||
                            (recent_valid_reg[1] && recent_slot_reg[1] == index &&
                             recent_gen_reg[1] == gen_reg[index]))) begin
        write_owned = 1'b0;
      end
    end
  end

  always @* begin
    if (live) begin
      a_write_one_slot : assert ((wr_en & (wr_en - 1'b1)) == {SLOTS{1'b0}});
      a_write_present_gen : assert (write_owned);
    end
  end

endmodule
