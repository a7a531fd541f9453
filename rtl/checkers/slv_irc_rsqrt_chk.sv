module slv_irc_rsqrt_chk (
    clk,
    rst_n,
    rsqrt_in_valid,
    rsqrt_in_row,
    rsqrt_floored,
    rsqrt_valid,
    rsqrt_row,
    rsqrt_y,
    rsqrt_valid_s1,
    rsqrt_valid_s2,
    rsqrt_valid_s3,
    rsqrt_valid_s4
);

  // the shared parameter files are larger than this checker needs
  /* verilator lint_off UNUSEDPARAM */
  `include "slv_params.vh"
  `include "slv_irc.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LATENCY = 5;
  localparam [SLV_IRC_Y_W-1:0] Y_ONE = 1 << SLV_IRC_Y_FRAC;

  input wire clk;
  input wire rst_n;
  input wire rsqrt_in_valid;
  input wire [1:0] rsqrt_in_row;
  input wire rsqrt_floored;
  input wire rsqrt_valid;
  input wire [1:0] rsqrt_row;
  input wire [SLV_IRC_Y_W-1:0] rsqrt_y;
  input wire rsqrt_valid_s1;
  input wire rsqrt_valid_s2;
  input wire rsqrt_valid_s3;
  input wire rsqrt_valid_s4;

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
  assert property (@(posedge clk) chk_armed && !rst_n |-> !rsqrt_valid_s1 && !rsqrt_valid_s2
      && !rsqrt_valid_s3 && !rsqrt_valid_s4 && !rsqrt_valid);

  // every pivot gives one y with its row, five cycles later
  a_y_after_pivot :
  assert property (@(posedge clk) disable iff (!chk_released)
      rsqrt_in_valid |-> ##LATENCY rsqrt_valid && rsqrt_row == $past(
      rsqrt_in_row, LATENCY
  ));

  a_y_from_pivot :
  assert property (@(posedge clk) disable iff (!chk_released) rsqrt_valid |-> $past(
      rsqrt_in_valid, LATENCY
  ));

  a_floored_with_pivot :
  assert property (@(posedge clk) disable iff (!chk_released) rsqrt_floored |-> rsqrt_in_valid);

  // y is limited to one
  a_y_limit :
  assert property (@(posedge clk) disable iff (!chk_released) rsqrt_valid |-> rsqrt_y <= Y_ONE);

endmodule

bind slv_irc_rsqrt slv_irc_rsqrt_chk u_irc_rsqrt_chk (.*);
