module slv_irc_chol (
    clk,
    rst_n,
    chol_start,
    chol_cov,
    chol_cexp,
    chol_nvar,
    chol_load_en,
    chol_load_shift,
    chol_busy,
    chol_wm,
    chol_wexp,
    chol_floor
);

  // the shared parameter files are larger than this unit needs
  /* verilator lint_off UNUSEDPARAM */
  `include "slv_params.vh"
  `include "slv_irc.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "slv_irc_arith.vh"

  input wire clk;
  input wire rst_n;
  input wire chol_start;
  input wire [SLV_COV_FLAT_W-1:0] chol_cov;
  input wire [SLV_CEXP_W-1:0] chol_cexp;
  input wire [SLV_NVAR_W-1:0] chol_nvar;
  input wire chol_load_en;
  input wire [SLV_IRC_LOAD_SHIFT_W-1:0] chol_load_shift;
  output reg chol_busy;
  output reg [SLV_WM_FLAT_W-1:0] chol_wm;
  output wire [SLV_WEXP_W-1:0] chol_wexp;
  output reg chol_floor;

  // word formats of the factorization
  localparam L_W = 20;
  localparam L_FRAC = 17;
  localparam LWIN_W = 23;
  localparam LWIN_FRAC = 19;
  localparam V_W = 22;
  localparam V_FRAC = 18;
  localparam VWIN_W = 25;
  localparam VWIN_FRAC = 20;
  localparam FLOOR_SHIFT = 4;

  // shift fields, all signed
  localparam [SLV_IRC_SH_W-1:0] PLACE_BASE = SLV_IRC_ACC_FRAC - SLV_COV_FRAC;
  localparam [SLV_IRC_SH_W-1:0] NVAR_BASE = SLV_IRC_ACC_FRAC - SLV_NVAR_FRAC;
  localparam [SLV_IRC_K_W-1:0] LWIN_BASE = SLV_IRC_ACC_FRAC - LWIN_FRAC;
  localparam [SLV_IRC_K_W-1:0] VWIN_BASE = L_FRAC + V_FRAC - VWIN_FRAC;
  localparam LOUT_SHIFT = LWIN_FRAC + SLV_IRC_Y_FRAC - L_FRAC;
  localparam VOUT_SHIFT = VWIN_FRAC + SLV_IRC_Y_FRAC - V_FRAC;
  localparam W_SHIFT = V_FRAC - SLV_WM_FRAC;
  localparam [SLV_IRC_LEAD_W-1:0] NVAR_LEAD_BASE = SLV_NVAR_FRAC;

  // complex unit operands and products
  localparam A_W = 25;
  localparam B_W = 22;
  localparam P_W = A_W + B_W + 1;
  localparam STEP_W = 6;
  localparam [1:0] KIND_UPDATE = 2'd0;
  localparam [1:0] KIND_SUM = 2'd1;
  localparam [1:0] KIND_LSCALE = 2'd2;
  localparam [1:0] KIND_VSCALE = 2'd3;
  localparam [1:0] LOAD_PLACE = 2'd0;
  localparam [1:0] LOAD_ADD = 2'd1;

  localparam [SLV_IRC_ACC_W-1:0] ACC_ONE = 1;
  localparam [V_W-1:0] V_MAX = {1'b0, {(V_W - 1) {1'b1}}};

  // rounding and saturation work two bits wider than the accumulators, because a pivot at a
  // small floor shifts the window of a scale left by up to two bits
  localparam WIDE_W = SLV_IRC_ACC_W + 2;
  localparam [WIDE_W-1:0] WIDE_ONE = 1;

  // round half up into a narrower word for a positive amount, exact for the rest
  function [WIDE_W-1:0] shift_round_right;
    input [WIDE_W-1:0] value;
    input [SLV_IRC_SH_W-1:0] amount;
    reg [WIDE_W-1:0] partial;
    begin
      if (amount[SLV_IRC_SH_W-1] || amount == {SLV_IRC_SH_W{1'b0}}) begin
        shift_round_right = value << (~amount + 1'b1);
      end else begin
        partial = $signed(value) >>> (amount - 1'b1);
        shift_round_right = $signed(partial + WIDE_ONE) >>> 1;
      end
    end
  endfunction

  function [WIDE_W-1:0] saturate;
    input [WIDE_W-1:0] value;
    input integer width;
    reg [WIDE_W-1:0] high;
    begin
      high = (WIDE_ONE << (width - 1)) - 1'b1;
      if ($signed(value) > $signed(high)) begin
        saturate = high;
      end else if ($signed(value) < $signed(~high)) begin
        saturate = ~high;
      end else begin
        saturate = value;
      end
    end
  endfunction

  // step counter over the load cycles and then the table
  reg               chol_load_q;
  reg  [       1:0] chol_load_step_q;
  reg  [STEP_W-1:0] chol_step_q;
  wire              sched_cu_valid;
  wire [       1:0] sched_cu_kind;
  wire              sched_cu_first;
  wire [       2:0] sched_cu_a;
  wire [       3:0] sched_cu_b;
  wire [       3:0] sched_cu_dst;
  wire [       1:0] sched_cu_row;
  wire              sched_rsqrt_valid;
  wire [       1:0] sched_rsqrt_row;
  wire              sched_done;

  slv_irc_sched u_sched (
      .sched_step       (chol_step_q),
      .sched_cu_valid   (sched_cu_valid),
      .sched_cu_kind    (sched_cu_kind),
      .sched_cu_first   (sched_cu_first),
      .sched_cu_a       (sched_cu_a),
      .sched_cu_b       (sched_cu_b),
      .sched_cu_dst     (sched_cu_dst),
      .sched_cu_row     (sched_cu_row),
      .sched_rsqrt_valid(sched_rsqrt_valid),
      .sched_rsqrt_row  (sched_rsqrt_row),
      .sched_done       (sched_done)
  );

  wire chol_run = chol_busy && !chol_load_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chol_busy        <= 1'b0;
      chol_load_q      <= 1'b0;
      chol_load_step_q <= LOAD_PLACE;
      chol_step_q      <= {STEP_W{1'b0}};
    end else if (chol_start) begin
      chol_busy        <= 1'b1;
      chol_load_q      <= 1'b1;
      chol_load_step_q <= LOAD_PLACE;
      chol_step_q      <= {STEP_W{1'b0}};
    end else if (chol_load_q) begin
      chol_load_step_q <= chol_load_step_q + 1'b1;
      chol_load_q      <= (chol_load_step_q != LOAD_ADD);
    end else if (chol_busy) begin
      chol_step_q <= chol_step_q + 1'b1;
      chol_busy   <= !sched_done;
    end
  end

  // exponent, working unit and placements from the packet's fields at the start
  wire [SLV_IRC_LEAD_W-1:0] chol_nvar_lead = slv_irc_lead(
      {{(SLV_IRC_ACC_W - SLV_NVAR_W) {1'b0}}, chol_nvar}
  );
  wire [SLV_IRC_LEAD_W-1:0] chol_e_twice_raw = chol_nvar_lead - NVAR_LEAD_BASE;
  wire [SLV_IRC_SH_W-1:0] chol_e_twice = {
    {(SLV_IRC_SH_W - SLV_IRC_LEAD_W) {chol_e_twice_raw[SLV_IRC_LEAD_W-1]}},
    chol_e_twice_raw[SLV_IRC_LEAD_W-1:1],
    1'b0
  };
  wire [SLV_IRC_SH_W-1:0] chol_cexp_wide = {
    {(SLV_IRC_SH_W - SLV_CEXP_W) {chol_cexp[SLV_CEXP_W-1]}}, chol_cexp
  };
  wire [SLV_IRC_SH_W-1:0] chol_cexp_even = {chol_cexp_wide[SLV_IRC_SH_W-1:1], 1'b0};
  wire chol_cexp_above = ($signed(chol_cexp_even) > $signed(chol_e_twice));
  wire [SLV_IRC_SH_W-1:0] chol_domain = chol_cexp_above ? chol_cexp_even : chol_e_twice;
  wire [SLV_IRC_SH_W-1:0] chol_nvar_place = NVAR_BASE - chol_domain;
  wire chol_nvar_zero = (chol_nvar == {SLV_NVAR_W{1'b0}});
  wire [SLV_IRC_SH_W-1:0] chol_load_shift_wide = {
    {(SLV_IRC_SH_W - SLV_IRC_LOAD_SHIFT_W) {1'b0}}, chol_load_shift
  };

  reg [SLV_NVAR_W-1:0] chol_nvar_q;
  reg chol_nvar_zero_q;
  reg chol_load_en_q;
  reg [SLV_IRC_SH_W-1:0] chol_place_q;
  reg [SLV_IRC_SH_W-1:0] chol_load_sh_q;
  reg [SLV_IRC_SH_W-1:0] chol_floor_sh_q;
  reg [SLV_IRC_SH_W-1:0] chol_t_q;
  reg [SLV_WEXP_W-1:0] chol_e_q;

  always @(posedge clk) begin
    if (chol_start) begin
      chol_nvar_q      <= chol_nvar;
      chol_nvar_zero_q <= chol_nvar_zero;
      chol_load_en_q   <= chol_load_en;
      chol_place_q     <= PLACE_BASE + chol_cexp_wide - chol_domain;
      chol_load_sh_q   <= chol_nvar_place - chol_load_shift_wide;
      chol_floor_sh_q  <= chol_nvar_zero ? chol_nvar_place : chol_nvar_place - FLOOR_SHIFT;
      chol_t_q         <= $signed(chol_domain - chol_e_twice) >>> 1;
      chol_e_q         <= chol_e_twice[SLV_WEXP_W:1];
    end
  end

  assign chol_wexp = chol_e_q;

  // covariance placed into the accumulators, then the loading added to the diagonal
  wire [SLV_IRC_ACC_W-1:0] chol_nvar_acc = {{(SLV_IRC_ACC_W - SLV_NVAR_W) {1'b0}}, chol_nvar_q};
  wire [SLV_IRC_ACC_W-1:0] chol_load_value = chol_load_en_q ? slv_irc_shift_floor(
      chol_nvar_acc, chol_load_sh_q
  ) : {SLV_IRC_ACC_W{1'b0}};
  wire [SLV_IRC_ACC_W-1:0] chol_floor_raw = chol_nvar_zero_q ? slv_irc_shift_floor(
      ACC_ONE, chol_floor_sh_q
  ) : slv_irc_shift_floor(
      chol_nvar_acc, chol_floor_sh_q
  );
  wire chol_acc_place = chol_load_q && (chol_load_step_q == LOAD_PLACE);
  wire chol_acc_load = chol_load_q && (chol_load_step_q == LOAD_ADD);

  reg [SLV_IRC_ACC_W-1:0] chol_floor_q;
  reg [SLV_IRC_ACC_W-1:0] chol_load_value_q;

  always @(posedge clk) begin
    if (chol_acc_place) begin
      chol_floor_q      <= (chol_floor_raw == {SLV_IRC_ACC_W{1'b0}}) ? ACC_ONE : chol_floor_raw;
      chol_load_value_q <= chol_load_value;
    end
  end

  // reciprocal square root, one pivot at a time in a six-stage pipeline
  reg [SLV_IRC_ACC_W-1:0] chol_diag_q[0:SLV_MAT_DIAG-1];
  reg [SLV_IRC_K_W-1:0] chol_k_q[0:SLV_MAT_DIAG-1];
  reg [SLV_IRC_Y_W-1:0] chol_y_q[0:SLV_MAT_DIAG-1];

  wire chol_rs_valid_s0 = chol_run && sched_rsqrt_valid;
  wire [SLV_IRC_K_W-1:0] chol_rs_k_s0;
  wire chol_rs_floored;
  wire chol_rs_valid_s5;
  wire [1:0] chol_rs_row_s5;
  wire [SLV_IRC_Y_W-1:0] chol_rs_y_s5;

  slv_irc_rsqrt u_rsqrt (
      .clk           (clk),
      .rst_n         (rst_n),
      .rsqrt_in_valid(chol_rs_valid_s0),
      .rsqrt_in_row  (sched_rsqrt_row),
      .rsqrt_in_pivot(chol_diag_q[sched_rsqrt_row]),
      .rsqrt_floor   (chol_floor_q),
      .rsqrt_k       (chol_rs_k_s0),
      .rsqrt_floored (chol_rs_floored),
      .rsqrt_valid   (chol_rs_valid_s5),
      .rsqrt_row     (chol_rs_row_s5),
      .rsqrt_y       (chol_rs_y_s5)
  );

  reg chol_rs_valid_s6;
  reg [1:0] chol_rs_row_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chol_rs_valid_s6 <= 1'b0;
      chol_floor       <= 1'b0;
    end else begin
      chol_rs_valid_s6 <= chol_rs_valid_s5;
      chol_floor       <= chol_rs_floored;
    end
  end

  always @(posedge clk) begin
    chol_rs_row_s6 <= chol_rs_row_s5;
    if (chol_rs_valid_s0) begin
      chol_k_q[sched_rsqrt_row] <= chol_rs_k_s0;
    end
    if (chol_rs_valid_s5) begin
      chol_y_q[chol_rs_row_s5] <= chol_rs_y_s5;
    end
  end

  // diagonal of v from y, k and t
  reg [V_W-1:0] chol_vd_q[0:SLV_MAT_DIAG-1];
  wire [SLV_IRC_SH_W-1:0] chol_rs_k_row_s6 = {
    {(SLV_IRC_SH_W - SLV_IRC_K_W) {chol_k_q[chol_rs_row_s6][SLV_IRC_K_W-1]}},
    chol_k_q[chol_rs_row_s6]
  };
  wire [WIDE_W-1:0] chol_rs_vdiag_s6 = shift_round_right(
      {{(WIDE_W - SLV_IRC_Y_W) {1'b0}}, chol_y_q[chol_rs_row_s6]}, chol_rs_k_row_s6 + chol_t_q
  );

  always @(posedge clk) begin
    if (chol_rs_valid_s6) begin
      chol_vd_q[chol_rs_row_s6] <=
          ($signed(chol_rs_vdiag_s6) > $signed({{(WIDE_W - V_W) {1'b0}}, V_MAX})) ? V_MAX :
          chol_rs_vdiag_s6[V_W-1:0];
    end
  end

  // complex unit operands, with the rounded window of a scale
  reg [SLV_IRC_ACC_W-1:0] chol_re_q[0:SLV_MAT_LOWER-1];
  reg [SLV_IRC_ACC_W-1:0] chol_im_q[0:SLV_MAT_LOWER-1];
  reg [L_W-1:0] chol_lr_q[0:SLV_MAT_LOWER-1];
  reg [L_W-1:0] chol_li_q[0:SLV_MAT_LOWER-1];
  reg [V_W-1:0] chol_vr_q[0:SLV_MAT_LOWER-1];
  reg [V_W-1:0] chol_vi_q[0:SLV_MAT_LOWER-1];

  // read ports over eight entries, the two past the matrix read as zero
  localparam READ_ENTRIES = 8;

  wire [READ_ENTRIES*SLV_IRC_ACC_W-1:0] chol_re_flat;
  wire [READ_ENTRIES*SLV_IRC_ACC_W-1:0] chol_im_flat;
  wire [READ_ENTRIES*L_W-1:0] chol_lr_flat;
  wire [READ_ENTRIES*L_W-1:0] chol_li_flat;
  wire [READ_ENTRIES*V_W-1:0] chol_vr_flat;
  wire [READ_ENTRIES*V_W-1:0] chol_vi_flat;

  genvar read_idx;
  generate
    for (read_idx = 0; read_idx < READ_ENTRIES; read_idx = read_idx + 1) begin : g_read
      if (read_idx < SLV_MAT_LOWER) begin : g_entry
        assign chol_re_flat[read_idx*SLV_IRC_ACC_W+:SLV_IRC_ACC_W] = chol_re_q[read_idx];
        assign chol_im_flat[read_idx*SLV_IRC_ACC_W+:SLV_IRC_ACC_W] = chol_im_q[read_idx];
        assign chol_lr_flat[read_idx*L_W+:L_W]                     = chol_lr_q[read_idx];
        assign chol_li_flat[read_idx*L_W+:L_W]                     = chol_li_q[read_idx];
        assign chol_vr_flat[read_idx*V_W+:V_W]                     = chol_vr_q[read_idx];
        assign chol_vi_flat[read_idx*V_W+:V_W]                     = chol_vi_q[read_idx];
      end else begin : g_pad
        assign chol_re_flat[read_idx*SLV_IRC_ACC_W+:SLV_IRC_ACC_W] = {SLV_IRC_ACC_W{1'b0}};
        assign chol_im_flat[read_idx*SLV_IRC_ACC_W+:SLV_IRC_ACC_W] = {SLV_IRC_ACC_W{1'b0}};
        assign chol_lr_flat[read_idx*L_W+:L_W]                     = {L_W{1'b0}};
        assign chol_li_flat[read_idx*L_W+:L_W]                     = {L_W{1'b0}};
        assign chol_vr_flat[read_idx*V_W+:V_W]                     = {V_W{1'b0}};
        assign chol_vi_flat[read_idx*V_W+:V_W]                     = {V_W{1'b0}};
      end
    end
  endgenerate

  wire [SLV_IRC_ACC_W-1:0] chol_cu_re_a_s0 = chol_re_flat[sched_cu_a*SLV_IRC_ACC_W+:SLV_IRC_ACC_W];
  wire [SLV_IRC_ACC_W-1:0] chol_cu_im_a_s0 = chol_im_flat[sched_cu_a*SLV_IRC_ACC_W+:SLV_IRC_ACC_W];
  wire [L_W-1:0] chol_cu_lr_a_s0 = chol_lr_flat[sched_cu_a*L_W+:L_W];
  wire [L_W-1:0] chol_cu_li_a_s0 = chol_li_flat[sched_cu_a*L_W+:L_W];
  wire [L_W-1:0] chol_cu_lr_b_s0 = chol_lr_flat[sched_cu_b[2:0]*L_W+:L_W];
  wire [L_W-1:0] chol_cu_li_b_s0 = chol_li_flat[sched_cu_b[2:0]*L_W+:L_W];
  // b of 4 to 9 names lower entry b - 4 of v, which fits three bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] chol_cu_vb_s0 = sched_cu_b - SLV_MAT_DIAG;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [V_W-1:0] chol_cu_vr_b_s0 = chol_vr_flat[chol_cu_vb_s0[2:0]*V_W+:V_W];
  wire [V_W-1:0] chol_cu_vi_b_s0 = chol_vi_flat[chol_cu_vb_s0[2:0]*V_W+:V_W];

  wire chol_cu_valid_s0 = chol_run && sched_cu_valid;
  wire chol_cu_scale_s0 = sched_cu_kind[1];
  wire chol_cu_vscale_s0 = (sched_cu_kind == KIND_VSCALE);
  wire [SLV_IRC_SH_W-1:0] chol_cu_k_s0 = {
    {(SLV_IRC_SH_W - SLV_IRC_K_W) {chol_k_q[sched_cu_row][SLV_IRC_K_W-1]}}, chol_k_q[sched_cu_row]
  };
  wire [SLV_IRC_K_W-1:0] chol_cu_win_base_s0 = chol_cu_vscale_s0 ? VWIN_BASE : LWIN_BASE;
  wire [SLV_IRC_SH_W-1:0] chol_cu_win_sh_s0 =
      chol_cu_k_s0 + {{(SLV_IRC_SH_W - SLV_IRC_K_W) {1'b0}}, chol_cu_win_base_s0};
  wire [WIDE_W-1:0] chol_cu_win_re_s0 = shift_round_right(
      {
        {(WIDE_W - SLV_IRC_ACC_W) {chol_cu_re_a_s0[SLV_IRC_ACC_W-1]}}, chol_cu_re_a_s0
      },
      chol_cu_win_sh_s0
  );
  wire [WIDE_W-1:0] chol_cu_win_im_s0 = shift_round_right(
      {
        {(WIDE_W - SLV_IRC_ACC_W) {chol_cu_im_a_s0[SLV_IRC_ACC_W-1]}}, chol_cu_im_a_s0
      },
      chol_cu_win_sh_s0
  );
  // the window fits A_W bits after saturation
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WIDE_W-1:0] chol_cu_sat_re_s0 = chol_cu_vscale_s0 ? saturate(
      chol_cu_win_re_s0, VWIN_W
  ) : saturate(
      chol_cu_win_re_s0, LWIN_W
  );
  wire [WIDE_W-1:0] chol_cu_sat_im_s0 = chol_cu_vscale_s0 ? saturate(
      chol_cu_win_im_s0, VWIN_W
  ) : saturate(
      chol_cu_win_im_s0, LWIN_W
  );
  /* verilator lint_on UNUSEDSIGNAL */

  reg [A_W-1:0] chol_cu_ar_s0;
  reg [A_W-1:0] chol_cu_ai_s0;
  reg [B_W-1:0] chol_cu_br_s0;
  reg [B_W-1:0] chol_cu_bi_s0;

  always @(*) begin
    if (chol_cu_scale_s0) begin
      chol_cu_ar_s0 = chol_cu_sat_re_s0[A_W-1:0];
      chol_cu_ai_s0 = chol_cu_sat_im_s0[A_W-1:0];
    end else begin
      chol_cu_ar_s0 = {{(A_W - L_W) {chol_cu_lr_a_s0[L_W-1]}}, chol_cu_lr_a_s0};
      chol_cu_ai_s0 = {{(A_W - L_W) {chol_cu_li_a_s0[L_W-1]}}, chol_cu_li_a_s0};
    end
    case (sched_cu_kind)
      KIND_UPDATE: begin
        chol_cu_br_s0 = {{(B_W - L_W) {chol_cu_lr_b_s0[L_W-1]}}, chol_cu_lr_b_s0};
        chol_cu_bi_s0 = {{(B_W - L_W) {chol_cu_li_b_s0[L_W-1]}}, chol_cu_li_b_s0};
      end
      KIND_SUM: begin
        if (sched_cu_b < SLV_MAT_DIAG) begin
          chol_cu_br_s0 = {{(B_W - V_W) {1'b0}}, chol_vd_q[sched_cu_b[1:0]]};
          chol_cu_bi_s0 = {B_W{1'b0}};
        end else begin
          chol_cu_br_s0 = {{(B_W - V_W) {chol_cu_vr_b_s0[V_W-1]}}, chol_cu_vr_b_s0};
          chol_cu_bi_s0 = {{(B_W - V_W) {chol_cu_vi_b_s0[V_W-1]}}, chol_cu_vi_b_s0};
        end
      end
      default: begin
        chol_cu_br_s0 = {{(B_W - SLV_IRC_Y_W) {1'b0}}, chol_y_q[sched_cu_row]};
        chol_cu_bi_s0 = {B_W{1'b0}};
      end
    endcase
  end

  reg            chol_cu_valid_s1;
  reg            chol_cu_valid_s2;
  reg  [    1:0] chol_cu_kind_s1;
  reg  [    1:0] chol_cu_kind_s2;
  reg            chol_cu_first_s1;
  reg  [    3:0] chol_cu_dst_s1;
  reg  [    3:0] chol_cu_dst_s2;
  reg  [A_W-1:0] chol_cu_ar_s1;
  reg  [A_W-1:0] chol_cu_ai_s1;
  reg  [B_W-1:0] chol_cu_br_s1;
  reg  [  B_W:0] chol_cu_bi_re_s1;
  reg  [  B_W:0] chol_cu_bi_im_s1;
  reg            chol_cu_zero_s2;
  reg  [P_W-1:0] chol_cu_rr_s2;
  reg  [P_W-1:0] chol_cu_ir_s2;
  // accumulated products fit the accumulator
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [P_W-1:0] chol_cu_ii_s2;
  reg  [P_W-1:0] chol_cu_ri_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  // the sign of Im b is chosen here so that every accumulation subtracts both of its products.
  // An update takes a times the conjugate of b, and a sum adds a times b to a negated
  // accumulator.
  wire           chol_cu_update_s0 = (sched_cu_kind == KIND_UPDATE);
  wire [  B_W:0] chol_cu_bi_wide_s0 = {chol_cu_bi_s0[B_W-1], chol_cu_bi_s0};
  wire [  B_W:0] chol_cu_bi_neg_s0 = {(B_W + 1) {1'b0}} - chol_cu_bi_wide_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chol_cu_valid_s1 <= 1'b0;
      chol_cu_valid_s2 <= 1'b0;
    end else begin
      chol_cu_valid_s1 <= chol_cu_valid_s0;
      chol_cu_valid_s2 <= chol_cu_valid_s1;
    end
  end

  // four products
  always @(posedge clk) begin
    chol_cu_kind_s1  <= sched_cu_kind;
    chol_cu_first_s1 <= sched_cu_first;
    chol_cu_dst_s1   <= sched_cu_dst;
    chol_cu_ar_s1    <= chol_cu_ar_s0;
    chol_cu_ai_s1    <= chol_cu_ai_s0;
    chol_cu_br_s1    <= chol_cu_br_s0;
    chol_cu_bi_re_s1 <= chol_cu_update_s0 ? chol_cu_bi_wide_s0 : chol_cu_bi_neg_s0;
    chol_cu_bi_im_s1 <= chol_cu_update_s0 ? chol_cu_bi_neg_s0 : chol_cu_bi_wide_s0;
    chol_cu_zero_s2  <= (chol_cu_kind_s1 == KIND_SUM) && chol_cu_first_s1;
    chol_cu_kind_s2  <= chol_cu_kind_s1;
    chol_cu_dst_s2   <= chol_cu_dst_s1;
    chol_cu_rr_s2    <= $signed(chol_cu_ar_s1) * $signed(chol_cu_br_s1);
    chol_cu_ii_s2    <= $signed(chol_cu_ai_s1) * $signed(chol_cu_bi_re_s1);
    chol_cu_ri_s2    <= $signed(chol_cu_ar_s1) * $signed(chol_cu_bi_im_s1);
    chol_cu_ir_s2    <= $signed(chol_cu_ai_s1) * $signed(chol_cu_br_s1);
  end

  // accumulate, or round and saturate a scaled entry
  wire [SLV_IRC_ACC_W-1:0] chol_cu_rr_acc_s2 = chol_cu_rr_s2[SLV_IRC_ACC_W-1:0];
  wire [SLV_IRC_ACC_W-1:0] chol_cu_ii_acc_s2 = chol_cu_ii_s2[SLV_IRC_ACC_W-1:0];
  wire [SLV_IRC_ACC_W-1:0] chol_cu_ri_acc_s2 = chol_cu_ri_s2[SLV_IRC_ACC_W-1:0];
  wire [SLV_IRC_ACC_W-1:0] chol_cu_ir_acc_s2 = chol_cu_ir_s2[SLV_IRC_ACC_W-1:0];
  wire [2:0] chol_cu_pair_s2 = chol_cu_dst_s2[2:0];
  // dst of 4 to 9 names lower entry dst - 4, which fits three bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] chol_cu_lower_s2 = chol_cu_dst_s2 - SLV_MAT_DIAG;
  /* verilator lint_on UNUSEDSIGNAL */
  wire chol_cu_diag_s2 = (chol_cu_dst_s2 < SLV_MAT_DIAG);
  wire [SLV_IRC_ACC_W-1:0] chol_cu_base_re_s2 = chol_cu_zero_s2 ? {SLV_IRC_ACC_W{1'b0}}
      : chol_re_flat[chol_cu_lower_s2[2:0]*SLV_IRC_ACC_W+:SLV_IRC_ACC_W];
  wire [SLV_IRC_ACC_W-1:0] chol_cu_base_im_s2 = chol_cu_zero_s2 ? {SLV_IRC_ACC_W{1'b0}}
      : chol_im_flat[chol_cu_lower_s2[2:0]*SLV_IRC_ACC_W+:SLV_IRC_ACC_W];
  // the scaled products keep the bits above the rounding shift that fit the entry
  /* verilator lint_off UNUSEDSIGNAL */
  wire [P_W-1:0] chol_cu_lout_re_s2 = $signed(
      chol_cu_rr_s2 + (1 << (LOUT_SHIFT - 1))
  ) >>> LOUT_SHIFT;
  wire [P_W-1:0] chol_cu_lout_im_s2 = $signed(
      chol_cu_ir_s2 + (1 << (LOUT_SHIFT - 1))
  ) >>> LOUT_SHIFT;
  wire [P_W-1:0] chol_cu_vout_re_s2 = $signed(
      chol_cu_rr_s2 + (1 << (VOUT_SHIFT - 1))
  ) >>> VOUT_SHIFT;
  wire [P_W-1:0] chol_cu_vout_im_s2 = $signed(
      chol_cu_ir_s2 + (1 << (VOUT_SHIFT - 1))
  ) >>> VOUT_SHIFT;
  wire [WIDE_W-1:0] chol_cu_lsat_re_s2 = saturate(chol_cu_lout_re_s2[WIDE_W-1:0], L_W);
  wire [WIDE_W-1:0] chol_cu_lsat_im_s2 = saturate(chol_cu_lout_im_s2[WIDE_W-1:0], L_W);
  wire [WIDE_W-1:0] chol_cu_vsat_re_s2 = saturate(chol_cu_vout_re_s2[WIDE_W-1:0], V_W);
  wire [WIDE_W-1:0] chol_cu_vsat_im_s2 = saturate(chol_cu_vout_im_s2[WIDE_W-1:0], V_W);
  /* verilator lint_on UNUSEDSIGNAL */

  // a diagonal entry takes its update a cycle later, so the squares are summed first
  reg chol_cu_dvalid_s3;
  reg [1:0] chol_cu_ddst_s3;
  reg [SLV_IRC_ACC_W-1:0] chol_cu_dterm_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chol_cu_dvalid_s3 <= 1'b0;
    end else begin
      chol_cu_dvalid_s3 <= chol_cu_valid_s2 && chol_cu_kind_s2 == KIND_UPDATE && chol_cu_diag_s2;
    end
  end

  always @(posedge clk) begin
    chol_cu_ddst_s3  <= chol_cu_dst_s2[1:0];
    chol_cu_dterm_s3 <= chol_cu_rr_acc_s2 + chol_cu_ii_acc_s2;
  end

  // the load writes every accumulator, the complex unit one entry per step
  integer entry_idx;

  always @(posedge clk) begin
    for (entry_idx = 0; entry_idx < SLV_MAT_DIAG; entry_idx = entry_idx + 1) begin
      if (chol_acc_place) begin
        chol_diag_q[entry_idx] <= slv_irc_shift_floor(
            {
              {(SLV_IRC_ACC_W - SLV_COV_W) {chol_cov[entry_idx*SLV_COV_W+SLV_COV_W-1]}},
              chol_cov[entry_idx*SLV_COV_W+:SLV_COV_W]
            },
            chol_place_q
        );
      end else if (chol_acc_load) begin
        chol_diag_q[entry_idx] <= chol_diag_q[entry_idx] + chol_load_value_q;
      end else if (chol_cu_dvalid_s3 && chol_cu_ddst_s3 == entry_idx[1:0]) begin
        chol_diag_q[entry_idx] <= chol_diag_q[entry_idx] - chol_cu_dterm_s3;
      end
    end
    for (entry_idx = 0; entry_idx < SLV_MAT_LOWER; entry_idx = entry_idx + 1) begin
      if (chol_acc_place) begin
        chol_re_q[entry_idx] <= slv_irc_shift_floor(
            {
              {(SLV_IRC_ACC_W - SLV_COV_W) {chol_cov[(SLV_MAT_DIAG+2*entry_idx)*SLV_COV_W+SLV_COV_W-1]}},
              chol_cov[(SLV_MAT_DIAG+2*entry_idx)*SLV_COV_W+:SLV_COV_W]
            },
            chol_place_q
        );
        chol_im_q[entry_idx] <= slv_irc_shift_floor(
            {
              {(SLV_IRC_ACC_W - SLV_COV_W) {chol_cov[(SLV_MAT_DIAG+2*entry_idx+1)*SLV_COV_W+SLV_COV_W-1]}},
              chol_cov[(SLV_MAT_DIAG+2*entry_idx+1)*SLV_COV_W+:SLV_COV_W]
            },
            chol_place_q
        );
      end else if (chol_cu_valid_s2 && !chol_cu_kind_s2[1] && !chol_cu_diag_s2
                   && chol_cu_lower_s2[2:0] == entry_idx[2:0]) begin
        chol_re_q[entry_idx] <= chol_cu_base_re_s2 - chol_cu_rr_acc_s2 - chol_cu_ii_acc_s2;
        chol_im_q[entry_idx] <= chol_cu_base_im_s2 - chol_cu_ir_acc_s2 - chol_cu_ri_acc_s2;
      end
      if (chol_cu_valid_s2 && chol_cu_kind_s2 == KIND_LSCALE && chol_cu_pair_s2 == entry_idx[2:0]) begin
        chol_lr_q[entry_idx] <= chol_cu_lsat_re_s2[L_W-1:0];
        chol_li_q[entry_idx] <= chol_cu_lsat_im_s2[L_W-1:0];
      end
      if (chol_cu_valid_s2 && chol_cu_kind_s2 == KIND_VSCALE && chol_cu_pair_s2 == entry_idx[2:0]) begin
        chol_vr_q[entry_idx] <= chol_cu_vsat_re_s2[V_W-1:0];
        chol_vi_q[entry_idx] <= chol_cu_vsat_im_s2[V_W-1:0];
      end
    end
  end

  // stored w, rounded from v
  reg     [WIDE_W-1:0] chol_w_round;
  integer              value_idx;

  always @(*) begin
    chol_wm = {SLV_WM_FLAT_W{1'b0}};
    for (value_idx = 0; value_idx < SLV_MAT_VALUES; value_idx = value_idx + 1) begin
      if (value_idx < SLV_MAT_DIAG) begin
        chol_w_round = {{(WIDE_W - V_W) {1'b0}}, chol_vd_q[value_idx]};
      end else if (value_idx % 2 == 0) begin
        chol_w_round = {
          {(WIDE_W - V_W) {chol_vr_q[(value_idx-SLV_MAT_DIAG)/2][V_W-1]}},
          chol_vr_q[(value_idx-SLV_MAT_DIAG)/2]
        };
      end else begin
        chol_w_round = {
          {(WIDE_W - V_W) {chol_vi_q[(value_idx-SLV_MAT_DIAG)/2][V_W-1]}},
          chol_vi_q[(value_idx-SLV_MAT_DIAG)/2]
        };
      end
      chol_w_round = saturate($signed(chol_w_round + (1 << (W_SHIFT - 1))) >>> W_SHIFT, SLV_WM_W);
      chol_wm[value_idx*SLV_WM_W+:SLV_WM_W] = chol_w_round[SLV_WM_W-1:0];
    end
  end

endmodule
