#!/usr/bin/env python3
"""Reads the mutant table for run.sh, applies one mutant to a copy of the RTL and
records results."""

import csv
import pathlib
import shutil
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.csv"


def load():
    text = TABLE.read_text().splitlines(keepends=True)
    comments = [line for line in text if line.startswith("#")]
    rows = list(csv.DictReader(line for line in text if not line.startswith("#")))
    return text, comments, rows


def rows_command(ids):
    _, _, rows = load()
    known = {row["id"] for row in rows}
    for wanted in ids:
        if wanted not in known:
            sys.exit(f"table.py: no mutant {wanted}")
    waived = [row["id"] for row in rows if row["waiver"].strip()]
    if len(waived) > 2:
        sys.exit(f"table.py: {len(waived)} rows waived, at most two are allowed")
    for row in rows:
        if not ids or row["id"] in ids:
            print(row["id"], row["test"], "waived" if row["waiver"].strip() else "-")


def apply_command(mutant, dest):
    """Copies rtl/ to dest/rtl with the mutant's line replaced. The line is looked
    for at its row's number first, then once anywhere else in the file."""
    _, _, rows = load()
    row = next(row for row in rows if row["id"] == mutant)
    copy = pathlib.Path(dest) / "rtl"
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", copy)
    target = copy / pathlib.Path(row["file"]).name
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if not (number <= len(lines) and lines[number - 1].strip() == row["old"]):
        matches = [i + 1 for i, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            print("gone")
            return
        number = matches[0]
    line = lines[number - 1]
    indent = line[:len(line) - len(line.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    print("applied" if number == int(row["line"]) else f"moved {number}")


def save(text, rows):
    """Rewrites the table, keeping every comment line ahead of the row it preceded."""
    header = next(i for i, line in enumerate(text) if not line.startswith("#"))
    notes = {}
    pending = []
    for line in text[header + 1:]:
        if line.startswith("#"):
            pending.append(line)
        elif pending:
            notes[line.split(",", 1)[0]] = pending
            pending = []
    with TABLE.open("w") as handle:
        handle.writelines(text[:header])
        writer = csv.DictWriter(handle, list(rows[0].keys()), lineterminator="\n")
        writer.writeheader()
        for row in rows:
            handle.writelines(notes.get(row["id"], []))
            writer.writerow(row)
        handle.writelines(pending)


def record_command(results):
    """Writes run.sh results (id, tab, result) into the result column."""
    text, _, rows = load()
    found = dict(line.rstrip("\n").split("\t", 1) for line in open(results) if "\t" in line)
    for row in rows:
        row["result"] = found.get(row["id"], row["result"])
    save(text, rows)


if __name__ == "__main__":
    command, arguments = sys.argv[1], sys.argv[2:]
    if command == "rows":
        rows_command(arguments)
    elif command == "apply":
        apply_command(*arguments)
    elif command == "record":
        record_command(*arguments)
    else:
        sys.exit(f"table.py: unknown command {command}")
