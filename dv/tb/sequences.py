import cocotb
from cocotb.triggers import RisingEdge

from model import spec_constants as spec


async def program_slot(env, allocs, arm=True, count=None):
    await env.apb.program_slot(allocs, arm, count)


def send_channels(env, scenario, allocs, slot, skip=()):
    """Queue one channel packet per allocation, in table order."""
    for index, alloc in enumerate(allocs):
        if alloc is not None and index not in skip:
            env.ch.send_packet(**scenario.packet(index, alloc, slot))


def send_symbol(env, scenario, allocs, slot, symbol, **framing):
    """Queue one symbol whose data REs follow the given allocations and slot's channels."""
    words = scenario.symbol_words(allocs, slot, symbol)
    return env.re.send_symbol(symbol, samples=lambda subcarrier: words[subcarrier], **framing)


async def wait_until(env, condition, timeout_cycles, what):
    start = env.clock.cycle()
    while not condition():
        await RisingEdge(env.dut.clk)
        if env.clock.cycle() - start > timeout_cycles:
            raise TimeoutError(f"{what} not reached in {timeout_cycles} cycles")


async def strobes(env, count, spacing=4, slot_first=False):
    """count symbol strobes spacing cycles apart, the first one a slot strobe if asked."""
    cycles = []
    for index in range(count):
        cycles.append(await env.timer.pulse(slot=slot_first and index == 0))
        for _ in range(spacing - 1):
            await RisingEdge(env.dut.clk)
    return cycles


async def read_counters(env):
    return await env.apb.read_counters()


def log_measured(name, value):
    cocotb.log.info("measured %s: %s", name, value)


def full_band_alloc_cycles(allocs):
    """A safe symbol period for these allocations: every subcarrier plus the issue rate of their tiles."""
    tiles = sum(len(a.tiles()) for a in allocs if a is not None)
    return spec.SLV_NUM_SC + tiles * spec.SLV_LANE_PERIOD // spec.SLV_NUM_LANE + 400
