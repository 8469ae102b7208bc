import math
from dataclasses import dataclass, field

import numpy as np

import brq_rf
from brq_model import detect, words
from brq_model.cd import CdParams, Geometry
from brq_model.job import run_job

PHASES = 2048
TURN = 1024
SAMPLE_METRES = 299792458.0 / 2.048e6
RHO_METRES = 10.0
SAMPLES_PER_RHO = RHO_METRES / SAMPLE_METRES


# Coarse bearings every 16 table steps, rho every 16 units and bias every sample. The fine
# grid spans a coarse step in each direction at a quarter of the step.
SCENE_GRID = CdParams(ntop=8, thlog=6, nrho=16, rstep=16, bstep=1, nbias=24,
                      frstep=4, frn=3, ftstep=4, ftn=3, fbstep=2, fbn=3)


@dataclass
class Scene:
    name: str
    grids: list
    geometry: list              # geometry words
    params: CdParams
    truth: tuple                # theta (table steps), rho (units), bias (1/8 sample)
    phases: list                # true code phase per satellite, samples
    strong: list
    blocks: int
    extra: dict = field(default_factory=dict)

    @property
    def k(self):
        return len(self.grids)


# GEOMETRY

def draw_geometry(rng, k, truth, tauref=None, weights=None):
    """Geometry words of k satellites in random directions, and the true phases."""
    theta, rho, bias = truth
    angle = 2.0 * math.pi * theta / TURN
    out, phases = [], []
    for number in range(k):
        azimuth = rng.uniform(0.0, 2.0 * math.pi)
        elevation = math.radians(rng.uniform(5.0, 80.0))
        horizontal = -math.cos(elevation) * SAMPLES_PER_RHO
        hn = int(round(horizontal * math.cos(azimuth) * 2**14))
        he = int(round(horizontal * math.sin(azimuth) * 2**14))
        reference = int(rng.integers(0, 1 << 24)) if tauref is None else tauref[number]
        wgt = 16 if weights is None else weights[number]
        geometry = Geometry(tauref=reference, hn=hn, he=he, wgt=wgt)
        offset = rho * (hn * math.cos(angle) + he * math.sin(angle)) / 2**14
        phases.append((reference / 2**13 + offset + bias / 8.0) % PHASES)
        out.append(geometry.word())
    return out, phases


def draw_truth(rng, params):
    theta = int(rng.integers(0, TURN))
    rho = int(rng.integers(params.rstep, (params.nrho - 2) * params.rstep))
    bias = int(rng.integers(16, 8 * params.bstep * (params.nbias - 3)))
    return theta, rho, bias


# GRIDS

def triangle(phase):
    """Correlation magnitude over code phase for a chip of two samples."""
    offset = (np.arange(PHASES) - phase + PHASES / 2) % PHASES - PHASES / 2
    return np.maximum(0.0, 1.0 - np.abs(offset) / 2.0)


def drawn_grid(rng, phase, snr, blocks, scale=1024.0):
    """Noncoherent sum of blocks of unit complex noise around a correlation triangle.

    snr is the post-correlation power of the signal over the noise power in one block.
    """
    amplitude = math.sqrt(snr) * triangle(phase)
    total = np.zeros(PHASES)
    for _ in range(blocks):
        carrier = np.exp(1j * rng.uniform(0.0, 2.0 * math.pi))
        noise = (rng.normal(0.0, math.sqrt(0.5), PHASES)
                 + 1j * rng.normal(0.0, math.sqrt(0.5), PHASES))
        total += np.abs(amplitude * carrier + noise) ** 2
    return np.minimum(np.floor(total * scale), (1 << 24) - 1).astype(np.int64)


def drawn_scene(name, k, strong, snr_strong=30.0, snr_weak=0.6, blocks=8, params=SCENE_GRID,
                truth=None, tauref=None, weights=None):
    rng = brq_rf.rng_of(f"cd-scene/{name}")
    truth = draw_truth(rng, params) if truth is None else truth
    geometry, phases = draw_geometry(rng, k, truth, tauref, weights)
    grids = [drawn_grid(rng, phase, snr_strong if number < strong else snr_weak, blocks)
             for number, phase in enumerate(phases)]
    return Scene(name, grids, geometry, params, truth, phases, [n < strong for n in range(k)],
                 blocks)


def wrap_scene(name="wrap", k=5, params=SCENE_GRID):
    """A scene whose true phase of satellite 0 lies past 2,048 samples from its TAUREF."""
    rng = brq_rf.rng_of(f"cd-scene/{name}/tauref")
    tauref = [int(rng.integers(0, 1 << 24)) for _ in range(k)]
    tauref[0] = (PHASES << 13) - (3 << 13)
    truth = (0, 6 * params.rstep, 8 * 12)
    return drawn_scene(name, k, strong=k, snr_strong=20.0, params=params, truth=truth,
                       tauref=tauref)


# SNAPSHOT GRIDS

def snapshot_scene(name, k, strong, cn0_strong=45.0, cn0_weak=27.0, blocks=4, span=2,
                   params=SCENE_GRID):
    """Grids made by the fixed-point model from a synthetic snapshot with these phases."""
    rng = brq_rf.rng_of(f"cd-snapshot/{name}")
    truth = draw_truth(rng, params)
    geometry, phases = draw_geometry(rng, k, truth)
    codes = [int(c) for c in rng.choice(32, size=k, replace=False)]
    satellites = [brq_rf.Satellite(code=code, doppler_hz=float(rng.uniform(-3000.0, 3000.0)),
                                   code_phase=phase,
                                   cn0_dbhz=cn0_strong if number < strong else cn0_weak,
                                   bit_period_ms=1000,
                                   carrier_phase=float(rng.uniform(0.0, 2.0 * math.pi)))
                  for number, (code, phase) in enumerate(zip(codes, phases))]
    scenario = brq_rf.Scenario(name=name, seed=f"cd-snapshot/{name}",
                               milliseconds=span * blocks, satellites=satellites)
    shot = brq_rf.snapshot(scenario)
    samples = shot.samples
    si = np.real(samples).astype(np.int64)
    sq = np.imag(samples).astype(np.int64)

    def read_span(epoch, count):
        start = epoch * PHASES
        return si[start:start + count * PHASES], sq[start:start + count * PHASES]

    entries = {sat.code: _CodeEntry(brq_rf.chip_bits(brq_rf.random_code(scenario.code_set,
                                                                        sat.code)))
               for sat in satellites}
    desc = words.Descriptor(
        epoch=0, span=span, nc=blocks,
        sats=[words.Satellite(code=s.code, rate=brq_rf.rate_word(s.doppler_hz))
              for s in satellites],
        cells=[words.Cell(sat=n, cell=n, fcw=brq_rf.from_unsigned(brq_rf.fcw_word(s.doppler_hz), 32),
                          drift=brq_rf.from_unsigned(brq_rf.drift_word(s.doppler_hz), 16))
               for n, s in enumerate(satellites)],
        cd=True, cd_words=params.words())
    result = run_job(desc, read_span, entries)
    return Scene(name, result.grids, geometry, params, truth, phases,
                 [n < strong for n in range(k)], blocks,
                 extra={"descriptor": desc, "read_span": read_span, "codes": entries})


@dataclass
class _CodeEntry:
    chips: np.ndarray
    sign_base: int = 0
    sign_bits: list = field(default_factory=lambda: [0] * 128)


# SINGLE-SATELLITE DETECTION

def single_detection_found(grid, phase, tolerance=2.0):
    """Whether the grid's largest code peak lies within tolerance of the true phase."""
    best = detect.kept_peaks(grid)[0]
    offset = (best - phase + PHASES / 2) % PHASES - PHASES / 2
    return abs(offset) <= tolerance


def phase_errors(scene, candidate_taus):
    """Distance in samples of each satellite's predicted phase from its true phase."""
    out = []
    for word, phase in zip(candidate_taus, scene.phases):
        offset = (word / 2.0**21 - phase + PHASES / 2) % PHASES - PHASES / 2
        out.append(abs(offset))
    return out
