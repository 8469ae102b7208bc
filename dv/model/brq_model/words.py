from dataclasses import dataclass, field
from typing import List

from .fixed import signed

MASK64 = (1 << 64) - 1
DESC_WORDS = 64
RECORD_BYTES = 16

# RECORD STATUS
DONE = 0
REJECTED = 1
ABORTED = 2
FAILED = 3

# CAUSES
NONE = 0
COUNT = 1
REGION = 2
WINDOW = 3
CAPTURE = 4
CODE = 5
SIGN = 6
ORDER = 7
CD = 8
SPAN = 9
RESULT = 10
GEOMETRY = 11

CAUSE_NAMES = {NONE: "NONE", COUNT: "COUNT", REGION: "REGION", WINDOW: "WINDOW",
               CAPTURE: "CAPTURE", CODE: "CODE", SIGN: "SIGN", ORDER: "ORDER", CD: "CD",
               SPAN: "SPAN", RESULT: "RESULT", GEOMETRY: "GEOMETRY"}


def field_get(word, hi, lo):
    return (word >> lo) & ((1 << (hi - lo + 1)) - 1)


def field_put(value, hi, lo):
    return (value & ((1 << (hi - lo + 1)) - 1)) << lo


# DESCRIPTOR

@dataclass
class Satellite:
    code: int
    rate: int = 0x7FE00000


@dataclass
class Cell:
    sat: int
    cell: int
    fcw: int = 0        # signed cycles per sample times 2**32
    drift: int = 0      # signed samples per millisecond times 2**12


@dataclass
class Descriptor:
    epoch: int
    span: int
    nc: int
    sats: List[Satellite]
    cells: List[Cell]
    jobid: int = 0
    resaddr: int = 0
    sign: bool = False
    cd: bool = False
    threshold: int = 0
    nsat_field: int = None      # override of the encoded counts, for count checks
    ncell_field: int = None
    extra_words: dict = field(default_factory=dict)
    cd_words: list = None       # G0 to G2 of a CD job

    @property
    def nsat(self):
        return len(self.sats) if self.nsat_field is None else self.nsat_field

    @property
    def ncell(self):
        return len(self.cells) if self.ncell_field is None else self.ncell_field

    def words(self):
        word0 = (field_put(self.epoch, 15, 0) | field_put(self.span, 20, 16)
                 | field_put(self.nc, 31, 24) | field_put(self.ncell, 37, 32)
                 | field_put(self.nsat, 44, 40) | field_put(int(self.sign), 48, 48)
                 | field_put(int(self.cd), 49, 49) | field_put(self.threshold, 63, 56))
        out = [word0, field_put(self.jobid, 31, 0) | field_put(self.resaddr, 63, 32)]
        out += [field_put(s.code, 4, 0) | field_put(s.rate, 63, 32) for s in self.sats]
        out += [field_put(c.sat, 3, 0) | field_put(c.cell, 12, 8)
                | field_put(c.drift, 31, 16) | field_put(c.fcw, 63, 32) for c in self.cells]
        out += list(self.cd_words or [])
        out += [0] * (DESC_WORDS - len(out))
        for index, value in self.extra_words.items():
            out[index] = value & MASK64
        return out[:DESC_WORDS]

    @classmethod
    def from_words(cls, words):
        """Decode as the engine reads it: words 0 to 1 + NSAT + NCELL, and G0 to G2 of a CD job."""
        word0, word1 = words[0], words[1]
        nsat = field_get(word0, 44, 40)
        ncell = field_get(word0, 37, 32)
        sats = [Satellite(code=field_get(w, 4, 0), rate=field_get(w, 63, 32))
                for w in words[2:2 + nsat]]
        cells = [Cell(sat=field_get(w, 3, 0), cell=field_get(w, 12, 8),
                      drift=signed(field_get(w, 31, 16), 16), fcw=signed(field_get(w, 63, 32), 32))
                 for w in words[2 + nsat:2 + nsat + ncell]]
        cd = bool(field_get(word0, 49, 49))
        last = 2 + nsat + ncell
        return cls(epoch=field_get(word0, 15, 0), span=field_get(word0, 20, 16),
                   nc=field_get(word0, 31, 24), sats=sats, cells=cells,
                   jobid=field_get(word1, 31, 0), resaddr=field_get(word1, 63, 32),
                   sign=bool(field_get(word0, 48, 48)), cd=cd,
                   threshold=field_get(word0, 63, 56), nsat_field=nsat, ncell_field=ncell,
                   cd_words=list(words[last:last + 3]) if cd and last + 3 <= len(words) else None)


# RECORD

def record_words(jobid, status, cause, saturated, nsat, job_exp, index):
    word0 = (field_put(jobid, 31, 0) | field_put(status, 33, 32) | field_put(cause, 39, 36)
             | field_put(int(saturated), 40, 40) | field_put(nsat, 52, 48)
             | field_put(job_exp, 63, 56))
    return [word0, field_put(index, 15, 0)]


def decode_record(words):
    word0, word1 = words
    return dict(jobid=field_get(word0, 31, 0), status=field_get(word0, 33, 32),
                cause=field_get(word0, 39, 36), saturated=field_get(word0, 40, 40),
                nsat=field_get(word0, 52, 48), aexp=signed(field_get(word0, 63, 56), 8),
                index=field_get(word1, 15, 0))


# RESULT BLOCK

def peak_words(peak):
    if peak is None:
        return [0, 0]
    word0 = (field_put(peak.value, 23, 0) | field_put(peak.phase, 40, 24)
             | field_put(peak.ordinal, 45, 41) | field_put(peak.doppler, 52, 46)
             | field_put(int(peak.detected), 53, 53) | field_put(int(peak.edge), 54, 54)
             | field_put(1, 55, 55))
    return [word0, field_put(peak.mean, 23, 0)]


def decode_peak(words):
    word0, word1 = words
    return dict(value=field_get(word0, 23, 0), phase=field_get(word0, 40, 24),
                ordinal=field_get(word0, 45, 41), doppler=signed(field_get(word0, 52, 46), 7),
                detected=field_get(word0, 53, 53), edge=field_get(word0, 54, 54),
                valid=field_get(word0, 55, 55), mean=field_get(word1, 23, 0))


def result_block_words(peaks_per_sat):
    """Words of the result block: per satellite four ranks of two words."""
    out = []
    for peaks in peaks_per_sat:
        for rank in range(4):
            out += peak_words(peaks[rank] if rank < len(peaks) else None)
    return out


# CODE IMAGE

def code_image_words(chips, sign_base=0, sign_bits=None):
    """19 words of a code load; chips[i] and sign_bits[i] are 0 or 1."""
    sign_bits = [0] * 128 if sign_bits is None else list(sign_bits)
    words = [sign_base & 0xFFFF,
             sum(int(b) << i for i, b in enumerate(sign_bits[:64])),
             sum(int(b) << i for i, b in enumerate(sign_bits[64:128]))]
    for j in range(16):
        words.append(sum(int(chips[64 * j + i]) << i for i in range(64) if 64 * j + i < 1023))
    return words
