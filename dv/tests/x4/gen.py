#!/usr/bin/env python3
# 4x4 path vectors

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from jvmodel import quant, transform  # noqa: E402

KINDS = ("random", "extreme", "flat", "same", "noise")


def plusargs(arguments):
    options = {}
    for argument in arguments:
        if argument.startswith("+"):
            key, _, value = argument[1:].partition("=")
            options[key] = value
    return options


def samples_hex(block):
    value = 0
    for index, sample in enumerate(np.asarray(block).flat):
        value |= int(sample) << (10 * index)
    return f"{value:040x}"


def samples(rng, bit_depth, kind):
    full = (1 << bit_depth) - 1
    if kind == "random":
        source = rng.integers(0, full + 1, (4, 4))
        prediction = rng.integers(0, full + 1, (4, 4))
    elif kind == "extreme":
        pattern = int(rng.integers(4))
        if pattern == 0:
            high = (-1) ** np.add.outer(np.arange(4), np.arange(4)) > 0
        elif pattern == 1:
            high = rng.random((4, 4)) < 0.5
        elif pattern == 2:
            high = np.ones((4, 4), dtype=bool)
        else:
            high = np.zeros((4, 4), dtype=bool)
        source = np.where(high, full, 0)
        prediction = np.where(high, 0, full)
    elif kind == "flat":
        source = np.full((4, 4), int(rng.integers(0, full + 1)))
        prediction = np.full((4, 4), int(rng.integers(0, full + 1)))
    elif kind == "same":
        source = rng.integers(0, full + 1, (4, 4))
        prediction = source.copy()
    else:
        prediction = rng.integers(0, full + 1, (4, 4))
        noise = np.round(rng.normal(0, rng.choice([1, 4, 16, 64]), (4, 4))).astype(np.int64)
        source = (prediction + noise).clip(0, full)
    return source.astype(np.int64), prediction.astype(np.int64)


def code_block(source, prediction, bit_depth, dst, qp_y, chroma, intra, no_residual):
    """Residual, transform, quantization and reconstruction of one 4x4 block."""
    coeff = transform.forward(source - prediction, bit_depth, dst)
    levels = quant.quantize(coeff, qp_y, chroma, bit_depth, intra)
    if no_residual:
        levels = np.zeros_like(levels)
    dequant = quant.dequantize(levels, qp_y, chroma, bit_depth)
    residual = transform.inverse(dequant, bit_depth, dst)
    recon = np.clip(prediction + residual, 0, (1 << bit_depth) - 1)
    return {
        "levels": levels,
        "recon": recon,
        "rate": quant.rate_estimate(levels),
        "dist": quant.dist_estimate(coeff, dequant, bit_depth),
        "nonzero": int(np.any(levels != 0)),
    }


def main():
    folder = sys.argv[1]
    options = plusargs(sys.argv[2:])
    seed = int(options.get("seed", "1"))
    rng = np.random.default_rng(seed + 3000)
    bits_choice = options.get("bits", "mix")
    kind_choice = options.get("data", "mix")
    repeat = int(options.get("repeat", "2"))
    print(f"gen: seed {seed}, bits {bits_choice}, data {kind_choice}, {repeat} blocks per setting")

    depths = (8, 10) if bits_choice == "mix" else (int(bits_choice),)
    stimulus = []
    expected = []
    counts = {"dst": 0, "dct": 0, "no_residual": 0, "nonzero": 0, "clipped": 0}

    # Every QP, component, prediction mode and transform type
    settings = []
    for bit_depth in depths:
        low, high = quant.qp_range(bit_depth)
        for qp_y in range(low, high + 1):
            for chroma in (False, True):
                for intra in (False, True):
                    for dst in (False, True):
                        settings += [(bit_depth, qp_y, chroma, intra, dst)] * repeat
    order = rng.permutation(len(settings))

    for number, position in enumerate(order):
        bit_depth, qp_y, chroma, intra, dst = settings[position]
        kind = str(rng.choice(KINDS)) if kind_choice == "mix" else kind_choice
        source, prediction = samples(rng, bit_depth, kind)
        no_residual = bool(rng.random() < 0.1)
        result = code_block(source, prediction, bit_depth, dst, qp_y, chroma, intra, no_residual)
        user = number & 0xFF
        word = user | (int(dst) << 8) | ((qp_y & 0x7F) << 9) | (int(chroma) << 16) | (int(bit_depth == 10) << 17) \
            | (int(intra) << 18) | (int(no_residual) << 19)
        stimulus.append(f"{word:05x} {samples_hex(source)} {samples_hex(prediction)}")
        expected.append(f"{user:02x} {transform.beat_hex(result['levels'].flatten())} {samples_hex(result['recon'])} "
                        f"{result['rate']:04x} {result['dist']:08x} {result['nonzero']:x}")
        counts["dst" if dst else "dct"] += 1
        counts["no_residual"] += int(no_residual)
        counts["nonzero"] += result["nonzero"]
        unclipped = prediction + transform.inverse(quant.dequantize(result["levels"], qp_y, chroma, bit_depth),
                                                   bit_depth, dst)
        counts["clipped"] += int((unclipped != result["recon"]).any())

    for name, lines in (("x4_stim.hex", stimulus), ("x4_expect.hex", expected)):
        with open(os.path.join(folder, name), "w") as handle:
            handle.write("\n".join(lines) + "\n")
    print(f"gen: {len(stimulus)} blocks, {counts['dst']} DST, {counts['dct']} DCT, {counts['no_residual']} without "
          f"residual, {counts['nonzero']} with a nonzero level, {counts['clipped']} with a clipped reconstruction")


if __name__ == "__main__":
    main()
