module slv_kbest_alt (
    clk,
    rst_n,
    al_tl,
    al_l2_sym,
    al_l2_syms,
    al_l2_keys,
    al_l2_left,
    al_l2_c0,
    al_l2_r,
    al_l2_mod,
    al_l1_tag,
    al_l1_syms,
    al_l1_keys,
    al_l1_left,
    al_l1_r,
    al_l1_dt,
    al_l1_layers,
    al_l1_mod,
    al_best_path,
    al_win_cycle,
    al_slot_valid,
    al_slot_path,
    al_slot_ped
);

  `include "slv_params.vh"
  `define SLV_KB_FUNCTIONS
  `include "slv_kbest.vh"
  `undef SLV_KB_FUNCTIONS

  localparam TLF = SLV_KB_TL_FIELDS;
  localparam BITS = SLV_KB_FLIP_BITS;
  localparam RECORDS = 2 * SLV_K;
  localparam R01_LSB = 1 * SLV_R_W;

  // schedule taps, relative to the first pop of level 2
  localparam POP1 = SLV_KB_LEVEL_PERIOD;
  localparam FEED = POP1 + 1;
  localparam DONE = FEED + SLV_KB_COMPL_LAT;
  localparam SPAN = SLV_KB_ALT_TL_LEN;

  input wire clk;
  input wire rst_n;
  /* verilator lint_off UNUSEDSIGNAL */
  // the first-vector flag and the taps between the phases are not needed
  input wire [SPAN*TLF-1:0] al_tl;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SLV_PAM_W-1:0] al_l2_sym;
  input wire [SLV_KB_SYMS_W-1:0] al_l2_syms;
  input wire [SLV_KB_LIST_KEYS_W-1:0] al_l2_keys;
  input wire [SLV_KB_LEFT_W-1:0] al_l2_left;
  input wire [SLV_KB_C_W-1:0] al_l2_c0;
  /* verilator lint_off UNUSEDSIGNAL */
  // only R01 is read
  input wire [2*SLV_R_FLAT_W-1:0] al_l2_r;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [2*SLV_MOD_W-1:0] al_l2_mod;
  input wire [SLV_KB_TAG_W-1:0] al_l1_tag;
  input wire [SLV_KB_SYMS_W-1:0] al_l1_syms;
  input wire [SLV_KB_KEYS_W-1:0] al_l1_keys;
  input wire [SLV_KB_LEFT_W-1:0] al_l1_left;
  input wire [2*SLV_R_FLAT_W-1:0] al_l1_r;
  input wire [2*SLV_KB_TAB_FLAT_W-1:0] al_l1_dt;
  input wire [2*SLV_LAYERS_W-1:0] al_l1_layers;
  input wire [2*SLV_MOD_W-1:0] al_l1_mod;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the column-1 symbol of the best path is read
  input wire [SLV_PATH_W-1:0] al_best_path;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [3:0] al_win_cycle;
  output reg al_slot_valid;
  output reg [SLV_KB_ALT_WORD_W-1:0] al_slot_path;
  output reg [SLV_PED_W-1:0] al_slot_ped;

  integer d;
  integer f;
  integer m;
  integer b;
  integer n;

  // level-2 pops
  reg al_c1_on_d;
  reg [SLV_KB_TAG_W-1:0] al_c1_idx_d;
  reg al_c1_bank_d;
  reg al_c1_tpar_d;

  always @(*) begin
    al_c1_on_d   = 1'b0;
    al_c1_idx_d  = {SLV_KB_TAG_W{1'b0}};
    al_c1_bank_d = 1'b0;
    al_c1_tpar_d = 1'b0;
    for (d = 0; d < SLV_K; d = d + 1) begin
      if (al_tl[d*TLF]) begin
        al_c1_on_d   = 1'b1;
        al_c1_idx_d  = d[SLV_KB_TAG_W-1:0];
        al_c1_bank_d = al_tl[d*TLF+2];
        al_c1_tpar_d = al_tl[d*TLF+3];
      end
    end
  end

  wire [SLV_MOD_W-1:0] al_c1_mod_d;
  wire [SLV_R_W-1:0] al_c1_r01_d;
  reg al_c1_on_s1;
  reg [SLV_KB_TAG_W-1:0] al_c1_idx_s1;
  reg al_c1_bank_s1;
  reg [SLV_MOD_W-1:0] al_c1_mod_s1;
  reg [SLV_R_W-1:0] al_c1_r01_s1;
  reg [SLV_PAM_W-1:0] al_c1_sym_s1;
  reg [SLV_KB_SYMS_W-1:0] al_c1_syms_s1;
  reg [SLV_KB_LIST_KEYS_W-1:0] al_c1_keys_s1;
  reg [SLV_KB_LEFT_W-1:0] al_c1_left_s1;
  reg [SLV_KB_C_W-1:0] al_c1_c0_s1;

  assign al_c1_mod_d = al_c1_tpar_d ? al_l2_mod[SLV_MOD_W+:SLV_MOD_W] : al_l2_mod[0+:SLV_MOD_W];
  assign al_c1_r01_d = al_c1_tpar_d ? al_l2_r[SLV_R_FLAT_W+R01_LSB+:SLV_R_W] : al_l2_r[R01_LSB+:SLV_R_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_c1_on_s1 <= 1'b0;
    end else begin
      al_c1_on_s1 <= al_c1_on_d;
    end
  end

  always @(posedge clk) begin
    al_c1_idx_s1  <= al_c1_idx_d;
    al_c1_bank_s1 <= al_c1_bank_d;
    al_c1_mod_s1  <= al_c1_mod_d;
    al_c1_r01_s1  <= al_c1_r01_d;
    al_c1_sym_s1  <= al_l2_sym;
    al_c1_syms_s1 <= al_l2_syms;
    al_c1_keys_s1 <= al_l2_keys;
    al_c1_left_s1 <= al_l2_left;
    al_c1_c0_s1   <= al_l2_c0;
  end

  // column-1 flips of each survivor
  reg [BITS-1:0] al_c1_found;
  reg [BITS*SLV_PAM_W-1:0] al_c1_alt_sym;
  reg [BITS*SLV_PED_W-1:0] al_c1_alt_key;

  always @(*) begin
    al_c1_found   = {BITS{1'b0}};
    al_c1_alt_sym = {(BITS * SLV_PAM_W) {1'b0}};
    al_c1_alt_key = {(BITS * SLV_PED_W) {1'b0}};
    for (f = 0; f < BITS; f = f + 1) begin
      for (m = SLV_KB_CHILDREN - 1; m >= 0; m = m - 1) begin
        if (m <= al_c1_left_s1 && f <= al_c1_mod_s1 && kb_pam_bit(
                al_c1_syms_s1[m*SLV_PAM_W+:SLV_PAM_W], al_c1_mod_s1, f
            ) != kb_pam_bit(
                al_c1_sym_s1, al_c1_mod_s1, f
            )) begin
          al_c1_found[f] = 1'b1;
          al_c1_alt_sym[f*SLV_PAM_W+:SLV_PAM_W] = al_c1_syms_s1[m*SLV_PAM_W+:SLV_PAM_W];
          al_c1_alt_key[f*SLV_PED_W+:SLV_PED_W] = al_c1_keys_s1[m*SLV_PED_W+:SLV_PED_W];
        end
      end
    end
  end

  reg al_c1_on_s2;
  reg [SLV_KB_TAG_W-1:0] al_c1_idx_s2;
  reg al_c1_bank_s2;
  reg [SLV_R_W-1:0] al_c1_r01_s2;
  reg [BITS-1:0] al_c1_found_s2;
  reg [BITS*SLV_PAM_W-1:0] al_c1_alt_sym_s2;
  reg [BITS*SLV_PED_W-1:0] al_c1_alt_key_s2;
  reg [SLV_KB_C_W-1:0] al_c1_c0_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_c1_on_s2 <= 1'b0;
    end else begin
      al_c1_on_s2 <= al_c1_on_s1;
    end
  end

  always @(posedge clk) begin
    al_c1_idx_s2     <= al_c1_idx_s1;
    al_c1_bank_s2    <= al_c1_bank_s1;
    al_c1_r01_s2     <= al_c1_r01_s1;
    al_c1_found_s2   <= al_c1_found;
    al_c1_alt_sym_s2 <= al_c1_alt_sym;
    al_c1_alt_key_s2 <= al_c1_alt_key;
    al_c1_c0_s2      <= al_c1_c0_s1;
  end

  // row 0 after each flip, records by survivor and bank
  reg [BITS*SLV_KB_C_W-1:0] al_c1_alt_c0;
  reg [BITS-1:0] al_c1_rec_found_q[0:RECORDS-1];
  reg [BITS*SLV_PAM_W-1:0] al_c1_rec_sym_q[0:RECORDS-1];
  reg [BITS*SLV_PED_W-1:0] al_c1_rec_key_q[0:RECORDS-1];
  reg [BITS*SLV_KB_C_W-1:0] al_c1_rec_c0_q[0:RECORDS-1];

  always @(*) begin
    for (f = 0; f < BITS; f = f + 1) begin
      al_c1_alt_c0[f*SLV_KB_C_W+:SLV_KB_C_W] =
          kb_sub_mul(al_c1_c0_s2, al_c1_r01_s2, al_c1_alt_sym_s2[f*SLV_PAM_W+:SLV_PAM_W]);
    end
  end

  always @(posedge clk) begin
    for (b = 0; b < 2; b = b + 1) begin
      for (n = 0; n < SLV_K; n = n + 1) begin
        if (al_c1_on_s2 && al_c1_bank_s2 == b[0] && al_c1_idx_s2 == n[SLV_KB_TAG_W-1:0]) begin
          al_c1_rec_found_q[b*SLV_K+n] <= al_c1_found_s2;
          al_c1_rec_sym_q[b*SLV_K+n]   <= al_c1_alt_sym_s2;
          al_c1_rec_key_q[b*SLV_K+n]   <= al_c1_alt_key_s2;
          al_c1_rec_c0_q[b*SLV_K+n]    <= al_c1_alt_c0;
        end
      end
    end
  end

  // record of the best path's parent
  wire al_c1_take;
  wire al_c1_take_bank;
  reg [BITS-1:0] al_c1_rd_found;
  reg [BITS*SLV_PAM_W-1:0] al_c1_rd_sym;
  reg [BITS*SLV_PED_W-1:0] al_c1_rd_key;
  reg [BITS*SLV_KB_C_W-1:0] al_c1_rd_c0;
  reg [BITS-1:0] al_c1_sel_found_q;
  reg [BITS*SLV_PAM_W-1:0] al_c1_sel_sym_q;
  reg [BITS*SLV_PED_W-1:0] al_c1_sel_key_q;
  reg [BITS*SLV_KB_C_W-1:0] al_c1_sel_c0_q;

  assign al_c1_take = al_tl[POP1*TLF];
  assign al_c1_take_bank = al_tl[POP1*TLF+2];

  // a tag of 10 or more gives no alternatives
  always @(*) begin
    al_c1_rd_found = {BITS{1'b0}};
    al_c1_rd_sym   = {(BITS * SLV_PAM_W) {1'b0}};
    al_c1_rd_key   = {(BITS * SLV_PED_W) {1'b0}};
    al_c1_rd_c0    = {(BITS * SLV_KB_C_W) {1'b0}};
    for (b = 0; b < 2; b = b + 1) begin
      for (n = 0; n < SLV_K; n = n + 1) begin
        if (al_c1_take_bank == b[0] && al_l1_tag == n[SLV_KB_TAG_W-1:0]) begin
          al_c1_rd_found = al_c1_rec_found_q[b*SLV_K+n];
          al_c1_rd_sym   = al_c1_rec_sym_q[b*SLV_K+n];
          al_c1_rd_key   = al_c1_rec_key_q[b*SLV_K+n];
          al_c1_rd_c0    = al_c1_rec_c0_q[b*SLV_K+n];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_c1_sel_found_q <= {BITS{1'b0}};
    end else if (al_c1_take) begin
      al_c1_sel_found_q <= al_c1_rd_found;
    end
  end

  always @(posedge clk) begin
    if (al_c1_take) begin
      al_c1_sel_sym_q <= al_c1_rd_sym;
      al_c1_sel_key_q <= al_c1_rd_key;
      al_c1_sel_c0_q  <= al_c1_rd_c0;
    end
  end

  // first child at column 0, one alternative per cycle, feed decoded a cycle ahead
  reg al_c1_feed_on_d;
  reg [1:0] al_c1_feed_bit_d;
  reg al_c1_feed_tpar_d;
  reg al_c1_feed_on;
  reg [1:0] al_c1_feed_bit;
  reg al_c1_feed_tpar;
  reg al_c1_done_on;
  reg [1:0] al_c1_done_bit;

  always @(*) begin
    al_c1_feed_on_d   = 1'b0;
    al_c1_feed_bit_d  = 2'd0;
    al_c1_feed_tpar_d = 1'b0;
    al_c1_done_on     = 1'b0;
    al_c1_done_bit    = 2'd0;
    for (d = 0; d < BITS; d = d + 1) begin
      if (al_tl[(FEED-1+d)*TLF]) begin
        al_c1_feed_on_d   = 1'b1;
        al_c1_feed_bit_d  = d[1:0];
        al_c1_feed_tpar_d = al_tl[(FEED-1+d)*TLF+3];
      end
      if (al_tl[(DONE+d)*TLF]) begin
        al_c1_done_on  = 1'b1;
        al_c1_done_bit = d[1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_c1_feed_on <= 1'b0;
    end else begin
      al_c1_feed_on <= al_c1_feed_on_d;
    end
  end

  always @(posedge clk) begin
    al_c1_feed_bit  <= al_c1_feed_bit_d;
    al_c1_feed_tpar <= al_c1_feed_tpar_d;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // the completion's row update and path above column 0 carry nothing here
  wire al_c1_co_valid;
  wire [SLV_KB_C_W-1:0] al_c1_co_b;
  wire [SLV_PATH_W-1:0] al_c1_co_path;
  wire [SLV_KB_C_FLAT_W-1:0] al_c1_co_c;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLV_PED_W-1:0] al_c1_co_ped;

  slv_kbest_compl #(
      .COL(0)
  ) u_compl (
      .clk          (clk),
      .rst_n        (rst_n),
      .cp_valid     (al_c1_feed_on),
      .cp_tpar      (al_c1_feed_tpar),
      .cp_b         (al_c1_sel_c0_q[al_c1_feed_bit*SLV_KB_C_W+:SLV_KB_C_W]),
      .cp_ped       (al_c1_sel_key_q[al_c1_feed_bit*SLV_PED_W+:SLV_PED_W]),
      .cp_path      ({SLV_PATH_W{1'b0}}),
      .cp_c         ({SLV_KB_C_FLAT_W{1'b0}}),
      .cp_cst_r     (al_l1_r),
      .cp_cst_dt    (al_l1_dt),
      .cp_cst_layers(al_l1_layers),
      .cp_cst_mod   (al_l1_mod),
      .co_valid     (al_c1_co_valid),
      .co_ped       (al_c1_co_ped),
      .co_b         (al_c1_co_b),
      .co_path      (al_c1_co_path),
      .co_c         (al_c1_co_c)
  );

  reg [BITS-1:0] al_c1_valid_q;
  reg [SLV_PAM_W-1:0] al_c1_a0_q[0:BITS-1];
  reg [SLV_PAM_W-1:0] al_c1_a1_q[0:BITS-1];
  reg [SLV_PED_W-1:0] al_c1_ped_q[0:BITS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_c1_valid_q <= {BITS{1'b0}};
    end else if (al_c1_done_on) begin
      al_c1_valid_q[al_c1_done_bit] <= al_c1_sel_found_q[al_c1_done_bit];
    end
  end

  always @(posedge clk) begin
    if (al_c1_done_on) begin
      al_c1_a0_q[al_c1_done_bit]  <= al_c1_co_path[0+:SLV_PAM_W];
      al_c1_a1_q[al_c1_done_bit]  <= al_c1_sel_sym_q[al_c1_done_bit*SLV_PAM_W+:SLV_PAM_W];
      al_c1_ped_q[al_c1_done_bit] <= al_c1_co_ped;
    end
  end

  // column-0 flips of the best parent
  reg [SLV_KB_SYMS_W-1:0] al_c0_syms_q;
  reg [SLV_KB_KEYS_W-1:0] al_c0_keys_q;
  reg [SLV_KB_LEFT_W-1:0] al_c0_left_q;
  reg [SLV_MOD_W-1:0] al_c0_mod_q;
  reg [SLV_PAM_W-1:0] al_c0_best_a1_q;
  reg [BITS-1:0] al_c0_valid_q;
  reg [SLV_PED_W-1:0] al_c0_ped_q[0:BITS-1];
  reg [SLV_PAM_W-1:0] al_c0_a0_q[0:BITS-1];
  wire al_c0_take_tpar;

  assign al_c0_take_tpar = al_tl[POP1*TLF+3];

  always @(posedge clk) begin
    if (al_c1_take) begin
      al_c0_syms_q <= al_l1_syms;
      al_c0_keys_q <= al_l1_keys;
      al_c0_left_q <= al_l1_left;
      al_c0_mod_q  <= al_c0_take_tpar ? al_l1_mod[SLV_MOD_W+:SLV_MOD_W] : al_l1_mod[0+:SLV_MOD_W];
    end
    if (al_tl[FEED*TLF]) begin
      al_c0_best_a1_q <= al_best_path[SLV_PAM_W+:SLV_PAM_W];
    end
  end

  reg [BITS-1:0] al_c0_found;
  reg [SLV_PAM_W-1:0] al_c0_sym[0:BITS-1];
  reg [SLV_PED_W-1:0] al_c0_ped[0:BITS-1];

  always @(*) begin
    for (f = 0; f < BITS; f = f + 1) begin
      al_c0_found[f] = 1'b0;
      al_c0_sym[f]   = {SLV_PAM_W{1'b0}};
      al_c0_ped[f]   = {SLV_PED_W{1'b0}};
      for (m = SLV_KB_CHILDREN - 1; m >= 1; m = m - 1) begin
        if (m <= al_c0_left_q && f <= al_c0_mod_q && kb_pam_bit(
                al_c0_syms_q[m*SLV_PAM_W+:SLV_PAM_W], al_c0_mod_q, f
            ) != kb_pam_bit(
                al_c0_syms_q[0+:SLV_PAM_W], al_c0_mod_q, f
            )) begin
          al_c0_found[f] = 1'b1;
          al_c0_sym[f]   = al_c0_syms_q[m*SLV_PAM_W+:SLV_PAM_W];
          al_c0_ped[f]   = al_c0_keys_q[(m-1)*SLV_PED_W+:SLV_PED_W];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_c0_valid_q <= {BITS{1'b0}};
    end else begin
      al_c0_valid_q <= al_c0_found;
    end
  end

  always @(posedge clk) begin
    for (f = 0; f < BITS; f = f + 1) begin
      al_c0_ped_q[f] <= al_c0_ped[f];
      al_c0_a0_q[f]  <= al_c0_sym[f];
    end
  end

  // alternatives in window order
  reg [  SLV_KB_ALT_N:0] al_valid;
  reg [SLV_KB_ALT_W-1:0] al_field [0:SLV_KB_ALT_N];

  always @(*) begin
    for (f = 0; f < BITS; f = f + 1) begin
      al_valid[f] = al_c0_valid_q[f];
      al_field[f] = {al_c0_ped_q[f], al_c0_best_a1_q, al_c0_a0_q[f]} & {SLV_KB_ALT_W{al_c0_valid_q[f]}};
      al_valid[BITS+f] = al_c1_valid_q[f];
      al_field[BITS+f] = {al_c1_ped_q[f], al_c1_a1_q[f], al_c1_a0_q[f]} & {SLV_KB_ALT_W{al_c1_valid_q[f]}};
    end
    al_valid[SLV_KB_ALT_N] = 1'b0;
    al_field[SLV_KB_ALT_N] = {SLV_KB_ALT_W{1'b0}};
  end

  // slot of window cycles 7 to 9
  localparam PAD_W = SLV_KB_ALT_WORD_W - SLV_KB_ALT_PAD_LSB;
  localparam AB_W = SLV_KB_ALT_B_LSB;

  reg [3:0] al_first;

  always @(*) begin
    case (al_win_cycle)
      4'd7: al_first = 4'd0;
      4'd8: al_first = 4'd3;
      default: al_first = 4'd6;
    endcase
    al_slot_valid = al_valid[al_first] | al_valid[al_first+1] | al_valid[al_first+2];
    al_slot_path = {
      {PAD_W{1'b0}}, al_field[al_first+2], al_field[al_first+1], al_field[al_first][AB_W-1:0]
    };
    al_slot_ped = al_field[al_first][AB_W+:SLV_PED_W];
  end

endmodule
