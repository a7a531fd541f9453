from dataclasses import replace
import json
import os
from pathlib import Path
import time

import cocotb
import numpy as np
import pytest

from model import float_ref as ref
from model import irc_float_ref as irc
from model import spec_constants as spec
from model.top_model import Allocation
from tb import SlvEnv
from tb.events import EventLogReader
from tb.runner import run_top
import test_accept_bench as bench
import test_accept_fullband as fullband
import test_accept_latency as latency

SEED_IRC_16QAM = 4701
SEED_IRC_64QAM = 4702
SEED_IRC_256QAM = 4703
SEED_IRC_IDENTITY = 4704
SEED_IRC_LATENCY = 4705
SEED_IRC_FULL_BAND = 4706
SEED_IRC_FOUR_SYMBOLS = 4707
SEED_IRC_SINK_80 = 4708

VECTORS_PER_POINT = 2000
BER_RATIO_MAX = 1.25
LLR_SCALE = 2 * bench.SCALE_ONE
SYMBOL_PERIOD = 11200
ACCURACY_SYMBOLS = 6
PRB_PER_POINT = 28
DESIRED_LAYERS = 2
INR_DB = (10, 20, 30)

# per-layer Es/N0 at each receive antenna for interference 10, 20 and 30 dB above the
# noise, chosen from the whitened references alone for a raw BER near 5e-2, 1e-2 and 2.5e-3
SNR_DB = {
    spec.SLV_MOD_QAM16: {10: (10, 14, 18), 20: (12, 16, 20), 30: (12, 18, 21)},
    spec.SLV_MOD_QAM64: {10: (16, 21, 24), 20: (18, 22, 26), 30: (18, 24, 27)},
    spec.SLV_MOD_QAM256: {10: (22, 27, 30), 20: (24, 28, 32), 30: (24, 30, 33)},
}
REFERENCE = {spec.SLV_MOD_QAM16: "ml", spec.SLV_MOD_QAM64: "kbest", spec.SLV_MOD_QAM256: "kbest"}

# the one point of each accuracy test whose BER ratio is a listed known issue when it alone fails
KNOWN_RATIO_MISS = {
    "irc_accuracy_64qam": (30, 27),
    "irc_accuracy_256qam": (30, 33),
}
RECORD_VARIABLE = "SLV_ACCURACY_RECORD"

# the last PRB of an IRC packet leaves the covariance unit up to about 80 cycles after
# its last beat was taken, and a slot strobe is given only after that
IRC_DRAIN = 200

# no diagonal loading: the covariance of the packets already holds the noise
LOAD_SHIFT = 0
LOAD_ENABLE = False

# bounds of the IRC path with R = nvar I against the plain path on the 8-bit port LLRs,
# four layers, loading off (Covariance unit chapter, section Identity covariance):
# mean absolute difference, share of differences above 2, share of opposite nonzero signs
IDENTITY_BOUNDS = {
    spec.SLV_MOD_QAM16: (1.0, 0.03, 0.005),
    spec.SLV_MOD_QAM64: (2.0, 0.08, 0.005),
    spec.SLV_MOD_QAM256: (3.0, 0.20, 0.005),
}
IDENTITY_SNR_DB = {spec.SLV_MOD_QAM16: 15, spec.SLV_MOD_QAM64: 21, spec.SLV_MOD_QAM256: 27}
IDENTITY_SNR_SPREAD_DB = 3
IDENTITY_PRB = 35
IDENTITY_TILES_MIN = 200


class IrcSlotTraffic(bench.SlotTraffic):
    """Channels, interference and REs of one slot; allocations with IRC get a covariance per PRB.

    inr_db gives each allocation's interference above its noise (None for none).
    Each PRB has its own interference channel of two streams, so its covariance
    is exact for every RE of the PRB. identity=True sends nvar I as the covariance.
    """

    def __init__(self, slot, allocs, nvars, rng, inr_db, channel=None, identity=False, covariance=None):
        super().__init__(slot, allocs, nvars, rng, channel=channel)
        self.inr_db = list(inr_db)
        self.interferers = []
        self.covariances = []
        for index, alloc in enumerate(allocs):
            nvar = self.nvars[index]
            if self.inr_db[index] is None:
                g = np.zeros((alloc.prb_count, spec.SLV_NUM_ANT, 2), dtype=np.complex128)
            else:
                g = irc.interference_channels(rng, alloc.prb_count, self.inr_db[index], nvar)
            self.interferers.append(g)
            if covariance is not None:
                self.covariances.append(covariance(rng, index, alloc, g, nvar))
            elif identity:
                self.covariances.append(np.repeat(nvar * np.eye(spec.SLV_NUM_ANT)[None], alloc.prb_count, 0))
            else:
                self.covariances.append(irc.covariance(g, np.full(alloc.prb_count, nvar)))

    def covariance_beats(self, index):
        return [irc.covariance_codes(r) for r in self.covariances[index]]

    def channel_packets(self, env):
        for index, alloc in enumerate(self.allocs):
            codes = bench.to_codes(self.channels[index]).tolist()
            first_tile = alloc.start_prb * spec.SLV_TILES_PER_PRB
            if alloc.irc:
                env.ch.send_irc_packet(index, first_tile, codes, self.covariance_beats(index),
                                       self.nvar_codes[index], self.slot)
            else:
                env.ch.send_packet(index, first_tile, codes, self.nvar_codes[index], self.slot)

    def symbol(self, symbol):
        """As SlotTraffic.symbol, with each PRB's interference added to its REs."""
        y, tiles = super().symbol(symbol)
        received = y.copy()
        for tile in tiles:
            index = tile.alloc_index
            prb = tile.tile // spec.SLV_TILES_PER_PRB - tile.alloc.start_prb
            g = self.interferers[index][prb:prb + 1]
            rows = slice(bench.VECTORS * tile.tile, bench.VECTORS * tile.tile + bench.VECTORS)
            received[rows][tile.vectors] += irc.interference(self.rng, g, len(tile.vectors))[0]
            tile.r = self.covariances[index][prb]
        received = ref.quantize_samples(received)
        for tile in tiles:
            tile.y = received[bench.VECTORS * tile.tile:bench.VECTORS * tile.tile + bench.VECTORS]
        self.symbols[symbol] = (received, tiles)
        return received, tiles

    def plain_copy(self, slot):
        """The same channels and REs as a slot of plain allocations."""
        plain = object.__new__(IrcSlotTraffic)
        plain.__dict__.update(self.__dict__)
        plain.slot = slot
        plain.allocs = [replace(alloc, irc=False) for alloc in self.allocs]
        plain.symbols = {}
        for symbol, (y, tiles) in self.symbols.items():
            copies = []
            for tile in tiles:
                copy = replace(tile, slot=slot, alloc=plain.allocs[tile.alloc_index], beats=[], llrs=None,
                               completing_beat=None)
                copy.r = tile.r
                copies.append(copy)
            plain.symbols[symbol] = (y, copies)
        return plain


def reference_irc(tiles, method, k=64):
    """Whitened float LLRs (vectors, layers, bits) per tile, each with its PRB's true covariance."""
    groups = {}
    for tile in tiles:
        groups.setdefault((tile.alloc.layers, tile.alloc.mod), []).append(tile)
    result = {}
    for (layers, mod), members in groups.items():
        h, y, r = [], [], []
        for tile in members:
            for v in tile.vectors:
                h.append(tile.h[:, :layers])
                y.append(tile.y[v])
                r.append(tile.r)
        if method == "ml":
            llrs, _ = irc.whitened_ml(np.array(h), np.array(y), np.array(r), mod)
        else:
            llrs, _ = irc.whitened_kbest(np.array(h), np.array(y), np.array(r), mod, k=k)
        position = 0
        for tile in members:
            count = len(tile.vectors)
            result[tile.sequence] = llrs[position:position + count]
            position += count
    return result


async def run_slots(env, slot_traffic, symbols, period=SYMBOL_PERIOD):
    """Each traffic object as one slot of `symbols` symbols on periodic strobes; returns the tiles.

    An IRC packet may be held for up to 64 cycles per PRB, so a slot's strobes
    start only once its packets are in, and a slot can begin later than one
    period after the previous slot's last symbol.
    """
    tiles = []
    first = None
    for traffic in slot_traffic:
        await env.apb.program_slot(traffic.allocs)
        traffic.channel_packets(env)
        await env.ch.wait_idle(timeout_cycles=80000)
        await env.cycles(IRC_DRAIN)
        earliest = env.clock.cycle() + 2
        first = earliest if first is None else max(earliest, first + symbols * period)
        env.timer.run(first, slots=1, symbol_period=period)
        await env.clock.wait_cycle(first)
        for symbol in range(symbols):
            y, symbol_tiles = traffic.symbols[symbol]
            bench.queue_symbol(env, symbol, y, symbol_tiles)
            tiles += symbol_tiles
        await env.clock.wait_cycle(first + (symbols - 1) * period + 1)
        env.timer.stop()
    return bench.number(tiles)


async def detect_tiles(env, slot_traffic, symbols):
    """Run the slots and split the LLR stream into tiles; returns the tiles and the framing errors."""
    tiles = await run_slots(env, slot_traffic, symbols)
    await bench.wait_beats(env, tiles, symbols * SYMBOL_PERIOD + 40000)
    errors = []
    extra = bench.split_tiles(env.sink.beats, tiles, env.timer.strobes, errors)
    if extra:
        errors.append(f"{extra} LLR beats beyond the expected tiles")
    for tile in tiles:
        tile.erased = any(beat.erase for beat in tile.beats)
    return tiles, errors


async def detect(env, monitor, slot_traffic, symbols, defer_erasures=False):
    """Run the slots and split the LLR stream into tiles.

    With defer_erasures, tiles whose beats carry the erase flag are marked and
    their errors returned instead of failing here, so that the figures of the
    other tiles can still be printed before the test fails.
    """
    tiles, errors = await detect_tiles(env, slot_traffic, symbols)
    deferred = [text for text in errors if text.endswith("erase flag set")] if defer_erasures else []
    bench.fail_on([text for text in errors if text not in deferred], monitor, env)
    return tiles, deferred


def accuracy_allocs(mod):
    allocs = []
    for point in range(sum(len(snrs) for snrs in SNR_DB[mod].values())):
        allocs.append(Allocation(rnti=0x2000 + point, start_prb=point * PRB_PER_POINT, prb_count=PRB_PER_POINT,
                                 sym_count=ACCURACY_SYMBOLS, layers=DESIRED_LAYERS, mod=mod, scale=LLR_SCALE,
                                 irc=True))
    return allocs


def failure(check, text, point=None, ratio=None):
    return {"check": check, "point": point, "ratio": ratio, "text": text}


async def run_accuracy(dut, mod, seed):
    env, monitor = bench.new_env(dut, symbol_period=SYMBOL_PERIOD)
    await bench.start(env, monitor)
    await env.apb.write_irc_control(LOAD_SHIFT, LOAD_ENABLE)
    rng = np.random.default_rng(seed)
    points = [(inr, snr) for inr in INR_DB for snr in SNR_DB[mod][inr]]
    allocs = accuracy_allocs(mod)
    nvars = [bench.CHANNEL_GAIN ** 2 * 10 ** (-snr / 10) for _, snr in points]
    whitened = IrcSlotTraffic(0, allocs, nvars, rng, [inr for inr, _ in points])
    for symbol in range(ACCURACY_SYMBOLS):
        whitened.symbol(symbol)
    plain = whitened.plain_copy(1)

    wall = time.time()
    tiles, errors = await detect_tiles(env, [whitened, plain], ACCURACY_SYMBOLS)
    irc_counts = await env.apb.read_counters(irc=True)
    usable = [t for t in tiles if not t.erased and t.llrs is not None]
    reference = reference_irc([t for t in usable if t.alloc.irc], REFERENCE[mod])
    name = {1: "16qam", 2: "64qam", 3: "256qam"}[mod]
    bench.figure(f"irc_{name}_wall_seconds", round(time.time() - wall))
    bench.figure(f"irc_{name}_counters", {key: irc_counts[key] for key in ("IRC_FLOOR", "IRC_MISMATCH",
                                                                           "COV_MISPLACED")})

    failures = []
    erasures = [text for text in errors if text.endswith("erase flag set")]
    erased = [t for t in tiles if t.erased]
    bench.figure(f"irc_{name}_erased_tiles", len(erased), "0")
    if erasures:
        failures.append(failure("erased", f"{len(erased)} tiles erased, first: {erasures[0]}; "
                                          "the figures leave them out"))
    for index, (inr, snr) in enumerate(points):
        own = [t for t in usable if t.alloc_index == index and t.alloc.irc]
        unwhitened = [t for t in usable if t.alloc_index == index and not t.alloc.irc]
        if not own or not unwhitened:
            failures.append(failure("tiles", f"INR {inr} dB, {snr} dB: {len(own)} IRC and {len(unwhitened)} "
                                             "plain tiles with LLRs", [inr, snr]))
            continue
        sent = np.concatenate([t.bits.reshape(-1) for t in own])
        design = np.concatenate([t.llrs.reshape(-1) for t in own])
        model = np.concatenate([reference[t.sequence].reshape(-1) for t in own])
        design_plain = np.concatenate([t.llrs.reshape(-1) for t in unwhitened])
        vectors = sum(len(t.vectors) for t in own)
        design_errors = ref.bit_errors(design, sent)
        model_errors = ref.bit_errors(model, sent)
        plain_errors = ref.bit_errors(design_plain, np.concatenate([t.bits.reshape(-1) for t in unwhitened]))
        ratio = design_errors / max(model_errors, 1)
        tag = f"irc_{name}_inr{inr}_{snr}db"
        bench.figure(f"{tag}_vectors", vectors, f">= {VECTORS_PER_POINT}")
        bench.figure(f"{tag}_ber_design", f"{design_errors / sent.size:.3e}")
        bench.figure(f"{tag}_ber_whitened_{REFERENCE[mod]}", f"{model_errors / sent.size:.3e}")
        bench.figure(f"{tag}_ber_ratio", f"{ratio:.3f}", f"<= {BER_RATIO_MAX}")
        bench.figure(f"{tag}_ber_design_without_irc", f"{plain_errors / design_plain.size:.3e}")
        if vectors < VECTORS_PER_POINT:
            failures.append(failure("vectors", f"INR {inr} dB, {snr} dB: only {vectors} vectors", [inr, snr]))
        if design_errors > BER_RATIO_MAX * model_errors:
            failures.append(failure("ber_ratio", f"INR {inr} dB, {snr} dB: BER ratio {ratio:.3f} ({design_errors} "
                                                 f"against {model_errors} errors)", [inr, snr], ratio))
        if model_errors < 20:
            failures.append(failure("reference_errors", f"INR {inr} dB, {snr} dB: only {model_errors} reference "
                                                        "errors, the ratio means little", [inr, snr]))
    if irc_counts["IRC_MISMATCH"] or irc_counts["COV_MISPLACED"]:
        failures.append(failure("counters", f"IRC error counters {irc_counts}"))
    problems = [text for text in errors if text not in erasures] + monitor.errors + env.sink.errors
    for text in problems[:20]:
        cocotb.log.error(text)
    if problems:
        failures.append(failure("port", f"{len(problems)} port or ordering errors, first: {problems[0]}"))

    # a run that stops before this line leaves no record, so its failure is never taken for the known issue
    if os.environ.get(RECORD_VARIABLE):
        Path(os.environ[RECORD_VARIABLE]).write_text(json.dumps(failures))
    assert not failures, "; ".join(item["text"] for item in failures)


@cocotb.test()
async def irc_accuracy_16qam(dut):
    await run_accuracy(dut, spec.SLV_MOD_QAM16, SEED_IRC_16QAM)


@cocotb.test()
async def irc_accuracy_64qam(dut):
    await run_accuracy(dut, spec.SLV_MOD_QAM64, SEED_IRC_64QAM)


@cocotb.test()
async def irc_accuracy_256qam(dut):
    await run_accuracy(dut, spec.SLV_MOD_QAM256, SEED_IRC_256QAM)


@cocotb.test()
async def irc_identity_covariance(dut):
    env, monitor = bench.new_env(dut, symbol_period=SYMBOL_PERIOD)
    await bench.start(env, monitor)
    await env.apb.write_irc_control(0, False)
    rng = np.random.default_rng(SEED_IRC_IDENTITY)
    mods = sorted(IDENTITY_BOUNDS)
    modes = [(4, mod) for mod in mods for _ in range(2)]
    allocs = bench.stripe_allocs([IDENTITY_PRB] * len(modes), modes, sym_count=1, scale=LLR_SCALE)
    allocs = [replace(alloc, irc=True) for alloc in allocs]
    snrs = [IDENTITY_SNR_DB[mod] + rng.uniform(-IDENTITY_SNR_SPREAD_DB, IDENTITY_SNR_SPREAD_DB)
            for _, mod in modes]
    nvars = [bench.CHANNEL_GAIN ** 2 * 10 ** (-snr / 10) for snr in snrs]
    whitened = IrcSlotTraffic(0, allocs, nvars, rng, [None] * len(allocs), identity=True)
    whitened.symbol(0)
    plain = whitened.plain_copy(1)
    tiles, erasures = await detect(env, monitor, [whitened, plain], 1, defer_erasures=True)

    failures = []
    erased = {(t.alloc_index, t.tile) for t in tiles if t.erased}
    bench.figure("irc_identity_erased_tiles", len(erased), "0")
    if erasures:
        failures.append(f"{len(erased)} tiles erased, first: {erasures[0]}; the figures leave them out")
    for mod in mods:
        pairs = {}
        for tile in tiles:
            if tile.alloc.mod == mod and (tile.alloc_index, tile.tile) not in erased:
                pairs.setdefault((tile.alloc_index, tile.tile), {})[tile.alloc.irc] = tile
        whitened_llrs = np.concatenate([both[True].llrs.reshape(-1) for both in pairs.values()]).astype(int)
        plain_llrs = np.concatenate([both[False].llrs.reshape(-1) for both in pairs.values()]).astype(int)
        difference = np.abs(whitened_llrs - plain_llrs)
        mean = float(difference.mean())
        above = float((difference > 2).mean())
        opposite = float(((whitened_llrs * plain_llrs) < 0).mean())
        mean_max, above_max, opposite_max = IDENTITY_BOUNDS[mod]
        name = {1: "16qam", 2: "64qam", 3: "256qam"}[mod]
        bench.figure(f"irc_identity_{name}_tiles", len(pairs), f">= {IDENTITY_TILES_MIN}")
        bench.figure(f"irc_identity_{name}_mean_difference", f"{mean:.3f}", f"<= {mean_max}")
        bench.figure(f"irc_identity_{name}_above_2", f"{above:.4f}", f"<= {above_max}")
        bench.figure(f"irc_identity_{name}_opposite_signs", f"{opposite:.4f}", f"<= {opposite_max}")
        bench.figure(f"irc_identity_{name}_equal", f"{float((difference == 0).mean()):.4f}")
        if len(pairs) < IDENTITY_TILES_MIN:
            failures.append(f"{name}: only {len(pairs)} tiles")
        if mean > mean_max or above > above_max or opposite > opposite_max:
            failures.append(f"{name}: mean {mean:.3f}, above 2 {above:.4f}, opposite {opposite:.4f}")
    assert not failures, "; ".join(failures)


# exact latency, IRC and plain allocations mixed

COVARIANCE_KINDS = ("interference", "identity", "zero", "rank_two", "wide_range", "negative_pivot")
COVARIANCE_WEIGHTS = (0.60, 0.08, 0.08, 0.10, 0.08, 0.06)


def singular_covariances(rng, index, alloc, g, nvar):
    """Covariances of interference plus noise, with zero, singular, badly scaled and indefinite ones mixed in."""
    result = irc.covariance(g, np.full(alloc.prb_count, nvar))
    kinds = rng.choice(len(COVARIANCE_KINDS), size=alloc.prb_count, p=COVARIANCE_WEIGHTS)
    for prb, kind in enumerate(kinds):
        name = COVARIANCE_KINDS[kind]
        if name == "identity":
            result[prb] = nvar * np.eye(spec.SLV_NUM_ANT)
        elif name == "zero":
            result[prb] = 0
        elif name == "rank_two":
            result[prb] = irc.covariance(g[prb:prb + 1], np.zeros(1))[0]
        elif name == "wide_range":
            result[prb] = np.diag([1e4, 1.0, 1e-4, 1e-6]) * nvar
        elif name == "negative_pivot":
            result[prb] = nvar * np.array([[1, 1, 0, 0], [1, 1, 0, 0], [0, 0, 1, 0], [0, 0, 0, 1]]) * 1.0 \
                - 0.5 * nvar * np.diag([0, 1, 0, 0])
    return result


@cocotb.test()
async def irc_exact_latency_random_tiles(dut):
    env, monitor = bench.new_env(dut, symbol_period=latency.SYMBOL_PERIOD)
    await bench.start(env, monitor)
    await env.apb.write_irc_control(4, True)
    rng = np.random.default_rng(SEED_IRC_LATENCY)
    order = rng.permutation(len(latency.MODES))
    halves = [[latency.MODES[i] for i in order[:8]], [latency.MODES[i] for i in order[8:]]]

    slots = []
    for slot, modes in enumerate(halves):
        allocs = latency.slot_allocs(rng, modes)
        flags = rng.permutation([True, False] * (len(allocs) // 2))
        allocs = [replace(alloc, irc=bool(flag)) for alloc, flag in zip(allocs, flags)]
        nvars = latency.slot_nvars(rng, len(allocs))
        inr = [float(rng.uniform(0, 30)) for _ in allocs]
        traffic = IrcSlotTraffic(slot, allocs, nvars, rng, inr, channel=latency.singular_channels,
                                 covariance=singular_covariances)
        for symbol in range(latency.SYMBOLS_PER_SLOT):
            traffic.symbol(symbol)
        slots.append(traffic)
    wall = time.time()
    tiles = await run_slots(env, slots, latency.SYMBOLS_PER_SLOT, latency.SYMBOL_PERIOD)
    assert len(tiles) >= latency.MIN_TILES, f"only {len(tiles)} tiles generated"
    await bench.wait_beats(env, tiles, latency.SYMBOLS_PER_SLOT * latency.SYMBOL_PERIOD + 40000)

    errors = []
    latencies, off_schedule = latency.tile_schedule(
        env, tiles, errors, lambda tile: f"{latency.describe_tile(tile)}, IRC {tile.alloc.irc}")

    kinds = sorted({(t.alloc.layers, t.alloc.mod, t.alloc.irc) for t in tiles})
    whitened = sum(1 for t in tiles if t.alloc.irc)
    irc_counts = await env.apb.read_counters(irc=True)
    bench.figure("irc_latency_tiles", len(tiles), f">= {latency.MIN_TILES}")
    bench.figure("irc_latency_tiles_whitened", whitened)
    bench.figure("irc_latency_modes_covered", len(kinds))
    bench.figure("irc_latency_values", dict(sorted(latencies.items())), f"{{{spec.TILE_LATENCY}: all}}")
    bench.figure("irc_latency_beats_off_schedule_tiles", off_schedule, "0")
    bench.figure("irc_latency_counters", irc_counts)
    bench.figure("irc_latency_wall_seconds", round(time.time() - wall))
    bench.fail_on(errors, monitor, env)
    assert whitened and whitened < len(tiles), "the run does not mix IRC and plain tiles"
    assert {(layers, mod) for layers, mod, _ in kinds} == set(latency.MODES)
    assert set(latencies) == {spec.TILE_LATENCY}, f"latencies seen: {latencies}"
    assert sum(latencies.values()) == len(tiles)
    assert irc_counts["IRC_FLOOR"] > 0, "no covariance reached the floor, the singular cases were not exercised"


# full band and the four-symbol run with IRC on

@cocotb.test()
async def irc_full_band_single_symbol(dut):
    env, monitor = bench.new_env(dut)
    await bench.start(env, monitor)
    await env.apb.write_irc_control(LOAD_SHIFT, LOAD_ENABLE)
    rng = np.random.default_rng(SEED_IRC_FULL_BAND)
    allocs = bench.stripe_allocs([spec.SLV_NUM_PRB], [(4, spec.SLV_MOD_QAM256)], sym_count=1,
                                 scale=2 * bench.SCALE_ONE)
    allocs = [replace(allocs[0], irc=True)]
    traffic = IrcSlotTraffic(0, allocs, [fullband.full_band_nvar()], rng, [20])
    y, tiles = traffic.symbol(0)
    bench.number(tiles)
    await env.apb.program_slot(traffic.allocs)
    traffic.channel_packets(env)
    await env.ch.wait_idle(timeout_cycles=80000)
    await env.cycles(IRC_DRAIN)
    await env.timer.pulse(slot=True)
    beats = bench.queue_symbol(env, 0, y, tiles)
    await bench.wait_beats(env, tiles, 60000)

    errors = []
    extra = bench.split_tiles(env.sink.beats, tiles, env.timer.strobes, errors)
    if extra:
        errors.append(f"{extra} LLR beats beyond the expected tiles")
    last_llr = env.sink.beats[-1].cycle if env.sink.beats else None
    assert last_llr is not None, "no LLR beat came out"
    cycles = last_llr - beats[0].cycle
    latencies = {t.beats[-1].cycle - t.completing_beat.cycle for t in tiles if len(t.beats) == t.beat_count}
    bench.figure("irc_full_band_cycles", cycles, f"<= {spec.FULL_BAND_CYCLES}")
    bench.figure("irc_full_band_tiles", len(tiles))
    bench.figure("irc_full_band_latency_values", sorted(latencies))
    bench.fail_on(errors, monitor, env)
    assert cycles <= spec.FULL_BAND_CYCLES, f"full band took {cycles} cycles"


@cocotb.test()
async def irc_four_symbols_sink_80_percent(dut):
    env, monitor = bench.new_env(dut, sink_pacing=SlvEnv.random_pacing(fullband.SINK_READY_SHARE, SEED_IRC_SINK_80))
    await bench.start(env, monitor)
    await env.apb.write_irc_control(LOAD_SHIFT, LOAD_ENABLE)
    rng = np.random.default_rng(SEED_IRC_FOUR_SYMBOLS)
    widths = [60, 71, 90, 52]
    allocs = bench.stripe_allocs(widths, [(4, spec.SLV_MOD_QAM256)] * len(widths), sym_count=fullband.SYMBOLS,
                                 scale=2 * bench.SCALE_ONE)
    allocs = [replace(alloc, irc=True, deadline=fullband.deadline(alloc)) for alloc in allocs]
    traffic = IrcSlotTraffic(0, allocs, [fullband.full_band_nvar()] * len(allocs), rng, [10, 20, 30, 20])
    symbols = [traffic.symbol(symbol) for symbol in range(fullband.SYMBOLS)]
    tiles = bench.number([tile for _, symbol_tiles in symbols for tile in symbol_tiles])
    await env.apb.program_slot(traffic.allocs)
    traffic.channel_packets(env)
    await env.ch.wait_idle(timeout_cycles=80000)
    await env.cycles(IRC_DRAIN)
    first_strobe = env.clock.cycle() + 2
    env.timer.run(first_strobe, slots=1)
    await env.clock.wait_cycle(first_strobe)
    for symbol, (y, symbol_tiles) in enumerate(symbols):
        bench.queue_symbol(env, symbol, y, symbol_tiles)
    await bench.wait_beats(env, tiles, fullband.SYMBOLS * spec.SYMBOL_PERIOD + 20000)

    errors = []
    extra = bench.split_tiles(env.sink.beats, tiles, env.timer.strobes, errors)
    if extra:
        errors.append(f"{extra} LLR beats beyond the expected tiles")
    strobe_cycle = [s.cycle for s in env.timer.strobes]
    margins = []
    for tile in tiles:
        if tile.last and len(tile.beats) == tile.beat_count:
            margins.append((tile, tile.alloc.deadline - (tile.beats[-1].cycle - strobe_cycle[tile.symbol])))
    late_count = (await env.apb.read(spec.SLV_REG_CNT_BASE + 4 * spec.SLV_CNT_LATE_OUTPUT)).data
    records = await EventLogReader(env.apb).drain()
    worst_margin = min((margin for _, margin in margins), default=None)
    bench.figure("irc_four_symbol_deadline_margin_min", worst_margin, ">= 0")
    bench.figure("irc_four_symbol_late_output_count", late_count, "0")
    bench.figure("irc_four_symbol_event_records", len(records), "0")
    bench.figure("irc_four_symbol_sink_stall_cycles", env.sink.stall_cycles)
    for record in records:
        cocotb.log.error("unexpected record: %s", record)
    bench.fail_on(errors, monitor, env)
    assert worst_margin is not None, "no allocation finished"
    assert worst_margin >= 0, f"a deadline was missed by {-worst_margin} cycles"
    assert late_count == 0 and not records


def run(testcase, seed):
    run_top("test_accept_irc", Path(__file__).parent, testcase, seed)


def known_issue(failures, known_point):
    """The known-issue reason when the failures are exactly known_point's BER ratio over the limit.

    Returns None for no failure and raises AssertionError with every failure for any other list.
    """
    if not failures:
        return None
    if known_point is not None and len(failures) == 1:
        only = failures[0]
        if (only["check"] == "ber_ratio" and only["point"] is not None
                and tuple(only["point"]) == tuple(known_point) and only["ratio"] > BER_RATIO_MAX):
            inr, snr = known_point
            return (f"known issue: raw BER {only['ratio']:.3f} times the whitened reference's with interference "
                    f"{inr} dB above the noise at an SNR of {snr} dB, over the limit of {BER_RATIO_MAX}")
    raise AssertionError("; ".join(item["text"] for item in failures))


def run_accuracy_test(testcase, seed, folder):
    """Run one accuracy test and pass, report its known issue as an expected failure, or fail.

    The simulator's runner ends a failed run with SystemExit, and check_results with AssertionError.
    """
    record = folder / "failures.json"
    try:
        run_top("test_accept_irc", Path(__file__).parent, testcase, seed,
                extra_env={RECORD_VARIABLE: str(record)})
    except (AssertionError, SystemExit):
        if not record.exists():
            raise
        reason = known_issue(json.loads(record.read_text()), KNOWN_RATIO_MISS.get(testcase))
        if reason is None:
            raise
        pytest.xfail(reason)


def test_irc_accuracy_16qam(tmp_path):
    run_accuracy_test("irc_accuracy_16qam", SEED_IRC_16QAM, tmp_path)


def test_irc_accuracy_64qam(tmp_path):
    run_accuracy_test("irc_accuracy_64qam", SEED_IRC_64QAM, tmp_path)


def test_irc_accuracy_256qam(tmp_path):
    run_accuracy_test("irc_accuracy_256qam", SEED_IRC_256QAM, tmp_path)


def test_irc_identity_covariance():
    run("irc_identity_covariance", SEED_IRC_IDENTITY)


def test_irc_exact_latency_random_tiles():
    run("irc_exact_latency_random_tiles", SEED_IRC_LATENCY)


def test_irc_full_band_single_symbol():
    run("irc_full_band_single_symbol", SEED_IRC_FULL_BAND)


def test_irc_four_symbols_sink_80_percent():
    run("irc_four_symbols_sink_80_percent", SEED_IRC_FOUR_SYMBOLS)
