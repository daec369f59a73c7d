#!/usr/bin/env python3
"""Largest fan-out of the nets in a unit's own logic, from gatesyn's JSON netlist."""

import argparse
import json
import pathlib
import re
import sys


# Gates that synthesis made carry numbers, not names of the source
GATE = re.compile(r"_\d+_$")


class NetlistError(Exception):
    pass


def check(value, message):
    if not value:
        raise NetlistError(message)
    return value


def fanouts(folder, top, clock_ports):
    netlist = json.loads(check((folder / f"{top}.json").is_file() and (folder / f"{top}.json").read_text(),
                               f"missing netlist {folder / (top + '.json')}"))
    buffers = set(check((folder / "buffers.txt").is_file() and (folder / "buffers.txt").read_text().split(),
                        f"missing or empty buffer list in {folder}"))
    module = check(netlist.get("modules", {}).get(top), f"{top} is not in the JSON netlist of {folder}")

    # Drivers and loads of every bit
    drivers, loads = {}, {}

    def add_driver(bit, driver):
        if isinstance(bit, int):
            check(bit not in drivers, f"{folder}: net {bit} has two drivers, {drivers.get(bit)} and {driver}")
            drivers[bit] = driver

    for name, port in module["ports"].items():
        for bit in port["bits"]:
            if port["direction"] == "input":
                add_driver(bit, ("port", name, None))
            elif port["direction"] == "output":
                loads.setdefault(bit, []).append(("port", name))
            else:
                raise NetlistError(f"{folder}: port {name} is {port['direction']}")
    for name, cell in module["cells"].items():
        directions = cell.get("port_directions", {})
        for pin, bits in cell["connections"].items():
            direction = check(directions.get(pin), f"{folder}: no direction for pin {pin} of {name} ({cell['type']})")
            for bit in bits:
                if direction == "output":
                    add_driver(bit, ("cell", name, pin))
                elif direction == "input":
                    if isinstance(bit, int):
                        loads.setdefault(bit, []).append(("cell", name))
                else:
                    raise NetlistError(f"{folder}: pin {pin} of {name} is {direction}")

    # Loads counted behind buffers and inverters, as one net of the source
    counted = {}

    def count(bit):
        if bit not in counted:
            total = 0
            for kind, name in loads.get(bit, []):
                if kind == "cell" and module["cells"][name]["type"] in buffers:
                    outputs = [b for pin, bits in module["cells"][name]["connections"].items()
                               if module["cells"][name]["port_directions"][pin] == "output" for b in bits]
                    total += sum(count(b) for b in outputs if isinstance(b, int))
                else:
                    total += 1
            counted[bit] = total
        return counted[bit]

    names = {}
    for name, net in module["netnames"].items():
        for index, bit in enumerate(net["bits"]):
            if isinstance(bit, int) and (bit not in names or names[bit].startswith("_")):
                names[bit] = name if len(net["bits"]) == 1 else f"{name}[{index}]"

    # Nets of the unit's own cells, leaving out trees of buffers and tie cells
    own, ports = [], []
    for bit, (kind, name, pin) in drivers.items():
        if kind == "port":
            if name not in clock_ports:
                ports.append((count(bit), names.get(bit, name), name))
            continue
        cell = module["cells"][name]
        if cell["type"] in buffers:
            continue
        if not any(d == "input" for d in cell["port_directions"].values()):
            continue
        own.append((count(bit), names.get(bit, f"net {bit}"), name if len(cell["connections"]) <= 8 else f"{name}/{pin}"))
    check(own, f"{folder}: no net driven by a cell of {top}")
    own.sort(key=lambda entry: -entry[0])
    ports.sort(key=lambda entry: -entry[0])
    return own, ports


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="+", type=pathlib.Path, help="run folders named UNIT.CHANNELS")
    parser.add_argument("--clock-ports", nargs="*", default=["i_clk", "i_frame_clk"])
    args = parser.parse_args()
    rows = []
    try:
        for folder in args.folders:
            unit, _, channels = folder.name.rpartition(".")
            check(unit and channels.isdigit(), f"folder {folder} is not named UNIT.CHANNELS")
            own, ports = fanouts(folder, unit, set(args.clock_ports))
            (folder / "fanout.txt").write_text("".join(f"{n} {net} ({cell})\n" for n, net, cell in own))
            rows.append((unit, int(channels), own, ports[0] if ports else (0, "-", "-")))
    except (NetlistError, OSError, KeyError, ValueError) as error:
        print(f"synth fanout: {error}", file=sys.stderr)
        return 2

    print("Largest fan-out of a net driven inside the unit, counted behind buffers and inverters;")
    print("a kept slice or RAM counts one load per input pin, and input ports are driven outside.")
    print(f"{'unit':<18} {'channels':>8} {'fan-out':>8}  {'net (driver)':<60} {'input port':>10}")
    for unit, channels, own, (port_count, port_net, _) in rows:
        count, net, cell = own[0]
        print(f"{unit:<18} {channels:>8} {count:>8}  {net + ' (' + cell + ')':<60} {port_count:>6} {port_net}")

    # The same named register or pin at each size, where its fan-out grows
    changed = []
    for unit in dict.fromkeys(row[0] for row in rows):
        sizes = sorted((channels, own) for name, channels, own, _ in rows if name == unit)
        if len(sizes) < 2:
            continue
        if len({own[0][0] for _, own in sizes}) > 1:
            changed.append(f"{unit}: " + ", ".join(f"{own[0][0]} at {channels}" for channels, own in sizes))
        (low, low_own), (high, high_own) = sizes[0], sizes[-1]
        named = {cell: count for count, _, cell in low_own if not GATE.match(cell)}
        grows = sorted(((count - named[cell], count, cell) for count, _, cell in high_own
                        if cell in named and count > named[cell]), reverse=True)
        print(f"{unit}: {len(grows)} named drivers have more loads at {high} than at {low} channels"
              + (", most added first:" if grows else ""))
        for _, count, cell in grows[:5]:
            print(f"  {cell:<60} {named[cell]:>6} -> {count}")
    for line in changed:
        print(f"synth fanout: FAIL, the largest fan-out changes with channels in {line}", file=sys.stderr)
    return 1 if changed else 0


if __name__ == "__main__":
    sys.exit(main())
