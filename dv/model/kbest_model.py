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
LANES = 3
# lane 2 follows the 20 slots of lanes 0 and 1 in a window list, so their indices stay 2*cycle + lane
THIRD_LANE_BASE = 2 * WINDOW_CYCLES
WINDOW_SLOTS = LANES * WINDOW_CYCLES
THIRD_LANE_LEVELS = range(4, 8)
THIRD_LANE_RANKS = (2, 3)

# window slot and field (A, B, C) of the alternative flipping PAM bit t of real column 0 and 1
ALT_PLACES = (((15, 0), (15, 1), (15, 2), (17, 0)),
              ((17, 1), (17, 2), (19, 0), (19, 1)))
ALT_FIELDS = 3
ALT_COLUMNS = (0, 1)
# fields of an alternative slot: a0 and a1 in the path word, distance of A on the distance port
ALT_A0_LSB = (0, 10, 44)
ALT_A1_LSB = tuple(lsb + PAM_W for lsb in ALT_A0_LSB)
ALT_PED_LSB = (None, 20, 54)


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


def expand(parent, col, idle, q, r, prior=None):
    """Children of a parent at column col as a list of (symbol, key).

    With a prior (model.prior_model) the children come in the prior's order and
    each key adds the point's penalty.
    """
    if idle:
        return [(0, parent.ped)]
    b = parent.c[col]
    d = r[col][col]
    if prior is None:
        return [(2 * p - 15, ped_add(parent.ped, b - d * (2 * p - 15))) for p in child_points(b, d, q)]
    return [(2 * p - 15, min(ped_add(parent.ped, b - d * (2 * p - 15)) + penalty, PED_MAX))
            for p, penalty in prior.children(col, b)]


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


def select(children):
    """(tag, child index) of the K pops in order and of the sorter entries left after them, in sorter order."""
    sorter = []
    for tag, lst in enumerate(children):
        if lst is not None:
            sorted_insert(sorter, lst[0][1], tag)
    used = [0] * len(children)
    popped = []
    for _ in range(K):
        if not sorter:
            break
        _, tag = sorter.pop(0)
        popped.append((tag, used[tag]))
        used[tag] += 1
        if used[tag] < len(children[tag]):
            sorted_insert(sorter, children[tag][used[tag]][1], tag)
    return popped, [(tag, used[tag]) for _, tag in sorter]


def run_level(parents, level, layers, mod, r, prior=None):
    """On-demand selection at one level.

    parents: list in arrival order, None for an invalid parent.
    Returns (survivors, discarded, children) with survivors a list of K (Path, tag)-or-None,
    discarded a Path or None, children the per-parent child lists.
    """
    col = level - 1
    idle = level > 2 * layers
    q = pam_points(mod)
    children = [None if p is None else expand(p, col, idle, q, r, prior) for p in parents]
    popped, left = select(children)
    survivors = [(extend(parents[tag], col, *children[tag][index], r), tag) for tag, index in popped]
    survivors += [None] * (K - len(survivors))
    discarded = None
    if left:
        tag, index = left[0]
        discarded = extend(parents[tag], col, *children[tag][index], r)
    return survivors, discarded, children


def ranked_discard(trace, level, rank, r):
    """Discarded path of the given rank (1 the best) at a level, the sorter's entry of that rank after the pops."""
    _, _, children, parents = trace[level]
    left = select(children)[1]
    if len(left) < rank:
        return None
    tag, index = left[rank - 1]
    return extend(parents[tag], level - 1, *children[tag][index], r)


def third_lane_cycle(level, rank):
    return 2 + 2 * (level - 4) + (rank - 2)


def complete(path, level, layers, mod, r, prior=None):
    """Extend a path detected down to `level` by its first child at every lower level."""
    q = pam_points(mod)
    for lv in range(level - 1, 0, -1):
        col = lv - 1
        sym, key = expand(path, col, lv > 2 * layers, q, r, prior)[0]
        path = extend(path, col, sym, key, r)
    return path


def kbest_trace(r, z, layers, mod, prior=None):
    """Survivors and discarded paths of every level, for debugging and tests."""
    r = [[int(v) for v in row] for row in r]
    z = [int(v) for v in z]
    parents = [Path([0] * LEVELS, 0, list(z))]
    trace = {}
    for level in range(LEVELS, 0, -1):
        survivors, discarded, children = run_level(parents, level, layers, mod, r, prior)
        trace[level] = (survivors, discarded, children, parents)
        parents = [None if s is None else s[0] for s in survivors]
    return trace


def first_flips(children, ref_sym, mod):
    """Per PAM bit t, the first (symbol, key) of a child list whose bit t differs from ref_sym's, or None."""
    flips = []
    for t in range(FLIP_BITS):
        found = None
        if t <= mod:
            for sym, key in children:
                if pam_bit(sym, mod, t) != pam_bit(ref_sym, mod, t):
                    found = (sym, key)
                    break
        flips.append(found)
    return flips


def last_level_alternatives(trace, mod, r, prior=None):
    """Alternatives (a0, a1, ped) by real column (0, 1) and PAM bit, None where there is none."""
    q = pam_points(mod)
    survivors, _, children, _ = trace[1]
    best, best_tag = survivors[0]

    # column 0, the best parent's children
    column0 = [None if flip is None else (flip[0], best.syms[1], flip[1])
               for flip in first_flips(children[best_tag][1:], best.syms[0], mod)]

    # column 1, the grandparent's children, each completed by its first child at column 0
    level2_survivors, _, level2_children, level2_parents = trace[2]
    grand_tag = level2_survivors[best_tag][1]
    grandparent = level2_parents[grand_tag]
    column1 = []
    for flip in first_flips(level2_children[grand_tag], best.syms[1], mod):
        if flip is None:
            column1.append(None)
            continue
        a1, key = flip
        parent = extend(grandparent, 1, a1, key, r)
        a0, ped = expand(parent, 0, False, q, r, prior)[0]
        column1.append((a0, a1, ped))
    return column0, column1


def kbest_vector(r, z, layers, mod, alternative_columns=ALT_COLUMNS, third_lane=True, prior=None):
    """The 30 candidate window slots, slot_index(cycle, lane) for lanes 0 to 2.

    A path slot is (path, ped) or None. An alternative slot is None or a tuple of
    ALT_FIELDS entries, each (a0, a1, ped) or None. alternative_columns leaves out
    the alternatives of the other columns and third_lane=False empties lane 2, for
    comparisons against the search without them. prior is a vector's prior
    (model.prior_model), None for a live vector.
    """
    r = [[int(v) for v in row] for row in r]
    z = [int(v) for v in z]
    trace = kbest_trace(r, z, layers, mod, prior)
    slots = [None] * WINDOW_SLOTS

    # lane 0, survivors of the last level in pop order
    survivors = trace[1][0]
    for c, s in enumerate(survivors):
        if s is not None:
            slots[2 * c] = (list(s[0].syms), s[0].ped)

    # lane 1, cycles 0..6, best discarded path of levels 2..8 completed
    for c in range(DISCARD_CYCLES):
        level = c + 2
        discarded = trace[level][1]
        if discarded is not None:
            full = complete(discarded, level, layers, mod, r, prior)
            slots[2 * c + 1] = (list(full.syms), full.ped)

    # lane 1, cycles 7..9, last-level alternatives
    fields = {index: [None] * ALT_FIELDS for index in alternative_slots()}
    for column, flips in zip(ALT_COLUMNS, last_level_alternatives(trace, mod, r, prior)):
        if column not in alternative_columns:
            continue
        for (index, position), alt in zip(ALT_PLACES[column], flips):
            fields[index][position] = alt
    for index, entries in fields.items():
        slots[index] = None if entries == [None] * ALT_FIELDS else tuple(entries)

    # lane 2, cycles 2..9, second and third discarded paths of levels 4..7 completed
    if third_lane:
        for level in THIRD_LANE_LEVELS:
            for rank in THIRD_LANE_RANKS:
                discarded = ranked_discard(trace, level, rank, r)
                if discarded is not None:
                    full = complete(discarded, level, layers, mod, r, prior)
                    slots[slot_index(third_lane_cycle(level, rank), 2)] = (list(full.syms), full.ped)
    return slots


def slot_index(cycle, lane):
    """Position of a window slot in the list that kbest_vector returns."""
    return THIRD_LANE_BASE + cycle if lane == 2 else 2 * cycle + lane


def alternative_slots():
    """Window slots (2*cycle + lane) that carry last-level alternatives instead of a path."""
    return sorted({index for places in ALT_PLACES for index, _ in places})


def alternative_path(best_path, alternative):
    """Full path that an alternative (a0, a1, ped) stands for: the best path with real columns 0 and 1 replaced."""
    return [alternative[0], alternative[1]] + list(best_path[2:])


def slot_word(index, slot):
    """Wire form (valid, path bits, distance) of window slot `index`."""
    if slot is None:
        return 0, 0, 0
    mask = (1 << PAM_W) - 1
    if index in alternative_slots():
        bits = 0
        ped = 0
        for position, alt in enumerate(slot):
            if alt is None:
                continue
            a0, a1, alt_ped = alt
            bits |= (a0 & mask) << ALT_A0_LSB[position]
            bits |= (a1 & mask) << ALT_A1_LSB[position]
            if ALT_PED_LSB[position] is None:
                ped = alt_ped
            else:
                bits |= alt_ped << ALT_PED_LSB[position]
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
        entries = []
        for position in range(ALT_FIELDS):
            a0 = symbol(bits >> ALT_A0_LSB[position])
            a1 = symbol(bits >> ALT_A1_LSB[position])
            lsb = ALT_PED_LSB[position]
            alt_ped = ped if lsb is None else (bits >> lsb) & ((1 << PED_W) - 1)
            # column 0 is never idle, so a present alternative has an odd a0
            entries.append((a0, a1, alt_ped) if a0 else None)
        return tuple(entries)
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
