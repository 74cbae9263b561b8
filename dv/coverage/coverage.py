#!/usr/bin/env python3
"""Line and branch coverage of rtl/ by module, and the test plan's cover points.

Merges the Verilator coverage files of the passing test runs, writes the
merged data, an lcov file and annotated sources, and sums the lines and
branch arms of each rtl/ source (one module a file) against the targets."""

import argparse
import glob
import os
import re
import subprocess
import sys

MET, MISSED, KNOWN_ONLY, BROKEN = 0, 1, 3, 2
BRANCH_ARMS = ("if", "else", "elsif", "case", "cond_then", "cond_else")


def read_table(path, fields):
    """Rows of a tab-separated file, skipping comments and blank lines."""
    rows = []
    if not path or not os.path.isfile(path):
        return rows
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            words = line.rstrip("\n").split("\t")
            if len(words) != fields:
                raise ValueError(f"{path}:{number}: expected {fields} tab-separated fields")
            rows.append(words)
    return rows


def passing_runs(build):
    """Coverage files of the Verilator runs that passed, and the runs missing one."""
    results = os.path.join(build, "results.tsv")
    found, missing = [], []
    with open(results) as handle:
        for line in handle:
            words = line.rstrip("\n").split("\t")
            if len(words) >= 3 and words[1] == "verilator" and words[2] == "pass":
                path = os.path.join(build, words[0], "verilator.dat")
                (found if os.path.isfile(path) else missing).append((words[0], path))
    return found, missing


def points(path):
    """Fields and count of every point of a Verilator coverage file."""
    with open(path, errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            body, count = line[3:].rsplit("'", 1)
            fields = dict(item.split("\x02", 1) for item in body.split("\x01")[1:]
                          if "\x02" in item)
            yield fields, int(count)


def info_lines(path, rtl):
    """Per source of rtl/: {line: hits} from the DA records of an lcov file."""
    files = {}
    current = None
    with open(path) as handle:
        for line in handle:
            if line.startswith("SF:"):
                source = os.path.normpath(line[3:].strip())
                keep = os.path.dirname(source) == os.path.normpath(rtl)
                current = files.setdefault(source, {}) if keep else None
            elif line.startswith("DA:") and current is not None:
                number, count = (int(word) for word in line[3:].split(",")[:2])
                current[number] = max(current.get(number, 0), count)
    return files


def branch_arms(path, rtl):
    """Per source of rtl/: {branch arm: hits}.

    Arms are the if, else and ?: arms and the case items. Instances and
    parameter sets of a module are merged by source position, so an arm
    counts as hit when any run of either build takes it."""
    files = {}
    for fields, count in points(path):
        source = os.path.normpath(fields.get("f", ""))
        if os.path.dirname(source) != os.path.normpath(rtl):
            continue
        if fields.get("t") in ("line", "branch") and fields.get("o") in BRANCH_ARMS:
            arms = files.setdefault(source, {})
            key = (int(fields.get("l", 0)), fields.get("n", ""), fields.get("o"))
            arms[key] = arms.get(key, 0) + count
    return files


def cover_points(path):
    """Hit counts of the cover properties of the cover modules, by label."""
    hits = {}
    for fields, count in points(path):
        page = fields.get("page", "")
        label = fields.get("o", "")
        if page.startswith("v_user/cnm_cover_") and label.startswith("c_"):
            hits[label[2:]] = hits.get(label[2:], 0) + count
    return hits


def procedural(path):
    """Whether a source holds a module with always blocks.

    Packages, and modules of instances, assignments and elaboration checks in
    initial blocks alone, give Verilator no line or branch points of their own."""
    with open(path, errors="replace") as handle:
        text = re.sub(r"//[^\n]*|/\*.*?\*/", "", handle.read(), flags=re.S)
    if re.search(r"^\s*package\b", text, re.M):
        return False
    return re.search(r"\balways\w*\b", text) is not None


def property_ranges(path):
    """Line ranges of the property declarations of a source."""
    ranges = []
    start = None
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if re.match(r"\s*property\b", line):
                start = number
            elif start is not None and re.match(r"\s*endproperty\b", line):
                ranges.append((start, number))
                start = None
    return ranges


def in_ranges(number, ranges):
    return any(low <= number <= high for low, high in ranges)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/test", help="folder of the test runs")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--cover", default="dv/coverage/cnm_cover_*.sv",
                        help="cover modules, whose labelled cover properties are the points")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.tsv")
    parser.add_argument("--known", default="dv/coverage/known_gaps.tsv")
    parser.add_argument("--line-target", type=float, default=90.0)
    parser.add_argument("--branch-target", type=float, default=90.0)
    args = parser.parse_args()

    # Inputs
    try:
        found, missing = passing_runs(args.build)
        exclusions = read_table(args.exclusions, 4)
        known = {row[0]: row[1] for row in read_table(args.known, 2)}
    except (OSError, ValueError) as error:
        print(f"coverage: cannot run: {error}")
        return BROKEN
    for name, path in missing:
        print(f"coverage: passing run {name} left no coverage file {path}")
    if missing or not found:
        print("coverage: cannot run: coverage data missing" if found else
              "coverage: cannot run: no passing Verilator run, run make test first")
        return BROKEN
    print(f"coverage: merging {len(found)} passing Verilator runs")

    # Merge, lcov and annotated sources
    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    info = os.path.join(args.out, "merged.info")
    # Lines come from the lcov file. Its branch records count each
    # parameter set of a module apart, so arms are taken from the merged data.
    commands = [
        ["verilator_coverage", "--write", merged] + [path for _, path in found],
        ["verilator_coverage", "--write-info", info, merged],
        ["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
         "--annotate-min", "1", merged],
    ]
    for command in commands:
        try:
            result = subprocess.run(command, capture_output=True, text=True)
        except OSError as error:
            print(f"coverage: cannot run: {error}")
            return BROKEN
        if result.returncode != 0:
            print(f"coverage: cannot run: {' '.join(command[:3])} failed\n{result.stderr}")
            return BROKEN

    # Exclusions by source and line range, or of every property declaration
    excluded = {}
    rtl_sources = sorted(glob.glob(os.path.join(args.rtl, "*.sv")))
    for source, lines, kind, reason in exclusions:
        targets = rtl_sources if source == "*" else [source]
        for target in targets:
            target = os.path.normpath(target)
            if lines == "property":
                ranges = property_ranges(target)
            else:
                low, _, high = lines.partition("-")
                ranges = [(int(low), int(high or low))]
            excluded.setdefault(target, []).extend((low, high, kind) for low, high in ranges)

    # Sum by module, one module a source file
    modules = {}
    all_lines = info_lines(info, args.rtl)
    all_branches = branch_arms(merged, args.rtl)
    for source in sorted(set(all_lines) | set(all_branches)):
        if not source.endswith(".sv"):
            continue
        lines = all_lines.get(source, {})
        branches = all_branches.get(source, {})
        ranges = excluded.get(source, [])
        line_ranges = [(low, high) for low, high, kind in ranges if kind in ("line", "both")]
        branch_ranges = [(low, high) for low, high, kind in ranges if kind in ("branch", "both")]
        kept_lines = {n: c for n, c in lines.items() if not in_ranges(n, line_ranges)}
        kept_branches = {k: c for k, c in branches.items() if not in_ranges(k[0], branch_ranges)}
        modules[os.path.splitext(os.path.basename(source))[0]] = (
            sum(1 for c in kept_lines.values() if c > 0), len(kept_lines),
            sum(1 for c in kept_branches.values() if c > 0), len(kept_branches))
    sources = sorted(os.path.splitext(os.path.basename(path))[0]
                     for path in glob.glob(os.path.join(args.rtl, "*.sv")))

    report = []
    below = []
    report.append(f"{'module':24} {'lines':>15} {'branches':>15}  status")
    totals = [0, 0, 0, 0]
    for name in sources:
        if name not in modules:
            if not procedural(os.path.join(args.rtl, name + ".sv")):
                report.append(f"{name:24} {'-':>15} {'-':>15}  no procedural code to count")
                continue
            report.append(f"{name:24} {'no data':>15} {'no data':>15}  no test run reached it")
            below.append(name)
            continue
        line_hit, line_all, branch_hit, branch_all = modules[name]
        totals = [a + b for a, b in zip(totals, modules[name])]
        line_pct = percent(line_hit, line_all)
        branch_pct = percent(branch_hit, branch_all)
        short = line_pct < args.line_target or branch_pct < args.branch_target
        if line_all == 0 and branch_all == 0:
            status = "nothing to count"
        else:
            status = "below target" if short else "ok"
        if short:
            below.append(name)
        report.append(f"{name:24} {line_hit:5}/{line_all:5} {line_pct:5.1f}% "
                      f"{branch_hit:5}/{branch_all:5} {branch_pct:5.1f}%  {status}")
    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    report.append(f"{'total':24} {totals[0]:5}/{totals[1]:5} {line_pct:5.1f}% "
                  f"{totals[2]:5}/{totals[3]:5} {branch_pct:5.1f}%")
    if line_pct < args.line_target or branch_pct < args.branch_target:
        below.append("total")

    # Cover points named by the bind file
    expected = []
    for path in sorted(glob.glob(args.cover)):
        with open(path) as handle:
            expected += re.findall(r"^\s*c_(\w+)\s*:", handle.read(), re.M)
    if not expected:
        print(f"coverage: cannot run: no cover points in {args.cover}")
        return BROKEN
    hits = cover_points(merged)
    report.append("")
    report.append(f"{'cover point':24} {'hits':>10}")
    for name in expected:
        count = hits.get(name, 0)
        report.append(f"{name:24} {count:10}  {'hit' if count else 'MISSED'}")
        if not count:
            below.append(name)

    # Exclusions and gaps, printed in full
    report.append("")
    report.append(f"targets: {args.line_target:.0f}% of lines and "
                  f"{args.branch_target:.0f}% of branches in every module, "
                  "every cover point hit")
    for source, lines, kind, reason in exclusions:
        report.append(f"excluded: {source}:{lines} ({kind}): {reason}")
    unlisted = [name for name in below if name not in known]
    for name in below:
        reason = f"known: {known[name]}" if name in known else "not listed as known"
        report.append(f"BELOW TARGET: {name} ({reason})")
    for name in sorted(set(known) - set(below)):
        report.append(f"listed as known but now met: {name}")
    if not below:
        report.append("coverage: all targets met")
        status = MET
    elif unlisted:
        report.append(f"coverage: {len(below)} below target, {len(unlisted)} of them not "
                      "listed as known")
        status = MISSED
    else:
        report.append(f"coverage: {len(below)} below target, all listed as known")
        status = KNOWN_ONLY
    text = "\n".join(report) + "\n"
    with open(os.path.join(args.out, "summary.txt"), "w") as handle:
        handle.write(text)
    print(text, end="")
    return status


if __name__ == "__main__":
    sys.exit(main())
