import pathlib
import sys

import cocotb

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[3] / "dv" / "model"))

from brq_model.words import ABORTED, DONE
from sched_env import SchedEnv
from test_brq_sched import SEED, configure, job

# The result is offered in the last slot cycle but one, so an abort just before it meets
# the kill_block cycles and its kill waits past the offer.
OFFER_PHASE = 510
SWEEP = range(-20, 21)
JOBID = 90


async def abort_against_offer(dut, offset, first):
    """One one-block job whose result is held back, then offered at a fixed slot phase with the
    abort pulse offset cycles from the offer. Returns what went wrong, if anything."""
    env = SchedEnv(dut, SEED + 70)
    env.stamps = set(range(256))
    env.load_code(1)
    configure(env, 0, first=0, count=4)
    env.results_allowed = 0
    await env.start(clock=first)
    desc = job(JOBID, [(0, 0, 0, 0)], nc=1)
    env.post(0, [desc.words()])

    # Hold the result, then place the offer by the next slot boundary
    await env.run_until(lambda: env.det_results, 40000, "held result")
    seen = len(env.launches)
    await env.run_until(lambda: len(env.launches) > seen, 2000, "slot boundary")
    offer_at = env.launches[-1][0] + OFFER_PHASE
    abort_at = offer_at + offset
    await env.run_until(lambda: env.cycle == min(offer_at, abort_at), 2000, "first event")

    commits = []
    while env.ev_record[0] == 0 and env.cycle < offer_at + 20000:
        if env.cycle == abort_at:
            env.abort_pulse = 1
        if env.cycle == offer_at:
            env.results_allowed = 1
        if env.cycle == offer_at + 1:
            env.results_allowed = None
        await env.step()
        if int(dut.u_write.commit_valid.value):
            commits.append(env.cycle - 1)
    await env.step(300)

    # Exactly one record, with the status of the rule
    want = ABORTED if offset <= 0 else DONE
    ring = env.ctx[0]
    record = env.record_at(0, 0)
    problems = list(env.errors[:3])
    if env.ev_record[0] != 1 or sum(env.ev_record) != 1:
        problems.append(f"{env.ev_record[0]} records")
    if env.sig("rring_head") & 0xFFFF != 1:
        problems.append(f"RRING_HEAD {env.sig('rring_head') & 0xFFFF}")
    if (ring.rring_base + 16) in env.memory:
        problems.append("a second record slot was written")
    if record["jobid"] != JOBID or record["status"] != want:
        problems.append(f"record {record['jobid']} status {record['status']}, expected {want}")
    if len(commits) > 1:
        problems.append(f"{len(commits)} commits")
    if env.det_results:
        problems.append("detection still holds the result")

    # An aborted job writes no result word
    result_writes = [a for _, a, _ in env.writes if desc.resaddr <= a < desc.resaddr + 0x400]
    if want == ABORTED and result_writes:
        problems.append(f"{len(result_writes)} result words written")

    kill = next((cycle for cycle, c, _ in env.kills if c == 0), None)
    dut._log.info("abort %+d: commit %s, kill %s, status %d", offset,
                  commits[0] - offer_at if commits else "none",
                  kill - offer_at if kill is not None else "none", record["status"])
    return problems


@cocotb.test()
async def test_abort_around_commit(dut):
    """Abort pulse from 20 cycles before to 20 cycles after the summary offer. An abort up to
    and including the cycle of the offer ends the job aborted, a later one leaves it done, and
    every order gives exactly one record."""
    failed = {}
    for index, offset in enumerate(SWEEP):
        problems = await abort_against_offer(dut, offset, first=index == 0)
        if problems:
            failed[offset] = problems
    detail = "; ".join(f"{offset:+d}: {', '.join(p)}" for offset, p in failed.items())
    assert not failed, f"abort offsets {sorted(failed)} failed: {detail}"
