// disable iff samples the reset that the design uses asynchronously
/* verilator lint_off SYNCASYNCNET */

module slv_qr_chk (
    clk,
    rst_n,
    qr_in_valid,
    qr_in_layers,
    qr_out_valid,
    qr_out_r,
    qr_out_z,
    qr_out_perm
);

  `include "slv_params.vh"
  `include "slv_qr.vh"

  input wire clk;
  input wire rst_n;
  input wire qr_in_valid;
  input wire [SLV_LAYERS_W-1:0] qr_in_layers;
  input wire qr_out_valid;
  input wire [SLV_R_FLAT_W-1:0] qr_out_r;
  input wire [SLV_Z_TILE_W-1:0] qr_out_z;
  input wire [SLV_PERM_W-1:0] qr_out_perm;

  // checks start at the first reset
  wire chk_armed;

  slv_chk_arm u_arm (
      .clk     (clk),
      .rst_n   (rst_n),
      .armed   (chk_armed),
      .released()
  );

  wire [SLV_REAL_LEVELS-1:0] chk_diag_negative;
  wire [SLV_REAL_LEVELS*SLV_REAL_LEVELS-1:0] chk_lower_nonzero;
  wire [SLV_NUM_LAYER-1:0] chk_layer_seen;
  wire [SLV_NUM_LAYER-1:0] chk_inactive_moved;
  reg [SLV_QR_LAT-1:0] chk_in_history;
  reg [SLV_LAYERS_W-1:0] chk_layers_history[0:SLV_QR_LAT-1];
  integer stage;

  genvar row;
  genvar col;

  // triangular shape and diagonal sign
  generate
    for (row = 0; row < SLV_REAL_LEVELS; row = row + 1) begin : g_row
      assign chk_diag_negative[row] = qr_out_r[(row*SLV_REAL_LEVELS+row)*SLV_R_W+SLV_R_W-1];
      for (col = 0; col < SLV_REAL_LEVELS; col = col + 1) begin : g_col
        if (col < row) begin : g_lower
          assign chk_lower_nonzero[row*SLV_REAL_LEVELS+col] =
              |qr_out_r[(row*SLV_REAL_LEVELS+col)*SLV_R_W+:SLV_R_W];
        end else begin : g_upper
          assign chk_lower_nonzero[row*SLV_REAL_LEVELS+col] = 1'b0;
        end
      end
    end
  endgenerate

  // every original layer appears once in the permutation
  generate
    for (col = 0; col < SLV_NUM_LAYER; col = col + 1) begin : g_layer
      assign chk_layer_seen[col] = (qr_out_perm[1:0] == col) || (qr_out_perm[3:2] == col) ||
          (qr_out_perm[5:4] == col) || (qr_out_perm[7:6] == col);
    end
  endgenerate

  // inactive layers keep their own position
  generate
    for (col = 0; col < SLV_NUM_LAYER; col = col + 1) begin : g_inactive
      assign chk_inactive_moved[col] = (col >= chk_layers_history[SLV_QR_LAT-1]) && (qr_out_perm[col*2+:2] != col);
    end
  endgenerate

  // shift registers instead of a deep $past
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_in_history <= {SLV_QR_LAT{1'b0}};
    else chk_in_history <= {chk_in_history[SLV_QR_LAT-2:0], qr_in_valid};
  end

  always @(posedge clk) begin
    chk_layers_history[0] <= qr_in_layers;
    for (stage = 1; stage < SLV_QR_LAT; stage = stage + 1) begin
      chk_layers_history[stage] <= chk_layers_history[stage-1];
    end
  end

  // tile spacing and fixed latency
  a_in_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
      qr_in_valid |=> !qr_in_valid [* SLV_LANE_PERIOD - 1]);

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) qr_in_valid |-> ##SLV_QR_LAT qr_out_valid);

  a_no_spurious_out :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
      qr_out_valid |-> chk_in_history[SLV_QR_LAT-1]);

  // results
  a_diag_nonnegative :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) qr_out_valid |-> chk_diag_negative == 0);

  a_lower_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) qr_out_valid |-> chk_lower_nonzero == 0);

  a_perm_complete :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) qr_out_valid |-> &chk_layer_seen);

  a_perm_inactive :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) qr_out_valid |-> chk_inactive_moved == 0);

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) !qr_out_valid |-> $stable(
      qr_out_r
  ) && $stable(
      qr_out_z
  ) && $stable(
      qr_out_perm
  ));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) !$isunknown(
      {qr_out_valid, qr_out_r, qr_out_z, qr_out_perm}
  ));

endmodule

bind slv_qr slv_qr_chk u_qr_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .qr_in_valid (qr_in_valid),
    .qr_in_layers(qr_in_layers),
    .qr_out_valid(qr_out_valid),
    .qr_out_r    (qr_out_r),
    .qr_out_z    (qr_out_z),
    .qr_out_perm (qr_out_perm)
);
