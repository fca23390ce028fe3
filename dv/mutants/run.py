#!/usr/bin/env python3
# Mutant runner

import argparse
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from draw import ROOT, TABLE, read_table  # noqa: E402
from run_tests import FAST_OPT, UNIT_OPT, Runner, Tokens, build_name, discover, source_size  # noqa: E402

SUMMARY = ROOT / "build" / "mutants" / "summary.json"
OUTCOMES = {"passed": "survived", "failed": "killed", "timeout": "timeout", "build-error": "build-error"}
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent"

print_lock = threading.Lock()
start = time.monotonic()


def say(text):
    with print_lock:
        print(f"[{time.monotonic() - start:7.1f}s] {text}", flush=True)


def prove_equivalent(row, folder, timeout):
    # Run the recorded proof from the repository root, where it names the design and the mutated copy
    proofs = [path for path in (EQUIVALENT / f"{row['id']}.sby", EQUIVALENT / f"{row['id']}.eqy") if path.is_file()]
    if len(proofs) != 1:
        return "error", f"expected one proof file {row['id']}.sby or {row['id']}.eqy in {EQUIVALENT.relative_to(ROOT)}", 0.0
    proof = proofs[0]
    work = folder / "proof"
    log_path = folder / "proof.log"
    if proof.suffix == ".sby":
        command = ["sby", "-f", "--prefix", str(work), str(proof.relative_to(ROOT))]
    else:
        command = ["eqy", "-f", "-d", str(work), str(proof.relative_to(ROOT))]
    env = dict(os.environ, TMPDIR="/tmp")
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, env=env, start_new_session=True)
        expired = threading.Event()

        def expire():
            expired.set()
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

        timer = threading.Timer(timeout, expire)
        timer.start()
        try:
            _, status, usage = os.wait4(process.pid, 0)
        finally:
            timer.cancel()
        cpu = usage.ru_utime + usage.ru_stime
        rc = os.waitstatus_to_exitcode(status)
        if expired.is_set():
            return "error", f"proof time-out after {timeout:.0f} s, log {log_path}", cpu
    text = log_path.read_text(errors="replace")
    if rc == 0 and "DONE (PASS" in text and not re.search(r"DONE \((FAIL|UNKNOWN|ERROR|TIMEOUT)", text):
        return "equivalent", f"{proof.relative_to(ROOT)} passed", cpu
    return "not-proved", f"{proof.relative_to(ROOT)} did not pass (rc {rc}), log {log_path}", cpu



def run_mutant(row, timeout, pool):
    folder = ROOT / "build" / "mutants" / row["id"]
    began = time.monotonic()

    # Copy the sources the runner needs
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    for part in ("rtl", "dv"):
        shutil.copytree(ROOT / part, folder / part, ignore=shutil.ignore_patterns("__pycache__"))

    # Apply the fault, refusing a line that has changed
    target = folder / row["file"]
    if not target.is_file():
        return "line-gone", f"{row['file']} does not exist", 0.0, 0.0
    lines = target.read_text().split("\n")
    if row["line"] > len(lines) or lines[row["line"] - 1].rstrip("\r") != row["old"]:
        return "line-gone", f"{row['file']}:{row['line']} no longer reads as the old text", 0.0, 0.0
    lines[row["line"] - 1] = row["new"]
    target.write_text("\n".join(lines))

    if row["expect"] == "equivalent":
        say(f"{row['id']} started: {row['file']}:{row['line']}, equivalence proof")
        pool.tokens.acquire(1, row["rank"])
        try:
            outcome, reason, cpu = prove_equivalent(row, folder, timeout)
        finally:
            pool.tokens.release(1)
        return outcome, reason, time.monotonic() - began, cpu

    # Build from the objects of the unmutated test, so that only the changed code is compiled. The runner
    # shares the CPU slots of every mutant, so a compile takes several slots and no slot stays idle
    say(f"{row['id']} started: {row['file']}:{row['line']} against {row['test']}/{row['run']}")
    options = argparse.Namespace(root=str(folder), jobs=pool.jobs, timeout=timeout, build_timeout=1800.0,
                                 opt=pool.opt, fast_opt=pool.fast_opt, build_only=False, reuse=str(ROOT))
    with open(folder / "mutant.log", "w") as log:
        runner = Runner(options, tokens=pool.tokens, out=log, active=pool.active)
        runner.priority = row["rank"]
        tests, problems = discover(runner.root, {row["test"]}, {row["run"]}, False)
        runs = [run for test in tests for run in test.runs]
        if problems or len(runs) != 1 or any(test.error for test in tests):
            detail = "; ".join(problems + [test.error for test in tests if test.error])
            return "error", f"no single run {row['test']}/{row['run']}: {detail}", time.monotonic() - began, 0.0
        runner.build_thread(runs[0].test.build)
    seconds = time.monotonic() - began
    record = runs[0]
    cpu = record.test.build.cpu + record.cpu
    status = record.status
    if status not in OUTCOMES:
        return "error", f"run status {status}", seconds, cpu

    # Count a failure as a kill only when a check, an assertion or the watchdog reported it
    if status == "failed":
        text = record.log.read_text(errors="replace") if record.log and record.log.is_file() else ""
        if not re.search(r"^(TEST FAILED|.*%Error|.*%Fatal)", text, re.MULTILINE):
            return "error", f"the run failed without a failing check: {record.reason}", seconds, cpu
    return OUTCOMES[status], record.reason, seconds, cpu


# Seconds of each mutant in the last full run, when there is one
def previous_seconds(path):
    try:
        return {record["id"]: float(record["seconds"]) for record in json.loads(path.read_text())}
    except (OSError, ValueError, KeyError, TypeError):
        return {}


# Build the unmutated tests that have no build yet, so that every mutant starts from their objects
def build_seeds(rows, jobs):
    tests = sorted({row["test"] for row in rows if row["expect"] != "equivalent"})
    benches = {build_name(ROOT / "dv" / "tests" / test): test for test in tests}
    missing = [test for bench, test in sorted(benches.items())
               if not (ROOT / "build" / "tests" / bench / "obj" / f"Vtb_{bench}").exists()]
    if not missing:
        return True
    say(f"building the unmutated tests first: {' '.join(missing)}")
    command = [sys.executable, str(ROOT / "dv" / "run_tests.py"), "--build-only", "-j", str(jobs),
               *[arg for test in missing for arg in ("--only", test)]]
    return subprocess.run(command, stdin=subprocess.DEVNULL).returncode == 0


def main():
    parser = argparse.ArgumentParser(description="Apply each mutant of the table to a copy and run its test.")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--only", action="append", help="mutant id (repeatable)")
    parser.add_argument("--timeout", type=float, default=900.0, help="wall-clock limit per run in seconds")
    parser.add_argument("--opt", default=UNIT_OPT, help="C++ optimization of the unit testbenches, as for the tests")
    parser.add_argument("--fast-opt", default=FAST_OPT,
                        help="C++ optimization of the optimized testbenches, as for the tests")
    args = parser.parse_args()

    rows = read_table()
    ids = [row["id"] for row in rows]
    if len(set(ids)) != len(ids):
        sys.exit("mutant ids are not unique")
    if args.only:
        missing = set(args.only) - set(ids)
        if missing:
            sys.exit(f"no mutant with id {' '.join(sorted(missing))}")
        rows = [row for row in rows if row["id"] in args.only]
    if not rows:
        print(f"{TABLE.relative_to(ROOT)} has no rows yet, so no mutant runs")
        return 0

    if not build_seeds(rows, args.jobs):
        print("the unmutated tests do not build, so no mutant can run")
        return 1

    # Start the mutants that took longest the last time, then proofs and the larger testbenches. Every
    # step of a mutant takes its slots at the mutant's rank, so the long ones never wait for the short
    last = previous_seconds(SUMMARY)

    def size(row):
        if row["expect"] == "equivalent":
            return float("inf")
        return source_size(ROOT, ROOT / "dv" / "tests" / build_name(ROOT / "dv" / "tests" / row["test"]) / "test.f")

    order = sorted(rows, key=lambda row: (-last.get(row["id"], 0.0), -size(row)))
    for rank, row in enumerate(order):
        row["rank"] = rank
    pool = argparse.Namespace(tokens=Tokens(max(1, args.jobs)), jobs=max(1, args.jobs), opt=args.opt,
                              fast_opt=args.fast_opt, active=set())

    def interrupt(number, frame):
        for pid in list(pool.active):
            try:
                os.killpg(pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
        print(f"\ninterrupted by signal {number}", flush=True)
        os._exit(1)

    signal.signal(signal.SIGTERM, interrupt)
    signal.signal(signal.SIGINT, interrupt)

    # Keep a few more mutants open than slots, so that one copies its sources while others compile or run
    workers = min(len(rows), 2 * pool.jobs)
    say(f"{len(rows)} mutants, {workers} open at a time on {pool.jobs} CPU slots")
    results = {}

    def work(row):
        try:
            outcome, reason, seconds, cpu = run_mutant(row, args.timeout, pool)
        except Exception as error:  # a crash of the runner itself is never a kill
            outcome, reason, seconds, cpu = "error", repr(error), 0.0, 0.0
        results[row["id"]] = (outcome, reason, seconds, cpu)
        verdict = "as expected" if outcome == row["expect"] else f"expected {row['expect']}"
        say(f"{row['id']} {outcome} ({seconds:.1f} s, {cpu:.0f} CPU-s, {verdict}){': ' + reason if reason else ''}")

    with ThreadPoolExecutor(max_workers=workers) as executor:
        list(executor.map(work, order))

    # Keep the times for the order of the next run
    if not args.only:
        SUMMARY.parent.mkdir(parents=True, exist_ok=True)
        SUMMARY.write_text(json.dumps([{"id": row["id"], "outcome": results[row["id"]][0],
                                        "seconds": round(results[row["id"]][2], 1),
                                        "cpu": round(results[row["id"]][3], 1)} for row in rows],
                                      indent=1) + "\n")

    # Summary table
    print()
    print(f"{'id':6} {'unit':10} {'kind':9} {'place':40} {'test/run':32} {'expect':10} outcome")
    for row in rows:
        outcome, reason, seconds, cpu = results[row["id"]]
        place = f"{row['file']}:{row['line']}"
        mark = "" if outcome == row["expect"] else "  <-- MISMATCH"
        print(f"{row['id']:6} {row['unit']:10} {row['kind']:9} {place:40} {row['test'] + '/' + row['run']:32} "
              f"{row['expect']:10} {outcome}{mark}")
    # Counts by outcome, then against the expectations
    outcomes = [results[row["id"]][0] for row in rows]
    killed = outcomes.count("killed")
    proved = outcomes.count("equivalent")
    survived = outcomes.count("survived")
    waived = sum(results[row["id"]][0] == "survived" and row["expect"] == "survived" for row in rows)
    other = len(rows) - killed - proved - survived
    print(f"mutants: {len(rows)} rows: {killed} killed, {proved} proved equivalent, "
          f"{survived} survived ({waived} waived), {other} other")
    passed = sum(results[row["id"]][0] == row["expect"] for row in rows)
    failed = len(rows) - passed
    print(f"{passed} passed, {failed} failed", flush=True)
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
