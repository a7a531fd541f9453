module slv_flow_tb;

  `include "slv_params.vh"
  `include "slv_tile_desc.vh"
  `include "slv_axis.vh"

  localparam int RUN_CYCLES = 30000;
  localparam int STALL_PERIOD = 4000;
  localparam int STALL_CYCLES = 900;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic port_en_q;
  int   cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == 3) rst_n <= 1'b1;
    if (cycle == RUN_CYCLES) $finish;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) port_en_q <= 1'b0;
    else port_en_q <= 1'b1;
  end

  // random descriptors, each offered until it is issued
  logic [SLV_TD_W-1:0] offer_desc;
  logic offer;
  logic can_issue;
  logic issue;
  logic sink_ready;

  function automatic logic [SLV_TD_W-1:0] random_desc();
    logic [SLV_TD_W-1:0] desc;
    desc = '0;
    desc[SLV_TD_VMASK_LSB+:SLV_TILE_VEC] = 4'($urandom_range(1, 15));
    desc[SLV_TD_LAYERS_LSB+:SLV_LAYERS_W] = 3'($urandom_range(1, 4));
    desc[SLV_TD_MOD_LSB+:SLV_MOD_W] = 2'($urandom_range(0, 3));
    desc[SLV_TD_LAST_LSB] = 1'($urandom_range(0, 1));
    desc[SLV_TD_RNTI_LSB+:SLV_RNTI_W] = 16'($urandom);
    desc[SLV_TD_SLOT_LSB+:SLV_SLOT_W] = 8'($urandom);
    desc[SLV_TD_SYM_LSB+:SLV_SYM_W] = 4'($urandom);
    desc[SLV_TD_TIME_LSB+:SLV_TIME_W] = {$urandom, $urandom};
    return desc;
  endfunction

  initial offer_desc = random_desc();

  assign issue = rst_n && offer && can_issue;

  always @(posedge clk) begin
    offer <= $urandom_range(0, 3) != 0;
    if (issue) offer_desc <= random_desc();
  end

  // sink ready in most cycles, with a long stall now and then
  always @(negedge clk) begin
    sink_ready = (cycle % STALL_PERIOD) >= STALL_CYCLES && $urandom_range(0, 9) < 7;
  end

  logic [SLV_NUM_LANE-1:0] lane_start;
  logic [SLV_TD_W-1:0] lane_desc;
  logic beat_ret;
  logic tile_ret;
  logic m_valid;
  logic [SLV_AXIS_W-1:0] m_data;
  logic [SLV_KEEP_W-1:0] m_keep;
  logic m_last;
  logic [SLV_LLR_USER_W-1:0] m_user;

  slv_dispatch u_dispatch (
      .clk           (clk),
      .rst_n         (rst_n),
      .ing_tile_desc (offer_desc),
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

  slv_output u_output (
      .clk           (clk),
      .rst_n         (rst_n),
      .port_en       (port_en_q),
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

  slv_flow_chk u_flow_chk (
      .clk              (clk),
      .rst_n            (rst_n),
      .ing_issue        (issue),
      .ing_tile_desc    (offer_desc),
      .dsp_lane_start   (lane_start),
      .dsp_lane_desc    (lane_desc),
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
      .m_llr_tvalid     (m_valid),
      .m_llr_tready     (sink_ready),
      .m_llr_tlast      (m_last),
      .m_llr_tuser      (m_user),
      .out_beat_ret     (beat_ret),
      .out_tile_ret     (tile_ret)
  );

  // tiles sent, so that a run that moves nothing is not mistaken for a pass
  int tiles_sent = 0;

  always @(posedge clk) begin
    if (rst_n && tile_ret) tiles_sent <= tiles_sent + 1;
  end

  final $display("tiles sent: %0d", tiles_sent);

endmodule
