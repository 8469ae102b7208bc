import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import cocotb

from brq_model import Satellite, cd, words
from brq_model.fixed import signed
from env import SLOT
from test_cd import (ABORT_BOUND, CD_PARAMETER, COLLECTIVE_WORDS, KILLED_JOB_GRID, SCAN_GRID,
                     SHORT_GRID, SWEPT_JOB_GRID, CdPortLog, abort_in_cycle, captured, cd_env,
                     cd_job, cd_job_cycles, check_cd_record, check_either_outcome, collect_cd,
                     geometry_reads, geometry_table, geometry_toward, plain_job, post_cd,
                     run_cd_jobs, sky_phases, sky_specs, truth_in, wall_time,
                     wait_for_last_scan)

needs_cd_build = cocotb.skipif(CD_PARAMETER is False, reason="needs the CD build")


def coarse_best(env, c, index):
    """Bearing and rho of the model's best coarse candidate of a posted job."""
    desc, _, result, _ = env.posted[c][index]
    word = result[8 * desc.nsat + 16]
    return (word >> 20) & 0x3FF, signed((word >> 32) & 0xFFFFFF, 24)


def last_coarse(params):
    """The coarse candidate scanned last, as a truth for geometry_toward."""
    step = cd.THETA_STEPS >> params.thlog
    return ((params.nth - 1) * step, (params.nrho - 1) * params.rstep,
            8 * (params.nbias - 1) * params.bstep)


def grid_with(**changes):
    return cd.CdParams(**{**SHORT_GRID.__dict__, **changes})


# FINE PASS OF BACK-TO-BACK JOBS

# 8 bearings, 6 rho and 16 biases, and a 3 x 3 x 5 fine grid: one scan slot for K up to 4
EDGE_GRID = cd.CdParams(ntop=6, thlog=3, nrho=6, rstep=28, bstep=2, nbias=16, frstep=7, frn=1,
                        ftstep=24, ftn=1, fbstep=6, fbn=2)


# Three CD jobs of one context run back to back. The first and the third have their truth at
# the last candidate of the coarse scan, so their fine grids hang on the final insertions of
# their own coarse lists, and the second has its truth near bearing 0 on another grid. Every
# collective word is compared with the model, and each job reads its own geometry once.
@needs_cd_build
@cocotb.test()
async def fine_pass_from_own_coarse_list(dut):
    started = time.monotonic()
    env = await cd_env(dut, "cd hazards/fine pass from own list")
    epoch = 320
    codes = [2, 5, 8, 12, 15, 21, 27]
    phases = sky_phases("hazards fine pass", len(codes))
    await captured(env, "cd hazards/fine pass scene", epoch, 2,
                   sky_specs(codes, phases, strong=len(codes)))
    c = 2
    await env.setup_context(c, region=(8, 8), window=(epoch, 2))

    plan = [(slice(0, 4), 8, SCAN_GRID, last_coarse(SCAN_GRID)),
            (slice(4, 7), 12, EDGE_GRID, (128, 2 * EDGE_GRID.rstep, 48)),
            (slice(0, 4), 8, EDGE_GRID, last_coarse(EDGE_GRID))]
    jobs = []
    for number, (sats, first_cell, params, truth) in enumerate(plan):
        name = f"hazards fine pass {number}"
        jobs.append((cd_job(epoch, codes[sats], first_cell, params, nc=1),
                     geometry_toward(name, phases[sats], truth)))
    indices = [post_cd(env, c, desc, geometry) for desc, geometry in jobs]
    ends = []
    for index, (desc, _) in zip(indices, jobs):
        bearing, rho = coarse_best(env, c, index)
        params = cd.CdParams.from_words(desc.cd_words)
        ends.append(bearing == last_coarse(params)[0])
        dut._log.info(f"job {index}: model's best coarse candidate at bearing {bearing}, rho "
                      f"{rho}")
    if not ends[0] or not ends[2]:
        env.fail(f"the model's best coarse candidates lie in the last bearing for jobs "
                 f"{[i for i, end in zip(indices, ends) if end]} only, so the case did not run")

    await env.ring(c)
    limit = sum(cd_job_cycles(desc) for desc, _ in jobs)
    seen = await collect_cd(env, c, len(jobs), limit)
    if seen != indices:
        env.fail(f"records for {seen}, expected {indices}")
    for index, (desc, _) in zip(indices, jobs):
        reads = geometry_reads(env, c, index)
        table = geometry_table(c, index)
        if [(entry[1], entry[2]) for entry in reads] != [(table, desc.nsat)]:
            env.fail(f"job {index}: geometry reads {[(hex(e[1]), e[2]) for e in reads]}, "
                     f"expected one of {desc.nsat} beats at {table:#x}")
    wall_time(dut, started)
    env.finish()


# VALIDATION BACK TO BACK

CAUSE_EPOCH = 930
CAUSE_CODES = [1, 2, 3, 4, 6, 7]
MISSING_CODE = 30


# Good CD jobs alternate between two grids of one scan slot, so that a job that took the grid
# words of the descriptor before it would scan another grid.
GOOD_GRIDS = (SHORT_GRID, cd.CdParams(ntop=4, thlog=2, nrho=3, rstep=20, bstep=3, nbias=6,
                                      frstep=5, frn=1, ftstep=32, ftn=1, fbstep=12, fbn=1))


def cause_cases(c, codes):
    """Good CD and ordinary jobs between CD descriptors with faulty grid words or cells."""
    first = 8 * c

    def job(params=SHORT_GRID, count=3, start=first):
        return cd_job(CAUSE_EPOCH, codes[:count], start, params, nc=1)

    def good(number):
        if number % 2:
            return ("ordinary job", plain_job(CAUSE_EPOCH, codes[0], first + 4, cells=1, nc=1),
                    words.NONE)
        return ("CD job", job(GOOD_GRIDS[number // 2 % 2]), words.NONE)

    apart = job(count=2)
    apart.cells[1].cell = first + 2
    outside = job(start=first + 6)
    missing = job(count=2)
    missing.sats[1] = Satellite(MISSING_CODE)
    faults = {0: [("NRHO 0", job(grid_with(nrho=0)), words.COUNT),
                  ("cells not consecutive", apart, words.ORDER),
                  ("FBSTEP 57", job(grid_with(fbstep=57)), words.COUNT),
                  ("cells past the region", outside, words.REGION)],
              1: [("BSTEP 8", job(grid_with(bstep=8)), words.COUNT),
                  ("code not loaded", missing, words.CODE),
                  ("NBIAS 15", job(grid_with(nbias=15)), words.COUNT),
                  ("C over 2**20", job(grid_with(thlog=7, nrho=64, nbias=256)), words.COUNT)]}
    cases = []
    for number, fault in enumerate(faults[c]):
        pair = [good(number), fault] if c == 0 else [fault, good(number)]
        cases += pair
    return cases


# Two contexts post CD descriptors with a faulty grid word, cell list, region or code, each next
# to a good CD or ordinary job, so that the validations of both contexts follow each other as
# fast as the fetches allow. Every record carries the cause of its own descriptor.
@needs_cd_build
@cocotb.test()
async def cd_causes_back_to_back(dut):
    started = time.monotonic()
    env = await cd_env(dut, "cd hazards/causes back to back", latency=(1, 1))
    phases = sky_phases("hazards causes", len(CAUSE_CODES))
    await captured(env, "cd hazards/causes scene", CAUSE_EPOCH, 1,
                   sky_specs(CAUSE_CODES, phases, strong=len(CAUSE_CODES)))
    cases = {}
    for c in (0, 1):
        await env.setup_context(c, region=(8 * c, 6), window=(CAUSE_EPOCH, 1), dring_log2=4,
                                rring_log2=4)
        codes = CAUSE_CODES[3 * c:3 * c + 3]
        geometry = geometry_toward(f"hazards causes {c}", phases[3 * c:3 * c + 3], (0, 0, 0))
        cases[c] = []
        for text, desc, cause in cause_cases(c, codes):
            index = post_cd(env, c, desc, geometry[:desc.nsat]) if desc.cd else env.post(c, desc)
            got = words.decode_record(env.posted[c][index][1])["cause"]
            if got != cause:
                env.fail(f"context {c} '{text}': the model gives cause "
                         f"{words.CAUSE_NAMES.get(got)}, the case expects "
                         f"{words.CAUSE_NAMES[cause]}")
            cases[c].append((text, index, cause))
    for c in cases:
        await env.ring(c)

    limit = sum(cd_job_cycles(env.posted[c][index][0]) for c in cases for _, index, _ in cases[c])
    for c in cases:
        await env.wait_records(c, len(cases[c]), limit)
        for text, index, cause in cases[c]:
            record = await env.take_record(c)
            got = words.decode_record(record)
            if got["index"] != index or got["cause"] != cause:
                env.fail(f"context {c} '{text}': record for descriptor {got['index']} with cause "
                         f"{words.CAUSE_NAMES.get(got['cause'])}, expected {index} with "
                         f"{words.CAUSE_NAMES[cause]}")
            check_cd_record(env, c, record)
            if cause != words.NONE and geometry_reads(env, c, index):
                env.fail(f"context {c} '{text}': geometry read for a refused descriptor")
    fetches = sorted((cycle, c) for c in cases for cycle in env.fetch_cycles(c))
    gaps = [b[0] - a[0] for a, b in zip(fetches, fetches[1:]) if a[1] != b[1]]
    dut._log.info(f"{len(fetches)} descriptor fetches, {len(gaps)} changes of context, "
                  f"{min(gaps, default=None)} to {max(gaps, default=None)} cycles apart")
    if not gaps:
        env.fail("the fetches of the two contexts did not interleave, so the case did not run")
    wall_time(dut, started)
    env.finish()


# ABORTS AT CD'S REPORT

REPORT_EPOCH = 860
REPORT_CODES = [6, 11, 14, 23, 26]
REPORTING, BESIDE = 3, 1

# Abort writes from this many cycles before the reference's first offer at cd to this many
# after it
REPORT_SWEEP = range(-10, 7)

# The sweep posts more jobs per context than the CD host areas hold, so every job of it gets
# a result block of its own here.
REPORT_RESULTS = 0x0070_0000


def report_jobs(name, number, phases, behind):
    """The reporting job X of one scan slot, a job Y of two scan slots in the other context,
    and with behind a job W of two scan slots queued behind X in X's context."""
    def job(c, sats, first_cell, params, nc, tag):
        desc = cd_job(REPORT_EPOCH, REPORT_CODES[sats], first_cell, params, nc=nc)
        desc.resaddr = REPORT_RESULTS + 0x800 * (4 * number + len(jobs))
        return c, desc, geometry_toward(f"{name} {number} {tag}", phases[sats],
                                        truth_in(f"{name} {number} {tag}", params))

    jobs = {}

    jobs["X"] = job(REPORTING, slice(0, 2), 12, SWEPT_JOB_GRID, 1, "x")
    jobs["Y"] = job(BESIDE, slice(2, 4), 4, KILLED_JOB_GRID, 2, "y")
    if behind:
        jobs["W"] = job(REPORTING, slice(3, 5), 14, KILLED_JOB_GRID, 1, "w")
    return jobs


async def abort_at_report(dut, name, aborted):
    started = time.monotonic()
    env = await cd_env(dut, f"cd hazards/{name}", latency=(2, 2))
    phases = sky_phases(name, len(REPORT_CODES))
    await captured(env, f"cd hazards/{name} scene", REPORT_EPOCH, 2,
                   sky_specs(REPORT_CODES, phases))
    await env.setup_context(REPORTING, region=(12, 4), window=(REPORT_EPOCH, 2))
    await env.setup_context(BESIDE, region=(4, 4), window=(REPORT_EPOCH, 2))
    ports = CdPortLog(env)
    own = aborted == REPORTING

    async def run_once(number, offset=None, offer=None):
        """Returns the outcome of every job, and the cycles of X's first offer, its first
        collective write, the abort write and the kill at cd, counted from X's scan_first."""
        since = env.mem.cycle
        jobs = report_jobs(name, number, phases, own)
        indices = {}
        for key, (c, desc, geometry) in jobs.items():
            indices[key] = post_cd(env, c, desc, geometry)
        await env.to_slot_phase(32)
        await env.ring(REPORTING)
        await env.ring(BESIDE)
        reporting = jobs["X"][1]
        scan, _, _, _ = await wait_for_last_scan(env, ports, REPORTING, since,
                                                 cd_job_cycles(reporting, 3), name)
        written = killed = None
        if offset is not None:
            for key, (c, _, _) in jobs.items():
                if c == aborted and key != "X":
                    env.expect_aborted(c, indices[key])
            written, killed = await abort_in_cycle(env, ports, aborted, scan + offer + offset, 0)
            if killed is None:
                env.fail(f"{name} {number}: no kill of context {aborted} reached cd")
            written -= scan
            killed = None if killed is None else killed - scan

        outcome = {}
        for c in (REPORTING, BESIDE):
            count = sum(1 for job_c, _, _ in jobs.values() if job_c == c)
            limit = sum(cd_job_cycles(desc, 3) for _, desc, _ in jobs.values()) + ABORT_BOUND
            await env.wait_records(c, count, limit)
        await env.cycles(2 * SLOT)
        for key, (c, _, _) in jobs.items():
            outcome[key] = check_either_outcome(env, c, await env.take_record(c))
        for c in (REPORTING, BESIDE):
            count = sum(1 for job_c, _, _ in jobs.values() if job_c == c)
            records = [cycle for cycle in env.record_cycles(c) if cycle >= since]
            if len(records) != count:
                env.fail(f"{name} {number}: context {c} has {len(records)} records for {count} "
                         "jobs")
                env.finish()
        start = reporting.resaddr + 64 * reporting.nsat
        writes = [entry[0] - scan for entry in env.mem.write_log
                  if start <= entry[1] < start + 8 * (COLLECTIVE_WORDS + reporting.nsat)
                  and entry[0] >= since]
        offers = [cycle - scan for cycle, ctx, _ in ports.offers
                  if ctx == REPORTING and cycle >= scan]
        return (outcome, offers[0] if offers else None, writes[0] if writes else None, written,
                killed)

    outcome, offer, write, _, _ = await run_once(0)
    if set(outcome.values()) != {"completed"} or offer is None or write is None:
        env.fail(f"reference run {outcome}, first offer in cycle {offer} and first collective "
                 f"write in cycle {write} of X's scan slot")
        env.finish()
    dut._log.info(f"first offer in cycle {offer} and first collective write in cycle {write} of "
                  "X's scan slot")

    seen = {}
    for number, offset in enumerate(REPORT_SWEEP, 1):
        outcome, offered, collective, written, killed = await run_once(number, offset, offer)
        dut._log.info(f"abort of context {aborted} written in cycle {written}, kill at cd in "
                      f"cycle {killed}: first offer in {offered}, first collective write in "
                      f"{collective}, {outcome}")
        seen[written] = outcome["X"]
        if outcome["X"] == "completed" and collective != write:
            env.fail(f"abort of context {aborted} in cycle {written}: X completed with its "
                     f"first collective write in cycle {collective}, reference {write}")
        if not own and outcome["X"] != "completed":
            env.fail(f"abort of context {aborted} in cycle {written}: X {outcome['X']}")
        if env.failures:
            break

    if own:
        ended = sorted(cycle for cycle, result in seen.items() if result == "aborted")
        done = sorted(cycle for cycle, result in seen.items() if result == "completed")
        dut._log.info(f"X aborted with the abort in cycles {ended} and completed in {done}")
        if not ended or not done:
            env.fail("the sweep did not cross X's commit point, so the case did not run")
        elif max(ended) > min(done):
            env.fail(f"X's outcome is not monotonic in the abort cycle: aborted in {ended}, "
                     f"completed in {done}")

    # both scan states of both contexts serve a job after the sweep
    for c, first_cell, sats in ((REPORTING, 12, slice(0, 2)), (BESIDE, 4, slice(2, 4))):
        jobs = []
        for number in range(2):
            job_name = f"{name} after {c} {number}"
            jobs.append((cd_job(REPORT_EPOCH, REPORT_CODES[sats], first_cell, SHORT_GRID, nc=1),
                         geometry_toward(job_name, phases[sats], (0, 0, 0))))
        await run_cd_jobs(env, c, jobs)
    wall_time(dut, started)
    env.finish()


# Context 3 runs a CD job X of one scan slot, and context 1 a CD job Y of two scan slots that
# scans after it. Context 1 is aborted in every cycle around X's first offer of collective
# words at cd. X must complete with the model's words, written in the cycle of the reference
# run, and Y must end aborted with one record and no collective word.
@needs_cd_build
@cocotb.test()
async def other_abort_at_cd_report(dut):
    await abort_at_report(dut, "other abort at report", BESIDE)


# As above with a job W queued behind X in X's other scan state, and context 3 aborted. X
# ends aborted up to some abort cycle and completes from there on, W always ends aborted,
# and Y completes with the model's words.
@needs_cd_build
@cocotb.test()
async def own_abort_at_cd_report(dut):
    await abort_at_report(dut, "own abort at report", REPORTING)
