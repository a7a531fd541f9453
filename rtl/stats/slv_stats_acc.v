module slv_stats_acc (
    clk,
    rst_n,
    acc_push,
    lane_st_rec,
    form_rd,
    form_raddr,
    form_rdata,
    acc_clear,
    acc_clear_set
);

  `include "slv_params.vh"
  `include "slv_stats.vh"

  input wire clk;
  input wire rst_n;
  input wire [SLV_NUM_LANE-1:0] acc_push;
  // the descriptor fields other than alloc, set and perm are used by the control
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SLV_NUM_LANE*SLV_ST_REC_W-1:0] lane_st_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire form_rd;
  input wire [SLV_ST_ENTRY_AW-1:0] form_raddr;
  output wire [SLV_ST_ACC_W-1:0] form_rdata;
  input wire acc_clear;
  input wire acc_clear_set;

  localparam LAYER_W = 2;
  localparam POS_W = SLV_PERM_W / SLV_REAL_LEVELS;
  localparam SQ_W = 2 * (SLV_R_W - 1);
  localparam [LAYER_W-1:0] LAYER_LAST = {LAYER_W{1'b1}};

  // record held per lane until its four updates are issued, with the sorted position of each column
  localparam HOLD_SET_LSB = 0;
  localparam HOLD_ALLOC_LSB = HOLD_SET_LSB + 1;
  localparam HOLD_POS_LSB = HOLD_ALLOC_LSB + SLV_ALLOC_W;
  localparam HOLD_RDIAG_LSB = HOLD_POS_LSB + SLV_REAL_LEVELS * POS_W;
  localparam HOLD_RES_LSB = HOLD_RDIAG_LSB + SLV_REAL_LEVELS * SLV_R_W;
  localparam HOLD_SIG_LSB = HOLD_RES_LSB + SLV_REAL_LEVELS * SLV_ST_RES_W;
  localparam HOLD_SHIFT_LSB = HOLD_SIG_LSB + SLV_REAL_LEVELS * SLV_ST_SIG_W;
  localparam HOLD_W = HOLD_SHIFT_LSB + SLV_ST_SHIFT_W;
  localparam EXP_EXT_W = SLV_WEXP_W + 2;
  localparam [SLV_ST_SHIFT_W-1:0] SHIFT_MAX = {SLV_ST_SHIFT_W{1'b1}};
  localparam signed [EXP_EXT_W-1:0] BIAS = SLV_ST_IRC_BIAS;
  localparam signed [EXP_EXT_W-1:0] SHIFT_LIMIT = {{(EXP_EXT_W - SLV_ST_SHIFT_W) {1'b0}}, SHIFT_MAX};

  integer lane;
  integer position;
  integer column;

  // capture straight from the lanes, inverting the permutation on the way
  reg [SLV_NUM_LANE*HOLD_W-1:0] ac_hold_d;
  reg [SLV_NUM_LANE*HOLD_W-1:0] ac_hold_q;
  reg [SLV_ST_REC_W-1:0] ac_rec;
  reg [HOLD_W-1:0] ac_entry;
  reg [SLV_REAL_LEVELS*POS_W-1:0] ac_col_pos;
  reg [SLV_WEXP_W:0] ac_twice_e;
  reg signed [EXP_EXT_W-1:0] ac_shift_ext;
  reg [SLV_ST_SHIFT_W-1:0] ac_shift;

  always @(*) begin
    for (lane = 0; lane < SLV_NUM_LANE; lane = lane + 1) begin
      ac_rec = lane_st_rec[lane*SLV_ST_REC_W+:SLV_ST_REC_W];
      ac_col_pos = {(SLV_REAL_LEVELS * POS_W) {1'b0}};
      for (column = 0; column < SLV_REAL_LEVELS; column = column + 1) begin
        for (position = 0; position < SLV_REAL_LEVELS; position = position + 1) begin
          if (ac_rec[SLV_ST_PERM_LSB+position*POS_W+:POS_W] == column[POS_W-1:0]) begin
            ac_col_pos[column*POS_W+:POS_W] = ac_col_pos[column*POS_W+:POS_W] | position[POS_W-1:0];
          end
        end
      end
      ac_entry[HOLD_SET_LSB] = ac_rec[SLV_ST_SLOT_LSB];
      ac_entry[HOLD_ALLOC_LSB+:SLV_ALLOC_W] = ac_rec[SLV_ST_ALLOC_LSB+:SLV_ALLOC_W];
      ac_entry[HOLD_POS_LSB+:SLV_REAL_LEVELS*POS_W] = ac_col_pos;
      ac_entry[HOLD_RDIAG_LSB+:SLV_REAL_LEVELS*SLV_R_W] = ac_rec[SLV_ST_RDIAG_LSB+:SLV_REAL_LEVELS*SLV_R_W];
      ac_entry[HOLD_RES_LSB+:SLV_REAL_LEVELS*SLV_ST_RES_W] = ac_rec[SLV_ST_RES_LSB+:SLV_REAL_LEVELS*SLV_ST_RES_W];
      ac_entry[HOLD_SIG_LSB+:SLV_REAL_LEVELS*SLV_ST_SIG_W] = ac_rec[SLV_ST_SIG_LSB+:SLV_REAL_LEVELS*SLV_ST_SIG_W];
      // weight 2^(-2e - 12) of an irc tile, a right shift by 2e + 12
      ac_twice_e = {ac_rec[SLV_ST_WEXP_LSB+:SLV_WEXP_W], 1'b0};
      ac_shift_ext = {ac_twice_e[SLV_WEXP_W], ac_twice_e} + BIAS;
      if (!ac_rec[SLV_ST_IRC_LSB] || ac_shift_ext < 0) begin
        ac_shift = {SLV_ST_SHIFT_W{1'b0}};
      end else if (ac_shift_ext > SHIFT_LIMIT) begin
        ac_shift = SHIFT_MAX;
      end else begin
        ac_shift = ac_shift_ext[SLV_ST_SHIFT_W-1:0];
      end
      ac_entry[HOLD_SHIFT_LSB+:SLV_ST_SHIFT_W] = ac_shift;
      ac_hold_d[lane*HOLD_W+:HOLD_W] = ac_entry;
    end
  end

  genvar lane_g;
  generate
    for (lane_g = 0; lane_g < SLV_NUM_LANE; lane_g = lane_g + 1) begin : g_hold
      always @(posedge clk) begin
        if (acc_push[lane_g]) begin
          ac_hold_q[lane_g*HOLD_W+:HOLD_W] <= ac_hold_d[lane_g*HOLD_W+:HOLD_W];
        end
      end
    end
  endgenerate

  // serializer: one layer per cycle, lowest lane first, formation reads go first
  reg  [SLV_NUM_LANE-1:0] ac_full_q;
  wire [SLV_NUM_LANE-1:0] ac_waiting;
  reg                     ac_busy_q;
  reg  [  SLV_LANE_W-1:0] ac_lane_q;
  reg  [     LAYER_W-1:0] ac_layer_q;
  reg  [  SLV_LANE_W-1:0] ac_pick;
  reg  [SLV_NUM_LANE-1:0] ac_done_mask;
  wire                    ac_issue;
  wire                    ac_last;

  assign ac_issue = ac_busy_q & ~form_rd;
  assign ac_last = ac_issue & (ac_layer_q == LAYER_LAST);
  assign ac_waiting = ac_full_q & ~ac_done_mask;

  always @(*) begin
    ac_done_mask = {SLV_NUM_LANE{1'b0}};
    for (lane = 0; lane < SLV_NUM_LANE; lane = lane + 1) begin
      if (ac_last && ac_lane_q == lane[SLV_LANE_W-1:0]) begin
        ac_done_mask[lane] = 1'b1;
      end
    end
    ac_pick = {SLV_LANE_W{1'b0}};
    for (lane = SLV_NUM_LANE - 1; lane >= 0; lane = lane - 1) begin
      if (ac_waiting[lane]) begin
        ac_pick = lane[SLV_LANE_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ac_full_q  <= {SLV_NUM_LANE{1'b0}};
      ac_busy_q  <= 1'b0;
      ac_lane_q  <= {SLV_LANE_W{1'b0}};
      ac_layer_q <= {LAYER_W{1'b0}};
    end else begin
      ac_full_q <= ac_waiting | acc_push;
      if (!ac_busy_q || ac_last) begin
        ac_busy_q  <= |ac_waiting;
        ac_lane_q  <= ac_pick;
        ac_layer_q <= {LAYER_W{1'b0}};
      end else if (ac_issue) begin
        ac_layer_q <= ac_layer_q + 1'b1;
      end
    end
  end

  // u0: the layer's two positions, operands, entry read
  reg  [         HOLD_W-1:0] ac_cur;
  wire [          POS_W-1:0] ac_pos_in_phase;
  wire [          POS_W-1:0] ac_pos_quad;
  wire [SLV_ST_ENTRY_AW-1:0] ac_addr;
  wire                       ac_re;
  wire [SLV_ST_ENTRY_AW-1:0] ac_raddr;
  // the macro columns are wider than the sums
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   SLV_ST_RAM_W-1:0] ac_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [ SLV_ST_ENTRIES-1:0] ac_entry_valid_q;
  reg                        ac_rv_q;

  always @(*) begin
    ac_cur = ac_hold_q[0+:HOLD_W];
    for (lane = 1; lane < SLV_NUM_LANE; lane = lane + 1) begin
      if (ac_lane_q == lane[SLV_LANE_W-1:0]) begin
        ac_cur = ac_hold_q[lane*HOLD_W+:HOLD_W];
      end
    end
  end

  assign ac_pos_in_phase = ac_cur[HOLD_POS_LSB+2*ac_layer_q*POS_W+:POS_W];
  assign ac_pos_quad = ac_cur[HOLD_POS_LSB+(2*ac_layer_q+1)*POS_W+:POS_W];
  assign ac_addr = {ac_cur[HOLD_SET_LSB], ac_cur[HOLD_ALLOC_LSB+:SLV_ALLOC_W], ac_layer_q};
  assign ac_re = form_rd | ac_issue;
  assign ac_raddr = form_rd ? form_raddr : ac_addr;

  reg                       ac_u1_q;
  reg [SLV_ST_ENTRY_AW-1:0] ac_u1_addr_q;
  reg [        SLV_R_W-1:0] ac_u1_r0_q;
  reg [        SLV_R_W-1:0] ac_u1_r1_q;
  reg [   SLV_ST_RES_W-1:0] ac_u1_res0_q;
  reg [   SLV_ST_RES_W-1:0] ac_u1_res1_q;
  reg [   SLV_ST_SIG_W-1:0] ac_u1_sig0_q;
  reg [   SLV_ST_SIG_W-1:0] ac_u1_sig1_q;
  reg [ SLV_ST_SHIFT_W-1:0] ac_u1_shift_q;

  always @(posedge clk) begin
    // both lookups run side by side, so the read address mux stays off this path
    if (form_rd) begin
      ac_rv_q <= ac_entry_valid_q[form_raddr];
    end else if (ac_issue) begin
      ac_rv_q <= ac_entry_valid_q[ac_addr];
    end
    if (ac_issue) begin
      ac_u1_addr_q <= ac_addr;
      ac_u1_r0_q   <= ac_cur[HOLD_RDIAG_LSB+ac_pos_in_phase*SLV_R_W+:SLV_R_W];
      ac_u1_r1_q   <= ac_cur[HOLD_RDIAG_LSB+ac_pos_quad*SLV_R_W+:SLV_R_W];
      ac_u1_res0_q <= ac_cur[HOLD_RES_LSB+ac_pos_in_phase*SLV_ST_RES_W+:SLV_ST_RES_W];
      ac_u1_res1_q <= ac_cur[HOLD_RES_LSB+ac_pos_quad*SLV_ST_RES_W+:SLV_ST_RES_W];
      ac_u1_sig0_q <= ac_cur[HOLD_SIG_LSB+ac_pos_in_phase*SLV_ST_SIG_W+:SLV_ST_SIG_W];
      ac_u1_sig1_q <= ac_cur[HOLD_SIG_LSB+ac_pos_quad*SLV_ST_SIG_W+:SLV_ST_SIG_W];
      ac_u1_shift_q <= ac_cur[HOLD_SHIFT_LSB+:SLV_ST_SHIFT_W];
    end
  end

  // u1: squares of the two diagonal entries, energy pairs, stored sum masked by the entry's valid flop
  wire        [   SLV_ST_ACC_W-1:0] ac_stored;
  wire signed [        SLV_R_W-1:0] ac_r0;
  wire signed [        SLV_R_W-1:0] ac_r1;
  wire        [           SQ_W-1:0] ac_sq0;
  wire        [           SQ_W-1:0] ac_sq1;
  reg                               ac_u2_q;
  reg         [SLV_ST_ENTRY_AW-1:0] ac_u2_addr_q;
  reg         [           SQ_W-1:0] ac_u2_sq0_q;
  reg         [           SQ_W-1:0] ac_u2_sq1_q;
  reg         [ SLV_ST_RPAIR_W-1:0] ac_u2_res_q;
  reg         [ SLV_ST_SPAIR_W-1:0] ac_u2_sig_q;
  reg         [   SLV_ST_ACC_W-1:0] ac_u2_base_q;
  reg         [ SLV_ST_SHIFT_W-1:0] ac_u2_shift_q;

  assign ac_stored = ac_rv_q ? ac_rdata[SLV_ST_ACC_W-1:0] : {SLV_ST_ACC_W{1'b0}};
  assign form_rdata = ac_stored;
  assign ac_r0 = ac_u1_r0_q;
  assign ac_r1 = ac_u1_r1_q;
  assign ac_sq0 = ac_r0 * ac_r0;
  assign ac_sq1 = ac_r1 * ac_r1;

  always @(posedge clk) begin
    if (ac_u1_q) begin
      ac_u2_addr_q <= ac_u1_addr_q;
      ac_u2_sq0_q  <= ac_sq0;
      ac_u2_sq1_q  <= ac_sq1;
      ac_u2_res_q  <= {1'b0, ac_u1_res0_q} + {1'b0, ac_u1_res1_q};
      ac_u2_sig_q  <= {1'b0, ac_u1_sig0_q} + {1'b0, ac_u1_sig1_q};
      ac_u2_base_q <= ac_stored;
      ac_u2_shift_q <= ac_u1_shift_q;
    end
  end

  // u2: sums; updates of one entry are four issues apart, so the macro word is never stale
  reg                        ac_u3_q;
  reg  [SLV_ST_ENTRY_AW-1:0] ac_u3_addr_q;
  reg  [   SLV_ST_ACC_W-1:0] ac_u3_data_q;
  // the carries never rise, the checker watches them
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      SLV_ST_R2_W:0] ac_r2_sum;
  wire [    SLV_ST_RACC_W:0] ac_res_sum;
  wire [    SLV_ST_SACC_W:0] ac_sig_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  // weighted squares rounded half up, the bit below the shift added as a carry; a plain
  // tile's shift is zero and adds the squares unchanged
  wire [SQ_W:0] ac_sq0_ext = {ac_u2_sq0_q, 1'b0};
  wire [SQ_W:0] ac_sq1_ext = {ac_u2_sq1_q, 1'b0};
  wire [SQ_W-1:0] ac_wsq0 = ac_u2_sq0_q >> ac_u2_shift_q;
  wire [SQ_W-1:0] ac_wsq1 = ac_u2_sq1_q >> ac_u2_shift_q;

  assign ac_r2_sum = {1'b0, ac_u2_base_q[SLV_ST_R2_LSB+:SLV_ST_R2_W]}
      + {{(SLV_ST_R2_W + 1 - SQ_W) {1'b0}}, ac_wsq0}
      + {{(SLV_ST_R2_W + 1 - SQ_W) {1'b0}}, ac_wsq1}
      + {{SLV_ST_R2_W{1'b0}}, ac_sq0_ext[{1'b0, ac_u2_shift_q}]}
      + {{SLV_ST_R2_W{1'b0}}, ac_sq1_ext[{1'b0, ac_u2_shift_q}]};
  assign ac_res_sum = {1'b0, ac_u2_base_q[SLV_ST_RACC_LSB+:SLV_ST_RACC_W]}
      + {{(SLV_ST_RACC_W + 1 - SLV_ST_RPAIR_W) {1'b0}}, ac_u2_res_q};
  assign ac_sig_sum = {1'b0, ac_u2_base_q[SLV_ST_SACC_LSB+:SLV_ST_SACC_W]}
      + {{(SLV_ST_SACC_W + 1 - SLV_ST_SPAIR_W) {1'b0}}, ac_u2_sig_q};

  always @(posedge clk) begin
    if (ac_u2_q) begin
      ac_u3_addr_q <= ac_u2_addr_q;
      ac_u3_data_q <= {
        ac_sig_sum[SLV_ST_SACC_W-1:0], ac_res_sum[SLV_ST_RACC_W-1:0], ac_r2_sum[SLV_ST_R2_W-1:0]
      };
    end
  end

  slv_ram_1r1w #(
      .DEPTH(SLV_ST_ENTRIES),
      .WIDTH(SLV_ST_RAM_W),
      .AW   (SLV_ST_ENTRY_AW)
  ) u_ram (
      .clk  (clk),
      .we   (ac_u3_q),
      .waddr(ac_u3_addr_q),
      .wdata({{(SLV_ST_RAM_W - SLV_ST_ACC_W) {1'b0}}, ac_u3_data_q}),
      .re   (ac_re),
      .raddr(ac_raddr),
      .rdata(ac_rdata)
  );

  // u3: write, entry valid; a cleared set reads as zero without touching the macros
  integer entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ac_u1_q          <= 1'b0;
      ac_u2_q          <= 1'b0;
      ac_u3_q          <= 1'b0;
      ac_entry_valid_q <= {SLV_ST_ENTRIES{1'b0}};
    end else begin
      ac_u1_q <= ac_issue;
      ac_u2_q <= ac_u1_q;
      ac_u3_q <= ac_u2_q;
      for (entry = 0; entry < SLV_ST_ENTRIES; entry = entry + 1) begin
        if (acc_clear && entry[SLV_ST_ENTRY_AW-1] == acc_clear_set) begin
          ac_entry_valid_q[entry] <= 1'b0;
        end else if (ac_u3_q && ac_u3_addr_q == entry[SLV_ST_ENTRY_AW-1:0]) begin
          ac_entry_valid_q[entry] <= 1'b1;
        end
      end
    end
  end

endmodule
