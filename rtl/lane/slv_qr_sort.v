module slv_qr_sort (
    clk,
    rst_n,
    sort_in_valid,
    sort_in_h,
    sort_in_y,
    sort_in_layers,
    sort_in_mod,
    sort_valid_s2,
    sort_re,
    sort_im,
    sort_perm
);

  `include "slv_params.vh"
  `include "slv_qr.vh"

  localparam COLS = SLV_NUM_LAYER + SLV_TILE_VEC;
  localparam STATE_W = SLV_NUM_ANT * COLS * SLV_QR_WORK_W;
  localparam POWER_W = 2 * SLV_SAMPLE_W;
  localparam NORM_W = POWER_W + 2;
  localparam SCALE_W = SLV_QR_SCALE_FRAC + 5;
  localparam SCALE_SHIFT = SLV_SAMPLE_FRAC + SLV_QR_SCALE_FRAC - SLV_QR_WORK_FRAC;
  localparam PROD_W = SLV_QR_WORK_W + SCALE_SHIFT;
  localparam H_SHIFT = SLV_QR_WORK_FRAC - SLV_SAMPLE_FRAC;
  localparam Y_VALUES = 2 * SLV_TILE_VEC * SLV_NUM_ANT;
  localparam RANK_W = 2;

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
  output wire sort_valid_s2;
  output wire [STATE_W-1:0] sort_re;
  output wire [STATE_W-1:0] sort_im;
  output wire [SLV_PERM_W-1:0] sort_perm;

  reg sort_valid_s0;
  reg sort_valid_s1;
  reg sort_valid_q2;
  reg [SLV_H_W-1:0] sort_h_s0;
  reg [SLV_H_W-1:0] sort_h_s1;
  reg [SLV_H_W-1:0] sort_h_s2;
  reg [SLV_TILE_Y_W-1:0] sort_y_s0;
  reg [SLV_LAYERS_W-1:0] sort_layers_s0;
  reg [SLV_LAYERS_W-1:0] sort_layers_s1;
  reg [SLV_LAYERS_W-1:0] sort_layers_s2;
  reg [SLV_MOD_W-1:0] sort_mod_s0;
  reg [SLV_NUM_ANT*SLV_NUM_LAYER*POWER_W-1:0] sort_power_s1;
  reg [Y_VALUES*SLV_QR_WORK_W-1:0] sort_y_s1;
  reg [Y_VALUES*SLV_QR_WORK_W-1:0] sort_y_s2;
  reg [SLV_NUM_LAYER*NORM_W-1:0] sort_norm_s2;
  reg [SCALE_W-1:0] sort_scale_s0;

  wire [SLV_NUM_ANT*SLV_NUM_LAYER*POWER_W-1:0] sort_power;
  wire [Y_VALUES*SLV_QR_WORK_W-1:0] sort_y_scaled;
  wire [SLV_NUM_LAYER*NORM_W-1:0] sort_norm;
  wire [SLV_NUM_LAYER-1:0] sort_active;
  wire [SLV_NUM_LAYER*RANK_W-1:0] sort_rank;
  wire [SLV_NUM_LAYER*SLV_NUM_LAYER-1:0] sort_ahead;
  wire [SLV_NUM_LAYER*SLV_NUM_LAYER-1:0] sort_select;

  genvar row;
  genvar col;
  genvar other;
  genvar index;

  // valid pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sort_valid_s0 <= 1'b0;
      sort_valid_s1 <= 1'b0;
      sort_valid_q2 <= 1'b0;
    end else begin
      sort_valid_s0 <= sort_in_valid;
      sort_valid_s1 <= sort_valid_s0;
      sort_valid_q2 <= sort_valid_s1;
    end
  end

  assign sort_valid_s2 = sort_valid_q2;

  // input capture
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

  // element powers
  generate
    for (index = 0; index < SLV_NUM_ANT * SLV_NUM_LAYER; index = index + 1) begin : g_power
      wire signed [SLV_SAMPLE_W-1:0] h_re;
      wire signed [SLV_SAMPLE_W-1:0] h_im;
      // the sign bit of a sum of squares is always clear
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [POWER_W:0] h_power;
      /* verilator lint_on UNUSEDSIGNAL */

      assign h_re = sort_h_s0[index*SLV_CPLX_W+:SLV_SAMPLE_W];
      assign h_im = sort_h_s0[index*SLV_CPLX_W+SLV_SAMPLE_W+:SLV_SAMPLE_W];
      assign h_power = h_re * h_re + h_im * h_im;
      assign sort_power[index*POWER_W+:POWER_W] = h_power[POWER_W-1:0];
    end
  endgenerate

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
      sort_power_s1 <= sort_power;
      sort_y_s1 <= sort_y_scaled;
      sort_h_s1 <= sort_h_s0;
      sort_layers_s1 <= sort_layers_s0;
    end
  end

  // column norms
  generate
    for (col = 0; col < SLV_NUM_LAYER; col = col + 1) begin : g_norm
      assign sort_norm[col*NORM_W+:NORM_W] =
          {2'b00, sort_power_s1[(0*SLV_NUM_LAYER+col)*POWER_W+:POWER_W]} +
          {2'b00, sort_power_s1[(1*SLV_NUM_LAYER+col)*POWER_W+:POWER_W]} +
          {2'b00, sort_power_s1[(2*SLV_NUM_LAYER+col)*POWER_W+:POWER_W]} +
          {2'b00, sort_power_s1[(3*SLV_NUM_LAYER+col)*POWER_W+:POWER_W]};
    end
  endgenerate

  always @(posedge clk) begin
    if (sort_valid_s1) begin
      sort_norm_s2 <= sort_norm;
      sort_y_s2 <= sort_y_s1;
      sort_h_s2 <= sort_h_s1;
      sort_layers_s2 <= sort_layers_s1;
    end
  end

  // rank of each layer, weakest first, ties to the lower index
  generate
    for (col = 0; col < SLV_NUM_LAYER; col = col + 1) begin : g_rank
      localparam [RANK_W-1:0] OWN_RANK = col;

      assign sort_active[col] = col < sort_layers_s2;
      for (other = 0; other < SLV_NUM_LAYER; other = other + 1) begin : g_pair
        if (other < col) begin : g_lower
          assign sort_ahead[col*SLV_NUM_LAYER+other] = sort_active[other] &&
              (sort_norm_s2[other*NORM_W+:NORM_W] <= sort_norm_s2[col*NORM_W+:NORM_W]);
        end else if (other > col) begin : g_upper
          assign sort_ahead[col*SLV_NUM_LAYER+other] = sort_active[other] &&
              (sort_norm_s2[other*NORM_W+:NORM_W] < sort_norm_s2[col*NORM_W+:NORM_W]);
        end else begin : g_self
          assign sort_ahead[col*SLV_NUM_LAYER+other] = 1'b0;
        end
      end
      // inactive layers keep their own position
      assign sort_rank[col*RANK_W+:RANK_W] = !sort_active[col] ? OWN_RANK :
          {1'b0, sort_ahead[col*SLV_NUM_LAYER+0]} + {1'b0, sort_ahead[col*SLV_NUM_LAYER+1]} +
          {1'b0, sort_ahead[col*SLV_NUM_LAYER+2]} + {1'b0, sort_ahead[col*SLV_NUM_LAYER+3]};
    end
  endgenerate

  // permutation and sorted channel
  generate
    for (col = 0; col < SLV_NUM_LAYER; col = col + 1) begin : g_position
      for (other = 0; other < SLV_NUM_LAYER; other = other + 1) begin : g_select
        assign sort_select[col*SLV_NUM_LAYER+other] = sort_rank[other*RANK_W+:RANK_W] == col;
      end
      assign sort_perm[col*2+:2] = {
        sort_select[col*SLV_NUM_LAYER+3] | sort_select[col*SLV_NUM_LAYER+2],
        sort_select[col*SLV_NUM_LAYER+3] | sort_select[col*SLV_NUM_LAYER+1]
      };

      for (row = 0; row < SLV_NUM_ANT; row = row + 1) begin : g_row
        reg [SLV_CPLX_W-1:0] h_sorted;
        wire signed [SLV_SAMPLE_W-1:0] h_re;
        wire signed [SLV_SAMPLE_W-1:0] h_im;
        integer layer;

        always @* begin
          h_sorted = {SLV_CPLX_W{1'b0}};
          for (layer = 0; layer < SLV_NUM_LAYER; layer = layer + 1) begin
            if (sort_select[col*SLV_NUM_LAYER+layer] && sort_active[layer]) begin
              h_sorted = h_sorted | sort_h_s2[(row*SLV_NUM_LAYER+layer)*SLV_CPLX_W+:SLV_CPLX_W];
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
            sort_y_s2[(2*(col*SLV_NUM_ANT+row))*SLV_QR_WORK_W+:SLV_QR_WORK_W];
        assign sort_im[(row*COLS+SLV_NUM_LAYER+col)*SLV_QR_WORK_W+:SLV_QR_WORK_W] =
            sort_y_s2[(2*(col*SLV_NUM_ANT+row)+1)*SLV_QR_WORK_W+:SLV_QR_WORK_W];
      end
    end
  endgenerate

endmodule
