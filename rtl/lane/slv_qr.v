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
  `include "slv_qr_sched.vh"

  localparam W = SLV_QR_WORK_W;
  localparam PAIR_W = SLV_QR_PAIR_W;
  localparam ROWS = SLV_QR_ROWS;
  localparam COLS = SLV_QR_COLS;
  localparam HCOLS = SLV_QR_HCOLS;
  localparam TAIL_BASE = SLV_QR_TAIL_BASE;
  localparam TAIL_ROWS = SLV_QR_TAIL_ROWS;
  localparam ROW_PAIRS_W = COLS * PAIR_W;
  localparam COUNT_W = 6;
  localparam PHASE_W = 3;
  localparam COL_W = SLV_PERM_W / SLV_REAL_LEVELS;
  localparam [PHASE_W-1:0] RESOLVE = SLV_QR_PAIRS;
  localparam [COUNT_W-1:0] LOAD_CYCLE = SLV_QR_LOAD_CYCLE;
  localparam [SLV_QR_STEP_W-1:0] MAIN_LAST = SLV_QR_MAIN_STEPS;
  localparam [SLV_QR_STEP_W-1:0] TAIL_FIRST = SLV_QR_MAIN_STEPS + 1;
  localparam [SLV_QR_STEP_W-1:0] TAIL_LAST = SLV_QR_STEPS;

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

  // main control, counted from the start
  reg qr_main_busy_q;
  reg [COUNT_W-1:0] qr_main_count_q;
  reg qr_main_run_q;
  reg [SLV_QR_STEP_W-1:0] qr_main_step_q;
  reg [PHASE_W-1:0] qr_main_phase_q;
  reg qr_main_load_q;
  reg qr_main_pair_q;
  reg qr_main_first_q;
  reg qr_main_lead_first_q;
  reg qr_main_resolve_q;
  reg [SLV_QR_PAIR_IDX_W-1:0] qr_main_idx_q;
  reg [ROWS*HCOLS-1:0] qr_main_lead_col_q;
  reg qr_main_busy_next;
  reg [COUNT_W-1:0] qr_main_count_next;
  reg qr_main_run_next;
  reg [SLV_QR_STEP_W-1:0] qr_main_step_next;
  reg [PHASE_W-1:0] qr_main_phase_next;
  wire qr_handover;

  // tail control, started by the handover
  reg qr_tail_run_q;
  reg [SLV_QR_STEP_W-1:0] qr_tail_step_q;
  reg [PHASE_W-1:0] qr_tail_phase_q;
  reg qr_tail_out_q;
  reg qr_tail_pair_q;
  reg qr_tail_first_q;
  reg qr_tail_lead_first_q;
  reg qr_tail_resolve_q;
  reg [SLV_QR_PAIR_IDX_W-1:0] qr_tail_idx_q;
  reg [TAIL_ROWS*HCOLS-1:0] qr_tail_lead_col_q;
  reg [SLV_PERM_W-1:0] qr_tail_perm_q;
  reg qr_tail_flip_q;
  reg qr_tail_run_next;
  reg [SLV_QR_STEP_W-1:0] qr_tail_step_next;
  reg [PHASE_W-1:0] qr_tail_phase_next;
  reg qr_tail_out_next;

  // front end
  wire [ROWS*COLS*W-1:0] qr_front_state;
  wire [ROWS*W-1:0] qr_front_lead;
  wire [SLV_PERM_W-1:0] qr_front_perm;
  wire [ROWS*COLS*PAIR_W-1:0] qr_front_pairs;

  // main array
  wire [ROWS*COLS*PAIR_W-1:0] qr_main_state;
  // rows 0 to 4 are read from the state once the array is idle
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ROWS*COLS*PAIR_W-1:0] qr_main_next;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROWS*W-1:0] qr_main_conv;
  wire [ROWS*W-1:0] qr_main_lead_val;
  wire [ROWS-1:0] qr_main_flip;
  wire [ROWS-1:0] qr_main_s;
  wire [ROWS-1:0] qr_main_t;
  wire [ROWS-1:0] qr_main_corr;
  wire [ROWS*HCOLS-1:0] qr_main_lead_col;

  // tail array
  wire [TAIL_ROWS*COLS*PAIR_W-1:0] qr_tail_state;
  // the tail array's next state only feeds its own registers
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TAIL_ROWS*COLS*PAIR_W-1:0] qr_tail_next;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TAIL_ROWS*W-1:0] qr_tail_conv;
  wire [TAIL_ROWS*W-1:0] qr_tail_lead_val;
  wire qr_tail_lead_load;
  wire [TAIL_ROWS-1:0] qr_tail_flip;
  wire [TAIL_ROWS-1:0] qr_tail_s;
  wire [TAIL_ROWS-1:0] qr_tail_t;
  wire [TAIL_ROWS-1:0] qr_tail_corr;
  wire [TAIL_ROWS*HCOLS-1:0] qr_tail_lead_col;

  genvar row;
  genvar col;

  // one-hot original column of a row's group leader column, 0 for rows outside a group
  function [HCOLS-1:0] qr_lead_col;
    input [SLV_QR_STEP_W-1:0] step;
    input [SLV_QR_ROW_W-1:0] global_row;
    input [SLV_PERM_W-1:0] perm;
    reg [SLV_QR_SCHED_W-1:0] entry;
    reg [  SLV_QR_ROW_W-1:0] position;
    begin
      entry = slv_qr_sched(step, global_row);
      position = entry[SLV_QR_SC_LEAD_POS_LSB+:SLV_QR_ROW_W];
      qr_lead_col = {HCOLS{entry[SLV_QR_SC_MEMBER]}} & ({{(HCOLS - 1) {1'b0}}, 1'b1} << perm[position*COL_W+:COL_W]);
    end
  endfunction

  // order, load and pivots
  slv_qr_front u_front (
      .clk            (clk),
      .rst_n          (rst_n),
      .front_in_valid (qr_in_valid),
      .front_in_h     (qr_in_h),
      .front_in_y     (qr_in_y),
      .front_in_layers(qr_in_layers),
      .front_in_mod   (qr_in_mod),
      .front_state    (qr_front_state),
      .front_lead     (qr_front_lead),
      .front_perm     (qr_front_perm)
  );

  // exact initial state as pairs with a zero carry
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_front_pair
      for (col = 0; col < COLS; col = col + 1) begin : g_col
        localparam ENTRY = row * COLS + col;

        assign qr_front_pairs[ENTRY*PAIR_W+:PAIR_W] = {
          {SLV_QR_CARRY_W{1'b0}}, {(SLV_QR_SUM_W - W) {qr_front_state[ENTRY*W+W-1]}}, qr_front_state[ENTRY*W+:W]
        };
      end
    end
  endgenerate

  // main control: load in cycle 2, steps 1 to 6 of six cycles each from cycle 3
  always @* begin
    qr_main_busy_next  = qr_main_busy_q;
    qr_main_count_next = qr_main_count_q;
    qr_main_run_next   = qr_main_run_q;
    qr_main_step_next  = qr_main_step_q;
    qr_main_phase_next = qr_main_phase_q;
    if (qr_in_valid) begin
      qr_main_busy_next  = 1'b1;
      qr_main_count_next = {{(COUNT_W - 1) {1'b0}}, 1'b1};
      qr_main_run_next   = 1'b0;
      qr_main_step_next  = {{(SLV_QR_STEP_W - 1) {1'b0}}, 1'b1};
      qr_main_phase_next = {PHASE_W{1'b0}};
    end else if (qr_main_busy_q) begin
      qr_main_count_next = qr_main_count_q + 1'b1;
      if (qr_main_count_q == LOAD_CYCLE) qr_main_run_next = 1'b1;
      if (qr_main_run_q) begin
        if (qr_main_phase_q == RESOLVE) begin
          qr_main_phase_next = {PHASE_W{1'b0}};
          qr_main_step_next  = qr_main_step_q + 1'b1;
          if (qr_main_step_q == MAIN_LAST) begin
            qr_main_run_next  = 1'b0;
            qr_main_busy_next = 1'b0;
          end
        end else begin
          qr_main_phase_next = qr_main_phase_q + 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qr_main_busy_q <= 1'b0;
      qr_main_count_q <= {COUNT_W{1'b0}};
      qr_main_run_q <= 1'b0;
      qr_main_step_q <= {SLV_QR_STEP_W{1'b0}};
      qr_main_phase_q <= {PHASE_W{1'b0}};
      qr_main_load_q <= 1'b0;
      qr_main_pair_q <= 1'b0;
      qr_main_first_q <= 1'b0;
      qr_main_lead_first_q <= 1'b0;
      qr_main_resolve_q <= 1'b0;
      qr_main_idx_q <= {SLV_QR_PAIR_IDX_W{1'b0}};
      qr_main_lead_col_q <= {(ROWS * HCOLS) {1'b0}};
    end else begin
      qr_main_busy_q <= qr_main_busy_next;
      qr_main_count_q <= qr_main_count_next;
      qr_main_run_q <= qr_main_run_next;
      qr_main_step_q <= qr_main_step_next;
      qr_main_phase_q <= qr_main_phase_next;
      qr_main_load_q <= qr_main_busy_next && !qr_main_run_next && qr_main_count_next == LOAD_CYCLE;
      qr_main_pair_q <= qr_main_run_next && qr_main_phase_next != RESOLVE;
      qr_main_first_q <= qr_main_run_next && qr_main_phase_next == {PHASE_W{1'b0}};
      // the leader unit's own copy, because the cells' copy drives some 3,000 loads
      qr_main_lead_first_q <= qr_main_run_next && qr_main_phase_next == {PHASE_W{1'b0}};
      qr_main_resolve_q <= qr_main_run_next && qr_main_phase_next == RESOLVE;
      qr_main_idx_q <= qr_main_run_next ? qr_main_phase_next + 1'b1 : {SLV_QR_PAIR_IDX_W{1'b0}};
      qr_main_lead_col_q <= qr_main_lead_col;
    end
  end

  // leader columns of the current step, registered a cycle ahead of the resolve that clears them
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_main_col
      assign qr_main_lead_col[row*HCOLS+:HCOLS] = qr_lead_col(qr_main_step_q, slv_qr_row_code(row), qr_front_perm);
    end
  endgenerate

  // steps 1 to 6
  assign qr_main_lead_val = qr_main_load_q ? qr_front_lead : qr_main_conv;

  slv_qr_cols #(
      .ROWS    (ROWS),
      .ROW_BASE(0)
  ) u_main_cols (
      .clk            (clk),
      .rst_n          (rst_n),
      .cols_load      (qr_main_load_q),
      .cols_load_state(qr_front_pairs),
      .cols_pair      (qr_main_pair_q),
      .cols_pair_idx  (qr_main_idx_q),
      .cols_first     (qr_main_first_q),
      .cols_resolve   (qr_main_resolve_q),
      .cols_step      (qr_main_step_q),
      .cols_flip      (qr_main_flip),
      .cols_s         (qr_main_s),
      .cols_t         (qr_main_t),
      .cols_corr      (qr_main_corr),
      .cols_lead_col  (qr_main_lead_col_q),
      .cols_state     (qr_main_state),
      .cols_next      (qr_main_next)
  );

  slv_qr_lead #(
      .ROWS    (ROWS),
      .ROW_BASE(0)
  ) u_main_lead (
      .clk          (clk),
      .rst_n        (rst_n),
      .lead_load    (qr_main_load_q || qr_main_resolve_q),
      .lead_load_val(qr_main_lead_val),
      .lead_pair    (qr_main_pair_q),
      .lead_first   (qr_main_lead_first_q),
      .lead_resolve (qr_main_resolve_q),
      .lead_step    (qr_main_step_q),
      .lead_flip    (qr_main_flip),
      .lead_s       (qr_main_s),
      .lead_t       (qr_main_t),
      .lead_corr    (qr_main_corr)
  );

  slv_qr_conv #(
      .ROWS    (ROWS),
      .ROW_BASE(0)
  ) u_main_conv (
      .clk       (clk),
      .rst_n     (rst_n),
      .conv_step (qr_main_step_q),
      .conv_state(qr_main_state),
      .conv_corr (qr_main_corr),
      .conv_perm (qr_front_perm),
      .conv_lead (qr_main_conv)
  );

  // rows 5 to 7 move to the tail array at the end of step 6
  // A start up to 37 cycles after the last one restarts the main control before this, which
  // drops the earlier tile. A tile that has reached the handover always completes.
  assign qr_handover = qr_main_resolve_q && qr_main_step_q == MAIN_LAST;

  // tail control: steps 7 and 8 from cycle 39, output stage in cycle 51
  always @* begin
    qr_tail_run_next   = qr_tail_run_q;
    qr_tail_step_next  = qr_tail_step_q;
    qr_tail_phase_next = qr_tail_phase_q;
    qr_tail_out_next   = 1'b0;
    if (qr_handover) begin
      qr_tail_run_next   = 1'b1;
      qr_tail_step_next  = TAIL_FIRST;
      qr_tail_phase_next = {PHASE_W{1'b0}};
    end else if (qr_tail_run_q) begin
      if (qr_tail_phase_q == RESOLVE) begin
        qr_tail_phase_next = {PHASE_W{1'b0}};
        if (qr_tail_step_q == TAIL_LAST) begin
          qr_tail_run_next  = 1'b0;
          qr_tail_step_next = TAIL_FIRST;
          qr_tail_out_next  = 1'b1;
        end else begin
          qr_tail_step_next = qr_tail_step_q + 1'b1;
        end
      end else begin
        qr_tail_phase_next = qr_tail_phase_q + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qr_tail_run_q <= 1'b0;
      qr_tail_step_q <= TAIL_FIRST;
      qr_tail_phase_q <= {PHASE_W{1'b0}};
      qr_tail_out_q <= 1'b0;
      qr_tail_pair_q <= 1'b0;
      qr_tail_first_q <= 1'b0;
      qr_tail_lead_first_q <= 1'b0;
      qr_tail_resolve_q <= 1'b0;
      qr_tail_idx_q <= {SLV_QR_PAIR_IDX_W{1'b0}};
      qr_tail_lead_col_q <= {(TAIL_ROWS * HCOLS) {1'b0}};
      qr_tail_perm_q <= {SLV_PERM_W{1'b0}};
      qr_tail_flip_q <= 1'b0;
    end else begin
      qr_tail_run_q <= qr_tail_run_next;
      qr_tail_step_q <= qr_tail_step_next;
      qr_tail_phase_q <= qr_tail_phase_next;
      qr_tail_out_q <= qr_tail_out_next;
      qr_tail_pair_q <= qr_tail_run_next && qr_tail_phase_next != RESOLVE;
      qr_tail_first_q <= qr_tail_run_next && qr_tail_phase_next == {PHASE_W{1'b0}};
      // the leader unit's own copy
      qr_tail_lead_first_q <= qr_tail_run_next && qr_tail_phase_next == {PHASE_W{1'b0}};
      qr_tail_resolve_q <= qr_tail_run_next && qr_tail_phase_next == RESOLVE;
      qr_tail_idx_q <= qr_tail_run_next ? qr_tail_phase_next + 1'b1 : {SLV_QR_PAIR_IDX_W{1'b0}};
      qr_tail_lead_col_q <= qr_tail_lead_col;
      // the front end takes the next tile's pivots from cycle 43, so the tail keeps its own copy
      if (qr_handover) qr_tail_perm_q <= qr_front_perm;
      // sign of row 7 in the leader column of sorted position 7, from the step 8 resolve
      if (qr_tail_resolve_q && qr_tail_step_q == TAIL_LAST) qr_tail_flip_q <= qr_tail_conv[TAIL_ROWS*W-1];
    end
  end

  generate
    for (row = 0; row < TAIL_ROWS; row = row + 1) begin : g_tail_col
      assign qr_tail_lead_col[row*HCOLS+:HCOLS] = qr_lead_col(
          qr_tail_step_q, slv_qr_row_code(TAIL_BASE + row), qr_tail_perm_q
      );
    end
  endgenerate

  // steps 7 and 8
  assign qr_tail_lead_load = qr_handover || qr_tail_resolve_q;
  assign qr_tail_lead_val  = qr_handover ? qr_main_conv[TAIL_BASE*W+:TAIL_ROWS*W] : qr_tail_conv;

  slv_qr_cols #(
      .ROWS    (TAIL_ROWS),
      .ROW_BASE(TAIL_BASE)
  ) u_tail_cols (
      .clk            (clk),
      .rst_n          (rst_n),
      .cols_load      (qr_handover),
      .cols_load_state(qr_main_next[TAIL_BASE*ROW_PAIRS_W+:TAIL_ROWS*ROW_PAIRS_W]),
      .cols_pair      (qr_tail_pair_q),
      .cols_pair_idx  (qr_tail_idx_q),
      .cols_first     (qr_tail_first_q),
      .cols_resolve   (qr_tail_resolve_q),
      .cols_step      (qr_tail_step_q),
      .cols_flip      (qr_tail_flip),
      .cols_s         (qr_tail_s),
      .cols_t         (qr_tail_t),
      .cols_corr      (qr_tail_corr),
      .cols_lead_col  (qr_tail_lead_col_q),
      .cols_state     (qr_tail_state),
      .cols_next      (qr_tail_next)
  );

  slv_qr_lead #(
      .ROWS    (TAIL_ROWS),
      .ROW_BASE(TAIL_BASE)
  ) u_tail_lead (
      .clk          (clk),
      .rst_n        (rst_n),
      .lead_load    (qr_tail_lead_load),
      .lead_load_val(qr_tail_lead_val),
      .lead_pair    (qr_tail_pair_q),
      .lead_first   (qr_tail_lead_first_q),
      .lead_resolve (qr_tail_resolve_q),
      .lead_step    (qr_tail_step_q),
      .lead_flip    (qr_tail_flip),
      .lead_s       (qr_tail_s),
      .lead_t       (qr_tail_t),
      .lead_corr    (qr_tail_corr)
  );

  slv_qr_conv #(
      .ROWS    (TAIL_ROWS),
      .ROW_BASE(TAIL_BASE)
  ) u_tail_conv (
      .clk       (clk),
      .rst_n     (rst_n),
      .conv_step (qr_tail_step_q),
      .conv_state(qr_tail_state),
      .conv_corr (qr_tail_corr),
      .conv_perm (qr_tail_perm_q),
      .conv_lead (qr_tail_conv)
  );

  // rows 0 to 4 are taken from the idle main array in the tail's first cycle
  slv_qr_out u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .out_hold      (qr_tail_first_q && qr_tail_step_q == TAIL_FIRST),
      .out_hold_state(qr_main_state[0+:TAIL_BASE*ROW_PAIRS_W]),
      .out_fire      (qr_tail_out_q),
      .out_tail_state(qr_tail_state),
      .out_flip      (qr_tail_flip_q),
      .out_perm      (qr_tail_perm_q),
      .qr_out_valid  (qr_out_valid),
      .qr_out_r      (qr_out_r),
      .qr_out_z      (qr_out_z),
      .qr_out_perm   (qr_out_perm)
  );

endmodule
