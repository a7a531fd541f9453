module slv_stats_div (
    clk,
    rst_n,
    div_start,
    div_num,
    div_den,
    div_mant,
    div_exp
);

  `include "slv_params.vh"
  `include "slv_stats.vh"

  localparam EXP_W = 8;

  input wire clk;
  input wire rst_n;
  input wire div_start;
  input wire [SLV_ST_DIV_W-1:0] div_num;
  input wire [SLV_ST_DIV_W-1:0] div_den;
  output wire [SLV_NREC_MANT_W-1:0] div_mant;
  output wire [EXP_W-1:0] div_exp;

  localparam POS_W = 6;
  localparam PHASE_W = 5;
  localparam QUOT_W = SLV_NREC_MANT_W + 1;
  localparam REM_W = SLV_ST_DIV_W + 1;
  localparam TRIAL_W = REM_W + 1;
  localparam [PHASE_W-1:0] PHASE_LEAD = 1;
  localparam [PHASE_W-1:0] PHASE_SHIFT = 2;
  localparam [PHASE_W-1:0] PHASE_TRIAL = 3;
  localparam [PHASE_W-1:0] PHASE_LAST = SLV_ST_DIV_LAT - 1;
  localparam [POS_W-1:0] POS_TOP = SLV_ST_DIV_W - 1;

  function [POS_W-1:0] lead_one;
    input [SLV_ST_DIV_W-1:0] value;
    integer k;
    begin
      lead_one = {POS_W{1'b0}};
      for (k = 0; k < SLV_ST_DIV_W; k = k + 1) begin
        if (value[k]) begin
          lead_one = k[POS_W-1:0];
        end
      end
    end
  endfunction

  reg  [     PHASE_W-1:0] div_phase_q;
  reg  [SLV_ST_DIV_W-1:0] div_num_q;
  reg  [SLV_ST_DIV_W-1:0] div_den_q;
  reg  [       POS_W-1:0] div_num_pos_q;
  reg  [       POS_W-1:0] div_den_pos_q;
  reg  [       REM_W-1:0] div_rem_q;
  reg  [     TRIAL_W-1:0] div_trial_q;
  reg  [      QUOT_W-1:0] div_quot_q;
  reg  [       EXP_W-1:0] div_base_q;
  wire                    div_step;
  wire                    div_fits;
  wire [       REM_W-1:0] div_rem_next;
  wire [     TRIAL_W-1:0] div_den_wide;
  wire [     TRIAL_W-1:0] div_trial_keep;
  wire [     TRIAL_W-1:0] div_trial_take;

  // schedule: capture, leading ones, alignment, first trial, then one quotient bit per cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_phase_q <= {PHASE_W{1'b0}};
    end else if (div_start) begin
      div_phase_q <= PHASE_LEAD;
    end else if (div_phase_q == PHASE_LAST) begin
      div_phase_q <= {PHASE_W{1'b0}};
    end else if (div_phase_q != {PHASE_W{1'b0}}) begin
      div_phase_q <= div_phase_q + 1'b1;
    end
  end

  // The next trial difference is formed for both outcomes of this step, so the quotient bit
  // selects registered values and no borrow drives a select. The divisor sits one bit above
  // the dividend, which makes the first trial a step that keeps the remainder.
  assign div_step = div_phase_q > PHASE_TRIAL;
  assign div_fits = div_step & ~div_trial_q[TRIAL_W-1];
  assign div_den_wide = {1'b0, div_den_q, 1'b0};
  assign div_trial_keep = {div_rem_q, 1'b0} - div_den_wide;
  assign div_trial_take = {div_trial_q[REM_W-1:0], 1'b0} - div_den_wide;
  assign div_rem_next = div_fits ? {div_trial_q[REM_W-2:0], 1'b0} : {div_rem_q[REM_W-2:0], 1'b0};

  always @(posedge clk) begin
    if (div_start) begin
      div_num_q <= div_num;
      div_den_q <= div_den;
    end
    if (div_phase_q == PHASE_LEAD) begin
      div_num_pos_q <= lead_one(div_num_q);
      div_den_pos_q <= lead_one(div_den_q);
    end
    if (div_phase_q == PHASE_SHIFT) begin
      div_rem_q  <= {1'b0, div_num_q << (POS_TOP - div_num_pos_q)};
      div_den_q  <= div_den_q << (POS_TOP - div_den_pos_q);
      div_base_q <= {2'b00, div_num_pos_q} - {2'b00, div_den_pos_q};
      div_quot_q <= {QUOT_W{1'b0}};
    end
    if (div_phase_q == PHASE_TRIAL || div_step) begin
      div_rem_q   <= div_rem_next;
      div_trial_q <= div_fits ? div_trial_take : div_trial_keep;
    end
    if (div_step) begin
      div_quot_q <= {div_quot_q[QUOT_W-2:0], div_fits};
    end
  end

  // a quotient below 2 in the aligned operands loses one exponent step
  assign div_mant = div_quot_q[QUOT_W-1] ? div_quot_q[QUOT_W-1:1] : div_quot_q[QUOT_W-2:0];
  assign div_exp  = div_quot_q[QUOT_W-1] ? div_base_q : div_base_q - 1'b1;

endmodule
