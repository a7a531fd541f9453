module slv_kbest_compl (
    clk,
    rst_n,
    cp_valid,
    cp_tpar,
    cp_b,
    cp_ped,
    cp_path,
    cp_c,
    cp_cst_r,
    cp_cst_dt,
    cp_cst_layers,
    cp_cst_mod,
    co_valid,
    co_ped,
    co_b,
    co_path,
    co_c
);

  parameter COL = 6;

  `include "slv_params.vh"
  `define SLV_KB_FUNCTIONS
  `include "slv_kbest.vh"
  `undef SLV_KB_FUNCTIONS

  localparam LEVEL = COL + 1;

  input wire clk;
  input wire rst_n;
  input wire cp_valid;
  input wire cp_tpar;
  input wire [SLV_KB_C_W-1:0] cp_b;
  input wire [SLV_PED_W-1:0] cp_ped;
  input wire [SLV_PATH_W-1:0] cp_path;
  input wire [SLV_KB_C_FLAT_W-1:0] cp_c;
  input wire [2*SLV_R_FLAT_W-1:0] cp_cst_r;
  input wire [2*SLV_KB_TAB_FLAT_W-1:0] cp_cst_dt;
  input wire [2*SLV_LAYERS_W-1:0] cp_cst_layers;
  input wire [2*SLV_MOD_W-1:0] cp_cst_mod;
  output wire co_valid;
  output wire [SLV_PED_W-1:0] co_ped;
  output wire [SLV_KB_C_W-1:0] co_b;
  output wire [SLV_PATH_W-1:0] co_path;
  output wire [SLV_KB_C_FLAT_W-1:0] co_c;

  // s1: thresholds and residuals of every point
  wire [SLV_KB_POINTS-2:0] cp_ge;
  wire [SLV_KB_POINTS*SLV_KB_SQ_IN_W-1:0] cp_r16;
  wire [SLV_KB_POINTS-1:0] cp_ovf;
  /* verilator lint_off UNUSEDSIGNAL */
  // the first child needs no direction
  wire [SLV_KB_POINTS-1:0] cp_neg;
  /* verilator lint_on UNUSEDSIGNAL */

  slv_kbest_residual u_residual (
      .rs_tpar(cp_tpar),
      .rs_b   (cp_b),
      .rs_dt  (cp_cst_dt),
      .rs_ge  (cp_ge),
      .rs_r16 (cp_r16),
      .rs_ovf (cp_ovf),
      .rs_neg (cp_neg)
  );

  reg cp_valid_s1;
  reg cp_tpar_s1;
  reg [SLV_PED_W-1:0] cp_ped_s1;
  reg [SLV_KB_POINTS-2:0] cp_ge_s1;
  reg [SLV_KB_POINTS*SLV_KB_SQ_IN_W-1:0] cp_r16_s1;
  reg [SLV_KB_POINTS-1:0] cp_ovf_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_valid_s1 <= 1'b0;
    end else begin
      cp_valid_s1 <= cp_valid;
    end
  end

  always @(posedge clk) begin
    cp_tpar_s1 <= cp_tpar;
    cp_ped_s1  <= cp_ped;
    cp_ge_s1   <= cp_ge;
    cp_r16_s1  <= cp_r16;
    cp_ovf_s1  <= cp_ovf;
  end

  // s2: first child and its residual
  wire [SLV_MOD_W-1:0] cp_mod_s1;
  wire [SLV_LAYERS_W-1:0] cp_layers_s1;
  wire cp_idle_s1;
  wire [SLV_KB_PIDX_W-1:0] cp_p0_s1;

  assign cp_mod_s1 = (cp_tpar_s1 ? cp_cst_mod[SLV_MOD_W+:SLV_MOD_W] : cp_cst_mod[0+:SLV_MOD_W]);
  assign cp_layers_s1 = (cp_tpar_s1 ? cp_cst_layers[SLV_LAYERS_W+:SLV_LAYERS_W] : cp_cst_layers[0+:SLV_LAYERS_W]);
  assign cp_idle_s1 = kb_level_idle(LEVEL, cp_layers_s1);
  assign cp_p0_s1 = kb_first_point(cp_ge_s1, cp_mod_s1);

  reg cp_valid_s2;
  /* verilator lint_off UNUSEDSIGNAL */
  // one column of R is used per level
  reg [SLV_R_FLAT_W-1:0] cp_r_s2_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [SLV_PED_W-1:0] cp_ped_s2;
  reg cp_idle_s2;
  reg [SLV_PAM_W-1:0] cp_sym_s2;
  reg [SLV_KB_SQ_IN_W-1:0] cp_r16_s2;
  reg cp_ovf_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_valid_s2 <= 1'b0;
    end else begin
      cp_valid_s2 <= cp_valid_s1;
    end
  end

  always @(posedge clk) begin
    cp_r_s2_q  <= (cp_tpar_s1 ? cp_cst_r[SLV_R_FLAT_W+:SLV_R_FLAT_W] : cp_cst_r[0+:SLV_R_FLAT_W]);
    cp_ped_s2  <= cp_ped_s1;
    cp_idle_s2 <= cp_idle_s1;
    cp_sym_s2  <= cp_idle_s1 ? {SLV_PAM_W{1'b0}} : kb_point_sym(cp_p0_s1);
    cp_r16_s2  <= cp_r16_s1[cp_p0_s1*SLV_KB_SQ_IN_W+:SLV_KB_SQ_IN_W];
    cp_ovf_s2  <= cp_ovf_s1[cp_p0_s1];
  end

  // s3: square, and the new symbol's interference on the rows below
  /* verilator lint_off UNUSEDSIGNAL */
  // one column of R is used per level
  wire [SLV_R_FLAT_W-1:0] cp_r_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLV_KB_C_FLAT_W-1:0] cp_c_next;

  assign cp_r_s2 = cp_r_s2_q;

  genvar i;
  generate
    for (i = 0; i < SLV_REAL_LEVELS; i = i + 1) begin : g_row
      if (i < COL) begin : g_upd
        assign cp_c_next[i*SLV_KB_C_W+:SLV_KB_C_W] = kb_sub_mul(
            cp_c[i*SLV_KB_C_W+:SLV_KB_C_W], cp_r_s2[(i*SLV_REAL_LEVELS+COL)*SLV_R_W+:SLV_R_W], cp_sym_s2
        );
      end else begin : g_keep
        assign cp_c_next[i*SLV_KB_C_W+:SLV_KB_C_W] = cp_c[i*SLV_KB_C_W+:SLV_KB_C_W];
      end
    end
  endgenerate

  reg cp_valid_s3;
  reg [SLV_PED_W-1:0] cp_ped_s3;
  reg [SLV_KB_INC_W-1:0] cp_inc_s3;
  reg [SLV_PATH_W-1:0] cp_path_s3;
  reg [SLV_KB_C_FLAT_W-1:0] cp_c_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_valid_s3 <= 1'b0;
    end else begin
      cp_valid_s3 <= cp_valid_s2;
    end
  end

  always @(posedge clk) begin
    cp_ped_s3 <= cp_ped_s2;
    cp_inc_s3 <= cp_idle_s2 ? {SLV_KB_INC_W{1'b0}} : kb_square_inc(cp_r16_s2, cp_ovf_s2);
    cp_path_s3 <= kb_path_set(cp_path, cp_sym_s2, COL);
    cp_c_s3 <= cp_c_next;
  end

  // s4: full distance
  reg cp_valid_s4;
  reg [SLV_PED_W-1:0] cp_ped_s4;
  reg [SLV_PATH_W-1:0] cp_path_s4;
  reg [SLV_KB_C_FLAT_W-1:0] cp_c_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_valid_s4 <= 1'b0;
    end else begin
      cp_valid_s4 <= cp_valid_s3;
    end
  end

  always @(posedge clk) begin
    cp_ped_s4 <= kb_ped_add(cp_ped_s3, cp_inc_s3);
    cp_path_s4 <= cp_path_s3;
    cp_c_s4 <= cp_c_s3;
  end

  assign co_valid = cp_valid_s4;
  assign co_ped = cp_ped_s4;
  assign co_path = cp_path_s4;
  assign co_c = cp_c_s4;
  generate
    if (COL > 0) begin : g_next_b
      assign co_b = cp_c_s4[(COL-1)*SLV_KB_C_W+:SLV_KB_C_W];
    end else begin : g_no_next_b
      assign co_b = {SLV_KB_C_W{1'b0}};
    end
  endgenerate

endmodule
