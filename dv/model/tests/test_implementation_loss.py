import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import brq_float  # noqa: E402
import brq_rf  # noqa: E402
import loss_snapshots  # noqa: E402
from brq_model import CodeEntry, Descriptor, fixed, run_job, words  # noqa: E402

CASE_FILE = "implementation_loss.json"
TOLERANCE_DB = 0.5
TARGET_FRACTION = 0.95
MIN_SNAPSHOTS = 40


# FIXED-POINT CHAIN


def model_grids(snapshot, plan):
    """Grids of every cell, built from the model's block steps in job order.

    The job exponent comes from the first block of the first cell and is applied
    to every cell, as in the engine.
    """
    scenario = snapshot.scenario
    sample_i = brq_rf.code_value(snapshot.i_codes).astype(np.int64)
    sample_q = brq_rf.code_value(snapshot.q_codes).astype(np.int64)
    first_ms = (plan.epoch - scenario.first_epoch) & 0xFFFF
    spectra = {}
    job_exponent = None
    grids, exponents = [], []

    for cell in plan.cells:
        code = plan.codes[cell.satellite]
        rate = plan.rates[cell.satellite]
        if (code, rate) not in spectra:
            chips = brq_rf.chip_bits(brq_rf.random_code(scenario.code_set, code))
            spectra[code, rate] = fixed.code_spectrum(chips, rate)
        spectrum = spectra[code, rate]
        if plan.sign:
            signs = brq_rf.epoch_signs(scenario, cell.satellite)
        else:
            signs = np.zeros(scenario.milliseconds, dtype=np.uint8)

        grid = None
        for block in range(plan.blocks):
            ms = first_ms + block * plan.span
            begin, end = ms * 2048, (ms + plan.span) * 2048
            wiped_i, wiped_q = fixed.wipe_off(sample_i[begin:end], sample_q[begin:end],
                                              brq_rf.from_unsigned(cell.fcw, 32))
            fold_i, fold_q = fixed.fold(wiped_i, wiped_q, signs[ms:ms + plan.span])
            input_r, input_i, sf = fixed.fold_normalize(fold_i, fold_q)
            forward_r, forward_i = fixed.forward(input_r, input_i)
            product_r, product_i = fixed.multiply(forward_r, forward_i, *spectrum)
            scaled_r, scaled_i, sn = fixed.block_normalize(product_r, product_i)
            result_r, result_i = fixed.inverse(scaled_r, scaled_i)

            exponent = sf + sn + 22
            if job_exponent is None:
                job_exponent = fixed.job_exponent(exponent, plan.blocks)
            contribution, _ = fixed.align(fixed.power(result_r, result_i), job_exponent, exponent)
            shift = fixed.slide(block, plan.span, brq_rf.from_unsigned(cell.drift, 16))
            grid, _ = fixed.accumulate(grid, contribution, shift)
            exponents.append(exponent)
        grids.append(grid)
    return grids, job_exponent, exponents


def float_grids(snapshot, plan):
    scenario = snapshot.scenario
    return brq_float.job_grids(
        snapshot.samples, (plan.epoch - scenario.first_epoch) & 0xFFFF, plan,
        lambda code: brq_rf.random_code(scenario.code_set, code),
        lambda number: brq_rf.epoch_signs(scenario, number))


# COMPARISON


def compare(scenario):
    """Per satellite: (cell position, float PNR, model PNR) at the cell nearest its Doppler."""
    snapshot = brq_rf.snapshot(scenario)
    plan = brq_rf.plan_job(scenario)
    reference = float_grids(snapshot, plan)
    grids, job_exponent, exponents = model_grids(snapshot, plan)
    rows = []
    for number, satellite in enumerate(scenario.satellites):
        position = brq_rf.nearest_cell(plan, number, satellite.doppler_hz)
        rows.append((number, position, brq_float.pnr_db(reference[position]),
                     brq_float.pnr_db(grids[position])))
    return plan, rows, job_exponent, exponents


def describe(scenario, plan, rows, job_exponent, exponents):
    lines = [f"{scenario.name}: span {plan.span} ms, {plan.blocks} blocks, "
             f"A {job_exponent}, block exponents {min(exponents)} to {max(exponents)}"]
    for number, position, reference, model in rows:
        satellite = scenario.satellites[number]
        lines.append(f"    code {satellite.code:2d} C/N0 {satellite.cn0_dbhz:5.1f} dB-Hz "
                     f"cell {position:2d}: float {reference:6.2f} dB, model {model:6.2f} dB, "
                     f"difference {model - reference:+.2f} dB")
    return "\n".join(lines)


@pytest.fixture(scope="module")
def scenarios():
    cases = brq_rf.load_cases(CASE_FILE)
    assert len(cases) >= MIN_SNAPSHOTS, f"{CASE_FILE} holds {len(cases)} snapshots"
    return cases


def test_implementation_loss(scenarios, capsys):
    misses = []
    for scenario in scenarios:
        plan, rows, job_exponent, exponents = compare(scenario)
        worst = max(abs(model - reference) for _, _, reference, model in rows)
        if not worst <= TOLERANCE_DB:
            misses.append(describe(scenario, plan, rows, job_exponent, exponents))

    within = len(scenarios) - len(misses)
    fraction = within / len(scenarios)
    with capsys.disabled():
        print(f"\nimplementation loss: {within} of {len(scenarios)} snapshots within "
              f"{TOLERANCE_DB} dB ({100 * fraction:.1f} %, target {100 * TARGET_FRACTION:.0f} %)")
        for miss in misses:
            print("miss " + miss)
    assert fraction >= TARGET_FRACTION, \
        f"{len(misses)} of {len(scenarios)} snapshots differ by more than {TOLERANCE_DB} dB"


# CONSISTENCY


def test_reference_finds_strong_satellites(scenarios):
    """The float search puts every strong satellite at its code phase.

    A peak within one sample of the simulated phase, taken at the first block and
    so before any slide, shows that the snapshots and the reference agree on
    delay, Doppler and drift conventions.
    """
    for scenario in scenarios[:10]:
        snapshot = brq_rf.snapshot(scenario)
        plan = brq_rf.plan_job(scenario)
        reference = float_grids(snapshot, plan)
        satellite = scenario.satellites[0]
        position = brq_rf.nearest_cell(plan, 0, satellite.doppler_hz)
        peak = int(np.argmax(reference[position]))
        error = (peak - satellite.code_phase + 1024) % 2048 - 1024
        assert abs(error) <= 1.0, f"{scenario.name}: peak at {peak}, code phase {satellite.code_phase:.1f}"


def test_steps_match_model_job(scenarios):
    """The chain composed here gives the same grids as the model's own job path."""
    scenario = scenarios[0]
    snapshot = brq_rf.snapshot(scenario)
    plan = brq_rf.plan_job(scenario)
    grids, job_exponent, _ = model_grids(snapshot, plan)

    sample_i = brq_rf.code_value(snapshot.i_codes).astype(np.int64)
    sample_q = brq_rf.code_value(snapshot.q_codes).astype(np.int64)

    def read_span(epoch, span):
        first = ((epoch - scenario.first_epoch) & 0xFFFF) * 2048
        return sample_i[first:first + span * 2048], sample_q[first:first + span * 2048]

    codes = {code: CodeEntry.from_words(image)
             for code, image in brq_rf.scenario_code_images(scenario).items()}
    result = run_job(Descriptor.from_words(plan.descriptor()), read_span, codes)
    assert result.job_exp == job_exponent
    for position, (ours, theirs) in enumerate(zip(grids, result.grids)):
        assert np.array_equal(ours, theirs), f"cell {position} differs"


def test_snapshot_words_match_model(scenarios):
    """Beats, code images and descriptors decode in the model as they were made."""
    scenario = scenarios[1]
    snapshot = brq_rf.snapshot(scenario)
    decoded_i, decoded_q = fixed.decode_beats(snapshot.beats())
    assert np.array_equal(decoded_i, brq_rf.code_value(snapshot.i_codes))
    assert np.array_equal(decoded_q, brq_rf.code_value(snapshot.q_codes))

    for number, satellite in enumerate(scenario.satellites):
        chips = brq_rf.chip_bits(brq_rf.random_code(scenario.code_set, satellite.code))
        signs = brq_rf.epoch_signs(scenario, number)
        padded = list(signs) + [0] * (128 - len(signs))
        assert brq_rf.code_image(brq_rf.random_code(scenario.code_set, satellite.code), signs,
                                 scenario.first_epoch) == \
            words.code_image_words(chips, scenario.first_epoch, padded)

    plan = brq_rf.plan_job(scenario)
    descriptor = Descriptor.from_words(plan.descriptor(job_id=77, result_address=0x4000))
    assert descriptor.jobid == 77 and descriptor.resaddr == 0x4000
    assert [c.drift for c in descriptor.cells] == [brq_rf.from_unsigned(c.drift, 16)
                                                   for c in plan.cells]
    assert [c.fcw for c in descriptor.cells] == [brq_rf.from_unsigned(c.fcw, 32) for c in plan.cells]
    assert [s.rate for s in descriptor.sats] == plan.rates


# NAMED SCENARIOS


def named(name):
    return next(s for s in brq_rf.load_cases("rf_scenarios.json") if s.name == name)


def test_weak_satellite_beside_strong_one():
    """Float and model both find a 36 dB-Hz satellite next to a 52 dB-Hz one."""
    scenario = named("weak_beside_strong")
    snapshot = brq_rf.snapshot(scenario)
    plan = brq_rf.plan_job(scenario)
    reference = float_grids(snapshot, plan)
    grids, _, _ = model_grids(snapshot, plan)
    for number, satellite in enumerate(scenario.satellites):
        position = brq_rf.nearest_cell(plan, number, satellite.doppler_hz)
        for grid in (reference[position], grids[position]):
            error = (int(np.argmax(grid)) - satellite.code_phase + 1024) % 2048 - 1024
            assert abs(error) <= 1.0, f"satellite {number}: peak {np.argmax(grid)}"


def test_sign_wipe_off_restores_coherence():
    """Data bits every millisecond cost a 10 ms span its peak unless the signs are wiped.

    The drawn bits leave 16 % and 36 % of the signal power in the two blocks without
    wipe-off, about 5.8 dB less, so a 3 dB margin allows for the noise.
    """
    scenario = named("data_bits_every_ms")
    snapshot = brq_rf.snapshot(scenario)
    plan = brq_rf.plan_job(scenario)
    wiped = brq_float.pnr_db(float_grids(snapshot, plan)[0])
    plan.sign = False
    plain = brq_float.pnr_db(float_grids(snapshot, plan)[0])
    assert wiped > plain + 3.0, f"PNR {wiped:.1f} dB with sign wipe-off, {plain:.1f} dB without"


# FIVE TO TEN BLOCKS


def test_implementation_loss_many_blocks(capsys):
    """Engine PNR from the reported rank-0 peak and noise mean, against floating point."""
    case = loss_snapshots.load_case()
    rows = []
    for seed in case["seeds"]:
        shot = loss_snapshots.make_snapshot(case, seed)
        for job in shot.jobs:
            result = loss_snapshots.model_result(shot, job)
            engine, peak = loss_snapshots.engine_pnr(result.result_words[0:2])
            exact = float(result.grids[0].mean())
            rows.append((job, loss_snapshots.float_pnr(shot, job), engine, peak, exact,
                         result.job_exp))

    misses = [row for row in rows if not abs(row[2] - row[1]) <= TOLERANCE_DB]
    within = len(rows) - len(misses)
    summary = (f"{within} of {len(rows)} jobs within {TOLERANCE_DB} dB "
               f"({100 * within / len(rows):.1f} %, target {100 * TARGET_FRACTION:.0f} %)")
    with capsys.disabled():
        print(f"\nimplementation loss, 5 to 10 blocks: {summary}")
        for job, reference, engine, peak, exact, job_exp in misses:
            print(f"miss {job.name}: amplitude {job.amplitude}, A {job_exp}, float "
                  f"{reference:.2f} dB, engine {engine:.2f} dB ({peak['value']} over a reported "
                  f"mean of {peak['mean']}, exact mean {exact:.2f}), difference "
                  f"{engine - reference:+.2f} dB")
    if within < TARGET_FRACTION * len(rows):
        pytest.fail(summary, pytrace=False)
