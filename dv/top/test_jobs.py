import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import cocotb

import regmap as rm
from brq_model import Cell, Descriptor, Satellite, snapshot, words
from env import Env, job_cycles
from scenes import RateSpec, SatelliteSpec, doppler_cells, fcw_of, make_rate_scene, make_scene
from seeds import named_numpy


async def captured_scene(env, name, epoch, milliseconds, specs):
    scene = make_scene(name, milliseconds, specs)
    await env.capture(epoch, scene.beats, count=milliseconds)
    return scene


@cocotb.test()
async def one_job_end_to_end(dut):
    env = Env(dut, "jobs/one job end to end")
    await env.start()
    specs = [SatelliteSpec(code=7, delay=1234.25, doppler=1500.0, amplitude=0.35)]
    scene = await captured_scene(env, "jobs/one job scene", 100, 6, specs)
    await env.load_code(7, scene.chips[7])
    await env.setup_context(0, region=(0, 8), window=(100, 6))
    await env.write(rm.IRQ_ENABLE, 1 << rm.IRQ_RECORD)

    desc = Descriptor(epoch=100, span=2, nc=3, sats=[Satellite(7)],
                      cells=doppler_cells(0, 2, 1500.0, 3, 250.0), threshold=48)
    await env.run_jobs(0, [desc])
    await env.expect_read(rm.IRQ_STATUS, 1 << rm.IRQ_RECORD, 0xFF)
    await env.expect_read(rm.ctx(0, rm.DRING_TAIL), 1)
    await env.expect_read(rm.ctx(0, rm.CTX_STATUS), 0, rm.CTXST_BUSY | rm.CTXST_ERROR | 0xF0)
    writes = env.mem.write_log
    record_at = [k for k, w in enumerate(writes) if w[1] == env.rring_base(0)]
    result_at = [k for k, w in enumerate(writes) if desc.resaddr <= w[1] < desc.resaddr + 64]
    if not record_at or not result_at or max(result_at) > min(record_at):
        env.fail(f"result writes {result_at} must all precede the record write {record_at}")
    env.finish()


@cocotb.test()
async def jobs_back_to_back(dut):
    env = Env(dut, "jobs/back to back")
    await env.start()
    specs = [SatelliteSpec(code=3, delay=77.5, doppler=-2500.0, amplitude=0.4),
             SatelliteSpec(code=12, delay=1900.0, doppler=700.0, amplitude=0.3)]
    scene = await captured_scene(env, "jobs/back to back scene", 1000, 8, specs)
    for code, chips in scene.chips.items():
        await env.load_code(code, chips)
    await env.setup_context(2, region=(8, 12), window=(1000, 8), dring_log2=2, rring_log2=2)

    first = Descriptor(epoch=1000, span=1, nc=4, sats=[Satellite(3)],
                       cells=doppler_cells(0, 8, -2500.0, 2, 500.0), threshold=40)
    second = Descriptor(epoch=1002, span=2, nc=2, sats=[Satellite(12), Satellite(3)],
                        cells=doppler_cells(0, 10, 700.0, 2, 250.0)
                        + doppler_cells(1, 12, -2500.0, 1, 250.0), threshold=40)
    third = Descriptor(epoch=1004, span=1, nc=4, sats=[Satellite(3)],
                       cells=doppler_cells(0, 13, -2500.0, 3, 400.0), threshold=200)
    await env.run_jobs(2, [first, second, third])
    await env.expect_read(rm.ctx(2, rm.DRING_TAIL), 3)
    env.finish()


@cocotb.test()
async def span_across_ring_end(dut):
    env = Env(dut, "jobs/span across ring end")
    await env.start()
    specs = [SatelliteSpec(code=20, delay=2046.5, doppler=-800.0, amplitude=0.4)]
    scene = await captured_scene(env, "jobs/ring end scene", 124, 8, specs)
    await env.load_code(20, scene.chips[20])
    await env.setup_context(5, region=(30, 2), window=(124, 8))

    # the drift slides the peak across phase 0 as well
    drift = 6144
    cells = [Cell(0, 30, fcw_of(-800.0), drift), Cell(0, 31, fcw_of(-300.0), -drift)]
    desc = Descriptor(epoch=126, span=2, nc=2, sats=[Satellite(20)], cells=cells, threshold=32)
    await env.run_jobs(5, [desc])
    await env.check_stamps([124, 125, 126, 127, 0, 1, 2, 3])
    env.finish()


@cocotb.test()
async def sign_wipe_off(dut):
    env = Env(dut, "jobs/sign wipe-off")
    await env.start()
    flips = {m: bit for m, bit in enumerate([0, 1, 1, 0, 1, 0, 0, 1])}
    specs = [SatelliteSpec(code=9, delay=500.0, doppler=250.0, amplitude=0.3, signs=flips)]
    scene = await captured_scene(env, "jobs/sign scene", 4000, 8, specs)
    base = 4000 - 60
    bits = [flips.get(i - 60, 0) for i in range(128)]
    await env.load_code(9, scene.chips[9], sign_base=base, sign_bits=bits)
    await env.setup_context(7, region=(16, 4), window=(4000, 8))

    signed_job = Descriptor(epoch=4000, span=4, nc=2, sats=[Satellite(9)],
                            cells=doppler_cells(0, 16, 250.0, 2, 125.0), sign=True, threshold=40)
    plain_job = Descriptor(epoch=4000, span=4, nc=2, sats=[Satellite(9)],
                           cells=doppler_cells(0, 18, 250.0, 2, 125.0), sign=False, threshold=40)
    await env.run_jobs(7, [signed_job, plain_job])
    env.finish()


@cocotb.test()
async def many_satellites_one_rate(dut):
    env = Env(dut, "jobs/several satellites")
    await env.start()
    specs = [SatelliteSpec(code=c, delay=100.0 + 300 * c, doppler=-1000.0 + 400 * c,
                           amplitude=0.45 - 0.05 * c) for c in range(4)]
    scene = await captured_scene(env, "jobs/several satellites scene", 50, 2, specs)
    for code, chips in scene.chips.items():
        await env.load_code(code, chips)
    await env.setup_context(3, region=(0, 32), window=(50, 2))
    sats = [Satellite(c, 0x7FE00000 + 4096 * c) for c in range(4)]
    cells = []
    for index in range(4):
        cells += doppler_cells(index, 3 * index, -1000.0 + 400 * index, 1 + index % 2, 500.0)
    desc = Descriptor(epoch=50, span=1, nc=2, sats=sats, cells=cells, threshold=36)
    await env.run_jobs(3, [desc])
    env.finish()


# RATE WORDS AT THE EDGES

# Below 0x80000000 lanes 1 to 3 of a fill start in chip words 3, 7 and 11, from there in words
# 4, 8 and 12. At the range ends lane 3 starts on chip 704, the first of word 11, and on chip
# 831, the last of word 12.
EDGE_RATES = [0x75555556, 0x75555557, 0x7FFFFFFF, 0x80000000, 0x8AAAAAA9, 0x8AAAAAAA]
LANE_SAMPLES = 512


def lane_start_chips(rate):
    return [(LANE_SAMPLES * lane * rate) >> 32 for lane in range(4)]


def marked_lane_starts(chips, rate):
    """The code with the first chip of lanes 1 to 3 unlike the chips next to it and a word
    away. Near 0x80000000 a lane reads its first chip for one or two samples only, so a lane
    that starts in the wrong word must read another value there."""
    chips = chips.copy()
    for start in lane_start_chips(rate)[1:]:
        value = chips[start]
        for other in (start - 64, start - 1, start + 1, start + 64):
            chips[other % 1023] = 1 - value
    return chips


@cocotb.test()
async def rate_words_at_range_ends(dut):
    env = Env(dut, "jobs/rate words at range ends")
    await env.start()
    specs = [RateSpec(code=1 + k, rate=rate, delay=150 + 317 * k)
             for k, rate in enumerate(EDGE_RATES)]
    rng = named_numpy("jobs/rate words codes")
    chips = {s.code: marked_lane_starts(snapshot.random_code(rng), s.rate) for s in specs}
    scene = make_rate_scene("jobs/rate words scene", 2, specs, chips=chips)
    await env.capture(600, scene.beats, count=2)
    for code, code_chips in scene.chips.items():
        await env.load_code(code, code_chips)
    await env.setup_context(1, region=(0, 8), window=(600, 2))

    first_words = {rate: [chip // 64 for chip in lane_start_chips(rate)] for rate in EDGE_RATES}
    dut._log.info("first chip word of lanes 0 to 3: " + ", ".join(
        f"{rate:#010x} {first}" for rate, first in first_words.items()))
    if {tuple(first[1:]) for first in first_words.values()} != {(3, 7, 11), (4, 8, 12)}:
        env.fail(f"first chip words {first_words} do not fall on both sides of the change")

    inside = Descriptor(epoch=600, span=1, nc=1, sats=[Satellite(s.code, s.rate) for s in specs],
                        cells=[Cell(k, k) for k in range(len(specs))], threshold=40)
    outside = [Descriptor(epoch=600, span=1, nc=1, sats=[Satellite(1, 0x75555555)],
                          cells=[Cell(0, 6)]),
               Descriptor(epoch=601, span=1, nc=1, sats=[Satellite(6, 0x8AAAAAAB)],
                          cells=[Cell(0, 7)]),
               Descriptor(epoch=600, span=1, nc=1,
                          sats=[Satellite(2, 0x75555557), Satellite(5, 0x8AAAAAAB)],
                          cells=[Cell(0, 6), Cell(1, 7)])]

    # the model must find every satellite at its delay, and refuse the rates outside
    index = env.post(1, inside)
    result = env.posted[1][index][2]
    for k, spec in enumerate(specs):
        peak = words.decode_peak(result[8 * k:8 * k + 2])
        if not peak["detected"] or abs(peak["phase"] - 64 * spec.delay) > 32:
            env.fail(f"rate {spec.rate:#010x}: the model's strongest peak {peak} is not a "
                     f"detection at phase {spec.delay}, so a wrong fill would not show")
    for desc in outside:
        index = env.post(1, desc)
        if words.decode_record(env.posted[1][index][1])["cause"] != words.COUNT:
            env.fail(f"the model accepts rates {[hex(s.rate) for s in desc.sats]}")

    await env.ring(1)
    await env.wait_records(1, 4, job_cycles(inside) + 3 * job_cycles(outside[0]))
    for expected in [words.NONE] + [words.COUNT] * len(outside):
        record = await env.take_record(1)
        seen = words.decode_record(record)
        if seen["cause"] != expected:
            env.fail(f"job {seen['index']}: cause {words.CAUSE_NAMES.get(seen['cause'])}, "
                     f"expected {words.CAUSE_NAMES[expected]}")
        env.check_record(1, record)
    env.finish()
