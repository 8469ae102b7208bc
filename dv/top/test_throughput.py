import cmath
import math
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import cocotb

import regmap as rm
from brq_model import Cell, Descriptor, Satellite, words
from brq_model.sched_model import FRAME, quotas
from env import SLOT, Env
from scenes import SatelliteSpec, fcw_of, make_scene

# SEARCH RATE
CYCLES_PER_MS = 600_000
SLOT_LIMIT = CYCLES_PER_MS / SLOT
RATE_TARGET = 1000.0
CELL_SPACING = 500.0        # Hz, for 1 ms coherent spans
NOMINAL_RATE = 0x7FE00000
L1_HZ = 1575.42e6

EPOCH0 = 2000
POSTED_AHEAD = 4
DRING_LOG2 = 3
RRING_LOG2 = 4
IRQ_RECORDS = 0xFF << rm.IRQ_RECORD
IRQ_ERRORS = 0xFF << rm.IRQ_ERROR

POOL = [SatelliteSpec(code=k, delay=97.0 + 251.5 * k, doppler=-3000.0 + 750.0 * k,
                      amplitude=0.25 + 0.02 * k) for k in range(8)]


def derivation():
    return ("A cell-ms is one cell correlated over 1 ms of signal, and a block slot of a 1 ms "
            f"span is exactly one. A millisecond of signal time is {CYCLES_PER_MS:,} cycles at "
            f"600 MHz, which holds {CYCLES_PER_MS:,} / {SLOT} = {SLOT_LIMIT:.3f} slots, the "
            "slot limit in cell-ms per ms.")


def wall_time(dut, started):
    dut._log.info(f"wall time {time.monotonic() - started:.1f} s")


def standard_rate(spec):
    """Code rate word that follows the satellite's Doppler."""
    return int(round(NOMINAL_RATE * (1.0 + spec.doppler / L1_HZ)))


def drift_of(hertz):
    return int(round(-2048.0 * hertz / L1_HZ * 4096))


def cell_ms(desc):
    return len(desc.cells) * desc.nc * desc.span


async def prepare(env, name, milliseconds, specs):
    scene = make_scene(name, milliseconds, specs)
    await env.capture(EPOCH0, scene.beats, count=milliseconds)
    for code, chips in scene.chips.items():
        await env.load_code(code, chips)
    await env.write(rm.IRQ_ENABLE, IRQ_RECORDS | IRQ_ERRORS)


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

    def _epoch(self, nc):
        return EPOCH0 + self.rng.randint(0, self.milliseconds - nc)

    def _cells(self, sat_index, spec, first, count):
        centre = spec.doppler + self.rng.uniform(-200.0, 200.0)
        cells = []
        for k in range(count):
            hertz = centre + (k - count // 2) * CELL_SPACING
            cells.append(Cell(sat_index, first + k, fcw_of(hertz), drift_of(hertz)))
        return cells

    def __call__(self, c):
        first, size = self.regions[c]
        rng = self.rng
        if size == 1 or rng.random() < self.one_block:
            spec = rng.choice(POOL)
            return Descriptor(epoch=self._epoch(1), span=1, nc=1,
                              sats=[Satellite(spec.code, standard_rate(spec))],
                              cells=self._cells(0, spec, first, 1), threshold=40)

        ncell = rng.randint(2, min(self.max_cells, size))
        nsat = rng.randint(2, min(4, ncell))
        counts = [1] * nsat
        for _ in range(ncell - nsat):
            counts[rng.randrange(nsat)] += 1
        specs = rng.sample(POOL, nsat)
        sats = [Satellite(spec.code, standard_rate(spec)) for spec in specs]
        fresh = rng.random() < self.fresh
        if fresh:
            self.fresh_rates += 1
            sats[rng.randrange(nsat)].rate += 0x40 * self.fresh_rates
        cells, next_cell = [], first
        for sat_index, (spec, count) in enumerate(zip(specs, counts)):
            cells += self._cells(sat_index, spec, next_cell, count)
            next_cell += count
        nc = rng.randint(2, self.max_nc)
        desc = Descriptor(epoch=self._epoch(nc), span=1, nc=nc, sats=sats, cells=cells,
                          threshold=40)
        desc.fresh = fresh
        return desc


class CycleMix:
    """Jobs of one satellite per context: a one-block job to take the fill, then block
    counts that repeat a fixed cycle."""

    def __init__(self, rng, regions, cycles, milliseconds):
        self.rng = rng
        self.regions = regions
        self.cycles = cycles
        self.milliseconds = milliseconds
        self.count = {c: 0 for c in regions}

    def blocks(self, c, job):
        return 1 if job == 0 else self.cycles[c][(job - 1) % len(self.cycles[c])]

    def __call__(self, c):
        blocks = self.blocks(c, self.count[c])
        self.count[c] += 1
        first, size = self.regions[c]
        ncell = max(d for d in range(1, size + 1) if blocks % d == 0
                    and blocks // d <= self.milliseconds)
        nc = blocks // ncell
        spec = POOL[c]
        cells = [Cell(0, first + k, fcw_of(spec.doppler + (k - ncell // 2) * CELL_SPACING))
                 for k in range(ncell)]
        return Descriptor(epoch=EPOCH0 + self.rng.randint(0, self.milliseconds - nc), span=1,
                          nc=nc, sats=[Satellite(spec.code, standard_rate(spec))], cells=cells,
                          threshold=40)


# HOST

class Backlog:
    """Keeps every descriptor ring topped up as records arrive, and checks each record."""

    def __init__(self, env, contexts, jobs, ahead=POSTED_AHEAD):
        self.env = env
        self.contexts = contexts
        self.jobs = jobs
        self.ahead = ahead
        self.outstanding = {c: 0 for c in contexts}
        self.taken = {c: 0 for c in contexts}
        self.done = {c: [] for c in contexts}      # (record cycle, descriptor)
        self.doorbell = None

    def _top_up(self, c):
        while self.outstanding[c] < self.ahead:
            self.env.post(c, self.jobs(c))
            self.outstanding[c] += 1

    async def start(self):
        for c in self.contexts:
            self._top_up(c)
        self.doorbell = self.env.mem.cycle
        for c in self.contexts:
            await self.env.ring(c)

    async def _take(self, c):
        env = self.env
        head = await env.read(rm.ctx(c, rm.RRING_HEAD))
        for _ in range((head - env.host_tail[c]) & 0xFFFF):
            record = await env.take_record(c)
            index = words.decode_record(record)["index"]
            desc = env.posted[c][index][0] if index in env.posted[c] else None
            env.check_record(c, record)
            cycles = env.record_cycles(c)
            if self.taken[c] < len(cycles) and desc is not None:
                self.done[c].append((cycles[self.taken[c]], desc))
            self.taken[c] += 1
            self.outstanding[c] -= 1
        self._top_up(c)
        await env.ring(c)

    async def serve(self, until, finished=None):
        """Serve records until the cycle bound or until finished() holds."""
        env = self.env
        while env.mem.cycle < until and not (finished and finished()):
            if env.dut.irq.value != 1:
                await env.cycles(16)
                continue
            status = await env.read(rm.IRQ_STATUS)
            if status & IRQ_ERRORS:
                env.fail(f"error interrupt, IRQ_STATUS {status:#x}")
                return
            await env.write(rm.IRQ_STATUS, status & IRQ_RECORDS)
            for c in self.contexts:
                if status >> (rm.IRQ_RECORD + c) & 1:
                    await self._take(c)

    async def sweep(self):
        for c in self.contexts:
            await self._take(c)


# RATE FROM RECORDS

def measure_rate(env, backlog, warm_up, min_slots):
    """Cell-ms per ms summed over the contexts, each from its own first and last record
    after the warm-up.

    Between two record writes of one context exactly the cell-ms of the jobs in between
    were launched, and the record follows the job's last block by a fixed latency, so the
    rate of each context is exact over its own span. The sum holds while every context
    keeps a steady share, which is the case with all of them backlogged.
    """
    figure = dict(rate=0.0, fills=0.0, contexts={})
    for c in backlog.contexts:
        done = [(t, d) for t, d in backlog.done[c] if t >= warm_up]
        span = done[-1][0] - done[0][0] if len(done) >= 2 else 0
        if span < min_slots * SLOT:
            env.fail(f"context {c}: {len(done)} records after the warm-up over {span / SLOT:.0f} "
                     f"slots, at least {min_slots} slots needed for a steady figure")
            return None
        work = sum(cell_ms(d) for _, d in done[1:])
        fresh = sum(1 for _, d in done[1:] if getattr(d, "fresh", False))
        rate = work / (span / CYCLES_PER_MS)
        figure["rate"] += rate
        figure["fills"] += fresh / (span / SLOT)
        figure["contexts"][c] = (rate, len(done) - 1, span / SLOT)
    figure["utilization"] = figure["rate"] / SLOT_LIMIT
    return figure


def report_rate(env, text, figure):
    log = env.dut._log.info
    log(f"{text}: {derivation()}")
    log(f"{text}: {figure['rate']:.1f} cell-ms per ms, block slots "
        f"{100 * figure['utilization']:.1f} % of the slot limit, new rate words about "
        f"{100 * figure['fills']:.1f} % of the slots as fills")
    log(f"{text}: per context cell-ms per ms (jobs, slots) "
        + ", ".join(f"{c}: {rate:.1f} ({jobs}, {slots:.0f})"
                    for c, (rate, jobs, slots) in figure["contexts"].items()))
    if figure["rate"] < RATE_TARGET:
        env.fail(f"{text}: {figure['rate']:.1f} cell-ms per ms, target {RATE_TARGET:.0f}")


async def search_run(env, name, regions, weights, mix, milliseconds, warm_slots, window_slots):
    await prepare(env, name + " scene", milliseconds, POOL)
    for c, region in regions.items():
        await env.setup_context(c, region=region, window=(EPOCH0, milliseconds),
                                dring_log2=DRING_LOG2, rring_log2=RRING_LOG2, weight=weights[c])
    backlog = Backlog(env, list(regions), mix)
    await backlog.start()
    warm_up = backlog.doorbell + warm_slots * SLOT
    await backlog.serve(warm_up + window_slots * SLOT)
    await backlog.sweep()
    return measure_rate(env, backlog, warm_up, window_slots // 3)


# SEARCH RATE TESTS

@cocotb.test()
async def search_rate_one_ms(dut):
    started = time.monotonic()
    env = Env(dut, "throughput/search rate")
    await env.start()
    regions = {c: (4 * c, 4) for c in range(rm.NCTX)}
    weights = {c: 1 for c in regions}
    mix = SearchMix(env.rng, regions, 8)
    figure = await search_run(env, "throughput/search rate", regions, weights, mix, 8, 40, 320)
    if figure:
        report_rate(env, "mixed searches, 8 contexts", figure)
    wall_time(dut, started)
    env.finish()


@cocotb.test()
async def search_rate_one_block_jobs(dut):
    started = time.monotonic()
    env = Env(dut, "throughput/one block jobs")
    await env.start()
    regions = {c: (4 * c, 4) for c in range(rm.NCTX)}
    weights = {c: 1 for c in regions}
    mix = SearchMix(env.rng, regions, 4, one_block=1.0, fresh=0.0)
    figure = await search_run(env, "throughput/one block jobs", regions, weights, mix, 4, 24, 120)
    if figure:
        report_rate(env, "one-block single-satellite jobs, 8 contexts", figure)
    wall_time(dut, started)
    env.finish()


@cocotb.test()
async def search_rate_two_contexts_three_to_one(dut):
    started = time.monotonic()
    env = Env(dut, "throughput/two contexts")
    await env.start()
    regions = {0: (0, 16), 1: (16, 16)}
    weights = {0: 3, 1: 1}
    mix = SearchMix(env.rng, regions, 8, max_cells=8)
    figure = await search_run(env, "throughput/two contexts", regions, weights, mix, 8, 40, 240)
    if figure:
        report_rate(env, "mixed searches, 2 contexts at weights 3:1", figure)
        heavy, light = figure["contexts"][0][0], figure["contexts"][1][0]
        dut._log.info(f"weights 3:1 took cell-ms per ms {heavy:.1f}:{light:.1f} "
                      f"({heavy / light if light else float('inf'):.2f})")
    wall_time(dut, started)
    env.finish()


# FAIRNESS

def split_quota(quota, largest=8):
    """Block counts of a job cycle that sums to the quota, each at most largest, in two
    jobs at least so that light contexts end jobs twice a frame."""
    parts = min(quota, max(2, math.ceil(quota / largest)))
    return [quota // parts + (k < quota % parts) for k in range(parts)]


def slot_positions(cycles, origin):
    """Slot index of each record write, with the phase that the records share in the slot."""
    angles = [cmath.exp(2j * math.pi * ((t - origin) % SLOT) / SLOT) for t in cycles]
    phase = (cmath.phase(sum(angles)) / (2 * math.pi) * SLOT) % SLOT
    spread = [((t - origin - phase + SLOT / 2) % SLOT) - SLOT / 2 for t in cycles]
    positions = [round((t - origin - phase) / SLOT) for t in cycles]
    return positions, phase, max(spread) - min(spread)


def grant_bounds(ends, t):
    """Least and most grants by the end of slot t, from exact counts at the job ends."""
    for (s0, g0), (s1, g1) in zip(ends, ends[1:]):
        if t == s0:
            return g0, g0
        if s0 < t < s1:
            return max(g0, g1 - (s1 - t)), min(g1 - 1, g0 + (t - s0))
    if t == ends[-1][0]:
        return ends[-1][1], ends[-1][1]
    raise ValueError(f"slot {t} outside the job ends")


def window_counts(ends):
    """(first slot, least, most) of every 256-slot window between the first and last job end."""
    out = []
    for w in range(ends[0][0] + 1, ends[-1][0] - FRAME + 2):
        low_before, high_before = grant_bounds(ends, w - 1)
        low_after, high_after = grant_bounds(ends, w + FRAME - 1)
        out.append((w, low_after - high_before, high_after - low_before))
    return out


@cocotb.test()
async def fairness_windows(dut):
    started = time.monotonic()
    env = Env(dut, "throughput/fairness")
    await env.start()
    milliseconds = 12
    regions = {c: (4 * c, 4) for c in range(rm.NCTX)}
    weights = {c: env.rng.randint(1, 32) for c in regions}
    quota = quotas(weights)
    total = sum(weights.values())
    share = {c: FRAME * w / total for c, w in weights.items()}
    cycles = {c: split_quota(quota[c]) for c in regions}
    dut._log.info("weights " + ", ".join(f"{c}: {w}" for c, w in weights.items())
                  + "; quotas " + ", ".join(f"{c}: {q}" for c, q in quota.items()))
    dut._log.info("job cycles in blocks " + ", ".join(f"{c}: {v}" for c, v in cycles.items()))

    # Each context has its own code and rate, so its first job takes exactly one fill
    # slot and every later slot is a block. Grants are counted from the first job end on.
    await prepare(env, "throughput/fairness scene", milliseconds, POOL)
    for c, region in regions.items():
        await env.setup_context(c, region=region, window=(EPOCH0, milliseconds),
                                dring_log2=DRING_LOG2, rring_log2=RRING_LOG2, weight=weights[c])
    backlog = Backlog(env, list(regions), CycleMix(env.rng, regions, cycles, milliseconds))
    await backlog.start()

    # run until every context has two job ends a full window apart
    def covered():
        return (env.mem.cycle >= backlog.doorbell + 360 * SLOT
                and all(len(d) >= 2 and d[-1][0] - d[0][0] >= (FRAME - 0.5) * SLOT
                        for d in backlog.done.values()))
    await backlog.serve(backlog.doorbell + 720 * SLOT, covered)
    await backlog.sweep()

    worst_sure, worst_possible, worst_exact = 0.0, 0.0, 0.0
    windows = exact = off_quota = failing = width = 0
    frames = []
    for c in regions:
        done = backlog.done[c]
        if len(done) < 2:
            env.fail(f"context {c}: {len(done)} records, no window to check")
            continue
        positions, phase, spread = slot_positions([t for t, _ in done], env.reset_cycle)
        if spread >= SLOT / 2:
            env.fail(f"context {c}: record writes spread over {spread:.0f} cycles of the slot, "
                     "so job ends cannot be placed in slots")
            continue
        if len(set(positions)) != len(positions):
            env.fail(f"context {c}: two job ends in one slot: {positions}")
            continue
        ends, granted = [], 1
        for position, (_, desc) in zip(positions, done):
            granted += len(desc.cells) * desc.nc
            ends.append((position, granted))
        crowded = [(a, b) for a, b in zip(ends, ends[1:]) if b[1] - a[1] > b[0] - a[0]]
        if crowded:
            env.fail(f"context {c}: more blocks than slots between job ends {crowded[:3]}")
            continue

        # slots taken by each quota's worth of grants
        period = len(cycles[c])
        gaps = [b[0] - a[0] for a, b in zip(ends, ends[period:])]
        frames += gaps

        allowed = range(math.ceil(share[c] - 1), math.floor(share[c] + 1) + 1)
        counts = window_counts(ends)
        sure = [min(abs(x - share[c]) for x in range(low, high + 1)) for _, low, high in counts]
        possible = [max(abs(low - share[c]), abs(high - share[c])) for _, low, high in counts]
        exact_counts = [low for _, low, high in counts if low == high]
        outside = [(w, low, high) for w, low, high in counts
                   if not any(low <= x <= high for x in allowed)]
        windows += len(counts)
        exact += len(exact_counts)
        off_quota += sum(1 for x in exact_counts if x != quota[c])
        failing += len(outside)
        width += sum(high - low for _, low, high in counts)
        worst_sure = max([worst_sure] + sure)
        worst_possible = max([worst_possible] + possible)
        worst_exact = max([worst_exact] + [abs(x - share[c]) for x in exact_counts])
        dut._log.info(
            f"context {c}: weight {weights[c]}, share {share[c]:.2f}, quota {quota[c]}, "
            f"{len(ends)} job ends over {ends[-1][0] - ends[0][0]} slots (phase {phase:.0f}, "
            f"spread {spread:.0f} cycles), a quota of grants took {sorted(set(gaps))} slots, "
            f"{len(counts)} windows ({len(exact_counts)} exact, {len(outside)} outside the "
            f"share by more than one), counts from "
            f"{min((low for _, low, _ in counts), default=0)} to "
            f"{max((high for _, _, high in counts), default=0)}")
        if not counts:
            env.fail(f"context {c}: job ends cover {ends[-1][0] - ends[0][0]} slots, "
                     "no whole window")
        if outside:
            w, low, high = outside[0]
            env.fail(f"context {c}: {len(outside)} windows outside the share by more than one "
                     f"slot, the first from slot {w} with {low} to {high} slots against a share "
                     f"of {share[c]:.2f}")

    ends = sorted((t, c) for c in regions for t, _ in backlog.done[c])
    positions, phase, spread = slot_positions([t for t, _ in ends], env.reset_cycle)
    dut._log.info(f"job ends by slot and context (phase {phase:.0f}, spread {spread:.0f} "
                  "cycles): " + " ".join(f"{p}:{c}" for p, (_, c) in zip(positions, ends)))
    if frames:
        mean = sum(frames) / len(frames)
        dut._log.info(f"a quota of grants took {mean:.1f} slots on average against {FRAME}, so "
                      f"{100 * (1 - FRAME / mean):.1f} % of the slots went to no context")
    dut._log.info(f"{windows} windows, {exact} of them with an exact count ({off_quota} off the "
                  f"quota), count bounds {width / max(windows, 1):.1f} slots wide on average, "
                  f"{failing} surely outside the share by more than one slot")
    in_exact = f"{worst_exact:.2f} in the exact windows, " if exact else ""
    dut._log.info(f"worst deviation from the weighted share: {in_exact}at least "
                  f"{worst_sure:.2f} and at most {worst_possible:.2f} over every window")
    wall_time(dut, started)
    env.finish()
