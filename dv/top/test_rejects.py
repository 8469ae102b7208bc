import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import cocotb
import numpy as np

import regmap as rm
from brq_model import Cell, Descriptor, Satellite, words
from env import Env, job_cycles
from scenes import SatelliteSpec, make_scene


def base(**changes):
    fields = dict(epoch=100, span=2, nc=2, sats=[Satellite(3)], cells=[Cell(0, 5), Cell(0, 6)])
    fields.update(changes)
    return Descriptor(**fields)


CASES = [
    ("span zero", base(span=0), words.COUNT),
    ("span 21", base(span=21), words.COUNT),
    ("no blocks", base(nc=0), words.COUNT),
    ("no cells", base(ncell_field=0), words.COUNT),
    ("33 cells", base(ncell_field=33), words.COUNT),
    ("no satellites", base(nsat_field=0), words.COUNT),
    ("17 satellites", base(nsat_field=17), words.COUNT),
    ("span times blocks over 128", base(span=20, nc=7), words.COUNT),
    ("collective detection", base(cd=True), words.CD),
    ("satellite index out of range", base(cells=[Cell(0, 5), Cell(1, 6)]), words.ORDER),
    ("satellites out of order", base(sats=[Satellite(3), Satellite(4)],
                                     cells=[Cell(1, 5), Cell(0, 6)]), words.ORDER),
    ("satellite without cell", base(sats=[Satellite(3), Satellite(4)]), words.ORDER),
    ("cell twice", base(cells=[Cell(0, 5), Cell(0, 5)]), words.ORDER),
    ("code twice", base(sats=[Satellite(3), Satellite(3)], cells=[Cell(0, 5), Cell(1, 6)]),
     words.ORDER),
    ("cell outside region", base(cells=[Cell(0, 5), Cell(0, 12)]), words.REGION),
    ("epoch before window", base(epoch=99), words.WINDOW),
    ("span past window", base(epoch=104, nc=3), words.WINDOW),
    ("epoch not captured", base(epoch=104, span=1, nc=3), words.CAPTURE),
    ("code not loaded", base(sats=[Satellite(9)]), words.CODE),
    ("outside sign sequence", base(sats=[Satellite(4)], sign=True), words.SIGN),
    ("order before region", base(cells=[Cell(0, 30), Cell(0, 30)]), words.ORDER),
    ("region before window", base(cells=[Cell(0, 30)], epoch=3), words.REGION),
    ("accepted", base(nc=1, span=1), words.NONE),
]


@cocotb.test()
async def reject_causes(dut):
    env = Env(dut, "rejects/causes")
    await env.start()
    beats = env.np_rng.integers(0, 1 << 16, 6 * 512)
    await env.capture(100, beats, count=6)
    chips = env.np_rng.integers(0, 2, 1023)
    await env.load_code(3, chips, sign_base=96)
    await env.load_code(4, chips, sign_base=200)
    await env.setup_context(6, region=(4, 8), window=(100, 7), dring_log2=5, rring_log2=5)
    await env.write(rm.IRQ_ENABLE, 1 << (rm.IRQ_RECORD + 6))

    cases = [(name, desc, cause) for name, desc, cause in CASES
             if not (cause == words.CD and env.cd_build)]
    for name, desc, cause in cases:
        index = env.post(6, desc)
        expected = words.decode_record(env.posted[6][index][1])["cause"]
        if expected != cause:
            env.fail(f"model gives cause {expected} for '{name}', the case expects {cause}")
    await env.ring(6)
    await env.wait_records(6, len(cases), 40000)
    for name, desc, cause in cases:
        record = await env.take_record(6)
        seen = words.decode_record(record)
        if seen["cause"] != cause:
            env.fail(f"'{name}': cause {words.CAUSE_NAMES.get(seen['cause'])}, "
                     f"expected {words.CAUSE_NAMES[cause]}")
        env.check_record(6, record)
    await env.expect_read(rm.IRQ_STATUS, 1 << (rm.IRQ_RECORD + 6), 0xFFFF)
    await env.expect_read(rm.ctx(6, rm.CTX_STATUS), 0, rm.CTXST_ERROR | rm.CTXST_BUSY)
    env.finish()


@cocotb.test()
async def capture_restart_over_named_epoch(dut):
    env = Env(dut, "rejects/capture restarted under a descriptor")
    await env.start()
    beats = env.np_rng.integers(0, 1 << 16, 4 * 512)
    await env.capture(10, beats, count=4)
    await env.load_code(1, np.zeros(1023, np.int64))

    # the window is not pinned while the context is disabled, so a new capture
    # overwrites epoch 12 before the descriptor is validated
    await env.setup_context(0, region=(0, 1), window=(10, 4), enable=False)
    await env.capture(140, beats[:512], count=1)
    await env.enable(0)
    index = env.post(0, base(epoch=10, span=1, nc=4, sats=[Satellite(1)], cells=[Cell(0, 0)]))
    if words.decode_record(env.posted[0][index][1])["cause"] != words.CAPTURE:
        env.fail("model does not reject the overwritten span")
    await env.ring(0)
    await env.wait_records(0, 1, 20000)
    env.check_record(0, await env.take_record(0))
    env.finish()


# SIGN SEQUENCE EDGES

# The snapshot runs across the wrap of the epoch counter. Each case has a code of its own whose
# sign base lies the given offset below the first epoch, taken modulo 2**16.
SIGN_EPOCH = 0xFFF8
SIGN_MS = 16
SIGN_CASES = [
    # name, first epoch, span, blocks, offset, cause
    ("offset 0 across the wrap", 0xFFFE, 2, 2, 0, words.NONE),
    ("offset 127", 0x0003, 1, 1, 127, words.NONE),
    ("offset 128", 0x0003, 1, 1, 128, words.SIGN),
    ("offset and length 128 across the wrap", 0xFFFE, 2, 2, 124, words.NONE),
    ("offset and length 129 across the wrap", 0xFFFE, 2, 2, 125, words.SIGN),
    ("offset and length 128 over two blocks", 0xFFFA, 4, 2, 120, words.NONE),
    ("offset and length 129 over two blocks", 0xFFFA, 4, 2, 121, words.SIGN),
    ("first epoch one below the base", 0xFFFF, 1, 2, -1, words.SIGN),
    ("span ending one below the base", 0x0000, 2, 2, -4, words.SIGN),
    ("first epoch 128 below the base", 0xFFF8, 1, 1, -128, words.SIGN),
]


@cocotb.test()
async def sign_sequence_edges(dut):
    env = Env(dut, "rejects/sign sequence edges")
    await env.start()
    bases = [(epoch - offset) & 0xFFFF for _, epoch, _, _, offset, _ in SIGN_CASES]
    bits = [list(env.np_rng.integers(0, 2, 128)) for _ in SIGN_CASES]

    # accepted cases carry their data signs, so the fold is coherent
    specs = []
    for code, (base, case) in enumerate(zip(bases, SIGN_CASES)):
        if case[5] != words.NONE:
            continue
        signs = {m: bits[code][(SIGN_EPOCH + m - base) & 0xFFFF] for m in range(SIGN_MS)
                 if (SIGN_EPOCH + m - base) & 0xFFFF < 128}
        specs.append(SatelliteSpec(code=code, delay=140.0 + 190.5 * code, amplitude=0.3,
                                   signs=signs))
    scene = make_scene("rejects/sign sequence edges scene", SIGN_MS, specs)
    await env.capture(SIGN_EPOCH, scene.beats, count=SIGN_MS)
    for code, base in enumerate(bases):
        chips = scene.chips.get(code, env.np_rng.integers(0, 2, 1023))
        await env.load_code(code, chips, sign_base=base, sign_bits=bits[code])
    await env.setup_context(2, region=(0, 16), window=(SIGN_EPOCH, SIGN_MS), dring_log2=4,
                            rring_log2=4)

    cases = [(name, Descriptor(epoch=epoch, span=span, nc=blocks, sats=[Satellite(code)],
                               cells=[Cell(0, code)], sign=True, threshold=40), cause)
             for code, (name, epoch, span, blocks, _, cause) in enumerate(SIGN_CASES)]
    cases.append(("second satellite at offset 128",
                  Descriptor(epoch=0x0003, span=1, nc=1, sats=[Satellite(1), Satellite(2)],
                             cells=[Cell(0, 10), Cell(1, 11)], sign=True, threshold=40),
                  words.SIGN))
    for name, desc, cause in cases:
        index = env.post(2, desc)
        expected = words.decode_record(env.posted[2][index][1])["cause"]
        if expected != cause:
            env.fail(f"model gives cause {expected} for '{name}', the case expects {cause}")
    await env.ring(2)
    await env.wait_records(2, len(cases), sum(job_cycles(desc) for _, desc, _ in cases))
    for name, desc, cause in cases:
        record = await env.take_record(2)
        seen = words.decode_record(record)
        if seen["cause"] != cause:
            env.fail(f"'{name}': cause {words.CAUSE_NAMES.get(seen['cause'])}, "
                     f"expected {words.CAUSE_NAMES[cause]}")
        env.check_record(2, record)
    env.finish()
