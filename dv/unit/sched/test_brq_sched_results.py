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
