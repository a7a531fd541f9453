"""Fixed-point study of the a priori input: prior gain, reciprocal of the diagonal and threshold fraction.

Every variant runs the bit-exact search and soft output with priors (model.prior_model)
on the same R and z codes as a reference that does the prior arithmetic in floating
point: unrounded penalties, children sorted by the exact total metric, unrounded LLRs.
The rule, fixed before the first run: in every cell of modulation and prior strength,
pooled over its SNRs, at least 99.9% of the extrinsic LLR signs agree with the reference
and the a posteriori bit errors exceed the reference's by at most 1%. Each word length
is the smallest that meets the rule with the other two wide, and the three together
must meet it as well.
"""

import argparse
import json
import sys
import time
from multiprocessing import Pool
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import float_ref as ref  # noqa: E402
from model import kbest_model, nrec_model, prior_model, qr_real_model, soft_model  # noqa: E402
from model.doc_table import list_table  # noqa: E402

SEED_PRIOR_STUDY = 6100
TILES = 250
LAYERS = 4
SCALE = 16
MODS = (1, 2, 3)
# Es/N0 per receive antenna with four unit-power layers
SNR_DB = {1: (10.0, 13.0), 2: (16.0, 19.0), 3: (22.0, 25.0)}
MUTUAL_INFORMATION = (0.3, 0.6, 0.9)
SIGN_AGREEMENT_MIN = 0.999
BER_RATIO_MAX = 1.01

WIDE_GAIN = 16
WIDE_RECIP = 16
WIDE_FRAC = 6

# label, prior gain width, reciprocal width, threshold fraction
VARIANTS = (
    ("wide", WIDE_GAIN, WIDE_RECIP, WIDE_FRAC),
    ("gain 3", 3, WIDE_RECIP, WIDE_FRAC),
    ("gain 4", 4, WIDE_RECIP, WIDE_FRAC),
    ("gain 5", 5, WIDE_RECIP, WIDE_FRAC),
    ("gain 6", 6, WIDE_RECIP, WIDE_FRAC),
    ("gain 7", 7, WIDE_RECIP, WIDE_FRAC),
    ("gain 8", 8, WIDE_RECIP, WIDE_FRAC),
    ("reciprocal 1", WIDE_GAIN, 1, WIDE_FRAC),
    ("reciprocal 2", WIDE_GAIN, 2, WIDE_FRAC),
    ("reciprocal 3", WIDE_GAIN, 3, WIDE_FRAC),
    ("reciprocal 4", WIDE_GAIN, 4, WIDE_FRAC),
    ("reciprocal 6", WIDE_GAIN, 6, WIDE_FRAC),
    ("reciprocal 8", WIDE_GAIN, 8, WIDE_FRAC),
    ("fraction 0", WIDE_GAIN, WIDE_RECIP, 0),
    ("fraction 1", WIDE_GAIN, WIDE_RECIP, 1),
    ("fraction 2", WIDE_GAIN, WIDE_RECIP, 2),
    ("fraction 3", WIDE_GAIN, WIDE_RECIP, 3),
    ("gain 7, reciprocal 1, fraction 0", 7, 1, 0),
    ("gain 8, reciprocal 1, fraction 0", 8, 1, 0),
    ("gain 8, reciprocal 2, fraction 0", 8, 2, 0),
    ("gain 8, reciprocal 3, fraction 0", 8, 3, 0),
    ("gain 8, reciprocal 4, fraction 0", 8, 4, 0),
)
CHOSEN = (prior_model.PRIOR_GAIN_W, prior_model.RECIP_W, prior_model.THRESHOLD_FRAC)


HERMITE_NODES, HERMITE_WEIGHTS = np.polynomial.hermite_e.hermegauss(80)


def mutual_information(sigma):
    """Mutual information of a consistent Gaussian LLR, mean sigma^2/2 and deviation sigma, with its bit."""
    nodes, weights = HERMITE_NODES, HERMITE_WEIGHTS
    llr = sigma * sigma / 2 + sigma * nodes
    return 1.0 - float(np.sum(weights * np.logaddexp(0.0, -llr)) / np.sqrt(2 * np.pi) / np.log(2))


def prior_sigma(information):
    low, high = 1e-3, 20.0
    for _ in range(60):
        middle = (low + high) / 2
        if mutual_information(middle) < information:
            low = middle
        else:
            high = middle
    return (low + high) / 2


def prior_codes(rng, bits, information, scale=SCALE):
    """Port codes of consistent Gaussian priors on bits (..., layers, q), by LLR index l*8+b."""
    sigma = prior_sigma(information)
    sign = 1 - 2 * bits
    llr = sign * sigma * sigma / 2 + sigma * rng.standard_normal(bits.shape)
    codes = ref.llr8(llr, scale / float(1 << prior_model.SCALE_FRAC))
    out = np.zeros(bits.shape[:-2] + (soft_model.LLR_N,), dtype=np.int64)
    for layer in range(bits.shape[-2]):
        out[..., layer * soft_model.BITS_MAX:layer * soft_model.BITS_MAX + bits.shape[-1]] = codes[..., layer, :]
    return out


def codes_of(values, limit=ref.SAMPLE_MAX):
    def one(part):
        return np.clip(np.rint(part * (1 << ref.SAMPLE_FRAC)), -limit - 1, limit)
    return one(values.real) + 1j * one(values.imag)


def make_cell(rng, mod, snr_db, information, tiles):
    """Tiles of four vectors: QR codes, noise fields, transmitted bits and prior codes."""
    nvar = LAYERS / 10 ** (snr_db / 10)
    h = ref.rayleigh(rng, tiles, 4, LAYERS)
    index, bits = ref.random_symbols(rng, tiles * 4, LAYERS, mod)
    y = ref.transmit(rng, np.repeat(h, 4, axis=0), index, mod, nvar)
    r, z, perm = qr_real_model.qr_batch(codes_of(h), codes_of(y).reshape(tiles, 4, 4), LAYERS, mod)
    nvar_code = ref.nvar_code(nvar)
    priors = prior_codes(rng, bits, information).reshape(tiles, 4, soft_model.LLR_N)
    return r, z, perm, nvar_code, bits.reshape(tiles, 4, LAYERS, -1), priors


def sent_bits(bits):
    out = np.zeros(bits.shape[:-2] + (soft_model.LLR_N,), dtype=np.int64)
    for layer in range(bits.shape[-2]):
        out[..., layer * soft_model.BITS_MAX:layer * soft_model.BITS_MAX + bits.shape[-1]] = bits[..., layer, :]
    return out


def active_mask(mod):
    mask = np.zeros(soft_model.LLR_N, dtype=bool)
    for layer in range(LAYERS):
        mask[layer * soft_model.BITS_MAX:layer * soft_model.BITS_MAX + 2 * (mod + 1)] = True
    return mask


def fixed_vector(r, z, perm, mod, nrec, llrs, gain, recip_w, frac):
    prior = prior_model.vector_prior(llrs, gain, r, perm, LAYERS, mod, frac, recip_w)
    cands = kbest_model.kbest_vector(r, z, LAYERS, mod, prior=prior)
    app = soft_model.soft_vector(cands, LAYERS, mod, SCALE, nrec, 0, perm)
    internal = prior_model.internal_priors(llrs)
    return app, [soft_model.extrinsic(llr, prior) for llr, prior in zip(app, internal)], out_of_order(cands)


def out_of_order(cands):
    """True when the last level's survivors leave with a distance below the one before."""
    peds = [cands[2 * c][1] for c in range(kbest_model.K) if cands[2 * c] is not None]
    return any(later < earlier for earlier, later in zip(peds, peds[1:]))


def float_vector(r, z, perm, mod, nrec, llrs, gain):
    prior = prior_model.ExactVectorPrior(llrs, gain, r, perm, LAYERS, mod)
    cands = kbest_model.kbest_vector(r, z, LAYERS, mod, prior=prior)
    return prior_model.exact_llrs(cands, LAYERS, mod, SCALE, nrec, perm, llrs)


def run_cell(job):
    """Bit errors of the reference and of every variant, and extrinsic sign agreements, for one cell."""
    mod, snr_index, strength_index, tiles, seed, variants = job
    rng = np.random.default_rng([seed, mod, snr_index, strength_index])
    r, z, perm, nvar_code, bits, priors = make_cell(rng, mod, SNR_DB[mod][snr_index],
                                                    MUTUAL_INFORMATION[strength_index], tiles)
    nrec = nrec_model.nrec_word(nvar_code)
    exact = prior_model.exact_gain(mod, SCALE, nvar=nvar_code)
    gains = {width: prior_model.prior_gain(mod, SCALE, nvar=nvar_code, gain_w=width)
             for width in {variant[1] for variant in variants}}
    mask = active_mask(mod)
    sent = sent_bits(bits)[..., mask]
    reference_app = np.zeros(sent.shape)
    reference_ext = np.zeros(sent.shape)
    app = np.zeros((len(variants),) + sent.shape)
    ext = np.zeros((len(variants),) + sent.shape)
    unordered = [0] * len(variants)
    for t in range(tiles):
        tile_r = [[int(v) for v in row] for row in r[t]]
        for v in range(4):
            llrs = [int(x) for x in priors[t, v]]
            zv = [int(x) for x in z[t, v]]
            ref_app, ref_ext = float_vector(tile_r, zv, perm[t], mod, nrec, llrs, exact)
            reference_app[t, v] = np.asarray(ref_app)[mask]
            reference_ext[t, v] = np.asarray(ref_ext)[mask]
            for n, (_, gain_w, recip_w, frac) in enumerate(variants):
                fixed_app, fixed_ext, late = fixed_vector(tile_r, zv, perm[t], mod, nrec, llrs, gains[gain_w],
                                                          recip_w, frac)
                app[n, t, v] = np.asarray(fixed_app)[mask]
                ext[n, t, v] = np.asarray(fixed_ext)[mask]
                unordered[n] += late
    reference_errors = int(np.count_nonzero((reference_app < 0) != (sent == 1)))
    errors = [int(np.count_nonzero((app[n] < 0) != (sent == 1))) for n in range(len(variants))]
    agree = [int(np.count_nonzero((np.sign(ext[n]) == np.sign(reference_ext)) & (ext[n] != 0)))
             for n in range(len(variants))]
    return job, sent.size, reference_errors, errors, agree, unordered


def study(tiles=TILES, processes=3, seed=SEED_PRIOR_STUDY, variants=VARIANTS):
    jobs = [(mod, s, m, tiles, seed, variants)
            for mod in MODS for s in range(len(SNR_DB[mod])) for m in range(len(MUTUAL_INFORMATION))]
    with Pool(processes) as pool:
        results = pool.map(run_cell, jobs)

    # pool the SNRs of each modulation and strength
    cells = {}
    unordered = np.zeros(len(variants))
    for (mod, _, strength, *_), bits, reference_errors, errors, agree, late in results:
        cell = cells.setdefault((mod, strength), [0, 0, np.zeros(len(variants)), np.zeros(len(variants))])
        cell[0] += bits
        cell[1] += reference_errors
        cell[2] += errors
        cell[3] += agree
        unordered += late
    return cells, unordered / (len(results) * tiles * 4)


def meets_rule(bits, reference_errors, errors, agree):
    return agree / bits >= SIGN_AGREEMENT_MIN and errors <= reference_errors * BER_RATIO_MAX


def variant_table(cells, unordered, variants=VARIANTS):
    rows = []
    for n, (label, gain_w, recip_w, frac) in enumerate(variants):
        worst_agree = min(cell[3][n] / cell[0] for cell in cells.values())
        ratios = [cell[2][n] / cell[1] if cell[1] else float("inf") for cell in cells.values()]
        passed = all(meets_rule(cell[0], cell[1], cell[2][n], cell[3][n]) for cell in cells.values())
        rows.append((label, gain_w, recip_w, frac, f"{100 * worst_agree:.3f}%", f"{max(ratios):.4f}",
                     "yes" if passed else "no", f"{100 * unordered[n]:.2f}%"))
    header = ("Variant", "Gain bits", "Reciprocal bits", "Threshold fraction", "Sign agreement, worst cell",
              "BER ratio, worst cell", "Meets the rule", "Survivors out of order")
    return list_table(header, rows)


def chosen_table(cells, variants=VARIANTS):
    n = [variant[1:] for variant in variants].index(CHOSEN)
    rows = []
    for (mod, strength), (bits, reference_errors, errors, agree) in sorted(cells.items()):
        rows.append((ref.MOD_NAMES[mod], f"{MUTUAL_INFORMATION[strength]:.1f}", bits,
                     f"{reference_errors / bits:.2e}", f"{errors[n] / bits:.2e}", f"{100 * agree[n] / bits:.3f}%"))
    header = ("Modulation", "Prior information", "Bits", "BER float", "BER fixed", "Sign agreement")
    return list_table(header, rows)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--tiles", type=int, default=TILES, help="tiles of four vectors per cell and SNR")
    parser.add_argument("--processes", type=int, default=3)
    parser.add_argument("--counts", help="file for the raw counts of every cell and variant, as JSON")
    parser.add_argument("--seed", type=int, default=SEED_PRIOR_STUDY, help="first seed of every cell")
    parser.add_argument("--variants", help="labels of the variants to run, separated by semicolons, all by default")
    args = parser.parse_args()
    variants = VARIANTS
    if args.variants:
        labels = args.variants.split(";")
        variants = tuple(variant for variant in VARIANTS if variant[0] in labels)
        if len(variants) != len(labels):
            parser.error("unknown variant label")
    start = time.time()
    cells, unordered = study(args.tiles, args.processes, args.seed, variants)
    if args.counts:
        Path(args.counts).write_text(json.dumps(
            {f"{mod} {strength}": [cell[0], cell[1], cell[2].tolist(), cell[3].tolist()]
             for (mod, strength), cell in cells.items()}, indent=1))
    print(variant_table(cells, unordered, variants))
    if CHOSEN in [variant[1:] for variant in variants]:
        print()
        print(chosen_table(cells, variants))
    print()
    print(f"{len(MODS)} modulations, {args.tiles} tiles per cell and SNR, {time.time() - start:.0f} s")


if __name__ == "__main__":
    main()
