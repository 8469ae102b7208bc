import dataclasses

import cocotb
import numpy as np
from cd_env import NPHASE, CdBench, Job, cd

from test_brq_cd import SMALL_GRID, scene_job


def flat_job(name, k, ctx, job, state, cell, params, value=1000, wgt=16):
    """A job whose cells hold one value at every phase, so every candidate has one metric."""
    grids = [np.full(NPHASE, value, dtype=np.int64) for _ in range(k)]
    geometry = [cd.Geometry(tauref=(700 * n + 90) << 13, hn=2900 * (n % 3 - 1),
                            he=-1700 * (n % 2), wgt=wgt).word() for n in range(k)]
    return Job(ctx, job, state, cell, grids, geometry, params, name=name)


def open_pairs(params, k):
    """Pair cycles already issued of the pair left open at each budget end of a scan."""
    q = cd.pair_cycles(k)
    coarse = params.nrho * params.nbias // 2 * q
    fine = (2 * params.frn + 1) * (params.fbn + 1) * q
    bearings = [(coarse, max(coarse, cd.BEARING_MIN))] * params.nth
    bearings += [(0, cd.GRID_GAP)]
    bearings += [(fine, max(fine, cd.BEARING_MIN))] * (2 * params.ftn + 1)
    opened, start = [], 0
    for issued, length in bearings:
        for end in range(cd.BUDGET, cd.scan_cycles(params, k), cd.BUDGET):
            if start <= end < start + issued:
                opened.append((end - start) % q)
        start += length
    return opened


async def two_jobs(bench, first, second, order):
    """Blocks of both jobs side by side, then their scan slots in the order given as 'a' and 'b'."""
    blocks_first, scans_first = bench.plan_job(first)
    blocks_second, scans_second = bench.plan_job(second)
    for slot, other in zip(blocks_first, blocks_second):
        slot.actions += [(cycle + 100, action) for cycle, action in other.actions]
    blocks = blocks_first + blocks_second[len(blocks_first):]
    queues = {"a": list(scans_first), "b": list(scans_second)}
    await bench.run_plan(blocks + [queues[name].pop(0) for name in order], tail=4)
    assert not queues["a"] and not queues["b"]
    for job in (first, second):
        bench.check_result(job)
        bench.check_geo_done(job)
    bench.check_clean()


def alternating(first, second):
    order = []
    for n in range(max(first.slots, second.slots)):
        order += ["a"] * (n < first.slots) + ["b"] * (n < second.slots)
    return "".join(order)


# LANE VECTORS

@cocotb.test()
@cocotb.parametrize(draw=[1, 2, 3, 4])
async def test_first_cells_in_other_lanes(dut, draw):
    bench = CdBench(dut, seed=70 + draw)
    await bench.start()
    first = bench.add_job(scene_job(f"lanes-a{draw}", 2, 0, 0, 0, 4, geoaddr=0x20000))
    second = bench.add_job(scene_job(f"lanes-b{draw}", 2, 1, 0, 0, 10, geoaddr=0x20400,
                                     params=dataclasses.replace(SMALL_GRID, nbias=24)))
    assert (first.slots, second.slots) == (2, 3)
    await two_jobs(bench, first, second, "ababb")


# PAIRS OPEN AT A BUDGET END

def open_grid(bench):
    """A grid of three or four scan slots for K = 10 whose budgets end inside a pair."""
    while True:
        params = dataclasses.replace(
            SMALL_GRID, thlog=bench.rng.randint(1, 3), nrho=bench.rng.randint(4, 12),
            nbias=2 * bench.rng.randint(4, 12), bstep=bench.rng.randint(1, 3),
            frn=bench.rng.randint(1, 2), fbn=bench.rng.randint(1, 3), ftn=bench.rng.randint(1, 2))
        if cd.scan_slots(params, 10) in (3, 4) and any(open_pairs(params, 10)):
            return params


@cocotb.test()
@cocotb.parametrize(draw=[1, 2, 3, 4])
async def test_open_pairs_interleaved(dut, draw):
    bench = CdBench(dut, seed=80 + draw)
    await bench.start()
    first = bench.add_job(scene_job(f"open-a{draw}", 10, 0, 0, 0, 0, geoaddr=0x30000,
                                    params=open_grid(bench)))
    second = bench.add_job(scene_job(f"open-b{draw}", 10, 1, 0, 0, 16, geoaddr=0x30400,
                                     params=open_grid(bench)))
    await two_jobs(bench, first, second, alternating(first, second))


# Satellites of one job weigh 16 times more than those of the other, so a pair that sums part
# of its cycles with the other job's lands at the top of a list.
@cocotb.test()
async def test_open_pairs_of_unequal_weights(dut):
    bench = CdBench(dut, seed=89)
    await bench.start()
    params = dataclasses.replace(SMALL_GRID, thlog=2, nrho=8, nbias=18, frn=1, fbn=2, ftn=1)
    assert cd.scan_slots(params, 10) == 3 and all(open_pairs(params, 10))
    first = bench.add_job(flat_job("heavy", 10, 0, 0, 0, 0,
                                   dataclasses.replace(params, geoaddr=0x31000), wgt=255))
    second = bench.add_job(flat_job("light", 10, 1, 0, 0, 16,
                                    dataclasses.replace(params, geoaddr=0x31400)))
    await two_jobs(bench, first, second, "ababab")


# SATELLITE WORDS OF AN OPEN PAIR

# Every candidate has the same metric, so the first fine candidate takes rank 0. Its pair is
# issued in the last budget cycle of the first slot and the first two of the second.
OPEN_FINE_GRID = cd.CdParams(geoaddr=0x32000, ntop=8, thlog=0, nrho=9, rstep=16, bstep=7,
                             nbias=26, frstep=40, frn=0, ftstep=1, ftn=0, fbstep=8, fbn=7)


@cocotb.test()
async def test_satellite_words_of_open_fine_pair(dut):
    bench = CdBench(dut, seed=90)
    await bench.start()
    job = bench.add_job(flat_job("open-fine", 9, 2, 4, 1, 3, OPEN_FINE_GRID))
    assert cd.scan_cycles(OPEN_FINE_GRID, 9) == 447 and job.slots == 2
    assert open_pairs(OPEN_FINE_GRID, 9) == [1]
    blocks, scans = bench.plan_job(job)
    await bench.run_plan(blocks + scans)
    bench.check_result(job)
    bench.check_geo_done(job)
    bench.check_clean()
