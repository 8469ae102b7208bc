import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import cocotb
import numpy as np

import regmap as rm
from brq_model import Cell, Descriptor, Satellite, fixed
from brq_model.sched_model import KIND_FILL
from env import SLOT, Env, job_cycles
from scenes import SatelliteSpec, doppler_cells, fcw_of, make_scene

NOMINAL = 0x7FE00000
FAST = 0x80200000
SLOW = 0x7FA00000

# Doorbells are rung this far into a slot, so that a descriptor is fetched and validated
# well before the next boundary.
RING_PHASE = 32

# A fill is granted for the slot after its acceptance at the earliest, launched at a boundary
# and streamed for a whole slot before its spectrum is written, so a job fetched within two
# slots of the first one finds the entry pending.
PENDING_WINDOW = 2 * SLOT
NEXT_SLOT_BOUND = 2


async def prepared(env, name, epoch, milliseconds, specs):
    scene = make_scene(name, milliseconds, specs)
    await env.capture(epoch, scene.beats, count=milliseconds)
    for code, chips in scene.chips.items():
        await env.load_code(code, chips)
    return scene


def report_time(env, started):
    env.dut._log.info(f"wall time {time.monotonic() - started:.1f} s, "
                      f"{env.mem.cycle - env.reset_cycle} cycles after reset")


def spectra_differ(chips, rate, other):
    first, second = fixed.code_spectrum(chips, rate), fixed.code_spectrum(chips, other)
    return any(not np.array_equal(a, b) for a, b in zip(first, second))


def queued_fetch(env, c, after, limit):
    """First descriptor fetch of context c after a cycle, or None."""
    later = [cycle for cycle in env.fetch_cycles(c) if cycle >= after]
    if not later:
        env.fail(f"context {c}: no descriptor fetch after cycle {after} within {limit} cycles")
        return None
    return later[0]


async def wait_accepted(env, c, count, limit):
    await env.poll(rm.ctx(c, rm.CTX_STATUS), 0xF0, count << 4, limit, interval=2)
    return env.mem.cycle


# SHARED FILL

# Context 1 has weight 8 against 1, so a slot that finds both contexts backlogged goes to it.
# With both doorbells in the first half of one slot the second context is most likely the
# one granted the fill. From an offset of about one slot the first context has been granted
# it and the second job shares a pending entry. Every case draws its own code, because
# reset only invalidates the cache and a block that read a pending entry could otherwise find
# the previous case's spectrum still in memory.
@cocotb.test()
@cocotb.parametrize(offset=[0, 160, 560, 900])
async def fill_shared_by_two_contexts(dut, offset):
    started = time.monotonic()
    env = Env(dut, f"spectra/shared fill {offset}")
    await env.start()
    specs = [SatelliteSpec(code=11, delay=321.5, doppler=750.0, amplitude=0.4)]
    await prepared(env, f"spectra/shared fill {offset} scene", 40, 2, specs)
    await env.setup_context(0, region=(0, 4), window=(40, 2), weight=1)
    await env.setup_context(1, region=(4, 4), window=(40, 2), weight=8)

    jobs = {0: Descriptor(epoch=40, span=1, nc=2, sats=[Satellite(11, FAST)],
                          cells=doppler_cells(0, 0, 750.0, 2, 500.0), threshold=40),
            1: Descriptor(epoch=40, span=1, nc=2, sats=[Satellite(11, FAST)],
                          cells=doppler_cells(0, 5, 500.0, 2, 250.0), threshold=40)}
    for c, desc in jobs.items():
        env.post(c, desc)

    await env.to_slot_phase(RING_PHASE)
    rung = env.mem.cycle
    await env.ring(0)
    if offset:
        await env.cycles(offset)
    await env.ring(1)

    limit = sum(job_cycles(d) for d in jobs.values())
    for c in jobs:
        await env.collect(c, 1, limit)

    fetched = [queued_fetch(env, c, rung, limit) for c in jobs]
    if None not in fetched:
        apart = fetched[1] - fetched[0]
        dut._log.info(f"descriptor fetches at slot phases {env.slot_phase(fetched[0])} and "
                      f"{env.slot_phase(fetched[1])}, {apart} cycles apart")
        if apart > PENDING_WINDOW:
            env.fail(f"context 1 fetched {apart} cycles after context 0, beyond "
                     f"{PENDING_WINDOW}, so the fill may have been done and the case did not run")
    report_time(env, started)
    env.finish()


# ABORT BESIDE A SHARED FILL

# Context 0 has weight 4 against 1 and both jobs are accepted within one slot, so the first
# slot, the fill, goes to context 0. The abort then lands before that grant, around it, or
# while the fill is in the transform.
@cocotb.test()
@cocotb.parametrize(delay=[0, 400, 600, 1000])
async def abort_beside_shared_fill(dut, delay):
    started = time.monotonic()
    env = Env(dut, f"spectra/abort shared fill {delay}")
    await env.start()
    specs = [SatelliteSpec(code=19, delay=1500.25, doppler=-1250.0, amplitude=0.4)]
    await prepared(env, f"spectra/abort shared fill {delay} scene", 60, 3, specs)
    await env.setup_context(0, region=(0, 4), window=(60, 3), weight=4)
    await env.setup_context(1, region=(8, 4), window=(60, 3), weight=1)

    doomed = Descriptor(epoch=60, span=1, nc=3, sats=[Satellite(19, SLOW)],
                        cells=doppler_cells(0, 0, -1250.0, 3, 250.0), threshold=40)
    survivor = Descriptor(epoch=60, span=1, nc=3, sats=[Satellite(19, SLOW)],
                          cells=doppler_cells(0, 8, -1250.0, 2, 500.0), threshold=40)
    doomed_index = env.post(0, doomed)
    env.expect_aborted(0, doomed_index)
    env.post(1, survivor)

    await env.to_slot_phase(RING_PHASE)
    await env.ring(0)
    await env.ring(1)
    accepted = await wait_accepted(env, 0, 1, SLOT)
    await wait_accepted(env, 1, 1, SLOT)
    late = accepted + delay - env.mem.cycle
    if late > 0:
        await env.cycles(late)
    issued = env.mem.cycle
    dut._log.info(f"abort {issued - accepted} cycles after context 0 showed its job accepted, "
                  f"at slot phase {env.slot_phase(issued)}")
    await env.abort(0)

    await env.collect(0, 1, 2 * SLOT + 1024 + 8 * SLOT)
    await env.collect(1, 1, job_cycles(survivor) + job_cycles(doomed))

    # exactly one record for the aborted job
    await env.cycles(4 * SLOT)
    writes = env.record_cycles(0)
    if len(writes) != 1:
        env.fail(f"context 0: {len(writes)} record writes at cycles {writes}, expected one")
    await env.expect_read(rm.ctx(0, rm.RRING_HEAD), 1, 0xFFFF, "after one aborted job")
    await env.expect_read(rm.ctx(0, rm.CTX_STATUS), 0, rm.CTXST_BUSY | rm.CTXST_ABORTING | 0xF0)

    # the shared entry is still good for the context that aborted
    again = Descriptor(epoch=61, span=1, nc=2, sats=[Satellite(19, SLOW)],
                       cells=doppler_cells(0, 1, -1250.0, 2, 250.0), threshold=40)
    await env.run_jobs(0, [again])
    report_time(env, started)
    env.finish()


# REUSE ACROSS JOBS

@cocotb.test()
async def spectrum_reused_across_jobs(dut):
    started = time.monotonic()
    env = Env(dut, "spectra/reuse")
    await env.start()
    specs = [SatelliteSpec(code=6, delay=999.75, doppler=250.0, amplitude=0.4)]
    scene = await prepared(env, "spectra/reuse scene", 80, 2, specs)
    if not spectra_differ(scene.chips[6], NOMINAL, FAST):
        env.fail("the two rate words give the same spectrum, so a stale entry would not show")
    await env.setup_context(3, region=(20, 8), window=(80, 2))

    # the second job is fetched while the first one holds the entry
    same = [Descriptor(epoch=80, span=1, nc=2, sats=[Satellite(6, NOMINAL)],
                       cells=doppler_cells(0, 20, 250.0, 2, 500.0), threshold=40),
            Descriptor(epoch=80, span=2, nc=1, sats=[Satellite(6, NOMINAL)],
                       cells=doppler_cells(0, 22, 250.0, 3, 250.0), threshold=40)]
    await env.run_jobs(3, same)

    # a new tag for the same code, then the first tag again from an unreferenced entry
    later = [Descriptor(epoch=80, span=1, nc=2, sats=[Satellite(6, FAST)],
                        cells=doppler_cells(0, 24, 250.0, 2, 500.0), threshold=40),
             Descriptor(epoch=81, span=1, nc=1, sats=[Satellite(6, NOMINAL)],
                        cells=[Cell(0, 26, fcw_of(250.0))], threshold=40)]
    await env.run_jobs(3, later)
    report_time(env, started)
    env.finish()


# MORE TAGS THAN ENTRIES

def sixteen_pairs(codes, rates, first_cell, dopplers):
    sats = [Satellite(code, rate) for code, rate in zip(codes, rates)]
    cells = [Cell(k, first_cell + k, fcw_of(dopplers[code])) for k, code in enumerate(codes)]
    return Descriptor(epoch=100, span=1, nc=1, sats=sats, cells=cells, threshold=40)


# Two contexts run 16 new tags each and context 0 then takes a 33rd, accepted while its first
# job runs. An entry is held only around its satellite's slots, so the third job's fill takes
# context 0's next slot after the first job's last block.
@cocotb.test()
async def thirty_three_tags_two_contexts(dut):
    started = time.monotonic()
    env = Env(dut, "spectra/thirty three tags")
    await env.start()
    launches = env.watch_launches()
    specs = [SatelliteSpec(code=k, delay=83.25 * k + 17.0, doppler=250.0 * (k % 5 - 2),
                           amplitude=0.3 if k % 4 == 0 else 0.12) for k in range(24)]
    await prepared(env, "spectra/thirty three tags scene", 100, 1, specs)
    dopplers = {s.code: s.doppler for s in specs}
    await env.setup_context(0, region=(0, 16), window=(100, 1))
    await env.setup_context(1, region=(16, 16), window=(100, 1))

    # codes 8 to 15 appear in both jobs at different rates
    first = sixteen_pairs(range(16), [NOMINAL] * 16, 0, dopplers)
    second = sixteen_pairs(range(8, 24), [FAST] * 8 + [NOMINAL] * 8, 16, dopplers)
    third = Descriptor(epoch=100, span=1, nc=1, sats=[Satellite(3, SLOW)],
                       cells=[Cell(0, 5, fcw_of(dopplers[3]))], threshold=40)
    tags = {(s.code, s.rate) for d in (first, second, third) for s in d.sats}
    if len(tags) != 33:
        env.fail(f"{len(tags)} distinct code and rate pairs, expected 33")

    env.post(0, first)
    env.post(1, second)
    await env.ring(0)
    await env.ring(1)
    await wait_accepted(env, 0, 1, SLOT)
    await wait_accepted(env, 1, 1, SLOT)
    env.post(0, third)
    posted = env.mem.cycle
    await env.ring(0)

    limit = sum(job_cycles(d) for d in (first, second, third))
    seen = await env.collect(1, 1, limit)
    seen += await env.collect(0, 2, limit)
    if seen != [0, 0, 1]:
        env.fail(f"records for jobs {seen}, expected [0] of context 1 and [0, 1] of context 0")
    dut._log.info(f"records of context 0 at cycles {env.record_cycles(0)}, "
                  f"of context 1 at {env.record_cycles(1)}")

    # third job accepted while the first one ran
    fetched = queued_fetch(env, 0, posted, limit)
    first_fetch = env.fetch_cycles(0)[0]
    if fetched is not None:
        dut._log.info(f"third job fetched {fetched - first_fetch} cycles after the first")
        if fetched - first_fetch >= 32 * SLOT:
            env.fail(f"third job fetched {fetched - first_fetch} cycles after the first, after "
                     "the first job's own slots, so the case did not run")

    # context 0 goes on from its first job's last block to the third job's fill
    own = [launch for launch in launches.launches if launch.owner == 0]
    last = next((k for k, launch in enumerate(own) if launch.jlast), None)
    if last is None or last + 1 >= len(own):
        env.fail("no slot of context 0 after its first job's last block")
    else:
        step = own[last + 1].cycle - own[last].cycle
        dut._log.info(f"third job's first slot {step} cycles after the first job's last block, "
                      f"kind {own[last + 1].kind}")
        if own[last + 1].kind != KIND_FILL or own[last + 1].job == own[last].job:
            env.fail(f"context 0's slot after its first job's last block is kind "
                     f"{own[last + 1].kind} of job {own[last + 1].job}, expected the third "
                     "job's fill")
        if step > NEXT_SLOT_BOUND * SLOT:
            env.fail(f"third job's fill {step} cycles after the first job's last block, "
                     f"expected within {NEXT_SLOT_BOUND} slots")

    # no idle slot while a job had slots left
    busy = [launch for launch in launches.launches if launch.owner is not None]
    if not busy:
        env.fail("no block or fill slot seen at the launch port")
    else:
        idle = [launch.cycle for launch in launches.launches
                if busy[0].cycle <= launch.cycle <= busy[-1].cycle and launch.owner is None]
        if idle:
            env.fail(f"idle slots at cycles {idle[:8]} while jobs had slots left")
    report_time(env, started)
    env.finish()
