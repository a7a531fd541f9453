// disable iff samples the reset that the design uses asynchronously
/* verilator lint_off SYNCASYNCNET */
module slv_timing_chk (
    clk,
    rst_n,
    slot_strobe,
    symbol_strobe,
    host_slot_load,
    ing_commit_ok,
    cs_irc_hold,
    tm_capture,
    tm_commit,
    tm_commit_due,
    tm_pend_valid,
    tm_act_valid,
    tm_slot_next,
    tm_pend_slot,
    tm_strobe_seen,
    tm_wr_slot,
    tm_wr_retag,
    tm_ev_slot_skipped,
    tm_cycle,
    tm_cycle_ts,
    ing_ts_sym
);

  `include "slv_params.vh"
  `include "slv_events.vh"

  input wire clk;
  input wire rst_n;
  input wire slot_strobe;
  input wire symbol_strobe;
  input wire host_slot_load;
  input wire ing_commit_ok;
  input wire cs_irc_hold;
  input wire tm_capture;
  input wire tm_commit;
  input wire tm_commit_due;
  input wire tm_pend_valid;
  input wire tm_act_valid;
  input wire [SLV_SLOT_W-1:0] tm_slot_next;
  input wire [SLV_SLOT_W-1:0] tm_pend_slot;
  input wire [SLV_NUM_SYM-1:0] tm_strobe_seen;
  input wire [SLV_SLOT_W-1:0] tm_wr_slot;
  input wire tm_wr_retag;
  input wire tm_ev_slot_skipped;
  input wire [SLV_CYCLE_W-1:0] tm_cycle;
  input wire [SLV_CYCLE_W-1:0] tm_cycle_ts;
  input wire [SLV_SYM_W-1:0] ing_ts_sym;

  // checks arm at the first reset, because the state before it is random
  wire chk_armed_q;

  slv_chk_arm u_arm (
      .clk     (clk),
      .rst_n   (rst_n),
      .armed   (chk_armed_q),
      .released()
  );

  // input pulses
  a_slot_strobe_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) slot_strobe |=> !slot_strobe);

  a_symbol_strobe_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) symbol_strobe |=> !symbol_strobe);

  // capture and commit
  a_capture_after_strobe :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) slot_strobe |=> tm_capture);

  a_capture_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) tm_capture |=> !tm_capture);

  a_commit_not_with_capture :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) !(tm_commit && tm_capture));

  a_commit_needs_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) tm_commit |-> tm_pend_valid);

  a_due_when_allowed :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
      tm_commit_due == (tm_pend_valid && ing_commit_ok && !tm_capture));

  a_commit_when_allowed :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
      tm_commit == (tm_pend_valid && ing_commit_ok && !tm_capture && !cs_irc_hold));

  a_commit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) tm_commit |=> !tm_commit);

  a_commit_empties_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) tm_commit |=> !tm_pend_valid && tm_act_valid);

  a_pending_from_capture :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) $rose(
      tm_pend_valid
  ) |-> $past(
      tm_capture
  ));

  a_active_stays :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) !$fell(tm_act_valid));

  // events and strobe mask
  a_skip_only_at_capture :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
      tm_ev_slot_skipped == (tm_capture && tm_pend_valid));

  a_seen_full_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
      tm_pend_valid |-> tm_strobe_seen == {SLV_NUM_SYM{1'b1}});

  // channel bank tag
  a_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
      tm_wr_slot == (tm_pend_valid ? tm_pend_slot : tm_slot_next));

  a_retag_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) tm_wr_retag |=> !tm_wr_retag);

  a_tag_change_announced :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) $changed(
      tm_wr_slot
  ) && !$past(
      tm_commit
  ) |-> $past(
      tm_wr_retag
  ));

  a_load_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) host_slot_load |=> !host_slot_load);

  // cycle count and cycle stamps
  a_cycle_counts :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) $past(
      rst_n
  ) |-> tm_cycle == $past(
      tm_cycle
  ) + 1'b1);

  a_slot_cycle_stamp :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
      slot_strobe ##1 ing_ts_sym == {SLV_SYM_W{1'b0}} |-> tm_cycle_ts == $past(
      tm_cycle
  ));

  a_stamp_not_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
      ing_ts_sym < SLV_NUM_SYM && !slot_strobe && !symbol_strobe |=>
      $past(
      ing_ts_sym
  ) != ing_ts_sym || $stable(
      tm_cycle_ts
  ));

endmodule

bind slv_timing slv_timing_chk u_timing_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .slot_strobe       (slot_strobe),
    .symbol_strobe     (symbol_strobe),
    .host_slot_load    (host_slot_load),
    .ing_commit_ok     (ing_commit_ok),
    .cs_irc_hold       (cs_irc_hold),
    .tm_capture        (tm_capture),
    .tm_commit         (tm_commit),
    .tm_commit_due     (tm_commit_due),
    .tm_pend_valid     (tm_pend_valid),
    .tm_act_valid      (tm_act_valid),
    .tm_slot_next      (tm_slot_next),
    .tm_pend_slot      (tm_pend_slot),
    .tm_strobe_seen    (tm_strobe_seen),
    .tm_wr_slot        (tm_wr_slot),
    .tm_wr_retag       (tm_wr_retag),
    .tm_ev_slot_skipped(tm_ev_slot_skipped),
    .tm_cycle          (tm_cycle),
    .tm_cycle_ts       (tm_cycle_ts),
    .ing_ts_sym        (ing_ts_sym)
);
