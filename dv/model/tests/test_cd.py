import dataclasses
import math

import numpy as np
import pytest

import brq_cd_float as reference
import brq_cd_scene as scenes
from brq_model import cd, words
from brq_model.engine import validate
from brq_model.job import run_job
from brq_model.words import Cell, Descriptor, Satellite
from test_engine import loaded_engine

MASK32 = (1 << 32) - 1


def random_geometry(rng, k):
    return [cd.Geometry(tauref=int(rng.integers(0, 1 << 24)), hn=int(rng.integers(-32768, 32768)),
                        he=int(rng.integers(-32768, 32768)), wgt=int(rng.integers(0, 256)))
            for _ in range(k)]


def scalar_metric(grids, geometry, theta, rho, bias):
    """One candidate's metric straight from the formulas, one satellite at a time."""
    total = 0
    for grid, geo in zip(grids, geometry):
        mu = int(np.sum(grid)) >> 11
        if mu == 0:
            continue
        e = mu.bit_length()
        recip = ((1 << (e + 15)) - 1) // mu
        w = (geo.wgt * recip + 128) >> 8
        proj = (geo.hn * int(cd.COS[theta]) + geo.he * int(cd.SIN[theta]) + 128) >> 8
        phase = ((geo.tauref << 8) + rho * proj + (bias << 18)) & MASK32
        i, f = phase >> 21, (phase >> 13) & 0xFF
        low, high = int(grid[i]), int(grid[(i + 1) % 2048])
        value = low + ((f * (high - low) + 128) >> 8)
        s = e + 7
        total += min((value * w + (1 << (s - 1))) >> s, 65535)
    return total


# TABLES AND PHASES

def test_sine_table_and_projection_width():
    assert cd.SIN[0] == 0 and cd.SIN[256] == 32767 and cd.SIN[768] == -32767
    assert all(cd.COS[t] == cd.SIN[(t + 256) % 1024] for t in range(1024))
    assert cd.SIN[1] == round(32767 * math.sin(2 * math.pi / 1024))
    extreme = cd.projection(-32768, -32768, np.arange(1024))
    assert extreme.min() >= -(1 << 23) and extreme.max() < (1 << 23)


def test_stepping_equals_closed_form():
    rng = np.random.default_rng(11)
    for geo in random_geometry(rng, 40):
        theta = int(rng.integers(0, 1024))
        proj = int(cd.projection(geo.hn, geo.he, theta))
        rstep, bstep = int(rng.integers(0, 65536)), int(rng.integers(1, 8))
        stepped = cd.stepped_taus(geo.tauref << 8, rstep * proj, bstep << 21, 64, 32)
        rho = np.arange(64)[:, None] * rstep
        bias = 8 * bstep * np.arange(32)[None, :]
        assert np.array_equal(stepped, cd.tau(geo.tauref, proj, rho, bias))

        rho0, bias0 = int(rng.integers(-500, 500)), int(rng.integers(-2000, 2000))
        frstep, fbstep = int(rng.integers(0, 65536)), int(rng.integers(1, 57))
        start = (geo.tauref << 8) + (rho0 - 7 * frstep) * proj + ((bias0 - 7 * fbstep) << 18)
        stepped = cd.stepped_taus(start, frstep * proj, fbstep << 18, 15, 15)
        rho = rho0 + frstep * np.arange(-7, 8)[:, None]
        bias = bias0 + fbstep * np.arange(-7, 8)[None, :]
        assert np.array_equal(stepped, cd.tau(geo.tauref, proj, rho, bias))


def test_interpolated_read_lies_between_values_and_wraps():
    rng = np.random.default_rng(12)
    grid = rng.integers(0, 1 << 24, 2048)
    taus = rng.integers(0, 1 << 32, 5000, dtype=np.int64)
    taus[:256] = (2047 << 21) + (np.arange(256) << 13)
    values = cd.interpolate(grid, taus)
    low = grid[taus >> 21]
    high = grid[((taus >> 21) + 1) % 2048]
    assert np.all(values >= np.minimum(low, high)) and np.all(values <= np.maximum(low, high))
    exact = low + (((taus >> 13) & 0xFF) * (high - low)) / 256.0
    assert np.all(np.abs(values - exact) <= 0.5)
    assert cd.interpolate(grid, np.array([2047 << 21]))[0] == grid[2047]


def test_reciprocal_weight_and_contribution():
    for mu in list(range(1, 5000)) + [(1 << 24) - 1, 1 << 23, (1 << 23) - 1, 65535, 65536]:
        recip, e = cd.reciprocal(mu)
        assert 32767 <= recip <= 65535
        assert recip == ((1 << (e + 15)) - 1) // mu
        w, _ = cd.weight(255, mu)
        assert w < (1 << 16)
    assert cd.weight(16, 0) == (0, 0)
    w, e = cd.weight(16, 1000)
    gi = np.array([0, 1000, 5000, (1 << 24) - 1])
    c = cd.contribution(gi, w, e)
    assert list(c[:3]) == [0, 16, 80] and c[3] == 65535


# CANDIDATE LISTS

def test_insertion_keeps_scan_order_among_equals():
    rng = np.random.default_rng(13)
    for top in range(1, 9):
        metrics = rng.integers(0, 6, 200)
        ranking = []
        for index, metric in enumerate(metrics):
            cd.insert(ranking, cd.Candidate(int(metric), 0, index, 0), top)
        expected = sorted(range(200), key=lambda index: (-metrics[index], index))[:top]
        assert [c.rho for c in ranking] == expected


def test_coarse_and_fine_scan_against_scalar_loop():
    rng = np.random.default_rng(14)
    k = 3
    grids = [rng.integers(0, 4000, 2048) for _ in range(k)]
    grids[2][:] = rng.integers(0, 3, 2048)
    geometry = random_geometry(rng, k)
    geometry[1].wgt = 0
    params = cd.CdParams(ntop=5, thlog=2, nrho=3, rstep=700, bstep=3, nbias=4,
                         frstep=300, frn=1, ftstep=100, ftn=1, fbstep=5, fbn=2)
    result = cd.run_cd(grids, [g.word() for g in geometry], params)

    ranking = []
    for m in range(params.nth):
        for n in range(params.nrho):
            for j in range(params.nbias):
                theta, rho, bias = m << 8, n * params.rstep, 8 * j * params.bstep
                metric = scalar_metric(grids, geometry, theta, rho, bias)
                cd.insert(ranking, cd.Candidate(metric, theta, rho, bias), params.ntop)
    assert result.coarse == ranking

    centre, fine = ranking[0], []
    for v in range(-params.ftn, params.ftn + 1):
        for u in range(-params.frn, params.frn + 1):
            for w in range(-params.fbn, params.fbn + 1):
                theta = (centre.theta + v * params.ftstep) % 1024
                rho, bias = centre.rho + u * params.frstep, centre.bias + w * params.fbstep
                metric = scalar_metric(grids, geometry, theta, rho, bias)
                if rho >= 0:
                    cd.insert(fine, cd.Candidate(metric, theta, rho, bias), params.ntop)
    assert result.fine == fine


def test_fine_grid_at_rho_zero_wraps_bearing_and_skips_negative_rho():
    rng = np.random.default_rng(15)
    grids = [rng.integers(0, 100, 2048) for _ in range(2)]
    geometry = random_geometry(rng, 2)
    for grid, geo in zip(grids, geometry):
        grid[(geo.tauref >> 13) % 2048] = 1 << 20
    params = cd.CdParams(ntop=8, thlog=3, nrho=4, rstep=2000, bstep=1, nbias=2,
                         frstep=1, frn=3, ftstep=40, ftn=2, fbstep=8, fbn=1)
    result = cd.run_cd(grids, [g.word() for g in geometry], params)
    best = result.coarse[0]
    assert (best.theta, best.rho, best.bias) == (0, 0, 0)
    assert sum(c.metric == best.metric and c.rho == 0 for c in result.coarse) >= 1
    assert all(c.rho >= 0 for c in result.fine)
    thetas, _, _ = cd.fine_grid(params, best)
    assert list(thetas) == [944, 984, 0, 40, 80]
    assert any(c.theta in (944, 984) for c in result.fine)
    centre = [c for c in result.fine if (c.theta, c.rho, c.bias) == (0, 0, 0)]
    assert centre and centre[0].metric == best.metric


# RESULT WORDS

def test_result_words_layout():
    scene = scenes.drawn_scene("layout", 5, 5)
    params = dataclasses.replace(scene.params, ntop=3)
    result = cd.run_cd(scene.grids, scene.geometry, params)
    assert len(result.words) == 32 + 5
    for base, ranking in ((0, result.fine), (16, result.coarse)):
        for rank in range(8):
            word0, word1 = result.words[base + 2 * rank:base + 2 * rank + 2]
            if rank >= 3:
                assert word0 == 0 and word1 == 0
                continue
            entry = ranking[rank]
            assert word0 >> 63 == 1 and word0 & 0xFFFFF == entry.metric
            assert (word0 >> 20) & 0x3FF == entry.theta
            assert words.signed((word0 >> 32) & 0xFFFFFF, 24) == entry.rho
            assert words.signed(word1 & 0xFFFF, 16) == entry.bias
    geometry = [cd.Geometry.from_word(w) for w in scene.geometry]
    best = result.fine[0]
    contribs = 0
    for word, phase, grid, sat in zip(result.words[32:], cd.candidate_taus(geometry, best),
                                      scene.grids, cd.prepare(scene.grids, geometry)):
        value = int(cd.interpolate(grid, np.array([phase]))[0])
        assert word & 0x7FFFF == phase >> 13 and word >> 40 == value
        contribs += (word >> 20) & 0xFFFF
    assert contribs == best.metric


def test_wrap_scene_best_phase_wraps():
    scene = scenes.wrap_scene()
    result = cd.run_cd(scene.grids, scene.geometry, scene.params)
    geometry = [cd.Geometry.from_word(w) for w in scene.geometry]
    best = result.fine[0]
    unwrapped = [(g.tauref << 8) + best.rho * int(cd.projection(g.hn, g.he, best.theta))
                 + (best.bias << 18) for g in geometry]
    assert any(value > MASK32 or value < 0 for value in unwrapped)
    assert max(scenes.phase_errors(scene, cd.candidate_taus(geometry, best))) < 1.5
    assert (result.words[32] & 0x7FFFF) >> 8 < 8


# VALIDATION

def cd_descriptor(k=2, params=None, **changes):
    params = params or cd.CdParams(ntop=4, thlog=3, nrho=8, rstep=10, bstep=7, nbias=16,
                                   fbstep=56)
    fields = dict(epoch=100, span=2, nc=2, sats=[Satellite(3 + n) for n in range(k)],
                  cells=[Cell(n, 5 + n) for n in range(k)], cd=True, cd_words=params.words())
    fields.update(changes)
    return Descriptor(**fields)


def with_params(**changes):
    base = cd.CdParams(ntop=4, thlog=3, nrho=8, rstep=10, bstep=7, nbias=16, fbstep=56)
    return dataclasses.replace(base, **changes)


@pytest.mark.parametrize("desc, cd_build, cause", [
    (cd_descriptor(), True, words.NONE),
    (cd_descriptor(), False, words.CD),
    (cd_descriptor(k=1), True, words.COUNT),
    (cd_descriptor(k=1), False, words.CD),
    (cd_descriptor(params=with_params(ntop=0)), True, words.COUNT),
    (cd_descriptor(params=with_params(ntop=9)), True, words.COUNT),
    (cd_descriptor(params=with_params(thlog=9)), True, words.COUNT),
    (cd_descriptor(params=with_params(thlog=8, nrho=1, nbias=2)), True, words.NONE),
    (cd_descriptor(params=with_params(nrho=0)), True, words.COUNT),
    (cd_descriptor(params=with_params(nrho=65)), True, words.COUNT),
    (cd_descriptor(params=with_params(bstep=0)), True, words.COUNT),
    (cd_descriptor(params=with_params(bstep=8)), True, words.COUNT),
    (cd_descriptor(params=with_params(nbias=15)), True, words.COUNT),
    (cd_descriptor(params=with_params(nbias=0)), True, words.COUNT),
    (cd_descriptor(params=with_params(nbias=256)), True, words.NONE),
    (cd_descriptor(params=with_params(nbias=258)), True, words.COUNT),
    (cd_descriptor(params=with_params(fbstep=0)), True, words.COUNT),
    (cd_descriptor(params=with_params(fbstep=57)), True, words.COUNT),
    (cd_descriptor(params=with_params(thlog=6, nrho=64, nbias=256)), True, words.NONE),
    (cd_descriptor(params=with_params(thlog=7, nrho=64, nbias=256)), True, words.COUNT),
    (cd_descriptor(cells=[Cell(0, 5), Cell(1, 7)]), True, words.ORDER),
    (cd_descriptor(cells=[Cell(0, 5), Cell(1, 6), Cell(1, 7)]), True, words.ORDER),
    (cd_descriptor(cells=[Cell(0, 6), Cell(1, 5)]), True, words.ORDER),
    (cd_descriptor(k=1, span=0), True, words.COUNT),
])
def test_validation_causes(desc, cd_build, cause):
    engine = loaded_engine()
    engine.codes.load(5, words.code_image_words(np.zeros(1023, np.int64)))
    decoded = Descriptor.from_words(desc.words())
    got = validate(decoded, engine.contexts[1], engine.capture, engine.codes, cd_build)
    assert got == cause


def test_scan_length_limit_edge():
    params = with_params(thlog=5, nrho=64, nbias=256)
    assert cd.scan_cycles(params, 16) > cd.SCAN_MAX >= cd.scan_cycles(params, 8)
    assert not cd.count_ok(params, 16) and cd.count_ok(params, 8)


# SCAN LENGTH AND RATE

def counted_cycles(params, k):
    """Budget cycles from the scan schedule, pair by pair."""
    q = -(-k // 4)
    cycles = 0
    for _ in range(params.nth):
        bearing = sum(q for _ in range(params.nrho) for _ in range(0, params.nbias, 2))
        cycles += max(bearing, 32)
    cycles += 64
    for _ in range(2 * params.ftn + 1):
        bearing = sum(q for _ in range(2 * params.frn + 1)
                      for _ in range(0, 2 * params.fbn + 1, 2))
        cycles += max(bearing, 32)
    return cycles


RATE_GRID = cd.CdParams(ntop=8, thlog=6, nrho=16, rstep=16, bstep=7, nbias=64,
                        frstep=4, frn=3, ftstep=4, ftn=3, fbstep=2, fbn=3)
TOP_RATE_GRID = cd.CdParams(ntop=8, thlog=4, nrho=16, rstep=8, bstep=7, nbias=64,
                            frstep=2, frn=1, ftstep=16, ftn=1, fbstep=8, fbn=1)
TOP_RATE_SLOTS = {2: 21, 5: 40, 9: 60, 16: 80}


@pytest.mark.parametrize("k", [2, 5, 9, 16])
def test_scan_slots_and_rate(k):
    assert cd.scan_slots(TOP_RATE_GRID, k) == TOP_RATE_SLOTS[k]
    for grid in (RATE_GRID, dataclasses.replace(scenes.SCENE_GRID, bstep=7), TOP_RATE_GRID):
        cycles = counted_cycles(grid, k)
        assert cd.scan_cycles(grid, k) == cycles
        assert cd.scan_slots(grid, k) == math.ceil(cycles / 416)
        coarse_rate = k * cd.coarse_count(grid) / (cycles - 64 - (2 * grid.ftn + 1) * max(
            (2 * grid.frn + 1) * (grid.fbn + 1) * -(-k // 4), 32))
        assert coarse_rate == 2 * k / -(-k // 4)
        per_slot_cycle = cd.evaluations(grid, k) / (cd.scan_slots(grid, k) * 512)
        print(f"K = {k:2d}, {1 << grid.thlog} x {grid.nrho} x {grid.nbias} coarse: "
              f"C = {cycles}, {cd.scan_slots(grid, k)} scan slots, "
              f"{cd.evaluations(grid, k) / cycles:.2f} evaluations per budget cycle, "
              f"{per_slot_cycle:.2f} per slot cycle")
        assert per_slot_cycle >= 3.0


# AGAINST THE FLOAT SEARCH

def agreement_scenes():
    out = []
    for n in range(28):
        k = 2 + n % 15
        strong = min(k, n % 5)
        out.append(scenes.drawn_scene(f"agree-{n:02d}", k, strong, snr_weak=(0.6, 0.9, 1.2)[n % 3]))
    out.append(scenes.wrap_scene())
    out += [scenes.snapshot_scene(f"snapshot-{n}", k, strong, cn0_weak=31.0)
            for n, (k, strong) in enumerate([(5, 2), (8, 3), (12, 0)])]
    return out


def float_check(scene):
    result = cd.run_cd(scene.grids, scene.geometry, scene.params)
    sats = [reference.Satellite.from_word(w, g) for w, g in zip(scene.geometry, scene.grids)]
    grid = reference.Grid.from_words(*scene.params.words())
    (float_coarse, _), (float_best, _) = reference.search(sats, grid)
    check = {}
    for stage, model, other in (("coarse", result.coarse[0], float_coarse),
                                ("fine", result.fine[0], float_best)):
        ours = (model.theta, model.rho, model.bias)
        gap = float(reference.metric(sats, *other)) - float(reference.metric(sats, *ours))
        bound = reference.rounding_bound(sats, ours) + reference.rounding_bound(sats, other)
        check[stage] = (ours, other, gap, bound)
    agreed = reference.agrees(sats, grid, check["fine"][0], float_best)
    return agreed, check


def test_model_against_float_search():
    agreements, scenes_run = 0, 0
    for scene in agreement_scenes():
        agreed, check = float_check(scene)
        scenes_run += 1
        agreements += agreed
        ours, other, gap, bound = check["coarse"]
        assert gap < bound, f"{scene.name} coarse"
        if ours == other:
            ours, other, gap, bound = check["fine"]
            assert gap < bound, f"{scene.name} fine"
        if not agreed:
            print(f"{scene.name}: coarse best model {check['coarse'][0]} float {check['coarse'][1]}, "
                  f"fine best model {check['fine'][0]} float {check['fine'][1]}, float metric gap "
                  f"{check['fine'][2]:.1f} against bound {check['fine'][3]:.1f}")
    print(f"agreement with the float search: {agreements} of {scenes_run} scenes")


def test_truth_found_where_single_detection_fails():
    cases = ([scenes.drawn_scene(f"weak16-{n}", 16, 0, snr_weak=1.2) for n in range(3)]
             + [scenes.drawn_scene(f"weak12-{n}", 12, 0, snr_weak=1.2) for n in range(2)]
             + [scenes.drawn_scene(f"mixed9-{n}", 9, 3, snr_weak=1.4, weights=[2] * 3 + [16] * 6)
                for n in range(2)])
    missed_alone = 0
    for scene in cases:
        result = cd.run_cd(scene.grids, scene.geometry, scene.params)
        geometry = [cd.Geometry.from_word(w) for w in scene.geometry]
        errors = scenes.phase_errors(scene, cd.candidate_taus(geometry, result.fine[0]))
        alone = [scenes.single_detection_found(g, p)
                 for g, p, strong in zip(scene.grids, scene.phases, scene.strong) if not strong]
        missed_alone += alone.count(False)
        assert alone.count(False) >= len(alone) // 2, scene.name
        assert max(errors) < 1.5, scene.name
    print(f"weak satellites missed by single-satellite detection: {missed_alone}")


# JOB FLOW

def test_cd_job_result_follows_peaks():
    scene = scenes.snapshot_scene("job-flow", 4, 2)
    desc = scene.extra["descriptor"]
    decoded = Descriptor.from_words(desc.words())
    assert decoded.cd and decoded.cd_words == scene.params.words()
    result = run_job(decoded, scene.extra["read_span"], scene.extra["codes"],
                     geometry=scene.geometry)
    direct = cd.run_cd(result.grids, scene.geometry, scene.params)
    assert len(result.result_words) == 4 * 8 + 32 + 4
    assert result.result_words[:32] == words.result_block_words(result.peaks)
    assert result.result_words[32:] == direct.words
    assert direct.fine[0].metric >= direct.coarse[0].metric
    plain = run_job(decoded, scene.extra["read_span"], scene.extra["codes"])
    assert plain.result_words == result.result_words[:32] and plain.collective is None
