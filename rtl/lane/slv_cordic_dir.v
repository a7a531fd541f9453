module slv_cordic_dir (
    dir_lead_u,
    dir_lead_v,
    dir_step,
    dir_flip,
    dir_first,
    dir_second
);

  `include "slv_qr.vh"

  input wire [SLV_QR_WORK_W-1:0] dir_lead_u;
  input wire [SLV_QR_WORK_W-1:0] dir_lead_v;
  input wire [1:0] dir_step;
  output wire dir_flip;
  output wire dir_first;
  output wire dir_second;

  wire signed [SLV_QR_WORK_W-1:0] lead_u;
  wire signed [SLV_QR_WORK_W-1:0] lead_v;
  wire signed [SLV_QR_WORK_W-1:0] lead_x;
  wire signed [SLV_QR_WORK_W-1:0] lead_y;
  wire signed [SLV_QR_WORK_W-1:0] lead_x_shift;
  wire signed [SLV_QR_WORK_W-1:0] lead_y_one;

  assign lead_u = dir_lead_u;
  assign lead_v = dir_lead_v;

  // quadrant pre-rotation on the first step only
  assign dir_flip = (dir_step == 2'd0) && lead_u[SLV_QR_WORK_W-1];
  assign dir_first = ~lead_v[SLV_QR_WORK_W-1];
  assign lead_x = dir_flip ? (dir_first ? lead_v : -lead_v) : lead_u;
  assign lead_y = dir_flip ? (dir_first ? -lead_u : lead_u) : lead_v;

  // the second direction is the sign after the first micro-rotation
  assign lead_x_shift = lead_x >>> {dir_step, 1'b0};
  assign lead_y_one = dir_first ? lead_y - lead_x_shift : lead_y + lead_x_shift;
  assign dir_second = ~lead_y_one[SLV_QR_WORK_W-1];

endmodule
