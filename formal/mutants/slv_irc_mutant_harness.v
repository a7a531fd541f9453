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
    seen_pivot
);

  // the shared parameter files are larger than this harness needs
  /* verilator lint_off UNUSEDPARAM */
  `include "slv_params.vh"
  `include "slv_irc.vh"
  /* verilator lint_on UNUSEDPARAM */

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
  output wire [SLV_IRC_K_W+1:0] seen_k;
  output wire [SLV_IRC_ACC_W:0] seen_pivot;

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

  // the k write and the pivot read, each with the flag of the read, and the floor flag
  // in every cycle
  wire probe_k_write;
  wire probe_floor;
  wire [SLV_IRC_K_W-1:0] probe_k;
  wire [SLV_IRC_ACC_W-1:0] probe_pivot;

  assign seen_k = {probe_floor, probe_k_write ? {1'b1, probe_k} : {(SLV_IRC_K_W + 1) {1'b0}}};
  assign seen_pivot = probe_k_write ? {1'b1, probe_pivot} : {(SLV_IRC_ACC_W + 1) {1'b0}};

endmodule
