module slv_irc_rsqrt (
    clk,
    rst_n,
    rsqrt_in_valid,
    rsqrt_in_row,
    rsqrt_in_pivot,
    rsqrt_floor,
    rsqrt_k,
    rsqrt_floored,
    rsqrt_valid,
    rsqrt_row,
    rsqrt_y
);

  // the shared parameter files are larger than this unit needs
  /* verilator lint_off UNUSEDPARAM */
  `include "slv_params.vh"
  `include "slv_irc.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "slv_irc_arith.vh"

  localparam X_W = 19;
  localparam X_FRAC = 17;
  localparam SEED_INDEX_W = 9;
  localparam SEED_W = 14;
  localparam SEED_FRAC = 13;
  localparam SQUARE_W = 19;
  localparam SQUARE_FRAC = 19;
  localparam PRODUCT_FRAC = X_FRAC + SQUARE_FRAC;
  localparam PRODUCT_W = X_W + SQUARE_W;
  localparam CORR_FRAC = 20;
  localparam CORR_W = CORR_FRAC + 3;
  localparam CORR_SHIFT = PRODUCT_FRAC - CORR_FRAC;
  localparam YRAW_W = SEED_W + CORR_W;
  localparam Y_SHIFT = SEED_FRAC + CORR_FRAC + 1 - SLV_IRC_Y_FRAC;
  localparam [SLV_IRC_SH_W-1:0] X_BASE = SLV_IRC_ACC_FRAC - X_FRAC;
  localparam [SLV_IRC_SH_W-1:0] LEAD_BASE = SLV_IRC_ACC_FRAC;
  localparam [SLV_IRC_Y_W-1:0] Y_MAX = 1 << SLV_IRC_Y_FRAC;

  input wire clk;
  input wire rst_n;
  input wire rsqrt_in_valid;
  input wire [1:0] rsqrt_in_row;
  input wire [SLV_IRC_ACC_W-1:0] rsqrt_in_pivot;
  input wire [SLV_IRC_ACC_W-1:0] rsqrt_floor;
  output wire [SLV_IRC_K_W-1:0] rsqrt_k;
  output wire rsqrt_floored;
  output wire rsqrt_valid;
  output wire [1:0] rsqrt_row;
  output wire [SLV_IRC_Y_W-1:0] rsqrt_y;

  // pivot at or below the floor
  wire rsqrt_floored_s0 = ($signed(rsqrt_in_pivot) <= $signed(rsqrt_floor));

  assign rsqrt_floored = rsqrt_in_valid && rsqrt_floored_s0;

  // valid and row along the stages
  reg rsqrt_valid_s1;
  reg rsqrt_valid_s2;
  reg rsqrt_valid_s3;
  reg rsqrt_valid_s4;
  reg rsqrt_valid_s5;
  reg [1:0] rsqrt_row_s1;
  reg [1:0] rsqrt_row_s2;
  reg [1:0] rsqrt_row_s3;
  reg [1:0] rsqrt_row_s4;
  reg [1:0] rsqrt_row_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsqrt_valid_s1 <= 1'b0;
      rsqrt_valid_s2 <= 1'b0;
      rsqrt_valid_s3 <= 1'b0;
      rsqrt_valid_s4 <= 1'b0;
      rsqrt_valid_s5 <= 1'b0;
    end else begin
      rsqrt_valid_s1 <= rsqrt_in_valid;
      rsqrt_valid_s2 <= rsqrt_valid_s1;
      rsqrt_valid_s3 <= rsqrt_valid_s2;
      rsqrt_valid_s4 <= rsqrt_valid_s3;
      rsqrt_valid_s5 <= rsqrt_valid_s4;
    end
  end

  always @(posedge clk) begin
    rsqrt_row_s1 <= rsqrt_in_row;
    rsqrt_row_s2 <= rsqrt_row_s1;
    rsqrt_row_s3 <= rsqrt_row_s2;
    rsqrt_row_s4 <= rsqrt_row_s3;
    rsqrt_row_s5 <= rsqrt_row_s4;
  end

  // floored pivot, leading one, k and the normalized x
  wire [SLV_IRC_ACC_W-1:0] rsqrt_pick_s0 = rsqrt_floored_s0 ? rsqrt_floor : rsqrt_in_pivot;
  wire [SLV_IRC_LEAD_W-1:0] rsqrt_lead_s0 = slv_irc_lead(rsqrt_pick_s0);

  // k is the halved distance of the leading one from the unit bit, rounded down
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLV_IRC_SH_W-1:0] rsqrt_lead_rel_s0 =
      {{(SLV_IRC_SH_W - SLV_IRC_LEAD_W) {1'b0}}, rsqrt_lead_s0} - LEAD_BASE;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLV_IRC_K_W-1:0] rsqrt_k_s0 = rsqrt_lead_rel_s0[SLV_IRC_K_W:1];
  wire [SLV_IRC_SH_W-1:0] rsqrt_k_twice_s0 = {
    {(SLV_IRC_SH_W - SLV_IRC_K_W - 1) {rsqrt_k_s0[SLV_IRC_K_W-1]}}, rsqrt_k_s0, 1'b0
  };
  // x keeps the leading one and the bits below it that the seed and the product use
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLV_IRC_ACC_W-1:0] rsqrt_x_full_s0 = slv_irc_shift_floor(
      rsqrt_pick_s0, {SLV_IRC_SH_W{1'b0}} - X_BASE - rsqrt_k_twice_s0
  );
  /* verilator lint_on UNUSEDSIGNAL */

  reg [X_W-1:0] rsqrt_x_s1;

  always @(posedge clk) begin
    rsqrt_x_s1 <= rsqrt_x_full_s0[X_W-1:0];
  end

  // seed table
  wire [SEED_INDEX_W-1:0] rsqrt_index_s1 = rsqrt_x_s1[X_W-1] ? {1'b1, rsqrt_x_s1[X_W-2-:SEED_INDEX_W-1]}
      : {1'b0, rsqrt_x_s1[X_W-3-:SEED_INDEX_W-1]};
  wire [SEED_W-1:0] rsqrt_seed_s1;
  wire [SQUARE_W-1:0] rsqrt_square_s1;

  slv_irc_seed u_seed (
      .seed_index (rsqrt_index_s1),
      .seed_value (rsqrt_seed_s1),
      .seed_square(rsqrt_square_s1)
  );

  reg  [      X_W-1:0] rsqrt_x_s2;
  reg  [   SEED_W-1:0] rsqrt_seed_s2;
  reg  [ SQUARE_W-1:0] rsqrt_square_s2;
  reg  [PRODUCT_W-1:0] rsqrt_product_s3;
  reg  [   SEED_W-1:0] rsqrt_seed_s3;
  reg  [   SEED_W-1:0] rsqrt_seed_s4;
  reg  [   CORR_W-1:0] rsqrt_corr_s4;
  reg  [   YRAW_W-1:0] rsqrt_yraw_s5;

  // newton step, x s^2, the correction 3 - x s^2 and s times the correction
  wire [  PRODUCT_W:0] rsqrt_three_s3 = 3 << PRODUCT_FRAC;
  wire [  PRODUCT_W:0] rsqrt_diff_s3 = rsqrt_three_s3 - {1'b0, rsqrt_product_s3};
  // the correction keeps CORR_FRAC fraction bits, the rest is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  PRODUCT_W:0] rsqrt_diff_shifted_s3 = $signed(rsqrt_diff_s3) >>> CORR_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    rsqrt_x_s2       <= rsqrt_x_s1;
    rsqrt_seed_s2    <= rsqrt_seed_s1;
    rsqrt_square_s2  <= rsqrt_square_s1;
    rsqrt_product_s3 <= rsqrt_x_s2 * rsqrt_square_s2;
    rsqrt_seed_s3    <= rsqrt_seed_s2;
    rsqrt_corr_s4    <= rsqrt_diff_shifted_s3[CORR_W-1:0];
    rsqrt_seed_s4    <= rsqrt_seed_s3;
    rsqrt_yraw_s5    <= $signed({1'b0, rsqrt_seed_s4}) * $signed(rsqrt_corr_s4);
  end

  // round, limit to one
  // the rounded product keeps the bits above Y_SHIFT
  /* verilator lint_off UNUSEDSIGNAL */
  wire [YRAW_W-1:0] rsqrt_yround_s5 = $signed(rsqrt_yraw_s5 + (1 << (Y_SHIFT - 1))) >>> Y_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLV_IRC_Y_W-1:0] rsqrt_y_s5 = ($signed(
      rsqrt_yround_s5
  ) > $signed(
      {{(YRAW_W - SLV_IRC_Y_W) {1'b0}}, Y_MAX}
  )) ? Y_MAX : rsqrt_yround_s5[SLV_IRC_Y_W-1:0];


  assign rsqrt_k = rsqrt_k_s0;
  assign rsqrt_valid = rsqrt_valid_s5;
  assign rsqrt_row = rsqrt_row_s5;
  assign rsqrt_y = rsqrt_y_s5;

endmodule
