module slv_cordic_pair (
    pair_u,
    pair_v,
    pair_step,
    pair_comp,
    pair_lead,
    pair_flip,
    pair_first,
    pair_second,
    pair_u_next,
    pair_v_next
);

  `include "slv_qr.vh"

  localparam GAIN_W = SLV_QR_GAIN_FRAC + 2;
  localparam PROD_W = SLV_QR_WORK_W + GAIN_W;

  input wire [SLV_QR_WORK_W-1:0] pair_u;
  input wire [SLV_QR_WORK_W-1:0] pair_v;
  input wire [1:0] pair_step;
  input wire pair_comp;
  input wire pair_lead;
  input wire pair_flip;
  input wire pair_first;
  input wire pair_second;
  output wire [SLV_QR_WORK_W-1:0] pair_u_next;
  output wire [SLV_QR_WORK_W-1:0] pair_v_next;

  localparam signed [GAIN_W-1:0] GAIN_INV = SLV_QR_GAIN_INV;

  wire signed [SLV_QR_WORK_W-1:0] u_in;
  wire signed [SLV_QR_WORK_W-1:0] v_in;
  wire signed [SLV_QR_WORK_W-1:0] u_pre;
  wire signed [SLV_QR_WORK_W-1:0] v_pre;
  reg signed [SLV_QR_WORK_W-1:0] u_shift_a;
  reg signed [SLV_QR_WORK_W-1:0] u_shift_b;
  reg signed [SLV_QR_WORK_W-1:0] u_shift_c;
  reg signed [SLV_QR_WORK_W-1:0] v_shift_a;
  reg signed [SLV_QR_WORK_W-1:0] v_shift_b;
  reg signed [SLV_QR_WORK_W-1:0] v_shift_c;
  wire signed [SLV_QR_WORK_W-1:0] u_term_a;
  wire signed [SLV_QR_WORK_W-1:0] u_term_c;
  wire signed [SLV_QR_WORK_W-1:0] v_term_a;
  wire signed [SLV_QR_WORK_W-1:0] v_term_c;
  wire signed [SLV_QR_WORK_W-1:0] u_plus;
  wire signed [SLV_QR_WORK_W-1:0] u_minus;
  wire signed [SLV_QR_WORK_W-1:0] v_plus;
  wire signed [SLV_QR_WORK_W-1:0] v_minus;
  wire signed [SLV_QR_WORK_W-1:0] u_fine;
  wire signed [SLV_QR_WORK_W-1:0] v_fine;
  // the product keeps its dropped fraction and sign extension
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD_W-1:0] u_prod;
  wire signed [PROD_W-1:0] v_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLV_QR_WORK_W-1:0] u_rot;
  wire [SLV_QR_WORK_W-1:0] v_rot;
  wire [SLV_QR_WORK_W-1:0] u_gain;
  wire [SLV_QR_WORK_W-1:0] v_gain;

  assign u_in  = pair_u;
  assign v_in  = pair_v;

  // quadrant pre-rotation
  assign u_pre = pair_flip ? (pair_first ? v_in : -v_in) : u_in;
  assign v_pre = pair_flip ? (pair_first ? -u_in : u_in) : v_in;

  // shifts of micro-rotations 2k and 2k+1 and of their product term
  always @* begin
    case (pair_step)
      2'd0: begin
        u_shift_a = u_pre;
        u_shift_b = u_pre >>> 1;
        u_shift_c = u_pre >>> 1;
        v_shift_a = v_pre;
        v_shift_b = v_pre >>> 1;
        v_shift_c = v_pre >>> 1;
      end
      2'd1: begin
        u_shift_a = u_pre >>> 2;
        u_shift_b = u_pre >>> 3;
        u_shift_c = u_pre >>> 5;
        v_shift_a = v_pre >>> 2;
        v_shift_b = v_pre >>> 3;
        v_shift_c = v_pre >>> 5;
      end
      2'd2: begin
        u_shift_a = u_pre >>> 4;
        u_shift_b = u_pre >>> 5;
        u_shift_c = u_pre >>> 9;
        v_shift_a = v_pre >>> 4;
        v_shift_b = v_pre >>> 5;
        v_shift_c = v_pre >>> 9;
      end
      default: begin
        u_shift_a = u_pre >>> 6;
        u_shift_b = u_pre >>> 7;
        u_shift_c = u_pre >>> 13;
        v_shift_a = v_pre >>> 6;
        v_shift_b = v_pre >>> 7;
        v_shift_c = v_pre >>> 13;
      end
    endcase
  end

  // both outcomes of the second direction
  // The first direction comes from a register, so only the final select waits on
  // the leader's first micro-rotation.
  assign u_term_a = pair_first ? v_shift_a : -v_shift_a;
  assign u_term_c = pair_first ? u_shift_c : -u_shift_c;
  assign v_term_a = pair_first ? u_shift_a : -u_shift_a;
  assign v_term_c = pair_first ? v_shift_c : -v_shift_c;
  assign u_plus = u_pre + u_term_a + v_shift_b - u_term_c;
  assign u_minus = u_pre + u_term_a - v_shift_b + u_term_c;
  assign v_plus = v_pre - v_term_a - u_shift_b - v_term_c;
  assign v_minus = v_pre - v_term_a + u_shift_b + v_term_c;
  assign u_rot = pair_second ? u_plus : u_minus;
  assign v_rot = pair_second ? v_plus : v_minus;

  // correction micro-rotation and gain compensation, leader onto the positive axis
  assign u_fine = pair_first ? v_in >>> SLV_QR_ITER : -(v_in >>> SLV_QR_ITER);
  assign v_fine = pair_first ? u_in >>> SLV_QR_ITER : -(u_in >>> SLV_QR_ITER);
  assign u_prod = u_in * GAIN_INV + u_fine * GAIN_INV;
  assign v_prod = v_in * GAIN_INV - v_fine * GAIN_INV;
  assign u_gain = (pair_lead && u_prod[PROD_W-1]) ? {SLV_QR_WORK_W{1'b0}} :
      u_prod[SLV_QR_GAIN_FRAC+:SLV_QR_WORK_W];
  assign v_gain = pair_lead ? {SLV_QR_WORK_W{1'b0}} : v_prod[SLV_QR_GAIN_FRAC+:SLV_QR_WORK_W];

  assign pair_u_next = pair_comp ? u_gain : u_rot;
  assign pair_v_next = pair_comp ? v_gain : v_rot;

endmodule
