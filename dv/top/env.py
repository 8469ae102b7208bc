import bisect
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer

import regmap as rm
from axi_memory import AxiMemory
from axil import AxiLiteMaster
from axis import StreamSource
from brq_model import Engine, words
from brq_model.engine import ContextConfig
from brq_model.sched_model import launch_windows, quotas, shares
from launches import KIND_BLOCK, KIND_FILL, LaunchMonitor
from seeds import named_numpy, named_random

CLOCK_NS = 2
SLOT = 512

# HOST MEMORY LAYOUT
CODE_IMAGES = 0x0001_0000
DESC_RINGS = 0x0010_0000
RECORD_RINGS = 0x0030_0000
RESULTS = 0x0040_0000
RESULT_FILL = 0xA5A5_A5A5_5A5A_5A5A

# HOST RINGS
POSTED_AHEAD = 12
IRQ_RECORDS = 0xFF << rm.IRQ_RECORD
IRQ_ERRORS = 0xFF << rm.IRQ_ERROR

# FAIRNESS WINDOWS
# Windows are counted over 256 + WINDOW_EXTRA slots after WARM_SLOTS from the doorbell, which
# cover the first fetches and fills at the host latency.
WARM_SLOTS = 16
WINDOW_EXTRA = 16

# HOST MEMORY TIMING
# The throughput and fairness targets hold at this host latency, with random stalls on top.
HOST_LATENCY = (200, 200)
HOST_STALL = 0.1


class CheckError(AssertionError):
    pass


def marks_every_ms(count, first=0):
    marks = np.zeros(count, bool)
    marks[first::512] = True
    return marks


def job_blocks(desc):
    return len(desc.cells) * max(desc.nc, 1)


class WorkLedger:
    """Block slots that each context is entitled to, as the host sees them over time: the
    blocks of every descriptor rung, or once the context stops fetching, of those fetched."""

    def __init__(self):
        self.events = {c: ([0], [0]) for c in range(rm.NCTX)}     # cycles, totals

    def total(self, c, cycle):
        cycles, totals = self.events[c]
        return totals[bisect.bisect_right(cycles, cycle) - 1]

    def set(self, c, cycle, total):
        cycles, totals = self.events[c]
        position = bisect.bisect_right(cycles, cycle)
        del cycles[position:], totals[position:]
        cycles.append(cycle)
        totals.append(total)

    def add(self, c, cycle, blocks):
        self.set(c, cycle, self.events[c][1][-1] + blocks)


def job_cycles(desc):
    """Generous bound on the cycles from doorbell to record."""
    per_block = max(SLOT, 128 * desc.span + 256)
    blocks = len(desc.cells) * max(desc.nc, 1)
    return (len(desc.sats) + blocks) * per_block + 24 * SLOT + 8000


class Env:
    def __init__(self, dut, name, stall=0.0, latency=(1, 4), axil_gap=0.0, stream_gap=0.0):
        self.dut = dut
        self.name = name
        self.rng = named_random(name)
        self.np_rng = named_numpy(name)
        self.mem = AxiMemory(dut, named_random(name + "/memory"), stall, latency)
        self.regs = AxiLiteMaster(dut, named_random(name + "/axil"), axil_gap)
        self.stream = StreamSource(dut, named_random(name + "/stream"), stream_gap)
        self.stream.listeners.append(lambda tdata, tuser: self.model.capture.beat(tdata, tuser))
        self.failures = []
        self.cd_build = False
        self.reset_cycle = 0
        self.launches = None
        self.ring_offset = 0            # moves every descriptor ring, 512-byte steps
        self._fresh_model()
        dut.rst_n.value = 0

    def _fresh_model(self):
        self.model = Engine(cd_build=self.cd_build)
        self.enabled = [False] * rm.NCTX
        self.draining = [False] * rm.NCTX
        self.host_head = [0] * rm.NCTX
        self.host_tail = [0] * rm.NCTX
        self.ring_log2 = [(0, 0)] * rm.NCTX
        self.posted = [dict() for _ in range(rm.NCTX)]
        self.blocks_of = [dict() for _ in range(rm.NCTX)]
        self.rung = [0] * rm.NCTX
        self.work = WorkLedger()

    # START AND RESET

    async def start(self):
        # The clock toggles in the GPI layer. A Python clock task costs two wakeups and two
        # scheduled writes per cycle, a tenth to a quarter of a top test's CPU time.
        clock = Clock(self.dut.clk, CLOCK_NS, unit="ns", impl="gpi")
        cocotb.start_soon(clock.start(start_high=False))
        self.mem.start()
        await self.reset()
        self.cd_build = bool(await self.read(rm.BUILD) & 1)
        self.model.cd_build = self.cd_build

    async def reset(self, cycles=8):
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        self.dut.rst_n.value = 1
        self._fresh_model()
        await RisingEdge(self.dut.clk)
        self.reset_cycle = self.mem.cycle

    def watch_launches(self):
        """Record every slot launched into the chain."""
        if self.launches is None:
            self.launches = LaunchMonitor(self.dut, lambda: self.mem.cycle)
            self.launches.start()
        return self.launches

    def slow_host(self, stall):
        """Change the stall probability of every memory channel from now on."""
        if not hasattr(self.mem, "stall"):
            self.fail("the memory model has no stall setting")
        self.mem.stall = stall

    async def cycles(self, count):
        # One timer and one edge instead of a wakeup on every edge
        steps = self.mem.steps_before_edge(count) if count > 1 else None
        if steps is None:
            await ClockCycles(self.dut.clk, count)
            return
        await Timer(steps, "step")
        await RisingEdge(self.dut.clk)

    def slot_phase(self, cycle=None):
        """Cycles since the last slot boundary, with boundaries every SLOT cycles from reset."""
        cycle = self.mem.cycle if cycle is None else cycle
        return (cycle - self.reset_cycle) % SLOT

    async def to_slot_phase(self, phase):
        """Wait for the next cycle at the given slot phase."""
        await self.cycles((phase - self.slot_phase() - 1) % SLOT + 1)

    def fail(self, text):
        self.dut._log.error(text)
        self.failures.append(text)

    def finish(self):
        """Raise on anything recorded by the checks or the bus models."""
        problems = list(self.failures)
        problems += ["memory bus: " + v for v in self.mem.violations]
        problems += ["sample stream: " + v for v in self.stream.violations]
        if problems:
            raise CheckError("\n".join(problems[:40]))

    # REGISTERS

    async def write(self, address, value, expect=rm.OKAY):
        resp = await self.regs.write(address, value)
        if expect is not None and resp != expect:
            self.fail(f"write {address:#05x} <- {value:#x}: resp {resp}, expected {expect}")
        return resp

    async def read(self, address, expect=rm.OKAY):
        data, resp = await self.regs.read(address)
        if expect is not None and resp != expect:
            self.fail(f"read {address:#05x}: resp {resp}, expected {expect}")
        if data is None:
            self.fail(f"read {address:#05x}: data has unknown bits")
            return 0
        return data

    async def expect_read(self, address, value, mask=0xFFFFFFFF, text=""):
        data = await self.read(address)
        if (data & mask) != (value & mask):
            self.fail(f"read {address:#05x}{' ' + text if text else ''}: {data & mask:#x}, "
                      f"expected {value & mask:#x}")
        return data

    async def poll(self, address, mask, value, limit, interval=16):
        """Wait until (register & mask) == value; returns the last value read."""
        start = self.mem.cycle
        while True:
            data = await self.read(address)
            if data & mask == value:
                return data
            if self.mem.cycle - start > limit:
                self.fail(f"register {address:#05x} stayed {data:#x} for {limit} cycles "
                          f"(waiting for mask {mask:#x} = {value:#x})")
                return data
            await self.cycles(interval)

    # CAPTURE

    async def start_capture(self, epoch, count=0, mode=0):
        await self.write(rm.CAP_EPOCH, epoch)
        await self.write(rm.CAP_COUNT, count)
        await self.write(rm.CAP_CTRL, rm.CAP_START | (rm.CAP_MODE_COUNT if mode else 0))
        self.model.capture.start(epoch, mode, count)

    async def stop_capture(self):
        await self.write(rm.CAP_CTRL, rm.CAP_STOP)
        self.model.capture.stop()

    async def capture(self, epoch, beats, marks=None, count=None):
        """Capture beats from epoch; count mode when count is given."""
        marks = marks_every_ms(len(beats)) if marks is None else marks
        await self.start_capture(epoch, count or 0, 1 if count else 0)
        await self.stream.send(beats, marks)
        await self.cycles(8)

    async def check_stamps(self, slots=None, bits=0x3FFFF):
        for slot in range(rm.RING_MS) if slots is None else slots:
            await self.expect_read(rm.stamp(slot), self.model.capture.stamps[slot].word(), bits,
                                   f"STAMP[{slot}]")

    # CODES

    def code_address(self, code):
        return CODE_IMAGES + 0x100 * code

    async def load_code(self, code, chips, sign_base=0, sign_bits=None, outcome="done",
                        address=None):
        image = words.code_image_words(chips, sign_base, sign_bits)
        address = self.code_address(code) if address is None else address
        self.mem.write_words(address, image)
        await self.write(rm.CODE_ADDR, address)
        await self.write(rm.CODE_CMD, rm.CODE_GO | code)
        status = await self.poll(rm.CODE_STATUS, rm.CODEST_BUSY, 0, 4000)
        expected = {"done": rm.CODEST_DONE, "refused": rm.CODEST_REFUSED,
                    "error": rm.CODEST_ERROR}[outcome]
        if status & 0xE != expected:
            self.fail(f"code {code} load: CODE_STATUS {status:#x}, expected {expected:#x}")
        self.model.codes.load(code, image, in_use=outcome == "refused",
                              bus_error=outcome == "error")
        loaded = await self.read(rm.CODE_LOADED)
        if bool(loaded >> code & 1) != self.model.codes.loaded(code):
            self.fail(f"code {code} load ({outcome}): CODE_LOADED {loaded:#x}")
        return status

    # CONTEXTS

    def dring_base(self, c):
        return DESC_RINGS + 0x2_0000 * c + self.ring_offset

    def rring_base(self, c):
        return RECORD_RINGS + 0x1000 * c

    async def setup_context(self, c, region, window, dring_log2=3, rring_log2=3, weight=1,
                            enable=True):
        await self.write(rm.ctx(c, rm.CTX_WEIGHT), weight)
        await self.write(rm.ctx(c, rm.CTX_REGION), rm.region_word(*region))
        await self.write(rm.ctx(c, rm.CTX_WINDOW), rm.window_word(*window))
        await self.write(rm.ctx(c, rm.DRING_BASE), self.dring_base(c))
        await self.write(rm.ctx(c, rm.DRING_LOG2), dring_log2)
        await self.write(rm.ctx(c, rm.RRING_BASE), self.rring_base(c))
        await self.write(rm.ctx(c, rm.RRING_LOG2), rring_log2)
        self.model.contexts[c] = ContextConfig(region[0], region[1], window[0], window[1])
        self.ring_log2[c] = (dring_log2, rring_log2)
        self.host_head[c] = await self.read(rm.ctx(c, rm.DRING_HEAD))
        self.host_tail[c] = await self.read(rm.ctx(c, rm.RRING_TAIL))
        if enable:
            await self.enable(c)

    def control_word(self, c, enable=None, drain=None):
        enable = self.enabled[c] if enable is None else enable
        drain = self.draining[c] if drain is None else drain
        return (rm.CTL_ENABLE if enable else 0) | (rm.CTL_DRAIN if drain else 0)

    async def enable(self, c, on=True, expect=rm.OKAY):
        resp = await self.write(rm.ctx(c, rm.CTX_CTRL), self.control_word(c, enable=on), expect)
        if resp == rm.OKAY:
            self.enabled[c] = on
            self.model.pins[c] = on or bool(self.posted[c])
        return resp

    async def drain(self, c, on=True):
        await self.write(rm.ctx(c, rm.CTX_CTRL), self.control_word(c, drain=on))
        self.draining[c] = on

    async def abort(self, c):
        await self.write(rm.ctx(c, rm.CTX_CTRL), self.control_word(c) | rm.CTL_ABORT)

    # DESCRIPTORS AND RECORDS

    def result_address(self, c, index):
        return RESULTS + 0x400 * (64 * c + index % 64)

    def post(self, c, desc, fill_result=True):
        """Place a descriptor in the next ring slot; returns its index and expected outcome."""
        index = self.host_head[c] & 0xFFFF
        if desc.resaddr == 0:
            desc.resaddr = self.result_address(c, index)
        if desc.jobid == 0:
            desc.jobid = (0xB0000000 | (c << 24) | index)
        size = 1 << self.ring_log2[c][0]
        self.mem.write_words(self.dring_base(c) + 512 * (index % size), desc.words())
        if fill_result:
            self.mem.fill(desc.resaddr, 8 * max(desc.nsat, 1), RESULT_FILL)
        record, result, detail = self.model.outcome(c, desc.words(), index)
        self.posted[c][index] = (desc, record, result, detail)
        self.blocks_of[c][index] = job_blocks(desc) if result is not None else 0
        self.host_head[c] += 1
        self.model.pins[c] = True
        return index

    def expect_aborted(self, c, index):
        """Expect an aborted record and no result for a posted job."""
        desc, expected, _, _ = self.posted[c][index]
        if words.decode_record(expected)["saturated"]:
            self.fail(f"context {c} job {index} saturates in the model, so the flag of its "
                      "aborted record is not known")
        record = words.record_words(desc.jobid, words.ABORTED, words.NONE, False, desc.nsat, 0,
                                    index)
        self.posted[c][index] = (desc, record, None, None)

    async def ring(self, c):
        await self.write(rm.ctx(c, rm.DRING_HEAD), self.host_head[c] & 0xFFFF)
        blocks = sum(self.blocks_of[c].get(i, 0) for i in range(self.rung[c], self.host_head[c]))
        self.rung[c] = self.host_head[c]
        if self.enabled[c] and not self.draining[c]:
            self.work.add(c, self.mem.cycle, blocks)

    async def settle_work(self, c, cycle, wait=4 * SLOT):
        """Limit the entitled blocks of a context that stopped fetching at a cycle to the
        descriptors it fetched. A fetch under way at that cycle still completes, so the tail
        is read after a wait."""
        await self.cycles(wait)
        tail = await self.read(rm.ctx(c, rm.DRING_TAIL))
        blocks = sum(b for index, b in self.blocks_of[c].items() if index < tail)
        self.work.set(c, cycle, blocks)
        return tail, blocks

    def fetch_cycles(self, c):
        """Cycles of the first read burst of each descriptor fetch of context c."""
        base = self.dring_base(c)
        size = 1 << self.ring_log2[c][0]
        return [cycle for cycle, address, _, _ in self.mem.read_log
                if base <= address < base + 512 * size and (address - base) % 512 == 0]

    async def wait_records(self, c, count, limit):
        """Wait until count records are pending for the host; returns RRING_HEAD."""
        target = (self.host_tail[c] + count) & 0xFFFF
        start = self.mem.cycle
        while True:
            head = await self.read(rm.ctx(c, rm.RRING_HEAD))
            if ((head - self.host_tail[c]) & 0xFFFF) >= count:
                return head
            if self.mem.cycle - start > limit:
                status = await self.read(rm.ctx(c, rm.CTX_STATUS))
                tail = await self.read(rm.ctx(c, rm.DRING_TAIL))
                self.fail(f"context {c}: RRING_HEAD {head} did not reach {target} within {limit} "
                          f"cycles (CTX_STATUS {status:#x}, DRING_TAIL {tail})")
                return head
            await self.cycles(64)

    async def take_record(self, c):
        """Read the next record and hand its slot back."""
        size = 1 << self.ring_log2[c][1]
        index = self.host_tail[c]
        record = self.mem.read_words(self.rring_base(c) + 16 * (index % size), 2)
        self.host_tail[c] += 1
        await self.write(rm.ctx(c, rm.RRING_TAIL), self.host_tail[c] & 0xFFFF)
        return record

    def check_record(self, c, record):
        """Compare a record and its result block with the model; returns the job index."""
        fields = words.decode_record(record)
        index = fields["index"]
        if index not in self.posted[c]:
            self.fail(f"context {c}: record for unknown descriptor index {index}: {fields}")
            return None
        desc, expected, result, _ = self.posted[c].pop(index)
        if not self.posted[c] and not self.enabled[c]:
            self.model.pins[c] = False
        if record != expected:
            self.fail(f"context {c} job {index}: record {fields}, expected "
                      f"{words.decode_record(expected)}")
        count = 8 * desc.nsat
        seen = self.mem.read_words(desc.resaddr, count)
        if result is None:
            if any(w != RESULT_FILL for w in seen) or self.mem.writes_to(desc.resaddr,
                                                                          desc.resaddr + 8 * count):
                self.fail(f"context {c} job {index}: result block written for a rejected job")
        else:
            self.compare_result(c, index, desc, seen, result)
        return index

    def compare_result(self, c, index, desc, seen, expected):
        for position, (got, want) in enumerate(zip(seen, expected)):
            if got != want:
                sat, rank, word = position // 8, position // 2 % 4, position % 2
                self.fail(f"context {c} job {index} sat {sat} rank {rank} word {word}: "
                          f"{got:#018x} {words.decode_peak(seen[position - word:position - word + 2])}"
                          f", expected {want:#018x} "
                          f"{words.decode_peak(expected[position - word:position - word + 2])}")

    async def collect(self, c, count, limit):
        """Wait for count records of context c and check each; returns their job indices."""
        await self.wait_records(c, count, limit)
        pending = ((await self.read(rm.ctx(c, rm.RRING_HEAD))) - self.host_tail[c]) & 0xFFFF
        return [self.check_record(c, await self.take_record(c)) for _ in range(min(pending, count))]

    def record_cycles(self, c):
        """Cycles at which record writes to the ring of context c were taken."""
        low = self.rring_base(c)
        high = low + 16 * (1 << self.ring_log2[c][1])
        return [entry[0] for entry in self.mem.writes_to(low, high)]

    async def run_jobs(self, c, descs, limit=None):
        """Post descriptors, ring once and check every record against the model."""
        indices = [self.post(c, d) for d in descs]
        await self.ring(c)
        limit = limit or sum(job_cycles(d) for d in descs)
        await self.wait_records(c, len(descs), limit)
        seen = []
        pending = ((await self.read(rm.ctx(c, rm.RRING_HEAD))) - self.host_tail[c]) & 0xFFFF
        for _ in range(min(pending, len(descs))):
            seen.append(self.check_record(c, await self.take_record(c)))
        if seen != indices[:len(seen)]:
            self.fail(f"context {c}: records for {seen}, expected {indices}")
        return seen


# HOST

class HostRings:
    """Keeps every descriptor ring topped up as records arrive, and checks each record."""

    def __init__(self, env, contexts, jobs, ahead=POSTED_AHEAD):
        self.env = env
        self.contexts = contexts
        self.jobs = jobs
        self.ahead = ahead if isinstance(ahead, dict) else {c: ahead for c in contexts}
        self.outstanding = {c: 0 for c in contexts}
        self.taken = {c: 0 for c in contexts}
        self.doorbell = None

    def _top_up(self, c):
        while self.outstanding[c] < self.ahead[c]:
            self.env.post(c, self.jobs(c))
            self.outstanding[c] += 1

    async def start(self, order=None):
        for c in self.contexts:
            self._top_up(c)
        self.doorbell = self.env.mem.cycle
        for c in order or self.contexts:
            await self.env.ring(c)

    async def _take(self, c):
        env = self.env
        head = await env.read(rm.ctx(c, rm.RRING_HEAD))
        for _ in range((head - env.host_tail[c]) & 0xFFFF):
            env.check_record(c, await env.take_record(c))
            self.taken[c] += 1
            self.outstanding[c] -= 1
        if env.enabled[c] and not env.draining[c]:
            self._top_up(c)
            await env.ring(c)

    async def serve(self, until, finished=None):
        """Serve records until the cycle bound or until finished() holds."""
        env = self.env
        while env.mem.cycle < until and not (finished and finished()):
            if env.dut.irq.value != 1:
                await env.cycles(16)
                continue
            status = await env.read(rm.IRQ_STATUS)
            if status & IRQ_ERRORS:
                env.fail(f"error interrupt, IRQ_STATUS {status:#x}")
                return
            await env.write(rm.IRQ_STATUS, status & IRQ_RECORDS)
            for c in self.contexts:
                if status >> (rm.IRQ_RECORD + c) & 1:
                    await self._take(c)

    async def sweep(self):
        for c in self.contexts:
            await self._take(c)


# FAIRNESS AT THE LAUNCH PORT

def backlog_by_slot(env, launches, contexts, since):
    """Contexts backlogged at each launch from a cycle on: those that have launched fewer
    blocks than they are entitled to."""
    launched = {c: 0 for c in contexts}
    flags = []
    for launch in launches:
        flags.append({c for c in contexts if launch.cycle >= since
                      and launched[c] < env.work.total(c, launch.cycle)})
        if launch.kind == KIND_BLOCK and launch.ctx in launched:
            launched[launch.ctx] += 1
    return flags


def judge_windows(env, text, launches, weights, since):
    """Every 256-slot window with all contexts backlogged against quotas and shares."""
    log = env.dut._log.info
    owners = [launch.owner for launch in launches]
    backlog = backlog_by_slot(env, launches, weights, since)
    report = launch_windows(owners, backlog, weights)
    quota, share = quotas(weights), shares(weights)
    for c in sorted(weights):
        log(f"{text}: context {c} weight {weights[c]}, share {share[c]:.2f}, quota {quota[c]}, "
            f"block and fill slots per window {report.low.get(c, '-')} to "
            f"{report.high.get(c, '-')}, worst deviation {report.deviation[c]:.2f}")
    idle = sum(1 for owner in owners if owner is None)
    fills = sum(1 for launch in launches if launch.kind == KIND_FILL)
    log(f"{text}: {len(launches)} slots ({idle} idle, {fills} fills), {report.counted} windows "
        f"counted, {report.excluded} excluded with a context not backlogged, "
        f"{report.off_quota} context counts off the quota, {len(report.outside)} outside the "
        f"share by more than one slot, worst deviation {report.worst:.2f} slots")
    gaps = env.launches.gaps()
    if gaps:
        env.fail(f"{text}: launches not one slot apart: {gaps[:4]}")
    if report.counted == 0:
        env.fail(f"{text}: no 256-slot window with every context backlogged")
    if report.outside:
        start, c, count = report.outside[0]
        env.fail(f"{text}: {len(report.outside)} context counts outside the share by more "
                 f"than one slot, the first context {c} with {count} slots against "
                 f"{share[c]:.2f} in the window from slot {start}")
    return report


async def fairness_run(env, text, weights, jobs):
    """Keep every context backlogged for the windows and judge them."""
    monitor = env.watch_launches()
    host = HostRings(env, list(weights), jobs)
    await host.start()
    since = host.doorbell + WARM_SLOTS * SLOT
    await host.serve(since + (256 + WINDOW_EXTRA) * SLOT)
    await host.sweep()
    judge_windows(env, text, monitor.since(host.doorbell), weights, since)
