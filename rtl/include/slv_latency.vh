// each unit's include holds more than the latency that is needed here
/* verilator lint_off UNUSEDPARAM */
`include "slv_qr.vh"
`include "slv_kbest.vh"
`include "slv_soft.vh"
`include "slv_output.vh"

// lane start to the llrs of vector 0; vector v follows 10v cycles later
localparam SLV_LANE_LLR_LAT = SLV_QR_LAT + SLV_KB_LAT + SLV_SOFT_LAT;

// issue to the last beat of the tile on the port with the sink ready
localparam SLV_TILE_LAT = SLV_LANE_IN_LAT + SLV_LANE_LLR_LAT + (SLV_TILE_VEC - 1) * SLV_VEC_PERIOD + SLV_OUT_LAT;
/* verilator lint_on UNUSEDPARAM */
