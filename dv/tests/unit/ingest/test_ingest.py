import logging
import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSource

from common import slv_runner
from ingest_model import (NUM_SC, NUM_SYM, Beat, IngestModel, SlotContext, make_entry, pack_table,
                          read_localparams, unpack_desc)
from model import irc_model, nrec_model

SEED_INGEST_BUILD = 2200
SEED_INGEST_SHAPES = 2201
SEED_INGEST_START_RULES = 2202
SEED_INGEST_BACKPRESSURE = 2203
SEED_INGEST_FRAMING = 2204
SEED_INGEST_RESET = 2205
SEED_INGEST_DATA_A = 2206
SEED_INGEST_DATA_B = 2207
SEED_INGEST_FULL_BAND = 2208
SEED_INGEST_EMPTY_SLOT = 2209
SEED_INGEST_LATE_INPUT = 2210
SEED_INGEST_IRC = 2211
SEED_INGEST_STORE_JUNK = 2212
SEED_INGEST_IRC_SLOTS = 2213

# nearest even period in picoseconds, the clock generator needs equal halves
CLOCK_PS = 2714
IRC_ENTRY_W = read_localparams("slv_params.vh", "slv_irc.vh")["SLV_WS_ENTRY_W"]
BYTES_PER_BEAT = 16
ALL_STROBES = (1 << NUM_SYM) - 1
TIME_BASE = 1 << 40
# the cycle count wraps early in every test
CYCLE_START = (1 << 32) - 3000
CYCLE_MOD = 1 << 32
IN_DEADLINE_RESET = 0xFFFF
ISSUE_SPACING = 8
Y_LAT = 3
LATE_INPUT_LAT = read_localparams("slv_params.vh", "slv_events.vh")["SLV_EV_LI_LAT"]

# symbols that meet every start, end and dmrs case of the shapes table
SHAPES_SYMBOLS = (0, 2, 3, 5, 8, 11, 13)


def nrec_for(alloc):
    return nrec_model.nrec_word(0x0100 + 977 * alloc)


class IngestBench:
    def __init__(self, dut, seed, data_seed=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.data_rng = random.Random(seed if data_seed is None else data_seed)
        self.cycle = 0
        self.rst_n = 0
        self.port_en = 0
        self.port_en_cycle = 0

        # timing controller stand-in
        self.act_valid = 0
        self.pend_valid = 0
        self.act_ctx = None
        self.pend_ctx = None
        self.capture = None
        self.strobe_sends = {}
        self.seen = 0
        self.pend_seen = 0
        self.next_slot = 7
        self.ts = [0] * NUM_SYM
        self.cycle_ts = [0] * NUM_SYM
        self.in_deadline = IN_DEADLINE_RESET
        self.act_slots = {}
        self.deadlines = {}
        self.strobes = []
        self.strobe_cycles = []
        self.commit_cycles = []
        self.prev_commit_ok = 0
        self.table_word = None

        # dispatcher and channel store stand-ins
        self.spacing = ISSUE_SPACING
        self.since_issue = ISSUE_SPACING
        self.stall_prob = 0.0
        self.hold_low = False
        self.lookup = (0, 0)
        self.ws_read = None
        self.junk_rng = random.Random(SEED_INGEST_STORE_JUNK)
        self.ts_sym = 0

        # observations
        self.stream = []
        self.accepted = 0
        self.accept_cycles = []
        self.issues = []
        self.y_pending = []
        self.events = dict(tlast_missing=0, early_end=0, sym_seq=0, erased=0)
        self.irc_mismatches = 0
        self.late_inputs = []
        self.framing = []
        self.tready_trace = []
        self.kinds_cache = []
        self.kinds_for = -1
        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_re"), dut.clk, dut.rst_n,
                                      reset_active_level=False)
        self.source.log.setLevel(logging.WARNING)

    async def start(self):
        dut = self.dut
        self.tasks = [Clock(dut.clk, CLOCK_PS, unit="ps").start()]
        dut.rst_n.value = 0
        for name in ("port_en", "slot_strobe", "symbol_strobe", "tm_act_valid", "tm_pend_valid", "tm_strobe_seen", "tm_commit",
                     "tm_act_slot", "tm_ts", "host_act_table", "cs_tile_valid", "cs_nrec", "dsp_can_issue"):
            getattr(dut, name).value = 0
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        self.rst_n = 1
        self.tasks.append(cocotb.start_soon(self.loop()))
        await self.cycles(3)
        self.port_en = 1
        await self.cycles(1)

    def stop(self):
        for task in self.tasks:
            task.cancel()

    def cut_at_reset(self):
        """Keep the stream up to the last beat taken before a reset, then mark the reset."""
        kept = []
        beats = 0
        for item in self.stream:
            if isinstance(item, Beat):
                if beats == self.accepted:
                    break
                beats += 1
            kept.append(item)
        self.stream = kept + ["reset"]

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle
            dut.rst_n.value = self.rst_n
            dut.port_en.value = self.port_en
            if self.port_en and not self.port_en_cycle:
                self.port_en_cycle = cycle
            elif not self.port_en:
                self.port_en_cycle = 0

            # timing controller outputs for this cycle
            capture = self.capture
            commit = int(self.pend_valid and self.prev_commit_ok and self.rst_n and capture is None)
            strobe = self.strobes.pop(0) if (self.strobes and self.rst_n) else None
            dut.tm_commit.value = commit
            dut.symbol_strobe.value = int(strobe is not None)
            dut.slot_strobe.value = int(strobe is not None and strobe[0] == "slot")
            now = (CYCLE_START + cycle) % CYCLE_MOD
            dut.tm_cycle.value = now
            dut.host_in_deadline.value = self.in_deadline
            self.act_slots[cycle] = self.act_ctx.slot if self.act_ctx else 0
            self.deadlines[cycle] = self.in_deadline
            dut.tm_act_valid.value = self.act_valid
            dut.tm_pend_valid.value = self.pend_valid
            dut.tm_strobe_seen.value = ALL_STROBES if (self.pend_valid or capture is not None) else self.seen
            dut.tm_act_slot.value = self.act_ctx.slot if self.act_ctx else 0
            table = pack_table(self.act_ctx.entries) if self.act_ctx else 0
            if table != self.table_word:
                dut.host_act_table.value = table
                self.table_word = table
            dut.tm_ts.value = self.ts[self.ts_sym] if self.ts_sym < NUM_SYM else 0
            dut.tm_cycle_ts.value = self.cycle_ts[self.ts_sym] if self.ts_sym < NUM_SYM else 0

            # channel store answers last cycle's lookup
            tile, alloc = self.lookup
            invalid = self.act_ctx is not None and tile in self.act_ctx.invalid_tiles
            dut.cs_tile_valid.value = int(not invalid)
            dut.cs_nrec.value = nrec_for(alloc)
            # whitening store answers last cycle's read from the active bank, and holds junk otherwise
            if self.ws_read is None:
                dut.ws_rd_entry.value = self.junk_rng.getrandbits(IRC_ENTRY_W)
                dut.ws_rd_valid.value = self.junk_rng.randrange(2)
            else:
                stored = self.act_ctx.store.get(self.ws_read) if self.act_ctx else None
                dut.ws_rd_entry.value = irc_model.store_entry(stored[2], stored[1], stored[0]) if stored else 0
                dut.ws_rd_valid.value = int(stored is not None)

            # dispatcher
            can = (not self.hold_low and self.since_issue + 1 >= self.spacing
                   and self.rng.random() >= self.stall_prob)
            dut.dsp_can_issue.value = int(can)

            # state that changes at the end of this cycle
            if commit:
                self.commit_cycles.append(cycle)
                self.act_ctx = self.pend_ctx
                self.act_valid = 1
                self.pend_valid = 0
                self.seen = self.pend_seen
            if capture is not None:
                self.pend_ctx = capture
                self.pend_valid = 1
                self.pend_seen = 1
                self.capture = None
            time = TIME_BASE + cycle
            if strobe is not None:
                kind, value = strobe
                self.strobe_cycles.append((kind, value, cycle))
                if kind == "slot":
                    value.slot = self.next_slot
                    self.next_slot = (self.next_slot + 1) % 256
                    value.times[0] = time
                    value.cycles[0] = now
                    self.capture = value
                    self.ts[0] = time
                    self.cycle_ts[0] = now
                    if value in self.strobe_sends:
                        beats = self.strobe_sends.pop(value)
                        self.stream += beats
                        self.source.send_nowait(self.frame(beats))
                else:
                    if self.pend_valid:
                        self.pend_seen |= 1 << value
                        self.pend_ctx.times[value] = time
                        self.pend_ctx.cycles[value] = now
                    else:
                        self.seen |= 1 << value
                        self.act_ctx.times[value] = time
                        self.act_ctx.cycles[value] = now
                    self.ts[value] = time
                    self.cycle_ts[value] = now
                if not self.stream or self.stream[-1] != "strobe":
                    self.stream.append("strobe")

            await ReadOnly()

            # observations
            valid = int(dut.s_re_tvalid.value)
            ready = int(dut.s_re_tready.value)
            self.tready_trace.append(ready if valid else 2)
            if commit:
                assert int(dut.ing_commit_ok.value), f"commit taken at cycle {cycle} without ing_commit_ok"
                assert not ready
            if valid and not ready and self.port_en and not commit:
                kind = self.kinds()[self.accepted]
                assert kind in ("first", "complete"), f"beat {self.accepted} ({kind}) refused at cycle {cycle}"
            if valid and ready:
                self.accept_cycles.append(cycle)
                self.accepted += 1
            # the vectors leave the whitening stages in the lane's first cycle, three after the issue
            while self.y_pending and self.y_pending[0][0] == cycle:
                self.y_pending.pop(0)[1]["y"] = int(dut.ing_tile_y.value)
            self.since_issue += 1
            if int(dut.ing_issue.value):
                record = dict(desc=unpack_desc(int(dut.ing_tile_desc.value)), cycle=cycle)
                self.issues.append(record)
                self.y_pending.append((cycle + Y_LAT, record))
                self.since_issue = 0
            for name in self.events:
                self.events[name] += int(getattr(dut, "ing_ev_" + name).value)
                if name != "erased" and int(getattr(dut, "ing_ev_" + name).value):
                    self.framing.append((name, int(dut.ing_ev_sym.value), int(dut.ing_ev_slot.value)))
            if int(dut.ing_ev_late_input.value):
                self.late_inputs.append((cycle - LATE_INPUT_LAT, int(dut.ing_ev_li_cause.value),
                                         int(dut.ing_ev_li_sym.value), int(dut.ing_ev_li_slot.value)))
            self.prev_commit_ok = int(dut.ing_commit_ok.value)
            self.lookup = (int(dut.ing_cs_tile.value), int(dut.ing_cs_alloc.value))
            self.ws_read = int(dut.ws_rd_prb.value) if int(dut.ws_rd_en.value) else None
            self.irc_mismatches += int(dut.ing_ev_irc_mismatch.value)
            if valid and ready and not int(dut.ing_in_sym_q.value):
                self.ts_sym = int(dut.s_re_tuser.value)
            else:
                self.ts_sym = int(dut.ing_ts_sym.value)

    # stimulus
    def slot_strobe(self, ctx):
        self.strobes.append(("slot", ctx))

    def symbol_strobe(self, sym):
        self.strobes.append(("sym", sym))

    async def strobes_done(self):
        while self.strobes:
            await self.cycles(1)
        await self.cycles(1)

    def symbol(self, ctx, sym, length=NUM_SC, tlast=True):
        beats = [Beat(self.data_rng.getrandbits(128), sym, False, ctx) for _ in range(length)]
        beats[-1].tlast = tlast
        return beats

    async def send(self, beats):
        self.stream += beats
        frame = []
        for beat in beats:
            frame.append(beat)
            if beat.tlast:
                await self.send_frame(frame)
                frame = []
        assert not frame, "a frame must end with tlast"

    async def send_frame(self, beats):
        await self.source.send(self.frame(beats))

    @staticmethod
    def frame(beats):
        data = b"".join(beat.data.to_bytes(BYTES_PER_BEAT, "little") for beat in beats)
        user = [beat.sym for beat in beats for _ in range(BYTES_PER_BEAT)]
        return AxiStreamFrame(data, tuser=user)

    async def drain(self, extra=40):
        await self.source.wait()
        await self.cycles(extra)
        while self.dut.ing_erase_q.value or self.dut.ing_in_sym_q.value:
            await self.cycles(10)
        await self.cycles(extra)

    def kinds(self):
        """Kind of every beat sent so far (first, complete or other), rerun when the stream grows."""
        if self.kinds_for != len(self.stream):
            self.kinds_cache = IngestModel(nrec_for).run(self.stream).kinds
            self.kinds_for = len(self.stream)
        return self.kinds_cache

    def first_accepts(self):
        """Cycle in which each symbol's first beat was taken, from the model's view of the stream."""
        return [cycle for kind, cycle in zip(self.kinds(), self.accept_cycles) if kind == "first"]

    def symbol_spans(self):
        """(first beat cycle, symbol, last cycle in progress or None when the stream leaves it open) per symbol.

        Only symbols of exactly 3,276 beats with TLAST on the last one get a closing cycle, the handshake of
        that beat; the others are left open and must meet no strobe.
        """
        beats = [item for item in self.stream if isinstance(item, Beat)]
        kinds = self.kinds()
        firsts = [index for index, kind in enumerate(kinds) if kind == "first"]
        spans = []
        for number, index in enumerate(firsts):
            end = firsts[number + 1] if number + 1 < len(firsts) else len(beats)
            segment = beats[index:end]
            whole = len(segment) == NUM_SC and segment[-1].tlast and not any(b.tlast for b in segment[:-1])
            last = self.accept_cycles[index + NUM_SC - 1] if whole else None
            next_first = self.accept_cycles[end] if end < len(beats) else None
            spans.append((self.accept_cycles[index], beats[index].sym, last, next_first))
        return spans

    def expected_late_inputs(self):
        """Late-input events from the strobe and handshake cycles, by the rules of the register map."""
        strobes = sorted((cycle, 0 if kind == "slot" else value) for kind, value, cycle in self.strobe_cycles)
        stamps = [0] * NUM_SYM
        expected = []
        spans = self.symbol_spans()
        pending = list(strobes)
        for first, sym, last, next_first in spans:
            while pending and pending[0][0] <= first:
                cycle, strobe_sym = pending.pop(0)
                stamps[strobe_sym] = (CYCLE_START + cycle) % CYCLE_MOD
            if sym < NUM_SYM:
                elapsed = (CYCLE_START + first - stamps[sym]) % CYCLE_MOD
                if elapsed > self.deadlines[first]:
                    expected.append((first, 0, sym, self.act_slots[first]))
            for cycle, _ in strobes:
                if last is not None and first < cycle <= last and sym < NUM_SYM:
                    expected.append((cycle, 1, sym, self.act_slots[cycle]))
                elif last is None and first < cycle and (next_first is None or cycle < next_first):
                    raise AssertionError(f"strobe at {cycle} meets symbol {sym} whose end the test cannot tell")
        return sorted(expected)

    def check_late_inputs(self):
        expected = self.expected_late_inputs()
        assert sorted(self.late_inputs) == expected, f"late inputs {sorted(self.late_inputs)} != {expected}"
        return expected

    def check(self):
        """Compare every issue with the model run over the whole stream."""
        model = IngestModel(nrec_for).run(self.stream)
        expected = model.issues
        got = self.issues
        for index, (want, have) in enumerate(zip(expected, got)):
            for name, value in want["desc"].items():
                assert have["desc"][name] == value, \
                    f"issue {index} tile {want['desc']['tile']} field {name}: {have['desc'][name]:#x} != {value:#x}"
            assert have["y"] == want["y"], f"issue {index} tile {want['desc']['tile']} vectors differ"
        assert len(got) == len(expected), f"{len(got)} tiles issued, {len(expected)} expected"
        for name, count in model.events.items():
            assert self.events[name] == count, f"event {name}: {self.events[name]} != {count}"
        assert self.accepted == sum(1 for item in self.stream if isinstance(item, Beat))
        return model


def signed16(value):
    value &= 0xFFFF
    return value - (1 << 16) if value >> 15 else value


def whiten_tile(y, wm):
    """The four vectors of a tile, each RE times the PRB's W on the model's product."""
    out = 0
    for vector in range(4):
        samples = [(signed16(y >> (32 * (4 * vector + ant))), signed16(y >> (32 * (4 * vector + ant) + 16)))
                   for ant in range(4)]
        for ant, (re, im) in enumerate(irc_model.whiten_vector(wm, samples)):
            out |= ((re & 0xFFFF) | ((im & 0xFFFF) << 16)) << (32 * (4 * vector + ant))
    return out


def irc_expected(ctx, issue):
    """A plain prediction of the model turned into that of the IRC tile check and the RE whitening."""
    desc = dict(issue["desc"])
    alloc = desc["alloc"]
    irc = ctx.entries[alloc]["irc"]
    if issue["early"]:
        # the rest of an early-ended symbol is erased without the check, its entry is not read
        desc.pop("nrec")
        return dict(desc=dict(desc, irc=irc), y=issue["y"], mismatch=False)
    stored = ctx.store.get(desc["tile"] // 3)
    mismatch = (stored is None or stored[0] != alloc) if irc else stored is not None
    desc["erase"] |= int(mismatch)
    desc["irc"] = irc
    if irc and not mismatch:
        desc["nrec"] = irc_model.nrec_word(stored[1])
        desc["wexp"] = stored[1] & ((1 << irc_model.WEXP_W) - 1)
    elif not irc:
        desc["wexp"] = 0
    if mismatch:
        # an erased tile's reciprocal and exponent are not used
        desc.pop("nrec")
        desc.pop("wexp", None)
    y = whiten_tile(issue["y"], stored[2]) if stored is not None else issue["y"]
    return dict(desc=desc, y=y, mismatch=mismatch)


def shapes_table():
    """Allocations of many shapes, with invalid entries in between."""
    return [
        make_entry(0x1001, 0, 1, layers=1, mod=0, scale=17, deadline=1000),
        make_entry(0x1002, 1, 4, start_sym=2, sym_count=10, dmrs_mask=(1 << 2) | (1 << 11), dmrs_mode=0,
                   layers=2, mod=1, scale=32, deadline=1100),
        dict(make_entry(0x0BAD, 8, 3), valid=0),
        make_entry(0x1003, 10, 7, dmrs_mask=(1 << 3) | (1 << 8), dmrs_mode=1, layers=3, mod=2, scale=8,
                   deadline=1200),
        make_entry(0x1004, 17, 1, start_sym=13, sym_count=1, layers=4, mod=3, scale=255, deadline=1300),
        make_entry(0x1005, 18, 40, start_sym=0, sym_count=4, dmrs_mask=1, dmrs_mode=1, layers=4, mod=1,
                   deadline=1400),
        dict(make_entry(0x0BAD, 70, 2), valid=0),
        make_entry(0x1006, 100, 2, start_sym=5, sym_count=3, layers=2, mod=2, deadline=1500),
        make_entry(0x1007, 102, 1, layers=1, mod=3, deadline=1600),
        make_entry(0x1008, 200, 72, start_sym=1, sym_count=13, dmrs_mask=(1 << 2), dmrs_mode=1, layers=4,
                   mod=0, deadline=1700),
        make_entry(0x1009, 272, 1, layers=3, mod=1, deadline=1800),
    ]


async def run_slot(bench, ctx, symbols, wait=True):
    """Slot strobe, then each symbol after its strobe, waiting for the source in between."""
    bench.slot_strobe(ctx)
    for sym in symbols:
        if sym:
            bench.symbol_strobe(sym)
        await bench.strobes_done()
        await bench.send(bench.symbol(ctx, sym))
        if wait:
            await bench.source.wait()


@cocotb.test(timeout_time=600, timeout_unit="us")
async def selection_shapes(dut):
    """Data RE selection, tiles and descriptors for allocations of many shapes over seven symbols of a slot."""
    bench = IngestBench(dut, SEED_INGEST_SHAPES)
    bench.spacing = 4
    bench.stall_prob = 0.1
    bench.source.set_pause_generator(iter(lambda: bench.rng.random() < 0.05, None))
    await bench.start()
    ctx = SlotContext(shapes_table(), invalid_tiles={3, 31, 32, 57, 300, 818})
    await run_slot(bench, ctx, SHAPES_SYMBOLS)
    await bench.drain()
    model = bench.check()
    bench.check_late_inputs()
    assert model.events["erased"] > 0
    assert any(issue["desc"]["vmask"] == 0b1010 for issue in model.issues)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def start_rules(dut):
    """Source ahead of the strobes, a late symbol 13 under its own slot, symbol 0 held for the commit."""
    bench = IngestBench(dut, SEED_INGEST_START_RULES)
    bench.spacing = 4
    await bench.start()
    table_a = [make_entry(0x2001, 0, 5, layers=2), make_entry(0x2002, 260, 13, mod=3)]
    table_b = [make_entry(0x3001, 3, 2, layers=1), make_entry(0x3002, 100, 3, mod=2)]
    ctx_a = SlotContext(table_a)
    ctx_b = SlotContext(table_b)
    ctx_c = SlotContext([make_entry(0x4001, 0, 1)])

    # slot a: symbols 0 and 1, then 12 and 13 queued ahead of their strobes
    await run_slot(bench, ctx_a, [0, 1])
    await bench.send(bench.symbol(ctx_a, 12))
    await bench.cycles(300)
    assert not bench.source.idle()
    bench.symbol_strobe(12)
    await bench.strobes_done()
    await bench.source.wait()
    bench.symbol_strobe(13)

    # next slot strobe, then the late symbol 13 of slot a
    bench.slot_strobe(ctx_b)
    await bench.strobes_done()
    await bench.cycles(50)
    assert not bench.commit_cycles[1:], "commit taken while symbol 13 of the old slot may still come"
    # symbol 13 also lacks tlast, so the commit meets beats that are being dropped
    await bench.send(bench.symbol(ctx_a, 13, tlast=False) + bench.symbol(ctx_a, 13, length=300))
    await bench.source.wait()
    await bench.cycles(20)

    # symbol 0 of slot b then follows the commit
    await bench.send(bench.symbol(ctx_b, 0))
    await bench.send(bench.symbol(ctx_b, 1))
    await bench.cycles(100)
    bench.symbol_strobe(1)
    await bench.strobes_done()
    await bench.source.wait()

    # slot c arrives before slot b reached symbol 13: its symbol 0 waits for the commit
    bench.slot_strobe(ctx_c)
    await bench.strobes_done()
    await bench.send(bench.symbol(ctx_c, 0))
    await bench.drain()
    bench.check()

    strobe_at = {}
    for kind, value, cycle in bench.strobe_cycles:
        key = ("slot", 0) if kind == "slot" else ("sym", value)
        strobe_at.setdefault(key, []).append(cycle)
    firsts = bench.first_accepts()
    assert len(bench.commit_cycles) == 3
    assert firsts[2] > strobe_at[("sym", 12)][0], "symbol 12 started before its strobe"
    assert firsts[4] > bench.commit_cycles[1], "symbol 0 of slot b started before the commit"
    assert firsts[3] < bench.commit_cycles[1], "late symbol 13 not detected under its own slot"
    assert firsts[5] > strobe_at[("sym", 1)][1], "symbol 1 of slot b started before its strobe"
    assert firsts[6] > bench.commit_cycles[2]
    assert bench.events["sym_seq"] == 1
    assert bench.events["tlast_missing"] == 1
    assert bench.commit_cycles[1] < bench.accept_cycles[-1 - NUM_SC - NUM_SC - NUM_SC], \
        "commit did not meet the dropped beats"


@cocotb.test(timeout_time=300, timeout_unit="us")
async def zero_after_empty_slot(dut):
    """Symbol 0 offered in the cycle after a slot strobe, when the old slot started nothing, waits for the commit."""
    bench = IngestBench(dut, SEED_INGEST_EMPTY_SLOT)
    bench.spacing = 4
    await bench.start()
    ctx_a = SlotContext([make_entry(0xA001, 0, 10)])
    ctx_b = SlotContext([make_entry(0xB001, 0, 10, layers=1, mod=3)])
    bench.slot_strobe(ctx_a)
    await bench.strobes_done()
    await bench.cycles(20)
    assert len(bench.commit_cycles) == 1
    bench.strobe_sends[ctx_b] = bench.symbol(ctx_b, 0)
    bench.slot_strobe(ctx_b)
    await bench.strobes_done()
    await bench.drain()
    bench.check()
    strobe_cycle = [cycle for kind, _, cycle in bench.strobe_cycles if kind == "slot"][-1]
    assert bench.first_accepts()[0] > bench.commit_cycles[1] > strobe_cycle + 1


@cocotb.test(timeout_time=300, timeout_unit="us")
async def dispatcher_backpressure(dut):
    """dsp_can_issue held low stalls only completing beats, and nothing is lost."""
    bench = IngestBench(dut, SEED_INGEST_BACKPRESSURE)
    await bench.start()
    ctx = SlotContext([make_entry(0x5001, 0, 30, layers=4, mod=3), make_entry(0x5002, 100, 50, dmrs_mask=2,
                                                                              dmrs_mode=1)])
    bench.slot_strobe(ctx)
    await bench.strobes_done()
    await bench.send(bench.symbol(ctx, 0))
    bench.symbol_strobe(1)
    await bench.send(bench.symbol(ctx, 1))
    for _ in range(12):
        bench.hold_low = True
        before = len(bench.issues)
        await bench.cycles(150)
        assert len(bench.issues) == before, "issue while dsp_can_issue was low"
        bench.hold_low = False
        bench.stall_prob = 0.5
        await bench.cycles(200)
    bench.stall_prob = 0.0
    await bench.drain()
    bench.check()
    bench.check_late_inputs()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def framing_errors(dut):
    """Missing and early TLAST, a new index mid-symbol, a one-beat symbol and an index out of sequence."""
    bench = IngestBench(dut, SEED_INGEST_FRAMING)
    bench.spacing = 4
    await bench.start()
    ctx = SlotContext([make_entry(0x6001, 0, 4, layers=2), make_entry(0x6002, 10, 3, dmrs_mask=1 << 4,
                                                                      dmrs_mode=1),
                       make_entry(0x6003, 250, 23, mod=2)], invalid_tiles={31})
    bench.slot_strobe(ctx)
    for sym in range(1, NUM_SYM):
        bench.symbol_strobe(sym)
    await bench.strobes_done()

    # symbol 0 without tlast, five more beats of it, then tlast
    beats = bench.symbol(ctx, 0, tlast=False) + bench.symbol(ctx, 0, length=5)
    # symbol 1 without tlast, followed at once by symbol 2
    beats += bench.symbol(ctx, 1, tlast=False) + bench.symbol(ctx, 2)
    # symbol 3 ends early inside allocation 1, on a tile's second beat
    beats += bench.symbol(ctx, 3, length=3 * 10 * 4 + 1)
    # symbol 4 ends early on the completing beat of tile 8
    beats += bench.symbol(ctx, 4, length=4 * 9)
    # symbol 5 is cut by symbol 6 in the middle of allocation 2
    beats += bench.symbol(ctx, 5, length=4 * 800 + 2, tlast=False) + bench.symbol(ctx, 6)
    # a one-beat symbol 7, then symbol 9 out of sequence
    beats += bench.symbol(ctx, 7, length=1) + bench.symbol(ctx, 9)
    # symbol 10 is cut at a tile boundary before any allocation
    beats += bench.symbol(ctx, 10, length=8, tlast=False) + bench.symbol(ctx, 11)
    await bench.send(beats)
    await bench.drain()
    model = bench.check()
    assert model.events["tlast_missing"] == 2
    assert model.events["early_end"] == 5
    assert model.events["sym_seq"] == 1
    bench.check_late_inputs()

    # each framing event names the symbol concerned and the active slot
    def symbols(name):
        return [sym for kind, sym, _ in bench.framing if kind == name]

    assert symbols("tlast_missing") == [0, 1]
    assert symbols("early_end") == [3, 4, 5, 7, 10]
    assert symbols("sym_seq") == [9]
    assert {slot for _, _, slot in bench.framing} == {ctx.slot}


@cocotb.test(timeout_time=300, timeout_unit="us")
async def reset_mid_symbol(dut):
    """A reset in mid-symbol, then beats dropped up to tlast, and a restart after a symbol strobe."""
    bench = IngestBench(dut, SEED_INGEST_RESET)
    bench.spacing = 4
    await bench.start()
    ctx = SlotContext([make_entry(0x7001, 0, 273)])
    bench.slot_strobe(ctx)
    await bench.strobes_done()
    await bench.send(bench.symbol(ctx, 0))
    await bench.cycles(1500)
    before = len(bench.issues)
    assert 0 < before < 819

    # reset with the source still sending
    bench.rst_n = 0
    bench.port_en = 0
    await bench.cycles(3)
    assert not int(dut.s_re_tready.value)
    bench.cut_at_reset()
    bench.rst_n = 1
    bench.act_valid = bench.pend_valid = 0
    bench.act_ctx = bench.capture = None
    bench.seen = 0

    # the rest of the symbol is dropped up to its tlast, from the first cycle of port_en
    ctx_2 = SlotContext([make_entry(0x7002, 5, 3)])
    await bench.send(bench.symbol(ctx, 0, length=700))
    await bench.cycles(2)
    taken = len(bench.accept_cycles)
    bench.port_en = 1
    await bench.cycles(3)
    assert bench.accept_cycles[taken] == bench.port_en_cycle, "beat not taken in the first cycle after reset"
    await bench.source.wait()
    bench.slot_strobe(ctx_2)
    await bench.strobes_done()
    await bench.send(bench.symbol(ctx_2, 0))
    await bench.drain()
    assert len(bench.issues) == before + 9
    bench.check()

    # a second reset, this time left by a symbol strobe
    bench.rst_n = 0
    bench.port_en = 0
    await bench.cycles(3)
    bench.cut_at_reset()
    bench.rst_n = 1
    bench.act_valid = bench.pend_valid = 0
    bench.act_ctx = bench.capture = None
    await bench.cycles(2)
    bench.port_en = 1
    ctx_3 = SlotContext([make_entry(0x7003, 1, 1)])
    bench.slot_strobe(ctx_3)
    await bench.strobes_done()
    await bench.send(bench.symbol(ctx_3, 0))
    await bench.drain()
    bench.check()


async def tready_run(dut, data_seed):
    bench = IngestBench(dut, SEED_INGEST_DATA_A, data_seed=data_seed)
    bench.stall_prob = 0.3
    bench.source.set_pause_generator(iter(lambda: bench.rng.random() < 0.1, None))
    await bench.start()
    ctx = SlotContext([make_entry(0x8001, 0, 20), make_entry(0x8002, 30, 2, dmrs_mask=1, dmrs_mode=1)])
    bench.slot_strobe(ctx)
    await bench.strobes_done()
    await bench.send(bench.symbol(ctx, 0, length=900))
    bench.symbol_strobe(1)
    await bench.send(bench.symbol(ctx, 1))
    await bench.drain()
    bench.check()
    bench.stop()
    return bench.tready_trace


@cocotb.test(timeout_time=300, timeout_unit="us")
async def tready_independent_of_data(dut):
    """The same traffic with different TDATA gives the same TREADY in every cycle."""
    first = await tready_run(dut, SEED_INGEST_DATA_A)
    second = await tready_run(dut, SEED_INGEST_DATA_B)
    assert first == second


@cocotb.test(timeout_time=300, timeout_unit="us")
async def full_band_rate(dut):
    """A 273-PRB symbol at the dispatcher's 8-cycle spacing, measuring cycles from first beat to last issue."""
    bench = IngestBench(dut, SEED_INGEST_FULL_BAND)
    await bench.start()
    ctx = SlotContext([make_entry(0x9001, 0, 273)])
    bench.slot_strobe(ctx)
    await bench.strobes_done()
    await bench.send(bench.symbol(ctx, 0))
    await bench.drain()
    bench.check()
    first_cycle = bench.first_accepts()[0]
    span = bench.issues[-1]["cycle"] - first_cycle
    gaps = {b["cycle"] - a["cycle"] for a, b in zip(bench.issues, bench.issues[1:])}
    dut._log.info("full band: 819 tiles issued %d cycles after the first beat", span)
    assert gaps == {ISSUE_SPACING}
    assert span == 3 + ISSUE_SPACING * 818
    bench.check_late_inputs()


@cocotb.test(timeout_time=600, timeout_unit="us")
async def late_input_events(dut):
    """Late first beats at the deadline's limit and across the cycle count wrap, symbols in progress at strobes."""
    bench = IngestBench(dut, SEED_INGEST_LATE_INPUT)
    bench.spacing = 4
    await bench.start()
    ctx = SlotContext([make_entry(0xC001, 0, 4), make_entry(0xC002, 200, 10)])
    ctx_next = SlotContext([make_entry(0xC003, 10, 2)])

    # the slot strobe comes a few cycles before the cycle count wraps
    bench.in_deadline = 1
    await bench.cycles(3000 - 12 - bench.cycle)
    bench.slot_strobe(ctx)
    await bench.strobes_done()
    await bench.send(bench.symbol(ctx, 0))
    await bench.source.wait()

    # a first beat waiting for its strobe is taken one cycle after it: on time at 1, late at 0
    await bench.send(bench.symbol(ctx, 1))
    await bench.cycles(20)
    bench.symbol_strobe(1)
    await bench.source.wait()
    bench.in_deadline = 0
    await bench.send(bench.symbol(ctx, 2))
    await bench.cycles(20)
    bench.symbol_strobe(2)
    await bench.source.wait()

    # a source 150 cycles behind its strobe
    bench.in_deadline = 100
    bench.symbol_strobe(3)
    await bench.cycles(150)
    await bench.send(bench.symbol(ctx, 3))
    await bench.source.wait()

    # a slow source: strobes 5 and 6 and the next slot strobe meet symbols still in progress
    bench.source.set_pause_generator(iter(lambda: bench.rng.random() < 0.5, None))
    bench.symbol_strobe(4)
    await bench.strobes_done()
    await bench.send(bench.symbol(ctx, 4))
    await bench.cycles(500)
    bench.symbol_strobe(5)
    await bench.cycles(700)
    bench.symbol_strobe(6)
    await bench.source.wait()
    await bench.send(bench.symbol(ctx, 5))
    await bench.cycles(400)
    bench.slot_strobe(ctx_next)
    await bench.source.wait()
    await bench.send(bench.symbol(ctx, 6))
    await bench.source.wait()
    bench.source.set_pause_generator(None)
    await bench.send(bench.symbol(ctx_next, 0))
    await bench.drain()
    bench.check()
    expected = bench.check_late_inputs()

    firsts = bench.first_accepts()
    strobe_at = [cycle for _, _, cycle in bench.strobe_cycles]
    assert firsts[1] == strobe_at[1] + 1 and firsts[2] == strobe_at[2] + 1
    causes = [(cause, sym) for _, cause, sym, _ in expected]
    assert (0, 1) not in causes and (0, 2) in causes and (0, 3) in causes
    assert causes.count((1, 4)) == 2 and (1, 5) in causes
    assert (0, 0) in [(cause, sym) for _, cause, sym, slot in expected if slot == ctx_next.slot]


def irc_table():
    """IRC allocations at both ends of the band around a plain one, some data symbols with DMRS."""
    return [
        make_entry(0xD001, 0, 10, layers=2, mod=1, irc=1),
        make_entry(0xD002, 10, 10, layers=4, mod=2),
        make_entry(0xD003, 20, 10, dmrs_mask=1 << 1, dmrs_mode=1, layers=3, mod=3, irc=1),
        make_entry(0xD004, 263, 10, layers=4, mod=0, irc=1),
    ]


def irc_store(rng):
    """Entries for every PRB of the IRC allocations, with one missing, one of another allocation in each
    kind of place, an entry in the plain allocation and one outside every allocation."""
    def entry(alloc):
        return (alloc, rng.randrange(-6, 2), [rng.randrange(-32768, 32768) for _ in range(irc_model.VALUES)])
    store = {prb: entry(0) for prb in range(0, 10)}
    store.update({prb: entry(2) for prb in range(20, 30)})
    store.update({prb: entry(3) for prb in range(263, 273)})
    del store[3]
    store[5] = entry(7)
    store[272] = entry(3)
    store[271] = entry(0)
    store[12] = entry(1)
    store[100] = entry(9)
    return store


def check_irc(bench, contexts):
    """Every issue against the transaction model turned into the IRC prediction of its slot's context."""
    by_slot = {ctx.slot: ctx for ctx in contexts}
    model = IngestModel(nrec_for).run(bench.stream)
    expected = [irc_expected(by_slot[issue["desc"]["slot"]], issue) for issue in model.issues]
    assert len(bench.issues) == len(expected), f"{len(bench.issues)} tiles issued, {len(expected)} expected"
    for index, (want, have) in enumerate(zip(expected, bench.issues)):
        for name, value in want["desc"].items():
            assert have["desc"][name] == value, \
                f"issue {index} tile {want['desc']['tile']} field {name}: {have['desc'][name]:#x} != {value:#x}"
        assert have["y"] == want["y"], f"issue {index} tile {want['desc']['tile']} vectors differ"
    mismatches = sum(want["mismatch"] for want in expected)
    assert bench.irc_mismatches == mismatches, f"{bench.irc_mismatches} mismatch events, {mismatches} expected"
    erased = sum(want["desc"]["erase"] for want in expected)
    assert bench.events["erased"] == erased, f"{bench.events['erased']} erased tiles, {erased} expected"
    return expected


@cocotb.test(timeout_time=600, timeout_unit="us")
async def irc_tile_check(dut):
    """IRC tile check and RE whitening: every row of the check's table, PRB 272, pauses on both sides."""
    bench = IngestBench(dut, SEED_INGEST_IRC)
    bench.spacing = 4
    bench.stall_prob = 0.2
    bench.source.set_pause_generator(iter(lambda: bench.rng.random() < 0.1, None))
    await bench.start()
    ctx = SlotContext(irc_table(), invalid_tiles={6, 31}, store=irc_store(bench.rng))
    await run_slot(bench, ctx, [0, 1, 2])
    await bench.drain()
    expected = check_irc(bench, [ctx])
    assert any(want["mismatch"] for want in expected)
    assert any(want["desc"]["irc"] and not want["mismatch"] for want in expected)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def irc_slot_change_and_early_end(dut):
    """Symbol 0 of the next slot taken right after the commit reads the new bank, and an early end in an IRC PRB."""
    bench = IngestBench(dut, SEED_INGEST_IRC_SLOTS)
    bench.spacing = 4
    await bench.start()
    ctx_a = SlotContext(irc_table(), store=irc_store(bench.rng))
    # prbs 0 to 9 turn plain and prbs 10 to 19 take interference rejection in the next slot
    table_b = [make_entry(0xE001, 0, 10, layers=2), make_entry(0xE002, 10, 10, layers=4, mod=1, irc=1)]
    store_b = {prb: (1, bench.rng.randrange(-6, 2), [bench.rng.randrange(-32768, 32768) for _ in range(16)])
               for prb in range(10, 20)}
    ctx_b = SlotContext(table_b, store=store_b)
    await run_slot(bench, ctx_a, [0])
    bench.slot_strobe(ctx_b)
    await bench.strobes_done()
    await bench.send(bench.symbol(ctx_b, 0))
    await bench.source.wait()
    # tlast on subcarrier 129, inside prb 10
    bench.symbol_strobe(1)
    await bench.strobes_done()
    await bench.send(bench.symbol(ctx_b, 1, length=130))
    await bench.source.wait()
    bench.symbol_strobe(2)
    await bench.strobes_done()
    await bench.send(bench.symbol(ctx_b, 2))
    await bench.drain()
    expected = check_irc(bench, [ctx_a, ctx_b])
    assert bench.commit_cycles[-1] + 1 in bench.first_accepts(), "symbol 0 was not taken right after the commit"
    assert any(want["desc"]["irc"] and want["desc"]["erase"] and not want["mismatch"] for want in expected)
    assert not any(want["mismatch"] for want in expected if want["desc"]["slot"] == ctx_b.slot)


def test_ingest():
    rtl = slv_runner.RTL
    slv_runner.run("ingest", "slv_ingest", "test_ingest", Path(__file__).parent, [rtl / "front" / "slv_ingest.v", rtl / "front" / "slv_irc_whiten.v"],
                   SEED_INGEST_BUILD, extra_sources=[rtl / "checkers" / "slv_ingest_chk.sv"],
                   testcase=os.environ.get("SLV_TESTCASE"))
