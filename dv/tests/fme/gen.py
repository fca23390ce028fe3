#!/usr/bin/env python3
# Fractional refinement vectors and chroma predictions from the reference model

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from jvmodel import motion  # noqa: E402

# Pan directions, in full samples of source displacement, that push the vectors past each corner
PANS = {"tl": (-1, -1), "tr": (1, -1), "bl": (-1, 1), "br": (1, 1)}


def plusargs(arguments):
    options = {}
    for argument in arguments:
        if argument.startswith("+"):
            key, _, value = argument[1:].partition("=")
            options[key] = value
    return options


def texture(rng, width, height, top, shift=None, phases=None):
    """Smooth random texture, or a copy moved by a shift whose whole part is padded at the edges."""
    if phases is None:
        phases = [(rng.uniform(0.05, 0.4), rng.uniform(0.05, 0.4), rng.uniform(0, 2 * np.pi),
                   rng.uniform(0.1, 0.3)) for _ in range(6)]
    y, x = np.mgrid[0:height, 0:width].astype(np.float64)
    if shift is not None:
        whole_x, whole_y = int(np.floor(shift[0])), int(np.floor(shift[1]))
        x = np.clip(x + whole_x, 0, width - 1) + (shift[0] - whole_x)
        y = np.clip(y + whole_y, 0, height - 1) + (shift[1] - whole_y)
    plane = np.full((height, width), 0.5)
    for fx, fy, phase, amplitude in phases:
        plane += amplitude * np.sin(fx * x + fy * y + phase) * 0.5
    return np.clip(np.round(plane * top), 0, top).astype(np.int64), phases


def write_hex(path, values):
    with open(path, "w") as handle:
        for value in values:
            handle.write(f"{int(value):x}\n")


def main():
    rundir = sys.argv[1]
    options = plusargs(sys.argv[2:])
    seed = int(options.get("seed", "1"))
    width = int(options.get("width", "128"))
    height = int(options.get("height", "128"))
    bits = int(options.get("bits", "8"))
    content = options.get("content", "noise")
    qp = int(options.get("qp", "30"))
    refresh_first = int(options.get("refresh_first", "-1"))
    refresh_width = int(options.get("refresh_width", "1"))
    chroma_cases = int(options.get("chroma", "64"))
    rng = np.random.default_rng(seed)
    top = (1 << bits) - 1
    refresh = (refresh_first, refresh_width) if refresh_first >= 0 else None

    # Reference and source luma
    if content == "noise":
        ref_luma = rng.integers(0, top + 1, (height, width))
        shift = (int(rng.integers(-6, 7)), int(rng.integers(-4, 5)))
        src_luma = motion.Reference(ref_luma, np.zeros((height // 2, width // 2)),
                                    np.zeros((height // 2, width // 2)), bits).luma_region(
                                        shift[1], shift[0], height, width)
        src_luma = np.clip(src_luma + rng.integers(-3, 4, (height, width)), 0, top)
    else:
        sign_x, sign_y = PANS[content]
        speed_x = int(options.get("pan_x", "24"))
        speed_y = int(options.get("pan_y", "10"))
        ref_luma, phases = texture(rng, width, height, top)
        src_luma, _ = texture(rng, width, height, top, (sign_x * speed_x + 0.25, sign_y * speed_y + 0.75), phases)
    ref_cb = rng.integers(0, top + 1, (height // 2, width // 2))
    ref_cr = rng.integers(0, top + 1, (height // 2, width // 2))
    ref = motion.Reference(ref_luma, ref_cb, ref_cr, bits)
    columns = (width + 63) // 64
    rows = (height + 63) // 64
    qps = [int(np.clip(qp + rng.integers(-4, 5), -12 if bits == 10 else 0, 51)) for _ in range(columns * rows)]
    print(f"gen: {width}x{height} at {bits} bits, {content}, {columns * rows} CTUs, refresh {refresh}", flush=True)

    results = motion.picture_motion(src_luma, ref, qps, bits, refresh,
                                    progress=lambda text: print(f"gen: {text}", flush=True))
    write_hex(os.path.join(rundir, "ref_luma.hex"), ref_luma.reshape(-1))
    write_hex(os.path.join(rundir, "src_luma.hex"), np.asarray(src_luma).reshape(-1))

    # CTU list: column, row, QP, kind (0 open, 1 clean, 2 intra-only)
    kinds = {"open": 0, "clean": 1, "intra": 2}
    with open(os.path.join(rundir, "ctus.txt"), "w") as handle:
        handle.write(f"{width} {height} {bits} {refresh_first if refresh else 0} {1 if refresh else 0} "
                     f"{len(results)}\n")
        for entry in results:
            handle.write(f"{entry['column']} {entry['row']} {entry['qp'] & 0x7f} {kinds[entry['kind']]}\n")
    write_hex(os.path.join(rundir, "imv.hex"), [word for entry in results for word in entry["imv_words"]])
    write_hex(os.path.join(rundir, "fmv.hex"), [word for entry in results for word in entry["fmv_words"]])
    valid = sum(1 for entry in results for word in entry["fmv_words"] if word & 1)
    print(f"gen: {valid} fractional vectors in {len(results)} CTUs", flush=True)

    # Chroma cases: an 11x11 window of one plane, the fractions and the model's prediction
    with open(os.path.join(rundir, "chroma.txt"), "w") as handle:
        handle.write(f"{chroma_cases}\n")
        for _ in range(chroma_cases):
            xc = int(rng.integers(-8, width // 2 + 8)) & ~7
            yc = int(rng.integers(-8, height // 2 + 8)) & ~7
            mvx = int(rng.integers(-64, 65))
            mvy = int(rng.integers(-64, 65))
            plane = int(rng.integers(0, 2))
            window = ref.chroma_region(yc + (mvy >> 3) - 1, xc + (mvx >> 3) - 1, 11, 11)[plane]
            expected = motion.chroma_pred(ref, xc, yc, 8, 8, mvx, mvy, bits)[plane]
            values = [mvx & 7, mvy & 7] + list(window.reshape(-1)) + list(expected.reshape(-1))
            handle.write(" ".join(str(int(value)) for value in values) + "\n")
    print(f"gen: {chroma_cases} chroma cases", flush=True)


if __name__ == "__main__":
    main()
