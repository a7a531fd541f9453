"""Floating-point references for interference rejection, independent of the fixed-point whitening.

The whitened detectors take the true covariance of interference plus noise,
whiten with the inverse of its lower Cholesky factor and detect with unit
noise variance, so they are the MMSE-IRC receivers that the design approximates.
"""

import numpy as np

from model import float_ref as ref

COV_W = 16
COV_FRAC = 14
CEXP_MIN = -32
CEXP_MAX = 31
LOWER = ((1, 0), (2, 0), (2, 1), (3, 0), (3, 1), (3, 2))


def interference_channels(rng, count, inr_db, nvar, streams=2, rx=4):
    """Interference channels (count, rx, streams) whose total power per antenna is inr_db above nvar."""
    power = nvar * 10 ** (inr_db / 10) / streams
    return np.sqrt(power) * ref.rayleigh(rng, count, rx, streams)


def covariance(g, nvar):
    """G G^H + nvar I for each interference channel (count, rx, streams)."""
    g = np.asarray(g, dtype=np.complex128)
    eye = np.eye(g.shape[1])
    return np.einsum("nrs,nks->nrk", g, g.conj()) + np.asarray(nvar)[..., None, None] * eye


def interference(rng, g, vectors):
    """Received interference of unit-power complex Gaussian streams, (count, vectors, rx)."""
    shape = (g.shape[0], vectors, g.shape[2])
    symbols = (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / np.sqrt(2)
    return np.einsum("nrs,nvs->nvr", g, symbols)


def covariance_codes(r):
    """Sixteen covariance codes in the order of the covariance beats and the PRB exponent.

    The exponent puts the largest diagonal entry in [1, 2), so every entry of a
    positive semidefinite matrix fits the signed code.
    """
    r = np.asarray(r, dtype=np.complex128)
    largest = float(np.max(np.real(np.diag(r))))
    exponent = 0 if largest <= 0 else int(np.floor(np.log2(largest)))
    exponent = int(np.clip(exponent, CEXP_MIN, CEXP_MAX))
    scale = 2.0 ** (COV_FRAC - exponent)
    top = (1 << (COV_W - 1)) - 1

    def code(value):
        return int(np.clip(np.round(value * scale), -top - 1, top))

    values = [code(r[i, i].real) for i in range(4)]
    for i, j in LOWER:
        values += [code(r[i, j].real), code(r[i, j].imag)]
    return values, exponent


def covariance_value(values, exponent):
    """The Hermitian matrix that sixteen codes and an exponent stand for."""
    scale = 2.0 ** (exponent - COV_FRAC)
    r = np.diag(np.array(values[:4], dtype=np.float64) * scale).astype(np.complex128)
    for position, (i, j) in enumerate(LOWER):
        entry = complex(values[4 + 2 * position], values[5 + 2 * position]) * scale
        r[i, j] = entry
        r[j, i] = np.conj(entry)
    return r


def whiten(h, y, r):
    """L^-1 H and L^-1 y per vector, with L the lower Cholesky factor of R (n, rx, rx)."""
    factor = np.linalg.cholesky(np.asarray(r, dtype=np.complex128))
    h = np.asarray(h, dtype=np.complex128)
    y = np.asarray(y, dtype=np.complex128)
    hw = np.linalg.solve(factor, h)
    yw = np.linalg.solve(factor, y[..., None])[..., 0]
    return hw, yw


def whitened_ml(h, y, r, mod):
    """Exhaustive max-log ML after whitening, LLRs (vectors, layers, q) and decisions."""
    hw, yw = whiten(h, y, r)
    return ref.ml_maxlog(hw, yw, 1.0, mod)


def whitened_kbest(h, y, r, mod, k=64):
    """The K-best search of float_ref after whitening."""
    hw, yw = whiten(h, y, r)
    return ref.kbest(hw, yw, 1.0, mod, k=k)


# raw BER of the whitened references and of plain detection, the basis of the acceptance SNRs

STUDY_SEED = 5
STUDY_VECTORS = 3000
STUDY_GAIN = 4.0
STUDY_POINTS = ((1, range(6, 22, 2), "ml"), (2, range(12, 30, 2), "kbest"), (3, range(18, 36, 2), "kbest"))


def snr_study(vectors=STUDY_VECTORS, seed=STUDY_SEED):
    """Print, per modulation and interference level, the raw BER at each SNR of the whitened and plain detectors."""
    rng = np.random.default_rng(seed)
    for mod, snrs, method in STUDY_POINTS:
        symbols_table, _ = ref.constellation(mod)
        for inr in (10, 20, 30):
            row = []
            for snr in snrs:
                nvar = STUDY_GAIN ** 2 * 10 ** (-snr / 10)
                h = STUDY_GAIN * ref.rayleigh(rng, vectors, 4, 2)
                g = interference_channels(rng, vectors, inr, nvar)
                index, bits = ref.random_symbols(rng, vectors, 2, mod)
                y = (np.einsum("nrl,nl->nr", h, symbols_table[index]) + interference(rng, g, 1)[:, 0]
                     + ref.awgn(rng, (vectors, 4), nvar))
                r = covariance(g, np.full(vectors, nvar))
                if method == "ml":
                    whitened, _ = whitened_ml(h, y, r, mod)
                    plain, _ = ref.ml_maxlog(h, y, nvar, mod)
                else:
                    whitened, _ = whitened_kbest(h, y, r, mod)
                    plain, _ = ref.kbest(h, y, nvar, mod)
                row.append(f"{snr}:{ref.bit_errors(whitened, bits) / bits.size:.1e}/"
                           f"{ref.bit_errors(plain, bits) / bits.size:.1e}")
            print(ref.MOD_NAMES[mod], f"INR {inr} dB", " ".join(row), flush=True)


if __name__ == "__main__":
    snr_study()
