import math
from dataclasses import dataclass, field
from typing import List

import numpy as np

from .detect import cell_mean
from .fixed import NPHASE, bitlen, round_away, signed
from .words import CD, COUNT, NONE, ORDER, field_get, field_put

MASK32 = (1 << 32) - 1
TAU_FRAC = 21
THETA_STEPS = 1024
TOP_MAX = 8
CONTRIB_MAX = (1 << 16) - 1
METRIC_BITS = 20
BUDGET = 416
BUDGET_START = 96
SLOT_CYCLES = 512
BEARING_MIN = 32
GRID_GAP = 64
SCAN_MAX = 1 << 20

SIN = np.array([round_away(32767.0 * math.sin(2.0 * math.pi * t / THETA_STEPS))
                for t in range(THETA_STEPS)], dtype=np.int64)
COS = np.roll(SIN, -256)


# DESCRIPTOR AND GEOMETRY WORDS

@dataclass
class CdParams:
    geoaddr: int = 0
    ntop: int = 8
    thlog: int = 4
    nrho: int = 8
    rstep: int = 1
    bstep: int = 1
    nbias: int = 8
    frstep: int = 1
    frn: int = 1
    ftstep: int = 1
    ftn: int = 1
    fbstep: int = 4
    fbn: int = 1

    @property
    def nth(self):
        return 1 << self.thlog

    def words(self):
        g0 = (field_put(self.geoaddr, 31, 0) | field_put(self.ntop, 35, 32)
              | field_put(self.thlog, 43, 40) | field_put(self.nrho, 55, 48))
        g1 = (field_put(self.rstep, 15, 0) | field_put(self.bstep, 23, 16)
              | field_put(self.nbias, 40, 32))
        g2 = (field_put(self.frstep, 15, 0) | field_put(self.frn, 18, 16)
              | field_put(self.ftstep, 31, 24) | field_put(self.ftn, 34, 32)
              | field_put(self.fbstep, 45, 40) | field_put(self.fbn, 50, 48))
        return [g0, g1, g2]

    @classmethod
    def from_words(cls, words):
        g0, g1, g2 = words
        return cls(geoaddr=field_get(g0, 31, 0), ntop=field_get(g0, 35, 32),
                   thlog=field_get(g0, 43, 40), nrho=field_get(g0, 55, 48),
                   rstep=field_get(g1, 15, 0), bstep=field_get(g1, 23, 16),
                   nbias=field_get(g1, 40, 32), frstep=field_get(g2, 15, 0),
                   frn=field_get(g2, 18, 16), ftstep=field_get(g2, 31, 24),
                   ftn=field_get(g2, 34, 32), fbstep=field_get(g2, 45, 40),
                   fbn=field_get(g2, 50, 48))


@dataclass
class Geometry:
    tauref: int         # 11.13 samples
    hn: int             # signed, 14 fraction bits
    he: int
    wgt: int = 16       # 4 fraction bits

    def word(self):
        return (field_put(self.tauref, 23, 0) | field_put(self.hn, 39, 24)
                | field_put(self.he, 55, 40) | field_put(self.wgt, 63, 56))

    @classmethod
    def from_word(cls, word):
        return cls(tauref=field_get(word, 23, 0), hn=signed(field_get(word, 39, 24), 16),
                   he=signed(field_get(word, 55, 40), 16), wgt=field_get(word, 63, 56))


def geometry_address(params):
    return params.geoaddr & ~0x7F


# SCAN LENGTH AND RATE

def pair_cycles(k):
    return -(-k // 4)


def scan_cycles(params, k):
    q = pair_cycles(k)
    coarse = params.nth * max(params.nrho * params.nbias * q // 2, BEARING_MIN)
    fine_rows = (2 * params.frn + 1) * (params.fbn + 1) * q
    return coarse + GRID_GAP + (2 * params.ftn + 1) * max(fine_rows, BEARING_MIN)


def scan_slots(params, k):
    return -(-scan_cycles(params, k) // BUDGET)


def coarse_count(params):
    return params.nth * params.nrho * params.nbias


def fine_count(params):
    return (2 * params.ftn + 1) * (2 * params.frn + 1) * (2 * params.fbn + 1)


def evaluations(params, k):
    """Satellite evaluations of a scan, the discarded half pairs not counted."""
    return k * (coarse_count(params) + fine_count(params))


# VALIDATION

def count_ok(params, nsat):
    return (nsat >= 2 and 1 <= params.ntop <= TOP_MAX and params.thlog <= 8
            and 1 <= params.nrho <= 64 and 1 <= params.bstep <= 7
            and params.nbias % 2 == 0 and 2 <= params.nbias <= 256
            and 1 <= params.fbstep <= 56 and scan_cycles(params, nsat) <= SCAN_MAX)


def order_ok(desc):
    if desc.ncell != desc.nsat:
        return False
    first = desc.cells[0].cell
    return all(cell.cell == first + k for k, cell in enumerate(desc.cells))


def validate_cd(desc, cd_build, stage):
    """The CD part of validation at one stage (COUNT, CD or ORDER), NONE when it passes."""
    if not desc.cd:
        return NONE
    if stage == COUNT:
        params = CdParams.from_words(desc.cd_words or [0, 0, 0])
        return COUNT if cd_build and not count_ok(params, desc.nsat) else NONE
    if stage == CD:
        return CD if not cd_build else NONE
    if stage == ORDER:
        return ORDER if cd_build and not order_ok(desc) else NONE
    return NONE


# PROJECTIONS AND PHASES

def projection(hn, he, theta):
    theta = np.asarray(theta, dtype=np.int64) % THETA_STEPS
    return (hn * COS[theta] + he * SIN[theta] + 128) >> 8


def tau(tauref, proj, rho, bias):
    return ((tauref << 8) + rho * proj + (bias << 18)) & MASK32


def stepped_taus(start, rho_step, bias_step, rows, columns):
    """Phases of a rows x columns block by the additions the engine makes."""
    out = np.zeros((rows, columns), dtype=np.int64)
    row_start = start & MASK32
    for row in range(rows):
        value = row_start
        for column in range(columns):
            out[row, column] = value
            value = (value + bias_step) & MASK32
        row_start = (row_start + rho_step) & MASK32
    return out


# WEIGHTS AND CONTRIBUTIONS

def reciprocal(mu):
    e = bitlen(mu)
    return ((1 << (e + 15)) - 1) // mu, e


def weight(wgt, mu):
    if mu == 0:
        return 0, 0
    recip, e = reciprocal(mu)
    return (wgt * recip + 128) >> 8, e


def interpolate(grid, taus):
    i = (taus >> TAU_FRAC) & (NPHASE - 1)
    f = (taus >> 13) & 0xFF
    low = grid[i]
    high = grid[(i + 1) & (NPHASE - 1)]
    return low + ((f * (high - low) + 128) >> 8)


def contribution(gi, w, e):
    if w == 0:
        return np.zeros_like(gi)
    s = e + 7
    return np.minimum((gi * w + (1 << (s - 1))) >> s, CONTRIB_MAX)


# CANDIDATE LISTS

@dataclass
class Candidate:
    metric: int
    theta: int
    rho: int
    bias: int

    def words(self):
        return [(field_put(self.metric, 19, 0) | field_put(self.theta, 29, 20)
                 | field_put(self.rho, 55, 32) | field_put(1, 63, 63)),
                field_put(self.bias, 15, 0)]


def insert(ranking, candidate, top):
    """Sorted insertion: behind every entry with an equal or larger metric."""
    position = len(ranking)
    while position > 0 and ranking[position - 1].metric < candidate.metric:
        position -= 1
    if position < top:
        ranking.insert(position, candidate)
        del ranking[top:]
    return position


def list_words(ranking):
    words = []
    for rank in range(TOP_MAX):
        words += ranking[rank].words() if rank < len(ranking) else [0, 0]
    return words


def sat_word(phase, contrib, value):
    return (field_put(phase >> 13, 18, 0) | field_put(contrib, 35, 20)
            | field_put(value, 63, 40))


# SCAN

@dataclass
class Satellite:
    geometry: Geometry
    grid: np.ndarray
    mu: int
    w: int
    e: int


@dataclass
class CdResult:
    coarse: List[Candidate]
    fine: List[Candidate]
    sat_words: List[int]
    cycles: int
    slots: int
    evaluations: int
    words: List[int] = field(default_factory=list)


def prepare(grids, geometry):
    sats = []
    for grid, geo in zip(grids, geometry):
        grid = np.asarray(grid, dtype=np.int64)
        mu = cell_mean(grid)
        w, e = weight(geo.wgt, mu)
        sats.append(Satellite(geo, grid, mu, w, e))
    return sats


def evaluate(sats, taus):
    """Metric of every candidate; taus[k] holds satellite k's phases."""
    metric = 0
    for sat, phase in zip(sats, taus):
        metric = metric + contribution(interpolate(sat.grid, phase), sat.w, sat.e)
    return metric


def keep_best(ranking, metrics, candidate_of, top, allowed=None):
    """Insert a block of candidates, given in scan order, into a ranking."""
    flat = np.asarray(metrics).reshape(-1)
    order = np.arange(flat.size)
    if allowed is not None:
        order = order[np.asarray(allowed).reshape(-1)]
    chosen = order[np.argsort(-flat[order], kind="stable")[:top]]
    for index in sorted(chosen):
        insert(ranking, candidate_of(int(index), int(flat[index])), top)


def coarse_scan(sats, params):
    ranking = []
    rho_index = np.arange(params.nrho, dtype=np.int64)[:, None]
    bias_index = np.arange(params.nbias, dtype=np.int64)[None, :]
    for m in range(params.nth):
        theta = m << (10 - params.thlog)
        taus = []
        for sat in sats:
            proj = int(projection(sat.geometry.hn, sat.geometry.he, theta))
            taus.append(tau(sat.geometry.tauref, proj, rho_index * params.rstep,
                            8 * bias_index * params.bstep))
        metrics = evaluate(sats, taus)

        def candidate_of(index, metric, theta=theta):
            n, j = divmod(index, params.nbias)
            return Candidate(metric, theta, n * params.rstep, 8 * j * params.bstep)

        keep_best(ranking, metrics, candidate_of, params.ntop)
    return ranking


def fine_grid(params, centre):
    v = np.arange(-params.ftn, params.ftn + 1, dtype=np.int64)
    u = np.arange(-params.frn, params.frn + 1, dtype=np.int64)
    w = np.arange(-params.fbn, params.fbn + 1, dtype=np.int64)
    thetas = (centre.theta + v * params.ftstep) % THETA_STEPS
    rhos = centre.rho + u * params.frstep
    biases = centre.bias + w * params.fbstep
    return thetas, rhos, biases


def fine_scan(sats, params, centre):
    ranking = []
    thetas, rhos, biases = fine_grid(params, centre)
    best_words = None
    for theta in thetas:
        theta = int(theta)
        taus, values, contribs = [], [], []
        for sat in sats:
            proj = int(projection(sat.geometry.hn, sat.geometry.he, theta))
            phase = tau(sat.geometry.tauref, proj, rhos[:, None], biases[None, :])
            value = interpolate(sat.grid, phase)
            taus.append(phase)
            values.append(value)
            contribs.append(contribution(value, sat.w, sat.e))
        metrics = sum(contribs)
        allowed = np.broadcast_to(rhos[:, None] >= 0, metrics.shape)

        def candidate_of(index, metric, theta=theta):
            n, j = divmod(index, len(biases))
            return Candidate(metric, theta, int(rhos[n]), int(biases[j]))

        before = ranking[0] if ranking else None
        keep_best(ranking, metrics, candidate_of, params.ntop, allowed)
        if ranking and ranking[0] is not before:
            n = (ranking[0].rho - rhos[0]) // params.frstep if params.frstep else 0
            j = (ranking[0].bias - biases[0]) // params.fbstep
            best_words = [sat_word(int(t[n, j]), int(c[n, j]), int(g[n, j]))
                          for t, c, g in zip(taus, contribs, values)]
    return ranking, best_words


def run_cd(grids, geometry, params):
    """Collective result of a CD job from its cell grids and geometry words or records."""
    geometry = [g if isinstance(g, Geometry) else Geometry.from_word(g) for g in geometry]
    sats = prepare(grids, geometry)
    coarse = coarse_scan(sats, params)
    fine, best_words = fine_scan(sats, params, coarse[0])
    k = len(sats)
    result = CdResult(coarse=coarse, fine=fine, sat_words=best_words,
                      cycles=scan_cycles(params, k), slots=scan_slots(params, k),
                      evaluations=evaluations(params, k))
    result.words = list_words(fine) + list_words(coarse) + best_words
    return result


def candidate_taus(geometry, candidate):
    """Phase words of every satellite at one candidate."""
    return [int(tau(g.tauref, int(projection(g.hn, g.he, candidate.theta)), candidate.rho,
                    candidate.bias)) for g in geometry]
