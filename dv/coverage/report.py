#!/usr/bin/env python3
"""Line, branch and cover point figures of the RTL from merged coverage data."""

import argparse
import collections
import glob
import re
import sys

TARGET = 90.0

# Verilator files the arms of if chains and the items of a case as line points.
# They are branches too, so they count in both figures.
ARM_COMMENTS = ("if", "else", "elsif", "case")

# A checker bound to several ports names its points after the bound instance, so
# aw_backpressure under u_cover_rf is rf_aw_backpressure.
PORT_CHECKERS = ("dv/cover/cbf_cover_axi.sv",)


def parse_lines(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path, errors):
    """Points merged over instances and builds: (file, line, column, type, name)."""
    points = collections.defaultdict(lambda: [0, set()])
    with open(path, encoding="latin-1") as handle:
        for row in handle:
            match = re.match(r"^C '(.*)' (\d+)$", row.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
            name = fields.get("o", fields.get("bin", ""))
            if fields.get("f") in PORT_CHECKERS:
                port = re.search(r"(?:^|\.)u_cover_(\w+)\.", fields.get("h", ""))
                if not port:
                    errors.append(f"point {name} of {fields['f']} has no u_cover_PORT instance: {fields.get('h')}")
                    continue
                name = f"{port.group(1)}_{name}"
            line = int(fields.get("l", "0"))
            key = (fields.get("f", ""), line, int(fields.get("n", "0")), fields.get("t", ""), name)
            points[key][0] += int(match.group(2))
            points[key][1] |= parse_lines(fields["S"]) if "S" in fields else {line}
    return points


def read_exclusions(path, errors):
    """Rows of FILE | PATTERN | REASON; PATTERN is matched against the point's own line."""
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, row in enumerate(handle, 1):
            row = row.strip()
            if not row or row.startswith("#"):
                continue
            parts = [part.strip() for part in row.split("|")]
            if len(parts) != 3 or not all(parts):
                errors.append(f"{path}:{number}: needs FILE | PATTERN | REASON")
                continue
            exclusions.append({"file": parts[0], "pattern": re.compile(parts[1]), "reason": parts[2],
                               "where": f"{path}:{number}", "hits": 0})
    return exclusions


def read_plan(path, errors):
    """Cover point names from the first column of the plan's cover point tables."""
    try:
        with open(path, encoding="utf-8") as handle:
            text = handle.read().split("\n")
    except OSError as error:
        errors.append(f"{path}: {error.strerror}")
        return []
    names = []
    in_table = header = False
    for row in text:
        if row.strip().startswith(".. list-table::"):
            in_table, header = False, True
            continue
        match = re.match(r"^\s*\* - (.*)$", row)
        if not match:
            continue
        cell = match.group(1).strip()
        if header:
            header, in_table = False, cell == "Cover point"
        elif in_table:
            name = re.fullmatch(r"``(\w+)``", cell)
            if name:
                names.append(name.group(1))
            else:
                errors.append(f"{path}: cover point cell {cell!r} is not a ``name``")
    if not names:
        errors.append(f"{path}: no cover point table")
    for name in sorted({name for name in names if names.count(name) > 1}):
        errors.append(f"{path}: cover point {name} listed twice")
    return names


def source_lines(cache, name):
    if name not in cache:
        try:
            with open(name, encoding="utf-8") as handle:
                cache[name] = handle.read().split("\n")
        except OSError:
            cache[name] = []
    return cache[name]


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", help="merged coverage data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True, help="test plan with the cover point table")
    args = parser.parse_args()

    errors = []
    points = read_points(args.data, errors)
    exclusions = read_exclusions(args.exclusions, errors)
    plan = read_plan(args.plan, errors)
    sources = {}

    # Lines and branches of the RTL, less the exclusions
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    named = collections.defaultdict(lambda: [0, set()])
    excluded = 0
    for key, (count, named_lines) in sorted(points.items()):
        name, line, _, kind, comment = key
        if kind in ("user", "covergroup"):
            named[comment][0] += count
            named[comment][1].add(f"{name}:{line}")
            continue
        if not name.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        text = source_lines(sources, name)
        text = text[line - 1] if 0 < line <= len(text) else ""
        rule = next((rule for rule in exclusions if rule["file"] == name and rule["pattern"].search(text)), None)
        if rule:
            rule["hits"] += 1
            excluded += 1
            continue
        for number in named_lines:
            lines[name][number] = max(lines[name].get(number, 0), count)
        if kind == "branch" or comment in ARM_COMMENTS:
            branches[name][key] = count

    # A file without points is either wiring alone, or code that no test elaborates.
    # The latter is a miss unless a rule for the file matches one of its lines.
    unbuilt = {}
    wiring = []
    for name in sorted(glob.glob("rtl/*.sv")):
        if name in lines or name in branches:
            continue
        text = source_lines(sources, name)
        if not any(re.match(r"\s*(always\w*|initial|final)\b", row) for row in text):
            if any(row.startswith("module ") for row in text):
                wiring.append(name)
            continue
        rule = next((rule for rule in exclusions if rule["file"] == name
                     and any(rule["pattern"].search(row) for row in text)), None)
        if rule:
            rule["hits"] += 1
        unbuilt[name] = rule
    for rule in exclusions:
        if rule["hits"] == 0:
            errors.append(f"{rule['where']}: exclusion matches no point in {rule['file']}")

    # Per file and total
    print(f"{'file':34} {'lines':>15} {'branches':>15}")
    line_hit = line_total = branch_hit = branch_total = 0
    for name in sorted(set(lines) | set(branches) | set(unbuilt) | set(wiring)):
        if name in wiring:
            print(f"{name:34} wiring only, no points")
            continue
        if name in unbuilt:
            print(f"{name:34} {'excluded' if unbuilt[name] else 'never simulated'}")
            continue
        hits = (sum(1 for count in lines[name].values() if count), len(lines[name]),
                sum(1 for count in branches[name].values() if count), len(branches[name]))
        line_hit += hits[0]
        line_total += hits[1]
        branch_hit += hits[2]
        branch_total += hits[3]
        print(f"{name:34} {hits[0]:5}/{hits[1]:<5} {percent(hits[0], hits[1]):5.1f}% "
              f"{hits[2]:5}/{hits[3]:<5} {percent(hits[2], hits[3]):5.1f}%")
    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    print(f"{'total':34} {line_hit:5}/{line_total:<5} {line_percent:5.1f}% "
          f"{branch_hit:5}/{branch_total:<5} {branch_percent:5.1f}%")
    print(f"excluded points: {excluded} by {len(exclusions)} rules")
    for rule in exclusions:
        print(f"  {rule['file']} ({rule['hits']}): {rule['reason']}")

    # Cover points, each summed over its instances and builds
    cover_hit = sum(1 for count, _ in named.values() if count)
    print(f"cover points: {cover_hit}/{len(named)} hit")
    for name in sorted(named):
        count, places = named[name]
        print(f"  {name:34} {count:10} {', '.join(sorted(places))}{'' if count else '  MISSED'}")
        if len(places) > 1:
            errors.append(f"cover point {name} is declared in more than one place")
    for name in plan:
        if name not in named:
            errors.append(f"cover point {name} of the test plan is not in the coverage data")
    for name in sorted(set(named) - set(plan)):
        errors.append(f"cover point {name} is not in the test plan")

    for error in errors:
        print(f"ERROR {error}")
    if errors or line_total == 0:
        return 1

    misses = []
    if line_percent < TARGET:
        misses.append(f"lines {line_percent:.1f}% < {TARGET:.0f}%")
    if branch_percent < TARGET:
        misses.append(f"branches {branch_percent:.1f}% < {TARGET:.0f}%")
    never = [name for name, rule in unbuilt.items() if not rule]
    if never:
        misses.append(f"{len(never)} RTL files never simulated")
    if not named:
        misses.append("no cover points declared")
    elif cover_hit < len(named):
        misses.append(f"{len(named) - cover_hit} cover points never hit")
    if misses:
        # Only the target missed: exit 3, so that it can be told from a broken run
        print("BELOW TARGET: " + ", ".join(misses))
        return 3
    print("coverage target met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
