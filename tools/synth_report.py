#!/usr/bin/env python3
"""Summary of one gatesyn run: cells, area, setup slack per clock and the worst paths.

Exits 1 if setup slack is negative, and 2 if a report is missing or has a line
that is not understood.
"""

import argparse
import pathlib
import re
import sys

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)(?:, from (\S+))?$")
PATH_ROW = re.compile(r"^\s*-?[\d.]+\s+-?[\d.]+\s+[v^]\s+\d+\s+[\d.]+\s+[\d.]+\s+(\S+) -> (\S+) \((\S+)\) (\S+)$")
FLOW_040 = re.compile(
    r"FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); (.*?) (?:is )?(met with|missed by) ([\d.]+) ps"
)
RESULT_KEYS = ("cells", "registers", "area", "worst slack", "total negative slack")


class ReportError(Exception):
    pass


def read(folder, name):
    path = folder / name
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def parse_results(text):
    values = {}
    for line in text.splitlines():
        key = next((key for key in RESULT_KEYS if line.startswith(key + " ")), None)
        if key and not line.startswith("#"):
            word = line[len(key) + 1:].strip()
            values[key] = None if word == "none" else float(word)
    missing = [key for key in RESULT_KEYS if key not in values]
    if missing:
        raise ReportError(f"results report lacks {', '.join(missing)}")
    return values


def parse_endpoints(text, name):
    lines = text.splitlines()
    if not lines:
        raise ReportError(f"{name} is empty (the report failed)")
    if lines == ["no path is found"]:
        return []
    endpoints = []
    for line in lines:
        match = ENDPOINT.match(line)
        if not match:
            raise ReportError(f"{name}: unparsed line: {line}")
        endpoints.append((match.group(1), float(match.group(2)), match.group(3)))
    return endpoints


def parse_paths(text):
    paths = []
    for line in text.splitlines():
        if line.startswith("Endpoint "):
            match = ENDPOINT.match(line)
            if not match:
                raise ReportError(f"paths report: unparsed line: {line}")
            paths.append({"end": match.group(1), "slack": float(match.group(2)), "start": None, "rows": []})
        elif line.startswith("Startpoint "):
            paths[-1]["start"] = line.split()[1].rstrip(",")
        elif paths and PATH_ROW.match(line):
            paths[-1]["rows"].append(PATH_ROW.match(line).group(1, 3))
    for path in paths:
        if path["start"] is None or not path["rows"]:
            raise ReportError(f"paths report: no start or cells for {path['end']}")
        # The launching register's clock-to-output arc is no logic level
        start_cell = path["start"].rsplit("/", 1)[0]
        path["levels"] = sum(1 for pin, _ in path["rows"] if pin.rsplit("/", 1)[0] != start_cell)
    return paths


def parse_log(text):
    errors = [line for line in text.splitlines() if line.startswith("ERROR")]
    if errors:
        raise ReportError("synthesis log has errors: " + errors[0])
    match = FLOW_040.search(text)
    if not match:
        raise ReportError("synthesis log has no estimate note (FLOW-040) in a known form")
    latest = re.search(r"FLOW-046\] the latest path runs from (\S+) to (\S+);", text)
    estimate = {
        "cells": int(match.group(1)),
        "area": float(match.group(3)),
        "clock": match.group(4),
        "slack": (-1.0 if match.group(5) == "missed by" else 1.0) * float(match.group(6)),
        "latest": latest.group(1, 2) if latest else None,
    }
    return estimate, [line for line in text.splitlines() if re.search(r"\[SDC-\d+\]", line)]


def parse_hold(text):
    worst = re.search(r"^hold worst slack (-?[\d.]+)$", text, re.M)
    total = re.search(r"^hold total negative slack (-?[\d.]+)$", text, re.M)
    if not worst or not total:
        raise ReportError("hold report unparsed")
    return float(worst.group(1)), float(total.group(1))


def group_figures(worst_list, failing_list, name):
    """Worst slack, total negative slack, failing endpoints and the worst between registers."""
    if not worst_list:
        if failing_list:
            raise ReportError(f"{name}: failing endpoints but no worst endpoint")
        return None
    worst = min(slack for _, slack, _ in worst_list)
    negative = [slack for _, slack, _ in failing_list if slack < 0]
    if (worst < 0) != bool(negative) or (negative and abs(min(negative) - worst) > 0.05):
        raise ReportError(f"{name}: the worst and the failing endpoints disagree")
    # Between registers: a start and an end that are cell pins, not ports
    listed = worst_list + failing_list
    inner = [slack for end, slack, start in listed if "/" in end and start and "/" in start]
    inner_text = f"{min(inner):.1f}" if inner else f"> {max(slack for _, slack, _ in listed):.1f}"
    return worst, sum(negative), len(negative), inner_text


def summarize(folder, top, count):
    """Summary lines, and whether slack is negative or constraint lines were not run."""
    estimate, sdc_warnings = parse_log(read(folder, "synth.log"))
    results = parse_results(read(folder, "results.rpt"))
    area = re.search(r"^area ([\d.]+)$", read(folder, "area.rpt"), re.M)
    if not area:
        raise ReportError("area report unparsed")
    if not (folder / f"{top}.v").is_file():
        raise ReportError(f"netlist {top}.v missing")
    clocks = read(folder, "clocks.txt").split()
    if not clocks:
        raise ReportError("no clock in the constraints")
    groups = {}
    for launch in clocks:
        for capture in clocks:
            names = (f"worst.{launch}.{capture}.rpt", f"failing.{launch}.{capture}.rpt")
            groups[(launch, capture)] = [parse_endpoints(read(folder, name), name) for name in names]
    paths = parse_paths(read(folder, "paths.rpt"))
    hold = parse_hold(read(folder, "hold.rpt")) if (folder / "hold.rpt").is_file() else None

    out = [f"{top} in {folder}",
           f"cells {int(results['cells'])}, registers {int(results['registers'])}, area {float(area.group(1)):.1f} um2",
           f"estimate with layout (FLOW-040): {estimate['cells']} cells, area {estimate['area']:.1f}, "
           f"{estimate['clock']} slack {estimate['slack']:+.0f} ps"
           + (f", latest path {estimate['latest'][0]} -> {estimate['latest'][1]}" if estimate["latest"] else "")]
    failed = bool(sdc_warnings)
    if sdc_warnings:
        out.append(f"constraints: {len(sdc_warnings)} lines not run")
        out.extend("  " + line for line in sdc_warnings)
    else:
        out.append("constraints: every line run")

    # Setup per clock: each clock with itself, then both directions of every crossing
    out.append("setup, ideal clocks (ps):")
    out.append(f"  {'group':<28} {'worst':>9} {'total neg':>11} {'failing':>8} {'reg to reg':>11}")
    worst_all = None
    for launch, capture in [(c, c) for c in clocks] + [(a, b) for a in clocks for b in clocks if a != b]:
        label = launch if launch == capture else f"{launch} -> {capture}"
        figures = group_figures(*groups[(launch, capture)], label)
        if figures is None:
            out.append(f"  {label:<28} {'no path':>9}")
            continue
        worst, tns, failing, inner_text = figures
        worst_all = worst if worst_all is None else min(worst_all, worst)
        out.append(f"  {label:<28} {worst:9.1f} {tns:11.1f} {failing:8d} {inner_text:>11}")
        failed = failed or worst < 0
    if worst_all is None:
        raise ReportError("no timed path in any clock group")
    if results["worst slack"] is None:
        raise ReportError("the results report times no path, the clock groups do")
    if abs(results["worst slack"] - worst_all) > 0.2:
        raise ReportError(f"worst slack {results['worst slack']} of the results differs from "
                          f"{worst_all} of the clock groups")
    failed = failed or results["worst slack"] < 0
    out.append(f"  design worst {results['worst slack']:.1f}, total negative {results['total negative slack']:.1f}")

    # Hold before the clock tree is shown, not judged: layout repairs it
    if hold is None:
        out.append("hold: not timed by synthesis (make synth-hold times it at the fast corner)")
    else:
        out.append(f"hold, fast corner, ideal clocks: worst {hold[0]:.1f} ps, total negative {hold[1]:.1f} ps")

    out.append(f"{min(count, len(paths))} worst paths:")
    out.append(f"  {'slack':>8} {'levels':>6}  start -> end")
    out.extend(f"  {path['slack']:8.1f} {path['levels']:6d}  {path['start']} -> {path['end']}" for path in paths[:count])
    return out, failed


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("folder", type=pathlib.Path)
    parser.add_argument("--top", default="cbf_top")
    parser.add_argument("--paths", type=int, default=10)
    args = parser.parse_args()
    try:
        out, failed = summarize(args.folder, args.top, args.paths)
    except (ReportError, ValueError) as error:
        print(f"synth summary: {error}", file=sys.stderr)
        return 2
    text = "\n".join(out)
    print(text)
    (args.folder / "summary.txt").write_text(text + "\n")
    if failed:
        print("synth summary: FAIL (negative slack or constraints not run)", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
