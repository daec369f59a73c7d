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


# Grids

FULL, HALF = 0, 1
# Offsets from a column to its elements are counted in half pitches at either pitch
APERTURE = 2 * HALF_APERTURE


def grid_columns(pitch):
    return NUM_CHANNELS << pitch


def offsets(pitch):
    """Every offset D an element can have from a column of the grid."""
    return np.arange(-APERTURE, APERTURE, 2 if pitch == FULL else 1)


def column_of(element, d, pitch):
    """Grid column that sees `element` at offset d (half pitches)."""
    return element - d // 2 if pitch == FULL else 2 * element - d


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
    pitch: int = FULL
    dropped: set = field(default_factory=set)

    def rows(self):
        return np.arange(self.first_row, self.first_row + self.row_count, dtype=np.int64)

    @property
    def columns(self):
        return grid_columns(self.pitch)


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
    spread = max((DEPTHS - 1) * c + (desc.columns - 1) * abs(slope(desc.k, s, desc.pitch))
                 for s, c in zip(desc.sin, desc.cos))
    return -(-spread >> 23)


def band_span_ok(desc):
    if desc.pitch not in (FULL, HALF):
        return False
    rows = tx_rows(desc)
    return rows + 16 <= SPAN_ROWS and desc.k <= (SPAN_ROWS - 16 - rows) * desc.fnum * 32


# Per-ensemble tables, indexed by D in half pitches

def thresholds(fnum, k):
    """THR[D] for D = 1..64; entry 0 is not used."""
    fk = 4 * fnum * k
    check(fk, 26, False, "FK")
    return [min(-((-d * fk) >> 17), MAX_ROWS) for d in range(APERTURE + 1)]


def dsq_table(k):
    return [((d * k) ** 2 + (1 << 9)) >> 10 for d in range(APERTURE + 1)]


def recip_table():
    return [(1 << 21) // (v + 1) if v % 2 == 0 else -(-(1 << 21) // (v + 1)) for v in range(APERTURE + 1)]


def aperture_count(thr, rows):
    """W: how many D in 1..64 have THR[D] <= r, for every row."""
    rows = np.asarray(rows, dtype=np.int64)
    return sum((np.int64(thr[d]) <= rows).astype(np.int64) for d in range(1, APERTURE + 1))


def half_width(thr, rows, pitch=FULL):
    """V in half pitches for every row."""
    count = aperture_count(thr, rows)
    return 2 * (count // 2) if pitch == FULL else np.maximum(count, 1)


def weights(window, half, d, pitch=FULL):
    """Apodization weight of offset d (half pitches) at rows of half-width `half` (V)."""
    recip = np.asarray(recip_table(), dtype=np.int64)
    window = np.asarray(window, dtype=np.int64)
    half = np.asarray(half, dtype=np.int64)
    index = ((d + half + 1) * recip[half]) >> 16

    # At half pitch the two elements beside a column between elements, the only
    # ones while V = 1, both take the centre of the window
    if pitch == HALF:
        index = np.where(half == 1, WINDOW_TAPS // 2, index)
    inside = abs(d) <= half
    check(index[inside], 6, False, "window index")
    return np.where(inside, window[np.clip(index, 0, WINDOW_TAPS - 1)], 0), index, inside


# Delays

def slope(k, sin_code, pitch=FULL):
    """S, the transmit step from one grid column to the next (Q.23)."""
    if pitch == FULL:
        return (k * sin_code + (1 << 10)) >> 11
    return (k * sin_code + (1 << 11)) >> 12


def reference_column(sin_code, pitch=FULL):
    """j_ref: the grid column of the element where the wave leaves the probe."""
    return (0 if sin_code >= 0 else NUM_CHANNELS - 1) << pitch


def transmit(desc, angle, rows):
    """tx (Q.23) and tx8 (Q.8) for every grid column (axis 0) and row (axis 1)."""
    sin_code, cos_code = desc.sin[angle], desc.cos[angle]
    s = slope(desc.k, sin_code, desc.pitch)
    columns = np.arange(desc.columns, dtype=np.int64) - reference_column(sin_code, desc.pitch)
    tx = np.asarray(rows, dtype=np.int64)[None, :] * cos_code + columns[:, None] * s
    check(tx, 36, True, "tx")
    return tx, (tx + (1 << 14)) >> 15


def receive(k, rows):
    """rx8 (Q.8) for every |D| = 0..64 (axis 0) and row (axis 1)."""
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
    """Column sums A (grid columns x rows) of one angle from captured samples."""
    samples = np.asarray(samples, dtype=np.int64)
    channels, length = samples.shape
    assert filt.taps <= PAD
    coef = filt.expand(coef)
    check(desc.t0, 21, True, "T0")
    if desc.pitch not in (FULL, HALF):
        raise ValueError(f"pitch {desc.pitch} is neither full (0) nor half (1)")

    rows = desc.rows()
    _, tx8 = transmit(desc, angle, rows)
    d = offsets(desc.pitch)
    rx8 = receive(desc.k, rows)[np.abs(d)]
    half = half_width(thresholds(desc.fnum, desc.k), rows, desc.pitch)
    w = np.stack([weights(desc.window, half, x, desc.pitch)[0] for x in d])

    padded = np.zeros((channels, length + 2 * PAD), dtype=np.int64)
    padded[:, PAD:-PAD] = samples

    # Channel by channel, so every tap is read from one short row. A zero weight
    # gives a zero contribution, so only the taps inside the aperture are read.
    column_sum = np.zeros((desc.columns, rows.size), dtype=np.int64)
    for e in range(channels):
        columns = column_of(e, d, desc.pitch)
        serves = (columns >= 0) & (columns < desc.columns)
        columns = columns[serves]
        n, phase = filt.total_delay(tx8[columns], desc.t0, rx8[serves])
        weight = w[serves]
        live = weight != 0
        a = np.zeros(weight.shape, dtype=np.int64)
        a[live] = contribution(interpolate(padded[e], n[live], phase[live], coef, length, filt), weight[live])
        column_sum[columns] += a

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
    acc = np.zeros((desc.columns, desc.row_count), dtype=np.int64)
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
