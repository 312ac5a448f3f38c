// Soft-sense path: slot grants, sense combining, LLR readout and table refinement.
`include "rrm_widths.vh"

module rrm_soft #(
    parameter integer CTX_COUNT = 256,
    parameter integer XOR_EN = 1,
    parameter integer CW_BITS = 36864
) (
    input wire clk,
    input wire rst_n,

    // SOFT-SENSE DATA
    input  wire                         s_sense_tvalid,
    output wire                         s_sense_tready,
    input  wire [`RRM_SENSE_DATA_W-1:0] s_sense_tdata,
    input  wire [  `RRM_SNS_USER_W-1:0] s_sense_tuser,
    input  wire                         s_sense_tlast,

    // LLRS TO THE SOFT DECODER
    output wire                       m_llr_tvalid,
    input  wire                       m_llr_tready,
    output wire [`RRM_LLR_DATA_W-1:0] m_llr_tdata,
    output wire [`RRM_LLR_USER_W-1:0] m_llr_tuser,
    output wire                       m_llr_tlast,

    // SOFT REQUESTS
    input wire                        sreq_valid,
    input wire [`RRM_SREQ_KIND_W-1:0] sreq_kind,
    input wire [      `RRM_CTX_W-1:0] sreq_ctx,
    input wire [      `RRM_GEN_W-1:0] sreq_gen,
    input wire [   `RRM_CW_COUNT-1:0] sreq_mask,
    input wire [   `RRM_CW_COUNT-1:0] sreq_pass,
    input wire [       `RRM_PT_W-1:0] sreq_pt,
    input wire                        sreq_bank,
    input wire [      `RRM_BUF_W-1:0] sreq_buf,

    // SOFT EVENTS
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

    // AXI CLIENT 0, READ ONLY
    output wire                       axc0_arvalid,
    input  wire                       axc0_arready,
    output wire [`RRM_AXI_ADDR_W-1:0] axc0_araddr,
    output wire [ `RRM_AXI_LEN_W-1:0] axc0_arlen,
    input  wire                       axc0_rvalid,
    output wire                       axc0_rready,
    input  wire [`RRM_AXI_DATA_W-1:0] axc0_rdata,
    input  wire [`RRM_AXI_RESP_W-1:0] axc0_rresp,
    input  wire                       axc0_rlast,

    // TABLE WRITES
    input wire                       tbl_wr_valid,
    input wire                       tbl_wr_bank,
    input wire [`RRM_APB_ADDR_W-1:0] tbl_wr_addr,
    input wire [`RRM_APB_DATA_W-1:0] tbl_wr_data,

    // CONFIGURATION AND TIME
    input wire [ `RRM_SENSE_W-1:0] cfg_soft_senses,
    input wire                     cfg_refine,
    input wire [`RRM_BUDGET_W-1:0] cfg_refine_timeout,
    input wire [`RRM_BUDGET_W-1:0] cfg_dec_deadline,
    input wire [  `RRM_USEC_W-1:0] usec_now,
    input wire                     usec_tick,

    // EVENTS
    output wire                  cnt_stale_sense,
    output wire                  cnt_bad_sense,
    output wire                  cnt_refine_timeout,
    output wire                  cnt_axi_error,
    output wire                  sense_error_valid,
    output wire [`RRM_CTX_W-1:0] sense_error_ctx
);

  `include "rrm_defs.vh"

  localparam integer SLOTS = 1 << RRM_SLOT_W;
  localparam integer LINES = CW_BITS / RRM_SENSE_DATA_W;
  localparam integer LINE_ADDR_W = (LINES > 1) ? $clog2(LINES) : 1;
  localparam integer LINE_W = RRM_SENSE_DATA_W * RRM_SENSE_W;
  localparam integer LLR_W = 4;
  localparam integer TABLE_W = 2 * RRM_PT_COUNT * (1 << RRM_SENSE_W) * LLR_W;

  // REGISTERED REQUEST
  reg                                  req_valid_reg;
  reg  [          RRM_SREQ_KIND_W-1:0] req_kind_reg;
  reg  [                RRM_CTX_W-1:0] req_ctx_reg;
  reg  [                RRM_GEN_W-1:0] req_gen_reg;
  reg  [             RRM_CW_COUNT-1:0] req_mask_reg;
  reg  [             RRM_CW_COUNT-1:0] req_pass_reg;
  reg  [                 RRM_PT_W-1:0] req_pt_reg;
  reg                                  req_bank_reg;
  reg  [                RRM_BUF_W-1:0] req_buf_reg;

  // OFFER
  wire                                 offer_valid;
  wire                                 offer_take;
  wire [                RRM_CTX_W-1:0] offer_ctx;
  wire [                RRM_GEN_W-1:0] offer_gen;
  wire [             RRM_CW_COUNT-1:0] offer_mask;
  wire [                 RRM_PT_W-1:0] offer_pt;
  wire                                 offer_bank;
  wire [                RRM_BUF_W-1:0] offer_buf;

  // SLOT PHASES AND FIELDS
  wire [                    SLOTS-1:0] slot_collect;
  wire [                    SLOTS-1:0] slot_last;
  wire [                    SLOTS-1:0] slot_ready;
  wire [                    SLOTS-1:0] slot_read_owner;
  wire [                    SLOTS-1:0] slot_refine_wait;
  wire [                    SLOTS-1:0] slot_refining;
  wire [                    SLOTS-1:0] slot_pass;
  wire [      SLOTS*RRM_SLOTGEN_W-1:0] slot_gen;
  wire [          SLOTS*RRM_CTX_W-1:0] slot_ctx;
  wire [          SLOTS*RRM_GEN_W-1:0] slot_jgen;
  wire [       SLOTS*RRM_CW_IDX_W-1:0] slot_cw;
  wire [         SLOTS*RRM_STEP_W-1:0] slot_step;
  wire [SLOTS*`RRM_DEC_DEADLINE_W-1:0] slot_deadline;
  wire [          SLOTS*RRM_BUF_W-1:0] slot_buf;
  wire [           SLOTS*RRM_PT_W-1:0] slot_pt;
  wire [                    SLOTS-1:0] slot_bank;
  wire [              SLOTS*SLOTS-1:0] slot_group;
  wire [        SLOTS*RRM_SENSE_W-1:0] slot_senses;

  // COMBINER
  wire                                 pkt_end_valid;
  wire [               RRM_SLOT_W-1:0] pkt_end_slot;
  wire [            RRM_SLOTGEN_W-1:0] pkt_end_gen;
  wire                                 pkt_end_bad;
  wire [               RRM_STEP_W-1:0] pkt_end_step;
  wire                                 combine_rd_valid;
  wire [               RRM_SLOT_W-1:0] combine_rd_slot;
  wire [              LINE_ADDR_W-1:0] combine_rd_addr;
  wire [                    SLOTS-1:0] bank_wr_en;
  wire [              LINE_ADDR_W-1:0] bank_wr_addr;
  wire [                   LINE_W-1:0] bank_wr_data;

  // READOUT
  wire                                 ro_start_valid;
  wire [               RRM_SLOT_W-1:0] ro_start_slot;
  wire                                 ro_end_valid;
  wire [               RRM_SLOT_W-1:0] ro_end_slot;
  wire                                 readout_rd_valid;
  wire [               RRM_SLOT_W-1:0] readout_rd_slot;
  wire [              LINE_ADDR_W-1:0] readout_rd_addr;
  wire [                  TABLE_W-1:0] llr_table;

  // REFINEMENT
  wire                                 rf_pick_valid;
  wire [                    SLOTS-1:0] rf_pick_slots;
  wire                                 rf_done_valid;
  wire                                 rf_done_ready;
  wire [                    SLOTS-1:0] rf_done_slots;
  wire [                RRM_CTX_W-1:0] rf_done_ctx;
  wire [                RRM_GEN_W-1:0] rf_done_gen;
  wire                                 refine_rd_valid;
  wire [               RRM_SLOT_W-1:0] refine_rd_slot;
  wire [              LINE_ADDR_W-1:0] refine_rd_addr;
  wire                                 blend_valid;
  wire                                 blend_bank;
  wire [                 RRM_PT_W-1:0] blend_pt;
  wire [              RRM_SENSE_W-1:0] blend_bin;
  wire [                    LLR_W-1:0] blend_llr;

  // SLOT BANKS
  wire [                    SLOTS-1:0] bank_rd_en;
  wire [        SLOTS*LINE_ADDR_W-1:0] bank_rd_addr;
  wire [             SLOTS*LINE_W-1:0] bank_rd_data;

  // REQUEST REGISTER
  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
    end else begin
      req_valid_reg <= sreq_valid;
    end
  end

  always @(posedge clk) begin
    req_kind_reg <= sreq_kind;
    req_ctx_reg  <= sreq_ctx;
    req_gen_reg  <= sreq_gen;
    req_mask_reg <= sreq_mask;
    req_pass_reg <= sreq_pass;
    req_pt_reg   <= sreq_pt;
    req_bank_reg <= sreq_bank;
    req_buf_reg  <= sreq_buf;
  end

  // WAIT LIST
  rrm_soft_wait #(
      .CTX_COUNT(CTX_COUNT),
      .XOR_EN   (XOR_EN)
  ) u_wait (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_valid  (req_valid_reg),
      .req_kind   (req_kind_reg),
      .req_ctx    (req_ctx_reg),
      .req_gen    (req_gen_reg),
      .req_mask   (req_mask_reg),
      .req_pt     (req_pt_reg),
      .req_bank   (req_bank_reg),
      .req_buf    (req_buf_reg),
      .offer_valid(offer_valid),
      .offer_take (offer_take),
      .offer_ctx  (offer_ctx),
      .offer_gen  (offer_gen),
      .offer_mask (offer_mask),
      .offer_pt   (offer_pt),
      .offer_bank (offer_bank),
      .offer_buf  (offer_buf)
  );

  // SLOT TABLE
  rrm_soft_slots #(
      .CW_BITS(CW_BITS)
  ) u_slots (
      .clk               (clk),
      .rst_n             (rst_n),
      .req_valid         (req_valid_reg),
      .req_kind          (req_kind_reg),
      .req_ctx           (req_ctx_reg),
      .req_gen           (req_gen_reg),
      .req_pass          (req_pass_reg),
      .offer_valid       (offer_valid),
      .offer_take        (offer_take),
      .offer_ctx         (offer_ctx),
      .offer_gen         (offer_gen),
      .offer_mask        (offer_mask),
      .offer_pt          (offer_pt),
      .offer_bank        (offer_bank),
      .offer_buf         (offer_buf),
      .cfg_soft_senses   (cfg_soft_senses),
      .cfg_refine        (cfg_refine),
      .cfg_refine_timeout(cfg_refine_timeout),
      .cfg_dec_deadline  (cfg_dec_deadline),
      .usec_now          (usec_now),
      .usec_tick         (usec_tick),
      .pkt_end_valid     (pkt_end_valid),
      .pkt_end_slot      (pkt_end_slot),
      .pkt_end_gen       (pkt_end_gen),
      .pkt_end_bad       (pkt_end_bad),
      .pkt_end_step      (pkt_end_step),
      .ro_start_valid    (ro_start_valid),
      .ro_start_slot     (ro_start_slot),
      .ro_end_valid      (ro_end_valid),
      .ro_end_slot       (ro_end_slot),
      .rf_pick_valid     (rf_pick_valid),
      .rf_pick_slots     (rf_pick_slots),
      .rf_done_valid     (rf_done_valid),
      .rf_done_ready     (rf_done_ready),
      .rf_done_slots     (rf_done_slots),
      .rf_done_ctx       (rf_done_ctx),
      .rf_done_gen       (rf_done_gen),
      .slot_collect      (slot_collect),
      .slot_last         (slot_last),
      .slot_ready        (slot_ready),
      .slot_read_owner   (slot_read_owner),
      .slot_refine_wait  (slot_refine_wait),
      .slot_refining     (slot_refining),
      .slot_pass         (slot_pass),
      .slot_gen          (slot_gen),
      .slot_ctx          (slot_ctx),
      .slot_jgen         (slot_jgen),
      .slot_cw           (slot_cw),
      .slot_step         (slot_step),
      .slot_deadline     (slot_deadline),
      .slot_buf          (slot_buf),
      .slot_pt           (slot_pt),
      .slot_bank         (slot_bank),
      .slot_group        (slot_group),
      .slot_senses       (slot_senses),
      .sfev_valid        (sfev_valid),
      .sfev_ready        (sfev_ready),
      .sfev_ctx          (sfev_ctx),
      .sfev_gen          (sfev_gen),
      .sfev_kind         (sfev_kind),
      .sfev_slots        (sfev_slots),
      .sfev_slot_gens    (sfev_slot_gens),
      .sfev_failed       (sfev_failed),
      .sfev_deadline     (sfev_deadline),
      .sfev_senses       (sfev_senses),
      .cnt_refine_timeout(cnt_refine_timeout)
  );

  // COMBINER
  rrm_soft_combine #(
      .CW_BITS(CW_BITS)
  ) u_combine (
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
      .slot_senses      (slot_senses),
      .rd_valid         (combine_rd_valid),
      .rd_slot          (combine_rd_slot),
      .rd_addr          (combine_rd_addr),
      .rd_data          (bank_rd_data),
      .wr_en            (bank_wr_en),
      .wr_addr          (bank_wr_addr),
      .wr_data          (bank_wr_data),
      .pkt_end_valid    (pkt_end_valid),
      .pkt_end_slot     (pkt_end_slot),
      .pkt_end_gen      (pkt_end_gen),
      .pkt_end_bad      (pkt_end_bad),
      .pkt_end_step     (pkt_end_step),
      .cnt_stale_sense  (cnt_stale_sense),
      .cnt_bad_sense    (cnt_bad_sense),
      .sense_error_valid(sense_error_valid),
      .sense_error_ctx  (sense_error_ctx)
  );

  // READOUT
  rrm_soft_readout #(
      .CW_BITS(CW_BITS)
  ) u_readout (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_ready    (slot_ready),
      .slot_ctx      (slot_ctx),
      .slot_jgen     (slot_jgen),
      .slot_cw       (slot_cw),
      .slot_step     (slot_step),
      .slot_deadline (slot_deadline),
      .slot_buf      (slot_buf),
      .slot_pt       (slot_pt),
      .slot_bank     (slot_bank),
      .ro_start_valid(ro_start_valid),
      .ro_start_slot (ro_start_slot),
      .ro_end_valid  (ro_end_valid),
      .ro_end_slot   (ro_end_slot),
      .rd_valid      (readout_rd_valid),
      .rd_slot       (readout_rd_slot),
      .rd_addr       (readout_rd_addr),
      .rd_data       (bank_rd_data),
      .m_llr_tvalid  (m_llr_tvalid),
      .m_llr_tready  (m_llr_tready),
      .m_llr_tdata   (m_llr_tdata),
      .m_llr_tuser   (m_llr_tuser),
      .m_llr_tlast   (m_llr_tlast),
      .tbl_wr_valid  (tbl_wr_valid),
      .tbl_wr_bank   (tbl_wr_bank),
      .tbl_wr_addr   (tbl_wr_addr),
      .tbl_wr_data   (tbl_wr_data),
      .blend_valid   (blend_valid),
      .blend_bank    (blend_bank),
      .blend_pt      (blend_pt),
      .blend_bin     (blend_bin),
      .blend_llr     (blend_llr),
      .llr_table     (llr_table)
  );

  // REFINEMENT
  rrm_soft_refine #(
      .CW_BITS(CW_BITS)
  ) u_refine (
      .clk             (clk),
      .rst_n           (rst_n),
      .slot_refine_wait(slot_refine_wait),
      .slot_refining   (slot_refining),
      .slot_pass       (slot_pass),
      .slot_group      (slot_group),
      .slot_buf        (slot_buf),
      .slot_ctx        (slot_ctx),
      .slot_jgen       (slot_jgen),
      .slot_pt         (slot_pt),
      .slot_bank       (slot_bank),
      .rf_pick_valid   (rf_pick_valid),
      .rf_pick_slots   (rf_pick_slots),
      .rf_done_valid   (rf_done_valid),
      .rf_done_ready   (rf_done_ready),
      .rf_done_slots   (rf_done_slots),
      .rf_done_ctx     (rf_done_ctx),
      .rf_done_gen     (rf_done_gen),
      .rd_valid        (refine_rd_valid),
      .rd_slot         (refine_rd_slot),
      .rd_addr         (refine_rd_addr),
      .rd_data         (bank_rd_data),
      .axc0_arvalid    (axc0_arvalid),
      .axc0_arready    (axc0_arready),
      .axc0_araddr     (axc0_araddr),
      .axc0_arlen      (axc0_arlen),
      .axc0_rvalid     (axc0_rvalid),
      .axc0_rready     (axc0_rready),
      .axc0_rdata      (axc0_rdata),
      .axc0_rresp      (axc0_rresp),
      .axc0_rlast      (axc0_rlast),
      .llr_table       (llr_table),
      .blend_valid     (blend_valid),
      .blend_bank      (blend_bank),
      .blend_pt        (blend_pt),
      .blend_bin       (blend_bin),
      .blend_llr       (blend_llr),
      .cnt_axi_error   (cnt_axi_error)
  );

  // SLOT BANKS
  // Each bank's read port belongs to the readout while its slot is read out,
  // to refinement while it is refined, and to the combiner otherwise. A packet
  // for a slot in another phase is dropped, so the combiner never needs it then.
  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_bank
      assign bank_rd_en[g] = slot_read_owner[g] ? (readout_rd_valid && (readout_rd_slot == g)) :
          slot_refining[g] ? (refine_rd_valid && (refine_rd_slot == g)) :
          (combine_rd_valid && (combine_rd_slot == g));
      assign bank_rd_addr[LINE_ADDR_W*g+:LINE_ADDR_W] = slot_read_owner[g] ? readout_rd_addr :
          slot_refining[g] ? refine_rd_addr : combine_rd_addr;

      rrm_ram_1r1w #(
          .WIDTH(LINE_W),
          .DEPTH(LINES)
      ) u_bank (
          .clk    (clk),
          .rd_en  (bank_rd_en[g]),
          .rd_addr(bank_rd_addr[LINE_ADDR_W*g+:LINE_ADDR_W]),
          .rd_data(bank_rd_data[LINE_W*g+:LINE_W]),
          .wr_en  (bank_wr_en[g]),
          .wr_addr(bank_wr_addr),
          .wr_data(bank_wr_data)
      );
    end
  endgenerate

endmodule
