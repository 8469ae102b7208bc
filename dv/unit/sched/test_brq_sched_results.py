import cocotb

from brq_model.words import DONE, FAILED, NONE, RESULT, Satellite
from sched_env import SchedEnv
from test_brq_sched import RATE, SEED, configure, job, records, standard, wait_records


@cocotb.test()
async def test_result_error_before_last_burst(dut):
    """A bus error on the first of two result bursts fails the job. The words of the second
    burst are still taken from detection, and the next job's result and record are whole."""
    env = SchedEnv(dut, SEED + 40)
    standard(env)
    configure(env, 3, first=8, count=4)
    sats = [Satellite(code=code, rate=RATE) for code in (4, 5, 6)]
    failing = job(40, [(0, 8, 0, 0), (1, 9, 0, 0), (2, 10, 0, 0)], sats=sats, epoch=20,
                  resaddr=0x600000)
    following = job(41, [(0, 11, 0, 0)], epoch=30, resaddr=0x610000)

    # 24 result words go out as bursts of 16 and 8, and the error lands in the first.
    env.write_errors = {0x600000 + 8 * 2}
    await env.start()
    env.post(3, [failing.words(), following.words()])
    await wait_records(env, 3, 2, 60000)
    await env.step(200)
    env.check_clean()

    got = records(env, 3, 2)
    assert (got[0]["jobid"], got[0]["status"], got[0]["cause"]) == (40, FAILED, RESULT), got[0]
    assert (got[0]["nsat"], got[0]["aexp"]) == (3, 0), got[0]
    assert (got[1]["jobid"], got[1]["status"], got[1]["cause"]) == (41, DONE, NONE), got[1]
    assert env.ev_record[3] == 2 and sum(env.ev_record) == 2
    assert not env.det_results and env.det_busy == 0, "detection still holds result words"

    holder = env.reserved_jobs()[1]
    expected = env.result_words(holder)
    summary = expected[0]
    assert got[1]["nsat"] == 1
    assert got[1]["aexp"] == (summary >> 56) - 256 * ((summary >> 63) & 1)
    for index, word in enumerate(expected[1:]):
        assert env.memory.get(0x610000 + 8 * index) == word, f"result word {index} of job 41"
    later = [address for _, address, _ in env.writes if 0x610000 + 8 * len(expected) - 8 <= address
             < 0x610000 + 0x400]
    assert not later, f"writes past the result block of job 41: {later[:4]}"


@cocotb.test()
@cocotb.parametrize(reenable=[False, True])
async def test_record_error_with_jobs_behind(dut, reenable):
    """SLVERR on the second record of four one-block jobs, with a fifth descriptor being read
    when the response arrives. The failed job has no record, and the three jobs behind it get
    one each in ring order from the failed slot on, whether or not the context is enabled again
    before the fetch ends."""
    env = SchedEnv(dut, SEED + 41 + int(reenable))
    standard(env)
    c = 4
    configure(env, c, first=0, count=4)
    ctx = env.ctx[c]
    first = [job(70 + i, [(0, i, 0, 0)], epoch=8 + 2 * i, nc=1) for i in range(4)]
    fifth = job(74, [(0, 0, 0, 0)], epoch=20, nc=1)
    failing = ctx.rring_base + 16
    env.write_errors_once = {failing}
    field = lambda name, width=16: (env.sig(name) >> (width * c)) & ((1 << width) - 1)

    await env.start()
    env.post(c, [d.words() for d in first])

    # The fifth descriptor is rung at the failing record's first beat. Its read is held long
    # enough that the error response arrives while the fetch is under way.
    read_latency = 150
    await env.run_until(lambda: any(a == failing for _, a, _ in env.writes), 40000,
                        "the second record write")
    env.write_latency = (40, 40)
    env.read_latency = (read_latency, read_latency)
    env.post(c, [fifth.words()])
    await env.run_until(lambda: env.ev_error[c] == 1, 200, "the record write error")
    error_at = env.cycle
    assert env.ev_record[c] == 1, f"{env.ev_record[c]} records before the error"
    assert field("dring_tail") == 4 and int(dut.u_fetch.state_reg.value) != 0, \
        "no descriptor fetch under way at the error (the case did not run)"
    assert field("err_info", 17) == (1 << 16) | 71
    env.write_latency = (3, 10)

    if reenable:
        ctx.enable = 0
        await env.step(4)
        ctx.enable = 1
        await env.step(4)
        assert not field("ctx_error", 1), "error state not cleared by the enable"
        assert field("dring_tail") == 4, "fetch ended before the enable (the case did not run)"

    # Each record within (n + 9) slots of the error plus the held read, n blocks left
    bound = (3 + 9) * env.slot_cycles + read_latency
    record_cycles = []
    while len(record_cycles) < 3 and env.cycle - error_at <= bound:
        seen = env.ev_record[c]
        await env.step()
        if env.ev_record[c] > seen:
            record_cycles.append(env.cycle - error_at)
    assert env.ev_record[c] == 4, (f"{env.ev_record[c] - 1} of 3 records after the error within "
                                   f"{bound} cycles, at {record_cycles}")
    dut._log.info(f"records {record_cycles} cycles after the error, bound {bound}")
    await env.step(200)
    env.check_clean()

    got = records(env, c, 4)
    assert [r["jobid"] for r in got] == [70, 72, 73, 74], got
    assert [r["index"] for r in got] == [0, 2, 3, 4], got
    assert all((r["status"], r["cause"]) == (DONE, NONE) for r in got), got
    assert field("rring_head") == 4 and field("dring_tail") == 5
    assert env.ev_record[c] == 4 and env.ev_error[c] == 1
    assert field("err_info", 17) == (1 << 16) | 71
    record_writes = [a for _, a, _ in env.writes if ctx.rring_base <= a < ctx.rring_base + 256]
    assert len(record_writes) == 10, f"{len(record_writes) // 2} record writes, expected 5"
    assert field("ctx_error", 1) == int(not reenable)
    assert not field("ctx_busy", 1) and env.sig("code_in_use") == 0
