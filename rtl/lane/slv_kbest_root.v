module slv_kbest_root (
    clk,
    rst_n,
    rt_tl,
    rt_in_r,
    rt_in_z,
    rt_in_layers,
    rt_in_mod,
    rt_pop_valid,
    rt_pop_ped,
    rt_pop_b,
    rt_dsc_valid,
    rt_dsc_ped,
    rt_dsc_b,
    rt_upd_path,
    rt_upd_c,
    rt_dupd_path,
    rt_dupd_c,
    rt_cst_r,
    rt_cst_layers,
    rt_cst_mod
);

  `include "slv_params.vh"
  `define SLV_KB_FUNCTIONS
  `include "slv_kbest.vh"
  `undef SLV_KB_FUNCTIONS

  localparam COL = SLV_REAL_LEVELS - 1;
  localparam SPAN = SLV_KB_ROOT_DISC + 1;
  localparam PAIRS = SLV_K / 2;
  localparam OUT_N = 16;

  input wire clk;
  input wire rst_n;
  input wire [SPAN*SLV_KB_TL_FIELDS-1:0] rt_tl;
  input wire [SLV_R_FLAT_W-1:0] rt_in_r;
  input wire [SLV_Z_VEC_W-1:0] rt_in_z;
  input wire [SLV_LAYERS_W-1:0] rt_in_layers;
  input wire [SLV_MOD_W-1:0] rt_in_mod;
  output wire [1:0] rt_pop_valid;
  output wire [2*SLV_PED_W-1:0] rt_pop_ped;
  output wire [2*SLV_KB_C_W-1:0] rt_pop_b;
  output wire rt_dsc_valid;
  output wire [SLV_PED_W-1:0] rt_dsc_ped;
  output wire [SLV_KB_C_W-1:0] rt_dsc_b;
  output wire [2*SLV_PATH_W-1:0] rt_upd_path;
  output wire [2*SLV_KB_C_FLAT_W-1:0] rt_upd_c;
  output wire [SLV_PATH_W-1:0] rt_dupd_path;
  output wire [SLV_KB_C_FLAT_W-1:0] rt_dupd_c;
  output wire [2*SLV_R_FLAT_W-1:0] rt_cst_r;
  output wire [2*SLV_LAYERS_W-1:0] rt_cst_layers;
  output wire [2*SLV_MOD_W-1:0] rt_cst_mod;

  // schedule taps
  wire [SPAN-1:0] rt_tl_vld;
  /* verilator lint_off UNUSEDSIGNAL */
  // the first-vector flag is only read at the constant loads
  wire [SPAN-1:0] rt_tl_first;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SPAN-1:0] rt_tl_bank;
  wire [SPAN-1:0] rt_tl_tpar;

  genvar t;
  generate
    for (t = 0; t < SPAN; t = t + 1) begin : g_tap
      assign rt_tl_vld[t]   = rt_tl[t*SLV_KB_TL_FIELDS];
      assign rt_tl_first[t] = rt_tl[t*SLV_KB_TL_FIELDS+1];
      assign rt_tl_bank[t]  = rt_tl[t*SLV_KB_TL_FIELDS+2];
      assign rt_tl_tpar[t]  = rt_tl[t*SLV_KB_TL_FIELDS+3];
    end
  endgenerate

  // tile constants
  wire [2*SLV_KB_TAB_FLAT_W-1:0] rt_cst_dt;
  wire [2*SLV_KB_TAB_FLAT_W-1:0] rt_cst_rt;

  slv_kbest_const #(
      .COL(COL)
  ) u_const (
      .clk         (clk),
      .rst_n       (rst_n),
      .kc_load     (rt_tl_vld[0] & rt_tl_first[0]),
      .kc_load_par (rt_tl_tpar[0]),
      .kc_in_r     (rt_in_r),
      .kc_in_layers(rt_in_layers),
      .kc_in_mod   (rt_in_mod),
      .kc_tab_load (rt_tl_vld[1] & rt_tl_first[1]),
      .kc_tab_par  (rt_tl_tpar[1]),
      .kc_r        (rt_cst_r),
      .kc_dt       (rt_cst_dt),
      .kc_rt       (rt_cst_rt),
      .kc_layers   (rt_cst_layers),
      .kc_mod      (rt_cst_mod)
  );

  // received vector in the residual format
  reg [SLV_KB_C_FLAT_W-1:0] rt_z_q;

  genvar i;
  generate
    for (i = 0; i < SLV_REAL_LEVELS; i = i + 1) begin : g_z
      always @(posedge clk) begin
        if (rt_tl_vld[0]) begin
          rt_z_q[i*SLV_KB_C_W+:SLV_KB_C_W] <= {
            {(SLV_KB_C_W - SLV_Z_W) {rt_in_z[i*SLV_Z_W+SLV_Z_W-1]}}, rt_in_z[i*SLV_Z_W+:SLV_Z_W]
          };
        end
      end
    end
  endgenerate

  // children of the single root path
  wire rt_po_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // the root has one parent and no sorter, and it forms the residuals of all its children itself
  wire rt_po_start;
  wire [SLV_KB_TAG_W-1:0] rt_po_tag;
  wire rt_po_bank;
  wire rt_po_tpar;
  wire [SLV_PED_W-1:0] rt_po_key0;
  wire [SLV_KB_KEYS_W-1:0] rt_po_keys;
  wire [SLV_KB_SYMS_W-1:0] rt_po_syms;
  wire [SLV_KB_LEFT_W-1:0] rt_po_left;
  wire [SLV_KB_C_W-1:0] rt_po_curb;
  wire [SLV_KB_C_W-1:0] rt_po_nxtb;
  /* verilator lint_on UNUSEDSIGNAL */

  slv_kbest_pe2 #(
      .COL(COL)
  ) u_pe2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .pe_valid (rt_tl_vld[SLV_KB_ROOT_F1]),
      .pe_start (rt_tl_vld[SLV_KB_ROOT_F1]),
      .pe_tag   ({SLV_KB_TAG_W{1'b0}}),
      .pe_bank  (rt_tl_bank[SLV_KB_ROOT_F1]),
      .pe_tpar  (rt_tl_tpar[SLV_KB_ROOT_F1]),
      .pe_b     (rt_z_q[COL*SLV_KB_C_W+:SLV_KB_C_W]),
      .pe_ped   ({SLV_PED_W{1'b0}}),
      .pe_cprev (rt_z_q[(COL-1)*SLV_KB_C_W+:SLV_KB_C_W]),
      .pe_dt    (rt_cst_dt),
      .pe_rt    (rt_cst_rt),
      .pe_layers(rt_cst_layers),
      .pe_mod   (rt_cst_mod),
      .po_valid (rt_po_valid),
      .po_start (rt_po_start),
      .po_tag   (rt_po_tag),
      .po_bank  (rt_po_bank),
      .po_tpar  (rt_po_tpar),
      .po_key0  (rt_po_key0),
      .po_keys  (rt_po_keys),
      .po_syms  (rt_po_syms),
      .po_left  (rt_po_left),
      .po_curb  (rt_po_curb),
      .po_nxtb  (rt_po_nxtb)
  );

  // children list with next-level residuals, handed out two per cycle
  // padded to 16 entries so that every pair index stays inside
  reg [OUT_N*SLV_PAM_W-1:0] rt_syms_q;
  reg [OUT_N*SLV_PED_W-1:0] rt_keys_q;
  reg [SLV_KB_LEFT_W-1:0] rt_left_q;
  reg [OUT_N*SLV_KB_C_W-1:0] rt_b_q;
  reg [SLV_KB_C_FLAT_W-1:0] rt_c_q;
  reg rt_tpar_q;
  wire [SLV_KB_TAB_FLAT_W-1:0] rt_po_rt;
  wire [SLV_KB_CHILDREN*SLV_KB_C_W-1:0] rt_b_next;

  assign rt_po_rt = (rt_po_tpar ? rt_cst_rt[SLV_KB_TAB_FLAT_W+:SLV_KB_TAB_FLAT_W] : rt_cst_rt[0+:SLV_KB_TAB_FLAT_W]);

  genvar m;
  generate
    for (m = 0; m < SLV_KB_CHILDREN; m = m + 1) begin : g_child
      assign rt_b_next[m*SLV_KB_C_W+:SLV_KB_C_W] = kb_sub_sym(
          rt_z_q[(COL-1)*SLV_KB_C_W+:SLV_KB_C_W], rt_po_syms[m*SLV_PAM_W+:SLV_PAM_W], rt_po_rt
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (rt_po_valid) begin
      rt_syms_q <= {{(OUT_N - SLV_KB_CHILDREN) * SLV_PAM_W{1'b0}}, rt_po_syms};
      rt_keys_q <= {{(OUT_N - SLV_KB_CHILDREN) * SLV_PED_W{1'b0}}, rt_po_keys, rt_po_key0};
      rt_left_q <= rt_po_left;
      rt_b_q <= {{(OUT_N - SLV_KB_CHILDREN) * SLV_KB_C_W{1'b0}}, rt_b_next};
      rt_c_q <= rt_z_q;
      rt_tpar_q <= rt_po_tpar;
    end
  end

  reg rt_out_on;
  reg [2:0] rt_out_pair;
  integer a;
  always @(*) begin
    rt_out_on   = 1'b0;
    rt_out_pair = 3'd0;
    for (a = 0; a < PAIRS; a = a + 1) begin
      if (rt_tl_vld[SLV_KB_ROOT_OUT+a]) begin
        rt_out_on   = 1'b1;
        rt_out_pair = a[2:0];
      end
    end
  end

  wire [SLV_KB_LEFT_W-1:0] rt_child0;
  wire [SLV_KB_LEFT_W-1:0] rt_child1;
  wire [SLV_PAM_W-1:0] rt_sym0;
  wire [SLV_PAM_W-1:0] rt_sym1;
  wire [SLV_PAM_W-1:0] rt_dsc_sym;

  assign rt_child0 = {rt_out_pair, 1'b0};
  assign rt_child1 = {rt_out_pair, 1'b1};
  assign rt_pop_valid[0] = rt_out_on & (rt_child0 <= rt_left_q);
  assign rt_pop_valid[1] = rt_out_on & (rt_child1 <= rt_left_q);
  assign rt_pop_ped[0+:SLV_PED_W] = rt_keys_q[rt_child0*SLV_PED_W+:SLV_PED_W];
  assign rt_pop_ped[SLV_PED_W+:SLV_PED_W] = rt_keys_q[rt_child1*SLV_PED_W+:SLV_PED_W];
  assign rt_pop_b[0+:SLV_KB_C_W] = rt_b_q[rt_child0*SLV_KB_C_W+:SLV_KB_C_W];
  assign rt_pop_b[SLV_KB_C_W+:SLV_KB_C_W] = rt_b_q[rt_child1*SLV_KB_C_W+:SLV_KB_C_W];
  assign rt_sym0 = rt_syms_q[rt_child0*SLV_PAM_W+:SLV_PAM_W];
  assign rt_sym1 = rt_syms_q[rt_child1*SLV_PAM_W+:SLV_PAM_W];
  assign rt_dsc_valid = rt_tl_vld[SLV_KB_ROOT_DISC] & (rt_left_q == SLV_KB_CHILDREN - 1);
  assign rt_dsc_ped = rt_keys_q[(SLV_KB_CHILDREN-1)*SLV_PED_W+:SLV_PED_W];
  assign rt_dsc_b = rt_b_q[(SLV_KB_CHILDREN-1)*SLV_KB_C_W+:SLV_KB_C_W];
  assign rt_dsc_sym = rt_syms_q[(SLV_KB_CHILDREN-1)*SLV_PAM_W+:SLV_PAM_W];

  // interference of the root symbol on the rows below
  reg [2*SLV_PAM_W-1:0] rt_sel_sym_q;
  reg [SLV_PAM_W-1:0] rt_dsel_sym_q;
  reg [SLV_KB_C_FLAT_W-1:0] rt_sel_c_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // one column of R is used per level
  reg [SLV_R_FLAT_W-1:0] rt_sel_r_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [2*SLV_PATH_W-1:0] rt_upd_path_q;
  reg [2*SLV_KB_C_FLAT_W-1:0] rt_upd_c_q;
  reg [SLV_PATH_W-1:0] rt_dupd_path_q;
  reg [SLV_KB_C_FLAT_W-1:0] rt_dupd_c_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // one column of R is used per level
  wire [SLV_R_FLAT_W-1:0] rt_sel_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    rt_sel_sym_q <= {rt_sym1, rt_sym0};
    rt_dsel_sym_q <= rt_dsc_sym;
    rt_sel_c_q <= rt_c_q;
    rt_sel_r_q <= (rt_tpar_q ? rt_cst_r[SLV_R_FLAT_W+:SLV_R_FLAT_W] : rt_cst_r[0+:SLV_R_FLAT_W]);
  end

  assign rt_sel_r = rt_sel_r_q;

  generate
    for (i = 0; i < SLV_REAL_LEVELS; i = i + 1) begin : g_row
      if (i < COL) begin : g_upd
        always @(posedge clk) begin
          rt_upd_c_q[i*SLV_KB_C_W+:SLV_KB_C_W] <= kb_sub_mul(
              rt_sel_c_q[i*SLV_KB_C_W+:SLV_KB_C_W],
              rt_sel_r[(i*SLV_REAL_LEVELS+COL)*SLV_R_W+:SLV_R_W],
              rt_sel_sym_q[0+:SLV_PAM_W]
          );
          rt_upd_c_q[SLV_KB_C_FLAT_W+i*SLV_KB_C_W+:SLV_KB_C_W] <= kb_sub_mul(
              rt_sel_c_q[i*SLV_KB_C_W+:SLV_KB_C_W],
              rt_sel_r[(i*SLV_REAL_LEVELS+COL)*SLV_R_W+:SLV_R_W],
              rt_sel_sym_q[SLV_PAM_W+:SLV_PAM_W]
          );
          rt_dupd_c_q[i*SLV_KB_C_W+:SLV_KB_C_W] <= kb_sub_mul(
              rt_sel_c_q[i*SLV_KB_C_W+:SLV_KB_C_W],
              rt_sel_r[(i*SLV_REAL_LEVELS+COL)*SLV_R_W+:SLV_R_W],
              rt_dsel_sym_q
          );
        end
      end else begin : g_keep
        always @(posedge clk) begin
          rt_upd_c_q[i*SLV_KB_C_W+:SLV_KB_C_W] <= rt_sel_c_q[i*SLV_KB_C_W+:SLV_KB_C_W];
          rt_upd_c_q[SLV_KB_C_FLAT_W+i*SLV_KB_C_W+:SLV_KB_C_W] <= rt_sel_c_q[i*SLV_KB_C_W+:SLV_KB_C_W];
          rt_dupd_c_q[i*SLV_KB_C_W+:SLV_KB_C_W] <= rt_sel_c_q[i*SLV_KB_C_W+:SLV_KB_C_W];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    rt_upd_path_q <= {
      kb_path_set({SLV_PATH_W{1'b0}}, rt_sel_sym_q[SLV_PAM_W+:SLV_PAM_W], COL),
      kb_path_set({SLV_PATH_W{1'b0}}, rt_sel_sym_q[0+:SLV_PAM_W], COL)
    };
    rt_dupd_path_q <= kb_path_set({SLV_PATH_W{1'b0}}, rt_dsel_sym_q, COL);
  end

  assign rt_upd_path = rt_upd_path_q;
  assign rt_upd_c = rt_upd_c_q;
  assign rt_dupd_path = rt_dupd_path_q;
  assign rt_dupd_c = rt_dupd_c_q;

endmodule
