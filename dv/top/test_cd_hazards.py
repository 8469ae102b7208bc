import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import cocotb

from brq_model import Cell, Satellite, cd, words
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


def cause_cases(c, codes):
    """Good CD and ordinary jobs between CD descriptors with faulty grid words or cells."""
    first = 8 * c

    def job(params=SHORT_GRID, count=3, start=first):
        return cd_job(CAUSE_EPOCH, codes[:count], start, params, nc=1)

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
    goods = [("CD job", job(), words.NONE),
             ("ordinary job", plain_job(CAUSE_EPOCH, codes[0], first + 4, cells=1, nc=1),
              words.NONE)]
    cases = []
    for number, fault in enumerate(faults[c]):
        if c == 1:
            cases.append(fault)
        cases.append(goods[number % 2])
        if c == 0:
            cases.append(fault)
    return [(text, desc, cause) for text, desc, cause in cases]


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


# ABORT OF ANOTHER CONTEXT AT CD'S REPORT

REPORT_EPOCH = 860
REPORT_CODES = [6, 11, 14, 23]
REPORTING, ABORTED_CTX = 3, 1

# Abort writes from this many cycles before the reference's first offer at cd to this many
# after it
REPORT_SWEEP = range(-10, 7)


# Context 3 runs a CD job of one scan slot and context 1 a CD job of two scan slots behind it.
# Context 1 is aborted at every cycle around context 3's first offer of collective words at
# cd. Context 3's job must complete with the words of the model, written in the cycle of the
# reference run, and context 1's job must end aborted with one record and no collective word.
@needs_cd_build
@cocotb.test()
async def other_abort_at_cd_report(dut):
    started = time.monotonic()
    env = await cd_env(dut, "cd hazards/other abort at report", latency=(2, 2))
    phases = sky_phases("hazards report", len(REPORT_CODES))
    await captured(env, "cd hazards/report scene", REPORT_EPOCH, 2,
                   sky_specs(REPORT_CODES, phases))
    await env.setup_context(REPORTING, region=(12, 4), window=(REPORT_EPOCH, 2))
    await env.setup_context(ABORTED_CTX, region=(4, 4), window=(REPORT_EPOCH, 2))
    ports = CdPortLog(env)

    async def run_once(number, offset=None, offer=None):
        """Returns the outcome of both jobs, and the cycles of the reporting job's first offer,
        its first collective write and the abort write, counted from its scan_first."""
        since = env.mem.cycle
        name = f"hazards report {number}"
        reporting = cd_job(REPORT_EPOCH, REPORT_CODES[:2], 12, SWEPT_JOB_GRID, nc=1)
        behind = cd_job(REPORT_EPOCH, REPORT_CODES[2:], 4, KILLED_JOB_GRID, nc=2)
        post_cd(env, REPORTING, reporting, geometry_toward(
            name + " a", phases[:2], truth_in(name + " a", SWEPT_JOB_GRID)))
        index = post_cd(env, ABORTED_CTX, behind, geometry_toward(
            name + " b", phases[2:], truth_in(name + " b", KILLED_JOB_GRID)))
        await env.to_slot_phase(32)
        await env.ring(REPORTING)
        await env.ring(ABORTED_CTX)
        scan, _, _, _ = await wait_for_last_scan(env, ports, REPORTING, since,
                                                 cd_job_cycles(reporting, 2), name)
        written = None
        if offset is not None:
            env.expect_aborted(ABORTED_CTX, index)
            written, killed = await abort_in_cycle(env, ports, ABORTED_CTX, scan + offer + offset,
                                                   0)
            if killed is None:
                env.fail(f"{name}: no kill of context {ABORTED_CTX} reached cd")
            written -= scan
        outcome = {}
        for c, desc in ((REPORTING, reporting), (ABORTED_CTX, behind)):
            await env.wait_records(c, 1, cd_job_cycles(desc, 2) + ABORT_BOUND)
        await env.cycles(2 * SLOT)
        for c in (REPORTING, ABORTED_CTX):
            if len([cycle for cycle in env.record_cycles(c) if cycle >= since]) != 1:
                env.fail(f"{name}: context {c} has other than one record")
                env.finish()
            outcome[c] = check_either_outcome(env, c, await env.take_record(c))
        start = reporting.resaddr + 64 * reporting.nsat
        writes = [entry[0] - scan for entry in env.mem.write_log
                  if start <= entry[1] < start + 8 * (COLLECTIVE_WORDS + reporting.nsat)
                  and entry[0] >= since]
        offers = [cycle - scan for cycle, ctx, _ in ports.offers
                  if ctx == REPORTING and cycle >= scan]
        return outcome, offers[0] if offers else None, writes[0] if writes else None, written

    outcome, offer, write, _ = await run_once(0)
    if set(outcome.values()) != {"completed"} or offer is None or write is None:
        env.fail(f"reference run {outcome}, first offer in cycle {offer} and first collective "
                 f"write in cycle {write} of the reporting job's scan slot")
        env.finish()
    dut._log.info(f"first offer in cycle {offer} and first collective write in cycle {write} of "
                  "the reporting job's scan slot")

    for number, offset in enumerate(REPORT_SWEEP, 1):
        outcome, offered, collective, written = await run_once(number, offset, offer)
        dut._log.info(f"abort of context {ABORTED_CTX} written in cycle {written}: first offer "
                      f"in {offered}, first collective write in {collective}, {outcome}")
        if outcome[REPORTING] != "completed" or collective != write:
            env.fail(f"abort of context {ABORTED_CTX} in cycle {written}: the reporting job "
                     f"{outcome[REPORTING]} with its first collective write in cycle "
                     f"{collective}, reference {write}")
        if env.failures:
            break

    # both scan states of both contexts serve a job after the sweep
    for c, first_cell, sats in ((REPORTING, 12, slice(0, 2)), (ABORTED_CTX, 4, slice(2, 4))):
        jobs = []
        for number in range(2):
            name = f"hazards report after {c} {number}"
            jobs.append((cd_job(REPORT_EPOCH, REPORT_CODES[sats], first_cell, SHORT_GRID, nc=1),
                         geometry_toward(name, phases[sats], (0, 0, 0))))
        await run_cd_jobs(env, c, jobs)
    wall_time(dut, started)
    env.finish()
