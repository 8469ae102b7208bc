from dataclasses import dataclass, field
from typing import List

import numpy as np

from . import cd as collective
from . import fixed
from .detect import detect_satellite
from .words import DONE, record_words, result_block_words


@dataclass
class BlockTrace:
    cell: int
    block: int
    sf: int
    sn: int
    exponent: int
    slide: int


@dataclass
class JobResult:
    grids: List[np.ndarray]             # per cell in list order
    peaks: list                         # per satellite, list of Peak
    job_exp: int
    saturated: bool
    result_words: List[int]
    blocks: List[BlockTrace] = field(default_factory=list)
    collective: object = None           # CdResult of a CD job

    def record(self, jobid, nsat, index):
        return record_words(jobid, DONE, 0, self.saturated, nsat, self.job_exp, index)


class SpectrumCache:
    """Spectra by code index and rate, dropped when a code is reloaded."""

    def __init__(self):
        self.entries = {}

    def get(self, code, chips, rate):
        key = (code, rate)
        if key not in self.entries:
            self.entries[key] = fixed.code_spectrum(chips, rate)
        return self.entries[key]

    def invalidate(self, code):
        for key in [k for k in self.entries if k[0] == code]:
            del self.entries[key]


def sign_of_epoch(code_entry, epoch):
    """Data sign bit of an epoch from a code image, or None outside its sequence."""
    offset = (epoch - code_entry.sign_base) & 0xFFFF
    if offset >= 128:
        return None
    return code_entry.sign_bits[offset]


def correlate_block(samples_i, samples_q, fcw, signs, spectrum):
    """One block through wipe-off, fold, both transforms and the multiply."""
    yi, yq = fixed.wipe_off(samples_i, samples_q, fcw)
    fi, fq = fixed.fold(yi, yq, signs)
    xr, xi, sf = fixed.fold_normalize(fi, fq)
    yr, yim = fixed.forward(xr, xi)
    pr, pi = fixed.multiply(yr, yim, spectrum[0], spectrum[1])
    nr, ni, sn = fixed.block_normalize(pr, pi)
    rr, ri = fixed.inverse(nr, ni)
    return rr, ri, sf, sn


def run_job(desc, read_span, codes, spectra=None, keep_trace=False, geometry=None):
    """Grids, peaks and result words of an accepted descriptor.

    read_span(epoch, span) returns the complex samples of span milliseconds from
    epoch; codes maps a code index to an object with chips, sign_base and sign_bits.
    A CD job given its geometry words also gets its collective result behind the peaks.
    """
    spectra = SpectrumCache() if spectra is None else spectra
    span, count = desc.span, desc.nc
    grids = []
    job_exp = None
    saturated = False
    trace = []

    for cell in desc.cells:
        sat = desc.sats[cell.sat]
        code = codes[sat.code]
        spectrum = spectra.get(sat.code, code.chips, sat.rate)
        grid = None
        for block in range(count):
            first = (desc.epoch + block * span) & 0xFFFF
            si, sq = read_span(first, span)
            if desc.sign:
                signs = [sign_of_epoch(code, (first + m) & 0xFFFF) for m in range(span)]
            else:
                signs = [0] * span
            rr, ri, sf, sn = correlate_block(si, sq, cell.fcw, signs, spectrum)
            exponent = sf + sn + 22
            if job_exp is None:
                job_exp = fixed.job_exponent(exponent, count)
            c, clamped = fixed.align(fixed.power(rr, ri), job_exp, exponent)
            shift = fixed.slide(block, span, cell.drift)
            grid, clamped_sum = fixed.accumulate(grid, c, shift)
            saturated |= clamped or clamped_sum
            if keep_trace:
                trace.append(BlockTrace(cell.cell, block, sf, sn, exponent, shift))
        grids.append(grid)

    peaks = []
    for sat_index in range(len(desc.sats)):
        members = [i for i, c in enumerate(desc.cells) if c.sat == sat_index]
        peaks.append(detect_satellite([grids[i] for i in members], members[0], desc.threshold))

    result = JobResult(grids=grids, peaks=peaks, job_exp=job_exp, saturated=saturated,
                       result_words=result_block_words(peaks), blocks=trace)
    if desc.cd and geometry is not None:
        params = collective.CdParams.from_words(desc.cd_words)
        result.collective = collective.run_cd(grids, geometry[:len(desc.sats)], params)
        result.result_words += result.collective.words
    return result
