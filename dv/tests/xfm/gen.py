#!/usr/bin/env python3
# Transform engine vectors

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from jvmodel import transform  # noqa: E402

SIZE_CODE = {4: 0, 8: 1, 16: 2, 32: 3}


def plusargs(arguments):
    options = {}
    for argument in arguments:
        if argument.startswith("+"):
            key, _, value = argument[1:].partition("=")
            options[key] = value
    return options


def control(size, inverse, dst, ten_bit, last, user):
    return (user << 6) | (last << 5) | (ten_bit << 4) | (dst << 3) | (inverse << 2) | SIZE_CODE[size]


class Stream:
    def __init__(self):
        self.stimulus = []
        self.expected = []
        self.blocks = 0
        self.count = {}

    # Append one block, or one 4x4 pair, in both directions of the beat format
    def add(self, blocks, inverse, dst, bit_depth):
        size = blocks[0].shape[0]
        user = self.blocks & 0xFF
        ten_bit = int(bit_depth == 10)
        if inverse:
            inputs = transform.column_beats(blocks)
            outputs = transform.row_beats([transform.inverse(block, bit_depth, dst) for block in blocks])
        else:
            inputs = transform.row_beats(blocks)
            outputs = transform.column_beats([transform.forward(block, bit_depth, dst) for block in blocks])
        assert len(inputs) == len(outputs) == max(1, size * size // 32)
        for index, (beat_in, beat_out) in enumerate(zip(inputs, outputs)):
            last = int(index == len(inputs) - 1)
            word = control(size, inverse, int(dst), ten_bit, last, user)
            self.stimulus.append(f"{word:04x} {transform.beat_hex(beat_in)}")
            self.expected.append(f"{word:04x} {transform.beat_hex(beat_out)}")
        self.blocks += 1
        key = (size, inverse, dst, bit_depth)
        self.count[key] = self.count.get(key, 0) + 1

    def write(self, folder):
        with open(os.path.join(folder, "xfm_stim.hex"), "w") as handle:
            handle.write("\n".join(self.stimulus) + "\n")
        with open(os.path.join(folder, "xfm_expect.hex"), "w") as handle:
            handle.write("\n".join(self.expected) + "\n")


def residual(rng, size, bit_depth, kind, dst):
    full = (1 << bit_depth) - 1
    if kind == "random":
        if rng.random() < 0.5:
            return rng.integers(-full, full + 1, (size, size))
        spread = full / rng.choice([2, 8, 32])
        return np.round(rng.normal(0, spread, (size, size))).clip(-full, full).astype(np.int64)

    # Full-scale, alternating and basis-aligned residuals
    choice = rng.integers(8)
    signs = (-1) ** np.add.outer(np.arange(size), np.arange(size))
    sign = 1 if rng.random() < 0.5 else -1
    if choice == 0:
        return sign * full * signs
    if choice == 1:
        return sign * full * np.tile((-1) ** np.arange(size), (size, 1))
    if choice == 2:
        return sign * full * np.tile((-1) ** np.arange(size), (size, 1)).T
    if choice == 3:
        return np.full((size, size), sign * full)
    if choice == 4:
        u = rng.integers(size)
        pattern = np.where(transform.matrix(size, dst)[u] >= 0, full, -full)
        return sign * np.tile(pattern, (size, 1))
    if choice == 5:
        v = rng.integers(size)
        pattern = np.where(transform.matrix(size, dst)[v] >= 0, full, -full)
        return sign * np.tile(pattern, (size, 1)).T
    return rng.choice([-full, full], (size, size))


def coefficients(rng, size, kind):
    if kind == "full16" or (kind == "extreme" and rng.random() < 0.5):
        choice = rng.integers(5)
        if choice == 0:
            return np.full((size, size), -32768)
        if choice == 1:
            return np.full((size, size), 32767)
        if choice == 2:
            return np.where((-1) ** np.add.outer(np.arange(size), np.arange(size)) > 0, 32767, -32768)
        return rng.choice([-32768, 32767], (size, size))
    magnitude = int(rng.choice([64, 1024, 8192, 32768]))
    block = rng.integers(-magnitude, magnitude, (size, size))
    if rng.random() < 0.3:
        block *= rng.random((size, size)) < 0.1
    return block


def main():
    folder = sys.argv[1]
    options = plusargs(sys.argv[2:])
    seed = int(options.get("seed", "1"))
    rng = np.random.default_rng(seed + 1000)
    direction = options.get("dir", "mix")
    size_choice = options.get("sizes", "mix")
    bits_choice = options.get("bits", "mix")
    kind = options.get("data", "random")
    dst_choice = options.get("dst", "mix")
    count = int(options.get("blocks", "200"))
    print(f"gen: seed {seed}, direction {direction}, sizes {size_choice}, bits {bits_choice}, data {kind}")

    def pick_bits():
        return int(rng.choice([8, 10])) if bits_choice == "mix" else int(bits_choice)

    def pick_dst(size):
        if size != 4 or dst_choice == "0":
            return False
        return True if dst_choice == "1" else bool(rng.integers(2))

    def pick_inverse():
        if direction == "mix":
            return bool(rng.integers(2))
        return direction == "inv"

    stream = Stream()

    # Single coefficients at every position, both signs, every size
    if kind == "impulse":
        sizes = transform.SIZES if size_choice == "mix" else (int(size_choice),)
        for size in sizes:
            for dst in ((False, True) if size == 4 and dst_choice != "0" else (False,)):
                bit_depth = pick_bits()
                positions = list(range(size * size))
                blocks = []
                for position in positions:
                    block = np.zeros((size, size), dtype=np.int64)
                    value = int(rng.choice([32767, -32768, int(rng.integers(-32768, 32768))]))
                    block.flat[position] = value
                    blocks.append(block)
                if size == 4:
                    for first in range(0, len(blocks), 2):
                        stream.add(blocks[first:first + 2], True, dst, bit_depth)
                    stream.add([blocks[5], np.zeros((4, 4), dtype=np.int64)], True, dst, bit_depth)
                else:
                    for block in blocks:
                        stream.add([block], True, dst, bit_depth)
        print(f"gen: {stream.blocks} impulse blocks")
    else:
        for _ in range(count):
            if size_choice == "mix":
                size = int(rng.choice(transform.SIZES, p=[0.4, 0.3, 0.2, 0.1]))
            else:
                size = int(size_choice)
            inverse = pick_inverse()
            dst = pick_dst(size)
            bit_depth = pick_bits()
            pieces = 2 if size == 4 else 1
            blocks = []
            for _ in range(pieces):
                if inverse:
                    blocks.append(coefficients(rng, size, kind))
                else:
                    blocks.append(residual(rng, size, bit_depth, kind, dst))

            # Send one 4x4 block in ten alone, with zeros in the second half
            if size == 4 and rng.random() < 0.1:
                blocks[1] = np.zeros((4, 4), dtype=np.int64)
            stream.add(blocks, inverse, dst, bit_depth)

    stream.write(folder)
    for (size, inverse, dst, bit_depth), number in sorted(stream.count.items()):
        name = ("inverse" if inverse else "forward") + (" DST" if dst else "")
        print(f"gen: {number:5} blocks {size:2}x{size:<2} {name:11} {bit_depth} bits")
    print(f"gen: {stream.blocks} blocks, {len(stream.stimulus)} beats written")


if __name__ == "__main__":
    main()
