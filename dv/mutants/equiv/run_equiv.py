#!/usr/bin/env python3
"""Proves survivors equivalent: each <id>.eqy here against that row of the table."""

import argparse
import glob
import os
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
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()

    rows = {row["id"]: row for row in read_table(os.path.join(ROOT, args.table))}
    configs = sorted(glob.glob(os.path.join(HERE, "*.eqy")))
    failed = 0
    for config in configs:
        # A mutant may take one proof per parameter set (m22_tag.eqy)
        name = os.path.basename(config)[:-4]
        mutant = name.split("_")[0]
        if args.only and mutant not in args.only:
            continue

        # The gate is the mutated copy of rtl/, the gold is the design itself
        folder = os.path.abspath(os.path.join(ROOT, args.build, name))
        state, note = prepare(ROOT, folder, rows[mutant])
        if state != "applied":
            print(f"{name}\tno proof\t{note}")
            failed += 1
            continue
        os.symlink(os.path.join(ROOT, "rtl"), os.path.join(folder, "gold_rtl"))

        log = os.path.join(folder, "eqy.log")
        with open(log, "w") as handle:
            status = subprocess.call(["eqy", "-f", "-j", str(args.jobs), "-d", "work", config],
                                     cwd=folder, stdout=handle, stderr=subprocess.STDOUT)
        verdict = "equivalent" if status == 0 else "not proved"
        failed += status != 0
        print(f"{name}\t{verdict}\t{os.path.relpath(log, ROOT)}", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
