from dataclasses import dataclass

from cocotb.triggers import RisingEdge

from model import spec_constants as spec
from model.top_model import IRC_INC, IRC_PRB_BEATS
from tb.stream import Pacing, StreamSource


def pack_channel_row(row):
    """Four (I, Q) codes of one receive antenna, layer l at bits [32l+31:32l]."""
    word = 0
    for layer, (i, q) in enumerate(row):
        word |= ((i & 0xFFFF) | ((q & 0xFFFF) << 16)) << (32 * layer)
    return word


@dataclass
class ChannelBeat:
    """One channel beat; the TUSER fields are constant over a packet but for sop and, in an IRC packet, the tile
    field, cov and cexp."""
    data: int
    alloc: int
    first_tile: int
    nvar: int
    slot: int
    sop: bool = False
    last: bool = False
    packet: int = 0
    cycle: int = None
    cov: bool = False
    cexp: int = 0

    def user_word(self):
        word = ((self.alloc << spec.SLV_CU_ALLOC_LSB)
                | (self.first_tile << spec.SLV_CU_TILE_LSB)
                | (self.nvar << spec.SLV_CU_NVAR_LSB)
                | ((self.slot & 0xFF) << spec.SLV_CU_SLOT_LSB)
                | (int(self.sop) << spec.SLV_CU_SOP_LSB))
        if self.cov:
            word |= (1 << spec.SLV_CU_COV_LSB) | ((self.cexp & ((1 << spec.SLV_CEXP_W) - 1)) << spec.SLV_CU_CEXP_LSB)
        return word


def pack_covariance_beats(values):
    """Sixteen covariance codes in the value order of slv_irc.vh as the two beat words."""
    words = []
    for beat in range(spec.SLV_COV_BEATS):
        word = 0
        for position in range(IRC_INC["SLV_COV_BEAT_VALUES"]):
            code = values[beat * IRC_INC["SLV_COV_BEAT_VALUES"] + position]
            word |= (code & ((1 << spec.SLV_COV_W) - 1)) << (spec.SLV_COV_W * position)
        words.append(word)
    return words


class ChannelSource(StreamSource):
    """Channel estimator model on s_ch.

    send_packet() queues one packet: four beats per tile (beat r is receive
    antenna r of H), start-of-packet flag on the first beat, TLAST on the last.
    send_irc_packet() puts each PRB's two covariance beats ahead of its tiles.
    h_tiles holds one 4x4 matrix of (I, Q) codes per tile, indexed [rx][layer].
    `accepted` lists every beat the design took, each with its handshake cycle.
    """

    def __init__(self, dut, clock, pacing=None):
        super().__init__(dut, clock, "s_ch", pacing or Pacing())
        self.packets = 0

    def make_packet(self, alloc, first_tile, h_tiles, nvar, slot):
        self.packets += 1
        beats = []
        for tile in h_tiles:
            for row in tile:
                beats.append(ChannelBeat(pack_channel_row(row), alloc, first_tile, nvar, slot & 0xFF,
                                         packet=self.packets))
        beats[0].sop = True
        beats[-1].last = True
        return beats

    def make_irc_packet(self, alloc, first_tile, h_tiles, covariances, nvar, slot):
        """An IRC packet: each PRB's two covariance beats ahead of its three tiles.

        covariances holds one (sixteen codes, exponent) pair per PRB, in PRB order.
        The tile field of a covariance beat names its PRB's first tile, and that of
        a tile beat its own tile.
        """
        self.packets += 1
        per_prb = spec.SLV_TILES_PER_PRB
        if len(h_tiles) != per_prb * len(covariances):
            raise ValueError(f"{len(h_tiles)} tiles for {len(covariances)} covariances")
        beats = []
        for prb, (values, exponent) in enumerate(covariances):
            prb_tile = first_tile + per_prb * prb
            for word in pack_covariance_beats(values):
                beats.append(ChannelBeat(word, alloc, prb_tile, nvar, slot & 0xFF, packet=self.packets, cov=True,
                                         cexp=exponent))
            for offset, tile in enumerate(h_tiles[per_prb * prb:per_prb * (prb + 1)]):
                for row in tile:
                    beats.append(ChannelBeat(pack_channel_row(row), alloc, prb_tile + offset, nvar, slot & 0xFF,
                                             packet=self.packets))
        beats[0].sop = True
        beats[-1].last = True
        return beats

    def send_irc_packet(self, alloc, first_tile, h_tiles, covariances, nvar, slot):
        beats = self.make_irc_packet(alloc, first_tile, h_tiles, covariances, nvar, slot)
        self.queue.extend(beats)
        return beats

    def send_packet(self, alloc, first_tile, h_tiles, nvar, slot, keep_beats=None):
        """Queue a packet, or only its first keep_beats beats."""
        beats = self.make_packet(alloc, first_tile, h_tiles, nvar, slot)
        if keep_beats is not None:
            beats = beats[:keep_beats]
        self.queue.extend(beats)
        return beats

    def send(self, beats):
        self.queue.extend(beats)

    async def wait_taken(self, beat, timeout_cycles=40000):
        """Wait until `beat` has been taken; returns its handshake cycle."""
        start = self.clock.cycle()
        while beat.cycle is None:
            await RisingEdge(self.dut.clk)
            if self.clock.cycle() - start > timeout_cycles:
                raise TimeoutError(f"channel beat {beat} not taken in {timeout_cycles} cycles")
        return beat.cycle


def irc_prb_sections(beats):
    """The beats of an undamaged IRC packet, PRB by PRB: two covariance beats, then twelve tile beats."""
    return [beats[start:start + IRC_PRB_BEATS] for start in range(0, len(beats), IRC_PRB_BEATS)]
