"""Bit-exact model of the soft-output unit (slv_soft)."""

from model import kbest_model

LAYERS = 4
BITS_MAX = 8
LLR_N = LAYERS * BITS_MAX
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
    """NR bits carried by one PAM value: [b0, b2, b4, b6] for in-phase, [b1, b3, ...] for quadrature."""
    m = bits_per_component(mod)
    bits = [0] * 4
    bits[0] = 1 if a < 0 else 0
    t = abs(a)
    for k in range(1, m):
        t -= 1 << (m - k)
        bits[k] = 1 if t > 0 else 0
        t = abs(t)
    return bits


def path_bits(path, mod):
    """Bits of a path by sorted position p and NR bit b, index p*8+b (0 for unused bits)."""
    m = bits_per_component(mod)
    out = [0] * LLR_N
    for p in range(LAYERS):
        for b in range(2 * m):
            out[p * BITS_MAX + b] = pam_bits(path[2 * p + (b & 1)], mod)[b >> 1]
    return out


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
    if isinstance(perm, int):
        return [(perm >> (2 * p)) & 3 for p in range(LAYERS)]
    return [int(x) for x in perm]


def encode_perm(perm):
    code = 0
    for p, layer in enumerate(perm):
        code |= (int(layer) & 3) << (2 * p)
    return code


def min_distances(cands, mod):
    """Smallest PED with each bit at 0 and at 1, None where no candidate has that value.

    An alternative counts only for the in-phase bits of sorted position 0 (index 2k).
    """
    d0 = [None] * LLR_N
    d1 = [None] * LLR_N

    def take(i, bit, ped):
        table = d1 if bit else d0
        if table[i] is None or ped < table[i]:
            table[i] = ped

    alternative_slots = kbest_model.alternative_slots()
    for index, cand in enumerate(cands):
        if cand is None:
            continue
        if index in alternative_slots:
            for alternative in cand:
                if alternative is None:
                    continue
                sym, ped = alternative
                for k, bit in enumerate(pam_bits(sym, mod)[:bits_per_component(mod)]):
                    take(2 * k, bit, ped)
            continue
        path, ped = cand
        for i, bit in enumerate(path_bits(path, mod)):
            take(i, bit, ped)
    return d0, d1


def soft_vector(cands, layers, mod, scale, nrec, erase, perm):
    """32 internal LLRs (index l*8+b, original layer l) of one candidate window.

    cands holds the 20 window slots in order, each (path, ped) or None, and in
    the alternative slots a pair of (symbol, ped) or None. Slot 0 is the best path.
    """
    out = [0] * LLR_N
    if erase:
        return out
    m = bits_per_component(mod)
    best_bits = path_bits(cands[0][0], mod)
    d0, d1 = min_distances(cands, mod)
    g_mant, t = gain(mod, scale, nrec)

    sorted_llr = [0] * LLR_N
    for p in range(LAYERS):
        if p >= layers:
            continue
        for b in range(2 * m):
            i = p * BITS_MAX + b
            if d0[i] is None or d1[i] is None:
                sorted_llr[i] = -LLR_MAX if best_bits[i] else LLR_MAX
                continue
            diff = d1[i] - d0[i]
            mag = scale_magnitude(abs(diff), g_mant, t)
            sorted_llr[i] = -mag if diff < 0 else mag

    order = decode_perm(perm)
    for layer in range(LAYERS):
        if layer >= layers:
            continue
        for p in range(LAYERS):
            if order[p] == layer:
                out[layer * BITS_MAX:(layer + 1) * BITS_MAX] = sorted_llr[p * BITS_MAX:(p + 1) * BITS_MAX]
                break
    return out

