// Valley tracker: per-job running minimum, probe placement and the fit that ends a search.
`include "rrm_widths.vh"

module rrm_valley #(
    parameter integer CTX_COUNT = 256,
    parameter integer XOR_EN = 1
) (
    input wire clk,
    input wire rst_n,

    // VALLEY RECORDS
    input wire                        vrec_valid,
    input wire [`RRM_VREC_KIND_W-1:0] vrec_kind,
    input wire [      `RRM_CTX_W-1:0] vrec_ctx,
    input wire [      `RRM_GEN_W-1:0] vrec_gen,
    input wire [     `RRM_STEP_W-1:0] vrec_step,
    input wire [       `RRM_PT_W-1:0] vrec_pt,
    input wire                        vrec_bank,
    input wire [   `RRM_METRIC_W-1:0] vrec_metric,
    input wire [ `RRM_FAILBITS_W-1:0] vrec_failbits,
    input wire [`RRM_DISPARITY_W-1:0] vrec_disparity,
    input wire [  `RRM_OFFSETS_W-1:0] vrec_offsets,

    // VALLEY PROPOSALS
    output wire                         vprop_valid,
    input  wire                         vprop_ready,
    output wire [       `RRM_CTX_W-1:0] vprop_ctx,
    output wire [       `RRM_GEN_W-1:0] vprop_gen,
    output wire [`RRM_VPROP_KIND_W-1:0] vprop_kind,
    output wire [   `RRM_OFFSETS_W-1:0] vprop_offsets,
    output wire                         vprop_clamp,
    output wire                         vprop_fallback,

    // DESCRIPTOR BROADCAST
    input wire                  desc_wr_valid,
    input wire [`RRM_CTX_W-1:0] desc_wr_ctx,

    // TABLE WRITES
    input wire                       tbl_wr_valid,
    input wire                       tbl_wr_bank,
    input wire [`RRM_APB_ADDR_W-1:0] tbl_wr_addr,
    input wire [`RRM_APB_DATA_W-1:0] tbl_wr_data,

    // CONFIGURATION
    input wire [ `RRM_VALLEY_PROBES_W-1:0] cfg_valley_probes,
    input wire [`RRM_VALLEY_SPACING_W-1:0] cfg_valley_spacing,

    // EVENT COUNT
    output wire cnt_valley
);

  `include "rrm_defs.vh"

  localparam integer CTX_TOTAL = CTX_COUNT + (XOR_EN != 0 ? RRM_MEMBER_CTX : 0);
  localparam integer ADDR_W = $clog2(CTX_TOTAL);
  localparam integer FAILBITS_W = `RRM_FAILBITS_W;
  localparam integer DISPARITY_W = `RRM_DISPARITY_W;
  localparam integer POS_W = 4;  // probe position in spacings, -5 to 5
  localparam integer SLOTS = 11;  // one sampled metric per position
  localparam integer METRICS_W = SLOTS * RRM_METRIC_W;

  // JOB ENTRY FIELDS
  localparam integer E_GEN = 0;
  localparam integer E_ACTIVE = E_GEN + RRM_GEN_W;
  localparam integer E_PT = E_ACTIVE + 1;
  localparam integer E_BANK = E_PT + RRM_PT_W;
  localparam integer E_SPACING = E_BANK + 1;
  localparam integer E_LIMIT = E_SPACING + RRM_VALLEY_SPACING_W;
  localparam integer E_COUNT = E_LIMIT + 3;
  localparam integer E_PENDING = E_COUNT + 3;
  localparam integer E_LO = E_PENDING + POS_W;
  localparam integer E_HI = E_LO + POS_W;
  localparam integer E_CENTRE = E_HI + POS_W;
  localparam integer E_CMETRIC = E_CENTRE + POS_W;
  localparam integer E_MIN_METRIC = E_CMETRIC + RRM_METRIC_W;
  localparam integer E_MIN_DISP = E_MIN_METRIC + RRM_METRIC_W;
  localparam integer E_MIN_FAIL = E_MIN_DISP + DISPARITY_W;
  localparam integer E_MIN_OFS = E_MIN_FAIL + FAILBITS_W;
  localparam integer E_BASE = E_MIN_OFS + RRM_OFFSETS_W;
  localparam integer E_METRICS = E_BASE + RRM_OFFSETS_W;
  localparam integer ENTRY_W = E_METRICS + METRICS_W;

  // ACTION FIELDS
  localparam integer A_CTX = 0;
  localparam integer A_GEN = A_CTX + RRM_CTX_W;
  localparam integer A_TYPE = A_GEN + RRM_GEN_W;
  localparam integer A_PT = A_TYPE + 2;
  localparam integer A_BANK = A_PT + RRM_PT_W;
  localparam integer A_SPACING = A_BANK + 1;
  localparam integer A_POS = A_SPACING + RRM_VALLEY_SPACING_W;
  localparam integer A_LO = A_POS + POS_W;
  localparam integer A_HI = A_LO + POS_W;
  localparam integer A_MMINUS = A_HI + POS_W;
  localparam integer A_MCENTRE = A_MMINUS + RRM_METRIC_W;
  localparam integer A_MPLUS = A_MCENTRE + RRM_METRIC_W;
  localparam integer A_BASE = A_MPLUS + RRM_METRIC_W;
  localparam integer A_MIN = A_BASE + RRM_OFFSETS_W;
  localparam integer ACTION_W = A_MIN + RRM_OFFSETS_W;

  // ACTION TYPES
  localparam [1:0] ACT_PROBE = 2'd0;
  localparam [1:0] ACT_FIT = 2'd1;
  localparam [1:0] ACT_FALLBACK = 2'd2;
  localparam [1:0] ACT_ORPHAN = 2'd3;

  localparam [POS_W-1:0] POS_ZERO = {POS_W{1'b0}};
  localparam [POS_W-1:0] POS_ONE = {{(POS_W - 1) {1'b0}}, 1'b1};
  localparam [POS_W-1:0] POS_MINUS_ONE = {POS_W{1'b1}};
  localparam [POS_W-1:0] SLOT_ZERO = 4'd5;

  // LEVEL MAP
  wire [2*RRM_LEVELS*RRM_PT_W-1:0] lmap_pt;
  wire [2*RRM_LEVELS*RRM_OFS_W-1:0] lmap_min;
  wire [2*RRM_LEVELS*RRM_OFS_W-1:0] lmap_max;
  wire [2*RRM_LEVELS*RRM_LMAP_WEIGHT_W-1:0] lmap_weight;

  rrm_valley_lmap u_lmap (
      .clk         (clk),
      .rst_n       (rst_n),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr_bank (tbl_wr_bank),
      .tbl_wr_addr (tbl_wr_addr),
      .tbl_wr_data (tbl_wr_data),
      .lmap_pt     (lmap_pt),
      .lmap_min    (lmap_min),
      .lmap_max    (lmap_max),
      .lmap_weight (lmap_weight)
  );

  // JOB RAM
  wire [ENTRY_W-1:0] ram_rd_data;
  wire               ram_wr_en;
  wire [ ADDR_W-1:0] ram_wr_addr;
  wire [ENTRY_W-1:0] ram_wr_data;

  rrm_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(CTX_TOTAL)
  ) u_jobs (
      .clk    (clk),
      .rd_en  (vrec_valid),
      .rd_addr(vrec_ctx[ADDR_W-1:0]),
      .rd_data(ram_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  // STAGE 1: RECORD, ENTRY ARRIVES
  reg                     s1_valid_reg;
  reg [    RRM_CTX_W-1:0] s1_ctx_reg;
  reg [    RRM_GEN_W-1:0] s1_gen_reg;
  reg [              1:0] s1_kind_reg;
  reg [     RRM_PT_W-1:0] s1_pt_reg;
  reg                     s1_bank_reg;
  reg [ RRM_METRIC_W-1:0] s1_metric_reg;
  reg [   FAILBITS_W-1:0] s1_failbits_reg;
  reg [  DISPARITY_W-1:0] s1_disparity_reg;
  reg [RRM_OFFSETS_W-1:0] s1_offsets_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= vrec_valid;
    end
  end

  always @(posedge clk) begin
    s1_ctx_reg       <= vrec_ctx;
    s1_gen_reg       <= vrec_gen;
    s1_kind_reg      <= vrec_kind;
    s1_pt_reg        <= vrec_pt;
    s1_bank_reg      <= vrec_bank;
    s1_metric_reg    <= vrec_metric;
    s1_failbits_reg  <= vrec_failbits;
    s1_disparity_reg <= vrec_disparity;
    s1_offsets_reg   <= vrec_offsets;
  end

  // ENTRY VALID BITS
  // Padded to the whole address range with zeros, so that no read passes the end.
  localparam integer ADDR_SPAN = 1 << ADDR_W;

  reg  [CTX_TOTAL-1:0] ctx_valid_reg;
  wire [ADDR_SPAN-1:0] ctx_valid_padded;

  generate
    if (ADDR_SPAN > CTX_TOTAL) begin : g_pad
      assign ctx_valid_padded = {{(ADDR_SPAN - CTX_TOTAL) {1'b0}}, ctx_valid_reg};
    end else begin : g_no_pad
      assign ctx_valid_padded = ctx_valid_reg;
    end
  endgenerate

  // Stage 2 writes the entry in the cycle stage 1 latches it, and the write
  // before that is still missing from a read issued in its own cycle, so both
  // are forwarded.
  wire                 fwd_s2;
  wire                 fwd_s3;
  reg                  s2_valid_reg;
  reg  [RRM_CTX_W-1:0] s2_ctx_reg;
  reg                  s3_valid_reg;
  reg  [RRM_CTX_W-1:0] s3_ctx_reg;
  reg  [  ENTRY_W-1:0] s3_entry_reg;
  wire [  ENTRY_W-1:0] s2_entry_next;

  assign fwd_s2 = s2_valid_reg && (s2_ctx_reg == s1_ctx_reg);
  assign fwd_s3 = s3_valid_reg && (s3_ctx_reg == s1_ctx_reg);

  // STAGE 2: UPDATE
  reg [    RRM_GEN_W-1:0] s2_gen_reg;
  reg [              1:0] s2_kind_reg;
  reg [     RRM_PT_W-1:0] s2_pt_reg;
  reg                     s2_bank_reg;
  reg [ RRM_METRIC_W-1:0] s2_metric_reg;
  reg [   FAILBITS_W-1:0] s2_failbits_reg;
  reg [  DISPARITY_W-1:0] s2_disparity_reg;
  reg [RRM_OFFSETS_W-1:0] s2_offsets_reg;
  reg                     s2_entry_valid_reg;
  reg [      ENTRY_W-1:0] s2_entry_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_ctx_reg       <= s1_ctx_reg;
    s2_gen_reg       <= s1_gen_reg;
    s2_kind_reg      <= s1_kind_reg;
    s2_pt_reg        <= s1_pt_reg;
    s2_bank_reg      <= s1_bank_reg;
    s2_metric_reg    <= s1_metric_reg;
    s2_failbits_reg  <= s1_failbits_reg;
    s2_disparity_reg <= s1_disparity_reg;
    s2_offsets_reg   <= s1_offsets_reg;
    if (fwd_s2) begin
      s2_entry_valid_reg <= 1'b1;
      s2_entry_reg       <= s2_entry_next;
    end else if (fwd_s3) begin
      s2_entry_valid_reg <= 1'b1;
      s2_entry_reg       <= s3_entry_reg;
    end else begin
      s2_entry_valid_reg <= ctx_valid_padded[s1_ctx_reg[ADDR_W-1:0]];
      s2_entry_reg       <= ram_rd_data;
    end
  end

  // Entry fields
  wire [    RRM_GEN_W-1:0] e_gen;
  wire                     e_active;
  wire [     RRM_PT_W-1:0] e_pt;
  wire                     e_bank;
  wire [              3:0] e_spacing;
  wire [              2:0] e_limit;
  wire [              2:0] e_count;
  wire [        POS_W-1:0] e_pending;
  wire [        POS_W-1:0] e_lo;
  wire [        POS_W-1:0] e_hi;
  wire [        POS_W-1:0] e_centre;
  wire [ RRM_METRIC_W-1:0] e_cmetric;
  wire [ RRM_METRIC_W-1:0] e_min_metric;
  wire [  DISPARITY_W-1:0] e_min_disp;
  wire [   FAILBITS_W-1:0] e_min_fail;
  wire [RRM_OFFSETS_W-1:0] e_min_ofs;
  wire [RRM_OFFSETS_W-1:0] e_base;
  wire [    METRICS_W-1:0] e_metrics;

  assign e_gen        = s2_entry_reg[E_GEN+:RRM_GEN_W];
  assign e_active     = s2_entry_reg[E_ACTIVE];
  assign e_pt         = s2_entry_reg[E_PT+:RRM_PT_W];
  assign e_bank       = s2_entry_reg[E_BANK];
  assign e_spacing    = s2_entry_reg[E_SPACING+:RRM_VALLEY_SPACING_W];
  assign e_limit      = s2_entry_reg[E_LIMIT+:3];
  assign e_count      = s2_entry_reg[E_COUNT+:3];
  assign e_pending    = s2_entry_reg[E_PENDING+:POS_W];
  assign e_lo         = s2_entry_reg[E_LO+:POS_W];
  assign e_hi         = s2_entry_reg[E_HI+:POS_W];
  assign e_centre     = s2_entry_reg[E_CENTRE+:POS_W];
  assign e_cmetric    = s2_entry_reg[E_CMETRIC+:RRM_METRIC_W];
  assign e_min_metric = s2_entry_reg[E_MIN_METRIC+:RRM_METRIC_W];
  assign e_min_disp   = s2_entry_reg[E_MIN_DISP+:DISPARITY_W];
  assign e_min_fail   = s2_entry_reg[E_MIN_FAIL+:FAILBITS_W];
  assign e_min_ofs    = s2_entry_reg[E_MIN_OFS+:RRM_OFFSETS_W];
  assign e_base       = s2_entry_reg[E_BASE+:RRM_OFFSETS_W];
  assign e_metrics    = s2_entry_reg[E_METRICS+:METRICS_W];

  // Configuration taken at START
  wire [2:0] cfg_limit;
  wire [3:0] cfg_spacing;

  assign cfg_limit = (cfg_valley_probes < 3'd3) ? 3'd3 :
                     (cfg_valley_probes > 3'd5) ? 3'd5 : cfg_valley_probes;
  assign cfg_spacing = (cfg_valley_spacing == 4'd0) ? 4'd1 : cfg_valley_spacing;

  // Running minimum, the earliest record on a tie
  wire                     new_job;
  wire                     take_min;
  wire [ RRM_METRIC_W-1:0] min_metric;
  wire [  DISPARITY_W-1:0] min_disp;
  wire [   FAILBITS_W-1:0] min_fail;
  wire [RRM_OFFSETS_W-1:0] min_ofs;

  assign new_job    = !s2_entry_valid_reg || (e_gen != s2_gen_reg);
  assign take_min   = new_job || (s2_metric_reg < e_min_metric);
  assign min_metric = take_min ? s2_metric_reg : e_min_metric;
  assign min_disp   = take_min ? s2_disparity_reg : e_min_disp;
  assign min_fail   = take_min ? s2_failbits_reg : e_min_fail;
  assign min_ofs    = take_min ? s2_offsets_reg : e_min_ofs;

  // Probe result
  wire                    probe_ok;
  wire [       POS_W-1:0] probe_slot;
  wire [       POS_W-1:0] probe_lo;
  wire [       POS_W-1:0] probe_hi;
  wire                    probe_centre;
  wire [       POS_W-1:0] probe_c;
  wire [RRM_METRIC_W-1:0] probe_cmetric;
  wire                    need_low;
  wire                    need_high;
  wire                    probes_left;
  wire [       POS_W-1:0] next_pos;

  assign probe_ok = (s2_kind_reg == RRM_VREC_PROBE) && !new_job && e_active;
  assign probe_slot = e_pending + SLOT_ZERO;
  assign probe_lo = ($signed(e_pending) < $signed(e_lo)) ? e_pending : e_lo;
  assign probe_hi = ($signed(e_pending) > $signed(e_hi)) ? e_pending : e_hi;
  assign probe_centre = (s2_metric_reg < e_cmetric);
  assign probe_c = probe_centre ? e_pending : e_centre;
  assign probe_cmetric = probe_centre ? s2_metric_reg : e_cmetric;
  assign need_low = (probe_c == probe_lo);
  assign need_high = (probe_c == probe_hi);
  assign probes_left = (e_count < e_limit);
  assign next_pos = need_low ? probe_lo - POS_ONE : probe_hi + POS_ONE;

  reg [METRICS_W-1:0] probe_metrics;
  reg [RRM_METRIC_W-1:0] metric_minus;
  reg [RRM_METRIC_W-1:0] metric_plus;
  integer slot;

  always @* begin
    probe_metrics = e_metrics;
    metric_minus  = {RRM_METRIC_W{1'b0}};
    metric_plus   = {RRM_METRIC_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (probe_slot == slot[POS_W-1:0]) begin
        probe_metrics[slot*RRM_METRIC_W+:RRM_METRIC_W] = s2_metric_reg;
      end
    end
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (probe_c + SLOT_ZERO - POS_ONE == slot[POS_W-1:0]) begin
        metric_minus = probe_metrics[slot*RRM_METRIC_W+:RRM_METRIC_W];
      end
      if (probe_c + SLOT_ZERO + POS_ONE == slot[POS_W-1:0]) begin
        metric_plus = probe_metrics[slot*RRM_METRIC_W+:RRM_METRIC_W];
      end
    end
  end

  // Next entry and action
  reg                     n_active;
  reg [     RRM_PT_W-1:0] n_pt;
  reg                     n_bank;
  reg [              3:0] n_spacing;
  reg [              2:0] n_limit;
  reg [              2:0] n_count;
  reg [        POS_W-1:0] n_pending;
  reg [        POS_W-1:0] n_lo;
  reg [        POS_W-1:0] n_hi;
  reg [        POS_W-1:0] n_centre;
  reg [ RRM_METRIC_W-1:0] n_cmetric;
  reg [RRM_OFFSETS_W-1:0] n_base;
  reg [    METRICS_W-1:0] n_metrics;
  reg                     act_valid;
  reg [              1:0] act_type;
  reg [        POS_W-1:0] act_pos;
  reg [RRM_OFFSETS_W-1:0] act_base;

  always @* begin
    n_active  = e_active && !new_job;
    n_pt      = e_pt;
    n_bank    = e_bank;
    n_spacing = e_spacing;
    n_limit   = e_limit;
    n_count   = e_count;
    n_pending = e_pending;
    n_lo      = e_lo;
    n_hi      = e_hi;
    n_centre  = e_centre;
    n_cmetric = e_cmetric;
    n_base    = e_base;
    n_metrics = e_metrics;
    act_valid = 1'b0;
    act_type  = ACT_PROBE;
    act_pos   = POS_ZERO;
    act_base  = e_base;
    if (s2_kind_reg == RRM_VREC_START) begin
      n_active                                = 1'b1;
      n_pt                                    = s2_pt_reg;
      n_bank                                  = s2_bank_reg;
      n_spacing                               = cfg_spacing;
      n_limit                                 = cfg_limit;
      n_count                                 = 3'd1;
      n_lo                                    = POS_ZERO;
      n_hi                                    = POS_ZERO;
      n_centre                                = POS_ZERO;
      n_cmetric                               = min_metric;
      n_base                                  = min_ofs;
      n_metrics[5*RRM_METRIC_W+:RRM_METRIC_W] = min_metric;
      // Zero disparity counts as not positive
      if (!min_disp[DISPARITY_W-1] && (min_disp != {DISPARITY_W{1'b0}})) begin
        n_pending = POS_ONE;
      end else begin
        n_pending = POS_MINUS_ONE;
      end
      act_valid = 1'b1;
      act_type  = ACT_PROBE;
      act_pos   = n_pending;
      act_base  = min_ofs;
    end else if (s2_kind_reg == RRM_VREC_PROBE) begin
      act_valid = 1'b1;
      if (probe_ok) begin
        n_lo      = probe_lo;
        n_hi      = probe_hi;
        n_centre  = probe_c;
        n_cmetric = probe_cmetric;
        n_metrics = probe_metrics;
        act_pos   = probe_c;
        if (need_low || need_high) begin
          if (probes_left) begin
            n_pending = next_pos;
            n_count   = e_count + 3'd1;
            act_type  = ACT_PROBE;
            act_pos   = next_pos;
          end else begin
            n_active = 1'b0;
            act_type = ACT_FALLBACK;
          end
        end else begin
          n_active = 1'b0;
          act_type = ACT_FIT;
        end
      end else begin
        // A probe record without a search in progress is answered with NONE.
        n_active = 1'b0;
        n_pt     = s2_pt_reg;
        n_bank   = s2_bank_reg;
        act_type = ACT_ORPHAN;
        act_base = min_ofs;
      end
    end
  end

  assign s2_entry_next = {
    n_metrics,
    n_base,
    min_ofs,
    min_fail,
    min_disp,
    min_metric,
    n_cmetric,
    n_centre,
    n_hi,
    n_lo,
    n_pending,
    n_count,
    n_limit,
    n_spacing,
    n_bank,
    n_pt,
    n_active,
    s2_gen_reg
  };

  assign ram_wr_en = s2_valid_reg;
  assign ram_wr_addr = s2_ctx_reg[ADDR_W-1:0];
  assign ram_wr_data = s2_entry_next;

  wire [ACTION_W-1:0] action_next;

  assign action_next = {
    min_ofs,
    act_base,
    metric_plus,
    probe_cmetric,
    metric_minus,
    n_hi,
    n_lo,
    act_pos,
    n_spacing,
    n_bank,
    n_pt,
    act_type,
    s2_gen_reg,
    s2_ctx_reg
  };

  // A generation comes round again after 16 allocations, so an allocation
  // clears the entry's valid bit and the next job never inherits its minimum.
  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_valid_reg <= {CTX_TOTAL{1'b0}};
    end else begin
      if (s2_valid_reg) begin
        ctx_valid_reg[s2_ctx_reg[ADDR_W-1:0]] <= 1'b1;
      end
      if (desc_wr_valid) begin
        ctx_valid_reg[desc_wr_ctx[ADDR_W-1:0]] <= 1'b0;
      end
    end
  end

  // STAGE 3: WRITTEN ENTRY AND ACTION PUSH
  reg                s3_act_valid_reg;
  reg [ACTION_W-1:0] s3_action_reg;
  reg                cnt_valley_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg     <= 1'b0;
      s3_act_valid_reg <= 1'b0;
      cnt_valley_reg   <= 1'b0;
    end else begin
      s3_valid_reg     <= s2_valid_reg;
      s3_act_valid_reg <= s2_valid_reg && act_valid;
      cnt_valley_reg   <= s2_valid_reg && (s2_kind_reg == RRM_VREC_START);
    end
  end

  always @(posedge clk) begin
    s3_ctx_reg    <= s2_ctx_reg;
    s3_entry_reg  <= s2_entry_next;
    s3_action_reg <= action_next;
  end

  // ACTION QUEUE
  // A job has at most one record awaiting an answer, so the queue never fills.
  wire                           action_in_ready;
  wire                           action_valid;
  wire                           action_ready;
  wire [           ACTION_W-1:0] action_data;
  wire [$clog2(CTX_TOTAL+1)-1:0] action_level;

  rrm_fifo #(
      .WIDTH(ACTION_W),
      .DEPTH(CTX_TOTAL)
  ) u_actions (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s3_act_valid_reg),
      .in_ready (action_in_ready),
      .in_data  (s3_action_reg),
      .out_valid(action_valid),
      .out_ready(action_ready),
      .out_data (action_data),
      .level    (action_level)
  );

  // FIT AND PROPOSALS
  rrm_valley_fit #(
      .ACTION_W(ACTION_W)
  ) u_fit (
      .clk           (clk),
      .rst_n         (rst_n),
      .action_valid  (action_valid),
      .action_ready  (action_ready),
      .action_data   (action_data),
      .lmap_pt       (lmap_pt),
      .lmap_min      (lmap_min),
      .lmap_max      (lmap_max),
      .lmap_weight   (lmap_weight),
      .vprop_valid   (vprop_valid),
      .vprop_ready   (vprop_ready),
      .vprop_ctx     (vprop_ctx),
      .vprop_gen     (vprop_gen),
      .vprop_kind    (vprop_kind),
      .vprop_offsets (vprop_offsets),
      .vprop_clamp   (vprop_clamp),
      .vprop_fallback(vprop_fallback)
  );

  assign cnt_valley = cnt_valley_reg;

  // The step number and the fail-bit count travel for the checker and for
  // debug only. The queue level and its ready are read by the bound checker.
  wire unused_ok = ^{vrec_step, s3_entry_reg[E_MIN_FAIL+:FAILBITS_W], action_in_ready,
                     action_level, vrec_ctx};

endmodule
