#!/usr/bin/env python3
"""Reads one unit's synthesis, layout and equivalence results and prints its line."""

import argparse
import json
import re
import sys
import time
from pathlib import Path


class CheckError(Exception):
    pass


def need(value, message):
    if not value:
        raise CheckError(message)
    return value


def read_text(path):
    need(path.is_file(), f"missing {path}")
    return path.read_text()


def read_json(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise CheckError(f"unparsed {path}: {error}") from error


def synth_cells(stat, unit):
    pattern = rf"^=== {re.escape(unit)} ===\n(?:.*\n)*?\s+(\d+)\s+\S+\s+cells$"
    return int(need(re.search(pattern, read_text(stat), re.M), f"no cell count for {unit} in {stat}").group(1))


def layout_cells(path):
    counts = {}
    for line in read_text(path).splitlines():
        words = line.split()
        need(len(words) == 2 and words[1].isdigit(), f"unparsed cell count line in {path}: {line!r}")
        counts[words[0]] = int(words[1])
    missing = {"logic_cells", "hold_buffers", "macros"} - set(counts)
    need(not missing, f"{path} lacks {', '.join(sorted(missing))}")
    return counts


def start_time(path):
    try:
        return int(read_text(path).strip())
    except ValueError as error:
        raise CheckError(f"unparsed start time in {path}") from error


def routed_nets(path):
    counts = {}
    for line in read_text(path).splitlines():
        words = line.split()
        if len(words) == 2 and words[0] in ("signal_nets", "unrouted_nets") and words[1].isdigit():
            counts[words[0]] = int(words[1])
        else:
            need(len(words) == 2 and words[0] == "unrouted", f"unparsed net report line: {line!r}")
    need(set(counts) == {"signal_nets", "unrouted_nets"} and counts["signal_nets"], "net report incomplete")
    return counts["signal_nets"], counts["unrouted_nets"]


def drc_count(reports, logs):
    listed = 0
    for line in read_text(reports / "5_route_drc.rpt").splitlines():
        if line.startswith("violation type:"):
            listed += 1
        else:
            need(not line.strip() or line[0].isspace(), f"unparsed router DRC line: {line!r}")
    metrics = read_json(logs / "5_2_route.json")
    need("detailedroute__route__drc_errors" in metrics, "router DRC count missing from the route metrics")
    counted = metrics["detailedroute__route__drc_errors"]
    need(type(counted) is int, f"router DRC count {counted!r} in the route metrics is not a whole number")
    need(counted == listed, f"router DRC count {counted} differs from the {listed} listed")
    return counted


def stream_out(gds, merge_log, unit):
    # Cells that the merge was allowed to leave empty (macros without a GDS view) are
    # the only empty cells the layout may hold.
    log = read_text(merge_log)
    errors = [line for line in log.splitlines() if line.startswith("[ERROR]")]
    need(not errors, f"GDS merge: {'; '.join(errors[:3])}")
    allowed = set(re.findall(r"^\[WARNING\] LEF Cell '(\S+)' ignored\. Matches GDS_ALLOW_EMPTY\.$", log, re.M))
    need(gds.is_file() and gds.stat().st_size > 0, f"missing or empty {gds}")
    import klayout.db
    layout = klayout.db.Layout()
    layout.read(str(gds))
    tops = [cell.name for cell in layout.top_cells()]
    need(tops == [unit], f"top cells of {gds} are {tops}, not {unit}")
    top = layout.cell(unit)
    need(top.child_instances() > 0 and not top.bbox().empty(), f"{unit} has no instances in {gds}")
    empty = {cell.name for cell in layout.each_cell() if cell.is_empty()}
    need(empty <= allowed, f"empty cells in {gds} not allowed by the merge: {', '.join(sorted(empty - allowed))}")
    return {"gds_bytes": gds.stat().st_size, "gds_cells": layout.cells(), "gds_empty_cells": sorted(empty)}


def worst_path(path):
    try:
        checks = read_json(path)["checks"]
    except (KeyError, TypeError) as error:
        raise CheckError(f"unparsed timing report {path}: {error}") from error
    need(checks, f"no constrained path in {path}")
    need(all(isinstance(check, dict) and isinstance(check.get("slack"), (int, float)) for check in checks),
         f"path without slack in {path}")
    return min(checks, key=lambda check: check["slack"])


def agree_with_flow(logs, worst):
    # The flow's worst slack is over both corners
    metrics = read_json(logs / "6_report.json")
    for name in ("setup", "hold"):
        key = f"finish__timing__{name}__ws"
        need(key in metrics, f"{key} missing from the final metrics")
        if name in worst and abs(float(metrics[key]) - worst[name] * 1e12) > 0.5:
            raise CheckError(f"{key} is {metrics[key]} ps, the corner reports give {worst[name] * 1e12:.1f} ps")


def describe(check):
    need(all(isinstance(check.get(key), str) for key in ("startpoint", "endpoint", "path_group"))
         and isinstance(check.get("source_path", []), list), "path without its start, end, group or steps")
    cells = []
    for step in check.get("source_path", []):
        if step.get("instance") and (not cells or cells[-1][0] != step["instance"]):
            cells.append((step["instance"], step.get("cell", "")))
    return (f"{check['startpoint']} -> {check['endpoint']} ({check['path_group']}), "
            f"slack {check['slack'] * 1e12:.1f} ps, {len(cells)} cells: {' '.join(cell for _, cell in cells)}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    for name in ("synth-stat", "reports", "logs", "flow-failed", "equivalence", "started", "gds"):
        parser.add_argument(f"--{name}", type=Path, required=True)
    parser.add_argument("--parameters", default="")
    parser.add_argument("--record", type=Path)
    args = parser.parse_args()
    failures = []
    record = {"unit": args.unit, "parameters": args.parameters.split()}

    def step(name, action, *inputs):
        try:
            return action(*inputs)
        except CheckError as error:
            failures.append(f"{name}: {error}")
        except (LookupError, TypeError, ValueError, AttributeError) as error:
            # An input of an unexpected shape fails the unit, and the record is still written
            failures.append(f"{name}: unexpected input, {error!r}")
        return None

    # Cells
    record["synthesis_cells"] = step("synthesis", synth_cells, args.synth_stat, args.unit)
    if args.flow_failed.exists():
        failures.append("layout: the flow stopped before its final report")
    placed = step("placed cells", layout_cells, args.reports / "4_pre_cts_cells.rpt") or {}
    final = step("routed cells", layout_cells, args.reports / "6_signoff_cells.rpt") or {}
    record.update(placed_cells=placed.get("logic_cells"), routed_cells=final.get("logic_cells"),
                  hold_buffers=final.get("hold_buffers"), macros=final.get("macros"))

    # Timing per corner, slack in ps
    worst = {}
    for corner in ("WC", "BC"):
        for name, kind in (("setup", "max"), ("hold", "min")):
            path = step(f"{corner} {name}", worst_path, args.reports / f"6_signoff_{corner}_{kind}.json")
            record[f"{corner}_{name}"] = None if path is None else round(path["slack"] * 1e12, 1)
            if path is not None:
                worst[name] = min(worst.get(name, path["slack"]), path["slack"])
            if path is not None and path["slack"] < 0:
                text = step(f"{corner} {name}", describe, path)
                if text:
                    failures.append(f"{corner} {name}: {text}")
    step("flow metrics", agree_with_flow, args.logs, worst)

    # Routing
    record["drc"] = step("router DRC", drc_count, args.reports, args.logs)
    if record["drc"]:
        failures.append(f"router DRC: {record['drc']} violations")
    nets = step("routing", routed_nets, args.reports / "6_signoff_nets.rpt")
    record["nets"], record["unrouted_nets"] = nets or (None, None)
    if record["unrouted_nets"]:
        failures.append(f"routing: {record['unrouted_nets']} nets unrouted")

    # Stream-out
    gds = step("GDS", stream_out, args.gds, args.logs / "6_1_merge.log", args.unit) or {}
    record.update(gds_bytes=gds.get("gds_bytes"), gds_empty_cells=gds.get("gds_empty_cells"))

    # Equivalence and wall time
    try:
        code = int(read_text(args.equivalence).strip())
    except (CheckError, ValueError):
        code = None
    record["equivalence"] = {0: "equal", 1: "differ", 2: "undecided"}.get(code, "not run")
    if code != 0:
        failures.append(f"equivalence: exit code {code}")
    started = step("wall time", start_time, args.started)
    record["wall_s"] = None if started is None else round(time.time() - started)

    def shown(key, form=""):
        return "?" if record[key] is None else format(record[key], form)

    fields = [f"cells {shown('synthesis_cells')}",
              f"placed {shown('placed_cells')}, routed {shown('routed_cells')} "
              f"with {shown('hold_buffers')} hold buffers",
              *(f"{corner} setup {shown(corner + '_setup', '+.1f')} hold {shown(corner + '_hold', '+.1f')}"
                for corner in ("WC", "BC")),
              f"DRC {shown('drc')}",
              "nets ?" if nets is None else f"nets routed {nets[0] - nets[1]}/{nets[0]}",
              "GDS ?" if record["gds_bytes"] is None else f"GDS {record['gds_bytes'] / 1e6:.1f} MB",
              f"equivalence {record['equivalence']}",
              f"wall {shown('wall_s')} s"]
    for failure in failures:
        print(f"  {failure}")
    record["status"] = "FAIL" if failures else "PASS"
    record["failures"] = failures
    if args.record:
        args.record.write_text(json.dumps(record, indent=2) + "\n")
    print(f"{record['status']} {args.unit}: " + ", ".join(fields) + " (slack in ps)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
