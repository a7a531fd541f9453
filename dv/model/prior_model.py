"""Bit-exact model of the a priori input of the lane: prior scaling, penalty tables, child thresholds.

The search and the soft output take the objects built here through their optional prior
arguments (kbest_model.kbest_vector, soft_model.soft_vector, lane_model.lane_tile).
"""

from fractions import Fraction

from model import kbest_model, nrec_model, soft_model

# word lengths chosen by the prior study (dv/model/prior_study.py)
PRIOR_GAIN_W = 8
THRESHOLD_FRAC = 0
RECIP_W = 3

PRIOR_W = 22
PRIOR_MAX = (1 << PRIOR_W) - 1
PORT_LLR_MAX = 127
PORT_FRAC = 2
PED_FRAC = 8
# port code to the 13-bit internal format, 2 to 7 fractional bits
PORT_TO_INTERNAL = 5
# 1/c^2 of QPSK to 256-QAM, exact integers
INV_C2 = (2, 10, 42, 170)
# b and the thresholds compare within the 24-bit signed range of the residual registers
RESIDUAL_W = 24
SCALE_FRAC = 4
NVAR_FRAC = nrec_model.NVAR_FRAC
POINTS = 16


class PriorGain:
    """Prior gain G * 2^exp, PED codes per port LLR code, G of PRIOR_GAIN_W bits or fewer."""

    __slots__ = ("mant", "exp")

    def __init__(self, mant, exp):
        self.mant = mant
        self.exp = exp

    def value(self):
        return self.mant * 2.0 ** self.exp


def round_shift(value, shift):
    """value * 2^shift for shift >= 0, else round half up of value / 2^-shift."""
    if shift >= 0:
        return value << shift
    return (value + (1 << (-shift - 1))) >> -shift


def normalize(value, exp, width):
    """Round a nonnegative integer to `width` significant bits, returning (mantissa, exponent)."""
    extra = value.bit_length() - width
    if extra <= 0:
        return value, exp
    mant = round_shift(value, -extra)
    if mant >> width:
        mant >>= 1
        extra += 1
    return mant, exp + extra


def scale_reciprocal(scale):
    """1/scale = mant / 2^15 * 2^exp from the Newton-Raphson reciprocal unit, scale code 1 to 255."""
    # scale code s (4 fraction bits) enters as a variance code (12 fraction bits) of the same value
    return nrec_model.nrec(scale << (NVAR_FRAC - SCALE_FRAC))


def prior_gain(mod, scale, nvar=None, irc_exponent=None, gain_w=PRIOR_GAIN_W):
    """Gain that takes a port LLR code to PED codes: nvar / (c^2 scale), or 2^(2e) / (c^2 scale) for IRC.

    nvar is the allocation's noise variance code, irc_exponent the tile's whitening
    exponent e. A scale of 0 or a variance of 0 gives a zero gain, so the priors are
    ignored.
    """
    if (irc_exponent is None) == (nvar is None):
        raise ValueError("give exactly one of nvar and irc_exponent")
    if scale == 0 or nvar == 0:
        return PriorGain(0, 0)
    recip_mant, recip_exp = scale_reciprocal(scale)

    exp = recip_exp - nrec_model.MANT_FRAC - PORT_FRAC + PED_FRAC
    if irc_exponent is None:
        product = nvar * INV_C2[mod] * recip_mant
        exp -= NVAR_FRAC
    else:
        product = INV_C2[mod] * recip_mant
        exp += 2 * irc_exponent
    return PriorGain(*normalize(product, exp, gain_w))


def exact_gain(mod, scale, nvar=None, irc_exponent=None):
    """The prior gain as an exact fraction, for references."""
    if scale == 0 or nvar == 0:
        return Fraction(0)
    noise = Fraction(nvar, 1 << NVAR_FRAC) if irc_exponent is None else Fraction(2) ** (2 * irc_exponent)
    return noise * INV_C2[mod] * Fraction(1 << SCALE_FRAC, scale) * Fraction(1 << PED_FRAC, 1 << PORT_FRAC)


def scale_prior(magnitude, gain):
    """PED code of one prior LLR magnitude, rounded and saturated at PRIOR_MAX."""
    return min(round_shift(magnitude * gain.mant, gain.exp), PRIOR_MAX)


def level_bits(column, mod):
    """LLR indices l*8+b of PAM bits t = 0..m-1 of original real column `column`."""
    return [soft_model.output_index(column, t) for t in range(soft_model.bits_per_component(mod))]


def penalty_table(magnitudes, llrs, column, mod):
    """Penalty of every PAM point p (a = 2p-15) of the modulation at one level, None outside it.

    magnitudes are the scaled prior magnitudes and llrs the port codes, both by index l*8+b.
    A point pays the magnitude of every prior whose sign disagrees with its bit.
    """
    q = kbest_model.pam_points(mod)
    pmin, pmax = 8 - q // 2, 7 + q // 2
    indices = level_bits(column, mod)
    table = [None] * POINTS
    for p in range(pmin, pmax + 1):
        total = 0
        for t, bit in enumerate(soft_model.pam_bits(2 * p - 15, mod)[:len(indices)]):
            llr = llrs[indices[t]]
            if (llr > 0 and bit) or (llr < 0 and not bit):
                total += magnitudes[indices[t]]
        table[p] = total
    return table


def diagonal_reciprocal(r_diag, recip_w=RECIP_W):
    """1/r_diag of an R code, mantissa of recip_w bits and exponent, None for a zero diagonal."""
    if r_diag <= 0:
        return None
    mant, exp = nrec_model.nrec(r_diag)
    # nrec gives 2^12 / r_diag with a Q1.15 mantissa
    mant, shift = normalize(mant, 0, recip_w)
    return mant, exp - nrec_model.NVAR_FRAC - nrec_model.MANT_FRAC + shift


class LevelOrder:
    """Penalties and child thresholds of one real level of one vector.

    thresholds[p][p2] for p < p2 is compared with b << frac, p ranks ahead of p2
    when b << frac is below it. Thresholds are saturated at the residual range.
    """

    def __init__(self, penalties, r_diag, frac=THRESHOLD_FRAC, recip_w=RECIP_W):
        self.penalties = penalties
        self.frac = frac
        self.points = [p for p in range(POINTS) if penalties[p] is not None]
        limit = 1 << (RESIDUAL_W - 1 + frac)
        recip = diagonal_reciprocal(r_diag, recip_w)

        # per point u = 16 P / r in b's units with frac more fraction bits, the one rounded term
        units = {}
        for p in self.points:
            if recip is None:
                units[p] = 0
            else:
                mant, exp = recip
                units[p] = round_shift(penalties[p] * mant, exp + 4 + frac)

        self.thresholds = {}
        self.units = units
        for i, p in enumerate(self.points):
            for p2 in self.points[i + 1:]:
                if recip is None:
                    step = penalties[p2] - penalties[p]
                    value = limit if step > 0 else -limit if step < 0 else 0
                else:
                    k = p2 - p
                    midpoint = r_diag * (p + p2 - 15)
                    # exact ceiling of the constant divide, so the order is that of one key per point
                    value = (midpoint << frac) - ((units[p] - units[p2]) // k)
                    value = max(-limit, min(limit, value))
                self.thresholds[(p, p2)] = value

    def order(self, b):
        """Point indices in child order: the count of points ranked ahead is each point's position."""
        key = b << self.frac
        ahead = [0] * POINTS
        for (p, p2), threshold in self.thresholds.items():
            if key < threshold:
                ahead[p2] += 1
            else:
                ahead[p] += 1
        ranked = [None] * len(self.points)
        for p in self.points:
            if ranked[ahead[p]] is not None:
                raise AssertionError("two children share a rank")
            ranked[ahead[p]] = p
        return ranked


class VectorPrior:
    """The search's view of one vector's priors: the ordered children of a parent at a level."""

    def __init__(self, levels):
        self.levels = levels

    def children(self, col, b):
        level = self.levels[col]
        return [(p, level.penalties[p]) for p in level.order(b)[:kbest_model.CHILDREN]]


def scaled_magnitudes(llrs, gain):
    return [scale_prior(abs(llr), gain) for llr in llrs]


def vector_prior(llrs, gain, r, perm, layers, mod, frac=THRESHOLD_FRAC, recip_w=RECIP_W):
    """VectorPrior of one vector from its 32 port LLR codes (index l*8+b) and the tile's R and order."""
    magnitudes = scaled_magnitudes(llrs, gain)
    columns = soft_model.decode_perm(perm)
    levels = [None] * kbest_model.LEVELS
    for j in range(2 * layers):
        penalties = penalty_table(magnitudes, llrs, columns[j], mod)
        levels[j] = LevelOrder(penalties, int(r[j][j]), frac, recip_w)
    return VectorPrior(levels)


def internal_priors(llrs):
    """Port codes in the 13-bit internal format, for the extrinsic subtraction."""
    return [llr << PORT_TO_INTERNAL for llr in llrs]


class TilePrior:
    """Priors of one tile: four vectors of 32 port codes and the prior gain."""

    def __init__(self, llrs, gain, frac=THRESHOLD_FRAC, recip_w=RECIP_W):
        self.llrs = [[int(x) for x in vector] for vector in llrs]
        self.gain = gain
        self.frac = frac
        self.recip_w = recip_w

    def vector(self, v, r, perm, layers, mod):
        """Search prior and internal priors of vector v."""
        search = vector_prior(self.llrs[v], self.gain, r, perm, layers, mod, self.frac, self.recip_w)
        return search, internal_priors(self.llrs[v])


# floating-point reference of the same rule: exact penalties and the exact order of the total metric

class ExactVectorPrior:
    """Exact penalties (floats) and children sorted by (b - r a)^2 + 64 P, ties to the larger point.

    A zero diagonal sorts by penalty, ties to the larger point for b >= 0 and the
    smaller one for b < 0, which is the limit of the threshold rule.
    """

    def __init__(self, llrs, gain, r, perm, layers, mod):
        magnitudes = [abs(llr) * float(gain) for llr in llrs]
        columns = soft_model.decode_perm(perm)
        self.diagonal = [int(r[j][j]) for j in range(kbest_model.LEVELS)]
        self.penalties = [None] * kbest_model.LEVELS
        for j in range(2 * layers):
            self.penalties[j] = penalty_table(magnitudes, llrs, columns[j], mod)

    def children(self, col, b):
        penalties = self.penalties[col]
        d = self.diagonal[col]
        points = [p for p in range(POINTS) if penalties[p] is not None]
        if d == 0:
            direction = -1 if b >= 0 else 1
            points.sort(key=lambda p: (penalties[p], direction * p))
        else:
            points.sort(key=lambda p: ((b - d * (2 * p - 15)) ** 2 + 64 * penalties[p], -p))
        return [(p, penalties[p]) for p in points[:kbest_model.CHILDREN]]


def exact_llrs(cands, layers, mod, scale, nrec, perm, llrs):
    """A posteriori and extrinsic LLRs in LLR units (floats, index l*8+b) of a window, without rounding.

    A bit without a counter-hypothesis takes the internal clip value with the sign of the
    best path's bit, as the soft-output unit does.
    """
    clip = soft_model.LLR_MAX / float(1 << 7)
    d0, d1 = soft_model.min_distances(cands, mod)
    best_bits = soft_model.column_bits(cands[0][0], mod)
    gain = soft_model.nrec_value(nrec) * scale / float(1 << SCALE_FRAC) / INV_C2[mod] / 256.0
    columns = soft_model.decode_perm(perm)
    app = [0.0] * soft_model.LLR_N
    extrinsic = [0.0] * soft_model.LLR_N
    for j in range(2 * layers):
        for t in range(soft_model.bits_per_component(mod)):
            i = j * soft_model.COLUMN_BITS + t
            if d0[i] is None or d1[i] is None:
                value = -clip if best_bits[i] else clip
            else:
                value = (d1[i] - d0[i]) * gain
            index = soft_model.output_index(columns[j], t)
            app[index] = value
            extrinsic[index] = value - llrs[index] / 4.0
    return app, extrinsic
