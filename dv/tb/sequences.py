from cocotb.triggers import RisingEdge

from model import spec_constants as spec


def send_channels(env, scenario, allocs, slot, skip=()):
    """Queue one channel packet per allocation, in table order; None entries and `skip` indices get none."""
    for index, alloc in enumerate(allocs):
        if alloc is not None and index not in skip:
            env.ch.send_packet(**scenario.packet(index, alloc, slot))


def send_irc_channels(env, scenario, allocs, slot, skip=()):
    """As send_channels, with a covariance per PRB ahead of its tiles for every allocation with IRC on."""
    for index, alloc in enumerate(allocs):
        if alloc is None or index in skip:
            continue
        if alloc.irc:
            env.ch.send_irc_packet(**scenario.irc_packet(index, alloc, slot))
        else:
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


def full_band_alloc_cycles(allocs):
    """A symbol period that fits every subcarrier plus the issue time of these allocations' tiles."""
    tiles = sum(len(a.tiles()) for a in allocs if a is not None)
    return spec.SLV_NUM_SC + tiles * spec.SLV_LANE_PERIOD // spec.SLV_NUM_LANE + 400
