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
  input wire [SLV_KB_CAND_LANES-1:0] kb_cand_valid;
  // the two top bits of the alternative slot are padding
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SLV_KB_CAND_PATH_W-1:0] kb_cand_path;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SLV_KB_CAND_PED_W-1:0] kb_cand_ped;
  input wire [SLV_LAYERS_W-1:0] soft_in_layers;
  input wire [SLV_MOD_W-1:0] soft_in_mod;
  input wire [SLV_SCALE_W-1:0] soft_in_scale;
  input wire [SLV_NREC_W-1:0] soft_in_nrec;
  input wire soft_in_erase;
  input wire [SLV_PERM_W-1:0] soft_in_perm;
  output wire soft_llr_valid;
  output wire [SLV_LLR_VEC_W-1:0] soft_llr;

  localparam WIN_W = 4;
  localparam CANDS = SLV_KB_ALT_PER_SLOT + 2;
  localparam LANE2 = CANDS - 1;
  localparam ALT_PED_LSB = 2 * SLV_PAM_W;
  localparam [WIN_W-1:0] WIN_LAST = SLV_VEC_PERIOD - 1;

  // pam bits t = 3..0 of one component. The rule of subtracting and folding
  // reduces to the index |a| / 2 read from its top bit down, each bit inverted
  // once for every earlier bit that came out 0, which needs no adder.
  function [SLV_SOFT_PAM_BITS-1:0] soft_pam_bits;
    input [SLV_PAM_W-1:0] pam;
    input [SLV_MOD_W-1:0] mod;
    reg [(1<<SLV_MOD_W)-1:0] index;
    reg [SLV_MOD_W-1:0] sel;
    reg flip;
    integer top;
    integer t;
    begin
      // the index is padded to a power of two so that every select is in range
      index            = {1'b0, pam[SLV_PAM_W-2:1] ^ {(SLV_PAM_W - 2) {pam[SLV_PAM_W-1]}}};
      soft_pam_bits    = {SLV_SOFT_PAM_BITS{1'b0}};
      soft_pam_bits[0] = pam[SLV_PAM_W-1];
      top              = {{(32 - SLV_MOD_W) {1'b0}}, mod};
      flip             = 1'b0;
      for (t = 1; t < SLV_SOFT_PAM_BITS; t = t + 1) begin
        if (t <= top) begin
          sel              = mod - t[SLV_MOD_W-1:0];
          soft_pam_bits[t] = index[sel] ^ flip;
          flip             = flip ^ ~soft_pam_bits[t];
        end
      end
    end
  endfunction

  // bits of a path by sorted real position j and pam bit t at j*4+t
  function [SLV_LLR_VEC_N-1:0] soft_path_bits;
    input [SLV_PATH_W-1:0] path;
    input [SLV_MOD_W-1:0] mod;
    integer j;
    begin
      for (j = 0; j < SLV_REAL_LEVELS; j = j + 1) begin
        soft_path_bits[j*SLV_SOFT_PAM_BITS+:SLV_SOFT_PAM_BITS] =
            soft_pam_bits(path[j*SLV_PAM_W+:SLV_PAM_W], mod);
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

  // slot paths and the best path
  wire [                         SLV_PATH_W-1:0] soft_path0;
  wire [                         SLV_PATH_W-1:0] soft_path1;
  wire [                         SLV_PATH_W-1:0] soft_path2;
  wire [SLV_KB_ALT_PAD_LSB-SLV_KB_ALT_B_LSB-1:0] soft_alt_bc;
  wire [                      SLV_LLR_VEC_N-1:0] soft_bits0;
  wire [                      SLV_LLR_VEC_N-1:0] soft_bits1;
  wire [                      SLV_LLR_VEC_N-1:0] soft_bits2;
  reg  [                      SLV_LLR_VEC_N-1:0] soft_best_q;
  wire                                           soft_alt_cycle;

  assign soft_path0 = kb_cand_path[0+:SLV_PATH_W];
  assign soft_path1 = kb_cand_path[SLV_PATH_W+:SLV_PATH_W];
  assign soft_path2 = kb_cand_path[SLV_KB_LANE2_LSB+:SLV_PATH_W];
  assign soft_alt_bc = kb_cand_path[SLV_PATH_W+SLV_KB_ALT_B_LSB+:SLV_KB_ALT_PAD_LSB-SLV_KB_ALT_B_LSB];
  assign soft_bits0 = soft_path_bits(soft_path0, soft_mod_cur);
  assign soft_bits1 = soft_path_bits(soft_path1, soft_mod_cur);
  assign soft_bits2 = soft_path_bits(soft_path2, soft_mod_cur);
  assign soft_alt_cycle = ~kb_cand_start & (soft_win_q >= SLV_KB_DISC_CYCLES);

  always @(posedge clk) begin
    if (kb_cand_start) begin
      soft_best_q <= soft_bits0;
    end
  end

  // candidates: slot 0, then slot 1 or alternative A, then B and C, then slot 2
  localparam BEST_LSB = 2 * SLV_SOFT_PAM_BITS;
  localparam BEST_W = SLV_LLR_VEC_N - BEST_LSB;

  wire [              CANDS-1:0] soft_cand_on;
  wire [CANDS*SLV_LLR_VEC_N-1:0] soft_cand_bits;
  wire [    CANDS*SLV_PED_W-1:0] soft_cand_ped;

  assign soft_cand_on[0] = kb_cand_valid[0];
  assign soft_cand_bits[0+:SLV_LLR_VEC_N] = soft_bits0;
  assign soft_cand_ped[0+:SLV_PED_W] = kb_cand_ped[0+:SLV_PED_W];

  // alternative A sits in the path's own columns 0 and 1, so only the upper columns change
  assign soft_cand_on[1] = kb_cand_valid[1] & (~soft_alt_cycle | (soft_path1[0+:SLV_PAM_W] != 0));
  assign soft_cand_bits[SLV_LLR_VEC_N+:BEST_LSB] = soft_bits1[0+:BEST_LSB];
  assign soft_cand_bits[SLV_LLR_VEC_N+BEST_LSB+:BEST_W] =
      soft_alt_cycle ? soft_best_q[BEST_LSB+:BEST_W] : soft_bits1[BEST_LSB+:BEST_W];
  assign soft_cand_ped[SLV_PED_W+:SLV_PED_W] = kb_cand_ped[SLV_PED_W+:SLV_PED_W];

  assign soft_cand_on[LANE2] = kb_cand_valid[2];
  assign soft_cand_bits[LANE2*SLV_LLR_VEC_N+:SLV_LLR_VEC_N] = soft_bits2;
  assign soft_cand_ped[LANE2*SLV_PED_W+:SLV_PED_W] = kb_cand_ped[2*SLV_PED_W+:SLV_PED_W];

  genvar k;
  generate
    for (k = 2; k < LANE2; k = k + 1) begin : g_alt
      localparam LSB = (k - 2) * SLV_KB_ALT_W;

      wire [SLV_PAM_W-1:0] sym0;
      wire [SLV_PAM_W-1:0] sym1;

      assign sym0 = soft_alt_bc[LSB+:SLV_PAM_W];
      assign sym1 = soft_alt_bc[LSB+SLV_PAM_W+:SLV_PAM_W];
      assign soft_cand_on[k] = kb_cand_valid[1] & soft_alt_cycle & (sym0 != 0);
      assign soft_cand_bits[k*SLV_LLR_VEC_N+:SLV_SOFT_PAM_BITS] = soft_pam_bits(sym0, soft_mod_cur);
      assign soft_cand_bits[k*SLV_LLR_VEC_N+SLV_SOFT_PAM_BITS+:SLV_SOFT_PAM_BITS] = soft_pam_bits(
          sym1, soft_mod_cur
      );
      assign soft_cand_bits[k*SLV_LLR_VEC_N+BEST_LSB+:BEST_W] = soft_best_q[BEST_LSB+:BEST_W];
      assign soft_cand_ped[k*SLV_PED_W+:SLV_PED_W] = soft_alt_bc[LSB+ALT_PED_LSB+:SLV_PED_W];
    end
  endgenerate

  // candidate order by distance, ties to the lower index
  localparam PAIRS = CANDS * (CANDS - 1) / 2;

  wire [      PAIRS-1:0] soft_pair_below;
  wire [CANDS*CANDS-1:0] soft_ahead;

  genvar c;
  generate
    for (k = 1; k < CANDS; k = k + 1) begin : g_pair
      for (c = 0; c < k; c = c + 1) begin : g_lower
        assign soft_pair_below[k*(k-1)/2+c] =
            soft_cand_ped[k*SLV_PED_W+:SLV_PED_W] < soft_cand_ped[c*SLV_PED_W+:SLV_PED_W];
      end
    end

    for (k = 0; k < CANDS; k = k + 1) begin : g_order
      for (c = 0; c < CANDS; c = c + 1) begin : g_other
        if (c < k) begin : g_below
          assign soft_ahead[k*CANDS+c] = soft_pair_below[k*(k-1)/2+c];
        end else if (c > k) begin : g_above
          assign soft_ahead[k*CANDS+c] = ~soft_pair_below[c*(c-1)/2+k];
        end else begin : g_self
          assign soft_ahead[k*CANDS+c] = 1'b1;
        end
      end
    end
  endgenerate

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
        reg     [    CANDS-1:0] hit;
        reg     [    CANDS-1:0] pick;
        reg     [    CANDS-1:0] below_old;
        reg     [SLV_PED_W-1:0] ped_new;
        wire    [SLV_PED_W-1:0] ped_old;
        wire                    found_old;
        wire                    take;
        integer                 cand;
        integer                 other;

        localparam [0:0] BIT_VALUE = v;

        if (v == 0) begin : g_zero
          assign ped_old   = soft_acc0_q[i*SLV_PED_W+:SLV_PED_W];
          assign found_old = soft_found0_q[i] & ~kb_cand_start;
        end else begin : g_one
          assign ped_old   = soft_acc1_q[i*SLV_PED_W+:SLV_PED_W];
          assign found_old = soft_found1_q[i] & ~kb_cand_start;
        end

        // the compares with the stored minimum run beside the candidate order to keep one compare deep
        always @(*) begin
          ped_new = {SLV_PED_W{1'b0}};
          for (cand = 0; cand < CANDS; cand = cand + 1) begin
            hit[cand] = soft_cand_on[cand] & (soft_cand_bits[cand*SLV_LLR_VEC_N+i] == BIT_VALUE);
            below_old[cand] = soft_cand_ped[cand*SLV_PED_W+:SLV_PED_W] < ped_old;
          end
          for (cand = 0; cand < CANDS; cand = cand + 1) begin
            pick[cand] = hit[cand];
            for (other = 0; other < CANDS; other = other + 1) begin
              pick[cand] = pick[cand] & (~hit[other] | soft_ahead[cand*CANDS+other]);
            end
            ped_new = ped_new | ({SLV_PED_W{pick[cand]}} & soft_cand_ped[cand*SLV_PED_W+:SLV_PED_W]);
          end
        end

        assign take = soft_win_active & (|hit) & (~found_old | (|(hit & below_old)));

        if (v == 0) begin : g_store0
          always @(posedge clk) begin
            if (take) begin
              soft_acc0_q[i*SLV_PED_W+:SLV_PED_W] <= ped_new;
            end
            if (soft_win_active) begin
              soft_found0_q[i] <= found_old | (|hit);
            end
          end
        end else begin : g_store1
          always @(posedge clk) begin
            if (take) begin
              soft_acc1_q[i*SLV_PED_W+:SLV_PED_W] <= ped_new;
            end
            if (soft_win_active) begin
              soft_found1_q[i] <= found_old | (|hit);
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
