"""Double-precision delay-and-sum with exact delays and band-limited interpolation."""

import numpy as np

NUM_CHANNELS = 128
# Offsets D from a column to its elements, in half pitches
APERTURE = 64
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


def grid(pitch):
    """Grid columns and their offsets D (half pitches) to elements, as in the datapath."""
    columns = NUM_CHANNELS << pitch
    offsets = np.arange(-APERTURE, APERTURE, 2 if pitch == 0 else 1)
    return columns, offsets


def column_of(element, offsets, pitch):
    return element - offsets // 2 if pitch == 0 else 2 * element - offsets


def exact_delay(theta, k, t0, rows, pitch=0):
    """Delay function (grid columns, offsets D) -> samples (pairs x rows), for one angle."""
    c_ref = 0.0 if np.sin(theta) >= 0.0 else NUM_CHANNELS - 1.0
    rows = np.asarray(rows, dtype=np.float64)
    columns, _ = grid(pitch)
    position = np.arange(columns)[:, None] / float(1 << pitch)
    distance = np.arange(APERTURE + 1)[:, None] / 2.0
    tx = rows[None, :] * np.cos(theta) / 2.0 + (position - c_ref) * k * np.sin(theta) - t0
    rx = np.sqrt(rows[None, :] ** 2 / 4.0 + (distance * k) ** 2)

    def delay(columns, offsets):
        return tx[columns] + rx[np.abs(offsets)]

    return delay


def half_width(fnum, k, rows, pitch=0):
    """V: the aperture |D| 2 F k <= r in half pitches, capped at 64, as the datapath rounds
    it for the grid (even at full pitch, at least 1 at half pitch)."""
    rows = np.asarray(rows, dtype=np.float64)
    d = np.arange(1, APERTURE + 1, dtype=np.float64)
    count = np.count_nonzero(d[None, :] * 2.0 * fnum * k <= rows[:, None], axis=1)
    return 2 * (count // 2) if pitch == 0 else np.maximum(count, 1)


def weights(window, half, d, pitch=0):
    window = np.asarray(window, dtype=np.float64)
    index = np.floor(32.0 * (d + half + 1.0) / (half + 1.0)).astype(np.int64)
    if pitch == 1:
        index = np.where(half == 1, WINDOW_TAPS // 2, index)
    inside = abs(d) <= half
    return np.where(inside, window[np.clip(index, 0, WINDOW_TAPS - 1)], 0.0)


def beamform_angle(interpolator, delay, half, window, pitch=0):
    """Column sums (grid columns x rows) of one angle, weights scaled by 1/512 as in the datapath.

    Also returns the sum of the squared contributions, which measures how much of
    the image adds up coherently.
    """
    columns, offsets = grid(pitch)
    w = np.stack([weights(window, half, d, pitch) for d in offsets]) / 512.0
    column_sum = np.zeros((columns, half.size))
    power = np.zeros((columns, half.size))

    # Channel by channel, so the interpolator reads one channel's record at a time,
    # and only where the weight is not zero
    for e in range(NUM_CHANNELS):
        seen = column_of(e, offsets, pitch)
        serves = (seen >= 0) & (seen < columns)
        seen = seen[serves]
        weight = w[serves]
        live = weight != 0.0
        value = np.zeros(weight.shape)
        value[live] = interpolator(e, delay(seen, offsets[serves])[live]) * weight[live]
        column_sum[seen] += value
        power[seen] += value * value
    return column_sum, power


def beamform(rf, thetas, k, fnum, window, rows, t0=0.0, shift=0,
             interpolator=BandLimited, delays=None, power=False, pitch=0):
    """Compounded image (rows x grid columns) divided by 2^shift.

    `delays`, when given, holds one delay function per angle in place of the
    exact delays. With `power`, the summed squared contributions (same scale)
    are returned as well.
    """
    rows = np.asarray(rows)
    half = half_width(fnum, k, rows, pitch)
    columns, _ = grid(pitch)
    acc = np.zeros((columns, rows.size))
    energy = np.zeros((columns, rows.size))
    for angle, theta in enumerate(thetas):
        delay = exact_delay(theta, k, t0, rows, pitch) if delays is None else delays[angle]
        column_sum, column_power = beamform_angle(interpolator(rf[angle]), delay, half, window, pitch)
        acc += column_sum
        energy += column_power
    scale = float(1 << shift)
    if power:
        return acc.T / scale, energy.T / (scale * scale)
    return acc.T / scale
