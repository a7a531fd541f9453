import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from common import slv_runner
import output_model

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "dispatch"))
from dispatch_model import DispatchModel, LANE_IN_LAT, NUM_LANE, pack_desc, random_desc  # noqa: E402

SEED_OUTPUT_RANDOM = 6101
SEED_OUTPUT_TIMING = 6102
SEED_OUTPUT_MIXED = 6103
SEED_OUTPUT_RESET = 6104
SEED_OUTPUT_BUILD = 6100
SEED_OUTPUT_LATE = 6105
SEED_OUTPUT_DEADLINES = 6106

CLOCK_NS = 4
CONST = output_model.include_constants()
LANE_LLR_LAT = CONST["SLV_LANE_LLR_LAT"]
VEC_PERIOD = CONST["SLV_VEC_PERIOD"]
TILE_LAT = CONST["SLV_TILE_LAT"]
LLR_VEC_W = CONST["SLV_LLR_VEC_W"]
LLR_MAX = (1 << 12) - 1
DESC = output_model.include_constants(("slv_params.vh", "slv_tile_desc.vh"))
USER = output_model.include_constants(("slv_params.vh", "slv_axis.vh"))
CYCLE_MOD = 1 << 32
# the cycle count wraps early in every test
CYCLE_START = CYCLE_MOD - 4000


def random_llr(rng):
    pick = rng.random()
    if pick < 0.15:
        return rng.choice([-4096, -4095, 4095, -4080, 4079, 4080, 4064, -4065])
    if pick < 0.35:
        return rng.randint(-40, 40)
    return rng.randint(-4096, 4095)


class OutputBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = DispatchModel()
        self.cycle = 0
        self.starts = {}
        self.vectors = {}
        self.expected = []
        self.offer = None
        self.offer_prob = 1.0
        self.beats_choice = None
        self.ready_prob = 1.0
        self.stall_left = 0
        self.stall_prob = 0.0
        self.check_timing = False
        self.beats_seen = 0
        self.tiles_seen = 0
        self.max_wait = 0
        self.erased = 0
        # deadlines draw from their own generator, so the tile sequence of each seed is kept
        self.deadline_rng = random.Random(seed * 10000 + SEED_OUTPUT_DEADLINES)
        self.late_expected = None
        self.late_seen = 0
        self.on_time_seen = 0

    def now(self, cycle):
        return (CYCLE_START + cycle) % CYCLE_MOD

    def deadline_fields(self, desc, cycle):
        """Strobe cycle and deadline of a tile, mostly near the tile's own latency, some far off."""
        rng = self.deadline_rng
        pick = rng.random()
        if pick < 0.1:
            desc["strobe"] = rng.getrandbits(32)
        elif pick < 0.2:
            desc["strobe"] = (self.now(cycle) + rng.randint(1, 1000)) % CYCLE_MOD
        else:
            desc["strobe"] = (self.now(cycle) - rng.randint(0, 60)) % CYCLE_MOD
        desc["deadline"] = rng.randint(150, 320) if rng.random() < 0.9 else rng.getrandbits(16)

    @staticmethod
    def packed(desc):
        return pack_desc(desc) | desc.get("strobe", 0) << DESC["SLV_TD_CYCLE_LSB"]

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst_n.value = 0
        dut.port_en.value = 0
        dut.dsp_lane_start.value = 0
        dut.lane_llr_valid.value = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.cycle += 1
            assert int(dut.m_llr_tvalid.value) == 0
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        self.cycle += 1
        assert int(dut.m_llr_tvalid.value) == 0
        dut.port_en.value = 1
        self.model.reset()
        self.starts.clear()
        self.vectors.clear()
        self.expected.clear()
        self.offer = None

    def issue_tile(self, cycle):
        if self.offer is None:
            if self.rng.random() >= self.offer_prob:
                return
            beats = self.beats_choice(self.rng) if self.beats_choice else None
            self.offer = random_desc(self.rng, beats)
        desc = self.offer
        if not self.model.can_issue(cycle, desc):
            return
        self.offer = None
        self.deadline_fields(desc, cycle)
        lane = self.model.issue(cycle, desc)
        start = cycle + LANE_IN_LAT
        self.starts[start] = (lane, desc)
        vectors = []
        for vec in range(4):
            if desc["erase"] and self.rng.random() < 0.8:
                values = [0] * 32
            else:
                values = [random_llr(self.rng) for _ in range(32)]
            vectors.append(values)
            self.vectors.setdefault(start + LANE_LLR_LAT + vec * VEC_PERIOD, []).append((lane, values))
        if desc["erase"]:
            self.erased += 1
        for index, beat in enumerate(output_model.tile_beats(desc, vectors)):
            beat["issue"] = cycle
            beat["desc"] = desc
            beat["index"] = index
            beat["count"] = len(output_model.tile_llrs(desc, vectors)) // 16 + 1
            self.expected.append(beat)

    def drive_lanes(self, cycle):
        dut = self.dut
        start = self.starts.pop(cycle, None)
        if start is None:
            dut.dsp_lane_start.value = 0
            noise = random_desc(self.rng)
            self.deadline_fields(noise, self.cycle)
            dut.dsp_lane_desc.value = self.packed(noise)
        else:
            lane, desc = start
            dut.dsp_lane_start.value = 1 << lane
            dut.dsp_lane_desc.value = self.packed(desc)
        valid = 0
        bus = self.rng.getrandbits(NUM_LANE * LLR_VEC_W)
        for lane, values in self.vectors.pop(cycle, []):
            valid |= 1 << lane
            bus &= ~(((1 << LLR_VEC_W) - 1) << (lane * LLR_VEC_W))
            bus |= output_model.pack_vector(values) << (lane * LLR_VEC_W)
        dut.lane_llr_valid.value = valid
        dut.lane_llr.value = bus

    def sink_ready(self):
        if self.stall_left:
            self.stall_left -= 1
            return 0
        if self.rng.random() < self.stall_prob:
            self.stall_left = self.rng.randint(200, 900)
            return 0
        return int(self.rng.random() < self.ready_prob)

    async def run(self, cycles, issue=True):
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle
            if issue:
                self.issue_tile(cycle)
            self.drive_lanes(cycle)
            ready = self.sink_ready()
            dut.m_llr_tready.value = ready
            dut.tm_cycle.value = self.now(cycle)
            await Timer(1, "ns")
            self.check_late(cycle)
            valid = int(dut.m_llr_tvalid.value)
            beat_ret = int(dut.out_beat_ret.value)
            tile_ret = int(dut.out_tile_ret.value)
            assert beat_ret == (valid & ready), f"cycle {cycle}: beat return"
            if valid and ready:
                self.check_beat(cycle, tile_ret)
            else:
                assert tile_ret == 0
            self.model.give_back(beat_ret, tile_ret)

    def check_late(self, cycle):
        """The late-output pulse of the TLAST beat taken in the cycle before, with its fields."""
        dut = self.dut
        expected, self.late_expected = self.late_expected, None
        pulse = int(dut.out_ev_late_output.value)
        assert pulse == int(expected is not None), f"cycle {cycle}: late output {pulse}, expected {expected}"
        if expected is not None:
            got = dict(alloc=int(dut.out_ev_alloc.value), rnti=int(dut.out_ev_rnti.value),
                       slot=int(dut.out_ev_slot.value), sym=int(dut.out_ev_sym.value))
            assert got == expected, f"cycle {cycle}: late output fields {got}, expected {expected}"

    def judge_last(self, cycle, desc):
        """Late when the beat is taken more than the deadline after the strobe, counted modulo 2^32."""
        elapsed = (self.now(cycle) - desc["strobe"]) % CYCLE_MOD
        if elapsed > desc["deadline"]:
            self.late_expected = {name: desc[name] for name in ("alloc", "rnti", "slot", "sym")}
            self.late_seen += 1
        else:
            self.on_time_seen += 1

    def check_beat(self, cycle, tile_ret):
        dut = self.dut
        assert self.expected, f"cycle {cycle}: beat with none expected"
        beat = self.expected.pop(0)
        where = f"cycle {cycle}, tile issued {beat['issue']}, beat {beat['index']}"
        keep = int(dut.m_llr_tkeep.value)
        assert keep == beat["keep"], f"{where}: tkeep {keep:04x}, expected {beat['keep']:04x}"
        data = int(dut.m_llr_tdata.value)
        mask = 0
        for byte in range(16):
            if keep >> byte & 1:
                mask |= 0xFF << (8 * byte)
        assert data & mask == beat["data"], f"{where}: tdata {data & mask:032x}, expected {beat['data']:032x}"
        assert int(dut.m_llr_tlast.value) == beat["last"], f"{where}: tlast"
        if beat["last"]:
            self.judge_last(cycle, beat["desc"])
        assert int(dut.m_llr_tuser.value) == beat["user"], f"{where}: tuser"
        assert tile_ret == beat["tile_end"], f"{where}: tile return"
        if self.check_timing:
            beats_after = 0
            for later in self.expected:
                if later["issue"] != beat["issue"]:
                    break
                beats_after += 1
            due = beat["issue"] + TILE_LAT - beats_after
            assert cycle == due, f"{where}: on the port in cycle {cycle}, due {due}"
        self.max_wait = max(self.max_wait, cycle - beat["issue"])
        self.beats_seen += 1
        self.tiles_seen += beat["tile_end"]

    async def drain(self, limit=4000):
        self.stall_left = 0
        self.stall_prob = 0.0
        self.ready_prob = 1.0
        for _ in range(limit):
            if not self.expected and not self.vectors and not self.starts:
                break
            await self.run(1, issue=False)
        assert not self.expected, f"{len(self.expected)} beats never left"
        await self.run(20, issue=False)


async def start(dut, seed):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, "ns").start())
    bench = OutputBench(dut, seed)
    dut.m_llr_tready.value = 0
    dut.lane_llr.value = 0
    dut.dsp_lane_desc.value = 0
    await bench.reset()
    return bench


@cocotb.test()
async def output_random_backpressure(dut):
    """Random tiles and a sink with random readiness and long stalls, every beat against the model."""
    bench = await start(dut, SEED_OUTPUT_RANDOM)
    bench.ready_prob = 0.7
    bench.stall_prob = 0.002
    await bench.run(9000)
    await bench.drain()
    dut._log.info("beats %d, tiles %d, erased %d, longest issue to beat %d cycles",
                  bench.beats_seen, bench.tiles_seen, bench.erased, bench.max_wait)
    assert bench.tiles_seen > 300


@cocotb.test()
async def output_exact_timing(dut):
    """Sink always ready: every beat leaves in its exact cycle, the last one SLV_TILE_LAT after issue."""
    bench = await start(dut, SEED_OUTPUT_TIMING)
    bench.check_timing = True
    await bench.run(8000)
    await bench.drain()
    dut._log.info("beats %d, tiles %d, tile latency %d cycles", bench.beats_seen, bench.tiles_seen,
                  TILE_LAT)
    assert bench.tiles_seen > 400


@cocotb.test()
async def output_mixed_one_eight(dut):
    """1-beat and 8-beat tiles mixed at the highest issue rate, with long sink stalls."""
    bench = await start(dut, SEED_OUTPUT_MIXED)
    bench.beats_choice = lambda rng: rng.choice([1, 8])
    bench.ready_prob = 0.9
    bench.stall_prob = 0.003
    await bench.run(9000)
    await bench.drain()
    dut._log.info("beats %d, tiles %d", bench.beats_seen, bench.tiles_seen)
    assert bench.tiles_seen > 250


@cocotb.test()
async def output_late_at_the_limit(dut):
    """Deadlines met exactly, missed by one cycle and across the wrap of the cycle count, under backpressure."""
    bench = await start(dut, SEED_OUTPUT_LATE)
    bench.stall_prob = 0.0005

    def limit_fields(desc, cycle):
        # the tile's last beat is due TILE_LAT cycles after issue with the sink ready
        desc["strobe"] = (bench.now(cycle) - bench.deadline_rng.randint(0, 3)) % CYCLE_MOD
        desc["deadline"] = TILE_LAT + bench.deadline_rng.randint(-2, 6)

    bench.deadline_fields = limit_fields
    await bench.run(12000)
    await bench.drain()
    dut._log.info("last beats late %d, on time %d", bench.late_seen, bench.on_time_seen)
    assert bench.late_seen > 50 and bench.on_time_seen > 50


@cocotb.test()
async def output_reset_mid_traffic(dut):
    """Reset with tiles in the lanes and the fifo, then traffic again from the first cycle after."""
    bench = await start(dut, SEED_OUTPUT_RESET)
    bench.ready_prob = 0.5
    for _ in range(3):
        await bench.run(bench.rng.randint(400, 1200))
        await bench.reset(cycles=bench.rng.randint(1, 4))
    bench.check_timing = True
    bench.ready_prob = 1.0
    await bench.run(1500)
    await bench.drain()
    assert bench.tiles_seen > 50


def test_output():
    rtl = slv_runner.RTL
    sources = [rtl / "back" / "slv_output.v", rtl / "back" / "slv_output_lane.v",
               rtl / "back" / "slv_output_port.v", rtl / "common" / "slv_tile_beats.v",
               rtl / "common" / "slv_ram_1r1w.v", rtl / "sim" / "fakeregfile_128x64.v"]
    slv_runner.run("output", "slv_output", "test_output", Path(__file__).parent, sources,
                   SEED_OUTPUT_BUILD, extra_sources=[rtl / "checkers" / "slv_output_chk.sv"])
