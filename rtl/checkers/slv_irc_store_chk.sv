module slv_irc_store_chk (
    clk,
    rst_n,
    ws_act_bank,
    ws_wr_bank,
    ws_swap,
    ws_retag,
    ws_wr_en,
    ws_wr_prb,
    ws_clr_en,
    ws_clr_prb,
    ws_rd_en,
    ws_rd_prb,
    ws_rd_valid,
    ws_valid_q
);

  // the shared parameter files are larger than this checker needs
  /* verilator lint_off UNUSEDPARAM */
  `include "slv_params.vh"
  `include "slv_irc.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [SLV_BANK_W-1:0] ws_act_bank;
  input wire [SLV_BANK_W-1:0] ws_wr_bank;
  input wire ws_swap;
  input wire ws_retag;
  input wire ws_wr_en;
  input wire [SLV_WS_AW-1:0] ws_wr_prb;
  input wire ws_clr_en;
  input wire [SLV_WS_AW-1:0] ws_clr_prb;
  input wire ws_rd_en;
  input wire [SLV_WS_AW-1:0] ws_rd_prb;
  input wire ws_rd_valid;
  input wire [SLV_NUM_PRB-1:0] ws_valid_q[0:SLV_NUM_BANK-1];

  // checks start one edge after the first reset ends
  wire chk_released;

  slv_chk_arm u_arm (
      .clk     (clk),
      .rst_n   (rst_n),
      .armed   (),
      .released(chk_released)
  );

  // bank roles follow the channel store's, which change only with the swap
  a_bank_apart :
  assert property (@(posedge clk) disable iff (!chk_released) ws_act_bank != ws_wr_bank);

  a_bank_swap :
  assert property (@(posedge clk) disable iff (!chk_released) ws_swap |=> ws_act_bank == $past(
      ws_wr_bank
  ));

  a_bank_steady :
  assert property (@(posedge clk) disable iff (!chk_released) !ws_swap |=> $stable(
      ws_act_bank
  ) && $stable(
      ws_wr_bank
  ));

  // the write bank is never written in a swap, so a read and a write never meet in one bank
  a_no_write_in_swap :
  assert property (@(posedge clk) disable iff (!chk_released) ws_swap |-> !ws_wr_en && !ws_clr_en);

  a_no_write_in_retag :
  assert property (@(posedge clk) disable iff (!chk_released) ws_retag |-> !ws_wr_en && !ws_clr_en);

  a_prb_range :
  assert property (@(posedge clk) disable iff (!chk_released)
      (ws_wr_en |-> ws_wr_prb < SLV_NUM_PRB) and (ws_clr_en |-> ws_clr_prb < SLV_NUM_PRB));

  // the ingest's checker keeps its reads below prb 273, the store itself answers higher ones
  a_read_past_end :
  assert property (@(posedge clk) disable iff (!chk_released)
      ws_rd_en && ws_rd_prb >= SLV_NUM_PRB |=> !ws_rd_valid);

  // the bank that a swap makes the write bank starts with every valid bit clear
  a_swap_clears :
  assert property (@(posedge clk) disable iff (!chk_released) ws_swap |=> ws_valid_q[ws_wr_bank] == '0);

  // after a retag the write bank stays empty until a write, as the channel store's does
  a_retag_clears :
  assert property (@(posedge clk) disable iff (!chk_released)
      ws_retag |=> ws_valid_q[ws_wr_bank] == '0 until_with ws_wr_en);

  // a valid bit rises only with a write of that prb into the write bank
  reg [SLV_NUM_PRB-1:0] prev_valid_q[0:SLV_NUM_BANK-1];
  reg                   prev_wr_q;
  reg [ SLV_BANK_W-1:0] prev_bank_q;
  reg [  SLV_WS_AW-1:0] prev_prb_q;
  reg                   prev_swap_q;

  always @(posedge clk) begin
    prev_valid_q <= ws_valid_q;
    prev_wr_q    <= ws_wr_en;
    prev_bank_q  <= ws_wr_bank;
    prev_prb_q   <= ws_wr_prb;
    prev_swap_q  <= ws_swap;
  end

  genvar bank_idx;
  generate
    for (bank_idx = 0; bank_idx < SLV_NUM_BANK; bank_idx = bank_idx + 1) begin : g_bank
      wire [SLV_NUM_PRB-1:0] risen = ws_valid_q[bank_idx] & ~prev_valid_q[bank_idx];

      a_valid_rise :
      assert property (@(posedge clk) disable iff (!chk_released) $past(
          chk_released
      ) |-> risen == '0 ||
          (prev_wr_q && prev_bank_q == bank_idx && risen == (SLV_NUM_PRB'(1) << prev_prb_q)));
    end
  endgenerate

  // the active bank's valid bits never change between swaps
  a_active_frozen :
  assert property (@(posedge clk) disable iff (!chk_released) $past(
      chk_released
  ) && !prev_swap_q |-> ws_valid_q[ws_act_bank] == prev_valid_q[ws_act_bank]);

endmodule

bind slv_irc_store slv_irc_store_chk u_irc_store_chk (.*);
