#!/usr/bin/env python3
# Motion search vectors of jv_ime from the reference model

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from jvmodel import motion  # noqa: E402

CTU = 64
MARGIN = 192


def plusargs(arguments):
    options = {}
    for argument in arguments:
        if argument.startswith("+"):
            key, _, value = argument[1:].partition("=")
            options[key] = value
    return options


def texture(rng, rows, columns, bitdepth):
    """Smooth gradients, waves and edges with a little noise, so that motion has a clear minimum."""
    top = (1 << bitdepth) - 1
    y, x = np.mgrid[0:rows, 0:columns]
    angle = rng.uniform(0, 2 * np.pi)
    ramp = (np.cos(angle) * x + np.sin(angle) * y) * rng.uniform(0.3, 1.0) * (top / 255)
    wave = rng.uniform(20, 50) * (top / 255) * np.sin(x / rng.uniform(5, 11) + y / rng.uniform(6, 13))
    wave += rng.uniform(10, 30) * (top / 255) * np.cos(x / rng.uniform(3, 7) - y / rng.uniform(4, 9))
    step = np.where((x + 3 * y) % 89 < 30, rng.uniform(20, 60) * (top / 255), 0)
    plane = ramp + wave + step + 0.3 * top + rng.normal(0, 1.5 * top / 255, (rows, columns))
    return np.clip(np.round(plane), 0, top).astype(np.int64)


def pictures(rng, width, height, bitdepth, content):
    """Source and reference luma of the picture."""
    top = (1 << bitdepth) - 1
    if content == "noise":
        return (rng.integers(0, top + 1, (height, width)), rng.integers(0, top + 1, (height, width)))
    motions = {"smooth": (7, -3), "pan_tl": (-50, -22), "pan_tr": (50, -22), "pan_bl": (-50, 22),
               "pan_br": (50, 22), "pan_right": (37, 2)}
    vx, vy = motions[content]
    big = texture(rng, height + 2 * MARGIN, width + 2 * MARGIN, bitdepth)
    ref = big[MARGIN:MARGIN + height, MARGIN:MARGIN + width]
    # The source at (x, y) shows the reference at (x + vx, y + vy)
    src = big[MARGIN + vy:MARGIN + vy + height, MARGIN + vx:MARGIN + vx + width].copy()
    src = np.clip(src + rng.integers(-2, 3, src.shape) * (top // 255), 0, top)
    return src, ref


def write_hex(path, values, digits):
    with open(path, "w") as handle:
        for value in values:
            handle.write(f"{int(value) & ((1 << (4 * digits)) - 1):0{digits}x}\n")


def main():
    rundir = sys.argv[1]
    options = plusargs(sys.argv[2:])
    seed = int(options.get("seed", "1"))
    width = int(options.get("width", "192"))
    height = int(options.get("height", "128"))
    bitdepth = int(options.get("bits", "8"))
    content = options.get("content", "noise")
    qp_low = int(options.get("qp_low", "-12" if bitdepth == 10 else "0"))
    qp_high = int(options.get("qp_high", "51"))
    refresh_width = int(options.get("refresh_width", "0"))
    refresh = (int(options.get("refresh_column", "0")), refresh_width) if refresh_width else None
    inter = int(options.get("inter", "1"))
    rng = np.random.default_rng(seed)

    columns = -(-width // CTU)
    rows = -(-height // CTU)
    count = columns * rows
    src, ref_luma = pictures(rng, width, height, bitdepth, content)
    chroma = np.zeros((height // 2, width // 2), dtype=np.int64)
    ref = motion.Reference(ref_luma, chroma, chroma, bitdepth)
    qps = rng.integers(qp_low, qp_high + 1, count)
    print(f"gen: {width}x{height} at {bitdepth} bits, {content}, {count} CTUs, refresh {refresh}", flush=True)

    # Source picture and the decimated luma of every source slot, edges repeated
    write_hex(os.path.join(rundir, "source.hex"), src.reshape(-1), 3)
    decimated = []
    for address in range(count):
        r, n = divmod(address, columns)
        ys = np.clip(np.arange(CTU * r, CTU * r + CTU), 0, height - 1)
        xs = np.clip(np.arange(CTU * n, CTU * n + CTU), 0, width - 1)
        decimated += list(motion.decimate(src[np.ix_(ys, xs)]).reshape(-1))
    write_hex(os.path.join(rundir, "source_dec.hex"), decimated, 3)

    # Window contents as the ports return them: port 0 for every CTU, port 1 for every middle column
    port0 = []
    port1 = []
    for r in range(rows):
        for n in range(columns):
            for row in range(motion.WIN_DEC_ROWS):
                port0 += motion.window_read(ref, r, 0, 0, n, row)
        for middle in range(-1, columns + 1):
            for row in range(motion.WIN_LUMA_ROWS):
                port1 += motion.window_read(ref, r, 1, 0, middle, row)
    write_hex(os.path.join(rundir, "window0.hex"), port0, 3)
    write_hex(os.path.join(rundir, "window1.hex"), port1, 3)
    print(f"gen: wrote {len(port0)} decimated and {len(port1)} luma window samples", flush=True)

    # Expected words, coarse results, QPs and kinds; an I picture has intra-only CTUs and zero words
    if inter:
        results = motion.picture_motion(src, ref, qps, bitdepth, refresh,
                                        progress=lambda text: print(f"gen: {text}", flush=True))
    else:
        results = [{"qp": int(qps[address]), "kind": "intra", "coarse": None, "imv_words": [0] * motion.IMV_WORDS}
                   for address in range(count)]
    words = []
    coarse = []
    ctus = []
    for entry in results:
        words += entry["imv_words"]
        dx, dy = (entry["coarse"][0], entry["coarse"][1]) if entry["coarse"] is not None else (0, 0)
        coarse.append(((dy & 0x1F) << 7) | (dx & 0x7F))
        kind = {"open": 0, "clean": 1, "intra": 2}[entry["kind"]]
        ctus.append(((entry["qp"] & 0x7F) << 2) | kind)
    write_hex(os.path.join(rundir, "expected.hex"), words, 10)
    write_hex(os.path.join(rundir, "coarse.hex"), coarse, 3)
    write_hex(os.path.join(rundir, "ctus.hex"), ctus, 3)
    valid = sum(1 for word in words if word & 1)
    print(f"gen: wrote {len(words)} integer-motion words, {valid} with a vector", flush=True)


if __name__ == "__main__":
    main()
