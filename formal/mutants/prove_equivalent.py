#!/usr/bin/env python3
"""Prove one mutant of dv/mutants/mutants.csv sequentially equivalent to the RTL.

The mutated copy of rtl/ is made in the build folder from the row's old and new
text, and eqy compares it with rtl/ through formal/mutants/mutant_<id>.eqy.
Exits 0 only when eqy proves every partition, and there is at least one.

A row may also have planted variants in formal/mutants/planted_<id>.csv. Each
changes one line of both designs or of the mutated one alone, and must make the
same configuration fail: eqy must find a difference (expect "differs"), or a
check of the proof script must stop it (expect "check"). The row is proved only
when every planted variant fails as listed.
"""

import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "mutants"))

from run_mutants import apply  # noqa: E402

CONFIG_DIR = REPO / "formal" / "mutants"
WALL_LIMIT_S = 1800


PLANTED_FIELDS = ["name", "side", "file", "line", "old", "new", "expect"]
CHECK_FAILED = re.compile(r"ERROR: Assertion failed: selection")


def local_config(config, rtl_copy, gold=REPO / "rtl"):
    """Copy of the configuration with the gold paths in gold and the gate paths in the copy."""
    text = config.read_text()
    text = re.sub(r"(?<=[ I])rtl/", f"{gold}/", text)
    text = re.sub(r"(?<=[ I])mutant/", f"{rtl_copy}/", text)
    text = re.sub(r"(?<= )formal/", f"{REPO}/formal/", text)
    return text


def stop(process):
    os.killpg(process.pid, signal.SIGTERM)
    try:
        process.wait(30)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("row", help="mutant id")
    parser.add_argument("--table", default=str(REPO / "dv" / "mutants" / "mutants.csv"))
    parser.add_argument("--build", default=str(REPO / "build" / "mutants"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=WALL_LIMIT_S)
    args = parser.parse_args()

    with open(args.table) as handle:
        rows = {row["id"]: row for row in csv.DictReader(handle)}
    row = rows.get(args.row)
    if row is None:
        print(f"no row {args.row} in {args.table}", file=sys.stderr)
        return 1
    config = CONFIG_DIR / f"mutant_{int(row['id'])}.eqy"
    if not config.exists():
        print(f"no proof for row {row['id']}: {config} is missing", file=sys.stderr)
        return 1
    if shutil.which("eqy") is None:
        print("eqy is not on PATH", file=sys.stderr)
        return 1

    planted_table = CONFIG_DIR / f"planted_{int(row['id'])}.csv"
    planted = []
    if planted_table.exists():
        with open(planted_table) as handle:
            planted = list(csv.DictReader(handle))
        if not planted or list(planted[0].keys()) != PLANTED_FIELDS:
            print(f"{planted_table} has no variants or not the columns {','.join(PLANTED_FIELDS)}",
                  file=sys.stderr)
            return 1

    work = Path(args.build).resolve() / f"equiv_{int(row['id']):03d}"
    shutil.rmtree(work, ignore_errors=True)
    rtl_copy = work / "rtl"
    shutil.copytree(REPO / "rtl", rtl_copy)
    if not apply(row, rtl_copy):
        print(f"row {row['id']}: line {row['line']} of {row['file']} no longer matches", file=sys.stderr)
        return 1
    verdict, proved, elapsed, log = run_eqy(config, work, rtl_copy, REPO / "rtl", args)
    print(f"mutant {row['id']} {row['file']}:{row['line']} {verdict} "
          f"({proved} partitions proved, {elapsed:.0f} s, log {log})")
    failed = verdict != "PASS"

    # each planted variant must make the proof fail in the way listed
    for variant in planted:
        place = work / f"planted_{variant['name']}"
        gold_copy = place / "gold"
        gate_copy = place / "gate"
        shutil.copytree(REPO / "rtl", gold_copy)
        shutil.copytree(REPO / "rtl", gate_copy)
        applied = apply(row, gate_copy)
        if variant["side"] == "both":
            applied = applied and apply(variant, gold_copy)
        elif variant["side"] != "gate":
            applied = False
        applied = applied and apply(variant, gate_copy)
        if not applied or variant["expect"] not in ("differs", "check"):
            print(f"planted {variant['name']}: {variant['file']}:{variant['line']} does not apply "
                  f"(side {variant['side']}, expect {variant['expect']})", file=sys.stderr)
            failed = True
            continue
        verdict, _, elapsed, log = run_eqy(config, place, gate_copy, gold_copy, args)
        text = log.read_text()
        if variant["expect"] == "differs":
            as_listed = verdict == "FAIL"
        else:
            as_listed = verdict == "ERROR" and CHECK_FAILED.search(text) is not None
        print(f"planted {variant['name']} {variant['file']}:{variant['line']} {verdict} "
              f"(expected {variant['expect']}, {'as listed' if as_listed else 'NOT AS LISTED'}, "
              f"{elapsed:.0f} s, log {log})")
        failed = failed or not as_listed
    return 1 if failed else 0


def run_eqy(config, work, gate_copy, gold_copy, args):
    """Run eqy on one pair of copies; the verdict is PASS, FAIL, TIMEOUT or ERROR."""
    local = work / config.name
    local.write_text(local_config(config, gate_copy, gold_copy))

    # eqy runs make and sby below it, so the whole group is stopped on a time-out
    started = time.monotonic()
    log = work / "eqy.log"
    with open(log, "w") as handle:
        process = subprocess.Popen(["eqy", "-f", "-j", str(args.jobs), "-d", "eqy", local.name],
                                   cwd=work, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            returncode = process.wait(args.timeout)
        except subprocess.TimeoutExpired:
            stop(process)
            returncode = None
    elapsed = time.monotonic() - started

    output = log.read_text()
    proved = len(re.findall(r"^.*Successfully proved equivalence of partition", output, re.M))
    if returncode is None:
        verdict = "TIMEOUT"
    elif returncode == 0 and proved and (work / "eqy" / "PASS").exists() and "DONE (PASS, rc=0)" in output:
        verdict = "PASS"
    elif "DONE (FAIL" in output:
        verdict = "FAIL"
    else:
        verdict = "ERROR"
    return verdict, proved, elapsed, log


if __name__ == "__main__":
    sys.exit(main())
