#!/usr/bin/env python3
# Window slots, source blocks, requests and expected results of the prediction service from the reference model

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from jvmodel import cost, motion  # noqa: E402

CTU = 64
WINDOW_COLUMNS = 7
RANGE_X = 512
RANGE_Y = 192

# Vector signs that point past each corner of the picture, for the CTU at that corner
CORNERS = {"tl": (-1, -1), "tr": (1, -1), "bl": (-1, 1), "br": (1, 1)}


def plusargs(arguments):
    options = {}
    for argument in arguments:
        if argument.startswith("+"):
            key, _, value = argument[1:].partition("=")
            options[key] = value
    return options


def write_hex(path, values):
    with open(path, "w") as handle:
        handle.write("".join(f"{int(value):x}\n" for value in values))


def picture(rng, width, height, top, content):
    """Luma, Cb and Cr of a noise picture, or of a smooth one with a little noise."""
    planes = []
    for rows, columns in ((height, width), (height // 2, width // 2), (height // 2, width // 2)):
        if content == "noise":
            plane = rng.integers(0, top + 1, size=(rows, columns))
        else:
            y, x = np.mgrid[0:rows, 0:columns].astype(np.float64)
            plane = np.full((rows, columns), 0.5 * top)
            for _ in range(4):
                fx, fy, phase = rng.uniform(0.02, 0.3), rng.uniform(0.02, 0.3), rng.uniform(0, 2 * np.pi)
                plane += 0.2 * top * np.sin(fx * x + fy * y + phase)
            plane += rng.normal(0, 0.03 * top, size=(rows, columns))
        planes.append(np.clip(np.round(plane), 0, top).astype(np.int64))
    return planes


def post_order():
    """CUs as (x, y, size code) in 8-sample units, four children ahead of their parent."""
    order = []

    def visit(x, y, code):
        if code > 0:
            half = 1 << (code - 1)
            for dy in (0, half):
                for dx in (0, half):
                    visit(x + dx, y + dy, code - 1)
        order.append((x, y, code))

    visit(0, 0, 3)
    return order


def inside_cus(ctu_w, ctu_h):
    return [(x, y, code) for (x, y, code) in post_order()
            if 8 * x + (8 << code) <= ctu_w and 8 * y + (8 << code) <= ctu_h]


def random_vector(rng, corner=None):
    """An allowed vector: often at the range limits, otherwise anywhere in the range."""
    kind = rng.integers(0, 4)
    if corner is not None:
        sx, sy = CORNERS[corner]
        mvx = sx * int(rng.integers(RANGE_X - 40, RANGE_X + 1))
        mvy = sy * int(rng.integers(RANGE_Y - 24, RANGE_Y + 1))
    elif kind == 0:
        mvx = int(rng.choice([-RANGE_X, RANGE_X, -RANGE_X + 1, RANGE_X - 1]))
        mvy = int(rng.choice([-RANGE_Y, RANGE_Y, -RANGE_Y + 1, RANGE_Y - 1]))
    elif kind == 1:
        mvx, mvy = int(rng.integers(-16, 17)), int(rng.integers(-16, 17))
    else:
        mvx, mvy = int(rng.integers(-RANGE_X, RANGE_X + 1)), int(rng.integers(-RANGE_Y, RANGE_Y + 1))
    return mvx, mvy


def pack_request(ctu, group, score, code, x, y, mvx, mvy):
    return ((ctu << 40) | (group << 32) | (score << 28) | (code << 26) | (x << 23) | (y << 20)
            | ((mvx & 0x7FF) << 9) | (mvy & 0x1FF))


def main():
    rundir = sys.argv[1]
    options = plusargs(sys.argv[2:])
    seed = int(options.get("seed", "1"))
    width = int(options.get("width", "192"))
    height = int(options.get("height", "128"))
    bits = int(options.get("bits", "8"))
    content = options.get("content", "noise")
    count = int(options.get("requests", "24"))
    ctu_list = options.get("ctus", "random,random")
    mode = options.get("mode", "random")
    repeat = int(options.get("repeat", "0"))
    rng = np.random.default_rng(seed)
    top = (1 << bits) - 1

    ref_planes = picture(rng, width, height, top, content)
    src_planes = picture(rng, width, height, top, content)
    ref = motion.Reference(*ref_planes, bits)
    columns, rows = -(-width // CTU), -(-height // CTU)

    windows, sources, requests, scores, samples, counts = [], [], [], [], [], []
    vectors = []
    for index, name in enumerate(ctu_list.split(",")):
        corner = name if name in CORNERS else None
        if corner is not None:
            r = 0 if corner[0] == "t" else rows - 1
            n = 0 if corner[1] == "l" else columns - 1
        elif name == "last":
            r, n = rows - 1, columns - 1
        elif name == "full":
            r, n = int(rng.integers(0, height // CTU)), int(rng.integers(0, width // CTU))
        else:
            r, n = int(rng.integers(0, rows)), int(rng.integers(0, columns))
        x0, y0 = CTU * n, CTU * r
        ctu_w, ctu_h = min(CTU, width - x0), min(CTU, height - y0)
        print(f"gen: CTU {index} at row {r} column {n}, {ctu_w}x{ctu_h}", flush=True)

        # Window slots of columns n - 3 to n + 3, side by side
        slots = [motion.window_slot(ref, r, c) for c in range(n - 3, n + 4)]
        windows.extend(np.concatenate([slot[0] for slot in slots], axis=1).ravel())
        windows.extend(np.concatenate([slot[1] for slot in slots], axis=1).ravel())

        # Source slot, padded with the nearest sample inside the picture
        ys = np.clip(np.arange(y0, y0 + CTU), 0, height - 1)
        xs = np.clip(np.arange(x0, x0 + CTU), 0, width - 1)
        ysc = np.clip(np.arange(y0 // 2, y0 // 2 + CTU // 2), 0, height // 2 - 1)
        xsc = np.clip(np.arange(x0 // 2, x0 // 2 + CTU // 2), 0, width // 2 - 1)
        src_luma = src_planes[0][np.ix_(ys, xs)]
        src_cb = src_planes[1][np.ix_(ysc, xsc)]
        src_cr = src_planes[2][np.ix_(ysc, xsc)]
        for plane, blocks in ((src_luma, 8), (src_cb, 4), (src_cr, 4)):
            for by in range(blocks):
                for bx in range(blocks):
                    sources.extend(plane[8 * by:8 * by + 8, 8 * bx:8 * bx + 8].ravel())

        # Requests of the CTU
        cus = inside_cus(ctu_w, ctu_h)
        plan = []
        if repeat and index > 0:
            plan = first_plan
        elif mode == "mix":
            plan += [(0, 1, cu) for cu in cus for _ in range(3)]
            plan += [(1, 0, cu) for cu in cus]
            plan += [(2, 0, cu) for cu in cus]
        elif mode == "figures":
            group = 0
            for score in (1, 0):
                for code in range(4):
                    fits = [cu for cu in cus if cu[2] == code]
                    for k in range(count):
                        plan.append((group, score, fits[k % len(fits)]))
                    group += 1
        else:
            for k in range(count):
                # Start the run with a sample request, which needs no source, so it can go in the first cycle
                score = 0 if index == 0 and k == 0 else int(rng.integers(0, 2))
                codes = sorted({cu[2] for cu in cus})
                code = codes[int(rng.integers(0, len(codes)))]
                fits = [cu for cu in cus if cu[2] == code]
                plan.append((0, score, fits[int(rng.integers(0, len(fits)))]))

        for number, (group, score, (x, y, code)) in enumerate(plan):
            size = 8 << code
            if repeat and index > 0:
                mvx, mvy = first_vectors[number]
            else:
                mvx, mvy = random_vector(rng, corner if corner is not None and rng.integers(0, 2) else None)
                vectors.append((mvx, mvy))
            requests.append(pack_request(index, group, score, code, x, y, mvx, mvy))
            luma = motion.luma_pred(ref, x0 + 8 * x, y0 + 8 * y, size, size, mvx, mvy, bits)
            cb, cr = motion.chroma_pred(ref, (x0 + 8 * x) // 2, (y0 + 8 * y) // 2, size // 2, size // 2,
                                        mvx, mvy, bits)
            if score:
                block = src_luma[8 * y:8 * y + size, 8 * x:8 * x + size]
                block_cb = src_cb[4 * y:4 * y + size // 2, 4 * x:4 * x + size // 2]
                block_cr = src_cr[4 * y:4 * y + size // 2, 4 * x:4 * x + size // 2]
                scores.extend([int(cost.satd(block - luma)), cost.sse(block, luma), cost.sse(block_cb, cb),
                               cost.sse(block_cr, cr)])
            else:
                samples.extend(luma.ravel())
                samples.extend(cb.ravel())
                samples.extend(cr.ravel())
        counts.append(len(plan))
        if index == 0:
            first_plan, first_vectors = plan, vectors

    write_hex(os.path.join(rundir, "window.hex"), windows)
    write_hex(os.path.join(rundir, "source.hex"), sources)
    write_hex(os.path.join(rundir, "requests.hex"), requests)
    write_hex(os.path.join(rundir, "scores.hex"), scores or [0])
    write_hex(os.path.join(rundir, "samples.hex"), samples or [0])
    write_hex(os.path.join(rundir, "counts.hex"), [len(counts)] + counts)
    sizes = [8 << ((word >> 26) & 3) for word in requests]
    print("gen: requests by CU size " + ", ".join(f"{size}: {sizes.count(size)}" for size in (8, 16, 32, 64)),
          flush=True)
    print(f"gen: {len(counts)} CTUs, {len(requests)} requests, {len(scores) // 4} score results, "
          f"{len(samples)} prediction samples", flush=True)


if __name__ == "__main__":
    main()
