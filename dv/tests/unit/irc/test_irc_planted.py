"""Planted faults on copies of rtl/, each of which a bound checker of the covariance unit must stop."""

import pytest

from common.planted import failed_assertions, run_planted

# name: source under rtl/, its line, the faulty line, the test that runs it, and the checker
# instance and assertion that must stop that test first
PLANTED = {
    "covariance_written_at_start": (
        "front/slv_irc.v", "if (irc_acc_cov) begin", "if (irc_acc_cov || irc_eng_start) begin",
        "tests/unit/irc/test_irc.py::test_irc[prb_cycle_budget]", "u_irc_chk.a_cov_stable"),
    "dropped_prb_waits_for_engine": (
        "front/slv_irc.v", "wire irc_go = irc_drain_q && (irc_taken_q || irc_rec_bad_q);",
        "wire irc_go = irc_drain_q && (irc_taken_q || irc_rec_bad_q && !irc_eng_busy);",
        "tests/unit/irc/test_irc.py::test_irc[drop_after_start_budget]", "u_irc_chk.a_drop_offered"),
    "engine_third_load_cycle": (
        "front/slv_irc_chol.v", "chol_load_q      <= (chol_load_step_q != LOAD_ADD);",
        "chol_load_q      <= (chol_load_step_q != 2'd2);",
        "tests/unit/irc/test_irc_chol.py::test_irc_chol[engine_any_input]", "u_irc_chol_chk.a_busy_cycles"),
    "rsqrt_valid_skips_a_stage": (
        "front/slv_irc_rsqrt.v", "rsqrt_valid_s4 <= rsqrt_valid_s3;", "rsqrt_valid_s4 <= rsqrt_valid_s2;",
        "tests/unit/irc/test_irc_chol.py::test_irc_chol[engine_any_input]", "u_irc_rsqrt_chk.a_y_from_pivot"),
    "column_valid_skips_a_stage": (
        "front/slv_irc_wcol.v", "wcol_valid_s2  <= wcol_valid_s1;", "wcol_valid_s2  <= wcol_in_valid;",
        "tests/unit/irc/test_irc.py::test_irc[prb_cycle_budget]", "u_irc_wcol_chk.a_out_from_in"),
    "whitening_valid_set_in_reset": (
        "front/slv_irc_whiten.v", "wh_valid_b <= 1'b0;", "wh_valid_b <= 1'b1;",
        "tests/unit/irc_whiten/test_irc_whiten.py::test_irc_whiten", "u_irc_whiten_chk.a_reset_idle"),
}


@pytest.mark.parametrize("name", list(PLANTED))
def test_irc_planted(name):
    source, line, fault, test, assertion = PLANTED[name]
    output = run_planted(name, [(source, line, fault)], test)
    failed = failed_assertions(output)
    assert failed, f"{name}: {test} fails without an assertion"
    assert f".{assertion}:" in failed[0], f"{name}: the first failed assertion is not {assertion}: {failed[0]}"
