module slv_qr (
    clk,
    rst_n,
    qr_in_valid,
    qr_in_h,
    qr_in_y,
    qr_in_layers,
    qr_in_mod,
    qr_out_valid,
    qr_out_r,
    qr_out_z,
    qr_out_perm
);

  `include "slv_params.vh"
  `include "slv_qr.vh"

  localparam ROWS = SLV_NUM_ANT;
  localparam COLS = SLV_NUM_LAYER + SLV_TILE_VEC;
  localparam WORK_W = SLV_QR_WORK_W;
  localparam STATE_W = ROWS * COLS * WORK_W;
  localparam CTRL_W = 6;
  localparam LEVEL_W = 3;
  localparam PHASE_W = 3;
  localparam [LEVEL_W-1:0] LAST_LEVEL = SLV_QR_LEVELS[LEVEL_W-1:0] - 1'b1;
  localparam [PHASE_W-1:0] COMP_PHASE = SLV_QR_ITER[PHASE_W:1];
  localparam R_SHIFT = SLV_QR_WORK_FRAC - SLV_R_FRAC;
  localparam Z_SHIFT = SLV_QR_WORK_FRAC - SLV_Z_FRAC;
  localparam GAIN_W = SLV_QR_GAIN_FRAC + 2;
  localparam FUSED_W = WORK_W + GAIN_W + 2;
  localparam signed [GAIN_W-1:0] GAIN_INV = SLV_QR_GAIN_INV;
  localparam signed [WORK_W:0] R_MAX = (1 << (SLV_R_W - 1)) - 1;
  localparam signed [WORK_W:0] Z_MAX = (1 << (SLV_Z_W - 1)) - 1;
  localparam LAYER_W = 2;
  localparam COL_W = SLV_PERM_W / SLV_REAL_LEVELS;

  // row roles
  localparam [1:0] MODE_IDLE = 2'd0;
  localparam [1:0] MODE_PHASE = 2'd1;
  localparam [1:0] MODE_TOP = 2'd2;
  localparam [1:0] MODE_BOTTOM = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire qr_in_valid;
  input wire [SLV_H_W-1:0] qr_in_h;
  input wire [SLV_TILE_Y_W-1:0] qr_in_y;
  input wire [SLV_LAYERS_W-1:0] qr_in_layers;
  input wire [SLV_MOD_W-1:0] qr_in_mod;
  output wire qr_out_valid;
  output wire [SLV_R_FLAT_W-1:0] qr_out_r;
  output wire [SLV_Z_TILE_W-1:0] qr_out_z;
  output wire [SLV_PERM_W-1:0] qr_out_perm;

  wire qr_load;
  wire [STATE_W-1:0] qr_load_re;
  wire [STATE_W-1:0] qr_load_im;
  wire [SLV_LAYER_PERM_W-1:0] qr_load_perm;

  reg qr_busy_q;
  reg [LEVEL_W-1:0] qr_level_q;
  reg [PHASE_W-1:0] qr_phase_q;
  reg qr_out_valid_q;
  reg [STATE_W-1:0] qr_re_q;
  reg [STATE_W-1:0] qr_im_q;
  reg [SLV_LAYER_PERM_W-1:0] qr_perm_q;
  wire [SLV_PERM_W-1:0] qr_real_perm;
  reg [SLV_R_FLAT_W-1:0] qr_out_r_q;
  reg [SLV_Z_TILE_W-1:0] qr_out_z_q;
  reg [SLV_PERM_W-1:0] qr_out_perm_q;
  reg [ROWS*CTRL_W-1:0] qr_ctrl_next;
  reg [ROWS*CTRL_W-1:0] qr_ctrl_q;

  wire qr_last;
  wire qr_last_first;
  wire [LEVEL_W-1:0] qr_level_next;
  wire qr_comp;
  wire [STATE_W-1:0] qr_pair_u;
  wire [STATE_W-1:0] qr_pair_v;
  wire [STATE_W-1:0] qr_next_u;
  wire [STATE_W-1:0] qr_next_v;
  wire [STATE_W-1:0] qr_re_next;
  wire [STATE_W-1:0] qr_im_next;
  wire [ROWS-1:0] qr_flip;
  wire [ROWS-1:0] qr_first;
  wire [ROWS-1:0] qr_second;
  // every state value is converted to both formats, and synthesis drops the
  // entries that reach neither bus
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ROWS*COLS*SLV_R_W-1:0] qr_final_r_re;
  wire [ROWS*COLS*SLV_R_W-1:0] qr_final_r_im;
  wire [ROWS*COLS*SLV_Z_W-1:0] qr_final_z_re;
  wire [ROWS*COLS*SLV_Z_W-1:0] qr_final_z_im;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLV_R_FLAT_W-1:0] qr_r_bus;
  wire [SLV_Z_TILE_W-1:0] qr_z_bus;

  genvar row;
  genvar col;
  genvar vec;

  function [SLV_R_W-1:0] qr_sat_r;
    input signed [WORK_W:0] value;
    begin
      if (value > R_MAX) qr_sat_r = R_MAX[SLV_R_W-1:0];
      else if (value < -R_MAX) qr_sat_r = -R_MAX[SLV_R_W-1:0];
      else qr_sat_r = value[SLV_R_W-1:0];
    end
  endfunction

  function [SLV_Z_W-1:0] qr_sat_z;
    input signed [WORK_W:0] value;
    begin
      if (value > Z_MAX) qr_sat_z = Z_MAX[SLV_Z_W-1:0];
      else if (value < -Z_MAX) qr_sat_z = -Z_MAX[SLV_Z_W-1:0];
      else qr_sat_z = value[SLV_Z_W-1:0];
    end
  endfunction

  // norms, ordering and permutation
  slv_qr_sort u_sort (
      .clk           (clk),
      .rst_n         (rst_n),
      .sort_in_valid (qr_in_valid),
      .sort_in_h     (qr_in_h),
      .sort_in_y     (qr_in_y),
      .sort_in_layers(qr_in_layers),
      .sort_in_mod   (qr_in_mod),
      .sort_valid_s7 (qr_load),
      .sort_re       (qr_load_re),
      .sort_im       (qr_load_im),
      .sort_perm     (qr_load_perm)
  );

  // level and phase counters
  assign qr_last = qr_busy_q && (qr_level_q == LAST_LEVEL) && (qr_phase_q == COMP_PHASE);
  assign qr_comp = qr_phase_q == COMP_PHASE;
  assign qr_level_next = qr_load ? {LEVEL_W{1'b0}} :
      (qr_busy_q && qr_comp) ? qr_level_q + 1'b1 : qr_level_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qr_busy_q <= 1'b0;
      qr_level_q <= {LEVEL_W{1'b0}};
      qr_phase_q <= {PHASE_W{1'b0}};
      qr_out_valid_q <= 1'b0;
      qr_ctrl_q <= {ROWS * CTRL_W{1'b0}};
    end else begin
      qr_out_valid_q <= qr_last;
      qr_level_q <= qr_level_next;
      qr_ctrl_q <= qr_ctrl_next;
      if (qr_load) begin
        qr_busy_q  <= 1'b1;
        qr_phase_q <= {PHASE_W{1'b0}};
      end else if (qr_busy_q) begin
        if (qr_comp) begin
          qr_phase_q <= {PHASE_W{1'b0}};
          if (qr_level_q == LAST_LEVEL) qr_busy_q <= 1'b0;
        end else begin
          qr_phase_q <= qr_phase_q + 1'b1;
        end
      end
    end
  end

  // rotation schedule, per row {mode, partner, column}, row 3 first
  // The decode is registered ahead of its level to keep it off the rotation path.
  always @* begin
    case (qr_level_next)
      3'd0:
      qr_ctrl_next = {
        MODE_PHASE,
        2'd0,
        2'd0,
        MODE_PHASE,
        2'd0,
        2'd0,
        MODE_PHASE,
        2'd0,
        2'd0,
        MODE_PHASE,
        2'd0,
        2'd0
      };
      3'd1:
      qr_ctrl_next = {
        MODE_BOTTOM, 2'd2, 2'd0, MODE_TOP, 2'd3, 2'd0, MODE_BOTTOM, 2'd0, 2'd0, MODE_TOP, 2'd1, 2'd0
      };
      3'd2:
      qr_ctrl_next = {
        MODE_PHASE,
        2'd0,
        2'd1,
        MODE_BOTTOM,
        2'd0,
        2'd0,
        MODE_PHASE,
        2'd0,
        2'd1,
        MODE_TOP,
        2'd2,
        2'd0
      };
      3'd3:
      qr_ctrl_next = {
        MODE_BOTTOM, 2'd1, 2'd1, MODE_PHASE, 2'd0, 2'd1, MODE_TOP, 2'd3, 2'd1, MODE_IDLE, 2'd0, 2'd0
      };
      3'd4:
      qr_ctrl_next = {
        MODE_PHASE, 2'd0, 2'd2, MODE_BOTTOM, 2'd1, 2'd1, MODE_TOP, 2'd2, 2'd1, MODE_IDLE, 2'd0, 2'd0
      };
      3'd5:
      qr_ctrl_next = {
        MODE_IDLE, 2'd0, 2'd0, MODE_PHASE, 2'd0, 2'd2, MODE_IDLE, 2'd0, 2'd0, MODE_IDLE, 2'd0, 2'd0
      };
      3'd6:
      qr_ctrl_next = {
        MODE_BOTTOM, 2'd2, 2'd2, MODE_TOP, 2'd3, 2'd2, MODE_IDLE, 2'd0, 2'd0, MODE_IDLE, 2'd0, 2'd0
      };
      default:
      qr_ctrl_next = {
        MODE_PHASE, 2'd0, 2'd3, MODE_IDLE, 2'd0, 2'd0, MODE_IDLE, 2'd0, 2'd0, MODE_IDLE, 2'd0, 2'd0
      };
    endcase
  end

  // rotation array
  // A phase row rotates its own (re, im) pairs. An elimination pair of rows
  // shares one direction: the top row rotates the real parts of both rows and
  // the bottom row the imaginary parts.
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire [1:0] row_mode;
      wire [1:0] row_partner;
      wire [1:0] row_column;
      wire [1:0] row_source;
      wire [4:0] row_lead;

      assign row_mode = qr_ctrl_q[row*CTRL_W+4+:2];
      assign row_partner = qr_ctrl_q[row*CTRL_W+2+:2];
      assign row_column = qr_ctrl_q[row*CTRL_W+:2];
      assign row_source = (row_mode == MODE_BOTTOM) ? row_partner : row;
      assign row_lead = row * COLS + {3'b000, row_column};

      for (col = 0; col < COLS; col = col + 1) begin : g_col
        localparam OWN = (row * COLS + col) * WORK_W;
        localparam [2:0] COLUMN = col;

        wire [WORK_W-1:0] partner_re;
        wire [WORK_W-1:0] partner_im;
        wire [WORK_W-1:0] partner_next_u;
        wire [WORK_W-1:0] partner_next_v;

        assign partner_re = qr_re_q[(row_partner*COLS+col)*WORK_W+:WORK_W];
        assign partner_im = qr_im_q[(row_partner*COLS+col)*WORK_W+:WORK_W];
        assign partner_next_u = qr_next_u[(row_partner*COLS+col)*WORK_W+:WORK_W];
        assign partner_next_v = qr_next_v[(row_partner*COLS+col)*WORK_W+:WORK_W];

        assign qr_pair_u[OWN+:WORK_W] = (row_mode == MODE_BOTTOM) ? partner_im : qr_re_q[OWN+:WORK_W];
        assign qr_pair_v[OWN+:WORK_W] = (row_mode == MODE_TOP) ? partner_re : qr_im_q[OWN+:WORK_W];

        slv_cordic_pair u_pair (
            .pair_u(qr_pair_u[OWN+:WORK_W]),
            .pair_v(qr_pair_v[OWN+:WORK_W]),
            .pair_step(qr_phase_q[1:0]),
            .pair_comp(qr_comp),
            .pair_lead  ((row_mode == MODE_PHASE || row_mode == MODE_TOP) && {1'b0, row_column} == COLUMN),
            .pair_flip(qr_flip[row_source]),
            .pair_first(qr_first[row_source]),
            .pair_second(qr_second[row_source]),
            .pair_u_next(qr_next_u[OWN+:WORK_W]),
            .pair_v_next(qr_next_v[OWN+:WORK_W])
        );

        assign qr_re_next[OWN+:WORK_W] = (row_mode == MODE_IDLE) ? qr_re_q[OWN+:WORK_W] :
            (row_mode == MODE_BOTTOM) ? partner_next_v : qr_next_u[OWN+:WORK_W];
        assign qr_im_next[OWN+:WORK_W] = (row_mode == MODE_IDLE) ? qr_im_q[OWN+:WORK_W] :
            (row_mode == MODE_TOP) ? partner_next_u : qr_next_v[OWN+:WORK_W];
      end

      slv_cordic_dir u_dir (
          .dir_lead_u(qr_pair_u[row_lead*WORK_W+:WORK_W]),
          .dir_lead_v(qr_pair_v[row_lead*WORK_W+:WORK_W]),
          .dir_step  (qr_phase_q[1:0]),
          .dir_flip  (qr_flip[row]),
          .dir_first (qr_first[row]),
          .dir_second(qr_second[row])
      );
    end
  endgenerate

  // working state
  always @(posedge clk) begin
    if (qr_load) begin
      qr_re_q   <= qr_load_re;
      qr_im_q   <= qr_load_im;
      qr_perm_q <= qr_load_perm;
    end else if (qr_busy_q) begin
      qr_re_q <= qr_re_next;
      qr_im_q <= qr_im_next;
    end
  end

  // rounding and saturation of the final state
  // Row 3 is still in its last phase step, so its correction, compensation and
  // output rounding are taken in one sum to keep a single carry chain there.
  assign qr_last_first = ~qr_im_q[((ROWS-1)*COLS+ROWS-1)*WORK_W+WORK_W-1];

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_final_row
      for (col = 0; col < COLS; col = col + 1) begin : g_final_col
        localparam OWN = (row * COLS + col) * WORK_W;
        localparam SHIFT = (col < SLV_NUM_LAYER) ? R_SHIFT : Z_SHIFT;
        localparam signed [FUSED_W-1:0] FUSED_HALF = 1 <<< (SLV_QR_GAIN_FRAC + SHIFT - 1);
        localparam signed [WORK_W:0] HALF = 1 <<< (SHIFT - 1);

        wire signed [WORK_W-1:0] state_re;
        wire signed [WORK_W-1:0] state_im;
        wire signed [  WORK_W:0] round_re;
        wire signed [  WORK_W:0] round_im;

        assign state_re = qr_re_q[OWN+:WORK_W];
        assign state_im = qr_im_q[OWN+:WORK_W];

        if (row == ROWS - 1) begin : g_fused
          // the low bits are the dropped fraction
          /* verilator lint_off UNUSEDSIGNAL */
          wire signed [FUSED_W-1:0] fused_re;
          wire signed [FUSED_W-1:0] fused_im;
          /* verilator lint_on UNUSEDSIGNAL */

          wire signed [ WORK_W-1:0] fine_re;
          wire signed [ WORK_W-1:0] fine_im;

          assign fine_re  = qr_last_first ? state_im >>> SLV_QR_ITER : -(state_im >>> SLV_QR_ITER);
          assign fine_im  = qr_last_first ? state_re >>> SLV_QR_ITER : -(state_re >>> SLV_QR_ITER);
          assign fused_re = state_re * GAIN_INV + fine_re * GAIN_INV + FUSED_HALF;
          assign fused_im = state_im * GAIN_INV - fine_im * GAIN_INV + FUSED_HALF;
          if (col == ROWS - 1) begin : g_lead
            assign round_re = fused_re[FUSED_W-1] ? {(WORK_W + 1) {1'b0}} :
                fused_re[SLV_QR_GAIN_FRAC+SHIFT+:WORK_W+1];
            assign round_im = {(WORK_W + 1) {1'b0}};
          end else begin : g_follow
            assign round_re = fused_re[SLV_QR_GAIN_FRAC+SHIFT+:WORK_W+1];
            assign round_im = fused_im[SLV_QR_GAIN_FRAC+SHIFT+:WORK_W+1];
          end
        end else begin : g_plain
          wire signed [WORK_W:0] plain_re;
          wire signed [WORK_W:0] plain_im;

          assign plain_re = state_re + HALF;
          assign plain_im = state_im + HALF;
          assign round_re = plain_re >>> SHIFT;
          assign round_im = plain_im >>> SHIFT;
        end

        assign qr_final_r_re[(row*COLS+col)*SLV_R_W+:SLV_R_W] = qr_sat_r(round_re);
        assign qr_final_r_im[(row*COLS+col)*SLV_R_W+:SLV_R_W] = qr_sat_r(round_im);
        assign qr_final_z_re[(row*COLS+col)*SLV_Z_W+:SLV_Z_W] = qr_sat_z(round_re);
        assign qr_final_z_im[(row*COLS+col)*SLV_Z_W+:SLV_Z_W] = qr_sat_z(round_im);
      end
    end
  endgenerate

  // real-valued R, zero below the diagonal
  generate
    for (row = 0; row < SLV_REAL_LEVELS; row = row + 1) begin : g_r_row
      for (col = 0; col < SLV_REAL_LEVELS; col = col + 1) begin : g_r_col
        localparam SOURCE = ((row / 2) * COLS + (col / 2)) * SLV_R_W;
        localparam TARGET = (row * SLV_REAL_LEVELS + col) * SLV_R_W;

        if (row / 2 > col / 2 || (row / 2 == col / 2 && row % 2 != col % 2)) begin : g_zero
          assign qr_r_bus[TARGET+:SLV_R_W] = {SLV_R_W{1'b0}};
        end else if (row % 2 == col % 2) begin : g_real
          assign qr_r_bus[TARGET+:SLV_R_W] = qr_final_r_re[SOURCE+:SLV_R_W];
        end else if (row % 2 == 1) begin : g_imag
          assign qr_r_bus[TARGET+:SLV_R_W] = qr_final_r_im[SOURCE+:SLV_R_W];
        end else begin : g_imag_neg
          assign qr_r_bus[TARGET+:SLV_R_W] = -qr_final_r_im[SOURCE+:SLV_R_W];
        end
      end
    end
  endgenerate

  // z vectors, element 2i real and 2i+1 imaginary part of row i
  generate
    for (vec = 0; vec < SLV_TILE_VEC; vec = vec + 1) begin : g_z_vec
      for (row = 0; row < ROWS; row = row + 1) begin : g_z_row
        localparam SOURCE = (row * COLS + SLV_NUM_LAYER + vec) * SLV_Z_W;
        localparam TARGET = (vec * SLV_REAL_LEVELS + 2 * row) * SLV_Z_W;

        assign qr_z_bus[TARGET+:SLV_Z_W] = qr_final_z_re[SOURCE+:SLV_Z_W];
        assign qr_z_bus[TARGET+SLV_Z_W+:SLV_Z_W] = qr_final_z_im[SOURCE+:SLV_Z_W];
      end
    end
  endgenerate

  // layer order to real columns, in-phase at even positions
  generate
    for (col = 0; col < SLV_NUM_LAYER; col = col + 1) begin : g_real_perm
      assign qr_real_perm[(2*col)*COL_W+:COL_W]   = {qr_perm_q[col*LAYER_W+:LAYER_W], 1'b0};
      assign qr_real_perm[(2*col+1)*COL_W+:COL_W] = {qr_perm_q[col*LAYER_W+:LAYER_W], 1'b1};
    end
  endgenerate

  // outputs hold until the next tile
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qr_out_r_q <= {SLV_R_FLAT_W{1'b0}};
      qr_out_z_q <= {SLV_Z_TILE_W{1'b0}};
      qr_out_perm_q <= {SLV_PERM_W{1'b0}};
    end else if (qr_last) begin
      qr_out_r_q <= qr_r_bus;
      qr_out_z_q <= qr_z_bus;
      qr_out_perm_q <= qr_real_perm;
    end
  end

  assign qr_out_valid = qr_out_valid_q;
  assign qr_out_r = qr_out_r_q;
  assign qr_out_z = qr_out_z_q;
  assign qr_out_perm = qr_out_perm_q;

endmodule
