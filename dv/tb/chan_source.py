from dataclasses import dataclass

from model import spec_constants as spec
from tb.stream import Pacing, StreamSource


def pack_channel_row(row):
    """Four (I, Q) codes of one receive antenna, layer l at bits [32l+31:32l]."""
    word = 0
    for layer, (i, q) in enumerate(row):
        word |= ((i & 0xFFFF) | ((q & 0xFFFF) << 16)) << (32 * layer)
    return word


@dataclass
class ChannelBeat:
    """One channel beat; the TUSER fields are constant over a packet except sop."""
    data: int
    alloc: int
    first_tile: int
    nvar: int
    slot: int
    sop: bool = False
    last: bool = False
    packet: int = 0
    cycle: int = None

    def user_word(self):
        return ((self.alloc << spec.SLV_CU_ALLOC_LSB)
                | (self.first_tile << spec.SLV_CU_TILE_LSB)
                | (self.nvar << spec.SLV_CU_NVAR_LSB)
                | ((self.slot & 0xFF) << spec.SLV_CU_SLOT_LSB)
                | (int(self.sop) << spec.SLV_CU_SOP_LSB))


class ChannelSource(StreamSource):
    """Channel estimator model on s_ch.

    send_packet() queues one packet: four beats per tile (beat r is receive
    antenna r of H), start-of-packet flag on the first beat, TLAST on the last.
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

    def send_packet(self, alloc, first_tile, h_tiles, nvar, slot, keep_beats=None):
        """Queue a packet, or only its first keep_beats beats."""
        beats = self.make_packet(alloc, first_tile, h_tiles, nvar, slot)
        if keep_beats is not None:
            beats = beats[:keep_beats]
        self.queue.extend(beats)
        return beats

    def send(self, beats):
        self.queue.extend(beats)
