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
    configs = budget.range_configs() + budget.half_configs() + budget.large_configs()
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
        desc = fixed.make_descriptor(c.thetas, c.k, c.fnum, window, first_row=c.first_row, row_count=c.rows,
                                     pitch=c.pitch)
        assert fixed.band_span_ok(desc), c.name
        assert c.first_row + c.rows <= fixed.MAX_ROWS


def test_half_pitch_set():
    configs = budget.half_configs()
    assert len(configs) == 24
    assert all(c.pitch == fixed.HALF and c.rows == budget.ROWS and not c.first_row for c in configs)
    assert all(c.name.startswith(f"{c.scene}_k{c.k:g}_{c.angles}_half") for c in configs)
    assert {(c.scene, c.k, c.angles, c.fnum) for c in configs} == {
        (scene, k, angles, fnum) for scene in ("point", "speckle") for k in (4.0, 8.0)
        for angles in ("a1", "a1m20", "a8") for fnum in (1.0, 2.0)}
    names = {c.name for c in budget.range_configs() + budget.large_configs()}
    assert not names & {c.name for c in configs}


def test_widths_in_element_pitches():
    # The same spot, 2.0 pitches wide at -6 dB, sampled on both grids: at half pitch it
    # sits midway between elements, on an odd column
    rows = np.arange(64)
    pulse = np.cos(0.5 * np.pi * rows) * np.exp(-(((rows - 32) / 4.0) ** 2))

    def spot(position, centre):
        return pulse[:, None] * 0.5 ** ((position[None, :] - centre) ** 2)

    full = spot(np.arange(128.0), 64.0)
    half = spot(np.arange(256) / 2.0, 64.5)
    width_full = budget.lateral_widths(full, ([64.0], [32.0]), rows.size)[0]
    width_half = budget.lateral_widths(half, ([64.5], [32.0]), rows.size, pitch=fixed.HALF)[0]
    assert abs(width_full - 2.0) < 0.1
    assert abs(width_half - 2.0) < 0.03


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
