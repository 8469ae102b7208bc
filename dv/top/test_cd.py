import math
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import cocotb
import pytest
from cocotb.handle import HierarchyObject
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import brq_cd_float as reference
import brq_rf
import regmap as rm
from axi_memory import SLVERR
from brq_model import Cell, Descriptor, Satellite, cd, words
from brq_model.sched_model import FRAME, grant_span, launch_windows, quotas, shares
from env import (HOST_LATENCY, HOST_STALL, IRQ_ERRORS, IRQ_RECORDS, RESULT_FILL,
                 SLOT, WARM_SLOTS, WINDOW_EXTRA, Env, HostRings, job_blocks, job_cycles,
                 marks_every_ms)
from launches import KIND_BLOCK, KIND_FILL, KIND_IDLE, KIND_NAMES, KIND_SCAN
from scenes import SatelliteSpec, make_scene

# HOST MEMORY OF CD JOBS
# A collective block of 16 satellites is longer than the 1 KB spacing of the ordinary result
# blocks, so CD jobs get their own result and geometry areas.
CD_RESULTS = 0x0050_0000
GEOMETRY_TABLES = 0x0060_0000
HOST_AREAS = 32         # per context, one for each slot of the largest descriptor ring
COLLECTIVE_WORDS = 32

# GRIDS
SAMPLES_PER_RHO = 10.0 / (299792458.0 / 2.048e6)
SCAN_GRID = cd.CdParams(ntop=8, thlog=4, nrho=8, rstep=24, bstep=1, nbias=24, frstep=6, frn=2,
                        ftstep=16, ftn=2, fbstep=4, fbn=2)
RATE_GRID = cd.CdParams(ntop=8, thlog=4, nrho=16, rstep=8, bstep=7, nbias=64, frstep=2, frn=1,
                        ftstep=16, ftn=1, fbstep=8, fbn=1)
SHORT_GRID = cd.CdParams(ntop=2, thlog=0, nrho=1, rstep=1, bstep=1, nbias=2, frn=0, ftn=0, fbn=0)
RATE_TARGET = 3.0

# BOUNDS
# The last slot of an aborted job starts within 1,024 cycles of the write, and eight slots
# cover the chain behind it and the record write.
ABORT_BOUND = 1024 + 8 * SLOT
CHAIN_TO_RECORD_SLOTS = 8
HELD_FOREVER = 1 << 40


def wall_time(dut, started):
    dut._log.info(f"wall time {time.monotonic() - started:.1f} s")


# STIMULUS

def sky_phases(name, count):
    rng = brq_rf.rng_of(f"cd-top/{name}/phases")
    return [float(rng.uniform(0.0, 2048.0)) for _ in range(count)]


def geometry_toward(name, phases, truth, weights=None, sky=None):
    """Geometry words that put each satellite's true phase at the candidate truth."""
    rng = brq_rf.rng_of(f"cd-top/{name}/geometry")
    theta, rho, bias = truth
    angle = 2.0 * math.pi * theta / cd.THETA_STEPS
    out = []
    for number, phase in enumerate(phases):
        azimuth = rng.uniform(0.0, 2.0 * math.pi)
        elevation = math.radians(rng.uniform(5.0, 80.0))
        if sky and number in sky:
            azimuth, elevation = sky[number]
        horizontal = -math.cos(elevation) * SAMPLES_PER_RHO
        hn = int(round(horizontal * math.cos(azimuth) * 2**14))
        he = int(round(horizontal * math.sin(azimuth) * 2**14))
        offset = rho * (hn * math.cos(angle) + he * math.sin(angle)) / 2**14 + bias / 8.0
        tauref = int(round(((phase - offset) % 2048.0) * 2**13)) % (1 << 24)
        weight = 16 if weights is None else weights[number]
        out.append(cd.Geometry(tauref=tauref, hn=hn, he=he, wgt=weight).word())
    return out


def truth_in(name, params):
    rng = brq_rf.rng_of(f"cd-top/{name}/truth")
    theta = int(rng.integers(0, cd.THETA_STEPS))
    rho = int(rng.integers(params.rstep, (params.nrho - 2) * params.rstep))
    bias = int(rng.integers(16, 8 * params.bstep * (params.nbias - 3)))
    return theta, rho, bias


def sky_specs(codes, phases, strong=2, amplitudes=(0.3, 0.08)):
    return [SatelliteSpec(code=code, delay=phase, doppler=0.0,
                          amplitude=amplitudes[0] if number < strong else amplitudes[1])
            for number, (code, phase) in enumerate(zip(codes, phases))]


def cd_job(epoch, codes, first_cell, params, nc=2, span=1, threshold=40):
    return Descriptor(epoch=epoch, span=span, nc=nc, sats=[Satellite(code) for code in codes],
                      cells=[Cell(k, first_cell + k) for k in range(len(codes))],
                      threshold=threshold, cd=True, cd_words=params.words())


def plain_job(epoch, code, first_cell, cells=2, nc=2, span=1):
    return Descriptor(epoch=epoch, span=span, nc=nc, sats=[Satellite(code)],
                      cells=[Cell(0, first_cell + k) for k in range(cells)], threshold=40)


async def captured(env, name, epoch, milliseconds, specs):
    scene = make_scene(name, milliseconds, specs)
    await env.capture(epoch, scene.beats, count=milliseconds)
    for code, chips in scene.chips.items():
        await env.load_code(code, chips)
    return scene


# POSTING AND CHECKING CD JOBS

def cd_result_address(c, index):
    return CD_RESULTS + 0x800 * (HOST_AREAS * c + index % HOST_AREAS)


def geometry_table(c, index):
    return GEOMETRY_TABLES + 0x100 * (HOST_AREAS * c + index % HOST_AREAS)


def result_length(desc):
    return 8 * desc.nsat + COLLECTIVE_WORDS + desc.nsat


def params_of(desc):
    return cd.CdParams.from_words(desc.cd_words)


def slots_of(desc):
    if not desc.cd:
        return job_blocks(desc)
    return job_blocks(desc) + cd.scan_slots(params_of(desc), desc.nsat)


def cd_job_cycles(desc, sharing=1):
    return sharing * (job_cycles(desc) + (slots_of(desc) + 8) * SLOT)


def post_cd(env, c, desc, geometry, low_bits=0):
    """Post a CD job with its geometry table; the model is given the same table."""
    index = env.host_head[c] & 0xFFFF
    if desc.resaddr == 0:
        desc.resaddr = cd_result_address(c, index)
    if desc.jobid == 0:
        desc.jobid = 0xC0000000 | (c << 24) | index
    table = geometry_table(c, index)
    params = params_of(desc)
    params.geoaddr = table | low_bits
    desc.cd_words = params.words()
    env.mem.write_words(table, geometry)
    size = 1 << env.ring_log2[c][0]
    env.mem.write_words(env.dring_base(c) + 512 * (index % size), desc.words())
    env.mem.fill(desc.resaddr, result_length(desc), RESULT_FILL)
    record, result, detail = env.model.outcome(c, desc.words(), index, geometry=geometry)
    env.posted[c][index] = (desc, record, result, detail)
    env.blocks_of[c][index] = slots_of(desc) if result is not None else 0
    env.host_head[c] += 1
    env.model.pins[c] = True
    return index


def expect_failed(env, c, index, cause):
    desc = env.posted[c][index][0]
    record = words.record_words(desc.jobid, words.FAILED, cause, False, desc.nsat, 0, index)
    env.posted[c][index] = (desc, record, None, None)


def candidate_text(pair):
    word0, word1 = pair
    if not word0 >> 63:
        return "empty" if word0 == 0 and word1 == 0 else f"invalid {word0:#x} {word1:#x}"
    return (f"M {word0 & 0xFFFFF} t {(word0 >> 20) & 0x3FF} "
            f"rho {words.signed((word0 >> 32) & 0xFFFFFF, 24)} "
            f"b {words.signed(word1 & 0xFFFF, 16)}")


def collective_word_name(position):
    if position < 16:
        return f"fine rank {position // 2} word {position % 2}"
    if position < COLLECTIVE_WORDS:
        return f"coarse rank {(position - 16) // 2} word {position % 2}"
    return f"satellite {position - COLLECTIVE_WORDS}"


def collective_of(env, desc):
    return env.mem.read_words(desc.resaddr + 64 * desc.nsat, COLLECTIVE_WORDS + desc.nsat)


def compare_collective(env, text, seen, wanted):
    wrong = [p for p, (got, want) in enumerate(zip(seen, wanted)) if got != want]
    for position in wrong[:6]:
        got, want = seen[position], wanted[position]
        detail = ""
        if position < COLLECTIVE_WORDS:
            first = position - position % 2
            detail = (f" ({candidate_text(seen[first:first + 2])}, expected "
                      f"{candidate_text(wanted[first:first + 2])})")
        env.fail(f"{text} {collective_word_name(position)}: {got:#018x}, expected "
                 f"{want:#018x}{detail}")
    if len(wrong) > 6:
        env.fail(f"{text}: {len(wrong)} collective words differ in all")
    return not wrong


def check_cd_record(env, c, record):
    """Compare a record and the whole result block of a CD job with the model."""
    fields = words.decode_record(record)
    index = fields["index"]
    if index not in env.posted[c] or not env.posted[c][index][0].cd:
        return env.check_record(c, record)
    desc, expected, result, _ = env.posted[c].pop(index)
    if not env.posted[c] and not env.enabled[c]:
        env.model.pins[c] = False
    status = words.decode_record(expected)["status"]
    mask = ~(1 << 40) if status == words.FAILED else ~0
    if (record[0] & mask, record[1]) != (expected[0] & mask, expected[1]):
        env.fail(f"context {c} job {index}: record {fields}, expected "
                 f"{words.decode_record(expected)}")
    peaks = 8 * desc.nsat
    end = desc.resaddr + 8 * result_length(desc)
    if status == words.DONE:
        seen = env.mem.read_words(desc.resaddr, peaks)
        env.compare_result(c, index, desc, seen, result[:peaks])
        collective = collective_of(env, desc)
        if all(w == RESULT_FILL for w in collective):
            # Nothing later in a test can hold without the collective result, so stop here.
            env.fail(f"context {c} job {index}: no collective result behind the peaks at "
                     f"{desc.resaddr + 8 * peaks:#x}")
            env.finish()
        else:
            compare_collective(env, f"context {c} job {index}", collective, result[peaks:])
    else:
        # Peaks may be written ahead of the commit point, the collective result never.
        first = desc.resaddr if status == words.REJECTED else desc.resaddr + 8 * peaks
        if any(address < end and address + 8 * len(data) > first
               for _, address, data, _ in env.mem.write_log):
            env.fail(f"context {c} job {index}: result written from {first:#x} for a job "
                     f"that ended with status {status}")
    return index


async def collect_cd(env, c, count, limit):
    await env.wait_records(c, count, limit)
    pending = ((await env.read(rm.ctx(c, rm.RRING_HEAD))) - env.host_tail[c]) & 0xFFFF
    seen = [check_cd_record(env, c, await env.take_record(c)) for _ in range(min(pending, count))]

    # Every later check waits on these records, so a missing one ends the test here.
    if pending < count:
        env.finish()
    return seen


async def run_cd_jobs(env, c, jobs, sharing=1):
    """Post (descriptor, geometry) pairs, ring once and check every record."""
    indices = [post_cd(env, c, desc, geometry) for desc, geometry in jobs]
    await env.ring(c)
    limit = sum(cd_job_cycles(desc, sharing) for desc, _ in jobs)
    seen = []
    for _ in jobs:
        seen += await collect_cd(env, c, 1, limit)
    if seen != indices[:len(seen)]:
        env.fail(f"context {c}: records for {seen}, expected {indices}")
    return indices


async def both_states_serve(env, c, name, epoch, codes, first_cell, phases):
    """Two more CD jobs, so that each scan state of the context serves a job after the event."""
    jobs = []
    for number, params in enumerate((SCAN_GRID, SHORT_GRID)):
        job_name = f"{name} after {number}"
        truth = truth_in(job_name, params) if params is SCAN_GRID else (0, 0, 0)
        jobs.append((cd_job(epoch, codes, first_cell, params, nc=1),
                     geometry_toward(job_name, phases, truth)))
    await run_cd_jobs(env, c, jobs)


def geometry_reads(env, c, index):
    table = geometry_table(c, index)
    return [entry for entry in env.mem.read_log if table <= entry[1] < table + 0x80]


def model_collective(env, c, index):
    return env.posted[c][index][3].collective


class CdHost(HostRings):
    """Host rings whose job source may hand out (descriptor, geometry) pairs for CD jobs."""

    def _top_up(self, c):
        while self.outstanding[c] < self.ahead[c]:
            job = self.jobs(c)
            if isinstance(job, tuple):
                post_cd(self.env, c, *job)
            else:
                self.env.post(c, job)
            self.outstanding[c] += 1

    async def _take(self, c):
        env = self.env
        head = await env.read(rm.ctx(c, rm.RRING_HEAD))
        for _ in range((head - env.host_tail[c]) & 0xFFFF):
            check_cd_record(env, c, await env.take_record(c))
            self.taken[c] += 1
            self.outstanding[c] -= 1
        if env.enabled[c] and not env.draining[c]:
            self._top_up(c)
            await env.ring(c)


# BUILD UNDER TEST

def cd_parameter():
    """CD_BUILD of the top, or None where the simulator does not show parameters."""
    try:
        return int(cocotb.top.CD_BUILD.value) == 1
    except (AttributeError, TypeError, ValueError):
        return None


CD_PARAMETER = cd_parameter()
needs_cd_build = cocotb.skipif(CD_PARAMETER is False, reason="needs the CD build")
needs_base_build = cocotb.skipif(CD_PARAMETER is True, reason="needs the base build")


async def checked_env(dut, name, cd_build, **options):
    """Start an Env on the build a test needs. BUILD must agree with CD_BUILD."""
    env = Env(dut, name, **options)
    await env.start()
    build = await env.read(rm.BUILD)
    if CD_PARAMETER is not None and env.cd_build != CD_PARAMETER:
        env.fail(f"BUILD reads {build:#x} with CD_BUILD = {int(CD_PARAMETER)}")
        env.finish()
    if env.cd_build != cd_build:
        pytest.skip(f"BUILD reads {build:#x}, and this test needs the "
                    f"{'CD' if cd_build else 'base'} build")
    return env


async def cd_env(dut, name, **options):
    return await checked_env(dut, name, True, **options)


def scans(monitor, c, since=0, until=None):
    return [launch for launch in monitor.launches if launch.kind == KIND_SCAN and launch.ctx == c
            and launch.cycle >= since and (until is None or launch.cycle < until)]


async def wait_for_launch(env, monitor, test, limit, text, c=None):
    """Wait for the first launch that passes test. A missing one, or a record of context c
    before it, ends the test."""
    start = env.mem.cycle
    while True:
        found = [launch for launch in monitor.launches if test(launch)]
        if found:
            return found[0]
        if c is not None and env.record_cycles(c):
            env.fail(f"{text}: record of context {c} written first")
            env.finish()
        if env.mem.cycle - start > limit:
            env.fail(f"{text}: not launched within {limit} cycles")
            env.finish()
        await env.cycles(8)


# END TO END

@needs_cd_build
@cocotb.test()
async def cd_job_against_model_and_float(dut):
    started = time.monotonic()
    env = await cd_env(dut, "cd/end to end")
    epoch = 100
    codes = [3, 8, 14, 21, 27, 30]
    phases = sky_phases("end to end", len(codes))
    await captured(env, "cd/end to end scene", epoch, 2, sky_specs(codes, phases))
    await env.setup_context(0, region=(0, 8), window=(epoch, 2))
    monitor = env.watch_launches()

    truth = truth_in("end to end", SCAN_GRID)
    geometry = geometry_toward("end to end", phases, truth)
    desc = cd_job(epoch, codes, 1, SCAN_GRID)

    # GEOADDR bits 6:0 are not part of the address
    index = post_cd(env, 0, desc, geometry, low_bits=0x48)
    model = env.posted[0][index][3]
    await env.ring(0)
    await collect_cd(env, 0, 1, cd_job_cycles(desc))

    reads = geometry_reads(env, 0, index)
    if [(address, beats) for _, address, beats, _ in reads] != [(geometry_table(0, index), 6)]:
        env.fail(f"geometry reads {[(hex(a), n) for _, a, n, _ in reads]}, expected one burst "
                 f"of 6 beats at {geometry_table(0, index):#x}")
    launched = scans(monitor, 0)
    expected_slots = cd.scan_slots(SCAN_GRID, len(codes))
    if len(launched) != expected_slots:
        env.fail(f"{len(launched)} scan slots launched, expected {expected_slots}")

    # the engine's best fine candidate against the brute-force float search
    seen = collective_of(env, desc)
    best = seen[0:2]
    if best[0] >> 63:
        engine_best = ((best[0] >> 20) & 0x3FF, words.signed((best[0] >> 32) & 0xFFFFFF, 24),
                       words.signed(best[1] & 0xFFFF, 16))
        sats = [reference.Satellite.from_word(w, g) for w, g in zip(geometry, model.grids)]
        grid = reference.Grid.from_words(*SCAN_GRID.words())
        _, (float_best, _) = reference.search(sats, grid)
        agreed = reference.agrees(sats, grid, engine_best, float_best)
        gap = float(reference.metric(sats, *float_best) - reference.metric(sats, *engine_best))
        dut._log.info(f"truth {truth}, engine best {engine_best}, float best {float_best}, "
                      f"float metric gap {gap:.2f}, agreement {agreed}")
        if not agreed:
            env.fail(f"engine best {engine_best} does not agree with the float best {float_best} "
                     f"(float metric gap {gap:.2f})")
    else:
        env.fail("fine rank 0 holds no candidate")
    wall_time(dut, started)
    env.finish()


@needs_cd_build
@cocotb.test()
async def cd_phase_wraps(dut):
    started = time.monotonic()
    env = await cd_env(dut, "cd/phase wraps")
    epoch = 140
    codes = [5, 11, 17, 23, 29]
    truth = (0, 6 * SCAN_GRID.rstep, 8 * 12)

    # Satellite 0 faces away from the candidate at 20 degrees of elevation, so its phase
    # there is about 21 samples past its TAUREF, which lies about 15 samples below 2,048.
    phases = sky_phases("phase wraps", len(codes))
    phases[0] = 6.5
    sky = {0: (math.pi, math.radians(20.0))}
    geometry = geometry_toward("phase wraps", phases, truth, sky=sky)
    await captured(env, "cd/phase wraps scene", epoch, 2,
                   sky_specs(codes, phases, strong=len(codes), amplitudes=(0.25, 0.25)))
    await env.setup_context(3, region=(20, 8), window=(epoch, 2))
    desc = cd_job(epoch, codes, 22, SCAN_GRID)
    index = post_cd(env, 3, desc, geometry)

    collective = model_collective(env, 3, index)
    best = collective.fine[0]
    tables = [cd.Geometry.from_word(w) for w in geometry]
    unwrapped = [(g.tauref << 8) + best.rho * int(cd.projection(g.hn, g.he, best.theta))
                 + (best.bias << 18) for g in tables]
    wrapped = [k for k, value in enumerate(unwrapped) if not 0 <= value < 1 << 32]
    dut._log.info(f"best fine candidate t {best.theta} rho {best.rho} b {best.bias}, phase "
                  f"words of satellites {wrapped} wrap")
    if 0 not in wrapped:
        env.fail("satellite 0's phase does not wrap at the model's best candidate, so the case "
                 "did not run")
        env.finish()
    await env.ring(3)
    await collect_cd(env, 3, 1, cd_job_cycles(desc))
    wall_time(dut, started)
    env.finish()


# RATE

@needs_cd_build
@cocotb.test()
async def cd_rate_by_satellite_count(dut):
    started = time.monotonic()
    env = await cd_env(dut, "cd/rate")
    epoch = 1200
    codes = list(range(16))
    phases = sky_phases("rate", len(codes))
    await captured(env, "cd/rate scene", epoch, 1, sky_specs(codes, phases, strong=4))
    await env.setup_context(0, region=(0, 32), window=(epoch, 1))
    monitor = env.watch_launches()

    # one job at a time, so that every scan slot of the context belongs to it
    first_cell = 0
    for k in (2, 5, 9, 16):
        name = f"rate K {k}"
        geometry = geometry_toward(name, phases[:k], truth_in(name, RATE_GRID))
        desc = cd_job(epoch, codes[:k], first_cell, RATE_GRID, nc=1)
        first_cell += k
        since = env.mem.cycle
        post_cd(env, 0, desc, geometry)
        await env.ring(0)
        await collect_cd(env, 0, 1, cd_job_cycles(desc))

        launched = [launch for launch in monitor.since(since) if launch.ctx == 0
                    and launch.kind in (KIND_BLOCK, KIND_SCAN)]
        scanned = [launch for launch in launched if launch.kind == KIND_SCAN]
        cycles = SLOT * len(scanned)
        evaluations = cd.evaluations(RATE_GRID, k)
        rate = evaluations / cycles if cycles else 0.0
        wanted = cd.scan_slots(RATE_GRID, k)
        dut._log.info(f"K = {k:2d}: C = {cd.scan_cycles(RATE_GRID, k)}, {len(scanned)} scan "
                      f"slots (model {wanted}), {evaluations} evaluations in {cycles} cycles, "
                      f"{rate:.2f} per cycle")
        if len(scanned) != wanted:
            env.fail(f"K = {k}: {len(scanned)} scan slots, expected {wanted}")
        if rate < RATE_TARGET:
            env.fail(f"K = {k}: {rate:.2f} evaluations per cycle, target {RATE_TARGET}")

        # alone in the engine, the scan slots follow the last block slot by slot
        kinds = [launch.kind for launch in launched]
        cycles_seen = [launch.cycle for launch in launched]
        if kinds != [KIND_BLOCK] * job_blocks(desc) + [KIND_SCAN] * len(scanned) or any(
                b - a != SLOT for a, b in zip(cycles_seen[job_blocks(desc) - 1:],
                                              cycles_seen[job_blocks(desc):])):
            env.fail(f"K = {k}: the scan slots do not follow the last block directly: "
                     f"{[(launch.kind, launch.cycle - since) for launch in launched][:24]}")
        if not scanned:
            env.finish()
    wall_time(dut, started)
    env.finish()


# SEVERAL CD JOBS

def back_to_back_jobs(name, epoch, codes, phases, count):
    """CD jobs on two sets of four cells in turn, each with its own geometry and grid."""
    grids = [SCAN_GRID, cd.CdParams(ntop=5, thlog=3, nrho=8, rstep=24, bstep=2, nbias=12,
                                     frstep=8, frn=1, ftstep=24, ftn=1, fbstep=6, fbn=1),
             cd.CdParams(ntop=3, thlog=4, nrho=6, rstep=30, bstep=1, nbias=20, frstep=10,
                         frn=1, ftstep=16, ftn=2, fbstep=3, fbn=3)]
    jobs = []
    for number in range(count):
        params = grids[number % len(grids)]
        sats = slice(4 * (number % 2), 4 * (number % 2) + 4)
        job_name = f"{name} job {number}"
        geometry = geometry_toward(job_name, phases[sats], truth_in(job_name, params))
        jobs.append((cd_job(epoch, codes[sats], 8 + 4 * (number % 2), params), geometry))
    return jobs


async def back_to_back(dut, name, count):
    started = time.monotonic()
    env = await cd_env(dut, f"cd/{name}")
    epoch = 300
    codes = [1, 4, 9, 12, 16, 19, 25, 31]
    phases = sky_phases(name, len(codes))
    await captured(env, f"cd/{name} scene", epoch, 2, sky_specs(codes, phases, strong=3))
    await env.setup_context(2, region=(8, 8), window=(epoch, 2))
    monitor = env.watch_launches()
    jobs = back_to_back_jobs(name, epoch, codes, phases, count)
    indices = await run_cd_jobs(env, 2, jobs)
    for index, (desc, _) in zip(indices, jobs):
        reads = geometry_reads(env, 2, index)
        if len(reads) != 1:
            env.fail(f"job {index}: {len(reads)} geometry reads, expected one")

    # The next job's geometry read must overlap the job ahead, whose state is still held.
    records = env.record_cycles(2)
    for position, index in enumerate(indices[1:len(records) + 1]):
        reads = geometry_reads(env, 2, index)
        if reads and reads[0][0] > records[position]:
            env.fail(f"job {index}: geometry read {reads[0][0] - records[position]} cycles after "
                     f"the record of job {indices[position]}, so the case did not run")
    dut._log.info(f"{len(scans(monitor, 2))} scan slots for {count} jobs, model "
                  f"{sum(cd.scan_slots(params_of(d), d.nsat) for d, _ in jobs)}")
    wall_time(dut, started)
    env.finish()


@needs_cd_build
@cocotb.test()
async def two_cd_jobs_back_to_back(dut):
    await back_to_back(dut, "two back to back", 2)


@needs_cd_build
@cocotb.test()
async def three_cd_jobs_back_to_back(dut):
    await back_to_back(dut, "three back to back", 3)


@needs_cd_build
@cocotb.test()
async def cd_jobs_of_two_contexts(dut):
    started = time.monotonic()
    env = await cd_env(dut, "cd/two contexts")
    epoch = 400
    codes = [2, 6, 10, 13, 18, 22, 26, 28, 31]
    phases = sky_phases("two contexts", len(codes))
    await captured(env, "cd/two contexts scene", epoch, 2, sky_specs(codes, phases, strong=4))
    await env.setup_context(4, region=(0, 8), window=(epoch, 2))
    await env.setup_context(6, region=(16, 16), window=(epoch, 2))
    monitor = env.watch_launches()

    posted = {4: [], 6: []}
    for c, sats, first, count in ((4, slice(0, 4), 2, 2), (6, slice(3, 9), 20, 1)):
        for number in range(count):
            name = f"two contexts {c} {number}"
            geometry = geometry_toward(name, phases[sats], truth_in(name, SCAN_GRID))
            desc = cd_job(epoch, codes[sats], first, SCAN_GRID)
            posted[c].append(post_cd(env, c, desc, geometry))
    await env.ring(4)
    await env.ring(6)
    limit = sum(cd_job_cycles(env.posted[c][i][0], 2) for c in posted for i in posted[c])
    for c, indices in posted.items():
        seen = []
        for _ in indices:
            seen += await collect_cd(env, c, 1, limit)
        if seen != indices:
            env.fail(f"context {c}: records for {seen}, expected {indices}")

    # the scans of the two contexts interleave at the launch port
    order = [launch.ctx for launch in monitor.launches if launch.kind == KIND_SCAN]
    switches = sum(1 for a, b in zip(order, order[1:]) if a != b)
    dut._log.info(f"scan slots by context: {''.join(str(c) for c in order)}")
    if switches < 2:
        env.fail(f"the scan slots of the two contexts switch {switches} times, so the scans "
                 "did not interleave")
    wall_time(dut, started)
    env.finish()


# Three scan slots for K = 2 to 4: 8 bearings, 8 rho and 24 biases, and a 5 x 5 x 7 fine grid
LANE_GRID = cd.CdParams(ntop=8, thlog=3, nrho=8, rstep=24, bstep=1, nbias=24, frstep=6, frn=2,
                        ftstep=16, ftn=2, fbstep=4, fbn=3)


@needs_cd_build
@cocotb.test()
async def cd_first_cells_in_other_lanes(dut):
    started = time.monotonic()
    env = await cd_env(dut, "cd/other lanes")
    epoch = 600
    codes = [3, 5, 11, 17, 20, 23, 29, 30]
    phases = sky_phases("other lanes", len(codes))
    await captured(env, "cd/other lanes scene", epoch, 2, sky_specs(codes, phases, strong=4))
    await env.setup_context(2, region=(0, 8), window=(epoch, 2))
    await env.setup_context(5, region=(16, 16), window=(epoch, 2))
    monitor = env.watch_launches()

    # The jobs of both contexts take the same blocks, so that their scans run at once. The
    # first cells lie in lanes 1 and 0 of context 2 and 2 and 3 of context 5, so that every
    # change of context between scan slots changes the lane of c0. The satellites of a job
    # have weights far apart, so that a pair weighted with another satellite's weight moves
    # in its list.
    plan = ((2, slice(0, 2), 1), (2, slice(2, 6), 4), (5, slice(6, 8), 18), (5, slice(4, 8), 23))
    posted = {2: [], 5: []}
    for c, sats, first in plan:
        name = f"other lanes {c} {first}"
        count = len(codes[sats])
        geometry = geometry_toward(name, phases[sats], truth_in(name, LANE_GRID),
                                   weights=[16, 128, 40, 88][:count])
        desc = cd_job(epoch, codes[sats], first, LANE_GRID)
        posted[c].append(post_cd(env, c, desc, geometry))
    await env.ring(2)
    await env.ring(5)
    limit = sum(cd_job_cycles(env.posted[c][i][0], 2) for c in posted for i in posted[c])
    for c, indices in posted.items():
        seen = []
        for _ in indices:
            seen += await collect_cd(env, c, 1, limit)
        if seen != indices:
            env.fail(f"context {c}: records for {seen}, expected {indices}")

    # The case needs scan slots of the two contexts straight after each other.
    launched = [launch for launch in monitor.launches if launch.kind == KIND_SCAN]
    switches = sum(1 for a, b in zip(launched, launched[1:])
                   if a.ctx != b.ctx and b.cycle - a.cycle == SLOT)
    dut._log.info(f"scan slots by context: {''.join(str(l.ctx) for l in launched)}, "
                  f"{switches} changes of context from one slot to the next")
    if switches < 2:
        env.fail(f"{switches} changes of context between adjacent scan slots, so the case did "
                 "not run")
    wall_time(dut, started)
    env.finish()


# SCAN SLOT CHANGES AND KILLS AT CD

# 8 bearings, 8 rho and 24 biases, and a 5 x 5 x 7 fine grid: 3 scan slots at K = 2 to 4
SHARED_SCAN_GRID = cd.CdParams(ntop=8, thlog=3, nrho=8, rstep=24, bstep=1, nbias=24, frstep=6,
                               frn=2, ftstep=16, ftn=2, fbstep=4, fbn=3)
# 2 scan slots at K = 2
KILLED_JOB_GRID = cd.CdParams(ntop=8, thlog=3, nrho=8, rstep=24, bstep=1, nbias=16, frstep=6,
                              frn=2, ftstep=16, ftn=2, fbstep=4, fbn=2)
# 1 scan slot at K = 2
SWEPT_JOB_GRID = cd.CdParams(ntop=8, thlog=2, nrho=8, rstep=24, bstep=1, nbias=16, frstep=6,
                             frn=1, ftstep=16, ftn=1, fbstep=4, fbn=2)
TAG_SLAST = 66


def find_unit(dut, ports, unit):
    """The instance of the top with these ports, which may sit inside a generate block."""
    def scopes(handle, depth):
        for child in handle:
            if isinstance(child, HierarchyObject):
                yield child
                if depth:
                    yield from scopes(child, depth - 1)

    for scope in scopes(dut, 1):
        names = {child._name for child in scope}
        if ports <= names:
            return scope
    raise AttributeError(f"no instance of brq_top has {unit}'s ports")


def find_cd(dut):
    return find_unit(dut, {"scan_first", "kill_jobs", "m_res_valid"}, "cd")


class CdPortLog:
    """Scan slots, kills and result offers at cd's ports, in the memory model's cycles."""

    def __init__(self, env):
        self.env = env
        self.cd = find_cd(env.dut)
        self.scans = []         # (cycle, ctx, job, last)
        self.kills = []         # (cycle, ctx, jobs)
        self.offers = []        # (cycle, ctx, job) of each rise of m_res_valid
        for task in (self._scans(), self._kills(), self._offers()):
            cocotb.start_soon(task)

    async def _scans(self):
        cd_unit = self.cd
        while True:
            await RisingEdge(cd_unit.scan_first)
            await ReadOnly()
            tag = int(cd_unit.scan_tag.value)
            if tag & 3 == KIND_SCAN:
                self.scans.append((self.env.mem.cycle, tag >> 2 & 7, tag >> 5 & 7,
                                   bool(tag >> TAG_SLAST & 1)))

    async def _kills(self):
        cd_unit = self.cd
        while True:
            await RisingEdge(cd_unit.kill_valid)
            await ReadOnly()
            while int(cd_unit.kill_valid.value):
                self.kills.append((self.env.mem.cycle, int(cd_unit.kill_ctx.value),
                                   int(cd_unit.kill_jobs.value)))
                await RisingEdge(self.env.dut.clk)
                await ReadOnly()

    async def _offers(self):
        cd_unit = self.cd
        while True:
            await RisingEdge(cd_unit.m_res_valid)
            await ReadOnly()
            self.offers.append((self.env.mem.cycle, int(cd_unit.m_res_ctx.value),
                                int(cd_unit.m_res_job.value)))

    def last_scan(self, c, since):
        found = [s for s in self.scans if s[1] == c and s[3] and s[0] >= since]
        return found[0] if found else None

    def scan_after(self, cycle):
        found = [s for s in self.scans if s[0] > cycle]
        return found[0] if found else None

    def kill_of(self, c, since):
        found = [k for k in self.kills if k[1] == c and k[0] >= since]
        return found[0] if found else None


async def wait_for_last_scan(env, ports, c, since, limit, text):
    start = env.mem.cycle
    while ports.last_scan(c, since) is None:
        if env.mem.cycle - start > limit:
            env.fail(f"{text}: no last scan slot of context {c} reached cd within {limit} cycles")
            env.finish()
        await env.cycles(16)
    return ports.last_scan(c, since)


async def abort_in_cycle(env, ports, c, target, latency):
    """Write the abort so that its kill should reach cd in the target cycle. Returns the
    cycle of the write and that of the kill, None when no kill came within a slot."""
    wait = target - latency - env.mem.cycle
    if wait > 0:
        await env.cycles(wait)
    written = env.mem.cycle
    await env.abort(c)
    while ports.kill_of(c, written) is None and env.mem.cycle - written < SLOT:
        await env.cycles(4)
    kill = ports.kill_of(c, written)
    return written, None if kill is None else kill[0]


async def records_within(env, c, count, limit):
    """Whether count records of context c are pending within limit cycles."""
    start = env.mem.cycle
    while env.mem.cycle - start <= limit:
        head = await env.read(rm.ctx(c, rm.RRING_HEAD))
        if (head - env.host_tail[c]) & 0xFFFF >= count:
            return True
        await env.cycles(64)
    return False


def check_either_outcome(env, c, record):
    """An abort close to the commit point may end the job either way."""
    if words.decode_record(record)["status"] == words.ABORTED:
        index = words.decode_record(record)["index"]
        if index in env.posted[c]:
            env.expect_aborted(c, index)
        outcome = "aborted"
    else:
        outcome = "completed"
    check_cd_record(env, c, record)
    return outcome


@needs_cd_build
@cocotb.test()
async def cd_scans_of_two_contexts_in_different_lanes(dut):
    started = time.monotonic()
    env = await cd_env(dut, "cd/two contexts in different lanes")
    epoch = 600
    codes = [3, 5, 9, 14, 17, 21, 26, 29, 31]
    phases = sky_phases("lanes", len(codes))
    # Weak satellites fill the lower ranks of the lists with metrics near the noise, where a
    # pair weighted with another job's values shows first.
    await captured(env, "cd/lanes scene", epoch, 2, sky_specs(codes, phases, strong=1))
    await env.setup_context(2, region=(0, 16), window=(epoch, 2))
    await env.setup_context(5, region=(16, 16), window=(epoch, 2))
    ports = CdPortLog(env)

    # First cells in lanes 1 and 2 for context 2, and 0 and 3 for context 5. The jobs of the
    # two contexts match in block count, so that the scans of their first jobs, both in scan
    # state 0, alternate slot by slot, and so do those of the second jobs. The weights differ
    # between the contexts.
    plan = {2: [(slice(0, 3), 1), (slice(3, 5), 6)], 5: [(slice(5, 8), 16), (slice(7, 9), 23)]}
    weights = {2: [16, 16, 16], 5: [64, 40, 24]}
    posted = {}
    for c, jobs in plan.items():
        posted[c] = []
        for number, (sats, first_cell) in enumerate(jobs):
            name = f"lanes {c} {number}"
            count = sats.stop - sats.start
            geometry = geometry_toward(name, phases[sats], truth_in(name, SHARED_SCAN_GRID),
                                       weights=weights[c][:count])
            desc = cd_job(epoch, codes[sats], first_cell, SHARED_SCAN_GRID, nc=1)
            posted[c].append(post_cd(env, c, desc, geometry))
    await env.ring(2)
    await env.ring(5)
    limit = sum(cd_job_cycles(env.posted[c][i][0], 2) for c in posted for i in posted[c])
    for c, indices in posted.items():
        seen = []
        for _ in indices:
            seen += await collect_cd(env, c, 1, limit)
        if seen != indices:
            env.fail(f"context {c}: records for {seen}, expected {indices}")

    order = "".join(str(ctx) for _, ctx, _, _ in ports.scans)
    switches = sum(1 for a, b in zip(ports.scans, ports.scans[1:])
                   if a[1] != b[1] and b[0] - a[0] == SLOT)
    dut._log.info(f"scan slots at cd by context: {order}, at cycles "
                  f"{[cycle - ports.scans[0][0] for cycle, _, _, _ in ports.scans]}")
    if switches < 4:
        env.fail(f"{switches} changes of context from one scan slot to the next ({order}), so "
                 "the scans did not run at once")
    wall_time(dut, started)
    env.finish()


# Cycles counted from cd's scan_first of A's last scan slot, in which a kill of A took B's
# scan slot, the next one, from it. Kills reach cd in every other cycle only, so the
# repetitions aim at each in turn.
NEXT_LOAD_KILLS = (513, 514, 515)


@needs_cd_build
@cocotb.test()
async def abort_at_slot_change_spares_next_context(dut):
    started = time.monotonic()
    env = await cd_env(dut, "cd/abort at slot change", latency=(2, 2))
    epoch = 700
    codes = [4, 8, 13, 19]
    phases = sky_phases("slot change", len(codes))
    await captured(env, "cd/slot change scene", epoch, 1, sky_specs(codes, phases, strong=4))
    await env.setup_context(0, region=(0, 8), window=(epoch, 1))
    await env.setup_context(1, region=(8, 8), window=(epoch, 1))
    ports = CdPortLog(env)

    # A has two scan slots and B three, so that at weight 1:1 a scan slot of B follows A's last.
    # A job that ends either way is accepted for A, because a kill that misses its cycle can
    # come after the hand-off.
    latency = 8
    hits = set()
    for repetition in range(6):
        target = NEXT_LOAD_KILLS[repetition % len(NEXT_LOAD_KILLS)]
        since = env.mem.cycle
        name = f"slot change {repetition}"
        first = cd_job(epoch, codes[:2], 4, KILLED_JOB_GRID, nc=1)
        second = cd_job(epoch, codes[2:], 8, SHARED_SCAN_GRID, nc=1)
        post_cd(env, 0, first, geometry_toward(
            name + " a", phases[:2], truth_in(name + " a", KILLED_JOB_GRID)))
        post_cd(env, 1, second, geometry_toward(name + " b", phases[2:],
                                               truth_in(name + " b", SHARED_SCAN_GRID)))
        await env.ring(0)
        await env.ring(1)

        scan, _, _, _ = await wait_for_last_scan(env, ports, 0, since, cd_job_cycles(first, 2),
                                                 name)
        written, killed = await abort_in_cycle(env, ports, 0, scan + target, latency)
        if killed is None:
            env.fail(f"{name}: the abort written in cycle {written - scan} of A's last scan "
                     "slot reached cd as no kill")
            env.finish()
        latency = killed - written
        dut._log.info(f"{name}: kill of A in cycle {killed - scan} of its last scan slot, aimed "
                      f"at {target}")

        # B must record within its own bound whatever A's outcome.
        bound = cd_job_cycles(second, 2)
        if not await records_within(env, 1, 1, bound):
            behind = ports.scan_after(scan)
            after = "no scan slot" if behind is None else \
                f"a scan slot of context {behind[1]} in cycle {behind[0] - scan}"
            env.fail(f"{name}: B has no record {bound} cycles after A's kill in cycle "
                     f"{killed - scan} of A's last scan slot, with {after} next")
            env.finish()
        await collect_cd(env, 1, 1, SLOT)
        await env.wait_records(0, 1, ABORT_BOUND + 2 * SLOT)
        if env.failures:
            env.finish()
        outcome = check_either_outcome(env, 0, await env.take_record(0))
        behind = ports.scan_after(scan)
        next_ctx = behind[1] if behind is not None and behind[0] == scan + SLOT else None
        dut._log.info(f"{name}: next scan slot of context {next_ctx}, A {outcome}")
        if killed - scan in NEXT_LOAD_KILLS and next_ctx == 1:
            hits.add(killed - scan)
            if len(hits) == len(NEXT_LOAD_KILLS):
                break
    if not hits:
        env.fail(f"no kill reached cd in cycles {NEXT_LOAD_KILLS} with B's scan slot next, so "
                 "the case did not run")
    dut._log.info(f"kills with B's scan slot next in cycles {sorted(hits)}")
    wall_time(dut, started)
    env.finish()


# Abort writes from this many cycles before cd's first offer of the job's words in the
# reference run to this many after it. The job commits when sched's writer takes up the
# offer, and its first collective write lands about 28 cycles after the offer.
OFFER_SWEEP = range(-16, 7)


@needs_cd_build
@cocotb.test()
async def abort_swept_over_first_collective_write(dut):
    started = time.monotonic()
    env = await cd_env(dut, "cd/abort over collective write", latency=(2, 2))
    epoch = 800
    codes = [6, 11]
    phases = sky_phases("collective write", len(codes))
    await captured(env, "cd/collective write scene", epoch, 1, sky_specs(codes, phases))
    c = 3
    await env.setup_context(c, region=(12, 4), window=(epoch, 1))
    ports = CdPortLog(env)

    async def run_once(number, offset=None, offer=None):
        """One job of one scan slot. Returns its outcome and the cycles of its first offer at
        cd, its first collective write, the abort write and the kill at cd, counted from its
        scan_first."""
        since = env.mem.cycle
        name = f"collective write {number}"
        desc = cd_job(epoch, codes, 12, SWEPT_JOB_GRID, nc=1)
        post_cd(env, c, desc, geometry_toward(name, phases, truth_in(name, SWEPT_JOB_GRID)))
        await env.to_slot_phase(32)
        await env.ring(c)
        scan, _, _, _ = await wait_for_last_scan(env, ports, c, since, cd_job_cycles(desc), name)
        written = killed = None
        if offset is not None:
            written, killed = await abort_in_cycle(env, ports, c, scan + offer + offset, 0)
            written -= scan
            killed = None if killed is None else killed - scan
        await env.wait_records(c, 1, ABORT_BOUND + 8 * SLOT)
        await env.cycles(2 * SLOT)
        head = await env.read(rm.ctx(c, rm.RRING_HEAD))
        if (head - env.host_tail[c]) & 0xFFFF != 1:
            env.fail(f"{name}: {(head - env.host_tail[c]) & 0xFFFF} records, expected one")
            env.finish()
        outcome = check_either_outcome(env, c, await env.take_record(c))
        start = desc.resaddr + 64 * desc.nsat
        writes = [entry[0] - scan for entry in env.mem.write_log
                  if start <= entry[1] < start + 8 * (COLLECTIVE_WORDS + desc.nsat)
                  and entry[0] >= since]
        offers = [cycle - scan for cycle, ctx, _ in ports.offers if ctx == c and cycle >= scan]
        return (outcome, offers[0] if offers else None, writes[0] if writes else None, written,
                killed)

    outcome, offer, write, _, _ = await run_once(0)
    if outcome != "completed" or offer is None or write is None:
        env.fail(f"reference run {outcome}, first offer in cycle {offer} and first collective "
                 f"write in cycle {write} of the job's scan slot")
        env.finish()
    dut._log.info(f"first offer in cycle {offer} and first collective write in cycle {write} of "
                  "the job's scan slot")

    seen = {}
    for number, offset in enumerate(OFFER_SWEEP, 1):
        outcome, offered, collective, written, killed = await run_once(number, offset, offer)
        seen[written - offer] = outcome
        dut._log.info(f"abort written in cycle {written}, kill at cd in cycle {killed}, "
                      f"first offer in {offered}, first collective write in {collective}: "
                      f"{outcome}")
        if outcome == "completed" and collective != write:
            env.fail(f"abort written in cycle {written}: collective write in cycle {collective}, "
                     f"reference {write}, so the run did not repeat the reference")
        if outcome == "aborted" and killed is None:
            env.fail(f"abort written in cycle {written}: aborted with no kill at cd")
    if "aborted" not in seen.values() or "completed" not in seen.values():
        env.fail("the sweep did not cross the commit point, so the case did not run")
    wall_time(dut, started)
    env.finish()


# ABORTS

ABORT_CODES = [7, 10, 15, 20]


async def abort_case(dut, name, latency=(1, 4)):
    """A CD job in context 0 beside an ordinary search in context 1."""
    env = await cd_env(dut, f"cd/{name}", latency=latency)
    epoch = 500
    codes = ABORT_CODES + [24]
    phases = sky_phases(name, len(codes))
    await captured(env, f"cd/{name} scene", epoch, 4, sky_specs(codes, phases, strong=3))
    await env.setup_context(0, region=(0, 8), window=(epoch, 4))
    await env.setup_context(1, region=(16, 8), window=(epoch, 4))
    geometry = geometry_toward(name, phases[:4], truth_in(name, SCAN_GRID))
    doomed = cd_job(epoch, codes[:4], 0, SCAN_GRID, nc=3)
    other = plain_job(epoch, codes[4], 16, cells=3, nc=4)
    return env, doomed, geometry, other


async def one_record_each(env, issued, other_desc):
    await env.wait_records(0, 1, ABORT_BOUND + 2 * SLOT)
    writes = env.record_cycles(0)
    elapsed = writes[0] - issued if writes else None
    env.dut._log.info(f"abort write to aborted record: {elapsed} cycles (bound {ABORT_BOUND})")
    if elapsed is not None and elapsed > ABORT_BOUND:
        env.fail(f"aborted record {elapsed} cycles after the abort write, bound {ABORT_BOUND}")
    check_cd_record(env, 0, await env.take_record(0))
    await env.collect(1, 1, job_cycles(other_desc) * 2)
    await env.cycles(4 * SLOT)
    await env.expect_read(rm.ctx(0, rm.RRING_HEAD), 1, 0xFFFF, "after one aborted job")
    if len(env.record_cycles(0)) != 1:
        env.fail(f"{len(env.record_cycles(0))} record writes for the aborted job")
    await env.expect_read(rm.ctx(0, rm.CTX_STATUS), 0, rm.CTXST_BUSY | rm.CTXST_ABORTING | 0xF0)
    late = [launch for launch in env.launches.since(issued + 1024) if launch.ctx == 0
            and launch.kind in (KIND_BLOCK, KIND_SCAN)]
    if late:
        env.fail(f"{len(late)} slots of the aborted job start over 1,024 cycles after the abort, "
                 f"the first {late[0].cycle - issued} cycles after it")


@needs_cd_build
@cocotb.test()
async def abort_during_scan(dut):
    started = time.monotonic()
    env, doomed, geometry, other = await abort_case(dut, "abort during scan")
    monitor = env.watch_launches()
    index = post_cd(env, 0, doomed, geometry)
    env.expect_aborted(0, index)
    env.post(1, other)
    await env.ring(1)
    await env.ring(0)

    def first_scan(launch):
        return launch.kind == KIND_SCAN and launch.ctx == 0
    first = await wait_for_launch(env, monitor, first_scan, cd_job_cycles(doomed, 2),
                                  "the first scan slot of context 0", c=0)
    await env.cycles(max(0, first.cycle + SLOT + 100 - env.mem.cycle))
    if len(scans(monitor, 0)) >= cd.scan_slots(SCAN_GRID, 4):
        env.fail("every scan slot was launched before the abort, so the case did not run")
    issued = env.mem.cycle
    await env.abort(0)
    await one_record_each(env, issued, other)

    await both_states_serve(env, 0, "abort during scan", doomed.epoch, ABORT_CODES,
                            0, sky_phases("abort during scan", 5)[:4])
    wall_time(dut, started)
    env.finish()


@needs_cd_build
@cocotb.test()
async def abort_before_first_scan(dut):
    started = time.monotonic()
    env, doomed, geometry, other = await abort_case(dut, "abort before first scan")
    monitor = env.watch_launches()
    index = post_cd(env, 0, doomed, geometry)
    env.expect_aborted(0, index)
    env.post(1, other)
    await env.ring(1)
    await env.ring(0)

    def last_block(launch):
        return launch.kind == KIND_BLOCK and launch.ctx == 0 and launch.jlast
    last = await wait_for_launch(env, monitor, last_block, cd_job_cycles(doomed, 2),
                                 "the last block of context 0", c=0)
    issued = env.mem.cycle
    await env.abort(0)

    # The geometry is read once the first block is granted, so it has been asked for by now.
    if not geometry_reads(env, 0, index):
        env.fail("no geometry read before the job's last block, so the job did not run as a "
                 "CD job")
    if scans(monitor, 0, until=issued + 1) or issued - last.cycle >= SLOT:
        env.fail(f"abort written {issued - last.cycle} cycles after the last block, with "
                 f"{len(scans(monitor, 0))} scan slots launched, so the case did not run")
    await one_record_each(env, issued, other)
    dut._log.info(f"scan slots launched after the abort: {len(scans(monitor, 0, issued))}")
    await both_states_serve(env, 0, "abort before first scan", doomed.epoch, ABORT_CODES,
                            0, sky_phases("abort before first scan", 5)[:4])
    wall_time(dut, started)
    env.finish()


async def hold_burst(env, address, held):
    """Hold the read burst at an address in the memory model until released."""
    while True:
        found = [burst for burst in env.mem.r_bursts if burst.address == address]
        if found:
            found[0].wait = HELD_FOREVER
            held.append(found[0])
            return
        await env.cycles(1)


@needs_cd_build
@cocotb.test()
async def abort_with_geometry_held_then_bus_error(dut):
    started = time.monotonic()
    # The latency leaves the burst waiting long enough for the testbench to hold it.
    env, doomed, geometry, other = await abort_case(dut, "abort with geometry held",
                                                    latency=(16, 24))
    monitor = env.watch_launches()
    index = post_cd(env, 0, doomed, geometry)
    env.expect_aborted(0, index)
    env.post(1, other)
    await env.ring(1)
    await env.ring(0)

    held = []
    task = cocotb.start_soon(hold_burst(env, geometry_table(0, index), held))
    start = env.mem.cycle
    while not held and env.mem.cycle - start < cd_job_cycles(doomed, 2):
        if env.record_cycles(0):
            break
        await env.cycles(8)
    if not held:
        task.cancel()
        env.fail("no geometry read of the CD job reached the memory")
        env.finish()
    issued = env.mem.cycle
    await env.abort(0)

    # the aborted record waits for the last beat of the held read
    await env.cycles(6 * SLOT)
    early = env.record_cycles(0)
    if early:
        env.fail(f"record written {early[0] - issued} cycles after the abort while the "
                 "geometry read was still held")
    burst = held[0]
    burst.resp = SLVERR
    burst.beats = [(data, SLVERR, last) for data, _, last in burst.beats]
    released = env.mem.cycle
    burst.wait = 0
    while burst in env.mem.r_bursts and env.mem.cycle - released < 4 * SLOT:
        await env.cycles(1)
    last_beat = env.mem.cycle
    await env.wait_records(0, 1, 8 * SLOT)
    writes = env.record_cycles(0)
    if writes and writes[0] < last_beat:
        env.fail(f"record written {last_beat - writes[0]} cycles before the last geometry beat")
    check_cd_record(env, 0, await env.take_record(0))
    await env.collect(1, 1, job_cycles(other) * 2)
    await env.cycles(6 * SLOT)
    if len(env.record_cycles(0)) != 1:
        env.fail(f"{len(env.record_cycles(0))} record writes for the aborted job after the "
                 "bus error on its geometry read")
    await env.expect_read(rm.ctx(0, rm.CTX_STATUS), 0, rm.CTXST_BUSY | rm.CTXST_ERROR | 0xF0)
    dut._log.info(f"held {released - issued} cycles after the abort, record "
                  f"{writes[0] - last_beat if writes else None} cycles after the last beat")
    if scans(monitor, 0):
        env.fail(f"{len(scans(monitor, 0))} scan slots launched for the aborted job")
    await both_states_serve(env, 0, "abort with geometry held", doomed.epoch, ABORT_CODES,
                            0, sky_phases("abort with geometry held", 5)[:4])
    wall_time(dut, started)
    env.finish()


# DISABLE

@needs_cd_build
@cocotb.test()
async def disable_during_scan_with_job_behind(dut):
    started = time.monotonic()
    env = await cd_env(dut, "cd/disable during scan", stall=HOST_STALL, latency=HOST_LATENCY)
    epoch = 600
    stopped, neighbour = 0, 1
    codes = [6, 9, 13, 17, 27]
    phases = sky_phases("disable during scan", len(codes))

    # Capture runs on in continuous mode until it has wrapped onto the stopped context's
    # window, and ends just before the neighbour's window, which stays pinned.
    total = 128 + 8
    scene = make_scene("cd/disable during scan scene", total, sky_specs(codes, phases, strong=3))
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

    geometry = geometry_toward("disable during scan", phases[:4],
                               truth_in("disable during scan", SCAN_GRID))
    scanning = cd_job(epoch, codes[:4], 0, SCAN_GRID, nc=2)
    behind = plain_job(epoch + 2, codes[0], 4, cells=2, nc=3)
    fixed = iter([(scanning, geometry), behind])

    def jobs(c):
        if c == stopped:
            return next(fixed)
        return Descriptor(epoch=epoch + 8 + env.rng.randrange(8), span=1, nc=1,
                          sats=[Satellite(codes[4])], cells=[Cell(0, 8 + env.rng.randrange(8))],
                          threshold=40)
    host = CdHost(env, [stopped, neighbour], jobs, ahead={stopped: 2, neighbour: 12})
    await host.start()
    host.ahead[stopped] = 0

    await host.serve(host.doorbell + 48 * SLOT, lambda: bool(scans(monitor, stopped)))
    if not scans(monitor, stopped):
        env.fail("no scan slot of the stopped context within 48 slots")
        env.finish()
    await host.serve(scans(monitor, stopped)[0].cycle + SLOT // 2)
    tail = await env.read(rm.ctx(stopped, rm.DRING_TAIL))
    scans_left = cd.scan_slots(SCAN_GRID, 4) - len(scans(monitor, stopped))
    if tail != 2 or scans_left < 1:
        env.fail(f"{tail} descriptors fetched and {scans_left} scan slots left at the disable, "
                 "so the case did not run")
    await env.enable(stopped, False)
    disabled = env.mem.cycle
    left = scans_left + job_blocks(behind)
    unfetched = env.post(stopped, plain_job(epoch, codes[0], 6, cells=1, nc=1))
    await env.ring(stopped)

    quota = quotas({stopped: 1, neighbour: 1})
    slots = grant_span(quota, stopped, left) + 1 + CHAIN_TO_RECORD_SLOTS
    bound = slots * SLOT
    dut._log.info(f"{scans_left} scan slots and {job_blocks(behind)} blocks left at the "
                  f"disable, bound {slots} slots ({bound} cycles)")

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

    del env.posted[stopped][unfetched]
    env.model.pins[stopped] = False

    # capture overwrites the stopped context's window once its jobs have ended
    await stream
    await env.cycles(8)
    wrapped = [(epoch + 128 + k) % 128 for k in range(8)]
    await env.check_stamps(wrapped)
    await env.expect_read(rm.CAP_STATUS, 0, 0x2, "overflow after the wrap")
    wall_time(dut, started)
    env.finish()


# OTHER TRAFFIC

@needs_cd_build
@cocotb.test()
async def scan_beside_two_cell_jobs(dut):
    started = time.monotonic()
    env = await cd_env(dut, "cd/scan beside two-cell jobs")
    epoch = 700
    codes = [4, 8, 15, 16, 23, 30]
    phases = sky_phases("scan beside", len(codes))
    await captured(env, "cd/scan beside scene", epoch, 2, sky_specs(codes, phases, strong=2))
    await env.setup_context(2, region=(0, 8), window=(epoch, 2), dring_log2=4, rring_log2=4)
    await env.setup_context(5, region=(8, 8), window=(epoch, 2), dring_log2=4, rring_log2=4,
                            enable=False)
    await env.write(rm.IRQ_ENABLE, IRQ_RECORDS | IRQ_ERRORS)
    monitor = env.watch_launches()
    geometry = geometry_toward("scan beside", phases[:5], truth_in("scan beside", SCAN_GRID))

    # alone
    alone = cd_job(epoch, codes[:5], 1, SCAN_GRID)
    await run_cd_jobs(env, 2, [(alone, geometry)])
    words_alone = collective_of(env, alone)

    # with context 5 backlogged with two-cell jobs at the same weight
    await env.enable(5)

    def jobs(c):
        return plain_job(epoch + env.rng.randrange(2), codes[5], 8 + 2 * env.rng.randrange(4),
                         cells=2, nc=1)
    host = CdHost(env, [5], jobs)
    await host.start()
    await host.serve(env.mem.cycle + 6 * SLOT)
    since = env.mem.cycle
    beside = cd_job(epoch, codes[:5], 1, SCAN_GRID)
    index = post_cd(env, 2, beside, geometry)
    await env.ring(2)
    limit = cd_job_cycles(beside, 2)

    def done():
        return env.posted[2].get(index) is None
    deadline = env.mem.cycle + limit
    while not done() and env.mem.cycle < deadline:
        await host.serve(env.mem.cycle + 2 * SLOT)
        if (await env.read(rm.ctx(2, rm.RRING_HEAD)) - env.host_tail[2]) & 0xFFFF:
            check_cd_record(env, 2, await env.take_record(2))
    if not done():
        env.fail(f"no record for the CD job beside the two-cell jobs within {limit} cycles")
    host.ahead[5] = 0
    await host.serve(env.mem.cycle + 12 * SLOT, lambda: host.outstanding[5] == 0)
    await host.sweep()

    compare_collective(env, "beside two-cell jobs against alone", collective_of(env, beside),
                       words_alone)
    launched = monitor.since(since)
    behind = sum(1 for before, launch in zip(launched, launched[1:])
                 if launch.kind == KIND_SCAN and launch.ctx == 2
                 and before.kind == KIND_BLOCK and before.ctx == 5)
    total = len(scans(monitor, 2, since))
    dut._log.info(f"{behind} of {total} scan slots directly behind a block of a two-cell job")
    if behind == 0:
        env.fail("no scan slot directly behind a block of the other context, so the case did "
                 "not run")
    wall_time(dut, started)
    env.finish()


# FAIRNESS WITH A CD CONTEXT

def backlog_with_scans(env, launches, contexts, since):
    """Contexts backlogged at each launch: fewer block and scan slots launched than rung."""
    launched = {c: 0 for c in contexts}
    flags = []
    for launch in launches:
        flags.append({c for c in contexts if launch.cycle >= since
                      and launched[c] < env.work.total(c, launch.cycle)})
        if launch.kind in (KIND_BLOCK, KIND_SCAN) and launch.ctx in launched:
            launched[launch.ctx] += 1
    return flags


async def cd_fairness(dut, name, weights):
    started = time.monotonic()
    env = await cd_env(dut, f"cd/{name}", stall=HOST_STALL, latency=HOST_LATENCY)
    epoch = 800
    cd_context, short = 0, 1
    codes = [3, 7, 11, 19, 26]
    phases = sky_phases(name, len(codes))
    await captured(env, f"cd/{name} scene", epoch, 1, sky_specs(codes, phases, strong=2))
    await env.setup_context(cd_context, region=(0, 8), window=(epoch, 1), dring_log2=4,
                            rring_log2=4, weight=weights[cd_context])
    await env.setup_context(short, region=(8, 8), window=(epoch, 1), dring_log2=4,
                            rring_log2=4, weight=weights[short])
    await env.write(rm.IRQ_ENABLE, IRQ_RECORDS | IRQ_ERRORS)
    geometry = geometry_toward(name, phases[:4], truth_in(name, SCAN_GRID))
    dut._log.info(f"CD jobs of K = 4, one block per cell and "
                  f"{cd.scan_slots(SCAN_GRID, 4)} scan slots")

    def jobs(c):
        if c == cd_context:
            return cd_job(epoch, codes[:4], 4 * env.rng.randrange(2), SCAN_GRID, nc=1), geometry
        return Descriptor(epoch=epoch, span=1, nc=1, sats=[Satellite(codes[4])],
                          cells=[Cell(0, 8 + env.rng.randrange(8))], threshold=40)
    monitor = env.watch_launches()
    host = CdHost(env, list(weights), jobs)
    await host.start()
    since = host.doorbell + WARM_SLOTS * SLOT
    await host.serve(since + WARM_SLOTS * SLOT)
    if not scans(monitor, cd_context):
        env.fail(f"{name}: no scan slot in the first {2 * WARM_SLOTS} slots")
        env.finish()
    await host.serve(since + (FRAME + WINDOW_EXTRA) * SLOT)
    await host.sweep()

    launches = monitor.since(host.doorbell)
    owners = [launch.owner for launch in launches]
    report = launch_windows(owners, backlog_with_scans(env, launches, weights, since), weights)
    quota, share = quotas(weights), shares(weights)
    for c in sorted(weights):
        dut._log.info(f"{name}: context {c} weight {weights[c]}, share {share[c]:.2f}, quota "
                      f"{quota[c]}, slots per window {report.low.get(c, '-')} to "
                      f"{report.high.get(c, '-')}, worst deviation {report.deviation[c]:.2f}")
    kinds = {kind: sum(1 for launch in launches if launch.kind == kind)
             for kind in (KIND_IDLE, KIND_BLOCK, KIND_FILL, KIND_SCAN)}
    dut._log.info(f"{name}: {len(launches)} slots ({kinds[KIND_IDLE]} idle, {kinds[KIND_FILL]} "
                  f"fills, {kinds[KIND_SCAN]} scans), {report.counted} windows counted, "
                  f"{report.excluded} excluded, {len(report.outside)} counts outside the share "
                  f"by more than one slot, worst deviation {report.worst:.2f} slots")
    if kinds[KIND_SCAN] == 0:
        env.fail(f"{name}: no scan slot launched")
    if monitor.gaps():
        env.fail(f"{name}: launches not one slot apart: {monitor.gaps()[:4]}")
    if report.counted == 0:
        env.fail(f"{name}: no 256-slot window with both contexts backlogged")
    if report.outside:
        start, c, count = report.outside[0]
        env.fail(f"{name}: {len(report.outside)} context counts outside the share by more than "
                 f"one slot, the first context {c} with {count} slots against {share[c]:.2f} in "
                 f"the window from slot {start}")
    wall_time(dut, started)
    dut._log.info(f"simulated {env.mem.cycle:,} cycles")
    env.finish()


@needs_cd_build
@cocotb.test()
async def cd_fairness_one_to_one(dut):
    await cd_fairness(dut, "fairness one to one", {0: 1, 1: 1})


@needs_cd_build
@cocotb.test()
async def cd_fairness_three_to_one(dut):
    await cd_fairness(dut, "fairness three to one", {0: 3, 1: 1})


# ERRORS AND REFUSALS

@needs_cd_build
@cocotb.test()
async def geometry_bus_error(dut):
    started = time.monotonic()
    env = await cd_env(dut, "cd/geometry bus error")
    epoch = 900
    codes = [2, 5, 12, 20]
    phases = sky_phases("geometry bus error", len(codes))
    await captured(env, "cd/geometry bus error scene", epoch, 2, sky_specs(codes, phases))
    await env.setup_context(7, region=(24, 8), window=(epoch, 2))
    await env.write(rm.IRQ_ENABLE, IRQ_ERRORS)
    monitor = env.watch_launches()
    geometry = geometry_toward("geometry bus error", phases, truth_in("geometry bus error",
                                                                       SCAN_GRID))
    desc = cd_job(epoch, codes, 26, SCAN_GRID)
    index = post_cd(env, 7, desc, geometry)
    expect_failed(env, 7, index, words.GEOMETRY)
    env.mem.inject("read", geometry_table(7, index), geometry_table(7, index) + 0x80, count=1)
    await env.ring(7)
    await collect_cd(env, 7, 1, cd_job_cycles(desc))
    if not geometry_reads(env, 7, index):
        env.fail("no geometry read reached the memory")
    if scans(monitor, 7):
        env.fail(f"{len(scans(monitor, 7))} scan slots launched after the bus error")
    await env.expect_read(rm.ctx(7, rm.CTX_STATUS), 0, rm.CTXST_ERROR, "after a failed record")
    await env.expect_read(rm.IRQ_STATUS, 0, IRQ_ERRORS, "after a failed record")

    # The same job twice, so that the second takes the failed job's scan state.
    env.mem.clear_errors()
    await run_cd_jobs(env, 7, [(cd_job(epoch, codes, 26, SCAN_GRID), geometry)
                               for _ in range(2)])
    wall_time(dut, started)
    env.finish()


# GEOMETRY ERROR AROUND A SLOT DECISION
# Alone in the engine, job J launches a fill, two blocks and the fill of its second satellite
# in consecutive slots. Beat 1 of its geometry read is taken at an offset from the launch of
# that fill (J's slot SWEEP_LAUNCH), around the grant decision for J's next slot.

SWEEP_EPOCH = 1000
SWEEP_CODES = [6, 13, 25]
SWEEP_LAUNCH = 3
SWEEP_RATE_STEP = 0x400
ERROR_TO_RECORD = 8 * SLOT


def fresh_rates(number, count):
    """Rate words that no earlier offset of a sweep used, so that every satellite needs a fill."""
    return [words.Satellite(0).rate + SWEEP_RATE_STEP * (8 * number + k + 1) for k in range(count)]


async def edge_at(env, cycle):
    """Wait for the read-only phase of the clock edge with the given testbench cycle count."""
    if cycle - env.mem.cycle > 4:
        await env.cycles(cycle - env.mem.cycle - 3)
    while env.mem.cycle < cycle:
        await RisingEdge(env.dut.clk)
        await ReadOnly()


async def burst_done(env, burst, limit):
    """Cycle of the edge that takes the last beat of a read burst, None within the limit."""
    start = env.mem.cycle
    while any(b is burst for b in env.mem.r_bursts):
        if env.mem.cycle - start > limit:
            return None
        await RisingEdge(env.dut.clk)
        await ReadOnly()
    taken = env.mem.cycle
    await FallingEdge(env.dut.clk)
    return taken


async def records_of(env, c, count, limit, text):
    """Wait for count records of context c and check them; returns their job indices."""
    await env.wait_records(c, count, limit)
    pending = ((await env.read(rm.ctx(c, rm.RRING_HEAD))) - env.host_tail[c]) & 0xFFFF
    if pending < count:
        env.fail(f"{text}: {pending} of {count} records of context {c} within {limit} cycles")
    return [check_cd_record(env, c, await env.take_record(c)) for _ in range(min(pending, count))]


async def geometry_error_at(env, monitor, number, offset, specs, phases):
    text = f"offset {offset:+d}"
    env.dut._log.info(f"{text}: reset")
    await env.reset()
    await captured(env, "cd/geometry sweep scene", SWEEP_EPOCH, 2, specs)
    await env.setup_context(0, region=(0, 16), window=(SWEEP_EPOCH, 2))
    await env.setup_context(1, region=(16, 8), window=(SWEEP_EPOCH, 2))
    since = env.mem.cycle

    # J and the good job behind it, both on new rate words
    rates = fresh_rates(number, 3)
    geometry = geometry_toward("geometry sweep", phases[:2], (0, 0, 0))
    jobs = []
    for _ in range(2):
        desc = cd_job(SWEEP_EPOCH, SWEEP_CODES[:2], 4, SHORT_GRID)
        desc.sats = [Satellite(code, rate) for code, rate in zip(SWEEP_CODES[:2], rates)]
        jobs.append(desc)
    failing = post_cd(env, 0, jobs[0], geometry)
    expect_failed(env, 0, failing, words.GEOMETRY)
    post_cd(env, 0, jobs[1], geometry)
    held = []
    holder = cocotb.start_soon(hold_burst(env, geometry_table(0, failing), held))
    await env.ring(0)

    # the boundary that the offset counts from
    limit = cd_job_cycles(jobs[0])

    def own(launch):
        return launch.ctx == 0 and launch.kind != KIND_IDLE
    while not [launch for launch in monitor.since(since) if own(launch)]:
        if env.mem.cycle - since > limit:
            holder.cancel()
            env.fail(f"no slot of context 0 launched within {limit} cycles")
            return
        await env.cycles(16)
    first = [launch for launch in monitor.since(since) if own(launch)][0]
    boundary = first.cycle + SWEEP_LAUNCH * SLOT
    while not held and env.mem.cycle < boundary + offset - 8:
        await env.cycles(4)
    if not held or env.mem.cycle >= boundary + offset - 4:
        holder.cancel()
        env.fail("geometry read of J not held in time, so the case did not run")
        return

    # OKAY on beat 0, SLVERR on beat 1
    burst = held[0]
    await edge_at(env, boundary + offset - 3)
    data, _, last = burst.beats[1]
    burst.beats[1] = (data, SLVERR, last)
    burst.wait = 0
    taken = await burst_done(env, burst, 64)
    launched = [launch for launch in monitor.since(since) if own(launch)
                and launch.job == first.job]
    env.dut._log.info(
        f"{text}: beat 1 taken at {None if taken is None else taken - boundary:+} from the boundary "
        f"(slot phase {None if taken is None else env.slot_phase(taken)}); J's slots so far "
        f"{[(KIND_NAMES[launch.kind], launch.cycle - boundary) for launch in launched]}")
    if taken is None or taken - boundary != offset:
        env.fail(f"beat 1 taken at {None if taken is None else taken - boundary} from "
                 "the boundary, so the case did not run")
    if not any(launch.kind == KIND_FILL for launch in launched):
        env.fail("no fill slot of J, so the case did not run")

    # J's failed record, then the other context's job
    await records_of(env, 0, 1, ERROR_TO_RECORD, "J")
    other = plain_job(SWEEP_EPOCH, SWEEP_CODES[2], 16, cells=1, nc=1)
    other.sats = [Satellite(SWEEP_CODES[2], rates[2])]
    env.post(1, other)
    await env.ring(1)
    await records_of(env, 0, 1, cd_job_cycles(jobs[1]), "J+1")
    seen = await env.collect(1, 1, job_cycles(other))
    if len(seen) != 1:
        env.fail(f"no record of context 1 within {job_cycles(other)} cycles")

    # exactly one record each and no scan of J
    await env.cycles(4 * SLOT)
    for c, count in ((0, 2), (1, 1)):
        writes = [cycle for cycle in env.record_cycles(c) if cycle >= since]
        if len(writes) != count:
            env.fail(f"{len(writes)} record writes of context {c}, expected {count}")
    scanned = [launch for launch in scans(monitor, 0, since) if launch.job == first.job]
    if scanned:
        env.fail(f"{len(scanned)} scan slots of J after its geometry error")
    holder.cancel()
    for c in (0, 1):
        if env.posted[c]:
            env.fail(f"context {c} jobs {sorted(env.posted[c])} without a record")


async def geometry_error_sweep(dut, name, offsets):
    started = time.monotonic()
    # The latency leaves each geometry burst waiting long enough for the testbench to hold it.
    env = await cd_env(dut, f"cd/{name}", latency=(16, 24))
    phases = sky_phases("geometry sweep", len(SWEEP_CODES))
    specs = sky_specs(SWEEP_CODES, phases, strong=3)
    monitor = env.watch_launches()
    failed = []
    for number, offset in enumerate(offsets):
        mark = len(env.failures)
        await geometry_error_at(env, monitor, number, offset, specs, phases)
        if len(env.failures) > mark:
            failed.append(offset)
            env.failures[mark:] = [f"offset {offset:+d}: {text}"
                                   for text in env.failures[mark:]]
    wall_time(dut, started)
    dut._log.info(f"simulated {env.mem.cycle:,} cycles")
    if failed:
        env.failures.insert(0, f"{len(failed)} of {len(offsets)} offsets fail: "
                               f"{' '.join(f'{offset:+d}' for offset in failed)}")
    env.finish()


@needs_cd_build
@cocotb.test()
async def geometry_error_around_decision(dut):
    await geometry_error_sweep(dut, "geometry error around decision", range(-8, 5))


def refused_cases(epoch):
    codes = [1, 2, 3]

    def job(params=SHORT_GRID, count=3):
        return cd_job(epoch, codes[:count], 0, params, nc=1)

    def grid(**changes):
        return cd.CdParams(**{**SHORT_GRID.__dict__, **changes})

    cases = [("K = 1", job(count=1), words.COUNT)]
    for text, changes in (("NTOP 0", dict(ntop=0)), ("NTOP 9", dict(ntop=9)),
                          ("THLOG 9", dict(thlog=9)), ("NRHO 0", dict(nrho=0)),
                          ("NRHO 65", dict(nrho=65)), ("BSTEP 0", dict(bstep=0)),
                          ("BSTEP 8", dict(bstep=8)), ("NBIAS 15", dict(nbias=15)),
                          ("NBIAS 258", dict(nbias=258)), ("FBSTEP 0", dict(fbstep=0)),
                          ("FBSTEP 57", dict(fbstep=57)),
                          ("C over 2**20", dict(thlog=7, nrho=64, nbias=256))):
        cases.append((text, job(grid(**changes)), words.COUNT))

    extra, apart, backwards = job(count=2), job(count=2), job(count=2)
    extra.cells.append(Cell(1, 2))
    apart.cells[1].cell = 2
    backwards.cells[0].cell, backwards.cells[1].cell = 1, 0
    cases += [("NCELL above NSAT", extra, words.ORDER),
              ("cells not consecutive", apart, words.ORDER),
              ("cells descending", backwards, words.ORDER)]
    return cases


@needs_cd_build
@cocotb.test()
async def refused_cd_descriptors(dut):
    started = time.monotonic()
    env = await cd_env(dut, "cd/refused descriptors")
    epoch = 950
    codes = [1, 2, 3]
    await captured(env, "cd/refused scene", epoch, 1,
                   sky_specs(codes, sky_phases("refused", 3)))
    await env.setup_context(0, region=(0, 8), window=(epoch, 1), dring_log2=5, rring_log2=5)
    cases = refused_cases(epoch)
    geometry = geometry_toward("refused", sky_phases("refused", 3), (0, 0, 0))
    indices = []
    for text, desc, cause in cases:
        index = post_cd(env, 0, desc, geometry)
        got = words.decode_record(env.posted[0][index][1])
        if (got["status"], got["cause"]) != (words.REJECTED, cause):
            env.fail(f"{text}: the model gives status {got['status']} cause {got['cause']}, so "
                     "the case does not test its cause")
        indices.append(index)
    accepted = cd_job(epoch, codes, 0, SHORT_GRID, nc=1)
    indices.append(post_cd(env, 0, accepted, geometry))
    await env.ring(0)
    seen = await collect_cd(env, 0, len(indices), cd_job_cycles(accepted) + 400 * len(cases))
    if seen != indices:
        env.fail(f"records for {seen}, expected {indices}")
    for (text, _, _), index in zip(cases, indices):
        if geometry_reads(env, 0, index):
            env.fail(f"{text}: geometry read for a refused descriptor")
    dut._log.info(f"{len(cases)} descriptors refused, then one accepted")
    wall_time(dut, started)
    env.finish()


# BASE BUILD

@needs_base_build
@cocotb.test()
async def cd_job_rejected_by_base_build(dut):
    env = await checked_env(dut, "cd/base build rejects", False)
    epoch = 60
    codes = [9, 14, 22]
    phases = sky_phases("base build", 3)
    await captured(env, "cd/base build scene", epoch, 2, sky_specs(codes, phases))
    await env.setup_context(1, region=(0, 8), window=(epoch, 2))
    geometry = geometry_toward("base build", phases, truth_in("base build", SCAN_GRID))

    single = cd_job(epoch, codes[:1], 3, SCAN_GRID)
    no_span = cd_job(epoch, codes, 0, SCAN_GRID, span=0)
    cases = [(cd_job(epoch, codes, 0, SCAN_GRID), words.CD), (single, words.CD),
             (no_span, words.COUNT)]
    indices = []
    for desc, cause in cases:
        index = post_cd(env, 1, desc, geometry)
        got = words.decode_record(env.posted[1][index][1])
        if (got["status"], got["cause"]) != (words.REJECTED, cause):
            env.fail(f"job {index}: the model gives status {got['status']} cause "
                     f"{got['cause']}, expected cause {cause}")
        indices.append(index)
    plain = plain_job(epoch, codes[0], 4)
    indices.append(env.post(1, plain))
    await env.ring(1)
    seen = await collect_cd(env, 1, len(indices), job_cycles(plain) + 4000)
    if seen != indices:
        env.fail(f"records for {seen}, expected {indices}")
    for index in indices[:-1]:
        if geometry_reads(env, 1, index):
            env.fail(f"job {index}: geometry read in the base build")
    env.finish()
