module slv_irc_chk (
    clk,
    rst_n,
    irc_in_valid,
    irc_in_ready,
    irc_in_data,
    irc_in_user,
    irc_in_last,
    irc_abandon,
    irc_out_valid,
    irc_out_ready,
    irc_out_data,
    irc_out_user,
    irc_out_last,
    irc_out_keep,
    ws_wr_en,
    ws_wr_prb,
    ws_clr_en,
    ws_clr_prb,
    irc_ev_floor,
    irc_ev_misplaced,
    irc_pass,
    irc_drain_q,
    irc_rec_bad_q,
    irc_rec_over_q,
    irc_emit_q,
    irc_emit_done,
    irc_close,
    irc_close_bad,
    irc_acc_tile,
    irc_plain_beat,
    irc_beats_q,
    irc_free_q,
    irc_eng_start,
    irc_eng_busy,
    irc_eng_pend_q,
    irc_eng_q,
    irc_taken_q,
    irc_cov_q,
    irc_issue_fire,
    irc_wcol_valid,
    irc_entry_q,
    irc_open
);

  // the shared parameter files are larger than this checker needs
  /* verilator lint_off UNUSEDPARAM */
  `include "slv_params.vh"
  `include "slv_axis.vh"
  `include "slv_irc.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BEAT_W = 4;
  localparam PRB_BEATS = SLV_TILES_PER_PRB * SLV_NUM_ANT;
  localparam BUDGET_W = 8;

  input wire clk;
  input wire rst_n;
  input wire irc_in_valid;
  input wire irc_in_ready;
  input wire [SLV_AXIS_W-1:0] irc_in_data;
  input wire [SLV_CH_USER_W-1:0] irc_in_user;
  input wire irc_in_last;
  input wire irc_abandon;
  input wire irc_out_valid;
  input wire irc_out_ready;
  input wire [SLV_AXIS_W-1:0] irc_out_data;
  input wire [SLV_CH_USER_W-1:0] irc_out_user;
  input wire irc_out_last;
  input wire irc_out_keep;
  input wire ws_wr_en;
  input wire [SLV_WS_AW-1:0] ws_wr_prb;
  input wire ws_clr_en;
  input wire [SLV_WS_AW-1:0] ws_clr_prb;
  input wire irc_ev_floor;
  input wire irc_ev_misplaced;
  input wire irc_pass;
  input wire irc_drain_q;
  input wire irc_rec_bad_q;
  input wire irc_rec_over_q;
  input wire [BEAT_W-1:0] irc_emit_q;
  input wire irc_emit_done;
  input wire irc_close;
  input wire irc_close_bad;
  input wire irc_acc_tile;
  input wire irc_plain_beat;
  input wire [BEAT_W-1:0] irc_beats_q;
  input wire [SLV_TILES_PER_PRB-1:0] irc_free_q;
  input wire irc_eng_start;
  input wire irc_eng_busy;
  input wire irc_eng_pend_q;
  input wire irc_eng_q;
  input wire irc_taken_q;
  input wire [SLV_COV_FLAT_W-1:0] irc_cov_q;
  input wire irc_issue_fire;
  input wire irc_wcol_valid;
  input wire [SLV_WS_ENTRY_W-1:0] irc_entry_q;
  input wire irc_open;

  // checks start one edge after the first reset ends
  wire chk_armed;
  wire chk_released;

  slv_chk_arm u_arm (
      .clk     (clk),
      .rst_n   (rst_n),
      .armed   (chk_armed),
      .released(chk_released)
  );

  // the admission may withdraw an offered beat when its slot judgement changes, and a plain
  // beat leaves as it came, so only the beats that the unit emits itself are held
  a_out_hold :
  assert property (@(posedge clk) disable iff (!chk_released)
      irc_drain_q && irc_out_valid && !irc_out_ready |=> irc_out_valid && $stable(
      irc_out_data
  ) && $stable(
      irc_out_user
  ) && $stable(
      irc_out_last
  ) && $stable(
      irc_out_keep
  ));

  // from the second edge in reset the unit emits and writes nothing of its own. Plain beats
  // follow the upstream, which holds them off in reset.
  a_reset_quiet :
  assert property (@(posedge clk) chk_armed && !rst_n |-> !irc_drain_q && !ws_wr_en);

  // plain beats pass in the same cycle, unchanged, once no irc prb is pending
  a_pass_through :
  assert property (@(posedge clk) disable iff (!chk_released)
      irc_in_valid && irc_pass && !irc_drain_q |-> irc_out_valid && irc_out_keep
      && irc_out_data == irc_in_data && irc_out_user == irc_in_user && irc_out_last == irc_in_last
      && irc_in_ready == irc_out_ready);

  a_pass_waits :
  assert property (@(posedge clk) disable iff (!chk_released) irc_drain_q && irc_pass |-> !irc_in_ready);

  // irc output beats never carry the covariance flag
  a_out_no_cov :
  assert property (@(posedge clk) disable iff (!chk_released)
      irc_drain_q && irc_out_valid |-> !irc_out_user[SLV_CU_COV_LSB]);

  // a prb's twelve beats are all kept or all dropped
  a_keep_whole :
  assert property (@(posedge clk) disable iff (!chk_released)
      irc_drain_q && irc_out_valid |-> irc_out_keep == !irc_rec_bad_q);

  // hold cycles of irc beats per prb, without the cycles where the output is stalled. A plain
  // beat that waits for an irc packet's last prb to leave is not counted.
  reg [BUDGET_W-1:0] chk_hold_q;
  wire chk_hold = irc_in_valid && !irc_pass && !irc_in_ready && !(irc_out_valid && !irc_out_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_hold_q <= {BUDGET_W{1'b0}};
    end else if (irc_close) begin
      chk_hold_q <= {BUDGET_W{1'b0}};
    end else if (chk_hold && chk_hold_q != {BUDGET_W{1'b1}}) begin
      chk_hold_q <= chk_hold_q + 1'b1;
    end
  end

  a_prb_budget :
  assert property (@(posedge clk) disable iff (!chk_released) chk_hold_q <= SLV_IRC_PRB_CYCLES);

  // store writes, one per good prb in range with its last beat
  a_write_with_prb :
  assert property (@(posedge clk) disable iff (!chk_released)
      ws_wr_en |-> irc_emit_done && !irc_rec_bad_q && !irc_rec_over_q);

  a_write_every_prb :
  assert property (@(posedge clk) disable iff (!chk_released)
      irc_emit_done && !irc_rec_bad_q && !irc_rec_over_q |-> ws_wr_en);

  a_write_range :
  assert property (@(posedge clk) disable iff (!chk_released) ws_wr_en |-> ws_wr_prb < SLV_NUM_PRB);

  // clears come from plain packets only, and every plain packet clears its first prb
  a_clear_plain :
  assert property (@(posedge clk) disable iff (!chk_released) ws_clr_en |-> irc_plain_beat);

  a_clear_first :
  assert property (@(posedge clk) disable iff (!chk_released)
      irc_plain_beat && irc_in_user[SLV_CU_SOP_LSB]
      && irc_in_user[SLV_CU_TILE_LSB+:SLV_TILE_W] < SLV_NUM_TILE |-> ws_clr_en);

  a_clear_range :
  assert property (@(posedge clk) disable iff (!chk_released) ws_clr_en |-> ws_clr_prb < SLV_NUM_PRB);

  a_write_clear_apart :
  assert property (@(posedge clk) disable iff (!chk_released) !(ws_wr_en && ws_clr_en));

  // dropped prbs count once
  a_misplaced_once :
  assert property (@(posedge clk) disable iff (!chk_released) irc_ev_misplaced |-> $past(
      irc_close && irc_close_bad
  ));

  a_floor_busy :
  assert property (@(posedge clk) disable iff (!chk_released) irc_ev_floor |-> $past(irc_eng_busy));

  // tile beats go to free slots, the factorization starts only when its result register is free
  a_slot_free :
  assert property (@(posedge clk) disable iff (!chk_released)
      irc_acc_tile |-> irc_free_q[irc_beats_q[BEAT_W-1:2]]);

  a_start_free :
  assert property (@(posedge clk) disable iff (!chk_released)
      irc_eng_start |-> !irc_eng_busy && !irc_eng_pend_q);

  // The factorization places the covariance in the cycle after its start, which its own checker
  // states, so the register must not change at the end of the start cycle. A beat taken in the
  // next cycle lands after the read.
  a_cov_stable :
  assert property (@(posedge clk) disable iff (!chk_released) irc_eng_start |=> $stable(irc_cov_q));

  // a good prb has started the factorization, and its result stays reserved until it is taken
  a_good_started :
  assert property (@(posedge clk) disable iff (!chk_released) irc_close && !irc_close_bad |-> irc_eng_q);

  a_result_reserved :
  assert property (@(posedge clk) disable iff (!chk_released)
      irc_drain_q && !irc_rec_bad_q && !irc_taken_q |-> irc_eng_pend_q);

  // a dropped prb leaves without waiting for the factorization
  a_drop_offered :
  assert property (@(posedge clk) disable iff (!chk_released) irc_drain_q && irc_rec_bad_q |-> irc_out_valid);

  // w stays put while the column unit uses it
  a_w_stable :
  assert property (@(posedge clk) disable iff (!chk_released)
      irc_issue_fire || irc_wcol_valid |=> $stable(
      irc_entry_q
  ));

  // a prb abandoned at a commit is emitted dropped
  reg abandoned_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abandoned_q <= 1'b0;
    end else if (irc_close) begin
      abandoned_q <= 1'b0;
    end else if (irc_abandon && irc_open) begin
      abandoned_q <= 1'b1;
    end
  end

  a_abandon_dropped :
  assert property (@(posedge clk) disable iff (!chk_released) irc_close && abandoned_q |-> irc_close_bad);

  // a prb closes only into an empty drain, so at most one whole prb is inside the unit
  a_close_drain_free :
  assert property (@(posedge clk) disable iff (!chk_released) irc_close |-> !irc_drain_q);

  // a prb closes with at most twelve beats in the drain
  a_beats_range :
  assert property (@(posedge clk) disable iff (!chk_released) irc_beats_q < PRB_BEATS);

  a_emit_range :
  assert property (@(posedge clk) disable iff (!chk_released) irc_emit_q < PRB_BEATS);

endmodule

bind slv_irc slv_irc_chk u_irc_chk (.*);
