import random
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer
from cocotbext.apb import Apb4Bus, ApbMaster

from common import slv_runner
from host_model import (DROP_MAX, EVENT_FIELDS, FIELDS, MASK32, NUM_ALLOC, NUM_CNT, NUM_IRQ, P, STATS_WORDS, HostModel,
                        read_include)

SEED_HOST = 2207
SEED_HOST_EVENTS = 2211
SEED_HOST_SOAK = 2213
SEED_HOST_TABLES = 2217
SEED_HOST_EVLOG = 2219
SEED_HOST_DECODE = 2221
SEED_HOST_DROPS = 2223

CLOCK_NS = 10
SOAK_CYCLES = 4000

HEADER = Path(__file__).resolve().parents[4] / "sw" / "slv_regs.h"

# radio time in the first cycle, it then counts one per cycle
TIME_START = 0x0000_00AB_FFFF_FFF0

# unmapped byte addresses sampled from every hole of the map
HOLE_ADDRESSES = [0x084, 0x088, 0x0A0, 0x0FC, 0x800, 0x804, 0xC00, 0xFFC]
MISALIGNED_ADDRESSES = [0x001, 0x002, 0x003, 0x005, 0x022, 0x031, 0x03F, 0x041, 0x102, 0x1FF, 0x203, 0x301,
                        0x401, 0x7FE]
REGISTER_ADDRESSES = ["SLV_REG_ID", "SLV_REG_SLOT_NEXT", "SLV_REG_ALLOC_COUNT", "SLV_REG_ARM", "SLV_REG_STATUS",
                      "SLV_REG_IRQ_STATUS", "SLV_REG_IRQ_MASK", "SLV_REG_CNT_CLEAR", "SLV_REG_IN_DEADLINE",
                      "SLV_REG_EVLOG_STATUS", "SLV_REG_STATS_STATUS", "SLV_REG_STATS_ACK", "SLV_REG_EVLOG_DATA0",
                      "SLV_REG_EVLOG_DATA1", "SLV_REG_EVLOG_DATA2", "SLV_REG_EVLOG_DATA3"]
EVLOG_DATA = [P["SLV_REG_EVLOG_DATA0"] + 4 * word for word in range(4)]
ALL_IRQ = (1 << NUM_IRQ) - 1
ALL_COUNTERS = (1 << NUM_CNT) - 1
DROPPED_COUNTER = P["SLV_REG_CNT_BASE"] + 4 * P["SLV_CNT_STATS_DROPPED"]
DROPPED_IRQ = 1 << P["SLV_IRQ_STATS_DROPPED"]


class HostBench:
    """Drives slv_host one clock at a time and checks every output against the model."""

    def __init__(self, dut):
        self.dut = dut
        self.model = HostModel()
        self.cycles = 0
        self.time = TIME_START
        self.rng = random.Random(SEED_HOST_EVENTS)
        page = [self.rng.getrandbits(32) for _ in range(STATS_WORDS)]
        self.model.st["page"] = page

    async def time_counter(self):
        """time_count counts one per cycle, changing just after each edge."""
        while True:
            self.dut.time_count.value = self.time
            await RisingEdge(self.dut.clk)
            self.time += 1

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.rst_n.value = 0
        dut.port_en.value = 0
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
            getattr(dut, "s_apb_" + name).value = 0
        dut.tm_capture.value = 0
        dut.tm_commit.value = 0
        dut.ev_pulse.value = 0
        dut.st_ev_publish.value = 0
        dut.st_ev_overrun.value = 0
        dut.st_ev_drop.value = 0
        dut.st_ev_drop_log.value = 0
        dut.st_rd_data.value = 0
        for name in EVENT_FIELDS:
            getattr(dut, name).value = 0
        cocotb.start_soon(self.time_counter())
        self.drive_timing()
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        dut.port_en.value = 1

    def drive_timing(self):
        tm = self.model.tm
        self.dut.tm_slot_next.value = tm["slot_next"]
        self.dut.tm_pend_valid.value = tm["pend_valid"]
        self.dut.tm_act_valid.value = tm["act_valid"]
        self.dut.tm_deferred.value = tm["deferred"]
        self.dut.tm_pend_slot.value = tm["pend_slot"]
        self.dut.tm_act_slot.value = tm["act_slot"]
        st = self.model.st
        self.dut.st_ready.value = st["ready"]
        self.dut.st_waiting.value = st["waiting"]
        self.dut.st_front_slot.value = st["front_slot"]
        self.dut.st_seq.value = st["seq"]

    def check_outputs(self):
        dut, model = self.dut, self.model
        assert int(dut.irq.value) == model.irq, f"irq at cycle {self.cycles}"
        assert int(dut.host_armed.value) == model.armed, f"host_armed at cycle {self.cycles}"
        assert int(dut.host_slot_load.value) == model.slot_load, f"host_slot_load at cycle {self.cycles}"
        if model.slot_load:
            assert int(dut.host_slot_value.value) == model.slot_value
        assert int(dut.host_act_table.value) == model.act_table(), f"host_act_table at cycle {self.cycles}"
        assert int(dut.host_in_deadline.value) == model.in_deadline, f"host_in_deadline at cycle {self.cycles}"

    async def step(self, phase=None, access=None, capture=0, commit=0, events=0, port_en=1, fields=None,
                   publish=0, overrun=0, drop=0, drop_log=0):
        """One cycle: drive inputs after the edge, check outputs, then take the next edge."""
        dut, model = self.dut, self.model
        dut.port_en.value = port_en
        dut.tm_capture.value = capture
        dut.tm_commit.value = commit
        dut.ev_pulse.value = events
        dut.st_ev_publish.value = publish
        dut.st_ev_overrun.value = overrun
        dut.st_ev_drop.value = drop
        dut.st_ev_drop_log.value = drop_log
        if fields is None:
            fields = {name: self.rng.getrandbits(width) for name, width in EVENT_FIELDS.items()}
        for name, value in fields.items():
            getattr(dut, name).value = value
        fields = dict(fields, tm_pend_slot=model.tm["pend_slot"])
        self.drive_timing()
        if access is not None:
            write, addr, data, strb = access
            dut.s_apb_psel.value = 1
            dut.s_apb_penable.value = int(phase == "access")
            dut.s_apb_pwrite.value = write
            dut.s_apb_paddr.value = addr
            dut.s_apb_pwdata.value = data
            dut.s_apb_pstrb.value = strb
            dut.s_apb_pprot.value = random.randrange(8)
        else:
            dut.s_apb_psel.value = 0
            dut.s_apb_penable.value = 0
        await Timer(1, "ns")
        # the statistics unit answers the registered word index within the cycle
        word = int(dut.host_st_rd_word.value)
        dut.st_rd_data.value = model.st["page"][word]
        await Timer(1, "ns")
        self.check_outputs()
        assert int(dut.s_apb_pready.value) == port_en
        completing = access is not None and phase == "access" and port_en
        response = None
        if completing:
            response = (int(dut.s_apb_pslverr.value), int(dut.s_apb_prdata.value))
            assert word == (access[1] >> 2) & 0xFF, f"host_st_rd_word {word:#x} for {access[1]:#05x}"
        else:
            assert int(dut.s_apb_pslverr.value) == 0
        time_now = int(dut.time_count.value)
        expected = model.cycle(access if completing else None, capture, commit, events, fields, time_now, publish,
                               overrun, drop, drop_log)
        assert int(dut.host_st_ack.value) == model.st_ack, f"host_st_ack at cycle {self.cycles}"
        if completing:
            error, rdata = expected
            assert response[0] == int(error), f"pslverr for {access}"
            if not access[0]:
                assert response[1] == rdata, f"read {access[1]:#05x}: {response[1]:#x} != {rdata:#x}"
        await RisingEdge(dut.clk)
        self.cycles += 1
        return response

    async def access(self, write, addr, data=0, strb=0xF, capture=0, commit=0, events=0,
                     setup_capture=0, setup_commit=0, setup_events=0, **kwargs):
        """One APB transfer, the setup cycle and then the access cycle."""
        await self.step("setup", (write, addr, data, strb), setup_capture, setup_commit, setup_events)
        return await self.step("access", (write, addr, data, strb), capture, commit, events, **kwargs)

    async def stats_responder(self):
        """Answers host_st_rd_word from the page, for accesses made outside step()."""
        while True:
            await RisingEdge(self.dut.clk)
            await Timer(1, "ns")
            self.dut.st_rd_data.value = self.model.st["page"][int(self.dut.host_st_rd_word.value)]

    async def write(self, addr, data, strb=0xF, **kwargs):
        return await self.access(1, addr, data, strb, **kwargs)

    async def read(self, addr, **kwargs):
        return await self.access(0, addr, **kwargs)

    async def idle(self, cycles=1, **kwargs):
        for _ in range(cycles):
            await self.step(**kwargs)

    async def write_entry(self, entry, fields):
        values = {name: 0 for name, *_ in FIELDS}
        values.update(fields)
        for word in range(4):
            data = 0
            for name, field_word, lsb, width, _ in FIELDS:
                if field_word == word:
                    data |= (values[name] & ((1 << width) - 1)) << lsb
            await self.write(P["SLV_REG_SHADOW_BASE"] + 16 * entry + 4 * word, data)

    async def read_all(self):
        """Read every mapped register and table word, each checked against the model."""
        for name in REGISTER_ADDRESSES:
            if name != "SLV_REG_EVLOG_DATA3":
                await self.read(P[name])
        for n in range(NUM_CNT):
            await self.read(P["SLV_REG_CNT_BASE"] + 4 * n)
        for base in ("SLV_REG_SHADOW_BASE", "SLV_REG_PENDING_BASE", "SLV_REG_ACTIVE_BASE"):
            for offset in range(0, 16 * NUM_ALLOC, 4):
                await self.read(P[base] + offset)
        for word in range(0, STATS_WORDS, 17):
            await self.read(P["SLV_REG_STATS_BASE"] + 4 * word)


def random_drops(rng, rate):
    """Drop count and log report as the statistics unit gives them, the report only with a drop."""
    if rng.random() >= rate:
        return dict(drop=0, drop_log=0)
    return dict(drop=rng.randint(1, DROP_MAX), drop_log=rng.randrange(2))


def good_entry(start_prb, prb_count, rnti=0x100, layers=2):
    return dict(rnti=rnti, start_prb=start_prb, prb_count=prb_count, start_sym=0, sym_count=14,
                dmrs_mask=0x0004, dmrs_mode=1, layers=layers, mod=1, scale=0x10, deadline=3000)


def random_entry(rng):
    return {name: rng.randrange(1 << width) for name, _, _, width, _ in FIELDS}


def qpsk_entry(rnti, start_prb, prb_count, **fields):
    entry = dict(rnti=rnti, start_prb=start_prb, prb_count=prb_count, start_sym=0, sym_count=14, layers=1,
                 mod=P["SLV_MOD_QPSK"], scale=1 << P["SLV_SCALE_FRAC"], deadline=0xFFFF)
    entry.update(fields)
    return entry


# layouts of (start PRB, PRB count, other fields) with the entries that must become active
ORDER_CASES = [
    # entry 2 is in order with the refused entry 1 but starts below the end of entry 0
    ([(100, 10, {}), (5, 1, {}), (6, 2, {})], [0]),
    # the entry between also has a PRB count of 0
    ([(100, 10, {}), (5, 0, {}), (5, 2, {})], [0]),
    # an end past PRB 272 bounds every later entry, also across a refused entry
    ([(0, 10, {}), (100, 200, {}), (50, 10, {}), (60, 10, {})], [0]),
    # an end above 511 bounds later entries at its full width
    ([(0, 10, {}), (500, 100, {}), (50, 10, {}), (300, 10, {})], [0]),
    # an entry refused for its layers still bounds the next
    ([(0, 10, {}), (10, 100, dict(layers=0)), (50, 10, {}), (110, 10, {})], [0, 3]),
    # in order again at the running maximum, and after it
    ([(100, 10, {}), (5, 1, {}), (6, 2, {}), (110, 20, {}), (130, 5, {})], [0, 3, 4]),
    # the maximum held by entry 0 over three refused entries
    ([(50, 10, {}), (0, 5, {}), (10, 5, {}), (20, 5, {}), (60, 5, {})], [0, 4]),
]


@cocotb.test()
async def host_reset_and_apb_master(dut):
    """Every register through the APB master: reset values, read/write, PSTRB, errors."""
    random.seed(SEED_HOST)
    bench = HostBench(dut)
    await bench.start()
    model = bench.model
    apb = ApbMaster(Apb4Bus.from_prefix(dut, "s_apb"), dut.clk)
    cocotb.start_soon(bench.stats_responder())

    async def master_read(addr):
        value = await apb.read(addr)
        value = int.from_bytes(value, "little")
        expected_error, expected = model.response(0, addr, 0, 0xF)
        assert not expected_error
        assert value == expected, f"read {addr:#05x}: {value:#x} != {expected:#x}"
        model.cycle((0, addr, 0, 0xF))

    async def master_write(addr, data, strb=0xF):
        error, _ = model.response(1, addr, data, strb)
        await apb.write(addr, data, strb=strb, error_expected=error)
        model.cycle((1, addr, data, strb))

    # reset values
    for name in REGISTER_ADDRESSES:
        await master_read(P[name])
    for n in range(NUM_CNT):
        await master_read(P["SLV_REG_CNT_BASE"] + 4 * n)
    for word in (0, 1, 15, 16, 100, STATS_WORDS - 1):
        await master_read(P["SLV_REG_STATS_BASE"] + 4 * word)

    # read/write registers with byte strobes
    for addr in (P["SLV_REG_ALLOC_COUNT"], P["SLV_REG_ARM"], P["SLV_REG_IRQ_MASK"], P["SLV_REG_IN_DEADLINE"],
                 P["SLV_REG_EVLOG_STATUS"], P["SLV_REG_STATS_ACK"], P["SLV_REG_CNT_CLEAR"]):
        for _ in range(6):
            await master_write(addr, random.getrandbits(32), strb=random.randrange(16))
            await master_read(addr)
    for value in (16, 17, 31, 0, 9, 0x20, 0x100, 0x8000_0003):
        await master_write(P["SLV_REG_ALLOC_COUNT"], value)
        await master_read(P["SLV_REG_ALLOC_COUNT"])

    # shadow table, every word, random strobes
    for entry in range(NUM_ALLOC):
        for word in range(4):
            addr = P["SLV_REG_SHADOW_BASE"] + 16 * entry + 4 * word
            await master_write(addr, random.getrandbits(32))
            await master_write(addr, random.getrandbits(32), strb=random.randrange(16))
            await master_read(addr)

    # read-only registers refuse writes and keep their value
    for addr in (P["SLV_REG_ID"], P["SLV_REG_STATUS"], P["SLV_REG_CNT_BASE"], P["SLV_REG_CNT_BASE"] + 44,
                 DROPPED_COUNTER,
                 P["SLV_REG_ACTIVE_BASE"], P["SLV_REG_ACTIVE_BASE"] + 0xF4,
                 P["SLV_REG_PENDING_BASE"] + 8, P["SLV_REG_PENDING_BASE"] + 0xFC, P["SLV_REG_STATS_STATUS"],
                 *EVLOG_DATA, P["SLV_REG_STATS_BASE"], P["SLV_REG_STATS_BASE"] + 0x3FC):
        await master_write(addr, 0xFFFFFFFF)
        await master_read(addr)

    # holes and misaligned addresses
    for addr in HOLE_ADDRESSES + MISALIGNED_ADDRESSES:
        await master_write(addr, 0xFFFFFFFF)
        await apb.read(addr, error_expected=True)
        model.cycle((0, addr, 0, 0xF))

    # nothing changed by the refused accesses
    await Timer(1, "ns")
    await RisingEdge(dut.clk)
    await bench.read_all()


@cocotb.test()
async def host_port_enable(dut):
    """PREADY follows port_en, and no access completes while it is low."""
    random.seed(SEED_HOST)
    bench = HostBench(dut)
    await bench.start()
    await bench.idle(2, port_en=0)
    access = (1, P["SLV_REG_IRQ_MASK"], 0x3F, 0xF)
    await bench.step("setup", access, port_en=0)
    for _ in range(5):
        await bench.step("access", access, port_en=0)
    await bench.read(P["SLV_REG_IRQ_MASK"])
    await bench.step("setup", access, port_en=0)
    await bench.step("access", access, port_en=0)
    await bench.step("access", access, port_en=1)
    await bench.read(P["SLV_REG_IRQ_MASK"])


def event_counter(event):
    """Counter index of an event pulse: the counter of the same name."""
    names = [name for name, value in P.items() if name.startswith("SLV_EV_") and value == event
             and "SLV_CNT_" + name[len("SLV_EV_"):] in P]
    assert len(names) == 1, f"event {event} names {names}"
    return P["SLV_CNT_" + names[0][len("SLV_EV_"):]]


@cocotb.test()
async def host_counter_and_irq_races(dut):
    """Counter reads, clears and W1C in the cycle of an event, and irq masking."""
    random.seed(SEED_HOST_EVENTS)
    bench = HostBench(dut)
    await bench.start()
    all_events = (1 << P["SLV_EV_NUM"]) - 1

    await bench.write(P["SLV_REG_IRQ_MASK"], ALL_IRQ)
    for event in range(P["SLV_EV_NUM"]):
        index = event_counter(event)
        counter = P["SLV_REG_CNT_BASE"] + 4 * index
        await bench.idle(1, events=1 << event)
        await bench.idle(1, events=1 << event)
        # read in the cycle of an increment returns the old value
        result = await bench.read(counter, events=1 << event)
        assert result[1] == 2
        # clear in the cycle of an increment leaves one
        await bench.write(P["SLV_REG_CNT_CLEAR"], 1 << index, events=1 << event)
        result = await bench.read(counter)
        assert result[1] == 1

    # w1c in the cycle the same bit is set again leaves it set
    await bench.write(P["SLV_REG_IRQ_STATUS"], ALL_IRQ, events=1 << P["SLV_EV_LATE_CHAN"])
    result = await bench.read(P["SLV_REG_IRQ_STATUS"])
    assert result[1] == 1 << P["SLV_IRQ_LATE_CHAN"]
    await bench.write(P["SLV_REG_IRQ_STATUS"], ALL_IRQ, events=1 << P["SLV_EV_LATE_OUTPUT"], publish=1)
    result = await bench.read(P["SLV_REG_IRQ_STATUS"])
    assert result[1] == 1 << P["SLV_IRQ_LATE_OUTPUT"] | 1 << P["SLV_IRQ_STATS_READY"]
    await bench.write(P["SLV_REG_IRQ_STATUS"], ALL_IRQ)
    await bench.idle(4)

    # the statistics overrun counter
    await bench.idle(1, overrun=1)
    result = await bench.read(P["SLV_REG_CNT_BASE"] + 4 * P["SLV_CNT_STATS_OVERRUN"], overrun=1)
    assert result[1] == 1
    await bench.write(P["SLV_REG_CNT_CLEAR"], 1 << P["SLV_CNT_STATS_OVERRUN"], strb=0x2, overrun=1)
    result = await bench.read(P["SLV_REG_CNT_BASE"] + 4 * P["SLV_CNT_STATS_OVERRUN"])
    assert result[1] == 1

    # bits 8 and up of the clear and interrupt registers sit in byte lane 1
    await bench.idle(1, drop=1)
    await bench.write(P["SLV_REG_CNT_CLEAR"], ALL_COUNTERS, strb=0x1)
    result = await bench.read(P["SLV_REG_CNT_BASE"] + 4 * P["SLV_CNT_LATE_INPUT"])
    assert result[1] != 0
    result = await bench.read(DROPPED_COUNTER)
    assert result[1] == 1
    await bench.write(P["SLV_REG_IRQ_MASK"], ALL_IRQ, strb=0x2)
    result = await bench.read(P["SLV_REG_IRQ_MASK"])
    assert result[1] == ALL_IRQ

    # clear of all counters while all count
    await bench.write(P["SLV_REG_CNT_CLEAR"], ALL_COUNTERS, events=all_events, overrun=1, drop=DROP_MAX)
    for n in range(1, NUM_CNT):
        if n == P["SLV_CNT_EVLOG_LOST"]:
            continue
        result = await bench.read(P["SLV_REG_CNT_BASE"] + 4 * n)
        assert result[1] == (DROP_MAX if n == P["SLV_CNT_STATS_DROPPED"] else 1)
    await bench.idle(4)

    # masking, one bit at a time
    for bit in range(P["SLV_NUM_IRQ"]):
        await bench.write(P["SLV_REG_IRQ_STATUS"], ALL_IRQ)
        await bench.write(P["SLV_REG_IRQ_MASK"], 1 << bit)
        for event in range(P["SLV_EV_NUM"]):
            await bench.idle(2, events=1 << event)
        await bench.idle(2, capture=1)
        await bench.idle(2, commit=1)
        await bench.idle(2, publish=1)
        await bench.idle(2, drop=1)
        for _ in range(3):
            await bench.read(EVLOG_DATA[3])
    await bench.write(P["SLV_REG_IRQ_MASK"], 0)


@cocotb.test()
async def host_dropped_records(dut):
    """Counter STATS_DROPPED, its clear and interrupt bit in byte lane 1, and the STATS_DROPPED record."""
    random.seed(SEED_HOST_DROPS)
    bench = HostBench(dut)
    await bench.start()
    model = bench.model
    clear = P["SLV_REG_CNT_CLEAR"]
    dropped_bit = 1 << P["SLV_CNT_STATS_DROPPED"]

    # the counter adds the count of each cycle, and a read in the cycle of a drop returns the old value
    for count in range(1, DROP_MAX + 1):
        await bench.idle(1, drop=count)
    result = await bench.read(DROPPED_COUNTER, drop=2)
    assert result[1] == 6
    result = await bench.read(DROPPED_COUNTER)
    assert result[1] == 8

    # bit 12 of CNT_CLEAR needs PSTRB[1], and a clear in the cycle of a drop leaves that cycle's count
    await bench.write(clear, dropped_bit, strb=0x1)
    result = await bench.read(DROPPED_COUNTER)
    assert result[1] == 8
    await bench.write(clear, dropped_bit, strb=0x2)
    result = await bench.read(DROPPED_COUNTER)
    assert result[1] == 0
    await bench.write(clear, dropped_bit, strb=0x2, drop=DROP_MAX)
    result = await bench.read(DROPPED_COUNTER)
    assert result[1] == DROP_MAX
    await bench.write(clear, ALL_COUNTERS & ~dropped_bit)
    result = await bench.read(DROPPED_COUNTER)
    assert result[1] == DROP_MAX

    # the status bit sits in byte lane 1 and stays set when cleared in the cycle of a drop
    result = await bench.read(P["SLV_REG_IRQ_STATUS"])
    assert result[1] == DROPPED_IRQ
    await bench.write(P["SLV_REG_IRQ_STATUS"], DROPPED_IRQ, strb=0x1)
    result = await bench.read(P["SLV_REG_IRQ_STATUS"])
    assert result[1] == DROPPED_IRQ
    await bench.write(P["SLV_REG_IRQ_STATUS"], DROPPED_IRQ, strb=0x2, drop=1)
    result = await bench.read(P["SLV_REG_IRQ_STATUS"])
    assert result[1] == DROPPED_IRQ
    await bench.write(P["SLV_REG_IRQ_STATUS"], DROPPED_IRQ, strb=0x2)
    result = await bench.read(P["SLV_REG_IRQ_STATUS"])
    assert result[1] == 0

    # irq, checked every cycle, rises only with the mask bit, which also needs PSTRB[1]
    await bench.idle(2, drop=1)
    assert model.irq == 0
    await bench.write(P["SLV_REG_IRQ_MASK"], DROPPED_IRQ, strb=0x1)
    result = await bench.read(P["SLV_REG_IRQ_MASK"])
    assert result[1] == 0
    await bench.write(P["SLV_REG_IRQ_MASK"], DROPPED_IRQ, strb=0x2)
    assert model.irq == 1
    await bench.write(P["SLV_REG_IRQ_STATUS"], DROPPED_IRQ, strb=0x2)
    assert model.irq == 0
    await bench.idle(1, drop=1)
    assert model.irq == 1
    await bench.write(P["SLV_REG_IRQ_STATUS"], DROPPED_IRQ, strb=0x2)
    await bench.write(P["SLV_REG_IRQ_MASK"], 0)

    # a report is logged with its allocation and slot, stamped with the cycle before the report
    fields = {name: 0 for name in EVENT_FIELDS}
    fields.update(st_ev_drop_alloc=0xA, st_ev_drop_slot=0x5C, out_ev_rnti=0xBEEF, ing_ev_sym=0x9)
    report_cycle = model.cycle_count
    await bench.idle(1, drop=1, drop_log=1, fields=fields)
    stamp = model.times[report_cycle] - 1
    await bench.idle(2)
    words = [(await bench.read(addr))[1] for addr in EVLOG_DATA]
    kind_word = (P["SLV_LOG_STATS_DROPPED"] | 0xA << P["SLV_EL0_ALLOC_LSB"] | 0x5C << P["SLV_EL0_SLOT_LSB"]
                 | 1 << P["SLV_EL0_VALID"])
    assert words == [kind_word, 0, stamp & MASK32, stamp >> 32], [hex(word) for word in words]

    # drops without a report, and a report's fields while st_ev_drop_log is low, log nothing
    await bench.idle(1, drop=DROP_MAX)
    await bench.idle(1, drop=0, drop_log=0)
    await bench.idle(3)
    result = await bench.read(P["SLV_REG_EVLOG_STATUS"])
    assert result[1] == 0

    # a report in the condition cycle of LATE_CHAN and SYM_SEQ enters after them
    await bench.idle(1, events=event_bits("LATE_CHAN", "SYM_SEQ"), drop=2, drop_log=1)
    await bench.idle(3)
    assert [words[0] & 0xF for words in model.log] == [P["SLV_LOG_LATE_CHAN"], P["SLV_LOG_SYM_SEQ"],
                                                        P["SLV_LOG_STATS_DROPPED"]]
    await pop_all(bench)
    await bench.read_all()


@cocotb.test()
async def host_capture_commit_tables(dut):
    """Capture and commit, shrinking counts, unarmed slots and the capture-cycle write rules."""
    random.seed(SEED_HOST_TABLES)
    bench = HostBench(dut)
    await bench.start()
    await bench.write(P["SLV_REG_IRQ_MASK"], 1 << P["SLV_IRQ_COMMIT"])

    # five allocations, commit one cycle after capture
    for entry in range(5):
        await bench.write_entry(entry, good_entry(50 * entry, 40, rnti=0x200 + entry, layers=entry % 4 + 1))
    await bench.write(P["SLV_REG_ALLOC_COUNT"], 5)
    await bench.write(P["SLV_REG_ARM"], 1)
    await bench.idle(1, capture=1)
    await bench.idle(1, commit=1)
    await bench.read_all()

    # the count shrinks to 3: entries 3 and 4 must not come back
    await bench.write(P["SLV_REG_ALLOC_COUNT"], 3)
    await bench.write(P["SLV_REG_ARM"], 1)
    await bench.idle(1, capture=1)
    await bench.idle(3)
    await bench.idle(1, commit=1)
    await bench.read_all()

    # no arm: an empty table
    await bench.idle(1, capture=1)
    await bench.idle(1, commit=1)
    await bench.read_all()

    # arm written in the capture cycle: the capture sees the old arm, the write lands after
    await bench.write(P["SLV_REG_ARM"], 1, capture=1)
    result = await bench.read(P["SLV_REG_ARM"])
    assert result[1] == 1
    await bench.read(P["SLV_REG_PENDING_BASE"] + 4)
    await bench.idle(1, commit=1)
    await bench.write(P["SLV_REG_ARM"], 0, capture=1)
    await bench.idle(1, capture=1)
    await bench.idle(1, commit=1)

    # shadow write completing in the slot_strobe cycle is in the copy, one cycle later is not
    await bench.write(P["SLV_REG_ARM"], 1)
    await bench.write(P["SLV_REG_SHADOW_BASE"], 0x0000_0777)
    await bench.write(P["SLV_REG_SHADOW_BASE"] + 16, 0x0064_0888)
    await bench.step("setup", (1, P["SLV_REG_SHADOW_BASE"], 0x0000_0999, 0xF))
    await bench.step("access", (1, P["SLV_REG_SHADOW_BASE"], 0x0000_0999, 0xF), capture=1)
    await bench.idle(1, commit=1)
    result = await bench.read(P["SLV_REG_ACTIVE_BASE"])
    assert result[1] == 0x0000_0777
    await bench.read_all()

    # shadow and count writes completing in the slot_strobe cycle, the last cycle before the capture
    await bench.write(P["SLV_REG_ARM"], 1)
    await bench.write(P["SLV_REG_SHADOW_BASE"] + 16, 0x0064_0555)
    await bench.write(P["SLV_REG_ALLOC_COUNT"], 2)
    await bench.idle(1, capture=1)
    await bench.idle(1, commit=1)
    result = await bench.read(P["SLV_REG_ACTIVE_BASE"] + 16)
    assert result[1] == 0x0064_0555
    await bench.write(P["SLV_REG_ARM"], 1)
    await bench.write(P["SLV_REG_ALLOC_COUNT"], 1, capture=1)
    await bench.idle(1, commit=1)
    result = await bench.read(P["SLV_REG_STATUS"])
    assert result[1] >> P["SLV_ST_ACT_COUNT_LSB"] == 2

    # a second capture before the commit replaces the pending table
    await bench.write(P["SLV_REG_ARM"], 1)
    await bench.idle(1, capture=1)
    await bench.write(P["SLV_REG_ALLOC_COUNT"], 2)
    await bench.write(P["SLV_REG_ARM"], 1)
    await bench.idle(1, capture=1)
    await bench.idle(1, commit=1)
    await bench.read_all()


@cocotb.test()
async def host_validation_rules(dut):
    """Each validation rule alone, counted at commit with the invalid-descriptor interrupt."""
    random.seed(SEED_HOST_TABLES)
    bench = HostBench(dut)
    await bench.start()
    await bench.write(P["SLV_REG_IRQ_MASK"], 1 << P["SLV_IRQ_INVALID_DESC"])
    cases = [
        dict(layers=0), dict(layers=5), dict(layers=7), dict(layers=1), dict(layers=4),
        dict(prb_count=0), dict(start_prb=272, prb_count=1), dict(start_prb=272, prb_count=2),
        dict(start_prb=0, prb_count=273), dict(start_prb=511, prb_count=511),
        dict(sym_count=0), dict(start_sym=13, sym_count=1), dict(start_sym=13, sym_count=2),
        dict(start_sym=0, sym_count=14), dict(start_sym=15, sym_count=15),
    ]
    for fields in cases:
        entry = good_entry(100, 10)
        entry.update(fields)
        await bench.write_entry(0, entry)
        await bench.write_entry(1, good_entry(300 if entry["start_prb"] > 272 else 272, 1))
        await bench.write(P["SLV_REG_ALLOC_COUNT"], 1)
        await bench.write(P["SLV_REG_ARM"], 1)
        await bench.idle(1, capture=1)
        await bench.idle(1, commit=1)
        await bench.read(P["SLV_REG_STATUS"])
        await bench.read(P["SLV_REG_ACTIVE_BASE"] + 8)
        await bench.read(P["SLV_REG_CNT_BASE"] + 4 * P["SLV_CNT_INVALID_DESC"])
        await bench.write(P["SLV_REG_IRQ_STATUS"], ALL_IRQ)

    # ordering against every earlier entry as written, valid or not
    layouts = [
        [(0, 10), (10, 10), (20, 10)],
        [(0, 10), (9, 10), (30, 10)],
        [(0, 10), (5, 0), (10, 10)],
        [(0, 10), (5, 0), (4, 10)],
        [(100, 10), (50, 10), (60, 10)],
        [(0, 272), (272, 1), (272, 1)],
        [(0, 300), (100, 10), (110, 10)],
    ]
    for layout in layouts:
        for entry, (start, count) in enumerate(layout):
            await bench.write_entry(entry, good_entry(start, count))
        await bench.write(P["SLV_REG_ALLOC_COUNT"], len(layout))
        await bench.write(P["SLV_REG_ARM"], 1)
        await bench.idle(1, capture=1)
        await bench.idle(2)
        await bench.idle(1, commit=1)
        for entry in range(len(layout)):
            await bench.read(P["SLV_REG_ACTIVE_BASE"] + 16 * entry)
        await bench.read(P["SLV_REG_STATUS"])
        await bench.read(P["SLV_REG_CNT_BASE"] + 4 * P["SLV_CNT_INVALID_DESC"])

    # sixteen random entries, several invalid at one commit, counted at once
    rng = random.Random(SEED_HOST_TABLES)
    for _ in range(4):
        for entry in range(NUM_ALLOC):
            await bench.write_entry(entry, random_entry(rng))
        await bench.write(P["SLV_REG_ALLOC_COUNT"], 16)
        await bench.write(P["SLV_REG_ARM"], 1)
        await bench.idle(1, capture=1)
        await bench.idle(1, commit=1)
        await bench.read_all()


@cocotb.test()
async def host_order_running_maximum(dut):
    """An entry is in order only at or above the end of every earlier listed entry, valid or not."""
    bench = HostBench(dut)
    await bench.start()
    invalid_counter = P["SLV_REG_CNT_BASE"] + 4 * P["SLV_CNT_INVALID_DESC"]
    await bench.write(P["SLV_REG_IRQ_MASK"], 1 << P["SLV_IRQ_INVALID_DESC"])
    invalid = 0
    for layout, active in ORDER_CASES:
        for entry, (start, count, fields) in enumerate(layout):
            await bench.write_entry(entry, qpsk_entry(0xB01 + entry, start, count, **fields))
        await bench.write(P["SLV_REG_ALLOC_COUNT"], len(layout))
        await bench.write(P["SLV_REG_ARM"], 1)
        await bench.idle(1, capture=1)
        await bench.idle(1, commit=1)
        invalid += len(layout) - len(active)
        result = await bench.read(invalid_counter)
        assert result[1] == invalid, f"INVALID_DESC {result[1]} after {layout}"
        result = await bench.read(P["SLV_REG_STATUS"])
        assert result[1] >> P["SLV_ST_ACT_COUNT_LSB"] == len(active), f"ACT_COUNT after {layout}"
        for entry in range(len(layout)):
            result = await bench.read(P["SLV_REG_ACTIVE_BASE"] + 16 * entry)
            assert bool(result[1]) == (entry in active), f"active entry {entry} of {layout}"
        await bench.write(P["SLV_REG_IRQ_STATUS"], ALL_IRQ)


@cocotb.test()
async def host_random_soak(dut):
    """Random accesses, events, captures and commits, every output checked every cycle."""
    rng = random.Random(SEED_HOST_SOAK)
    random.seed(SEED_HOST_SOAK)
    bench = HostBench(dut)
    await bench.start()
    model = bench.model
    addresses = ([P[name] for name in REGISTER_ADDRESSES]
                 + [P["SLV_REG_CNT_BASE"] + 4 * n for n in range(NUM_CNT)])
    pending_capture = False
    while bench.cycles < SOAK_CYCLES:
        tm = model.tm
        tm["slot_next"] = rng.randrange(256)
        tm["pend_slot"] = rng.randrange(256)
        tm["act_slot"] = rng.randrange(256)
        tm["pend_valid"], tm["act_valid"], tm["deferred"] = (rng.randrange(2) for _ in range(3))
        choice = rng.random()
        if choice < 0.25:
            addr = rng.choice(addresses)
        elif choice < 0.55:
            addr = P["SLV_REG_SHADOW_BASE"] + rng.randrange(0, 256, 4)
        elif choice < 0.7:
            addr = rng.choice((P["SLV_REG_ACTIVE_BASE"], P["SLV_REG_PENDING_BASE"])) + rng.randrange(0, 256, 4)
        elif choice < 0.8:
            addr = rng.choice(EVLOG_DATA + [P["SLV_REG_STATS_BASE"] + rng.randrange(0, 0x400, 4)])
        else:
            addr = rng.randrange(0, 1 << 12)
        write = rng.randrange(2)
        if addr == P["SLV_REG_ALLOC_COUNT"]:
            data = rng.randrange(20)
        elif addr == P["SLV_REG_ARM"]:
            data = rng.randrange(4) & 1 or int(rng.random() < 0.7)
        else:
            data = rng.getrandbits(32)
        strb = 0xF if rng.random() < 0.6 else rng.randrange(16)

        def pulses():
            nonlocal pending_capture
            capture = int(rng.random() < 0.04)
            commit = 0
            if capture:
                pending_capture = True
            elif pending_capture and rng.random() < 0.3:
                commit, pending_capture = 1, False
            events = rng.getrandbits(P["SLV_EV_NUM"]) if rng.random() < 0.2 else 0
            return dict(capture=capture, commit=commit, events=events, publish=int(rng.random() < 0.05),
                        overrun=int(rng.random() < 0.05), **random_drops(rng, 0.1))

        setup = pulses()
        await bench.step("setup", (write, addr, data, strb), **setup)
        await bench.step("access", (write, addr, data, strb), **pulses())
        for _ in range(rng.randrange(3)):
            await bench.step(**pulses())
    dut._log.info("soak ran %d cycles", bench.cycles)


@cocotb.test()
async def host_reset_mid_traffic(dut):
    """Reset with tables, counters and interrupts in use, then an access on the first ready cycle."""
    random.seed(SEED_HOST_TABLES)
    bench = HostBench(dut)
    await bench.start()
    for entry in range(3):
        await bench.write_entry(entry, good_entry(20 * entry, 10))
    await bench.write(P["SLV_REG_ALLOC_COUNT"], 3)
    await bench.write(P["SLV_REG_IRQ_MASK"], ALL_IRQ)
    await bench.write(P["SLV_REG_ARM"], 1)
    await bench.idle(1, capture=1)
    await bench.idle(1, commit=1, events=0x1FF, drop=DROP_MAX, drop_log=1)
    await bench.write(P["SLV_REG_ARM"], 1)
    await bench.idle(1, capture=1)
    await bench.idle(4)
    result = await bench.read(P["SLV_REG_EVLOG_STATUS"])
    assert result[1] == 8
    await bench.idle(1, events=0x1FF, drop=DROP_MAX, drop_log=1)

    # reset lands in the middle of a write to the shadow, with records in the log and on their way
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = 1
    dut.s_apb_paddr.value = P["SLV_REG_SHADOW_BASE"]
    dut.s_apb_pwdata.value = 0xFFFF_FFFF
    dut.s_apb_pstrb.value = 0xF
    dut.ev_pulse.value = 0x1FF
    dut.st_ev_drop.value = DROP_MAX
    dut.st_ev_drop_log.value = 1
    await Timer(CLOCK_NS // 2, "ns")
    dut.rst_n.value = 0
    dut.port_en.value = 0
    await RisingEdge(dut.clk)
    dut.s_apb_penable.value = 1
    await RisingEdge(dut.clk)
    await Timer(1, "ns")
    assert int(dut.s_apb_pready.value) == 0
    assert int(dut.irq.value) == 0
    tm, st = bench.model.tm, bench.model.st
    bench.model = HostModel()
    bench.model.tm, bench.model.st = tm, st
    bench.check_outputs()
    dut.ev_pulse.value = 0
    dut.st_ev_drop.value = 0
    dut.st_ev_drop_log.value = 0
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)

    # first access on the first ready cycle
    access = (0, P["SLV_REG_SHADOW_BASE"], 0, 0xF)
    await bench.step("setup", access, port_en=0)
    await bench.step("access", access, port_en=1)
    await bench.read_all()


def event_bits(*names):
    return sum(1 << P["SLV_EV_" + name] for name in names)


# every logged kind; late input reaches the host two cycles after the others for the same condition
LOGGED_ONE_CYCLE = event_bits("LATE_OUTPUT", "SLOT_SKIPPED", "LATE_CHAN", "TLAST_MISSING", "EARLY_END", "SYM_SEQ")
LATE_INPUT = event_bits("LATE_INPUT")


async def pop_all(bench):
    """Read every record out, word by word, each word checked against the model."""
    while bench.model.log:
        for addr in EVLOG_DATA:
            await bench.read(addr)


@cocotb.test()
async def host_event_log_rules(dut):
    """Records of one cycle in kind order, the full and lost rules, removal in the cycle of an arrival."""
    bench = HostBench(dut)
    await bench.start()
    model = bench.model
    await bench.write(P["SLV_REG_IRQ_MASK"], 1 << P["SLV_IRQ_EVLOG_LOST"])

    # all eight kinds of one condition cycle enter together, lowest kind first
    await bench.idle(1, events=LOGGED_ONE_CYCLE, drop=1, drop_log=1)
    await bench.idle(1)
    await bench.idle(1, events=LATE_INPUT)
    await bench.idle(2)
    assert [words[0] & 0xF for words in model.log] == list(range(1, 9))
    result = await bench.read(P["SLV_REG_EVLOG_STATUS"])
    assert result[1] == 8
    await pop_all(bench)
    result = await bench.read(EVLOG_DATA[3])
    assert result[1] == 0

    # fill to 16, then six arrive with room for two: kinds 2 and 3 are kept, four are lost
    for _ in range(2):
        await bench.idle(1, events=LOGGED_ONE_CYCLE)
    await bench.idle(1, events=event_bits("LATE_OUTPUT", "SLOT_SKIPPED"))
    await bench.idle(3)
    assert len(model.log) == 14
    await bench.idle(1, events=LOGGED_ONE_CYCLE)
    await bench.idle(3)
    assert len(model.log) == 16 and model.log_lost
    assert [words[0] & 0xF for words in model.log[-2:]] == [2, 3]
    assert model.counters[P["SLV_CNT_EVLOG_LOST"]] == 4
    await bench.read(P["SLV_REG_EVLOG_STATUS"])
    await bench.read(P["SLV_REG_CNT_BASE"] + 4 * P["SLV_CNT_EVLOG_LOST"])
    await bench.read(P["SLV_REG_IRQ_STATUS"])

    # a full log read in the cycle a record arrives keeps that record in the freed place
    await bench.idle(1, events=event_bits("LATE_CHAN"))
    await bench.read(EVLOG_DATA[3])
    assert len(model.log) == 16 and model.log[-1][0] & 0xF == 4
    assert model.counters[P["SLV_CNT_EVLOG_LOST"]] == 4

    # the lost bit sits in byte lane 1, and a loss in the cycle of its clear leaves it set
    await bench.write(P["SLV_REG_EVLOG_STATUS"], 1 << P["SLV_ELS_LOST"], strb=0x1)
    assert model.log_lost
    await bench.idle(1, events=event_bits("SYM_SEQ"))
    await bench.write(P["SLV_REG_EVLOG_STATUS"], 1 << P["SLV_ELS_LOST"], strb=0x2)
    assert model.log_lost and model.counters[P["SLV_CNT_EVLOG_LOST"]] == 5
    await bench.write(P["SLV_REG_EVLOG_STATUS"], 1 << P["SLV_ELS_LOST"], strb=0x2)
    assert not model.log_lost
    await bench.read(P["SLV_REG_EVLOG_STATUS"])
    await pop_all(bench)

    # room for one: SYM_SEQ is kept and STATS_DROPPED, the last in kind order, is lost
    lost_before = model.counters[P["SLV_CNT_EVLOG_LOST"]]
    for _ in range(2):
        await bench.idle(1, events=LOGGED_ONE_CYCLE)
    await bench.idle(1, events=event_bits("LATE_OUTPUT", "SLOT_SKIPPED", "LATE_CHAN"))
    await bench.idle(3)
    assert len(model.log) == 15
    await bench.idle(1, events=event_bits("SYM_SEQ"), drop=2, drop_log=1)
    await bench.idle(3)
    assert len(model.log) == 16 and model.log[-1][0] & 0xF == P["SLV_LOG_SYM_SEQ"]
    assert model.counters[P["SLV_CNT_EVLOG_LOST"]] == lost_before + 1
    await bench.read(P["SLV_REG_CNT_BASE"] + 4 * P["SLV_CNT_EVLOG_LOST"])

    # all eight kinds at a full log are lost at one edge, which needs the 4-bit lost count
    await bench.idle(1, events=LOGGED_ONE_CYCLE, drop=1, drop_log=1)
    await bench.idle(1)
    await bench.idle(1, events=LATE_INPUT)
    await bench.idle(2)
    assert model.counters[P["SLV_CNT_EVLOG_LOST"]] == lost_before + 9
    await bench.read(P["SLV_REG_CNT_BASE"] + 4 * P["SLV_CNT_EVLOG_LOST"])

    # a read of a full log in the cycle that all eight arrive keeps LATE_INPUT only
    await bench.idle(1, events=LOGGED_ONE_CYCLE, drop=3, drop_log=1)
    await bench.read(EVLOG_DATA[3], setup_events=0, events=LATE_INPUT)
    assert len(model.log) == 16 and model.log[-1][0] & 0xF == P["SLV_LOG_LATE_INPUT"]
    assert model.counters[P["SLV_CNT_EVLOG_LOST"]] == lost_before + 16
    await bench.read(P["SLV_REG_CNT_BASE"] + 4 * P["SLV_CNT_EVLOG_LOST"])
    await bench.read(P["SLV_REG_EVLOG_STATUS"])
    await bench.write(P["SLV_REG_EVLOG_STATUS"], 1 << P["SLV_ELS_LOST"], strb=0x2)
    await pop_all(bench)

    # one record, removed in the cycle that the next one arrives, which is then the oldest
    await bench.idle(1, events=event_bits("EARLY_END"))
    await bench.idle(2)
    await bench.idle(1, events=event_bits("TLAST_MISSING"))
    await bench.read(EVLOG_DATA[3])
    assert len(model.log) == 1 and model.log[0][0] & 0xF == 5
    await pop_all(bench)

    # a record arriving at an empty log in the cycle of a read of word 3 is not removed by it
    await bench.idle(1, events=event_bits("SLOT_SKIPPED"))
    await bench.read(EVLOG_DATA[3])
    assert len(model.log) == 1
    await bench.read(EVLOG_DATA[0])
    await pop_all(bench)

    # random pulses and reads, several records in most cycles
    rng = random.Random(SEED_HOST_EVLOG)
    for _ in range(1500):
        events = rng.getrandbits(P["SLV_EV_NUM"]) if rng.random() < 0.3 else 0
        drops = random_drops(rng, 0.3)
        if rng.random() < 0.5:
            await bench.read(rng.choice(EVLOG_DATA + [EVLOG_DATA[3]] * 3 + [P["SLV_REG_EVLOG_STATUS"]]),
                             events=events, setup_events=events, **drops)
        else:
            await bench.idle(1, events=events, **drops)
    assert model.counters[P["SLV_CNT_EVLOG_LOST"]] > 4
    await pop_all(bench)


@cocotb.test()
async def host_registered_decode(dut):
    """Back-to-back transfers over the whole map, with and without wait states, reads after writes."""
    bench = HostBench(dut)
    await bench.start()
    rng = random.Random(SEED_HOST_DECODE)
    addresses = ([P[name] for name in REGISTER_ADDRESSES] + HOLE_ADDRESSES + MISALIGNED_ADDRESSES
                 + [P["SLV_REG_CNT_BASE"] + 4 * n for n in range(NUM_CNT)]
                 + [P[base] + rng.randrange(0, 256, 4) for base in ("SLV_REG_SHADOW_BASE", "SLV_REG_ACTIVE_BASE",
                                                                   "SLV_REG_PENDING_BASE") for _ in range(8)]
                 + [P["SLV_REG_STATS_BASE"] + rng.randrange(0, 0x400, 4) for _ in range(16)])
    for _ in range(1200):
        addr = rng.choice(addresses)
        write = rng.randrange(2)
        data = rng.randrange(20) if addr == P["SLV_REG_ALLOC_COUNT"] else rng.getrandbits(32)
        access = (write, addr, data, 0xF if rng.random() < 0.7 else rng.randrange(16))
        events = rng.getrandbits(P["SLV_EV_NUM"]) if rng.random() < 0.2 else 0
        await bench.step("setup", access, events=events, **random_drops(rng, 0.1))
        for _ in range(rng.choice((0, 0, 0, 1, 3))):
            await bench.step("access", access, port_en=0)
        await bench.step("access", access, events=events, **random_drops(rng, 0.1))
        # the same address read straight after, with no idle cycle
        if rng.random() < 0.3:
            await bench.read(addr)
    await bench.idle(2)
    await bench.read_all()


def test_header_matches_include():
    """Every address, field position and value in the C header equals the include file."""
    text = HEADER.read_text()
    defines = {}
    for name, value in re.findall(r"#define\s+(SLV_\w+)\s+\(?\s*(0x[0-9A-Fa-f]+|\d+)[uUlL]*\s*\)?", text):
        defines[name] = int(value, 0)
    regs = read_include("slv_params.vh", "slv_regs.vh")
    names = re.findall(r"localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=",
                       (slv_runner.RTL / "include" / "slv_regs.vh").read_text())
    assert names
    for name in names:
        assert name in defines, f"{name} missing from the header"
        assert defines[name] == regs[name], f"{name}: header {defines[name]:#x}, include {regs[name]:#x}"
    # every field mask sits at its shift with the width of the field
    widths = {"RNTI": 16, "START_PRB": 9, "PRB_COUNT": 9, "START_SYM": 4, "SYM_COUNT": 4, "DMRS_MASK": 14,
              "DMRS_MODE": 1, "LAYERS": 3, "MOD": 2, "SCALE": 8, "DEADLINE": 16, "ACT_SLOT": 8, "PEND_SLOT": 8,
              "ACT_COUNT": 5}
    checked = 0
    for name, value in defines.items():
        if not name.endswith("_MASK") or name == "SLV_REG_IRQ_MASK":
            continue
        shift_name = name[:-5] + "_LSB"
        field = re.sub(r"^SLV_(D\d|ST)_", "", name[:-5])
        if shift_name in regs and field in widths:
            assert value == ((1 << widths[field]) - 1) << regs[shift_name], name
            checked += 1
    assert checked == len(widths)


def test_model_dropped_counter_holds():
    """The model holds STATS_DROPPED at all ones and wraps the other counters, as the register map gives."""
    model = HostModel()
    model.counters[P["SLV_CNT_STATS_DROPPED"]] = MASK32 - 1
    model.counters[P["SLV_CNT_STATS_OVERRUN"]] = MASK32
    model.cycle(drop=DROP_MAX, overrun=1)
    assert model.counters[P["SLV_CNT_STATS_DROPPED"]] == MASK32
    assert model.counters[P["SLV_CNT_STATS_OVERRUN"]] == 0
    model.cycle(drop=1)
    assert model.counters[P["SLV_CNT_STATS_DROPPED"]] == MASK32
    assert model.irq_status == DROPPED_IRQ


def test_host():
    rtl = slv_runner.RTL
    slv_runner.run("host", "slv_host", "test_host", Path(__file__).parent,
                   [rtl / "front" / name for name in ("slv_host.v", "slv_host_tables.v", "slv_host_evlog.v")],
                   SEED_HOST,
                   extra_sources=[rtl / "checkers" / "slv_host_chk.sv"])
