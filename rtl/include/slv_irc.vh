// every module includes the whole set and uses a subset
/* verilator lint_off UNUSEDPARAM */
// sixteen values of a covariance or whitening matrix, from bit 0: the four real diagonal
// entries, then the real and imaginary parts of (1,0), (2,0), (2,1), (3,0), (3,1), (3,2)
localparam SLV_MAT_DIAG = 4;
localparam SLV_MAT_LOWER = 6;
localparam SLV_MAT_VALUES = SLV_MAT_DIAG + 2 * SLV_MAT_LOWER;
localparam SLV_COV_FLAT_W = SLV_MAT_VALUES * SLV_COV_W;
localparam SLV_COV_BEAT_VALUES = SLV_MAT_VALUES / SLV_COV_BEATS;
localparam SLV_WM_FLAT_W = SLV_MAT_VALUES * SLV_WM_W;

// words of the factorization and of its reciprocal square root: accumulators, the mantissa y,
// the shift k and the signed shift and leading-one fields
localparam SLV_IRC_ACC_W = 44;
localparam SLV_IRC_ACC_FRAC = 34;
localparam SLV_IRC_Y_FRAC = 18;
localparam SLV_IRC_Y_W = SLV_IRC_Y_FRAC + 1;
localparam SLV_IRC_K_W = 6;
localparam SLV_IRC_SH_W = 8;
localparam SLV_IRC_LEAD_W = 6;

// whitening store entry; the valid bit is held in flops apart from it
localparam SLV_WS_WM_LSB = 0;
localparam SLV_WS_EXP_LSB = SLV_WS_WM_LSB + SLV_WM_FLAT_W;
localparam SLV_WS_ALLOC_LSB = SLV_WS_EXP_LSB + SLV_WEXP_W;
localparam SLV_WS_ENTRY_W = SLV_WS_ALLOC_LSB + SLV_ALLOC_W;
localparam SLV_WS_AW = SLV_PRB_W;
// cycles from a store read to its entry and valid bit
localparam SLV_WS_RD_LAT = 1;

// bank state of the channel store, which the whitening store follows
localparam SLV_NUM_BANK = 2;
localparam SLV_BANK_W = 1;

// covariance unit budget per prb
localparam SLV_IRC_PRB_CYCLES = 64;
// cycles from a due commit to the commit, at most, while whole prbs leave the covariance unit
localparam SLV_IRC_COMMIT_HOLD_MAX = 64;
/* verilator lint_on UNUSEDPARAM */
