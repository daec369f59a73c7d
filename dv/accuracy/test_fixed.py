"""Hand-worked cases of the integer datapath model."""

import hashlib

import numpy as np
import pytest

import coefgen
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
    coef = np.zeros((33, 6), dtype=np.int64)
    coef[:, tap] = 1024
    return coef


# Receive delay

@pytest.mark.parametrize("row, offset, expected", [
    (0, 6, 3072),  # three elements: sqrt(144) = 12.0
    (3, 0, 384),  # 1.5
    (5, 0, 640),  # 2.5
    (1, 2, 1032),  # one element: sqrt(16.25) = 4.0311, 1031.97 rounds up
    (0, 3, 1536),  # one and a half elements: 6.0
    (1, 1, 528),  # half an element: DSQ 4.0, X 4.25, isqrt(1114112) = 1055, (1055 + 1) >> 1
])
def test_receive_delay(row, offset, expected):
    assert fixed.receive(K4, [row])[offset, 0] == expected


def test_dsq_rounding():
    # (5000 D)^2 / 1024: 97656.25 and 878906.25 at D = 2 and 6 round down, as release 1.0's
    # (5000 m)^2 / 256 did; 24414.06 at D = 1 rounds down and 219726.56 at D = 3 up
    table = fixed.dsq_table(5000)
    assert len(table) == 65
    assert table[2] == 97656
    assert table[6] == 878906
    assert table[1] == 24414
    assert table[3] == 219727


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
    assert fixed.slope(k, sin, fixed.FULL) == expected


@pytest.mark.parametrize("k, sin, expected", [
    (K4, 1 << 21, 1 << 23),  # half of 2.0 per grid column
    (K4, -(1 << 21), -(1 << 23)),
    (5000, 3, 4),  # 17048 / 4096 = 4.16, where the full-pitch step is 7
    (5000, -3, -4),  # -12952 / 4096 = -3.16, floor
    (5000, 1, 1),  # 7048 / 4096 = 1.72
])
def test_half_pitch_slope_rounding(k, sin, expected):
    assert fixed.slope(k, sin, fixed.HALF) == expected


def test_negative_angle_reference_column():
    # S = -2.0: column 127 is the reference, column 0 is 127 x 2.0 = 254 samples later
    desc = descriptor(sin=[-(1 << 21)])
    tx, tx8 = fixed.transmit(desc, 0, [0])
    assert tx.shape == (128, 1)
    assert tx[127, 0] == 0
    assert tx8[0, 0] == 254 * 256


def test_half_pitch_transmit():
    # S = -1.0 per grid column: column 254 (element 127) is the reference, column 0 is
    # 254 samples later as at full pitch, and column 255 one sample earlier than 254
    desc = descriptor(sin=[-(1 << 21)], pitch=fixed.HALF)
    tx, tx8 = fixed.transmit(desc, 0, [0, 2])
    assert tx.shape == (256, 2)
    assert tx[254, 0] == 0
    assert tx8[0, 0] == 254 * 256
    assert tx8[255, 0] == -256
    assert tx8[1, 1] == 253 * 256 + 256  # 253 columns of 1.0, and row 2 at C = 0.5

    # A non-negative sine keeps column 0 as the reference: S = 1.0 at k = 4 and 30 degrees
    tx, _ = fixed.transmit(descriptor(sin=[1 << 21], pitch=fixed.HALF), 0, [0])
    assert tx[0, 0] == 0
    assert tx[255, 0] == 255 << 23


@pytest.mark.parametrize("tx8, t0, rx8, n, phase", [
    (1000, 256, 500, 4, 55),  # 1246 >> 2 = 311 = 256 + 55
    (0, 512, 100, -2, 25),  # -410 >> 2 = -103 = -128 + 25
    (0, 0, 1, 0, 0),  # 3 >> 2
    (0, 0, 2, 0, 1),  # exactly half a step rounds up
    (-2, 0, 0, 0, 0),  # 0 >> 2
    (-3, 0, 0, -1, 63),  # -1 >> 2
])
def test_total_delay(tx8, t0, rx8, n, phase):
    row, fraction = fixed.total_delay(np.array([tx8]), t0, np.array([rx8]))
    assert row[0] == n
    assert fraction[0] == phase


def test_total_delay_width():
    # t64 is 21 bits: (2^22 - 1) >> 2 fits, 2^22 >> 2 = 2^20 does not
    row, fraction = fixed.total_delay(np.array([(1 << 22) - 3]), 0, np.array([0]))
    assert (row[0], fraction[0]) == (16383, 63)
    with pytest.raises(fixed.FormatError):
        fixed.total_delay(np.array([(1 << 22) - 2]), 0, np.array([0]))


# Aperture and apodization, in half pitches

def test_half_width_f1_k4():
    # Release 1.0's THR[m] = 16 m and M = 0, 0, 1, 1, 2, 31, 32, 32 are THR[2m] and V = 2M
    thr = fixed.thresholds(F1, K4)
    assert len(thr) == 65
    assert thr[0:8:2] == [0, 16, 32, 48]
    assert thr[1] == 8 and thr[64] == 512
    rows = [0, 7, 8, 15, 16, 31, 32, 511, 512, 4095]
    assert list(fixed.aperture_count(thr, rows)) == [0, 0, 1, 1, 2, 3, 4, 63, 64, 64]
    assert list(fixed.half_width(thr, rows)) == [0, 0, 0, 0, 2, 2, 4, 62, 64, 64]
    assert list(fixed.half_width(thr, rows, fixed.FULL)) == [0, 0, 0, 0, 2, 2, 4, 62, 64, 64]
    assert list(fixed.half_width(thr, rows, fixed.HALF)) == [1, 1, 1, 1, 2, 3, 4, 63, 64, 64]


def test_half_width_ceiling():
    # FK / 2^17 = 320000 / 2^17 = 2.44 rows per half pitch: THR 3, 5, 8, 10
    thr = fixed.thresholds(F1, 5000)
    assert thr[1:5] == [3, 5, 8, 10]
    assert list(fixed.half_width(thr, [2, 3, 4, 5, 9, 10])) == [0, 0, 0, 2, 2, 4]
    assert list(fixed.half_width(thr, [2, 3, 4, 5, 9, 10], fixed.HALF)) == [1, 1, 1, 2, 3, 4]


def test_threshold_cap():
    # FK / 2^17 = 66845700 / 2^17 = 509.99 rows per half pitch, so D = 9 passes row 4096
    thr = fixed.thresholds(255, 65535)
    assert thr[8] == 4080
    assert thr[9] == 4096
    assert thr[10] == 4096
    assert fixed.half_width(thr, [4095])[0] == 8
    assert fixed.half_width(thr, [4095], fixed.HALF)[0] == 8


def test_reciprocals():
    # floor(2^21 / (V + 1)) for even V, ceil for odd V
    recip = fixed.recip_table()
    assert len(recip) == 65
    assert recip[:4] == [2097152, 1048576, 699050, 524288]
    assert recip[5] == 349526  # 349525.33 rounded up
    assert recip[9] == 209716  # 209715.2 rounded up
    assert recip[63] == 32768
    assert recip[64] == 32263


@pytest.mark.parametrize("half, d, index", [
    # Release 1.0's cases (M, d) at V = 2M and D = 2d
    (0, 0, 32),
    (2, -2, 10), (2, 0, 31), (2, 2, 53),
    (64, -64, 0), (64, 0, 31), (64, 62, 62),
])
def test_window_index(half, d, index):
    window = np.arange(64) * 10
    for pitch in (fixed.FULL, fixed.HALF):
        w, idx, inside = fixed.weights(window, np.array([half]), d, pitch)
        assert idx[0] == index
        assert w[0] == 10 * index
        assert inside[0]
    w, idx, inside = fixed.weights(window, np.array([half]), d)
    assert idx[0] == index


@pytest.mark.parametrize("half, d, index", [
    (1, -1, 32), (1, 0, 32), (1, 1, 32),  # V = 1 takes the centre
    (3, -3, 8), (3, -1, 24), (3, 1, 40), (3, 3, 56),  # 8 (D + 4), exact
    (5, -3, 16),  # 3 x 349526 = 1048578: 16.00003, where 349525 gives 15
    (5, -2, 21), (5, 1, 37),  # 21.33 and 37.33
    (63, -63, 0), (63, 63, 63),
    (64, 63, 63),  # 128 x 32263 >> 16 = 63.01
    (2, 1, 42),  # an odd offset at even V: 4 x 699050 >> 16 = 42.67
    (2, -2, 10), (2, 0, 31),  # even offsets as at full pitch
])
def test_half_pitch_window_index(half, d, index):
    window = np.arange(64) * 10
    w, idx, inside = fixed.weights(window, np.array([half]), d, fixed.HALF)
    assert idx[0] == index
    assert w[0] == 10 * index
    assert inside[0]


def test_outside_aperture_weighs_zero():
    for pitch in (fixed.FULL, fixed.HALF):
        w, _, inside = fixed.weights(np.full(64, 1023), np.array([6]), -8, pitch)
        assert not inside[0]
        assert w[0] == 0
    w, _, inside = fixed.weights(np.full(64, 1023), np.array([1]), 2, fixed.HALF)
    assert not inside[0]
    assert w[0] == 0


# Filter

def counting_table():
    """H[p][j] = 32 p + j, so every coefficient names its set and tap."""
    return 32 * np.arange(33)[:, None] + np.arange(6)[None, :]


@pytest.mark.parametrize("phase, expected", [
    (0, [0, 1, 2, 3, 4, 5]),
    (1, [32, 33, 34, 35, 36, 37]),
    (31, [992, 993, 994, 995, 996, 997]),
    (32, [1024, 1025, 1026, 1027, 1028, 1029]),  # as written, not reversed
    (33, [997, 996, 995, 994, 993, 992]),  # H[31] reversed
    (40, [773, 772, 771, 770, 769, 768]),  # H[24] reversed
    (63, [37, 36, 35, 34, 33, 32]),  # H[1] reversed
])
def test_mirror_rule(phase, expected):
    assert list(fixed.FILTER.expand(counting_table())[phase]) == expected


def test_table_shape_and_width():
    for shape in ((64, 6), (33, 8)):
        with pytest.raises(ValueError):
            fixed.FILTER.expand(np.zeros(shape, dtype=np.int64))
    table = np.zeros((33, 6), dtype=np.int64)
    table[5, 2] = 2048
    with pytest.raises(fixed.FormatError):
        fixed.FILTER.expand(table)


def interpolate_one(samples, n, phase, table, filt=fixed.FILTER):
    """y of one delay, from samples at rows 0 .. len(samples) - 1 (L = len(samples))."""
    length = len(samples)
    padded = np.zeros(length + 2 * fixed.PAD, dtype=np.int64)
    padded[fixed.PAD:fixed.PAD + length] = samples
    coef = filt.expand(table)
    return fixed.interpolate(padded, np.array([n]), np.array([phase]), coef, length, filt)[0]


def one_set(phase, taps, sets=33, width=6):
    table = np.zeros((sets, width), dtype=np.int64)
    table[phase] = taps
    return table


RAMP = 10 * np.arange(1, 17)  # row r holds 10 (r + 1)


def test_filter_rounding():
    # products -700, 350, 4200, 4200, -700 become -11, 5, 66, 66, -11 in Q.4
    # (0 stays 0), sum 115, y = 123 >> 4 = 7
    table = one_set(0, [-100, 50, 600, 600, -100, 0])
    assert interpolate_one([7] * 6, 2, 0, table) == 7


def test_phase_zero_tap_two_is_row_n():
    table = one_set(0, [0, 0, 1024, 0, 0, 0])
    assert interpolate_one(RAMP, 5, 0, table) == 60


def test_mirrored_phase_reads_reversed_taps():
    # H[24] has tap 5 (row n + 3); phase 40 reads it as tap 0 (row n - 2)
    table = one_set(24, [0, 0, 0, 0, 0, 1024])
    assert interpolate_one(RAMP, 5, 24, table) == 90
    assert interpolate_one(RAMP, 5, 40, table) == 40


def test_phase_32_as_written():
    table = one_set(32, [1024, 0, 0, 0, 0, 0])
    assert interpolate_one(RAMP, 5, 32, table) == 40


def test_phase_63_two_taps():
    # h[63] = H[1] reversed = 256 at row n - 2, 512 at row n + 3:
    # q = 4 x 40 and 8 x 90, y = (160 + 720 + 8) >> 4 = 55
    table = one_set(1, [512, 0, 0, 0, 0, 256])
    assert interpolate_one(RAMP, 5, 63, table) == 55


def test_filter_largest_positive():
    # 6 x (-8192 x -2048): q = (2^24 + 32) >> 6 = 2^18, sum 1.5 x 2^20, y = 1.5 x 2^16,
    # inside the 19 bits kept for y; a = (98304 x 1023 + 256) >> 9 = 196416.5 floored
    y = interpolate_one([-8192] * 6, 2, 0, one_set(0, [-2048] * 6))
    assert y == 98304
    assert fixed.contribution(y, 1023) == 196416


def test_filter_largest_negative():
    # 8191 x -2048 = -16775168: q = -262111.5 floored to -262112, sum -1572672,
    # y = -98291.5 floored to -98292; a = -100552460 / 512 = -196391.52 floored
    y = interpolate_one([8191] * 6, 2, 0, one_set(0, [-2048] * 6))
    assert y == -98292
    assert fixed.contribution(y, 1023) == -196392


def test_filter_mixed_extremes():
    # -8192 x 2047 = -16769024: q = -262015.5 floored to -262016 on every tap,
    # sum -1572096, y = -98255.5 floored to -98256
    assert interpolate_one([-8192] * 6, 2, 0, one_set(0, [2047] * 6)) == -98256


@pytest.mark.parametrize("n, expected", [
    (0, 100),  # rows -2..3: rows 0..3 sum 10 + .. + 40
    (-3, 10),  # rows -5..0
    (-4, 0),  # rows -6..-1
    (-1000, 0),
    (7, 210),  # rows 5..10 with L = 8: rows 5..7 sum 60 + 70 + 80
    (9, 80),  # rows 7..12
    (10, 0),  # rows 8..13
    (5000, 0),
])
def test_taps_outside_acquisition_read_zero(n, expected):
    # every tap 1024 adds the rows it reads
    assert interpolate_one(RAMP[:8], n, 0, one_set(0, [1024] * 6)) == expected


@pytest.mark.parametrize("y, w, a", [
    (7, 100, 1),  # 956 >> 9
    (-7, 100, -1),  # -444 >> 9
    (3, 256, 2),  # 1.5 rounds up
    (-3, 256, -1),  # -1.5 rounds up
])
def test_contribution_rounding(y, w, a):
    assert fixed.contribution(y, w) == a


def test_wider_filter_geometry():
    # 6 taps x 128 phases: t128 = (1000 - 256 + 1 + 500) >> 1 = 622 = 512 + 110,
    # taps n - 2 .. n + 3, phase 110 reads H[18] reversed
    filt = fixed.Filter(6, 128)
    assert (filt.sets, filt.lead, filt.delay_bits) == (65, 2, 22)
    row, fraction = filt.total_delay(np.array([1000]), 256, np.array([500]))
    assert (row[0], fraction[0]) == (4, 110)
    table = one_set(18, [0, 0, 0, 0, 1024, 0], sets=65, width=6)
    assert interpolate_one(RAMP, 5, 18, table, filt) == 80  # row n + 2
    assert interpolate_one(RAMP, 5, 110, table, filt) == 50  # tap 1, row n - 1


def test_eight_tap_geometry():
    # 8 taps x 64 phases: taps n - 3 .. n + 4, phase 40 reads H[24] reversed
    filt = fixed.Filter(8, 64)
    assert (filt.sets, filt.lead, filt.delay_bits, filt.interp_bits) == (33, 3, 21, 19)
    table = one_set(24, [0, 0, 0, 0, 0, 0, 1024, 0], width=8)
    assert interpolate_one(RAMP, 5, 24, table, filt) == 90  # tap 6, row n + 3
    assert interpolate_one(RAMP, 5, 40, table, filt) == 40  # tap 1, row n - 2


def test_coefficient_file_follows_the_mirror_rule():
    table, eq = coefgen.read(coefgen.DEFAULT_PATH)
    assert table.shape == (33, 6)
    assert list(table[32]) == list(table[32][::-1])
    full = fixed.FILTER.expand(table)
    for p in range(1, 64):
        assert list(full[64 - p]) == list(full[p][::-1])
    assert all(-2048 <= c <= 2047 for c in eq)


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
    sums = fixed.beamform_angle(flat(), descriptor(), 0, phase_sets(2))
    assert np.all(sums[:, 0] == 100)
    assert np.all(sums[1:127, 16] == 300)
    assert sums[0, 16] == 200
    assert sums[127, 16] == 200


def test_delays_outside_acquisition_contribute_nothing():
    # Rows r < 16 have only d = 0 at delay r (t64 = 64 r), so tap 0 reads row r - 2.
    # T0 of +-100 samples moves every tap out of [0, 64).
    sums = fixed.beamform_angle(flat(), descriptor(), 0, phase_sets(0))
    assert np.all(sums[:, 0:2] == 0)
    assert np.all(sums[:, 2] == 100)
    for t0 in (100 * 256, -100 * 256):
        assert np.all(fixed.beamform_angle(flat(), descriptor(t0=t0), 0, phase_sets(2)) == 0)


def test_dropped_angle_and_shift():
    desc = descriptor(sin=[0, 0], cos=[COS0, COS0], out_shift=1, dropped={1})
    raw = [flat(), flat(-4000)]
    result = fixed.beamform(raw, desc, phase_sets(2))
    assert np.all(result["acc"][0] == 100)
    assert np.all(result["pixels"][0] == 50)


def test_phase_selects_set():
    # H[p][2] = 32 (p + 1) from flat 32 gives y = p + 1 up to phase 32, and 65 - p
    # above it. F = 1/16 gives M = 1 at row 1: d = 0 lands on phase 0, d = +-1 on
    # tx8 128 + rx8 1032, so t64 = 1162 >> 2 = 290 (n = 4, phase 34) and y = 31.
    coef = np.zeros((33, 6), dtype=np.int64)
    coef[:, 2] = 32 * np.arange(1, 34)
    sums = fixed.beamform_angle(flat(32), descriptor(fnum=1), 0, coef)
    assert np.all(sums[:, 0] == 1)
    assert sums[64, 1] == 63
    assert sums[0, 1] == 32


def test_half_pitch_row_zero_keeps_two_elements():
    # Flat RF, identity filter, weight 512: rows below 16 have V = 1, so an even column
    # sums its own element and an odd column the two beside it (D = -1 and 1). Row 16
    # has V = 2 (three and two elements), row 24 V = 3 (three and four).
    sums = fixed.beamform_angle(flat(), descriptor(pitch=fixed.HALF, row_count=32), 0, phase_sets(2))
    assert sums.shape == (256, 32)
    assert np.all(sums[0::2, 0:16] == 100)
    assert np.all(sums[1:255:2, 0:16] == 200)
    assert np.all(sums[255, 0:16] == 100)
    assert np.all(sums[2:254:2, 16] == 300) and np.all(sums[1:255:2, 16] == 200)
    assert np.all(sums[2:254:2, 24] == 300) and np.all(sums[3:253:2, 24] == 400)
    assert list(sums[[0, 1, 254, 255], 24]) == [200, 300, 200, 200]


def test_whole_aperture_edges():
    # F = 1/16 gives THR[D] = ceil(D / 2), so V = 64 from row 32 at either pitch. An even
    # column reaches from D = -64 to 62 (32 elements before its own, 31 after), an odd
    # one from -63 to 63 (32 either side).
    desc = descriptor(fnum=1, row_count=48)
    full = fixed.beamform_angle(flat(length=256), desc, 0, phase_sets(2))
    assert full[64, 40] == 6400
    assert full[0, 40] == 3200
    assert full[127, 40] == 3300
    desc.pitch = fixed.HALF
    half = fixed.beamform_angle(flat(length=256), desc, 0, phase_sets(2))
    assert list(half[[128, 129], 40]) == [6400, 6400]
    assert list(half[[0, 1, 254, 255], 40]) == [3200, 3300, 3300, 3200]


def test_half_pitch_window_at_row_zero():
    # The two elements beside an odd column take window[32] at V = 1, and an even
    # column's own element too
    window = np.arange(64) * 10
    sums = fixed.beamform_angle(flat(), descriptor(pitch=fixed.HALF, window=window, row_count=8), 0,
                                phase_sets(2))
    # y = 100, a = (100 x 320 + 256) >> 9 = 63
    assert np.all(sums[0::2, 0] == 63)
    assert np.all(sums[1:255:2, 0] == 126)


def test_half_pitch_image_size():
    desc = descriptor(pitch=fixed.HALF, row_count=8, out_shift=1)
    result = fixed.beamform([flat()], desc, phase_sets(2))
    assert result["pixels"].shape == (8, 256)
    assert result["acc"].shape == (8, 256)


def test_pitch_code_checked():
    with pytest.raises(ValueError):
        fixed.beamform_angle(flat(), descriptor(pitch=2), 0, phase_sets(2))
    assert not fixed.band_span_ok(descriptor(fnum=2, pitch=2))


# Full pitch as in release 1.0

def pattern(seed, rows, columns, span):
    """Integers in -span..span from a multiplicative hash, the same on every machine."""
    c = np.arange(columns, dtype=np.int64)[None, :]
    n = np.arange(rows, dtype=np.int64)[:, None]
    h = (c * 7919 + n * 104729 + seed * 1000003) * 2654435761 % (1 << 32)
    return h % (2 * span + 1) - span


def hann():
    i = np.arange(64)
    return np.rint(1023 * (0.5 - 0.5 * np.cos(2 * np.pi * (i + 0.5) / 64))).astype(np.int64)


# SHA-256 of the compound sums (little-endian int64, rows x columns) that release 1.0's
# model gave for these ensembles, with hashed RF and coefficients. Between them they reach V = 64 with window[0] = 1,
# both signs of the sine, a nonzero T0, a deep first row and the largest F-number.
RELEASE_1_0 = [
    (dict(sin=[728340, -1434536], cos=[4130538, 3941357], k=K4, fnum=2, row_count=80, out_shift=5),
     1100, "bef29bfce4ee6dcfdbcf974fb86e61331b47d4fb54065f7dd527391f345505c6"),
    (dict(sin=[1434536], cos=[3941357], k=2 * K4, fnum=F1, first_row=400, row_count=32, t0=1000),
     1800, "a6b4d74050c334fc7d969ebe23509f4f5d2eb2d0d791c714415c565ca39d230d"),
    (dict(sin=[-300000], cos=[4183554], k=21709, fnum=255, first_row=3000, row_count=16, t0=-2000),
     4096, "254d2f90d23a845a9827163bf78c03e293f5af0772c02da4eb46792ecc481ddc"),
]


@pytest.mark.parametrize("settings, length, digest", RELEASE_1_0)
def test_full_pitch_as_release_1_0(settings, length, digest):
    coef = pattern(99, 33, 6, 2047)
    desc = descriptor(window=hann(), **settings)
    raw = [pattern(a, fixed.NUM_CHANNELS, length, 3000) for a in range(len(desc.sin))]
    result = fixed.beamform(raw, desc, coef, (1231, -531, 104))
    assert result["capture_saturated"] == 0
    assert np.abs(result["acc"]).max() > 1000
    assert hashlib.sha256(result["acc"].astype("<i8").tobytes()).hexdigest() == digest


# Descriptor check: band span

def test_band_span_straight():
    # 7 C = 7 * 2^22 is 3.5 rows, so TX_ROWS = 4 and K <= 492 * 32 * FNUM = 15,744 FNUM
    desc = descriptor(fnum=1)
    assert fixed.tx_rows(desc) == 4
    assert not fixed.band_span_ok(desc)
    assert fixed.band_span_ok(descriptor(fnum=2))


def test_band_span_steered_k8():
    # 20 degrees: sin 1,434,536 and cos 3,941,357. S = 16 sin = 22,952,576, so
    # 127 S + 7 C = 2,942,566,651 is 350.8 rows and TX_ROWS = 351. Then K = 32,768
    # needs 145 * 32 * FNUM >= 32,768, FNUM 8 (F = 0.5) and not 7.
    for sin in (1434536, -1434536):
        desc = descriptor(sin=[sin], cos=[3941357], k=2 * K4, fnum=7)
        assert fixed.tx_rows(desc) == 351
        assert not fixed.band_span_ok(desc)
        desc.fnum = 8
        assert fixed.band_span_ok(desc)


def test_band_span_half_pitch():
    # 20 degrees at k = 8: S = (32,768 x 1,434,536 + 2^11) >> 12 = 11,476,288, so
    # 255 S + 7 C = 2,954,042,939 is 352.1 rows and TX_ROWS = 353. Then K = 32,768
    # needs 143 * 32 * FNUM >= 32,768, FNUM 8 as at full pitch.
    desc = descriptor(sin=[1434536], cos=[3941357], k=2 * K4, fnum=7, pitch=fixed.HALF)
    assert fixed.tx_rows(desc) == 353
    assert not fixed.band_span_ok(desc)
    desc.fnum = 8
    assert fixed.band_span_ok(desc)


def test_band_span_too_wide():
    # k = 16 at 30 degrees spreads 127 * 8 = 1,016 rows, past the 496 of any F-number
    desc = descriptor(sin=[1 << 21], cos=[3632374], k=0xFFFF, fnum=255)
    assert fixed.tx_rows(desc) > 496
    assert not fixed.band_span_ok(desc)
