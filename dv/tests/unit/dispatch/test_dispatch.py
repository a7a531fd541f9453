import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from common import slv_runner
from dispatch_model import (DispatchModel, DrainModel, LANE_IN_LAT, ISSUE_SPACING, LANE_PERIOD,
                            NUM_LANE, pack_desc, random_desc, tile_beats)

SEED_DISPATCH_RANDOM = 5101
SEED_DISPATCH_STALL = 5102
SEED_DISPATCH_RESET = 5103
SEED_DISPATCH_BUILD = 5100

CLOCK_NS = 4
FIFO_BEATS = int(os.environ.get("SLV_DSP_FIFO_BEATS", "128"))
SMALL_FIFO_BEATS = 40
DRAIN_DELAY = 195
H_BITS = 512
Y_BITS = 512


class DispatchBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = DispatchModel(fifo_beats=FIFO_BEATS)
        self.drain = DrainModel(self.rng, DRAIN_DELAY)
        self.cycle = 0
        self.offer = None
        self.offer_gap = 0
        self.pending = {}
        self.cs_reply = {}
        self.y_hold = 0
        self.issue_cycles = []
        self.lane_cycles = [[] for _ in range(NUM_LANE)]
        self.starts_seen = 0
        self.beat_blocked = 0
        self.side_blocked = 0
        self.offer_prob = 1.0
        self.beats_choice = None

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst_n.value = 0
        dut.ing_issue.value = 0
        dut.out_beat_ret.value = 0
        dut.out_tile_ret.value = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.cycle += 1
        self.check_schedule()
        self.issue_cycles = []
        self.lane_cycles = [[] for _ in range(NUM_LANE)]
        self.model.reset()
        self.drain.clear()
        self.pending.clear()
        self.cs_reply.clear()
        dut.rst_n.value = 1

    def new_offer(self):
        beats = self.beats_choice(self.rng) if self.beats_choice else None
        self.offer = random_desc(self.rng, beats)
        self.dut.ing_tile_desc.value = pack_desc(self.offer)

    async def run(self, cycles):
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle
            self.check_outputs(cycle)

            # ingest side
            if self.offer is None:
                if self.offer_gap:
                    self.offer_gap -= 1
                elif self.rng.random() < self.offer_prob:
                    self.new_offer()
                else:
                    self.dut.ing_tile_desc.value = pack_desc(random_desc(self.rng))
            dut.ing_tile_y.value = self.y_hold
            dut.cs_h.value = self.cs_reply.pop(cycle, self.rng.getrandbits(H_BITS))
            beat_ret, tile_ret = self.drain.step(cycle)
            dut.out_beat_ret.value = beat_ret
            dut.out_tile_ret.value = tile_ret
            dut.ing_issue.value = 0
            await Timer(1, "ns")

            desc = self.offer if self.offer is not None else None
            granted = int(dut.dsp_can_issue.value)
            if desc is not None:
                expected = self.model.can_issue(cycle, desc)
                assert granted == int(expected), f"cycle {cycle}: can_issue {granted}, model {expected}"
                if not expected and self.model.beat_credit < tile_beats(desc):
                    self.beat_blocked += 1
                if not expected and self.model.side_credit == 0:
                    self.side_blocked += 1
            if desc is not None and granted:
                dut.ing_issue.value = 1
                await Timer(1, "ns")
                assert int(dut.dsp_can_issue.value) == granted, "can_issue follows ing_issue"
                assert int(dut.dsp_cs_rd.value) == 1
                assert int(dut.dsp_cs_tile.value) == desc["tile"]
                lane = self.model.issue(cycle, desc)
                self.drain.add(cycle, tile_beats(desc))
                y = self.rng.getrandbits(Y_BITS)
                h = self.rng.getrandbits(H_BITS)
                self.y_hold = y
                self.cs_reply[cycle + 2] = h
                self.pending[cycle + LANE_IN_LAT] = (lane, desc, y, h)
                self.issue_cycles.append(cycle)
                self.offer = None
                self.offer_gap = self.rng.choice([0, 0, 0, 1, 5, 12])
            else:
                assert int(dut.dsp_cs_rd.value) == 0
            self.model.give_back(beat_ret, tile_ret)

    def check_outputs(self, cycle):
        dut = self.dut
        start = int(dut.dsp_lane_start.value)
        expect = self.pending.pop(cycle, None)
        if expect is None:
            assert start == 0, f"cycle {cycle}: unexpected lane start {start:03b}"
        else:
            lane, desc, y, h = expect
            assert start == 1 << lane, f"cycle {cycle}: lane start {start:03b}, expected lane {lane}"
            assert int(dut.dsp_lane_desc.value) == pack_desc(desc)
            assert int(dut.dsp_lane_y.value) == y
            assert int(dut.dsp_lane_h.value) == h
            self.lane_cycles[lane].append(cycle)
            self.starts_seen += 1
        ev = int(dut.dsp_ev_tile.value)
        assert ev == int((cycle - 1) in self.issue_cycles[-2:]), f"cycle {cycle}: event pulse"

    def check_schedule(self):
        for before, after in zip(self.issue_cycles, self.issue_cycles[1:]):
            assert after - before >= ISSUE_SPACING
        for cycles in self.lane_cycles:
            for before, after in zip(cycles, cycles[1:]):
                assert after - before >= LANE_PERIOD


async def start(dut, seed):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, "ns").start())
    bench = DispatchBench(dut, seed)
    dut.ing_tile_desc.value = 0
    dut.ing_tile_y.value = 0
    dut.cs_h.value = 0
    await bench.reset()
    return bench


@cocotb.test()
async def dispatch_random(dut):
    """Random offers and beat counts, sink mostly ready: every cycle's grant against the model."""
    bench = await start(dut, SEED_DISPATCH_RANDOM)
    bench.drain.ready_prob = 0.9
    await bench.run(6000)
    bench.drain.ready_prob = 0.5
    await bench.run(4000)
    bench.check_schedule()
    assert bench.starts_seen > 300
    dut._log.info("issues %d, blocked by beat credit %d, by side credit %d cycles",
                  bench.starts_seen, bench.beat_blocked, bench.side_blocked)


@cocotb.test()
async def dispatch_credit_stall(dut):
    """Long sink stalls with 1-beat and 8-beat tiles mixed, so both credits run out."""
    bench = await start(dut, SEED_DISPATCH_STALL)
    bench.beats_choice = lambda rng: rng.choice([1, 8, 8, 1, 2, 6])
    for phase in range(6):
        bench.drain.ready_prob = 1.0
        bench.drain.stall_left = 600
        await bench.run(1200)
        bench.beats_choice = (lambda rng: 1) if phase % 2 else (lambda rng: rng.choice([1, 8]))
    bench.check_schedule()
    dut._log.info("issues %d, blocked by beat credit %d, by side credit %d cycles",
                  bench.starts_seen, bench.beat_blocked, bench.side_blocked)
    assert bench.side_blocked > 100, "side credit never ran out"
    if FIFO_BEATS < 8 * 16:
        assert bench.beat_blocked > 100, "beat credit never ran out"


@cocotb.test()
async def dispatch_reset_mid_traffic(dut):
    """Reset in mid-traffic, then an offer in the first cycle after reset."""
    bench = await start(dut, SEED_DISPATCH_RESET)
    bench.drain.ready_prob = 0.3
    await bench.run(900)
    for _ in range(3):
        await bench.reset(cycles=bench.rng.randint(1, 4))
        bench.offer = None
        bench.offer_gap = 0
        bench.new_offer()
        issued_before = bench.starts_seen + len(bench.pending)
        await bench.run(2)
        assert len(bench.pending) >= 1 or bench.starts_seen > issued_before, "no issue after reset"
        await bench.run(bench.rng.randint(300, 700))
    bench.check_schedule()


def test_dispatch():
    rtl = slv_runner.RTL
    slv_runner.run("dispatch", "slv_dispatch", "test_dispatch", Path(__file__).parent,
                   [rtl / "front" / "slv_dispatch.v", rtl / "common" / "slv_tile_beats.v"],
                   SEED_DISPATCH_BUILD,
                   extra_sources=[rtl / "checkers" / "slv_dispatch_chk.sv"])


def test_dispatch_small_fifo():
    """With fewer credit beats than 16 full tiles the beat credit, not the side queue, holds issue."""
    rtl = slv_runner.RTL
    slv_runner.run("dispatch_small_fifo", "slv_dispatch", "test_dispatch", Path(__file__).parent,
                   [rtl / "front" / "slv_dispatch.v", rtl / "common" / "slv_tile_beats.v"],
                   SEED_DISPATCH_BUILD,
                   extra_sources=[rtl / "checkers" / "slv_dispatch_chk.sv"],
                   parameters={"FIFO_BEATS": SMALL_FIFO_BEATS},
                   testcase="dispatch_credit_stall",
                   extra_env={"SLV_DSP_FIFO_BEATS": str(SMALL_FIFO_BEATS)})
