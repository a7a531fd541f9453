"""Bit-exact model of the noise reciprocal computed by slv_nrec."""

NVAR_W = 16
NVAR_FRAC = 12
MANT_W = 16
MANT_FRAC = 15
EXP_W = 6

SEED_INDEX_W = 8
SEED_W = 11
PRODUCT_FRAC = MANT_FRAC + SEED_W
CORRECTION_W = 20
CORRECTION_DROP = PRODUCT_FRAC + 1 - CORRECTION_W
RESULT_FRAC = SEED_W + CORRECTION_W - 1
ROUND_SHIFT = RESULT_FRAC - MANT_FRAC - 1


def seed_table():
    """Seed for each interval [1 + k/2^n, 1 + (k+1)/2^n): 2/(a+b) in SEED_W fractional bits."""
    entries = 1 << SEED_INDEX_W
    table = []
    for k in range(entries):
        low = 1.0 + k / entries
        high = 1.0 + (k + 1) / entries
        table.append(int(round((2.0 / (low + high)) * (1 << SEED_W))))
    return table


SEED = seed_table()


def normalize(nvar):
    """Leading-one position and the Q1.15 mantissa of a variance code (0 taken as 1)."""
    x = nvar if nvar != 0 else 1
    lead = x.bit_length() - 1
    mant = (x << (MANT_FRAC - lead)) & ((1 << MANT_W) - 1)
    return lead, mant


def nrec(nvar):
    """Return (mantissa, exponent) with 1/(nvar/2^12) ~= mantissa/2^15 * 2^exponent."""
    lead, mant = normalize(nvar)
    if mant == 1 << MANT_FRAC:
        return 1 << MANT_FRAC, NVAR_FRAC - lead

    seed = SEED[(mant >> (MANT_FRAC - SEED_INDEX_W)) & ((1 << SEED_INDEX_W) - 1)]
    product = mant * seed
    correction = (~product & ((1 << (PRODUCT_FRAC + 1)) - 1)) >> CORRECTION_DROP
    recip = seed * correction
    rounded = (recip + (1 << (ROUND_SHIFT - 1))) >> ROUND_SHIFT
    rounded = min(rounded, (1 << MANT_W) - 1)
    return rounded, NVAR_FRAC - 1 - lead


def pack(mant, exp):
    """22-bit field of the descriptor: exponent in [21:16] two's complement, mantissa in [15:0]."""
    return ((exp & ((1 << EXP_W) - 1)) << MANT_W) | mant


def unpack(word):
    mant = word & ((1 << MANT_W) - 1)
    exp = (word >> MANT_W) & ((1 << EXP_W) - 1)
    if exp >= 1 << (EXP_W - 1):
        exp -= 1 << EXP_W
    return mant, exp


def value(mant, exp):
    return mant / (1 << MANT_FRAC) * 2.0 ** exp


def nrec_word(nvar):
    return pack(*nrec(nvar))
