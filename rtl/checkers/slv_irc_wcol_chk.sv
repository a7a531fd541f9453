module slv_irc_wcol_chk #(
    parameter TAG_W = 4
) (
    clk,
    rst_n,
    wcol_in_valid,
    wcol_in_tag,
    wcol_out_valid,
    wcol_out_tag,
    wcol_valid_s1,
    wcol_valid_s2
);

  localparam LATENCY = 3;

  input wire clk;
  input wire rst_n;
  input wire wcol_in_valid;
  input wire [TAG_W-1:0] wcol_in_tag;
  input wire wcol_out_valid;
  input wire [TAG_W-1:0] wcol_out_tag;
  input wire wcol_valid_s1;
  input wire wcol_valid_s2;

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
  assert property (@(posedge clk) chk_armed && !rst_n |-> !wcol_valid_s1 && !wcol_valid_s2
      && !wcol_out_valid);

  // every column leaves with its tag three cycles after it came in
  a_out_after_in :
  assert property (@(posedge clk) disable iff (!chk_released)
      wcol_in_valid |-> ##LATENCY wcol_out_valid && wcol_out_tag == $past(
      wcol_in_tag, LATENCY
  ));

  a_out_from_in :
  assert property (@(posedge clk) disable iff (!chk_released) wcol_out_valid |-> $past(
      wcol_in_valid, LATENCY
  ));

endmodule

bind slv_irc_wcol slv_irc_wcol_chk #(.TAG_W(TAG_W)) u_irc_wcol_chk (.*);
