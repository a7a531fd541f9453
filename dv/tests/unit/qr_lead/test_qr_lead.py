import os
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from common import slv_runner
from model import qr_real_model as model

SEED_QR_LEAD_MAIN = 4240
SEED_QR_LEAD_TAIL = 4241

WORK_W = 30
# every value the model forms, the first micro-step's included, stays below this
WORK_LIMIT = 1 << (WORK_W - 1)
PAIRS = len(model.PAIR_SHIFTS)
MAIN_STEPS = 6
TAIL_BASE = 5
TILES = 300

# leader-column kinds: (name, share of the trials)
KINDS = (("full range", 0.25), ("moderate", 0.2), ("small", 0.2), ("halves", 0.15), ("single", 0.1),
         ("zero", 0.1))


def unit_steps(row_base):
    if row_base >= TAIL_BASE:
        return list(range(MAIN_STEPS + 1, len(model.SCHEDULE) + 1))
    return list(range(1, MAIN_STEPS + 1))


def draw_column(rng, kind, size):
    """One leader column of a group, leader first."""
    if kind == "full range":
        # norms just inside the range the growth of a step allows
        direction = rng.standard_normal(size)
        direction /= np.linalg.norm(direction)
        norm = WORK_LIMIT / 2.3 * rng.uniform(0.85, 1.0)
        return np.rint(direction * norm).astype(np.int64)
    if kind == "moderate":
        return rng.integers(-(1 << 22), 1 << 22, size)
    if kind == "small":
        values = rng.integers(-64, 65, size)
        return np.where(rng.random(size) < 0.3, 0, values)
    if kind == "halves":
        # odd multiples of a power of two sit on the rounding boundaries of some shift
        powers = rng.integers(0, 20, size)
        return (2 * rng.integers(-40, 40, size) + 1) << powers
    if kind == "single":
        values = np.zeros(size, dtype=np.int64)
        values[rng.integers(0, size)] = rng.integers(-(1 << 24), 1 << 24)
        return values
    return np.zeros(size, dtype=np.int64)


def group_reference(column):
    """Sequential micro-steps of one group's leader column, every term rounded.

    Returns (flip, s, t, corr) with the directions of the rows after the leader
    as lists of signs, or None when a value leaves the working range.
    """
    size = len(column)
    block = np.array(column, dtype=np.int64).reshape(1, size, 1)
    flip = bool(block[0, 0, 0] < 0)
    block = model.flip_leader(block)
    first, second = [], []
    for shifts in model.PAIR_SHIFTS:
        for shift, record in zip(shifts, (first, second)):
            record.append(model.signs(block[:, 1:, 0])[0].tolist())
            block = model.micro_steps(block, (shift,))
            if np.abs(block).max() >= WORK_LIMIT:
                return None
    corr = model.signs(block[:, 1:, 0])[0].tolist()
    return flip, first, second, corr


def make_trial(rng, step, rows, row_base):
    """Row values of a step and the expected flip, s, t and corr bits per cycle."""
    values = [int(v) for v in rng.integers(-WORK_LIMIT + 1, WORK_LIMIT, rows)]
    flip = [0] * rows
    s = [[0] * rows for _ in range(PAIRS)]
    t = [[0] * rows for _ in range(PAIRS)]
    corr = [0] * rows
    names, shares = zip(*KINDS)
    for _, group in model.SCHEDULE[step - 1]:
        local = [row - row_base for row in group]
        while True:
            column = draw_column(rng, names[rng.choice(len(names), p=shares)], len(group))
            reference = group_reference(column)
            if reference is not None:
                break
        group_flip, first, second, group_corr = reference
        for row, value in zip(local, column):
            values[row] = int(value)
        flip[local[0]] = int(group_flip)
        for pair in range(PAIRS):
            for row, s_sign, t_sign in zip(local[1:], first[pair], second[pair]):
                s[pair][row] = int(s_sign < 0)
                t[pair][row] = int(t_sign < 0)
        for row, sign in zip(local[1:], group_corr):
            corr[row] = int(sign < 0)
    return values, flip, s, t, corr


def pack(values):
    word = 0
    for row, value in enumerate(values):
        word |= (value & ((1 << WORK_W) - 1)) << (row * WORK_W)
    return word


def bits(vector):
    return sum(bit << row for row, bit in enumerate(vector))


def drive(dut, load=None, pair=0, first=0, resolve=0, step=0):
    dut.lead_load.value = int(load is not None)
    dut.lead_load_val.value = pack(load) if load is not None else 0
    dut.lead_pair.value = int(pair > 0)
    dut.lead_first.value = first
    dut.lead_resolve.value = resolve
    dut.lead_step.value = step


def check(dut, label, flip, s, t, corr):
    got = (int(dut.lead_flip.value), int(dut.lead_s.value), int(dut.lead_t.value), int(dut.lead_corr.value))
    want = (flip, s, t, corr)
    assert got == want, f"{label}: flip, s, t, corr {[hex(v) for v in got]}, expected {[hex(v) for v in want]}"


@cocotb.test()
async def lead_directions(dut):
    """Directions of every step's groups over the five pair cycles and the resolve cycle."""
    rows = int(os.environ["SLV_QR_LEAD_ROWS"])
    row_base = int(os.environ["SLV_QR_LEAD_ROW_BASE"])
    rng = np.random.default_rng(int(os.environ["SLV_QR_LEAD_SEED"]))
    steps = unit_steps(row_base)

    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.rst_n.value = 0
    drive(dut)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    # a tile's first values load with its first step, the others in the resolve cycle of the step before
    for tile in range(TILES):
        trials = [(step, *make_trial(rng, step, rows, row_base)) for step in steps]
        drive(dut, load=trials[0][1], step=steps[0])
        await FallingEdge(dut.clk)
        for index, (step, _, flip, s, t, corr) in enumerate(trials):
            label = f"tile {tile} step {step}"
            for pair in range(1, PAIRS + 1):
                drive(dut, pair=pair, first=int(pair == 1), step=step)
                await Timer(1, "ns")
                check(dut, f"{label} pair {pair}", bits(flip) if pair == 1 else 0, bits(s[pair - 1]),
                      bits(t[pair - 1]), 0)
                await FallingEdge(dut.clk)
            # values past the unit's last step are loaded as well and must change nothing
            following = trials[index + 1][1] if index + 1 < len(trials) else trials[0][1]
            drive(dut, load=following, resolve=1, step=step)
            await Timer(1, "ns")
            check(dut, f"{label} resolve", 0, 0, 0, bits(corr))
            await FallingEdge(dut.clk)


def run_unit(name, rows, row_base, seed):
    slv_runner.run(name, "slv_qr_lead", "test_qr_lead", Path(__file__).parent,
                   [slv_runner.RTL / "lane" / "slv_qr_tree.v", slv_runner.RTL / "lane" / "slv_qr_lead.v"], seed,
                   parameters={"ROWS": rows, "ROW_BASE": row_base},
                   extra_env={"SLV_QR_LEAD_ROWS": str(rows), "SLV_QR_LEAD_ROW_BASE": str(row_base),
                              "SLV_QR_LEAD_SEED": str(seed)})


def test_qr_lead_main():
    run_unit("qr_lead_main", 8, 0, SEED_QR_LEAD_MAIN)


def test_qr_lead_tail():
    run_unit("qr_lead_tail", 3, TAIL_BASE, SEED_QR_LEAD_TAIL)
