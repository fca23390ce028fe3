#!/usr/bin/env python3
# Syntax-side vectors: level writes, CU and CTU events, expected records and side data from the RECON model

import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from jvmodel import encoder, rec  # noqa: E402

CTU = 64


def plusargs(arguments):
    options = {}
    for argument in arguments:
        if argument.startswith("+"):
            key, _, value = argument[1:].partition("=")
            options[key] = value
    return options


def progress(text):
    print(f"gen.py: {text}", flush=True)


# Source pictures
def make_picture(rng, kind, width, height, bitdepth, columns, busy_period):
    full = (1 << bitdepth) - 1
    planes = []
    for scale in (1, 2, 2):
        w, h = width // scale, height // scale
        y, x = np.mgrid[0:h, 0:w]
        if kind == "noise":
            plane = rng.integers(0, full + 1, (h, w))
        elif kind == "runs":
            # Mid-grey CTUs code no residual, and every busy_period-th CTU is noise
            plane = np.full((h, w), 1 << (bitdepth - 1))
            ctu = CTU // scale
            for cy in range((h + ctu - 1) // ctu):
                for cx in range((w + ctu - 1) // ctu):
                    if (cy * columns + cx) % busy_period == busy_period - 1:
                        block = plane[cy * ctu:(cy + 1) * ctu, cx * ctu:(cx + 1) * ctu]
                        block[:] = rng.integers(0, full + 1, block.shape)
        else:
            cells = rng.integers(0, full + 1, (h // 8 + 1, w // 8 + 1))
            plane = cells[y // 8, x // 8] + ((x + 2 * y) % 7) * (full // 64)
            plane = plane + rng.integers(-(full // 32) - 1, full // 32 + 2, (h, w))
        planes.append(np.clip(plane, 0, full).astype(np.int64))
    return planes


# Decision words
def deinterleave(code):
    x = y = 0
    for bit in range(3):
        x |= ((code >> (2 * bit)) & 1) << bit
        y |= ((code >> (2 * bit + 1)) & 1) << bit
    return x, y


def pack_word(size, pred, tu_split, modes):
    word = (size.bit_length() - 4) | (pred << 2) | (tu_split << 5)
    for k in range(4):
        word |= modes[k] << (40 + 6 * k)
    return word


def random_leaves(rng, x, y, size, width, height, style, mode_pool, uniform):
    inside = x + size <= width and y + size <= height
    if size > 8:
        if not inside or style == "all4x4":
            split = True
        elif style == "uniform":
            split = size > uniform[0]
        else:
            split = rng.random() < {64: 0.4, 32: 0.5, 16: 0.5}[size]
        if split:
            leaves = []
            half = size // 2
            for k in range(4):
                cx, cy = x + half * (k & 1), y + half * (k >> 1)
                if cx < width and cy < height:
                    leaves += random_leaves(rng, cx, cy, half, width, height, style, mode_pool, uniform)
            return leaves
    if style == "all4x4":
        nxn = rng.random() < 0.5
    elif style == "uniform":
        nxn = False
    else:
        nxn = size == 8 and rng.random() < 0.4
    # Unused mode fields of a 2Nx2N word carry values that the records must not show
    spare = [int(rng.integers(0, 35)) for _ in range(3)]
    if nxn:
        return [dict(x=x, y=y, size=size, pred=rec.PRED_INTRA_NXN, tu_split=0,
                     modes=[mode_pool() for _ in range(4)])]
    if style == "all4x4":
        tu_split = 1
    elif style == "uniform":
        tu_split = uniform[1]
    else:
        tu_split = int(rng.random() < 0.4)
    return [dict(x=x, y=y, size=size, pred=rec.PRED_INTRA, tu_split=tu_split, modes=[mode_pool()] + spare)]


def words_of(leaves, x0, y0):
    words = [0] * 64
    for cu in leaves:
        word = pack_word(cu["size"], cu["pred"], cu["tu_split"], cu["modes"])
        mvx, mvy = cu.get("mv", (0, 0))
        word |= (cu.get("merge_idx", 0) << 6) | ((mvx & 0xFFFF) << 8) | ((mvy & 0xFFFF) << 24)
        for block in range(64):
            bx, by = deinterleave(block)
            x, y = x0 + 8 * bx, y0 + 8 * by
            if cu["x"] <= x < cu["x"] + cu["size"] and cu["y"] <= y < cu["y"] + cu["size"]:
                words[block] = word
    return words


def descriptor(address, column, row, qp, width, height, pic_index, first, last, columns, intra=1):
    return (address | (column << 16) | (row << 22) | ((qp & 0x7F) << 28) | (width << 35) | (height << 42)
            | (pic_index << 49) | (first << 57) | (last << 58) | (intra << 59) | (int(column == 0) << 61)
            | (int(column == columns - 1) << 62))


def level_word(block):
    word = 0
    for lane, level in enumerate(np.asarray(block).reshape(16)):
        word |= (int(level) & 0xFFFF) << (16 * lane)
    return word


# Inter decisions
VECTOR_POOL = [(0, 0), (4, 0), (0, -4), (3, 1), (1, 0), (-2, 3), (-8, 4), (12, -6), (40, -12), (-33, 17)]
INTER_WEIGHTS = {"skip": 0.25, "merge": 0.25, "amvp": 0.25, "intra": 0.25}


class MotionMap:
    """Vectors decided so far on the 8x8 grid of the picture, None for intra or undecided blocks."""

    def __init__(self, width, height):
        self.vectors = {}
        self.width = width
        self.height = height

    def at(self, x, y):
        return self.vectors.get((x >> 3, y >> 3))

    def mark(self, cu):
        for y in range(cu["y"], cu["y"] + cu["size"], 8):
            for x in range(cu["x"], cu["x"] + cu["size"], 8):
                self.vectors[(x >> 3, y >> 3)] = cu.get("mv") if cu["pred"] not in rec.INTRA_PREDS else None


def inter_leaves(rng, x, y, size, width, height, mode_pool, motion_map, style, uniform, motion, weights):
    """Leaf CUs of a P CTU in z-order, with vectors that often repeat a neighbor's so that merges can hit.

    motion is the true motion of the picture in quarter samples, which leaves little residual, and weights
    gives the chance of each prediction.
    """
    inside = x + size <= width and y + size <= height
    if size > 8:
        if not inside:
            split = True
        elif style == "inter_uniform":
            split = size > uniform[0]
        else:
            split = rng.random() < {64: 0.75, 32: 0.6, 16: 0.5}[size]
        if split:
            leaves = []
            half = size // 2
            for k in range(4):
                cx, cy = x + half * (k & 1), y + half * (k >> 1)
                if cx < width and cy < height:
                    leaves += inter_leaves(rng, cx, cy, half, width, height, mode_pool, motion_map, style, uniform,
                                           motion, weights)
            return leaves

    # Choose the prediction
    names = list(weights)
    chances = np.array([weights[name] for name in names])
    choice = names[int(rng.choice(len(names), p=chances / chances.sum()))]
    tu_split = uniform[1] if style == "inter_uniform" else int(rng.random() < 0.4)
    spare = [int(rng.integers(0, 35)) for _ in range(3)]
    if choice == "intra":
        if size == 8 and rng.random() < 0.4:
            cu = dict(x=x, y=y, size=size, pred=rec.PRED_INTRA_NXN, tu_split=0, modes=[mode_pool() for _ in range(4)])
        else:
            cu = dict(x=x, y=y, size=size, pred=rec.PRED_INTRA, tu_split=tu_split, modes=[mode_pool()] + spare)
        motion_map.mark(cu)
        return [cu]

    # Take a neighbor's vector, a neighbor's vector moved a little, the true motion or one of the pool
    neighbors = [motion_map.at(nx, ny) for nx, ny in ((x - 1, y + size - 1), (x + size - 1, y - 1), (x - 1, y - 1),
                                                      (x + size, y - 1), (x - 1, y + size))
                 if 0 <= nx < width and 0 <= ny < height]
    neighbors = [vector for vector in neighbors if vector is not None]
    draw = rng.random()
    if neighbors and draw < 0.6:
        mv = neighbors[int(rng.integers(0, len(neighbors)))]
        if choice == "amvp" and draw < 0.3:
            mv = (mv[0] + int(rng.integers(-5, 6)), mv[1] + int(rng.integers(-5, 6)))
    elif draw < 0.8:
        mv = (motion[0] + int(rng.integers(-1, 2)) * (draw < 0.7), motion[1])
    else:
        mv = VECTOR_POOL[int(rng.integers(0, len(VECTOR_POOL)))]
    pred = {"skip": rec.PRED_SKIP, "merge": rec.PRED_MERGE, "amvp": rec.PRED_AMVP}[choice]
    cu = dict(x=x, y=y, size=size, pred=pred, tu_split=tu_split, modes=[0, 0, 0, 0], mv=mv,
              merge_idx=int(rng.integers(0, 3)) if pred != rec.PRED_AMVP else 0)
    motion_map.mark(cu)
    return [cu]


# Sources
def moved_picture(rng, planes, shift, noise, bitdepth):
    """The planes moved by whole samples (shift in luma samples), with edges repeated and noise added."""
    full = (1 << bitdepth) - 1
    moved = []
    for index, plane in enumerate(planes):
        scale = 1 if index == 0 else 2
        dx, dy = shift[0] // scale, shift[1] // scale
        h, w = plane.shape
        y = np.clip(np.arange(h) + dy, 0, h - 1)
        x = np.clip(np.arange(w) + dx, 0, w - 1)
        out = plane[y][:, x] + rng.integers(-noise, noise + 1, (h, w))
        moved.append(np.clip(out, 0, full).astype(np.int64))
    return moved


# Output files
class Writer:
    """Stimulus, expected records and side data of a run, one CTU at a time."""

    def __init__(self, rundir):
        self.stim = open(os.path.join(rundir, "stim.txt"), "w")
        self.records = open(os.path.join(rundir, "records.txt"), "w")
        self.side = open(os.path.join(rundir, "side.txt"), "w")
        self.ctus = 0
        self.total = 0
        self.counts = {}

    def count(self, name, amount=1):
        self.counts[name] = self.counts.get(name, 0) + amount

    def ctu(self, result, desc, x0, y0, words, width, height):
        self.stim.write(f"0 {desc:016x}\n")
        decided = rec.leaf_cus(words, x0, y0, width, height)

        # Levels of each CU, then its event
        by_cu = {}
        for tu in result["tus"]:
            scale = 0 if tu["cidx"] == 0 else 1
            lx, ly = tu["x"] << scale, tu["y"] << scale
            owner = next(cu for cu in result["cus"]
                         if cu["x"] <= lx < cu["x"] + cu["size"] and cu["y"] <= ly < cu["y"] + cu["size"])
            by_cu.setdefault((owner["x"], owner["y"]), []).append(tu)
        residual_seen = False
        for cu in result["cus"]:
            tus = by_cu.get((cu["x"], cu["y"]), [])
            flags = [0, 0, 0]
            count = [0, 0, 0]
            for tu in tus:
                cidx, n = tu["cidx"], tu["size"]
                scale = 0 if cidx == 0 else 1
                ox, oy = x0 >> scale, y0 >> scale
                flags[cidx] |= tu["nonzero"] << count[cidx]
                count[cidx] += 1
                for by in range(0, n, 4):
                    for bx in range(0, n, 4):
                        block = tu["levels"][by:by + 4, bx:bx + 4]
                        self.stim.write(f"1 {cidx} {(tu['x'] - ox + bx) // 4} {(tu['y'] - oy + by) // 4} "
                                        f"{level_word(block):064x}\n")
            leaf = decided[(cu["x"], cu["y"])]
            modes = sum(leaf.modes[k] << (6 * k) for k in range(4))
            self.stim.write(f"2 {(cu['x'] - x0) // 8} {(cu['y'] - y0) // 8} {cu['size'].bit_length() - 1} {cu['pred']} "
                            f"{cu['tu_split']} {modes:06x} {flags[0]:04x} {flags[1]:04x} {flags[2]:04x} "
                            f"{leaf.mv[0] & 0xFFFF:04x} {leaf.mv[1] & 0xFFFF:04x}\n")
            self.tally(cu, residual_seen)
            residual_seen = residual_seen or cu["residual"]
        self.stim.write("3\n")

        for kind_code, data, tlast in result["records"]:
            self.records.write(f"{kind_code:x} {tlast} {data:032x}\n")
        self.total += len(result["records"])
        data = result["side"]
        for beat in range(4):
            word = int.from_bytes(data[32 * beat:32 * beat + 32], "little")
            self.side.write(f"{word:064x}\n")
        self.ctus += 1

    def tally(self, cu, residual_seen):
        if "coded" not in cu:
            return
        decided = {rec.PRED_SKIP: "skip", rec.PRED_MERGE: "merge", rec.PRED_AMVP: "amvp"}[cu["pred"]]
        coded = {rec.PRED_SKIP: "skip", rec.PRED_MERGE: "merge", rec.PRED_AMVP: "amvp"}[cu["coded"]]
        self.count(f"{decided}_as_{coded}")
        self.count(f"inter{cu['size']}")
        if cu["pred"] != rec.PRED_AMVP and cu["merge_idx"] is None:
            self.count("merge_vector_not_in_list")
        if cu["coded"] == rec.PRED_AMVP and not cu["residual"]:
            self.count("amvp_without_residual")
        if cu["coded"] == rec.PRED_AMVP:
            self.count(f"mvp_flag{cu['mvp_flag']}")
        if cu["coded"] == rec.PRED_SKIP and not residual_seen:
            self.count("skip_before_residual")

    def close(self, rundir, bitdepth, slice_qp):
        self.stim.close()
        self.records.close()
        self.side.close()
        with open(os.path.join(rundir, "cfg.txt"), "w") as handle:
            handle.write(f"{bitdepth == 10:d} {slice_qp & 0x7F:x} {self.ctus} {self.total}\n")


def main():
    rundir = sys.argv[1]
    options = plusargs(sys.argv[2:])
    seed = int(options.get("seed", "1"))
    width = int(options.get("width", "128"))
    height = int(options.get("height", "64"))
    bitdepth = int(options.get("bits", "8"))
    qp = int(options.get("qp", "22"))
    qp_step = int(options.get("qp_step", "0"))
    qp_list = [int(v) for v in options["qp_list"].split(",")] if "qp_list" in options else None
    kind = options.get("content", "pattern")
    style = options.get("decisions", "random")
    busy_period = int(options.get("busy_period", "4"))
    uniform = (int(options.get("cu_size", "8")), int(options.get("tu_split", "0")))
    pic_index = int(options.get("pic", "5"))
    rng = np.random.default_rng(seed)
    low = -6 * (bitdepth - 8)

    columns = (width + CTU - 1) // CTU
    rows = (height + CTU - 1) // CTU
    progress(f"{width}x{height}, {bitdepth} bits, QP {qp} step {qp_step} list {qp_list}, {kind} content, "
             f"{style} decisions, seed {seed}, {columns * rows} CTUs")
    planes = make_picture(rng, kind, width, height, bitdepth, columns, busy_period)

    counter = [0]

    def mode_pool():
        counter[0] += 1
        return counter[0] - 1 if counter[0] <= 35 else int(rng.integers(0, 35))

    writer = Writer(rundir)
    started = time.time()
    if "sequence" in options:
        sequence_picture(rng, options, planes, writer, width, height, bitdepth, qp, pic_index, mode_pool, style,
                         uniform)
        writer.close(rundir, bitdepth, qp)
        counts = " ".join(f"{name} {value}" for name, value in sorted(writer.counts.items()))
        progress(f"inter CUs: {counts}")
        progress(f"{writer.ctus} CTUs, {writer.total} records in {time.time() - started:.1f} s")
        return

    state = rec.PictureState(width, height, bitdepth)
    slice_qp = qp_list[0] if qp_list else qp
    qp_pred = slice_qp
    qp_now = slice_qp
    for address in range(columns * rows):
        cx, cy = address % columns, address // columns
        x0, y0 = CTU * cx, CTU * cy
        if qp_list:
            qp_now = qp_list[address % len(qp_list)]
        elif address:
            qp_now = min(max(qp_now + qp_step, low), 51)
        leaves = random_leaves(rng, x0, y0, CTU, width, height, style, mode_pool, uniform)
        words = words_of(leaves, x0, y0)
        result = rec.rec_ctu(state, planes, cx, cy, words, qp_now, qp_pred, pic_index)
        w, h = min(CTU, width - x0), min(CTU, height - y0)
        last = int(address == columns * rows - 1)
        desc = descriptor(address, cx, cy, qp_now, w, h, pic_index, int(address == 0), last, columns)
        writer.ctu(result, desc, x0, y0, words, width, height)
        qp_pred = result["qp_last"]
        residual = sum(1 for cu in result["cus"] if cu["residual"])
        progress(f"CTU {address}: QP {qp_now}, {len(result['cus'])} CUs ({residual} with residual), "
                 f"{len(result['records'])} records, next predicted QP {qp_pred}")
    writer.close(rundir, bitdepth, slice_qp)
    progress(f"{columns * rows} CTUs, {writer.total} records in {time.time() - started:.1f} s")


def sequence_picture(rng, options, planes, writer, width, height, bitdepth, qp, pic_index, mode_pool, style, uniform):
    """An I picture and then P pictures through the model's encoder, every CTU driven in coding order.

    The P pictures take random inter and intra decisions, or mode decision's own with +decisions=model.
    """
    shift = tuple(int(v) for v in options.get("shift", "3,-2").split(","))
    noise = int(options.get("noise", "2"))
    pictures = int(options.get("pictures", "2"))
    qp_step = int(options.get("qp_step", "0"))
    weights = dict(INTER_WEIGHTS, intra=float(options.get("intra", INTER_WEIGHTS["intra"])))
    columns = (width + CTU - 1) // CTU
    rows = (height + CTU - 1) // CTU

    # Move the QP of each CTU around the slice QP
    low = -6 * (bitdepth - 8)
    ctu_qps = [min(max(qp + qp_step * (address % 5 - 2), low), 51) for address in range(columns * rows)]

    # Keep every CTU's reconstruction result as the encoder makes it
    results = []
    rec_ctu = rec.rec_ctu

    def capture(*arguments, **keywords):
        result = rec_ctu(*arguments, **keywords)
        results.append(result)
        return result

    rec.rec_ctu = capture
    sources = [planes]
    for number in range(1, pictures):
        sources.append(moved_picture(rng, sources[-1], shift, noise, bitdepth))

    reference = None
    try:
        for number, source in enumerate(sources):
            motion_map = MotionMap(width, height)

            def decide(column, row, qp, cand, motion, neighbors):
                x0, y0 = CTU * column, CTU * row
                if motion is None:
                    leaves = random_leaves(rng, x0, y0, CTU, width, height, "random", mode_pool, uniform)
                else:
                    leaves = inter_leaves(rng, x0, y0, CTU, width, height, mode_pool, motion_map, style, uniform,
                                          (4 * shift[0], 4 * shift[1]), weights)
                return {"words": words_of(leaves, x0, y0), "r_ctu": 0, "passes": (0, 0, 0), "md_passes": 0,
                        "t_end": 0, "b_eff": 0}

            use_model = style == "model" and reference is not None
            index = (pic_index + number) % 256
            began = len(results)
            coded = encoder.encode_picture(source, width, height, bitdepth, qp, pic_index=index, reference=reference,
                                           ctu_qps=ctu_qps, decide=None if use_model else decide)
            if len(results) - began != columns * rows:
                raise AssertionError("the encoder did not code every CTU once")
            for ctu, result in zip(coded["ctus"], results[began:]):
                x0, y0 = CTU * ctu["column"], CTU * ctu["row"]
                w, h = min(CTU, width - x0), min(CTU, height - y0)
                last = int(ctu["address"] == columns * rows - 1)
                desc = descriptor(ctu["address"], ctu["column"], ctu["row"], ctu["qp"], w, h, index,
                                  int(ctu["address"] == 0), last, columns, int(reference is None))
                writer.ctu(result, desc, x0, y0, ctu["decision"], width, height)
                inter = sum(1 for cu in result["cus"] if "coded" in cu)
                progress(f"picture {number} CTU {ctu['address']}: QP {ctu['qp']}, {len(result['cus'])} CUs "
                         f"({inter} inter), {len(result['records'])} records, next predicted QP {result['qp_last']}")
            reference = coded["recon"]
    finally:
        rec.rec_ctu = rec_ctu


if __name__ == "__main__":
    main()
