"""Configurations of the operating range and the scenes behind them."""

import numpy as np

import budget
import echo
import fixed


def test_lowest_fnum():
    # From the band span: 2/16 at k = 4, 3/16 at k = 8 straight, 8/16 at k = 8 and 20 degrees
    assert budget.lowest_fnum(budget.ONE_ANGLE, 4.0) == 0.125
    assert budget.lowest_fnum(budget.EIGHT_ANGLES, 4.0) == 0.125
    assert budget.lowest_fnum(budget.ONE_ANGLE, 8.0) == 0.1875
    assert budget.lowest_fnum(budget.EIGHT_ANGLES, 8.0) == 0.5


def test_range_covers_the_operating_range():
    configs = budget.range_configs() + budget.large_configs()
    names = [c.name for c in configs]
    assert len(set(names)) == len(names)
    for scene in ("point", "speckle"):
        for k in (4.0, 8.0):
            mine = [c for c in configs if c.scene == scene and c.k == k]
            assert {c.angles for c in mine} == set(budget.ANGLE_SETS)
            fnums = {c.fnum for c in mine}
            assert {1.0, 1.5, 2.0, budget.FNUM_MAX} <= fnums
            assert min(fnums) == budget.lowest_fnum(budget.ONE_ANGLE, k)
            assert any(c.rows == fixed.MAX_ROWS for c in mine)
    window = budget.hann_window()
    for c in configs:
        desc = fixed.make_descriptor(c.thetas, c.k, c.fnum, window, first_row=c.first_row, row_count=c.rows)
        assert fixed.band_span_ok(desc), c.name
        assert c.first_row + c.rows <= fixed.MAX_ROWS


def test_angle_sets():
    degrees = {name: np.rad2deg(thetas) for name, thetas in budget.ANGLE_SETS.items()}
    assert np.allclose(degrees["a1p10"], [10.0]) and np.allclose(degrees["a1m20"], [-20.0])
    assert len(degrees["a32"]) == 32 and np.isclose(degrees["a32"].min(), -20.0)
    assert len(degrees["a8n"]) == 8 and np.isclose(degrees["a8n"].max(), 10.0)


def test_deepest_echo_ends_in_the_record():
    for k in (4.0, 8.0):
        for theta in (0.0, np.deg2rad(20.0)):
            z = echo.deepest(4096, theta, k, echo.NUM_ELEMENTS - 1)
            assert np.isclose(echo.last_arrival(z, theta, k), 4095.0)


def test_targets_to_the_record_end():
    x, z, _ = echo.point_targets(4096, bottom=4037.6)
    assert z.max() == 4037 and np.count_nonzero(z == 4037) == 3
    _, z, _ = echo.speckle(512, bottom=300.0)
    assert z.max() <= 300.0
