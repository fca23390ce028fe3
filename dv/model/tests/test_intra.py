"""Model tests of intra sample prediction, availability and MPM lists."""

import unittest

import numpy as np

from jvmodel import intra


def flat(n, value):
    return np.full(2 * n, value, dtype=np.int64)


# Scalar angular prediction written from the clause's equations, both branches
def angular_loops(left, top, corner, n, mode, cidx, bitdepth):
    def p(x, y):
        if x == -1 and y == -1:
            return int(corner)
        if x == -1:
            return int(left[y])
        return int(top[x])

    angle = intra.ANGLE[mode]
    ref = {}
    pred = [[0] * n for _ in range(n)]
    if mode >= 18:
        for x in range(0, n + 1):
            ref[x] = p(-1 + x, -1)
        if angle < 0:
            if (n * angle) >> 5 < -1:
                for x in range((n * angle) >> 5, 0):
                    ref[x] = p(-1, -1 + ((x * intra.INV_ANGLE[mode] + 128) >> 8))
        else:
            for x in range(n + 1, 2 * n + 1):
                ref[x] = p(-1 + x, -1)
        for y in range(n):
            index = ((y + 1) * angle) >> 5
            fraction = ((y + 1) * angle) & 31
            for x in range(n):
                if fraction:
                    pred[y][x] = ((32 - fraction) * ref[x + index + 1] + fraction * ref[x + index + 2] + 16) >> 5
                else:
                    pred[y][x] = ref[x + index + 1]
        if mode == 26 and cidx == 0 and n < 32:
            for y in range(n):
                pred[y][0] = min(max(p(0, -1) + ((p(-1, y) - p(-1, -1)) >> 1), 0), (1 << bitdepth) - 1)
    else:
        for x in range(0, n + 1):
            ref[x] = p(-1, -1 + x)
        if angle < 0:
            if (n * angle) >> 5 < -1:
                for x in range((n * angle) >> 5, 0):
                    ref[x] = p(-1 + ((x * intra.INV_ANGLE[mode] + 128) >> 8), -1)
        else:
            for x in range(n + 1, 2 * n + 1):
                ref[x] = p(-1, -1 + x)
        for x in range(n):
            index = ((x + 1) * angle) >> 5
            fraction = ((x + 1) * angle) & 31
            for y in range(n):
                if fraction:
                    pred[y][x] = ((32 - fraction) * ref[y + index + 1] + fraction * ref[y + index + 2] + 16) >> 5
                else:
                    pred[y][x] = ref[y + index + 1]
        if mode == 10 and cidx == 0 and n < 32:
            for x in range(n):
                pred[0][x] = min(max(p(-1, 0) + ((p(x, -1) - p(-1, -1)) >> 1), 0), (1 << bitdepth) - 1)
    return np.array(pred, dtype=np.int64)


class TestPrediction(unittest.TestCase):
    def test_dc_flat(self):
        print("DC of flat references")
        for n in (4, 8, 16, 32):
            pred = intra.predict(flat(n, 77), flat(n, 77), 77, n, intra.DC, 0, 8)
            self.assertTrue(np.all(pred == 77))

    def test_dc_filters(self):
        print("DC value and edge filters")
        left = flat(8, 50)
        top = flat(8, 100)
        pred = intra.predict(left, top, 0, 8, intra.DC, 0, 8)
        self.assertEqual(pred[0, 0], 75)
        self.assertTrue(np.all(pred[0, 1:] == 81))
        self.assertTrue(np.all(pred[1:, 0] == 69))
        self.assertTrue(np.all(pred[1:, 1:] == 75))

        # Chroma and 32x32 luma are not filtered
        self.assertTrue(np.all(intra.predict(left, top, 0, 8, intra.DC, 1, 8) == 75))
        self.assertTrue(np.all(intra.predict(flat(32, 50), flat(32, 100), 0, 32, intra.DC, 0, 8) == 75))

    def test_planar(self):
        print("Planar between a dark left and a bright top")
        pred = intra.predict(flat(4, 0), flat(4, 64), 0, 4, intra.PLANAR, 0, 8)
        expected = np.array([[32 + 8 * (x - y) for x in range(4)] for y in range(4)])
        np.testing.assert_array_equal(pred, expected)

        # A ramp along x stays a ramp
        top = np.arange(1, 17, dtype=np.int64) * 8
        left = flat(8, 0)
        pred = intra.predict(left, top, 0, 8, intra.PLANAR, 0, 8)
        for y in range(8):
            expected_row = [((7 - x) * 0 + (x + 1) * 72 + (7 - y) * top[x] + (y + 1) * 0 + 8) >> 4 for x in range(8)]
            np.testing.assert_array_equal(pred[y], expected_row)

    def test_vertical_horizontal_copies(self):
        print("Modes 26 and 10 copy the references")
        rng = np.random.default_rng(3)
        for n in (4, 8, 16, 32):
            left = rng.integers(0, 256, 2 * n)
            top = rng.integers(0, 256, 2 * n)
            corner = 99
            vertical = intra.predict(left, top, corner, n, intra.VERTICAL, 1, 8)
            horizontal = intra.predict(left, top, corner, n, intra.HORIZONTAL, 1, 8)
            for y in range(n):
                np.testing.assert_array_equal(vertical[y], top[:n])
                np.testing.assert_array_equal(horizontal[y], np.full(n, left[y]))

            # Luma below 32 filters the first column or row
            vertical = intra.predict(left, top, corner, n, intra.VERTICAL, 0, 8)
            horizontal = intra.predict(left, top, corner, n, intra.HORIZONTAL, 0, 8)
            column = np.clip(top[0] + ((left[:n] - corner) >> 1), 0, 255)
            row = np.clip(left[0] + ((top[:n] - corner) >> 1), 0, 255)
            if n < 32:
                np.testing.assert_array_equal(vertical[:, 0], column)
                np.testing.assert_array_equal(horizontal[0, :], row)
            else:
                np.testing.assert_array_equal(vertical[:, 0], np.full(n, top[0]))
                np.testing.assert_array_equal(horizontal[0, :], np.full(n, left[0]))
            np.testing.assert_array_equal(vertical[:, 1:], np.tile(top[1:n], (n, 1)))

    def test_boundary_filter_clips(self):
        print("Boundary filter clipping at 8 and 10 bits")
        pred = intra.predict(flat(8, 255), flat(8, 255), 0, 8, intra.VERTICAL, 0, 8)
        self.assertTrue(np.all(pred[:, 0] == 255))
        pred = intra.predict(flat(8, 0), flat(8, 0), 1023, 8, intra.HORIZONTAL, 0, 10)
        self.assertTrue(np.all(pred[0, :] == 0))
        pred = intra.predict(flat(8, 1023), flat(8, 1000), 0, 8, intra.HORIZONTAL, 0, 10)
        self.assertTrue(np.all(pred[0, :] == 1023))

    def test_diagonals(self):
        print("Diagonal modes 2, 18 and 34")
        left = np.arange(16, dtype=np.int64) * 3 + 10
        top = np.arange(16, dtype=np.int64) * 5 + 20
        corner = 7
        mode2 = intra.predict(left, top, corner, 4, 2, 0, 8)
        mode18 = intra.predict(left, top, corner, 4, 18, 0, 8)
        mode34 = intra.predict(left, top, corner, 4, 34, 0, 8)
        for y in range(4):
            for x in range(4):
                self.assertEqual(mode2[y, x], left[x + y + 1])
                self.assertEqual(mode34[y, x], top[x + y + 1])
                if x > y:
                    self.assertEqual(mode18[y, x], top[x - y - 1])
                elif x == y:
                    self.assertEqual(mode18[y, x], corner)
                else:
                    self.assertEqual(mode18[y, x], left[y - x - 1])

    def test_angular_against_loops(self):
        print("Every angular mode against the scalar equations")
        rng = np.random.default_rng(11)
        for bitdepth in (8, 10):
            for n in (4, 8, 16, 32):
                for _ in range(3):
                    left = rng.integers(0, 1 << bitdepth, 2 * n)
                    top = rng.integers(0, 1 << bitdepth, 2 * n)
                    corner = int(rng.integers(0, 1 << bitdepth))
                    for mode in range(2, 35):
                        for cidx in (0, 1):
                            expected = angular_loops(left, top, corner, n, mode, cidx, bitdepth)
                            got = intra.predict(left, top, corner, n, mode, cidx, bitdepth)
                            np.testing.assert_array_equal(got, expected, err_msg=f"n {n} mode {mode}")


class TestReferences(unittest.TestCase):
    def test_no_neighbors(self):
        print("Substitution with no neighbors")
        for bitdepth, fill in ((8, 128), (10, 512)):
            left, top, corner = intra.reference_samples(lambda x, y: 0, lambda x, y: False, 0, 0, 8, bitdepth)
            self.assertTrue(np.all(left == fill) and np.all(top == fill))
            self.assertEqual(corner, fill)

    def test_substitution_order(self):
        print("Substitution from the search order")
        # Sample value encodes the position
        def sample(x, y):
            return 100 + 10 * y + x

        # Only the top row: left and corner take the first top sample
        left, top, corner = intra.reference_samples(sample, lambda x, y: y == 7 and x >= 8, 8, 8, 4, 8)
        np.testing.assert_array_equal(top, [sample(8 + i, 7) for i in range(8)])
        self.assertEqual(corner, sample(8, 7))
        self.assertTrue(np.all(left == sample(8, 7)))

        # Only the upper left column: bottom-left repeats the last available sample
        left, top, corner = intra.reference_samples(sample, lambda x, y: x == 7 and 8 <= y < 12, 8, 8, 4, 8)
        np.testing.assert_array_equal(left[:4], [sample(7, 8 + i) for i in range(4)])
        self.assertTrue(np.all(left[4:] == sample(7, 11)))
        self.assertEqual(corner, sample(7, 8))
        self.assertTrue(np.all(top == sample(7, 8)))

        # Missing above-right repeats the last top sample
        left, top, corner = intra.reference_samples(sample, lambda x, y: not (y == 7 and x >= 12), 8, 8, 4, 8)
        np.testing.assert_array_equal(top[:4], [sample(8 + i, 7) for i in range(4)])
        self.assertTrue(np.all(top[4:] == sample(11, 7)))
        self.assertEqual(corner, sample(7, 7))

    def test_filter(self):
        print("Reference smoothing and its flag")
        left = np.array([10, 20, 30, 40, 50, 60, 70, 80] * 2, dtype=np.int64)
        top = np.array([0, 4, 8, 12, 16, 20, 24, 28] * 2, dtype=np.int64)
        corner = 6
        new_left, new_top, new_corner = intra.filter_reference(left, top, corner, 8, intra.PLANAR, 0)
        self.assertEqual(new_corner, (10 + 12 + 0 + 2) >> 2)
        self.assertEqual(new_left[0], (6 + 20 + 20 + 2) >> 2)
        self.assertEqual(new_left[1], (10 + 40 + 30 + 2) >> 2)
        self.assertEqual(new_left[15], 80)
        self.assertEqual(new_top[0], (6 + 0 + 4 + 2) >> 2)
        self.assertEqual(new_top[15], 28)

        expected = {
            4: set(),
            8: {0, 2, 18, 34},
            16: {0} | set(range(2, 9)) | set(range(12, 25)) | set(range(28, 35)),
            32: {0} | (set(range(2, 35)) - {10, 26}),
        }
        for n, modes in expected.items():
            flagged = {mode for mode in range(35) if intra.filter_flag(n, mode, 0)}
            self.assertEqual(flagged, modes, f"n {n}")
            self.assertFalse(any(intra.filter_flag(n, mode, 1) for mode in range(35)))


class TestAvailability(unittest.TestCase):
    def test_zscan(self):
        print("z-scan availability")
        cases = [
            ((8, 0), (7, 0), True),
            ((8, 0), (7, 8), False),
            ((0, 8), (8, 7), True),
            ((8, 8), (16, 7), False),
            ((16, 16), (32, 15), False),
            ((16, 0), (15, 16), False),
            ((0, 16), (16, 15), True),
            ((4, 0), (3, 4), False),
            ((4, 4), (8, 3), False),
            ((0, 4), (4, 3), True),
            ((0, 64), (64, 63), True),
            ((64, 0), (63, 64), False),
            ((64, 64), (63, 63), True),
            ((0, 0), (-1, 0), False),
            ((0, 0), (0, -1), False),
            ((120, 0), (128, -1), False),
            ((0, 64), (0, 128), False),
        ]
        for current, neighbor, expected in cases:
            got = intra.zscan_available(current[0], current[1], neighbor[0], neighbor[1], 128, 128)
            self.assertEqual(got, expected, f"{current} -> {neighbor}")

        # A position in the current 4x4 block is not later in the z-scan
        self.assertTrue(intra.zscan_available(4, 4, 7, 7, 128, 128))
        self.assertTrue(intra.zscan_available(8, 8, 8, 8, 128, 128))

        # The right picture edge ends the neighbor row
        self.assertFalse(intra.zscan_available(64, 64, 128, 63, 128, 128))
        self.assertTrue(intra.zscan_available(64, 64, 127, 63, 128, 128))


class TestMostProbableModes(unittest.TestCase):
    def test_rules(self):
        print("MPM rules")
        self.assertEqual(intra.mpm_list(None, None), [0, 1, 26])
        self.assertEqual(intra.mpm_list(0, 0), [0, 1, 26])
        self.assertEqual(intra.mpm_list(1, None), [0, 1, 26])
        self.assertEqual(intra.mpm_list(10, 10), [10, 9, 11])
        self.assertEqual(intra.mpm_list(2, 2), [2, 33, 3])
        self.assertEqual(intra.mpm_list(34, 34), [34, 33, 3])
        self.assertEqual(intra.mpm_list(5, 9), [5, 9, 0])
        self.assertEqual(intra.mpm_list(0, 9), [0, 9, 1])
        self.assertEqual(intra.mpm_list(9, 1), [9, 1, 0])
        self.assertEqual(intra.mpm_list(0, 1), [0, 1, 26])
        self.assertEqual(intra.mpm_list(1, 0), [1, 0, 26])
        self.assertEqual(intra.mpm_list(None, 26), [1, 26, 0])

    def test_mode_syntax(self):
        print("Luma mode syntax")
        candidates = [5, 9, 0]
        self.assertEqual(intra.mode_syntax(9, candidates), (1, 1, 0))
        self.assertEqual(intra.mode_syntax(1, candidates), (0, 0, 0))
        self.assertEqual(intra.mode_syntax(6, candidates), (0, 0, 4))
        self.assertEqual(intra.mode_syntax(34, candidates), (0, 0, 31))
        decoded = set()
        for mode in range(35):
            if mode in candidates:
                continue
            _, _, remainder = intra.mode_syntax(mode, candidates)
            value = remainder
            for candidate in sorted(candidates):
                if value >= candidate:
                    value += 1
            self.assertEqual(value, mode)
            decoded.add(remainder)
        self.assertEqual(decoded, set(range(32)))


if __name__ == "__main__":
    unittest.main()
