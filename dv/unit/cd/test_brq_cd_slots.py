import dataclasses

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge
from cd_env import SLOT, CdBench, Job, Slot, cd, word_name

import brq_cd_scene as scenes

# One scan slot at K = 2 or 3 whose pairs fill the budget (C = 416) with no bearing padding, so
# that pairs are issued up to the last issue cycle.
FULL_SLOT = cd.CdParams(geoaddr=0x20000, ntop=8, thlog=0, nrho=13, rstep=16, bstep=1, nbias=38,
                        frstep=4, frn=3, ftstep=16, ftn=1, fbstep=2, fbn=4)
# Two and three scan slots at K = 2
TWO_SLOTS = cd.CdParams(geoaddr=0x21000, ntop=8, thlog=3, nrho=8, rstep=16, bstep=1, nbias=16,
                        frstep=4, frn=2, ftstep=16, ftn=2, fbstep=2, fbn=2)
THREE_SLOTS = dataclasses.replace(TWO_SLOTS, geoaddr=0x22000, nbias=24)

RESULT_BOUND = 1024     # first word after the job's last scan_first
MEAN_SPACING = 64


# Jobs compare by identity, because a field compare reaches the grid arrays when two jobs
# share context, number, state and cell.
class ScanJob(Job):
    __eq__ = object.__eq__
    __hash__ = object.__hash__


def scene_job(name, k, ctx, job, state, cell, params, strong=None):
    scene = scenes.drawn_scene(name, k, (k + 1) // 2 if strong is None else strong, params=params)
    return ScanJob(ctx, job, state, cell, scene.grids, scene.geometry, params, name=name)


def prologue(bench, jobs):
    """Idle slots that load the jobs' cells, send their job_valid pulses and every mean."""
    events = [(0, bench.load_cells(job)) for job in jobs]
    events += [(10 + 10 * n, bench.job_pulse(job)) for n, job in enumerate(jobs)]
    offset = 100
    for job in jobs:
        for k in range(job.k):
            events.append((offset, bench.mean_pulse(job, k)))
            offset += MEAN_SPACING
    slots = [Slot() for _ in range(offset // SLOT + 1)]
    for offset, action in events:
        slots[offset // SLOT].actions.append((offset % SLOT, action))
    return slots


def add_jobs(bench, *jobs):
    for job in jobs:
        bench.add_job(job, load=False)
    return jobs


async def run_slots(bench, slots, tail=3, watch=None):
    """The bench's run_plan, with a hook called after every cycle."""
    bench.plan.extend(slots)
    bench.plan.extend(Slot() for _ in range(tail))
    limit = (len(bench.plan) + 64) * SLOT
    for _ in range(limit):
        await bench.step()
        if watch is not None:
            watch()
        if (not bench.plan and bench.slot_start is not None
                and bench.cycle - bench.slot_start == SLOT):
            return
    raise AssertionError("the plan did not finish")


# VERDICTS
# Each returns a list of problems, so that a sweep can report every failing point at once.

def words_differ(job, words):
    if words == job.expected:
        return []
    diffs = [f"{word_name(n)} {w:#018x} expected {e:#018x}"
             for n, (w, e) in enumerate(zip(words, job.expected)) if w != e]
    if len(words) != len(job.expected):
        diffs.insert(0, f"{len(words)} words, expected {len(job.expected)}")
    return [f"{job.name}: " + ", ".join(diffs[:3])
            + (f" ({len(diffs)} words differ)" if len(diffs) > 3 else "")]


def completed(bench, job):
    got = [h for h in bench.handoffs if h[0] == job.key]
    if not got:
        offered = bench.offered.get(job.key)
        if offered is None:
            return [f"{job.name}: no word offered"]
        return [f"{job.name}: hand-off offered from cycle {offered - bench.scan_log[job.key][-1]} "
                "never ended"]
    if len(got) > 1:
        return [f"{job.name}: {len(got)} hand-offs"]
    _, words, first, _ = got[0]
    late = first - bench.scan_log[job.key][-1]
    problems = words_differ(job, words)
    if late > RESULT_BOUND:
        problems.append(f"{job.name}: first word at cycle {late} of its last scan slot")
    return problems


def killed_cleanly(bench, job):
    killed = bench.kill_cycles[job.key]
    got = [h for h in bench.handoffs if h[0] == job.key]
    if got and got[0][3] < killed and len(got) == 1:
        return words_differ(job, got[0][1])
    if got:
        times = "" if len(got) == 1 else f" {len(got)} times"
        return [f"{job.name}: handed off{times} after its kill"]
    taken = bench.cut.get(job.key, [])
    if taken != job.expected[:len(taken)]:
        return [f"{job.name}: the {len(taken)} words taken before the kill differ"]
    return []


def new_errors(bench, since, jobs=None):
    """Bench errors since a point, of given jobs only, folded into one line."""
    found = [e for e in bench.errors[since:]
             if jobs is None or any(str(job.key) in e for job in jobs)]
    if len(found) > 1:
        return [f"{found[0]} (and {len(found) - 1} more bench errors)"]
    return found


def judge(problems, what, cycles=None):
    """Fail with the failing kill cycles of a sweep first, then the first few problems."""
    if not problems:
        return
    failing = ""
    if cycles:
        hit = [str(c) for c in sorted(set(cycles))
               if any(t.startswith(f"kill in cycle {c}: ") for t in problems)]
        failing = f", failing at kill cycles {', '.join(hit)}"
    count = "1 problem" if len(problems) == 1 else f"{len(problems)} problems"
    raise AssertionError(f"{count} over {what}{failing}: " + "; ".join(problems[:6]))


# SCAN STATE ACROSS A SLOT CHANGE

@cocotb.test()
async def test_first_cells_in_different_lanes(dut):
    bench = CdBench(dut, seed=61)
    await bench.start()
    problems = []
    lanes = [(4, 10), (0, 13), (9, 3), (14, 7)]
    for number, (cell_a, cell_b) in enumerate(lanes):
        state = number % 2
        first, second = add_jobs(
            bench,
            scene_job(f"lanes-{number}-a", 2, 0, number, state, cell_a,
                      dataclasses.replace(TWO_SLOTS, geoaddr=0x21000 + 0x100 * number)),
            scene_job(f"lanes-{number}-b", 2, 1, number, state, cell_b,
                      dataclasses.replace(THREE_SLOTS, geoaddr=0x22000 + 0x100 * number)))
        assert (first.slots, second.slots) == (2, 3)
        scans_a, scans_b = bench.scan_slots(first), bench.scan_slots(second)
        order = [scans_a[0], scans_b[0], scans_a[1], scans_b[1], scans_b[2]]
        await run_slots(bench, prologue(bench, [first, second]) + order)
        for job in (first, second):
            problems += [f"cells {cell_a} and {cell_b}, {text}" for text in completed(bench, job)]
    bench.check_clean()
    judge(problems, f"{len(lanes)} pairs of jobs")


def straddling_pair(params, k, budget):
    """Coarse candidate (t, rho, b) of the first pair that a given budget ends in the middle of,
    or None when that budget ends in a bearing's padding or outside the coarse grid."""
    q = cd.pair_cycles(k)
    per_bearing = params.nrho * params.nbias // 2
    bearing_cycles = max(per_bearing * q, cd.BEARING_MIN)
    end = cd.BUDGET * budget
    bearing, inside = divmod(end, bearing_cycles)
    if bearing >= params.nth or inside % q == 0 or inside // q >= per_bearing:
        return None
    row, column = divmod(inside // q, params.nbias // 2)
    return (bearing << (10 - params.thlog), row * params.rstep, 16 * column * params.bstep)


def straddling_grid(rng, k, budget):
    """A random grid of three or four scan slots at K = 10, whose budget ends inside a pair."""
    while True:
        params = cd.CdParams(geoaddr=0, ntop=8, thlog=int(rng.integers(0, 4)),
                             nrho=int(rng.integers(4, 13)), rstep=int(rng.integers(8, 25)),
                             bstep=int(rng.integers(1, 4)), nbias=2 * int(rng.integers(3, 17)),
                             frstep=int(rng.integers(2, 9)), frn=int(rng.integers(0, 4)),
                             ftstep=int(rng.integers(4, 33)), ftn=int(rng.integers(0, 3)),
                             fbstep=int(rng.integers(1, 9)), fbn=int(rng.integers(0, 5)))
        truth = straddling_pair(params, k, budget)
        if cd.scan_slots(params, k) in (3, 4) and truth is not None:
            return params, truth


@cocotb.test()
async def test_pairs_straddle_budget_interleaved(dut):
    bench = CdBench(dut, seed=62)
    await bench.start()
    rng = np.random.default_rng(62)
    problems = []
    for number in range(8):
        state = number % 2
        jobs = []
        for ctx, cell in ((0, 0), (1, 16)):
            # The signal sits on the pair cut by the first or the second budget end.
            params, truth = straddling_grid(rng, 10, 1 + (number + ctx) % 2)
            params = dataclasses.replace(params, geoaddr=0x30000 + 0x1000 * ctx + 0x100 * number)
            name = f"straddle-{number}-{ctx}"
            scene = scenes.drawn_scene(name, 10, 5, params=params, truth=truth)
            jobs.append(ScanJob(ctx, number, state, cell, scene.grids, scene.geometry, params,
                                name=name))
        add_jobs(bench, *jobs)
        queues = [bench.scan_slots(job) for job in jobs]
        order = []
        while any(queues):
            for queue in queues:
                if queue:
                    order.append(queue.pop(0))
        await run_slots(bench, prologue(bench, jobs) + order)
        for job in jobs:
            problems += [f"round {number} ({job.slots} scan slots), {text}"
                         for text in completed(bench, job)]
    bench.check_clean()
    judge(problems, "8 pairs of jobs")


@cocotb.test()
async def test_satellite_words_of_straddling_pair(dut):
    bench = CdBench(dut, seed=63)
    await bench.start()
    params = cd.CdParams(geoaddr=0x40000, ntop=8, thlog=0, nrho=9, rstep=16, bstep=7, nbias=26,
                         frstep=40, frn=0, ftstep=4, ftn=0, fbstep=8, fbn=7)
    scene = scenes.drawn_scene("flat-k9", 9, 5, params=params)
    grids = [np.full(cd.NPHASE, 1000, dtype=np.int64) for _ in range(9)]
    geometry = [cd.Geometry.from_word(w) for w in scene.geometry]
    geometry = [dataclasses.replace(g, wgt=16).word() for g in geometry]
    job, = add_jobs(bench, ScanJob(0, 0, 0, 0, grids, geometry, params, name="flat-k9"))

    # Every candidate has the same metric, so the first fine candidate keeps rank 0, and its
    # pair is issued in budget cycle 415 and in cycles 0 and 1 of the next slot.
    assert job.result.cycles == 447 and job.slots == 2
    first_fine = job.result.coarse[0].bias - params.fbn * params.fbstep
    assert job.result.fine[0].bias == first_fine and job.result.fine[0].rho == 0
    await run_slots(bench, prologue(bench, [job]) + bench.scan_slots(job))
    bench.check_clean()
    judge(completed(bench, job), "one job")


# KILLS AROUND A SLOT CHANGE AND THE HAND-OFF
# Kill cycles count from the scan_first of the killed job's only scan slot.

def kill_pair(bench, name, number, cycle):
    """Job A (context 0, K = 2, cells 4 and 5) killed in a given cycle, and job B (context 1,
    K = 3, cells 8 to 10) scanning in the slot right behind it.

    A has two strong satellites and B one, so that a metric of A that strays into B's lists
    ranks there and shows in B's words.
    """
    first = scene_job(f"{name}-{number}-a", 2, 0, 0, 0, 4,
                      dataclasses.replace(FULL_SLOT, geoaddr=0x50000), strong=2)
    second = scene_job(f"{name}-{number}-b", 3, 1, 0, 0, 8,
                       dataclasses.replace(FULL_SLOT, geoaddr=0x50100), strong=1)
    add_jobs(bench, first, second)
    scan_a, = bench.scan_slots(first)
    scan_b, = bench.scan_slots(second)
    scan_a.actions.append((cycle, bench.kill_pulse(first.ctx, 1 << first.job)))
    return first, second, prologue(bench, [first, second]) + [scan_a, scan_b]


async def restart(bench):
    """Reset the unit for a fresh bench, with the clock of the first one still running."""
    dut = bench.dut
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for name in ("job_valid", "mean_valid", "scan_first", "kill_valid", "geo_rd_valid",
                 "geo_rd_req_ready", "m_res_ready"):
        getattr(dut, name).value = 0
    for _ in range(4):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.cycle = 0


async def kill_sweep(dut, name, cycles, seed):
    """One pair of jobs per kill cycle, each after a reset, so that a failure at one point
    leaves no state behind for the next."""
    problems = []
    for number, cycle in enumerate(cycles):
        bench = CdBench(dut, seed=seed + number)
        if number == 0:
            await bench.start()
        else:
            await restart(bench)
        first, second, slots = kill_pair(bench, name, number, cycle)
        texts = []
        try:
            await run_slots(bench, slots)
        except AssertionError as error:
            texts.append(str(error))
        texts += killed_cleanly(bench, first) + completed(bench, second) + new_errors(bench, 0)
        texts += [f"state of {job.name} still busy" for job in (first, second)
                  if not bench.state_free(job)]
        texts += [f"{job.name}: {len(bench.geo_done_of(job))} geo_done pulses"
                  for job in (first, second) if len(bench.geo_done_of(job)) != 1]
        problems += [f"kill in cycle {cycle}: {text}" for text in texts]
    return problems


@cocotb.test()
async def test_kill_cancels_next_slot_load(dut):
    cycles = [512, 513, 514, 515, 516] * 2
    judge(await kill_sweep(dut, "load-kill", cycles, 710), "kills in cycles 512 to 516", cycles)


@cocotb.test()
async def test_kill_at_budget_end_spares_next_lists(dut):
    cycles = [501, 502, 511] * 8
    judge(await kill_sweep(dut, "drain-kill", cycles, 720), "kills in cycles 501, 502 and 511",
          cycles)


@cocotb.test()
async def test_kill_sweep_over_slot_end(dut):
    cycles = list(range(440, 521))
    judge(await kill_sweep(dut, "end-sweep", cycles, 730), "kills in cycles 440 to 520", cycles)


# The hand-off of a lone K = 2 job with one scan slot is popped in cycle 565 and offers its
# first word in cycle 568. The sweep runs from a few cycles before the pop to a dozen words in.
HANDOFF_POP = 565


@cocotb.test()
async def test_kill_sweep_over_handoff(dut):
    cycles = list(range(HANDOFF_POP - 9, HANDOFF_POP + 16))
    judge(await kill_sweep(dut, "handoff-sweep", cycles, 740),
          f"kills in cycles {cycles[0]} to {cycles[-1]}", cycles)


@cocotb.test()
async def test_kill_at_pop_alone(dut):
    bench = CdBench(dut, seed=75)
    await bench.start()
    reference, job = add_jobs(
        bench,
        scene_job("pop-reference", 2, 0, 0, 0, 4, dataclasses.replace(FULL_SLOT, geoaddr=0x60000)),
        scene_job("pop-alone", 2, 0, 1, 1, 4, dataclasses.replace(FULL_SLOT, geoaddr=0x60100)))
    await run_slots(bench, prologue(bench, [reference]) + bench.scan_slots(reference))
    offered = bench.handoffs_of(reference)[0][2] - bench.scan_log[reference.key][-1]
    dut._log.info(f"a lone job offers its first word in cycle {offered}")

    scan, = bench.scan_slots(job)
    scan.actions.append((HANDOFF_POP, bench.kill_pulse(job.ctx, 1 << job.job)))
    since = len(bench.errors)
    await run_slots(bench, prologue(bench, [job]) + [scan])
    problems = completed(bench, reference) + killed_cleanly(bench, job) + new_errors(bench, since)
    problems += [] if bench.state_free(job) else [f"state of {job.name} still busy"]
    judge(problems, f"a kill in cycle {HANDOFF_POP}")
    bench.check_clean()


@cocotb.test()
async def test_kill_at_pop_with_waiting_job(dut):
    bench = CdBench(dut, seed=76)
    await bench.start()
    grid = FULL_SLOT
    other = scene_job("pop-x", 2, 1, 0, 0, 12, dataclasses.replace(grid, geoaddr=0x61000))
    first = scene_job("pop-a", 2, 0, 0, 0, 4, dataclasses.replace(grid, geoaddr=0x61100))
    second = scene_job("pop-b", 2, 0, 1, 1, 8, dataclasses.replace(grid, geoaddr=0x61200))
    waiting = scene_job("pop-c", 2, 0, 2, 0, 16, dataclasses.replace(grid, geoaddr=0x61300))
    add_jobs(bench, other, first, second, waiting)

    # X offers first and is held while A and B finish their scans and queue behind it. C
    # waits for A's state.
    start = prologue(bench, [other, first, second])
    start[0].actions += [(60, bench.load_cells(waiting)), (70, bench.job_pulse(waiting))]
    start[0].actions.append((0, lambda: setattr(bench, "ready_hold", True)))
    scans = bench.scan_slots(other) + bench.scan_slots(first) + bench.scan_slots(second)
    release = Slot(actions=[(200, lambda: setattr(bench, "ready_hold", False))])
    means = Slot(actions=[(100, bench.mean_pulse(waiting, 0)),
                          (164, bench.mean_pulse(waiting, 1))])

    # A is killed in the cycle after X's last word is taken, the cycle in which its state
    # leaves the queue for the hand-off.
    def watch():
        done = bench.handoffs_of(other)
        if done and done[0][3] == bench.cycle - 1 and first.key not in bench.kill_cycles:
            bench.pending.setdefault(bench.cycle, []).append(
                bench.kill_pulse(first.ctx, 1 << first.job))

    await run_slots(bench, start + scans + [release, means] + bench.scan_slots(waiting),
                    watch=watch)
    assert first.key in bench.kill_cycles, "X never handed off, so the case did not run"
    killed = bench.kill_cycles[first.key] - bench.scan_log[first.key][-1]
    dut._log.info(f"A killed in cycle {killed} of its scan slot")
    problems = completed(bench, other) + killed_cleanly(bench, first) + completed(bench, second)
    problems += completed(bench, waiting) + new_errors(bench, 0)
    order = [h[0] for h in bench.handoffs]
    if order != [other.key, second.key, waiting.key]:
        problems.append(f"hand-off order {order}, expected X, B, C")
    judge(problems, "a kill at the pop with a waiting job")
    bench.check_clean()


@cocotb.test()
async def test_kill_at_first_word(dut):
    bench = CdBench(dut, seed=77)
    await bench.start()
    first = scene_job("first-word-a", 2, 3, 4, 1, 4,
                      dataclasses.replace(FULL_SLOT, geoaddr=0x62000))
    second = scene_job("first-word-b", 3, 5, 2, 0, 8,
                       dataclasses.replace(FULL_SLOT, geoaddr=0x62100))
    add_jobs(bench, first, second)
    start = prologue(bench, [first, second])
    start[0].actions.append((0, lambda: setattr(bench, "ready_hold", True)))

    # A's first word waits on m_res_ready and is taken in the cycle of its kill, with B's
    # state already queued.
    release = Slot(actions=[(200, lambda: setattr(bench, "ready_hold", False)),
                            (200, bench.kill_pulse(first.ctx, 1 << first.job))])
    await run_slots(bench, start + bench.scan_slots(first) + bench.scan_slots(second) + [release])
    taken = bench.cut.get(first.key, [])
    problems = killed_cleanly(bench, first) + completed(bench, second) + new_errors(bench, 0)
    if len(taken) != 1:
        problems.append(f"{len(taken)} words of A taken, expected the one taken with the kill")
    judge(problems, "a kill with the first word")
    bench.check_clean()

