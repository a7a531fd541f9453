module slv_irc_whiten #(
    parameter TAG_W = 2
) (
    clk,
    rst_n,
    wh_in_valid,
    wh_in_y,
    wh_in_tag,
    wh_in_load,
    wh_in_en,
    wh_in_wm,
    wh_out_valid,
    wh_out_y,
    wh_out_tag
);

  // the shared parameter files are larger than this unit needs
  /* verilator lint_off UNUSEDPARAM */
  `include "slv_params.vh"
  `include "slv_irc.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire wh_in_valid;
  input wire [SLV_VEC_W-1:0] wh_in_y;
  input wire [TAG_W-1:0] wh_in_tag;
  input wire wh_in_load;
  input wire wh_in_en;
  input wire [SLV_WM_FLAT_W-1:0] wh_in_wm;
  output wire wh_out_valid;
  output wire [SLV_VEC_W-1:0] wh_out_y;
  output wire [TAG_W-1:0] wh_out_tag;

  localparam PROD_W = SLV_WM_W + SLV_SAMPLE_W;
  localparam SUM_W = PROD_W + 3;
  localparam [SUM_W-1:0] ROUND_HALF = {{(SUM_W - 1) {1'b0}}, 1'b1} << (SLV_WM_FRAC - 1);
  localparam signed [SUM_W-1:0] SAMPLE_MAX = (1 <<< (SLV_SAMPLE_W - 1)) - 1;
  localparam signed [SUM_W-1:0] SAMPLE_MIN = -(1 <<< (SLV_SAMPLE_W - 1));

  // stage a: the beat, and the prb's matrix loaded with its first re
  reg                     wh_valid_a;
  reg [        TAG_W-1:0] wh_tag_a;
  reg [    SLV_VEC_W-1:0] wh_y_a;
  reg                     wh_en_a;
  reg [SLV_WM_FLAT_W-1:0] wh_wm_a;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wh_valid_a <= 1'b0;
      wh_en_a    <= 1'b0;
    end else begin
      wh_valid_a <= wh_in_valid;
      if (wh_in_load) begin
        wh_en_a <= wh_in_en;
      end
    end
  end

  always @(posedge clk) begin
    if (wh_in_valid) begin
      wh_y_a   <= wh_in_y;
      wh_tag_a <= wh_in_tag;
    end
    if (wh_in_load) begin
      wh_wm_a <= wh_in_wm;
    end
  end

  // matrix and sample fields
  wire signed [SLV_WM_W-1:0] wm_diag[0:SLV_NUM_ANT-1];
  wire signed [SLV_WM_W-1:0] wm_re[0:SLV_MAT_LOWER-1];
  wire signed [SLV_WM_W-1:0] wm_im[0:SLV_MAT_LOWER-1];
  wire signed [SLV_SAMPLE_W-1:0] y_re[0:SLV_NUM_ANT-1];
  wire signed [SLV_SAMPLE_W-1:0] y_im[0:SLV_NUM_ANT-1];

  genvar idx;
  generate
    for (idx = 0; idx < SLV_NUM_ANT; idx = idx + 1) begin : g_diag
      assign wm_diag[idx] = wh_wm_a[idx*SLV_WM_W+:SLV_WM_W];
      assign y_re[idx] = wh_y_a[idx*SLV_CPLX_W+:SLV_SAMPLE_W];
      assign y_im[idx] = wh_y_a[idx*SLV_CPLX_W+SLV_SAMPLE_W+:SLV_SAMPLE_W];
    end
    for (idx = 0; idx < SLV_MAT_LOWER; idx = idx + 1) begin : g_lower
      assign wm_re[idx] = wh_wm_a[(SLV_MAT_DIAG+2*idx)*SLV_WM_W+:SLV_WM_W];
      assign wm_im[idx] = wh_wm_a[(SLV_MAT_DIAG+2*idx+1)*SLV_WM_W+:SLV_WM_W];
    end
  endgenerate

  // stage b: the products, four per lower entry and two per diagonal entry, lower entry (row, col)
  // being pair row * (row - 1) / 2 + col
  reg                        wh_valid_b;
  reg        [    TAG_W-1:0] wh_tag_b;
  reg        [SLV_VEC_W-1:0] wh_y_b;
  reg                        wh_en_b;
  reg signed [   PROD_W-1:0] wh_diag_re_b[  0:SLV_NUM_ANT-1];
  reg signed [   PROD_W-1:0] wh_diag_im_b[  0:SLV_NUM_ANT-1];
  reg signed [   PROD_W-1:0] wh_rr_b     [0:SLV_MAT_LOWER-1];
  reg signed [   PROD_W-1:0] wh_ii_b     [0:SLV_MAT_LOWER-1];
  reg signed [   PROD_W-1:0] wh_ri_b     [0:SLV_MAT_LOWER-1];
  reg signed [   PROD_W-1:0] wh_ir_b     [0:SLV_MAT_LOWER-1];
  wire       [SLV_VEC_W-1:0] wh_white;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wh_valid_b <= 1'b0;
    end else begin
      wh_valid_b <= wh_valid_a;
    end
  end

  always @(posedge clk) begin
    if (wh_valid_a) begin
      wh_tag_b <= wh_tag_a;
      wh_y_b   <= wh_y_a;
      wh_en_b  <= wh_en_a;
    end
  end

  genvar row;
  genvar col;
  generate
    for (row = 0; row < SLV_NUM_ANT; row = row + 1) begin : g_row
      localparam integer PAIR_BASE = row * (row - 1) / 2;

      always @(posedge clk) begin
        if (wh_valid_a) begin
          wh_diag_re_b[row] <= wm_diag[row] * y_re[row];
          wh_diag_im_b[row] <= wm_diag[row] * y_im[row];
        end
      end

      for (col = 0; col < row; col = col + 1) begin : g_col
        always @(posedge clk) begin
          if (wh_valid_a) begin
            wh_rr_b[PAIR_BASE+col] <= wm_re[PAIR_BASE+col] * y_re[col];
            wh_ii_b[PAIR_BASE+col] <= wm_im[PAIR_BASE+col] * y_im[col];
            wh_ri_b[PAIR_BASE+col] <= wm_re[PAIR_BASE+col] * y_im[col];
            wh_ir_b[PAIR_BASE+col] <= wm_im[PAIR_BASE+col] * y_re[col];
          end
        end
      end

      // sum, rounding and saturation
      reg signed [SUM_W-1:0] sum_re;
      reg signed [SUM_W-1:0] sum_im;
      reg signed [SUM_W-1:0] scaled_re;
      reg signed [SUM_W-1:0] scaled_im;
      integer term;

      always @(*) begin
        sum_re = ROUND_HALF + {{(SUM_W - PROD_W) {wh_diag_re_b[row][PROD_W-1]}}, wh_diag_re_b[row]};
        sum_im = ROUND_HALF + {{(SUM_W - PROD_W) {wh_diag_im_b[row][PROD_W-1]}}, wh_diag_im_b[row]};
        for (term = PAIR_BASE; term < PAIR_BASE + row; term = term + 1) begin
          sum_re = sum_re + {{(SUM_W - PROD_W) {wh_rr_b[term][PROD_W-1]}}, wh_rr_b[term]}
              - {{(SUM_W - PROD_W) {wh_ii_b[term][PROD_W-1]}}, wh_ii_b[term]};
          sum_im = sum_im + {{(SUM_W - PROD_W) {wh_ri_b[term][PROD_W-1]}}, wh_ri_b[term]}
              + {{(SUM_W - PROD_W) {wh_ir_b[term][PROD_W-1]}}, wh_ir_b[term]};
        end
        scaled_re = sum_re >>> SLV_WM_FRAC;
        scaled_im = sum_im >>> SLV_WM_FRAC;
        if (scaled_re > SAMPLE_MAX) begin
          scaled_re = SAMPLE_MAX;
        end else if (scaled_re < SAMPLE_MIN) begin
          scaled_re = SAMPLE_MIN;
        end
        if (scaled_im > SAMPLE_MAX) begin
          scaled_im = SAMPLE_MAX;
        end else if (scaled_im < SAMPLE_MIN) begin
          scaled_im = SAMPLE_MIN;
        end
      end

      assign wh_white[row*SLV_CPLX_W+:SLV_SAMPLE_W] = scaled_re[SLV_SAMPLE_W-1:0];
      assign wh_white[row*SLV_CPLX_W+SLV_SAMPLE_W+:SLV_SAMPLE_W] = scaled_im[SLV_SAMPLE_W-1:0];
    end
  endgenerate

  assign wh_out_valid = wh_valid_b;
  assign wh_out_tag = wh_tag_b;
  assign wh_out_y = wh_en_b ? wh_white : wh_y_b;

endmodule
