from dataclasses import dataclass

import cocotb
from cocotb.triggers import RisingEdge

from model import spec_constants as spec
from tb.stream import Pacing


@dataclass
class LlrBeat:
    """One LLR beat as taken by the sink, with its handshake cycle."""
    data: int
    keep: int
    last: bool
    user: int
    cycle: int = None

    @property
    def rnti(self):
        return (self.user >> spec.SLV_LU_RNTI_LSB) & 0xFFFF

    @property
    def slot(self):
        return (self.user >> spec.SLV_LU_SLOT_LSB) & 0xFF

    @property
    def symbol(self):
        return (self.user >> spec.SLV_LU_SYM_LSB) & 0xF

    @property
    def time(self):
        return (self.user >> spec.SLV_LU_TIME_LSB) & ((1 << 64) - 1)

    @property
    def erase(self):
        return bool((self.user >> spec.SLV_LU_ERASE_LSB) & 1)

    def llrs(self):
        """The kept LLRs as signed integers, LLR k from bits [8k+7:8k]."""
        values = []
        for k in range(spec.SLV_LLR_PER_BEAT):
            if (self.keep >> k) & 1:
                byte = (self.data >> (8 * k)) & 0xFF
                values.append(byte - 256 if byte & 0x80 else byte)
        return values


class LlrSink:
    """LDPC decoder model on m_llr with configurable backpressure and AXI4-Stream checks.

    pacing decides TREADY per cycle (always ready, random p-ready, or a pattern
    such as long stalls). gate, when set, is asked as well with the cycle and
    the beat left waiting on the port (None if none waits). Every beat is logged in `beats`. Protocol faults are
    collected in `errors`: TVALID before the ports are ready, and TDATA, TKEEP,
    TLAST, TUSER or TVALID changing while a beat waits for TREADY.
    """

    def __init__(self, dut, clock, pacing=None):
        self.dut = dut
        self.clock = clock
        self.pacing = pacing or Pacing()
        self.beats = []
        self.errors = []
        self.stall_cycles = 0
        self.gate = None

    def start(self):
        self.dut.m_llr_tready.value = 0
        cocotb.start_soon(self._run())

    def _sample(self):
        return (int(self.dut.m_llr_tdata.value), int(self.dut.m_llr_tkeep.value),
                bool(int(self.dut.m_llr_tlast.value)), int(self.dut.m_llr_tuser.value))

    def _error(self, text):
        if len(self.errors) < 20:
            cocotb.log.error("m_llr: %s", text)
        self.errors.append(text)

    async def _run(self):
        waiting = None
        ready = False
        while True:
            await RisingEdge(self.dut.clk)
            cycle = self.clock.cycle()
            valid = self.dut.m_llr_tvalid.value
            if not valid.is_resolvable:
                if not self.clock.in_reset:
                    self._error(f"TVALID unknown in cycle {cycle}")
                valid = 0
            valid = int(valid)
            low = self.clock.reset_low_cycle
            in_guard = self.clock.in_reset or self.clock.ready_cycle is None or cycle < self.clock.ready_cycle
            if valid and in_guard and low is not None and cycle > low:
                self._error(f"TVALID high in cycle {cycle} before the ports are ready")
            if valid:
                sample = self._sample()
                if waiting is not None and sample != waiting:
                    self._error(f"beat changed while stalled in cycle {cycle}")
                if ready:
                    self.beats.append(LlrBeat(*sample, cycle=cycle))
                    waiting = None
                else:
                    waiting = sample
                    self.stall_cycles += 1
            elif waiting is not None:
                if not self.clock.in_reset:
                    self._error(f"TVALID dropped without a handshake in cycle {cycle}")
                waiting = None
            ready = self.pacing(cycle + 1)
            if self.gate is not None:
                ready = ready and self.gate(cycle + 1, waiting)
            self.dut.m_llr_tready.value = int(ready)
