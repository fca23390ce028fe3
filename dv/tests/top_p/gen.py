#!/usr/bin/env python3
# Clip, expected outputs and expected motion words of one top-level P-picture run

import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from jvmodel import clips, encoder, ipre, md, motion, rec  # noqa: E402
from jvmodel.tables import MD_CLOSE_CYCLES  # noqa: E402

CTU = 64

# Flips of the pan clip, whose content moves up and left, so that the vectors leave at each corner
CORNERS = {"br": (False, False), "bl": (True, False), "tr": (False, True), "tl": (True, True)}


def plusargs(arguments):
    options = {}
    for argument in arguments:
        if argument.startswith("+"):
            key, _, value = argument[1:].partition("=")
            options[key] = value
    return options


def progress(text):
    print(f"gen.py: {text}", flush=True)


def flip(planes, corner):
    across, down = CORNERS[corner]
    result = []
    for plane in planes:
        plane = np.asarray(plane, dtype=np.int64)
        if across:
            plane = plane[:, ::-1]
        if down:
            plane = plane[::-1, :]
        result.append(np.ascontiguousarray(plane))
    return result


def make_source(folder, kind, width, height, bitdepth, frames, step, corner, seed):
    """Write source.yuv with the pictures of the run, frame k of the clip taken as picture k / step."""
    raw = os.path.join(folder, "clip.yuv")
    clips.make_clip(kind, width, height, bitdepth, (frames - 1) * step + 1, raw, seed)
    source = os.path.join(folder, "source.yuv")
    for number in range(frames):
        planes = clips.read_frame(raw, width, height, bitdepth, number * step)
        if corner:
            planes = flip(planes, corner)
        clips.write_frame(source, planes, bitdepth, append=number > 0)
    os.remove(raw)
    return source


def p_figures(width, height, column, row, bitdepth, t_end, kind):
    """Busy-cycle figures of a CTU of a P picture from the schedule table of the encoding specification."""
    figures = encoder.stage_figures(width, height, column, row, bitdepth, t_end)
    if kind == "intra":
        return figures
    w = min(CTU, width - CTU * column)
    h = min(CTU, height - CTU * row)
    n16 = (w // 16) * (h // 16)
    n32 = (w // 32) * (h // 32)
    n64 = 1 if w == CTU and h == CTU else 0
    groups = -(-w // 16) * -(-h // 16)
    figures["search"] = max(figures["search"], 1625 + 69)
    figures["refine"] = 64 + 578 * -(-h // 16)
    figures["decide"] = max(22 * (groups + n16 + 4 * n32 + 16 * n64), t_end + MD_CLOSE_CYCLES)
    return figures


def encode_p_picture(src, width, height, bitdepth, qp, budget, index, since_intra, number):
    """A P picture whose CTUs are all decided from their intra candidates with the header bits of a P picture."""
    planes = [np.asarray(plane, dtype=np.int64) for plane in src]
    columns, rows = encoder.ctu_grid(width, height)
    neighbors = md.NeighborMap(width, height)
    state = rec.PictureState(width, height, bitdepth)
    records = [rec.pic_start_record(width, height, bitdepth, index, qp, inter=True, since_intra=since_intra)]
    side = []
    done = []
    ctus = []
    qp_pred = qp
    for row in range(rows):
        for column in range(columns):
            began = time.monotonic()
            address = row * columns + column
            cand = ipre.ipre_ctu(planes[0], width, height, column, row, bitdepth)
            decision = md.md_ctu(planes[0], planes[1], planes[2], width, height, column, row, bitdepth, qp, budget,
                                 cand, is_p=True, neighbors=neighbors)
            coded = rec.rec_ctu(state, planes, column, row, decision["words"], qp, qp_pred, index)
            records += coded["records"]
            side.append(coded["side"])
            done.append(coded["done"])
            ctus.append({
                "address": address, "qp": qp, "qp_last": coded["qp_last"], "beats": len(coded["records"]),
                "md_passes": decision["md_passes"], "decision": list(decision["words"]),
                "stages": p_figures(width, height, column, row, bitdepth, decision["t_end"], "open"),
            })
            qp_pred = coded["qp_last"]
            progress(f"picture {number}: CTU {address} ({column}, {row}): {len(coded['cus'])} CUs, "
                     f"{len(coded['records'])} records, {time.monotonic() - began:.1f} s")
    records.append(rec.pic_end_record(index, len(ctus)))
    recon = [plane.copy() for plane in state.recon]
    return {"width": width, "height": height, "bitdepth": bitdepth, "slice_qp": qp, "pic_index": index,
            "budget": budget, "records": records, "recon": recon, "side": side, "done": done, "ctus": ctus}


def write_words(path, words, digits):
    with open(path, "w") as handle:
        handle.writelines(f"{int(word):0{digits}x}\n" for word in words)


def main():
    if len(sys.argv) < 2:
        print("usage: gen.py RUNDIR [+name=value ...]")
        return 2
    folder = sys.argv[1]
    options = plusargs(sys.argv[2:])
    kind = options.get("clip", "pan")
    corner = options.get("corner", "")
    if corner and corner not in CORNERS:
        print(f"gen.py: no corner {corner}")
        return 2
    width = int(options.get("width", "128"))
    height = int(options.get("height", "64"))
    bitdepth = int(options.get("bitdepth", "8"))
    qp = int(options.get("qp", "22"))
    budget = int(options.get("budget", "2900"))
    seed = int(options.get("seed", "1"))
    scenario = options.get("scenario", "normal")
    if scenario not in ("normal", "abort"):
        print(f"gen.py: no scenario {scenario}")
        return 2
    frames = 3 if scenario == "abort" else int(options.get("frames", "3"))
    step = int(options.get("step", "1"))
    os.makedirs(folder, exist_ok=True)

    source = make_source(folder, kind, width, height, bitdepth, frames, step, corner, seed)
    progress(f"{kind} clip {corner or ''} {width}x{height}, {bitdepth} bits, {frames} pictures, "
             f"clip frames {step} apart")

    # Picture 0 is an I picture, every later one a P picture on the reconstruction of the one before
    reference = None
    with open(os.path.join(folder, "plan.txt"), "w") as handle:
        handle.write(f"pictures {frames}\n")
        for number in range(frames):
            began = time.monotonic()
            src = clips.read_frame(source, width, height, bitdepth, number)
            # The abort leaves no valid reference, so the P command after it runs as an I picture
            forced = scenario == "abort" and number == 2
            if reference is None or forced:
                result = encoder.encode_picture(src, width, height, bitdepth, qp, budget, number,
                                                forced_intra=forced,
                                                progress=lambda text: progress(f"picture {number}: {text}"))
                motion_words = None
            else:
                result = encode_p_picture(src, width, height, bitdepth, qp, budget, number, number, number)
                ref = motion.Reference(reference[0], reference[1], reference[2], bitdepth)
                motion_words = motion.picture_motion(src, ref, qp, bitdepth,
                                                     progress=lambda text: progress(f"picture {number}: {text}"))
            encoder.write_expected(result, folder, f"pic{number}_")

            # Motion words at the rings, zero for every CTU of an I picture
            count = len(result["ctus"])
            if motion_words is None:
                imv = [0] * (count * (motion.PU_COUNT + 1))
                fmv = [0] * (count * motion.PU_COUNT)
            else:
                imv = [word for entry in motion_words for word in entry["imv_words"]]
                fmv = [word for entry in motion_words for word in entry["fmv_words"]]
            write_words(os.path.join(folder, f"pic{number}_imv.hex"), imv, 10)
            write_words(os.path.join(folder, f"pic{number}_fmv.hex"), fmv, 13)
            reads = motion.window_fetch_bytes(width, height, bitdepth) if motion_words is not None else 0
            handle.write(f"picture {number} {number} {number} {count} {len(result['records'])} "
                         f"{1 if motion_words is not None or forced else 0} {reads}\n")
            valid = sum(1 for word in fmv if word & 1)
            progress(f"picture {number} ({'P' if motion_words is not None else 'I'}): {len(result['records'])} "
                     f"records, {valid} fractional vectors, {time.monotonic() - began:.1f} s")
            reference = result["recon"]
    return 0


if __name__ == "__main__":
    sys.exit(main())
