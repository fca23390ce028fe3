"""Model tests of the transform and quantization path."""

import math
import unittest

import numpy as np
import scipy.fft

from jvmodel import quant, transform

# Bounds of the transform verification section
SCIPY_EPSILON_DCT = 0.034
SCIPY_EPSILON_DST = 0.005
SCIPY_ABSOLUTE = 1.0
ROUND_TRIP = {
    # size: (nu, tau at 8 bits, tau at 10 bits)
    4: (0.0018, 0.55, 0.69),
    8: (0.0061, 0.59, 0.84),
    16: (0.0194, 0.66, 1.13),
    32: (0.0194, 0.80, 1.69),
}
ROUND_TRIP_DST = (0.0055, 0.55, 0.69)

FIRST_COLUMN = (64, 90, 90, 90, 89, 88, 87, 85, 83, 82, 80, 78, 75, 73, 70, 67,
                64, 61, 57, 54, 50, 46, 43, 38, 36, 31, 25, 22, 18, 13, 9, 4)


def orthonormal_dst(size):
    rows = np.arange(size)[:, None]
    columns = np.arange(size)[None, :]
    return 2.0 / math.sqrt(2 * size + 1) * np.sin(math.pi * (2 * rows + 1) * (columns + 1) / (2 * size + 1))


def clip(value):
    return max(-32768, min(32767, value))


# Scalar forms written from the formulas, to catch a transposed product
def forward_loops(block, bit_depth, dst):
    size = len(block)
    log2n = size.bit_length() - 1
    t = transform.matrix(size, dst).tolist()
    shift1 = log2n + bit_depth - 9
    shift2 = log2n + 6
    first = [[clip((sum(t[u][x] * block[y][x] for x in range(size)) + (1 << (shift1 - 1))) >> shift1)
              for u in range(size)] for y in range(size)]
    return [[clip((sum(t[v][y] * first[y][u] for y in range(size)) + (1 << (shift2 - 1))) >> shift2)
             for u in range(size)] for v in range(size)]


def inverse_loops(block, bit_depth, dst):
    size = len(block)
    t = transform.matrix(size, dst).tolist()
    shift4 = 20 - bit_depth
    first = [[clip((sum(t[v][y] * block[v][u] for v in range(size)) + 64) >> 7)
              for u in range(size)] for y in range(size)]
    return [[clip((sum(t[u][x] * first[y][u] for u in range(size)) + (1 << (shift4 - 1))) >> shift4)
             for x in range(size)] for y in range(size)]


def residual_set(rng, size, bit_depth, dst=False):
    """Random, full-scale, alternating, smooth and impulse residuals."""
    full = (1 << bit_depth) - 1
    blocks = [rng.integers(-full, full + 1, (size, size)) for _ in range(200)]
    blocks += [rng.choice([-full, full], (size, size)) for _ in range(100)]
    blocks += [np.round(rng.normal(0, full / 6, (size, size))).clip(-full, full).astype(np.int64)
               for _ in range(100)]
    signs = (-1) ** np.add.outer(np.arange(size), np.arange(size))
    blocks += [full * signs, -full * signs, np.full((size, size), full), np.full((size, size), -full)]
    blocks += [full * np.tile((-1) ** np.arange(size), (size, 1)), full * np.tile((-1) ** np.arange(size), (size, 1)).T]
    ramp = np.add.outer(np.arange(size), np.arange(size)) * (2 * full) // (2 * size - 2) - full
    blocks.append(ramp)

    # Align every row with a basis function, which drives the row pass to its largest values
    for u in range(size):
        pattern = np.where(transform.matrix(size, dst)[u] >= 0, full, -full)
        blocks.append(np.tile(pattern, (size, 1)))
    for index in range(0, size * size, max(1, size * size // 64)):
        impulse = np.zeros((size, size), dtype=np.int64)
        impulse.flat[index] = full if index % 2 else -full
        blocks.append(impulse)
    return blocks


class MatrixTest(unittest.TestCase):

    def test_first_column(self):
        self.assertEqual(tuple(transform.TRANS_MATRIX[:, 0]), FIRST_COLUMN)

    # Every entry of the 32-point matrix is a first-column entry, folded by the cosine's symmetry
    def test_cosine_structure(self):
        column = transform.TRANS_MATRIX[:, 0]
        for m in range(32):
            for n in range(32):
                k = ((2 * n + 1) * m) % 128
                if k < 32:
                    expected = column[k]
                elif k < 64:
                    expected = -column[64 - k]
                elif k < 96:
                    expected = -column[k - 64]
                else:
                    expected = column[128 - k]
                self.assertEqual(transform.TRANS_MATRIX[m, n], expected, f"entry {m},{n}")

    def test_near_scaled_cosines(self):
        for size in transform.SIZES:
            ideal = 64 * math.sqrt(size) * scipy.fft.dct(np.eye(size), norm="ortho", axis=0)
            self.assertLess(np.abs(transform.matrix(size) - ideal).max(), 1.4, f"size {size}")
        ideal = 128 * orthonormal_dst(4)
        self.assertLess(np.abs(transform.matrix(4, dst=True) - ideal).max(), 0.2)

    def test_small_matrices(self):
        self.assertEqual(transform.matrix(4).tolist(),
                         [[64, 64, 64, 64], [83, 36, -36, -83], [64, -64, -64, 64], [36, -83, 83, -36]])
        self.assertEqual(transform.matrix(8)[1].tolist(), [89, 75, 50, 18, -18, -50, -75, -89])
        self.assertEqual(transform.matrix(16)[1].tolist(),
                         [90, 87, 80, 70, 57, 43, 25, 9, -9, -25, -43, -57, -70, -80, -87, -90])
        self.assertEqual(transform.matrix(4, dst=True).tolist(),
                         [[29, 55, 74, 84], [74, 74, 0, -74], [84, -29, -74, 55], [55, -84, 74, -29]])

    # The forward clips cannot act on a residual while no row sums to more than 64 * N
    def test_row_sums(self):
        for size in transform.SIZES:
            self.assertEqual(np.abs(transform.matrix(size)).sum(axis=1).max(), 64 * size)
        self.assertLessEqual(np.abs(transform.matrix(4, dst=True)).sum(axis=1).max(), 256)


class ForwardTest(unittest.TestCase):

    def test_matches_formula(self):
        rng = np.random.default_rng(11)
        for bit_depth in (8, 10):
            full = (1 << bit_depth) - 1
            for size, dst, count in ((4, False, 40), (4, True, 40), (8, False, 20), (16, False, 4), (32, False, 2)):
                for _ in range(count):
                    block = rng.integers(-full, full + 1, (size, size))
                    self.assertEqual(transform.forward(block, bit_depth, dst).tolist(),
                                     forward_loops(block.tolist(), bit_depth, dst))

    def test_scipy_bound(self):
        rng = np.random.default_rng(12)
        print()
        for bit_depth in (8, 10):
            for size, dst in [(size, False) for size in transform.SIZES] + [(4, True)]:
                gain = transform.scale(size, bit_depth)
                epsilon = SCIPY_EPSILON_DST if dst else SCIPY_EPSILON_DCT
                worst = 0.0
                for block in residual_set(rng, size, bit_depth, dst):
                    coeff = transform.forward(block, bit_depth, dst)
                    if dst:
                        basis = orthonormal_dst(size)
                        ideal = gain * (basis @ block @ basis.T)
                    else:
                        ideal = gain * scipy.fft.dctn(block.astype(float), norm="ortho")
                    norm = math.sqrt(float((block.astype(float) ** 2).sum()))
                    error = np.abs(coeff - ideal)
                    self.assertTrue((error <= epsilon * gain * norm + SCIPY_ABSOLUTE).all(),
                                    f"size {size} dst {dst} B {bit_depth}: error {error.max():.2f}")
                    if norm:
                        worst = max(worst, float(((error - SCIPY_ABSOLUTE) / (gain * norm)).max()))
                kind = "DST" if dst else "DCT"
                print(f"forward {kind} {size:2}x{size:<2} {bit_depth:2} bits: worst epsilon {worst:.4f}")

    def test_no_clip_on_residuals(self):
        rng = np.random.default_rng(13)
        for bit_depth in (8, 10):
            for size, dst in [(size, False) for size in transform.SIZES] + [(4, True)]:
                t = transform.matrix(size, dst)
                shift1 = size.bit_length() - 1 + bit_depth - 9
                for block in residual_set(rng, size, bit_depth, dst):
                    first = transform.round_shift(block @ t.T, shift1)
                    self.assertLessEqual(np.abs(first).max(), 32767)
                    second = transform.round_shift(t @ first, size.bit_length() - 1 + 6)
                    self.assertLessEqual(np.abs(second).max(), 32767)


class InverseTest(unittest.TestCase):

    def test_matches_formula(self):
        rng = np.random.default_rng(21)
        for bit_depth in (8, 10):
            for size, dst, count in ((4, False, 40), (4, True, 40), (8, False, 20), (16, False, 4), (32, False, 2)):
                for _ in range(count):
                    block = rng.integers(-32768, 32768, (size, size))
                    self.assertEqual(transform.inverse(block, bit_depth, dst).tolist(),
                                     inverse_loops(block.tolist(), bit_depth, dst))

    def test_round_trip(self):
        rng = np.random.default_rng(22)
        print()
        for bit_depth in (8, 10):
            for size, dst in [(size, False) for size in transform.SIZES] + [(4, True)]:
                nu, tau8, tau10 = ROUND_TRIP_DST if dst else ROUND_TRIP[size]
                tau = tau8 if bit_depth == 8 else tau10
                worst_rms = 0.0
                worst_max = 0
                for block in residual_set(rng, size, bit_depth, dst):
                    back = transform.inverse(transform.forward(block, bit_depth, dst), bit_depth, dst)
                    rms = math.sqrt(float(((back - block) ** 2).mean()))
                    bound = nu * math.sqrt(float((block.astype(float) ** 2).mean())) + tau
                    self.assertLessEqual(rms, bound, f"size {size} dst {dst} B {bit_depth}")
                    worst_rms = max(worst_rms, rms)
                    worst_max = max(worst_max, int(np.abs(back - block).max()))
                kind = "DST" if dst else "DCT"
                print(f"round trip {kind} {size:2}x{size:<2} {bit_depth:2} bits: "
                      f"worst rms {worst_rms:.3f}, worst sample {worst_max}")


class QuantTest(unittest.TestCase):

    def test_chroma_qp(self):
        expected = list(range(30)) + [29, 30, 31, 32, 33, 33, 34, 34, 35, 35, 36, 36, 37, 37] + \
            [qpi - 6 for qpi in range(44, 58)]
        for qpi in range(58):
            self.assertEqual(quant.chroma_qp(qpi, 8), expected[qpi])
        self.assertEqual(quant.chroma_qp(-12, 10), -12)
        self.assertEqual(quant.qp_prime(-12, True, 10), 0)
        self.assertEqual(quant.qp_prime(51, True, 10), 57)
        self.assertEqual(quant.qp_prime(51, False, 10), 63)
        self.assertEqual(quant.qp_prime(51, True, 8), 45)
        with self.assertRaises(ValueError):
            quant.qp_prime(-1, False, 8)

    def test_matches_formula(self):
        rng = np.random.default_rng(31)
        for bit_depth in (8, 10):
            low, high = quant.qp_range(bit_depth)
            for _ in range(300):
                size = int(rng.choice(transform.SIZES[:3]))
                qp_y = int(rng.integers(low, high + 1))
                chroma = bool(rng.integers(2))
                intra = bool(rng.integers(2))
                coeff = rng.integers(-32768, 32768, (size, size))
                qp = quant.qp_prime(qp_y, chroma, bit_depth)
                log2n = size.bit_length() - 1
                qbits = 14 + qp // 6 + 15 - bit_depth - log2n
                offset = (171 if intra else 85) << (qbits - 9)
                f = quant.QUANT_SCALE[qp % 6]
                expected = [[clip((1 if c > 0 else -1 if c < 0 else 0) * ((abs(c) * f + offset) >> qbits))
                             for c in row] for row in coeff.tolist()]
                levels = quant.quantize(coeff, qp_y, chroma, bit_depth, intra)
                self.assertEqual(levels.tolist(), expected)
                shift = bit_depth + log2n - 5
                expected = [[clip(((level * 16 * quant.LEVEL_SCALE[qp % 6] << (qp // 6)) + (1 << (shift - 1))) >> shift)
                             for level in row] for row in levels.tolist()]
                self.assertEqual(quant.dequantize(levels, qp_y, chroma, bit_depth).tolist(), expected)

    # The dequantized value is within one quantizer step of the input while no clip acts
    def test_step(self):
        rng = np.random.default_rng(32)
        for bit_depth in (8, 10):
            low, high = quant.qp_range(bit_depth)
            for qp_y in range(low, high + 1):
                for size in transform.SIZES:
                    coeff = rng.integers(-4000, 4001, (size, size))
                    levels = quant.quantize(coeff, qp_y, False, bit_depth, True)
                    dequant = quant.dequantize(levels, qp_y, False, bit_depth)
                    qp = quant.qp_prime(qp_y, False, bit_depth)
                    step = 2.0 ** ((qp - 4) / 6) * transform.scale(size, bit_depth)
                    self.assertLessEqual(np.abs(dequant - coeff).max(), step + 1, f"QP {qp_y} size {size}")

    def test_clip(self):
        coeff = np.full((32, 32), -32768)
        levels = quant.quantize(coeff, -12, False, 10, True)
        self.assertEqual(int(levels[0, 0]), -32768)
        levels = np.full((4, 4), 32767)
        self.assertEqual(int(quant.dequantize(levels, 51, False, 8)[0, 0]), 32767)

    def test_estimates(self):
        self.assertEqual(quant.rate_estimate(np.zeros((8, 8), dtype=np.int64)), 1)
        levels = np.zeros((4, 4), dtype=np.int64)
        levels[0, 0] = 3
        levels[2, 1] = -1
        self.assertEqual(quant.rate_estimate(levels), 4 + 5 + 3)
        levels = np.full((32, 32), -32768)
        self.assertEqual(quant.rate_estimate(levels), 10 + 1024 * 33)

        coeff = np.zeros((4, 4), dtype=np.int64)
        coeff[1, 1] = 100
        self.assertEqual(quant.dist_estimate(coeff, np.zeros_like(coeff), 8), 10000 >> 10)
        coeff = np.full((32, 32), 32767)
        self.assertEqual(quant.dist_estimate(coeff, -coeff, 10), (1 << 32) - 1)
        coeff = np.zeros((32, 32), dtype=np.int64)
        coeff[5, 7] = -3
        self.assertEqual(quant.dist_estimate(coeff, np.zeros_like(coeff), 10), 9)


if __name__ == "__main__":
    unittest.main()
