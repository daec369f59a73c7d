#!/usr/bin/env python3
"""Interpolation phase sets and capture equalizer designed together for the pulse band."""

import argparse
import os
import sys

# One thread: the solves are small, and threads only contend on a busy machine
for variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import numpy as np
from scipy import sparse
from scipy.optimize import minimize

import echo
import fixed

ONE = 1024  # Q1.10
COEF_MIN, COEF_MAX = -2048, 2047
# The design weighs the common error against one channel's error as an image
# with this coherence gain would. Plane-wave images measure 1 to 8.5 over the
# operating range, and about 1 with one angle (budget.py prints it), far below the
# 64 of a focused point, so one channel's error counts most.
DESIGN_CHANNELS = 2
CASE = "dv/tests/cases/coef_15m625.txt"
COMMAND = "python3 dv/accuracy/coefgen.py -o " + CASE
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
DEFAULT_PATH = os.path.join(ROOT, CASE)
STARTS = 4
SIZES = ((4, 16), (4, 32), (4, 64), (6, 32), (6, 64), (6, 128), (8, 32), (8, 64))


def band(points=512):
    """Frequency grid (radians per sample) and pulse power weights summing to 1."""
    w = (np.arange(points) + 0.5) * np.pi / points
    weight = echo.pulse_spectrum(w) ** 2
    return w, weight / weight.sum()


def rounding_factor(w, phases):
    """Mean of exp(-j w e) for a delay error e uniform over one phase step."""
    x = w / (2.0 * phases)
    return np.sin(x) / x


def tap_basis(w, taps):
    """Taps sit at rows n - taps/2 + 1 .. n + taps/2 (n - 2 .. n + 3 for six)."""
    return np.exp(1j * np.outer(w, np.arange(taps) - (taps // 2 - 1)))


def rotation(w, phases):
    return np.exp(-1j * np.outer(np.arange(phases) / phases, w))


def equalizer_basis(w):
    return np.stack([np.ones_like(w), 2.0 * np.cos(w), 2.0 * np.cos(2.0 * w)], axis=1)


def aligned(h, w):
    """Response of each phase set relative to its ideal delay (phases x frequencies)."""
    h = np.asarray(h, dtype=float)
    return (h @ tap_basis(w, h.shape[1]).T) * rotation(w, h.shape[0])


def errors(h, c, w, weight, rounding=True):
    """Band-weighted error energies of every phase (h is phases x taps) relative to the signal.

    common: error shared by every channel (the mean over phases), which adds up
    like the signal. channel: mean squared error of one channel. In an image of
    coherence gain G (image energy over the summed energy of its contributions)
    the error is common + (channel - common) / G.
    """
    a = aligned(h, w)
    e = equalizer_basis(w) @ np.asarray(c, dtype=float)
    s = rounding_factor(w, a.shape[0]) if rounding else np.ones_like(w)
    common = np.sum(weight * np.abs(s * e * a.mean(axis=0) - 1.0) ** 2)
    channel = np.sum(weight * np.mean(np.abs(e * a - s) ** 2 + (1.0 - s * s), axis=0))
    return common, channel


def predicted(common, channel, channels):
    return common + (channel - common) / channels


# Symmetric design
#
# The free parameters are every tap of phases 0 .. P/2 - 1 and the first half of
# phase P/2, whose other half is the same taps reversed. Phase P - p is phase p
# reversed, so the mirror rule holds exactly whatever values the parameters take.

def parameters(filt):
    """(phase, tap) of each free parameter."""
    half = filt.phases // 2
    return [(p, j) for p in range(half) for j in range(filt.taps)] + [(half, j) for j in range(filt.taps // 2)]


def mirror_map(filt):
    """0/1 matrix from the free parameters to every phase's taps (phases * taps rows)."""
    taps, phases = filt.taps, filt.phases
    free = parameters(filt)
    m = np.zeros((phases * taps, len(free)))
    for i, (p, j) in enumerate(free):
        m[p * taps + j, i] = 1.0
        if p:
            m[(phases - p) * taps + taps - 1 - j, i] = 1.0
    return m


def stored(v, filt):
    """Stored sets (sets x taps) from the free parameters."""
    v = np.asarray(v)
    half = filt.phases // 2
    head = v[:half * filt.taps].reshape(half, filt.taps)
    middle = v[half * filt.taps:]
    return np.concatenate([head, np.concatenate([middle, middle[::-1]])[None, :]])


def free_values(table, filt):
    table = np.asarray(table)
    half = filt.phases // 2
    return np.concatenate([table[:half].ravel(), table[half, :filt.taps // 2]])


class Quadratic:
    """The design objective as v Q v - 2 b v + 1 in the free parameters, for any equalizer.

    The equalizer response is linear in (c0, c1, c2), so Q is a quadratic form in
    c and b a linear one. Their parts are set up once, and an equalizer then
    costs only a weighted sum of nine matrices.
    """

    def __init__(self, filt, w, weight, channels, rounding=True):
        mirror = sparse.csr_matrix(mirror_map(filt))
        s = rounding_factor(w, filt.phases) if rounding else np.ones_like(w)
        basis = tap_basis(w, filt.taps)
        per_phase = basis[None, :, :] * rotation(w, filt.phases)[:, :, None]
        every = per_phase.transpose(1, 0, 2).reshape(w.size, -1)
        mean = (mirror.T @ every.T).T / filt.phases
        mean_real, mean_imag = np.ascontiguousarray(mean.real), np.ascontiguousarray(mean.imag)
        shared = 1.0 - 1.0 / channels
        own = 1.0 / (channels * filt.phases)
        eq = equalizer_basis(w)

        size = mean.shape[1]
        self.quadratic = np.zeros((3, 3, size, size))
        self.linear = np.zeros((3, size))
        for a in range(3):
            # One channel: the same Gram block for every phase, since rotation has unit size
            target = np.einsum("pwt,w->pt", per_phase.conj(), weight * eq[:, a] * s)
            self.linear[a] = own * (mirror.T @ np.real(target).ravel())
            # Common: the mean over phases
            self.linear[a] += shared * (mean_real.T @ (weight * s * eq[:, a]))
            for b in range(a, 3):
                product = weight * eq[:, a] * eq[:, b]
                block = np.real(basis.conj().T @ (product[:, None] * basis))
                full = sparse.kron(sparse.identity(filt.phases), block, format="csr")
                part = own * (mirror.T @ full @ mirror).toarray()
                scale = (product * s * s)[:, None]
                part += shared * (mean_real.T @ (scale * mean_real) + mean_imag.T @ (scale * mean_imag))
                self.quadratic[a, b] = part
                self.quadratic[b, a] = part

    def form(self, c):
        c = np.asarray(c, dtype=float)
        return np.einsum("a,b,abij->ij", c, c, self.quadratic), c @ self.linear

    def solve(self, c):
        q, rhs = self.form(c)
        return np.linalg.solve(q, rhs)


def _unit_center(c):
    """Scale an equalizer to unit gain at the pulse center.

    Only the product of equalizer and filter matters, and c0 near 1024 keeps
    the most precision.
    """
    return c / (equalizer_basis(np.array([echo.W0]))[0] @ c)


def design(equalizer=True, channels=DESIGN_CHANNELS, filt=fixed.FILTER):
    """Float stored sets (sets x taps) and equalizer (c0, c1, c2).

    For a given equalizer the best phase sets follow from one least-squares
    solve, so only c1 and c2 (relative to c0) are searched.
    """
    w, weight = band()
    model = Quadratic(filt, w, weight, channels)
    identity = np.array([1.0, 0.0, 0.0])
    if not equalizer:
        return stored(model.solve(identity), filt), identity

    def cost(x):
        c = _unit_center(np.array([1.0, x[0], x[1]]))
        q, rhs = model.form(c)
        return 1.0 - rhs @ np.linalg.solve(q, rhs)

    # The cost has several local minima, up to 1.7 dB apart, so the search starts
    # from the best points of a coarse grid.
    grid = [(x1, x2) for x1 in np.linspace(-0.6, 0.4, 11) for x2 in np.linspace(-0.2, 0.3, 11)]
    starts = sorted(grid, key=cost)[:STARTS]
    results = [minimize(cost, np.array(x), method="Nelder-Mead",
                        options={"xatol": 1e-7, "fatol": 1e-14, "maxiter": 2000}) for x in starts]
    best = min(results, key=lambda r: r.fun)

    # The cost is so flat at its minimum that NumPy and SciPy releases end the search a
    # few 1e-7 apart, enough to move single codes of the file. We therefore snap the
    # result to steps of 2^-16, far below one equalizer code.
    x = np.round(best.x * 2.0 ** 16) / 2.0 ** 16
    c = _unit_center(np.array([1.0, x[0], x[1]]))
    return stored(model.solve(c), filt), c


def quantize(table, c, channels=DESIGN_CHANNELS, filt=fixed.FILTER, passes=20):
    """Round to Q1.10, then step single codes by one while the objective falls.

    The taps are stepped on the exact quadratic form of the current equalizer,
    then each equalizer code, and so on until a pass changes nothing.
    """
    w, weight = band()
    model = Quadratic(filt, w, weight, channels)
    codes = np.clip(np.rint(free_values(table, filt) * ONE), COEF_MIN, COEF_MAX).astype(np.int64)
    cq = np.clip(np.rint(np.asarray(c) * ONE), COEF_MIN, COEF_MAX).astype(np.int64)

    def cost(v, q, rhs):
        return v @ q @ v - 2.0 * rhs @ v + 1.0

    q, rhs = model.form(cq / ONE)
    for _ in range(passes):
        improved = False
        v = codes / ONE
        gradient = q @ v - rhs
        for i in range(codes.size):
            for step in (-1, 1):
                if not COEF_MIN <= codes[i] + step <= COEF_MAX:
                    continue
                delta = step / ONE
                if delta * delta * q[i, i] + 2.0 * delta * gradient[i] < 0.0:
                    codes[i] += step
                    gradient += delta * q[:, i]
                    improved = True
                    break

        best = cost(codes / ONE, q, rhs)
        for i in range(cq.size):
            for step in (-1, 1):
                trial = cq.copy()
                trial[i] += step
                if not COEF_MIN <= trial[i] <= COEF_MAX:
                    continue
                q_trial, rhs_trial = model.form(trial / ONE)
                value = cost(codes / ONE, q_trial, rhs_trial)
                if value < best:
                    cq, q, rhs, best, improved = trial, q_trial, rhs_trial, value, True
                    break
        if not improved:
            break
    return stored(codes, filt), cq


def generate(channels=DESIGN_CHANNELS, filt=fixed.FILTER):
    table, c = design(channels=channels, filt=filt)
    return quantize(table, c, channels, filt)


def write(path, table, eq, command=COMMAND):
    with open(path, "w") as out:
        out.write(f"# Generated by dv/accuracy/coefgen.py for a {echo.CENTER / 1e6:g} MHz pulse at "
                  f"{echo.BANDWIDTH:.0%} bandwidth and {echo.FS / 1e6:g} MSPS. "
                  f"Regenerate with: {command}\n")
        for row in table:
            out.write(" ".join(f"{int(v)}" for v in row) + "\n")
        out.write(" ".join(f"{int(v)}" for v in eq) + "\n")


def read(path, filt=fixed.FILTER):
    """Stored sets (sets x taps) and equalizer (3) from a coefficient file."""
    rows = []
    with open(path) as source:
        for line in source:
            line = line.split("#", 1)[0].strip()
            if line:
                rows.append([int(v) for v in line.split()])
    sets, taps = filt.sets, filt.taps
    if len(rows) != sets + 1 or any(len(r) != taps for r in rows[:sets]) or len(rows[-1]) != 3:
        raise ValueError(f"{path}: expected {sets} lines of {taps} and one of 3 coefficients")
    return np.array(rows[:sets], dtype=np.int64), np.array(rows[-1], dtype=np.int64)


def sizes(gains=(1.0, 2.3)):
    """Float designs of other filter sizes, for comparison with the shipped one."""
    w, weight = band()
    print("taps  phases  one channel  common  " + "  ".join(f"image G={g:g}" for g in gains))
    for taps, phases in SIZES:
        filt = fixed.Filter(taps, phases)
        table, c = design(filt=filt)
        common, channel = errors(filt.mirror(table), c, w, weight)
        images = "  ".join(f"{-10 * np.log10(predicted(common, channel, g)):10.1f}" for g in gains)
        print(f"{taps:4d}  {phases:6d}  {-10 * np.log10(channel):11.1f}  {-10 * np.log10(common):6.1f}  {images}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-o", "--output", default=DEFAULT_PATH)
    parser.add_argument("--taps", type=int, default=fixed.FILTER.taps)
    parser.add_argument("--phases", type=int, default=fixed.FILTER.phases)
    parser.add_argument("--channels", type=float, default=DESIGN_CHANNELS)
    parser.add_argument("--sizes", action="store_true", help="print other filter sizes and stop")
    args = parser.parse_args()

    if args.sizes:
        sizes()
        return 0

    filt = fixed.Filter(args.taps, args.phases)
    table, eq = generate(args.channels, filt)
    command = COMMAND
    if filt != fixed.FILTER:
        command = f"python3 dv/accuracy/coefgen.py --taps {filt.taps} --phases {filt.phases} -o FILE"
    write(args.output, table, eq, command)

    w, weight = band()
    common, channel = errors(filt.expand(table) / ONE, eq / ONE, w, weight)
    print(f"{args.output}: common {10 * np.log10(common):.1f} dB, one channel "
          f"{10 * np.log10(channel):.1f} dB, coherence gain {args.channels:g} "
          f"{10 * np.log10(predicted(common, channel, args.channels)):.1f} dB")
    return 0


if __name__ == "__main__":
    sys.exit(main())
