#!/usr/bin/env python3
"""Image quality of the RTL, with its image checked against both bit-exact models."""

import argparse
import os
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from dataclasses import replace

for variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import numpy as np

import budget
import coefgen
import fixed

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = coefgen.ROOT
CONFIGS = [("point", 4.0, budget.EIGHT_ANGLES), ("speckle", 4.0, budget.EIGHT_ANGLES),
           ("point", 4.0, budget.ONE_ANGLE), ("speckle", 4.0, budget.ONE_ANGLE),
           ("point", 8.0, budget.EIGHT_ANGLES), ("speckle", 8.0, budget.EIGHT_ANGLES)]

# Ends of the range: 32 angles on the usual rows, and every row of a 4,096-sample
# acquisition with targets down to the deepest row the aperture sees whole
RANGE_CONFIGS = [budget.Config("point", 4.0, "a32"),
                 budget.Config("point", 4.0, "a8", rows=budget.LARGE_ROWS, aperture_end=True),
                 budget.Config("point", 4.0, "a8", pitch=fixed.HALF)]


def config_name(scene, k, thetas, rows=None):
    return f"{scene}_k{k:g}_a{len(thetas)}" + (f"_r{rows}" if rows else "")


def budget_config(scene, k, thetas, rows):
    angles = next(name for name, values in budget.ANGLE_SETS.items() if values is thetas)
    return budget.Config(scene, k, angles, rows=rows)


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
        if desc.pitch != fixed.FULL:
            out.write(f"pitch {desc.pitch}\n")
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

    def __init__(self, config, coef, eq, folder, driver, name):
        self.scene = config.build()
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
    every = [(config_name(*c), budget_config(*c, args.rows)) for c in CONFIGS]
    for config in RANGE_CONFIGS:
        if config.rows == budget.ROWS:
            config = replace(config, rows=args.rows)
        every.append((config.name, config))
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
    for name, config in configs:
        cases.append(Case(config, coef, eq, args.build, driver, name))
        print(f"{name}: scene written, {config.rows} rows, L = {cases[-1].scene.length}", flush=True)
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(lambda case: case.simulate(args.sim), cases))

    failures, misses, rows = [], [], []
    for case, (pixels, seconds) in zip(cases, results):
        s = case.scene
        row = [s.scene, "half" if s.pitch == fixed.HALF else "full", f"{s.k:g}", len(s.thetas), s.rows,
               s.length, s.shift]
        if pixels is None:
            failures.append(f"{case.name}: simulation failed (log {case.path}.rtl.log)")
            rows.append(row + ["-"] * 5 + [f"{seconds:.0f}"])
            continue
        same_fixed = np.array_equal(pixels, case.fixed)
        same_model = np.array_equal(pixels, case.model)
        if not same_fixed:
            failures.append(f"{case.name}: the RTL image differs from the NumPy integer model")
        if not same_model:
            failures.append(f"{case.name}: the RTL image differs from the C++ reference model")
        if case.saturated:
            failures.append(f"{case.name}: saturated samples or pixels")

        error = np.sum((pixels - s.reference) ** 2)
        ratio = budget.db(s.signal / error) if error > 0 else np.inf
        if ratio < budget.TARGET_DB:
            misses.append(f"{case.name}: {ratio:.1f} dB is below {budget.TARGET_DB:g} dB")
        width, change = "-", "-"
        if s.scene == "point":
            widths = budget.lateral_widths(pixels.astype(float), s.targets, s.rows, s.first_row, s.pitch)
            diff = np.abs(widths / s.ref_widths - 1.0)
            worst = int(np.nanargmax(diff)) if np.any(np.isfinite(diff)) else 0
            width = f"{s.ref_widths[worst]:.3f}/{widths[worst]:.3f}"
            change = f"{100 * np.max(diff):.2f}"
            if not np.max(diff) <= budget.WIDTH_TOLERANCE:
                failures.append(f"{case.name}: width differs by {change}%")
        rows.append(row + [budget.fmt(ratio), width, change, "yes" if same_fixed else "NO",
                           "yes" if same_model else "NO", f"{seconds:.0f}"])

    print()
    print(f"RTL image against the reference, F = {budget.FNUM:g}, Hann window")
    print(budget.table(["scene", "pitch", "k", "angles", "rows", "L", "shift", "ratio dB", "width ref/RTL",
                        "width diff %", "= NumPy", "= C++", "sim s"], rows))
    print(f"Run time {time.time() - start:.0f} s")
    return budget.verdict(misses, failures, f"every RTL image equals both models and is at least "
                          f"{budget.TARGET_DB:g} dB above its error, "
                          f"widths within {budget.WIDTH_TOLERANCE:.0%}")


if __name__ == "__main__":
    sys.exit(main())
