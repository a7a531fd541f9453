import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from common import slv_runner
from model import irc_model

SEED_WHITEN_BUILD = 3410
SEED_WHITEN_RANDOM = 3411
SEED_WHITEN_EXTREMES = 3412

# nearest even period in picoseconds, the clock generator needs equal halves
CLOCK_PS = 2714
WHITEN_LATENCY = 2
VALUES = 16
ANTENNAS = 4


def pack_matrix(codes):
    return sum((code & 0xFFFF) << (16 * index) for index, code in enumerate(codes))


def pack_vector(samples):
    return sum(((re & 0xFFFF) | (im & 0xFFFF) << 16) << (32 * k) for k, (re, im) in enumerate(samples))


def unpack_vector(word):
    def signed16(value):
        return value - (1 << 16) if value >> 15 else value
    return [(signed16(word >> (32 * k) & 0xFFFF), signed16(word >> (32 * k + 16) & 0xFFFF)) for k in range(ANTENNAS)]


def random_code(rng, extreme):
    if extreme:
        return rng.choice([-32768, 32767, -32767, 0, 1, -1])
    return rng.randint(-32768, 32767)


async def run_stream(dut, rng, count, extreme):
    """One RE a cycle, a new matrix with every twelfth RE and random gaps, against the model."""
    Clock(dut.clk, CLOCK_PS, unit="ps").start()
    dut.rst_n.value = 0
    dut.wh_in_valid.value = 0
    dut.wh_in_load.value = 0
    dut.wh_in_en.value = 0
    dut.wh_in_y.value = 0
    dut.wh_in_tag.value = 0
    dut.wh_in_wm.value = 0
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1

    expected = {}
    wm, enabled = None, False
    sent = checked = 0
    cycle = 0
    while checked < count:
        await RisingEdge(dut.clk)
        cycle += 1
        valid = sent < count and rng.random() < 0.8
        load = valid and sent % 12 == 0
        dut.wh_in_valid.value = int(valid)
        dut.wh_in_load.value = int(load)
        if load:
            wm = [random_code(rng, extreme) for _ in range(VALUES)]
            enabled = rng.random() < 0.75
            dut.wh_in_wm.value = pack_matrix(wm)
            dut.wh_in_en.value = int(enabled)
        if valid:
            samples = [(random_code(rng, extreme), random_code(rng, extreme)) for _ in range(ANTENNAS)]
            dut.wh_in_y.value = pack_vector(samples)
            dut.wh_in_tag.value = sent % 4
            want = irc_model.whiten_vector(wm, samples) if enabled else samples
            expected[cycle + WHITEN_LATENCY] = (want, sent % 4)
            sent += 1
        await ReadOnly()
        out_valid = int(dut.wh_out_valid.value)
        want = expected.pop(cycle, None)
        assert out_valid == int(want is not None), f"cycle {cycle}: output valid {out_valid}"
        if want is not None:
            got = unpack_vector(int(dut.wh_out_y.value))
            assert got == want[0], f"cycle {cycle}: {got} != {want[0]}"
            assert int(dut.wh_out_tag.value) == want[1]
            checked += 1
    dut._log.info(f"{checked} REs compared with the model")


@cocotb.test()
async def whiten_random(dut):
    """Random matrices and samples, whitening on for three PRBs in four."""
    await run_stream(dut, random.Random(SEED_WHITEN_RANDOM), 6000, extreme=False)


@cocotb.test()
async def whiten_extremes(dut):
    """Full-scale codes, so that the sums reach both saturation limits."""
    await run_stream(dut, random.Random(SEED_WHITEN_EXTREMES), 3000, extreme=True)


def test_irc_whiten():
    rtl = slv_runner.RTL
    slv_runner.run("irc_whiten", "slv_irc_whiten", "test_irc_whiten", Path(__file__).parent,
                   [rtl / "front" / "slv_irc_whiten.v"], SEED_WHITEN_BUILD,
                   extra_sources=[rtl / "checkers" / "slv_irc_whiten_chk.sv"])
