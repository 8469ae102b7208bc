import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import cocotb
from cocotb.simtime import get_sim_time

import regmap as rm
from brq_model import Cell, Descriptor, Satellite, words
from env import SLOT, Env, job_cycles
from launches import KIND_BLOCK, KIND_FILL, LaunchMonitor
from scenes import SatelliteSpec, doppler_cells, fcw_of, make_scene
from test_aborts import LAUNCH_TO_RECORD, PortLog, record_range
from test_spans import ReadRefusal, failed_record


def wall_time(env, started):
    env.dut._log.info(f"wall time {time.monotonic() - started:.1f} s, "
                      f"{env.mem.cycle - env.reset_cycle} cycles after reset")


def log_cycle(log):
    """The port log's count for the current edge, whether or not the log has sampled it yet."""
    if log.period is None:
        return log.cycle
    return log.counted + (get_sim_time() - log.sampled_at) // log.period


def cause_name(record):
    return words.CAUSE_NAMES.get(words.decode_record(record)["cause"])


# LAST LAUNCH AGAINST AN ABORT

LAUNCH_EPOCH = 60
LAUNCH_PHASE = 40           # doorbell cycle within the slot grid
LAUNCH_GAP = 64
LAUNCH_CODES = {0: 5, 1: 6, 2: 7}
LAUNCH_DOPPLERS = {5: 750.0, 6: -1250.0, 7: 250.0}

# Offsets of the abort write from the launch of the watched job's block, in cycles. The
# kill reaches the scheduler a few cycles after the write, so the window starts early.
OWN_OFFSETS = range(-14, 5)
OTHER_OFFSETS = range(-10, 7)


def launch_jobs(iteration):
    """A one-block job in context 0 and jobs of two and four blocks in contexts 1 and 2. The
    block counts differ, so that the three jobs have different exponents."""
    jobs = {}
    for c, code in LAUNCH_CODES.items():
        desc = Descriptor(epoch=LAUNCH_EPOCH, span=1, nc=1 << c, sats=[Satellite(code)],
                          cells=doppler_cells(0, 4 * c, LAUNCH_DOPPLERS[code], 1, 500.0),
                          threshold=40)
        desc.jobid = 0x1A000000 | c << 16 | iteration
        jobs[c] = desc
    return jobs


class LaunchSweep:
    def __init__(self, env, log, monitor):
        self.env = env
        self.log = log
        self.monitor = monitor
        self.records = {}

    def block_launches(self, c, since):
        return [launch for launch in self.monitor.launches
                if launch.kind == KIND_BLOCK and launch.ctx == c and launch.cycle >= since]

    async def run(self, iteration, abort_ctx=None, abort_at=None, lead=0):
        """One round of the three jobs, rung at the same slot phase every time. Returns the
        block launches of each context and the abort write, in cycles from the doorbell, and
        the outcome of every job."""
        env, log = self.env, self.log
        start = log.cycle
        jobs = launch_jobs(iteration)
        indices = {c: env.post(c, desc) for c, desc in jobs.items()}
        ring_at = log.release + LAUNCH_PHASE
        while ring_at < start + LAUNCH_GAP:
            ring_at += SLOT
        await log.until(ring_at)
        for c in jobs:
            await env.ring(c)

        accepted = None
        if abort_ctx is not None:
            env.expect_aborted(abort_ctx, indices[abort_ctx])
            await log.until(ring_at + abort_at - lead)
            await env.abort(abort_ctx)
            aborts = log.aborts(abort_ctx, after=start)
            accepted = aborts[0] - ring_at if aborts else None

        limit = sum(job_cycles(desc) for desc in jobs.values())
        outcome = {}
        for c in jobs:
            await env.wait_records(c, 1, limit)
        await env.cycles(SLOT)
        for c in jobs:
            record = await env.take_record(c)
            self.records[c] = record
            status = words.decode_record(record)["status"]
            outcome[c] = {words.DONE: "completed", words.ABORTED: "aborted"}.get(status, status)
            env.check_record(c, record)
            bursts = log.writes(*record_range(env, c), after=start)
            if len(bursts) != 1:
                env.fail(f"round {iteration} context {c}: {len(bursts)} record bursts, "
                         "expected one")

            # An aborted job whose block was launched must wait for that block to pass the
            # chain, so its record cannot come earlier than this.
            launched = self.block_launches(c, start)
            if status == words.ABORTED and launched and bursts:
                delay = bursts[0][0] - launched[-1].cycle
                if delay < LAUNCH_TO_RECORD:
                    env.fail(f"round {iteration} context {c}: aborted record {delay} cycles "
                             "after the launch of its block, before the block can have "
                             f"passed the chain ({LAUNCH_TO_RECORD} cycles)")
        launches = {c: [launch.cycle - ring_at for launch in self.block_launches(c, start)]
                    for c in jobs}
        return launches, accepted, outcome


async def last_launch_sweep(dut, name, abort_ctx, offsets):
    started = time.monotonic()
    env = Env(dut, name, latency=(2, 2))
    await env.start()
    log = PortLog(dut)
    monitor = LaunchMonitor(dut, lambda: log_cycle(log))
    monitor.start()
    specs = [SatelliteSpec(code=code, delay=300.0 + 400.0 * k, doppler=LAUNCH_DOPPLERS[code],
                           amplitude=0.4) for k, code in enumerate(LAUNCH_CODES.values())]
    scene = make_scene("hazards/last launch scene", 4, specs)
    await env.capture(LAUNCH_EPOCH, scene.beats, count=4)
    for code in LAUNCH_CODES.values():
        await env.load_code(code, scene.chips[code])
    for c in LAUNCH_CODES:
        await env.setup_context(c, region=(4 * c, 4), window=(LAUNCH_EPOCH, 4))
    sweep = LaunchSweep(env, log, monitor)

    # The first round fills the spectra, and the second is the reference of every later one.
    await sweep.run(0)
    reference, _, outcome = await sweep.run(1)
    if any(result != "completed" for result in outcome.values()) or not reference[0]:
        env.fail(f"reference round: {outcome}, launches {reference}")
        env.finish()
    exponents = {c: words.decode_record(record)["aexp"] for c, record in sweep.records.items()}
    dut._log.info(f"reference launches from the doorbell by context: {reference}, job "
                  f"exponents {exponents}")
    watched = reference[0][0]

    lead = 1
    seen = {}
    for iteration, offset in enumerate(offsets, 2):
        launches, accepted, outcome = await sweep.run(iteration, abort_ctx, watched + offset,
                                                      lead)
        if accepted is None:
            env.fail(f"offset {offset}: no abort write seen")
            continue
        lead += accepted - watched - offset
        actual = accepted - watched
        seen[actual] = bool(launches[0])
        dut._log.info(f"abort of context {abort_ctx} at {actual:+d} from the launch of "
                      f"context 0: launches {launches}, {outcome}")
        if env.failures:
            break

    missing = [offset for offset in offsets if offset not in seen]
    if missing:
        env.fail(f"offsets {missing} not swept")
    launched = sorted(offset for offset, value in seen.items() if value)
    dropped = sorted(offset for offset, value in seen.items() if not value)
    dut._log.info(f"context 0's block launched with the abort at {launched}, and not at "
                  f"{dropped}")
    if abort_ctx == 0 and (not launched or not dropped):
        env.fail("the aborts did not fall on both sides of the launch, so the case did not run")
    last = len(offsets) + 2
    _, _, outcome = await sweep.run(last)
    if any(result != "completed" for result in outcome.values()):
        env.fail(f"round after the sweep: {outcome}")
    wall_time(env, started)
    env.finish()


# Context 0's one-block job is aborted around the launch of its block, and every record of
# the three contexts is checked against the model.
@cocotb.test()
async def abort_at_last_launch(dut):
    await last_launch_sweep(dut, "hazards/abort at last launch", 0, OWN_OFFSETS)


# Context 1 is aborted around the launch of context 0's one-block job, which must complete
# as in the model.
@cocotb.test()
async def other_abort_at_last_launch(dut):
    await last_launch_sweep(dut, "hazards/other abort at last launch", 1, OTHER_OFFSETS)


# VALIDATION BACK TO BACK

CAUSE_EPOCH = 30
CAUSE_CODES = (3, 4)
MISSING_CODE = 17


def one_block(c, code, cell, **changes):
    fields = dict(epoch=CAUSE_EPOCH, span=1, nc=1, sats=[Satellite(code)],
                  cells=[Cell(0, cell, fcw_of(500.0))], threshold=40)
    fields.update(changes)
    return Descriptor(**fields)


def cause_cases(c, code):
    """Accepted one-block jobs between faulty descriptors, so that a fault follows a good
    descriptor and a good one follows a fault."""
    first = 8 * c
    return [
        ("accepted", one_block(c, code, first), words.NONE),
        ("code not loaded", one_block(c, MISSING_CODE, first + 1), words.CODE),
        ("accepted after CODE", one_block(c, code, first + 2), words.NONE),
        ("span past window", one_block(c, code, first + 3, span=4, nc=2), words.WINDOW),
        ("region", one_block(c, code, first + 9), words.REGION),
        ("accepted after REGION", one_block(c, code, first + 4), words.NONE),
        ("span zero", one_block(c, code, first + 5, span=0), words.COUNT),
        ("cell twice", one_block(c, code, first, cells=[Cell(0, first), Cell(0, first)]),
         words.ORDER),
        ("accepted after ORDER", one_block(c, code, first + 6), words.NONE),
        ("not captured", one_block(c, code, first + 7, epoch=CAUSE_EPOCH + 4), words.CAPTURE),
    ]


# Two contexts post faulty and good descriptors alternately, so that validations of both
# contexts follow each other as fast as the fetches allow. Every record carries the cause of
# its own descriptor.
@cocotb.test()
async def causes_back_to_back(dut):
    started = time.monotonic()
    env = Env(dut, "hazards/causes back to back", latency=(1, 1))
    await env.start()
    specs = [SatelliteSpec(code=code, delay=500.0 + 700.0 * k, doppler=500.0, amplitude=0.4)
             for k, code in enumerate(CAUSE_CODES)]
    scene = make_scene("hazards/causes scene", 4, specs)
    await env.capture(CAUSE_EPOCH, scene.beats, count=4)
    for code in CAUSE_CODES:
        await env.load_code(code, scene.chips[code])

    cases = {}
    for c, code in enumerate(CAUSE_CODES):
        await env.setup_context(c, region=(8 * c, 8), window=(CAUSE_EPOCH, 6), dring_log2=4,
                                rring_log2=4)
        cases[c] = cause_cases(c, code)
        for text, desc, cause in cases[c]:
            index = env.post(c, desc)
            expected = words.decode_record(env.posted[c][index][1])["cause"]
            if expected != cause:
                env.fail(f"model gives cause {words.CAUSE_NAMES.get(expected)} for '{text}', "
                         f"the case expects {words.CAUSE_NAMES[cause]}")
    for c in cases:
        await env.ring(c)

    limit = sum(job_cycles(desc) for c in cases for _, desc, _ in cases[c])
    for c in cases:
        await env.wait_records(c, len(cases[c]), limit)
        for text, desc, cause in cases[c]:
            record = await env.take_record(c)
            if words.decode_record(record)["cause"] != cause:
                env.fail(f"context {c} '{text}': cause {cause_name(record)}, expected "
                         f"{words.CAUSE_NAMES[cause]}")
            env.check_record(c, record)
    fetches = sorted((cycle, c) for c in cases for cycle in env.fetch_cycles(c))
    gaps = [b[0] - a[0] for a, b in zip(fetches, fetches[1:]) if a[1] != b[1]]
    dut._log.info(f"{len(fetches)} descriptor fetches, {len(gaps)} changes of context, "
                  f"{min(gaps, default=None)} to {max(gaps, default=None)} cycles apart")
    if not gaps:
        env.fail("the fetches of the two contexts did not interleave, so the case did not run")
    await env.expect_read(rm.ctx(0, rm.CTX_STATUS), 0, rm.CTXST_ERROR | rm.CTXST_BUSY)
    await env.expect_read(rm.ctx(1, rm.CTX_STATUS), 0, rm.CTXST_ERROR | rm.CTXST_BUSY)
    wall_time(env, started)
    env.finish()


# FAILED SPAN ON A SHARED SPECTRUM

SHARED_EPOCH = 500
SHARED_MS = 4
SHARED_CODES = (5, 6)
FAILING, SHARING = 1, 3


def shared_specs():
    return [SatelliteSpec(code=5, delay=300.25, doppler=700.0, amplitude=0.4),
            SatelliteSpec(code=6, delay=1400.5, doppler=-900.0, amplitude=0.4)]


def on_code_six(first_cell, nc, cells=1, epoch=SHARED_EPOCH):
    return Descriptor(epoch=epoch, span=1, nc=nc, sats=[Satellite(6)],
                      cells=doppler_cells(0, first_cell, -900.0, cells, 250.0), threshold=40)


def fills_since(monitor, cycle):
    return [launch for launch in monitor.launches if launch.kind == KIND_FILL
            and launch.cycle >= cycle]


# The failing job's satellite 1 uses the spectrum of code 6, which the other context's job and
# the failing context's next job hold as well. A descriptor rejected for a missing code lies
# right ahead of the failing one. The ring read of satellite 1's first or last block is
# refused, so the failure meets either the satellite's held entry or its satellite end.
@cocotb.test()
@cocotb.parametrize(block=["first", "last"])
async def failed_span_on_shared_spectrum(dut, block):
    started = time.monotonic()
    env = Env(dut, f"hazards/failed span on shared spectrum {block}")
    await env.start()
    scene = make_scene("hazards/shared spectrum scene", SHARED_MS, shared_specs())
    await env.capture(SHARED_EPOCH, scene.beats, count=SHARED_MS)
    for code in SHARED_CODES:
        await env.load_code(code, scene.chips[code])
    await env.setup_context(FAILING, region=(0, 8), window=(SHARED_EPOCH, SHARED_MS))
    await env.setup_context(SHARING, region=(16, 8), window=(SHARED_EPOCH, SHARED_MS))

    rejected = Descriptor(epoch=SHARED_EPOCH, span=1, nc=1, sats=[Satellite(MISSING_CODE)],
                          cells=[Cell(0, 4)], threshold=40)
    failing_job = Descriptor(epoch=SHARED_EPOCH, span=1, nc=3, sats=[Satellite(5), Satellite(6)],
                             cells=[Cell(0, 0, fcw_of(700.0)), Cell(1, 1, fcw_of(-900.0))],
                             threshold=40)
    next_job = on_code_six(2, 2, cells=2, epoch=SHARED_EPOCH + 1)
    sharing_job = on_code_six(16, 3, cells=2)

    monitor = LaunchMonitor(dut, lambda: env.mem.cycle)
    monitor.start()
    field = "cfirst" if block == "first" else "clast"
    refusal = ReadRefusal(dut, env, monitor,
                          lambda tag: tag["ctx"] == FAILING and tag["sat"] == 1 and tag[field],
                          (SHARED_EPOCH + 100) & 0xFFFF)
    refusal.start()

    start = env.mem.cycle
    indices = [env.post(FAILING, desc) for desc in (rejected, failing_job, next_job)]
    env.posted[FAILING][indices[1]] = (failing_job, failed_record(failing_job, indices[1]), None,
                                       None)
    sharing_index = env.post(SHARING, sharing_job)
    await env.ring(FAILING)
    await env.ring(SHARING)

    limit = sum(job_cycles(desc) for desc in (failing_job, next_job, sharing_job))
    seen = await env.collect(FAILING, len(indices), limit)
    if seen != indices:
        env.fail(f"context {FAILING}: records for {seen}, expected {indices}")
    seen = await env.collect(SHARING, 1, limit)
    if seen != [sharing_index]:
        env.fail(f"context {SHARING}: records for {seen}, expected {[sharing_index]}")
    if refusal.victim is None or refusal.errors != 1:
        env.fail(f"{refusal.errors} refused reads for the failing job, expected one, so the "
                 "case did not run")
    shared_after = [launch for launch in monitor.launches if launch.kind == KIND_BLOCK
                    and launch.ctx == SHARING and refusal.refused_at is not None
                    and launch.cycle > refusal.refused_at]
    if not shared_after:
        env.fail("the other context's job had no block left after the refusal, so the case "
                 "did not run")
    first_fills = fills_since(monitor, start)
    dut._log.info(f"refusal of satellite 1's {block} block at cycle {refusal.refused_at}, "
                  f"{len(first_fills)} fills")
    if len(first_fills) != len(SHARED_CODES):
        env.fail(f"{len(first_fills)} fill slots for the two spectra of the first jobs")

    # Both spectra stay cached, so later jobs of either context take no fill and no job waits.
    start = env.mem.cycle
    later = {FAILING: [on_code_six(5, 2, cells=3)],
             SHARING: [Descriptor(epoch=SHARED_EPOCH + 2, span=2, nc=1,
                                  sats=[Satellite(5), Satellite(6)],
                                  cells=[Cell(0, 18, fcw_of(700.0)), Cell(1, 19, fcw_of(-900.0))],
                                  threshold=40)]}
    later_indices = {c: [env.post(c, desc) for desc in descs] for c, descs in later.items()}
    for c in later:
        await env.ring(c)
    for c, descs in later.items():
        seen = await env.collect(c, len(descs), sum(job_cycles(desc) for desc in descs))
        if seen != later_indices[c]:
            env.fail(f"context {c}: later records for {seen}, expected {later_indices[c]}")
    fills = fills_since(monitor, start)
    if fills:
        env.fail(f"{len(fills)} fill slots for spectra that were cached")

    # No job names code 6 any more, so its reload goes ahead and the next job fills again.
    await env.load_code(6, scene.chips[6])
    start = env.mem.cycle
    await env.run_jobs(SHARING, [on_code_six(20, 1)])
    fills = fills_since(monitor, start)
    if len(fills) != 1:
        env.fail(f"{len(fills)} fill slots after the reload of code 6, expected one")
    wall_time(env, started)
    env.finish()
