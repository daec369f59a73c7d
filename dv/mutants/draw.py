#!/usr/bin/env python3
"""Draws one-line RTL mutants and appends them to the mutant table."""

import argparse
import csv
import functools
import hashlib
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.csv"
HEADER = """\
# Mutant table. Every row is a deliberate test bug, a one-line fault that run.sh applies
# to a copy of the RTL in the build folder, never to the product, to check that the
# unit test named in the row catches it.
#
# draw.py takes the logic lines of each RTL file (no declarations, port or parameter
# lists, loop or generate headers, elaboration checks, preprocessor blocks or assertion
# sections; packages and the top level are left out) in two classes, control and
# datapath. Each class is shuffled by shuf with a random source derived from the seed
# string by SHA-256, and the first lines in that order where an operator applies are
# taken. The operator is the first of this list that applies, at its first place on
# the line: relational (== and != exchanged, < to <=, <= to <, > to >=, >= to >),
# logical (&& and || exchanged), arithmetic (binary + and - exchanged), constant (a
# decimal or sized literal N to N+1, a sized one modulo its width), invert (the
# condition of an if negated), swap (the two arms of a ?: exchanged).
#
# A row leaves the table only if its mutant does not build or its line is gone, and
# later draws only add rows. Line numbers are those of the commit in the draw's note,
# and run.sh finds a line that has since moved by its text. The result is killed
# (with the first failing seed and whether an RTL assertion, a testbench check or
# the cycle watchdog caught it), survived, or equivalent (eqy) when the proof in
# equiv/ID.eqy passes. Any other survivor needs a new check in its test, or a waiver
# with its reason, and at most two rows are waived.
"""
FIELDS = ["id", "class", "file", "line", "operator", "old", "new", "test", "result", "waiver"]

# File prefix, class and the unit test that covers it; the first match wins.
# The top level and the packages are left out.
UNITS = [
    ("cbf_delay_sqrt", "datapath", "delay_sqrt"),
    ("cbf_delay_", "datapath", "delay_gen"),
    ("cbf_chbuf", "datapath", "chbuf"),
    ("cbf_ram_flop", "datapath", "chbuf"),
    ("cbf_interp_", "datapath", "interp_slice"),
    ("cbf_sum_net", "datapath", "sum_net"),
    ("cbf_compound", "datapath", "compound"),
    ("cbf_ram_sp", "datapath", "compound"),
    ("cbf_out", "datapath", "out"),
    ("cbf_datapath", "datapath", "datapath"),
    ("cbf_capture_writer", "control", "capture_writer"),
    ("cbf_axi_rf_wr", "control", "capture_writer"),
    ("cbf_capture", "control", "capture"),
    ("cbf_sync", "control", "capture"),
    ("cbf_ram_2clk", "control", "capture"),
    ("cbf_acq_ring", "control", "acq_ring"),
    ("cbf_window_ctrl", "control", "window_ctrl"),
    ("cbf_sched_pkg", None, None),
    ("cbf_sched", "control", "sched"),
    ("cbf_axi_rf_rd", "control", "sched"),
    ("cbf_desc_pkg", None, None),
    ("cbf_desc", "control", "desc"),
    ("cbf_axi_img", "control", "desc"),
    ("cbf_regs", "control", "regs"),
]

DECL_WORDS = re.compile(
    r"^(logic|wire|reg|bit|int|integer|genvar|typedef|localparam|parameter|input|output|"
    r"inout|var|enum|struct|realtime|real|function|endfunction|module|endmodule|import)\b")
TYPED_DECL = re.compile(
    r"^[A-Za-z_]\w*(::\w+)?\s*(\[[^\]]*\]\s*)*[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)*(,\s*\w+\s*)*;$")
ASSERTION = re.compile(r"\b(assert|assume|cover)\s+property\b|^property\b|^endproperty\b|^\w+\s*:$")


def unit_of(name):
    return next(((cls, test) for prefix, cls, test in UNITS if name.startswith(prefix)), (None, None))


@functools.lru_cache(maxsize=None)
def source(rev, name):
    return subprocess.run(["git", "-C", str(ROOT), "show", f"{rev}:rtl/{name}"],
                          capture_output=True, text=True, check=True).stdout


def candidates(text):
    """Logic lines of one module: no declarations, port or parameter lists, checks,
    preprocessor blocks, generate headers, loop headers (unrolled at elaboration) or
    anything from the assertion label on."""
    lines = text.splitlines()
    out = []
    in_header = in_initial = in_typedef = in_params = in_assert = False
    ifdef_depth = initial_depth = paren_depth = 0
    for number, raw in enumerate(lines, 1):
        text = raw.split("//")[0].strip()
        if raw.strip() == "// Assertions":
            break
        if text.startswith("`if"):
            ifdef_depth += 1
        if ifdef_depth:
            ifdef_depth -= text.startswith("`endif")
            continue
        # Blocks skipped whole: module header, initial, typedef body, parameter list
        in_header = in_header or text.startswith("module ")
        if in_header:
            in_header = not text.startswith(");")
            continue
        if text.startswith("initial"):
            in_initial, initial_depth = True, 0
        if in_initial:
            initial_depth += len(re.findall(r"\bbegin\b", text)) - len(re.findall(r"\bend\b", text))
            in_initial = initial_depth > 0
            continue
        in_typedef = in_typedef or (text.startswith("typedef") and not text.endswith(";"))
        if in_typedef:
            in_typedef = not text.startswith("}")
            continue
        in_params = in_params or text.endswith("#(")
        if in_params:
            in_params = not text.startswith(")")
            continue
        if ASSERTION.search(text) or in_assert:
            paren_depth = (paren_depth if in_assert else 0) + text.count("(") - text.count(")")
            in_assert = paren_depth > 0 or not text.endswith(";")
            continue
        if not text or text.startswith("/*") or DECL_WORDS.match(text) or TYPED_DECL.match(text):
            continue
        if re.search(r"\$(error|fatal|display|warning)|begin\s*:\s*g_|^for\b", text):
            continue
        following = next((s.strip() for s in lines[number:] if s.strip()), "")
        if "$error" not in following:
            out.append((number, raw))
    return out


def masked(code):
    """Per character: False where an operator must not be mutated (part-select
    ranges, cast widths)."""
    active = [True] * len(code)
    stack = []
    for i, ch in enumerate(code):
        if ch in "([{":
            stack.append(i)
        elif ch in ")]}" and stack:
            start = stack.pop()
            if (ch == "]" and ":" in code[start + 1:i]) or (ch == ")" and code[i + 1:i + 2] == "'"):
                active[start:i + 1] = [False] * (i + 1 - start)
    # Width of a cast or a sized literal
    for m in re.finditer(r"\b\w+'(?=[sS]?[bBdDhHoO(])", code):
        active[m.start():m.end()] = [False] * (m.end() - m.start())
    return active


def depth_at(code):
    depth, out = 0, []
    for ch in code:
        depth -= ch in ")]}"
        out.append(depth)
        depth += ch in "([{"
    return out


def nonblocking_at(code):
    """Index of the non-blocking assignment, if the line has one."""
    depth = depth_at(code)
    m = next((m for m in re.finditer(r"(?<![<>=!])<=", code) if depth[m.start()] == 0), None)
    if m is None or re.search(r"(?<![<>=!])=(?!=)", code[:m.start()]) or re.match(r"\s*(assign|return)\b", code):
        return None
    return m.start()


def first(code, active, pattern, skip=None):
    return next((m for m in re.finditer(pattern, code) if all(active[m.start():m.end()]) and m.start() != skip), None)


def op_relational(code, active):
    m = first(code, active, r"(?<![<>=!|\-])(==|!=|<=|>=|<|>)(?![<>=])", nonblocking_at(code))
    flip = {"==": "!=", "!=": "==", "<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    return m and code[:m.start()] + flip[m.group(1)] + code[m.end():]


def op_logical(code, active):
    m = first(code, active, r"&&|\|\|")
    return m and code[:m.start()] + ("||" if m.group() == "&&" else "&&") + code[m.end():]


def op_arithmetic(code, active):
    m = first(code, active, r"(?<=[\w)\]])\s*([+-])(?![+\-:=>])")
    return m and code[:m.start(1)] + ("-" if m.group(1) == "+" else "+") + code[m.end(1):]


def op_constant(code, active):
    sized = r"\b(\d+)'([sS]?)([bBdDhHoO])([0-9a-fA-F_]+)\b"
    for m in re.finditer(sized + r"|(?<![\w'.$])(\d+)(?![\w'.])", code):
        width, sign, base, digits, plain = m.groups()
        if plain is not None:
            if not active[m.start()]:
                continue
            new = str(int(plain) + 1)
        else:
            if not active[m.start() + len(width) + 1]:
                continue
            radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
            value = (int(digits.replace("_", ""), radix) + 1) % (1 << int(width))
            new = f"{width}'{sign}{base}" + {2: "{:b}", 8: "{:o}", 10: "{:d}", 16: "{:x}"}[radix].format(value)
        return code[:m.start()] + new + code[m.end():]
    return None


def op_invert(code, active):
    m = re.match(r"(\s*(end\s+)?(else\s+)?if\s*)\(", code)
    if not m:
        return None
    start = m.end() - 1
    depth = depth_at(code)
    end = next((i for i in range(start + 1, len(code)) if code[i] == ")" and depth[i] == depth[start]), None)
    if end is None:
        return None
    cond = code[start + 1:end].strip()
    if re.fullmatch(r"!\s*[\w.]+(\[[^\]]*\])?", cond):
        new = cond[1:].strip()
    elif re.fullmatch(r"[\w.]+(\[[^\]]*\])?", cond):
        new = "!" + cond
    else:
        new = f"!({cond})"
    return code[:start + 1] + new + code[end:]


def op_swap(code, active):
    if not code.rstrip().endswith(";"):
        return None
    depth = depth_at(code)
    ask = next((i for i, ch in enumerate(code) if ch == "?" and active[i]), None)
    if ask is None:
        return None
    colon = end = None
    for i in range(ask + 1, len(code)):
        if depth[i] < depth[ask] or (depth[i] == depth[ask] and code[i] in ";,"):
            end = i
            break
        if depth[i] == depth[ask] and code[i] == "?":
            return None
        if depth[i] == depth[ask] and code[i] == ":" and colon is None:
            colon = i
    if colon is None or end is None:
        return None
    return f"{code[:ask + 1]} {code[colon + 1:end].strip()} : {code[ask + 1:colon].strip()}{code[end:]}"


OPERATORS = [("relational", op_relational), ("logical", op_logical), ("arithmetic", op_arithmetic),
             ("constant", op_constant), ("invert", op_invert), ("swap", op_swap)]


def mutate(raw):
    """First operator of the fixed list that applies, and the new line."""
    code, _, comment = raw.partition("//")
    code = code.rstrip()
    active = masked(code)
    for name, operator in OPERATORS:
        new = operator(code, active)
        if new and new != code:
            return name, new + (" //" + comment if comment else "")
    return None, None


def random_source(seed, size=1 << 20):
    handle = tempfile.NamedTemporaryFile(delete=False)
    handle.write(b"".join(hashlib.sha256(f"{seed}:{i}".encode()).digest() for i in range(size // 32)))
    handle.close()
    return handle.name


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", required=True, help="string the shuffle is derived from")
    parser.add_argument("--per-class", type=int, default=15)
    parser.add_argument("--only", choices=["control", "datapath"], help="draw one class only")
    parser.add_argument("--rev", default="HEAD", help="commit whose RTL is drawn from")
    parser.add_argument("--dry-run", action="store_true", help="print the rows, keep the table")
    parser.add_argument("--table", type=pathlib.Path, default=TABLE,
                        help="table to add to (another path repeats a draw from scratch)")
    args = parser.parse_args()

    rows = []
    if args.table.exists():
        with args.table.open() as handle:
            rows = list(csv.DictReader(line for line in handle if not line.startswith("#")))
    # Rows that left the table are noted in a comment and never drawn again, nor are their numbers
    notes = args.table.read_text() if rows else ""
    taken = {(row["file"], int(row["line"])) for row in rows}
    taken |= {(name, int(number)) for name, number in re.findall(r"^# .*\b(rtl/\w+\.sv):(\d+)", notes, re.M)}
    gone = [int(n) for n in re.findall(r"^# M(\d+) left", notes, re.M)]

    pool = {"control": [], "datapath": []}
    for name in source(args.rev, "cbf_files.f").split():
        cls = unit_of(name)[0]
        if name.endswith(".sv") and cls:
            pool[cls] += [f"{name}:{number}" for number, _ in candidates(source(args.rev, name))]

    random_file = random_source(args.seed)
    added = []
    for cls in [args.only] if args.only else ["control", "datapath"]:
        order = subprocess.run(["shuf", f"--random-source={random_file}"], input="\n".join(pool[cls]) + "\n",
                               capture_output=True, text=True, check=True).stdout.split()
        count = 0
        for entry in order:
            if count == args.per_class:
                break
            name, number = entry.split(":")
            if (f"rtl/{name}", int(number)) in taken:
                continue
            raw = source(args.rev, name).splitlines()[int(number) - 1]
            operator, new = mutate(raw)
            if operator is None:
                continue
            count += 1
            added.append({"class": cls, "file": f"rtl/{name}", "line": number, "operator": operator,
                          "old": raw.strip(), "new": new.strip(), "test": unit_of(name)[1],
                          "result": "not run", "waiver": ""})
    pathlib.Path(random_file).unlink()

    next_id = 1 + max([int(row["id"][1:]) for row in rows] + gone, default=0)
    for offset, row in enumerate(added):
        row["id"] = f"M{next_id + offset:02d}"
    commit = subprocess.run(["git", "-C", str(ROOT), "rev-parse", "--short", args.rev],
                            capture_output=True, text=True, check=True).stdout.strip()
    handle = sys.stdout if args.dry_run else args.table.open("a")
    if not rows:
        handle.write(HEADER)
    handle.write(f"# Rows {added[0]['id']} to {added[-1]['id']}: draw.py --seed \"{args.seed}\" "
                 f"--per-class {args.per_class}{' --only ' + args.only if args.only else ''}, "
                 f"on the RTL of commit {commit}\n")
    writer = csv.DictWriter(handle, FIELDS, lineterminator="\n")
    if not rows:
        writer.writeheader()
    writer.writerows(added)


if __name__ == "__main__":
    main()
