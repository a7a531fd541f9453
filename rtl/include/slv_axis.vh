// every module includes the whole set and uses a subset
/* verilator lint_off UNUSEDPARAM */
// re stream tuser
localparam SLV_RE_USER_W = SLV_SYM_W;

// channel stream tuser
localparam SLV_CU_ALLOC_LSB = 0;
localparam SLV_CU_TILE_LSB = SLV_CU_ALLOC_LSB + SLV_ALLOC_W;
localparam SLV_CU_NVAR_LSB = SLV_CU_TILE_LSB + SLV_TILE_W;
localparam SLV_CU_SLOT_LSB = SLV_CU_NVAR_LSB + SLV_NVAR_W;
localparam SLV_CU_SOP_LSB = SLV_CU_SLOT_LSB + SLV_SLOT_W;
localparam SLV_CU_COV_LSB = SLV_CU_SOP_LSB + 1;
localparam SLV_CU_CEXP_LSB = SLV_CU_COV_LSB + 1;
localparam SLV_CH_USER_W = SLV_CU_CEXP_LSB + SLV_CEXP_W;

// llr stream tuser
localparam SLV_LU_RNTI_LSB = 0;
localparam SLV_LU_SLOT_LSB = SLV_LU_RNTI_LSB + SLV_RNTI_W;
localparam SLV_LU_SYM_LSB = SLV_LU_SLOT_LSB + SLV_SLOT_W;
localparam SLV_LU_TIME_LSB = SLV_LU_SYM_LSB + SLV_SYM_W;
localparam SLV_LU_ERASE_LSB = SLV_LU_TIME_LSB + SLV_TIME_W;
localparam SLV_LLR_USER_W = SLV_LU_ERASE_LSB + 1;
/* verilator lint_on UNUSEDPARAM */
