module slv_lane_quality_chk (
    clk,
    rst_n,
    qr_out_valid,
    qr_out_perm,
    kb_cand_start,
    hold_release,
    lane_st_valid,
    rec_perm
);

  `include "slv_params.vh"
  `include "slv_stats.vh"

  input wire clk;
  input wire rst_n;
  input wire qr_out_valid;
  input wire [SLV_PERM_W-1:0] qr_out_perm;
  input wire kb_cand_start;
  input wire hold_release;
  input wire lane_st_valid;
  input wire [SLV_PERM_W-1:0] rec_perm;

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

  // permutations from the qr, one per record in tile order
  logic [SLV_PERM_W-1:0] chk_perm_q[$];
  logic chk_perm_match;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_perm_q.delete();
    end else begin
      if (lane_st_valid && chk_perm_q.size() > 0) void'(chk_perm_q.pop_front());
      if (qr_out_valid) chk_perm_q.push_back(qr_out_perm);
    end
  end

  always_comb begin
    chk_perm_match = chk_perm_q.size() > 0 && chk_perm_q[0] == rec_perm;
  end

  // r and z of at most four tiles are held
  a_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) chk_held <= SLV_ST_HOLD_DEPTH);

  a_rec_perm :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) lane_st_valid |-> chk_perm_match);

  a_window_has_tile :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) kb_cand_start |-> chk_held > 0);

endmodule

bind slv_lane_quality slv_lane_quality_chk u_lane_quality_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .qr_out_valid (qr_out_valid),
    .qr_out_perm  (qr_out_perm),
    .kb_cand_start(kb_cand_start),
    .hold_release (lq_p0_q && lq_p0_vec_q == VEC_LAST),
    .lane_st_valid(lane_st_valid),
    .rec_perm     (lane_st_rec[SLV_ST_PERM_LSB+:SLV_PERM_W])
);
