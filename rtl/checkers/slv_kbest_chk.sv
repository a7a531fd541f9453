module slv_kbest_chk (
    clk,
    rst_n,
    kb_in_valid,
    kb_cand_start,
    kb_cand_valid,
    kb_cand_path,
    kb_cand_ped
);

  `include "slv_params.vh"
  `include "slv_kbest.vh"

  input wire clk;
  input wire rst_n;
  input wire kb_in_valid;
  input wire kb_cand_start;
  input wire [SLV_KB_CAND_LANES-1:0] kb_cand_valid;
  input wire [SLV_KB_CAND_PATH_W-1:0] kb_cand_path;
  input wire [SLV_KB_CAND_PED_W-1:0] kb_cand_ped;

  // checks arm at the first reset, because the state before it is random
  reg chk_armed_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      chk_armed_q <= 1'b1;
    end
  end

  localparam LAT = SLV_KB_LAT;
  localparam VEC_PERIOD = SLV_VEC_PERIOD;

  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) kb_in_valid |-> ##LAT kb_cand_start);
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) kb_cand_start |-> $past(kb_in_valid, LAT));

  // the best path always opens the window
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) kb_cand_start |-> kb_cand_valid[0]);

  // input contract
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) kb_in_valid |=> !kb_in_valid [* VEC_PERIOD - 1]);

  // window cycle and the best path's symbols
  localparam PAM = SLV_PAM_W;
  localparam ALT = SLV_KB_ALT_W;

  reg [3:0] chk_cycle_q;
  reg [PAM-1:0] chk_best_a0_q;
  reg [PAM-1:0] chk_best_a1_q;
  wire chk_on;
  wire [3:0] chk_cycle;
  wire [PAM-1:0] chk_best_a0;
  wire [PAM-1:0] chk_best_a1;
  wire [SLV_KB_ALT_WORD_W-1:0] chk_word;
  wire [ALT-1:0] chk_alt[0:SLV_KB_ALT_PER_SLOT-1];
  wire [SLV_KB_ALT_PER_SLOT-1:0] chk_alt_on;
  wire [SLV_KB_ALT_PER_SLOT-1:0] chk_alt_col0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_cycle_q <= 4'd0;
    end else if (kb_cand_start) begin
      chk_cycle_q <= 4'd1;
    end else if (chk_cycle_q != 4'd0 && chk_cycle_q < VEC_PERIOD - 1) begin
      chk_cycle_q <= chk_cycle_q + 4'd1;
    end else begin
      chk_cycle_q <= 4'd0;
    end
  end

  always @(posedge clk) begin
    if (kb_cand_start) begin
      chk_best_a0_q <= kb_cand_path[0+:PAM];
      chk_best_a1_q <= kb_cand_path[PAM+:PAM];
    end
  end

  assign chk_on = kb_cand_start | (chk_cycle_q != 4'd0);
  assign chk_cycle = kb_cand_start ? 4'd0 : chk_cycle_q;
  assign chk_best_a0 = kb_cand_start ? kb_cand_path[0+:PAM] : chk_best_a0_q;
  assign chk_best_a1 = kb_cand_start ? kb_cand_path[PAM+:PAM] : chk_best_a1_q;
  assign chk_word = kb_cand_path[SLV_PATH_W+:SLV_KB_ALT_WORD_W];
  assign chk_alt[0] = {kb_cand_ped[SLV_PED_W+:SLV_PED_W], chk_word[0+:2*PAM]};
  assign chk_alt[1] = chk_word[SLV_KB_ALT_B_LSB+:ALT];
  assign chk_alt[2] = chk_word[SLV_KB_ALT_C_LSB+:ALT];

  // a path in slot 1 leaves the upper half of the widened slot clear
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) chk_on && chk_cycle < SLV_KB_DISC_CYCLES |-> chk_word[
      SLV_KB_ALT_WORD_W-1:SLV_PATH_W] == 0);

  // alternative slots
  genvar a;
  generate
    for (a = 0; a < SLV_KB_ALT_PER_SLOT; a = a + 1) begin : g_alt
      wire [PAM-1:0] chk_a0;
      wire [PAM-1:0] chk_a1;
      wire chk_slot;

      assign chk_a0 = chk_alt[a][0+:PAM];
      assign chk_a1 = chk_alt[a][PAM+:PAM];
      assign chk_slot = chk_on && chk_cycle >= SLV_KB_DISC_CYCLES;
      assign chk_alt_on[a] = chk_a0 != 0;
      assign chk_alt_col0[a] = chk_cycle == SLV_KB_DISC_CYCLES || (chk_cycle == SLV_KB_DISC_CYCLES + 1 && a == 0);

      // a present alternative holds two odd symbols, a missing one is all zero
      assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) chk_slot && chk_alt_on[a] |-> chk_a0[0] && chk_a1[0]);
      assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) chk_slot && !chk_alt_on[a] |-> chk_alt[a] == 0);

      // column-0 alternatives keep the best path's column 1 and change its column 0
      assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) chk_slot && chk_alt_on[a] && chk_alt_col0[a] |-> chk_a1 == chk_best_a1 && chk_a0 != chk_best_a0);

      // column-1 alternatives change the best path's column 1
      assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) chk_slot && chk_alt_on[a] && !chk_alt_col0[a] |-> chk_a1 != chk_best_a1);
    end
  endgenerate

  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) chk_on && chk_cycle >= SLV_KB_DISC_CYCLES |-> kb_cand_valid[1] == |chk_alt_on);
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) chk_on && chk_cycle >= SLV_KB_DISC_CYCLES |-> chk_word[
      SLV_KB_ALT_WORD_W-1:SLV_KB_ALT_PAD_LSB] == 0);
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) chk_on && chk_cycle == VEC_PERIOD - 1 |-> chk_alt[2] == 0);

  // every slot is empty outside a window, and an invalid slot carries zeros
  wire [SLV_PATH_W-1:0] chk_lane2_path;
  wire [SLV_PED_W-1:0] chk_lane2_ped;

  assign chk_lane2_path = kb_cand_path[SLV_KB_LANE2_LSB+:SLV_PATH_W];
  assign chk_lane2_ped  = kb_cand_ped[2*SLV_PED_W+:SLV_PED_W];

  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) !chk_on |-> kb_cand_valid == 0);
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) !kb_cand_valid[0] |-> kb_cand_path[0+:SLV_PATH_W] == 0 && kb_cand_ped[0+:SLV_PED_W] == 0);
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) !kb_cand_valid[1] |-> chk_word == 0 && kb_cand_ped[SLV_PED_W+:SLV_PED_W] == 0);
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) !kb_cand_valid[2] |-> chk_lane2_path == 0 && chk_lane2_ped == 0);

  // slot 2 opens in window cycle 2, and its paths come from levels 4 and up, so columns 0 to 3 are active
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) chk_on && chk_cycle < SLV_KB_RANK_WIN0 |-> !kb_cand_valid[2]);
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) kb_cand_valid[2] |-> chk_lane2_path[0] && chk_lane2_path[PAM] && chk_lane2_path[2*PAM] && chk_lane2_path[3*PAM]);

endmodule

module slv_kbest_level_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        pop_valid,
    input wire        pop_first,
    input wire [23:0] pop_ped
);

  // checks arm at the first reset, because the state before it is random
  reg chk_armed_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      chk_armed_q <= 1'b1;
    end
  end

  // survivors of one vector leave in nondecreasing distance order
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) pop_valid && !pop_first && $past(
      pop_valid
  ) |-> pop_ped >= $past(
      pop_ped
  ));

  // once a level runs out of candidates it stays empty for that vector
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) pop_valid && !pop_first |-> $past(
      pop_valid
  ));

endmodule

bind slv_kbest slv_kbest_chk u_kbest_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .kb_in_valid  (kb_in_valid),
    .kb_cand_start(kb_cand_start),
    .kb_cand_valid(kb_cand_valid),
    .kb_cand_path (kb_cand_path),
    .kb_cand_ped  (kb_cand_ped)
);

bind slv_kbest_level slv_kbest_level_chk u_kbest_level_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .pop_valid(lv_pop_valid),
    .pop_first(lv_tl_vld[POP_T]),
    .pop_ped  (lv_pop_ped)
);
