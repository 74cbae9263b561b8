#!/usr/bin/env python3
"""Applies each mutant of the table to a copy of rtl/ and runs its test there."""

import argparse
import concurrent.futures
import os
import shutil
import signal
import subprocess
import sys

RUNNER = os.path.join("scripts", "run_tests.py")


def read_table(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(["id", "file", "line", "old", "new", "operator",
                                  "unit", "class", "test"], fields)))
    return rows


def prepare(root, folder, row=None):
    """A run folder with its own copy of rtl/; dv/ and the rest are linked."""
    if os.path.isdir(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(folder, "rtl"))
    for name in os.listdir(root):
        if name in ("rtl", "build") or name.startswith("."):
            continue
        os.symlink(os.path.join(root, name), os.path.join(folder, name))
    if row is None:
        return "applied", ""

    path = os.path.join(folder, row["file"])
    if not os.path.isfile(path):
        return "gone", f"{row['file']} no longer exists"
    with open(path) as handle:
        lines = handle.readlines()
    number = int(row["line"]) - 1
    note = ""
    if not (0 <= number < len(lines) and row["old"] in lines[number]):
        matches = [index for index, text in enumerate(lines) if row["old"] in text]
        if len(matches) != 1:
            return "gone", f"line {row['line']} no longer holds the old text"
        number = matches[0]
        note = f"old text found at line {number + 1}"
    lines[number] = lines[number].replace(row["old"], row["new"], 1)
    with open(path, "w") as handle:
        handle.writelines(lines)
    return "applied", note


def run_test(root, folder, test, args):
    results = os.path.join(folder, "results.tsv")
    command = [sys.executable, os.path.join(root, RUNNER), "--root", folder,
               "--build", os.path.join(folder, "test"), "--only", test,
               "--jobs", "2", "--seed", str(args.seed), "--timeout", str(args.timeout),
               "--results", results, "--tests", args.tests, "--sims", args.sims]
    with open(os.path.join(folder, "run.log"), "w") as log:
        subprocess.run(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT)
    if not os.path.isfile(results):
        return []
    with open(results) as handle:
        return [line.rstrip("\n").split("\t") for line in handle if line.strip()]


def verdict(outcomes):
    """killed: a check or watchdog of the test failed; else no kill."""
    if not outcomes:
        return "no verdict", "the test did not run"
    kinds = {sim: kind for _, sim, kind, _ in outcomes}
    if "check" in kinds.values():
        sims = ", ".join(sim for sim, kind in sorted(kinds.items()) if kind == "check")
        return "killed", f"failed its checks in {sims}"
    if all(kind == "pass" for kind in kinds.values()):
        return "survived", "the test passed"
    reasons = ", ".join(f"{sim}: {kind}" for sim, kind in sorted(kinds.items()))
    return "no verdict", reasons


PROOF_TIMEOUT = 900


def read_reasons(path):
    """Mutant ids and their reasons, one tab-separated pair a line."""
    reasons = {}
    if os.path.isfile(path):
        with open(path) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    ident, reason = line.rstrip("\n").split("\t", 1)
                    reasons[ident] = reason
    return reasons


def proof_exists(root, ident):
    return os.path.isfile(os.path.join(root, "dv", "mutants", "equiv", f"{ident}.eqy"))


def prove(root, build, ident):
    """A survivor with an equivalence proof counts only if the proof passes now."""
    log = os.path.join(build, f"{ident}-equiv.log")
    with open(log, "w") as handle:
        process = subprocess.Popen([sys.executable, os.path.join("dv", "mutants", "equiv", "run_equiv.py"),
                                    "--only", ident, "--build", os.path.join(build, "equiv")],
                                   cwd=root, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            status = process.wait(timeout=PROOF_TIMEOUT)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "survived", f"the test passed and the equivalence proof timed out after {PROOF_TIMEOUT} s"
    if status == 0:
        return "equivalent", "proved equal to the design, see " + os.path.relpath(log, root)
    return "survived", "the test passed and the equivalence proof failed"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--tests", default="dv/*/tests.txt")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sims", default="sim", help="simulators each mutant's test runs in")
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--only", action="append", default=[], help="mutant ids to run")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv",
                        help="survivors shown equivalent, one id and reason a line")
    parser.add_argument("--known", default="dv/mutants/known.tsv",
                        help="survivors listed as known issues, one id and reason a line")
    parser.add_argument("--dry-run", action="store_true",
                        help="apply the mutants to their copies without running tests")
    args = parser.parse_args()

    root = os.path.abspath(".")
    build = os.path.abspath(args.build)
    if not os.path.isfile(args.table):
        print(f"no mutant table at {args.table}")
        return 1
    rows = [row for row in read_table(args.table) if not args.only or row["id"] in args.only]
    waivers = read_reasons(args.waivers)
    known = read_reasons(args.known)

    # Each test must pass on the unchanged RTL, or its mutants prove nothing
    tests = sorted({row["test"] for row in rows if row["test"] not in ("", "-")})
    baseline = {}
    if not args.dry_run:
        for test in tests:
            folder = os.path.join(build, "baseline", test)
            prepare(root, folder)
            baseline[test] = verdict(run_test(root, folder, test, args))[0] == "survived"
            print(f"baseline {test}: {'passes' if baseline[test] else 'FAILS'}", flush=True)

    def one(row):
        folder = os.path.join(build, row["id"])
        state, note = prepare(root, folder, row)
        if state != "applied":
            return row, "gone", note
        if row["test"] in ("", "-"):
            return row, "no verdict", "no test named"
        if args.dry_run:
            return row, "applied", note
        if not baseline.get(row["test"]):
            return row, "no verdict", f"{row['test']} fails without the mutant"
        result, reason = verdict(run_test(root, folder, row["test"], args))
        return row, result, f"{reason}{'; ' + note if note else ''}"

    counts = {}
    lines = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // 2)) as pool:
        for row, result, reason in pool.map(one, rows):
            if result == "survived" and proof_exists(root, row["id"]):
                result, reason = prove(root, build, row["id"])
            if result == "survived" and row["id"] in waivers:
                result, reason = "waived", waivers[row["id"]]
            if result == "survived" and row["id"] in known:
                result, reason = "known survivor", known[row["id"]]
            counts[result] = counts.get(result, 0) + 1
            line = f"{row['id']}\t{result}\t{row['file']}:{row['line']}\t{row['test']}\t{reason}"
            lines.append(line)
            print(line, flush=True)
    os.makedirs(build, exist_ok=True)
    with open(os.path.join(build, "results.tsv"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(", ".join(f"{count} {result}" for result, count in sorted(counts.items())))
    return 0 if counts.get("survived", 0) == 0 and counts.get("no verdict", 0) == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
