from dataclasses import dataclass

from cocotb.triggers import Lock, RisingEdge

from model import spec_constants as spec

REGISTERS = {
    "ID": spec.SLV_REG_ID,
    "SLOT_NEXT": spec.SLV_REG_SLOT_NEXT,
    "ALLOC_COUNT": spec.SLV_REG_ALLOC_COUNT,
    "ARM": spec.SLV_REG_ARM,
    "STATUS": spec.SLV_REG_STATUS,
    "IRQ_STATUS": spec.SLV_REG_IRQ_STATUS,
    "IRQ_MASK": spec.SLV_REG_IRQ_MASK,
    "CNT_CLEAR": spec.SLV_REG_CNT_CLEAR,
    "IN_DEADLINE": spec.SLV_REG_IN_DEADLINE,
    "EVLOG_STATUS": spec.SLV_REG_EVLOG_STATUS,
    "IRC_CTRL": spec.SLV_REG_IRC_CTRL,
}

EVENT_COUNTERS = {
    "LATE_INPUT": spec.SLV_CNT_LATE_INPUT,
    "LATE_OUTPUT": spec.SLV_CNT_LATE_OUTPUT,
    "EVLOG_LOST": spec.SLV_CNT_EVLOG_LOST,
}

COUNTERS = {
    "INVALID_DESC": spec.SLV_CNT_INVALID_DESC,
    "SLOT_SKIPPED": spec.SLV_CNT_SLOT_SKIPPED,
    "LATE_CHAN": spec.SLV_CNT_LATE_CHAN,
    "TLAST_MISSING": spec.SLV_CNT_TLAST_MISSING,
    "EARLY_END": spec.SLV_CNT_EARLY_END,
    "SYM_SEQ": spec.SLV_CNT_SYM_SEQ,
    "ERASED_TILE": spec.SLV_CNT_ERASED_TILE,
    "TILE_ISSUED": spec.SLV_CNT_TILE_ISSUED,
}

IRC_COUNTERS = {
    "IRC_FLOOR": spec.SLV_CNT_IRC_FLOOR,
    "IRC_MISMATCH": spec.SLV_CNT_IRC_MISMATCH,
    "COV_MISPLACED": spec.SLV_CNT_COV_MISPLACED,
}


def descriptor_words(alloc):
    """The four shadow words of one allocation."""
    return [
        (alloc.rnti << spec.SLV_D0_RNTI_LSB) | (alloc.start_prb << spec.SLV_D0_START_PRB_LSB),
        (alloc.prb_count << spec.SLV_D1_PRB_COUNT_LSB) | (alloc.start_sym << spec.SLV_D1_START_SYM_LSB)
        | (alloc.sym_count << spec.SLV_D1_SYM_COUNT_LSB),
        (alloc.dmrs_mask << spec.SLV_D2_DMRS_MASK_LSB) | (alloc.dmrs_mode << spec.SLV_D2_DMRS_MODE_LSB)
        | (alloc.layers << spec.SLV_D2_LAYERS_LSB) | (alloc.mod << spec.SLV_D2_MOD_LSB)
        | (int(getattr(alloc, "irc", False)) << spec.SLV_D2_IRC),
        (alloc.scale << spec.SLV_D3_SCALE_LSB) | (alloc.deadline << spec.SLV_D3_DEADLINE_LSB),
    ]


def entry_address(base, index, word=0):
    return base + 4 * (spec.SLV_DW_PER_ENTRY * index + word)


@dataclass
class ApbResult:
    """One completed APB transfer; cycle is the cycle of the PREADY handshake."""
    write: bool
    addr: int
    data: int
    slverr: bool
    cycle: int
    strb: int = 0xF


class ApbDriver:
    """APB4 master on s_apb with the register map of the design.

    Transfers are serialized. The setup phase is driven in the cycle after the
    call and the access phase holds until PREADY, so a transfer started during
    reset is offered in every cycle of the release window. Every completed
    transfer is logged in `log` for the model.
    """

    def __init__(self, dut, clock):
        self.dut = dut
        self.clock = clock
        self.log = []
        self.lock = Lock()

    def start(self):
        self._idle()

    def _idle(self):
        self.dut.s_apb_psel.value = 0
        self.dut.s_apb_penable.value = 0
        self.dut.s_apb_pwrite.value = 0
        self.dut.s_apb_paddr.value = 0
        self.dut.s_apb_pwdata.value = 0
        self.dut.s_apb_pstrb.value = 0
        self.dut.s_apb_pprot.value = 0

    async def transfer(self, write, addr, data=0, strb=0xF, timeout_cycles=100000):
        async with self.lock:
            await RisingEdge(self.dut.clk)
            self.dut.s_apb_psel.value = 1
            self.dut.s_apb_penable.value = 0
            self.dut.s_apb_pwrite.value = int(write)
            self.dut.s_apb_paddr.value = addr
            self.dut.s_apb_pwdata.value = data if write else 0
            self.dut.s_apb_pstrb.value = strb if write else 0
            await RisingEdge(self.dut.clk)
            self.dut.s_apb_penable.value = 1
            waited = 0
            while True:
                await RisingEdge(self.dut.clk)
                if int(self.dut.s_apb_pready.value):
                    break
                waited += 1
                if waited > timeout_cycles:
                    raise TimeoutError(f"APB transfer to 0x{addr:03x} never completed")
            result = ApbResult(write, addr, data if write else int(self.dut.s_apb_prdata.value),
                               bool(int(self.dut.s_apb_pslverr.value)), self.clock.cycle(), strb)
            self._idle()
            self.log.append(result)
            return result

    async def write(self, addr, data, strb=0xF):
        return await self.transfer(True, addr, data, strb)

    async def read(self, addr):
        return await self.transfer(False, addr)

    async def transfer_at(self, cycle, write, addr, data=0, strb=0xF):
        """A transfer whose access cycle is exactly `cycle`; the bus must be free three cycles before."""
        if self.clock.cycle() > cycle - 3:
            raise RuntimeError(f"APB access wanted in cycle {cycle}, too late to start in cycle {self.clock.cycle()}")
        await self.clock.wait_cycle(cycle - 3)
        result = await self.transfer(write, addr, data, strb)
        if result.cycle != cycle:
            raise RuntimeError(f"APB access completed in cycle {result.cycle}, wanted {cycle}")
        return result

    async def write_reg(self, name, value):
        return await self.write(REGISTERS[name], value)

    async def read_reg(self, name):
        return (await self.read(REGISTERS[name])).data

    async def write_alloc(self, index, alloc):
        for word, value in enumerate(descriptor_words(alloc)):
            await self.write(entry_address(spec.SLV_REG_SHADOW_BASE, index, word), value)

    async def program_slot(self, allocs, arm=True, count=None):
        """Write the shadow entries, ALLOC_COUNT and, if asked, ARM=1."""
        for index, alloc in enumerate(allocs):
            await self.write_alloc(index, alloc)
        await self.write_reg("ALLOC_COUNT", len(allocs) if count is None else count)
        if arm:
            await self.write_reg("ARM", 1)

    async def read_event_counters(self):
        values = {}
        for name, index in EVENT_COUNTERS.items():
            values[name] = (await self.read(spec.SLV_REG_CNT_BASE + 4 * index)).data
        return values

    async def write_irc_control(self, load_shift=0, load_enable=False):
        value = (load_shift << spec.SLV_IC_LOAD_SHIFT_LSB) | (int(load_enable) << spec.SLV_IC_LOAD_EN)
        return await self.write(spec.SLV_REG_IRC_CTRL, value)

    async def read_counters(self, irc=False):
        """The counters the top model keeps; irc=True adds the three of interference rejection."""
        values = {}
        names = dict(COUNTERS, **IRC_COUNTERS) if irc else COUNTERS
        for name, index in names.items():
            values[name] = (await self.read(spec.SLV_REG_CNT_BASE + 4 * index)).data
        return values
