module slv_lane_quality (
    clk,
    rst_n,
    qr_out_valid,
    qr_out_r,
    qr_out_z,
    qr_out_perm,
    kb_cand_start,
    kb_cand_valid,
    kb_cand_path,
    kb_cand_ped,
    lane_st_layers,
    lane_st_vmask,
    lane_st_alloc,
    lane_st_slot,
    lane_st_erase,
    lane_st_nrec,
    lane_st_irc,
    lane_st_wexp,
    lane_st_pop,
    lane_st_valid,
    lane_st_rec
);

  `include "slv_params.vh"
  `include "slv_kbest.vh"
  `include "slv_stats.vh"

  input wire clk;
  input wire rst_n;
  input wire qr_out_valid;
  // the lower triangle of R is zero and is not held
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SLV_R_FLAT_W-1:0] qr_out_r;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SLV_Z_TILE_W-1:0] qr_out_z;
  input wire [SLV_PERM_W-1:0] qr_out_perm;
  input wire kb_cand_start;
  input wire [SLV_CAND_PER_CYCLE-1:0] kb_cand_valid;
  input wire [SLV_CAND_PER_CYCLE*SLV_PATH_W-1:0] kb_cand_path;
  input wire [SLV_CAND_PER_CYCLE*SLV_PED_W-1:0] kb_cand_ped;
  input wire [SLV_LAYERS_W-1:0] lane_st_layers;
  input wire [SLV_TILE_VEC-1:0] lane_st_vmask;
  input wire [SLV_ALLOC_W-1:0] lane_st_alloc;
  input wire [SLV_SLOT_W-1:0] lane_st_slot;
  input wire lane_st_erase;
  input wire [SLV_NREC_W-1:0] lane_st_nrec;
  input wire lane_st_irc;
  input wire [SLV_WEXP_W-1:0] lane_st_wexp;
  output wire lane_st_pop;
  output wire lane_st_valid;
  output wire [SLV_ST_REC_W-1:0] lane_st_rec;

  localparam LEVELS = SLV_REAL_LEVELS;
  localparam TRI_N = LEVELS * (LEVELS + 1) / 2;
  localparam TRI_W = TRI_N * SLV_R_W;
  localparam PROD_W = SLV_R_W + 4;
  localparam HALF_W = PROD_W + 2;
  localparam ERR_W = HALF_W + 2;
  localparam SQ_W = 2 * (PROD_W - 1);
  localparam RES_SQ_W = 2 * (SLV_R_W - 1);
  localparam [SLV_R_W-1:0] RES_MAX = {1'b0, {(SLV_R_W - 1) {1'b1}}};
  localparam [SLV_R_W-1:0] RES_MIN = ~RES_MAX + 1'b1;
  localparam HOLD_AW = 2;
  localparam WIN_W = 4;
  localparam [WIN_W-1:0] WIN_LAST = SLV_VEC_PERIOD - 1;
  localparam VEC_W = 2;
  localparam [VEC_W-1:0] VEC_LAST = {VEC_W{1'b1}};

  function integer tri_index;
    input integer row;
    input integer col;
    begin
      tri_index = row * LEVELS - (row * (row - 1)) / 2 + (col - row);
    end
  endfunction

  integer i;
  integer j;

  // r and z held from the qr output to the last vector's residuals
  reg  [       TRI_W-1:0] lq_r_q       [0:SLV_ST_HOLD_DEPTH-1];
  reg  [  SLV_PERM_W-1:0] lq_perm_q    [0:SLV_ST_HOLD_DEPTH-1];
  reg  [SLV_Z_TILE_W-1:0] lq_z_q       [0:SLV_ST_HOLD_DEPTH-1];
  reg  [     HOLD_AW-1:0] lq_hold_wr_q;
  reg  [     HOLD_AW-1:0] lq_hold_rd_q;
  wire [       TRI_W-1:0] lq_r_in;

  genvar row_g;
  genvar col_g;
  generate
    for (row_g = 0; row_g < LEVELS; row_g = row_g + 1) begin : g_tri_row
      for (col_g = row_g; col_g < LEVELS; col_g = col_g + 1) begin : g_tri_col
        assign lq_r_in[tri_index(row_g, col_g)*SLV_R_W+:SLV_R_W] = qr_out_r[(row_g*LEVELS+col_g)*SLV_R_W+:SLV_R_W];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (qr_out_valid) begin
      lq_r_q[lq_hold_wr_q]    <= lq_r_in;
      lq_perm_q[lq_hold_wr_q] <= qr_out_perm;
      lq_z_q[lq_hold_wr_q]    <= qr_out_z;
    end
  end

  // best path of the window
  reg  [      WIN_W-1:0] lq_win_q;
  reg  [      VEC_W-1:0] lq_vec_next_q;
  reg  [      VEC_W-1:0] lq_win_vec_q;
  reg                    lq_best_on_q;
  reg  [  SLV_PED_W-1:0] lq_best_ped_q;
  reg  [ SLV_PATH_W-1:0] lq_best_path_q;
  wire                   lq_in_win;
  wire                   lq_alt_cycle;
  wire [  SLV_PED_W-1:0] lq_ped0;
  wire [  SLV_PED_W-1:0] lq_ped1;
  wire                   lq_on0;
  wire                   lq_on1;
  wire                   lq_take1;
  wire                   lq_pair_on;
  wire [  SLV_PED_W-1:0] lq_pair_ped;
  wire [ SLV_PATH_W-1:0] lq_pair_path;
  wire                   lq_pair_better;

  assign lq_in_win = kb_cand_start | (lq_win_q != {WIN_W{1'b0}});
  assign lq_alt_cycle = ~kb_cand_start & (lq_win_q >= SLV_KB_DISC_CYCLES);
  assign lq_ped0 = kb_cand_ped[0+:SLV_PED_W];
  assign lq_ped1 = kb_cand_ped[SLV_PED_W+:SLV_PED_W];
  assign lq_on0 = kb_cand_valid[0];
  assign lq_on1 = kb_cand_valid[1] & ~lq_alt_cycle;

  // both comparisons with the held best run beside the pair's own
  assign lq_take1 = lq_on1 & (~lq_on0 | (lq_ped1 < lq_ped0));
  assign lq_pair_on = lq_on0 | lq_on1;
  assign lq_pair_ped = lq_take1 ? lq_ped1 : lq_ped0;
  assign lq_pair_path = lq_take1 ? kb_cand_path[SLV_PATH_W+:SLV_PATH_W] : kb_cand_path[0+:SLV_PATH_W];
  assign lq_pair_better = lq_take1 ? (lq_ped1 < lq_best_ped_q) : (lq_ped0 < lq_best_ped_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lq_win_q      <= {WIN_W{1'b0}};
      lq_vec_next_q <= {VEC_W{1'b0}};
      lq_win_vec_q  <= {VEC_W{1'b0}};
      lq_best_on_q  <= 1'b0;
    end else begin
      if (kb_cand_start) begin
        lq_win_q      <= {{(WIN_W - 1) {1'b0}}, 1'b1};
        lq_vec_next_q <= lq_vec_next_q + 1'b1;
        lq_win_vec_q  <= lq_vec_next_q;
        lq_best_on_q  <= lq_pair_on;
      end else begin
        if (lq_win_q == WIN_LAST) begin
          lq_win_q <= {WIN_W{1'b0}};
        end else if (lq_in_win) begin
          lq_win_q <= lq_win_q + 1'b1;
        end
        if (lq_in_win && lq_pair_on) begin
          lq_best_on_q <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (lq_in_win && lq_pair_on && (kb_cand_start || !lq_best_on_q || lq_pair_better)) begin
      lq_best_ped_q  <= lq_pair_ped;
      lq_best_path_q <= lq_pair_path;
    end
  end

  // stage valids and vector numbers
  reg             lq_p0_q;
  reg             lq_p1_q;
  reg             lq_p2_q;
  reg             lq_p3_q;
  reg             lq_p4_q;
  reg             lq_rec_valid_q;
  reg [VEC_W-1:0] lq_p0_vec_q;
  reg [VEC_W-1:0] lq_p1_vec_q;
  reg [VEC_W-1:0] lq_p2_vec_q;
  reg [VEC_W-1:0] lq_p3_vec_q;
  reg [VEC_W-1:0] lq_p4_vec_q;
  wire            lq_tile_done;

  assign lq_tile_done = lq_p4_q & (lq_p4_vec_q == VEC_LAST);
  assign lane_st_pop = lq_tile_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lq_p0_q        <= 1'b0;
      lq_p1_q        <= 1'b0;
      lq_p2_q        <= 1'b0;
      lq_p3_q        <= 1'b0;
      lq_p4_q        <= 1'b0;
      lq_rec_valid_q <= 1'b0;
      lq_p0_vec_q    <= {VEC_W{1'b0}};
      lq_p1_vec_q    <= {VEC_W{1'b0}};
      lq_p2_vec_q    <= {VEC_W{1'b0}};
      lq_p3_vec_q    <= {VEC_W{1'b0}};
      lq_p4_vec_q    <= {VEC_W{1'b0}};
    end else begin
      lq_p0_q        <= ~kb_cand_start & (lq_win_q == WIN_LAST);
      lq_p1_q        <= lq_p0_q;
      lq_p2_q        <= lq_p1_q;
      lq_p3_q        <= lq_p2_q;
      lq_p4_q        <= lq_p3_q;
      lq_rec_valid_q <= lq_tile_done;
      lq_p0_vec_q    <= lq_win_vec_q;
      lq_p1_vec_q    <= lq_p0_vec_q;
      lq_p2_vec_q    <= lq_p1_vec_q;
      lq_p3_vec_q    <= lq_p2_vec_q;
      lq_p4_vec_q    <= lq_p3_vec_q;
    end
  end

  // hold pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lq_hold_wr_q <= {HOLD_AW{1'b0}};
      lq_hold_rd_q <= {HOLD_AW{1'b0}};
    end else begin
      if (qr_out_valid) begin
        lq_hold_wr_q <= lq_hold_wr_q + 1'b1;
      end
      if (lq_p0_q && lq_p0_vec_q == VEC_LAST) begin
        lq_hold_rd_q <= lq_hold_rd_q + 1'b1;
      end
    end
  end

  // p0: products of r and the best path
  wire [         TRI_W-1:0] lq_r_sel;
  wire [   SLV_Z_VEC_W-1:0] lq_z_sel;
  reg  [  TRI_N*PROD_W-1:0] lq_prod_d;
  reg  [  TRI_N*PROD_W-1:0] lq_prod_q;
  reg  [   SLV_Z_VEC_W-1:0] lq_z_p1_q;
  reg  [LEVELS*SLV_R_W-1:0] lq_rdiag_d;
  reg  [LEVELS*SLV_R_W-1:0] lq_rdiag_q;
  reg  [    SLV_PERM_W-1:0] lq_tile_perm_q;
  reg signed [   SLV_R_W-1:0] lq_r_elem;
  reg signed [ SLV_PAM_W-1:0] lq_sym;
  reg signed [    PROD_W-1:0] lq_prod;

  assign lq_r_sel = lq_r_q[lq_hold_rd_q];
  assign lq_z_sel = lq_z_q[lq_hold_rd_q][lq_p0_vec_q*SLV_Z_VEC_W+:SLV_Z_VEC_W];

  always @(*) begin
    for (i = 0; i < LEVELS; i = i + 1) begin
      for (j = i; j < LEVELS; j = j + 1) begin
        lq_r_elem = lq_r_sel[tri_index(i, j)*SLV_R_W+:SLV_R_W];
        lq_sym = lq_best_path_q[j*SLV_PAM_W+:SLV_PAM_W];
        lq_prod = lq_r_elem * lq_sym;
        lq_prod_d[tri_index(i, j)*PROD_W+:PROD_W] = lq_prod;
      end
      lq_rdiag_d[i*SLV_R_W+:SLV_R_W] = lq_r_sel[tri_index(i, i)*SLV_R_W+:SLV_R_W];
    end
  end

  always @(posedge clk) begin
    if (lq_p0_q) begin
      lq_prod_q      <= lq_prod_d;
      lq_rdiag_q     <= lq_rdiag_d;
      lq_z_p1_q      <= lq_z_sel;
      lq_tile_perm_q <= lq_perm_q[lq_hold_rd_q];
    end
  end

  // p1: row sums in two halves, signal squares
  reg [LEVELS*HALF_W-1:0] lq_lo_d;
  reg [LEVELS*HALF_W-1:0] lq_hi_d;
  reg [  LEVELS*SQ_W-1:0] lq_sig_d;
  reg [LEVELS*HALF_W-1:0] lq_lo_q;
  reg [LEVELS*HALF_W-1:0] lq_hi_q;
  reg [  LEVELS*SQ_W-1:0] lq_sig_p2_q;
  reg [  SLV_Z_VEC_W-1:0] lq_z_p2_q;
  reg [    HALF_W-1:0] lq_lo;
  reg [    HALF_W-1:0] lq_hi;
  reg [    PROD_W-1:0] lq_term;
  reg [  PROD_W-2:0] lq_diag_mag;

  always @(*) begin
    for (i = 0; i < LEVELS; i = i + 1) begin
      lq_lo = {HALF_W{1'b0}};
      lq_hi = {HALF_W{1'b0}};
      for (j = i; j < LEVELS; j = j + 1) begin
        lq_term = lq_prod_q[tri_index(i, j)*PROD_W+:PROD_W];
        if (j < i + 4) begin
          lq_lo = lq_lo + {{(HALF_W - PROD_W) {lq_term[PROD_W-1]}}, lq_term};
        end else begin
          lq_hi = lq_hi + {{(HALF_W - PROD_W) {lq_term[PROD_W-1]}}, lq_term};
        end
      end
      lq_lo_d[i*HALF_W+:HALF_W] = lq_lo;
      lq_hi_d[i*HALF_W+:HALF_W] = lq_hi;
      lq_term = lq_prod_q[tri_index(i, i)*PROD_W+:PROD_W];
      lq_diag_mag = lq_term[PROD_W-1] ? ~lq_term[PROD_W-2:0] + 1'b1 : lq_term[PROD_W-2:0];
      lq_sig_d[i*SQ_W+:SQ_W] = {{(SQ_W - PROD_W + 1) {1'b0}}, lq_diag_mag} * {{(SQ_W - PROD_W + 1) {1'b0}}, lq_diag_mag};
    end
  end

  always @(posedge clk) begin
    if (lq_p1_q) begin
      lq_lo_q     <= lq_lo_d;
      lq_hi_q     <= lq_hi_d;
      lq_sig_p2_q <= lq_sig_d;
      lq_z_p2_q   <= lq_z_p1_q;
    end
  end

  // p2: residual, clamped to the symmetric 16-bit range
  reg [LEVELS*SLV_R_W-1:0] lq_clamp_d;
  reg [LEVELS*SLV_R_W-1:0] lq_clamp_q;
  reg [   LEVELS*SQ_W-1:0] lq_sig_p3_q;
  reg signed [  ERR_W-1:0] lq_err;
  reg [        SLV_Z_W-1:0] lq_z_elem;
  reg [         HALF_W-1:0] lq_lo_row;
  reg [         HALF_W-1:0] lq_hi_row;

  always @(*) begin
    for (i = 0; i < LEVELS; i = i + 1) begin
      lq_z_elem = lq_z_p2_q[i*SLV_Z_W+:SLV_Z_W];
      lq_lo_row = lq_lo_q[i*HALF_W+:HALF_W];
      lq_hi_row = lq_hi_q[i*HALF_W+:HALF_W];
      lq_err = {{(ERR_W - SLV_Z_W) {lq_z_elem[SLV_Z_W-1]}}, lq_z_elem}
          - {{(ERR_W - HALF_W) {lq_lo_row[HALF_W-1]}}, lq_lo_row}
          - {{(ERR_W - HALF_W) {lq_hi_row[HALF_W-1]}}, lq_hi_row};
      if (lq_err > $signed({{(ERR_W - SLV_R_W) {1'b0}}, RES_MAX})) begin
        lq_clamp_d[i*SLV_R_W+:SLV_R_W] = RES_MAX;
      end else if (lq_err < $signed({{(ERR_W - SLV_R_W) {1'b1}}, RES_MIN})) begin
        lq_clamp_d[i*SLV_R_W+:SLV_R_W] = RES_MIN;
      end else begin
        lq_clamp_d[i*SLV_R_W+:SLV_R_W] = lq_err[SLV_R_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (lq_p2_q) begin
      lq_clamp_q  <= lq_clamp_d;
      lq_sig_p3_q <= lq_sig_p2_q;
    end
  end

  // p3: residual squares, idle rows and padded vectors dropped
  reg [LEVELS*RES_SQ_W-1:0] lq_res_d;
  reg [   LEVELS*SQ_W-1:0] lq_sig_p3_d;
  reg [LEVELS*RES_SQ_W-1:0] lq_res_p4_q;
  reg [   LEVELS*SQ_W-1:0] lq_sig_p4_q;
  reg signed [    SLV_R_W-1:0] lq_clamp;
  reg        [   RES_SQ_W-1:0] lq_res_sq;
  reg                          lq_row_on;

  always @(*) begin
    for (i = 0; i < LEVELS; i = i + 1) begin
      lq_clamp = lq_clamp_q[i*SLV_R_W+:SLV_R_W];
      lq_res_sq = lq_clamp * lq_clamp;
      lq_row_on = (i < 2 * lane_st_layers) && lane_st_vmask[lq_p3_vec_q];
      lq_res_d[i*RES_SQ_W+:RES_SQ_W] = lq_row_on ? lq_res_sq : {RES_SQ_W{1'b0}};
      lq_sig_p3_d[i*SQ_W+:SQ_W] = lq_row_on ? lq_sig_p3_q[i*SQ_W+:SQ_W] : {SQ_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (lq_p3_q) begin
      lq_res_p4_q <= lq_res_d;
      lq_sig_p4_q <= lq_sig_p3_d;
    end
  end

  // p4: sums over the tile's vectors
  reg [LEVELS*SLV_ST_RES_W-1:0] lq_res_acc_d;
  reg [LEVELS*SLV_ST_SIG_W-1:0] lq_sig_acc_d;
  reg [LEVELS*SLV_ST_RES_W-1:0] lq_res_acc_q;
  reg [LEVELS*SLV_ST_SIG_W-1:0] lq_sig_acc_q;
  wire                          lq_first_vec;

  assign lq_first_vec = lq_p4_vec_q == {VEC_W{1'b0}};

  always @(*) begin
    for (i = 0; i < LEVELS; i = i + 1) begin
      lq_res_acc_d[i*SLV_ST_RES_W+:SLV_ST_RES_W] =
          (lq_first_vec ? {SLV_ST_RES_W{1'b0}} : lq_res_acc_q[i*SLV_ST_RES_W+:SLV_ST_RES_W])
          + {{(SLV_ST_RES_W - RES_SQ_W) {1'b0}}, lq_res_p4_q[i*RES_SQ_W+:RES_SQ_W]};
      lq_sig_acc_d[i*SLV_ST_SIG_W+:SLV_ST_SIG_W] =
          (lq_first_vec ? {SLV_ST_SIG_W{1'b0}} : lq_sig_acc_q[i*SLV_ST_SIG_W+:SLV_ST_SIG_W])
          + {{(SLV_ST_SIG_W - SQ_W) {1'b0}}, lq_sig_p4_q[i*SQ_W+:SQ_W]};
    end
  end

  always @(posedge clk) begin
    if (lq_p4_q) begin
      lq_res_acc_q <= lq_res_acc_d;
      lq_sig_acc_q <= lq_sig_acc_d;
    end
  end

  // record
  reg [SLV_ALLOC_W-1:0] lq_rec_alloc_q;
  reg [ SLV_SLOT_W-1:0] lq_rec_slot_q;
  reg [ SLV_PERM_W-1:0] lq_rec_perm_q;
  reg [SLV_TILE_VEC-1:0] lq_rec_vmask_q;
  reg                   lq_rec_erase_q;
  reg [ SLV_NREC_W-1:0] lq_rec_nrec_q;
  reg                   lq_rec_irc_q;
  reg [ SLV_WEXP_W-1:0] lq_rec_wexp_q;
  reg [LEVELS*SLV_R_W-1:0] lq_rec_rdiag_q;

  always @(posedge clk) begin
    if (lq_tile_done) begin
      lq_rec_alloc_q <= lane_st_alloc;
      lq_rec_slot_q  <= lane_st_slot;
      lq_rec_vmask_q <= lane_st_vmask;
      lq_rec_erase_q <= lane_st_erase;
      lq_rec_nrec_q  <= lane_st_nrec;
      lq_rec_irc_q   <= lane_st_irc;
      lq_rec_wexp_q  <= lane_st_wexp;
      lq_rec_perm_q  <= lq_tile_perm_q;
      lq_rec_rdiag_q <= lq_rdiag_q;
    end
  end

  assign lane_st_valid = lq_rec_valid_q;
  assign lane_st_rec = {
    lq_rec_wexp_q,
    lq_rec_irc_q,
    lq_sig_acc_q,
    lq_res_acc_q,
    lq_rec_rdiag_q,
    lq_rec_nrec_q,
    lq_rec_erase_q,
    lq_rec_vmask_q,
    lq_rec_perm_q,
    lq_rec_slot_q,
    lq_rec_alloc_q
  };

endmodule
