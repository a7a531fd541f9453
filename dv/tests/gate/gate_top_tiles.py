import time

import cocotb

from model import spec_constants as spec
from model.top_model import Allocation
from tb import SlvEnv
from tb.scoreboard import Scoreboard
from tb.sequences import send_channels, send_irc_channels, send_symbol
from tb.stimulus import Scenario

from gate_replay import Recorder, llr_bit_reach, replay_dir

SEED_GATE_TILES = 9101
SEED_GATE_SHORT = 9102
SEED_GATE_IRC = 9103

# two PRBs give each lane two tiles; every layer and the widest constellation
GATE_ALLOC = Allocation(0x0B01, 0, 2, layers=4, mod=spec.SLV_MOD_QAM256, scale=16)
GATE_TILES = 2 * spec.SLV_TILES_PER_PRB
PROGRESS_CYCLES = 100

# one PRB, one tile per lane, in a symbol that ends with TLAST after that PRB
SHORT_ALLOC = Allocation(0x0B02, 0, 1, layers=4, mod=spec.SLV_MOD_QAM256, scale=16)
SHORT_BEATS = spec.SLV_SC_PER_PRB
SHORT_QUIET_CYCLES = spec.TILE_LATENCY + 32

# two PRBs with interference rejection, each whitened by its own covariance, in a
# symbol that ends with TLAST after them; three layers leave a part-filled last beat
IRC_ALLOC = Allocation(0x0B03, 0, 2, layers=3, mod=spec.SLV_MOD_QAM64, scale=16, irc=True)
IRC_BEATS = 2 * spec.SLV_SC_PER_PRB
IRC_LOAD_SHIFT = 4

# the last PRB leaves the covariance unit up to about 80 cycles after its last
# beat was taken, so the slot strobe waits until it is in the whitening store
IRC_DRAIN_CYCLES = 100


async def log_progress(env):
    """Log the simulated cycle and the wall time, so that the speed of a netlist run can be read off."""
    start = time.monotonic()
    cycle = 0
    while True:
        cycle += PROGRESS_CYCLES
        await env.clock.wait_cycle(cycle)
        elapsed = time.monotonic() - start
        cocotb.log.info("measured: cycle %d after %.0f s, %.1f cycles/s", cycle, elapsed, cycle / elapsed)


async def detect_one_symbol(dut, seed, alloc, channel_wait, re_wait, symbol_args=None, llr_idle_args=None):
    """Program one allocation, send its channel and symbol 0, and check every LLR beat against the model."""
    env = SlvEnv(dut)
    recorder = None
    if replay_dir() is not None:
        recorder = Recorder(dut, replay_dir())
        recorder.start()
    await env.start()
    cocotb.start_soon(log_progress(env))
    scenario = Scenario(seed)
    allocs = [alloc]

    if alloc.irc:
        await env.apb.write_irc_control(IRC_LOAD_SHIFT, True)
    await env.apb.program_slot(allocs)
    if alloc.irc:
        send_irc_channels(env, scenario, allocs, slot=0)
    else:
        send_channels(env, scenario, allocs, slot=0)
    await env.ch.wait_idle(channel_wait)
    if alloc.irc:
        await env.cycles(IRC_DRAIN_CYCLES)
    env.timer.schedule(env.clock.cycle() + 10, slot=True)
    await env.timer.wait_strobe()
    send_symbol(env, scenario, allocs, 0, 0, **(symbol_args or {}))
    await env.re.wait_idle(re_wait)
    await env.wait_llr_idle(**(llr_idle_args or {}))

    env.log_summary()
    counters = await env.apb.read_counters(irc=alloc.irc)
    board = Scoreboard(env, llr_values=True)
    comparison = board.check(check_timing=True, counters=counters)
    cocotb.log.info("measured: %d tiles predicted, %d LLR beats taken, latencies %s, counters %s",
                    len(board.model.tiles), len(env.sink.beats), sorted(set(comparison.latencies)), counters)
    assert not board.model.llr_agnostic
    assert not any(tile.erase for tile in board.model.tiles)
    assert all(tile.irc == alloc.irc for tile in board.model.tiles)
    reach = llr_bit_reach(board.model)
    if recorder is not None:
        recorder.write(env, board, counters, reach)
    return env, board, counters


@cocotb.test()
async def one_allocation_one_symbol(dut):
    env, board, _ = await detect_one_symbol(dut, SEED_GATE_TILES, GATE_ALLOC, 40000, 20000)
    assert len(board.model.tiles) == GATE_TILES
    assert len(env.sink.beats) >= GATE_TILES


@cocotb.test()
async def one_prb_short_symbol(dut):
    _, board, _ = await detect_one_symbol(
        dut, SEED_GATE_SHORT, SHORT_ALLOC, 4000, 4000,
        symbol_args={"length": SHORT_BEATS, "tlast_at": SHORT_BEATS - 1},
        llr_idle_args={"quiet_cycles": SHORT_QUIET_CYCLES, "timeout_cycles": 4000})
    assert len(board.model.tiles) == spec.SLV_TILES_PER_PRB
    assert board.model.counters["EARLY_END"] == 1


@cocotb.test()
async def two_prb_irc_short_symbol(dut):
    _, board, counters = await detect_one_symbol(
        dut, SEED_GATE_IRC, IRC_ALLOC, 4000, 4000,
        symbol_args={"length": IRC_BEATS, "tlast_at": IRC_BEATS - 1},
        llr_idle_args={"quiet_cycles": SHORT_QUIET_CYCLES, "timeout_cycles": 4000})
    whitened = board.model.tiles
    assert len(whitened) == 2 * spec.SLV_TILES_PER_PRB
    assert all(board.model.tile_llrs(tile) is not None for tile in whitened)
    assert board.model.counters["EARLY_END"] == 1
    assert counters["IRC_FLOOR"] == 0 and counters["IRC_MISMATCH"] == 0 and counters["COV_MISPLACED"] == 0
