module slv_credit_harness (
    input logic       clk,
    input logic       offer,
    input logic [3:0] offer_vmask,
    input logic [2:0] offer_layers,
    input logic [1:0] offer_mod,
    input logic       offer_last,
    input logic       sink_ready,
    input logic [7:0] watch_choice
);

  `include "slv_params.vh"
  `include "slv_tile_desc.vh"

  localparam int LLR_LAT = 2;
  localparam int FIFO_BEATS = 16;
  localparam int FIFO_AW = 4;
  localparam int SIDE_DEPTH = 4;
  localparam int SIDE_AW = 2;
  localparam int LAST_WRITE_OFFSET = SLV_LANE_IN_LAT + LLR_LAT + 30 + 3;
  localparam int STUB_DELAY = LLR_LAT + 30 + 1;

  // reset held for the first two cycles
  logic [1:0] init_q = 2'd0;
  logic rst_n;
  logic port_en_q = 1'b0;

  always_ff @(posedge clk) begin
    if (init_q != 2'd2) init_q <= init_q + 2'd1;
    port_en_q <= rst_n;
  end
  assign rst_n = init_q == 2'd2;

  // ingest: one descriptor offered until issued, tagged with its issue number
  logic [7:0] issue_seq_q;
  logic [SLV_TD_W-1:0] tile_desc;
  logic can_issue;
  logic issue;

  always_comb begin
    tile_desc = '0;
    tile_desc[SLV_TD_VMASK_LSB+:4] = offer_vmask;
    tile_desc[SLV_TD_LAYERS_LSB+:3] = offer_layers;
    tile_desc[SLV_TD_MOD_LSB+:2] = offer_mod;
    tile_desc[SLV_TD_LAST_LSB] = offer_last;
    tile_desc[SLV_TD_RNTI_LSB+:8] = issue_seq_q;
  end

  assign issue = rst_n && offer && can_issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) issue_seq_q <= 8'd0;
    else if (issue) issue_seq_q <= issue_seq_q + 8'd1;
  end

  // the ingest never offers a tile without valid vectors, and layers stay in range
  always_comb begin
    assume (offer_vmask != 4'd0);
    assume (offer_layers >= 3'd1 && offer_layers <= 3'd4);
  end

  // dispatcher and output, the lanes replaced by a fixed delay
  logic [2:0] lane_start;
  logic [SLV_TD_W-1:0] lane_desc;
  logic beat_ret;
  logic tile_ret;
  logic [2:0] lane_valid;
  logic [STUB_DELAY-1:0] lane_delay_q[3];
  logic m_valid;
  logic [127:0] m_data;
  logic [15:0] m_keep;
  logic m_last;
  logic [92:0] m_user;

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

  for (genvar lane = 0; lane < 3; lane++) begin : g_stub
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) lane_delay_q[lane] <= '0;
      else lane_delay_q[lane] <= {lane_delay_q[lane][STUB_DELAY-2:0], lane_start[lane]};
    end
    assign lane_valid[lane] = lane_delay_q[lane][LLR_LAT-1] | lane_delay_q[lane][LLR_LAT+9]
        | lane_delay_q[lane][LLR_LAT+19] | lane_delay_q[lane][LLR_LAT+29];
  end

  slv_output #(
      .LLR_LAT_OVERRIDE(LLR_LAT),
      .FIFO_BEATS      (FIFO_BEATS),
      .FIFO_AW         (FIFO_AW),
      .SIDE_DEPTH      (SIDE_DEPTH),
      .SIDE_AW         (SIDE_AW)
  ) u_output (
      .clk           (clk),
      .rst_n         (rst_n),
      .port_en       (port_en_q),
      .dsp_lane_start(lane_start),
      .dsp_lane_desc (lane_desc),
      .lane_llr_valid(lane_valid),
      .lane_llr      ('0),
      .m_llr_tvalid  (m_valid),
      .m_llr_tready  (sink_ready),
      .m_llr_tdata   (m_data),
      .m_llr_tkeep   (m_keep),
      .m_llr_tlast   (m_last),
      .m_llr_tuser   (m_user),
      .out_beat_ret  (beat_ret),
      .out_tile_ret  (tile_ret)
  );

  // observation counters
  logic [7:0] start_seq_q;
  logic [1:0] start_lane_q;
  logic [7:0] leave_seq_q;
  logic [7:0] write_seq_q;
  logic [7:0] cycle_q;
  logic [7:0] watch_seq;
  logic [7:0] watch_issue_q;
  logic watch_issued_q;
  logic last_write;
  logic [1:0] last_stage_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_seq_q <= 8'd0;
      start_lane_q <= 2'd0;
      leave_seq_q <= 8'd0;
      write_seq_q <= 8'd0;
      cycle_q <= 8'd0;
      watch_issue_q <= 8'd0;
      watch_issued_q <= 1'b0;
      last_stage_q <= 2'd0;
    end else begin
      cycle_q <= cycle_q + 8'd1;
      if (|lane_start) begin
        start_seq_q  <= start_seq_q + 8'd1;
        start_lane_q <= (start_lane_q == 2'd2) ? 2'd0 : start_lane_q + 2'd1;
      end
      if (tile_ret) leave_seq_q <= leave_seq_q + 8'd1;
      if (last_write) write_seq_q <= write_seq_q + 8'd1;
      if (issue && issue_seq_q == watch_seq) begin
        watch_issue_q  <= cycle_q;
        watch_issued_q <= 1'b1;
      end
      last_stage_q <= {last_stage_q[0], u_output.out_win_valid_q && !u_output.out_win_more};
    end
  end

  // the watched tile number is an arbitrary value taken once, before the reset ends
  always_ff @(posedge clk) begin
    if (init_q == 2'd0) watch_seq <= watch_choice;
  end

  assign last_write = last_stage_q[1] && u_output.out_beat_valid_q;

`ifdef PROVE_ORDER
  // tiles reach the lanes and leave the port in issue order
  always_comb begin
    if (rst_n && |lane_start) begin
      assert (lane_desc[SLV_TD_RNTI_LSB+:8] == start_seq_q);
      assert (lane_start == (3'b001 << start_lane_q));
    end
    if (rst_n && m_valid) assert (m_user[7:0] == leave_seq_q);
  end
`endif

`ifdef PROVE_CREDIT
  // the credit keeps the fifo and the side queue from overflowing
  logic [FIFO_AW:0] fifo_used;
  logic [SIDE_AW:0] side_used;
  logic [SIDE_AW:0] sched_used;

  assign fifo_used  = u_output.u_port.out_port_wr_ptr_q - u_output.u_port.out_port_rd_ptr_q;
  assign side_used  = u_output.u_port.out_side_wr_ptr_q - u_output.u_port.out_side_pop_ptr_q;
  assign sched_used = u_output.out_sched_wr_ptr_q - u_output.out_sched_rd_ptr_q;

  always_comb begin
    if (rst_n) begin
      assert (fifo_used <= FIFO_BEATS);
      assert (!u_output.out_beat_valid_q || fifo_used < FIFO_BEATS);
      assert (side_used <= SIDE_DEPTH);
      assert (!u_output.out_win_side_push || side_used < SIDE_DEPTH);
      assert (sched_used <= SIDE_DEPTH);
      assert (u_dispatch.dsp_beat_credit_q <= FIFO_BEATS);
      assert (u_dispatch.dsp_side_credit_q <= SIDE_DEPTH);
    end
  end
`endif

`ifdef PROVE_LATENCY
  // the watched tile's last beat enters the fifo exactly at the fixed offset after its issue
  always_comb begin
    if (rst_n && last_write && write_seq_q == watch_seq) begin
      assert (watch_issued_q && cycle_q == watch_issue_q + LAST_WRITE_OFFSET);
    end
  end
`endif

endmodule
