import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import cocotb

import regmap as rm
from brq_model import Cell, Descriptor, Satellite, words
from brq_model.sched_model import FRAME, grant_span, quotas
from env import (HOST_LATENCY, HOST_STALL, IRQ_ERRORS, IRQ_RECORDS, SLOT, Env, HostRings,
                 WARM_SLOTS, WINDOW_EXTRA, fairness_run, job_cycles, judge_windows,
                 marks_every_ms)
from launches import KIND_BLOCK, KIND_IDLE
from scenes import (SatelliteSpec, code_rate, doppler_cells, fcw_of, make_scene, search_cells,
                    search_job)

# Slots from the last block of a job to its record at the host latency: the chain, detection,
# the result burst and the record write.
CHAIN_TO_RECORD_SLOTS = 8
# Stall probability of every memory channel while the host holds its writes, and for how long
HELD_HOST_STALL = 0.999
HOLD_SLOTS = 40
# Slot after the warm-up at which two contexts stop fetching
STOP_SLOT = 192
# Jobs of the two contexts that stop. A context holds at most its current job and the next
# one with slots left, so it keeps at least one job of 18 blocks at the stop, which lasts
# about 90 slots at a quota of 51 and so outlives the counted windows. Two such jobs still
# end within 256 slots of the stop.
STOPPED_JOB_CELLS = 3
STOPPED_JOB_BLOCKS = 6

# Generous bound: the last slot of an aborted job starts within 1,024 cycles of the write,
# and eight slots cover the chain behind it and the record write.
ABORT_BOUND = 1024 + 8 * SLOT
WEIGHT_RATIO_RANGE = (2.0, 4.5)


async def captured(env, name, epoch, milliseconds, specs):
    scene = make_scene(name, milliseconds, specs)
    await env.capture(epoch, scene.beats, count=milliseconds)
    for code, chips in scene.chips.items():
        await env.load_code(code, chips)
    return scene


def wall_time(dut, started):
    dut._log.info(f"wall time {time.monotonic() - started:.1f} s")


def aborted_record(desc, index):
    return words.record_words(desc.jobid, words.ABORTED, words.NONE, False, desc.nsat, 0, index)


def dring_slots_read(env, c, after=None, until=None):
    """Descriptor slots of context c named by read bursts in a cycle range."""
    base = env.dring_base(c)
    size = 1 << env.ring_log2[c][0]
    return {(address - base) // 512 for cycle, address, _, _ in env.mem.read_log
            if base <= address < base + 512 * size
            and (after is None or cycle > after) and (until is None or cycle <= until)}


# CONCURRENT CONTEXTS

@cocotb.test()
async def two_contexts_at_once(dut):
    started = time.monotonic()
    env = Env(dut, "contexts/two at once")
    await env.start()
    specs = [SatelliteSpec(code=3, delay=410.0, doppler=-750.0, amplitude=0.4),
             SatelliteSpec(code=17, delay=1633.5, doppler=1250.0, amplitude=0.35)]
    await captured(env, "contexts/two at once scene", 200, 8, specs)
    await env.setup_context(0, region=(0, 8), window=(200, 4))
    await env.setup_context(1, region=(8, 8), window=(204, 4))
    await env.write(rm.IRQ_ENABLE, 0x3 << rm.IRQ_RECORD)

    jobs = {
        0: [Descriptor(epoch=200, span=2, nc=2, sats=[Satellite(3)],
                       cells=doppler_cells(0, 0, -750.0, 3, 250.0), threshold=40),
            Descriptor(epoch=200, span=1, nc=4, sats=[Satellite(3), Satellite(17)],
                       cells=doppler_cells(0, 3, -750.0, 2, 500.0)
                       + doppler_cells(1, 5, 1250.0, 2, 500.0), threshold=40)],
        1: [Descriptor(epoch=204, span=1, nc=4, sats=[Satellite(17)],
                       cells=doppler_cells(0, 8, 1250.0, 3, 250.0), threshold=40),
            Descriptor(epoch=204, span=2, nc=2, sats=[Satellite(17), Satellite(3, 0x7FE00800)],
                       cells=doppler_cells(0, 11, 1250.0, 1, 250.0)
                       + doppler_cells(1, 12, -750.0, 1, 250.0), threshold=40)],
    }
    indices = {c: [env.post(c, d) for d in descs] for c, descs in jobs.items()}
    await env.ring(0)
    await env.ring(1)

    limit = sum(job_cycles(d) for descs in jobs.values() for d in descs)
    for c, descs in jobs.items():
        seen = await env.collect(c, len(descs), limit)
        if seen != indices[c]:
            env.fail(f"context {c}: records for {seen}, expected {indices[c]}")

    # the records interleave, so the jobs did share the chain
    first, second = env.record_cycles(0), env.record_cycles(1)
    if not first or not second or max(first) < min(second) or max(second) < min(first):
        env.fail(f"records at cycles {first} and {second} do not overlap in time")
    await env.expect_read(rm.IRQ_STATUS, 0x3 << rm.IRQ_RECORD, 0xFF)
    wall_time(dut, started)
    env.finish()


# ABORT

@cocotb.test()
async def abort_beside_running_context(dut):
    started = time.monotonic()
    env = Env(dut, "contexts/abort beside running")
    await env.start()
    specs = [SatelliteSpec(code=5, delay=880.0, doppler=500.0, amplitude=0.4),
             SatelliteSpec(code=9, delay=150.25, doppler=-1500.0, amplitude=0.35)]
    await captured(env, "contexts/abort scene", 300, 8, specs)
    aborted, other = 2, 3
    await env.setup_context(aborted, region=(16, 6), window=(300, 4))
    await env.setup_context(other, region=(24, 4), window=(304, 4))

    # both contexts share the spectrum of code 5
    doomed = Descriptor(epoch=300, span=1, nc=4, sats=[Satellite(5), Satellite(9)],
                        cells=doppler_cells(0, 16, 500.0, 2, 500.0)
                        + doppler_cells(1, 18, -1500.0, 2, 500.0), threshold=40)
    survivor = Descriptor(epoch=304, span=1, nc=4, sats=[Satellite(5)],
                          cells=doppler_cells(0, 24, 500.0, 3, 250.0), threshold=40)
    doomed_index = env.post(aborted, doomed)
    if words.decode_record(env.posted[aborted][doomed_index][1])["saturated"]:
        env.fail("the aborted job saturates in the model, so its record flag is not known")
    env.posted[aborted][doomed_index] = (doomed, aborted_record(doomed, doomed_index), None, None)
    env.post(other, survivor)
    await env.ring(other)
    await env.ring(aborted)

    # abort a few slots into the job, well before its commit point
    await env.poll(rm.ctx(aborted, rm.DRING_TAIL), 0xFFFF, 1, 4000, interval=4)
    await env.cycles(7 * SLOT)
    if await env.read(rm.ctx(aborted, rm.RRING_HEAD)) != 0:
        env.fail("the job ended before the abort, so the case did not run")
    issued = env.mem.cycle
    await env.abort(aborted)
    await env.wait_records(aborted, 1, ABORT_BOUND + 2 * SLOT)
    writes = env.record_cycles(aborted)
    elapsed = writes[0] - issued if writes else None
    dut._log.info(f"abort write to aborted record: {elapsed} cycles (bound {ABORT_BOUND})")
    if elapsed is not None and elapsed > ABORT_BOUND:
        env.fail(f"aborted record {elapsed} cycles after the abort write, bound {ABORT_BOUND}")
    env.check_record(aborted, await env.take_record(aborted))

    await env.collect(other, 1, job_cycles(survivor))
    await env.expect_read(rm.ctx(aborted, rm.RRING_HEAD), 1, 0xFFFF, "after one aborted job")
    await env.expect_read(rm.ctx(aborted, rm.CTX_STATUS), 0,
                          rm.CTXST_BUSY | rm.CTXST_ABORTING | 0xF0)

    # the aborted job's cells and spectra are free and hold nothing of it
    again = Descriptor(epoch=302, span=1, nc=2, sats=[Satellite(9), Satellite(5)],
                       cells=doppler_cells(0, 16, -1500.0, 2, 500.0)
                       + doppler_cells(1, 18, 500.0, 2, 500.0), threshold=40)
    await env.run_jobs(aborted, [again])
    wall_time(dut, started)
    env.finish()


# DRAIN

@cocotb.test()
async def drain_with_jobs_posted(dut):
    started = time.monotonic()
    env = Env(dut, "contexts/drain")
    await env.start()
    specs = [SatelliteSpec(code=12, delay=1020.0, doppler=0.0, amplitude=0.4)]
    await captured(env, "contexts/drain scene", 400, 2, specs)
    c = 5
    drained_bit = 1 << (rm.IRQ_DRAINED + c)
    await env.setup_context(c, region=(0, 8), window=(400, 2))
    await env.write(rm.IRQ_ENABLE, drained_bit)
    descs = [Descriptor(epoch=400, span=1, nc=2, sats=[Satellite(12)], cells=[Cell(0, k)],
                        threshold=40) for k in range(5)]
    indices = [env.post(c, d) for d in descs]
    await env.ring(c)

    # Drain is set once the running job and the next one are both fetched, so that the
    # following fetch would wait for a record and cannot race the register write.
    await env.poll(rm.ctx(c, rm.DRING_TAIL), 0xFFFF, 2, 4000, interval=4)
    await env.drain(c)
    drain_cycle = env.mem.cycle
    fetched = dring_slots_read(env, c, until=drain_cycle)

    # accepted jobs end with records before drained rises
    limit = sum(job_cycles(d) for d in descs[:len(fetched)])
    start = env.mem.cycle
    while True:
        irq = dut.irq.value == 1
        status = await env.read(rm.ctx(c, rm.CTX_STATUS))
        head = await env.read(rm.ctx(c, rm.RRING_HEAD))
        if status & rm.CTXST_DRAINED:
            if status & rm.CTXST_BUSY:
                env.fail(f"CTX_STATUS {status:#x}: drained and busy together")
            if head != len(fetched):
                env.fail(f"drained with {head} records of {len(fetched)} accepted jobs")
            break
        if irq:
            env.fail(f"drained interrupt before drained status (CTX_STATUS {status:#x})")
        if env.mem.cycle - start > limit:
            env.fail(f"not drained within {limit} cycles (CTX_STATUS {status:#x})")
            break
        await env.cycles(64)

    # nothing further is fetched while drain stays set
    await env.cycles(4 * SLOT)
    late = dring_slots_read(env, c, after=drain_cycle) - fetched
    if late:
        reads = [(cycle, hex(address)) for cycle, address, _, _ in env.mem.read_log
                 if cycle > drain_cycle and address >= env.dring_base(c)]
        env.fail(f"descriptor slots {sorted(late)} fetched after the drain write was answered "
                 f"at cycle {drain_cycle}: reads {reads[:4]}")
    await env.expect_read(rm.ctx(c, rm.DRING_TAIL), len(fetched), 0xFFFF, "while draining")
    await env.expect_read(rm.ctx(c, rm.CTX_STATUS), rm.CTXST_DRAINED,
                          rm.CTXST_BUSY | rm.CTXST_DRAINED | 0xF0)
    await env.expect_read(rm.IRQ_STATUS, drained_bit, 0xFF << rm.IRQ_DRAINED)
    if dut.irq.value != 1:
        env.fail("irq low with the drained interrupt pending and enabled")
    seen = await env.collect(c, len(fetched), SLOT)
    dut._log.info(f"{len(fetched)} of {len(descs)} jobs accepted before the drain")

    # releasing drain lets the rest run
    await env.write(rm.IRQ_STATUS, drained_bit)
    await env.drain(c, False)
    await env.expect_read(rm.ctx(c, rm.CTX_STATUS), 0, rm.CTXST_DRAINED)
    rest = descs[len(fetched):]
    seen += await env.collect(c, len(rest), sum(job_cycles(d) for d in rest))
    if seen != indices:
        env.fail(f"records for {seen}, expected {indices}")
    await env.expect_read(rm.IRQ_STATUS, 0, drained_bit)
    wall_time(dut, started)
    env.finish()


# WEIGHTS

async def weighted_pair(env, name, milliseconds):
    specs = [SatelliteSpec(code=4, delay=100.0, doppler=0.0, amplitude=0.4)]
    await captured(env, name, 10, milliseconds, specs)
    await env.setup_context(0, region=(0, 16), window=(10, milliseconds), dring_log2=5,
                            rring_log2=5, weight=3)
    await env.setup_context(1, region=(16, 16), window=(10, milliseconds), dring_log2=5,
                            rring_log2=5, weight=1)


def check_ratio(env, text, heavy, light):
    ratio = heavy / light if light else float("inf")
    env.dut._log.info(f"{text}: weight 3 against weight 1 is {heavy}:{light} ({ratio:.2f})")
    low, high = WEIGHT_RATIO_RANGE
    if not low <= ratio <= high:
        env.fail(f"{text}: {heavy}:{light}, expected near 3:1 ({low} to {high})")


@cocotb.test()
async def weights_one_block_jobs(dut):
    started = time.monotonic()
    env = Env(dut, "contexts/weights one block")
    await env.start()
    await weighted_pair(env, "contexts/weights one block scene", 1)
    for c, count in ((0, 30), (1, 14)):
        for k in range(count):
            env.post(c, Descriptor(epoch=10, span=1, nc=1, sats=[Satellite(4)],
                                   cells=[Cell(0, 16 * c + k % 16)], threshold=40))
    await env.ring(0)
    await env.ring(1)

    # count records after a few dozen slots with both contexts still backlogged
    await env.cycles(36 * SLOT)
    heads = [await env.read(rm.ctx(c, rm.RRING_HEAD)) for c in (0, 1)]
    for c in (0, 1):
        accepted = (await env.read(rm.ctx(c, rm.CTX_STATUS)) >> 4) & 0xF
        dut._log.info(f"context {c}: {heads[c]} records, {accepted} accepted jobs")
    check_ratio(env, "records after 36 slots", heads[0], heads[1])
    for c in (0, 1):
        await env.collect(c, heads[c], SLOT)
    wall_time(dut, started)
    env.finish()


@cocotb.test()
async def weights_many_block_jobs(dut):
    started = time.monotonic()
    env = Env(dut, "contexts/weights many blocks")
    await env.start()
    await weighted_pair(env, "contexts/weights many blocks scene", 3)

    # both contexts complete a job every twelve slots when the share is 3:1
    heavy = [Descriptor(epoch=10, span=1, nc=3, sats=[Satellite(4)],
                        cells=doppler_cells(0, 3 * (k % 5), 0.0, 3, 250.0), threshold=40)
             for k in range(5)]
    light = [Descriptor(epoch=10, span=1, nc=3, sats=[Satellite(4)],
                        cells=[Cell(0, 16 + k)], threshold=40) for k in range(8)]
    for desc in heavy:
        env.post(0, desc)
    for desc in light:
        env.post(1, desc)
    await env.ring(0)
    await env.ring(1)
    await env.collect(0, len(heavy), 2 * sum(job_cycles(d) for d in heavy))

    # blocks of each context between the first and last record of the heavy one
    heavy_at = env.record_cycles(0)
    light_at = [t for t in env.record_cycles(1) if heavy_at[0] < t <= heavy_at[-1]]
    blocks = (9 * (len(heavy_at) - 1), 3 * len(light_at))
    check_ratio(env, "blocks between the weight 3 records", *blocks)
    if len([t for t in env.record_cycles(1) if t <= heavy_at[-1]]) >= len(light):
        env.fail("the weight 1 context ran out of jobs, so it was not backlogged throughout")
    done = (await env.read(rm.ctx(1, rm.RRING_HEAD)) - env.host_tail[1]) & 0xFFFF
    await env.collect(1, done, SLOT)
    wall_time(dut, started)
    env.finish()


# REGION OVERLAP

@cocotb.test()
async def overlap_refused_while_busy(dut):
    started = time.monotonic()
    env = Env(dut, "contexts/overlap while busy")
    await env.start()
    specs = [SatelliteSpec(code=28, delay=700.0, doppler=-250.0, amplitude=0.4)]
    await captured(env, "contexts/overlap scene", 500, 4, specs)
    await env.setup_context(0, region=(4, 8), window=(500, 4), enable=False)
    await env.setup_context(1, region=(10, 4), window=(500, 4), enable=False)

    # an enabled context blocks the other
    await env.enable(0)
    await env.enable(1, expect=rm.SLVERR)
    await env.expect_read(rm.ctx(1, rm.CTX_CTRL), 0, rm.CTL_ENABLE, "refused enable")

    # a disabled context still blocks while its job runs
    desc = Descriptor(epoch=500, span=2, nc=2, sats=[Satellite(28)],
                      cells=doppler_cells(0, 9, -250.0, 3, 250.0), threshold=40)
    env.post(0, desc)
    await env.ring(0)
    await env.poll(rm.ctx(0, rm.DRING_TAIL), 0xFFFF, 1, 4000, interval=4)
    await env.enable(0, False)
    await env.enable(1, expect=rm.SLVERR)
    await env.write(rm.ctx(0, rm.CTX_REGION), rm.region_word(0, 4), expect=rm.SLVERR)
    status = await env.read(rm.ctx(0, rm.CTX_STATUS))
    if not status & rm.CTXST_BUSY:
        env.fail(f"context 0 not busy after the refused enable (CTX_STATUS {status:#x}), "
                 "so the case did not run")
    await env.expect_read(rm.ctx(1, rm.CTX_CTRL), 0, rm.CTL_ENABLE, "refused enable while busy")
    await env.expect_read(rm.ctx(0, rm.CTX_REGION), rm.region_word(4, 8), 0x3F1F,
                          "refused region write")

    # the job still ends with its record, and then the region is free
    await env.collect(0, 1, job_cycles(desc))
    await env.poll(rm.ctx(0, rm.CTX_STATUS), rm.CTXST_BUSY, 0, 2 * SLOT)
    await env.enable(1)
    await env.enable(0, expect=rm.SLVERR)
    await env.expect_read(rm.ctx(0, rm.CTX_CTRL), 0, rm.CTL_ENABLE, "refused enable")
    wall_time(dut, started)
    env.finish()


# DISABLE WITH A JOB BEHIND

@cocotb.test()
async def disable_with_second_job_accepted(dut):
    started = time.monotonic()
    env = Env(dut, "contexts/disable with second job", stall=HOST_STALL, latency=HOST_LATENCY)
    await env.start()
    epoch = 600
    stopped, neighbour = 0, 1
    specs = [SatelliteSpec(code=6, delay=512.5, doppler=750.0, amplitude=0.4),
             SatelliteSpec(code=7, delay=1290.0, doppler=-1250.0, amplitude=0.35)]

    # Capture runs on in continuous mode until it has wrapped onto the stopped context's
    # window, and ends just before the neighbour's window, which stays pinned.
    total = 128 + 8
    scene = make_scene("contexts/disable scene", total, specs)
    await env.start_capture(epoch)
    stream = cocotb.start_soon(env.stream.send(scene.beats, marks_every_ms(len(scene.beats))))
    for code, chips in scene.chips.items():
        await env.load_code(code, chips)
    await env.setup_context(stopped, region=(0, 8), window=(epoch, 8))
    await env.setup_context(neighbour, region=(8, 8), window=(epoch + 8, 8), dring_log2=4,
                            rring_log2=4)
    await env.write(rm.IRQ_ENABLE, 0x3 << rm.IRQ_RECORD)
    monitor = env.watch_launches()
    await env.cycles(17 * SLOT)

    running = Descriptor(epoch=epoch, span=1, nc=4, sats=[Satellite(6, code_rate(750.0))],
                         cells=doppler_cells(0, 0, 750.0, 4, 500.0), threshold=40)
    behind = Descriptor(epoch=epoch + 2, span=1, nc=3, sats=[Satellite(6, code_rate(750.0))],
                        cells=doppler_cells(0, 4, 750.0, 2, 500.0), threshold=40)
    fixed = iter([running, behind])

    def jobs(c):
        if c == stopped:
            return next(fixed)
        return Descriptor(epoch=epoch + 8 + env.rng.randrange(8), span=1, nc=1,
                          sats=[Satellite(7, code_rate(-1250.0))],
                          cells=[Cell(0, 8 + env.rng.randrange(8), fcw_of(-1250.0))],
                          threshold=40)
    host = HostRings(env, [stopped, neighbour], jobs, ahead={stopped: 2, neighbour: 12})
    await host.start()
    host.ahead[stopped] = 0

    # disable a few blocks into the first job, with the second fetched behind it
    def ready():
        return monitor.blocks(stopped) >= 4
    await host.serve(host.doorbell + 64 * SLOT, ready)
    tail = await env.read(rm.ctx(stopped, rm.DRING_TAIL))
    if not ready() or tail != 2 or monitor.blocks(stopped) >= 16:
        env.fail(f"the first job had {monitor.blocks(stopped)} blocks launched and "
                 f"{tail} descriptors were fetched, so the case did not run")
    await env.enable(stopped, False)
    disabled = env.mem.cycle
    left = 22 - monitor.blocks(stopped)
    unfetched = env.post(stopped, Descriptor(epoch=epoch, span=1, nc=1,
                                             sats=[Satellite(6, code_rate(750.0))],
                                             cells=[Cell(0, 6)], threshold=40))
    await env.ring(stopped)

    # Both contexts stay backlogged at weight 1, so the deficit rule grants the left blocks
    # within the span below from any phase. One slot covers the decision under way.
    quota = quotas({stopped: 1, neighbour: 1})
    slots = grant_span(quota, stopped, left) + 1 + CHAIN_TO_RECORD_SLOTS
    bound = slots * SLOT
    dut._log.info(f"{left} blocks left at the disable, bound {slots} slots ({bound} cycles): "
                  f"{grant_span(quota, stopped, left)} slots for the grants at quota "
                  f"{quota[stopped]} of {FRAME}, one for the decision under way and "
                  f"{CHAIN_TO_RECORD_SLOTS} for the chain and the writes")

    def both():
        return host.taken[stopped] >= 2
    await host.serve(disabled + bound + 4 * SLOT, both)
    await host.sweep()
    writes = env.record_cycles(stopped)
    delays = [t - disabled for t in writes]
    dut._log.info(f"records of the disabled context {delays} cycles after the disable write")
    if len(writes) != 2:
        env.fail(f"{len(writes)} records for the two accepted jobs of the disabled context")
    late = [d for d in delays if d > bound]
    if late:
        env.fail(f"records {late} cycles after the disable, bound {bound}")
    await env.expect_read(rm.ctx(stopped, rm.CTX_STATUS), 0, rm.CTXST_BUSY | 0xF0,
                          "after both records")
    await env.expect_read(rm.ctx(stopped, rm.DRING_TAIL), 2, 0xFFFF, "after the disable")
    await env.expect_read(rm.ctx(stopped, rm.RRING_HEAD), 2, 0xFFFF, "after the disable")

    # the descriptor rung after the disable is never fetched, so it pins nothing
    del env.posted[stopped][unfetched]
    env.model.pins[stopped] = False

    # capture overwrites the stopped context's window once its jobs have ended
    await stream
    await env.cycles(8)
    wrapped = [(epoch + 128 + k) % 128 for k in range(8)]
    await env.check_stamps(wrapped)
    for k, slot in enumerate(wrapped):
        stamp = await env.read(rm.stamp(slot))
        if stamp & 0xFFFF != (epoch + 128 + k) & 0xFFFF or not stamp >> 16 & 1:
            env.fail(f"STAMP[{slot}] {stamp:#x}: no new valid stamp after the wrap")
    await env.expect_read(rm.CAP_STATUS, 0, 0x2, "overflow after the wrap")
    wall_time(dut, started)
    dut._log.info(f"simulated {env.mem.cycle:,} cycles")
    env.finish()


# SLOW HOST

@cocotb.test()
async def last_blocks_held_by_slow_host(dut):
    started = time.monotonic()
    env = Env(dut, "contexts/slow host", stall=HOST_STALL, latency=HOST_LATENCY)
    await env.start()
    epoch = 700
    short, long = (0, 1), 2
    specs = [SatelliteSpec(code=k, delay=300.0 + 400.0 * k, doppler=500.0 * k - 750.0,
                           amplitude=0.4) for k in (11, 12, 13)]
    await captured(env, "contexts/slow host scene", epoch, 16, specs)
    for c in short:
        await env.setup_context(c, region=(8 * c, 8), window=(epoch, 16), dring_log2=4,
                                rring_log2=4)
    await env.setup_context(long, region=(16, 4), window=(epoch, 16))
    await env.write(rm.IRQ_ENABLE, 0x7 << rm.IRQ_RECORD)
    monitor = env.watch_launches()

    spec = specs[2]
    search = Descriptor(epoch=epoch, span=1, nc=16, sats=[Satellite(13, code_rate(spec.doppler))],
                        cells=doppler_cells(0, 16, spec.doppler, 4, 500.0), threshold=40)
    long_blocks = 64

    def jobs(c):
        if c == long:
            return search
        spec = specs[c]
        return Descriptor(epoch=epoch + env.rng.randrange(16), span=1, nc=1,
                          sats=[Satellite(spec.code, code_rate(spec.doppler))],
                          cells=[Cell(0, 8 * c + env.rng.randrange(8), fcw_of(spec.doppler))],
                          threshold=40)
    host = HostRings(env, [*short, long], jobs, ahead={0: 12, 1: 12, long: 1})
    await host.start()
    host.ahead[long] = 0

    def warm():
        return monitor.blocks(long) >= 2 and all(monitor.blocks(c) >= 4 for c in short)
    await host.serve(host.doorbell + 32 * SLOT, warm)

    # The host now holds every transfer, so the result writes stop and the result buffers
    # fill with the short contexts' last blocks.
    held = env.mem.cycle
    env.slow_host(HELD_HOST_STALL)
    tails = []
    while env.mem.cycle < held + HOLD_SLOTS * SLOT:
        tails.append((env.mem.cycle, {c: await env.read(rm.ctx(c, rm.DRING_TAIL)) for c in short}))
        await env.cycles(SLOT // 2)
    released = env.mem.cycle
    env.slow_host(HOST_STALL)

    # no slot goes idle while the long search has blocks other than its last
    launches = [launch for launch in monitor.since(held + 2 * SLOT) if launch.cycle < released]
    earlier = [launch for launch in monitor.launches if launch.cycle < held + 2 * SLOT]
    searched = monitor.blocks(long, earlier)
    shorts = sum(monitor.blocks(c, earlier) for c in short)
    idle = []
    run = best = 0
    for launch in launches:
        if launch.kind == KIND_IDLE and searched < long_blocks - 1:
            idle.append(launch.cycle - held)
        searched += launch.kind == KIND_BLOCK and launch.ctx == long
        shorts += launch.kind == KIND_BLOCK and launch.ctx in short

        # a run of search slots while the short contexts had fetched jobs not launched
        sample = [sum(tail.values()) for cycle, tail in tails if cycle <= launch.cycle - 2 * SLOT]
        waiting = bool(sample) and sample[-1] > shorts
        run = run + 1 if waiting and launch.kind == KIND_BLOCK and launch.ctx == long else 0
        best = max(best, run)
    owners = "".join("." if launch.kind == KIND_IDLE else str(launch.ctx) for launch in launches)
    dut._log.info(f"slots while the host held its writes, by context: {owners}")
    dut._log.info(f"longest run of search slots with short jobs fetched and waiting: {best}")
    if not launches:
        env.fail("no slot launched while the host held its writes")
    if idle:
        env.fail(f"{len(idle)} idle slots while the long search had blocks left, the first "
                 f"{idle[0]} cycles into the hold")
    if best < 16:
        env.fail(f"the short contexts' jobs waited at most {best} slots in a row, so the result "
                 "buffers never held them back and the case did not run")

    # everything ends with its record once the host lets go
    for c in short:
        host.ahead[c] = 0
    def ended():
        return host.taken[long] >= 1 and all(host.outstanding[c] == 0 for c in short)
    await host.serve(released + 160 * SLOT, ended)
    if not ended():
        env.fail(f"records missing 160 slots after the hold: {host.taken} taken, "
                 f"{host.outstanding} outstanding")
    wall_time(dut, started)
    dut._log.info(f"simulated {env.mem.cycle:,} cycles")
    env.finish()


# FAIRNESS WHILE STOPPING

class ManySatelliteJobs:
    """Jobs of one cell per satellite on the whole region, every satellite at a rate word
    not used before, so that each takes a new spectrum entry and a fill."""

    def __init__(self, rng, regions, codes, epoch):
        self.rng = rng
        self.regions = regions
        self.codes = codes
        self.epoch = epoch
        self.count = {c: 0 for c in regions}

    def __call__(self, c):
        first, size = self.regions[c]
        codes = self.codes[c]
        self.count[c] += 1
        step = self.count[c]
        specs = [SatelliteSpec(code=k, delay=0.0, doppler=250.0 * (k % 8) - 1000.0)
                 for k in codes[:size]]
        sats = [Satellite(spec.code, code_rate(spec.doppler) + 0x40 * step) for spec in specs]
        cells = [cell for s, spec in enumerate(specs)
                 for cell in search_cells(self.rng, s, spec, first + s, 1)]
        return Descriptor(epoch=self.epoch, span=1, nc=1, sats=sats, cells=cells,
                          threshold=40)


@cocotb.test()
async def fairness_many_satellite_jobs(dut):
    # Three contexts of 16-satellite jobs need 48 cells, and the engine has 32, so the three
    # run 10-satellite jobs on 10 cells each beside a one-satellite context.
    started = time.monotonic()
    env = Env(dut, "contexts/fairness many satellites", stall=HOST_STALL,
              latency=HOST_LATENCY)
    await env.start()
    epoch = 800
    regions = {0: (0, 10), 1: (10, 10), 2: (20, 10), 3: (30, 2)}
    codes = {c: list(range(10 * c, 10 * c + 10)) for c in range(3)}
    codes[3] = [30]
    weights = {c: 1 for c in regions}
    await captured(env, "contexts/many satellites scene", epoch, 2, [])
    for code in range(31):
        await env.load_code(code, env.np_rng.integers(0, 2, 1023))
    for c, region in regions.items():
        await env.setup_context(c, region=region, window=(epoch, 2), dring_log2=4,
                                rring_log2=4)
    await env.write(rm.IRQ_ENABLE, IRQ_RECORDS | IRQ_ERRORS)
    await fairness_run(env, "10-satellite jobs in three contexts beside one satellite",
                       weights, ManySatelliteJobs(env.rng, regions, codes, epoch))
    wall_time(dut, started)
    dut._log.info(f"simulated {env.mem.cycle:,} cycles")
    env.finish()


@cocotb.test()
async def fairness_disable_and_drain(dut):
    started = time.monotonic()
    env = Env(dut, "contexts/fairness disable and drain", stall=HOST_STALL,
              latency=HOST_LATENCY)
    await env.start()
    epoch = 900
    milliseconds = STOPPED_JOB_BLOCKS
    regions = {c: (8 * c, 8) for c in range(4)}
    weights = {0: 2, 1: 1, 2: 1, 3: 1}
    disabled, drained = 2, 3
    text = "context 2 disabled and context 3 draining"
    specs = [SatelliteSpec(code=20 + k, delay=150.0 + 333.0 * k, doppler=1000.0 * k - 1500.0,
                           amplitude=0.35) for k in range(4)]
    await captured(env, "contexts/fairness disable scene", epoch, milliseconds, specs)
    for c, region in regions.items():
        await env.setup_context(c, region=region, window=(epoch, milliseconds), dring_log2=4,
                                rring_log2=4, weight=weights[c])
    await env.write(rm.IRQ_ENABLE, IRQ_RECORDS | IRQ_ERRORS)

    def jobs(c):
        if c in (disabled, drained):
            return search_job(env.rng, specs, regions[c], epoch, milliseconds, sats=(1, 2),
                              cells=(STOPPED_JOB_CELLS, STOPPED_JOB_CELLS),
                              blocks=(STOPPED_JOB_BLOCKS, STOPPED_JOB_BLOCKS))
        return search_job(env.rng, specs, regions[c], epoch, milliseconds, sats=(1, 2),
                          cells=(2, 2), blocks=(2, 2))
    contexts = list(regions)
    monitor = env.watch_launches()
    host = HostRings(env, contexts, jobs)
    await host.start()
    since = host.doorbell + WARM_SLOTS * SLOT

    # stop fetching in two contexts inside the first window
    await host.serve(since + STOP_SLOT * SLOT)
    stopped = env.mem.cycle
    await env.enable(disabled, False)
    await env.drain(drained)
    before = [launch for launch in monitor.launches if launch.cycle < stopped]
    settled = {}
    for c in (disabled, drained):
        settled[c] = await env.settle_work(c, stopped, wait=0 if settled else 4 * SLOT)
    for c, (fetched, blocks) in settled.items():
        dut._log.info(f"{text}: context {c} had {fetched} descriptors fetched and "
                      f"{blocks - monitor.blocks(c, before)} of their {blocks} blocks left "
                      "when it stopped fetching")

    def ended():
        return all(monitor.blocks(c) >= settled[c][1] for c in settled)
    await host.serve(stopped + 256 * SLOT, ended)
    if not ended():
        env.fail(f"{text}: accepted blocks still not launched 256 slots after the stop")
    await host.serve(max(env.mem.cycle + 24 * SLOT, since + (FRAME + WINDOW_EXTRA) * SLOT))
    await host.sweep()
    judge_windows(env, text, monitor.since(host.doorbell), weights, since)

    # every fetched job of the stopped contexts has its record
    for c, (fetched, _) in settled.items():
        if host.taken[c] != fetched:
            env.fail(f"{text}: context {c} has {host.taken[c]} records for {fetched} "
                     "fetched descriptors")
    wall_time(dut, started)
    dut._log.info(f"simulated {env.mem.cycle:,} cycles")
    env.finish()
