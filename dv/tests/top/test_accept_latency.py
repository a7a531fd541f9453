from pathlib import Path
import time

import cocotb
import numpy as np

from model import float_ref as ref
from model import spec_constants as spec
from model.top_model import Allocation
import test_accept_bench as bench
from tb.runner import run_top

SEED_LATENCY = 4501
MIN_TILES = 10000
SYMBOLS_PER_SLOT = 8
DMRS_SYMBOL = 2
# the design counts strobes, so a shortened period that still fits a full-band symbol is used
SYMBOL_PERIOD = 11200
MODES = [(layers, mod) for layers in range(1, 5) for mod in range(4)]

CHANNEL_KINDS = ("rayleigh", "zero_column", "repeated_column", "all_zero", "rank_one")
CHANNEL_WEIGHTS = (0.70, 0.08, 0.10, 0.04, 0.08)


def singular_channels(rng, index, alloc, count):
    h = ref.rayleigh(rng, count) * rng.uniform(0.5, 8.0, size=(count, 1, 1))
    kinds = rng.choice(len(CHANNEL_KINDS), size=count, p=CHANNEL_WEIGHTS)
    for tile, kind in enumerate(kinds):
        name = CHANNEL_KINDS[kind]
        if name == "zero_column":
            h[tile, :, rng.integers(0, 4)] = 0
        elif name == "repeated_column":
            source, target = rng.choice(4, size=2, replace=False)
            h[tile, :, target] = h[tile, :, source]
        elif name == "all_zero":
            h[tile] = 0
        elif name == "rank_one":
            h[tile] = h[tile, :, :1]
    return h


def slot_allocs(rng, modes):
    widths = rng.multinomial(spec.SLV_NUM_PRB - 2 * len(modes), np.ones(len(modes)) / len(modes)) + 1
    allocs = []
    start_prb = 0
    for index, ((layers, mod), width) in enumerate(zip(modes, widths)):
        gap = int(rng.integers(0, 2))
        allocs.append(Allocation(rnti=int(rng.integers(1, 0xFFF0)), start_prb=start_prb + gap, prb_count=int(width),
                                 start_sym=0, sym_count=SYMBOLS_PER_SLOT, dmrs_mask=1 << DMRS_SYMBOL,
                                 dmrs_mode=int(rng.integers(0, 2)), layers=layers, mod=mod,
                                 scale=int(rng.integers(1, 256))))
        start_prb += gap + int(width)
    return allocs


def slot_nvars(rng, count):
    codes = np.exp(rng.uniform(0, np.log(ref.NVAR_MAX), size=count)).round().astype(int)
    codes[0] = 1
    codes[-1] = ref.NVAR_MAX
    return [ref.nvar_value(int(c)) for c in codes]


def describe_tile(tile):
    return f"slot {tile.slot} symbol {tile.symbol} tile {tile.tile}"


def tile_schedule(env, tiles, errors, describe=describe_tile):
    """Latency of every tile and the number of tiles whose beats leave off the predicted cycles."""
    extra = bench.split_tiles(env.sink.beats, tiles, env.timer.strobes, errors)
    if extra:
        errors.append(f"{extra} LLR beats beyond the expected tiles")
    latencies = {}
    off_schedule = 0
    for tile in tiles:
        if len(tile.beats) < tile.beat_count or tile.completing_beat.cycle is None:
            continue
        end = tile.beats[-1].cycle
        latencies[end - tile.completing_beat.cycle] = latencies.get(end - tile.completing_beat.cycle, 0) + 1
        predicted = [tile.completing_beat.cycle + spec.TILE_LATENCY - (tile.beat_count - 1 - k)
                     for k in range(tile.beat_count)]
        if [b.cycle for b in tile.beats] != predicted:
            off_schedule += 1
            if off_schedule <= 10:
                errors.append(f"tile {tile.sequence} ({describe(tile)}): "
                              f"beats at {[b.cycle for b in tile.beats]}, predicted {predicted}")
    return latencies, off_schedule


@cocotb.test()
async def exact_latency_random_tiles(dut):
    env, monitor = bench.new_env(dut, symbol_period=SYMBOL_PERIOD)
    await bench.start(env, monitor)
    rng = np.random.default_rng(SEED_LATENCY)
    order = rng.permutation(len(MODES))
    halves = [[MODES[i] for i in order[:8]], [MODES[i] for i in order[8:]]]

    slots = []
    for slot, modes in enumerate(halves):
        allocs = slot_allocs(rng, modes)
        traffic = bench.SlotTraffic(slot, allocs, slot_nvars(rng, len(allocs)), rng, channel=singular_channels)
        symbols = [traffic.symbol(s) for s in range(SYMBOLS_PER_SLOT)]
        slots.append((traffic, symbols))
    tiles = bench.number([t for _, symbols in slots for _, ts in symbols for t in ts])
    assert len(tiles) >= MIN_TILES, f"only {len(tiles)} tiles generated"

    wall = time.time()
    for index, (traffic, symbols) in enumerate(slots):
        await env.apb.program_slot(traffic.allocs)
        traffic.channel_packets(env)
        await env.ch.wait_idle(timeout_cycles=50000)
        if index == 0:
            await env.cycles(4)
            first = env.clock.cycle() + 2
        else:
            first = env.timer.next_strobe_cycle()
        env.timer.run(first, slots=1)
        await env.clock.wait_cycle(first)
        for symbol, (y, symbol_tiles) in enumerate(symbols):
            bench.queue_symbol(env, symbol, y, symbol_tiles)
        await env.clock.wait_cycle(first + (SYMBOLS_PER_SLOT - 1) * SYMBOL_PERIOD + 1)
        env.timer.stop()
        env.timer.run(first + SYMBOLS_PER_SLOT * SYMBOL_PERIOD, slots=1)
    env.timer.stop()
    await bench.wait_beats(env, tiles, SYMBOLS_PER_SLOT * SYMBOL_PERIOD + 40000)

    errors = []
    latencies, off_schedule = tile_schedule(env, tiles, errors)

    kinds = sorted({(t.alloc.layers, t.alloc.mod) for t in tiles})
    bench.figure("latency_tiles", len(tiles), f">= {MIN_TILES}")
    bench.figure("latency_modes_covered", len(kinds), "16")
    bench.figure("latency_values", dict(sorted(latencies.items())), f"{{{spec.TILE_LATENCY}: all}}")
    bench.figure("latency_beats_off_schedule_tiles", off_schedule, "0")
    bench.figure("latency_cycles_simulated", env.clock.cycle())
    bench.figure("latency_wall_seconds", round(time.time() - wall))
    bench.fail_on(errors, monitor, env)
    assert len(kinds) == len(MODES)
    assert set(latencies) == {spec.TILE_LATENCY}, f"latencies seen: {latencies}"
    assert sum(latencies.values()) == len(tiles)



def test_exact_latency_random_tiles():
    run_top("test_accept_latency", Path(__file__).parent, "exact_latency_random_tiles", SEED_LATENCY)
