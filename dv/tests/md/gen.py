#!/usr/bin/env python3
# Mode-decision vectors from the reference model

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from jvmodel import intra, ipre, md, transform  # noqa: E402

SIZE_CODE = {4: 0, 8: 1, 16: 2, 32: 3}


def plusargs(arguments):
    options = {}
    for argument in arguments:
        if argument.startswith("+"):
            key, _, value = argument[1:].partition("=")
            options[key] = value
    return options


def picture(rng, width, height, bitdepth, content):
    """Source planes of one picture: noise, smooth gradients with texture, or a mix of both."""
    top = (1 << bitdepth) - 1
    planes = []
    for plane_width, plane_height in ((width, height), (width // 2, height // 2), (width // 2, height // 2)):
        if content == "noise":
            plane = rng.integers(0, top + 1, (plane_height, plane_width))
        else:
            y, x = np.mgrid[0:plane_height, 0:plane_width]
            angle = rng.uniform(0, 2 * np.pi)
            ramp = (np.cos(angle) * x + np.sin(angle) * y) * rng.uniform(0.5, 3.0)
            wave = rng.uniform(5, 40) * np.sin(x / rng.uniform(3, 20) + y / rng.uniform(3, 20))
            plane = ramp + wave + rng.uniform(0.2, 0.8) * top + rng.normal(0, 2, (plane_height, plane_width))
            if content == "mix":
                noisy = rng.integers(0, top + 1, (plane_height, plane_width))
                mask = ((x // 24 + y // 24) % 3) == 0
                plane = np.where(mask, noisy, plane)
            plane = np.clip(np.round(plane), 0, top).astype(np.int64)
        planes.append(plane.astype(np.int64))
    return planes


def beats_of(blocks, user, last_block):
    """Row beats of one engine block (a TU, or a pair of 4x4 TUs) with their control words."""
    size = blocks[0].shape[0]
    rows = transform.row_beats(blocks)
    out = []
    for index, beat in enumerate(rows):
        last = index == len(rows) - 1
        ctrl = SIZE_CODE[size] | (user["dst"] << 2) | (int(last) << 3) | (user["chroma"] << 4) \
            | (int(last_block) << 5) | (int(size == 4) << 6)
        out.append(f"{ctrl:02x} {transform.beat_hex(beat)}")
    return out


def evaluation_order(result, root):
    """Evaluations of the CTU in issue order: pass 1 and 2 in post-order, pass 3 by size in z-order."""
    nodes = result["nodes"]
    by_place = {(node.x, node.y, node.size): node for node in nodes}
    passes = result["passes"]
    order = [(node, node.candidates[0], md.LARGEST, True) for node in nodes]
    second = [node for node in nodes if node.candidates[0]["kind"] != "nxn"][:passes[1]]
    order += [(node, node.candidates[0], md.SPLIT, False) for node in second]
    third = [by_place[(node.x, node.y, node.size)] for size in (8, 16, 32, 64) for node in md.z_order(root)
             if node.inside and node.size == size][:passes[2]]
    order += [(node, node.candidates[1], md.LARGEST, True) for node in third]
    return order


def expected_beats(ctx, result, root):
    lines = []
    for node, candidate, variant, chroma in evaluation_order(result, root):
        blocks = []
        for x, y, size, mode in md.luma_tus(node, candidate, variant):
            pred = md.source_prediction(ctx, 0, x, y, size, mode)
            blocks.append((ctx.src[0][y:y + size, x:x + size] - pred, size, 0))
        if chroma:
            for cidx in (1, 2):
                for x, y, size, mode in md.chroma_tus(node, candidate):
                    pred = md.source_prediction(ctx, cidx, x, y, size, mode)
                    blocks.append((ctx.src[cidx][y:y + size, x:x + size] - pred, size, 1))

        # Pair the 4x4 TUs in order, luma with luma and Cb with Cr
        groups = []
        index = 0
        while index < len(blocks):
            if blocks[index][1] == 4:
                groups.append(blocks[index:index + 2])
                index += 2
            else:
                groups.append(blocks[index:index + 1])
                index += 1
        for number, group in enumerate(groups):
            size = group[0][1]
            user = {"dst": int(group[0][2] == 0 and size == 4), "chroma": group[0][2]}
            lines += beats_of([block for block, _, _ in group], user, number == len(groups) - 1)
    return lines


def main():
    rundir = sys.argv[1]
    options = plusargs(sys.argv[2:])
    seed = int(options.get("seed", "1"))
    width = int(options.get("width", "128"))
    height = int(options.get("height", "64"))
    bitdepth = int(options.get("bits", "8"))
    budget = int(options.get("budget", "2900"))
    content = options.get("content", "noise")
    inter = int(options.get("inter", "0"))
    qps = [int(value) for value in options.get("qp", "22").split(",")]
    rng = np.random.default_rng(seed)

    planes = picture(rng, width, height, bitdepth, content)
    columns = (width + 63) // 64
    rows = (height + 63) // 64
    print(f"gen: {width}x{height} at {bitdepth} bits, {content}, QP {qps}, budget {budget}, "
          f"{'P' if inter else 'I'} picture, {columns * rows} CTUs", flush=True)

    os.makedirs(rundir, exist_ok=True)
    with open(os.path.join(rundir, "md_planes.hex"), "w") as handle:
        for plane in planes:
            for value in plane.flat:
                handle.write(f"{int(value):03x}\n")

    neighbors = md.NeighborMap(width, height)
    cand_words = []
    decision_words = []
    table = []
    beat_lines = []
    for row in range(rows):
        for column in range(columns):
            number = row * columns + column
            qp = qps[number % len(qps)]
            cand = ipre.ipre_ctu(planes[0], width, height, column, row, bitdepth)
            result = md.md_ctu(planes[0], planes[1], planes[2], width, height, column, row, bitdepth, qp, budget,
                               cand, is_p=bool(inter), neighbors=neighbors)
            ctx = md.Context(planes[0], planes[1], planes[2], width, height, column, row, bitdepth, qp,
                             md.normalize_candidates(cand), bool(inter), neighbors)
            root = md.Node(ctx.x0, ctx.y0, 64, width, height)
            beats = expected_beats(ctx, result, root)
            cand_words += [entry["word"] for entry in cand]
            decision_words += result["words"]
            beat_lines += beats
            w = min(64, width - 64 * column)
            h = min(64, height - 64 * row)
            table.append(f"{column} {row} {qp} {w} {h} {result['r_ctu']} {result['md_passes']} {result['t_end']} "
                         f"{result['b_eff']} {len(beats)}")
            print(f"gen: CTU {number} ({column}, {row}) QP {qp}: passes {result['passes']}, t_end {result['t_end']}, "
                  f"B_eff {result['b_eff']}, R_ctu {result['r_ctu']}, {len(beats)} engine beats, "
                  f"{len(result['cus'])} leaf CUs", flush=True)

    ipre.write_hex(cand_words, os.path.join(rundir, "md_cand.hex"), ipre.CAND_W)
    ipre.write_hex(decision_words, os.path.join(rundir, "md_words.hex"), md.DEC_W)
    with open(os.path.join(rundir, "md_beats.hex"), "w") as handle:
        handle.write("\n".join(beat_lines) + "\n")
    with open(os.path.join(rundir, "md_config.txt"), "w") as handle:
        handle.write(f"{width} {height} {bitdepth} {budget} {inter} {columns * rows}\n")
        handle.write("\n".join(table) + "\n")


if __name__ == "__main__":
    main()
