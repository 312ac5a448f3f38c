// Shared widths, field positions and encodings, included inside each module body and so without a guard.
`include "rrm_widths.vh"

// IDENTITY WIDTHS
localparam integer RRM_TAG_W = `RRM_TAG_W;
localparam integer RRM_CTX_W = `RRM_CTX_W;
localparam integer RRM_GEN_W = `RRM_GEN_W;
localparam integer RRM_SEQ_W = `RRM_SEQ_W;
localparam integer RRM_STEP_W = `RRM_STEP_W;
localparam integer RRM_DIE_W = `RRM_DIE_W;
localparam integer RRM_CHAN_W = `RRM_CHAN_W;
localparam integer RRM_CW_COUNT = `RRM_CW_COUNT;
localparam integer RRM_CW_IDX_W = `RRM_CW_IDX_W;
localparam integer RRM_SLOT_W = `RRM_SLOT_W;
localparam integer RRM_SLOTGEN_W = `RRM_SLOTGEN_W;
localparam integer RRM_SENSE_W = `RRM_SENSE_W;
localparam integer RRM_SENSE_MAX = 5;
localparam integer RRM_MEMBER_CTX = 16;
localparam [8:0] RRM_CTX_NONE = 9'h1FF;

// NAND ADDRESS WIDTHS
localparam integer RRM_PLANE_W = `RRM_PLANE_W;
localparam integer RRM_BLOCK_W = `RRM_BLOCK_W;
localparam integer RRM_WL_W = `RRM_WL_W;
localparam integer RRM_ZONE_W = `RRM_ZONE_W;
localparam integer RRM_PT_W = `RRM_PT_W;
localparam integer RRM_PT_COUNT = 4;
localparam integer RRM_KEY_W = RRM_DIE_W + RRM_BLOCK_W + RRM_ZONE_W;
localparam integer RRM_BUF_W = `RRM_BUF_W;

// READ OFFSETS
localparam integer RRM_LEVELS = `RRM_LEVELS;
localparam integer RRM_LEVEL_IDX_W = 4;
localparam integer RRM_OFS_W = `RRM_OFS_W;
localparam integer RRM_OFFSETS_W = `RRM_OFFSETS_W;
localparam integer RRM_OFS_MIN = -64;
localparam integer RRM_OFS_MAX = 63;
localparam integer RRM_HC_OFS_W = `RRM_HC_OFS_W;  // cache levels, at the reference temperature
localparam integer RRM_HC_OFFSETS_W = `RRM_HC_OFFSETS_W;

// TEMPERATURE COMPENSATION
localparam integer RRM_TEMP_W = `RRM_TEMP_W;
localparam integer RRM_TEMP_DELTA_W = `RRM_TEMP_DELTA_W;
localparam integer RRM_TEMP_COEF_W = `RRM_TEMP_COEF_W;
localparam integer RRM_TEMP_COEF_FRAC_W = 6;  // 1/64 DAC step per degree
localparam integer RRM_TEMP_TERMS_W = `RRM_TEMP_TERMS_W;  // a 7-bit term per level

// DECODER RESULT FIELDS
localparam integer RRM_CORR_W = `RRM_CORR_W;
localparam integer RRM_SYND_W = `RRM_SYND_W;
localparam integer RRM_ONES_W = `RRM_ONES_W;
localparam integer RRM_METRIC_W = `RRM_METRIC_W;
localparam integer RRM_CONF_W = `RRM_CONF_W;
localparam integer RRM_BLKGEN_W = `RRM_BLKGEN_W;

// TIME
localparam integer RRM_USEC_W = `RRM_USEC_W;
localparam integer RRM_USEC_PORT_W = `RRM_USEC_PORT_W;
localparam integer RRM_BUDGET_W = `RRM_BUDGET_W;
localparam integer RRM_DECODE_GUARD_US = 2;

// S_REQ TDATA
localparam integer RRM_REQ_W = `RRM_REQ_W;
localparam integer RRM_REQ_TAG_LSB = 0;
localparam integer RRM_REQ_KIND_LSB = 8;
localparam integer RRM_REQ_KIND_W = 2;
localparam integer RRM_REQ_HOST_BIT = 10;
localparam integer RRM_REQ_DIE_LSB = 16;
localparam integer RRM_REQ_PLANE_LSB = 24;
localparam integer RRM_REQ_PT_LSB = 26;
localparam integer RRM_REQ_CWMASK_LSB = 28;
localparam integer RRM_REQ_BLOCK_LSB = 32;
localparam integer RRM_REQ_WL_LSB = 48;
localparam integer RRM_REQ_BUDGET_LSB = 64;
localparam integer RRM_REQ_BUF_LSB = 80;

localparam [1:0] RRM_KIND_READ = 2'd0;
localparam [1:0] RRM_KIND_ABORT = 2'd1;

// M_CPL TDATA
localparam integer RRM_CPL_W = `RRM_CPL_W;
localparam integer RRM_CPL_TAG_LSB = 0;
localparam integer RRM_CPL_STATUS_LSB = 8;
localparam integer RRM_CPL_STATUS_W = `RRM_CPL_STATUS_W;
localparam integer RRM_CPL_PASS_LSB = 12;
localparam integer RRM_CPL_METHOD_LSB = 16;
localparam integer RRM_CPL_METHOD_W = `RRM_CPL_METHOD_W;
localparam integer RRM_CPL_HIT_BIT = 19;
localparam integer RRM_CPL_CLAMP_BIT = 20;
localparam integer RRM_CPL_UNTRUSTED_BIT = 21;
localparam integer RRM_CPL_READS_LSB = 24;
localparam integer RRM_CPL_READS_W = `RRM_CPL_READS_W;
localparam integer RRM_CPL_STEP_LSB = 32;

localparam [3:0] RRM_ST_OK = 4'd0;
localparam [3:0] RRM_ST_UNCORRECTABLE = 4'd1;
localparam [3:0] RRM_ST_ERASED = 4'd2;
localparam [3:0] RRM_ST_PROGRAM_INTERRUPTED = 4'd3;
localparam [3:0] RRM_ST_ABORTED = 4'd4;
localparam [3:0] RRM_ST_OP_TIMEOUT = 4'd5;
localparam [3:0] RRM_ST_OP_ERROR = 4'd6;
localparam [3:0] RRM_ST_DEADLINE = 4'd7;
localparam [3:0] RRM_ST_BUS_ERROR = 4'd8;

localparam [2:0] RRM_METHOD_FIRST = 3'd0;
localparam [2:0] RRM_METHOD_DEFAULT = 3'd1;
localparam [2:0] RRM_METHOD_TABLE = 3'd2;
localparam [2:0] RRM_METHOD_VALLEY = 3'd3;
localparam [2:0] RRM_METHOD_SOFT = 3'd4;
localparam [2:0] RRM_METHOD_XOR = 3'd5;
localparam [2:0] RRM_METHOD_NONE = 3'd7;

// M_OP TUSER HEADER
localparam integer RRM_OPU_W = `RRM_OPU_W;
localparam integer RRM_OPU_CTX_LSB = 0;
localparam integer RRM_OPU_GEN_LSB = 9;
localparam integer RRM_OPU_SEQ_LSB = 13;
localparam integer RRM_OPU_TYPE_LSB = 17;
localparam integer RRM_OPU_DIE_LSB = 20;
localparam integer RRM_OPU_PLANE_LSB = 27;
localparam integer RRM_OP_TYPE_W = `RRM_OP_TYPE_W;

localparam [2:0] RRM_OP_SET_OFFSETS = 3'd0;
localparam [2:0] RRM_OP_READ = 3'd1;
localparam [2:0] RRM_OP_SENSE = 3'd2;
localparam [2:0] RRM_OP_DATA_OUT = 3'd3;
localparam [2:0] RRM_OP_RESTORE = 3'd4;
localparam [2:0] RRM_OP_PLANE_READ = 3'd5;

// M_OP TDATA
localparam integer RRM_OP_W = `RRM_OP_W;
localparam integer RRM_OP_SLOTS = 16;
localparam integer RRM_OP_BEAT0_SLOTS = 12;
localparam integer RRM_OP_COUNT_LSB = 96;
localparam integer RRM_OP_COUNT_W = 5;
localparam integer RRM_OP_DO_MASK_LSB = 32;
localparam integer RRM_OP_DO_SYN_LSB = 36;
localparam integer RRM_OP_DO_SOFT_BIT = 40;
localparam integer RRM_OP_DO_SLOT_LSB = 41;
localparam integer RRM_OP_DO_SLOTGEN_LSB = 44;
localparam integer RRM_OP_DO_SENSE_LSB = 48;
localparam integer RRM_OP_DO_STEP_LSB = 51;
localparam integer RRM_OP_DO_BUF_LSB = 64;
localparam integer RRM_OP_DO_DEADLINE_LSB = 112;

// S_OPST TDATA
localparam integer RRM_OPST_W = `RRM_OPST_W;
localparam integer RRM_OPST_CTX_LSB = 0;
localparam integer RRM_OPST_GEN_LSB = 9;
localparam integer RRM_OPST_SEQ_LSB = 13;
localparam integer RRM_OPST_TYPE_LSB = 17;
localparam integer RRM_OPST_DIE_LSB = 20;
localparam integer RRM_OPST_RESULT_LSB = 27;
localparam integer RRM_OPST_RESULT_W = 2;
localparam integer RRM_OPST_CHECK_LSB = 32;
localparam [7:0] RRM_CHECK_POLY = 8'h07;

localparam [1:0] RRM_OPST_OK = 2'd0;
localparam [1:0] RRM_OPST_FAIL = 2'd1;

// S_SENSE TUSER
localparam integer RRM_SENSE_DATA_W = `RRM_SENSE_DATA_W;
localparam integer RRM_SNS_USER_W = `RRM_SNS_USER_W;
localparam integer RRM_SNS_SLOT_LSB = 0;
localparam integer RRM_SNS_SLOTGEN_LSB = 3;
localparam integer RRM_SNS_STEP_LSB = 7;
localparam integer RRM_SNS_SENSE_LSB = 13;

// M_LLR TUSER
localparam integer RRM_LLR_DATA_W = `RRM_LLR_DATA_W;
localparam integer RRM_LLR_USER_W = `RRM_LLR_USER_W;
localparam integer RRM_LLR_CTX_LSB = 0;
localparam integer RRM_LLR_GEN_LSB = 9;
localparam integer RRM_LLR_STEP_LSB = 13;
localparam integer RRM_LLR_CW_LSB = 19;
localparam integer RRM_LLR_DEADLINE_LSB = 21;
localparam integer RRM_LLR_BUF_LSB = 37;

// S_HDEC AND S_SDEC
localparam integer RRM_DEC_W = `RRM_DEC_W;
localparam integer RRM_DEC_CTX_LSB = 0;
localparam integer RRM_DEC_GEN_LSB = 9;
localparam integer RRM_DEC_STEP_LSB = 13;
localparam integer RRM_DEC_CW_LSB = 19;
localparam integer RRM_DEC_PASS_BIT = 21;
localparam integer RRM_DEC_CORR_LSB = 22;
localparam integer RRM_DEC_SYND_LSB = 34;
localparam integer RRM_DEC_ONES_LSB = 47;
localparam integer RRM_DEC_SYNONLY_BIT = 63;

// S_ERASE
localparam integer RRM_ERASE_W = `RRM_ERASE_W;
localparam integer RRM_ERASE_DIE_LSB = 0;
localparam integer RRM_ERASE_BLOCK_LSB = 7;

// AXI4 BUFFER PORT
localparam integer RRM_AXI_ADDR_W = `RRM_AXI_ADDR_W;
localparam integer RRM_AXI_DATA_W = `RRM_AXI_DATA_W;
localparam integer RRM_AXI_ID_W = `RRM_AXI_ID_W;

// APB
localparam integer RRM_APB_ADDR_W = `RRM_APB_ADDR_W;

// STATIC DESCRIPTOR
localparam integer RRM_DSC_DIE_LSB = 0;
localparam integer RRM_DSC_PLANE_LSB = 7;
localparam integer RRM_DSC_BLOCK_LSB = 9;
localparam integer RRM_DSC_WL_LSB = 23;
localparam integer RRM_DSC_ZONE_LSB = 33;
localparam integer RRM_DSC_PT_LSB = 35;
localparam integer RRM_DSC_CWMASK_LSB = 37;
localparam integer RRM_DSC_HOST_BIT = 41;
localparam integer RRM_DSC_BANK_BIT = 42;
localparam integer RRM_DSC_DEADLINE_LSB = 43;
localparam integer RRM_DSC_BUF_LSB = 63;
localparam integer RRM_DSC_W = `RRM_DSC_W;

// DIE STEP RESULTS (SCHEDULER TO POLICY)
localparam integer RRM_STEP_RES_W = `RRM_STEP_RES_W;
localparam [2:0] RRM_STEP_DONE = 3'd0;
localparam [2:0] RRM_STEP_OP_TIMEOUT = 3'd1;
localparam [2:0] RRM_STEP_OP_ERROR = 3'd2;
localparam [2:0] RRM_STEP_TAINTED = 3'd3;
localparam [2:0] RRM_STEP_REMOVED = 3'd4;
localparam [2:0] RRM_STEP_NOT_QUEUED = 3'd5;

// DECODE CLASSES (DECODER ARBITER TO POLICY)
localparam integer RRM_CLASS_W = `RRM_CLASS_W;
localparam [2:0] RRM_CLASS_PASS = 3'd0;
localparam [2:0] RRM_CLASS_FAIL = 3'd1;
localparam [2:0] RRM_CLASS_UNTRUSTED = 3'd2;
localparam [2:0] RRM_CLASS_ERASED = 3'd3;
localparam [2:0] RRM_CLASS_PROGRAM_INTERRUPTED = 3'd4;

// TIMER EVENTS (CONTEXT SWEEP TO POLICY)
localparam [0:0] RRM_TIMER_DEADLINE = 1'b0;
localparam [0:0] RRM_TIMER_DECODE = 1'b1;

// DIE COMMANDS
localparam [1:0] RRM_DIE_CMD_INVALIDATE = 2'd1;
localparam [1:0] RRM_DIE_CMD_RESTORE = 2'd2;
localparam [1:0] RRM_DIE_CMD_RELEASE = 2'd3;

// TEMPLATES
localparam integer RRM_TPL_COUNT = 8;
localparam integer RRM_TPL_IDX_W = 3;
localparam integer RRM_TPL_SET_BASE = 0;
localparam integer RRM_TPL_READ = 4;
localparam integer RRM_TPL_SENSE = 5;
localparam integer RRM_TPL_DATA_OUT = 6;
localparam integer RRM_TPL_RESTORE = 7;
localparam integer RRM_SLOT_DESC_W = 18;
localparam integer RRM_SLOT_VALUE_LSB = 0;
localparam integer RRM_SLOT_KIND_LSB = 8;
localparam integer RRM_SLOT_KIND_W = 3;
localparam integer RRM_SLOT_ENC_BIT = 11;
localparam integer RRM_SLOT_WIDTH_LSB = 12;
localparam integer RRM_SLOT_SHIFT_LSB = 15;

localparam [2:0] RRM_SLOT_CONST = 3'd0;
localparam [2:0] RRM_SLOT_ADDR = 3'd1;
localparam [2:0] RRM_SLOT_LEVEL = 3'd2;
localparam [2:0] RRM_SLOT_DELTA = 3'd3;

localparam [2:0] RRM_ADDR_ROW0 = 3'd0;
localparam [2:0] RRM_ADDR_ROW1 = 3'd1;
localparam [2:0] RRM_ADDR_ROW2 = 3'd2;
localparam [2:0] RRM_ADDR_ROW3 = 3'd3;
localparam [2:0] RRM_ADDR_COL0 = 3'd4;
localparam [2:0] RRM_ADDR_COL1 = 3'd5;
localparam [2:0] RRM_ADDR_LUN = 3'd6;
localparam [2:0] RRM_ADDR_PLANE = 3'd7;

// REGISTER MAP (BYTE OFFSETS)
localparam [15:0] RRM_REG_ID = 16'h0000;
localparam [15:0] RRM_REG_BUILD = 16'h0004;
localparam [15:0] RRM_REG_CTRL = 16'h0008;
localparam [15:0] RRM_REG_BANK = 16'h000C;
localparam [15:0] RRM_REG_STEP_BUDGET = 16'h0010;
localparam [15:0] RRM_REG_TIME_BUDGET = 16'h0014;
localparam [15:0] RRM_REG_OP_TIMEOUT = 16'h0018;
localparam [15:0] RRM_REG_DEC_DEADLINE = 16'h001C;
localparam [15:0] RRM_REG_TRUST = 16'h0020;
localparam [15:0] RRM_REG_ERASED_ONES = 16'h0024;
localparam [15:0] RRM_REG_PI_ONES = 16'h0028;
localparam [15:0] RRM_REG_SCHED = 16'h002C;
localparam [15:0] RRM_REG_ZONE0 = 16'h0030;
localparam [15:0] RRM_REG_ZONE1 = 16'h0034;
localparam [15:0] RRM_REG_ZONE2 = 16'h0038;
localparam [15:0] RRM_REG_USEC_DIV = 16'h003C;
localparam [15:0] RRM_REG_IRQ_STATUS = 16'h0040;
localparam [15:0] RRM_REG_IRQ_ENABLE = 16'h0044;
localparam [15:0] RRM_REG_DIE_CMD = 16'h0048;
localparam [15:0] RRM_REG_STATUS = 16'h004C;
localparam [15:0] RRM_REG_VERSION = 16'h0064;
localparam [15:0] RRM_REG_COUNTER_BASE = 16'h0080;
localparam [15:0] RRM_REG_TABLE_BASE = 16'h4000;
localparam [15:0] RRM_REG_TABLE_END = 16'h5FFF;

localparam [31:0] RRM_ID_VALUE = 32'h52524D01;
localparam [31:0] RRM_VERSION_VALUE = 32'h00000103;  // release 1.3

// TABLE WINDOW (BYTE OFFSETS IN THE SHADOW BANK)
localparam [15:0] RRM_TBL_RETRY = 16'h4000;
localparam [15:0] RRM_TBL_RETRY_LEN = 16'h5000;
localparam [15:0] RRM_TBL_LEVEL_MAP = 16'h5040;
localparam [15:0] RRM_TBL_TEMPLATE = 16'h5200;
localparam [15:0] RRM_TBL_TEMPLATE_LEN = 16'h5400;
localparam [15:0] RRM_TBL_LLR = 16'h5500;
localparam [15:0] RRM_TBL_SENSE_DELTA = 16'h5580;
localparam integer RRM_RETRY_STEPS = 48;
localparam integer RRM_RETRY_STEP_IDX_W = 6;

localparam integer RRM_LMAP_PT_LSB = 0;
localparam integer RRM_LMAP_POLARITY_BIT = 2;
localparam integer RRM_LMAP_MIN_LSB = 8;
localparam integer RRM_LMAP_MAX_LSB = 16;
localparam integer RRM_LMAP_WEIGHT_LSB = 24;
localparam integer RRM_LMAP_WEIGHT_W = 7;  // signed, 3 fraction bits

// COUNTERS
localparam integer RRM_CNT_REQUESTS = 0;
localparam integer RRM_CNT_COMPLETIONS = 1;
localparam integer RRM_CNT_DUP_TAG = 2;
localparam integer RRM_CNT_BAD_REQ = 3;
localparam integer RRM_CNT_STALE_STATUS = 4;
localparam integer RRM_CNT_CORRUPT_STATUS = 5;
localparam integer RRM_CNT_OP_TIMEOUT = 6;
localparam integer RRM_CNT_OP_ERROR = 7;
localparam integer RRM_CNT_STALE_DECODE = 8;
localparam integer RRM_CNT_UNTRUSTED = 9;
localparam integer RRM_CNT_PARITY = 10;
localparam integer RRM_CNT_CLAMP = 11;
localparam integer RRM_CNT_HIT = 12;
localparam integer RRM_CNT_MISS = 13;
localparam integer RRM_CNT_UPDATE_DROP = 14;
localparam integer RRM_CNT_STALE_SENSE = 15;
localparam integer RRM_CNT_COUNT = `RRM_CNT_COUNT;

// INTERRUPT BITS
localparam integer RRM_IRQ_DUP_TAG = 0;
localparam integer RRM_IRQ_OP_TIMEOUT = 1;
localparam integer RRM_IRQ_CORRUPT_STATUS = 2;
localparam integer RRM_IRQ_PARITY = 3;
localparam integer RRM_IRQ_OP_ERROR = 4;
localparam integer RRM_IRQ_UNTRUSTED = 5;
localparam integer RRM_IRQ_BAD_REQ = 6;
localparam integer RRM_IRQ_HEALTH = 7;
localparam integer RRM_IRQ_W = `RRM_IRQ_W;


// VALLEY RECORDS (POLICY TO VALLEY TRACKER)
localparam integer RRM_VREC_KIND_W = `RRM_VREC_KIND_W;
localparam [1:0] RRM_VREC_STEP = 2'd0;
localparam [1:0] RRM_VREC_START = 2'd1;
localparam [1:0] RRM_VREC_PROBE = 2'd2;

// VALLEY PROPOSALS (VALLEY TRACKER TO POLICY)
localparam integer RRM_VPROP_KIND_W = `RRM_VPROP_KIND_W;
localparam [1:0] RRM_VPROP_PROBE = 2'd0;
localparam [1:0] RRM_VPROP_FINAL = 2'd1;
localparam [1:0] RRM_VPROP_NONE = 2'd2;

// VALLEY TRACKER ACTIONS (JOB PIPELINE TO FIT ENGINE)
localparam integer RRM_VACT_TYPE_W = 3;
localparam [2:0] RRM_VACT_PROBE = 3'd0;
localparam [2:0] RRM_VACT_FIT = 3'd1;
localparam [2:0] RRM_VACT_FALLBACK = 3'd2;
localparam [2:0] RRM_VACT_ORPHAN = 3'd3;
localparam [2:0] RRM_VACT_STEER = 3'd4;
localparam integer RRM_VPOS_W = 4;  // probe position in spacings, -5 to 5
localparam integer RRM_VACT_CTX = 0;
localparam integer RRM_VACT_GEN = RRM_VACT_CTX + RRM_CTX_W;
localparam integer RRM_VACT_TYPE = RRM_VACT_GEN + RRM_GEN_W;
localparam integer RRM_VACT_PT = RRM_VACT_TYPE + RRM_VACT_TYPE_W;
localparam integer RRM_VACT_BANK = RRM_VACT_PT + RRM_PT_W;
localparam integer RRM_VACT_SPACING = RRM_VACT_BANK + 1;
localparam integer RRM_VACT_POS = RRM_VACT_SPACING + `RRM_VALLEY_SPACING_W;
localparam integer RRM_VACT_LO = RRM_VACT_POS + RRM_VPOS_W;
localparam integer RRM_VACT_MMINUS = RRM_VACT_LO + RRM_VPOS_W;
localparam integer RRM_VACT_MCENTRE = RRM_VACT_MMINUS + RRM_METRIC_W;
localparam integer RRM_VACT_MPLUS = RRM_VACT_MCENTRE + RRM_METRIC_W;
localparam integer RRM_VACT_BASE = RRM_VACT_MPLUS + RRM_METRIC_W;
localparam integer RRM_VACT_MIN = RRM_VACT_BASE + RRM_OFFSETS_W;
localparam integer RRM_VACT_FIRST = RRM_VACT_MIN + RRM_OFFSETS_W;  // position from the flank side
localparam integer RRM_VACT_SIDE = RRM_VACT_FIRST + 1;
localparam integer RRM_VACT_DIRECT = RRM_VACT_SIDE + 1;  // first jump, no secant
localparam integer RRM_VACT_JUMP = RRM_VACT_DIRECT + 1;
localparam integer RRM_VACT_T = RRM_VACT_JUMP + `RRM_VALLEY_JUMP_W;
localparam integer RRM_VACT_D = RRM_VACT_T + `RRM_VALLEY_T_W;
localparam integer RRM_VACT_T_PREV = RRM_VACT_D + `RRM_DISPARITY_W;
localparam integer RRM_VACT_D_PREV = RRM_VACT_T_PREV + `RRM_VALLEY_T_W;
localparam integer RRM_VACT_BPOS = RRM_VACT_D_PREV + `RRM_DISPARITY_W;
localparam integer RRM_VACT_BPOS_V = RRM_VACT_BPOS + `RRM_VALLEY_T_W;
localparam integer RRM_VACT_BNEG = RRM_VACT_BPOS_V + 1;
localparam integer RRM_VACT_BNEG_V = RRM_VACT_BNEG + `RRM_VALLEY_T_W;
localparam integer RRM_VACT_LAST = RRM_VACT_BNEG_V + 1;
localparam integer RRM_VACT_W = RRM_VACT_LAST + RRM_OFFSETS_W;

// SOFT REQUESTS (POLICY TO SOFT PATH)
localparam integer RRM_SREQ_KIND_W = `RRM_SREQ_KIND_W;
localparam [1:0] RRM_SREQ_ASK = 2'd0;
localparam [1:0] RRM_SREQ_RELEASE = 2'd1;
localparam [1:0] RRM_SREQ_REFINE = 2'd2;

// SOFT EVENTS (SOFT PATH TO POLICY)
localparam integer RRM_SFEV_KIND_W = `RRM_SFEV_KIND_W;
localparam [1:0] RRM_SFEV_GRANT = 2'd0;
localparam [1:0] RRM_SFEV_READOUT = 2'd1;
localparam [1:0] RRM_SFEV_RELEASED = 2'd2;

// XOR REQUESTS (POLICY TO XOR RECOVERY)
localparam integer RRM_XREQ_KIND_W = `RRM_XREQ_KIND_W;
localparam [0:0] RRM_XREQ_START = 1'b0;
localparam [0:0] RRM_XREQ_ABORT = 1'b1;

// XOR EVENTS (XOR RECOVERY TO POLICY)
localparam integer RRM_XEV_KIND_W = `RRM_XEV_KIND_W;
localparam [0:0] RRM_XEV_GRANT = 1'b0;
localparam [0:0] RRM_XEV_DONE = 1'b1;

// REGISTERS OF THE SOFT PATH, VALLEY, XOR AND HEALTH UNITS
localparam [15:0] RRM_REG_SOFT_CFG = 16'h0050;
localparam [15:0] RRM_REG_VALLEY_CFG = 16'h0054;
localparam [15:0] RRM_REG_XOR_SCRATCH_LO = 16'h0058;
localparam [15:0] RRM_REG_XOR_SCRATCH_HI = 16'h005C;
localparam [15:0] RRM_REG_VALLEY_SAT = 16'h0060;
localparam [15:0] RRM_REG_WL_LAST = 16'h0068;
localparam [15:0] RRM_REG_INTERP_CFG = 16'h006C;
localparam [15:0] RRM_REG_EVENT_STATUS = 16'h0070;
localparam [15:0] RRM_REG_EVENT_LO = 16'h0074;
localparam [15:0] RRM_REG_EVENT_HI = 16'h0078;
localparam [15:0] RRM_REG_TEMP_CFG = 16'h007C;
localparam [15:0] RRM_REG_DIE_TEMP = 16'h0100;
localparam [15:0] RRM_REG_DIE_TEMP_END = 16'h017F;
localparam integer RRM_DIE_TEMP_WORDS = 32;
localparam [31:0] RRM_TEMP_CFG_RESET = 32'h00001900;
localparam [7:0] RRM_DIE_TEMP_RESET = 8'd25;
localparam integer RRM_TEMP_ENABLE_BIT = 0;
localparam integer RRM_TEMP_REF_LSB = 8;
localparam [15:0] RRM_TBL_TEMP_COEF = 16'h5D00;
localparam [31:0] RRM_SOFT_CFG_RESET = 32'h00320105;
localparam [31:0] RRM_VALLEY_CFG_RESET = 32'h00000123;
localparam [31:0] RRM_VALLEY_SAT_RESET = 32'h0000FFFF;
localparam [31:0] RRM_WL_LAST_RESET = 32'h000003FF;
localparam [31:0] RRM_INTERP_CFG_RESET = 32'h00000200;
localparam integer RRM_INTERP_ENABLE_BIT = 0;
localparam integer RRM_INTERP_EDGE_BIT = 1;
localparam integer RRM_INTERP_MIN_CONF_LSB = 8;
localparam integer RRM_INTERP_T_W = `RRM_INTERP_T_W;
localparam integer RRM_SOFT_SENSES_LSB = 0;
localparam integer RRM_SOFT_REFINE_BIT = 8;
localparam integer RRM_SOFT_TIMEOUT_LSB = 16;
localparam integer RRM_VALLEY_PROBES_LSB = 0;
localparam integer RRM_VALLEY_SPACING_LSB = 4;
localparam integer RRM_VALLEY_SPACING_W = `RRM_VALLEY_SPACING_W;
localparam integer RRM_VALLEY_ENABLE_BIT = 8;
localparam integer RRM_VALLEY_STEER_LSB = 12;
localparam integer RRM_VALLEY_STEER_W = `RRM_VALLEY_STEER_W;
localparam integer RRM_VALLEY_FIRST_JUMP_LSB = 16;
localparam integer RRM_VALLEY_MAX_JUMP_LSB = 24;
localparam integer RRM_VALLEY_JUMP_W = `RRM_VALLEY_JUMP_W;
localparam integer RRM_VALLEY_SAT_W = `RRM_VALLEY_SAT_W;
localparam integer RRM_VALLEY_T_W = `RRM_VALLEY_T_W;
localparam integer RRM_CW_COUNT_W = `RRM_CW_COUNT_W;

localparam [15:0] RRM_TBL_DIE_GROUP = 16'h5600;
localparam [15:0] RRM_TBL_GROUP_MEMBER = 16'h5800;
localparam [15:0] RRM_TBL_HEALTH = 16'h5C00;
localparam integer RRM_GROUP_W = 4;
localparam integer RRM_GROUP_VALID_BIT = 8;
localparam integer RRM_GROUP_MEMBERS = 16;
localparam integer RRM_HEALTH_DEPTH_W = 8;
localparam integer RRM_HEALTH_CONF_LSB = 8;

localparam integer RRM_CNT_BAD_SENSE = 16;
localparam integer RRM_CNT_REFINE_TIMEOUT = 17;
localparam integer RRM_CNT_AXI_ERROR = 18;
localparam integer RRM_CNT_EVENT_OVERFLOW = 19;
localparam integer RRM_CNT_REFRESH = 20;
localparam integer RRM_CNT_VALLEY = 21;
localparam integer RRM_CNT_SOFT = 22;
localparam integer RRM_CNT_XOR = 23;
localparam integer RRM_CNT_MEMBER_HIT = 24;
localparam integer RRM_CNT_MEMBER_MISS = 25;
localparam integer RRM_CNT_PRED_CLAMP = 26;
localparam integer RRM_CNT_PLANE_OPS = 27;
localparam integer RRM_CNT_PLANE_SINGLE = 28;

// MULTI-PLANE READS
localparam integer RRM_PLANES = `RRM_PLANES;
localparam integer RRM_GRP_SLOTS = `RRM_GRP_SLOTS;
localparam integer RRM_GRP_W = `RRM_GRP_W;
localparam integer RRM_GRP_MEMBERS = `RRM_GRP_MEMBERS;
localparam integer RRM_GRP_PLACE_W = `RRM_GRP_PLACE_W;
localparam integer RRM_PLANE_GAP_W = `RRM_PLANE_GAP_W;
localparam [15:0] RRM_REG_PLANE_CFG = 16'h0180;
localparam [31:0] RRM_PLANE_CFG_RESET = 32'h00001000;
localparam integer RRM_PLANE_INDEPENDENT_BIT = 0;
localparam integer RRM_PLANE_GAP_LSB = 8;
localparam [15:0] RRM_TBL_PLANE_TEMPLATE = 16'h5E00;
localparam [15:0] RRM_TBL_PLANE_TEMPLATE_LEN = 16'h5E40;

localparam integer RRM_IRQ_EVENT_OVERFLOW = 8;
localparam integer RRM_IRQ_SENSE_ERROR = 9;
localparam integer RRM_IRQ_AXI_ERROR = 10;
localparam integer RRM_IRQ_REFINE_TIMEOUT = 11;

// HEALTH EVENT ENTRY
localparam integer RRM_EV_CODE_LSB = 0;
localparam integer RRM_EV_CODE_W = 4;
localparam integer RRM_EV_DIE_LSB = 4;
localparam integer RRM_EV_BLOCK_LSB = 11;
localparam integer RRM_EV_CTX_LSB = 25;
localparam integer RRM_EV_STATUS_LSB = 34;
localparam integer RRM_EV_READS_LSB = 38;
localparam integer RRM_EV_DIE_UNKNOWN_BIT = 46;
localparam integer RRM_EV_ZONE_LSB = 47;
localparam [3:0] RRM_EV_REFRESH = 4'd1;
localparam [3:0] RRM_EV_OP_TIMEOUT = 4'd2;
localparam [3:0] RRM_EV_OP_ERROR = 4'd3;
localparam [3:0] RRM_EV_CORRUPT_STATUS = 4'd4;
localparam [3:0] RRM_EV_PARITY = 4'd5;
localparam [3:0] RRM_EV_CLAMP = 4'd6;
localparam [3:0] RRM_EV_UNTRUSTED = 4'd7;
localparam [3:0] RRM_EV_UNCORRECTABLE = 4'd8;
localparam [3:0] RRM_EV_SENSE_ERROR = 4'd9;
localparam [3:0] RRM_EV_BUS_ERROR = 4'd10;
localparam integer RRM_EVENT_DEPTH = 64;
