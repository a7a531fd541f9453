"""Draw one-line RTL faults and append them to the mutant table.

Lines are drawn with shuf from the units named on the command line, half from
control logic and half from the datapath, and each line gets the first fault of
the operator list that applies to it. Rows already in the table are kept.
With --line-pattern, only lines whose text matches it are drawn, so a later draw
can add rows for one function that is spread over several units. New ids start
past every id in the table and in retired_ids.txt, the ids of rows that left.
"""

import argparse
import csv
import re
import subprocess
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]

# fixed operator list, tried in this order
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    (">=", ">"),
    ("<=", "<"),
    (" < ", " <= "),
    (" > ", " >= "),
    ("&&", "||"),
    ("||", "&&"),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("~", ""),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|start|state|count|cnt|ptr|issue|commit|last|first|credit|busy|"
    r"pend|arm|strobe|seen|wait|drop|sop|level|ok|en\b|_en_|retag|swap|full|empty",
    re.IGNORECASE,
)
SKIP_STARTS = ("localparam", "parameter", "input", "output", "`", "module", "wire", "reg", "genvar", "integer", "for")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "note"]
RETIRED = REPO / "dv" / "mutants" / "retired_ids.txt"


def split_target(code):
    """Prefix that must stay as written and the part that may be mutated."""
    stripped = code.strip()
    if stripped.startswith(("if", "else if", "end else if")) or stripped.startswith("case"):
        return "", code
    match = re.match(r"^(\s*(?:assign\s+)?[\w\[\]:+\-* .{},]+?\s*(?:<=|=)\s*)(.*)$", code)
    if match:
        return match.group(1), match.group(2)
    return None, None


def candidate_lines(path):
    found = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        code = text.split("//")[0]
        stripped = code.strip()
        if not stripped or stripped.startswith(SKIP_STARTS):
            continue
        if "begin :" in code:
            continue
        prefix, body = split_target(code)
        if body is None:
            continue
        for old, new in OPERATORS:
            if old in (" + ", " - ") and "{(" in body:
                continue
            if old in body:
                mutated = prefix + body.replace(old, new, 1)
                kind = "control" if CONTROL_WORDS.search(code) else "datapath"
                found.append((number, text, mutated, kind))
                break
    return found


def shuf(items, seed_name):
    text = "\n".join(str(i) for i in range(len(items)))
    out = subprocess.run(
        ["shuf", f"--random-source=/dev/zero" if seed_name == "zero" else f"--random-source={seed_file(seed_name)}"],
        input=text, capture_output=True, text=True, check=True).stdout.split()
    return [items[int(i)] for i in out]


def seed_file(seed_name):
    path = REPO / "build" / "mutants" / f"{seed_name}.bin"
    path.parent.mkdir(parents=True, exist_ok=True)
    import hashlib
    block = b""
    digest = seed_name.encode()
    while len(block) < 1 << 16:
        digest = hashlib.sha256(digest).digest()
        block += digest
    path.write_bytes(block)
    return path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(REPO / "dv/mutants/mutants.csv"))
    parser.add_argument("--unit", action="append", required=True,
                        help="unit=test_node=file[,file...] (files relative to rtl/)")
    parser.add_argument("--per-unit", type=int, default=3)
    parser.add_argument("--seed-name", default="mutant_draw")
    parser.add_argument("--line-pattern", help="regular expression that a drawn line must match")
    args = parser.parse_args()
    line_pattern = re.compile(args.line_pattern) if args.line_pattern else None

    table = Path(args.table)
    rows = []
    if table.exists():
        with table.open() as handle:
            rows = list(csv.DictReader(handle))
    taken = {(r["file"], r["line"]) for r in rows}
    retired = [int(line.split("#")[0]) for line in RETIRED.read_text().splitlines() if line.split("#")[0].strip()]
    next_id = max([int(r["id"]) for r in rows] + retired + [0]) + 1

    for unit_index, spec in enumerate(args.unit):
        unit, test, files = spec.split("=", 2)
        pool = {"control": [], "datapath": []}
        for name in files.split(","):
            for number, old, new, kind in candidate_lines(REPO / "rtl" / name):
                if line_pattern and not line_pattern.search(old):
                    continue
                if (name, str(number)) not in taken:
                    pool[kind].append((name, number, old, new))
        # alternate the first kind by unit so the table is half control logic
        first, second = ("control", "datapath") if unit_index % 2 == 0 else ("datapath", "control")
        order = [first, second] * args.per_unit
        picks = {kind: shuf(pool[kind], f"{args.seed_name}_{unit}_{kind}") for kind in pool}
        for kind in order[: args.per_unit]:
            if not picks[kind]:
                kind = "datapath" if kind == "control" else "control"
            if not picks[kind]:
                continue
            name, number, old, new = picks[kind].pop(0)
            rows.append({"id": next_id, "unit": unit, "kind": kind, "file": name, "line": number,
                         "old": old.strip(), "new": new.strip(), "test": test, "note": ""})
            taken.add((name, str(number)))
            next_id += 1

    with table.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        writer.writeheader()
        writer.writerows(rows)


if __name__ == "__main__":
    main()
