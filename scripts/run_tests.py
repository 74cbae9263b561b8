#!/usr/bin/env python3
"""Runs every test listed in dv/*/tests.txt in the simulator and Verilator."""

import argparse
import concurrent.futures
import glob
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time

SIMS = ("sim", "verilator")


class Test:
    def __init__(self, name, filelist, top, sims, plusargs, known, source):
        self.name = name
        self.filelist = filelist
        self.top = top
        self.sims = sims
        self.plusargs = plusargs
        self.known = known
        self.source = source


def parse_tests(root, patterns):
    """Test lines of the lists that the space-separated patterns name."""
    tests = []
    errors = []
    paths = sorted({path for pattern in patterns.split()
                    for path in glob.glob(os.path.join(root, pattern))})
    for path in paths:
        rel = os.path.relpath(path, root)
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                text = line.strip()
                known = False
                if not text:
                    continue
                if text.startswith("#known "):
                    known = True
                    text = text[len("#known "):].strip()
                elif text.startswith("#"):
                    continue
                words = text.split()
                where = f"{rel}:{number}"
                if len(words) < 4 or words[3] not in ("both",) + SIMS:
                    errors.append(f"{where}: malformed test line")
                    continue
                sims = SIMS if words[3] == "both" else (words[3],)
                tests.append(Test(words[0], words[1], words[2], sims,
                                  words[4:], known, where))
    return tests, errors


def filelist_sources(root, filelist, seen=None):
    """Source files named by a file list, following nested -f lists."""
    seen = seen if seen is not None else set()
    path = os.path.join(root, filelist)
    if path in seen or not os.path.isfile(path):
        return []
    seen.add(path)
    sources = []
    words = []
    with open(path) as handle:
        for line in handle:
            line = re.sub(r"//.*|#.*", "", line)
            words.extend(line.split())
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F") and index + 1 < len(words):
            sources.extend(filelist_sources(root, words[index + 1], seen))
            index += 2
            continue
        if word.endswith((".sv", ".v", ".svh")) and not word.startswith(("-", "+")):
            sources.append(os.path.join(root, word))
        index += 1
    return sources


def instances(body):
    """(module, instance) pairs of the module instantiations in a module body."""
    found = []
    for match in re.finditer(r"^[ \t]*(\w+)(?=\s*[#\w])", body, re.M):
        module = match.group(1)
        index = match.end()
        while index < len(body) and body[index].isspace():
            index += 1
        if body.startswith("#", index):
            depth = 0
            index = body.find("(", index)
            while 0 <= index < len(body):
                depth += {"(": 1, ")": -1}.get(body[index], 0)
                index += 1
                if depth == 0:
                    break
        name = re.match(r"\s*(\w+)\s*\(", body[index:])
        if name:
            found.append((module, name.group(1)))
    return found


def random_state_scope(root, test):
    """Scope of the random start state: the design under test in the top.

    That is the instance named u_dut or dut, in the top or in a harness
    that the top instantiates, else the first instance of a module from rtl/,
    else the whole testbench."""
    sources = filelist_sources(root, test.filelist)
    design_modules = set()
    bodies = {}
    top_body = None
    module_re = re.compile(r"^\s*module\s+(\w+)", re.M)
    for source in sources:
        try:
            with open(source, errors="replace") as handle:
                text = handle.read()
        except OSError:
            continue
        text = re.sub(r"//[^\n]*|/\*.*?\*/", "", text, flags=re.S)
        for match in module_re.finditer(text):
            if os.path.relpath(source, root).startswith("rtl" + os.sep):
                design_modules.add(match.group(1))
            end = text.find("endmodule", match.end())
            bodies.setdefault(match.group(1), text[match.end():end if end >= 0 else len(text)])
    top_body = bodies.get(test.top)
    if top_body is None:
        return test.top
    pairs = instances(top_body)
    for module, name in pairs:
        if name in ("u_dut", "dut"):
            return f"{test.top}.{name}"
    for module, name in pairs:
        for _, inner in instances(bodies.get(module, "")):
            if inner in ("u_dut", "dut"):
                return f"{test.top}.{name}.{inner}"
    for module, name in pairs:
        if module in design_modules:
            return f"{test.top}.{name}"
    return test.top


# Process groups of the running builds and tests
active_groups = set()
active_lock = threading.Lock()


def stop_all(signum, frame):
    """Ends every running build and test, then the runner.

    Each runs in a session of its own, so a signal to the runner's group
    would not reach them."""
    with active_lock:
        for group in active_groups:
            try:
                os.killpg(group, signal.SIGKILL)
            except ProcessLookupError:
                pass
    os._exit(128 + signum)


def run_command(command, cwd, log_path, timeout, env=None):
    """Runs a shell command into a log. Returns (exit code, timed out, seconds)."""
    start = time.time()
    with open(log_path, "w") as log:
        log.write(f"$ {command}\n")
        log.flush()
        process = subprocess.Popen(command, shell=True, cwd=cwd, stdout=log,
                                   stderr=subprocess.STDOUT,
                                   start_new_session=True, env=env)
        with active_lock:
            active_groups.add(process.pid)
        try:
            code = process.wait(timeout=timeout)
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
            timed_out = True
        finally:
            with active_lock:
                active_groups.discard(process.pid)
    return code, timed_out, time.time() - start


def judge_output(test, log_path, code, error_re):
    """Reason for a failure, or None if the log shows a pass."""
    with open(log_path, errors="replace") as handle:
        lines = handle.read().splitlines()[1:]
    pass_re = re.compile(r"^PASS " + re.escape(test.name) + r"(\s|$)")
    fail_re = re.compile(r"\bFAIL\b|%Error|%Fatal|Assertion failed")
    passed = any(pass_re.match(line) for line in lines)
    for line in lines:
        if fail_re.search(line) or (error_re and error_re.search(line)):
            return f"error in output: {line.strip()[:120]}"
    if code != 0:
        return f"exit code {code}"
    if not passed:
        return f"no 'PASS {test.name}' line"
    return None


class Runner:
    def __init__(self, args):
        self.args = args
        self.root = os.path.abspath(args.root)
        self.build = os.path.abspath(args.build)
        self.error_re = re.compile(os.environ.get("SIM_ERROR_RE", r"^$^"))
        self.refused_word = os.environ.get("SIM_REFUSED_WORD", "")
        self.sim_cmd = os.environ.get("SIM_RUN_CMD", "")
        self.vlt_build_cmd = os.environ.get("VLT_BUILD_CMD", "")
        self.vlt_run_cmd = os.environ.get("VLT_RUN_CMD", "")
        self.build_locks = {}
        self.build_results = {}
        self.lock = threading.Lock()
        self.slots = None
        self.extra_cache = {}

    def fill(self, template, test, **fields):
        values = {
            "filelist": shlex.quote(test.filelist),
            "top": shlex.quote(test.top),
            "seed": str(self.args.seed),
            "plusargs": " ".join(shlex.quote(word) for word in test.plusargs),
            "cover": " ".join(shlex.quote(path) for path in self.extra_sources(test)),
        }
        values.update(fields)
        return template.format(**values)

    def extra_sources(self, test):
        """The extra sources whose bind targets are all modules of the test.

        A bind into a module that the build lacks is refused by Verilator when
        its connections name struct fields, so such a file is left out."""
        key = test.filelist
        with self.lock:
            if key not in self.extra_cache:
                modules = set()
                for source in filelist_sources(self.root, test.filelist):
                    try:
                        with open(source, errors="replace") as handle:
                            modules.update(re.findall(r"^\s*module\s+(\w+)", handle.read(), re.M))
                    except OSError:
                        continue
                chosen = []
                for path in self.args.extra_source:
                    with open(os.path.join(self.root, path), errors="replace") as handle:
                        targets = set(re.findall(r"^\s*bind\s+(\w+)", handle.read(), re.M))
                    if targets <= modules:
                        chosen.append(path)
                self.extra_cache[key] = chosen
            return self.extra_cache[key]

    def run_sim(self, test, folder):
        if not self.sim_cmd:
            return "build", "no simulator command given"
        status = os.path.join(folder, "sim.status")
        if os.path.exists(status):
            os.remove(status)
        command = self.fill(self.sim_cmd, test,
                            scope=shlex.quote(random_state_scope(self.root, test)),
                            status=shlex.quote(status))
        log = os.path.join(folder, "sim.log")
        code, timed_out, _ = run_command(command, self.root, log, self.args.timeout)
        if timed_out:
            return "timeout", f"wall-clock time-out after {self.args.timeout} s"
        first = ""
        if os.path.exists(status):
            with open(status) as handle:
                words = handle.read().split()
                first = words[0] if words else ""
        if not first or (self.refused_word and first == self.refused_word):
            return "build", "compile error (see log)"
        if code is not None and code < 0:
            return "crash", f"killed by signal {-code}"
        reason = judge_output(test, log, code, self.error_re)
        return ("check", reason) if reason else ("pass", "")

    def verilator_build(self, test):
        key = (test.filelist, test.top)
        with self.lock:
            lock = self.build_locks.setdefault(key, threading.Lock())
        with lock:
            if key in self.build_results:
                return self.build_results[key]
            tag = re.sub(r"[^A-Za-z0-9_.]", "_", f"{test.top}__{test.filelist}")
            folder = os.path.join(self.build, "verilator", tag)
            os.makedirs(folder, exist_ok=True)
            command = self.fill(self.vlt_build_cmd, test, mdir=shlex.quote(folder))
            log = os.path.join(folder, "build.log")
            env = dict(os.environ, MAKEFLAGS=self.slots.makeflags) if self.slots else None
            code, timed_out, _ = run_command(command, self.root, log,
                                             self.args.build_timeout, env)
            if timed_out:
                result = (folder, "timeout", "Verilator build time-out")
            elif code != 0:
                result = (folder, "build", f"Verilator build failed, see {log}")
            else:
                result = (folder, "pass", "")
            self.build_results[key] = result
            return result

    def run_verilator(self, test, folder):
        if not self.vlt_build_cmd or not self.vlt_run_cmd:
            return "build", "no Verilator command given"
        model, kind, reason = self.verilator_build(test)
        if kind != "pass":
            return kind, reason
        coverage = os.path.join(folder, "verilator.dat")
        if os.path.exists(coverage):
            os.remove(coverage)
        command = self.fill(self.vlt_run_cmd, test, mdir=shlex.quote(model),
                            coverage=shlex.quote(coverage))
        log = os.path.join(folder, "verilator.log")
        code, timed_out, _ = run_command(command, self.root, log, self.args.timeout)
        if timed_out:
            return "timeout", f"wall-clock time-out after {self.args.timeout} s"
        if code is not None and code < 0:
            return "crash", f"killed by signal {-code}"
        reason = judge_output(test, log, code, None)
        return ("check", reason) if reason else ("pass", "")

    def run_one(self, test, sim):
        folder = os.path.join(self.build, test.name)
        os.makedirs(folder, exist_ok=True)
        start = time.time()
        if not os.path.isfile(os.path.join(self.root, test.filelist)):
            kind, reason = "build", f"missing file list {test.filelist}"
        elif sim == "sim":
            kind, reason = self.run_sim(test, folder)
        else:
            kind, reason = self.run_verilator(test, folder)
        return test, sim, kind, reason, time.time() - start


class Slots:
    """Job slots in a jobserver FIFO, shared with the make runs of the builds.

    A test or build holds one slot while it runs, and the make of a Verilator
    build takes more from the same FIFO for its compile jobs, so that builds
    and runs together never use more than the given number of cores. Under a
    make that runs jobs in parallel, the runner joins that make's jobserver
    instead of making its own, so that it shares the cores with the other
    targets of the same make. Its first slot is then the one that make gave
    the recipe, which is never written to the FIFO."""

    IMPLICIT = b""

    def __init__(self, count, folder):
        outer = re.findall(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        self.own = not (outer and os.path.exists(outer[-1]))
        if self.own:
            self.path = os.path.join(folder, "jobserver.fifo")
            if os.path.exists(self.path):
                os.remove(self.path)
            os.mkfifo(self.path)
        else:
            self.path = outer[-1]
        self.fd = os.open(self.path, os.O_RDWR | os.O_NONBLOCK)
        if self.own:
            os.write(self.fd, b"+" * count)
        self.implicit_free = not self.own
        self.makeflags = f"-j{count} --jobserver-auth=fifo:{self.path}"

    def take(self):
        if self.implicit_free:
            self.implicit_free = False
            return self.IMPLICIT
        try:
            return os.read(self.fd, 1) or None
        except BlockingIOError:
            return None

    def give(self, token):
        if token == self.IMPLICIT:
            self.implicit_free = True
        else:
            os.write(self.fd, token)

    def close(self):
        os.close(self.fd)
        if self.own:
            os.remove(self.path)


def build_name(key):
    return f"{key[1]}:{key[0]}"


def timed(function, *args):
    """Seconds that a call took."""
    start = time.time()
    function(*args)
    return time.time() - start


def load_times(path):
    """Seconds of each build and test in the previous run, by (kind, name, sim)."""
    times = {}
    try:
        with open(path) as handle:
            for line in handle:
                words = line.rstrip("\n").split("\t")
                if len(words) == 4:
                    times[tuple(words[:3])] = float(words[3])
    except (OSError, ValueError):
        return {}
    return times


def save_times(path, times):
    with open(path, "w") as handle:
        for key in sorted(times):
            handle.write("\t".join(key) + f"\t{times[key]:.1f}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--tests", default="dv/*/tests.txt")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--build-timeout", type=int, default=900)
    parser.add_argument("--only", action="append", default=[],
                        help="run only these tests")
    parser.add_argument("--sims", default="both", choices=("both",) + SIMS)
    parser.add_argument("--results", help="write a tab-separated result table")
    parser.add_argument("--extra-source", action="append", default=[],
                        help="source compiled into every test, such as a bind file")
    parser.add_argument("--times", help="times of an earlier run, for the order of jobs")
    args = parser.parse_args()
    for number in (signal.SIGTERM, signal.SIGINT, signal.SIGHUP):
        signal.signal(number, stop_all)

    runner = Runner(args)
    tests, errors = parse_tests(runner.root, args.tests)
    if args.only:
        for name in sorted(set(args.only) - {test.name for test in tests}):
            errors.append(f"test {name} is not listed")
        tests = [test for test in tests if test.name in args.only]
    # A name may appear on two lines, in CI's list and the regression's, when
    # each line runs it in other simulators
    runs_named = [(test.name, sim) for test in tests for sim in test.sims]
    for name, sim in sorted({run for run in runs_named if runs_named.count(run) > 1}):
        errors.append(f"test {name} is listed twice for {sim}")

    # Each Verilator model is built once, and the tests that use it start when
    # it is ready. A free slot takes the job that heads the longest chain of
    # work: a build counts with its longest test. Times come from the previous
    # run in the same folder, else from the --times table.
    times_path = os.path.join(runner.build, "times.tsv")
    old_times = load_times(times_path)
    history = load_times(args.times) if args.times else {}
    history.update(old_times)
    builds = {}
    runs = []
    for test in tests:
        for sim in SIMS:
            if sim in test.sims and args.sims in ("both", sim):
                runs.append((test, sim))
                if sim == "verilator" and os.path.isfile(os.path.join(runner.root, test.filelist)):
                    builds.setdefault((test.filelist, test.top), test)

    # Without a time, a build is guessed from the size of its sources, so that
    # the full-design models start first
    source_bytes = {}
    for key in builds:
        paths = set(filelist_sources(runner.root, key[0]))
        source_bytes[build_name(key)] = sum(os.path.getsize(path) for path in paths
                                            if os.path.isfile(path))

    def expected(kind, name, sim):
        if kind == "build":
            return history.get((kind, name, sim), 60.0 + source_bytes.get(name, 0) / 2000.0)
        return history.get((kind, name, sim), 60.0)

    ready = [("build", key, test) for key, test in builds.items()]
    waiting = {key: [] for key in builds}
    for test, sim in runs:
        key = (test.filelist, test.top)
        if sim == "verilator" and key in waiting:
            waiting[key].append(("run", test, sim))
        else:
            ready.append(("run", test, sim))

    def priority(job):
        if job[0] == "build":
            longest = max((expected("run", run[1].name, run[2]) for run in waiting[job[1]]),
                          default=0.0)
            return expected("build", build_name(job[1]), "verilator") + longest
        return expected("run", job[1].name, job[2])

    passed = failed = 0
    known = []
    rows = []
    new_times = {}
    for error in errors:
        print(f"FAIL  {error}")
        failed += 1
    os.makedirs(runner.build, exist_ok=True)
    workers = max(args.jobs, 1)
    runner.slots = Slots(workers, runner.build)
    try:
        with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
            active = {}
            while ready or active:
                ready.sort(key=priority, reverse=True)
                while ready and len(active) < workers:
                    token = runner.slots.take()
                    if token is None and not active and runner.slots.own:
                        # A build killed at its time-out can take its slots along
                        token = b"+"
                    if token is None:
                        break
                    job = ready.pop(0)
                    if job[0] == "build":
                        future = pool.submit(timed, runner.verilator_build, job[2])
                    else:
                        future = pool.submit(runner.run_one, job[1], job[2])
                    active[future] = (job, token)
                # A build's compile jobs hold slots too, so poll for their return
                done, _ = concurrent.futures.wait(active, timeout=1.0,
                                                  return_when=concurrent.futures.FIRST_COMPLETED)
                for future in done:
                    job, token = active.pop(future)
                    runner.slots.give(token)
                    if job[0] == "build":
                        new_times[("build", build_name(job[1]), "verilator")] = future.result()
                        save_times(times_path, {**old_times, **new_times})
                        ready.extend(waiting.pop(job[1]))
                        continue
                    test, sim, kind, reason, seconds = future.result()
                    new_times[("run", test.name, sim)] = seconds
                    # Saved after every job, so that a stopped run still
                    # leaves its times for the next
                    save_times(times_path, {**old_times, **new_times})
                    rows.append((test.name, sim, kind, reason))
                    verdict = "PASS" if kind == "pass" else "FAIL"
                    if test.known:
                        known.append(f"{test.name} ({sim}, {'passes' if kind == 'pass' else 'fails'})")
                        verdict = "KNOWN"
                    elif kind == "pass":
                        passed += 1
                    else:
                        failed += 1
                    detail = f"  {reason}" if reason else ""
                    print(f"{verdict:5} {sim:9} {test.name:32} {seconds:7.1f} s{detail}",
                          flush=True)
    finally:
        runner.slots.close()

    if args.results:
        with open(args.results, "w") as handle:
            for row in sorted(rows):
                handle.write("\t".join(row) + "\n")
    if known:
        print("known issues: " + ", ".join(sorted(known)))
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
