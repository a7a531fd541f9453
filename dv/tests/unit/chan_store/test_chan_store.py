import logging
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSource

from chan_store_model import (LATE_LIMIT, NUM_TILE, SLOT_LSB, SLOT_W, SOP_LSB, ChanStoreModel, field, make_user,
                              slot_diff)
from common import slv_runner

SEED_CHAN_BUILD = 3300
SEED_CHAN_WRITE_READ = 3301
SEED_CHAN_WAIT = 3302
SEED_CHAN_RETAG = 3303
SEED_CHAN_RESET = 3304
SEED_CHAN_PAST_END = 3305
SEED_CHAN_COMMIT_MID = 3306
SEED_CHAN_IDLE_PACKETS = 3307
SEED_CHAN_IDLE_BUS_NOISE = 3308

# nearest even period in picoseconds, the clock generator needs equal halves
CLOCK_PS = 2714
BYTES_PER_BEAT = 16
READ_LATENCY = 2
FIRST_SLOT = 40
IDLE_SOP_PROB = 0.5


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
        dut.tm_commit.value = 0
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

            # slot controls
            commit = retag = 0
            if self.pulse == "commit":
                commit = 1
            elif self.pulse in ("retag", "retag_same"):
                retag = 1
                if self.pulse == "retag":
                    self.wr_slot = (self.wr_slot + 1) % 256
            self.pulse = None
            dut.tm_commit.value = commit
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

            await ReadOnly()

            # tready rule and accepted beats
            if int(dut.s_ch_tvalid.value):
                tuser = int(dut.s_ch_tuser.value)
                diff = slot_diff(field(tuser, SLOT_LSB, SLOT_W), self.wr_slot)
                in_packet = self.in_packet or field(tuser, SOP_LSB, 1)
                waits = in_packet and 0 < diff < LATE_LIMIT
                expect_ready = self.port_en and not commit and not retag and not waits
                assert int(dut.s_ch_tready.value) == int(bool(expect_ready)), f"tready rule broken at cycle {cycle}"
                if int(dut.s_ch_tready.value):
                    if in_packet:
                        self.in_packet = not int(dut.s_ch_tlast.value)
                        self.packet_beats = 0 if not self.in_packet else (
                            1 if field(tuser, SOP_LSB, 1) else self.packet_beats + 1)
                    self.accepted.append((int(dut.s_ch_tdata.value), tuser, int(dut.s_ch_tlast.value)))
                    self.accept_cycles.append(cycle)
                    self.log.append(("beat", int(dut.s_ch_tdata.value), int(dut.s_ch_tlast.value), tuser,
                                     self.wr_slot))
            if commit:
                self.log.append(("commit",))
                self.wr_slot = (self.wr_slot + 1) % 256
            if retag:
                self.log.append(("retag",))
            self.late_pulses += int(dut.cs_ev_late_chan.value)
            if int(dut.cs_ev_late_chan.value):
                self.late_records.append((int(dut.cs_ev_alloc.value), int(dut.cs_ev_slot.value)))

            # results
            if self.prev_lookup is not None:
                self.lookup_log.append((self.prev_lookup, int(dut.cs_tile_valid.value), int(dut.cs_nrec.value)))
            self.prev_lookup = lookup
            if cycle in self.read_checks:
                tile = self.read_checks.pop(cycle)
                self.run_model()
                expected = self.model.expected_h(tile)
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
                   SEED_CHAN_BUILD, extra_sources=[rtl / "checkers" / "slv_chan_store_chk.sv"])
