"""Floating-point detection references, independent of the fixed-point lane.

Functions take arrays with the vector index first, so a test set is one call.
"""

import numpy as np
from py3gpp import nrSymbolDemodulate, nrSymbolModulate

MOD_NAMES = ("QPSK", "16QAM", "64QAM", "256QAM")
MOD_NORM_SQ = (2, 10, 42, 170)

SAMPLE_FRAC = 7
SAMPLE_MAX = (1 << 15) - 1
NVAR_FRAC = 12
NVAR_MAX = (1 << 16) - 1
LLR_FRAC = 2
LLR_MAX = 127

# missing counter-hypothesis: distance this far above the best path
MISSING_DISTANCE = 1.0e3


def bits_per_symbol(mod):
    return 2 * (mod + 1)


def bits_per_pam(mod):
    return mod + 1


def constellation(mod):
    """Points of the NR constellation, index i = bits b0..b(q-1) with b0 the MSB."""
    q = bits_per_symbol(mod)
    count = 1 << q
    bits = ((np.arange(count)[:, None] >> np.arange(q - 1, -1, -1)) & 1).astype(np.int64)
    points = nrSymbolModulate(bits.reshape(-1), MOD_NAMES[mod].lower())
    return np.asarray(points, dtype=np.complex128), bits


def symbol_bits(index, mod):
    q = bits_per_symbol(mod)
    return (np.asarray(index)[..., None] >> np.arange(q - 1, -1, -1)) & 1


def pam_value(bits):
    """Odd-integer PAM value of the bits b0, b2, ... of one component (38.211 5.1)."""
    bits = np.asarray(bits)
    m = bits.shape[-1]
    level = np.ones(bits.shape[:-1], dtype=np.int64)
    for k in range(m - 1, 0, -1):
        level = (1 << (m - k)) - (1 - 2 * bits[..., k]) * level
    return (1 - 2 * bits[..., 0]) * level


def pam_table(mod):
    """PAM values and their bits for one real component, ascending by value."""
    m = bits_per_pam(mod)
    patterns = ((np.arange(1 << m)[:, None] >> np.arange(m - 1, -1, -1)) & 1).astype(np.int64)
    values = pam_value(patterns)
    order = np.argsort(values)
    return values[order], patterns[order]


def random_symbols(rng, count, layers, mod):
    """Random symbol indices (count, layers) and the bits (count, layers, q)."""
    index = rng.integers(0, 1 << bits_per_symbol(mod), size=(count, layers))
    return index, symbol_bits(index, mod)


def rayleigh(rng, count, rx=4, layers=4):
    """i.i.d. CN(0, 1) channels of shape (count, rx, layers)."""
    shape = (count, rx, layers)
    return (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / np.sqrt(2)


def awgn(rng, shape, nvar):
    return np.sqrt(nvar / 2) * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))


def transmit(rng, h, index, mod, nvar):
    points, _ = constellation(mod)
    x = points[index]
    y = np.einsum("nrl,nl->nr", h, x)
    return y + awgn(rng, y.shape, nvar)


def quantize_samples(values):
    """Complex values on the 16-bit, 7-fraction grid of the streams, saturated."""
    def one(part):
        return np.clip(np.round(part * (1 << SAMPLE_FRAC)), -SAMPLE_MAX - 1, SAMPLE_MAX)
    return (one(np.real(values)) + 1j * one(np.imag(values))) / (1 << SAMPLE_FRAC)


def nvar_code(nvar):
    return int(np.clip(np.round(nvar * (1 << NVAR_FRAC)), 1, NVAR_MAX))


def nvar_value(code):
    return code / (1 << NVAR_FRAC)


def llr8(llr, scale=1.0):
    """Nearest 8-bit port code of a float LLR under the LLR scale."""
    return np.clip(np.round(np.asarray(llr) * scale * (1 << LLR_FRAC)), -LLR_MAX, LLR_MAX).astype(np.int64)


def _bit_llrs(distance_per_symbol, mod, nvar):
    """Max-log LLRs from the best distance per symbol value, (..., points) to (..., q)."""
    _, bits = constellation(mod)
    llrs = []
    for b in range(bits.shape[1]):
        zero = distance_per_symbol[..., bits[:, b] == 0].min(axis=-1)
        one = distance_per_symbol[..., bits[:, b] == 1].min(axis=-1)
        llrs.append((one - zero) / nvar)
    return np.stack(llrs, axis=-1)


def ml_maxlog(h, y, nvar, mod, chunk=16):
    """Exhaustive max-log ML over every symbol combination.

    Returns LLRs (vectors, layers, q) in ln(P(b=0)/P(b=1)) and the ML symbol
    indices (vectors, layers). nvar is a scalar or one value per vector.
    """
    h = np.asarray(h, dtype=np.complex128)
    y = np.asarray(y, dtype=np.complex128)
    count, _, layers = h.shape
    points, _ = constellation(mod)
    size = points.size
    grid = np.stack(np.meshgrid(*([np.arange(size)] * layers), indexing="ij"), axis=-1).reshape(-1, layers)
    candidates = points[grid]
    nvar = np.broadcast_to(np.asarray(nvar, dtype=np.float64), (count,))

    llrs = np.empty((count, layers, 2 * (mod + 1)))
    decisions = np.empty((count, layers), dtype=np.int64)
    for start in range(0, count, chunk):
        stop = min(start + chunk, count)
        gram = np.einsum("nrk,nrl->nkl", h[start:stop].conj(), h[start:stop])
        matched = np.einsum("nrk,nr->nk", h[start:stop].conj(), y[start:stop])
        energy = np.einsum("nr,nr->n", y[start:stop].conj(), y[start:stop]).real

        # |y - Hx|^2 = |y|^2 - 2 Re(x^H H^H y) + x^H G x
        quad = np.einsum("ck,nkl,cl->nc", candidates.conj(), gram, candidates, optimize=True).real
        cross = np.einsum("ck,nk->nc", candidates.conj(), matched).real
        distance = (energy[:, None] - 2 * cross + quad).reshape((stop - start,) + (size,) * layers)

        best = distance.reshape(stop - start, -1).argmin(axis=1)
        decisions[start:stop] = grid[best]
        for layer in range(layers):
            others = tuple(axis + 1 for axis in range(layers) if axis != layer)
            per_symbol = distance.min(axis=others) if others else distance
            llrs[start:stop, layer] = _bit_llrs(per_symbol, mod, nvar[start:stop])
    return llrs, decisions


def real_model(h, y, mod):
    """Real-valued channel Hr (n, 2rx, 2l) and received vector yr (n, 2rx).

    Real column 2p is the in-phase part and 2p+1 the quadrature part of layer p,
    and the channel is scaled by 1/c so that y = Hr a + w with a odd integers.
    """
    c = np.sqrt(MOD_NORM_SQ[mod])
    count, rx, layers = h.shape
    hr = np.empty((count, 2 * rx, 2 * layers))
    hr[:, 0::2, 0::2] = h.real
    hr[:, 0::2, 1::2] = -h.imag
    hr[:, 1::2, 0::2] = h.imag
    hr[:, 1::2, 1::2] = h.real
    yr = np.empty((count, 2 * rx))
    yr[:, 0::2] = y.real
    yr[:, 1::2] = y.imag
    return hr / c, yr


def sorted_qr(h):
    """QR of the real channel with columns ordered by norm, weakest first.

    Layers keep their in-phase and quadrature columns together. Returns R and Q
    of the permuted channel and the permutation of real columns.
    """
    count, rows, cols = h.shape
    layer_norm = (h ** 2).sum(axis=1).reshape(count, cols // 2, 2).sum(axis=2)
    layer_order = np.argsort(layer_norm, axis=1, kind="stable")
    perm = np.stack([2 * layer_order, 2 * layer_order + 1], axis=2).reshape(count, cols)
    permuted = np.take_along_axis(h, perm[:, None, :], axis=2)
    q, r = np.linalg.qr(permuted)
    signs = np.where(np.diagonal(r, axis1=1, axis2=2) < 0, -1.0, 1.0)
    r = r * signs[:, :, None]
    q = q * signs[:, None, :]
    return q, r, perm


def kbest(h, y, nvar, mod, k=64, penalties=None):
    """Real-valued K-best search with max-log LLRs from every leaf it expands.

    The last level's K parents are expanded in full and all their children form
    the candidate list. A bit with no counter-hypothesis in the list takes the
    best distance plus MISSING_DISTANCE. Penalties, where given, are added to a
    child's metric per real column and PAM value (vectors, real columns, values).
    Returns LLRs (vectors, layers, q) and the best path's symbol indices
    (vectors, layers).
    """
    h = np.asarray(h, dtype=np.complex128)
    y = np.asarray(y, dtype=np.complex128)
    count, _, layers = h.shape
    hr, yr = real_model(h, y, mod)
    q, r, perm = sorted_qr(hr)
    z = np.einsum("nrc,nr->nc", q, yr)
    levels = 2 * layers
    values, patterns = pam_table(mod)
    width = values.size
    nvar = np.broadcast_to(np.asarray(nvar, dtype=np.float64), (count,))
    if penalties is None:
        level_penalties = np.zeros((count, levels, width))
    else:
        level_penalties = np.take_along_axis(np.asarray(penalties, dtype=np.float64), perm[:, :, None], axis=1)

    # tree search from the last row up
    paths = np.zeros((count, 1, 0), dtype=np.int64)
    ped = np.zeros((count, 1))
    for level in range(levels - 1, -1, -1):
        decided = values[paths[:, :, ::-1]]
        known = np.einsum("nj,npj->np", r[:, level, level + 1:], decided)
        residual = z[:, level, None, None] - known[:, :, None] - r[:, level, level, None, None] * values[None, None, :]
        child_ped = (ped[:, :, None] + residual ** 2 + level_penalties[:, level, None, :]).reshape(count, -1)
        child_paths = np.concatenate(
            [np.repeat(paths, width, axis=1), np.tile(np.arange(width), paths.shape[1])[None, :, None].repeat(count, 0)],
            axis=2,
        )
        keep = np.argsort(child_ped, axis=1, kind="stable")
        if level > 0:
            keep = keep[:, :k]
        ped = np.take_along_axis(child_ped, keep, axis=1)
        paths = np.take_along_axis(child_paths, keep[:, :, None], axis=1)

    # paths hold PAM indices for rows levels-1..0 in that order, put them by real column
    pam_index = np.empty_like(paths)
    pam_index[:, :, np.arange(levels - 1, -1, -1)] = paths
    original = np.empty_like(pam_index)
    np.put_along_axis(original, np.broadcast_to(perm[:, None, :], pam_index.shape), pam_index, axis=2)

    bits = patterns[original]
    m = bits_per_pam(mod)
    symbol_bit = np.empty((count, paths.shape[1], layers, 2 * m), dtype=np.int64)
    symbol_bit[..., 0::2] = bits[:, :, 0::2, :]
    symbol_bit[..., 1::2] = bits[:, :, 1::2, :]

    # max-log per bit over the candidate list
    # PEDs are already |y - Hx|^2 because the channel carries the 1/c factor
    distance = ped
    best = distance[:, 0]
    inf = np.inf
    zero = np.where(symbol_bit == 0, distance[:, :, None, None], inf).min(axis=1)
    one = np.where(symbol_bit == 1, distance[:, :, None, None], inf).min(axis=1)
    zero = np.where(np.isinf(zero), best[:, None, None] + MISSING_DISTANCE, zero)
    one = np.where(np.isinf(one), best[:, None, None] + MISSING_DISTANCE, one)
    llrs = (one - zero) / nvar[:, None, None]

    weights = 1 << np.arange(2 * m - 1, -1, -1)
    decisions = (symbol_bit[:, 0] * weights).sum(axis=-1)
    return llrs, decisions


def matched_filter(h, y, nvar):
    """One-layer matched filter: symbol estimate and its effective noise variance."""
    h = np.asarray(h)[..., 0]
    gain = (np.abs(h) ** 2).sum(axis=-1)
    estimate = (h.conj() * np.asarray(y)).sum(axis=-1) / gain
    return estimate, np.asarray(nvar) / gain


# py3gpp scales its soft output by e/nVar (and e/(2 nVar) for 16-QAM). These
# factors turn it into the max-log LLR, which it equals wherever the max-log
# LLR is linear in the symbol (all QPSK bits, 16-QAM b2 and b3, and 16-QAM b0
# and b1 for |component| < 2/sqrt(10)).
PY3GPP_TO_MAXLOG = {0: 2 * np.sqrt(2) / np.e, 1: 8 / np.sqrt(10) / np.e}


def py3gpp_llr(estimate, nvar_eff, mod):
    """py3gpp's nrSymbolDemodulate per symbol, rescaled to max-log, shape (n, q)."""
    if mod not in PY3GPP_TO_MAXLOG:
        raise ValueError("py3gpp has soft demodulation for QPSK and 16-QAM only")
    q = bits_per_symbol(mod)
    out = np.empty((len(estimate), q))
    for index, (symbol, nvar) in enumerate(zip(estimate, np.broadcast_to(nvar_eff, (len(estimate),)))):
        out[index] = nrSymbolDemodulate(np.array([symbol]), MOD_NAMES[mod], float(nvar), "soft")
    return out * PY3GPP_TO_MAXLOG[mod]


def py3gpp_linear_bits(estimate, mod):
    """Mask (n, q) of the bits where the rescaled py3gpp output is exactly max-log."""
    q = bits_per_symbol(mod)
    mask = np.ones((len(estimate), q), dtype=bool)
    if mod == 1:
        edge = 2 / np.sqrt(10)
        mask[:, 0] = np.abs(np.real(estimate)) < edge
        mask[:, 1] = np.abs(np.imag(estimate)) < edge
    return mask


def bit_errors(llrs, bits):
    """Raw bit errors from LLR signs, a zero LLR counting as an error."""
    llrs = np.asarray(llrs)
    bits = np.asarray(bits)
    decided_zero = llrs > 0
    decided_one = llrs < 0
    wrong = ~((decided_zero & (bits == 0)) | (decided_one & (bits == 1)))
    return int(wrong.sum())


def sign_agreement(llrs, reference):
    """Fraction of LLRs whose sign matches the reference, zeros counting as misses."""
    llrs = np.asarray(llrs)
    reference = np.asarray(reference)
    agree = (np.sign(llrs) == np.sign(reference)) & (llrs != 0)
    return float(agree.mean())


# ---------------------------------------------------------------------------
# Detection order study (dv/model/ordering_study.py). Nothing above uses these.

def layer_gram(h, nvar=None):
    """Complex Gram matrix H^H H (n, layers, layers), plus nvar I when nvar is given (MMSE)."""
    h = np.asarray(h, dtype=np.complex128)
    gram = np.einsum("nrk,nrl->nkl", h.conj(), h)
    if nvar is not None:
        nvar = np.broadcast_to(np.asarray(nvar, dtype=np.float64), (h.shape[0],))
        gram = gram + nvar[:, None, None] * np.eye(h.shape[2])
    return gram


def principal_minors(gram):
    """Determinants of every principal minor of the Gram matrices, keyed by the layer subset.

    The squared norm of column l after projecting out the columns of a set S is
    det(G[S+l]) / det(G[S]), so every sorted-QR order is a sequence of
    comparisons between minors of one size.
    """
    from itertools import combinations
    layers = gram.shape[1]
    minors = {(): np.ones(gram.shape[0])}
    for size in range(1, layers + 1):
        for subset in combinations(range(layers), size):
            index = np.array(subset)
            minors[subset] = np.linalg.det(gram[:, index[:, None], index[None, :]]).real
    return minors


def minor_order(gram, rule):
    """Layer order (n, layers), position 0 first in the QR (detected last).

    rule "sqrd_min": Wuebben's SQRD, at every step the remaining column with the
    smallest norm after the eliminations so far (strongest layer at the root).
    "sqrd_max": the same greedy choice with the largest norm.
    "blast": the optimal successive-cancellation order (V-BLAST), chosen from
    the root down: the layer detected next is the one with the largest norm
    after projecting out all other undetected layers.
    Ties go to the lower original layer.
    """
    minors = principal_minors(gram)
    count, layers = gram.shape[0], gram.shape[1]
    order = np.zeros((count, layers), dtype=np.int64)
    for n in range(count):
        if rule in ("sqrd_min", "sqrd_max"):
            chosen = []
            for _ in range(layers):
                rest = [l for l in range(layers) if l not in chosen]
                keys = [minors[tuple(sorted(chosen + [l]))][n] for l in rest]
                pick = int(np.argmin(keys)) if rule == "sqrd_min" else int(np.argmax(keys))
                chosen.append(rest[pick])
            order[n] = chosen
        elif rule == "blast":
            remaining = list(range(layers))
            last = []
            for _ in range(layers):
                # norm of l after the others in `remaining` = det(G[rem]) / det(G[rem - l]);
                # the largest norm has the smallest det(G[rem - l])
                keys = [minors[tuple(x for x in remaining if x != l)][n] for l in remaining]
                pick = remaining[int(np.argmin(keys))]
                last.append(pick)
                remaining.remove(pick)
            order[n] = last[::-1]
        else:
            raise ValueError(rule)
    return order


def nulling_order(h, layers=4):
    """V-BLAST order of one channel (rx, 4) by nulling vectors, position 0 first, inactive layers in place.

    The layer detected next is the one with the shortest row of the pseudo-inverse
    of the undetected columns. Also returns the smallest relative gap between the
    best and the second-best post-nulling power over all decisions (0 when the
    undetected columns are linearly dependent, as with a zero or repeated column).
    """
    h = np.asarray(h, dtype=np.complex128)
    remaining = list(range(layers))
    detected = []
    gap = np.inf
    while len(remaining) > 1:
        rows = np.linalg.pinv(h[:, remaining])
        length = (np.abs(rows) ** 2).sum(axis=1)
        ranked = np.argsort(length, kind="stable")
        if np.linalg.matrix_rank(h[:, remaining]) < len(remaining):
            gap = 0.0
        else:
            gap = min(gap, 1.0 - length[ranked[0]] / length[ranked[1]])
        detected.append(remaining.pop(int(ranked[0])))
    detected += remaining
    return detected[::-1] + list(range(layers, h.shape[1])), gap


def ordered_qr(h, layer_order):
    """QR of the real channel with the layers in the given order (n, layers), as sorted_qr."""
    count, rows, cols = h.shape
    layer_order = np.asarray(layer_order)
    perm = np.stack([2 * layer_order, 2 * layer_order + 1], axis=2).reshape(count, cols)
    return real_ordered_qr(h, perm)


def real_ordered_qr(h, perm):
    """QR of the real channel with its real columns in the order perm (n, 2 layers)."""
    permuted = np.take_along_axis(h, perm[:, None, :], axis=2)
    q, r = np.linalg.qr(permuted)
    signs = np.where(np.diagonal(r, axis1=1, axis2=2) < 0, -1.0, 1.0)
    r = r * signs[:, :, None]
    q = q * signs[:, None, :]
    return q, r, perm


def _slice_pam(estimate, mod):
    top = (2 << mod) - 1
    return np.clip(2 * np.floor(estimate / 2) + 1, -top, top)


def lane_search(r, z, mod, k=10, discards=1, leaf_discards=False):
    """Floating-point model of the lane's search, hard decision only.

    Real-valued K-best from the last row of r up, K survivors per level (the K
    smallest children of all survivors, which the on-demand enumeration finds
    exactly), the `discards` best discarded paths of every level but the last
    (an int, or one count per real column) completed to full length by their first child (ZF-SIC) at every remaining
    level. Returns the smallest-distance path of the final list and the
    completed paths, the one whose bits set every LLR sign, as PAM values per
    real column of r (n, columns), and its distance. The last level's
    counter-hypotheses are children of the best parent, so they never have a
    smaller distance than the best leaf and are left out.
    """
    r = np.asarray(r, dtype=np.float64)
    z = np.asarray(z, dtype=np.float64)
    count, cols = z.shape
    values, _ = pam_table(mod)
    values = values.astype(np.float64)
    width = values.size
    paths = np.zeros((count, 1, cols))
    ped = np.zeros((count, 1))
    extra_paths, extra_ped = [], []
    rows = np.arange(count)[:, None]
    for col in range(cols - 1, -1, -1):
        parents = paths.shape[1]
        b = z[:, col, None] - np.einsum("nj,npj->np", r[:, col, col + 1:], paths[:, :, col + 1:])
        e = b[:, :, None] - r[:, col, col, None, None] * values
        child = (ped[:, :, None] + e ** 2).reshape(count, -1)
        extra = discards if np.isscalar(discards) else discards[col]
        take = min(k + extra, child.shape[1])
        order = np.argsort(child, axis=1, kind="stable")[:, :take]
        parent = order // width
        symbol = values[order % width]
        new_paths = paths[rows, parent]
        new_paths[:, :, col] = symbol
        new_ped = child[rows, order]
        survivors = min(k, take)
        if col > 0 or leaf_discards:
            for d in range(survivors, take):
                path = new_paths[:, d].copy()
                dist = new_ped[:, d].copy()
                for c in range(col - 1, -1, -1):
                    bb = z[:, c] - np.einsum("nj,nj->n", r[:, c, c + 1:], path[:, c + 1:])
                    diag = r[:, c, c]
                    a = _slice_pam(np.divide(bb, diag, out=np.zeros_like(bb), where=diag > 0), mod)
                    path[:, c] = a
                    dist = dist + (bb - diag * a) ** 2
                extra_paths.append(path)
                extra_ped.append(dist)
        paths = new_paths[:, :survivors]
        ped = new_ped[:, :survivors]
    all_paths = np.concatenate([paths] + [p[:, None] for p in extra_paths], axis=1)
    all_ped = np.concatenate([ped] + [d[:, None] for d in extra_ped], axis=1)
    best = np.argmin(all_ped, axis=1)
    return all_paths[np.arange(count), best], all_ped[np.arange(count), best]


def kbest_hard(r, z, mod, k=64):
    """Best leaf of the plain breadth-first K-best on r and z (that of kbest), PAM values (n, columns)."""
    return lane_search(r, z, mod, k=k, discards=0)[0]


def ml_hard(h, y, mod, chunk=512):
    """Exhaustive ML hard decision, symbol indices (n, layers), by slicing the first layer of a QR.

    Equals the argmin of ml_maxlog: for every combination of the other layers
    the best first-layer symbol is the nearest point, because the first column
    of the triangular factor only meets that layer. The other layers'
    residuals are built row by row, from the last.
    """
    h = np.asarray(h, dtype=np.complex128)
    y = np.asarray(y, dtype=np.complex128)
    count, _, layers = h.shape
    points, _ = constellation(mod)
    c = np.sqrt(MOD_NORM_SQ[mod])
    scaled = points * c  # odd-integer QAM
    size = points.size
    m = 2 << mod
    lookup = np.zeros((m, m), dtype=np.int64)
    for i, point in enumerate(scaled):
        re, im = int(np.round(point.real)), int(np.round(point.imag))
        lookup[(re + m - 1) // 2, (im + m - 1) // 2] = i
    grid = np.stack(np.meshgrid(*([np.arange(size)] * (layers - 1)), indexing="ij"), axis=-1).reshape(-1, layers - 1)
    out = np.empty((count, layers), dtype=np.int64)
    for start in range(0, count, chunk):
        stop = min(start + chunk, count)
        n = stop - start
        q, rr = np.linalg.qr(h[start:stop] / c)
        z = np.einsum("nrc,nr->nc", q.conj(), y[start:stop])
        # residual of row i over layers i..layers-1, as an array indexed by those layers
        dist = np.zeros((n,) + (1,) * (layers - 1))
        for row in range(layers - 1, 0, -1):
            e = z[:, row].reshape((n,) + (1,) * (layers - 1)).astype(np.complex128)
            for col in range(row, layers):
                shape = [n] + [1] * (layers - 1)
                shape[col] = size
                e = e - rr[:, row, col].reshape((n,) + (1,) * (layers - 1)) * scaled.reshape(shape[1:])[None]
            dist = dist + np.abs(e) ** 2
        u = z[:, 0].reshape((n,) + (1,) * (layers - 1)).astype(np.complex128)
        for col in range(1, layers):
            shape = [1] * (layers - 1)
            shape[col - 1] = size
            u = u - rr[:, 0, col].reshape((n,) + (1,) * (layers - 1)) * scaled.reshape(shape)[None]
        u = u / rr[:, 0, 0].reshape((n,) + (1,) * (layers - 1))
        a = _slice_pam(u.real, mod) + 1j * _slice_pam(u.imag, mod)
        dist = dist + np.abs(rr[:, 0, 0].reshape((n,) + (1,) * (layers - 1)) * (u - a)) ** 2
        dist = np.broadcast_to(dist, (n,) + (size,) * (layers - 1)).reshape(n, -1)
        a = np.broadcast_to(a, (n,) + (size,) * (layers - 1)).reshape(n, -1)
        best = dist.argmin(axis=1)
        a0 = a[np.arange(n), best]
        re = np.round(a0.real).astype(np.int64)
        im = np.round(a0.imag).astype(np.int64)
        out[start:stop, 0] = lookup[(re + m - 1) // 2, (im + m - 1) // 2]
        out[start:stop, 1:] = grid[best]
    return out
