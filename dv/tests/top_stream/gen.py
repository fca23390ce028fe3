#!/usr/bin/env python3
# Clip and expected outputs of one stream top-level run

import glob
import os
import runpy
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from jvmodel import clips  # noqa: E402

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


def stream_lines(height):
    """Plane and row of every stream line: luma 2k and 2k + 1, then CbCr k."""
    order = []
    for pair in range(height // 2):
        order += [("y", 2 * pair), ("y", 2 * pair + 1), ("c", pair)]
    return order


def short_plan(options, width, height, frames):
    """(picture, stream line, beats sent) of every short line the source sends."""
    if "short_line" not in options and options.get("short_random", "0") == "0":
        return []
    beats = -(-width // 4)
    pictures = [int(number) for number in options.get("short_pictures", "0").split(",")]
    plan = []
    if options.get("short_random", "0") != "0":
        rng = np.random.default_rng(int(options.get("seed", "1")) + 1000)
        for number in pictures:
            plan += [(number, line, int(rng.integers(1, beats))) for line in range(len(stream_lines(height)))]
    else:
        first = int(options["short_line"])
        count = int(options.get("short_count", "1"))
        sent = int(options.get("short_beats", "1"))
        if not 1 <= sent < beats:
            raise ValueError(f"short lines of {sent} beats in a picture of {beats} beats a line")
        plan = [(number, first + k, sent) for number in pictures for k in range(count)]
    if any(number >= frames for number, _, _ in plan):
        raise ValueError(f"short lines for a picture beyond the {frames} frames")
    return plan


def pad_line(planes, line, sent):
    """The picture after stream line line arrives with sent beats: its last sample, or last Cb and Cr, repeat."""
    y, cb, cr = planes
    plane, row = stream_lines(y.shape[0])[line]
    if plane == "y":
        y[row, 4 * sent:] = y[row, 4 * sent - 1]
    else:
        cb[row, 2 * sent:] = cb[row, 2 * sent - 1]
        cr[row, 2 * sent:] = cr[row, 2 * sent - 1]


def padding_clip_maker(make_clip, plan):
    """A clip maker that pads the short lines of the plan into the clip, so that the model codes what the block
    must hold. The source model sends only the beats before each line's end, which padding leaves unchanged."""
    def make(kind, width, height, bitdepth, frames, path, seed=1):
        make_clip(kind, width, height, bitdepth, frames, path, seed)
        pictures = [tuple(plane.copy() for plane in clips.read_frame(path, width, height, bitdepth, frame))
                    for frame in range(frames)]
        for number, line, sent in plan:
            pad_line(pictures[number], line, sent)
        for frame, planes in enumerate(pictures):
            clips.write_frame(path, planes, bitdepth, append=frame > 0)
        progress(f"{len(plan)} short lines padded into the clip")
        return path
    return make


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

    # Short lines exist only in the intra flow's plain scenario, where picture n is frame n of the clip
    width = int(options.get("width", "128"))
    height = int(options.get("height", "64"))
    plan = short_plan(options, width, height, int(options.get("frames", "1")))
    if plan and (flow != "intra" or options.get("scenario", "normal") != "normal"):
        print("gen.py: short lines need +flow=intra and the normal scenario")
        return 2
    with open(os.path.join(folder, "short_lines.txt"), "w") as handle:
        handle.write("".join(f"{number} {line} {sent}\n" for number, line, sent in plan))
    if plan:
        progress(f"{len(plan)} short lines of {min(sent for _, _, sent in plan)} to "
                 f"{max(sent for _, _, sent in plan)} beats")
        clips.make_clip = padding_clip_maker(clips.make_clip, plan)

    sys.argv[0] = path
    try:
        runpy.run_path(path, run_name="__main__")
    except SystemExit as stop:
        if stop.code not in (None, 0):
            return stop.code

    # Replace the frame build's LOAD figures by the stream build's, for the size of each picture
    sizes = picture_sizes(folder, flow, width, height)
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
