#!/usr/bin/env python3
# Picture files for the BFM self-test

import re
import sys
from pathlib import Path

import numpy as np

# Name, width, height, ten bit, frames
PICTURES = [
    ("pic8.yuv", 72, 40, False, 2),
    ("pic10.yuv", 48, 24, True, 1),
    ("axis8.yuv", 42, 16, False, 2),
    ("axis10.yuv", 40, 24, True, 1),
]


def main():
    folder = Path(sys.argv[1])
    seed = 1
    for arg in sys.argv[2:]:
        match = re.fullmatch(r"\+seed=(\d+)", arg)
        if match:
            seed = int(match.group(1))
    rng = np.random.default_rng(seed)
    folder.mkdir(parents=True, exist_ok=True)
    for name, width, height, ten_bit, frames in PICTURES:
        top = 1024 if ten_bit else 256
        dtype = "<u2" if ten_bit else "u1"
        planes = []
        for _ in range(frames):
            planes.append(rng.integers(0, top, size=width * height, dtype=np.uint32))
            planes.append(rng.integers(0, top, size=2 * (width // 2) * (height // 2), dtype=np.uint32))
        data = np.concatenate(planes).astype(dtype)
        data.tofile(folder / name)
        print(f"gen: wrote {name}, {width}x{height}, {10 if ten_bit else 8} bit, {frames} frames")


if __name__ == "__main__":
    main()
