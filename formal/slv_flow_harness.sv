module slv_flow_harness (
    input logic       clk,
    input logic       offer,
    input logic [3:0] offer_vmask,
    input logic [2:0] offer_layers,
    input logic [1:0] offer_mod,
    input logic       offer_last,
    input logic       port_en,
    input logic       sink_ready
);

  `include "slv_params.vh"
  `include "slv_tile_desc.vh"
  `include "slv_axis.vh"

  localparam int LLR_LAT = 2;
  localparam int FIFO_BEATS = 16;
  localparam int FIFO_AW = 4;
  localparam int SIDE_DEPTH = 4;
  localparam int SIDE_AW = 2;
  localparam int TAG_W = SIDE_AW + 1;
  localparam int AGE_W = 6;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam int META_W = SLV_LLR_USER_W + SLV_KEEP_W + 2;

  // ages counted from the issue cycle
  localparam logic [7:0] START_AGE = 8'(SLV_LANE_IN_LAT);
  localparam logic [7:0] PUSH_AGE = START_AGE + 8'd2;
  localparam logic [7:0] LAST_WRITE_AGE = 8'(SLV_LANE_IN_LAT + LLR_LAT + (SLV_TILE_VEC - 1) * SLV_VEC_PERIOD + 3);
  localparam logic [7:0] WIN_END_AGE = LAST_WRITE_AGE - 8'd2;
  localparam logic [7:0] PORT_DELAY = 8'd3;

  // reset in the first cycle only
  logic rst_done_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    rst_done_q <= 1'b1;
  end

  assign rst_n = rst_done_q;

  // offered descriptor, tagged with its issue number
  logic [TAG_W-1:0] issued_q;
  logic [SLV_TD_W-1:0] tile_desc;
  logic can_issue;
  logic issue;

  always_comb begin
    tile_desc = '0;
    tile_desc[SLV_TD_VMASK_LSB+:SLV_TILE_VEC] = offer_vmask;
    tile_desc[SLV_TD_LAYERS_LSB+:SLV_LAYERS_W] = offer_layers;
    tile_desc[SLV_TD_MOD_LSB+:SLV_MOD_W] = offer_mod;
    tile_desc[SLV_TD_LAST_LSB] = offer_last;
    tile_desc[SLV_TD_RNTI_LSB+:TAG_W] = issued_q;
  end

  assign issue = rst_n && offer && can_issue;

  // the ingest forms no tile without valid vectors, and no more layers than antennas
  always_comb begin
    assume (offer_vmask != 4'd0);
    assume (offer_layers >= 3'd1 && offer_layers <= 3'd4);
  end

  // dispatcher and output unit; the output unit takes the lanes' vectors on
  // its own schedule, so the lanes are left out and their llrs tied off
  logic [SLV_NUM_LANE-1:0] lane_start;
  logic [SLV_TD_W-1:0] lane_desc;
  logic beat_ret;
  logic tile_ret;
  logic m_valid;
  logic [SLV_AXIS_W-1:0] m_data;
  logic [SLV_KEEP_W-1:0] m_keep;
  logic m_last;
  logic [SLV_LLR_USER_W-1:0] m_user;

  slv_dispatch #(
      .FIFO_BEATS(FIFO_BEATS),
      .SIDE_DEPTH(SIDE_DEPTH)
  ) u_dispatch (
      .clk           (clk),
      .rst_n         (rst_n),
      .ing_tile_desc (tile_desc),
      .dsp_can_issue (can_issue),
      .ing_issue     (issue),
      .ing_tile_y    ('0),
      .dsp_cs_rd     (),
      .dsp_cs_tile   (),
      .cs_h          ('0),
      .dsp_lane_start(lane_start),
      .dsp_lane_h    (),
      .dsp_lane_y    (),
      .dsp_lane_desc (lane_desc),
      .out_beat_ret  (beat_ret),
      .out_tile_ret  (tile_ret),
      .dsp_ev_tile   ()
  );

  slv_output #(
      .LLR_LAT_OVERRIDE(LLR_LAT),
      .FIFO_BEATS      (FIFO_BEATS),
      .FIFO_AW         (FIFO_AW),
      .SIDE_DEPTH      (SIDE_DEPTH),
      .SIDE_AW         (SIDE_AW)
  ) u_output (
      .clk           (clk),
      .rst_n         (rst_n),
      .port_en       (port_en),
      .dsp_lane_start(lane_start),
      .dsp_lane_desc (lane_desc),
      .lane_llr_valid('0),
      .lane_llr      ('0),
      .m_llr_tvalid  (m_valid),
      .m_llr_tready  (sink_ready),
      .m_llr_tdata   (m_data),
      .m_llr_tkeep   (m_keep),
      .m_llr_tlast   (m_last),
      .m_llr_tuser   (m_user),
      .out_beat_ret  (beat_ret),
      .out_tile_ret  (tile_ret),
      .tm_cycle      ('0),
      .out_ev_late_output(),
      .out_ev_alloc  (),
      .out_ev_rnti   (),
      .out_ev_slot   (),
      .out_ev_sym    ()
  );

  // expected beat count, from the llr count of the valid vectors
  function automatic logic [3:0] desc_beats(input logic [SLV_TD_W-1:0] desc);
    logic [2:0] nvalid;
    logic [7:0] llrs;
    nvalid = 3'(desc[SLV_TD_VMASK_LSB]) + 3'(desc[SLV_TD_VMASK_LSB+1]) + 3'(desc[SLV_TD_VMASK_LSB+2])
        + 3'(desc[SLV_TD_VMASK_LSB+3]);
    llrs = 8'(nvalid) * 8'(desc[SLV_TD_LAYERS_LSB+:SLV_LAYERS_W]) * (8'(desc[SLV_TD_MOD_LSB+:SLV_MOD_W]) * 8'd2 + 8'd2);
    return 4'((llrs + 8'd15) >> 4);
  endfunction

  // tiles in flight, one entry per side-queue credit, at their issue number modulo the depth
  logic [3:0] tile_beats_q[SIDE_DEPTH];
  logic tile_last_q[SIDE_DEPTH];
  logic [1:0] tile_lane_q[SIDE_DEPTH];
  logic [AGE_W-1:0] tile_age_q[SIDE_DEPTH];

  logic [TAG_W-1:0] started_q;
  logic [TAG_W-1:0] merged_q;
  logic [TAG_W-1:0] written_q;
  logic [TAG_W-1:0] left_q;
  logic [3:0] write_beat_q;
  logic [3:0] leave_beat_q;
  logic [1:0] issue_lane_q;
  logic [PORT_DELAY-1:0] write_seen_q;

  logic [SIDE_AW-1:0] young_idx;
  logic [SIDE_AW-1:0] start_idx;
  logic [SIDE_AW-1:0] merge_idx;
  logic [SIDE_AW-1:0] write_idx;
  logic [SIDE_AW-1:0] leave_idx;
  logic [TAG_W-1:0] in_flight;
  logic start_due;
  logic merge_due;
  logic write_due;
  logic write_end;
  logic leave;
  logic leave_end;

  assign young_idx = SIDE_AW'(issued_q - 1'b1);
  assign start_idx = started_q[SIDE_AW-1:0];
  assign merge_idx = merged_q[SIDE_AW-1:0];
  assign write_idx = written_q[SIDE_AW-1:0];
  assign leave_idx = left_q[SIDE_AW-1:0];
  assign in_flight = issued_q - left_q;

  assign start_due = started_q != issued_q && 8'(tile_age_q[start_idx]) == START_AGE;
  assign merge_due = merged_q != issued_q
      && 8'(tile_age_q[merge_idx]) + 8'(tile_beats_q[merge_idx]) == WIN_END_AGE + 8'd1;
  assign write_due = written_q != issued_q
      && 8'(tile_age_q[write_idx]) + 8'(tile_beats_q[write_idx]) == LAST_WRITE_AGE + 8'd1 + 8'(write_beat_q);
  assign write_end = write_beat_q == tile_beats_q[write_idx] - 4'd1;
  assign leave = m_valid && sink_ready;
  assign leave_end = leave_beat_q == tile_beats_q[leave_idx] - 4'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
      started_q <= '0;
      merged_q <= '0;
      written_q <= '0;
      left_q <= '0;
      write_beat_q <= '0;
      leave_beat_q <= '0;
      issue_lane_q <= '0;
      write_seen_q <= '0;
      for (int idx = 0; idx < SIDE_DEPTH; idx++) begin
        tile_beats_q[idx] <= '0;
        tile_last_q[idx]  <= 1'b0;
        tile_lane_q[idx]  <= '0;
        tile_age_q[idx]   <= AGE_MAX;
      end
    end else begin
      for (int idx = 0; idx < SIDE_DEPTH; idx++) begin
        if (tile_age_q[idx] != AGE_MAX) tile_age_q[idx] <= tile_age_q[idx] + 1'b1;
      end

      if (issue) begin
        issued_q <= issued_q + 1'b1;
        issue_lane_q <= (issue_lane_q == 2'd2) ? 2'd0 : issue_lane_q + 2'd1;
        tile_beats_q[issued_q[SIDE_AW-1:0]] <= desc_beats(tile_desc);
        tile_last_q[issued_q[SIDE_AW-1:0]] <= offer_last;
        tile_lane_q[issued_q[SIDE_AW-1:0]] <= issue_lane_q;
        tile_age_q[issued_q[SIDE_AW-1:0]] <= AGE_W'(1);
      end

      if (|lane_start) started_q <= started_q + 1'b1;
      if (u_output.out_win_side_push) merged_q <= merged_q + 1'b1;

      if (u_output.out_beat_valid_q) begin
        write_beat_q <= write_end ? 4'd0 : write_beat_q + 4'd1;
        if (write_end) written_q <= written_q + 1'b1;
      end

      if (leave) begin
        leave_beat_q <= leave_end ? 4'd0 : leave_beat_q + 4'd1;
        if (leave_end) left_q <= left_q + 1'b1;
      end

      write_seen_q <= {write_seen_q[PORT_DELAY-2:0], u_output.out_beat_valid_q};
    end
  end

  // per entry: place in issue order, liveness and the stage the tile is in
  logic [SIDE_AW-1:0] tile_rank[SIDE_DEPTH];
  logic [TAG_W-1:0] tile_tag[SIDE_DEPTH];
  logic tile_live[SIDE_DEPTH];
  logic [7:0] tile_age[SIDE_DEPTH];
  logic [7:0] tile_beats[SIDE_DEPTH];
  logic tile_in_sched[SIDE_DEPTH];
  logic tile_in_win[SIDE_DEPTH];
  logic tile_in_sel[SIDE_DEPTH];
  logic tile_in_write[SIDE_DEPTH];
  logic [7:0] beats_in_flight;
  logic [7:0] beats_unsent;
  logic [SLV_NUM_LANE-1:0] start_expect;
  logic win_expect;
  logic sel_expect;
  logic write_expect;
  logic [5:0] lane_age_expect[SLV_NUM_LANE];

  always_comb begin
    beats_in_flight = '0;
    beats_unsent = 8'(write_beat_q) - 8'(leave_beat_q);
    start_expect = '0;
    win_expect = 1'b0;
    sel_expect = 1'b0;
    write_expect = 1'b0;
    for (int lane = 0; lane < SLV_NUM_LANE; lane++) lane_age_expect[lane] = 6'(SLV_LANE_PERIOD);
    for (int idx = 0; idx < SIDE_DEPTH; idx++) begin
      tile_rank[idx] = SIDE_AW'(idx) - leave_idx;
      tile_tag[idx] = left_q + TAG_W'(tile_rank[idx]);
      tile_live[idx] = TAG_W'(tile_rank[idx]) < in_flight;
      tile_age[idx] = 8'(tile_age_q[idx]);
      tile_beats[idx] = 8'(tile_beats_q[idx]);
      tile_in_sched[idx] = tile_live[idx] && tile_age[idx] > PUSH_AGE && tile_age[idx] + tile_beats[idx] <= WIN_END_AGE;
      tile_in_win[idx] = tile_live[idx] && tile_age[idx] + tile_beats[idx] > WIN_END_AGE
          && tile_age[idx] <= WIN_END_AGE;
      tile_in_sel[idx] = tile_live[idx] && tile_age[idx] + tile_beats[idx] > WIN_END_AGE + 8'd1
          && tile_age[idx] <= WIN_END_AGE + 8'd1;
      tile_in_write[idx] = tile_live[idx] && tile_age[idx] + tile_beats[idx] > LAST_WRITE_AGE
          && tile_age[idx] <= LAST_WRITE_AGE;
      if (tile_live[idx]) beats_in_flight += tile_beats[idx];
      if (TAG_W'(tile_rank[idx]) < written_q - left_q) beats_unsent += tile_beats[idx];
      if (tile_live[idx] && tile_age[idx] == START_AGE) start_expect = 3'b001 << tile_lane_q[idx];
      if (tile_in_win[idx]) win_expect = 1'b1;
      if (tile_in_sel[idx]) sel_expect = 1'b1;
      if (tile_in_write[idx]) write_expect = 1'b1;
      if (tile_live[idx] && tile_age[idx] < 8'(lane_age_expect[tile_lane_q[idx]]))
        lane_age_expect[tile_lane_q[idx]] = 6'(tile_age[idx]);
    end
  end

  // the next three beats to leave the port, with their end and tlast flags
  logic [TAG_W-1:0] next_tile[3];
  logic [3:0] next_beat[3];
  logic next_end[3];
  logic next_last[3];
  logic [1:0] port_held;

  always_comb begin
    next_tile[0] = left_q;
    next_beat[0] = leave_beat_q;
    for (int n = 0; n < 3; n++) begin
      next_end[n]  = next_beat[n] == tile_beats_q[next_tile[n][SIDE_AW-1:0]] - 4'd1;
      next_last[n] = next_end[n] && tile_last_q[next_tile[n][SIDE_AW-1:0]];
      if (n < 2) begin
        next_tile[n+1] = next_end[n] ? next_tile[n] + 1'b1 : next_tile[n];
        next_beat[n+1] = next_end[n] ? 4'd0 : next_beat[n] + 4'd1;
      end
    end
    port_held = 2'(u_output.u_port.out_port_valid_q) + 2'(u_output.u_port.out_port_skid_valid_q)
        + 2'(u_output.u_port.out_port_pend_q);
  end

  logic [FIFO_AW:0] fifo_used;
  logic [SIDE_AW:0] side_used;
  logic [SIDE_AW:0] sched_used;

  assign fifo_used  = u_output.u_port.out_port_wr_ptr_q - u_output.u_port.out_port_rd_ptr_q;
  assign side_used  = u_output.u_port.out_side_wr_ptr_q - u_output.u_port.out_side_pop_ptr_q;
  assign sched_used = u_output.out_sched_wr_ptr_q - u_output.out_sched_rd_ptr_q;

  // queues, stages and credits agree with the tiles in flight. The lemma proof
  // asserts these and the property proofs assume them, which is sound because
  // the lemma proof assumes none of the properties.
`ifdef FLOW_LEMMAS
  `define flow_aux(expr) assert (expr)
`else
  `define flow_aux(expr) assume (expr)
`endif

  always_comb begin
    if (rst_n) begin
      // tiles in flight
      `flow_aux(in_flight <= SIDE_DEPTH);
      `flow_aux(written_q - left_q <= in_flight);
      `flow_aux(merged_q - left_q <= in_flight);
      `flow_aux(started_q - left_q <= in_flight);
      `flow_aux(u_output.out_sched_wr_ptr_q - left_q <= in_flight);
      `flow_aux(u_output.out_sched_rd_ptr_q - left_q <= in_flight);
      `flow_aux(issue_lane_q < 2'd3);
      if (in_flight != 0) begin
        `flow_aux(tile_lane_q[young_idx] == ((issue_lane_q == 2'd0) ? 2'd2 : issue_lane_q - 2'd1));
      end
      for (int idx = 0; idx < SIDE_DEPTH; idx++) begin
        if (tile_live[idx]) begin
          `flow_aux(tile_beats[idx] >= 8'd1 && tile_beats[idx] <= 8'(SLV_TILE_BEATS_MAX));
          `flow_aux(tile_age[idx] >= 8'd1);
          `flow_aux(tile_lane_q[idx] < 2'd3);
          `flow_aux((TAG_W'(tile_rank[idx]) < started_q - left_q) == (tile_age[idx] > START_AGE));
          `flow_aux((TAG_W'(tile_rank[idx]) < u_output.out_sched_wr_ptr_q - left_q) == (tile_age[idx] > PUSH_AGE));
          `flow_aux(
              (TAG_W'(tile_rank[idx]) < u_output.out_sched_rd_ptr_q - left_q)
              == (tile_age[idx] + tile_beats[idx] > WIN_END_AGE));
          `flow_aux(
              (TAG_W'(tile_rank[idx]) < merged_q - left_q) == (tile_age[idx] + tile_beats[idx] > WIN_END_AGE + 8'd1));
          `flow_aux((TAG_W'(tile_rank[idx]) < written_q - left_q) == (tile_age[idx] > LAST_WRITE_AGE));
        end
        if (tile_live[(idx+1)%SIDE_DEPTH] && tile_rank[idx] != SIDE_AW'(SIDE_DEPTH - 1)) begin
          `flow_aux(
              tile_age[idx] >= tile_age[(idx+1)%SIDE_DEPTH] + 8'(SLV_ISSUE_SPACING) || tile_age_q[idx] == AGE_MAX);
          `flow_aux(tile_lane_q[(idx+1)%SIDE_DEPTH] == ((tile_lane_q[idx] == 2'd2) ? 2'd0 : tile_lane_q[idx] + 2'd1));
        end
      end
      if (written_q == issued_q) `flow_aux(write_beat_q == 4'd0);
      else if (tile_in_write[write_idx])
        `flow_aux(8'(write_beat_q) == tile_age[write_idx] + tile_beats[write_idx] - LAST_WRITE_AGE - 8'd1);
      else `flow_aux(write_beat_q == 4'd0);
      if (left_q == issued_q) `flow_aux(leave_beat_q == 4'd0);
      else `flow_aux(leave_beat_q < tile_beats_q[leave_idx]);

      // dispatcher
      `flow_aux(u_dispatch.dsp_lane_ptr_q == issue_lane_q);
      if (in_flight != 0 && tile_age[young_idx] < 8'(SLV_ISSUE_SPACING))
        `flow_aux(8'(u_dispatch.dsp_gap_q) == tile_age[young_idx]);
      else `flow_aux(u_dispatch.dsp_gap_q == 4'(SLV_ISSUE_SPACING));
      for (int lane = 0; lane < SLV_NUM_LANE; lane++) begin
        `flow_aux(u_dispatch.dsp_lane_age_q[lane] == lane_age_expect[lane]);
      end
      `flow_aux(u_dispatch.dsp_beat_credit_q == 8'(FIFO_BEATS) - beats_in_flight + 8'(leave_beat_q));
      `flow_aux(u_dispatch.dsp_side_credit_q == 5'(SIDE_DEPTH) - 5'(in_flight));

      // issue pipeline, carrying the youngest tile
      `flow_aux(u_dispatch.dsp_issue_s1_q == (in_flight != 0 && tile_age[young_idx] == 8'd1));
      `flow_aux(u_dispatch.dsp_issue_s2_q == (in_flight != 0 && tile_age[young_idx] == 8'd2));
      `flow_aux(lane_start == start_expect);
      `flow_aux(u_output.out_sched_in_valid_q == (in_flight != 0 && tile_age[young_idx] == START_AGE + 8'd1));
      `flow_aux(u_output.out_sched_fig_valid_q == (in_flight != 0 && tile_age[young_idx] == PUSH_AGE));
      if (u_dispatch.dsp_issue_s1_q) begin
        `flow_aux(desc_beats(u_dispatch.dsp_desc_s1_q) == tile_beats_q[young_idx]);
        `flow_aux(u_dispatch.dsp_desc_s1_q[SLV_TD_RNTI_LSB+:TAG_W] == issued_q - 1'b1);
        `flow_aux(u_dispatch.dsp_desc_s1_q[SLV_TD_LAST_LSB] == tile_last_q[young_idx]);
        `flow_aux(u_dispatch.dsp_lane_s1_q == tile_lane_q[young_idx]);
      end
      if (u_dispatch.dsp_issue_s2_q) begin
        `flow_aux(desc_beats(u_dispatch.dsp_desc_s2_q) == tile_beats_q[young_idx]);
        `flow_aux(u_dispatch.dsp_desc_s2_q[SLV_TD_RNTI_LSB+:TAG_W] == issued_q - 1'b1);
        `flow_aux(u_dispatch.dsp_desc_s2_q[SLV_TD_LAST_LSB] == tile_last_q[young_idx]);
        `flow_aux(u_dispatch.dsp_lane_s2_q == tile_lane_q[young_idx]);
      end
      if (|lane_start) begin
        `flow_aux(desc_beats(lane_desc) == tile_beats_q[young_idx]);
        `flow_aux(lane_desc[SLV_TD_RNTI_LSB+:TAG_W] == issued_q - 1'b1);
        `flow_aux(lane_desc[SLV_TD_LAST_LSB] == tile_last_q[young_idx]);
      end
      if (u_output.out_sched_in_valid_q) begin
        `flow_aux(desc_beats(u_output.out_sched_in_desc_q) == tile_beats_q[young_idx]);
        `flow_aux(u_output.out_sched_in_desc_q[SLV_TD_RNTI_LSB+:TAG_W] == issued_q - 1'b1);
        `flow_aux(u_output.out_sched_in_desc_q[SLV_TD_LAST_LSB] == tile_last_q[young_idx]);
      end
      if (u_output.out_sched_fig_valid_q) begin
        `flow_aux(u_output.out_sched_fig_beats_q == tile_beats_q[young_idx]);
        `flow_aux(u_output.out_sched_fig_user_q[TAG_W-1:0] == issued_q - 1'b1);
        `flow_aux(u_output.out_sched_fig_eop_q == tile_last_q[young_idx]);
      end

      // schedule queue, window, select and beat stages
      `flow_aux(u_output.out_win_valid_q == win_expect);
      `flow_aux(u_output.out_sel_valid_q == sel_expect);
      `flow_aux(u_output.out_beat_valid_q == write_expect);
      for (int idx = 0; idx < SIDE_DEPTH; idx++) begin
        if (tile_in_sched[idx]) begin
          `flow_aux(u_output.out_sched_beats_q[idx] == tile_beats_q[idx]);
          `flow_aux(u_output.out_sched_user_q[idx][TAG_W-1:0] == tile_tag[idx]);
          `flow_aux(u_output.out_sched_eop_q[idx] == tile_last_q[idx]);
          `flow_aux(
              u_output.out_sched_start_q[idx] + tile_age[idx] + tile_beats[idx] == u_output.out_time_q + WIN_END_AGE);
        end
        if (tile_in_win[idx]) begin
          `flow_aux(8'(u_output.out_win_beat_q) + WIN_END_AGE + 8'd1 == tile_age[idx] + tile_beats[idx]);
          `flow_aux(u_output.out_win_beats_q == tile_beats_q[idx]);
          `flow_aux(u_output.out_win_user_q[TAG_W-1:0] == tile_tag[idx]);
          `flow_aux(u_output.out_win_eop_q == tile_last_q[idx]);
        end
      end

      // side queue, fifo and read pipeline
      `flow_aux(u_output.u_port.out_side_wr_ptr_q == merged_q);
      `flow_aux(u_output.u_port.out_side_pop_ptr_q == left_q);
      for (int idx = 0; idx < SIDE_DEPTH; idx++) begin
        if (TAG_W'(tile_rank[idx]) < merged_q - left_q) begin
          `flow_aux(u_output.u_port.out_side_beats_q[idx] == tile_beats_q[idx]);
          `flow_aux(u_output.u_port.out_side_user_q[idx][TAG_W-1:0] == tile_tag[idx]);
          `flow_aux(u_output.u_port.out_side_eop_q[idx] == tile_last_q[idx]);
        end
      end
      `flow_aux(port_held <= 2'd2);
      `flow_aux(!u_output.u_port.out_port_skid_valid_q || u_output.u_port.out_port_valid_q);
      `flow_aux(8'(fifo_used) + 8'(port_held) == beats_unsent);
      `flow_aux(u_output.u_port.out_side_rd_ptr_q == next_tile[port_held]);
      `flow_aux(u_output.u_port.out_port_rd_beat_q == next_beat[port_held]);
      if (u_output.u_port.out_port_valid_q) begin
        `flow_aux(u_output.u_port.out_port_end_q == next_end[0]);
        `flow_aux(m_last == next_last[0]);
        `flow_aux(m_user[TAG_W-1:0] == next_tile[0]);
      end
      if (u_output.u_port.out_port_skid_valid_q) begin
        `flow_aux(u_output.u_port.out_port_skid_meta_q[META_W-1] == next_end[1]);
        `flow_aux(u_output.u_port.out_port_skid_meta_q[META_W-2] == next_last[1]);
        `flow_aux(u_output.u_port.out_port_skid_meta_q[TAG_W-1:0] == next_tile[1]);
      end
      if (u_output.u_port.out_port_pend_q) begin
        `flow_aux(u_output.u_port.out_port_pend_meta_q[META_W-1] == next_end[port_held-1]);
        `flow_aux(u_output.u_port.out_port_pend_meta_q[META_W-2] == next_last[port_held-1]);
        `flow_aux(u_output.u_port.out_port_pend_meta_q[TAG_W-1:0] == next_tile[port_held-1]);
      end
    end
  end

`ifdef FLOW_ORDER
  // lane starts in issue order on the round robin, windows and port beats in issue order
  always_comb begin
    if (rst_n) begin
      assert ((|lane_start) == start_due);
      if (|lane_start) begin
        assert (lane_start == (3'b001 << tile_lane_q[start_idx]));
        assert (lane_desc[SLV_TD_RNTI_LSB+:TAG_W] == started_q);
      end
      assert (u_output.out_win_side_push == merge_due);
      if (u_output.out_win_side_push) begin
        assert (u_output.out_win_user_q[TAG_W-1:0] == merged_q);
        assert (u_output.out_win_beats_q == tile_beats_q[merge_idx]);
      end
      if (m_valid) assert (m_user[TAG_W-1:0] == left_q);

      // a lane takes its next tile no sooner than one lane period after the last
      for (int idx = 0; idx < SIDE_DEPTH; idx++) begin
        for (int other = 0; other < SIDE_DEPTH; other++) begin
          if (other != idx && tile_live[idx] && tile_live[other] && tile_lane_q[idx] == tile_lane_q[other]
              && tile_rank[idx] < tile_rank[other]) begin
            assert (tile_age[idx] >= tile_age[other] + 8'(SLV_LANE_PERIOD) || tile_age_q[idx] == AGE_MAX);
          end
        end
      end
    end
  end
`endif

`ifdef FLOW_LATENCY
  // every beat is written in its tile's window, which ends at the fixed age
  always_comb begin
    if (rst_n) begin
      assert (u_output.out_beat_valid_q == write_due);
      assert ($countones({tile_in_win[0], tile_in_win[1], tile_in_win[2], tile_in_win[3]}) <= 1);
    end
  end
`endif

`ifdef FLOW_CREDIT
  // neither the fifo nor the side queue overflows under any sink
  always_comb begin
    if (rst_n) begin
      assert (fifo_used <= FIFO_BEATS);
      assert (!u_output.out_beat_valid_q || fifo_used < FIFO_BEATS);
      assert (side_used <= SIDE_DEPTH);
      assert (!u_output.out_win_side_push || side_used < SIDE_DEPTH);
      assert (sched_used <= SIDE_DEPTH);
      assert (!u_output.out_sched_push || sched_used < SIDE_DEPTH);
      assert (u_dispatch.dsp_beat_credit_q <= FIFO_BEATS);
      assert (u_dispatch.dsp_side_credit_q <= SIDE_DEPTH);
    end
  end
`endif

`ifdef FLOW_LOSS
  // every issued tile leaves the port with exactly its beats, in issue order,
  // and a written beat is offered within three cycles
  always_comb begin
    if (rst_n) begin
      if (leave) begin
        assert (left_q != written_q || leave_beat_q < write_beat_q);
        assert (m_user[TAG_W-1:0] == left_q);
        assert (m_last == (leave_end && tile_last_q[leave_idx]));
      end
      assert (tile_ret == (leave && leave_end));
      assert (beat_ret == leave);
      if (write_seen_q[PORT_DELAY-1]) assert (u_output.u_port.out_port_valid_q);
    end
  end
`endif

`ifdef FLOW_COVER
  // the assumptions leave the interesting cases reachable
  always_comb begin
    if (rst_n) begin
      cover (offer && !can_issue && u_dispatch.dsp_side_credit_q != '0 && u_dispatch.dsp_gap_q == 4'(SLV_ISSUE_SPACING)
          && u_dispatch.dsp_lane_age_q[issue_lane_q] == 6'(SLV_LANE_PERIOD));
      cover (u_output.u_port.out_port_skid_valid_q && !sink_ready);
      cover (leave);
    end
  end
`endif

  `undef flow_aux

endmodule
