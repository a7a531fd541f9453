import itertools

import numpy as np
import pytest

from model import float_ref as ref

SEED_NOISELESS = 5101
SEED_KBEST_SMALL = 5102
SEED_KBEST_HIGH_SNR = 5103
SEED_MATCHED_FILTER = 5104
SEED_ML_BRUTE = 5105


@pytest.mark.parametrize("mod", range(4))
def test_constellation_matches_pam_rule(mod):
    points, bits = ref.constellation(mod)
    c = np.sqrt(ref.MOD_NORM_SQ[mod])
    assert points.size == 1 << ref.bits_per_symbol(mod)
    assert np.isclose(np.mean(np.abs(points) ** 2), 1.0)
    assert np.allclose(points * c, ref.pam_value(bits[:, 0::2]) + 1j * ref.pam_value(bits[:, 1::2]))
    assert np.unique(np.round(points, 9)).size == points.size


def test_ml_matches_brute_force():
    rng = np.random.default_rng(SEED_ML_BRUTE)
    mod, layers, nvar = 1, 2, 0.3
    h = ref.rayleigh(rng, 5, layers=layers)
    index, _ = ref.random_symbols(rng, 5, layers, mod)
    y = ref.transmit(rng, h, index, mod, nvar)
    llrs, _ = ref.ml_maxlog(h, y, nvar, mod)

    points, bits = ref.constellation(mod)
    for n in range(5):
        best = {}
        for combo in itertools.product(range(points.size), repeat=layers):
            distance = np.sum(np.abs(y[n] - h[n] @ points[list(combo)]) ** 2)
            for layer, symbol in enumerate(combo):
                for b, value in enumerate(bits[symbol]):
                    key = (layer, b, value)
                    best[key] = min(best.get(key, np.inf), distance)
        for layer in range(layers):
            for b in range(bits.shape[1]):
                expected = (best[(layer, b, 1)] - best[(layer, b, 0)]) / nvar
                assert np.isclose(llrs[n, layer, b], expected)


@pytest.mark.parametrize("mod,layers", [(0, 4), (1, 4), (2, 2), (3, 1)])
def test_ml_noiseless_recovers_bits(mod, layers):
    rng = np.random.default_rng(SEED_NOISELESS + mod)
    h = ref.rayleigh(rng, 40, layers=layers)
    index, bits = ref.random_symbols(rng, 40, layers, mod)
    y = ref.transmit(rng, h, index, mod, 0.0)
    llrs, decisions = ref.ml_maxlog(h, y, 1e-2, mod)
    assert np.array_equal(decisions, index)
    assert ref.bit_errors(llrs, bits) == 0


@pytest.mark.parametrize("mod,layers", [(0, 4), (1, 4), (2, 4), (3, 4)])
def test_kbest_noiseless_recovers_bits(mod, layers):
    rng = np.random.default_rng(SEED_NOISELESS + 10 + mod)
    h = ref.rayleigh(rng, 100, layers=layers)
    index, bits = ref.random_symbols(rng, 100, layers, mod)
    y = ref.transmit(rng, h, index, mod, 0.0)
    llrs, decisions = ref.kbest(h, y, 1e-2, mod, k=64)
    assert np.array_equal(decisions, index)
    assert ref.bit_errors(llrs, bits) == 0


@pytest.mark.parametrize("mod,layers", [(1, 2), (2, 1), (3, 1), (0, 3)])
def test_kbest_wide_list_equals_ml(mod, layers):
    # at these sizes K=64 keeps every partial path, so the search is exhaustive
    rng = np.random.default_rng(SEED_KBEST_SMALL + mod)
    h = ref.rayleigh(rng, 200, layers=layers)
    index, _ = ref.random_symbols(rng, 200, layers, mod)
    nvar = 10 ** (-0.1 * (6 + 4 * mod))
    y = ref.transmit(rng, h, index, mod, nvar)
    ml, ml_decisions = ref.ml_maxlog(h, y, nvar, mod)
    kb, kb_decisions = ref.kbest(h, y, nvar, mod, k=64)
    assert np.array_equal(kb_decisions, ml_decisions)
    assert np.allclose(kb, ml, rtol=1e-9, atol=1e-6)


def test_kbest_16qam_four_layers_near_ml():
    rng = np.random.default_rng(SEED_KBEST_HIGH_SNR)
    h = ref.rayleigh(rng, 400)
    index, bits = ref.random_symbols(rng, 400, 4, 1)
    nvar = 10 ** -1.2
    y = ref.transmit(rng, h, index, 1, nvar)
    ml, _ = ref.ml_maxlog(h, y, nvar, 1)
    kb, _ = ref.kbest(h, y, nvar, 1, k=64)
    assert ref.sign_agreement(kb, ml) > 0.995
    assert ref.bit_errors(kb, bits) <= 1.05 * ref.bit_errors(ml, bits) + 2


@pytest.mark.parametrize("mod", [0, 1])
def test_py3gpp_rescaled_equals_one_layer_ml(mod):
    rng = np.random.default_rng(SEED_MATCHED_FILTER + mod)
    h = ref.rayleigh(rng, 300, layers=1)
    index, _ = ref.random_symbols(rng, 300, 1, mod)
    nvar = 0.2
    y = ref.transmit(rng, h, index, mod, nvar)
    ml, _ = ref.ml_maxlog(h, y, nvar, mod)
    estimate, nvar_eff = ref.matched_filter(h, y, nvar)
    demod = ref.py3gpp_llr(estimate, nvar_eff, mod)
    mask = ref.py3gpp_linear_bits(estimate, mod)
    assert mask.mean() > 0.3
    assert np.allclose(demod[mask], ml[:, 0][mask])
    if mod == 1:
        assert not np.allclose(demod[~mask], ml[:, 0][~mask])


def test_llr8_rounding_and_clamp():
    assert list(ref.llr8([0.1, 0.13, -0.13, 31.0, 40.0, -40.0])) == [0, 1, -1, 124, 127, -127]
    assert list(ref.llr8([1.0], scale=2.0)) == [8]


def test_bit_errors_count_zero_llrs():
    assert ref.bit_errors([1.0, -1.0, 0.0, 0.0], [0, 1, 0, 1]) == 2
    assert ref.sign_agreement([1.0, 0.0, -2.0], [3.0, 1.0, 2.0]) == pytest.approx(1 / 3)
