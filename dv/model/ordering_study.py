"""Detection order study: floating-point BER ratio of the lane's search under other orders.

Run as `python3 dv/model/ordering_study.py` (about 8 minutes of wall time with two threads, and
about 10 minutes more for the lane option on three processes), with
--quick for the acceptance-size sample only or with --large for the ten-times sample only. It
regenerates the vectors of dv/tests/top/test_accept_soft.py (same generator, seeds and SNRs), and a
sample ten times larger from other seeds, and counts raw bit errors from the hard
decision of each option's candidate list (the LLR signs) against the
acceptance test's references: exhaustive max-log ML for 16-QAM and the
floating-point K-best at K=64 with the static norm order for 64- and 256-QAM.
The lane option runs the bit-exact lane model instead and takes the signs of
its 8-bit LLRs, a zero counting as an error as in the acceptance test.
It prints RST tables for the detection order study of the Sorted QR engine chapter.
"""

import argparse
import multiprocessing
import os
import sys
import time
from pathlib import Path

os.environ.setdefault("OMP_NUM_THREADS", "2")
os.environ.setdefault("OPENBLAS_NUM_THREADS", "2")
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import numpy as np  # noqa: E402

from model import float_ref as ref  # noqa: E402
from model import lane_model  # noqa: E402
from model import nrec_model  # noqa: E402
from model import qr_model  # noqa: E402
from model import qr_real_model  # noqa: E402
from model import spec_constants as spec  # noqa: E402
from model.doc_table import list_table  # noqa: E402

# the seeds of test_accept_soft.py
SEED_SOFT_16QAM = 4601
SEED_SOFT_64QAM = 4602
SEED_SOFT_256QAM = 4603
ACCEPT_SEEDS = {1: SEED_SOFT_16QAM, 2: SEED_SOFT_64QAM, 3: SEED_SOFT_256QAM}
# the ten-times sample: the same generator with its own seeds
SEED_LARGE_16QAM = 4701
SEED_LARGE_64QAM = 4702
SEED_LARGE_256QAM = 4703
LARGE_SEEDS = {1: SEED_LARGE_16QAM, 2: SEED_LARGE_64QAM, 3: SEED_LARGE_256QAM}

ACCEPT_SLOTS = 2
LARGE_SLOTS = 20
PRB_PER_SNR = 84
CHANNEL_GAIN = 4.0
VECTORS = spec.SLV_TILE_VEC
K = spec.SLV_K
BER_RATIO_MAX = 1.25
SNR_DB = {1: (9, 12, 15), 2: (16, 19, 22), 3: (22, 25, 28)}
MOD_LABEL = {1: "16-QAM", 2: "64-QAM", 3: "256-QAM"}


def generate(mod, seed, slots):
    """Channels, received vectors and bits per SNR, as SlotTraffic of test_accept_bench.py draws them.

    Returns, per SNR index, (h (n, 4, 4), y (n, 4), bits (n, 4, q), nvar).
    """
    rng = np.random.default_rng(seed)
    snrs = SNR_DB[mod]
    nvars = [ref.nvar_value(ref.nvar_code(CHANNEL_GAIN ** 2 * 10 ** (-snr / 10))) for snr in snrs]
    tiles_per_alloc = PRB_PER_SNR * spec.SLV_TILES_PER_PRB
    points, _ = ref.constellation(mod)
    out = [([], [], []) for _ in snrs]
    for _slot in range(slots):
        channels = [ref.quantize_samples(CHANNEL_GAIN * ref.rayleigh(rng, tiles_per_alloc)) for _ in snrs]
        y = CHANNEL_GAIN * ref.awgn(rng, (spec.SLV_NUM_SC, spec.SLV_NUM_ANT), 0.05)
        placed = []
        for index in range(len(snrs)):
            first_tile = index * tiles_per_alloc
            for offset, h in enumerate(channels[index]):
                tile = first_tile + offset
                symbols, bits = ref.random_symbols(rng, VECTORS, 4, mod)
                clean = points[symbols] @ h.T
                noise = ref.awgn(rng, clean.shape, nvars[index])
                y[VECTORS * tile:VECTORS * tile + VECTORS] = clean + noise
                placed.append((index, tile, h, bits))
        y = ref.quantize_samples(y)
        for index, tile, h, bits in placed:
            hs, ys, bs = out[index]
            for v in range(VECTORS):
                hs.append(h)
                ys.append(y[VECTORS * tile + v])
                bs.append(bits[v])
    return [(np.array(hs), np.array(ys), np.array(bs), nvars[i]) for i, (hs, ys, bs) in enumerate(out)]


def real_sqrd_perm(hr, rule="min", start=None, fixed=0):
    """Real-valued SQRD over the 2 x layers real columns separately (I and Q levels may interleave).

    With start (a real column order) and fixed, the first `fixed` positions of
    start are kept and the greedy choice runs over the rest.
    """
    count, rows, cols = hr.shape
    perm = np.tile(np.arange(cols), (count, 1)) if start is None else np.array(start)
    q = np.take_along_axis(hr, perm[:, None, :], axis=2)
    idx = np.arange(count)
    for i in range(cols):
        norms = (q[:, :, i:] ** 2).sum(axis=1)
        if i < fixed:
            pick = np.full(count, i)
        else:
            pick = i + (np.argmin(norms, axis=1) if rule == "min" else np.argmax(norms, axis=1))
        col_i = q[:, :, i].copy()
        q[:, :, i] = q[idx, :, pick]
        q[idx, :, pick] = col_i
        p_i = perm[:, i].copy()
        perm[:, i] = perm[idx, pick]
        perm[idx, pick] = p_i
        norm = np.sqrt((q[:, :, i] ** 2).sum(axis=1))
        unit = q[:, :, i] / np.where(norm > 0, norm, 1)[:, None]
        proj = np.einsum("nr,nrc->nc", unit, q[:, :, i + 1:])
        q[:, :, i + 1:] -= unit[:, :, None] * proj[:, None, :]
    return perm


# formats of the pivoted-Cholesky option (c10): fractional bits of the normalized Gram
# work matrix and of the matched-filter columns, relative accuracy of the inverse square root
CHOL_FRAC = 18
CHOL_Z_FRAC = 12
CHOL_RSQRT_BITS = 20
CHOL_ZERO = 2.0 ** -16
R_FRAC = 7
Z_FRAC = 7


def _round(x, frac):
    return np.round(x * 2.0 ** frac) / 2.0 ** frac


def pivoted_cholesky(hr, yr, mod, frac=CHOL_FRAC, z_frac=CHOL_Z_FRAC, rsqrt_bits=CHOL_RSQRT_BITS):
    """Real-valued SQRD as a fraction-free pivoted Cholesky of [G | B], rounded like the plan's datapath.

    G = Hr^T Hr and B = Hr^T yr are normalized by a power of four (two) so that the
    largest diagonal of G lies in (1/4, 1]. Step j takes the active real column with
    the smallest stored diagonal (ties to the lower index, so the in-phase column
    first), and updates M' = (M m - M_p M_p^T) / 2^f with m the pivot and 2^f the
    power of two at or below S m, where S in [1, 2) is the scale that relates the
    stored and the true Schur complement (T = M / S). The output row is the pivot
    row times 1/sqrt(S m). R and z are rounded to the lane's output grids.
    Returns r (n, 8, 8), z (n, 8) in the units of float_ref.real_model and perm.
    """
    count, rows, cols = hr.shape
    g = np.einsum("nri,nrj->nij", hr, hr)
    b = np.einsum("nri,nr->ni", hr, yr)
    top = np.max(np.diagonal(g, axis1=1, axis2=2), axis=1)
    k = np.ceil(np.log2(np.where(top > 0, top, 1.0)) / 2)
    scale = 2.0 ** -k
    m_work = np.concatenate([_round(g * (scale ** 2)[:, None, None], frac), _round(b * scale[:, None], z_frac)[:, :, None]],
                            axis=2)
    s_scale = np.ones(count)
    active = np.ones((count, cols), dtype=bool)
    perm = np.zeros((count, cols), dtype=np.int64)
    r = np.zeros((count, cols, cols))
    z = np.zeros((count, cols))
    idx = np.arange(count)
    for j in range(cols):
        diag = np.where(active, np.diagonal(m_work[:, :, :cols], axis1=1, axis2=2), np.inf)
        p = np.argmin(diag, axis=1)
        perm[:, j] = p
        active[idx, p] = False
        m = m_work[idx, p, p]
        live = m > CHOL_ZERO
        w = np.where(live, s_scale * m, 1.0)
        rho = np.where(live, _round(1 / np.sqrt(w) * 2.0 ** -np.floor(np.log2(1 / np.sqrt(w))), rsqrt_bits - 1)
                       * 2.0 ** np.floor(np.log2(1 / np.sqrt(w))), 0.0)
        row = m_work[idx, p, :]
        r_row = np.where(active, row[:, :cols] * rho[:, None], 0.0)
        r_row[idx, p] = m * rho
        r[:, j, :] = r_row
        z[:, j] = row[:, cols] * rho
        f = np.floor(np.log2(w))
        shift = 2.0 ** -f
        other = np.concatenate([row[:, :cols] * active, row[:, cols:]], axis=1)
        prod = (row[:, :cols] * active)[:, :, None] * other[:, None, :]
        new = (m_work * m[:, None, None] - prod) * shift[:, None, None]
        new = np.concatenate([_round(new[:, :, :cols], frac), _round(new[:, :, cols:], z_frac)], axis=2)
        keep = live[:, None, None] & active[:, :, None]
        m_work = np.where(keep, new, np.where(active[:, :, None], m_work, 0.0))
        s_scale = np.where(live, w * shift, s_scale)
    r = np.take_along_axis(r, perm[:, None, :], axis=2) / scale[:, None, None]
    c = np.sqrt(ref.MOD_NORM_SQ[mod])
    # output grids of the lane: R in sample units, z in symbol units, 7 fractional bits each
    r = _round(r * c, R_FRAC) / c
    z = _round(z * c, Z_FRAC) / c
    return r, z, perm


def pam_bits(values, mod):
    """Bits b0, b2, ... of a component for odd PAM values, shape (..., m)."""
    table_values, patterns = ref.pam_table(mod)
    top = (2 << mod) - 1
    return patterns[((np.asarray(values).astype(np.int64) + top) // 2)]


def path_bit_errors(values, perm, bits, mod):
    """Raw bit errors of PAM values per sorted real column against the sent bits (n, layers, q)."""
    original = np.empty_like(values)
    np.put_along_axis(original, perm, values, axis=1)
    decided = pam_bits(original, mod)  # (n, cols, m)
    sent_i = bits[:, :, 0::2]
    sent_q = bits[:, :, 1::2]
    return int((decided[:, 0::2] != sent_i).sum() + (decided[:, 1::2] != sent_q).sum())


def layer_perm(order):
    return np.stack([2 * order, 2 * order + 1], axis=2).reshape(order.shape[0], -1)


def search(h, y, mod, order=None, perm=None, discards=1, k=K):
    """The lane's float search under a layer order (or a real column order); hard path and its distance."""
    hr, yr = ref.real_model(h, y, mod)
    if perm is None:
        perm = layer_perm(order)
    q, r, perm = ref.real_ordered_qr(hr, perm)
    z = np.einsum("nrc,nr->nc", q, yr)
    values, dist = ref.lane_search(r, z, mod, k=k, discards=discards)
    return values, dist, perm


def static_order(h):
    norms = (np.abs(h) ** 2).sum(axis=1)
    return np.argsort(norms, axis=1, kind="stable")


def diag_order(h, mod):
    """Second pass: layers re-sorted by the R diagonal of the static-order QR, smallest first."""
    hr, _ = ref.real_model(h, np.zeros(h.shape[:2]), mod)
    first = static_order(h)
    _, r, _ = ref.ordered_qr(hr, first)
    diag = np.diagonal(r, axis1=1, axis2=2)[:, 0::2]
    return np.take_along_axis(first, np.argsort(diag, axis=1, kind="stable"), axis=1)


def orders(h, nvar):
    """Layer orders of every option, position 0 first in the QR (so the last is at the root)."""
    gram = ref.layer_gram(h)
    gram_mmse = ref.layer_gram(h, nvar)
    return {
        "static": static_order(h),
        "sqrd_min": ref.minor_order(gram, "sqrd_min"),
        "sqrd_max": ref.minor_order(gram, "sqrd_max"),
        "blast": ref.minor_order(gram, "blast"),
        "blast_integer": qr_model.detection_order(np.rint(h * (1 << qr_model.SAMPLE_FRAC)), 4)[1],
        "mmse_sqrd": ref.minor_order(gram_mmse, "sqrd_min"),
        "mmse_blast": ref.minor_order(gram_mmse, "blast"),
        "diag2": diag_order(h, 0),
    }


# option key, label, how it is run
OPTIONS = (
    ("a", "a) static norm order, strongest layer at the root (the former order)"),
    ("b1", "b1) SQRD, smallest remaining norm first (strongest at the root)"),
    ("b2", "b2) SQRD, largest remaining norm first (weakest at the root)"),
    ("c1", "c1) V-BLAST (optimal ZF-SIC) order from the Gram minors"),
    ("c1q", "c1q) c1 as the QR engine computes it, integer minors of the channel codes (built)"),
    ("c2", "c2) MMSE-SQRD order (Gram + nvar I), plain QR"),
    ("c3", "c3) MMSE V-BLAST order (Gram + nvar I), plain QR"),
    ("c4", "c4) static QR re-sorted by its R diagonal (second pass)"),
    ("c5", "c5) real-valued SQRD, I and Q levels interleaved"),
    ("c6", "c6) MMSE V-BLAST order, two discarded paths per level completed"),
    ("c7", "c7) per vector the better of static and MMSE V-BLAST (two searches)"),
    ("c8", "c8) complex SQRD for the first two layers of the QR, real SQRD within the last two"),
    ("c9", "c9) complex SQRD for the first layer of the QR, real SQRD over the other six real columns"),
    ("c10", "c10) c5 computed as a pivoted fraction-free Cholesky of the Gram matrix, rounded "
            "(18 and 12 fractional bits, 20-bit inverse square root, R and z on the 7-fraction output grids)"),
    ("c11", "c11) c5 with the second-best discarded path of the three highest levels completed as well"),
    ("c12", "c12) c5 as the real QR engine computes it, R and z of the bit-exact model (integer order, "
            "fixed-point rotations, output grids)"),
    ("lane", "lane) the lane as built: bit-exact QR, K-best with every window slot and soft output, "
             "decided by the signs of the 8-bit LLRs"),
)
LANE = "lane"

# second discarded path at the three highest levels (8, 7, 6), counts per real column
TOP_LEVEL_DISCARDS = (1, 1, 1, 1, 1, 2, 2, 2)


def engine_qr(h, y, mod):
    """R, z and real order of the bit-exact real QR model, in the units of float_ref.real_model.

    Every four consecutive vectors of a sample share one channel, and the model takes them as one tile.
    """
    count = len(h)
    tiles = h[::VECTORS]
    assert count % VECTORS == 0 and np.array_equal(np.repeat(tiles, VECTORS, axis=0), h), "vectors not in tiles"
    scale = 1 << qr_real_model.SAMPLE_FRAC
    y_tiles = np.rint(y * scale).reshape(-1, VECTORS, y.shape[1])
    r, z, perm = qr_real_model.qr_batch(np.rint(tiles * scale), y_tiles, 4, mod)
    c = np.sqrt(ref.MOD_NORM_SQ[mod])
    r = np.repeat(r, VECTORS, axis=0) / (1 << qr_real_model.R_FRAC) / c
    z = z.reshape(count, -1) / (1 << qr_real_model.Z_FRAC) / c
    return r, z, np.repeat(perm, VECTORS, axis=0)


# LLR scale of the acceptance test, 2.0 in the descriptor's format
LANE_SCALE = 2 << spec.SLV_SCALE_FRAC
LANE_LAYERS = 4
LANE_PROCESSES = 3
LANE_TASK_TILES = 105


def lane_task_errors(task):
    """Raw bit errors and zero LLRs of the lane model's 8-bit LLR signs over a run of tiles."""
    h_codes, y_codes, bits, mod, nrec = task
    q = ref.bits_per_symbol(mod)
    llrs = []
    for h_tile, y_tile in zip(h_codes, y_codes):
        for vector in lane_model.lane_tile(h_tile, y_tile, LANE_LAYERS, mod, LANE_SCALE, nrec, 0):
            llrs.append([spec.llr_to_8bit(vector[layer * spec.SLV_BITS_MAX + b])
                         for layer in range(LANE_LAYERS) for b in range(q)])
    llrs = np.array(llrs)
    return ref.bit_errors(llrs, bits.reshape(llrs.shape)), int((llrs == 0).sum())


def lane_errors(h, y, bits, mod, nvar, pool):
    """Raw bit errors and zero LLRs of the bit-exact lane over one SNR's vectors, tiles spread over the pool."""
    tiles = h[::VECTORS]
    assert len(h) % VECTORS == 0 and np.array_equal(np.repeat(tiles, VECTORS, axis=0), h), "vectors not in tiles"
    scale = 1 << qr_real_model.SAMPLE_FRAC
    h_codes = np.rint(tiles * scale)
    y_codes = np.rint(y * scale).reshape(-1, VECTORS, y.shape[1])
    bits = bits.reshape(len(tiles), VECTORS, *bits.shape[1:])
    nrec = nrec_model.nrec_word(ref.nvar_code(nvar))
    tasks = [(h_codes[lo:lo + LANE_TASK_TILES], y_codes[lo:lo + LANE_TASK_TILES], bits[lo:lo + LANE_TASK_TILES],
              mod, nrec) for lo in range(0, len(tiles), LANE_TASK_TILES)]
    counts = pool.map(lane_task_errors, tasks)
    return sum(c[0] for c in counts), sum(c[1] for c in counts)


def run_option(key, h, y, mod, nvar, order_set):
    if key == "a":
        return search(h, y, mod, order_set["static"])
    if key == "b1":
        return search(h, y, mod, order_set["sqrd_min"])
    if key == "b2":
        return search(h, y, mod, order_set["sqrd_max"])
    if key == "c1":
        return search(h, y, mod, order_set["blast"])
    if key == "c1q":
        return search(h, y, mod, order_set["blast_integer"])
    if key == "c2":
        return search(h, y, mod, order_set["mmse_sqrd"])
    if key == "c3":
        return search(h, y, mod, order_set["mmse_blast"])
    if key == "c4":
        return search(h, y, mod, order_set["diag2"])
    if key == "c5":
        hr, _ = ref.real_model(h, y, mod)
        return search(h, y, mod, perm=real_sqrd_perm(hr))
    if key in ("c8", "c9"):
        hr, _ = ref.real_model(h, y, mod)
        fixed = 4 if key == "c8" else 2
        return search(h, y, mod, perm=real_sqrd_perm(hr, start=layer_perm(order_set["sqrd_min"]), fixed=fixed))
    if key == "c10":
        hr, yr = ref.real_model(h, y, mod)
        r, z, perm = pivoted_cholesky(hr, yr, mod)
        values, dist = ref.lane_search(r, z, mod)
        return values, dist, perm
    if key == "c12":
        r, z, perm = engine_qr(h, y, mod)
        values, dist = ref.lane_search(r, z, mod)
        return values, dist, perm
    if key == "c11":
        hr, _ = ref.real_model(h, y, mod)
        return search(h, y, mod, perm=real_sqrd_perm(hr), discards=TOP_LEVEL_DISCARDS)
    if key == "c6":
        return search(h, y, mod, order_set["mmse_blast"], discards=2)
    if key == "c7":
        v1, d1, p1 = search(h, y, mod, order_set["static"])
        v2, d2, p2 = search(h, y, mod, order_set["mmse_blast"])
        pick = (d2 < d1)[:, None]
        o1 = np.empty_like(v1)
        np.put_along_axis(o1, p1, v1, axis=1)
        o2 = np.empty_like(v2)
        np.put_along_axis(o2, p2, v2, axis=1)
        ident = np.tile(np.arange(v1.shape[1]), (v1.shape[0], 1))
        return np.where(pick, o2, o1), np.minimum(d1, d2), ident
    raise ValueError(key)


def reference_errors(h, y, bits, mod):
    """Errors of the acceptance test's reference: ML for 16-QAM, float K-best K=64 (static order) otherwise."""
    if mod == 1:
        decisions = ref.ml_hard(h, y, mod)
        return int((ref.symbol_bits(decisions, mod) != bits).sum())
    values, _, perm = search(h, y, mod, static_order(h), discards=0, k=64)
    return path_bit_errors(values, perm, bits, mod)


def study(seeds, slots, keys, chunk=4096, log=print, tiles=None, processes=LANE_PROCESSES):
    """Rows (modulation, snr, vectors, reference errors, {key: errors}).

    tiles keeps the first tiles of every SNR alone. The lane option runs on a pool of `processes`.
    """
    rows = []
    pool = multiprocessing.get_context("spawn").Pool(processes) if LANE in keys else None
    try:
        for mod in (1, 2, 3):
            data = generate(mod, seeds[mod], slots)
            for (h, y, bits, nvar), snr in zip(data, SNR_DB[mod]):
                if tiles is not None:
                    h, y, bits = h[:tiles * VECTORS], y[:tiles * VECTORS], bits[:tiles * VECTORS]
                start = time.time()
                ref_errors = 0
                errors = {key: 0 for key in keys}
                for lo in range(0, len(h), chunk):
                    hs, ys, bs = h[lo:lo + chunk], y[lo:lo + chunk], bits[lo:lo + chunk]
                    ref_errors += reference_errors(hs, ys, bs, mod)
                    order_set = orders(hs, nvar)
                    for key in keys:
                        if key == LANE:
                            continue
                        values, _, perm = run_option(key, hs, ys, mod, nvar, order_set)
                        errors[key] += path_bit_errors(values, perm, bs, mod)
                note = ""
                if pool is not None:
                    lane_start = time.time()
                    errors[LANE], zeros = lane_errors(h, y, bits, mod, nvar, pool)
                    note = f", lane {zeros} zero LLRs in {time.time() - lane_start:.1f} s"
                rows.append((mod, snr, len(h), ref_errors, errors))
                log(f"# {MOD_LABEL[mod]} {snr} dB: {len(h)} vectors, reference {ref_errors}, "
                    + ", ".join(f"{k} {errors[k]} ({errors[k] / max(ref_errors, 1):.2f})" for k in keys)
                    + f"  [{time.time() - start:.1f} s{note}]", flush=True)
    finally:
        if pool is not None:
            pool.close()
            pool.join()
    return rows


def rst_table(rows, keys, title):
    """One RST list-table: a column per modulation and SNR, the reference's errors, then per option
    its errors and, in brackets, their ratio to the reference's."""
    header = ["Option"] + [f"{MOD_LABEL[mod]}, {snr} dB" for mod, snr, _, _, _ in rows] + ["Worst ratio"]
    body = [["reference"] + [str(r) for _, _, _, r, _ in rows] + [""]]
    for key in keys:
        ratios = [e[key] / max(r, 1) for _, _, _, r, e in rows]
        body.append([key] + [f"{e[key]} ({q:.2f})" for (_, _, _, _, e), q in zip(rows, ratios)] + [f"{max(ratios):.2f}"])
    return list_table(header, body, title)


def rst_compact_table(rows, keys, title):
    """One RST list-table: per option the worst ratio over all SNRs and the ratio at the highest SNR of each
    modulation, with the reference's errors at those SNRs in the first row."""
    top = [max((r for r in rows if r[0] == mod), key=lambda r: r[1]) for mod in (1, 2, 3)]
    header = ["Option", "Worst ratio"] + [f"{MOD_LABEL[mod]}, {snr} dB" for mod, snr, _, _, _ in top]
    body = [["reference errors", ""] + [str(r) for _, _, _, r, _ in top]]
    for key in keys:
        worst = max(e[key] / max(r, 1) for _, _, _, r, e in rows)
        body.append([key, f"{worst:.2f}"] + [f"{e[key] / max(r, 1):.2f}" for _, _, _, r, e in top])
    return list_table(header, body, title)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--quick", action="store_true", help="acceptance-size sample only")
    parser.add_argument("--large", action="store_true", help="ten-times sample only")
    parser.add_argument("--options", default=",".join(k for k, _ in OPTIONS),
                        help="comma-separated option keys (default all)")
    parser.add_argument("--compact", action="store_true",
                        help="print the worst ratio and the ratios at the highest SNRs only")
    parser.add_argument("--tiles", type=int, help="only the first TILES tiles of every SNR, for a timing estimate")
    parser.add_argument("--processes", type=int, default=LANE_PROCESSES, help="processes of the lane option")
    args = parser.parse_args()
    keys = [k for k in args.options.split(",") if k]
    print("Options:")
    for key, label in OPTIONS:
        if key in keys:
            print(f"  {key}: {label}")
    start = time.time()
    samples = []
    if not args.large:
        samples.append(("acceptance sample (seeds 4601 to 4603, 2 slots, 2,016 vectors per SNR)", ACCEPT_SEEDS,
                        ACCEPT_SLOTS))
    if not args.quick:
        samples.append(("ten-times sample (seeds 4701 to 4703, 20 slots, 20,160 vectors per SNR)", LARGE_SEEDS,
                        LARGE_SLOTS))
    for title, seeds, slots in samples:
        if args.tiles is not None:
            title += f", first {args.tiles} tiles per SNR"
        rows = study(seeds, slots, keys, tiles=args.tiles, processes=args.processes)
        print()
        table = rst_compact_table if args.compact else rst_table
        print(table(rows, keys, title[0].upper() + title[1:]))
        print()
    print(f"# {time.time() - start:.0f} s")


if __name__ == "__main__":
    main()
