from dataclasses import dataclass

import cocotb
from cocotb.triggers import RisingEdge

from model import spec_constants as spec

TIME_BASE = 0x0000_1234_5600_0000


@dataclass
class Strobe:
    cycle: int
    slot: bool
    time: int


class RadioTimer:
    """Radio timer model driving slot_strobe, symbol_strobe and time_count.

    time_count reads time_base + n in cycle n. Strobes are one-cycle pulses, the
    slot strobe always together with a symbol strobe. run() produces the periodic
    timeline (a shortened symbol_period is allowed, since the design counts
    strobes); pulse() gives one strobe for directed tests. Every strobe is logged
    in `strobes` with the cycle in which the design samples it.
    """

    def __init__(self, dut, clock, symbol_period=spec.SYMBOL_PERIOD, time_base=TIME_BASE):
        self.dut = dut
        self.clock = clock
        self.symbol_period = symbol_period
        self.time_base = time_base
        self.strobes = []
        self.time_jumps = []
        self._pending = None
        self._periodic = None
        self._scheduled = {}
        self._task = None

    def start(self):
        self.dut.slot_strobe.value = 0
        self.dut.symbol_strobe.value = 0
        self.dut.time_count.value = self.time_base
        self._task = cocotb.start_soon(self._drive())

    def run(self, first_cycle, slots=None, symbol_period=None, first_symbol=0):
        """Periodic strobes from cycle first_cycle, slot strobe at every symbol 0."""
        if symbol_period is not None:
            self.symbol_period = symbol_period
        count = None if slots is None else slots * spec.SYMBOLS_PER_SLOT - first_symbol
        self._periodic = [first_cycle, first_symbol, count]

    def stop(self):
        self._periodic = None

    async def pulse(self, slot=False):
        """One strobe in the next cycle; returns that cycle."""
        self._pending = slot
        await RisingEdge(self.dut.clk)
        while self._pending is not None:
            await RisingEdge(self.dut.clk)
        return self.strobes[-1].cycle

    def schedule(self, cycle, slot=False):
        """One strobe sampled exactly in `cycle`, which must lie at least one cycle ahead."""
        self._scheduled[cycle] = slot

    async def wait_strobe(self, count=1):
        """Wait until `count` more strobes have been driven; returns the last one's cycle."""
        target = len(self.strobes) + count
        while len(self.strobes) < target:
            await RisingEdge(self.dut.clk)
        return self.strobes[-1].cycle

    def time_at(self, cycle):
        base, start = self.time_base, 0
        for jump_cycle, value in self.time_jumps:
            if jump_cycle <= cycle:
                base, start = value, jump_cycle
        return (base + cycle - start) & ((1 << 64) - 1)

    def jump_time(self, cycle, value):
        """From `cycle` on, which must lie at least one cycle ahead, time_count counts on from `value`."""
        self.time_jumps.append((cycle, value))
        self.time_jumps.sort()

    def next_strobe_cycle(self):
        """Cycle of the next periodic strobe, or None."""
        if self._periodic is None:
            return None
        return self._periodic[0]

    async def _drive(self):
        while True:
            await RisingEdge(self.dut.clk)
            upcoming = self.clock.cycle() + 1
            self.dut.time_count.value = self.time_at(upcoming)
            slot = symbol = False
            if upcoming in self._scheduled:
                slot, symbol = self._scheduled.pop(upcoming), True
            elif self._pending is not None:
                slot, symbol = self._pending, True
                self._pending = None
            elif self._periodic is not None and self._periodic[0] == upcoming:
                first_cycle, symbol_index, count = self._periodic
                slot, symbol = symbol_index == 0, True
                next_index = (symbol_index + 1) % spec.SYMBOLS_PER_SLOT
                count = None if count is None else count - 1
                self._periodic = None if count == 0 else [first_cycle + self.symbol_period, next_index, count]
            self.dut.slot_strobe.value = int(slot)
            self.dut.symbol_strobe.value = int(symbol)
            if symbol:
                self.strobes.append(Strobe(upcoming, slot, self.time_at(upcoming)))
