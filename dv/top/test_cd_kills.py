import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, ValueChange

from brq_model import cd, words
from env import HOST_LATENCY, SLOT
from test_cd import (ABORT_BOUND, CD_PARAMETER, COLLECTIVE_WORDS, KILLED_JOB_GRID, SHORT_GRID,
                     SWEPT_JOB_GRID, CdPortLog, abort_in_cycle, captured, cd_env, cd_job,
                     cd_job_cycles, check_cd_record, check_either_outcome, find_unit,
                     geometry_table, geometry_toward, post_cd, sky_phases, sky_specs, truth_in,
                     wall_time, wait_for_last_scan)

needs_cd_build = cocotb.skipif(CD_PARAMETER is False, reason="needs the CD build")

# Every job of this module gets a result block of its own, because the checks of an aborted
# job look for writes to its block over the whole run.
KILL_RESULTS = 0x0090_0000

# Cycles from the writer's take-up of cd's offer, the commit point, to its first take of the
# words. The host of these tests never stalls and the engine owes at most two write bursts,
# so the address channel never stalls and the first take comes exactly this late.
TAKE_UP_LEAD = 6


class HandOffLog(CdPortLog):
    """CdPortLog with the start and end of every hand-off, job entries, geometry beats and
    the abort pulses at sched."""

    def __init__(self, env):
        super().__init__(env)
        self.starts = []        # (cycle, ctx, job) of each job's first offered word
        self.takes = []         # (cycle, ctx, job) of each job's first accepted word
        self.ends = []          # (cycle, ctx, job) of each accepted last word
        self.entries = []       # (cycle, ctx, job, state) of each job_valid
        self.last_beats = []    # (cycle, address) of the last beat of each geometry read
        self.requests = []      # (cycle, address) of each accepted geometry request
        self.aborts = []        # (cycle, ctx) of each ctx_abort pulse
        self.sched = find_unit(env.dut, {"ctx_abort", "kill_valid"}, "sched")
        for task in (self._hand_offs(), self._entries(), self._requests(), self._beats(),
                     self._aborts()):
            cocotb.start_soon(task)

    async def _hand_offs(self):
        cd_unit, clock = self.cd, self.env.dut.clk
        current = taken = None
        while True:
            await RisingEdge(cd_unit.m_res_valid)
            await ReadOnly()
            while int(cd_unit.m_res_valid.value):
                owner = (int(cd_unit.m_res_ctx.value), int(cd_unit.m_res_job.value))
                if owner != current:
                    self.starts.append((self.env.mem.cycle, *owner))
                    current = owner
                if int(cd_unit.m_res_ready.value):
                    if taken != owner:
                        self.takes.append((self.env.mem.cycle, *owner))
                        taken = owner
                    if int(cd_unit.m_res_last.value):
                        self.ends.append((self.env.mem.cycle, *owner))
                        current = taken = None
                await RisingEdge(clock)
                await ReadOnly()

    async def _entries(self):
        cd_unit = self.cd
        while True:
            await RisingEdge(cd_unit.job_valid)
            await ReadOnly()
            self.entries.append((self.env.mem.cycle, int(cd_unit.job_ctx.value),
                                 int(cd_unit.job_job.value), int(cd_unit.job_state.value)))

    async def _requests(self):
        cd_unit, clock = self.cd, self.env.dut.clk
        while True:
            await RisingEdge(cd_unit.geo_rd_req_valid)
            await ReadOnly()
            while int(cd_unit.geo_rd_req_valid.value):
                if int(cd_unit.geo_rd_req_ready.value):
                    self.requests.append((self.env.mem.cycle, int(cd_unit.geo_rd_req_addr.value)))
                await RisingEdge(clock)
                await ReadOnly()

    async def _beats(self):
        cd_unit, clock = self.cd, self.env.dut.clk
        while True:
            await RisingEdge(cd_unit.geo_rd_valid)
            await ReadOnly()
            while int(cd_unit.geo_rd_valid.value):
                if (int(cd_unit.geo_rd_ready.value) and int(cd_unit.geo_rd_last.value)
                        and self.requests):
                    self.last_beats.append((self.env.mem.cycle, self.requests[-1][1]))
                await RisingEdge(clock)
                await ReadOnly()

    async def _aborts(self):
        pulses = self.sched.ctx_abort
        while True:
            await ValueChange(pulses)
            await ReadOnly()
            value = int(pulses.value)
            self.aborts.extend((self.env.mem.cycle, c) for c in range(len(pulses))
                               if value >> c & 1)

    def abort_of(self, c, since):
        found = [a for a in self.aborts if a[1] == c and a[0] >= since]
        return found[0][0] if found else None

    def start_of(self, c, since):
        found = [s for s in self.starts if s[1] == c and s[0] >= since]
        return found[0][0] if found else None

    def take_of(self, c, since):
        found = [t for t in self.takes if t[1] == c and t[0] >= since]
        return found[0][0] if found else None

    def end_of(self, c, since):
        found = [e for e in self.ends if e[1] == c and e[0] >= since]
        return found[0][0] if found else None


# HELPERS

STATUS_NAMES = {words.DONE: "completed", words.REJECTED: "rejected", words.ABORTED: "aborted",
                words.FAILED: "failed"}


def post_accepted(env, c, desc, geometry):
    """Post a CD job that the model accepts and completes."""
    index = post_cd(env, c, desc, geometry)
    expected = words.decode_record(env.posted[c][index][1])
    if expected["status"] != words.DONE:
        env.fail(f"context {c} job {index}: the model gives status {expected['status']} cause "
                 f"{expected['cause']}, so the case did not run")
        env.finish()
    return index


def own_result_block(desc, serial):
    desc.resaddr = KILL_RESULTS + 0x800 * serial
    return desc


def reads_since(env, c, index, since):
    table = geometry_table(c, index)
    return [entry for entry in env.mem.read_log
            if table <= entry[1] < table + 0x80 and entry[0] >= since]


def collective_writes(env, desc, since):
    start = desc.resaddr + 64 * desc.nsat
    end = start + 8 * (COLLECTIVE_WORDS + desc.nsat)
    return [entry[0] for entry in env.mem.write_log
            if start <= entry[1] < end and entry[0] >= since]


async def take_round(env, jobs, indices, since, text):
    """Wait for one record per job, check each and return the outcome by key."""
    counts = {}
    for c, _, _ in jobs.values():
        counts[c] = counts.get(c, 0) + 1
    limit = sum(cd_job_cycles(desc, 3) for _, desc, _ in jobs.values()) + ABORT_BOUND
    for c, count in counts.items():
        await env.wait_records(c, count, limit)
    await env.cycles(2 * SLOT)
    by_index = {(c, indices[key]): key for key, (c, _, _) in jobs.items()}
    outcome = {}
    for c, count in counts.items():
        records = [cycle for cycle in env.record_cycles(c) if cycle >= since]
        if len(records) != count:
            env.fail(f"{text}: context {c} has {len(records)} records for {count} jobs")
            env.finish()
        for _ in range(count):
            record = await env.take_record(c)
            key = by_index.get((c, record[1] & 0xFFFF))
            status = words.decode_record(record)["status"]
            check_either_outcome(env, c, record)
            if key is not None:
                outcome[key] = STATUS_NAMES[status]
    return outcome


def check_reads(env, jobs, indices, outcome, since, text):
    """A completed job reads its own table once, as K beats."""
    for key, (c, desc, _) in jobs.items():
        reads = reads_since(env, c, indices[key], since)
        if outcome.get(key) == "completed" and [(r[1], r[2]) for r in reads] != \
                [(geometry_table(c, indices[key]), desc.nsat)]:
            env.fail(f"{text}: job {key} completed with geometry reads "
                     f"{[(hex(r[1]), r[2]) for r in reads]}")


async def run_after(env, c, name, epoch, codes, first_cell, phases, serial):
    """Two CD jobs of a context after a kill, so that both scan states serve once more."""
    since = env.mem.cycle
    jobs, indices = {}, {}
    for number in range(2):
        job_name = f"{name} after {number}"
        desc = own_result_block(cd_job(epoch, codes, first_cell, SHORT_GRID, nc=1),
                                serial + number)
        geometry = geometry_toward(job_name, phases, (0, 0, 0))
        jobs[number] = (c, desc, geometry)
        indices[number] = post_accepted(env, c, desc, geometry)
    await env.ring(c)
    outcome = await take_round(env, jobs, indices, since, name)
    if set(outcome.values()) != {"completed"}:
        env.fail(f"{name}: jobs after the kill ended {outcome}")
    check_reads(env, jobs, indices, outcome, since, name)


# THREE JOBS OF ONE CONTEXT OVER THE HAND-OFF

QUEUE_EPOCH = 1100
QUEUE_CODES = [6, 11, 14, 23, 26, 2, 9, 17, 20, 29]
CHAIN, BESIDE = 3, 1

# Kill cycles at cd, counted from the start of X0's last scan slot, when its state is
# restored, and from X0's first offer in the reference round, when its hand-off entry is
# popped, then abort cycles at sched, counted from the writer's take-up of X0's offer in the
# reference round, the commit point
CHAIN_KILLS = (("scan", 1), ("offer", -2), ("take-up", 0), ("take-up", 1))


def chain_jobs(name, number, phases, serial):
    """X0 of eight satellites, X1 and X2 of two in context 3, and Y of two satellites and two
    scan slots in context 1."""
    plan = {"X0": (CHAIN, slice(0, 8), 8, SWEPT_JOB_GRID),
            "X1": (CHAIN, slice(0, 2), 16, SWEPT_JOB_GRID),
            "X2": (CHAIN, slice(2, 4), 8, SWEPT_JOB_GRID),
            "Y": (BESIDE, slice(8, 10), 4, KILLED_JOB_GRID)}
    jobs = {}
    for position, (key, (c, sats, first_cell, params)) in enumerate(plan.items()):
        job_name = f"{name} {number} {key}"
        desc = own_result_block(cd_job(QUEUE_EPOCH, QUEUE_CODES[sats], first_cell, params, nc=1),
                                serial + position)
        jobs[key] = (c, desc, geometry_toward(job_name, phases[sats], truth_in(job_name, params)))
    return jobs


# Context 3 holds three CD jobs, X0, X1 and X2. X0 has eight satellites and two scan slots,
# and X2 is granted before X0's last scan slot reaches cd, so X2 waits for X0's scan state.
# Context 1 runs a job Y beside them. Context 3 is aborted with its kill reaching cd at the
# start of X0's last scan slot and two cycles before X0's first offer, and with the abort
# reaching sched in the cycle of the writer's take-up of X0's offer and in the cycle after.
# X1 and X2 must end aborted, X0 aborted when the abort reached sched by the take-up and
# completed with the model's words otherwise, and Y complete with the model's words. Both
# scan states of context 3 then serve a job each.
@needs_cd_build
@cocotb.test()
async def abort_of_chain_over_hand_off(dut):
    started = time.monotonic()
    name = "chain over hand-off"
    env = await cd_env(dut, f"cd kills/{name}", latency=HOST_LATENCY)
    phases = sky_phases(name, len(QUEUE_CODES))
    await captured(env, f"cd kills/{name} scene", QUEUE_EPOCH, 1,
                   sky_specs(QUEUE_CODES, phases, strong=3))
    await env.setup_context(CHAIN, region=(8, 12), window=(QUEUE_EPOCH, 1))
    await env.setup_context(BESIDE, region=(4, 4), window=(QUEUE_EPOCH, 1))
    ports = HandOffLog(env)
    serial = 0
    latency = 5         # abort write to kill at cd, measured from then on
    reach = 2           # abort write to its pulse at sched, measured from then on

    async def run_once(number, kind=None, offset=None):
        """Returns the outcome by job, and cycles counted from X0's last scan slot. The start
        of that slot is foreseen from the reference round for kills counted from it."""
        nonlocal serial, latency, reach
        since = env.mem.cycle
        text = f"{name} {number}"
        jobs = chain_jobs(name, number, phases, serial)
        serial += len(jobs)
        indices = {key: post_accepted(env, c, desc, geometry) for key, (c, desc, geometry) in
                   jobs.items()}
        await env.to_slot_phase(32)
        rung = env.mem.cycle
        await env.ring(CHAIN)
        await env.ring(BESIDE)
        foreseen = None
        if kind == "scan":
            foreseen = rung + reference["lead"]
        else:
            foreseen, _, _, _ = await wait_for_last_scan(env, ports, CHAIN, since,
                                                         cd_job_cycles(jobs["X0"][1], 3), text)
        killed = written = reached = mask = None
        if kind is not None:
            env.expect_aborted(CHAIN, indices["X1"])
            env.expect_aborted(CHAIN, indices["X2"])
            target = foreseen + offset + (0 if kind == "scan" else reference[kind])
            lead = reach if kind == "take-up" else latency
            written, killed = await abort_in_cycle(env, ports, CHAIN, target, lead)
            reached = ports.abort_of(CHAIN, written)
            if killed is None or reached is None:
                env.fail(f"{text}: no abort of context {CHAIN} reached sched and cd")
                env.finish()
            latency, reach = killed - written, reached - written
            mask = ports.kill_of(CHAIN, written)[2]
        outcome = await take_round(env, jobs, indices, since, text)
        last = ports.last_scan(CHAIN, since)
        scan = last[0] if last is not None else foreseen
        if last is None or scan != foreseen:
            env.fail(f"{text}: X0's last scan slot reached cd in cycle "
                     f"{None if last is None else scan - rung} from the doorbell, foreseen "
                     f"{foreseen - rung}, so the case did not run")
        if kind is not None:
            killed -= scan
            written -= scan
            reached -= scan
        check_reads(env, jobs, indices, outcome, since, text)

        def relative(cycle):
            return None if cycle is None else cycle - scan
        writes = collective_writes(env, jobs["X0"][1], since)
        entry = [e[0] for e in ports.entries if e[0] >= since and e[1] == CHAIN
                 and e[2] == indices["X2"] % 8]
        timing = dict(offer=relative(ports.start_of(CHAIN, scan)),
                      take=relative(ports.take_of(CHAIN, scan)),
                      end=relative(ports.end_of(CHAIN, scan)),
                      write=relative(writes[0] if writes else None),
                      x2_entry=relative(entry[0] if entry else None), written=written,
                      reached=reached, killed=killed, mask=mask, x0_job=indices["X0"] % 8,
                      lead=scan - rung)
        return outcome, timing

    # spectra first, then the reference
    reference = {}
    await run_once(0)
    outcome, reference = await run_once(1)
    dut._log.info(f"reference {outcome}, cycles from X0's last scan slot {reference}")
    if set(outcome.values()) != {"completed"} or None in (reference["offer"], reference["take"],
                                                           reference["write"]):
        env.fail(f"reference round {outcome} with {reference}")
        env.finish()
    if reference["x2_entry"] is None or reference["x2_entry"] > reference["end"]:
        env.fail(f"X2 entered cd in cycle {reference['x2_entry']}, after X0's hand-off ended in "
                 f"cycle {reference['end']}, so X2 never waited for the state")
    take_up = reference["take-up"] = reference["take"] - TAKE_UP_LEAD
    if take_up < reference["offer"]:
        env.fail(f"X0's first take came in cycle {reference['take']}, less than {TAKE_UP_LEAD} "
                 f"cycles after its offer in cycle {reference['offer']}")

    seen = {}
    reached_at = set()
    for number, (kind, offset) in enumerate(CHAIN_KILLS, 2):
        outcome, timing = await run_once(number, kind, offset)
        killed, reached = timing["killed"], timing["reached"]
        dut._log.info(f"abort at sched in cycle {reached} and kill at cd in cycle {killed} of "
                      f"X0's last scan slot: {outcome}, {timing}")
        seen.setdefault(killed, set()).add(outcome["X0"])
        reached_at.add(reached)
        if outcome["X0"] == "completed" and (timing["take"], timing["write"]) != \
                (reference["take"], reference["write"]):
            env.fail(f"kill in cycle {killed}: X0 completed with its first take in cycle "
                     f"{timing['take']} and its first collective write in cycle "
                     f"{timing['write']}, reference {reference['take']} and {reference['write']}")

        # An abort at sched by the cycle of the take-up comes first.
        expected = "aborted" if reached <= take_up else "completed"
        if outcome["X0"] != expected:
            env.fail(f"abort written in cycle {timing['written']} of X0's last scan slot reached "
                     f"sched in cycle {reached}, the writer took up X0's offer in cycle "
                     f"{take_up}, and X0 (job {timing['x0_job']}) {outcome['X0']}, expected "
                     f"{expected}, with the kill at cd in cycle {killed} naming jobs "
                     f"{timing['mask']:#04x}")
        if outcome["Y"] != "completed":
            env.fail(f"kill in cycle {killed}: Y {outcome['Y']}")

    ended = sorted(k for k, results in seen.items() if "aborted" in results)
    done = sorted(k for k, results in seen.items() if "completed" in results)
    dut._log.info(f"X0 aborted with the kill in cycles {ended} and completed in {done}")
    if not ended or not done or not {take_up, take_up + 1} <= reached_at:
        env.fail(f"aborts reached sched in cycles {sorted(reached_at)}, take-up in cycle "
                 f"{take_up}: the sweep did not cross X0's commit point, so the case did not run")
    elif max(ended) > min(done) or len(set(ended) & set(done)) > 1:
        env.fail(f"X0's outcome is not monotonic in the kill cycle: aborted in {ended}, "
                 f"completed in {done}")

    await run_after(env, CHAIN, name, QUEUE_EPOCH, QUEUE_CODES[:2], 8, phases[:2], serial)
    wall_time(dut, started)
    env.finish()


# TWO CONTEXTS IN THE HAND-OFF QUEUE

PAIR_EPOCH = 1300
PAIR_CODES = [3, 7, 12, 18, 22, 27, 30, 5, 9, 15]
FIRST, SECOND = 1, 3

# One scan slot at K = 10, whose 80 peak words keep X's first take back until Z is queued
WIDE_GRID = cd.CdParams(ntop=8, thlog=2, nrho=4, rstep=24, bstep=1, nbias=8, frstep=6, frn=1,
                        ftstep=16, ftn=1, fbstep=4, fbn=2)

# Kill cycles at cd, counted from the start of Z's hand-off, and abort cycles at sched,
# counted from the writer's take-up of X's offer, both in the reference round
QUEUE_KILLS = {"Z": (0,), "X": (0, 1)}


def pair_jobs(name, number, phases, serial):
    """X of ten satellites and W of two behind it in context 1, and Z in context 3 of the
    same shape and codes as X, each of one scan slot."""
    plan = {"X": (FIRST, slice(0, 10), 0, WIDE_GRID),
            "W": (FIRST, slice(0, 2), 0, SWEPT_JOB_GRID),
            "Z": (SECOND, slice(0, 10), 16, WIDE_GRID)}
    jobs = {}
    for position, (key, (c, sats, first_cell, params)) in enumerate(plan.items()):
        job_name = f"{name} {number} {key}"
        desc = own_result_block(cd_job(PAIR_EPOCH, PAIR_CODES[sats], first_cell, params, nc=1),
                                serial + position)
        jobs[key] = (c, desc, geometry_toward(job_name, phases[sats], truth_in(job_name, params)))
    return jobs


# X in context 1 and Z in context 3 have the same shape and are rung together, so that their
# last scan slots follow each other. X's peaks are still being written at the host latency
# when Z's lists are stored, so Z's hand-off waits in the queue behind X's. W waits behind X
# in context 1. Context 1 is aborted with its kill reaching cd at the start of Z's hand-off,
# which pops Z's entry, and then with the abort reaching sched in the cycle of the writer's
# take-up of X's offer and in the cycle after. Z must complete with the model's words in every
# round and W must end aborted. X must end aborted when the abort reached sched by the take-up
# and complete with the model's words otherwise.
@needs_cd_build
@cocotb.test()
async def abort_beside_queued_hand_off(dut):
    started = time.monotonic()
    name = "queued hand-off"
    env = await cd_env(dut, f"cd kills/{name}", latency=HOST_LATENCY)
    phases = sky_phases(name, len(PAIR_CODES))
    await captured(env, f"cd kills/{name} scene", PAIR_EPOCH, 1,
                   sky_specs(PAIR_CODES, phases, strong=4))
    await env.setup_context(FIRST, region=(0, 12), window=(PAIR_EPOCH, 1))
    await env.setup_context(SECOND, region=(16, 12), window=(PAIR_EPOCH, 1))
    if cd.scan_slots(WIDE_GRID, len(PAIR_CODES)) != 1:
        env.fail("X takes more than one scan slot, so its peaks are written during its scan")
        env.finish()
    ports = HandOffLog(env)
    serial = 0
    latency = 5         # abort write to kill at cd, measured from then on
    reach = 2           # abort write to its pulse at sched, measured from then on

    async def run_once(number, target=None, at_sched=False):
        """Returns the outcome by job, and cycles counted from X's last scan slot. The target
        is that of the abort at sched with at_sched set, else that of the kill at cd."""
        nonlocal serial, latency, reach
        since = env.mem.cycle
        text = f"{name} {number}"
        jobs = pair_jobs(name, number, phases, serial)
        serial += len(jobs)
        indices = {key: post_accepted(env, c, desc, geometry) for key, (c, desc, geometry) in
                   jobs.items()}
        await env.to_slot_phase(32)
        await env.ring(FIRST)
        await env.ring(SECOND)
        scan, _, _, _ = await wait_for_last_scan(env, ports, FIRST, since,
                                                 cd_job_cycles(jobs["X"][1], 3), text)
        written = killed = reached = mask = None
        if target is not None:
            env.expect_aborted(FIRST, indices["W"])
            lead = reach if at_sched else latency
            written, killed = await abort_in_cycle(env, ports, FIRST, scan + target, lead)
            reached = ports.abort_of(FIRST, written)
            if killed is None or reached is None:
                env.fail(f"{text}: no abort of context {FIRST} reached sched and cd")
                env.finish()
            latency, reach = killed - written, reached - written
            mask = ports.kill_of(FIRST, written)[2]
            written -= scan
            killed -= scan
            reached -= scan
        outcome = await take_round(env, jobs, indices, since, text)
        check_reads(env, jobs, indices, outcome, since, text)

        def relative(cycle):
            return None if cycle is None else cycle - scan
        z_scan = ports.last_scan(SECOND, since)
        timing = dict(x_offer=relative(ports.start_of(FIRST, scan)),
                      x_take=relative(ports.take_of(FIRST, scan)),
                      x_end=relative(ports.end_of(FIRST, scan)),
                      z_scan=relative(z_scan[0] if z_scan else None),
                      z_offer=relative(ports.start_of(SECOND, scan)),
                      z_take=relative(ports.take_of(SECOND, scan)),
                      z_end=relative(ports.end_of(SECOND, scan)),
                      written=written, reached=reached, killed=killed, mask=mask,
                      x_job=indices["X"] % 8)
        return outcome, timing

    await run_once(0)
    outcome, reference = await run_once(1)
    dut._log.info(f"reference {outcome}, cycles from X's last scan slot {reference}")
    if set(outcome.values()) != {"completed"} or None in (
            reference["x_offer"], reference["x_take"], reference["x_end"], reference["z_scan"],
            reference["z_offer"]):
        env.fail(f"reference round {outcome} with {reference}")
        env.finish()

    # Z's lists are stored about 40 cycles after its budget, so its entry was queued by then.
    queued = reference["z_scan"] + SLOT + 48
    if not (reference["z_offer"] > reference["x_end"] and reference["x_take"] >= queued):
        env.fail(f"Z queued in cycle {queued} and offered in {reference['z_offer']}, X's words "
                 f"taken from {reference['x_take']} to {reference['x_end']}, so Z never waited "
                 "behind X")
    take_up = reference["x_take"] - TAKE_UP_LEAD
    if take_up < reference["x_offer"]:
        env.fail(f"X's first take came in cycle {reference['x_take']}, less than {TAKE_UP_LEAD} "
                 f"cycles after its offer in cycle {reference['x_offer']}")

    number = 2
    reached_at = set()
    for key in ("Z", "X"):
        start = take_up if key == "X" else reference["z_offer"]
        for offset in QUEUE_KILLS[key]:
            outcome, timing = await run_once(number, start + offset, at_sched=key == "X")
            number += 1
            killed, reached = timing["killed"], timing["reached"]
            event = "the take-up of X's offer" if key == "X" else "Z's hand-off start"
            dut._log.info(f"abort at sched in cycle {reached} and kill at cd in cycle {killed} "
                          f"of X's last scan slot, {killed - start:+d} at cd from {event}: "
                          f"{outcome}, {timing}")
            if key == "X":
                reached_at.add(reached)
            if outcome["Z"] != "completed":
                env.fail(f"kill of context {FIRST} in cycle {killed} of X's last scan slot: Z "
                         f"{outcome['Z']}")
            if outcome["X"] == "completed" and timing["x_take"] != reference["x_take"]:
                env.fail(f"kill in cycle {killed}: X completed with its first take in cycle "
                         f"{timing['x_take']}, reference {reference['x_take']}")

            # An abort at sched by the cycle of the take-up comes first.
            expected = "aborted" if reached <= take_up else "completed"
            if outcome["X"] != expected:
                env.fail(f"abort written in cycle {timing['written']} of X's last scan slot "
                         f"reached sched in cycle {reached}, the writer took up X's offer in "
                         f"cycle {take_up}, and X (job {timing['x_job']}) {outcome['X']}, "
                         f"expected {expected}, with the kill at cd in cycle {killed} naming "
                         f"jobs {timing['mask']:#04x}")
    if not {take_up, take_up + 1} <= reached_at:
        env.fail(f"aborts reached sched in cycles {sorted(reached_at)}, take-up in cycle "
                 f"{take_up}: the sweep did not cross X's commit point, so the case did not run")

    await run_after(env, FIRST, name, PAIR_EPOCH, PAIR_CODES[:2], 0, phases[:2], serial)
    wall_time(dut, started)
    env.finish()


# ABORT WITH A GEOMETRY READ QUEUED

READ_EPOCH = 1500
READ_CODES = [4, 8, 13, 19, 21, 25, 28, 1]
READER, OTHER = 5, 6

# Cycles that a geometry read of two beats takes at the host latency, from its request to its
# last beat, and the margin kept at either end of that span
READ_SPAN = 200
READ_MARGIN = 24


def reader_jobs(name, number, phases, serial):
    """X0 of eight satellites and two scan slots, X1 and X2 of two in context 5, so that X2
    waits for X0's state and is read after X0's hand-off, and V of two in context 6."""
    plan = {"X0": (READER, slice(0, 8), 0, SWEPT_JOB_GRID),
            "X1": (READER, slice(0, 2), 8, SWEPT_JOB_GRID),
            "X2": (READER, slice(2, 4), 0, SWEPT_JOB_GRID),
            "V": (OTHER, slice(4, 6), 16, SWEPT_JOB_GRID)}
    jobs = {}
    for position, (key, (c, sats, first_cell, params)) in enumerate(plan.items()):
        job_name = f"{name} {number} {key}"
        desc = own_result_block(cd_job(READ_EPOCH, READ_CODES[sats], first_cell, params, nc=1),
                                serial + position)
        jobs[key] = (c, desc, geometry_toward(job_name, phases[sats], truth_in(job_name, params)))
    return jobs


# Context 5 holds X0, X1 and X2, and X2 waits for X0's scan state, so its geometry is read when
# X0's hand-off ends. Context 6 posts V at a delay chosen from a reference round, so that V's
# read and X2's are both due within one read time at the host latency. In the aborted round
# the context whose job waits in cd's read queue behind the other's read is aborted while it
# waits, and two new CD jobs of that context are posted at once and take its scan states. The
# queued job must not be read, every other job must complete with the model's words, and each
# completed job must read its own table once.
@needs_cd_build
@cocotb.test()
async def abort_with_geometry_read_queued(dut):
    started = time.monotonic()
    name = "read queued"
    env = await cd_env(dut, f"cd kills/{name}", latency=HOST_LATENCY)
    phases = sky_phases(name, len(READ_CODES))
    await captured(env, f"cd kills/{name} scene", READ_EPOCH, 1,
                   sky_specs(READ_CODES, phases, strong=3))
    await env.setup_context(READER, region=(0, 12), window=(READ_EPOCH, 1))
    await env.setup_context(OTHER, region=(16, 4), window=(READ_EPOCH, 1))
    ports = HandOffLog(env)
    serial = 0

    def request_of(table, since):
        found = [r[0] for r in ports.requests if r[1] == table and r[0] >= since]
        return found[0] if found else None

    def last_beat_of(table, since):
        found = [b[0] for b in ports.last_beats if b[1] == table and b[0] >= since]
        return found[0] if found else None

    async def run_once(number, delay, queued=None):
        """V's context is rung delay cycles after X0's last scan slot reaches cd. With queued
        set to "X2" or "V", that job's context is aborted while its read waits. Returns the
        outcome by job, and cycles counted from X0's last scan slot."""
        nonlocal serial
        since = env.mem.cycle
        text = f"{name} {number}"
        jobs = reader_jobs(name, number, phases, serial)
        serial += len(jobs)
        indices = {key: post_accepted(env, c, desc, geometry) for key, (c, desc, geometry) in
                   jobs.items()}
        tables = {key: geometry_table(c, indices[key]) for key, (c, _, _) in jobs.items()}
        await env.to_slot_phase(32)
        await env.ring(READER)
        scan, _, _, _ = await wait_for_last_scan(env, ports, READER, since,
                                                 cd_job_cycles(jobs["X0"][1], 3), text)
        await env.cycles(max(1, scan + delay - env.mem.cycle))
        await env.ring(OTHER)

        aborted = killed = None
        if queued is not None:
            ahead = "V" if queued == "X2" else "X2"
            victim = jobs[queued][0]

            # wait for the read ahead to be requested and the queued job to be due
            def due():
                if request_of(tables[ahead], since) is None:
                    return False
                if queued == "X2":
                    return ports.end_of(READER, scan) is not None
                return any(e[0] >= since and e[1] == OTHER for e in ports.entries)
            limit = env.mem.cycle + 8 * SLOT
            while not due() and env.mem.cycle < limit:
                await env.cycles(1)
            if last_beat_of(tables[ahead], since) is not None or not due():
                env.fail(f"{text}: {ahead}'s read was over before {queued} was due, so the case "
                         "did not run")
                env.finish()
            for key, (c, _, _) in jobs.items():
                if c == victim and key != "X0":
                    env.expect_aborted(c, indices[key])
            aborted = env.mem.cycle
            await env.abort(victim)
            while ports.kill_of(victim, aborted) is None and env.mem.cycle - aborted < SLOT:
                await env.cycles(4)
            kill = ports.kill_of(victim, aborted)
            killed = None if kill is None else kill[0]
            ended = last_beat_of(tables[ahead], since)
            if killed is None or (ended is not None and ended <= killed):
                env.fail(f"{text}: the kill of context {victim} reached cd in cycle "
                         f"{killed and killed - scan}, after the last beat of {ahead}'s read in "
                         f"{ended and ended - scan}, so the case did not run")

            # two new jobs of the aborted context, posted at once
            after = {}
            sats = slice(6, 8)
            first_cell = 4 if victim == READER else 18
            for position in range(2):
                key = f"N{position}"
                job_name = f"{text} {key}"
                desc = own_result_block(cd_job(READ_EPOCH, READ_CODES[sats], first_cell,
                                               SWEPT_JOB_GRID, nc=1), serial)
                serial += 1
                geometry = geometry_toward(job_name, phases[sats],
                                           truth_in(job_name, SWEPT_JOB_GRID))
                after[key] = (victim, desc, geometry)
                indices[key] = post_accepted(env, victim, desc, geometry)
                tables[key] = geometry_table(victim, indices[key])
            jobs.update(after)
            await env.ring(victim)

        outcome = await take_round(env, jobs, indices, since, text)
        check_reads(env, jobs, indices, outcome, since, text)
        if queued is not None:
            # X0 has handed off before either abort
            expected = {key: "aborted" if jobs[key][0] == jobs[queued][0] and key[0] != "N"
                        and key != "X0" else "completed" for key in jobs}
            if outcome != expected:
                env.fail(f"{text}: outcomes {outcome}, expected {expected}")
            if reads_since(env, jobs[queued][0], indices[queued], since):
                env.fail(f"{text}: {queued}'s table was read although its job was killed while "
                         "its read waited in cd's queue")

        def relative(cycle):
            return None if cycle is None else cycle - scan
        timing = {f"{key} request": relative(request_of(tables[key], since)) for key in jobs}
        timing.update({f"{key} last beat": relative(last_beat_of(tables[key], since))
                       for key in jobs})
        entry = [e[0] for e in ports.entries if e[0] >= since and e[1] == OTHER]
        timing.update(v_entry=relative(entry[0] if entry else None),
                      x0_end=relative(ports.end_of(READER, scan)), aborted=relative(aborted),
                      killed=relative(killed))
        return outcome, timing

    await run_once(0, 0)
    outcome, reference = await run_once(1, 0)
    dut._log.info(f"reference {outcome}, cycles from X0's last scan slot {reference}")
    if set(outcome.values()) != {"completed"} or None in (
            reference["v_entry"], reference["X2 request"]):
        env.fail(f"reference round {outcome} with {reference}")
        env.finish()
    if reference["x0_end"] is None or reference["X2 request"] <= reference["x0_end"]:
        env.fail(f"X2 was read in cycle {reference['X2 request']}, before X0's hand-off ended in "
                 f"cycle {reference['x0_end']}, so X2 never waited for the state")

    # Move V's entry by whole slots into the read span of X2, or X2's into that of V.
    gap = (reference["v_entry"] - reference["X2 request"]) % SLOT
    if READ_MARGIN <= gap <= READ_SPAN - READ_MARGIN:
        queued = "V"
    elif SLOT - READ_SPAN + READ_MARGIN <= gap <= SLOT - READ_MARGIN:
        queued, gap = "X2", gap - SLOT
    else:
        env.fail(f"V enters cd {gap} cycles after a slot-aligned X2 request, outside either "
                 "read span, so the case did not run")
        env.finish()
    delay = reference["X2 request"] + gap - reference["v_entry"]
    dut._log.info(f"V rung {delay} cycles after X0's last scan slot, so that {queued} waits")
    outcome, timing = await run_once(2, delay, queued)
    dut._log.info(f"aborted round {outcome}, cycles from X0's last scan slot {timing}")
    wall_time(dut, started)
    env.finish()
