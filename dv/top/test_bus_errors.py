import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import cocotb

import regmap as rm
from brq_model import Descriptor, Satellite, words
from env import Env, job_cycles
from scenes import SatelliteSpec, doppler_cells, make_scene

SAT_BIT = 1 << 40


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
