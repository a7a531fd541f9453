import itertools
from pathlib import Path

import cocotb
from cocotb.triggers import Timer

from common import slv_runner

SEED_TILE_BEATS = 1701


@cocotb.test()
async def tile_beats_exhaustive(dut):
    for vmask, layers, mod in itertools.product(range(16), range(1, 5), range(4)):
        dut.tb_vmask.value = vmask
        dut.tb_layers.value = layers
        dut.tb_mod.value = mod
        await Timer(1, "ns")
        llrs = bin(vmask).count("1") * layers * (2 * mod + 2)
        assert int(dut.tb_llrs.value) == llrs
        assert int(dut.tb_beats.value) == -(-llrs // 16)


def test_tile_beats():
    slv_runner.run("tile_beats", "slv_tile_beats", "test_tile_beats", Path(__file__).parent,
                   [slv_runner.RTL / "common" / "slv_tile_beats.v"], SEED_TILE_BEATS)
