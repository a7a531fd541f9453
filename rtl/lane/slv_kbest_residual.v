module slv_kbest_residual (
    rs_tpar,
    rs_b,
    rs_dt,
    rs_ge,
    rs_r16,
    rs_ovf,
    rs_neg
);

  `include "slv_params.vh"
  `define SLV_KB_FUNCTIONS
  `include "slv_kbest.vh"
  `undef SLV_KB_FUNCTIONS

  input wire rs_tpar;
  input wire [SLV_KB_C_W-1:0] rs_b;
  input wire [2*SLV_KB_TAB_FLAT_W-1:0] rs_dt;
  output wire [SLV_KB_POINTS-2:0] rs_ge;
  output wire [SLV_KB_POINTS*SLV_KB_SQ_IN_W-1:0] rs_r16;
  output wire [SLV_KB_POINTS-1:0] rs_ovf;
  output wire [SLV_KB_POINTS-1:0] rs_neg;

  // table of the vector's tile
  wire [SLV_KB_TAB_FLAT_W-1:0] rs_table;
  wire signed [SLV_KB_RES_W-1:0] rs_bx;

  assign rs_table = rs_tpar ? rs_dt[SLV_KB_TAB_FLAT_W+:SLV_KB_TAB_FLAT_W] : rs_dt[0+:SLV_KB_TAB_FLAT_W];
  assign rs_bx = {{(SLV_KB_RES_W - SLV_KB_C_W) {rs_b[SLV_KB_C_W-1]}}, rs_b};

  genvar p;
  generate
    for (p = 1; p < SLV_KB_POINTS; p = p + 1) begin : g_thr
      localparam integer THR = 2 * p - 16;
      localparam integer THR_MAG = (THR < 0) ? -THR : THR;
      wire signed [SLV_KB_RES_W-1:0] rs_thr;
      wire signed [SLV_KB_RES_W-1:0] rs_diff;
      assign rs_thr = {
        {(SLV_KB_RES_W - SLV_KB_TAB_W) {rs_table[THR_MAG*SLV_KB_TAB_W+SLV_KB_TAB_W-1]}},
        rs_table[THR_MAG*SLV_KB_TAB_W+:SLV_KB_TAB_W]
      };
      if (THR < 0) begin : g_neg
        assign rs_diff = rs_bx + rs_thr;
      end else begin : g_pos
        assign rs_diff = rs_bx - rs_thr;
      end
      assign rs_ge[p-1] = ~rs_diff[SLV_KB_RES_W-1];
    end

    for (p = 0; p < SLV_KB_POINTS; p = p + 1) begin : g_res
      localparam integer SYM = 2 * p - 15;
      localparam integer SYM_MAG = (SYM < 0) ? -SYM : SYM;
      wire signed [SLV_KB_RES_W-1:0] rs_prod;
      wire [SLV_KB_RES_W-1:0] rs_res;
      assign rs_prod = {
        {(SLV_KB_RES_W - SLV_KB_TAB_W) {rs_table[SYM_MAG*SLV_KB_TAB_W+SLV_KB_TAB_W-1]}},
        rs_table[SYM_MAG*SLV_KB_TAB_W+:SLV_KB_TAB_W]
      };
      if (SYM < 0) begin : g_neg
        assign rs_res = rs_bx + rs_prod;
      end else begin : g_pos
        assign rs_res = rs_bx - rs_prod;
      end
      assign rs_r16[p*SLV_KB_SQ_IN_W+:SLV_KB_SQ_IN_W] = rs_res[SLV_KB_SQ_IN_W-1:0];
      assign rs_ovf[p] = kb_res_ovf(rs_res[SLV_KB_RES_W-1:SLV_KB_SQ_IN_W-1]);
      assign rs_neg[p] = rs_res[SLV_KB_RES_W-1];
    end
  endgenerate

endmodule
