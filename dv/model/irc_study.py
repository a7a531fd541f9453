"""Fixed-point study of the interference rejection arithmetic of model.irc_model.

Prints the figures that the covariance unit chapter of the specification quotes:
the reciprocal square root, the whitening error W R W^H against 2^(2e) I by
interference level, the whitened noise level, the raw BER of floating-point ML on
the model's whitened data against floating-point whitening, and the agreement of the
IRC path with the plain path for R = nvar I through the lane model.
"""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import float_ref as ref  # noqa: E402
from model import irc_model as irc  # noqa: E402

CHANNEL_GAIN = 4.0
STUDY_SEED = 20260
INR_BANDS_DB = ((0, 10), (10, 20), (20, 30))
INTERFERER_COUNTS = (1, 2, 3)
BER_INR_DB = (10, 20, 30)
BER_SNR_DB = {1: (14, 17, 20)}
IDENTITY_MODS = (1, 2, 3)
IDENTITY_SNR_DB = {1: 15, 2: 21, 3: 27}


def random_covariance(rng, nvar, inr_db, interferers):
    """Noise plus interferers whose summed power per antenna is inr_db above the noise."""
    g = ref.rayleigh(rng, 1, 4, interferers)[0]
    power = nvar * 10 ** (inr_db / 10) / interferers
    return power * g @ g.conj().T + nvar * np.eye(4)


def random_nvar_code(rng):
    return max(int(rng.integers(1, 1 << 16)) >> int(rng.integers(0, 14)), 1)


def whitening_error(res, cov, cexp, nvar_code, load_shift, load_enable):
    loaded = irc.covariance_value(cov, cexp)
    if load_enable:
        loaded = loaded + nvar_code / (1 << irc.NVAR_FRAC) * 2.0 ** -load_shift * np.eye(4)
    w = irc.whitening_value(res.wm)
    error = w @ loaded @ w.conj().T / 2.0 ** (2 * res.e) - np.eye(4)
    exact = 2.0 ** res.e * np.linalg.inv(np.linalg.cholesky(loaded))
    step = 1 << irc.WM_FRAC
    rounded = (np.round(exact.real * step) + 1j * np.round(exact.imag * step)) / step
    floor = rounded @ loaded @ rounded.conj().T / 2.0 ** (2 * res.e) - np.eye(4)
    return np.abs(error).max(), np.abs(floor).max()


def study_rsqrt():
    worst = 0.0
    exact_count = 0
    codes = range(1 << (irc.X_W - 2), 1 << irc.X_W)
    for x in codes:
        pivot = x << (irc.ACC_FRAC - irc.X_FRAC)
        y, k = irc.rsqrt(pivot)
        ideal = (pivot / 2.0 ** irc.ACC_FRAC) ** -0.5 * 2.0 ** k * (1 << irc.RSQRT_FRAC)
        worst = max(worst, abs(y - ideal))
        exact_count += abs(y - ideal) < 0.5
    print(f"rsqrt: {len(codes)} mantissa codes, worst {worst:.3f} LSB of {irc.RSQRT_FRAC} fraction bits, "
          f"{100.0 * exact_count / len(codes):.1f}% correctly rounded")
    for power in range(-8, 9, 2):
        y, k = irc.rsqrt(1 << (irc.ACC_FRAC + power))
        if y != 1 << irc.RSQRT_FRAC or k != power // 2:
            print(f"rsqrt: power of four 2^{power} not exact: {y}, {k}")
            return False
    print("rsqrt: every power of four from 2^-8 to 2^8 exact")
    return True


def study_whitening(rng, count):
    print(f"whitening error max|W R W^H / 2^(2e) - I| over {count} covariances per row "
          f"(R as the codes give it, loaded), and the same for the exact W rounded to W's format")
    print(f"{'INR dB':>8} {'interferers':>11} {'loading':>8} {'model':>9} {'rounded W':>10} {'floored':>8}")
    worst_band = {}
    for low, high in INR_BANDS_DB:
        for interferers in INTERFERER_COUNTS:
            for load_enable, load_shift in ((0, 0), (1, 4)):
                worst = floor_worst = 0.0
                floored = 0
                for _ in range(count):
                    nvar_code = random_nvar_code(rng)
                    nvar = nvar_code / (1 << irc.NVAR_FRAC)
                    matrix = random_covariance(rng, nvar, rng.uniform(low, high), interferers)
                    cov, cexp = irc.covariance_codes(matrix)
                    res = irc.prb_whitening(cov, cexp, nvar_code, load_shift, load_enable)
                    floored += res.floored
                    error, floor = whitening_error(res, cov, cexp, nvar_code, load_shift, load_enable)
                    worst = max(worst, error)
                    floor_worst = max(floor_worst, floor)
                worst_band[high] = max(worst_band.get(high, 0.0), worst)
                loading = f"2^-{load_shift}" if load_enable else "off"
                print(f"{low:>3}-{high:<4} {interferers:>11} {loading:>8} {worst:>9.5f} {floor_worst:>10.5f} "
                      f"{floored:>8}")
    return worst_band


def study_noise_level(rng, count):
    ratios = []
    gains = []
    for _ in range(count):
        nvar_code = random_nvar_code(rng)
        nvar = nvar_code / (1 << irc.NVAR_FRAC)
        matrix = random_covariance(rng, nvar, rng.uniform(0, 30), 2)
        cov, cexp = irc.covariance_codes(matrix)
        res = irc.prb_whitening(cov, cexp, nvar_code, 0, 0)
        w = irc.whitening_value(res.wm)
        ratios.append(2.0 ** (2 * res.e) / nvar)
        gains.append(np.real(np.trace(w @ w.conj().T)) / 4 * nvar / 2.0 ** (2 * res.e))
    print(f"noise level: 2^(2e)/nvar in [{min(ratios):.3f}, {max(ratios):.3f}], "
          f"mean |W|^2 per row x nvar/2^(2e) in [{min(gains):.4f}, {max(gains):.4f}]")


def whiten_codes(wm, h_codes, y_codes):
    rows = [[(int(v.real), int(v.imag)) for v in row] for row in h_codes]
    h_white = irc.whiten_channel(wm, 0, rows)
    y_white = [irc.whiten_re(wm, 0, [(int(v.real), int(v.imag)) for v in vector]) for vector in y_codes]
    h_out = np.array([[complex(i, q) for i, q in row] for row in h_white])
    y_out = np.array([[complex(i, q) for i, q in vector] for vector in y_white])
    return h_out, y_out


def to_grid(values):
    return ref.quantize_samples(values) * (1 << ref.SAMPLE_FRAC)


def study_ber(rng, vectors_per_point):
    """Two layers of 16-QAM and two interferers: ML on the model's whitened codes against float whitening."""
    mod = 1
    points, _ = ref.constellation(mod)
    print(f"raw BER, 16-QAM, two layers, two interferers, {vectors_per_point} vectors per point, "
          f"whitened exhaustive max-log ML")
    print(f"{'INR dB':>7} {'SNR dB':>7} {'float W':>9} {'model W':>9} {'ratio':>6} {'no IRC':>8}")
    worst_ratio = 0.0
    for inr in BER_INR_DB:
        for snr in BER_SNR_DB[mod]:
            nvar = CHANNEL_GAIN ** 2 * 10 ** (-snr / 10)
            nvar_code = ref.nvar_code(nvar)
            nvar = ref.nvar_value(nvar_code)
            errors = {"float": 0, "model": 0, "plain": 0}
            total = 0
            for _ in range(vectors_per_point // 4):
                h = CHANNEL_GAIN * ref.rayleigh(rng, 1, 4, 2)[0]
                g = CHANNEL_GAIN * ref.rayleigh(rng, 1, 4, 2)[0]
                power = nvar * 10 ** (inr / 10) / 2 / CHANNEL_GAIN ** 2
                cov_matrix = power * g @ g.conj().T + nvar * np.eye(4)
                index, bits = ref.random_symbols(rng, 4, 2, mod)
                interference = np.sqrt(power) * (ref.awgn(rng, (4, 2), 2.0) / np.sqrt(2)) @ g.T
                y = points[index] @ h.T + interference + ref.awgn(rng, (4, 4), nvar)
                h_codes = to_grid(np.pad(h, ((0, 0), (0, 2))))
                y_codes = to_grid(y)
                cov, cexp = irc.covariance_codes(cov_matrix)
                res = irc.prb_whitening(cov, cexp, nvar_code, 0, 0)
                h_white, y_white = whiten_codes(res.wm, h_codes, y_codes)
                scale = 1.0 / (1 << ref.SAMPLE_FRAC)
                w_float = np.linalg.inv(np.linalg.cholesky(cov_matrix))
                h_q = h_codes[:, :2] * scale
                y_q = y_codes * scale
                cases = {
                    "float": (np.broadcast_to(w_float @ h_q, (4, 4, 2)), y_q @ w_float.T, 1.0),
                    "model": (np.broadcast_to(h_white[:, :2] * scale, (4, 4, 2)), y_white * scale,
                              2.0 ** (2 * res.e)),
                    "plain": (np.broadcast_to(h_q, (4, 4, 2)), y_q, nvar),
                }
                for name, (hh, yy, noise) in cases.items():
                    llrs, _ = ref.ml_maxlog(np.ascontiguousarray(hh), yy, noise, mod)
                    errors[name] += int(np.sum((llrs < 0).astype(int) != bits))
                total += bits.size
            ber = {name: count / total for name, count in errors.items()}
            ratio = ber["model"] / ber["float"] if ber["float"] else float("nan")
            worst_ratio = max(worst_ratio, ratio)
            print(f"{inr:>7} {snr:>7} {ber['float']:>9.5f} {ber['model']:>9.5f} {ratio:>6.2f} {ber['plain']:>8.4f}")
    return worst_ratio


def study_identity(rng, tiles_per_mod):
    """R = nvar I, loading off: port LLRs of the IRC path against the plain path, four layers."""
    from model import lane_model, nrec_model
    from model import spec_constants as spec

    scale = 1 << spec.SLV_SCALE_FRAC
    print(f"identity covariance, loading off, four layers, {tiles_per_mod} tiles per modulation, "
          f"8-bit port LLRs of the lane model")
    print(f"{'mod':>7} {'LLRs':>7} {'mean |d|':>9} {'max |d|':>8} {'|d|>1':>8} {'|d|>2':>8} {'sign flips':>11} "
          f"{'flips |plain|>=4':>17} {'equal':>7}")
    summary = {}
    for mod in IDENTITY_MODS:
        snr = IDENTITY_SNR_DB[mod]
        diffs = []
        flips = strong_flips = 0
        for _ in range(tiles_per_mod):
            nvar_code = ref.nvar_code(CHANNEL_GAIN ** 2 * 10 ** (-(snr + rng.uniform(-3, 3)) / 10))
            nvar = ref.nvar_value(nvar_code)
            h_codes = to_grid(CHANNEL_GAIN * ref.rayleigh(rng, 1)[0])
            index, _ = ref.random_symbols(rng, 4, 4, mod)
            points, _ = ref.constellation(mod)
            y = points[index] @ (h_codes / (1 << ref.SAMPLE_FRAC)).T + ref.awgn(rng, (4, 4), nvar)
            y_codes = to_grid(y)
            cov, cexp = irc.covariance_codes(nvar * np.eye(4))
            res = irc.prb_whitening(cov, cexp, nvar_code, 0, 0)
            h_white, y_white = whiten_codes(res.wm, h_codes, y_codes)
            plain = lane_model.lane_tile(h_codes, y_codes, 4, mod, scale, nrec_model.nrec_word(nvar_code), False)
            white = lane_model.lane_tile(h_white, y_white, 4, mod, scale, irc.nrec_word(res.e), False)
            bits = spec.BITS_PER_SYMBOL[mod]
            for vector in range(4):
                for position in range(4 * spec.SLV_BITS_MAX):
                    if position % spec.SLV_BITS_MAX >= bits:
                        continue
                    a = spec.llr_to_8bit(plain[vector][position])
                    b = spec.llr_to_8bit(white[vector][position])
                    diffs.append(abs(a - b))
                    if (a < 0) != (b < 0) and a != 0 and b != 0:
                        flips += 1
                        strong_flips += abs(a) >= 4
        diffs = np.array(diffs)
        summary[mod] = (int(diffs.max()), float(diffs.mean()), float(np.mean(diffs > 2)), strong_flips)
        print(f"{ref.MOD_NAMES[mod]:>7} {diffs.size:>7} {diffs.mean():>9.3f} {diffs.max():>8} "
              f"{100 * np.mean(diffs > 1):>7.2f}% "
              f"{100 * np.mean(diffs > 2):>7.2f}% {flips:>11} {strong_flips:>17} {100 * np.mean(diffs == 0):>6.1f}%")
    return summary


def study_degenerate():
    """Zero, rank-one and indefinite covariances: floored pivots and the largest W code."""
    nvar_code = 1 << 12
    cases = {
        "zero, loading off": ([0] * 16, 0, 0),
        "zero, loading 2^-2": ([0] * 16, 0, 1),
        "rank one": (None, 0, 0),
        "negative diagonal": ([-8192, 16384, 16384, 16384] + [0] * 12, 0, 0),
    }
    ones = np.ones((4, 1))
    print("degenerate covariances, nvar = 1.0")
    for name, (cov, cexp, load) in cases.items():
        if cov is None:
            cov, cexp = irc.covariance_codes(ones @ ones.T * 64.0)
        res = irc.prb_whitening(cov, cexp, nvar_code, 2, load)
        largest = max(abs(irc.signed(code, irc.WM_W)) for code in res.wm)
        print(f"  {name}: {res.floored} floored pivots, e = {res.e}, largest |W| code {largest}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--quick", action="store_true", help="a tenth of the sample, for a smoke run")
    args = parser.parse_args()
    factor = 10 if args.quick else 1
    rng = np.random.default_rng(STUDY_SEED)
    ok = study_rsqrt()
    worst_band = study_whitening(rng, 2000 // factor)
    study_noise_level(rng, 2000 // factor)
    study_degenerate()
    worst_ratio = study_ber(rng, 8000 // factor)
    identity = study_identity(rng, 200 // factor)
    print("summary: whitening error by band " +
          ", ".join(f"{high} dB {value:.4f}" for high, value in sorted(worst_band.items())) +
          f", worst BER ratio {worst_ratio:.2f}, identity worst |d| " +
          ", ".join(f"{ref.MOD_NAMES[mod]} {values[0]}" for mod, values in identity.items()))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
