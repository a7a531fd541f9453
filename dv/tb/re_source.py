from dataclasses import dataclass

from model import spec_constants as spec
from tb.stream import Pacing, StreamSource


def pack_re_beat(samples):
    """Four (I, Q) sample codes, one per antenna, into a 128-bit RE beat."""
    word = 0
    for antenna, (i, q) in enumerate(samples):
        word |= ((i & 0xFFFF) | ((q & 0xFFFF) << 16)) << (32 * antenna)
    return word


@dataclass
class ReBeat:
    """One RE beat: TDATA, TUSER symbol index and TLAST; cycle is set on acceptance."""
    data: int
    symbol: int
    last: bool = False
    subcarrier: int = -1
    cycle: int = None
    offered: int = None

    def user_word(self):
        return self.symbol


class ReSource(StreamSource):
    """Upstream FFT model on s_re.

    send_symbol() queues one symbol's 3,276 beats in subcarrier order, TLAST on
    the last one. Framing faults are made with tlast_at (a subcarrier, or None for
    no TLAST) and length (fewer beats). `accepted` lists every beat the design
    took, each with its handshake cycle.
    """

    def __init__(self, dut, clock, pacing=None):
        super().__init__(dut, clock, "s_re", pacing or Pacing())

    def send_symbol(self, symbol, samples=None, length=spec.SLV_NUM_SC, tlast_at=spec.SLV_NUM_SC - 1,
                    first_subcarrier=0):
        """Queue one symbol; samples(subcarrier) returns four (I, Q) pairs or a 128-bit word."""
        beats = []
        for subcarrier in range(first_subcarrier, first_subcarrier + length):
            if samples is None:
                data = 0
            else:
                value = samples(subcarrier)
                data = value if isinstance(value, int) else pack_re_beat(value)
            beats.append(ReBeat(data, symbol, subcarrier == tlast_at, subcarrier))
        self.queue.extend(beats)
        return beats

    def send(self, beats):
        self.queue.extend(beats)
