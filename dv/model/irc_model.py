"""Bit-exact model of the covariance unit slv_irc and of the whitening products.

Every value is a plain Python integer. Matrices of sixteen values follow the order
of slv_irc.vh: the four real diagonal entries, then the real and imaginary parts of
(1,0), (2,0), (2,1), (3,0), (3,1), (3,2).
"""

import math
from dataclasses import dataclass

from model import nrec_model

# formats of the interface and the store
COV_W = 16
COV_FRAC = 14
CEXP_W = 6
WM_W = 16
WM_FRAC = 13
WEXP_W = 6
LOAD_SHIFT_W = 4
SAMPLE_W = 16
SAMPLE_FRAC = 7
NVAR_FRAC = 12

# floor of a pivot: nvar / 2^FLOOR_SHIFT, or one nvar LSB when nvar is 0
FLOOR_SHIFT = 4

# factorization words
ACC_W = 44
ACC_FRAC = 34
L_W = 20
L_FRAC = 17
L_WINDOW_W = 23
L_WINDOW_FRAC = 19
V_W = 22
V_FRAC = 18
V_WINDOW_W = 25
V_WINDOW_FRAC = 20

# reciprocal square root
X_W = 19
X_FRAC = 17
SEED_INDEX_W = 9
SEED_W = 14
SEED_FRAC = 13
SQUARE_FRAC = 19
PRODUCT_FRAC = X_FRAC + SQUARE_FRAC
CORRECTION_FRAC = 20
RSQRT_W = 19
RSQRT_FRAC = 18

DIAG = 4
PAIRS = ((1, 0), (2, 0), (2, 1), (3, 0), (3, 1), (3, 2))
VALUES = DIAG + 2 * len(PAIRS)


def signed(code, width):
    code &= (1 << width) - 1
    return code - (1 << width) if code >> (width - 1) else code


def saturate(value, width):
    high = (1 << (width - 1)) - 1
    return max(-high - 1, min(high, value))


def shift_floor(value, amount):
    """value * 2^amount, the low bits dropped (arithmetic shift) when amount is negative."""
    return value << amount if amount >= 0 else value >> -amount


def shift_round(value, amount):
    """value * 2^amount, rounded half up when amount is negative."""
    if amount >= 0:
        return value << amount
    return (value + (1 << (-amount - 1))) >> -amount


def to_matrix(values):
    """Sixteen values to a dict (row, col) -> (re, im) of the lower triangle."""
    matrix = {(i, i): (values[i], 0) for i in range(DIAG)}
    for n, pair in enumerate(PAIRS):
        matrix[pair] = (values[DIAG + 2 * n], values[DIAG + 2 * n + 1])
    return matrix


def from_matrix(matrix):
    values = [matrix[(i, i)][0] for i in range(DIAG)]
    for pair in PAIRS:
        values += list(matrix[pair])
    return values


# reciprocal square root

def seed_table():
    """Seed of each interval of x in [1, 4): (a*b)^(-1/4) in SEED_FRAC bits.

    The index is the top bit of x's code and the SEED_INDEX_W - 1 bits below its leading one.
    """
    table = []
    half = 1 << (SEED_INDEX_W - 1)
    for index in range(1 << SEED_INDEX_W):
        octave, step = divmod(index, half)
        width = (1 << octave) / half
        low = (1 << octave) + step * width
        high = low + width
        table.append(int(round((low * high) ** -0.25 * (1 << SEED_FRAC))))
    return table


SEED = seed_table()
STEP_MASK = (1 << (SEED_INDEX_W - 1)) - 1


def seed_index(x):
    if x >> (X_W - 1):
        return (1 << (SEED_INDEX_W - 1)) | ((x >> (X_W - SEED_INDEX_W)) & STEP_MASK)
    return (x >> (X_W - 1 - SEED_INDEX_W)) & STEP_MASK


def rsqrt(pivot):
    """(y, k) with 1/sqrt(pivot / 2^ACC_FRAC) ~= y / 2^RSQRT_FRAC * 2^-k, for pivot > 0."""
    lead = pivot.bit_length() - 1
    k = (lead - ACC_FRAC) // 2
    x = shift_floor(pivot, X_FRAC - ACC_FRAC - 2 * k)
    seed = SEED[seed_index(x)]
    square = shift_round(seed * seed, SQUARE_FRAC - 2 * SEED_FRAC)
    product = x * square
    correction = (3 << PRODUCT_FRAC) - product
    correction = shift_floor(correction, CORRECTION_FRAC - PRODUCT_FRAC)
    y = shift_round(seed * correction, RSQRT_FRAC - (SEED_FRAC + CORRECTION_FRAC + 1))
    return min(y, 1 << RSQRT_FRAC), k


def scale(value, value_frac, y, shift, window_w, window_frac, out_w, out_frac):
    """value / 2^value_frac * y / 2^RSQRT_FRAC * 2^-shift on the out format.

    The scaled value is first rounded into a window word, then multiplied by y,
    rounded again and saturated.
    """
    window = shift_round(value, window_frac - value_frac - shift)
    window = saturate(window, window_w)
    product = window * y
    return saturate(shift_round(product, out_frac - window_frac - RSQRT_FRAC), out_w)


# covariance to whitening matrix

def noise_exponent(nvar):
    """e of a PRB: 2^(2e) is in (nvar/4, nvar], nvar 0 taken as one LSB."""
    lead = max(nvar, 1).bit_length() - 1
    return (lead - NVAR_FRAC) // 2


@dataclass
class Whitening:
    wm: list
    e: int
    floored: int
    pivots: list
    domain: int


def prb_whitening(cov, cexp, nvar, load_shift, load_enable):
    """W = 2^e L^-1 of one PRB from its sixteen covariance codes and exponent.

    cov holds signed codes (value = code / 2^COV_FRAC * 2^cexp), nvar the unsigned
    code of the packet's noise variance, load_shift and load_enable the IRC_CTRL fields.
    """
    cov = [signed(code, COV_W) for code in cov]
    cexp = signed(cexp, CEXP_W)
    e = noise_exponent(nvar)
    domain = max(cexp - (cexp & 1), 2 * e)
    half_domain = domain // 2
    t = half_domain - e

    # placement in the accumulator, unit 2^domain
    place = ACC_FRAC - COV_FRAC + cexp - domain
    a = {key: tuple(shift_floor(part, place) for part in value) for key, value in to_matrix(cov).items()}
    nvar_place = ACC_FRAC - NVAR_FRAC - domain
    load = shift_floor(nvar, nvar_place - load_shift) if load_enable else 0
    if nvar:
        floor = shift_floor(nvar, nvar_place - FLOOR_SHIFT)
    else:
        floor = shift_floor(1, nvar_place)
    floor = max(floor, 1)

    lower = {}
    recip = [None] * DIAG
    pivots = []
    floored = 0
    for j in range(DIAG):
        pivot = a[(j, j)][0] + load
        for k in range(j):
            re, im = lower[(j, k)]
            pivot -= re * re + im * im
        if pivot <= floor:
            pivot = floor
            floored += 1
        pivots.append(pivot)
        recip[j] = rsqrt(pivot)
        y, shift = recip[j]
        for i in range(j + 1, DIAG):
            num_re, num_im = a[(i, j)]
            for k in range(j):
                ir, ii = lower[(i, k)]
                jr, ji = lower[(j, k)]
                num_re -= ir * jr + ii * ji
                num_im -= ii * jr - ir * ji
            lower[(i, j)] = tuple(scale(part, ACC_FRAC, y, shift, L_WINDOW_W, L_WINDOW_FRAC, L_W, L_FRAC)
                                  for part in (num_re, num_im))

    # forward substitution on the wide word, V = 2^-t L^-1 in the domain
    v = {}
    for j in range(DIAG):
        y, shift = recip[j]
        diag = shift_round(y, V_FRAC - RSQRT_FRAC - shift - t)
        v[(j, j)] = (min(diag, (1 << (V_W - 1)) - 1), 0)
    for j in range(DIAG):
        for i in range(j + 1, DIAG):
            sum_re = sum_im = 0
            for k in range(j, i):
                lr, li = lower[(i, k)]
                vr, vi = v[(k, j)]
                sum_re += lr * vr - li * vi
                sum_im += lr * vi + li * vr
            y, shift = recip[i]
            v[(i, j)] = tuple(scale(-part, L_FRAC + V_FRAC, y, shift, V_WINDOW_W, V_WINDOW_FRAC, V_W, V_FRAC)
                              for part in (sum_re, sum_im))

    # stored W
    w = {key: tuple(saturate(shift_round(part, WM_FRAC - V_FRAC), WM_W) for part in value)
         for key, value in v.items()}
    return Whitening(from_matrix(w), e, floored, pivots, domain)


# whitening products, the same for channel rows and received vectors

def whiten_vector(wm, vector):
    """Four (I, Q) codes, element r = antenna r, to W times them on the sample format."""
    w = to_matrix([signed(code, WM_W) for code in wm])
    out = []
    for r in range(DIAG):
        acc_re = acc_im = 0
        for k in range(r + 1):
            wr, wi = w[(r, k)]
            yr, yi = vector[k]
            acc_re += wr * yr - wi * yi
            acc_im += wr * yi + wi * yr
        out.append((saturate(shift_round(acc_re, -WM_FRAC), SAMPLE_W),
                    saturate(shift_round(acc_im, -WM_FRAC), SAMPLE_W)))
    return out


def whiten_re(wm, e, samples):
    return whiten_vector(wm, samples)


def whiten_channel_row(wm, e, rows, r):
    """Row r of W H from rows 0 to r of one tile, rows[rx][layer] = (I, Q)."""
    out = []
    for layer in range(len(rows[0])):
        column = [rows[k][layer] for k in range(r + 1)] + [(0, 0)] * (DIAG - 1 - r)
        out.append(whiten_vector(wm, column)[r])
    return out


def whiten_channel(wm, e, rows):
    return [whiten_channel_row(wm, e, rows, r) for r in range(DIAG)]


def nrec_word(e):
    """Noise reciprocal field of an IRC tile: 2^(-2e)."""
    return nrec_model.pack(1 << nrec_model.MANT_FRAC, -2 * e)


def store_entry(wm, e, alloc):
    """Whitening store entry {alloc, e, W} as one integer."""
    word = 0
    for position, code in enumerate(wm):
        word |= (code & ((1 << WM_W) - 1)) << (WM_W * position)
    word |= (e & ((1 << WEXP_W) - 1)) << (WM_W * VALUES)
    word |= alloc << (WM_W * VALUES + WEXP_W)
    return word


# the source side: a float covariance on the interface format

def covariance_codes(matrix, nvar_value=None):
    """Sixteen codes and the exponent of a Hermitian 4x4 covariance (sample^2 units).

    The exponent puts the largest diagonal code in [2^14, 2^15). A covariance without
    a positive diagonal gets the exponent of nvar_value, or 0.
    """
    largest = max(float(matrix[i][i].real) for i in range(DIAG))
    if largest > 0:
        cexp = math.floor(math.log2(largest))
    elif nvar_value:
        cexp = math.floor(math.log2(nvar_value))
    else:
        cexp = 0
    cexp = max(-(1 << (CEXP_W - 1)), min((1 << (CEXP_W - 1)) - 1, cexp))
    step = 2.0 ** (cexp - COV_FRAC)

    def code(value):
        return saturate(int(math.floor(value / step + 0.5)), COV_W)

    values = [code(matrix[i][i].real) for i in range(DIAG)]
    for i, j in PAIRS:
        values += [code(matrix[i][j].real), code(matrix[i][j].imag)]
    return values, cexp


def covariance_value(cov, cexp):
    """The complex 4x4 matrix that the codes stand for."""
    import numpy as np
    values = [signed(code, COV_W) * 2.0 ** (signed(cexp, CEXP_W) - COV_FRAC) for code in cov]
    matrix = to_matrix(values)
    out = np.zeros((DIAG, DIAG), dtype=complex)
    for (i, j), (re, im) in matrix.items():
        out[i, j] = re + 1j * im
        out[j, i] = re - 1j * im
    return out


def whitening_value(wm):
    """The complex lower-triangular W that the codes stand for."""
    import numpy as np
    out = np.zeros((DIAG, DIAG), dtype=complex)
    for (i, j), (re, im) in to_matrix([signed(code, WM_W) for code in wm]).items():
        out[i, j] = (re + 1j * im) / (1 << WM_FRAC)
    return out
