#!/usr/bin/env python3
# Rate-control vectors from the reference model

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from jvmodel import encoder, quant  # noqa: E402

RCTU_MAX = (1 << 24) - 1
COUNT_MAX = (1 << 32) - 1


def plusargs(arguments):
    options = {}
    for argument in arguments:
        if argument.startswith("+"):
            key, _, value = argument[1:].partition("=")
            options[key] = value
    return options


def blocks_of(width, height):
    columns, rows = encoder.ctu_grid(width, height)
    return [encoder.valid_blocks(width, height, c, r) for r in range(rows) for c in range(columns)]


def run_model(picture):
    """QP_n of every CTU from the model's RateControl, or the slice QP with rate control off."""
    blocks = blocks_of(picture["width"], picture["height"])
    if not picture["rc"]:
        return [picture["qp"]] * len(blocks), None
    control = encoder.RateControl(picture["qp"], picture["bits"], picture["bitdepth"], qmin=picture["qmin"],
                                  qmax=picture["qmax"], step=picture["step"], bits=lambda count: count)
    control.start(blocks)
    qps = []
    for n in range(len(blocks)):
        qps.append(control.next_qp(n))
        control.finish_ctu(picture["rates"][n], picture["counts"][n])
    return qps, control


def clipped_limits(picture):
    """The limits as jv_ctl hands them on, clipped to the bit depth's QP range."""
    low, high = quant.qp_range(picture["bitdepth"])
    return min(max(picture["qmin"], low), high), min(max(picture["qmax"], low), high)


def random_picture(rng, width, height, bitdepth, rc):
    low, high = quant.qp_range(bitdepth)
    columns, rows = encoder.ctu_grid(width, height)
    ctus = columns * rows
    budget = int(min(COUNT_MAX, ctus * int(rng.integers(1000, 150000))))
    share = budget / ctus

    # Spend more or less than the share row by row, so that the error drifts on large pictures too
    factors = [rng.uniform(0.4, 1.6) for _ in range(rows)]
    rates = [int(min(RCTU_MAX, max(0, share * factors[k // columns] * rng.uniform(0.6, 1.4)))) for k in range(ctus)]
    counts = [int(min(COUNT_MAX, max(0, rate * rng.uniform(0.7, 1.3)))) for rate in rates]
    qmin = int(rng.integers(low, 20))
    qmax = int(rng.integers(30, high + 1))
    return {"width": width, "height": height, "bitdepth": bitdepth, "rc": rc,
            "qp": int(rng.integers(max(low, qmin - 4), min(high, qmax + 4) + 1)), "qmin": qmin, "qmax": qmax,
            "step": int(rng.integers(1, 5)), "bits": budget, "rates": rates, "counts": counts}


def tiny_picture(rng, width, height, bitdepth):
    """A budget under 32 bits, where s is 0 and every bit of the target T(k) moves the offset."""
    ctus = len(blocks_of(width, height))
    rates = [int(rng.integers(0, 4)) for _ in range(ctus)]
    counts = [int(rng.integers(0, 4)) for _ in range(ctus)]
    return {"width": width, "height": height, "bitdepth": bitdepth, "rc": True, "qp": int(rng.integers(15, 35)),
            "qmin": 0, "qmax": 51, "step": 4, "bits": int(rng.integers(8, 32)), "rates": rates, "counts": counts}


def limit_picture(rng, width, height, bitdepth, upward):
    """A budget far below or far above the spending, so that the offset saturates and QP runs into a limit."""
    ctus = len(blocks_of(width, height))
    if upward:
        budget = 5000
        rates = [int(rng.integers(200000, 400000)) for _ in range(ctus)]
        qp, qmin, qmax = (44, 30, 51) if bitdepth == 10 else (36, 20, 43)
    else:
        budget = 1 << 31
        rates = [int(rng.integers(0, 50)) for _ in range(ctus)]
        qp, qmin, qmax = (-2, -12, 20) if bitdepth == 10 else (14, 6, 40)
    counts = [rate + int(rng.integers(0, 20)) for rate in rates]
    return {"width": width, "height": height, "bitdepth": bitdepth, "rc": True, "qp": qp, "qmin": qmin,
            "qmax": qmax, "step": 3, "bits": budget, "rates": rates, "counts": counts}


def changing_picture(rng, width, height, bitdepth):
    """Estimates and counts chosen CTU by CTU so that QP moves at every CTU from CTU 3 on.

    Until CTU 8 nothing leaves the window, so the error can only grow, and QP climbs one step a CTU to five
    above the slice QP. From then on the error is set to 4.5 and 5.5 units of 2^s in turn. The estimate that
    lifts it on one CTU leaves the window five CTUs later, on a CTU of the other parity, and lowers it again.
    """
    ctus = len(blocks_of(width, height))
    picture = {"width": width, "height": height, "bitdepth": bitdepth, "rc": True, "qp": int(rng.integers(10, 40)),
               "qmin": 0, "qmax": 51, "step": 2, "bits": int(rng.integers(1 << 19, 1 << 21)),
               "rates": [0] * ctus, "counts": [0] * ctus}
    unit = 1 << max(0, picture["bits"].bit_length() - 5)
    for n in range(3, ctus):
        upward = n < 8 or n % 2 == 1
        offset = n - 2 if n < 8 else 5 if upward else 4
        picture["rates"][n - 3] = 0
        if n >= 8:
            picture["counts"][n - 8] = 0
        _, control = run_model(picture)
        spent = sum(control.counts[:max(0, n - 7)]) + sum(control.rates[max(0, n - 7):max(0, n - 2)])
        need = offset * unit + unit // 2 - (spent - control.target(n - 3))
        if need < 0:
            sys.exit(f"gen: the error of CTU {n} is already above its aim")
        if upward:
            picture["rates"][n - 3] = min(RCTU_MAX, need)
            need -= picture["rates"][n - 3]
        if n >= 8:
            picture["counts"][n - 8] = need
        elif need:
            sys.exit(f"gen: the estimate of CTU {n - 3} is out of range")
    # Give the counts that no QP reads a plain value
    for k in range(max(0, ctus - 8), ctus):
        picture["counts"][k] = int(rng.integers(0, 5000))
    return picture


def main():
    folder = sys.argv[1]
    options = plusargs(sys.argv[2:])
    seed = int(options.get("seed", "1"))
    rng = np.random.default_rng(seed)
    mode = options.get("mode", "random")
    width = int(options.get("width", "328"))
    height = int(options.get("height", "200"))
    bitdepth = int(options.get("bitdepth", "8"))
    count = int(options.get("pictures", "3"))
    repeat = int(options.get("repeat", "0"))
    abort_picture = int(options.get("abort_picture", "-1"))
    off_every = int(options.get("off_every", "0"))

    pictures = []
    if mode == "random":
        for index in range(count):
            rc = not (off_every and index % off_every == off_every - 1)
            pictures.append(random_picture(rng, width, height, bitdepth, rc))
    elif mode == "limits":
        pictures = [limit_picture(rng, width, height, bitdepth, True),
                    limit_picture(rng, width, height, bitdepth, False)]
    elif mode == "tiny":
        pictures = [tiny_picture(rng, width, height, bitdepth) for _ in range(count)]
    elif mode == "changing":
        pictures = [changing_picture(rng, width, height, bitdepth) for _ in range(count)]
    elif mode == "inverted":
        # Minimum above maximum, where the low limit of Clip3 is tested first
        picture = random_picture(rng, width, height, bitdepth, True)
        picture.update(qp=20, qmin=40, qmax=30)
        pictures = [picture]
    else:
        sys.exit(f"gen: unknown mode {mode}")
    if repeat:
        pictures = [copy for picture in pictures for copy in (picture, dict(picture))]

    lines = [str(len(pictures))]
    for index, picture in enumerate(pictures):
        qps, _ = run_model(picture)
        qmin, qmax = clipped_limits(picture)
        moves = sum(1 for n in range(1, len(qps)) if qps[n] != qps[n - 1])
        low, high = min(qps), max(qps)
        abort_ctu = int(rng.integers(10, len(qps) - 2)) if index == abort_picture else -1
        print(f"picture {index}: {picture['width']}x{picture['height']} at {picture['bitdepth']} bits, rate control "
              f"{'on' if picture['rc'] else 'off'}, F {picture['bits']}, slice QP {picture['qp']}, limits {qmin} to "
              f"{qmax}, step {picture['step']}, QP {low} to {high}, {moves} moves in {len(qps)} CTUs"
              + (f", abort after CTU {abort_ctu}" if abort_ctu >= 0 else ""))
        if mode == "limits" and not (high == qmax if index == 0 else low == qmin):
            sys.exit(f"gen: picture {index} does not reach its QP limit")
        # The first three CTUs take the slice QP, and every later one moves
        if mode == "changing" and moves != len(qps) - 3:
            sys.exit(f"gen: picture {index} keeps its QP on {len(qps) - 3 - moves} CTUs after CTU 2")
        lines.append(" ".join(str(value) for value in (
            picture["width"], picture["height"], int(picture["bitdepth"] == 10), int(picture["rc"]),
            picture["qp"], qmin, qmax, picture["step"], picture["bits"], index, abort_ctu, len(qps))))
        for n, qp in enumerate(qps):
            lines.append(f"{picture['rates'][n]} {picture['counts'][n]} {qp}")
    with open(os.path.join(folder, "stim.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"gen: {len(pictures)} pictures written")


if __name__ == "__main__":
    main()
