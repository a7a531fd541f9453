module slv_kbest_pe2 (
    clk,
    rst_n,
    pe_valid,
    pe_start,
    pe_tag,
    pe_bank,
    pe_tpar,
    pe_b,
    pe_ped,
    pe_cprev,
    pe_dt,
    pe_rt,
    pe_layers,
    pe_mod,
    po_valid,
    po_start,
    po_tag,
    po_bank,
    po_tpar,
    po_key0,
    po_keys,
    po_syms,
    po_left,
    po_curb,
    po_nxtb
);

  parameter COL = 7;

  `include "slv_params.vh"
  `define SLV_KB_FUNCTIONS
  `include "slv_kbest.vh"
  `undef SLV_KB_FUNCTIONS

  localparam LEVEL = COL + 1;

  input wire clk;
  input wire rst_n;
  input wire pe_valid;
  input wire pe_start;
  input wire [SLV_KB_TAG_W-1:0] pe_tag;
  input wire pe_bank;
  input wire pe_tpar;
  input wire [SLV_KB_C_W-1:0] pe_b;
  input wire [SLV_PED_W-1:0] pe_ped;
  input wire [SLV_KB_C_W-1:0] pe_cprev;
  input wire [2*SLV_KB_TAB_FLAT_W-1:0] pe_dt;
  input wire [2*SLV_KB_TAB_FLAT_W-1:0] pe_rt;
  input wire [2*SLV_LAYERS_W-1:0] pe_layers;
  input wire [2*SLV_MOD_W-1:0] pe_mod;
  output wire po_valid;
  output wire po_start;
  output wire [SLV_KB_TAG_W-1:0] po_tag;
  output wire po_bank;
  output wire po_tpar;
  output wire [SLV_PED_W-1:0] po_key0;
  output wire [SLV_KB_KEYS_W-1:0] po_keys;
  output wire [SLV_KB_SYMS_W-1:0] po_syms;
  output wire [SLV_KB_LEFT_W-1:0] po_left;
  output wire [SLV_KB_C_W-1:0] po_curb;
  output wire [SLV_KB_C_W-1:0] po_nxtb;

  // f1: thresholds and residuals of every point
  wire [SLV_KB_POINTS-2:0] pe_ge_f1;
  wire [SLV_KB_POINTS*SLV_KB_SQ_IN_W-1:0] pe_r16_f1;
  wire [SLV_KB_POINTS-1:0] pe_ovf_f1;
  wire [SLV_KB_POINTS-1:0] pe_neg_f1;

  slv_kbest_residual u_residual (
      .rs_tpar(pe_tpar),
      .rs_b   (pe_b),
      .rs_dt  (pe_dt),
      .rs_ge  (pe_ge_f1),
      .rs_r16 (pe_r16_f1),
      .rs_ovf (pe_ovf_f1),
      .rs_neg (pe_neg_f1)
  );

  reg pe_valid_s1;
  reg pe_start_s1;
  reg [SLV_KB_TAG_W-1:0] pe_tag_s1;
  reg pe_bank_s1;
  reg pe_tpar_s1;
  reg [SLV_PED_W-1:0] pe_ped_s1;
  reg [SLV_KB_POINTS-2:0] pe_ge_s1;
  reg [SLV_KB_POINTS*SLV_KB_SQ_IN_W-1:0] pe_r16_s1;
  reg [SLV_KB_POINTS-1:0] pe_ovf_s1;
  reg [SLV_KB_POINTS-1:0] pe_neg_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pe_valid_s1 <= 1'b0;
      pe_start_s1 <= 1'b0;
    end else begin
      pe_valid_s1 <= pe_valid;
      pe_start_s1 <= pe_start;
    end
  end

  always @(posedge clk) begin
    pe_tag_s1  <= pe_tag;
    pe_bank_s1 <= pe_bank;
    pe_tpar_s1 <= pe_tpar;
    pe_ped_s1  <= pe_ped;
    pe_ge_s1   <= pe_ge_f1;
    pe_r16_s1  <= pe_r16_f1;
    pe_ovf_s1  <= pe_ovf_f1;
    pe_neg_s1  <= pe_neg_f1;
  end

  // f2: first child, child order and squares
  wire [SLV_MOD_W-1:0] pe_mod_f2;
  wire [SLV_LAYERS_W-1:0] pe_layers_f2;
  wire pe_idle_f2;
  wire [SLV_KB_PIDX_W-1:0] pe_p0_f2;
  wire pe_up_f2;
  wire [SLV_KB_CHILDREN*SLV_KB_PIDX_W-1:0] pe_pidx_f2;
  wire [SLV_KB_SYMS_W-1:0] pe_syms_f2;
  wire [SLV_KB_LEFT_W-1:0] pe_left_f2;
  wire [SLV_KB_POINTS*SLV_KB_INC_W-1:0] pe_inc_f2;

  assign pe_mod_f2 = pe_tpar_s1 ? pe_mod[SLV_MOD_W+:SLV_MOD_W] : pe_mod[0+:SLV_MOD_W];
  assign pe_layers_f2 = pe_tpar_s1 ? pe_layers[SLV_LAYERS_W+:SLV_LAYERS_W] : pe_layers[0+:SLV_LAYERS_W];
  assign pe_idle_f2 = kb_level_idle(LEVEL, pe_layers_f2);
  assign pe_p0_f2 = kb_first_point(pe_ge_s1, pe_mod_f2);
  assign pe_up_f2 = ~pe_neg_s1[pe_p0_f2];
  assign pe_left_f2 = pe_idle_f2 ? {SLV_KB_LEFT_W{1'b0}} : kb_children_left(pe_mod_f2);

  genvar m;
  genvar p;
  generate
    for (m = 0; m < SLV_KB_CHILDREN; m = m + 1) begin : g_child
      wire [SLV_KB_PIDX_W-1:0] pe_pm;
      assign pe_pm = kb_child_point(pe_p0_f2, pe_up_f2, pe_mod_f2, m);
      assign pe_pidx_f2[m*SLV_KB_PIDX_W+:SLV_KB_PIDX_W] = pe_pm;
      assign pe_syms_f2[m*SLV_PAM_W+:SLV_PAM_W] = pe_idle_f2 ? {SLV_PAM_W{1'b0}} : kb_point_sym(
          pe_pm
      );
    end
    for (p = 0; p < SLV_KB_POINTS; p = p + 1) begin : g_sq
      assign pe_inc_f2[p*SLV_KB_INC_W+:SLV_KB_INC_W] = kb_square_inc(
          pe_r16_s1[p*SLV_KB_SQ_IN_W+:SLV_KB_SQ_IN_W], pe_ovf_s1[p]
      );
    end
  endgenerate

  reg pe_valid_s2;
  reg pe_start_s2;
  reg [SLV_KB_TAG_W-1:0] pe_tag_s2;
  reg pe_bank_s2;
  reg pe_tpar_s2;
  reg [SLV_PED_W-1:0] pe_ped_s2;
  reg pe_idle_s2;
  reg [SLV_KB_CHILDREN*SLV_KB_PIDX_W-1:0] pe_pidx_s2;
  reg [SLV_KB_SYMS_W-1:0] pe_syms_s2;
  reg [SLV_KB_LEFT_W-1:0] pe_left_s2;
  reg [SLV_KB_POINTS*SLV_KB_INC_W-1:0] pe_inc_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pe_valid_s2 <= 1'b0;
      pe_start_s2 <= 1'b0;
    end else begin
      pe_valid_s2 <= pe_valid_s1;
      pe_start_s2 <= pe_start_s1;
    end
  end

  always @(posedge clk) begin
    pe_tag_s2  <= pe_tag_s1;
    pe_bank_s2 <= pe_bank_s1;
    pe_tpar_s2 <= pe_tpar_s1;
    pe_ped_s2  <= pe_ped_s1;
    pe_idle_s2 <= pe_idle_f2;
    pe_pidx_s2 <= pe_pidx_f2;
    pe_syms_s2 <= pe_syms_f2;
    pe_left_s2 <= pe_left_f2;
    pe_inc_s2  <= pe_inc_f2;
  end

  // f3: child distances by point
  wire [SLV_KB_POINTS*SLV_PED_W-1:0] pe_keyp_f3;

  generate
    for (p = 0; p < SLV_KB_POINTS; p = p + 1) begin : g_key
      assign pe_keyp_f3[p*SLV_PED_W+:SLV_PED_W] = kb_ped_add(
          pe_ped_s2, pe_inc_s2[p*SLV_KB_INC_W+:SLV_KB_INC_W]
      );
    end
  endgenerate

  reg pe_valid_s3;
  reg pe_start_s3;
  reg [SLV_KB_TAG_W-1:0] pe_tag_s3;
  reg pe_bank_s3;
  reg pe_tpar_s3;
  reg [SLV_PED_W-1:0] pe_ped_s3;
  reg pe_idle_s3;
  reg [SLV_KB_CHILDREN*SLV_KB_PIDX_W-1:0] pe_pidx_s3;
  reg [SLV_KB_SYMS_W-1:0] pe_syms_s3;
  reg [SLV_KB_LEFT_W-1:0] pe_left_s3;
  reg [SLV_KB_POINTS*SLV_PED_W-1:0] pe_keyp_s3;
  reg [SLV_KB_C_W-1:0] pe_cprev_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pe_valid_s3 <= 1'b0;
      pe_start_s3 <= 1'b0;
    end else begin
      pe_valid_s3 <= pe_valid_s2;
      pe_start_s3 <= pe_start_s2;
    end
  end

  always @(posedge clk) begin
    pe_tag_s3   <= pe_tag_s2;
    pe_bank_s3  <= pe_bank_s2;
    pe_tpar_s3  <= pe_tpar_s2;
    pe_ped_s3   <= pe_ped_s2;
    pe_idle_s3  <= pe_idle_s2;
    pe_pidx_s3  <= pe_pidx_s2;
    pe_syms_s3  <= pe_syms_s2;
    pe_left_s3  <= pe_left_s2;
    pe_keyp_s3  <= pe_keyp_f3;
    pe_cprev_s3 <= pe_cprev;
  end

  // f4: children in search order and next-level residuals of the first two
  wire [SLV_KB_TAB_FLAT_W-1:0] pe_rt_f4;
  wire [SLV_KB_CHILDREN*SLV_PED_W-1:0] pe_keys_f4;

  assign pe_rt_f4 = pe_tpar_s3 ? pe_rt[SLV_KB_TAB_FLAT_W+:SLV_KB_TAB_FLAT_W] : pe_rt[0+:SLV_KB_TAB_FLAT_W];

  generate
    for (m = 0; m < SLV_KB_CHILDREN; m = m + 1) begin : g_order
      wire [SLV_KB_PIDX_W-1:0] pe_pm;
      assign pe_pm = pe_pidx_s3[m*SLV_KB_PIDX_W+:SLV_KB_PIDX_W];
      assign pe_keys_f4[m*SLV_PED_W+:SLV_PED_W] = pe_idle_s3 ? pe_ped_s3 : pe_keyp_s3[pe_pm*SLV_PED_W+:SLV_PED_W];
    end
  endgenerate

  assign po_valid = pe_valid_s3;
  assign po_start = pe_start_s3;
  assign po_tag   = pe_tag_s3;
  assign po_bank  = pe_bank_s3;
  assign po_tpar  = pe_tpar_s3;
  assign po_key0  = pe_keys_f4[0+:SLV_PED_W];
  assign po_keys  = pe_keys_f4[SLV_PED_W+:SLV_KB_KEYS_W];
  assign po_syms  = pe_syms_s3;
  assign po_left  = pe_left_s3;
  assign po_curb  = kb_sub_sym(pe_cprev_s3, pe_syms_s3[0+:SLV_PAM_W], pe_rt_f4);
  assign po_nxtb  = kb_sub_sym(pe_cprev_s3, pe_syms_s3[SLV_PAM_W+:SLV_PAM_W], pe_rt_f4);

endmodule
