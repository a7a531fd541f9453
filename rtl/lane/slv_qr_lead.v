module slv_qr_lead (
    clk,
    rst_n,
    lead_load,
    lead_load_val,
    lead_pair,
    lead_first,
    lead_resolve,
    lead_step,
    lead_flip,
    lead_s,
    lead_t,
    lead_corr
);

  `include "slv_qr.vh"
  `include "slv_qr_sched.vh"

  parameter ROWS = SLV_QR_ROWS;
  parameter ROW_BASE = 0;

  localparam W = SLV_QR_WORK_W;
  localparam SUM_W = SLV_QR_SUM_W;
  localparam STEP_CODES = 1 << SLV_QR_STEP_W;
  // the tail array runs the last two steps and the main array the others
  localparam STEP_FIRST = (ROW_BASE >= SLV_QR_TAIL_BASE) ? SLV_QR_MAIN_STEPS + 1 : 1;
  localparam STEP_LAST = (ROW_BASE >= SLV_QR_TAIL_BASE) ? SLV_QR_STEPS : SLV_QR_MAIN_STEPS;
  // widest rounded low part of a shifted pair, with room for its carry
  localparam LOW_W = 4 * SLV_QR_PAIRS + 2;

  // member forms of a micro-step
  localparam FORM_A = 0;
  localparam FORM_B = 1;
  localparam FORM_E = 2;
  localparam FORMS = 3;

  input wire clk;
  input wire rst_n;
  input wire lead_load;
  input wire [ROWS*W-1:0] lead_load_val;
  input wire lead_pair;
  input wire lead_first;
  input wire lead_resolve;
  input wire [SLV_QR_STEP_W-1:0] lead_step;
  output wire [ROWS-1:0] lead_flip;
  output wire [ROWS-1:0] lead_s;
  output wire [ROWS-1:0] lead_t;
  output wire [ROWS-1:0] lead_corr;

  // global row of the leader of a step's group, groups ranked by leader row
  // the table takes the low bits of the step and row numbers
  /* verilator lint_off UNUSEDSIGNAL */
  function integer lead_leader;
    input integer step;
    input integer engine;
    integer row;
    integer count;
    reg [SLV_QR_SCHED_W-1:0] entry;
    begin
      lead_leader = -1;
      count = 0;
      for (row = ROW_BASE; row < ROW_BASE + ROWS; row = row + 1) begin
        entry = slv_qr_sched(step[SLV_QR_STEP_W-1:0], row[SLV_QR_ROW_W-1:0]);
        if (entry[SLV_QR_SC_MEMBER] && entry[SLV_QR_SC_LEADER]) begin
          if (count == engine) lead_leader = row;
          count = count + 1;
        end
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // rows of a group, 0 when the step has no such group
  /* verilator lint_off UNUSEDSIGNAL */
  function integer lead_size;
    input integer step;
    input integer engine;
    integer leader;
    reg [SLV_QR_SCHED_W-1:0] entry;
    begin
      leader = lead_leader(step, engine);
      lead_size = 0;
      if (leader >= 0) begin
        entry = slv_qr_sched(step[SLV_QR_STEP_W-1:0], leader[SLV_QR_ROW_W-1:0]);
        lead_size = {{(32 - SLV_QR_SC_SIZE_W) {1'b0}}, entry[SLV_QR_SC_SIZE_LSB+:SLV_QR_SC_SIZE_W]} + 2;
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // local row at a member position of a group (leader at 0), -1 when none
  /* verilator lint_off UNUSEDSIGNAL */
  function integer lead_row;
    input integer step;
    input integer engine;
    input integer member;
    integer leader;
    reg [SLV_QR_SCHED_W-1:0] entry;
    begin
      leader   = lead_leader(step, engine);
      lead_row = -1;
      if (leader >= 0 && member < lead_size(step, engine)) begin
        entry = slv_qr_sched(step[SLV_QR_STEP_W-1:0], leader[SLV_QR_ROW_W-1:0]);
        if (member == 0) begin
          lead_row = leader - ROW_BASE;
        end else begin
          lead_row = {{(32 - SLV_QR_ROW_W) {1'b0}}, entry[SLV_QR_SC_PART0_LSB+SLV_QR_ROW_W*(member-1)+:SLV_QR_ROW_W]} -
              ROW_BASE;
        end
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function integer lead_engines;
    input integer first;
    integer step;
    integer engine;
    begin
      lead_engines = 0;
      for (step = first; step <= STEP_LAST; step = step + 1) begin
        for (engine = 0; engine < ROWS / 2; engine = engine + 1) begin
          if (lead_leader(step, engine) >= 0 && engine >= lead_engines) lead_engines = engine + 1;
        end
      end
    end
  endfunction

  function integer lead_width;
    input integer engine;
    integer step;
    begin
      lead_width = 2;
      for (step = STEP_FIRST; step <= STEP_LAST; step = step + 1) begin
        if (lead_size(step, engine) > lead_width) lead_width = lead_size(step, engine);
      end
    end
  endfunction

  // steps at which a group has a given size
  function [STEP_CODES-1:0] lead_size_steps;
    input integer engine;
    input integer size;
    integer step;
    begin
      lead_size_steps = {STEP_CODES{1'b0}};
      for (step = STEP_FIRST; step <= STEP_LAST; step = step + 1) begin
        if (lead_size(step, engine) == size) lead_size_steps[step] = 1'b1;
      end
    end
  endfunction

  // steps at which a local row sits at a member position
  function [STEP_CODES-1:0] lead_row_steps;
    input integer engine;
    input integer member;
    input integer row;
    integer step;
    begin
      lead_row_steps = {STEP_CODES{1'b0}};
      for (step = STEP_FIRST; step <= STEP_LAST; step = step + 1) begin
        if (lead_row(step, engine, member) == row) lead_row_steps[step] = 1'b1;
      end
    end
  endfunction

  // shifts of the two micro-steps of a pair cycle
  function integer lead_shift;
    input integer pair;
    input integer second;
    input integer form;
    integer step_shift;
    begin
      step_shift = 2 * pair - 1 + second;
      case (form)
        FORM_A:  lead_shift = step_shift - 1;
        FORM_B:  lead_shift = 2 * step_shift - 1;
        default: lead_shift = 2 * step_shift;
      endcase
    end
  endfunction

  // signed micro-step term of an exact value: row and rounding bit, negated value on a flip
  function [W:0] lead_exact_term;
    input [W-1:0] shifted;
    input round_bit;
    input flip_round_bit;
    input flip;
    input negate;
    input enable;
    begin
      lead_exact_term[W-1:0] = (shifted ^ {W{negate ^ flip}}) & {W{enable}};
      lead_exact_term[W] = enable & (flip ? flip_round_bit ^ negate : round_bit ^ negate);
    end
  endfunction

  // signed rounded shift of a pair: sum, carry and the small remainder 0 to 2
  function [2*W+2:0] lead_pair_term;
    input [W-1:0] sum;
    input [W-1:0] carry;
    input [1:0] round_carry;
    input negate;
    input enable;
    begin
      lead_pair_term[W-1:0] = (sum ^ {W{negate}}) & {W{enable}};
      lead_pair_term[2*W-1:W] = (carry ^ {W{negate}}) & {W{enable}};
      lead_pair_term[2*W+2:2*W] = enable ? (negate ? 3'd2 - {1'b0, round_carry} : {1'b0, round_carry}) : 3'd0;
    end
  endfunction

  localparam ENGINES = lead_engines(STEP_FIRST);

  reg [ROWS*W-1:0] lead_row_q;
  reg lead_loaded_q;
  reg [SLV_QR_PAIRS:1] lead_pair_hit_q;
  wire [SLV_QR_STEP_W-1:0] lead_table_step;
  wire [STEP_CODES-1:0] lead_table_hit;
  wire [ENGINES*ROWS-1:0] lead_flip_part;
  wire [ENGINES*ROWS-1:0] lead_s_part;
  wire [ENGINES*ROWS-1:0] lead_t_part;
  wire [ENGINES*ROWS-1:0] lead_corr_part;

  genvar engine;
  genvar member;
  genvar other;
  genvar row;
  genvar form;
  genvar pair;
  genvar outcome;

  // values for the coming step, one per row
  always @(posedge clk) begin
    if (lead_load) lead_row_q <= lead_load_val;
  end

  // group tables of the coming step, registered with its values to keep the decode off the pair cycle
  assign lead_table_step = lead_resolve ? lead_step + 1'b1 : lead_step;
  assign lead_table_hit  = {{(STEP_CODES - 1) {1'b0}}, 1'b1} << lead_table_step;

  // first pair cycle and pair index, counted here from the load
  // The pair cycles of a step follow its load or resolve back to back. The control's own
  // flags arrive too late for the pair cycle, so lead_first only gates the flip output.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_loaded_q   <= 1'b0;
      lead_pair_hit_q <= {SLV_QR_PAIRS{1'b0}};
    end else begin
      lead_loaded_q <= lead_load;
      if (lead_load) lead_pair_hit_q <= {{(SLV_QR_PAIRS - 1) {1'b0}}, 1'b1};
      else if (lead_pair) lead_pair_hit_q <= {lead_pair_hit_q[SLV_QR_PAIRS-1:1], 1'b0};
    end
  end

  // one group per engine and step
  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_engine
      localparam SIZE = lead_width(engine);
      localparam VARS = SIZE - 1;
      localparam OUTCOMES = 1 << VARS;
      localparam [STEP_CODES-1:0] SIZE2_STEPS = lead_size_steps(engine, 2);
      localparam [STEP_CODES-1:0] SIZE3_STEPS = lead_size_steps(engine, 3);
      localparam [STEP_CODES-1:0] SIZE4_STEPS = lead_size_steps(engine, 4);

      reg [SIZE*W-1:0] lead_val_q;
      wire [SIZE*W-1:0] lead_cur;
      wire [SIZE-1:0] lead_neg;
      wire [SIZE-1:0] lead_tneg;
      wire [SIZE-1:1] lead_val_neg;
      wire [SIZE-1:0] lead_present;
      wire [SIZE*W-1:0] lead_next;
      reg lead_size2_q;
      reg lead_size3_q;
      reg lead_size4_q;
      wire lead_own_flip;
      // first micro-step forms: shifted value, rounding bit, rounding bit of the negated value
      wire [SIZE*FORMS*W-1:0] lead_form_shift;
      wire [SIZE*FORMS-1:0] lead_form_round;
      wire [SIZE*FORMS-1:0] lead_form_flip_round;
      // first micro-step results as exact pairs
      wire [SIZE*SUM_W-1:0] lead_mid_sum;
      wire [SIZE*W-1:0] lead_mid_carry;
      // second micro-step forms: shifted sum, shifted carry, rounding carry
      wire [SIZE*FORMS*W-1:0] lead_form2_sum;
      wire [SIZE*FORMS*W-1:0] lead_form2_carry;
      wire [SIZE*FORMS*2-1:0] lead_form2_k;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lead_size2_q <= 1'b0;
          lead_size3_q <= 1'b0;
          lead_size4_q <= 1'b0;
        end else if (lead_load) begin
          lead_size2_q <= |(SIZE2_STEPS & lead_table_hit);
          lead_size3_q <= |(SIZE3_STEPS & lead_table_hit);
          lead_size4_q <= |(SIZE4_STEPS & lead_table_hit);
        end
      end
      assign lead_own_flip = lead_loaded_q & lead_neg[0];

      for (member = 0; member < SIZE; member = member + 1) begin : g_member
        if (member < 2) begin : g_always
          assign lead_present[member] = 1'b1;
        end else if (member == 2) begin : g_third
          assign lead_present[member] = lead_size3_q | lead_size4_q;
        end else begin : g_fourth
          assign lead_present[member] = lead_size4_q;
        end
      end

      for (member = 1; member < SIZE; member = member + 1) begin : g_val_neg
        assign lead_val_neg[member] = lead_val_q[member*W+W-1];
      end

      // current values: loaded rows in the first pair cycle, own registers after it
      for (member = 0; member < SIZE; member = member + 1) begin : g_cur
        wire [ROWS-1:0] route_next;
        reg [ROWS-1:0] route_hit_q;
        reg [W-1:0] route;
        integer index;

        for (row = 0; row < ROWS; row = row + 1) begin : g_row
          localparam [STEP_CODES-1:0] ROUTE_STEPS = lead_row_steps(engine, member, row);

          assign route_next[row] = |(ROUTE_STEPS & lead_table_hit);
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) route_hit_q <= {ROWS{1'b0}};
          else if (lead_load) route_hit_q <= route_next;
        end

        always @* begin
          route = {W{1'b0}};
          for (index = 0; index < ROWS; index = index + 1) begin
            route = route | (lead_row_q[index*W+:W] & {W{route_hit_q[index]}});
          end
        end

        assign lead_cur[member*W+:W] = lead_loaded_q ? route : lead_val_q[member*W+:W];
        assign lead_neg[member] = lead_cur[member*W+W-1];
      end

      // shifted forms of the current values, the shift chosen by the pair cycle
      for (member = 0; member < SIZE; member = member + 1) begin : g_form1
        for (form = 0; form < FORMS; form = form + 1) begin : g_form
          wire [SLV_QR_PAIRS*W-1:0] shift_option;
          wire [SLV_QR_PAIRS-1:0] round_option;
          wire [SLV_QR_PAIRS-1:0] flip_round_option;
          reg [W-1:0] shifted;
          integer index;

          for (pair = 1; pair <= SLV_QR_PAIRS; pair = pair + 1) begin : g_pair
            localparam SHIFT = lead_shift(pair, 0, form);
            wire signed [W-1:0] value;
            wire signed [W-1:0] shifted_value;
            wire [W:0] extended;
            wire [W:0] low_twice;

            assign value = lead_cur[member*W+:W];
            assign extended = {value, 1'b0};
            // twice the low part against 2^shift tells whether the negated value rounds up
            assign low_twice = extended & ~({(W + 1) {1'b1}} << (SHIFT + 1));
            assign shifted_value = value >>> SHIFT;
            assign shift_option[(pair-1)*W+:W] = shifted_value & {W{lead_pair_hit_q[pair]}};
            assign round_option[pair-1] = extended[SHIFT] & lead_pair_hit_q[pair];
            assign flip_round_option[pair-1] = (low_twice <= ({{W{1'b0}}, 1'b1} << SHIFT)) & lead_pair_hit_q[pair];
          end

          always @* begin
            shifted = {W{1'b0}};
            for (index = 0; index < SLV_QR_PAIRS; index = index + 1) begin
              shifted = shifted | shift_option[index*W+:W];
            end
          end

          assign lead_form_shift[(member*FORMS+form)*W+:W] = shifted;
          assign lead_form_round[member*FORMS+form] = |round_option;
          assign lead_form_flip_round[member*FORMS+form] = |flip_round_option;
        end
      end

      // first micro-step, exact, as a pair per member
      for (member = 0; member < SIZE; member = member + 1) begin : g_step1
        localparam TERMS = (member == 0) ? SIZE + 2 : SIZE + 1;

        wire [TERMS*(W+1)-1:0] term;
        wire [2*TERMS*SUM_W-1:0] tree_in;
        wire [SUM_W-1:0] tree_sum;
        wire [SUM_W-1:0] tree_carry;
        wire [W-1:0] exact;

        if (member == 0) begin : g_leader
          // v - e - b + the others' s a, from the negated row on a flip
          assign term[0+:W+1] = {lead_own_flip, lead_cur[0+:W] ^ {W{lead_own_flip}}};
          assign term[(W+1)+:W+1] = lead_exact_term(
              lead_form_shift[FORM_E*W+:W],
              lead_form_round[FORM_E],
              lead_form_flip_round[FORM_E],
              lead_own_flip,
              1'b1,
              lead_size2_q | lead_size4_q
          );
          assign term[2*(W+1)+:W+1] = lead_exact_term(
              lead_form_shift[FORM_B*W+:W],
              lead_form_round[FORM_B],
              lead_form_flip_round[FORM_B],
              lead_own_flip,
              1'b1,
              lead_size3_q | lead_size4_q
          );
          for (other = 1; other < SIZE; other = other + 1) begin : g_other
            assign term[(other+2)*(W+1)+:W+1] = lead_exact_term(
                lead_form_shift[(other*FORMS+FORM_A)*W+:W],
                lead_form_round[other*FORMS+FORM_A],
                1'b0,
                1'b0,
                lead_neg[other],
                lead_present[other]
            );
          end
        end else begin : g_follower
          // v + e (4 rows) or v - e (2 rows), - s_j a_0, - s_j s_k b_k of the other followers
          assign term[0+:W+1] = {1'b0, lead_cur[member*W+:W]};
          assign term[(W+1)+:W+1] = lead_exact_term(
              lead_form_shift[(member*FORMS+FORM_E)*W+:W],
              lead_form_round[member*FORMS+FORM_E],
              1'b0,
              1'b0,
              lead_size2_q,
              lead_size2_q | lead_size4_q
          );
          assign term[2*(W+1)+:W+1] = lead_exact_term(
              lead_form_shift[FORM_A*W+:W],
              lead_form_round[FORM_A],
              lead_form_flip_round[FORM_A],
              lead_own_flip,
              ~lead_neg[member],
              1'b1
          );
          for (other = 1; other < SIZE - 1; other = other + 1) begin : g_other
            localparam PARTNER = (other < member) ? other : other + 1;

            assign term[(other+2)*(W+1)+:W+1] = lead_exact_term(
                lead_form_shift[(PARTNER*FORMS+FORM_B)*W+:W],
                lead_form_round[PARTNER*FORMS+FORM_B],
                1'b0,
                1'b0,
                lead_neg[member] ~^ lead_neg[PARTNER],
                lead_present[PARTNER]
            );
          end
        end

        // every rounding bit enters the tree as a row of its own
        for (other = 0; other < TERMS; other = other + 1) begin : g_tree_in
          assign tree_in[other*SUM_W+:SUM_W] = {{(SUM_W - W) {term[other*(W+1)+W-1]}}, term[other*(W+1)+:W]};
          assign tree_in[(TERMS+other)*SUM_W+:SUM_W] = {{(SUM_W - 1) {1'b0}}, term[other*(W+1)+W]};
        end

        slv_qr_tree #(
            .WIDTH(SUM_W),
            .ROWS (2 * TERMS)
        ) u_tree (
            .tree_in   (tree_in),
            .tree_sum  (tree_sum),
            .tree_carry(tree_carry)
        );

        // the carry keeps its low bits and its top two bits move to the sum, so the pair adds up exactly
        assign lead_mid_carry[member*W+:W] = tree_carry[W-1:0];
        assign lead_mid_sum[member*SUM_W+:SUM_W] = {tree_sum[SUM_W-1:W] + tree_carry[SUM_W-1:W], tree_sum[W-1:0]};

        // second direction
        assign exact = tree_sum[W-1:0] + tree_carry[W-1:0];
        assign lead_tneg[member] = exact[W-1];
      end

      // rounded shifts of the first micro-step results
      for (member = 0; member < SIZE; member = member + 1) begin : g_form2
        for (form = 0; form < FORMS; form = form + 1) begin : g_form
          wire [SLV_QR_PAIRS*W-1:0] sum_option;
          wire [SLV_QR_PAIRS*W-1:0] carry_option;
          wire [SLV_QR_PAIRS*2-1:0] k_option;
          reg [W-1:0] shifted_sum;
          reg [W-1:0] shifted_carry;
          reg [1:0] round_carry;
          integer index;

          for (pair = 1; pair <= SLV_QR_PAIRS; pair = pair + 1) begin : g_pair
            localparam SHIFT = lead_shift(pair, 1, form);
            localparam [LOW_W-1:0] LOW_MASK = ~({LOW_W{1'b1}} << SHIFT);
            localparam [LOW_W-1:0] HALF = {{(LOW_W - 1) {1'b0}}, 1'b1} << (SHIFT - 1);
            wire signed [SUM_W-1:0] pair_sum;
            wire [W-1:0] pair_carry;
            // the top of the shifted sum is sign only, and the low sum is wanted for its carry
            /* verilator lint_off UNUSEDSIGNAL */
            wire [SUM_W-1:0] sum_shifted;
            wire [LOW_W-1:0] low;
            /* verilator lint_on UNUSEDSIGNAL */

            assign pair_sum = lead_mid_sum[member*SUM_W+:SUM_W];
            assign pair_carry = lead_mid_carry[member*W+:W];
            assign sum_shifted = pair_sum >>> SHIFT;
            // carry out of the low bits with the half added: 0, 1 or 2
            assign low = (pair_sum[LOW_W-1:0] & LOW_MASK) + (pair_carry[LOW_W-1:0] & LOW_MASK) + HALF;
            assign sum_option[(pair-1)*W+:W] = sum_shifted[W-1:0] & {W{lead_pair_hit_q[pair]}};
            assign carry_option[(pair-1)*W+:W] = (pair_carry >> SHIFT) & {W{lead_pair_hit_q[pair]}};
            assign k_option[(pair-1)*2+:2] = low[SHIFT+:2] & {2{lead_pair_hit_q[pair]}};
          end

          always @* begin
            shifted_sum   = {W{1'b0}};
            shifted_carry = {W{1'b0}};
            round_carry   = 2'd0;
            for (index = 0; index < SLV_QR_PAIRS; index = index + 1) begin
              shifted_sum   = shifted_sum | sum_option[index*W+:W];
              shifted_carry = shifted_carry | carry_option[index*W+:W];
              round_carry   = round_carry | k_option[index*2+:2];
            end
          end

          assign lead_form2_sum[(member*FORMS+form)*W+:W] = shifted_sum;
          assign lead_form2_carry[(member*FORMS+form)*W+:W] = shifted_carry;
          assign lead_form2_k[(member*FORMS+form)*2+:2] = round_carry;
        end
      end

      // second micro-step for every outcome of the second directions
      for (member = 0; member < SIZE; member = member + 1) begin : g_step2
        wire [OUTCOMES*W-1:0] outcome_val;
        wire [VARS-1:0] select;
        wire [2*W+2:0] own_e;
        wire [2*W+2:0] own_b;
        wire [8*W-1:0] base_in;
        wire [W-1:0] base_sum;
        wire [W-1:0] base_carry;
        // variable terms: sum, carry, rounding carry and enable
        wire [VARS*W-1:0] var_sum;
        wire [VARS*W-1:0] var_carry;
        wire [VARS*2-1:0] var_k;
        wire [VARS-1:0] var_enable;

        if (member == 0) begin : g_leader
          assign own_e = lead_pair_term(
              lead_form2_sum[FORM_E*W+:W],
              lead_form2_carry[FORM_E*W+:W],
              lead_form2_k[FORM_E*2+:2],
              1'b1,
              lead_size2_q | lead_size4_q
          );
          assign own_b = lead_pair_term(
              lead_form2_sum[FORM_B*W+:W],
              lead_form2_carry[FORM_B*W+:W],
              lead_form2_k[FORM_B*2+:2],
              1'b1,
              lead_size3_q | lead_size4_q
          );

          // t_k a_k of the others
          for (other = 1; other < SIZE; other = other + 1) begin : g_var
            assign var_sum[(other-1)*W+:W] = lead_form2_sum[(other*FORMS+FORM_A)*W+:W];
            assign var_carry[(other-1)*W+:W] = lead_form2_carry[(other*FORMS+FORM_A)*W+:W];
            assign var_k[(other-1)*2+:2] = lead_form2_k[(other*FORMS+FORM_A)*2+:2];
            assign var_enable[other-1] = lead_present[other];
            assign select[other-1] = lead_tneg[other];
          end
        end else begin : g_follower
          assign own_e = lead_pair_term(
              lead_form2_sum[(member*FORMS+FORM_E)*W+:W],
              lead_form2_carry[(member*FORMS+FORM_E)*W+:W],
              lead_form2_k[(member*FORMS+FORM_E)*2+:2],
              lead_size2_q,
              lead_size2_q | lead_size4_q
          );
          assign own_b = {(2 * W + 3) {1'b0}};

          // -t_j a_0, then -t_j t_k b_k of the other followers
          assign var_sum[0+:W] = lead_form2_sum[FORM_A*W+:W];
          assign var_carry[0+:W] = lead_form2_carry[FORM_A*W+:W];
          assign var_k[0+:2] = lead_form2_k[FORM_A*2+:2];
          assign var_enable[0] = 1'b1;
          assign select[0] = ~lead_tneg[member];

          for (other = 1; other < VARS; other = other + 1) begin : g_var
            localparam PARTNER = (other < member) ? other : other + 1;

            assign var_sum[other*W+:W] = lead_form2_sum[(PARTNER*FORMS+FORM_B)*W+:W];
            assign var_carry[other*W+:W] = lead_form2_carry[(PARTNER*FORMS+FORM_B)*W+:W];
            assign var_k[other*2+:2] = lead_form2_k[(PARTNER*FORMS+FORM_B)*2+:2];
            assign var_enable[other] = lead_present[PARTNER];
            assign select[other] = lead_tneg[member] ~^ lead_tneg[PARTNER];
          end
        end

        // own part, shared by the outcomes; the small rounding carries enter last
        assign base_in = {
          {(W - 3) {1'b0}},
          own_b[2*W+:3],
          {(W - 3) {1'b0}},
          own_e[2*W+:3],
          own_b[W+:W],
          own_b[0+:W],
          own_e[W+:W],
          own_e[0+:W],
          lead_mid_carry[member*W+:W],
          lead_mid_sum[member*SUM_W+:W]
        };

        slv_qr_tree #(
            .WIDTH(W),
            .ROWS (8)
        ) u_base (
            .tree_in   (base_in),
            .tree_sum  (base_sum),
            .tree_carry(base_carry)
        );

        // bit v of the outcome index negates variable term v
        for (outcome = 0; outcome < OUTCOMES; outcome = outcome + 1) begin : g_outcome
          wire [3*VARS*W-1:0] var_in;
          wire [W-1:0] var_tree_sum;
          wire [W-1:0] var_tree_carry;
          wire [W-1:0] join_sum;
          wire [W-1:0] join_carry;

          for (other = 0; other < VARS; other = other + 1) begin : g_term
            wire [2*W+2:0] term;

            assign term = lead_pair_term(
                var_sum[other*W+:W],
                var_carry[other*W+:W],
                var_k[other*2+:2],
                ((outcome >> other) & 1) != 0,
                var_enable[other]
            );
            assign var_in[2*other*W+:2*W] = term[0+:2*W];
            assign var_in[(2*VARS+other)*W+:W] = {{(W - 3) {1'b0}}, term[2*W+:3]};
          end

          slv_qr_tree #(
              .WIDTH(W),
              .ROWS (3 * VARS)
          ) u_var (
              .tree_in   (var_in),
              .tree_sum  (var_tree_sum),
              .tree_carry(var_tree_carry)
          );

          slv_qr_tree #(
              .WIDTH(W),
              .ROWS (4)
          ) u_join (
              .tree_in   ({var_tree_carry, var_tree_sum, base_carry, base_sum}),
              .tree_sum  (join_sum),
              .tree_carry(join_carry)
          );

          assign outcome_val[outcome*W+:W] = join_sum + join_carry;
        end

        assign lead_next[member*W+:W] = outcome_val[select*W+:W];
      end

      always @(posedge clk) begin
        if (lead_pair) lead_val_q <= lead_next;
      end

      // directions back to rows
      for (row = 0; row < ROWS; row = row + 1) begin : g_out
        wire [SIZE-1:0] member_next;
        reg  [SIZE-1:0] member_hit_q;

        for (member = 0; member < SIZE; member = member + 1) begin : g_member
          localparam [STEP_CODES-1:0] ROW_STEPS = lead_row_steps(engine, member, row);

          assign member_next[member] = |(ROW_STEPS & lead_table_hit);
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) member_hit_q <= {SIZE{1'b0}};
          else if (lead_load) member_hit_q <= member_next;
        end

        assign lead_flip_part[engine*ROWS+row] = lead_first & member_hit_q[0] & lead_neg[0];
        assign lead_s_part[engine*ROWS+row] = lead_pair & |(member_hit_q[SIZE-1:1] & lead_neg[SIZE-1:1]);
        assign lead_t_part[engine*ROWS+row] = lead_pair & |(member_hit_q[SIZE-1:1] & lead_tneg[SIZE-1:1]);
        assign lead_corr_part[engine*ROWS+row] = lead_resolve & |(member_hit_q[SIZE-1:1] & lead_val_neg[SIZE-1:1]);
      end
    end
  endgenerate

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row_out
      wire [ENGINES-1:0] flip_bits;
      wire [ENGINES-1:0] s_bits;
      wire [ENGINES-1:0] t_bits;
      wire [ENGINES-1:0] corr_bits;

      for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_engine_bit
        assign flip_bits[engine] = lead_flip_part[engine*ROWS+row];
        assign s_bits[engine] = lead_s_part[engine*ROWS+row];
        assign t_bits[engine] = lead_t_part[engine*ROWS+row];
        assign corr_bits[engine] = lead_corr_part[engine*ROWS+row];
      end

      assign lead_flip[row] = |flip_bits;
      assign lead_s[row] = |s_bits;
      assign lead_t[row] = |t_bits;
      assign lead_corr[row] = |corr_bits;
    end
  endgenerate

endmodule
