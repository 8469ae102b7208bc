import json
from dataclasses import dataclass
from pathlib import Path

import numpy as np

import brq_float
import brq_rf
from brq_model import CodeEntry, Descriptor, fixed, run_job, snapshot, words
from brq_model.words import Cell, Satellite

CASE_FILE = Path(__file__).resolve().parents[2] / "tests" / "cases" / \
    "implementation_loss_many_blocks.json"


@dataclass
class LossJob:
    name: str
    amplitude: float
    doppler_hz: float
    chips: np.ndarray           # 0 or 1, 1 for a -1 chip
    descriptor: Descriptor


@dataclass
class LossSnapshot:
    name: str
    beats: np.ndarray
    samples_i: np.ndarray
    samples_q: np.ndarray
    jobs: list

    def read_span(self, epoch, span):
        first = epoch * brq_rf.SAMPLES_PER_MS
        last = (epoch + span) * brq_rf.SAMPLES_PER_MS
        return self.samples_i[first:last], self.samples_q[first:last]


def load_case():
    return json.loads(CASE_FILE.read_text())


def make_snapshot(case, seed):
    """Eight satellites at the case's amplitudes in turn, and one job per satellite and job
    shape, each on the single cell at the satellite's true Doppler."""
    rng = brq_rf.rng_of(seed)
    signals, jobs = [], []
    for code in range(case["codes"]):
        chips = snapshot.random_code(rng)
        amplitude = case["amplitudes"][code % len(case["amplitudes"])]
        doppler = float(rng.uniform(-case["doppler_hz"], case["doppler_hz"]))
        fcw = brq_rf.from_unsigned(brq_rf.fcw_word(doppler), 32)
        signals.append(snapshot.Signal(chips, float(rng.uniform(0, brq_rf.SAMPLES_PER_MS)), fcw,
                                       amplitude, float(rng.uniform())))
        for shape in case["jobs"]:
            cell = Cell(0, 0, fcw, brq_rf.from_unsigned(brq_rf.drift_word(doppler), 16))
            descriptor = Descriptor(epoch=0, span=shape["span"], nc=shape["blocks"],
                                    sats=[Satellite(code, brq_rf.rate_word(doppler))],
                                    cells=[cell], threshold=case["threshold"])
            name = f"{seed} code {code} S {shape['span']} N {shape['blocks']}"
            jobs.append(LossJob(name, amplitude, doppler, chips, descriptor))
    beats = snapshot.make_beats(rng, case["milliseconds"], signals)
    samples_i, samples_q = fixed.decode_beats(beats)
    return LossSnapshot(seed, beats, samples_i, samples_q, jobs)


def float_pnr(shot, job):
    desc = job.descriptor
    cell = desc.cells[0]
    samples = shot.samples_i + 1j * shot.samples_q
    grid = brq_float.cell_grid(samples, desc.epoch, desc.span, desc.nc, cell.fcw, cell.drift,
                               1.0 - 2.0 * job.chips, desc.sats[0].rate)
    return brq_float.pnr_db(grid)


def engine_pnr(peak_words):
    """Rank-0 peak over the reported noise mean (the cell sum shifted right by 11)."""
    peak = words.decode_peak(peak_words)
    if not peak["valid"] or peak["mean"] == 0:
        return float("nan"), peak
    return 10.0 * np.log10(peak["value"] / peak["mean"]), peak


def model_result(shot, job):
    codes = {job.descriptor.sats[0].code: CodeEntry(job.chips)}
    return run_job(job.descriptor, shot.read_span, codes)
