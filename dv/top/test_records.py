import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import cocotb

import regmap as rm
from brq_model import Cell, Descriptor, Satellite
from env import Env, job_cycles
from scenes import SatelliteSpec, doppler_cells, make_scene


@cocotb.test()
async def two_record_slots_slow_host(dut):
    env = Env(dut, "records/two slots slow host")
    await env.start()
    scene = make_scene("records/scene", 4, [SatelliteSpec(code=11, delay=640.0, amplitude=0.4)])
    await env.capture(8, scene.beats, count=4)
    await env.load_code(11, scene.chips[11])
    c = 1
    await env.setup_context(c, region=(20, 6), window=(8, 4), dring_log2=3, rring_log2=1)

    real = lambda cell: Descriptor(epoch=8, span=1, nc=2, sats=[Satellite(11)],
                                   cells=doppler_cells(0, cell, 0.0, 2, 500.0), threshold=40)
    missing = lambda: Descriptor(epoch=8, span=1, nc=1, sats=[Satellite(30)], cells=[Cell(0, 20)])
    descs = [missing(), real(20), missing(), missing(), real(22), missing(), real(24)]
    indices = [env.post(c, d) for d in descs]
    await env.ring(c)

    limit = sum(job_cycles(d) for d in descs) + 40000
    start = env.mem.cycle
    seen = []
    while len(seen) < len(descs) and env.mem.cycle - start < limit:
        head = await env.read(rm.ctx(c, rm.RRING_HEAD))
        fetched = await env.read(rm.ctx(c, rm.DRING_TAIL))
        pending = (head - env.host_tail[c]) & 0xFFFF
        if pending > 2:
            env.fail(f"{pending} records pending in a ring of two")
        if ((fetched - env.host_tail[c]) & 0xFFFF) > 2:
            env.fail(f"{fetched} descriptors fetched with only {env.host_tail[c]} records taken")
        if pending:
            await env.cycles(1500)
            seen.append(env.check_record(c, await env.take_record(c)))
        else:
            await env.cycles(100)
    if seen != indices:
        env.fail(f"records for {seen}, expected one each for {indices}")
    await env.cycles(2000)
    await env.expect_read(rm.ctx(c, rm.RRING_HEAD), len(descs))
    env.finish()
