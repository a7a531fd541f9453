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

  // context queue and vector feed
  wire                          kb_in_valid;
  wire [       SLV_Z_VEC_W-1:0] kb_in_z;
  wire [      SLV_LAYERS_W-1:0] kb_in_layers;
  wire [         SLV_MOD_W-1:0] kb_in_mod;
  wire                          kb_cand_start;
  wire [ SLV_KB_CAND_LANES-1:0] kb_cand_valid;
  wire [SLV_KB_CAND_PATH_W-1:0] kb_cand_path;
  wire [ SLV_KB_CAND_PED_W-1:0] kb_cand_ped;
  wire [      SLV_LAYERS_W-1:0] soft_in_layers;
  wire [         SLV_MOD_W-1:0] soft_in_mod;
  wire [       SLV_SCALE_W-1:0] soft_in_scale;
  wire [        SLV_NREC_W-1:0] soft_in_nrec;
  wire                          soft_in_erase;
  wire [        SLV_PERM_W-1:0] soft_in_perm;
  wire [      SLV_LAYERS_W-1:0] lane_st_layers;
  wire [      SLV_TILE_VEC-1:0] lane_st_vmask;
  wire [       SLV_ALLOC_W-1:0] lane_st_alloc;
  wire [        SLV_SLOT_W-1:0] lane_st_slot;
  wire                          lane_st_erase;
  wire [        SLV_NREC_W-1:0] lane_st_nrec;
  wire                          lane_st_irc;
  wire [        SLV_WEXP_W-1:0] lane_st_wexp;
  wire                          lane_st_pop;

  slv_lane_ctx u_ctx (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane_start    (lane_start),
      .desc_layers   (lane_desc[SLV_TD_LAYERS_LSB+:SLV_LAYERS_W]),
      .desc_mod      (lane_desc[SLV_TD_MOD_LSB+:SLV_MOD_W]),
      .desc_scale    (lane_desc[SLV_TD_SCALE_LSB+:SLV_SCALE_W]),
      .desc_nrec     (lane_desc[SLV_TD_NREC_LSB+:SLV_NREC_W]),
      .desc_erase    (lane_desc[SLV_TD_ERASE_LSB]),
      .desc_vmask    (lane_desc[SLV_TD_VMASK_LSB+:SLV_TILE_VEC]),
      .desc_alloc    (lane_desc[SLV_TD_ALLOC_LSB+:SLV_ALLOC_W]),
      .desc_slot     (lane_desc[SLV_TD_SLOT_LSB+:SLV_SLOT_W]),
      .desc_irc      (lane_desc[SLV_TD_IRC_LSB]),
      .desc_wexp     (lane_desc[SLV_TD_WEXP_LSB+:SLV_WEXP_W]),
      .qr_out_valid  (qr_out_valid),
      .qr_out_z      (qr_out_z),
      .qr_out_perm   (qr_out_perm),
      .kb_in_valid   (kb_in_valid),
      .kb_in_z       (kb_in_z),
      .kb_in_layers  (kb_in_layers),
      .kb_in_mod     (kb_in_mod),
      .kb_cand_start (kb_cand_start),
      .soft_in_layers(soft_in_layers),
      .soft_in_mod   (soft_in_mod),
      .soft_in_scale (soft_in_scale),
      .soft_in_nrec  (soft_in_nrec),
      .soft_in_erase (soft_in_erase),
      .soft_in_perm  (soft_in_perm),
      .lane_st_layers(lane_st_layers),
      .lane_st_vmask (lane_st_vmask),
      .lane_st_alloc (lane_st_alloc),
      .lane_st_slot  (lane_st_slot),
      .lane_st_erase (lane_st_erase),
      .lane_st_nrec  (lane_st_nrec),
      .lane_st_irc   (lane_st_irc),
      .lane_st_wexp  (lane_st_wexp),
      .lane_st_pop   (lane_st_pop)
  );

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
      .soft_in_layers(soft_in_layers),
      .soft_in_mod   (soft_in_mod),
      .soft_in_scale (soft_in_scale),
      .soft_in_nrec  (soft_in_nrec),
      .soft_in_erase (soft_in_erase),
      .soft_in_perm  (soft_in_perm),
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
      .lane_st_layers(lane_st_layers),
      .lane_st_vmask (lane_st_vmask),
      .lane_st_alloc (lane_st_alloc),
      .lane_st_slot  (lane_st_slot),
      .lane_st_erase (lane_st_erase),
      .lane_st_nrec  (lane_st_nrec),
      .lane_st_irc   (lane_st_irc),
      .lane_st_wexp  (lane_st_wexp),
      .lane_st_pop   (lane_st_pop),
      .lane_st_valid (lane_st_valid),
      .lane_st_rec   (lane_st_rec)
  );

endmodule
