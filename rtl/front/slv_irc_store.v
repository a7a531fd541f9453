module slv_irc_store (
    clk,
    rst_n,
    ws_act_bank,
    ws_wr_bank,
    ws_swap,
    ws_retag,
    ws_wr_en,
    ws_wr_prb,
    ws_wr_entry,
    ws_clr_en,
    ws_clr_prb,
    ws_rd_en,
    ws_rd_prb,
    ws_rd_entry,
    ws_rd_valid
);

  // the shared parameter files are larger than this unit needs
  /* verilator lint_off UNUSEDPARAM */
  `include "slv_params.vh"
  `include "slv_irc.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [SLV_BANK_W-1:0] ws_act_bank;
  input wire [SLV_BANK_W-1:0] ws_wr_bank;
  input wire ws_swap;
  input wire ws_retag;
  input wire ws_wr_en;
  input wire [SLV_WS_AW-1:0] ws_wr_prb;
  input wire [SLV_WS_ENTRY_W-1:0] ws_wr_entry;
  input wire ws_clr_en;
  input wire [SLV_WS_AW-1:0] ws_clr_prb;
  input wire ws_rd_en;
  input wire [SLV_WS_AW-1:0] ws_rd_prb;
  output wire [SLV_WS_ENTRY_W-1:0] ws_rd_entry;
  output reg ws_rd_valid;

  localparam NUM_DEPTH = 2;
  localparam NUM_COL = 2;
  localparam MACRO_DEPTH = 256;
  localparam MACRO_AW = 8;
  localparam MACRO_W = 256;
  localparam ROW_W = NUM_COL * MACRO_W;
  localparam NUM_MACRO = SLV_NUM_BANK * NUM_DEPTH * NUM_COL;
  localparam PRB_SPACE = 1 << SLV_WS_AW;
  localparam SEL_W = SLV_BANK_W + 1;

  // bank roles come from the channel store, the read in a swap cycle already sees the write
  // bank that becomes active
  wire [SLV_BANK_W-1:0] ws_rd_bank = ws_swap ? ws_wr_bank : ws_act_bank;

  // bank clears, the swap clears the old active bank and the retag the write bank
  reg [SLV_NUM_BANK-1:0] ws_clear;
  integer bank_idx;

  always @(*) begin
    for (bank_idx = 0; bank_idx < SLV_NUM_BANK; bank_idx = bank_idx + 1) begin
      ws_clear[bank_idx] = (ws_swap && ws_act_bank == bank_idx[SLV_BANK_W-1:0])
          || (ws_retag && ws_wr_bank == bank_idx[SLV_BANK_W-1:0]);
    end
  end

  // valid bits, a write wins over a clear of the same prb
  reg [SLV_NUM_PRB-1:0] ws_valid_q[0:SLV_NUM_BANK-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (bank_idx = 0; bank_idx < SLV_NUM_BANK; bank_idx = bank_idx + 1) begin
        ws_valid_q[bank_idx] <= {SLV_NUM_PRB{1'b0}};
      end
    end else begin
      for (bank_idx = 0; bank_idx < SLV_NUM_BANK; bank_idx = bank_idx + 1) begin
        if (ws_clear[bank_idx]) begin
          ws_valid_q[bank_idx] <= {SLV_NUM_PRB{1'b0}};
        end else if (bank_idx[SLV_BANK_W-1:0] == ws_wr_bank) begin
          if (ws_wr_en) begin
            ws_valid_q[bank_idx][ws_wr_prb] <= 1'b1;
          end
          if (ws_clr_en && !(ws_wr_en && ws_wr_prb == ws_clr_prb)) begin
            ws_valid_q[bank_idx][ws_clr_prb] <= 1'b0;
          end
        end
      end
    end
  end

  // valid bit of the read, prbs past 272 read as invalid
  wire [PRB_SPACE-1:0] ws_rd_bits = {{(PRB_SPACE - SLV_NUM_PRB) {1'b0}}, ws_valid_q[ws_rd_bank]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ws_rd_valid <= 1'b0;
    end else if (ws_rd_en) begin
      ws_rd_valid <= ws_rd_bits[ws_rd_prb];
    end
  end

  reg [SEL_W-1:0] ws_rd_sel_q;

  always @(posedge clk) begin
    if (ws_rd_en) begin
      ws_rd_sel_q <= {ws_rd_bank, ws_rd_prb[SLV_WS_AW-1]};
    end
  end

  // macros, index (bank * 2 + depth) * 2 + column
  wire [      ROW_W-1:0] ws_wr_row = {{(ROW_W - SLV_WS_ENTRY_W) {1'b0}}, ws_wr_entry};
  wire [NUM_MACRO*MACRO_W-1:0] ws_rdata;

  genvar macro_idx;
  generate
    for (macro_idx = 0; macro_idx < NUM_MACRO; macro_idx = macro_idx + 1) begin : g_macro
      localparam integer MACRO_COL = macro_idx % NUM_COL;
      localparam integer MACRO_DEPTH_SEL = (macro_idx / NUM_COL) % NUM_DEPTH;
      localparam integer MACRO_BANK = macro_idx / (NUM_COL * NUM_DEPTH);

      wire ws_rd_hit = ws_rd_en && (ws_rd_bank == MACRO_BANK[SLV_BANK_W-1:0])
          && (ws_rd_prb[SLV_WS_AW-1] == MACRO_DEPTH_SEL[0]);
      wire ws_wr_hit = ws_wr_en && (ws_wr_bank == MACRO_BANK[SLV_BANK_W-1:0])
          && (ws_wr_prb[SLV_WS_AW-1] == MACRO_DEPTH_SEL[0]);

      slv_ram_sp #(
          .DEPTH(MACRO_DEPTH),
          .WIDTH(MACRO_W),
          .AW   (MACRO_AW)
      ) u_ram (
          .clk  (clk),
          .ce   (ws_rd_hit || ws_wr_hit),
          .we   (ws_wr_hit),
          .addr (ws_wr_hit ? ws_wr_prb[MACRO_AW-1:0] : ws_rd_prb[MACRO_AW-1:0]),
          .wdata(ws_wr_row[MACRO_COL*MACRO_W+:MACRO_W]),
          .rdata(ws_rdata[macro_idx*MACRO_W+:MACRO_W])
      );
    end
  endgenerate

  // the upper column holds only the entry's top bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ROW_W-1:0] ws_rd_row = ws_rdata[ws_rd_sel_q*ROW_W+:ROW_W];
  /* verilator lint_on UNUSEDSIGNAL */

  assign ws_rd_entry = ws_rd_row[SLV_WS_ENTRY_W-1:0];

endmodule
