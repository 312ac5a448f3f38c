// Valley tracker: per-job running minimum, steering on the disparity, probe placement and the fit.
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
    input wire                        vrec_table,
    input wire [   `RRM_METRIC_W-1:0] vrec_metric,
    input wire [ `RRM_FAILBITS_W-1:0] vrec_failbits,
    input wire [`RRM_DISPARITY_W-1:0] vrec_disparity,
    input wire [  `RRM_OFFSETS_W-1:0] vrec_offsets,
    input wire [ `RRM_CW_COUNT_W-1:0] vrec_codewords,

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
    input wire [  `RRM_VALLEY_STEER_W-1:0] cfg_valley_steer,
    input wire [   `RRM_VALLEY_JUMP_W-1:0] cfg_valley_first_jump,
    input wire [   `RRM_VALLEY_JUMP_W-1:0] cfg_valley_max_jump,
    input wire [    `RRM_VALLEY_SAT_W-1:0] cfg_valley_sat,

    // EVENT COUNT
    output wire cnt_valley
);

  `include "rrm_defs.vh"

  localparam integer CTX_TOTAL = CTX_COUNT + (XOR_EN != 0 ? RRM_MEMBER_CTX : 0);
  localparam integer ADDR_W = $clog2(CTX_TOTAL);
  localparam integer FAILBITS_W = `RRM_FAILBITS_W;
  localparam integer DISPARITY_W = `RRM_DISPARITY_W;
  localparam integer POS_W = RRM_VPOS_W;
  localparam integer SLOTS = 11;  // one sampled metric per position
  localparam integer METRICS_W = SLOTS * RRM_METRIC_W;
  localparam integer T_W = RRM_VALLEY_T_W;  // shift in 1/16 valley shifts, signed
  localparam integer POINTS = 8;  // steering start and up to 7 steering reads
  localparam integer STEER_W = RRM_VALLEY_STEER_W;
  localparam integer JUMP_W = RRM_VALLEY_JUMP_W;
  localparam integer SAT_W = RRM_VALLEY_SAT_W + RRM_CW_COUNT_W;
  localparam integer ACTION_W = RRM_VACT_W;
  localparam integer WB_W = 2 + T_W;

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
  localparam integer E_STEER = E_METRICS + METRICS_W;
  localparam integer E_FIRST = E_STEER + 1;
  localparam integer E_READS = E_FIRST + 1;
  localparam integer E_STEER_LIMIT = E_READS + STEER_W;
  localparam integer E_JUMP = E_STEER_LIMIT + STEER_W;
  localparam integer E_SAT = E_JUMP + JUMP_W;
  localparam integer E_T_MIN = E_SAT + SAT_W;
  localparam integer E_T_LAST = E_T_MIN + T_W;
  localparam integer E_D_LAST = E_T_LAST + T_W;
  localparam integer E_BPOS = E_D_LAST + DISPARITY_W;
  localparam integer E_BPOS_V = E_BPOS + T_W;
  localparam integer E_BNEG = E_BPOS_V + 1;
  localparam integer E_BNEG_V = E_BNEG + T_W;
  localparam integer E_POINT_T = E_BNEG_V + 1;
  localparam integer E_POINT_M = E_POINT_T + POINTS * T_W;
  localparam integer E_POINT_V = E_POINT_M + POINTS * RRM_METRIC_W;
  localparam integer ENTRY_W = E_POINT_V + POINTS;

  localparam [POS_W-1:0] POS_ZERO = {POS_W{1'b0}};
  localparam [POS_W-1:0] POS_ONE = {{(POS_W - 1) {1'b0}}, 1'b1};
  localparam [POS_W-1:0] POS_MINUS_ONE = {POS_W{1'b1}};
  localparam [POS_W-1:0] SLOT_ZERO = 4'd5;
  localparam [RRM_METRIC_W-1:0] NO_METRIC = {RRM_METRIC_W{1'b1}};
  localparam [T_W-1:0] T_ZERO = {T_W{1'b0}};

  // LEVEL MAP
  wire [2*RRM_LEVELS*RRM_PT_W-1:0] lmap_pt;
  wire [2*RRM_LEVELS*RRM_OFS_W-1:0] lmap_min;
  wire [2*RRM_LEVELS*RRM_OFS_W-1:0] lmap_max;
  wire [2*RRM_LEVELS*RRM_LMAP_WEIGHT_W-1:0] lmap_weight;

  rrm_lmap u_lmap (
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

  // PROPOSAL WRITE-BACK RAM
  // The fit engine leaves here what it proposed: a steering read's shift, or the
  // side of a first probe. It writes when the proposal enters the output register,
  // so the job's next record, which needs the proposal to have left, reads it.
  wire                 wb_valid;
  wire [RRM_CTX_W-1:0] wb_ctx;
  wire                 wb_probe;
  wire                 wb_side;
  wire [      T_W-1:0] wb_t;
  wire [     WB_W-1:0] wb_rd_data;

  rrm_ram_1r1w #(
      .WIDTH(WB_W),
      .DEPTH(CTX_TOTAL)
  ) u_writeback (
      .clk    (clk),
      .rd_en  (vrec_valid),
      .rd_addr(vrec_ctx[ADDR_W-1:0]),
      .rd_data(wb_rd_data),
      .wr_en  (wb_valid),
      .wr_addr(wb_ctx[ADDR_W-1:0]),
      .wr_data({wb_probe, wb_side, wb_t})
  );

  // STAGE 1: RECORD, ENTRY ARRIVES
  reg                      s1_valid_reg;
  reg [     RRM_CTX_W-1:0] s1_ctx_reg;
  reg [     RRM_GEN_W-1:0] s1_gen_reg;
  reg [               1:0] s1_kind_reg;
  reg [      RRM_PT_W-1:0] s1_pt_reg;
  reg                      s1_bank_reg;
  reg                      s1_table_reg;
  reg [  RRM_METRIC_W-1:0] s1_metric_reg;
  reg [    FAILBITS_W-1:0] s1_failbits_reg;
  reg [   DISPARITY_W-1:0] s1_disparity_reg;
  reg [ RRM_OFFSETS_W-1:0] s1_offsets_reg;
  reg [RRM_CW_COUNT_W-1:0] s1_codewords_reg;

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
    s1_table_reg     <= vrec_table;
    s1_metric_reg    <= vrec_metric;
    s1_failbits_reg  <= vrec_failbits;
    s1_disparity_reg <= vrec_disparity;
    s1_offsets_reg   <= vrec_offsets;
    s1_codewords_reg <= vrec_codewords;
  end

  // VALLEY_SAT is registered at the port, a cycle ahead of the other fields, so
  // that the threshold's adder does not follow the port's input delay.
  reg [RRM_VALLEY_SAT_W-1:0] cfg_sat_reg;

  always @(posedge clk) begin
    cfg_sat_reg <= cfg_valley_sat;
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
  reg [     RRM_GEN_W-1:0] s2_gen_reg;
  reg [               1:0] s2_kind_reg;
  reg [      RRM_PT_W-1:0] s2_pt_reg;
  reg                      s2_bank_reg;
  reg                      s2_table_reg;
  reg [  RRM_METRIC_W-1:0] s2_metric_reg;
  reg [    FAILBITS_W-1:0] s2_failbits_reg;
  reg [   DISPARITY_W-1:0] s2_disparity_reg;
  reg [ RRM_OFFSETS_W-1:0] s2_offsets_reg;
  reg [RRM_CW_COUNT_W-1:0] s2_codewords_reg;
  reg                      s2_entry_valid_reg;
  reg [       ENTRY_W-1:0] s2_entry_reg;
  reg                      s2_wb_probe_reg;
  reg                      s2_wb_side_reg;
  reg [           T_W-1:0] s2_wb_t_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_ctx_reg                                     <= s1_ctx_reg;
    s2_gen_reg                                     <= s1_gen_reg;
    s2_kind_reg                                    <= s1_kind_reg;
    s2_pt_reg                                      <= s1_pt_reg;
    s2_bank_reg                                    <= s1_bank_reg;
    s2_table_reg                                   <= s1_table_reg;
    s2_metric_reg                                  <= s1_metric_reg;
    s2_failbits_reg                                <= s1_failbits_reg;
    s2_disparity_reg                               <= s1_disparity_reg;
    s2_offsets_reg                                 <= s1_offsets_reg;
    s2_codewords_reg                               <= s1_codewords_reg;
    {s2_wb_probe_reg, s2_wb_side_reg, s2_wb_t_reg} <= wb_rd_data;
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
  wire [          RRM_GEN_W-1:0] e_gen;
  wire                           e_active;
  wire [           RRM_PT_W-1:0] e_pt;
  wire                           e_bank;
  wire [                    3:0] e_spacing;
  wire [                    2:0] e_limit;
  wire [                    2:0] e_count;
  wire [              POS_W-1:0] e_pending;
  wire [              POS_W-1:0] e_lo;
  wire [              POS_W-1:0] e_hi;
  wire [              POS_W-1:0] e_centre;
  wire [       RRM_METRIC_W-1:0] e_cmetric;
  wire [       RRM_METRIC_W-1:0] e_min_metric;
  wire [        DISPARITY_W-1:0] e_min_disp;
  wire [         FAILBITS_W-1:0] e_min_fail;
  wire [      RRM_OFFSETS_W-1:0] e_min_ofs;
  wire [      RRM_OFFSETS_W-1:0] e_base;
  wire [          METRICS_W-1:0] e_metrics;
  wire                           e_steer;
  wire                           e_first;
  wire [            STEER_W-1:0] e_reads;
  wire [            STEER_W-1:0] e_steer_limit;
  wire [             JUMP_W-1:0] e_jump;
  wire [              SAT_W-1:0] e_sat;
  wire [                T_W-1:0] e_t_min;
  wire [                T_W-1:0] e_t_last;
  wire [        DISPARITY_W-1:0] e_d_last;
  wire [                T_W-1:0] e_bpos;
  wire                           e_bpos_v;
  wire [                T_W-1:0] e_bneg;
  wire                           e_bneg_v;
  wire [         POINTS*T_W-1:0] e_point_t;
  wire [POINTS*RRM_METRIC_W-1:0] e_point_m;
  wire [             POINTS-1:0] e_point_v;

  assign e_gen         = s2_entry_reg[E_GEN+:RRM_GEN_W];
  assign e_active      = s2_entry_reg[E_ACTIVE];
  assign e_pt          = s2_entry_reg[E_PT+:RRM_PT_W];
  assign e_bank        = s2_entry_reg[E_BANK];
  assign e_spacing     = s2_entry_reg[E_SPACING+:RRM_VALLEY_SPACING_W];
  assign e_limit       = s2_entry_reg[E_LIMIT+:3];
  assign e_count       = s2_entry_reg[E_COUNT+:3];
  assign e_pending     = s2_entry_reg[E_PENDING+:POS_W];
  assign e_lo          = s2_entry_reg[E_LO+:POS_W];
  assign e_hi          = s2_entry_reg[E_HI+:POS_W];
  assign e_centre      = s2_entry_reg[E_CENTRE+:POS_W];
  assign e_cmetric     = s2_entry_reg[E_CMETRIC+:RRM_METRIC_W];
  assign e_min_metric  = s2_entry_reg[E_MIN_METRIC+:RRM_METRIC_W];
  assign e_min_disp    = s2_entry_reg[E_MIN_DISP+:DISPARITY_W];
  assign e_min_fail    = s2_entry_reg[E_MIN_FAIL+:FAILBITS_W];
  assign e_min_ofs     = s2_entry_reg[E_MIN_OFS+:RRM_OFFSETS_W];
  assign e_base        = s2_entry_reg[E_BASE+:RRM_OFFSETS_W];
  assign e_metrics     = s2_entry_reg[E_METRICS+:METRICS_W];
  assign e_steer       = s2_entry_reg[E_STEER];
  assign e_first       = s2_entry_reg[E_FIRST];
  assign e_reads       = s2_entry_reg[E_READS+:STEER_W];
  assign e_steer_limit = s2_entry_reg[E_STEER_LIMIT+:STEER_W];
  assign e_jump        = s2_entry_reg[E_JUMP+:JUMP_W];
  assign e_sat         = s2_entry_reg[E_SAT+:SAT_W];
  assign e_t_min       = s2_entry_reg[E_T_MIN+:T_W];
  assign e_t_last      = s2_entry_reg[E_T_LAST+:T_W];
  assign e_d_last      = s2_entry_reg[E_D_LAST+:DISPARITY_W];
  assign e_bpos        = s2_entry_reg[E_BPOS+:T_W];
  assign e_bpos_v      = s2_entry_reg[E_BPOS_V];
  assign e_bneg        = s2_entry_reg[E_BNEG+:T_W];
  assign e_bneg_v      = s2_entry_reg[E_BNEG_V];
  assign e_point_t     = s2_entry_reg[E_POINT_T+:POINTS*T_W];
  assign e_point_m     = s2_entry_reg[E_POINT_M+:POINTS*RRM_METRIC_W];
  assign e_point_v     = s2_entry_reg[E_POINT_V+:POINTS];

  // Configuration taken at START
  wire [2:0] cfg_limit;
  wire [3:0] cfg_spacing;

  assign cfg_limit = (cfg_valley_probes < 3'd3) ? 3'd3 :
                     (cfg_valley_probes > 3'd5) ? 3'd5 : cfg_valley_probes;
  assign cfg_spacing = (cfg_valley_spacing == 4'd0) ? 4'd1 : cfg_valley_spacing;

  // Record classes
  wire new_job;
  wire probe_ok;
  wire steer_rec;
  wire first_rec;
  wire start_rec;

  assign new_job   = !s2_entry_valid_reg || (e_gen != s2_gen_reg);
  assign probe_ok  = (s2_kind_reg == RRM_VREC_PROBE) && !new_job && e_active;
  assign steer_rec = probe_ok && e_steer && !s2_wb_probe_reg;
  assign first_rec = probe_ok && (e_first || (e_steer && s2_wb_probe_reg));
  assign start_rec = (s2_kind_reg == RRM_VREC_START);

  // Steering update results
  wire                           start_last;
  wire [              SAT_W-1:0] sat_total;
  wire                           start_steer;
  wire [                T_W-1:0] start_t;
  wire [                T_W-1:0] bpos;
  wire                           bpos_v;
  wire [                T_W-1:0] bneg;
  wire                           bneg_v;
  wire                           steer_end;
  wire [         POINTS*T_W-1:0] point_t_next;
  wire [POINTS*RRM_METRIC_W-1:0] point_m_next;
  wire [             POINTS-1:0] point_v_next;

  // Running minimum, the earliest record on a tie. A start at the job's last
  // step restarts it there.
  wire                           take_min;
  wire [       RRM_METRIC_W-1:0] min_metric;
  wire [        DISPARITY_W-1:0] min_disp;
  wire [         FAILBITS_W-1:0] min_fail;
  wire [      RRM_OFFSETS_W-1:0] min_ofs;
  wire [                T_W-1:0] min_t;
  wire                           min_measured;

  assign take_min     = new_job || (s2_metric_reg < e_min_metric) || start_last;
  assign min_metric   = take_min ? s2_metric_reg : e_min_metric;
  assign min_disp     = take_min ? s2_disparity_reg : e_min_disp;
  assign min_fail     = take_min ? s2_failbits_reg : e_min_fail;
  assign min_ofs      = take_min ? s2_offsets_reg : e_min_ofs;
  assign min_t        = (take_min && steer_rec) ? s2_wb_t_reg : e_t_min;
  assign min_measured = (min_metric != NO_METRIC);

  // STEERING UPDATE
  rrm_valley_steer #(
      .POINTS     (POINTS),
      .T_W        (T_W),
      .DISPARITY_W(DISPARITY_W),
      .SAT_W      (SAT_W)
  ) u_steer (
      .rec_start            (start_rec),
      .rec_table            (s2_table_reg),
      .rec_new_job          (new_job),
      .rec_metric           (s2_metric_reg),
      .rec_disparity        (s2_disparity_reg),
      .rec_codewords        (s2_codewords_reg),
      .rec_t                (s2_wb_t_reg),
      .cfg_valley_steer     (cfg_valley_steer),
      .cfg_valley_sat       (cfg_sat_reg),
      .cfg_valley_first_jump(cfg_valley_first_jump),
      .cfg_valley_max_jump  (cfg_valley_max_jump),
      .spacing              (cfg_spacing),
      .e_min_metric         (e_min_metric),
      .e_sat                (e_sat),
      .e_reads              (e_reads),
      .e_steer_limit        (e_steer_limit),
      .e_bpos               (e_bpos),
      .e_bpos_v             (e_bpos_v),
      .e_bneg               (e_bneg),
      .e_bneg_v             (e_bneg_v),
      .e_point_t            (e_point_t),
      .e_point_m            (e_point_m),
      .e_point_v            (e_point_v),
      .take_min             (take_min),
      .min_disp             (min_disp),
      .start_last           (start_last),
      .sat_total            (sat_total),
      .start_steer          (start_steer),
      .start_t              (start_t),
      .bpos                 (bpos),
      .bpos_v               (bpos_v),
      .bneg                 (bneg),
      .bneg_v               (bneg_v),
      .steer_end            (steer_end),
      .point_t_next         (point_t_next),
      .point_m_next         (point_m_next),
      .point_v_next         (point_v_next)
  );

  // Probe result, the first probe starting the fit from the base
  wire [        POS_W-1:0] f_pending;
  wire [        POS_W-1:0] f_lo;
  wire [        POS_W-1:0] f_hi;
  wire [        POS_W-1:0] f_centre;
  wire [ RRM_METRIC_W-1:0] f_cmetric;
  wire [    METRICS_W-1:0] f_metrics;
  wire [              2:0] f_count;
  wire [RRM_OFFSETS_W-1:0] f_base;

  assign f_pending = first_rec ? (s2_wb_side_reg ? POS_ONE : POS_MINUS_ONE) : e_pending;
  assign f_lo = first_rec ? POS_ZERO : e_lo;
  assign f_hi = first_rec ? POS_ZERO : e_hi;
  assign f_centre = first_rec ? POS_ZERO : e_centre;
  assign f_cmetric = first_rec ? e_min_metric : e_cmetric;
  assign f_metrics = first_rec ? {
    e_metrics[METRICS_W-1:6*RRM_METRIC_W], e_min_metric, e_metrics[5*RRM_METRIC_W-1:0]
  } : e_metrics;
  assign f_count = first_rec ? 3'd1 : e_count;
  assign f_base = first_rec ? e_min_ofs : e_base;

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

  assign probe_slot = f_pending + SLOT_ZERO;
  assign probe_lo = ($signed(f_pending) < $signed(f_lo)) ? f_pending : f_lo;
  assign probe_hi = ($signed(f_pending) > $signed(f_hi)) ? f_pending : f_hi;
  assign probe_centre = (s2_metric_reg < f_cmetric);
  assign probe_c = probe_centre ? f_pending : f_centre;
  assign probe_cmetric = probe_centre ? s2_metric_reg : f_cmetric;
  assign need_low = (probe_c == probe_lo);
  assign need_high = (probe_c == probe_hi);
  assign probes_left = (f_count < e_limit);
  assign next_pos = need_low ? probe_lo - POS_ONE : probe_hi + POS_ONE;

  reg [METRICS_W-1:0] probe_metrics;
  reg [RRM_METRIC_W-1:0] metric_minus;
  reg [RRM_METRIC_W-1:0] metric_plus;
  integer slot;

  always @* begin
    probe_metrics = f_metrics;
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
  reg                           n_active;
  reg [           RRM_PT_W-1:0] n_pt;
  reg                           n_bank;
  reg [                    3:0] n_spacing;
  reg [                    2:0] n_limit;
  reg [                    2:0] n_count;
  reg [              POS_W-1:0] n_pending;
  reg [              POS_W-1:0] n_lo;
  reg [              POS_W-1:0] n_hi;
  reg [              POS_W-1:0] n_centre;
  reg [       RRM_METRIC_W-1:0] n_cmetric;
  reg [      RRM_OFFSETS_W-1:0] n_base;
  reg [          METRICS_W-1:0] n_metrics;
  reg                           n_steer;
  reg                           n_first;
  reg [            STEER_W-1:0] n_reads;
  reg [            STEER_W-1:0] n_steer_limit;
  reg [             JUMP_W-1:0] n_jump;
  reg [              SAT_W-1:0] n_sat;
  reg [                T_W-1:0] n_t_min;
  reg [                T_W-1:0] n_t_last;
  reg [        DISPARITY_W-1:0] n_d_last;
  reg [                T_W-1:0] n_bpos;
  reg                           n_bpos_v;
  reg [                T_W-1:0] n_bneg;
  reg                           n_bneg_v;
  reg [         POINTS*T_W-1:0] n_point_t;
  reg [POINTS*RRM_METRIC_W-1:0] n_point_m;
  reg [             POINTS-1:0] n_point_v;
  reg                           act_valid;
  reg [    RRM_VACT_TYPE_W-1:0] act_type;
  reg [              POS_W-1:0] act_pos;
  reg [      RRM_OFFSETS_W-1:0] act_base;
  reg                           act_first;
  reg                           act_direct;
  reg [                T_W-1:0] act_t;
  reg [                T_W-1:0] act_t_prev;
  reg [        DISPARITY_W-1:0] act_d_prev;
  reg [      RRM_OFFSETS_W-1:0] act_last;

  always @* begin
    n_active      = e_active && !new_job;
    n_pt          = e_pt;
    n_bank        = e_bank;
    n_spacing     = e_spacing;
    n_limit       = e_limit;
    n_count       = e_count;
    n_pending     = e_pending;
    n_lo          = e_lo;
    n_hi          = e_hi;
    n_centre      = e_centre;
    n_cmetric     = e_cmetric;
    n_base        = e_base;
    n_metrics     = e_metrics;
    n_steer       = e_steer && !new_job;
    n_first       = e_first && !new_job;
    n_reads       = e_reads;
    n_steer_limit = e_steer_limit;
    n_jump        = e_jump;
    n_sat         = e_sat;
    n_t_min       = min_t;
    n_t_last      = e_t_last;
    n_d_last      = e_d_last;
    n_bpos        = e_bpos;
    n_bpos_v      = e_bpos_v;
    n_bneg        = e_bneg;
    n_bneg_v      = e_bneg_v;
    n_point_t     = e_point_t;
    n_point_m     = e_point_m;
    n_point_v     = e_point_v;
    act_valid     = 1'b0;
    act_type      = RRM_VACT_PROBE;
    act_pos       = POS_ZERO;
    act_base      = e_base;
    act_first     = 1'b0;
    act_direct    = 1'b0;
    act_t         = s2_wb_t_reg;
    act_t_prev    = e_t_last;
    act_d_prev    = e_d_last;
    act_last      = s2_offsets_reg;
    if (start_rec) begin
      // The steering start is the running minimum, point 0 at shift 0
      n_active      = 1'b1;
      n_pt          = s2_pt_reg;
      n_bank        = s2_bank_reg;
      n_spacing     = cfg_spacing;
      n_limit       = cfg_limit;
      n_count       = 3'd1;
      n_base        = min_ofs;
      n_steer_limit = cfg_valley_steer;
      n_jump        = cfg_valley_max_jump;
      n_sat         = sat_total;
      n_t_min       = T_ZERO;
      n_t_last      = T_ZERO;
      n_d_last      = min_disp;
      n_bpos        = T_ZERO;
      n_bneg        = T_ZERO;
      n_bpos_v      = !min_disp[DISPARITY_W-1] && (min_disp != {DISPARITY_W{1'b0}});
      n_bneg_v      = min_disp[DISPARITY_W-1];
      n_point_t     = {(POINTS * T_W) {1'b0}};
      n_point_m     = {{((POINTS - 1) * RRM_METRIC_W) {1'b0}}, min_metric};
      n_point_v     = {{(POINTS - 1) {1'b0}}, min_measured};
      n_reads       = {{(STEER_W - 1) {1'b0}}, 1'b1};
      act_valid     = 1'b1;
      act_base      = min_ofs;
      act_last      = min_ofs;
      if (start_steer) begin
        n_steer    = 1'b1;
        n_first    = 1'b0;
        act_type   = RRM_VACT_STEER;
        act_direct = 1'b1;
        act_t      = start_t;
      end else begin
        n_steer   = 1'b0;
        n_first   = 1'b1;
        act_type  = RRM_VACT_PROBE;
        act_first = 1'b1;
      end
    end else if (s2_kind_reg == RRM_VREC_PROBE) begin
      act_valid = 1'b1;
      if (steer_rec) begin
        n_bpos    = bpos;
        n_bpos_v  = bpos_v;
        n_bneg    = bneg;
        n_bneg_v  = bneg_v;
        n_point_t = point_t_next;
        n_point_m = point_m_next;
        n_point_v = point_v_next;
        if (steer_end) begin
          n_steer   = 1'b0;
          n_first   = 1'b1;
          n_base    = min_ofs;
          act_type  = RRM_VACT_PROBE;
          act_first = 1'b1;
          act_base  = min_ofs;
        end else begin
          n_reads  = e_reads + 1'b1;
          n_t_last = s2_wb_t_reg;
          n_d_last = s2_disparity_reg;
          act_type = RRM_VACT_STEER;
        end
      end else if (probe_ok) begin
        n_steer   = 1'b0;
        n_first   = 1'b0;
        n_base    = f_base;
        n_lo      = probe_lo;
        n_hi      = probe_hi;
        n_centre  = probe_c;
        n_cmetric = probe_cmetric;
        n_metrics = probe_metrics;
        n_count   = f_count;
        n_pending = f_pending;
        act_pos   = probe_c;
        act_base  = f_base;
        if (need_low || need_high) begin
          if (probes_left) begin
            n_pending = next_pos;
            n_count   = f_count + 3'd1;
            act_type  = RRM_VACT_PROBE;
            act_pos   = next_pos;
          end else begin
            n_active = 1'b0;
            act_type = RRM_VACT_FALLBACK;
          end
        end else begin
          n_active = 1'b0;
          act_type = RRM_VACT_FIT;
        end
      end else begin
        // A probe record without a search in progress is answered with NONE.
        n_active = 1'b0;
        n_steer  = 1'b0;
        n_first  = 1'b0;
        n_pt     = s2_pt_reg;
        n_bank   = s2_bank_reg;
        act_type = RRM_VACT_ORPHAN;
        act_base = min_ofs;
      end
    end
  end

  assign s2_entry_next = {
    n_point_v,
    n_point_m,
    n_point_t,
    n_bneg_v,
    n_bneg,
    n_bpos_v,
    n_bpos,
    n_d_last,
    n_t_last,
    n_t_min,
    n_sat,
    n_jump,
    n_steer_limit,
    n_reads,
    n_first,
    n_steer,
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

  // The side fields are filled in at stage 4, once the flanks are known.
  wire [ACTION_W-1:0] action_next;

  assign action_next = {
    act_last,
    n_bneg_v,
    n_bneg,
    n_bpos_v,
    n_bpos,
    act_d_prev,
    act_t_prev,
    s2_disparity_reg,
    act_t,
    n_jump,
    act_direct,
    1'b0,
    act_first,
    min_ofs,
    act_base,
    metric_plus,
    probe_cmetric,
    metric_minus,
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

  // STAGE 3: WRITTEN ENTRY, FLANK COMPARES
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
      cnt_valley_reg   <= s2_valid_reg && start_rec;
    end
  end

  always @(posedge clk) begin
    s3_ctx_reg    <= s2_ctx_reg;
    s3_entry_reg  <= s2_entry_next;
    s3_action_reg <= action_next;
  end

  // A base without a metric has no disparity, so it counts as zero.
  wire [DISPARITY_W-1:0] base_disparity;
  wire side_plus;

  assign base_disparity = (s3_entry_reg[E_MIN_METRIC+:RRM_METRIC_W] == NO_METRIC) ?
      {DISPARITY_W{1'b0}} : s3_entry_reg[E_MIN_DISP+:DISPARITY_W];
  wire flank_low_valid;
  wire flank_high_valid;

  rrm_valley_flank #(
      .POINTS     (POINTS),
      .T_W        (T_W),
      .DISPARITY_W(DISPARITY_W)
  ) u_flank (
      .clk             (clk),
      .point_t         (s3_entry_reg[E_POINT_T+:POINTS*T_W]),
      .point_metric    (s3_entry_reg[E_POINT_M+:POINTS*RRM_METRIC_W]),
      .point_valid     (s3_entry_reg[E_POINT_V+:POINTS]),
      .base_t          (s3_entry_reg[E_T_MIN+:T_W]),
      .base_disparity  (base_disparity),
      .side_plus       (side_plus),
      .flank_low_valid (flank_low_valid),
      .flank_high_valid(flank_high_valid)
  );

  // STAGE 4: SIDE AND ACTION PUSH
  reg                s4_act_valid_reg;
  reg [ACTION_W-1:0] s4_action_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_act_valid_reg <= 1'b0;
    end else begin
      s4_act_valid_reg <= s3_act_valid_reg;
    end
  end

  always @(posedge clk) begin
    s4_action_reg <= s3_action_reg;
  end

  // A first probe takes its position from the side. A steering action carries the
  // side for the probe that replaces a move that changes no level.
  reg [ACTION_W-1:0] action_sided;
  wire [POS_W-1:0] side_pos;

  assign side_pos = side_plus ? POS_ONE : POS_MINUS_ONE;

  always @* begin
    action_sided = s4_action_reg;
    action_sided[RRM_VACT_SIDE] = side_plus;
    if (s4_action_reg[RRM_VACT_FIRST]) begin
      action_sided[RRM_VACT_POS+:POS_W] = side_pos;
    end
    if (s4_action_reg[RRM_VACT_TYPE+:RRM_VACT_TYPE_W] == RRM_VACT_STEER) begin
      action_sided[RRM_VACT_LO+:POS_W] = side_pos;
    end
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
      .in_valid (s4_act_valid_reg),
      .in_ready (action_in_ready),
      .in_data  (action_sided),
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
      .vprop_fallback(vprop_fallback),
      .wb_valid      (wb_valid),
      .wb_ctx        (wb_ctx),
      .wb_probe      (wb_probe),
      .wb_side       (wb_side),
      .wb_t          (wb_t)
  );

  assign cnt_valley = cnt_valley_reg;

  // The step number and the fail-bit count travel for the checker and for
  // debug only. The queue level and its ready and the flank flags are read by
  // the bound checker.
  wire unused_ok = ^{vrec_step, s3_entry_reg[E_MIN_FAIL+:FAILBITS_W], action_in_ready,
                     action_level, vrec_ctx, wb_ctx, flank_low_valid, flank_high_valid, s3_entry_reg};

endmodule
