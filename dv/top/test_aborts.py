import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import First, Lock, ReadOnly, RisingEdge, Timer, ValueChange

import regmap as rm
from axi_memory import QUIET_CYCLES
from brq_model import Cell, Descriptor, Satellite, words
from env import SLOT, Env, job_cycles
from scenes import SatelliteSpec, doppler_cells, fcw_of, make_scene
from seeds import named_random

ABORT_LIMIT = 1024

# A launched slot reaches ncacc only after the 4-cycle source latency and both transforms,
# and each transform takes in a whole 512-cycle block before its first output. A record
# that waits for a slot therefore follows that slot's launch by at least this much.
LAUNCH_TO_RECORD = 4 + 2 * SLOT

# Slack on the launch grid, which the design starts 512 cycles after reset.
GRID_SLACK = 16


def known(handle):
    try:
        return int(handle.value)
    except ValueError:
        return None


class PortLog:
    """Handshakes at the memory master and register writes, counted in cycles of its own.

    The log sleeps while every valid it watches is low and no write response is owed, and
    counts the skipped cycles from the simulation time when a valid or the reset changes.
    """

    def __init__(self, dut):
        self.dut = dut
        self.counted = 0
        self.sampled_at = None      # simulation time of the last sampled cycle
        self.period = None
        self.asleep = False
        self.release = None
        self.bursts = []        # [cycle, address, beats, response cycle, response]
        self.aw_start = []      # (cycle, address), first cycle of each awvalid
        self.ar = []            # (cycle, address, beats)
        self.register_writes = []   # (cycle, address, data), cycle of the later handshake
        self.task = cocotb.start_soon(self._run())

    @property
    def cycle(self):
        if not self.asleep:
            return self.counted
        elapsed = get_sim_time() - self.sampled_at
        return self.counted + max(0, (elapsed - 1) // self.period)

    def _edges_after_sample(self):
        """Rising edges since the last sampled cycle, and whether one of them is now."""
        elapsed = get_sim_time() - self.sampled_at
        count, exact = divmod(elapsed, self.period)
        if count and exact == 0 and self.dut.clk.value != 1:
            return count - 1, False
        return count, bool(count) and exact == 0

    async def _run(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        read_only = ReadOnly()
        self.aw_waiting = False
        self.reg_address = self.reg_data = None
        self.in_reset = True
        quiet = 0
        while True:
            await edge
            await read_only
            self._sample()
            quiet = quiet + 1 if self._idle() else 0
            if quiet < QUIET_CYCLES:
                continue
            quiet = 0

            self.asleep = True
            await First(ValueChange(dut.rst_n), ValueChange(dut.m_axi_awvalid),
                        ValueChange(dut.m_axi_arvalid), ValueChange(dut.m_axi_bvalid),
                        ValueChange(dut.s_axil_awvalid), ValueChange(dut.s_axil_wvalid))
            skipped, at_edge = self._edges_after_sample()
            self.counted += skipped - at_edge
            self.sampled_at += (skipped - at_edge) * self.period
            self.asleep = False

            # A change just after an edge belongs to the cycle that edge starts
            if at_edge:
                await read_only
                self._sample()

    def _idle(self):
        dut = self.dut
        return (self.period is not None and not self.in_reset
                and known(dut.m_axi_awvalid) == 0 and known(dut.m_axi_arvalid) == 0
                and known(dut.m_axi_bvalid) == 0 and known(dut.s_axil_awvalid) == 0
                and known(dut.s_axil_wvalid) == 0
                and all(burst[3] is not None for burst in self.bursts[-8:]))

    def _sample(self):
        dut = self.dut
        now = get_sim_time()
        if self.sampled_at is not None and now > self.sampled_at:
            self.period = now - self.sampled_at if self.period is None else self.period
        self.sampled_at = now
        self.counted += 1

        if known(dut.rst_n) != 1:
            self.in_reset = True
            self.aw_waiting = False
            self.reg_address = self.reg_data = None
            for burst in self.bursts:
                if burst[3] is None:
                    burst[3], burst[4] = self.counted, None
            return
        if self.in_reset:
            self.in_reset = False
            self.release = self.counted

        if known(dut.m_axi_awvalid) == 1:
            address = known(dut.m_axi_awaddr)
            if not self.aw_waiting:
                self.aw_start.append((self.counted, address))
            self.aw_waiting = True
            if known(dut.m_axi_awready) == 1:
                self.bursts.append([self.counted, address, known(dut.m_axi_awlen) + 1, None,
                                    None])
                self.aw_waiting = False
        if known(dut.m_axi_bvalid) == 1 and known(dut.m_axi_bready) == 1:
            open_bursts = [burst for burst in self.bursts if burst[3] is None]
            if open_bursts:
                open_bursts[0][3:] = [self.counted, known(dut.m_axi_bresp)]
        if known(dut.m_axi_arvalid) == 1 and known(dut.m_axi_arready) == 1:
            self.ar.append((self.counted, known(dut.m_axi_araddr), known(dut.m_axi_arlen) + 1))

        if known(dut.s_axil_awvalid) == 1 and known(dut.s_axil_awready) == 1:
            self.reg_address = known(dut.s_axil_awaddr)
        if known(dut.s_axil_wvalid) == 1 and known(dut.s_axil_wready) == 1:
            self.reg_data = known(dut.s_axil_wdata)
        if self.reg_address is not None and self.reg_data is not None:
            self.register_writes.append((self.counted, self.reg_address, self.reg_data))
            self.reg_address = self.reg_data = None

    async def until(self, cycle):
        while self.cycle < cycle:
            steps = self._steps_before_edge(cycle - self.cycle)
            if steps is not None:
                await Timer(steps, "step")
            await RisingEdge(self.dut.clk)

    def _steps_before_edge(self, count):
        """Steps to a quarter period before the count-th rising edge after now."""
        if count < 2 or self.period is None:
            return None
        now = get_sim_time()
        elapsed = now - self.sampled_at
        following = elapsed // self.period + 1
        if elapsed % self.period == 0 and self.dut.clk.value != 1:
            following -= 1
        target = self.sampled_at + (following + count - 1) * self.period
        steps = target - self.period // 4 - now
        return steps if steps > 0 else None

    def writes(self, low, high, after=0):
        """Write bursts into [low, high) taken after a cycle."""
        return [tuple(burst) for burst in self.bursts
                if burst[0] > after and low <= burst[1] < high]

    def first_write_start(self, low, high, after=0):
        starts = [cycle for cycle, address in self.aw_start
                  if cycle > after and low <= address < high]
        return starts[0] if starts else None

    def aborts_all(self):
        controls = {rm.ctx(c, rm.CTX_CTRL) for c in range(rm.NCTX)}
        return [cycle for cycle, reg, data in self.register_writes
                if reg in controls and data & rm.CTL_ABORT]

    def aborts(self, c, after=0):
        address = rm.ctx(c, rm.CTX_CTRL)
        return [cycle for cycle, reg, data in self.register_writes
                if cycle > after and reg == address and data & rm.CTL_ABORT]

    def last_launch_before(self, cycle):
        """Latest slot boundary on the launch grid at or before a cycle, with its slack."""
        first = self.release + SLOT
        if cycle < first - GRID_SLACK:
            return None
        return first + (cycle + GRID_SLACK - first) // SLOT * SLOT + GRID_SLACK


def aborted_record(desc, index):
    return words.record_words(desc.jobid, words.ABORTED, words.NONE, False, desc.nsat, 0, index)


def wall_time(env, started):
    env.dut._log.info(f"wall time {time.monotonic() - started:.1f} s, "
                      f"{env.mem.cycle - env.reset_cycle} cycles after reset")


def result_range(desc):
    return desc.resaddr, desc.resaddr + 64 * desc.nsat


def record_range(env, c):
    base = env.rring_base(c)
    return base, base + 16 * (1 << env.ring_log2[c][1])


def classify(env, c, index, record):
    """Set the expectation of a job that may have been aborted from the status it reports."""
    if words.decode_record(record)["status"] == words.ABORTED:
        env.expect_aborted(c, index)
        return "aborted"
    return "completed"


def record_slot(env, c, index):
    low = env.rring_base(c) + 16 * (index % (1 << env.ring_log2[c][1]))
    return low, low + 16


def check_result_order(env, log, c, index, desc, after):
    """Every result burst is answered before the record burst of the job is issued."""
    results = log.writes(*result_range(desc), after=after)
    records = log.writes(*record_slot(env, c, index), after=after)
    if not records:
        env.fail(f"context {c} job {desc.jobid:#x}: no record burst seen")
        return
    if not results:
        env.fail(f"context {c} job {desc.jobid:#x}: completed with no result burst")
        return
    answered = [burst[3] for burst in results]
    if None in answered or max(answered) >= records[0][0]:
        env.fail(f"context {c} job {desc.jobid:#x}: record burst at cycle {records[0][0]} "
                 f"before the result responses at {answered}")


# COMMIT POINT SWEEP

SWEEP_CONTEXT = 2
SWEEP_EPOCH = 50
SWEEP_PHASE = 32            # doorbell cycle within the slot grid
SWEEP_GAP = 64              # cycles at least from one run's checks to the next doorbell
SWEEP_RESULTS = 0x0080_0000
SWEEP_OFFSETS = range(-20, 21)


def sweep_job(iteration):
    desc = Descriptor(epoch=SWEEP_EPOCH, span=1, nc=1, sats=[Satellite(5)],
                      cells=doppler_cells(0, 8, 500.0, 1, 500.0), threshold=40)
    desc.jobid = 0x5E000000 | iteration << 4
    desc.resaddr = SWEEP_RESULTS + 0x400 * iteration
    return desc


async def sweep_iteration(env, log, iteration, abort_at=None, lead=0):
    """One run of the swept job; returns its outcome and the cycles of its first result
    burst, the abort and the record, counted from its doorbell."""
    c = SWEEP_CONTEXT
    start = log.cycle
    desc = sweep_job(iteration)
    index = env.post(c, desc)

    # Every doorbell is rung at the same phase of the slot grid
    ring_at = log.release + SWEEP_PHASE
    while ring_at < start + SWEEP_GAP:
        ring_at += SLOT
    await log.until(ring_at)
    await env.ring(c)
    accepted = None
    if abort_at is not None:
        await log.until(ring_at + abort_at - lead)
        await env.abort(c)
        aborts = log.aborts(c, after=start)
        accepted = aborts[0] - ring_at if aborts else None

    await env.wait_records(c, 1, job_cycles(desc))
    await env.cycles(SLOT)
    record = await env.take_record(c)
    outcome = classify(env, c, index, record)
    env.check_record(c, record)
    results = log.writes(*result_range(desc), after=start)
    records = log.writes(*record_range(env, c), after=start)
    if len(records) != 1:
        env.fail(f"iteration {iteration}: {len(records)} record bursts, expected one")
    if outcome == "completed":
        check_result_order(env, log, c, index, desc, start)
    elif results:
        env.fail(f"iteration {iteration}: aborted record with result bursts at "
                 f"{[burst[0] - ring_at for burst in results]}")
    result_start = log.first_write_start(*result_range(desc), after=start)
    result_start = None if result_start is None else result_start - ring_at
    return outcome, result_start, accepted, records[0][0] - ring_at if records else None


# The runs share one capture, code load and context, because an aborted job releases its
# cells and spectra and leaves nothing behind for the next job of its context. The first run
# fills the spectrum cache, and the second, which hits it like every later run, finds the
# cycle at which the result bursts start. The commit point, the hand-off of the result inside
# the engine, comes a few cycles earlier. Every later run repeats the second with the abort
# write taken at one offset from that cycle, so the outcomes must be aborted up to some
# offset and completed from there on, and completed from the first result burst at the
# latest. A last run shows that the context still completes a job.
@cocotb.test()
async def abort_around_commit_point(dut):
    started = time.monotonic()
    env = Env(dut, "aborts/commit sweep", latency=(2, 2))
    await env.start()
    log = PortLog(dut)
    specs = [SatelliteSpec(code=5, delay=880.0, doppler=500.0, amplitude=0.4)]
    scene = make_scene("aborts/commit sweep scene", 1, specs)
    c = SWEEP_CONTEXT
    await env.capture(SWEEP_EPOCH, scene.beats, count=1)
    await env.load_code(5, scene.chips[5])
    await env.setup_context(c, region=(8, 4), window=(SWEEP_EPOCH, 1))

    outcome, _, _, _ = await sweep_iteration(env, log, 0)
    if outcome != "completed":
        env.fail(f"first run {outcome}")
    outcome, reference, _, _ = await sweep_iteration(env, log, 1)
    if outcome != "completed" or reference is None:
        env.fail(f"reference run {outcome}, result bursts from {reference}")
        env.finish()
    dut._log.info(f"first result burst {reference} cycles after the doorbell")

    lead = 1
    seen = {}
    for iteration, offset in enumerate(SWEEP_OFFSETS, 2):
        outcome, result_start, accepted, record_at = await sweep_iteration(
            env, log, iteration, abort_at=reference + offset, lead=lead)
        if accepted is None:
            env.fail(f"offset {offset}: no abort write seen")
            continue
        lead += accepted - reference - offset
        actual = accepted - reference
        if outcome == "completed" and result_start != reference:
            env.fail(f"offset {actual}: result bursts from {result_start}, reference {reference}, "
                     "so the run did not repeat the reference")
        seen[actual] = outcome
        if record_at is not None:
            dut._log.info(f"abort at {actual:+d}: {outcome}, record {record_at - accepted} "
                          "cycles after the abort")

    last = len(SWEEP_OFFSETS) + 2
    outcome, result_start, _, _ = await sweep_iteration(env, log, last)
    if outcome != "completed" or result_start != reference:
        env.fail(f"run after the sweep {outcome}, result bursts from {result_start}")
    await env.expect_read(rm.ctx(c, rm.RRING_HEAD), env.host_tail[c], 0xFFFF, "after the sweep")

    offsets = sorted(seen)
    missing = [k for k in SWEEP_OFFSETS if k not in seen]
    if missing:
        env.fail(f"offsets {missing} not swept")
    aborted = [k for k in offsets if seen[k] == "aborted"]
    completed = [k for k in offsets if seen[k] == "completed"]
    if not aborted or not completed:
        env.fail(f"no change of outcome over the sweep: aborted at {aborted}")
    elif max(aborted) > min(completed):
        env.fail(f"outcome not monotonic in the abort offset: aborted at {aborted}, "
                 f"completed at {completed}")
    else:
        dut._log.info(f"aborted up to {max(aborted):+d}, completed from {min(completed):+d}")
    late = [k for k in aborted if k >= 0]
    if late:
        env.fail(f"aborted although the result bursts had started, at offsets {late}")
    wall_time(env, started)
    env.finish()


# RESULT WRITES OUTSTANDING

SLOW_STALL = 0.5
SLOW_LATENCY = (60, 120)


def descriptor_reads(env, log, c, index):
    """Cycles of the read bursts that fetched one descriptor slot."""
    size = 1 << env.ring_log2[c][0]
    low = env.dring_base(c) + 512 * (index % size)
    return [cycle for cycle, address, _ in log.ar if low <= address < low + 512]


async def wait_for_burst(env, log, low, high, which, limit):
    """Cycle of the first or the last burst into [low, high), counting beats to the end."""
    start = log.cycle
    logged = None
    while log.cycle - start < limit:
        if len(log.bursts) != logged:
            logged = len(log.bursts)
            bursts = log.writes(low, high, after=start)
            if which == "first" and bursts:
                return bursts[0]
            if which == "last" and bursts and bursts[-1][1] + 8 * bursts[-1][2] >= high:
                return bursts[-1]
        await RisingEdge(env.dut.clk)
    env.fail(f"no {which} burst into {low:#x} to {high:#x} within {limit} cycles")
    return None


# Six satellites give 48 result words, so the result block takes several bursts on a host
# that stalls every channel and answers each burst after 60 to 120 cycles. The abort comes
# once the job has committed, at its first result burst or while the last one waits for its
# response. The job behind it was accepted long before, has not committed, and is aborted.
@cocotb.test()
@cocotb.parametrize(moment=["first", "last"])
async def abort_with_results_outstanding(dut, moment):
    started = time.monotonic()
    env = Env(dut, f"aborts/results outstanding {moment}", stall=SLOW_STALL,
              latency=SLOW_LATENCY)
    await env.start()
    log = PortLog(dut)
    codes = [20, 21, 22, 23, 24, 25]
    specs = [SatelliteSpec(code=code, delay=170.0 * k + 33.5, doppler=250.0 * (k - 2),
                           amplitude=0.3) for k, code in enumerate(codes)]
    scene = make_scene("aborts/results outstanding scene", 2, specs)
    await env.capture(70, scene.beats, count=2)
    for code in codes:
        await env.load_code(code, scene.chips[code])
    c = 6
    await env.setup_context(c, region=(12, 12), window=(70, 2))

    committed = Descriptor(epoch=70, span=1, nc=1, sats=[Satellite(code) for code in codes],
                           cells=[doppler_cells(k, 12 + k, spec.doppler, 1, 250.0)[0]
                                  for k, spec in enumerate(specs)], threshold=40)
    behind = Descriptor(epoch=70, span=1, nc=2, sats=[Satellite(20)],
                        cells=doppler_cells(0, 18, specs[0].doppler, 2, 250.0), threshold=40)
    first = env.post(c, committed)
    second = env.post(c, behind)
    env.expect_aborted(c, second)
    await env.ring(c)

    low, high = result_range(committed)
    burst = await wait_for_burst(env, log, low, high, moment, job_cycles(committed) + 8000)
    await env.abort(c)
    aborts = log.aborts(c)
    abort_at = aborts[0] if aborts else None
    dut._log.info(f"abort taken at cycle {abort_at}")
    if burst is None or abort_at is None:
        env.fail("the abort was not placed")
        env.finish()

    await env.wait_records(c, 2, job_cycles(committed) + job_cycles(behind) + 8000)
    seen = [env.check_record(c, await env.take_record(c)) for _ in range(2)]
    if seen != [first, second]:
        env.fail(f"records for {seen}, expected {[first, second]}")

    # the abort met result writes still open, and the record waited for all of them
    results = log.writes(low, high)
    answered = [entry[3] for entry in results]
    dut._log.info(f"result bursts at {[entry[0] - abort_at for entry in results]}, answered at "
                  f"{[None if t is None else t - abort_at for t in answered]}, "
                  "cycles from the abort")
    if None in answered or max(answered) <= abort_at:
        env.fail(f"every result burst was answered by the abort at cycle {abort_at}, so the "
                 "case did not run")
    check_result_order(env, log, c, first, committed, 0)
    fetched = descriptor_reads(env, log, c, second)
    if not fetched or fetched[-1] > abort_at - 2 * SLOT:
        env.fail(f"the job behind was fetched at {fetched}, not well before the abort at "
                 f"{abort_at}, so it may not have been accepted")
    if log.writes(*result_range(behind)):
        env.fail("the aborted job behind wrote its result block")

    # the context goes on
    again = Descriptor(epoch=70, span=2, nc=1, sats=[Satellite(22), Satellite(24)],
                       cells=[doppler_cells(0, 14, specs[2].doppler, 1, 250.0)[0],
                              doppler_cells(1, 16, specs[4].doppler, 1, 250.0)[0]],
                       threshold=40)
    await env.run_jobs(c, [again])
    wall_time(env, started)
    env.finish()


# ABORT DURING A LONG FOLD

LONG_EPOCH = 200
LONG_MS = 21
LONG_CODE = 9
SHORT_CODE = 14
FOLD_CYCLES = 128 * 20         # 40,960 samples on 16 lanes

# The first long fold starts within about a slot of the fetch, and the next one after a
# short block of each other context.
FOLD_DELAY = 1200
FOLD_STEP = FOLD_CYCLES + 3 * 128


def long_fold_specs():
    return [SatelliteSpec(code=LONG_CODE, delay=1400.5, doppler=-1000.0, amplitude=0.12),
            SatelliteSpec(code=SHORT_CODE, delay=260.0, doppler=1750.0, amplitude=0.4)]


async def long_fold_prepared(env, name, short_contexts):
    specs = long_fold_specs()
    scene = make_scene(name, LONG_MS, specs)
    await env.capture(LONG_EPOCH, scene.beats, count=LONG_MS)
    for spec in specs:
        await env.load_code(spec.code, scene.chips[spec.code])
    await env.setup_context(0, region=(0, 4), window=(LONG_EPOCH, 20))
    for c in short_contexts:
        await env.setup_context(c, region=(4 * c, 4), window=(LONG_EPOCH, LONG_MS))

    # a short job first, so the long jobs find their spectrum cached and start on a fold
    warm = Descriptor(epoch=LONG_EPOCH, span=1, nc=1, sats=[Satellite(LONG_CODE)],
                      cells=[doppler_cells(0, 3, specs[0].doppler, 1, 250.0)[0]], threshold=40)
    await env.run_jobs(0, [warm])
    return specs


def long_job(specs, cells=3, first_cell=0):
    return Descriptor(epoch=LONG_EPOCH, span=20, nc=1, sats=[Satellite(LONG_CODE)],
                      cells=doppler_cells(0, first_cell, specs[0].doppler, cells, 50.0),
                      threshold=32)


def short_jobs(specs, c, count):
    return [Descriptor(epoch=LONG_EPOCH + 2 * k, span=1, nc=2, sats=[Satellite(SHORT_CODE)],
                       cells=doppler_cells(0, 4 * c + k % 2, specs[1].doppler, 2, 500.0),
                       threshold=40) for k in range(count)]


def abort_figure(env, log, c, abort_at, count=1):
    """Upper bound on the start of the aborted jobs' last slot, in cycles after the abort."""
    records = log.writes(*record_range(env, c), after=abort_at)
    if len(records) < count:
        env.fail(f"context {c}: {len(records)} record bursts after the abort, expected {count}")
        return None
    record_at = records[count - 1][0]
    boundary = log.last_launch_before(record_at - LAUNCH_TO_RECORD)
    if boundary is None:
        env.dut._log.info(f"context {c}: aborted record {record_at - abort_at} cycles after the "
                          "abort, before any slot could have passed the chain")
        return None
    figure = boundary - abort_at
    env.dut._log.info(f"context {c}: aborted record {record_at - abort_at} cycles after the "
                      f"abort, so its last slot started at most {figure} cycles after it "
                      f"(limit {ABORT_LIMIT})")
    if figure > ABORT_LIMIT:
        env.fail(f"context {c}: a slot of the aborted job may have started {figure} cycles "
                 f"after the abort, limit {ABORT_LIMIT}")
    return figure


# Context 0 runs one job of three 20 ms blocks beside a context of 1 ms jobs, and the abort
# comes about 1,000 cycles into the first or the second long fold. Without a cancel that fold
# would go on for more than 1,024 cycles after the abort.
@cocotb.test()
@cocotb.parametrize(fold=[0, 1])
async def abort_in_long_fold(dut, fold):
    started = time.monotonic()
    env = Env(dut, f"aborts/long fold {fold}")
    await env.start()
    log = PortLog(dut)
    specs = await long_fold_prepared(env, "aborts/long fold scene", [1])

    doomed = long_job(specs)
    beside = short_jobs(specs, 1, 3)
    doomed_index = env.post(0, doomed)
    env.expect_aborted(0, doomed_index)
    beside_indices = [env.post(1, desc) for desc in beside]
    await env.ring(0)
    await env.ring(1)

    start = log.cycle
    while not descriptor_reads(env, log, 0, doomed_index) and log.cycle - start < 4000:
        await env.cycles(4)
    fetched = descriptor_reads(env, log, 0, doomed_index)
    if not fetched:
        env.fail("the long job was not fetched")
        env.finish()
    await log.until(fetched[-1] + FOLD_DELAY + FOLD_STEP * fold)
    await env.abort(0)
    abort_at = log.aborts(0)[-1]

    await env.wait_records(0, 1, ABORT_LIMIT + 8 * SLOT)
    abort_figure(env, log, 0, abort_at)
    env.check_record(0, await env.take_record(0))

    seen = await env.collect(1, len(beside), sum(job_cycles(d) for d in beside) + 4 * FOLD_CYCLES)
    if seen != beside_indices:
        env.fail(f"context 1: records for {seen}, expected {beside_indices}")

    # the freed cells run a long job again
    await env.run_jobs(0, [long_job(specs, cells=2, first_cell=1)])
    wall_time(env, started)
    env.finish()


# Context 0 runs two 20 ms jobs while contexts 1 to 3 run 1 ms jobs. With the abort, it
# comes in the second long fold and ends both long jobs. The model is schedule-free, so
# matching it is matching the same run without the abort.
@cocotb.test()
@cocotb.parametrize(abort=[False, True])
async def long_and_short_contexts(dut, abort):
    started = time.monotonic()
    env = Env(dut, f"aborts/long and short {abort}")
    await env.start()
    log = PortLog(dut)
    short_contexts = [1, 2, 3]
    specs = await long_fold_prepared(env, "aborts/long and short scene", short_contexts)

    long_jobs = [long_job(specs), long_job(specs, cells=1, first_cell=3)]
    long_indices = [env.post(0, desc) for desc in long_jobs]
    short = {c: short_jobs(specs, c, 2) for c in short_contexts}
    short_indices = {c: [env.post(c, desc) for desc in descs] for c, descs in short.items()}
    for c in [0] + short_contexts:
        await env.ring(c)

    limit = sum(job_cycles(d) for descs in short.values() for d in descs)
    limit += sum(job_cycles(d) for d in long_jobs) + 6 * FOLD_CYCLES
    if abort:
        start = log.cycle
        while not descriptor_reads(env, log, 0, long_indices[0]) and log.cycle - start < 4000:
            await env.cycles(4)
        fetched = descriptor_reads(env, log, 0, long_indices[0])
        await log.until((fetched[-1] if fetched else log.cycle) + FOLD_DELAY + FOLD_STEP)
        behind = descriptor_reads(env, log, 0, long_indices[1])
        if not behind or behind[-1] > log.cycle - 2 * SLOT:
            env.fail(f"the second long job was fetched at {behind}, not before the abort")
        for index in long_indices:
            env.expect_aborted(0, index)
        await env.abort(0)
        abort_at = log.aborts(0)[-1]
        await env.wait_records(0, 2, ABORT_LIMIT + 8 * SLOT)
        abort_figure(env, log, 0, abort_at, count=2)

    seen = await env.collect(0, len(long_jobs), limit)
    if seen != long_indices:
        env.fail(f"context 0: records for {seen}, expected {long_indices}")
    for c in short_contexts:
        seen = await env.collect(c, len(short[c]), limit)
        if seen != short_indices[c]:
            env.fail(f"context {c}: records for {seen}, expected {short_indices[c]}")
    if abort:
        await env.run_jobs(0, [long_job(specs, cells=2)])
    wall_time(env, started)
    env.finish()


# RANDOM SOAK

SOAK_EPOCH = 1000
SOAK_MS = 8
SOAK_CODES = [1, 2, 3, 4, 5, 6]
MISSING_CODE = 30
SOAK_ACTIVE = 20000            # cycles of random host activity
SOAK_JOBS = 10                 # per context, so that neither ring of 16 wraps
SOAK_POLL = 256
RATES = [0x7FE00000, 0x7FE00000, 0x80200000, 0x7FA00000]

# An abort write takes effect a few cycles after its acceptance, so a fetch that starts
# this soon after it may still be ended by it.
ABORT_SLACK = 16

SOAK_HOSTS = {
    1: dict(stall=0.1, latency=(1, 8), errors=False),
    2: dict(stall=0.5, latency=(30, 90), errors=False),
    3: dict(stall=0.3, latency=(10, 40), errors=True),
}

# Record delay bound. A slot is idle only when no context is backlogged, so between a job's
# doorbell and its record every slot goes to a job that is live in that time or waits on
# one: a fill per satellite, one slot per block of up to 3 ms and one more per 512 cycles
# of fold beyond, and the result buffer that a job holds for its final pass and hand-off.
# The write channel carries one burst at a time, so every live job's result and record
# bursts count too. On top come the job's own fetch and record bursts, a slot each to wait
# for the grant and the launch, and the 2,220 cycles from the launch of a last block to
# its hand-off.
LAUNCH_TO_HANDOFF = 2220
RESULT_BUFFER_SLOTS = 2


def host_burst(host):
    return host["latency"][1] + 2 * int(16 / (1 - host["stall"]) + 1) + 32


def block_slots(span):
    return 1 if span <= 3 else -(-128 * span // SLOT) + 1


def job_cost(desc, accepted, host):
    bursts = -(-8 * desc.nsat // 16) + 1
    if not accepted:
        return host_burst(host)
    slots = desc.nsat + len(desc.cells) * desc.nc * block_slots(desc.span) + RESULT_BUFFER_SLOTS
    return SLOT * slots + host_burst(host) * bursts


def soak_scene(name):
    rng = named_random(name + "/sats")
    specs = [SatelliteSpec(code=code, delay=rng.uniform(0, 2048), doppler=rng.uniform(-2000, 2000),
                           amplitude=rng.uniform(0.2, 0.4)) for code in SOAK_CODES]
    return specs, make_scene(name, SOAK_MS, specs)


def soak_job(rng, c, dopplers):
    span = rng.choice([1, 1, 1, 2, 3, 4, 8])
    nc = rng.randint(1, min(2, SOAK_MS // span))
    epoch = SOAK_EPOCH + rng.randint(0, SOAK_MS - nc * span)
    nsat = rng.choice([1, 1, 2])
    codes = rng.sample(SOAK_CODES, nsat)
    counts = [1] * nsat
    for _ in range(rng.randint(nsat, 3) - nsat):
        counts[rng.randrange(nsat)] += 1
    ids = rng.sample(range(4 * c, 4 * c + 4), sum(counts))
    cells = []
    for sat, count in enumerate(counts):
        centre = dopplers[codes[sat]] + rng.uniform(-200, 200)
        for k in range(count):
            cells.append(Cell(sat, ids[len(cells)], fcw_of(centre + (k - count // 2) * 500.0)))
    desc = Descriptor(epoch=epoch, span=span, nc=nc,
                      sats=[Satellite(code, rng.choice(RATES)) for code in codes],
                      cells=cells, threshold=40)

    # one job in eight fails validation
    if rng.random() < 0.125:
        kind = rng.choice(["region", "code", "window"])
        if kind == "region":
            desc.cells[0].cell = (4 * c + 4 + rng.randrange(28)) % 32
        elif kind == "code":
            desc.sats[0].code = MISSING_CODE
        else:
            desc.epoch = SOAK_EPOCH + SOAK_MS
    return desc


class Soak:
    def __init__(self, env, log, rng, host):
        self.env = env
        self.log = log
        self.rng = rng
        self.host = host
        self.want = [True] * rm.NCTX
        self.next_record = [0] * rm.NCTX
        self.result_faults = set()          # (context, index)
        self.fetch_faults = {}              # (context, index) -> cycle of injection
        self.done = {}                      # (context, index) -> (status, record, fetch, desc)
        self.control = [Lock() for _ in range(rm.NCTX)]
        self.toggles = []
        self.dopplers = {}
        self.stopping = False

    # HOST ACTIONS

    def outstanding(self, c):
        return (self.env.host_head[c] - self.next_record[c]) & 0xFFFF

    def post(self, c, fault=None):
        env = self.env
        if env.host_head[c] >= SOAK_JOBS:
            return None
        index = env.host_head[c]
        if fault == "fetch":
            low = env.dring_base(c) + 512 * index
            env.mem.inject("read", low, low + 512, count=1)
            self.fetch_faults[(c, index)] = self.log.cycle
        desc = soak_job(self.rng, c, self.dopplers)
        env.post(c, desc)
        if fault == "result" and env.posted[c][index][2] is not None:
            env.mem.inject("write", desc.resaddr, desc.resaddr + 64 * desc.nsat, count=1)
            self.result_faults.add((c, index))
        return index

    async def toggle(self, c):
        async with self.control[c]:
            self.want[c] = False
            await self.env.enable(c, False)
        await self.env.cycles(self.rng.randint(500, 4000))
        async with self.control[c]:
            self.want[c] = True
            await self.env.enable(c, True)

    async def drive(self, until):
        env, rng = self.env, self.rng
        actions = ["post", "hold", "ring", "abort", "toggle"]
        weights = [40, 10, 10, 25, 10]
        if self.host["errors"]:
            actions.append("fault")
            weights.append(15)
        while self.log.cycle < until:
            await env.cycles(rng.randint(100, 1500))
            c = rng.randrange(rm.NCTX)
            action = rng.choices(actions, weights)[0]
            if action in ("post", "hold"):
                for _ in range(rng.randint(1, 2)):
                    self.post(c)
                if action == "post":
                    await env.ring(c)
            elif action == "ring":
                await env.ring(c)
            elif action == "abort" and self.outstanding(c):
                async with self.control[c]:
                    await env.abort(c)
            elif action == "toggle" and self.want[c]:
                self.toggles.append(cocotb.start_soon(self.toggle(c)))
            elif action == "fault":
                self.post(c, rng.choice(["fetch", "result"]))
                await env.ring(c)

    # RECORDS

    async def consume(self):
        env = self.env
        while not self.stopping:
            await env.cycles(SOAK_POLL)
            for c in range(rm.NCTX):
                status = await env.read(rm.ctx(c, rm.CTX_STATUS))
                if status & rm.CTXST_ERROR:
                    await self.recover(c)
                head = await env.read(rm.ctx(c, rm.RRING_HEAD))
                while env.host_tail[c] != head:
                    self.judge(c, await env.take_record(c))

    async def recover(self, c):
        env = self.env
        info = await env.read(rm.ctx(c, rm.ERR_INFO))
        tail = await env.read(rm.ctx(c, rm.DRING_TAIL))
        if (c, info & 0xFFFF) not in self.fetch_faults or info >> 16 & 1 or tail != info & 0xFFFF:
            env.fail(f"context {c}: error state with ERR_INFO {info:#x}, DRING_TAIL {tail}, "
                     f"descriptor fetch faults at {sorted(self.fetch_faults)}")
        async with self.control[c]:
            if self.want[c]:
                await env.enable(c, False)
                await env.enable(c, True)

    def fetch_start(self, c, index, before):
        """First read burst of the last fetch of a descriptor slot before a cycle."""
        reads = [cycle for cycle in descriptor_reads(self.env, self.log, c, index)
                 if cycle < before]
        if not reads:
            return None
        start = reads[-1]
        for cycle in reversed(reads[:-1]):
            if start - cycle > 2 * SLOT:
                break
            start = cycle
        return start

    def judge(self, c, record):
        env, log = self.env, self.log
        fields = words.decode_record(record)
        index = fields["index"]
        if index != self.next_record[c]:
            env.fail(f"context {c}: record for descriptor {index}, expected {self.next_record[c]}")
        self.next_record[c] = max(self.next_record[c], index + 1)
        if index not in env.posted[c]:
            env.fail(f"context {c}: record for descriptor {index}, which has no open job: {fields}")
            return
        desc, expected, result, _ = env.posted[c].pop(index)
        bursts = log.writes(*record_slot(env, c, index))
        record_at = bursts[0][0] if bursts else log.cycle
        fetched = self.fetch_start(c, index, record_at)
        results = log.writes(*result_range(desc))
        committed = results[0][0] if results else record_at
        aborts = [t for t in log.aborts(c) if fetched is not None
                  and fetched <= t + ABORT_SLACK and t < committed]
        status = fields["status"]
        self.done[(c, index)] = (status, record_at, fetched, desc)
        saturation = 1 << 40

        if status == words.ABORTED:
            may_saturate = words.decode_record(expected)["saturated"]
            want = aborted_record(desc, index)
            mask = ~saturation if may_saturate else ~0
            if not aborts:
                env.fail(f"context {c} job {index}: aborted, but no abort came between its fetch "
                         f"at {fetched} and its commit at {committed}; aborts at {log.aborts(c)}")
            if [record[0] & mask, record[1]] != [want[0] & mask, want[1]]:
                env.fail(f"context {c} job {index}: aborted record {fields}")
            if results:
                env.fail(f"context {c} job {index}: aborted with result bursts at "
                         f"{[entry[0] for entry in results]}")
            return
        if (c, index) in self.result_faults:
            want = words.record_words(desc.jobid, words.FAILED, words.RESULT, False, desc.nsat, 0,
                                      index)
            if [record[0] & ~saturation, record[1]] != want:
                env.fail(f"context {c} job {index}: record {fields} after a result bus error, "
                         f"expected {words.decode_record(want)}")
            return
        if record != expected:
            env.fail(f"context {c} job {index}: record {fields}, expected "
                     f"{words.decode_record(expected)}")
        count = 8 * desc.nsat
        if result is None:
            if results:
                env.fail(f"context {c} job {index}: result bursts for a job that was not completed")
        else:
            env.compare_result(c, index, desc, env.mem.read_words(desc.resaddr, count), result)
            check_result_order(env, log, c, index, desc, 0)

    # BOUND

    def started(self, c, index, fetched):
        """Doorbell of a job, or the later enable that let its fetch go."""
        head = rm.ctx(c, rm.DRING_HEAD)
        control = rm.ctx(c, rm.CTX_CTRL)
        writes = self.log.register_writes
        rung = [t for t, reg, data in writes if reg == head and data > index]
        start = rung[0] if rung else None
        if start is None or fetched is None:
            return start
        enables = [t for t, reg, data in writes if reg == control and start < t < fetched
                   and data & rm.CTL_ENABLE and not data & rm.CTL_ABORT]
        return enables[-1] if enables else start

    def check_bound(self):
        env, host = self.env, self.host
        jobs = []
        for (c, index), (status, record_at, fetched, desc) in self.done.items():
            start = self.started(c, index, fetched)
            if start is None:
                env.fail(f"context {c} job {index}: record with no doorbell seen")
                continue
            accepted = status != words.REJECTED
            jobs.append((c, index, start, record_at, job_cost(desc, accepted, host)))
        fixed = 2 * SLOT + LAUNCH_TO_HANDOFF + 2 * host_burst(host)
        worst = None
        for c, index, start, end, _ in jobs:
            live = sum(cost for _, _, s, e, cost in jobs if s < end and e > start)
            bound = fixed + live
            elapsed = end - start
            if worst is None or elapsed / bound > worst[0]:
                worst = (elapsed / bound, elapsed, bound, c, index)
            if elapsed > bound:
                env.fail(f"context {c} job {index}: record {elapsed} cycles after its doorbell, "
                         f"bound {bound}")
        longest = max((end - start for _, _, start, end, _ in jobs), default=None)
        if worst:
            env.dut._log.info(f"longest record delay {longest} cycles; closest to its bound: "
                              f"context {worst[3]} job {worst[4]}, {worst[1]} of {worst[2]} "
                              f"cycles ({100 * worst[0]:.0f} %)")


@cocotb.test()
@cocotb.parametrize(seed=sorted(SOAK_HOSTS))
async def random_soak(dut, seed):
    started = time.monotonic()
    host = SOAK_HOSTS[seed]
    name = f"aborts/soak {seed}"
    env = Env(dut, name, stall=host["stall"], latency=host["latency"])
    await env.start()
    log = PortLog(dut)
    rng = named_random(name + "/host")
    specs, scene = soak_scene(name)
    await env.capture(SOAK_EPOCH, scene.beats, count=SOAK_MS)
    for spec in specs:
        await env.load_code(spec.code, scene.chips[spec.code])
    weights = [rng.randint(1, 32) for _ in range(rm.NCTX)]
    for c in range(rm.NCTX):
        await env.setup_context(c, region=(4 * c, 4), window=(SOAK_EPOCH, SOAK_MS), dring_log2=4,
                                rring_log2=4, weight=weights[c])
    dut._log.info(f"weights {weights}, host {host}")

    soak = Soak(env, log, rng, host)
    soak.dopplers = {spec.code: spec.doppler for spec in specs}
    consumer = cocotb.start_soon(soak.consume())
    await soak.drive(log.cycle + SOAK_ACTIVE)

    # every context enabled and rung, then every job must end
    for task in soak.toggles:
        await task
    for c in range(rm.NCTX):
        async with soak.control[c]:
            if not env.enabled[c]:
                await env.enable(c, True)
        await env.ring(c)
    remaining = [desc for c in range(rm.NCTX) for desc, _, _, _ in env.posted[c].values()]
    limit = sum(job_cycles(desc) for desc in remaining) + 8 * SLOT
    finish = log.cycle + limit
    while any(env.posted[c] for c in range(rm.NCTX)) and log.cycle < finish:
        await env.cycles(SLOT)
    await env.cycles(2 * SLOT)
    soak.stopping = True
    await consumer

    # exactly one record for every job, and nothing more
    for c in range(rm.NCTX):
        if env.posted[c]:
            env.fail(f"context {c}: no record within {limit} cycles for jobs "
                     f"{sorted(env.posted[c])}")
        posted = env.host_head[c]
        await env.expect_read(rm.ctx(c, rm.RRING_HEAD), posted, 0xFFFF, f"context {c}")
        await env.expect_read(rm.ctx(c, rm.DRING_TAIL), posted, 0xFFFF, f"context {c}")
        bursts = len(log.writes(*record_range(env, c)))
        if bursts != posted:
            env.fail(f"context {c}: {bursts} record bursts for {posted} jobs")

    outcomes = {}
    for status, _, _, _ in soak.done.values():
        outcomes[status] = outcomes.get(status, 0) + 1
    names = {words.DONE: "completed", words.REJECTED: "rejected", words.ABORTED: "aborted",
             words.FAILED: "failed"}
    dut._log.info("records: " + ", ".join(f"{count} {names[status]}"
                                          for status, count in sorted(outcomes.items()))
                  + f"; {len(log.aborts_all())} aborts, {len(soak.toggles)} disables, "
                  f"{len(soak.fetch_faults)} fetch and {len(soak.result_faults)} result errors")
    soak.check_bound()
    wall_time(env, started)
    env.finish()
