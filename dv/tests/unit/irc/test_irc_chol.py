import random
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from common import slv_runner
from model import irc_model

SEED_CHOL_BUILD = 3530
SEED_CHOL_ANY_INPUT = 3531

CLOCK_PS = 2714
ENGINE_CYCLE_LIMIT = 200
ANY_INPUT_CASES = 4000
EDGE_CODES = (-32768, 32767, 16384, -16384, 1, -1, 0)
EDGE_NVARS = (0, 1, 2, 0x8000, 0xFFFF)
EDGE_CEXPS = (-32, -31, -1, 0, 1, 30, 31)
REPORTED_MISMATCHES = 4


def pack(codes, width):
    return sum((code & ((1 << width) - 1)) << (width * index) for index, code in enumerate(codes))


def unpack(word, width, count):
    return [irc_model.signed(word >> (width * index), width) for index in range(count)]


def random_input(rng):
    """Sixteen codes, exponent, noise variance and loading from anywhere in their formats."""
    shape = rng.random()
    if shape < 0.3:
        cov = [rng.randrange(-32768, 32768) for _ in range(irc_model.VALUES)]
    elif shape < 0.6:
        cov = [rng.choice(EDGE_CODES) for _ in range(irc_model.VALUES)]
    else:
        cov = [rng.randrange(0, 32768) for _ in range(irc_model.DIAG)]
        cov += [rng.randrange(-2048, 2048) for _ in range(irc_model.VALUES - irc_model.DIAG)]
    cexp = rng.choice(EDGE_CEXPS) if rng.random() < 0.5 else rng.randrange(-32, 32)
    nvar = rng.choice(EDGE_NVARS) if rng.random() < 0.3 else rng.randrange(1 << 16) >> rng.randrange(16)
    return cov, cexp, nvar, rng.randrange(1 << irc_model.LOAD_SHIFT_W), rng.randrange(2)


async def factorize(dut, cov, cexp, nvar, load_shift, load_enable):
    """One start, then W, e and the floor pulses once the engine is idle again."""
    dut.chol_cov.value = pack(cov, irc_model.COV_W)
    dut.chol_cexp.value = cexp & ((1 << irc_model.CEXP_W) - 1)
    dut.chol_nvar.value = nvar
    dut.chol_load_en.value = load_enable
    dut.chol_load_shift.value = load_shift
    dut.chol_start.value = 1
    await RisingEdge(dut.clk)
    dut.chol_start.value = 0
    floors = 0
    for _ in range(ENGINE_CYCLE_LIMIT):
        await ReadOnly()
        floors += int(dut.chol_floor.value)
        busy = int(dut.chol_busy.value)
        await RisingEdge(dut.clk)
        if not busy:
            break
    else:
        raise AssertionError(f"engine still busy after {ENGINE_CYCLE_LIMIT} cycles")
    await ReadOnly()
    floors += int(dut.chol_floor.value)
    wm = unpack(int(dut.chol_wm.value), irc_model.WM_W, irc_model.VALUES)
    e = irc_model.signed(int(dut.chol_wexp.value), irc_model.WEXP_W)
    await RisingEdge(dut.clk)
    return wm, e, floors


@cocotb.test()
async def engine_any_input(dut):
    """Codes, exponents, noise variances and loading from the whole of their formats, W and e bit-exact."""
    rng = random.Random(SEED_CHOL_ANY_INPUT)
    Clock(dut.clk, CLOCK_PS, unit="ps").start()
    dut.rst_n.value = 0
    dut.chol_start.value = 0
    for _ in range(2):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    mismatches = []
    for _ in range(ANY_INPUT_CASES):
        case = random_input(rng)
        wm, e, floors = await factorize(dut, *case)
        want = irc_model.prb_whitening(case[0], case[1] & ((1 << irc_model.CEXP_W) - 1), *case[2:])
        if (wm, e, floors) != (want.wm, want.e, want.floored):
            mismatches.append(f"cov {case[0]} cexp {case[1]} nvar {case[2]} shift {case[3]} enable {case[4]}: "
                              f"W {wm} e {e} floors {floors}, expected W {want.wm} e {want.e} "
                              f"floors {want.floored}")
    assert not mismatches, f"{len(mismatches)} of {ANY_INPUT_CASES} differ, first: " + \
        "\n".join(mismatches[:REPORTED_MISMATCHES])


# cocotb tests that fail against the engine, with the reason
EXPECTED_FAILURES = {}


@pytest.mark.parametrize("testcase", [
    pytest.param(name, marks=pytest.mark.xfail(strict=True, reason=EXPECTED_FAILURES[name]))
    if name in EXPECTED_FAILURES else name for name in ("engine_any_input",)])
def test_irc_chol(testcase):
    front = slv_runner.RTL / "front"
    sources = [front / name for name in ("slv_irc_chol.v", "slv_irc_rsqrt.v", "slv_irc_sched.v", "slv_irc_seed.v")]
    checkers = [slv_runner.RTL / "checkers" / name for name in ("slv_irc_chol_chk.sv", "slv_irc_rsqrt_chk.sv")]
    slv_runner.run(f"irc_chol_{testcase}", "slv_irc_chol", "test_irc_chol", Path(__file__).parent, sources,
                   SEED_CHOL_BUILD, extra_sources=checkers, testcase=testcase)
