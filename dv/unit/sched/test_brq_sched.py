import os
from types import SimpleNamespace

import pathlib
import sys

import cocotb

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[3] / "dv" / "model"))


from brq_model.engine import ContextConfig
from brq_model.sched_model import (KIND_BLOCK, KIND_FILL, RATE_MAX, RATE_MIN, block_slots,
                                   record_room, result_bursts, tag_decode, validate)
from brq_model.words import (ABORTED, CAPTURE, CD, CODE, COUNT, DONE, FAILED, NONE, ORDER,
                             REGION, REJECTED, RESULT, SIGN, SPAN, WINDOW, Cell, Descriptor,
                             Satellite)
from sched_env import EXP_MASK, SchedEnv

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
RATE = 0x7FE00000


# SET-UP

def configure(env, c, first, count, weight=1, win_start=0, win_len=128, rring_log2=4):
    ctx = env.ctx[c]
    ctx.enable = 1
    ctx.weight = weight
    ctx.region_first = first
    ctx.region_count = count
    ctx.win_start = win_start
    ctx.win_len = win_len
    ctx.dring_base = 0x100000 + 0x10000 * c
    ctx.dring_log2 = 4
    ctx.rring_base = 0x200000 + 0x1000 * c
    ctx.rring_log2 = rring_log2


def standard(env):
    env.stamps = set(range(0, 256))
    for code in range(16):
        env.load_code(code)


def job(jobid, cells, sats=None, epoch=8, span=1, nc=2, resaddr=None, **extra):
    sats = sats or [Satellite(code=1, rate=RATE)]
    return Descriptor(epoch=epoch, span=span, nc=nc, sats=sats,
                      cells=[Cell(sat=s, cell=k, drift=d, fcw=f) for s, k, d, f in cells],
                      jobid=jobid, resaddr=0x300000 + 0x400 * jobid if resaddr is None else resaddr,
                      **extra)


def expected_cause(env, c, desc):
    ctx = env.ctx[c]
    config = ContextConfig(region_first=ctx.region_first, region_count=ctx.region_count,
                           window_start=ctx.win_start, window_len=ctx.win_len)
    capture = SimpleNamespace(stamp_valid=lambda e: e in env.stamps)
    codes = SimpleNamespace(loaded=lambda k: k in env.codes, entries=env.codes)
    return validate(desc, config, capture, codes)


def records(env, c, count):
    return [env.record_at(c, i) for i in range(count)]


def launched(env, ctx=None, kind=None):
    out = []
    for cycle, tag, code, rate in env.launches:
        fields = tag_decode(tag)
        if fields["kind"] == 0 or (kind is not None and fields["kind"] != kind):
            continue
        if ctx is not None and fields["ctx"] != ctx:
            continue
        out.append((cycle, tag, code, rate))
    return out


def check_job_slots(env, c, jobbit, desc, entries, cmds, gen=0):
    """Fold commands of one job equal the block slots from the rules, in order."""
    expected = block_slots(desc, c, jobbit, entries, gen)
    assert len(cmds) == len(expected), f"{len(cmds)} block grants, expected {len(expected)}"
    for index, (cmd, slot) in enumerate(zip(cmds, expected)):
        got, want = tag_decode(cmd["tag"]), tag_decode(slot.tag)
        assert got == want, f"block {index}: tag {got} expected {want}"
        assert cmd["epoch"] == slot.epoch and cmd["span"] == slot.span, f"block {index} span"
        assert cmd["fcw"] == slot.fcw and cmd["sign"] == int(slot.sign), f"block {index} fold word"
        assert cmd["code"] == slot.code, f"block {index} code"


def job_cmds(env, c, jobbit, since=0, until=None):
    out = []
    for cycle, cmd in env.fold_cmds:
        fields = tag_decode(cmd["tag"])
        if fields["ctx"] == c and fields["job"] == jobbit and cycle >= since:
            if until is None or cycle <= until:
                out.append(cmd)
    return out


async def wait_records(env, c, count, limit):
    await env.run_until(lambda: env.ev_record[c] >= count, limit, f"{count} records of context {c}")


# TESTS

@cocotb.test()
async def test_one_job(dut):
    """One job from descriptor to record: fills, block tags, results across 4 KB, record."""
    env = SchedEnv(dut, SEED)
    standard(env)
    configure(env, 2, first=4, count=4)
    desc = job(0x1234, [(0, 4, 100, 0x01000000), (0, 5, -300, -0x2000000), (1, 6, 5000, 0x123)],
               sats=[Satellite(code=1, rate=RATE), Satellite(code=2, rate=RATE + 64)],
               epoch=10, span=2, nc=3, resaddr=0x10FC0, threshold=77)
    await env.start()
    env.post(2, [desc.words()])
    await wait_records(env, 2, 1, 40000)
    await env.step(20)
    env.check_clean()

    assert expected_cause(env, 2, desc) == NONE
    assert env.reserved_jobs() == [(2, 0)]
    entries = env.entries_of((2, 0))
    assert len(entries) == 2

    # Each satellite's fill comes before the first block on its entry
    slots = [tag_decode(t) for _, t, _, _ in env.launches if tag_decode(t)["kind"] != 0]
    kinds = [s["kind"] for s in slots]
    assert kinds.count(KIND_FILL) == 2
    for e in entries:
        fill = [i for i, s in enumerate(slots) if s["kind"] == KIND_FILL and s["entry"] == e]
        block = [i for i, s in enumerate(slots) if s["kind"] == KIND_BLOCK and s["entry"] == e]
        assert fill and block and fill[0] < block[0], f"entry {e}: fill {fill} blocks {block}"
    fills = launched(env, kind=KIND_FILL)
    assert sorted(tag_decode(t)["entry"] for _, t, _, _ in fills) == sorted(entries[:2])
    for _, tag, code, rate in fills:
        sat = entries.index(tag_decode(tag)["entry"])
        assert (code, rate) == (desc.sats[sat].code, desc.sats[sat].rate)
    check_job_slots(env, 2, 0, desc, entries, job_cmds(env, 2, 0))
    blocks = launched(env, kind=KIND_BLOCK)
    assert [t & ~EXP_MASK for _, t, _, _ in blocks] == [c["tag"] for c in job_cmds(env, 2, 0)]

    # Result block in bursts that never cross 4 KB
    words = env.result_words((2, 0), nsat=2)
    for i, word in enumerate(words[1:]):
        assert env.memory.get(0x10FC0 + 8 * i) == word, f"result word {i}"
    bursts = result_bursts(0x10FC0, 8 * 2)
    assert bursts[0] == (0x10FC0, 8)

    record = env.record_at(2, 0)
    summary = words[0]
    assert record == dict(jobid=0x1234, status=DONE, cause=NONE, saturated=(summary >> 40) & 1,
                          nsat=2, aexp=(summary >> 56) - 256 * ((summary >> 63) & 1), index=0)
    assert env.sig("dring_tail") >> 32 & 0xFFFF == 1
    assert env.sig("rring_head") >> 32 & 0xFFFF == 1
    assert env.ev_record[2] == 1 and sum(env.ev_record) == 1
    assert env.sig("ctx_busy") == 0 and env.sig("code_in_use") == 0


@cocotb.test()
async def test_back_to_back(dut):
    """Jobs of one context follow each other with no idle slot once spectra are cached."""
    env = SchedEnv(dut, SEED + 1)
    standard(env)
    configure(env, 0, first=0, count=8)
    descs = [job(10 + i, [(0, i, 40 * i, 0x100 * i), (0, i + 4, 0, 0)], nc=4, epoch=4 + i)
             for i in range(4)]
    await env.start()
    env.post(0, [d.words() for d in descs])
    await wait_records(env, 0, 4, 60000)
    await env.step(20)
    env.check_clean()

    assert [r["jobid"] for r in records(env, 0, 4)] == [10, 11, 12, 13]
    assert all(r["status"] == DONE and r["index"] == i for i, r in enumerate(records(env, 0, 4)))
    assert env.reserved_jobs() == [(0, i) for i in range(4)]
    for i, desc in enumerate(descs):
        check_job_slots(env, 0, i, desc, env.entries_of((0, i)), job_cmds(env, 0, i))

    # From the first block on, every slot carries a block until the last one
    cycles = [cycle for cycle, tag, _, _ in env.launches]
    kinds = [tag_decode(tag)["kind"] for _, tag, _, _ in env.launches]
    first = kinds.index(KIND_BLOCK)
    last = len(kinds) - 1 - kinds[::-1].index(KIND_BLOCK)
    assert all(k == KIND_BLOCK for k in kinds[first:last + 1]), "idle slot between jobs"
    assert last - first + 1 == 32
    assert all(b - a == 512 for a, b in zip(cycles, cycles[1:]))


@cocotb.test()
async def test_reject_causes(dut):
    """Every validation cause, in the order of the checks, then a job that runs."""
    env = SchedEnv(dut, SEED + 2)
    standard(env)
    env.stamps -= set(range(40, 46))
    env.codes.pop(20, None)
    env.load_code(3, sign_base=1000)
    env.load_code(4, sign_base=0)
    configure(env, 1, first=8, count=8, win_start=0, win_len=64)
    good = [(0, 8, 0, 0)]
    descs = [
        job(1, good, span=0),
        job(2, good, nsat_field=0),
        job(3, good, span=2, nc=65),
        job(4, good, cd=True),
        job(5, [(1, 8, 0, 0)]),
        job(6, [(0, 8, 0, 0), (1, 9, 0, 0), (0, 10, 0, 0)],
            sats=[Satellite(code=1), Satellite(code=2)]),
        job(7, [(0, 8, 0, 0), (0, 9, 0, 0)], sats=[Satellite(code=1), Satellite(code=2)]),
        job(8, [(0, 8, 0, 0), (1, 8, 0, 0)], sats=[Satellite(code=1), Satellite(code=2)]),
        job(9, [(0, 8, 0, 0), (1, 9, 0, 0)], sats=[Satellite(code=1), Satellite(code=1)]),
        job(10, [(0, 20, 0, 0)]),
        job(11, good, epoch=60, span=4, nc=2),
        job(12, good, epoch=38, span=2, nc=2),
        job(13, good, sats=[Satellite(code=20)]),
        job(14, good, sats=[Satellite(code=3)], sign=True),
        job(15, [(1, 8, 0, 0)], cd=True, span=0),
        job(16, good, sats=[Satellite(code=4)], sign=True, epoch=20, span=3, nc=4),
    ]
    causes = [expected_cause(env, 1, d) for d in descs]
    assert causes == [COUNT, COUNT, COUNT, CD, ORDER, ORDER, ORDER, ORDER, ORDER, REGION, WINDOW,
                      CAPTURE, CODE, SIGN, COUNT, NONE]
    await env.start()
    env.post(1, [d.words() for d in descs])
    await wait_records(env, 1, len(descs), 80000)
    await env.step(20)
    env.check_clean()

    got = records(env, 1, len(descs))
    for i, (record, desc, cause) in enumerate(zip(got, descs, causes)):
        status = DONE if cause == NONE else REJECTED
        assert (record["jobid"], record["status"], record["cause"], record["index"]) == \
            (desc.jobid, status, cause, i), f"descriptor {i}: {record}"
        if cause != NONE:
            assert record["nsat"] == desc.nsat & 31 and record["aexp"] == 0
    assert len(env.reserved_jobs()) == 1
    assert len(launched(env, kind=KIND_BLOCK)) == 4


@cocotb.test()
async def test_failures(dut):
    """A refused span and a result bus error fail their jobs; the next jobs complete."""
    env = SchedEnv(dut, SEED + 3)
    standard(env)
    configure(env, 3, first=0, count=4)
    descs = [job(30, [(0, 0, 0, 0), (0, 1, 0, 0)], nc=4, epoch=16),
             job(31, [(0, 2, 0, 0)], nc=2, epoch=30),
             job(32, [(0, 3, 0, 0)], nc=2, epoch=40, resaddr=0x500000),
             job(33, [(0, 0, 0, 0)], nc=2, epoch=50)]
    env.fold_errors = {(3, 18)}
    env.write_errors = {0x500000 + 8 * 5}
    await env.start()
    env.post(3, [d.words() for d in descs])
    await wait_records(env, 3, 4, 60000)
    await env.step(20)
    env.check_clean()

    got = records(env, 3, 4)
    assert (got[0]["status"], got[0]["cause"]) == (FAILED, SPAN)
    assert (got[1]["status"], got[1]["cause"]) == (DONE, NONE)
    assert (got[2]["status"], got[2]["cause"], got[2]["aexp"]) == (FAILED, RESULT, 0)
    assert (got[3]["status"], got[3]["cause"]) == (DONE, NONE)
    assert any(e in env.entries_of((3, 0)) for _, e, _ in env.releases), "failed job not released"
    assert env.cache.held() == 0
    assert env.discards == 1
    kill = [k for k in env.kills if k[1] == 3]
    assert kill and kill[0][2] == 1

    # The kill flipped the generation of job 0 only, and the later jobs keep theirs
    def gens(number):
        return {tag_decode(cmd["tag"])["gen"] for _, cmd in env.fold_cmds
                if tag_decode(cmd["tag"])["job"] == number}

    assert gens(0) == gens(1) == gens(2) == gens(3) == {0}
    assert env.gen[(3, 0)] == 1 and all(env.gen[(3, j)] == 0 for j in range(1, 8))


@cocotb.test()
async def test_bus_errors(dut):
    """Descriptor fetch and record write bus errors put the context in its error state."""
    env = SchedEnv(dut, SEED + 4)
    standard(env)
    configure(env, 5, first=0, count=4)
    first = job(50, [(0, 0, 0, 0)], nc=2)
    bad = job(51, [(0, 1, 0, 0)], nc=2)
    await env.start()
    env.post(5, [first.words(), bad.words()])
    env.read_errors = {env.ctx[5].dring_base + 512 + 8 * 2}
    await wait_records(env, 5, 1, 30000)
    await env.step(200)
    env.check_clean()
    assert env.ev_error[5] == 1
    assert env.sig("ctx_error") >> 5 & 1
    assert (env.sig("err_info") >> (17 * 5)) & 0x1FFFF == 1
    assert (env.sig("dring_tail") >> 80) & 0xFFFF == 1
    assert env.record_at(5, 0)["jobid"] == 50

    # Enabling again clears the error and the descriptor is fetched again
    env.read_errors = set()
    env.ctx[5].enable = 0
    await env.step(4)
    env.ctx[5].enable = 1
    await env.step(4)
    assert not env.sig("ctx_error") >> 5 & 1
    await wait_records(env, 5, 2, 30000)
    assert env.record_at(5, 1)["jobid"] == 51 and env.record_at(5, 1)["index"] == 1

    # A failing record write names the job, and the next record takes its slot
    third, fourth = job(52, [(0, 2, 0, 0)], nc=8), job(53, [(0, 3, 0, 0)], nc=8)
    env.write_errors_once = {env.ctx[5].rring_base + 16 * 2}
    env.post(5, [third.words(), fourth.words()])
    await env.run_until(lambda: env.ev_error[5] == 2, 40000, "record write error")
    await env.run_until(lambda: env.sig("ctx_busy") >> 5 & 1 == 0, 40000, "context idle")
    await env.step(20)
    env.check_clean()
    assert (env.sig("err_info") >> (17 * 5)) & 0x1FFFF == (1 << 16) | 52
    assert env.ev_record[5] == 3
    assert (env.sig("rring_head") >> 80) & 0xFFFF == 3
    assert env.record_at(5, 2)["jobid"] == 53 and env.record_at(5, 2)["index"] == 3
    assert env.sig("code_in_use") == 0


@cocotb.test()
async def test_record_ring_of_two(dut):
    """A record ring of two with a slow host: every job gets exactly one record, in order."""
    env = SchedEnv(dut, SEED + 5)
    standard(env)
    configure(env, 6, first=0, count=8, rring_log2=1)
    descs = []
    for i in range(8):
        if i % 3 == 1:
            descs.append(job(60 + i, [(0, 0, 0, 0)], span=0))
        else:
            descs.append(job(60 + i, [(0, i % 8, 0, 0)], nc=2, epoch=4 * i))
    await env.start()
    env.post(6, [d.words() for d in descs])
    seen = []
    for _ in range(400):
        await env.step(300)
        head = (env.sig("rring_head") >> 96) & 0xFFFF
        tail = env.ctx[6].rring_tail
        assert (head - tail) & 0xFFFF <= 2, "record ring overrun"
        if head != tail:
            seen.append(env.record_at(6, tail))
            env.ctx[6].rring_tail = (tail + 1) & 0xFFFF
        if len(seen) == len(descs):
            break
    env.check_clean()
    assert [r["jobid"] for r in seen] == [d.jobid for d in descs]
    assert [r["index"] for r in seen] == list(range(len(descs)))
    assert [r["status"] for r in seen] == [REJECTED if i % 3 == 1 else DONE for i in range(8)]
    assert env.ev_record[6] == len(descs)


def ring_index(env, name, c):
    return (env.sig(name) >> (16 * c)) & 0xFFFF


def fetch_started(env):
    # The first burst of a descriptor starts at word 0 of its 512-byte slot
    return (env.sig("desc_rd_req_valid") and env.sig("desc_rd_req_ready")
            and not env.sig("desc_rd_req_addr") & 0x1FF)


async def slow_host(env, c, log2, descs, hold=12000, pace=1500):
    """Leave the record ring untouched for a while, then take one record per pace cycles.
    Every cycle the fetches started, less the records taken, must fit in the ring."""
    causes = [expected_cause(env, c, d) for d in descs]
    await env.start()
    env.post(c, [d.words() for d in descs])
    started, seen, next_take = 0, [], hold
    for _ in range(hold + 60000):
        await env.step()
        started += bool(fetch_started(env))
        head = ring_index(env, "rring_head", c)
        tail = env.ctx[c].rring_tail
        room = record_room(log2, head, tail, started - head)
        assert room >= 0, (f"cycle {env.cycle}: {started} fetches and {head} records "
                           f"with {tail} taken from a ring of {1 << log2}")
        assert ((ring_index(env, "dring_tail", c) - tail) & 0xFFFF) <= 1 << log2
        if env.cycle >= next_take and head != tail:
            seen.append(env.record_at(c, tail))
            env.ctx[c].rring_tail = (tail + 1) & 0xFFFF
            next_take = env.cycle + pace
        if len(seen) == len(descs):
            break
    await env.step(2000)
    env.check_clean()
    assert started == len(descs)
    got = [(r["jobid"], r["status"], r["cause"], r["index"]) for r in seen]
    want = [(d.jobid, DONE if cause == NONE else REJECTED, cause, i)
            for i, (d, cause) in enumerate(zip(descs, causes))]
    assert got == want, got
    assert ring_index(env, "rring_head", c) == len(descs)
    assert ring_index(env, "dring_tail", c) == len(descs)
    assert not env.sig("ctx_busy") >> c & 1


def ring_jobs(base):
    """Rejects for a code that is not loaded, around two jobs that run."""
    def missing(jobid):
        return job(jobid, [(0, 1, 0, 0)], sats=[Satellite(code=30, rate=RATE)], nc=1)

    def real(jobid, cell):
        return job(jobid, [(0, cell, 0, 0)], nc=2)

    return [missing(base), real(base + 1, 0), missing(base + 2), missing(base + 3),
            real(base + 4, 2)]


@cocotb.test()
async def test_record_ring_one_slot(dut):
    """A record ring of one: each fetch waits for the host to take the previous record."""
    env = SchedEnv(dut, SEED + 11)
    standard(env)
    configure(env, 1, first=0, count=4, rring_log2=0)
    await slow_host(env, 1, 0, ring_jobs(0x100))


@cocotb.test()
async def test_record_ring_two_slots_slow_host(dut):
    """A record ring of two held full by the host: no third fetch until a record is taken."""
    env = SchedEnv(dut, SEED + 12)
    standard(env)
    configure(env, 1, first=0, count=4, rring_log2=1)
    await slow_host(env, 1, 1, ring_jobs(0x200))


@cocotb.test()
async def test_record_ring_four_slots(dut):
    """A record ring of four held full by the host, with both job slots in use at the end."""
    env = SchedEnv(dut, SEED + 13)
    standard(env)
    configure(env, 1, first=0, count=4, rring_log2=2)
    await slow_host(env, 1, 2, ring_jobs(0x300))


@cocotb.test()
async def test_disable_at_fetch_start(dut):
    """Enable clears a few cycles after a post. Busy rises only for a fetch that started while
    the context was enabled, and that descriptor is validated and recorded as usual."""
    c = 3
    fetched = []
    for offset in range(9):
        env = SchedEnv(dut, SEED + 20 + offset)
        standard(env)
        configure(env, c, first=0, count=4)
        if offset % 2:
            desc = job(0x400 + offset, [(0, 9, 0, 0)])
        else:
            desc = job(0x400 + offset, [(0, offset % 4, 0, 0)], nc=2)
        cause = expected_cause(env, c, desc)
        await env.start(clock=offset == 0)
        await env.step(8)
        env.post(c, [desc.words()])
        enabled, busy_was, rises = 1, 0, 0
        for cycle in range(30000):
            if cycle == offset:
                env.ctx[c].enable = 0
            await env.step()
            busy = env.sig("ctx_busy") >> c & 1
            recorded = env.sig("ev_record") >> c & 1
            if busy and not busy_was:
                rises += 1
                assert enabled, f"offset {offset}: busy rose after a fetch start while disabled"
            if busy_was and not busy:
                assert recorded, f"offset {offset}: busy fell without a record"
            if recorded:
                assert busy_was and not busy, f"offset {offset}: record while not busy"
            enabled, busy_was = env.ctx[c].enable, busy
            if cycle > offset + 100 and not busy:
                break
        await env.step(20)
        env.check_clean()
        tail = ring_index(env, "dring_tail", c)
        assert rises == tail == ring_index(env, "rring_head", c) == env.ev_record[c] <= 1
        if tail:
            status = DONE if cause == NONE else REJECTED
            record = env.record_at(c, 0)
            assert (record["jobid"], record["status"], record["cause"], record["index"]) == \
                (desc.jobid, status, cause, 0), f"offset {offset}: {record}"
        fetched.append(tail)
    dut._log.info("descriptors fetched by enable-clear offset: %s", fetched)

    # Both sides of the fetch start are covered
    assert 0 in fetched and 1 in fetched


@cocotb.test()
async def test_abort(dut):
    """Abort with blocks in flight: slots stop within 1,024 cycles, one aborted record each."""
    env = SchedEnv(dut, SEED + 6)
    standard(env)
    configure(env, 0, first=0, count=8, weight=2)
    configure(env, 1, first=8, count=8, weight=1)
    long_jobs = [job(70, [(0, k, 10 * k, 0) for k in range(4)], nc=12),
                 job(71, [(0, k + 4, 0, 0) for k in range(2)], nc=8)]
    other = job(80, [(0, 8, 7, 0), (0, 9, -9, 0)], sats=[Satellite(code=5, rate=RATE)], nc=6)
    await env.start()
    env.post(0, [d.words() for d in long_jobs])
    env.post(1, [other.words()])
    await env.run_until(lambda: len(launched(env, ctx=0, kind=KIND_BLOCK)) >= 6, 60000, "blocks")
    abort_cycle = env.cycle
    env.abort_pulse = 1
    await env.step(1)
    await wait_records(env, 0, 2, 60000)
    await wait_records(env, 1, 1, 60000)
    await env.step(20)
    env.check_clean()

    after = [cycle for cycle, tag, _, _ in launched(env, ctx=0) if cycle > abort_cycle]
    bound = max(after) - abort_cycle if after else 0
    dut._log.info("last slot of the aborted jobs started %d cycles after the abort", bound)
    assert bound <= 1024, f"slot {bound} cycles after abort"
    got = records(env, 0, 2)
    assert [(r["jobid"], r["status"], r["cause"]) for r in got] == [(70, ABORTED, 0), (71, ABORTED, 0)]
    kills = [k for k in env.kills if k[1] == 0]
    assert kills and kills[0][2] == 3 and kills[0][0] - abort_cycle <= 32
    assert {e for _, e, _ in env.releases} >= set(env.entries_of((0, 0)))
    assert env.cache.held() == 0

    # Records only after every launched block of the aborted jobs is done
    last_done = max(c for c, t, _, _ in launched(env, ctx=0, kind=KIND_BLOCK)) + env.done_latency
    record_writes = [c for c, a, _ in env.writes if a == env.ctx[0].rring_base]
    assert record_writes and record_writes[0] >= last_done

    # The other context ran its job untouched
    assert env.record_at(1, 0)["status"] == DONE
    entries = env.entries_of((1, 0))
    check_job_slots(env, 1, 0, other, entries, job_cmds(env, 1, 0))
    assert env.sig("ctx_aborting") == 0 and env.sig("ctx_busy") == 0

    # The code stayed in use up to the release pulses of the aborted jobs
    assert env.in_use_checks > 0
    aborted = set(env.entries_of((0, 0)) + env.entries_of((0, 1)))
    assert all(in_use >> 1 & 1 for _, e, in_use in env.releases if e in aborted)
    assert env.sig("code_in_use") == 0

    # Jobs 0 and 1 of context 0 are a generation on, and the next jobs run as numbers 2 and 3
    assert env.gen[(0, 0)] == env.gen[(0, 1)] == 1
    since = env.cycle
    again = [job(72, [(0, 0, 0, 0), (0, 1, 0, 0)], nc=2), job(73, [(0, 2, 0, 0)], nc=3)]
    env.post(0, [d.words() for d in again])
    await wait_records(env, 0, 4, 30000)
    await env.step(20)
    env.check_clean()
    assert [(r["jobid"], r["status"]) for r in records(env, 0, 4)[2:]] == [(72, DONE), (73, DONE)]
    for number, desc in enumerate(again, start=2):
        entries = env.entries_of((0, number))
        check_job_slots(env, 0, number, desc, entries, job_cmds(env, 0, number, since=since))


@cocotb.test()
async def test_abort_eight_jobs(dut):
    """Eight one-block jobs of one context held at once, and an abort after two have passed
    their commit point: one record each in ring order, the other six aborted."""
    env = SchedEnv(dut, SEED + 9)
    standard(env)
    configure(env, 0, first=0, count=8)
    env.result_buffers = 8
    env.results_allowed = 0
    jobs = [job(90 + k, [(0, k, 0, 0)], epoch=8 + k, nc=1, resaddr=0x500000 + 0x1000 * k)
            for k in range(8)]
    await env.start()
    env.post(0, [d.words() for d in jobs])

    # All eight held, with results kept in detection so that none is recorded yet
    await env.run_until(lambda: env.sig("ctx_jobs") & 0xF == 8, 20000, "eight jobs held")
    await env.run_until(lambda: len(launched(env, ctx=0, kind=KIND_BLOCK)) >= 5, 20000, "blocks")
    env.results_allowed = 2
    await env.run_until(lambda: env.results_allowed == 0, 20000, "two results")
    abort_cycle = env.cycle
    env.abort_pulse = 1
    await env.step(1)
    await wait_records(env, 0, 8, 60000)
    await env.step(2000)
    env.check_clean()

    after = [cycle for cycle, _, _, _ in launched(env, ctx=0) if cycle > abort_cycle]
    bound = max(after) - abort_cycle if after else 0
    dut._log.info("abort with %d blocks launched, last slot %d cycles after it",
                  len(launched(env, ctx=0, kind=KIND_BLOCK)) - len(after), bound)
    assert bound <= 1024, f"slot {bound} cycles after abort"

    # One record per job, in ring order, written one after another
    ring = env.ctx[0].rring_base
    writes = [(cycle, address) for cycle, address, _ in env.writes
              if ring <= address < ring + 16 * 16 and (address - ring) % 16 == 0]
    assert [address for _, address in writes] == [ring + 16 * k for k in range(8)], writes
    assert env.ev_record[0] == 8 and (env.sig("rring_head") & 0xFFFF) == 8
    got = [(r["jobid"], r["status"], r["cause"]) for r in records(env, 0, 8)]
    want = [(90, DONE, 0), (91, DONE, 0)] + [(90 + k, ABORTED, 0) for k in range(2, 8)]
    assert got == want, got

    # The aborted jobs wrote no result and were killed together
    for k in range(2, 8):
        base = 0x500000 + 0x1000 * k
        assert not [a for _, a, _ in env.writes if base <= a < base + 0x1000], f"job {90 + k}"
    kills = [k for k in env.kills if k[1] == 0]
    assert len(kills) == 1 and kills[0][2] == 0xFC and kills[0][0] - abort_cycle <= 32, kills
    assert env.cache.held() == 0 and not env.det_results
    assert env.sig("ctx_aborting") == 0 and env.sig("ctx_busy") == 0
    assert env.sig("ctx_jobs") & 0xF == 0


async def abort_after_blocks(env, c, blocks):
    """Abort context c once it has launched the given number of blocks; the abort cycle."""
    await env.run_until(lambda: len(launched(env, ctx=c, kind=KIND_BLOCK)) >= blocks, 60000,
                        f"{blocks} blocks of context {c}")
    await env.step(40)
    abort_cycle = env.cycle
    env.abort_pulse = 1 << c
    await env.step(1)
    return abort_cycle


def release_after_reads(env, c, entry, abort_cycle):
    """The entry's release by sched comes after the multiply of every launched block of the
    context on it, counted as three launch pulses after the last of them."""
    blocks = [cycle for cycle, tag, _, _ in launched(env, ctx=c, kind=KIND_BLOCK)
              if tag_decode(tag)["entry"] == entry and cycle <= abort_cycle]
    pulses = [cycle for cycle, _, _, _ in env.launches if cycle > blocks[-1]]
    releases = [cycle for cycle, e, _ in env.releases if e == entry and cycle > abort_cycle]
    assert releases, f"entry {entry} not released by sched after the abort"
    assert releases[0] > blocks[-1] + env.mul_latency, (releases[0], blocks[-1])
    assert releases[0] > pulses[2], (releases[0], pulses[:3])
    return releases[0] - blocks[-1]


@cocotb.test()
async def test_abort_satellite_in_chain(dut):
    """Abort while blocks of the current satellite are ahead of the multiply, once with the
    satellite held by the cell cursor and once with its end granted and waiting to launch:
    the entry stays referenced until those blocks have read it, while another context keeps
    its slots and reservations."""
    env = SchedEnv(dut, SEED + 10)
    standard(env)
    configure(env, 0, first=0, count=8, weight=2)
    configure(env, 1, first=8, count=8, weight=1)
    held = job(110, [(0, 0, 0, 0)], sats=[Satellite(code=3, rate=RATE)], nc=10)
    queued = job(111, [(0, 1, 0, 0)], sats=[Satellite(code=4, rate=RATE)], nc=2)
    other = [job(120 + k, [(0, 8 + k, 0, 0)], sats=[Satellite(code=6 + k, rate=RATE)], nc=3)
             for k in range(4)]
    await env.start()
    env.post(0, [held.words()])
    env.post(1, [d.words() for d in other])

    # Cursor case: three blocks of ten launched, the next ones granted or still to grant
    abort_cycle = await abort_after_blocks(env, 0, 3)
    entry = env.entries_of((0, 0))[0]
    assert not [t for _, t, _, _ in launched(env, ctx=0, kind=KIND_BLOCK) if tag_decode(t)["clast"]]
    await wait_records(env, 0, 1, 60000)
    held_for = release_after_reads(env, 0, entry, abort_cycle)
    dut._log.info("held entry released %d cycles after the last launched block", held_for)

    # Queue case: the first block launched and the satellite end granted behind it
    env.post(0, [queued.words()])
    first = len(launched(env, ctx=0, kind=KIND_BLOCK))
    await env.run_until(lambda: len(launched(env, ctx=0, kind=KIND_BLOCK)) > first, 60000,
                        "first block of the second job")
    await env.run_until(lambda: any(tag_decode(q["tag"])["clast"] and tag_decode(q["tag"])["ctx"] == 0
                                    for q in env.fold_queue), 2000, "satellite end granted")
    abort_cycle = env.cycle
    env.abort_pulse = 1
    await env.step(1)
    entry = env.entries_of((0, 1))[0]
    await wait_records(env, 0, 2, 60000)
    await wait_records(env, 1, 4, 100000)
    await env.step(2000)
    env.check_clean()
    queued_for = release_after_reads(env, 0, entry, abort_cycle)
    dut._log.info("dropped satellite end released %d cycles after the last launched block",
                  queued_for)
    ends = [t for c, t, _, _ in launched(env, ctx=0, kind=KIND_BLOCK) if c > abort_cycle]
    assert not ends, "a block of the aborted job launched after its kill"

    got = [(r["jobid"], r["status"]) for r in records(env, 0, 2)]
    assert got == [(110, ABORTED), (111, ABORTED)], got
    assert [r["status"] for r in records(env, 1, 4)] == [DONE] * 4
    assert env.cache.held() == 0 and env.sig("code_in_use") == 0
    assert env.sig("ctx_busy") == 0


@cocotb.test()
async def test_reservation_bound(dut):
    """Many satellites of distinct spectra in eight contexts, with a cache cut to the bound:
    every reservation finds an entry, a big job runs beside small ones, nothing stays held."""
    env = SchedEnv(dut, SEED + 7)
    standard(env)
    env.cache.usable = env.entry_bound
    for c in range(8):
        configure(env, c, first=4 * c, count=4)
    jobid = 200
    for c in range(8):
        descs = []
        for j in range(3):
            nsat = 1 + (c + j) % 4
            sats = [Satellite(code=(c + s) % 16, rate=RATE + 8 * c + s + 64 * j) for s in range(nsat)]
            cells = [(s, 4 * c + s, 0, 0) for s in range(nsat)]
            descs.append(job(jobid, cells, sats=sats, nc=1 + (j % 2), epoch=8 + j))
            jobid += 1
        env.post(c, [d.words() for d in descs])
    await env.start()
    for c in range(8):
        await wait_records(env, c, 3, 200000)
    await env.step(3000)
    env.check_clean()
    dut._log.info("entries held at most %d, bound %d", env.held_max, env.entry_bound)
    assert all(r["status"] == DONE for c in range(8) for r in records(env, c, 3))
    assert env.held_max <= env.entry_bound
    assert env.cache.held() == 0 and env.sig("code_in_use") == 0


@cocotb.test()
async def test_drain(dut):
    """Drain stops fetching; accepted jobs finish and the context goes idle."""
    env = SchedEnv(dut, SEED + 8)
    standard(env)
    configure(env, 4, first=0, count=4)
    descs = [job(40 + i, [(0, i, 0, 0)], nc=2, epoch=8 + i) for i in range(3)]
    await env.start()
    env.post(4, [descs[0].words()])
    await env.run_until(lambda: env.sig("ctx_jobs") >> 16 & 0xF, 5000, "first job accepted")
    env.ctx[4].drain = 1
    env.post(4, [d.words() for d in descs[1:]])
    await wait_records(env, 4, 1, 30000)
    await env.step(3000)
    assert (env.sig("dring_tail") >> 64) & 0xFFFF == 1, "fetched while draining"
    assert not env.sig("ctx_busy") >> 4 & 1
    env.ctx[4].drain = 0
    await wait_records(env, 4, 3, 30000)
    env.check_clean()
    assert [r["jobid"] for r in records(env, 4, 3)] == [40, 41, 42]


@cocotb.test()
async def test_disabled_and_draining_finish(dut):
    """A context disabled and one draining once their jobs are accepted keep their quotas
    beside a heavier busy context, and every accepted job completes."""
    env = SchedEnv(dut, SEED + 14)
    standard(env)
    configure(env, 0, first=0, count=4)
    configure(env, 1, first=4, count=4)
    configure(env, 2, first=8, count=8, weight=6)
    mine = {c: [job(300 + 10 * c + k, [(0, 4 * c + k, 0, 0), (0, 4 * c + k + 2, 0, 0)], nc=3,
                    epoch=8 + k) for k in range(2)] for c in range(2)}
    heavy = [job(320 + k, [(0, 8 + k, 0, 0)], nc=12, epoch=8) for k in range(4)]
    await env.start()
    env.post(2, [d.words() for d in heavy])
    for c in range(2):
        env.post(c, [d.words() for d in mine[c]])
    await env.run_until(lambda: all(env.sig("ctx_jobs") >> (4 * c) & 0xF == 2 for c in range(2)),
                        20000, "both jobs accepted")
    since = env.cycle
    env.ctx[0].enable = 0
    env.ctx[1].drain = 1
    for c in range(2):
        await wait_records(env, c, 2, 100000)
    await env.step(20)
    env.check_clean()
    for c in range(2):
        got = [(r["jobid"], r["status"]) for r in records(env, c, 2)]
        assert got == [(d.jobid, DONE) for d in mine[c]], got
        assert len(job_cmds(env, c, 0) + job_cmds(env, c, 1)) == 12
        assert not env.sig("ctx_busy") >> c & 1
    assert all(len(launched(env, ctx=c, kind=KIND_BLOCK)) for c in range(2))
    later = [tag_decode(t)["ctx"] for cycle, t, _, _ in launched(env, kind=KIND_BLOCK) if cycle > since]
    assert later.count(0) and later.count(1), "a disabled or draining context got no slot"


@cocotb.test()
async def test_rate_bounds(dut):
    """Rate words just outside either bound are rejected with COUNT, the bounds themselves run."""
    env = SchedEnv(dut, SEED + 9)
    standard(env)
    configure(env, 7, first=0, count=4)
    one = [(0, 0, 0, 0)]
    two = [(0, 0, 0, 0), (1, 1, 0, 0)]
    rates = [RATE_MIN - 1, RATE_MAX + 1, RATE_MIN, RATE_MAX, 0x75550000, 0x7555FFFF, 0x75560000,
             0x8AAA0000, 0x8AAAFFFF, 0x8AAB0000, 0, 0xFFFFFFFF]
    descs = [job(120 + i, one, sats=[Satellite(code=1 + i % 2, rate=rate)], nc=1)
             for i, rate in enumerate(rates)]
    descs += [
        job(140, two, sats=[Satellite(code=1, rate=RATE), Satellite(code=2, rate=RATE_MAX + 1)]),
        job(141, one, sats=[Satellite(code=1, rate=RATE_MIN - 1)], cd=True),
        job(142, one, sats=[Satellite(code=20, rate=RATE_MAX + 1)]),
    ]
    causes = [expected_cause(env, 7, d) for d in descs]
    assert causes == [COUNT, COUNT, NONE, NONE, COUNT, NONE, NONE, NONE, COUNT, COUNT, COUNT, COUNT,
                      COUNT, COUNT, COUNT]
    await env.start()
    env.post(7, [d.words() for d in descs])
    await wait_records(env, 7, len(descs), 80000)
    await env.step(20)
    env.check_clean()

    for i, (record, desc, cause) in enumerate(zip(records(env, 7, len(descs)), descs, causes)):
        status = DONE if cause == NONE else REJECTED
        assert (record["jobid"], record["status"], record["cause"]) == (desc.jobid, status, cause), \
            f"rate {desc.sats[-1].rate:#010x}: {record}"
    accepted = [d for d, cause in zip(descs, causes) if cause == NONE]
    assert len(env.reserved_jobs()) == len(accepted)
    assert sorted(rate for _, _, _, rate in launched(env, kind=KIND_FILL)) == \
        sorted(d.sats[0].rate for d in accepted)


def last_grant(env, c):
    hits = [(cycle, seen) for cycle, ctx, seen in env.last_grants if ctx == c]
    return hits[0] if hits else None


@cocotb.test()
async def test_result_space(dut):
    """Det holding results: a last block is not granted while res_space is at most the last
    blocks granted and not yet done, and no launch ever waits for a result buffer."""
    env = SchedEnv(dut, SEED + 10)
    standard(env)
    for c in range(4):
        configure(env, c, first=4 * c, count=4)
    descs = [job(150 + c, [(0, 4 * c, 0, 0)], nc=2, epoch=8 + c) for c in range(4)]
    env.results_allowed = 0
    await env.start()

    # Two results held leave no space
    env.post(0, [descs[0].words()])
    env.post(1, [descs[1].words()])
    await env.run_until(lambda: env.det_busy == 2, 40000, "two results held")
    env.post(2, [descs[2].words()])
    env.post(3, [descs[3].words()])
    await env.run_until(lambda: len(launched(env, ctx=2, kind=KIND_BLOCK)) == 1, 20000, "first block")
    await env.step(4 * env.slot_cycles)
    assert last_grant(env, 2) is None, "last block granted with res_space 0"
    assert env.sig("res_space") == 0

    # One result leaves: one of the two last blocks is granted with the buffer free. Which
    # one follows the deficits, and context 3 can hold credit from decisions at which it was
    # backlogged while its descriptor was still being read.
    env.results_allowed = 1
    await env.run_until(lambda: last_grant(env, 2) or last_grant(env, 3), 4000, "a last block")
    first = 2 if last_grant(env, 2) else 3
    second = 5 - first
    assert last_grant(env, first)[1] == (1, 0), last_grant(env, first)

    # The other last block waits with space 1 behind one granted last block, then with none
    await env.run_until(lambda: env.det_busy == 2 and env.last_out == 0, 10000, "first result")
    await env.step(2 * env.slot_cycles)
    assert last_grant(env, second) is None, "last block granted without result space"
    env.results_allowed = 1
    await env.run_until(lambda: last_grant(env, second) is not None, 4000, "second last block")
    assert last_grant(env, second)[1] == (1, 0), last_grant(env, second)

    # Every result then leaves and each job completes
    env.results_allowed = None
    for c in range(4):
        await wait_records(env, c, 1, 20000)
    env.check_clean()
    assert [env.record_at(c, 0)["status"] for c in range(4)] == [DONE] * 4
    assert len(env.last_launches) == len(env.last_grants) == 4
