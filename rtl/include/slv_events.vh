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
localparam SLV_EV_NUM = 7;
/* verilator lint_on UNUSEDPARAM */
