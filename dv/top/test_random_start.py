import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import cocotb

import regmap as rm
from brq_model import Descriptor, Satellite
from env import Env
from test_reset import outputs_in_power_up_reset  # noqa: F401
from scenes import SatelliteSpec, doppler_cells, make_scene


@cocotb.test()
async def reset_from_random_state(dut):
    env = Env(dut, "random start/reset values")
    await env.start()
    for address, value in rm.RESET_VALUES.items():
        await env.expect_read(address, value)
    for c in range(rm.NCTX):
        for offset, value in rm.CTX_RESET_VALUES.items():
            await env.expect_read(rm.ctx(c, offset), value, text=f"context {c}")
    await env.check_stamps()
    await env.cycles(3 * 512)
    for c in range(rm.NCTX):
        await env.expect_read(rm.ctx(c, rm.DRING_TAIL), 0, text="no fetch without a doorbell")
    if env.mem.read_log or env.mem.write_log:
        env.fail(f"bus traffic after reset: {env.mem.read_log[:4]} {env.mem.write_log[:4]}")
    env.finish()


@cocotb.test()
async def job_from_random_state(dut):
    env = Env(dut, "random start/job")
    await env.start()
    scene = make_scene("random start/scene", 2, [SatelliteSpec(code=29, delay=1111.0,
                                                               doppler=-1500.0, amplitude=0.4)])
    await env.capture(77, scene.beats, count=2)
    await env.load_code(29, scene.chips[29])
    await env.setup_context(0, region=(0, 2), window=(77, 2))
    desc = Descriptor(epoch=77, span=1, nc=2, sats=[Satellite(29)],
                      cells=doppler_cells(0, 0, -1500.0, 2, 500.0), threshold=40)
    await env.run_jobs(0, [desc])
    env.finish()
