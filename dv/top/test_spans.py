import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import cocotb

from brq_model import Descriptor, Satellite, words
from env import Env
from scenes import SatelliteSpec, doppler_cells, make_scene


def job(epoch, span, nc, first_cell, doppler, code):
    return Descriptor(epoch=epoch, span=span, nc=nc, sats=[Satellite(code)],
                      cells=doppler_cells(0, first_cell, doppler, 2, 250.0), threshold=40)


async def run_cases(env, c, cases):
    """Post every case, check that the model agrees with its cause, then check the records."""
    for name, desc, cause in cases:
        index = env.post(c, desc)
        expected = words.decode_record(env.posted[c][index][1])["cause"]
        if expected != cause:
            env.fail(f"model gives cause {words.CAUSE_NAMES.get(expected)} for '{name}', "
                     f"the case expects {words.CAUSE_NAMES[cause]}")
    await env.ring(c)
    await env.wait_records(c, len(cases), 60000)
    for name, _, cause in cases:
        record = await env.take_record(c)
        seen = words.decode_record(record)["cause"]
        if seen != cause:
            env.fail(f"'{name}': cause {words.CAUSE_NAMES.get(seen)}, "
                     f"expected {words.CAUSE_NAMES[cause]}")
        env.check_record(c, record)


@cocotb.test()
async def spans_at_window_and_capture_edges(dut):
    env = Env(dut, "spans/window and capture edges")
    await env.start()
    specs = [SatelliteSpec(code=11, delay=811.75, doppler=900.0, amplitude=0.4)]
    scene = make_scene("spans/edges scene", 8, specs)
    await env.capture(300, scene.beats, count=8)
    await env.load_code(11, scene.chips[11])

    # Captured epochs 300 to 307, window 301 to 310.
    await env.setup_context(1, region=(4, 12), window=(301, 10), dring_log2=3, rring_log2=3)
    cases = [
        ("first epoch of the window", job(301, 2, 1, 4, 900.0, 11), words.NONE),
        ("last captured epoch", job(306, 1, 2, 6, 900.0, 11), words.NONE),
        ("one epoch past the capture", job(307, 2, 1, 8, 900.0, 11), words.CAPTURE),
        ("captured, before the window", job(300, 1, 1, 10, 900.0, 11), words.WINDOW),
        ("last epoch of the window", job(310, 1, 1, 12, 900.0, 11), words.CAPTURE),
        ("one epoch past the window", job(310, 1, 2, 14, 900.0, 11), words.WINDOW),
    ]
    await run_cases(env, 1, cases)
    env.finish()


@cocotb.test()
async def span_across_epoch_and_ring_wrap(dut):
    env = Env(dut, "spans/epoch and ring wrap")
    await env.start()
    specs = [SatelliteSpec(code=2, delay=1500.5, doppler=-1200.0, amplitude=0.4)]
    scene = make_scene("spans/wrap scene", 6, specs)
    await env.capture(0xFFFD, scene.beats, count=6)
    await env.load_code(2, scene.chips[2])

    # Epochs 65533 to 2 sit in ring milliseconds 125 to 127 and 0 to 2, and the window
    # 65534 to 3 wraps as well.
    await env.setup_context(4, region=(20, 8), window=(0xFFFE, 6))
    cases = [
        ("span over both wraps", job(0xFFFF, 2, 1, 20, -1200.0, 2), words.NONE),
        ("blocks on either side of the wraps", job(0xFFFE, 1, 3, 22, -1200.0, 2), words.NONE),
        ("captured, before the window", job(0xFFFD, 2, 1, 24, -1200.0, 2), words.WINDOW),
        ("last window epoch not captured", job(2, 2, 1, 26, -1200.0, 2), words.CAPTURE),
    ]
    await run_cases(env, 4, cases)
    await env.check_stamps([125, 126, 127, 0, 1, 2])
    env.finish()
