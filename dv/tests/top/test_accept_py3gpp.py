from pathlib import Path

import cocotb
import numpy as np

from model import float_ref as ref
from model import spec_constants as spec
from tb.runner import run_top
import test_accept_bench as bench

SEED_PY3GPP = 4701
SNR_DB = {spec.SLV_MOD_QPSK: 1, spec.SLV_MOD_QAM16: 8}
LLR_SCALE = bench.SCALE_ONE
PRB_PER_MODE = 60
# within quantization: one LSB of the 8-bit port
TOL_LSB = 1.0
SATURATION_GUARD = 120


@cocotb.test()
async def one_layer_matches_py3gpp(dut):
    env, monitor = bench.new_env(dut)
    await bench.start(env, monitor)
    rng = np.random.default_rng(SEED_PY3GPP)
    mods = sorted(SNR_DB)
    allocs = bench.stripe_allocs([PRB_PER_MODE] * len(mods), [(1, mod) for mod in mods], sym_count=1,
                                 scale=LLR_SCALE)
    nvars = [bench.CHANNEL_GAIN ** 2 * 10 ** (-SNR_DB[mod] / 10) for mod in mods]
    traffic = bench.SlotTraffic(0, allocs, nvars, rng)
    y, tiles = traffic.symbol(0)
    bench.number(tiles)
    await bench.program_and_commit(env, traffic)
    bench.queue_symbol(env, 0, y, tiles)
    await bench.wait_beats(env, tiles, 40000)

    errors = []
    extra = bench.split_tiles(env.sink.beats, tiles, env.timer.strobes, errors)
    if extra:
        errors.append(f"{extra} LLR beats beyond the expected tiles")
    bench.fail_on(errors, monitor, env)

    failures = []
    for index, mod in enumerate(mods):
        own = [t for t in tiles if t.alloc_index == index]
        h = np.array([t.h[:, :1] for t in own for _ in t.vectors])
        rx = np.array([t.y[v] for t in own for v in t.vectors])
        design = np.concatenate([t.llrs.reshape(-1, ref.bits_per_symbol(mod)) for t in own])
        estimate, nvar_eff = ref.matched_filter(h, rx, own[0].nvar)
        expected = ref.py3gpp_llr(estimate, nvar_eff, mod) * (LLR_SCALE / bench.SCALE_ONE) * (1 << ref.LLR_FRAC)
        compared = ref.py3gpp_linear_bits(estimate, mod) & (np.abs(expected) < SATURATION_GUARD)
        error = np.abs(design - expected)[compared]
        outside = int((error > TOL_LSB).sum())
        name = ref.MOD_NAMES[mod].lower()
        bench.figure(f"py3gpp_{name}_llrs_compared", int(compared.sum()))
        bench.figure(f"py3gpp_{name}_max_error_lsb", f"{error.max():.2f}", f"<= {TOL_LSB:g}")
        bench.figure(f"py3gpp_{name}_outside_tolerance", outside, "0")
        if compared.sum() < 1000:
            failures.append(f"{name}: only {int(compared.sum())} LLRs compared")
        if outside:
            worst = np.argmax(error)
            failures.append(f"{name}: {outside} LLRs more than {TOL_LSB:g} LSB away, worst "
                            f"design {design[compared][worst]} against {expected[compared][worst]:.2f}")
    assert not failures, "; ".join(failures)


def test_one_layer_matches_py3gpp():
    run_top("test_accept_py3gpp", Path(__file__).parent, "one_layer_matches_py3gpp", SEED_PY3GPP)
