module slv_qr_order (
    clk,
    rst_n,
    order_in_valid,
    order_in_h,
    order_in_layers,
    order_valid_s7,
    order_perm
);

  `include "slv_params.vh"
  `include "slv_qr.vh"

  localparam PAIRS = 6;
  localparam TRIPLES = 4;
  localparam LAYER_W = 2;
  localparam ROW_DIAG_W = 2 * SLV_SAMPLE_W;
  localparam ROW_CROSS_W = 2 * SLV_SAMPLE_W + 1;
  localparam DIAG_W = ROW_DIAG_W + 2;
  localparam CROSS_W = ROW_CROSS_W + 2;
  localparam SHIFT_W = 6;
  localparam D_W = SLV_QR_ORDER_W;
  localparam AB_W = SLV_QR_ORDER_W + 1;
  localparam DD_W = 2 * D_W;
  localparam POWER_W = 2 * AB_W;
  localparam MINOR_W = POWER_W + 1;
  localparam MINOR_CMP_W = MINOR_W + 1;
  localparam MN_W = MINOR_W - SLV_QR_ORDER_NARROW;
  localparam PN_W = POWER_W - SLV_QR_ORDER_NARROW;
  localparam TRIPLE_W = 2 * AB_W + 1;
  localparam T_W = TRIPLE_W - SLV_QR_ORDER_NARROW;
  localparam DM_W = D_W + 1 + MN_W;
  localparam DP_W = D_W + PN_W;
  localparam TA_W = T_W + AB_W;
  localparam C_CMP_W = 39;

  // products of one 3x3 minor
  localparam TERMS = 5;
  localparam TERM_DM = 0;
  localparam TERM_TA = 1;
  localparam TERM_TB = 2;
  localparam TERM_DP_IK = 3;
  localparam TERM_DP_IJ = 4;

  localparam [SLV_LAYER_PERM_W-1:0] PERM_IDENTITY = {2'd3, 2'd2, 2'd1, 2'd0};

  input wire clk;
  input wire rst_n;
  input wire order_in_valid;
  input wire [SLV_H_W-1:0] order_in_h;
  input wire [SLV_LAYERS_W-1:0] order_in_layers;
  output wire order_valid_s7;
  output reg [SLV_LAYER_PERM_W-1:0] order_perm;

  reg [7:1] order_valid_q;
  reg [SLV_NUM_LAYER-1:0] order_active_s1;
  reg [SLV_NUM_LAYER-1:1] order_active_s2;
  reg [SLV_NUM_LAYER-1:1] order_active_s3;
  reg [SLV_NUM_LAYER-1:1] order_active_s4;
  reg [SLV_NUM_LAYER-1:1] order_active_s5;
  reg [SLV_NUM_LAYER-1:1] order_active_s6;
  reg order_full_s7;

  reg [SLV_NUM_ANT*SLV_NUM_LAYER*ROW_DIAG_W-1:0] order_row_diag_s1;
  reg [SLV_NUM_ANT*PAIRS*ROW_CROSS_W-1:0] order_row_re_s1;
  reg [SLV_NUM_ANT*PAIRS*ROW_CROSS_W-1:0] order_row_im_s1;
  reg [SLV_NUM_LAYER*DIAG_W-1:0] order_diag_s2;
  reg [PAIRS*CROSS_W-1:0] order_cross_re_s2;
  reg [PAIRS*CROSS_W-1:0] order_cross_im_s2;
  reg [SLV_NUM_LAYER*D_W-1:0] order_d_s3;
  reg [SLV_NUM_LAYER*D_W-1:0] order_d_s4;
  reg [SLV_NUM_LAYER*D_W-1:0] order_d_s5;
  reg [PAIRS*AB_W-1:0] order_a_s3;
  reg [PAIRS*AB_W-1:0] order_a_s4;
  reg [PAIRS*AB_W-1:0] order_b_s3;
  reg [PAIRS*AB_W-1:0] order_b_s4;
  // each of these reaches the 3x3 products for some pairs only, and synthesis
  // drops the registers of the others
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PAIRS*AB_W-1:0] order_a_s5;
  reg [PAIRS*AB_W-1:0] order_b_s5;
  reg [PAIRS*MN_W-1:0] order_mn_s5;
  reg [PAIRS*PN_W-1:0] order_pn_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [PAIRS*DD_W-1:0] order_dd_s4;
  reg [PAIRS*POWER_W-1:0] order_power_s4;
  reg [PAIRS-1:0] order_pair_low_s4;
  reg [PAIRS-1:0] order_pair_low_s5;
  reg [PAIRS-1:0] order_pair_low_s6;
  reg [TRIPLES*T_W-1:0] order_tr_s5;
  reg [TRIPLES*T_W-1:0] order_ti_s5;
  reg [TRIPLES*3-1:0] order_beat_s5;
  reg [TRIPLES*3-1:0] order_beat_s6;
  reg [TRIPLES*DM_W-1:0] order_dm_s6;
  reg [TRIPLES*DP_W-1:0] order_dp_ik_s6;
  reg [TRIPLES*DP_W-1:0] order_dp_ij_s6;
  reg [TRIPLES*TA_W-1:0] order_ta_s6;
  reg [TRIPLES*TA_W-1:0] order_tb_s6;
  reg [PAIRS-1:0] order_root_low_s7;
  reg [SLV_NUM_LAYER*SLV_LAYER_PERM_W-1:0] order_perm_root_s7;
  reg [SLV_LAYER_PERM_W-1:0] order_perm_part_s7;

  wire [SLV_NUM_LAYER-1:0] order_active;
  wire [SLV_NUM_ANT*SLV_NUM_LAYER*ROW_DIAG_W-1:0] order_row_diag;
  wire [SLV_NUM_ANT*PAIRS*ROW_CROSS_W-1:0] order_row_re;
  wire [SLV_NUM_ANT*PAIRS*ROW_CROSS_W-1:0] order_row_im;
  wire [SLV_NUM_LAYER*DIAG_W-1:0] order_diag;
  wire [PAIRS*CROSS_W-1:0] order_cross_re;
  wire [PAIRS*CROSS_W-1:0] order_cross_im;
  wire [DIAG_W-1:0] order_diag_or;
  reg [SHIFT_W-1:0] order_shift;
  wire [SLV_NUM_LAYER*D_W-1:0] order_d;
  wire [PAIRS*AB_W-1:0] order_a;
  wire [PAIRS*AB_W-1:0] order_b;
  wire [PAIRS*DD_W-1:0] order_dd;
  wire [PAIRS*POWER_W-1:0] order_power;
  wire [PAIRS-1:0] order_pair_low;
  wire [PAIRS*MN_W-1:0] order_mn;
  wire [PAIRS*PN_W-1:0] order_pn;
  wire [TRIPLES*T_W-1:0] order_tr;
  wire [TRIPLES*T_W-1:0] order_ti;
  wire [TRIPLES*3-1:0] order_beat;
  wire [TRIPLES*DM_W-1:0] order_dm;
  wire [TRIPLES*DP_W-1:0] order_dp_ik;
  wire [TRIPLES*DP_W-1:0] order_dp_ij;
  wire [TRIPLES*TA_W-1:0] order_ta;
  wire [TRIPLES*TA_W-1:0] order_tb;
  wire [TRIPLES*TERMS*C_CMP_W-1:0] order_term;
  wire [PAIRS-1:0] order_root_low;
  wire [TRIPLES*(SLV_LAYER_PERM_W-LAYER_W)-1:0] order_tail;
  reg [SLV_NUM_LAYER*SLV_LAYER_PERM_W-1:0] order_perm_root;
  reg [SLV_LAYER_PERM_W-1:0] order_perm_part;
  wire [SLV_NUM_LAYER-1:0] order_root_win;

  genvar row;
  genvar layer;
  genvar pair;
  genvar triple;
  integer bit_index;
  integer root;

  // layers of each pair and triple, triple t leaves out layer 3 - t
  function integer pair_first;
    input integer pair_number;
    begin
      case (pair_number)
        0, 1, 2: pair_first = 0;
        3, 4: pair_first = 1;
        default: pair_first = 2;
      endcase
    end
  endfunction

  function integer pair_second;
    input integer pair_number;
    begin
      case (pair_number)
        0: pair_second = 1;
        1, 3: pair_second = 2;
        default: pair_second = 3;
      endcase
    end
  endfunction

  function integer pair_index;
    input integer first;
    input integer second;
    begin
      case (first)
        0: pair_index = second - 1;
        1: pair_index = second + 1;
        default: pair_index = 5;
      endcase
    end
  endfunction

  function integer triple_first;
    input integer triple_number;
    begin
      triple_first = (triple_number == 3) ? 1 : 0;
    end
  endfunction

  function integer triple_middle;
    input integer triple_number;
    begin
      triple_middle = (triple_number >= 2) ? 2 : 1;
    end
  endfunction

  function integer triple_last;
    input integer triple_number;
    begin
      triple_last = (triple_number == 0) ? 2 : 3;
    end
  endfunction

  // positions 2 to 0 of a triple: the triple's pick, then the pick of the pair left
  function [SLV_LAYER_PERM_W-LAYER_W-1:0] order_triple_tail;
    input [LAYER_W-1:0] first;
    input [LAYER_W-1:0] middle;
    input [LAYER_W-1:0] last;
    input [2:0] beat;
    input low_first_middle;
    input low_first_last;
    input low_middle_last;
    begin
      if (beat[0] && beat[1]) begin
        order_triple_tail = low_middle_last ? {first, middle, last} : {first, last, middle};
      end else if (!beat[0] && beat[2]) begin
        order_triple_tail = low_first_last ? {middle, first, last} : {middle, last, first};
      end else begin
        order_triple_tail = low_first_middle ? {last, first, middle} : {last, middle, first};
      end
    end
  endfunction

  // valid pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_valid_q <= 7'd0;
    end else begin
      order_valid_q <= {order_valid_q[6:1], order_in_valid};
    end
  end

  assign order_valid_s7 = order_valid_q[7];

  // row products
  generate
    for (layer = 0; layer < SLV_NUM_LAYER; layer = layer + 1) begin : g_active
      assign order_active[layer] = layer < order_in_layers;
    end

    for (row = 0; row < SLV_NUM_ANT; row = row + 1) begin : g_row
      for (layer = 0; layer < SLV_NUM_LAYER; layer = layer + 1) begin : g_diag
        wire signed [SLV_SAMPLE_W-1:0] h_re;
        wire signed [SLV_SAMPLE_W-1:0] h_im;
        // the sign bit of a sum of squares is always clear
        /* verilator lint_off UNUSEDSIGNAL */
        wire signed [ROW_DIAG_W:0] h_power;
        /* verilator lint_on UNUSEDSIGNAL */

        assign h_re = order_in_h[(row*SLV_NUM_LAYER+layer)*SLV_CPLX_W+:SLV_SAMPLE_W];
        assign h_im = order_in_h[(row*SLV_NUM_LAYER+layer)*SLV_CPLX_W+SLV_SAMPLE_W+:SLV_SAMPLE_W];
        assign h_power = h_re * h_re + h_im * h_im;
        assign order_row_diag[(row*SLV_NUM_LAYER+layer)*ROW_DIAG_W+:ROW_DIAG_W] = h_power[ROW_DIAG_W-1:0];
      end

      for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_cross
        localparam integer FIRST = pair_first(pair);
        localparam integer SECOND = pair_second(pair);
        wire signed [SLV_SAMPLE_W-1:0] first_re;
        wire signed [SLV_SAMPLE_W-1:0] first_im;
        wire signed [SLV_SAMPLE_W-1:0] second_re;
        wire signed [SLV_SAMPLE_W-1:0] second_im;
        wire signed [ ROW_CROSS_W-1:0] cross_re;
        wire signed [ ROW_CROSS_W-1:0] cross_im;

        assign first_re = order_in_h[(row*SLV_NUM_LAYER+FIRST)*SLV_CPLX_W+:SLV_SAMPLE_W];
        assign first_im = order_in_h[(row*SLV_NUM_LAYER+FIRST)*SLV_CPLX_W+SLV_SAMPLE_W+:SLV_SAMPLE_W];
        assign second_re = order_in_h[(row*SLV_NUM_LAYER+SECOND)*SLV_CPLX_W+:SLV_SAMPLE_W];
        assign second_im = order_in_h[(row*SLV_NUM_LAYER+SECOND)*SLV_CPLX_W+SLV_SAMPLE_W+:SLV_SAMPLE_W];
        assign cross_re = first_re * second_re + first_im * second_im;
        assign cross_im = first_re * second_im - first_im * second_re;
        assign order_row_re[(row*PAIRS+pair)*ROW_CROSS_W+:ROW_CROSS_W] = cross_re;
        assign order_row_im[(row*PAIRS+pair)*ROW_CROSS_W+:ROW_CROSS_W] = cross_im;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (order_in_valid) begin
      order_active_s1   <= order_active;
      order_row_diag_s1 <= order_row_diag;
      order_row_re_s1   <= order_row_re;
      order_row_im_s1   <= order_row_im;
    end
  end

  // gram sums
  // Only the diagonals of inactive layers are cleared, which is all the block
  // shift sees. Cross terms of inactive layers reach no minor that is used.
  generate
    for (layer = 0; layer < SLV_NUM_LAYER; layer = layer + 1) begin : g_diag_sum
      wire [DIAG_W-1:0] diag_sum;

      assign diag_sum = {2'b00, order_row_diag_s1[(0*SLV_NUM_LAYER+layer)*ROW_DIAG_W+:ROW_DIAG_W]} +
          {2'b00, order_row_diag_s1[(1*SLV_NUM_LAYER+layer)*ROW_DIAG_W+:ROW_DIAG_W]} +
          {2'b00, order_row_diag_s1[(2*SLV_NUM_LAYER+layer)*ROW_DIAG_W+:ROW_DIAG_W]} +
          {2'b00, order_row_diag_s1[(3*SLV_NUM_LAYER+layer)*ROW_DIAG_W+:ROW_DIAG_W]};
      assign order_diag[layer*DIAG_W+:DIAG_W] = order_active_s1[layer] ? diag_sum : {DIAG_W{1'b0}};
    end

    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_cross_sum
      wire [SLV_NUM_ANT*CROSS_W-1:0] row_re;
      wire [SLV_NUM_ANT*CROSS_W-1:0] row_im;

      for (row = 0; row < SLV_NUM_ANT; row = row + 1) begin : g_extend
        wire [ROW_CROSS_W-1:0] re;
        wire [ROW_CROSS_W-1:0] im;

        assign re = order_row_re_s1[(row*PAIRS+pair)*ROW_CROSS_W+:ROW_CROSS_W];
        assign im = order_row_im_s1[(row*PAIRS+pair)*ROW_CROSS_W+:ROW_CROSS_W];
        assign row_re[row*CROSS_W+:CROSS_W] = {{2{re[ROW_CROSS_W-1]}}, re};
        assign row_im[row*CROSS_W+:CROSS_W] = {{2{im[ROW_CROSS_W-1]}}, im};
      end

      assign order_cross_re[pair*CROSS_W+:CROSS_W] = row_re[0*CROSS_W+:CROSS_W] + row_re[1*CROSS_W+:CROSS_W] +
          row_re[2*CROSS_W+:CROSS_W] + row_re[3*CROSS_W+:CROSS_W];
      assign order_cross_im[pair*CROSS_W+:CROSS_W] = row_im[0*CROSS_W+:CROSS_W] + row_im[1*CROSS_W+:CROSS_W] +
          row_im[2*CROSS_W+:CROSS_W] + row_im[3*CROSS_W+:CROSS_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (order_valid_q[1]) begin
      order_active_s2 <= order_active_s1[SLV_NUM_LAYER-1:1];
      order_diag_s2 <= order_diag;
      order_cross_re_s2 <= order_cross_re;
      order_cross_im_s2 <= order_cross_im;
    end
  end

  // block shift
  // the shift is the bit length of the or of the diagonals. The values are
  // widened by D_W zero bits first, so the same right shift lifts a weak
  // channel exactly.
  assign order_diag_or = order_diag_s2[0*DIAG_W+:DIAG_W] | order_diag_s2[1*DIAG_W+:DIAG_W] |
      order_diag_s2[2*DIAG_W+:DIAG_W] | order_diag_s2[3*DIAG_W+:DIAG_W];

  always @* begin
    order_shift = {SHIFT_W{1'b0}};
    for (bit_index = 0; bit_index < DIAG_W; bit_index = bit_index + 1) begin
      if (order_diag_or[bit_index]) order_shift = bit_index[SHIFT_W-1:0] + 1'b1;
    end
  end

  generate
    for (layer = 0; layer < SLV_NUM_LAYER; layer = layer + 1) begin : g_scale_diag
      // the bits above D_W are clear after the block shift
      /* verilator lint_off UNUSEDSIGNAL */
      wire [DIAG_W+D_W-1:0] shifted;
      /* verilator lint_on UNUSEDSIGNAL */

      assign shifted = {order_diag_s2[layer*DIAG_W+:DIAG_W], {D_W{1'b0}}} >> order_shift;
      assign order_d[layer*D_W+:D_W] = shifted[D_W-1:0];
    end

    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_scale_cross
      wire signed [CROSS_W-1:0] cross_re;
      wire signed [CROSS_W-1:0] cross_im;
      // the bits above AB_W repeat the sign for every active pair
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [CROSS_W+D_W-1:0] shifted_re;
      wire signed [CROSS_W+D_W-1:0] shifted_im;
      /* verilator lint_on UNUSEDSIGNAL */

      assign cross_re = order_cross_re_s2[pair*CROSS_W+:CROSS_W];
      assign cross_im = order_cross_im_s2[pair*CROSS_W+:CROSS_W];
      assign shifted_re = $signed({cross_re, {D_W{1'b0}}}) >>> order_shift;
      assign shifted_im = $signed({cross_im, {D_W{1'b0}}}) >>> order_shift;
      assign order_a[pair*AB_W+:AB_W] = shifted_re[AB_W-1:0];
      assign order_b[pair*AB_W+:AB_W] = shifted_im[AB_W-1:0];
    end
  endgenerate

  always @(posedge clk) begin
    if (order_valid_q[2]) begin
      order_active_s3 <= order_active_s2;
      order_d_s3 <= order_d;
      order_a_s3 <= order_a;
      order_b_s3 <= order_b;
    end
  end

  // 2x2 products and the pair picks
  // A pair's lower layer takes the higher position when the other diagonal is
  // strictly smaller, so equal diagonals send the higher layer up.
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair_product
      localparam integer FIRST = pair_first(pair);
      localparam integer SECOND = pair_second(pair);
      wire [D_W-1:0] d_first;
      wire [D_W-1:0] d_second;
      wire signed [AB_W-1:0] a;
      wire signed [AB_W-1:0] b;
      // the sign bit of a sum of squares is always clear
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [POWER_W:0] power;
      /* verilator lint_on UNUSEDSIGNAL */

      assign d_first = order_d_s3[FIRST*D_W+:D_W];
      assign d_second = order_d_s3[SECOND*D_W+:D_W];
      assign a = order_a_s3[pair*AB_W+:AB_W];
      assign b = order_b_s3[pair*AB_W+:AB_W];
      assign power = a * a + b * b;
      assign order_power[pair*POWER_W+:POWER_W] = power[POWER_W-1:0];
      assign order_dd[pair*DD_W+:DD_W] = d_first * d_second;
      assign order_pair_low[pair] = d_second < d_first;
    end
  endgenerate

  always @(posedge clk) begin
    if (order_valid_q[3]) begin
      order_active_s4 <= order_active_s3;
      order_d_s4 <= order_d_s3;
      order_a_s4 <= order_a_s3;
      order_b_s4 <= order_b_s3;
      order_dd_s4 <= order_dd;
      order_power_s4 <= order_power;
      order_pair_low_s4 <= order_pair_low;
    end
  end

  // 2x2 minors, triple products and the triple picks
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_minor2
      // the low bits are the dropped fraction of the narrowing
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [MINOR_W-1:0] minor;
      wire [POWER_W-1:0] power;
      /* verilator lint_on UNUSEDSIGNAL */

      assign power = order_power_s4[pair*POWER_W+:POWER_W];
      assign minor = {{(MINOR_W - DD_W) {1'b0}}, order_dd_s4[pair*DD_W+:DD_W]} - {1'b0, power};
      assign order_mn[pair*MN_W+:MN_W] = minor[SLV_QR_ORDER_NARROW+:MN_W];
      assign order_pn[pair*PN_W+:PN_W] = power[SLV_QR_ORDER_NARROW+:PN_W];
    end

    for (triple = 0; triple < TRIPLES; triple = triple + 1) begin : g_triple_product
      localparam integer FIRST = triple_first(triple);
      localparam integer MIDDLE = triple_middle(triple);
      localparam integer LAST = triple_last(triple);
      localparam IJ = pair_index(FIRST, MIDDLE);
      localparam IK = pair_index(FIRST, LAST);
      localparam JK = pair_index(MIDDLE, LAST);
      wire signed [AB_W-1:0] a_ij;
      wire signed [AB_W-1:0] b_ij;
      wire signed [AB_W-1:0] a_jk;
      wire signed [AB_W-1:0] b_jk;
      // the low bits are the dropped fraction of the narrowing
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [TRIPLE_W-1:0] product_re;
      wire signed [TRIPLE_W-1:0] product_im;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [MINOR_CMP_W-1:0] dd_ij;
      wire [MINOR_CMP_W-1:0] dd_ik;
      wire [MINOR_CMP_W-1:0] dd_jk;
      wire [MINOR_CMP_W-1:0] power_ij;
      wire [MINOR_CMP_W-1:0] power_ik;
      wire [MINOR_CMP_W-1:0] power_jk;
      wire [MINOR_CMP_W-1:0] jk_less_ik;
      wire [MINOR_CMP_W-1:0] jk_less_ij;
      wire [MINOR_CMP_W-1:0] ik_less_ij;

      assign a_ij = order_a_s4[IJ*AB_W+:AB_W];
      assign b_ij = order_b_s4[IJ*AB_W+:AB_W];
      assign a_jk = order_a_s4[JK*AB_W+:AB_W];
      assign b_jk = order_b_s4[JK*AB_W+:AB_W];
      assign product_re = a_ij * a_jk - b_ij * b_jk;
      assign product_im = a_ij * b_jk + b_ij * a_jk;
      assign order_tr[triple*T_W+:T_W] = product_re[SLV_QR_ORDER_NARROW+:T_W];
      assign order_ti[triple*T_W+:T_W] = product_im[SLV_QR_ORDER_NARROW+:T_W];

      // the pick of each layer leaves the other two, so M_jk < M_ik means the
      // first layer beats the middle one
      assign dd_ij = {{(MINOR_CMP_W - DD_W) {1'b0}}, order_dd_s4[IJ*DD_W+:DD_W]};
      assign dd_ik = {{(MINOR_CMP_W - DD_W) {1'b0}}, order_dd_s4[IK*DD_W+:DD_W]};
      assign dd_jk = {{(MINOR_CMP_W - DD_W) {1'b0}}, order_dd_s4[JK*DD_W+:DD_W]};
      assign power_ij = {{(MINOR_CMP_W - POWER_W) {1'b0}}, order_power_s4[IJ*POWER_W+:POWER_W]};
      assign power_ik = {{(MINOR_CMP_W - POWER_W) {1'b0}}, order_power_s4[IK*POWER_W+:POWER_W]};
      assign power_jk = {{(MINOR_CMP_W - POWER_W) {1'b0}}, order_power_s4[JK*POWER_W+:POWER_W]};
      assign jk_less_ik = dd_jk - power_jk - dd_ik + power_ik;
      assign jk_less_ij = dd_jk - power_jk - dd_ij + power_ij;
      assign ik_less_ij = dd_ik - power_ik - dd_ij + power_ij;
      assign order_beat[triple*3+0] = jk_less_ik[MINOR_CMP_W-1];
      assign order_beat[triple*3+1] = jk_less_ij[MINOR_CMP_W-1];
      assign order_beat[triple*3+2] = ik_less_ij[MINOR_CMP_W-1];
    end
  endgenerate

  always @(posedge clk) begin
    if (order_valid_q[4]) begin
      order_active_s5 <= order_active_s4;
      order_d_s5 <= order_d_s4;
      order_a_s5 <= order_a_s4;
      order_b_s5 <= order_b_s4;
      order_mn_s5 <= order_mn;
      order_pn_s5 <= order_pn;
      order_tr_s5 <= order_tr;
      order_ti_s5 <= order_ti;
      order_beat_s5 <= order_beat;
      order_pair_low_s5 <= order_pair_low_s4;
    end
  end

  // 3x3 products
  generate
    for (triple = 0; triple < TRIPLES; triple = triple + 1) begin : g_minor3_product
      localparam integer FIRST = triple_first(triple);
      localparam integer MIDDLE = triple_middle(triple);
      localparam integer LAST = triple_last(triple);
      localparam IJ = pair_index(FIRST, MIDDLE);
      localparam IK = pair_index(FIRST, LAST);
      localparam JK = pair_index(MIDDLE, LAST);
      wire [D_W-1:0] d_first;
      wire [D_W-1:0] d_middle;
      wire [D_W-1:0] d_last;
      wire signed [MN_W-1:0] mn_jk;
      wire [PN_W-1:0] pn_ik;
      wire [PN_W-1:0] pn_ij;
      wire signed [T_W-1:0] tr;
      wire signed [T_W-1:0] ti;
      wire signed [AB_W-1:0] a_ik;
      wire signed [AB_W-1:0] b_ik;
      wire signed [DM_W-1:0] dm;
      wire signed [TA_W-1:0] ta;
      wire signed [TA_W-1:0] tb;

      assign d_first = order_d_s5[FIRST*D_W+:D_W];
      assign d_middle = order_d_s5[MIDDLE*D_W+:D_W];
      assign d_last = order_d_s5[LAST*D_W+:D_W];
      assign mn_jk = order_mn_s5[JK*MN_W+:MN_W];
      assign pn_ik = order_pn_s5[IK*PN_W+:PN_W];
      assign pn_ij = order_pn_s5[IJ*PN_W+:PN_W];
      assign tr = order_tr_s5[triple*T_W+:T_W];
      assign ti = order_ti_s5[triple*T_W+:T_W];
      assign a_ik = order_a_s5[IK*AB_W+:AB_W];
      assign b_ik = order_b_s5[IK*AB_W+:AB_W];
      assign dm = $signed({1'b0, d_first}) * mn_jk;
      assign ta = tr * a_ik;
      assign tb = ti * b_ik;
      assign order_dm[triple*DM_W+:DM_W] = dm;
      assign order_dp_ik[triple*DP_W+:DP_W] = d_middle * pn_ik;
      assign order_dp_ij[triple*DP_W+:DP_W] = d_last * pn_ij;
      assign order_ta[triple*TA_W+:TA_W] = ta;
      assign order_tb[triple*TA_W+:TA_W] = tb;
    end
  endgenerate

  always @(posedge clk) begin
    if (order_valid_q[5]) begin
      order_active_s6 <= order_active_s5;
      order_dm_s6 <= order_dm;
      order_dp_ik_s6 <= order_dp_ik;
      order_dp_ij_s6 <= order_dp_ij;
      order_ta_s6 <= order_ta;
      order_tb_s6 <= order_tb;
      order_beat_s6 <= order_beat_s5;
      order_pair_low_s6 <= order_pair_low_s5;
    end
  end

  // root picks from the 3x3 minors
  // Each comparison is the sign of one sum of the ten products of two minors,
  // which keeps a single carry chain in the cycle.
  generate
    for (triple = 0; triple < TRIPLES; triple = triple + 1) begin : g_minor3_terms
      wire [DM_W-1:0] dm;
      wire [DP_W-1:0] dp_ik;
      wire [DP_W-1:0] dp_ij;
      wire [TA_W-1:0] ta;
      wire [TA_W-1:0] tb;

      assign dm = order_dm_s6[triple*DM_W+:DM_W];
      assign dp_ik = order_dp_ik_s6[triple*DP_W+:DP_W];
      assign dp_ij = order_dp_ij_s6[triple*DP_W+:DP_W];
      assign ta = order_ta_s6[triple*TA_W+:TA_W];
      assign tb = order_tb_s6[triple*TA_W+:TA_W];

      // C = D_i Mn_jk + 2 Tr A_ik + 2 Ti B_ik - D_j Pn_ik - D_k Pn_ij
      assign order_term[(triple*TERMS+TERM_DM)*C_CMP_W+:C_CMP_W] = {{(C_CMP_W - DM_W) {dm[DM_W-1]}}, dm};
      assign order_term[(triple*TERMS+TERM_TA)*C_CMP_W+:C_CMP_W] = {{(C_CMP_W - TA_W - 1) {ta[TA_W-1]}}, ta, 1'b0};
      assign order_term[(triple*TERMS+TERM_TB)*C_CMP_W+:C_CMP_W] = {{(C_CMP_W - TA_W - 1) {tb[TA_W-1]}}, tb, 1'b0};
      assign order_term[(triple*TERMS+TERM_DP_IK)*C_CMP_W+:C_CMP_W] = {{(C_CMP_W - DP_W) {1'b0}}, dp_ik};
      assign order_term[(triple*TERMS+TERM_DP_IJ)*C_CMP_W+:C_CMP_W] = {{(C_CMP_W - DP_W) {1'b0}}, dp_ij};
    end

    // candidate FIRST leaves the triple 3 - FIRST
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_root_cmp
      localparam integer FIRST = pair_first(pair);
      localparam integer SECOND = pair_second(pair);
      localparam KEEP_FIRST = SLV_NUM_LAYER - 1 - FIRST;
      localparam KEEP_SECOND = SLV_NUM_LAYER - 1 - SECOND;
      wire [TERMS*C_CMP_W-1:0] plus;
      wire [TERMS*C_CMP_W-1:0] minus;
      wire [C_CMP_W-1:0] difference;

      assign plus = order_term[KEEP_FIRST*TERMS*C_CMP_W+:TERMS*C_CMP_W];
      assign minus = order_term[KEEP_SECOND*TERMS*C_CMP_W+:TERMS*C_CMP_W];
      assign difference = plus[TERM_DM*C_CMP_W+:C_CMP_W] + plus[TERM_TA*C_CMP_W+:C_CMP_W] +
          plus[TERM_TB*C_CMP_W+:C_CMP_W] - plus[TERM_DP_IK*C_CMP_W+:C_CMP_W] -
          plus[TERM_DP_IJ*C_CMP_W+:C_CMP_W] - minus[TERM_DM*C_CMP_W+:C_CMP_W] -
          minus[TERM_TA*C_CMP_W+:C_CMP_W] - minus[TERM_TB*C_CMP_W+:C_CMP_W] +
          minus[TERM_DP_IK*C_CMP_W+:C_CMP_W] + minus[TERM_DP_IJ*C_CMP_W+:C_CMP_W];
      assign order_root_low[pair] = difference[C_CMP_W-1];
    end

    for (triple = 0; triple < TRIPLES; triple = triple + 1) begin : g_tail
      localparam integer FIRST = triple_first(triple);
      localparam integer MIDDLE = triple_middle(triple);
      localparam integer LAST = triple_last(triple);
      localparam IJ = pair_index(FIRST, MIDDLE);
      localparam IK = pair_index(FIRST, LAST);
      localparam JK = pair_index(MIDDLE, LAST);

      assign order_tail[triple*(SLV_LAYER_PERM_W-LAYER_W)+:SLV_LAYER_PERM_W-LAYER_W] = order_triple_tail(
          FIRST[LAYER_W-1:0],
          MIDDLE[LAYER_W-1:0],
          LAST[LAYER_W-1:0],
          order_beat_s6[triple*3+:3],
          order_pair_low_s6[IJ],
          order_pair_low_s6[IK],
          order_pair_low_s6[JK]
      );
    end
  endgenerate

  // orders for each root, and for fewer than four layers
  always @* begin
    for (root = 0; root < SLV_NUM_LAYER; root = root + 1) begin
      order_perm_root[root*SLV_LAYER_PERM_W+:SLV_LAYER_PERM_W] = {
        root[LAYER_W-1:0], order_tail[(SLV_NUM_LAYER-1-root)*(SLV_LAYER_PERM_W-LAYER_W)+:SLV_LAYER_PERM_W-LAYER_W]
      };
    end

    if (order_active_s6[2]) begin
      order_perm_part = {2'd3, order_tail[0+:SLV_LAYER_PERM_W-LAYER_W]};
    end else if (order_active_s6[1] && order_pair_low_s6[0]) begin
      order_perm_part = {2'd3, 2'd2, 2'd0, 2'd1};
    end else begin
      order_perm_part = PERM_IDENTITY;
    end
  end

  always @(posedge clk) begin
    if (order_valid_q[6]) begin
      order_full_s7 <= order_active_s6[3];
      order_root_low_s7 <= order_root_low;
      order_perm_root_s7 <= order_perm_root;
      order_perm_part_s7 <= order_perm_part;
    end
  end

  // final select
  assign order_root_win[0] = order_root_low_s7[0] & order_root_low_s7[1] & order_root_low_s7[2];
  assign order_root_win[1] = !order_root_low_s7[0] & order_root_low_s7[3] & order_root_low_s7[4];
  assign order_root_win[2] = !order_root_low_s7[1] & !order_root_low_s7[3] & order_root_low_s7[5];
  assign order_root_win[3] = !order_root_low_s7[2] & !order_root_low_s7[4] & !order_root_low_s7[5];

  always @* begin
    order_perm = order_perm_part_s7;
    if (order_full_s7) begin
      order_perm = {SLV_LAYER_PERM_W{1'b0}};
      for (root = 0; root < SLV_NUM_LAYER; root = root + 1) begin
        order_perm = order_perm | ({SLV_LAYER_PERM_W{order_root_win[root]}} & order_perm_root_s7[root*SLV_LAYER_PERM_W+:SLV_LAYER_PERM_W]);
      end
    end
  end

endmodule
