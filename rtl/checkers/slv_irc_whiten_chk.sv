module slv_irc_whiten_chk #(
    parameter TAG_W = 2
) (
    clk,
    rst_n,
    wh_in_valid,
    wh_in_y,
    wh_in_tag,
    wh_out_valid,
    wh_out_y,
    wh_out_tag,
    wh_valid_a,
    wh_en_b
);

  // the shared parameter files are larger than this checker needs
  /* verilator lint_off UNUSEDPARAM */
  `include "slv_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LATENCY = 2;

  input wire clk;
  input wire rst_n;
  input wire wh_in_valid;
  input wire [SLV_VEC_W-1:0] wh_in_y;
  input wire [TAG_W-1:0] wh_in_tag;
  input wire wh_out_valid;
  input wire [SLV_VEC_W-1:0] wh_out_y;
  input wire [TAG_W-1:0] wh_out_tag;
  input wire wh_valid_a;
  input wire wh_en_b;

  // checks start one edge after the first reset ends
  wire chk_armed;
  wire chk_released;

  slv_chk_arm u_arm (
      .clk     (clk),
      .rst_n   (rst_n),
      .armed   (chk_armed),
      .released(chk_released)
  );

  a_reset_idle :
  assert property (@(posedge clk) chk_armed && !rst_n |-> !wh_valid_a && !wh_out_valid);

  // every re leaves with its tag two cycles after it came in
  a_out_after_in :
  assert property (@(posedge clk) disable iff (!chk_released)
      wh_in_valid |-> ##LATENCY wh_out_valid && wh_out_tag == $past(
      wh_in_tag, LATENCY
  ));

  a_out_from_in :
  assert property (@(posedge clk) disable iff (!chk_released) wh_out_valid |-> $past(
      wh_in_valid, LATENCY
  ));

  // with the whitening off an re leaves unchanged
  a_plain_unchanged :
  assert property (@(posedge clk) disable iff (!chk_released)
      wh_out_valid && !wh_en_b |-> wh_out_y == $past(
      wh_in_y, LATENCY
  ));

endmodule

bind slv_irc_whiten slv_irc_whiten_chk #(.TAG_W(TAG_W)) u_irc_whiten_chk (.*);
