module slv_lane_ctx (
    clk,
    rst_n,
    lane_start,
    desc_layers,
    desc_mod,
    desc_scale,
    desc_nrec,
    desc_erase,
    desc_vmask,
    desc_alloc,
    desc_slot,
    desc_irc,
    desc_wexp,
    qr_out_valid,
    qr_out_z,
    qr_out_perm,
    kb_in_valid,
    kb_in_z,
    kb_in_layers,
    kb_in_mod,
    kb_cand_start,
    soft_in_layers,
    soft_in_mod,
    soft_in_scale,
    soft_in_nrec,
    soft_in_erase,
    soft_in_perm,
    lane_st_layers,
    lane_st_vmask,
    lane_st_alloc,
    lane_st_slot,
    lane_st_erase,
    lane_st_nrec,
    lane_st_irc,
    lane_st_wexp,
    lane_st_pop
);

  `include "slv_params.vh"
  `include "slv_latency.vh"
  `include "slv_stats.vh"

  input wire clk;
  input wire rst_n;
  input wire lane_start;
  input wire [SLV_LAYERS_W-1:0] desc_layers;
  input wire [SLV_MOD_W-1:0] desc_mod;
  input wire [SLV_SCALE_W-1:0] desc_scale;
  input wire [SLV_NREC_W-1:0] desc_nrec;
  input wire desc_erase;
  input wire [SLV_TILE_VEC-1:0] desc_vmask;
  input wire [SLV_ALLOC_W-1:0] desc_alloc;
  input wire [SLV_SLOT_W-1:0] desc_slot;
  input wire desc_irc;
  input wire [SLV_WEXP_W-1:0] desc_wexp;
  input wire qr_out_valid;
  input wire [SLV_Z_TILE_W-1:0] qr_out_z;
  input wire [SLV_PERM_W-1:0] qr_out_perm;
  output wire kb_in_valid;
  output wire [SLV_Z_VEC_W-1:0] kb_in_z;
  output wire [SLV_LAYERS_W-1:0] kb_in_layers;
  output wire [SLV_MOD_W-1:0] kb_in_mod;
  input wire kb_cand_start;
  output wire [SLV_LAYERS_W-1:0] soft_in_layers;
  output wire [SLV_MOD_W-1:0] soft_in_mod;
  output wire [SLV_SCALE_W-1:0] soft_in_scale;
  output wire [SLV_NREC_W-1:0] soft_in_nrec;
  output wire soft_in_erase;
  output wire [SLV_PERM_W-1:0] soft_in_perm;
  output wire [SLV_LAYERS_W-1:0] lane_st_layers;
  output wire [SLV_TILE_VEC-1:0] lane_st_vmask;
  output wire [SLV_ALLOC_W-1:0] lane_st_alloc;
  output wire [SLV_SLOT_W-1:0] lane_st_slot;
  output wire lane_st_erase;
  output wire [SLV_NREC_W-1:0] lane_st_nrec;
  output wire lane_st_irc;
  output wire [SLV_WEXP_W-1:0] lane_st_wexp;
  input wire lane_st_pop;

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

  assign lane_ctx_in = {
    desc_wexp,
    desc_irc,
    desc_slot,
    desc_alloc,
    desc_vmask,
    desc_erase,
    desc_nrec,
    desc_scale,
    desc_mod,
    desc_layers
  };

  assign lane_qr_layers = lane_ctx_q[lane_qr_ptr_q][CTX_LAYERS_LSB+:SLV_LAYERS_W];
  assign lane_qr_mod = lane_ctx_q[lane_qr_ptr_q][CTX_MOD_LSB+:SLV_MOD_W];
  assign lane_ctx_soft = lane_ctx_q[lane_soft_ptr_q];
  assign lane_ctx_st = lane_ctx_q[lane_st_ptr_q];

  // context queue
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

  // queue fields for the soft-output unit and the record
  assign soft_in_layers = lane_ctx_soft[CTX_LAYERS_LSB+:SLV_LAYERS_W];
  assign soft_in_mod = lane_ctx_soft[CTX_MOD_LSB+:SLV_MOD_W];
  assign soft_in_scale = lane_ctx_soft[CTX_SCALE_LSB+:SLV_SCALE_W];
  assign soft_in_nrec = lane_ctx_soft[CTX_NREC_LSB+:SLV_NREC_W];
  assign soft_in_erase = lane_ctx_soft[CTX_ERASE_LSB];
  assign soft_in_perm = lane_perm_q[lane_soft_ptr_q];

  assign lane_st_layers = lane_ctx_st[CTX_LAYERS_LSB+:SLV_LAYERS_W];
  assign lane_st_vmask = lane_ctx_st[CTX_VMASK_LSB+:SLV_TILE_VEC];
  assign lane_st_alloc = lane_ctx_st[CTX_ALLOC_LSB+:SLV_ALLOC_W];
  assign lane_st_slot = lane_ctx_st[CTX_SLOT_LSB+:SLV_SLOT_W];
  assign lane_st_erase = lane_ctx_st[CTX_ERASE_LSB];
  assign lane_st_nrec = lane_ctx_st[CTX_NREC_LSB+:SLV_NREC_W];
  assign lane_st_irc = lane_ctx_st[CTX_IRC_LSB];
  assign lane_st_wexp = lane_ctx_st[CTX_WEXP_LSB+:SLV_WEXP_W];

  // vector feed, vector 0 straight from the qr and the rest every ten cycles
  reg  [SLV_Z_TILE_W-SLV_Z_VEC_W-1:0] lane_z_q;
  reg  [            SLV_LAYERS_W-1:0] lane_kb_layers_q;
  reg  [               SLV_MOD_W-1:0] lane_kb_mod_q;
  reg                                 lane_feed_q;
  reg  [                  FEED_W-1:0] lane_feed_cnt_q;
  reg  [                   VEC_W-1:0] lane_feed_vec_q;
  wire                                lane_feed_due;
  reg  [             SLV_Z_VEC_W-1:0] lane_feed_z;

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

endmodule
