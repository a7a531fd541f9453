// the search modules each use a subset
/* verilator lint_off UNUSEDPARAM */
// cycles from a vector entering the search to the first cycle of its candidate window
localparam SLV_KB_LAT = 94;

// search datapath
localparam SLV_KB_C_W = 24;
localparam SLV_KB_C_FLAT_W = SLV_REAL_LEVELS * SLV_KB_C_W;
localparam SLV_KB_RES_W = 25;
localparam SLV_KB_SQ_IN_W = 16;
localparam SLV_KB_INC_W = 25;
localparam SLV_KB_TAB_N = 16;
localparam SLV_KB_TAB_W = 21;
localparam SLV_KB_TAB_FLAT_W = SLV_KB_TAB_N * SLV_KB_TAB_W;
localparam SLV_KB_POINTS = 16;
localparam SLV_KB_PIDX_W = 4;
localparam SLV_KB_CHILDREN = 11;
localparam SLV_KB_SYMS_W = SLV_KB_CHILDREN * SLV_PAM_W;
localparam SLV_KB_KEYS_W = (SLV_KB_CHILDREN - 1) * SLV_PED_W;
localparam SLV_KB_LIST_KEYS_W = SLV_KB_CHILDREN * SLV_PED_W;
localparam SLV_KB_LEFT_W = 4;
localparam SLV_KB_TAG_W = 4;
localparam [SLV_PED_W-1:0] SLV_KB_PED_MAX = {SLV_PED_W{1'b1}};

// schedule, in cycles after kb_in_valid
localparam SLV_KB_TL_FIELDS = 4;
localparam SLV_KB_TL_LEN = 104;
localparam SLV_KB_ROOT_F1 = 2;
localparam SLV_KB_ROOT_OUT = 6;
localparam SLV_KB_ROOT_DISC = 11;
localparam SLV_KB_PAIR_A0 = 6;
localparam SLV_KB_LEVEL_PERIOD = 13;
localparam SLV_KB_L6_A0 = 14;
localparam SLV_KB_SLICE = 27;
localparam SLV_KB_FLIP_BITS = 4;
localparam SLV_KB_DISC_CYCLES = 7;
localparam SLV_KB_COMPL_DLY = 10;
localparam SLV_KB_COMPL_LAT = 4;
localparam SLV_KB_ALT_TL0 = SLV_KB_L6_A0 + 5 * SLV_KB_LEVEL_PERIOD;
localparam SLV_KB_ALT_TL_LEN = SLV_KB_LEVEL_PERIOD + 1 + SLV_KB_COMPL_LAT + SLV_KB_FLIP_BITS;

// alternative slot: first alternative's symbols at 0 and its distance in the ped field,
// the second and third as column-0 symbol, column-1 symbol and distance above them
localparam SLV_KB_ALT_W = 2 * SLV_PAM_W + SLV_PED_W;
localparam SLV_KB_ALT_PER_SLOT = 3;
localparam SLV_KB_ALT_N = 2 * SLV_KB_FLIP_BITS;
localparam SLV_KB_ALT_B_LSB = 2 * SLV_PAM_W;
localparam SLV_KB_ALT_C_LSB = SLV_KB_ALT_B_LSB + SLV_KB_ALT_W;
localparam SLV_KB_ALT_PAD_LSB = SLV_KB_ALT_C_LSB + SLV_KB_ALT_W;

// ranked discarded paths: sorter entries 2 and 3 of levels 4 to 7, completed on a third lane
localparam SLV_KB_RANKS = 2;
localparam SLV_KB_RANK_LEVEL_LO = 4;
localparam SLV_KB_RANK_LEVEL_HI = 7;
localparam SLV_KB_RANK_WIN0 = 2;
// the column-3 stage's ranked paths leave its delay line after 7 cycles, right behind level 4's two
localparam SLV_KB_RANK_TAP = 7;
localparam SLV_KB_RANK_C0 = SLV_KB_ROOT_DISC + (8 - SLV_KB_RANK_LEVEL_LO) * SLV_KB_LEVEL_PERIOD;
localparam SLV_KB_RANK_PERIOD = SLV_KB_COMPL_LAT + SLV_KB_COMPL_DLY;

// slot 1 of the candidate bus is widened to hold three alternatives, a path takes its low bits
localparam SLV_KB_ALT_WORD_W = 2 * SLV_PATH_W;
localparam SLV_KB_CAND_LANES = 3;
localparam SLV_KB_CAND_PATH_W = 2 * SLV_PATH_W + SLV_KB_ALT_WORD_W;
localparam SLV_KB_CAND_PED_W = SLV_KB_CAND_LANES * SLV_PED_W;
localparam SLV_KB_LANE2_LSB = SLV_PATH_W + SLV_KB_ALT_WORD_W;

/* verilator lint_on UNUSEDPARAM */

// search arithmetic, compiled only into the search modules
`ifdef SLV_KB_FUNCTIONS
function kb_res_ovf;
  input [SLV_KB_RES_W-SLV_KB_SQ_IN_W:0] res_top;
  begin
    kb_res_ovf = ~(&res_top) & (|res_top);
  end
endfunction

function kb_level_idle;
  input integer level;
  input [SLV_LAYERS_W-1:0] layers;
  begin
    kb_level_idle = level > 2 * layers;
  end
endfunction

function [SLV_KB_PIDX_W-1:0] kb_first_point;
  input [SLV_KB_POINTS-2:0] ge;
  input [SLV_MOD_W-1:0] mod;
  integer i;
  integer count;
  integer half;
  begin
    count = 0;
    for (i = 0; i < SLV_KB_POINTS - 1; i = i + 1) begin
      count = count + ge[i];
    end
    half = 1 << mod;
    if (count < 8 - half) count = 8 - half;
    if (count > 7 + half) count = 7 + half;
    kb_first_point = count[SLV_KB_PIDX_W-1:0];
  end
endfunction

function [SLV_KB_LEFT_W-1:0] kb_children_left;
  input [SLV_MOD_W-1:0] mod;
  begin
    case (mod)
      2'd0: kb_children_left = 4'd1;
      2'd1: kb_children_left = 4'd3;
      2'd2: kb_children_left = 4'd7;
      default: kb_children_left = 4'd10;
    endcase
  end
endfunction

// zig-zag order around the first child, folding back at the constellation edge
function [SLV_KB_PIDX_W-1:0] kb_child_point;
  input [SLV_KB_PIDX_W-1:0] p0;
  input up;
  input [SLV_MOD_W-1:0] mod;
  input integer m;
  integer half;
  integer ahead;
  integer behind;
  integer n1;
  integer k;
  integer first;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the low bits of the position are kept, out-of-range children are never used
  integer pos;
  /* verilator lint_on UNUSEDSIGNAL */
  reg forward;
  begin
    first = {{(32 - SLV_KB_PIDX_W) {1'b0}}, p0};
    half = 1 << mod;
    ahead = up ? 7 + half - first : first - 8 + half;
    behind = up ? first - 8 + half : 7 + half - first;
    n1 = (ahead < behind) ? ahead : behind;
    if (m <= 2 * n1) begin
      k = (m + 1) / 2;
      forward = (m % 2) == 1;
    end else begin
      k = m - n1;
      forward = ahead > behind;
    end
    pos = (forward == up) ? first + k : first - k;
    kb_child_point = pos[SLV_KB_PIDX_W-1:0];
  end
endfunction

function [SLV_PAM_W-1:0] kb_point_sym;
  input [SLV_KB_PIDX_W-1:0] p;
  begin
    kb_point_sym = {~p[SLV_KB_PIDX_W-1], p[SLV_KB_PIDX_W-2:0], 1'b1};
  end
endfunction

function [SLV_KB_INC_W-1:0] kb_square_inc;
  input [SLV_KB_SQ_IN_W-1:0] r16;
  input ovf;
  reg signed [SLV_KB_SQ_IN_W-1:0] rs;
  /* verilator lint_off UNUSEDSIGNAL */
  // the square of a 16-bit value never sets the top bit, and the truncated bits are dropped by design
  reg signed [2*SLV_KB_SQ_IN_W-1:0] sq;
  /* verilator lint_on UNUSEDSIGNAL */
  begin
    rs = r16;
    sq = rs * rs;
    kb_square_inc = ovf ? {SLV_KB_INC_W{1'b1}} : sq[2*SLV_KB_SQ_IN_W-2:6];
  end
endfunction

function [SLV_PED_W-1:0] kb_ped_add;
  input [SLV_PED_W-1:0] ped;
  input [SLV_KB_INC_W-1:0] inc;
  reg [SLV_KB_INC_W:0] sum;
  begin
    sum = {2'b00, ped} + {1'b0, inc};
    kb_ped_add = (sum > {2'b00, SLV_KB_PED_MAX}) ? SLV_KB_PED_MAX : sum[SLV_PED_W-1:0];
  end
endfunction

function [SLV_KB_C_W-1:0] kb_sub_sym;
  input [SLV_KB_C_W-1:0] base;
  input [SLV_PAM_W-1:0] sym;
  input [SLV_KB_TAB_FLAT_W-1:0] tab;
  reg [SLV_PAM_W-2:0] mag;
  reg [SLV_KB_C_W-1:0] val;
  begin
    mag = sym[SLV_PAM_W-1] ? ~sym[SLV_PAM_W-2:0] + 1'b1 : sym[SLV_PAM_W-2:0];
    val = {{(SLV_KB_C_W - SLV_KB_TAB_W) {tab[mag*SLV_KB_TAB_W+SLV_KB_TAB_W-1]}}, tab[mag*SLV_KB_TAB_W+:SLV_KB_TAB_W]};
    kb_sub_sym = sym[SLV_PAM_W-1] ? base + val : base - val;
  end
endfunction

function [SLV_KB_C_W-1:0] kb_sub_mul;
  input [SLV_KB_C_W-1:0] base;
  input [SLV_R_W-1:0] rval;
  input [SLV_PAM_W-1:0] sym;
  reg signed [SLV_R_W-1:0] rs;
  reg signed [SLV_PAM_W-1:0] ss;
  reg signed [SLV_KB_C_W-1:0] prod;
  begin
    rs = rval;
    ss = sym;
    prod = rs * ss;
    kb_sub_mul = base - prod;
  end
endfunction

function kb_pam_bit;
  input [SLV_PAM_W-1:0] sym;
  input [SLV_MOD_W-1:0] mod;
  input integer t;
  integer u;
  integer half;
  integer i;
  reg bit_value;
  begin
    u = sym[SLV_PAM_W-1] ? 32 - {{(32 - SLV_PAM_W) {1'b0}}, sym} : {{(32 - SLV_PAM_W) {1'b0}}, sym};
    half = 1 << mod;
    bit_value = sym[SLV_PAM_W-1];
    for (i = 0; i < SLV_KB_FLIP_BITS - 1; i = i + 1) begin
      if (i < t) begin
        bit_value = u > half;
        u = (u > half) ? u - half : half - u;
        half = half >> 1;
      end
    end
    kb_pam_bit = bit_value;
  end
endfunction

function [SLV_PATH_W-1:0] kb_path_set;
  input [SLV_PATH_W-1:0] path;
  input [SLV_PAM_W-1:0] sym;
  input integer col;
  begin
    kb_path_set = path;
    kb_path_set[col*SLV_PAM_W+:SLV_PAM_W] = sym;
  end
endfunction
`endif
