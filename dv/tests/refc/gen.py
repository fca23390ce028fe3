#!/usr/bin/env python3
# Reference picture and expected window reads from the reference model

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from jvmodel import motion  # noqa: E402

DATA_BITS = 3840
LANES = 6
X_SPAN = motion.WIN_LANE_X_MAX - motion.WIN_LANE_X_MIN + 1
REACH = (2, 2, 3, 3)
HALF = (2, 1, 1, 1)


def plusargs(arguments):
    options = {}
    for argument in arguments:
        if argument.startswith("+"):
            key, _, value = argument[1:].partition("=")
            options[key] = value
    return options


def plane(rng, width, height, bitdepth, content):
    """Noise, or a smooth pattern with edges that makes padding visible."""
    top = (1 << bitdepth) - 1
    if content == "noise":
        return rng.integers(0, top + 1, (height, width))
    y, x = np.mgrid[0:height, 0:width]
    pattern = (x * 7 + y * 3) % (top + 1) + rng.integers(0, 4, (height, width))
    return np.clip(pattern, 0, top).astype(np.int64)


def legal_columns(port, n):
    """Middle columns whose three or five columns lie in the CTU's range."""
    return list(range(n - REACH[port] + HALF[port], n + REACH[port] - HALF[port] + 1))


def pick_row(rng, limit):
    if rng.random() < 0.3:
        return int(rng.choice([0, 1, 2, 3, limit - 4, limit - 3, limit - 2, limit - 1]))
    return int(rng.integers(0, limit))


def pack(samples):
    word = 0
    for index, sample in enumerate(samples):
        word |= int(sample) << (10 * index)
    return word


def main():
    rundir = sys.argv[1]
    options = plusargs(sys.argv[2:])
    seed = int(options.get("seed", "1"))
    width = int(options.get("width", "128"))
    height = int(options.get("height", "128"))
    bitdepth = int(options.get("bits", "8"))
    content = options.get("content", "noise")
    reads = int(options.get("reads", "6"))
    rng = np.random.default_rng(seed)
    columns = (width + 63) // 64
    rows = (height + 63) // 64
    print(f"gen: {width}x{height} at {bitdepth} bits, {content}, {columns * rows} CTUs", flush=True)

    luma = plane(rng, width, height, bitdepth, content)
    cb = plane(rng, width // 2, height // 2, bitdepth, content)
    cr = plane(rng, width // 2, height // 2, bitdepth, content)
    reference = motion.Reference(luma, cb, cr, bitdepth)

    # Write luma rows, then interleaved CbCr rows
    chroma = np.empty((height // 2, width), dtype=np.int64)
    chroma[:, 0::2] = cb
    chroma[:, 1::2] = cr
    with open(os.path.join(rundir, "picture.hex"), "w") as handle:
        handle.write("\n".join(f"{int(v):03x}" for v in np.concatenate([luma.reshape(-1), chroma.reshape(-1)])))
        handle.write("\n")

    # Random reads and ascending runs of ports 0, 1 and 3, and of every DECIDE lane. A lane sweep steps x
    # through every value of the window, luma and chroma in turn.
    sweep = options.get("lane_sweep", "0") != "0"
    lane_reads = 0
    count = 0
    with open(os.path.join(rundir, "reads.hex"), "w") as handle:
        for row in range(rows):
            for n in range(columns):
                ctu = row * columns + n
                for port in range(4):
                    for lane in range(LANES if port == 2 else 1):
                        for _ in range(reads):
                            chroma_read = port != 0 and rng.random() < 0.4
                            if port == 2 and sweep:
                                chroma_read = (lane_reads // X_SPAN) % 2 == 1
                            if port == 0:
                                limit = motion.WIN_DEC_ROWS
                            else:
                                limit = motion.WIN_CHROMA_WORDS if chroma_read else motion.WIN_LUMA_WORDS
                            length = 1 if rng.random() < 0.5 else int(rng.integers(2, 9))
                            first = pick_row(rng, limit - length + 1)
                            if port == 2:
                                if sweep:
                                    place = motion.WIN_LANE_X_MIN + (lane_reads * 61) % X_SPAN
                                else:
                                    place = int(rng.integers(motion.WIN_LANE_X_MIN, motion.WIN_LANE_X_MAX + 1))
                                lane_reads += 1
                            else:
                                place = int(rng.choice(legal_columns(port, n)))
                            for step in range(length):
                                index = first + step
                                if port == 0:
                                    samples = motion.window_read(reference, row, 0, 0, place, index)
                                elif port == 2:
                                    samples = motion.window_lane_read(reference, row, n, int(chroma_read), place,
                                                                      index)
                                else:
                                    samples = motion.window_word_read(reference, row, int(chroma_read), place, index)
                                handle.write(f"{port} {lane} {ctu} {int(chroma_read)} {place} {index} "
                                             f"{int(step > 0)} {pack(samples):0{DATA_BITS // 4}x}\n")
                                count += 1
            print(f"gen: CTU row {row} has its reads", flush=True)
    print(f"gen: wrote {count} expected reads, {lane_reads} lane runs", flush=True)

    fetch = motion.window_fetch_bytes(width, height, bitdepth)
    with open(os.path.join(rundir, "fetch_bytes.txt"), "w") as handle:
        handle.write(f"{fetch}\n")
    print(f"gen: window_fetch_bytes {fetch}", flush=True)


if __name__ == "__main__":
    main()
