#!/usr/bin/env python3
"""Merge the coverage data of a test run and check line, branch and cover point figures over rtl/."""

import argparse
import csv
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
RTL = REPO / "rtl"
SKIPPED_FOLDERS = ("checkers", "sim")
COVER_CHECKER = "checkers/slv_cover_chk.sv"
HEADER = "# SystemC::Coverage-3"


class ReportError(Exception):
    pass


def parse_point(text, number):
    """Fields of one `C '<key>' <count>` line, keys and values split by the 0x01 and 0x02 marks."""
    if not text.startswith("C '") or "' " not in text:
        raise ReportError(f"merged data line {number} cannot be parsed: {text[:80]!r}")
    key, _, count = text[3:].rpartition("' ")
    if not count.strip().isdigit() or not key.startswith("\x01"):
        raise ReportError(f"merged data line {number} cannot be parsed: {text[:80]!r}")
    fields = {}
    for item in key[1:].split("\x01"):
        name, mark, value = item.partition("\x02")
        if not mark:
            raise ReportError(f"merged data line {number} has a field without a value: {item[:40]!r}")
        fields[name] = value
    for name in ("f", "l", "t"):
        if name not in fields:
            raise ReportError(f"merged data line {number} has no '{name}' field")
    return fields, int(count)


def read_points(path):
    lines = path.read_text().splitlines()
    if not lines or lines[0] != HEADER:
        raise ReportError(f"{path} does not start with {HEADER!r}")
    return [parse_point(text, number) for number, text in enumerate(lines[1:], start=2) if text.strip()]


def line_set(fields):
    """Source lines of a point: the S field (`12-14,17`), else the point's own line."""
    spec = fields.get("S", "")
    if not spec:
        return {int(fields["l"])}
    lines = set()
    for part in spec.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def rtl_path(name):
    """Path below rtl/ of a design source, or None for checkers, simulation models and other files."""
    try:
        relative = Path(name).resolve().relative_to(RTL)
    except ValueError:
        return None
    if relative.parts[0] in SKIPPED_FOLDERS:
        return None
    return relative.as_posix()


def design_sources():
    """Design files of rtl/slv_top.f, as paths below rtl/."""
    sources = []
    for line in (RTL / "slv_top.f").read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith(("+", "-")):
            sources.append(Path(line).as_posix())
    return sources


def read_exclusions(path):
    rows = []
    with open(path, newline="") as handle:
        for row in csv.DictReader(line for line in handle if not line.startswith("#")):
            where = f"{path.name} row {len(rows) + 2}"
            if set(row) != {"file", "line", "kind", "reason"}:
                raise ReportError(f"{where}: columns must be file, line, kind, reason")
            if not (row["reason"] or "").strip():
                raise ReportError(f"{where}: an exclusion needs its reason")
            if row["kind"] not in ("line", "branch", "file", "cover"):
                raise ReportError(f"{where}: kind must be line, branch, file or cover")
            if row["kind"] == "cover" and row["file"] != COVER_CHECKER:
                raise ReportError(f"{where}: a cover point exclusion names {COVER_CHECKER}")
            if row["kind"] in ("line", "branch") and not row["line"].isdigit():
                raise ReportError(f"{where}: line must be a number")
            rows.append(row)
    return rows


def merge(data_dir):
    runs = data_dir / "runs"
    started = sorted(runs.glob("*.started")) if runs.is_dir() else []
    if not started:
        raise ReportError(f"no coverage runs were recorded in {runs}; run the tests with SLV_COVERAGE=1")
    missing = [marker.stem for marker in started if not marker.with_suffix(".dat").exists()]
    if missing:
        raise ReportError("runs without coverage data: " + ", ".join(missing))
    data = [marker.with_suffix(".dat") for marker in started]
    for path in data:
        with open(path) as handle:
            if handle.readline().rstrip("\n") != HEADER:
                raise ReportError(f"{path} is not coverage data")
    merged = data_dir / "merged.dat"
    merged.unlink(missing_ok=True)
    result = subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(path) for path in data],
                            capture_output=True, text=True)
    if result.returncode != 0 or not merged.exists():
        raise ReportError(f"verilator_coverage failed: {result.stderr.strip()[:400]}")
    return merged, len(data)


def measure(points, exclusions):
    line_counts = defaultdict(int)
    branch_counts = defaultdict(int)
    covers = defaultdict(int)
    for fields, count in points:
        if fields["t"] == "user" and Path(fields["f"]).as_posix().endswith("rtl/" + COVER_CHECKER):
            covers[fields.get("o", "")] += count
            continue
        name = rtl_path(fields["f"])
        if name is None or fields["t"] not in ("line", "branch"):
            continue
        for line in line_set(fields):
            line_counts[(name, line)] = max(line_counts[(name, line)], count)
        if fields["t"] == "branch":
            branch_counts[(name, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))] += count

    errors = []
    files_seen = {name for name, _ in line_counts}
    for row in exclusions:
        name, kind = row["file"], row["kind"]
        if kind == "cover":
            continue
        if kind == "file":
            matched = [key for key in line_counts if key[0] == name]
            matched += [key for key in branch_counts if key[0] == name]
            if name not in design_sources():
                errors.append(f"exclusion of {name} names no design file")
            for key in matched:
                line_counts.pop(key, None)
                branch_counts.pop(key, None)
            continue
        line = int(row["line"])
        if kind == "line":
            if line_counts.pop((name, line), None) is None:
                errors.append(f"exclusion {name}:{line} (line) matches no point")
        else:
            keys = [key for key in branch_counts if key[0] == name and key[1] == line]
            if not keys:
                errors.append(f"exclusion {name}:{line} (branch) matches no point")
            for key in keys:
                branch_counts.pop(key)

    excluded_files = {row["file"] for row in exclusions if row["kind"] == "file"}
    for name in design_sources():
        if name not in files_seen and name not in excluded_files:
            errors.append(f"no coverage data for {name}")
    return line_counts, branch_counts, covers, errors


def cover_runs(data_dir):
    """Runs in which each cover point was reached, from the data files of single runs."""
    runs = defaultdict(list)
    for path in sorted((data_dir / "runs").glob("*.dat")):
        with open(path) as handle:
            for number, text in enumerate(handle, start=1):
                if COVER_CHECKER not in text:
                    continue
                fields, count = parse_point(text.rstrip("\n"), number)
                if fields["t"] == "user" and count:
                    runs[fields.get("o", "")].append(path.stem.split("::")[-1])
    return runs


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", default=str(REPO / "build" / "coverage"), help="folder with runs/")
    parser.add_argument("--exclusions", default=str(Path(__file__).with_name("exclusions.csv")))
    parser.add_argument("--minimum", type=float, default=90.0, help="percent, for lines and branches alike")
    parser.add_argument("--misses", action="store_true", help="list every line and branch not reached")
    args = parser.parse_args()
    data_dir = Path(args.data)

    try:
        merged, runs = merge(data_dir)
        points = read_points(merged)
        exclusions = read_exclusions(Path(args.exclusions))
    except (ReportError, OSError) as error:
        print(f"coverage: FAIL, {error}")
        return 1
    line_counts, branch_counts, covers, errors = measure(points, exclusions)

    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), count in line_counts.items():
        per_file[name][0] += count > 0
        per_file[name][1] += 1
    for (name, *_), count in branch_counts.items():
        per_file[name][2] += count > 0
        per_file[name][3] += 1

    print(f"{runs} runs merged into {merged}, {len(exclusions)} exclusions")
    print(f"{'file':34} {'lines':>14} {'branches':>14}")
    for name in sorted(per_file):
        lines_hit, lines, branches_hit, branches = per_file[name]
        print(f"{name:34} {lines_hit:5}/{lines:<5} {percent(lines_hit, lines):5.1f}% "
              f"{branches_hit:4}/{branches:<4} {percent(branches_hit, branches):5.1f}%")
    lines_hit = sum(count > 0 for count in line_counts.values())
    branches_hit = sum(count > 0 for count in branch_counts.values())
    line_figure = percent(lines_hit, len(line_counts))
    branch_figure = percent(branches_hit, len(branch_counts))
    print(f"{'total':34} {lines_hit:5}/{len(line_counts):<5} {line_figure:5.1f}% "
          f"{branches_hit:4}/{len(branch_counts):<4} {branch_figure:5.1f}%")

    if args.misses:
        for name, line in sorted(key for key, count in line_counts.items() if count == 0):
            print(f"line not reached: {name}:{line}")
        for name, line, column, kind in sorted(key for key, count in branch_counts.items() if count == 0):
            print(f"branch not taken: {name}:{line} column {column} ({kind})")

    print("cover points, hits and the runs that reached them")
    try:
        runs_by_cover = cover_runs(data_dir)
    except ReportError as error:
        errors.append(str(error))
        runs_by_cover = {}
    for name in sorted(covers):
        reached = sorted(set(runs_by_cover.get(name, [])))
        shown = ", ".join(reached[:3]) + (f" and {len(reached) - 3} more" if len(reached) > 3 else "")
        print(f"  {name:28} {covers[name]:8}  {shown}")
    if not covers:
        errors.append(f"no cover points from {COVER_CHECKER} in the data")
    # a cover point listed as not reachable by the tests must stay unreached, so its entry leaves with the gap
    waived = {row["line"]: row["reason"] for row in exclusions if row["kind"] == "cover"}
    for name in sorted(waived):
        if name not in covers:
            errors.append(f"exclusion of cover point {name} names no cover point")
        elif covers[name]:
            errors.append(f"cover point {name} is reached, so its exclusion must leave")
        else:
            print(f"cover point {name} not reached, excluded: {waived[name]}")
    errors += [f"cover point {name} not reached" for name in sorted(covers) if covers[name] == 0 and name not in waived]
    if not line_counts or not branch_counts:
        errors.append("no line or branch points from rtl/ in the data")
    if line_figure < args.minimum:
        errors.append(f"line coverage {line_figure:.1f}% is below {args.minimum:.0f}%")
    if branch_figure < args.minimum:
        errors.append(f"branch coverage {branch_figure:.1f}% is below {args.minimum:.0f}%")

    for error in errors:
        print(f"error: {error}")
    print(f"coverage: {'FAIL' if errors else 'PASS'}, lines {line_figure:.1f}%, branches {branch_figure:.1f}%")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
