module slv_qr_sort (
    clk,
    rst_n,
    sort_in_valid,
    sort_in_h,
    sort_in_y,
    sort_in_layers,
    sort_in_mod,
    sort_valid_s7,
    sort_re,
    sort_im,
    sort_perm
);

  `include "slv_params.vh"
  `include "slv_qr.vh"

  localparam COLS = SLV_NUM_LAYER + SLV_TILE_VEC;
  localparam STATE_W = SLV_NUM_ANT * COLS * SLV_QR_WORK_W;
  localparam SCALE_W = SLV_QR_SCALE_FRAC + 5;
  localparam SCALE_SHIFT = SLV_SAMPLE_FRAC + SLV_QR_SCALE_FRAC - SLV_QR_WORK_FRAC;
  localparam PROD_W = SLV_QR_WORK_W + SCALE_SHIFT;
  localparam H_SHIFT = SLV_QR_WORK_FRAC - SLV_SAMPLE_FRAC;
  localparam Y_VALUES = 2 * SLV_TILE_VEC * SLV_NUM_ANT;

  // sqrt(2), sqrt(10), sqrt(42) and sqrt(170) with 12 fractional bits
  localparam [SCALE_W-1:0] SCALE_QPSK = 5793;
  localparam [SCALE_W-1:0] SCALE_QAM16 = 12953;
  localparam [SCALE_W-1:0] SCALE_QAM64 = 26545;
  localparam [SCALE_W-1:0] SCALE_QAM256 = 53405;

  input wire clk;
  input wire rst_n;
  input wire sort_in_valid;
  input wire [SLV_H_W-1:0] sort_in_h;
  input wire [SLV_TILE_Y_W-1:0] sort_in_y;
  input wire [SLV_LAYERS_W-1:0] sort_in_layers;
  input wire [SLV_MOD_W-1:0] sort_in_mod;
  output wire sort_valid_s7;
  output wire [STATE_W-1:0] sort_re;
  output wire [STATE_W-1:0] sort_im;
  output wire [SLV_LAYER_PERM_W-1:0] sort_perm;

  reg sort_valid_s0;
  reg [SLV_H_W-1:0] sort_h_s0;
  reg [SLV_TILE_Y_W-1:0] sort_y_s0;
  reg [SLV_LAYERS_W-1:0] sort_layers_s0;
  reg [SLV_MOD_W-1:0] sort_mod_s0;
  reg [Y_VALUES*SLV_QR_WORK_W-1:0] sort_y_s1;
  reg [SCALE_W-1:0] sort_scale_s0;

  wire [Y_VALUES*SLV_QR_WORK_W-1:0] sort_y_scaled;
  wire [SLV_NUM_LAYER-1:0] sort_active;
  wire [SLV_NUM_LAYER*SLV_NUM_LAYER-1:0] sort_select;

  genvar row;
  genvar col;
  genvar other;
  genvar index;

  // valid pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sort_valid_s0 <= 1'b0;
    end else begin
      sort_valid_s0 <= sort_in_valid;
    end
  end

  // input capture
  // H, the layer count and the scaled y stay in their registers until the
  // state is loaded, which the 40-cycle tile spacing allows. A start that
  // breaks the spacing restarts the rotations anyway, and the earlier tile is
  // dropped.
  always @(posedge clk) begin
    if (sort_in_valid) begin
      sort_h_s0 <= sort_in_h;
      sort_y_s0 <= sort_in_y;
      sort_layers_s0 <= sort_in_layers;
      sort_mod_s0 <= sort_in_mod;
    end
  end

  always @* begin
    case (sort_mod_s0)
      SLV_MOD_QPSK: sort_scale_s0 = SCALE_QPSK;
      SLV_MOD_QAM16: sort_scale_s0 = SCALE_QAM16;
      SLV_MOD_QAM64: sort_scale_s0 = SCALE_QAM64;
      default: sort_scale_s0 = SCALE_QAM256;
    endcase
  end

  // received samples in symbol units
  generate
    for (index = 0; index < Y_VALUES; index = index + 1) begin : g_scale
      wire signed [SLV_SAMPLE_W-1:0] y_sample;
      // the low bits are the dropped fraction
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [PROD_W-1:0] y_prod;
      /* verilator lint_on UNUSEDSIGNAL */

      assign y_sample = sort_y_s0[index*SLV_SAMPLE_W+:SLV_SAMPLE_W];
      assign y_prod = y_sample * $signed(sort_scale_s0);
      assign sort_y_scaled[index*SLV_QR_WORK_W+:SLV_QR_WORK_W] = y_prod[SCALE_SHIFT+:SLV_QR_WORK_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (sort_valid_s0) begin
      sort_y_s1 <= sort_y_scaled;
    end
  end

  // detection order
  slv_qr_order u_order (
      .clk            (clk),
      .rst_n          (rst_n),
      .order_in_valid (sort_valid_s0),
      .order_in_h     (sort_h_s0),
      .order_in_layers(sort_layers_s0),
      .order_valid_s7 (sort_valid_s7),
      .order_perm     (sort_perm)
  );

  // permutation and sorted channel
  generate
    for (col = 0; col < SLV_NUM_LAYER; col = col + 1) begin : g_position
      assign sort_active[col] = col < sort_layers_s0;
      for (other = 0; other < SLV_NUM_LAYER; other = other + 1) begin : g_select
        assign sort_select[col*SLV_NUM_LAYER+other] = sort_perm[col*2+:2] == other;
      end

      for (row = 0; row < SLV_NUM_ANT; row = row + 1) begin : g_row
        reg [SLV_CPLX_W-1:0] h_sorted;
        wire signed [SLV_SAMPLE_W-1:0] h_re;
        wire signed [SLV_SAMPLE_W-1:0] h_im;
        integer layer;

        always @* begin
          h_sorted = {SLV_CPLX_W{1'b0}};
          for (layer = 0; layer < SLV_NUM_LAYER; layer = layer + 1) begin
            if (sort_select[col*SLV_NUM_LAYER+layer] && sort_active[layer]) begin
              h_sorted = h_sorted | sort_h_s0[(row*SLV_NUM_LAYER+layer)*SLV_CPLX_W+:SLV_CPLX_W];
            end
          end
        end

        assign h_re = h_sorted[0+:SLV_SAMPLE_W];
        assign h_im = h_sorted[SLV_SAMPLE_W+:SLV_SAMPLE_W];
        assign sort_re[(row*COLS+col)*SLV_QR_WORK_W+:SLV_QR_WORK_W] = {
          {(SLV_QR_WORK_W - SLV_SAMPLE_W - H_SHIFT) {h_re[SLV_SAMPLE_W-1]}}, h_re, {H_SHIFT{1'b0}}
        };
        assign sort_im[(row*COLS+col)*SLV_QR_WORK_W+:SLV_QR_WORK_W] = {
          {(SLV_QR_WORK_W - SLV_SAMPLE_W - H_SHIFT) {h_im[SLV_SAMPLE_W-1]}}, h_im, {H_SHIFT{1'b0}}
        };
      end
    end
  endgenerate

  // received vectors as state columns 4 to 7
  generate
    for (row = 0; row < SLV_NUM_ANT; row = row + 1) begin : g_y_row
      for (col = 0; col < SLV_TILE_VEC; col = col + 1) begin : g_y_col
        assign sort_re[(row*COLS+SLV_NUM_LAYER+col)*SLV_QR_WORK_W+:SLV_QR_WORK_W] =
            sort_y_s1[(2*(col*SLV_NUM_ANT+row))*SLV_QR_WORK_W+:SLV_QR_WORK_W];
        assign sort_im[(row*COLS+SLV_NUM_LAYER+col)*SLV_QR_WORK_W+:SLV_QR_WORK_W] =
            sort_y_s1[(2*(col*SLV_NUM_ANT+row)+1)*SLV_QR_WORK_W+:SLV_QR_WORK_W];
      end
    end
  endgenerate

endmodule
