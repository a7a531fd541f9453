from pathlib import Path

import cocotb

from model import spec_constants as spec
from model.top_model import Allocation
from tb import SlvEnv
from tb.runner import run_top
from tb.scoreboard import Scoreboard
from tb.sequences import send_channels, send_symbol, wait_until
from tb.stimulus import Scenario

SEED_SLOT_START = 7101
SEED_SINK_STALL = 7102
SEED_LATE_SYMBOL13 = 7103
SEED_SKIPPED_SLOT = 7104
SEED_NOISE_PER_SLOT = 7105

QPSK, QAM16, QAM64, QAM256 = (spec.SLV_MOD_QPSK, spec.SLV_MOD_QAM16, spec.SLV_MOD_QAM64, spec.SLV_MOD_QAM256)
STROBE_SPACING = 4


def schedule_slot(env, first_cycle, slot_strobe=True, symbols=range(spec.SYMBOLS_PER_SLOT)):
    """All strobes of one slot a few cycles apart; the design counts strobes, not cycles."""
    for position, symbol in enumerate(symbols):
        env.timer.schedule(first_cycle + STROBE_SPACING * position, slot=slot_strobe and symbol == 0)


async def start_slot0(env, scenario, table):
    await env.apb.program_slot(table)
    send_channels(env, scenario, table, slot=0)
    await env.ch.wait_idle(40000)
    schedule_slot(env, env.clock.cycle() + 10)
    await env.timer.wait_strobe()


async def finish(env, check_timing):
    env.log_summary()
    counters = await env.apb.read_counters()
    board = Scoreboard(env)
    comparison = board.check(check_timing=check_timing, counters=counters)
    if comparison.latencies:
        cocotb.log.info("measured tile latency: min %d, max %d cycles", min(comparison.latencies),
                        max(comparison.latencies))
    return board


def first_beat(env, symbol, after=0):
    for beat in env.re.accepted:
        if beat.symbol == symbol and beat.subcarrier == 0 and beat.cycle > after:
            return beat.cycle
    return None


@cocotb.test()
async def symbol0_at_slot_start(dut):
    env = SlvEnv(dut)
    await env.start()
    scenario = Scenario(SEED_SLOT_START)
    table0 = [Allocation(0xA0, 0, 4, layers=4, mod=QPSK), Allocation(0xA1, 30, 2, layers=2, mod=QAM64)]
    table1 = [Allocation(0xB0, 0, 2, layers=1, mod=QAM256), Allocation(0xB1, 2, 3, layers=3, mod=QAM16),
              Allocation(0xB2, 30, 1, layers=4, mod=QAM64)]
    table2 = [Allocation(0xC0, 1, 1, layers=2, mod=QPSK), Allocation(0xC1, 29, 4, layers=4, mod=QAM256)]

    # slot 0, with slot 1's symbol 0 queued behind symbol 13 ahead of its strobe
    await start_slot0(env, scenario, table0)
    send_symbol(env, scenario, table0, 0, 0)
    send_symbol(env, scenario, table0, 0, 13)
    await env.apb.program_slot(table1)
    send_channels(env, scenario, table1, slot=1)
    send_symbol(env, scenario, table1, 1, 0)

    # slot strobe 1 while symbol 13 runs, so the commit is deferred
    await wait_until(env, lambda: len(env.re.accepted) > spec.SLV_NUM_SC + 500, 40000, "symbol 13 under way")
    deferred_strobe = env.clock.cycle() + 5
    schedule_slot(env, deferred_strobe)
    await env.re.wait_idle(40000)
    await env.ch.wait_idle(40000)

    # slot 2's symbol 0 offered in the cycle after its slot strobe, symbol 1 ahead of its strobe
    await env.apb.program_slot(table2)
    send_channels(env, scenario, table2, slot=2)
    await env.ch.wait_idle(40000)
    strobe2 = env.clock.cycle() + 20
    env.re.pacing.open_cycle = strobe2 + 1
    env.timer.schedule(strobe2, slot=True)
    send_symbol(env, scenario, table2, 2, 0)
    send_symbol(env, scenario, table2, 2, 1)
    await wait_until(env, lambda: first_beat(env, 0, strobe2) is not None, 20000, "slot 2 symbol 0 started")
    symbol0_end = env.clock.cycle()
    await wait_until(env, lambda: len(env.re.queue) < spec.SLV_NUM_SC, 40000, "slot 2 symbol 0 done")
    strobe_sym1 = env.clock.cycle() + 2000
    env.timer.schedule(strobe_sym1)
    await env.re.wait_idle(40000)
    await env.wait_llr_idle()

    slot1_start = first_beat(env, 0, deferred_strobe)
    slot2_start = first_beat(env, 0, strobe2)
    symbol1_start = first_beat(env, 1, symbol0_end)
    cocotb.log.info("measured: slot 1 symbol 0 started in cycle %d after the deferred strobe in %d", slot1_start,
                    deferred_strobe)
    cocotb.log.info("measured: slot 2 symbol 0 offered from cycle %d, accepted in cycle %d (strobe %d)",
                    strobe2 + 1, slot2_start, strobe2)
    cocotb.log.info("measured: symbol 1 queued ahead, started in cycle %d, its strobe in cycle %d", symbol1_start,
                    strobe_sym1)
    board = await finish(env, check_timing=True)
    seen = sorted({(t.slot, t.symbol, t.entry.rnti) for t in board.model.tiles})
    cocotb.log.info("measured: (slot, symbol, rnti) detected %s", seen)
    assert symbol1_start > strobe_sym1
    assert {rnti for slot, symbol, rnti in seen if slot == 1} == {0xB0, 0xB1, 0xB2}
    assert {rnti for slot, symbol, rnti in seen if slot == 2} == {0xC0, 0xC1}


@cocotb.test()
async def sink_stall_across_slot_boundary(dut):
    env = SlvEnv(dut)
    await env.start()
    scenario = Scenario(SEED_SINK_STALL)
    table0 = [Allocation(0xD0, 0, 10, layers=4, mod=QAM256)]
    table1 = [Allocation(0xD1, 0, 5, layers=2, mod=QAM16), Allocation(0xD2, 100, 2, layers=3, mod=QAM64)]
    table2 = [Allocation(0xD3, 3, 3, layers=1, mod=QPSK)]

    await start_slot0(env, scenario, table0)
    send_symbol(env, scenario, table0, 0, 0)
    send_symbol(env, scenario, table0, 0, 13)
    await env.apb.program_slot(table1)
    send_channels(env, scenario, table1, slot=1)
    await env.ch.wait_idle(40000)
    send_symbol(env, scenario, table1, 1, 0)

    # stall the sink once symbol 13 is under way, then cross the slot strobe
    await wait_until(env, lambda: len(env.re.accepted) > spec.SLV_NUM_SC + 10, 40000, "symbol 13 started")
    env.sink.pacing.hold = True
    stall_start = env.clock.cycle()
    strobe1 = stall_start + 200
    schedule_slot(env, strobe1)
    await env.clock.wait_cycle(strobe1 + 100)

    # next slot's descriptors and estimates arrive during the stall
    await env.apb.program_slot(table2, count=1)
    send_channels(env, scenario, table2, slot=2)
    await env.cycles(2500)
    taken_during_stall = sum(1 for beat in env.ch.accepted if beat.slot == 2)
    accepted_in_stall = len(env.re.accepted)
    env.sink.pacing.hold = False
    stall_end = env.clock.cycle()
    await env.re.wait_idle(60000)
    await env.ch.wait_idle(60000)

    schedule_slot(env, env.clock.cycle() + 20)
    send_symbol(env, scenario, table2, 2, 0)
    await env.re.wait_idle(40000)
    await env.wait_llr_idle()
    cocotb.log.info("measured: sink stalled cycles %d to %d, slot strobe in %d, RE beats taken by then %d, "
                    "slot 2 channel beats taken during the stall %d", stall_start, stall_end, strobe1,
                    accepted_in_stall, taken_during_stall)
    board = await finish(env, check_timing=False)
    seen = sorted({(t.slot, t.entry.rnti, t.erase) for t in board.model.tiles})
    cocotb.log.info("measured: (slot, rnti, erased) detected %s", seen)
    assert taken_during_stall == 0
    assert accepted_in_stall < 2 * spec.SLV_NUM_SC, "the stall did not hold symbol 13 past the slot strobe"
    assert seen == [(0, 0xD0, False), (1, 0xD1, False), (1, 0xD2, False), (2, 0xD3, False)]


@cocotb.test()
async def symbol13_one_cycle_after_slot_strobe(dut):
    env = SlvEnv(dut)
    await env.start()
    scenario = Scenario(SEED_LATE_SYMBOL13)
    table0 = [Allocation(0xE0, 10, 3, layers=3, mod=QAM16)]
    table1 = [Allocation(0xE1, 0, 20, layers=1, mod=QPSK)]

    await start_slot0(env, scenario, table0)
    send_symbol(env, scenario, table0, 0, 0)
    await env.apb.program_slot(table1)
    send_channels(env, scenario, table1, slot=1)
    await env.re.wait_idle(40000)
    await env.ch.wait_idle(40000)

    strobe1 = env.clock.cycle() + 20
    env.re.pacing.open_cycle = strobe1 + 1
    schedule_slot(env, strobe1, symbols=[0])
    send_symbol(env, scenario, table0, 0, 13)
    send_symbol(env, scenario, table1, 1, 0)
    await env.re.wait_idle(40000)
    await env.wait_llr_idle()
    start13 = first_beat(env, 13)
    cocotb.log.info("measured: slot strobe 1 in cycle %d, symbol 13 offered from %d and accepted in %d", strobe1,
                    strobe1 + 1, start13)
    board = await finish(env, check_timing=True)
    seen = sorted({(t.slot, t.symbol, t.entry.rnti, t.erase) for t in board.model.tiles})
    cocotb.log.info("measured: (slot, symbol, rnti, erased) detected %s", seen)
    assert seen == [(0, 0, 0xE0, False), (0, 13, 0xE0, False), (1, 0, 0xE1, False)]


@cocotb.test()
async def skipped_slot_uses_own_estimates(dut):
    env = SlvEnv(dut)
    await env.start()
    scenario = Scenario(SEED_SKIPPED_SLOT)
    table0 = [Allocation(0xF0, 0, 2, layers=2, mod=QPSK)]
    table1 = [Allocation(0xF1, 0, 6, layers=4, mod=QAM16), Allocation(0xF2, 40, 3, layers=2, mod=QAM64)]
    table2 = [Allocation(0xF3, 40, 2, layers=2, mod=QAM64), Allocation(0xF4, 42, 2, layers=3, mod=QAM16),
              Allocation(0xF5, 100, 1, layers=1, mod=QAM256)]

    await start_slot0(env, scenario, table0)
    send_symbol(env, scenario, table0, 0, 0)
    await env.apb.program_slot(table1)
    send_channels(env, scenario, table1, slot=1)
    await env.re.wait_idle(40000)
    await env.ch.wait_idle(40000)

    # slot strobe 1 with nothing to commit on, then a new table and slot strobe 2
    env.timer.schedule(env.clock.cycle() + 10, slot=True)
    await env.timer.wait_strobe()
    await env.apb.program_slot(table2)
    send_channels(env, scenario, table2, slot=2, skip=(1,))
    await env.cycles(200)
    waited = sum(1 for beat in env.ch.accepted if beat.slot == 2)
    env.timer.schedule(env.clock.cycle() + 10, slot=True)
    await env.timer.wait_strobe()
    await env.ch.wait_idle(40000)
    send_symbol(env, scenario, table2, 2, 0)
    await env.re.wait_idle(40000)
    await env.wait_llr_idle()
    cocotb.log.info("measured: slot 2 channel beats taken before the second strobe %d", waited)
    board = await finish(env, check_timing=True)
    seen = sorted({(t.slot, t.entry.rnti, t.erase) for t in board.model.tiles if t.slot == 2})
    cocotb.log.info("measured: (slot, rnti, erased) in slot 2 %s, skipped %d", seen,
                    board.model.counters["SLOT_SKIPPED"])
    assert waited == 0
    assert seen == [(2, 0xF3, False), (2, 0xF4, True), (2, 0xF5, False)]
    assert board.model.counters["SLOT_SKIPPED"] == 1


@cocotb.test()
async def noise_reciprocal_per_slot(dut):
    env = SlvEnv(dut)
    await env.start()
    scenario = Scenario(SEED_NOISE_PER_SLOT)
    scenario.nvar = {0: 0.02, 1: 0.25}
    table = [Allocation(0x77, 269, 4, layers=4, mod=QAM16, scale=16)]
    first_subcarrier = 269 * spec.SLV_SC_PER_PRB

    await start_slot0(env, scenario, table)
    send_symbol(env, scenario, table, 0, 0)
    send_symbol(env, scenario, table, 0, 13)
    await env.apb.program_slot(table)

    # slot 1's packet lands while symbol 13's tiles of this allocation are in the lanes
    await wait_until(env, lambda: len(env.re.accepted) > spec.SLV_NUM_SC + first_subcarrier + 8, 40000,
                     "symbol 13 reaching the allocation")
    send_channels(env, scenario, table, slot=1)
    await env.re.wait_idle(40000)
    await env.ch.wait_idle(40000)
    schedule_slot(env, env.clock.cycle() + 10)
    send_symbol(env, scenario, table, 1, 0)
    await env.re.wait_idle(40000)
    await env.wait_llr_idle()
    packet_cycles = [beat.cycle for beat in env.ch.accepted if beat.slot == 1]
    issues = [beat.cycle for beat in env.re.accepted[spec.SLV_NUM_SC:2 * spec.SLV_NUM_SC]
              if beat.subcarrier % 4 == 3 and beat.subcarrier >= first_subcarrier]
    cocotb.log.info("measured: slot 1 packet taken in cycles %d to %d, slot 0 symbol 13 tiles issued in cycles "
                    "%d to %d", packet_cycles[0], packet_cycles[-1], issues[0], issues[-1])
    board = await finish(env, check_timing=True)
    assert not board.model.llr_agnostic, "no lane model, so the LLR scaling of each slot could not be compared"
    assert issues[0] < packet_cycles[-1] and packet_cycles[0] < issues[-1] + spec.TILE_LATENCY


def run(testcase, seed):
    run_top("test_top_slots", Path(__file__).parent, testcase, seed)


def test_symbol0_at_slot_start():
    run("symbol0_at_slot_start", SEED_SLOT_START)


def test_sink_stall_across_slot_boundary():
    run("sink_stall_across_slot_boundary", SEED_SINK_STALL)


def test_symbol13_one_cycle_after_slot_strobe():
    run("symbol13_one_cycle_after_slot_strobe", SEED_LATE_SYMBOL13)


def test_skipped_slot_uses_own_estimates():
    run("skipped_slot_uses_own_estimates", SEED_SKIPPED_SLOT)


def test_noise_reciprocal_per_slot():
    run("noise_reciprocal_per_slot", SEED_NOISE_PER_SLOT)
