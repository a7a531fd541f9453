// every module includes the whole set and uses a subset
/* verilator lint_off UNUSEDPARAM */
// register addresses (byte offsets)
localparam [11:0] SLV_REG_ID = 12'h000;
localparam [11:0] SLV_REG_SLOT_NEXT = 12'h004;
localparam [11:0] SLV_REG_ALLOC_COUNT = 12'h008;
localparam [11:0] SLV_REG_ARM = 12'h00C;
localparam [11:0] SLV_REG_STATUS = 12'h010;
localparam [11:0] SLV_REG_IRQ_STATUS = 12'h014;
localparam [11:0] SLV_REG_IRQ_MASK = 12'h018;
localparam [11:0] SLV_REG_CNT_CLEAR = 12'h01C;
localparam [11:0] SLV_REG_IN_DEADLINE = 12'h020;
localparam [11:0] SLV_REG_EVLOG_STATUS = 12'h024;
localparam [11:0] SLV_REG_STATS_STATUS = 12'h028;
localparam [11:0] SLV_REG_STATS_ACK = 12'h02C;
localparam [11:0] SLV_REG_EVLOG_DATA0 = 12'h030;
localparam [11:0] SLV_REG_EVLOG_DATA1 = 12'h034;
localparam [11:0] SLV_REG_EVLOG_DATA2 = 12'h038;
localparam [11:0] SLV_REG_EVLOG_DATA3 = 12'h03C;
localparam [11:0] SLV_REG_CNT_BASE = 12'h040;
localparam [11:0] SLV_REG_IRC_CTRL = 12'h080;
localparam [11:0] SLV_REG_SHADOW_BASE = 12'h100;
localparam [11:0] SLV_REG_ACTIVE_BASE = 12'h200;
localparam [11:0] SLV_REG_PENDING_BASE = 12'h300;
localparam [11:0] SLV_REG_STATS_BASE = 12'h400;

// block code, major and minor release (1.0)
localparam [31:0] SLV_ID_VALUE = 32'h534C_0100;

// counters, one word each from SLV_REG_CNT_BASE
localparam SLV_CNT_INVALID_DESC = 0;
localparam SLV_CNT_SLOT_SKIPPED = 1;
localparam SLV_CNT_LATE_CHAN = 2;
localparam SLV_CNT_TLAST_MISSING = 3;
localparam SLV_CNT_EARLY_END = 4;
localparam SLV_CNT_SYM_SEQ = 5;
localparam SLV_CNT_ERASED_TILE = 6;
localparam SLV_CNT_TILE_ISSUED = 7;
localparam SLV_CNT_LATE_INPUT = 8;
localparam SLV_CNT_LATE_OUTPUT = 9;
localparam SLV_CNT_EVLOG_LOST = 10;
localparam SLV_CNT_STATS_OVERRUN = 11;
localparam SLV_CNT_STATS_DROPPED = 12;
localparam SLV_CNT_IRC_FLOOR = 13;
localparam SLV_CNT_IRC_MISMATCH = 14;
localparam SLV_CNT_COV_MISPLACED = 15;
localparam SLV_NUM_CNT = 16;
localparam SLV_CNT_SLOTS = 16;
localparam SLV_CNT_W = 32;

// interrupt status bits
localparam SLV_IRQ_INVALID_DESC = 0;
localparam SLV_IRQ_SLOT_SKIPPED = 1;
localparam SLV_IRQ_LATE_CHAN = 2;
localparam SLV_IRQ_FRAMING = 3;
localparam SLV_IRQ_ERASED_TILE = 4;
localparam SLV_IRQ_COMMIT = 5;
localparam SLV_IRQ_LATE_INPUT = 6;
localparam SLV_IRQ_LATE_OUTPUT = 7;
localparam SLV_IRQ_EVLOG_LOST = 8;
localparam SLV_IRQ_STATS_READY = 9;
localparam SLV_IRQ_STATS_DROPPED = 10;
localparam SLV_IRQ_IRC_FLOOR = 11;
localparam SLV_IRQ_IRC_MISMATCH = 12;
localparam SLV_IRQ_COV_MISPLACED = 13;
localparam SLV_NUM_IRQ = 14;

// status fields
localparam SLV_ST_ARMED = 0;
localparam SLV_ST_PENDING = 1;
localparam SLV_ST_ACTIVE = 2;
localparam SLV_ST_DEFERRED = 3;
localparam SLV_ST_ACT_SLOT_LSB = 8;
localparam SLV_ST_PEND_SLOT_LSB = 16;
localparam SLV_ST_ACT_COUNT_LSB = 24;

// descriptor words, four per entry, 16 bytes apart
localparam SLV_DW_PER_ENTRY = 4;
localparam SLV_D0_RNTI_LSB = 0;
localparam SLV_D0_START_PRB_LSB = 16;
localparam SLV_D1_PRB_COUNT_LSB = 0;
localparam SLV_D1_START_SYM_LSB = 16;
localparam SLV_D1_SYM_COUNT_LSB = 24;
localparam SLV_D2_DMRS_MASK_LSB = 0;
localparam SLV_D2_DMRS_MODE_LSB = 16;
localparam SLV_D2_LAYERS_LSB = 20;
localparam SLV_D2_MOD_LSB = 24;
localparam SLV_D2_IRC = 28;
localparam SLV_D3_SCALE_LSB = 0;
localparam SLV_D3_DEADLINE_LSB = 16;

// interference rejection control: diagonal loading of 2^-shift times nvar, when enabled
localparam SLV_IC_LOAD_SHIFT_LSB = 0;
localparam SLV_IC_LOAD_EN = 8;

// input deadline
localparam SLV_IN_DEADLINE_W = 16;
localparam [SLV_IN_DEADLINE_W-1:0] SLV_IN_DEADLINE_RESET = 16'hFFFF;

// event log status and record words
localparam SLV_ELS_LEVEL_LSB = 0;
localparam SLV_ELS_LEVEL_W = 5;
localparam SLV_ELS_LOST = 8;
localparam SLV_EL0_KIND_LSB = 0;
localparam SLV_EL0_CAUSE = 4;
localparam SLV_EL0_ALLOC_LSB = 8;
localparam SLV_EL0_SYM_LSB = 12;
localparam SLV_EL0_SLOT_LSB = 16;
localparam SLV_EL0_VALID = 31;
localparam SLV_EL1_RNTI_LSB = 0;

// statistics status and page
localparam SLV_SS_READY = 0;
localparam SLV_SS_WAITING = 1;
localparam SLV_SS_SLOT_LSB = 8;
localparam SLV_SS_SEQ_LSB = 16;
localparam SLV_ST_SEQ_W = 16;
localparam SLV_ST_WORDS_PER_ALLOC = 16;
localparam SLV_ST_WORD_W = 8;
localparam SLV_SP0_RNTI_LSB = 0;
localparam SLV_SP0_LAYERS_LSB = 16;
localparam SLV_SP0_VALID = 24;
localparam SLV_SP1_TILES_LSB = 0;
localparam SLV_SP1_ERASED_LSB = 16;
localparam SLV_SP_SINR_WORD = 2;
localparam SLV_SP_EVM_WORD = 6;
localparam SLV_SP_MANT_LSB = 0;
localparam SLV_SP_EXP_LSB = 16;
/* verilator lint_on UNUSEDPARAM */
