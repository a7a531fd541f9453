module slv_flow_chk #(
    parameter int FIFO_BEATS = 128,
    parameter int FIFO_AW = 7,
    parameter int SIDE_DEPTH = 16,
    parameter int SIDE_AW = 4
) (
    clk,
    rst_n,
    ing_issue,
    ing_tile_desc,
    dsp_lane_start,
    dsp_lane_desc,
    dsp_beat_credit_q,
    dsp_side_credit_q,
    sched_push,
    sched_wr_ptr_q,
    sched_rd_ptr_q,
    side_push,
    win_user_q,
    win_beats_q,
    beat_valid_q,
    fifo_wr_ptr_q,
    fifo_rd_ptr_q,
    side_wr_ptr_q,
    side_pop_ptr_q,
    port_valid_q,
    m_llr_tvalid,
    m_llr_tready,
    m_llr_tlast,
    m_llr_tuser,
    out_beat_ret,
    out_tile_ret
);

  `include "slv_params.vh"
  `include "slv_tile_desc.vh"
  `include "slv_axis.vh"
  `include "slv_latency.vh"

  input logic clk;
  input logic rst_n;
  input logic ing_issue;
  input logic [SLV_TD_W-1:0] ing_tile_desc;
  input logic [SLV_NUM_LANE-1:0] dsp_lane_start;
  input logic [SLV_TD_W-1:0] dsp_lane_desc;
  input logic [7:0] dsp_beat_credit_q;
  input logic [4:0] dsp_side_credit_q;
  input logic sched_push;
  input logic [SIDE_AW:0] sched_wr_ptr_q;
  input logic [SIDE_AW:0] sched_rd_ptr_q;
  input logic side_push;
  input logic [SLV_LLR_USER_W-1:0] win_user_q;
  input logic [SLV_BEATS_W-1:0] win_beats_q;
  input logic beat_valid_q;
  input logic [FIFO_AW:0] fifo_wr_ptr_q;
  input logic [FIFO_AW:0] fifo_rd_ptr_q;
  input logic [SIDE_AW:0] side_wr_ptr_q;
  input logic [SIDE_AW:0] side_pop_ptr_q;
  input logic port_valid_q;
  input logic m_llr_tvalid;
  input logic m_llr_tready;
  input logic m_llr_tlast;
  input logic [SLV_LLR_USER_W-1:0] m_llr_tuser;
  input logic out_beat_ret;
  input logic out_tile_ret;

  // checks arm at the first reset, because the state before it is random
  reg chk_armed_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      chk_armed_q <= 1'b1;
    end
  end

  // ages counted from the issue cycle
  localparam int START_AGE = SLV_LANE_IN_LAT;
  localparam int LAST_WRITE_AGE = SLV_LANE_IN_LAT + SLV_LANE_LLR_LAT + (SLV_TILE_VEC - 1) * SLV_VEC_PERIOD
      + SLV_OUT_WR_LAT;
  localparam int WIN_END_AGE = LAST_WRITE_AGE - 2;
  localparam int PORT_DELAY = 3;
  localparam int TAG_W = SIDE_AW + 1;

  function automatic logic [3:0] desc_beats(input logic [SLV_TD_W-1:0] desc);
    int nvalid;
    int llrs;
    nvalid = 0;
    for (int vec = 0; vec < SLV_TILE_VEC; vec++) nvalid += int'(desc[SLV_TD_VMASK_LSB+vec]);
    llrs = nvalid * int'(desc[SLV_TD_LAYERS_LSB+:SLV_LAYERS_W]) * (2 * int'(desc[SLV_TD_MOD_LSB+:SLV_MOD_W]) + 2);
    return 4'((llrs + SLV_LLR_PER_BEAT - 1) / SLV_LLR_PER_BEAT);
  endfunction

  function automatic logic [SLV_LLR_USER_W-1:0] desc_user(input logic [SLV_TD_W-1:0] desc);
    logic [SLV_LLR_USER_W-1:0] user;
    user[SLV_LU_RNTI_LSB+:SLV_RNTI_W] = desc[SLV_TD_RNTI_LSB+:SLV_RNTI_W];
    user[SLV_LU_SLOT_LSB+:SLV_SLOT_W] = desc[SLV_TD_SLOT_LSB+:SLV_SLOT_W];
    user[SLV_LU_SYM_LSB+:SLV_SYM_W] = desc[SLV_TD_SYM_LSB+:SLV_SYM_W];
    user[SLV_LU_TIME_LSB+:SLV_TIME_W] = desc[SLV_TD_TIME_LSB+:SLV_TIME_W];
    user[SLV_LU_ERASE_LSB] = desc[SLV_TD_ERASE_LSB];
    return user;
  endfunction

  // tiles from issue until their last beat leaves the port
  logic [15:0] cycle_q;
  logic [15:0] tile_issue_q[SIDE_DEPTH];
  logic [3:0] tile_beats_q[SIDE_DEPTH];
  logic tile_last_q[SIDE_DEPTH];
  logic [SLV_NUM_LANE-1:0] tile_lane_q[SIDE_DEPTH];
  logic [SLV_LLR_USER_W-1:0] tile_user_q[SIDE_DEPTH];
  logic [TAG_W-1:0] issued_q;
  logic [TAG_W-1:0] started_q;
  logic [TAG_W-1:0] merged_q;
  logic [TAG_W-1:0] written_q;
  logic [TAG_W-1:0] left_q;
  logic [3:0] write_beat_q;
  logic [3:0] leave_beat_q;
  logic [SLV_NUM_LANE-1:0] issue_lane_q;

  logic [SIDE_AW-1:0] start_idx;
  logic [SIDE_AW-1:0] merge_idx;
  logic [SIDE_AW-1:0] write_idx;
  logic [SIDE_AW-1:0] leave_idx;
  logic [3:0] issue_beats;
  logic [SLV_LLR_USER_W-1:0] lane_user;
  logic start_due;
  logic merge_due;
  logic write_due;
  logic write_end;
  logic leave;
  logic leave_end;
  logic [TAG_W-1:0] in_flight;

  assign start_idx = started_q[SIDE_AW-1:0];
  assign merge_idx = merged_q[SIDE_AW-1:0];
  assign write_idx = written_q[SIDE_AW-1:0];
  assign leave_idx = left_q[SIDE_AW-1:0];
  assign issue_beats = desc_beats(ing_tile_desc);
  assign lane_user = desc_user(dsp_lane_desc);
  assign in_flight = issued_q - left_q;

  assign start_due = started_q != issued_q && cycle_q - tile_issue_q[start_idx] == 16'(START_AGE);
  assign merge_due = merged_q != issued_q
      && cycle_q - tile_issue_q[merge_idx] + 16'(tile_beats_q[merge_idx]) == 16'(WIN_END_AGE + 1);
  assign write_due = written_q != issued_q
      && cycle_q - tile_issue_q[write_idx] + 16'(tile_beats_q[write_idx]) == 16'(LAST_WRITE_AGE + 1) + 16'(write_beat_q);
  assign write_end = write_beat_q == tile_beats_q[write_idx] - 4'd1;
  assign leave = m_llr_tvalid && m_llr_tready;
  assign leave_end = leave_beat_q == tile_beats_q[leave_idx] - 4'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
      issued_q <= '0;
      started_q <= '0;
      merged_q <= '0;
      written_q <= '0;
      left_q <= '0;
      write_beat_q <= '0;
      leave_beat_q <= '0;
      issue_lane_q <= 3'b001;
    end else begin
      cycle_q <= cycle_q + 1'b1;

      if (ing_issue) begin
        issued_q <= issued_q + 1'b1;
        issue_lane_q <= {issue_lane_q[SLV_NUM_LANE-2:0], issue_lane_q[SLV_NUM_LANE-1]};
      end

      if (|dsp_lane_start) started_q <= started_q + 1'b1;
      if (side_push) merged_q <= merged_q + 1'b1;

      if (beat_valid_q) begin
        write_beat_q <= write_end ? 4'd0 : write_beat_q + 4'd1;
        if (write_end) written_q <= written_q + 1'b1;
      end

      if (leave) begin
        leave_beat_q <= leave_end ? 4'd0 : leave_beat_q + 4'd1;
        if (leave_end) left_q <= left_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && ing_issue) begin
      tile_issue_q[issued_q[SIDE_AW-1:0]] <= cycle_q;
      tile_beats_q[issued_q[SIDE_AW-1:0]] <= issue_beats;
      tile_last_q[issued_q[SIDE_AW-1:0]]  <= ing_tile_desc[SLV_TD_LAST_LSB];
      tile_lane_q[issued_q[SIDE_AW-1:0]]  <= issue_lane_q;
      tile_user_q[issued_q[SIDE_AW-1:0]]  <= desc_user(ing_tile_desc);
    end
  end

  logic [TAG_W-1:0] written_ahead;
  logic [15:0] beats_in_flight;
  logic [FIFO_AW:0] fifo_used;
  logic [SIDE_AW:0] side_used;
  logic [SIDE_AW:0] sched_used;

  always_comb begin
    beats_in_flight = '0;
    for (int rank = 0; rank < SIDE_DEPTH; rank++) begin
      if (TAG_W'(rank) < in_flight) beats_in_flight += 16'(tile_beats_q[SIDE_AW'(left_q+TAG_W'(rank))]);
    end
  end

  assign written_ahead = written_q - left_q;
  assign fifo_used = fifo_wr_ptr_q - fifo_rd_ptr_q;
  assign side_used = side_wr_ptr_q - side_pop_ptr_q;
  assign sched_used = sched_wr_ptr_q - sched_rd_ptr_q;

  // the proofs assume that the ingest never issues a tile without beats
  a_issue_has_beats :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) ing_issue |-> issue_beats != 4'd0);

  // order: lane starts and windows in issue order, port beats of the oldest tile
  a_start_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
      |dsp_lane_start |-> start_due && dsp_lane_start == tile_lane_q[start_idx]
      && lane_user == tile_user_q[start_idx]);

  a_start_on_time :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) start_due |-> |dsp_lane_start);

  a_merge_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
      side_push |-> merge_due && win_user_q == tile_user_q[merge_idx] && win_beats_q == tile_beats_q[merge_idx]);

  a_merge_on_time :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) merge_due |-> side_push);

  a_port_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
      m_llr_tvalid |-> in_flight != '0 && m_llr_tuser == tile_user_q[leave_idx]);

  // latency: every beat written in its tile's window, which ends at the fixed age
  a_write_in_window :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) beat_valid_q |-> write_due);

  a_write_on_time :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) write_due |-> beat_valid_q);

  for (genvar beats = 1; beats <= SLV_TILE_BEATS_MAX; beats++) begin : g_window
    a_write_window :
    assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
        ing_issue && issue_beats == 4'(beats) |-> ##(LAST_WRITE_AGE - beats + 1) beat_valid_q [* beats]);
  end

  // credit: the fifo, side queue and schedule queue never overflow, and both
  // credits equal the space not held by tiles in flight
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) beat_valid_q |-> int'(fifo_used) < FIFO_BEATS);

  a_side_room :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) side_push |-> int'(side_used) < SIDE_DEPTH);

  a_sched_room :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) sched_push |-> int'(sched_used) < SIDE_DEPTH);

  a_beat_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
      int'(dsp_beat_credit_q) == FIFO_BEATS - int'(beats_in_flight) + int'(leave_beat_q));

  a_side_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
      int'(dsp_side_credit_q) == SIDE_DEPTH - int'(in_flight));

  // nothing lost or duplicated: each tile leaves with its own beat count
  a_leave_written :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
      leave |-> written_ahead != '0 || leave_beat_q < write_beat_q);

  a_leave_last :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
      leave |-> m_llr_tlast == (leave_end && tile_last_q[leave_idx]));

  a_tile_return :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) out_tile_ret == (leave && leave_end));

  a_beat_return :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) out_beat_ret == leave);

  a_offer_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) beat_valid_q |-> ##PORT_DELAY port_valid_q);

endmodule

bind slv_top slv_flow_chk u_flow_chk (
    .clk              (clk),
    .rst_n            (top_rst_n),
    .ing_issue        (ing_issue),
    .ing_tile_desc    (ing_tile_desc),
    .dsp_lane_start   (dsp_lane_start),
    .dsp_lane_desc    (dsp_lane_desc),
    .dsp_beat_credit_q(u_dispatch.dsp_beat_credit_q),
    .dsp_side_credit_q(u_dispatch.dsp_side_credit_q),
    .sched_push       (u_output.out_sched_push),
    .sched_wr_ptr_q   (u_output.out_sched_wr_ptr_q),
    .sched_rd_ptr_q   (u_output.out_sched_rd_ptr_q),
    .side_push        (u_output.out_win_side_push),
    .win_user_q       (u_output.out_win_user_q),
    .win_beats_q      (u_output.out_win_beats_q),
    .beat_valid_q     (u_output.out_beat_valid_q),
    .fifo_wr_ptr_q    (u_output.u_port.out_port_wr_ptr_q),
    .fifo_rd_ptr_q    (u_output.u_port.out_port_rd_ptr_q),
    .side_wr_ptr_q    (u_output.u_port.out_side_wr_ptr_q),
    .side_pop_ptr_q   (u_output.u_port.out_side_pop_ptr_q),
    .port_valid_q     (u_output.u_port.out_port_valid_q),
    .m_llr_tvalid     (m_llr_tvalid),
    .m_llr_tready     (m_llr_tready),
    .m_llr_tlast      (m_llr_tlast),
    .m_llr_tuser      (m_llr_tuser),
    .out_beat_ret     (out_beat_ret),
    .out_tile_ret     (out_tile_ret)
);
