// Soft refinement: reads decoded codewords back, counts cells and ones per bin, and blends a log-ratio estimate into the LLR table.
`include "rrm_widths.vh"

module rrm_soft_refine #(
    parameter integer CW_BITS = 36864,
    parameter integer SLOTS = 1 << `RRM_SLOT_W,
    parameter integer LINES = CW_BITS / `RRM_SENSE_DATA_W,
    parameter integer LINE_ADDR_W = (LINES > 1) ? $clog2(LINES) : 1,
    parameter integer LINE_W = `RRM_SENSE_DATA_W * `RRM_SENSE_W,
    parameter integer LLR_W = 4,
    parameter integer TABLE_W = 2 * (1 << `RRM_PT_W) * (1 << `RRM_SENSE_W) * LLR_W
) (
    input wire clk,
    input wire rst_n,

    // SLOTS WAITING FOR REFINEMENT AND THEIR FIELDS
    input wire [           SLOTS-1:0] slot_refine_wait,
    input wire [           SLOTS-1:0] slot_refining,
    input wire [           SLOTS-1:0] slot_pass,
    input wire [     SLOTS*SLOTS-1:0] slot_group,
    input wire [SLOTS*`RRM_BUF_W-1:0] slot_buf,
    input wire [SLOTS*`RRM_CTX_W-1:0] slot_ctx,
    input wire [SLOTS*`RRM_GEN_W-1:0] slot_jgen,
    input wire [ SLOTS*`RRM_PT_W-1:0] slot_pt,
    input wire [           SLOTS-1:0] slot_bank,

    // JOB PICK AND END
    output wire                  rf_pick_valid,
    output wire [     SLOTS-1:0] rf_pick_slots,
    output wire                  rf_done_valid,
    input  wire                  rf_done_ready,
    output wire [     SLOTS-1:0] rf_done_slots,
    output wire [`RRM_CTX_W-1:0] rf_done_ctx,
    output wire [`RRM_GEN_W-1:0] rf_done_gen,

    // BANK READ REQUEST AND DATA
    output wire                    rd_valid,
    output wire [ `RRM_SLOT_W-1:0] rd_slot,
    output wire [ LINE_ADDR_W-1:0] rd_addr,
    input  wire [SLOTS*LINE_W-1:0] rd_data,

    // AXI CLIENT, READ ONLY
    output wire                       axc0_arvalid,
    input  wire                       axc0_arready,
    output wire [`RRM_AXI_ADDR_W-1:0] axc0_araddr,
    output wire [ `RRM_AXI_LEN_W-1:0] axc0_arlen,
    input  wire                       axc0_rvalid,
    output wire                       axc0_rready,
    input  wire [`RRM_AXI_DATA_W-1:0] axc0_rdata,
    input  wire [`RRM_AXI_RESP_W-1:0] axc0_rresp,
    input  wire                       axc0_rlast,

    // TABLE BLEND
    input  wire [     TABLE_W-1:0] llr_table,
    output wire                    blend_valid,
    output wire                    blend_bank,
    output wire [   `RRM_PT_W-1:0] blend_pt,
    output wire [`RRM_SENSE_W-1:0] blend_bin,
    output wire [       LLR_W-1:0] blend_llr,

    // EVENTS
    output wire                    cnt_axi_error
);

  `include "rrm_defs.vh"

  localparam integer BINS = 1 << RRM_SENSE_W;
  localparam integer ACC_W = $clog2(RRM_CW_COUNT * CW_BITS + 2);
  localparam integer EXP_W = $clog2(ACC_W);
  localparam integer FRAC_W = 6;
  localparam integer LOG_FRAC_W = 8;
  localparam integer LOG_W = EXP_W + LOG_FRAC_W + 1;
  localparam integer COUNT_W = 16;
  localparam integer OUT_W = $clog2(RRM_CW_COUNT * LINES + 1);
  localparam integer BEAT_BYTES_W = 5;
  localparam integer PAGE_BEATS_W = 7;
  localparam integer LAST_INDEX = LINES - 1;
  localparam integer TOP_INDEX = ACC_W - 1;
  localparam [EXP_W-1:0] TOP_BIT = TOP_INDEX[EXP_W-1:0];
  localparam [COUNT_W-1:0] LINES_COUNT = LINES[COUNT_W-1:0];
  localparam [COUNT_W-1:0] PAGE_BEATS = 1 << PAGE_BEATS_W;
  localparam signed [LOG_W:0] HALF_UNIT = 1 << (LOG_FRAC_W - 1);
  localparam [LINE_ADDR_W-1:0] LINE_LAST = LAST_INDEX[LINE_ADDR_W-1:0];
  localparam signed [LOG_W-LOG_FRAC_W:0] LLR_MIN = -8;
  localparam signed [LOG_W-LOG_FRAC_W:0] LLR_MAX = 7;

  localparam [1:0] ENGINE_IDLE = 2'd0;
  localparam [1:0] ENGINE_RUN = 2'd1;
  localparam [1:0] ENGINE_ESTIMATE = 2'd2;
  localparam [1:0] ENGINE_DONE = 2'd3;

  integer i;

  // FIXED-POINT BASE-2 LOGARITHM TABLE
  // Entry f is round(256 * log2(1 + f / 64)).
  function [LOG_FRAC_W-1:0] log_fraction;
    input [FRAC_W-1:0] fraction;
    begin
      case (fraction)
        6'd0: log_fraction = 8'd0;
        6'd1: log_fraction = 8'd6;
        6'd2: log_fraction = 8'd11;
        6'd3: log_fraction = 8'd17;
        6'd4: log_fraction = 8'd22;
        6'd5: log_fraction = 8'd28;
        6'd6: log_fraction = 8'd33;
        6'd7: log_fraction = 8'd38;
        6'd8: log_fraction = 8'd44;
        6'd9: log_fraction = 8'd49;
        6'd10: log_fraction = 8'd54;
        6'd11: log_fraction = 8'd59;
        6'd12: log_fraction = 8'd63;
        6'd13: log_fraction = 8'd68;
        6'd14: log_fraction = 8'd73;
        6'd15: log_fraction = 8'd78;
        6'd16: log_fraction = 8'd82;
        6'd17: log_fraction = 8'd87;
        6'd18: log_fraction = 8'd92;
        6'd19: log_fraction = 8'd96;
        6'd20: log_fraction = 8'd100;
        6'd21: log_fraction = 8'd105;
        6'd22: log_fraction = 8'd109;
        6'd23: log_fraction = 8'd113;
        6'd24: log_fraction = 8'd118;
        6'd25: log_fraction = 8'd122;
        6'd26: log_fraction = 8'd126;
        6'd27: log_fraction = 8'd130;
        6'd28: log_fraction = 8'd134;
        6'd29: log_fraction = 8'd138;
        6'd30: log_fraction = 8'd142;
        6'd31: log_fraction = 8'd146;
        6'd32: log_fraction = 8'd150;
        6'd33: log_fraction = 8'd154;
        6'd34: log_fraction = 8'd157;
        6'd35: log_fraction = 8'd161;
        6'd36: log_fraction = 8'd165;
        6'd37: log_fraction = 8'd169;
        6'd38: log_fraction = 8'd172;
        6'd39: log_fraction = 8'd176;
        6'd40: log_fraction = 8'd179;
        6'd41: log_fraction = 8'd183;
        6'd42: log_fraction = 8'd186;
        6'd43: log_fraction = 8'd190;
        6'd44: log_fraction = 8'd193;
        6'd45: log_fraction = 8'd197;
        6'd46: log_fraction = 8'd200;
        6'd47: log_fraction = 8'd203;
        6'd48: log_fraction = 8'd207;
        6'd49: log_fraction = 8'd210;
        6'd50: log_fraction = 8'd213;
        6'd51: log_fraction = 8'd216;
        6'd52: log_fraction = 8'd220;
        6'd53: log_fraction = 8'd223;
        6'd54: log_fraction = 8'd226;
        6'd55: log_fraction = 8'd229;
        6'd56: log_fraction = 8'd232;
        6'd57: log_fraction = 8'd235;
        6'd58: log_fraction = 8'd238;
        6'd59: log_fraction = 8'd241;
        6'd60: log_fraction = 8'd244;
        6'd61: log_fraction = 8'd247;
        6'd62: log_fraction = 8'd250;
        default: log_fraction = 8'd253;
      endcase
    end
  endfunction

  function [EXP_W-1:0] leading_one;
    input [ACC_W-1:0] value;
    integer n;
    begin
      leading_one = {EXP_W{1'b0}};
      for (n = 0; n < ACC_W; n = n + 1) begin
        if (value[n]) begin
          leading_one = n[EXP_W-1:0];
        end
      end
    end
  endfunction

  function [COUNT_W-1:0] first_burst;
    input [PAGE_BEATS_W-1:0] page_beat;
    reg [COUNT_W-1:0] to_page;
    begin
      to_page = PAGE_BEATS - {{(COUNT_W - PAGE_BEATS_W) {1'b0}}, page_beat};
      first_burst = (LINES_COUNT < to_page) ? LINES_COUNT : to_page;
    end
  endfunction

  // JOB ORDER
  reg         [         SLOTS-1:0] wait_seen_reg;
  reg         [         SLOTS-1:0] older_reg         [0:SLOTS-1];
  wire        [         SLOTS-1:0] entering;
  reg         [         SLOTS-1:0] first_wait;

  // JOB
  reg         [               1:0] state_reg;
  reg         [         SLOTS-1:0] job_slots_reg;
  reg         [         SLOTS-1:0] ar_todo_reg;
  reg         [         SLOTS-1:0] r_todo_reg;
  reg         [     RRM_CTX_W-1:0] ctx_reg;
  reg         [     RRM_GEN_W-1:0] gen_reg;
  reg         [      RRM_PT_W-1:0] pt_reg;
  reg                              bank_reg;
  reg                              stop_reg;
  reg                              abort_reg;
  reg                              error_reg;
  reg                              blend_started_reg;
  wire                             released;
  reg         [    RRM_SLOT_W-1:0] pick_slot;
  reg                              pick_any;
  wire        [         SLOTS-1:0] pick_slots;
  wire        [         SLOTS-1:0] pick_pass;
  wire                             pick_take;
  wire                             abort_now;
  wire                             drained;

  // ADDRESS CHANNEL
  reg                              ar_valid_reg;
  reg         [RRM_AXI_ADDR_W-1:0] ar_addr_reg;
  reg         [       COUNT_W-1:0] ar_left_reg;
  reg         [       COUNT_W-1:0] burst_reg;
  reg         [    RRM_SLOT_W-1:0] ar_next;
  wire        [       COUNT_W-1:0] left_after;
  wire                             ar_fire;
  wire                             ar_last;
  wire                             ar_load;
  reg         [         OUT_W-1:0] outstanding_reg;

  // DATA CHANNEL
  reg                              r_active_reg;
  reg         [    RRM_SLOT_W-1:0] r_slot_reg;
  reg         [   LINE_ADDR_W-1:0] r_line_reg;
  reg         [    RRM_SLOT_W-1:0] r_next;
  wire                             r_fire;
  wire                             r_take;
  wire                             r_error;
  reg                              r_burst_failed_reg;
  reg                              axi_error_reg;

  // BEAT PIPELINE
  reg                              load_reg;
  reg         [    RRM_SLOT_W-1:0] load_slot_reg;
  reg         [RRM_AXI_DATA_W-1:0] data_reg;
  reg                              beat_valid_reg;
  reg         [        LINE_W-1:0] bins_reg;
  reg         [RRM_AXI_DATA_W-1:0] ones_reg;
  wire                             count_busy;
  wire                             count_clear;
  wire        [    BINS*ACC_W-1:0] cells_total;
  wire        [    BINS*ACC_W-1:0] ones_total;
  wire        [         ACC_W-1:0] est_cells;
  wire        [         ACC_W-1:0] est_ones;

  // ESTIMATE PIPELINE
  reg         [     RRM_SENSE_W:0] est_next_reg;
  reg                              e1_valid_reg;
  reg         [   RRM_SENSE_W-1:0] e1_bin_reg;
  reg                              e1_nonzero_reg;
  reg         [         ACC_W-1:0] e1_zeros_reg;
  reg         [         ACC_W-1:0] e1_ones_reg;
  reg                              e2_valid_reg;
  reg         [   RRM_SENSE_W-1:0] e2_bin_reg;
  reg                              e2_nonzero_reg;
  reg         [         ACC_W-1:0] e2_zeros_reg;
  reg         [         ACC_W-1:0] e2_ones_reg;
  reg         [         EXP_W-1:0] e2_zeros_exp_reg;
  reg         [         EXP_W-1:0] e2_ones_exp_reg;
  reg                              e3_valid_reg;
  reg         [   RRM_SENSE_W-1:0] e3_bin_reg;
  reg                              e3_nonzero_reg;
  reg         [         EXP_W-1:0] e3_zeros_exp_reg;
  reg         [         EXP_W-1:0] e3_ones_exp_reg;
  reg         [        FRAC_W-1:0] e3_zeros_frac_reg;
  reg         [        FRAC_W-1:0] e3_ones_frac_reg;
  reg                              e4_valid_reg;
  reg         [   RRM_SENSE_W-1:0] e4_bin_reg;
  reg                              e4_nonzero_reg;
  reg         [         LOG_W-1:0] e4_zeros_log_reg;
  reg         [         LOG_W-1:0] e4_ones_log_reg;
  wire        [         ACC_W-1:0] zeros_shifted;
  wire        [         ACC_W-1:0] ones_shifted;
  wire signed [           LOG_W:0] log_ratio;
  wire signed [           LOG_W:0] ratio_rounded;
  wire signed [LOG_W-LOG_FRAC_W:0] estimate_wide;
  wire signed [LOG_W-LOG_FRAC_W:0] estimate_clamped;
  wire signed [         LLR_W-1:0] estimate;
  wire signed [         LLR_W-1:0] old_llr;
  wire signed [           LLR_W:0] blend_sum;

  // JOB ORDER
  // Each slot keeps the set of slots that were already waiting when it
  // entered, so the oldest job is the one with no older slot still waiting.
  // Slots of one job enter together and share that set. A slot is not picked
  // in the cycle it enters, because its set is written at the end of it.
  assign entering = slot_refine_wait & ~wait_seen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_seen_reg <= {SLOTS{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        older_reg[i] <= {SLOTS{1'b0}};
      end
    end else begin
      wait_seen_reg <= slot_refine_wait;
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (entering[i]) begin
          older_reg[i] <= slot_refine_wait & ~entering;
        end else begin
          older_reg[i] <= older_reg[i] & ~entering;
        end
      end
    end
  end

  always @* begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      first_wait[i] = slot_refine_wait[i] && wait_seen_reg[i] &&
          ((older_reg[i] & slot_refine_wait) == {SLOTS{1'b0}});
    end
  end

  // JOB PICK
  always @* begin
    pick_slot = {RRM_SLOT_W{1'b0}};
    pick_any  = 1'b0;
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      if (first_wait[i]) begin
        pick_slot = i[RRM_SLOT_W-1:0];
        pick_any  = 1'b1;
      end
    end
  end

  assign pick_slots = slot_group[SLOTS*pick_slot+:SLOTS] & slot_refine_wait;
  assign pick_pass = pick_slots & slot_pass;
  assign pick_take = (state_reg == ENGINE_IDLE) && pick_any;
  assign rf_pick_valid = pick_take;
  assign rf_pick_slots = pick_slots;

  // A release or timeout frees the job's slots under the engine, which then
  // stops issuing and drains the reads it has in flight.
  assign abort_now = (state_reg == ENGINE_RUN) && ((job_slots_reg & ~slot_refining) != {SLOTS{1'b0}});

  always @* begin
    ar_next = {RRM_SLOT_W{1'b0}};
    r_next  = {RRM_SLOT_W{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      if (ar_todo_reg[i]) begin
        ar_next = i[RRM_SLOT_W-1:0];
      end
      if (r_todo_reg[i]) begin
        r_next = i[RRM_SLOT_W-1:0];
      end
    end
  end

  // ADDRESS CHANNEL
  // Buffers are 32-byte aligned, so only the first burst of a codeword can
  // start inside a 4 KiB page. Every later burst starts on a page boundary and
  // takes up to a whole page, which sizes it without the address adder.
  assign ar_fire = axc0_arvalid && axc0_arready;
  assign ar_last = (ar_left_reg == burst_reg);
  assign left_after = ar_left_reg - burst_reg;
  assign ar_load = (state_reg == ENGINE_RUN) && (ar_todo_reg != {SLOTS{1'b0}}) && !stop_reg &&
      !abort_now && !r_error && (!ar_valid_reg || (ar_fire && ar_last));
  assign axc0_arvalid = ar_valid_reg;
  assign axc0_araddr = ar_addr_reg;
  assign axc0_arlen = burst_reg[`RRM_AXI_LEN_W-1:0] - 1'b1;

  always @(posedge clk) begin
    if (ar_load) begin
      ar_addr_reg <= slot_buf[RRM_BUF_W*ar_next+:RRM_AXI_ADDR_W];
      ar_left_reg <= LINES_COUNT;
      burst_reg   <= first_burst(slot_buf[RRM_BUF_W*ar_next+BEAT_BYTES_W+:PAGE_BEATS_W]);
    end else if (ar_fire) begin
      ar_addr_reg <= ar_addr_reg + {{(RRM_AXI_ADDR_W - COUNT_W - BEAT_BYTES_W) {1'b0}},
                                    burst_reg, {BEAT_BYTES_W{1'b0}}};
      ar_left_reg <= left_after;
      burst_reg <= (left_after < PAGE_BEATS) ? left_after : PAGE_BEATS;
    end
  end

  // DATA CHANNEL
  // Every beat goes straight into the counting pipeline, so the data channel
  // is ready whenever a burst is out and never waits on the count.
  assign axc0_rready = (state_reg == ENGINE_RUN) && (outstanding_reg != {OUT_W{1'b0}});
  assign r_fire = axc0_rvalid && axc0_rready;
  assign r_error = r_fire && (axc0_rresp != {`RRM_AXI_RESP_W{1'b0}});
  assign r_take = r_fire && !stop_reg && !abort_now && !r_error;

  assign rd_valid = r_take;
  assign rd_slot = r_slot_reg;
  assign rd_addr = r_line_reg;

  // A failing burst counts once, at its last beat, however many of its beats
  // carry an error.
  always @(posedge clk) begin
    if (!rst_n) begin
      r_burst_failed_reg <= 1'b0;
      axi_error_reg      <= 1'b0;
    end else begin
      if (r_fire) begin
        r_burst_failed_reg <= !axc0_rlast && (r_burst_failed_reg || r_error);
      end
      axi_error_reg <= r_fire && axc0_rlast && (r_burst_failed_reg || r_error);
    end
  end

  assign cnt_axi_error = axi_error_reg;

  assign drained = !ar_valid_reg && (outstanding_reg == {OUT_W{1'b0}}) && !load_reg &&
      !beat_valid_reg && !count_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= ENGINE_IDLE;
      job_slots_reg   <= {SLOTS{1'b0}};
      ar_todo_reg     <= {SLOTS{1'b0}};
      r_todo_reg      <= {SLOTS{1'b0}};
      ar_valid_reg    <= 1'b0;
      r_active_reg    <= 1'b0;
      outstanding_reg <= {OUT_W{1'b0}};
      stop_reg        <= 1'b0;
      abort_reg       <= 1'b0;
      error_reg       <= 1'b0;
      est_next_reg    <= {(RRM_SENSE_W + 1) {1'b0}};
    end else begin
      case (state_reg)
        ENGINE_IDLE: begin
          if (pick_any) begin
            job_slots_reg <= pick_slots;
            ar_todo_reg   <= pick_pass;
            r_todo_reg    <= pick_pass;
            stop_reg      <= 1'b0;
            abort_reg     <= 1'b0;
            error_reg     <= 1'b0;
            state_reg     <= (pick_pass == {SLOTS{1'b0}}) ? ENGINE_DONE : ENGINE_RUN;
          end
        end
        ENGINE_RUN: begin
          if (abort_now) begin
            stop_reg  <= 1'b1;
            abort_reg <= 1'b1;
          end
          if (r_error) begin
            stop_reg  <= 1'b1;
            error_reg <= 1'b1;
          end

          // bursts, codeword after codeword with no gap between them
          if (ar_load) begin
            ar_valid_reg <= 1'b1;
            ar_todo_reg[ar_next] <= 1'b0;
          end else if (ar_fire && (ar_last || stop_reg || abort_now || r_error)) begin
            ar_valid_reg <= 1'b0;
          end

          // beats, in the order of the bursts
          if (!r_active_reg && (r_todo_reg != {SLOTS{1'b0}})) begin
            r_active_reg <= 1'b1;
            r_slot_reg <= r_next;
            r_line_reg <= {LINE_ADDR_W{1'b0}};
            r_todo_reg[r_next] <= 1'b0;
          end else if (r_take) begin
            r_line_reg <= r_line_reg + 1'b1;
            if (r_line_reg == LINE_LAST) begin
              r_line_reg <= {LINE_ADDR_W{1'b0}};
              if (r_todo_reg != {SLOTS{1'b0}}) begin
                r_slot_reg <= r_next;
                r_todo_reg[r_next] <= 1'b0;
              end else begin
                r_active_reg <= 1'b0;
              end
            end
          end

          outstanding_reg <= outstanding_reg +
              (ar_fire ? burst_reg[OUT_W-1:0] : {OUT_W{1'b0}}) -
              {{(OUT_W - 1) {1'b0}}, r_fire};

          if (drained) begin
            if (stop_reg) begin
              r_todo_reg <= {SLOTS{1'b0}};
              ar_todo_reg <= {SLOTS{1'b0}};
              r_active_reg <= 1'b0;
              state_reg <= abort_reg ? ENGINE_IDLE : ENGINE_DONE;
            end else if ((ar_todo_reg == {SLOTS{1'b0}}) && (r_todo_reg == {SLOTS{1'b0}}) &&
                         !r_active_reg) begin
              est_next_reg <= {(RRM_SENSE_W + 1) {1'b0}};
              state_reg <= ENGINE_ESTIMATE;
            end
          end
        end
        ENGINE_ESTIMATE: begin
          if (!est_next_reg[RRM_SENSE_W]) begin
            est_next_reg <= est_next_reg + 1'b1;
          end
          if (e4_valid_reg && (e4_bin_reg == {RRM_SENSE_W{1'b1}})) begin
            state_reg <= ENGINE_DONE;
          end
        end
        default: begin
          if (rf_done_ready) begin
            state_reg <= ENGINE_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (pick_take) begin
      ctx_reg  <= slot_ctx[RRM_CTX_W*pick_slot+:RRM_CTX_W];
      gen_reg  <= slot_jgen[RRM_GEN_W*pick_slot+:RRM_GEN_W];
      pt_reg   <= slot_pt[RRM_PT_W*pick_slot+:RRM_PT_W];
      bank_reg <= slot_bank[pick_slot];
    end
  end

  // BEAT PIPELINE
  // The bin line of a beat comes out of its slot bank one cycle after the
  // beat, and both are registered before the count.
  always @(posedge clk) begin
    if (!rst_n) begin
      load_reg       <= 1'b0;
      beat_valid_reg <= 1'b0;
    end else begin
      load_reg       <= r_take;
      beat_valid_reg <= load_reg;
    end
  end

  always @(posedge clk) begin
    if (r_take) begin
      data_reg      <= axc0_rdata;
      load_slot_reg <= r_slot_reg;
    end
    if (load_reg) begin
      bins_reg <= rd_data[LINE_W*load_slot_reg+:LINE_W];
      ones_reg <= data_reg;
    end
  end

  // BIN COUNTS
  assign count_clear = pick_take;

  rrm_soft_count #(
      .ACC_W(ACC_W)
  ) u_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (count_clear),
      .beat_valid (beat_valid_reg),
      .beat_bins  (bins_reg),
      .beat_ones  (ones_reg),
      .busy       (count_busy),
      .cells_total(cells_total),
      .ones_total (ones_total)
  );

  // ESTIMATE
  // For each bin, L(n - k + 1) - L(k + 1), where L(x) = 256 e + T[f] for x
  // with its leading one at bit e and the six bits below it f.
  assign est_cells = cells_total[ACC_W*est_next_reg[RRM_SENSE_W-1:0]+:ACC_W];
  assign est_ones = ones_total[ACC_W*est_next_reg[RRM_SENSE_W-1:0]+:ACC_W];
  assign zeros_shifted = e2_zeros_reg << (TOP_BIT - e2_zeros_exp_reg);
  assign ones_shifted = e2_ones_reg << (TOP_BIT - e2_ones_exp_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      e1_valid_reg <= 1'b0;
      e2_valid_reg <= 1'b0;
      e3_valid_reg <= 1'b0;
      e4_valid_reg <= 1'b0;
    end else begin
      e1_valid_reg <= (state_reg == ENGINE_ESTIMATE) && !est_next_reg[RRM_SENSE_W];
      e2_valid_reg <= e1_valid_reg;
      e3_valid_reg <= e2_valid_reg;
      e4_valid_reg <= e3_valid_reg;
    end
  end

  always @(posedge clk) begin
    e1_bin_reg <= est_next_reg[RRM_SENSE_W-1:0];
    e1_nonzero_reg <= (est_cells != {ACC_W{1'b0}});
    e1_zeros_reg <= est_cells - est_ones + 1'b1;
    e1_ones_reg <= est_ones + 1'b1;

    e2_bin_reg <= e1_bin_reg;
    e2_nonzero_reg <= e1_nonzero_reg;
    e2_zeros_reg <= e1_zeros_reg;
    e2_ones_reg <= e1_ones_reg;
    e2_zeros_exp_reg <= leading_one(e1_zeros_reg);
    e2_ones_exp_reg <= leading_one(e1_ones_reg);

    e3_bin_reg <= e2_bin_reg;
    e3_nonzero_reg <= e2_nonzero_reg;
    e3_zeros_exp_reg <= e2_zeros_exp_reg;
    e3_ones_exp_reg <= e2_ones_exp_reg;
    e3_zeros_frac_reg <= zeros_shifted[ACC_W-2-:FRAC_W];
    e3_ones_frac_reg <= ones_shifted[ACC_W-2-:FRAC_W];

    e4_bin_reg <= e3_bin_reg;
    e4_nonzero_reg <= e3_nonzero_reg;
    e4_zeros_log_reg <= {1'b0, e3_zeros_exp_reg, log_fraction(e3_zeros_frac_reg)};
    e4_ones_log_reg <= {1'b0, e3_ones_exp_reg, log_fraction(e3_ones_frac_reg)};
  end

  // ROUND, SATURATE AND BLEND
  // The estimate rounds halves up. The table takes the mean of its old value
  // and the estimate, again rounding halves up.
  assign log_ratio = $signed({1'b0, e4_zeros_log_reg}) - $signed({1'b0, e4_ones_log_reg});
  assign ratio_rounded = log_ratio + HALF_UNIT;
  assign estimate_wide = ratio_rounded[LOG_W:LOG_FRAC_W];
  assign estimate_clamped = (estimate_wide < LLR_MIN) ? LLR_MIN :
      (estimate_wide > LLR_MAX) ? LLR_MAX : estimate_wide;
  assign estimate = estimate_clamped[LLR_W-1:0];
  assign old_llr = llr_table[LLR_W*{bank_reg, pt_reg, e4_bin_reg}+:LLR_W];
  assign blend_sum = $signed(
      {old_llr[LLR_W-1], old_llr}
  ) + $signed(
      {estimate[LLR_W-1], estimate}
  ) + $signed(
      {{LLR_W{1'b0}}, 1'b1}
  );

  // A release or timeout that lands before the first bin is written cancels the
  // whole write, and one that lands later lets the eight bins finish together.
  assign released = (job_slots_reg & ~slot_refining) != {SLOTS{1'b0}};
  assign blend_valid = e4_valid_reg && e4_nonzero_reg && !error_reg && (state_reg == ENGINE_ESTIMATE) &&
      (blend_started_reg || !released);

  always @(posedge clk) begin
    if (!rst_n) begin
      blend_started_reg <= 1'b0;
    end else if (state_reg != ENGINE_ESTIMATE) begin
      blend_started_reg <= 1'b0;
    end else if (blend_valid) begin
      blend_started_reg <= 1'b1;
    end
  end
  assign blend_bank = bank_reg;
  assign blend_pt   = pt_reg;
  assign blend_bin  = e4_bin_reg;
  assign blend_llr  = blend_sum[LLR_W:1];

  // The leading one and the bits below the fraction drop out of the shifted
  // values.
  wire unused_ok = ^{zeros_shifted[ACC_W-1], zeros_shifted[ACC_W-2-FRAC_W:0], ones_shifted[ACC_W-1],
                     ones_shifted[ACC_W-2-FRAC_W:0], ratio_rounded[LOG_FRAC_W-1:0], blend_sum[0],
                     estimate_clamped[LOG_W-LOG_FRAC_W:LLR_W]};

  // JOB END
  assign rf_done_valid = (state_reg == ENGINE_DONE);
  assign rf_done_slots = job_slots_reg;
  assign rf_done_ctx   = ctx_reg;
  assign rf_done_gen   = gen_reg;

endmodule
