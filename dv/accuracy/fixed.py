"""Bit-exact integer model of the capture and beamforming datapath."""

from dataclasses import dataclass, field

import numpy as np

NUM_CHANNELS = 128
HALF_APERTURE = 32
WINDOW_TAPS = 64
MAX_ROWS = 4096
SAMPLE_W = 14
COEF_W = 12
TAPQ_W = 20
CONTRIB_W = 19
TREE_W = 25
ACC_W = 32
IDENTITY_EQ = (1024, 0, 0)


class FormatError(ValueError):
    """A value left the format the numeric contract gives it."""


def check(value, bits, signed, name):
    value = np.asarray(value)
    if value.size == 0:
        return
    lo, hi = (-(1 << (bits - 1)), (1 << (bits - 1)) - 1) if signed else (0, (1 << bits) - 1)
    if value.min() < lo or value.max() > hi:
        raise FormatError(f"{name} outside {'signed' if signed else 'unsigned'} {bits} bits: "
                          f"{value.min()}..{value.max()}")


def saturate(value, bits):
    lo, hi = -(1 << (bits - 1)), (1 << (bits - 1)) - 1
    clipped = np.clip(value, lo, hi)
    return clipped, int(np.count_nonzero(clipped != value))


def isqrt(x):
    """floor(sqrt(x)) of non-negative int64 values below 2^52."""
    x = np.asarray(x, dtype=np.int64)
    root = np.floor(np.sqrt(x.astype(np.float64))).astype(np.int64)
    root -= (root * root > x).astype(np.int64)
    root += ((root + 1) * (root + 1) <= x).astype(np.int64)
    return root


# Capture

def capture(raw, equalizer=IDENTITY_EQ, offset=None, mask=None):
    """Frame-domain path of every channel; returns (samples, saturated count)."""
    raw = np.asarray(raw, dtype=np.int64)
    channels, length = raw.shape
    check(raw, SAMPLE_W, True, "input sample")
    c0, c1, c2 = (int(c) for c in equalizer)
    for c in (c0, c1, c2):
        check(c, 12, True, "equalizer coefficient")

    x = raw.copy()
    if offset is not None:
        offset = np.asarray(offset, dtype=np.int64)
        check(offset, SAMPLE_W, True, "offset")
        x -= offset[:, None]
    check(x, SAMPLE_W + 1, True, "offset difference")
    if mask is not None:
        x[np.asarray(mask, dtype=bool)] = 0

    padded = np.zeros((channels, length + 4), dtype=np.int64)
    padded[:, 2:-2] = x
    v = (c0 * x
         + c1 * (padded[:, 1:-3] + padded[:, 3:-1])
         + c2 * (padded[:, 0:-4] + padded[:, 4:]))
    return saturate((v + 512) >> 10, SAMPLE_W)


# Descriptor

@dataclass
class Descriptor:
    sin: list
    cos: list
    k: int
    fnum: int
    window: list
    t0: int = 0
    first_row: int = 0
    row_count: int = 512
    out_shift: int = 0
    dropped: set = field(default_factory=set)

    def rows(self):
        return np.arange(self.first_row, self.first_row + self.row_count, dtype=np.int64)


def quantize_angle(theta):
    """Sine and cosine codes (signed Q2.22) of an angle in radians."""
    return int(round(np.sin(theta) * (1 << 22))), int(round(np.cos(theta) * (1 << 22)))


def make_descriptor(thetas, k, fnum, window, **kwargs):
    codes = [quantize_angle(theta) for theta in thetas]
    return Descriptor(sin=[s for s, _ in codes], cos=[c for _, c in codes],
                      k=int(round(k * 4096)), fnum=int(round(fnum * 16)),
                      window=[int(w) for w in window], **kwargs)


# Descriptor check: band span

DEPTHS = 8
SPAN_ROWS = 512


def tx_rows(desc):
    """TX_ROWS: the largest transmit spread of a band over its angles, in whole rows."""
    spread = max((DEPTHS - 1) * c + (NUM_CHANNELS - 1) * abs(slope(desc.k, s))
                 for s, c in zip(desc.sin, desc.cos))
    return -(-spread >> 23)


def band_span_ok(desc):
    rows = tx_rows(desc)
    return rows + 16 <= SPAN_ROWS and desc.k <= (SPAN_ROWS - 16 - rows) * desc.fnum * 32


# Per-ensemble tables

def thresholds(fnum, k):
    fk = 4 * fnum * k
    check(fk, 26, False, "FK")
    return [min(-((-m * fk) >> 16), MAX_ROWS) for m in range(HALF_APERTURE + 1)]


def dsq_table(k):
    return [((m * k) ** 2 + (1 << 7)) >> 8 for m in range(HALF_APERTURE + 1)]


def recip_table():
    return [(1 << 21) // (2 * m + 1) for m in range(HALF_APERTURE + 1)]


def half_width(thr, rows):
    rows = np.asarray(rows, dtype=np.int64)
    return sum((np.int64(thr[m]) <= rows).astype(np.int64) for m in range(1, HALF_APERTURE + 1))


def weights(window, half, d):
    """Apodization weight of offset d at rows of half-width `half`."""
    recip = np.asarray(recip_table(), dtype=np.int64)
    window = np.asarray(window, dtype=np.int64)
    index = ((2 * (d + half) + 1) * recip[half]) >> 16
    inside = abs(d) <= half
    return np.where(inside, window[np.clip(index, 0, WINDOW_TAPS - 1)], 0), index, inside


# Delays

def slope(k, sin_code):
    return (k * sin_code + (1 << 10)) >> 11


def reference_column(sin_code):
    return 0 if sin_code >= 0 else NUM_CHANNELS - 1


def transmit(desc, angle, rows):
    """tx (Q.23) and tx8 (Q.8) for every column (axis 0) and row (axis 1)."""
    sin_code, cos_code = desc.sin[angle], desc.cos[angle]
    s = slope(desc.k, sin_code)
    columns = np.arange(NUM_CHANNELS, dtype=np.int64) - reference_column(sin_code)
    tx = np.asarray(rows, dtype=np.int64)[None, :] * cos_code + columns[:, None] * s
    check(tx, 36, True, "tx")
    return tx, (tx + (1 << 14)) >> 15


def receive(k, rows):
    """rx8 (Q.8) for every |d| = 0..32 (axis 0) and row (axis 1)."""
    rows = np.asarray(rows, dtype=np.int64)
    dsq = np.asarray(dsq_table(k), dtype=np.int64)
    check(dsq, 35, False, "DSQ")
    operand = (rows[None, :] ** 2 << 14) + dsq[:, None]
    check(operand, 40, False, "X")
    rx8 = (isqrt(4 * operand) + 1) >> 1
    check(rx8, 20, False, "rx8")
    return rx8


# Filter geometry

@dataclass(frozen=True)
class Filter:
    """Taps and phases of the interpolator, with the widths that follow from them.

    Only phases 0 to phases / 2 are stored. A higher phase p reads the stored
    set of phases - p with its taps in reverse order.
    """

    taps: int = 6
    phases: int = 64

    @property
    def phase_bits(self):
        return self.phases.bit_length() - 1

    @property
    def lead(self):
        return self.taps // 2 - 1

    @property
    def sets(self):
        return self.phases // 2 + 1

    @property
    def delay_bits(self):
        return 15 + self.phase_bits

    @property
    def sum_bits(self):
        return TAPQ_W + (self.taps - 1).bit_length()

    @property
    def interp_bits(self):
        return self.sum_bits - 4

    def __str__(self):
        return f"{self.taps} x {self.phases}"

    def total_delay(self, tx8, t0, rx8):
        """Row n and phase of the delay tx8 - T0 + rx8 (Q.8) rounded to 1/phases."""
        shift = 8 - self.phase_bits
        t = (tx8 - t0 + (1 << (shift - 1)) + rx8) >> shift
        check(t, self.delay_bits, True, f"t{self.phases}")
        return t >> self.phase_bits, t & (self.phases - 1)

    def mirror(self, table):
        """Every phase (phases x taps) from the stored sets, integer or float."""
        table = np.asarray(table)
        if table.shape != (self.sets, self.taps):
            raise ValueError(f"{self} filter stores {self.sets} sets of {self.taps} taps, "
                             f"not {table.shape}")
        return np.concatenate([table, table[self.phases - np.arange(self.sets, self.phases), ::-1]])

    def expand(self, table):
        """Integer coefficients of every phase, checked against their format."""
        table = np.asarray(table, dtype=np.int64)
        check(table, COEF_W, True, "interpolation coefficient")
        return self.mirror(table)


FILTER = Filter()


def total_delay(tx8, t0, rx8):
    return FILTER.total_delay(tx8, t0, rx8)


# Interpolation and sums

# Each channel's row is padded with this many zeros on both sides, and n is
# clamped to where every tap already reads a pad.
PAD = 8


def interpolate(padded, n, phase, coef, length, filt=FILTER):
    """y at each (n, phase) from one channel's row padded by PAD zeros.

    coef holds every phase (phases x taps), as Filter.expand gives it.
    """
    first = np.clip(n, filt.lead - filt.taps, length + filt.lead) - filt.lead + PAD
    f = np.zeros(n.shape, dtype=np.int64)
    for j in range(filt.taps):
        q = (np.take(padded, first + j) * np.take(coef[:, j], phase) + (1 << 5)) >> 6
        check(q, TAPQ_W, True, "product")
        f += q
    check(f, filt.sum_bits, True, "tap sum")
    y = (f + (1 << 3)) >> 4
    check(y, filt.interp_bits, True, "y")
    return y


def contribution(y, w):
    a = (np.asarray(y, dtype=np.int64) * w + (1 << 8)) >> 9
    check(a, CONTRIB_W, True, "a")
    return a


def beamform_angle(samples, desc, angle, coef, filt=FILTER):
    """Column sums A (columns x rows) of one angle from captured samples."""
    samples = np.asarray(samples, dtype=np.int64)
    channels, length = samples.shape
    assert filt.taps <= PAD
    coef = filt.expand(coef)
    check(desc.t0, 21, True, "T0")

    rows = desc.rows()
    _, tx8 = transmit(desc, angle, rows)
    offsets = np.arange(-HALF_APERTURE, HALF_APERTURE)
    rx8 = receive(desc.k, rows)[np.abs(offsets)]
    half = half_width(thresholds(desc.fnum, desc.k), rows)
    w = np.stack([weights(desc.window, half, d)[0] for d in offsets])

    padded = np.zeros((channels, length + 2 * PAD), dtype=np.int64)
    padded[:, PAD:-PAD] = samples

    # Channel by channel, so every tap is read from one short row
    column_sum = np.zeros((channels, rows.size), dtype=np.int64)
    for e in range(channels):
        serves = (e - offsets >= 0) & (e - offsets < channels)
        columns = e - offsets[serves]
        n, phase = filt.total_delay(tx8[columns], desc.t0, rx8[serves])
        y = interpolate(padded[e], n, phase, coef, length, filt)
        column_sum[columns] += contribution(y, w[serves])

    check(column_sum, TREE_W, True, "column sum")
    return column_sum


def output(acc, shift):
    rounding = (1 << (shift - 1)) if shift > 0 else 0
    return saturate((np.asarray(acc, dtype=np.int64) + rounding) >> shift, 16)


def beamform(raw, desc, coef, equalizer=IDENTITY_EQ, offset=None, mask=None, lengths=None,
             filt=FILTER):
    """Compounded image (rows x columns) of the RF of every angle.

    Returns the compound sums, the pixels and the capture and output saturation
    counts.
    """
    acc = np.zeros((NUM_CHANNELS, desc.row_count), dtype=np.int64)
    capture_saturated = 0
    for angle in range(len(desc.sin)):
        if angle in desc.dropped:
            continue
        rf = raw[angle] if lengths is None else raw[angle][:, :lengths[angle]]
        samples, saturated = capture(rf, equalizer, offset, mask)
        capture_saturated += saturated
        acc += beamform_angle(samples, desc, angle, coef, filt)
        check(acc, ACC_W, True, "compound sum")
    pixels, output_saturated = output(acc, desc.out_shift)
    return {"acc": acc.T, "pixels": pixels.T,
            "capture_saturated": capture_saturated, "output_saturated": output_saturated}
