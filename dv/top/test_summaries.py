import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import cocotb

import regmap as rm
from brq_model import Descriptor, Satellite, words
from env import HOST_LATENCY, SLOT, Env, job_cycles
from launches import KIND_BLOCK, LaunchMonitor
from scenes import SatelliteSpec, doppler_cells, make_scene
from test_aborts import LAUNCH_TO_HANDOFF, PortLog, classify, record_range
from test_hazards import log_cycle, wall_time

SUMMARY_EPOCH = 300
SUMMARY_MS = 2
SUMMARY_CODES = (3, 8, 13, 19, 26)


def summary_specs():
    return [SatelliteSpec(code=code, delay=157.25 + 383.5 * k, doppler=-1500.0 + 700.0 * k,
                          amplitude=0.35) for k, code in enumerate(SUMMARY_CODES)]


def job_on(specs, picks, first_cell, resaddr, jobid):
    """One cell per satellite, so a job of k satellites takes k blocks and 8 k result words."""
    sats, cells = [], []
    for sat, pick in enumerate(picks):
        spec = specs[pick]
        sats.append(Satellite(spec.code))
        cells += doppler_cells(sat, first_cell + sat, spec.doppler, 1, 250.0)
    desc = Descriptor(epoch=SUMMARY_EPOCH, span=1, nc=1, sats=sats, cells=cells, threshold=40)
    desc.resaddr = resaddr
    desc.jobid = jobid
    return desc


async def prepared(env, name):
    specs = summary_specs()
    scene = make_scene(name, SUMMARY_MS, specs)
    await env.capture(SUMMARY_EPOCH, scene.beats, count=SUMMARY_MS)
    for spec in specs:
        await env.load_code(spec.code, scene.chips[spec.code])
    return specs


# WRITE LEDGER

class Ledger:
    """Every write burst of the master, judged against the result blocks and record slots of
    the posted jobs."""

    def __init__(self, env):
        self.env = env
        self.blocks = []
        self.records = {}       # context -> record bursts expected
        self.judged = 0

    def add(self, c, index):
        desc, _, result, _ = self.env.posted[c][index]
        self.blocks.append(dict(low=desc.resaddr, high=desc.resaddr + 64 * desc.nsat, ctx=c,
                                index=index, words=result, partial=False,
                                counts=[0] * (8 * desc.nsat)))
        self.records[c] = self.records.get(c, 0) + 1

    def find(self, c, index):
        return [block for block in self.blocks if block["ctx"] == c and block["index"] == index][0]

    def settle(self, c, index):
        """Take the final expectation of a job once its record has been classified."""
        self.find(c, index)["words"] = self.env.posted[c][index][2]

    def _block_of(self, address):
        for block in self.blocks:
            if block["low"] <= address < block["high"]:
                return block
        return None

    def _judge_record(self, c, address, data, rings, seen):
        seen[c] += 1
        if len(data) != 2 or address % 16 or address + 8 * len(data) > rings[c][1]:
            self.env.fail(f"context {c}: record burst of {len(data)} beats at {address:#x}")

    def _judge_result(self, cycle, address, data):
        env = self.env
        block = self._block_of(address)
        if block is None:
            env.fail(f"cycle {cycle}: write of {len(data)} beats at {address:#010x} outside "
                     "every result block and record ring")
            return
        low, high, c, index = block["low"], block["high"], block["ctx"], block["index"]
        if address + 8 * len(data) > high:
            env.fail(f"cycle {cycle}: burst of {len(data)} beats at {address:#010x} runs past "
                     f"the block of context {c} job {index} ({low:#010x} to {high:#010x})")
        expected = block["words"]
        if expected is None:
            env.fail(f"cycle {cycle}: burst at {address:#010x} into the block of context {c} "
                     f"job {index}, which has no result")
            return
        first = (address - low) // 8
        for position, value in enumerate(data[:(high - address) // 8], first):
            block["counts"][position] += 1
            if value != expected[position]:
                env.fail(f"cycle {cycle}: context {c} job {index} word {position} at "
                         f"{low + 8 * position:#010x} written as {value:#018x}, expected "
                         f"{expected[position]:#018x}")

    def judge(self):
        env = self.env
        rings = {c: record_range(env, c) for c in self.records}
        seen = {c: 0 for c in self.records}
        for cycle, address, data, _ in env.mem.write_log[self.judged:]:
            ring = [c for c, (low, high) in rings.items() if low <= address < high]
            if ring:
                self._judge_record(ring[0], address, data, rings, seen)
            else:
                self._judge_result(cycle, address, data)
        self.judged = len(env.mem.write_log)

        # A block that got a bus error may be left incomplete, but no word is written twice.
        for block in self.blocks:
            counts = block["counts"]
            if block["words"] is None:
                continue
            if any(count > 1 for count in counts) or (not block["partial"]
                                                      and any(count != 1 for count in counts)):
                env.fail(f"context {block['ctx']} job {block['index']}: result words at "
                         f"{block['low']:#010x} written {counts} times, expected once each")
        for c, count in self.records.items():
            if seen[c] != count:
                env.fail(f"context {c}: {seen[c]} record bursts for {count} jobs")
        self.blocks = []
        self.records = {}


def check_order(env, log, c, index, desc, since):
    """Every result burst of the job is answered before its record burst is issued."""
    size = 1 << env.ring_log2[c][1]
    slot = env.rring_base(c) + 16 * (index % size)
    results = log.writes(desc.resaddr, desc.resaddr + 64 * desc.nsat, after=since)
    records = log.writes(slot, slot + 16)[index // size:]
    answered = [burst[3] for burst in results]
    if not results or not records:
        env.fail(f"context {c} job {index}: {len(results)} result bursts, no record burst seen")
    elif None in answered or max(answered) >= records[0][0]:
        env.fail(f"context {c} job {index}: record burst at cycle {records[0][0]} before the "
                 f"result responses at {answered}")


async def serve(env, counts, limit):
    """Take and check records of every context as they come until each has its count."""
    start = env.mem.cycle
    taken = {c: [] for c in counts}
    while any(len(taken[c]) < counts[c] for c in counts):
        if env.mem.cycle - start > limit:
            missing = {c: counts[c] - len(taken[c]) for c in counts}
            env.fail(f"records missing after {limit} cycles: {missing}")
            break
        for c in counts:
            head = await env.read(rm.ctx(c, rm.RRING_HEAD))
            while env.host_tail[c] != head and len(taken[c]) < counts[c]:
                taken[c].append(env.check_record(c, await env.take_record(c)))
        await env.cycles(128)
    return taken


# BLOCKS BACK TO BACK

# Each job's block lies in a 64 KB region of its own. Some start a few words below a 4 KB or
# 64 KB boundary, so their bursts split there. The job of one satellite at 0xFFFF_FFC0 ends
# at the top of the address space.
PLACEMENTS = [
    (0x0002, 0x0FF0), (0x00A0, 0x0000), (0x0123, 0x0FC0), (0x0800, 0xFFF0),
    (0x1234, 0x5670), (0x2000, 0x1FE0), (0x3C3C, 0xAFD0), (0x5A5A, 0x0010),
    (0x7FFF, 0xFFC0), (0x8000, 0x0FA0), (0x9E37, 0x3FF0), (0xA5A5, 0x7F80),
    (0xC001, 0x2FB0), (0xDEAD, 0xBEE0), (0xF00F, 0xEFF0), (0xFFFF, 0xFFC0),
    (0x4000, 0x0F90), (0x6B6B, 0x0FE0), (0xB0B0, 0xFF80), (0xE1E1, 0x1000),
]

# Satellite counts in the order of posting, neighbours always different
SAT_COUNTS = [1, 2, 1, 3, 2, 1, 3, 1, 2, 3, 1, 2, 1, 3, 2, 1, 2, 3, 5, 2]

BACK_CONTEXTS = (0, 2, 5, 7)
BACK_JOBS = 5
BACK_RECORD_LOG2 = {0: 2, 2: 3, 5: 2, 7: 1}


def record_ring_base(c):
    """Record rings far from the results, each ring's slots straddling a 4 KB boundary."""
    return (0xB000 + 0x111 * c) << 16 | 0x0FE0


def back_to_back_jobs(specs):
    jobs = {c: [] for c in BACK_CONTEXTS}
    for k in range(BACK_JOBS * len(BACK_CONTEXTS)):
        c = BACK_CONTEXTS[k % len(BACK_CONTEXTS)]
        turn = k // len(BACK_CONTEXTS)
        count = SAT_COUNTS[k]
        picks = [(k + sat) % len(specs) for sat in range(count)]
        upper, offset = PLACEMENTS[k]
        first_cell = 8 * BACK_CONTEXTS.index(c) + (0 if count > 4 else 4 * (turn % 2))
        jobs[c].append(job_on(specs, picks, first_cell, upper << 16 | offset,
                              0x5B000000 | c << 16 | turn))
    return jobs


def blocks_back_to_back(env, monitor, since):
    """Pairs of last blocks of different contexts in neighbouring slots."""
    lasts = [launch for launch in monitor.since(since)
             if launch.kind == KIND_BLOCK and launch.jlast]
    return sum(1 for a, b in zip(lasts, lasts[1:])
               if a.ctx != b.ctx and b.cycle - a.cycle == SLOT)


@cocotb.test()
@cocotb.parametrize(host=["ordinary", "slow"])
async def result_blocks_back_to_back(dut, host):
    started = time.monotonic()
    name = f"summaries/back to back {host}"
    if host == "slow":
        env = Env(dut, name, stall=0.3, latency=HOST_LATENCY)
    else:
        env = Env(dut, name)
    env.rring_base = record_ring_base
    await env.start()
    log = PortLog(dut)
    monitor = LaunchMonitor(dut, lambda: log_cycle(log))
    monitor.start()
    specs = await prepared(env, "summaries/scene")
    for position, c in enumerate(BACK_CONTEXTS):
        await env.setup_context(c, region=(8 * position, 8), window=(SUMMARY_EPOCH, SUMMARY_MS),
                                rring_log2=BACK_RECORD_LOG2[c])

    ledger = Ledger(env)
    jobs = back_to_back_jobs(specs)
    since = log.cycle
    for c, descs in jobs.items():
        for desc in descs:
            ledger.add(c, env.post(c, desc))
    for c in BACK_CONTEXTS:
        await env.ring(c)

    limit = sum(job_cycles(desc) for descs in jobs.values() for desc in descs)
    taken = await serve(env, {c: len(descs) for c, descs in jobs.items()}, limit)
    await env.cycles(SLOT)
    for c, indices in taken.items():
        if indices != list(range(len(jobs[c]))):
            env.fail(f"context {c}: records for {indices}, expected 0 to {len(jobs[c]) - 1}")
        for index, desc in enumerate(jobs[c]):
            check_order(env, log, c, index, desc, since)
    ledger.judge()

    # Summaries that waited for the writer: the job's first result burst comes later than
    # its hand-off after the launch of its last block.
    waited = 0
    lasts = [launch for launch in monitor.since(since)
             if launch.kind == KIND_BLOCK and launch.jlast]
    for launch in lasts:
        desc = jobs[launch.ctx][launch.job] if launch.job < len(jobs[launch.ctx]) else None
        if desc is None:
            continue
        first = log.first_write_start(desc.resaddr, desc.resaddr + 64 * desc.nsat, since)
        if first is not None and first - launch.cycle > LAUNCH_TO_HANDOFF + 64:
            waited += 1
    pairs = blocks_back_to_back(env, monitor, since)
    dut._log.info(f"{len(lasts)} jobs, {pairs} last blocks of different contexts in "
                  f"neighbouring slots, {waited} summaries waited for the writer")
    if pairs == 0:
        env.fail("no two jobs of different contexts ended in neighbouring slots, so the case "
                 "did not run")
    if host == "slow" and waited == 0:
        env.fail("no summary waited for the writer, so the case did not run")
    wall_time(env, started)
    env.finish()


# ABORTS AROUND A SUMMARY

# The lead context's result block of two satellites crosses a 4 KB boundary, so it takes two
# bursts, and at 300 cycles a burst the writer is busy for longer than a slot. The trail
# context's one-block job ends in the slot after the lead's, so its summary waits behind the
# lead's last result burst. Stalls stay off, so that every round repeats the reference to the
# cycle.
LEAD, TRAIL = 1, 4
SWEEP_LATENCY = (300, 300)
SWEEP_PHASE = 48
SWEEP_GAP = 64
TRAIL_GAP = 8               # cycles from the lead's doorbell to the trail's
SATURATION = 1 << 40


def sweep_jobs(specs, iteration):
    lead = job_on(specs, [0, 3], 8, (0x1000 + iteration) << 16 | 0x0FD0,
                  0x5C000000 | LEAD << 16 | iteration)
    trail = Descriptor(epoch=SUMMARY_EPOCH, span=1, nc=1, sats=[Satellite(specs[2].code)],
                       cells=doppler_cells(0, 16, specs[2].doppler, 1, 250.0), threshold=40)
    trail.resaddr = (0x2000 + 2 * iteration) << 16 | 0xFFF0
    trail.jobid = 0x5C000000 | TRAIL << 16 | iteration
    return {LEAD: lead, TRAIL: trail}


def check_failed(env, c, record):
    """A record of cause RESULT, with the saturation bit not compared."""
    index = words.decode_record(record)["index"]
    desc, _, _, _ = env.posted[c].pop(index)
    expected = words.record_words(desc.jobid, words.FAILED, words.RESULT, False, desc.nsat, 0,
                                  index)
    if [record[0] & ~SATURATION, record[1]] != expected:
        env.fail(f"context {c} job {index}: record {words.decode_record(record)} after a "
                 f"result bus error, expected {words.decode_record(expected)}")
    return "failed"


class SummarySweep:
    def __init__(self, env, log, monitor, ledger, specs):
        self.env = env
        self.log = log
        self.monitor = monitor
        self.ledger = ledger
        self.specs = specs

    def last_launch(self, c, since):
        lasts = [launch.cycle for launch in self.monitor.since(since)
                 if launch.kind == KIND_BLOCK and launch.ctx == c and launch.jlast]
        return lasts[-1] if lasts else None

    async def run(self, iteration, abort_at=None, lead=0, fault=None):
        """One round of both jobs rung at the same slot phase, with a bus error on the part of
        one job's block above its boundary. Returns the cycles from the doorbell of the abort
        write, of each job's first result burst and last block launch, and each job's
        outcome."""
        env, log = self.env, self.log
        start = log.cycle
        jobs = sweep_jobs(self.specs, iteration)
        indices = {}
        for c, desc in jobs.items():
            indices[c] = env.post(c, desc)
            self.ledger.add(c, indices[c])
        if fault is not None:
            desc = jobs[fault]
            boundary = (desc.resaddr | 0xFFF) + 1
            env.mem.inject("write", boundary, desc.resaddr + 64 * desc.nsat, count=1)
            self.ledger.find(fault, indices[fault])["partial"] = True
        ring_at = log.release + SWEEP_PHASE
        while ring_at < start + SWEEP_GAP:
            ring_at += SLOT
        await log.until(ring_at)
        await env.ring(LEAD)
        await log.until(ring_at + TRAIL_GAP)
        await env.ring(TRAIL)

        accepted = None
        if abort_at is not None:
            await log.until(ring_at + abort_at - lead)
            await env.abort(TRAIL)
            aborts = log.aborts(TRAIL, after=start)
            accepted = aborts[0] - ring_at if aborts else None

        limit = sum(job_cycles(desc) for desc in jobs.values())
        for c in jobs:
            await env.wait_records(c, 1, limit)
        await env.cycles(SLOT)
        outcome, first, last = {}, {}, {}
        for c, desc in jobs.items():
            record = await env.take_record(c)
            if c == fault:
                outcome[c] = check_failed(env, c, record)
            else:
                outcome[c] = classify(env, c, indices[c], record)
                self.ledger.settle(c, indices[c])
                env.check_record(c, record)
            if outcome[c] == "completed":
                check_order(env, log, c, indices[c], desc, start)
            low, high = desc.resaddr, desc.resaddr + 64 * desc.nsat
            burst = log.first_write_start(low, high, after=start)
            first[c] = None if burst is None else burst - ring_at
            launch = self.last_launch(c, start)
            last[c] = None if launch is None else launch - ring_at
        self.ledger.judge()
        return accepted, first, last, outcome


async def sweep_prepared(dut, name):
    env = Env(dut, name, latency=SWEEP_LATENCY)
    await env.start()
    log = PortLog(dut)
    monitor = LaunchMonitor(dut, lambda: log_cycle(log))
    monitor.start()
    specs = await prepared(env, "summaries/scene")
    await env.setup_context(LEAD, region=(8, 8), window=(SUMMARY_EPOCH, SUMMARY_MS))
    await env.setup_context(TRAIL, region=(16, 8), window=(SUMMARY_EPOCH, SUMMARY_MS))
    return env, SummarySweep(env, log, monitor, Ledger(env), specs)


async def summary_sweep(dut, name, target, offsets):
    started = time.monotonic()
    env, sweep = await sweep_prepared(dut, name)

    # The first round fills the spectra, and the second is the reference of every later one.
    await sweep.run(0)
    _, first, last, outcome = await sweep.run(1)
    if any(value != "completed" for value in outcome.values()) or None in first.values():
        env.fail(f"reference round: {outcome}, first result bursts {first}")
        env.finish()
    waited = first[TRAIL] - last[TRAIL] - (first[LEAD] - last[LEAD])
    dut._log.info(f"reference from the doorbell: last launches {last}, first result bursts "
                  f"{first}; the trail's summary waited {waited} cycles for the writer")
    if last[TRAIL] - last[LEAD] != SLOT or waited < 32:
        env.fail("the trail job did not end in the slot after the lead job or its summary did "
                 "not wait for the writer, so the case did not run")
    reference = first[target]
    lead_first = first[LEAD]

    lead = 1
    seen = {}
    for iteration, offset in enumerate(offsets, 2):
        accepted, first, last, outcome = await sweep.run(iteration, reference + offset, lead)
        if accepted is None:
            env.fail(f"offset {offset}: no abort write seen")
            continue
        lead += accepted - reference - offset
        actual = accepted - reference
        seen[actual] = outcome[TRAIL]
        dut._log.info(f"abort of context {TRAIL} at {actual:+d}: {outcome}, first result "
                      f"bursts {first}")
        if outcome[LEAD] != "completed":
            env.fail(f"abort of context {TRAIL} at {actual:+d}: context {LEAD} {outcome[LEAD]}")
        elif first[LEAD] != lead_first:
            env.fail(f"abort at {actual:+d}: context {LEAD}'s result bursts from {first[LEAD]}, "
                     f"reference {lead_first}, so the round did not repeat the reference")
        if env.failures:
            break

    missing = [offset for offset in offsets if offset not in seen]
    if missing:
        env.fail(f"offsets {missing} not swept")
    aborted = sorted(k for k, value in seen.items() if value == "aborted")
    completed = sorted(k for k, value in seen.items() if value == "completed")
    dut._log.info(f"trail job aborted at {aborted}, completed at {completed}")
    if target == LEAD and completed:
        env.fail(f"trail job completed for aborts at {completed}, before its summary")
    if target == TRAIL:
        if not aborted or not completed:
            env.fail("the aborts did not fall on both sides of the summary, so the case did "
                     "not run")
        elif max(aborted) > min(completed):
            env.fail(f"outcome not monotonic in the abort offset: aborted at {aborted}, "
                     f"completed at {completed}")
        late = [k for k in aborted if k >= 0]
        if late:
            env.fail(f"aborted although the result bursts had started, at offsets {late}")

    _, _, _, outcome = await sweep.run(len(offsets) + 2)
    if any(value != "completed" for value in outcome.values()):
        env.fail(f"round after the sweep: {outcome}")
    wall_time(env, started)
    env.finish()


# The trail context is aborted around the lead context's first result burst. The trail job
# has not committed and ends aborted, and the lead job's words must be those of the model.
@cocotb.test()
async def abort_around_other_result(dut):
    await summary_sweep(dut, "summaries/abort around other result", LEAD, range(-6, 5))


# The trail context is aborted around its own summary, which waits for the lead context's
# last result burst.
@cocotb.test()
async def abort_around_own_summary(dut):
    await summary_sweep(dut, "summaries/abort around own summary", TRAIL, range(-10, 3))


# RESULT ERROR AT A SPLIT

# The part of a block above its 4 KB or 64 KB boundary gets a bus error, in the lead job while
# the trail job's summary waits, then in the trail job. The failing job gets a failed record
# of cause RESULT and the other job the model's words.
@cocotb.test()
async def result_error_at_split(dut):
    started = time.monotonic()
    env, sweep = await sweep_prepared(dut, "summaries/result error at split")
    await sweep.run(0)
    for iteration, fault in enumerate([LEAD, TRAIL], 1):
        _, first, _, outcome = await sweep.run(iteration, fault=fault)
        dut._log.info(f"bus error in context {fault}: {outcome}, first result bursts {first}")
        if any(rule.count for rule in env.mem.rules):
            env.fail(f"no bus error given to context {fault}, so the case did not run")
        env.mem.clear_errors()
    _, _, _, outcome = await sweep.run(3)
    if any(value != "completed" for value in outcome.values()):
        env.fail(f"round after the errors: {outcome}")
    wall_time(env, started)
    env.finish()
