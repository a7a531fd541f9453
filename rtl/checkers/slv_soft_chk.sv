module slv_soft_chk (
    clk,
    rst_n,
    kb_cand_start,
    kb_cand_best_valid,
    kb_cand_alt_valid,
    kb_cand_alt_word,
    kb_cand_alt_ped,
    soft_in_layers,
    soft_in_mod,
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
  input wire kb_cand_best_valid;
  input wire kb_cand_alt_valid;
  input wire [SLV_KB_ALT_WORD_W-1:0] kb_cand_alt_word;
  input wire [SLV_PED_W-1:0] kb_cand_alt_ped;
  input wire [SLV_LAYERS_W-1:0] soft_in_layers;
  input wire [SLV_MOD_W-1:0] soft_in_mod;
  input wire soft_in_erase;
  input wire [SLV_PERM_W-1:0] soft_in_perm;
  input wire soft_llr_valid;
  input wire [SLV_LLR_VEC_W-1:0] soft_llr;

  // checks start at the first reset
  wire chk_armed;

  slv_chk_arm u_arm (
      .clk     (clk),
      .rst_n   (rst_n),
      .armed   (chk_armed),
      .released()
  );

  localparam LAYER_LLR_W = SLV_BITS_MAX * SLV_LLR_INT_W;
  localparam COL_W = SLV_SOFT_COL_W;
  localparam ALT_PED_LSB = 2 * SLV_PAM_W;

  // window fields delayed to the output
  logic        [SLV_SOFT_LAT-1:0] chk_start_d;
  logic        [SLV_LAYERS_W-1:0] chk_layers_d    [SLV_SOFT_LAT];
  logic        [   SLV_MOD_W-1:0] chk_mod_d       [SLV_SOFT_LAT];
  logic        [SLV_SOFT_LAT-1:0] chk_erase_d;
  int unsigned                    chk_since_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_start_d     <= '0;
      chk_since_start <= SLV_VEC_PERIOD;
    end else begin
      chk_start_d <= {chk_start_d[SLV_SOFT_LAT-2:0], kb_cand_start};
      if (kb_cand_start) chk_since_start <= 1;
      else if (chk_since_start < SLV_VEC_PERIOD) chk_since_start <= chk_since_start + 1;
    end
  end

  always @(posedge clk) begin
    chk_layers_d[0] <= soft_in_layers;
    chk_mod_d[0]    <= soft_in_mod;
    chk_erase_d     <= {chk_erase_d[SLV_SOFT_LAT-2:0], soft_in_erase};
    for (int k = 1; k < SLV_SOFT_LAT; k++) begin
      chk_layers_d[k] <= chk_layers_d[k-1];
      chk_mod_d[k]    <= chk_mod_d[k-1];
    end
  end

  // window cycle, SLV_VEC_PERIOD outside a window
  int unsigned chk_win_cycle;

  always_comb begin
    chk_win_cycle = kb_cand_start ? 0 : chk_since_start;
  end

  // the permutation holds every real column once, inactive positions their own index
  logic chk_perm_ok;

  always_comb begin
    int count;
    chk_perm_ok = 1'b1;
    for (int column = 0; column < SLV_REAL_LEVELS; column++) begin
      count = 0;
      for (int position = 0; position < SLV_REAL_LEVELS; position++) begin
        if (int'(soft_in_perm[position*COL_W+:COL_W]) == column) count++;
      end
      if (count != 1) chk_perm_ok = 1'b0;
      if (column >= 2 * soft_in_layers && int'(soft_in_perm[column*COL_W+:COL_W]) != column) begin
        chk_perm_ok = 1'b0;
      end
    end
  end

  // an alternative is whole or absent, a valid slot holds one, and the rest is zero
  logic chk_alt_ok;

  always_comb begin
    logic [SLV_PAM_W-1:0] a0;
    logic [SLV_PAM_W-1:0] a1;
    logic [SLV_PED_W-1:0] ped;
    logic any;
    chk_alt_ok = kb_cand_alt_word[SLV_KB_ALT_WORD_W-1:SLV_KB_ALT_PAD_LSB] == '0;
    any = 1'b0;
    for (int alt = 0; alt < SLV_KB_ALT_PER_SLOT; alt++) begin
      if (alt == 0) begin
        a0  = kb_cand_alt_word[0+:SLV_PAM_W];
        a1  = kb_cand_alt_word[SLV_PAM_W+:SLV_PAM_W];
        ped = kb_cand_alt_ped;
      end else begin
        a0  = kb_cand_alt_word[SLV_KB_ALT_B_LSB+(alt-1)*SLV_KB_ALT_W+:SLV_PAM_W];
        a1  = kb_cand_alt_word[SLV_KB_ALT_B_LSB+(alt-1)*SLV_KB_ALT_W+SLV_PAM_W+:SLV_PAM_W];
        ped = kb_cand_alt_word[SLV_KB_ALT_B_LSB+(alt-1)*SLV_KB_ALT_W+ALT_PED_LSB+:SLV_PED_W];
      end
      if ((a0 == '0) != (a1 == '0)) chk_alt_ok = 1'b0;
      if (a0 == '0 && ped != '0) chk_alt_ok = 1'b0;
      if (a0 != '0) any = 1'b1;
      if (alt == SLV_KB_ALT_PER_SLOT - 1 && chk_win_cycle == SLV_VEC_PERIOD - 1 && a0 != '0) begin
        chk_alt_ok = 1'b0;
      end
    end
    if (!any) chk_alt_ok = 1'b0;
  end

  // windows never overlap
  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) kb_cand_start |-> chk_since_start >= SLV_VEC_PERIOD);

  // the best path is always present
  a_best_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) kb_cand_start |-> kb_cand_best_valid);

  a_perm_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) kb_cand_start |-> chk_perm_ok);

  a_alt_form :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
      kb_cand_alt_valid && !kb_cand_start && chk_win_cycle >= SLV_KB_DISC_CYCLES
      && chk_win_cycle < SLV_VEC_PERIOD |-> chk_alt_ok);

  // fixed latency in both directions
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) soft_llr_valid == chk_start_d[SLV_SOFT_LAT-1]);

  // inactive layers, unused bits and erased vectors are zero
  genvar l;
  genvar b;
  generate
    for (l = 0; l < SLV_NUM_LAYER; l = l + 1) begin : g_layer
      a_inactive_zero :
      assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
          soft_llr_valid && (l >= chk_layers_d[SLV_SOFT_LAT-1])
          |-> soft_llr[l*LAYER_LLR_W+:LAYER_LLR_W] == '0);

      a_erased_zero :
      assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
          soft_llr_valid && chk_erase_d[SLV_SOFT_LAT-1]
          |-> soft_llr[l*LAYER_LLR_W+:LAYER_LLR_W] == '0);

      for (b = 0; b < SLV_BITS_MAX; b = b + 1) begin : g_bit
        a_unused_zero :
        assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
            soft_llr_valid && (b >= 2 * (chk_mod_d[SLV_SOFT_LAT-1] + 1))
            |-> soft_llr[(l*SLV_BITS_MAX+b)*SLV_LLR_INT_W+:SLV_LLR_INT_W] == '0);

        a_symmetric_clip :
        assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
            soft_llr_valid |-> soft_llr[(l*SLV_BITS_MAX+b)*SLV_LLR_INT_W+:SLV_LLR_INT_W]
                != {1'b1, {(SLV_LLR_INT_W - 1) {1'b0}}});
      end
    end
  endgenerate

endmodule

bind slv_soft slv_soft_chk u_slv_soft_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .kb_cand_start     (kb_cand_start),
    .kb_cand_best_valid(kb_cand_valid[0]),
    .kb_cand_alt_valid (kb_cand_valid[1]),
    .kb_cand_alt_word  (kb_cand_path[SLV_PATH_W+:SLV_KB_ALT_WORD_W]),
    .kb_cand_alt_ped   (kb_cand_ped[SLV_PED_W+:SLV_PED_W]),
    .soft_in_layers    (soft_in_layers),
    .soft_in_mod       (soft_in_mod),
    .soft_in_erase     (soft_in_erase),
    .soft_in_perm      (soft_in_perm),
    .soft_llr_valid    (soft_llr_valid),
    .soft_llr          (soft_llr)
);
