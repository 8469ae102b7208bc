import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import cocotb

import regmap as rm
from brq_model import Descriptor, Satellite
from env import SLOT, Env, job_cycles
from scenes import SatelliteSpec, doppler_cells, make_scene


def stamp_mask(stamp):
    return 0x3FFFF if stamp.valid else 0x1FFFF


async def check_capture_state(env, slots):
    capture = env.model.capture
    for slot in slots:
        stamp = capture.stamps[slot % 128]
        await env.expect_read(rm.stamp(slot % 128), stamp.word(), stamp_mask(stamp),
                              f"STAMP[{slot % 128}]")
    await env.expect_read(rm.CAP_SLIPS, capture.slips)
    await env.expect_read(rm.CAP_DROPPED, capture.dropped)


async def stop_and_settle(env):
    await env.stop_capture()
    await env.stream.send([0] * 4, [False] * 4)
    await env.cycles(4)


async def expect_overflow(env, text):
    await env.expect_read(rm.CAP_STATUS, rm.CAPST_OVERFLOW, rm.CAPST_OVERFLOW | rm.CAPST_RUNNING,
                          text)
    await env.expect_read(rm.IRQ_STATUS, rm.IRQ_CAP_OVERFLOW,
                          rm.IRQ_CAP_OVERFLOW | rm.IRQ_CAP_DONE, text)
    if env.dut.irq.value != 1:
        env.fail(f"{text}: irq low with the overflow interrupt pending and enabled")


# COUNT MODE

@cocotb.test()
async def count_mode_stops_at_pinned_window(dut):
    env = Env(dut, "pins/count mode")
    await env.start()
    beats = env.np_rng.integers(0, 1 << 16, 6 * 512)
    await env.capture(0, beats, count=6)
    await env.setup_context(0, region=(0, 4), window=(2, 1))
    await env.write(rm.IRQ_STATUS, rm.IRQ_MASK)
    await env.write(rm.IRQ_ENABLE, rm.IRQ_CAP_OVERFLOW)

    # epochs 128 and 129 take free milliseconds and 130 meets the window, short of the count
    await env.capture(128, beats[:5 * 512], count=4)
    if env.model.capture.dropped != 3 * 512:
        env.fail(f"model dropped {env.model.capture.dropped}, scenario expects 1536")
    await expect_overflow(env, "count mode at the window")
    await check_capture_state(env, range(6))

    # a restart in count mode straight onto the window overflows at its first beat
    await stop_and_settle(env)
    await env.write(rm.IRQ_STATUS, rm.IRQ_MASK)
    await env.capture(130, beats[:512], count=1)
    await expect_overflow(env, "count mode restarted on the window")
    await check_capture_state(env, range(6))

    # disabled with no job the window is free and the count completes
    await stop_and_settle(env)
    await env.enable(0, False)
    await env.write(rm.IRQ_STATUS, rm.IRQ_MASK)
    await env.capture(130, beats[:2 * 512], count=2)
    await env.expect_read(rm.CAP_STATUS, 0, rm.CAPST_OVERFLOW | rm.CAPST_RUNNING, "after the count")
    await env.expect_read(rm.IRQ_STATUS, rm.IRQ_CAP_DONE, rm.IRQ_CAP_DONE | rm.IRQ_CAP_OVERFLOW)
    await check_capture_state(env, range(6))
    for epoch in (130, 131):
        if not env.model.capture.stamp_valid(epoch):
            env.fail(f"model lost epoch {epoch} once the window was free")
    env.finish()


# DISABLED CONTEXT WITH A RUNNING JOB

# Capture restarts at epoch 126 while the job still reads epochs 0 to 3, so it writes ring
# milliseconds 126 and 127 and then meets epoch 0 at ring millisecond 0.
@cocotb.test()
@cocotb.parametrize(mode=["continuous", "count"])
async def pin_held_by_disabled_context(dut, mode):
    env = Env(dut, f"pins/disabled context {mode}")
    await env.start()
    code = 21
    scene = make_scene(f"pins/disabled context {mode} scene", 8,
                       [SatelliteSpec(code=code, delay=1111.25, doppler=-500.0, amplitude=0.4)])
    await env.capture(0, scene.beats, count=8)
    await env.load_code(code, scene.chips[code])
    c = 1
    await env.setup_context(c, region=(0, 8), window=(0, 4))
    await env.write(rm.IRQ_ENABLE, rm.IRQ_CAP_OVERFLOW)

    desc = Descriptor(epoch=0, span=1, nc=4, sats=[Satellite(code)],
                      cells=doppler_cells(0, 0, -500.0, 4, 250.0), threshold=40)
    env.post(c, desc)
    await env.ring(c)
    await env.poll(rm.ctx(c, rm.CTX_STATUS), 0xF0, 1 << 4, SLOT, interval=4)
    await env.enable(c, False)
    status = await env.read(rm.ctx(c, rm.CTX_STATUS))
    if not status & rm.CTXST_BUSY:
        env.fail(f"context {c} not busy once disabled (CTX_STATUS {status:#x}), so the case "
                 "did not run")

    # the disabled context still pins its window
    count = 6 if mode == "count" else None
    beats = env.np_rng.integers(0, 1 << 16, 6 * 512)
    await env.write(rm.IRQ_STATUS, rm.IRQ_MASK)
    await env.capture(126, beats, count=count)
    if env.model.capture.dropped != 4 * 512:
        env.fail(f"model dropped {env.model.capture.dropped}, scenario expects 2048")
    await expect_overflow(env, "first beat of epoch 128")
    await check_capture_state(env, [126, 127] + list(range(8)))

    # and keeps it over a restart until the record
    await stop_and_settle(env)
    await env.write(rm.IRQ_STATUS, rm.IRQ_MASK)
    await env.capture(129, beats[:512], count=1 if count else None)
    await expect_overflow(env, "restart on epoch 129")
    await check_capture_state(env, range(4))
    head = await env.read(rm.ctx(c, rm.RRING_HEAD))
    if head != 0:
        env.fail("the job ended before the pin was checked, so the case did not run")

    # the job reads the ring as it was captured
    await env.collect(c, 1, job_cycles(desc))
    await env.poll(rm.ctx(c, rm.CTX_STATUS), rm.CTXST_BUSY, 0, 2 * SLOT)

    # after the record nothing pins the window
    await stop_and_settle(env)
    await env.write(rm.IRQ_STATUS, rm.IRQ_MASK)
    await env.capture(128, beats[:2 * 512], count=2 if count else None)
    await env.expect_read(rm.CAP_STATUS, 0, rm.CAPST_OVERFLOW, "after the record")
    await env.expect_read(rm.IRQ_STATUS, 0, rm.IRQ_CAP_OVERFLOW, "after the record")
    await check_capture_state(env, range(4))
    for epoch in (128, 129):
        if not env.model.capture.stamp_valid(epoch):
            env.fail(f"model lost epoch {epoch} after the record")
    env.finish()
