import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from model import spec_constants as spec

CLOCK_PERIOD_PS = 2713


class ClockReset:
    """Clock and reset of the top, and the cycle numbering every component shares.

    Cycle n is the n-th rising edge of clk after start(). A transfer "in cycle n"
    completed at that edge. After reset(), ready_cycle is the first cycle in which
    any port may complete a transfer (the fourth rising edge after rst_n rises).
    """

    def __init__(self, dut, period_ps=CLOCK_PERIOD_PS):
        self.dut = dut
        self.period_ps = period_ps
        self.start_ps = None
        self.ready_cycle = None
        self.reset_low_cycle = None
        self.release_cycle = None
        self.in_reset = True

    def start(self):
        """Start the clock low and give rst_n a falling edge before the first rising edge of clk."""
        self.dut.rst_n.value = 1
        cocotb.start_soon(self._power_on_reset())
        high = self.period_ps // 2
        self.start_ps = get_sim_time("ps") + self.period_ps - high
        self.reset_low_cycle = 0
        clock = Clock(self.dut.clk, self.period_ps, unit="ps", period_high=high)
        clock.start(start_high=False)

    async def _power_on_reset(self):
        # the falling edge lets the asynchronous reset clear every flop before any clock edge
        await Timer(1, "ps")
        self.dut.rst_n.value = 0

    def cycle(self):
        """Index of the latest rising edge at or before now."""
        return int((get_sim_time("ps") - self.start_ps) // self.period_ps)

    async def edge(self, count=1):
        for _ in range(count):
            await RisingEdge(self.dut.clk)
        return self.cycle()

    async def wait_cycle(self, cycle):
        """Wait until rising edge `cycle` (returns at once if it has passed)."""
        while self.cycle() < cycle:
            await RisingEdge(self.dut.clk)

    async def reset(self, low_cycles=4):
        """Pull rst_n low between edges, release it after low_cycles and return ready_cycle."""
        await FallingEdge(self.dut.clk)
        if not self.in_reset:
            self.dut.rst_n.value = 0
            self.in_reset = True
            self.reset_low_cycle = self.cycle()
        for _ in range(low_cycles):
            await FallingEdge(self.dut.clk)
        await self.release()
        return self.ready_cycle

    async def assert_reset(self, offset_ps=None):
        """Pull rst_n low at once, between edges, in the middle of traffic."""
        if offset_ps is not None:
            await Timer(offset_ps, "ps")
        self.dut.rst_n.value = 0
        self.in_reset = True
        self.reset_low_cycle = self.cycle()

    async def release(self):
        """Raise rst_n at the next falling edge."""
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.release_cycle = self.cycle()
        self.ready_cycle = self.release_cycle + spec.PORT_READY_EDGE
        self.in_reset = False
        cocotb.log.info("rst_n released after cycle %d, ports may complete from cycle %d",
                        self.release_cycle, self.ready_cycle)
