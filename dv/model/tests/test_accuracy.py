import pytest

import accuracy


def fake_totals(bler_of):
    """A measurer with BLER bler_of(snr) in every mode, out of 1000 trials."""
    def measure_points(points):
        return {point: [1000, dict.fromkeys(accuracy.MODES, round(1000 * bler_of(point[2]))), 2]
                for point in points}
    return measure_points


def test_last_widening_is_measured():
    grids = {(0, 40): [round(0.5 * i, 2) for i in range(10)]}
    totals = accuracy.measure_grids(grids, fake_totals(lambda snr: 0.5), 0.5)
    grid = grids[(0, 40)]
    assert len(grid) == 10 + 3 * accuracy.MAX_WIDENINGS
    assert grid == [round(0.5 * i, 2) for i in range(len(grid))]
    assert all((0, 40, snr) in totals for snr in grid)


def test_low_grid_widens_downwards():
    grids = {(0, 60): [round(0.5 * i, 2) for i in range(10)]}
    accuracy.measure_grids(grids, fake_totals(lambda snr: 0.0 if snr >= -2.0 else 0.5), 0.5)
    assert grids[(0, 60)] == [round(-3.0 + 0.5 * i, 2) for i in range(16)]


def test_grid_that_brackets_the_target_stays():
    grids = {(2, 60): [round(0.25 * i, 2) for i in range(10)]}
    totals = accuracy.measure_grids(grids, fake_totals(lambda snr: 0.1 if snr < 1.0 else 0.0), 0.25)
    assert len(grids[(2, 60)]) == 10 and len(totals) == 10


def test_missing_point_fails():
    grids = {(4, 40): [0.0, 0.5, 1.0]}
    measure_all = fake_totals(lambda snr: 0.1 if snr < 0.5 else 0.0)

    def measure_points(points):
        return {point: value for point, value in measure_all(points).items() if point[2] != 0.5}

    with pytest.raises(RuntimeError, match="AL16 A=40 0.50 dB"):
        accuracy.measure_grids(grids, measure_points, 0.5)
