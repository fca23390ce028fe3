#!/usr/bin/env python3
# Mutant runner

import argparse
import json
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from draw import ROOT, TABLE, read_table  # noqa: E402
from run_tests import build_name  # noqa: E402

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
        return "error", f"expected one proof file {row['id']}.sby or {row['id']}.eqy in {EQUIVALENT.relative_to(ROOT)}"
    proof = proofs[0]
    work = folder / "proof"
    log_path = folder / "proof.log"
    if proof.suffix == ".sby":
        command = ["sby", "-f", "--prefix", str(work), str(proof.relative_to(ROOT))]
    else:
        command = ["eqy", "-f", "-d", str(work), str(proof.relative_to(ROOT))]
    env = dict(os.environ, TMPDIR="/tmp")
    with open(log_path, "w") as log:
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, env=env, timeout=timeout)
            rc = result.returncode
        except subprocess.TimeoutExpired:
            return "error", f"proof time-out after {timeout:.0f} s, log {log_path}"
    text = log_path.read_text(errors="replace")
    if rc == 0 and "DONE (PASS" in text and not re.search(r"DONE \((FAIL|UNKNOWN|ERROR|TIMEOUT)", text):
        return "equivalent", f"{proof.relative_to(ROOT)} passed"
    return "not-proved", f"{proof.relative_to(ROOT)} did not pass (rc {rc}), log {log_path}"


def run_mutant(row, timeout, jobs):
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
        return "line-gone", f"{row['file']} does not exist", 0.0
    lines = target.read_text().split("\n")
    if row["line"] > len(lines) or lines[row["line"] - 1].rstrip("\r") != row["old"]:
        return "line-gone", f"{row['file']}:{row['line']} no longer reads as the old text", 0.0
    lines[row["line"] - 1] = row["new"]
    target.write_text("\n".join(lines))

    if row["expect"] == "equivalent":
        say(f"{row['id']} started: {row['file']}:{row['line']}, equivalence proof")
        outcome, reason = prove_equivalent(row, folder, timeout)
        return outcome, reason, time.monotonic() - began

    # Build from the objects of the unmutated test, so that only the changed code is compiled
    say(f"{row['id']} started: {row['file']}:{row['line']} against {row['test']}/{row['run']}")
    summary = folder / "summary.json"
    command = [sys.executable, str(ROOT / "dv" / "run_tests.py"), "--root", str(folder), "--only", row["test"],
               "--run", row["run"], "-j", str(jobs), "--timeout", str(timeout), "--summary", str(summary),
               "--reuse", str(ROOT)]
    with open(folder / "mutant.log", "w") as log:
        subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
    seconds = time.monotonic() - began

    # Read the outcome of the one run
    records = json.loads(summary.read_text()) if summary.exists() else []
    records = [record for record in records if record["test"] == row["test"] and record["run"] == row["run"]]
    if len(records) != 1:
        return "error", f"runner gave no result, see {folder / 'mutant.log'}", seconds
    status = records[0]["status"]
    if status not in OUTCOMES:
        return "error", f"run status {status}", seconds

    # Count a failure as a kill only when a check, an assertion or the watchdog reported it
    if status == "failed":
        log = Path(records[0]["log"] or "")
        text = log.read_text(errors="replace") if log.is_file() else ""
        if not re.search(r"^(TEST FAILED|.*%Error|.*%Fatal)", text, re.MULTILINE):
            return "error", f"the run failed without a failing check: {records[0]['reason']}", seconds
    return OUTCOMES[status], records[0]["reason"], seconds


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

    # Each mutant compiles little besides its changed code, so it gets one CPU slot. Proofs go first,
    # because they are the longest jobs
    if not build_seeds(rows, args.jobs):
        print("the unmutated tests do not build, so no mutant can run")
        return 1
    workers = max(1, args.jobs)
    say(f"{len(rows)} mutants, {workers} at a time")
    results = {}
    order = sorted(rows, key=lambda row: row["expect"] != "equivalent")

    def work(row):
        try:
            outcome, reason, seconds = run_mutant(row, args.timeout, 1)
        except Exception as error:  # a crash of the runner itself is never a kill
            outcome, reason, seconds = "error", repr(error), 0.0
        results[row["id"]] = (outcome, reason, seconds)
        verdict = "as expected" if outcome == row["expect"] else f"expected {row['expect']}"
        say(f"{row['id']} {outcome} ({seconds:.1f} s, {verdict}){': ' + reason if reason else ''}")

    with ThreadPoolExecutor(max_workers=workers) as pool:
        list(pool.map(work, order))

    # Summary table
    print()
    print(f"{'id':6} {'unit':10} {'kind':9} {'place':40} {'test/run':32} {'expect':10} outcome")
    for row in rows:
        outcome, reason, seconds = results[row["id"]]
        place = f"{row['file']}:{row['line']}"
        mark = "" if outcome == row["expect"] else "  <-- MISMATCH"
        print(f"{row['id']:6} {row['unit']:10} {row['kind']:9} {place:40} {row['test'] + '/' + row['run']:32} "
              f"{row['expect']:10} {outcome}{mark}")
    passed = sum(results[row["id"]][0] == row["expect"] for row in rows)
    failed = len(rows) - passed
    print(f"{passed} passed, {failed} failed", flush=True)
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
