// every module includes the whole set and uses a subset
/* verilator lint_off UNUSEDPARAM */
// event pulses counted by the host interface
localparam SLV_EV_SLOT_SKIPPED = 0;
localparam SLV_EV_LATE_CHAN = 1;
localparam SLV_EV_TLAST_MISSING = 2;
localparam SLV_EV_EARLY_END = 3;
localparam SLV_EV_SYM_SEQ = 4;
localparam SLV_EV_ERASED_TILE = 5;
localparam SLV_EV_TILE_ISSUED = 6;
localparam SLV_EV_LATE_INPUT = 7;
localparam SLV_EV_LATE_OUTPUT = 8;
localparam SLV_EV_IRC_FLOOR = 9;
localparam SLV_EV_IRC_MISMATCH = 10;
localparam SLV_EV_COV_MISPLACED = 11;
localparam SLV_EV_NUM = 12;

// quality records dropped in one cycle, one per lane at most
localparam SLV_EV_DROP_W = 2;

// event log record kinds, 0 is never logged
localparam SLV_LOG_KIND_W = 4;
localparam [SLV_LOG_KIND_W-1:0] SLV_LOG_LATE_INPUT = 4'd1;
localparam [SLV_LOG_KIND_W-1:0] SLV_LOG_LATE_OUTPUT = 4'd2;
localparam [SLV_LOG_KIND_W-1:0] SLV_LOG_SLOT_SKIPPED = 4'd3;
localparam [SLV_LOG_KIND_W-1:0] SLV_LOG_LATE_CHAN = 4'd4;
localparam [SLV_LOG_KIND_W-1:0] SLV_LOG_TLAST_MISSING = 4'd5;
localparam [SLV_LOG_KIND_W-1:0] SLV_LOG_EARLY_END = 4'd6;
localparam [SLV_LOG_KIND_W-1:0] SLV_LOG_SYM_SEQ = 4'd7;
localparam [SLV_LOG_KIND_W-1:0] SLV_LOG_STATS_DROPPED = 4'd8;
localparam [SLV_LOG_KIND_W-1:0] SLV_LOG_IRC_MISMATCH = 4'd9;
localparam SLV_LOG_DEPTH = 16;
localparam SLV_LOG_NUM_KIND = 9;

// stored record: word 0 bits 23:0, then the rnti
localparam SLV_LR_WORD0_W = 24;
localparam SLV_LR_RNTI_LSB = SLV_LR_WORD0_W;
localparam SLV_LR_W = SLV_LR_RNTI_LSB + SLV_RNTI_W;

// cycles from an event's condition to its pulse at the host
localparam SLV_EV_LAT = 1;
localparam SLV_EV_LI_LAT = 3;

// cycles from a condition to the cycle in which its record enters the log
localparam SLV_EVLOG_LAT = 3;

// cycles between a symbol strobe and a deadline check, modulo 2^32
localparam SLV_CYCLE_W = 32;
/* verilator lint_on UNUSEDPARAM */
