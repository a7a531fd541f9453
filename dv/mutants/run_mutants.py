"""Apply each mutant of the active units to a copy of rtl/ and run its test.

A mutant is killed when its test fails. A build error or a wall-clock time-out
is not a kill. A row whose note starts with "proved equivalent:" goes first to
formal/mutants/prove_equivalent.py. It counts as equivalent only when that proof
passes in the same run, and is otherwise simulated like any other row. Exits
non-zero when a mutant survives that is neither waived nor proved, when more
than two are waived, or when a row no longer matches its line. With --only,
the rows named run whatever their unit, so that new rows can be run before
their unit is active. The time of every row and of the whole run is printed.
"""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
WALL_LIMIT_S = 900
MAX_WAIVED = 2
BUILD_JOBS = 2
PROOF = REPO / "formal" / "mutants" / "prove_equivalent.py"
PROOF_LIMIT_S = 1800

# units whose builds take longest, in that order
LONGEST_UNITS = ["lane", "kbest", "chan_store", "ingest"]


def active_units(path):
    units = set()
    for line in path.read_text().splitlines():
        line = line.split("#")[0].strip()
        if line:
            units.add(line)
    return units


def apply(row, rtl_copy):
    target = rtl_copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    ending = "\n" if lines[index].endswith("\n") else ""
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + ending
    target.write_text("".join(lines))
    return True


def start_order(rows):
    """One row of every unit first, the longest units first in each round.

    The later rows of a unit then find the compiler cache filled by the first.
    """
    rounds = {}
    keyed = []
    for row in rows:
        rounds[row["unit"]] = rounds.get(row["unit"], -1) + 1
        weight = LONGEST_UNITS.index(row["unit"]) if row["unit"] in LONGEST_UNITS else len(LONGEST_UNITS)
        keyed.append(((rounds[row["unit"]], weight), row))
    return [row for _, row in sorted(keyed, key=lambda pair: pair[0])]


def run_one(row, build):
    started = time.monotonic()
    row, status, detail = run_row(row, build)
    return row, status, detail, time.monotonic() - started


def run_row(row, build):
    # a proved row is not simulated, because no test can kill it
    proof = ""
    if row["note"].startswith("proved equivalent:"):
        proof = prove(row, build)
        if proof == "proved":
            return row, "proved", ""

    work = build / f"mutant_{int(row['id']):03d}"
    shutil.rmtree(work, ignore_errors=True)
    rtl_copy = work / "rtl"
    shutil.copytree(REPO / "rtl", rtl_copy)
    if not apply(row, rtl_copy):
        return row, "stale", "line no longer matches the table"
    env = dict(os.environ, SLV_RTL_DIR=str(rtl_copy), SLV_BUILD_DIR=str(work / "build"),
               SLV_BUILD_JOBS=str(BUILD_JOBS))
    try:
        result = subprocess.run(
            [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", row["test"]],
            cwd=REPO / "dv", env=env, capture_output=True, text=True, timeout=WALL_LIMIT_S)
    except subprocess.TimeoutExpired:
        return row, "timeout", ", ".join(filter(None, ["wall-clock limit, not a kill", proof]))
    output = result.stdout + result.stderr
    (work / "pytest.log").write_text(output)
    if re.search(r"^E\s+RuntimeError: SLV_BUILD_FAILED", output, re.MULTILINE):
        return row, "no-build", "does not build"
    if result.returncode != 0:
        return row, "killed", ""
    return row, "survived", proof


def prove(row, build):
    command = [sys.executable, str(PROOF), row["id"], "--build", str(build), "--jobs", str(BUILD_JOBS),
               "--timeout", str(PROOF_LIMIT_S)]
    try:
        result = subprocess.run(command, cwd=REPO, capture_output=True, text=True, timeout=PROOF_LIMIT_S + 120)
    except subprocess.TimeoutExpired:
        return "proof timed out"
    (build / f"equiv_{int(row['id']):03d}.log").write_text(result.stdout + result.stderr)
    return "proved" if result.returncode == 0 else "proof failed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--active", default=str(REPO / "dv/mutants/active_units.txt"))
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", help="comma-separated row ids, run whatever their unit")
    args = parser.parse_args()

    with open(args.table) as handle:
        rows = list(csv.DictReader(handle))
    if args.only:
        wanted = [name.strip() for name in args.only.split(",") if name.strip()]
        missing = [name for name in wanted if name not in {r["id"] for r in rows}]
        if missing:
            print(f"no rows {', '.join(missing)} in {args.table}", file=sys.stderr)
            return 1
        selected = [r for r in rows if r["id"] in wanted]
    else:
        units = active_units(Path(args.active))
        selected = [r for r in rows if r["unit"] in units]
    if not selected:
        print("no mutant rows for the active units", file=sys.stderr)
        return 1
    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)

    # one row per core, each build with two compile jobs, so that the simulations,
    # which run on one core, fill the cores between builds
    started = time.monotonic()
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(lambda r: run_one(r, build), start_order(selected)))
    wall = time.monotonic() - started
    results.sort(key=lambda result: selected.index(result[0]))

    failures = 0
    waived = 0
    proved = []
    for row, status, detail, elapsed in results:
        is_waived = row["note"].startswith("waived:")
        if status == "killed":
            verdict = "ok"
        elif status == "proved":
            verdict = "equivalent (proved)"
            proved.append(row["id"])
        elif is_waived and status == "survived":
            verdict = "waived"
            waived += 1
        else:
            verdict = "FAIL"
            failures += 1
        print(f"mutant {row['id']:>3} {row['unit']:<10} {row['file']}:{row['line']} {status:<9} {verdict} "
              f"{elapsed:.0f} s {detail}")
    if waived > MAX_WAIVED:
        print(f"more than {MAX_WAIVED} waived survivors", file=sys.stderr)
        failures += 1
    killed = sum(1 for _, status, _, _ in results if status == "killed")
    summary = f"mutants: {killed} killed, {len(results) - killed} not killed, {waived} waived"
    if proved:
        summary += f", {len(proved)} proved equivalent (rows {', '.join(proved)})"
    print(summary)
    print(f"{len(results)} rows in {wall:.0f} s on {max(1, args.jobs)} jobs")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
