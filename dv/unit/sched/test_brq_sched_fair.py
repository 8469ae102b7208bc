import os
import random

import pathlib
import sys

import cocotb

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[3] / "dv" / "model"))


from brq_model.sched_model import Deficits, quotas, tag_decode, window_counts
from brq_model.words import Cell, Descriptor, Satellite
from sched_env import SchedEnv

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
RATE = 0x7FE00000
GRANTS = 700


def context_jobs(c, count):
    """Jobs of four cells and 32 blocks each on one shared spectrum."""
    return [Descriptor(epoch=8 + j, span=1, nc=32, sats=[Satellite(code=0, rate=RATE)],
                       cells=[Cell(sat=0, cell=4 * c + k) for k in range(4)],
                       jobid=(c << 8) | j, resaddr=0x300000 + 0x1000 * c + 0x100 * j)
            for j in range(count)]


async def run_weights(dut, weights, seed, first):
    env = SchedEnv(dut, seed, slot_cycles=64)
    env.stamps = set(range(256))
    env.load_code(0)
    env.done_latency = 200
    env.mul_latency = 150
    env.fold_latency = 20
    for c in range(8):
        ctx = env.ctx[c]
        ctx.enable, ctx.weight = 1, weights[c]
        ctx.region_first, ctx.region_count = 4 * c, 4
        ctx.win_start, ctx.win_len = 0, 128
        ctx.dring_base, ctx.dring_log2 = 0x100000 + 0x10000 * c, 4
        ctx.rring_base, ctx.rring_log2 = 0x200000 + 0x1000 * c, 4
    # Context 0 takes the fill alone and then its first block, whose command fold holds back.
    # Grants stop until every context has a reserved job and a loaded cell, so all of them are
    # backlogged at the next decision with zero deficits. Alone, context 0 kept a deficit of
    # zero.
    for c in range(1, 8):
        env.ctx[c].enable = 0
    env.hold_fold = True
    await env.start(clock=first)
    for c in range(8):
        env.post(c, [d.words() for d in context_jobs(c, 8)])
    await env.run_until(lambda: env.fill_grants, 3000, "fill grant")
    await env.run_until(lambda: env.sig("fold_cmd_valid"), 3 * env.slot_cycles, "first block")
    for c in range(1, 8):
        env.ctx[c].enable = 1
    await env.run_until(lambda: len(env.reservations) >= 8, 6000, "reservations")
    await env.run_until(lambda: int(dut.u_grant.cur_valid_reg.value) == 0xFF, 1000, "cursors")
    assert not env.fold_cmds and env.sig("fold_cmd_valid"), "first block not held at fold"
    env.hold_fold = False
    await env.run_until(lambda: len(env.fold_cmds) > GRANTS, GRANTS * 200, "grants")
    env.check_clean()
    assert len(env.fill_grants) == 1
    held = tag_decode(env.fold_cmds[0][1]["tag"])
    assert (held["ctx"], held["jfirst"]) == (0, 1), f"first block command {held}"
    return [tag_decode(cmd["tag"])["ctx"] for _, cmd in env.fold_cmds[1:GRANTS + 1]]


@cocotb.test()
async def test_fairness(dut):
    """Eight backlogged contexts: grants follow the deficit rule and every window its quotas."""
    rng = random.Random(SEED)
    weight_sets = [[2, 1, 1, 1, 1, 1, 1, 1], [rng.randint(1, 32) for _ in range(8)]]
    for index, weights in enumerate(weight_sets):
        sequence = await run_weights(dut, weights, SEED + index, index == 0)
        quota = quotas({c: w for c, w in enumerate(weights)})
        model = Deficits(quota)
        expected = [model.step(range(8)) for _ in range(GRANTS)]
        first = next((i for i, (a, b) in enumerate(zip(sequence, expected)) if a != b), None)
        assert first is None, (f"weights {weights}: grant {first} differs from the rule: "
                               f"{sequence[max(0, first - 4):first + 4]} against "
                               f"{expected[max(0, first - 4):first + 4]}")
        for start, counts in enumerate(window_counts(sequence)):
            for c in range(8):
                assert counts.get(c, 0) == quota[c], \
                    f"weights {weights}: window at {start} gives context {c} {counts.get(c, 0)}"
                assert abs(counts.get(c, 0) - 256 * weights[c] / sum(weights)) < 1
        dut._log.info("weights %s quotas %s: %d grants match", weights, quota, GRANTS)
