import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from dataclasses import dataclass, field

import numpy as np

from brq_model import Cell, Descriptor, Satellite, fixed, snapshot
from seeds import named_numpy

SAMPLE_RATE = 2.048e6


def fcw_of(hertz):
    return int(round(hertz / SAMPLE_RATE * 2**32))


@dataclass
class SatelliteSpec:
    code: int
    delay: float
    doppler: float = 0.0        # Hz
    amplitude: float = 0.3      # against unit noise
    signs: dict = field(default_factory=dict)


@dataclass
class Scene:
    beats: np.ndarray
    chips: dict


def make_scene(name, milliseconds, specs, noise=1.0):
    """Beats of a snapshot with random codes for the listed satellites."""
    rng = named_numpy(name)
    chips = {spec.code: snapshot.random_code(rng) for spec in specs}
    signals = [snapshot.Signal(chips[s.code], s.delay, fcw_of(s.doppler), s.amplitude,
                               signs=s.signs) for s in specs]
    return Scene(snapshot.make_beats(rng, milliseconds, signals, noise), chips)


# CODES AT A RATE WORD
# Every millisecond repeats the 2,048 code samples of the rate word, turned by a whole number of
# samples, so the circular correlation against the spectrum at that rate peaks at the delay
# whatever the rate.

@dataclass
class RateSpec:
    code: int
    rate: int
    delay: int                  # samples
    amplitude: float = 0.3


def make_rate_scene(name, milliseconds, specs, noise=1.0, chips=None):
    rng = named_numpy(name)
    chips = chips or {spec.code: snapshot.random_code(rng) for spec in specs}
    count = milliseconds * snapshot.SAMPLES_PER_MS
    total = noise * (rng.standard_normal(count) + 1j * rng.standard_normal(count)) / np.sqrt(2)
    for spec in specs:
        block = 1.0 - 2.0 * chips[spec.code][fixed.code_chip_index(spec.rate)]
        total = total + spec.amplitude * np.tile(np.roll(block, spec.delay), milliseconds)
    threshold = noise / np.sqrt(2)
    beats = fixed.encode_samples(snapshot.quantize(total.real, threshold),
                                 snapshot.quantize(total.imag, threshold))
    return Scene(beats, chips)


def doppler_cells(sat_index, first_cell, centre, count, spacing):
    return [Cell(sat_index, first_cell + k, fcw_of(centre + (k - count // 2) * spacing))
            for k in range(count)]


def simple_job(epoch, span, nc, code, cells, threshold=48, sign=False):
    return Descriptor(epoch=epoch, span=span, nc=nc, sats=[Satellite(code)], cells=cells,
                      threshold=threshold, sign=sign)


# SEARCH JOBS
NOMINAL_RATE = 0x7FE00000
L1_HZ = 1575.42e6
CELL_SPACING = 500.0        # Hz, for 1 ms coherent spans


def code_rate(doppler):
    """Code rate word that follows a carrier Doppler."""
    return int(round(NOMINAL_RATE * (1.0 + doppler / L1_HZ)))


def code_drift(doppler):
    return int(round(-2048.0 * doppler / L1_HZ * 4096))


def search_cells(rng, sat_index, spec, first, count):
    centre = spec.doppler + rng.uniform(-200.0, 200.0)
    cells = []
    for k in range(count):
        hertz = centre + (k - count // 2) * CELL_SPACING
        cells.append(Cell(sat_index, first + k, fcw_of(hertz), code_drift(hertz)))
    return cells


def search_job(rng, pool, region, epoch, milliseconds, sats=(1, 4), cells=(1, 4),
               blocks=(1, 3), threshold=40):
    """A 1 ms search of satellites drawn from pool on Doppler cells of a region, each
    satellite on one or more neighbouring cells."""
    first, size = region
    ncell = rng.randint(cells[0], min(cells[1], size))
    nsat = rng.randint(sats[0], min(sats[1], ncell, len(pool)))
    counts = [1] * nsat
    for _ in range(ncell - nsat):
        counts[rng.randrange(nsat)] += 1
    specs = rng.sample(pool, nsat)
    job_cells, next_cell = [], first
    for sat_index, (spec, count) in enumerate(zip(specs, counts)):
        job_cells += search_cells(rng, sat_index, spec, next_cell, count)
        next_cell += count
    nc = rng.randint(*blocks)
    return Descriptor(epoch=epoch + rng.randint(0, milliseconds - nc), span=1, nc=nc,
                      sats=[Satellite(spec.code, code_rate(spec.doppler)) for spec in specs],
                      cells=job_cells, threshold=threshold)
