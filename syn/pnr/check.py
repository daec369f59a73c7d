#!/usr/bin/env python3
"""Reads one unit's synthesis, layout and equivalence results and prints its line."""

import argparse
import json
import re
import sys
import time
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = (("setup", "max"), ("hold", "min"))


class CheckError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise CheckError(f"missing {path}")
    return path.read_text()


def read_json(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise CheckError(f"unparsed {path}: {error}") from error


def synth_cells(stat, unit):
    text = read_text(stat)
    match = re.search(
        rf"^=== {re.escape(unit)} ===\n(?:.*\n)*?\s+(\d+)\s+\S+\s+cells$", text, re.M
    )
    if not match:
        raise CheckError(f"no cell count for {unit} in {stat}")
    return int(match.group(1))


def layout_cells(path):
    counts = {}
    for line in read_text(path).splitlines():
        words = line.split()
        if len(words) != 2 or not words[1].isdigit():
            raise CheckError(f"unparsed cell count line in {path}: {line!r}")
        counts[words[0]] = int(words[1])
    missing = {"logic_cells", "hold_buffers", "macros"} - set(counts)
    if missing:
        raise CheckError(f"{path} lacks {', '.join(sorted(missing))}")
    return counts


def wall_time(started):
    try:
        return round(time.time() - int(read_text(started).strip()))
    except ValueError as error:
        raise CheckError(f"unparsed start time in {started}") from error


def routed_nets(reports):
    counts = {}
    for line in read_text(reports / "6_signoff_nets.rpt").splitlines():
        words = line.split()
        if len(words) == 2 and words[0] == "unrouted":
            continue
        if len(words) == 2 and words[0] in ("signal_nets", "unrouted_nets") and words[1].isdigit():
            counts[words[0]] = int(words[1])
            continue
        raise CheckError(f"unparsed net report line: {line!r}")
    if set(counts) != {"signal_nets", "unrouted_nets"} or counts["signal_nets"] == 0:
        raise CheckError("net report incomplete")
    return counts["signal_nets"], counts["unrouted_nets"]


def drc_count(reports, logs):
    listed = 0
    for line in read_text(reports / "5_route_drc.rpt").splitlines():
        if line.startswith("violation type:"):
            listed += 1
        elif line.strip() and not line[0].isspace():
            raise CheckError(f"unparsed router DRC line: {line!r}")
    metrics = read_json(logs / "5_2_route.json")
    if "detailedroute__route__drc_errors" not in metrics:
        raise CheckError("router DRC count missing from the route metrics")
    counted = int(metrics["detailedroute__route__drc_errors"])
    if counted != listed:
        raise CheckError(f"router DRC count {counted} differs from the {listed} listed")
    return counted


def worst_path(reports, corner, kind):
    path = reports / f"6_signoff_{corner}_{kind}.json"
    try:
        checks = read_json(path)["checks"]
    except (KeyError, TypeError) as error:
        raise CheckError(f"unparsed timing report {path}: {error}") from error
    if not checks:
        raise CheckError(f"no constrained path in {path}")
    worst = None
    for check in checks:
        slack = check.get("slack")
        if not isinstance(slack, (int, float)):
            raise CheckError(f"path without slack in {path}")
        if worst is None or slack < worst["slack"]:
            worst = check
    return worst


def agree_with_flow(logs, worst):
    """The flow's own worst slack over both corners must match the per-corner paths."""
    metrics = read_json(logs / "6_report.json")
    for name in ("setup", "hold"):
        key = f"finish__timing__{name}__ws"
        if key not in metrics:
            raise CheckError(f"{key} missing from the final metrics")
        if name not in worst:
            continue
        if abs(float(metrics[key]) - worst[name] * 1e12) > 0.5:
            raise CheckError(
                f"{key} is {metrics[key]} ps, the corner reports give {worst[name] * 1e12:.1f} ps"
            )


def describe(check):
    cells = []
    for step in check.get("source_path", []):
        instance = step.get("instance")
        if instance and (not cells or cells[-1][0] != instance):
            cells.append((instance, step.get("cell", "")))
    logic = " ".join(cell for _, cell in cells)
    return (
        f"{check['startpoint']} -> {check['endpoint']} ({check['path_group']}), "
        f"slack {check['slack'] * 1e12:.1f} ps, {len(cells)} cells: {logic}"
    )


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--synth-stat", type=Path, required=True)
    parser.add_argument("--reports", type=Path, required=True)
    parser.add_argument("--logs", type=Path, required=True)
    parser.add_argument("--flow-failed", type=Path, required=True)
    parser.add_argument("--equivalence", type=Path, required=True)
    parser.add_argument("--started", type=Path, required=True)
    parser.add_argument("--parameters", default="")
    parser.add_argument("--record", type=Path)
    args = parser.parse_args()

    fields = []
    failures = []
    worst = {}
    record = {"unit": args.unit, "parameters": args.parameters.split()}

    def step(name, action):
        try:
            return action()
        except CheckError as error:
            failures.append(f"{name}: {error}")
            return None

    cells = step("synthesis", lambda: synth_cells(args.synth_stat, args.unit))
    fields.append(f"cells {cells if cells is not None else '?'}")
    record["synthesis_cells"] = cells

    if args.flow_failed.exists():
        failures.append("layout: the flow stopped before its final report")

    placed = step("placed cells", lambda: layout_cells(args.reports / "4_pre_cts_cells.rpt"))
    final = step("routed cells", lambda: layout_cells(args.reports / "6_signoff_cells.rpt"))
    record["placed_cells"] = placed["logic_cells"] if placed else None
    record["routed_cells"] = final["logic_cells"] if final else None
    record["hold_buffers"] = final["hold_buffers"] if final else None
    record["macros"] = final["macros"] if final else None
    fields.append(
        f"placed {record['placed_cells'] if placed else '?'}, "
        f"routed {record['routed_cells'] if final else '?'} "
        f"with {record['hold_buffers'] if final else '?'} hold buffers"
    )

    for corner in CORNERS:
        figures = []
        for name, kind in CHECKS:
            check = step(f"{corner} {name}", lambda: worst_path(args.reports, corner, kind))
            if check is None:
                figures.append(f"{name} ?")
                record[f"{corner}_{name}"] = None
                continue
            record[f"{corner}_{name}"] = round(check["slack"] * 1e12, 1)
            worst[name] = min(worst.get(name, check["slack"]), check["slack"])
            figures.append(f"{name} {check['slack'] * 1e12:+.1f}")
            if check["slack"] < 0:
                failures.append(f"{corner} {name}: {describe(check)}")
        fields.append(f"{corner} " + " ".join(figures))

    step("flow metrics", lambda: agree_with_flow(args.logs, worst))

    drc = step("router DRC", lambda: drc_count(args.reports, args.logs))
    fields.append(f"DRC {drc if drc is not None else '?'}")
    record["drc"] = drc
    if drc:
        failures.append(f"router DRC: {drc} violations")

    nets = step("routing", lambda: routed_nets(args.reports))
    record["nets"] = nets[0] if nets else None
    record["unrouted_nets"] = nets[1] if nets else None
    if nets is None:
        fields.append("nets ?")
    else:
        fields.append(f"nets routed {nets[0] - nets[1]}/{nets[0]}")
        if nets[1]:
            failures.append(f"routing: {nets[1]} nets unrouted")

    try:
        code = int(read_text(args.equivalence).strip())
    except (CheckError, ValueError):
        code = None
    verdict = {0: "equal", 1: "differ", 2: "undecided"}.get(code, "not run")
    fields.append(f"equivalence {verdict}")
    record["equivalence"] = verdict
    if code != 0:
        failures.append(f"equivalence: exit code {code}")

    wall = step("wall time", lambda: wall_time(args.started))
    fields.append(f"wall {wall if wall is not None else '?'} s")
    record["wall_s"] = wall

    for failure in failures:
        print(f"  {failure}")
    status = "FAIL" if failures else "PASS"
    record["status"] = status
    record["failures"] = failures
    if args.record:
        args.record.write_text(json.dumps(record, indent=2) + "\n")
    print(f"{status} {args.unit}: " + ", ".join(fields) + " (slack in ps)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
