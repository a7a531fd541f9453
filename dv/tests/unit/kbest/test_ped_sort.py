import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from common import slv_runner

SEED_PED_SORT = 5103
CLK_PERIOD_PS = 2714
DEPTH = 10
ROUNDS = 300
PED_W = 24
TAG_W = 4
PED_MAX = (1 << PED_W) - 1


class SortModel:
    """Stable ascending list: a new entry goes after every entry with an equal or smaller key."""

    def __init__(self):
        self.entries = []

    def insert(self, key, tag):
        pos = len(self.entries)
        for i, (k, _) in enumerate(self.entries):
            if k > key:
                pos = i
                break
        self.entries.insert(pos, (key, tag))


def random_key(rng, floor=0):
    if rng.random() < 0.1:
        return rng.choice([PED_MAX, floor])
    return min(PED_MAX, floor + rng.randrange(0, 40))


async def step(dut, clear=0, ins=(), pop=0, rep=None):
    """Drive one cycle from a falling edge and return at the next falling edge."""
    dut.ps_clear.value = clear
    valid = 0
    keys = 0
    tags = 0
    for n, (key, tag) in enumerate(ins):
        valid |= 1 << n
        keys |= key << (n * PED_W)
        tags |= tag << (n * TAG_W)
    dut.ps_ins_valid.value = valid
    dut.ps_ins_key.value = keys
    dut.ps_ins_tag.value = tags
    dut.ps_pop.value = pop
    dut.ps_rep_valid.value = int(rep is not None)
    dut.ps_rep_key.value = rep[0] if rep else 0
    dut.ps_rep_tag.value = rep[1] if rep else 0
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)


def head(dut):
    if not int(dut.ps_head_valid.value):
        return None
    return (int(dut.ps_head_key.value), int(dut.ps_head_tag.value))


@cocotb.test()
async def random_streams(dut):
    """Random fills of one or two entries per cycle, then pops with and without replacement."""
    rng = random.Random(SEED_PED_SORT)
    cocotb.start_soon(Clock(dut.clk, CLK_PERIOD_PS, "ps").start())
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    await step(dut)
    dut.rst_n.value = 1
    await step(dut)
    checks = 0
    for _ in range(ROUNDS):
        model = SortModel()
        total = rng.randint(1, DEPTH)
        first = True
        while len(model.entries) < total:
            count = min(rng.choice([1, 2]), total - len(model.entries))
            ins = [(random_key(rng), rng.randrange(1 << TAG_W)) for _ in range(count)]
            await step(dut, clear=int(first), ins=ins)
            first = False
            for key, tag in ins:
                model.insert(key, tag)
            got = head(dut)
            assert got == model.entries[0], f"after insert: rtl {got} model {model.entries[0]}"
            assert int(dut.ps_count.value) == len(model.entries)
            checks += 1
        for _ in range(rng.randint(1, DEPTH + 2)):
            if not model.entries:
                assert head(dut) is None
                break
            popped = model.entries.pop(0)
            rep = None
            if rng.random() < 0.6:
                rep = (random_key(rng, popped[0]), rng.randrange(1 << TAG_W))
                model.insert(*rep)
            await step(dut, pop=1, rep=rep)
            got = head(dut)
            expected = model.entries[0] if model.entries else None
            assert got == expected, f"after pop: rtl {got} model {expected}"
            assert int(dut.ps_count.value) == len(model.entries)
            checks += 1
    dut._log.info(f"{checks} head checks")


def test_ped_sort():
    slv_runner.run("ped_sort", "slv_ped_sort", "test_ped_sort", Path(__file__).parent,
                   [slv_runner.RTL / "lane" / "slv_ped_sort.v"], SEED_PED_SORT,
                   extra_sources=[slv_runner.RTL / "checkers" / "slv_ped_sort_chk.sv"])
