// Widths of ports and channel fields, as macros so that ANSI port lists can use them.
`ifndef RRM_WIDTHS_VH
`define RRM_WIDTHS_VH

// IDENTITY
`define RRM_TAG_W 8
`define RRM_CTX_W 9
`define RRM_GEN_W 4
`define RRM_SEQ_W 4
`define RRM_STEP_W 6
`define RRM_DIE_W 7
`define RRM_CHAN_W 4
`define RRM_CW_COUNT 4
`define RRM_CW_IDX_W 2
`define RRM_SLOT_W 3
`define RRM_SLOTGEN_W 4
`define RRM_SENSE_W 3
`define RRM_SLOTS_W 12
`define RRM_SLOT_GENS_W 16

// NAND ADDRESS
`define RRM_PLANE_W 2
`define RRM_BLOCK_W 14
`define RRM_WL_W 10
`define RRM_ZONE_W 2
`define RRM_PT_W 2
`define RRM_BUF_W 48

// OFFSETS AND DECODER FIELDS
`define RRM_LEVELS 15
`define RRM_OFS_W 7
`define RRM_OFFSETS_W 105
`define RRM_CORR_W 12
`define RRM_SYND_W 13
`define RRM_ONES_W 16
`define RRM_METRIC_W 16
`define RRM_FAILBITS_W 14
`define RRM_DISPARITY_W 18
`define RRM_CONF_W 4
`define RRM_BLKGEN_W 8
`define RRM_HC_OFS_W 8
`define RRM_HC_OFFSETS_W 120

// TEMPERATURE COMPENSATION
`define RRM_TEMP_W 8
`define RRM_TEMP_DELTA_W 9
`define RRM_TEMP_COEF_W 8
`define RRM_TEMP_TERMS_W 105

// TIME
`define RRM_USEC_W 20
`define RRM_USEC_PORT_W 16
`define RRM_BUDGET_W 16

// PORT AND CHANNEL ENCODINGS
`define RRM_REQ_W 128
`define RRM_CPL_W 128
`define RRM_CPL_STATUS_W 4
`define RRM_CPL_METHOD_W 3
`define RRM_CPL_READS_W 8
`define RRM_OP_W 128
`define RRM_OPU_W 32
`define RRM_OP_TYPE_W 3
`define RRM_OPST_W 128
`define RRM_SENSE_DATA_W 256
`define RRM_SNS_USER_W 16
`define RRM_LLR_DATA_W 256
`define RRM_LLR_USER_W 96
`define RRM_DEC_W 64
`define RRM_ERASE_W 24
`define RRM_DSC_W 111
`define RRM_STEP_RES_W 3
`define RRM_CLASS_W 3
`define RRM_DIE_CMD_W 2

// BUSES
`define RRM_AXI_ADDR_W 48
`define RRM_AXI_DATA_W 256
`define RRM_AXI_STRB_W 32
`define RRM_AXI_ID_W 4
`define RRM_AXI_LEN_W 8
`define RRM_APB_ADDR_W 16
`define RRM_APB_DATA_W 32

// REGISTER FIELDS
`define RRM_ZONE_REG_W 10
`define RRM_INTERP_T_W 4
`define RRM_USEC_DIV_W 10
`define RRM_IRQ_W 12
`define RRM_HEALTH_EVENT_W 64

// COMPLETION, SCHEDULER AND COMMAND FIELDS
`define RRM_CPL_PASS_W 4
`define RRM_OP_TIMEOUT_W 16
`define RRM_DEC_DEADLINE_W 16
`define RRM_HOST_BURST_W 8
`define RRM_FIRST_AGE_W 8
`define RRM_DRAIN_W 3
`define RRM_BYTE_W 8
`define RRM_SLOT_DESC_W 18
`define RRM_ROW_ADDR_W 28
`define RRM_COL_ADDR_W 16
`define RRM_LUN_W 3

// HISTORY CACHE LINES
`define RRM_HC_WAYS 8
`define RRM_HC_AGE_W 3
`define RRM_HC_TAG_WAY_W 25
`define RRM_HC_TAG_LINE_W 200
`define RRM_HC_LINE_W 224
`define RRM_HC_DATA_W 145
`define RRM_HC_GEN_ENTRIES 2048
`define RRM_HC_GEN_INDEX_W 11
`define RRM_HC_KEY_W 23

// REGISTER FILE AND HEALTH MONITOR
`define RRM_CNT_COUNT 27
`define RRM_CNT_VALUE_W 32
`define RRM_APB_STRB_W 4
`define RRM_APB_PROT_W 3
`define RRM_EVENT_LEVEL_W 7
`define RRM_HEALTH_DEPTH_W 8
`define RRM_EVENT_CODE_W 4
`define RRM_AXI_SIZE_W 3
`define RRM_AXI_BURST_W 2
`define RRM_AXI_RESP_W 2

// CHANNEL KINDS AND UNIT CONFIGURATION
`define RRM_VREC_KIND_W 2
`define RRM_VPROP_KIND_W 2
`define RRM_SREQ_KIND_W 2
`define RRM_SFEV_KIND_W 2
`define RRM_XREQ_KIND_W 1
`define RRM_XEV_KIND_W 1
`define RRM_VALLEY_PROBES_W 3
`define RRM_VALLEY_SPACING_W 4
`define RRM_VALLEY_STEER_W 3
`define RRM_VALLEY_JUMP_W 4
`define RRM_VALLEY_SAT_W 16
`define RRM_CW_COUNT_W 3
`define RRM_VALLEY_T_W 16
`define RRM_SOFT_SENSES_W 3
`define RRM_REFINE_TIMEOUT_W 16

`endif
