#!/usr/bin/env python3
"""Interpolation phase sets and capture equalizer designed together for the pulse band."""

import argparse
import os
import sys

# One thread: the solves are small, and threads only contend on a busy machine
for variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import numpy as np
from scipy.optimize import minimize

import echo

PHASES = 16
TAPS = 4
ONE = 1024  # Q1.10
COEF_MIN, COEF_MAX = -2048, 2047
# The design weighs the common error against one channel's error as an image
# with this coherence gain would. Plane-wave images measure 1 to 2.6 (budget.py
# prints it), far below the 64 of a focused point, so one channel's error counts
# most.
DESIGN_CHANNELS = 2
CASE = "dv/tests/cases/coef_15m625.txt"
COMMAND = "python3 dv/accuracy/coefgen.py -o " + CASE
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
DEFAULT_PATH = os.path.join(ROOT, CASE)


def band(points=512):
    """Frequency grid (radians per sample) and pulse power weights summing to 1."""
    w = (np.arange(points) + 0.5) * np.pi / points
    weight = echo.pulse_spectrum(w) ** 2
    return w, weight / weight.sum()


def rounding_factor(w, phases=PHASES):
    """Mean of exp(-j w e) for a delay error e uniform over one phase step."""
    x = w / (2.0 * phases)
    return np.sin(x) / x


def tap_basis(w, taps=TAPS):
    """Taps sit at rows n - taps/2 + 1 .. n + taps/2 (n - 1 .. n + 2 for four)."""
    return np.exp(1j * np.outer(w, np.arange(taps) - (taps // 2 - 1)))


def rotation(w, phases=PHASES):
    return np.exp(-1j * np.outer(np.arange(phases) / phases, w))


def equalizer_basis(w):
    return np.stack([np.ones_like(w), 2.0 * np.cos(w), 2.0 * np.cos(2.0 * w)], axis=1)


def aligned(h, w):
    """Response of each phase set relative to its ideal delay (phases x frequencies)."""
    h = np.asarray(h, dtype=float)
    return (h @ tap_basis(w, h.shape[1]).T) * rotation(w, h.shape[0])


def errors(h, c, w, weight, rounding=True):
    """Band-weighted error energies relative to the signal.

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


def objective(h, c, w, weight, channels):
    common, channel = errors(h, c, w, weight)
    return predicted(common, channel, channels)


def solve_taps(c, w, weight, channels, joint, phases=PHASES, taps=TAPS):
    """Least-squares phase sets for a fixed equalizer (normal equations)."""
    e = equalizer_basis(w) @ c
    s = rounding_factor(w, phases)
    per_phase = e[None, :, None] * tap_basis(w, taps)[None, :, :] * rotation(w, phases)[:, :, None]
    size = phases * taps
    own = weight / phases / (channels if joint else 1.0)

    gram = np.zeros((size, size))
    rhs = np.zeros(size)
    for p in range(phases):
        block = slice(p * taps, (p + 1) * taps)
        m = per_phase[p]
        gram[block, block] += np.real(m.conj().T @ (own[:, None] * m))
        rhs[block] += np.real(m.conj().T @ (own * s))

    # The common error couples every phase, so the joint design solves all taps at once
    if joint:
        m = np.transpose(s[None, :, None] * per_phase, (1, 0, 2)).reshape(w.size, size) / phases
        common = (1.0 - 1.0 / channels) * weight
        gram += np.real(m.conj().T @ (common[:, None] * m))
        rhs += np.real(m.conj().T @ common)
    return np.linalg.solve(gram, rhs).reshape(phases, taps)


def solve_equalizer(h, w, weight, channels):
    """Least-squares equalizer for fixed phase sets (normal equations)."""
    a = aligned(h, w)
    s = rounding_factor(w, a.shape[0])
    basis = equalizer_basis(w)
    common = (1.0 - 1.0 / channels) * weight
    own = weight / (a.shape[0] * channels)
    scale = common * s * s * np.abs(a.mean(axis=0)) ** 2 + own * np.sum(np.abs(a) ** 2, axis=0)
    target = common * s * np.real(a.mean(axis=0)) + own * s * np.sum(np.real(a), axis=0)
    return np.linalg.solve(basis.T @ (scale[:, None] * basis), basis.T @ target)


def _unit_center(c):
    """Scale an equalizer to unit gain at the pulse center.

    Only the product of equalizer and filter matters, and c0 near 1024 keeps
    the most precision.
    """
    return c / (equalizer_basis(np.array([echo.W0]))[0] @ c)


def design(joint=True, equalizer=True, channels=DESIGN_CHANNELS, phases=PHASES, taps=TAPS):
    """Float phase sets (phases x taps) and equalizer (c0, c1, c2).

    For a given equalizer the best phase sets follow from one least-squares
    solve, so only c1 and c2 (relative to c0) are searched.
    """
    w, weight = band()
    identity = np.array([1.0, 0.0, 0.0])
    if not equalizer:
        return solve_taps(identity, w, weight, channels, joint, phases, taps), identity

    def cost(x):
        c = _unit_center(np.array([1.0, x[0], x[1]]))
        h = solve_taps(c, w, weight, channels, joint, phases, taps)
        return objective(h, c, w, weight, channels)

    best = minimize(cost, np.zeros(2), method="Nelder-Mead",
                    options={"xatol": 1e-7, "fatol": 1e-14, "maxiter": 2000})
    c = _unit_center(np.array([1.0, best.x[0], best.x[1]]))
    return solve_taps(c, w, weight, channels, joint, phases, taps), c


def quantize(h, c, channels=DESIGN_CHANNELS, passes=20):
    """Round to Q1.10, then step single coefficients by one code while the objective falls."""
    w, weight = band()
    hq = np.clip(np.rint(np.asarray(h) * ONE), COEF_MIN, COEF_MAX).astype(np.int64)
    cq = np.clip(np.rint(np.asarray(c) * ONE), COEF_MIN, COEF_MAX).astype(np.int64)
    codes = np.concatenate([hq.ravel(), cq])

    def cost(v):
        return objective(v[:PHASES * TAPS].reshape(PHASES, TAPS) / ONE, v[PHASES * TAPS:] / ONE,
                         w, weight, channels)

    best = cost(codes)
    for _ in range(passes):
        improved = False
        for i in range(codes.size):
            for step in (-1, 1):
                trial = codes.copy()
                trial[i] += step
                if not COEF_MIN <= trial[i] <= COEF_MAX:
                    continue
                value = cost(trial)
                if value < best:
                    codes, best, improved = trial, value, True
        if not improved:
            break
    return codes[:PHASES * TAPS].reshape(PHASES, TAPS), codes[PHASES * TAPS:]


def cubic():
    """Lagrange cubic phase sets in Q1.10, each summing to exactly 1024."""
    f = np.arange(PHASES) / PHASES
    h = np.stack([-f * (f - 1) * (f - 2) / 6, (f + 1) * (f - 1) * (f - 2) / 2,
                  -(f + 1) * f * (f - 2) / 2, (f + 1) * f * (f - 1) / 6], axis=1)
    hq = np.rint(h * ONE).astype(np.int64)
    for p in range(PHASES):
        hq[p, np.argmax(np.abs(h[p]))] += ONE - hq[p].sum()
    return hq


def generate(channels=DESIGN_CHANNELS):
    h, c = design(joint=True, equalizer=True, channels=channels)
    return quantize(h, c, channels)


def write(path, coef, eq, command=COMMAND):
    with open(path, "w") as out:
        out.write(f"# Generated by dv/accuracy/coefgen.py for a {echo.CENTER / 1e6:g} MHz pulse at "
                  f"{echo.BANDWIDTH:.0%} bandwidth and {echo.FS / 1e6:g} MSPS. "
                  f"Regenerate with: {command}\n")
        for row in coef:
            out.write(" ".join(f"{int(v)}" for v in row) + "\n")
        out.write(" ".join(f"{int(v)}" for v in eq) + "\n")


def read(path):
    """Phase sets (16 x 4) and equalizer (3) from a coefficient file."""
    rows = []
    with open(path) as source:
        for line in source:
            line = line.split("#", 1)[0].strip()
            if line:
                rows.append([int(v) for v in line.split()])
    if len(rows) != PHASES + 1 or any(len(r) != TAPS for r in rows[:PHASES]) or len(rows[-1]) != 3:
        raise ValueError(f"{path}: expected {PHASES} lines of {TAPS} and one of 3 coefficients")
    return np.array(rows[:PHASES], dtype=np.int64), np.array(rows[-1], dtype=np.int64)


def sizes(gains=(1.0, 2.3)):
    """Float designs of other filter sizes, for comparison with the 4-tap, 16-phase set."""
    w, weight = band()
    print("taps  phases  one channel  common  " + "  ".join(f"image G={g:g}" for g in gains))
    for taps, phases in ((4, 16), (4, 32), (4, 64), (6, 32), (6, 64), (8, 32), (8, 64)):
        h, c = design(phases=phases, taps=taps)
        common, channel = errors(h, c, w, weight)
        images = "  ".join(f"{-10 * np.log10(predicted(common, channel, g)):10.1f}" for g in gains)
        print(f"{taps:4d}  {phases:6d}  {-10 * np.log10(channel):11.1f}  {-10 * np.log10(common):6.1f}  {images}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-o", "--output", default=DEFAULT_PATH)
    parser.add_argument("--cubic", help="also write the Lagrange cubic set (identity equalizer)")
    parser.add_argument("--channels", type=float, default=DESIGN_CHANNELS)
    parser.add_argument("--sizes", action="store_true", help="print other filter sizes and stop")
    args = parser.parse_args()

    if args.sizes:
        sizes()
        return 0

    coef, eq = generate(args.channels)
    write(args.output, coef, eq)
    if args.cubic:
        write(args.cubic, cubic(), [ONE, 0, 0], "python3 dv/accuracy/coefgen.py --cubic FILE")

    w, weight = band()
    common, channel = errors(coef / ONE, eq / ONE, w, weight)
    print(f"{args.output}: common {10 * np.log10(common):.1f} dB, one channel "
          f"{10 * np.log10(channel):.1f} dB, coherence gain {args.channels:g} "
          f"{10 * np.log10(predicted(common, channel, args.channels)):.1f} dB")
    return 0


if __name__ == "__main__":
    sys.exit(main())
