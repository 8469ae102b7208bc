from dataclasses import dataclass

from .engine import validate as engine_validate
from .fixed import bitlen, slide
from .words import COUNT

FRAME = 256

# Code rate words within 8 % of the nominal rate
RATE_MIN = 0x75555556
RATE_MAX = 0x8AAAAAAA

# SLOT TAG FIELDS (low bit, width), read from the shared definitions of the RTL
def _tag_fields():
    import pathlib
    import re
    text = (pathlib.Path(__file__).resolve().parents[3] / "rtl" / "brq_defs.vh").read_text()
    fields = {}
    for name, high, low in re.findall(r"`define BRQ_TAG_(\w+)\s+(\d+)(?::(\d+))?", text):
        if name in ("W", "SPARE"):
            continue
        low = int(low) if low else int(high)
        fields[name.lower()] = (low, int(high) - low + 1)
    return fields


TAG_FIELDS = _tag_fields()
KIND_IDLE, KIND_BLOCK, KIND_FILL, KIND_SCAN = 0, 1, 2, 3


def tag_decode(tag):
    return {name: (tag >> low) & ((1 << width) - 1) for name, (low, width) in TAG_FIELDS.items()}


def tag_encode(fields):
    tag = 0
    for name, value in fields.items():
        low, width = TAG_FIELDS[name]
        tag |= (value & ((1 << width) - 1)) << low
    return tag


# VALIDATION

def rates_ok(desc):
    return all(RATE_MIN <= sat.rate <= RATE_MAX for sat in desc.sats)


def validate(desc, config, capture, codes, cd_build=False):
    """Cause of a rejection with the rate bound, which belongs to the COUNT check."""
    cause = engine_validate(desc, config, capture, codes, cd_build)
    return COUNT if not rates_ok(desc) else cause


# RECORD RING

def record_room(log2, head, tail, reserved):
    """Record slots left for new fetches: 2**n less the pending records and the reserved slots."""
    size = 1 << min(log2, 8)
    return size - ((head - tail) & 0xFFFF) - reserved


# QUOTAS

def quotas(weights):
    """Frame quotas of the member contexts {ctx: weight} by largest remainder."""
    if not weights:
        return {}
    total = sum(weights.values())
    quota = {c: (FRAME * w) // total for c, w in weights.items()}
    remainder = {c: (FRAME * w) % total for c, w in weights.items()}
    leftover = FRAME - sum(quota.values())
    for c in sorted(weights, key=lambda c: (-remainder[c], c))[:leftover]:
        quota[c] += 1
    return quota


class Deficits:
    """Weighted deficit round robin over backlogged contexts, one decision per slot."""

    def __init__(self, quota):
        self.quota = dict(quota)
        self.deficit = {c: 0 for c in range(8)}

    def step(self, backlogged):
        backlogged = [c for c in sorted(backlogged) if c in self.quota]
        for c in range(8):
            if c not in backlogged:
                self.deficit[c] = 0
        if not backlogged:
            return None
        for c in backlogged:
            self.deficit[c] += self.quota[c]
        winner = max(backlogged, key=lambda c: (self.deficit[c], -c))
        self.deficit[winner] -= sum(self.quota[c] for c in backlogged)
        return winner


def window_counts(sequence, length=FRAME):
    """Counts per context of every window of consecutive grants."""
    counts = []
    for start in range(len(sequence) - length + 1):
        window = sequence[start:start + length]
        counts.append({c: window.count(c) for c in set(sequence)})
    return counts


# BLOCK SLOTS OF A JOB

@dataclass
class Slot:
    tag: int
    epoch: int
    span: int
    fcw: int
    sign: bool
    code: int


def block_slots(desc, ctx, job, entries, gen=0):
    """Block slots of an accepted job in grant order; entries[s] is satellite s's entry."""
    slots = []
    nc, span = desc.nc, desc.span
    ncell, nsat = len(desc.cells), len(desc.sats)
    for ordinal, cell in enumerate(desc.cells):
        first_of_sat = ordinal == 0 or desc.cells[ordinal - 1].sat != cell.sat
        last_of_sat = ordinal == ncell - 1 or desc.cells[ordinal + 1].sat != cell.sat
        for b in range(nc):
            tag = tag_encode({
                "kind": KIND_BLOCK, "ctx": ctx, "job": job, "cell": cell.cell, "ord": ordinal,
                "sat": cell.sat, "cfirst": int(b == 0), "clast": int(b == nc - 1),
                "jfirst": int(b == 0 and ordinal == 0),
                "jlast": int(b == nc - 1 and ordinal == ncell - 1),
                "dlo": int(first_of_sat), "dhi": int(last_of_sat),
                "entry": entries[cell.sat], "slide": slide(b, span, cell.drift),
                "exp": 0, "nclog": bitlen(nc - 1), "thr": desc.threshold,
                "satlast": int(cell.sat == nsat - 1), "gen": gen,
            })
            slots.append(Slot(tag=tag, epoch=(desc.epoch + b * span) & 0xFFFF, span=span,
                              fcw=cell.fcw & 0xFFFFFFFF, sign=desc.sign,
                              code=desc.sats[cell.sat].code))
    return slots


def result_bursts(resaddr, words):
    """(address, beats) of the result writes: at most 16 beats, never across 4 KB."""
    bursts = []
    address, left = resaddr, words
    while left:
        beats = min(16, left, (4096 - (address & 0xFFF)) // 8)
        bursts.append((address, beats))
        address += 8 * beats
        left -= beats
    return bursts
