#!/usr/bin/env python3
"""Write the step table of the covariance unit's factorization as a Verilog module.

The table is a static list schedule of one PRB's factorization on one complex
multiply unit and one reciprocal square root pipeline, from the first step after
the covariance is placed to the step where the whitening matrix is complete.
"""

from pathlib import Path

OUT = Path(__file__).resolve().parents[2] / "rtl" / "front" / "slv_irc_sched.v"

DIAG = 4
PAIRS = ((1, 0), (2, 0), (2, 1), (3, 0), (3, 1), (3, 2))

# latencies in steps from issue to the first step that can read the result. They are those
# of the pipelines in rtl/front/slv_irc_chol.v, and a change there needs the table rebuilt.
CU_LAT = 3
DIAG_UPDATE_LAT = 4
RSQRT_LAT = 6
VDIAG_LAT = 7

# operation kinds of the complex unit, as encoded in the table
KIND_UPDATE = 0
KIND_SUM = 1
KIND_LSCALE = 2
KIND_VSCALE = 3

STEP_W = 6


def pair(i, j):
    return PAIRS.index((i, j))


def acc_index(i, j):
    """Accumulator entries: the four diagonal entries, then the pairs."""
    return i if i == j else DIAG + pair(i, j)


def v_index(i, j):
    return i if i == j else DIAG + pair(i, j)


def build_ops():
    ops = []
    # trailing updates of a right-looking factorization
    for c in range(DIAG):
        for k in range(c + 1, DIAG):
            for i in range(k, DIAG):
                ops.append({"name": ("upd", i, k, c), "kind": KIND_UPDATE, "a": pair(i, c), "b": pair(k, c),
                            "dst": acc_index(i, k), "row": 0, "lat": DIAG_UPDATE_LAT if i == k else CU_LAT,
                            "needs": [("l", i, c), ("l", k, c)], "makes": ("acc", i, k, c)})
    for j in range(DIAG):
        for i in range(j + 1, DIAG):
            ops.append({"name": ("lsc", i, j), "kind": KIND_LSCALE, "a": pair(i, j), "b": 0, "dst": pair(i, j),
                        "row": j, "needs": [("y", j)] + [("acc", i, j, c) for c in range(j)],
                        "makes": ("l", i, j)})
    for j in range(DIAG):
        for i in range(j + 1, DIAG):
            for k in range(j, i):
                ops.append({"name": ("sum", i, j, k), "kind": KIND_SUM, "a": pair(i, k), "b": v_index(k, j),
                            "dst": acc_index(i, j), "row": 0,
                            "needs": [("l", i, k), ("v", k, j), ("issued", "lsc", i, j)],
                            "makes": ("sum", i, j, k)})
            ops.append({"name": ("vsc", i, j), "kind": KIND_VSCALE, "a": pair(i, j), "b": 0, "dst": pair(i, j),
                        "row": i, "needs": [("y", i)] + [("sum", i, j, k) for k in range(j, i)],
                        "makes": ("v", i, j)})
    return ops


def schedule():
    ops = build_ops()
    ready = {}
    issued = set()
    table = {}
    rsqrt_at = {}
    first_sum = set()

    # pivots need every update of their diagonal entry
    def pivot_ready(j, step):
        return all(ready.get(("acc", j, j, c), 1 << 30) <= step for c in range(j))

    # longest path from a result to the end, through both units, for the priority
    memo = {}

    def tail(make):
        if make in memo:
            return memo[make]
        best = 0
        for other in ops:
            if make in other["needs"]:
                best = max(best, other.get("lat", CU_LAT) + tail(other["makes"]))
        if make[0] == "acc" and make[1] == make[2]:
            j = make[1]
            best = max(best, RSQRT_LAT + tail(("y", j)), VDIAG_LAT + tail(("v", j, j)))
        memo[make] = best
        return best

    def priority(op):
        return op.get("lat", CU_LAT) + tail(op["makes"])

    pending = list(ops)
    step = 0
    next_pivot = 0
    while pending or next_pivot < DIAG:
        entry = {}
        if next_pivot < DIAG and pivot_ready(next_pivot, step):
            entry["rsqrt"] = next_pivot
            rsqrt_at[next_pivot] = step
            ready[("y", next_pivot)] = step + RSQRT_LAT
            ready[("v", next_pivot, next_pivot)] = step + VDIAG_LAT
            next_pivot += 1
        candidates = []
        for op in pending:
            ok = True
            for need in op["needs"]:
                if need[0] == "issued":
                    if need[1:] not in issued:
                        ok = False
                elif ready.get(need, 1 << 30) > step:
                    ok = False
            if ok:
                candidates.append(op)
        if candidates:
            op = max(candidates, key=lambda item: (priority(item), -pending.index(item)))
            pending.remove(op)
            issued.add(op["name"])
            ready[op["makes"]] = step + op.get("lat", CU_LAT)
            first = False
            if op["kind"] == KIND_SUM:
                target = op["name"][1:3]
                first = target not in first_sum
                first_sum.add(target)
            entry["cu"] = dict(op, first=first)
        table[step] = entry
        step += 1
        assert step < (1 << STEP_W)
    done = max(ready.values())
    return table, done, rsqrt_at


def main():
    table, done, _ = schedule()
    lines = [
        "// generated by dv/gen/gen_irc_sched.py, do not edit",
        "module slv_irc_sched (",
        f"    input  wire [{STEP_W - 1}:0] sched_step,",
        "    output reg        sched_cu_valid,",
        "    output reg  [1:0] sched_cu_kind,",
        "    output reg        sched_cu_first,",
        "    output reg  [2:0] sched_cu_a,",
        "    output reg  [3:0] sched_cu_b,",
        "    output reg  [3:0] sched_cu_dst,",
        "    output reg  [1:0] sched_cu_row,",
        "    output reg        sched_rsqrt_valid,",
        "    output reg  [1:0] sched_rsqrt_row,",
        "    output reg        sched_done",
        ");",
        "",
        "  always @(*) begin",
        "    sched_cu_valid    = 1'b0;",
        "    sched_cu_kind     = 2'd0;",
        "    sched_cu_first    = 1'b0;",
        "    sched_cu_a        = 3'd0;",
        "    sched_cu_b        = 4'd0;",
        "    sched_cu_dst      = 4'd0;",
        "    sched_cu_row      = 2'd0;",
        "    sched_rsqrt_valid = 1'b0;",
        "    sched_rsqrt_row   = 2'd0;",
        f"    sched_done        = (sched_step == {STEP_W}'d{done});",
        "    case (sched_step)",
    ]
    for step in sorted(table):
        entry = table[step]
        if not entry:
            continue
        lines.append(f"      {STEP_W}'d{step}: begin")
        fields = []
        if "cu" in entry:
            op = entry["cu"]
            lines.append(f"        // {op['name'][0]} {' '.join(str(v) for v in op['name'][1:])}")
            fields += [
                ("sched_cu_valid", "1'b1"),
                ("sched_cu_kind", f"2'd{op['kind']}"),
                ("sched_cu_first", f"1'b{int(op['first'])}"),
                ("sched_cu_a", f"3'd{op['a']}"),
                ("sched_cu_b", f"4'd{op['b']}"),
                ("sched_cu_dst", f"4'd{op['dst']}"),
                ("sched_cu_row", f"2'd{op['row']}"),
            ]
        if "rsqrt" in entry:
            fields += [("sched_rsqrt_valid", "1'b1"), ("sched_rsqrt_row", f"2'd{entry['rsqrt']}")]
        width = max(len(name) for name, _ in fields)
        lines += [f"        {name.ljust(width)} = {value};" for name, value in fields]
        lines.append("      end")
    lines += [
        "      default: ;",
        "    endcase",
        "  end",
        "",
        "endmodule",
    ]
    OUT.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
