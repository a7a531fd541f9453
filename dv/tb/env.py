import cocotb
from cocotb.triggers import RisingEdge

from model import spec_constants as spec
from tb.apb import ApbDriver
from tb.chan_source import ChannelSource
from tb.clock_reset import ClockReset
from tb.llr_sink import LlrSink
from tb.radio_timer import RadioTimer
from tb.re_source import ReSource
from tb.stream import Pacing


class SlvEnv:
    """The whole top-level environment around slv_top.

    Holds the clock and reset, the radio timer, the RE source, the channel
    source, the APB driver and the LLR sink, all on one cycle numbering.
    start() starts the clock, drives every input idle and resets the design.
    The logs of the components (apb.log, timer.strobes, re.accepted,
    ch.accepted, sink.beats) are the inputs of model.top_model.TopModel.
    """

    def __init__(self, dut, symbol_period=spec.SYMBOL_PERIOD, sink_pacing=None, re_pacing=None,
                 ch_pacing=None):
        self.dut = dut
        self.clock = ClockReset(dut)
        self.timer = RadioTimer(dut, self.clock, symbol_period)
        self.re = ReSource(dut, self.clock, re_pacing)
        self.ch = ChannelSource(dut, self.clock, ch_pacing)
        self.apb = ApbDriver(dut, self.clock)
        self.sink = LlrSink(dut, self.clock, sink_pacing)
        self.resets = []

    async def start(self, reset_cycles=4):
        self.clock.start()
        self.apb.start()
        self.timer.start()
        self.re.start()
        self.ch.start()
        self.sink.start()
        await self.reset(reset_cycles)

    async def reset(self, low_cycles=4):
        ready = await self.clock.reset(low_cycles)
        self.resets.append((self.clock.reset_low_cycle, self.clock.release_cycle, ready))
        return ready

    async def wait_ready(self):
        """Wait until the cycle before the first one in which a port may complete a transfer."""
        await self.clock.wait_cycle(self.clock.ready_cycle - 1)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def wait_llr_idle(self, quiet_cycles=400, timeout_cycles=200000):
        """Wait until no LLR beat has come out for quiet_cycles and the sources are empty."""
        start = self.clock.cycle()
        last_count = -1
        last_change = start
        while True:
            await RisingEdge(self.dut.clk)
            now = self.clock.cycle()
            if len(self.sink.beats) != last_count or not self.re.idle():
                last_count = len(self.sink.beats)
                last_change = now
            if now - last_change >= quiet_cycles:
                return
            if now - start > timeout_cycles:
                raise TimeoutError("LLR stream did not go idle")

    @staticmethod
    def random_pacing(p, seed):
        return Pacing("random", p, seed)

    @staticmethod
    def stall_pacing(stalls):
        """Ready except in the given (first cycle, length) windows."""
        def ready(cycle):
            return not any(first <= cycle < first + length for first, length in stalls)
        return Pacing("pattern", pattern=ready)

    def log_summary(self):
        cocotb.log.info("cycles %d, RE beats taken %d, channel beats taken %d, LLR beats %d, sink stalls %d",
                        self.clock.cycle(), len(self.re.accepted), len(self.ch.accepted),
                        len(self.sink.beats), self.sink.stall_cycles)
