import os
import pathlib
import sys
from types import SimpleNamespace

import cocotb

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[3] / "dv" / "model"))

from brq_model import cd
from brq_model.engine import ContextConfig
from brq_model.sched_model import KIND_BLOCK, tag_decode, validate
from brq_model.words import (COUNT, DONE, FAILED, GEOMETRY, NONE, ORDER, REJECTED, RESULT,
                             Cell, Descriptor, Satellite)
from sched_env import SchedEnv

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
RATE = 0x7FE00000
KIND_SCAN = 3
TAG_SFIRST, TAG_SLAST, TAG_SSTATE, TAG_CD = 65, 66, 67, 68

GRID = cd.CdParams(geoaddr=0x400000, ntop=4, thlog=3, nrho=8, rstep=10, bstep=2, nbias=32,
                   frstep=3, frn=1, ftstep=8, ftn=1, fbstep=4, fbn=1)


class CdSchedEnv(SchedEnv):
    """The scheduler's environment with a model of cd: geometry events, scan slot arrivals at
    ncacc and the collective hand-off after the last scan slot."""

    def __init__(self, dut, seed=1):
        super().__init__(dut, seed)
        self.geo_latency = 300
        self.scan_latency = 600
        self.handoff_latency = 1100
        self.geo_errors = set()  # (ctx, job) whose geometry read fails
        self.jobs_started = []
        self.cd_jobs = {}
        self.geo_events = []
        self.scan_events = []
        self.cd_results = []
        self.scan_launches = []
        self.pushes = []

    def drive(self):
        super().drive()
        d = self.dut
        geo = [e for e in self.geo_events if e[0] <= self.cycle]
        d.geo_done_valid.value = int(bool(geo))
        d.geo_done_ctx.value = geo[0][1] if geo else 0
        d.geo_done_state.value = geo[0][2] if geo else 0
        d.geo_done_err.value = geo[0][3] if geo else 0
        self.geo_now = geo[0] if geo else None

        scan = [e for e in self.scan_events if e[0] <= self.cycle]
        d.scan_first.value = int(bool(scan))
        d.scan_tag.value = scan[0][1] if scan else 0
        self.scan_now = scan[0] if scan else None

        self.cd_word = None
        if self.cd_results and self.cd_results[0]["at"] <= self.cycle:
            result = self.cd_results[0]
            self.cd_word = result
            d.cd_res_valid.value = 1
            d.cd_res_data.value = result["words"][result["next"]]
            d.cd_res_last.value = int(result["next"] == len(result["words"]) - 1)
            d.cd_res_ctx.value = result["ctx"]
            d.cd_res_job.value = result["job"]
        else:
            d.cd_res_valid.value = 0
            d.cd_res_data.value = 0
            d.cd_res_last.value = 0
            d.cd_res_ctx.value = 0
            d.cd_res_job.value = 0
        head = self.res_word
        d.res_cd.value = int(head is not None and (head["ctx"], head["job"]) in self.cd_jobs)

    def observe(self):
        super().observe()
        sig = self.sig
        if int(self.dut.u_grant.push_valid.value):
            self.pushes.append((self.cycle, int(self.dut.u_grant.push_tag.value)))
        if self.geo_now is not None:
            self.geo_events.remove(self.geo_now)
        if self.scan_now is not None:
            self.scan_events.remove(self.scan_now)

        if sig("cd_job_valid"):
            holder = (sig("cd_job_ctx"), sig("cd_job_job"))
            start = dict(cycle=self.cycle, holder=holder, state=sig("cd_job_state"),
                         k=sig("cd_job_k"), cell=sig("cd_job_cell"), grid=sig("cd_job_grid"))
            self.jobs_started.append(start)
            self.cd_jobs[holder] = start
            self.geo_events.append((self.cycle + self.geo_latency, holder[0], start["state"],
                                    int(holder in self.geo_errors)))

        if sig("launch_valid"):
            tag = sig("launch_tag")
            fields = tag_decode(tag)
            if fields["kind"] == KIND_SCAN:
                holder = (fields["ctx"], fields["job"])
                self.scan_launches.append((self.cycle, tag))
                self.scan_events.append((self.cycle + self.scan_latency, tag))
                if tag >> TAG_SLAST & 1:
                    k = self.cd_jobs[holder]["k"]
                    words = [(holder[0] << 60) | (holder[1] << 56) | (n << 4) | 0xC
                             for n in range(32 + k)]
                    self.cd_results.append(dict(ctx=holder[0], job=holder[1], next=0,
                                                at=self.cycle + self.handoff_latency,
                                                words=words))

        # A kill drops the named jobs' hand-offs that have not started
        if sig("kill_valid"):
            c, jobs = sig("kill_ctx"), sig("kill_jobs")
            self.cd_results = [r for r in self.cd_results
                               if not (r["ctx"] == c and jobs >> r["job"] & 1 and r["next"] == 0)]
            if self.cd_word is not None and self.cd_word not in self.cd_results:
                self.cd_word = None

        if self.cd_word is not None and sig("cd_res_ready"):
            result = self.cd_word
            result["next"] += 1
            if result["next"] == len(result["words"]):
                self.cd_results.pop(0)


# SET-UP

def configure(env, c, first, count):
    ctx = env.ctx[c]
    ctx.enable = 1
    ctx.weight = 1
    ctx.region_first = first
    ctx.region_count = count
    ctx.win_start = 0
    ctx.win_len = 128
    ctx.dring_base = 0x100000 + 0x10000 * c
    ctx.dring_log2 = 4
    ctx.rring_base = 0x200000 + 0x1000 * c
    ctx.rring_log2 = 4


def standard(env):
    env.stamps = set(range(0, 256))
    for code in range(16):
        env.load_code(code)


def expected_cause(env, c, desc):
    ctx = env.ctx[c]
    config = ContextConfig(region_first=ctx.region_first, region_count=ctx.region_count,
                           window_start=ctx.win_start, window_len=ctx.win_len)
    capture = SimpleNamespace(stamp_valid=lambda e: e in env.stamps)
    codes = SimpleNamespace(loaded=lambda k: k in env.codes, entries=env.codes)
    return validate(desc, config, capture, codes, cd_build=True)


def records(env, c, count):
    return [env.record_at(c, i) for i in range(count)]


async def wait_records(env, c, count, limit):
    await env.run_until(lambda: env.ev_record[c] >= count, limit, f"{count} records of context {c}")


def cd_job(jobid, first_cell, codes, params=GRID, nc=1):
    return Descriptor(epoch=8, span=1, nc=nc,
                      sats=[Satellite(code=code, rate=RATE) for code in codes],
                      cells=[Cell(sat=k, cell=first_cell + k) for k in range(len(codes))],
                      jobid=jobid, resaddr=0x300000 + 0x800 * jobid, cd=True,
                      cd_words=params.words())


def grid_of(**changes):
    return cd.CdParams(**{**GRID.__dict__, **changes})


@cocotb.test()
async def test_cd_job(dut):
    """A CD job: blocks with the CD bit, job start, scan slots behind the last block, the
    collective words behind the peaks and the record after them."""
    env = CdSchedEnv(dut, SEED)
    standard(env)
    configure(env, 2, first=8, count=8)
    desc = cd_job(1, 9, [1, 2, 3])
    assert expected_cause(env, 2, desc) == NONE
    await env.start()
    env.post(2, [desc.words()])
    await wait_records(env, 2, 1, 120000)
    await env.step(20)
    env.check_clean()

    record = records(env, 2, 1)[0]
    assert (record["jobid"], record["status"], record["cause"]) == (1, DONE, 0), record

    assert len(env.jobs_started) == 1
    start = env.jobs_started[0]
    assert (start["k"], start["cell"]) == (3, 9), start
    assert start["grid"] == sum(w << (64 * i) for i, w in enumerate(GRID.words()))

    blocks = [tag for _, tag, _, _ in env.launches if tag_decode(tag)["kind"] == KIND_BLOCK]
    assert blocks and all(tag >> TAG_CD & 1 for tag in blocks)
    scans = [tag for _, tag in env.scan_launches]
    assert len(scans) == cd.scan_slots(GRID, 3), f"{len(scans)} scan slots"
    assert [t >> TAG_SFIRST & 1 for t in scans] == [1] + [0] * (len(scans) - 1)
    assert [t >> TAG_SLAST & 1 for t in scans] == [0] * (len(scans) - 1) + [1]
    assert all(t >> TAG_SSTATE & 1 == start["state"] for t in scans)
    last_block = max(c for c, tag, _, _ in env.launches if tag_decode(tag)["kind"] == KIND_BLOCK)
    assert env.scan_launches[0][0] > last_block

    base = desc.resaddr + 64 * 3
    collective = [env.memory.get(base + 8 * n) for n in range(32 + 3)]
    assert collective == [(2 << 60) | (n << 4) | 0xC for n in range(35)], "collective words"
    record_writes = [c for c, a, _ in env.writes if a == env.ctx[2].rring_base]
    collective_writes = [c for c, a, _ in env.writes if base <= a < base + 8 * 35]
    assert record_writes[0] > max(collective_writes)


@cocotb.test()
async def test_cd_refused(dut):
    """The CD build's COUNT and ORDER checks on the grid words and the cells."""
    env = CdSchedEnv(dut, SEED + 1)
    standard(env)
    configure(env, 0, first=0, count=32)
    descs = [
        cd_job(1, 0, [1]),
        cd_job(2, 0, [1, 2], grid_of(ntop=9)),
        cd_job(3, 0, [1, 2], grid_of(thlog=9)),
        cd_job(4, 0, [1, 2], grid_of(nrho=65)),
        cd_job(5, 0, [1, 2], grid_of(bstep=0)),
        cd_job(6, 0, [1, 2], grid_of(nbias=15)),
        cd_job(7, 0, [1, 2], grid_of(fbstep=57)),
        cd_job(8, 0, [1, 2, 3], grid_of(thlog=7, nrho=64, nbias=256)),
        cd_job(9, 0, [1, 2]),
        cd_job(10, 4, [1, 2]),
    ]
    descs[8].cells[1].cell = 3
    descs[9].cells[0].cell, descs[9].cells[1].cell = 5, 4
    causes = [expected_cause(env, 0, d) for d in descs]
    assert causes == [COUNT] * 8 + [ORDER, ORDER], causes
    await env.start()
    env.post(0, [d.words() for d in descs])
    await wait_records(env, 0, len(descs), 60000)
    await env.step(20)
    env.check_clean()
    for record, desc, cause in zip(records(env, 0, len(descs)), descs, causes):
        assert (record["jobid"], record["status"], record["cause"]) == \
            (desc.jobid, REJECTED, cause), record
    assert not env.jobs_started and not env.scan_launches


@cocotb.test()
async def test_cd_geometry_error(dut):
    """A geometry bus error fails the job with cause GEOMETRY before any scan slot, and the
    context's next CD job runs."""
    env = CdSchedEnv(dut, SEED + 2)
    standard(env)
    configure(env, 5, first=0, count=16)
    descs = [cd_job(1, 0, [1, 2], nc=3), cd_job(2, 4, [3, 4])]
    env.geo_errors.add((5, 0))
    await env.start()
    env.post(5, [d.words() for d in descs])
    await wait_records(env, 5, 2, 120000)
    await env.step(20)
    env.check_clean()
    got = records(env, 5, 2)
    assert (got[0]["status"], got[0]["cause"], got[0]["aexp"]) == (FAILED, GEOMETRY, 0), got[0]
    assert (got[1]["status"], got[1]["cause"]) == (DONE, 0), got[1]
    assert [tag_decode(t)["job"] for _, t in env.scan_launches] == \
        [1] * cd.scan_slots(GRID, 2)
    assert [s["state"] for s in env.jobs_started] == [0, 1]


@cocotb.test()
async def test_cd_result_error(dut):
    """A write error on the peaks of a CD job during its scan ends it with cause RESULT: no
    later scan slot, no collective words and one record."""
    env = CdSchedEnv(dut, SEED + 3)
    standard(env)
    configure(env, 1, first=0, count=8)
    long_grid = grid_of(thlog=4, nrho=16, nbias=64)
    desc = cd_job(3, 2, [1, 2], long_grid)
    env.write_errors.add(desc.resaddr + 8)
    await env.start()
    env.post(1, [desc.words()])
    await wait_records(env, 1, 1, 200000)
    await env.step(4000)
    env.check_clean()
    record = records(env, 1, 1)[0]
    assert (record["status"], record["cause"], record["aexp"]) == (FAILED, RESULT, 0), record
    assert env.ev_record[1] == 1
    total = cd.scan_slots(long_grid, 2)
    failed_at = min(c for c, a, _ in env.writes if a == desc.resaddr + 8)
    late = [c for c, _ in env.scan_launches if c > failed_at + 2 * env.slot_cycles]
    assert 0 < len(env.scan_launches) < total and not late, \
        f"{len(env.scan_launches)} of {total} scan slots, {len(late)} after the error"
    base = desc.resaddr + 64 * 2
    assert not [a for _, a, _ in env.writes if base <= a < base + 8 * 34], "collective written"
    assert not env.cd_results


# FAILURE NEXT TO A GRANT

G_SNAP = 1
L_CELL = 1


def expect(condition, message):
    if not condition:
        raise AssertionError(message)


def check_own_blocks(env, jobs, case):
    """Every granted block names a cell, satellite and entry of its own job."""
    for cycle, tag in env.pushes:
        fields = tag_decode(tag)
        if fields["kind"] != KIND_BLOCK:
            continue
        holder = (fields["ctx"], fields["job"])
        desc = jobs[holder]
        cell = desc.cells[fields["ord"]]
        entries = env.entries_of(holder)
        own_entry = fields["sat"] < len(entries) and entries[fields["sat"]] == fields["entry"]
        expect((fields["cell"], fields["sat"]) == (cell.cell, cell.sat) and own_entry,
               f"{case}: block {tag:#x} of job {holder} at cycle {cycle} has cell "
               f"{fields['cell']}, satellite {fields['sat']} and entry {fields['entry']}, "
               f"reserved {entries}")


async def fail_near(dut, first, trigger, count, delay):
    """A CD job of context 3 whose geometry read fails `delay` cycles after the `count`-th
    cycle after its start in which the grant unit or the cell loader shows `trigger`, with a
    good CD job of the same context behind it and a job of context 6 posted after the error."""
    env = CdSchedEnv(dut, SEED + 100 * count + delay)
    standard(env)
    configure(env, 3, first=0, count=16)
    configure(env, 6, first=0, count=16)
    failing = cd_job(1, 4, [1, 2], nc=2)
    good = cd_job(2, 8, [3, 4], nc=2)
    other = cd_job(3, 2, [5, 6], nc=1)
    jobs = {(3, 0): failing, (3, 1): good, (6, 0): other}
    case = f"{trigger} {count} and {delay} cycles"

    await env.start(clock=first)
    env.post(3, [failing.words(), good.words()])
    await env.run_until(lambda: env.jobs_started, 40000, "the start of the failing job")
    held = next(e for e in env.geo_events if e[1] == 3)
    env.geo_events.remove(held)

    state = dut.u_grant.g_state_reg if trigger == "decision" else dut.u_grant.l_state_reg
    mark = G_SNAP if trigger == "decision" else L_CELL
    seen = 0
    for _ in range(20000):
        await env.step()
        if int(state.value) == mark:
            if seen == count:
                break
            seen += 1
    else:
        raise AssertionError(f"{case}: no such cycle")
    env.geo_events.append((env.cycle - 1 + delay, 3, held[2], 1))
    await env.step(delay + 4)
    env.post(6, [other.words()])

    try:
        await wait_records(env, 3, 2, 60000)
        await wait_records(env, 6, 1, 60000)
    except AssertionError as error:
        expect(not env.errors, f"{case}: " + "; ".join(env.errors[:3]))
        raise AssertionError(f"{case}: {error}")
    await env.step(20)
    expect(not env.errors, f"{case}: " + "; ".join(env.errors[:3]))
    check_own_blocks(env, jobs, case)
    got = records(env, 3, 2) + records(env, 6, 1)
    expect((got[0]["jobid"], got[0]["status"], got[0]["cause"]) == (1, FAILED, GEOMETRY),
           f"{case}: {got[0]}")
    expect([(r["jobid"], r["status"]) for r in got[1:]] == [(2, DONE), (3, DONE)],
           f"{case}: {got[1:]}")


async def sweep(dut, cases):
    """Every case runs from its own reset, and the failures are reported together."""
    failures = []
    for n, (trigger, count, delay) in enumerate(cases):
        try:
            await fail_near(dut, n == 0, trigger, count, delay)
        except AssertionError as error:
            failures.append(str(error)[:200])
    expect(not failures, f"{len(failures)} of {len(cases)} cases fail: " + " | ".join(failures))


@cocotb.test()
async def test_cd_geometry_error_at_decision(dut):
    """A geometry bus error on each of the cycles after the snapshot of the failing job's
    decisions: no block from its cursor under the next job, each entry released once."""
    await sweep(dut, [("decision", count, delay) for count in range(3) for delay in range(1, 9)])


@cocotb.test()
async def test_cd_geometry_error_at_load(dut):
    """A geometry bus error on each of the cycles of a cell load of the failing job, across its
    reservation of the second satellite."""
    await sweep(dut, [("load", 0, delay) for delay in range(1, 15)])
