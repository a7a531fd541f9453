// included by the lane as well, which uses only the latency
/* verilator lint_off UNUSEDPARAM */
// cycles from lane start to R, Z and permutation valid
localparam SLV_QR_LAT = 49;

// cordic working format and schedule
localparam SLV_QR_WORK_W = 25;
localparam SLV_QR_WORK_FRAC = 10;
localparam SLV_QR_ITER = 8;
localparam SLV_QR_LEVELS = 8;
localparam SLV_QR_GAIN_FRAC = 14;
localparam SLV_QR_GAIN_INV = 9949;
localparam SLV_QR_SCALE_FRAC = 12;

// detection order: width of the scaled gram terms, narrowing of the 3x3 terms
localparam SLV_QR_ORDER_W = 16;
localparam SLV_QR_ORDER_NARROW = 16;
/* verilator lint_on UNUSEDPARAM */
