module slv_qr_col (
    clk,
    col_load,
    col_load_state,
    col_first_select,
    col_second_slots,
    col_resolve,
    col_update,
    col_leader,
    col_size,
    col_part0,
    col_part1,
    col_part2,
    col_first_dirs,
    col_second_dirs,
    col_flip_own,
    col_flip_part,
    col_zero,
    col_state,
    col_next
);

  `include "slv_qr.vh"
  `include "slv_qr_arith.vh"

  // The defaults are those that make pnr lays out, one column of the main array without the
  // next-state output. The arrays take all their columns and export the next state, because
  // the main array hands its last rows to the tail array in that form.
  parameter ROWS = SLV_QR_ROWS;
  parameter COLS = 1;
  parameter NEXT_OUT = 0;

  localparam PAIR_W = SLV_QR_PAIR_W;
  localparam SUM_W = SLV_QR_SUM_W;
  localparam CARRY_W = SLV_QR_CARRY_W;
  localparam TERM_CARRY_W = SLV_QR_TERM_CARRY_W;
  localparam PROD_W = SLV_QR_PROD_W;
  localparam GAIN_FRAC = SLV_QR_GAIN_FRAC;
  localparam CELLS = ROWS * COLS;
  localparam STATE_W = CELLS * PAIR_W;
  localparam FIRST_COUNT = SLV_QR_PAIRS + 1;

  // direction bits: own row, partners 0 to 2
  localparam DIR_OWN = 0;
  localparam DIR_PART0 = 1;
  localparam DIR_PART1 = 2;
  localparam DIR_PART2 = 3;

  // terms of a row: own value, own e and b terms, then partners 0 to 2
  localparam TERMS = 6;
  localparam OWN_TERMS = 3;

  input wire clk;
  input wire col_load;
  input wire [STATE_W-1:0] col_load_state;
  input wire [FIRST_COUNT-1:0] col_first_select;
  input wire [SLV_QR_SLOTS-1:0] col_second_slots;
  input wire col_resolve;
  input wire [ROWS-1:0] col_update;
  input wire [ROWS-1:0] col_leader;
  input wire [ROWS*SLV_QR_SC_SIZE_W-1:0] col_size;
  input wire [ROWS*ROWS-1:0] col_part0;
  input wire [ROWS*ROWS-1:0] col_part1;
  input wire [ROWS*ROWS-1:0] col_part2;
  input wire [4*ROWS-1:0] col_first_dirs;
  input wire [4*ROWS-1:0] col_second_dirs;
  input wire [ROWS-1:0] col_flip_own;
  input wire [ROWS-1:0] col_flip_part;
  input wire [CELLS-1:0] col_zero;
  output wire [STATE_W-1:0] col_state;
  output wire [STATE_W-1:0] col_next;

  // followers, row by row
  reg [PAIR_W-1:0] col_pair_q[0:CELLS-1];
  reg [SUM_W-1:0] col_first_a_sum[0:CELLS-1];
  reg [TERM_CARRY_W-1:0] col_first_a_carry[0:CELLS-1];
  reg [SUM_W-1:0] col_first_b_sum[0:CELLS-1];
  reg [TERM_CARRY_W-1:0] col_first_b_carry[0:CELLS-1];
  reg [SUM_W-1:0] col_first_e_sum[0:CELLS-1];
  reg [TERM_CARRY_W-1:0] col_first_e_carry[0:CELLS-1];
  reg [PAIR_W-1:0] col_mid[0:CELLS-1];
  reg [SLV_QR_LOW_W:0] col_mid_low[0:CELLS-1];
  reg [SUM_W-1:0] col_second_a_sum[0:CELLS-1];
  reg [TERM_CARRY_W-1:0] col_second_a_carry[0:CELLS-1];
  reg [SUM_W-1:0] col_second_b_sum[0:CELLS-1];
  reg [TERM_CARRY_W-1:0] col_second_b_carry[0:CELLS-1];
  reg [PAIR_W-1:0] col_pair_next[0:CELLS-1];

  genvar site;

  // terms a row takes part with, by its role and group size
  function [TERMS-1:0] col_enable;
    input leader;
    input [SLV_QR_SC_SIZE_W-1:0] size;
    begin
      col_enable = {size[1], size != 2'd0, 1'b1, leader && size != 2'd0, size == 2'd0 || size[1], 1'b1};
    end
  endfunction

  // signs of the terms of a row by its role and directions
  function [TERMS-1:0] col_negate;
    input leader;
    input [SLV_QR_SC_SIZE_W-1:0] size;
    input [3:0] dir;
    begin
      col_negate = {
        leader ? dir[DIR_PART2] : dir[DIR_OWN] ~^ dir[DIR_PART2],
        leader ? dir[DIR_PART1] : dir[DIR_OWN] ~^ dir[DIR_PART1],
        leader ? dir[DIR_PART0] : !dir[DIR_OWN],
        1'b1,
        size == 2'd0 || leader,
        1'b0
      };
    end
  endfunction

  // followers as loops, so that the simulator holds one copy of the follower

  // terms of the first micro-step that partners read
  always @* begin : b_first_terms
    integer follower;
    reg [PAIR_W-1:0] pair;
    reg [SLV_QR_LOW_W:0] low;
    for (follower = 0; follower < CELLS; follower = follower + 1) begin
      pair = col_pair_q[follower];
      low = slv_qr_low_sum(pair);
      col_first_a_sum[follower] = slv_qr_term_sum(pair, col_first_select, SLV_QR_FIRST_SHIFTS, SLV_QR_TERM_A);
      col_first_a_carry[follower] = slv_qr_term_carry(pair, low, col_first_select, SLV_QR_FIRST_SHIFTS, SLV_QR_TERM_A);
      col_first_b_sum[follower] = slv_qr_term_sum(pair, col_first_select, SLV_QR_FIRST_SHIFTS, SLV_QR_TERM_B);
      col_first_b_carry[follower] = slv_qr_term_carry(pair, low, col_first_select, SLV_QR_FIRST_SHIFTS, SLV_QR_TERM_B);
      col_first_e_sum[follower] = slv_qr_term_sum(pair, col_first_select, SLV_QR_FIRST_SHIFTS, SLV_QR_TERM_E);
      col_first_e_carry[follower] = slv_qr_term_carry(pair, low, col_first_select, SLV_QR_FIRST_SHIFTS, SLV_QR_TERM_E);
    end
  end

  // first micro-step, and the terms of the second that partners read
  always @* begin : b_first_step
    integer follower;
    // only the low bits index the arrays
    /* verilator lint_off UNUSEDSIGNAL */
    integer partner;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [SUM_W-1:0] part_sum;
    reg [TERM_CARRY_W-1:0] part_carry;
    integer row_index;
    integer col_index;
    integer source;
    reg leader;
    reg [SLV_QR_SC_SIZE_W-1:0] size;
    reg [3:0] dir;
    reg [TERMS-1:0] enable;
    reg [TERMS-1:0] negate;
    reg [TERMS-1:0] flip;
    reg [TERMS*SUM_W-1:0] sums;
    reg [TERMS*TERM_CARRY_W-1:0] carries;
    reg [2*TERMS*PROD_W-1:0] rows;
    reg [3:0] round;
    reg [2*PROD_W-1:0] tree;
    reg [SLV_QR_LOW_W:0] low;
    reg [PAIR_W-1:0] mid;
    integer operand;
    for (follower = 0; follower < CELLS; follower = follower + 1) begin
      row_index = follower / COLS;
      col_index = follower % COLS;
      leader = col_leader[row_index];
      size = col_size[row_index*SLV_QR_SC_SIZE_W+:SLV_QR_SC_SIZE_W];
      dir = col_first_dirs[4*row_index+:4];
      enable = col_enable(leader, size);
      negate = col_negate(leader, size, dir);
      flip = {2'b00, col_flip_part[row_index], {OWN_TERMS{col_flip_own[row_index]}}};

      // own value, own e and b terms, then the a term of partner 0 and the a term of the
      // leader's other partners or the b term of the others
      sums = {(TERMS * SUM_W) {1'b0}};
      carries = {(TERMS * TERM_CARRY_W) {1'b0}};
      sums[0+:3*SUM_W] = {col_first_b_sum[follower], col_first_e_sum[follower], col_pair_q[follower][0+:SUM_W]};
      carries[0+:3*TERM_CARRY_W] = {
        col_first_b_carry[follower], col_first_e_carry[follower], 3'b000, col_pair_q[follower][SUM_W+:CARRY_W]
      };
      for (source = 0; source < ROWS; source = source + 1) begin
        partner = source * COLS + col_index;
        part_sum = leader ? col_first_a_sum[partner] : col_first_b_sum[partner];
        part_carry = leader ? col_first_a_carry[partner] : col_first_b_carry[partner];
        sums[3*SUM_W+:3*SUM_W] = sums[3*SUM_W+:3*SUM_W] | {
          {SUM_W{col_part2[row_index*ROWS+source]}} & part_sum,
          {SUM_W{col_part1[row_index*ROWS+source]}} & part_sum,
          {SUM_W{col_part0[row_index*ROWS+source]}} & col_first_a_sum[partner]
        };
        carries[3*TERM_CARRY_W+:3*TERM_CARRY_W] = carries[3*TERM_CARRY_W+:3*TERM_CARRY_W] | {
          {TERM_CARRY_W{col_part2[row_index*ROWS+source]}} & part_carry,
          {TERM_CARRY_W{col_part1[row_index*ROWS+source]}} & part_carry,
          {TERM_CARRY_W{col_part0[row_index*ROWS+source]}} & col_first_a_carry[partner]
        };
      end

      round = 4'd0;
      for (operand = 0; operand < TERMS; operand = operand + 1) begin
        rows[2*operand*PROD_W+:PROD_W] =
            slv_qr_row_sum(sums[operand*SUM_W+:SUM_W], enable[operand], negate[operand] ^ flip[operand]);
        rows[(2*operand+1)*PROD_W+:PROD_W] = slv_qr_row_carry(carries[operand*TERM_CARRY_W+:TERM_CARRY_W],
                                                              enable[operand], negate[operand] ^ flip[operand]);
        round = round + {2'b00, slv_qr_row_round(carries[operand*TERM_CARRY_W+:TERM_CARRY_W], enable[operand],
                                                 negate[operand], flip[operand])};
      end

      // the rounding carries come from the low adds and join last
      tree = slv_qr_tree12(rows);
      tree = slv_qr_csa(tree[0+:PROD_W], tree[PROD_W+:PROD_W], {{(PROD_W - 4) {1'b0}}, round});
      mid = slv_qr_normalized(tree);
      low = slv_qr_low_sum(mid);
      col_mid[follower] = mid;
      col_mid_low[follower] = low;
      col_second_a_sum[follower] = slv_qr_term_sum(mid, col_second_slots, SLV_QR_SECOND_SHIFTS, SLV_QR_TERM_A);
      col_second_a_carry[follower] = slv_qr_term_carry(mid, low, col_second_slots, SLV_QR_SECOND_SHIFTS, SLV_QR_TERM_A);
      col_second_b_sum[follower] = slv_qr_term_sum(mid, col_second_slots, SLV_QR_SECOND_SHIFTS, SLV_QR_TERM_B);
      col_second_b_carry[follower] = slv_qr_term_carry(mid, low, col_second_slots, SLV_QR_SECOND_SHIFTS, SLV_QR_TERM_B);
    end
  end

  // second micro-step, the resolve and the next state
  always @* begin : b_second_step
    integer follower;
    // only the low bits index the arrays
    /* verilator lint_off UNUSEDSIGNAL */
    integer partner;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [SUM_W-1:0] part_sum;
    reg [TERM_CARRY_W-1:0] part_carry;
    integer row_index;
    integer col_index;
    integer source;
    integer operand;
    reg leader;
    reg [SLV_QR_SC_SIZE_W-1:0] size;
    reg [3:0] dir;
    reg [TERMS-1:0] enable;
    reg [TERMS-1:0] negate;
    reg [TERMS*SUM_W-1:0] sums;
    reg [TERMS*TERM_CARRY_W-1:0] carries;
    reg [2*TERMS*PROD_W-1:0] rows;
    reg [3:0] round;
    reg [2*PROD_W-1:0] tree;
    reg [2*PROD_W-1:0] gain;
    reg [GAIN_FRAC:0] floor;
    reg [PAIR_W-1:0] mid;
    reg [PAIR_W-1:0] second;
    reg [PAIR_W-1:0] resolved;
    for (follower = 0; follower < CELLS; follower = follower + 1) begin
      row_index = follower / COLS;
      col_index = follower % COLS;
      leader = col_leader[row_index];
      size = col_size[row_index*SLV_QR_SC_SIZE_W+:SLV_QR_SC_SIZE_W];
      enable = col_enable(leader, size);
      dir = col_second_dirs[4*row_index+:4];
      negate = col_negate(leader, size, dir);

      sums = {(TERMS * SUM_W) {1'b0}};
      carries = {(TERMS * TERM_CARRY_W) {1'b0}};
      mid = col_mid[follower];
      sums[0+:3*SUM_W] = {
        col_second_b_sum[follower],
        slv_qr_term_sum(mid, col_second_slots, SLV_QR_SECOND_SHIFTS, SLV_QR_TERM_E),
        mid[0+:SUM_W]
      };
      carries[0+:3*TERM_CARRY_W] = {
        col_second_b_carry[follower],
        slv_qr_term_carry(mid, col_mid_low[follower], col_second_slots, SLV_QR_SECOND_SHIFTS, SLV_QR_TERM_E),
        3'b000,
        mid[SUM_W+:CARRY_W]
      };
      for (source = 0; source < ROWS; source = source + 1) begin
        partner = source * COLS + col_index;
        part_sum = leader ? col_second_a_sum[partner] : col_second_b_sum[partner];
        part_carry = leader ? col_second_a_carry[partner] : col_second_b_carry[partner];
        sums[3*SUM_W+:3*SUM_W] = sums[3*SUM_W+:3*SUM_W] | {
          {SUM_W{col_part2[row_index*ROWS+source]}} & part_sum,
          {SUM_W{col_part1[row_index*ROWS+source]}} & part_sum,
          {SUM_W{col_part0[row_index*ROWS+source]}} & col_second_a_sum[partner]
        };
        carries[3*TERM_CARRY_W+:3*TERM_CARRY_W] = carries[3*TERM_CARRY_W+:3*TERM_CARRY_W] | {
          {TERM_CARRY_W{col_part2[row_index*ROWS+source]}} & part_carry,
          {TERM_CARRY_W{col_part1[row_index*ROWS+source]}} & part_carry,
          {TERM_CARRY_W{col_part0[row_index*ROWS+source]}} & col_second_a_carry[partner]
        };
      end

      round = 4'd0;
      for (operand = 0; operand < TERMS; operand = operand + 1) begin
        rows[2*operand*PROD_W+:PROD_W] = slv_qr_row_sum(sums[operand*SUM_W+:SUM_W], enable[operand], negate[operand]);
        rows[(2*operand+1)*PROD_W+:PROD_W] =
            slv_qr_row_carry(carries[operand*TERM_CARRY_W+:TERM_CARRY_W], enable[operand], negate[operand]);
        round = round + {2'b00, slv_qr_row_round(carries[operand*TERM_CARRY_W+:TERM_CARRY_W], enable[operand],
                                                 negate[operand], 1'b0)};
      end

      // The second directions arrive late in the cycle, so they only set the sign of the partner
      // rows, which join the own rows in the last levels.
      tree = slv_qr_tree6(rows[0+:2*OWN_TERMS*PROD_W]);
      tree = slv_qr_tree8({rows[2*OWN_TERMS*PROD_W+:2*(TERMS-OWN_TERMS)*PROD_W], tree});
      tree = slv_qr_csa(tree[0+:PROD_W], tree[PROD_W+:PROD_W], {{(PROD_W - 4) {1'b0}}, round});
      second = slv_qr_normalized(tree);

      // compensation of the resolve cycle, floor taken as the carry out of the low fraction
      gain = slv_qr_gain_product(size, {{(PROD_W - SUM_W) {mid[SUM_W-1]}}, mid[0+:SUM_W]},
                                 {{(PROD_W - CARRY_W) {1'b0}}, mid[SUM_W+:CARRY_W]});
      floor = {1'b0, gain[0+:GAIN_FRAC]} + {1'b0, gain[PROD_W+:GAIN_FRAC]};
      tree = slv_qr_csa(
        {
          {GAIN_FRAC{1'b0}}, gain[GAIN_FRAC+:SUM_W]
        },
        {
          {GAIN_FRAC{1'b0}}, gain[PROD_W+GAIN_FRAC+:SUM_W]
        },
        {
          {(PROD_W - 1) {1'b0}}, floor[GAIN_FRAC]
        }
      );
      resolved = col_zero[follower] ? {PAIR_W{1'b0}} : slv_qr_normalized(tree);

      col_pair_next[follower] = col_load ? col_load_state[follower*PAIR_W+:PAIR_W] :
          !col_update[row_index] ? col_pair_q[follower] : col_resolve ? resolved : second;
    end
  end

  always @(posedge clk) begin : b_state
    integer follower;
    for (follower = 0; follower < CELLS; follower = follower + 1) begin
      col_pair_q[follower] <= col_pair_next[follower];
    end
  end

  generate
    for (site = 0; site < CELLS; site = site + 1) begin : g_follower
      assign col_state[site*PAIR_W+:PAIR_W] = col_pair_q[site];

      if (NEXT_OUT != 0) begin : g_next
        assign col_next[site*PAIR_W+:PAIR_W] = col_pair_next[site];
      end else begin : g_no_next
        assign col_next[site*PAIR_W+:PAIR_W] = {PAIR_W{1'b0}};
      end
    end
  endgenerate

endmodule
