import random

import cocotb
from cocotb.triggers import RisingEdge


class Pacing:
    """Decides per cycle whether a source offers its next beat or a sink is ready.

    mode "always", "random" (probability p from its own seeded generator), or
    "pattern" (a function of the cycle number returning True or False). Setting
    hold stops it until cleared, and open_cycle keeps it closed before that cycle.
    """

    def __init__(self, mode="always", p=1.0, seed=0, pattern=None):
        self.mode = mode
        self.p = p
        self.rng = random.Random(seed)
        self.pattern = pattern
        self.hold = False
        self.open_cycle = None

    def __call__(self, cycle):
        if self.hold or (self.open_cycle is not None and cycle < self.open_cycle):
            return False
        if self.mode == "always":
            return True
        if self.mode == "random":
            return self.rng.random() < self.p
        return bool(self.pattern(cycle))


class StreamSource:
    """AXI4-Stream source: a queue of beats driven with TVALID held until the handshake."""

    def __init__(self, dut, clock, prefix, pacing=None):
        self.dut = dut
        self.clock = clock
        self.tvalid = getattr(dut, f"{prefix}_tvalid")
        self.tready = getattr(dut, f"{prefix}_tready")
        self.tdata = getattr(dut, f"{prefix}_tdata")
        self.tlast = getattr(dut, f"{prefix}_tlast")
        self.tuser = getattr(dut, f"{prefix}_tuser")
        self.pacing = pacing or Pacing()
        self.queue = []
        self.accepted = []
        self.current = None

    def start(self):
        self.tvalid.value = 0
        self.tdata.value = 0
        self.tlast.value = 0
        self.tuser.value = 0
        cocotb.start_soon(self._drive())

    def idle(self):
        return not self.queue and self.current is None

    def flush(self):
        """Drop every queued beat; a beat on the port stays until it is taken."""
        self.queue.clear()

    async def wait_idle(self, timeout_cycles=None):
        start = self.clock.cycle()
        while not self.idle():
            await RisingEdge(self.dut.clk)
            if timeout_cycles is not None and self.clock.cycle() - start > timeout_cycles:
                last = self.accepted[-1] if self.accepted else None
                raise TimeoutError(f"{self.tvalid._name}: {len(self.queue)} beats not taken, last taken {last}")

    def _present(self, beat):
        self.tdata.value = beat.data
        self.tlast.value = int(beat.last)
        self.tuser.value = beat.user_word()

    async def _drive(self):
        while True:
            await RisingEdge(self.dut.clk)
            cycle = self.clock.cycle()
            if self.current is not None and int(self.tready.value):
                self.current.cycle = cycle
                self.accepted.append(self.current)
                self.current = None
            if self.current is None and self.queue and self.pacing(cycle + 1):
                self.current = self.queue.pop(0)
                self.current.offered = cycle + 1
                self._present(self.current)
            self.tvalid.value = int(self.current is not None)
