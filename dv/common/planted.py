"""Planted faults on copies of rtl/: one line replaced, and a named test run on the copy."""

import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

from common import slv_runner

DV = Path(__file__).resolve().parents[1]
RUN_LIMIT_S = 900

FAILED_LINE = re.compile(r"^\[(\d+)\].*Assertion failed in (\S+)")


def plant(rtl_copy, source, line, fault):
    """Replace the one line of the source whose text is line, white space aside, keeping its indent."""
    target = rtl_copy / source
    lines = target.read_text().splitlines(keepends=True)
    wanted = " ".join(line.split())
    hits = [index for index, text in enumerate(lines) if " ".join(text.split()) == wanted]
    assert len(hits) == 1, f"{source}: the line '{line}' is found {len(hits)} times, not once"
    text = lines[hits[0]]
    lines[hits[0]] = text[:len(text) - len(text.lstrip())] + fault + "\n"
    target.write_text("".join(lines))


def run_planted(name, faults, test):
    """Copy rtl/, plant every (source, line, fault) of faults and run test on the copy.

    Fails unless the copy builds and the test fails. Returns the test's output.
    """
    work = slv_runner.build_root() / "planted" / name
    shutil.rmtree(work, ignore_errors=True)
    rtl_copy = work / "rtl"
    shutil.copytree(slv_runner.RTL, rtl_copy)
    for fault in faults:
        plant(rtl_copy, *fault)
    # the copy's runs count no coverage of their own
    env = dict(os.environ, SLV_RTL_DIR=str(rtl_copy), SLV_BUILD_DIR=str(work / "build"), SLV_COVERAGE="0")
    result = subprocess.run([sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", test], cwd=DV, env=env,
                            capture_output=True, text=True, timeout=RUN_LIMIT_S)
    output = result.stdout + result.stderr
    (work / "pytest.log").write_text(output)
    assert not re.search(r"^E\s+RuntimeError: SLV_BUILD_FAILED", output, re.MULTILINE), \
        f"{name}: the planted copy does not build, see {work / 'pytest.log'}"
    assert result.returncode != 0, f"{name}: {test} passes with the planted fault"
    return output


def failed_assertions(output):
    """Every assertion failure message of the simulator's output, in order."""
    return [text for text in output.splitlines() if "Assertion failed in" in text]


def first_failures(output):
    """The assertions that failed in the first cycle with a failure, from the simulator's messages."""
    failures = [FAILED_LINE.match(text.strip()) for text in failed_assertions(output)]
    failures = [match for match in failures if match]
    if not failures:
        return []
    first_time = failures[0].group(1)
    return [match.group(2) for match in failures if match.group(1) == first_time]
