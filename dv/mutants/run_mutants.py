#!/usr/bin/env python3
"""Applies each mutant of the table to a copy of rtl/ and runs its test there."""

import argparse
import glob
import heapq
import os
import shutil
import signal
import subprocess
import sys
import threading
import time

RUNNER = os.path.join("scripts", "run_tests.py")
HERE = os.path.dirname(os.path.abspath(__file__))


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
    """One test in one simulator on one core. The simulator stops at the
    first failed check, because a mutant is killed by any of them."""
    results = os.path.join(folder, "results.tsv")
    command = [sys.executable, os.path.join(root, RUNNER), "--root", folder,
               "--build", os.path.join(folder, "test"), "--only", test,
               "--jobs", "1", "--seed", str(args.seed), "--timeout", str(args.timeout),
               "--results", results, "--tests", args.tests, "--sims", args.sims]
    env = dict(os.environ)
    stop = os.environ.get("SIM_FIRST_FAIL", "")
    if stop and env.get("SIM_RUN_CMD"):
        env["SIM_RUN_CMD"] = f"{env['SIM_RUN_CMD']} {stop}"
    with open(os.path.join(folder, "run.log"), "w") as log:
        subprocess.run(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT, env=env)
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


def proof_configs(ident):
    """Equivalence proofs of a mutant, one per file (m22.eqy, m22_sf.eqy, m41.sby)."""
    found = []
    for path in sorted(glob.glob(os.path.join(HERE, "equiv", f"{ident}*.*"))):
        name, suffix = os.path.splitext(os.path.basename(path))
        if suffix in (".eqy", ".sby") and name.split("_")[0] == ident:
            found.append(name)
    return found


def prove(root, build, config, limit):
    """One equivalence proof on one core. A time-out is a failed proof."""
    log = os.path.join(build, f"{config}-equiv.log")
    with open(log, "w") as handle:
        process = subprocess.Popen([sys.executable, os.path.join("dv", "mutants", "equiv", "run_equiv.py"),
                                    "--config", config, "--jobs", "1",
                                    "--build", os.path.join(build, "equiv")],
                                   cwd=root, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            status = process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return False, f"{config} timed out after {limit} s"
    if status == 0:
        return True, f"{config} proved, see {os.path.relpath(log, root)}"
    return False, f"{config} not proved, see {os.path.relpath(log, root)}"


def load_times(path):
    times = {}
    if os.path.isfile(path):
        with open(path) as handle:
            for line in handle:
                words = line.split()
                if len(words) == 2 and not line.startswith("#"):
                    times[words[0]] = float(words[1])
    return times


class Jobs:
    """Runs jobs on a fixed number of threads, the longest expected first.

    A job can name jobs that must end before it starts. Each job takes one
    core, so the thread count is the number of cores used."""

    def __init__(self, threads, times):
        self.threads = threads
        self.times = times
        self.lock = threading.Condition()
        self.ready = []
        self.waiting = {}
        self.left = 0
        self.seconds = {}
        self.order = 0

    def add(self, name, function, after=()):
        with self.lock:
            self.left += 1
            pending = [other for other in after if other not in self.seconds]
            self.waiting[name] = (function, set(pending))
            if not pending:
                self._release(name)

    def _release(self, name):
        function, _ = self.waiting.pop(name)
        self.order += 1
        heapq.heappush(self.ready, (-self.times.get(name, 1.0), self.order, name, function))
        self.lock.notify_all()

    def _worker(self):
        while True:
            with self.lock:
                while not self.ready and self.left:
                    self.lock.wait()
                if not self.left:
                    return
                _, _, name, function = heapq.heappop(self.ready)
            start = time.time()
            try:
                function()
            except Exception as error:  # one broken job must not stop the rest
                print(f"{name}: {error!r}", flush=True)
            finally:
                with self.lock:
                    self.seconds[name] = time.time() - start
                    self.left -= 1
                    for other, (_, pending) in list(self.waiting.items()):
                        pending.discard(name)
                        if not pending:
                            self._release(other)
                    self.lock.notify_all()

    def run(self):
        workers = [threading.Thread(target=self._worker) for _ in range(self.threads)]
        for worker in workers:
            worker.start()
        for worker in workers:
            worker.join()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--tests", default="dv/*/tests.txt")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sims", default="sim", help="simulators each mutant's test runs in")
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--proof-timeout", type=int, default=600,
                        help="seconds that one equivalence proof may take")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1,
                        help="cores: tests and proofs that run at once")
    parser.add_argument("--only", action="append", default=[], help="mutant ids to run")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv",
                        help="survivors shown equivalent, one id and reason a line")
    parser.add_argument("--known", default="dv/mutants/known.tsv",
                        help="survivors listed as known issues, one id and reason a line")
    parser.add_argument("--times", default="dv/mutants/times.tsv",
                        help="seconds of each job in an earlier run, for the job order")
    parser.add_argument("--dry-run", action="store_true",
                        help="apply the mutants to their copies without running tests")
    args = parser.parse_args()

    started = time.time()
    root = os.path.abspath(".")
    build = os.path.abspath(args.build)
    if not os.path.isfile(args.table):
        print(f"no mutant table at {args.table}")
        return 1
    rows = [row for row in read_table(args.table) if not args.only or row["id"] in args.only]
    waivers = read_reasons(args.waivers)
    known = read_reasons(args.known)
    os.makedirs(build, exist_ok=True)

    applied = {}
    for row in rows:
        applied[row["id"]] = prepare(root, os.path.join(build, row["id"]), row)
    if args.dry_run:
        for row in rows:
            state, note = applied[row["id"]]
            print(f"{row['id']}\t{state}\t{row['file']}:{row['line']}\t{note}")
        return 0

    jobs = Jobs(max(1, args.jobs), load_times(args.times))
    baseline = {}
    tested = {}
    proofs = {}

    # Each test must pass on the unchanged RTL, or its mutants prove nothing
    def run_baseline(test):
        folder = os.path.join(build, "baseline", test)
        prepare(root, folder)
        baseline[test] = verdict(run_test(root, folder, test, args))[0] == "survived"
        print(f"baseline {test}: {'passes' if baseline[test] else 'FAILS'}", flush=True)

    def run_mutant(row):
        if not baseline.get(row["test"]):
            tested[row["id"]] = ("no verdict", f"{row['test']} fails without the mutant")
            return
        folder = os.path.join(build, row["id"])
        tested[row["id"]] = verdict(run_test(root, folder, row["test"], args))

    def run_proof(config):
        proofs[config] = prove(root, build, config, args.proof_timeout)

    # Proofs do not wait for the tests: a row that its test kills must not
    # prove equal either, and the check below catches that
    tests = sorted({row["test"] for row in rows if row["test"] not in ("", "-")})
    for test in tests:
        jobs.add(f"baseline:{test}", lambda test=test: run_baseline(test))
    for row in rows:
        if applied[row["id"]][0] != "applied" or row["test"] in ("", "-"):
            continue
        jobs.add(f"{row['id']}:{row['test']}", lambda row=row: run_mutant(row),
                 after=[f"baseline:{row['test']}"])
        for config in proof_configs(row["id"]):
            jobs.add(f"proof:{config}", lambda config=config: run_proof(config))
    jobs.run()

    counts = {}
    lines = []
    for row in rows:
        ident = row["id"]
        state, note = applied[ident]
        if state != "applied":
            result, reason = "gone", note
        elif row["test"] in ("", "-"):
            result, reason = "no verdict", "no test named"
        else:
            result, reason = tested.get(ident, ("no verdict", "the run broke off"))
            configs = proof_configs(ident)
            outcomes = [proofs.get(config, (False, f"{config} broke off")) for config in configs]
            if result == "killed" and any(done for done, _ in outcomes):
                result = "no verdict"
                reason = "killed by its test but proved equal: " + "; ".join(
                    text for done, text in outcomes if done)
            elif result == "survived" and configs:
                if all(done for done, _ in outcomes):
                    result = "equivalent"
                    reason = "; ".join(text for _, text in outcomes)
                else:
                    reason = "the test passed and " + "; ".join(
                        text for done, text in outcomes if not done)
            if note:
                reason += f"; {note}"
        if result == "survived" and ident in waivers:
            result, reason = "waived", waivers[ident]
        if result == "survived" and ident in known:
            result, reason = "known survivor", known[ident]
        counts[result] = counts.get(result, 0) + 1
        line = f"{ident}\t{result}\t{row['file']}:{row['line']}\t{row['test']}\t{reason}"
        lines.append(line)
        print(line, flush=True)

    with open(os.path.join(build, "results.tsv"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(build, "times.tsv"), "w") as handle:
        for name, seconds in sorted(jobs.seconds.items()):
            handle.write(f"{name}\t{seconds:.0f}\n")
    print(", ".join(f"{count} {result}" for result, count in sorted(counts.items())))
    print(f"{len(rows)} rows in {time.time() - started:.0f} s on {args.jobs} cores")
    # A row whose line the runner cannot find fails the run, so that a moved
    # statement is pointed at again instead of leaving the table unnoticed
    failing = ("survived", "no verdict", "gone")
    return 1 if any(counts.get(result, 0) for result in failing) else 0


if __name__ == "__main__":
    sys.exit(main())
