#!/usr/bin/env python3
# Testbench runner

import argparse
import filecmp
import json
import os
import re
import shlex
import shutil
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
RUN_PRIORITY = 1000

# C++ optimization of the model code. A unit testbench compiles unoptimized when its build outweighs its runs.
# The testbenches whose runs take two to five times longer at -O0 than at -O1, by more CPU time than the
# optimized build adds, compile their design code with optimization
UNIT_OPT = "-O0"
FAST_OPT = "-O1"
FAST_BUILDS = {"ime", "rec", "rec_syntax", "refc", "stream", "top", "top_stream", "xfm"}


class Run:
    def __init__(self, test, name, plusargs, xfail):
        self.test = test
        self.name = name
        self.plusargs = plusargs
        self.xfail = xfail
        self.status = "pending"
        self.reason = ""
        self.seconds = 0.0
        self.cpu = 0.0
        self.log = None
        self.rank = 0

    @property
    def label(self):
        return f"{self.test.name}/{self.name}"


class Test:
    def __init__(self, name, folder, build):
        self.name = name
        self.folder = folder
        self.build = build
        self.runs = []
        self.error = ""


# One testbench binary, which several tests may share. A test folder with a file named "build" runs on
# the testbench of the folder named in it, and tells the testbench which test to run by +test=<folder>.
class Build:
    def __init__(self, name, folder):
        self.name = name
        self.folder = folder
        self.tests = []
        self.error = ""
        self.rank = 0
        self.cpu = 0.0


# CPU slots, granted by priority (lower first), then first come, first served
class Tokens:

    def __init__(self, count):
        self.free = count
        self.queue = []
        self.arrivals = 0
        self.cond = threading.Condition()

    def acquire(self, count, priority=0):
        with self.cond:
            ticket = (priority, self.arrivals)
            self.arrivals += 1
            self.queue.append(ticket)
            self.queue.sort()
            while self.queue[0] != ticket or self.free < count:
                self.cond.wait()
            self.queue.pop(0)
            self.free -= count
            self.cond.notify_all()

    def release(self, count):
        with self.cond:
            self.free += count
            self.cond.notify_all()


class Runner:
    def __init__(self, args, tokens=None, out=None, active=None):
        self.root = Path(args.root).resolve()
        self.jobs = max(1, args.jobs)
        self.timeout = args.timeout
        self.build_timeout = args.build_timeout
        self.opt = args.opt
        self.fast_opt = args.fast_opt
        self.build_only = args.build_only
        self.reuse = Path(args.reuse).resolve() if args.reuse else None
        self.version = verilator_version()
        self.runtime_lock = threading.Lock()
        self.tokens = tokens or Tokens(self.jobs)
        self.out = out or sys.stdout
        self.print_lock = threading.Lock()
        self.start = time.monotonic()
        self.active = set() if active is None else active
        self.priority = None

    def say(self, text):
        with self.print_lock:
            print(f"[{time.monotonic() - self.start:7.1f}s] {text}", file=self.out, flush=True)

    # One priority for every step when a caller orders whole jobs, as the mutant runner does
    def rank_of(self, own):
        return own if self.priority is None else self.priority

    def execute(self, command, cwd, log, timeout, env=None):
        with open(log, "a") as handle:
            handle.write("$ " + shlex.join(str(part) for part in command) + "\n")
            handle.flush()
            process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, env=env, start_new_session=True)
            self.active.add(process.pid)
            expired = threading.Event()

            # Kill the whole group at the time-out, because gen.py or make may have children
            def expire():
                expired.set()
                try:
                    os.killpg(process.pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass

            timer = threading.Timer(max(1.0, timeout), expire)
            timer.start()
            try:
                # Reap the child here to read the CPU time of it and its waited-for children
                _, status, usage = os.wait4(process.pid, 0)
                process.returncode = os.waitstatus_to_exitcode(status)
            finally:
                timer.cancel()
                self.active.discard(process.pid)
            cpu = usage.ru_utime + usage.ru_stime
            if expired.is_set():
                handle.write(f"\nwall-clock time-out after {timeout:.0f} s\n")
                return None, True, cpu
            return process.returncode, False, cpu

    def interrupt(self, number, frame):
        for pid in list(self.active):
            try:
                os.killpg(pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
        print(f"\ninterrupted by signal {number}", flush=True)
        os._exit(1)

    def build(self, bench):
        folder = self.root / "build" / "tests" / bench.name
        obj = folder / "obj"
        stage = folder / "verilated"
        folder.mkdir(parents=True, exist_ok=True)
        log = folder / "build.log"
        log.write_text("")
        threads = min(self.jobs, BUILD_TOKENS)
        common = [
            "--cc", "--exe", "--main", "--timing", "--assert",
            "--x-assign", "unique", "--x-initial", "unique",
            "-Wno-fatal", "-Wno-lint", "-Wno-style", "-O2",
        ]
        options = [
            *common,
            "--top-module", f"tb_{bench.name}",
            "+incdir+rtl/include", f"+incdir+dv/tests/{bench.name}", "+incdir+dv/bfm",
            "-f", f"dv/tests/{bench.name}/test.f",
            "--output-groups", str(BUILD_TOKENS),
        ]
        # The stamp holds the level, and the makefile, written after verilation, which files take it
        level = self.fast_opt if bench.name in FAST_BUILDS else self.opt
        stamp = "\n".join([self.version, *options, f"OPT_FAST = {level}"])
        runtime_stamp = "\n".join([self.version, *common]) + "\n"

        # Verilate on one CPU slot, since Verilator runs mostly on one thread, then compile on several
        self.tokens.acquire(1, self.rank_of(1 + bench.rank))
        self.say(f"build {bench.name} started")
        began = time.monotonic()
        try:
            if stage.exists():
                shutil.rmtree(stage)
            rc, timed_out, cpu = self.execute(["verilator", *options, "-Mdir", str(stage)],
                                              self.root, log, self.build_timeout)
            bench.cpu += cpu
        finally:
            self.tokens.release(1)
        if rc == 0:
            reused = self.prepare_objects(bench, obj, stage, stamp)
            with open(log, "a") as handle:
                handle.write(f"{reused} generated files unchanged, their objects kept\n")
            shutil.rmtree(stage)
            self.say(f"build {bench.name} verilated ({time.monotonic() - began:.1f} s, {reused} files unchanged)")
            self.share_runtime(obj, runtime_stamp, False)
            (obj / "build.mk").write_text(build_makefile(bench.name, obj, level))
            self.tokens.acquire(threads, self.rank_of(1 + bench.rank))
            try:
                remaining = self.build_timeout - (time.monotonic() - began)
                rc, timed_out, cpu = self.execute(["make", "-C", str(obj), "-f", "build.mk", "-j", str(threads)],
                                                  self.root, log, remaining)
                bench.cpu += cpu
            finally:
                self.tokens.release(threads)
            if rc == 0:
                self.share_runtime(obj, runtime_stamp, True)
        seconds = time.monotonic() - began
        binary = obj / f"Vtb_{bench.name}"
        if rc == 0 and binary.exists():
            self.say(f"build {bench.name} done ({seconds:.1f} s, {bench.cpu:.0f} CPU-s)")
            return binary
        bench.error = "build time-out" if timed_out else "build failed"
        self.say(f"build {bench.name} FAILED ({seconds:.1f} s), log {log}")
        self.print_tail(log)
        return None

    # Keep the objects of generated files that did not change, so that make compiles only the others.
    # A folder built with other options is dropped. A new folder starts from the same test's objects
    # under --reuse, which is how a mutant avoids recompiling the whole testbench.
    def prepare_objects(self, bench, obj, stage, stamp):
        stamp_file = obj / "build.stamp"
        if obj.exists() and (not stamp_file.exists() or stamp_file.read_text() != stamp):
            shutil.rmtree(obj)
        if not obj.exists():
            seed = self.reuse / "build" / "tests" / bench.name / "obj" if self.reuse else None
            if seed and (seed / "build.stamp").exists() and (seed / "build.stamp").read_text() == stamp:
                shutil.copytree(seed, obj, symlinks=True)
            else:
                obj.mkdir(parents=True)
        stamp_file.write_text(stamp)

        # Copy only what changed, with a new time, so that make sees it as newer than its object
        reused = 0
        for source in sorted(stage.iterdir()):
            target = obj / source.name
            if source.is_file() and target.is_file() and filecmp.cmp(source, target, shallow=False):
                reused += 1
                continue
            if target.is_dir():
                shutil.rmtree(target)
            if source.is_dir():
                shutil.copytree(source, target)
            else:
                shutil.copyfile(source, target)
        return reused

    # Compile Verilator's runtime library once for all tests. Its objects depend only on the common options
    # and take OPT_GLOBAL, never OPT_FAST, so every build shares them
    def share_runtime(self, obj, stamp, publish):
        shared = self.root / "build" / "tests" / "runtime"
        with self.runtime_lock:
            if publish:
                if not (shared / "build.stamp").is_file() or (shared / "build.stamp").read_text() != stamp:
                    if shared.exists():
                        shutil.rmtree(shared)
                    shared.mkdir(parents=True)
                    (shared / "build.stamp").write_text(stamp)
                for path in obj.glob("verilated*.[od]"):
                    if not (shared / path.name).exists():
                        shutil.copy2(path, shared / path.name)
            else:
                if (shared / "build.stamp").is_file() and (shared / "build.stamp").read_text() == stamp:
                    for path in shared.glob("verilated*.[od]"):
                        if not (obj / path.name).exists():
                            shutil.copy2(path, obj / path.name)

                # Make the runtime objects newer than the model's makefile, on which make has them
                # depend although only the options matter, and those are in the stamp
                for path in obj.glob("verilated*.o"):
                    os.utime(path)

    def simulate(self, run, binary):
        folder = self.root / "build" / "tests" / run.test.name / run.name
        folder.mkdir(parents=True, exist_ok=True)
        run.log = folder / "sim.log"
        run.log.write_text("")
        seed = verilator_seed(run)
        env = dict(os.environ)
        env["PYTHONPATH"] = os.pathsep.join(filter(None, [str(self.root / "dv" / "model"),
                                                          env.get("PYTHONPATH")]))
        self.tokens.acquire(1, self.rank_of(RUN_PRIORITY + run.rank))
        self.say(f"run {run.label} started (seed {seed})")
        began = time.monotonic()
        timed_out = False
        rc = 0
        try:
            generator = run.test.folder / "gen.py"
            plusargs = list(run.plusargs)
            if run.test.build.name != run.test.name:
                plusargs.append(f"+test={run.test.name}")
            if generator.exists():
                rc, timed_out, cpu = self.execute(
                    [sys.executable, f"dv/tests/{run.test.name}/gen.py", str(folder), *run.plusargs],
                    self.root, run.log, self.timeout, env)
                run.cpu += cpu
            if rc == 0 and not timed_out:
                remaining = self.timeout - (time.monotonic() - began)
                rc, timed_out, cpu = self.execute(
                    [str(binary), *plusargs, "+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
                    folder, run.log, remaining, env)
                run.cpu += cpu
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
        self.say(f"{word} {run.label} ({run.seconds:.1f} s, {run.cpu:.1f} CPU-s{detail})")

    def print_tail(self, log):
        lines = Path(log).read_text(errors="replace").splitlines()
        with self.print_lock:
            print(f"---- last {min(len(lines), TAIL_LINES)} lines of {log}", file=self.out)
            for line in lines[-TAIL_LINES:]:
                print("    " + line, file=self.out)
            print("----", file=self.out, flush=True)

    def build_thread(self, build):
        binary = self.build(build)
        runs = [run for test in build.tests for run in test.runs]
        if binary is None:
            for run in runs:
                run.status = "build-error"
                run.reason = build.error
            return
        if self.build_only:
            return
        threads = [threading.Thread(target=self.simulate, args=(run, binary)) for run in runs]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()


# Makefile that compiles the fast code at the build's level. The test programs are coroutines, which take many
# minutes to optimize and little time to run, so a generated file of its own that holds one compiles as the
# slow code does, unoptimized and with the slow precompiled header, which matches those flags. The files
# that hold only the design's logic keep the level. A file's level follows from its own text, so an object kept
# from an unchanged file was compiled at the level it would get again
def build_makefile(name, obj, level):
    classes = (obj / f"Vtb_{name}_classes.mk").read_text()
    fast = re.search(r"VM_CLASSES_FAST \+= \\\n((?:  \S+ \\\n)*)", classes)
    names = fast.group(1).split() if fast else []
    slow = sorted(f"{base}.o" for base in names if base != "\\" and "_vm_classes_" not in base
                  and (obj / f"{base}.cpp").is_file() and "co_await" in (obj / f"{base}.cpp").read_text())
    text = f"include Vtb_{name}.mk\nOPT_FAST = {level}\n"
    if slow:
        text += (f"COROUTINE_OBJS = {' '.join(slow)}\n"
                 "$(COROUTINE_OBJS): OPT_FAST = $(OPT_SLOW)\n"
                 "$(COROUTINE_OBJS): VK_PCH_I_FAST = $(VK_PCH_I_SLOW)\n"
                 "$(COROUTINE_OBJS): $(VK_PCH_H).slow.gch\n")
    return text


def verilator_version():
    result = subprocess.run(["verilator", "--version"], capture_output=True, text=True)
    return result.stdout.strip() or "verilator version unknown"


# Use +seed= from the run line, else a CRC of the run name. Seed 0 is avoided because
# Verilator then picks a random seed.
def verilator_seed(run):
    for arg in run.plusargs:
        match = re.fullmatch(r"\+seed=(\d+)", arg)
        if match:
            return int(match.group(1)) % 2147483647 or 1
    return zlib.crc32(run.name.encode()) % 2147483647 or 1


# Bytes of source behind a file list, as an estimate of its build time
def source_size(root, file_list, depth=0):
    total = 0
    if depth > 8 or not file_list.is_file():
        return total
    words = file_list.read_text().split()
    for index, word in enumerate(words):
        if word == "-f" and index + 1 < len(words):
            total += source_size(root, root / words[index + 1], depth + 1)
        elif not word.startswith(("-", "+")) and (index == 0 or words[index - 1] != "-f"):
            path = root / word
            total += path.stat().st_size if path.is_file() else 0
    return total


# Seconds of each run in the summary of the last make test, when there is one
def previous_seconds(path):
    try:
        records = json.loads(path.read_text())
        return {f"{record['test']}/{record['run']}": float(record["seconds"]) for record in records if record["run"]}
    except (OSError, ValueError, KeyError, TypeError):
        return {}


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


def parse_runs(test, long):
    runs_file = test.folder / ("long_runs" if long else "runs")
    if not runs_file.exists():
        test.error = "" if long else "no runs file"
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
    if not test.runs and not long:
        test.error = "runs file lists no run"


# The folder whose testbench a test folder runs on: its own, or the one its build file names
def build_name(folder):
    link = folder / "build"
    return link.read_text().strip() if link.is_file() else folder.name


def discover(root, only, run_names, long):
    tests_root = root / "dv" / "tests"
    folders = sorted(path for path in tests_root.iterdir()
                     if path.is_dir() and path.name not in SKIP_FOLDERS
                     and ((path / "test.f").exists() or (path / "build").exists())) \
        if tests_root.is_dir() else []
    builds = {}
    tests = []
    problems = []
    for path in folders:
        name = build_name(path)
        if not (tests_root / name / "test.f").is_file():
            problems.append(f"{path.name}: no test.f in the build folder {name}")
            continue
        builds.setdefault(name, Build(name, tests_root / name))
        tests.append(Test(path.name, path, builds[name]))

    # A folder that only builds the testbench of other tests has no runs file
    shared = {test.build.name for test in tests if test.build.name != test.name}
    tests = [test for test in tests if not (test.name in shared and not (test.folder / "runs").exists())]
    if only:
        names = {test.name for test in tests}
        problems += [f"no test folder with a test.f named {name}" for name in sorted(only - names)]
        tests = [test for test in tests if test.name in only]
    for test in tests:
        parse_runs(test, long)
        if run_names:
            test.runs = [run for run in test.runs if run.name in run_names]
    if long:
        tests = [test for test in tests if test.runs or test.error]
    if run_names:
        tests = [test for test in tests if test.runs or test.error]
        found = {run.name for test in tests for run in test.runs}
        problems += [f"no run named {name} in the selected tests" for name in sorted(run_names - found)]
    for test in tests:
        test.build.tests.append(test)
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
    parser.add_argument("--opt", default=UNIT_OPT,
                        help=f"C++ optimization of the unit testbenches (default {UNIT_OPT}, as builds outweigh runs)")
    parser.add_argument("--fast-opt", default=FAST_OPT,
                        help=f"C++ optimization of the testbenches {', '.join(sorted(FAST_BUILDS))} (default {FAST_OPT})")
    parser.add_argument("--reuse", help="repository root whose test builds seed new build folders")
    parser.add_argument("--build-only", action="store_true", help="build the selected tests without running them")
    parser.add_argument("--summary", help="write the outcome of every run to this JSON file")
    parser.add_argument("--long", action="store_true",
                        help="run the lines of each test's long_runs file instead of its runs file")
    args = parser.parse_args()

    runner = Runner(args)
    signal.signal(signal.SIGTERM, runner.interrupt)
    signal.signal(signal.SIGINT, runner.interrupt)
    tests, problems = discover(runner.root, split_names(args.only), split_names(args.run), args.long)
    for problem in problems:
        print(f"error: {problem}", flush=True)

    # Tests without a usable runs file count as one failure each
    broken = [test for test in tests if test.error]
    for test in broken:
        print(f"error: {test.name}: {test.error}", flush=True)
    tests = [test for test in tests if not test.error]
    total = sum(len(test.runs) for test in tests)
    runner.say(f"{len(tests)} tests, {total} runs, {runner.jobs} jobs, root {runner.root}")

    # Build the largest testbenches first and every testbench ahead of any run, because a build unlocks
    # the most work. Then start the runs that took longest the last time, so that no long run is left to
    # the end, and the runs of the larger testbenches first when there is no last time.
    builds = {test.build.name: test.build for test in tests}.values()
    ranked = sorted(builds, key=lambda build: -source_size(runner.root, build.folder / "test.f"))
    for rank, build in enumerate(ranked):
        build.rank = rank
    last = previous_seconds(runner.root / "build" / ("test_long_summary.json" if args.long else "test_summary.json"))
    order = sorted((run for build in ranked for test in build.tests for run in test.runs),
                   key=lambda run: -last.get(run.label, 0.0))
    for rank, run in enumerate(order):
        run.rank = rank
    threads = [threading.Thread(target=runner.build_thread, args=(build,)) for build in ranked]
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
                    "seconds": round(run.seconds, 1), "cpu": round(run.cpu, 1),
                    "log": str(run.log) if run.log else None}
                   for run in runs]
        records += [{"test": build.name, "run": None, "status": "build", "reason": build.error,
                     "seconds": 0, "cpu": round(build.cpu, 1), "log": None} for build in builds]
        records += [{"test": test.name, "run": None, "status": "error", "reason": test.error,
                     "seconds": 0, "log": None} for test in broken]
        Path(args.summary).write_text(json.dumps(records, indent=1) + "\n")

    if args.build_only:
        failed = [build.name for build in builds if build.error] + [test.name for test in broken]
        print(f"{sum(not build.error for build in builds)} built, {len(failed)} failed"
              + (f": {' '.join(failed)}" if failed else ""), flush=True)
        return 0 if not failed and not problems and tests else 1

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
