#!/usr/bin/env python3
# Quantizer vectors

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from jvmodel import quant, transform  # noqa: E402

SIZE_CODE = {4: 0, 8: 1, 16: 2, 32: 3}
KINDS = ("real", "full", "large", "sparse", "zero", "small", "edge")


def plusargs(arguments):
    options = {}
    for argument in arguments:
        if argument.startswith("+"):
            key, _, value = argument[1:].partition("=")
            options[key] = value
    return options


def coefficients(rng, size, bit_depth, qp_y, chroma, intra, kind):
    full = (1 << bit_depth) - 1
    if kind == "real":
        spread = full / rng.choice([1, 4, 16, 64])
        residual = np.round(rng.normal(0, spread, (size, size))).clip(-full, full).astype(np.int64)
        return transform.forward(residual, bit_depth)
    if kind == "full":
        return rng.integers(-32768, 32768, (size, size))
    if kind == "large":
        block = rng.integers(28000, 32769, (size, size)) * rng.choice([-1, 1], (size, size))
        return block.clip(-32768, 32767)
    if kind == "sparse":
        block = rng.integers(-32768, 32768, (size, size))
        return block * (rng.random((size, size)) < 0.05)
    if kind == "zero":
        return np.zeros((size, size), dtype=np.int64)
    if kind == "small":
        return rng.integers(-16, 17, (size, size))

    # Values on either side of a rounding boundary of the quantizer
    qp = quant.qp_prime(qp_y, chroma, bit_depth)
    log2n = size.bit_length() - 1
    qbits = 14 + qp // 6 + (15 - bit_depth - log2n)
    offset = (quant.INTRA_OFFSET if intra else quant.INTER_OFFSET) << (qbits - 9)
    scale = quant.QUANT_SCALE[qp % 6]
    top = max(1, (32767 * scale) >> qbits)
    level = rng.integers(1, top + 1, (size, size))
    boundary = -(-((level << qbits) - offset) // scale)
    block = boundary - rng.integers(0, 2, (size, size))
    return (block * rng.choice([-1, 1], (size, size))).clip(-32768, 32767)


class Stream:
    def __init__(self):
        self.stimulus = []
        self.expected = []
        self.estimates = []
        self.blocks = 0
        self.nonzero = 0
        self.level_clips = 0
        self.dequant_clips = 0

    def add(self, blocks, qp_y, chroma, bit_depth, intra):
        size = blocks[0].shape[0]
        user = self.blocks & 0xFF
        results = [quant.quantize_tu(block, qp_y, chroma, bit_depth, intra) for block in blocks]
        inputs = transform.column_beats(blocks)
        levels = transform.column_beats([result["levels"] for result in results])
        dequant = transform.column_beats([result["dequant"] for result in results])
        for index, beat in enumerate(inputs):
            last = int(index == len(inputs) - 1)
            word = user | (last << 8) | (SIZE_CODE[size] << 9) | ((qp_y & 0x7F) << 11) | (int(chroma) << 18) \
                | (int(bit_depth == 10) << 19) | (int(intra) << 20)
            self.stimulus.append(f"{word:06x} {transform.beat_hex(beat)}")
            word = user | (last << 8) | (SIZE_CODE[size] << 9)
            self.expected.append(f"{word:03x} {transform.beat_hex(levels[index])} {transform.beat_hex(dequant[index])}")

        # Second TU of a 4x4 pair in the upper halves
        rate = sum(result["rate"] << (16 * index) for index, result in enumerate(results))
        dist = sum(result["dist"] << (32 * index) for index, result in enumerate(results))
        nonzero = sum(result["nonzero"] << index for index, result in enumerate(results))
        pair = int(size == 4)
        self.estimates.append(f"{user | (pair << 8):03x} {rate:08x} {dist:016x} {nonzero:x}")
        self.blocks += 1
        self.nonzero += sum(result["nonzero"] for result in results)
        for block, result in zip(blocks, results):
            qp = quant.qp_prime(qp_y, chroma, bit_depth)
            log2n = size.bit_length() - 1
            qbits = 14 + qp // 6 + (15 - bit_depth - log2n)
            raw = (np.abs(block) * quant.QUANT_SCALE[qp % 6]) >> qbits
            self.level_clips += int((raw > 32767).sum())
            self.dequant_clips += int((np.abs(result["dequant"]) >= 32767).sum())

    def write(self, folder):
        for name, lines in (("quant_stim.hex", self.stimulus), ("quant_expect.hex", self.expected),
                            ("quant_est.hex", self.estimates)):
            with open(os.path.join(folder, name), "w") as handle:
                handle.write("\n".join(lines) + "\n")


def main():
    folder = sys.argv[1]
    options = plusargs(sys.argv[2:])
    seed = int(options.get("seed", "1"))
    rng = np.random.default_rng(seed + 2000)
    bits_choice = options.get("bits", "mix")
    order = options.get("qps", "sweep")
    kind_choice = options.get("data", "mix")
    count = int(options.get("blocks", "500"))
    print(f"gen: seed {seed}, bits {bits_choice}, QPs {order}, data {kind_choice}")

    depths = (8, 10) if bits_choice == "mix" else (int(bits_choice),)
    stream = Stream()

    def block_set(size, bit_depth, qp_y, chroma, intra):
        kind = str(rng.choice(KINDS)) if kind_choice == "mix" else kind_choice
        pieces = 2 if size == 4 else 1
        blocks = [coefficients(rng, size, bit_depth, qp_y, chroma, intra, kind) for _ in range(pieces)]
        if size == 4 and rng.random() < 0.1:
            blocks[1] = np.zeros((4, 4), dtype=np.int64)
        stream.add(blocks, qp_y, chroma, bit_depth, intra)

    # Every QP, size, component and prediction mode
    if order == "sweep":
        for bit_depth in depths:
            low, high = quant.qp_range(bit_depth)
            for qp_y in range(low, high + 1):
                for chroma in (False, True):
                    for intra in (False, True):
                        for size in rng.permutation(transform.SIZES):
                            block_set(int(size), bit_depth, qp_y, chroma, intra)
    else:
        for _ in range(count):
            bit_depth = int(rng.choice(depths))
            low, high = quant.qp_range(bit_depth)
            qp_y = int(rng.integers(low, high + 1))
            size = int(rng.choice(transform.SIZES))
            block_set(size, bit_depth, qp_y, bool(rng.integers(2)), bool(rng.integers(2)))

    stream.write(folder)
    print(f"gen: {stream.blocks} blocks, {len(stream.stimulus)} beats, {stream.nonzero} TUs with a nonzero level")
    print(f"gen: {stream.level_clips} levels and {stream.dequant_clips} dequantized values at the 16-bit clip")


if __name__ == "__main__":
    main()
