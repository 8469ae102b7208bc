import hashlib
import json
import math
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

SAMPLE_RATE_HZ = 2.048e6
SAMPLES_PER_MS = 2048
BEATS_PER_MS = 512
SAMPLES_PER_BEAT = 4
CHIPS = 1023
CHIP_RATE_HZ = 1.023e6
CARRIER_HZ = 1575.42e6

DESCRIPTOR_WORDS = 64
SIGN_EPOCHS = 128

CASES_DIR = Path(__file__).resolve().parents[1] / "tests" / "cases"


def seed_of(name):
    """64-bit seed taken from a readable name."""
    return int.from_bytes(hashlib.sha256(name.encode()).digest()[:8], "little")


def rng_of(name):
    return np.random.default_rng(seed_of(name))


# CODES


def random_code(code_set, index):
    """Chips of one code as +1 and -1."""
    rng = rng_of(f"{code_set}/code/{index}")
    return np.where(rng.integers(0, 2, CHIPS) == 1, -1, 1).astype(np.int8)


def chip_bits(chips):
    """Image bits of a code: 1 stands for chip value -1."""
    return (np.asarray(chips) < 0).astype(np.uint8)


# DESCRIPTOR WORDS


def to_unsigned(value, bits):
    return int(value) & ((1 << bits) - 1)


def from_unsigned(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def fcw_word(doppler_hz):
    """Carrier frequency word: cycles per sample times 2^32, signed."""
    return to_unsigned(round(doppler_hz / SAMPLE_RATE_HZ * 2**32), 32)


def rate_word(doppler_hz):
    """Code rate word with the code Doppler that goes with a carrier Doppler."""
    chips_per_sample = CHIP_RATE_HZ * (1.0 + doppler_hz / CARRIER_HZ) / SAMPLE_RATE_HZ
    return round(chips_per_sample * 2**32)


def drift_per_ms(doppler_hz):
    """Code phase drift in samples per millisecond.

    A positive Doppler shortens the code period, so the correlation peak moves to
    lower code phases as the snapshot goes on.
    """
    return -SAMPLES_PER_MS * doppler_hz / CARRIER_HZ


def drift_word(doppler_hz):
    """Code drift word D: samples per millisecond times 2^12, signed 16 bits."""
    return to_unsigned(round(drift_per_ms(doppler_hz) * 4096), 16)


def satellite_word(code, rate):
    return (code & 0x1F) | (to_unsigned(rate, 32) << 32)


def cell_word(satellite, cell, drift, fcw):
    return ((satellite & 0xF)
            | ((cell & 0x1F) << 8)
            | (to_unsigned(drift, 16) << 16)
            | (to_unsigned(fcw, 32) << 32))


def descriptor_words(epoch, span, blocks, satellites, cells, *, sign=False, collective=False,
                     threshold=0, job_id=0, result_address=0):
    """Descriptor slot of 64 words.

    satellites holds (code, rate word) pairs in descriptor order, cells holds
    (satellite index, accumulator cell, drift word, carrier word) in processing order.
    """
    word0 = ((epoch & 0xFFFF)
             | ((span & 0x1F) << 16)
             | ((blocks & 0xFF) << 24)
             | ((len(cells) & 0x3F) << 32)
             | ((len(satellites) & 0x1F) << 40)
             | (int(bool(sign)) << 48)
             | (int(bool(collective)) << 49)
             | ((threshold & 0xFF) << 56))
    words = [word0, (job_id & 0xFFFFFFFF) | ((result_address & 0xFFFFFFFF) << 32)]
    words += [satellite_word(code, rate) for code, rate in satellites]
    words += [cell_word(*cell) for cell in cells]
    return words + [0] * (DESCRIPTOR_WORDS - len(words))


# SATELLITES AND SCENARIOS


@dataclass
class Satellite:
    code: int
    doppler_hz: float
    code_phase: float          # samples, at the first sample of the snapshot
    cn0_dbhz: float
    bit_period_ms: int = 20
    bit_offset_ms: int = 0
    carrier_phase: float = 0.0  # radians

    def chips_per_sample(self):
        return CHIP_RATE_HZ * (1.0 + self.doppler_hz / CARRIER_HZ) / SAMPLE_RATE_HZ

    def amplitude(self, noise_sigma):
        """Carrier amplitude for the C/N0 against complex noise of sigma per component."""
        noise_density = 2.0 * noise_sigma**2 / SAMPLE_RATE_HZ
        return math.sqrt(10.0 ** (self.cn0_dbhz / 10.0) * noise_density)


@dataclass
class Scenario:
    name: str
    seed: str
    milliseconds: int
    satellites: list
    first_epoch: int = 0
    code_set: str = "braemar-codes"
    threshold_sigma: float = 1.0
    noise_sigma: float = 1.0
    job: dict = field(default_factory=dict)

    @classmethod
    def from_dict(cls, entry):
        entry = dict(entry)
        entry["satellites"] = [Satellite(**s) for s in entry["satellites"]]
        return cls(**entry)


def load_cases(file_name):
    """Scenarios of a case file, expanding a family into its members."""
    data = json.loads((CASES_DIR / file_name).read_text())
    if "family" in data:
        return draw_family(data["family"])
    return [Scenario.from_dict(entry) for entry in data["scenarios"]]


def draw_family(family):
    """Draw a numbered set of scenarios from one named seed.

    Every member gets its own generator, so a member is reproduced on its own and
    does not change when the count changes.
    """
    scenarios = []
    for index in range(family["count"]):
        name = f"{family['name']}_{index:02d}"
        rng = rng_of(f"{family['seed']}/{index}")
        count = int(rng.integers(family["satellites"][0], family["satellites"][1] + 1))
        codes = rng.choice(family["code_pool"], size=count, replace=False)
        span = int(rng.choice(family["span_ms"]))
        blocks = int(rng.choice(family["blocks"]))
        strong = family["strong_cn0_dbhz"]
        weak = family["weak_cn0_dbhz"]
        satellites = []
        for number, code in enumerate(codes):
            band = strong if number == 0 else weak
            satellites.append(Satellite(
                code=int(code),
                doppler_hz=float(rng.uniform(-family["doppler_hz"], family["doppler_hz"])),
                code_phase=float(rng.uniform(0.0, SAMPLES_PER_MS)),
                cn0_dbhz=float(rng.uniform(band[0], band[1])),
                bit_period_ms=int(rng.choice(family["bit_period_ms"])),
                bit_offset_ms=int(rng.integers(0, 20)),
                carrier_phase=float(rng.uniform(0.0, 2.0 * math.pi))))
        job = dict(family["job"])
        job.update(span_ms=span, blocks=blocks,
                   estimate_error=float(rng.uniform(-0.5, 0.5)))
        scenarios.append(Scenario(
            name=name,
            seed=f"{family['seed']}/{index}",
            milliseconds=span * blocks + family.get("spare_ms", 0),
            satellites=satellites,
            first_epoch=int(rng.integers(0, 1 << 16)),
            code_set=family.get("code_set", "braemar-codes"),
            threshold_sigma=family.get("threshold_sigma", 1.0),
            job=job))
    return scenarios


# SIGNAL


def _code_periods(satellite, samples):
    """Code period number and chip of every sample index."""
    phase = (samples - satellite.code_phase) * satellite.chips_per_sample()
    period = np.floor(phase / CHIPS).astype(np.int64)
    chip = np.floor(phase).astype(np.int64) % CHIPS
    return period, chip


DATA_BIT_LEAD = 8
DATA_BITS = 512


def _data_signs(scenario, number, satellite, period):
    """Data sign (+1 or -1) of each code period, from one fixed draw per satellite."""
    rng = rng_of(f"{scenario.seed}/bits/{number}")
    values = np.where(rng.integers(0, 2, DATA_BITS) == 1, -1, 1)
    bit = np.floor_divide(period + satellite.bit_offset_ms, satellite.bit_period_ms)
    return values[bit + DATA_BIT_LEAD]


def epoch_signs(scenario, number):
    """Sign bit per snapshot millisecond (1 means multiply by -1).

    A millisecond takes the data sign of the code period that holds its middle
    sample, which is the period covering most of it.
    """
    satellite = scenario.satellites[number]
    middles = np.arange(scenario.milliseconds) * SAMPLES_PER_MS + SAMPLES_PER_MS // 2
    mid_period, _ = _code_periods(satellite, middles.astype(np.float64))
    return (_data_signs(scenario, number, satellite, mid_period) < 0).astype(np.uint8)


def clean_signal(scenario):
    """Noise-free complex baseband of every satellite, before the front end."""
    samples = np.arange(scenario.milliseconds * SAMPLES_PER_MS, dtype=np.float64)
    total = np.zeros(samples.size, dtype=np.complex128)
    for number, satellite in enumerate(scenario.satellites):
        chips = random_code(scenario.code_set, satellite.code)
        period, chip = _code_periods(satellite, samples)
        data = _data_signs(scenario, number, satellite, period)
        carrier = np.exp(1j * (2.0 * np.pi * satellite.doppler_hz / SAMPLE_RATE_HZ * samples
                               + satellite.carrier_phase))
        total += satellite.amplitude(scenario.noise_sigma) * chips[chip] * data * carrier
    return total


def analog(scenario):
    """Signal plus thermal noise, before quantization."""
    rng = rng_of(f"{scenario.seed}/noise")
    size = scenario.milliseconds * SAMPLES_PER_MS
    noise = rng.normal(0.0, scenario.noise_sigma, (2, size))
    return clean_signal(scenario) + noise[0] + 1j * noise[1]


def quantize(values, threshold):
    """2-bit sign and magnitude codes of one component (00 +1, 01 +3, 10 -1, 11 -3)."""
    negative = values < 0
    large = np.abs(values) >= threshold
    return (negative.astype(np.uint8) << 1) | large.astype(np.uint8)


def code_value(codes):
    codes = np.asarray(codes)
    magnitude = np.where(codes & 1, 3, 1)
    return np.where(codes & 2, -magnitude, magnitude).astype(np.int8)


@dataclass
class Snapshot:
    scenario: Scenario
    i_codes: np.ndarray
    q_codes: np.ndarray

    @property
    def samples(self):
        """Quantized samples as complex integers (I + jQ, values 1 and 3)."""
        return code_value(self.i_codes) + 1j * code_value(self.q_codes)

    def beats(self):
        """16-bit beats: sample k of a beat in bits 4k+3 to 4k, I in the low pair."""
        lanes = (self.i_codes.astype(np.uint16) | (self.q_codes.astype(np.uint16) << 2))
        lanes = lanes.reshape(-1, SAMPLES_PER_BEAT)
        shifts = np.arange(SAMPLES_PER_BEAT, dtype=np.uint16) * 4
        return np.bitwise_or.reduce(lanes << shifts, axis=1).astype(np.uint16)

    def stream(self, lead_beats=0, lead_value=0):
        """(tdata, tuser) pairs with the mark on the first beat of every millisecond.

        Lead beats come before the first mark, and capture discards them.
        """
        for _ in range(lead_beats):
            yield lead_value, 0
        for index, beat in enumerate(self.beats()):
            yield int(beat), int(index % BEATS_PER_MS == 0)


def snapshot(scenario):
    values = analog(scenario)
    threshold = scenario.threshold_sigma * scenario.noise_sigma
    return Snapshot(scenario, quantize(values.real, threshold), quantize(values.imag, threshold))


# CODE IMAGES


def code_image(chips, sign_bits=(), base_epoch=0):
    """The 19 words of a code load: base epoch, 128 sign bits and 1,023 chip bits."""
    signs = np.zeros(SIGN_EPOCHS, dtype=np.uint8)
    signs[:len(sign_bits)] = np.asarray(sign_bits, dtype=np.uint8)[:SIGN_EPOCHS]
    bits = np.zeros(16 * 64, dtype=np.uint8)
    bits[:CHIPS] = chip_bits(chips)
    words = [base_epoch & 0xFFFF, _pack(signs[:64]), _pack(signs[64:])]
    words += [_pack(bits[64 * j:64 * j + 64]) for j in range(16)]
    return words


def _pack(bits):
    return sum(int(bit) << position for position, bit in enumerate(bits))


def scenario_code_images(scenario):
    """Code index and image of each satellite, signs based at the snapshot's first epoch."""
    images = {}
    for number, satellite in enumerate(scenario.satellites):
        chips = random_code(scenario.code_set, satellite.code)
        images[satellite.code] = code_image(chips, epoch_signs(scenario, number),
                                            scenario.first_epoch)
    return images


# JOBS


def doppler_cells(estimate_hz, count, spacing_hz):
    """Cell Dopplers centred on an estimate, in increasing order."""
    return [estimate_hz + (k - (count - 1) / 2.0) * spacing_hz for k in range(count)]


@dataclass
class CellPlan:
    satellite: int             # index in the job
    cell: int                  # accumulator cell
    doppler_hz: float
    fcw: int
    drift: int


@dataclass
class JobPlan:
    epoch: int
    span: int
    blocks: int
    codes: list
    rates: list
    cells: list
    sign: bool = False
    threshold: int = 0

    def descriptor(self, job_id=0, result_address=0):
        return descriptor_words(
            self.epoch, self.span, self.blocks, list(zip(self.codes, self.rates)),
            [(c.satellite, c.cell, c.drift, c.fcw) for c in self.cells],
            sign=self.sign, threshold=self.threshold, job_id=job_id,
            result_address=result_address)


def plan_job(scenario, first_cell=0):
    """Descriptor plan for the scenario's job settings.

    Every satellite gets cells_per_satellite cells spaced spacing_per_span_hz / span
    apart around its Doppler, moved by estimate_error cell spacings to stand for an
    assistance error. The rate word follows the estimate, the drift and carrier
    words follow each cell.
    """
    job = scenario.job
    span = job["span_ms"]
    count = job.get("cells_per_satellite", 1)
    spacing = job.get("spacing_per_span_hz", 500.0) / span
    error = job.get("estimate_error", 0.0) * spacing
    codes, rates, cells = [], [], []
    cell = first_cell
    for number, satellite in enumerate(scenario.satellites):
        estimate = satellite.doppler_hz + error
        codes.append(satellite.code)
        rates.append(rate_word(estimate))
        for doppler in doppler_cells(estimate, count, spacing):
            cells.append(CellPlan(number, cell, doppler, fcw_word(doppler), drift_word(doppler)))
            cell += 1
    return JobPlan(epoch=scenario.first_epoch + job.get("first_ms", 0), span=span,
                   blocks=job["blocks"], codes=codes, rates=rates, cells=cells,
                   sign=bool(job.get("sign", False)), threshold=job.get("threshold", 0))


def nearest_cell(plan, number, doppler_hz):
    """Position in the job's cell list of the satellite's cell nearest a Doppler."""
    own = [(abs(c.doppler_hz - doppler_hz), k) for k, c in enumerate(plan.cells)
           if c.satellite == number]
    return min(own)[1]
