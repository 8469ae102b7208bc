import numpy as np
import pytest

from brq_model import Capture, Cell, ContextConfig, Descriptor, Engine, Satellite, words
from brq_model import snapshot

SEED_SCENE = 4242


def feed(capture, beats, marks):
    for tdata, tuser in zip(beats, marks):
        capture.beat(int(tdata), bool(tuser))


def marks_every_ms(count, first=0):
    marks = np.zeros(count, bool)
    marks[first::512] = True
    return marks


# CAPTURE

def test_capture_waits_for_mark_and_stamps():
    capture = Capture()
    capture.start(500, 0, 0)
    beats = np.arange(3 * 512 + 10) & 0xFFFF
    feed(capture, beats, marks_every_ms(len(beats), first=10))
    assert capture.stamps[500 % 128].word() == 500 | 3 << 16
    assert capture.stamps[501 % 128].word() == 501 | 3 << 16
    assert capture.ring[500 % 128, 0] == 10
    assert capture.slips == 0


def test_early_mark_ends_millisecond():
    capture = Capture()
    capture.start(7, 0, 0)
    marks = np.zeros(600, bool)
    marks[0] = marks[300] = True
    feed(capture, np.arange(600), marks)
    assert not capture.stamps[7].valid and not capture.stamps[7].written
    assert capture.epoch == 8 and capture.slips == 1
    assert capture.ring[8, 0] == 300 and capture.beat_index == 300


def test_late_mark_costs_two_slips():
    capture = Capture()
    capture.start(0, 0, 0)
    marks = np.zeros(1024, bool)
    marks[0] = marks[512 + 20] = True
    feed(capture, np.zeros(1024), marks)
    assert capture.stamps[0].valid
    assert not capture.stamps[1].valid
    assert capture.slips == 2 and capture.epoch == 2


def test_count_mode_stops():
    capture = Capture()
    capture.start(10, 1, 2)
    feed(capture, np.ones(4 * 512), marks_every_ms(4 * 512))
    assert capture.stamp_valid(10) and capture.stamp_valid(11)
    assert not capture.stamps[12].written
    assert "done" in capture.events and capture.state == Capture.STOPPED


def test_overflow_at_pinned_millisecond():
    engine = Engine()
    engine.contexts[0] = ContextConfig(0, 4, 2, 2)
    engine.capture.start(0, 0, 0)
    feed(engine.capture, np.ones(4 * 512), marks_every_ms(4 * 512))
    engine.pins[0] = True
    engine.capture.start(128, 0, 0)
    feed(engine.capture, np.ones(5 * 512), marks_every_ms(5 * 512))
    assert engine.capture.state == Capture.OVERFLOW
    assert engine.capture.dropped == 3 * 512
    assert engine.capture.stamps[0].epoch == 128 and engine.capture.stamp_valid(129)
    assert engine.capture.stamp_valid(2) and engine.capture.stamp_valid(3)


# VALIDATION

def loaded_engine(ms=8, first_epoch=100):
    engine = Engine()
    engine.contexts[1] = ContextConfig(region_first=4, region_count=8,
                                       window_start=first_epoch, window_len=ms)
    engine.capture.start(first_epoch, 0, 0)
    feed(engine.capture, np.zeros(ms * 512), marks_every_ms(ms * 512))
    chips = np.zeros(1023, np.int64)
    engine.codes.load(3, words.code_image_words(chips, sign_base=90))
    engine.codes.load(4, words.code_image_words(chips, sign_base=0))
    return engine


def base_descriptor(**changes):
    fields = dict(epoch=100, span=2, nc=2, sats=[Satellite(3)], cells=[Cell(0, 5), Cell(0, 6)])
    fields.update(changes)
    return Descriptor(**fields)


@pytest.mark.parametrize("changes, cause", [
    (dict(), words.NONE),
    (dict(span=0), words.COUNT),
    (dict(span=21), words.COUNT),
    (dict(nc=0), words.COUNT),
    (dict(span=20, nc=7), words.COUNT),
    (dict(cd=True), words.CD),
    (dict(cells=[Cell(1, 5)]), words.ORDER),
    (dict(sats=[Satellite(3), Satellite(4)], cells=[Cell(1, 5), Cell(0, 6)]), words.ORDER),
    (dict(sats=[Satellite(3), Satellite(4)], cells=[Cell(0, 5), Cell(0, 6)]), words.ORDER),
    (dict(cells=[Cell(0, 5), Cell(0, 5)]), words.ORDER),
    (dict(sats=[Satellite(3), Satellite(3)], cells=[Cell(0, 5), Cell(1, 6)]), words.ORDER),
    (dict(cells=[Cell(0, 5), Cell(0, 12)]), words.REGION),
    (dict(epoch=101, nc=4), words.WINDOW),
    (dict(epoch=99), words.WINDOW),
    (dict(sats=[Satellite(7)]), words.CODE),
    (dict(sats=[Satellite(3, 0x75555555)]), words.COUNT),
    (dict(sats=[Satellite(3, 0x75555556)]), words.NONE),
    (dict(sats=[Satellite(3, 0x8AAAAAAA)]), words.NONE),
    (dict(sats=[Satellite(3, 0x8AAAAAAB)]), words.COUNT),
    (dict(sats=[Satellite(3), Satellite(4, 0x8AAAAAAB)], cells=[Cell(0, 5), Cell(1, 6)]),
     words.COUNT),
    (dict(sats=[Satellite(3, 0x75555555)], cells=[Cell(1, 5)]), words.COUNT),
    (dict(sign=True), words.NONE),
    (dict(sign=True, sats=[Satellite(4)]), words.NONE),
    (dict(sign=True, sats=[Satellite(4)], epoch=104, nc=2), words.NONE),
])
def test_validation_causes(changes, cause):
    engine = loaded_engine()
    desc = base_descriptor(**changes)
    assert engine.outcome(1, desc.words(), 0)[0][0] >> 36 & 0xF == cause


def test_validation_order_first_failure_wins():
    engine = loaded_engine()
    desc = base_descriptor(span=0, cells=[Cell(0, 30)], cd=True)
    assert engine.outcome(1, desc.words(), 0)[0][0] >> 36 & 0xF == words.COUNT
    desc = base_descriptor(cd=True, cells=[Cell(1, 30)])
    assert engine.outcome(1, desc.words(), 0)[0][0] >> 36 & 0xF == words.CD
    desc = base_descriptor(cells=[Cell(0, 30)], epoch=5)
    assert engine.outcome(1, desc.words(), 0)[0][0] >> 36 & 0xF == words.REGION


def test_capture_and_sign_causes():
    engine = loaded_engine(ms=8)
    engine.contexts[1].window_len = 16
    desc = base_descriptor(epoch=106, nc=2)
    assert engine.outcome(1, desc.words(), 0)[0][0] >> 36 & 0xF == words.CAPTURE
    engine.codes.load(3, words.code_image_words(np.zeros(1023, np.int64), sign_base=101))
    desc = base_descriptor(sign=True)
    assert engine.outcome(1, desc.words(), 0)[0][0] >> 36 & 0xF == words.SIGN


def test_window_wraps_epoch_space():
    config = ContextConfig(window_start=0xFFFE, window_len=4)
    from brq_model.engine import epoch_in_window
    assert epoch_in_window(0xFFFF, 0xFFFE, 4) and epoch_in_window(1, 0xFFFE, 4)
    assert not epoch_in_window(2, config.window_start, config.window_len)


# JOBS

def scene(seed, ms, signals, first_epoch, cells_in_window=True):
    rng = np.random.default_rng(seed)
    engine = Engine()
    engine.contexts[0] = ContextConfig(0, 32, first_epoch, ms)
    beats = snapshot.make_beats(rng, ms, signals(rng))
    engine.capture.start(first_epoch, 0, 0)
    feed(engine.capture, beats, marks_every_ms(len(beats)))
    return engine


def test_job_finds_delay_and_doppler():
    rng = np.random.default_rng(SEED_SCENE)
    chips = snapshot.random_code(rng)
    doppler = int(2000 / 2.048e6 * 2**32)
    spacing = int(250 / 2.048e6 * 2**32)
    engine = scene(SEED_SCENE, 8, lambda r: [snapshot.Signal(chips, 1234.0, doppler, 0.25)], 60)
    engine.codes.load(9, words.code_image_words(chips))
    cells = [Cell(0, c, doppler + (c - 2) * spacing) for c in range(5)]
    desc = Descriptor(epoch=60, span=2, nc=4, sats=[Satellite(9)], cells=cells, threshold=64)
    record, result_words, result = engine.outcome(0, desc.words(), 3)
    fields = words.decode_record(record)
    assert fields["status"] == words.DONE and fields["index"] == 3
    best = words.decode_peak(result_words[0:2])
    assert best["valid"] and best["detected"] and best["ordinal"] == 2
    assert abs(best["phase"] / 64 - 1234.0) < 0.5
    assert abs(best["doppler"]) < 20
    assert len(result_words) == 8


def test_job_sign_wipe_off_restores_coherence():
    rng = np.random.default_rng(SEED_SCENE + 1)
    chips = snapshot.random_code(rng)
    flips = {m: (m * 7 + 3) % 2 for m in range(8)}
    engine = scene(SEED_SCENE + 1, 8,
                   lambda r: [snapshot.Signal(chips, 77.0, 0, 0.2, signs=flips)], 200)
    bits = [flips.get(i - 4, 0) for i in range(128)]
    engine.codes.load(2, words.code_image_words(chips, sign_base=196, sign_bits=bits))
    values = []
    for sign in (False, True):
        desc = Descriptor(epoch=200, span=4, nc=2, sats=[Satellite(2)],
                          cells=[Cell(0, 1)], sign=sign)
        _, result_words, result = engine.outcome(0, desc.words(), 0)
        values.append(result.grids[0][77] / (result.grids[0].mean() + 1))
    assert values[1] > 2 * values[0]


def test_drift_slide_moves_peak_across_wrap():
    rng = np.random.default_rng(SEED_SCENE + 2)
    chips = snapshot.random_code(rng)
    engine = scene(SEED_SCENE + 2, 4, lambda r: [snapshot.Signal(chips, 1.0, 0, 0.5)], 0)
    engine.codes.load(0, words.code_image_words(chips))
    desc = Descriptor(epoch=0, span=1, nc=4, sats=[Satellite(0)],
                      cells=[Cell(0, 0, 0, drift=3 << 12)])
    _, _, result = engine.outcome(0, desc.words(), 0)
    trace = run_trace(engine, desc)
    assert [b.slide for b in trace] == [0, 3, 6, 9]
    assert result.grids[0][1] > 0


def run_trace(engine, desc):
    from brq_model import run_job
    return run_job(desc, engine.capture.samples, engine.codes.entries, keep_trace=True).blocks


def test_one_block_runs_quickly():
    import time
    rng = np.random.default_rng(SEED_SCENE + 3)
    chips = snapshot.random_code(rng)
    engine = scene(SEED_SCENE + 3, 20, lambda r: [snapshot.Signal(chips, 5.0, 0, 0.1)], 0)
    engine.codes.load(0, words.code_image_words(chips))
    desc = Descriptor(epoch=0, span=20, nc=1, sats=[Satellite(0)], cells=[Cell(0, 0)])
    start = time.perf_counter()
    engine.outcome(0, desc.words(), 0)
    assert time.perf_counter() - start < 1.0


def test_descriptor_round_trip():
    desc = Descriptor(epoch=0xFFF0, span=20, nc=6, sats=[Satellite(31, 0x7FE12345), Satellite(2)],
                      cells=[Cell(0, 31, -123456, -5), Cell(1, 0, 99, 32767)],
                      jobid=0xDEADBEEF, resaddr=0x80001230, sign=True, threshold=200)
    back = Descriptor.from_words(desc.words())
    assert back.words() == desc.words()
    assert back.cells[0].fcw == -123456 and back.cells[0].drift == -5
