"""Raw BER of interference rejection at the acceptance misses, split into whitening and search.

Run as `python3 dv/model/irc_accuracy_study.py` (6 to 11 minutes of wall time on three
processes). The vectors are drawn as the accuracy part of dv/tests/top/test_accept_irc.py
draws them, from its seeds, and the draw is repeated ten times from the same generator,
so the first tenth of every point is the acceptance sample. The four ways of detecting
them are in WAY_LABEL and the covariance unit chapter, section Accuracy study.
"""

import argparse
import multiprocessing
import os
import sys
import time
from dataclasses import dataclass
from pathlib import Path

os.environ.setdefault("OMP_NUM_THREADS", "1")
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import numpy as np  # noqa: E402
from scipy import stats  # noqa: E402

from model import float_ref as ref  # noqa: E402
from model import irc_float_ref as irc_ref  # noqa: E402
from model import irc_model as irc  # noqa: E402
from model import lane_model  # noqa: E402
from model import ordering_study as ordering  # noqa: E402
from model import spec_constants as spec  # noqa: E402
from model.doc_table import list_table  # noqa: E402

# the seeds of test_accept_irc.py
SEED_IRC_64QAM = 4702
SEED_IRC_256QAM = 4703
SEEDS = {spec.SLV_MOD_QAM64: SEED_IRC_64QAM, spec.SLV_MOD_QAM256: SEED_IRC_256QAM}
SEED_BOOTSTRAP = 4790

# the accuracy allocations of test_accept_irc.py
CHANNEL_GAIN = 4.0
BACKGROUND_NVAR = 0.05
PRB_PER_POINT = 28
SYMBOLS = 6
LAYERS = 2
INR_DB = (10, 20, 30)
SNR_DB = {
    spec.SLV_MOD_QAM64: {10: (16, 21, 24), 20: (18, 22, 26), 30: (18, 24, 27)},
    spec.SLV_MOD_QAM256: {10: (22, 27, 30), 20: (24, 28, 32), 30: (24, 30, 33)},
}
LLR_SCALE = 2 << spec.SLV_SCALE_FRAC
LOAD_SHIFT = 0
LOAD_ENABLE = False
VECTORS = spec.SLV_TILE_VEC
TILES_PER_PRB = spec.SLV_TILES_PER_PRB
VECTORS_PER_PRB = TILES_PER_PRB * SYMBOLS * VECTORS

REPEATS = 10
BER_RATIO_MAX = 1.25
REFERENCE_K = 64
LANE_K = spec.SLV_K
PROCESSES = 3
TASK_PRBS = 14
BOOTSTRAP_DRAWS = 4000
FLOAT_CHUNK = 4096
MOD_LABEL = {spec.SLV_MOD_QAM64: "64-QAM", spec.SLV_MOD_QAM256: "256-QAM"}
WAYS = ("fixed", "float_w", "float_k10", "float_k64")
WAY_LABEL = {
    "fixed": "1 lane, fixed-point W",
    "float_w": "2 lane, float W",
    "float_k10": "3 float K=10",
    "float_k64": "4 float K=64",
}

# formats of model.irc_model that --formats may change in the study's own processes
FORMAT_NAMES = ("WM_W", "WM_FRAC", "L_W", "L_FRAC", "L_WINDOW_W", "L_WINDOW_FRAC", "V_W", "V_FRAC", "V_WINDOW_W",
                "V_WINDOW_FRAC", "ACC_FRAC")


@dataclass(frozen=True)
class Point:
    mod: int
    inr: int
    snr: int
    role: str

    @property
    def label(self):
        return f"{MOD_LABEL[self.mod]}, interference {self.inr} dB, {self.snr} dB"


# the two misses, the 20 dB allocation moved to the same SNR, and the 20 dB acceptance points below them
POINTS = (
    Point(spec.SLV_MOD_QAM64, 30, 27, "miss"),
    Point(spec.SLV_MOD_QAM64, 20, 27, "control"),
    Point(spec.SLV_MOD_QAM64, 20, 26, "acceptance"),
    Point(spec.SLV_MOD_QAM256, 30, 33, "miss"),
    Point(spec.SLV_MOD_QAM256, 20, 33, "control"),
    Point(spec.SLV_MOD_QAM256, 20, 32, "acceptance"),
)


# vectors

def snr_table(point):
    """The test's SNRs, with the highest SNR of the point's interference level moved to the point's.

    The draws do not depend on the SNRs, so a moved point sees the channels, symbols,
    noise and interference of the acceptance point that it replaces, scaled.
    """
    table = {inr: list(snrs) for inr, snrs in SNR_DB[point.mod].items()}
    if point.snr not in table[point.inr]:
        table[point.inr][-1] = point.snr
    return table


def generate(mod, seed, table, repeats):
    """Every accuracy allocation of the test, drawn `repeats` times in a row.

    Returns, per allocation in the test's order, a dict of its SNR, interference
    level, noise variance code and arrays indexed by PRB (repeat-major):
    cov (16 codes), cexp, r (true covariance), h (tiles, rx, layers of the
    quantized channel), y (tiles, symbols, vectors, rx of the quantized samples)
    and bits (tiles, symbols, vectors, layers, q).
    """
    rng = np.random.default_rng(seed)
    points = [(inr, snr) for inr in INR_DB for snr in table[inr]]
    nvar_codes = [ref.nvar_code(CHANNEL_GAIN ** 2 * 10 ** (-snr / 10)) for _, snr in points]
    nvars = [ref.nvar_value(code) for code in nvar_codes]
    constellation, _ = ref.constellation(mod)
    q = spec.BITS_PER_SYMBOL[mod]
    tiles = PRB_PER_POINT * TILES_PER_PRB
    count = repeats * PRB_PER_POINT
    out = []
    for (inr, snr), code in zip(points, nvar_codes):
        out.append({
            "inr": inr, "snr": snr, "nvar_code": code,
            "cov": np.zeros((count, irc.VALUES), dtype=np.int64),
            "cexp": np.zeros(count, dtype=np.int64),
            "r": np.zeros((count, 4, 4), dtype=np.complex128),
            "h": np.zeros((count, TILES_PER_PRB, 4, 4), dtype=np.complex128),
            "y": np.zeros((count, TILES_PER_PRB, SYMBOLS, VECTORS, 4), dtype=np.complex128),
            "bits": np.zeros((count, TILES_PER_PRB, SYMBOLS, VECTORS, LAYERS, q), dtype=np.int64),
        })

    for repeat in range(repeats):
        prbs = slice(repeat * PRB_PER_POINT, (repeat + 1) * PRB_PER_POINT)

        # channels, interference channels and covariances, as the traffic's constructor draws them
        channels = [ref.quantize_samples(CHANNEL_GAIN * ref.rayleigh(rng, tiles)) for _ in points]
        interferers = []
        for index, (inr, _) in enumerate(points):
            g = irc_ref.interference_channels(rng, PRB_PER_POINT, inr, nvars[index])
            interferers.append(g)
            covariances = irc_ref.covariance(g, np.full(PRB_PER_POINT, nvars[index]))
            alloc = out[index]
            alloc["r"][prbs] = covariances
            for prb, matrix in enumerate(covariances):
                codes, exponent = irc_ref.covariance_codes(matrix)
                alloc["cov"][repeat * PRB_PER_POINT + prb] = codes
                alloc["cexp"][repeat * PRB_PER_POINT + prb] = exponent
            alloc["h"][prbs] = channels[index].reshape(PRB_PER_POINT, TILES_PER_PRB, 4, 4)

        for symbol in range(SYMBOLS):
            # desired layers and noise on the whole band, quantized
            y = CHANNEL_GAIN * ref.awgn(rng, (spec.SLV_NUM_SC, spec.SLV_NUM_ANT), BACKGROUND_NVAR)
            placed = []
            for index in range(len(points)):
                for offset, h in enumerate(channels[index]):
                    tile = index * tiles + offset
                    symbols, bits = ref.random_symbols(rng, VECTORS, LAYERS, mod)
                    clean = constellation[symbols] @ h[:, :LAYERS].T
                    noise = ref.awgn(rng, clean.shape, nvars[index])
                    y[VECTORS * tile:VECTORS * tile + VECTORS] = clean + noise
                    placed.append((index, offset, tile, bits))
            y = ref.quantize_samples(y)

            # interference of each tile's PRB, then the second quantization
            received = y.copy()
            for index, offset, tile, _ in placed:
                prb = offset // TILES_PER_PRB
                g = interferers[index][prb:prb + 1]
                received[VECTORS * tile:VECTORS * tile + VECTORS] += irc_ref.interference(rng, g, VECTORS)[0]
            received = ref.quantize_samples(received)

            for index, offset, tile, bits in placed:
                prb, within = divmod(offset, TILES_PER_PRB)
                alloc = out[index]
                row = repeat * PRB_PER_POINT + prb
                alloc["y"][row, within, symbol] = received[VECTORS * tile:VECTORS * tile + VECTORS]
                alloc["bits"][row, within, symbol] = bits.reshape(VECTORS, LAYERS, q)
    return out


# lane ways, one PRB at a time

def apply_formats(formats):
    for name, value in formats.items():
        setattr(irc, name, value)


def to_complex(pairs):
    return np.array([[complex(i, q) for i, q in row] for row in pairs])


def float_whitening(cov, cexp, e, codes):
    """2^e L^-1 of the coded covariance times the columns of `codes`, rounded half up and saturated."""
    # loading is off, as in the acceptance test, so the loaded covariance is the coded one
    loaded = irc.covariance_value(cov, cexp)
    w = 2.0 ** e * np.linalg.inv(np.linalg.cholesky(loaded))
    product = w @ codes
    top = (1 << (irc.SAMPLE_W - 1)) - 1

    def rounded(part):
        return np.clip(np.floor(part + 0.5), -top - 1, top)
    return rounded(product.real) + 1j * rounded(product.imag)


def lane_llr_errors(h_white, y_white, e, mod, bits):
    """Bit errors and zero LLRs of the lane model's 8-bit LLR signs on one tile of one symbol,
    and the bit errors of the signs of its internal LLRs ahead of the rounding to 8 bits."""
    q = spec.BITS_PER_SYMBOL[mod]
    vectors = lane_model.lane_tile(h_white, y_white, LAYERS, mod, LLR_SCALE, irc.nrec_word(e), 0)
    internal = np.array([[vector[layer * spec.SLV_BITS_MAX + b] for layer in range(LAYERS) for b in range(q)]
                         for vector in vectors])
    llrs = np.array([[spec.llr_to_8bit(int(value)) for value in row] for row in internal])
    sent = bits.reshape(VECTORS, -1)
    return ref.bit_errors(llrs, sent), int((llrs == 0).sum()), ref.bit_errors(internal, sent)


def lane_task(task):
    """Per PRB: errors and zero LLRs of the lane on the fixed-point whitening and on the float whitening."""
    mod, nvar_code, cov, cexp, h, y, bits, formats = task
    apply_formats(formats)
    scale = 1 << ref.SAMPLE_FRAC
    out = []
    for prb in range(len(cov)):
        codes = [int(c) for c in cov[prb]]
        exponent = int(cexp[prb])
        fixed = irc.prb_whitening(codes, exponent, nvar_code, LOAD_SHIFT, LOAD_ENABLE)
        e = fixed.e
        wm = fixed.wm
        counts = [0] * 6
        for tile in range(TILES_PER_PRB):
            h_codes = np.rint(h[prb, tile] * scale)
            rows = [[(int(v.real), int(v.imag)) for v in row] for row in h_codes]
            h_fixed = to_complex(irc.whiten_channel(wm, e, rows))
            h_float = float_whitening(codes, exponent, e, h_codes)
            for symbol in range(SYMBOLS):
                y_codes = np.rint(y[prb, tile, symbol] * scale)
                y_fixed = to_complex([irc.whiten_re(wm, e, [(int(v.real), int(v.imag)) for v in vector])
                                      for vector in y_codes])
                y_float = float_whitening(codes, exponent, e, y_codes.T).T
                sent = bits[prb, tile, symbol]
                for position, (h_white, y_white) in enumerate(((h_fixed, y_fixed), (h_float, y_float))):
                    for field, value in enumerate(lane_llr_errors(h_white, y_white, e, mod, sent)):
                        counts[3 * position + field] += value
        out.append(counts)
    return out


def start_lane_ways(alloc, mod, pool, formats):
    count = len(alloc["cov"])
    tasks = []
    for low in range(0, count, TASK_PRBS):
        part = slice(low, low + TASK_PRBS)
        tasks.append((mod, alloc["nvar_code"], alloc["cov"][part], alloc["cexp"][part], alloc["h"][part],
                      alloc["y"][part], alloc["bits"][part], formats))
    return pool.map_async(lane_task, tasks)


def lane_ways(pending):
    counts = np.array([row for rows in pending.get() for row in rows])
    names = ("fixed", "fixed_zeros", "fixed_internal", "float_w", "float_w_zeros", "float_w_internal")
    return {name: counts[:, position] for position, name in enumerate(names)}


# float ways, every vector of a point at once

def vectors_of(alloc):
    count = len(alloc["cov"])
    shape = (count, TILES_PER_PRB, SYMBOLS, VECTORS)
    h = np.broadcast_to(alloc["h"][:, :, None, None, :, :LAYERS], shape + (4, LAYERS)).reshape(-1, 4, LAYERS)
    r = np.broadcast_to(alloc["r"][:, None, None, None], shape + (4, 4)).reshape(-1, 4, 4)
    y = alloc["y"].reshape(-1, 4)
    bits = alloc["bits"].reshape(-1, LAYERS, alloc["bits"].shape[-1])
    return h, y, r, bits


def per_prb(per_vector):
    return per_vector.reshape(-1, VECTORS_PER_PRB).sum(axis=1)


def llr_errors_per_vector(llrs, bits):
    wrong = ~(((llrs > 0) & (bits == 0)) | ((llrs < 0) & (bits == 1)))
    return wrong.reshape(len(bits), -1).sum(axis=1)


def path_errors_per_vector(values, perm, bits, mod):
    original = np.empty_like(values)
    np.put_along_axis(original, perm, values, axis=1)
    decided = ordering.pam_bits(original, mod)
    wrong = (decided[:, 0::2] != bits[:, :, 0::2]).sum(axis=(1, 2)) + (decided[:, 1::2] != bits[:, :, 1::2]).sum(
        axis=(1, 2))
    return wrong


def lane_search_errors(hw, yw, bits, mod):
    hr, _ = ref.real_model(hw, yw, mod)
    values, _, perm = ordering.search(hw, yw, mod, perm=ordering.real_sqrd_perm(hr), k=LANE_K)
    return path_errors_per_vector(values, perm, bits, mod)


def float_ways(alloc, mod):
    """Ways 3 and 4 on the true covariance, and way 3 on the coded covariance that the lane ways whiten with."""
    h, y, r, bits = vectors_of(alloc)
    coded = np.array([irc.covariance_value([int(c) for c in codes], int(exponent))
                      for codes, exponent in zip(alloc["cov"], alloc["cexp"])])
    coded = np.broadcast_to(coded[:, None], (len(coded), VECTORS_PER_PRB, 4, 4)).reshape(-1, 4, 4)
    errors = {"float_k10": [], "float_k64": [], "float_k10_coded": []}
    for low in range(0, len(h), FLOAT_CHUNK):
        part = slice(low, low + FLOAT_CHUNK)
        hw, yw = irc_ref.whiten(h[part], y[part], r[part])
        errors["float_k10"].append(lane_search_errors(hw, yw, bits[part], mod))
        llrs, _ = ref.kbest(hw, yw, 1.0, mod, k=REFERENCE_K)
        errors["float_k64"].append(llr_errors_per_vector(llrs, bits[part]))
        hw, yw = irc_ref.whiten(h[part], y[part], coded[part])
        errors["float_k10_coded"].append(lane_search_errors(hw, yw, bits[part], mod))
    return {key: per_prb(np.concatenate(value)) for key, value in errors.items()}


# spread

def count_interval(numerator, denominator):
    """95% interval of a ratio of two independent Poisson counts, exact conditional binomial."""
    if numerator == 0 or denominator == 0:
        return float("nan"), float("nan")
    low = stats.beta.ppf(0.025, numerator, denominator + 1)
    high = stats.beta.ppf(0.975, numerator + 1, denominator)
    return low / (1 - low), high / (1 - high)


def bootstrap_interval(numerator, denominator, rng):
    """95% percentile interval of sum(numerator) / sum(denominator) over PRBs drawn with replacement.

    Both ways are drawn on the same PRBs, so the interval holds the pairing of the
    ways and the bursts of errors within a PRB.
    """
    draws = rng.integers(0, len(numerator), size=(BOOTSTRAP_DRAWS, len(numerator)))
    ratios = numerator[draws].sum(axis=1) / np.maximum(denominator[draws].sum(axis=1), 1)
    return tuple(np.percentile(ratios, (2.5, 97.5)))


def summary(counts, prbs=None):
    rng = np.random.default_rng(SEED_BOOTSTRAP)
    chosen = {key: value if prbs is None else value[prbs] for key, value in counts.items()}
    totals = {key: int(value.sum()) for key, value in chosen.items()}
    reference = totals["float_k64"]
    result = {"totals": totals, "vectors": len(chosen["float_k64"]) * VECTORS_PER_PRB, "ratios": {}}
    for way in WAYS[:3]:
        ratio = totals[way] / max(reference, 1)
        result["ratios"][way] = (ratio, count_interval(totals[way], reference),
                                 bootstrap_interval(chosen[way], chosen["float_k64"], rng))
    draws = len(chosen["fixed"]) // PRB_PER_POINT
    fixed = chosen["fixed"].reshape(draws, PRB_PER_POINT).sum(axis=1)
    reference_draws = chosen["float_k64"].reshape(draws, PRB_PER_POINT).sum(axis=1)
    result["draws"] = fixed / np.maximum(reference_draws, 1)
    for name, numerator, denominator in (("whitening", "fixed", "float_w"),
                                         ("coding", "float_k10_coded", "float_k10")):
        ratio = totals[numerator] / max(totals[denominator], 1)
        result[name] = (ratio, count_interval(totals[numerator], totals[denominator]),
                        bootstrap_interval(chosen[numerator], chosen[denominator], rng))
    return result


def interval_text(interval):
    return f"{interval[0]:.2f} to {interval[1]:.2f}"


def print_summary(point, result, title):
    totals = result["totals"]
    print(f"# {point.label} ({point.role}), {title}, {result['vectors']} vectors")
    print(f"#   reference K=64: {totals['float_k64']} errors")
    for way in WAYS[:3]:
        ratio, counted, booted = result["ratios"][way]
        print(f"#   {WAY_LABEL[way]}: {totals[way]} errors, ratio {ratio:.3f}, "
              f"counts {interval_text(counted)}, bootstrap {interval_text(booted)}")
    ratio, counted, booted = result["whitening"]
    print(f"#   fixed-point W against float W: {ratio:.3f}, counts {interval_text(counted)}, "
          f"bootstrap {interval_text(booted)}")
    over = int((result["draws"] > BER_RATIO_MAX).sum())
    print(f"#   1 against 4 in each draw of the acceptance size: "
          + ", ".join(f"{value:.2f}" for value in result["draws"]) + f" ({over} over {BER_RATIO_MAX})")
    reference = max(totals["float_k64"], 1)
    ratio, _, booted = result["coding"]
    print(f"#   3 on the coded covariance: {totals['float_k10_coded']} errors, "
          f"ratio {totals['float_k10_coded'] / reference:.3f}, against 3 {ratio:.3f}, bootstrap {interval_text(booted)}")
    for way in ("fixed", "float_w"):
        print(f"#   {WAY_LABEL[way]}: {totals[way + '_zeros']} zero LLRs, {totals[way + '_internal']} errors "
              f"by the internal LLR signs, ratio {totals[way + '_internal'] / reference:.3f}", flush=True)


def rst_rows(rows):
    header = ["Point", "Vectors", "4 float K=64", "1 lane, fixed-point W", "2 lane, float W", "3 float K=10",
              "1 against 2"]
    body = []
    for point, result in rows:
        totals = result["totals"]
        cells = [point.label, f"{result['vectors']:,}", f"{totals['float_k64']:,}"]
        for way in WAYS[:3]:
            ratio, counted, _ = result["ratios"][way]
            cells.append(f"{totals[way]:,} ({ratio:.2f}, {interval_text(counted)})")
        ratio, _, booted = result["whitening"]
        cells.append(f"{ratio:.3f} ({interval_text(booted)})")
        body.append(cells)
    return header, body


def rst_diagnostic_rows(rows):
    header = ["Point", "3 on the coded covariance", "Coded against true covariance", "Zero LLRs of 1",
              "1 by the internal LLR signs", "2 by the internal LLR signs"]
    body = []
    for point, result in rows:
        totals = result["totals"]
        reference = max(totals["float_k64"], 1)
        ratio, _, booted = result["coding"]
        cells = [point.label, f"{totals['float_k10_coded']:,} ({totals['float_k10_coded'] / reference:.2f})",
                 f"{ratio:.3f} ({interval_text(booted)})"]
        for key in ("fixed_zeros", "fixed_internal", "float_w_internal"):
            cells.append(f"{totals[key]:,}" if key.endswith("zeros") else
                         f"{totals[key]:,} ({totals[key] / reference:.2f})")
        body.append(cells)
    return header, body


def parse_formats(text):
    formats = {}
    for item in filter(None, (text or "").split(",")):
        name, value = item.split("=")
        if name not in FORMAT_NAMES:
            raise SystemExit(f"--formats: {name} is not one of {', '.join(FORMAT_NAMES)}")
        formats[name] = int(value)
    return formats


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--repeats", type=int, default=REPEATS, help="draws of the acceptance sample per point")
    parser.add_argument("--points", default="all", help="miss, control, acceptance or all")
    parser.add_argument("--processes", type=int, default=PROCESSES, help="processes of the lane ways")
    parser.add_argument("--formats", help="NAME=VALUE,... formats of model.irc_model changed for this run only")
    args = parser.parse_args()
    formats = parse_formats(args.formats)
    apply_formats(formats)
    roles = ("miss", "control", "acceptance") if args.points == "all" else tuple(args.points.split(","))
    points = [point for point in POINTS if point.role in roles]
    if not points:
        raise SystemExit(f"--points {args.points}: no such points")
    if formats:
        print(f"# formats changed for this run: {formats}")

    start = time.time()
    rows = []
    first_tenth = []
    pool = multiprocessing.get_context("spawn").Pool(args.processes)
    try:
        for point in points:
            table = snr_table(point)
            allocs = generate(point.mod, SEEDS[point.mod], table, args.repeats)
            alloc = next(a for a in allocs if (a["inr"], a["snr"]) == (point.inr, point.snr))
            point_start = time.time()
            pending = start_lane_ways(alloc, point.mod, pool, formats)
            counts = float_ways(alloc, point.mod)
            counts.update(lane_ways(pending))
            result = summary(counts)
            print_summary(point, result, f"{args.repeats} draws, {time.time() - point_start:.0f} s")
            rows.append((point, result))
            if point.role != "control":
                tenth = summary(counts, slice(0, PRB_PER_POINT))
                print_summary(point, tenth, "first draw, the acceptance sample")
                first_tenth.append((point, tenth))
    finally:
        pool.close()
        pool.join()

    print()
    header, body = rst_rows(rows)
    print(list_table(header, body, f"Ten-times sample, {args.repeats} draws per point"))
    print()
    header, body = rst_diagnostic_rows(rows)
    print(list_table(header, body, f"Ten-times sample, {args.repeats} draws per point, diagnostics"))
    if first_tenth:
        print()
        header, body = rst_rows(first_tenth)
        print(list_table(header, body, "Acceptance sample, the first draw"))
    print(f"\n# {time.time() - start:.0f} s")


if __name__ == "__main__":
    main()
