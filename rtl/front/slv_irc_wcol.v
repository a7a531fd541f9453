module slv_irc_wcol (
    clk,
    rst_n,
    wcol_in_valid,
    wcol_in_tag,
    wcol_in_col,
    wcol_wm,
    wcol_out_valid,
    wcol_out_tag,
    wcol_out_col
);

  // the shared parameter files are larger than this unit needs
  /* verilator lint_off UNUSEDPARAM */
  `include "slv_params.vh"
  `include "slv_irc.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter TAG_W = 4;

  localparam CELL_W = SLV_CPLX_W;
  localparam COL_W = SLV_NUM_ANT * CELL_W;
  localparam PROD_W = SLV_WM_W + SLV_SAMPLE_W;
  localparam SUM_W = PROD_W + 4;
  localparam OUT_TOP = SLV_WM_FRAC + SLV_SAMPLE_W - 1;
  localparam [SUM_W-1:0] ROUND_HALF = 1 << (SLV_WM_FRAC - 1);
  localparam [SLV_SAMPLE_W-1:0] SAMPLE_MAX = {1'b0, {(SLV_SAMPLE_W - 1) {1'b1}}};
  localparam [SLV_SAMPLE_W-1:0] SAMPLE_MIN = {1'b1, {(SLV_SAMPLE_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire wcol_in_valid;
  input wire [TAG_W-1:0] wcol_in_tag;
  input wire [COL_W-1:0] wcol_in_col;
  input wire [SLV_WM_FLAT_W-1:0] wcol_wm;
  output reg wcol_out_valid;
  output reg [TAG_W-1:0] wcol_out_tag;
  output reg [COL_W-1:0] wcol_out_col;

  // valid and tag along the three stages
  reg             wcol_valid_s1;
  reg             wcol_valid_s2;
  reg [TAG_W-1:0] wcol_tag_s1;
  reg [TAG_W-1:0] wcol_tag_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wcol_valid_s1  <= 1'b0;
      wcol_valid_s2  <= 1'b0;
      wcol_out_valid <= 1'b0;
    end else begin
      wcol_valid_s1  <= wcol_in_valid;
      wcol_valid_s2  <= wcol_valid_s1;
      wcol_out_valid <= wcol_valid_s2;
    end
  end

  always @(posedge clk) begin
    wcol_tag_s1  <= wcol_in_tag;
    wcol_tag_s2  <= wcol_tag_s1;
    wcol_out_tag <= wcol_tag_s2;
  end

  // row r of the product takes elements 0 to r, the exact products first
  genvar row_idx;
  genvar elem_idx;
  generate
    for (row_idx = 0; row_idx < SLV_NUM_ANT; row_idx = row_idx + 1) begin : g_row
      wire [2*(row_idx+1)*PROD_W-1:0] wcol_re_terms_s1;
      wire [2*(row_idx+1)*PROD_W-1:0] wcol_im_terms_s1;

      for (elem_idx = 0; elem_idx <= row_idx; elem_idx = elem_idx + 1) begin : g_elem
        localparam integer PAIR = row_idx * (row_idx - 1) / 2 + elem_idx;
        localparam integer VALUE_RE = (row_idx == elem_idx) ? row_idx : SLV_MAT_DIAG + 2 * PAIR;

        wire signed [SLV_WM_W-1:0] wcol_w_re = wcol_wm[VALUE_RE*SLV_WM_W+:SLV_WM_W];
        wire signed [SLV_SAMPLE_W-1:0] wcol_y_re = wcol_in_col[elem_idx*CELL_W+:SLV_SAMPLE_W];
        wire signed [SLV_SAMPLE_W-1:0] wcol_y_im =
            wcol_in_col[elem_idx*CELL_W+SLV_SAMPLE_W+:SLV_SAMPLE_W];

        reg signed [PROD_W-1:0] wcol_rr_s1;
        reg signed [PROD_W-1:0] wcol_ri_s1;

        always @(posedge clk) begin
          wcol_rr_s1 <= wcol_w_re * wcol_y_re;
          wcol_ri_s1 <= wcol_w_re * wcol_y_im;
        end

        // the real diagonal entry adds nothing to the second term of each part
        if (row_idx == elem_idx) begin : g_diag
          assign wcol_re_terms_s1[2*elem_idx*PROD_W+:2*PROD_W] = {{PROD_W{1'b0}}, wcol_rr_s1};
          assign wcol_im_terms_s1[2*elem_idx*PROD_W+:2*PROD_W] = {{PROD_W{1'b0}}, wcol_ri_s1};
        end else begin : g_lower
          wire signed [SLV_WM_W-1:0] wcol_w_im = wcol_wm[(VALUE_RE+1)*SLV_WM_W+:SLV_WM_W];

          reg signed  [  PROD_W-1:0] wcol_ii_s1;
          reg signed  [  PROD_W-1:0] wcol_ir_s1;

          always @(posedge clk) begin
            wcol_ii_s1 <= wcol_w_im * wcol_y_im;
            wcol_ir_s1 <= wcol_w_im * wcol_y_re;
          end

          assign wcol_re_terms_s1[2*elem_idx*PROD_W+:2*PROD_W] = {wcol_ii_s1, wcol_rr_s1};
          assign wcol_im_terms_s1[2*elem_idx*PROD_W+:2*PROD_W] = {wcol_ir_s1, wcol_ri_s1};
        end
      end

      // row sums with the rounding half
      reg signed [SUM_W-1:0] wcol_sum_re;
      reg signed [SUM_W-1:0] wcol_sum_im;
      reg signed [SUM_W-1:0] wcol_term_re;
      reg signed [SUM_W-1:0] wcol_term_im;
      reg signed [SUM_W-1:0] wcol_re_s2;
      reg signed [SUM_W-1:0] wcol_im_s2;
      integer term_idx;

      always @(*) begin
        wcol_sum_re = ROUND_HALF;
        wcol_sum_im = ROUND_HALF;
        for (term_idx = 0; term_idx < 2 * (row_idx + 1); term_idx = term_idx + 1) begin
          wcol_term_re = {
            {(SUM_W - PROD_W) {wcol_re_terms_s1[term_idx*PROD_W+PROD_W-1]}},
            wcol_re_terms_s1[term_idx*PROD_W+:PROD_W]
          };
          wcol_term_im = {
            {(SUM_W - PROD_W) {wcol_im_terms_s1[term_idx*PROD_W+PROD_W-1]}},
            wcol_im_terms_s1[term_idx*PROD_W+:PROD_W]
          };
          // the second term of a real part is Im W times Im x, which is subtracted
          if (term_idx % 2 == 1) begin
            wcol_sum_re = wcol_sum_re - wcol_term_re;
          end else begin
            wcol_sum_re = wcol_sum_re + wcol_term_re;
          end
          wcol_sum_im = wcol_sum_im + wcol_term_im;
        end
      end

      always @(posedge clk) begin
        wcol_re_s2 <= wcol_sum_re;
        wcol_im_s2 <= wcol_sum_im;
      end

      // drop the fraction, saturate to the sample format
      wire [SUM_W-OUT_TOP-1:0] wcol_re_high = wcol_re_s2[SUM_W-1:OUT_TOP];
      wire [SUM_W-OUT_TOP-1:0] wcol_im_high = wcol_im_s2[SUM_W-1:OUT_TOP];
      wire wcol_re_fits = (wcol_re_high == {(SUM_W - OUT_TOP) {1'b0}})
          || (wcol_re_high == {(SUM_W - OUT_TOP) {1'b1}});
      wire wcol_im_fits = (wcol_im_high == {(SUM_W - OUT_TOP) {1'b0}})
          || (wcol_im_high == {(SUM_W - OUT_TOP) {1'b1}});

      always @(posedge clk) begin
        if (wcol_re_fits) begin
          wcol_out_col[row_idx*CELL_W+:SLV_SAMPLE_W] <= wcol_re_s2[SLV_WM_FRAC+:SLV_SAMPLE_W];
        end else begin
          wcol_out_col[row_idx*CELL_W+:SLV_SAMPLE_W] <= wcol_re_s2[SUM_W-1] ? SAMPLE_MIN : SAMPLE_MAX;
        end
        if (wcol_im_fits) begin
          wcol_out_col[row_idx*CELL_W+SLV_SAMPLE_W+:SLV_SAMPLE_W] <= wcol_im_s2[SLV_WM_FRAC+:SLV_SAMPLE_W];
        end else begin
          wcol_out_col[row_idx*CELL_W+SLV_SAMPLE_W+:SLV_SAMPLE_W] <=
              wcol_im_s2[SUM_W-1] ? SAMPLE_MIN : SAMPLE_MAX;
        end
      end
    end
  endgenerate

endmodule
