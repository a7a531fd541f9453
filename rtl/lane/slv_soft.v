module slv_soft (
    clk,
    rst_n,
    kb_cand_start,
    kb_cand_valid,
    kb_cand_path,
    kb_cand_ped,
    soft_in_layers,
    soft_in_mod,
    soft_in_scale,
    soft_in_nrec,
    soft_in_erase,
    soft_in_perm,
    soft_llr_valid,
    soft_llr
);

  `include "slv_params.vh"
  `include "slv_kbest.vh"
  `include "slv_soft.vh"

  input wire clk;
  input wire rst_n;
  input wire kb_cand_start;
  input wire [SLV_CAND_PER_CYCLE-1:0] kb_cand_valid;
  input wire [SLV_CAND_PER_CYCLE*SLV_PATH_W-1:0] kb_cand_path;
  input wire [SLV_CAND_PER_CYCLE*SLV_PED_W-1:0] kb_cand_ped;
  input wire [SLV_LAYERS_W-1:0] soft_in_layers;
  input wire [SLV_MOD_W-1:0] soft_in_mod;
  input wire [SLV_SCALE_W-1:0] soft_in_scale;
  input wire [SLV_NREC_W-1:0] soft_in_nrec;
  input wire soft_in_erase;
  input wire [SLV_PERM_W-1:0] soft_in_perm;
  output wire soft_llr_valid;
  output wire [SLV_LLR_VEC_W-1:0] soft_llr;

  localparam WIN_W = 4;
  localparam [WIN_W-1:0] WIN_LAST = SLV_VEC_PERIOD - 1;

  // pam value to nr bits {b6, b4, b2, b0} of one component
  function [3:0] soft_pam_bits;
    input [SLV_PAM_W-1:0] pam;
    input [SLV_MOD_W-1:0] mod;
    integer rest;
    integer m;
    integer k;
    begin
      soft_pam_bits    = 4'b0000;
      soft_pam_bits[0] = pam[SLV_PAM_W-1];
      m                = {{(32 - SLV_MOD_W) {1'b0}}, mod} + 1;
      rest             = {{(32 - SLV_PAM_W) {pam[SLV_PAM_W-1]}}, pam};
      if (rest < 0) begin
        rest = -rest;
      end
      for (k = 1; k < 4; k = k + 1) begin
        if (k < m) begin
          rest = rest - (1 << (m - k));
          soft_pam_bits[k] = (rest > 0);
          if (rest < 0) begin
            rest = -rest;
          end
        end
      end
    end
  endfunction

  // bits of a path by sorted position p and nr bit b at p*8+b
  function [SLV_LLR_VEC_N-1:0] soft_path_bits;
    input [SLV_PATH_W-1:0] path;
    input [SLV_MOD_W-1:0] mod;
    reg [3:0] bits_i;
    reg [3:0] bits_q;
    integer p;
    integer k;
    begin
      soft_path_bits = {SLV_LLR_VEC_N{1'b0}};
      for (p = 0; p < SLV_NUM_LAYER; p = p + 1) begin
        bits_i = soft_pam_bits(path[(2*p)*SLV_PAM_W+:SLV_PAM_W], mod);
        bits_q = soft_pam_bits(path[(2*p+1)*SLV_PAM_W+:SLV_PAM_W], mod);
        for (k = 0; k < 4; k = k + 1) begin
          soft_path_bits[p*SLV_BITS_MAX+2*k]   = bits_i[k];
          soft_path_bits[p*SLV_BITS_MAX+2*k+1] = bits_q[k];
        end
      end
    end
  endfunction

  // window tracking
  reg  [WIN_W-1:0] soft_win_q;
  reg              soft_acc_done_q;
  wire             soft_win_active;

  assign soft_win_active = kb_cand_start | (soft_win_q != {WIN_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_win_q      <= {WIN_W{1'b0}};
      soft_acc_done_q <= 1'b0;
    end else begin
      if (kb_cand_start) begin
        soft_win_q <= {{(WIN_W - 1) {1'b0}}, 1'b1};
      end else if (soft_win_q == WIN_LAST) begin
        soft_win_q <= {WIN_W{1'b0}};
      end else if (soft_win_q != {WIN_W{1'b0}}) begin
        soft_win_q <= soft_win_q + 1'b1;
      end
      soft_acc_done_q <= (soft_win_q == WIN_LAST);
    end
  end

  // per-vector fields
  reg  [SLV_LAYERS_W-1:0] soft_layers_q;
  reg  [   SLV_MOD_W-1:0] soft_mod_q;
  reg  [ SLV_SCALE_W-1:0] soft_scale_q;
  reg  [  SLV_NREC_W-1:0] soft_nrec_q;
  reg                     soft_erase_q;
  reg  [  SLV_PERM_W-1:0] soft_perm_q;
  wire [   SLV_MOD_W-1:0] soft_mod_cur;

  always @(posedge clk) begin
    if (kb_cand_start) begin
      soft_layers_q <= soft_in_layers;
      soft_mod_q    <= soft_in_mod;
      soft_scale_q  <= soft_in_scale;
      soft_nrec_q   <= soft_in_nrec;
      soft_erase_q  <= soft_in_erase;
      soft_perm_q   <= soft_in_perm;
    end
  end

  assign soft_mod_cur = kb_cand_start ? soft_in_mod : soft_mod_q;

  // candidate bits
  wire [SLV_LLR_VEC_N-1:0] soft_bits_a;
  wire [SLV_LLR_VEC_N-1:0] soft_bits_b;
  wire [    SLV_PED_W-1:0] soft_ped_a;
  wire [    SLV_PED_W-1:0] soft_ped_b;
  wire                     soft_b_below_a;
  reg  [SLV_LLR_VEC_N-1:0] soft_best_q;

  assign soft_bits_a    = soft_path_bits(kb_cand_path[0+:SLV_PATH_W], soft_mod_cur);
  assign soft_bits_b    = soft_path_bits(kb_cand_path[SLV_PATH_W+:SLV_PATH_W], soft_mod_cur);
  assign soft_ped_a     = kb_cand_ped[0+:SLV_PED_W];
  assign soft_ped_b     = kb_cand_ped[SLV_PED_W+:SLV_PED_W];
  assign soft_b_below_a = soft_ped_b < soft_ped_a;

  always @(posedge clk) begin
    if (kb_cand_start) begin
      soft_best_q <= soft_bits_a;
    end
  end

  // last-level alternatives on slot b, a second one beside the first
  wire                 soft_alt_cycle;
  wire                 soft_path_b_on;
  wire                 soft_column0_b_on;
  wire                 soft_second_on;
  wire [SLV_PAM_W-1:0] soft_second_sym;
  wire [          3:0] soft_second_bits;
  wire [SLV_PED_W-1:0] soft_ped_c;
  wire                 soft_c_below_a;
  wire                 soft_c_below_b;

  assign soft_alt_cycle = ~kb_cand_start & (soft_win_q >= SLV_KB_DISC_CYCLES);
  assign soft_path_b_on = kb_cand_valid[1] & ~soft_alt_cycle;
  assign soft_column0_b_on = kb_cand_valid[1] & (~soft_alt_cycle | (kb_cand_path[SLV_PATH_W+:SLV_PAM_W] != 0));
  assign soft_second_sym = kb_cand_path[SLV_PATH_W+SLV_KB_ALT_SYM2_LSB+:SLV_PAM_W];
  assign soft_second_on = kb_cand_valid[1] & soft_alt_cycle & (soft_second_sym != 0);
  assign soft_second_bits = soft_pam_bits(soft_second_sym, soft_mod_cur);
  assign soft_ped_c = kb_cand_path[SLV_PATH_W+SLV_KB_ALT_PED2_LSB+:SLV_PED_W];
  assign soft_c_below_a = soft_ped_c < soft_ped_a;
  assign soft_c_below_b = soft_ped_c < soft_ped_b;

  // minimum distance per bit value
  reg [SLV_LLR_VEC_N*SLV_PED_W-1:0] soft_acc0_q;
  reg [SLV_LLR_VEC_N*SLV_PED_W-1:0] soft_acc1_q;
  reg [          SLV_LLR_VEC_N-1:0] soft_found0_q;
  reg [          SLV_LLR_VEC_N-1:0] soft_found1_q;

  genvar i;
  genvar v;
  generate
    for (i = 0; i < SLV_LLR_VEC_N; i = i + 1) begin : g_bit
      for (v = 0; v < 2; v = v + 1) begin : g_value
        wire                 hit_a;
        wire                 hit_b;
        wire                 hit_c;
        wire                 pick_b;
        wire                 pick_c;
        wire                 hit;
        wire [SLV_PED_W-1:0] ped_new;
        wire [SLV_PED_W-1:0] ped_old;
        wire                 found_old;
        wire                 a_below_old;
        wire                 b_below_old;
        wire                 c_below_old;
        wire                 new_below_old;
        wire                 take;

        localparam [0:0] BIT_VALUE = v;

        assign hit_a = kb_cand_valid[0] & (soft_bits_a[i] == BIT_VALUE);

        if (i < SLV_BITS_MAX && i % 2 == 0) begin : g_column0
          assign hit_b = soft_column0_b_on & (soft_bits_b[i] == BIT_VALUE);
          assign hit_c = soft_second_on & (soft_second_bits[i/2] == BIT_VALUE);
        end else begin : g_other
          assign hit_b = soft_path_b_on & (soft_bits_b[i] == BIT_VALUE);
          assign hit_c = 1'b0;
        end

        assign pick_c = hit_c & (~hit_a | soft_c_below_a) & (~hit_b | soft_c_below_b);
        assign pick_b = ~pick_c & hit_b & (~hit_a | soft_b_below_a);
        assign hit = hit_a | hit_b | hit_c;
        assign ped_new = pick_c ? soft_ped_c : (pick_b ? soft_ped_b : soft_ped_a);

        if (v == 0) begin : g_zero
          assign ped_old   = soft_acc0_q[i*SLV_PED_W+:SLV_PED_W];
          assign found_old = soft_found0_q[i] & ~kb_cand_start;
        end else begin : g_one
          assign ped_old   = soft_acc1_q[i*SLV_PED_W+:SLV_PED_W];
          assign found_old = soft_found1_q[i] & ~kb_cand_start;
        end

        // compares with the stored minimum run beside the candidate compares to keep one compare deep
        assign a_below_old = soft_ped_a < ped_old;
        assign b_below_old = soft_ped_b < ped_old;
        assign c_below_old = soft_ped_c < ped_old;
        assign new_below_old = pick_c ? c_below_old : (pick_b ? b_below_old : a_below_old);
        assign take = soft_win_active & hit & (~found_old | new_below_old);

        if (v == 0) begin : g_store0
          always @(posedge clk) begin
            if (take) begin
              soft_acc0_q[i*SLV_PED_W+:SLV_PED_W] <= ped_new;
            end
            if (soft_win_active) begin
              soft_found0_q[i] <= found_old | hit;
            end
          end
        end else begin : g_store1
          always @(posedge clk) begin
            if (take) begin
              soft_acc1_q[i*SLV_PED_W+:SLV_PED_W] <= ped_new;
            end
            if (soft_win_active) begin
              soft_found1_q[i] <= found_old | hit;
            end
          end
        end
      end
    end
  endgenerate

  // vector gain
  wire [ SLV_SOFT_GAIN_W-1:0] soft_gain_mant;
  wire [SLV_SOFT_SHIFT_W-1:0] soft_gain_shift;

  slv_soft_gain u_gain (
      .clk            (clk),
      .soft_mod       (soft_mod_q),
      .soft_scale     (soft_scale_q),
      .soft_nrec      (soft_nrec_q),
      .soft_gain_mant (soft_gain_mant),
      .soft_gain_shift(soft_gain_shift)
  );

  // llr tail
  slv_soft_llr u_llr (
      .clk            (clk),
      .rst_n          (rst_n),
      .soft_acc_done  (soft_acc_done_q),
      .soft_acc0      (soft_acc0_q),
      .soft_acc1      (soft_acc1_q),
      .soft_found0    (soft_found0_q),
      .soft_found1    (soft_found1_q),
      .soft_best      (soft_best_q),
      .soft_layers    (soft_layers_q),
      .soft_mod       (soft_mod_q),
      .soft_erase     (soft_erase_q),
      .soft_perm      (soft_perm_q),
      .soft_gain_mant (soft_gain_mant),
      .soft_gain_shift(soft_gain_shift),
      .soft_llr_valid (soft_llr_valid),
      .soft_llr       (soft_llr)
  );

endmodule
