"""Hand-worked cases of the integer datapath model."""

import numpy as np
import pytest

import fixed

K4 = 16384  # k = 4.0 in Q4.12
F1 = 16  # F = 1.0 in Q4.4
COS0 = 1 << 22  # cos 0 in Q2.22


def flat(value=100, length=64):
    return np.full((fixed.NUM_CHANNELS, length), value, dtype=np.int64)


def descriptor(**kwargs):
    settings = dict(sin=[0], cos=[COS0], k=K4, fnum=F1, window=[512] * 64, row_count=24)
    settings.update(kwargs)
    return fixed.Descriptor(**settings)


def phase_sets(tap):
    coef = np.zeros((16, 4), dtype=np.int64)
    coef[:, tap] = 1024
    return coef


# Receive delay

@pytest.mark.parametrize("row, offset, expected", [
    (0, 3, 3072),  # sqrt(144) = 12.0
    (3, 0, 384),  # 1.5
    (5, 0, 640),  # 2.5
    (1, 1, 1032),  # sqrt(16.25) = 4.0311, 1031.97 rounds up
])
def test_receive_delay(row, offset, expected):
    assert fixed.receive(K4, [row])[offset, 0] == expected


def test_dsq_rounding():
    # (5000 m)^2 / 256: 97656.75 and 878906.75 both round down
    table = fixed.dsq_table(5000)
    assert table[1] == 97656
    assert table[3] == 878906


def test_isqrt_edges():
    assert list(fixed.isqrt([0, 1, 3, 4, (1 << 40) - 1, 1 << 40])) == [0, 1, 1, 2, (1 << 20) - 1, 1 << 20]


# Transmit delay

def test_transmit_straight():
    # cos 1 is C = 0.5 per row: row 10 is 5.0 samples, row 1 is exactly 0.5
    _, tx8 = fixed.transmit(descriptor(), 0, [1, 10])
    assert tx8[0, 0] == 128
    assert tx8[0, 1] == 1280
    assert np.all(tx8 == tx8[0])


@pytest.mark.parametrize("k, sin, expected", [
    (K4, 1 << 21, 1 << 24),  # 4 x 0.5 = 2.0
    (K4, -(1 << 21), -(1 << 24)),
    (5000, 3, 7),  # 16024 / 2048 = 7.82
    (5000, -3, -7),  # -13976 / 2048 = -6.82, floor
])
def test_slope_rounding(k, sin, expected):
    assert fixed.slope(k, sin) == expected


def test_negative_angle_reference_column():
    # S = -2.0: column 127 is the reference, column 0 is 127 x 2.0 = 254 samples later
    desc = descriptor(sin=[-(1 << 21)])
    tx, tx8 = fixed.transmit(desc, 0, [0])
    assert tx[127, 0] == 0
    assert tx8[0, 0] == 254 * 256


@pytest.mark.parametrize("tx8, t0, rx8, n, phase", [
    (1000, 256, 500, 4, 14),  # 1252 >> 4 = 78
    (0, 512, 100, -2, 6),  # -404 >> 4 = -26 = -32 + 6
])
def test_total_delay(tx8, t0, rx8, n, phase):
    row, fraction = fixed.total_delay(np.array([tx8]), t0, np.array([rx8]))
    assert row[0] == n
    assert fraction[0] == phase


# Aperture and apodization

def test_half_width_f1_k4():
    thr = fixed.thresholds(F1, K4)
    assert thr[:4] == [0, 16, 32, 48]
    rows = [0, 15, 16, 31, 32, 511, 512, 4095]
    assert list(fixed.half_width(thr, rows)) == [0, 0, 1, 1, 2, 31, 32, 32]


def test_half_width_ceiling():
    # FK = 320000 / 2^16 = 4.88 rows per element
    thr = fixed.thresholds(F1, 5000)
    assert thr[1:3] == [5, 10]
    assert list(fixed.half_width(thr, [4, 5, 9, 10])) == [0, 1, 1, 2]


def test_threshold_cap():
    # FK = 66845700 / 2^16 = 1019.98 rows per element, so m = 5 passes row 4096
    thr = fixed.thresholds(255, 65535)
    assert thr[4] == 4080
    assert thr[5] == 4096
    assert fixed.half_width(thr, [4095])[0] == 4


@pytest.mark.parametrize("half, d, index", [
    (0, 0, 32),
    (1, -1, 10), (1, 0, 31), (1, 1, 53),
    (32, -32, 0), (32, 0, 31), (32, 31, 62),
])
def test_window_index(half, d, index):
    window = np.arange(64) * 10
    w, idx, inside = fixed.weights(window, np.array([half]), d)
    assert idx[0] == index
    assert w[0] == 10 * index
    assert inside[0]


def test_outside_aperture_weighs_zero():
    w, _, inside = fixed.weights(np.full(64, 1023), np.array([3]), -4)
    assert not inside[0]
    assert w[0] == 0


# Filter

def interpolate_one(samples, coef_row, n=1, phase=0, length=4):
    padded = np.zeros(length + 2 * fixed.PAD, dtype=np.int64)
    padded[fixed.PAD:fixed.PAD + len(samples)] = samples
    coef = np.zeros((16, 4), dtype=np.int64)
    coef[phase] = coef_row
    return fixed.interpolate(padded, np.array([n]), np.array([phase]), coef, length)[0]


def test_filter_rounding():
    # products -700 and 4200 become -11 and 66 in Q.4, sum 110, y = 7.375 -> 7
    assert interpolate_one([7, 7, 7, 7], [-100, 600, 600, -100]) == 7


def test_filter_extremes():
    # q = 262144 and 261984 (both exact halves, rounded up), sum 1048256, y = 65516
    assert interpolate_one([-8192, 8191, 8191, -8192], [-2048, 2047, 2047, -2048]) == 65516


def test_filter_taps_outside_acquisition():
    # n = 0: tap 0 reads row -1; n = 4 with L = 4: taps 2 and 3 read rows 4 and 5
    assert interpolate_one([100, 200, 300, 400], [1024, 0, 0, 0], n=0) == 0
    assert interpolate_one([100, 200, 300, 400], [0, 1024, 0, 0], n=0) == 100
    assert interpolate_one([100, 200, 300, 400], [0, 0, 1024, 1024], n=4) == 0
    assert interpolate_one([100, 200, 300, 400], [1024, 0, 0, 0], n=4) == 400


# Capture

def test_equalizer_impulse():
    raw = np.zeros((1, 5), dtype=np.int64)
    raw[0, 2] = 1000
    y, saturated = fixed.capture(raw, (1024, -100, 20))
    # 20000 -> 20, -100000 -> -97.16 floors to -98 after the half is added
    assert list(y[0]) == [20, -98, 1000, -98, 20]
    assert saturated == 0


def test_equalizer_edge_reads_zero():
    raw = np.zeros((1, 5), dtype=np.int64)
    raw[0, 0] = 1000
    y, _ = fixed.capture(raw, (1024, -100, 20))
    assert list(y[0]) == [1000, -98, 20, 0, 0]


def test_capture_saturation_and_mask():
    raw = np.full((3, 5), 8191, dtype=np.int64)
    raw[1] = -8192
    offset = np.array([0, 8191, 0])
    mask = np.array([False, False, True])
    y, saturated = fixed.capture(raw, (2047, 0, 0), offset=offset, mask=mask)
    # 8191 x 2047 / 1024 = 16374; -16383 x 2047 / 1024 saturates too
    assert list(y[0]) == [8191] * 5
    assert list(y[1]) == [-8192] * 5
    assert list(y[2]) == [0] * 5
    assert saturated == 10


# Output

@pytest.mark.parametrize("acc, shift, pixel", [
    (5, 1, 3), (-5, 1, -2), (-3, 1, -1), (3, 1, 2), (7, 0, 7),
    (24, 4, 2), (-24, 4, -1), (-25, 4, -2),
])
def test_output_rounding(acc, shift, pixel):
    value, saturated = fixed.output(np.array([acc]), shift)
    assert value[0] == pixel
    assert saturated == 0


def test_output_saturation():
    value, saturated = fixed.output(np.array([70000, -70000, 65534]), 1)
    assert list(value) == [32767, -32768, 32767]
    assert saturated == 2


# Whole angle

def test_row_zero_is_one_element():
    # Flat RF, identity filter, weight 512 (a = y): row 0 sums one element,
    # row 16 three (M = 1), except at the edge columns
    sums = fixed.beamform_angle(flat(), descriptor(), 0, phase_sets(1))
    assert np.all(sums[:, 0] == 100)
    assert np.all(sums[1:127, 16] == 300)
    assert sums[0, 16] == 200
    assert sums[127, 16] == 200


def test_delays_outside_acquisition_contribute_nothing():
    # Row 0 reads tap n - 1 = -1. T0 of +-100 samples moves every tap out of [0, 64).
    sums = fixed.beamform_angle(flat(), descriptor(), 0, phase_sets(0))
    assert np.all(sums[:, 0] == 0)
    assert np.all(sums[:, 1] == 100)  # tx 0.5 + rx 0.5: n = 1, tap row 0
    for t0 in (100 * 256, -100 * 256):
        assert np.all(fixed.beamform_angle(flat(), descriptor(t0=t0), 0, phase_sets(1)) == 0)


def test_dropped_angle_and_shift():
    desc = descriptor(sin=[0, 0], cos=[COS0, COS0], out_shift=1, dropped={1})
    raw = [flat(), flat(-4000)]
    result = fixed.beamform(raw, desc, phase_sets(1))
    assert np.all(result["acc"][0] == 100)
    assert np.all(result["pixels"][0] == 50)


def test_phase_selects_set():
    # Phase p reads tap n with gain p + 1 from flat 1024, so y = p + 1. F = 1/16
    # gives M = 1 at row 1: d = 0 lands on phase 0, d = +-1 on tx 0.5 + rx 4.0311
    # = 1168 / 256, so t16 = 73 (n = 4, phase 9) and y = 10.
    coef = np.zeros((16, 4), dtype=np.int64)
    coef[:, 1] = np.arange(1, 17)
    sums = fixed.beamform_angle(flat(1024), descriptor(fnum=1), 0, coef)
    assert sums[0, 0] == 1
    assert sums[64, 1] == 21
    assert sums[0, 1] == 11
