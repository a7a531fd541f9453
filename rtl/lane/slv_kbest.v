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

  input wire clk;
  input wire rst_n;
  input wire kb_in_valid;
  input wire kb_in_first;
  input wire [SLV_R_FLAT_W-1:0] kb_in_r;
  input wire [SLV_Z_VEC_W-1:0] kb_in_z;
  input wire [SLV_LAYERS_W-1:0] kb_in_layers;
  input wire [SLV_MOD_W-1:0] kb_in_mod;
  output wire kb_cand_start;
  output wire [SLV_CAND_PER_CYCLE-1:0] kb_cand_valid;
  output wire [SLV_KB_CAND_PATH_W-1:0] kb_cand_path;
  output wire [SLV_CAND_PER_CYCLE*SLV_PED_W-1:0] kb_cand_ped;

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
          .clk          (clk),
          .rst_n        (rst_n),
          .lv_tl        (kb_tl[(A0-2)*TLF+:SLV_KB_SLICE*TLF]),
          .lv_up_r      (kb_cst_r[l+1]),
          .lv_up_layers (kb_cst_layers[l+1]),
          .lv_up_mod    (kb_cst_mod[l+1]),
          .lv_in_valid  (kb_lv_in_valid),
          .lv_in_ped    (kb_lv_in_ped),
          .lv_in_b      (kb_lv_in_b),
          .lv_in_path   (kb_lv_in_path),
          .lv_in_c      (kb_lv_in_c),
          .lv_pop_valid (kb_pop_valid[l]),
          .lv_pop_ped   (kb_pop_ped[l]),
          .lv_pop_b     (kb_pop_b[l]),
          .lv_dsc_valid (kb_dsc_valid[l]),
          .lv_dsc_ped   (kb_dsc_ped[l]),
          .lv_dsc_b     (kb_dsc_b[l]),
          .lv_sel_valid (kb_sel_valid[l]),
          .lv_sel_ped   (kb_sel_ped[l]),
          .lv_sel_path  (kb_sel_path[l]),
          .lv_upd_path  (kb_upd_path[l]),
          .lv_upd_c     (kb_upd_c[l]),
          .lv_dupd_path (kb_dupd_path[l]),
          .lv_dupd_c    (kb_dupd_c[l]),
          .lv_head_syms (kb_head_syms[l]),
          .lv_head_keys (kb_head_keys[l]),
          .lv_head_left (kb_head_left[l]),
          .lv_head_tag  (kb_head_tag[l]),
          .lv_head_c0   (kb_head_c0[l]),
          .lv_list_syms (kb_list_syms[l]),
          .lv_list_keys (kb_list_keys[l]),
          .lv_list_left (kb_list_left[l]),
          .lv_cst_r     (kb_cst_r[l]),
          .lv_cst_dt    (kb_cst_dt[l]),
          .lv_cst_layers(kb_cst_layers[l]),
          .lv_cst_mod   (kb_cst_mod[l])
      );
    end
  endgenerate

  // completion of the best discarded path of every level above the last
  wire kb_co_valid[1:7];
  wire [SLV_PED_W-1:0] kb_co_ped[1:7];
  wire [SLV_KB_C_W-1:0] kb_co_b[1:7];
  wire [SLV_PATH_W-1:0] kb_co_path[1:7];
  wire [SLV_KB_C_FLAT_W-1:0] kb_co_c[1:7];

  generate
    for (l = 1; l < SLV_REAL_LEVELS; l = l + 1) begin : g_compl
      localparam T0 = SLV_KB_ROOT_DISC + (7 - l) * SLV_KB_LEVEL_PERIOD;
      localparam PATHS = SLV_REAL_LEVELS - l;
      wire kb_src_valid;
      wire [SLV_PED_W-1:0] kb_src_ped;
      wire [SLV_KB_C_W-1:0] kb_src_b;
      wire [SLV_PATH_W-1:0] kb_src_path;
      wire [SLV_KB_C_FLAT_W-1:0] kb_src_c;
      /* verilator lint_off UNUSEDSIGNAL */
      // the path from the root needs no merge
      reg [1:0] kb_src_valid_d;
      /* verilator lint_on UNUSEDSIGNAL */
      reg kb_cp_tpar;
      wire kb_cp_valid;
      wire [SLV_PED_W-1:0] kb_cp_ped;
      wire [SLV_KB_C_W-1:0] kb_cp_b;
      wire [SLV_PATH_W-1:0] kb_cp_path;
      wire [SLV_KB_C_FLAT_W-1:0] kb_cp_c;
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
        end else begin
          kb_src_valid_d <= {kb_src_valid_d[0], kb_src_valid};
        end
      end

      // tile parity of the vector in the completion slot
      always @(*) begin
        kb_cp_tpar = 1'b0;
        for (k = 0; k < PATHS; k = k + 1) begin
          if (kb_tl[(T0+k)*TLF]) begin
            kb_cp_tpar = kb_tl[(T0+k)*TLF+3];
          end
        end
      end

      if (l == 7) begin : g_first
        assign kb_cp_valid = kb_src_valid;
        assign kb_cp_ped = kb_src_ped;
        assign kb_cp_b = kb_src_b;
        assign kb_cp_path = kb_src_path;
        assign kb_cp_c = kb_src_c;
      end else begin : g_merge
        // the path from the level above joins the delayed stream in a free slot
        reg [SLV_KB_COMPL_DLY-1:0] kb_dl_valid;
        reg [SLV_PED_W-1:0] kb_dl_ped[0:SLV_KB_COMPL_DLY-1];
        reg [SLV_KB_C_W-1:0] kb_dl_b[0:SLV_KB_COMPL_DLY-1];
        reg [SLV_PATH_W-1:0] kb_dl_path[0:SLV_KB_COMPL_DLY+1];
        reg [SLV_KB_C_FLAT_W-1:0] kb_dl_c[0:SLV_KB_COMPL_DLY+1];
        integer d;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            kb_dl_valid <= {SLV_KB_COMPL_DLY{1'b0}};
          end else begin
            kb_dl_valid <= {kb_dl_valid[SLV_KB_COMPL_DLY-2:0], kb_co_valid[l+1]};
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

        assign kb_cp_valid = kb_src_valid | kb_dl_valid[SLV_KB_COMPL_DLY-1];
        assign kb_cp_ped = kb_src_valid ? kb_src_ped : kb_dl_ped[SLV_KB_COMPL_DLY-1];
        assign kb_cp_b = kb_src_valid ? kb_src_b : kb_dl_b[SLV_KB_COMPL_DLY-1];
        assign kb_cp_path = kb_src_valid_d[1] ? kb_src_path : kb_dl_path[SLV_KB_COMPL_DLY+1];
        assign kb_cp_c = kb_src_valid_d[1] ? kb_src_c : kb_dl_c[SLV_KB_COMPL_DLY+1];
      end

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

  reg [SLV_CAND_PER_CYCLE-1:0] kb_out_valid_q;
  reg [SLV_KB_CAND_PATH_W-1:0] kb_out_path_q;
  reg [SLV_CAND_PER_CYCLE*SLV_PED_W-1:0] kb_out_ped_q;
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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kb_out_valid_q <= {SLV_CAND_PER_CYCLE{1'b0}};
    end else begin
      kb_out_valid_q <= {kb_win_on & kb_lane1_valid, kb_win_on & kb_sel_valid[1]};
    end
  end

  // idle slots carry zeros
  always @(posedge clk) begin
    kb_out_path_q <= {
      kb_lane1_path & {SLV_KB_ALT_WORD_W{kb_win_on & kb_lane1_valid}},
      kb_sel_path[1] & {SLV_PATH_W{kb_win_on & kb_sel_valid[1]}}
    };
    kb_out_ped_q <= {
      kb_lane1_ped & {SLV_PED_W{kb_win_on & kb_lane1_valid}},
      kb_sel_ped[1] & {SLV_PED_W{kb_win_on & kb_sel_valid[1]}}
    };
  end

  assign kb_cand_start = kb_tl[SLV_KB_LAT*TLF];
  assign kb_cand_valid = kb_out_valid_q;
  assign kb_cand_path  = kb_out_path_q;
  assign kb_cand_ped   = kb_out_ped_q;

endmodule
