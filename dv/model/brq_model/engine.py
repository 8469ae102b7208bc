from dataclasses import dataclass, field

import numpy as np

from . import cd as collective
from . import fixed
from .job import SpectrumCache, run_job, sign_of_epoch
from .words import (CAPTURE, CD, CODE, COUNT, DONE, NONE, ORDER, REGION, REJECTED,
                    SIGN, WINDOW, Descriptor, record_words)

RING_MS = 128
BEATS_PER_MS = 512
EPOCH_MASK = 0xFFFF
COUNTER_MAX = 0xFFFFFFFF

# Code rate words within 8 % of the nominal rate
RATE_MIN = 0x75555556
RATE_MAX = 0x8AAAAAAA


def epoch_in_window(epoch, start, length):
    return ((epoch - start) & EPOCH_MASK) < length


# CAPTURE

@dataclass
class Stamp:
    epoch: int = 0
    valid: bool = False
    written: bool = False

    def word(self):
        return self.epoch | (int(self.valid) << 16) | (int(self.written) << 17)


class Capture:
    """Snapshot ring, stamps and mark handling, one beat at a time.

    pinned(epoch) tells whether an epoch lies in the window of a context that is
    enabled or has an accepted job; it is asked at the first beat of each millisecond.
    """

    STOPPED, ARMED, RUNNING, OVERFLOW = range(4)

    def __init__(self, pinned=None):
        self.pinned = pinned or (lambda epoch: False)
        self.ring = np.zeros((RING_MS, BEATS_PER_MS), np.int64)
        self.stamps = [Stamp() for _ in range(RING_MS)]
        self.state = self.STOPPED
        self.mode = 0
        self.count = 0
        self.epoch = 0
        self.beat_index = 0
        self.marked = False
        self.finished = 0
        self.slips = 0
        self.dropped = 0
        self.stopping = False
        self.events = set()

    def start(self, epoch, mode, count):
        self.state = self.ARMED
        self.stopping = False
        self.epoch = epoch & EPOCH_MASK
        self.mode = mode
        self.count = count
        self.finished = 0
        self.beat_index = 0
        self.marked = False

    def stop(self):
        """A stop takes effect at the next beat, which is not written."""
        if self.state != self.STOPPED:
            self.stopping = True

    def status_word(self):
        running = self.state in (self.ARMED, self.RUNNING)
        aligned = self.state == self.RUNNING and self.marked
        return (int(running) | (int(self.state == self.OVERFLOW) << 1)
                | (int(aligned) << 2) | (self.epoch << 16))

    def _slip(self):
        self.slips = min(self.slips + 1, COUNTER_MAX)
        self.events.add("slip")

    def _end_ms(self):
        self.finished += 1
        if self.mode == 1 and self.finished >= self.count:
            self.state = self.STOPPED
            self.events.add("done")

    def _begin_ms(self, epoch, marked):
        slot = epoch % RING_MS
        stamp = self.stamps[slot]
        if stamp.written and self.pinned(stamp.epoch):
            self.state = self.OVERFLOW
            self.events.add("overflow")
            return False
        self.stamps[slot] = Stamp(epoch=epoch)
        self.epoch = epoch
        self.marked = marked
        self.beat_index = 0
        self.state = self.RUNNING
        return True

    def _write(self, tdata):
        slot = self.epoch % RING_MS
        self.ring[slot, self.beat_index] = tdata
        self.beat_index += 1
        if self.beat_index == BEATS_PER_MS:
            self.stamps[slot].written = True
            self.stamps[slot].valid = self.marked
            self._end_ms()

    def beat(self, tdata, tuser):
        if self.stopping:
            self.stopping = False
            self.state = self.STOPPED
        if self.state == self.STOPPED:
            return
        if self.state == self.OVERFLOW:
            self.dropped = min(self.dropped + 1, COUNTER_MAX)
            return
        if self.state == self.ARMED:
            if not tuser:
                return
            epoch, marked = self.epoch, True
        elif self.beat_index == BEATS_PER_MS:
            epoch, marked = (self.epoch + 1) & EPOCH_MASK, bool(tuser)
            if not tuser:
                self._slip()
        elif tuser and self.beat_index > 0:
            self._slip()
            self._end_ms()
            if self.state == self.STOPPED:
                return
            epoch, marked = (self.epoch + 1) & EPOCH_MASK, True
        else:
            self._write(tdata)
            return
        if self._begin_ms(epoch, marked):
            self._write(tdata)
        else:
            self.dropped = min(self.dropped + 1, COUNTER_MAX)

    def stamp_valid(self, epoch):
        stamp = self.stamps[epoch % RING_MS]
        return stamp.valid and stamp.epoch == epoch

    def samples(self, epoch, span):
        """Complex samples of span milliseconds from epoch, wrapping the ring."""
        slots = [(epoch + m) % RING_MS for m in range(span)]
        return fixed.decode_beats(self.ring[slots].reshape(-1))


# CODES

@dataclass
class CodeEntry:
    chips: np.ndarray
    sign_base: int = 0
    sign_bits: list = field(default_factory=lambda: [0] * 128)

    @classmethod
    def from_words(cls, words):
        chips = np.array([(words[3 + i // 64] >> (i % 64)) & 1 for i in range(1023)], np.int64)
        signs = [(words[1] >> i) & 1 for i in range(64)] + [(words[2] >> i) & 1 for i in range(64)]
        return cls(chips=chips, sign_base=words[0] & EPOCH_MASK, sign_bits=signs)


class CodeStore:
    REFUSED, DONE, BUS_ERROR = "refused", "done", "error"

    def __init__(self):
        self.entries = {}
        self.spectra = SpectrumCache()

    def loaded(self, code):
        return code in self.entries

    def load(self, code, words, in_use=False, bus_error=False):
        if in_use:
            return self.REFUSED
        self.entries.pop(code, None)
        self.spectra.invalidate(code)
        if bus_error:
            return self.BUS_ERROR
        self.entries[code] = CodeEntry.from_words(words)
        return self.DONE


# CONTEXTS AND VALIDATION

@dataclass
class ContextConfig:
    region_first: int = 0
    region_count: int = 0
    window_start: int = 0
    window_len: int = 0

    def cell_in_region(self, cell):
        return self.region_first <= cell < self.region_first + self.region_count


def validate(desc, config, capture, codes, cd_build=False):
    """Cause of a descriptor's rejection, NONE when it is accepted."""
    span, count, nsat, ncell = desc.span, desc.nc, desc.nsat, desc.ncell
    if not (1 <= span <= 20 and count >= 1 and 1 <= ncell <= 32 and 1 <= nsat <= 16
            and count * span <= 128):
        return COUNT
    if not all(RATE_MIN <= s.rate <= RATE_MAX for s in desc.sats):
        return COUNT
    if collective.validate_cd(desc, cd_build, COUNT) != NONE:
        return COUNT
    if collective.validate_cd(desc, cd_build, CD) != NONE:
        return CD

    sat_indices = [c.sat for c in desc.cells]
    cell_ids = [c.cell for c in desc.cells]
    code_ids = [s.code for s in desc.sats]
    if (any(s >= nsat for s in sat_indices)
            or any(b < a for a, b in zip(sat_indices, sat_indices[1:]))
            or set(range(nsat)) - set(sat_indices)
            or len(set(cell_ids)) != len(cell_ids)
            or len(set(code_ids)) != len(code_ids)
            or collective.validate_cd(desc, cd_build, ORDER) != NONE):
        return ORDER

    if not all(config.cell_in_region(c) for c in cell_ids):
        return REGION

    epochs = [(desc.epoch + k) & EPOCH_MASK for k in range(count * span)]
    if not all(epoch_in_window(e, config.window_start, config.window_len) for e in epochs):
        return WINDOW
    if not all(capture.stamp_valid(e) for e in epochs):
        return CAPTURE
    if not all(codes.loaded(c) for c in code_ids):
        return CODE
    if desc.sign:
        for code in code_ids:
            if any(sign_of_epoch(codes.entries[code], e) is None for e in epochs):
                return SIGN
    return NONE


class Engine:
    """Transaction-level engine: capture, codes and the outcome of each descriptor."""

    def __init__(self, cd_build=False):
        self.cd_build = cd_build
        self.contexts = [ContextConfig() for _ in range(8)]
        self.pins = [False] * 8
        self.capture = Capture(pinned=self.epoch_pinned)
        self.codes = CodeStore()

    def epoch_pinned(self, epoch):
        return any(pin and epoch_in_window(epoch, c.window_start, c.window_len)
                   for pin, c in zip(self.pins, self.contexts))

    def outcome(self, ctx, words, index, geometry=None):
        """Expected record words and result words (None when no result is written).

        geometry holds the words of a CD job's geometry table, read from GEOADDR.
        """
        desc = Descriptor.from_words(words)
        cause = validate(desc, self.contexts[ctx], self.capture, self.codes, self.cd_build)
        if cause != NONE:
            return record_words(desc.jobid, REJECTED, cause, False, desc.nsat, 0, index), None, None
        result = run_job(desc, self.capture.samples, self.codes.entries, self.codes.spectra,
                         geometry=geometry if self.cd_build else None)
        record = record_words(desc.jobid, DONE, NONE, result.saturated, desc.nsat,
                              result.job_exp, index)
        return record, result.result_words, result
