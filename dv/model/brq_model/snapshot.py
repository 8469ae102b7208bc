from dataclasses import dataclass, field

import numpy as np

from . import fixed

SAMPLES_PER_MS = fixed.NPHASE
NOMINAL_RATE = 0x7FE00000


@dataclass
class Signal:
    chips: np.ndarray               # 1023 values of 0 or 1, 1 for a -1 chip
    delay: float = 0.0              # samples
    fcw: int = 0                    # carrier, cycles per sample times 2**32
    amplitude: float = 1.0          # against a noise sigma of one
    phase: float = 0.0              # carrier phase at sample 0, cycles
    signs: dict = field(default_factory=dict)   # millisecond offset to data bit


def random_code(rng):
    return rng.integers(0, 2, fixed.CHIPS).astype(np.int64)


def quantize(values, threshold):
    magnitude = np.where(np.abs(values) < threshold, 1, 3)
    return np.where(values < 0, -magnitude, magnitude).astype(np.int64)


def complex_baseband(rng, milliseconds, signals, noise=1.0):
    count = milliseconds * SAMPLES_PER_MS
    n = np.arange(count, dtype=np.float64)
    total = noise * (rng.standard_normal(count) + 1j * rng.standard_normal(count)) / np.sqrt(2)
    for sig in signals:
        chip = np.floor((n - sig.delay) * (fixed.CHIPS / SAMPLES_PER_MS)).astype(np.int64) % fixed.CHIPS
        code = 1.0 - 2.0 * sig.chips[chip]
        carrier = np.exp(2j * np.pi * (n * (sig.fcw / 2.0**32) + sig.phase))
        data = np.ones(count)
        for offset, bit in sig.signs.items():
            if bit and 0 <= offset < milliseconds:
                data[offset * SAMPLES_PER_MS:(offset + 1) * SAMPLES_PER_MS] = -1.0
        total = total + sig.amplitude * code * carrier * data
    return total


def make_beats(rng, milliseconds, signals, noise=1.0, threshold=None):
    """Beat stream of a snapshot with the given signals and noise."""
    baseband = complex_baseband(rng, milliseconds, signals, noise)
    threshold = noise / np.sqrt(2) if threshold is None else threshold
    si = quantize(baseband.real, threshold)
    sq = quantize(baseband.imag, threshold)
    return fixed.encode_samples(si, sq)
