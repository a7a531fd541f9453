import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from common import slv_runner
from model import nrec_model

SEED_NREC_BUILD = 3310
SEED_NREC_SWEEP = 3311

# nearest even period in picoseconds, the clock generator needs equal halves
CLOCK_PS = 2714
NREC_LATENCY = 3
TAG_MASK = 0x1F
CODES = 1 << nrec_model.NVAR_W


@cocotb.test()
async def nrec_sweep(dut):
    """Every variance code, one a cycle, against the bit-exact model at a latency of three."""
    Clock(dut.clk, CLOCK_PS, unit="ps").start()
    dut.rst_n.value = 0
    dut.nrec_in_valid.value = 0
    dut.nrec_in_var.value = 0
    dut.nrec_in_tag.value = 0
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    codes = list(range(CODES))
    random.Random(SEED_NREC_SWEEP).shuffle(codes)
    sent = {}
    checked = 0
    for cycle in range(CODES + NREC_LATENCY + 2):
        await RisingEdge(dut.clk)
        if cycle < CODES:
            dut.nrec_in_valid.value = 1
            dut.nrec_in_var.value = codes[cycle]
            dut.nrec_in_tag.value = cycle & TAG_MASK
            sent[cycle] = codes[cycle]
        else:
            dut.nrec_in_valid.value = 0
        await ReadOnly()
        if int(dut.nrec_out_valid.value):
            origin = cycle - NREC_LATENCY
            assert origin in sent, f"result at cycle {cycle} has no input {NREC_LATENCY} cycles earlier"
            code = sent.pop(origin)
            assert int(dut.nrec_out.value) == nrec_model.nrec_word(code), f"nrec of {code:#06x}"
            assert int(dut.nrec_out_tag.value) == origin & TAG_MASK
            checked += 1
    assert checked == CODES


def test_nrec_model_precision():
    """The model against 1/x in floating point over every input code, within one unit in the last place."""
    worst = 0.0
    for code in range(CODES):
        mant, exp = nrec_model.nrec(code)
        assert (1 << nrec_model.MANT_FRAC) <= mant < (1 << nrec_model.MANT_W)
        exact = (1 << nrec_model.NVAR_FRAC) / max(code, 1)
        error_ulp = abs(nrec_model.value(mant, exp) - exact) / 2.0 ** (exp - nrec_model.MANT_FRAC)
        worst = max(worst, error_ulp)
    assert worst < 1.0, f"worst error {worst} ulp"


def test_nrec():
    rtl = slv_runner.RTL
    slv_runner.run("nrec", "slv_nrec", "test_nrec", Path(__file__).parent,
                   [rtl / "front" / "slv_nrec.v", rtl / "front" / "slv_chan_nrec_seed.v"], SEED_NREC_BUILD,
                   parameters={"TAG_W": 5})
