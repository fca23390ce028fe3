#!/usr/bin/env python3
# Clip, expected outputs and expected motion words of one top-level P-picture run

import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from jvmodel import clips, encoder, md, motion  # noqa: E402

# Flips of the pan clip, whose content moves up and left, so that the vectors leave at each corner
CORNERS = {"br": (False, False), "bl": (True, False), "tr": (False, True), "tl": (True, True)}

# Codes of a CU in the CU list, as the testbench reads them
CU_KINDS = {md.PRED_SKIP: 0, md.PRED_MERGE: 1, md.PRED_AMVP: 2}
CU_INTRA = 3
INTER_KINDS = ("merge", "amvp")

SCENARIOS = ("normal", "abort", "reset", "axi_error", "geometry", "ref_first")

# Block-motion clip: the largest full-sample vector component of an 8x8 block, the passes of the 5-tap binomial
# low-pass that turn ffmpeg's noise into smooth texture, and the edge padding that the blocks are copied from
BLOCK_SPREAD = 2
BLOCK_SMOOTHING = 2
BLOCK_PAD = 16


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


def smooth(plane, passes, bitdepth):
    """Low-pass a plane with the binomial (1, 4, 6, 4, 1) in both directions, then stretch it to full range."""
    kernel = (1, 4, 6, 4, 1)
    height, width = plane.shape
    for _ in range(passes):
        padded = np.pad(plane, 2, mode="edge")
        rows = sum(tap * padded[:, i:i + width] for i, tap in enumerate(kernel))
        plane = (sum(tap * rows[i:i + height, :] for i, tap in enumerate(kernel)) + 128) >> 8
    low, high = int(plane.min()), int(plane.max())
    top = (1 << bitdepth) - 1
    return np.clip((plane - low) * top // max(1, high - low), 0, top)


def motion_field(width, height, rng):
    """A full-sample vector for every 8x8 block, never (0, 0) and never that of a block among its left, above,
    above-left, above-right, two-left and two-above neighbors, so that the merge candidates of every CU
    differ."""
    offsets = [(dx, dy) for dy in range(-BLOCK_SPREAD, BLOCK_SPREAD + 1)
               for dx in range(-BLOCK_SPREAD, BLOCK_SPREAD + 1) if (dx, dy) != (0, 0)]
    field = {}
    for by in range(height // 8):
        for bx in range(width // 8):
            taken = {field.get((bx + dx, by + dy))
                     for dx, dy in ((-1, 0), (0, -1), (-1, -1), (1, -1), (-2, 0), (0, -2))}
            choices = [offset for offset in offsets if offset not in taken]
            field[(bx, by)] = choices[int(rng.integers(len(choices)))]
    return field


def move_blocks(planes, field):
    """Copy every 8x8 luma block, and its 4x4 chroma blocks, from the edge-padded planes at its own vector.
    Chroma takes the vector halved and rounded down."""
    result = []
    for number, plane in enumerate(planes):
        scale = 1 if number == 0 else 2
        block = 8 // scale
        padded = np.pad(plane, BLOCK_PAD, mode="edge")
        moved = np.empty_like(plane)
        for (bx, by), (vx, vy) in field.items():
            x, y = bx * block + BLOCK_PAD + vx // scale, by * block + BLOCK_PAD + vy // scale
            moved[by * block:(by + 1) * block, bx * block:(bx + 1) * block] = padded[y:y + block, x:x + block]
        result.append(moved)
    return result


def block_frames(folder, width, height, bitdepth, frames, seed):
    """Smooth texture from ffmpeg's noise clip, each later frame the one before with every 8x8 block moved on
    its own vector."""
    raw = os.path.join(folder, f"noise_{width}x{height}_{bitdepth}.yuv")
    clips.make_clip("noise", width, height, bitdepth, 1, raw, seed)
    planes = [smooth(np.asarray(plane, dtype=np.int64), BLOCK_SMOOTHING, bitdepth)
              for plane in clips.read_frame(raw, width, height, bitdepth, 0)]
    os.remove(raw)
    rng = np.random.default_rng(seed)
    result = [planes]
    for _ in range(1, frames):
        result.append(move_blocks(result[-1], motion_field(width, height, rng)))
    return result


def clip_frames(folder, kind, width, height, bitdepth, frames, step, corner, seed):
    """Frames of the run, frame k of the clip taken as picture k / step."""
    if kind == "blocks":
        return block_frames(folder, width, height, bitdepth, frames, seed)
    raw = os.path.join(folder, f"clip_{width}x{height}_{bitdepth}.yuv")
    clips.make_clip(kind, width, height, bitdepth, (frames - 1) * step + 1, raw, seed)
    result = []
    for number in range(frames):
        planes = clips.read_frame(raw, width, height, bitdepth, number * step)
        if corner:
            planes = flip(planes, corner)
        result.append([np.asarray(plane, dtype=np.int64) for plane in planes])
    os.remove(raw)
    return result


def write_cus(path, result):
    """Write every coded CU of a picture in decoding order: x, y, size, how it is coded and its vector."""
    counts = [0, 0, 0, 0]
    with open(path, "w") as handle:
        for ctu in result["ctus"]:
            for cu in ctu["cus"]:
                kind = CU_KINDS[cu["coded"]] if "coded" in cu else CU_INTRA
                mvx, mvy = cu.get("mv", (0, 0)) if kind != CU_INTRA else (0, 0)
                counts[kind] += 1
                handle.write(f"{cu['x']} {cu['y']} {cu['size']} {kind} {mvx} {mvy}\n")
    return counts


def corner_footprints(result, corner):
    """Inter CUs whose luma footprint, with the 8-tap filter's extent on a fractional component, leaves the
    picture across an edge that meets at the corner, and those that reach past both edges."""
    width, height = result["width"], result["height"]
    edge = 0
    both = 0
    for ctu in result["ctus"]:
        for cu in ctu["cus"]:
            if "coded" not in cu:
                continue
            (mvx, mvy), size = cu["mv"], cu["size"]
            left = cu["x"] + (mvx >> 2) - (3 if mvx & 3 else 0)
            right = cu["x"] + size - 1 + (mvx >> 2) + (4 if mvx & 3 else 0)
            top = cu["y"] + (mvy >> 2) - (3 if mvy & 3 else 0)
            bottom = cu["y"] + size - 1 + (mvy >> 2) + (4 if mvy & 3 else 0)
            across = right >= width if corner[1] == "r" else left < 0
            down = bottom >= height if corner[0] == "b" else top < 0
            edge += int(across or down)
            both += int(across and down)
    return edge, both


class MixRecorder:
    """Keep the request mix of every CTU that the model decides: its CUs, merge candidates (one score request
    each), CUs whose rank 1 candidate is inter, and inter evaluations of passes 1 and 3 (one sample request
    each)."""

    def __init__(self):
        self.ctus = []
        self.decide = md.md_ctu

    def __call__(self, *arguments, **keywords):
        decision = self.decide(*arguments, **keywords)
        inter = keywords.get("inter")
        motion_ctu = inter is not None and inter["kind"] != "intra"
        nodes = decision["nodes"]
        merges = sum(1 for node in nodes for candidate in node.candidates if candidate["kind"] == "merge")
        rank1 = sum(1 for node in nodes if node.candidates[0]["kind"] in INTER_KINDS)
        self.ctus.append({"cus": len(nodes), "merges": merges if motion_ctu else 0,
                          "rank1": rank1 if motion_ctu else 0,
                          "samples": decision["inter_evaluations"] if motion_ctu else 0,
                          "t_end": decision["t_end"]})
        return decision

    def write(self, path, result):
        """Write one line a CTU of the picture just coded and start the next picture."""
        ctus, self.ctus = self.ctus, []
        if len(ctus) != len(result["ctus"]):
            raise AssertionError(f"{len(ctus)} decisions recorded for {len(result['ctus'])} CTUs")
        with open(path, "w") as handle:
            for ctu, summary in zip(ctus, result["ctus"]):
                handle.write(f"{summary['address']} {ctu['cus']} {ctu['merges']} {ctu['rank1']} {ctu['samples']} "
                             f"{ctu['t_end']} {summary['stages']['decide']}\n")
        return ctus


def write_words(path, words, digits):
    with open(path, "w") as handle:
        handle.writelines(f"{int(word):0{digits}x}\n" for word in words)


def geometry_plan(scenario, frames, width, height, bitdepth):
    """Size and bit depth of every picture. The geometry scenario changes the size, then the bit depth."""
    if scenario != "geometry":
        return [(width, height, bitdepth)] * frames
    wider = width + 64
    other = 10 if bitdepth == 8 else 8
    return [(width, height, bitdepth), (wider, height, bitdepth), (wider, height, other), (wider, height, other)]


def refresh_plan(geometries, refresh_width, refresh_first):
    """The commanded (R0, Rw) of every picture: None for the I picture and with refresh off, else a column that
    starts at refresh_first and advances by its width at every P picture, back to 0 past the last column."""
    plan = [None]
    first = refresh_first
    for width, _, _ in geometries[1:]:
        if refresh_width == 0:
            plan.append(None)
            continue
        columns = -(-width // 64)
        if first >= columns:
            first = 0
        plan.append((first, refresh_width))
        first += refresh_width
    return plan


def check_rate_steps(result, number):
    """Fail unless rate control moved the QP at every CTU once its estimates count, which the run relies on."""
    qps = [ctu["qp"] for ctu in result["ctus"]]
    moved = all(qps[k] != qps[k - 1] for k in range(3, len(qps)))
    progress(f"picture {number}: QP per CTU {qps}")
    if len(qps) < 5 or not moved:
        print(f"gen.py: picture {number}: the QP does not change at every CTU from CTU 3 on, so the run does not "
              "exercise rate control across the refresh column")
        return False
    return True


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
    if scenario not in SCENARIOS:
        print(f"gen.py: no scenario {scenario}")
        return 2
    rate_control = int(options.get("rate_control", "0")) != 0
    rate_from = int(options.get("rate_from", "0"))
    picture_bits = int(options.get("pic_bits", "1000000"))
    refresh_width = int(options.get("refresh_width", "0"))
    refresh_first = int(options.get("refresh_first", "0"))
    frames = {"abort": 3, "reset": 3, "geometry": 4}.get(scenario, int(options.get("frames", "3")))
    step = int(options.get("step", "1"))
    os.makedirs(folder, exist_ok=True)

    # Make the frames of every picture size
    geometries = geometry_plan(scenario, frames, width, height, bitdepth)
    sources = {}
    for geometry in sorted(set(geometries)):
        sources[geometry] = clip_frames(folder, kind, *geometry, frames, step, corner, seed)
        progress(f"{kind} clip {corner or ''} {geometry[0]}x{geometry[1]}, {geometry[2]} bits, {frames} pictures, "
                 f"clip frames {step} apart")
    refreshes = refresh_plan(geometries, refresh_width, refresh_first)

    # Record the request mix of every CTU that mode decision decides
    mix = MixRecorder()
    md.md_ctu = mix

    # Command picture 0 as I and every later one as P
    sequence = encoder.Sequence()
    with open(os.path.join(folder, "plan.txt"), "w") as handle:
        handle.write(f"pictures {frames}\n")
        for number in range(frames):
            began = time.monotonic()
            geometry = geometries[number]
            picture_width, picture_height, picture_depth = geometry
            planes = sources[geometry][number]
            clips.write_frame(os.path.join(folder, f"pic{number}_source.yuv"), planes, picture_depth)
            commanded_p = number > 0
            refresh = refreshes[number]
            controlled = rate_control and number >= rate_from
            control = encoder.RateControl(qp, picture_bits, picture_depth) if controlled else None
            options = {
                "budget": budget,
                "progress": lambda text: progress(f"picture {number}: {text}"),
                "rate_control": control,
                "refresh": refresh,
            }

            # Encode the aborted or reset picture outside the sequence. An abort leaves the sequence without a
            # reference, and a reset restarts it
            if scenario in ("abort", "reset") and number == 1:
                result = encoder.encode_picture(planes, picture_width, picture_height, picture_depth, qp,
                                                pic_index=sequence.pic_index, reference=sequence.reference,
                                                since_intra=sequence.since_intra + 1, **options)
                if scenario == "abort":
                    sequence.abort()
                else:
                    sequence = encoder.Sequence()
            else:
                result = sequence.encode(planes, picture_width, picture_height, picture_depth, qp,
                                         inter=commanded_p, **options)
            encoder.write_expected(result, folder, f"pic{number}_")
            mixes = mix.write(os.path.join(folder, f"pic{number}_mix.txt"), result)
            counts = write_cus(os.path.join(folder, f"pic{number}_cus.txt"), result)
            if controlled and refresh is not None and result["inter"] and not check_rate_steps(result, number):
                return 1

            # Write zero motion words for every CTU of a picture carried out as I
            count = len(result["ctus"])
            if not result["inter"]:
                write_words(os.path.join(folder, f"pic{number}_imv.hex"), [0] * (count * motion.IMV_WORDS), 10)
                write_words(os.path.join(folder, f"pic{number}_fmv.hex"), [0] * (count * motion.PU_COUNT), 13)
            reads = motion.window_fetch_bytes(picture_width, picture_height, picture_depth) if result["inter"] else 0
            first, columns = refresh if refresh is not None else (0, 0)
            handle.write(f"picture {number} {number * step} {result['pic_index']} {count} {len(result['records'])} "
                         f"{int(commanded_p)} {int(result['inter'])} {reads} {int(refresh is not None)} {first} "
                         f"{columns} {int(controlled)} {picture_bits} {picture_width} {picture_height} "
                         f"{picture_depth}\n")
            valid = sum(1 for ctu in result["ctus"] for word in ctu.get("fmv_words", []) if word & 1)
            coded_as = "P" if result["inter"] else "I, forced" if result["forced_intra"] else "I"
            kinds = " ".join(ctu.get("kind", "intra")[0] for ctu in result["ctus"])
            progress(f"picture {number} ({coded_as}, {picture_width}x{picture_height}, {picture_depth} bits, "
                     f"refresh {refresh}, CTU kinds {kinds}): {len(result['records'])} records, {valid} fractional "
                     f"vectors, {time.monotonic() - began:.1f} s")
            progress(f"picture {number}: CUs skip {counts[0]}, merge {counts[1]}, AMVP "
                     f"{counts[2]}, intra {counts[3]}"
                     + (", inter CUs past an edge of the {} corner {}, past both {}".format(
                         corner, *corner_footprints(result, corner)) if corner and result["inter"] else ""))
    return 0


if __name__ == "__main__":
    sys.exit(main())
