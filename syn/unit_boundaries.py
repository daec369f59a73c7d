#!/usr/bin/env python3
"""Find paths between units that hold logic in more than one unit."""

# At full size the block is synthesized unit by unit, each unit against the same port
# budgets (30% of the period outside the unit at every port). A path from one
# register to the next is then timed whole only if its logic lies in one unit: the
# units it merely passes into or out of hold only the launching or capturing
# register. The script elaborates the reduced block with its hierarchy, follows every
# register-to-register path bit by bit, and lists the paths whose logic lies in two
# units. It exits 1 if there is any.

import argparse
import json
import os
import subprocess
import sys
import tempfile

REGISTERS = {
    "$dff", "$adff", "$sdff", "$dffe", "$adffe", "$sdffe", "$sdffce", "$aldff", "$aldffe",
    "$dffsr", "$dffsre", "$dlatch", "$memwr_v2", "$memwr",
}
# Register pins that are timed as data (resets are timed at the block's ports only)
DATA_PINS = {"D", "EN", "SRST", "ADDR", "DATA"}
UNITS = [
    "cbf_regs", "cbf_capture", "cbf_capture_writer", "cbf_acq_ring", "cbf_desc",
    "cbf_axi_img", "cbf_sched", "cbf_delay_gen", "cbf_chbuf", "cbf_interp_array",
    "cbf_sum_net", "cbf_compound", "cbf_out",
]
# Cells whose output bit i depends on input bit i only (and on every select bit)
BITWISE = {"$and", "$or", "$xor", "$xnor", "$not", "$mux", "$bwmux"}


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


def elaborate(file_list, folder):
    defines, sources = read_list(file_list)
    sources += sorted(os.path.join("syn/macros", name) for name in os.listdir("syn/macros")
                      if name.endswith(".v"))
    netlist = os.path.join(folder, "cbf_top.json")
    options = " ".join("-D " + name for name in defines + ["SYNTHESIS"])
    script = (f"read_slang --keep-hierarchy --ignore-assertions {options} --top cbf_top "
              f"{' '.join(sources)}; hierarchy -top cbf_top; proc; opt -fast -mux_undef; opt_clean; write_json {netlist}")
    result = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True)
    if result.returncode != 0 or not os.path.exists(netlist):
        sys.exit(f"unit_boundaries: elaboration failed\n{result.stdout}{result.stderr}")
    return json.load(open(netlist))["modules"]


class Flat:
    """The block as one graph of primitive cells, each bit a number, each cell owned by a unit."""

    def __init__(self, modules):
        self.modules = modules
        self.parent = []
        self.names = {}
        self.cells = []
        self.ports = {}
        top = modules["cbf_top"]
        bits = {}
        for name, port in top["ports"].items():
            for index, bit in enumerate(port["bits"]):
                if isinstance(bit, int):
                    bits[bit] = self.fresh()
                    self.ports[self.find(bits[bit])] = (port["direction"], f"{name}[{index}]")
        self.expand("cbf_top", "", "port", bits)
        # The deepest name of a bit is the register or wire inside its unit
        names = {}
        for bit, name in self.names.items():
            root = self.find(bit)
            if name.count(".") >= names.get(root, "").count("."):
                names[root] = name
        self.names = names
        self.ports = {self.find(bit): port for bit, port in self.ports.items()}

    def fresh(self):
        self.parent.append(len(self.parent))
        return len(self.parent) - 1

    def find(self, bit):
        while self.parent[bit] != bit:
            self.parent[bit] = self.parent[self.parent[bit]]
            bit = self.parent[bit]
        return bit

    def expand(self, module_name, path, owner, bits):
        module = self.modules[module_name]

        def local(bit):
            if not isinstance(bit, int):
                return None
            if bit not in bits:
                bits[bit] = self.fresh()
            return bits[bit]

        for name, net in module["netnames"].items():
            if net.get("hide_name"):
                continue
            for index, bit in enumerate(net["bits"]):
                number = local(bit)
                if number is not None:
                    self.names.setdefault(number, f"{path}{name}[{index}]")
        for cell_name, cell in module["cells"].items():
            kind = cell["type"]
            connections = {pin: [local(bit) for bit in pin_bits]
                           for pin, pin_bits in cell["connections"].items()}
            if kind.startswith("$"):
                self.cells.append((kind, owner, cell, connections))
                continue
            base, _, instance = kind.partition("$")
            child_path = instance.split(".", 1)[1] + "." if "." in instance else cell_name + "."
            child_owner = base if owner == "port" and base in UNITS else owner
            child = self.modules[kind]
            child_bits = {}
            for pin, port in child["ports"].items():
                for child_bit, outer in zip(port["bits"], connections.get(pin, [])):
                    if not isinstance(child_bit, int) or outer is None:
                        continue
                    if child_bit in child_bits:
                        self.parent[self.find(child_bits[child_bit])] = self.find(outer)
                    else:
                        child_bits[child_bit] = outer
            self.expand(kind, child_path, child_owner, child_bits)


def graph(flat):
    """Drivers of every bit: (owner, source bits), or a register start."""
    drivers, ends = {}, []
    for kind, owner, cell, connections in flat.cells:
        directions = cell["port_directions"]
        inputs = {pin: bits for pin, bits in connections.items() if directions.get(pin) == "input"}
        outputs = {pin: bits for pin, bits in connections.items() if directions.get(pin) == "output"}
        # A clocked read, or a read of a register array at a fixed index, is a register
        clocked_read = kind.startswith("$memrd") and int(cell["parameters"].get("CLK_ENABLE", "0"), 2)
        fixed_read = kind.startswith("$memrd") and all(bit is None for bit in connections.get("ADDR", []))
        if kind in REGISTERS or clocked_read or fixed_read:
            target = next((bit for bits in outputs.values() for bit in bits if bit is not None), None)
            for pin, bits in inputs.items():
                if pin in DATA_PINS:
                    ends += [(owner, bit, target) for bit in bits if bit is not None]
            for bits in outputs.values():
                for bit in bits:
                    if bit is not None:
                        drivers[flat.find(bit)] = ("start", owner, [])
            continue
        every = [bit for bits in inputs.values() for bit in bits if bit is not None]
        for pin, bits in outputs.items():
            for index, bit in enumerate(bits):
                if bit is None:
                    continue
                if kind in BITWISE:
                    sources = [pin_bits[index] for name, pin_bits in inputs.items()
                               if name != "S" and index < len(pin_bits)]
                    sources += [bit for bit in inputs.get("S", [])]
                    sources = [source for source in sources if source is not None]
                else:
                    sources = every
                # An asynchronous read of a register array also starts at the array
                start = [owner] if kind.startswith("$memrd") else []
                drivers[flat.find(bit)] = ("logic", owner, [flat.find(s) for s in sources], start)
    return drivers, ends


def states(flat, drivers, root, memo):
    """Every (start owner, logic owners, example start) of the paths that reach a bit."""
    stack = [root]
    while stack:
        bit = stack[-1]
        if bit in memo:
            stack.pop()
            continue
        driver = drivers.get(bit)
        if driver is None or driver[0] == "start":
            owner = driver[1] if driver else "port"
            memo[bit] = {(owner, ()): flat.names.get(bit, flat.ports.get(bit, ("", "?"))[1])}
            stack.pop()
            continue
        pending = [source for source in driver[2] if source not in memo]
        if pending:
            stack += pending
            continue
        stack.pop()
        owner = driver[1]
        found = {}
        sources = [memo[source] for source in driver[2]]
        if len(driver) > 3 and driver[3]:
            sources.append({(owner, ()): flat.names.get(bit, "?")})
        for source in sources:
            for (start, logic), example in source.items():
                key = (start, logic if owner in logic else tuple(sorted(logic + (owner,)))[:2])
                found.setdefault(key, example)
        memo[bit] = found
    return memo[root]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="rtl/cbf_small.f", help="file list of the build")
    args = parser.parse_args()
    with tempfile.TemporaryDirectory() as folder:
        flat = Flat(elaborate(args.list, folder))
    drivers, ends = graph(flat)
    for bit, (direction, _) in flat.ports.items():
        if direction == "output":
            ends.append(("port", bit, bit))
    memo, crossings = {}, {}
    for owner, bit, target in ends:
        for (start, logic), example in states(flat, drivers, flat.find(bit), memo).items():
            if len(logic) > 1:
                key = (start, logic, owner)
                end_name = flat.names.get(flat.find(target), "?") if target is not None else "?"
                crossings.setdefault(key, (example, end_name, []))
                crossings[key][2].append(bit)
    print(f"{len(flat.cells)} cells, {len(ends)} register and port inputs")
    for (start, logic, end), (example, end_name, bits) in sorted(crossings.items()):
        print(f"{start} -> logic in {' and '.join(logic)} -> {end}: {len(bits)} endpoints, "
              f"for example {example} to {end_name}")
    if crossings:
        sys.exit(f"unit_boundaries: {len(crossings)} kinds of path hold logic in two units")
    print("every path between units holds logic in one unit at most")


if __name__ == "__main__":
    main()
