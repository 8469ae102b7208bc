import os
import pathlib
import random
import re
import sys
from collections import deque
from dataclasses import dataclass, field

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

REPO = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv" / "model"))

from brq_model import cd  # noqa: E402
from brq_model.detect import cell_mean  # noqa: E402

SLOT = 512
LANES = 4
NPHASE = 2048
ACC_W = 24
KIND_IDLE, KIND_SCAN = 0, 3
BANK_LATENCY = 3
BUDGET_FIRST, BUDGET_LAST = 96, 511
MEAN_BY = 40
RESULT_EARLIEST, RESULT_LATEST = 512, 1024


def tag_fields():
    fields = {}
    for line in (REPO / "rtl" / "brq_defs.vh").read_text().splitlines():
        match = re.match(r"`define BRQ_TAG_([A-Z]+)\s+(\d+)(?::(\d+))?\s*$", line)
        if match and match.group(1) != "W":
            high = int(match.group(2))
            low = int(match.group(3)) if match.group(3) else high
            fields[match.group(1)] = (high, low)
    return fields


FIELDS = tag_fields()


def make_tag(**values):
    tag = 0
    for name, value in values.items():
        high, low = FIELDS[name.upper()]
        tag |= (int(value) & ((1 << (high - low + 1)) - 1)) << low
    return tag


def word_name(index):
    if index < 32:
        grid = "fine" if index < 16 else "coarse"
        return f"{grid} rank {(index % 16) // 2} word {index % 2}"
    return f"satellite {index - 32} word"


# JOBS AND SLOTS

@dataclass
class Job:
    ctx: int
    job: int
    state: int
    cell: int
    grids: list
    geometry: list          # geometry words
    params: cd.CdParams
    name: str = ""
    expected: list = None
    result: cd.CdResult = None

    @property
    def k(self):
        return len(self.grids)

    @property
    def key(self):
        return (self.ctx, self.job)

    @property
    def slots(self):
        return cd.scan_slots(self.params, self.k)

    def model(self):
        self.result = cd.run_cd(self.grids, self.geometry, self.params)
        self.expected = self.result.words
        return self.expected


@dataclass
class Slot:
    scan: Job = None
    first: bool = False
    last: bool = False
    gen: int = None                 # stale generation, for a slot already in the chain
    actions: list = field(default_factory=list)     # (cycle, callable)


# BENCH

class CdBench:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")) * 1000 + seed)
        self.cycle = 0
        self.gen = {}
        self.banks = {}                 # cell -> grid
        self.memory = {}                # byte address -> 64-bit word
        self.plan = deque()
        self.slot = None
        self.slot_start = None
        self.slot_count = 0
        self.pending = {}               # cycle -> list of callables
        self.inputs = {}
        self.read_pipe = deque([None] * BANK_LATENCY)
        self.read_cycles = 0
        self.lane_reads = 0
        self.last_read = None
        self.geo_requests = []          # (cycle, addr, len)
        self.geo_beats = deque()        # (due cycle, word, err, last, request number)
        self.geo_latency = 12
        self.geo_hold = False
        self.geo_errors = {}            # request number -> beat with err
        self.geo_gap = 0.0
        self.geo_offered = False
        self.geo_accepted = []          # (cycle, request number, beat)
        self.geo_done = []              # (cycle, ctx, state, err)
        self.ready_rate = 1.0
        self.ready_hold = False
        self.offered = {}               # key -> first cycle with m_res_valid
        self.on_offer = {}              # key -> (delay, action) at the first offer
        self.cut = {}                   # key -> words taken before a kill
        self.words = {}                 # key -> accepted words of the hand-off in progress
        self.handoffs = []              # (key, words, first offered, last accepted)
        self.current = None
        self.busy_trace = []            # (cycle, states that hold a job)
        self.last_busy = None
        self.job_cycles = {}
        self.state_jobs = {}            # (ctx, state) -> jobs in job_valid order
        self.awaiting_geometry = []
        self.scan_log = {}              # key -> list of slot start cycles
        self.kill_cycles = {}           # key -> cycle
        self.errors = []

    # SETUP

    def add_job(self, job, load=True):
        if load:
            self.load_cells(job)()
        base = job.params.geoaddr & ~0x7F
        for k, word in enumerate(job.geometry):
            self.memory[base + 8 * k] = word
        job.model()
        return job

    def job_pulse(self, job):
        def pulse():
            grid_words = job.params.words()
            self.inputs.update(job_valid=1, job_ctx=job.ctx, job_job=job.job,
                               job_state=job.state, job_k=job.k, job_cell=job.cell,
                               job_grid=grid_words[0] | (grid_words[1] << 64) | (grid_words[2] << 128))
            self.job_cycles[job.key] = self.cycle
            self.state_jobs.setdefault((job.ctx, job.state), []).append(job)
            self.awaiting_geometry.append(job)
        return pulse

    def mean_pulse(self, job, k):
        def pulse():
            self.inputs.update(mean_valid=1, mean_ctx=job.ctx, mean_job=job.job, mean_ord=k,
                               mean_value=cell_mean(job.grids[k]))
        return pulse

    def kill_pulse(self, ctx, jobs):
        def pulse():
            self.inputs.update(kill_valid=1, kill_ctx=ctx, kill_jobs=jobs)
            for job in range(8):
                if jobs >> job & 1:
                    self.gen[(ctx, job)] = self.gen.get((ctx, job), 0) ^ 1
                    self.kill_cycles[(ctx, job)] = self.cycle
        return pulse

    def load_cells(self, job):
        def load():
            for k, grid in enumerate(job.grids):
                self.banks[job.cell + k] = grid
        return load

    def plan_job(self, job, first_cycle=10, last_mean_cycle=MEAN_BY):
        """Slots of a CD job from its first block: K block slots, then its scan slots.

        Every mean but the last comes in a block slot, and the last at cycle 40 of the
        first scan slot, the latest det may deliver it.
        """
        block_slots = [Slot(actions=[(first_cycle, self.job_pulse(job))])]
        block_slots += [Slot() for _ in range(job.k - 1)]
        for k in range(job.k - 1):
            block_slots[k].actions.append((300, self.mean_pulse(job, k)))
        scans = self.scan_slots(job)
        scans[0].actions.append((last_mean_cycle, self.mean_pulse(job, job.k - 1)))
        return block_slots, scans

    def scan_slots(self, job, count=None):
        count = job.slots if count is None else count
        return [Slot(scan=job, first=n == 0, last=n == job.slots - 1) for n in range(count)]

    # DRIVE AND OBSERVE

    def tag_of(self, slot):
        if slot is None or slot.scan is None:
            return make_tag(kind=KIND_IDLE)
        job = slot.scan
        gen = self.gen.get(job.key, 0) if slot.gen is None else slot.gen
        return make_tag(kind=KIND_SCAN, ctx=job.ctx, job=job.job, gen=gen, sfirst=slot.first,
                        slast=slot.last, sstate=job.state)

    def geo_done_of(self, job):
        """geo_done pulses of a job: those of its state, given out in job_valid order."""
        jobs = self.state_jobs.get((job.ctx, job.state), [])
        pulses = [g for g in self.geo_done if g[1] == job.ctx and g[2] == job.state]
        if job not in jobs:
            return []
        position = jobs.index(job)
        if position >= len(pulses):
            return []
        return pulses[position:position + 1] if position < len(jobs) - 1 else pulses[position:]

    def geo_ready(self, job):
        return any(not err for _, _, _, err in self.geo_done_of(job))

    def next_slot(self):
        if not self.plan:
            return None
        head = self.plan[0]
        if head.scan is not None and head.first and head.gen is None and not self.geo_ready(head.scan):
            return Slot()
        return self.plan.popleft()

    def drive(self):
        d = self.dut
        self.inputs = dict(job_valid=0, mean_valid=0, kill_valid=0, scan_first=0)
        if self.slot_start is not None and self.cycle - self.slot_start == SLOT:
            self.slot_start = None
        if self.slot_start is None and self.cycle >= 16:
            self.slot = self.next_slot()
            self.slot_start = self.cycle
            self.slot_count += 1
            self.inputs.update(scan_first=1, scan_tag=self.tag_of(self.slot))
            if self.slot is not None and self.slot.scan is not None:
                self.scan_log.setdefault(self.slot.scan.key, []).append(self.cycle)
            for offset, action in (self.slot.actions if self.slot else []):
                self.pending.setdefault(self.cycle + offset, []).append(action)
        for action in self.pending.pop(self.cycle, []):
            action()

        data = self.read_pipe.popleft()
        if data is not None:
            self.inputs["bank_rd_data"] = data

        # A beat once offered stays on the bus until it is taken.
        if self.geo_offered or (self.geo_beats and self.geo_beats[0][0] <= self.cycle
                                and not self.geo_hold and self.rng.random() >= self.geo_gap):
            _, word, err, last, _ = self.geo_beats[0]
            self.inputs.update(geo_rd_valid=1, geo_rd_data=word, geo_rd_err=err, geo_rd_last=last)
            self.geo_offered = True
        else:
            self.inputs.update(geo_rd_valid=0)
        self.inputs["geo_rd_req_ready"] = int(self.rng.random() < 0.7)
        ready = 0 if self.ready_hold else int(self.rng.random() < self.ready_rate)
        self.inputs["m_res_ready"] = ready

        for name, value in self.inputs.items():
            getattr(d, name).value = value

    def sig(self, name):
        return int(getattr(self.dut, name).value)

    def states_held(self):
        """Bit 2 c + s: scan state s of context c holds a running or a waiting job."""
        jobs = self.dut.u_jobs
        return int(jobs.occ_valid_reg.value) | int(jobs.pend_valid_reg.value)

    def field(self, name, lane, width):
        text = str(getattr(self.dut, name).value)
        low = lane * width
        bits = text[len(text) - low - width:len(text) - low]
        return int(bits, 2) if set(bits) <= {"0", "1"} else None

    def observe(self):
        in_slot = None if self.slot_start is None else self.cycle - self.slot_start

        # BANK READS
        valid = self.sig("bank_rd_valid")
        words = None
        if valid:
            scanning = self.slot is not None and self.slot.scan is not None
            if not scanning or not (BUDGET_FIRST <= in_slot <= BUDGET_LAST):
                self.errors.append(f"cycle {self.cycle}: bank read outside a scan budget "
                                   f"(slot cycle {in_slot})")
            self.read_cycles += 1
            self.last_read = (self.slot_count, in_slot)
            words = 0
            for lane in range(LANES):
                if not valid >> lane & 1:
                    continue
                self.lane_reads += 1
                cell = self.field("bank_rd_cell", lane, 5)
                row = self.field("bank_rd_row", lane, 8)
                if cell is None or row is None or cell % LANES != lane:
                    self.errors.append(f"cycle {self.cycle}: lane {lane} reads cell {cell} row {row}")
                    continue
                grid = self.banks.get(cell)
                for j in range(16):
                    value = 0 if grid is None else int(grid[(8 * row + j) % NPHASE])
                    words |= value << (ACC_W * (16 * lane + j))
        self.read_pipe.append(words)

        # GEOMETRY
        if self.sig("geo_rd_req_valid") and self.inputs["geo_rd_req_ready"]:
            addr, length = self.sig("geo_rd_req_addr"), self.sig("geo_rd_req_len")
            number = len(self.geo_requests)
            owners = [job for job in self.awaiting_geometry
                      if job.params.geoaddr & ~0x7F == addr and job.k - 1 == length]
            if not owners:
                self.errors.append(f"cycle {self.cycle}: geometry read of {length + 1} beats at "
                                   f"{addr:#x} matches no waiting job")
            elif owners[0] is not self.awaiting_geometry[0]:
                self.errors.append(f"cycle {self.cycle}: geometry of {owners[0].name} read ahead "
                                   f"of {self.awaiting_geometry[0].name}")
            if owners:
                self.awaiting_geometry.remove(owners[0])
            self.geo_requests.append((self.cycle, addr, length))
            error_beat = self.geo_errors.get(number)
            due = self.cycle + self.geo_latency
            self.geo_beats.extend((due, self.memory.get(addr + 8 * k, 0), int(k == error_beat),
                                   int(k == length), number) for k in range(length + 1))
        if self.inputs.get("geo_rd_valid") and self.sig("geo_rd_ready"):
            self.geo_offered = False
            number = self.geo_beats.popleft()[4]
            self.geo_accepted.append((self.cycle, number))
        if self.sig("geo_done_valid"):
            self.geo_done.append((self.cycle, self.sig("geo_done_ctx"), self.sig("geo_done_state"),
                                  self.sig("geo_done_err")))

        # RESULTS
        if self.sig("m_res_valid"):
            key = (self.sig("m_res_ctx"), self.sig("m_res_job"))
            if key not in self.offered and key in self.on_offer:
                delay, action = self.on_offer.pop(key)
                self.pending.setdefault(self.cycle + delay, []).append(action)
            self.offered.setdefault(key, self.cycle)
            killed = self.kill_cycles.get(key)
            if killed is not None and killed < self.cycle and self.job_cycles.get(key, -1) < killed:
                self.errors.append(f"cycle {self.cycle}: result of {key} offered after its kill")
            if self.inputs["m_res_ready"]:
                if self.current is not None and self.current != key:
                    self.errors.append(f"cycle {self.cycle}: hand-off of {key} inside that of "
                                       f"{self.current}")
                if self.current is None:
                    self.current = key
                    self.words[key] = []
                self.words[key].append(self.sig("m_res_data"))
                if self.sig("m_res_last"):
                    self.handoffs.append((key, self.words.pop(key), self.offered.pop(key),
                                          self.cycle))
                    self.current = None

        # A hand-off cut by a kill ends with the word taken in the kill's cycle.
        if self.current is not None and self.kill_cycles.get(self.current, self.cycle + 1) <= self.cycle:
            self.cut[self.current] = self.words.pop(self.current)
            self.offered.pop(self.current, None)
            self.current = None

        busy = self.states_held()
        if busy != self.last_busy:
            self.busy_trace.append((self.cycle, busy))
            self.last_busy = busy

    # RUN

    async def start(self):
        d = self.dut
        Clock(d.clk, 10, unit="ns", impl="gpi").start()
        defaults = dict(job_valid=0, job_ctx=0, job_job=0, job_state=0, job_k=0, job_cell=0,
                        job_grid=0, mean_valid=0, mean_ctx=0, mean_job=0, mean_ord=0,
                        mean_value=0, scan_first=0, scan_tag=0, bank_rd_data=0,
                        geo_rd_req_ready=0, geo_rd_valid=0, geo_rd_data=0, geo_rd_last=0,
                        geo_rd_err=0, kill_valid=0, kill_ctx=0, kill_jobs=0, m_res_ready=0)
        d.rst_n.value = 0
        for name, value in defaults.items():
            getattr(d, name).value = value
        for _ in range(4):
            await FallingEdge(d.clk)
        d.rst_n.value = 1
        self.cycle = 0

    async def step(self, cycles=1):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.drive()
            await ReadOnly()
            self.observe()
            self.cycle += 1

    async def run_plan(self, slots, tail=3):
        """Launch the planned slots, then tail idle slots for the hand-offs."""
        self.plan.extend(slots)
        self.plan.extend(Slot() for _ in range(tail))
        limit = (len(self.plan) + 64) * SLOT
        for _ in range(limit):
            await self.step()
            if not self.plan and self.slot_start is not None and self.cycle - self.slot_start == SLOT:
                return
        raise AssertionError("the plan did not finish")

    # CHECKS

    def handoffs_of(self, job):
        return [h for h in self.handoffs if h[0] == job.key]

    def check_result(self, job):
        got = self.handoffs_of(job)
        assert len(got) == 1, f"{job.name}: {len(got)} hand-offs"
        _, words, first, _ = got[0]
        expected = job.expected
        if words != expected:
            diffs = [f"{word_name(n)}: got {w:#018x}, expected {e:#018x}"
                     for n, (w, e) in enumerate(zip(words, expected)) if w != e]
            if len(words) != len(expected):
                diffs.insert(0, f"{len(words)} words, expected {len(expected)}")
            raise AssertionError(f"{job.name}: " + "; ".join(diffs[:6]))
        return first

    def check_geo_done(self, job, err=0):
        pulses = self.geo_done_of(job)
        assert len(pulses) == 1, f"{job.name}: {len(pulses)} geo_done pulses {pulses}"
        assert pulses[0][3] == err, f"{job.name}: geo_done_err {pulses[0][3]}, expected {err}"
        return pulses[0][0]

    def check_no_handoff(self, job):
        assert not self.handoffs_of(job), f"{job.name}: handed off after its kill"
        assert job.key not in self.words, f"{job.name}: words accepted after its kill"
        taken = self.cut.get(job.key, [])
        assert taken == job.expected[:len(taken)], f"{job.name}: words before the kill differ"

    def state_free(self, job):
        return not self.states_held() >> (2 * job.ctx + job.state) & 1

    def check_clean(self):
        assert not self.errors, "; ".join(self.errors[:5])
        for (ctx, state), jobs in self.state_jobs.items():
            pulses = [g for g in self.geo_done if g[1] == ctx and g[2] == state]
            assert len(pulses) == len(jobs), \
                f"context {ctx} state {state}: {len(pulses)} geo_done pulses for {len(jobs)} jobs"

    def busy_at(self, job, cycle):
        bit = 2 * job.ctx + job.state
        value = 0
        for changed, busy in self.busy_trace:
            if changed > cycle:
                break
            value = busy >> bit & 1
        return bool(value)

    def busy_falls(self, job, after):
        """First cycle after a given one at which the job's state holds no job."""
        bit = 2 * job.ctx + job.state
        for cycle, busy in self.busy_trace:
            if cycle > after and not busy >> bit & 1:
                return cycle
        return None
