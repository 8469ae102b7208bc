import numpy as np
import scipy.fft

SAMPLES_PER_MS = 2048
CHIPS = 1023


def signed(value, bits):
    value = int(value) & ((1 << bits) - 1)
    return value - (1 << bits) if value >> (bits - 1) else value


# BLOCK STEPS


def carrier_wipe(samples, fcw):
    """Remove the carrier with an exact complex exponential.

    The phase restarts at zero for every block and follows the 32-bit carrier word,
    so the reference searches the same frequency as the engine's cell.
    """
    n = np.arange(samples.size, dtype=np.uint64)
    phase = ((n * np.uint64(fcw & 0xFFFFFFFF)) & np.uint64(0xFFFFFFFF)).astype(np.float64)
    return samples * np.exp(-2j * np.pi * phase / 2.0**32)


def fold(wiped, span, signs=None):
    """Coherent sum of the block's code periods, each multiplied by its data sign."""
    periods = wiped.reshape(span, SAMPLES_PER_MS)
    if signs is not None:
        periods = periods * np.where(np.asarray(signs) == 1, -1.0, 1.0)[:, None]
    return periods.sum(axis=0)


def code_replica(chips, rate):
    """Code resampled at the rate word: sample n takes chip floor(n RATE / 2^32) mod 1023."""
    n = np.arange(SAMPLES_PER_MS, dtype=np.uint64)
    chip = ((n * np.uint64(rate)) >> np.uint64(32)) % np.uint64(CHIPS)
    return np.asarray(chips, dtype=np.float64)[chip.astype(np.int64)]


def correlate(folded, replica):
    """Circular correlation r[t] = sum over n of folded[n + t] replica[n]."""
    spectrum = scipy.fft.fft(folded) * np.conj(scipy.fft.fft(replica))
    return scipy.fft.ifft(spectrum)


def slide(block, span, drift):
    """Whole-sample phase slide of a block, from the signed 16-bit drift word."""
    shift = np.floor(block * span * signed(drift, 16) / 4096.0 + 0.5)
    return int(shift) % SAMPLES_PER_MS


# CELLS AND JOBS


def cell_grid(samples, first_ms, span, blocks, fcw, drift, chips, rate, signs=None):
    """Noncoherent sum of squared correlation magnitudes over the cell's blocks.

    samples holds the snapshot from its first millisecond as complex values, and
    signs, when given, holds one sign bit per snapshot millisecond.
    """
    replica = code_replica(chips, rate)
    grid = np.zeros(SAMPLES_PER_MS)
    for block in range(blocks):
        start = first_ms + block * span
        data = samples[start * SAMPLES_PER_MS:(start + span) * SAMPLES_PER_MS]
        block_signs = None if signs is None else signs[start:start + span]
        power = np.abs(correlate(fold(carrier_wipe(data, fcw), span, block_signs), replica))**2
        grid += np.roll(power, -slide(block, span, drift))
    return grid


def job_grids(samples, first_ms, plan, chips_of, signs_of=None):
    """Grid of every cell of a job plan, in cell-list order.

    chips_of maps a code index to its chips, signs_of a satellite index to its sign
    bits per snapshot millisecond (used when the plan has sign wipe-off).
    """
    grids = []
    for cell in plan.cells:
        signs = signs_of(cell.satellite) if (plan.sign and signs_of) else None
        grids.append(cell_grid(samples, first_ms, plan.span, plan.blocks, cell.fcw, cell.drift,
                               chips_of(plan.codes[cell.satellite]),
                               plan.rates[cell.satellite], signs))
    return grids


# FIGURE OF MERIT


def pnr_db(grid):
    """Peak-to-noise ratio: largest grid value over the mean of all 2,048 values, in dB.

    The mean includes the peak. The same definition is applied to the engine's
    integer grids, computed in double precision, so the exponent of a grid cancels.
    """
    grid = np.asarray(grid, dtype=np.float64)
    mean = grid.mean()
    if mean <= 0.0:
        return float("nan")
    return float(10.0 * np.log10(grid.max() / mean))
