module slv_lane_chk #(
    parameter int CTX_DEPTH = 8
) (
    clk,
    rst_n,
    lane_start,
    qr_out_valid,
    qr_out_perm,
    kb_in_valid,
    kb_cand_start,
    soft_in_perm,
    lane_st_pop,
    lane_llr_valid,
    lane_st_valid
);

  `include "slv_params.vh"
  `include "slv_latency.vh"
  `include "slv_stats.vh"

  input wire clk;
  input wire rst_n;
  input wire lane_start;
  input wire qr_out_valid;
  input wire [SLV_PERM_W-1:0] qr_out_perm;
  input wire kb_in_valid;
  input wire kb_cand_start;
  input wire [SLV_PERM_W-1:0] soft_in_perm;
  input wire lane_st_pop;
  input wire lane_llr_valid;
  input wire lane_st_valid;

  // checks start at the first reset
  wire chk_armed;

  slv_chk_arm u_arm (
      .clk     (clk),
      .rst_n   (rst_n),
      .armed   (chk_armed),
      .released()
  );

  localparam int LastVec = (SLV_TILE_VEC - 1) * SLV_VEC_PERIOD;
  localparam int WinLat = SLV_QR_LAT + SLV_KB_LAT;
  localparam int RecLat = WinLat + LastVec + SLV_ST_Q_LAT;
  localparam int HistLen = SLV_LANE_LLR_LAT + LastVec > RecLat ? SLV_LANE_LLR_LAT + LastVec : RecLat;

  // start history, tiles held up to their fourth window and up to their record
  logic [HistLen-1:0] chk_start_d;
  int unsigned chk_since_start;
  int unsigned chk_since_kb;
  int chk_soft_held;
  int chk_held;
  logic [1:0] chk_win_vec;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_start_d     <= '0;
      chk_since_start <= SLV_LANE_PERIOD;
      chk_since_kb    <= SLV_VEC_PERIOD;
      chk_soft_held   <= 0;
      chk_held        <= 0;
      chk_win_vec     <= '0;
    end else begin
      chk_start_d <= {chk_start_d[HistLen-2:0], lane_start};
      if (lane_start) chk_since_start <= 1;
      else if (chk_since_start < SLV_LANE_PERIOD) chk_since_start <= chk_since_start + 1;
      if (kb_in_valid) chk_since_kb <= 1;
      else if (chk_since_kb < SLV_VEC_PERIOD) chk_since_kb <= chk_since_kb + 1;
      if (kb_cand_start) chk_win_vec <= chk_win_vec + 1'b1;
      chk_soft_held <= chk_soft_held + int'(lane_start) - int'(kb_cand_start && chk_win_vec == 2'd3);
      chk_held <= chk_held + int'(lane_start) - int'(lane_st_pop);
    end
  end

  // permutations from the qr, held until the tile's fourth window
  logic [SLV_PERM_W-1:0] chk_perm_q[$];
  logic chk_perm_match;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_perm_q.delete();
    end else begin
      if (kb_cand_start && chk_win_vec == 2'd3 && chk_perm_q.size() > 0) begin
        void'(chk_perm_q.pop_front());
      end
      if (qr_out_valid) chk_perm_q.push_back(qr_out_perm);
    end
  end

  always_comb begin
    chk_perm_match = chk_perm_q.size() > 0 && chk_perm_q[0] == soft_in_perm;
  end

  function automatic logic started(int unsigned lat);
    return chk_start_d[lat-1];
  endfunction

  // input cadence
  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) lane_start |-> chk_since_start >= SLV_LANE_PERIOD);

  a_search_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) kb_in_valid |-> chk_since_kb >= SLV_VEC_PERIOD);

  // descriptor queue
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) chk_held <= CTX_DEPTH);

  a_queue_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) kb_cand_start |-> chk_soft_held > 0);

  a_pop_after_windows :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) lane_st_pop |-> chk_held > chk_soft_held);

  a_soft_perm :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) kb_cand_start |-> chk_perm_match);

  // fixed schedule from lane start
  a_qr_time :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) qr_out_valid == started(SLV_QR_LAT));

  a_window_time :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) kb_cand_start == (started(
      WinLat
  ) || started(
      WinLat + SLV_VEC_PERIOD
  ) || started(
      WinLat + 2 * SLV_VEC_PERIOD
  ) || started(
      WinLat + 3 * SLV_VEC_PERIOD
  )));

  a_llr_time :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) lane_llr_valid == (started(
      SLV_LANE_LLR_LAT
  ) || started(
      SLV_LANE_LLR_LAT + SLV_VEC_PERIOD
  ) || started(
      SLV_LANE_LLR_LAT + 2 * SLV_VEC_PERIOD
  ) || started(
      SLV_LANE_LLR_LAT + 3 * SLV_VEC_PERIOD
  )));

  a_rec_time :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) lane_st_valid == started(RecLat));

endmodule

// bound into slv_lane_ctx, because the depth parameter cannot be taken through
// a hierarchical name. the two lane outputs are reached upward in slv_lane
bind slv_lane_ctx slv_lane_chk #(
    .CTX_DEPTH(CTX_DEPTH)
) u_slv_lane_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .lane_start    (lane_start),
    .qr_out_valid  (qr_out_valid),
    .qr_out_perm   (qr_out_perm),
    .kb_in_valid   (kb_in_valid),
    .kb_cand_start (kb_cand_start),
    .soft_in_perm  (lane_perm_q[lane_soft_ptr_q]),
    .lane_st_pop   (lane_st_pop),
    .lane_llr_valid(slv_lane.lane_llr_valid),
    .lane_st_valid (slv_lane.lane_st_valid)
);
