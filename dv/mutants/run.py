#!/usr/bin/env python3
# Mutant runner

import argparse
import json
import os
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from draw import ROOT, TABLE, read_table  # noqa: E402

OUTCOMES = {"passed": "survived", "failed": "killed", "timeout": "timeout", "build-error": "build-error"}

print_lock = threading.Lock()
start = time.monotonic()


def say(text):
    with print_lock:
        print(f"[{time.monotonic() - start:7.1f}s] {text}", flush=True)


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

    say(f"{row['id']} started: {row['file']}:{row['line']} against {row['test']}/{row['run']}")
    summary = folder / "summary.json"
    command = [sys.executable, str(ROOT / "dv" / "run_tests.py"), "--root", str(folder), "--only", row["test"],
               "--run", row["run"], "-j", str(jobs), "--timeout", str(timeout), "--summary", str(summary)]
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
    return OUTCOMES[status], records[0]["reason"], seconds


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

    # Give each mutant two CPU slots, because a Verilator build gains from a second one
    inner = 2 if args.jobs >= 2 else 1
    workers = max(1, args.jobs // inner)
    say(f"{len(rows)} mutants, {workers} at a time with {inner} jobs each")
    results = {}

    def work(row):
        try:
            outcome, reason, seconds = run_mutant(row, args.timeout, inner)
        except Exception as error:  # a crash of the runner itself is never a kill
            outcome, reason, seconds = "error", repr(error), 0.0
        results[row["id"]] = (outcome, reason, seconds)
        verdict = "as expected" if outcome == row["expect"] else f"expected {row['expect']}"
        say(f"{row['id']} {outcome} ({seconds:.1f} s, {verdict}){': ' + reason if reason else ''}")

    with ThreadPoolExecutor(max_workers=workers) as pool:
        list(pool.map(work, rows))

    # Summary table
    print()
    print(f"{'id':6} {'unit':10} {'kind':9} {'place':40} {'test/run':32} {'expect':8} outcome")
    for row in rows:
        outcome, reason, seconds = results[row["id"]]
        place = f"{row['file']}:{row['line']}"
        mark = "" if outcome == row["expect"] else "  <-- MISMATCH"
        print(f"{row['id']:6} {row['unit']:10} {row['kind']:9} {place:40} {row['test'] + '/' + row['run']:32} "
              f"{row['expect']:8} {outcome}{mark}")
    passed = sum(results[row["id"]][0] == row["expect"] for row in rows)
    failed = len(rows) - passed
    print(f"{passed} passed, {failed} failed", flush=True)
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
