"""Analytic plane-wave echo model of a 128-element linear array."""

import numpy as np

NUM_ELEMENTS = 128
FS = 62.5e6
CENTER = 15.625e6
BANDWIDTH = 0.6  # fractional, at -6 dB of the amplitude spectrum
SAMPLE_MAX = 8191

# Pulse in sample units: exp(-A t^2) cos(W0 t), t in samples
W0 = 2.0 * np.pi * CENTER / FS
A = -((np.pi * (CENTER / FS) * BANDWIDTH) ** 2) / (4.0 * np.log(10.0 ** (-6.0 / 20.0)))

# The envelope is below -115 dB past 13 samples, so the pulse is cut there.
PULSE_HALF = 13


def pulse(t):
    return np.exp(-A * t * t) * np.cos(W0 * t)


def pulse_spectrum(w):
    """Amplitude spectrum of the pulse at w radians per sample (unit peak)."""
    w = np.asarray(w, dtype=float)
    return np.exp(-((w - W0) ** 2) / (4.0 * A)) + np.exp(-((w + W0) ** 2) / (4.0 * A))


def reference_column(theta):
    return 0.0 if np.sin(theta) >= 0.0 else float(NUM_ELEMENTS - 1)


def transmit_delay(x, z, theta, k):
    return z * np.cos(theta) / 2.0 + (x - reference_column(theta)) * k * np.sin(theta)


def receive_delay(x, z, element, k):
    return np.sqrt(z * z / 4.0 + ((element - x) * k) ** 2)


def _pulse_rows(fraction, taps):
    """pulse(j - fraction) for every tap j (taps x scatterers).

    Exp and cos are taken per scatterer and per tap, never per sample, because
    they would otherwise take most of the budget's run time.
    """
    carrier = (np.cos(W0 * taps)[:, None] * np.cos(W0 * fraction)
               + np.sin(W0 * taps)[:, None] * np.sin(W0 * fraction))
    step = np.exp(2.0 * A * fraction)
    growth = np.empty((taps.size, fraction.size))
    growth[0] = np.exp(2.0 * A * fraction * taps[0])
    for j in range(1, taps.size):
        growth[j] = growth[j - 1] * step
    return np.exp(-A * taps * taps)[:, None] * np.exp(-A * fraction * fraction) * growth * carrier


def synthesize(x, z, amplitude, theta, k, length):
    """Float RF (elements x length) of scatterers at (x columns, z rows)."""
    x = np.asarray(x, dtype=float)
    z = np.asarray(z, dtype=float)
    amplitude = np.asarray(amplitude, dtype=float)
    tx = transmit_delay(x, z, theta, k)
    taps = np.arange(-PULSE_HALF, PULSE_HALF + 2)
    rf = np.zeros((NUM_ELEMENTS, length))

    for element in range(NUM_ELEMENTS):
        delay = tx + receive_delay(x, z, element, k)
        start = np.floor(delay)
        values = amplitude * _pulse_rows(delay - start, taps.astype(float))
        rows = start.astype(np.int64) + taps[:, None]
        keep = (rows >= 0) & (rows < length)
        rf[element] = np.bincount(rows[keep], weights=values[keep], minlength=length)

    return rf


def last_arrival(z_max, theta_max, k):
    """Latest echo of a scatterer up to z_max rows, plus the pulse tail."""
    tx = z_max / 2.0 + (NUM_ELEMENTS - 1) * k * abs(np.sin(theta_max))
    rx = np.sqrt(z_max * z_max / 4.0 + ((NUM_ELEMENTS - 1) * k) ** 2)
    return tx + rx + PULSE_HALF + 2


POINT_DEPTHS = (0.22, 0.52, 0.82)
POINT_COLUMNS = (24.0, 64.0, 104.0)
HALF_POINT_COLUMNS = (24.0, 64.5, 104.0)


def point_targets(rows, first_row=0, depths=POINT_DEPTHS, bottom=None, columns=POINT_COLUMNS):
    """A grid of unit targets at lateral positions `columns` (element pitches), at
    fractions `depths` of the image.

    `bottom`, when given, adds a row of targets at that depth.
    """
    lateral = list(columns)
    depth = [first_row + round(rows * f) for f in depths]
    if bottom is not None:
        depth.append(int(np.floor(bottom)))
    x, z = np.meshgrid(lateral, depth)
    return x.ravel(), z.ravel().astype(float), np.ones(x.size)


SPECKLE_LEFT, SPECKLE_RIGHT = -8.0, NUM_ELEMENTS + 7.0


def deepest(length, theta_max, k, reach):
    """Deepest row (round-trip samples) whose echo on an element `reach` columns away,
    at steering up to theta_max, ends inside a record of `length` samples."""
    end = length - 1 - PULSE_HALF - 2 - reach * k * abs(np.sin(theta_max))
    lateral = reach * k
    return (end * end - lateral * lateral) / end


def speckle(rows, density=0.06, seed=1, first_row=0, bottom=None):
    """Uniform random scatterers with Gaussian amplitudes over the image.

    An image that starts below row 0 also gets scatterers up to 48 rows above it,
    whose echoes reach its top rows through the outer elements. `bottom`, when
    given, is the depth of the deepest scatterers.
    """
    rng = np.random.default_rng(seed)
    x_lo, x_hi = SPECKLE_LEFT, SPECKLE_RIGHT
    z_lo = 16.0 if first_row == 0 else first_row - 48.0
    z_hi = first_row + rows + 24.0 if bottom is None else bottom
    count = int(density * (x_hi - x_lo) * (z_hi - z_lo))
    x = rng.uniform(x_lo, x_hi, count)
    z = rng.uniform(z_lo, z_hi, count)
    return x, z, rng.standard_normal(count)


def acquire(scatterers, thetas, k, length, peak=6000):
    """14-bit RF of every angle, scaled together so the largest sample is `peak`."""
    x, z, amplitude = scatterers
    rf = [synthesize(x, z, amplitude, theta, k, length) for theta in thetas]
    scale = peak / max(np.abs(r).max() for r in rf)
    return [np.clip(np.rint(r * scale), -SAMPLE_MAX - 1, SAMPLE_MAX).astype(np.int64) for r in rf]
