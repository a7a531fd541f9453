module slv_soft_gain (
    clk,
    soft_mod,
    soft_scale,
    soft_nrec,
    soft_gain_mant,
    soft_gain_shift
);

  `include "slv_params.vh"
  `include "slv_soft.vh"

  input wire clk;
  input wire [SLV_MOD_W-1:0] soft_mod;
  input wire [SLV_SCALE_W-1:0] soft_scale;
  input wire [SLV_NREC_W-1:0] soft_nrec;
  output wire [SLV_SOFT_GAIN_W-1:0] soft_gain_mant;
  output wire [SLV_SOFT_SHIFT_W-1:0] soft_gain_shift;

  localparam C2_W = 16;
  localparam C2_SHIFT_W = 3;
  localparam P1_W = C2_W + SLV_NREC_MANT_W;
  localparam P2_W = P1_W + SLV_SCALE_W;
  localparam POS_W = 6;
  localparam [POS_W-1:0] NORM_POS = SLV_SOFT_GAIN_W - 1;

  // 7 llr, 8 distance, 15 mantissa, 4 scale and 16 c2 fraction bits, less one kept for rounding
  localparam signed [SLV_SOFT_SHIFT_W-1:0] SHIFT_BASE = 35;

  // c2 = mantissa / 2^(16 + shift), mantissa round(2^(16 + shift) / {2, 10, 42, 170})
  reg [C2_W-1:0] soft_c2_mant;
  reg [C2_SHIFT_W-1:0] soft_c2_shift;

  always @(*) begin
    case (soft_mod)
      SLV_MOD_QPSK: begin
        soft_c2_mant  = 16'd32768;
        soft_c2_shift = 3'd0;
      end
      SLV_MOD_QAM16: begin
        soft_c2_mant  = 16'd52429;
        soft_c2_shift = 3'd3;
      end
      SLV_MOD_QAM64: begin
        soft_c2_mant  = 16'd49932;
        soft_c2_shift = 3'd5;
      end
      default: begin
        soft_c2_mant  = 16'd49345;
        soft_c2_shift = 3'd7;
      end
    endcase
  end

  // c2 times mantissa
  reg [P1_W-1:0] soft_p1_g1;

  always @(posedge clk) begin
    soft_p1_g1 <= soft_c2_mant * soft_nrec[SLV_NREC_MANT_W-1:0];
  end

  // times llr scale
  reg [P2_W-1:0] soft_p2_g2;

  always @(posedge clk) begin
    soft_p2_g2 <= soft_p1_g1 * soft_scale;
  end

  // leading one
  reg [POS_W-1:0] soft_pos;
  reg [P2_W-1:0] soft_p2_g3;
  reg [POS_W-1:0] soft_pos_g3;
  integer k;

  always @(*) begin
    soft_pos = {POS_W{1'b0}};
    for (k = 0; k < P2_W; k = k + 1) begin
      if (soft_p2_g2[k]) begin
        soft_pos = k[POS_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    soft_p2_g3  <= soft_p2_g2;
    soft_pos_g3 <= soft_pos;
  end

  // normalize and total shift
  wire                               soft_norm;
  wire        [           POS_W-1:0] soft_gexp;
  // only the 16 bits from the leading one down are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [            P2_W-1:0] soft_p2_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [SLV_SOFT_SHIFT_W-1:0] soft_shift;
  reg         [ SLV_SOFT_GAIN_W-1:0] soft_gain_mant_g4;
  reg signed  [SLV_SOFT_SHIFT_W-1:0] soft_gain_shift_g4;

  assign soft_norm = soft_pos_g3 >= NORM_POS;
  assign soft_gexp = soft_norm ? soft_pos_g3 - NORM_POS : {POS_W{1'b0}};
  assign soft_p2_norm = soft_p2_g3 >> soft_gexp;
  assign soft_shift = SHIFT_BASE + $signed(
      {{(SLV_SOFT_SHIFT_W - C2_SHIFT_W) {1'b0}}, soft_c2_shift}
  ) - $signed(
      {{(SLV_SOFT_SHIFT_W - POS_W) {1'b0}}, soft_gexp}
  ) - $signed(
      {{(SLV_SOFT_SHIFT_W - SLV_NREC_EXP_W) {soft_nrec[SLV_NREC_W-1]}}, soft_nrec[SLV_NREC_W-1:SLV_NREC_MANT_W]}
  );

  always @(posedge clk) begin
    soft_gain_mant_g4  <= soft_p2_norm[SLV_SOFT_GAIN_W-1:0];
    soft_gain_shift_g4 <= soft_shift;
  end

  assign soft_gain_mant  = soft_gain_mant_g4;
  assign soft_gain_shift = soft_gain_shift_g4;

endmodule
