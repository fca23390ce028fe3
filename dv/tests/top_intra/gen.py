#!/usr/bin/env python3
# Clip and expected outputs of one top-level intra run

import os
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from jvmodel import clips, encoder  # noqa: E402

# Pictures of each scenario as (frame of the clip, picture index)
SCENARIOS = ("normal", "abort", "reset", "axi_error", "abort_counts", "index_wrap")

# Size of the pictures between the first and the last of index_wrap
WRAP_WIDTH = 16
WRAP_HEIGHT = 16


def plusargs(arguments):
    options = {}
    for argument in arguments:
        if argument.startswith("+"):
            key, _, value = argument[1:].partition("=")
            options[key] = value
    return options


def progress(text):
    print(f"gen.py: {text}", flush=True)


def plan(scenario, frames):
    if scenario == "normal":
        return [(frame, frame) for frame in range(frames)]
    if scenario == "abort":
        # The aborted picture takes index 0, and the next picture index 1
        return [(0, 0), (1, 1)]
    if scenario == "reset":
        # Reset restarts the picture index at 0
        return [(0, 0), (1, 0)]
    if scenario == "abort_counts":
        # Two aborted pictures take indices 0 and 1, and the picture after them index 2
        return [(0, 0), (1, 1), (2, 2)]
    if scenario == "index_wrap":
        # The aborted picture takes index 0, and the 256th picture after it index 0 again
        return [(number, number % 256) for number in range(257)]
    return [(0, 0)]


def main():
    if len(sys.argv) < 2:
        print("usage: gen.py RUNDIR [+name=value ...]")
        return 2
    folder = sys.argv[1]
    options = plusargs(sys.argv[2:])
    scenario = options.get("scenario", "normal")
    if scenario not in SCENARIOS:
        print(f"gen.py: no scenario {scenario}")
        return 2
    kind = options.get("clip", "testsrc2")
    width = int(options.get("width", "128"))
    height = int(options.get("height", "64"))
    bitdepth = int(options.get("bitdepth", "8"))
    qp = int(options.get("qp", "22"))
    budget = int(options.get("budget", "2900"))
    seed = int(options.get("seed", "1"))
    rate_control = int(options.get("rate_control", "0")) != 0
    picture_bits = int(options.get("pic_bits", "1000000"))
    pictures = plan(scenario, int(options.get("frames", "1")))
    os.makedirs(folder, exist_ok=True)

    # Make the clip
    frames = max(frame for frame, _ in pictures) + 1
    source = os.path.join(folder, "source.yuv")
    clips.make_clip(kind, width, height, bitdepth, frames, source, seed)
    progress(f"{kind} clip {width}x{height}, {bitdepth} bits, {frames} frames")

    # Encode every picture of the plan. In index_wrap the pictures between the first and the last are cut
    # from the top left of their frame, each into a source file of its own, and only the last has rate control
    wrap = scenario == "index_wrap"
    with open(os.path.join(folder, "plan.txt"), "w") as handle:
        handle.write(f"pictures {len(pictures)}\n")
        for number, (frame, index) in enumerate(pictures):
            began = time.monotonic()
            src = clips.read_frame(source, width, height, bitdepth, frame)
            size = (width, height)
            controlled = rate_control
            if wrap:
                if 0 < number < len(pictures) - 1:
                    size = (WRAP_WIDTH, WRAP_HEIGHT)
                    src = (src[0][:WRAP_HEIGHT, :WRAP_WIDTH], src[1][:WRAP_HEIGHT // 2, :WRAP_WIDTH // 2],
                           src[2][:WRAP_HEIGHT // 2, :WRAP_WIDTH // 2])
                controlled = rate_control and number == len(pictures) - 1
                clips.write_frame(os.path.join(folder, f"pic{number}_source.yuv"), src, bitdepth)
            # RC_LIMITS keeps its reset value, and the sink counts 32 bits a record
            control = encoder.RateControl(qp, picture_bits, bitdepth) if controlled else None
            result = encoder.encode_picture(src, size[0], size[1], bitdepth, qp, budget, index, rate_control=control,
                                            progress=lambda text: progress(f"picture {number}: {text}"))
            encoder.write_expected(result, folder, f"pic{number}_")
            line = f"picture {number} {frame} {index} {len(result['ctus'])} {len(result['records'])}"
            if wrap:
                line += f" {size[0]} {size[1]} {int(controlled)}"
            handle.write(line + "\n")
            beats = max(ctu["beats"] for ctu in result["ctus"])
            progress(f"picture {number} (frame {frame}, index {index}): {len(result['records'])} records, "
                     f"at most {beats} a CTU, {time.monotonic() - began:.1f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
