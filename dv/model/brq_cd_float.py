from dataclasses import dataclass

import numpy as np

PHASES = 2048
TURN = 1024
CONTRIB_LIMIT = 65535.0


def signed(value, bits):
    value = int(value) & ((1 << bits) - 1)
    return value - (1 << bits) if value >> (bits - 1) else value


# GEOMETRY

@dataclass
class Satellite:
    tau0: float         # samples at the assistance position with zero bias
    north: float        # samples of code phase per rho unit
    east: float
    weight: float       # unity is 1.0
    grid: np.ndarray
    mean: float

    @classmethod
    def from_word(cls, word, grid):
        grid = np.asarray(grid, dtype=np.float64)
        return cls(tau0=(word & 0xFFFFFF) / 2.0**13,
                   north=signed(word >> 24, 16) / 2.0**14,
                   east=signed(word >> 40, 16) / 2.0**14,
                   weight=((word >> 56) & 0xFF) / 16.0,
                   grid=grid, mean=float(grid.mean()))


def phases(sat, theta, rho, bias):
    """Code phase in samples; theta in table steps, bias in 1/8 sample."""
    angle = 2.0 * np.pi * np.asarray(theta, dtype=np.float64) / TURN
    shift = rho * (sat.north * np.cos(angle) + sat.east * np.sin(angle)) + bias / 8.0
    return np.mod(sat.tau0 + shift, PHASES)


def read(grid, phase):
    low = np.floor(phase).astype(np.int64) % PHASES
    fraction = phase - np.floor(phase)
    return grid[low] + fraction * (grid[(low + 1) % PHASES] - grid[low])


def contributions(sat, theta, rho, bias):
    """Gi / mu times the weight, in the metric's 1/16 units."""
    if sat.mean <= 0.0:
        return np.zeros(np.broadcast(theta, rho, bias).shape)
    value = read(sat.grid, phases(sat, theta, rho, bias))
    return np.minimum(16.0 * sat.weight * value / sat.mean, CONTRIB_LIMIT)


def metric(sats, theta, rho, bias):
    return sum(contributions(sat, theta, rho, bias) for sat in sats)


# SEARCH

@dataclass
class Grid:
    thlog: int
    nrho: int
    rstep: int
    bstep: int
    nbias: int
    frstep: int
    frn: int
    ftstep: int
    ftn: int
    fbstep: int
    fbn: int

    @classmethod
    def from_words(cls, g0, g1, g2):
        return cls(thlog=(g0 >> 40) & 0xF, nrho=(g0 >> 48) & 0xFF, rstep=g1 & 0xFFFF,
                   bstep=(g1 >> 16) & 0xFF, nbias=(g1 >> 32) & 0x1FF, frstep=g2 & 0xFFFF,
                   frn=(g2 >> 16) & 7, ftstep=(g2 >> 24) & 0xFF, ftn=(g2 >> 32) & 7,
                   fbstep=(g2 >> 40) & 0x3F, fbn=(g2 >> 48) & 7)


def coarse_points(grid):
    theta = (np.arange(1 << grid.thlog) * (TURN >> grid.thlog))[:, None, None]
    rho = (np.arange(grid.nrho) * grid.rstep)[None, :, None]
    bias = (8 * grid.bstep * np.arange(grid.nbias))[None, None, :]
    return np.broadcast_arrays(theta, rho, bias)


def fine_points(grid, theta0, rho0, bias0):
    theta = ((theta0 + grid.ftstep * np.arange(-grid.ftn, grid.ftn + 1)) % TURN)[:, None, None]
    rho = (rho0 + grid.frstep * np.arange(-grid.frn, grid.frn + 1))[None, :, None]
    bias = (bias0 + grid.fbstep * np.arange(-grid.fbn, grid.fbn + 1))[None, None, :]
    return np.broadcast_arrays(theta, rho, bias)


def best_of(sats, points, usable=None):
    values = metric(sats, *points).reshape(-1)
    if usable is not None:
        values = np.where(usable.reshape(-1), values, -np.inf)
    index = int(np.argmax(values))
    return tuple(int(p.reshape(-1)[index]) for p in points), float(values[index])


def search(sats, grid):
    """Best coarse and best fine candidate as ((theta, rho, bias), metric)."""
    coarse = best_of(sats, coarse_points(grid))
    points = fine_points(grid, *coarse[0])
    fine = best_of(sats, points, points[1] >= 0)
    return coarse, fine


# ROUNDING BOUND

def rounding_bound(sats, candidate):
    """Largest difference between the fixed-point and the float metric at a candidate.

    Summed over the satellites: the phase error of the projection table and its
    rounding plus the 8-bit fraction, times the steepest grid step near the read;
    half a unit of the interpolation; the floor of the mean, the reciprocal and the
    weight rounding, as a relative error of the scale; half a unit of the result.
    """
    theta, rho, bias = candidate
    total = 0.0
    for sat in sats:
        if sat.mean <= 0.0:
            continue
        mu = int(sat.grid.sum()) >> 11
        if mu == 0:
            total += CONTRIB_LIMIT
            continue
        e = mu.bit_length()
        phase = float(phases(sat, theta, rho, bias))
        low = int(np.floor(phase))
        slope = max(abs(sat.grid[(low + d + 1) % PHASES] - sat.grid[(low + d) % PHASES])
                    for d in (-1, 0, 1))
        table = 0.5 / 32767.0 * (abs(sat.north) + abs(sat.east))
        phase_error = abs(rho) * (table + 2.0**-22) + 2.0**-8
        value_error = slope * phase_error + 0.5
        value = float(read(sat.grid, phase)) + value_error
        scale = 16.0 * sat.weight / sat.mean
        scale_error = (16.0 * sat.weight * (2.0**-(e + 15) * (1.0 + 1.0 / mu)
                                            + 1.0 / (mu * sat.mean))
                       + 2.0**-(e + 8))
        total += 0.5 + value * scale_error + scale * value_error
    return total


def neighbours(grid, first, second):
    """Whether two candidates are equal or adjacent on the fine grid."""
    dtheta = (first[0] - second[0]) % TURN
    dtheta = min(dtheta, TURN - dtheta)
    return (dtheta <= grid.ftstep and abs(first[1] - second[1]) <= grid.frstep
            and abs(first[2] - second[2]) <= grid.fbstep)


def agrees(sats, grid, model_best, float_best):
    """The agreement rule between the model's best fine candidate and the float search."""
    if tuple(model_best) == tuple(float_best):
        return True
    if not neighbours(grid, model_best, float_best):
        return False
    gap = float(metric(sats, *float_best)) - float(metric(sats, *model_best))
    return gap < rounding_bound(sats, model_best) + rounding_bound(sats, float_best)
