"""Planted faults on copies of rtl/, each of which a bound checker of the covariance unit must stop."""

import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

import pytest

from common import slv_runner

DV = Path(__file__).resolve().parents[3]
RUN_LIMIT_S = 900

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


def plant(rtl_copy, source, line, fault):
    """Replace the one line of the source whose text is line, keeping its indent."""
    target = rtl_copy / source
    lines = target.read_text().splitlines(keepends=True)
    hits = [index for index, text in enumerate(lines) if text.strip() == line]
    assert len(hits) == 1, f"{source}: the line '{line}' is found {len(hits)} times, not once"
    text = lines[hits[0]]
    lines[hits[0]] = text[:len(text) - len(text.lstrip())] + fault + "\n"
    target.write_text("".join(lines))


@pytest.mark.parametrize("name", list(PLANTED))
def test_irc_planted(name):
    source, line, fault, test, assertion = PLANTED[name]
    work = slv_runner.build_root() / "planted" / name
    shutil.rmtree(work, ignore_errors=True)
    rtl_copy = work / "rtl"
    shutil.copytree(slv_runner.RTL, rtl_copy)
    plant(rtl_copy, source, line, fault)
    # the copy's runs count no coverage of their own
    env = dict(os.environ, SLV_RTL_DIR=str(rtl_copy), SLV_BUILD_DIR=str(work / "build"), SLV_COVERAGE="0")
    result = subprocess.run([sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", test], cwd=DV, env=env,
                            capture_output=True, text=True, timeout=RUN_LIMIT_S)
    output = result.stdout + result.stderr
    (work / "pytest.log").write_text(output)
    assert not re.search(r"^E\s+RuntimeError: SLV_BUILD_FAILED", output, re.MULTILINE), \
        f"{name}: the planted copy does not build, see {work / 'pytest.log'}"
    assert result.returncode != 0, f"{name}: {test} passes with the planted fault"
    failed = [text for text in output.splitlines() if "Assertion failed in" in text]
    assert failed, f"{name}: {test} fails without an assertion, see {work / 'pytest.log'}"
    assert f".{assertion}:" in failed[0], f"{name}: the first failed assertion is not {assertion}: {failed[0]}"
