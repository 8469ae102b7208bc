import os
import pathlib
import random
import re
import sys
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

REPO = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv" / "model"))

from brq_model import fixed  # noqa: E402

SLOT = 512
LANES = 4
NPHASE = 2048
ACC_MAX = (1 << 24) - 1
KIND_IDLE, KIND_BLOCK, KIND_FILL, KIND_SCAN = 0, 1, 2, 3

# Detection reads answer in a fixed number of cycles, within the bound of the unit protocol.
READ_BOUND = 8
# A cell's last rows reach the banks within this many cycles after its final pass.
SETTLE = 120
# A slot writes none of its rows to the banks earlier than this after its final pass
# predecessor's last word, so detection may still read the previous job's values then.
HOLD_WINDOW = 27
# Scan reads own the banks in these cycles of a scan slot, and their data follows three cycles on.
# Like cd, the bench counts the cycles of a slot from its scan_first pulse, which comes a cycle
# after the slot's first sample is driven.
BUDGET_START = 96
SCAN_LATENCY = 3
SCAN_FIRST_DELAY = 1
ROWS = NPHASE // 8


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


# STIMULUS

@dataclass
class Slot:
    kind: int
    tag: int
    ctx: int = 0
    job: int = 0
    cell: int = 0
    cfirst: bool = False
    clast: bool = False
    jfirst: bool = False
    exp: int = 0
    slide: int = 0
    count: int = 1
    rr: np.ndarray = None
    ri: np.ndarray = None
    words: list = None
    dropped: bool = False
    expected: dict = None


def block_slot(rng, ctx, job, cell, cfirst, clast, jfirst, jlast, exp, slide, count,
               scale=None, ordinal=0, gen=0):
    scale = rng.choice([4, 64, 1024, 8192, 32767]) if scale is None else scale
    rr = np.array([rng.randint(-scale, scale) for _ in range(NPHASE)], dtype=np.int64)
    ri = np.array([rng.randint(-scale, scale) for _ in range(NPHASE)], dtype=np.int64)
    tag = make_tag(kind=KIND_BLOCK, ctx=ctx, job=job, cell=cell, ord=ordinal, cfirst=cfirst,
                   clast=clast, jfirst=jfirst, jlast=jlast, slide=slide, exp=exp,
                   nclog=fixed.bitlen(count - 1), gen=gen)
    return Slot(KIND_BLOCK, tag, ctx, job, cell, cfirst, clast, jfirst, exp, slide, count, rr, ri)


def idle_slot(kind=KIND_IDLE):
    return Slot(kind, make_tag(kind=kind))


def scan_slot(ctx, job, first=False, last=False, state=0, gen=0):
    return Slot(KIND_SCAN, make_tag(kind=KIND_SCAN, ctx=ctx, job=job, gen=gen, sfirst=first,
                                    slast=last, sstate=state), ctx, job)


def slot_words(slot):
    if slot.words is None:
        words = []
        for t in range(SLOT):
            word = 0
            if slot.rr is not None:
                for lane in range(LANES):
                    p = lane * SLOT + t
                    cplx = ((int(slot.ri[p]) & 0xFFFF) << 16) | (int(slot.rr[p]) & 0xFFFF)
                    word |= cplx << (32 * lane)
            words.append(word)
        slot.words = words
    return slot.words


def job_blocks(rng, ctx, job, cells, count, exp0, slides, exps=None, scale=None, gen=0):
    """Block slots of one job, cell after cell; slides[c][b] and exps[c][b] per block."""
    slots = []
    for position, cell in enumerate(cells):
        for block in range(count):
            exp = exp0 if exps is None else exps[position][block]
            slots.append(block_slot(
                rng, ctx, job, cell, block == 0, block == count - 1,
                position == 0 and block == 0,
                position == len(cells) - 1 and block == count - 1,
                exp, slides[position][block], count, scale, position, gen))
    return slots


def drift_slides(rng, count, wrap=True):
    """Slides of consecutive blocks, either from a drift crossing the 2,047-to-0 wrap or random."""
    if rng.random() < 0.5:
        start = rng.choice([2040, 2046, 2047, 0, 3, 509, 1023]) if wrap else rng.randrange(NPHASE)
        step = rng.choice([1, -1, 3, -7, 9, 17, -33, 160])
        return [(start + step * b) % NPHASE for b in range(count)]
    return [rng.randrange(NPHASE) for _ in range(count)]


# REFERENCE

class Reference:
    """Expected grids and flags from the project model, in stream order."""

    def __init__(self):
        self.aexp = {}
        self.sat = {}
        self.grids = {}

    def block(self, slot):
        pair = (slot.ctx, slot.job)
        if slot.jfirst:
            self.aexp[pair] = fixed.job_exponent(slot.exp, slot.count)
            self.sat[pair] = False
        power = fixed.power(slot.rr, slot.ri)
        c, clamped = fixed.align(power, self.aexp[pair], slot.exp)
        grid = None if slot.cfirst else self.grids[slot.cell]
        grid, clamped_sum = fixed.accumulate(grid, c, slot.slide)
        self.grids[slot.cell] = grid
        self.sat[pair] = self.sat[pair] or clamped or clamped_sum
        return {"grid": grid.copy(), "aexp": self.aexp[pair], "sat": self.sat[pair]}


def signed8(value):
    return value - 256 if value & 0x80 else value


# HARNESS

class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.passes = []          # observed final passes
        self.done = []            # observed block-done tags
        self.reads = []           # (issue cycle, cell, phase, expected or None)
        self.responses = []       # (cycle, data)
        self.capture = None
        self.stable = {}          # cell -> (grid, cycle at which reads may check it)
        self.read_rate = 0.0
        self.kills = {}           # cycle -> (ctx, jobs)
        self.directed_reads = {}  # cycle -> (cell, phase, expected)
        self.errors = []
        self.cut = []             # final passes that a kill ended early
        self.scan_plan = {}       # slot index -> list of (cycle in slot, lane, cell, row)
        self.scan_due = {}        # cycle -> list of (lane, cell, row)
        self.scan_expect = {}     # cycle -> list of (lane, cell, row, 16 expected words)
        self.scan_checked = 0

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        dut.s_first.value = 0
        dut.s_valid.value = 0
        dut.s_tag.value = 0
        dut.s_data.value = 0
        dut.kill_valid.value = 0
        dut.kill_ctx.value = 0
        dut.kill_jobs.value = 0
        dut.rd_valid.value = 0
        dut.rd_cell.value = 0
        dut.rd_phase.value = 0
        dut.bank_rd_valid.value = 0
        dut.bank_rd_cell.value = 0
        dut.bank_rd_row.value = 0
        for _ in range(5):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    def sample(self):
        dut = self.dut
        if int(dut.m_valid.value):
            if int(dut.m_first.value):
                if self.capture is not None:
                    self.errors.append(f"cycle {self.cycle}: final pass restarted before its end")
                self.capture = {"tag": int(dut.m_tag.value), "aexp": signed8(int(dut.m_aexp.value)),
                                "data": [], "phase": []}
            if self.capture is None:
                self.errors.append(f"cycle {self.cycle}: final pass word without m_first")
            else:
                self.capture["data"].append(int(dut.m_data.value))
                self.capture["phase"].append(int(dut.m_phase.value))
                if int(dut.m_last.value):
                    self.capture["sat"] = bool(int(dut.m_sat.value))
                    self.capture["end"] = self.cycle
                    self.passes.append(self.capture)
                    self.capture = None
        elif self.capture is not None:
            self.cut.append(self.capture)
            self.capture = None
        if int(dut.blk_done_valid.value):
            self.done.append(int(dut.blk_done_tag.value))
        for lane, cell, row, want in self.scan_expect.pop(self.cycle, []):
            data = int(dut.bank_rd_data.value) >> (16 * 24 * lane)
            words = [(data >> (24 * j)) & ACC_MAX for j in range(16)]
            self.scan_checked += 1
            if words != want:
                self.errors.append(f"cycle {self.cycle}: scan read of cell {cell} row {row} on "
                                   f"lane {lane} gave {words[:3]}..., expected {want[:3]}...")
        if int(dut.rd_rsp_valid.value):
            try:
                data = int(dut.rd_rsp_data.value)
            except ValueError:
                data = None
            self.responses.append((self.cycle, data))

    def read_request(self):
        dut = self.dut
        if self.cycle in self.directed_reads:
            cell, phase, expected = self.directed_reads[self.cycle]
        elif self.read_rate and self.rng.random() < self.read_rate:
            cell = self.rng.randrange(32)
            phase = self.rng.randrange(NPHASE)
            expected = None
            if cell in self.stable and self.cycle >= self.stable[cell][1]:
                expected = int(self.stable[cell][0][phase])
        else:
            dut.rd_valid.value = 0
            return
        dut.rd_valid.value = 1
        dut.rd_cell.value = cell
        dut.rd_phase.value = phase
        self.reads.append((self.cycle, cell, phase, expected))

    def scan_request(self, reference):
        """Drive the scan reads due in this cycle against the grids as they are."""
        dut = self.dut
        valid = cells = rows = 0
        # A lane reads once per cycle, and a later entry of the plan replaces an earlier one.
        chosen = {lane: (cell, row) for lane, cell, row in self.scan_due.pop(self.cycle, [])}
        for lane, (cell, row) in chosen.items():
            grid = reference.grids[cell]
            want = [int(grid[(8 * row + j) % NPHASE]) for j in range(16)]
            self.scan_expect.setdefault(self.cycle + SCAN_LATENCY, []).append(
                (lane, cell, row, want))
            valid |= 1 << lane
            cells |= cell << (5 * lane)
            rows |= row << (8 * lane)
        dut.bank_rd_valid.value = valid
        dut.bank_rd_cell.value = cells
        dut.bank_rd_row.value = rows

    async def run(self, slots, reference, tail=80):
        """Drive slots back to back, then check every output against the reference."""
        dut = self.dut
        expected_passes = []
        expected_done = []
        pending_stable = []
        for index, plan in self.scan_plan.items():
            first = self.cycle + SLOT * index + SCAN_FIRST_DELAY
            for when, lane, cell, row in plan:
                self.scan_due.setdefault(first + when, []).append((lane, cell, row))
        for index, slot in enumerate(slots):
            words = slot_words(slot)
            if slot.kind == KIND_BLOCK:
                for cell in list(self.stable):
                    if cell == slot.cell:
                        del self.stable[cell]
            for t in range(SLOT):
                # The reads of a slot's last cycles go ahead of the next block's sums.
                self.scan_request(reference)
                if t == 0:
                    if slot.kind == KIND_BLOCK and not slot.dropped:
                        slot.expected = reference.block(slot)
                    dut.s_first.value = 1
                    dut.s_tag.value = slot.tag
                else:
                    dut.s_first.value = 0
                dut.s_valid.value = 1
                dut.s_data.value = words[t]
                kill = self.kills.get(self.cycle)
                if kill:
                    dut.kill_valid.value = 1
                    dut.kill_ctx.value = kill[0]
                    dut.kill_jobs.value = kill[1]
                else:
                    dut.kill_valid.value = 0
                self.read_request()
                await FallingEdge(dut.clk)
                self.cycle += 1
                self.sample()
                self.settle(pending_stable)
            if slot.kind == KIND_BLOCK:
                expected_done.append(slot.tag)
                if slot.clast and not slot.dropped:
                    expected_passes.append(slot)
                    pending_stable.append(slot)
        dut.s_valid.value = 0
        dut.s_first.value = 0
        dut.kill_valid.value = 0
        for _ in range(tail):
            self.scan_request(reference)
            self.read_request()
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.sample()
            self.settle(pending_stable)
        # Reads issued at the end of the tail are still answered before the checks.
        dut.rd_valid.value = 0
        for _ in range(READ_BOUND):
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.sample()
        self.check_passes(expected_passes)
        self.check_done(expected_done)
        self.check_reads()
        assert not self.scan_due, f"{len(self.scan_due)} cycles of scan reads never driven"
        assert not self.scan_expect, f"{len(self.scan_expect)} scan reads never answered"
        assert not self.errors, "\n".join(self.errors[:10])

    def settle(self, pending):
        """Mark a cell readable some time after its final pass has been seen."""
        while pending and len(self.passes) > 0 and pending[0].expected is not None:
            slot = pending[0]
            seen = [p for p in self.passes if p["tag"] == slot.tag and "end" in p]
            if not seen:
                return
            pending.pop(0)
            self.stable[slot.cell] = (slot.expected["grid"], seen[-1]["end"] + SETTLE)

    def check_passes(self, expected):
        got = self.passes
        assert len(got) == len(expected), \
            f"{len(got)} final passes seen, {len(expected)} expected"
        for number, (seen, slot) in enumerate(zip(got, expected)):
            assert seen["tag"] == slot.tag, f"final pass {number}: tag {seen['tag']:#x}"
            assert len(seen["data"]) == SLOT, f"final pass {number}: {len(seen['data'])} words"
            grid = np.full(NPHASE, -1, dtype=np.int64)
            for t in range(SLOT):
                for lane in range(LANES):
                    phase = (seen["phase"][t] >> (11 * lane)) & 0x7FF
                    want = (SLOT * lane + t - slot.slide) % NPHASE
                    assert phase == want, \
                        f"final pass {number}: lane {lane} cycle {t} phase {phase}, expected {want}"
                    grid[phase] = (seen["data"][t] >> (24 * lane)) & ACC_MAX
            reference = slot.expected
            bad = np.nonzero(grid != reference["grid"])[0]
            assert len(bad) == 0, (f"final pass {number} (cell {slot.cell}): {len(bad)} sums differ, "
                                   f"first at {bad[0]}: {grid[bad[0]]} against {reference['grid'][bad[0]]}")
            assert seen["aexp"] == reference["aexp"], \
                f"final pass {number}: exponent {seen['aexp']}, expected {reference['aexp']}"
            assert seen["sat"] == reference["sat"], \
                f"final pass {number}: saturation {seen['sat']}, expected {reference['sat']}"

    def check_done(self, expected):
        assert self.done == expected, \
            f"block-done tags differ: {len(self.done)} seen, {len(expected)} expected"

    def check_reads(self):
        assert len(self.responses) == len(self.reads), \
            f"{len(self.reads)} reads, {len(self.responses)} responses"
        checked = 0
        for (issued, cell, phase, expected), (answered, data) in zip(self.reads, self.responses):
            assert answered - issued <= READ_BOUND, \
                f"read of cell {cell} at {phase} answered after {answered - issued} cycles"
            if expected is not None:
                checked += 1
                assert data == expected, \
                    f"read of cell {cell} at {phase} (cycle {issued}): {data}, expected {expected}"
        self.dut._log.info("%d reads, %d checked against the model", len(self.reads), checked)


def seed_of(name):
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1")) * 1000 + sum(map(ord, name))


# TESTS

@cocotb.test()
async def test_accumulate_slides(dut):
    """Two contexts interleaved, random slides and exponents, reads racing the stream."""
    bench = Bench(dut, seed_of("slides"))
    rng = bench.rng
    await bench.reset()
    reference = Reference()
    count = 3
    first = job_blocks(rng, 0, 0, [4, 9], count, 8,
                       [drift_slides(rng, count) for _ in range(2)],
                       [[8, rng.randint(6, 10), rng.randint(5, 11)] for _ in range(2)])
    second = job_blocks(rng, 3, 1, [6, 7, 26], count, 12,
                        [drift_slides(rng, count) for _ in range(3)],
                        [[12, rng.randint(10, 14), rng.randint(9, 15)] for _ in range(3)])
    slots = []
    while first or second:
        pick = rng.random()
        if pick < 0.1:
            slots.append(idle_slot(rng.choice([KIND_IDLE, KIND_FILL])))
        elif (pick < 0.55 and first) or not second:
            slots.append(first.pop(0))
        else:
            slots.append(second.pop(0))
    bench.read_rate = 0.05
    await bench.run(slots, reference)


@cocotb.test()
async def test_same_cell_back_to_back(dut):
    """Consecutive blocks of one cell whose slides differ by one, zero and large steps."""
    bench = Bench(dut, seed_of("same"))
    rng = bench.rng
    await bench.reset()
    reference = Reference()
    count = 8
    slides = [[2046, 2047, 0, 0, 1, 9, 2047, 1200]]
    slots = job_blocks(rng, 1, 0, [13], count, 10, slides,
                       [[10, 10, 9, 11, 10, 10, 8, 12]], scale=32767)
    slots += job_blocks(rng, 1, 1, [13, 17], 4, 10,
                        [[5, 6, 7, 8], [511, 512, 513, 1]],
                        [[10] * 4, [10] * 4])
    await bench.run(slots, reference)


@cocotb.test()
async def test_saturation(dut):
    """Left shifts past the range, sums that clamp, and a job without any clamp after it."""
    bench = Bench(dut, seed_of("saturation"))
    rng = bench.rng
    await bench.reset()
    reference = Reference()
    slots = job_blocks(rng, 2, 0, [3], 4, 2, [[0, 5, 2047, 700]], [[2, 30, 9, 2]], scale=32767)
    slots += job_blocks(rng, 2, 1, [3, 7], 2, 20, [[0, 1], [100, 90]], [[20, 20], [20, 19]],
                        scale=64)
    slots += job_blocks(rng, 5, 0, [12], 2, 0, [[3, 4]], [[0, 0]], scale=32767)
    await bench.run(slots, reference)


@cocotb.test()
async def test_kill(dut):
    """A job killed with blocks in flight writes nothing more; the next job of its pair carries
    the flipped generation and writes normally."""
    bench = Bench(dut, seed_of("kill"))
    rng = bench.rng
    await bench.reset()
    reference = Reference()
    victim = job_blocks(rng, 4, 1, [20, 21], 2, 9, [[7, 8], [9, 10]])
    other = job_blocks(rng, 6, 0, [22], 3, 11, [[1, 2, 3]])
    slots = [victim[0], other[0], victim[1], other[1], victim[2], other[2], victim[3]]
    # The kill lands in the middle of the victim's second block, so that block's final pass
    # is cut and its last two blocks are dropped whole.
    kill_cycle = 2 * SLOT + SLOT // 2 + 7
    bench.kills[kill_cycle] = (4, 0b10)
    for slot in (victim[2], victim[3]):
        slot.dropped = True
    victim[1].dropped = True
    slots += job_blocks(rng, 4, 1, [20], 2, 9, [[2047, 0]], gen=1)
    await bench.run(slots, reference)
    assert len(bench.cut) == 1, f"{len(bench.cut)} final passes cut by the kill, expected 1"


@cocotb.test()
async def test_kill_first_in_flight(dut):
    """A kill that lands while the job's first block is still in the transform drops that block
    and the rest of the job. The next job of the pair writes the same cell under the flipped
    generation, and the other job bit of the context is not touched."""
    bench = Bench(dut, seed_of("in flight"))
    rng = bench.rng
    await bench.reset()
    reference = Reference()
    neighbour = job_blocks(rng, 4, 0, [10], 2, 7, [[300, 301]])
    other = job_blocks(rng, 6, 0, [22], 2, 11, [[5, 2047]])
    victim = job_blocks(rng, 4, 1, [20], 2, 9, [[40, 41]])
    renewed = job_blocks(rng, 4, 1, [20], 2, 8, [[1000, 999]], gen=1)
    for slot in victim:
        slot.dropped = True
    slots = [neighbour[0], other[0], victim[0], neighbour[1], victim[1], other[1],
             renewed[0], renewed[1]]
    # The kill lands in slot 1, before the victim's first block reaches the unit in slot 2.
    bench.kills[SLOT + SLOT // 3] = (4, 0b10)

    # A second kill of the pair with nothing in flight turns its generation back to zero, and a
    # kill in the first cycle of a job's only block drops that block.
    late = job_blocks(rng, 2, 0, [5], 1, 6, [[77]])
    late[0].dropped = True
    slots += [idle_slot(), late[0]]
    bench.kills[8 * SLOT + 100] = (4, 0b10)
    bench.kills[9 * SLOT] = (2, 0b01)
    slots += job_blocks(rng, 4, 1, [21], 1, 10, [[1500]], gen=0)
    slots += job_blocks(rng, 2, 0, [5], 1, 6, [[78]], gen=1)
    bench.read_rate = 0.02
    await bench.run(slots, reference)
    assert not bench.cut, f"{len(bench.cut)} final passes cut, expected none"


@cocotb.test()
async def test_first_cycle_after_reset(dut):
    """The unit leaves reset a cycle after rst_n rises, and the bench drives nothing in that
    cycle. In the cycle after it a slot's first sample, a kill and a read are all taken: the
    block is accumulated, the read answered, and the killed pair's next block carries the
    flipped generation."""
    bench = Bench(dut, seed_of("reset"))
    rng = bench.rng
    await bench.reset()
    reference = Reference()
    opening = job_blocks(rng, 1, 2, [6], 1, 8, [[rng.randrange(NPHASE)]])
    renewed = job_blocks(rng, 4, 3, [11], 1, 9, [[rng.randrange(NPHASE)]], gen=1)
    bench.kills[0] = (4, 1 << 3)
    bench.directed_reads[0] = (6, rng.randrange(NPHASE), None)
    await bench.run(opening + renewed, reference)


@cocotb.test()
async def test_previous_cell_after_next_job(dut):
    """Detection reads of the previous cell right after a stream see the old job's sums,
    even when the next job starts on that cell in the next slot."""
    bench = Bench(dut, seed_of("race"))
    rng = bench.rng
    await bench.reset()
    old = job_blocks(rng, 0, 0, [8, 12], 1, 10, [[rng.randrange(NPHASE)], [rng.randrange(NPHASE)]])
    new = job_blocks(rng, 0, 1, [8], 2, 10, [[rng.choice([1, 7, 9, 505]), 3]])
    slots = old + new + [idle_slot()]

    # Cell 8 finishes in slot 0 and cell 12 in slot 1, whose last word is seen 16 cycles into
    # slot 2, where the new job starts writing cell 8.
    before = Reference()
    grid = before.block(old[0])["grid"]
    last_word = 2 * SLOT + 15
    for step in range(1, HOLD_WINDOW + 1):
        phase = rng.randrange(NPHASE) if step % 2 else (new[0].slide + SLOT * (step % 4) + step) % NPHASE
        bench.directed_reads[last_word + step] = (8, phase, int(grid[phase]))
    await bench.run(slots, Reference())


@cocotb.test()
async def test_saturated_entry_next_cycle(dut):
    """An entry saturated by the sum at the last sample of a slot takes a small contribution
    from the first sample of the next slot, one cycle later."""
    bench = Bench(dut, seed_of("forward"))
    rng = bench.rng
    await bench.reset()
    reference = Reference()
    # Two large blocks sum past the range without either contribution being out of range on
    # its own, and the next block, one slide step on, adds a few units to the same entries.
    slots = job_blocks(rng, 7, 0, [30], 4, 4, [[0, 50, 100, 101]], [[4, 5, 5, 7]], scale=32767)
    for slot in (slots[0], slots[3]):
        slot.rr = np.array([rng.randint(-4, 4) for _ in range(NPHASE)], dtype=np.int64)
        slot.ri = np.array([rng.randint(-4, 4) for _ in range(NPHASE)], dtype=np.int64)
    await bench.run(slots, reference)


@cocotb.test()
async def test_kill_job_numbers(dut):
    """Job numbers 1 and 5 of one context share the low bit of the job field. A kill whose mask
    names jobs 2 and 5 drops only job 5, and job 1 keeps its exponent and generation."""
    bench = Bench(dut, seed_of("job numbers"))
    rng = bench.rng
    await bench.reset()
    reference = Reference()
    victim = job_blocks(rng, 3, 5, [20, 21], 2, 9, [[7, 8], [9, 10]])
    other = job_blocks(rng, 3, 1, [22], 3, 14, [[1, 2, 3]])
    slots = [victim[0], other[0], victim[1], other[1], victim[2], other[2], victim[3]]
    bench.kills[2 * SLOT + SLOT // 2 + 7] = (3, (1 << 5) | (1 << 2))
    for slot in victim[1:]:
        slot.dropped = True
    slots += job_blocks(rng, 3, 5, [20], 2, 6, [[2047, 0]], gen=1)
    slots += job_blocks(rng, 3, 1, [23], 1, 14, [[5]])
    await bench.run(slots, reference)
    assert len(bench.cut) == 1, f"{len(bench.cut)} final passes cut by the kill, expected 1"


def plan_scan(rng, cells, reads, cycles=None, rows=None):
    """Scan reads of a scan slot: at each cycle every lane reads one of its bank's cells."""
    plan = []
    cycles = range(BUDGET_START, SLOT) if cycles is None else cycles
    for t in cycles:
        for lane in range(LANES):
            own = [cell for cell in cells if cell % LANES == lane]
            if own and rng.random() < reads:
                row = rng.choice(rows) if rows else rng.randrange(ROWS)
                plan.append((t, lane, rng.choice(own), row))
    return plan


@cocotb.test()
async def test_scan_reads(dut):
    """Scan slots read rows r and r + 1 of one cell per bank in the budget, across the quarter
    boundaries and the wrap from row 255 to row 0. A scan slot right behind a block slot sees
    all of that block's sums from cycle 96, and the block slot right behind a scan slot changes
    nothing that the scan reads up to cycle 511. Scan slots of two jobs interleave with blocks."""
    bench = Bench(dut, seed_of("scan"))
    rng = bench.rng
    await bench.reset()
    reference = Reference()
    cells = [9, 10, 11, 12]
    job = job_blocks(rng, 2, 3, cells, 2, 10, [drift_slides(rng, 2) for _ in cells])
    other = job_blocks(rng, 5, 6, [16, 17], 1, 12, [[rng.randrange(NPHASE)], [2047]])
    renewed = job_blocks(rng, 2, 4, [9], 1, 9, [[1]])
    slots = job + [scan_slot(2, 3, first=True), other[0], scan_slot(2, 3), other[1],
                   scan_slot(5, 6, first=True, last=True, state=1), scan_slot(2, 3, last=True),
                   renewed[0], idle_slot()]
    edges = [0, 62, 63, 64, 127, 128, 191, 192, 254, 255]
    first = len(job)
    bench.scan_plan[first] = plan_scan(rng, cells, 0.7, rows=edges) + \
        plan_scan(rng, cells, 1.0, cycles=[BUDGET_START, SLOT - 1])
    bench.scan_plan[first + 2] = plan_scan(rng, cells, 0.3)
    bench.scan_plan[first + 4] = plan_scan(rng, [16, 17], 0.5, rows=edges) + \
        plan_scan(rng, [17], 1.0, cycles=[BUDGET_START])
    # The renewed job writes cell 9 in the slot right behind the last scan slot, which still
    # reads the old sums of cell 9 in its last cycles.
    bench.scan_plan[first + 5] = plan_scan(rng, cells, 0.5) + \
        plan_scan(rng, [9], 1.0, cycles=range(SLOT - 8, SLOT))
    await bench.run(slots, reference)
    dut._log.info("%d scan reads checked against the model", bench.scan_checked)
    assert bench.scan_checked > 1000, f"only {bench.scan_checked} scan reads checked"
