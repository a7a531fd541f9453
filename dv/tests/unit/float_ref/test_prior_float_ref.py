import itertools

import numpy as np
import pytest
from scipy import integrate

from model import float_ref as ref
from model import irc_float_ref as irc
from model import prior_float_ref as prior_ref

SEED_MI_CALIBRATION = 5201
SEED_QUANTIZED_MI = 5202
SEED_ZERO_PRIORS = 5203
SEED_BRUTE_FORCE = 5204
SEED_FULL_LIST = 5205
SEED_EXTRINSIC = 5206
SEED_STRONG_PRIORS = 5207
SEED_KBEST_NEAR_ML = 5208
SEED_IRC_SCALE = 5209
SEED_CODE_ROUNDING = 5210
SEED_NOISE_PER_VECTOR = 5211
SEED_KBEST_64QAM = 5212

MONTE_CARLO_BITS = 400_000
MI_TOLERANCE = 0.004
HISTOGRAM_MI_TOLERANCE = 0.01
QUANTIZED_MI_TOLERANCE = 0.004
STRONG_MI = 0.9999


def detection_case(rng, count, layers, mod, nvar):
    h = ref.rayleigh(rng, count, layers=layers)
    index, bits = ref.random_symbols(rng, count, layers, mod)
    y = ref.transmit(rng, h, index, mod, nvar)
    return h, y, bits


def irc_case(rng, count, mod, nvar):
    h = ref.rayleigh(rng, count, layers=2)
    index, bits = ref.random_symbols(rng, count, 2, mod)
    g = irc.interference_channels(rng, count, 20, nvar)
    points, _ = ref.constellation(mod)
    y = (np.einsum("nrl,nl->nr", h, points[index]) + irc.interference(rng, g, 1)[:, 0]
         + ref.awgn(rng, (count, 4), nvar))
    return h, y, irc.covariance(g, np.full(count, nvar)), bits


def plug_in_mutual_information(symbols, bits):
    """I(B; S) from the joint histogram of a discrete S and an equiprobable bit."""
    values, inverse = np.unique(symbols, return_inverse=True)
    joint = np.zeros((2, values.size))
    np.add.at(joint, (bits, inverse), 1.0)
    joint /= joint.sum()
    marginal_bit = joint.sum(axis=1, keepdims=True)
    marginal_symbol = joint.sum(axis=0, keepdims=True)
    used = joint > 0
    return float(np.sum(joint[used] * np.log2(joint[used] / (marginal_bit * marginal_symbol)[used])))


def test_j_function_against_adaptive_quadrature():
    for sigma in (0.3, 1.0, 1.4, 2.4, 3.9, 8.0):
        mean = sigma ** 2 / 2

        def integrand(llr):
            density = np.exp(-(llr - mean) ** 2 / (2 * sigma ** 2)) / np.sqrt(2 * np.pi * sigma ** 2)
            return density * np.log2(1 + np.exp(-llr))

        expected = 1 - integrate.quad(integrand, mean - 20 * sigma, mean + 20 * sigma, limit=200)[0]
        assert prior_ref.j_function(sigma) == pytest.approx(expected, abs=1e-9)
    assert prior_ref.j_function(0.0) == 0.0
    assert prior_ref.j_function(40.0) == pytest.approx(1.0, abs=1e-12)


@pytest.mark.parametrize("target", prior_ref.PRIOR_MI)
def test_mi_calibration_by_monte_carlo(target):
    sigma, achieved = prior_ref.prior_sigma(target)
    assert abs(achieved - target) < 1e-8

    rng = np.random.default_rng(SEED_MI_CALIBRATION)
    bits = rng.integers(0, 2, MONTE_CARLO_BITS)
    llr = prior_ref.gaussian_priors(rng, bits, sigma)
    toward = (1 - 2 * bits) * llr
    assert abs(toward.mean() - sigma ** 2 / 2) < 4 * sigma / np.sqrt(MONTE_CARLO_BITS)
    assert abs(toward.std() / sigma - 1) < 0.01

    # the time average holds for consistent LLRs only, the histogram for any
    time_average = 1 - np.mean(np.logaddexp(0.0, -toward)) / np.log(2.0)
    binned = np.digitize(llr, np.linspace(llr.min(), llr.max(), 400))
    histogram = plug_in_mutual_information(binned, bits)
    assert abs(time_average - target) < MI_TOLERANCE
    assert abs(histogram - target) < HISTOGRAM_MI_TOLERANCE


@pytest.mark.parametrize("target", prior_ref.PRIOR_MI)
@pytest.mark.parametrize("scale", [0.75, 2.0])
def test_quantized_mi_matches_codes(target, scale):
    sigma, achieved = prior_ref.prior_sigma(target)
    exact = prior_ref.quantized_mutual_information(sigma, scale)
    assert exact <= achieved + 1e-9

    rng = np.random.default_rng(SEED_QUANTIZED_MI)
    bits = rng.integers(0, 2, MONTE_CARLO_BITS)
    codes, values = prior_ref.quantized_priors(rng, bits, sigma, scale)
    assert codes.min() >= -127 and codes.max() <= 127
    assert np.array_equal(values, codes / (4 * scale))
    assert abs(plug_in_mutual_information(codes, bits) - exact) < QUANTIZED_MI_TOLERANCE

    for value, probability in zip((0, 1), prior_ref.code_probabilities(sigma, scale)):
        seen = codes[bits == value]
        frequency = np.bincount(seen + 127, minlength=255) / seen.size
        spread = np.sqrt(probability * (1 - probability) / seen.size)
        assert np.all(np.abs(frequency - probability) <= 5 * spread + 1e-4)


def test_prior_codes_round_like_output_unit():
    llr = [1.0, 0.12, 0.125, -0.125, -0.13, 31.75, -31.75, 40.0, -40.0, 0.0]
    assert list(prior_ref.prior_codes(llr, 1.0)) == [4, 0, 1, 0, -1, 127, -127, 127, -127, 0]
    assert list(prior_ref.prior_codes([1.0, -1.0], 2.0)) == [8, -8]
    assert prior_ref.prior_values(16, 0.75) == pytest.approx(16 / 3)

    for scale in (1 / 16, 0.75, 1.0, 2.0, 255 / 16):
        codes = np.arange(-127, 128)
        assert np.array_equal(prior_ref.prior_codes(prior_ref.prior_values(codes, scale), scale), codes)

    # the two roundings of the output unit differ from one rounding only near a half step
    rng = np.random.default_rng(SEED_CODE_ROUNDING)
    for scale in (0.75, 2.0):
        llr = rng.uniform(-40, 40, 20_000)
        codes = prior_ref.prior_codes(llr, scale)
        direct = ref.llr8(llr, scale)
        step = llr * scale * 4
        near_half = np.abs(step - np.floor(step) - 0.5) < 1 / 32
        assert np.array_equal(codes[~near_half], direct[~near_half])
        assert np.abs(codes - direct).max() <= 1
        inside = np.abs(step) < 126
        error = (prior_ref.prior_values(codes, scale) - llr) * 4 * scale
        assert np.all(error[inside] <= 0.515625) and np.all(error[inside] > -0.484375 - 1e-12)


def test_zero_priors_equal_float_references():
    rng = np.random.default_rng(SEED_ZERO_PRIORS)
    for mod, layers in [(0, 4), (1, 2), (2, 2), (3, 1)]:
        h, y, _ = detection_case(rng, 30, layers, mod, 0.2)
        llrs, decisions = ref.ml_maxlog(h, y, 0.2, mod)
        for given in (None, np.zeros(llrs.shape)):
            result = prior_ref.ml_maxlog_prior(h, y, 0.2, mod, given)
            assert np.array_equal(result.aposteriori, llrs)
            assert np.array_equal(result.extrinsic, llrs)
            assert np.array_equal(result.decisions, decisions)

    for mod in (1, 2, 3):
        nvar = 10 ** (-0.1 * (10 + 6 * mod))
        h, y, _ = detection_case(rng, 30, 4, mod, nvar)
        llrs, decisions = ref.kbest(h, y, nvar, mod, k=64)
        result = prior_ref.kbest_prior(h, y, nvar, mod, np.zeros(llrs.shape), k=64)
        assert np.array_equal(result.aposteriori, llrs)
        assert np.array_equal(result.extrinsic, llrs)
        assert np.array_equal(result.decisions, decisions)

    h, y, r, _ = irc_case(rng, 30, 1, 0.05)
    llrs, decisions = irc.whitened_ml(h, y, r, 1)
    result = prior_ref.whitened_ml_prior(h, y, r, 1, np.zeros(llrs.shape))
    assert np.array_equal(result.aposteriori, llrs)
    assert np.array_equal(result.decisions, decisions)
    llrs, decisions = irc.whitened_kbest(h, y, r, 2, k=64)
    result = prior_ref.whitened_kbest_prior(h, y, r, 2, np.zeros(llrs.shape), k=64)
    assert np.array_equal(result.aposteriori, llrs)
    assert np.array_equal(result.decisions, decisions)


def brute_force_aposteriori(h, y, nvar, mod, prior):
    """Max-log a posteriori LLRs by a loop over hypotheses, priors as (1 - 2b) L / 2 per bit."""
    points, bits = ref.constellation(mod)
    count, _, layers = h.shape
    q = bits.shape[1]
    out = np.empty((count, layers, q))
    for n in range(count):
        best = np.full((layers, q, 2), -np.inf)
        for combo in itertools.product(range(points.size), repeat=layers):
            residual = y[n] - h[n] @ points[list(combo)]
            metric = -np.vdot(residual, residual).real / nvar
            for layer, symbol in enumerate(combo):
                for b in range(q):
                    metric += (1 - 2 * bits[symbol, b]) * prior[n, layer, b] / 2
            for layer, symbol in enumerate(combo):
                for b in range(q):
                    value = bits[symbol, b]
                    best[layer, b, value] = max(best[layer, b, value], metric)
        out[n] = best[:, :, 0] - best[:, :, 1]
    return out


@pytest.mark.parametrize("layers,mod", [(2, 0), (4, 0), (2, 1)])
def test_ml_with_priors_matches_brute_force(layers, mod):
    rng = np.random.default_rng(SEED_BRUTE_FORCE + 4 * mod + layers)
    nvar = 0.5
    h, y, bits = detection_case(rng, 6, layers, mod, nvar)
    sigma, _ = prior_ref.prior_sigma(0.6)
    prior = prior_ref.gaussian_priors(rng, bits, sigma)
    prior[0] = 0.0
    prior[1, 0, 0] = 80.0
    result = prior_ref.ml_maxlog_prior(h, y, nvar, mod, prior)
    expected = brute_force_aposteriori(h, y, nvar, mod, prior)
    assert np.allclose(result.aposteriori, expected, rtol=1e-9, atol=1e-9)
    assert np.array_equal(ref.symbol_bits(result.decisions, mod), (result.aposteriori < 0).astype(np.int64))


@pytest.mark.parametrize("layers,mod", [(2, 0), (4, 0), (2, 1)])
def test_kbest_with_every_hypothesis_equals_ml(layers, mod):
    rng = np.random.default_rng(SEED_FULL_LIST + 4 * mod + layers)
    hypotheses = (1 << ref.bits_per_symbol(mod)) ** layers
    nvar = 0.3
    h, y, bits = detection_case(rng, 100, layers, mod, nvar)
    for target in prior_ref.PRIOR_MI:
        sigma, _ = prior_ref.prior_sigma(target)
        prior = prior_ref.gaussian_priors(rng, bits, sigma)
        ml = prior_ref.ml_maxlog_prior(h, y, nvar, mod, prior)
        kbest = prior_ref.kbest_prior(h, y, nvar, mod, prior, k=hypotheses)
        assert np.allclose(kbest.aposteriori, ml.aposteriori, rtol=1e-9, atol=1e-9)
        assert np.allclose(kbest.extrinsic, ml.extrinsic, rtol=1e-9, atol=1e-9)
        assert np.array_equal(kbest.decisions, ml.decisions)

    h, y, r, bits = irc_case(rng, 60, mod, 0.1)
    prior = prior_ref.gaussian_priors(rng, bits, prior_ref.prior_sigma(0.6)[0])
    ml = prior_ref.whitened_ml_prior(h, y, r, mod, prior)
    kbest = prior_ref.whitened_kbest_prior(h, y, r, mod, prior, k=(1 << ref.bits_per_symbol(mod)) ** 2)
    assert np.allclose(kbest.aposteriori, ml.aposteriori, rtol=1e-9, atol=1e-9)
    assert np.array_equal(kbest.decisions, ml.decisions)


def test_extrinsic_is_aposteriori_minus_prior():
    rng = np.random.default_rng(SEED_EXTRINSIC)
    nvar = 0.4
    h, y, bits = detection_case(rng, 40, 2, 1, nvar)
    prior = prior_ref.gaussian_priors(rng, bits, prior_ref.prior_sigma(0.6)[0])
    r = np.broadcast_to(nvar * np.eye(4), (40, 4, 4))
    results = [
        prior_ref.ml_maxlog_prior(h, y, nvar, 1, prior),
        prior_ref.kbest_prior(h, y, nvar, 1, prior, k=8),
        prior_ref.whitened_ml_prior(h, y, r, 1, prior),
        prior_ref.whitened_kbest_prior(h, y, r, 1, prior, k=8),
    ]
    for result in results:
        assert np.array_equal(result.extrinsic, result.aposteriori - prior)
        assert not np.array_equal(result.extrinsic, result.aposteriori)

    # in exhaustive max-log a bit's own prior moves its a posteriori LLR and
    # leaves its extrinsic LLR alone
    base = results[0]
    for layer, bit in [(0, 0), (1, 3)]:
        moved = prior.copy()
        moved[:, layer, bit] += 5.0
        result = prior_ref.ml_maxlog_prior(h, y, nvar, 1, moved)
        assert np.allclose(result.extrinsic[:, layer, bit], base.extrinsic[:, layer, bit], atol=1e-9)
        assert np.allclose(result.aposteriori[:, layer, bit], base.aposteriori[:, layer, bit] + 5.0, atol=1e-9)


@pytest.mark.parametrize("method,mod", [("ml", 1), ("kbest", 2)])
def test_strong_priors_set_the_decisions(method, mod):
    rng = np.random.default_rng(SEED_STRONG_PRIORS + mod)
    nvar = 10 ** 0.5
    h, y, bits = detection_case(rng, 40, 4, mod, nvar)
    sigma, achieved = prior_ref.prior_sigma(STRONG_MI)
    assert achieved > 0.999
    prior = prior_ref.gaussian_priors(rng, bits, sigma)
    assert np.array_equal(prior < 0, bits == 1)

    if method == "ml":
        plain, _ = ref.ml_maxlog(h, y, nvar, mod)
        result = prior_ref.ml_maxlog_prior(h, y, nvar, mod, prior)
    else:
        plain, _ = ref.kbest(h, y, nvar, mod, k=64)
        result = prior_ref.kbest_prior(h, y, nvar, mod, prior, k=64)
    assert ref.bit_errors(plain, bits) > 0.15 * bits.size
    assert np.array_equal(ref.symbol_bits(result.decisions, mod), bits)
    assert ref.bit_errors(result.aposteriori, bits) == 0


def test_kbest_with_priors_near_ml():
    rng = np.random.default_rng(SEED_KBEST_NEAR_ML)
    nvar = 10 ** -1.0
    h, y, bits = detection_case(rng, 200, 4, 1, nvar)
    for target in (0.3, 0.9):
        prior = prior_ref.gaussian_priors(rng, bits, prior_ref.prior_sigma(target)[0])
        ml = prior_ref.ml_maxlog_prior(h, y, nvar, 1, prior)
        kbest = prior_ref.kbest_prior(h, y, nvar, 1, prior, k=64)
        figures = prior_ref.accuracy(kbest.extrinsic, kbest.aposteriori, ml.extrinsic, ml.aposteriori, bits)
        assert figures.sign_agreement > 0.995
        assert figures.design_errors <= 1.05 * figures.reference_errors + 2
        assert figures.reference_errors < ref.bit_errors(ref.ml_maxlog(h, y, nvar, 1)[0], bits)


def test_kbest_64qam_with_priors_near_ml():
    rng = np.random.default_rng(SEED_KBEST_64QAM)
    nvar = 10 ** -1.3
    h, y, bits = detection_case(rng, 300, 2, 2, nvar)
    prior = prior_ref.gaussian_priors(rng, bits, prior_ref.prior_sigma(0.6)[0])
    ml = prior_ref.ml_maxlog_prior(h, y, nvar, 2, prior)
    kbest = prior_ref.kbest_prior(h, y, nvar, 2, prior, k=64)
    figures = prior_ref.accuracy(kbest.extrinsic, kbest.aposteriori, ml.extrinsic, ml.aposteriori, bits)
    assert figures.reference_errors > 0
    assert figures.sign_agreement > 0.995
    assert figures.design_errors <= 1.05 * figures.reference_errors + 2


def test_noise_variance_per_vector():
    rng = np.random.default_rng(SEED_NOISE_PER_VECTOR)
    nvar = np.repeat([0.1, 0.4], 10)
    h, y, bits = detection_case(rng, 20, 2, 1, 0.25)
    prior = prior_ref.gaussian_priors(rng, bits, prior_ref.prior_sigma(0.6)[0])
    for detect in (prior_ref.ml_maxlog_prior, prior_ref.kbest_prior):
        together = detect(h, y, nvar, 1, prior)
        for half in (slice(0, 10), slice(10, 20)):
            alone = detect(h[half], y[half], nvar[half][0], 1, prior[half])
            assert np.allclose(together.aposteriori[half], alone.aposteriori, rtol=1e-12, atol=1e-12)
            assert np.array_equal(together.decisions[half], alone.decisions)


def test_irc_priors_at_a_scale_other_than_one():
    rng = np.random.default_rng(SEED_IRC_SCALE)
    nvar, scale = 0.2, 0.75
    h, y, bits = detection_case(rng, 40, 2, 1, nvar)
    sigma, _ = prior_ref.prior_sigma(0.6)
    codes, values = prior_ref.quantized_priors(rng, bits, sigma, scale)
    r = np.broadcast_to(nvar * np.eye(4), (40, 4, 4))
    plain = prior_ref.ml_maxlog_prior(h, y, nvar, 1, values)
    whitened = prior_ref.whitened_ml_prior(h, y, r, 1, values)
    assert np.allclose(whitened.aposteriori, plain.aposteriori, rtol=1e-9, atol=1e-9)
    assert np.array_equal(whitened.decisions, plain.decisions)

    # one QPSK layer on four antennas: a channel LLR of -2 on b0 against a
    # prior code of +16 at scale 0.75, whitened by R = 0.8 I
    variance = 0.8
    point = 1 / np.sqrt(2)
    received = np.full((1, 4), -variance / (8 * point), dtype=np.complex128)
    channel = np.ones((1, 4, 1), dtype=np.complex128)
    one_bit = np.zeros((1, 1, 2))
    one_bit[0, 0, 0] = prior_ref.prior_values(16, scale)
    result = prior_ref.whitened_ml_prior(channel, received, variance * np.eye(4)[None], 0, one_bit)
    assert result.extrinsic[0, 0, 0] == pytest.approx(-2.0)
    assert result.aposteriori[0, 0, 0] == pytest.approx(-2.0 + 16 / 3)


def test_accuracy_helpers():
    bits = np.array([0, 1] * 50)
    reference = np.where(bits == 0, 3.0, -3.0)
    reference[:30] *= -1
    figures = prior_ref.accuracy(reference, reference, reference, reference, bits)
    assert figures.sign_agreement == 1.0
    assert (figures.design_errors, figures.reference_errors, figures.ratio) == (30, 30, 1.0)
    assert prior_ref.accuracy_failures(figures) == []

    design = reference.copy()
    design[30:39] *= -1
    design[40] = 0.0
    figures = prior_ref.accuracy(design, design, reference, reference, bits)
    assert figures.sign_agreement == pytest.approx(0.90)
    assert figures.design_errors == 40 and figures.ratio == pytest.approx(40 / 30)
    failures = prior_ref.accuracy_failures(figures)
    assert len(failures) == 2 and "sign agreement" in failures[0] and "BER ratio" in failures[1]
    assert len(prior_ref.accuracy_failures(figures, check_signs=False)) == 1

    few = prior_ref.accuracy(reference[30:], reference[30:], reference[30:], reference[30:], bits[30:])
    assert few.reference_errors == 0 and "reference errors" in prior_ref.accuracy_failures(few)[0]
    flipped = reference[30:].copy()
    flipped[:3] *= -1
    few = prior_ref.accuracy(flipped, flipped, reference[30:], reference[30:], bits[30:])
    assert (few.design_errors, few.reference_errors, few.ratio) == (3, 0, 3.0)
    assert len(prior_ref.accuracy_failures(few, check_signs=False)) == 2

    assert list(prior_ref.design_aposteriori([127, -3, 4], [-20, 3, -5])) == [107, 0, -1]
