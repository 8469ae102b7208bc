import random

import pytest

from brq_model.sched_model import (FRAME, Backlog, Deficits, backlogged, grant_span,
                                   launch_windows, quota_members, quotas, shares)


def random_weights(rng, count=8):
    return {c: rng.randint(1, 32) for c in range(count)}


def rule_sequence(weights, slots):
    model = Deficits(quotas(weights))
    return [model.step(list(weights)) for _ in range(slots)]


# QUOTAS

@pytest.mark.parametrize("seed", range(20))
def test_quotas_sum_to_frame_within_one_of_share(seed):
    weights = random_weights(random.Random(seed), random.Random(seed + 100).randint(1, 8))
    quota = quotas(weights)
    share = shares(weights)
    assert sum(quota.values()) == FRAME
    assert all(abs(quota[c] - share[c]) < 1 for c in weights)


def test_quota_remainder_ties_go_to_the_lower_context():
    assert quotas({0: 1, 1: 1, 2: 1}) == {0: 86, 1: 85, 2: 85}
    assert quotas({0: 32, 1: 1}) == {0: 248, 1: 8}
    assert quotas({0: 3, 1: 1}) == {0: 192, 1: 64}


def test_quota_members_keep_a_disabled_context_with_an_accepted_job():
    enabled = {0: True, 1: False, 2: False}
    accepted = {1: True, 2: False}
    assert quota_members(enabled, accepted) == {0, 1}


# BACKLOG RULE

def test_backlog_rule():
    assert backlogged(Backlog(enabled=True, ring_waiting=True))
    assert backlogged(Backlog(enabled=True, slots_left=3))
    assert not backlogged(Backlog(enabled=True))

    # disabled or draining: only accepted work counts
    assert backlogged(Backlog(enabled=False, slots_left=1, ring_waiting=True))
    assert not backlogged(Backlog(enabled=False, ring_waiting=True))
    assert backlogged(Backlog(enabled=True, draining=True, slots_left=2))
    assert not backlogged(Backlog(enabled=True, draining=True, ring_waiting=True))

    # the two waits that do not count
    assert not backlogged(Backlog(enabled=True, ring_waiting=True, record_ring_full=True))
    assert backlogged(Backlog(enabled=True, slots_left=1, record_ring_full=True))
    assert not backlogged(Backlog(enabled=True, slots_left=1, last_block_waiting=True))
    assert not backlogged(Backlog(enabled=True, slots_left=1, ring_waiting=True,
                                  last_block_waiting=True))


# WINDOWS

@pytest.mark.parametrize("seed", range(10))
def test_rule_sequence_holds_every_quota_in_every_window(seed):
    weights = random_weights(random.Random(seed))
    owners = rule_sequence(weights, 2 * FRAME + 40)
    report = launch_windows(owners, [set(weights)] * len(owners), weights)
    assert report.counted == len(owners) - FRAME + 1
    assert report.excluded == 0
    assert report.off_quota == 0
    assert not report.outside
    assert report.worst < 1


def test_idle_slots_count_in_the_window_length():
    weights = {0: 1, 1: 1}
    owners = rule_sequence(weights, FRAME + 9)
    owners[FRAME] = None
    report = launch_windows(owners, [{0, 1}] * len(owners), weights)
    assert report.counted == 10
    assert min(report.low.values()) == 127
    assert report.off_quota > 0
    assert not report.outside


def test_windows_with_a_context_not_backlogged_are_excluded():
    weights = {0: 3, 1: 1}
    owners = rule_sequence(weights, FRAME + 20)
    backlog = [{0, 1}] * len(owners)
    backlog[5] = {0}
    backlog[FRAME + 10] = {1}
    report = launch_windows(owners, backlog, weights)
    assert report.excluded == 6 + 10
    assert report.counted == FRAME + 20 - FRAME + 1 - report.excluded


def test_a_context_two_slots_short_is_reported():
    weights = {0: 1, 1: 1}
    owners = rule_sequence(weights, FRAME)
    for k in (1, 3, 5):
        owners[k] = 0 if owners[k] == 1 else owners[k]
    report = launch_windows(owners, [{0, 1}] * FRAME, weights)
    assert report.counted == 1
    assert {c for _, c, _ in report.outside} == {0, 1}
    assert report.deviation[1] >= 2


# GRANT SPAN

def test_grant_span_matches_the_quota():
    quota = quotas({0: 3, 1: 1})
    assert grant_span(quota, 1, 64) <= FRAME
    assert grant_span(quota, 1, 65) > FRAME
    assert grant_span(quota, 1, 1) <= 4
    assert grant_span(quotas({0: 1, 1: 1}), 0, 10) in (19, 20)


# GRANTABLE SET

def stalled_run(weights, stalled, first, length, slots):
    """Grants and deficits with one context backlogged but with nothing to grant for a stretch."""
    model = Deficits(quotas(weights))
    members = list(weights)
    owners, deficits = [], []
    for slot in range(slots):
        stall = first <= slot < first + length
        grantable = [c for c in members if not (stall and c == stalled)]
        owners.append(model.step(members, grantable))
        deficits.append(dict(model.deficit))
    return owners, deficits


@pytest.mark.parametrize("seed", range(20))
def test_every_context_grantable_keeps_the_quota_in_every_window(seed):
    weights = random_weights(random.Random(seed))
    implicit = Deficits(quotas(weights))
    explicit = Deficits(quotas(weights))
    owners = []
    for _ in range(3 * FRAME):
        winner = implicit.step(list(weights))
        assert explicit.step(list(weights), list(weights)) == winner
        assert all(d <= FRAME for d in implicit.deficit.values())
        owners.append(winner)

    # the frame cap never binds here, so the sequence is the uncapped one
    report = launch_windows(owners, [set(weights)] * len(owners), weights,
                            grantable=[set(weights)] * len(owners))
    assert report.counted == len(owners) - FRAME + 1
    assert report.off_quota == 0
    assert report.worst < 1


@pytest.mark.parametrize("seed", range(20))
def test_short_stall_gains_quota_unpaid_and_catches_up(seed):
    rng = random.Random(seed)
    weights = random_weights(rng)
    quota = quotas(weights)
    stalled = rng.randrange(8)
    length = rng.randint(1, FRAME // quota[stalled])
    first = rng.randint(FRAME, 2 * FRAME)
    owners, deficits = stalled_run(weights, stalled, first, length, 4 * FRAME)
    reference = rule_sequence(weights, 4 * FRAME)
    assert owners[:first] == reference[:first]

    # credit without payment while stalled
    for slot in range(first, first + length):
        assert owners[slot] != stalled
        assert deficits[slot][stalled] == deficits[slot - 1][stalled] + quota[stalled]

    # every grant the stall cost comes back
    behind = [reference[:n].count(stalled) - owners[:n].count(stalled)
              for n in range(len(owners) + 1)]
    assert max(behind) <= length * quota[stalled] // FRAME + 1
    assert min(behind) >= -1
    assert behind[first + length + FRAME] in (-1, 0, 1)
    settled = first + length + FRAME
    report = launch_windows(owners[settled:], [set(weights)] * (len(owners) - settled), weights)
    assert report.counted > 0
    assert not report.outside


@pytest.mark.parametrize("seed", range(10))
def test_long_stall_credit_stops_at_one_frame(seed):
    rng = random.Random(seed)
    weights = random_weights(rng)
    quota = quotas(weights)
    stalled = rng.randrange(8)
    first, length = FRAME, 3 * FRAME
    owners, deficits = stalled_run(weights, stalled, first, length, first + length + 2 * FRAME)

    # credit stops growing once above one frame
    during = [deficits[slot][stalled] for slot in range(first, first + length)]
    assert stalled not in owners[first:first + length]
    assert max(during) <= FRAME + quota[stalled]
    assert during[-1] == max(during) > FRAME

    # the saved credit buys at most two extra slots over the next frame
    after = owners[first + length:first + length + FRAME]
    assert quota[stalled] <= after.count(stalled) <= quota[stalled] + 2
    assert all(abs(d) <= FRAME + max(quota.values()) for d in deficits[-1].values())


def test_decision_with_nothing_to_grant_changes_no_deficit():
    weights = {0: 5, 1: 3, 2: 1}
    model = Deficits(quotas(weights))
    for _ in range(7):
        model.step(list(weights))
    held = dict(model.deficit)
    assert any(held.values())

    # backlogged but nothing to grant, then a context gone from the backlog too
    assert model.step(list(weights), []) is None
    assert model.deficit == held
    assert model.step([0, 1], []) is None
    assert model.deficit == held
    assert model.step([]) is None
    assert model.deficit == held

    # the idle decisions leave the later grants as they were
    reference = rule_sequence(weights, 40)
    assert [model.step(list(weights)) for _ in range(33)] == reference[7:]


def test_grantable_context_outside_the_backlog_is_ignored():
    model = Deficits(quotas({0: 1, 1: 1}))
    assert model.step([0], [1]) is None
    assert model.deficit == {c: 0 for c in range(8)}
    assert model.step([0], [0, 1]) == 0
