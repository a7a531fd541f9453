import itertools

import numpy as np

from model import kbest_model
from test_kbest import random_channel

SEED_MODEL_PED = 5111
SEED_MODEL_FLOAT = 5112
SEED_MODEL_ORDER = 5113
SEED_MODEL_ALTERNATIVES = 5114
SEED_MODEL_COLUMN1 = 5115
SEED_MODEL_CLIPPED = 5116
SEED_MODEL_THIRD_LANE = 5117
SEED_MODEL_THIRD_LANE_CLIPPED = 5118
VECTORS = 200
FLOAT_AGREEMENT = 0.95
CLIPPED_SNR_DB = 20.0


def direct_ped(r, z, path, layers):
    """Full-length distance of a path from R and z, level by level, as the search defines it."""
    total = 0
    for j in range(2 * layers):
        e = z[j] - sum(r[j][k] * path[k] for k in range(j, 8))
        total += (e * e) >> 6
    return min(total, kbest_model.PED_MAX)


def window_paths(slots):
    """Every candidate of a window as (slot index, column of its alternative or None, path, ped)."""
    for index, slot in enumerate(slots):
        if slot is None:
            continue
        if index not in kbest_model.alternative_slots():
            yield index, None, slot[0], slot[1]
            continue
        for position, alt in enumerate(slot):
            if alt is None:
                continue
            column = next(c for c, places in enumerate(kbest_model.ALT_PLACES) if (index, position) in places)
            yield index, column, kbest_model.alternative_path(slots[0][0], alt), alt[2]


def test_slot_distances_are_full_length():
    rng = np.random.default_rng(SEED_MODEL_PED)
    checked = 0
    for n in range(VECTORS):
        layers, mod = 1 + n % 4, (n // 4) % 4
        r, z = random_channel(rng, layers, mod, float(rng.uniform(0.0, 30.0)))
        slots = kbest_model.kbest_vector(r, z, layers, mod)
        assert slots[0] is not None
        for index, column, path, ped in window_paths(slots):
            assert all(path[j] == 0 for j in range(2 * layers, 8))
            assert ped == direct_ped(r, z, path, layers)
            # survivors and column-0 alternatives never beat the hard decision, completed discarded paths and
            # column-1 alternatives whose column-1 symbol was pruned at level 2 can
            if index < kbest_model.THIRD_LANE_BASE and index % 2 == 0 or column == 0:
                assert ped >= slots[0][1]
            checked += 1
    assert checked > VECTORS * 10


def flip_list(points, ref_sym, mod, t):
    return [a for a in points if kbest_model.pam_bit(a, mod, t) != kbest_model.pam_bit(ref_sym, mod, t)]


def test_alternatives_flip_each_bit_of_column_0():
    """Each alternative is the best parent's first child that flips its bit, and 256-QAM has one for b6."""
    rng = np.random.default_rng(SEED_MODEL_ALTERNATIVES)
    for n in range(VECTORS):
        layers, mod = 1 + n % 4, (n // 4) % 4
        r, z = random_channel(rng, layers, mod, float(rng.uniform(0.0, 30.0)))
        slots = kbest_model.kbest_vector(r, z, layers, mod)
        best = slots[0][0]
        survivors, _, children, _ = kbest_model.kbest_trace(r, z, layers, mod)[1]
        child_list = children[survivors[0][1]]
        assert child_list[0][0] == best[0]
        for t, (index, position) in enumerate(kbest_model.ALT_PLACES[0]):
            alt = None if slots[index] is None else slots[index][position]
            flips = [c for c in child_list[1:] if c[0] in flip_list([c[0]], best[0], mod, t)]
            if t > mod or not flips:
                assert alt is None
            else:
                assert alt == (flips[0][0], best[1], flips[0][1])
        if mod == 3:
            assert slots[17] is not None and slots[17][0] is not None


def zigzag(c, d, mod):
    """Symbols of a child list in Schnorr-Euchner order, by brute force over the modulation's points."""
    q = kbest_model.pam_points(mod)
    points = list(range(-(q - 1), q, 2))
    nearest = min(points, key=lambda a: (abs(c - d * a), -a))
    ahead = 1 if c - d * nearest >= 0 else -1
    order = sorted(points, key=lambda a: (abs(a - nearest), 0 if (a - nearest) * ahead >= 0 else 1))
    return order[:kbest_model.CHILDREN]


def test_column1_alternatives_from_r_and_z():
    """Column-1 alternatives rebuilt from R, z and the best path alone, without the search's trace.

    The grandparent's child list is the zig-zag order around the cancelled row 1 of the best path's
    columns 7..2, a1 is its first member flipping the bit and a0 the nearest point of the cancelled
    row 0. Every bit within the modulation has one whenever the list holds a differing symbol.
    """
    rng = np.random.default_rng(SEED_MODEL_COLUMN1)
    present = 0
    for n in range(2 * VECTORS):
        layers, mod = 1 + n % 4, (n // 4) % 4
        r, z = random_channel(rng, layers, mod, float(rng.uniform(0.0, 30.0)))
        slots = kbest_model.kbest_vector(r, z, layers, mod)
        best = slots[0][0]
        c1 = z[1] - sum(r[1][k] * best[k] for k in range(2, 8))
        candidates = zigzag(c1, r[1][1], mod)
        for t, (index, position) in enumerate(kbest_model.ALT_PLACES[1]):
            alt = None if slots[index] is None else slots[index][position]
            flips = flip_list(candidates, best[1], mod, t)
            if t > mod or not flips:
                assert alt is None, f"vector {n} bit {t}: {alt} without a differing child"
                continue
            assert alt is not None, f"vector {n} bit {t}: no alternative, differing children {flips}"
            a1 = flips[0]
            c0 = z[0] - sum(r[0][k] * best[k] for k in range(2, 8)) - r[0][1] * a1
            a0 = zigzag(c0, r[0][0], mod)[0]
            path = [a0, a1] + best[2:]
            assert alt == (a0, a1, direct_ped(r, z, path, layers)), f"vector {n} bit {t}"
            present += 1
        if mod < 3:
            # a list of every point always holds a flip
            assert all(slots[index] is not None and slots[index][position] is not None
                       for index, position in kbest_model.ALT_PLACES[1][:mod + 1])
    assert present > VECTORS


def test_column1_alternatives_fill_missing_counter_hypotheses():
    """Bits of the last two levels without a counter-hypothesis become rarer, and never more common."""
    from model import soft_model

    rng = np.random.default_rng(SEED_MODEL_CLIPPED)
    missing = {"with": [0] * 4, "without": [0] * 4}
    for n in range(VECTORS):
        layers, mod = 1 + n % 4, (n // 4) % 4
        r, z = random_channel(rng, layers, mod, CLIPPED_SNR_DB)
        counts = {}
        for key, columns in (("with", (0, 1)), ("without", (0,))):
            d0, d1 = soft_model.min_distances(kbest_model.kbest_vector(r, z, layers, mod, columns), mod)
            counts[key] = sum(d0[i] is None or d1[i] is None
                              for j in (0, 1) for i in range(4 * j, 4 * j + mod + 1))
            missing[key][mod] += counts[key]
        assert counts["with"] <= counts["without"]
    print(f"last two levels, bits without a counter-hypothesis by modulation: with {missing['with']}, "
          f"without the column-1 alternatives {missing['without']}")
    # QPSK keeps both column-1 values among the survivors, the larger constellations lose some
    for mod in (1, 2, 3):
        assert missing["without"][mod] > 0
        assert missing["with"][mod] <= missing["without"][mod] // 4


def next_children(r, z, mod, level, trace):
    """Distance and path of every parent's first unpopped child at an active level, from the survivors' paths."""
    survivors, _, children, parents = trace[level]
    column = level - 1
    popped = [0] * len(children)
    for entry in survivors:
        if entry is not None:
            popped[entry[1]] += 1
    left = []
    for tag, parent in enumerate(parents):
        if parent is None or popped[tag] >= len(children[tag]):
            continue
        c = z[column] - sum(r[column][k] * parent.syms[k] for k in range(column + 1, 8))
        symbol = zigzag(c, r[column][column], mod)[popped[tag]]
        left.append((min(parent.ped + ((c - r[column][column] * symbol) ** 2 >> 6), kbest_model.PED_MAX),
                     parent.syms[:column] + [symbol] + parent.syms[column + 1:]))
    return sorted(left, key=lambda entry: entry[0])


def first_child_completion(r, z, path, level, mod):
    """Columns below `level` by the nearest point of each cancelled row, from the top down."""
    path = list(path)
    for column in range(level - 2, -1, -1):
        c = z[column] - sum(r[column][k] * path[k] for k in range(column + 1, 8))
        path[column] = zigzag(c, r[column][column], mod)[0]
    return path


def test_third_lane_ranks_and_completion():
    """Lane 2 rebuilt from the survivors alone: the second and third smallest next children, completed.

    Ties between the next children are left to the search's own order, so a tied rank only has to
    match in distance and be one of the tied paths.
    """
    rng = np.random.default_rng(SEED_MODEL_THIRD_LANE)
    present = [0] * 4
    for n in range(2 * VECTORS):
        layers, mod = 1 + n % 4, (n // 4) % 4
        r, z = random_channel(rng, layers, mod, float(rng.uniform(0.0, 30.0)))
        slots = kbest_model.kbest_vector(r, z, layers, mod)
        trace = kbest_model.kbest_trace(r, z, layers, mod)
        assert slots[kbest_model.slot_index(0, 2)] is None and slots[kbest_model.slot_index(1, 2)] is None
        for level in kbest_model.THIRD_LANE_LEVELS:
            left = next_children(r, z, mod, level, trace) if level <= 2 * layers else []
            for rank in kbest_model.THIRD_LANE_RANKS:
                slot = slots[kbest_model.slot_index(kbest_model.third_lane_cycle(level, rank), 2)]
                if len(left) < rank:
                    assert slot is None, f"vector {n} level {level} rank {rank}: {slot} from {len(left)} entries"
                    continue
                assert slot is not None, f"vector {n} level {level} rank {rank}: missing"
                path, ped = slot
                distance = left[rank - 1][0]
                tied = [entry[1] for entry in left if entry[0] == distance]
                assert path[level - 1:] in [entry[level - 1:] for entry in tied], f"vector {n} level {level}"
                assert all(path[j] == 0 for j in range(2 * layers, 8))
                assert path == first_child_completion(r, z, path, level, mod), f"vector {n} level {level} rank {rank}"
                assert ped == direct_ped(r, z, path, layers)
                present[mod] += 1
    print(f"lane-2 paths by modulation: {present}")
    assert all(count > VECTORS // 4 for count in present)


def test_third_lane_keeps_lanes_0_and_1():
    rng = np.random.default_rng(SEED_MODEL_THIRD_LANE + 10)
    for n in range(VECTORS):
        layers, mod = 1 + n % 4, (n // 4) % 4
        r, z = random_channel(rng, layers, mod, float(rng.uniform(0.0, 30.0)))
        full = kbest_model.kbest_vector(r, z, layers, mod)
        without = kbest_model.kbest_vector(r, z, layers, mod, third_lane=False)
        assert full[:kbest_model.THIRD_LANE_BASE] == without[:kbest_model.THIRD_LANE_BASE]
        assert without[kbest_model.THIRD_LANE_BASE:] == [None] * kbest_model.WINDOW_CYCLES
        if layers <= 2:
            assert full == without


def test_third_lane_fills_missing_counter_hypotheses():
    """Bits of columns 2 to 7 without a counter-hypothesis become rarer at four layers, and never more common."""
    from model import soft_model

    rng = np.random.default_rng(SEED_MODEL_THIRD_LANE_CLIPPED)
    missing = {"with": [0] * 4, "without": [0] * 4}
    for n in range(VECTORS):
        mod = n % 4
        r, z = random_channel(rng, 4, mod, CLIPPED_SNR_DB)
        counts = {}
        for key, third_lane in (("with", True), ("without", False)):
            slots = kbest_model.kbest_vector(r, z, 4, mod, third_lane=third_lane)
            d0, d1 = soft_model.min_distances(slots, mod)
            counts[key] = sum(d0[i] is None or d1[i] is None
                              for j in range(2, 8) for i in range(4 * j, 4 * j + mod + 1))
            missing[key][mod] += counts[key]
        assert counts["with"] <= counts["without"]
    print(f"columns 2 to 7, bits without a counter-hypothesis by modulation: with {missing['with']}, "
          f"without the third lane {missing['without']}")
    for mod in (1, 2, 3):
        assert missing["with"][mod] < missing["without"][mod]


def test_float_kbest_matches_exhaustive_search():
    rng = np.random.default_rng(SEED_MODEL_FLOAT)
    for layers, mod in ((1, 1), (2, 0), (2, 1)):
        q = 2 << mod
        r, z = random_channel(rng, layers, mod, 5.0)
        rf = np.array(r, dtype=float) / 128
        zf = np.array(z, dtype=float) / 128
        best = None
        for a in itertools.product(range(-(q - 1), q, 2), repeat=2 * layers):
            path = list(a) + [0] * (8 - 2 * layers)
            d = float(np.sum((zf[:2 * layers] - rf[:2 * layers, :] @ np.array(path)) ** 2))
            if best is None or d < best[1]:
                best = (path, d)
        found = kbest_model.kbest_float(rf, zf, layers, mod, q ** (2 * layers))
        assert found[0][0] == best[0]
        assert abs(found[0][1] - best[1]) < 1e-9


def test_bit_exact_best_path_agrees_with_float():
    rng = np.random.default_rng(SEED_MODEL_FLOAT + 1)
    agree = 0
    for n in range(VECTORS):
        layers, mod = 1 + n % 4, (n // 4) % 4
        r, z = random_channel(rng, layers, mod, 25.0)
        fixed = kbest_model.kbest_vector(r, z, layers, mod)[0][0]
        rf = np.array(r, dtype=float) / 128
        zf = np.array(z, dtype=float) / 128
        agree += fixed == kbest_model.kbest_float(rf, zf, layers, mod, kbest_model.K)[0][0]
    assert agree >= FLOAT_AGREEMENT * VECTORS


def test_children_in_distance_order():
    rng = np.random.default_rng(SEED_MODEL_ORDER)
    for _ in range(2000):
        d = int(rng.integers(0, 400))
        b = int(rng.integers(-6000, 6000))
        q = int(2 << rng.integers(0, 4))
        points = kbest_model.child_points(b, d, q)
        assert len(points) == min(q, kbest_model.CHILDREN)
        assert len(set(points)) == len(points)
        dist = [abs(b - d * (2 * p - 15)) for p in points]
        assert dist == sorted(dist)
        rest = [p for p in range(8 - q // 2, 8 + q // 2) if p not in points]
        assert all(abs(b - d * (2 * p - 15)) >= dist[-1] for p in rest)


def test_review_case_partial_distance_inverts():
    eye = [[128 if i == j else 0 for j in range(8)] for i in range(8)]
    z = [538, 538, 538, 128, 128, 128, 128, 128]
    trace = kbest_model.kbest_trace(eye, z, 4, 1)
    discarded = trace[4][1]
    slots = kbest_model.kbest_vector(eye, z, 4, 1)
    assert discarded.ped < slots[0][1]
    assert slots[2 * 2 + 1][1] > slots[0][1]
