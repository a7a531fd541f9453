import itertools

import numpy as np

from model import kbest_model
from test_kbest import random_channel

SEED_MODEL_PED = 5111
SEED_MODEL_FLOAT = 5112
SEED_MODEL_ORDER = 5113
SEED_MODEL_ALTERNATIVES = 5114
VECTORS = 200
FLOAT_AGREEMENT = 0.95


def direct_ped(r, z, path, layers):
    """Full-length distance of a path from R and z, level by level, as the search defines it."""
    total = 0
    for j in range(2 * layers):
        e = z[j] - sum(r[j][k] * path[k] for k in range(j, 8))
        total += (e * e) >> 6
    return min(total, kbest_model.PED_MAX)


def test_slot_distances_are_full_length():
    rng = np.random.default_rng(SEED_MODEL_PED)
    checked = 0
    for n in range(VECTORS):
        layers, mod = 1 + n % 4, (n // 4) % 4
        r, z = random_channel(rng, layers, mod, float(rng.uniform(0.0, 30.0)))
        slots = kbest_model.kbest_vector(r, z, layers, mod)
        assert slots[0] is not None
        for index, slot in enumerate(slots):
            if slot is None:
                continue
            if index in kbest_model.alternative_slots():
                paths = [(kbest_model.alternative_path(slots[0][0], alt[0]), alt[1]) for alt in slot if alt]
            else:
                paths = [slot]
            for path, ped in paths:
                assert all(path[j] == 0 for j in range(2 * layers, 8))
                assert ped == direct_ped(r, z, path, layers)
                # survivors and last-level alternatives never beat the hard decision, completed discarded paths can
                if index % 2 == 0 or index >= 2 * kbest_model.DISCARD_CYCLES:
                    assert ped >= slots[0][1]
                checked += 1
    assert checked > VECTORS * 10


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
        for t, (index, position) in enumerate(kbest_model.FLIP_PLACES):
            alt = None if slots[index] is None else slots[index][position]
            flips = [c for c in child_list[1:] if kbest_model.pam_bit(c[0], mod, t) != kbest_model.pam_bit(best[0], mod, t)]
            if t > mod or not flips:
                assert alt is None
            else:
                assert alt == flips[0]
        if mod == 3:
            assert slots[19] is not None and slots[19][1] is not None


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
