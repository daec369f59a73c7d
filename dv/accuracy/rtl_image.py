#!/usr/bin/env python3
"""Image quality of the RTL, with its image checked against both bit-exact models."""

import argparse
import os
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

for variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import numpy as np

import budget
import coefgen
import echo
import fixed
import reference

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = coefgen.ROOT
THIRTY_TWO_ANGLES = np.deg2rad(np.linspace(-20.0, 20.0, 32))
CONFIGS = [("point", 4.0, budget.EIGHT_ANGLES), ("speckle", 4.0, budget.EIGHT_ANGLES),
           ("point", 4.0, budget.ONE_ANGLE), ("speckle", 4.0, budget.ONE_ANGLE),
           ("point", 8.0, budget.EIGHT_ANGLES), ("speckle", 8.0, budget.EIGHT_ANGLES)]

# Ends of the range, each with its own rows (None takes --rows). The deep scene
# images every row of a 4,096-sample acquisition.
RANGE_CONFIGS = [("point", 4.0, THIRTY_TWO_ANGLES, None),
                 ("point", 4.0, budget.EIGHT_ANGLES, fixed.MAX_ROWS)]


def config_name(scene, k, thetas, rows=None):
    return f"{scene}_k{k:g}_a{len(thetas)}" + (f"_r{rows}" if rows else "")


# Deep point scene

def deepest_row(thetas, k, length, lateral):
    """Deepest row whose target echoes end inside the acquisition, on every element
    of the aperture and at every angle, with the pulse tail of echo.last_arrival."""
    z = np.arange(length, dtype=float)[:, None]
    last = np.zeros(length)
    for theta in thetas:
        for x in lateral:
            elements = np.arange(max(0, x - fixed.HALF_APERTURE),
                                 min(echo.NUM_ELEMENTS, x + fixed.HALF_APERTURE + 1))
            arrival = (echo.transmit_delay(x, z, theta, k)
                       + echo.receive_delay(x, z, elements[None, :], k)).max(axis=1)
            last = np.maximum(last, arrival + echo.PULSE_HALF + 2)
    inside = np.flatnonzero(last < length)
    if inside.size == 0:
        raise ValueError(f"no row fits an acquisition of {length} samples")
    return int(inside[-1])


class DeepScene(budget.Scene):
    """The point scene with a fourth depth of targets, at the deepest row whose
    echoes the acquisition holds whole.

    The steps are those of budget.Scene with the targets changed. The delay
    samples and the coherence gain are left out because only the budget's
    prediction uses them.
    """

    def __init__(self, k, thetas, rows):
        self.scene, self.k, self.thetas, self.rows = "point", k, thetas, rows
        self.length = budget.acquisition_length(rows, k)
        x, z, amplitude = echo.point_targets(rows)
        lateral = sorted(set(int(v) for v in x))
        deep = min(deepest_row(thetas, k, self.length, lateral), rows - 8)
        self.targets = (np.concatenate([x, lateral]), np.concatenate([z, [float(deep)] * len(lateral)]),
                        np.concatenate([amplitude, np.ones(len(lateral))]))
        self.window = budget.hann_window()
        self.rf = echo.acquire(self.targets, thetas, k, self.length)

        grid = np.arange(rows)
        self.ref_acc = reference.beamform(self.rf, thetas, k, budget.FNUM, self.window, grid)
        self.shift = max(0, int(np.ceil(np.log2(np.abs(self.ref_acc).max() / budget.OUTPUT_PEAK))))
        self.desc = fixed.make_descriptor(thetas, k, budget.FNUM, self.window, row_count=rows,
                                          out_shift=self.shift)
        self.reference = self.ref_acc / float(1 << self.shift)
        self.signal = np.sum(self.reference ** 2)
        self.ref_widths = budget.lateral_widths(self.reference, self.targets, rows)

    def __str__(self):
        return f"{super().__str__()}, {self.rows} rows"


# Scene and image files

def write_scene(path, raw, desc, coef, eq, length):
    """Descriptor codes, coefficients and raw RF (angles of channels x length) as text."""
    raw = [np.asarray(r, dtype=np.int64) for r in raw]
    channels = raw[0].shape[0]
    with open(path, "w") as out:
        out.write("# accuracy scene\n")
        out.write(f"channels {channels}\nlength {length}\nangles {len(desc.sin)}\n")
        out.write(f"k {desc.k}\nfnum {desc.fnum}\nt0 {desc.t0}\n")
        out.write(f"first_row {desc.first_row}\nrow_count {desc.row_count}\nout_shift {desc.out_shift}\n")
        for a, (s, c) in enumerate(zip(desc.sin, desc.cos)):
            out.write(f"angle {a} {s} {c}\n")
        out.write("window " + " ".join(str(int(w)) for w in desc.window) + "\n")
        out.write("eq " + " ".join(str(int(c)) for c in eq) + "\n")
        for p, taps in enumerate(np.asarray(coef, dtype=np.int64)):
            out.write(f"coef {p} " + " ".join(str(int(c)) for c in taps) + "\n")
        for a, r in enumerate(raw):
            if r.shape != (channels, length):
                raise ValueError(f"RF of angle {a} is {r.shape}, expected {(channels, length)}")
            out.write(f"rf {a}\n")
            np.savetxt(out, r.T, fmt="%d")


def read_image(path):
    """Pixels (rows x columns) of an image file written by the test or the driver."""
    with open(path) as f:
        rows, columns = (int(v) for v in f.readline().split())
        pixels = np.loadtxt(f, dtype=np.int64, ndmin=2)
    if pixels.shape != (rows, columns):
        raise ValueError(f"{path}: {pixels.shape} pixels, the header says {(rows, columns)}")
    return pixels


# The reference model's scene driver

def build_driver(folder):
    """Compiles the scene driver with the reference model into folder; returns its path."""
    os.makedirs(folder, exist_ok=True)
    binary = os.path.join(folder, "scene_image")
    model = os.path.join(ROOT, "dv", "model")
    sources = [os.path.join(HERE, "scene_image.cpp"), os.path.join(model, "cbf_model.cpp")]
    command = [os.environ.get("CXX", "g++"), "-O2", "-std=c++17", "-Wall", "-Wextra", "-I" + model,
               "-o", binary] + sources
    subprocess.run(command, check=True)
    return binary


def model_image(driver, scene_path, image_path):
    subprocess.run([driver, scene_path, image_path], check=True, stdout=subprocess.DEVNULL)
    return read_image(image_path)


# The RTL

def simulate(sim, scene_path, image_path, log_path):
    """Runs the top-level image test; returns (passed, seconds)."""
    start = time.time()
    with open(log_path, "w") as log:
        command = [sim, "+test=top_image", "+seed=1", f"+scene={scene_path}", f"+image={image_path}"]
        result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    seconds = time.time() - start
    with open(log_path) as log:
        passed = result.returncode == 0 and any(line.startswith("top_image: PASS") for line in log)
    return passed, seconds


class Case:
    """One accuracy scene with its files and the images of both models."""

    def __init__(self, scene, k, thetas, rows, coef, eq, folder, driver, name):
        # A point scene over every row takes targets down to the deepest ones
        if scene == "point" and rows == fixed.MAX_ROWS:
            self.scene = DeepScene(k, thetas, rows)
        else:
            self.scene = budget.Scene(scene, k, thetas, rows)
        self.name = name
        self.path = os.path.join(folder, self.name)
        write_scene(self.path + ".scene", self.scene.rf, self.scene.desc, coef, eq, self.scene.length)
        result = fixed.beamform(self.scene.rf, self.scene.desc, coef, eq)
        self.fixed = result["pixels"]
        self.saturated = result["capture_saturated"] + result["output_saturated"]
        self.model = model_image(driver, self.path + ".scene", self.path + ".model.img")

    def simulate(self, sim):
        """The block's image, or None when the simulation failed; and the seconds it took."""
        image = self.path + ".rtl.img"
        if os.path.exists(image):
            os.remove(image)
        passed, seconds = simulate(sim, self.path + ".scene", image, self.path + ".rtl.log")
        print(f"{self.name}: simulation {'passed' if passed else 'FAILED'} in {seconds:.0f} s", flush=True)
        return (read_image(image) if passed else None), seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True, help="full-size top-level testbench")
    parser.add_argument("--build", required=True, help="folder for scenes, images, logs and the driver")
    parser.add_argument("--rows", type=int, default=budget.ROWS)
    parser.add_argument("--jobs", type=int, default=1, help="simulations run at once")
    parser.add_argument("--only", nargs="*", help="configurations to run, by name")
    parser.add_argument("--list", action="store_true", help="print the configuration names and stop")
    args = parser.parse_args()
    start = time.time()
    every = ([(config_name(*c), (*c, args.rows)) for c in CONFIGS]
             + [(config_name(*c), (*c[:3], c[3] or args.rows)) for c in RANGE_CONFIGS])
    if args.list:
        print("\n".join(name for name, _ in every))
        return 0
    unknown = sorted(set(args.only or []) - {name for name, _ in every})
    if unknown:
        print(f"FAIL: no configuration named {', '.join(unknown)} (--list gives the names)")
        return 1
    configs = [(name, c) for name, c in every if not args.only or name in args.only]
    if not configs:
        print("FAIL: no configuration selected")
        return 1
    os.makedirs(args.build, exist_ok=True)

    coef, eq = coefgen.read(coefgen.DEFAULT_PATH)
    driver = build_driver(os.path.join(args.build, "driver"))
    cases = []
    for name, (scene, k, thetas, rows) in configs:
        cases.append(Case(scene, k, thetas, rows, coef, eq, args.build, driver, name))
        print(f"{name}: scene written, {rows} rows, L = {cases[-1].scene.length}", flush=True)
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(lambda case: case.simulate(args.sim), cases))

    failures, misses, rows = [], [], []
    for case, (pixels, seconds) in zip(cases, results):
        s = case.scene
        row = [s.scene, f"{s.k:g}", len(s.thetas), s.rows, s.length, s.shift]
        if pixels is None:
            failures.append(f"{s}: simulation failed (log {case.path}.rtl.log)")
            rows.append(row + ["-"] * 5 + [f"{seconds:.0f}"])
            continue
        same_fixed = np.array_equal(pixels, case.fixed)
        same_model = np.array_equal(pixels, case.model)
        if not same_fixed:
            failures.append(f"{s}: the RTL image differs from the NumPy integer model")
        if not same_model:
            failures.append(f"{s}: the RTL image differs from the C++ reference model")
        if case.saturated:
            failures.append(f"{s}: saturated samples or pixels")

        error = np.sum((pixels - s.reference) ** 2)
        ratio = budget.db(s.signal / error) if error > 0 else np.inf
        if ratio < budget.TARGET_DB:
            misses.append(f"{s}: {ratio:.1f} dB is below {budget.TARGET_DB:g} dB")
        width, change = "-", "-"
        if s.scene == "point":
            widths = budget.lateral_widths(pixels.astype(float), s.targets, s.rows)
            diff = np.abs(widths / s.ref_widths - 1.0)
            worst = int(np.nanargmax(diff)) if np.any(np.isfinite(diff)) else 0
            width = f"{s.ref_widths[worst]:.3f}/{widths[worst]:.3f}"
            change = f"{100 * np.max(diff):.2f}"
            if not np.max(diff) <= budget.WIDTH_TOLERANCE:
                failures.append(f"{s}: width differs by {change}%")
        rows.append(row + [budget.fmt(ratio), width, change, "yes" if same_fixed else "NO",
                           "yes" if same_model else "NO", f"{seconds:.0f}"])

    print()
    print(f"RTL image against the reference, F = {budget.FNUM:g}, Hann window")
    print(budget.table(["scene", "k", "angles", "rows", "L", "shift", "ratio dB", "width ref/RTL",
                        "width diff %", "= NumPy", "= C++", "sim s"], rows))
    print(f"Run time {time.time() - start:.0f} s")
    return budget.verdict(misses, failures, f"every RTL image equals both models and is at least "
                          f"{budget.TARGET_DB:g} dB above its error, "
                          f"widths within {budget.WIDTH_TOLERANCE:.0%}")


if __name__ == "__main__":
    sys.exit(main())
