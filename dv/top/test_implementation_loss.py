import copy
import math
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model" / "tests"))

import brq_float  # noqa: E402
import brq_rf  # noqa: E402
import loss_snapshots  # noqa: E402
from brq_model import Descriptor, words  # noqa: E402
from env import CheckError, Env  # noqa: E402

CASE_FILE = "implementation_loss_top.json"
TOLERANCE_DB = 0.5
TARGET_FRACTION = 0.95
MIN_SNAPSHOTS = 40
CONTEXT = 0


def engine_pnr(peak):
    """Rank-0 peak value over the noise mean of its cell, both as the engine reports them.

    The grids are not visible at the ports, so the reported mean (the cell sum shifted
    right by 11) stands in for the exact mean of the model-level comparison.
    """
    if not peak["valid"] or peak["mean"] == 0:
        return float("nan")
    return 10.0 * math.log10(peak["value"] / peak["mean"])


async def run_snapshot(env, scenario):
    """Capture, load, search; returns per satellite (cell ordinal, float PNR, engine PNR)."""
    snapshot = brq_rf.snapshot(scenario)
    plan = brq_rf.plan_job(scenario)
    beats = snapshot.beats()

    await env.reset()
    await env.capture(scenario.first_epoch, beats)
    for number, satellite in enumerate(scenario.satellites):
        chips = brq_rf.chip_bits(brq_rf.random_code(scenario.code_set, satellite.code))
        signs = list(brq_rf.epoch_signs(scenario, number)) + [0] * 128
        await env.load_code(satellite.code, chips, scenario.first_epoch, signs[:128])
    await env.setup_context(CONTEXT, (0, len(plan.cells)),
                            (scenario.first_epoch, scenario.milliseconds))

    descriptor = Descriptor.from_words(plan.descriptor())
    await env.run_jobs(CONTEXT, [descriptor])

    reference = brq_float.job_grids(
        snapshot.samples, (plan.epoch - scenario.first_epoch) & 0xFFFF, plan,
        lambda code: brq_rf.random_code(scenario.code_set, code),
        lambda number: brq_rf.epoch_signs(scenario, number))
    block = env.mem.read_words(descriptor.resaddr, 8 * len(scenario.satellites))
    rows = []
    for number in range(len(scenario.satellites)):
        peak = words.decode_peak(block[8 * number:8 * number + 2])
        ordinal = peak["ordinal"] if peak["valid"] else brq_rf.nearest_cell(
            plan, number, scenario.satellites[number].doppler_hz)
        rows.append((number, ordinal, brq_float.pnr_db(reference[ordinal]), engine_pnr(peak)))
    return plan, rows


@cocotb.test()
async def implementation_loss(dut):
    env = Env(dut, "top/implementation loss")
    await env.start()
    scenarios = brq_rf.load_cases(CASE_FILE)
    assert len(scenarios) >= MIN_SNAPSHOTS, f"{CASE_FILE} holds {len(scenarios)} snapshots"

    misses = []
    for scenario in scenarios:
        plan, rows = await run_snapshot(env, scenario)
        differences = [engine - reference for _, _, reference, engine in rows]
        if not all(abs(d) <= TOLERANCE_DB for d in differences):
            lines = [f"{scenario.name}: span {plan.span} ms, {plan.blocks} blocks"]
            for (number, ordinal, reference, engine), difference in zip(rows, differences):
                satellite = scenario.satellites[number]
                lines.append(f"    code {satellite.code:2d} C/N0 {satellite.cn0_dbhz:5.1f} dB-Hz "
                             f"cell {ordinal:2d}: float {reference:6.2f} dB, engine {engine:6.2f} dB, "
                             f"difference {difference:+.2f} dB")
            misses.append("\n".join(lines))

    within = len(scenarios) - len(misses)
    fraction = within / len(scenarios)
    dut._log.info(f"implementation loss: {within} of {len(scenarios)} snapshots within "
                  f"{TOLERANCE_DB} dB ({100 * fraction:.1f} %, target {100 * TARGET_FRACTION:.0f} %)")
    for miss in misses:
        dut._log.info("miss " + miss)

    problems = []
    if fraction < TARGET_FRACTION:
        problems.append(f"{len(misses)} of {len(scenarios)} snapshots differ by more than "
                        f"{TOLERANCE_DB} dB")
    try:
        env.finish()
    except CheckError as error:
        problems.append(str(error))
    if problems:
        raise CheckError("\n".join(problems))


# FIVE TO TEN BLOCKS
# The env checks every record and result word against the model, so the PNR read from the
# RTL's words is the model's.
FIRST_EPOCH = 0x0100


@cocotb.test()
async def implementation_loss_many_blocks(dut):
    env = Env(dut, "top/implementation loss many blocks")
    await env.start()
    case = loss_snapshots.load_case()
    top = case["top"]
    shot = loss_snapshots.make_snapshot(case, case["seeds"][top["seed"]])
    jobs = [job for job in shot.jobs if job.descriptor.sats[0].code in top["satellites"]]

    await env.capture(FIRST_EPOCH, shot.beats, count=case["milliseconds"])
    for job in jobs:
        await env.load_code(job.descriptor.sats[0].code, job.chips)
    await env.setup_context(CONTEXT, (0, 1), (FIRST_EPOCH, case["milliseconds"]))

    misses = []
    for job in jobs:
        descriptor = copy.deepcopy(job.descriptor)
        descriptor.epoch = FIRST_EPOCH + job.descriptor.epoch
        await env.run_jobs(CONTEXT, [descriptor])
        block = env.mem.read_words(descriptor.resaddr, 2)
        engine, peak = loss_snapshots.engine_pnr(block)
        reference = loss_snapshots.float_pnr(shot, job)
        line = (f"{job.name}: amplitude {job.amplitude}, float {reference:.2f} dB, engine "
                f"{engine:.2f} dB ({peak['value']} over a reported mean of {peak['mean']}), "
                f"difference {engine - reference:+.2f} dB")
        dut._log.info(line)
        if not abs(engine - reference) <= TOLERANCE_DB:
            misses.append(line)

    within = len(jobs) - len(misses)
    problems = []
    if within < TARGET_FRACTION * len(jobs):
        problems.append(f"{within} of {len(jobs)} jobs within {TOLERANCE_DB} dB, target "
                        f"{100 * TARGET_FRACTION:.0f} %")
    try:
        env.finish()
    except CheckError as error:
        problems.append(str(error))
    if problems:
        raise CheckError("\n".join(problems))
