import os
import random
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import qr_cols_stim as stim
from common import slv_runner
from model import qr_real_model
from qr_cols_model import (CORRECTION_SHIFT, GAIN, LAST_STEP, LIMIT, PAIR_SHIFTS, REAL_COLS, WORK_COLS,
                           FollowerModel, micro_step, sign_bit, sign_of)

SEED_QR_COLS_BUILD = 4330
SEED_QR_COLS_RANDOM = 4331
SEED_QR_COLS_FOLLOW = 4332
SEED_QR_COLS_LIMITS = 4333
SEED_QR_COLS_SPECIAL = 4334
SEED_QR_COLS_RESET = 4335
SEED_QR_COLS_REFERENCE = 4336

ROWS = int(os.environ.get("SLV_QR_COLS_ROWS", "8"))
ROW_BASE = int(os.environ.get("SLV_QR_COLS_BASE", "0"))
STEPS = range(1, LAST_STEP)
RANDOM_TRIALS = 5
FOLLOW_TILES = 6
LIMIT_TRIALS = 4
REFERENCE_BLOCKS = 300
PLAN_GAINS = {2: 48334, 3: 37270, 4: 29659}

RTL = slv_runner.RTL
SOURCES = [RTL / "lane" / name for name in ("slv_qr_cols.v", "slv_qr_col.v")]
CONFIGS = {"main": (8, 0), "tail": (3, 5)}


class ColsBench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.model = FollowerModel(ROWS, ROW_BASE)
        self.count = ROWS * WORK_COLS
        self.cycles = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.dut.rst_n.value = 0
        self.drive_idle()
        for _ in range(3):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def random_bits(self):
        return self.rng.getrandbits(ROWS)

    def drive_idle(self):
        """Strobes off, every data input random, which the array must ignore."""
        dut = self.dut
        dut.cols_load.value = 0
        dut.cols_load_state.value = self.rng.getrandbits(self.count * stim.PAIR_W)
        dut.cols_pair.value = 0
        dut.cols_pair_idx.value = self.rng.randrange(8)
        dut.cols_first.value = 0
        dut.cols_resolve.value = 0
        dut.cols_step.value = self.rng.randrange(16)
        dut.cols_flip.value = self.random_bits()
        dut.cols_s.value = self.random_bits()
        dut.cols_t.value = self.random_bits()
        dut.cols_corr.value = self.random_bits()
        dut.cols_lead_col.value = self.rng.getrandbits(ROWS * REAL_COLS)

    def read(self, signal):
        value = signal.value
        assert value.is_resolvable, f"{signal._name} has X or Z bits"
        return stim.unpack_values(int(value), self.count)

    def compare(self, observed, where):
        expected = [value for row in self.model.state for value in row]
        for index, (got, want) in enumerate(zip(observed, expected)):
            row, col = divmod(index, WORK_COLS)
            assert got == want, f"{where}, cycle {self.cycles}: row {row + ROW_BASE} column {col}: {got}, expected {want}"

    async def cycle(self, drive, update, where):
        """One clock: inputs from drive(), the model moved by update(); next and state both checked."""
        await FallingEdge(self.dut.clk)
        self.drive_idle()
        drive()
        update()
        await ReadOnly()
        self.compare(self.read(self.dut.cols_next), f"{where} next")
        await RisingEdge(self.dut.clk)
        await ReadOnly()
        self.cycles += 1
        self.compare(self.read(self.dut.cols_state), where)

    async def idle(self, count):
        for _ in range(count):
            await self.cycle(lambda: None, lambda: None, "idle")

    async def load(self, state, step, extreme_share=0.2):
        word = stim.pack_state(state, self.rng, extreme_share)

        def drive():
            self.dut.cols_load.value = 1
            self.dut.cols_load_state.value = word
            self.dut.cols_step.value = step

        await self.cycle(drive, lambda: self.model.load(state), f"load step {step}")

    async def run_step(self, step, perm, mode, idle_share=0.15):
        """Five pair cycles and the resolve cycle of a step; directions random, following or all +1."""
        for index in range(1, len(PAIR_SHIFTS) + 1):
            if self.rng.random() < idle_share:
                await self.idle(self.rng.randrange(1, 3))
            first = index == 1
            if mode == "random":
                flip, s, t = self.random_bits(), self.random_bits(), self.random_bits()
                flip_bits = [(flip >> row) & 1 for row in range(ROWS)]
                s_bits = [(s >> row) & 1 for row in range(ROWS)]
                t_bits = [(t >> row) & 1 for row in range(ROWS)]
            elif mode == "follow":
                flip_bits, s_bits = self.model.follow_directions(step, perm, first)
                t_bits = self.model.second_directions(step, index, first, flip_bits, s_bits, perm)
            else:
                flip_bits, s_bits, t_bits = [0] * ROWS, [0] * ROWS, [0] * ROWS

            def drive(index=index, first=first, flip_bits=flip_bits, s_bits=s_bits, t_bits=t_bits):
                dut = self.dut
                dut.cols_pair.value = 1
                dut.cols_pair_idx.value = index
                dut.cols_first.value = int(first)
                dut.cols_step.value = step
                dut.cols_flip.value = stim.bits(flip_bits)
                dut.cols_s.value = stim.bits(s_bits)
                dut.cols_t.value = stim.bits(t_bits)

            def update(index=index, first=first, flip_bits=flip_bits, s_bits=s_bits, t_bits=t_bits):
                self.model.pair(step, index, first, flip_bits, s_bits, t_bits)

            await self.cycle(drive, update, f"step {step} pair {index} ({mode})")

        if mode == "random":
            corr = [self.rng.getrandbits(1) for _ in range(ROWS)]
        elif mode == "follow":
            corr = self.model.leader_signs(step, perm)
        else:
            corr = [0] * ROWS
        lead_cols = self.model.lead_columns(step, perm)

        def drive():
            self.dut.cols_resolve.value = 1
            self.dut.cols_step.value = step
            self.dut.cols_corr.value = stim.bits(corr)
            self.dut.cols_lead_col.value = stim.one_hot_columns(lead_cols)

        await self.cycle(drive, lambda: self.model.resolve(step, corr, lead_cols), f"step {step} resolve ({mode})")


def active_steps():
    """Steps with a group inside this array."""
    return [step for step in STEPS if FollowerModel(ROWS, ROW_BASE).active_groups(step)]


@cocotb.test()
async def cols_random_directions(dut):
    """Every step's table from a fresh load and straight on into the next step, random directions and splits."""
    bench = ColsBench(dut, random.Random(SEED_QR_COLS_RANDOM))
    await bench.start()
    for step in STEPS:
        for _ in range(RANDOM_TRIALS):
            perm = stim.random_perm(bench.rng)
            await bench.load(stim.random_state(bench.rng, ROWS), step)
            await bench.run_step(step, perm, "random")
            if step + 1 in STEPS:
                await bench.run_step(step + 1, perm, "random")
    assert bench.cycles > len(STEPS) * RANDOM_TRIALS * 12


@cocotb.test()
async def cols_follow_whole_tile(dut):
    """Converging directions over the array's steps, final state equal to the project model."""
    rng = random.Random(SEED_QR_COLS_FOLLOW)
    np_rng = np.random.default_rng(SEED_QR_COLS_FOLLOW)
    bench = ColsBench(dut, rng)
    await bench.start()
    for _ in range(FOLLOW_TILES):
        layers = int(np_rng.integers(1, 5))
        mod = int(np_rng.integers(0, 4))
        h = np_rng.integers(-9000, 9000, (1, 4, 4)) + 1j * np_rng.integers(-9000, 9000, (1, 4, 4))
        y = np_rng.integers(-12000, 12000, (1, 4, 4)) + 1j * np_rng.integers(-12000, 12000, (1, 4, 4))
        h_re, h_im = qr_real_model.split_codes(h)
        y_re, y_im = qr_real_model.split_codes(y)
        hr = qr_real_model.real_channel(h_re, h_im)
        active = np.arange(REAL_COLS)[None, :] < 2 * layers
        hr = np.where(active[:, None, :], hr, 0)
        perm = qr_real_model.real_order(hr, layers)
        state = qr_real_model.load_state(hr, y_re, y_im, mod)
        final = qr_real_model.run_steps(state.copy(), perm)[0]
        perm = [int(col) for col in perm[0]]

        # the tail starts from the main array's rows after step 6
        start = FollowerModel(8, 0)
        start.load(state[0].tolist())
        for step in range(1, 7 if ROW_BASE else 1):
            for index in range(1, len(PAIR_SHIFTS) + 1):
                first = index == 1
                flip, s = start.follow_directions(step, perm, first)
                t = start.second_directions(step, index, first, flip, s, perm)
                start.pair(step, index, first, flip, s, t)
            start.resolve(step, start.leader_signs(step, perm), start.lead_columns(step, perm))

        first_step = 7 if ROW_BASE else 1
        await bench.load(start.state[ROW_BASE:ROW_BASE + ROWS], first_step)
        for step in range(first_step, LAST_STEP):
            await bench.run_step(step, perm, "follow")
        expected = final[ROW_BASE:ROW_BASE + ROWS].tolist()
        assert bench.model.state == expected, "final state differs from the project model"


@cocotb.test()
async def cols_range_limits(dut):
    """Group columns at their largest norm, idle rows at +-(2^29 - 1), pairs split at the guard-bit limits."""
    bench = ColsBench(dut, random.Random(SEED_QR_COLS_LIMITS))
    await bench.start()
    steps = active_steps()
    assert steps, "no step has a group in this array"
    for step in steps:
        for _ in range(LIMIT_TRIALS):
            perm = stim.random_perm(bench.rng)
            groups = bench.model.active_groups(step)
            state = stim.limit_state(bench.rng, ROWS, ROW_BASE, groups)
            await bench.load(state, step, extreme_share=0.8)
            await bench.run_step(step, perm, bench.rng.choice(["random", "follow"]))
    peak = max(abs(value) for row in bench.model.state for value in row)
    assert peak > LIMIT // 2, "the limit states never came near the range"


@cocotb.test()
async def cols_zero_and_equal_rows(dut):
    """Zero columns with every direction +1, and all rows equal."""
    bench = ColsBench(dut, random.Random(SEED_QR_COLS_SPECIAL))
    await bench.start()
    zero = [[0] * WORK_COLS for _ in range(ROWS)]
    for step in STEPS:
        perm = stim.random_perm(bench.rng)
        await bench.load(zero, step, extreme_share=0.5)
        await bench.run_step(step, perm, "plus")
        assert all(value == 0 for row in bench.model.state for value in row)
        await bench.load(stim.equal_rows_state(bench.rng, ROWS), step)
        await bench.run_step(step, perm, bench.rng.choice(["random", "follow", "plus"]))


@cocotb.test()
async def cols_hold_after_reset(dut):
    """After reset no row belongs to a group, so the state holds until a resolve registers the next table."""
    bench = ColsBench(dut, random.Random(SEED_QR_COLS_RESET))
    await bench.start()
    step = active_steps()[0]
    await bench.load(stim.random_state(bench.rng, ROWS), step)
    await FallingEdge(dut.clk)
    bench.drive_idle()
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await bench.idle(1)
    for index in range(1, len(PAIR_SHIFTS) + 1):

        def drive(index=index):
            dut.cols_pair.value = 1
            dut.cols_pair_idx.value = index
            dut.cols_first.value = int(index == 1)
            dut.cols_step.value = step

        await bench.cycle(drive, lambda: None, f"pair {index} after reset")

    def resolve():
        dut.cols_resolve.value = 1
        dut.cols_step.value = step - 1

    await bench.cycle(resolve, lambda: None, "resolve after reset")
    await bench.run_step(step, stim.random_perm(bench.rng), "random")


def test_reference_matches_project_model():
    """The testbench's reference, with converging directions, equals the project model's group step."""
    rng = np.random.default_rng(SEED_QR_COLS_REFERENCE)
    assert {size: GAIN[size] for size in PLAN_GAINS} == PLAN_GAINS
    for _ in range(REFERENCE_BLOCKS):
        size = int(rng.integers(2, 5))
        block = rng.integers(-(1 << 26), 1 << 26, (1, size, WORK_COLS)) >> rng.integers(0, 26)
        expected = qr_real_model.rotate_group(block.copy())[0]
        rows = [list(map(int, row)) for row in block[0]]
        if rows[0][0] < 0:
            rows[0] = [-value for value in rows[0]]
        for shifts in PAIR_SHIFTS + ((CORRECTION_SHIFT,),):
            for shift in shifts:
                signs = [1] + [sign_of(sign_bit(row[0])) for row in rows[1:]]
                columns = [micro_step([row[col] for row in rows], shift, signs) for col in range(WORK_COLS)]
                rows = [[columns[col][row] for col in range(WORK_COLS)] for row in range(size)]
        rows = [[(value * GAIN[size]) >> 16 for value in row] for row in rows]
        for row in rows[1:]:
            row[0] = 0
        assert rows == expected.tolist()
        assert all(abs(value) < LIMIT for row in rows for value in row)


def test_formats_match_include():
    """The testbench's pair packing and gains are those of the include file."""
    assert stim.include_value("SLV_QR_WORK_W") == stim.CARRY_W
    for size, gain in PLAN_GAINS.items():
        assert stim.include_value(f"SLV_QR_GAIN{size}") == gain


def csd_digits(value):
    """Nonzero digits of the canonical signed-digit form of a positive integer."""
    count = 0
    while value:
        if value % 2:
            value -= 2 - value % 4
            count += 1
        value //= 2
    return count


def test_gain_table_holds_every_digit():
    """The compensation table of the arithmetic include has a slot for every digit of each gain."""
    slots = stim.include_value("SLV_QR_GAIN_SLOTS", "slv_qr_arith.vh")
    counts = {size: csd_digits(gain) for size, gain in PLAN_GAINS.items()}
    assert max(counts.values()) == slots, f"{slots} slots for gains with {counts} digits"


@pytest.mark.parametrize("config", sorted(CONFIGS))
def test_qr_cols(config):
    rows, base = CONFIGS[config]
    slv_runner.run(f"qr_cols_{config}", "slv_qr_cols", "test_qr_cols", Path(__file__).parent, SOURCES,
                   SEED_QR_COLS_BUILD, parameters={"ROWS": rows, "ROW_BASE": base},
                   extra_env={"SLV_QR_COLS_ROWS": str(rows), "SLV_QR_COLS_BASE": str(base)})
