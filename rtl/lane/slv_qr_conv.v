module slv_qr_conv (
    clk,
    rst_n,
    conv_step,
    conv_state,
    conv_corr,
    conv_perm,
    conv_lead
);

  `include "slv_params.vh"
  `include "slv_qr.vh"
  `include "slv_qr_sched.vh"

  parameter ROWS = SLV_QR_ROWS;
  parameter ROW_BASE = 0;

  localparam COLS = SLV_QR_COLS;
  localparam HCOLS = SLV_QR_HCOLS;
  localparam WORK_W = SLV_QR_WORK_W;
  localparam PAIR_W = SLV_QR_PAIR_W;
  localparam STATE_W = ROWS * COLS * PAIR_W;
  localparam POS_W = SLV_QR_ROW_W;

  input wire clk;
  input wire rst_n;
  input wire [SLV_QR_STEP_W-1:0] conv_step;
  // only the channel columns are read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [STATE_W-1:0] conv_state;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ROWS-1:0] conv_corr;
  input wire [SLV_PERM_W-1:0] conv_perm;
  output wire [ROWS*WORK_W-1:0] conv_lead;

  reg [ROWS-1:0] conv_active_q;
  reg [ROWS-1:0] conv_leader_q;
  reg [ROWS*SLV_QR_SC_SIZE_W-1:0] conv_size_q;
  reg [ROWS*ROWS-1:0] conv_part0_q;
  reg [ROWS*ROWS-1:0] conv_part1_q;
  reg [ROWS*ROWS-1:0] conv_part2_q;
  reg [ROWS-1:0] conv_member_q;
  reg [ROWS*HCOLS-1:0] conv_place_q;
  reg [ROWS-1:0] conv_zero_q;

  wire [SLV_QR_STEP_W-1:0] conv_next_step;
  wire [ROWS-1:0] conv_active;
  wire [ROWS-1:0] conv_leader;
  wire [ROWS*SLV_QR_SC_SIZE_W-1:0] conv_size;
  wire [ROWS*ROWS-1:0] conv_part0;
  wire [ROWS*ROWS-1:0] conv_part1;
  wire [ROWS*ROWS-1:0] conv_part2;
  wire [ROWS-1:0] conv_member;
  wire [ROWS*HCOLS-1:0] conv_place;
  wire [ROWS-1:0] conv_zero;

  genvar row;
  genvar other;
  genvar place;

  // group tables of this step and the next, registered every cycle
  assign conv_next_step = conv_step + 1'b1;

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_table
      wire [SLV_QR_SCHED_W-1:0] entry;
      wire [SLV_QR_SCHED_W-1:0] next_entry;
      wire [POS_W-1:0] position;
      wire [POS_W-1:0] next_position;
      // only the array's own rows of each partner field are used
      /* verilator lint_off UNUSEDSIGNAL */
      wire [3*SLV_QR_ROWS:0] parts;
      /* verilator lint_on UNUSEDSIGNAL */

      assign entry = slv_qr_sched(conv_step, slv_qr_row_code(ROW_BASE + row));
      assign next_entry = slv_qr_sched(conv_next_step, slv_qr_row_code(ROW_BASE + row));
      assign position = entry[SLV_QR_SC_LEAD_POS_LSB+:POS_W];
      assign next_position = next_entry[SLV_QR_SC_LEAD_POS_LSB+:POS_W];
      assign parts = slv_qr_sched_parts(entry, ROW_BASE, ROWS);

      for (place = 0; place < HCOLS; place = place + 1) begin : g_place
        assign conv_place[row*HCOLS+place] = next_position == place;
      end

      // the group table of the followers
      assign conv_active[row] = parts[3*SLV_QR_ROWS];
      assign conv_leader[row] = entry[SLV_QR_SC_LEADER];
      assign conv_size[row*SLV_QR_SC_SIZE_W+:SLV_QR_SC_SIZE_W] = entry[SLV_QR_SC_SIZE_LSB+:SLV_QR_SC_SIZE_W];
      assign conv_part0[row*ROWS+:ROWS] = parts[0+:ROWS];
      assign conv_part1[row*ROWS+:ROWS] = parts[SLV_QR_ROWS+:ROWS];
      assign conv_part2[row*ROWS+:ROWS] = parts[2*SLV_QR_ROWS+:ROWS];
      assign conv_member[row] = next_entry[SLV_QR_SC_MEMBER];
      assign conv_zero[row] = conv_active[row] && !entry[SLV_QR_SC_LEADER] && position == next_position;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conv_active_q <= {ROWS{1'b0}};
      conv_leader_q <= {ROWS{1'b0}};
      conv_size_q   <= {(ROWS * SLV_QR_SC_SIZE_W) {1'b0}};
      conv_part0_q  <= {(ROWS * ROWS) {1'b0}};
      conv_part1_q  <= {(ROWS * ROWS) {1'b0}};
      conv_part2_q  <= {(ROWS * ROWS) {1'b0}};
      conv_member_q <= {ROWS{1'b0}};
      conv_place_q  <= {(ROWS * HCOLS) {1'b0}};
      conv_zero_q   <= {ROWS{1'b0}};
    end else begin
      conv_active_q <= conv_active;
      conv_leader_q <= conv_leader;
      conv_size_q   <= conv_size;
      conv_part0_q  <= conv_part0;
      conv_part1_q  <= conv_part1;
      conv_part2_q  <= conv_part2;
      conv_member_q <= conv_member;
      conv_place_q  <= conv_place;
      conv_zero_q   <= conv_zero;
    end
  end

  // rows, each given the others counted from its own row
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire [ROWS*HCOLS*PAIR_W-1:0] state;
      wire [ROWS-1:0] part0;
      wire [ROWS-1:0] part1;
      wire [ROWS-1:0] part2;
      wire [ROWS-1:0] corr;
      wire [WORK_W-1:0] total;

      for (other = 0; other < ROWS; other = other + 1) begin : g_other
        localparam SOURCE = (row + other) % ROWS;

        for (place = 0; place < HCOLS; place = place + 1) begin : g_place
          assign state[(other*HCOLS+place)*PAIR_W+:PAIR_W] = conv_state[(SOURCE*COLS+place)*PAIR_W+:PAIR_W];
        end

        assign part0[other] = conv_part0_q[row*ROWS+SOURCE];
        assign part1[other] = conv_part1_q[row*ROWS+SOURCE];
        assign part2[other] = conv_part2_q[row*ROWS+SOURCE];
        assign corr[other]  = conv_corr[SOURCE];
      end

      slv_qr_conv_row #(
          .ROWS(ROWS)
      ) u_row (
          .row_state (state),
          .row_perm  (conv_perm),
          .row_place (conv_place_q[row*HCOLS+:HCOLS]),
          .row_part0 (part0),
          .row_part1 (part1),
          .row_part2 (part2),
          .row_corr  (corr),
          .row_leader(conv_leader_q[row]),
          .row_size  (conv_size_q[row*SLV_QR_SC_SIZE_W+:SLV_QR_SC_SIZE_W]),
          .row_active(conv_active_q[row]),
          .row_value (total)
      );

      assign conv_lead[row*WORK_W+:WORK_W] = conv_member_q[row] && !conv_zero_q[row] ? total : {WORK_W{1'b0}};
    end
  endgenerate

endmodule
