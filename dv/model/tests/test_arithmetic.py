import math

import numpy as np
import pytest

from brq_model import fixed

SEED_TRANSFORM = 20250101
SEED_CODES = 1023


def random_block(rng, limit=16384):
    return (rng.integers(-limit, limit + 1, fixed.NPHASE),
            rng.integers(-limit, limit + 1, fixed.NPHASE))


def natural_from_bitrev(values):
    out = np.zeros(fixed.NPHASE, dtype=values.dtype)
    out[fixed.BITREV] = values
    return out


# SAMPLES AND CARRIER

def test_sample_codes():
    si, sq = fixed.decode_beats([0x4E1B])
    assert list(si) == [-3, 3, -1, 1]
    assert list(sq) == [-1, 1, -3, 3]
    rng = np.random.default_rng(5)
    beats = rng.integers(0, 1 << 16, 64)
    assert (fixed.encode_samples(*fixed.decode_beats(beats)) == beats).all()


def test_carrier_tables():
    angle = 2 * np.pi * np.arange(64) / 64
    assert (fixed.COS == [fixed.round_away(v) for v in 7 * np.cos(angle)]).all()
    assert (fixed.SIN == [fixed.round_away(v) for v in 7 * np.sin(angle)]).all()


def test_carrier_index_wraps_with_negative_word():
    fcw = -(1 << 26) - 5
    index = fixed.carrier_index(4, fcw & 0xFFFFFFFF)
    expected = [((n * fcw) % (1 << 32)) >> 26 for n in range(4)]
    assert list(index) == expected


def test_wipe_off_removes_carrier():
    n = np.arange(4096)
    fcw = int(0.01 * 2**32)
    phase = 2 * np.pi * n * fcw / 2**32
    si = np.where(np.cos(phase) >= 0, 3, -3)
    sq = np.where(np.sin(phase) >= 0, 3, -3)
    yi, yq = fixed.wipe_off(si, sq, fcw)
    assert yi.mean() > 25 and abs(yq.mean()) < 3


# FOLD

def test_fold_worst_case_fits_twelve_bits():
    si = np.full(20 * fixed.NPHASE, 3)
    sq = np.full(20 * fixed.NPHASE, -3)
    worst = 0
    for fcw in range(0, 1 << 32, 1 << 26):
        fi, fq = fixed.fold(*fixed.wipe_off(si, sq, fcw), [0] * 20)
        worst = max(worst, np.abs(fi).max(), np.abs(fq).max())
    assert worst < 2048


def test_fold_signs_and_normalization():
    rng = np.random.default_rng(11)
    values = np.array([-3, -1, 1, 3])
    si = values[rng.integers(0, 4, 3 * fixed.NPHASE)]
    sq = values[rng.integers(0, 4, 3 * fixed.NPHASE)]
    fi, fq = fixed.fold(si, sq, [0, 1, 0])
    blocks = si.reshape(3, -1)
    assert (fi == blocks[0] - blocks[1] + blocks[2]).all()
    xi, xq, sf = fixed.fold_normalize(fi, fq)
    peak = max(np.abs(fi).max(), np.abs(fq).max())
    assert sf == int(peak).bit_length() - 14
    assert 8192 <= max(np.abs(xi).max(), np.abs(xq).max()) <= 16383
    assert fixed.fold_normalize(np.zeros(2048, np.int64), np.zeros(2048, np.int64))[2] == 0


# TRANSFORMS

def test_twiddle_rounding():
    assert fixed.twiddle(1, 8) == (23170, -23170)
    assert fixed.twiddle(2, 8) == (0, -32767)
    assert fixed.twiddle(-1, 8) == (23170, 23170)
    assert fixed.round_away(-2.5) == -3 and fixed.round_away(2.5) == 3


@pytest.mark.parametrize("trial", range(4))
def test_forward_is_scaled_dft_in_bitrev_order(trial):
    rng = np.random.default_rng(SEED_TRANSFORM + trial)
    xr, xi = random_block(rng)
    yr, yi = fixed.forward(xr, xi)
    reference = np.fft.fft(xr + 1j * xi) / fixed.NPHASE
    error = np.abs(natural_from_bitrev(yr + 1j * yi) - reference)
    assert error.max() < 8
    assert np.sqrt(np.mean(error**2)) < 2


def test_forward_single_tone_lands_in_one_bin():
    n = np.arange(fixed.NPHASE)
    xr = np.round(16000 * np.cos(2 * np.pi * 77 * n / 2048)).astype(np.int64)
    xi = np.round(16000 * np.sin(2 * np.pi * 77 * n / 2048)).astype(np.int64)
    yr, yi = fixed.forward(xr, xi)
    magnitude = np.abs(natural_from_bitrev(yr + 1j * yi))
    assert int(np.argmax(magnitude)) == 77
    assert abs(magnitude[77] - 16000) < 8


@pytest.mark.parametrize("trial", range(4))
def test_inverse_is_scaled_idft_from_bitrev_order(trial):
    rng = np.random.default_rng(SEED_TRANSFORM + 100 + trial)
    zr, zi = random_block(rng)
    xr, xi = fixed.inverse(zr, zi)
    reference = np.fft.ifft(natural_from_bitrev(zr + 1j * zi))
    error = np.abs((xr + 1j * xi) - reference)
    assert error.max() < 8
    assert np.sqrt(np.mean(error**2)) < 2


def test_inverse_of_forward_returns_input_scaled():
    rng = np.random.default_rng(SEED_TRANSFORM + 200)
    xr, xi = random_block(rng)
    yr, yi = fixed.forward(xr, xi)
    shift = 14 - int(max(np.abs(yr).max(), np.abs(yi).max())).bit_length()
    back_r, back_i = fixed.inverse(yr << shift, yi << shift)
    expected = (xr + 1j * xi) * 2.0**shift / fixed.NPHASE
    error = np.abs((back_r + 1j * back_i) - expected)

    # The +1 of every half() is amplified by the shift and lands near phase 0.
    assert np.sqrt(np.mean(error**2)) < 2
    assert error.max() < 24


# SPECTRUM, PRODUCT AND CORRELATION

def test_code_resampling_nominal_rate():
    index = fixed.code_chip_index(0x7FE00000)
    assert index[0] == 0 and index[2] == 0 and index[3] == 1 and index[2047] == 1022
    chips = np.arange(1023) % 2
    xr, xi = fixed.code_samples(chips, 0x7FE00000)
    assert set(np.unique(xr)) == {-16383, 16383} and not xi.any()


def test_spectrum_quantization_matches_float():
    rng = np.random.default_rng(SEED_CODES)
    chips = rng.integers(0, 2, 1023)
    cr, ci = fixed.code_spectrum(chips, 0x7FE00000)
    xr, _ = fixed.code_samples(chips, 0x7FE00000)
    reference = np.fft.fft(xr) / fixed.NPHASE / 16
    clipped = np.clip(reference.real, -127, 127) + 1j * np.clip(reference.imag, -127, 127)
    assert np.abs(natural_from_bitrev(cr + 1j * ci) - clipped).max() < 1.5


def test_block_normalization_rounds_and_shifts():
    pr = np.zeros(2048, np.int64)
    pi = np.zeros(2048, np.int64)
    pr[0], pr[1], pi[2] = 1 << 20, -3, 5
    nr, ni, sn = fixed.block_normalize(pr, pi)
    assert sn == 21 - 14
    assert nr[0] == 1 << 13 and nr[1] == (-3 + 64) >> 7 and ni[2] == 0
    pr[:] = 0
    pr[5] = 100
    nr, _, sn = fixed.block_normalize(pr, pi)
    assert sn == -7 and nr[5] == 100 << 7


def correlation_of(chips, delay, rate=0x7FE00000):
    xr, _ = fixed.code_samples(chips, rate)
    si = np.where(np.roll(xr, delay) > 0, 3, -3)
    sq = np.zeros(fixed.NPHASE, np.int64)
    spectrum = fixed.code_spectrum(chips, rate)
    fi, fq = fixed.fold(si, sq, [0])
    xr, xi, sf = fixed.fold_normalize(fi, fq)
    yr, yi = fixed.forward(xr, xi)
    pr, pi = fixed.multiply(yr, yi, *spectrum)
    nr, ni, sn = fixed.block_normalize(pr, pi)
    rr, ri = fixed.inverse(nr, ni)
    return (xr, xi), (yr, yi), spectrum, (nr, ni), (rr, ri), sf, sn


@pytest.mark.parametrize("delay", [0, 1, 517, 2047])
def test_correlation_peak_at_known_delay(delay):
    rng = np.random.default_rng(SEED_CODES + delay)
    chips = rng.integers(0, 2, 1023)
    *_, (rr, ri), sf, sn = correlation_of(chips, delay)
    power = fixed.power(rr, ri)
    assert int(np.argmax(power)) == delay


def test_inverse_output_against_float_correlation():
    rng = np.random.default_rng(SEED_CODES + 7)
    chips = rng.integers(0, 2, 1023)
    _, _, (cr, ci), (nr, ni), (rr, ri), sf, sn = correlation_of(chips, 333)
    product = natural_from_bitrev(nr + 1j * ni)
    reference = np.fft.ifft(product)
    assert np.abs((rr + 1j * ri) - reference).max() < 8

    code = 1.0 - 2.0 * chips[fixed.code_chip_index(0x7FE00000)]
    signal = np.roll(code, 333)
    exact = np.array([np.dot(signal, np.roll(code, t)) for t in (333, 334, 1000)])
    scaled = exact * 3 * 2.0**(-sf) * 16383 * 2.0**(-4 - sn) / 2.0**22
    model = np.array([rr[333], rr[334], rr[1000]])
    assert abs(model[0] - scaled[0]) < 0.05 * scaled[0]


# ACCUMULATION

def test_job_exponent_and_alignment():
    assert fixed.job_exponent(10, 1) == 26
    assert fixed.job_exponent(10, 2) == 27
    assert fixed.job_exponent(-3, 16) == 4
    p = np.array([0, 1, 32, 95, 96, 1 << 30], np.int64)
    c, clamped = fixed.align(p, 30, 12)
    assert list(c) == [0, 0, 1, 1, 2, 1 << 24] and not clamped
    c, clamped = fixed.align(p, 24, 12)
    assert list(c) == list(p) and not clamped
    c, clamped = fixed.align(np.array([1 << 40]), 55, 12)
    assert list(c) == [1 << 9]
    c, clamped = fixed.align(np.array([1 << 40]), 56, 12)
    assert list(c) == [0]
    c, clamped = fixed.align(np.array([1, 1 << 20, (1 << 20) - 1]), 30, 17)
    assert list(c) == [16, fixed.ACC_MAX, ((1 << 20) - 1) << 4] and clamped
    c, clamped = fixed.align(np.array([0, 1]), 0, 40)
    assert list(c) == [0, fixed.ACC_MAX] and clamped


def test_slide_rounding_and_wrap():
    assert fixed.slide(0, 5, 12345) == 0
    assert fixed.slide(1, 1, 2048) == 1
    assert fixed.slide(1, 1, 2047) == 0
    assert fixed.slide(3, 2, -1000) == ((3 * 2 * -1000 + 2048) >> 12) % 2048
    assert fixed.slide(3, 2, -1000) == 2047
    assert fixed.slide(127, 1, 32767) == ((127 * 32767 + 2048) >> 12) % 2048


def test_accumulate_moves_phase_and_saturates():
    c = np.zeros(2048, np.int64)
    c[5] = 100
    grid, clamped = fixed.accumulate(None, c, 7)
    assert grid[(5 - 7) % 2048] == 100 and not clamped
    grid, clamped = fixed.accumulate(grid, c * 200000, 7)
    assert grid[2046] == fixed.ACC_MAX and clamped


def test_bitlen():
    assert fixed.bitlen(0) == 0 and fixed.bitlen(1) == 1 and fixed.bitlen(16383) == 14
    assert math.isclose(2.0**-22 * (1 << 22), 1.0)
