import itertools

import numpy as np
import pytest

from model import float_ref as ref
from model import qr_model

SEED_ORDER_SEPARATED = 4301
SEED_ORDER_FEWER_LAYERS = 4302
SEED_ORDER_EQUAL_COLUMNS = 4303
SEED_ORDER_ORTHOGONAL = 4304
SEED_ORDER_FULL_SCALE = 4305
SEED_ORDER_SCALAR = 4306
SEED_ORDER_ILLEGAL_LAYERS = 4307

TILES = 3000
# a tile counts as separated when, at every position, the two best candidates differ by this
# fraction of their post-cancellation power
SEPARATION = 0.01
SEPARATED_SHARE_MIN = 0.9
# rms entry amplitude in sample units, from 26 dB below unit gain to full scale
AMPLITUDES = (0.05, 0.25, 1.0, 4.0, 16.0, 64.0)
CODE_MIN = -(1 << 15)
CODE_MAX = (1 << 15) - 1
HADAMARD = np.array([[1, 1, 1, 1], [1, -1, 1, -1], [1, 1, -1, -1], [1, -1, -1, 1]])


def codes(values):
    return (np.clip(np.rint(values.real), CODE_MIN, CODE_MAX)
            + 1j * np.clip(np.rint(values.imag), CODE_MIN, CODE_MAX))


def rayleigh_codes(rng, count, amplitude):
    h = (rng.standard_normal((count, 4, 4)) + 1j * rng.standard_normal((count, 4, 4))) / np.sqrt(2)
    return codes(h * amplitude * (1 << qr_model.SAMPLE_FRAC))


def order_of(h, layers):
    _, perm, _ = qr_model.detection_order(np.asarray(h)[None], layers)
    return [int(p) for p in perm[0]]


def scalar_order(h, layers):
    """The five integer steps written out per tile with Python integers, which cannot overflow."""
    active = min(layers, 4)
    re = [[int(h[r][l].real) if l < active else 0 for l in range(4)] for r in range(4)]
    im = [[int(h[r][l].imag) if l < active else 0 for l in range(4)] for r in range(4)]
    d = [sum(re[r][l] ** 2 + im[r][l] ** 2 for r in range(4)) for l in range(4)]
    g = {}
    for l, m in itertools.combinations(range(4), 2):
        g[l, m] = (sum(re[r][l] * re[r][m] + im[r][l] * im[r][m] for r in range(4)),
                   sum(re[r][l] * im[r][m] - im[r][l] * re[r][m] for r in range(4)))
    s = (d[0] | d[1] | d[2] | d[3]).bit_length() - 16

    def scale(value):
        return value << -s if s < 0 else value >> s

    big_d = [scale(value) for value in d]
    a = {key: scale(value[0]) for key, value in g.items()}
    b = {key: scale(value[1]) for key, value in g.items()}
    p = {key: a[key] ** 2 + b[key] ** 2 for key in g}
    minor = {(l,): big_d[l] for l in range(4)}
    for l, m in g:
        minor[l, m] = big_d[l] * big_d[m] - p[l, m]
    for i, j, k in itertools.combinations(range(4), 3):
        t_re = (a[i, j] * a[j, k] - b[i, j] * b[j, k]) >> 16
        t_im = (a[i, j] * b[j, k] + b[i, j] * a[j, k]) >> 16
        minor[i, j, k] = (big_d[i] * (minor[j, k] >> 16) - big_d[j] * (p[i, k] >> 16)
                          - big_d[k] * (p[i, j] >> 16) + 2 * (t_re * a[i, k] + t_im * b[i, k]))
    assert all(-(1 << 36) <= value < (1 << 36) for value in minor.values())

    left = list(range(active))
    order = list(range(4))
    for position in range(active - 1, 0, -1):
        best = None
        for layer in left:
            value = minor[tuple(x for x in left if x != layer)]
            if best is None or value <= best[0]:
                best = (value, layer)
        order[position] = best[1]
        left.remove(best[1])
    if left:
        order[0] = left[0]
    return order


@pytest.mark.parametrize("amplitude", AMPLITUDES)
def test_separated_channels_follow_float_vblast(amplitude):
    rng = np.random.default_rng(SEED_ORDER_SEPARATED + int(amplitude * 10))
    h = rayleigh_codes(rng, TILES, amplitude)
    _, perm, _ = qr_model.detection_order(h, 4)
    separated = 0
    for tile in range(TILES):
        expected, gap = ref.nulling_order(h[tile], 4)
        if gap > SEPARATION:
            separated += 1
            assert list(perm[tile]) == expected, f"tile {tile}: {list(perm[tile])}, float {expected}, gap {gap:.4f}"
    assert separated >= SEPARATED_SHARE_MIN * TILES, f"only {separated} separated tiles"


@pytest.mark.parametrize("layers", [1, 2, 3])
def test_fewer_layers_keep_inactive_in_place(layers):
    rng = np.random.default_rng(SEED_ORDER_FEWER_LAYERS + layers)
    h = rayleigh_codes(rng, 500, 1.0)
    noisy = h.copy()
    noisy[:, :, layers:] = codes(rng.uniform(-1, 1, (500, 4, 4 - layers)) * (1 << 15)
                                 + 1j * rng.uniform(-1, 1, (500, 4, 4 - layers)) * (1 << 15))
    rank, perm, active = qr_model.detection_order(noisy, layers)
    zeroed = h.copy()
    zeroed[:, :, layers:] = 0
    assert np.array_equal(perm, qr_model.detection_order(zeroed, layers)[1]), "inactive columns changed the order"
    assert np.array_equal(active, np.broadcast_to(np.arange(4) < layers, (500, 4)))
    assert np.all(rank[:, layers:] == np.arange(layers, 4)) and np.all(perm[:, layers:] == np.arange(layers, 4))
    assert np.all(np.sort(perm[:, :layers], axis=1) == np.arange(layers))
    checked = 0
    for tile in range(500):
        expected, gap = ref.nulling_order(h[tile], layers)
        if gap > SEPARATION:
            checked += 1
            assert list(perm[tile]) == expected
    assert checked >= SEPARATED_SHARE_MIN * 500


def test_orthogonal_columns_in_increasing_norm():
    rng = np.random.default_rng(SEED_ORDER_ORTHOGONAL)
    for _ in range(50):
        gains = rng.permutation([3, 7, 20, 61]) * int(rng.choice([4, 30, 128]))
        phases = 1j ** rng.integers(0, 4, 4)
        h = HADAMARD * gains[None, :] * phases[None, :]
        assert order_of(h, 4) == [int(x) for x in np.argsort(gains)]


def test_reversed_norms_give_full_reversal():
    h = HADAMARD * np.array([400, 200, 100, 50])[None, :]
    assert order_of(h, 4) == [3, 2, 1, 0]


def test_equal_norm_ties_keep_lower_index_nearer_position_zero():
    assert order_of(HADAMARD * 100, 4) == [0, 1, 2, 3]
    # block-shifted diagonals that are multiples of 2^8, so the narrowed products are exact
    # and layers 0 and 2 tie exactly
    assert order_of(HADAMARD * np.array([768, 256, 768, 512])[None, :], 4) == [1, 3, 0, 2]
    assert order_of(np.eye(4) * (1000 + 1000j), 4) == [0, 1, 2, 3]


@pytest.mark.parametrize("layers", range(8))
def test_zero_channel_gives_identity(layers):
    assert order_of(np.zeros((4, 4)), layers) == [0, 1, 2, 3]


def test_equal_columns_are_detected_last():
    rng = np.random.default_rng(SEED_ORDER_EQUAL_COLUMNS)
    for _ in range(200):
        layers = int(rng.integers(3, 5))
        h = rayleigh_codes(rng, 1, float(rng.choice([0.5, 2.0, 16.0])))[0]
        first, second = sorted(rng.choice(layers, 2, replace=False))
        h[:, second] = h[:, first]
        active = np.arange(4) < layers
        minor, _ = qr_model.gram_minors(h.real[None].astype(np.int64), h.imag[None].astype(np.int64),
                                        active[None])
        assert minor[0, (1 << first) | (1 << second)] == 0
        assert order_of(h, layers)[:2] == [first, second]
    h = rayleigh_codes(rng, 1, 1.0)[0]
    h[:, 1] = h[:, 0]
    assert order_of(h, 2) == [0, 1, 2, 3]


@pytest.mark.parametrize("layers", [5, 6, 7])
def test_illegal_layer_counts_act_as_four(layers):
    rng = np.random.default_rng(SEED_ORDER_ILLEGAL_LAYERS)
    h = rayleigh_codes(rng, 200, 2.0)
    rank, perm, active = qr_model.detection_order(h, layers)
    reference = qr_model.detection_order(h, 4)
    assert np.all(active)
    assert np.array_equal(perm, reference[1]) and np.array_equal(rank, reference[0])


def test_no_layer_is_identity_with_zero_state():
    rng = np.random.default_rng(SEED_ORDER_ILLEGAL_LAYERS)
    h = rayleigh_codes(rng, 20, 2.0)
    rank, perm, active = qr_model.detection_order(h, 0)
    assert not np.any(active)
    assert np.all(perm == np.arange(4)) and np.all(rank == np.arange(4))
    r, _, perm = qr_model.qr_batch(h, np.zeros((20, 4, 4)), 0, 2)
    assert np.all(r == 0) and np.all(perm == np.arange(4))


def test_full_scale_codes_stay_in_range():
    rng = np.random.default_rng(SEED_ORDER_FULL_SCALE)
    corner = rng.choice([CODE_MIN, CODE_MAX], (20000, 4, 4)) + 1j * rng.choice([CODE_MIN, CODE_MAX], (20000, 4, 4))
    extreme = np.full((1, 4, 4), CODE_MIN + 1j * CODE_MIN)
    mixed = rayleigh_codes(rng, 20000, 64.0)
    for h in (corner, extreme, mixed):
        active = np.ones((h.shape[0], 4), dtype=bool)
        minor, shift = qr_model.gram_minors(h.real.astype(np.int64), h.imag.astype(np.int64), active)
        singles = minor[:, [1, 2, 4, 8]]
        assert singles.min() >= 0 and singles.max() < (1 << 16)
        assert -16 <= shift.min() and shift.max() <= 18 and np.abs(minor).max() < (1 << 36)
        qr_model.detection_order(h, 4)
    # 4 rows of 2 x 2^30 make d_l = 2^33, a 34-bit value, so the block shift is 18
    _, shift = qr_model.gram_minors(extreme.real.astype(np.int64), extreme.imag.astype(np.int64),
                                    np.ones((1, 4), dtype=bool))
    assert shift[0] == 18
    assert order_of(extreme[0], 4) == [0, 1, 2, 3]


def test_vectorized_model_matches_scalar_steps():
    rng = np.random.default_rng(SEED_ORDER_SCALAR)
    draws = [rayleigh_codes(rng, 400, amplitude) for amplitude in (0.05, 0.3, 1.0, 8.0, 64.0)]
    corner = rng.choice([CODE_MIN, CODE_MAX, 0, 1, -1], (400, 4, 4)) + 1j * rng.choice([CODE_MIN, CODE_MAX, 0], (400, 4, 4))
    collinear = draws[2].copy()
    collinear[:, :, 3] = collinear[:, :, 1] * 1j
    for h in draws + [corner, collinear]:
        layers = rng.integers(0, 8, h.shape[0])
        _, perm, _ = qr_model.detection_order(h, layers)
        for tile in range(h.shape[0]):
            assert list(perm[tile]) == scalar_order(h[tile], int(layers[tile])), f"tile {tile}, layers {layers[tile]}"
