import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import cocotb

import regmap as rm
from brq_model import Cell, Descriptor, Satellite, words
from env import SLOT, Env, job_cycles
from scenes import SatelliteSpec, doppler_cells, fcw_of, make_scene


async def job_with_code_six(env, name):
    scene = make_scene(name, 6, [SatelliteSpec(code=6, delay=321.0, amplitude=0.4)])
    await env.capture(60, scene.beats, count=6)
    await env.load_code(6, scene.chips[6])
    await env.setup_context(4, region=(0, 4), window=(60, 6))
    await env.write(rm.IRQ_ENABLE, rm.IRQ_CODE_REFUSED | rm.IRQ_CODE_DONE)
    await env.write(rm.IRQ_STATUS, rm.IRQ_MASK)
    return lambda: Descriptor(epoch=60, span=2, nc=3, sats=[Satellite(6, 0x7FE00000)],
                              cells=doppler_cells(0, 0, 0.0, 3, 250.0), threshold=40)


@cocotb.test()
async def reload_refused_in_use_then_same_rate(dut):
    env = Env(dut, "codes/refused in use then reload")
    await env.start()
    desc = await job_with_code_six(env, "codes/scene")
    first = desc()
    index = env.post(4, first)
    old_result = env.posted[4][index][2]
    await env.ring(4)

    # the job is well into its blocks before the reload is tried
    await env.poll(rm.ctx(4, rm.CTX_STATUS), rm.CTXST_BUSY, rm.CTXST_BUSY, 4000, interval=4)
    await env.cycles(1000)
    other = env.np_rng.integers(0, 2, 1023)
    await env.load_code(6, other, outcome="refused")
    await env.expect_read(rm.IRQ_STATUS, rm.IRQ_CODE_REFUSED, rm.IRQ_CODE_REFUSED | rm.IRQ_CODE_DONE)
    await env.expect_read(rm.CODE_LOADED, 1 << 6, 1 << 6)
    await env.wait_records(4, 1, job_cycles(first))
    env.check_record(4, await env.take_record(4))

    await env.write(rm.IRQ_STATUS, rm.IRQ_MASK)
    await env.load_code(6, other)
    await env.expect_read(rm.IRQ_STATUS, rm.IRQ_CODE_DONE, rm.IRQ_CODE_REFUSED | rm.IRQ_CODE_DONE)
    second = desc()
    second_index = env.post(4, second)
    if env.posted[4][second_index][2] == old_result:
        env.fail("the reloaded code gives the same expected result, so the case proves nothing")
    await env.ring(4)
    await env.wait_records(4, 1, job_cycles(second))
    env.check_record(4, await env.take_record(4))
    env.finish()


async def issue_load(env, code, chips):
    """Place a code image and set CODE_ADDR, leaving go to the caller; returns the image."""
    image = words.code_image_words(chips)
    env.mem.write_words(env.code_address(code), image)
    await env.write(rm.CODE_ADDR, env.code_address(code))
    return image


async def load_outcome(env, code, image):
    """Wait for the load to end and bring the model in line; returns the outcome."""
    status = await env.poll(rm.CODE_STATUS, rm.CODEST_BUSY, 0, 4000)
    events = await env.read(rm.IRQ_STATUS) & (rm.IRQ_CODE_DONE | rm.IRQ_CODE_REFUSED
                                               | rm.IRQ_CODE_ERROR)
    await env.write(rm.IRQ_STATUS, events)
    outcome = {rm.CODEST_DONE: "done", rm.CODEST_REFUSED: "refused"}.get(status & 0xE)
    expected_event = {"done": rm.IRQ_CODE_DONE, "refused": rm.IRQ_CODE_REFUSED}.get(outcome)
    if outcome is None:
        env.fail(f"code {code} load: CODE_STATUS {status:#x}, expected done or refused")
    elif events != expected_event:
        env.fail(f"code {code} load {outcome}: IRQ_STATUS code bits {events:#x}, "
                 f"expected {expected_event:#x}")
    env.model.codes.load(code, image, in_use=outcome != "done")
    await env.expect_read(rm.CODE_LOADED, 1 << code, 1 << code, f"after a load {outcome}")
    return outcome


@cocotb.test()
async def reload_right_after_busy(dut):
    env = Env(dut, "codes/reload right after busy")
    await env.start()
    desc = await job_with_code_six(env, "codes/busy scene")
    c = 4

    # go lands while the descriptor is fetched or validated
    first = desc()
    index = env.post(c, first)
    image = await issue_load(env, 6, env.np_rng.integers(0, 2, 1023))
    await env.ring(c)
    await env.poll(rm.ctx(c, rm.CTX_STATUS), rm.CTXST_BUSY, rm.CTXST_BUSY, 4000, interval=1)
    await env.write(rm.CODE_CMD, rm.CODE_GO | 6)
    outcome = await load_outcome(env, 6, image)
    dut._log.info(f"load issued as busy rose: {outcome}")

    # a load that went ahead leaves the job rejected, a refused one leaves it on the old code
    if outcome == "done":
        env.posted[c][index] = (first, words.record_words(first.jobid, words.REJECTED, words.CODE,
                                                          False, first.nsat, 0, index), None, None)
    await env.wait_records(c, 1, job_cycles(first))
    env.check_record(c, await env.take_record(c))

    # once the job is accepted and running the load is refused
    second = desc()
    env.post(c, second)
    await env.ring(c)
    await env.poll(rm.ctx(c, rm.DRING_TAIL), 0xFFFF, 2, 4000, interval=4)
    await env.cycles(3 * SLOT)
    if await env.read(rm.ctx(c, rm.RRING_HEAD)) != 1:
        env.fail("the second job ended before the load was issued, so the case did not run")
    image = await issue_load(env, 6, env.np_rng.integers(0, 2, 1023))
    await env.write(rm.CODE_CMD, rm.CODE_GO | 6)
    if await load_outcome(env, 6, image) != "refused":
        env.fail("a load of the code of a running job was not refused")
    await env.wait_records(c, 1, job_cycles(second))
    env.check_record(c, await env.take_record(c))
    env.finish()


@cocotb.test()
async def load_bus_error_and_busy(dut):
    env = Env(dut, "codes/bus error and busy", latency=(20, 40))
    await env.start()
    chips = env.np_rng.integers(0, 2, 1023)
    await env.load_code(2, chips)

    # an error on the last word leaves the code unloaded
    address = env.code_address(2)
    env.mem.inject("read", address + 8 * 18, address + 8 * 19, count=1)
    await env.write(rm.IRQ_STATUS, rm.IRQ_MASK)
    await env.load_code(2, chips, outcome="error")
    await env.expect_read(rm.IRQ_STATUS, rm.IRQ_CODE_ERROR, rm.IRQ_CODE_ERROR | rm.IRQ_CODE_DONE)
    await env.expect_read(rm.CODE_LOADED, 0, 1 << 2)

    await env.capture(0, env.np_rng.integers(0, 1 << 16, 512), count=1)
    await env.setup_context(0, region=(0, 1), window=(0, 1))
    env.post(0, Descriptor(epoch=0, span=1, nc=1, sats=[Satellite(2)], cells=[Cell(0, 0)]))
    await env.ring(0)
    await env.wait_records(0, 1, 20000)
    record = await env.take_record(0)
    if words.decode_record(record)["cause"] != words.CODE:
        env.fail(f"job on an unloaded code: {words.decode_record(record)}")
    env.check_record(0, record)

    # a second go while a load is busy is refused and changes nothing
    env.mem.write_words(env.code_address(5), words.code_image_words(chips))
    await env.write(rm.CODE_ADDR, env.code_address(5))
    await env.write(rm.CODE_CMD, rm.CODE_GO | 5)
    await env.expect_read(rm.CODE_STATUS, rm.CODEST_BUSY, rm.CODEST_BUSY)
    await env.write(rm.CODE_CMD, rm.CODE_GO | 7, expect=rm.SLVERR)
    await env.expect_read(rm.CODE_CMD, 5, 0x1F)
    await env.poll(rm.CODE_STATUS, rm.CODEST_BUSY, 0, 4000)
    await env.expect_read(rm.CODE_LOADED, 1 << 5, (1 << 5) | (1 << 7))
    env.finish()


# LOADS ACROSS 4 KB BOUNDARIES

IMAGE_WORDS = 19
PAGE = 0x1000
SPLIT_PAGES = 0x0028_0000
TOP_OF_MEMORY = 1 << 32


def split_address(words_below, page=0):
    """An image in a page of its own with the given number of words below the next 4 KB
    boundary; 0 starts it on a boundary."""
    return SPLIT_PAGES + PAGE * (page + words_below + 1) - 8 * words_below


def check_load_reads(env, code, address, reads):
    """Every word of the image read exactly once, and nothing else."""
    counts = [0] * IMAGE_WORDS
    for _, start, beats, _ in reads:
        first = (start - address) // 8
        if (start - address) % 8 or first < 0 or first + beats > IMAGE_WORDS:
            env.fail(f"code {code} at {address:#x}: read burst at {start:#x} of {beats} beats "
                     "leaves the image")
            continue
        for word in range(first, first + beats):
            counts[word] += 1
    if counts != [1] * IMAGE_WORDS:
        env.fail(f"code {code} at {address:#x}: bursts {[(hex(a), n) for _, a, n, _ in reads]} "
                 f"read the words {counts} times")


async def placed_load(env, code, image, address, written=None, outcome="done"):
    """Load an image from an address, with CODE_ADDR written as given."""
    env.mem.write_words(address, image)
    await env.write(rm.CODE_ADDR, address if written is None else written)
    await env.expect_read(rm.CODE_ADDR, address)
    first = len(env.mem.read_log)
    await env.write(rm.CODE_CMD, rm.CODE_GO | code)
    status = await env.poll(rm.CODE_STATUS, rm.CODEST_BUSY, 0, 4000)
    expected = {"done": rm.CODEST_DONE, "error": rm.CODEST_ERROR}[outcome]
    if status & 0xE != expected:
        env.fail(f"code {code} at {address:#x}: CODE_STATUS {status:#x}, expected {expected:#x}")
    env.model.codes.load(code, image, bus_error=outcome == "error")
    loaded = await env.read(rm.CODE_LOADED)
    if bool(loaded >> code & 1) != (outcome == "done"):
        env.fail(f"code {code} at {address:#x} ({outcome}): CODE_LOADED {loaded:#x}")
    reads = env.mem.read_log[first:]
    env.dut._log.info(f"code {code} at {address:#x} {outcome}: bursts of "
                      f"{[beats for _, _, beats, _ in reads]} beats")
    if outcome == "done":
        check_load_reads(env, code, address, reads)


# The boundary falls after every word count from 0 to 19. One image is named with bits 2:0 of
# CODE_ADDR set, one ends at the top of the address space, and one load fails on the burst
# below its boundary and is issued again at once. Jobs on every code then check the words
# through the spectrum and the two sign words.
@cocotb.test()
async def loads_across_4k_boundaries(dut):
    env = Env(dut, "codes/loads across 4 KB boundaries", latency=(24, 48))
    await env.start()
    placements = [(split_address(k), None) for k in range(20)]
    placements[5] = (split_address(5), split_address(5) | 5)
    placements.append((TOP_OF_MEMORY - 8 * IMAGE_WORDS, None))
    retried = len(placements)
    placements.append((split_address(3, page=32), None))

    epoch = 300
    codes = range(len(placements))
    bits = {code: list(env.np_rng.integers(0, 2, 128)) for code in codes}
    specs = [SatelliteSpec(code=code, delay=37.0 + 91.25 * code, doppler=250.0 * (code % 3 - 1),
                           amplitude=0.15, signs={0: bits[code][63], 1: bits[code][64]})
             for code in codes]
    scene = make_scene("codes/loads across 4 KB boundaries scene", 2, specs)
    await env.capture(epoch, scene.beats, count=2)

    # the spans read sign bit 63 of word 1 and bit 0 of word 2
    base = epoch - 63
    for code, (address, written) in zip(codes, placements):
        image = words.code_image_words(scene.chips[code], base, bits[code])
        if code == retried:
            env.mem.inject("read", address, address + 8, count=1)
            await placed_load(env, code, image, address, outcome="error")
        await placed_load(env, code, image, address, written)
    await env.expect_read(rm.CODE_LOADED, (1 << len(placements)) - 1)

    await env.setup_context(2, region=(0, 16), window=(epoch, 2))
    jobs = []
    for first in range(0, len(placements), 16):
        group = list(codes)[first:first + 16]
        jobs.append(Descriptor(epoch=epoch, span=2, nc=1, sats=[Satellite(c) for c in group],
                               cells=[Cell(k, k, fcw_of(specs[c].doppler))
                                      for k, c in enumerate(group)],
                               sign=True, threshold=40))
    for desc in jobs:
        index = env.post(2, desc)
        if env.posted[2][index][2] is None:
            env.fail(f"the model rejects the job on codes {[s.code for s in desc.sats]}")
    await env.ring(2)
    await env.wait_records(2, len(jobs), sum(job_cycles(desc) for desc in jobs))
    for _ in jobs:
        env.check_record(2, await env.take_record(2))
    env.finish()
