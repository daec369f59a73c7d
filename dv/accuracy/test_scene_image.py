"""The NumPy integer model and the C++ reference model agree bit for bit on the accuracy scenes."""

import re
import subprocess

import numpy as np
import pytest

import budget
import coefgen
import echo
import fixed
import rtl_image

ROWS = budget.ROWS


@pytest.fixture(scope="module")
def driver(tmp_path_factory):
    return rtl_image.build_driver(str(tmp_path_factory.mktemp("driver")))


@pytest.fixture(scope="module")
def coefficients():
    return coefgen.read(coefgen.DEFAULT_PATH)


def compare(driver, folder, rf, desc, coef, eq, length, expected):
    """Runs the C++ model on one scene and checks its image and counts against the NumPy result."""
    scene = str(folder / "scene.txt")
    image = str(folder / "image.txt")
    rtl_image.write_scene(scene, rf, desc, coef, eq, length)
    run = subprocess.run([driver, scene, image], check=True, capture_output=True, text=True)
    pixels = rtl_image.read_image(image)

    assert pixels.shape == expected["pixels"].shape
    differ = np.argwhere(pixels != expected["pixels"])
    assert differ.size == 0, (f"{len(differ)} pixels differ, first at row {differ[0][0]} column {differ[0][1]}: "
                              f"C++ {pixels[tuple(differ[0])]}, NumPy {expected['pixels'][tuple(differ[0])]}")
    counts = re.search(r"(\d+) samples and (\d+) pixels saturated", run.stdout)
    assert counts, run.stdout
    assert int(counts.group(1)) == expected["capture_saturated"]
    assert int(counts.group(2)) == expected["output_saturated"]


def scene_rf(scene, k, thetas, peak=6000):
    targets = echo.point_targets(ROWS) if scene == "point" else echo.speckle(ROWS)
    length = budget.acquisition_length(ROWS, k)
    return echo.acquire(targets, thetas, k, length, peak=peak), length


@pytest.mark.parametrize("scene,k,thetas", rtl_image.CONFIGS,
                         ids=[rtl_image.config_name(*c) for c in rtl_image.CONFIGS])
def test_scene(driver, coefficients, tmp_path, scene, k, thetas):
    coef, eq = coefficients
    rf, length = scene_rf(scene, k, thetas)
    window = budget.hann_window()

    # The output shift is set from the integer sums, so that the image spans most of 16 bits
    result = fixed.beamform(rf, fixed.make_descriptor(thetas, k, budget.FNUM, window, row_count=ROWS), coef, eq)
    shift = max(0, int(np.ceil(np.log2(np.abs(result["acc"]).max() / budget.OUTPUT_PEAK))))
    result["pixels"], result["output_saturated"] = fixed.output(result["acc"], shift)
    assert np.abs(result["pixels"]).max() > 10000

    desc = fixed.make_descriptor(thetas, k, budget.FNUM, window, row_count=ROWS, out_shift=shift)
    compare(driver, tmp_path, rf, desc, coef, eq, length, result)


# The eight-angle scene of the RTL run, and one angle at -20 degrees with a T0 and so low
# an F-number that V reaches 64 by row 64, where even columns take D = -64 at window[0]
HALF_SCENES = [("point", 4.0, budget.EIGHT_ANGLES, 1.0, ROWS, 0),
               ("speckle", 4.0, budget.MINUS_TWENTY, 0.125, 128, -300)]


@pytest.mark.parametrize("scene,k,thetas,fnum,rows,t0", HALF_SCENES,
                         ids=[f"{c[0]}_k{c[1]:g}_a{len(c[2])}_f{c[3]:g}_half" for c in HALF_SCENES])
def test_half_pitch_scene(driver, coefficients, tmp_path, scene, k, thetas, fnum, rows, t0):
    coef, eq = coefficients
    if scene == "point":
        targets = echo.point_targets(rows, columns=echo.HALF_POINT_COLUMNS)
    else:
        targets = echo.speckle(rows)
    length = budget.acquisition_length(rows, k)
    rf = echo.acquire(targets, thetas, k, length)
    window = budget.hann_window()
    assert window[0] > 0

    desc = fixed.make_descriptor(thetas, k, fnum, window, row_count=rows, t0=t0, pitch=fixed.HALF)
    assert fixed.band_span_ok(desc)
    result = fixed.beamform(rf, desc, coef, eq)
    shift = max(0, int(np.ceil(np.log2(np.abs(result["acc"]).max() / budget.OUTPUT_PEAK))))
    result["pixels"], result["output_saturated"] = fixed.output(result["acc"], shift)
    assert result["pixels"].shape == (rows, 256)
    assert np.abs(result["pixels"]).max() > 10000
    if fnum < 1.0:
        assert fixed.half_width(fixed.thresholds(desc.fnum, desc.k), desc.rows(), fixed.HALF).max() == 64

    desc.out_shift = shift
    compare(driver, tmp_path, rf, desc, coef, eq, length, result)


def test_saturation(driver, coefficients, tmp_path):
    """RF at full scale and too small an output shift, so both models saturate."""
    coef, eq = coefficients
    thetas = budget.ONE_ANGLE
    rf, length = scene_rf("point", 4.0, thetas, peak=echo.SAMPLE_MAX)
    desc = fixed.make_descriptor(thetas, 4.0, budget.FNUM, budget.hann_window(), row_count=ROWS, out_shift=0)
    result = fixed.beamform(rf, desc, coef, eq)
    assert result["capture_saturated"] > 0 and result["output_saturated"] > 0, "the scene no longer saturates"
    compare(driver, tmp_path, rf, desc, coef, eq, length, result)
