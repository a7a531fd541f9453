module slv_dispatch_chk #(
    parameter int FIFO_BEATS = 128,
    parameter int SIDE_DEPTH = 16
) (
    input logic       clk,
    input logic       rst_n,
    input logic       ing_issue,
    input logic       dsp_can_issue,
    input logic [1:0] dsp_lane_ptr_q,
    input logic [2:0] dsp_lane_start,
    input logic [3:0] dsp_beats,
    input logic       dsp_has_beats,
    input logic [7:0] dsp_beat_credit_q,
    input logic [4:0] dsp_side_credit_q,
    input logic       out_beat_ret,
    input logic       out_tile_ret
);

  // checks start at the first reset
  wire chk_armed;

  slv_chk_arm u_arm (
      .clk     (clk),
      .rst_n   (rst_n),
      .armed   (chk_armed),
      .released()
  );

  localparam int LANE_PERIOD = 40;
  localparam int ISSUE_SPACING = 8;
  localparam int LANE_IN_LAT = 3;

  logic [1:0] chk_lane_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_lane_q <= 2'd0;
    end else if (ing_issue) begin
      chk_lane_q <= (chk_lane_q == 2'd2) ? 2'd0 : chk_lane_q + 2'd1;
    end
  end

  // issue rule
  a_issue_granted :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) ing_issue |-> dsp_can_issue);

  a_issue_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
      ing_issue |=> !ing_issue [* ISSUE_SPACING - 1]);

  // lane order and cadence
  a_pointer_range :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) dsp_lane_ptr_q < 2'd3);

  a_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
      ing_issue |-> ##LANE_IN_LAT dsp_lane_start == (3'b001 << $past(
      chk_lane_q, LANE_IN_LAT
  )));

  a_start_from_issue :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) |dsp_lane_start |-> $past(
      ing_issue, LANE_IN_LAT
  ));

  a_start_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) $onehot0(dsp_lane_start));

  for (genvar lane = 0; lane < 3; lane++) begin : g_cadence
    a_lane_cadence :
    assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
        dsp_lane_start[lane] |=> !dsp_lane_start[lane] [* LANE_PERIOD - 1]);
  end

  // credit stays within its range
  a_beat_credit_max :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) int'(dsp_beat_credit_q) <= FIFO_BEATS);

  a_side_credit_max :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) int'(dsp_side_credit_q) <= SIDE_DEPTH);

  a_beat_credit_cover :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
      ing_issue |-> {4'd0, dsp_beats} <= dsp_beat_credit_q);

  a_side_credit_cover :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
      ing_issue && dsp_has_beats |-> dsp_side_credit_q != 5'd0);

  a_beat_return_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
      out_beat_ret && !ing_issue |-> int'(dsp_beat_credit_q) < FIFO_BEATS);

  a_tile_return_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
      out_tile_ret && !ing_issue |-> int'(dsp_side_credit_q) < SIDE_DEPTH);

endmodule

bind slv_dispatch slv_dispatch_chk #(
    .FIFO_BEATS(FIFO_BEATS),
    .SIDE_DEPTH(SIDE_DEPTH)
) u_dispatch_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .ing_issue        (ing_issue),
    .dsp_can_issue    (dsp_can_issue),
    .dsp_lane_ptr_q   (dsp_lane_ptr_q),
    .dsp_lane_start   (dsp_lane_start),
    .dsp_beats        (dsp_beats),
    .dsp_has_beats    (dsp_has_beats),
    .dsp_beat_credit_q(dsp_beat_credit_q),
    .dsp_side_credit_q(dsp_side_credit_q),
    .out_beat_ret     (out_beat_ret),
    .out_tile_ret     (out_tile_ret)
);
