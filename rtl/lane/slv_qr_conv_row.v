module slv_qr_conv_row (
    row_state,
    row_perm,
    row_place,
    row_part0,
    row_part1,
    row_part2,
    row_corr,
    row_leader,
    row_size,
    row_active,
    row_value
);

  `include "slv_params.vh"
  `include "slv_qr.vh"

  // Rows are counted from the unit's own row, which is row 0 of every row-wide input.
  parameter ROWS = SLV_QR_ROWS;

  localparam HCOLS = SLV_QR_HCOLS;
  localparam SUM_W = SLV_QR_SUM_W;
  localparam CARRY_W = SLV_QR_CARRY_W;
  localparam WORK_W = SLV_QR_WORK_W;
  localparam PAIR_W = SLV_QR_PAIR_W;
  localparam TERM_CARRY_W = SLV_QR_TERM_CARRY_W;
  localparam PROD_W = SLV_QR_PROD_W;
  localparam GAIN_FRAC = SLV_QR_GAIN_FRAC;
  localparam POS_W = SLV_QR_ROW_W;
  localparam TERMS = 6;

  input wire [ROWS*HCOLS*PAIR_W-1:0] row_state;
  input wire [SLV_PERM_W-1:0] row_perm;
  input wire [HCOLS-1:0] row_place;
  input wire [ROWS-1:0] row_part0;
  input wire [ROWS-1:0] row_part1;
  input wire [ROWS-1:0] row_part2;
  input wire [ROWS-1:0] row_corr;
  input wire row_leader;
  input wire [SLV_QR_SC_SIZE_W-1:0] row_size;
  input wire row_active;
  output wire [WORK_W-1:0] row_value;

  reg [POS_W-1:0] row_column;
  wire [HCOLS-1:0] row_column_hot;
  reg [ROWS*PAIR_W-1:0] row_column_pairs;
  reg [PAIR_W-1:0] row_pair_p0;
  reg [PAIR_W-1:0] row_pair_p1;
  reg [PAIR_W-1:0] row_pair_p2;
  wire [PAIR_W-1:0] row_pair_own;
  wire row_two;
  wire row_four;
  // terms the correction micro-step does not use
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] row_own_a_sum;
  wire [TERM_CARRY_W-1:0] row_own_a_carry;
  wire [SUM_W-1:0] row_p0_b_sum;
  wire [TERM_CARRY_W-1:0] row_p0_b_carry;
  wire [SUM_W-1:0] row_p0_e_sum;
  wire [TERM_CARRY_W-1:0] row_p0_e_carry;
  wire [SUM_W-1:0] row_p1_e_sum;
  wire [TERM_CARRY_W-1:0] row_p1_e_carry;
  wire [SUM_W-1:0] row_p2_e_sum;
  wire [TERM_CARRY_W-1:0] row_p2_e_carry;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SUM_W-1:0] row_own_b_sum;
  wire [TERM_CARRY_W-1:0] row_own_b_carry;
  wire [SUM_W-1:0] row_own_e_sum;
  wire [TERM_CARRY_W-1:0] row_own_e_carry;
  wire [SUM_W-1:0] row_p0_a_sum;
  wire [TERM_CARRY_W-1:0] row_p0_a_carry;
  wire [SUM_W-1:0] row_p1_a_sum;
  wire [TERM_CARRY_W-1:0] row_p1_a_carry;
  wire [SUM_W-1:0] row_p1_b_sum;
  wire [TERM_CARRY_W-1:0] row_p1_b_carry;
  wire [SUM_W-1:0] row_p2_a_sum;
  wire [TERM_CARRY_W-1:0] row_p2_a_carry;
  wire [SUM_W-1:0] row_p2_b_sum;
  wire [TERM_CARRY_W-1:0] row_p2_b_carry;
  wire [TERMS-1:0] row_enable;
  wire [TERMS-1:0] row_negate;
  wire [TERMS*SUM_W-1:0] row_sums;
  wire [TERMS*TERM_CARRY_W-1:0] row_carries;
  wire [2*TERMS*PROD_W-1:0] row_rows;
  wire [2*TERMS-1:0] row_rounds;
  wire [3:0] row_round;
  wire [PROD_W-1:0] row_tree_sum;
  wire [PROD_W-1:0] row_tree_carry;
  wire [PROD_W-1:0] row_w_sum;
  wire [PROD_W-1:0] row_w_carry;
  wire [PROD_W-1:0] row_gain_sum;
  wire [PROD_W-1:0] row_gain_carry;
  wire [PROD_W-1:0] row_add_a;
  wire [PROD_W-1:0] row_add_b;
  // the fraction and the top bits of the exact product are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] row_total;
  wire [PROD_W:0] row_total_into;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar other;
  genvar place;
  genvar operand;

  // column of the next leader, then its entry in every row
  always @* begin : b_column
    integer index;
    row_column = {POS_W{1'b0}};
    for (index = 0; index < HCOLS; index = index + 1) begin
      row_column = row_column | ({POS_W{row_place[index]}} & row_perm[index*POS_W+:POS_W]);
    end
  end

  generate
    for (place = 0; place < HCOLS; place = place + 1) begin : g_hot
      assign row_column_hot[place] = row_column == place;
    end

    for (other = 0; other < ROWS; other = other + 1) begin : g_source
      always @* begin : b_pick
        integer choice;
        row_column_pairs[other*PAIR_W+:PAIR_W] = {PAIR_W{1'b0}};
        for (choice = 0; choice < HCOLS; choice = choice + 1) begin
          row_column_pairs[other*PAIR_W+:PAIR_W] = row_column_pairs[other*PAIR_W+:PAIR_W] |
              ({PAIR_W{row_column_hot[choice]}} & row_state[(other*HCOLS+choice)*PAIR_W+:PAIR_W]);
        end
      end
    end
  endgenerate

  always @* begin : b_partners
    integer index;
    row_pair_p0 = {PAIR_W{1'b0}};
    row_pair_p1 = {PAIR_W{1'b0}};
    row_pair_p2 = {PAIR_W{1'b0}};
    for (index = 0; index < ROWS; index = index + 1) begin
      row_pair_p0 = row_pair_p0 | ({PAIR_W{row_part0[index]}} & row_column_pairs[index*PAIR_W+:PAIR_W]);
      row_pair_p1 = row_pair_p1 | ({PAIR_W{row_part1[index]}} & row_column_pairs[index*PAIR_W+:PAIR_W]);
      row_pair_p2 = row_pair_p2 | ({PAIR_W{row_part2[index]}} & row_column_pairs[index*PAIR_W+:PAIR_W]);
    end
  end

  assign row_pair_own = row_column_pairs[0+:PAIR_W];

  // correction micro-step
  slv_qr_terms u_own (
      .terms_pair   (row_pair_own),
      .terms_select (1'b1),
      .terms_a_sum  (row_own_a_sum),
      .terms_a_carry(row_own_a_carry),
      .terms_b_sum  (row_own_b_sum),
      .terms_b_carry(row_own_b_carry),
      .terms_e_sum  (row_own_e_sum),
      .terms_e_carry(row_own_e_carry)
  );

  slv_qr_terms u_part0 (
      .terms_pair   (row_pair_p0),
      .terms_select (1'b1),
      .terms_a_sum  (row_p0_a_sum),
      .terms_a_carry(row_p0_a_carry),
      .terms_b_sum  (row_p0_b_sum),
      .terms_b_carry(row_p0_b_carry),
      .terms_e_sum  (row_p0_e_sum),
      .terms_e_carry(row_p0_e_carry)
  );

  slv_qr_terms u_part1 (
      .terms_pair   (row_pair_p1),
      .terms_select (1'b1),
      .terms_a_sum  (row_p1_a_sum),
      .terms_a_carry(row_p1_a_carry),
      .terms_b_sum  (row_p1_b_sum),
      .terms_b_carry(row_p1_b_carry),
      .terms_e_sum  (row_p1_e_sum),
      .terms_e_carry(row_p1_e_carry)
  );

  slv_qr_terms u_part2 (
      .terms_pair   (row_pair_p2),
      .terms_select (1'b1),
      .terms_a_sum  (row_p2_a_sum),
      .terms_a_carry(row_p2_a_carry),
      .terms_b_sum  (row_p2_b_sum),
      .terms_b_carry(row_p2_b_carry),
      .terms_e_sum  (row_p2_e_sum),
      .terms_e_carry(row_p2_e_carry)
  );

  assign row_two = row_size == 2'd0;
  assign row_four = row_size[1];
  assign row_enable = {row_four, !row_two, 1'b1, row_leader && !row_two, row_two || row_four, 1'b1};
  assign row_negate = {
    row_leader ? |(row_part2 & row_corr) : row_corr[0] ~^ |(row_part2 & row_corr),
    row_leader ? |(row_part1 & row_corr) : row_corr[0] ~^ |(row_part1 & row_corr),
    row_leader ? |(row_part0 & row_corr) : !row_corr[0],
    1'b1,
    row_two || row_leader,
    1'b0
  };
  assign row_sums = {
    row_leader ? row_p2_a_sum : row_p2_b_sum,
    row_leader ? row_p1_a_sum : row_p1_b_sum,
    row_p0_a_sum,
    row_own_b_sum,
    row_own_e_sum,
    row_pair_own[0+:SUM_W]
  };
  assign row_carries = {
    row_leader ? row_p2_a_carry : row_p2_b_carry,
    row_leader ? row_p1_a_carry : row_p1_b_carry,
    row_p0_a_carry,
    row_own_b_carry,
    row_own_e_carry,
    3'b000,
    row_pair_own[SUM_W+:CARRY_W]
  };

  generate
    for (operand = 0; operand < TERMS; operand = operand + 1) begin : g_term
      slv_qr_sign #(
          .WIDTH(PROD_W)
      ) u_sign (
          .sign_term_sum  (row_sums[operand*SUM_W+:SUM_W]),
          .sign_term_carry(row_carries[operand*TERM_CARRY_W+:TERM_CARRY_W]),
          .sign_enable    (row_enable[operand]),
          .sign_negate    (row_negate[operand]),
          .sign_flip      (1'b0),
          .sign_x         (row_rows[2*operand*PROD_W+:PROD_W]),
          .sign_y         (row_rows[(2*operand+1)*PROD_W+:PROD_W]),
          .sign_round     (row_rounds[2*operand+:2])
      );
    end
  endgenerate

  assign row_round = {2'b00, row_rounds[0+:2]} + {2'b00, row_rounds[2+:2]} + {2'b00, row_rounds[4+:2]} +
      {2'b00, row_rounds[6+:2]} + {2'b00, row_rounds[8+:2]} + {2'b00, row_rounds[10+:2]};

  slv_qr_tree #(
      .WIDTH(PROD_W),
      .ROWS (2 * TERMS)
  ) u_tree (
      .tree_in   (row_rows),
      .tree_sum  (row_tree_sum),
      .tree_carry(row_tree_carry)
  );

  // the rounding carries join last
  slv_qr_tree #(
      .WIDTH(PROD_W),
      .ROWS (3)
  ) u_round (
      .tree_in   ({{(PROD_W - 4) {1'b0}}, row_round, row_tree_carry, row_tree_sum}),
      .tree_sum  (row_w_sum),
      .tree_carry(row_w_carry)
  );

  // compensation, and the one add
  slv_qr_gain u_gain (
      .gain_size (row_size),
      .gain_x    (row_w_sum),
      .gain_y    (row_w_carry),
      .gain_sum  (row_gain_sum),
      .gain_carry(row_gain_carry)
  );

  assign row_add_a = row_active ? row_gain_sum :
      {{(PROD_W - SUM_W - GAIN_FRAC) {row_pair_own[SUM_W-1]}}, row_pair_own[0+:SUM_W], {GAIN_FRAC{1'b0}}};
  assign row_add_b = row_active ? row_gain_carry :
      {{(PROD_W - CARRY_W - GAIN_FRAC) {1'b0}}, row_pair_own[SUM_W+:CARRY_W], {GAIN_FRAC{1'b0}}};

  slv_qr_carry #(
      .WIDTH(PROD_W)
  ) u_carry (
      .carry_a   (row_add_a),
      .carry_b   (row_add_b),
      .carry_into(row_total_into)
  );

  assign row_total = row_add_a ^ row_add_b ^ row_total_into[PROD_W-1:0];
  assign row_value = row_total[GAIN_FRAC+:WORK_W];

endmodule
