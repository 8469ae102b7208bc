import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import cocotb

import regmap as rm
from brq_model import Cell, Descriptor, Satellite
from brq_model.sched_model import launch_windows, quotas, shares
from env import (HOST_LATENCY, HOST_STALL, IRQ_ERRORS, IRQ_RECORDS, SLOT, WARM_SLOTS,
                 WINDOW_EXTRA, Env, HostRings, backlog_by_slot)
from launches import KIND_BLOCK, KIND_FILL, KIND_IDLE
from scenes import SatelliteSpec, code_rate, fcw_of, make_scene, search_job

# SEARCH RATE
CYCLES_PER_MS = 600_000
SLOT_LIMIT = CYCLES_PER_MS / SLOT
RATE_TARGET = 1000.0

EPOCH0 = 2000
DRING_LOG2 = 4
RRING_LOG2 = 4

POOL = [SatelliteSpec(code=k, delay=97.0 + 251.5 * k, doppler=-3000.0 + 750.0 * k,
                      amplitude=0.25 + 0.02 * k) for k in range(8)]


def derivation():
    return ("A cell-ms is one cell correlated over 1 ms of signal, and a block slot of a 1 ms "
            f"span is exactly one. A millisecond of signal time is {CYCLES_PER_MS:,} cycles at "
            f"600 MHz, which holds {CYCLES_PER_MS:,} / {SLOT} = {SLOT_LIMIT:.3f} slots, the "
            "slot limit in cell-ms per ms.")


def host_env(dut, name):
    return Env(dut, name, stall=HOST_STALL, latency=HOST_LATENCY)


def wall_time(env, started):
    env.dut._log.info(f"simulated {env.mem.cycle:,} cycles ({env.mem.cycle / SLOT:.0f} slots) "
                      f"in {time.monotonic() - started:.1f} s")


async def prepare(env, name, milliseconds, specs, chips=None):
    scene = make_scene(name, milliseconds, specs)
    await env.capture(EPOCH0, scene.beats, count=milliseconds)
    for code, code_chips in sorted({**(chips or {}), **scene.chips}.items()):
        await env.load_code(code, code_chips)
    await env.write(rm.IRQ_ENABLE, IRQ_RECORDS | IRQ_ERRORS)


async def setup_contexts(env, regions, weights, milliseconds):
    for c, region in regions.items():
        await env.setup_context(c, region=region, window=(EPOCH0, milliseconds),
                                dring_log2=DRING_LOG2, rring_log2=RRING_LOG2, weight=weights[c])


# JOB MIXES

class SearchMix:
    """Production searches: several satellites with a few Doppler cells each, some
    one-block confirmations, and now and then a satellite at a new code rate."""

    def __init__(self, rng, regions, milliseconds, one_block=1 / 6, fresh=0.2, max_nc=5,
                 max_cells=4):
        self.rng = rng
        self.regions = regions
        self.milliseconds = milliseconds
        self.one_block = one_block
        self.fresh = fresh
        self.max_nc = max_nc
        self.max_cells = max_cells
        self.fresh_rates = 0
        self.jobs = []

    def __call__(self, c):
        first, size = self.regions[c]
        rng = self.rng
        if size == 1 or rng.random() < self.one_block:
            desc = search_job(rng, POOL, (first, 1), EPOCH0, self.milliseconds, blocks=(1, 1))
            desc.fresh = False
        else:
            desc = search_job(rng, POOL, self.regions[c], EPOCH0, self.milliseconds,
                              sats=(2, 4), cells=(2, self.max_cells), blocks=(2, self.max_nc))
            desc.fresh = rng.random() < self.fresh
            if desc.fresh:
                self.fresh_rates += 1
                desc.sats[rng.randrange(len(desc.sats))].rate += 0x40 * self.fresh_rates
        self.jobs.append(desc)
        return desc

    def describe(self):
        jobs = self.jobs
        if not jobs:
            return "no jobs"
        single = sum(1 for d in jobs if len(d.cells) * d.nc == 1)
        fresh = sum(1 for d in jobs if getattr(d, "fresh", False))
        mean = lambda values: sum(values) / len(values)
        return (f"{len(jobs)} jobs posted, {100 * single / len(jobs):.0f} % of one block, "
                f"{mean([len(d.sats) for d in jobs]):.2f} satellites, "
                f"{mean([len(d.cells) for d in jobs]):.2f} cells and "
                f"{mean([len(d.cells) * d.nc for d in jobs]):.2f} blocks per job, "
                f"{100 * fresh / len(jobs):.0f} % with a new rate word")


class MixedJobs:
    """Searches of 1 to 4 satellites on 1 to 4 cells with 1 to 3 blocks per cell."""

    def __init__(self, rng, regions, milliseconds, sats=(1, 4), cells=(1, 4), blocks=(1, 3)):
        self.rng = rng
        self.regions = regions
        self.milliseconds = milliseconds
        self.limits = dict(sats=sats, cells=cells, blocks=blocks)

    def __call__(self, c):
        return search_job(self.rng, POOL, self.regions[c], EPOCH0, self.milliseconds,
                          **self.limits)


class OneBlockJobs:
    """One satellite on one cell for one block, the cell stepping through the region."""

    def __init__(self, regions, codes):
        self.regions = regions
        self.codes = codes
        self.count = {c: 0 for c in regions}

    def __call__(self, c):
        first, size = self.regions[c]
        spec = POOL[self.codes[c]]
        cell = Cell(0, first + self.count[c] % size, fcw_of(spec.doppler))
        self.count[c] += 1
        return Descriptor(epoch=EPOCH0, span=1, nc=1,
                          sats=[Satellite(spec.code, code_rate(spec.doppler))], cells=[cell],
                          threshold=40)


# RATE FROM THE LAUNCH PORT

def launch_figure(launches):
    slots = len(launches)
    blocks = sum(1 for launch in launches if launch.kind == KIND_BLOCK)
    fills = sum(1 for launch in launches if launch.kind == KIND_FILL)
    idle = sum(1 for launch in launches if launch.kind == KIND_IDLE)
    per_context = {}
    for launch in launches:
        if launch.kind == KIND_BLOCK:
            per_context[launch.ctx] = per_context.get(launch.ctx, 0) + 1
    return dict(slots=slots, blocks=blocks, fills=fills, idle=idle, per_context=per_context,
                rate=blocks / slots * SLOT_LIMIT if slots else 0.0)


def report_rate(env, text, figure, mix):
    log = env.dut._log.info
    slots = max(figure["slots"], 1)
    log(f"{text}: {derivation()}")
    log(f"{text}: job mix: {mix}")
    log(f"{text}: {figure['rate']:.1f} cell-ms per ms over {figure['slots']} slots, "
        f"block slots {100 * figure['blocks'] / slots:.1f} %, fill share "
        f"{figure['fills']} / {figure['slots']} = {100 * figure['fills'] / slots:.1f} %, idle "
        f"{100 * figure['idle'] / slots:.1f} %")
    log(f"{text}: block slots per context "
        + ", ".join(f"{c}: {n}" for c, n in sorted(figure["per_context"].items())))
    if figure["slots"] == 0:
        env.fail(f"{text}: no slot launched in the measured interval")
    elif figure["rate"] < RATE_TARGET:
        env.fail(f"{text}: {figure['rate']:.1f} cell-ms per ms, target {RATE_TARGET:.0f}")


async def search_run(env, name, regions, weights, mix, milliseconds, warm_slots, measure_slots):
    await prepare(env, name + " scene", milliseconds, POOL)
    await setup_contexts(env, regions, weights, milliseconds)
    monitor = env.watch_launches()
    host = HostRings(env, list(regions), mix)
    await host.start()
    warm_up = host.doorbell + warm_slots * SLOT
    end = warm_up + measure_slots * SLOT
    await host.serve(end)
    launches = [launch for launch in monitor.since(warm_up) if launch.cycle < end]
    await host.sweep()
    return launch_figure(launches)


# SEARCH RATE TESTS

@cocotb.test()
async def search_rate_one_ms(dut):
    started = time.monotonic()
    env = host_env(dut, "throughput/search rate")
    await env.start()
    regions = {c: (4 * c, 4) for c in range(rm.NCTX)}
    weights = {c: 1 for c in regions}
    mix = SearchMix(env.rng, regions, 8)
    figure = await search_run(env, "throughput/search rate", regions, weights, mix, 8, 32, 160)
    report_rate(env, "mixed searches, 8 contexts", figure, mix.describe())
    wall_time(env, started)
    env.finish()


@cocotb.test()
async def search_rate_one_block_jobs(dut):
    started = time.monotonic()
    env = host_env(dut, "throughput/one block jobs")
    await env.start()
    regions = {c: (4 * c, 4) for c in range(rm.NCTX)}
    weights = {c: 1 for c in regions}
    mix = SearchMix(env.rng, regions, 4, one_block=1.0, fresh=0.0)
    figure = await search_run(env, "throughput/one block jobs", regions, weights, mix, 4, 24,
                              120)
    report_rate(env, "one-block single-satellite jobs, 8 contexts", figure, mix.describe())
    wall_time(env, started)
    env.finish()


@cocotb.test()
async def search_rate_two_contexts_three_to_one(dut):
    started = time.monotonic()
    env = Env(dut, "throughput/two contexts")
    await env.start()
    regions = {0: (0, 16), 1: (16, 16)}
    weights = {0: 3, 1: 1}
    mix = SearchMix(env.rng, regions, 8, max_cells=8)
    figure = await search_run(env, "throughput/two contexts", regions, weights, mix, 8, 40, 160)
    report_rate(env, "mixed searches, 2 contexts at weights 3:1", figure, mix.describe())
    heavy, light = figure["per_context"].get(0, 0), figure["per_context"].get(1, 0)
    dut._log.info(f"weights 3:1 took block slots {heavy}:{light} "
                  f"({heavy / light if light else float('inf'):.2f})")
    wall_time(env, started)
    env.finish()


# FAIRNESS
# The failure gives the worst deviation of any counted window, because a listed failure is
# bounded by that figure.
START_UP_EXTRA = 63        # windows from each of the first 64 slots

# One build runs several starts, each after a reset with its own scene, ring addresses,
# doorbell phase against the slot grid and first doorbell. Every context is rung at once, so
# all are backlogged before the first decision, and each start begins three contexts further
# on, so that the heaviest and lightest contexts of eight each have the first read once.
START_PHASES = (0, 85, 171, 256, 341, 427)
START_RING_STEP = 0x1200
START_RING_STRIDE = 3


def judge_worst(env, text, launches, weights, since):
    log = env.dut._log.info
    owners = [launch.owner for launch in launches]
    report = launch_windows(owners, backlog_by_slot(env, launches, weights, since), weights)
    quota, share = quotas(weights), shares(weights)
    for c in sorted(weights):
        log(f"{text}: context {c} weight {weights[c]}, share {share[c]:.2f}, quota {quota[c]}, "
            f"block and fill slots per window {report.low.get(c, '-')} to "
            f"{report.high.get(c, '-')}, worst deviation {report.deviation[c]:.2f}")
    idle = sum(1 for owner in owners if owner is None)
    fills = sum(1 for launch in launches if launch.kind == KIND_FILL)
    log(f"{text}: {len(launches)} slots ({idle} idle, {fills} fills), {report.counted} windows "
        f"counted, {report.excluded} excluded with a context not backlogged, "
        f"{report.off_quota} context counts off the quota, worst deviation "
        f"{report.worst:.2f} slots")

    gaps = env.launches.gaps(launches)
    if gaps:
        env.fail(f"{text}: launches not one slot apart: {gaps[:4]}")
    if report.counted == 0:
        env.fail(f"{text}: no 256-slot window with every context backlogged")
    if report.outside:
        start, c, count = max(report.outside, key=lambda item: abs(item[2] - share[item[1]]))
        env.fail(f"{text}: worst window {report.worst:.2f} slots from the share, "
                 f"{len(report.outside)} context counts more than one slot off (context {c} "
                 f"with {count} slots against {share[c]:.2f} in the window from slot {start})")
    return report


async def windows_run(env, text, weights, jobs, warm_slots=WARM_SLOTS, extra=WINDOW_EXTRA,
                      first_busy=False, ring_order=None):
    monitor = env.watch_launches()
    host = HostRings(env, list(weights), jobs)
    await host.start(ring_order)
    since = host.doorbell + warm_slots * SLOT
    await host.serve(since + (256 + extra + (4 if first_busy else 0)) * SLOT)
    await host.sweep()
    launches = monitor.since(host.doorbell)
    if first_busy:
        while launches and launches[0].kind == KIND_IDLE:
            launches.pop(0)
        launches = launches[:256 + extra]
    return judge_worst(env, text, launches, weights, since)


@cocotb.test()
async def fairness_two_contexts_three_to_one(dut):
    started = time.monotonic()
    env = host_env(dut, "throughput/fairness 3:1")
    await env.start()
    regions = {0: (0, 16), 1: (16, 16)}
    weights = {0: 3, 1: 1}
    await prepare(env, "throughput/fairness 3:1 scene", 2, POOL[:2])
    await setup_contexts(env, regions, weights, 2)
    await windows_run(env, "one-block jobs at 3:1", weights, OneBlockJobs(regions, {0: 0, 1: 1}))
    wall_time(env, started)
    env.finish()


@cocotb.test()
async def fairness_two_contexts_thirty_two_to_one(dut):
    started = time.monotonic()
    env = host_env(dut, "throughput/fairness 32:1")
    await env.start()
    regions = {0: (0, 16), 1: (16, 16)}
    weights = {0: 32, 1: 1}
    await prepare(env, "throughput/fairness 32:1 scene", 2, POOL[:2])
    await setup_contexts(env, regions, weights, 2)
    await windows_run(env, "one-block jobs at 32:1", weights,
                      OneBlockJobs(regions, {0: 0, 1: 1}))
    wall_time(env, started)
    env.finish()


# The lighter context is rung first, so its first descriptor is fetched first and it takes
# the first decisions alone while the heavier one waits for its own descriptor.
@cocotb.test()
async def fairness_light_context_first(dut):
    started = time.monotonic()
    env = host_env(dut, "throughput/fairness light first")
    await env.start()
    regions = {0: (0, 16), 1: (16, 16)}
    weights = {0: 1, 1: 10}
    await prepare(env, "throughput/fairness light first scene", 2, POOL[:2])
    await setup_contexts(env, regions, weights, 2)
    await windows_run(env, "one-block jobs at 1:10", weights,
                      OneBlockJobs(regions, {0: 0, 1: 1}))
    wall_time(env, started)
    env.finish()


@cocotb.test()
async def fairness_windows(dut):
    started = time.monotonic()
    env = host_env(dut, "throughput/fairness")
    await env.start()
    milliseconds = 8
    regions = {c: (4 * c, 4) for c in range(rm.NCTX)}
    weights = {c: env.rng.randint(1, 32) for c in regions}
    await prepare(env, "throughput/fairness scene", milliseconds, POOL)
    await setup_contexts(env, regions, weights, milliseconds)
    await windows_run(env, "mixed jobs, 8 contexts, random weights", weights,
                      MixedJobs(env.rng, regions, milliseconds))
    wall_time(env, started)
    env.finish()


# Descriptors are posted before the doorbell and the windows are counted from the first busy
# slot, so the windows that begin while a start-up win is repaid are included.
async def start_up_runs(env, text, weights):
    regions = {c: (4 * c, 4) for c in weights}
    codes = {c: c for c in weights}
    for start, phase in enumerate(START_PHASES):
        if start:
            await env.reset()
        env.ring_offset = START_RING_STEP * start
        await prepare(env, f"{env.name} scene {start}", 2, POOL)
        await setup_contexts(env, regions, weights, 2)
        await env.to_slot_phase(phase)
        members = sorted(weights)
        first = START_RING_STRIDE * start % len(members)
        order = members[first:] + members[:first]
        await windows_run(env, f"{text}, start {start}", weights, OneBlockJobs(regions, codes),
                          warm_slots=0, extra=START_UP_EXTRA, first_busy=True, ring_order=order)


@cocotb.test()
async def fairness_start_up(dut):
    started = time.monotonic()
    env = host_env(dut, "throughput/fairness start-up")
    await env.start()
    weights = dict(enumerate([13, 3, 8, 8, 2, 8, 32, 1]))
    await start_up_runs(env, "one-block jobs from the start, 8 contexts", weights)
    wall_time(env, started)
    env.finish()


@cocotb.test()
async def fairness_start_up_five_contexts(dut):
    started = time.monotonic()
    env = host_env(dut, "throughput/fairness start-up five")
    await env.start()
    weights = dict(zip(range(2, 7), [13, 16, 21, 13, 13]))
    await start_up_runs(env, "one-block jobs from the start, contexts 2 to 6", weights)
    wall_time(env, started)
    env.finish()
