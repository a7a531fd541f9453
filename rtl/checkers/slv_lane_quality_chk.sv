module slv_lane_quality_chk (
    clk,
    rst_n,
    qr_out_valid,
    kb_cand_start,
    hold_release
);

  `include "slv_params.vh"
  `include "slv_stats.vh"

  input wire clk;
  input wire rst_n;
  input wire qr_out_valid;
  input wire kb_cand_start;
  input wire hold_release;

  // checks start at the first reset
  wire chk_armed;

  slv_chk_arm u_arm (
      .clk     (clk),
      .rst_n   (rst_n),
      .armed   (chk_armed),
      .released()
  );

  int chk_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_held <= 0;
    end else begin
      chk_held <= chk_held + int'(qr_out_valid) - int'(hold_release);
    end
  end

  // r and z of at most four tiles are held
  a_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) chk_held <= SLV_ST_HOLD_DEPTH);

  a_window_has_tile :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) kb_cand_start |-> chk_held > 0);

endmodule

bind slv_lane_quality slv_lane_quality_chk u_lane_quality_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .qr_out_valid (qr_out_valid),
    .kb_cand_start(kb_cand_start),
    .hold_release (lq_p0_q && lq_p0_vec_q == VEC_LAST)
);
