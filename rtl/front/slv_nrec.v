module slv_nrec (
    clk,
    rst_n,
    nrec_in_valid,
    nrec_in_var,
    nrec_in_tag,
    nrec_out_valid,
    nrec_out,
    nrec_out_tag
);

  // the shared parameter file is larger than this unit needs
  /* verilator lint_off UNUSEDPARAM */
  `include "slv_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter TAG_W = 1;

  input wire clk;
  input wire rst_n;
  input wire nrec_in_valid;
  input wire [SLV_NVAR_W-1:0] nrec_in_var;
  input wire [TAG_W-1:0] nrec_in_tag;
  output reg nrec_out_valid;
  output reg [SLV_NREC_W-1:0] nrec_out;
  output reg [TAG_W-1:0] nrec_out_tag;

  localparam SEED_INDEX_W = 8;
  localparam SEED_W = 11;
  localparam PRODUCT_W = SLV_NREC_MANT_W + SEED_W;
  localparam CORRECTION_W = 20;
  localparam RESULT_W = SEED_W + CORRECTION_W;
  localparam ROUND_SHIFT = SEED_W + CORRECTION_W - 1 - SLV_NREC_MANT_FRAC - 1;
  localparam LEAD_W = 4;
  localparam [SLV_NREC_EXP_W-1:0] EXP_BASE = SLV_NVAR_FRAC - 1;
  localparam [SLV_NREC_MANT_W-1:0] MANT_ONE = 1 << SLV_NREC_MANT_FRAC;
  localparam [SLV_NREC_MANT_W-1:0] MANT_MAX = {SLV_NREC_MANT_W{1'b1}};

  // leading one and normalize
  reg     [     SLV_NVAR_W-1:0] nrec_var_s0;
  reg     [         LEAD_W-1:0] nrec_lead_s0;
  reg     [SLV_NREC_MANT_W-1:0] nrec_norm_s0;
  integer                       bit_idx;

  always @(*) begin
    nrec_var_s0  = (nrec_in_var == {SLV_NVAR_W{1'b0}}) ? {{(SLV_NVAR_W - 1) {1'b0}}, 1'b1} : nrec_in_var;
    nrec_lead_s0 = {LEAD_W{1'b0}};
    for (bit_idx = 0; bit_idx < SLV_NVAR_W; bit_idx = bit_idx + 1) begin
      if (nrec_var_s0[bit_idx]) begin
        nrec_lead_s0 = bit_idx[LEAD_W-1:0];
      end
    end
    nrec_norm_s0 = nrec_var_s0 << (SLV_NVAR_W - 1 - nrec_lead_s0);
  end

  reg                       nrec_valid_s1;
  reg [SLV_NREC_MANT_W-1:0] nrec_norm_s1;
  reg [ SLV_NREC_EXP_W-1:0] nrec_exp_s1;
  reg                       nrec_pow2_s1;
  reg [          TAG_W-1:0] nrec_tag_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nrec_valid_s1 <= 1'b0;
    end else begin
      nrec_valid_s1 <= nrec_in_valid;
    end
  end

  always @(posedge clk) begin
    nrec_norm_s1 <= nrec_norm_s0;
    nrec_exp_s1  <= EXP_BASE - {{(SLV_NREC_EXP_W - LEAD_W) {1'b0}}, nrec_lead_s0};
    nrec_pow2_s1 <= (nrec_norm_s0 == MANT_ONE);
    nrec_tag_s1  <= nrec_in_tag;
  end

  // seed and first product
  wire [SEED_W-1:0] nrec_seed_s1;

  slv_chan_nrec_seed u_seed (
      .seed_index(nrec_norm_s1[SLV_NREC_MANT_W-2-:SEED_INDEX_W]),
      .seed_value(nrec_seed_s1)
  );

  reg                      nrec_valid_s2;
  // product bits below the correction's last place are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg [     PRODUCT_W-1:0] nrec_product_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [        SEED_W-1:0] nrec_seed_s2;
  reg [SLV_NREC_EXP_W-1:0] nrec_exp_s2;
  reg                      nrec_pow2_s2;
  reg [         TAG_W-1:0] nrec_tag_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nrec_valid_s2 <= 1'b0;
    end else begin
      nrec_valid_s2 <= nrec_valid_s1;
    end
  end

  always @(posedge clk) begin
    nrec_product_s2 <= nrec_norm_s1 * nrec_seed_s1;
    nrec_seed_s2    <= nrec_seed_s1;
    nrec_exp_s2     <= nrec_exp_s1;
    nrec_pow2_s2    <= nrec_pow2_s1;
    nrec_tag_s2     <= nrec_tag_s1;
  end

  // newton step and rounding
  // the one's complement stands in for 2 - product, which saves the carry chain and
  // costs one unit in the last place of the correction
  wire [        CORRECTION_W-1:0] nrec_correction_s2 = ~nrec_product_s2[PRODUCT_W-1-:CORRECTION_W];
  wire [            RESULT_W-1:0] nrec_recip_s2 = nrec_seed_s2 * nrec_correction_s2;
  // the rounding shift drops the low bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [            RESULT_W-1:0] nrec_rounded_s2 = nrec_recip_s2 + (1 << (ROUND_SHIFT - 1));
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RESULT_W-ROUND_SHIFT-1:0] nrec_shifted_s2 = nrec_rounded_s2[RESULT_W-1:ROUND_SHIFT];
  reg  [     SLV_NREC_MANT_W-1:0] nrec_mant_s2;

  always @(*) begin
    if (nrec_pow2_s2) begin
      nrec_mant_s2 = MANT_ONE;
    end else if (nrec_shifted_s2 > {1'b0, MANT_MAX}) begin
      nrec_mant_s2 = MANT_MAX;
    end else begin
      nrec_mant_s2 = nrec_shifted_s2[SLV_NREC_MANT_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nrec_out_valid <= 1'b0;
    end else begin
      nrec_out_valid <= nrec_valid_s2;
    end
  end

  always @(posedge clk) begin
    nrec_out     <= {nrec_exp_s2 + {{(SLV_NREC_EXP_W - 1) {1'b0}}, nrec_pow2_s2}, nrec_mant_s2};
    nrec_out_tag <= nrec_tag_s2;
  end

endmodule
