import math

import numpy as np

NPHASE = 2048
LOG2_NPHASE = 11
CHIPS = 1023
ACC_MAX = (1 << 24) - 1
SPEC_MAX = 127
DATA_BITS = 14

COS = np.array([
    7, 7, 7, 7, 6, 6, 6, 5, 5, 4, 4, 3, 3, 2, 1, 1,
    0, -1, -1, -2, -3, -3, -4, -4, -5, -5, -6, -6, -6, -7, -7, -7,
    -7, -7, -7, -7, -6, -6, -6, -5, -5, -4, -4, -3, -3, -2, -1, -1,
    0, 1, 1, 2, 3, 3, 4, 4, 5, 5, 6, 6, 6, 7, 7, 7], dtype=np.int64)
SIN = np.array([
    0, 1, 1, 2, 3, 3, 4, 4, 5, 5, 6, 6, 6, 7, 7, 7,
    7, 7, 7, 7, 6, 6, 6, 5, 5, 4, 4, 3, 3, 2, 1, 1,
    0, -1, -1, -2, -3, -3, -4, -4, -5, -5, -6, -6, -6, -7, -7, -7,
    -7, -7, -7, -7, -6, -6, -6, -5, -5, -4, -4, -3, -3, -2, -1, -1], dtype=np.int64)

SAMPLE_VALUE = np.array([1, 3, -1, -3], dtype=np.int64)
QUARTER_TWIDDLE_ORDER = (0, 2, 1, 3)
FORWARD_LENGTHS = (2048, 512, 128, 32, 8)


def bitlen(value):
    return int(value).bit_length()


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def bitrev(value, bits=LOG2_NPHASE):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


BITREV = np.array([bitrev(p) for p in range(NPHASE)], dtype=np.int64)


# SAMPLES

def decode_beats(beats):
    """Complex samples of a beat array, four per beat in time order."""
    beats = np.asarray(beats, dtype=np.int64)
    nibbles = (beats[:, None] >> (4 * np.arange(4))) & 0xF
    nibbles = nibbles.reshape(-1)
    return SAMPLE_VALUE[nibbles & 3], SAMPLE_VALUE[(nibbles >> 2) & 3]


def encode_samples(si, sq):
    """Beats carrying the given +-1/+-3 samples, inverse of decode_beats."""
    si = np.asarray(si, dtype=np.int64)
    sq = np.asarray(sq, dtype=np.int64)
    codes_i = ((si < 0) << 1) | (np.abs(si) == 3)
    codes_q = ((sq < 0) << 1) | (np.abs(sq) == 3)
    nibbles = (codes_i | (codes_q << 2)).reshape(-1, 4).astype(np.int64)
    return (nibbles << (4 * np.arange(4))).sum(axis=1).astype(np.int64)


# CARRIER WIPE-OFF

def carrier_index(count, fcw):
    n = np.arange(count, dtype=np.uint64)
    phase = (n * np.uint64(fcw & 0xFFFFFFFF)) & np.uint64(0xFFFFFFFF)
    return (phase >> np.uint64(26)).astype(np.int64)


def wipe_off(si, sq, fcw):
    index = carrier_index(len(si), fcw)
    cos_value = COS[index]
    sin_value = SIN[index]
    yi = si * cos_value + sq * sin_value
    yq = sq * cos_value - si * sin_value
    return yi, yq


# FOLD

def fold(yi, yq, signs):
    """Coherent fold of S milliseconds; signs[m] is 1 where epoch m is negated."""
    span = len(signs)
    sigma = np.where(np.asarray(signs, dtype=np.int64) != 0, -1, 1)[:, None]
    fi = (yi.reshape(span, NPHASE) * sigma).sum(axis=0)
    fq = (yq.reshape(span, NPHASE) * sigma).sum(axis=0)
    return fi, fq


def fold_normalize(fi, fq):
    peak = int(max(np.abs(fi).max(), np.abs(fq).max()))
    if peak == 0:
        return np.zeros(NPHASE, np.int64), np.zeros(NPHASE, np.int64), 0
    sf = bitlen(peak) - DATA_BITS
    return fi << -sf, fq << -sf, sf


# CODE SAMPLES

def code_chip_index(rate):
    n = np.arange(NPHASE, dtype=np.uint64)
    return ((n * np.uint64(rate & 0xFFFFFFFF)) >> np.uint64(32)).astype(np.int64) % CHIPS


def code_samples(chips, rate):
    """Transform input of a code at a rate word; chips[i] is 1 for a -1 chip."""
    bits = np.asarray(chips, dtype=np.int64)[code_chip_index(rate)]
    return np.where(bits != 0, -16383, 16383).astype(np.int64), np.zeros(NPHASE, np.int64)


# TRANSFORMS

def round_away(value):
    return int(math.copysign(math.floor(abs(value) + 0.5), value))


def twiddle(m, length):
    angle = 2.0 * math.pi * m / length
    return round_away(32767.0 * math.cos(angle)), -round_away(32767.0 * math.sin(angle))


def half(a, b):
    return (a + b + 1) >> 1


def butterfly(xr, xi, size):
    """half() butterflies between element j and j + size/2 of every group of size."""
    r = xr.reshape(-1, size)
    i = xi.reshape(-1, size)
    h = size // 2
    ar, br = r[:, :h].copy(), r[:, h:].copy()
    ai, bi = i[:, :h].copy(), i[:, h:].copy()
    r[:, :h] = half(ar, br)
    r[:, h:] = half(ar, -br)
    i[:, :h] = half(ai, bi)
    i[:, h:] = half(ai, -bi)


def rotate_last_quarter(xr, xi, length, sign):
    """Multiply elements 3L/4 to L-1 of each group by -j (sign -1) or +j (sign +1)."""
    r = xr.reshape(-1, length)
    i = xi.reshape(-1, length)
    lo = 3 * length // 4
    old_r = r[:, lo:].copy()
    if sign < 0:
        r[:, lo:] = i[:, lo:]
        i[:, lo:] = -old_r
    else:
        r[:, lo:] = -i[:, lo:]
        i[:, lo:] = old_r


_TWIDDLE_CACHE = {}


def quarter_twiddles(length, conjugate):
    key = (length, conjugate)
    if key not in _TWIDDLE_CACHE:
        quarter = length // 4
        wr = np.zeros((4, quarter), np.int64)
        wi = np.zeros((4, quarter), np.int64)
        unity = np.zeros((4, quarter), bool)
        for q, mq in enumerate(QUARTER_TWIDDLE_ORDER):
            for j1 in range(quarter):
                m = -j1 * mq if conjugate else j1 * mq
                if m % length == 0:
                    unity[q, j1] = True
                else:
                    wr[q, j1], wi[q, j1] = twiddle(m, length)
        _TWIDDLE_CACHE[key] = (wr, wi, unity)
    return _TWIDDLE_CACHE[key]


def apply_twiddles(xr, xi, length, conjugate):
    wr, wi, unity = quarter_twiddles(length, conjugate)
    r = xr.reshape(-1, 4, length // 4)
    i = xi.reshape(-1, 4, length // 4)
    new_r = (r * wr - i * wi + 16384) >> 15
    new_i = (r * wi + i * wr + 16384) >> 15
    r[:] = np.where(unity, r, new_r)
    i[:] = np.where(unity, i, new_i)


def forward(xr, xi):
    """Forward transform; the output is in bit-reversed bin order."""
    xr = np.array(xr, dtype=np.int64)
    xi = np.array(xi, dtype=np.int64)
    for length in FORWARD_LENGTHS:
        butterfly(xr, xi, length)
        rotate_last_quarter(xr, xi, length, -1)
        butterfly(xr, xi, length // 2)
        apply_twiddles(xr, xi, length, conjugate=False)
    butterfly(xr, xi, 2)
    return xr, xi


def inverse(xr, xi):
    """Inverse transform from bit-reversed order back to natural order."""
    xr = np.array(xr, dtype=np.int64)
    xi = np.array(xi, dtype=np.int64)
    butterfly(xr, xi, 2)
    for length in reversed(FORWARD_LENGTHS):
        apply_twiddles(xr, xi, length, conjugate=True)
        butterfly(xr, xi, length // 2)
        rotate_last_quarter(xr, xi, length, +1)
        butterfly(xr, xi, length)
    return xr, xi


# SPECTRUM AND PRODUCT

def quantize_spectrum(yr, yi):
    return (np.clip((yr + 8) >> 4, -SPEC_MAX, SPEC_MAX),
            np.clip((yi + 8) >> 4, -SPEC_MAX, SPEC_MAX))


def code_spectrum(chips, rate):
    return quantize_spectrum(*forward(*code_samples(chips, rate)))


def multiply(yr, yi, cr, ci):
    """Y times conj(C)."""
    return yr * cr + yi * ci, yi * cr - yr * ci


def block_normalize(pr, pi):
    peak = int(max(np.abs(pr).max(), np.abs(pi).max()))
    if peak == 0:
        return np.zeros(NPHASE, np.int64), np.zeros(NPHASE, np.int64), 0
    sn = bitlen(peak) - DATA_BITS
    if sn > 0:
        offset = 1 << (sn - 1)
        return (pr + offset) >> sn, (pi + offset) >> sn, sn
    return pr << -sn, pi << -sn, sn


# ACCUMULATION

def power(rr, ri):
    return rr * rr + ri * ri


def job_exponent(first_block_exponent, noncoherent_count):
    return 2 * first_block_exponent + 6 + bitlen(noncoherent_count - 1)


def align(p, job_exp, block_exp):
    """Contribution of a block at the job exponent; returns (c, clamped)."""
    shift = job_exp - 2 * block_exp
    if shift == 0:
        return p, False
    if shift > 31:
        return np.zeros_like(p), False
    if shift > 0:
        return (p + (1 << (shift - 1))) >> shift, False
    left = -shift
    if left > 24:
        over = p > 0
    else:
        over = p > (ACC_MAX >> left)
    c = np.where(over, ACC_MAX, p << min(left, 24))
    return c, bool(over.any())


def slide(block, span, drift):
    return ((block * span * drift + 2048) >> 12) % NPHASE


def accumulate(grid, c, slide_value):
    """Add a block at its slide; grid is None for the first block. Returns (grid, clamped)."""
    moved = np.roll(c, -slide_value)
    total = moved if grid is None else grid + moved
    clamped = bool((total > ACC_MAX).any())
    return np.minimum(total, ACC_MAX), clamped
