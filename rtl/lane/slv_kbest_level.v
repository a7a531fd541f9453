module slv_kbest_level (
    clk,
    rst_n,
    lv_tl,
    lv_up_r,
    lv_up_layers,
    lv_up_mod,
    lv_in_valid,
    lv_in_ped,
    lv_in_b,
    lv_in_path,
    lv_in_c,
    lv_pop_valid,
    lv_pop_ped,
    lv_pop_b,
    lv_dsc_valid,
    lv_dsc_ped,
    lv_dsc_b,
    lv_sel_valid,
    lv_sel_ped,
    lv_sel_path,
    lv_upd_path,
    lv_upd_c,
    lv_dupd_path,
    lv_dupd_c,
    lv_rank_now_valid,
    lv_rank_now_ped,
    lv_rank_now_b,
    lv_rank_valid,
    lv_rank_ped,
    lv_rank_b,
    lv_rank_path,
    lv_rank_c,
    lv_head_syms,
    lv_head_keys,
    lv_head_left,
    lv_head_tag,
    lv_head_c0,
    lv_list_syms,
    lv_list_keys,
    lv_list_left,
    lv_cst_r,
    lv_cst_dt,
    lv_cst_layers,
    lv_cst_mod
);

  parameter LEVEL = 6;
  parameter LANES = 1;

  `include "slv_params.vh"
  `define SLV_KB_FUNCTIONS
  `include "slv_kbest.vh"
  `undef SLV_KB_FUNCTIONS

  localparam COL = LEVEL - 1;
  localparam ARRIVALS = SLV_K / LANES;
  localparam POP_T = ARRIVALS + 5;
  localparam DSC_T = POP_T + SLV_K;
  localparam SLOTS = SLV_K;
  localparam [SLV_KB_TAG_W-1:0] LANES_TAG = LANES;
  localparam KEEP_LIST = LEVEL == 2;
  localparam RANKED = (LEVEL >= SLV_KB_RANK_LEVEL_LO) && (LEVEL <= SLV_KB_RANK_LEVEL_HI);
  localparam RANKS = SLV_KB_RANKS;

  input wire clk;
  input wire rst_n;
  input wire [SLV_KB_SLICE*SLV_KB_TL_FIELDS-1:0] lv_tl;
  input wire [2*SLV_R_FLAT_W-1:0] lv_up_r;
  input wire [2*SLV_LAYERS_W-1:0] lv_up_layers;
  input wire [2*SLV_MOD_W-1:0] lv_up_mod;
  input wire [LANES-1:0] lv_in_valid;
  input wire [LANES*SLV_PED_W-1:0] lv_in_ped;
  input wire [LANES*SLV_KB_C_W-1:0] lv_in_b;
  input wire [LANES*SLV_PATH_W-1:0] lv_in_path;
  input wire [LANES*SLV_KB_C_FLAT_W-1:0] lv_in_c;
  output wire lv_pop_valid;
  output wire [SLV_PED_W-1:0] lv_pop_ped;
  output wire [SLV_KB_C_W-1:0] lv_pop_b;
  output wire lv_dsc_valid;
  output wire [SLV_PED_W-1:0] lv_dsc_ped;
  output wire [SLV_KB_C_W-1:0] lv_dsc_b;
  output wire lv_sel_valid;
  output wire [SLV_PED_W-1:0] lv_sel_ped;
  output wire [SLV_PATH_W-1:0] lv_sel_path;
  output wire [SLV_PATH_W-1:0] lv_upd_path;
  output wire [SLV_KB_C_FLAT_W-1:0] lv_upd_c;
  output wire [SLV_PATH_W-1:0] lv_dupd_path;
  output wire [SLV_KB_C_FLAT_W-1:0] lv_dupd_c;
  output wire lv_rank_now_valid;
  output wire [SLV_PED_W-1:0] lv_rank_now_ped;
  output wire [SLV_KB_C_W-1:0] lv_rank_now_b;
  output wire [RANKS-1:0] lv_rank_valid;
  output wire [RANKS*SLV_PED_W-1:0] lv_rank_ped;
  output wire [RANKS*SLV_KB_C_W-1:0] lv_rank_b;
  output wire [RANKS*SLV_PATH_W-1:0] lv_rank_path;
  output wire [RANKS*SLV_KB_C_FLAT_W-1:0] lv_rank_c;
  output wire [SLV_KB_SYMS_W-1:0] lv_head_syms;
  output wire [SLV_KB_KEYS_W-1:0] lv_head_keys;
  output wire [SLV_KB_LEFT_W-1:0] lv_head_left;
  output wire [SLV_KB_TAG_W-1:0] lv_head_tag;
  output wire [SLV_KB_C_W-1:0] lv_head_c0;
  output wire [SLV_KB_SYMS_W-1:0] lv_list_syms;
  output wire [SLV_KB_LIST_KEYS_W-1:0] lv_list_keys;
  output wire [SLV_KB_LEFT_W-1:0] lv_list_left;
  output wire [2*SLV_R_FLAT_W-1:0] lv_cst_r;
  output wire [2*SLV_KB_TAB_FLAT_W-1:0] lv_cst_dt;
  output wire [2*SLV_LAYERS_W-1:0] lv_cst_layers;
  output wire [2*SLV_MOD_W-1:0] lv_cst_mod;

  // schedule taps
  wire [SLV_KB_SLICE-1:0] lv_tl_vld;
  /* verilator lint_off UNUSEDSIGNAL */
  // the first-vector flag is only read at the constant loads
  wire [SLV_KB_SLICE-1:0] lv_tl_first;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLV_KB_SLICE-1:0] lv_tl_bank;
  wire [SLV_KB_SLICE-1:0] lv_tl_tpar;

  genvar t;
  generate
    for (t = 0; t < SLV_KB_SLICE; t = t + 1) begin : g_tap
      assign lv_tl_vld[t]   = lv_tl[t*SLV_KB_TL_FIELDS];
      assign lv_tl_first[t] = lv_tl[t*SLV_KB_TL_FIELDS+1];
      assign lv_tl_bank[t]  = lv_tl[t*SLV_KB_TL_FIELDS+2];
      assign lv_tl_tpar[t]  = lv_tl[t*SLV_KB_TL_FIELDS+3];
    end
  endgenerate

  // tile constants
  wire [2*SLV_KB_TAB_FLAT_W-1:0] lv_cst_rt;

  slv_kbest_const #(
      .COL(COL)
  ) u_const (
      .clk(clk),
      .rst_n(rst_n),
      .kc_load(lv_tl_vld[0] & lv_tl_first[0]),
      .kc_load_par(lv_tl_tpar[0]),
      .kc_in_r((lv_tl_tpar[0] ? lv_up_r[SLV_R_FLAT_W+:SLV_R_FLAT_W] : lv_up_r[0+:SLV_R_FLAT_W])),
      .kc_in_layers((lv_tl_tpar[0] ? lv_up_layers[SLV_LAYERS_W+:SLV_LAYERS_W] : lv_up_layers[0+:SLV_LAYERS_W])),
      .kc_in_mod((lv_tl_tpar[0] ? lv_up_mod[SLV_MOD_W+:SLV_MOD_W] : lv_up_mod[0+:SLV_MOD_W])),
      .kc_tab_load(lv_tl_vld[1] & lv_tl_first[1]),
      .kc_tab_par(lv_tl_tpar[1]),
      .kc_r(lv_cst_r),
      .kc_dt(lv_cst_dt),
      .kc_rt(lv_cst_rt),
      .kc_layers(lv_cst_layers),
      .kc_mod(lv_cst_mod)
  );

  // arrival and pop phases, decoded a cycle ahead
  reg lv_arr_on;
  reg [SLV_KB_TAG_W-1:0] lv_arr_idx;
  reg lv_arr_bank;
  reg lv_arr_tpar;
  reg lv_pop_on;
  reg lv_pop_bank;
  reg lv_pop_tpar;
  reg lv_dsc_on;
  reg lv_dsc_bank;
  reg lv_dsc_tpar;
  reg lv_arr_on_d;
  reg [SLV_KB_TAG_W-1:0] lv_arr_idx_d;
  reg lv_arr_bank_d;
  reg lv_arr_tpar_d;
  reg lv_pop_on_d;
  reg lv_pop_bank_d;
  reg lv_pop_tpar_d;

  integer a;
  always @(*) begin
    lv_arr_on_d   = 1'b0;
    lv_arr_idx_d  = {SLV_KB_TAG_W{1'b0}};
    lv_arr_bank_d = 1'b0;
    lv_arr_tpar_d = 1'b0;
    for (a = 0; a < ARRIVALS; a = a + 1) begin
      if (lv_tl_vld[1+a]) begin
        lv_arr_on_d   = 1'b1;
        lv_arr_idx_d  = a[SLV_KB_TAG_W-1:0];
        lv_arr_bank_d = lv_tl_bank[1+a];
        lv_arr_tpar_d = lv_tl_tpar[1+a];
      end
    end
    lv_pop_on_d   = 1'b0;
    lv_pop_bank_d = 1'b0;
    lv_pop_tpar_d = 1'b0;
    for (a = 0; a < SLV_K; a = a + 1) begin
      if (lv_tl_vld[POP_T-1+a]) begin
        lv_pop_on_d   = 1'b1;
        lv_pop_bank_d = lv_tl_bank[POP_T-1+a];
        lv_pop_tpar_d = lv_tl_tpar[POP_T-1+a];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_arr_on <= 1'b0;
      lv_pop_on <= 1'b0;
      lv_dsc_on <= 1'b0;
    end else begin
      lv_arr_on <= lv_arr_on_d;
      lv_pop_on <= lv_pop_on_d;
      lv_dsc_on <= lv_tl_vld[DSC_T-1];
    end
  end

  always @(posedge clk) begin
    lv_arr_idx  <= lv_arr_idx_d;
    lv_arr_bank <= lv_arr_bank_d;
    lv_arr_tpar <= lv_arr_tpar_d;
    lv_pop_bank <= lv_pop_bank_d;
    lv_pop_tpar <= lv_pop_tpar_d;
    lv_dsc_bank <= lv_tl_bank[DSC_T-1];
    lv_dsc_tpar <= lv_tl_tpar[DSC_T-1];
  end

  // first children
  wire [LANES-1:0] lv_po_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // only lane 0 starts a vector
  wire [LANES-1:0] lv_po_start;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LANES*SLV_KB_TAG_W-1:0] lv_po_tag;
  wire [LANES-1:0] lv_po_bank;
  wire [LANES*SLV_PED_W-1:0] lv_po_key0;
  wire [LANES*SLV_KB_KEYS_W-1:0] lv_po_keys;
  wire [LANES*SLV_KB_SYMS_W-1:0] lv_po_syms;
  wire [LANES*SLV_KB_LEFT_W-1:0] lv_po_left;
  wire [LANES*SLV_KB_C_W-1:0] lv_po_curb;
  wire [LANES*SLV_KB_C_W-1:0] lv_po_nxtb;
  reg [SLV_PATH_W-1:0] lv_arr_path_q[0:LANES-1];
  reg [SLV_KB_C_FLAT_W-1:0] lv_arr_c_q[0:LANES-1];

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      wire [SLV_KB_TAG_W-1:0] lv_tag;
      wire [SLV_KB_C_W-1:0] lv_cprev;
      /* verilator lint_off UNUSEDSIGNAL */
      // the slot stage takes its tile parity from the schedule
      wire lv_po_tpar;
      /* verilator lint_on UNUSEDSIGNAL */

      assign lv_tag = lv_arr_idx * LANES_TAG + l;
      if (COL > 0) begin : g_cprev
        assign lv_cprev = lv_in_c[l*SLV_KB_C_FLAT_W+(COL-1)*SLV_KB_C_W+:SLV_KB_C_W];
      end else begin : g_no_cprev
        assign lv_cprev = {SLV_KB_C_W{1'b0}};
      end

      slv_kbest_pe2 #(
          .COL(COL)
      ) u_pe2 (
          .clk      (clk),
          .rst_n    (rst_n),
          .pe_valid (lv_arr_on & lv_in_valid[l]),
          .pe_start (lv_arr_on & (lv_arr_idx == 0) & (l == 0)),
          .pe_tag   (lv_tag),
          .pe_bank  (lv_arr_bank),
          .pe_tpar  (lv_arr_tpar),
          .pe_b     (lv_in_b[l*SLV_KB_C_W+:SLV_KB_C_W]),
          .pe_ped   (lv_in_ped[l*SLV_PED_W+:SLV_PED_W]),
          .pe_cprev (lv_cprev),
          .pe_dt    (lv_cst_dt),
          .pe_rt    (lv_cst_rt),
          .pe_layers(lv_cst_layers),
          .pe_mod   (lv_cst_mod),
          .po_valid (lv_po_valid[l]),
          .po_start (lv_po_start[l]),
          .po_tag   (lv_po_tag[l*SLV_KB_TAG_W+:SLV_KB_TAG_W]),
          .po_bank  (lv_po_bank[l]),
          .po_tpar  (lv_po_tpar),
          .po_key0  (lv_po_key0[l*SLV_PED_W+:SLV_PED_W]),
          .po_keys  (lv_po_keys[l*SLV_KB_KEYS_W+:SLV_KB_KEYS_W]),
          .po_syms  (lv_po_syms[l*SLV_KB_SYMS_W+:SLV_KB_SYMS_W]),
          .po_left  (lv_po_left[l*SLV_KB_LEFT_W+:SLV_KB_LEFT_W]),
          .po_curb  (lv_po_curb[l*SLV_KB_C_W+:SLV_KB_C_W]),
          .po_nxtb  (lv_po_nxtb[l*SLV_KB_C_W+:SLV_KB_C_W])
      );

      // parent path and residuals follow two cycles behind the arrival
      always @(posedge clk) begin
        lv_arr_path_q[l] <= lv_in_path[l*SLV_PATH_W+:SLV_PATH_W];
        lv_arr_c_q[l] <= lv_in_c[l*SLV_KB_C_FLAT_W+:SLV_KB_C_FLAT_W];
      end
    end
  endgenerate

  // sorters and parent slots, two banks by vector
  wire [1:0] lv_head_valid;
  wire [2*SLV_PED_W-1:0] lv_head_key;
  wire [1:0] lv_bank_pop;
  wire [2*SLV_KB_SYMS_W-1:0] lv_bk_syms;
  wire [2*SLV_KB_KEYS_W-1:0] lv_bk_keys;
  wire [2*SLV_KB_LEFT_W-1:0] lv_bk_left;
  wire [2*SLV_KB_C_W-1:0] lv_bk_curb;
  wire [2*SLV_PATH_W-1:0] lv_bk_path;
  wire [2*SLV_KB_C_FLAT_W-1:0] lv_bk_c;
  wire [2*SLV_KB_TAG_W-1:0] lv_bk_tag;
  wire [2*SLV_KB_SYMS_W-1:0] lv_bk_list_syms;
  wire [2*SLV_KB_LIST_KEYS_W-1:0] lv_bk_list_keys;
  wire [2*SLV_KB_LEFT_W-1:0] lv_bk_list_left;
  /* verilator lint_off UNUSEDSIGNAL */
  // levels without ranked paths leave them unread
  wire [2*RANKS-1:0] lv_bk_rank_valid;
  wire [2*RANKS*SLV_PED_W-1:0] lv_bk_rank_ped;
  wire [2*RANKS*SLV_PAM_W-1:0] lv_bk_rank_sym;
  wire [2*RANKS*SLV_KB_C_W-1:0] lv_bk_rank_curb;
  wire [2*RANKS*SLV_PATH_W-1:0] lv_bk_rank_path;
  wire [2*RANKS*SLV_KB_C_FLAT_W-1:0] lv_bk_rank_c;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  // the last level has no next-level residual
  wire [SLV_KB_TAB_FLAT_W-1:0] lv_pop_rt;
  /* verilator lint_on UNUSEDSIGNAL */

  assign lv_pop_rt = (lv_pop_tpar ? lv_cst_rt[SLV_KB_TAB_FLAT_W+:SLV_KB_TAB_FLAT_W] : lv_cst_rt[0+:SLV_KB_TAB_FLAT_W]);

  genvar b;
  genvar m;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      reg [SLV_KB_SYMS_W-1:0] lv_syms_q[0:SLOTS-1];
      reg [SLV_KB_KEYS_W-1:0] lv_keys_q[0:SLOTS-1];
      reg [SLV_KB_LEFT_W-1:0] lv_left_q[0:SLOTS-1];
      reg [SLV_KB_C_W-1:0] lv_curb_q[0:SLOTS-1];
      reg [SLV_KB_C_W-1:0] lv_nxtb_q[0:SLOTS-1];
      reg [SLV_PATH_W-1:0] lv_path_q[0:SLOTS-1];
      reg [SLV_KB_C_FLAT_W-1:0] lv_c_q[0:SLOTS-1];
      wire [SLV_KB_TAG_W-1:0] lv_tag;
      wire [SLV_KB_C_W-1:0] lv_nxtb;
      wire [1:0] lv_ins_valid;
      wire [2*SLV_PED_W-1:0] lv_ins_key;
      wire [2*SLV_KB_TAG_W-1:0] lv_ins_tag;
      /* verilator lint_off UNUSEDSIGNAL */
      // the fill count is read by the bound checker only
      wire [3:0] lv_count;
      /* verilator lint_on UNUSEDSIGNAL */
      /* verilator lint_off UNUSEDSIGNAL */
      // entries behind the head are read at levels 4 to 7 only
      wire [RANKS-1:0] lv_srt_rank_valid;
      wire [RANKS*SLV_PED_W-1:0] lv_srt_rank_key;
      wire [RANKS*SLV_KB_TAG_W-1:0] lv_srt_rank_tag;
      /* verilator lint_on UNUSEDSIGNAL */
      integer w;
      integer k;
      reg [SLV_KB_SYMS_W-1:0] lv_rd_syms;
      reg [SLV_KB_KEYS_W-1:0] lv_rd_keys;
      reg [SLV_KB_LEFT_W-1:0] lv_rd_left;
      reg [SLV_KB_C_W-1:0] lv_rd_curb;
      reg [SLV_KB_C_W-1:0] lv_rd_nxtb;
      reg [SLV_PATH_W-1:0] lv_rd_path;
      reg [SLV_KB_C_FLAT_W-1:0] lv_rd_c;

      assign lv_bank_pop[b] = lv_pop_on & (lv_pop_bank == b) & lv_head_valid[b];
      assign lv_ins_valid[0] = lv_po_valid[0] & (lv_po_bank[0] == b);
      assign lv_ins_key[0+:SLV_PED_W] = lv_po_key0[0+:SLV_PED_W];
      assign lv_ins_tag[0+:SLV_KB_TAG_W] = lv_po_tag[0+:SLV_KB_TAG_W];
      if (LANES > 1) begin : g_pair
        assign lv_ins_valid[1] = lv_po_valid[1] & (lv_po_bank[1] == b);
        assign lv_ins_key[SLV_PED_W+:SLV_PED_W] = lv_po_key0[SLV_PED_W+:SLV_PED_W];
        assign lv_ins_tag[SLV_KB_TAG_W+:SLV_KB_TAG_W] = lv_po_tag[SLV_KB_TAG_W+:SLV_KB_TAG_W];
      end else begin : g_single
        assign lv_ins_valid[1] = 1'b0;
        assign lv_ins_key[SLV_PED_W+:SLV_PED_W] = {SLV_PED_W{1'b0}};
        assign lv_ins_tag[SLV_KB_TAG_W+:SLV_KB_TAG_W] = {SLV_KB_TAG_W{1'b0}};
      end

      // head slot read, a tag of 10 or more gives zeros
      always @(*) begin
        lv_rd_syms = {SLV_KB_SYMS_W{1'b0}};
        lv_rd_keys = {SLV_KB_KEYS_W{1'b0}};
        lv_rd_left = {SLV_KB_LEFT_W{1'b0}};
        lv_rd_curb = {SLV_KB_C_W{1'b0}};
        lv_rd_nxtb = {SLV_KB_C_W{1'b0}};
        lv_rd_path = {SLV_PATH_W{1'b0}};
        lv_rd_c = {SLV_KB_C_FLAT_W{1'b0}};
        for (k = 0; k < SLOTS; k = k + 1) begin
          if (lv_tag == k[SLV_KB_TAG_W-1:0]) begin
            lv_rd_syms = lv_syms_q[k];
            lv_rd_keys = lv_keys_q[k];
            lv_rd_left = lv_left_q[k];
            lv_rd_curb = lv_curb_q[k];
            lv_rd_nxtb = lv_nxtb_q[k];
            lv_rd_path = lv_path_q[k];
            lv_rd_c = lv_c_q[k];
          end
        end
      end

      slv_ped_sort u_sort (
          .clk          (clk),
          .rst_n        (rst_n),
          .ps_clear     (lv_po_start[0] & (lv_po_bank[0] == b)),
          .ps_ins_valid (lv_ins_valid),
          .ps_ins_key   (lv_ins_key),
          .ps_ins_tag   (lv_ins_tag),
          .ps_pop       (lv_bank_pop[b]),
          .ps_rep_valid (lv_rd_left != 0),
          .ps_rep_key   (lv_rd_keys[0+:SLV_PED_W]),
          .ps_rep_tag   (lv_tag),
          .ps_head_valid(lv_head_valid[b]),
          .ps_head_key  (lv_head_key[b*SLV_PED_W+:SLV_PED_W]),
          .ps_head_tag  (lv_tag),
          .ps_rank_valid(lv_srt_rank_valid),
          .ps_rank_key  (lv_srt_rank_key),
          .ps_rank_tag  (lv_srt_rank_tag),
          .ps_count     (lv_count)
      );

      // head slot of this bank
      assign lv_bk_syms[b*SLV_KB_SYMS_W+:SLV_KB_SYMS_W] = lv_rd_syms;
      assign lv_bk_keys[b*SLV_KB_KEYS_W+:SLV_KB_KEYS_W] = lv_rd_keys;
      assign lv_bk_left[b*SLV_KB_LEFT_W+:SLV_KB_LEFT_W] = lv_rd_left;
      assign lv_bk_curb[b*SLV_KB_C_W+:SLV_KB_C_W] = lv_rd_curb;
      assign lv_bk_path[b*SLV_PATH_W+:SLV_PATH_W] = lv_rd_path;
      assign lv_bk_c[b*SLV_KB_C_FLAT_W+:SLV_KB_C_FLAT_W] = lv_rd_c;
      assign lv_bk_tag[b*SLV_KB_TAG_W+:SLV_KB_TAG_W] = lv_tag;

      // unshifted copy of the child lists for the column-1 alternatives, because a pop shifts the slot
      if (KEEP_LIST) begin : g_list
        reg [SLV_KB_SYMS_W-1:0] lv_list_syms_q[0:SLOTS-1];
        reg [SLV_KB_LIST_KEYS_W-1:0] lv_list_keys_q[0:SLOTS-1];
        reg [SLV_KB_LEFT_W-1:0] lv_list_left_q[0:SLOTS-1];
        reg [SLV_KB_SYMS_W-1:0] lv_list_rd_syms;
        reg [SLV_KB_LIST_KEYS_W-1:0] lv_list_rd_keys;
        reg [SLV_KB_LEFT_W-1:0] lv_list_rd_left;
        integer u;
        integer n;

        always @(posedge clk) begin
          for (u = 0; u < LANES; u = u + 1) begin
            if (lv_po_valid[u] && lv_po_bank[u] == b) begin
              lv_list_syms_q[lv_po_tag[u*SLV_KB_TAG_W+:SLV_KB_TAG_W]] <= lv_po_syms[u*SLV_KB_SYMS_W+:SLV_KB_SYMS_W];
              lv_list_keys_q[lv_po_tag[u*SLV_KB_TAG_W+:SLV_KB_TAG_W]] <= {
                lv_po_keys[u*SLV_KB_KEYS_W+:SLV_KB_KEYS_W], lv_po_key0[u*SLV_PED_W+:SLV_PED_W]
              };
              lv_list_left_q[lv_po_tag[u*SLV_KB_TAG_W+:SLV_KB_TAG_W]] <= lv_po_left[u*SLV_KB_LEFT_W+:SLV_KB_LEFT_W];
            end
          end
        end

        always @(*) begin
          lv_list_rd_syms = {SLV_KB_SYMS_W{1'b0}};
          lv_list_rd_keys = {SLV_KB_LIST_KEYS_W{1'b0}};
          lv_list_rd_left = {SLV_KB_LEFT_W{1'b0}};
          for (n = 0; n < SLOTS; n = n + 1) begin
            if (lv_tag == n[SLV_KB_TAG_W-1:0]) begin
              lv_list_rd_syms = lv_list_syms_q[n];
              lv_list_rd_keys = lv_list_keys_q[n];
              lv_list_rd_left = lv_list_left_q[n];
            end
          end
        end

        assign lv_bk_list_syms[b*SLV_KB_SYMS_W+:SLV_KB_SYMS_W] = lv_list_rd_syms;
        assign lv_bk_list_keys[b*SLV_KB_LIST_KEYS_W+:SLV_KB_LIST_KEYS_W] = lv_list_rd_keys;
        assign lv_bk_list_left[b*SLV_KB_LEFT_W+:SLV_KB_LEFT_W] = lv_list_rd_left;
      end else begin : g_no_list
        assign lv_bk_list_syms[b*SLV_KB_SYMS_W+:SLV_KB_SYMS_W] = {SLV_KB_SYMS_W{1'b0}};
        assign lv_bk_list_keys[b*SLV_KB_LIST_KEYS_W+:SLV_KB_LIST_KEYS_W] = {SLV_KB_LIST_KEYS_W{1'b0}};
        assign lv_bk_list_left[b*SLV_KB_LEFT_W+:SLV_KB_LEFT_W] = {SLV_KB_LEFT_W{1'b0}};
      end

      // second and third entries and their parent slots, read in the last cycle before the refill
      if (RANKED) begin : g_rank_rd
        for (m = 0; m < RANKS; m = m + 1) begin : g_rank
          wire [SLV_KB_TAG_W-1:0] lv_rank_tag;
          reg [SLV_PAM_W-1:0] lv_rank_rd_sym;
          reg [SLV_KB_C_W-1:0] lv_rank_rd_curb;
          reg [SLV_PATH_W-1:0] lv_rank_rd_path;
          reg [SLV_KB_C_FLAT_W-1:0] lv_rank_rd_c;
          integer n;

          assign lv_rank_tag = lv_srt_rank_tag[m*SLV_KB_TAG_W+:SLV_KB_TAG_W];

          always @(*) begin
            lv_rank_rd_sym  = {SLV_PAM_W{1'b0}};
            lv_rank_rd_curb = {SLV_KB_C_W{1'b0}};
            lv_rank_rd_path = {SLV_PATH_W{1'b0}};
            lv_rank_rd_c    = {SLV_KB_C_FLAT_W{1'b0}};
            for (n = 0; n < SLOTS; n = n + 1) begin
              if (lv_rank_tag == n[SLV_KB_TAG_W-1:0]) begin
                lv_rank_rd_sym  = lv_syms_q[n][0+:SLV_PAM_W];
                lv_rank_rd_curb = lv_curb_q[n];
                lv_rank_rd_path = lv_path_q[n];
                lv_rank_rd_c    = lv_c_q[n];
              end
            end
          end

          assign lv_bk_rank_valid[b*RANKS+m] = lv_srt_rank_valid[m];
          assign lv_bk_rank_ped[(b*RANKS+m)*SLV_PED_W+:SLV_PED_W] = lv_srt_rank_key[m*SLV_PED_W+:SLV_PED_W];
          assign lv_bk_rank_sym[(b*RANKS+m)*SLV_PAM_W+:SLV_PAM_W] = lv_rank_rd_sym;
          assign lv_bk_rank_curb[(b*RANKS+m)*SLV_KB_C_W+:SLV_KB_C_W] = lv_rank_rd_curb;
          assign lv_bk_rank_path[(b*RANKS+m)*SLV_PATH_W+:SLV_PATH_W] = lv_rank_rd_path;
          assign lv_bk_rank_c[(b*RANKS+m)*SLV_KB_C_FLAT_W+:SLV_KB_C_FLAT_W] = lv_rank_rd_c;
        end
      end else begin : g_no_rank_rd
        assign lv_bk_rank_valid[b*RANKS+:RANKS] = {RANKS{1'b0}};
        assign lv_bk_rank_ped[b*RANKS*SLV_PED_W+:RANKS*SLV_PED_W] = {(RANKS * SLV_PED_W) {1'b0}};
        assign lv_bk_rank_sym[b*RANKS*SLV_PAM_W+:RANKS*SLV_PAM_W] = {(RANKS * SLV_PAM_W) {1'b0}};
        assign lv_bk_rank_curb[b*RANKS*SLV_KB_C_W+:RANKS*SLV_KB_C_W] = {(RANKS * SLV_KB_C_W) {1'b0}};
        assign lv_bk_rank_path[b*RANKS*SLV_PATH_W+:RANKS*SLV_PATH_W] = {(RANKS * SLV_PATH_W) {1'b0}};
        assign lv_bk_rank_c[b*RANKS*SLV_KB_C_FLAT_W+:RANKS*SLV_KB_C_FLAT_W] = {(RANKS * SLV_KB_C_FLAT_W) {1'b0}};
      end

      if (COL > 0) begin : g_nxtb
        assign lv_nxtb = kb_sub_sym(
            lv_rd_c[(COL-1)*SLV_KB_C_W+:SLV_KB_C_W], lv_rd_syms[2*SLV_PAM_W+:SLV_PAM_W], lv_pop_rt
        );
      end else begin : g_no_nxtb
        assign lv_nxtb = {SLV_KB_C_W{1'b0}};
      end

      // writes from the first-child stage, advance on a pop
      always @(posedge clk) begin
        for (w = 0; w < LANES; w = w + 1) begin
          if (lv_po_valid[w] && lv_po_bank[w] == b) begin
            lv_syms_q[lv_po_tag[w*SLV_KB_TAG_W+:SLV_KB_TAG_W]] <= lv_po_syms[w*SLV_KB_SYMS_W+:SLV_KB_SYMS_W];
            lv_keys_q[lv_po_tag[w*SLV_KB_TAG_W+:SLV_KB_TAG_W]] <= lv_po_keys[w*SLV_KB_KEYS_W+:SLV_KB_KEYS_W];
            lv_left_q[lv_po_tag[w*SLV_KB_TAG_W+:SLV_KB_TAG_W]] <= lv_po_left[w*SLV_KB_LEFT_W+:SLV_KB_LEFT_W];
            lv_curb_q[lv_po_tag[w*SLV_KB_TAG_W+:SLV_KB_TAG_W]] <= lv_po_curb[w*SLV_KB_C_W+:SLV_KB_C_W];
            lv_nxtb_q[lv_po_tag[w*SLV_KB_TAG_W+:SLV_KB_TAG_W]] <= lv_po_nxtb[w*SLV_KB_C_W+:SLV_KB_C_W];
            lv_path_q[lv_po_tag[w*SLV_KB_TAG_W+:SLV_KB_TAG_W]] <= lv_arr_path_q[w];
            lv_c_q[lv_po_tag[w*SLV_KB_TAG_W+:SLV_KB_TAG_W]] <= lv_arr_c_q[w];
          end
        end
        if (lv_bank_pop[b]) begin
          lv_syms_q[lv_tag] <= {{SLV_PAM_W{1'b0}}, lv_rd_syms[SLV_KB_SYMS_W-1:SLV_PAM_W]};
          lv_keys_q[lv_tag] <= {{SLV_PED_W{1'b0}}, lv_rd_keys[SLV_KB_KEYS_W-1:SLV_PED_W]};
          lv_left_q[lv_tag] <= lv_rd_left - 1'b1;
          lv_curb_q[lv_tag] <= lv_rd_nxtb;
          lv_nxtb_q[lv_tag] <= lv_nxtb;
        end
      end
    end
  endgenerate

  // survivor and discarded-path heads
  wire [SLV_PAM_W-1:0] lv_pop_sym;
  wire [SLV_PATH_W-1:0] lv_pop_path;
  wire [SLV_KB_C_FLAT_W-1:0] lv_pop_c;
  wire [SLV_PAM_W-1:0] lv_dsc_sym;
  wire [SLV_PATH_W-1:0] lv_dsc_path;
  wire [SLV_KB_C_FLAT_W-1:0] lv_dsc_c;

  assign lv_pop_valid = lv_pop_on & lv_head_valid[lv_pop_bank];
  assign lv_pop_ped = (lv_pop_bank ? lv_head_key[SLV_PED_W+:SLV_PED_W] : lv_head_key[0+:SLV_PED_W]);
  assign lv_pop_b = (lv_pop_bank ? lv_bk_curb[SLV_KB_C_W+:SLV_KB_C_W] : lv_bk_curb[0+:SLV_KB_C_W]);
  assign lv_pop_sym = (lv_pop_bank ? lv_bk_syms[SLV_KB_SYMS_W+:SLV_PAM_W] : lv_bk_syms[0+:SLV_PAM_W]);
  assign lv_pop_path = (lv_pop_bank ? lv_bk_path[SLV_PATH_W+:SLV_PATH_W] : lv_bk_path[0+:SLV_PATH_W]);
  assign lv_pop_c = (lv_pop_bank ? lv_bk_c[SLV_KB_C_FLAT_W+:SLV_KB_C_FLAT_W] : lv_bk_c[0+:SLV_KB_C_FLAT_W]);
  assign lv_dsc_valid = lv_dsc_on & lv_head_valid[lv_dsc_bank];
  assign lv_dsc_ped = (lv_dsc_bank ? lv_head_key[SLV_PED_W+:SLV_PED_W] : lv_head_key[0+:SLV_PED_W]);
  assign lv_dsc_b = (lv_dsc_bank ? lv_bk_curb[SLV_KB_C_W+:SLV_KB_C_W] : lv_bk_curb[0+:SLV_KB_C_W]);
  assign lv_dsc_sym = (lv_dsc_bank ? lv_bk_syms[SLV_KB_SYMS_W+:SLV_PAM_W] : lv_bk_syms[0+:SLV_PAM_W]);
  assign lv_dsc_path = (lv_dsc_bank ? lv_bk_path[SLV_PATH_W+:SLV_PATH_W] : lv_bk_path[0+:SLV_PATH_W]);
  assign lv_dsc_c = (lv_dsc_bank ? lv_bk_c[SLV_KB_C_FLAT_W+:SLV_KB_C_FLAT_W] : lv_bk_c[0+:SLV_KB_C_FLAT_W]);
  assign lv_head_syms = (lv_pop_bank ? lv_bk_syms[SLV_KB_SYMS_W+:SLV_KB_SYMS_W] : lv_bk_syms[0+:SLV_KB_SYMS_W]);
  assign lv_head_keys = (lv_pop_bank ? lv_bk_keys[SLV_KB_KEYS_W+:SLV_KB_KEYS_W] : lv_bk_keys[0+:SLV_KB_KEYS_W]);
  assign lv_head_left = (lv_pop_bank ? lv_bk_left[SLV_KB_LEFT_W+:SLV_KB_LEFT_W] : lv_bk_left[0+:SLV_KB_LEFT_W]);
  assign lv_head_tag = (lv_pop_bank ? lv_bk_tag[SLV_KB_TAG_W+:SLV_KB_TAG_W] : lv_bk_tag[0+:SLV_KB_TAG_W]);
  assign lv_head_c0 = lv_pop_c[0+:SLV_KB_C_W];
  assign lv_list_syms = (lv_pop_bank ? lv_bk_list_syms[SLV_KB_SYMS_W+:SLV_KB_SYMS_W] : lv_bk_list_syms[0+:SLV_KB_SYMS_W]);
  assign lv_list_keys = (lv_pop_bank ? lv_bk_list_keys[SLV_KB_LIST_KEYS_W+:SLV_KB_LIST_KEYS_W] : lv_bk_list_keys[0+:SLV_KB_LIST_KEYS_W]);
  assign lv_list_left = (lv_pop_bank ? lv_bk_list_left[SLV_KB_LEFT_W+:SLV_KB_LEFT_W] : lv_bk_list_left[0+:SLV_KB_LEFT_W]);

  // ranked discarded paths of the bank that finished its pops
  generate
    if (RANKED) begin : g_rank_hold
      wire [RANKS-1:0] lv_dsc_rank_valid;
      wire [RANKS*SLV_PED_W-1:0] lv_dsc_rank_ped;
      wire [RANKS*SLV_KB_C_W-1:0] lv_dsc_rank_b;

      assign lv_dsc_rank_valid = {RANKS{lv_dsc_on}} & (lv_dsc_bank ? lv_bk_rank_valid[RANKS+:RANKS] : lv_bk_rank_valid[0+:RANKS]);
      assign lv_dsc_rank_ped = (lv_dsc_bank ? lv_bk_rank_ped[RANKS*SLV_PED_W+:RANKS*SLV_PED_W] : lv_bk_rank_ped[0+:RANKS*SLV_PED_W]);
      assign lv_dsc_rank_b = (lv_dsc_bank ? lv_bk_rank_curb[RANKS*SLV_KB_C_W+:RANKS*SLV_KB_C_W] : lv_bk_rank_curb[0+:RANKS*SLV_KB_C_W]);
      assign lv_rank_now_valid = lv_dsc_rank_valid[0];
      assign lv_rank_now_ped = lv_dsc_rank_ped[0+:SLV_PED_W];
      assign lv_rank_now_b = lv_dsc_rank_b[0+:SLV_KB_C_W];

      slv_kbest_rank #(
          .COL(COL)
      ) u_rank (
          .clk(clk),
          .rst_n(rst_n),
          .rk_load(lv_dsc_on),
          .rk_valid(lv_dsc_rank_valid),
          .rk_ped(lv_dsc_rank_ped),
          .rk_b(lv_dsc_rank_b),
          .rk_sym  ((lv_dsc_bank ? lv_bk_rank_sym[RANKS*SLV_PAM_W+:RANKS*SLV_PAM_W] : lv_bk_rank_sym[0+:RANKS*SLV_PAM_W])),
          .rk_path ((lv_dsc_bank ? lv_bk_rank_path[RANKS*SLV_PATH_W+:RANKS*SLV_PATH_W] : lv_bk_rank_path[0+:RANKS*SLV_PATH_W])),
          .rk_c    ((lv_dsc_bank ? lv_bk_rank_c[RANKS*SLV_KB_C_FLAT_W+:RANKS*SLV_KB_C_FLAT_W] : lv_bk_rank_c[0+:RANKS*SLV_KB_C_FLAT_W])),
          .rk_r((lv_dsc_tpar ? lv_cst_r[SLV_R_FLAT_W+:SLV_R_FLAT_W] : lv_cst_r[0+:SLV_R_FLAT_W])),
          .ro_valid(lv_rank_valid),
          .ro_ped(lv_rank_ped),
          .ro_b(lv_rank_b),
          .ro_path(lv_rank_path),
          .ro_c(lv_rank_c)
      );
    end else begin : g_no_rank_hold
      assign lv_rank_now_valid = 1'b0;
      assign lv_rank_now_ped = {SLV_PED_W{1'b0}};
      assign lv_rank_now_b = {SLV_KB_C_W{1'b0}};
      assign lv_rank_valid = {RANKS{1'b0}};
      assign lv_rank_ped = {(RANKS * SLV_PED_W) {1'b0}};
      assign lv_rank_b = {(RANKS * SLV_KB_C_W) {1'b0}};
      assign lv_rank_path = {(RANKS * SLV_PATH_W) {1'b0}};
      assign lv_rank_c = {(RANKS * SLV_KB_C_FLAT_W) {1'b0}};
    end
  endgenerate

  // announced paths, captured at the pop
  reg lv_sel_valid_q;
  reg [SLV_PED_W-1:0] lv_sel_ped_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // the last level has no rows below
  reg [SLV_PAM_W-1:0] lv_sel_sym_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [SLV_PATH_W-1:0] lv_sel_path_q;
  reg [SLV_KB_C_FLAT_W-1:0] lv_sel_c_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // one column of R is used per level
  reg [SLV_R_FLAT_W-1:0] lv_sel_r_q;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  // the last level has no rows below
  reg [SLV_PAM_W-1:0] lv_dsel_sym_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [SLV_PATH_W-1:0] lv_dsel_path_q;
  reg [SLV_KB_C_FLAT_W-1:0] lv_dsel_c_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // one column of R is used per level
  reg [SLV_R_FLAT_W-1:0] lv_dsel_r_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lv_sel_valid_q <= 1'b0;
    end else begin
      lv_sel_valid_q <= lv_pop_valid;
    end
  end

  always @(posedge clk) begin
    lv_sel_ped_q <= lv_pop_ped;
    lv_sel_sym_q <= lv_pop_sym;
    lv_sel_path_q <= kb_path_set(lv_pop_path, lv_pop_sym, COL);
    lv_sel_c_q <= lv_pop_c;
    lv_sel_r_q <= (lv_pop_tpar ? lv_cst_r[SLV_R_FLAT_W+:SLV_R_FLAT_W] : lv_cst_r[0+:SLV_R_FLAT_W]);
    lv_dsel_sym_q <= lv_dsc_sym;
    lv_dsel_path_q <= kb_path_set(lv_dsc_path, lv_dsc_sym, COL);
    lv_dsel_c_q <= lv_dsc_c;
    lv_dsel_r_q <= (lv_dsc_tpar ? lv_cst_r[SLV_R_FLAT_W+:SLV_R_FLAT_W] : lv_cst_r[0+:SLV_R_FLAT_W]);
  end

  assign lv_sel_valid = lv_sel_valid_q;
  assign lv_sel_ped   = lv_sel_ped_q;
  assign lv_sel_path  = lv_sel_path_q;

  // interference of the new symbol on the rows below
  reg [SLV_PATH_W-1:0] lv_upd_path_q;
  reg [SLV_KB_C_FLAT_W-1:0] lv_upd_c_q;
  reg [SLV_PATH_W-1:0] lv_dupd_path_q;
  reg [SLV_KB_C_FLAT_W-1:0] lv_dupd_c_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // one column of R is used per level
  wire [SLV_R_FLAT_W-1:0] lv_sel_r;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  // one column of R is used per level
  wire [SLV_R_FLAT_W-1:0] lv_dsel_r;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLV_KB_C_FLAT_W-1:0] lv_upd_c_next;
  wire [SLV_KB_C_FLAT_W-1:0] lv_dupd_c_next;

  assign lv_sel_r  = lv_sel_r_q;
  assign lv_dsel_r = lv_dsel_r_q;

  genvar i;
  generate
    for (i = 0; i < SLV_REAL_LEVELS; i = i + 1) begin : g_row
      if (i < COL) begin : g_upd
        assign lv_upd_c_next[i*SLV_KB_C_W+:SLV_KB_C_W] = kb_sub_mul(
            lv_sel_c_q[i*SLV_KB_C_W+:SLV_KB_C_W], lv_sel_r[(i*SLV_REAL_LEVELS+COL)*SLV_R_W+:SLV_R_W], lv_sel_sym_q
        );
        assign lv_dupd_c_next[i*SLV_KB_C_W+:SLV_KB_C_W] = kb_sub_mul(
            lv_dsel_c_q[i*SLV_KB_C_W+:SLV_KB_C_W],
            lv_dsel_r[(i*SLV_REAL_LEVELS+COL)*SLV_R_W+:SLV_R_W],
            lv_dsel_sym_q
        );
      end else begin : g_keep
        assign lv_upd_c_next[i*SLV_KB_C_W+:SLV_KB_C_W]  = lv_sel_c_q[i*SLV_KB_C_W+:SLV_KB_C_W];
        assign lv_dupd_c_next[i*SLV_KB_C_W+:SLV_KB_C_W] = lv_dsel_c_q[i*SLV_KB_C_W+:SLV_KB_C_W];
      end
    end
  endgenerate

  always @(posedge clk) begin
    lv_upd_path_q <= lv_sel_path_q;
    lv_upd_c_q <= lv_upd_c_next;
    lv_dupd_path_q <= lv_dsel_path_q;
    lv_dupd_c_q <= lv_dupd_c_next;
  end

  assign lv_upd_path = lv_upd_path_q;
  assign lv_upd_c = lv_upd_c_q;
  assign lv_dupd_path = lv_dupd_path_q;
  assign lv_dupd_c = lv_dupd_c_q;

endmodule
