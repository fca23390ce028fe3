#!/usr/bin/env python3
# Source pictures of the stream LOAD test and the slot contents the reference model expects

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from jvmodel import motion  # noqa: E402

CTU = 64
NEIGHBOR_GROUPS = (17, 8, 9, 4, 9, 4)


def plusargs(arguments):
    options = {}
    for argument in arguments:
        if argument.startswith("+"):
            key, _, value = argument[1:].partition("=")
            options[key] = value
    return options


def picture_list(text):
    sizes = []
    for item in text.split(","):
        width, height, bits = (int(part) for part in item.split("x"))
        sizes.append((width, height, bits))
    return sizes


def stream_lines(height):
    """Stream order of the lines: ('y', row) or ('c', row)."""
    order = []
    for pair in range(height // 2):
        order += [("y", 2 * pair), ("y", 2 * pair + 1), ("c", pair)]
    return order


def short_lines(options):
    """Stream lines cut short: fault_count lines from fault_line, fault_step apart."""
    first = int(options.get("fault_line", "-1"))
    count = int(options.get("fault_count", "1"))
    step = int(options.get("fault_step", "1"))
    return [first + k * step for k in range(count)]


def pad_line(planes, line, count):
    """The picture after stream line line arrives with count beats: its last sample, or last Cb and Cr, repeat."""
    y, cb, cr = (plane.copy() for plane in planes)
    plane, row = stream_lines(y.shape[0])[line]
    if plane == "y":
        y[row, 4 * count:] = y[row, 4 * count - 1]
    else:
        cb[row, 2 * count:] = cb[row, 2 * count - 1]
        cr[row, 2 * count:] = cr[row, 2 * count - 1]
    return y, cb, cr


def apply_fault(planes, kind, line, beats, bits):
    """The picture as the unit must hold it after a short line or an early start of frame."""
    y, cb, cr = (plane.copy() for plane in planes)
    height, width = y.shape
    order = stream_lines(height)
    if kind == "short":
        y, cb, cr = pad_line((y, cb, cr), line, max(-(-width // 4) - beats, 1))
    elif kind == "sof":
        # Lines from the cut on repeat the last luma and CbCr line that arrived. Without a CbCr line, the
        # chroma of the picture is mid-level
        last_y = max(row for plane, row in order[:line] if plane == "y")
        chroma_rows = [row for plane, row in order[:line] if plane == "c"]
        for plane, row in order[line:]:
            if plane == "y":
                y[row] = y[last_y]
            elif chroma_rows:
                cb[row] = cb[chroma_rows[-1]]
                cr[row] = cr[chroma_rows[-1]]
            else:
                cb[row] = 1 << (bits - 1)
                cr[row] = 1 << (bits - 1)
    return y, cb, cr


def padded(plane, rows, columns):
    height, width = plane.shape
    return plane[np.ix_(np.clip(rows, 0, height - 1), np.clip(columns, 0, width - 1))]


def ctu_contents(planes, r, n):
    """Slot contents of CTU (r, n) in the order the testbench checks them."""
    y, cb, cr = planes
    values = []
    luma = padded(y, np.arange(CTU * r, CTU * r + CTU), np.arange(CTU * n, CTU * n + CTU))
    values += list(luma.reshape(-1))
    for plane in (cb, cr):
        values += list(padded(plane, np.arange(32 * r, 32 * r + 32), np.arange(32 * n, 32 * n + 32)).reshape(-1))
    values += list(motion.decimate(luma).reshape(-1))

    # Neighbor lines: above from x = -1, the last group repeating the last sample, and left columns
    for line, groups in enumerate(NEIGHBOR_GROUPS):
        plane = (y, y, cb, cb, cr, cr)[line]
        size = CTU if line < 2 else 32
        if line % 2 == 0:
            positions = np.minimum(np.arange(8 * groups), 2 * size) - 1
            samples = padded(plane, np.array([size * r - 1]), size * n + positions).reshape(-1)
        else:
            samples = padded(plane, size * r + np.arange(8 * groups), np.array([size * n - 1])).reshape(-1)
        values += list(samples)
    return values


def write_hex(path, values):
    with open(path, "w") as handle:
        handle.write("".join(f"{int(value):03x}\n" for value in values))


def main():
    rundir = sys.argv[1]
    options = plusargs(sys.argv[2:])
    seed = int(options.get("seed", "1"))
    sizes = picture_list(options.get("pictures", "128x128x8"))
    fault = options.get("fault", "none")
    fault_picture = int(options.get("fault_picture", "-1"))
    fault_line = int(options.get("fault_line", "-1"))
    fault_beats = int(options.get("fault_beats", "1"))
    rng = np.random.default_rng(seed)
    lengths = np.random.default_rng(seed + 1000)
    cuts = [int(line) for line in options["sof_lines"].split(",")] if fault == "sof_chain" else []
    line_beats = []

    with open(os.path.join(rundir, "pictures.txt"), "w") as listing:
        for index, (width, height, bits) in enumerate(sizes):
            top = (1 << bits) - 1
            content = options.get("content", "noise")
            if content == "ramp":
                y = (np.add.outer(np.arange(height), 3 * np.arange(width)) & top).astype(np.int64)
                cb = rng.integers(0, top + 1, (height // 2, width // 2))
                cr = rng.integers(0, top + 1, (height // 2, width // 2))
            else:
                y = rng.integers(0, top + 1, (height, width))
                cb = rng.integers(0, top + 1, (height // 2, width // 2))
                cr = rng.integers(0, top + 1, (height // 2, width // 2))
            write_hex(os.path.join(rundir, f"source_{index}.hex"),
                      np.concatenate([y.reshape(-1), cb.reshape(-1), cr.reshape(-1)]))

            planes = (y, cb, cr)
            if index == fault_picture and fault in ("short", "short_sof"):
                for line in short_lines(options):
                    planes = apply_fault(planes, "short", line, fault_beats, bits)
            if index == fault_picture and fault in ("sof", "short_sof"):
                sof_line = int(options.get("sof_line", fault_line)) if fault == "short_sof" else fault_line
                planes = apply_fault(planes, "sof", sof_line, fault_beats, bits)

            # Cut every line of the picture short, to 1 up to one beat less than the width
            if index == fault_picture and fault == "short_random":
                beats = -(-width // 4)
                for line in range(len(stream_lines(height))):
                    count = int(lengths.integers(1, beats))
                    line_beats.append((index, line, count))
                    planes = pad_line(planes, line, count)

            # Cut each listed picture with the start of frame of the next one
            if index < len(cuts) and cuts[index] > 0 and index + 1 < len(sizes):
                planes = apply_fault(planes, "sof", cuts[index], fault_beats, bits)
            columns = -(-width // CTU)
            rows = -(-height // CTU)
            expected = []
            for r in range(rows):
                for n in range(columns):
                    expected += ctu_contents(planes, r, n)
            write_hex(os.path.join(rundir, f"expected_{index}.hex"), expected)
            listing.write(f"{width} {height} {bits}\n")
            print(f"gen: picture {index}, {width}x{height} at {bits} bits, {rows * columns} CTUs", flush=True)

    # Lines of given length and early starts of frame for the testbench to inject, one per line of each file
    with open(os.path.join(rundir, "line_beats.txt"), "w") as handle:
        handle.write("".join(f"{index} {line} {count}\n" for index, line, count in line_beats))
    with open(os.path.join(rundir, "cuts.txt"), "w") as handle:
        for index, line in enumerate(cuts[:len(sizes) - 1]):
            if line > 0:
                handle.write(f"{index} {line}\n")
                print(f"gen: picture {index} cut by the next start of frame at stream line {line}", flush=True)
    if line_beats:
        print(f"gen: {len(line_beats)} short lines, {min(c for _, _, c in line_beats)} to "
              f"{max(c for _, _, c in line_beats)} beats", flush=True)
    if fault != "none":
        print(f"gen: fault {fault} on picture {fault_picture}, stream line {fault_line}", flush=True)


if __name__ == "__main__":
    main()
