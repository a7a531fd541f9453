// every module includes the whole set and uses a subset
/* verilator lint_off UNUSEDPARAM */
// carrier and tiling
localparam SLV_NUM_ANT = 4;
localparam SLV_NUM_LAYER = 4;
localparam SLV_NUM_PRB = 273;
localparam SLV_PRB_W = 9;
localparam SLV_SC_PER_PRB = 12;
localparam SLV_NUM_SC = 3276;
localparam SLV_SC_W = 12;
localparam SLV_TILE_VEC = 4;
localparam SLV_TILES_PER_PRB = 3;
localparam SLV_NUM_TILE = 819;
localparam SLV_TILE_W = 10;
localparam SLV_NUM_SYM = 14;
localparam SLV_SYM_W = 4;
localparam SLV_SLOT_W = 8;
localparam SLV_TIME_W = 64;

// allocations
localparam SLV_NUM_ALLOC = 16;
localparam SLV_ALLOC_W = 4;
localparam SLV_ALLOC_CNT_W = 5;
localparam SLV_RNTI_W = 16;
localparam SLV_LAYERS_W = 3;
localparam SLV_MOD_W = 2;
localparam SLV_SCALE_W = 8;
localparam SLV_SCALE_FRAC = 4;
localparam SLV_DEADLINE_W = 16;
localparam SLV_DMRS_MODE_W = 1;

// modulation codes
localparam [1:0] SLV_MOD_QPSK = 2'd0;
localparam [1:0] SLV_MOD_QAM16 = 2'd1;
localparam [1:0] SLV_MOD_QAM64 = 2'd2;
localparam [1:0] SLV_MOD_QAM256 = 2'd3;

// lanes and cadence
localparam SLV_NUM_LANE = 3;
localparam SLV_LANE_W = 2;
localparam SLV_K = 10;
localparam SLV_LANE_PERIOD = 40;
localparam SLV_ISSUE_SPACING = 8;
localparam SLV_VEC_PERIOD = 10;
localparam SLV_REAL_LEVELS = 8;

// samples: signed, value = code / 2^frac
localparam SLV_SAMPLE_W = 16;
localparam SLV_SAMPLE_FRAC = 7;
localparam SLV_CPLX_W = 2 * SLV_SAMPLE_W;
localparam SLV_VEC_W = SLV_NUM_ANT * SLV_CPLX_W;
localparam SLV_TILE_Y_W = SLV_TILE_VEC * SLV_VEC_W;
localparam SLV_H_W = SLV_NUM_ANT * SLV_NUM_LAYER * SLV_CPLX_W;

// noise variance (unsigned) and its reciprocal: mant / 2^15 * 2^exp
localparam SLV_NVAR_W = 16;
localparam SLV_NVAR_FRAC = 12;
localparam SLV_NREC_MANT_W = 16;
localparam SLV_NREC_MANT_FRAC = 15;
localparam SLV_NREC_EXP_W = 6;
localparam SLV_NREC_W = SLV_NREC_MANT_W + SLV_NREC_EXP_W;

// lane datapath formats
localparam SLV_R_W = 16;
localparam SLV_R_FRAC = 7;
localparam SLV_Z_W = 18;
localparam SLV_Z_FRAC = 7;
localparam SLV_PAM_W = 5;
localparam SLV_PED_W = 24;
localparam SLV_PED_FRAC = 8;
localparam SLV_PERM_W = 3 * SLV_REAL_LEVELS;
localparam SLV_LAYER_PERM_W = 2 * SLV_NUM_LAYER;
localparam SLV_R_FLAT_W = SLV_REAL_LEVELS * SLV_REAL_LEVELS * SLV_R_W;
localparam SLV_Z_VEC_W = SLV_REAL_LEVELS * SLV_Z_W;
localparam SLV_Z_TILE_W = SLV_TILE_VEC * SLV_Z_VEC_W;
localparam SLV_PATH_W = SLV_REAL_LEVELS * SLV_PAM_W;

// llrs
localparam SLV_BITS_MAX = 8;
localparam SLV_LLR_INT_W = 13;
localparam SLV_LLR_INT_FRAC = 7;
localparam SLV_LLR_W = 8;
localparam SLV_LLR_SHIFT = SLV_LLR_INT_FRAC - 2;
localparam SLV_LLR_VEC_N = SLV_NUM_LAYER * SLV_BITS_MAX;
localparam SLV_LLR_VEC_W = SLV_LLR_VEC_N * SLV_LLR_INT_W;

// soft-output candidates from the search, two per cycle over one vector period
localparam SLV_CAND_PER_CYCLE = 2;
localparam SLV_CAND_SLOTS = SLV_CAND_PER_CYCLE * SLV_VEC_PERIOD;

// streams
localparam SLV_AXIS_W = 128;
localparam SLV_LLR_PER_BEAT = 16;
localparam SLV_KEEP_W = SLV_AXIS_W / 8;
localparam SLV_TILE_BEATS_MAX = 8;
localparam SLV_BEATS_W = 4;

// output buffering
localparam SLV_OUT_FIFO_BEATS = 128;
localparam SLV_OUT_FIFO_AW = 7;
localparam SLV_SIDE_DEPTH = 16;
localparam SLV_SIDE_AW = 4;

// apb
localparam SLV_APB_AW = 12;
localparam SLV_APB_DW = 32;

// reset guard: ports stay not-ready this many rising edges after rst_n rises
localparam SLV_RST_SYNC_STAGES = 2;
localparam SLV_PORT_GUARD_EDGES = SLV_RST_SYNC_STAGES + 1;

// fixed schedule: cycles from a tile's issue to its lane start
localparam SLV_LANE_IN_LAT = 3;

// interference rejection: covariance entries and whitening matrix, code / 2^frac * 2^exponent
localparam SLV_COV_W = 16;
localparam SLV_COV_FRAC = 14;
localparam SLV_CEXP_W = 6;
localparam SLV_COV_BEATS = 2;
localparam SLV_WM_W = 16;
localparam SLV_WM_FRAC = 13;
localparam SLV_WEXP_W = 6;
localparam SLV_IRC_LOAD_SHIFT_W = 4;
/* verilator lint_on UNUSEDPARAM */
