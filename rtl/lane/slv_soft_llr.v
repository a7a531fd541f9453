module slv_soft_llr (
    clk,
    rst_n,
    soft_acc_done,
    soft_acc0,
    soft_acc1,
    soft_found0,
    soft_found1,
    soft_best,
    soft_layers,
    soft_mod,
    soft_erase,
    soft_perm,
    soft_gain_mant,
    soft_gain_shift,
    soft_llr_valid,
    soft_llr
);

  `include "slv_params.vh"
  `include "slv_soft.vh"

  input wire clk;
  input wire rst_n;
  input wire soft_acc_done;
  input wire [SLV_LLR_VEC_N*SLV_PED_W-1:0] soft_acc0;
  input wire [SLV_LLR_VEC_N*SLV_PED_W-1:0] soft_acc1;
  input wire [SLV_LLR_VEC_N-1:0] soft_found0;
  input wire [SLV_LLR_VEC_N-1:0] soft_found1;
  input wire [SLV_LLR_VEC_N-1:0] soft_best;
  input wire [SLV_LAYERS_W-1:0] soft_layers;
  input wire [SLV_MOD_W-1:0] soft_mod;
  input wire soft_erase;
  input wire [SLV_PERM_W-1:0] soft_perm;
  input wire [SLV_SOFT_GAIN_W-1:0] soft_gain_mant;
  input wire [SLV_SOFT_SHIFT_W-1:0] soft_gain_shift;
  output wire soft_llr_valid;
  output wire [SLV_LLR_VEC_W-1:0] soft_llr;

  localparam HALF_W = SLV_SOFT_GAIN_W / 2;
  localparam PP_W = SLV_PED_W + HALF_W;
  localparam PROD_W = SLV_PED_W + SLV_SOFT_GAIN_W;
  localparam [SLV_LLR_INT_W-1:0] LLR_MAX = SLV_SOFT_LLR_MAX;

  // valid pipeline
  reg soft_vld_s1;
  reg soft_vld_s2;
  reg soft_vld_s3;
  reg soft_vld_s4;
  reg soft_vld_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_vld_s1 <= 1'b0;
      soft_vld_s2 <= 1'b0;
      soft_vld_s3 <= 1'b0;
      soft_vld_s4 <= 1'b0;
      soft_vld_s5 <= 1'b0;
    end else begin
      soft_vld_s1 <= soft_acc_done;
      soft_vld_s2 <= soft_vld_s1;
      soft_vld_s3 <= soft_vld_s2;
      soft_vld_s4 <= soft_vld_s3;
      soft_vld_s5 <= soft_vld_s4;
    end
  end

  // fields, signs and relaxed flags are captured once and read again by the
  // last stage, which is safe because the next vector replaces them only ten
  // cycles later
  reg        [                  SLV_LLR_VEC_N-1:0] soft_neg_s1;
  reg        [                  SLV_LLR_VEC_N-1:0] soft_relax_s1;
  reg        [                  SLV_LLR_VEC_N-1:0] soft_best_s1;
  reg        [                      SLV_MOD_W-1:0] soft_mod_s1;
  reg        [SLV_REAL_LEVELS*SLV_REAL_LEVELS-1:0] soft_sel_s1;
  reg        [                SLV_SOFT_GAIN_W-1:0] soft_gain_s1;
  reg signed [               SLV_SOFT_SHIFT_W-1:0] soft_shift_s1;

  // source position of each original real column, one-hot, empty for inactive or erased columns
  reg        [SLV_REAL_LEVELS*SLV_REAL_LEVELS-1:0] soft_sel;
  reg        [                SLV_REAL_LEVELS-1:0] soft_col_on;
  reg                                              soft_taken;
  integer                                          q;
  integer                                          j;

  always @(*) begin
    for (j = 0; j < SLV_REAL_LEVELS; j = j + 1) begin
      soft_col_on[j] = !soft_erase && ({1'b0, j[SLV_SOFT_COL_W-1:1]} < soft_layers);
    end
    soft_sel = {(SLV_REAL_LEVELS * SLV_REAL_LEVELS) {1'b0}};
    for (q = 0; q < SLV_REAL_LEVELS; q = q + 1) begin
      soft_taken = 1'b0;
      for (j = 0; j < SLV_REAL_LEVELS; j = j + 1) begin
        if (!soft_taken && (soft_perm[j*SLV_SOFT_COL_W+:SLV_SOFT_COL_W] == q[SLV_SOFT_COL_W-1:0])) begin
          soft_taken = 1'b1;
          soft_sel[q*SLV_REAL_LEVELS+j] = soft_col_on[q] & soft_col_on[j];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (soft_acc_done) begin
      soft_relax_s1 <= ~(soft_found0 & soft_found1);
      soft_best_s1  <= soft_best;
      soft_mod_s1   <= soft_mod;
      soft_sel_s1   <= soft_sel;
      soft_gain_s1  <= soft_gain_mant;
      soft_shift_s1 <= $signed(soft_gain_shift);
    end
  end

  // per-bit magnitude path
  reg  [       SLV_LLR_VEC_N*SLV_PED_W-1:0] soft_mag_s1;
  reg  [            SLV_LLR_VEC_N*PP_W-1:0] soft_pp_lo_s2;
  reg  [            SLV_LLR_VEC_N*PP_W-1:0] soft_pp_hi_s2;
  reg  [          SLV_LLR_VEC_N*PROD_W-1:0] soft_prod_s3;
  reg  [SLV_LLR_VEC_N*SLV_SOFT_ROUND_W-1:0] soft_frac_s4;
  reg  [                 SLV_LLR_VEC_N-1:0] soft_big_s4;
  wire [   SLV_LLR_VEC_N*SLV_LLR_INT_W-1:0] soft_sorted;

  genvar i;
  generate
    for (i = 0; i < SLV_LLR_VEC_N; i = i + 1) begin : g_bit
      wire [SLV_PED_W-1:0] d0;
      wire [SLV_PED_W-1:0] d1;
      wire [SLV_PED_W:0] d1_minus_d0;
      wire [SLV_PED_W-1:0] d0_minus_d1;
      wire [PROD_W-1:0] shifted;
      wire [SLV_SOFT_ROUND_W-1:0] frac;
      wire [SLV_SOFT_ROUND_W-1:0] rounded;
      wire [SLV_LLR_INT_W-1:0] mag;
      wire [SLV_LLR_INT_W-1:0] mag_final;
      wire neg_final;

      assign d0 = soft_acc0[i*SLV_PED_W+:SLV_PED_W];
      assign d1 = soft_acc1[i*SLV_PED_W+:SLV_PED_W];

      // distance difference
      assign d1_minus_d0 = {1'b0, d1} - {1'b0, d0};
      assign d0_minus_d1 = d0 - d1;

      always @(posedge clk) begin
        if (soft_acc_done) begin
          soft_neg_s1[i] <= d1_minus_d0[SLV_PED_W];
          soft_mag_s1[i*SLV_PED_W+:SLV_PED_W] <= d1_minus_d0[SLV_PED_W] ? d0_minus_d1 : d1_minus_d0[SLV_PED_W-1:0];
        end
      end

      // two half-width products
      always @(posedge clk) begin
        if (soft_vld_s1) begin
          soft_pp_lo_s2[i*PP_W+:PP_W] <= soft_mag_s1[i*SLV_PED_W+:SLV_PED_W] * soft_gain_s1[HALF_W-1:0];
          soft_pp_hi_s2[i*PP_W+:PP_W] <= soft_mag_s1[i*SLV_PED_W+:SLV_PED_W] * soft_gain_s1[SLV_SOFT_GAIN_W-1:HALF_W];
        end
      end

      always @(posedge clk) begin
        if (soft_vld_s2) begin
          soft_prod_s3[i*PROD_W+:PROD_W] <= {{HALF_W{1'b0}}, soft_pp_lo_s2[i*PP_W+:PP_W]}
              + {soft_pp_hi_s2[i*PP_W+:PP_W], {HALF_W{1'b0}}};
        end
      end

      // exponent shift, one fraction bit kept
      assign shifted = soft_prod_s3[i*PROD_W+:PROD_W] >> soft_shift_s1[SLV_SOFT_SHIFT_W-2:0];

      always @(posedge clk) begin
        if (soft_vld_s3) begin
          if (soft_shift_s1 < 0) begin
            soft_big_s4[i] <= |soft_prod_s3[i*PROD_W+:PROD_W];
            soft_frac_s4[i*SLV_SOFT_ROUND_W+:SLV_SOFT_ROUND_W] <= {SLV_SOFT_ROUND_W{1'b0}};
          end else begin
            soft_big_s4[i] <= |shifted[PROD_W-1:SLV_SOFT_ROUND_W];
            soft_frac_s4[i*SLV_SOFT_ROUND_W+:SLV_SOFT_ROUND_W] <= shifted[SLV_SOFT_ROUND_W-1:0];
          end
        end
      end

      // round half up, clip, sign
      assign frac = soft_frac_s4[i*SLV_SOFT_ROUND_W+:SLV_SOFT_ROUND_W];
      assign rounded = {1'b0, frac[SLV_SOFT_ROUND_W-1:1]} + {{(SLV_SOFT_ROUND_W - 1) {1'b0}}, frac[0]};
      assign mag = (soft_big_s4[i] | (rounded > {1'b0, LLR_MAX})) ? LLR_MAX : rounded[SLV_LLR_INT_W-1:0];
      assign mag_final = soft_relax_s1[i] ? LLR_MAX : mag;
      assign neg_final = soft_relax_s1[i] ? soft_best_s1[i] : soft_neg_s1[i];
      assign soft_sorted[i*SLV_LLR_INT_W+:SLV_LLR_INT_W] = neg_final ? (~mag_final + 1'b1) : mag_final;
    end
  endgenerate

  // back to original columns, nr bit b of layer l from column 2l + b mod 2
  reg     [SLV_LLR_VEC_W-1:0] soft_unsorted;
  reg     [SLV_LLR_INT_W-1:0] soft_pick;
  reg     [SLV_LLR_VEC_W-1:0] soft_llr_q;
  integer                     l;
  integer                     b;
  integer                     p;

  always @(*) begin
    soft_unsorted = {SLV_LLR_VEC_W{1'b0}};
    for (l = 0; l < SLV_NUM_LAYER; l = l + 1) begin
      for (b = 0; b < SLV_BITS_MAX; b = b + 1) begin
        soft_pick = {SLV_LLR_INT_W{1'b0}};
        for (p = 0; p < SLV_REAL_LEVELS; p = p + 1) begin
          soft_pick = soft_pick | ({SLV_LLR_INT_W{soft_sel_s1[(2*l+b%2)*SLV_REAL_LEVELS+p]}} &
              soft_sorted[(p*SLV_SOFT_PAM_BITS+b/2)*SLV_LLR_INT_W+:SLV_LLR_INT_W]);
        end
        if (b[3:1] <= {1'b0, soft_mod_s1}) begin
          soft_unsorted[(l*SLV_BITS_MAX+b)*SLV_LLR_INT_W+:SLV_LLR_INT_W] = soft_pick;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_llr_q <= {SLV_LLR_VEC_W{1'b0}};
    end else if (soft_vld_s4) begin
      soft_llr_q <= soft_unsorted;
    end
  end

  assign soft_llr_valid = soft_vld_s5;
  assign soft_llr       = soft_llr_q;

endmodule
