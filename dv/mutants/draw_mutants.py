#!/usr/bin/env python3
"""Draws one-line RTL mutants: lines picked by shuf, faults from operators.tsv."""

import argparse
import glob
import os
import random
import re
import subprocess
import sys

SEED = 20261220
HEADER = (
    "# Deliberate test bugs. Each row is a one-line fault that the named test must catch.\n"
    "# Rows are drawn once by dv/mutants/draw_mutants.py and never redrawn; a row leaves\n"
    "# only if it does not build or its line is gone, and later draws only add rows.\n"
)
COLUMNS = ["id", "file", "line", "old", "new", "operator", "unit", "class", "test"]
SKIP_FILES = ("cnm_pkg.sv", "cnm_ra_pkg.sv")
DECLARATION = re.compile(
    r"^\s*(module|endmodule|input|output|inout|logic|wire|reg|bit|int|integer|"
    r"parameter|localparam|typedef|import|genvar|function|endfunction|task|endtask|"
    r"package|endpackage|`|\)|\(|end\b|else\s*$|begin\s*$|default:?\s*$)")
CHECKS = re.compile(r"assert|assume|cover|property|\$error|\$fatal|\$display|\$warning|"
                    r"\$info|disable iff|\|->|\|=>|##")
RESET_OR_SINK = re.compile(r"\bif\s*\(\s*!?\s*i_\w*rst_n\s*\)|\bunused\w*\s*=")
CONTROL = re.compile(r"\b(if|case|unique|priority)\b|state|valid|ready|_en\b|_en_|enable|"
                     r"start|done|busy|hold|count|cnt|req|ack|gnt|err|clear|load|shift|"
                     r"phase|step|last|first|full|empty|pending|active|_we\b|_ce\b")


def balanced_condition(text, start):
    """End index of the parenthesised condition that opens at text[start]."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def invert_condition(line):
    match = re.search(r"\bif\s*\(", line)
    if not match:
        return None
    open_index = match.end() - 1
    close_index = balanced_condition(line, open_index)
    if close_index < 0:
        return None
    condition = line[open_index + 1:close_index]
    return line[:open_index + 1] + "!(" + condition + ")" + line[close_index:]


def swap_equality(line):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", line)
    if not match:
        return None
    new = "!=" if match.group(1) == "==" else "=="
    return line[:match.start()] + new + line[match.end():]


def off_by_one(line):
    selects = [(match.start(), match.end()) for match in re.finditer(r"\[[^\]]*\]", line)]
    for match in re.finditer(r"\b(\d+)'([dDhHbB])([0-9a-fA-F_]+)\b|(?<!['\w])(\d+)\b", line):
        if any(start <= match.start() < end for start, end in selects):
            continue
        if match.group(4) is not None:
            value = int(match.group(4)) + 1
            return line[:match.start()] + str(value) + line[match.end():]
        width = int(match.group(1))
        base = {"d": 10, "h": 16, "b": 2}[match.group(2).lower()]
        value = int(match.group(3).replace("_", ""), base) + 1
        if value >= 1 << width:
            continue
        digits = {10: str(value), 16: format(value, "x"), 2: format(value, "b")}[base]
        return line[:match.start()] + f"{width}'{match.group(2)}{digits}" + line[match.end():]
    return None


def swap_logic(line):
    match = re.search(r"&&|\|\|", line)
    if not match:
        return None
    new = "||" if match.group(0) == "&&" else "&&"
    return line[:match.start()] + new + line[match.end():]


def drop_term(line):
    match = re.search(r"\s*(&&|\|\|)\s*(!|~)?[\w.]+(\[[^\]]*\])*", line)
    if not match:
        return None
    return line[:match.start()] + line[match.end():]


def stuck_enable(line):
    match = re.search(r"\bif\s*\(\s*(!?)\s*([\w.]+(\[[^\]]*\])?)\s*\)", line)
    if match:
        value = "1'b0" if match.group(1) else "1'b1"
        return line[:match.start()] + f"if ({value})" + line[match.end():]
    match = re.search(r"^(\s*assign\s+\w*(en|we|ce|valid|shift|start|load)\s*=\s*)(.+);", line)
    if match:
        return match.group(1) + "1'b0;" + line[match.end():]
    return None


def swap_relational(line):
    match = re.search(r"(?<![<>=!-])(>=|<(?![<=])|>(?![>=]))(?!=)", line)
    if not match or re.match(r"\s*\w[\w.\[\]]*\s*<=", line) and match.group(1) == "<":
        return None
    new = {">=": ">", "<": "<=", ">": ">="}[match.group(1)]
    return line[:match.start()] + new + line[match.end():]


OPERATORS = {
    "invert_condition": invert_condition,
    "swap_equality": swap_equality,
    "off_by_one": off_by_one,
    "swap_logic": swap_logic,
    "drop_term": drop_term,
    "stuck_enable": stuck_enable,
    "swap_relational": swap_relational,
}


def read_operators(path):
    names = []
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            name = line.split("\t")[0]
            if name == "name":
                continue
            if name not in OPERATORS:
                sys.exit(f"unknown operator {name} in {path}")
            names.append(name)
    return names


def added_lines(root, commit):
    """Line numbers per file that the work tree adds to rtl/ since commit."""
    added = {}
    diff = subprocess.run(["git", "diff", "--no-color", "--no-ext-diff", "-U0", commit, "--", "rtl"],
                          cwd=root, capture_output=True, text=True, check=True).stdout
    relative = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            relative = line[6:] if line.startswith("+++ b/") else None
            continue
        match = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
        if match and relative:
            first = int(match.group(1))
            count = 1 if match.group(2) is None else int(match.group(2))
            added.setdefault(relative, set()).update(range(first, first + count))

    # Files not yet known to git are new as a whole
    untracked = subprocess.run(["git", "ls-files", "--others", "--exclude-standard", "rtl"],
                               cwd=root, capture_output=True, text=True, check=True).stdout
    for relative in untracked.split():
        with open(os.path.join(root, relative)) as handle:
            added[relative] = set(range(1, len(handle.readlines()) + 1))
    return added


def candidate_lines(root, operators, units=None, lines=None):
    """(file, line number, text, unit, class) of every line an operator applies to."""
    candidates = []
    for path in sorted(glob.glob(os.path.join(root, "rtl", "*.sv"))):
        if os.path.basename(path) in SKIP_FILES:
            continue
        if units and not re.fullmatch(units, os.path.basename(path)[:-3]):
            continue
        relative = os.path.relpath(path, root)
        unit = os.path.basename(path)[:-3]
        in_check = False
        in_comment = False
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                text = line.rstrip("\n")
                code = re.sub(r"//.*", "", text)
                if in_comment:
                    if "*/" in code:
                        in_comment = False
                    continue
                if "/*" in code:
                    in_comment = "*/" not in code
                    continue
                if re.search(r"\bproperty\b|\binitial\b|`ifndef\s+SYNTHESIS|\benum\b", code):
                    in_check = True
                if re.search(r"\bendproperty\b|`endif|}", code):
                    in_check = False
                    continue
                if in_check or not code.strip() or DECLARATION.match(code) or CHECKS.search(code):
                    continue
                if RESET_OR_SINK.search(code):
                    continue
                if not any(OPERATORS[name](code) for name in operators):
                    continue
                if lines is not None and number not in lines.get(relative, ()):
                    continue
                kind = "control" if CONTROL.search(code) else "data"
                candidates.append((relative, number, code, unit, kind))
    return candidates


def shuffled(items, source):
    """Items in the order of shuf with a fixed random source."""
    if not items:
        return []
    keys = [str(index) for index in range(len(items))]
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(keys) + "\n",
                            capture_output=True, text=True, check=True)
    return [items[int(key)] for key in result.stdout.split()]


def spread(items, count):
    """Up to count items, taken round-robin across units in their shuffled order."""
    by_unit = {}
    for item in items:
        by_unit.setdefault(item[3], []).append(item)
    picked = []
    while len(picked) < count and any(by_unit.values()):
        for unit in list(by_unit):
            if by_unit[unit] and len(picked) < count:
                picked.append(by_unit[unit].pop(0))
    return picked


def test_for(root, relative):
    """The test with the smallest file list that holds the file."""
    best = None
    for tests in sorted(glob.glob(os.path.join(root, "dv", "*", "tests.txt"))):
        with open(tests) as handle:
            for line in handle:
                words = line.split()
                if not words or line.startswith("#"):
                    continue
                if len(words) < 4:
                    continue
                sources = list_files(root, words[1], set())
                if relative in sources and (best is None or len(sources) < best[0]):
                    best = (len(sources), words[0])
    return best[1] if best else "-"


def list_files(root, filelist, seen):
    path = os.path.join(root, filelist)
    if path in seen or not os.path.isfile(path):
        return []
    seen.add(path)
    files = []
    with open(path) as handle:
        words = re.sub(r"//[^\n]*|#[^\n]*", "", handle.read()).split()
    index = 0
    while index < len(words):
        if words[index] in ("-f", "-F") and index + 1 < len(words):
            files += list_files(root, words[index + 1], seen)
            index += 2
            continue
        files.append(os.path.normpath(words[index]))
        index += 1
    return files


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".")
    parser.add_argument("--operators", default="dv/mutants/operators.tsv")
    parser.add_argument("--out", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--kind", choices=("both", "control", "data"), default="both",
                        help="draw from one class only, to refill rows of that class")
    parser.add_argument("--source", default="build/mutants/random-source.bin",
                        help="random source file, written from a fixed seed")
    parser.add_argument("--units", help="draw only from units whose name matches this pattern")
    parser.add_argument("--since", metavar="COMMIT",
                        help="draw only from lines that the work tree adds to rtl/ since this commit")
    args = parser.parse_args()

    operators = read_operators(os.path.join(args.root, args.operators))
    os.makedirs(os.path.dirname(os.path.abspath(args.source)), exist_ok=True)
    with open(args.source, "wb") as handle:
        handle.write(random.Random(SEED).randbytes(1 << 20))

    rows = []
    if os.path.isfile(args.out):
        with open(args.out) as handle:
            rows = [line.rstrip("\n").split("\t") for line in handle
                    if line.strip() and not line.startswith("#")]
        rows = [row for row in rows if row[0] != "id"]
    taken = {(row[1], row[2]) for row in rows}
    next_id = 1 + max([int(row[0][1:]) for row in rows] or [0])

    lines = added_lines(args.root, args.since) if args.since else None
    candidates = [item for item in candidate_lines(args.root, operators, args.units, lines)
                  if (item[0], str(item[1])) not in taken]
    control = shuffled([item for item in candidates if item[4] == "control"], args.source)
    data = shuffled([item for item in candidates if item[4] == "data"], args.source)
    half = args.count // 2
    if args.kind == "control":
        picks = spread(control, args.count)
    elif args.kind == "data":
        picks = spread(data, args.count)
    else:
        picks = spread(control, args.count - half) + spread(data, half)

    for relative, number, code, unit, kind in picks:
        applicable = [name for name in operators if OPERATORS[name](code)]
        if len(applicable) > 1 and "off_by_one" in applicable:
            applicable.remove("off_by_one")
        operator = shuffled(applicable, args.source)[0]
        new = OPERATORS[operator](code)
        rows.append([f"m{next_id:02d}", relative, str(number), code.strip(), new.strip(),
                     operator, unit, kind, test_for(args.root, relative)])
        next_id += 1

    with open(args.out, "w") as handle:
        handle.write(HEADER)
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row) + "\n")
    print(f"{len(picks)} rows drawn, {len(rows)} in {args.out} "
          f"({len(control)} control and {len(data)} data lines were candidates)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
