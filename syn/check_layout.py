#!/usr/bin/env python3
"""Checks the routed units of make pnr: routed nets, router DRC, and slack at WC and BC."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CORNER_LINE = re.compile(r"corner (\S+) setup (-?[0-9.]+) hold (-?[0-9.]+)$")
NETS_LINE = re.compile(r"nets ([0-9]+) unrouted ([0-9]+)$")
ASYNC_LINE = re.compile(r"asynchronous pins ([0-9]+) tied ([0-9]+) driven ([0-9]+)$")
RESET_LINE = re.compile(
    r"corner (\S+) recovery timed ([0-9]+) worst (-?[0-9.]+|none) removal timed ([0-9]+) worst (-?[0-9.]+|none)$"
)


class ReportError(Exception):
    pass


def find_one(root, pattern):
    matches = sorted(root.glob(pattern))
    if len(matches) != 1:
        raise ReportError(f"{len(matches)} files match {pattern}")
    return matches[0]


def read_metrics(path):
    try:
        return json.loads(path.read_text())
    except (OSError, ValueError) as error:
        raise ReportError(f"{path.name}: {error}") from error


def metric(metrics, name, path):
    if name not in metrics:
        raise ReportError(f"{path.name} lacks {name}")
    return metrics[name]


def store(table, key, value, path, line):
    if key in table:
        raise ReportError(f"{path.name}: repeated line '{line}'")
    table[key] = value


def read_layout_check(path):
    slacks = {}
    resets = {}
    counts = {}
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line:
            continue
        corner = CORNER_LINE.match(line)
        reset = RESET_LINE.match(line)
        nets = NETS_LINE.match(line)
        pins = ASYNC_LINE.match(line)
        if corner and corner.group(1) in CORNERS:
            store(slacks, corner.group(1), (float(corner.group(2)), float(corner.group(3))), path, line)
        elif reset and reset.group(1) in CORNERS:
            checks = []
            for timed, worst in ((reset.group(2), reset.group(3)), (reset.group(4), reset.group(5))):
                if (int(timed) == 0) != (worst == "none"):
                    raise ReportError(f"{path.name}: timed pins and worst slack disagree in '{line}'")
                checks.append((int(timed), None if worst == "none" else float(worst)))
            store(resets, reset.group(1), tuple(checks), path, line)
        elif nets:
            store(counts, "nets", (int(nets.group(1)), int(nets.group(2))), path, line)
        elif pins:
            total, tied, driven = (int(group) for group in pins.groups())
            if tied + driven != total:
                raise ReportError(f"{path.name}: tied and driven pins do not add up in '{line}'")
            store(counts, "pins", driven, path, line)
        else:
            raise ReportError(f"{path.name}: unread line '{line}'")
    for corner in CORNERS:
        if corner not in slacks:
            raise ReportError(f"{path.name} lacks setup and hold at {corner}")
        if corner not in resets:
            raise ReportError(f"{path.name} lacks recovery and removal at {corner}")
    if "nets" not in counts:
        raise ReportError(f"{path.name} lacks the net count")
    if "pins" not in counts:
        raise ReportError(f"{path.name} lacks the count of asynchronous pins")
    return slacks, resets, counts["nets"], counts["pins"]


def format_slack(slack):
    return "none" if slack is None else f"{slack:+.1f}"


def check_unit(build, unit):
    flow = build / unit / "flow"
    if not flow.is_dir():
        raise ReportError(f"no layout in {flow}")
    reports = find_one(flow, "reports/asap7/*/base")
    logs = find_one(flow, "logs/asap7/*/base")

    slacks, resets, (nets, unrouted), driven = read_layout_check(reports / "6_layout_check.rpt")

    find_one(reports, "5_route_drc.rpt")
    route_path = logs / "5_2_route.json"
    drc = int(metric(read_metrics(route_path), "detailedroute__route__drc_errors", route_path))

    finish_path = logs / "6_report.json"
    finish = read_metrics(finish_path)
    cells = metric(finish, "finish__design__instance__count__stdcell", finish_path) + metric(
        finish, "finish__design__instance__count__macros", finish_path
    )
    area = metric(finish, "finish__design__instance__area", finish_path)
    utilization = metric(finish, "finish__design__instance__utilization", finish_path)

    faults = []
    if unrouted:
        faults.append(f"{unrouted} unrouted nets")
    if drc:
        faults.append(f"{drc} DRC violations")
    for corner in CORNERS:
        setup, hold = slacks[corner]
        if setup < 0:
            faults.append(f"setup at {corner}")
        if hold < 0:
            faults.append(f"hold at {corner}")
    # every asynchronous pin that no constant drives must have both checks, or an exception hides it
    for corner in CORNERS:
        for name, (timed, slack) in zip(("recovery", "removal"), resets[corner]):
            if timed != driven:
                faults.append(f"{name} timed at {timed} of {driven} pins at {corner}")
            if slack is not None and slack < 0:
                faults.append(f"{name} at {corner}")

    timing = ", ".join(
        f"{corner} setup {slacks[corner][0]:+.1f} hold {slacks[corner][1]:+.1f} ps" for corner in CORNERS
    )
    timing += f", asynchronous pins {driven}, " + ", ".join(
        f"{corner} recovery {format_slack(resets[corner][0][1])} removal {format_slack(resets[corner][1][1])} ps"
        for corner in CORNERS
    )
    line = (
        f"{unit}: cells {cells}, area {area:.0f} um2, utilization {100 * utilization:.0f}%, "
        f"{timing}, nets {nets}, unrouted {unrouted}, DRC {drc}"
    )
    return line, faults


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, required=True, help="folder of the units' layouts")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    failed = False
    for unit in args.units:
        try:
            line, faults = check_unit(args.build, unit)
        except (OSError, ReportError) as error:
            print(f"{unit}: FAIL ({error})")
            failed = True
            continue
        if faults:
            print(f"{line}: FAIL ({', '.join(faults)})")
            failed = True
        else:
            print(f"{line}: pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
