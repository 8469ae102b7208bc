from dataclasses import dataclass, field

from .engine import RATE_MAX, RATE_MIN, validate  # for the unit benches
from .fixed import bitlen, slide

FRAME = 256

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
    """Weighted deficit round robin, one decision per slot.

    A backlogged context can have no slot to grant at a decision. It still adds its quota
    there and pays nothing, so it wins the slots it saved once it can be granted again.
    """

    def __init__(self, quota):
        self.quota = dict(quota)
        self.deficit = {c: 0 for c in range(8)}

    def step(self, backlogged, grantable=None):
        backlogged = [c for c in sorted(backlogged) if c in self.quota]
        if grantable is None:
            grantable = backlogged
        else:
            grantable = [c for c in backlogged if c in set(grantable)]

        # Nothing to grant leaves every deficit as it was, including those of contexts that
        # have left the backlog, and the slot goes idle.
        if not grantable:
            return None

        for c in range(8):
            if c not in backlogged:
                self.deficit[c] = 0

        # credit the backlog
        added = 0
        for c in backlogged:
            if self.deficit[c] <= FRAME:
                self.deficit[c] += self.quota[c]
                added += self.quota[c]

        # winner pays what was added
        winner = max(grantable, key=lambda c: (self.deficit[c], -c))
        self.deficit[winner] -= added
        return winner


def window_counts(sequence, length=FRAME):
    """Counts per context of every window of consecutive grants."""
    counts = []
    for start in range(len(sequence) - length + 1):
        window = sequence[start:start + length]
        counts.append({c: window.count(c) for c in set(sequence)})
    return counts


def shares(weights):
    """Weighted shares 256 w / W of the member contexts."""
    total = sum(weights.values())
    return {c: FRAME * w / total for c, w in weights.items()}


def grant_span(quota, ctx, grants):
    """Most slots that the deficit rule takes for a number of grants of one context, with every
    member backlogged with a slot to grant, over every phase of the repeating 256-slot sequence."""
    model = Deficits(quota)
    members = list(quota)
    sequence = [model.step(members) for _ in range(FRAME)]
    sequence = sequence + sequence * (grants // max(quota[ctx], 1) + 2)
    worst = 0
    for start in range(FRAME):
        taken = 0
        for offset, winner in enumerate(sequence[start:]):
            taken += winner == ctx
            if taken == grants:
                worst = max(worst, offset + 1)
                break
    return worst


# BACKLOG

@dataclass
class Backlog:
    """What the scheduler knows of one context at a slot decision."""
    enabled: bool = False
    draining: bool = False
    ring_waiting: bool = False          # DRING_HEAD differs from DRING_TAIL
    slots_left: int = 0                 # slots of accepted jobs not yet granted
    last_block_waiting: bool = False    # next slot is a last block with no result buffer free
    record_ring_full: bool = False


def backlogged(state):
    """A context is backlogged while an accepted job has a slot left, or while it is enabled
    and not draining with a descriptor in its ring. A full record ring stops the second, and a
    last block waiting for a result buffer stops both, because the context's later jobs take
    slots only behind it."""
    if state.last_block_waiting:
        return False
    if state.slots_left > 0:
        return True
    return state.enabled and not state.draining and state.ring_waiting \
        and not state.record_ring_full


def quota_members(enabled, accepted):
    """Contexts that hold a quota: enabled, or still holding an accepted job."""
    return {c for c in range(8) if enabled.get(c) or accepted.get(c)}


# WINDOWS AT THE LAUNCH PORT

@dataclass
class WindowReport:
    counted: int = 0
    excluded: int = 0
    off_quota: int = 0
    outside: list = field(default_factory=list)     # (first slot, ctx, count)
    deviation: dict = field(default_factory=dict)   # ctx: worst |count - share|
    low: dict = field(default_factory=dict)
    high: dict = field(default_factory=dict)

    @property
    def worst(self):
        return max(self.deviation.values(), default=0.0)


def launch_windows(owners, backlog, weights, length=FRAME, grantable=None):
    """Check every window of consecutive slots against the quotas and shares.

    owners[i] is the context charged with slot i (block or fill), or None for an idle slot.
    backlog[i] is the set of contexts backlogged at slot i, and grantable[i], when given, the
    set of those with a slot to grant. A window counts only when every context of weights is
    backlogged with a slot to grant in each of its slots, and is excluded otherwise.
    """
    quota = quotas(weights)
    share = shares(weights)
    members = set(weights)
    report = WindowReport(deviation={c: 0.0 for c in members})
    if grantable is None:
        grantable = backlog
    full = [members <= set(b) & set(g) for b, g in zip(backlog, grantable)]
    for start in range(len(owners) - length + 1):
        if not all(full[start:start + length]):
            report.excluded += 1
            continue
        report.counted += 1
        window = owners[start:start + length]
        for c in members:
            count = window.count(c)
            report.low[c] = min(report.low.get(c, count), count)
            report.high[c] = max(report.high.get(c, count), count)
            report.off_quota += count != quota[c]
            report.deviation[c] = max(report.deviation[c], abs(count - share[c]))
            if abs(count - share[c]) > 1:
                report.outside.append((start, c, count))
    return report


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
