import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

from common import slv_runner

SEED_TIMING = 3301
SEED_TIMING_SOAK = 3307
SEED_TIMING_SOAK_HOLD = 3308

CLOCK_NS = 10
NUM_SYM = 14
SLOT_MOD = 256
ALL_SEEN = (1 << NUM_SYM) - 1
CYCLE_MOD = 1 << 32
SOAK_CYCLES = 20000


class TimingModel:
    """Cycle model of the timing controller, from its written contract."""

    def __init__(self):
        self.capture = 0
        self.pend_valid = 0
        self.act_valid = 0
        self.deferred = 0
        self.slot_next = 0
        self.pend_slot = 0
        self.act_slot = 0
        self.seen = 0
        self.next_symbol = None
        self.stamps = [None] * NUM_SYM
        # the cycle count is 0 in the first cycle after reset, and the cycle stamps are reset
        self.cycle = 0
        self.cycle_stamps = [0] * NUM_SYM

    def wr_slot(self):
        return self.pend_slot if self.pend_valid else self.slot_next

    def outputs(self, commit_ok, hold, ts_sym):
        due = int(self.pend_valid and commit_ok and not self.capture)
        later_strobe = self.pend_valid or self.capture
        return dict(
            tm_capture=self.capture,
            tm_commit_due=due,
            tm_commit=int(due and not hold),
            tm_pend_valid=self.pend_valid,
            tm_act_valid=self.act_valid,
            tm_deferred=self.deferred,
            tm_slot_next=self.slot_next,
            tm_pend_slot=self.pend_slot,
            tm_act_slot=self.act_slot,
            tm_strobe_seen=ALL_SEEN if later_strobe else self.seen,
            tm_wr_slot=self.wr_slot(),
            tm_ev_slot_skipped=int(bool(self.capture and self.pend_valid)),
            tm_ts=self.stamps[ts_sym] if ts_sym < NUM_SYM else 0,
            tm_cycle=self.cycle,
            tm_cycle_ts=self.cycle_stamps[ts_sym] if ts_sym < NUM_SYM else 0,
        )

    def edge(self, slot_strobe, symbol_strobe, time_count, slot_load, slot_value, commit_ok, hold):
        """Advance one edge; returns the expected tm_wr_retag of the cycle just ended."""
        commit = self.pend_valid and commit_ok and not self.capture and not hold
        replaced = self.capture and self.pend_valid
        before = self.wr_slot()

        # a held commit counts as deferred
        if commit:
            self.deferred = 0
        elif self.pend_valid and (not commit_ok or hold):
            self.deferred = 1

        if self.capture:
            self.pend_slot = self.slot_next
            self.pend_valid = 1
            self.slot_next = (self.slot_next + 1) % SLOT_MOD
        elif commit:
            self.act_slot = self.pend_slot
            self.act_valid = 1
            self.pend_valid = 0
        if slot_load:
            self.slot_next = slot_value

        if slot_strobe:
            self.seen = 1
            self.next_symbol = 1
            self.stamps[0] = time_count
            self.cycle_stamps[0] = self.cycle
        elif symbol_strobe and self.next_symbol is not None and self.next_symbol < NUM_SYM:
            self.seen |= 1 << self.next_symbol
            self.stamps[self.next_symbol] = time_count
            self.cycle_stamps[self.next_symbol] = self.cycle
            self.next_symbol += 1
        self.capture = slot_strobe
        self.cycle = (self.cycle + 1) % CYCLE_MOD

        return int(bool(replaced or (not commit and self.wr_slot() != before)))


class TimingBench:
    def __init__(self, dut):
        self.dut = dut
        self.model = TimingModel()
        self.time = 1000
        self.cycles = 0
        self.counts = dict(tm_capture=0, tm_commit=0, tm_commit_due=0, tm_ev_slot_skipped=0, tm_wr_retag=0)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.rst_n.value = 0
        self.drive(0, 0, 0, 0, 0, 0, 0)
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        self.model.cycle = 1

    def drive(self, slot_strobe, symbol_strobe, slot_load, slot_value, commit_ok, hold, ts_sym):
        dut = self.dut
        dut.slot_strobe.value = slot_strobe
        dut.symbol_strobe.value = symbol_strobe
        dut.time_count.value = self.time
        dut.host_armed.value = random.randrange(2)
        dut.host_slot_load.value = slot_load
        dut.host_slot_value.value = slot_value
        dut.ing_commit_ok.value = commit_ok
        dut.cs_irc_hold.value = hold
        dut.ing_ts_sym.value = ts_sym

    async def step(self, slot_strobe=0, symbol_strobe=0, slot_load=0, slot_value=0, commit_ok=1, hold=0,
                   ts_sym=None):
        dut, model = self.dut, self.model
        if ts_sym is None:
            ts_sym = random.randrange(16)
        self.drive(slot_strobe, symbol_strobe, slot_load, slot_value, commit_ok, hold, ts_sym)
        await Timer(1, "ns")
        expected = model.outputs(commit_ok, hold, ts_sym)
        errors = []
        for name, value in expected.items():
            if value is None:
                continue
            got = int(getattr(dut, name).value)
            if got != value:
                errors.append(f"{name} = {got:#x}, expected {value:#x} at cycle {self.cycles}")
        retag = model.edge(slot_strobe, symbol_strobe, self.time, slot_load, slot_value, commit_ok, hold)
        if int(dut.tm_wr_retag.value) != retag:
            errors.append(f"tm_wr_retag at cycle {self.cycles}")
        for name in self.counts:
            self.counts[name] += int(getattr(dut, name).value)

        # a mismatch is raised after the edge, so that the checker reports the same cycle first
        await RisingEdge(dut.clk)
        assert not errors, "; ".join(errors)
        self.time += random.randrange(1, 40)
        self.cycles += 1

    async def idle(self, cycles, **kwargs):
        for _ in range(cycles):
            await self.step(**kwargs)

    async def slot(self, symbol_gap=6, commit_ok=1, first_symbol_strobe=1):
        """A slot strobe with symbol 0, then symbols 1 to 13."""
        await self.step(slot_strobe=1, symbol_strobe=first_symbol_strobe, commit_ok=commit_ok)
        for _ in range(NUM_SYM - 1):
            await self.idle(symbol_gap, commit_ok=commit_ok)
            await self.step(symbol_strobe=1, commit_ok=commit_ok)


@cocotb.test()
async def timing_strobes_and_timestamps(dut):
    """Strobe counting, the seen mask and every timestamp over three slots."""
    random.seed(SEED_TIMING)
    bench = TimingBench(dut)
    await bench.start()
    await bench.idle(3, symbol_strobe=0)
    await bench.step(symbol_strobe=1)
    await bench.idle(3)
    for first_symbol_strobe in (1, 0, 1):
        await bench.slot(first_symbol_strobe=first_symbol_strobe)
        await bench.idle(4)
        for symbol in range(NUM_SYM + 2):
            await bench.step(ts_sym=symbol)
    # strobes past symbol 13 change nothing
    for _ in range(3):
        await bench.step(symbol_strobe=1)
        await bench.step()
    assert bench.counts["tm_capture"] == 3
    assert bench.counts["tm_commit"] == 3


@cocotb.test()
async def timing_commit_gating(dut):
    """The commit waits for ing_commit_ok, never in a capture cycle, and reports the deferral."""
    random.seed(SEED_TIMING)
    bench = TimingBench(dut)
    await bench.start()
    await bench.step(slot_strobe=1, symbol_strobe=1, commit_ok=1)
    await bench.idle(1, commit_ok=1)
    await bench.idle(3, commit_ok=1)
    await bench.step(slot_strobe=1, symbol_strobe=1, commit_ok=0)
    await bench.idle(20, commit_ok=0)
    await bench.idle(5, commit_ok=1)
    # commit_ok held high through the capture cycle
    await bench.step(slot_strobe=1, symbol_strobe=1, commit_ok=1)
    await bench.idle(5, commit_ok=1)
    # toggling commit_ok
    await bench.step(slot_strobe=1, commit_ok=0)
    for value in (0, 0, 1):
        await bench.step(commit_ok=value)
    await bench.idle(3)
    assert bench.counts["tm_commit"] == 4


@cocotb.test()
async def timing_skipped_slot_and_loads(dut):
    """A second strobe before the commit, slot loads with and without a pending table."""
    random.seed(SEED_TIMING)
    bench = TimingBench(dut)
    await bench.start()

    # load with no pending table retags, an equal value does not
    await bench.step(slot_load=1, slot_value=40)
    await bench.idle(2)
    await bench.step(slot_load=1, slot_value=40)
    await bench.idle(2)

    # two strobes before the commit
    await bench.step(slot_strobe=1, symbol_strobe=1, commit_ok=0)
    await bench.idle(8, commit_ok=0)
    await bench.step(slot_strobe=1, symbol_strobe=1, commit_ok=0)
    await bench.idle(8, commit_ok=0)

    # load while pending: no retag, the pending tag stays
    await bench.step(slot_load=1, slot_value=200, commit_ok=0)
    await bench.idle(3, commit_ok=0)
    await bench.idle(2, commit_ok=1)

    # load in the capture cycle, with and without a pending table
    await bench.step(slot_strobe=1, commit_ok=0)
    await bench.step(slot_load=1, slot_value=7, commit_ok=0)
    await bench.idle(3, commit_ok=0)
    await bench.step(slot_strobe=1, commit_ok=0)
    await bench.step(slot_load=1, slot_value=90, commit_ok=0)
    await bench.idle(3, commit_ok=1)

    # load in the commit cycle, and wrap of the slot number
    await bench.step(slot_load=1, slot_value=255)
    await bench.step(slot_strobe=1, commit_ok=0)
    await bench.idle(2, commit_ok=0)
    await bench.step(slot_load=1, slot_value=3, commit_ok=1)
    await bench.idle(3)
    assert bench.counts["tm_ev_slot_skipped"] == 2
    assert bench.counts["tm_wr_retag"] >= 3


@cocotb.test()
async def timing_commit_hold(dut):
    """The hold keeps a due commit back and counts as deferral, and a replacing capture ends the due cycles."""
    random.seed(SEED_TIMING)
    bench = TimingBench(dut)
    await bench.start()
    await bench.step(slot_strobe=1, symbol_strobe=1, hold=1)
    await bench.idle(6, hold=1)
    assert bench.counts["tm_commit"] == 0 and bench.counts["tm_commit_due"] == 5
    assert bench.model.deferred == 1
    await bench.idle(2)
    assert bench.counts["tm_commit"] == 1

    # a slot strobe during the hold replaces the pending table, the commit is not due in the capture cycle
    await bench.step(slot_strobe=1, symbol_strobe=1, hold=1)
    await bench.idle(4, hold=1)
    await bench.step(slot_strobe=1, hold=1)
    await bench.step(hold=1)
    await bench.idle(3, hold=0)
    assert bench.counts["tm_commit"] == 2 and bench.counts["tm_ev_slot_skipped"] == 1

    # the hold alone never makes a commit due
    due_before = bench.counts["tm_commit_due"]
    await bench.step(slot_strobe=1, symbol_strobe=1, commit_ok=0, hold=1)
    await bench.idle(5, commit_ok=0, hold=1)
    assert bench.counts["tm_commit_due"] == due_before
    await bench.idle(3)
    assert bench.counts["tm_commit"] == 3


@cocotb.test()
async def timing_random_soak(dut):
    """Random strobes, loads and commit_ok, every output checked every cycle."""
    rng = random.Random(SEED_TIMING_SOAK)
    hold_rng = random.Random(SEED_TIMING_SOAK_HOLD)
    random.seed(SEED_TIMING_SOAK)
    bench = TimingBench(dut)
    await bench.start()
    last = dict(slot_strobe=0, symbol_strobe=0, slot_load=0)
    commit_ok = 1
    hold = 0
    held = 0
    while bench.cycles < SOAK_CYCLES:
        slot_strobe = int(not last["symbol_strobe"] and rng.random() < 0.01)
        symbol_strobe = int(slot_strobe or (not last["symbol_strobe"] and rng.random() < 0.08))
        slot_load = int(not last["slot_load"] and rng.random() < 0.005)
        if rng.random() < 0.05:
            commit_ok = int(rng.random() < 0.6)
        if hold_rng.random() < 0.1:
            hold = int(hold_rng.random() < 0.3)
        held += int(bool(bench.model.pend_valid and commit_ok and not bench.model.capture and hold))
        last = dict(slot_strobe=slot_strobe, symbol_strobe=symbol_strobe, slot_load=slot_load)
        await bench.step(slot_strobe=slot_strobe, symbol_strobe=symbol_strobe, slot_load=slot_load,
                         slot_value=rng.randrange(SLOT_MOD), commit_ok=commit_ok, hold=hold)
    dut._log.info("soak: %s over %d cycles, %d of them due and held", bench.counts, bench.cycles, held)
    assert bench.counts["tm_ev_slot_skipped"] > 0 and bench.counts["tm_commit"] > 0 and held > 0


@cocotb.test()
async def timing_reset_mid_slot(dut):
    """Reset with a pending table and a half-seen slot, then strobes from the first cycle after it."""
    random.seed(SEED_TIMING)
    bench = TimingBench(dut)
    await bench.start()
    await bench.slot(symbol_gap=2)
    await bench.idle(2)
    await bench.step(slot_strobe=1, symbol_strobe=1, commit_ok=0)
    await bench.idle(3, commit_ok=0)
    await bench.step(symbol_strobe=1, commit_ok=0)
    await bench.step(slot_load=1, slot_value=77, commit_ok=0)

    await Timer(CLOCK_NS // 2, "ns")
    dut.rst_n.value = 0
    dut.slot_strobe.value = 1
    dut.symbol_strobe.value = 1
    # the host's load pulse is a flop, low while the host is in reset
    dut.host_slot_load.value = 0
    await RisingEdge(dut.clk)
    await Timer(1, "ns")
    for name in ("tm_capture", "tm_commit", "tm_commit_due", "tm_pend_valid", "tm_act_valid", "tm_deferred", "tm_slot_next",
                 "tm_strobe_seen", "tm_wr_retag", "tm_ev_slot_skipped"):
        assert int(getattr(dut, name).value) == 0, name
    stamps = bench.model.stamps
    bench.model = TimingModel()
    bench.model.stamps = stamps
    dut.slot_strobe.value = 0
    dut.symbol_strobe.value = 0
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1

    # symbol strobes before the first slot strobe are ignored
    await bench.step(symbol_strobe=1)
    await bench.idle(2)
    await bench.slot(symbol_gap=1, commit_ok=0)
    await bench.idle(3, commit_ok=1)
    for symbol in range(NUM_SYM):
        await bench.step(ts_sym=symbol)


def test_timing():
    rtl = slv_runner.RTL
    slv_runner.run("timing", "slv_timing", "test_timing", Path(__file__).parent,
                   [rtl / "front" / "slv_timing.v"], SEED_TIMING,
                   extra_sources=[rtl / "checkers" / "slv_timing_chk.sv"])
