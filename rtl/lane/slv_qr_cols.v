module slv_qr_cols (
    clk,
    rst_n,
    cols_load,
    cols_load_state,
    cols_pair,
    cols_pair_idx,
    cols_first,
    cols_resolve,
    cols_step,
    cols_flip,
    cols_s,
    cols_t,
    cols_corr,
    cols_lead_col,
    cols_state,
    cols_next
);

  `include "slv_qr.vh"
  `include "slv_qr_sched.vh"
  `include "slv_qr_arith.vh"

  parameter ROWS = SLV_QR_ROWS;
  parameter ROW_BASE = 0;

  localparam COLS = SLV_QR_COLS;
  localparam HCOLS = SLV_QR_HCOLS;
  localparam PAIR_W = SLV_QR_PAIR_W;
  localparam STATE_W = ROWS * COLS * PAIR_W;
  localparam FIRST_COUNT = SLV_QR_PAIRS + 1;
  localparam SECOND_COUNT = SLV_QR_PAIRS;

  input wire clk;
  input wire rst_n;
  input wire cols_load;
  input wire [STATE_W-1:0] cols_load_state;
  input wire cols_pair;
  input wire [SLV_QR_PAIR_IDX_W-1:0] cols_pair_idx;
  input wire cols_first;
  input wire cols_resolve;
  input wire [SLV_QR_STEP_W-1:0] cols_step;
  input wire [ROWS-1:0] cols_flip;
  input wire [ROWS-1:0] cols_s;
  input wire [ROWS-1:0] cols_t;
  input wire [ROWS-1:0] cols_corr;
  input wire [ROWS*HCOLS-1:0] cols_lead_col;
  output wire [STATE_W-1:0] cols_state;
  output wire [STATE_W-1:0] cols_next;

  reg [ROWS-1:0] cols_active_q;
  reg [ROWS-1:0] cols_leader_q;
  reg [ROWS*SLV_QR_SC_SIZE_W-1:0] cols_size_q;
  reg [ROWS*ROWS-1:0] cols_part0_q;
  reg [ROWS*ROWS-1:0] cols_part1_q;
  reg [ROWS*ROWS-1:0] cols_part2_q;

  wire [SLV_QR_STEP_W-1:0] cols_table_step;
  wire [ROWS-1:0] cols_active;
  wire [ROWS-1:0] cols_leader;
  wire [ROWS*SLV_QR_SC_SIZE_W-1:0] cols_size;
  wire [ROWS*ROWS-1:0] cols_part0;
  wire [ROWS*ROWS-1:0] cols_part1;
  wire [ROWS*ROWS-1:0] cols_part2;

  wire [FIRST_COUNT-1:0] cols_first_select;
  wire [SECOND_COUNT-1:0] cols_second_select;
  wire [SLV_QR_SLOTS-1:0] cols_second_slots;
  wire [ROWS-1:0] cols_first_dir;
  wire [ROWS-1:0] cols_update;
  wire [ROWS-1:0] cols_flip_own;
  wire [ROWS-1:0] cols_flip_part;
  wire [4*ROWS-1:0] cols_first_dirs;
  wire [4*ROWS-1:0] cols_second_dirs;
  wire [ROWS*COLS-1:0] cols_zero;

  genvar row;
  genvar col;
  genvar site;

  // group table of the coming step, registered at the load and at every resolve
  assign cols_table_step = cols_load ? cols_step : cols_step + 1'b1;

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_table
      wire [SLV_QR_SCHED_W-1:0] entry;
      // only the array's own rows of each partner field are used
      /* verilator lint_off UNUSEDSIGNAL */
      wire [3*SLV_QR_ROWS:0] parts;
      /* verilator lint_on UNUSEDSIGNAL */

      assign entry = slv_qr_sched(cols_table_step, slv_qr_row_code(ROW_BASE + row));
      assign parts = slv_qr_sched_parts(entry, ROW_BASE, ROWS);
      assign cols_active[row] = parts[3*SLV_QR_ROWS];
      assign cols_leader[row] = entry[SLV_QR_SC_LEADER];
      assign cols_size[row*SLV_QR_SC_SIZE_W+:SLV_QR_SC_SIZE_W] = entry[SLV_QR_SC_SIZE_LSB+:SLV_QR_SC_SIZE_W];
      assign cols_part0[row*ROWS+:ROWS] = parts[0+:ROWS];
      assign cols_part1[row*ROWS+:ROWS] = parts[SLV_QR_ROWS+:ROWS];
      assign cols_part2[row*ROWS+:ROWS] = parts[2*SLV_QR_ROWS+:ROWS];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cols_active_q <= {ROWS{1'b0}};
      cols_leader_q <= {ROWS{1'b0}};
      cols_size_q   <= {(ROWS * SLV_QR_SC_SIZE_W) {1'b0}};
      cols_part0_q  <= {(ROWS * ROWS) {1'b0}};
      cols_part1_q  <= {(ROWS * ROWS) {1'b0}};
      cols_part2_q  <= {(ROWS * ROWS) {1'b0}};
    end else if (cols_load || cols_resolve) begin
      cols_active_q <= cols_active;
      cols_leader_q <= cols_leader;
      cols_size_q   <= cols_size;
      cols_part0_q  <= cols_part0;
      cols_part1_q  <= cols_part1;
      cols_part2_q  <= cols_part2;
    end
  end

  // shift of each micro-step
  generate
    for (col = 0; col < SECOND_COUNT; col = col + 1) begin : g_select
      assign cols_first_select[col]  = cols_pair && cols_pair_idx == col + 1;
      assign cols_second_select[col] = cols_pair_idx == col + 1;
    end
  endgenerate

  assign cols_first_select[FIRST_COUNT-1] = cols_resolve;
  assign cols_second_slots = {1'b0, cols_second_select};
  assign cols_first_dir = cols_resolve ? cols_corr : cols_s;

  // row control, the same for every column
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire [ROWS-1:0] part0;
      wire [ROWS-1:0] part1;
      wire [ROWS-1:0] part2;
      wire leader;

      assign part0 = cols_part0_q[row*ROWS+:ROWS];
      assign part1 = cols_part1_q[row*ROWS+:ROWS];
      assign part2 = cols_part2_q[row*ROWS+:ROWS];
      assign leader = cols_leader_q[row];
      assign cols_update[row] = cols_active_q[row] && (cols_pair || cols_resolve);
      assign cols_flip_own[row] = cols_first && leader && cols_flip[row];
      assign cols_flip_part[row] = cols_first && !leader && |(part0 & cols_flip);
      assign cols_first_dirs[4*row+:4] = {
        |(part2 & cols_first_dir), |(part1 & cols_first_dir), |(part0 & cols_first_dir), cols_first_dir[row]
      };
      assign cols_second_dirs[4*row+:4] = {|(part2 & cols_t), |(part1 & cols_t), |(part0 & cols_t), cols_t[row]};
    end
  endgenerate

  // a follower in its row's leader column is cleared by the resolve
  generate
    for (site = 0; site < ROWS * COLS; site = site + 1) begin : g_follower
      if (site % COLS < HCOLS) begin : g_lead
        assign cols_zero[site] = !cols_leader_q[site/COLS] && cols_lead_col[(site/COLS)*HCOLS+site%COLS];
      end else begin : g_vector
        assign cols_zero[site] = 1'b0;
      end
    end
  endgenerate

  // followers of every column
  slv_qr_col #(
      .ROWS    (ROWS),
      .COLS    (COLS),
      .NEXT_OUT(1)
  ) u_followers (
      .clk             (clk),
      .col_load        (cols_load),
      .col_load_state  (cols_load_state),
      .col_first_select(cols_first_select),
      .col_second_slots(cols_second_slots),
      .col_resolve     (cols_resolve),
      .col_update      (cols_update),
      .col_leader      (cols_leader_q),
      .col_size        (cols_size_q),
      .col_part0       (cols_part0_q),
      .col_part1       (cols_part1_q),
      .col_part2       (cols_part2_q),
      .col_first_dirs  (cols_first_dirs),
      .col_second_dirs (cols_second_dirs),
      .col_flip_own    (cols_flip_own),
      .col_flip_part   (cols_flip_part),
      .col_zero        (cols_zero),
      .col_state       (cols_state),
      .col_next        (cols_next)
  );

endmodule
