#!/usr/bin/env python3
# Intra preselection vectors from the reference model

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from jvmodel import ipre  # noqa: E402


def plusargs(arguments):
    options = {}
    for argument in arguments:
        if argument.startswith("+"):
            key, _, value = argument[1:].partition("=")
            options[key] = value
    return options


def luma(rng, width, height, bitdepth, content):
    """Source luma: noise, smooth gradients with a few edges, or flat."""
    top = (1 << bitdepth) - 1
    if content == "noise":
        return rng.integers(0, top + 1, (height, width))
    if content == "flat":
        return np.full((height, width), int(rng.integers(0, top + 1)), dtype=np.int64)
    y, x = np.mgrid[0:height, 0:width]
    angle = rng.uniform(0, 2 * np.pi)
    ramp = (np.cos(angle) * x + np.sin(angle) * y) * rng.uniform(0.5, 2.0) * (top / 255)
    wave = rng.uniform(5, 30) * (top / 255) * np.sin(x / rng.uniform(4, 16) + y / rng.uniform(4, 16))
    step = np.where((x + 2 * y) % 97 < 40, rng.uniform(10, 60) * (top / 255), 0)
    plane = ramp + wave + step + rng.uniform(0.2, 0.6) * top + rng.normal(0, 0.8, (height, width))
    if content == "extremes":
        plane = np.where((x // 8 + y // 8) % 2 == 0, 0, top)
    return np.clip(np.round(plane), 0, top).astype(np.int64)


def main():
    rundir = sys.argv[1]
    options = plusargs(sys.argv[2:])
    seed = int(options.get("seed", "1"))
    width = int(options.get("width", "128"))
    height = int(options.get("height", "128"))
    bitdepth = int(options.get("bits", "8"))
    content = options.get("content", "noise")
    rng = np.random.default_rng(seed)

    src = luma(rng, width, height, bitdepth, content)
    columns = (width + 63) // 64
    rows = (height + 63) // 64
    print(f"gen: {width}x{height} at {bitdepth} bits, {content}, {columns * rows} CTUs", flush=True)

    with open(os.path.join(rundir, "picture.hex"), "w") as handle:
        for value in src.reshape(-1):
            handle.write(f"{int(value):03x}\n")

    # Candidate words of every CTU in raster order, 85 words each
    words = []
    for row in range(rows):
        for column in range(columns):
            candidates = ipre.ipre_ctu(src, width, height, column, row, bitdepth)
            words += [candidate["word"] for candidate in candidates]
            valid = sum(1 for candidate in candidates if candidate["valid"])
            print(f"gen: CTU ({column}, {row}) has {valid} PUs inside the picture", flush=True)
    ipre.write_hex(words, os.path.join(rundir, "expected.hex"), ipre.CAND_W)
    print(f"gen: wrote {len(words)} candidate words", flush=True)


if __name__ == "__main__":
    main()
