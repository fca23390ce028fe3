#!/usr/bin/env python3
# Syntax-side vectors: level writes, CU and CTU events, expected records and side data from the RECON model

import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from jvmodel import rec  # noqa: E402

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
        for block in range(64):
            bx, by = deinterleave(block)
            x, y = x0 + 8 * bx, y0 + 8 * by
            if cu["x"] <= x < cu["x"] + cu["size"] and cu["y"] <= y < cu["y"] + cu["size"]:
                words[block] = word
    return words


def descriptor(address, column, row, qp, width, height, pic_index, first, last):
    return (address | (column << 16) | (row << 22) | ((qp & 0x7F) << 28) | (width << 35) | (height << 42)
            | (pic_index << 49) | (first << 57) | (last << 58) | (1 << 59))


def level_word(block):
    word = 0
    for lane, level in enumerate(np.asarray(block).reshape(16)):
        word |= (int(level) & 0xFFFF) << (16 * lane)
    return word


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

    state = rec.PictureState(width, height, bitdepth)
    slice_qp = qp_list[0] if qp_list else qp
    qp_pred = slice_qp
    qp_now = slice_qp
    stim = open(os.path.join(rundir, "stim.txt"), "w")
    records = open(os.path.join(rundir, "records.txt"), "w")
    side = open(os.path.join(rundir, "side.txt"), "w")
    total_records = 0
    started = time.time()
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
        stim.write(f"0 {descriptor(address, cx, cy, qp_now, w, h, pic_index, int(address == 0), last):016x}\n")

        # Levels of each CU, then its event
        by_cu = {}
        for tu in result["tus"]:
            scale = 0 if tu["cidx"] == 0 else 1
            lx, ly = tu["x"] << scale, tu["y"] << scale
            owner = next(cu for cu in result["cus"]
                         if cu["x"] <= lx < cu["x"] + cu["size"] and cu["y"] <= ly < cu["y"] + cu["size"])
            by_cu.setdefault((owner["x"], owner["y"]), []).append(tu)
        word_of = {(cu["x"], cu["y"]): cu for cu in leaves}
        for cu in result["cus"]:
            tus = by_cu[(cu["x"], cu["y"])]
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
                        stim.write(f"1 {cidx} {(tu['x'] - ox + bx) // 4} {(tu['y'] - oy + by) // 4} "
                                   f"{level_word(block):064x}\n")
            decided = word_of[(cu["x"], cu["y"])]
            modes = sum(decided["modes"][k] << (6 * k) for k in range(4))
            stim.write(f"2 {(cu['x'] - x0) // 8} {(cu['y'] - y0) // 8} {cu['size'].bit_length() - 1} {cu['pred']} "
                       f"{cu['tu_split']} {modes:06x} {flags[0]:04x} {flags[1]:04x} {flags[2]:04x}\n")
        stim.write("3\n")

        for kind_code, data, tlast in result["records"]:
            records.write(f"{kind_code:x} {tlast} {data:032x}\n")
        total_records += len(result["records"])
        data = result["side"]
        for beat in range(4):
            word = int.from_bytes(data[32 * beat:32 * beat + 32], "little")
            side.write(f"{word:064x}\n")
        qp_pred = result["qp_last"]
        residual = sum(1 for cu in result["cus"] if cu["residual"])
        progress(f"CTU {address}: QP {qp_now}, {len(result['cus'])} CUs ({residual} with residual), "
                 f"{len(result['records'])} records, next predicted QP {qp_pred}")
    stim.close()
    records.close()
    side.close()
    with open(os.path.join(rundir, "cfg.txt"), "w") as handle:
        handle.write(f"{bitdepth == 10:d} {slice_qp & 0x7F:x} {columns * rows} {total_records}\n")
    progress(f"{columns * rows} CTUs, {total_records} records in {time.time() - started:.1f} s")


if __name__ == "__main__":
    main()
