#!/usr/bin/env python3
# Clip, expected outputs and expected motion words of one top-level P-picture run

import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from jvmodel import clips, encoder, md, motion  # noqa: E402

# Flips of the pan clip, whose content moves up and left, so that the vectors leave at each corner
CORNERS = {"br": (False, False), "bl": (True, False), "tr": (False, True), "tl": (True, True)}


def plusargs(arguments):
    options = {}
    for argument in arguments:
        if argument.startswith("+"):
            key, _, value = argument[1:].partition("=")
            options[key] = value
    return options


def progress(text):
    print(f"gen.py: {text}", flush=True)


def flip(planes, corner):
    across, down = CORNERS[corner]
    result = []
    for plane in planes:
        plane = np.asarray(plane, dtype=np.int64)
        if across:
            plane = plane[:, ::-1]
        if down:
            plane = plane[::-1, :]
        result.append(np.ascontiguousarray(plane))
    return result


def make_source(folder, kind, width, height, bitdepth, frames, step, corner, seed):
    """Write source.yuv with the pictures of the run, frame k of the clip taken as picture k / step."""
    raw = os.path.join(folder, "clip.yuv")
    clips.make_clip(kind, width, height, bitdepth, (frames - 1) * step + 1, raw, seed)
    source = os.path.join(folder, "source.yuv")
    for number in range(frames):
        planes = clips.read_frame(raw, width, height, bitdepth, number * step)
        if corner:
            planes = flip(planes, corner)
        clips.write_frame(source, planes, bitdepth, append=number > 0)
    os.remove(raw)
    return source


def intra_decisions(planes, width, height, bitdepth, budget):
    """A decide hook that makes every CTU's decision from its intra candidates, as jv_md does today."""
    def decide(column, row, qp, cand, motion, neighbors):
        return md.md_ctu(planes[0], planes[1], planes[2], width, height, column, row, bitdepth, qp, budget, cand,
                         is_p=motion is not None, neighbors=neighbors)
    return decide


def write_words(path, words, digits):
    with open(path, "w") as handle:
        handle.writelines(f"{int(word):0{digits}x}\n" for word in words)


def main():
    if len(sys.argv) < 2:
        print("usage: gen.py RUNDIR [+name=value ...]")
        return 2
    folder = sys.argv[1]
    options = plusargs(sys.argv[2:])
    kind = options.get("clip", "pan")
    corner = options.get("corner", "")
    if corner and corner not in CORNERS:
        print(f"gen.py: no corner {corner}")
        return 2
    width = int(options.get("width", "128"))
    height = int(options.get("height", "64"))
    bitdepth = int(options.get("bitdepth", "8"))
    qp = int(options.get("qp", "22"))
    budget = int(options.get("budget", "2900"))
    seed = int(options.get("seed", "1"))
    scenario = options.get("scenario", "normal")
    if scenario not in ("normal", "abort"):
        print(f"gen.py: no scenario {scenario}")
        return 2
    frames = 3 if scenario == "abort" else int(options.get("frames", "3"))
    step = int(options.get("step", "1"))
    os.makedirs(folder, exist_ok=True)

    source = make_source(folder, kind, width, height, bitdepth, frames, step, corner, seed)
    progress(f"{kind} clip {corner or ''} {width}x{height}, {bitdepth} bits, {frames} pictures, "
             f"clip frames {step} apart")

    # Command picture 0 as I and every later one as P
    sequence = encoder.Sequence()
    with open(os.path.join(folder, "plan.txt"), "w") as handle:
        handle.write(f"pictures {frames}\n")
        for number in range(frames):
            began = time.monotonic()
            src = clips.read_frame(source, width, height, bitdepth, number)
            planes = [np.asarray(plane, dtype=np.int64) for plane in src]
            commanded_p = number > 0
            options = {
                "budget": budget,
                "decide": intra_decisions(planes, width, height, bitdepth, budget),
                "progress": lambda text: progress(f"picture {number}: {text}"),
            }

            # Encode the aborted picture outside the sequence, which then loses its reference
            if scenario == "abort" and number == 1:
                result = encoder.encode_picture(planes, width, height, bitdepth, qp, pic_index=sequence.pic_index,
                                                reference=sequence.reference,
                                                since_intra=sequence.since_intra + 1, **options)
                sequence.abort()
            else:
                result = sequence.encode(planes, width, height, bitdepth, qp, inter=commanded_p, **options)
            encoder.write_expected(result, folder, f"pic{number}_")

            # Write zero motion words for every CTU of a picture carried out as I
            count = len(result["ctus"])
            if not result["inter"]:
                write_words(os.path.join(folder, f"pic{number}_imv.hex"), [0] * (count * motion.IMV_WORDS), 10)
                write_words(os.path.join(folder, f"pic{number}_fmv.hex"), [0] * (count * motion.PU_COUNT), 13)
            reads = motion.window_fetch_bytes(width, height, bitdepth) if result["inter"] else 0
            handle.write(f"picture {number} {number} {result['pic_index']} {count} {len(result['records'])} "
                         f"{int(commanded_p)} {reads}\n")
            valid = sum(1 for ctu in result["ctus"] for word in ctu.get("fmv_words", []) if word & 1)
            coded_as = "P" if result["inter"] else "I, forced" if result["forced_intra"] else "I"
            progress(f"picture {number} ({coded_as}): {len(result['records'])} records, {valid} fractional vectors, "
                     f"{time.monotonic() - began:.1f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
