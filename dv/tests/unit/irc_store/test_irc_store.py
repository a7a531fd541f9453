import random
from collections import Counter
from dataclasses import dataclass
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from common import slv_runner
from irc_store_model import IrcStoreModel, StoreCycle
from model import spec_constants as spec

SEED_STORE_BUILD = 3430
SEED_STORE_MIXED = 3431
SEED_STORE_RETAG_HEAVY = 3432
SEED_STORE_SWAP_READS = 3433
SEED_STORE_RESET_MID_RUN = 3434
SEED_STORE_PAST_LAST_PRB = 3435
SEED_STORE_RETAG_DIRECTED = 3436

INC = spec.read_includes(spec.INCLUDE_FILES + ("slv_irc.vh",))
NUM_PRB = INC["SLV_NUM_PRB"]
NUM_BANK = INC["SLV_NUM_BANK"]
ENTRY_W = INC["SLV_WS_ENTRY_W"]
PRB_SPACE = 1 << INC["SLV_WS_AW"]
READ_LATENCY = INC["SLV_WS_RD_LAT"]
LAST_PRB = NUM_PRB - 1

# nearest even period in picoseconds, the clock generator needs equal halves
CLOCK_PS = 2714
# prbs at the depth and range edges are always in the pool of a random run
EDGE_PRBS = (0, 1, 254, 255, 256, 257, LAST_PRB - 1, LAST_PRB)
POOL_SIZE = 24
SAME_PRB_CLEAR = 0.25
POOL_SHARE = 0.8


@dataclass
class Mix:
    """Probabilities per cycle. A swap or a retag takes the cycle alone, as the channel store sends them."""
    swap: float
    retag: float
    write: float
    clear: float
    read: float
    past_end: float = 0.03


class StoreBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = IrcStoreModel(NUM_PRB, NUM_BANK)
        self.act = 0
        self.cycle = 0
        self.expected = {}
        self.stats = Counter()
        others = [prb for prb in range(NUM_PRB) if prb not in EDGE_PRBS]
        self.pool = sorted(EDGE_PRBS + tuple(self.rng.sample(others, POOL_SIZE - len(EDGE_PRBS))))

    @property
    def wr(self):
        return (self.act + 1) % NUM_BANK

    def drive_idle(self):
        dut = self.dut
        dut.ws_act_bank.value = self.act
        dut.ws_wr_bank.value = self.wr
        dut.ws_swap.value = 0
        dut.ws_retag.value = 0
        dut.ws_wr_en.value = 0
        dut.ws_wr_prb.value = 0
        dut.ws_wr_entry.value = 0
        dut.ws_clr_en.value = 0
        dut.ws_clr_prb.value = 0
        dut.ws_rd_en.value = 0
        dut.ws_rd_prb.value = 0

    async def start(self):
        dut = self.dut
        Clock(dut.clk, CLOCK_PS, unit="ps").start()
        dut.rst_n.value = 0
        self.drive_idle()
        await self.reset(3)

    async def reset(self, cycles):
        """Reset taken in the middle of a cycle, checked to clear the read valid at once."""
        dut = self.dut
        self.model.reset()
        self.act = 0
        self.expected.clear()
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            self.cycle += 1
            dut.rst_n.value = 0
            self.drive_idle()
            await ReadOnly()
            assert int(dut.ws_rd_valid.value) == 0, f"cycle {self.cycle}: read valid high in reset"
        self.stats["resets"] += 1

    async def step(self, **command):
        """One cycle: drive its inputs after the edge, check the read that returns in it, advance the model."""
        dut = self.dut
        await RisingEdge(dut.clk)
        self.cycle += 1
        step = StoreCycle(self.act, self.wr, **command)
        dut.rst_n.value = 1
        self.drive_idle()
        dut.ws_swap.value = int(step.swap)
        dut.ws_retag.value = int(step.retag)
        if step.write is not None:
            dut.ws_wr_en.value = 1
            dut.ws_wr_prb.value = step.write[0]
            dut.ws_wr_entry.value = step.write[1]
        if step.clear is not None:
            dut.ws_clr_en.value = 1
            dut.ws_clr_prb.value = step.clear
        if step.read is not None:
            dut.ws_rd_en.value = 1
            dut.ws_rd_prb.value = step.read
        await ReadOnly()
        self.check_read()

        self.count(step)
        result = self.model.clock(step)
        if result is not None:
            self.expected[self.cycle + READ_LATENCY] = (step.read, step.swap, result)
        if step.swap:
            self.act = step.wr_bank
        return result

    def check_read(self):
        dut = self.dut
        expected = self.expected.pop(self.cycle, None)
        if expected is None:
            return
        prb, in_swap, (valid, entry) = expected
        got_valid = int(dut.ws_rd_valid.value)
        assert got_valid == int(valid), f"cycle {self.cycle}: prb {prb} read valid {got_valid}, model {int(valid)}"
        if valid:
            got = int(dut.ws_rd_entry.value)
            assert got == entry, f"cycle {self.cycle}: prb {prb} entry {got:#x}, model {entry:#x}"
        self.stats["reads"] += 1
        self.stats["valid reads"] += int(valid)
        self.stats["valid reads in a swap"] += int(valid and in_swap)

    def count(self, step):
        if step.retag and self.model.valid_count(step.wr_bank):
            self.stats["retags of a filled bank"] += 1
        if step.swap and self.model.valid_count(step.act_bank):
            self.stats["swaps of a filled bank"] += 1
        if step.write is not None and step.clear == step.write[0]:
            self.stats["write and clear of one prb"] += 1
        if step.read is not None and step.read > LAST_PRB:
            self.stats["reads past the last prb"] += 1

    def pick_prb(self):
        if self.rng.random() < POOL_SHARE:
            return self.rng.choice(self.pool)
        return self.rng.randrange(NUM_PRB)

    def draw(self, mix):
        rng = self.rng
        command = {}
        event = rng.random()
        if event < mix.swap:
            command["swap"] = True
        elif event < mix.swap + mix.retag:
            command["retag"] = True
        else:
            if rng.random() < mix.write:
                command["write"] = (self.pick_prb(), rng.getrandbits(ENTRY_W))
            if rng.random() < mix.clear:
                same = "write" in command and rng.random() < SAME_PRB_CLEAR
                command["clear"] = command["write"][0] if same else self.pick_prb()
        if rng.random() < mix.read:
            past_end = rng.random() < mix.past_end
            command["read"] = rng.randrange(NUM_PRB, PRB_SPACE) if past_end else self.pick_prb()
        return command

    async def run(self, mix, cycles):
        for _ in range(cycles):
            await self.step(**self.draw(mix))

    async def finish(self):
        for _ in range(READ_LATENCY):
            await self.step()
        assert not self.expected, f"reads left unchecked: {sorted(self.expected)}"
        self.dut._log.info("%s", dict(self.stats))

    def require(self, **floors):
        """Each kind of event must have happened at least this often, so the run checked what it names."""
        for name, floor in floors.items():
            count = self.stats[name.replace("_", " ")]
            assert count >= floor, f"{name.replace('_', ' ')}: {count}, below {floor}"


MIXED = Mix(swap=0.02, retag=0.02, write=0.35, clear=0.15, read=0.7)
RANDOM_CYCLES = 20000


@cocotb.test()
async def random_mixed(dut):
    """Swaps, retags, writes, clears and reads at random, every read against the model."""
    bench = StoreBench(dut, SEED_STORE_MIXED)
    await bench.start()
    await bench.run(MIXED, RANDOM_CYCLES)
    await bench.finish()
    bench.require(valid_reads=1500, retags_of_a_filled_bank=150, valid_reads_in_a_swap=15,
                  write_and_clear_of_one_prb=100, reads_past_the_last_prb=150)


@cocotb.test()
async def random_retag_heavy(dut):
    """Retags three times as often as swaps, with long runs of writes between them."""
    bench = StoreBench(dut, SEED_STORE_RETAG_HEAVY)
    await bench.start()
    await bench.run(Mix(swap=0.01, retag=0.03, write=0.5, clear=0.1, read=0.6), RANDOM_CYCLES)
    await bench.finish()
    bench.require(valid_reads=1000, retags_of_a_filled_bank=400, valid_reads_in_a_swap=5)


@cocotb.test()
async def random_swap_reads(dut):
    """Frequent swaps with a read in most swap cycles, which sees the bank that becomes active."""
    bench = StoreBench(dut, SEED_STORE_SWAP_READS)
    await bench.start()
    await bench.run(Mix(swap=0.08, retag=0.02, write=0.6, clear=0.1, read=0.9), RANDOM_CYCLES)
    await bench.finish()
    bench.require(valid_reads=1500, swaps_of_a_filled_bank=1000, valid_reads_in_a_swap=100)


@cocotb.test()
async def reset_mid_run(dut):
    """A reset in the middle of random traffic empties both banks and makes bank 0 active again."""
    bench = StoreBench(dut, SEED_STORE_RESET_MID_RUN)
    await bench.start()
    await bench.run(MIXED, 2500)
    before = [await bench.step(read=prb) for prb in range(NUM_PRB)]
    assert any(valid for valid, _ in before), "the active bank is empty before the reset"
    await bench.reset(4)
    after = [await bench.step(read=prb) for prb in range(NUM_PRB)]
    after.append(await bench.step(swap=True, read=bench.pool[0]))
    after += [await bench.step(read=prb) for prb in range(NUM_PRB)]
    assert not any(valid for valid, _ in after), "an entry is valid after the reset"
    await bench.run(MIXED, 2500)
    await bench.finish()
    bench.require(resets=2, valid_reads=300, retags_of_a_filled_bank=15)


@cocotb.test()
async def reads_past_last_prb(dut):
    """Reads of prbs 273 to 511 are invalid in either bank, in the swap cycle too."""
    bench = StoreBench(dut, SEED_STORE_PAST_LAST_PRB)
    rng = bench.rng
    await bench.start()
    past_end = []
    for prb in range(NUM_PRB):
        await bench.step(write=(prb, rng.getrandbits(ENTRY_W)))
    past_end.append(await bench.step(swap=True, read=NUM_PRB))
    for prb in range(NUM_PRB):
        await bench.step(write=(prb, rng.getrandbits(ENTRY_W)), read=prb)
    past_end += [await bench.step(read=prb) for prb in range(NUM_PRB, PRB_SPACE)]
    past_end.append(await bench.step(swap=True, read=PRB_SPACE - 1))
    past_end += [await bench.step(read=prb) for prb in range(NUM_PRB, PRB_SPACE)]
    assert all(result == (False, None) for result in past_end)
    await bench.run(Mix(swap=0.02, retag=0.01, write=0.5, clear=0.1, read=0.8, past_end=0.3), 3000)
    await bench.finish()
    bench.require(valid_reads=NUM_PRB, reads_past_the_last_prb=1000)


def valid_prbs(results):
    return [prb for prb, (valid, _) in enumerate(results) if valid]


@cocotb.test()
async def retag_clears_write_bank(dut):
    """A retag empties the write bank at once and leaves the active bank, and later writes are valid again."""
    bench = StoreBench(dut, SEED_STORE_RETAG_DIRECTED)
    rng = bench.rng
    await bench.start()

    # a retag, then a swap in the next cycle whose read sees the retagged bank
    kept = sorted(rng.sample(range(NUM_PRB), 40))
    for prb in kept:
        await bench.step(write=(prb, rng.getrandbits(ENTRY_W)))
    await bench.step(swap=True)
    retagged = sorted(set(rng.sample(range(NUM_PRB), 60)) | {0, LAST_PRB})
    for prb in retagged:
        await bench.step(write=(prb, rng.getrandbits(ENTRY_W)))
    seen = [await bench.step(read=prb) for prb in range(NUM_PRB)]
    assert valid_prbs(seen) == kept
    assert (await bench.step(retag=True, read=kept[0]))[0], "the retag cleared an entry of the active bank"
    swap_read = await bench.step(swap=True, read=retagged[1])
    assert swap_read == (False, None), "the read in the swap cycle sees an entry written before the retag"
    seen = [await bench.step(read=prb) for prb in range(NUM_PRB)]
    assert valid_prbs(seen) == [], "the retagged bank became active with valid entries"

    # the active bank keeps its entries through a retag, and only writes after it are valid
    first = sorted(rng.sample(range(NUM_PRB), 30))
    for prb in first:
        await bench.step(write=(prb, rng.getrandbits(ENTRY_W)))
    await bench.step(swap=True)
    for prb in rng.sample(range(NUM_PRB), 30):
        await bench.step(write=(prb, rng.getrandbits(ENTRY_W)))
    await bench.step(retag=True)
    seen = [await bench.step(read=prb) for prb in range(NUM_PRB)]
    assert valid_prbs(seen) == first
    rewritten = sorted(rng.sample(range(NUM_PRB), 10))
    for prb in rewritten:
        await bench.step(write=(prb, rng.getrandbits(ENTRY_W)))
    await bench.step(swap=True)
    seen = [await bench.step(read=prb) for prb in range(NUM_PRB)]
    assert valid_prbs(seen) == rewritten

    # two retags in a row, and a write in the next cycle
    await bench.step(write=(5, rng.getrandbits(ENTRY_W)))
    await bench.step(retag=True)
    await bench.step(retag=True)
    entry = rng.getrandbits(ENTRY_W)
    await bench.step(write=(7, entry))
    await bench.step(swap=True)
    seen = [await bench.step(read=prb) for prb in range(NUM_PRB)]
    assert [(prb, result) for prb, result in enumerate(seen) if result[0]] == [(7, (True, entry))]
    await bench.finish()


def test_model_retag_clears_write_bank_only():
    model = IrcStoreModel(NUM_PRB, NUM_BANK)
    model.clock(StoreCycle(0, 1, write=(3, 30)))
    model.clock(StoreCycle(0, 1, swap=True))
    model.clock(StoreCycle(1, 0, write=(4, 40)))
    model.clock(StoreCycle(1, 0, retag=True))
    assert model.valid == [set(), {3}]
    assert model.clock(StoreCycle(1, 0, read=3)) == (True, 30)
    assert model.clock(StoreCycle(1, 0, swap=True, read=4)) == (False, None)


def test_model_write_wins_over_clear():
    model = IrcStoreModel(NUM_PRB, NUM_BANK)
    model.clock(StoreCycle(0, 1, write=(9, 90), clear=9))
    model.clock(StoreCycle(0, 1, write=(10, 100), clear=11))
    model.clock(StoreCycle(0, 1, write=(11, 110)))
    model.clock(StoreCycle(0, 1, clear=10))
    assert model.valid[1] == {9, 11}


def test_model_swap_read_and_range():
    model = IrcStoreModel(NUM_PRB, NUM_BANK)
    model.clock(StoreCycle(0, 1, write=(LAST_PRB, 1)))
    assert model.clock(StoreCycle(0, 1, read=LAST_PRB)) == (False, None)
    assert model.clock(StoreCycle(0, 1, swap=True, read=LAST_PRB)) == (True, 1)
    assert model.clock(StoreCycle(1, 0, read=NUM_PRB)) == (False, None)
    model.clock(StoreCycle(1, 0, write=(0, 2)))
    model.reset()
    assert model.valid == [set(), set()]
    assert model.entries[0] == {0: 2}


def test_irc_store():
    rtl = slv_runner.RTL
    sources = [
        rtl / "front" / "slv_irc_store.v",
        rtl / "common" / "slv_ram_sp.v",
        rtl / "sim" / "fakeram7_256x256.v",
    ]
    slv_runner.run("irc_store", "slv_irc_store", "test_irc_store", Path(__file__).parent, sources,
                   SEED_STORE_BUILD, extra_sources=[rtl / "checkers" / "slv_irc_store_chk.sv"])
