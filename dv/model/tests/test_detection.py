import numpy as np

from brq_model import detect


def grid_with(peaks, floor=10):
    grid = np.full(2048, floor, np.int64)
    for index, value in peaks.items():
        grid[index % 2048] = value
    return grid


def test_mean_rounds_down():
    grid = np.zeros(2048, np.int64)
    grid[0] = 4095
    assert detect.cell_mean(grid) == 1
    assert detect.cell_mean(grid_with({}, 7)) == 7


def test_code_peak_rule_on_plateaus_and_wrap():
    grid = grid_with({0: 50, 2047: 40, 100: 30, 101: 30, 500: 20, 501: 21})
    peaks = set(detect.code_peaks(grid))
    assert 0 in peaks and 2047 not in peaks
    assert 100 in peaks and 101 not in peaks
    assert 501 in peaks and 500 not in peaks


def test_kept_four_ties_to_lower_index():
    grid = grid_with({10: 90, 20: 90, 30: 80, 40: 95, 50: 80, 60: 70})
    assert detect.kept_peaks(grid) == [40, 10, 20, 30]


def test_interpolation_against_parabola_vertex():
    rng = np.random.default_rng(64)
    for _ in range(200):
        offset = rng.uniform(-0.49, 0.49)
        curvature = rng.uniform(50, 5000)
        a, b, c = (int(round(1e6 - curvature * (x - offset) ** 2)) for x in (-1, 0, 1))
        if not (b > a and b >= c):
            continue
        vertex = 0.5 * (c - a) / (2 * b - a - c)
        assert abs(detect.interpolate(a, b, c) - 64 * vertex) <= 0.5 + 1e-9


def test_interpolation_limits():
    assert detect.interpolate(99, 100, 100) == 32
    assert detect.interpolate(100, 101, 100) == 0
    assert detect.interpolate(100, 101, 0) == -31
    assert detect.interpolate(5, 10, 5) == 0


def test_doppler_candidates_and_refinement():
    low = grid_with({300: 500, 900: 100})
    mid = grid_with({300: 800, 900: 90, 1500: 60})
    high = grid_with({300: 800, 900: 95, 1500: 70})
    peaks = detect.detect_satellite([low, mid, high], first_ordinal=2, threshold=16 * 8)
    assert [(p.ordinal, p.phase >> 6) for p in peaks] == [(3, 300), (2, 900), (4, 900), (4, 1500)]
    first = peaks[0]
    assert not first.edge and first.doppler == detect.interpolate(500, 800, 800)
    assert all(p.edge and p.doppler == 0 for p in peaks[1:])
    assert not peaks[3].detected
    assert first.detected and first.mean == detect.cell_mean(mid)


def test_candidate_rank_ties_to_lower_ordinal_then_index():
    grids = [grid_with({100: 300, 50: 300}), grid_with({100: 10, 200: 300})]
    peaks = detect.detect_satellite(grids, 0, 0)
    assert [(p.ordinal, p.phase >> 6) for p in peaks[:3]] == [(0, 50), (0, 100), (1, 200)]
