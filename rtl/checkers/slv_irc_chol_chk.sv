module slv_irc_chol_chk (
    clk,
    rst_n,
    chol_start,
    chol_busy,
    chol_load_q,
    chol_acc_place,
    chol_acc_load,
    chol_run,
    chol_wm,
    chol_wexp,
    chol_floor,
    chol_cu_valid_s1,
    chol_cu_valid_s2,
    chol_cu_dvalid_s3,
    chol_rs_valid_s6
);

  // the shared parameter files are larger than this checker needs
  /* verilator lint_off UNUSEDPARAM */
  `include "slv_params.vh"
  `include "slv_irc.vh"
  /* verilator lint_on UNUSEDPARAM */

  // busy cycles after the start cycle: two load cycles and the 51 steps of the schedule
  localparam BUSY_CYCLES = 53;

  input wire clk;
  input wire rst_n;
  input wire chol_start;
  input wire chol_busy;
  input wire chol_load_q;
  input wire chol_acc_place;
  input wire chol_acc_load;
  input wire chol_run;
  input wire [SLV_WM_FLAT_W-1:0] chol_wm;
  input wire [SLV_WEXP_W-1:0] chol_wexp;
  input wire chol_floor;
  input wire chol_cu_valid_s1;
  input wire chol_cu_valid_s2;
  input wire chol_cu_dvalid_s3;
  input wire chol_rs_valid_s6;

  // checks start one edge after the first reset ends
  wire chk_armed;
  wire chk_released;

  slv_chk_arm u_arm (
      .clk     (clk),
      .rst_n   (rst_n),
      .armed   (chk_armed),
      .released(chk_released)
  );

  // reset leaves the engine and its pipelines idle
  a_reset_idle :
  assert property (@(posedge clk) chk_armed && !rst_n |-> !chol_busy && !chol_load_q
      && !chol_cu_valid_s1 && !chol_cu_valid_s2 && !chol_cu_dvalid_s3 && !chol_rs_valid_s6
      && !chol_floor);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!chk_released) chol_start |-> !chol_busy);

  // The covariance is placed in the cycle after the start, so the caller must hold it until the
  // end of that cycle. The covariance unit's checker states this of its register.
  a_place_after_start :
  assert property (@(posedge clk) disable iff (!chk_released) chol_start |=> chol_acc_place);

  a_load_after_place :
  assert property (@(posedge clk) disable iff (!chk_released) chol_acc_place |=> chol_acc_load);

  a_load_only_busy :
  assert property (@(posedge clk) disable iff (!chk_released)
      chol_acc_place || chol_acc_load || chol_run |-> chol_busy);

  // result latency
  a_busy_cycles :
  assert property (@(posedge clk) disable iff (!chk_released)
      chol_start |=> chol_busy [* BUSY_CYCLES] ##1 !chol_busy);

  // w and e hold from the end of a factorization to the next start
  a_result_holds :
  assert property (@(posedge clk) disable iff (!chk_released) !chol_busy && !chol_start |=> $stable(
      chol_wm
  ) && $stable(
      chol_wexp
  ));

  a_floor_busy :
  assert property (@(posedge clk) disable iff (!chk_released) chol_floor |-> chol_busy);

  // The diagonal of v is limited to its largest positive code, so every diagonal entry of w is
  // nonnegative.
  genvar diag_idx;
  generate
    for (diag_idx = 0; diag_idx < SLV_MAT_DIAG; diag_idx = diag_idx + 1) begin : g_diag
      a_diag_sign :
      assert property (@(posedge clk) disable iff (!chk_released) $fell(
          chol_busy
      ) |-> !chol_wm[diag_idx*SLV_WM_W+SLV_WM_W-1]);
    end
  endgenerate

endmodule

bind slv_irc_chol slv_irc_chol_chk u_irc_chol_chk (.*);
