"""Bit-exact model of the soft-output unit (slv_soft)."""

from model import kbest_model

LAYERS = 4
LEVELS = 2 * LAYERS
BITS_MAX = 8
COLUMN_BITS = BITS_MAX // 2
LLR_N = LAYERS * BITS_MAX
PERM_FIELD_W = 3
LLR_MAX = 4095
PED_W = 24
NREC_MANT_W = 16
NREC_EXP_W = 6

# normalization squared: c2 = C2_MANT / 2^(16 + C2_SHIFT)
C2_MANT = (32768, 52429, 49932, 49345)
C2_SHIFT = (0, 3, 5, 7)

GAIN_W = 16
# product right shift before the gain exponent and the noise exponent:
# 7 (llr frac) - 8 (ped frac) - 15 (nrec mant) - 4 (scale) - 16 (c2 mant)
SHIFT_BASE = 36
ROUND_W = 14


def bits_per_component(mod):
    return mod + 1


def nrec_fields(nrec_code):
    """Split a noise reciprocal code into its mantissa and signed exponent."""
    mant = nrec_code & ((1 << NREC_MANT_W) - 1)
    exp = (nrec_code >> NREC_MANT_W) & ((1 << NREC_EXP_W) - 1)
    if exp >= 1 << (NREC_EXP_W - 1):
        exp -= 1 << NREC_EXP_W
    return mant, exp


def nrec_value(nrec_code):
    mant, exp = nrec_fields(nrec_code)
    return mant / 2.0**15 * 2.0**exp


def nrec_code(mant, exp):
    return (mant & 0xFFFF) | ((exp & 0x3F) << NREC_MANT_W)


def pam_bits(a, mod):
    """PAM bits t = 0..3 of one value, NR bits b = 2t (in-phase) or 2t+1 (quadrature), 0 beyond the modulation."""
    m = bits_per_component(mod)
    bits = [0] * COLUMN_BITS
    bits[0] = 1 if a < 0 else 0
    t = abs(a)
    for k in range(1, m):
        t -= 1 << (m - k)
        bits[k] = 1 if t > 0 else 0
        t = abs(t)
    return bits


def column_bits(path, mod):
    """PAM bits of a path by sorted real position j and PAM bit t, index j*4+t (0 for unused bits)."""
    m = bits_per_component(mod)
    out = [0] * (LEVELS * COLUMN_BITS)
    for j in range(LEVELS):
        out[j * COLUMN_BITS:j * COLUMN_BITS + m] = pam_bits(path[j], mod)[:m]
    return out


def output_index(column, t):
    """Index l*8+b of PAM bit t of original real column `column` in the LLR list."""
    return (column // 2) * BITS_MAX + 2 * t + column % 2


def gain(mod, scale, nrec):
    """Per-vector gain mantissa and the right shift t = rs - 1 applied to the product."""
    mant, exp = nrec_fields(nrec)
    p2 = C2_MANT[mod] * mant * scale
    if p2 == 0:
        g_mant, g_exp = 0, 0
    else:
        pos = p2.bit_length() - 1
        if pos >= GAIN_W - 1:
            g_exp = pos - (GAIN_W - 1)
            g_mant = p2 >> g_exp
        else:
            g_exp = 0
            g_mant = p2
    rs = SHIFT_BASE + C2_SHIFT[mod] - g_exp - exp
    return g_mant, rs - 1


def scale_magnitude(mag, g_mant, t):
    """Round half up of mag * g_mant / 2^(t+1), clipped at LLR_MAX."""
    prod = mag * g_mant
    if t < 0:
        big = prod != 0
        x = 0
    else:
        x = prod >> t
        big = (x >> ROUND_W) != 0
        x &= (1 << ROUND_W) - 1
    r = (x + 1) >> 1
    if big or r > LLR_MAX:
        return LLR_MAX
    return r


def decode_perm(perm):
    """Original real column at each sorted real position, from the 24-bit code or a list of 8."""
    if isinstance(perm, int):
        mask = (1 << PERM_FIELD_W) - 1
        return [(perm >> (PERM_FIELD_W * j)) & mask for j in range(LEVELS)]
    return [int(x) for x in perm]


def encode_perm(perm):
    code = 0
    for j, column in enumerate(perm):
        code |= (int(column) & ((1 << PERM_FIELD_W) - 1)) << (PERM_FIELD_W * j)
    return code


def candidate_paths(cands):
    """Every candidate of a window as (path, ped), alternatives as the full paths they stand for."""
    alternative_slots = kbest_model.alternative_slots()
    best = cands[0][0]
    for index, cand in enumerate(cands):
        if cand is None:
            continue
        if index in alternative_slots:
            for alternative in cand:
                if alternative is not None:
                    yield kbest_model.alternative_path(best, alternative), alternative[2]
            continue
        yield cand


def min_distances(cands, mod):
    """Smallest PED with each bit at 0 and at 1, index j*4+t, None where no candidate has that value.

    Every candidate, alternatives included, takes part in the minima of every bit.
    """
    d0 = [None] * (LEVELS * COLUMN_BITS)
    d1 = [None] * (LEVELS * COLUMN_BITS)
    for path, ped in candidate_paths(cands):
        for i, bit in enumerate(column_bits(path, mod)):
            table = d1 if bit else d0
            if table[i] is None or ped < table[i]:
                table[i] = ped
    return d0, d1


def sorted_llrs(cands, layers, mod, scale, nrec):
    """LLRs by sorted real position j and PAM bit t, index j*4+t, before the permutation is undone."""
    m = bits_per_component(mod)
    best_bits = column_bits(cands[0][0], mod)
    d0, d1 = min_distances(cands, mod)
    g_mant, t_shift = gain(mod, scale, nrec)
    llr = [0] * (LEVELS * COLUMN_BITS)
    for j in range(2 * layers):
        for t in range(m):
            i = j * COLUMN_BITS + t
            if d0[i] is None or d1[i] is None:
                llr[i] = -LLR_MAX if best_bits[i] else LLR_MAX
                continue
            diff = d1[i] - d0[i]
            mag = scale_magnitude(abs(diff), g_mant, t_shift)
            llr[i] = -mag if diff < 0 else mag
    return llr


def extrinsic(llr, prior):
    """A posteriori less a prior, both in the internal format, clipped like every LLR."""
    return max(-LLR_MAX, min(LLR_MAX, llr - prior))


def soft_vector(cands, layers, mod, scale, nrec, erase, perm, prior=None):
    """32 internal LLRs (index l*8+b, original layer l) of one candidate window.

    cands holds the window slots as kbest_model.kbest_vector lists them, each (path, ped)
    or None, and in the alternative slots a tuple of (a0, a1, ped) or None. Slot 0 is the
    best path. Further (path, ped) entries may follow the window.
    perm gives the original real column of each sorted real position.
    prior holds a replay vector's 32 priors in the internal format (index l*8+b), which
    are subtracted from the LLRs of the active bits, None for a live vector.
    """
    out = [0] * LLR_N
    if erase:
        return out
    llr = sorted_llrs(cands, layers, mod, scale, nrec)
    columns = decode_perm(perm)

    # original real column q takes the lowest sorted position that holds it
    for column in range(2 * layers):
        if column not in columns:
            continue
        j = columns.index(column)
        if j >= 2 * layers:
            continue
        for t in range(bits_per_component(mod)):
            index = output_index(column, t)
            out[index] = llr[j * COLUMN_BITS + t]
            if prior is not None:
                out[index] = extrinsic(out[index], prior[index])
    return out
