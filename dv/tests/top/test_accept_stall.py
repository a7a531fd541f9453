from pathlib import Path

import cocotb
import numpy as np

from model import float_ref as ref
from model import spec_constants as spec
from tb import SlvEnv
from tb.runner import run_top
import test_accept_bench as bench

SEED_STALL = 4901
SEED_STALL_PATTERN = 4902
SYMBOLS = 2
SMALL_MODE = (1, spec.SLV_MOD_QPSK)
LARGE_MODE = (4, spec.SLV_MOD_QAM256)
PAIRS = 8
PRB_PER_ALLOC = 17
STALL_CYCLES = (2000, 4000)
READY_CYCLES = (500, 3000)
FIRST_STALL = 1500
PATTERN_CYCLES = 3 * spec.SYMBOL_PERIOD


def stall_windows(rng):
    windows = []
    cycle = FIRST_STALL
    while cycle < PATTERN_CYCLES:
        length = int(rng.integers(*STALL_CYCLES))
        windows.append((cycle, length))
        cycle += length + int(rng.integers(*READY_CYCLES))
    return windows


def credit_peaks(tiles, beats):
    """Tiles and beats in flight at each issue, counting every beat taken up to that cycle as returned."""
    beat_cycles = np.array([b.cycle for b in beats])
    tile_done = np.sort(np.array([t.beats[-1].cycle for t in tiles]))
    most_tiles = most_beats = 0
    reserved = 0
    for index, tile in enumerate(tiles):
        issue = tile.completing_beat.cycle
        reserved += tile.beat_count
        returned_beats = int(np.searchsorted(beat_cycles, issue, side="right"))
        returned_tiles = int(np.searchsorted(tile_done, issue, side="right"))
        most_tiles = max(most_tiles, index + 1 - returned_tiles)
        most_beats = max(most_beats, reserved - returned_beats)
    return most_tiles, most_beats


@cocotb.test()
async def long_sink_stalls_mixed_tiles(dut):
    windows = stall_windows(np.random.default_rng(SEED_STALL_PATTERN))
    env, monitor = bench.new_env(dut, sink_pacing=SlvEnv.stall_pacing(windows))
    await bench.start(env, monitor)
    rng = np.random.default_rng(SEED_STALL)
    modes = [SMALL_MODE, LARGE_MODE] * PAIRS
    allocs = bench.stripe_allocs([PRB_PER_ALLOC] * len(modes), modes, sym_count=SYMBOLS, scale=2 * bench.SCALE_ONE)
    nvars = [ref.nvar_value(64)] * len(allocs)
    traffic = bench.SlotTraffic(0, allocs, nvars, rng, noiseless=True)
    symbols = [traffic.symbol(symbol) for symbol in range(SYMBOLS)]
    tiles = bench.number([t for _, ts in symbols for t in ts])

    await bench.program_and_commit(env, traffic, strobe=False)
    first = env.clock.cycle() + 2
    env.timer.run(first, slots=1)
    await env.clock.wait_cycle(first)
    for symbol, (y, symbol_tiles) in enumerate(symbols):
        bench.queue_symbol(env, symbol, y, symbol_tiles)
    await bench.wait_beats(env, tiles, SYMBOLS * spec.SYMBOL_PERIOD + 60000)
    env.timer.stop()

    errors = []
    extra = bench.split_tiles(env.sink.beats, tiles, env.timer.strobes, errors)
    if extra:
        errors.append(f"{extra} LLR beats beyond the expected tiles")
    expected_llrs = sum(t.llr_count for t in tiles)
    received_llrs = sum(bin(b.keep).count("1") for b in env.sink.beats)
    bench.figure("stall_windows", len(windows))
    bench.figure("stall_sink_stall_cycles", env.sink.stall_cycles)
    bench.figure("stall_llrs", f"{received_llrs} of {expected_llrs}")
    bench.fail_on(errors, monitor, env)

    accepted = env.re.accepted
    longest_re_wait = max(b.cycle - a.cycle - 1 for a, b in zip(accepted, accepted[1:]) if a.symbol == b.symbol)
    most_tiles, most_beats = credit_peaks(tiles, env.sink.beats)
    bench.figure("stall_longest_re_wait_cycles", longest_re_wait, f"> {STALL_CYCLES[0] // 2}")
    bench.figure("stall_tiles_in_flight_max", most_tiles, f"<= {spec.SLV_SIDE_DEPTH}")
    bench.figure("stall_beats_in_flight_max", most_beats, f"<= {spec.SLV_OUT_FIFO_BEATS}")

    small = [t for t in tiles if (t.alloc.layers, t.alloc.mod) == SMALL_MODE]
    large = [t for t in tiles if (t.alloc.layers, t.alloc.mod) == LARGE_MODE]
    small_errors = ref.bit_errors(np.concatenate([t.llrs.reshape(-1) for t in small]),
                                  np.concatenate([t.bits.reshape(-1) for t in small]))
    large_bits = np.concatenate([t.bits.reshape(-1) for t in large])
    large_errors = ref.bit_errors(np.concatenate([t.llrs.reshape(-1) for t in large]), large_bits)
    bench.figure("stall_qpsk_bit_errors", small_errors, "0")
    bench.figure("stall_256qam_bit_errors", f"{large_errors} of {large_bits.size}")

    assert received_llrs == expected_llrs
    assert longest_re_wait > STALL_CYCLES[0] // 2, "the RE port was never held back by the stalled sink"
    assert most_tiles <= spec.SLV_SIDE_DEPTH
    assert most_beats <= spec.SLV_OUT_FIFO_BEATS
    assert small_errors == 0
    assert large_errors <= 0.01 * large_bits.size


def test_long_sink_stalls_mixed_tiles():
    run_top("test_accept_stall", Path(__file__).parent, "long_sink_stalls_mixed_tiles", SEED_STALL)
