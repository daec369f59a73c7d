#!/usr/bin/env python3
"""Prints the README's layout table from the results that check.py kept for each unit."""

import json
import sys
from pathlib import Path

CELL_COUNTS = ("synthesis_cells", "placed_cells", "routed_cells")


def slack(value):
    return "?" if value is None else f"{value:+.1f}"


def count(value):
    return "?" if value is None else f"{value:,}"


def unit_label(result):
    notes = [f"``{name}`` = {value}" for name, value in
             (parameter.split("=", 1) for parameter in result["parameters"])]
    if result.get("macros"):
        notes.append(f"{result['macros']} RAM macros")
    label = f"``{result['unit']}``"
    return f"{label} ({', '.join(notes)})" if notes else label


def main():
    rows = []
    problems = []
    for name in sys.argv[1:]:
        path = Path(name)
        if not path.is_file():
            problems.append(f"no result {path}")
            continue
        try:
            result = json.loads(path.read_text())
        except json.JSONDecodeError as error:
            problems.append(f"unparsed {path}: {error}")
            continue
        if result["status"] != "PASS":
            problems.append(f"{result['unit']} failed: {'; '.join(result['failures'])}")
        rows.append(
            [
                unit_label(result),
                " / ".join(count(result[key]) for key in CELL_COUNTS),
                count(result["hold_buffers"]),
                f"{slack(result['WC_setup'])} / {slack(result['WC_hold'])}",
                f"{slack(result['BC_setup'])} / {slack(result['BC_hold'])}",
                "?" if result.get("gds_bytes") is None else f"{result['gds_bytes'] / 1e6:.1f}",
            ]
        )

    print(".. list-table:: Layout of the reduced build, unit by unit (``make pnr``), slack in ps")
    print("   :header-rows: 1")
    print()
    header = [
        "Unit",
        "Cells: synthesis / placed / routed",
        "Hold buffers",
        "WC setup / hold",
        "BC setup / hold",
        "GDS (MB)",
    ]
    for row in [header] + rows:
        print(f"   * - {row[0]}")
        for cell in row[1:]:
            print(f"     - {cell}")
    for problem in problems:
        print(f"pnr-table: {problem}", file=sys.stderr)
    return 1 if problems or not rows else 0


if __name__ == "__main__":
    sys.exit(main())
