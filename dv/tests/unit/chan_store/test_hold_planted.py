"""Planted faults of the commit hold on copies of rtl/, each of which a bound checker must stop."""

import pytest

from common.planted import first_failures, run_planted

CHAN_STORE_TEST = "tests/unit/chan_store/test_chan_store.py::test_chan_store"
TIMING_TEST = "tests/unit/timing/test_timing.py::test_timing"

# name: source under rtl/, its line, the faulty line, the test that runs it, and the checker
# assertion that must fail in the first cycle in which any assertion fails
PLANTED = {
    "beat_taken_while_due": (
        "front/slv_chan_store.v", "wire cs_open = port_en && !tm_commit_due && !tm_wr_retag && !cs_wait;",
        "wire cs_open = port_en && !tm_wr_retag && !cs_wait;",
        CHAN_STORE_TEST, "u_chan_store_chk.a_due_no_beat"),
    "hold_by_slot_tag_alone": (
        "front/slv_chan_store.v",
        "assign cs_irc_hold = irc_whole && !cs_claim_lost_q && (irc_drain_slot == tm_wr_slot);",
        "assign cs_irc_hold = irc_whole && (irc_drain_slot == tm_wr_slot);",
        CHAN_STORE_TEST, "u_chan_store_chk.a_commit_due"),
    "drained_prb_written_after_retag": (
        "front/slv_chan_store.v", "wire cs_claim_lost = irc_whole && cs_claim_lost_q;",
        "wire cs_claim_lost = 1'b0;",
        CHAN_STORE_TEST, "u_chan_store_chk.a_ws_write_claimed"),
    "whole_prb_never_written": (
        "front/slv_chan_store.v", "wire cs_claim_lost = irc_whole && cs_claim_lost_q;",
        "wire cs_claim_lost = irc_whole;",
        CHAN_STORE_TEST, "u_chan_store_chk.a_ws_write_kept"),
    "cut_closes_into_full_drain": (
        "front/slv_irc.v", "wire irc_close_cut = irc_in_valid && irc_cut && !irc_drain_q;",
        "wire irc_close_cut = irc_in_valid && irc_cut;",
        "tests/unit/irc/test_irc.py::test_irc[framing_sop_in_covariance_run]", "u_irc_chk.a_close_drain_free"),
    "due_in_capture_cycle": (
        "front/slv_timing.v", "assign tm_commit_due = tm_due_now;",
        "assign tm_commit_due = tm_pend_valid_q && ing_commit_ok;",
        TIMING_TEST, "u_timing_chk.a_due_when_allowed"),
    "commit_ignores_hold": (
        "front/slv_timing.v", "assign tm_commit_now = tm_due_now && !cs_irc_hold;",
        "assign tm_commit_now = tm_due_now;",
        TIMING_TEST, "u_timing_chk.a_commit_when_allowed"),
}

# The guard of the channel stream (tready low while the commit is due) implies the handshake form, and the
# simulator names only one failure, so the copy's guard loses its due term for that fault.
CHECKER_EDITS = {
    "beat_taken_while_due": (
        "checkers/slv_chan_store_chk.sv", "!port_en || tm_commit_due || tm_wr_retag |-> !s_ch_tready);",
        "!port_en || tm_wr_retag |-> !s_ch_tready);"),
}

@pytest.mark.parametrize("name", list(PLANTED))
def test_hold_planted(name):
    source, line, fault, test, assertion = PLANTED[name]
    faults = [(source, line, fault)] + ([CHECKER_EDITS[name]] if name in CHECKER_EDITS else [])
    output = run_planted(name, faults, test)
    failed = first_failures(output)
    assert failed, f"{name}: {test} fails without an assertion"
    assert any(text.endswith(f".{assertion}:") or text.endswith(f".{assertion}") for text in failed), \
        f"{name}: {assertion} is not among the first failed assertions {failed}"
