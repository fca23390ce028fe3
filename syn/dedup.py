#!/usr/bin/env python3
"""Module copies of an RTLIL design"""

import hashlib
import re
import sys

INTERNAL_NAME = re.compile(r"\$[^\s\"]+")


def read_modules(path):
    # Keep the attributes above each module with its body
    modules = {}
    attributes = []
    name = None
    body = []
    with open(path, encoding="utf-8", errors="surrogateescape") as source:
        for line in source:
            if name is None:
                if line.startswith("module "):
                    name = line.split()[1]
                    body = attributes
                    attributes = []
                elif line.startswith("attribute "):
                    attributes.append(line)
                else:
                    attributes = []
            elif line.strip() == "end" and line.startswith("end"):
                modules[name] = body
                name = None
            else:
                body.append(line)
    return modules


def canonical_lines(lines, kept):
    # Number internal names in order of appearance and map submodule types onto kept modules
    numbers = {}

    def number(match):
        token = match.group(0)
        if token not in numbers:
            numbers[token] = "$n%d" % len(numbers)
        return numbers[token]

    for line in lines:
        # Skip the source module names that flatten leaves on its cells
        if line.lstrip().startswith("attribute \\module "):
            continue
        words = line.split(None, 2)
        if len(words) == 3 and words[0] == "cell":
            yield "  cell %s %s" % (kept.get(words[1], words[1]), INTERNAL_NAME.sub(number, words[2]))
        else:
            yield INTERNAL_NAME.sub(number, line)


def digest(lines, kept):
    hasher = hashlib.sha256()
    for line in canonical_lines(lines, kept):
        hasher.update(line.encode("utf-8", errors="surrogateescape"))
    return hasher.hexdigest()


def find_copies(path):
    modules = read_modules(path)
    print("dedup: %d modules read" % len(modules), file=sys.stderr)

    # Repeat until stable, so that parents merge once their children have
    kept = {}
    for round_number in range(64):
        first_of = {}
        new_kept = {}
        for name in sorted(modules):
            key = digest(modules[name], kept)
            if key in first_of:
                new_kept[name] = first_of[key]
            else:
                first_of[key] = name
        print("dedup: round %d, %d distinct modules" % (round_number + 1, len(first_of)), file=sys.stderr)
        if new_kept == kept:
            break
        kept = new_kept
    else:
        sys.exit("dedup: no fixed point after 64 rounds")

    for name in sorted(kept):
        print(name[1:], kept[name][1:])


def compare(path_a, path_b, top):
    top = "\\" + top
    modules_a = read_modules(path_a)
    modules_b = read_modules(path_b)
    if top not in modules_a or top not in modules_b:
        sys.exit("dedup: %s missing from a flattened design" % top)
    if digest(modules_a[top], {}) != digest(modules_b[top], {}):
        sys.exit("dedup: FAILED, the merged design differs from the original once flattened")
    print("dedup: merged design equals the original once flattened (%d lines)" % len(modules_a[top]),
          file=sys.stderr)


def main():
    if len(sys.argv) == 2:
        find_copies(sys.argv[1])
    elif len(sys.argv) == 5 and sys.argv[1] == "--compare":
        compare(sys.argv[2], sys.argv[3], sys.argv[4])
    else:
        sys.exit("usage: dedup.py <design.il> | dedup.py --compare <a.il> <b.il> <top>")


if __name__ == "__main__":
    main()
