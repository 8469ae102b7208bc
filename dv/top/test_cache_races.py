import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import cocotb
from cocotb.triggers import RisingEdge

import regmap as rm
from brq_model import Cell, Descriptor, Satellite, words
from brq_model.sched_model import Deficits, quotas
from env import SLOT, Env, job_cycles
from scenes import SatelliteSpec, doppler_cells, fcw_of, make_scene

NOMINAL = 0x7FE00000
FAST = 0x80200000
RING_PHASE = 32
ABORT_BOUND = 1024 + 8 * SLOT
TURN_HORIZON = 48
NEWCOMER_SLOTS = 20
FIRST_SLOT_BOUND = 6


async def prepared(env, name, epoch, milliseconds, specs):
    scene = make_scene(name, milliseconds, specs)
    await env.capture(epoch, scene.beats, count=milliseconds)
    for code, chips in scene.chips.items():
        await env.load_code(code, chips)
    return scene


def report_time(env, started):
    env.dut._log.info(f"wall time {time.monotonic() - started:.1f} s, "
                      f"{env.mem.cycle - env.reset_cycle} cycles after reset")


def slot_of(env, cycle):
    return (cycle - env.reset_cycle) // SLOT


async def accepted(env, c, count, limit):
    """Wait until context c holds count accepted jobs; returns the cycle it was seen."""
    start = env.mem.cycle
    while True:
        status = await env.read(rm.ctx(c, rm.CTX_STATUS))
        if (status >> 4) & 0xF >= count:
            return env.mem.cycle
        if env.mem.cycle - start > limit:
            env.fail(f"context {c}: {(status >> 4) & 0xF} accepted jobs after {limit} cycles, "
                     f"expected {count}")
            return env.mem.cycle
        await env.cycles(2)


async def ring_until_accepted(env, c):
    """Ring context c and wait for its job; returns the cycles that bound the acceptance."""
    low = env.mem.cycle
    await env.ring(c)
    high = await accepted(env, c, 1, SLOT)
    return low, high


def first_result_write(env, desc):
    writes = env.mem.writes_to(desc.resaddr, desc.resaddr + 64 * desc.nsat)
    return writes[0][0] if writes else None


# ARBITRATION TURNS

def turns(weights, joins, horizon=TURN_HORIZON):
    """Slots won by each context under the deficit rule, each backlogged from its join slot."""
    deficits = Deficits(quotas(weights))
    won = {c: [] for c in weights}
    for slot in range(horizon):
        winner = deficits.step([c for c, join in joins.items() if join <= slot])
        if winner is not None:
            won[winner].append(slot)
    return won


def join_orders(env, hog, windows):
    """Join slots consistent with the acceptance windows, in the order of acceptance.

    The decision point inside a slot is not visible at the ports, so a job accepted in slot k
    may join the decision for slot k + 1 or k + 2. Slots are counted from the first window.
    """
    base = slot_of(env, windows[0][1])
    choices = [(c, range(slot_of(env, low) - base + 1, slot_of(env, high) - base + 3))
               for c, low, high in windows]
    orders = [{hog: 0}]
    for c, slots in choices:
        orders = [{**order, c: slot} for order in orders for slot in slots
                  if slot >= max(order.values())]
    return base, orders


# BLOCKS OF THE SHARING CONTEXT BEFORE THE SHARED FILL

# Context 0 keeps the chain busy on a cached spectrum, so neither newcomer can win a slot
# alone. Context 2 is accepted first and tags the new spectrum. Context 1 is accepted next,
# shares it and has weight 16 against 1, so its blocks on the cached spectrum and then its
# turn on the shared one come before context 2 wins any slot.
@cocotb.test()
async def blocks_before_shared_fill(dut):
    started = time.monotonic()
    env = Env(dut, "cache races/blocks before the shared fill")
    await env.start()
    specs = [SatelliteSpec(code=13, delay=612.5, doppler=-500.0, amplitude=0.4),
             SatelliteSpec(code=22, delay=1422.25, doppler=1000.0, amplitude=0.4)]
    await prepared(env, "cache races/blocks before the shared fill scene", 40, 12, specs)
    hog, sharer, tagger = 0, 1, 2
    weights = {hog: 16, sharer: 16, tagger: 1}
    await env.setup_context(hog, region=(0, 8), window=(40, 12), weight=weights[hog])
    await env.setup_context(sharer, region=(8, 8), window=(40, 12), weight=weights[sharer])
    await env.setup_context(tagger, region=(16, 8), window=(40, 12), weight=weights[tagger])

    cached_blocks = 2
    jobs = {hog: Descriptor(epoch=40, span=1, nc=12, sats=[Satellite(13)],
                            cells=doppler_cells(0, 0, -500.0, 2, 500.0), threshold=40),
            tagger: Descriptor(epoch=42, span=1, nc=2, sats=[Satellite(22, FAST)],
                               cells=doppler_cells(0, 16, 1000.0, 2, 500.0), threshold=40),
            sharer: Descriptor(epoch=44, span=1, nc=cached_blocks,
                               sats=[Satellite(13), Satellite(22, FAST)],
                               cells=[Cell(0, 8, fcw_of(-500.0))]
                               + doppler_cells(1, 9, 1000.0, 2, 500.0), threshold=40)}
    env.post(hog, jobs[hog])
    await env.ring(hog)
    await accepted(env, hog, 1, SLOT)
    await env.cycles(3 * SLOT)

    env.post(tagger, jobs[tagger])
    env.post(sharer, jobs[sharer])
    await env.to_slot_phase(RING_PHASE)
    windows = [(c, *await ring_until_accepted(env, c)) for c in (tagger, sharer)]
    dut._log.info(f"acceptance windows (context, first, last cycle): {windows}")

    # the sharer reaches the shared tag before the tagger's first slot in every join order
    base, orders = join_orders(env, hog, windows)
    horizon = 0
    for joins in orders:
        won = turns(weights, joins)
        dut._log.info(f"joins {joins}: sharer wins {won[sharer][:4]}, tagger {won[tagger][:2]}")
        if len(won[sharer]) <= cached_blocks or not won[tagger]:
            env.fail(f"joins {joins}: too few turns within {TURN_HORIZON} slots")
            continue
        if won[sharer][cached_blocks] >= won[tagger][0]:
            env.fail(f"joins {joins}: the sharer's turn on the shared tag (slot "
                     f"{won[sharer][cached_blocks]}) is not before the tagger's first slot "
                     f"({won[tagger][0]}), so the case does not run")
        horizon = max(horizon, won[tagger][0])

    limit = sum(job_cycles(d) for d in jobs.values())
    for c in (sharer, tagger, hog):
        await env.collect(c, 1, limit)

    # The tagger was fetched first yet finished after the sharer, and the busy context was
    # still running at the last turn used above.
    fetched = {c: env.fetch_cycles(c)[-1] for c in (tagger, sharer)}
    records = {c: env.record_cycles(c) for c in jobs}
    dut._log.info(f"fetches {fetched}, records {records}, slot base {base}")
    if not fetched[tagger] < fetched[sharer]:
        env.fail(f"descriptor fetches {fetched}: the tagger was not fetched first")
    if all(records.values()):
        if not records[sharer][0] < records[tagger][0]:
            env.fail(f"records {records}: the sharer did not finish before the tagger")
        if slot_of(env, records[hog][0]) < base + horizon:
            env.fail(f"the busy context ended in slot {slot_of(env, records[hog][0])}, before "
                     f"slot {base + horizon}, so the turns above may not hold")
    report_time(env, started)
    env.finish()


# ABORT OF THE CONTEXT THAT WOULD TAKE THE FILL

# Both newcomers need only the new spectrum, so the first slot either of them wins is the
# fill. With equal weights the tagger wins first on the lower index; with weight 2 the sharer
# does. That context is aborted while the busy context still holds every slot.
@cocotb.test()
@cocotb.parametrize(taker=["tagger", "sharer"])
async def abort_before_shared_fill(dut, taker):
    started = time.monotonic()
    env = Env(dut, f"cache races/abort before the shared fill, {taker}")
    await env.start()
    specs = [SatelliteSpec(code=9, delay=205.0, doppler=750.0, amplitude=0.4),
             SatelliteSpec(code=27, delay=1777.5, doppler=-1250.0, amplitude=0.4)]
    await prepared(env, f"cache races/abort before the shared fill, {taker} scene", 60, 12,
                   specs)
    hog, tagger, sharer = 0, 1, 2
    weights = {hog: 16, tagger: 1, sharer: 1 if taker == "tagger" else 2}
    await env.setup_context(hog, region=(0, 8), window=(60, 12), weight=weights[hog])
    await env.setup_context(tagger, region=(8, 8), window=(60, 12), weight=weights[tagger])
    await env.setup_context(sharer, region=(16, 8), window=(60, 12), weight=weights[sharer])
    doomed, survivor = (tagger, sharer) if taker == "tagger" else (sharer, tagger)

    jobs = {hog: Descriptor(epoch=60, span=1, nc=12, sats=[Satellite(9)],
                            cells=doppler_cells(0, 0, 750.0, 2, 500.0), threshold=40),
            tagger: Descriptor(epoch=62, span=1, nc=2, sats=[Satellite(27, FAST)],
                               cells=doppler_cells(0, 8, -1250.0, 2, 500.0), threshold=40),
            sharer: Descriptor(epoch=64, span=1, nc=2, sats=[Satellite(27, FAST)],
                               cells=doppler_cells(0, 16, -1250.0, 3, 250.0), threshold=40)}
    env.post(hog, jobs[hog])
    await env.ring(hog)
    await accepted(env, hog, 1, SLOT)
    await env.cycles(3 * SLOT)

    indices = {c: env.post(c, jobs[c]) for c in (tagger, sharer)}
    env.expect_aborted(doomed, indices[doomed])
    await env.to_slot_phase(RING_PHASE)
    windows = [(c, *await ring_until_accepted(env, c)) for c in (tagger, sharer)]
    await env.abort(doomed)
    aborted_at = env.mem.cycle
    dut._log.info(f"acceptance windows {windows}, abort answered at cycle {aborted_at}")

    # The doomed context wins before the survivor in every join order, and the abort is in
    # at least two slots before its first turn, because grants may run one slot ahead.
    base, orders = join_orders(env, hog, windows)
    for joins in orders:
        won = turns(weights, joins)
        dut._log.info(f"joins {joins}: doomed wins {won[doomed][:2]}, survivor {won[survivor][:2]}")
        if not won[doomed] or not won[survivor]:
            env.fail(f"joins {joins}: no turn within {TURN_HORIZON} slots")
            continue
        if won[doomed][0] >= won[survivor][0]:
            env.fail(f"joins {joins}: context {doomed} would not take the fill, so the case "
                     "does not run")
        if slot_of(env, aborted_at) - base > won[doomed][0] - 2:
            env.fail(f"joins {joins}: abort in slot {slot_of(env, aborted_at) - base}, too close "
                     f"to the first turn in slot {won[doomed][0]}")

    await env.collect(doomed, 1, ABORT_BOUND + 2 * SLOT)
    limit = sum(job_cycles(d) for d in jobs.values())
    await env.collect(survivor, 1, limit)
    await env.collect(hog, 1, limit)

    # exactly one record for the aborted job
    await env.cycles(4 * SLOT)
    writes = env.record_cycles(doomed)
    if len(writes) != 1:
        env.fail(f"context {doomed}: {len(writes)} record writes at cycles {writes}, expected one")
    await env.expect_read(rm.ctx(doomed, rm.RRING_HEAD), 1, 0xFFFF, "after one aborted job")
    await env.expect_read(rm.ctx(doomed, rm.CTX_STATUS), 0,
                          rm.CTXST_BUSY | rm.CTXST_ABORTING | 0xF0)

    # the aborted context then runs on the same spectrum
    region = 8 if doomed == tagger else 16
    again = Descriptor(epoch=66, span=1, nc=1, sats=[Satellite(27, FAST)],
                       cells=[Cell(0, region + 4, fcw_of(-1250.0))], threshold=40)
    await env.run_jobs(doomed, [again])
    report_time(env, started)
    env.finish()


# FILL AND THEN A BLOCK ON ITS ENTRY

# Three jobs of one shape run back to back in one context, so record writes are as far apart
# as the slots between the jobs' last blocks. The second job's fill is granted after the
# first job's last block, and its first block follows in the next slot when the gap is
# exactly one slot more than the third job's, which finds the spectrum cached.
@cocotb.test()
async def fill_then_block_on_its_entry(dut):
    started = time.monotonic()
    env = Env(dut, "cache races/fill then block")
    await env.start()
    specs = [SatelliteSpec(code=5, delay=77.0, doppler=250.0, amplitude=0.4),
             SatelliteSpec(code=6, delay=1301.5, doppler=-750.0, amplitude=0.4)]
    await prepared(env, "cache races/fill then block scene", 120, 6, specs)
    c = 3
    await env.setup_context(c, region=(0, 8), window=(120, 6))

    blocks = 6
    jobs = [Descriptor(epoch=120, span=1, nc=blocks, sats=[Satellite(5)],
                       cells=[Cell(0, 0, fcw_of(250.0))], threshold=40),
            Descriptor(epoch=120, span=1, nc=blocks, sats=[Satellite(6, FAST)],
                       cells=[Cell(0, 1, fcw_of(-750.0))], threshold=40),
            Descriptor(epoch=120, span=1, nc=blocks, sats=[Satellite(6, FAST)],
                       cells=[Cell(0, 2, fcw_of(-750.0))], threshold=40)]
    await env.run_jobs(c, jobs)

    records = env.record_cycles(c)
    if len(records) == 3:
        gaps = [later - earlier for earlier, later in zip(records, records[1:])]
        dut._log.info(f"record gaps {gaps} cycles ({[g / SLOT for g in gaps]} slots)")
        for gap, slots, text in ((gaps[0], blocks + 1, "fill and blocks"),
                                 (gaps[1], blocks, "blocks on the cached spectrum")):
            if abs(gap - slots * SLOT) > SLOT // 4:
                env.fail(f"{text}: records {gap} cycles apart, expected {slots} slots, so the "
                         "fill was not followed at once by its block")
    report_time(env, started)
    env.finish()


# The second job starts on a cached spectrum and needs one new one. With no idle slot among
# its 2 n + 1 slots, the slot after its fill holds a block, which reads the cache in the phase
# of the fill's writes.
@cocotb.test()
async def fill_then_block_on_a_cached_entry(dut):
    started = time.monotonic()
    env = Env(dut, "cache races/fill then cached block")
    await env.start()
    specs = [SatelliteSpec(code=7, delay=1500.0, doppler=-250.0, amplitude=0.4),
             SatelliteSpec(code=8, delay=333.25, doppler=1250.0, amplitude=0.4)]
    await prepared(env, "cache races/fill then cached block scene", 130, 6, specs)
    c = 4
    await env.setup_context(c, region=(8, 8), window=(130, 6))

    blocks = 6
    jobs = [Descriptor(epoch=130, span=1, nc=blocks, sats=[Satellite(7)],
                       cells=[Cell(0, 8, fcw_of(-250.0))], threshold=40),
            Descriptor(epoch=130, span=1, nc=blocks, sats=[Satellite(7), Satellite(8, FAST)],
                       cells=[Cell(0, 9, fcw_of(-250.0)), Cell(1, 10, fcw_of(1250.0))],
                       threshold=40)]
    await env.run_jobs(c, jobs)

    records = env.record_cycles(c)
    if len(records) == 2:
        gap = records[1] - records[0]
        dut._log.info(f"record gap {gap} cycles ({gap / SLOT} slots)")
        if abs(gap - (2 * blocks + 1) * SLOT) > SLOT // 4:
            env.fail(f"records {gap} cycles apart, expected {2 * blocks + 1} slots, so a slot "
                     "was idle and the fill may not have been followed by a block")
    report_time(env, started)
    env.finish()


# MORE TAGS THAN ENTRIES

def sixteen(codes, epoch, dopplers):
    sats = [Satellite(code) for code in codes]
    cells = [Cell(k, k, fcw_of(dopplers[code])) for k, code in enumerate(codes)]
    return Descriptor(epoch=epoch, span=1, nc=1, sats=sats, cells=cells, threshold=40)


# Context 0 holds a running job and its next one with 16 new tags each, and context 1 is
# accepted after both with two more, so 34 tags pass through 32 entries. An entry is held
# only around its own satellite's slots, so the newcomer runs at its share at once and is
# done long before the running job.
@cocotb.test()
async def more_tags_than_entries(dut):
    started = time.monotonic()
    env = Env(dut, "cache races/more tags than entries")
    await env.start()
    launches = env.watch_launches()
    specs = [SatelliteSpec(code=k, delay=61.5 * k + 9.0, doppler=250.0 * (k % 5 - 2),
                           amplitude=0.3 if k % 4 == 0 else 0.12) for k in range(32)]
    await prepared(env, "cache races/more tags than entries scene", 100, 2, specs)
    dopplers = {s.code: s.doppler for s in specs}
    holder, newcomer = 0, 1
    await env.setup_context(holder, region=(0, 16), window=(100, 2))
    await env.setup_context(newcomer, region=(16, 4), window=(100, 2))

    held = [sixteen(range(16), 100, dopplers), sixteen(range(16, 32), 101, dopplers)]
    later = [Descriptor(epoch=100, span=1, nc=2, sats=[Satellite(3, FAST)],
                        cells=[Cell(0, 16, fcw_of(dopplers[3]))], threshold=40),
             Descriptor(epoch=101, span=1, nc=1, sats=[Satellite(20, FAST)],
                        cells=[Cell(0, 17, fcw_of(dopplers[20]))], threshold=40),
             Descriptor(epoch=100, span=1, nc=1, sats=[Satellite(3, FAST)],
                        cells=[Cell(0, 18, fcw_of(dopplers[3]))], threshold=40)]
    tags = {(s.code, s.rate) for d in held + later for s in d.sats}
    if len(tags) != 34:
        env.fail(f"{len(tags)} distinct tags, expected 34")

    held_indices = [env.post(holder, d) for d in held]
    await env.ring(holder)
    await accepted(env, holder, 2, 2 * SLOT)
    later_indices = [env.post(newcomer, d) for d in later]
    await env.ring(newcomer)
    seen = await accepted(env, newcomer, 1, SLOT)

    # newcomer granted within a few slots
    await env.cycles(NEWCOMER_SLOTS * SLOT)
    first = next((launch for launch in launches.launches if launch.owner == newcomer), None)
    delay = None if first is None else first.cycle - seen
    dut._log.info(f"newcomer's first slot {delay} cycles after its acceptance was seen")
    if delay is None or delay > FIRST_SLOT_BOUND * SLOT:
        env.fail(f"newcomer's first slot {delay} cycles after acceptance, expected within "
                 f"{FIRST_SLOT_BOUND} slots")

    # newcomer done while the running job still has slots
    heads = [await env.read(rm.ctx(c, rm.RRING_HEAD)) for c in (holder, newcomer)]
    dut._log.info(f"{NEWCOMER_SLOTS} slots after acceptance: RRING_HEAD {heads}")
    if heads[0] != 0 or heads[1] == 0:
        env.fail(f"RRING_HEAD {heads} {NEWCOMER_SLOTS} slots after the newcomer was accepted, "
                 "expected a record of the newcomer and none of the running job")

    limit = sum(job_cycles(d) for d in held + later)
    seen_held = await env.collect(holder, 2, limit)
    seen_later = await env.collect(newcomer, 3, limit)
    if seen_held != held_indices or seen_later != later_indices:
        env.fail(f"records for {seen_held} and {seen_later}, expected {held_indices} and "
                 f"{later_indices}")
    await env.cycles(2 * SLOT)
    for c, count in ((holder, 2), (newcomer, 3)):
        if len(env.record_cycles(c)) != count:
            env.fail(f"context {c}: {len(env.record_cycles(c))} record writes, expected {count}")

    running = first_result_write(env, held[0])
    served = first_result_write(env, later[0])
    dut._log.info(f"accepted at {seen}, running job's results from {running}, newcomer's "
                  f"from {served}")
    if running is None or served is None:
        env.fail(f"no result write of the running job ({running}) or the newcomer ({served})")
    elif served >= running:
        env.fail(f"the newcomer wrote results at cycle {served}, after the running job "
                 f"({running})")

    # no idle slot while the holder had slots left
    busy = [launch for launch in launches.launches if launch.owner is not None]
    if not busy:
        env.fail("no block or fill slot seen at the launch port")
    else:
        span = [launch for launch in launches.launches
                if busy[0].cycle <= launch.cycle <= busy[-1].cycle]
        idle = [launch.cycle for launch in span if launch.owner is None]
        dut._log.info(f"{len(span)} slots from the first grant to the last, {len(idle)} idle")
        if idle:
            env.fail(f"idle slots at cycles {idle[:8]} while jobs had slots left")
    report_time(env, started)
    env.finish()


# CODE LOAD AGAINST VALIDATION

class PortEvents:
    """Read bursts, their last beats and register writes, in cycles counted from its start."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.reads = []
        self.last_beats = []
        self.writes = []
        self.skew = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        address = data = None
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if dut.rst_n.value != 1:
                continue
            if dut.m_axi_arvalid.value == 1 and dut.m_axi_arready.value == 1:
                self.reads.append((self.cycle, int(dut.m_axi_araddr.value)))
            if (dut.m_axi_rvalid.value == 1 and dut.m_axi_rready.value == 1
                    and dut.m_axi_rlast.value == 1):
                self.last_beats.append(self.cycle)
            if dut.s_axil_awvalid.value == 1 and dut.s_axil_awready.value == 1:
                address = (self.cycle, int(dut.s_axil_awaddr.value))
            if dut.s_axil_wvalid.value == 1 and dut.s_axil_wready.value == 1:
                data = (self.cycle, int(dut.s_axil_wdata.value))
            if address and data:
                self.writes.append((max(address[0], data[0]), address[1], data[1]))
                address = data = None

    def write_cycle(self, register):
        return next(cycle for cycle, address, _ in reversed(self.writes) if address == register)

    def fetch_end(self, base, size, after):
        """Last beat of the first descriptor burst after a cycle."""
        start = next((cycle for cycle, address in self.reads
                      if cycle > after and base <= address < base + size), None)
        if start is None:
            return None
        return next((cycle for cycle in self.last_beats if cycle >= start), None)


RANK = {"new code": 0, "rejected": 1, "refused": 2}
SWEEP_LIMIT = 48


async def write_at(env, events, cycle, register, value):
    """Issue a register write whose handshake falls in the given cycle; returns that cycle."""
    wait = cycle - events.cycle - 1 - events.skew
    if wait < 0:
        env.fail(f"write to {register:#x} cannot reach cycle {cycle}, it is already {events.cycle}")
    elif wait:
        await env.cycles(wait)
    await env.write(register, value)
    return events.write_cycle(register)


async def race(env, events, c, code, lead):
    """Ring a job on code and issue a reload lead cycles after the doorbell.

    Returns the outcome and the cycle of the reload against the descriptor's last beat.
    """
    chips = env.np_rng.integers(0, 2, 1023)
    image = words.code_image_words(chips)
    env.mem.write_words(env.code_address(code), image)
    await env.write(rm.CODE_ADDR, env.code_address(code))
    desc = Descriptor(epoch=200, span=1, nc=1, sats=[Satellite(code)],
                      cells=[Cell(0, 0, fcw_of(500.0))], threshold=40)
    index = env.post(c, desc)

    await env.to_slot_phase(RING_PHASE)
    await env.ring(c)
    rung = events.write_cycle(rm.ctx(c, rm.DRING_HEAD))
    go = await write_at(env, events, rung + lead, rm.CODE_CMD, rm.CODE_GO | code)

    # code status and interrupt
    status = await env.poll(rm.CODE_STATUS, rm.CODEST_BUSY, 0, 4000, interval=2)
    last = events.fetch_end(env.dring_base(c), 512 << env.ring_log2[c][0], rung)
    offset = None if last is None else go - last
    events_seen = await env.read(rm.IRQ_STATUS) & (rm.IRQ_CODE_DONE | rm.IRQ_CODE_REFUSED
                                                    | rm.IRQ_CODE_ERROR)
    await env.write(rm.IRQ_STATUS, rm.IRQ_MASK)
    if status & 0xE == rm.CODEST_REFUSED and events_seen == rm.IRQ_CODE_REFUSED:
        loaded = False
    elif status & 0xE == rm.CODEST_DONE and events_seen == rm.IRQ_CODE_DONE:
        loaded = True
    else:
        env.fail(f"offset {offset}: CODE_STATUS {status:#x} with code interrupts "
                 f"{events_seen:#x}, neither a finished nor a refused load")
        loaded = bool(status & rm.CODEST_DONE)
    env.model.codes.load(code, image, in_use=not loaded)
    await env.expect_read(rm.CODE_LOADED, 1 << code, 1 << code, f"at offset {offset}")

    # the record that goes with it
    await env.wait_records(c, 1, job_cycles(desc))
    record = await env.take_record(c)
    fields = words.decode_record(record)
    if not loaded:
        outcome = "refused"
    elif fields["status"] == words.REJECTED:
        outcome = "rejected"
        env.posted[c][index] = (desc, words.record_words(desc.jobid, words.REJECTED, words.CODE,
                                                         False, desc.nsat, 0, index), None, None)
    else:
        outcome = "new code"
        expected, result, detail = env.model.outcome(c, desc.words(), index)
        env.posted[c][index] = (desc, expected, result, detail)
    env.check_record(c, record)
    await env.poll(rm.ctx(c, rm.CTX_STATUS), rm.CTXST_BUSY | 0xF0, 0, 2 * SLOT)
    return outcome, offset


# Validation is not visible at the ports. It follows the last beat of the descriptor fetch,
# so the sweep starts six cycles before that beat and steps one cycle at a time until six
# cycles past the first refused load. The memory answers with a fixed latency and the
# doorbell is rung at one slot phase, so every step sees the same fetch timing.
@cocotb.test()
async def load_against_validation(dut):
    started = time.monotonic()
    env = Env(dut, "cache races/load against validation", latency=(2, 2))
    await env.start()
    events = PortEvents(dut)
    code, c = 14, 6
    scene = make_scene("cache races/load against validation scene", 2,
                       [SatelliteSpec(code=code, delay=915.0, doppler=500.0, amplitude=0.4)])
    await env.capture(200, scene.beats, count=2)
    await env.load_code(code, scene.chips[code])
    await env.setup_context(c, region=(0, 2), window=(200, 2))
    await env.write(rm.IRQ_STATUS, rm.IRQ_MASK)

    # placement of a write, then doorbell to last descriptor beat without a load
    planned = events.cycle + 20
    events.skew = await write_at(env, events, planned, rm.IRQ_ENABLE, 0) - planned
    desc = Descriptor(epoch=200, span=1, nc=1, sats=[Satellite(code)],
                      cells=[Cell(0, 1, fcw_of(500.0))], threshold=40)
    env.post(c, desc)
    await env.to_slot_phase(RING_PHASE)
    await env.ring(c)
    rung = events.write_cycle(rm.ctx(c, rm.DRING_HEAD))
    await env.collect(c, 1, job_cycles(desc))
    lag = events.fetch_end(env.dring_base(c), 512 << env.ring_log2[c][0], rung) - rung
    dut._log.info(f"last descriptor beat {lag} cycles after the doorbell")

    outcomes = {}
    first_refused = None
    target = -6
    while target <= (SWEEP_LIMIT if first_refused is None else first_refused + 6):
        outcome, offset = await race(env, events, c, code, lag + target)
        dut._log.info(f"reload {offset} cycles after the last descriptor beat: {outcome}")
        if offset != target:
            env.fail(f"reload placed {offset} cycles after the last descriptor beat, "
                     f"aimed at {target}")
            break
        outcomes[offset] = outcome
        if outcome == "refused" and first_refused is None:
            first_refused = offset
        target += 1

    # one switch from a finished load to a refused one
    ranks = [RANK[outcomes[k]] for k in sorted(outcomes)]
    if ranks != sorted(ranks):
        env.fail(f"outcomes do not change once along the sweep: {outcomes}")
    if first_refused is None:
        env.fail(f"no load was refused up to {SWEEP_LIMIT} cycles after the last descriptor beat")
    dut._log.info(f"first refused load {first_refused} cycles after the last descriptor beat")
    report_time(env, started)
    env.finish()


# ENTRY CHOICE ON A MISS

SLOW = 0x7FA00000
PROBE_BLOCKS = 2
HOLD_CELLS = 4


class EntryModel:
    """Spectrum entries under the reservation rule of code: a hit keeps its entry, and a miss
    takes the lowest free entry, or else the unreferenced valid entry released longest ago."""

    def __init__(self, count=32):
        self.tags = [None] * count
        self.order = []             # valid entries, released longest ago first
        self.held = set()

    def reserve(self, tag):
        """Reference the entry of a tag; returns whether it missed and the tag it replaced."""
        if tag in self.tags:
            entry = self.tags.index(tag)
            self.held.add(entry)
            return False, None
        if None in self.tags:
            entry = self.tags.index(None)
        else:
            entry = next(e for e in self.order if e not in self.held)
            self.order.remove(entry)
        replaced, self.tags[entry] = self.tags[entry], tag
        self.held.add(entry)
        return True, replaced

    def release(self, tag):
        entry = self.tags.index(tag)
        self.held.discard(entry)
        if entry in self.order:
            self.order.remove(entry)
        self.order.append(entry)

    def use(self, tag):
        miss, replaced = self.reserve(tag)
        self.release(tag)
        return miss, replaced

    def oldest(self):
        return self.tags[self.order[0]]


def check_gaps(env, text, records, slots):
    """Records of back-to-back jobs of one shape lie as many slots apart as the later job takes."""
    gaps = [later - earlier for earlier, later in zip(records, records[1:])]
    env.dut._log.info(f"{text}: record gaps {[round(g / SLOT, 2) for g in gaps]} slots, "
                      f"expected {slots[1:]}")
    for k, (gap, expected) in enumerate(zip(gaps, slots[1:]), 1):
        if abs(gap - expected * SLOT) > SLOT // 4:
            env.fail(f"{text}: job {k} {gap} cycles after the one before, expected {expected} "
                     "slots")


# Two jobs fill 31 entries with codes 0 to 15 at the nominal rate and 0 to 14 at a faster one.
# One-satellite probes of one context then run back to back, each taking one slot more when it
# misses: a 32nd tag must take the free entry, and from then on a miss must replace the entry
# released longest ago. At last a job of another context holds the oldest entry while a probe
# misses, and the next entry must go instead.
@cocotb.test()
async def miss_takes_free_then_oldest_released(dut):
    started = time.monotonic()
    env = Env(dut, "cache races/entry choice on a miss")
    await env.start()
    specs = [SatelliteSpec(code=k, delay=57.5 * k + 11.0, doppler=250.0 * (k % 5 - 2),
                           amplitude=0.3 if k % 4 == 0 else 0.12) for k in range(16)]
    await prepared(env, "cache races/entry choice on a miss scene", 100, 2, specs)
    dopplers = {s.code: s.doppler for s in specs}
    prober, holder = 0, 1
    await env.setup_context(prober, region=(0, 16), window=(100, 2), dring_log2=4, rring_log2=4)
    await env.setup_context(holder, region=(16, HOLD_CELLS), window=(100, 2))
    entries = EntryModel()

    def job(tags, blocks=1, first_cell=0):
        return Descriptor(epoch=100, span=1, nc=blocks, sats=[Satellite(*t) for t in tags],
                          cells=[Cell(k, first_cell + k, fcw_of(dopplers[t[0]]))
                                 for k, t in enumerate(tags)], threshold=40)

    def probes(tags, first_cell=0):
        descs, slots = [], []
        for k, tag in enumerate(tags):
            descs.append(job([tag], PROBE_BLOCKS, (first_cell + k) % 16))
            slots.append(PROBE_BLOCKS + entries.use(tag)[0])
        return descs, slots

    # 31 entries filled, then the free one, hits and misses by release order
    fill = [job([(k, NOMINAL) for k in range(16)]), job([(k, FAST) for k in range(15)])]
    for desc in fill:
        if not all(entries.use((s.code, s.rate))[0] for s in desc.sats):
            env.fail("the filling jobs find a cached tag")
    order = [(15, NOMINAL), (15, FAST), (0, NOMINAL), (0, SLOW), (0, NOMINAL), (1, NOMINAL),
             (3, NOMINAL), (1, NOMINAL), (2, NOMINAL)]
    first_probes, first_slots = probes(order)
    dut._log.info(f"probe slots {first_slots}")
    if first_slots[1] != PROBE_BLOCKS + 1 or entries.tags.count(None):
        env.fail("the probes do not take the last free entry, so the case did not run")
    for desc in fill + first_probes:
        env.post(prober, desc)
    await env.ring(prober)
    await env.collect(prober, len(fill) + len(first_probes),
                      sum(job_cycles(d) for d in fill + first_probes))
    check_gaps(env, "probes", env.record_cycles(prober)[len(fill):], first_slots)

    # the oldest entry held by another context across a miss
    held = entries.oldest()
    entries.reserve(held)
    miss, replaced = entries.reserve((1, SLOW))
    entries.release((1, SLOW))
    dut._log.info(f"oldest entry, code {held[0]} at {held[1]:#010x}, held while code 1 at "
                  f"{SLOW:#010x} replaces code {replaced[0]} at {replaced[1]:#010x}")
    holding = Descriptor(epoch=100, span=1, nc=2, sats=[Satellite(*held)],
                         cells=doppler_cells(0, 16, dopplers[held[0]], HOLD_CELLS, 500.0),
                         threshold=40)
    env.post(holder, holding)
    await env.ring(holder)
    await accepted(env, holder, 1, SLOT)
    await env.cycles(2 * SLOT)
    missing = job([(1, SLOW)], PROBE_BLOCKS, 8)
    env.post(prober, missing)
    await env.ring(prober)
    limit = job_cycles(holding) + job_cycles(missing)
    await env.collect(prober, 1, limit)
    await env.collect(holder, 1, limit)
    entries.release(held)
    if env.record_cycles(holder)[-1] < env.record_cycles(prober)[-1]:
        env.fail("the holding job ended before the probe that missed, so the case did not run")

    # the replaced tag misses, the held one hits
    last_probes, last_slots = probes([(0, NOMINAL), replaced, held], 9)
    if last_slots[1:] != [PROBE_BLOCKS + 1, PROBE_BLOCKS]:
        env.fail(f"probe slots {last_slots} do not show the replaced and the held entry")
    before = len(env.record_cycles(prober))
    await env.run_jobs(prober, last_probes)
    check_gaps(env, "probes after the held entry", env.record_cycles(prober)[before:], last_slots)
    report_time(env, started)
    env.finish()
