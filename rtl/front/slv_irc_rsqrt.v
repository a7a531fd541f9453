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

  parameter ACC_W = 44;
  parameter ACC_FRAC = 34;
  parameter K_W = 6;
  parameter Y_FRAC = 18;

  localparam Y_W = Y_FRAC + 1;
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
  localparam Y_SHIFT = SEED_FRAC + CORR_FRAC + 1 - Y_FRAC;
  localparam SH_W = 8;
  localparam LEAD_W = 6;
  localparam [SH_W-1:0] X_BASE = ACC_FRAC - X_FRAC;
  localparam [SH_W-1:0] LEAD_BASE = ACC_FRAC;
  localparam [Y_W-1:0] Y_MAX = 1 << Y_FRAC;

  input wire clk;
  input wire rst_n;
  input wire rsqrt_in_valid;
  input wire [1:0] rsqrt_in_row;
  input wire [ACC_W-1:0] rsqrt_in_pivot;
  input wire [ACC_W-1:0] rsqrt_floor;
  output wire [K_W-1:0] rsqrt_k;
  output wire rsqrt_floored;
  output wire rsqrt_valid;
  output wire [1:0] rsqrt_row;
  output wire [Y_W-1:0] rsqrt_y;

  // left for a nonnegative amount, right for a negative one
  function [ACC_W-1:0] shift_floor;
    input [ACC_W-1:0] value;
    input [SH_W-1:0] amount;
    begin
      if (amount[SH_W-1]) begin
        shift_floor = $signed(value) >>> (~amount + 1'b1);
      end else begin
        shift_floor = value << amount;
      end
    end
  endfunction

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
  wire    [ ACC_W-1:0] rsqrt_pick_s0 = rsqrt_floored_s0 ? rsqrt_floor : rsqrt_in_pivot;
  reg     [LEAD_W-1:0] rsqrt_lead_s0;
  integer              bit_idx;

  always @(*) begin
    rsqrt_lead_s0 = {LEAD_W{1'b0}};
    for (bit_idx = 0; bit_idx < ACC_W; bit_idx = bit_idx + 1) begin
      if (rsqrt_pick_s0[bit_idx]) begin
        rsqrt_lead_s0 = bit_idx[LEAD_W-1:0];
      end
    end
  end

  // k is the halved distance of the leading one from the unit bit, rounded down
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SH_W-1:0] rsqrt_lead_rel_s0 = {{(SH_W - LEAD_W) {1'b0}}, rsqrt_lead_s0} - LEAD_BASE;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [K_W-1:0] rsqrt_k_s0 = rsqrt_lead_rel_s0[K_W:1];
  wire [SH_W-1:0] rsqrt_k_twice_s0 = {{(SH_W - K_W - 1) {rsqrt_k_s0[K_W-1]}}, rsqrt_k_s0, 1'b0};
  // x keeps the leading one and the bits below it that the seed and the product use
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ACC_W-1:0] rsqrt_x_full_s0 = shift_floor(
      rsqrt_pick_s0, {SH_W{1'b0}} - X_BASE - rsqrt_k_twice_s0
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
  wire [Y_W-1:0] rsqrt_y_s5 = ($signed(
      rsqrt_yround_s5
  ) > $signed(
      {{(YRAW_W - Y_W) {1'b0}}, Y_MAX}
  )) ? Y_MAX : rsqrt_yround_s5[Y_W-1:0];


  assign rsqrt_k = rsqrt_k_s0;
  assign rsqrt_valid = rsqrt_valid_s5;
  assign rsqrt_row = rsqrt_row_s5;
  assign rsqrt_y = rsqrt_y_s5;

endmodule
