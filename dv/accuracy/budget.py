#!/usr/bin/env python3
"""Accuracy of the fixed-point datapath against the double-precision reference."""

import argparse
import os
import sys
import tempfile
import time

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


def db(ratio):
    return 10.0 * np.log10(ratio)


def hann_window():
    i = np.arange(fixed.WINDOW_TAPS)
    return np.rint(1023 * (0.5 - 0.5 * np.cos(2 * np.pi * (i + 0.5) / fixed.WINDOW_TAPS))).astype(np.int64)


def acquisition_length(rows, k):
    return min(fixed.MAX_ROWS, int(np.ceil(echo.last_arrival(rows + 24, np.deg2rad(20.0), k) / 64.0)) * 64)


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


def delay_samples(desc, k, thetas, rows, count=2000, seed=3):
    """Samples of each delay error over the pixels and offsets of the image."""
    rng = np.random.default_rng(seed)
    rows = np.asarray(rows)
    dsq = np.asarray(fixed.dsq_table(desc.k), dtype=np.int64)
    operand = (rows[None, :].astype(np.int64) ** 2 << 14) + dsq[:, None]
    m = np.arange(fixed.HALF_APERTURE + 1)[:, None]
    rx_exact = np.sqrt(rows[None, :] ** 2 / 4.0 + (m * k) ** 2)
    rx8 = fixed.receive(desc.k, rows)
    root = fixed.isqrt(operand)

    samples = {"rx": [], "rx_floor256": [], "rx_floor32": [], "tx": [], "total": [], "phase": []}
    for angle, theta in enumerate(thetas):
        _, tx8 = fixed.transmit(desc, angle, rows)
        c = rng.integers(0, fixed.NUM_CHANNELS, count)
        d = rng.integers(-fixed.HALF_APERTURE, fixed.HALF_APERTURE, count)
        i = rng.integers(0, rows.size, count)
        c_ref = 0.0 if np.sin(theta) >= 0.0 else fixed.NUM_CHANNELS - 1.0
        tx_exact = rows[i] * np.cos(theta) / 2.0 + (c - c_ref) * k * np.sin(theta)
        rx = rx_exact[np.abs(d), i]
        t16 = (tx8[c, i] - desc.t0 + 8 + rx8[np.abs(d), i]) >> 4
        samples["rx"].append(rx8[np.abs(d), i] / 256.0 - rx)
        samples["rx_floor256"].append(root[np.abs(d), i] / 256.0 - rx)
        samples["rx_floor32"].append((root[np.abs(d), i] >> 3) / 32.0 - rx)
        samples["tx"].append(tx8[c, i] / 256.0 - tx_exact)
        samples["total"].append(t16 / 16.0 - (tx_exact + rx - desc.t0 / 256.0))
        exact = tx_exact + rx
        samples["phase"].append(np.rint(exact * 16.0) / 16.0 - exact)
    return {name: np.concatenate(v) for name, v in samples.items()}


def response_difference(h1, c1, h2, c2, w, weight):
    """Common and one-channel energy of the difference of two filter sets."""
    e1 = coefgen.equalizer_basis(w) @ c1
    e2 = coefgen.equalizer_basis(w) @ c2
    diff = e1 * coefgen.aligned(h1, w) - e2 * coefgen.aligned(h2, w)
    common = np.sum(weight * np.abs(coefgen.rounding_factor(w) * diff.mean(axis=0)) ** 2)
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


def lateral_widths(image, targets, rows):
    """-6 dB lateral width (columns) of each point target from the envelope."""
    envelope = np.abs(hilbert(image, axis=0))
    level = 10.0 ** (-6.0 / 20.0)
    widths = []
    for x, z in zip(targets[0], targets[1]):
        r0, r1 = max(0, int(z) - 6), min(rows, int(z) + 7)
        profile = envelope[r0:r1].max(axis=0)
        peak = int(round(x))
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
        widths.append(edges[1] - edges[0])
    return np.array(widths)


class Run:
    """One scene, k and angle set through both beamformers."""

    def __init__(self, scene, k, thetas, coef, eq, rows):
        self.scene, self.k, self.thetas, self.rows = scene, k, thetas, rows
        self.targets = echo.point_targets(rows) if scene == "point" else echo.speckle(rows)
        self.length = acquisition_length(rows, k)
        self.window = hann_window()
        self.rf = echo.acquire(self.targets, thetas, k, self.length)

        grid = np.arange(rows)
        self.ref_acc, self.ref_power = reference.beamform(
            self.rf, thetas, k, FNUM, self.window, grid, power=True)
        self.shift = max(0, int(np.ceil(np.log2(np.abs(self.ref_acc).max() / OUTPUT_PEAK))))
        self.desc = fixed.make_descriptor(thetas, k, FNUM, self.window, row_count=rows,
                                          out_shift=self.shift)
        result = fixed.beamform(self.rf, self.desc, coef, eq)
        self.pixels = result["pixels"]
        self.acc = result["acc"]
        self.capture_saturated = result["capture_saturated"]
        self.output_saturated = result["output_saturated"]

        self.reference = self.ref_acc / float(1 << self.shift)
        self.ratio = db(np.sum(self.reference ** 2) / np.sum((self.pixels - self.reference) ** 2))
        self.gain = np.sum(self.ref_acc ** 2) / np.sum(self.ref_power)
        if scene == "point":
            self.ref_widths = lateral_widths(self.reference, self.targets, rows)
            self.fixed_widths = lateral_widths(self.pixels.astype(float), self.targets, rows)

    def contract_delays(self):
        grid = np.arange(self.rows)
        rx8 = fixed.receive(self.desc.k, grid)
        delays = []
        for angle in range(len(self.thetas)):
            _, tx8 = fixed.transmit(self.desc, angle, grid)

            def delay(columns, offsets, base=tx8 - self.desc.t0 + 8):
                return ((base[columns] + rx8[np.abs(offsets)]) >> 4) / 16.0
            delays.append(delay)
        return delays

    def model(self, interpolator):
        """Float beamformer at the contract's delays, in output units."""
        acc = reference.beamform(self.rf, self.thetas, self.k, FNUM, self.window, np.arange(self.rows),
                                 interpolator=interpolator, delays=self.contract_delays())
        return acc / float(1 << self.shift)

    def noise(self, coef):
        """Predicted energy (output units) of rounding noise: 14-bit samples, then sums."""
        rows = np.arange(self.rows)
        half = fixed.half_width(fixed.thresholds(self.desc.fnum, self.desc.k), rows)
        weight_sq = np.zeros((fixed.NUM_CHANNELS, self.rows))
        count = np.zeros((fixed.NUM_CHANNELS, self.rows))
        for d in range(-fixed.HALF_APERTURE, fixed.HALF_APERTURE):
            w, _, _ = fixed.weights(self.desc.window, half, d)
            columns = np.arange(max(0, -d), min(fixed.NUM_CHANNELS, fixed.NUM_CHANNELS - d))
            weight_sq[columns] += (w / 512.0) ** 2
            count[columns] += w > 0
        angles = len(self.thetas)
        tap_gain = np.mean(np.sum((np.asarray(coef) / 1024.0) ** 2, axis=1))
        scale = 4.0 ** self.shift
        samples = angles * np.sum(weight_sq) * tap_gain / 12.0 / scale
        sums = (angles * (np.sum(weight_sq) * (1.0 / 768 + 1.0 / 12) + np.sum(count) / 12.0) / scale
                + (self.rows * fixed.NUM_CHANNELS / 12.0 if self.shift else 0.0))
        return samples, sums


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
    h, c = coefgen.design()
    with tempfile.TemporaryDirectory() as scratch:
        fresh = os.path.join(scratch, "coef.txt")
        coefgen.write(fresh, *coefgen.quantize(h, c))
        with open(coefgen.DEFAULT_PATH) as a, open(fresh) as b:
            same = a.read() == b.read()
    return same, h, c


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


def describe(run):
    return f"{run.scene} k={run.k:g} {len(run.thetas)} angle{'s' if len(run.thetas) > 1 else ''}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rows", type=int, default=ROWS)
    parser.add_argument("--coef", default=coefgen.DEFAULT_PATH, help="coefficient file to evaluate")
    args = parser.parse_args()
    start = time.time()
    failures = []
    misses = []

    same, h_float, c_float = check_coefficients()
    coef, eq = coefgen.read(args.coef)
    if not same:
        failures.append(f"{coefgen.CASE} differs from what {coefgen.COMMAND} writes")
    w, weight = coefgen.band()

    # Measured runs
    configs = [("point", 4.0, EIGHT_ANGLES), ("speckle", 4.0, EIGHT_ANGLES),
               ("point", 4.0, ONE_ANGLE), ("speckle", 4.0, ONE_ANGLE),
               ("point", 8.0, EIGHT_ANGLES), ("speckle", 8.0, EIGHT_ANGLES),
               ("point", 8.0, ONE_ANGLE), ("speckle", 8.0, ONE_ANGLE)]
    runs = [Run(scene, k, thetas, coef, eq, args.rows) for scene, k, thetas in configs]
    main_runs = {run.scene: run for run in runs[:2]}

    # Filter terms, no delay rounding
    sets = []
    h, c = coefgen.design(joint=False, equalizer=False)
    sets.append(("4-tap filter, phase by phase, no equalizer", coefgen.errors(h, c, w, weight, rounding=False)))
    h, c = coefgen.design(joint=True, equalizer=False, channels=64)
    sets.append(("4-tap filter, joint for 64 channels, no equalizer",
                 coefgen.errors(h, c, w, weight, rounding=False)))
    h, c = coefgen.design(joint=True, equalizer=True, channels=64)
    sets.append(("4-tap filter and equalizer, joint for 64 channels",
                 coefgen.errors(h, c, w, weight, rounding=False)))
    sets.append((f"4-tap filter and equalizer, joint for G = {coefgen.DESIGN_CHANNELS} (float)",
                 coefgen.errors(h_float, c_float, w, weight, rounding=False)))
    sets.append(("12-bit coefficients (change from float)",
                 response_difference(coef / 1024.0, eq / 1024.0, h_float, c_float, w, weight)))
    sets.append(("4-tap filter and equalizer, 12-bit (the coefficient file)",
                 coefgen.errors(coef / 1024.0, eq / 1024.0, w, weight, rounding=False)))
    sets.append(("Lagrange cubic, no equalizer (contrast)",
                 coefgen.errors(coefgen.cubic() / 1024.0, np.array([1.0, 0.0, 0.0]), w, weight, rounding=False)))

    # Delay terms over the k = 4, 8-angle image
    run = main_runs["speckle"]
    delta = delay_samples(run.desc, run.k, run.thetas, np.arange(args.rows))
    delay_terms = [
        ("phase rounding to 1/16", "phase"),
        ("receive delay, contract rounding", "rx"),
        ("receive delay, truncating root at 1/256 (contrast)", "rx_floor256"),
        ("receive delay, truncating root at 1/32 (contrast)", "rx_floor32"),
        ("transmit quantization", "tx"),
        ("total delay as the contract computes it", "total"),
    ]

    term_rows = []

    def image(common, channel, run):
        return db(1.0 / (common + (channel - common) / run.gain))

    for name, (common, channel) in sets:
        term_rows.append([name, "-", "-", fmt(db(1 / channel)), fmt(db(1 / common)),
                          fmt(image(common, channel, main_runs["speckle"])),
                          fmt(image(common, channel, main_runs["point"]))])
    coarse, coarse_weight = coefgen.band(128)
    for name, key in delay_terms:
        common, channel = delay_errors(delta[key], coarse, coarse_weight)
        term_rows.append([name, f"{delta[key].mean() * 512:+.2f}", f"{np.abs(delta[key]).max() * 128:.2f}",
                          fmt(db(1 / channel)), fmt(db(1 / common)),
                          fmt(image(common, channel, main_runs["speckle"])),
                          fmt(image(common, channel, main_runs["point"]))])
    for label, index in (("14-bit samples after the equalizer", 0), ("rounding in the sums and output", 1)):
        values = []
        for scene in ("speckle", "point"):
            r = main_runs[scene]
            values.append(fmt(db(np.sum(r.reference ** 2) / r.noise(coef)[index])))
        term_rows.append([label, "-", "-", "-", "-"] + values)

    # Measured split of the two main runs
    split_rows = []
    for scene in ("speckle", "point"):
        r = main_runs[scene]
        signal = np.sum(r.reference ** 2)
        delayed = r.model(reference.BandLimited)
        filtered = r.model(lambda rf: reference.FourTap(rf, coef / 1024.0, eq / 1024.0))
        common, channel = coefgen.errors(coef / 1024.0, eq / 1024.0, w, weight)
        common_d, channel_d = delay_errors(delta["total"], coarse, coarse_weight)
        common_f, channel_f = coefgen.errors(coef / 1024.0, eq / 1024.0, w, weight, rounding=False)
        split_rows.append([scene, "delays only", fmt(db(signal / np.sum((delayed - r.reference) ** 2))),
                           fmt(image(common_d, channel_d, r))])
        split_rows.append([scene, "filter only", fmt(db(signal / np.sum((filtered - delayed) ** 2))),
                           fmt(image(common_f, channel_f, r))])
        split_rows.append([scene, "delays and filter", fmt(db(signal / np.sum((filtered - r.reference) ** 2))),
                           fmt(image(common, channel, r))])
        samples, sums = r.noise(coef)
        split_rows.append([scene, "integer rounding", fmt(db(signal / np.sum((r.pixels - filtered) ** 2))),
                           fmt(db(signal / (samples + sums)))])
        split_rows.append([scene, "fixed against reference", fmt(r.ratio),
                           fmt(db(1.0 / (common + (channel - common) / r.gain + (samples + sums) / signal)))])

    # Every configuration
    config_rows = []
    for r in runs:
        common, channel = coefgen.errors(coef / 1024.0, eq / 1024.0, w, weight)
        samples, sums = r.noise(coef)
        predicted = db(1.0 / (common + (channel - common) / r.gain + (samples + sums) / np.sum(r.reference ** 2)))
        if r.scene == "point":
            diff = np.abs(r.fixed_widths / r.ref_widths - 1.0)
            worst = int(np.nanargmax(diff)) if np.all(np.isfinite(diff)) else 0
            width = f"{r.ref_widths[worst]:.3f}/{r.fixed_widths[worst]:.3f}"
            width_diff = f"{100 * np.max(diff):.2f}" if np.all(np.isfinite(diff)) else "nan"
            if not np.all(np.isfinite(diff)) or np.max(diff) > WIDTH_TOLERANCE:
                failures.append(f"{describe(r)}: width differs by {width_diff}%")
        else:
            width, width_diff = "-", "-"
        config_rows.append([r.scene, f"{r.k:g}", len(r.thetas), r.length, r.shift, fmt(db(r.gain)),
                            fmt(predicted), fmt(r.ratio), width, width_diff,
                            r.capture_saturated + r.output_saturated])
        if r.ratio < TARGET_DB:
            misses.append(f"{describe(r)}: {r.ratio:.1f} dB is below {TARGET_DB:g} dB")
        if r.capture_saturated or r.output_saturated:
            failures.append(f"{describe(r)}: saturated samples or pixels")

    check_db = analytic_check(args.rows)

    print(f"Grid 128 columns x {args.rows} rows, F = {FNUM:g}, Hann window, "
          f"{echo.CENTER / 1e6:g} MHz pulse at {echo.BANDWIDTH:.0%} bandwidth, {echo.FS / 1e6:g} MSPS")
    print(f"Coefficients {os.path.relpath(args.coef, coefgen.ROOT)}, equalizer "
          f"{' '.join(str(int(v)) for v in eq)}. {coefgen.CASE} "
          f"{'matches' if same else 'DIFFERS from'} its generator.")
    print(f"Reference against the exact continuous echo (point targets, k = 4, 1 angle): {check_db:.1f} dB")
    print()
    print("Error terms (signal-to-error, dB). Bias in 1/512 sample, max error in 1/128 sample.")
    print("Image columns: k = 4, 8 angles, from common + (channel - common) / G.")
    print(table(["term", "bias", "max", "one channel", "common", "image speckle", "image point"], term_rows))
    print()
    print("Measured split, k = 4, 8 angles (dB)")
    print(table(["scene", "step", "measured", "predicted"], split_rows))
    print()
    print("Fixed point against the reference (dB). G is the coherence gain of the image.")
    print(table(["scene", "k", "angles", "L", "shift", "G", "predicted", "measured",
                 "width ref/fixed", "width diff %", "saturated"], config_rows))
    print()
    print(f"Run time {time.time() - start:.0f} s")

    for miss in misses:
        print("MISS:", miss)
    for failure in failures:
        print("FAIL:", failure)
    if not failures and not misses:
        print(f"PASS: every image at least {TARGET_DB:g} dB above its error, widths within "
              f"{WIDTH_TOLERANCE:.0%}")
    # A missed ratio alone exits 3, so that it can be told from a broken run
    if failures:
        return 1
    return 3 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
