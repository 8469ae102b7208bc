import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from dataclasses import dataclass, field

import numpy as np

from brq_model import Cell, Descriptor, Satellite, snapshot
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


def doppler_cells(sat_index, first_cell, centre, count, spacing):
    return [Cell(sat_index, first_cell + k, fcw_of(centre + (k - count // 2) * spacing))
            for k in range(count)]


def simple_job(epoch, span, nc, code, cells, threshold=48, sign=False):
    return Descriptor(epoch=epoch, span=span, nc=nc, sats=[Satellite(code)], cells=cells,
                      threshold=threshold, sign=sign)
