#!/usr/bin/env python3
"""Proves survivors equivalent: each <id>.eqy or <id>.sby here against that row of the table."""

import argparse
import glob
import os
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
sys.path.insert(0, os.path.dirname(HERE))

from run_mutants import prepare, read_table  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--build", default="build/equiv")
    parser.add_argument("--only", action="append", help="mutant id, repeatable")
    parser.add_argument("--config", action="append", help="one proof by name (m22_sf), repeatable")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    rows = {row["id"]: row for row in read_table(os.path.join(ROOT, args.table))}
    configs = sorted(glob.glob(os.path.join(HERE, "*.eqy")) + glob.glob(os.path.join(HERE, "*.sby")))
    failed = 0
    for config in configs:
        # A mutant may take one proof per parameter set (m22_tag.eqy)
        name, suffix = os.path.splitext(os.path.basename(config))
        mutant = name.split("_")[0]
        if args.only and mutant not in args.only:
            continue
        if args.config and name not in args.config:
            continue

        # The gate is the mutated copy of rtl/, the gold is the design itself
        folder = os.path.abspath(os.path.join(ROOT, args.build, name))
        state, note = prepare(ROOT, folder, rows[mutant])
        if state != "applied":
            print(f"{name}\tno proof\t{note}")
            failed += 1
            continue
        os.symlink(os.path.join(ROOT, "rtl"), os.path.join(folder, "gold_rtl"))

        # A miter proof reads its sources relative to its own file
        if suffix == ".sby":
            shutil.copy(config, folder)
            command = ["sby", "-f", "-d", "work", os.path.basename(config)]
        else:
            command = ["eqy", "-f", "-j", str(args.jobs), "-d", "work", config]
        log = os.path.join(folder, f"{suffix[1:]}.log")
        with open(log, "w") as handle:
            status = subprocess.call(command, cwd=folder, stdout=handle, stderr=subprocess.STDOUT)
        verdict = "equivalent" if status == 0 else "not proved"
        failed += status != 0
        print(f"{name}\t{verdict}\t{os.path.relpath(log, ROOT)}", flush=True)
    if args.config and not failed and not any(
            os.path.splitext(os.path.basename(path))[0] in args.config for path in configs):
        print("no such proof: " + ", ".join(args.config))
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
