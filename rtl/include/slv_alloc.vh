// every module includes the whole set and uses a subset
/* verilator lint_off UNUSEDPARAM */
// one allocation entry as held in the pending and active tables
localparam SLV_AE_VALID_LSB = 0;
localparam SLV_AE_RNTI_LSB = 1;
localparam SLV_AE_START_PRB_LSB = SLV_AE_RNTI_LSB + SLV_RNTI_W;
localparam SLV_AE_PRB_COUNT_LSB = SLV_AE_START_PRB_LSB + SLV_PRB_W;
localparam SLV_AE_START_SYM_LSB = SLV_AE_PRB_COUNT_LSB + SLV_PRB_W;
localparam SLV_AE_SYM_COUNT_LSB = SLV_AE_START_SYM_LSB + SLV_SYM_W;
localparam SLV_AE_DMRS_MASK_LSB = SLV_AE_SYM_COUNT_LSB + SLV_SYM_W;
localparam SLV_AE_DMRS_MODE_LSB = SLV_AE_DMRS_MASK_LSB + SLV_NUM_SYM;
localparam SLV_AE_LAYERS_LSB = SLV_AE_DMRS_MODE_LSB + SLV_DMRS_MODE_W;
localparam SLV_AE_MOD_LSB = SLV_AE_LAYERS_LSB + SLV_LAYERS_W;
localparam SLV_AE_SCALE_LSB = SLV_AE_MOD_LSB + SLV_MOD_W;
localparam SLV_AE_DEADLINE_LSB = SLV_AE_SCALE_LSB + SLV_SCALE_W;
localparam SLV_AE_IRC_LSB = SLV_AE_DEADLINE_LSB + SLV_DEADLINE_W;
localparam SLV_AE_W = SLV_AE_IRC_LSB + 1;
localparam SLV_ATABLE_W = SLV_NUM_ALLOC * SLV_AE_W;
/* verilator lint_on UNUSEDPARAM */
