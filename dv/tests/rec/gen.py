#!/usr/bin/env python3
# RECON core vectors: picture, decision words, expected reconstruction, levels and CU events

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from jvmodel import motion, rec  # noqa: E402

CTU = 64
PRED_SKIP = 0
PRED_MERGE = 1
PRED_AMVP = 2
PRED_INTRA = 3
PRED_INTRA_NXN = 4
RANGE_X = 512
RANGE_Y = 192


def plusargs(arguments):
    options = {}
    for argument in arguments:
        if argument.startswith("+"):
            key, _, value = argument[1:].partition("=")
            options[key] = value
    return options


def progress(text):
    print(f"gen.py: {text}", flush=True)


# Pictures
def make_picture(rng, kind, width, height, bitdepth):
    full = (1 << bitdepth) - 1
    planes = []
    for scale in (1, 2, 2):
        w, h = width // scale, height // scale
        y, x = np.mgrid[0:h, 0:w]
        if kind == "noise":
            plane = rng.integers(0, full + 1, (h, w))
        elif kind == "flat":
            plane = np.full((h, w), int(rng.integers(0, full + 1)))
        elif kind == "smooth":
            plane = (x * full // max(w - 1, 1) + y * full // max(h - 1, 1)) // 2
            plane = plane + rng.integers(-2, 3, (h, w))
        elif kind == "extreme":
            plane = np.where(rng.random((h, w)) < 0.5, 0, full)
        else:
            # Blocks, edges and texture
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


def pack_word(size, pred, tu_split, modes, mv=(0, 0), merge_idx=0):
    word = (size.bit_length() - 4) | (pred << 2) | (tu_split << 5) | (merge_idx << 6)
    word |= (mv[0] & 0xFFFF) << 8 | (mv[1] & 0xFFFF) << 24
    for k in range(4):
        word |= modes[k] << (40 + 6 * k)
    return word


class InterChoice:
    """Random inter predictions and vectors of a P picture.

    motion is "random" (any allowed vector, often at the range limits), "corners" (every vector points at the
    nearest picture corner, at the range limit with a random fraction) or "small" (within 16 samples).
    share is the fraction of CUs that are inter.
    """

    def __init__(self, rng, width, height, motion_style, share):
        self.rng = rng
        self.width = width
        self.height = height
        self.style = motion_style
        self.share = share

    def vector(self, x, y, size):
        rng = self.rng
        if self.style == "corners":
            sign_x = -1 if x + size // 2 < self.width // 2 else 1
            sign_y = -1 if y + size // 2 < self.height // 2 else 1
            mvx = sign_x * (RANGE_X - int(rng.integers(0, 8)))
            mvy = sign_y * (RANGE_Y - int(rng.integers(0, 8)))
        elif self.style == "small":
            mvx = int(rng.integers(-64, 65))
            mvy = int(rng.integers(-64, 65))
        else:
            pick = rng.random()
            if pick < 0.2:
                mvx = int(rng.choice([-RANGE_X, RANGE_X, -RANGE_X + 1, RANGE_X - 1, -RANGE_X + 3, RANGE_X - 5]))
                mvy = int(rng.choice([-RANGE_Y, RANGE_Y, -RANGE_Y + 1, RANGE_Y - 1, -RANGE_Y + 3, RANGE_Y - 5]))
            else:
                mvx = int(rng.integers(-RANGE_X, RANGE_X + 1))
                mvy = int(rng.integers(-RANGE_Y, RANGE_Y + 1))
        return mvx, mvy

    def leaf(self, x, y, size, tu_split):
        """An inter leaf, or None for an intra one."""
        if self.rng.random() >= self.share:
            return None
        pred = int(self.rng.choice([PRED_SKIP, PRED_MERGE, PRED_AMVP]))
        return dict(x=x, y=y, size=size, pred=pred, tu_split=tu_split, modes=[0, 0, 0, 0],
                    mv=self.vector(x, y, size), merge_idx=int(self.rng.integers(0, 3)))


def random_leaves(rng, x, y, size, width, height, style, mode_pool, uniform=(8, 0), inter=None):
    """Leaf CUs of a random coding quadtree, in z-order."""
    inside = x + size <= width and y + size <= height
    if size > 8:
        if not inside:
            split = True
        elif style in ("all4x4", "all8x8"):
            split = True
        elif style == "uniform":
            split = size > uniform[0]
        else:
            split = rng.random() < {64: 0.5, 32: 0.6, 16: 0.55}[size]
        if split:
            leaves = []
            half = size // 2
            for k in range(4):
                cx, cy = x + half * (k & 1), y + half * (k >> 1)
                if cx < width and cy < height:
                    leaves += random_leaves(rng, cx, cy, half, width, height, style, mode_pool, uniform, inter)
            return leaves
    if inter is not None:
        tu_split = {"all4x4": 1, "all8x8": 0, "uniform": uniform[1]}.get(style, int(rng.random() < 0.4))
        chosen = inter.leaf(x, y, size, tu_split)
        if chosen is not None:
            return [chosen]
    if style == "all4x4":
        nxn = rng.random() < 0.5
    elif style in ("all8x8", "uniform"):
        nxn = False
    else:
        nxn = size == 8 and rng.random() < 0.35
    if nxn:
        modes = [mode_pool() for _ in range(4)]
        return [dict(x=x, y=y, size=size, pred=PRED_INTRA_NXN, tu_split=0, modes=modes)]
    tu_split = {"all4x4": 1, "all8x8": 0, "uniform": uniform[1]}.get(style, int(rng.random() < 0.4))
    return [dict(x=x, y=y, size=size, pred=PRED_INTRA, tu_split=tu_split, modes=[mode_pool(), 0, 0, 0])]


def words_of(leaves, x0, y0):
    words = [0] * 64
    for cu in leaves:
        word = pack_word(cu["size"], cu["pred"], cu["tu_split"], cu["modes"], cu.get("mv", (0, 0)),
                         cu.get("merge_idx", 0))
        for block in range(64):
            bx, by = deinterleave(block)
            x, y = x0 + 8 * bx, y0 + 8 * by
            if cu["x"] <= x < cu["x"] + cu["size"] and cu["y"] <= y < cu["y"] + cu["size"]:
                words[block] = word
    return words


def md_leaves(planes, width, height, cx, cy, bitdepth, qp, neighbors, inter=None):
    from jvmodel import ipre, md
    cand = ipre.ipre_ctu(planes[0], width, height, cx, cy, bitdepth)
    result = md.md_ctu(planes[0], planes[1], planes[2], width, height, cx, cy, bitdepth, qp, md.MD_BUDGET_MAX,
                       cand, neighbors=neighbors, inter=inter)
    leaves = [dict(x=cu["x"], y=cu["y"], size=cu["size"], pred=cu["pred"], tu_split=cu["tu_split"],
                   modes=list(cu["modes"])) for cu in result["cus"]]
    return leaves, result["words"]


# Expected values of one CTU from the RECON model
def expected_ctu(state, planes, cx, cy, words, qp, qp_pred):
    """Levels per plane of the CTU, CU events in z-order and the model's CTU result."""
    result = rec.rec_ctu(state, planes, cx, cy, words, qp, qp_pred, 0)
    x0, y0 = CTU * cx, CTU * cy
    levels = [np.zeros((64, 64), dtype=np.int64), np.zeros((32, 32), dtype=np.int64),
              np.zeros((32, 32), dtype=np.int64)]
    cbf = {}
    for tu in result["tus"]:
        cidx, x, y, n = tu["cidx"], tu["x"], tu["y"], tu["size"]
        scale = 0 if cidx == 0 else 1
        ox, oy = x0 >> scale, y0 >> scale
        levels[cidx][y - oy:y - oy + n, x - ox:x - ox + n] = tu["levels"]
        # The TU belongs to the CU that holds its luma position
        lx, ly = x << scale, y << scale
        owner = next(cu for cu in result["cus"]
                     if cu["x"] <= lx < cu["x"] + cu["size"] and cu["y"] <= ly < cu["y"] + cu["size"])
        bits = cbf.setdefault((owner["x"], owner["y"]), [[], [], []])
        bits[cidx].append(tu["nonzero"])
    events = []
    for cu in result["cus"]:
        # A skip decision has no TUs, so its flags are zero
        bits = cbf.get((cu["x"], cu["y"]), [[], [], []])
        flags = [sum(bit << k for k, bit in enumerate(bits[cidx])) for cidx in range(3)]
        modes = sum(cu["modes"][k] << (6 * k) for k in range(4))

        # The vector passes from the decision word
        word = words[z_block((cu["x"] - x0) // 8, (cu["y"] - y0) // 8)]
        fields = rec.unpack(rec.DEC_LAYOUT, word)
        events.append(((cu["x"] - x0) // 8, (cu["y"] - y0) // 8, cu["size"].bit_length() - 1, cu["pred"],
                       cu["tu_split"], modes, flags[0], flags[1], flags[2], fields["mv_x"] & 0xFFFF,
                       fields["mv_y"] & 0xFFFF))
    return levels, events, result


def z_block(bx, by):
    block = 0
    for bit in range(3):
        block |= ((bx >> bit) & 1) << (2 * bit) | ((by >> bit) & 1) << (2 * bit + 1)
    return block


def write_plane(handle, plane, digits):
    for value in np.asarray(plane).flat:
        handle.write(f"{int(value) & ((1 << (4 * digits)) - 1):0{digits}x}\n")


def main():
    rundir = sys.argv[1]
    options = plusargs(sys.argv[2:])
    seed = int(options.get("seed", "1"))
    width = int(options.get("width", "128"))
    height = int(options.get("height", "64"))
    bitdepth = int(options.get("bits", "8"))
    qp = int(options.get("qp", "22"))
    qp_step = int(options.get("qp_step", "0"))
    kind = options.get("content", "pattern")
    style = options.get("decisions", "random")
    constrained = int(options.get("constrained", "0"))
    uniform = (int(options.get("cu_size", "8")), int(options.get("tu_split", "0")))
    inter_picture = int(options.get("inter", "0"))
    motion_style = options.get("motion", "random")
    inter_share = float(options.get("inter_share", "0.7"))
    rng = np.random.default_rng(seed)
    low = -6 * (bitdepth - 8)
    if width % 8 or height % 8 or not low <= qp <= 51:
        raise SystemExit(f"gen.py: bad picture {width}x{height} or QP {qp}")

    cols = (width + CTU - 1) // CTU
    rows = (height + CTU - 1) // CTU
    progress(f"{width}x{height}, {bitdepth} bits, QP {qp} step {qp_step}, {kind} content, {style} decisions, "
             f"seed {seed}, {cols * rows} CTUs")
    # A P picture predicts from a reference; pan content is the reference moved and slightly changed
    reference = None
    if inter_picture:
        ref_planes = make_picture(rng, options.get("ref_content", "pattern"), width, height, bitdepth)
        reference = motion.Reference(*ref_planes, bitdepth)
        progress(f"P picture, {motion_style} vectors, {inter_share:.2f} of the CUs inter")
    if kind == "pan" and reference is not None:
        dx, dy = int(options.get("pan_x", "5")), int(options.get("pan_y", "-3"))
        full = (1 << bitdepth) - 1
        planes = []
        for scale, plane in zip((1, 2, 2), ref_planes):
            h, w = plane.shape
            moved = motion.Reference._region(plane, dy // scale, dx // scale, h, w)
            planes.append(np.clip(moved + rng.integers(-2, 3, (h, w)), 0, full).astype(np.int64))
    else:
        planes = make_picture(rng, kind, width, height, bitdepth)

    # Visit all 35 modes in turn, then at random
    counter = [0]

    def mode_pool():
        counter[0] += 1
        return counter[0] - 1 if counter[0] <= 35 else int(rng.integers(0, 35))

    state = rec.PictureState(width, height, bitdepth, constrained_intra=bool(constrained), reference=reference)
    qp_pred = qp
    neighbors = None
    qps = [min(51, max(low, qp + qp_step * (n % 5 - 2))) for n in range(cols * rows)]
    inter = None
    entries = None
    if style == "md":
        from jvmodel import md
        neighbors = md.NeighborMap(width, height)
        if reference is not None:
            entries = motion.picture_motion(planes, reference, qps, bitdepth)
    elif reference is not None:
        inter = InterChoice(rng, width, height, motion_style, inter_share)

    ctus = []
    for cy in range(rows):
        for cx in range(cols):
            x0, y0 = CTU * cx, CTU * cy
            ctu_qp = qps[cy * cols + cx]
            if style == "md":
                motion_data = None
                if entries is not None:
                    motion_data = md.inter_ctu(reference, entries[cy * cols + cx])
                leaves, words = md_leaves(planes, width, height, cx, cy, bitdepth, ctu_qp, neighbors, motion_data)
            else:
                leaves = random_leaves(rng, x0, y0, CTU, width, height, style, mode_pool, uniform, inter)
                words = words_of(leaves, x0, y0)
            levels, events, result = expected_ctu(state, planes, cx, cy, words, ctu_qp, qp_pred)
            qp_pred = result["qp_last"]
            ctus.append((cx, cy, ctu_qp, words, levels, events, result))
            kinds = [sum(1 for cu in result["cus"] if cu["pred"] == pred) for pred in range(5)]
            progress(f"CTU ({cx}, {cy}) QP {ctu_qp}: {len(events)} CUs, skip {kinds[0]} merge {kinds[1]} "
                     f"AMVP {kinds[2]} intra {kinds[3] + kinds[4]}")

    if any((plane < 0).any() for plane in state.recon):
        raise SystemExit("gen.py: the model left samples unreconstructed")

    with open(os.path.join(rundir, "rec_params.txt"), "w") as handle:
        handle.write(f"{width} {height} {bitdepth} {constrained} {cols} {rows} {qp & 0x7f:x} {inter_picture}\n")
        for cx, cy, ctu_qp, *_ in ctus:
            handle.write(f"{ctu_qp & 0x7f:x}\n")
    with open(os.path.join(rundir, "rec_src.hex"), "w") as handle:
        for plane in planes:
            write_plane(handle, plane, 3)
    if reference is not None:
        with open(os.path.join(rundir, "rec_ref.hex"), "w") as handle:
            for plane in ref_planes:
                write_plane(handle, plane, 3)
    with open(os.path.join(rundir, "rec_recon.hex"), "w") as handle:
        for plane in state.recon:
            write_plane(handle, plane, 3)
    with open(os.path.join(rundir, "rec_dec.hex"), "w") as handle:
        for ctu in ctus:
            for word in ctu[3]:
                handle.write(f"{word:016x}\n")
    with open(os.path.join(rundir, "rec_levels.hex"), "w") as handle:
        for ctu in ctus:
            for plane in ctu[4]:
                write_plane(handle, plane, 4)
    with open(os.path.join(rundir, "rec_cus.hex"), "w") as handle:
        for ctu in ctus:
            handle.write(f"{len(ctu[5]):x}\n")
            for event in ctu[5]:
                handle.write(" ".join(f"{value:x}" for value in event) + "\n")

    # Records and side data of each CTU, for the RECON top with its syntax side
    with open(os.path.join(rundir, "rec_records.hex"), "w") as handle:
        for ctu in ctus:
            for kind, data, last in ctu[6]["records"]:
                handle.write(f"{kind:x} {last:x} {data:032x}\n")
    with open(os.path.join(rundir, "rec_side.hex"), "w") as handle:
        for ctu in ctus:
            side = ctu[6]["side"]
            for part in range(8):
                handle.write(f"{int.from_bytes(side[16 * part:16 * part + 16], 'little'):032x}\n")
    progress("vectors written")


if __name__ == "__main__":
    main()
