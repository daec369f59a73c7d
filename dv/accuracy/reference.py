"""Double-precision delay-and-sum with exact delays and band-limited interpolation."""

import numpy as np

NUM_CHANNELS = 128
HALF_APERTURE = 32
WINDOW_TAPS = 64

# Band-limited interpolation: the record, with zeros around it, is upsampled by
# UPSAMPLE through the FFT (nothing above the original Nyquist frequency), and
# the fine grid is read with a 4-point Lagrange interpolator. On speckle RF this
# matches a direct sinc sum over the record to 95 dB or better.
UPSAMPLE = 16
MARGIN = 64


class BandLimited:
    """Band-limited interpolant of each channel's record, zero outside it."""

    def __init__(self, rf):
        rf = np.asarray(rf, dtype=np.float64)
        channels, self.length = rf.shape
        size = -(-(self.length + 2 * MARGIN) // 64) * 64
        padded = np.zeros((channels, size))
        padded[:, MARGIN:MARGIN + self.length] = rf

        spectrum = np.fft.rfft(padded, axis=1)
        spectrum[:, -1] *= 0.5
        fine = np.zeros((channels, size * UPSAMPLE // 2 + 1), dtype=complex)
        fine[:, :spectrum.shape[1]] = spectrum
        self.fine = np.fft.irfft(fine, size * UPSAMPLE, axis=1) * UPSAMPLE

    def __call__(self, channel, t):
        """Values of one channel's record at times t (samples)."""
        fine = self.fine[channel]
        position = (t + MARGIN) * UPSAMPLE
        base = np.clip(np.floor(position), 1, fine.size - 3)
        f = position - base
        index = base.astype(np.int64)

        # 4-point Lagrange over fine samples base - 1 .. base + 2
        w0 = -f * (f - 1.0) * (f - 2.0) / 6.0
        w1 = (f + 1.0) * (f - 1.0) * (f - 2.0) / 2.0
        w2 = -(f + 1.0) * f * (f - 2.0) / 2.0
        w3 = (f + 1.0) * f * (f - 1.0) / 6.0
        value = (w0 * np.take(fine, index - 1) + w1 * np.take(fine, index)
                 + w2 * np.take(fine, index + 1) + w3 * np.take(fine, index + 2))
        inside = (t > -MARGIN / 2) & (t < self.length + MARGIN / 2)
        return np.where(inside, value, 0.0)


class Polyphase:
    """Float model of the equalizer and the phase filter, for splitting the error budget.

    coef holds every phase (phases x taps). The delay must already be a multiple
    of one phase step.
    """

    def __init__(self, rf, coef, equalizer=(1.0, 0.0, 0.0)):
        rf = np.asarray(rf, dtype=np.float64)
        channels, self.length = rf.shape
        c0, c1, c2 = equalizer
        padded = np.zeros((channels, self.length + 4))
        padded[:, 2:-2] = rf
        eq = (c0 * rf + c1 * (padded[:, 1:-3] + padded[:, 3:-1])
              + c2 * (padded[:, 0:-4] + padded[:, 4:]))
        self.coef = np.asarray(coef, dtype=np.float64)
        self.phases, self.taps = self.coef.shape
        self.lead = self.taps // 2 - 1
        self.pad = self.taps
        self.samples = np.zeros((channels, self.length + 2 * self.pad))
        self.samples[:, self.pad:-self.pad] = eq

    def __call__(self, channel, t):
        fine = np.rint(t * self.phases).astype(np.int64)
        n, phase = fine // self.phases, fine % self.phases
        first = np.clip(n - self.lead, -self.pad, self.length) + self.pad
        value = np.zeros(t.shape)
        for j in range(self.taps):
            value += self.coef[phase, j] * np.take(self.samples[channel], first + j)
        return value


def exact_delay(theta, k, t0, rows):
    """Delay function (columns, offsets) -> samples (pairs x rows), for one angle."""
    c_ref = 0.0 if np.sin(theta) >= 0.0 else NUM_CHANNELS - 1.0
    rows = np.asarray(rows, dtype=np.float64)
    columns = np.arange(NUM_CHANNELS)[:, None]
    offsets = np.arange(-HALF_APERTURE, HALF_APERTURE)[:, None]
    tx = rows[None, :] * np.cos(theta) / 2.0 + (columns - c_ref) * k * np.sin(theta) - t0
    rx = np.sqrt(rows[None, :] ** 2 / 4.0 + (offsets * k) ** 2)

    def delay(columns, offsets):
        return tx[columns] + rx[offsets + HALF_APERTURE]

    return delay


def half_width(fnum, k, rows):
    """Largest |d| with |d| 4 F k <= r, capped at the 64-element aperture."""
    rows = np.asarray(rows, dtype=np.float64)
    m = np.arange(1, HALF_APERTURE + 1, dtype=np.float64)
    return np.count_nonzero(m[None, :] * 4.0 * fnum * k <= rows[:, None], axis=1)


def weights(window, half, d):
    window = np.asarray(window, dtype=np.float64)
    index = np.floor(32.0 * (2.0 * (d + half) + 1.0) / (2.0 * half + 1.0)).astype(np.int64)
    inside = abs(d) <= half
    return np.where(inside, window[np.clip(index, 0, WINDOW_TAPS - 1)], 0.0)


def beamform_angle(interpolator, delay, half, window):
    """Column sums (columns x rows) of one angle, weights scaled by 1/512 as in the datapath.

    Also returns the sum of the squared contributions, which measures how much of
    the image adds up coherently.
    """
    offsets = np.arange(-HALF_APERTURE, HALF_APERTURE)
    w = np.stack([weights(window, half, d) for d in offsets]) / 512.0
    column_sum = np.zeros((NUM_CHANNELS, half.size))
    power = np.zeros((NUM_CHANNELS, half.size))

    # Channel by channel, so the interpolator reads one channel's record at a time
    for e in range(NUM_CHANNELS):
        serves = (e - offsets >= 0) & (e - offsets < NUM_CHANNELS)
        columns = e - offsets[serves]
        value = interpolator(e, delay(columns, offsets[serves])) * w[serves]
        column_sum[columns] += value
        power[columns] += value * value
    return column_sum, power


def beamform(rf, thetas, k, fnum, window, rows, t0=0.0, shift=0,
             interpolator=BandLimited, delays=None, power=False):
    """Compounded image (rows x columns) divided by 2^shift.

    `delays`, when given, holds one delay function per angle in place of the
    exact delays. With `power`, the summed squared contributions (same scale)
    are returned as well.
    """
    rows = np.asarray(rows)
    half = half_width(fnum, k, rows)
    acc = np.zeros((NUM_CHANNELS, rows.size))
    energy = np.zeros((NUM_CHANNELS, rows.size))
    for angle, theta in enumerate(thetas):
        delay = exact_delay(theta, k, t0, rows) if delays is None else delays[angle]
        column_sum, column_power = beamform_angle(interpolator(rf[angle]), delay, half, window)
        acc += column_sum
        energy += column_power
    scale = float(1 << shift)
    if power:
        return acc.T / scale, energy.T / (scale * scale)
    return acc.T / scale
