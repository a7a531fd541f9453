module slv_stats_form (
    clk,
    rst_n,
    form_go,
    form_go_set,
    form_info,
    form_tiles,
    form_erased,
    form_nrec,
    form_rd,
    form_raddr,
    form_rdata,
    form_busy,
    form_set,
    form_done,
    pg_we,
    pg_alloc,
    pg_word,
    pg_data
);

  `include "slv_params.vh"
  `include "slv_regs.vh"
  `include "slv_stats.vh"

  localparam INFO_RNTI_LSB = 0;
  localparam INFO_LAYERS_LSB = INFO_RNTI_LSB + SLV_RNTI_W;
  localparam INFO_VALID_LSB = INFO_LAYERS_LSB + SLV_LAYERS_W;
  localparam INFO_W = INFO_VALID_LSB + 1;
  localparam WORD_W = 4;

  input wire clk;
  input wire rst_n;
  input wire form_go;
  input wire form_go_set;
  input wire [SLV_NUM_ALLOC*INFO_W-1:0] form_info;
  input wire [SLV_NUM_ALLOC*SLV_ST_CNT_W-1:0] form_tiles;
  input wire [SLV_NUM_ALLOC*SLV_ST_CNT_W-1:0] form_erased;
  input wire [SLV_NUM_ALLOC*SLV_NREC_W-1:0] form_nrec;
  output wire form_rd;
  output wire [SLV_ST_ENTRY_AW-1:0] form_raddr;
  input wire [SLV_ST_ACC_W-1:0] form_rdata;
  output wire form_busy;
  output wire form_set;
  output wire form_done;
  output reg pg_we;
  output wire [SLV_ALLOC_W-1:0] pg_alloc;
  output reg [WORD_W-1:0] pg_word;
  output reg [SLV_APB_DW-1:0] pg_data;

  localparam STEP_W = 5;
  localparam LAYER_W = 2;
  localparam DEXP_W = 8;
  localparam SEXP_W = 10;
  localparam PROD_W = 2 * SLV_NREC_MANT_W;
  localparam PPOS_W = 5;
  localparam HALF_W = SLV_NREC_MANT_W / 2;
  localparam PART_W = SLV_NREC_MANT_W + HALF_W;
  localparam [STEP_W-1:0] STEP_READ = 0;
  localparam [STEP_W-1:0] STEP_DIV = 1;
  localparam [STEP_W-1:0] STEP_MANT = STEP_DIV + SLV_ST_DIV_LAT;
  localparam [STEP_W-1:0] STEP_PART = STEP_MANT + 1;
  localparam [STEP_W-1:0] STEP_PROD = STEP_PART + 1;
  localparam [STEP_W-1:0] STEP_NORM = STEP_PROD + 1;
  localparam [STEP_W-1:0] STEP_EXP = STEP_NORM + 1;
  localparam [STEP_W-1:0] STEP_WR_SINR = STEP_EXP + 1;
  localparam [STEP_W-1:0] STEP_WR_EVM = STEP_WR_SINR + 1;
  localparam [STEP_W-1:0] STEP_WR_HEAD = STEP_WR_EVM + 1;
  localparam [STEP_W-1:0] STEP_WR_COUNT = STEP_WR_HEAD + 1;
  localparam [SLV_ST_FORM_CNT_W-1:0] CNT_LAST = SLV_ST_FORM_CYCLES - 1;
  localparam [WORD_W-1:0] WORD_HEAD = 0;
  localparam [WORD_W-1:0] WORD_COUNT = 1;
  localparam [WORD_W-1:0] WORD_SINR = SLV_SP_SINR_WORD;
  localparam [WORD_W-1:0] WORD_EVM = SLV_SP_EVM_WORD;
  // the sinr carries 2^-45 from the mean of two levels, r^2 and the mantissa product
  localparam [SEXP_W-1:0] SINR_EXP_BIAS = 45;
  localparam [SEXP_W-1:0] EXP_HIGH = SLV_ST_EXP_MAX;
  localparam [SEXP_W-1:0] EXP_LOW = -32;

  function [PPOS_W-1:0] lead_one;
    input [PROD_W-1:0] value;
    integer k;
    begin
      lead_one = {PPOS_W{1'b0}};
      for (k = 0; k < PROD_W; k = k + 1) begin
        if (value[k]) begin
          lead_one = k[PPOS_W-1:0];
        end
      end
    end
  endfunction

  // exponent range check of a nonzero result
  function [SLV_ST_VAL_W-1:0] pack_value;
    input [SLV_NREC_MANT_W-1:0] mant;
    input [SEXP_W-1:0] exp;
    begin
      if ($signed(exp) > $signed(EXP_HIGH)) begin
        pack_value = SLV_ST_VAL_SAT;
      end else if ($signed(exp) < $signed(EXP_LOW)) begin
        pack_value = {SLV_ST_VAL_W{1'b0}};
      end else begin
        pack_value = {exp[SLV_NREC_EXP_W-1:0], mant};
      end
    end
  endfunction

  // sequence: 64 entries of 32 cycles, allocation major
  reg                          fm_busy_q;
  reg                          fm_set_q;
  reg [SLV_ST_FORM_CNT_W-1:0]  fm_cnt_q;
  wire [          STEP_W-1:0]  fm_step;
  wire [SLV_ST_SET_ENTRY_AW-1:0] fm_entry;
  wire [       LAYER_W-1:0]    fm_layer;

  assign fm_step = fm_cnt_q[STEP_W-1:0];
  assign fm_entry = fm_cnt_q[SLV_ST_FORM_CNT_W-1:STEP_W];
  assign fm_layer = fm_entry[LAYER_W-1:0];
  assign pg_alloc = fm_entry[SLV_ST_SET_ENTRY_AW-1:LAYER_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fm_busy_q <= 1'b0;
      fm_set_q  <= 1'b0;
      fm_cnt_q  <= {SLV_ST_FORM_CNT_W{1'b0}};
    end else if (fm_busy_q) begin
      fm_cnt_q <= fm_cnt_q + 1'b1;
      if (fm_cnt_q == CNT_LAST) begin
        fm_busy_q <= 1'b0;
      end
    end else if (form_go) begin
      fm_busy_q <= 1'b1;
      fm_set_q  <= form_go_set;
      fm_cnt_q  <= {SLV_ST_FORM_CNT_W{1'b0}};
    end
  end

  assign form_busy = fm_busy_q;
  assign form_set = fm_set_q;
  assign form_done = fm_busy_q & (fm_cnt_q == CNT_LAST);
  assign form_rd = fm_busy_q & (fm_step == STEP_READ);
  assign form_raddr = {fm_set_q, fm_entry};

  // fields of the entry's allocation
  wire [        INFO_W-1:0] fm_info;
  wire [  SLV_ST_CNT_W-1:0] fm_tiles;
  wire [  SLV_ST_CNT_W-1:0] fm_erased;
  wire [    SLV_NREC_W-1:0] fm_nrec;
  wire                      fm_on;

  assign fm_info = form_info[pg_alloc*INFO_W+:INFO_W];
  assign fm_tiles = form_tiles[pg_alloc*SLV_ST_CNT_W+:SLV_ST_CNT_W];
  assign fm_erased = form_erased[pg_alloc*SLV_ST_CNT_W+:SLV_ST_CNT_W];
  assign fm_nrec = form_nrec[pg_alloc*SLV_NREC_W+:SLV_NREC_W];
  assign fm_on = fm_info[INFO_VALID_LSB] & ({1'b0, fm_layer} < fm_info[INFO_LAYERS_LSB+:SLV_LAYERS_W])
      & (fm_tiles != {SLV_ST_CNT_W{1'b0}});

  // both quotients start on the read data
  wire                        fm_div_go;
  wire [SLV_NREC_MANT_W-1:0]  fm_q_mant;
  wire [         DEXP_W-1:0]  fm_q_exp;
  wire [SLV_NREC_MANT_W-1:0]  fm_e_mant;
  wire [         DEXP_W-1:0]  fm_e_exp;
  wire [       SLV_ST_R2_W-1:0] fm_r2;
  wire [     SLV_ST_RACC_W-1:0] fm_res;
  wire [     SLV_ST_SACC_W-1:0] fm_sig;
  reg  [     SLV_NREC_W-1:0]  fm_nrec_q;
  reg                         fm_r2_zero_q;
  reg                         fm_res_zero_q;
  reg                         fm_sig_zero_q;

  assign fm_div_go = fm_busy_q & (fm_step == STEP_DIV);
  assign fm_r2 = form_rdata[SLV_ST_R2_LSB+:SLV_ST_R2_W];
  assign fm_res = form_rdata[SLV_ST_RACC_LSB+:SLV_ST_RACC_W];
  assign fm_sig = form_rdata[SLV_ST_SACC_LSB+:SLV_ST_SACC_W];

  slv_stats_div u_div_sinr (
      .clk      (clk),
      .rst_n    (rst_n),
      .div_start(fm_div_go),
      .div_num  ({{(SLV_ST_DIV_W - SLV_ST_R2_W) {1'b0}}, fm_r2}),
      .div_den  ({{(SLV_ST_DIV_W - SLV_ST_CNT_W) {1'b0}}, fm_tiles}),
      .div_mant (fm_q_mant),
      .div_exp  (fm_q_exp)
  );

  slv_stats_div u_div_evm (
      .clk      (clk),
      .rst_n    (rst_n),
      .div_start(fm_div_go),
      .div_num  ({{(SLV_ST_DIV_W - SLV_ST_RACC_W) {1'b0}}, fm_res}),
      .div_den  ({{(SLV_ST_DIV_W - SLV_ST_SACC_W) {1'b0}}, fm_sig}),
      .div_mant (fm_e_mant),
      .div_exp  (fm_e_exp)
  );

  always @(posedge clk) begin
    if (fm_div_go) begin
      fm_nrec_q     <= fm_nrec;
      fm_r2_zero_q  <= fm_r2 == {SLV_ST_R2_W{1'b0}};
      fm_res_zero_q <= fm_res == {SLV_ST_RACC_W{1'b0}};
      fm_sig_zero_q <= fm_sig == {SLV_ST_SACC_W{1'b0}};
    end
  end

  // sinr: noise reciprocal product, normalization, exponent
  reg  [SLV_NREC_MANT_W-1:0]  fm_q_mant_q;
  reg  [ PART_W-1:0]          fm_part_lo_q;
  reg  [ PART_W-1:0]          fm_part_hi_q;
  reg  [          PROD_W-1:0] fm_prod_q;
  reg  [          PPOS_W-1:0] fm_prod_pos_q;
  reg  [SLV_NREC_MANT_W-1:0]  fm_sinr_mant_q;
  reg  [SLV_ST_VAL_W-1:0]     fm_sinr_q;
  reg  [SLV_ST_VAL_W-1:0]     fm_evm_q;
  wire [          PPOS_W-1:0] fm_prod_pos;
  // the low half is truncated
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          PROD_W-1:0] fm_prod_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [          SEXP_W-1:0] fm_sinr_exp;
  wire [          SEXP_W-1:0] fm_evm_exp;

  assign fm_prod_pos = lead_one(fm_prod_q);
  assign fm_prod_norm = fm_prod_q << (PROD_W - 1 - fm_prod_pos);
  assign fm_sinr_exp = {{(SEXP_W - DEXP_W) {fm_q_exp[DEXP_W-1]}}, fm_q_exp}
      + {{(SEXP_W - SLV_NREC_EXP_W) {fm_nrec_q[SLV_NREC_W-1]}}, fm_nrec_q[SLV_NREC_MANT_W+:SLV_NREC_EXP_W]}
      + {{(SEXP_W - PPOS_W) {1'b0}}, fm_prod_pos_q} - SINR_EXP_BIAS;
  assign fm_evm_exp = {{(SEXP_W - DEXP_W) {fm_e_exp[DEXP_W-1]}}, fm_e_exp};

  always @(posedge clk) begin
    if (fm_busy_q && fm_step == STEP_MANT) begin
      fm_q_mant_q <= fm_q_mant;
      if (!fm_on || fm_res_zero_q) begin
        fm_evm_q <= {SLV_ST_VAL_W{1'b0}};
      end else if (fm_sig_zero_q) begin
        fm_evm_q <= SLV_ST_VAL_SAT;
      end else begin
        fm_evm_q <= pack_value(fm_e_mant, fm_evm_exp);
      end
    end
    // the product in two 16 x 8 halves
    if (fm_busy_q && fm_step == STEP_PART) begin
      fm_part_lo_q <= fm_q_mant_q * fm_nrec_q[0+:HALF_W];
      fm_part_hi_q <= fm_q_mant_q * fm_nrec_q[HALF_W+:HALF_W];
    end
    if (fm_busy_q && fm_step == STEP_PROD) begin
      fm_prod_q <= {{HALF_W{1'b0}}, fm_part_lo_q} + {fm_part_hi_q, {HALF_W{1'b0}}};
    end
    if (fm_busy_q && fm_step == STEP_NORM) begin
      fm_prod_pos_q  <= fm_prod_pos;
      fm_sinr_mant_q <= fm_prod_norm[PROD_W-1-:SLV_NREC_MANT_W];
    end
    if (fm_busy_q && fm_step == STEP_EXP) begin
      if (!fm_on || fm_r2_zero_q || fm_sinr_mant_q == {SLV_NREC_MANT_W{1'b0}}) begin
        fm_sinr_q <= {SLV_ST_VAL_W{1'b0}};
      end else begin
        fm_sinr_q <= pack_value(fm_sinr_mant_q, fm_sinr_exp);
      end
    end
  end

  // page words
  always @(*) begin
    pg_we   = 1'b0;
    pg_word = WORD_HEAD;
    pg_data = {SLV_APB_DW{1'b0}};
    if (fm_busy_q) begin
      case (fm_step)
        STEP_WR_SINR: begin
          pg_we   = 1'b1;
          pg_word = WORD_SINR + {2'b00, fm_layer};
          pg_data = {{(SLV_APB_DW - SLV_ST_VAL_W) {1'b0}}, fm_sinr_q};
        end
        STEP_WR_EVM: begin
          pg_we   = 1'b1;
          pg_word = WORD_EVM + {2'b00, fm_layer};
          pg_data = {{(SLV_APB_DW - SLV_ST_VAL_W) {1'b0}}, fm_evm_q};
        end
        STEP_WR_HEAD: begin
          pg_we   = fm_layer == {LAYER_W{1'b0}};
          pg_word = WORD_HEAD;
          if (fm_info[INFO_VALID_LSB]) begin
            pg_data[SLV_SP0_RNTI_LSB+:SLV_RNTI_W]     = fm_info[INFO_RNTI_LSB+:SLV_RNTI_W];
            pg_data[SLV_SP0_LAYERS_LSB+:SLV_LAYERS_W] = fm_info[INFO_LAYERS_LSB+:SLV_LAYERS_W];
            pg_data[SLV_SP0_VALID]                    = 1'b1;
          end
        end
        STEP_WR_COUNT: begin
          pg_we   = fm_layer == {LAYER_W{1'b0}};
          pg_word = WORD_COUNT;
          if (fm_info[INFO_VALID_LSB]) begin
            pg_data[SLV_SP1_TILES_LSB+:SLV_ST_CNT_W]  = fm_tiles;
            pg_data[SLV_SP1_ERASED_LSB+:SLV_ST_CNT_W] = fm_erased;
          end
        end
        default: begin
          pg_we = 1'b0;
        end
      endcase
    end
  end

endmodule
