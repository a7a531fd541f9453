// The probes are left undriven here. The proof script connects them to the unit's own
// nets after the design is flattened.
module slv_irc_chol_harness (
    clk,
    rst_n,
    chol_start,
    chol_cov,
    chol_cexp,
    chol_nvar,
    chol_load_en,
    chol_load_shift,
    chol_busy,
    chol_wm,
    chol_wexp,
    chol_floor,
    seen_k,
    seen_y
);

  // the shared parameter files are larger than this harness needs
  /* verilator lint_off UNUSEDPARAM */
  `include "slv_params.vh"
  `include "slv_irc.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam K_W = 6;
  localparam Y_W = 19;

  input wire clk;
  input wire rst_n;
  input wire chol_start;
  input wire [SLV_COV_FLAT_W-1:0] chol_cov;
  input wire [SLV_CEXP_W-1:0] chol_cexp;
  input wire [SLV_NVAR_W-1:0] chol_nvar;
  input wire chol_load_en;
  input wire [SLV_IRC_LOAD_SHIFT_W-1:0] chol_load_shift;
  output wire chol_busy;
  output wire [SLV_WM_FLAT_W-1:0] chol_wm;
  output wire [SLV_WEXP_W-1:0] chol_wexp;
  output wire chol_floor;
  output wire [K_W+1:0] seen_k;
  output wire [Y_W+2:0] seen_y;

  wire start_rst_n;

  slv_reset_start u_start (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_rst_n(start_rst_n)
  );

  slv_irc_chol u_chol (
      .clk            (clk),
      .rst_n          (start_rst_n),
      .chol_start     (chol_start),
      .chol_cov       (chol_cov),
      .chol_cexp      (chol_cexp),
      .chol_nvar      (chol_nvar),
      .chol_load_en   (chol_load_en),
      .chol_load_shift(chol_load_shift),
      .chol_busy      (chol_busy),
      .chol_wm        (chol_wm),
      .chol_wexp      (chol_wexp),
      .chol_floor     (chol_floor)
  );

  // reciprocal square root results as the unit stores them, each with its write flag,
  // and the floor flag, which is registered from the k write
  wire probe_k_write;
  wire probe_floor;
  wire [K_W-1:0] probe_k;
  wire probe_y_write;
  wire [1:0] probe_y_row;
  wire [Y_W-1:0] probe_y;

  assign seen_k = probe_k_write ? {1'b1, probe_floor, probe_k} : {(K_W + 2) {1'b0}};
  assign seen_y = probe_y_write ? {1'b1, probe_y_row, probe_y} : {(Y_W + 3) {1'b0}};

endmodule
