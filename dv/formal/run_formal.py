#!/usr/bin/env python3
"""Run the SymbiYosys proofs of dv/formal and print one result line each."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

FORMAL_DIR = pathlib.Path(__file__).resolve().parent
TOOLS = ("sby", "yosys", "yosys-smtbmc", "yices-smt2", "bitwuzla")


def proof_options(sby_file):
    """Mode, engine and depth from the .sby file, as the proof runs them."""
    options = {}
    engines = []
    section = None
    for line in sby_file.read_text().splitlines():
        line = line.strip()
        if line.startswith("["):
            section = line.strip("[]")
            continue
        if not line or line.startswith("#"):
            continue
        if section == "options":
            key, _, value = line.partition(" ")
            options[key] = value.strip()
        elif section == "engines":
            engines.append(line)
    depth = options.get("depth", "?")
    if options.get("multiclock") == "on" and depth.isdigit():
        # The formal clock takes one solver step per edge
        depth = f"{depth} steps ({int(depth) // 2} cycles)"
    # pdr takes no depth and proves without a bound
    method = "pdr" if engines and engines[0].split()[:2] == ["abc", "pdr"] else "k-induction"
    return options.get("mode", "?"), method, depth


def run_proof(sby_file, build, timeout):
    name = sby_file.stem
    mode, method, depth = proof_options(sby_file)
    work = build / name
    if work.exists():
        shutil.rmtree(work)
    start = time.monotonic()
    # The proof runs in a session of its own, so that a time-out ends the
    # solvers too and not only sby
    proc = subprocess.Popen(
        ["sby", "-f", "-d", str(work), sby_file.name],
        cwd=FORMAL_DIR, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
        text=True, start_new_session=True)
    try:
        output, _ = proc.communicate(timeout=timeout)
        code = proc.returncode
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        output, _ = proc.communicate()
        code = None
    seconds = time.monotonic() - start
    build.mkdir(parents=True, exist_ok=True)
    (build / f"{name}.log").write_text(output)

    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", output)
    status = done[-1][0] if done else None
    if mode == "prove" and method == "pdr":
        how = "pdr, unbounded"
    elif mode == "prove":
        how = f"k-induction, depth {depth}"
    elif mode == "bmc":
        how = f"bounded, depth {depth}"
    else:
        how = f"mode {mode}, depth {depth}"

    if code is None:
        return False, f"FAIL {name}: {how}, timed out after {timeout} s"
    if code == 0 and status == "PASS":
        return True, f"PASS {name}: {how}, {seconds:.0f} s"
    reason = status.lower() if status else f"no result, exit {code}"
    return False, f"FAIL {name}: {how}, {reason} after {seconds:.0f} s, see {build / name}.log"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, help="folder for the proof runs")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600, help="seconds per proof")
    parser.add_argument("--only", action="append", default=[], help="proof name, repeatable")
    args = parser.parse_args()

    missing = [tool for tool in TOOLS if shutil.which(tool) is None]
    if missing:
        print(f"FAIL formal: missing tool {', '.join(missing)}")
        print("formal: 0 passed, 1 failed")
        return 1

    proofs = sorted(FORMAL_DIR.glob("*.sby"))
    if args.only:
        unknown = set(args.only) - {proof.stem for proof in proofs}
        if unknown:
            print(f"FAIL formal: no proof named {', '.join(sorted(unknown))}")
            return 1
        proofs = [proof for proof in proofs if proof.stem in args.only]
    if not proofs:
        print("FAIL formal: no proofs found")
        return 1

    # Proofs listed as known issues still run and are reported, but a
    # failure among them does not fail the target. Each runs for at most its
    # own time limit, so that an undecided proof does not take the budget.
    known = {}
    limits = {}
    known_path = FORMAL_DIR / "known.tsv"
    if known_path.is_file():
        for line in known_path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, limit, reason = line.split("\t", 2)
                known[name] = reason
                limits[name] = min(args.timeout, int(limit))

    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    passed = failed = 0
    known_lines = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        jobs = [pool.submit(run_proof, proof, build, limits.get(proof.stem, args.timeout))
                for proof in proofs]
        for proof, job in zip(proofs, jobs):
            ok, line = job.result()
            if proof.stem in known:
                line = "KNOWN " + line
                known_lines.append(f"{proof.stem} ({'passes' if ok else 'fails'}): {known[proof.stem]}")
            elif ok:
                passed += 1
            else:
                failed += 1
            print(line, flush=True)

    for line in known_lines:
        print(f"known issue: {line}")
    print(f"formal: {passed} passed, {failed} failed, {len(known_lines)} known")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
