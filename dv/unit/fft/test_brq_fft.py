import os
import pathlib
import random
import sys

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

REPO = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv" / "model"))

from brq_model import fixed  # noqa: E402
from brq_model.sched_model import TAG_FIELDS, tag_decode, tag_encode  # noqa: E402

# DESIGN CONSTANTS
# Latency from s_first to m_first, and from s_first to the first spectrum cache access,
# as documented in brq_fft.
LATENCY = 1604
SPEC_PHASE = 540
SLOT = 512
LANES = 4
NPHASE = 2048

KIND_IDLE, KIND_BLOCK, KIND_FILL, KIND_SCAN = 0, 1, 2, 3
SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


# TAGS

# The field layout is read from the shared definitions of the RTL. Extra bits go to the
# slide and threshold fields, which the transform passes through untouched.
def make_tag(kind, ctx=0, job=0, entry=0, exp=0, dhi=0, clast=0, cell=0, extra=0):
    return tag_encode(dict(kind=kind, ctx=ctx, job=job, cell=cell, entry=entry, exp=exp,
                           dhi=dhi, clast=clast, slide=extra & 0x7FF, thr=extra >> 11))


def tag_field(tag, name):
    return tag_decode(tag)[name]


def tag_exp(tag):
    return fixed.signed(tag_field(tag, "exp"), TAG_FIELDS["exp"][1])


def with_exp(tag, exp):
    low, width = TAG_FIELDS["exp"]
    mask = (1 << width) - 1
    return (tag & ~(mask << low)) | ((exp & mask) << low)


# LANE ORDER
# Forward output cycle c, lane l = 2 l1 + l0 holds element {c[8:1], l1, c[0], l0}.

def element_of(cycle, lane):
    return (lane & 1) | ((cycle & 1) << 1) | ((lane >> 1) << 2) | ((cycle >> 1) << 3)


ELEMENT = np.array([[element_of(c, l) for l in range(LANES)] for c in range(SLOT)])


def spectrum_words(cr, ci):
    """Cache words of a spectrum given per element in forward output order."""
    words = []
    for cycle in range(SLOT):
        word = 0
        for lane in range(LANES):
            p = ELEMENT[cycle, lane]
            word |= (((int(ci[p]) & 0xFF) << 8) | (int(cr[p]) & 0xFF)) << (16 * lane)
        words.append(word)
    return words


def spectrum_from_words(words):
    cr = np.zeros(NPHASE, np.int64)
    ci = np.zeros(NPHASE, np.int64)
    for cycle, word in enumerate(words):
        for lane in range(LANES):
            p = ELEMENT[cycle, lane]
            cr[p] = fixed.signed(word >> (16 * lane), 8)
            ci[p] = fixed.signed(word >> (16 * lane + 8), 8)
    return cr, ci


def pack_lanes(xr, xi):
    """Chain words: lane l at cycle t carries sample 512 l + t as {Q, I}."""
    words = []
    for t in range(SLOT):
        word = 0
        for lane in range(LANES):
            n = SLOT * lane + t
            word |= (((int(xi[n]) & 0xFFFF) << 16) | (int(xr[n]) & 0xFFFF)) << (32 * lane)
        words.append(word)
    return words


def unpack_lanes(words):
    xr = np.zeros(NPHASE, np.int64)
    xi = np.zeros(NPHASE, np.int64)
    for t, word in enumerate(words):
        for lane in range(LANES):
            n = SLOT * lane + t
            xr[n] = fixed.signed(word >> (32 * lane), 16)
            xi[n] = fixed.signed(word >> (32 * lane + 16), 16)
    return xr, xi


# SLOTS

class Slot:
    def __init__(self, kind, tag, xr=None, xi=None, chips=None):
        self.kind = kind
        self.tag = tag
        self.xr = np.zeros(NPHASE, np.int64) if xr is None else np.asarray(xr, np.int64)
        self.xi = np.zeros(NPHASE, np.int64) if xi is None else np.asarray(xi, np.int64)
        self.chips = chips
        self.start = None
        self.words = pack_lanes(self.xr, self.xi)
        self.chip_words = None
        if chips is not None:
            self.chip_words = [sum(int(chips[SLOT * lane + t]) << lane for lane in range(LANES))
                               for t in range(SLOT)]
        self.expected = None     # (rr, ri, exp) of the inverse output
        self.fill_words = None   # expected cache words of a fill
        self.spectrum = None     # (cr, ci) read by a block slot


def block_slot(xr, xi, entry, exp=-2, ctx=0, job=0, dhi=0, clast=0, cell=0):
    tag = make_tag(KIND_BLOCK, ctx=ctx, job=job, entry=entry, exp=exp, dhi=dhi, clast=clast,
                   cell=cell)
    return Slot(KIND_BLOCK, tag, xr, xi)


def fill_slot(chip_bits, entry, ctx=0, job=0):
    tag = make_tag(KIND_FILL, ctx=ctx, job=job, entry=entry)
    return Slot(KIND_FILL, tag, chips=np.asarray(chip_bits, np.int64))


def idle_slot(kind=KIND_IDLE, extra=0):
    return Slot(kind, make_tag(kind, extra=extra))


# BENCH

class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.cache = {}              # entry -> 512 words, as the design wrote or the test loaded
        self.model_cache = {}        # entry -> (cr, ci) by the reference model
        self.schedule = {}           # start cycle -> slot
        self.slots = []
        self.reset_cycles = set()
        self.reads = []              # (cycle, addr)
        self.writes = []             # (cycle, addr, data)
        self.fill_done = []          # (cycle, entry)
        self.rel_mul = []            # (cycle, entry)
        self.outputs = []            # dicts: first cycle, tag, words, complete
        self.pending_reads = [None, None]
        self.current = None
        self.last_reset = -1

    def load_spectrum(self, entry, cr, ci):
        self.cache[entry] = spectrum_words(cr, ci)
        self.model_cache[entry] = (np.array(cr), np.array(ci))

    def random_spectrum(self, entry, limit=127):
        cr = np.array([self.rng.randint(-limit, limit) for _ in range(NPHASE)])
        ci = np.array([self.rng.randint(-limit, limit) for _ in range(NPHASE)])
        self.load_spectrum(entry, cr, ci)
        return cr, ci

    def add(self, slot, start):
        slot.start = start
        self.schedule[start] = slot
        self.slots.append(slot)
        return slot

    def add_run(self, slots, start):
        for index, slot in enumerate(slots):
            self.add(slot, start + SLOT * index)
        return start + SLOT * len(slots)

    def reset_at(self, first, length):
        for cycle in range(first, first + length):
            self.reset_cycles.add(cycle)

    # Expected values, in slot order, from the reference model only.
    def predict(self):
        cache = {entry: value for entry, value in self.model_cache.items()}
        for slot in sorted(self.slots, key=lambda s: s.start):
            entry = tag_field(slot.tag, "entry")
            if slot.kind == KIND_FILL:
                xr = np.where(slot.chips != 0, -16383, 16383)
                yr, yi = fixed.forward(xr, np.zeros(NPHASE, np.int64))
                cr, ci = fixed.quantize_spectrum(yr, yi)
                cache[entry] = (cr, ci)
                slot.fill_words = spectrum_words(cr, ci)
                slot.expected = (np.zeros(NPHASE, np.int64), np.zeros(NPHASE, np.int64), None)
            elif slot.kind == KIND_BLOCK:
                cr, ci = cache[entry]
                slot.spectrum = (cr, ci)
                yr, yi = fixed.forward(slot.xr, slot.xi)
                pr, pi = fixed.multiply(yr, yi, cr, ci)
                nr, ni, sn = fixed.block_normalize(pr, pi)
                rr, ri = fixed.inverse(nr, ni)
                slot.sn = sn
                slot.expected = (rr, ri, tag_exp(slot.tag) + sn + 22)
            else:
                slot.expected = (np.zeros(NPHASE, np.int64), np.zeros(NPHASE, np.int64), None)

    async def run(self, cycles):
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            k = self.cycle
            in_reset = k in self.reset_cycles
            dut.rst_n.value = 0 if in_reset else 1
            if in_reset:
                self.last_reset = k
                self.current = None
                self.pending_reads = [None, None]
            if k in self.schedule:
                self.current = self.schedule[k]
            slot = self.current
            if slot is not None and k - slot.start >= SLOT:
                slot = self.current = None
            if slot is not None:
                t = k - slot.start
                dut.s_first.value = 1 if t == 0 else 0
                dut.s_valid.value = 1
                dut.s_tag.value = slot.tag
                dut.s_data.value = slot.words[t] if slot.kind != KIND_FILL else 0
                if slot.kind == KIND_FILL:
                    dut.s_fill_first.value = 1 if t == 0 else 0
                    dut.s_fill_valid.value = 1
                    dut.s_fill_chips.value = slot.chip_words[t]
                else:
                    dut.s_fill_first.value = 0
                    dut.s_fill_valid.value = 0
                    dut.s_fill_chips.value = 0
            else:
                dut.s_first.value = 0
                dut.s_valid.value = 0
                dut.s_fill_first.value = 0
                dut.s_fill_valid.value = 0
                dut.s_fill_chips.value = 0
                dut.s_data.value = 0
                dut.s_tag.value = 0

            # cache read data for the read of two cycles ago
            answer = self.pending_reads.pop(0)
            dut.spec_rdata.value = answer if answer is not None else 0
            if not in_reset:
                self.sample(k)
            else:
                self.pending_reads.append(None)
            self.cycle += 1

    def sample(self, k):
        dut = self.dut
        read = None
        if int(dut.spec_en.value):
            addr = int(dut.spec_addr.value)
            entry, word = addr >> 9, addr & (SLOT - 1)
            if int(dut.spec_we.value):
                data = int(dut.spec_wdata.value)
                self.writes.append((k, addr, data))
                self.cache.setdefault(entry, [0] * SLOT)[word] = data
            else:
                self.reads.append((k, addr))
                read = self.cache.get(entry, [0] * SLOT)[word]
        self.pending_reads.append(read)
        if int(dut.fill_done_valid.value):
            self.fill_done.append((k, int(dut.fill_done_entry.value)))
        if int(dut.rel_mul_valid.value):
            self.rel_mul.append((k, int(dut.rel_mul_entry.value)))
        valid = int(dut.m_valid.value)
        first = int(dut.m_first.value)
        if first:
            assert valid, "m_first without m_valid at cycle %d" % k
            if self.outputs and not self.outputs[-1]["complete"]:
                raise AssertionError("m_first at cycle %d inside an output slot" % k)
            self.outputs.append({"first": k, "tag": int(dut.m_tag.value), "words": [],
                                 "complete": False})
        if valid:
            assert self.outputs, "m_valid before any m_first at cycle %d" % k
            record = self.outputs[-1]
            assert not record["complete"], "m_valid past the slot at cycle %d" % k
            assert int(dut.m_tag.value) == record["tag"], "m_tag changed inside a slot"
            record["words"].append(int(dut.m_data.value))
            if len(record["words"]) == SLOT:
                record["complete"] = True
        elif self.outputs and not self.outputs[-1]["complete"]:
            record = self.outputs[-1]
            if record["words"]:
                raise AssertionError("m_valid dropped inside a slot at cycle %d" % k)

    # CHECKS
    def survived(self, slot, end):
        """Whether a slot ran from its first cycle to `end` without a reset."""
        return not any(slot.start <= r <= end for r in self.reset_cycles)

    def check(self):
        log = self.dut._log
        by_first = {o["first"]: o for o in self.outputs}
        checked = 0
        for slot in self.slots:
            out_first = slot.start + LATENCY
            if slot.start + LATENCY + SLOT > self.cycle:
                continue
            if not self.survived(slot, out_first + SLOT):
                continue
            assert out_first in by_first, "slot at %d left no output at %d" % (slot.start, out_first)
            record = by_first.pop(out_first)
            assert record["complete"], "slot at %d left a short output" % slot.start
            rr, ri, exp = slot.expected
            seen_r, seen_i = unpack_lanes(record["words"])
            if not (np.array_equal(seen_r, rr) and np.array_equal(seen_i, ri)):
                bad = np.nonzero((seen_r != rr) | (seen_i != ri))[0]
                n = bad[0]
                raise AssertionError(
                    "slot at %d kind %d: %d outputs differ, first at phase %d: "
                    "expected (%d, %d), seen (%d, %d)"
                    % (slot.start, slot.kind, len(bad), n, rr[n], ri[n], seen_r[n], seen_i[n]))
            expected_tag = slot.tag if exp is None else with_exp(slot.tag, exp)
            assert record["tag"] == expected_tag, \
                "slot at %d: tag %x, expected %x" % (slot.start, record["tag"], expected_tag)
            slot.seen = (seen_r, seen_i)
            checked += 1
        for first, record in by_first.items():
            if record["complete"]:
                raise AssertionError("output at %d matches no slot" % first)
        self.check_cache_port()
        log.info("checked %d output slots, %d cache reads, %d cache writes",
                 checked, len(self.reads), len(self.writes))
        return checked

    def check_cache_port(self):
        reads = dict(self.reads)
        writes = {k: (a, d) for k, a, d in self.writes}
        used = set()
        fills = dict(self.fill_done)
        releases = dict(self.rel_mul)
        for slot in self.slots:
            base = slot.start + SPEC_PHASE
            entry = tag_field(slot.tag, "entry")
            if base + SLOT + 8 > self.cycle or not self.survived(slot, base + SLOT + 8):
                # a reset cut the slot short: its accesses so far are allowed, not checked
                port = reads if slot.kind == KIND_BLOCK else writes
                used.update(k for k in range(base, base + SLOT) if k in port)
                continue
            for c in range(SLOT):
                k = base + c
                addr = entry * SLOT + c
                if slot.kind == KIND_BLOCK:
                    assert reads.get(k) == addr, \
                        "slot at %d: read %s at cycle %d, expected %d" % (
                            slot.start, reads.get(k), k, addr)
                    used.add(k)
                elif slot.kind == KIND_FILL:
                    assert k in writes and writes[k][0] == addr, \
                        "slot at %d: no write of %d at cycle %d" % (slot.start, addr, k)
                    assert writes[k][1] == slot.fill_words[c], \
                        "fill at %d word %d: wrote %x, expected %x" % (
                            slot.start, c, writes[k][1], slot.fill_words[c])
                    used.add(k)
                else:
                    assert k not in reads and k not in writes, \
                        "slot at %d of kind %d touched the cache" % (slot.start, slot.kind)
            last = base + SLOT - 1
            if slot.kind == KIND_FILL:
                assert fills.pop(last + 1, None) == entry, \
                    "fill at %d: no fill_done for entry %d after the last write" % (
                        slot.start, entry)
            # Only the last block of a satellite, one with DHI and CLAST, releases its entry
            hit = [k for k in releases if last < k <= last + 4]
            if (slot.kind == KIND_BLOCK and tag_field(slot.tag, "dhi")
                    and tag_field(slot.tag, "clast")):
                assert len(hit) == 1, "block at %d: %d releases" % (slot.start, len(hit))
                assert releases.pop(hit[0]) == entry, "block at %d: release of entry %d" % (
                    slot.start, entry)
            else:
                assert not hit, "slot at %d of kind %d released an entry" % (slot.start, slot.kind)
        stray_reads = [k for k in reads if k not in used]
        stray_writes = [k for k in writes if k not in used]
        assert not stray_writes, "cache writes outside fill slots at %s" % stray_writes[:4]
        assert not stray_reads, "cache reads outside block slots at %s" % stray_reads[:4]
        assert not fills, "fill_done without a fill at %s" % list(fills)[:4]
        assert not releases, "rel_mul without a last block at %s" % list(releases)[:4]


async def start_bench(dut, seed_offset=0):
    rng = random.Random(SEED * 1000 + seed_offset)
    bench = Bench(dut, rng)
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.rst_n.value = 0
    dut.s_first.value = 0
    dut.s_valid.value = 0
    dut.s_tag.value = 0
    dut.s_data.value = 0
    dut.s_fill_first.value = 0
    dut.s_fill_valid.value = 0
    dut.s_fill_chips.value = 0
    dut.spec_rdata.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    return bench


def random_block(rng, limit=16384):
    xr = np.array([rng.randint(-limit, limit) for _ in range(NPHASE)])
    xi = np.array([rng.randint(-limit, limit) for _ in range(NPHASE)])
    return xr, xi


def random_chips(rng, rate=0x7FE00000):
    chips = np.array([rng.randint(0, 1) for _ in range(fixed.CHIPS)])
    xr, _ = fixed.code_samples(chips, rate)
    return chips, (xr < 0).astype(np.int64)


def snr_db(reference, seen):
    noise = np.sum(np.abs(seen - reference) ** 2)
    return float("inf") if noise == 0 else 10.0 * np.log10(np.sum(np.abs(reference) ** 2) / noise)


def natural_spectrum(cr, ci):
    value = np.zeros(NPHASE, complex)
    value[fixed.BITREV] = cr + 1j * ci
    return value


# TESTS

@cocotb.test()
async def test_random_blocks(dut):
    """Random blocks back to back on random spectra, with tags, exponents and releases."""
    bench = await start_bench(dut, 1)
    rng = bench.rng
    for entry in range(4):
        bench.random_spectrum(entry)
    slots = []
    for index in range(6):
        xr, xi = random_block(rng)
        slots.append(block_slot(xr, xi, entry=index % 4, exp=rng.randint(-13, -2),
                                ctx=rng.randint(0, 7), job=rng.randint(0, 7),
                                dhi=index % 2, clast=index // 2 % 2, cell=rng.randint(0, 31)))
    end = bench.add_run(slots, 10)
    bench.predict()
    await bench.run(end + LATENCY + 40)
    assert bench.check() == len(slots)


@cocotb.test()
async def test_patterns(dut):
    """Impulse, single tone, full scale, all zero and alternating sign blocks."""
    bench = await start_bench(dut, 2)
    cr, ci = bench.random_spectrum(0)
    n = np.arange(NPHASE)
    impulse_r = np.zeros(NPHASE, np.int64)
    impulse_r[37] = 16384
    tone = np.exp(2j * np.pi * 45 * n / NPHASE) * 16383
    full_r = np.where(np.arange(NPHASE) % 3 == 0, 16384, -16384)
    full_i = np.where(np.arange(NPHASE) % 5 == 0, -16384, 16384)
    alternating = np.where(n % 2 == 0, 16384, -16384)
    patterns = [
        (impulse_r, np.zeros(NPHASE, np.int64)),
        (np.round(tone.real).astype(np.int64), np.round(tone.imag).astype(np.int64)),
        (full_r, full_i),
        (np.full(NPHASE, 16384), np.full(NPHASE, -16384)),
        (np.zeros(NPHASE, np.int64), np.zeros(NPHASE, np.int64)),
        (alternating, -alternating),
    ]
    slots = [block_slot(xr, xi, entry=0, exp=-3) for xr, xi in patterns]
    end = bench.add_run(slots, 5)
    bench.predict()
    await bench.run(end + LATENCY + 40)
    assert bench.check() == len(slots)
    zero = slots[4]
    assert zero.sn == 0 and zero.expected[2] == -3 + 22


@cocotb.test()
async def test_mixed_slots(dut):
    """Idle, scan and fill slots between blocks; a fill and then a block on its entry."""
    bench = await start_bench(dut, 3)
    rng = bench.rng
    bench.random_spectrum(3)
    chips_a, bits_a = random_chips(rng)
    chips_b, bits_b = random_chips(rng, rate=0x7FE01234)
    delay = 300
    xr, _ = fixed.code_samples(chips_a, 0x7FE00000)
    xr = np.roll(xr, delay)
    slots = [
        idle_slot(extra=0x1234),
        fill_slot(bits_a, entry=7, ctx=2),
        block_slot(xr, np.zeros(NPHASE, np.int64), entry=7, exp=-2, ctx=2, dhi=1, clast=1),
        idle_slot(KIND_SCAN, extra=0x4321),
        block_slot(*random_block(rng), entry=3, exp=-5, ctx=5, job=1, dhi=1, clast=1),
        fill_slot(bits_b, entry=3, ctx=5, job=1),
        idle_slot(),
        block_slot(*random_block(rng, 9000), entry=3, exp=-4, ctx=1),
    ]
    end = bench.add_run(slots, 7)
    bench.predict()
    await bench.run(end + LATENCY + 40)
    assert bench.check() == len(slots)
    rr, ri = slots[2].seen
    peak = int(np.argmax(rr.astype(float) ** 2 + ri.astype(float) ** 2))
    dut._log.info("code correlation peak at phase %d, expected %d", peak, delay)
    assert peak == delay


@cocotb.test()
async def test_reset(dut):
    """Reset in the middle of a block with slots in flight, then a block in the first cycle."""
    bench = await start_bench(dut, 4)
    rng = bench.rng
    bench.random_spectrum(1)
    before = [block_slot(*random_block(rng), entry=1, dhi=1, clast=1, ctx=3),
              fill_slot(random_chips(rng)[1], entry=9),
              block_slot(*random_block(rng), entry=1)]
    bench.add_run(before, 4)
    reset_at = 4 + 2 * SLOT + 200
    bench.reset_at(reset_at, 5)
    after = [block_slot(*random_block(rng), entry=1, exp=-7, dhi=1, clast=1, ctx=6, job=5),
             idle_slot(),
             block_slot(*random_block(rng), entry=1, exp=-6)]
    end = bench.add_run(after, reset_at + 5)
    bench.predict()
    await bench.run(end + LATENCY + 40)
    assert bench.check() == len(after)
    assert all(o["first"] > reset_at for o in bench.outputs), "an output survived the reset"
    assert not any(k > reset_at and k < reset_at + 5 + SPEC_PHASE for k, _, _ in bench.writes)


@cocotb.test()
async def test_accuracy(dut):
    """Random blocks and a code correlation against NumPy's floating-point transforms."""
    bench = await start_bench(dut, 5)
    rng = bench.rng
    chips, bits = random_chips(rng)
    code_r, _ = fixed.code_samples(chips, 0x7FE00000)
    cr, ci = fixed.quantize_spectrum(*fixed.forward(code_r, np.zeros(NPHASE, np.int64)))
    bench.load_spectrum(2, cr, ci)
    slots = []
    for _ in range(3):
        slots.append(block_slot(*random_block(rng), entry=2))
    noise = np.array([rng.gauss(0.0, 1.0) for _ in range(2 * NPHASE)]).reshape(2, NPHASE)
    signal = np.roll(code_r, 1234) / 16383.0 * 0.25 + noise[0] * 1.0
    scale = 16383 / max(np.abs(signal).max(), np.abs(noise[1]).max())
    sig_r = np.round(signal * scale).astype(np.int64)
    sig_i = np.round(noise[1] * scale).astype(np.int64)
    slots.append(block_slot(sig_r, sig_i, entry=2))
    end = bench.add_run(slots, 3)
    bench.predict()
    await bench.run(end + LATENCY + 40)
    assert bench.check() == len(slots)

    c_nat = natural_spectrum(cr, ci)
    for index, slot in enumerate(slots):
        x = slot.xr + 1j * slot.xi
        yr, yi = fixed.forward(slot.xr, slot.xi)
        y_float = np.fft.fft(x) / NPHASE
        fwd_snr = snr_db(y_float[fixed.BITREV], yr + 1j * yi)
        r_float = np.fft.ifft(np.fft.fft(x) / NPHASE * np.conj(c_nat)) / 2.0 ** slot.sn
        seen_r, seen_i = slot.seen
        corr_snr = snr_db(r_float, seen_r + 1j * seen_i)
        dut._log.info("block %d: forward SNR %.1f dB, correlation SNR %.1f dB (sn %d)",
                      index, fwd_snr, corr_snr, slot.sn)
        assert fwd_snr > 40.0 and corr_snr > 28.0
    seen_r, seen_i = slots[-1].seen
    power = seen_r.astype(float) ** 2 + seen_i.astype(float) ** 2
    peak = int(np.argmax(power))
    ideal = np.abs(np.fft.ifft(np.fft.fft(sig_r + 1j * sig_i) * np.conj(np.fft.fft(code_r))))
    dut._log.info("noisy code: peak at %d (float %d), peak to mean %.1f (float %.1f)",
                  peak, int(np.argmax(ideal)), power.max() / power.mean(),
                  (ideal ** 2).max() / (ideal ** 2).mean())
    assert peak == 1234
