from dataclasses import dataclass

import numpy as np

from .fixed import NPHASE

PEAKS = 4
PHASE_MOD = 1 << 17


@dataclass
class Peak:
    value: int
    phase: int          # 11.6 fixed point
    ordinal: int        # position in the job's cell list
    doppler: int        # 1/64 of a cell spacing
    detected: bool
    edge: bool
    mean: int


def cell_mean(grid):
    return int(grid.sum()) >> 11


def code_peaks(grid):
    before = np.roll(grid, 1)
    after = np.roll(grid, -1)
    return np.nonzero((grid > before) & (grid >= after))[0]


def kept_peaks(grid):
    """Four largest code peaks, larger first and lower index first among equals."""
    index = code_peaks(grid)
    order = np.lexsort((index, -grid[index]))
    return [int(g) for g in index[order][:PEAKS]]


def interpolate(a, b, c):
    den = 2 * b - a - c
    return (64 * (c - a) + den) // (2 * den)


def doppler_candidates(grids, kept):
    """Candidates of one satellite as (value, position, g) from its cells in Doppler order."""
    candidates = []
    count = len(grids)
    for position in range(count):
        grid = grids[position]
        for g in kept[position]:
            value = int(grid[g])
            if position > 0 and not value > int(grids[position - 1][g]):
                continue
            if position < count - 1 and not value >= int(grids[position + 1][g]):
                continue
            candidates.append((value, position, g))
    candidates.sort(key=lambda item: (-item[0], item[1], item[2]))
    return candidates[:PEAKS]


def refine(grids, position, g, first_ordinal, means, threshold):
    grid = grids[position]
    value = int(grid[g])
    a = int(grid[(g - 1) % NPHASE])
    c = int(grid[(g + 1) % NPHASE])
    phase = (64 * g + interpolate(a, value, c)) % PHASE_MOD
    if 0 < position < len(grids) - 1:
        low = int(grids[position - 1][g])
        high = int(grids[position + 1][g])
        doppler, edge = interpolate(low, value, high), False
    else:
        doppler, edge = 0, True
    mean = means[position]
    return Peak(value=value, phase=phase, ordinal=first_ordinal + position, doppler=doppler,
                detected=16 * value > mean * threshold, edge=edge, mean=mean)


def detect_satellite(grids, first_ordinal, threshold):
    """Reported peaks of one satellite; grids are its cells in list order."""
    means = [cell_mean(grid) for grid in grids]
    kept = [kept_peaks(grid) for grid in grids]
    return [refine(grids, position, g, first_ordinal, means, threshold)
            for _, position, g in doppler_candidates(grids, kept)]
