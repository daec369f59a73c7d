#!/usr/bin/env python3
"""Line, branch and cover point figures of the RTL from merged coverage data."""

import argparse
import collections
import glob
import re
import sys

TARGET = 90.0
RTL_PREFIX = "rtl/"

# Verilator files the arms of if chains and the items of a case as line points.
# They are branches too, so they count in both figures.
ARM_COMMENTS = ("if", "else", "elsif", "case")


def parse_point(key):
    fields = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            fields[name] = value
    return fields


def parse_lines(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_points(path):
    """Points merged over instances and builds: (file, line, column, type, comment)."""
    points = collections.defaultdict(lambda: [0, set()])
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as handle:
        for row in handle:
            match = pattern.match(row.rstrip("\n"))
            if not match:
                continue
            fields = parse_point(match.group(1))
            kind = fields.get("t", "")
            key = (fields.get("f", ""), int(fields.get("l", "0")), int(fields.get("n", "0")), kind,
                   fields.get("o", fields.get("bin", "")))
            entry = points[key]
            entry[0] += int(match.group(2))
            entry[1] |= parse_lines(fields["S"]) if "S" in fields else {key[1]}
    return points


def read_exclusions(path):
    """Rows of FILE | PATTERN | REASON; PATTERN is matched against the point's own line."""
    exclusions = []
    errors = []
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
    return exclusions, errors


def read_plan(path):
    """Cover point names from the first column of the plan's cover point table."""
    names = []
    errors = []
    try:
        with open(path, encoding="utf-8") as handle:
            text = handle.read().split("\n")
    except OSError as error:
        return names, [f"{path}: {error.strerror}"]
    in_table = False
    header = True
    for row in text:
        if row.strip().startswith(".. list-table::"):
            in_table = False
            header = True
            continue
        match = re.match(r"^\s*\* - (.*)$", row)
        if not match:
            continue
        cell = match.group(1).strip()
        if header:
            header = False
            in_table = cell == "Cover point"
            continue
        if in_table:
            name = re.fullmatch(r"``(\w+)``", cell)
            if name:
                names.append(name.group(1))
            else:
                errors.append(f"{path}: cover point cell {cell!r} is not a ``name``")
    if not names:
        errors.append(f"{path}: no cover point table")
    duplicates = sorted({name for name in names if names.count(name) > 1})
    for name in duplicates:
        errors.append(f"{path}: cover point {name} listed twice")
    return names, errors


def source_line(cache, name, number):
    if name not in cache:
        try:
            with open(name, encoding="utf-8") as handle:
                cache[name] = handle.read().split("\n")
        except OSError:
            cache[name] = []
    text = cache[name]
    return text[number - 1] if 0 < number <= len(text) else ""


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", help="merged coverage data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True, help="test plan with the cover point table")
    parser.add_argument("--missed", action="store_true", help="list every point never hit")
    args = parser.parse_args()

    points = read_points(args.data)
    exclusions, errors = read_exclusions(args.exclusions)
    plan, plan_errors = read_plan(args.plan)
    errors += plan_errors
    sources = {}

    # Lines and branches of the RTL, less the exclusions
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    cover_points = {}
    excluded = 0
    for key, (count, named_lines) in sorted(points.items()):
        name, line, _, kind, comment = key
        if kind in ("user", "covergroup"):
            cover_points[key] = count
            continue
        if not name.startswith(RTL_PREFIX) or kind not in ("line", "branch"):
            continue
        text = source_line(sources, name, line)
        rule = next((rule for rule in exclusions
                     if rule["file"] == name and rule["pattern"].search(text)), None)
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
    for name in sorted(glob.glob(RTL_PREFIX + "*.sv")):
        if name in lines or name in branches:
            continue
        with open(name, encoding="utf-8") as handle:
            text = handle.read().split("\n")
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
            state = "excluded" if unbuilt[name] else "never simulated"
            print(f"{name:34} {state}")
            continue
        file_line_hits = sum(1 for count in lines[name].values() if count)
        file_lines = len(lines[name])
        file_branch_hits = sum(1 for count in branches[name].values() if count)
        file_branches = len(branches[name])
        line_hit += file_line_hits
        line_total += file_lines
        branch_hit += file_branch_hits
        branch_total += file_branches
        file_line_percent = percent(file_line_hits, file_lines)
        file_branch_percent = percent(file_branch_hits, file_branches)
        print(f"{name:34} {file_line_hits:5}/{file_lines:<5} {file_line_percent:5.1f}% "
              f"{file_branch_hits:5}/{file_branches:<5} {file_branch_percent:5.1f}%")
    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    print(f"{'total':34} {line_hit:5}/{line_total:<5} {line_percent:5.1f}% "
          f"{branch_hit:5}/{branch_total:<5} {branch_percent:5.1f}%")
    print(f"excluded points: {excluded} by {len(exclusions)} rules")
    for rule in exclusions:
        print(f"  {rule['file']} ({rule['hits']}): {rule['reason']}")

    # Cover points, each summed over its instances and builds
    named = collections.defaultdict(lambda: [0, set()])
    for key, count in cover_points.items():
        named[key[4]][0] += count
        named[key[4]][1].add(f"{key[0]}:{key[1]}")
    cover_hit = sum(1 for count, _ in named.values() if count)
    print(f"cover points: {cover_hit}/{len(named)} hit")
    for name in sorted(named):
        count, places = named[name]
        state = "" if count else "  MISSED"
        print(f"  {name:34} {count:10} {', '.join(sorted(places))}{state}")
        if len(places) > 1:
            errors.append(f"cover point {name} is declared in more than one place")
    for name in plan:
        if name not in named:
            errors.append(f"cover point {name} of the test plan is not in the coverage data")
    for name in sorted(set(named) - set(plan)):
        errors.append(f"cover point {name} is not in the test plan")

    if args.missed:
        for name in sorted(lines):
            for number in sorted(n for n, count in lines[name].items() if not count):
                print(f"missed line {name}:{number}: {source_line(sources, name, number).strip()}")
        for name in sorted(branches):
            for key in sorted(k for k, count in branches[name].items() if not count):
                print(f"missed branch {name}:{key[1]} {key[4]}: "
                      f"{source_line(sources, name, key[1]).strip()}")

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
