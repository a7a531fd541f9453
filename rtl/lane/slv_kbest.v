module slv_kbest (
    clk,
    rst_n,
    kb_in_valid,
    kb_in_first,
    kb_in_r,
    kb_in_z,
    kb_in_layers,
    kb_in_mod,
    kb_cand_start,
    kb_cand_valid,
    kb_cand_path,
    kb_cand_ped
);

  `include "slv_params.vh"
  `define SLV_KB_FUNCTIONS
  `include "slv_kbest.vh"
  `undef SLV_KB_FUNCTIONS

  localparam TLF = SLV_KB_TL_FIELDS;
  localparam ROOT_SPAN = SLV_KB_ROOT_DISC + 1;
  localparam WIN_LOAD = SLV_KB_LAT - 1;
  localparam RANKS = SLV_KB_RANKS;
  localparam RANK_TOP = SLV_KB_RANK_LEVEL_LO - 1;

  input wire clk;
  input wire rst_n;
  input wire kb_in_valid;
  input wire kb_in_first;
  input wire [SLV_R_FLAT_W-1:0] kb_in_r;
  input wire [SLV_Z_VEC_W-1:0] kb_in_z;
  input wire [SLV_LAYERS_W-1:0] kb_in_layers;
  input wire [SLV_MOD_W-1:0] kb_in_mod;
  output wire kb_cand_start;
  output wire [SLV_KB_CAND_LANES-1:0] kb_cand_valid;
  output wire [SLV_KB_CAND_PATH_W-1:0] kb_cand_path;
  output wire [SLV_KB_CAND_PED_W-1:0] kb_cand_ped;

  // vector schedule: valid, first, sorter bank and tile parity per cycle since entry
  reg kb_bank_q;
  reg kb_tpar_q;
  wire kb_tpar_cur;
  wire [TLF-1:0] kb_tl_cur;
  reg [TLF-1:0] kb_tl_q[1:SLV_KB_TL_LEN-1];
  wire [SLV_KB_TL_LEN*TLF-1:0] kb_tl;

  assign kb_tpar_cur = kb_in_first ? ~kb_tpar_q : kb_tpar_q;
  assign kb_tl_cur = {kb_tpar_cur, kb_bank_q, kb_in_first & kb_in_valid, kb_in_valid};
  assign kb_tl[0+:TLF] = kb_tl_cur;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kb_bank_q <= 1'b0;
      kb_tpar_q <= 1'b0;
    end else if (kb_in_valid) begin
      kb_bank_q <= ~kb_bank_q;
      kb_tpar_q <= kb_tpar_cur;
    end
  end

  integer s;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 1; s < SLV_KB_TL_LEN; s = s + 1) begin
        kb_tl_q[s] <= {TLF{1'b0}};
      end
    end else begin
      kb_tl_q[1] <= kb_tl_cur;
      for (s = 2; s < SLV_KB_TL_LEN; s = s + 1) begin
        kb_tl_q[s] <= kb_tl_q[s-1];
      end
    end
  end

  genvar t;
  generate
    for (t = 1; t < SLV_KB_TL_LEN; t = t + 1) begin : g_tl
      assign kb_tl[t*TLF+:TLF] = kb_tl_q[t];
    end
  endgenerate

  // root
  wire [1:0] kb_rt_pop_valid;
  wire [2*SLV_PED_W-1:0] kb_rt_pop_ped;
  wire [2*SLV_KB_C_W-1:0] kb_rt_pop_b;
  wire kb_rt_dsc_valid;
  wire [SLV_PED_W-1:0] kb_rt_dsc_ped;
  wire [SLV_KB_C_W-1:0] kb_rt_dsc_b;
  wire [2*SLV_PATH_W-1:0] kb_rt_upd_path;
  wire [2*SLV_KB_C_FLAT_W-1:0] kb_rt_upd_c;
  wire [SLV_PATH_W-1:0] kb_rt_dupd_path;
  wire [SLV_KB_C_FLAT_W-1:0] kb_rt_dupd_c;

  // per level, index by level number
  wire [2*SLV_R_FLAT_W-1:0] kb_cst_r[1:8];
  wire [2*SLV_KB_TAB_FLAT_W-1:0] kb_cst_dt[1:7];
  wire [2*SLV_LAYERS_W-1:0] kb_cst_layers[1:8];
  wire [2*SLV_MOD_W-1:0] kb_cst_mod[1:8];
  wire kb_pop_valid[1:7];
  wire [SLV_PED_W-1:0] kb_pop_ped[1:7];
  wire [SLV_KB_C_W-1:0] kb_pop_b[1:7];
  wire kb_dsc_valid[1:7];
  wire [SLV_PED_W-1:0] kb_dsc_ped[1:7];
  wire [SLV_KB_C_W-1:0] kb_dsc_b[1:7];
  wire kb_sel_valid[1:7];
  wire [SLV_PED_W-1:0] kb_sel_ped[1:7];
  wire [SLV_PATH_W-1:0] kb_sel_path[1:7];
  wire [SLV_PATH_W-1:0] kb_upd_path[1:7];
  wire [SLV_KB_C_FLAT_W-1:0] kb_upd_c[1:7];
  wire [SLV_PATH_W-1:0] kb_dupd_path[1:7];
  wire [SLV_KB_C_FLAT_W-1:0] kb_dupd_c[1:7];
  /* verilator lint_off UNUSEDSIGNAL */
  // level 4 hands over its first ranked path as it is read, every other ranked path leaves the held registers
  wire kb_rank_now_valid[1:7];
  wire [SLV_PED_W-1:0] kb_rank_now_ped[1:7];
  wire [SLV_KB_C_W-1:0] kb_rank_now_b[1:7];
  wire [RANKS-1:0] kb_rank_valid[1:7];
  wire [RANKS*SLV_PED_W-1:0] kb_rank_ped[1:7];
  wire [RANKS*SLV_KB_C_W-1:0] kb_rank_b[1:7];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RANKS*SLV_PATH_W-1:0] kb_rank_path[1:7];
  wire [RANKS*SLV_KB_C_FLAT_W-1:0] kb_rank_c[1:7];
  wire [SLV_KB_SYMS_W-1:0] kb_head_syms[1:7];
  wire [SLV_KB_KEYS_W-1:0] kb_head_keys[1:7];
  wire [SLV_KB_LEFT_W-1:0] kb_head_left[1:7];
  wire [SLV_KB_TAG_W-1:0] kb_head_tag[1:7];
  wire [SLV_KB_C_W-1:0] kb_head_c0[1:7];
  wire [SLV_KB_SYMS_W-1:0] kb_list_syms[1:7];
  wire [SLV_KB_LIST_KEYS_W-1:0] kb_list_keys[1:7];
  wire [SLV_KB_LEFT_W-1:0] kb_list_left[1:7];

  slv_kbest_root u_root (
      .clk          (clk),
      .rst_n        (rst_n),
      .rt_tl        (kb_tl[0+:ROOT_SPAN*TLF]),
      .rt_in_r      (kb_in_r),
      .rt_in_z      (kb_in_z),
      .rt_in_layers (kb_in_layers),
      .rt_in_mod    (kb_in_mod),
      .rt_pop_valid (kb_rt_pop_valid),
      .rt_pop_ped   (kb_rt_pop_ped),
      .rt_pop_b     (kb_rt_pop_b),
      .rt_dsc_valid (kb_rt_dsc_valid),
      .rt_dsc_ped   (kb_rt_dsc_ped),
      .rt_dsc_b     (kb_rt_dsc_b),
      .rt_upd_path  (kb_rt_upd_path),
      .rt_upd_c     (kb_rt_upd_c),
      .rt_dupd_path (kb_rt_dupd_path),
      .rt_dupd_c    (kb_rt_dupd_c),
      .rt_cst_r     (kb_cst_r[8]),
      .rt_cst_layers(kb_cst_layers[8]),
      .rt_cst_mod   (kb_cst_mod[8])
  );

  // levels 7 to 1, level 7 takes the root's children in pairs
  genvar l;
  generate
    for (l = 1; l < SLV_REAL_LEVELS; l = l + 1) begin : g_level
      localparam A0 = (l == 7) ? SLV_KB_PAIR_A0 : SLV_KB_L6_A0 + (6 - l) * SLV_KB_LEVEL_PERIOD;
      localparam LANES = (l == 7) ? 2 : 1;
      wire [LANES-1:0] kb_lv_in_valid;
      wire [LANES*SLV_PED_W-1:0] kb_lv_in_ped;
      wire [LANES*SLV_KB_C_W-1:0] kb_lv_in_b;
      wire [LANES*SLV_PATH_W-1:0] kb_lv_in_path;
      wire [LANES*SLV_KB_C_FLAT_W-1:0] kb_lv_in_c;

      if (l == 7) begin : g_from_root
        assign kb_lv_in_valid = kb_rt_pop_valid;
        assign kb_lv_in_ped = kb_rt_pop_ped;
        assign kb_lv_in_b = kb_rt_pop_b;
        assign kb_lv_in_path = kb_rt_upd_path;
        assign kb_lv_in_c = kb_rt_upd_c;
      end else begin : g_from_level
        assign kb_lv_in_valid = kb_pop_valid[l+1];
        assign kb_lv_in_ped = kb_pop_ped[l+1];
        assign kb_lv_in_b = kb_pop_b[l+1];
        assign kb_lv_in_path = kb_upd_path[l+1];
        assign kb_lv_in_c = kb_upd_c[l+1];
      end

      slv_kbest_level #(
          .LEVEL(l),
          .LANES(LANES)
      ) u_level (
          .clk              (clk),
          .rst_n            (rst_n),
          .lv_tl            (kb_tl[(A0-2)*TLF+:SLV_KB_SLICE*TLF]),
          .lv_up_r          (kb_cst_r[l+1]),
          .lv_up_layers     (kb_cst_layers[l+1]),
          .lv_up_mod        (kb_cst_mod[l+1]),
          .lv_in_valid      (kb_lv_in_valid),
          .lv_in_ped        (kb_lv_in_ped),
          .lv_in_b          (kb_lv_in_b),
          .lv_in_path       (kb_lv_in_path),
          .lv_in_c          (kb_lv_in_c),
          .lv_pop_valid     (kb_pop_valid[l]),
          .lv_pop_ped       (kb_pop_ped[l]),
          .lv_pop_b         (kb_pop_b[l]),
          .lv_dsc_valid     (kb_dsc_valid[l]),
          .lv_dsc_ped       (kb_dsc_ped[l]),
          .lv_dsc_b         (kb_dsc_b[l]),
          .lv_sel_valid     (kb_sel_valid[l]),
          .lv_sel_ped       (kb_sel_ped[l]),
          .lv_sel_path      (kb_sel_path[l]),
          .lv_upd_path      (kb_upd_path[l]),
          .lv_upd_c         (kb_upd_c[l]),
          .lv_dupd_path     (kb_dupd_path[l]),
          .lv_dupd_c        (kb_dupd_c[l]),
          .lv_rank_now_valid(kb_rank_now_valid[l]),
          .lv_rank_now_ped  (kb_rank_now_ped[l]),
          .lv_rank_now_b    (kb_rank_now_b[l]),
          .lv_rank_valid    (kb_rank_valid[l]),
          .lv_rank_ped      (kb_rank_ped[l]),
          .lv_rank_b        (kb_rank_b[l]),
          .lv_rank_path     (kb_rank_path[l]),
          .lv_rank_c        (kb_rank_c[l]),
          .lv_head_syms     (kb_head_syms[l]),
          .lv_head_keys     (kb_head_keys[l]),
          .lv_head_left     (kb_head_left[l]),
          .lv_head_tag      (kb_head_tag[l]),
          .lv_head_c0       (kb_head_c0[l]),
          .lv_list_syms     (kb_list_syms[l]),
          .lv_list_keys     (kb_list_keys[l]),
          .lv_list_left     (kb_list_left[l]),
          .lv_cst_r         (kb_cst_r[l]),
          .lv_cst_dt        (kb_cst_dt[l]),
          .lv_cst_layers    (kb_cst_layers[l]),
          .lv_cst_mod       (kb_cst_mod[l])
      );
    end
  endgenerate

  // completion of the best discarded path of every level above the last
  wire kb_co_valid[1:7];
  wire kb_co_rank[1:7];
  wire [SLV_PED_W-1:0] kb_co_ped[1:7];
  wire [SLV_KB_C_W-1:0] kb_co_b[1:7];
  wire [SLV_PATH_W-1:0] kb_co_path[1:7];
  wire [SLV_KB_C_FLAT_W-1:0] kb_co_c[1:7];

  // ranked paths leaving the shared stages, tapped from the delay line below them
  wire kb_tap_valid;
  wire [SLV_PED_W-1:0] kb_tap_ped;
  wire [SLV_KB_C_W-1:0] kb_tap_b;
  wire [SLV_PATH_W-1:0] kb_tap_path;
  wire [SLV_KB_C_FLAT_W-1:0] kb_tap_c;

  generate
    for (l = 1; l < SLV_REAL_LEVELS; l = l + 1) begin : g_compl
      localparam T0 = SLV_KB_ROOT_DISC + (7 - l) * SLV_KB_LEVEL_PERIOD;
      localparam SHARED = (l >= SLV_KB_RANK_LEVEL_LO) && (l < SLV_KB_RANK_LEVEL_HI);
      localparam RANK_T = T0 + l;
      wire kb_src_valid;
      wire [SLV_PED_W-1:0] kb_src_ped;
      wire [SLV_KB_C_W-1:0] kb_src_b;
      wire [SLV_PATH_W-1:0] kb_src_path;
      wire [SLV_KB_C_FLAT_W-1:0] kb_src_c;
      /* verilator lint_off UNUSEDSIGNAL */
      // the path from the root needs no merge
      reg [1:0] kb_src_valid_d;
      /* verilator lint_on UNUSEDSIGNAL */
      reg kb_cp_tpar_d;
      reg kb_cp_tpar;
      wire kb_cp_valid;
      wire kb_cp_rank;
      wire [SLV_PED_W-1:0] kb_cp_ped;
      wire [SLV_KB_C_W-1:0] kb_cp_b;
      wire [SLV_PATH_W-1:0] kb_cp_path;
      wire [SLV_KB_C_FLAT_W-1:0] kb_cp_c;
      reg [SLV_KB_COMPL_LAT-1:0] kb_cp_rank_d;
      integer k;

      if (l == 7) begin : g_from_root
        assign kb_src_valid = kb_rt_dsc_valid;
        assign kb_src_ped = kb_rt_dsc_ped;
        assign kb_src_b = kb_rt_dsc_b;
        assign kb_src_path = kb_rt_dupd_path;
        assign kb_src_c = kb_rt_dupd_c;
      end else begin : g_from_level
        assign kb_src_valid = kb_dsc_valid[l+1];
        assign kb_src_ped = kb_dsc_ped[l+1];
        assign kb_src_b = kb_dsc_b[l+1];
        assign kb_src_path = kb_dupd_path[l+1];
        assign kb_src_c = kb_dupd_c[l+1];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          kb_src_valid_d <= 2'b00;
          kb_cp_rank_d   <= {SLV_KB_COMPL_LAT{1'b0}};
        end else begin
          kb_src_valid_d <= {kb_src_valid_d[0], kb_src_valid};
          kb_cp_rank_d   <= {kb_cp_rank_d[SLV_KB_COMPL_LAT-2:0], kb_cp_valid & kb_cp_rank};
        end
      end

      // tile parity of the vector in the completion slot, decoded a cycle ahead to keep the schedule
      // taps off the table select
      always @(*) begin
        kb_cp_tpar_d = 1'b0;
        for (k = 0; k < SLV_VEC_PERIOD; k = k + 1) begin
          if (kb_tl[(T0-1+k)*TLF]) begin
            kb_cp_tpar_d = kb_tl[(T0-1+k)*TLF+3];
          end
        end
      end

      always @(posedge clk) begin
        kb_cp_tpar <= kb_cp_tpar_d;
      end

      if (l == 7) begin : g_first
        assign kb_cp_valid = kb_src_valid;
        assign kb_cp_rank = 1'b0;
        assign kb_cp_ped = kb_src_ped;
        assign kb_cp_b = kb_src_b;
        assign kb_cp_path = kb_src_path;
        assign kb_cp_c = kb_src_c;
      end else begin : g_merge
        // the path from the level above joins the delayed stream in a free slot
        reg [SLV_KB_COMPL_DLY-1:0] kb_dl_valid;
        reg [SLV_KB_COMPL_DLY-1:0] kb_dl_rank;
        reg [SLV_PED_W-1:0] kb_dl_ped[0:SLV_KB_COMPL_DLY-1];
        reg [SLV_KB_C_W-1:0] kb_dl_b[0:SLV_KB_COMPL_DLY-1];
        reg [SLV_PATH_W-1:0] kb_dl_path[0:SLV_KB_COMPL_DLY+1];
        reg [SLV_KB_C_FLAT_W-1:0] kb_dl_c[0:SLV_KB_COMPL_DLY+1];
        wire kb_dl_take;
        wire kb_pick0;
        wire kb_pick1;
        reg [1:0] kb_pick0_d;
        reg [1:0] kb_pick1_d;
        wire kb_other_valid;
        wire [SLV_PED_W-1:0] kb_other_ped;
        wire [SLV_KB_C_W-1:0] kb_other_b;
        wire [SLV_PATH_W-1:0] kb_other_path;
        wire [SLV_KB_C_FLAT_W-1:0] kb_other_c;
        integer d;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            kb_dl_valid <= {SLV_KB_COMPL_DLY{1'b0}};
            kb_dl_rank  <= {SLV_KB_COMPL_DLY{1'b0}};
            kb_pick0_d  <= 2'b00;
            kb_pick1_d  <= 2'b00;
          end else begin
            kb_dl_valid <= {kb_dl_valid[SLV_KB_COMPL_DLY-2:0], kb_co_valid[l+1]};
            kb_dl_rank  <= {kb_dl_rank[SLV_KB_COMPL_DLY-2:0], kb_co_rank[l+1]};
            kb_pick0_d  <= {kb_pick0_d[0], kb_pick0};
            kb_pick1_d  <= {kb_pick1_d[0], kb_pick1};
          end
        end

        always @(posedge clk) begin
          kb_dl_ped[0] <= kb_co_ped[l+1];
          kb_dl_b[0] <= kb_co_b[l+1];
          kb_dl_path[0] <= kb_co_path[l+1];
          kb_dl_c[0] <= kb_co_c[l+1];
          for (d = 1; d < SLV_KB_COMPL_DLY; d = d + 1) begin
            kb_dl_ped[d] <= kb_dl_ped[d-1];
            kb_dl_b[d]   <= kb_dl_b[d-1];
          end
          for (d = 1; d < SLV_KB_COMPL_DLY + 2; d = d + 1) begin
            kb_dl_path[d] <= kb_dl_path[d-1];
            kb_dl_c[d] <= kb_dl_c[d-1];
          end
        end

        // ranked paths of the level above enter in two slots that its own stream leaves free
        if (SHARED) begin : g_shared
          assign kb_pick0 = kb_tl[RANK_T*TLF];
          assign kb_pick1 = kb_tl[(RANK_T+1)*TLF];
        end else begin : g_plain
          assign kb_pick0 = 1'b0;
          assign kb_pick1 = 1'b0;
        end

        // ranked paths in the stream are kept below the shared stages and leave by the tap
        assign kb_dl_take = kb_dl_valid[SLV_KB_COMPL_DLY-1] & (SHARED || !kb_dl_rank[SLV_KB_COMPL_DLY-1]);

        if (l == RANK_TOP) begin : g_tap
          assign kb_tap_valid = kb_dl_valid[SLV_KB_RANK_TAP-1] & kb_dl_rank[SLV_KB_RANK_TAP-1];
          assign kb_tap_ped = kb_dl_ped[SLV_KB_RANK_TAP-1];
          assign kb_tap_b = kb_dl_b[SLV_KB_RANK_TAP-1];
          assign kb_tap_path = kb_dl_path[SLV_KB_RANK_TAP+1];
          assign kb_tap_c = kb_dl_c[SLV_KB_RANK_TAP+1];
        end

        assign kb_other_valid = (kb_pick0 & kb_rank_valid[l+1][0]) | (kb_pick1 & kb_rank_valid[l+1][1]) | kb_dl_take;
        assign kb_other_ped = kb_pick0 ? kb_rank_ped[l+1][0+:SLV_PED_W] :
            kb_pick1 ? kb_rank_ped[l+1][SLV_PED_W+:SLV_PED_W] : kb_dl_ped[SLV_KB_COMPL_DLY-1];
        assign kb_other_b = kb_pick0 ? kb_rank_b[l+1][0+:SLV_KB_C_W] :
            kb_pick1 ? kb_rank_b[l+1][SLV_KB_C_W+:SLV_KB_C_W] : kb_dl_b[SLV_KB_COMPL_DLY-1];
        assign kb_other_path = kb_pick0_d[1] ? kb_rank_path[l+1][0+:SLV_PATH_W] :
            kb_pick1_d[1] ? kb_rank_path[l+1][SLV_PATH_W+:SLV_PATH_W] : kb_dl_path[SLV_KB_COMPL_DLY+1];
        assign kb_other_c = kb_pick0_d[1] ? kb_rank_c[l+1][0+:SLV_KB_C_FLAT_W] :
            kb_pick1_d[1] ? kb_rank_c[l+1][SLV_KB_C_FLAT_W+:SLV_KB_C_FLAT_W] : kb_dl_c[SLV_KB_COMPL_DLY+1];

        assign kb_cp_valid = kb_src_valid | kb_other_valid;
        assign kb_cp_rank = ~kb_src_valid & (kb_pick0 | kb_pick1 | kb_dl_rank[SLV_KB_COMPL_DLY-1]);
        assign kb_cp_ped = kb_src_valid ? kb_src_ped : kb_other_ped;
        assign kb_cp_b = kb_src_valid ? kb_src_b : kb_other_b;
        assign kb_cp_path = kb_src_valid_d[1] ? kb_src_path : kb_other_path;
        assign kb_cp_c = kb_src_valid_d[1] ? kb_src_c : kb_other_c;
      end

      assign kb_co_rank[l] = SHARED ? kb_cp_rank_d[SLV_KB_COMPL_LAT-1] : 1'b0;

      slv_kbest_compl #(
          .COL(l - 1)
      ) u_compl (
          .clk          (clk),
          .rst_n        (rst_n),
          .cp_valid     (kb_cp_valid),
          .cp_tpar      (kb_cp_tpar),
          .cp_b         (kb_cp_b),
          .cp_ped       (kb_cp_ped),
          .cp_path      (kb_cp_path),
          .cp_c         (kb_cp_c),
          .cp_cst_r     (kb_cst_r[l]),
          .cp_cst_dt    (kb_cst_dt[l]),
          .cp_cst_layers(kb_cst_layers[l]),
          .cp_cst_mod   (kb_cst_mod[l]),
          .co_valid     (kb_co_valid[l]),
          .co_ped       (kb_co_ped[l]),
          .co_b         (kb_co_b[l]),
          .co_path      (kb_co_path[l]),
          .co_c         (kb_co_c[l])
      );
    end
  endgenerate

  // second chain for the ranked paths below the shared stages, one stage per column
  wire kb_rco_valid[1:RANK_TOP];
  wire [SLV_PED_W-1:0] kb_rco_ped[1:RANK_TOP];
  wire [SLV_KB_C_W-1:0] kb_rco_b[1:RANK_TOP];
  wire [SLV_PATH_W-1:0] kb_rco_path[1:RANK_TOP];
  wire [SLV_KB_C_FLAT_W-1:0] kb_rco_c[1:RANK_TOP];

  generate
    for (l = 1; l <= RANK_TOP; l = l + 1) begin : g_rank_compl
      localparam B0 = SLV_KB_RANK_C0 + (RANK_TOP - l) * SLV_KB_RANK_PERIOD;
      reg kb_rp_tpar_d;
      reg kb_rp_tpar;
      wire kb_rp_valid;
      wire [SLV_PED_W-1:0] kb_rp_ped;
      wire [SLV_KB_C_W-1:0] kb_rp_b;
      wire [SLV_PATH_W-1:0] kb_rp_path;
      wire [SLV_KB_C_FLAT_W-1:0] kb_rp_c;
      integer k;

      always @(*) begin
        kb_rp_tpar_d = 1'b0;
        for (k = 0; k < SLV_VEC_PERIOD; k = k + 1) begin
          if (kb_tl[(B0-1+k)*TLF]) begin
            kb_rp_tpar_d = kb_tl[(B0-1+k)*TLF+3];
          end
        end
      end

      always @(posedge clk) begin
        kb_rp_tpar <= kb_rp_tpar_d;
      end

      if (l == RANK_TOP) begin : g_head
        // level 4's ranked paths come first, then those of levels 5 to 7 from the tap
        localparam LV = SLV_KB_RANK_LEVEL_LO;
        wire kb_pick0;
        wire kb_pick1;
        reg [1:0] kb_pick0_d;
        reg [1:0] kb_pick1_d;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            kb_pick0_d <= 2'b00;
            kb_pick1_d <= 2'b00;
          end else begin
            kb_pick0_d <= {kb_pick0_d[0], kb_pick0};
            kb_pick1_d <= {kb_pick1_d[0], kb_pick1};
          end
        end

        assign kb_pick0 = kb_tl[B0*TLF];
        assign kb_pick1 = kb_tl[(B0+1)*TLF];
        assign kb_rp_valid = kb_rank_now_valid[LV] | (kb_pick1 & kb_rank_valid[LV][1]) | kb_tap_valid;
        assign kb_rp_ped = kb_pick0 ? kb_rank_now_ped[LV] : kb_pick1 ? kb_rank_ped[LV][SLV_PED_W+:SLV_PED_W] : kb_tap_ped;
        assign kb_rp_b = kb_pick0 ? kb_rank_now_b[LV] : kb_pick1 ? kb_rank_b[LV][SLV_KB_C_W+:SLV_KB_C_W] : kb_tap_b;
        assign kb_rp_path = kb_pick0_d[1] ? kb_rank_path[LV][0+:SLV_PATH_W] :
            kb_pick1_d[1] ? kb_rank_path[LV][SLV_PATH_W+:SLV_PATH_W] : kb_tap_path;
        assign kb_rp_c = kb_pick0_d[1] ? kb_rank_c[LV][0+:SLV_KB_C_FLAT_W] :
            kb_pick1_d[1] ? kb_rank_c[LV][SLV_KB_C_FLAT_W+:SLV_KB_C_FLAT_W] : kb_tap_c;
      end else begin : g_follow
        reg [SLV_KB_COMPL_DLY-1:0] kb_rd_valid;
        reg [SLV_PED_W-1:0] kb_rd_ped[0:SLV_KB_COMPL_DLY-1];
        reg [SLV_KB_C_W-1:0] kb_rd_b[0:SLV_KB_COMPL_DLY-1];
        reg [SLV_PATH_W-1:0] kb_rd_path[0:SLV_KB_COMPL_DLY+1];
        reg [SLV_KB_C_FLAT_W-1:0] kb_rd_c[0:SLV_KB_COMPL_DLY+1];
        integer d;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            kb_rd_valid <= {SLV_KB_COMPL_DLY{1'b0}};
          end else begin
            kb_rd_valid <= {kb_rd_valid[SLV_KB_COMPL_DLY-2:0], kb_rco_valid[l+1]};
          end
        end

        always @(posedge clk) begin
          kb_rd_ped[0] <= kb_rco_ped[l+1];
          kb_rd_b[0] <= kb_rco_b[l+1];
          kb_rd_path[0] <= kb_rco_path[l+1];
          kb_rd_c[0] <= kb_rco_c[l+1];
          for (d = 1; d < SLV_KB_COMPL_DLY; d = d + 1) begin
            kb_rd_ped[d] <= kb_rd_ped[d-1];
            kb_rd_b[d]   <= kb_rd_b[d-1];
          end
          for (d = 1; d < SLV_KB_COMPL_DLY + 2; d = d + 1) begin
            kb_rd_path[d] <= kb_rd_path[d-1];
            kb_rd_c[d] <= kb_rd_c[d-1];
          end
        end

        assign kb_rp_valid = kb_rd_valid[SLV_KB_COMPL_DLY-1];
        assign kb_rp_ped = kb_rd_ped[SLV_KB_COMPL_DLY-1];
        assign kb_rp_b = kb_rd_b[SLV_KB_COMPL_DLY-1];
        assign kb_rp_path = kb_rd_path[SLV_KB_COMPL_DLY+1];
        assign kb_rp_c = kb_rd_c[SLV_KB_COMPL_DLY+1];
      end

      slv_kbest_compl #(
          .COL(l - 1)
      ) u_compl (
          .clk          (clk),
          .rst_n        (rst_n),
          .cp_valid     (kb_rp_valid),
          .cp_tpar      (kb_rp_tpar),
          .cp_b         (kb_rp_b),
          .cp_ped       (kb_rp_ped),
          .cp_path      (kb_rp_path),
          .cp_c         (kb_rp_c),
          .cp_cst_r     (kb_cst_r[l]),
          .cp_cst_dt    (kb_cst_dt[l]),
          .cp_cst_layers(kb_cst_layers[l]),
          .cp_cst_mod   (kb_cst_mod[l]),
          .co_valid     (kb_rco_valid[l]),
          .co_ped       (kb_rco_ped[l]),
          .co_b         (kb_rco_b[l]),
          .co_path      (kb_rco_path[l]),
          .co_c         (kb_rco_c[l])
      );
    end
  endgenerate

  // candidate window
  reg kb_win_on;
  reg [3:0] kb_win_cycle;
  integer c;
  always @(*) begin
    kb_win_on = 1'b0;
    kb_win_cycle = 4'd0;
    for (c = 0; c < SLV_VEC_PERIOD; c = c + 1) begin
      if (kb_tl[(WIN_LOAD+c)*TLF]) begin
        kb_win_on = 1'b1;
        kb_win_cycle = c[3:0];
      end
    end
  end

  reg [SLV_KB_CAND_LANES-1:0] kb_out_valid_q;
  reg [SLV_KB_CAND_PATH_W-1:0] kb_out_path_q;
  reg [SLV_KB_CAND_PED_W-1:0] kb_out_ped_q;
  wire kb_lane2_valid;
  reg kb_lane1_valid;
  reg [SLV_KB_ALT_WORD_W-1:0] kb_lane1_path;
  reg [SLV_PED_W-1:0] kb_lane1_ped;

  // counter-hypotheses of columns 0 and 1
  wire kb_alt_valid;
  wire [SLV_KB_ALT_WORD_W-1:0] kb_alt_path;
  wire [SLV_PED_W-1:0] kb_alt_ped;

  slv_kbest_alt u_alt (
      .clk          (clk),
      .rst_n        (rst_n),
      .al_tl        (kb_tl[SLV_KB_ALT_TL0*TLF+:SLV_KB_ALT_TL_LEN*TLF]),
      .al_l2_sym    (kb_head_syms[2][0+:SLV_PAM_W]),
      .al_l2_syms   (kb_list_syms[2]),
      .al_l2_keys   (kb_list_keys[2]),
      .al_l2_left   (kb_list_left[2]),
      .al_l2_c0     (kb_head_c0[2]),
      .al_l2_r      (kb_cst_r[2]),
      .al_l2_mod    (kb_cst_mod[2]),
      .al_l1_tag    (kb_head_tag[1]),
      .al_l1_syms   (kb_head_syms[1]),
      .al_l1_keys   (kb_head_keys[1]),
      .al_l1_left   (kb_head_left[1]),
      .al_l1_r      (kb_cst_r[1]),
      .al_l1_dt     (kb_cst_dt[1]),
      .al_l1_layers (kb_cst_layers[1]),
      .al_l1_mod    (kb_cst_mod[1]),
      .al_best_path (kb_sel_path[1]),
      .al_win_cycle (kb_win_cycle),
      .al_slot_valid(kb_alt_valid),
      .al_slot_path (kb_alt_path),
      .al_slot_ped  (kb_alt_ped)
  );

  always @(*) begin
    if (kb_win_cycle < SLV_KB_DISC_CYCLES) begin
      kb_lane1_valid = kb_co_valid[1];
      kb_lane1_path  = {{(SLV_KB_ALT_WORD_W - SLV_PATH_W) {1'b0}}, kb_co_path[1]};
      kb_lane1_ped   = kb_co_ped[1];
    end else begin
      kb_lane1_valid = kb_alt_valid;
      kb_lane1_path  = kb_alt_path;
      kb_lane1_ped   = kb_alt_ped;
    end
  end

  // the second chain delivers from window cycle 2 on
  assign kb_lane2_valid = kb_win_on & (kb_win_cycle >= SLV_KB_RANK_WIN0) & kb_rco_valid[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kb_out_valid_q <= {SLV_KB_CAND_LANES{1'b0}};
    end else begin
      kb_out_valid_q <= {kb_lane2_valid, kb_win_on & kb_lane1_valid, kb_win_on & kb_sel_valid[1]};
    end
  end

  // idle slots carry zeros
  always @(posedge clk) begin
    kb_out_path_q <= {
      kb_rco_path[1] & {SLV_PATH_W{kb_lane2_valid}},
      kb_lane1_path & {SLV_KB_ALT_WORD_W{kb_win_on & kb_lane1_valid}},
      kb_sel_path[1] & {SLV_PATH_W{kb_win_on & kb_sel_valid[1]}}
    };
    kb_out_ped_q <= {
      kb_rco_ped[1] & {SLV_PED_W{kb_lane2_valid}},
      kb_lane1_ped & {SLV_PED_W{kb_win_on & kb_lane1_valid}},
      kb_sel_ped[1] & {SLV_PED_W{kb_win_on & kb_sel_valid[1]}}
    };
  end

  assign kb_cand_start = kb_tl[SLV_KB_LAT*TLF];
  assign kb_cand_valid = kb_out_valid_q;
  assign kb_cand_path  = kb_out_path_q;
  assign kb_cand_ped   = kb_out_ped_q;

endmodule
