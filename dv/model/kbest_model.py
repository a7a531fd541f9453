"""Bit-exact model of the K-best search (slv_kbest) and a floating-point K-best reference.

Formats: R codes are 16-bit signed with 7 fractional bits, z codes 18-bit signed with 7
fractional bits, symbols odd integers, PEDs unsigned 24-bit codes with 8 fractional bits.
"""

import numpy as np

K = 10
LEVELS = 8
CHILDREN = 11
PED_MAX = (1 << 24) - 1
PAM_W = 5
PED_W = 24
FLIP_BITS = 4
WINDOW_CYCLES = 10
DISCARD_CYCLES = 7

# window slot and position within it of the alternative flipping b0, b2, b4, b6
FLIP_PLACES = ((15, 0), (17, 0), (19, 0), (19, 1))
ALT_SYM2_LSB = PAM_W
ALT_PED2_LSB = 2 * PAM_W


def pam_points(mod):
    return 2 << mod


def ped_add(ped, e):
    return min(ped + ((e * e) >> 6), PED_MAX)


def pam_bit(a, mod, t):
    """Gray bit b(2t) of PAM value a with mod+1 bits per component."""
    if t == 0:
        return 1 if a < 0 else 0
    u = abs(a)
    half = 1 << mod
    for _ in range(t):
        bit = 1 if u > half else 0
        u = abs(u - half)
        half >>= 1
    return bit


def child_points(b, d, q):
    """Point indices p (a = 2p-15) of the first CHILDREN children in Schnorr-Euchner order."""
    pstar = sum(1 for p in range(1, 16) if b >= d * (2 * p - 16))
    pmin, pmax = 8 - q // 2, 7 + q // 2
    p0 = min(max(pstar, pmin), pmax)
    s = 1 if b - d * (2 * p0 - 15) >= 0 else -1
    ahead = pmax - p0 if s > 0 else p0 - pmin
    behind = p0 - pmin if s > 0 else pmax - p0
    points = [p0]
    k = 1
    while len(points) < CHILDREN and (k <= ahead or k <= behind):
        if k <= ahead:
            points.append(p0 + s * k)
        if k <= behind and len(points) < CHILDREN:
            points.append(p0 - s * k)
        k += 1
    return points


class Path:
    __slots__ = ("syms", "ped", "c")

    def __init__(self, syms, ped, c):
        self.syms = syms
        self.ped = ped
        self.c = c


def expand(parent, col, idle, q, r):
    """Children of a parent at column col as a list of (symbol, key)."""
    if idle:
        return [(0, parent.ped)]
    b = parent.c[col]
    d = r[col][col]
    return [(2 * p - 15, ped_add(parent.ped, b - d * (2 * p - 15))) for p in child_points(b, d, q)]


def extend(parent, col, sym, key, r):
    syms = list(parent.syms)
    syms[col] = sym
    c = list(parent.c)
    for i in range(col):
        c[i] = parent.c[i] - r[i][col] * sym
    return Path(syms, key, c)


def sorted_insert(entries, key, tag):
    pos = len(entries)
    for i, (k, _) in enumerate(entries):
        if k > key:
            pos = i
            break
    entries.insert(pos, (key, tag))


def run_level(parents, level, layers, mod, r):
    """On-demand selection at one level.

    parents: list in arrival order, None for an invalid parent.
    Returns (survivors, discarded, children) with survivors a list of K Path-or-None,
    discarded a Path or None, children the per-parent child lists.
    """
    col = level - 1
    idle = level > 2 * layers
    q = pam_points(mod)
    children = [None if p is None else expand(p, col, idle, q, r) for p in parents]
    sorter = []
    for tag, lst in enumerate(children):
        if lst is not None:
            sorted_insert(sorter, lst[0][1], tag)
    used = [1] * len(children)
    survivors = []
    for _ in range(K):
        if not sorter:
            survivors.append(None)
            continue
        _, tag = sorter.pop(0)
        sym, key = children[tag][used[tag] - 1]
        survivors.append((extend(parents[tag], col, sym, key, r), tag))
        if used[tag] < len(children[tag]):
            sorted_insert(sorter, children[tag][used[tag]][1], tag)
        used[tag] += 1
    discarded = None
    if sorter:
        _, tag = sorter[0]
        sym, key = children[tag][used[tag] - 1]
        discarded = extend(parents[tag], col, sym, key, r)
    return survivors, discarded, children


def complete(path, level, layers, mod, r):
    """Extend a path detected down to `level` by its first child at every lower level."""
    q = pam_points(mod)
    for lv in range(level - 1, 0, -1):
        col = lv - 1
        sym, key = expand(path, col, lv > 2 * layers, q, r)[0]
        path = extend(path, col, sym, key, r)
    return path


def kbest_trace(r, z, layers, mod):
    """Survivors and discarded paths of every level, for debugging and tests."""
    r = [[int(v) for v in row] for row in r]
    z = [int(v) for v in z]
    parents = [Path([0] * LEVELS, 0, list(z))]
    trace = {}
    for level in range(LEVELS, 0, -1):
        survivors, discarded, children = run_level(parents, level, layers, mod, r)
        trace[level] = (survivors, discarded, children, parents)
        parents = [None if s is None else s[0] for s in survivors]
    return trace


def kbest_vector(r, z, layers, mod):
    """The 20 candidate window slots (slot = 2*cycle + lane) as (path, ped) or None."""
    r = [[int(v) for v in row] for row in r]
    z = [int(v) for v in z]
    trace = kbest_trace(r, z, layers, mod)
    slots = [None] * (2 * WINDOW_CYCLES)

    # lane 0, survivors of the last level in pop order
    survivors, _, children, parents = trace[1]
    for c, s in enumerate(survivors):
        if s is not None:
            slots[2 * c] = (list(s[0].syms), s[0].ped)

    # lane 1, cycles 0..6, best discarded path of levels 2..8 completed
    for c in range(DISCARD_CYCLES):
        level = c + 2
        discarded = trace[level][1]
        if discarded is not None:
            full = complete(discarded, level, layers, mod, r)
            slots[2 * c + 1] = (list(full.syms), full.ped)

    # lane 1, cycles 7..9, best parent's children that flip b0, b2, b4, b6 of column 0
    best_tag = survivors[0][1]
    lst = children[best_tag]
    alternatives = {}
    for t in range(FLIP_BITS):
        if t > mod:
            continue
        ref = pam_bit(lst[0][0], mod, t)
        for sym, key in lst[1:]:
            if pam_bit(sym, mod, t) != ref:
                alternatives[FLIP_PLACES[t]] = (sym, key)
                break
    for index in alternative_slots():
        pair = (alternatives.get((index, 0)), alternatives.get((index, 1)))
        slots[index] = None if pair == (None, None) else pair
    return slots


def alternative_slots():
    """Window slots (2*cycle + lane) that carry last-level alternatives instead of a path."""
    return sorted({index for index, _ in FLIP_PLACES})


def alternative_path(best_path, sym):
    """Full path that an alternative stands for: the best path with real column 0 replaced."""
    return [sym] + list(best_path[1:])


def slot_word(index, slot):
    """Wire form (valid, path bits, distance) of window slot `index`."""
    if slot is None:
        return 0, 0, 0
    mask = (1 << PAM_W) - 1
    if index in alternative_slots():
        first, second = slot
        bits = 0
        ped = 0
        if first is not None:
            bits |= first[0] & mask
            ped = first[1]
        if second is not None:
            bits |= (second[0] & mask) << ALT_SYM2_LSB
            bits |= second[1] << ALT_PED2_LSB
        return 1, bits, ped
    path, ped = slot
    bits = 0
    for j, a in enumerate(path):
        bits |= (a & mask) << (j * PAM_W)
    return 1, bits, ped


def slot_from_word(index, valid, bits, ped):
    """Window slot `index` from its wire form, the inverse of slot_word for well-formed slots."""
    if not valid:
        return None

    def symbol(value):
        value &= (1 << PAM_W) - 1
        return value - (1 << PAM_W) if value >> (PAM_W - 1) else value

    if index in alternative_slots():
        first_sym = symbol(bits)
        second_sym = symbol(bits >> ALT_SYM2_LSB)
        second_ped = (bits >> ALT_PED2_LSB) & ((1 << PED_W) - 1)
        first = (first_sym, ped) if first_sym else None
        second = (second_sym, second_ped) if second_sym else None
        return (first, second)
    return ([symbol(bits >> (j * PAM_W)) for j in range(LEVELS)], ped)


def kbest_float(r, z, layers, mod, k):
    """Plain floating-point breadth-first K-best on real-valued r (8x8) and z (8).

    Every child of every survivor is expanded and the k smallest PEDs are kept per level.
    Returns the final list of (path, ped) sorted by ped, path as 8 symbols (0 for idle levels).
    """
    r = np.asarray(r, dtype=float)
    z = np.asarray(z, dtype=float)
    q = pam_points(mod)
    points = np.arange(-(q - 1), q, 2)
    paths = [([0] * LEVELS, 0.0)]
    for level in range(LEVELS, 0, -1):
        col = level - 1
        if level > 2 * layers:
            continue
        expanded = []
        for syms, ped in paths:
            interference = sum(r[col][kk] * syms[kk] for kk in range(col + 1, LEVELS))
            for a in points:
                e = z[col] - interference - r[col][col] * a
                new = list(syms)
                new[col] = int(a)
                expanded.append((new, ped + e * e))
        expanded.sort(key=lambda item: item[1])
        paths = expanded[:k]
    return paths
