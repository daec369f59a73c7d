#!/usr/bin/env python3
"""Summary of one gatesyn run: cells, area, setup slack per clock and the worst paths."""

import argparse
import pathlib
import re
import sys

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)(?:, from (\S+))?$")
STARTPOINT = re.compile(r"Startpoint (\S+?)(?:, (?:rising|falling) edge of \S+)?")
PATH_ROW = re.compile(r"\s*-?[\d.]+\s+-?[\d.]+\s+[v^]\s+\d+\s+[\d.]+\s+[\d.]+\s+(\S+) -> (\S+) \((\S+)\) (\S+)")
# Header, input delay, port, arrival, required and slack rows, and the blank line after a path
OTHER_ROW = re.compile(
    r"|\s+delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net"
    r"|\s*-?[\d.]+\s+-?[\d.]+\s+(?:input delay and latency|[v^]\s+\d+\s+[\d.]+\s+[\d.]+\s+\S+ \(port\) \S+)"
    r"|\s+-?[\d.]+\s+(?:arrival at \S+ \(\S+\)|required|slack \((?:met|violated)\))"
)
FLOW_040 = re.compile(
    r"FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); (.*?) (?:is )?(met with|missed by) ([\d.]+) ps"
)
ESTIMATE_PATH = re.compile(r"^Path from \S+ to \S+: starts at -?[\d.]+, arrives at -?[\d.]+, "
                           r"is needed at -?[\d.]+, slack (-?[\d.]+)$", re.M)
RESULT_KEYS = ("cells", "registers", "area", "worst slack", "total negative slack")


class ReportError(Exception):
    pass


def check(value, message):
    if not value:
        raise ReportError(message)
    return value


def endpoints(text, name):
    lines = check(text.splitlines(), f"{name} is empty (the report failed)")
    if lines == ["no path is found"]:
        return []
    matches = [check(ENDPOINT.match(line), f"{name}: unparsed line: {line}") for line in lines]
    return [(match.group(1), float(match.group(2)), match.group(3)) for match in matches]


def summarize(folder, top):
    def read(name):
        check((folder / name).is_file(), f"missing report {folder / name}")
        return (folder / name).read_text()

    # Log, results, area, netlist and clocks
    log = read("synth.log")
    errors = [line for line in log.splitlines() if line.startswith("ERROR")]
    if errors:
        raise ReportError("synthesis log has errors: " + errors[0])
    estimate = check(FLOW_040.search(log), "synthesis log has no estimate note (FLOW-040) in a known form")
    estimate_area = float(estimate.group(3))
    estimate_summary = (-1.0 if estimate.group(5) == "missed by" else 1.0) * float(estimate.group(6))
    # The FLOW-040 note leaves out paths that end at a kept module's pins, which the
    # estimate report lists, so the estimate is the worst of both
    estimate_paths = [float(slack) for slack in ESTIMATE_PATH.findall(read("estimate.rpt"))]
    check(estimate_paths, "estimate report lists no path")
    estimate_slack = min([estimate_summary] + estimate_paths)
    latest = re.search(r"FLOW-046\] the latest path runs from (\S+) to (\S+);", log)
    sdc_warnings = [line for line in log.splitlines() if re.search(r"\[SDC-\d+\]", line)]
    results = {}
    for line in read("results.rpt").splitlines():
        key = next((key for key in RESULT_KEYS if line.startswith(key + " ")), None)
        if key:
            word = line[len(key) + 1:].strip()
            results[key] = None if word == "none" else float(word)
    missing = [key for key in RESULT_KEYS if key not in results]
    check(not missing, f"results report lacks {', '.join(missing)}")
    area = check(re.search(r"^area ([\d.]+)$", read("area.rpt"), re.M), "area report unparsed")
    check((folder / f"{top}.v").is_file(), f"netlist {top}.v missing")
    clocks = check(read("clocks.txt").split(), "no clock in the constraints")
    groups = {(launch, capture): [endpoints(read(name), name) for name in
                                  (f"worst.{launch}.{capture}.rpt", f"failing.{launch}.{capture}.rpt")]
              for launch in clocks for capture in clocks}

    # Worst paths, with the levels of logic after the launching register
    paths = []
    for line in read("paths.rpt").splitlines():
        endpoint, start, pin = (pattern.fullmatch(line) for pattern in (ENDPOINT, STARTPOINT, PATH_ROW))
        check(endpoint or start or pin or OTHER_ROW.fullmatch(line), f"paths report: unparsed line: {line}")
        check(endpoint or paths, f"paths report: line before the first endpoint: {line}")
        if endpoint:
            paths.append({"end": endpoint.group(1), "slack": float(endpoint.group(2)), "start": None, "pins": []})
        elif start:
            paths[-1]["start"] = start.group(1)
        elif pin:
            paths[-1]["pins"].append(pin.group(1))
    for path in paths:
        check(path["start"] is not None and path["pins"], f"paths report: no start or cells for {path['end']}")
        start_cell = path["start"].rsplit("/", 1)[0]
        path["levels"] = sum(1 for pin in path["pins"] if pin.rsplit("/", 1)[0] != start_cell)

    hold = None
    if (folder / "hold.rpt").is_file():
        text = read("hold.rpt")
        matches = [re.search(rf"^hold {name} (-?[\d.]+)$", text, re.M)
                   for name in ("worst slack", "total negative slack")]
        check(all(matches), "hold report unparsed")
        hold = [float(match.group(1)) for match in matches]

    out = [f"{top} in {folder}",
           f"cells {int(results['cells'])}, registers {int(results['registers'])}, area {float(area.group(1)):.1f} um2",
           f"estimate with layout (FLOW-040): {int(estimate.group(1))} cells, area {estimate_area:.1f}, "
           f"{estimate.group(4)} slack {estimate_slack:+.0f} ps"
           + (f" (note {estimate_summary:+.0f} ps)" if round(estimate_slack) < round(estimate_summary) else "")
           + (f", latest path {latest.group(1)} -> {latest.group(2)}" if latest else "")]
    if sdc_warnings:
        out += [f"constraints: {len(sdc_warnings)} lines not run"] + ["  " + line for line in sdc_warnings]
    else:
        out.append("constraints: every line run")

    # Setup per clock: each clock with itself, then both directions of every crossing
    out += ["setup, ideal clocks (ps):",
            f"  {'group':<28} {'worst':>9} {'total neg':>11} {'failing':>8} {'reg to reg':>11}"]
    failed = bool(sdc_warnings)
    worsts = []
    for launch, capture in [(c, c) for c in clocks] + [(a, b) for a in clocks for b in clocks if a != b]:
        label = launch if launch == capture else f"{launch} -> {capture}"
        worst_list, failing_list = groups[(launch, capture)]
        if not worst_list:
            check(not failing_list, f"{label}: failing endpoints but no worst endpoint")
            out.append(f"  {label:<28} {'no path':>9}")
            continue
        worst = min(slack for _, slack, _ in worst_list)
        negative = [slack for _, slack, _ in failing_list if slack < 0]
        if (worst < 0) != bool(negative) or (negative and abs(min(negative) - worst) > 0.05):
            raise ReportError(f"{label}: the worst and the failing endpoints disagree")

        # Between registers: a start and an end that are cell pins, not ports
        listed = worst_list + failing_list
        inner = [slack for end, slack, start in listed if "/" in end and start and "/" in start]
        inner_text = f"{min(inner):.1f}" if inner else f"> {max(slack for _, slack, _ in listed):.1f}"
        out.append(f"  {label:<28} {worst:9.1f} {sum(negative):11.1f} {len(negative):8d} {inner_text:>11}")
        worsts.append(worst)
        failed = failed or worst < 0
    check(worsts, "no timed path in any clock group")
    check(results["worst slack"] is not None, "the results report times no path, the clock groups do")
    if abs(results["worst slack"] - min(worsts)) > 0.2:
        raise ReportError(f"worst slack {results['worst slack']} of the results differs from "
                          f"{min(worsts)} of the clock groups")
    failed = failed or results["worst slack"] < 0 or estimate_slack < 0
    out.append(f"  design worst {results['worst slack']:.1f}, total negative {results['total negative slack']:.1f}")

    check(paths, "paths report lists no path")

    # Hold before the clock tree is shown, not judged: layout repairs it
    out.append(f"hold, fast corner, ideal clocks: worst {hold[0]:.1f} ps, total negative {hold[1]:.1f} ps" if hold
               else "hold: not timed by synthesis (make synth-hold times it at the fast corner)")
    out += [f"{len(paths[:10])} worst paths:", f"  {'slack':>8} {'levels':>6}  start -> end"]
    out.extend(f"  {path['slack']:8.1f} {path['levels']:6d}  {path['start']} -> {path['end']}" for path in paths[:10])
    return out, failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", type=pathlib.Path)
    parser.add_argument("--top", default="cbf_top")
    args = parser.parse_args()
    try:
        out, failed = summarize(args.folder, args.top)
    except Exception as error:
        # A report that cannot be read, or a crash, exits 2, apart from the 1 of a failed design
        print(f"synth summary: {error}", file=sys.stderr)
        return 2
    text = "\n".join(out)
    print(text)
    (args.folder / "summary.txt").write_text(text + "\n")
    if failed:
        print("synth summary: FAIL (negative slack in the report or the estimate, or constraints not run)", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
