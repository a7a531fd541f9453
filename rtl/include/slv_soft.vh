// shared by the soft-output modules and the latency sum, each using a subset
/* verilator lint_off UNUSEDPARAM */
// cycles from the first cycle of a candidate window to the vector's llrs
localparam SLV_SOFT_LAT = 15;

// per-vector gain: mantissa, and the right shift of the distance product less one
localparam SLV_SOFT_GAIN_W = 16;
localparam SLV_SOFT_SHIFT_W = 8;
localparam SLV_SOFT_ROUND_W = 14;
localparam SLV_SOFT_LLR_MAX = 4095;

// sorted bits: real position j, pam bit t at j*4+t
localparam SLV_SOFT_PAM_BITS = SLV_BITS_MAX / 2;
localparam SLV_SOFT_COL_W = SLV_PERM_W / SLV_REAL_LEVELS;
/* verilator lint_on UNUSEDPARAM */
