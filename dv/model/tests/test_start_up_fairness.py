import functools
import itertools
from dataclasses import dataclass

import numpy as np
import pytest

from brq_model.sched_model import FRAME, quotas, shares

SLOT = 512
SPACING = (200, 400)        # cycles between the first descriptor reads of two contexts
EARLY = 64                  # windows that begin in the first 64 slots
LATE = 256                  # later window starts checked

CASES = {
    "eight_contexts": dict(enumerate([13, 3, 8, 8, 2, 8, 32, 1])),
    "contexts_2_to_6": dict(zip(range(2, 7), [13, 16, 21, 13, 13])),
}


# ARRIVAL PATTERNS
# The first context to become grantable takes decisions 0 and 1 at once, because the launch
# queue is empty. Decision k >= 2 follows at the slot boundary phase + 512 (k - 2), and a
# context is grantable at the first decision at or after its read. Every pattern of decisions
# that some phase and some spacings can give is kept.
def arrival_patterns(count):
    patterns = set()
    for phase in range(1, SLOT + 1):
        def decision_time(k):
            return 0 if k < 2 else phase + SLOT * (k - 2)

        paths = {((), 0, 0)}        # decisions of the later contexts, earliest and latest read
        for _ in range(count - 1):
            grown = set()
            for decisions, low, high in paths:
                low, high = low + SPACING[0], high + SPACING[1]
                k = 2
                while decision_time(k) < low:
                    k += 1
                while decision_time(k - 1) < high:
                    start = max(low, decision_time(k - 1) + 1)
                    end = min(high, decision_time(k))
                    if start <= end:
                        grown.add((decisions + (k,), start, end))
                    k += 1
            paths = grown
        patterns |= {decisions for decisions, _, _ in paths}
    return patterns


# DEFICIT RULE
# Every context is backlogged from the doorbell, so every one adds its quota at each decision
# and only the grantable set changes while the first reads complete.
class Rule:
    def __init__(self, weights):
        self.members = sorted(weights)
        quota = quotas(weights)
        self.quota = [quota[c] for c in self.members]
        self.share = np.array([shares(weights)[c] for c in self.members])
        self.steps = {}             # grants with every context grantable, by deficits

    def decide(self, deficit, grantable):
        deficit = list(deficit)
        added = 0
        for i, quota in enumerate(self.quota):
            if deficit[i] <= FRAME:
                deficit[i] += quota
                added += quota
        winner = max(grantable, key=lambda i: (deficit[i], -i))
        deficit[winner] -= added
        return winner, tuple(deficit)

    def run(self, deficit, slots):
        everyone = range(len(self.members))
        owners = []
        for _ in range(slots):
            if deficit not in self.steps:
                self.steps[deficit] = self.decide(deficit, everyone)
            winner, deficit = self.steps[deficit]
            owners.append(winner)
        return owners


@dataclass
class Worst:
    deviation: float = 0.0
    start: int = 0
    context: int = 0
    count: int = 0
    order: tuple = ()
    decisions: tuple = ()


def window_deviations(owners, rule):
    """Counts and |count - share| of every context in every 256-slot window, for one grant
    sequence per row of owners."""
    total = np.cumsum(np.eye(len(rule.members), dtype=np.int16)[owners], axis=1)
    total = np.concatenate([np.zeros_like(total[:, :1]), total], axis=1)
    counts = total[:, FRAME:] - total[:, :-FRAME]
    return counts, np.abs(counts - rule.share)


# SWEEP
# Orders that reach the same deficits with the same grants so far are merged, and each grant
# sequence is judged once.
def start_up_sweep(weights):
    rule = Rule(weights)
    count = len(rule.members)
    full = (1 << count) - 1

    # (arrivals so far, decision) pairs after which some pattern still goes on
    allowed = set()
    for pattern in arrival_patterns(count):
        for n in range(count - 1):
            allowed |= {(pattern[:n], k) for k in range(2, pattern[n])}
        allowed.add((pattern, pattern[-1]))

    # arrivals decision by decision
    frontier = {}
    for first in range(count):
        w0, deficit = rule.decide((0,) * count, [first])
        w1, deficit = rule.decide(deficit, [first])
        frontier[(1 << first, (), deficit)] = {(w0, w1): ((first,), (0,))}
    ended = {}
    decision = 2
    while frontier:
        grown = {}
        for (arrived, pattern, deficit), grants in frontier.items():
            waiting = [i for i in range(count) if not arrived >> i & 1]
            for size in range(len(waiting) + 1):
                extended = pattern + (decision,) * size
                if (extended, decision) not in allowed:
                    continue
                for group in itertools.combinations(waiting, size):
                    now = arrived | sum(1 << i for i in group)
                    grantable = [i for i in range(count) if now >> i & 1]
                    winner, after = rule.decide(deficit, grantable)
                    if now == full:
                        target = ended.setdefault(after, {})
                    else:
                        target = grown.setdefault((now, extended, after), {})
                    for sequence, (order, decisions) in grants.items():
                        target.setdefault(sequence + (winner,),
                                          (order + group, decisions + (decision,) * size))
        frontier = grown
        decision += 1
    return rule, ended


@functools.lru_cache(maxsize=None)
def judge_sweep(case):
    """Worst window that begins in the first 64 slots, worst of the later ones, the slot from
    which every window holds each share within one slot, and the number of grant sequences."""
    rule, ended = start_up_sweep(CASES[case])
    length = EARLY + FRAME + LATE - 1
    early, late = Worst(), Worst()
    settled = 0
    sequences = 0
    for deficit, grants in ended.items():
        by_length = {}
        for sequence, arrivals in grants.items():
            by_length.setdefault(len(sequence), []).append((sequence, arrivals))
        for prefix_length, group in by_length.items():
            tail = rule.run(deficit, length - prefix_length)
            owners = np.array([list(sequence) + tail for sequence, _ in group])
            counts, deviation = window_deviations(owners, rule)
            sequences += len(group)
            outside = np.nonzero((deviation > 1).any(axis=2).any(axis=0))[0]
            if len(outside):
                settled = max(settled, int(outside[-1]) + 1)
            for worst, first, last in ((early, 0, EARLY), (late, EARLY, None)):
                part = deviation[:, first:last]
                if part.max() <= worst.deviation:
                    continue
                row, start, context = np.unravel_index(part.argmax(), part.shape)
                order, decisions = group[row][1]
                worst.__init__(float(part.max()), int(start) + first, rule.members[context],
                               int(counts[row, start + first, context]),
                               tuple(rule.members[i] for i in order), decisions)
    return rule, early, late, settled, sequences


def describe(case, worst, rule, sequences):
    share = rule.share[rule.members.index(worst.context)]
    return (f"{case}: worst window {worst.deviation:.2f} slots from the share over {sequences} "
            f"start-up grant sequences (context {worst.context} with {worst.count} slots "
            f"against {share:.2f} in the window from slot {worst.start}, first reads in the "
            f"order {' '.join(map(str, worst.order))} at decisions "
            f"{' '.join(map(str, worst.decisions))})")


def replay(weights, order, decisions):
    """Grants of one start-up: order[i] becomes grantable at decision decisions[i]."""
    rule = Rule(weights)
    length = EARLY + FRAME + LATE - 1
    arrival = {rule.members.index(c): d for c, d in zip(order, decisions)}
    deficit = (0,) * len(rule.members)
    owners = []
    for decision in range(length):
        seen = 0 if decision == 1 else decision
        grantable = [i for i, d in arrival.items() if d <= seen]
        winner, deficit = rule.decide(deficit, grantable)
        owners.append(winner)
    return rule, np.array([owners])


# TESTS

@pytest.mark.parametrize("case", CASES)
def test_start_up_windows_hold_the_share(case):
    rule, early, _, _, sequences = judge_sweep(case)
    if early.deviation > 1:
        pytest.fail(describe(case, early, rule, sequences), pytrace=False)


@pytest.mark.parametrize("case", CASES)
def test_windows_from_slot_64_hold_the_share(case):
    rule, _, late, settled, sequences = judge_sweep(case)
    if late.deviation > 1:
        pytest.fail(describe(case, late, rule, sequences) + f", every window from slot "
                    f"{settled} on within one slot", pytrace=False)


# The top-level start-ups ring the contexts in index order, and their worst windows are those
# of this order under some pattern of the sweep.
@pytest.mark.parametrize("case, measured", [
    ("eight_contexts", (1.37, 2, 0, 43)),
    ("contexts_2_to_6", (1.79, 2, 2, 42)),
])
def test_index_order_gives_the_measured_windows(case, measured):
    weights = CASES[case]
    found = set()
    for pattern in arrival_patterns(len(weights)):
        rule, owners = replay(weights, sorted(weights), (0,) + pattern)
        counts, deviation = window_deviations(owners, rule)
        early = deviation[0, :EARLY]
        start, context = np.unravel_index(early.argmax(), early.shape)
        found.add((round(float(early.max()), 2), int(start), rule.members[context],
                   int(counts[0, start, context])))
    assert measured in found
    assert max(figure for figure, _, _, _ in found) <= judge_sweep(case)[1].deviation
