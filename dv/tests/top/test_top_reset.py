from pathlib import Path

import cocotb

from model import spec_constants as spec
from model.top_model import Allocation
from tb import SlvEnv
from tb.runner import run_top
from tb.scoreboard import Scoreboard
from tb.sequences import send_channels, send_symbol, wait_until
from tb.stimulus import Scenario

SEED_RELEASE_WINDOW = 8101
SEED_MID_TRAFFIC = 8102
SEED_REMAINDER = 8103

QPSK, QAM16, QAM64 = spec.SLV_MOD_QPSK, spec.SLV_MOD_QAM16, spec.SLV_MOD_QAM64
CUT_BEATS = 1202


async def finish(env):
    env.log_summary()
    counters = await env.apb.read_counters()
    board = Scoreboard(env)
    board.check(check_timing=True, counters=counters)
    return board


@cocotb.test()
async def reset_release_window(dut):
    env = SlvEnv(dut)
    scenario = Scenario(SEED_RELEASE_WINDOW)
    env.clock.start()
    for part in (env.apb, env.timer, env.re, env.ch, env.sink):
        part.start()

    # traffic offered in every cycle from before rst_n rises
    early = [Allocation(0x5151, 0, 1, layers=2, mod=QPSK)]
    env.re.send_symbol(0, length=60, tlast_at=59)
    send_channels(env, scenario, early, slot=0)
    reset = cocotb.start_soon(env.reset(low_cycles=6))
    await env.clock.edge(2)
    write = cocotb.start_soon(env.apb.write(spec.SLV_REG_IRQ_MASK, 0x15))
    await reset
    result = await write
    await env.re.wait_idle(1000)
    await env.ch.wait_idle(1000)
    ready = env.clock.ready_cycle
    first_re = env.re.accepted[0].cycle
    first_ch = env.ch.accepted[0].cycle
    readback = await env.apb.read_reg("IRQ_MASK")
    cocotb.log.info("measured: rst_n rose after cycle %d, ports ready from %d, APB write done in %d, first RE "
                    "beat %d, first channel beat %d", env.clock.release_cycle, ready, result.cycle, first_re, first_ch)
    assert result.cycle == ready and not result.slverr and readback == 0x15
    assert first_re >= ready and first_ch >= ready

    # the early beats were dropped or written by the rules, and detection works
    await env.apb.write_reg("IRQ_MASK", 0)
    await env.apb.program_slot(early)
    env.timer.schedule(env.clock.cycle() + 10, slot=True)
    send_symbol(env, scenario, early, 0, 0)
    await env.re.wait_idle(20000)
    await env.wait_llr_idle()
    board = await finish(env)
    cocotb.log.info("measured: %d tiles after the early traffic, erased %d", len(board.model.tiles),
                    sum(t.erase for t in board.model.tiles))
    assert len(board.model.tiles) == 3


@cocotb.test()
async def reset_mid_symbol_and_packet(dut):
    env = SlvEnv(dut)
    await env.start()
    scenario = Scenario(SEED_MID_TRAFFIC)
    wide = Allocation(0x6161, 0, 110, layers=1, mod=QPSK)
    narrow = Allocation(0x6262, 150, 2, layers=2, mod=QAM16)
    table = [wide, narrow]

    await env.apb.program_slot(table)
    send_channels(env, scenario, table, slot=0)
    await env.ch.wait_idle(40000)
    env.timer.schedule(env.clock.cycle() + 10, slot=True)
    await env.timer.wait_strobe()
    send_symbol(env, scenario, table, 0, 0)
    await env.re.wait_idle(40000)

    # symbol 1 under way and slot 1's packet cut after CUT_BEATS beats
    env.timer.schedule(env.clock.cycle() + 10)
    send_symbol(env, scenario, table, 0, 1)
    await wait_until(env, lambda: len(env.re.accepted) > spec.SLV_NUM_SC + 200, 20000, "symbol 1 started")
    packet = env.ch.make_packet(**scenario.packet(0, wide, 1))
    env.ch.send(packet[:CUT_BEATS])
    await env.ch.wait_idle(40000)
    symbol1_taken = len(env.re.accepted) - spec.SLV_NUM_SC
    beats_before = len(env.sink.beats)
    await env.reset(low_cycles=3)
    cocotb.log.info("measured: reset after %d beats of symbol 1 and %d of the packet, %d LLR beats out",
                    symbol1_taken, CUT_BEATS, beats_before)

    # slot numbering set back to 1 so that the remainder's tag is the write bank's
    await env.apb.write_reg("SLOT_NEXT", 1)
    env.ch.send(packet[CUT_BEATS:])
    send_channels(env, scenario, [None, narrow], slot=1)
    await env.ch.wait_idle(5000)
    await env.re.wait_idle(40000)
    await env.apb.program_slot(table)
    env.timer.schedule(env.clock.cycle() + 10, slot=True)
    await env.timer.wait_strobe()
    send_symbol(env, scenario, table, 1, 0)
    await env.re.wait_idle(40000)
    await env.wait_llr_idle()
    board = await finish(env)
    after = [t for t in board.model.tiles if t.epoch == 1]
    cocotb.log.info("measured: after reset %d tiles, %d erased (all of 0x%04x expected erased)", len(after),
                    sum(t.erase for t in after), wide.rnti)
    assert all(t.erase for t in after if t.entry.rnti == wide.rnti)
    assert not any(t.erase for t in after if t.entry.rnti == narrow.rnti)


@cocotb.test()
async def reset_drops_packet_remainder(dut):
    env = SlvEnv(dut)
    await env.start()
    scenario = Scenario(SEED_REMAINDER)
    wide = Allocation(0x7171, 0, 110, layers=1, mod=QPSK)

    # slot 1 is made the write bank's slot so that the packet is taken before the reset
    await env.apb.write_reg("SLOT_NEXT", 1)
    packet = env.ch.make_packet(**scenario.packet(0, wide, 1))
    env.ch.send(packet[:CUT_BEATS])
    await env.ch.wait_idle(40000)
    await env.reset(low_cycles=3)

    # the remainder carries no start-of-packet flag, so it is dropped whatever its tag
    env.ch.send(packet[CUT_BEATS:])
    start = env.clock.cycle()
    try:
        await env.ch.wait_idle(2000)
    except TimeoutError:
        pass
    taken = sum(1 for beat in env.ch.accepted if beat.cycle > start)
    cocotb.log.info("measured: %d of %d remainder beats taken within 2,000 cycles after reset", taken,
                    len(packet) - CUT_BEATS)
    assert taken == len(packet) - CUT_BEATS, "the store holds beats that the reset rule says it drops"


def test_reset_release_window():
    run_top("test_top_reset", Path(__file__).parent, "reset_release_window", SEED_RELEASE_WINDOW)


def test_reset_mid_symbol_and_packet():
    run_top("test_top_reset", Path(__file__).parent, "reset_mid_symbol_and_packet", SEED_MID_TRAFFIC)


def test_reset_drops_packet_remainder():
    run_top("test_top_reset", Path(__file__).parent, "reset_drops_packet_remainder", SEED_REMAINDER)
