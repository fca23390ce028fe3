#!/usr/bin/env python3
# Mode-decision vectors from the reference model

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from jvmodel import cost, intra, ipre, md, motion, transform  # noqa: E402

SIZE_CODE = {4: 0, 8: 1, 16: 2, 32: 3}
KIND_CODE = {"open": 0, "clean": 1, "intra": 2}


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


def reference(rng, planes, bitdepth, content, kind, pan):
    """Reference planes: the source panned by an even luma vector, an unrelated picture, or noise."""
    top = (1 << bitdepth) - 1
    if kind == "pan":
        out = []
        for plane, scale in zip(planes, (1, 2, 2)):
            rows, columns = plane.shape
            ys = np.clip(np.arange(rows)[:, None] - pan[1] // scale, 0, rows - 1)
            xs = np.clip(np.arange(columns)[None, :] - pan[0] // scale, 0, columns - 1)
            moved = plane[ys, xs] + rng.integers(-2, 3, plane.shape)
            out.append(np.clip(moved, 0, top).astype(np.int64))
        return out
    height, width = planes[0].shape
    return picture(rng, width, height, bitdepth, "noise" if kind == "noise" else content)


def block_lines(samples):
    """8x8 blocks of one plane of a prediction in raster order, each as one 640-bit hex line."""
    size = samples.shape[0]
    lines = []
    for by in range(max(size // 8, 1)):
        for bx in range(max(size // 8, 1)):
            block = np.zeros((8, 8), dtype=np.int64)
            part = samples[8 * by:8 * by + 8, 8 * bx:8 * bx + 8]
            block[:part.shape[0], :part.shape[1]] = part
            word = 0
            for index, value in enumerate(block.flat):
                word |= int(value) << (10 * index)
            lines.append(f"{word:0160x}")
    return lines


def prediction_table(planes, ref, bitdepth, number, result, x0, y0):
    """Scores and samples of every inter prediction that the model's decision of one CTU used."""
    keys = []
    for node in result["nodes"]:
        for candidate in node.candidates:
            if candidate["kind"] in ("merge", "amvp"):
                key = (node.x, node.y, node.size, candidate["mv"])
                if key not in keys:
                    keys.append(key)
    rows = []
    lines = []
    for x, y, size, mv in keys:
        luma = motion.luma_pred(ref, x, y, size, size, mv[0], mv[1], bitdepth)
        cb, cr = motion.chroma_pred(ref, x // 2, y // 2, size // 2, size // 2, mv[0], mv[1], bitdepth)
        src_y = planes[0][y:y + size, x:x + size]
        src_cb = planes[1][y // 2:(y + size) // 2, x // 2:(x + size) // 2]
        src_cr = planes[2][y // 2:(y + size) // 2, x // 2:(x + size) // 2]
        rows.append((number, (x - x0) // 8, (y - y0) // 8, size.bit_length() - 4, mv[0], mv[1],
                     int(cost.satd(src_y - luma)), cost.sse(src_y, luma), cost.sse(src_cb, cb),
                     cost.sse(src_cr, cr)))
        lines += block_lines(luma) + block_lines(cb) + block_lines(cr)
    return rows, lines


def candidate_lines(number, result, x0, y0):
    """Merge and AMVP candidates of every CU in post-order with their J_satd and J_skip."""
    lines = []
    for node in result["nodes"]:
        merge = [(0, 0, 0)] * 3
        amvp = (0, 0, 0, 0, 0, 0)
        costs = [0] * 7
        for candidate in node.candidates:
            if candidate["kind"] == "merge":
                merge[candidate["index"]] = (1,) + tuple(candidate["mv"])
                costs[candidate["index"]] = candidate["j_satd"]
            elif candidate["kind"] == "amvp":
                amvp = (1,) + tuple(candidate["mv"]) + (candidate["satd"], candidate["mvp_idx"], candidate["r_hdr"])
                costs[6] = candidate["j_satd"]
        for option in node.options:
            if option["variant"] == md.SKIP:
                costs[3 + option["index"]] = option["j"]
        pu = ipre.pu_index(node.size, node.x - x0, node.y - y0)
        fields = (number, pu) + tuple(value for entry in merge for value in entry) + amvp + tuple(costs)
        lines.append(" ".join(str(int(value)) for value in fields))
    return lines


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
    """Evaluations of the CTU in issue order.

    Each CU in post-order takes its pass 1 evaluation and, when its pass 2 check passed, its pass 2 evaluation
    right after it, so both use one prediction. Pass 3 follows by size in z-order. The checks and the time
    counter are those of the pass order, so the model's pass counts give the evaluations.
    """
    nodes = result["nodes"]
    by_place = {(node.x, node.y, node.size): node for node in nodes}
    passes = result["passes"]
    second = {id(node) for node in [node for node in nodes if node.candidates[0]["kind"] != "nxn"][:passes[1]]}
    order = []
    for node in nodes:
        order.append((node, node.candidates[0], md.LARGEST, True))
        if id(node) in second:
            order.append((node, node.candidates[0], md.SPLIT, False))
    third = [by_place[(node.x, node.y, node.size)] for size in (8, 16, 32, 64) for node in md.z_order(root)
             if node.inside and node.size == size][:passes[2]]
    order += [(node, node.candidates[1], md.LARGEST, True) for node in third]
    return order


def expected_beats(ctx, result, root, ref=None):
    lines = []
    for node, candidate, variant, chroma in evaluation_order(result, root):
        blocks = []
        if candidate["kind"] in ("merge", "amvp"):
            mv = candidate["mv"]
            prediction = (motion.luma_pred(ref, node.x, node.y, node.size, node.size, mv[0], mv[1], ctx.bitdepth),)
            prediction += motion.chroma_pred(ref, node.x // 2, node.y // 2, node.size // 2, node.size // 2, mv[0],
                                             mv[1], ctx.bitdepth)
            for x, y, size, _ in md.inter_luma_tus(node, variant):
                part = prediction[0][y - node.y:y - node.y + size, x - node.x:x - node.x + size]
                blocks.append((ctx.src[0][y:y + size, x:x + size] - part, size, 0, 0))
            if chroma:
                for cidx in (1, 2):
                    for x, y, size, _ in md.inter_chroma_tus(node):
                        left = x - node.x // 2
                        top = y - node.y // 2
                        part = prediction[cidx][top:top + size, left:left + size]
                        blocks.append((ctx.src[cidx][y:y + size, x:x + size] - part, size, 1, 0))
        else:
            for x, y, size, mode in md.luma_tus(node, candidate, variant):
                pred = md.source_prediction(ctx, 0, x, y, size, mode)
                blocks.append((ctx.src[0][y:y + size, x:x + size] - pred, size, 0, 1))
            if chroma:
                for cidx in (1, 2):
                    for x, y, size, mode in md.chroma_tus(node, candidate):
                        pred = md.source_prediction(ctx, cidx, x, y, size, mode)
                        blocks.append((ctx.src[cidx][y:y + size, x:x + size] - pred, size, 1, 1))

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
            user = {"dst": int(group[0][2] == 0 and size == 4 and group[0][3]), "chroma": group[0][2]}
            lines += beats_of([block for block, _, _, _ in group], user, number == len(groups) - 1)
    return lines


def write_words(words, path, width):
    digits = (width + 3) // 4
    with open(path, "w") as handle:
        handle.write("".join(f"{int(word):0{digits}x}\n" for word in words))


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
    ref_kind = options.get("ref", "")
    pan = [int(value) for value in options.get("pan", "0,0").split(",")]
    refresh = tuple(int(value) for value in options["refresh"].split(",")) if "refresh" in options else None
    qps = [int(value) for value in options.get("qp", "22").split(",")]
    rng = np.random.default_rng(seed)

    planes = picture(rng, width, height, bitdepth, content)
    columns = (width + 63) // 64
    rows = (height + 63) // 64
    if ref_kind:
        inter = 2
    print(f"gen: {width}x{height} at {bitdepth} bits, {content}, QP {qps}, budget {budget}, "
          f"{'P' if inter else 'I'} picture, {columns * rows} CTUs", flush=True)

    os.makedirs(rundir, exist_ok=True)
    with open(os.path.join(rundir, "md_planes.hex"), "w") as handle:
        for plane in planes:
            for value in plane.flat:
                handle.write(f"{int(value):03x}\n")

    # Search the reference of a P picture with motion
    ctu_motion = None
    ref = None
    if inter == 2:
        ref_planes = reference(rng, planes, bitdepth, content, ref_kind, pan)
        ref = motion.Reference(*ref_planes, bitdepth)
        qp_list = [qps[number % len(qps)] for number in range(columns * rows)]
        print(f"gen: {ref_kind} reference, pan {pan}, refresh {refresh}, motion search started", flush=True)
        ctu_motion = motion.picture_motion(planes, ref, qp_list, bitdepth, refresh=refresh)

    neighbors = md.NeighborMap(width, height)
    cand_words = []
    decision_words = []
    fmv_words = []
    kinds = []
    pred_rows = []
    pred_lines = []
    list_lines = []
    table = []
    beat_lines = []
    for row in range(rows):
        for column in range(columns):
            number = row * columns + column
            qp = qps[number % len(qps)]
            cand = ipre.ipre_ctu(planes[0], width, height, column, row, bitdepth)
            motion_data = None
            if ctu_motion is not None:
                entry = ctu_motion[number]
                motion_data = md.inter_ctu(ref, entry, refresh)
                fmv_words += entry["fmv_words"]
                clean_x = motion_data["clean_x"]
                kinds.append(f"{KIND_CODE[entry['kind']]} {-1 if clean_x is None else clean_x}")
            result = md.md_ctu(planes[0], planes[1], planes[2], width, height, column, row, bitdepth, qp, budget,
                               cand, is_p=bool(inter), neighbors=neighbors, inter=motion_data)
            ctx = md.Context(planes[0], planes[1], planes[2], width, height, column, row, bitdepth, qp,
                             md.normalize_candidates(cand), bool(inter), neighbors)
            root = md.Node(ctx.x0, ctx.y0, 64, width, height)
            beats = expected_beats(ctx, result, root, ref)
            if ctu_motion is not None:
                found, lines = prediction_table(planes, ref, bitdepth, number, result, ctx.x0, ctx.y0)
                first = len(pred_lines)
                for found_row in found:
                    pred_rows.append(found_row + (first,))
                    size = 8 << found_row[3]
                    first += (size // 8) ** 2 + 2 * max(size // 16, 1) ** 2
                pred_lines += lines
                if entry["kind"] != "intra":
                    list_lines += candidate_lines(number, result, ctx.x0, ctx.y0)
            cand_words += [entry["word"] for entry in cand]
            decision_words += result["words"]
            beat_lines += beats
            w = min(64, width - 64 * column)
            h = min(64, height - 64 * row)
            table.append(f"{column} {row} {qp} {w} {h} {result['r_ctu']} {result['md_passes']} {result['t_end']} "
                         f"{result['b_eff']} {len(beats)}")
            inter_cus = sum(1 for record in result["cus"] if record["pred"] <= md.PRED_AMVP)
            print(f"gen: CTU {number} ({column}, {row}) QP {qp}: passes {result['passes']}, t_end {result['t_end']}, "
                  f"B_eff {result['b_eff']}, R_ctu {result['r_ctu']}, {len(beats)} engine beats, "
                  f"{len(result['cus'])} leaf CUs, {inter_cus} inter", flush=True)

    if ctu_motion is not None:
        write_words(fmv_words, os.path.join(rundir, "md_fmv.hex"), motion.FMV_W)
        with open(os.path.join(rundir, "md_motion.txt"), "w") as handle:
            first, count = refresh if refresh is not None else (-1, 0)
            handle.write(f"{len(pred_rows)} {len(pred_lines)} {first} {count}\n")
            handle.write("\n".join(kinds) + "\n")
            handle.write("".join(" ".join(str(value) for value in found_row) + "\n" for found_row in pred_rows))
        with open(os.path.join(rundir, "md_lists.txt"), "w") as handle:
            handle.write(f"{len(list_lines)}\n" + "".join(line + "\n" for line in list_lines))
        with open(os.path.join(rundir, "md_pred.hex"), "w") as handle:
            handle.write("\n".join(pred_lines) + "\n")
        print(f"gen: {len(pred_rows)} predictions, {len(pred_lines)} sample blocks", flush=True)

    ipre.write_hex(cand_words, os.path.join(rundir, "md_cand.hex"), ipre.CAND_W)
    ipre.write_hex(decision_words, os.path.join(rundir, "md_words.hex"), md.DEC_W)
    with open(os.path.join(rundir, "md_beats.hex"), "w") as handle:
        handle.write("\n".join(beat_lines) + "\n")
    with open(os.path.join(rundir, "md_config.txt"), "w") as handle:
        handle.write(f"{width} {height} {bitdepth} {budget} {inter} {columns * rows}\n")
        handle.write("\n".join(table) + "\n")


if __name__ == "__main__":
    main()
