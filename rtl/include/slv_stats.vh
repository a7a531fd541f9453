// every module includes the whole set and uses a subset
/* verilator lint_off UNUSEDPARAM */
// per-tile quality record, one from each lane per tile
localparam SLV_ST_RES_W = 32;
localparam SLV_ST_SIG_W = 40;
localparam SLV_ST_ALLOC_LSB = 0;
localparam SLV_ST_SLOT_LSB = SLV_ST_ALLOC_LSB + SLV_ALLOC_W;
localparam SLV_ST_PERM_LSB = SLV_ST_SLOT_LSB + SLV_SLOT_W;
localparam SLV_ST_VMASK_LSB = SLV_ST_PERM_LSB + SLV_PERM_W;
localparam SLV_ST_ERASE_LSB = SLV_ST_VMASK_LSB + SLV_TILE_VEC;
localparam SLV_ST_NREC_LSB = SLV_ST_ERASE_LSB + 1;
localparam SLV_ST_RDIAG_LSB = SLV_ST_NREC_LSB + SLV_NREC_W;
localparam SLV_ST_RES_LSB = SLV_ST_RDIAG_LSB + SLV_REAL_LEVELS * SLV_R_W;
localparam SLV_ST_SIG_LSB = SLV_ST_RES_LSB + SLV_REAL_LEVELS * SLV_ST_RES_W;
localparam SLV_ST_IRC_LSB = SLV_ST_SIG_LSB + SLV_REAL_LEVELS * SLV_ST_SIG_W;
localparam SLV_ST_WEXP_LSB = SLV_ST_IRC_LSB + 1;
localparam SLV_ST_REC_W = SLV_ST_WEXP_LSB + SLV_WEXP_W;

// an irc tile's squares are weighted by 2^(-2e - 12), so that the shift 2e + 12 is never
// negative, and the allocation's reciprocal at formation is 2^12
localparam SLV_ST_IRC_BIAS = 12;
localparam SLV_ST_SHIFT_W = 4;
localparam [SLV_NREC_W-1:0] SLV_ST_IRC_NREC = {6'd12, 16'h8000};

// window of vector 3 to the record
localparam SLV_ST_Q_LAT = 15;
localparam SLV_ST_HOLD_DEPTH = 4;

// accumulators, one entry per set, allocation and original layer
localparam SLV_ST_SETS = 2;
localparam SLV_ST_ENTRIES = SLV_ST_SETS * SLV_NUM_ALLOC * SLV_NUM_LAYER;
localparam SLV_ST_ENTRY_AW = 7;
localparam SLV_ST_SET_ENTRY_AW = 6;
localparam SLV_ST_R2_W = 45;
localparam SLV_ST_RACC_W = 47;
localparam SLV_ST_SACC_W = 55;
localparam SLV_ST_R2_LSB = 0;
localparam SLV_ST_RACC_LSB = SLV_ST_R2_LSB + SLV_ST_R2_W;
localparam SLV_ST_SACC_LSB = SLV_ST_RACC_LSB + SLV_ST_RACC_W;
localparam SLV_ST_ACC_W = SLV_ST_SACC_LSB + SLV_ST_SACC_W;
localparam SLV_ST_RAM_W = 192;
localparam SLV_ST_CNT_W = 16;

// per-position update: two squares, two energy sums
localparam SLV_ST_RPAIR_W = SLV_ST_RES_W + 1;
localparam SLV_ST_SPAIR_W = SLV_ST_SIG_W + 1;

// schedule after the commit, in cycles
localparam SLV_ST_DRAIN = 256;
localparam SLV_ST_FORM_WAIT = 288;
localparam SLV_ST_TIMER_W = 9;
localparam SLV_ST_ENTRY_CYCLES = 32;
localparam SLV_ST_FORM_CYCLES = SLV_NUM_ALLOC * SLV_NUM_LAYER * SLV_ST_ENTRY_CYCLES;
localparam SLV_ST_FORM_CNT_W = 11;

// published values: mantissa / 2^15 * 2^exponent
localparam SLV_ST_VAL_W = SLV_NREC_W;
localparam SLV_ST_EXP_MAX = 31;
localparam SLV_ST_EXP_MIN = -32;
localparam [SLV_ST_VAL_W-1:0] SLV_ST_VAL_SAT = {6'd31, 16'hFFFF};
localparam SLV_ST_DIV_W = 56;
localparam SLV_ST_DIV_LAT = 21;
localparam SLV_ST_PAGE_WORDS = 10;
localparam SLV_ST_PAGES = 3;
/* verilator lint_on UNUSEDPARAM */
