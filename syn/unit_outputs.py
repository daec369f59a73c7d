#!/usr/bin/env python3
"""List the output ports of each unit that have logic behind their last register."""

import argparse
import json
import os
import subprocess
import sys
import tempfile

REGISTERS = {
    "$dff", "$adff", "$sdff", "$dffe", "$adffe", "$sdffe", "$sdffce", "$aldff", "$aldffe",
    "$dffsr", "$dffsre", "$dlatch",
}
UNITS = [
    "cbf_regs", "cbf_capture", "cbf_capture_writer", "cbf_acq_ring", "cbf_desc",
    "cbf_axi_img", "cbf_sched", "cbf_delay_gen", "cbf_chbuf", "cbf_interp_array",
    "cbf_sum_net", "cbf_compound", "cbf_out",
]


def read_list(path):
    base = os.path.dirname(path)
    defines, sources = [], []
    for line in open(path):
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("+define+"):
            defines += [name for name in line.split("+")[2:] if name]
        elif line.startswith("-F "):
            more_defines, more_sources = read_list(os.path.join(base, line[3:].strip()))
            defines += more_defines
            sources += more_sources
        else:
            sources.append(os.path.join(base, line))
    return defines, sources


def elaborate(unit, defines, sources, folder):
    netlist = os.path.join(folder, unit + ".json")
    options = " ".join("-D " + name for name in defines + ["SYNTHESIS"])
    script = (f"read_slang --ignore-assertions {options} --top {unit} {' '.join(sources)}; "
              f"hierarchy -top {unit}; proc; flatten; opt_clean; write_json {netlist}")
    result = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True)
    if result.returncode != 0 or not os.path.exists(netlist):
        sys.exit(f"unit_outputs: elaboration of {unit} failed\n{result.stdout}{result.stderr}")
    return json.load(open(netlist))["modules"][unit]


def constant(bits):
    return all(not isinstance(bit, int) for bit in bits)


def outputs_with_logic(module):
    driver = {}
    for cell in module["cells"].values():
        for pin, bits in cell["connections"].items():
            if cell["port_directions"].get(pin) == "output":
                for bit in bits:
                    if isinstance(bit, int):
                        driver[bit] = cell
    inputs = {}
    for name, port in module["ports"].items():
        if port["direction"] == "input":
            for bit in port["bits"]:
                if isinstance(bit, int):
                    inputs[bit] = name

    # Depth in cells and the input ports of the cone of each bit
    cone = {}

    def walk(bit):
        if not isinstance(bit, int) or bit in cone:
            return cone.get(bit, (0, frozenset()))
        cone[bit] = (0, frozenset())
        if bit in inputs:
            cone[bit] = (0, frozenset([inputs[bit]]))
            return cone[bit]
        cell = driver.get(bit)
        if cell is None or cell["type"] in REGISTERS:
            return cone[bit]
        # A register array read at a fixed index is a register
        if cell["type"].startswith("$memrd") and constant(cell["connections"].get("ADDR", [])):
            return cone[bit]
        depth, ports = 0, set()
        for pin, bits in cell["connections"].items():
            if cell["port_directions"].get(pin) == "input":
                for source in bits:
                    source_depth, source_ports = walk(source)
                    depth = max(depth, source_depth)
                    ports |= source_ports
        cone[bit] = (depth + 1, frozenset(ports))
        return cone[bit]

    found = []
    for name, port in module["ports"].items():
        if port["direction"] != "output":
            continue
        depth, ports = 0, set()
        for bit in port["bits"]:
            bit_depth, bit_ports = walk(bit)
            depth = max(depth, bit_depth)
            ports |= bit_ports
        if depth:
            found.append((name, depth, sorted(ports)))
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="rtl/cbf_small.f", help="file list of the build")
    parser.add_argument("units", nargs="*", default=UNITS)
    args = parser.parse_args()
    sys.setrecursionlimit(1000000)
    defines, sources = read_list(args.list)
    sources += sorted(os.path.join("syn/macros", name) for name in os.listdir("syn/macros")
                      if name.endswith(".v"))
    with tempfile.TemporaryDirectory() as folder:
        print(f"{'unit':22} {'port':24} {'cells':>5}  inputs in the cone")
        for unit in args.units:
            for name, depth, ports in outputs_with_logic(elaborate(unit, defines, sources, folder)):
                print(f"{unit:22} {name:24} {depth:5}  {' '.join(ports) or '-'}")


if __name__ == "__main__":
    main()
