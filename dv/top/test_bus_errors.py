import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import cocotb

import regmap as rm
from brq_model import Cell, Descriptor, Satellite, words
from env import Env, job_cycles
from scenes import SatelliteSpec, doppler_cells, make_scene

SAT_BIT = 1 << 40
HELD_FOREVER = 1 << 40


async def prepared(env, c):
    scene = make_scene("bus errors/scene", 3, [SatelliteSpec(code=21, delay=42.0, amplitude=0.4)])
    await env.capture(300, scene.beats, count=3)
    await env.load_code(21, scene.chips[21])
    await env.setup_context(c, region=(0, 3), window=(300, 3))
    await env.write(rm.IRQ_ENABLE, 1 << (rm.IRQ_ERROR + c))
    return lambda: Descriptor(epoch=300, span=1, nc=3, sats=[Satellite(21)],
                              cells=doppler_cells(0, 0, 0.0, 3, 500.0), threshold=40)


async def reenable(env, c):
    await env.enable(c, False)
    await env.enable(c, True)


@cocotb.test()
async def descriptor_fetch_error(dut):
    env = Env(dut, "bus errors/descriptor fetch")
    await env.start()
    c = 3
    job = await prepared(env, c)
    desc = job()
    env.mem.inject("read", env.dring_base(c), env.dring_base(c) + 512, count=1)
    env.post(c, desc)
    await env.ring(c)
    await env.poll(rm.ctx(c, rm.CTX_STATUS), rm.CTXST_ERROR, rm.CTXST_ERROR, 4000)
    await env.expect_read(rm.ctx(c, rm.ERR_INFO), 0)
    await env.expect_read(rm.ctx(c, rm.DRING_TAIL), 0)
    await env.expect_read(rm.IRQ_STATUS, 1 << (rm.IRQ_ERROR + c), 0xFF00)
    await env.cycles(2000)
    await env.expect_read(rm.ctx(c, rm.RRING_HEAD), 0)
    if dut.irq.value != 1:
        env.fail("irq low with the context's error interrupt enabled")

    await reenable(env, c)
    await env.expect_read(rm.ctx(c, rm.CTX_STATUS), 0, rm.CTXST_ERROR)
    await env.wait_records(c, 1, job_cycles(desc))
    env.check_record(c, await env.take_record(c))
    env.finish()


@cocotb.test()
async def result_write_error(dut):
    env = Env(dut, "bus errors/result write")
    await env.start()
    c = 5
    job = await prepared(env, c)
    desc = job()
    index = env.post(c, desc)
    env.mem.inject("write", desc.resaddr, desc.resaddr + 64, count=1)
    _, _, _, detail = env.posted[c].pop(index)
    await env.ring(c)
    await env.wait_records(c, 1, job_cycles(desc))
    record = await env.take_record(c)
    expected = words.record_words(desc.jobid, words.FAILED, words.RESULT, False, 1, 0, index)
    if [record[0] & ~SAT_BIT, record[1]] != expected:
        env.fail(f"record {words.decode_record(record)}, expected "
                 f"{words.decode_record(expected)} (saturation bit not compared)")

    # the context goes on with the next job
    env.mem.clear_errors()
    await env.run_jobs(c, [job()])
    env.finish()


@cocotb.test()
async def record_write_error(dut):
    env = Env(dut, "bus errors/record write")
    await env.start()
    c = 2
    job = await prepared(env, c)
    desc = job()
    index = env.post(c, desc)
    env.posted[c].pop(index)
    env.mem.inject("write", env.rring_base(c), env.rring_base(c) + 16, count=1)
    await env.ring(c)
    await env.poll(rm.ctx(c, rm.CTX_STATUS), rm.CTXST_ERROR, rm.CTXST_ERROR, job_cycles(desc))
    await env.expect_read(rm.ctx(c, rm.ERR_INFO), (desc.jobid & 0xFFFF) | (1 << 16))
    await env.expect_read(rm.ctx(c, rm.RRING_HEAD), 0)
    await env.expect_read(rm.IRQ_STATUS, 1 << (rm.IRQ_ERROR + c), 0xFF00)

    env.mem.clear_errors()
    await reenable(env, c)
    await env.run_jobs(c, [job()])
    env.finish()


# RECORD WRITE ERROR WITH JOBS BEHIND

RECORD_BYTES = 16
FAILING = 1


async def ring_of_sixteen(env, c, name):
    """Context c on four cells with rings of 16; returns a maker of one-block jobs."""
    scene = make_scene(f"{name}/scene", 3, [SatelliteSpec(code=21, delay=42.0, amplitude=0.4)])
    await env.capture(300, scene.beats, count=3)
    await env.load_code(21, scene.chips[21])
    await env.setup_context(c, region=(8, 4), window=(300, 3), dring_log2=4, rring_log2=4)
    await env.write(rm.IRQ_ENABLE, 1 << (rm.IRQ_ERROR + c))
    return lambda number: Descriptor(epoch=300 + number % 3, span=1, nc=1, sats=[Satellite(21)],
                                     cells=[Cell(0, 8 + number % 4)], threshold=40)


def fail_second_record(env, c):
    """SLVERR on the record write to the slot after RRING_HEAD, once."""
    slot = env.rring_base(c) + RECORD_BYTES * (env.host_tail[c] + 1)
    env.mem.inject("write", slot, slot + RECORD_BYTES, count=1)


def without_record(env, c, index):
    """Take a job out of the expected records; returns its descriptor and model result."""
    desc, _, result, _ = env.posted[c].pop(index)
    return desc, result


async def error_state(env, c, desc, limit):
    """The context is in its error state, ERR_INFO names the job and the interrupt is up."""
    await env.poll(rm.ctx(c, rm.CTX_STATUS), rm.CTXST_ERROR, rm.CTXST_ERROR, limit, interval=4)
    seen = env.mem.cycle
    await env.expect_read(rm.ctx(c, rm.ERR_INFO), (desc.jobid & 0xFFFF) | (1 << 16),
                          text="after the record write error")
    await env.expect_read(rm.IRQ_STATUS, 1 << (rm.IRQ_ERROR + c), 0xFF00,
                          "after the record write error")
    if env.dut.irq.value != 1:
        env.fail("irq low with the context's error interrupt enabled")
    return seen


async def records_in_order(env, c, indices, limit, text):
    """Records of the listed jobs in the next ring slots, each checked against the model."""
    first = env.host_tail[c]
    await env.wait_records(c, len(indices), limit)
    pending = ((await env.read(rm.ctx(c, rm.RRING_HEAD))) - env.host_tail[c]) & 0xFFFF
    seen = [env.check_record(c, await env.take_record(c))
            for _ in range(min(pending, len(indices)))]
    if seen != indices:
        env.fail(f"{text}: records of jobs {seen} in slots {first} on, expected {indices}")
    return seen


def check_failed_result(env, c, index, desc, result):
    """The job whose record write failed has still written its result block."""
    env.compare_result(c, index, desc, env.mem.read_words(desc.resaddr, 8 * desc.nsat), result)


async def no_more_records(env, c, head):
    await env.cycles(4 * 512)
    await env.expect_read(rm.ctx(c, rm.RRING_HEAD), head, 0xFFFF, "once every record is in")
    writes = env.record_cycles(c)
    if len(writes) != head + 1:
        env.fail(f"{len(writes)} record writes, expected {head + 1} with the failed one")


@cocotb.test()
async def record_write_error_with_jobs_behind(dut):
    env = Env(dut, "bus errors/record write with jobs behind")
    await env.start()
    c = 2
    job = await ring_of_sixteen(env, c, "bus errors/jobs behind")
    indices = [env.post(c, job(number)) for number in range(4)]
    fail_second_record(env, c)
    failed, result = without_record(env, c, indices[FAILING])
    await env.ring(c)
    limit = sum(job_cycles(job(number)) for number in range(4))
    await error_state(env, c, failed, limit)

    # the others in ring order, the first behind the error in the failed slot
    behind = [i for i in indices if i != indices[FAILING]]
    await records_in_order(env, c, behind, job_cycles(job(0)),
                           "with the context in its error state")
    check_failed_result(env, c, indices[FAILING], failed, result)
    await env.expect_read(rm.ctx(c, rm.CTX_STATUS), rm.CTXST_ERROR, rm.CTXST_ERROR,
                          "once the other records are in")

    # no fetch in the error state, then one more job once enabled again
    env.mem.clear_errors()
    late = env.post(c, job(4))
    await env.ring(c)
    await env.cycles(4 * 512)
    await env.expect_read(rm.ctx(c, rm.DRING_TAIL), len(indices), 0xFFFF, "in the error state")
    await reenable(env, c)
    await records_in_order(env, c, [late], job_cycles(job(4)), "after enabling again")
    await no_more_records(env, c, len(indices))
    env.finish()


async def hold_read(env, address, held):
    """Hold the read burst at an address in the memory model until released."""
    while True:
        found = [burst for burst in env.mem.r_bursts if burst.address == address]
        if found:
            found[0].wait = HELD_FOREVER
            held.append(found[0])
            return
        await env.cycles(1)


@cocotb.test()
async def record_write_error_during_fetch(dut):
    # The latency leaves each read burst waiting long enough for the testbench to hold it.
    env = Env(dut, "bus errors/record write during fetch", latency=(16, 24))
    await env.start()
    c = 6
    job = await ring_of_sixteen(env, c, "bus errors/during fetch")
    indices = [env.post(c, job(number)) for number in range(5)]
    fail_second_record(env, c)
    failed, result = without_record(env, c, indices[FAILING])
    held = []
    holder = cocotb.start_soon(hold_read(env, env.dring_base(c) + 512 * indices[4], held))
    await env.ring(c)
    limit = sum(job_cycles(job(number)) for number in range(5))
    seen = await error_state(env, c, failed, limit)
    if not held:
        holder.cancel()
        env.fail("the fifth descriptor's fetch was not under way at the record write error, "
                 "so the case did not run")
        env.finish()

    # the held fetch ends after the error and its job still gets a record
    await env.cycles(64)
    held[0].wait = 0
    dut._log.info(f"fetch of descriptor {indices[4]} released {env.mem.cycle - seen} cycles "
                  "after the error state was read")
    behind = [i for i in indices if i != indices[FAILING]]
    await records_in_order(env, c, behind, job_cycles(job(0)),
                           "with a fetch under way at the error")
    check_failed_result(env, c, indices[FAILING], failed, result)

    env.mem.clear_errors()
    await reenable(env, c)
    late = env.post(c, job(5))
    await env.ring(c)
    await records_in_order(env, c, [late], job_cycles(job(5)), "after enabling again")
    await no_more_records(env, c, len(indices))
    env.finish()


@cocotb.test()
async def record_write_error_then_enabled(dut):
    env = Env(dut, "bus errors/record write then enabled")
    await env.start()
    c = 4
    job = await ring_of_sixteen(env, c, "bus errors/then enabled")
    indices = [env.post(c, job(number)) for number in range(4)]
    fail_second_record(env, c)
    failed, result = without_record(env, c, indices[FAILING])
    await env.ring(c)
    limit = sum(job_cycles(job(number)) for number in range(4))
    await error_state(env, c, failed, limit)

    # enabled again before the records of the jobs behind are written
    env.mem.clear_errors()
    await reenable(env, c)
    enabled = env.mem.cycle
    await env.expect_read(rm.ctx(c, rm.CTX_STATUS), 0, rm.CTXST_ERROR, "after enabling again")
    writes = env.record_cycles(c)
    if len(writes) != 2:
        env.fail(f"{len(writes)} record writes when the context was enabled again, expected the "
                 "first and the failed one only, so the case did not run")
    late = env.post(c, job(4))
    await env.ring(c)
    behind = [i for i in indices if i != indices[FAILING]] + [late]
    await records_in_order(env, c, behind, job_cycles(job(0)),
                           "with the context enabled again")
    check_failed_result(env, c, indices[FAILING], failed, result)
    dut._log.info(f"records of the jobs behind {[t - enabled for t in env.record_cycles(c)[2:]]} "
                  "cycles after the context was enabled again")
    await no_more_records(env, c, len(behind))
    env.finish()
