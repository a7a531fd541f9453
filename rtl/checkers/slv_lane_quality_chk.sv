`include "../checkers/slv_chk_arm.sv"

module slv_lane_quality_chk (
    clk,
    rst_n,
    lane_start,
    qr_out_valid,
    kb_cand_start,
    hold_release,
    lane_st_valid
);

  `include "slv_params.vh"
  `include "slv_latency.vh"
  `include "slv_stats.vh"

  input wire clk;
  input wire rst_n;
  input wire lane_start;
  input wire qr_out_valid;
  input wire kb_cand_start;
  input wire hold_release;
  input wire lane_st_valid;

  localparam int RecLat = SLV_QR_LAT + SLV_KB_LAT + (SLV_TILE_VEC - 1) * SLV_VEC_PERIOD + SLV_ST_Q_LAT;
  localparam int DqDepth = 8;

  // checks start at the first reset
  wire chk_armed;

  slv_chk_arm u_arm (
      .clk     (clk),
      .rst_n   (rst_n),
      .armed   (chk_armed),
      .released()
  );

  logic [RecLat:0] chk_start_d;
  int chk_held;
  int chk_queued;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_start_d <= '0;
      chk_held    <= 0;
      chk_queued  <= 0;
    end else begin
      chk_start_d <= {chk_start_d[RecLat-1:0], lane_start};
      chk_held    <= chk_held + int'(qr_out_valid) - int'(hold_release);
      chk_queued  <= chk_queued + int'(lane_start) - int'(lane_st_valid);
    end
  end

  // one record per tile, at a fixed time after its start
  a_rec_time :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) lane_st_valid == chk_start_d[RecLat-1]);

  // r and z of at most four tiles are held, and the descriptor queue never overflows
  a_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) chk_held <= SLV_ST_HOLD_DEPTH);

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) chk_queued <= DqDepth);

  a_window_has_tile :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) kb_cand_start |-> chk_held > 0);

endmodule

bind slv_lane_quality slv_lane_quality_chk u_lane_quality_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .lane_start   (lane_start),
    .qr_out_valid (qr_out_valid),
    .kb_cand_start(kb_cand_start),
    .hold_release (lq_p0_q && lq_p0_vec_q == VEC_LAST),
    .lane_st_valid(lane_st_valid)
);
