// APB4 protocol and shadow-bank rules for every rrm_regs instance.
`include "rrm_widths.vh"

module rrm_regs_checker #(
    parameter integer BOUND_W = 9,
    parameter integer DIE_COUNT = 128
) (
    input wire        clk,
    input wire        rst_n,
    input wire        s_apb_psel,
    input wire        s_apb_penable,
    input wire        s_apb_pwrite,
    input wire [`RRM_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [`RRM_APB_DATA_W-1:0] s_apb_pwdata,
    input wire [`RRM_APB_STRB_W-1:0] s_apb_pstrb,
    input wire        s_apb_pready,
    input wire [`RRM_APB_DATA_W-1:0] s_apb_prdata,
    input wire        s_apb_pslverr,
    input wire        active_bank,
    input wire        tbl_wr_valid,
    input wire        tbl_wr_bank,
    input wire        die_cmd_valid,
    input wire        bind_valid,
    input wire        bind_bank,
    input wire        release_valid,
    input wire        release_bank,
    input wire        event_valid,
    input wire        event_pop,
    input wire        irq,
    input wire [`RRM_DEC_DEADLINE_W-1:0] cfg_dec_deadline,
    input wire [`RRM_DEC_DEADLINE_W-1:0] cfg_drain_span,
    input wire [`RRM_ZONE_REG_W-1:0] cfg_wl_last,
    input wire        cfg_interp_enable,
    input wire        cfg_interp_edge,
    input wire [`RRM_CONF_W-1:0] cfg_interp_min_conf,
    input wire        pred_clamp_first,
    input wire        pred_clamp_defaults,
    input wire [`RRM_CNT_VALUE_W-1:0] pred_clamp_count,
    input wire        usec_tick,
    input wire [`RRM_USEC_PORT_W-1:0] usec_count,
    input wire        cfg_temp_enable,
    input wire [`RRM_TEMP_W-1:0] cfg_temp_ref,
    input wire [`RRM_TEMP_W*DIE_COUNT-1:0] cfg_die_temp,
    input wire        cfg_plane_independent,
    input wire [`RRM_PLANE_GAP_W-1:0] cfg_plane_gap,
    input wire        plane_busy_jobs,
    input wire        plane_busy_sched
);

  localparam [`RRM_APB_ADDR_W-1:0] EVENT_HI = 16'h0078;
  localparam [`RRM_APB_ADDR_W-1:0] DEC_DEADLINE = 16'h001C;
  localparam [`RRM_APB_ADDR_W-1:0] WL_LAST = 16'h0068;
  localparam [`RRM_APB_ADDR_W-1:0] INTERP_CFG = 16'h006C;
  localparam integer MIN_CONF_LSB = 8;
  localparam integer EDGE_BIT = 1;
  localparam [`RRM_APB_ADDR_W-1:0] PRED_CLAMP_COUNTER = 16'h00E8;
  localparam [2:0] TABLE_WINDOW = 3'b010;
  localparam [`RRM_APB_ADDR_W-1:0] TEMP_CFG = 16'h007C;
  localparam [`RRM_APB_ADDR_W-1:0] DIE_TEMP = 16'h0100;
  localparam [`RRM_APB_ADDR_W-1:0] DIE_TEMP_LAST = 16'h017C;
  localparam integer TEMP_REF_LSB = 8;
  localparam integer TEMP_W = `RRM_TEMP_W;
  localparam integer DIE_TEMP_WORDS = 32;
  localparam integer DIE_TEMP_DELAY = 4;
  localparam [TEMP_W-1:0] DIE_TEMP_RESET = 8'd25;

  reg  [BOUND_W-1:0] bound_reg   [0:1];
  wire               setup;
  wire               access;
  wire               shadow_busy;

  assign setup = s_apb_psel && !s_apb_penable;
  assign access = s_apb_psel && s_apb_penable;
  assign shadow_busy = (bound_reg[!active_bank] != 0) ||
                       (bind_valid && (bind_bank == !active_bank));

  // JOB COUNT MIRROR
  always @(posedge clk) begin
    if (!rst_n) begin
      bound_reg[0] <= {BOUND_W{1'b0}};
      bound_reg[1] <= {BOUND_W{1'b0}};
    end else begin
      bound_reg[0] <= bound_reg[0] + (bind_valid && !bind_bank) - (release_valid && !release_bank);
      bound_reg[1] <= bound_reg[1] + (bind_valid && bind_bank) - (release_valid && release_bank);
    end
  end

  // APB4 MASTER RULES
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_penable |-> s_apb_psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access);

  a_request_stable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && (!s_apb_pwrite || ($stable(
      s_apb_pwdata
  ) && $stable(
      s_apb_pstrb
  ))));

  a_request_stable_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !s_apb_pready |=> access && $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && (!s_apb_pwrite || ($stable(
      s_apb_pwdata
  ) && $stable(
      s_apb_pstrb
  ))));

  // APB4 SLAVE RULES
  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> access && s_apb_pready);

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready && !s_apb_pslverr);

  // SHADOW BANK
  a_release_has_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> (bound_reg[release_bank] != 0) ||
                        (bind_valid && (bind_bank == release_bank)));

  a_table_write_to_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_wr_valid |-> tbl_wr_bank != active_bank);

  a_table_write_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && s_apb_pwrite && s_apb_pready && !s_apb_pslverr &&
      (s_apb_paddr[`RRM_APB_ADDR_W-1-:3] == TABLE_WINDOW) |-> !shadow_busy);

  a_table_write_from_access :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_wr_valid |-> $past(
      access && s_apb_pwrite && !s_apb_pslverr && !shadow_busy
  ));

  a_commit_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && (active_bank != $past(
      active_bank
  )) |-> $past(
      !shadow_busy
  ));

  // EVENT QUEUE WINDOW
  a_pop_from_read :
  assert property (@(posedge clk) disable iff (!rst_n) event_pop |->
      event_valid && access && !s_apb_pwrite && !s_apb_pslverr && (s_apb_paddr == EVENT_HI));

  a_pop_every_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !s_apb_pwrite && (s_apb_paddr == EVENT_HI) && event_valid |-> event_pop);

  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq));

  a_single_pulses :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_wr_valid || die_cmd_valid |=> !tbl_wr_valid && !die_cmd_valid);

  // DRAIN SPAN
  // Only the newest lowering write is followed, because its held value and
  // its end are never below those of an earlier one.
  reg  [`RRM_DEC_DEADLINE_W-1:0] floor_reg;
  reg  [   `RRM_USEC_PORT_W-1:0] floor_end_reg;
  reg                            floor_valid_reg;
  wire                           deadline_write;
  wire                           deadline_lowered;
  wire                           floor_ends;
  wire [`RRM_DEC_DEADLINE_W-1:0] span_expected;

  assign deadline_write = access && s_apb_pwrite && s_apb_pready && !s_apb_pslverr &&
                          (s_apb_paddr == DEC_DEADLINE);
  assign deadline_lowered = deadline_write &&
                            (s_apb_pwdata[`RRM_DEC_DEADLINE_W-1:0] < cfg_dec_deadline);
  assign floor_ends = floor_valid_reg && usec_tick && (usec_count == floor_end_reg);
  assign span_expected = (floor_valid_reg && !floor_ends && (floor_reg > cfg_dec_deadline)) ?
      floor_reg : cfg_dec_deadline;

  always @(posedge clk) begin
    if (!rst_n) begin
      floor_valid_reg <= 1'b0;
    end else if (deadline_lowered) begin
      floor_valid_reg <= 1'b1;
    end else if (floor_ends) begin
      floor_valid_reg <= 1'b0;
    end
    if (deadline_lowered) begin
      floor_reg     <= cfg_drain_span;
      floor_end_reg <= usec_count + cfg_drain_span + 1'b1;
    end
  end

  a_span_not_below_deadline :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_drain_span >= cfg_dec_deadline);

  a_span_held_until_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      floor_valid_reg && !floor_ends |-> cfg_drain_span >= floor_reg);

  a_span_is_larger_of_held_and_deadline :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_drain_span == span_expected);

  // INTERPOLATION SETTINGS
  wire write_done;
  wire wl_last_write;
  wire interp_write;

  assign write_done = access && s_apb_pwrite && s_apb_pready && !s_apb_pslverr;
  assign wl_last_write = write_done && (s_apb_paddr == WL_LAST);
  assign interp_write = write_done && (s_apb_paddr == INTERP_CFG);

  a_interp_regs_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && ((s_apb_paddr == WL_LAST) || (s_apb_paddr == INTERP_CFG)) &&
      !s_apb_pwrite |-> !s_apb_pslverr);

  a_wl_last_takes_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      wl_last_write |=> cfg_wl_last == $past(s_apb_pwdata[`RRM_ZONE_REG_W-1:0]));

  a_wl_last_only_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && !$past(wl_last_write) |-> $stable(cfg_wl_last));

  a_interp_takes_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      interp_write |=> (cfg_interp_enable == $past(s_apb_pwdata[0])) &&
                       (cfg_interp_edge == $past(s_apb_pwdata[EDGE_BIT])) &&
                       (cfg_interp_min_conf == $past(s_apb_pwdata[MIN_CONF_LSB+:`RRM_CONF_W])));

  a_interp_only_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && !$past(interp_write) |->
      $stable(cfg_interp_enable) && $stable(cfg_interp_edge) && $stable(cfg_interp_min_conf));

  // PREDICTION CLAMP COUNTER
  // The checker keeps its own count. The unit testbench loads it together with
  // the counter when it preloads the counter for the saturation test.
  reg  [`RRM_CNT_VALUE_W-1:0] pred_clamp_model_reg;
  wire                        pred_clamp_clear;
  wire [`RRM_CNT_VALUE_W+1:0] pred_clamp_sum;

  assign pred_clamp_clear = write_done && (s_apb_paddr == PRED_CLAMP_COUNTER);
  assign pred_clamp_sum = pred_clamp_model_reg + pred_clamp_first + pred_clamp_defaults;

  always @(posedge clk) begin
    if (!rst_n) begin
      pred_clamp_model_reg <= {`RRM_CNT_VALUE_W{1'b0}};
    end else if (pred_clamp_clear) begin
      pred_clamp_model_reg <= pred_clamp_first + pred_clamp_defaults;
    end else if (pred_clamp_sum > {`RRM_CNT_VALUE_W{1'b1}}) begin
      pred_clamp_model_reg <= {`RRM_CNT_VALUE_W{1'b1}};
    end else begin
      pred_clamp_model_reg <= pred_clamp_sum[`RRM_CNT_VALUE_W-1:0];
    end
  end

  a_pred_clamp_counts :
  assert property (@(posedge clk) disable iff (!rst_n) pred_clamp_count == pred_clamp_model_reg);

  a_span_drops_on_tick :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && (cfg_drain_span < $past(cfg_drain_span)) |-> usec_tick);

  // TEMPERATURES
  // DIE_TEMP reads return the last write at once, while cfg_die_temp takes a
  // write in the fourth cycle after its access and changes at no other time.
  reg  [                31:0] die_temp_word_reg [0:DIE_TEMP_WORDS-1];
  reg  [  DIE_TEMP_DELAY-1:0] die_temp_delay_reg;
  reg  [                 4:0] die_temp_at_reg   [0:DIE_TEMP_DELAY-1];
  reg  [                31:0] die_temp_data_reg [0:DIE_TEMP_DELAY-1];
  reg  [TEMP_W*DIE_COUNT-1:0] die_temp_landing;
  reg  [TEMP_W*DIE_COUNT-1:0] die_temp_expected;
  wire                        temp_cfg_write;
  wire                        die_temp_access;
  wire                        die_temp_write;
  wire [                 4:0] die_temp_index;
  integer                     word;
  integer                     die;

  assign temp_cfg_write = write_done && (s_apb_paddr == TEMP_CFG);
  assign die_temp_access = access && (s_apb_paddr >= DIE_TEMP) && (s_apb_paddr <= DIE_TEMP_LAST) &&
                           (s_apb_paddr[1:0] == 2'b00);
  assign die_temp_write = write_done && die_temp_access;
  assign die_temp_index = s_apb_paddr[6:2];

  // Bytes of a word that hold a die of the build
  function automatic [31:0] present_bytes(input integer index);
    integer slot;
    begin
      for (slot = 0; slot < 4; slot = slot + 1) begin
        present_bytes[slot*TEMP_W+:TEMP_W] = (index * 4 + slot < DIE_COUNT) ? 8'hFF : 8'h00;
      end
    end
  endfunction

  always @(*) begin
    die_temp_landing = {(TEMP_W * DIE_COUNT) {1'b0}};
    die_temp_expected = cfg_die_temp;
    for (die = 0; die < DIE_COUNT; die = die + 1) begin
      if (die_temp_delay_reg[DIE_TEMP_DELAY-1] && (die / 4 == die_temp_at_reg[DIE_TEMP_DELAY-1])) begin
        die_temp_landing[die*TEMP_W+:TEMP_W] = {TEMP_W{1'b1}};
        die_temp_expected[die*TEMP_W+:TEMP_W] =
            die_temp_data_reg[DIE_TEMP_DELAY-1][(die%4)*TEMP_W+:TEMP_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (word = 0; word < DIE_TEMP_WORDS; word = word + 1) begin
        die_temp_word_reg[word] <= {4{DIE_TEMP_RESET}} & present_bytes(word);
      end
      die_temp_delay_reg <= {DIE_TEMP_DELAY{1'b0}};
    end else begin
      if (die_temp_write) begin
        die_temp_word_reg[die_temp_index] <= s_apb_pwdata & present_bytes(die_temp_index);
      end
      die_temp_delay_reg <= {die_temp_delay_reg[DIE_TEMP_DELAY-2:0], die_temp_write};
    end
    die_temp_at_reg[0]   <= die_temp_index;
    die_temp_data_reg[0] <= s_apb_pwdata;
    for (word = 1; word < DIE_TEMP_DELAY; word = word + 1) begin
      die_temp_at_reg[word]   <= die_temp_at_reg[word-1];
      die_temp_data_reg[word] <= die_temp_data_reg[word-1];
    end
  end

  a_temp_cfg_takes_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      temp_cfg_write |=> (cfg_temp_enable == $past(s_apb_pwdata[0])) &&
                         (cfg_temp_ref == $past(s_apb_pwdata[TEMP_REF_LSB+:TEMP_W])));

  a_temp_cfg_only_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && !$past(temp_cfg_write) |-> $stable(cfg_temp_enable) && $stable(cfg_temp_ref));

  a_die_temp_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$past(rst_n) |-> cfg_die_temp == {DIE_COUNT{DIE_TEMP_RESET}});

  a_die_temp_lands_in_fourth_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> cfg_die_temp == die_temp_expected);

  a_die_temp_changes_only_on_landing :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> ((cfg_die_temp ^ $past(cfg_die_temp)) & ~die_temp_landing) == 0);

  a_die_temp_reads_last_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      die_temp_access && !s_apb_pwrite |-> !s_apb_pslverr &&
      (s_apb_prdata == die_temp_word_reg[die_temp_index]));

  a_die_temp_write_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      die_temp_access && s_apb_pwrite && (s_apb_pstrb == 4'hF) |-> !s_apb_pslverr);

  // The register file reads a DIE_TEMP word in the cycle before the access.
  a_die_temp_address_held :
  assert property (@(posedge clk) disable iff (!rst_n) die_temp_access |-> $stable(s_apb_paddr));

  // PLANE MODE
  // PLANE_CFG changes only by an accepted write, and a write while a job, a group or an op is in
  // the block is refused.
  localparam [`RRM_APB_ADDR_W-1:0] PLANE_CFG = 16'h0180;
  localparam integer GAP_LSB = 8;
  wire plane_write = access && s_apb_pwrite && (s_apb_paddr == PLANE_CFG);
  wire plane_taken = plane_write && s_apb_pready && !s_apb_pslverr;

  a_plane_cfg_refused_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      plane_write && (plane_busy_jobs || plane_busy_sched) |-> s_apb_pslverr);

  a_plane_cfg_accepted_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      plane_write && (s_apb_pstrb == 4'hF) && !plane_busy_jobs && !plane_busy_sched |->
      !s_apb_pslverr);

  a_plane_cfg_takes_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      plane_taken |=> (cfg_plane_independent == $past(
      s_apb_pwdata[0]
  )) && (cfg_plane_gap == $past(
      s_apb_pwdata[GAP_LSB+:`RRM_PLANE_GAP_W]
  )));

  a_plane_cfg_only_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && !$past(plane_taken) |-> $stable(cfg_plane_independent) && $stable(cfg_plane_gap));

  a_plane_cfg_reset :
  assert property (@(posedge clk) !rst_n |=> !cfg_plane_independent && (cfg_plane_gap == 8'h10));

endmodule

bind rrm_regs rrm_regs_checker #(
    .BOUND_W  (BOUND_W),
    .DIE_COUNT(DIE_COUNT)
) u_rrm_regs_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_pwdata (s_apb_pwdata),
    .s_apb_pstrb  (s_apb_pstrb),
    .s_apb_pready (s_apb_pready),
    .s_apb_prdata (s_apb_prdata),
    .s_apb_pslverr(s_apb_pslverr),
    .active_bank  (active_bank),
    .tbl_wr_valid (tbl_wr_valid),
    .tbl_wr_bank  (tbl_wr_bank),
    .die_cmd_valid(die_cmd_valid),
    .bind_valid   (bind_valid),
    .bind_bank    (bind_bank),
    .release_valid(release_valid),
    .release_bank (release_bank),
    .event_valid  (event_valid),
    .event_pop    (event_pop),
    .irq          (irq),
    .cfg_dec_deadline(cfg_dec_deadline),
    .cfg_drain_span(cfg_drain_span),
    .cfg_wl_last  (cfg_wl_last),
    .cfg_interp_enable(cfg_interp_enable),
    .cfg_interp_edge(cfg_interp_edge),
    .cfg_interp_min_conf(cfg_interp_min_conf),
    .pred_clamp_first(cnt_event[RRM_CNT_PRED_CLAMP]),
    .pred_clamp_defaults(cnt_pred_clamp_defaults),
    .pred_clamp_count(counter_reg[RRM_CNT_PRED_CLAMP]),
    .usec_tick    (usec_tick),
    .usec_count   (usec_count),
    .cfg_temp_enable(cfg_temp_enable),
    .cfg_temp_ref (cfg_temp_ref),
    .cfg_die_temp (cfg_die_temp),
    .cfg_plane_independent(cfg_plane_independent),
    .cfg_plane_gap(cfg_plane_gap),
    .plane_busy_jobs(plane_busy_jobs),
    .plane_busy_sched(plane_busy_sched)
);
