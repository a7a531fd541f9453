"""Fixed-point study of the sorted QR: the bit-exact model against floating point.

Run from dv/ as `python3 -m model.fixed_point_study`. It prints an RST table of
R and Z errors and of the symbol error rate of a hard ZF-SIC detector on z, for
the hardware formats and for the variants around them.
"""

import argparse

import numpy as np

from model import qr_model
from model.doc_table import list_table

SEED_STUDY = 4190
TILES = 4000

# Es/N0 per receive antenna, chosen so that the float ZF-SIC symbol error
# rate of four layers lies near one percent
SNR_DB = {0: 22.0, 1: 29.0, 2: 35.0, 3: 41.0}
MOD_NAMES = ("QPSK", "16QAM", "64QAM", "256QAM")

# label, iterations, correction, working fraction, R width and fraction, Z width and fraction
VARIANTS = (
    ("hardware: 8 iterations and correction, R 16/7, Z 18/7", 8, True, 10, 16, 7, 18, 7),
    ("8 iterations, no correction", 8, False, 10, 16, 7, 18, 7),
    ("6 iterations and correction", 6, True, 10, 16, 7, 18, 7),
    ("10 iterations and correction", 10, True, 10, 16, 7, 18, 7),
    ("working fraction 8", 8, True, 8, 16, 7, 18, 7),
    ("R 14/5, Z 16/5", 8, True, 10, 14, 5, 16, 5),
    ("12 iterations, R 18/9, Z 20/9", 12, True, 12, 18, 9, 20, 9),
)


def make_tiles(rng, mod, count):
    """i.i.d. Rayleigh channels and four vectors of random symbols per tile, as codes."""
    h = (rng.standard_normal((count, 4, 4)) + 1j * rng.standard_normal((count, 4, 4))) / np.sqrt(2)
    levels = 2 ** (mod + 1)
    points = np.arange(-levels + 1, levels, 2)
    a = rng.choice(points, (count, 4, 4)) + 1j * rng.choice(points, (count, 4, 4))
    c = np.sqrt(qr_model.MOD_NORM_SQ[mod])
    nvar = 4 / 10 ** (SNR_DB[mod] / 10)
    noise = np.sqrt(nvar / 2) * (rng.standard_normal((count, 4, 4)) + 1j * rng.standard_normal((count, 4, 4)))
    y = np.einsum("nrl,nvl->nvr", h, a / c) + noise
    limit = 2 ** 15 - 1
    return (np.clip(np.rint(h * 128), -limit, limit), np.clip(np.rint(y * 128), -limit, limit), a)


def float_qr(h_codes, y_codes, perm, mod):
    """Float R and z = Q^T c y of the same permuted channel, diagonal made positive."""
    count = h_codes.shape[0]
    hp = np.take_along_axis(h_codes / 128, perm[:, None, :], axis=2)
    hr = np.empty((count, 8, 8))
    hr[:, 0::2, 0::2] = hp.real
    hr[:, 0::2, 1::2] = -hp.imag
    hr[:, 1::2, 0::2] = hp.imag
    hr[:, 1::2, 1::2] = hp.real
    q, r = np.linalg.qr(hr)
    signs = np.where(np.diagonal(r, axis1=1, axis2=2) < 0, -1.0, 1.0)
    r = r * signs[:, :, None]
    q = q * signs[:, None, :]
    yr = np.empty((count, 4, 8))
    yr[:, :, 0::2] = (y_codes / 128).real
    yr[:, :, 1::2] = (y_codes / 128).imag
    z = np.einsum("nrc,nvr->nvc", q, yr) * np.sqrt(qr_model.MOD_NORM_SQ[mod])
    return r, z


def zf_sic(r, z, mod):
    """Hard decisions on odd PAM levels, last real level first."""
    top = 2 ** (mod + 1) - 1
    decided = np.zeros(z.shape)
    for level in range(7, -1, -1):
        rest = np.einsum("nj,nvj->nv", r[:, level, level + 1:], decided[:, :, level + 1:])
        diag = np.maximum(r[:, level, level], 1e-9)[:, None]
        estimate = (z[:, :, level] - rest) / diag
        decided[:, :, level] = np.clip(2 * np.floor(estimate / 2) + 1, -top, top)
    return decided


def symbol_errors(decided, a, perm):
    """Symbol error rate against the sent symbols in sorted order."""
    sent = np.take_along_axis(a, perm[:, None, :], axis=2)
    wrong = (decided[:, :, 0::2] != sent.real) | (decided[:, :, 1::2] != sent.imag)
    return wrong.mean()


def study(tiles=TILES, seed=SEED_STUDY):
    rng = np.random.default_rng(seed)
    rows = []
    for mod in range(4):
        h, y, a = make_tiles(rng, mod, tiles)
        reference = None
        for label, iterations, correction, work_frac, r_w, r_frac, z_w, z_frac in VARIANTS:
            r, z, perm = qr_model.qr_batch(h, y, 4, mod, iterations=iterations, correction=correction,
                                           work_frac=work_frac, r_w=r_w, r_frac=r_frac, z_w=z_w, z_frac=z_frac)
            if reference is None:
                r_float, z_float = float_qr(h, y, perm, mod)
                ser_float = symbol_errors(zf_sic(r_float, z_float, mod), a, perm)
                reference = (r_float, z_float, ser_float)
            r_float, z_float, ser_float = reference
            r_value = r / 2.0 ** r_frac
            z_value = z / 2.0 ** z_frac
            r_error = np.sqrt(np.mean((r_value - r_float) ** 2) / np.mean(r_float ** 2))
            z_error = np.sqrt(np.mean((z_value - z_float) ** 2))
            ser = symbol_errors(zf_sic(r_value, z_value, mod), a, perm)
            rows.append((MOD_NAMES[mod], label, r_error, z_error, ser, ser_float))
    return rows


def rst_table(rows):
    header = ("Modulation", "Variant", "R error (rel. RMS)", "Z error (RMS)", "SER fixed", "SER float")
    return list_table(header, [(row[0], row[1], f"{row[2]:.4f}", f"{row[3]:.4f}", f"{row[4]:.4f}", f"{row[5]:.4f}")
                               for row in rows])


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--tiles", type=int, default=TILES)
    parser.add_argument("--seed", type=int, default=SEED_STUDY)
    args = parser.parse_args()
    print(rst_table(study(args.tiles, args.seed)))


if __name__ == "__main__":
    main()
