#!/usr/bin/env python3
# Testbench runner

import argparse
import json
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
import zlib
from pathlib import Path

SKIP_FOLDERS = {"cases", "fixtures"}
FAIL_PATTERN = re.compile(r"TEST FAILED|%Error|%Fatal")
TAIL_LINES = 30
BUILD_TOKENS = 4


class Run:
    def __init__(self, test, name, plusargs, xfail):
        self.test = test
        self.name = name
        self.plusargs = plusargs
        self.xfail = xfail
        self.status = "pending"
        self.reason = ""
        self.seconds = 0.0
        self.log = None

    @property
    def label(self):
        return f"{self.test.name}/{self.name}"


class Test:
    def __init__(self, name, folder):
        self.name = name
        self.folder = folder
        self.runs = []
        self.error = ""


# CPU slots, granted first come, first served
class Tokens:

    def __init__(self, count):
        self.free = count
        self.queue = []
        self.cond = threading.Condition()

    def acquire(self, count):
        ticket = object()
        with self.cond:
            self.queue.append((ticket, count))
            while self.queue[0][0] is not ticket or self.free < count:
                self.cond.wait()
            self.queue.pop(0)
            self.free -= count
            self.cond.notify_all()

    def release(self, count):
        with self.cond:
            self.free += count
            self.cond.notify_all()


class Runner:
    def __init__(self, args):
        self.root = Path(args.root).resolve()
        self.jobs = max(1, args.jobs)
        self.timeout = args.timeout
        self.build_timeout = args.build_timeout
        self.tokens = Tokens(self.jobs)
        self.print_lock = threading.Lock()
        self.start = time.monotonic()
        self.active = set()

    def say(self, text):
        with self.print_lock:
            print(f"[{time.monotonic() - self.start:7.1f}s] {text}", flush=True)

    def execute(self, command, cwd, log, timeout, env=None):
        with open(log, "a") as handle:
            handle.write("$ " + shlex.join(str(part) for part in command) + "\n")
            handle.flush()
            process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, env=env, start_new_session=True)
            self.active.add(process.pid)
            try:
                return process.wait(timeout=max(1.0, timeout)), False
            except subprocess.TimeoutExpired:
                # Kill the whole group, because gen.py or make may have children
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                handle.write(f"\nwall-clock time-out after {timeout:.0f} s\n")
                return None, True
            finally:
                self.active.discard(process.pid)

    def interrupt(self, number, frame):
        for pid in list(self.active):
            try:
                os.killpg(pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
        print(f"\ninterrupted by signal {number}", flush=True)
        os._exit(1)

    def build(self, test):
        obj = self.root / "build" / "tests" / test.name / "obj"
        obj.mkdir(parents=True, exist_ok=True)
        log = obj.parent / "build.log"
        log.write_text("")
        threads = min(self.jobs, BUILD_TOKENS)
        command = [
            "verilator", "--binary", "--timing", "--assert",
            "--x-assign", "unique", "--x-initial", "unique",
            "-Wno-fatal", "-Wno-lint", "-Wno-style", "-O2",
            "--top-module", f"tb_{test.name}",
            "+incdir+rtl/include", f"+incdir+dv/tests/{test.name}", "+incdir+dv/bfm",
            "-f", f"dv/tests/{test.name}/test.f",
            "-Mdir", str(obj), "-j", str(threads),
        ]
        self.tokens.acquire(threads)
        self.say(f"build {test.name} started")
        began = time.monotonic()
        try:
            rc, timed_out = self.execute(command, self.root, log, self.build_timeout)
        finally:
            self.tokens.release(threads)
        seconds = time.monotonic() - began
        binary = obj / f"Vtb_{test.name}"
        if rc == 0 and binary.exists():
            self.say(f"build {test.name} done ({seconds:.1f} s)")
            return binary
        test.error = "build time-out" if timed_out else "build failed"
        self.say(f"build {test.name} FAILED ({seconds:.1f} s), log {log}")
        self.print_tail(log)
        return None

    def simulate(self, run, binary):
        folder = self.root / "build" / "tests" / run.test.name / run.name
        folder.mkdir(parents=True, exist_ok=True)
        run.log = folder / "sim.log"
        run.log.write_text("")
        seed = verilator_seed(run)
        env = dict(os.environ)
        env["PYTHONPATH"] = os.pathsep.join(filter(None, [str(self.root / "dv" / "model"),
                                                          env.get("PYTHONPATH")]))
        self.tokens.acquire(1)
        self.say(f"run {run.label} started (seed {seed})")
        began = time.monotonic()
        timed_out = False
        rc = 0
        try:
            generator = run.test.folder / "gen.py"
            if generator.exists():
                rc, timed_out = self.execute(
                    [sys.executable, f"dv/tests/{run.test.name}/gen.py", str(folder), *run.plusargs],
                    self.root, run.log, self.timeout, env)
            if rc == 0 and not timed_out:
                remaining = self.timeout - (time.monotonic() - began)
                rc, timed_out = self.execute(
                    [str(binary), *run.plusargs, "+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
                    folder, run.log, remaining, env)
        finally:
            self.tokens.release(1)
        run.seconds = time.monotonic() - began
        passed, run.reason = judge(run.log, rc, timed_out)
        if run.xfail:
            run.status = "xpass" if passed else "xfail"
        elif timed_out:
            run.status = "timeout"
        else:
            run.status = "passed" if passed else "failed"
        word = {"passed": "PASS", "failed": "FAIL", "timeout": "FAIL", "xfail": "XFAIL",
                "xpass": "XPASS"}[run.status]
        detail = f", {run.reason}" if run.reason and run.status != "passed" else ""
        self.say(f"{word} {run.label} ({run.seconds:.1f} s{detail})")

    def print_tail(self, log):
        lines = Path(log).read_text(errors="replace").splitlines()
        with self.print_lock:
            print(f"---- last {min(len(lines), TAIL_LINES)} lines of {log}")
            for line in lines[-TAIL_LINES:]:
                print("    " + line)
            print("----", flush=True)

    def test_thread(self, test):
        binary = self.build(test)
        if binary is None:
            for run in test.runs:
                run.status = "build-error"
                run.reason = test.error
            return
        threads = [threading.Thread(target=self.simulate, args=(run, binary)) for run in test.runs]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()


# Use +seed= from the run line, else a CRC of the run name. Seed 0 is avoided because
# Verilator then picks a random seed.
def verilator_seed(run):
    for arg in run.plusargs:
        match = re.fullmatch(r"\+seed=(\d+)", arg)
        if match:
            return int(match.group(1)) % 2147483647 or 1
    return zlib.crc32(run.name.encode()) % 2147483647 or 1


def judge(log, rc, timed_out):
    if timed_out:
        return False, "wall-clock time-out"
    if rc != 0:
        return False, f"exit status {rc}"
    text = Path(log).read_text(errors="replace")
    lines = text.splitlines()
    bad = [line for line in lines if FAIL_PATTERN.search(line)]
    if bad:
        return False, bad[0].strip()[:120]
    if not any(line.startswith("TEST PASSED") for line in lines):
        return False, "no TEST PASSED line"
    return True, ""


def parse_runs(test):
    runs_file = test.folder / "runs"
    if not runs_file.exists():
        test.error = "no runs file"
        return
    seen = set()
    for number, raw in enumerate(runs_file.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        xfail = line.startswith("xfail:")
        if xfail:
            line = line[len("xfail:"):].strip()
        fields = line.split()
        if not fields or not re.fullmatch(r"[A-Za-z0-9_.-]+", fields[0]) or fields[0] in seen:
            test.error = f"runs line {number} unreadable or repeated: {raw!r}"
            test.runs = []
            return
        seen.add(fields[0])
        test.runs.append(Run(test, fields[0], fields[1:], xfail))
    if not test.runs:
        test.error = "runs file lists no run"


def discover(root, only, run_names):
    tests_root = root / "dv" / "tests"
    folders = sorted(path for path in tests_root.iterdir()
                     if path.is_dir() and path.name not in SKIP_FOLDERS and (path / "test.f").exists()) \
        if tests_root.is_dir() else []
    tests = [Test(path.name, path) for path in folders]
    problems = []
    if only:
        names = {test.name for test in tests}
        problems += [f"no test folder with a test.f named {name}" for name in sorted(only - names)]
        tests = [test for test in tests if test.name in only]
    for test in tests:
        parse_runs(test)
        if run_names:
            test.runs = [run for run in test.runs if run.name in run_names]
    if run_names:
        tests = [test for test in tests if test.runs or test.error]
        found = {run.name for test in tests for run in test.runs}
        problems += [f"no run named {name} in the selected tests" for name in sorted(run_names - found)]
    return tests, problems


def split_names(values):
    return {name for value in values or [] for name in re.split(r"[,\s]+", value) if name}


def main():
    parser = argparse.ArgumentParser(description="Build and run the testbenches under dv/tests.")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1, help="CPU slots (default: nproc)")
    parser.add_argument("--only", action="append", help="test folder name (repeatable, comma-separated)")
    parser.add_argument("--run", action="append", help="run name within the selected tests (repeatable)")
    parser.add_argument("--timeout", type=float, default=900.0, help="wall-clock limit per run in seconds")
    parser.add_argument("--build-timeout", type=float, default=1800.0, help="wall-clock limit per build")
    parser.add_argument("--root", default=str(Path(__file__).resolve().parents[1]), help="repository root")
    parser.add_argument("--summary", help="write the outcome of every run to this JSON file")
    args = parser.parse_args()

    runner = Runner(args)
    signal.signal(signal.SIGTERM, runner.interrupt)
    signal.signal(signal.SIGINT, runner.interrupt)
    tests, problems = discover(runner.root, split_names(args.only), split_names(args.run))
    for problem in problems:
        print(f"error: {problem}", flush=True)

    # Tests without a usable runs file count as one failure each
    broken = [test for test in tests if test.error]
    for test in broken:
        print(f"error: {test.name}: {test.error}", flush=True)
    tests = [test for test in tests if not test.error]
    total = sum(len(test.runs) for test in tests)
    runner.say(f"{len(tests)} tests, {total} runs, {runner.jobs} jobs, root {runner.root}")

    threads = [threading.Thread(target=runner.test_thread, args=(test,)) for test in tests]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()

    # Report failures with the tail of their logs
    runs = [run for test in tests for run in test.runs]
    for run in runs:
        if run.status in ("failed", "timeout", "xpass"):
            print(f"\n{run.status.upper()} {run.label}: {run.reason or 'unexpected pass of a known failing run'}")
            runner.print_tail(run.log)

    if args.summary:
        records = [{"test": run.test.name, "run": run.name, "status": run.status, "reason": run.reason,
                    "seconds": round(run.seconds, 1), "log": str(run.log) if run.log else None}
                   for run in runs]
        records += [{"test": test.name, "run": None, "status": "error", "reason": test.error,
                     "seconds": 0, "log": None} for test in broken]
        Path(args.summary).write_text(json.dumps(records, indent=1) + "\n")

    passed = sum(run.status == "passed" for run in runs)
    known = sum(run.status == "xfail" for run in runs)
    failed = len(runs) - passed - known + len(broken) + len(problems)
    print()
    for run in runs:
        if run.status not in ("passed", "xfail"):
            print(f"  {run.status:12} {run.label}")
    for test in broken:
        print(f"  {'error':12} {test.name}: {test.error}")
    if not runs:
        print("no test ran")
    print(f"known failing: {known}")
    print(f"{passed} passed, {failed} failed", flush=True)
    return 0 if failed == 0 and runs else 1


if __name__ == "__main__":
    sys.exit(main())
