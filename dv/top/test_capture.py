import cocotb
import numpy as np

import regmap as rm
from env import Env, marks_every_ms


def stamp_mask(stamp):
    """Epoch and valid always; the written bit is compared for valid stamps only."""
    return 0x3FFFF if stamp.valid else 0x1FFFF


async def check_capture_state(env, slots):
    capture = env.model.capture
    for slot in slots:
        stamp = capture.stamps[slot]
        await env.expect_read(rm.stamp(slot), stamp.word(), stamp_mask(stamp), f"STAMP[{slot}]")
    await env.expect_read(rm.CAP_SLIPS, capture.slips)
    await env.expect_read(rm.CAP_DROPPED, capture.dropped)


async def stop_and_settle(env):
    """Stop and send a few unmarked beats, so the stop has taken effect."""
    await env.stop_capture()
    await env.stream.send([0] * 4, [False] * 4)
    await env.cycles(4)


def stream_with_marks(env, positions, length):
    beats = env.np_rng.integers(0, 1 << 16, length)
    marks = np.zeros(length, bool)
    marks[list(positions)] = True
    return beats, marks


@cocotb.test()
async def marks_early_and_late(dut):
    env = Env(dut, "capture/marks early and late", stream_gap=0.2)
    await env.start()
    await env.write(rm.IRQ_ENABLE, rm.IRQ_CAP_SLIP)

    # leading beats before the first mark are dropped; ms 2 ends 10 beats early,
    # ms 4 sees its mark 20 beats late
    lead = 37
    positions = [lead, lead + 512, lead + 1014, lead + 1526, lead + 2058, lead + 2570]
    beats, marks = stream_with_marks(env, positions, lead + 3082)
    await env.start_capture(0xFFFE)
    await env.stream.send(beats[:lead + 600], marks[:lead + 600])
    await env.expect_read(rm.CAP_STATUS, rm.CAPST_RUNNING | rm.CAPST_ALIGNED | (0xFFFF << 16))
    await env.stream.send(beats[lead + 600:], marks[lead + 600:])
    await env.cycles(4)

    capture = env.model.capture
    await check_capture_state(env, [126, 127, 0, 1, 2, 3, 4, 5])
    await env.expect_read(rm.CAP_STATUS, rm.CAPST_RUNNING, rm.CAPST_RUNNING | rm.CAPST_OVERFLOW)
    await env.expect_read(rm.IRQ_STATUS, rm.IRQ_CAP_SLIP, rm.IRQ_CAP_SLIP)
    if capture.slips != 3:
        env.fail(f"model slips {capture.slips}, scenario expects 3")
    if dut.irq.value != 1:
        env.fail("irq low after a slip with the slip interrupt enabled")
    await stop_and_settle(env)
    await env.expect_read(rm.CAP_STATUS, 0, rm.CAPST_RUNNING)
    env.finish()


@cocotb.test()
async def count_mode(dut):
    env = Env(dut, "capture/count mode")
    await env.start()
    beats = env.np_rng.integers(0, 1 << 16, 5 * 512)
    await env.capture(300, beats, count=3)
    await env.expect_read(rm.CAP_STATUS, 0, rm.CAPST_RUNNING | rm.CAPST_OVERFLOW)
    await env.expect_read(rm.IRQ_STATUS, rm.IRQ_CAP_DONE, rm.IRQ_CAP_DONE | rm.IRQ_CAP_SLIP)
    await check_capture_state(env, [300 % 128 + k for k in range(-1, 5)])
    for k in range(3):
        if not env.model.capture.stamp_valid(300 + k):
            env.fail(f"model lost epoch {300 + k}")

    # count mode also ends on invalid milliseconds
    beats, marks = stream_with_marks(env, [0, 300, 812], 1400)
    await env.write(rm.IRQ_STATUS, rm.IRQ_MASK)
    await env.start_capture(20, count=2, mode=1)
    await env.stream.send(beats, marks)
    await env.cycles(4)
    await env.expect_read(rm.CAP_STATUS, 0, rm.CAPST_RUNNING)
    await env.expect_read(rm.IRQ_STATUS, rm.IRQ_CAP_DONE, rm.IRQ_CAP_DONE)
    await check_capture_state(env, [20, 21, 22])
    env.finish()


@cocotb.test()
async def overflow_at_pinned_window(dut):
    env = Env(dut, "capture/overflow at pinned window")
    await env.start()
    beats = env.np_rng.integers(0, 1 << 16, 6 * 512)
    await env.capture(0, beats)
    await stop_and_settle(env)
    await env.setup_context(0, region=(0, 4), window=(2, 1))

    await env.write(rm.IRQ_ENABLE, rm.IRQ_CAP_OVERFLOW)
    await env.capture(128, beats[:4 * 512])
    if env.model.capture.dropped != 2 * 512:
        env.fail(f"model dropped {env.model.capture.dropped}, scenario expects 1024")
    await env.expect_read(rm.CAP_STATUS, rm.CAPST_OVERFLOW, rm.CAPST_OVERFLOW | rm.CAPST_RUNNING)
    await env.expect_read(rm.IRQ_STATUS, rm.IRQ_CAP_OVERFLOW, rm.IRQ_CAP_OVERFLOW)
    await check_capture_state(env, range(0, 6))
    if dut.irq.value != 1:
        env.fail("irq low after an overflow with its interrupt enabled")

    # the count stops at the restart and the window is kept
    await stop_and_settle(env)
    await env.start_capture(200)
    await env.expect_read(rm.CAP_STATUS, 0, rm.CAPST_OVERFLOW)
    await env.stream.send(beats[:100], marks_every_ms(100))
    await stop_and_settle(env)
    await env.expect_read(rm.CAP_DROPPED, 2 * 512)

    # once the context is disabled with no job the millisecond is free again
    await env.enable(0, False)
    await env.capture(130, beats[:2 * 512])
    await check_capture_state(env, [1, 2, 3])
    if not env.model.capture.stamp_valid(130):
        env.fail("model kept epoch 2 after the context was disabled")
    env.finish()


@cocotb.test()
async def stop_and_restart(dut):
    env = Env(dut, "capture/stop and restart")
    await env.start()
    beats = env.np_rng.integers(0, 1 << 16, 3 * 512 + 100)
    await env.start_capture(40)
    await env.stream.send(beats[:512 + 200], marks_every_ms(512 + 200))
    await stop_and_settle(env)
    await check_capture_state(env, [40, 41])
    await env.expect_read(rm.CAP_STATUS, 0, rm.CAPST_RUNNING)
    await env.capture(40, beats)
    await check_capture_state(env, [40, 41, 42, 43])
    await env.expect_read(rm.CAP_STATUS, (43 << 16) | rm.CAPST_RUNNING | rm.CAPST_ALIGNED,
                          0xFFFF0007)
    env.finish()


@cocotb.test()
async def stop_at_the_next_beat(dut):
    env = Env(dut, "capture/stop at the next beat")
    await env.start()
    beats = env.np_rng.integers(0, 1 << 16, 2 * 512)

    # the stop lands on the 512th beat, which must not complete the millisecond
    await env.start_capture(60)
    await env.stream.send(beats[:512 + 511], marks_every_ms(512 + 511))
    await env.stop_capture()
    await env.expect_read(rm.CAP_STATUS, rm.CAPST_RUNNING, rm.CAPST_RUNNING, "before the next beat")
    await env.stream.send(beats[1023:], [False])
    await env.cycles(4)
    await env.expect_read(rm.CAP_STATUS, 0, rm.CAPST_RUNNING, "after the next beat")
    await check_capture_state(env, [60, 61])

    # a stop right after a millisecond ends: the next beat neither starts an epoch nor slips
    await env.start_capture(70)
    await env.stream.send(beats, marks_every_ms(len(beats)))
    await env.stop_capture()
    await env.stream.send(beats[:1], [False])
    await env.cycles(4)
    await env.expect_read(rm.CAP_STATUS, 0, rm.CAPST_RUNNING, "after the beat that follows a stop")
    await check_capture_state(env, [70, 71, 72])
    env.finish()


@cocotb.test()
async def start_right_after_stop(dut):
    env = Env(dut, "capture/start right after stop")
    await env.start()
    beats = env.np_rng.integers(0, 1 << 16, 6 * 512)
    await env.capture(0, beats)
    await env.setup_context(0, region=(0, 4), window=(2, 1))

    # a start written before any beat follows the stop re-arms capture at once
    await env.stop_capture()
    await env.capture(128, beats[:4 * 512])
    await env.expect_read(rm.CAP_STATUS, rm.CAPST_OVERFLOW, rm.CAPST_OVERFLOW)
    await check_capture_state(env, range(0, 6))
    await env.stop_capture()
    await env.start_capture(300)
    await env.expect_read(rm.CAP_STATUS, rm.CAPST_RUNNING, rm.CAPST_RUNNING | rm.CAPST_OVERFLOW)
    env.finish()
