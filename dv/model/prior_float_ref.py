"""Floating-point references for detection with a priori LLRs, independent of the fixed-point lane.

Priors and LLRs are natural log-likelihood ratios ln(P(b=0)/P(b=1)) of shape
(vectors, layers, q) in NR bit order. A hypothesis x has the metric
-|y - Hx|^2 / nvar - penalty(x), where the penalty adds |L| for every bit of x
whose value disagrees with the sign of its prior L. This differs from the sum
of (1 - 2b) L / 2 over the bits by a constant per vector, so the max-log LLRs
are the same.
"""

from math import erfc, sqrt
from typing import NamedTuple

import numpy as np

from model import float_ref as ref
from model import irc_float_ref as irc

PRIOR_MI = (0.3, 0.6, 0.9)

# internal soft-output format and the output unit's rounding into the port format
INTERNAL_FRAC = 7
INTERNAL_MAX = 4095
PORT_SHIFT = INTERNAL_FRAC - ref.LLR_FRAC
PORT_MIN = -ref.LLR_MAX
PORT_MAX = ref.LLR_MAX

SIGMA_MAX = 60.0
J_POINTS = 4001
J_SPAN = 12.0

SIGN_AGREEMENT_MIN = 0.99
BER_RATIO_MAX = 1.25
REFERENCE_ERRORS_MIN = 20


class PriorDetection(NamedTuple):
    aposteriori: np.ndarray
    extrinsic: np.ndarray
    decisions: np.ndarray


def j_function(sigma):
    """Mutual information between a bit and its consistent Gaussian LLR of standard deviation sigma.

    The expectation over L ~ N(sigma^2 / 2, sigma^2) is a trapezoid sum over
    +-12 standard deviations, which is exact to about 1e-12 for this smooth
    integrand.
    """
    sigma = float(sigma)
    if sigma <= 0.0:
        return 0.0
    z = np.linspace(-J_SPAN, J_SPAN, J_POINTS)
    llr = sigma * sigma / 2 + sigma * z
    density = np.exp(-z * z / 2) / np.sqrt(2 * np.pi)
    loss = np.logaddexp(0.0, -llr) / np.log(2.0)
    return float(1.0 - np.trapezoid(density * loss, z))


def prior_sigma(mutual_information, tolerance=1e-10):
    """Sigma whose J function gives the target mutual information, and the information it achieves."""
    if not 0.0 < mutual_information < 1.0:
        raise ValueError("mutual information must lie strictly between 0 and 1")
    low, high = 0.0, SIGMA_MAX
    while high - low > tolerance:
        middle = (low + high) / 2
        if j_function(middle) < mutual_information:
            low = middle
        else:
            high = middle
    sigma = (low + high) / 2
    return sigma, j_function(sigma)


def gaussian_priors(rng, bits, sigma):
    """Consistent Gaussian LLRs of the bits, mean sigma^2 / 2 towards the bit's sign."""
    bits = np.asarray(bits)
    mean = sigma * sigma / 2
    return mean * (1 - 2 * bits) + sigma * rng.standard_normal(bits.shape)


def prior_codes(llr, scale):
    """Port codes of float LLRs at an LLR scale, rounded as the output unit rounds a detected LLR.

    The soft-output unit rounds LLR x scale half away from zero to the 13-bit
    internal format, and the output unit takes clamp((x + 16) >>> 5, -127, 127).
    """
    if scale <= 0:
        raise ValueError("the LLR scale must be positive")
    value = np.asarray(llr, dtype=np.float64) * scale * (1 << INTERNAL_FRAC)
    internal = np.sign(value) * np.floor(np.abs(value) + 0.5)
    internal = np.clip(internal, -INTERNAL_MAX, INTERNAL_MAX).astype(np.int64)
    half = 1 << (PORT_SHIFT - 1)
    return np.clip((internal + half) >> PORT_SHIFT, PORT_MIN, PORT_MAX)


def prior_values(codes, scale):
    """Float LLRs that port codes stand for at an LLR scale, code / (4 scale)."""
    if scale <= 0:
        raise ValueError("the LLR scale must be positive")
    return np.asarray(codes, dtype=np.float64) / ((1 << ref.LLR_FRAC) * scale)


def quantized_priors(rng, bits, sigma, scale):
    """Gaussian priors of the bits as port codes at the scale, and the float values that the codes stand for."""
    codes = prior_codes(gaussian_priors(rng, bits, sigma), scale)
    return codes, prior_values(codes, scale)


def _normal_cdf(x):
    return 0.5 * erfc(-x / sqrt(2.0))


def code_probabilities(sigma, scale):
    """Probabilities of the port codes -127 to 127 of a consistent Gaussian prior, given b=0 and given b=1.

    Code c holds the LLRs from (32c - 16.5) / (128 scale) up to the next
    code's edge, and codes -127 and 127 take the tails.
    """
    edges = (32.0 * np.arange(PORT_MIN + 1, PORT_MAX + 1) - 16.5) / ((1 << INTERNAL_FRAC) * scale)
    mean = sigma * sigma / 2
    given = []
    for sign in (1.0, -1.0):
        cdf = np.array([_normal_cdf((edge - sign * mean) / sigma) for edge in edges])
        given.append(np.diff(np.concatenate([[0.0], cdf, [1.0]])))
    return given[0], given[1]


def quantized_mutual_information(sigma, scale):
    """Mutual information between a bit and the port code of its consistent Gaussian prior."""
    given = code_probabilities(sigma, scale)
    total = (given[0] + given[1]) / 2
    mutual = 0.0
    for probability in given:
        used = probability > 0
        mutual += 0.5 * np.sum(probability[used] * np.log2(probability[used] / total[used]))
    return float(mutual)


def _prior_array(prior, shape):
    if prior is None:
        return np.zeros(shape)
    prior = np.asarray(prior, dtype=np.float64)
    if prior.shape != shape:
        raise ValueError(f"priors of shape {prior.shape}, expected {shape}")
    return prior


def symbol_penalties(prior, mod):
    """Penalty of every constellation point per vector and layer, (vectors, layers, points)."""
    _, bits = ref.constellation(mod)
    signs = 1 - 2 * bits
    return np.maximum(0.0, -signs * prior[:, :, None, :]).sum(axis=-1)


def ml_maxlog_prior(h, y, nvar, mod, prior=None, chunk=16):
    """Exhaustive max-log ML with priors over every symbol combination.

    Each hypothesis takes |y - Hx|^2 + nvar x penalty, so that with zero priors
    every distance, minimum and LLR is that of float_ref.ml_maxlog bit for bit.
    Returns a posteriori and extrinsic LLRs (vectors, layers, q) and the symbol
    indices (vectors, layers) of the best hypothesis.
    """
    h = np.asarray(h, dtype=np.complex128)
    y = np.asarray(y, dtype=np.complex128)
    count, _, layers = h.shape
    q = ref.bits_per_symbol(mod)
    prior = _prior_array(prior, (count, layers, q))
    points, _ = ref.constellation(mod)
    size = points.size
    grid = np.stack(np.meshgrid(*([np.arange(size)] * layers), indexing="ij"), axis=-1).reshape(-1, layers)
    candidates = points[grid]
    nvar = np.broadcast_to(np.asarray(nvar, dtype=np.float64), (count,))
    penalties = symbol_penalties(prior, mod)
    layer_index = np.arange(layers)

    aposteriori = np.empty((count, layers, q))
    decisions = np.empty((count, layers), dtype=np.int64)
    for start in range(0, count, chunk):
        stop = min(start + chunk, count)
        gram = np.einsum("nrk,nrl->nkl", h[start:stop].conj(), h[start:stop])
        matched = np.einsum("nrk,nr->nk", h[start:stop].conj(), y[start:stop])
        energy = np.einsum("nr,nr->n", y[start:stop].conj(), y[start:stop]).real

        quad = np.einsum("ck,nkl,cl->nc", candidates.conj(), gram, candidates, optimize=True).real
        cross = np.einsum("ck,nk->nc", candidates.conj(), matched).real
        distance = energy[:, None] - 2 * cross + quad

        penalty = penalties[start:stop][:, layer_index, grid].sum(axis=-1)
        metric = (distance + nvar[start:stop, None] * penalty).reshape((stop - start,) + (size,) * layers)

        best = metric.reshape(stop - start, -1).argmin(axis=1)
        decisions[start:stop] = grid[best]
        for layer in range(layers):
            others = tuple(axis + 1 for axis in range(layers) if axis != layer)
            per_symbol = metric.min(axis=others) if others else metric
            aposteriori[start:stop, layer] = ref._bit_llrs(per_symbol, mod, nvar[start:stop])
    return PriorDetection(aposteriori, aposteriori - prior, decisions)


def _column_penalties(prior, mod):
    """Penalty of every PAM value (ascending, as pam_table) per real column, (vectors, 2 layers, values).

    Column 2p is the in-phase part of layer p and carries its even NR bits,
    column 2p+1 the quadrature part and its odd bits.
    """
    _, patterns = ref.pam_table(mod)
    signs = 1 - 2 * patterns
    count, layers, _ = prior.shape
    columns = np.empty((count, 2 * layers, patterns.shape[0]))
    for part in range(2):
        columns[:, part::2] = np.maximum(0.0, -signs * prior[:, :, None, part::2]).sum(axis=-1)
    return columns


def kbest_prior(h, y, nvar, mod, prior=None, k=64):
    """Real-valued K-best search with priors, the search of float_ref.kbest ranked by total metric.

    A child's metric is its parent's plus its squared residual plus nvar times
    its level's penalty. The last level keeps every child, and a bit with no
    counter-hypothesis in the list takes the best metric plus
    float_ref.MISSING_DISTANCE, as in float_ref.kbest. Returns a posteriori
    and extrinsic LLRs (vectors, layers, q) and the best path's symbol indices.
    """
    h = np.asarray(h, dtype=np.complex128)
    count, _, layers = h.shape
    prior = _prior_array(prior, (count, layers, ref.bits_per_symbol(mod)))
    nvar = np.broadcast_to(np.asarray(nvar, dtype=np.float64), (count,))
    penalties = nvar[:, None, None] * _column_penalties(prior, mod)
    aposteriori, decisions = ref.kbest(h, y, nvar, mod, k=k, penalties=penalties)
    return PriorDetection(aposteriori, aposteriori - prior, decisions)


def whitened_ml_prior(h, y, r, mod, prior=None):
    """Exhaustive max-log ML with priors after whitening by the covariance R, unit noise variance."""
    hw, yw = irc.whiten(h, y, r)
    return ml_maxlog_prior(hw, yw, 1.0, mod, prior)


def whitened_kbest_prior(h, y, r, mod, prior=None, k=64):
    """The K-best search with priors after whitening by the covariance R, unit noise variance."""
    hw, yw = irc.whiten(h, y, r)
    return kbest_prior(hw, yw, 1.0, mod, prior, k=k)


def design_aposteriori(extrinsic_codes, prior_codes_in):
    """The design's a posteriori LLRs in port units, its extrinsic codes plus the prior codes it was given.

    The port carries extrinsic LLRs only, so a decision of the design is the
    sign of this sum, and a zero sum counts as an error.
    """
    return np.asarray(extrinsic_codes, dtype=np.int64) + np.asarray(prior_codes_in, dtype=np.int64)


class Accuracy(NamedTuple):
    sign_agreement: float
    design_errors: int
    reference_errors: int
    ratio: float
    bits: int


def accuracy(design_extrinsic, design_post, reference_extrinsic, reference_post, bits):
    """Extrinsic sign agreement with the reference, and a posteriori bit errors of both and their ratio.

    Zero LLRs count as misses and as errors, and the ratio divides by at least
    one reference error, as in the other acceptance tests.
    """
    agreement = ref.sign_agreement(np.ravel(design_extrinsic), np.ravel(reference_extrinsic))
    design_errors = ref.bit_errors(np.ravel(design_post), np.ravel(bits))
    reference_errors = ref.bit_errors(np.ravel(reference_post), np.ravel(bits))
    return Accuracy(agreement, design_errors, reference_errors, design_errors / max(reference_errors, 1),
                    int(np.size(bits)))


def accuracy_failures(figures, check_signs=True):
    """Failure texts of one acceptance point, empty when it passes."""
    failures = []
    if check_signs and figures.sign_agreement < SIGN_AGREEMENT_MIN:
        failures.append(f"extrinsic sign agreement {figures.sign_agreement:.4f}")
    if figures.design_errors > BER_RATIO_MAX * figures.reference_errors:
        failures.append(f"BER ratio {figures.ratio:.3f} ({figures.design_errors} against "
                        f"{figures.reference_errors} errors)")
    if figures.reference_errors < REFERENCE_ERRORS_MIN:
        failures.append(f"only {figures.reference_errors} reference errors, the ratio means little")
    return failures


# raw BER of the a posteriori decisions of the references, the basis of the acceptance SNRs

STUDY_SEED = 6
STUDY_VECTORS = 1000
STUDY_SCALE = 2.0
STUDY_POINTS = ((1, (3, 6, 9, 12, 15), "ml"), (2, (10, 13, 16, 19, 22), "kbest"), (3, (16, 19, 22, 25, 28), "kbest"))


def snr_study(vectors=STUDY_VECTORS, seed=STUDY_SEED):
    """Print, per modulation and SNR, the raw BER without priors and with quantized priors of each strength."""
    rng = np.random.default_rng(seed)
    sigmas = [prior_sigma(target)[0] for target in PRIOR_MI]
    for mod, snrs, method in STUDY_POINTS:
        for snr in snrs:
            nvar = 10 ** (-snr / 10)
            h = ref.rayleigh(rng, vectors)
            index, bits = ref.random_symbols(rng, vectors, 4, mod)
            y = ref.transmit(rng, h, index, mod, nvar)
            row = []
            for sigma in [None] + sigmas:
                values = None if sigma is None else quantized_priors(rng, bits, sigma, STUDY_SCALE)[1]
                if method == "ml":
                    result = ml_maxlog_prior(h, y, nvar, mod, values)
                else:
                    result = kbest_prior(h, y, nvar, mod, values, k=64)
                row.append(f"{ref.bit_errors(result.aposteriori, bits) / bits.size:.1e}")
            print(ref.MOD_NAMES[mod], f"{snr} dB", "none/" + "/".join(f"{target}" for target in PRIOR_MI) + ":",
                  " ".join(row), flush=True)


if __name__ == "__main__":
    snr_study()
