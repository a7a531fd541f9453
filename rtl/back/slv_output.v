module slv_output #(
    parameter LLR_LAT_OVERRIDE = 0,
    parameter FIFO_BEATS = 128,
    parameter FIFO_AW = 7,
    parameter SIDE_DEPTH = 16,
    parameter SIDE_AW = 4
) (
    clk,
    rst_n,
    port_en,
    dsp_lane_start,
    dsp_lane_desc,
    lane_llr_valid,
    lane_llr,
    m_llr_tvalid,
    m_llr_tready,
    m_llr_tdata,
    m_llr_tkeep,
    m_llr_tlast,
    m_llr_tuser,
    out_beat_ret,
    out_tile_ret,
    tm_cycle,
    out_ev_late_output,
    out_ev_alloc,
    out_ev_rnti,
    out_ev_slot,
    out_ev_sym
);

  // shared definitions, only some of which are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "slv_params.vh"
  `include "slv_tile_desc.vh"
  `include "slv_axis.vh"
  `include "slv_latency.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire port_en;
  input wire [SLV_NUM_LANE-1:0] dsp_lane_start;
  input wire [SLV_TD_W-1:0] dsp_lane_desc;
  // the schedule decides when llrs are taken, the valid flags are only checked
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SLV_NUM_LANE-1:0] lane_llr_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SLV_NUM_LANE*SLV_LLR_VEC_W-1:0] lane_llr;
  output wire m_llr_tvalid;
  input wire m_llr_tready;
  output wire [SLV_AXIS_W-1:0] m_llr_tdata;
  output wire [SLV_KEEP_W-1:0] m_llr_tkeep;
  output wire m_llr_tlast;
  output wire [SLV_LLR_USER_W-1:0] m_llr_tuser;
  output wire out_beat_ret;
  output wire out_tile_ret;
  input wire [SLV_TD_CYCLE_W-1:0] tm_cycle;
  output wire out_ev_late_output;
  output wire [SLV_ALLOC_W-1:0] out_ev_alloc;
  output wire [SLV_RNTI_W-1:0] out_ev_rnti;
  output wire [SLV_SLOT_W-1:0] out_ev_slot;
  output wire [SLV_SYM_W-1:0] out_ev_sym;

  // a nonzero override shortens the lane for the formal harness
  localparam LLR_LAT = (LLR_LAT_OVERRIDE != 0) ? LLR_LAT_OVERRIDE : SLV_LANE_LLR_LAT;
  localparam TIME_W = 8;
  localparam SCHED_DEPTH = SIDE_DEPTH;
  localparam SCHED_AW = SIDE_AW;
  localparam SLOT_W = SLV_LLR_VEC_N * SLV_LLR_W;
  localparam BUF_W = SLV_TILE_VEC * SLOT_W;
  localparam SRC_W = 7;
  localparam N_W = 7;
  localparam LLRS_W = 8;
  localparam DUE_W = SLV_TD_CYCLE_W + 1;

  // age of a tile, counted from its lane start, in the window step of its last beat
  localparam integer WIN_END_AGE = LLR_LAT + (SLV_TILE_VEC - 1) * SLV_VEC_PERIOD + SLV_OUT_WR_LAT - 3;
  localparam integer WIN_START_FULL = WIN_END_AGE - 1;
  localparam [TIME_W-1:0] WIN_START_OFFSET = WIN_START_FULL[TIME_W-1:0];

  reg [TIME_W-1:0] out_time_q;

  // tile schedule queue, written two cycles after the lane start
  reg out_sched_in_valid_q;
  reg [SLV_LANE_W-1:0] out_sched_in_lane_q;
  // only the fields that reach the llr stream are kept
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SLV_TD_W-1:0] out_sched_in_desc_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg out_sched_fig_valid_q;
  reg [SLV_LANE_W-1:0] out_sched_fig_lane_q;
  reg [SLV_BEATS_W-1:0] out_sched_fig_beats_q;
  reg [LLRS_W-1:0] out_sched_fig_llrs_q;
  reg [N_W-1:0] out_sched_fig_n1_q;
  reg [SLV_LLR_USER_W-1:0] out_sched_fig_user_q;
  reg out_sched_fig_eop_q;
  reg [SLV_ALLOC_W-1:0] out_sched_fig_alloc_q;
  reg [SLV_TD_CYCLE_W-1:0] out_sched_fig_cycle_q;
  reg [DUE_W-1:0] out_sched_fig_due_q;
  reg [SLV_LANE_W-1:0] out_sched_lane_q[0:SCHED_DEPTH-1];
  reg [TIME_W-1:0] out_sched_start_q[0:SCHED_DEPTH-1];
  reg [SLV_BEATS_W-1:0] out_sched_beats_q[0:SCHED_DEPTH-1];
  reg [N_W-1:0] out_sched_n1_q[0:SCHED_DEPTH-1];
  reg [N_W-1:0] out_sched_n2_q[0:SCHED_DEPTH-1];
  reg [N_W-1:0] out_sched_n3_q[0:SCHED_DEPTH-1];
  reg [LLRS_W-1:0] out_sched_llrs_q[0:SCHED_DEPTH-1];
  reg [SLV_LLR_USER_W-1:0] out_sched_user_q[0:SCHED_DEPTH-1];
  reg out_sched_eop_q[0:SCHED_DEPTH-1];
  reg [SLV_ALLOC_W-1:0] out_sched_alloc_q[0:SCHED_DEPTH-1];
  reg [SLV_TD_CYCLE_W-1:0] out_sched_cycle_q[0:SCHED_DEPTH-1];
  reg [DUE_W-1:0] out_sched_due_q[0:SCHED_DEPTH-1];
  reg [SCHED_AW:0] out_sched_wr_ptr_q;
  reg [SCHED_AW:0] out_sched_rd_ptr_q;

  wire out_sched_push;
  wire [SCHED_AW-1:0] out_sched_wr_idx;
  wire [SCHED_AW-1:0] out_sched_rd_idx;
  wire [SLV_BEATS_W-1:0] out_sched_in_beats;
  wire [LLRS_W-1:0] out_sched_in_llrs;
  wire [3:0] out_sched_in_bits;
  wire [SLV_LAYERS_W-1:0] out_sched_in_layers;
  wire [SLV_BEATS_W-1:0] out_sched_push_beats;
  wire [N_W-1:0] out_sched_push_n2;
  wire out_sched_head_valid;
  wire out_win_go;

  // window, select and mux stages
  reg out_win_valid_q;
  reg [SLV_BEATS_W-1:0] out_win_beat_q;
  reg [SLV_BEATS_W-1:0] out_win_beats_q;
  reg [SLV_LANE_W-1:0] out_win_lane_q;
  reg [N_W-1:0] out_win_n1_q;
  reg [N_W-1:0] out_win_n2_q;
  reg [N_W-1:0] out_win_n3_q;
  reg [LLRS_W-1:0] out_win_llrs_q;
  reg [SLV_LLR_USER_W-1:0] out_win_user_q;
  reg out_win_eop_q;
  reg [SLV_ALLOC_W-1:0] out_win_alloc_q;
  reg [SLV_TD_CYCLE_W-1:0] out_win_cycle_q;
  reg [DUE_W-1:0] out_win_due_q;
  wire out_win_more;
  wire out_win_side_push;

  reg out_sel_valid_q;
  reg [SLV_LANE_W-1:0] out_sel_lane_q;
  reg [SLV_LLR_PER_BEAT*SRC_W-1:0] out_sel_src_q;
  reg [SLV_LLR_PER_BEAT-1:0] out_sel_keep_q;
  wire [SLV_LLR_PER_BEAT*SRC_W-1:0] out_sel_src;
  wire [SLV_LLR_PER_BEAT-1:0] out_sel_keep;

  reg out_beat_valid_q;
  reg [SLV_AXIS_W-1:0] out_beat_data_q;
  wire [SLV_AXIS_W-1:0] out_beat_data;
  reg [BUF_W-1:0] out_beat_buf;

  wire [SLV_NUM_LANE*BUF_W-1:0] out_lane_buf;
  // capture strobes are compared with the lanes' valid flags by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLV_NUM_LANE*SLV_TILE_VEC-1:0] out_lane_capture;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar lane_idx;
  genvar llr_idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_time_q <= {TIME_W{1'b0}};
    end else begin
      out_time_q <= out_time_q + 1'b1;
    end
  end

  // per-lane vector capture
  generate
    for (lane_idx = 0; lane_idx < SLV_NUM_LANE; lane_idx = lane_idx + 1) begin : g_lane
      slv_output_lane #(
          .LLR_LAT(LLR_LAT)
      ) u_lane (
          .clk             (clk),
          .rst_n           (rst_n),
          .out_time        (out_time_q),
          .out_lane_start  (dsp_lane_start[lane_idx]),
          .out_lane_vmask  (dsp_lane_desc[SLV_TD_VMASK_LSB+:SLV_TILE_VEC]),
          .out_lane_mod    (dsp_lane_desc[SLV_TD_MOD_LSB+:SLV_MOD_W]),
          .out_lane_llr    (lane_llr[lane_idx*SLV_LLR_VEC_W+:SLV_LLR_VEC_W]),
          .out_lane_capture(out_lane_capture[lane_idx*SLV_TILE_VEC+:SLV_TILE_VEC]),
          .out_lane_buf    (out_lane_buf[lane_idx*BUF_W+:BUF_W])
      );
    end
  endgenerate

  // tile schedule queue, in lane start order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_sched_in_valid_q <= 1'b0;
      out_sched_in_lane_q  <= {SLV_LANE_W{1'b0}};
    end else begin
      out_sched_in_valid_q <= |dsp_lane_start;
      out_sched_in_lane_q  <= dsp_lane_start[2] ? 2'd2 : dsp_lane_start[1] ? 2'd1 : 2'd0;
    end
  end

  always @(posedge clk) begin
    if (|dsp_lane_start) begin
      out_sched_in_desc_q <= dsp_lane_desc;
    end
  end

  // beat count and llrs per vector get a cycle of their own
  assign out_sched_in_layers = out_sched_in_desc_q[SLV_TD_LAYERS_LSB+:SLV_LAYERS_W];
  assign out_sched_in_bits   = {1'b0, out_sched_in_desc_q[SLV_TD_MOD_LSB+:SLV_MOD_W], 1'b0} + 4'd2;

  slv_tile_beats u_tile_beats (
      .tb_vmask (out_sched_in_desc_q[SLV_TD_VMASK_LSB+:SLV_TILE_VEC]),
      .tb_layers(out_sched_in_layers),
      .tb_mod   (out_sched_in_desc_q[SLV_TD_MOD_LSB+:SLV_MOD_W]),
      .tb_beats (out_sched_in_beats),
      .tb_llrs  (out_sched_in_llrs)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_sched_fig_valid_q <= 1'b0;
    end else begin
      out_sched_fig_valid_q <= out_sched_in_valid_q;
    end
  end

  always @(posedge clk) begin
    if (out_sched_in_valid_q) begin
      out_sched_fig_lane_q <= out_sched_in_lane_q;
      out_sched_fig_beats_q <= out_sched_in_beats;
      out_sched_fig_llrs_q <= out_sched_in_llrs;
      out_sched_fig_n1_q <= out_sched_in_layers * out_sched_in_bits;
      out_sched_fig_eop_q <= out_sched_in_desc_q[SLV_TD_LAST_LSB];
      out_sched_fig_alloc_q <= out_sched_in_desc_q[SLV_TD_ALLOC_LSB+:SLV_ALLOC_W];
      out_sched_fig_cycle_q <= out_sched_in_desc_q[SLV_TD_CYCLE_LSB+:SLV_TD_CYCLE_W];
      out_sched_fig_due_q <= {1'b0, out_sched_in_desc_q[SLV_TD_CYCLE_LSB+:SLV_TD_CYCLE_W]} +
          {{(DUE_W - SLV_DEADLINE_W) {1'b0}}, out_sched_in_desc_q[SLV_TD_DEADLINE_LSB+:SLV_DEADLINE_W]};
      out_sched_fig_user_q <= {
        out_sched_in_desc_q[SLV_TD_ERASE_LSB],
        out_sched_in_desc_q[SLV_TD_TIME_LSB+:SLV_TIME_W],
        out_sched_in_desc_q[SLV_TD_SYM_LSB+:SLV_SYM_W],
        out_sched_in_desc_q[SLV_TD_SLOT_LSB+:SLV_SLOT_W],
        out_sched_in_desc_q[SLV_TD_RNTI_LSB+:SLV_RNTI_W]
      };
    end
  end

  assign out_sched_push = out_sched_fig_valid_q;
  assign out_sched_push_beats = out_sched_fig_beats_q;
  assign out_sched_push_n2 = {out_sched_fig_n1_q[N_W-2:0], 1'b0};

  assign out_sched_wr_idx = out_sched_wr_ptr_q[SCHED_AW-1:0];
  assign out_sched_rd_idx = out_sched_rd_ptr_q[SCHED_AW-1:0];
  assign out_sched_head_valid = out_sched_wr_ptr_q != out_sched_rd_ptr_q;

  // a tile's window starts at a fixed age less its beat count, so every window ends at the same age
  // the queue is written two cycles after the start, hence the offset two short
  always @(posedge clk) begin
    if (out_sched_push) begin
      out_sched_lane_q[out_sched_wr_idx] <= out_sched_fig_lane_q;
      out_sched_start_q[out_sched_wr_idx] <= out_time_q + WIN_START_OFFSET
          - {{(TIME_W - SLV_BEATS_W) {1'b0}}, out_sched_push_beats};
      out_sched_beats_q[out_sched_wr_idx] <= out_sched_push_beats;
      out_sched_n1_q[out_sched_wr_idx] <= out_sched_fig_n1_q;
      out_sched_n2_q[out_sched_wr_idx] <= out_sched_push_n2;
      out_sched_n3_q[out_sched_wr_idx] <= out_sched_fig_n1_q + out_sched_push_n2;
      out_sched_llrs_q[out_sched_wr_idx] <= out_sched_fig_llrs_q;
      out_sched_user_q[out_sched_wr_idx] <= out_sched_fig_user_q;
      out_sched_eop_q[out_sched_wr_idx] <= out_sched_fig_eop_q;
      out_sched_alloc_q[out_sched_wr_idx] <= out_sched_fig_alloc_q;
      out_sched_cycle_q[out_sched_wr_idx] <= out_sched_fig_cycle_q;
      out_sched_due_q[out_sched_wr_idx] <= out_sched_fig_due_q;
    end
  end

  assign out_win_go = out_sched_head_valid && out_sched_start_q[out_sched_rd_idx] == out_time_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_sched_wr_ptr_q <= {(SCHED_AW + 1) {1'b0}};
      out_sched_rd_ptr_q <= {(SCHED_AW + 1) {1'b0}};
    end else begin
      if (out_sched_push) begin
        out_sched_wr_ptr_q <= out_sched_wr_ptr_q + 1'b1;
      end
      if (out_win_go) begin
        out_sched_rd_ptr_q <= out_sched_rd_ptr_q + 1'b1;
      end
    end
  end

  // window stage, one beat per cycle
  assign out_win_more = out_win_valid_q && out_win_beat_q != out_win_beats_q - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_win_valid_q <= 1'b0;
      out_win_beat_q  <= {SLV_BEATS_W{1'b0}};
    end else begin
      if (out_win_go) begin
        out_win_valid_q <= out_sched_beats_q[out_sched_rd_idx] != {SLV_BEATS_W{1'b0}};
        out_win_beat_q  <= {SLV_BEATS_W{1'b0}};
      end else if (out_win_more) begin
        out_win_beat_q <= out_win_beat_q + 1'b1;
      end else begin
        out_win_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (out_win_go) begin
      out_win_beats_q <= out_sched_beats_q[out_sched_rd_idx];
      out_win_lane_q <= out_sched_lane_q[out_sched_rd_idx];
      out_win_n1_q <= out_sched_n1_q[out_sched_rd_idx];
      out_win_n2_q <= out_sched_n2_q[out_sched_rd_idx];
      out_win_n3_q <= out_sched_n3_q[out_sched_rd_idx];
      out_win_llrs_q <= out_sched_llrs_q[out_sched_rd_idx];
      out_win_user_q <= out_sched_user_q[out_sched_rd_idx];
      out_win_eop_q <= out_sched_eop_q[out_sched_rd_idx];
      out_win_alloc_q <= out_sched_alloc_q[out_sched_rd_idx];
      out_win_cycle_q <= out_sched_cycle_q[out_sched_rd_idx];
      out_win_due_q <= out_sched_due_q[out_sched_rd_idx];
    end
  end

  // select stage: byte k of beat j is llr 16j+k of the tile, found as rank r and offset p
  generate
    for (llr_idx = 0; llr_idx < SLV_LLR_PER_BEAT; llr_idx = llr_idx + 1) begin : g_select
      wire [LLRS_W-1:0] index;
      // an offset is below 32 once its rank is chosen
      /* verilator lint_off UNUSEDSIGNAL */
      wire [LLRS_W-1:0] rest1;
      wire [LLRS_W-1:0] rest2;
      wire [LLRS_W-1:0] rest3;
      /* verilator lint_on UNUSEDSIGNAL */
      wire ge1;
      wire ge2;
      wire ge3;
      reg [SRC_W-1:0] src;

      assign index = {1'b0, out_win_beat_q[2:0], llr_idx[3:0]};
      assign {ge1, rest1} = {1'b1, index} - {1'b0, 1'b0, out_win_n1_q};
      assign {ge2, rest2} = {1'b1, index} - {1'b0, 1'b0, out_win_n2_q};
      assign {ge3, rest3} = {1'b1, index} - {1'b0, 1'b0, out_win_n3_q};

      always @(*) begin
        if (ge3) begin
          src = {2'd3, rest3[4:0]};
        end else if (ge2) begin
          src = {2'd2, rest2[4:0]};
        end else if (ge1) begin
          src = {2'd1, rest1[4:0]};
        end else begin
          src = {2'd0, index[4:0]};
        end
      end

      assign out_sel_src[llr_idx*SRC_W+:SRC_W] = src;
      assign out_sel_keep[llr_idx] = index < out_win_llrs_q;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_sel_valid_q <= 1'b0;
    end else begin
      out_sel_valid_q <= out_win_valid_q;
    end
  end

  always @(posedge clk) begin
    if (out_win_valid_q) begin
      out_sel_lane_q <= out_win_lane_q;
      out_sel_src_q  <= out_sel_src;
      out_sel_keep_q <= out_sel_keep;
    end
  end

  // the side queue entry is written while the first beat is formed
  assign out_win_side_push = out_win_valid_q && out_win_beat_q == {SLV_BEATS_W{1'b0}};

  // mux stage
  always @(*) begin
    case (out_sel_lane_q)
      2'd1: out_beat_buf = out_lane_buf[BUF_W+:BUF_W];
      2'd2: out_beat_buf = out_lane_buf[2*BUF_W+:BUF_W];
      default: out_beat_buf = out_lane_buf[0+:BUF_W];
    endcase
  end

  generate
    for (llr_idx = 0; llr_idx < SLV_LLR_PER_BEAT; llr_idx = llr_idx + 1) begin : g_mux
      assign out_beat_data[llr_idx*SLV_LLR_W+:SLV_LLR_W] = out_sel_keep_q[llr_idx] ?
          out_beat_buf[out_sel_src_q[llr_idx*SRC_W+:SRC_W]*SLV_LLR_W+:SLV_LLR_W] : {SLV_LLR_W{1'b0}};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_beat_valid_q <= 1'b0;
    end else begin
      out_beat_valid_q <= out_sel_valid_q;
    end
  end

  always @(posedge clk) begin
    if (out_sel_valid_q) begin
      out_beat_data_q <= out_beat_data;
    end
  end

  // fifo, side queue and llr stream
  slv_output_port #(
      .FIFO_BEATS(FIFO_BEATS),
      .FIFO_AW   (FIFO_AW),
      .SIDE_DEPTH(SIDE_DEPTH),
      .SIDE_AW   (SIDE_AW)
  ) u_port (
      .clk               (clk),
      .rst_n             (rst_n),
      .out_port_en       (port_en),
      .out_wr_valid      (out_beat_valid_q),
      .out_wr_data       (out_beat_data_q),
      .out_side_push     (out_win_side_push),
      .out_side_user     (out_win_user_q),
      .out_side_beats    (out_win_beats_q),
      .out_side_last_llrs(out_win_llrs_q[3:0]),
      .out_side_eop      (out_win_eop_q),
      .out_side_alloc    (out_win_alloc_q),
      .out_side_cycle    (out_win_cycle_q),
      .out_side_due      (out_win_due_q),
      .m_llr_tvalid      (m_llr_tvalid),
      .m_llr_tready      (m_llr_tready),
      .m_llr_tdata       (m_llr_tdata),
      .m_llr_tkeep       (m_llr_tkeep),
      .m_llr_tlast       (m_llr_tlast),
      .m_llr_tuser       (m_llr_tuser),
      .out_beat_ret      (out_beat_ret),
      .out_tile_ret      (out_tile_ret),
      .tm_cycle          (tm_cycle),
      .out_ev_late_output(out_ev_late_output),
      .out_ev_alloc      (out_ev_alloc),
      .out_ev_rnti       (out_ev_rnti),
      .out_ev_slot       (out_ev_slot),
      .out_ev_sym        (out_ev_sym)
  );

endmodule
