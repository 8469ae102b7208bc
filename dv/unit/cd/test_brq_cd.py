import dataclasses

import cocotb
from cd_env import RESULT_EARLIEST, RESULT_LATEST, SLOT, CdBench, Job, Slot, cd

import brq_cd_scene as scenes

# Coarse grid of 16,384 candidates with the widest bias step, for the rate cases.
RATE_GRID = cd.CdParams(geoaddr=0x2000, ntop=8, thlog=5, nrho=16, rstep=16, bstep=7, nbias=32,
                        frstep=4, frn=3, ftstep=4, ftn=3, fbstep=2, fbn=3)
# Grid of a few scan slots for the protocol cases. GEOADDR bits 6:0 are set, and cd must
# clear them.
SMALL_GRID = cd.CdParams(geoaddr=0x405A, ntop=8, thlog=3, nrho=8, rstep=16, bstep=1, nbias=16,
                         frstep=4, frn=2, ftstep=16, ftn=2, fbstep=2, fbn=2)


def scene_job(name, k, ctx, job, state, cell, params=SMALL_GRID, geoaddr=None, **options):
    if geoaddr is not None:
        params = dataclasses.replace(params, geoaddr=geoaddr)
    scene = scenes.drawn_scene(name, k, options.pop("strong", (k + 1) // 2), params=params,
                               **options)
    return Job(ctx, job, state, cell, scene.grids, scene.geometry, params, name=name)


def interleave(bench, *lists):
    merged = []
    queues = [list(items) for items in lists]
    while any(queues):
        choice = bench.rng.choice([q for q in queues if q])
        merged.append(choice.pop(0))
        if bench.rng.random() < 0.2:
            merged.append(Slot())
    return merged


# RATE
RATE_TARGET = 3.0
BUDGET = 416

# Grids of a few thousand candidates as (K, grid, candidates, scan slots, truth) by name. The
# fine grid is 2 FRN + 1 by 2 FTN + 1 by 2 FBN + 1. A grid of one rho and two biases is too
# small for a drawn truth, so its truth (bearing, rho, bias) is given.
WIDE_FINE = dataclasses.replace(RATE_GRID, thlog=8, nrho=1, nbias=2, frn=7, ftn=7, fbn=7)
FEW_THOUSAND = {
    "biases24": (2, dataclasses.replace(RATE_GRID, thlog=3, nbias=24, frn=2, ftn=2, fbn=3),
                 3247, 5, None),
    "bearings64": (2, dataclasses.replace(RATE_GRID, thlog=6, nrho=8, nbias=4, frn=2, ftn=2,
                                          fbn=2), 2173, 6, None),
    "b256_k2": (2, WIDE_FINE, 3887, 25, (340, 8, 24)),
    "b256_k9": (9, WIDE_FINE, 3887, 33, (340, 8, 24)),
}


def specified_slots(params, k):
    """ceil(C / 416) with C written out as the interface specification gives it."""
    q = -(-k // 4)
    fine = max((2 * params.frn + 1) * (params.fbn + 1) * q, 32)
    cycles = ((1 << params.thlog) * max(params.nrho * params.nbias * q // 2, 32) + 64
              + (2 * params.ftn + 1) * fine)
    return -(-cycles // BUDGET)


async def scan_rate(dut, name, k, params, seed, truth=None):
    """Runs one job through its scan and returns the evaluations per slot cycle."""
    bench = CdBench(dut, seed=seed)
    await bench.start()
    job = bench.add_job(scene_job(name, k, ctx=3, job=1, state=0, cell=16 - k // 2,
                                  params=params, truth=truth))
    blocks, scans = bench.plan_job(job)
    await bench.run_plan(blocks + scans)

    offered = bench.check_result(job)
    bench.check_geo_done(job)
    bench.check_clean()
    last_scan = bench.scan_log[job.key][-1]
    assert job.slots == specified_slots(params, k), \
        f"{job.slots} scan slots, the specification gives {specified_slots(params, k)}"
    assert len(bench.scan_log[job.key]) == job.slots
    assert RESULT_EARLIEST <= offered - last_scan <= RESULT_LATEST, \
        f"result offered at cycle {offered - last_scan} of the last scan slot"
    slot_cycles = job.slots * SLOT
    rate = job.result.evaluations / slot_cycles
    dut._log.info(f"{name}, K = {k}: C = {job.result.cycles}, {job.slots} scan slots, "
                  f"{job.result.evaluations} evaluations, {rate:.2f} per slot cycle, "
                  f"bank reads in {bench.read_cycles} cycles ({bench.lane_reads} lane reads), "
                  f"last read at cycle {bench.last_read[1]} of the last scan slot")
    return job, rate


@cocotb.test()
@cocotb.parametrize(k=[2, 5, 9, 16])
async def test_rate(dut, k):
    _, rate = await scan_rate(dut, f"rate-k{k}", k, RATE_GRID, seed=k)
    assert rate >= RATE_TARGET


# The rate is checked without assert, so that its failure is the one line that a known-failure
# entry can match.
@cocotb.test()
@cocotb.parametrize(grid=sorted(FEW_THOUSAND))
async def test_rate_grids(dut, grid):
    k, params, candidates, slots, truth = FEW_THOUSAND[grid]
    job, rate = await scan_rate(dut, f"rate-{grid}", k, params, seed=50 + k, truth=truth)
    assert job.result.evaluations == k * candidates
    assert job.slots == slots
    if rate < RATE_TARGET:
        raise AssertionError(f"{grid}: {rate:.2f} evaluations per slot cycle over {job.slots} "
                             f"scan slots, target {RATE_TARGET:.0f}")


# WRAP

@cocotb.test()
async def test_wrap(dut):
    bench = CdBench(dut, seed=21)
    await bench.start()
    scene = scenes.wrap_scene("unit-wrap", 5, params=SMALL_GRID)
    job = bench.add_job(Job(2, 5, 1, 21, scene.grids, scene.geometry, SMALL_GRID, name="wrap"))
    best = job.result.fine[0]
    geometry = [cd.Geometry.from_word(w) for w in scene.geometry]
    unwrapped = [(g.tauref << 8) + best.rho * int(cd.projection(g.hn, g.he, best.theta))
                 + (best.bias << 18) for g in geometry]
    assert any(value >> 32 or value < 0 for value in unwrapped), "the scene does not wrap"
    blocks, scans = bench.plan_job(job)
    await bench.run_plan(blocks + scans)
    bench.check_result(job)
    bench.check_geo_done(job)
    bench.check_clean()


# STATE REUSE

async def back_to_back(dut, count):
    bench = CdBench(dut, seed=30 + count)
    await bench.start()
    ctx = 6
    jobs = [scene_job("reuse-a", 4, ctx, 0, 0, 0, geoaddr=0x8000),
            scene_job("reuse-b", 5, ctx, 1, 1, 8, geoaddr=0x8080, params=dataclasses.replace(
                SMALL_GRID, thlog=2, nrho=12, rstep=11, ftstep=9)),
            scene_job("reuse-c", 4, ctx, 2, 0, 0, geoaddr=0x8100, params=dataclasses.replace(
                SMALL_GRID, nbias=10, bstep=2, fbstep=3, frn=1))][:count]
    for n, job in enumerate(jobs):
        bench.add_job(job, load=n < 2)
    plan = []
    for n, job in enumerate(jobs):
        blocks, scans = bench.plan_job(job)
        if n == 2:
            blocks[0].actions.append((0, bench.load_cells(job)))
            blocks[0].actions.append((200, lambda: setattr(bench, "ready_hold", False)))
        if n == 0 and count == 3:
            scans[-1].actions.append((0, lambda: setattr(bench, "ready_hold", True)))
        plan += blocks + scans
    await bench.run_plan(plan, tail=4)

    for job in jobs:
        bench.check_result(job)
        bench.check_geo_done(job)
    bench.check_clean()
    if count == 3:
        handed_a = bench.handoffs_of(jobs[0])[0][3]
        request_c = [c for c, addr, _ in bench.geo_requests if addr == 0x8100]
        assert request_c and request_c[0] > handed_a, \
            f"geometry of the third job read at {request_c}, state free at {handed_a}"
    order = [h[0] for h in bench.handoffs]
    assert order == [job.key for job in jobs]


@cocotb.test()
async def test_two_jobs_back_to_back(dut):
    await back_to_back(dut, 2)


@cocotb.test()
async def test_three_jobs_back_to_back(dut):
    await back_to_back(dut, 3)


# CONTEXTS

@cocotb.test()
async def test_two_contexts_interleave(dut):
    bench = CdBench(dut, seed=41)
    await bench.start()
    bench.ready_rate = 0.6
    bench.geo_gap = 0.3
    first = bench.add_job(scene_job("ctx-1", 5, 1, 0, 0, 0, geoaddr=0x10000))
    second = bench.add_job(scene_job("ctx-4", 7, 4, 3, 1, 12, geoaddr=0x10400,
                                     params=dataclasses.replace(RATE_GRID, thlog=3, nrho=6,
                                                                nbias=10)))
    blocks_first, scans_first = bench.plan_job(first)
    blocks_second, scans_second = bench.plan_job(second)
    for slot, other in zip(blocks_first, blocks_second):
        slot.actions += [(cycle + 100, action) for cycle, action in other.actions]
    blocks = blocks_first + blocks_second[len(blocks_first):]
    await bench.run_plan(blocks + interleave(bench, scans_first, scans_second), tail=4)

    for job in (first, second):
        bench.check_result(job)
        bench.check_geo_done(job)
    bench.check_clean()
    assert bench.scan_log[first.key][-1] > bench.scan_log[second.key][0]
    assert bench.scan_log[second.key][-1] > bench.scan_log[first.key][0]
