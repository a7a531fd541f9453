import os
import random
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import qr_cols_stim as stim
from common import slv_runner
from qr_cols_model import LAST_STEP, LIMIT, WORK_COLS, FollowerModel
from model.qr_real_model import WORK_W

SEED_QR_CONV_BUILD = 4340
SEED_QR_CONV_RANDOM = 4341
SEED_QR_CONV_LIMITS = 4342
SEED_QR_CONV_SPECIAL = 4343
SEED_QR_CONV_CONVERGED = 4344

ROWS = int(os.environ.get("SLV_QR_CONV_ROWS", "8"))
ROW_BASE = int(os.environ.get("SLV_QR_CONV_BASE", "0"))
STEPS = range(1, LAST_STEP)
RANDOM_STATES = 300
LIMIT_STATES = 100
SPECIAL_STATES = 20
CONVERGED_STATES = 100

RTL = slv_runner.RTL
SOURCES = [RTL / "lane" / name for name in ("slv_qr_conv.v", "slv_qr_conv_row.v", "slv_qr_sign.v", "slv_qr_terms.v",
                                             "slv_qr_carry.v", "slv_qr_gain.v", "slv_qr_tree.v")]
CONFIGS = {"main": (8, 0), "tail": (3, 5)}


class ConvBench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.model = FollowerModel(ROWS, ROW_BASE)
        self.checked = 0
        self.nonzero = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.dut.rst_n.value = 0
        self.dut.conv_step.value = 0
        self.dut.conv_state.value = 0
        self.dut.conv_corr.value = 0
        self.dut.conv_perm.value = 0
        for _ in range(3):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    async def set_step(self, step):
        """The step is held from the cycle before the resolve cycle, as in the engine."""
        await FallingEdge(self.dut.clk)
        self.dut.conv_step.value = step
        await RisingEdge(self.dut.clk)

    async def check(self, step, state, corr, perm, extreme_share=0.2):
        """One resolve cycle: drive the registered state and compare every row's output."""
        await FallingEdge(self.dut.clk)
        self.model.load(state)
        self.dut.conv_state.value = stim.pack_state(state, self.rng, extreme_share)
        self.dut.conv_corr.value = stim.bits(corr)
        self.dut.conv_perm.value = stim.pack_perm(perm)
        expected = self.model.conversion(step, corr, perm)
        await ReadOnly()
        value = self.dut.conv_lead.value
        assert value.is_resolvable, "conv_lead has X or Z bits"
        word = int(value)
        for local in range(ROWS):
            got = (word >> (local * WORK_W)) & ((1 << WORK_W) - 1)
            if got >> (WORK_W - 1):
                got -= 1 << WORK_W
            assert got == expected[local], (f"step {step} row {local + ROW_BASE}: {got}, expected {expected[local]}, "
                                            f"perm {perm}, corr {corr}")
            self.checked += 1
            self.nonzero += expected[local] != 0
        return expected

    def random_corr(self):
        return [self.rng.getrandbits(1) for _ in range(ROWS)]


@cocotb.test()
async def conv_random_states(dut):
    """Every step, random states, splits, directions and column orders."""
    bench = ConvBench(dut, random.Random(SEED_QR_CONV_RANDOM))
    await bench.start()
    for step in STEPS:
        await bench.set_step(step)
        for _ in range(RANDOM_STATES):
            await bench.check(step, stim.random_state(bench.rng, ROWS), bench.random_corr(), stim.random_perm(bench.rng))
    assert bench.nonzero > bench.checked // 4, "too few rows with a nonzero result"


@cocotb.test()
async def conv_range_limits(dut):
    """Group columns at their largest norm, idle rows at +-(2^29 - 1), splits at the guard-bit limits."""
    bench = ConvBench(dut, random.Random(SEED_QR_CONV_LIMITS))
    await bench.start()
    peak = 0
    for step in STEPS:
        await bench.set_step(step)
        for _ in range(LIMIT_STATES):
            state = stim.limit_state(bench.rng, ROWS, ROW_BASE, bench.model.active_groups(step))
            expected = await bench.check(step, state, bench.random_corr(), stim.random_perm(bench.rng),
                                         extreme_share=0.8)
            peak = max([peak] + [abs(value) for value in expected])
    assert peak > LIMIT // 2, "no result came near the range limit"


@cocotb.test()
async def conv_zero_and_equal_rows(dut):
    """Zero columns with every direction +1, and all rows equal."""
    bench = ConvBench(dut, random.Random(SEED_QR_CONV_SPECIAL))
    await bench.start()
    zero = [[0] * WORK_COLS for _ in range(ROWS)]
    for step in STEPS:
        await bench.set_step(step)
        for _ in range(SPECIAL_STATES):
            perm = stim.random_perm(bench.rng)
            await bench.check(step, zero, [0] * ROWS, perm, extreme_share=0.5)
            await bench.check(step, stim.equal_rows_state(bench.rng, ROWS), bench.random_corr(), perm)


@cocotb.test()
async def conv_converged_columns(dut):
    """Leader columns already small below the leader, as after five pair cycles, with the correction
    directions taken from their signs or at random."""
    bench = ConvBench(dut, random.Random(SEED_QR_CONV_CONVERGED))
    await bench.start()
    for step in STEPS:
        await bench.set_step(step)
        for _ in range(CONVERGED_STATES):
            perm = stim.random_perm(bench.rng)
            state = stim.random_state(bench.rng, ROWS)
            for position, rows in bench.model.active_groups(step):
                for row in rows[1:]:
                    state[row - ROW_BASE][perm[position]] = bench.rng.randrange(-(1 << 12), 1 << 12)
            bench.model.load(state)
            corr = bench.model.leader_signs(step, perm) if bench.rng.random() < 0.5 else bench.random_corr()
            await bench.check(step, state, corr, perm)
    assert bench.checked == len(STEPS) * CONVERGED_STATES * ROWS


@pytest.mark.parametrize("config", sorted(CONFIGS))
def test_qr_conv(config):
    rows, base = CONFIGS[config]
    slv_runner.run(f"qr_conv_{config}", "slv_qr_conv", "test_qr_conv", Path(__file__).parent, SOURCES,
                   SEED_QR_CONV_BUILD, parameters={"ROWS": rows, "ROW_BASE": base},
                   extra_env={"SLV_QR_CONV_ROWS": str(rows), "SLV_QR_CONV_BASE": str(base)})
