import logging
import random
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSource

from chan_store_model import (LATE_LIMIT, NUM_TILE, SLOT_LSB, SLOT_W, SOP_LSB, ChanStoreModel, field, make_user,
                              slot_diff)
from common import slv_runner
from model import irc_model
from model import spec_constants as spec
from model.top_model import IRC_INC
from tb.chan_source import ChannelBeat, pack_channel_row, pack_covariance_beats

SEED_CHAN_BUILD = 3300
SEED_CHAN_WRITE_READ = 3301
SEED_CHAN_WAIT = 3302
SEED_CHAN_RETAG = 3303
SEED_CHAN_RESET = 3304
SEED_CHAN_PAST_END = 3305
SEED_CHAN_COMMIT_MID = 3306
SEED_CHAN_IDLE_PACKETS = 3307
SEED_CHAN_IDLE_BUS_NOISE = 3308
SEED_CHAN_HOLD_MID_PRB = 3309
SEED_CHAN_HOLD_LAST_BEAT = 3320
SEED_CHAN_HOLD_SWEEP = 3321
SEED_CHAN_HOLD_PAUSES = 3322
SEED_CHAN_HOLD_RETAG = 3323
SEED_CHAN_HOLD_DROPPED = 3324
SEED_CHAN_HOLD_PAST_END = 3325
SEED_CHAN_HOLD_RETAG_SAME = 3326
SEED_CHAN_HOLD_SAME_SLOT = 3327
SEED_CHAN_RETAG_SPLITS_PRB = 3328

# nearest even period in picoseconds, the clock generator needs equal halves
CLOCK_PS = 2714
BYTES_PER_BEAT = 16
READ_LATENCY = 2
FIRST_SLOT = 40
IDLE_SOP_PROB = 0.5

# commit hold of the channel store chapter
HOLD_MAX = IRC_INC["SLV_IRC_COMMIT_HOLD_MAX"]
ROWS = spec.SLV_NUM_ANT
TILES_PER_PRB = spec.SLV_TILES_PER_PRB
PRB_BEATS = spec.SLV_COV_BEATS + TILES_PER_PRB * ROWS
CHANNEL_SCALE = 4.0 * (1 << spec.SLV_SAMPLE_FRAC) / np.sqrt(2)
COMMIT_LIMIT = 2000

# cycles of a hold before the capture that replaces the pending table
REPLACE_AFTER_DUE = 10


class ChanBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = ChanStoreModel()
        self.cycle = 0
        self.wr_slot = FIRST_SLOT
        self.pulse = None
        self.lookups = []
        self.reads = []
        self.read_checks = {}
        self.read_count = 0
        self.late_pulses = 0
        self.late_records = []
        self.port_en = 0
        self.rst_n = 0
        self.port_en_cycle = 0
        self.in_packet = False
        self.packet_beats = 0
        self.accept_cycles = []
        self.accepted = []
        self.idle_sop_mid_tile = 0
        self.log = []
        self.prev_lookup = None
        self.lookup_log = []
        self.due = False
        self.due_cycle = None
        self.due_after = None
        self.pulse_after = None
        self.commits = []
        self.due_states = []
        self.retag_states = []
        self.ws_writes = []
        self.misplaced = 0
        self.irc_mode = False
        self.expected_tiles = None
        self.captures = []
        self.commit_keeps_slot = False
        self.rule_error = None
        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_ch"), dut.clk, dut.rst_n,
                                      reset_active_level=False)
        self.source.log.setLevel(logging.WARNING)

    async def start(self):
        dut = self.dut
        Clock(dut.clk, CLOCK_PS, unit="ps").start()
        dut.rst_n.value = 0
        dut.port_en.value = 0
        dut.tm_wr_slot.value = self.wr_slot
        dut.tm_wr_retag.value = 0
        dut.tm_commit_due.value = 0
        dut.tm_commit.value = 0
        dut.host_irc_load_en.value = 0
        dut.host_irc_load_shift.value = 0
        dut.ing_cs_tile.value = 0
        dut.ing_cs_alloc.value = 0
        dut.dsp_cs_rd.value = 0
        dut.dsp_cs_tile.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        self.rst_n = 1
        cocotb.start_soon(self.loop())
        await self.cycles(2)
        self.port_en = 1

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            # a broken tready rule is raised after the edge, so that the checker reports the same cycle first
            assert self.rule_error is None, self.rule_error
            self.cycle += 1
            cycle = self.cycle
            dut.port_en.value = self.port_en
            if self.port_en and not self.port_en_cycle:
                self.port_en_cycle = cycle
            elif not self.port_en:
                self.port_en_cycle = 0
            if self.rst_n != int(dut.rst_n.value):
                dut.rst_n.value = self.rst_n
                if not self.rst_n:
                    self.log.append(("reset",))
                    self.in_packet = False
                    self.packet_beats = 0

            # slot controls, the commit stays due until the store releases it as the top level does
            retag = 0
            capture = None
            if self.pulse == "commit":
                self.due = True
            elif self.pulse in ("retag", "retag_same"):
                retag = 1
                if self.pulse == "retag":
                    self.wr_slot = (self.wr_slot + 1) % 256
            elif self.pulse in ("replace", "replace_same"):
                # a capture that replaces the pending table, as the timing controller makes it, with the
                # commit not due in its cycle and the new slot number from the next cycle on
                retag = 1
                capture = self.pulse
                self.captures.append(cycle)
            self.pulse = None
            first_due = self.due and self.due_cycle is None
            if first_due:
                self.due_cycle = cycle
            due_now = self.due and capture is None
            dut.tm_commit_due.value = int(due_now)
            dut.tm_wr_retag.value = retag
            dut.tm_wr_slot.value = self.wr_slot

            # lookups and reads
            lookup = self.lookups.pop(0) if self.lookups else None
            if lookup is not None:
                dut.ing_cs_tile.value = lookup[0]
                dut.ing_cs_alloc.value = lookup[1]
            read = self.reads.pop(0) if self.reads else None
            dut.dsp_cs_rd.value = int(read is not None)
            if read is not None:
                dut.dsp_cs_tile.value = read
                self.read_checks[cycle + READ_LATENCY] = read

            await Timer(1, "ps")
            commit = int(due_now and not int(dut.cs_irc_hold.value))
            dut.tm_commit.value = commit
            await ReadOnly()
            if first_due:
                self.due_states.append(self.irc_state())
            if retag:
                self.retag_states.append(self.irc_state())

            # tready rule and accepted beats
            if int(dut.s_ch_tvalid.value):
                tuser = int(dut.s_ch_tuser.value)
                diff = slot_diff(field(tuser, SLOT_LSB, SLOT_W), self.wr_slot)
                in_packet = self.in_packet or field(tuser, SOP_LSB, 1)
                waits = in_packet and 0 < diff < LATE_LIMIT
                expect_ready = self.port_en and not due_now and not retag and not waits
                tready = int(dut.s_ch_tready.value)
                # the covariance unit may hold beats back on top of the rule
                if self.irc_mode and tready and not expect_ready:
                    self.rule_error = f"beat taken against the tready rule at cycle {cycle}"
                elif not self.irc_mode and tready != int(bool(expect_ready)):
                    self.rule_error = f"tready rule broken at cycle {cycle}"
                if tready:
                    if in_packet:
                        self.in_packet = not int(dut.s_ch_tlast.value)
                        self.packet_beats = 0 if not self.in_packet else (
                            1 if field(tuser, SOP_LSB, 1) else self.packet_beats + 1)
                    self.accepted.append((int(dut.s_ch_tdata.value), tuser, int(dut.s_ch_tlast.value)))
                    self.accept_cycles.append(cycle)
                    if not self.irc_mode:
                        self.log.append(("beat", int(dut.s_ch_tdata.value), int(dut.s_ch_tlast.value), tuser,
                                         self.wr_slot))
                    if self.due_after is not None and len(self.accepted) == self.due_after:
                        self.pulse = "commit"
                        self.due_after = None
                    if self.pulse_after is not None and len(self.accepted) == self.pulse_after[0]:
                        self.pulse = self.pulse_after[1]
                        self.pulse_after = None
            if commit:
                self.log.append(("commit",))
                if not self.commit_keeps_slot:
                    self.wr_slot = (self.wr_slot + 1) % 256
                self.commits.append((self.due_cycle, cycle))
                self.due = False
                self.due_cycle = None
            if int(dut.cs_ws_wr_en.value):
                self.ws_writes.append((cycle, int(dut.cs_ws_wr_prb.value), int(dut.cs_ws_wr_entry.value)))
            self.misplaced += int(dut.cs_ev_cov_misplaced.value)
            if retag:
                self.log.append(("retag",))
            if capture == "replace":
                self.wr_slot = (self.wr_slot + 1) % 256
            self.late_pulses += int(dut.cs_ev_late_chan.value)
            if int(dut.cs_ev_late_chan.value):
                self.late_records.append((int(dut.cs_ev_alloc.value), int(dut.cs_ev_slot.value)))

            # results
            if self.prev_lookup is not None:
                self.lookup_log.append((self.prev_lookup, int(dut.cs_tile_valid.value), int(dut.cs_nrec.value)))
            self.prev_lookup = lookup
            if cycle in self.read_checks:
                tile = self.read_checks.pop(cycle)
                expected = self.expect_h(tile)
                got = int(dut.cs_h.value)
                assert got == expected, f"cs_h of tile {tile} wrong at cycle {cycle}"
                self.read_count += 1

    async def idle_noise(self, seed):
        """Random TDATA, TUSER and TLAST in every cycle with TVALID low."""
        dut = self.dut
        rng = random.Random(seed)
        user_width = len(dut.s_ch_tuser)
        data_width = len(dut.s_ch_tdata)
        while True:
            # the source changes TVALID only at the rising edge and drives every
            # field with a beat, so noise from the falling edge never reaches a beat
            await FallingEdge(dut.clk)
            if str(dut.s_ch_tvalid.value) != "0":
                continue
            sop = rng.random() < IDLE_SOP_PROB
            tuser = rng.getrandbits(user_width) & ~(1 << SOP_LSB) | (int(sop) << SOP_LSB)
            dut.s_ch_tdata.value = rng.getrandbits(data_width)
            dut.s_ch_tuser.value = tuser
            dut.s_ch_tlast.value = rng.getrandbits(1)

            # gap after row 0 or row 2 of a tile
            if sop and self.in_packet and self.packet_beats % 2 == 1:
                self.idle_sop_mid_tile += 1

    def irc_state(self):
        """What the covariance unit holds when the commit becomes due, to show which cases a run reached."""
        irc = self.dut.u_irc
        if not int(irc.irc_drain_q.value) or int(irc.irc_rec_bad_q.value):
            return "no whole prb"
        if not int(irc.irc_taken_q.value):
            return "waiting for the factorization"
        return "in the drain"

    def expect_h(self, tile):
        if self.expected_tiles is not None:
            return sum(row << (128 * index) for index, row in enumerate(self.expected_tiles[tile]))
        self.run_model()
        return self.model.expected_h(tile)

    def run_model(self):
        for entry in self.log:
            if entry[0] == "beat":
                self.model.beat(*entry[1:])
            elif entry[0] == "commit":
                self.model.commit()
            elif entry[0] == "reset":
                self.model.reset()
            else:
                self.model.retag()
        self.log.clear()

    async def send(self, beats, tlast=True):
        data = bytearray()
        user = []
        for tdata, tuser in beats:
            data += tdata.to_bytes(BYTES_PER_BEAT, "little")
            user += [tuser] * BYTES_PER_BEAT
        frame = AxiStreamFrame(bytes(data), tuser=user)
        await self.source.send(frame)
        if not tlast:
            raise ValueError("frames always end with tlast")

    @staticmethod
    def beats_sent(beats):
        return [(tdata, tuser, int(index == len(beats) - 1)) for index, (tdata, tuser) in enumerate(beats)]

    def packet(self, alloc, first_tile, tiles, nvar, slot):
        beats = []
        for beat in range(4 * tiles):
            user = make_user(alloc, first_tile, nvar, slot, beat == 0)
            beats.append((self.rng.getrandbits(128), user))
        return beats

    async def drain(self):
        await self.source.wait()
        await self.cycles(4)

    async def commit(self, drain=True):
        if drain:
            await self.drain()
        self.pulse = "commit"
        await self.cycles(3)

    async def wait_commit(self, count):
        for _ in range(COMMIT_LIMIT):
            if len(self.commits) >= count:
                return
            await self.cycles(1)
        raise AssertionError(f"no commit within {COMMIT_LIMIT} cycles")

    async def check_tiles(self, expected):
        """Look up every tile and read every valid one against the rows in expected, which lists every valid tile."""
        self.lookup_log = []
        for tile in range(NUM_TILE):
            self.lookups.append((tile, tile % 16))
        while self.lookups:
            await self.cycles(1)
        await self.cycles(3)
        valid = {tile for (tile, _), bit, _ in self.lookup_log if bit}
        assert valid == set(expected), f"valid tiles {sorted(valid ^ set(expected))} differ from the rule"
        self.expected_tiles = expected
        for tile in sorted(valid):
            self.reads.append(tile)
        while self.reads or self.read_checks:
            await self.cycles(1)
        self.expected_tiles = None

    def assert_plain_commits(self):
        """Without covariance packets every commit falls in the cycle in which it became due."""
        assert self.commits, "no commit"
        late = [(due, commit) for due, commit in self.commits if commit != due]
        assert not late, f"commits held without a covariance packet: {late}"

    async def retag(self, same_slot=False):
        self.pulse = "retag_same" if same_slot else "retag"
        await self.cycles(3)

    async def check_active_bank(self):
        """Look up every tile and read every valid one, comparing with the model's active bank."""
        self.run_model()
        self.lookup_log = []
        for tile in range(NUM_TILE):
            self.lookups.append((tile, tile % 16))
        while self.lookups:
            await self.cycles(1)
        await self.cycles(3)
        self.run_model()
        seen_valid = set()
        assert len(self.lookup_log) == NUM_TILE
        for (tile, alloc), valid, nrec in self.lookup_log:
            expect = tile in self.model.valid[self.model.act]
            assert valid == int(expect), f"valid bit of tile {tile} is {valid}"
            if valid:
                seen_valid.add(tile)
            if alloc in self.model.nrec[self.model.act]:
                assert nrec == self.model.nrec[self.model.act][alloc], f"nrec of allocation {alloc}"
        for tile in sorted(seen_valid):
            self.reads.append(tile)
        while self.reads or self.read_checks:
            await self.cycles(1)
        return len(seen_valid)


async def traffic(bench, packets, pause_prob=0.2):
    bench.source.set_pause_generator(iter(lambda: bench.rng.random() < pause_prob, None))
    sent = []
    for alloc, first_tile, tiles, nvar, slot in packets:
        beats = bench.packet(alloc, first_tile, tiles, nvar, slot)
        sent += bench.beats_sent(beats)
        await bench.send(beats)
    return sent


@cocotb.test()
async def write_and_read(dut):
    """Packets for the write bank are written, late ones dropped and counted, reads at t+2."""
    bench = ChanBench(dut, SEED_CHAN_WRITE_READ)
    await bench.start()
    slot = bench.wr_slot
    packets = [
        (0, 0, 5, 0x1000, slot),
        (1, 5, 20, 0x0003, slot),
        (2, 30, 3, 0x0000, (slot - 1) % 256),
        (3, 40, 2, 0xFFFF, slot),
        (4, 100, 200, 0x0800, slot),
        (5, 400, 4, 0x1234, (slot - 100) % 256),
        (6, 500, 300, 0x7FFF, slot),
    ]
    await traffic(bench, packets)
    await bench.commit()
    valid = await bench.check_active_bank()
    assert valid == 5 + 20 + 2 + 200 + 300
    assert bench.model.late_events == 2
    assert bench.late_pulses == 2
    assert bench.late_records == bench.model.late_records == [(2, (slot - 1) % 256), (5, (slot - 100) % 256)]
    assert bench.read_count == valid
    bench.assert_plain_commits()


@cocotb.test()
async def idle_bus_values_ignored(dut):
    """Random TDATA, TUSER and TLAST while TVALID is low, often with start of packet inside a tile, are ignored."""
    bench = ChanBench(dut, SEED_CHAN_IDLE_PACKETS)
    await bench.start()
    cocotb.start_soon(bench.idle_noise(SEED_CHAN_IDLE_BUS_NOISE))
    slot = bench.wr_slot
    packets = [
        (0, 0, 12, 0x0100, slot),
        (1, 20, 9, 0x0000, slot),
        (2, 60, 5, 0x2000, (slot - 1) % 256),
        (3, 100, 16, 0x0ABC, slot),
        (4, 300, 7, 0x7FFF, slot),
    ]
    sent = await traffic(bench, packets, pause_prob=0.5)
    await bench.commit()
    valid = await bench.check_active_bank()
    assert bench.accepted == sent, "accepted beats differ from the beats sent"
    assert bench.idle_sop_mid_tile >= 10, f"only {bench.idle_sop_mid_tile} idle start-of-packet values inside a tile"
    assert valid == 12 + 9 + 16 + 7
    assert bench.read_count == valid
    assert bench.model.late_events == 1
    assert bench.late_pulses == 1
    assert bench.late_records == bench.model.late_records == [(2, (slot - 1) % 256)]
    bench.assert_plain_commits()


@cocotb.test()
async def wait_then_swap(dut):
    """A packet for the slot after the write bank waits until the swap."""
    bench = ChanBench(dut, SEED_CHAN_WAIT)
    await bench.start()
    slot = bench.wr_slot
    await traffic(bench, [(0, 10, 4, 0x0100, slot)], pause_prob=0.0)
    await bench.drain()
    early = bench.packet(1, 20, 6, 0x0200, slot + 1)
    cocotb.start_soon(bench.send(early))
    await bench.cycles(40)
    assert not bench.source.idle()
    bench.run_model()
    assert bench.model.valid[bench.model.wr] == set(range(10, 14))
    await bench.commit(drain=False)
    await bench.drain()
    valid = await bench.check_active_bank()
    assert valid == 4
    await bench.commit()
    valid = await bench.check_active_bank()
    assert valid == 6
    assert bench.late_pulses == 0
    bench.assert_plain_commits()


@cocotb.test()
async def retag_and_swap_clear(dut):
    """A retag clears the write bank, and a bank is cleared when it becomes the write bank."""
    bench = ChanBench(dut, SEED_CHAN_RETAG)
    await bench.start()
    slot = bench.wr_slot
    await traffic(bench, [(0, 0, 10, 0x0100, slot)])
    await bench.drain()
    await bench.retag()
    await traffic(bench, [(1, 50, 3, 0x0100, slot), (2, 60, 2, 0x0200, slot + 1)])
    await bench.commit()
    valid = await bench.check_active_bank()
    assert valid == 2
    assert bench.late_pulses == 1
    await traffic(bench, [(3, 70, 1, 0x0300, slot + 2)])
    await bench.commit()
    valid = await bench.check_active_bank()
    assert valid == 1
    await bench.commit()
    valid = await bench.check_active_bank()
    assert valid == 0

    # a retag that keeps the slot number, in the middle of a packet
    await traffic(bench, [(4, 400, 40, 0x0400, bench.wr_slot)], pause_prob=0.0)
    await bench.cycles(43)
    await bench.retag(same_slot=True)
    await bench.commit()
    valid = await bench.check_active_bank()
    lost = sorted(tile for tile in range(400, 440) if tile not in bench.model.valid[bench.model.act])
    assert bench.model.retag_rows[-1] != 0, "the retag did not split a tile"
    assert lost == list(range(400, 400 + len(lost))) and len(lost) < 40, f"tiles lost to the retag: {lost}"
    assert valid == 40 - len(lost)
    bench.assert_plain_commits()


@cocotb.test()
async def commit_mid_packet(dut):
    """A swap in the middle of a packet makes the rest of it late, counted once."""
    bench = ChanBench(dut, SEED_CHAN_COMMIT_MID)
    await bench.start()
    await traffic(bench, [(7, 100, 30, 0x0321, bench.wr_slot)], pause_prob=0.0)
    await bench.cycles(50)
    await bench.commit(drain=False)
    await bench.drain()
    valid = await bench.check_active_bank()
    assert 0 < valid < 30
    assert bench.model.late_events == 1
    assert bench.late_pulses == 1
    assert bench.late_records == bench.model.late_records
    bench.assert_plain_commits()


@cocotb.test()
async def reset_mid_packet(dut):
    """After a reset the remainder of a cut packet is dropped, whatever its tag, until the next start of packet."""
    bench = ChanBench(dut, SEED_CHAN_RESET)
    await bench.start()
    slot = bench.wr_slot
    long_packet = bench.packet(0, 200, 50, 0x0100, slot)
    cocotb.start_soon(bench.send(long_packet))
    await bench.cycles(37)
    bench.rst_n = 0
    bench.port_en = 0
    await bench.cycles(3)
    bench.rst_n = 1
    # the remainder is tagged for a later slot, which must not hold it either
    remainder = [(tdata, make_user(0, 200, 0x0100, slot + 1, False)) for tdata, _ in long_packet[60:]]
    await bench.send(remainder)
    await bench.cycles(2)
    assert not bench.accept_cycles or bench.accept_cycles[-1] < bench.cycle - 4
    bench.port_en = 1
    await bench.cycles(3)
    assert bench.accept_cycles[-3] == bench.port_en_cycle, "beat not taken in the first cycle after reset"
    await traffic(bench, [(1, 300, 2, 0x0200, slot)])
    await bench.commit()
    valid = await bench.check_active_bank()
    assert valid == 2
    bench.assert_plain_commits()


@cocotb.test()
async def past_last_tile(dut):
    """Beats past tile 818 are dropped and never wrap to tile 0."""
    bench = ChanBench(dut, SEED_CHAN_PAST_END)
    await bench.start()
    slot = bench.wr_slot
    await traffic(bench, [(0, 816, 6, 0x0100, slot)])
    await bench.commit()
    valid = await bench.check_active_bank()
    assert valid == 3
    assert bench.model.valid[bench.model.act] == {816, 817, 818}
    bench.assert_plain_commits()


class IrcPrb:
    """One PRB of an IRC packet with the whitening that the bit-exact model gives it."""

    def __init__(self, rng, nvar, alloc):
        np_rng = np.random.default_rng(rng.randrange(1 << 30))
        nvar_value = nvar / (1 << spec.SLV_NVAR_FRAC)
        interferers = rng.randrange(1, 4)
        power = nvar_value * 10 ** (rng.uniform(0, 30) / 10) / interferers
        gains = (np_rng.standard_normal((ROWS, interferers)) + 1j * np_rng.standard_normal((ROWS, interferers)))
        matrix = power / 2 * gains @ gains.conj().T + nvar_value * np.eye(ROWS)
        self.cov, self.cexp = irc_model.covariance_codes(matrix)
        self.tiles = [[[(self.sample(rng), self.sample(rng)) for _ in range(ROWS)] for _ in range(ROWS)]
                      for _ in range(TILES_PER_PRB)]
        whitening = irc_model.prb_whitening(self.cov, self.cexp, nvar, 0, 0)
        self.entry = irc_model.store_entry(whitening.wm, whitening.e, alloc)
        self.whitened = [[pack_channel_row(row) for row in irc_model.whiten_channel(whitening.wm, whitening.e, tile)]
                         for tile in self.tiles]

    @staticmethod
    def sample(rng):
        return max(-32768, min(32767, int(round(rng.gauss(0, CHANNEL_SCALE)))))


def irc_beats(prbs, alloc, first_tile, nvar, slot):
    """Beats of an IRC packet, the pair of each PRB ahead of its twelve tile beats."""
    beats = []
    for index, prb in enumerate(prbs):
        prb_tile = first_tile + TILES_PER_PRB * index
        for word in pack_covariance_beats(prb.cov):
            beats.append((word, ChannelBeat(0, alloc, prb_tile, nvar, slot, cov=True, cexp=prb.cexp).user_word()))
        for offset, tile in enumerate(prb.tiles):
            for row in tile:
                beats.append((pack_channel_row(row), ChannelBeat(0, alloc, prb_tile + offset, nvar, slot).user_word()))
    beats[0] = (beats[0][0], beats[0][1] | (1 << SOP_LSB))
    return beats


async def interrupted_packet(bench, prb_count, due_after, first_tile, pause_prob=0.0, alloc=3, nvar=0x0900):
    """Send an IRC packet for the write bank and make the commit due after due_after of its beats are taken.

    Checks the commit hold rule and returns the cycles from the due cycle to the commit and whether a PRB was
    only partly taken."""
    bench.irc_mode = True
    slot = bench.wr_slot
    prbs = [IrcPrb(bench.rng, nvar, alloc) for _ in range(prb_count)]
    beats = irc_beats(prbs, alloc, first_tile, nvar, slot)
    taken_before = len(bench.accepted)
    commits_before = len(bench.commits)
    writes_before = len(bench.ws_writes)
    late_before = bench.late_pulses
    bench.source.set_pause_generator(iter(lambda: bench.rng.random() < pause_prob, None))
    bench.due_after = taken_before + due_after
    await bench.send(beats)
    await bench.wait_commit(commits_before + 1)
    await bench.source.wait()
    await bench.cycles(4)
    due, commit = bench.commits[-1]

    # rule 2, nothing taken from the due cycle to the commit
    cycles = bench.accept_cycles[taken_before:]
    assert sum(cycle < due for cycle in cycles) == due_after
    assert not [cycle for cycle in cycles if due <= cycle <= commit], "a beat was taken while the commit was due"

    # rule 3, whole PRBs are written, the rest abandoned
    whole = due_after // PRB_BEATS
    first_prb = first_tile // TILES_PER_PRB
    writes = bench.ws_writes[writes_before:]
    assert sorted(prb for _, prb, _ in writes) == list(range(first_prb, first_prb + whole)), "whitening writes"
    for cycle, prb, entry in writes:
        assert entry == prbs[prb - first_prb].entry, f"whitening entry of PRB {prb}"
        assert cycle < commit, f"PRB {prb} written after the commit"
    last_write = max([cycle for cycle, _, _ in writes], default=due - 1)
    assert commit == max(due, last_write + 1), f"commit at {commit}, due at {due}, last whole PRB written at {last_write}"

    # rule 4, the bound
    assert commit - due <= HOLD_MAX, f"commit {commit - due} cycles after it became due"

    # rule 5, the rest of the packet is late
    assert bench.late_pulses - late_before == int(due_after < len(beats)), "late packet events"
    expected = {}
    for index in range(whole):
        for offset in range(TILES_PER_PRB):
            expected[first_tile + TILES_PER_PRB * index + offset] = prbs[index].whitened[offset]
    await bench.check_tiles(expected)
    return commit - due, due_after % PRB_BEATS != 0


async def end_of_hold_tests(bench, abandoned):
    """A plain packet for the new write bank ends the abandoned PRB, which leaves as a dropped PRB."""
    bench.source.set_pause_generator(iter(lambda: False, None))
    await bench.send(bench.packet(0, 600, 1, 0x0100, bench.wr_slot))
    await bench.source.wait()
    await bench.cycles(2 * IRC_INC["SLV_IRC_PRB_CYCLES"])
    assert bench.misplaced == abandoned, f"{bench.misplaced} dropped PRBs for {abandoned} abandoned"


@cocotb.test()
async def hold_mid_prb(dut):
    """A commit due in the middle of a PRB waits only for the PRBs taken whole and abandons the partly taken one."""
    bench = ChanBench(dut, SEED_CHAN_HOLD_MID_PRB)
    await bench.start()
    abandoned = 0
    for due_after in (2 * PRB_BEATS + 7, PRB_BEATS + 2, 3 * PRB_BEATS + 13):
        _, partial = await interrupted_packet(bench, 6, due_after, 30, pause_prob=0.2)
        abandoned += partial
    await end_of_hold_tests(bench, abandoned)
    assert abandoned == 3


@cocotb.test()
async def hold_after_last_beat(dut):
    """A commit due right after a packet's last beat waits until every PRB is written."""
    bench = ChanBench(dut, SEED_CHAN_HOLD_LAST_BEAT)
    await bench.start()
    waited, partial = await interrupted_packet(bench, 3, 3 * PRB_BEATS, 90)
    assert not partial
    assert waited > 0, "the last PRB was written before the commit became due"
    assert bench.due_states[-1] == "waiting for the factorization"
    dut._log.info("held %d cycles, bound %d", waited, HOLD_MAX)
    await end_of_hold_tests(bench, 0)


@cocotb.test()
async def hold_sweep_every_beat(dut):
    """The commit becomes due after every beat count of a four-PRB packet, source always valid: worst case."""
    bench = ChanBench(dut, SEED_CHAN_HOLD_SWEEP)
    await bench.start()
    waits = {}
    abandoned = 0
    for due_after in range(1, 4 * PRB_BEATS + 1):
        waits[due_after], partial = await interrupted_packet(bench, 4, due_after, 3 * due_after)
        abandoned += partial
    await end_of_hold_tests(bench, abandoned)
    worst = max(waits, key=waits.get)
    dut._log.info("worst hold %d cycles, due after %d beats, bound %d", waits[worst], worst, HOLD_MAX)
    states = set(bench.due_states)
    assert {"waiting for the factorization", "in the drain", "no whole prb"} <= states, f"states reached: {states}"


@cocotb.test()
async def hold_random_pauses(dut):
    """Commits due at random points of IRC packets with source pauses."""
    bench = ChanBench(dut, SEED_CHAN_HOLD_PAUSES)
    await bench.start()
    abandoned = 0
    worst = 0
    for _ in range(12):
        prb_count = bench.rng.randrange(1, 8)
        due_after = bench.rng.randrange(1, prb_count * PRB_BEATS + 1)
        first_tile = TILES_PER_PRB * bench.rng.randrange(0, 273 - prb_count)
        waited, partial = await interrupted_packet(bench, prb_count, due_after, first_tile, pause_prob=0.4)
        worst = max(worst, waited)
        abandoned += partial
    await end_of_hold_tests(bench, abandoned)
    dut._log.info("worst hold %d cycles with pauses, bound %d", worst, HOLD_MAX)



def damaged_tile_field(beats, index):
    """The beats with the tile field of beat `index` moved to the next tile, which drops its PRB."""
    tdata, tuser = beats[index]
    step = 1 << spec.SLV_CU_TILE_LSB
    return beats[:index] + [(tdata, tuser + step)] + beats[index + 1:]


async def commit_case(bench, beats, due_after, written, expected_tiles, late_events):
    """Send `beats` of an IRC packet, make the commit due after `due_after` of them are taken and check the hold
    rule against the PRBs the rule writes, {prb: entry}, and the tiles it leaves valid. Returns (due, commit)."""
    bench.irc_mode = True
    taken_before = len(bench.accepted)
    commits_before = len(bench.commits)
    writes_before = len(bench.ws_writes)
    late_before = bench.late_pulses
    bench.source.set_pause_generator(iter(lambda: False, None))
    bench.due_after = taken_before + due_after
    await bench.send(beats)
    await bench.wait_commit(commits_before + 1)
    await bench.source.wait()
    await bench.cycles(4)
    due, commit = bench.commits[-1]

    cycles = bench.accept_cycles[taken_before:]
    assert not [cycle for cycle in cycles if due <= cycle <= commit], "a beat was taken while the commit was due"
    writes = bench.ws_writes[writes_before:]
    assert {prb: entry for _, prb, entry in writes} == written, "whitening writes differ from the rule"
    assert len(writes) == len(written), "a whitening entry was written twice"
    last_write = max([cycle for cycle, _, _ in writes], default=due - 1)
    assert commit == max(due, last_write + 1), f"commit at {commit}, due at {due}, last PRB written at {last_write}"
    assert commit - due <= HOLD_MAX, f"commit {commit - due} cycles after it became due"
    assert bench.late_pulses - late_before == late_events, "late packet events"
    await bench.check_tiles(expected_tiles)
    return due, commit


@cocotb.test()
async def hold_dropped_prb_in_drain(dut):
    """A PRB taken whole but dropped for a wrong tile field never holds the commit, though it waits for its
    factorization in the drain when the commit becomes due."""
    bench = ChanBench(dut, SEED_CHAN_HOLD_DROPPED)
    await bench.start()
    alloc, nvar, first_tile = 5, 0x0700, 60
    prbs = [IrcPrb(bench.rng, nvar, alloc) for _ in range(2)]
    beats = irc_beats(prbs, alloc, first_tile, nvar, bench.wr_slot)
    # tile beat 5 of PRB 0 names the wrong tile, the factorization has already started
    beats = damaged_tile_field(beats, spec.SLV_COV_BEATS + 5)
    await commit_case(bench, beats, PRB_BEATS, {}, {}, late_events=1)
    assert bench.due_states[-1] == "no whole prb"
    assert bench.commits[-1][0] == bench.commits[-1][1], "the dropped PRB held the commit"
    await end_of_hold_tests(bench, 1)


@cocotb.test()
async def hold_past_last_prb(dut):
    """PRB 273 taken whole is whitened but never written, so it does not hold the commit; PRBs 271 and 272 are
    written first."""
    bench = ChanBench(dut, SEED_CHAN_HOLD_PAST_END)
    await bench.start()
    alloc, nvar = 6, 0x0A00
    first_prb = spec.SLV_NUM_PRB - 2
    first_tile = TILES_PER_PRB * first_prb
    prbs = [IrcPrb(bench.rng, nvar, alloc) for _ in range(3)]
    beats = irc_beats(prbs, alloc, first_tile, nvar, bench.wr_slot)
    written = {first_prb + index: prbs[index].entry for index in range(2)}
    tiles = {first_tile + TILES_PER_PRB * index + offset: prbs[index].whitened[offset]
             for index in range(2) for offset in range(TILES_PER_PRB)}
    assert max(tiles) == NUM_TILE - 1
    due, commit = await commit_case(bench, beats, 3 * PRB_BEATS, written, tiles, late_events=0)
    assert commit == due, f"PRB {spec.SLV_NUM_PRB} held the commit from {due} to {commit}"
    await end_of_hold_tests(bench, 0)


async def replace_during_hold(bench, pulse):
    """An IRC packet whose PRB 0 holds the commit, and a capture that replaces the pending table while it does.

    Returns the PRBs, the capture cycle, the commit and the whitening writes and late events from the packet."""
    bench.irc_mode = True
    alloc, nvar, first_tile = 4, 0x0900, 90
    prbs = [IrcPrb(bench.rng, nvar, alloc) for _ in range(3)]
    beats = irc_beats(prbs, alloc, first_tile, nvar, bench.wr_slot)
    commits_before = len(bench.commits)
    writes_before = len(bench.ws_writes)
    late_before = bench.late_pulses
    bench.source.set_pause_generator(iter(lambda: False, None))
    # PRB 0 whole and the pair of PRB 1 taken when the commit becomes due
    bench.due_after = len(bench.accepted) + PRB_BEATS + spec.SLV_COV_BEATS
    await bench.send(beats)
    while bench.due_cycle is None:
        await bench.cycles(1)
    await bench.cycles(REPLACE_AFTER_DUE)
    assert len(bench.commits) == commits_before, "the commit was not held by PRB 0"
    bench.pulse = pulse
    await bench.wait_commit(commits_before + 1)
    await bench.source.wait()
    await bench.cycles(4)
    return (prbs, first_tile, bench.captures[-1], bench.commits[-1], bench.ws_writes[writes_before:],
            bench.late_pulses - late_before)


@cocotb.test()
async def hold_retag_releases(dut):
    """A capture that replaces the pending table retags the write bank, so the PRB that held the commit no longer
    matches it: the commit falls in the first cycle after the capture and the PRB is not written."""
    bench = ChanBench(dut, SEED_CHAN_HOLD_RETAG)
    await bench.start()
    _, _, capture, (due, commit), writes, late = await replace_during_hold(bench, "replace")
    assert commit == capture + 1, f"capture in {capture}, commit in {commit} (due from {due})"
    assert not writes, f"whitening writes {writes} after the retag"
    assert late == 1
    await bench.check_tiles({})
    await end_of_hold_tests(bench, 1)


@cocotb.test()
async def hold_abandon_rest_not_late(dut):
    """The write bank keeps its slot number at the commit (SLOT_NEXT loaded with the pending slot's number), so the
    rest of the interrupted packet is written to the new write bank: the PRB abandoned after its pair stays dropped
    whatever arrives for it, and the PRBs after it are written."""
    bench = ChanBench(dut, SEED_CHAN_HOLD_SAME_SLOT)
    await bench.start()
    bench.irc_mode = True
    alloc, nvar, first_tile = 2, 0x0800, 150
    first_prb = first_tile // TILES_PER_PRB
    prbs = [IrcPrb(bench.rng, nvar, alloc) for _ in range(4)]
    beats = irc_beats(prbs, alloc, first_tile, nvar, bench.wr_slot)
    bench.commit_keeps_slot = True
    bench.source.set_pause_generator(iter(lambda: False, None))
    bench.due_after = PRB_BEATS + spec.SLV_COV_BEATS
    await bench.send(beats)
    await bench.wait_commit(1)
    bench.commit_keeps_slot = False
    await bench.source.wait()
    await bench.cycles(4 * IRC_INC["SLV_IRC_PRB_CYCLES"])

    # PRB 0 holds the commit, PRB 1 is abandoned, PRBs 2 and 3 land in the new write bank
    due, commit = bench.commits[0]
    writes = [(prb, entry) for _, prb, entry in bench.ws_writes]
    assert writes == [(first_prb + index, prbs[index].entry) for index in (0, 2, 3)], "whitening writes"
    assert commit == bench.ws_writes[0][0] + 1, f"commit at {commit}, PRB 0 written at {bench.ws_writes[0][0]}"
    assert bench.late_pulses == 0
    await bench.check_tiles({first_tile + offset: prbs[0].whitened[offset] for offset in range(TILES_PER_PRB)})
    await bench.commit()
    await bench.wait_commit(2)
    await bench.check_tiles({first_tile + TILES_PER_PRB * index + offset: prbs[index].whitened[offset]
                             for index in (2, 3) for offset in range(TILES_PER_PRB)})
    assert bench.misplaced == 1, f"{bench.misplaced} dropped PRBs, PRB 1 only expected"


@cocotb.test()
async def hold_retag_same_number(dut):
    """A replacing capture with the same slot number also retags the write bank, whose estimates were meant for
    the replaced table, so the PRB admitted before it must not hold the commit or become valid."""
    bench = ChanBench(dut, SEED_CHAN_HOLD_RETAG_SAME)
    await bench.start()
    _, _, capture, (due, commit), writes, late = await replace_during_hold(bench, "replace_same")
    await bench.check_tiles({})
    assert not writes, f"whitening writes {writes} after the retag"
    assert commit == capture + 1, f"capture in {capture}, commit in {commit} (due from {due})"
    assert late == 1


@cocotb.test()
async def retag_same_number_splits_prb(dut):
    """A replacing capture with the same slot number and no commit due, after a given number of beats of a
    three-PRB packet: only the PRBs whose fourteen beats all come after the retag are written. A PRB split by
    the retag is dropped, and a whole PRB still in the drain is not written into the cleared bank."""
    bench = ChanBench(dut, SEED_CHAN_RETAG_SPLITS_PRB)
    await bench.start()
    bench.irc_mode = True
    alloc, nvar = 7, 0x0600
    splits = [PRB_BEATS - 3, PRB_BEATS, PRB_BEATS + 1, PRB_BEATS + spec.SLV_COV_BEATS + 6, 2 * PRB_BEATS - 1]
    for case, split in enumerate(splits):
        first_tile = 30 + 12 * case
        first_prb = first_tile // TILES_PER_PRB
        prbs = [IrcPrb(bench.rng, nvar, alloc) for _ in range(3)]
        beats = irc_beats(prbs, alloc, first_tile, nvar, bench.wr_slot)
        writes_before = len(bench.ws_writes)
        misplaced_before = bench.misplaced
        late_before = bench.late_pulses
        bench.source.set_pause_generator(iter(lambda: False, None))
        bench.pulse_after = (len(bench.accepted) + split, "replace_same")
        await bench.send(beats)
        await bench.source.wait()
        await bench.cycles(4 * IRC_INC["SLV_IRC_PRB_CYCLES"])
        assert bench.pulse_after is None, "the retag was not raised"
        capture = bench.captures[-1]

        after = [index for index in range(3) if index * PRB_BEATS >= split]
        writes = [(prb, entry) for cycle, prb, entry in bench.ws_writes[writes_before:] if cycle > capture]
        assert writes == [(first_prb + index, prbs[index].entry) for index in after], f"whitening writes, split {split}"
        assert bench.misplaced - misplaced_before == int(split % PRB_BEATS != 0), f"dropped PRBs, split {split}"
        assert bench.late_pulses == late_before
        await bench.commit()
        await bench.wait_commit(case + 1)
        due, commit = bench.commits[-1]
        assert commit == due, f"commit held from {due} to {commit} with no whole PRB left, split {split}"
        await bench.check_tiles({first_tile + TILES_PER_PRB * index + offset: prbs[index].whitened[offset]
                                 for index in after for offset in range(TILES_PER_PRB)})
    dut._log.info("covariance unit at the retags: %s", bench.retag_states)
    assert "waiting for the factorization" in bench.retag_states or "in the drain" in bench.retag_states


def test_chan_store():
    rtl = slv_runner.RTL
    sources = [
        rtl / "front" / "slv_chan_store.v",
        *sorted((rtl / "front").glob("slv_irc*.v")),
        rtl / "front" / "slv_nrec.v",
        rtl / "front" / "slv_chan_nrec_seed.v",
        rtl / "common" / "slv_ram_sp.v",
        rtl / "sim" / "fakeram7_256x256.v",
    ]
    slv_runner.run("chan_store", "slv_chan_store", "test_chan_store", Path(__file__).parent, sources,
                   SEED_CHAN_BUILD, extra_sources=[rtl / "checkers" / "slv_chan_store_chk.sv",
                                                   rtl / "checkers" / "slv_irc_chk.sv"], public_depth=2)
