module slv_output_chk #(
    parameter int LLR_LAT = 156,
    parameter int FIFO_BEATS = 128,
    parameter int FIFO_AW = 7,
    parameter int SIDE_DEPTH = 16,
    parameter int SIDE_AW = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             port_en,
    input logic [      2:0] dsp_lane_start,
    input logic [      2:0] lane_llr_valid,
    input logic [     11:0] lane_capture,
    input logic             m_llr_tvalid,
    input logic             m_llr_tready,
    input logic [    127:0] m_llr_tdata,
    input logic [     15:0] m_llr_tkeep,
    input logic             m_llr_tlast,
    input logic [     92:0] m_llr_tuser,
    input logic             out_tile_ret,
    input logic             sched_push,
    input logic [      3:0] sched_push_beats,
    input logic [SIDE_AW:0] sched_wr_ptr_q,
    input logic [SIDE_AW:0] sched_rd_ptr_q,
    input logic             win_go,
    input logic             win_valid_q,
    input logic             win_more,
    input logic             beat_valid_q,
    input logic [FIFO_AW:0] fifo_wr_ptr_q,
    input logic [FIFO_AW:0] fifo_rd_ptr_q,
    input logic             fifo_re,
    input logic             side_push,
    input logic [SIDE_AW:0] side_wr_ptr_q,
    input logic [SIDE_AW:0] side_rd_ptr_q,
    input logic [SIDE_AW:0] side_pop_ptr_q,
    input logic [      3:0] lane_queue_used   [3],
    input logic             out_ev_late_output
);

  // checks start at the first reset
  wire chk_armed;

  slv_chk_arm u_arm (
      .clk     (clk),
      .rst_n   (rst_n),
      .armed   (chk_armed),
      .released()
  );

  // counted from the schedule queue write, two cycles after the lane start
  localparam int LAST_WRITE_AGE = LLR_LAT + 30 + 3 - 2;
  localparam int LANE_QUEUE_DEPTH = 8;

  logic [FIFO_AW:0] fifo_used;
  logic [SIDE_AW:0] side_used;
  logic [SIDE_AW:0] side_unread;
  logic [SIDE_AW:0] sched_used;

  assign fifo_used   = fifo_wr_ptr_q - fifo_rd_ptr_q;
  assign side_used   = side_wr_ptr_q - side_pop_ptr_q;
  assign side_unread = side_wr_ptr_q - side_rd_ptr_q;
  assign sched_used  = sched_wr_ptr_q - sched_rd_ptr_q;

  // llr stream handshake
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
      m_llr_tvalid && !m_llr_tready |=> m_llr_tvalid);

  a_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) m_llr_tvalid && !m_llr_tready |=> $stable(
      {m_llr_tdata, m_llr_tkeep, m_llr_tlast, m_llr_tuser}
  ));

  a_port_guard :
  assert property (@(posedge clk) disable iff (!chk_armed) !port_en |-> !m_llr_tvalid);

  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
      m_llr_tvalid |-> m_llr_tkeep[0] && ((m_llr_tkeep & (m_llr_tkeep + 16'd1)) == 16'd0));

  // fifo and side queue bounds
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) int'(fifo_used) <= FIFO_BEATS);

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) beat_valid_q |-> int'(fifo_used) < FIFO_BEATS);

  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) fifo_re |-> fifo_used != 0);

  a_side_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) int'(side_used) <= SIDE_DEPTH);

  a_side_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) side_push |-> int'(side_used) < SIDE_DEPTH);

  a_side_read_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) fifo_re |-> side_unread != 0);

  a_side_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) out_tile_ret |-> side_used != 0);

  a_sched_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) sched_push |-> int'(sched_used) < SIDE_DEPTH);

  for (genvar lane = 0; lane < 3; lane++) begin : g_lane
    a_lane_queue_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) int'(lane_queue_used[lane]) <= LANE_QUEUE_DEPTH);

    // lanes flag every vector of a tile, padded ones included
    a_llr_on_schedule :
    assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
        lane_llr_valid[lane] == |lane_capture[lane*4+:4]);
  end

  // windows in order and at a fixed offset
  a_start_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) $onehot0(dsp_lane_start));

  a_window_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) win_go |-> !win_more);

  a_last_write_offset :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
      sched_push && sched_push_beats != 4'd0 |-> ##LAST_WRITE_AGE
      beat_valid_q && $past(
      win_valid_q && !win_more, 2
  ));

  // the delay line is as long as the lane and exists only in simulation
  /* verilator lint_off TICKCOUNT */
  a_last_write_origin :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) win_valid_q && !win_more |-> ##2 $past(
      sched_push, LAST_WRITE_AGE
  ));
  /* verilator lint_on TICKCOUNT */

  // late output only for a taken TLAST beat
  a_late_needs_tlast :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) out_ev_late_output |-> $past(
      m_llr_tvalid && m_llr_tready && m_llr_tlast
  ));

endmodule

bind slv_output slv_output_chk #(
    .LLR_LAT   (LLR_LAT),
    .FIFO_BEATS(FIFO_BEATS),
    .FIFO_AW   (FIFO_AW),
    .SIDE_DEPTH(SIDE_DEPTH),
    .SIDE_AW   (SIDE_AW)
) u_output_chk (
    .clk(clk),
    .rst_n(rst_n),
    .port_en(port_en),
    .dsp_lane_start(dsp_lane_start),
    .lane_llr_valid(lane_llr_valid),
    .lane_capture(out_lane_capture),
    .m_llr_tvalid(m_llr_tvalid),
    .m_llr_tready(m_llr_tready),
    .m_llr_tdata(m_llr_tdata),
    .m_llr_tkeep(m_llr_tkeep),
    .m_llr_tlast(m_llr_tlast),
    .m_llr_tuser(m_llr_tuser),
    .out_tile_ret(out_tile_ret),
    .sched_push(out_sched_push),
    .sched_push_beats(out_sched_push_beats),
    .sched_wr_ptr_q(out_sched_wr_ptr_q),
    .sched_rd_ptr_q(out_sched_rd_ptr_q),
    .win_go(out_win_go),
    .win_valid_q(out_win_valid_q),
    .win_more(out_win_more),
    .beat_valid_q(out_beat_valid_q),
    .fifo_wr_ptr_q(u_port.out_port_wr_ptr_q),
    .fifo_rd_ptr_q(u_port.out_port_rd_ptr_q),
    .fifo_re(u_port.out_port_re),
    .side_push(out_win_side_push),
    .side_wr_ptr_q(u_port.out_side_wr_ptr_q),
    .side_rd_ptr_q(u_port.out_side_rd_ptr_q),
    .side_pop_ptr_q(u_port.out_side_pop_ptr_q),
    .lane_queue_used(
    '{
        g_lane[0].u_lane.out_lane_wr_ptr_q - g_lane[0].u_lane.out_lane_rd_ptr_q,
        g_lane[1].u_lane.out_lane_wr_ptr_q - g_lane[1].u_lane.out_lane_rd_ptr_q,
        g_lane[2].u_lane.out_lane_wr_ptr_q - g_lane[2].u_lane.out_lane_rd_ptr_q
    }
    ),
    .out_ev_late_output(out_ev_late_output)
);
