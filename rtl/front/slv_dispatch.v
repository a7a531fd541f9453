module slv_dispatch #(
    parameter FIFO_BEATS = 128,
    parameter SIDE_DEPTH = 16
) (
    clk,
    rst_n,
    ing_tile_desc,
    dsp_can_issue,
    ing_issue,
    ing_tile_y,
    dsp_cs_rd,
    dsp_cs_tile,
    cs_h,
    dsp_lane_start,
    dsp_lane_h,
    dsp_lane_y,
    dsp_lane_desc,
    out_beat_ret,
    out_tile_ret,
    dsp_ev_tile
);

  // shared definitions, only some of which are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "slv_params.vh"
  `include "slv_tile_desc.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [SLV_TD_W-1:0] ing_tile_desc;
  output wire dsp_can_issue;
  input wire ing_issue;
  input wire [SLV_TILE_Y_W-1:0] ing_tile_y;
  output wire dsp_cs_rd;
  output wire [SLV_TILE_W-1:0] dsp_cs_tile;
  input wire [SLV_H_W-1:0] cs_h;
  output reg [SLV_NUM_LANE-1:0] dsp_lane_start;
  output reg [SLV_H_W-1:0] dsp_lane_h;
  output wire [SLV_TILE_Y_W-1:0] dsp_lane_y;
  output reg [SLV_TD_W-1:0] dsp_lane_desc;
  input wire out_beat_ret;
  input wire out_tile_ret;
  output wire dsp_ev_tile;

  localparam AGE_W = 6;
  localparam GAP_W = 4;
  localparam BEAT_CREDIT_W = 8;
  localparam SIDE_CREDIT_W = 5;

  localparam [AGE_W-1:0] LANE_PERIOD = SLV_LANE_PERIOD;
  localparam [GAP_W-1:0] ISSUE_SPACING = SLV_ISSUE_SPACING;
  localparam [BEAT_CREDIT_W-1:0] BEAT_CREDIT_MAX = FIFO_BEATS;
  localparam [SIDE_CREDIT_W-1:0] SIDE_CREDIT_MAX = SIDE_DEPTH;
  localparam [SLV_LANE_W-1:0] LAST_LANE = SLV_NUM_LANE - 1;

  reg     [   SLV_LANE_W-1:0] dsp_lane_ptr_q;
  reg     [        AGE_W-1:0] dsp_lane_age_q    [0:SLV_NUM_LANE-1];
  reg     [        GAP_W-1:0] dsp_gap_q;
  reg     [BEAT_CREDIT_W-1:0] dsp_beat_credit_q;
  reg     [SIDE_CREDIT_W-1:0] dsp_side_credit_q;

  reg                         dsp_issue_s1_q;
  reg     [   SLV_LANE_W-1:0] dsp_lane_s1_q;
  reg     [     SLV_TD_W-1:0] dsp_desc_s1_q;
  reg                         dsp_issue_s2_q;
  reg     [   SLV_LANE_W-1:0] dsp_lane_s2_q;
  reg     [     SLV_TD_W-1:0] dsp_desc_s2_q;

  wire    [  SLV_BEATS_W-1:0] dsp_beats;
  // the llr count is only needed by the output unit
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [              7:0] dsp_llrs;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                        dsp_has_beats;
  wire    [ SLV_NUM_LANE-1:0] dsp_lane_idle;
  wire                        dsp_gap_ready;
  wire                        dsp_beat_ready;
  wire                        dsp_side_ready;
  wire                        dsp_issue;
  integer                     lane;

  // beat count of the offered tile
  slv_tile_beats u_tile_beats (
      .tb_vmask (ing_tile_desc[SLV_TD_VMASK_LSB+:SLV_TILE_VEC]),
      .tb_layers(ing_tile_desc[SLV_TD_LAYERS_LSB+:SLV_LAYERS_W]),
      .tb_mod   (ing_tile_desc[SLV_TD_MOD_LSB+:SLV_MOD_W]),
      .tb_beats (dsp_beats),
      .tb_llrs  (dsp_llrs)
  );

  // issue rule
  assign dsp_has_beats = |dsp_beats;
  wire dsp_lane_ready = |(dsp_lane_idle & ({{(SLV_NUM_LANE - 1) {1'b0}}, 1'b1} << dsp_lane_ptr_q));
  assign dsp_gap_ready = dsp_gap_q == ISSUE_SPACING;
  assign dsp_beat_ready = dsp_beat_credit_q >= {{(BEAT_CREDIT_W - SLV_BEATS_W) {1'b0}}, dsp_beats};
  assign dsp_side_ready = dsp_side_credit_q != {SIDE_CREDIT_W{1'b0}};
  assign dsp_can_issue = dsp_lane_ready & dsp_gap_ready & dsp_beat_ready & dsp_side_ready;
  assign dsp_issue = ing_issue;

  // channel store read
  assign dsp_cs_rd = dsp_issue;
  assign dsp_cs_tile = ing_tile_desc[SLV_TD_TILE_LSB+:SLV_TILE_W];
  assign dsp_ev_tile = dsp_issue_s1_q;

  // round robin and cadence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsp_lane_ptr_q <= {SLV_LANE_W{1'b0}};
      dsp_gap_q <= ISSUE_SPACING;
      for (lane = 0; lane < SLV_NUM_LANE; lane = lane + 1) begin
        dsp_lane_age_q[lane] <= LANE_PERIOD;
      end
    end else begin
      if (dsp_issue) begin
        dsp_lane_ptr_q <= (dsp_lane_ptr_q == LAST_LANE) ? {SLV_LANE_W{1'b0}} : dsp_lane_ptr_q + 1'b1;
      end

      if (dsp_issue) begin
        dsp_gap_q <= {{(GAP_W - 1) {1'b0}}, 1'b1};
      end else if (dsp_gap_q != ISSUE_SPACING) begin
        dsp_gap_q <= dsp_gap_q + 1'b1;
      end

      for (lane = 0; lane < SLV_NUM_LANE; lane = lane + 1) begin
        if (dsp_issue && dsp_lane_ptr_q == lane[SLV_LANE_W-1:0]) begin
          dsp_lane_age_q[lane] <= {{(AGE_W - 1) {1'b0}}, 1'b1};
        end else if (dsp_lane_age_q[lane] != LANE_PERIOD) begin
          dsp_lane_age_q[lane] <= dsp_lane_age_q[lane] + 1'b1;
        end
      end
    end
  end

  // output credit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsp_beat_credit_q <= BEAT_CREDIT_MAX;
      dsp_side_credit_q <= SIDE_CREDIT_MAX;
    end else begin
      dsp_beat_credit_q <= dsp_beat_credit_q
          - (dsp_issue ? {{(BEAT_CREDIT_W - SLV_BEATS_W) {1'b0}}, dsp_beats} : {BEAT_CREDIT_W{1'b0}})
          + {{(BEAT_CREDIT_W - 1) {1'b0}}, out_beat_ret};
      dsp_side_credit_q <= dsp_side_credit_q
          - {{(SIDE_CREDIT_W - 1) {1'b0}}, dsp_issue & dsp_has_beats}
          + {{(SIDE_CREDIT_W - 1) {1'b0}}, out_tile_ret};
    end
  end

  // issue pipeline control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsp_issue_s1_q <= 1'b0;
      dsp_lane_s1_q  <= {SLV_LANE_W{1'b0}};
      dsp_issue_s2_q <= 1'b0;
      dsp_lane_s2_q  <= {SLV_LANE_W{1'b0}};
      dsp_lane_start <= {SLV_NUM_LANE{1'b0}};
    end else begin
      dsp_issue_s1_q <= dsp_issue;
      if (dsp_issue) begin
        dsp_lane_s1_q <= dsp_lane_ptr_q;
      end
      dsp_issue_s2_q <= dsp_issue_s1_q;
      if (dsp_issue_s1_q) begin
        dsp_lane_s2_q <= dsp_lane_s1_q;
      end
      for (lane = 0; lane < SLV_NUM_LANE; lane = lane + 1) begin
        dsp_lane_start[lane] <= dsp_issue_s2_q && dsp_lane_s2_q == lane[SLV_LANE_W-1:0];
      end
    end
  end

  // free lanes, picked in the issue rule by a decoded pointer rather than an index, so that the
  // unused pointer value 3 reads as busy in simulation and in the netlist alike
  genvar lane_idx;
  generate
    for (lane_idx = 0; lane_idx < SLV_NUM_LANE; lane_idx = lane_idx + 1) begin : g_lane_idle
      assign dsp_lane_idle[lane_idx] = dsp_lane_age_q[lane_idx] == LANE_PERIOD;
    end
  endgenerate

  // descriptor and channel matrix
  always @(posedge clk) begin
    if (dsp_issue) begin
      dsp_desc_s1_q <= ing_tile_desc;
    end
    if (dsp_issue_s1_q) begin
      dsp_desc_s2_q <= dsp_desc_s1_q;
    end
    if (dsp_issue_s2_q) begin
      dsp_lane_desc <= dsp_desc_s2_q;
      dsp_lane_h <= cs_h;
    end
  end

  // the ingest's whitening registers the vectors in the same cycle as the lane registers
  assign dsp_lane_y = ing_tile_y;

endmodule
