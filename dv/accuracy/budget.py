#!/usr/bin/env python3
"""Accuracy of the fixed-point datapath against the double-precision reference."""

import argparse
import multiprocessing
import os
import sys
import tempfile
import time
from dataclasses import dataclass, replace

# One core: the run time is budgeted for a single thread
for variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import numpy as np
from scipy.signal import hilbert

import coefgen
import echo
import fixed
import reference

ROWS = 512
FNUM = 1.0
TARGET_DB = 40.0
WIDTH_TOLERANCE = 0.05
EIGHT_ANGLES = np.deg2rad(np.linspace(-20.0, 20.0, 8))
ONE_ANGLE = np.array([0.0])
OUTPUT_PEAK = 30000.0
BAND = 32
SHIPPED = fixed.FILTER
# Measured alongside: the two larger filters the shipped one was chosen over, and
# the 4-tap, 16-phase filter of the requirements
COMPARED = (fixed.Filter(8, 64), fixed.Filter(6, 128))
FORMER = fixed.Filter(4, 16)
CONFIGS = [("point", 4.0, EIGHT_ANGLES), ("speckle", 4.0, EIGHT_ANGLES),
           ("point", 4.0, ONE_ANGLE), ("speckle", 4.0, ONE_ANGLE),
           ("point", 8.0, EIGHT_ANGLES), ("speckle", 8.0, EIGHT_ANGLES),
           ("point", 8.0, ONE_ANGLE), ("speckle", 8.0, ONE_ANGLE)]

# Operating range: angle sets by name
THIRTY_TWO_ANGLES = np.deg2rad(np.linspace(-20.0, 20.0, 32))
EIGHT_NARROW = np.deg2rad(np.linspace(-10.0, 10.0, 8))
PLUS_TEN = np.deg2rad([10.0])
MINUS_TWENTY = np.deg2rad([-20.0])
ANGLE_SETS = {"a1": ONE_ANGLE, "a1p10": PLUS_TEN, "a1m20": MINUS_TWENTY,
              "a8": EIGHT_ANGLES, "a8n": EIGHT_NARROW, "a32": THIRTY_TWO_ANGLES}
FNUM_MAX = 255 / 16.0
# At the largest F-number a 512-row image from row 0 has at most two elements a
# side at k = 4 and one at k = 8, too few for a lateral width, so those images
# start deeper.
DEEP_FIRST_ROW = 3072
LARGE_ROWS = 4096
# Lateral reach from a scatterer to the farthest element: the speckle field spans
# columns -8 to 135, and the point targets sit at columns 24 to 104.
SPECKLE_REACH = echo.SPECKLE_RIGHT
POINT_REACH = max(echo.POINT_COLUMNS)


def db(ratio):
    return 10.0 * np.log10(ratio)


def hann_window():
    i = np.arange(fixed.WINDOW_TAPS)
    return np.rint(1023 * (0.5 - 0.5 * np.cos(2 * np.pi * (i + 0.5) / fixed.WINDOW_TAPS))).astype(np.int64)


def acquisition_length(rows, k, first_row=0):
    last = echo.last_arrival(first_row + rows + 24, np.deg2rad(20.0), k)
    return min(fixed.MAX_ROWS, int(np.ceil(last / 64.0)) * 64)


def aperture_bottom(thetas, k, length, columns):
    """Deepest row at which the echoes of targets at `columns` end inside the record
    on every element of their aperture, at every angle, with the pulse tail of
    echo.last_arrival."""
    z = np.arange(length, dtype=float)[:, None]
    last = np.zeros(length)
    for theta in thetas:
        for x in columns:
            elements = np.arange(max(0, x - fixed.HALF_APERTURE),
                                 min(echo.NUM_ELEMENTS, x + fixed.HALF_APERTURE + 1))
            arrival = (echo.transmit_delay(x, z, theta, k)
                       + echo.receive_delay(x, z, elements[None, :], k)).max(axis=1)
            last = np.maximum(last, arrival + echo.PULSE_HALF + 2)
    inside = np.flatnonzero(last < length)
    if inside.size == 0:
        raise ValueError(f"no row fits an acquisition of {length} samples")
    return int(inside[-1])


def lowest_fnum(thetas, k):
    """Smallest F-number the descriptor check accepts with these angles and k."""
    window = hann_window()
    for code in range(1, 256):
        if fixed.band_span_ok(fixed.make_descriptor(thetas, k, code / 16.0, window)):
            return code / 16.0
    raise ValueError(f"no F-number is accepted at k = {k:g} with these angles")


def contract_delay(phases, base, rx8):
    """Delay in samples as the contract rounds tx8 - T0 + rx8 (Q.8) to 1/phases."""
    shift = 8 - (phases.bit_length() - 1)
    return ((base + (1 << (shift - 1)) + rx8) >> shift) / float(phases)


# Delay error terms

def delay_errors(delta, w, weight):
    """Common and one-channel error energy of a delay error with samples `delta`."""
    mean = np.zeros(w.size, dtype=complex)
    square = np.zeros(w.size)
    for first in range(0, delta.size, 2048):
        phasor = np.exp(-1j * np.outer(delta[first:first + 2048], w))
        mean += phasor.sum(axis=0)
        square += np.sum(np.abs(phasor - 1.0) ** 2, axis=0)
    common = np.sum(weight * np.abs(mean / delta.size - 1.0) ** 2)
    channel = np.sum(weight * square / delta.size)
    return common, channel


def delay_samples(desc, k, thetas, rows, phase_counts, count=2000, seed=3):
    """Samples of each delay error over the pixels and offsets of the image."""
    rng = np.random.default_rng(seed)
    rows = np.asarray(rows)
    dsq = np.asarray(fixed.dsq_table(desc.k), dtype=np.int64)
    operand = (rows[None, :].astype(np.int64) ** 2 << 14) + dsq[:, None]
    distance = np.arange(fixed.APERTURE + 1)[:, None] / 2.0
    rx_exact = np.sqrt(rows[None, :] ** 2 / 4.0 + (distance * k) ** 2)
    rx8 = fixed.receive(desc.k, rows)
    root = fixed.isqrt(operand)
    offsets = fixed.offsets(desc.pitch)

    samples = {"rx": [], "rx_floor256": [], "rx_floor32": [], "tx": []}
    for phases in phase_counts:
        for key in ("total", "index", "phase"):
            samples[f"{key}{phases}"] = []
    for angle, theta in enumerate(thetas):
        _, tx8 = fixed.transmit(desc, angle, rows)
        c = rng.integers(0, desc.columns, count)
        d = offsets[rng.integers(0, offsets.size, count)]
        i = rng.integers(0, rows.size, count)
        c_ref = 0.0 if np.sin(theta) >= 0.0 else fixed.NUM_CHANNELS - 1.0
        position = c / float(1 << desc.pitch)
        tx_exact = rows[i] * np.cos(theta) / 2.0 + (position - c_ref) * k * np.sin(theta)
        rx = rx_exact[np.abs(d), i]
        exact = tx_exact + rx
        samples["rx"].append(rx8[np.abs(d), i] / 256.0 - rx)
        samples["rx_floor256"].append(root[np.abs(d), i] / 256.0 - rx)
        samples["rx_floor32"].append((root[np.abs(d), i] >> 3) / 32.0 - rx)
        samples["tx"].append(tx8[c, i] / 256.0 - tx_exact)
        for phases in phase_counts:
            delay = contract_delay(phases, tx8[c, i] - desc.t0, rx8[np.abs(d), i])
            samples[f"total{phases}"].append(delay - (exact - desc.t0 / 256.0))
            samples[f"index{phases}"].append(np.rint(delay * phases).astype(np.int64) % phases)
            samples[f"phase{phases}"].append(np.rint(exact * phases) / phases - exact)
    return {name: np.concatenate(v) for name, v in samples.items()}


def filtered_errors(full, eq, delta, phase, w, weight):
    """Common and one-channel error of the filter read at sampled phases and delay errors.

    delta is the contract's delay minus the exact one and phase the phase the
    contract picks for it, so this covers the filter and every delay term at once.
    """
    response = (coefgen.equalizer_basis(w) @ eq) * coefgen.aligned(full, w)
    mean = np.zeros(w.size, dtype=complex)
    square = np.zeros(w.size)
    for first in range(0, delta.size, 2048):
        chunk = slice(first, first + 2048)
        value = response[phase[chunk]] * np.exp(1j * np.outer(delta[chunk], w))
        mean += value.sum(axis=0)
        square += np.sum(np.abs(value - 1.0) ** 2, axis=0)
    common = np.sum(weight * np.abs(mean / delta.size - 1.0) ** 2)
    channel = np.sum(weight * square / delta.size)
    return common, channel


def response_difference(h1, c1, h2, c2, w, weight):
    """Common and one-channel energy of the difference of two filter sets (every phase)."""
    e1 = coefgen.equalizer_basis(w) @ c1
    e2 = coefgen.equalizer_basis(w) @ c2
    diff = e1 * coefgen.aligned(h1, w) - e2 * coefgen.aligned(h2, w)
    s = coefgen.rounding_factor(w, h1.shape[0])
    common = np.sum(weight * np.abs(s * diff.mean(axis=0)) ** 2)
    channel = np.sum(weight * np.mean(np.abs(diff) ** 2, axis=0))
    return common, channel


# Scenes and runs

class Analytic:
    """Exact continuous echo of point targets, for checking the reference."""

    def __init__(self, targets, theta, k, scale):
        self.x, self.z, self.amplitude = targets
        self.tx = echo.transmit_delay(self.x, self.z, theta, k)
        self.k = k
        self.scale = scale

    def __call__(self, channel, t):
        value = np.zeros(t.shape)
        element = np.broadcast_to(channel, t.shape)
        for x, z, a, tx in zip(self.x, self.z, self.amplitude, self.tx):
            lag = t - tx - echo.receive_delay(x, z, element, self.k)
            near = np.abs(lag) < echo.PULSE_HALF + 1
            value[near] += self.scale * a * echo.pulse(lag[near])
        return value


def lateral_widths(image, targets, rows, first_row=0, pitch=fixed.FULL):
    """-6 dB lateral width (element pitches) of each point target from the envelope."""
    envelope = np.abs(hilbert(image, axis=0))
    level = 10.0 ** (-6.0 / 20.0)
    widths = []
    for x, z in zip(targets[0], targets[1]):
        row = int(z) - first_row
        r0, r1 = max(0, row - 6), min(rows, row + 7)
        profile = envelope[r0:r1].max(axis=0)
        peak = int(round(x * (1 << pitch)))
        half = profile[peak] * level
        edges = []
        for step in (-1, 1):
            c = peak
            while 0 <= c + step < profile.size and profile[c + step] >= half:
                c += step
            if not 0 <= c + step < profile.size:
                edges.append(np.nan)
                continue
            inner, outer = profile[c], profile[c + step]
            edges.append(c + step * (inner - half) / (inner - outer))
        widths.append((edges[1] - edges[0]) / (1 << pitch))
    return np.array(widths)


class Scene:
    """One scene, k and angle set: the RF, the reference image and its descriptor."""

    def __init__(self, scene, k, thetas, rows, fnum=FNUM, first_row=0, to_record_end=False,
                 aperture_end=False, pitch=fixed.FULL):
        """With to_record_end, the scatterers reach down to the deepest row whose echo
        still ends inside the record on every element; otherwise to 24 rows below
        the image. With aperture_end, a point scene gets its deepest targets at the
        deepest row whose echoes end inside the record on the elements the image
        uses, but no deeper than 8 rows above the end of the image. At half pitch the
        middle column of point targets lies midway between two elements."""
        if aperture_end and (scene != "point" or to_record_end):
            raise ValueError("aperture_end takes a point scene without to_record_end")
        self.scene, self.k, self.thetas, self.rows = scene, k, thetas, rows
        self.fnum, self.first_row, self.pitch = fnum, first_row, pitch
        self.length = acquisition_length(rows, k, first_row)
        steer = np.max(np.abs(thetas))
        if scene == "point":
            bottom = echo.deepest(self.length, steer, k, POINT_REACH) if to_record_end else None
            if aperture_end:
                columns = [int(x) for x in echo.POINT_COLUMNS]
                bottom = min(aperture_bottom(thetas, k, self.length, columns), first_row + rows - 8)
            lateral = echo.POINT_COLUMNS if pitch == fixed.FULL else echo.HALF_POINT_COLUMNS
            self.targets = echo.point_targets(rows, first_row, bottom=bottom, columns=lateral)
        else:
            bottom = echo.deepest(self.length, steer, k, SPECKLE_REACH) if to_record_end else None
            self.targets = echo.speckle(rows, first_row=first_row, bottom=bottom)
        self.window = hann_window()
        self.rf = echo.acquire(self.targets, thetas, k, self.length)

        grid = np.arange(first_row, first_row + rows)
        self.ref_acc, self.ref_power = reference.beamform(
            self.rf, thetas, k, fnum, self.window, grid, power=True, pitch=pitch)
        self.shift = max(0, int(np.ceil(np.log2(np.abs(self.ref_acc).max() / OUTPUT_PEAK))))
        self.desc = fixed.make_descriptor(thetas, k, fnum, self.window, first_row=first_row,
                                          row_count=rows, out_shift=self.shift, pitch=pitch)
        self.reference = self.ref_acc / float(1 << self.shift)
        self.signal = np.sum(self.reference ** 2)
        self.gain = np.sum(self.ref_acc ** 2) / np.sum(self.ref_power)
        phase_counts = sorted({f.phases for f in (SHIPPED, FORMER) + COMPARED})
        self.delta = delay_samples(self.desc, k, thetas, grid, phase_counts)
        if scene == "point":
            self.ref_widths = lateral_widths(self.reference, self.targets, rows, first_row, pitch)

    def __str__(self):
        grid = " half pitch" if self.pitch == fixed.HALF else ""
        return f"{self.scene} k={self.k:g} {len(self.thetas)} angle{'s' if len(self.thetas) > 1 else ''}{grid}"

    def contract_delays(self, filt):
        grid = np.arange(self.first_row, self.first_row + self.rows)
        rx8 = fixed.receive(self.desc.k, grid)
        delays = []
        for angle in range(len(self.thetas)):
            _, tx8 = fixed.transmit(self.desc, angle, grid)

            def delay(columns, offsets, base=tx8 - self.desc.t0):
                return contract_delay(filt.phases, base[columns], rx8[np.abs(offsets)])
            delays.append(delay)
        return delays

    def model(self, interpolator, filt):
        """Float beamformer at the contract's delays, in output units."""
        acc = reference.beamform(self.rf, self.thetas, self.k, self.fnum, self.window, self.desc.rows(),
                                 interpolator=interpolator, delays=self.contract_delays(filt),
                                 pitch=self.pitch)
        return acc / float(1 << self.shift)

    def noise(self, coef, filt):
        """Predicted energy (output units) of rounding noise: 14-bit samples, then sums."""
        rows = self.desc.rows()
        pitch, columns = self.desc.pitch, self.desc.columns
        half = fixed.half_width(fixed.thresholds(self.desc.fnum, self.desc.k), rows, pitch)
        weight_sq = np.zeros((columns, self.rows))
        count = np.zeros((columns, self.rows))
        elements = np.arange(fixed.NUM_CHANNELS)
        for d in fixed.offsets(pitch):
            w, _, _ = fixed.weights(self.desc.window, half, d, pitch)
            seen = fixed.column_of(elements, d, pitch)
            seen = seen[(seen >= 0) & (seen < columns)]
            weight_sq[seen] += (w / 512.0) ** 2
            count[seen] += w > 0
        angles = len(self.thetas)
        tap_gain = np.mean(np.sum((filt.expand(coef) / 1024.0) ** 2, axis=1))
        scale = 4.0 ** self.shift

        # Each product rounds at 1/16 of y, and y itself at 1
        products = filt.taps / (12.0 * 256)
        samples = angles * np.sum(weight_sq) * tap_gain / 12.0 / scale
        sums = (angles * (np.sum(weight_sq) * (products + 1.0 / 12) + np.sum(count) / 12.0) / scale
                + (self.rows * columns / 12.0 if self.shift else 0.0))
        return samples, sums


@dataclass(frozen=True)
class Config:
    """One configuration of the operating range: scene, k, angle set, F-number and rows."""

    scene: str
    k: float
    angles: str
    fnum: float = FNUM
    rows: int = ROWS
    first_row: int = 0
    to_record_end: bool = False
    aperture_end: bool = False
    pitch: int = fixed.FULL

    @property
    def thetas(self):
        return ANGLE_SETS[self.angles]

    @property
    def name(self):
        name = f"{self.scene}_k{self.k:g}_{self.angles}"
        if self.pitch == fixed.HALF:
            name += "_half"
        if self.fnum != FNUM:
            name += f"_f{self.fnum:g}"
        if self.rows != ROWS:
            name += f"_r{self.rows}"
        if self.first_row:
            name += f"_from{self.first_row}"
        if self.aperture_end:
            name += "_aperture_end"
        return name + ("_end" if self.to_record_end else "")

    def build(self):
        return Scene(self.scene, self.k, self.thetas, self.rows, self.fnum, self.first_row,
                     self.to_record_end, self.aperture_end, self.pitch)


def range_configs():
    """The operating range that make accuracy checks: every angle set, F-number bound and k."""
    configs = []
    for k in (4.0, 8.0):
        for scene in ("point", "speckle"):
            configs += [Config(scene, k, angles) for angles in ("a8", "a1", "a1p10", "a1m20", "a8n")]
            for angles in ("a1", "a8"):
                configs.append(Config(scene, k, angles, fnum=lowest_fnum(ANGLE_SETS[angles], k)))
                configs.append(Config(scene, k, angles, fnum=FNUM_MAX, first_row=DEEP_FIRST_ROW))
            configs += [Config(scene, k, "a1", fnum=fnum) for fnum in (1.5, 2.0)]
    return configs


def half_configs():
    """Half-pitch grids that make accuracy checks: one angle at 0 and at -20 degrees and
    eight angles, at F = 1 and 2."""
    return [Config(scene, k, angles, fnum=fnum, pitch=fixed.HALF)
            for k in (4.0, 8.0) for scene in ("point", "speckle")
            for angles in ("a8", "a1", "a1m20") for fnum in (FNUM, 2.0)]


def large_configs():
    """The largest configurations, run by make accuracy-large.

    The 4,096-row scenes fill the longest acquisition. Their point targets and one
    speckle field reach down to the deepest rows whose echoes the record holds
    whole. The other speckle field goes on below the record's end, as tissue does,
    so its echoes are cut off there. The 8-angle point scene is the one the RTL
    image run takes, with its deepest targets placed for the aperture alone.
    """
    configs = []
    for k in (4.0, 8.0):
        configs += [Config(scene, k, "a32") for scene in ("point", "speckle")]
        configs += [Config(scene, k, "a1", rows=LARGE_ROWS, to_record_end=True)
                    for scene in ("point", "speckle")]
        configs.append(Config("speckle", k, "a1", rows=LARGE_ROWS))
    configs.append(Config("point", 4.0, "a8", rows=LARGE_ROWS, aperture_end=True))

    # Half pitch: 32 angles, and every row of the longest acquisition
    for k in (4.0, 8.0):
        configs += [Config(scene, k, "a32", pitch=fixed.HALF) for scene in ("point", "speckle")]
        configs += [Config(scene, k, "a1", rows=LARGE_ROWS, to_record_end=True, pitch=fixed.HALF)
                    for scene in ("point", "speckle")]
    return configs


class Measurement:
    """The integer model of one filter on one scene."""

    def __init__(self, scene, filt, coef, eq, w, weight):
        """w and weight are the band of the prediction."""
        self.scene, self.filt = scene, filt
        result = fixed.beamform(scene.rf, scene.desc, coef, eq, filt=filt)
        self.pixels = result["pixels"]
        self.saturated = result["capture_saturated"] + result["output_saturated"]
        error_rows = np.sum((self.pixels - scene.reference) ** 2, axis=1)
        self.ratio = db(scene.signal / np.sum(error_rows))

        # The 32-row band with the lowest ratio, to show where a miss comes from. Bands
        # with less than a tenth of the mean signal are left out, because the gaps
        # between point targets hold almost none.
        signal_rows = np.sum(scene.reference ** 2, axis=1)
        self.error_rows, self.signal_rows = error_rows, signal_rows
        floor = 0.1 * BAND * signal_rows.mean()
        bands = [(db(signal_rows[r:r + BAND].sum() / error_rows[r:r + BAND].sum()), r)
                 for r in range(0, scene.rows, BAND)
                 if error_rows[r:r + BAND].sum() > 0 and signal_rows[r:r + BAND].sum() >= floor]
        self.worst_band, first = min(bands) if bands else (np.inf, 0)
        self.worst_rows = (scene.first_row + first, scene.first_row + min(first + BAND, scene.rows) - 1)

        common, channel = filtered_errors(filt.expand(coef) / 1024.0, eq / 1024.0,
                                          scene.delta[f"total{filt.phases}"],
                                          scene.delta[f"index{filt.phases}"], w, weight)
        samples, sums = scene.noise(coef, filt)
        self.noise = samples + sums
        self.predicted = db(1.0 / (common + (channel - common) / scene.gain + self.noise / scene.signal))

        self.width_diff = None
        if scene.scene == "point":
            self.widths = lateral_widths(self.pixels.astype(float), scene.targets, scene.rows,
                                         scene.first_row, scene.pitch)
            diff = np.abs(self.widths / scene.ref_widths - 1.0)
            self.width_diff = np.max(diff) if np.all(np.isfinite(diff)) else np.nan
            self.worst = int(np.nanargmax(diff)) if np.any(np.isfinite(diff)) else 0

    def width_text(self):
        if self.width_diff is None:
            return "-", "-"
        ref, fixed_width = self.scene.ref_widths[self.worst], self.widths[self.worst]
        return f"{ref:.3f}/{fixed_width:.3f}", f"{100 * self.width_diff:.2f}"


def analytic_check(rows):
    """Reference against the exact continuous echo (point targets, k = 4, one angle)."""
    k = 4.0
    targets = echo.point_targets(rows)
    length = acquisition_length(rows, k)
    x, z, amplitude = targets
    raw = echo.synthesize(x, z, amplitude, 0.0, k, length)
    scale = 6000.0 / np.abs(raw).max()
    rf = [np.clip(np.rint(raw * scale), -8192, 8191)]
    window = hann_window()
    grid = np.arange(rows)
    ref = reference.beamform(rf, ONE_ANGLE, k, FNUM, window, grid)
    exact = reference.beamform([None], ONE_ANGLE, k, FNUM, window, grid,
                               interpolator=lambda _: Analytic(targets, 0.0, k, scale))
    return db(np.sum(exact ** 2) / np.sum((ref - exact) ** 2))


def check_coefficients():
    """The committed coefficient file must match its generator; returns the float design too."""
    table, c = coefgen.design()
    with tempfile.TemporaryDirectory() as scratch:
        fresh = os.path.join(scratch, "coef.txt")
        coefgen.write(fresh, *coefgen.quantize(table, c))
        with open(coefgen.DEFAULT_PATH) as a, open(fresh) as b:
            same = a.read() == b.read()
    return same, table, c


# Report

def table(header, rows):
    widths = [max(len(str(r[i])) for r in [header] + rows) for i in range(len(header))]
    lines = ["  ".join(str(v).rjust(w) if i else str(v).ljust(w) for i, (v, w) in enumerate(zip(r, widths)))
             for r in [header] + rows]
    rule = "  ".join("-" * w for w in widths)
    return "\n".join([rule, lines[0], rule] + lines[1:] + [rule])


def fmt(value, digits=1):
    if value is None:
        return "-"
    return f"{value:.{digits}f}"


def verdict(misses, failures, passed):
    """Prints the closing MISS, FAIL or PASS lines and returns the exit code. A missed
    ratio alone exits 3, so that it can be told from a broken run."""
    for miss in misses:
        print("MISS:", miss)
    for failure in failures:
        print("FAIL:", failure)
    if not failures and not misses:
        print("PASS:", passed)
    if failures:
        return 1
    return 3 if misses else 0


def compare_filters(rows, coef, eq, table_float, c_float):
    """The error terms and the other filters on the k = 4 and k = 8 scenes at F = 1.

    Prints its tables and returns the notes on the other filters and the shipped
    filter's measurements by configuration name.
    """
    w, weight = coefgen.band()
    notes = []
    filters = [(SHIPPED, coef, eq)]
    for filt in COMPARED + (FORMER,):
        filters.append((filt, *coefgen.generate(filt=filt)))

    # Measured runs
    coarse, coarse_weight = coefgen.band(128)
    scenes = [Scene(scene, k, thetas, rows) for scene, k, thetas in CONFIGS]
    measured = {filt: [Measurement(s, filt, c, e, coarse, coarse_weight) for s in scenes]
                for filt, c, e in filters}
    main_scenes = {s.scene: s for s in scenes[:2]}

    def image(common, channel, scene):
        return db(1.0 / (common + (channel - common) / scene.gain))

    def term_row(name, common, channel, bias="-", largest="-"):
        return [name, bias, largest, fmt(db(1 / channel)), fmt(db(1 / common)),
                fmt(image(common, channel, main_scenes["speckle"])),
                fmt(image(common, channel, main_scenes["point"]))]

    # Filter terms, no delay rounding
    full_float = SHIPPED.mirror(table_float)
    full = SHIPPED.expand(coef) / 1024.0
    terms = []
    table_free, c_free = coefgen.design(equalizer=False, channels=1)
    terms.append(term_row(f"{SHIPPED} filter, phase by phase, no equalizer",
                          *coefgen.errors(SHIPPED.mirror(table_free), c_free, w, weight, rounding=False)))
    table_free, c_free = coefgen.design(equalizer=False, channels=64)
    terms.append(term_row(f"{SHIPPED} filter, joint for 64 channels, no equalizer",
                          *coefgen.errors(SHIPPED.mirror(table_free), c_free, w, weight, rounding=False)))
    table_free, c_free = coefgen.design(channels=64)
    terms.append(term_row(f"{SHIPPED} filter and equalizer, joint for 64 channels",
                          *coefgen.errors(SHIPPED.mirror(table_free), c_free, w, weight, rounding=False)))
    terms.append(term_row(f"{SHIPPED} filter and equalizer, joint for G = {coefgen.DESIGN_CHANNELS} (float)",
                          *coefgen.errors(full_float, c_float, w, weight, rounding=False)))
    terms.append(term_row("12-bit coefficients (change from float)",
                          *response_difference(full, eq / 1024.0, full_float, c_float, w, weight)))
    terms.append(term_row(f"{SHIPPED} filter and equalizer, 12-bit (the coefficient file)",
                          *coefgen.errors(full, eq / 1024.0, w, weight, rounding=False)))
    for filt, c, e in filters[1:]:
        role = "former" if filt == FORMER else "comparison"
        terms.append(term_row(f"{filt} filter and equalizer, 12-bit ({role})",
                              *coefgen.errors(filt.expand(c) / 1024.0, e / 1024.0, w, weight, rounding=False)))

    # Delay terms over the k = 4, 8-angle image
    delta = main_scenes["speckle"].delta
    delay_terms = [
        ("phase rounding to 1/64", "phase64"),
        ("phase rounding to 1/128 (comparison)", "phase128"),
        ("phase rounding to 1/16 (former)", "phase16"),
        ("receive delay, contract rounding", "rx"),
        ("receive delay, truncating root at 1/256 (contrast)", "rx_floor256"),
        ("receive delay, truncating root at 1/32 (contrast)", "rx_floor32"),
        ("transmit quantization", "tx"),
        ("total delay t64 as the contract computes it", "total64"),
        ("total delay t128 (comparison)", "total128"),
    ]
    for name, key in delay_terms:
        common, channel = delay_errors(delta[key], coarse, coarse_weight)
        terms.append(term_row(name, common, channel, f"{delta[key].mean() * 512:+.2f}",
                              f"{np.abs(delta[key]).max() * 128:.2f}"))
    for label, index in (("14-bit samples after the equalizer", 0), ("rounding in the sums and output", 1)):
        values = [fmt(db(main_scenes[s].signal / main_scenes[s].noise(coef, SHIPPED)[index]))
                  for s in ("speckle", "point")]
        terms.append([label, "-", "-", "-", "-"] + values)

    # Measured split of the two main runs, shipped filter
    split_rows = []
    common_f, channel_f = coefgen.errors(full, eq / 1024.0, w, weight, rounding=False)
    for name in ("point", "speckle"):
        s = main_scenes[name]
        m = measured[SHIPPED][scenes.index(s)]
        common_d, channel_d = delay_errors(s.delta["total64"], coarse, coarse_weight)
        common, channel = filtered_errors(full, eq / 1024.0, s.delta["total64"], s.delta["index64"],
                                          coarse, coarse_weight)
        delayed = s.model(reference.BandLimited, SHIPPED)
        filtered = s.model(lambda rf: reference.Polyphase(rf, full, eq / 1024.0), SHIPPED)
        samples, sums = s.noise(coef, SHIPPED)
        split_rows.append([name, "delays only", fmt(db(s.signal / np.sum((delayed - s.reference) ** 2))),
                           fmt(image(common_d, channel_d, s))])
        split_rows.append([name, "filter only", fmt(db(s.signal / np.sum((filtered - delayed) ** 2))),
                           fmt(image(common_f, channel_f, s))])
        split_rows.append([name, "delays and filter", fmt(db(s.signal / np.sum((filtered - s.reference) ** 2))),
                           fmt(image(common, channel, s))])
        split_rows.append([name, "integer rounding", fmt(db(s.signal / np.sum((m.pixels - filtered) ** 2))),
                           fmt(db(s.signal / (samples + sums)))])
        split_rows.append([name, "fixed against reference", fmt(m.ratio), fmt(m.predicted)])

    # Every filter on the comparison scenes; the shipped one is judged with the range
    config_rows = []
    for filt, _, _ in filters:
        for m in measured[filt]:
            s = m.scene
            width, width_diff = m.width_text()
            config_rows.append([str(filt), s.scene, f"{s.k:g}", len(s.thetas), s.length, s.shift,
                                fmt(db(s.gain)), fmt(m.predicted), fmt(m.ratio), width, width_diff,
                                m.saturated])
            if filt == SHIPPED:
                continue
            if m.width_diff is not None and not m.width_diff <= WIDTH_TOLERANCE:
                notes.append(f"{filt} {s}: width differs by {width_diff}%")
            if m.saturated:
                notes.append(f"{filt} {s}: saturated samples or pixels")
            if m.ratio < TARGET_DB and filt in COMPARED:
                notes.append(f"{filt} {s}: {m.ratio:.1f} dB is below {TARGET_DB:g} dB")

    check_db = analytic_check(rows)

    for filt, _, e in filters[1:]:
        print(f"{filt} filter: designed in this run, equalizer {' '.join(str(int(v)) for v in e)}.")
    print(f"Reference against the exact continuous echo (point targets, k = 4, 1 angle): {check_db:.1f} dB")
    print()
    print("Error terms (signal-to-error, dB). Bias in 1/512 sample, max error in 1/128 sample.")
    print("Image columns: k = 4, 8 angles, from common + (channel - common) / G.")
    print(table(["term", "bias", "max", "one channel", "common", "image speckle", "image point"], terms))
    print()
    print(f"Measured split, {SHIPPED} filter, k = 4, 8 angles (dB)")
    print(table(["scene", "step", "measured", "predicted"], split_rows))
    print()
    print(f"Fixed point against the reference, F = {FNUM:g}, {rows} rows (dB). G is the coherence gain "
          f"of the image.")
    print(table(["filter", "scene", "k", "angles", "L", "shift", "G", "predicted", "measured",
                 "width ref/fixed", "width diff %", "saturated"], config_rows))
    print()
    print("Measured ratio of every filter (dB)")
    print(table(["scene", "k", "angles"] + [str(filt) for filt, _, _ in filters],
                [[s.scene, f"{s.k:g}", len(s.thetas)] + [fmt(measured[filt][i].ratio) for filt, _, _ in filters]
                 for i, s in enumerate(scenes)]))
    for filt, _, _ in filters:
        ratios = [m.ratio for m in measured[filt]]
        widths = [m.width_diff for m in measured[filt] if m.width_diff is not None]
        print(f"{filt}: {min(ratios):.1f} to {max(ratios):.1f} dB, widths within {100 * max(widths):.2f}%")
    print()

    shipped = {}
    for (scene, k, thetas), m in zip(CONFIGS, measured[SHIPPED]):
        angles = "a8" if thetas is EIGHT_ANGLES else "a1"
        shipped[Config(scene, k, angles, rows=rows).name] = m
    return notes, shipped


def judge(config, m):
    """Failures and miss of one configuration of the shipped filter."""
    failures = []
    s = m.scene
    if not fixed.band_span_ok(s.desc):
        failures.append(f"{config.name}: the descriptor check would refuse this ensemble")
    if s.first_row + s.rows > fixed.MAX_ROWS:
        failures.append(f"{config.name}: rows past {fixed.MAX_ROWS}")
    if m.width_diff is not None and not m.width_diff <= WIDTH_TOLERANCE:
        failures.append(f"{config.name}: width differs by {m.width_text()[1]}%")
    if m.saturated:
        failures.append(f"{config.name}: saturated samples or pixels")
    miss = None
    if not m.ratio >= TARGET_DB:
        miss = f"{config.name}: {m.ratio:.1f} dB is below {TARGET_DB:g} dB"
    return failures, miss


def measure_range(config, coef, eq):
    """The shipped filter on one configuration, without the images, which are large."""
    coarse, coarse_weight = coefgen.band(128)
    m = Measurement(config.build(), SHIPPED, coef, eq, coarse, coarse_weight)
    m.pixels = None
    for name in ("rf", "ref_acc", "ref_power", "reference", "delta"):
        setattr(m.scene, name, None)
    return m


def tail_text(m):
    """Where the error of a missed image sits: without its last rows, and row by row."""
    first = m.scene.first_row
    without = ", ".join(f"{db(m.signal_rows[:-n].sum() / m.error_rows[:-n].sum()):.1f} dB without the last {n}"
                        for n in (3, 8, 32))
    last = ", ".join(f"{first + r} {db(m.signal_rows[r] / m.error_rows[r]):.1f}"
                     for r in range(m.scene.rows - 8, m.scene.rows))
    return f"{without} rows. Last rows (dB): {last}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rows", type=int, default=ROWS, help="rows of the images that start at row 0")
    parser.add_argument("--coef", default=coefgen.DEFAULT_PATH, help="coefficient file to evaluate")
    parser.add_argument("--jobs", type=int, default=1,
                        help="processes for the range configurations (CPU time is budgeted for one)")
    parser.add_argument("--set", choices=("range", "large", "all"), default="range",
                        help="range: the filter comparison and the operating range (make accuracy); "
                             "large: 32 angles and 4,096 rows (make accuracy-large); all: both")
    args = parser.parse_args()
    start, start_cpu = time.time(), time.process_time()
    failures = []
    misses = []
    notes = []

    same, table_float, c_float = check_coefficients()
    if not same:
        failures.append(f"{coefgen.CASE} differs from what {coefgen.COMMAND} writes")
    coef, eq = coefgen.read(args.coef)

    print(f"Grids of 128 columns and, at half pitch, 256 columns, Hann window, "
          f"{echo.CENTER / 1e6:g} MHz pulse at {echo.BANDWIDTH:.0%} bandwidth, {echo.FS / 1e6:g} MSPS")
    print(f"{SHIPPED} filter: {os.path.relpath(args.coef, coefgen.ROOT)}, equalizer "
          f"{' '.join(str(int(v)) for v in eq)}. {coefgen.CASE} "
          f"{'matches' if same else 'DIFFERS from'} its generator.")

    configs = []
    done = {}
    if args.set in ("range", "all"):
        notes, done = compare_filters(args.rows, coef, eq, table_float, c_float)
        configs += range_configs() + half_configs()
    if args.set in ("large", "all"):
        configs += large_configs()
    configs = [replace(c, rows=args.rows) if c.rows == ROWS and not c.first_row else c for c in configs]

    # Every configuration of the range, shipped filter
    pending = [c for c in configs if c.name not in done]
    if args.jobs > 1:
        with multiprocessing.Pool(args.jobs) as pool:
            results = pool.starmap(measure_range, [(c, coef, eq) for c in pending])
            pool.close()
            pool.join()
    else:
        results = [measure_range(c, coef, eq) for c in pending]
    done.update(zip((c.name for c in pending), results))
    range_rows = []
    ratios = []
    for config in configs:
        m = done[config.name]
        s = m.scene
        problems, miss = judge(config, m)
        failures += problems
        if miss:
            misses.append(miss)
            notes.append(f"{config.name}: " + tail_text(m))
        ratios.append((m.ratio, config.name))
        width, width_diff = m.width_text()
        result = "FAIL" if problems else ("MISS" if miss else "pass")
        range_rows.append([config.name, s.scene, "half" if s.pitch == fixed.HALF else "full", f"{s.k:g}",
                           len(s.thetas), config.angles, f"{s.fnum:g}",
                           f"{s.first_row}-{s.first_row + s.rows - 1}", s.length, s.shift, fmt(db(s.gain)),
                           fmt(m.predicted), fmt(m.ratio), fmt(m.ratio - TARGET_DB, 2),
                           f"{m.worst_rows[0]}-{m.worst_rows[1]} {fmt(m.worst_band)}",
                           width, width_diff, m.saturated, result])

    angle_text = ", ".join(f"{name} {len(thetas)} from {np.rad2deg(thetas[0]):+g} to {np.rad2deg(thetas[-1]):+g}"
                           if len(thetas) > 1 else f"{name} {np.rad2deg(thetas[0]):+g}"
                           for name, thetas in ANGLE_SETS.items())
    print(f"Operating range, {SHIPPED} filter (dB). Angle sets (degrees): {angle_text}.")
    print("Margin is measured minus the target. Worst rows: the 32-row band with the lowest ratio.")
    print(table(["configuration", "scene", "pitch", "k", "angles", "set", "F", "rows", "L", "shift", "G", "predicted",
                 "measured", "margin", "worst rows", "width ref/fixed", "width diff %", "saturated",
                 "result"], range_rows))
    worst, name = min(ratios)
    print(f"{len(configs)} configurations, worst {name} at {worst:.2f} dB, margin {worst - TARGET_DB:+.2f} dB")
    print()
    cpu = time.process_time() - start_cpu
    if args.jobs > 1:
        children = os.times()
        cpu += children.children_user + children.children_system
    print(f"Run time {time.time() - start:.0f} s, CPU time {cpu:.0f} s")

    for note in notes:
        print("NOTE:", note)
    return verdict(misses, failures, f"every image of the {SHIPPED} filter at least {TARGET_DB:g} dB "
                   f"above its error, widths within {WIDTH_TOLERANCE:.0%}")


if __name__ == "__main__":
    sys.exit(main())
