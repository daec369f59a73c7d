#!/usr/bin/env python3
"""Line, branch and cover point figures of the RTL from merged coverage data."""

import argparse
import collections
import functools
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

# A point line: fields of KEY\x02VALUE, each after \x01, and its count
POINT = re.compile(r"C '((?:\x01[^\x01\x02]+\x02[^\x01\x02]*)+)' ([0-9]+)")
SPANS = re.compile(r"[0-9]+(?:-[0-9]+)?(?:,[0-9]+(?:-[0-9]+)?)*")


def read_points(path, errors):
    points = collections.defaultdict(lambda: [0, set()])
    with open(path, encoding="latin-1") as handle:
        for number, row in enumerate(handle, 1):
            row = row.rstrip("\n")
            if number == 1:
                if row != "# SystemC::Coverage-3":
                    raise ValueError(f"{path}:1: not a coverage data file, {row[:60]!r}")
                continue
            match = POINT.fullmatch(row)
            fields = dict(item.split("\x02") for item in match.group(1).split("\x01")[1:]) if match else {}
            if not ({"f", "l", "t"} <= set(fields) and re.fullmatch(r"[0-9]+", fields["l"])
                    and re.fullmatch(r"[0-9]+", fields.get("n", "0")) and SPANS.fullmatch(fields.get("S", "0"))):
                raise ValueError(f"{path}:{number}: unparsed coverage line {row[:60]!r}")
            name = fields.get("o", fields.get("bin", ""))
            if fields["f"] in PORT_CHECKERS:
                port = re.search(r"(?:^|\.)u_cover_(\w+)\.", fields.get("h", ""))
                if not port:
                    errors.append(f"point {name} of {fields['f']} has no u_cover_PORT instance: {fields.get('h')}")
                    continue
                name = f"{port.group(1)}_{name}"
            line = int(fields["l"])
            key = (fields["f"], line, int(fields.get("n", "0")), fields["t"], name)
            spans = [part.partition("-") for part in fields.get("S", str(line)).split(",")]
            points[key][0] += int(match.group(2))
            points[key][1].update(n for first, _, last in spans for n in range(int(first), int(last or first) + 1))
    return points


def read_rules(path, errors):
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, row in enumerate(handle, 1):
            parts = [part.strip() for part in row.split("|")]
            if not row.strip() or row.strip().startswith("#"):
                continue
            if len(parts) != 3 or not all(parts):
                errors.append(f"{path}:{number}: needs FILE | PATTERN | REASON")
                continue
            try:
                pattern = re.compile(parts[1])
            except re.error as error:
                errors.append(f"{path}:{number}: bad pattern, {error}")
                continue
            rules.append({"file": parts[0], "pattern": pattern, "reason": parts[2],
                          "where": f"{path}:{number}", "hits": 0})
    return rules


def read_plan(path, errors):
    try:
        with open(path, encoding="utf-8") as handle:
            text = handle.read()
    except OSError as error:
        errors.append(f"{path}: {error.strerror}")
        return []

    # First column of every table whose header is Cover point
    names = []
    for table in re.split(r"^\s*\.\. list-table::.*$", text, flags=re.M)[1:]:
        cells = [cell.strip() for cell in re.findall(r"^\s*\* - (.*)$", table, re.M)]
        for cell in cells[1:] if cells[:1] == ["Cover point"] else []:
            name = re.fullmatch(r"``(\w+)``", cell)
            if name:
                names.append(name.group(1))
            else:
                errors.append(f"{path}: cover point cell {cell!r} is not a ``name``")
    if not names:
        errors.append(f"{path}: no cover point table")
    twice = sorted({name for name in names if names.count(name) > 1})
    errors.extend(f"{path}: cover point {name} listed twice" for name in twice)
    return names


@functools.cache
def source_lines(name):
    try:
        with open(name, encoding="utf-8") as handle:
            return handle.read().split("\n")
    except OSError:
        return []


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", help="merged coverage data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True, help="test plan with the cover point table")
    args = parser.parse_args()

    errors = []
    try:
        points = read_points(args.data, errors)
        rules = read_rules(args.exclusions, errors)
    except OSError as error:
        print(f"ERROR {error.filename}: {error.strerror}")
        return 1
    except ValueError as error:
        print(f"ERROR {error}")
        return 1
    plan = read_plan(args.plan, errors)

    def excluded(name, rows):
        rule = next((rule for rule in rules if rule["file"] == name
                     and any(rule["pattern"].search(row) for row in rows)), None)
        if rule:
            rule["hits"] += 1
        return rule

    # Lines and branches of the RTL
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    named = collections.defaultdict(lambda: [0, set()])
    excluded_points = 0
    for key, (count, named_lines) in sorted(points.items()):
        name, line, _, kind, comment = key
        if kind in ("user", "covergroup"):
            named[comment][0] += count
            named[comment][1].add(f"{name}:{line}")
        elif name.startswith("rtl/") and kind in ("line", "branch"):
            text = source_lines(name)
            if excluded(name, [text[line - 1] if 0 < line <= len(text) else ""]):
                excluded_points += 1
                continue
            for number in named_lines:
                lines[name][number] = max(lines[name].get(number, 0), count)
            if kind == "branch" or comment in ARM_COMMENTS:
                branches[name][key] = count

    # A file without points is either wiring alone, or code that no test elaborates.
    # The latter is a miss unless a rule for the file matches one of its lines.
    unbuilt, wiring = {}, []
    for name in sorted(set(glob.glob("rtl/*.sv")) - set(lines) - set(branches)):
        text = source_lines(name)
        if any(re.match(r"\s*(always\w*|initial|final)\b", row) for row in text):
            unbuilt[name] = excluded(name, text)
        elif any(row.startswith("module ") for row in text):
            wiring.append(name)
    errors.extend(f"{rule['where']}: exclusion matches no point in {rule['file']}"
                  for rule in rules if not rule["hits"])

    # Per file and total
    def figures(label, hits):
        print(f"{label:34} {hits[0]:5}/{hits[1]:<5} {percent(*hits[:2]):5.1f}% "
              f"{hits[2]:5}/{hits[3]:<5} {percent(*hits[2:]):5.1f}%")

    print(f"{'file':34} {'lines':>15} {'branches':>15}")
    totals = [0, 0, 0, 0]
    for name in sorted(set(lines) | set(branches) | set(unbuilt) | set(wiring)):
        if name in wiring:
            print(f"{name:34} wiring only, no points")
        elif name in unbuilt:
            print(f"{name:34} {'excluded' if unbuilt[name] else 'never simulated'}")
        else:
            hits = (sum(map(bool, lines[name].values())), len(lines[name]),
                    sum(map(bool, branches[name].values())), len(branches[name]))
            totals = [total + hit for total, hit in zip(totals, hits)]
            figures(name, hits)
    figures("total", totals)
    line_percent, branch_percent = percent(*totals[:2]), percent(*totals[2:])
    print(f"excluded points: {excluded_points} by {len(rules)} rules")
    for rule in rules:
        print(f"  {rule['file']} ({rule['hits']}): {rule['reason']}")

    # Cover points, each summed over its instances and builds
    cover_hit = sum(1 for count, _ in named.values() if count)
    print(f"cover points: {cover_hit}/{len(named)} hit")
    for name in sorted(named):
        count, places = named[name]
        print(f"  {name:34} {count:10} {', '.join(sorted(places))}{'' if count else '  MISSED'}")
        if len(places) > 1:
            errors.append(f"cover point {name} is declared in more than one place")
    errors.extend(f"cover point {name} of the test plan is not in the coverage data"
                  for name in plan if name not in named)
    errors.extend(f"cover point {name} is not in the test plan" for name in sorted(set(named) - set(plan)))

    if not totals[1]:
        errors.append(f"{args.data}: no line points of the RTL")
    if not totals[3]:
        errors.append(f"{args.data}: no branch points of the RTL")
    for error in errors:
        print(f"ERROR {error}")
    if errors:
        return 1
    never = sum(1 for rule in unbuilt.values() if not rule)
    misses = [text for text, missed in (
        (f"lines {line_percent:.1f}% < {TARGET:.0f}%", line_percent < TARGET),
        (f"branches {branch_percent:.1f}% < {TARGET:.0f}%", branch_percent < TARGET),
        (f"{never} RTL files never simulated", never),
        ("no cover points declared", not named),
        (f"{len(named) - cover_hit} cover points never hit", cover_hit < len(named))) if missed]
    if misses:
        # Only the target missed: exit 3, so that it can be told from a broken run
        print("BELOW TARGET: " + ", ".join(misses))
        return 3
    print("coverage target met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
