from pathlib import Path

import cocotb
import numpy as np

from model import float_ref as ref
from model import spec_constants as spec
from tb.runner import run_top
import test_accept_bench as bench

SEED_SINGULAR = 4801
SEED_MIN_NOISE = 4802
SEED_MODE_CHANGE = 4803
SEED_REVERSED = 4804
MIN_NVAR_CODE = 1
HIGH_SNR_DB = {spec.SLV_MOD_QPSK: 12, spec.SLV_MOD_QAM16: 18, spec.SLV_MOD_QAM64: 24, spec.SLV_MOD_QAM256: 30}
REVERSED_SNR_DB = 15
BER_RATIO_MAX = 1.25
BER_SLACK_ERRORS = 3
SIGN_AGREEMENT_MIN = 0.99


def reference_method(layers, mod):
    return "ml" if (1 << ref.bits_per_symbol(mod)) ** layers <= 1 << 16 else "kbest"


def reference_for(tiles):
    result = {}
    for method in ("ml", "kbest"):
        chosen = [t for t in tiles if reference_method(t.alloc.layers, t.alloc.mod) == method]
        if chosen:
            result.update(bench.reference_llrs(chosen, method))
    return result


async def run_symbols(env, traffic, symbols, repeat=None):
    """One slot: commit, then the given symbols; repeat maps a symbol to one whose samples it reuses."""
    sent = {}
    for symbol in symbols:
        if repeat and symbol in repeat:
            y, source_tiles = sent[repeat[symbol]]
            tiles = [bench.Tile(0, t.slot, symbol, t.alloc_index, t.alloc, t.tile, t.vmask, t.nvar, t.h, t.y, t.bits,
                                t.last) for t in source_tiles]
        else:
            y, tiles = traffic.symbol(symbol)
        sent[symbol] = (y, tiles)
    tiles = bench.number([t for symbol in symbols for t in sent[symbol][1]])
    await bench.program_and_commit(env, traffic, strobe=False)
    first = env.clock.cycle() + 2
    env.timer.run(first, slots=1, symbol_period=spec.SYMBOL_PERIOD)
    await env.clock.wait_cycle(first)
    for symbol in symbols:
        bench.queue_symbol(env, symbol, *sent[symbol])
    await bench.wait_beats(env, tiles, len(symbols) * spec.SYMBOL_PERIOD + 20000)
    env.timer.stop()
    errors = []
    extra = bench.split_tiles(env.sink.beats, tiles, env.timer.strobes, errors)
    if extra:
        errors.append(f"{extra} LLR beats beyond the expected tiles")
    return tiles, errors


def singular(rng, index, alloc, count):
    h = bench.CHANNEL_GAIN * ref.rayleigh(rng, count)
    if index == 0:
        h[:, :, 1] = 0
    elif index == 1:
        h[:, :, 1] = h[:, :, 0]
    elif index == 2:
        h[:] = 0
    else:
        h[:] = h[:, :, :1]
    return h


@cocotb.test()
async def singular_channels_deterministic(dut):
    env, monitor = bench.new_env(dut)
    await bench.start(env, monitor)
    rng = np.random.default_rng(SEED_SINGULAR)
    modes = [(4, spec.SLV_MOD_QAM16), (2, spec.SLV_MOD_QPSK), (3, spec.SLV_MOD_QAM64), (4, spec.SLV_MOD_QAM256)]
    allocs = bench.stripe_allocs([12, 8, 8, 8], modes, sym_count=2, scale=2 * bench.SCALE_ONE)
    traffic = bench.SlotTraffic(0, allocs, [1e-3 * bench.CHANNEL_GAIN ** 2] * len(allocs), rng, channel=singular)
    tiles, errors = await run_symbols(env, traffic, [0, 1], repeat={1: 0})
    bench.fail_on(errors, monitor, env)

    first = [t for t in tiles if t.symbol == 0]
    second = [t for t in tiles if t.symbol == 1]
    differing = sum(not np.array_equal(a.llrs, b.llrs) for a, b in zip(first, second))
    bench.figure("singular_tiles", len(first))
    bench.figure("singular_tiles_differing_on_repeat", differing, "0")

    zero_column = [t for t in first if t.alloc_index == 0]
    kept_layers = [0, 2, 3]
    design = np.concatenate([t.llrs[:, kept_layers].reshape(-1) for t in zero_column])
    sent = np.concatenate([t.bits[:, kept_layers].reshape(-1) for t in zero_column])
    correct = 1 - ref.bit_errors(design, sent) / sent.size
    bench.figure("zero_column_other_layers_correct", f"{correct:.4f}", f">= {SIGN_AGREEMENT_MIN}")
    assert differing == 0, f"{differing} tiles gave other LLRs for the same input"
    assert correct >= SIGN_AGREEMENT_MIN


@cocotb.test()
async def minimum_noise_saturates(dut):
    env, monitor = bench.new_env(dut)
    await bench.start(env, monitor)
    rng = np.random.default_rng(SEED_MIN_NOISE)
    modes = [(4, spec.SLV_MOD_QPSK), (2, spec.SLV_MOD_QAM16), (1, spec.SLV_MOD_QAM64)]
    allocs = bench.stripe_allocs([10, 10, 10], modes, sym_count=1, scale=bench.SCALE_ONE)
    traffic = bench.SlotTraffic(0, allocs, [ref.nvar_value(MIN_NVAR_CODE)] * len(allocs), rng, noiseless=True)
    tiles, errors = await run_symbols(env, traffic, [0])
    bench.fail_on(errors, monitor, env)

    design = np.concatenate([t.llrs.reshape(-1) for t in tiles])
    sent = np.concatenate([t.bits.reshape(-1) for t in tiles])
    expected = np.where(sent == 0, ref.LLR_MAX, -ref.LLR_MAX)
    wrong = int((design != expected).sum())
    bench.figure("min_noise_llrs", design.size)
    bench.figure("min_noise_llrs_not_saturated_to_bit", wrong, "0")
    assert wrong == 0, f"{wrong} of {design.size} LLRs are not +-127 with the sent bit's sign"


@cocotb.test()
async def modes_change_between_allocations(dut):
    env, monitor = bench.new_env(dut)
    await bench.start(env, monitor)
    rng = np.random.default_rng(SEED_MODE_CHANGE)
    modes = [(1, 0), (4, 3), (2, 1), (3, 2), (4, 0), (1, 3), (2, 2), (3, 1), (4, 1), (2, 0), (1, 2), (3, 3)]
    widths = [4, 6, 5, 6, 4, 3, 5, 6, 8, 3, 4, 6]
    allocs = bench.stripe_allocs(widths, modes, sym_count=2, dmrs_mask=0b10, dmrs_mode=1,
                                 scale=2 * bench.SCALE_ONE)
    nvars = [bench.CHANNEL_GAIN ** 2 * 10 ** (-HIGH_SNR_DB[mod] / 10) for _, mod in modes]
    traffic = bench.SlotTraffic(0, allocs, nvars, rng)
    tiles, errors = await run_symbols(env, traffic, [0, 1])
    bench.fail_on(errors, monitor, env)

    reference = reference_for(tiles)
    failures = []
    for index, (layers, mod) in enumerate(modes):
        own = [t for t in tiles if t.alloc_index == index]
        sent = np.concatenate([t.bits.reshape(-1) for t in own])
        design = ref.bit_errors(np.concatenate([t.llrs.reshape(-1) for t in own]), sent)
        model = ref.bit_errors(np.concatenate([reference[t.sequence].reshape(-1) for t in own]), sent)
        bench.figure(f"mode_change_alloc{index}_{layers}l_{ref.MOD_NAMES[mod].lower()}_errors",
                     f"{design} (reference {model}, bits {sent.size})")
        if design > BER_RATIO_MAX * model + BER_SLACK_ERRORS:
            failures.append(f"allocation {index}: {design} errors against {model}")
    assert not failures, "; ".join(failures)


def lane_model_llrs(tile):
    """8-bit LLRs (vectors, layers, bits) of the bit-exact lane model for one tile."""
    try:
        from model import lane_model, nrec_model
    except ImportError as error:
        raise AssertionError(f"the bit-exact lane model cannot be loaded: {error}") from error

    def complex_codes(values):
        codes = bench.to_codes(values).tolist()
        return [[complex(i, q) for i, q in row] for row in codes]

    y = np.zeros((spec.SLV_TILE_VEC, spec.SLV_NUM_ANT), dtype=complex)
    y[tile.vectors] = tile.y[tile.vectors]
    h, y = complex_codes(tile.h), complex_codes(y)
    nrec = nrec_model.nrec_word(ref.nvar_code(tile.nvar))
    internal = lane_model.lane_tile(h, y, tile.alloc.layers, tile.alloc.mod, tile.alloc.scale, nrec, 0)
    q = ref.bits_per_symbol(tile.alloc.mod)
    return np.array([[[spec.llr_to_8bit(internal[v][layer * spec.SLV_BITS_MAX + b]) for b in range(q)]
                      for layer in range(tile.alloc.layers)] for v in tile.vectors])


def ordered_columns(direction):
    def channel(rng, index, alloc, count):
        gains = 0.35 * bench.CHANNEL_GAIN * 2.0 ** np.arange(4)
        h = ref.rayleigh(rng, count) * (gains if direction[index] > 0 else gains[::-1])
        return h
    return channel


@cocotb.test()
async def reversed_column_order(dut):
    env, monitor = bench.new_env(dut)
    await bench.start(env, monitor)
    rng = np.random.default_rng(SEED_REVERSED)
    allocs = bench.stripe_allocs([30, 30], [(4, spec.SLV_MOD_QAM16)] * 2, sym_count=1, scale=2 * bench.SCALE_ONE)
    nvar = bench.CHANNEL_GAIN ** 2 * 10 ** (-REVERSED_SNR_DB / 10)
    traffic = bench.SlotTraffic(0, allocs, [nvar] * 2, rng, channel=ordered_columns([+1, -1]))
    tiles, errors = await run_symbols(env, traffic, [0])
    bench.fail_on(errors, monitor, env)

    reference = bench.reference_llrs(tiles, "ml")
    failures = []
    for index, name in enumerate(("increasing", "decreasing")):
        own = [t for t in tiles if t.alloc_index == index]
        design = np.concatenate([t.llrs.reshape(-1) for t in own])
        model = np.concatenate([reference[t.sequence].reshape(-1) for t in own])
        sent = np.concatenate([t.bits.reshape(-1) for t in own])
        agreement = ref.sign_agreement(design, model)
        design_errors, model_errors = ref.bit_errors(design, sent), ref.bit_errors(model, sent)
        bench.figure(f"sorted_{name}_norms_sign_agreement_ml", f"{agreement:.4f}", f">= {SIGN_AGREEMENT_MIN}")
        bench.figure(f"sorted_{name}_norms_errors", f"{design_errors} (ML {model_errors}, bits {sent.size})")
        if agreement < SIGN_AGREEMENT_MIN:
            failures.append(f"{name} norms: sign agreement {agreement:.4f} with ML")
        if design_errors > BER_RATIO_MAX * model_errors + BER_SLACK_ERRORS:
            failures.append(f"{name} norms: {design_errors} errors against ML's {model_errors}")

    mismatched = 0
    for tile in tiles:
        if not np.array_equal(lane_model_llrs(tile), tile.llrs):
            mismatched += 1
            if mismatched <= 3:
                cocotb.log.error("tile %d: design %s, lane model %s", tile.tile, tile.llrs.reshape(-1)[:16].tolist(),
                                 lane_model_llrs(tile).reshape(-1)[:16].tolist())
    bench.figure("sorted_tiles_differing_from_lane_model", mismatched, "0")
    if mismatched:
        failures.append(f"{mismatched} of {len(tiles)} tiles differ from the bit-exact lane model")
    assert not failures, "; ".join(failures)


def test_singular_channels_deterministic():
    run_top("test_accept_corner", Path(__file__).parent, "singular_channels_deterministic", SEED_SINGULAR)


def test_minimum_noise_saturates():
    run_top("test_accept_corner", Path(__file__).parent, "minimum_noise_saturates", SEED_MIN_NOISE)


def test_modes_change_between_allocations():
    run_top("test_accept_corner", Path(__file__).parent, "modes_change_between_allocations", SEED_MODE_CHANGE)


def test_reversed_column_order():
    run_top("test_accept_corner", Path(__file__).parent, "reversed_column_order", SEED_REVERSED)
