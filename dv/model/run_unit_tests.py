#!/usr/bin/env python3
# Model unit test runner

import argparse
import json
import os
import re
import subprocess
import sys
import time
import unittest
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

MODEL = Path(__file__).resolve().parent
RAN = re.compile(r"^Ran (\d+) tests?", re.MULTILINE)


# Name every test class, so that each runs in a process of its own
def test_classes():
    suite = unittest.defaultTestLoader.discover(str(MODEL / "tests"), top_level_dir=str(MODEL))
    names = []
    broken = []

    def walk(node):
        for item in node:
            if isinstance(item, unittest.TestSuite):
                walk(item)
            elif type(item).__name__ == "_FailedTest":
                broken.append(item.id())
            else:
                name = f"{type(item).__module__}.{type(item).__qualname__}"
                if name not in names:
                    names.append(name)

    walk(suite)
    return names, broken


def previous_seconds(path):
    try:
        return {record["name"]: float(record["seconds"]) for record in json.loads(path.read_text())}
    except (OSError, ValueError, KeyError, TypeError):
        return {}


def main():
    parser = argparse.ArgumentParser(description="Run the reference model unit tests, one process per test class.")
    parser.add_argument("-j", "--jobs", type=int, default=2, help="processes at a time (default 2)")
    parser.add_argument("--logs", default=str(MODEL.parents[1] / "build" / "model_tests"),
                        help="folder for the log of each class and the times of the last run")
    args = parser.parse_args()
    logs = Path(args.logs)
    logs.mkdir(parents=True, exist_ok=True)
    times = logs / "times.json"
    start = time.monotonic()

    def say(text):
        print(f"[{time.monotonic() - start:7.1f}s] {text}", flush=True)

    # Discover the classes and refuse a module that does not import
    names, broken = test_classes()
    for name in broken:
        say(f"FAIL {name}: does not load")
    if not names:
        say("FAIL no test class found")
        return 1

    # Start the classes that took longest the last time
    last = previous_seconds(times)
    names.sort(key=lambda name: -last.get(name, 0.0))
    say(f"{len(names)} test classes, {args.jobs} processes")
    env = dict(os.environ, PYTHONDONTWRITEBYTECODE="1")

    def run(name):
        began = time.monotonic()
        log = logs / f"{name}.log"
        with open(log, "w") as handle:
            rc = subprocess.run([sys.executable, "-m", "unittest", name], cwd=MODEL, stdout=handle,
                                stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL, env=env).returncode
        seconds = time.monotonic() - began
        text = log.read_text(errors="replace")
        match = RAN.search(text)
        count = int(match.group(1)) if match else 0
        passed = rc == 0 and count > 0 and re.search(r"^OK", text, re.MULTILINE) is not None
        say(f"{'PASS' if passed else 'FAIL'} {name} ({count} tests, {seconds:.1f} s)")
        if not passed:
            print(text[-4000:], flush=True)
        return name, passed, count, seconds

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(run, names))

    times.write_text(json.dumps([{"name": name, "seconds": round(seconds, 1)}
                                 for name, _, _, seconds in results], indent=1) + "\n")
    total = sum(count for _, _, count, _ in results)
    failed = [name for name, passed, _, _ in results if not passed] + broken
    print(f"Ran {total} tests in {len(names)} classes, {len(failed)} classes failed", flush=True)
    return 0 if not failed else 1


if __name__ == "__main__":
    sys.exit(main())
