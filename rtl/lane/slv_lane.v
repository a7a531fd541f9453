module slv_lane (
    clk,
    rst_n,
    lane_start,
    lane_h,
    lane_y,
    lane_desc,
    lane_llr_valid,
    lane_llr,
    lane_st_valid,
    lane_st_rec
);

  `include "slv_params.vh"
  `include "slv_tile_desc.vh"
  `include "slv_latency.vh"
  `include "slv_stats.vh"

  input wire clk;
  input wire rst_n;
  input wire lane_start;
  input wire [SLV_H_W-1:0] lane_h;
  input wire [SLV_TILE_Y_W-1:0] lane_y;
  // the lane uses only some of the descriptor fields
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SLV_TD_W-1:0] lane_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire lane_llr_valid;
  output wire [SLV_LLR_VEC_W-1:0] lane_llr;
  output wire lane_st_valid;
  output wire [SLV_ST_REC_W-1:0] lane_st_rec;

  // an entry is read last by the quality unit, one cycle before the record
  localparam CTX_SPAN = SLV_QR_LAT + SLV_KB_LAT + (SLV_TILE_VEC - 1) * SLV_VEC_PERIOD + SLV_ST_Q_LAT - 1;
  localparam CTX_TILES = CTX_SPAN / SLV_LANE_PERIOD + 1;
  localparam CTX_AW = $clog2(CTX_TILES);
  localparam CTX_DEPTH = 1 << CTX_AW;
  localparam CTX_W = SLV_LAYERS_W + SLV_MOD_W + SLV_SCALE_W + SLV_NREC_W + 1 + SLV_TILE_VEC + SLV_ALLOC_W + SLV_SLOT_W
      + 1 + SLV_WEXP_W;
  localparam CTX_LAYERS_LSB = 0;
  localparam CTX_MOD_LSB = CTX_LAYERS_LSB + SLV_LAYERS_W;
  localparam CTX_SCALE_LSB = CTX_MOD_LSB + SLV_MOD_W;
  localparam CTX_NREC_LSB = CTX_SCALE_LSB + SLV_SCALE_W;
  localparam CTX_ERASE_LSB = CTX_NREC_LSB + SLV_NREC_W;
  localparam CTX_VMASK_LSB = CTX_ERASE_LSB + 1;
  localparam CTX_ALLOC_LSB = CTX_VMASK_LSB + SLV_TILE_VEC;
  localparam CTX_SLOT_LSB = CTX_ALLOC_LSB + SLV_ALLOC_W;
  localparam CTX_IRC_LSB = CTX_SLOT_LSB + SLV_SLOT_W;
  localparam CTX_WEXP_LSB = CTX_IRC_LSB + 1;
  localparam VEC_W = 2;
  localparam FEED_W = 4;
  localparam [FEED_W-1:0] FEED_DUE = SLV_VEC_PERIOD;
  localparam [VEC_W-1:0] VEC_LAST = {VEC_W{1'b1}};
  localparam [VEC_W-1:0] FEED_VEC1 = 1;
  localparam [VEC_W-1:0] FEED_VEC2 = 2;

  // tile fields kept for the search, the soft-output unit and the record
  wire [       CTX_W-1:0] lane_ctx_in;
  reg  [       CTX_W-1:0] lane_ctx_q      [0:CTX_DEPTH-1];
  reg  [  SLV_PERM_W-1:0] lane_perm_q     [0:CTX_DEPTH-1];
  reg  [      CTX_AW-1:0] lane_wr_ptr_q;
  reg  [      CTX_AW-1:0] lane_qr_ptr_q;
  reg  [      CTX_AW-1:0] lane_soft_ptr_q;
  reg  [      CTX_AW-1:0] lane_st_ptr_q;
  reg  [       VEC_W-1:0] lane_win_vec_q;
  wire [SLV_LAYERS_W-1:0] lane_qr_layers;
  wire [   SLV_MOD_W-1:0] lane_qr_mod;
  wire [       CTX_W-1:0] lane_ctx_soft;
  wire [       CTX_W-1:0] lane_ctx_st;
  wire                    lane_st_pop;

  assign lane_ctx_in = {
    lane_desc[SLV_TD_WEXP_LSB+:SLV_WEXP_W],
    lane_desc[SLV_TD_IRC_LSB],
    lane_desc[SLV_TD_SLOT_LSB+:SLV_SLOT_W],
    lane_desc[SLV_TD_ALLOC_LSB+:SLV_ALLOC_W],
    lane_desc[SLV_TD_VMASK_LSB+:SLV_TILE_VEC],
    lane_desc[SLV_TD_ERASE_LSB],
    lane_desc[SLV_TD_NREC_LSB+:SLV_NREC_W],
    lane_desc[SLV_TD_SCALE_LSB+:SLV_SCALE_W],
    lane_desc[SLV_TD_MOD_LSB+:SLV_MOD_W],
    lane_desc[SLV_TD_LAYERS_LSB+:SLV_LAYERS_W]
  };

  assign lane_qr_layers = lane_ctx_q[lane_qr_ptr_q][CTX_LAYERS_LSB+:SLV_LAYERS_W];
  assign lane_qr_mod = lane_ctx_q[lane_qr_ptr_q][CTX_MOD_LSB+:SLV_MOD_W];
  assign lane_ctx_soft = lane_ctx_q[lane_soft_ptr_q];
  assign lane_ctx_st = lane_ctx_q[lane_st_ptr_q];

  // sorted qr
  wire                    qr_out_valid;
  wire [SLV_R_FLAT_W-1:0] qr_out_r;
  wire [SLV_Z_TILE_W-1:0] qr_out_z;
  wire [  SLV_PERM_W-1:0] qr_out_perm;

  slv_qr u_qr (
      .clk         (clk),
      .rst_n       (rst_n),
      .qr_in_valid (lane_start),
      .qr_in_h     (lane_h),
      .qr_in_y     (lane_y),
      .qr_in_layers(lane_desc[SLV_TD_LAYERS_LSB+:SLV_LAYERS_W]),
      .qr_in_mod   (lane_desc[SLV_TD_MOD_LSB+:SLV_MOD_W]),
      .qr_out_valid(qr_out_valid),
      .qr_out_r    (qr_out_r),
      .qr_out_z    (qr_out_z),
      .qr_out_perm (qr_out_perm)
  );

  // context queue
  wire                          kb_cand_start;
  wire [ SLV_KB_CAND_LANES-1:0] kb_cand_valid;
  wire [SLV_KB_CAND_PATH_W-1:0] kb_cand_path;
  wire [ SLV_KB_CAND_PED_W-1:0] kb_cand_ped;

  always @(posedge clk) begin
    if (lane_start) begin
      lane_ctx_q[lane_wr_ptr_q] <= lane_ctx_in;
    end
    if (qr_out_valid) begin
      lane_perm_q[lane_qr_ptr_q] <= qr_out_perm;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_wr_ptr_q   <= {CTX_AW{1'b0}};
      lane_qr_ptr_q   <= {CTX_AW{1'b0}};
      lane_soft_ptr_q <= {CTX_AW{1'b0}};
      lane_st_ptr_q   <= {CTX_AW{1'b0}};
      lane_win_vec_q  <= {VEC_W{1'b0}};
    end else begin
      if (lane_start) begin
        lane_wr_ptr_q <= lane_wr_ptr_q + 1'b1;
      end
      if (qr_out_valid) begin
        lane_qr_ptr_q <= lane_qr_ptr_q + 1'b1;
      end
      if (kb_cand_start) begin
        lane_win_vec_q <= lane_win_vec_q + 1'b1;
        if (lane_win_vec_q == VEC_LAST) begin
          lane_soft_ptr_q <= lane_soft_ptr_q + 1'b1;
        end
      end
      if (lane_st_pop) begin
        lane_st_ptr_q <= lane_st_ptr_q + 1'b1;
      end
    end
  end

  // vector feed, vector 0 straight from the qr and the rest every ten cycles
  reg  [SLV_Z_TILE_W-SLV_Z_VEC_W-1:0] lane_z_q;
  reg  [            SLV_LAYERS_W-1:0] lane_kb_layers_q;
  reg  [               SLV_MOD_W-1:0] lane_kb_mod_q;
  reg                                 lane_feed_q;
  reg  [                  FEED_W-1:0] lane_feed_cnt_q;
  reg  [                   VEC_W-1:0] lane_feed_vec_q;
  wire                                lane_feed_due;
  reg  [             SLV_Z_VEC_W-1:0] lane_feed_z;
  wire                                kb_in_valid;
  wire [             SLV_Z_VEC_W-1:0] kb_in_z;
  wire [            SLV_LAYERS_W-1:0] kb_in_layers;
  wire [               SLV_MOD_W-1:0] kb_in_mod;

  always @(posedge clk) begin
    if (qr_out_valid) begin
      lane_z_q         <= qr_out_z[SLV_Z_TILE_W-1:SLV_Z_VEC_W];
      lane_kb_layers_q <= lane_qr_layers;
      lane_kb_mod_q    <= lane_qr_mod;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_feed_q     <= 1'b0;
      lane_feed_cnt_q <= {FEED_W{1'b0}};
      lane_feed_vec_q <= {VEC_W{1'b0}};
    end else if (qr_out_valid) begin
      lane_feed_q     <= 1'b1;
      lane_feed_cnt_q <= {{(FEED_W - 1) {1'b0}}, 1'b1};
      lane_feed_vec_q <= {{(VEC_W - 1) {1'b0}}, 1'b1};
    end else if (lane_feed_q) begin
      if (lane_feed_due) begin
        lane_feed_cnt_q <= {{(FEED_W - 1) {1'b0}}, 1'b1};
        lane_feed_vec_q <= lane_feed_vec_q + 1'b1;
        if (lane_feed_vec_q == VEC_LAST) begin
          lane_feed_q <= 1'b0;
        end
      end else begin
        lane_feed_cnt_q <= lane_feed_cnt_q + 1'b1;
      end
    end
  end

  assign lane_feed_due = lane_feed_q & (lane_feed_cnt_q == FEED_DUE);

  // held vectors 1 to 3 by case, so that no index reaches past the array
  always @(*) begin
    case (lane_feed_vec_q)
      FEED_VEC1: lane_feed_z = lane_z_q[0+:SLV_Z_VEC_W];
      FEED_VEC2: lane_feed_z = lane_z_q[SLV_Z_VEC_W+:SLV_Z_VEC_W];
      default:   lane_feed_z = lane_z_q[2*SLV_Z_VEC_W+:SLV_Z_VEC_W];
    endcase
  end

  assign kb_in_valid = qr_out_valid | lane_feed_due;
  assign kb_in_z = qr_out_valid ? qr_out_z[0+:SLV_Z_VEC_W] : lane_feed_z;
  assign kb_in_layers = qr_out_valid ? lane_qr_layers : lane_kb_layers_q;
  assign kb_in_mod = qr_out_valid ? lane_qr_mod : lane_kb_mod_q;

  // k-best search
  slv_kbest u_kbest (
      .clk          (clk),
      .rst_n        (rst_n),
      .kb_in_valid  (kb_in_valid),
      .kb_in_first  (qr_out_valid),
      .kb_in_r      (qr_out_r),
      .kb_in_z      (kb_in_z),
      .kb_in_layers (kb_in_layers),
      .kb_in_mod    (kb_in_mod),
      .kb_cand_start(kb_cand_start),
      .kb_cand_valid(kb_cand_valid),
      .kb_cand_path (kb_cand_path),
      .kb_cand_ped  (kb_cand_ped)
  );

  // soft output
  slv_soft u_soft (
      .clk           (clk),
      .rst_n         (rst_n),
      .kb_cand_start (kb_cand_start),
      .kb_cand_valid (kb_cand_valid),
      .kb_cand_path  (kb_cand_path),
      .kb_cand_ped   (kb_cand_ped),
      .soft_in_layers(lane_ctx_soft[CTX_LAYERS_LSB+:SLV_LAYERS_W]),
      .soft_in_mod   (lane_ctx_soft[CTX_MOD_LSB+:SLV_MOD_W]),
      .soft_in_scale (lane_ctx_soft[CTX_SCALE_LSB+:SLV_SCALE_W]),
      .soft_in_nrec  (lane_ctx_soft[CTX_NREC_LSB+:SLV_NREC_W]),
      .soft_in_erase (lane_ctx_soft[CTX_ERASE_LSB]),
      .soft_in_perm  (lane_perm_q[lane_soft_ptr_q]),
      .soft_llr_valid(lane_llr_valid),
      .soft_llr      (lane_llr)
  );

  // tile quality record
  slv_lane_quality u_quality (
      .clk           (clk),
      .rst_n         (rst_n),
      .qr_out_valid  (qr_out_valid),
      .qr_out_r      (qr_out_r),
      .qr_out_z      (qr_out_z),
      .qr_out_perm   (qr_out_perm),
      .kb_cand_start (kb_cand_start),
      .kb_cand_valid (kb_cand_valid[0+:SLV_CAND_PER_CYCLE]),
      .kb_cand_path  (kb_cand_path[0+:SLV_CAND_PER_CYCLE*SLV_PATH_W]),
      .kb_cand_ped   (kb_cand_ped[0+:SLV_CAND_PER_CYCLE*SLV_PED_W]),
      .lane_st_layers(lane_ctx_st[CTX_LAYERS_LSB+:SLV_LAYERS_W]),
      .lane_st_vmask (lane_ctx_st[CTX_VMASK_LSB+:SLV_TILE_VEC]),
      .lane_st_alloc (lane_ctx_st[CTX_ALLOC_LSB+:SLV_ALLOC_W]),
      .lane_st_slot  (lane_ctx_st[CTX_SLOT_LSB+:SLV_SLOT_W]),
      .lane_st_erase (lane_ctx_st[CTX_ERASE_LSB]),
      .lane_st_nrec  (lane_ctx_st[CTX_NREC_LSB+:SLV_NREC_W]),
      .lane_st_irc   (lane_ctx_st[CTX_IRC_LSB]),
      .lane_st_wexp  (lane_ctx_st[CTX_WEXP_LSB+:SLV_WEXP_W]),
      .lane_st_pop   (lane_st_pop),
      .lane_st_valid (lane_st_valid),
      .lane_st_rec   (lane_st_rec)
  );

endmodule
