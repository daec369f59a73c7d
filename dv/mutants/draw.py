#!/usr/bin/env python3
"""Draws one-line RTL mutants into the mutant table, by the rules in the table's header."""

import argparse
import csv
import hashlib
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.csv"
CLASSES = ["control", "datapath"]
FIELDS = ["id", "class", "file", "line", "operator", "old", "new", "test", "result", "waiver"]

# File prefix, class and unit test; the first match wins and a class of None leaves the file out
UNITS = [
    ("cbf_delay_sqrt", "datapath", "delay_sqrt"), ("cbf_delay_", "datapath", "delay_gen"),
    ("cbf_chbuf", "datapath", "chbuf"), ("cbf_ram_flop", "datapath", "chbuf"),
    ("cbf_interp_", "datapath", "interp_slice"), ("cbf_sum_net", "datapath", "sum_net"),
    ("cbf_compound", "datapath", "compound"), ("cbf_ram_sp", "datapath", "compound"),
    ("cbf_out", "datapath", "out"), ("cbf_datapath", "datapath", "datapath"),
    ("cbf_capture_writer", "control", "capture_writer"), ("cbf_axi_rf_wr", "control", "capture_writer"),
    ("cbf_capture", "control", "capture"), ("cbf_sync", "control", "capture"),
    ("cbf_ram_2clk", "control", "capture"), ("cbf_acq_ring", "control", "acq_ring"),
    ("cbf_window_ctrl", "control", "window_ctrl"), ("cbf_sched_pkg", None, None),
    ("cbf_sched", "control", "sched"), ("cbf_axi_rf_rd", "control", "sched"),
    ("cbf_desc_pkg", None, None), ("cbf_desc", "control", "desc"),
    ("cbf_axi_img", "control", "desc"), ("cbf_regs", "control", "regs"),
    ("cbf_counter_split", "control", "regs"),
]

# Lines left out: declarations, checks, generate and loop headers
SKIPPED = [
    re.compile(r"^(logic|wire|reg|bit|int|integer|genvar|typedef|localparam|parameter|input|output|"
               r"inout|var|enum|struct|realtime|real|function|endfunction|module|endmodule|import)\b"),
    re.compile(r"^[A-Za-z_]\w*(::\w+)?\s*(\[[^\]]*\]\s*)*[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)*(,\s*\w+\s*)*;$"),
    re.compile(r"\$(error|fatal|display|warning)|begin\s*:\s*g_|^for\b"),
]
ASSERTION = re.compile(r"\b(assert|assume|cover)\s+property\b|^property\b|^endproperty\b|^\w+\s*:$")

# Blocks skipped whole: first line, last line, and the brackets that must balance first.
# A line goes to the first block of this list that is open or opens on it.
BLOCKS = [
    (r"^module ", r"^\);", None),
    (r"^initial", "", (r"\bbegin\b", r"\bend\b")),
    (r"^typedef(?!.*;$)", r"^}", None),
    (r"#\($", r"^\)", None),
    (ASSERTION, r";$", (r"\(", r"\)")),
]


def unit_of(name):
    return next(((cls, test) for prefix, cls, test in UNITS if name.startswith(prefix)), (None, None))


def git(*args):
    return subprocess.run(["git", "-C", str(ROOT), *args], capture_output=True, text=True, check=True).stdout


def changed_lines(base, rev):
    """Line numbers of rev's RTL added or changed since base, by file name."""
    changed, name = {}, None
    for line in git("diff", "-U0", "--no-renames", "--no-prefix", base, rev, "--", "rtl/").splitlines():
        if line.startswith("+++ "):
            name = pathlib.Path(line[4:]).name
        elif line.startswith("@@ "):
            start, count = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line).groups()
            changed.setdefault(name, set()).update(range(int(start), int(start) + int(count or 1)))
    return changed


def candidates(text):
    """Numbers of the logic lines of one module."""
    lines = text.splitlines()
    out, depth, ifdef = [], {}, 0
    for number, raw in enumerate(lines, 1):
        code = raw.split("//")[0].strip()
        if raw.strip() == "// Assertions":
            break
        ifdef += code.startswith("`if")
        if ifdef:
            ifdef -= code.startswith("`endif")
            continue
        index = next((i for i, block in enumerate(BLOCKS) if i in depth or re.search(block[0], code)), None)
        if index is not None:
            _, last, brackets = BLOCKS[index]
            level = depth.pop(index, 0)
            if brackets:
                level += len(re.findall(brackets[0], code)) - len(re.findall(brackets[1], code))
            if level > 0 or not re.search(last, code):
                depth[index] = level
            continue
        if not code or code.startswith("/*") or any(p.search(code) for p in SKIPPED):
            continue
        # Nor the condition of an elaboration check
        if "$error" not in next((s.strip() for s in lines[number:] if s.strip()), ""):
            out.append(number)
    return out


def depth_at(code):
    depth, out = 0, []
    for ch in code:
        depth -= ch in ")]}"
        out.append(depth)
        depth += ch in "([{"
    return out


def masked(code):
    """Per character: False where no operator is mutated (part-select ranges, cast and
    literal widths, the non-blocking assignment)."""
    active, stack, depth = [True] * len(code), [], depth_at(code)
    for i, ch in enumerate(code):
        if ch in "([{":
            stack.append(i)
        elif ch in ")]}" and stack:
            start = stack.pop()
            if (ch == "]" and ":" in code[start + 1:i]) or (ch == ")" and code[i + 1:i + 2] == "'"):
                active[start:i + 1] = [False] * (i + 1 - start)
    for m in re.finditer(r"\b\w+'(?=[sS]?[bBdDhHoO(])", code):
        active[m.start():m.end()] = [False] * (m.end() - m.start())
    assign = next((m for m in re.finditer(r"(?<![<>=!])<=", code) if depth[m.start()] == 0), None)
    blocking = assign and re.search(r"(?<![<>=!])=(?!=)", code[:assign.start()])
    if assign and not blocking and not re.match(r"\s*(assign|return)\b", code):
        active[assign.start():assign.end()] = [False, False]
    return active


def exchange(pattern, table):
    def operator(code, active):
        m = next((m for m in re.finditer(pattern, code) if all(active[m.start():m.end()])), None)
        return m and code[:m.start(1)] + table[m.group(1)] + code[m.end(1):]
    return operator


def op_constant(code, active):
    for m in re.finditer(r"\b(\d+)'([sS]?)([bBdDhHoO])([0-9a-fA-F_]+)\b|(?<![\w'.$])(\d+)(?![\w'.])", code):
        width, sign, base, digits, plain = m.groups()
        if not active[m.start() if plain else m.start() + len(width) + 1]:
            continue
        if plain:
            return code[:m.start()] + str(int(plain) + 1) + code[m.end():]
        radix, style = {"b": (2, "b"), "o": (8, "o"), "d": (10, "d"), "h": (16, "x")}[base.lower()]
        value = (int(digits.replace("_", ""), radix) + 1) % (1 << int(width))
        return code[:m.start()] + f"{width}'{sign}{base}{value:{style}}" + code[m.end():]
    return None


def op_invert(code, active):
    m = re.match(r"\s*(end\s+)?(else\s+)?if\s*\(", code)
    depth = depth_at(code)
    end = m and next((i for i in range(m.end(), len(code)) if code[i] == ")" and depth[i] == depth[m.end() - 1]), None)
    if not end:
        return None
    cond = code[m.end():end].strip()
    simple = re.fullmatch(r"(!\s*)?([\w.]+(\[[^\]]*\])?)", cond)
    new = f"!({cond})" if not simple else simple.group(2) if simple.group(1) else "!" + cond
    return code[:m.end()] + new + code[end:]


def op_swap(code, active):
    depth = depth_at(code)
    ask = next((i for i, ch in enumerate(code) if ch == "?" and active[i]), None)
    if ask is None or not code.rstrip().endswith(";"):
        return None
    level = [d == depth[ask] for d in depth]
    end = next((i for i in range(ask + 1, len(code)) if depth[i] < depth[ask] or level[i] and code[i] in ";,"), None)
    marks = [i for i in range(ask + 1, end or 0) if level[i] and code[i] in "?:"]
    if end is None or not marks or any(code[i] == "?" for i in marks):
        return None
    return f"{code[:ask + 1]} {code[marks[0] + 1:end].strip()} : {code[ask + 1:marks[0]].strip()}{code[end:]}"


# Tried in this order, each at its first place on the line
OPERATORS = [
    ("relational", exchange(r"(?<![<>=!|\-])(==|!=|<=|>=|<|>)(?![<>=])",
                            {"==": "!=", "!=": "==", "<": "<=", "<=": "<", ">": ">=", ">=": ">"})),
    ("logical", exchange(r"(&&|\|\|)", {"&&": "||", "||": "&&"})),
    ("arithmetic", exchange(r"(?<=[\w)\]])\s*([+-])(?![+\-:=>])", {"+": "-", "-": "+"})),
    ("constant", op_constant),
    ("invert", op_invert),
    ("swap", op_swap),
]


def mutate(raw):
    code, _, comment = raw.partition("//")
    code = code.rstrip()
    active = masked(code)
    for name, operator in OPERATORS:
        new = operator(code, active)
        if new and new != code:
            return name, new + (" //" + comment if comment else "")
    return None, None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", required=True, help="string the shuffle is derived from")
    parser.add_argument("--per-class", type=int, default=15)
    parser.add_argument("--only", choices=CLASSES, help="draw one class only")
    parser.add_argument("--since", help="draw only from lines added or changed since this commit")
    parser.add_argument("--rev", default="HEAD", help="commit whose RTL is drawn from")
    parser.add_argument("--dry-run", action="store_true", help="print the rows, keep the table")
    parser.add_argument("--table", type=pathlib.Path, default=TABLE,
                        help="table to add to (another path repeats a draw from scratch)")
    args = parser.parse_args()

    # Lines and ids of rows in the table or named in its comments are never drawn again
    text = args.table.read_text() if args.table.exists() else ""
    rows = list(csv.DictReader(line for line in text.splitlines() if not line.startswith("#")))
    text = text if rows else ""
    taken = {(row["file"], int(row["line"])) for row in rows}
    taken |= {(name, int(number)) for name, number in re.findall(r"^# .*\b(rtl/\w+\.sv):(\d+)", text, re.M)}
    gone = [int(n) for n in re.findall(r"^# M(\d+) left", text, re.M)]
    next_id = 1 + max([int(row["id"][1:]) for row in rows] + gone, default=0)

    changed = changed_lines(args.since, args.rev) if args.since else None
    names = [name for name in git("show", f"{args.rev}:rtl/cbf_files.f").split() if unit_of(name)[0]]
    texts = {name: git("show", f"{args.rev}:rtl/{name}") for name in names if name.endswith(".sv")}

    # A row's line is also taken where run.sh would apply it in this RTL
    for row in rows:
        lines = [line.strip() for line in texts.get(pathlib.Path(row["file"]).name, "").splitlines()]
        number = int(row["line"])
        if lines[number - 1:number] != [row["old"]] and lines.count(row["old"]) == 1:
            taken.add((row["file"], lines.index(row["old"]) + 1))

    pool = {cls: [] for cls in CLASSES}
    for name, source in texts.items():
        numbers = [n for n in candidates(source) if changed is None or n in changed.get(name, ())]
        pool[unit_of(name)[0]] += [f"{name}:{n}" for n in numbers]

    added = []
    with tempfile.NamedTemporaryFile() as random_source:
        blocks = (hashlib.sha256(f"{args.seed}:{i}".encode()).digest() for i in range(1 << 15))
        random_source.write(b"".join(blocks))
        random_source.flush()
        for cls in [args.only] if args.only else CLASSES:
            order = subprocess.run(["shuf", f"--random-source={random_source.name}"],
                                   input="\n".join(pool[cls]) + "\n",
                                   capture_output=True, text=True, check=True).stdout.split()
            count = 0
            for entry in order:
                if count == args.per_class:
                    break
                name, number = entry.split(":")
                raw = texts[name].splitlines()[int(number) - 1]
                operator, new = mutate(raw)
                if operator and (f"rtl/{name}", int(number)) not in taken:
                    count += 1
                    added.append({"id": f"M{next_id + len(added):02d}", "class": cls, "file": f"rtl/{name}",
                                  "line": number, "operator": operator, "old": raw.strip(), "new": new.strip(),
                                  "test": unit_of(name)[1], "result": "not run", "waiver": ""})
    if not added:
        sys.exit("draw.py: no line to draw from")

    # Note line: the command that repeats the draw
    options = f"--per-class {args.per_class}" + (f" --only {args.only}" if args.only else "")
    where = f"on the RTL of commit {git('rev-parse', '--short', args.rev).strip()}"
    if args.since:
        base = git("rev-parse", "--short", args.since).strip()
        options += f" --since {base}"
        where += f", only its lines added or changed since commit {base}"
    handle = sys.stdout if args.dry_run else args.table.open("a")
    if not rows:
        handle.write(TABLE.read_text().partition("\n# Rows")[0] + "\n")
    command = f"draw.py --seed \"{args.seed}\" {options}"
    handle.write(f"# Rows {added[0]['id']} to {added[-1]['id']}: {command}, {where}\n")
    writer = csv.DictWriter(handle, FIELDS, lineterminator="\n")
    if not rows:
        writer.writeheader()
    writer.writerows(added)


if __name__ == "__main__":
    main()
