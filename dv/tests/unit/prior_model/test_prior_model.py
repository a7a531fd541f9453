from fractions import Fraction

import numpy as np
import pytest

from model import float_ref, kbest_model, lane_model, nrec_model, prior_model, prior_study, qr_real_model, soft_model

SEED_ZERO_PRIORS = 6201
SEED_ORDER = 6202
SEED_PENALTIES = 6203
SEED_GAIN = 6204
SEED_EXTRINSIC = 6205
SEED_FLOAT_SEARCH = 6206

TILES_PER_MODE = 6
RECIPROCAL_ERROR = 2.0e-5
FLOAT_SNR_INDEX = 0
FLOAT_STRENGTH_INDEX = 1
FLOAT_TILES = 12


def random_codes(rng, shape, gain):
    values = (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) * gain
    return prior_study.codes_of(values)


def random_tiles(rng, layers, count):
    h = random_codes(rng, (count, 4, 4), 0.5)
    h[:, :, layers:] = 0
    y = random_codes(rng, (count, 4, 4), float(rng.uniform(0.3, 2.0)))
    return h, y


def random_priors(rng, layers, mod, limit=prior_model.PORT_LLR_MAX):
    llrs = [0] * soft_model.LLR_N
    for layer in range(layers):
        for b in range(2 * (mod + 1)):
            llrs[layer * soft_model.BITS_MAX + b] = int(rng.integers(-limit, limit + 1))
    return llrs


def random_gain(rng, mod):
    scale = int(rng.integers(1, 256))
    if rng.random() < 0.3:
        return prior_model.prior_gain(mod, scale, irc_exponent=int(rng.integers(-4, 5)))
    return prior_model.prior_gain(mod, scale, nvar=int(rng.integers(1, 1 << 16)) >> int(rng.integers(0, 12)))


def test_zero_priors_give_the_live_paths_and_llrs():
    rng = np.random.default_rng(SEED_ZERO_PRIORS)
    vectors = 0
    for layers in range(1, 5):
        for mod in range(4):
            h, y = random_tiles(rng, layers, TILES_PER_MODE)
            r, z, perm = qr_real_model.qr_batch(h, y, layers, mod)
            for t in range(TILES_PER_MODE):
                gain = random_gain(rng, mod)
                scale = int(rng.integers(1, 256))
                nrec = soft_model.nrec_code(int(rng.integers(1 << 15, 1 << 16)), int(rng.integers(-8, 8)))
                tile_r = [[int(v) for v in row] for row in r[t]]
                for v in range(4):
                    prior = prior_model.vector_prior([0] * soft_model.LLR_N, gain, tile_r, perm[t], layers, mod)
                    live = kbest_model.kbest_vector(tile_r, z[t, v], layers, mod)
                    replay = kbest_model.kbest_vector(tile_r, z[t, v], layers, mod, prior=prior)
                    assert replay == live
                    vectors += 1
                tile_prior = prior_model.TilePrior([[0] * soft_model.LLR_N] * 4, gain)
                live = lane_model.lane_tile(h[t], y[t], layers, mod, scale, nrec, False)
                assert lane_model.lane_tile(h[t], y[t], layers, mod, scale, nrec, False, prior=tile_prior) == live
    assert vectors == 16 * TILES_PER_MODE * 4


@pytest.mark.parametrize("diagonal", [0, 1, 2, 3, 7, 64, 128, 1000, 32767])
def test_zero_penalties_give_the_schnorr_euchner_order(diagonal):
    """Every b around every midpoint and beyond the constellation, ties included."""
    for mod in range(4):
        q = kbest_model.pam_points(mod)
        penalties = [0 if 8 - q // 2 <= p <= 7 + q // 2 else None for p in range(prior_model.POINTS)]
        for frac in (0, 1, 3):
            level = prior_model.LevelOrder(penalties, diagonal, frac)
            values = {0, 1, -1, 1 << 22, -(1 << 22)}
            for m in range(-17, 18):
                values.update(diagonal * m + offset for offset in (-1, 0, 1))
            for b in values:
                expected = kbest_model.child_points(b, diagonal, q)
                assert level.order(b)[:kbest_model.CHILDREN] == expected


def exact_metric(b, diagonal, p, penalty):
    """(b - r a)^2 + 64 P in squared residual codes."""
    return (b - diagonal * (2 * p - 15)) ** 2 + 64 * penalty


def test_child_order_against_brute_force_sort():
    rng = np.random.default_rng(SEED_ORDER)
    inversions = 0
    for n in range(600):
        mod = n % 4
        frac = (0, 1, 2, 4)[n // 4 % 4]
        recip_w = (1, 3, 8, 16)[n // 16 % 4]
        q = kbest_model.pam_points(mod)
        points = list(range(8 - q // 2, 8 + q // 2))
        diagonal = 0 if n % 29 == 0 else int(rng.integers(1, 1 << int(rng.integers(1, 15))))
        llrs = random_priors(rng, 4, mod)
        magnitudes = prior_model.scaled_magnitudes(llrs, random_gain(rng, mod))
        column = int(rng.integers(0, 8))
        penalties = prior_model.penalty_table(magnitudes, llrs, column, mod)
        level = prior_model.LevelOrder(penalties, diagonal, frac, recip_w)
        limit = q * max(diagonal, 1) * 2
        for b in [int(x) for x in rng.integers(-limit, limit, 8)]:
            order = level.order(b)
            if diagonal == 0:
                direction = -1 if b >= 0 else 1
                assert order == sorted(points, key=lambda p: (penalties[p], direction * p))
                continue

            # the rank is the sort of one key per point, larger point first on a tie
            def key(p):
                return 4 * level.units[p] + ((diagonal * (2 * p - 15) ** 2 - 2 * b * (2 * p - 15)) << frac)
            assert order == sorted(points, key=lambda p: (key(p), -p))

            # against the exact total metric, an inversion only where the rounded penalties allow it
            slack = {p: abs(Fraction(4 * level.units[p] * diagonal, 1 << frac) - 64 * penalties[p]) for p in points}
            for i, p in enumerate(order):
                for p2 in order[i + 1:]:
                    ahead = exact_metric(b, diagonal, p, penalties[p])
                    behind = exact_metric(b, diagonal, p2, penalties[p2])
                    if ahead > behind or (ahead == behind and p < p2):
                        inversions += 1
                        assert ahead - behind <= slack[p] + slack[p2]

            # the one rounded term, 16 P / r with frac more fraction bits
            for p in points:
                exact = Fraction(16 * penalties[p] << frac, diagonal)
                relative = Fraction(1, 1 << recip_w) + Fraction(RECIPROCAL_ERROR)
                assert abs(level.units[p] - exact) <= exact * relative + 1
                assert level.units[p] < 1 << (prior_model.PRIOR_W + 6 + frac)
    assert inversions > 0


def test_penalty_tables_follow_the_nr_mapping():
    rng = np.random.default_rng(SEED_PENALTIES)
    for n in range(200):
        layers, mod = 1 + n % 4, n // 4 % 4
        llrs = random_priors(rng, layers, mod)
        gain = random_gain(rng, mod)
        perm = list(rng.permutation(2 * layers)) + list(range(2 * layers, 8))
        r = [[int(rng.integers(0, 2000)) if i == j else 0 for j in range(8)] for i in range(8)]
        prior = prior_model.vector_prior(llrs, gain, r, perm, layers, mod)
        values, patterns = float_ref.pam_table(mod)
        for j in range(8):
            if j >= 2 * layers:
                assert prior.levels[j] is None
                continue
            layer, quadrature = divmod(perm[j], 2)
            for value, bits in zip(values, patterns):
                expected = 0
                for t, bit in enumerate(bits):
                    llr = llrs[layer * 8 + 2 * t + quadrature]
                    if llr != 0 and bit != (llr < 0):
                        expected += prior_model.scale_prior(abs(llr), gain)
                assert prior.levels[j].penalties[(value + 15) // 2] == expected


def test_prior_gain_against_the_exact_quotient():
    rng = np.random.default_rng(SEED_GAIN)
    for n in range(2000):
        mod = n % 4
        scale = int(rng.integers(1, 256))
        width = (4, 6, prior_model.PRIOR_GAIN_W, 12)[n // 4 % 4]
        if n % 3 == 0:
            exponent = int(rng.integers(-8, 9))
            gain = prior_model.prior_gain(mod, scale, irc_exponent=exponent, gain_w=width)
            exact = prior_model.exact_gain(mod, scale, irc_exponent=exponent)
            # 2^(2e) / (c^2 scale) in PED codes per port code
            assert exact == Fraction(2) ** (2 * exponent) * prior_model.INV_C2[mod] / Fraction(scale, 16) * 64
        else:
            nvar = int(rng.integers(1, 1 << 16))
            gain = prior_model.prior_gain(mod, scale, nvar=nvar, gain_w=width)
            exact = prior_model.exact_gain(mod, scale, nvar=nvar)
            # nvar / (c^2 scale) in PED codes per port code
            assert exact == Fraction(nvar, 4096) * prior_model.INV_C2[mod] / Fraction(scale, 16) * 64
        assert gain.mant < 1 << width
        error = abs(Fraction(gain.mant) * Fraction(2) ** gain.exp / exact - 1)
        assert error <= Fraction(1, 1 << width) + Fraction(RECIPROCAL_ERROR)

    # the case of the design review: an IRC tile at LLR scale 0.75 keeps the scale
    gain = prior_model.prior_gain(1, 12, irc_exponent=1)
    assert abs(gain.value() - 4 * 10 / 0.75 * 64) <= 4 * 10 / 0.75 * 64 / (1 << prior_model.PRIOR_GAIN_W)
    assert prior_model.prior_gain(2, 0, nvar=1000).mant == 0
    assert prior_model.prior_gain(2, 16, nvar=0).mant == 0
    huge = prior_model.prior_gain(3, 1, nvar=(1 << 16) - 1)
    assert prior_model.scale_prior(127, huge) == prior_model.PRIOR_MAX
    with pytest.raises(ValueError):
        prior_model.prior_gain(1, 16)


def test_replay_llrs_are_extrinsic():
    rng = np.random.default_rng(SEED_EXTRINSIC)
    clipped = 0
    for n in range(32):
        layers, mod = 1 + n % 4, n // 4 % 4
        h, y = random_tiles(rng, layers, 1)
        scale = int(rng.integers(1, 256))
        nrec = soft_model.nrec_code(int(rng.integers(1 << 15, 1 << 16)), int(rng.integers(-2, 6)))
        priors = [random_priors(rng, layers, mod) for _ in range(4)]
        tile_prior = prior_model.TilePrior(priors, random_gain(rng, mod))
        erase = n % 8 == 7
        got = lane_model.lane_tile(h[0], y[0], layers, mod, scale, nrec, erase, prior=tile_prior)

        r, z, perm = qr_real_model.qr_tile(h[0], y[0], layers, mod)
        for v in range(4):
            search, internal = tile_prior.vector(v, r, perm, layers, mod)
            cands = kbest_model.kbest_vector(r, z[v], layers, mod, prior=search)
            app = soft_model.soft_vector(cands, layers, mod, scale, nrec, erase, perm)
            for index in range(soft_model.LLR_N):
                layer, bit = divmod(index, soft_model.BITS_MAX)
                if erase or layer >= layers or bit >= 2 * (mod + 1):
                    assert got[v][index] == 0
                    continue
                difference = app[index] - priors[v][index] * 32
                assert got[v][index] == max(-soft_model.LLR_MAX, min(soft_model.LLR_MAX, difference))
                clipped += abs(difference) > soft_model.LLR_MAX
    assert clipped > 0


def test_search_with_priors_against_the_float_reference():
    """The study's rule on a small sample of every studied modulation, and priors that help."""
    for mod in prior_study.MODS:
        rng = np.random.default_rng([SEED_FLOAT_SEARCH, mod])
        information = prior_study.MUTUAL_INFORMATION[FLOAT_STRENGTH_INDEX]
        r, z, perm, nvar_code, bits, priors = prior_study.make_cell(
            rng, mod, prior_study.SNR_DB[mod][FLOAT_SNR_INDEX], information, FLOAT_TILES)
        nrec = nrec_model.nrec_word(nvar_code)
        gain = prior_model.prior_gain(mod, prior_study.SCALE, nvar=nvar_code)
        exact = prior_model.exact_gain(mod, prior_study.SCALE, nvar=nvar_code)
        mask = prior_study.active_mask(mod)
        sent = prior_study.sent_bits(bits)[..., mask]
        fixed_app, fixed_ext, float_app, float_ext, live_app = [np.zeros(sent.shape) for _ in range(5)]
        for t in range(FLOAT_TILES):
            tile_r = [[int(v) for v in row] for row in r[t]]
            for v in range(4):
                llrs = [int(x) for x in priors[t, v]]
                app, ext, _ = prior_study.fixed_vector(tile_r, z[t, v], perm[t], mod, nrec, llrs, gain,
                                                    prior_model.RECIP_W, prior_model.THRESHOLD_FRAC)
                fixed_app[t, v], fixed_ext[t, v] = np.asarray(app)[mask], np.asarray(ext)[mask]
                app, ext = prior_study.float_vector(tile_r, z[t, v], perm[t], mod, nrec, llrs, exact)
                float_app[t, v], float_ext[t, v] = np.asarray(app)[mask], np.asarray(ext)[mask]
                cands = kbest_model.kbest_vector(tile_r, z[t, v], 4, mod)
                live = soft_model.soft_vector(cands, 4, mod, prior_study.SCALE, nrec, 0, perm[t])
                live_app[t, v] = np.asarray(live)[mask]
        agreement = float_ref.sign_agreement(fixed_ext, float_ext)
        fixed_errors = np.count_nonzero((fixed_app < 0) != (sent == 1))
        float_errors = np.count_nonzero((float_app < 0) != (sent == 1))
        live_errors = np.count_nonzero((live_app < 0) != (sent == 1))
        assert agreement >= prior_study.SIGN_AGREEMENT_MIN, (mod, agreement)
        assert fixed_errors <= float_errors * prior_study.BER_RATIO_MAX, (mod, fixed_errors, float_errors)
        assert float_errors < live_errors, (mod, float_errors, live_errors)
