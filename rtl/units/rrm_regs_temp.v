// TEMP_CFG and the per-die temperatures of DIE_TEMP, with the delayed write of the die array.
`include "rrm_widths.vh"

module rrm_regs_temp #(
    parameter integer DIE_COUNT = 128
) (
    input wire clk,
    input wire rst_n,

    // REGISTER ACCESS
    input  wire                       write,
    input  wire [`RRM_APB_ADDR_W-1:0] address,
    input  wire [`RRM_APB_DATA_W-1:0] write_data,
    output reg  [`RRM_APB_DATA_W-1:0] read_data,

    // CONFIGURATION
    output wire                             cfg_temp_enable,
    output wire [          `RRM_TEMP_W-1:0] cfg_temp_ref,
    output wire [`RRM_TEMP_W*DIE_COUNT-1:0] cfg_die_temp
);

  `include "rrm_defs.vh"

  localparam integer DATA_W = `RRM_APB_DATA_W;
  localparam integer TEMP_W = `RRM_TEMP_W;
  localparam integer WORD_LSB = 2;
  localparam integer DIES_PER_WORD = DATA_W / TEMP_W;
  localparam integer WORDS = RRM_DIE_TEMP_WORDS;
  localparam integer WORD_W = $clog2(WORDS);
  localparam integer SLOTS = WORDS * DIES_PER_WORD;
  localparam integer STAGES = 3;
  localparam TEMP_ENABLE_RESET = RRM_TEMP_CFG_RESET[RRM_TEMP_ENABLE_BIT];
  localparam [TEMP_W-1:0] TEMP_REF_RESET = RRM_TEMP_CFG_RESET[RRM_TEMP_REF_LSB+:TEMP_W];

  reg                        temp_enable_reg;
  reg     [      TEMP_W-1:0] temp_ref_reg;
  reg     [      TEMP_W-1:0] die_temp_reg      [0:DIE_COUNT-1];

  // PENDING WRITES, STAGE 0 NEWEST
  reg     [      STAGES-1:0] pending_valid_reg;
  reg     [      WORD_W-1:0] pending_word_reg  [   0:STAGES-1];
  reg     [      DATA_W-1:0] pending_data_reg  [   0:STAGES-1];

  wire                       aligned;
  wire                       temp_cfg_hit;
  wire                       die_temp_hit;
  wire    [      WORD_W-1:0] word;
  wire    [       SLOTS-1:0] present;
  wire    [      DATA_W-1:0] present_mask;
  wire    [WORDS*DATA_W-1:0] stored_words;
  wire                       array_write;
  wire    [      WORD_W-1:0] array_word;
  wire    [      DATA_W-1:0] array_data;
  reg     [      DATA_W-1:0] newest_word;
  reg     [      DATA_W-1:0] read_word_reg;
  integer                    stage;
  integer                    shift;

  assign aligned = (address[WORD_LSB-1:0] == {WORD_LSB{1'b0}});
  assign temp_cfg_hit = (address == RRM_REG_TEMP_CFG);
  assign die_temp_hit = aligned && (address >= RRM_REG_DIE_TEMP) &&
                        (address <= RRM_REG_DIE_TEMP_END);
  assign word = address[WORD_LSB+:WORD_W];

  // DIE SLOTS
  // The window has a byte slot for 128 dies. Slots at or above DIE_COUNT read
  // as zero and drop their byte of a write.
  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      if (slot < DIE_COUNT) begin : g_die
        assign present[slot] = 1'b1;
        assign stored_words[slot*TEMP_W+:TEMP_W] = die_temp_reg[slot];
      end else begin : g_absent
        assign present[slot] = 1'b0;
        assign stored_words[slot*TEMP_W+:TEMP_W] = {TEMP_W{1'b0}};
      end
    end
  endgenerate

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < DIES_PER_WORD; byte_index = byte_index + 1) begin : g_mask
      assign present_mask[byte_index*TEMP_W+:TEMP_W] =
          {TEMP_W{present[word*DIES_PER_WORD+byte_index]}};
    end
  endgenerate

  // TEMP_CFG
  always @(posedge clk) begin
    if (!rst_n) begin
      temp_enable_reg <= TEMP_ENABLE_RESET;
      temp_ref_reg    <= TEMP_REF_RESET;
    end else if (write && temp_cfg_hit) begin
      temp_enable_reg <= write_data[RRM_TEMP_ENABLE_BIT];
      temp_ref_reg    <= write_data[RRM_TEMP_REF_LSB+:TEMP_W];
    end
  end

  // WRITE DELAY
  // A DIE_TEMP write passes three stages before it reaches the array, so
  // cfg_die_temp changes in the fourth cycle after the access and intake can
  // select a die straight from it under the register-state rule.
  always @(posedge clk) begin
    if (!rst_n) begin
      pending_valid_reg <= {STAGES{1'b0}};
    end else begin
      pending_valid_reg <= {pending_valid_reg[STAGES-2:0], write && die_temp_hit};
    end
  end

  always @(posedge clk) begin
    if (write && die_temp_hit) begin
      pending_word_reg[0] <= word;
      pending_data_reg[0] <= write_data & present_mask;
    end
    for (shift = 1; shift < STAGES; shift = shift + 1) begin
      if (pending_valid_reg[shift-1]) begin
        pending_word_reg[shift] <= pending_word_reg[shift-1];
        pending_data_reg[shift] <= pending_data_reg[shift-1];
      end
    end
  end

  // DIE ARRAY
  assign array_write = pending_valid_reg[STAGES-1];
  assign array_word  = pending_word_reg[STAGES-1];
  assign array_data  = pending_data_reg[STAGES-1];

  genvar die;
  generate
    for (die = 0; die < DIE_COUNT; die = die + 1) begin : g_die_temp
      localparam integer DIE_WORD = die / DIES_PER_WORD;
      localparam integer DIE_LSB = (die % DIES_PER_WORD) * TEMP_W;

      always @(posedge clk) begin
        if (!rst_n) begin
          die_temp_reg[die] <= RRM_DIE_TEMP_RESET;
        end else if (array_write && (array_word == DIE_WORD[WORD_W-1:0])) begin
          die_temp_reg[die] <= array_data[DIE_LSB+:TEMP_W];
        end
      end

      assign cfg_die_temp[die*TEMP_W+:TEMP_W] = die_temp_reg[die];
    end
  endgenerate

  // READBACK
  // The word is read one cycle ahead, from the address of the setup phase,
  // so the APB read path starts at a register. The newest pending write to
  // the word wins over older ones and over the array.
  always @(*) begin
    newest_word = stored_words[word*DATA_W+:DATA_W];
    for (stage = STAGES - 1; stage >= 0; stage = stage - 1) begin
      if (pending_valid_reg[stage] && (pending_word_reg[stage] == word)) begin
        newest_word = pending_data_reg[stage];
      end
    end
  end

  // An access held through reset reads the reset value.
  always @(posedge clk) begin
    if (!rst_n) begin
      read_word_reg <= {DIES_PER_WORD{RRM_DIE_TEMP_RESET}} & present_mask;
    end else begin
      read_word_reg <= newest_word;
    end
  end

  always @(*) begin
    read_data = {DATA_W{1'b0}};
    if (temp_cfg_hit) begin
      read_data[RRM_TEMP_ENABLE_BIT] = temp_enable_reg;
      read_data[RRM_TEMP_REF_LSB+:TEMP_W] = temp_ref_reg;
    end else if (die_temp_hit) begin
      read_data = read_word_reg;
    end
  end

  assign cfg_temp_enable = temp_enable_reg;
  assign cfg_temp_ref = temp_ref_reg;

endmodule
