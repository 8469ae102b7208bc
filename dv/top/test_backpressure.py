import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import cocotb

from brq_model import Descriptor, Satellite
from env import Env
from scenes import SatelliteSpec, doppler_cells, make_scene


@cocotb.test()
async def every_channel_stalled(dut):
    env = Env(dut, "backpressure/every channel", stall=0.6, latency=(0, 24), axil_gap=0.5,
              stream_gap=0.4)
    await env.start()
    specs = [SatelliteSpec(code=17, delay=12.0, doppler=3000.0, amplitude=0.4),
             SatelliteSpec(code=18, delay=1500.0, doppler=-500.0, amplitude=0.3)]
    scene = make_scene("backpressure/scene", 4, specs)
    await env.capture(0xFFFE, scene.beats, count=4)
    for code, chips in scene.chips.items():
        await env.load_code(code, chips)
    await env.setup_context(6, region=(10, 10), window=(0xFFFE, 4), dring_log2=1, rring_log2=1)
    first = Descriptor(epoch=0xFFFE, span=1, nc=2, sats=[Satellite(17), Satellite(18)],
                       cells=doppler_cells(0, 10, 3000.0, 2, 500.0)
                       + doppler_cells(1, 12, -500.0, 1, 500.0), threshold=40)
    second = Descriptor(epoch=0, span=2, nc=1, sats=[Satellite(18)],
                        cells=doppler_cells(0, 15, -500.0, 3, 250.0), threshold=40)
    await env.run_jobs(6, [first, second])
    env.finish()
