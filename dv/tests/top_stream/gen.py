#!/usr/bin/env python3
# Clip and expected outputs of one stream top-level run

import glob
import os
import runpy
import sys

# The frame build's generators write the files that the checks read
GENERATORS = {"intra": "top_intra", "p": "top_p"}
CTU = 64


def progress(text):
    print(f"gen.py: {text}", flush=True)


def plusargs(arguments):
    options = {}
    for argument in arguments:
        if argument.startswith("+"):
            key, _, value = argument[1:].partition("=")
            options[key] = value
    return options


def stream_load_figures(width, height):
    # LOAD schedule of the stream build, 3 * n8 + 32 busy cycles a CTU (encoding specification, Stage schedules)
    figures = []
    for top in range(0, height, CTU):
        for left in range(0, width, CTU):
            w = min(CTU, width - left)
            h = min(CTU, height - top)
            figures.append(3 * (w // 8) * (h // 8) + 32)
    return figures


def picture_sizes(folder, flow, width, height):
    """Size of every picture of the plan. The P flow's plan ends each line with the picture's own size."""
    with open(os.path.join(folder, "plan.txt")) as handle:
        lines = [line.split() for line in handle.read().splitlines()[1:] if line.strip()]
    if flow == "p":
        return [(int(fields[14]), int(fields[15])) for fields in lines]
    return [(width, height)] * len(lines)


def main():
    folder = sys.argv[1]
    options = plusargs(sys.argv[2:])
    flow = options.get("flow", "intra")
    if flow not in GENERATORS:
        print(f"gen.py: no flow {flow}")
        return 2
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", GENERATORS[flow], "gen.py")
    progress(f"{flow} flow, expected outputs as for {GENERATORS[flow]}")
    sys.argv[0] = path
    try:
        runpy.run_path(path, run_name="__main__")
    except SystemExit as stop:
        if stop.code not in (None, 0):
            return stop.code

    # Replace the frame build's LOAD figures by the stream build's, for the size of each picture
    sizes = picture_sizes(folder, flow, int(options.get("width", "128")), int(options.get("height", "64")))
    summaries = sorted(glob.glob(os.path.join(folder, "pic*_summary.txt")))
    if not summaries or len(summaries) != len(sizes):
        print(f"gen.py: {len(summaries)} summaries written for {len(sizes)} pictures")
        return 1
    for number, (width, height) in enumerate(sizes):
        figures = stream_load_figures(width, height)
        summary = os.path.join(folder, f"pic{number}_summary.txt")
        with open(summary) as handle:
            lines = handle.read().splitlines()
        lines = [line for line in lines if not line.startswith(("load_last ", "load_max "))]
        lines += [f"load_last {figures[-1]}", f"load_max {max(figures)}"]
        with open(summary, "w") as handle:
            handle.write("\n".join(lines) + "\n")
        progress(f"picture {number}, {width}x{height}: stream LOAD figures last {figures[-1]}, most {max(figures)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
