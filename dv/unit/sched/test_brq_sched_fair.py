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


async def one_block_jobs(dut, weights, seed, first, grants=600, warmup=60):
    """Two contexts of one-block jobs, a host that keeps their rings topped up and takes their
    records at once, and memory reads 200 cycles long at the full slot length."""
    env = SchedEnv(dut, seed, slot_cycles=64)
    env.stamps = set(range(256))
    env.load_code(0)
    env.result_buffers = 8
    env.done_latency = 200
    env.mul_latency = 150
    env.fold_latency = 20
    env.det_latency = 8
    env.read_latency = (200 * 64 // 512, 200 * 64 // 512)
    for c, weight in enumerate(weights):
        ctx = env.ctx[c]
        ctx.enable, ctx.weight = 1, weight
        ctx.region_first, ctx.region_count = 4 * c, 4
        ctx.win_start, ctx.win_len = 0, 128
        ctx.dring_base, ctx.dring_log2 = 0x100000 + 0x10000 * c, 4
        ctx.rring_base, ctx.rring_log2 = 0x200000 + 0x1000 * c, 4
    await env.start(clock=first)
    posted = [0, 0]
    while len(env.fold_cmds) < grants + warmup:
        for c in range(len(weights)):
            ctx = env.ctx[c]
            ctx.rring_tail = (env.sig("rring_head") >> (16 * c)) & 0xFFFF
            tail = (env.sig("dring_tail") >> (16 * c)) & 0xFFFF
            while (ctx.dring_head - tail) & 0xFFFF < 12:
                desc = Descriptor(epoch=8 + posted[c] % 64, span=1, nc=1,
                                  sats=[Satellite(code=0, rate=RATE)],
                                  cells=[Cell(sat=0, cell=4 * c)], jobid=(c << 16) | posted[c],
                                  resaddr=0x300000 + 0x10000 * c + 0x100 * (posted[c] % 16))
                env.post(c, [desc.words()])
                posted[c] += 1
        await env.step(16)
    env.check_clean()
    sequence = [tag_decode(cmd["tag"])["ctx"] for _, cmd in env.fold_cmds][warmup:warmup + grants]
    slots = [tag_decode(t)["kind"] for _, t, _, _ in env.launches]
    return sequence, slots


@cocotb.test()
async def test_one_block_jobs_weighted(dut):
    """One-block jobs of two contexts at weights 3:1 and 32:1: every 256-grant window holds
    each quota exactly, so the job depth never leaves a backlogged context short."""
    problems = []
    for index, weights in enumerate([[3, 1], [32, 1]]):
        sequence, slots = await one_block_jobs(dut, weights, SEED + 40 + index, index == 0)
        quota = quotas({c: w for c, w in enumerate(weights)})
        worst = {c: (quota[c], quota[c]) for c in quota}
        for counts in window_counts(sequence):
            for c in quota:
                low, high = worst[c]
                worst[c] = (min(low, counts.get(c, 0)), max(high, counts.get(c, 0)))
        dut._log.info("weights %s quotas %s: grants per window %s, idle slots %d of %d", weights,
                      quota, worst, slots.count(0), len(slots))
        if any(worst[c] != (quota[c], quota[c]) for c in quota):
            problems.append(f"weights {weights}: window range {worst}, quotas {quota}")
    assert not problems, "; ".join(problems)
