"""Model tests of the cost measures and intra preselection."""

import os
import re
import tempfile
import unittest
from pathlib import Path

import numpy as np

from jvmodel import cost, intra, ipre

DEFS = Path(__file__).resolve().parents[3] / "rtl" / "include" / "jv_defs.vh"


def define_fields(prefix):
    """Bit ranges of the `define lines with a prefix, as (low, width)."""
    fields = {}
    for line in DEFS.read_text().splitlines():
        match = re.match(r"`define\s+" + prefix + r"(\w+)\s+(\d+)(?::(\d+))?\s*$", line)
        if match:
            high = int(match.group(2))
            low = int(match.group(3)) if match.group(3) is not None else high
            fields[match.group(1).lower()] = (low, high - low + 1)
    return fields


# Independent z-scan order: CTB raster address, then the quadrant at every level
def zscan_key(x, y, width):
    ctbs_wide = (width + 63) // 64
    key = [(y // 64) * ctbs_wide + x // 64]
    for size in (32, 16, 8, 4):
        key.append(((y % (2 * size)) // size) * 2 + (x % (2 * size)) // size)
    return tuple(key)


def brute_references(src, x, y, size, width, height):
    def available(xn, yn):
        if xn < 0 or yn < 0 or xn >= width or yn >= height:
            return False
        return zscan_key(xn, yn, width) <= zscan_key(x, y, width)
    return intra.reference_samples(lambda xn, yn: int(src[yn][xn]), available, x, y, size, 8)


def brute_costs(src, x, y, size, width, height):
    left, top, corner = brute_references(src, x, y, size, width, height)
    costs = []
    for mode in range(35):
        pred = intra.predict_block(left, top, corner, size, mode, 0, 8)
        total = 0
        for by in range(0, size, 8):
            for bx in range(0, size, 8):
                block = src[y + by:y + by + 8, x + bx:x + bx + 8] - pred[by:by + 8, bx:bx + 8]
                total += cost.satd8(block)
        costs.append(total)
    return costs


def brute_rank(costs):
    ranked = sorted((value, mode) for mode, value in enumerate(costs))[:3]
    return [mode for _, mode in ranked], [value for value, _ in ranked]


class TestCostMeasures(unittest.TestCase):
    def test_satd_hand_values(self):
        print("SATD of hand-checked blocks")
        self.assertEqual(cost.satd8(np.ones((8, 8))), 16)
        self.assertEqual(cost.satd4(np.ones((4, 4))), 8)
        impulse = np.zeros((8, 8), dtype=np.int64)
        impulse[3, 5] = -3
        self.assertEqual(cost.satd8(impulse), (64 * 3 + 2) >> 2)
        impulse = np.zeros((4, 4), dtype=np.int64)
        impulse[1, 2] = 3
        self.assertEqual(cost.satd4(impulse), (16 * 3 + 1) >> 1)
        self.assertEqual(cost.satd8(np.zeros((8, 8))), 0)

    def test_satd_rounds_per_block(self):
        print("SATD of a 16x16 block is the sum of rounded 8x8 SATDs")
        block = np.zeros((16, 16), dtype=np.int64)
        block[0, 0] = 1
        block[8, 8] = 1
        self.assertEqual(int(cost.satd(block)), 2 * ((64 + 2) >> 2))
        rng = np.random.default_rng(5)
        block = rng.integers(-255, 256, (32, 32))
        expected = sum(cost.satd8(block[y:y + 8, x:x + 8]) for y in range(0, 32, 8) for x in range(0, 32, 8))
        self.assertEqual(int(cost.satd(block)), expected)

    def test_hadamard_against_definition(self):
        print("Hadamard matrices from the popcount definition")
        for size, matrix in ((4, cost.H4), (8, cost.H8)):
            for i in range(size):
                for j in range(size):
                    self.assertEqual(matrix[i, j], (-1) ** bin(i & j).count("1"))

    def test_sad_sse(self):
        print("SAD and SSE")
        a = np.array([[1, 5], [9, 0]])
        b = np.array([[4, 5], [7, 3]])
        self.assertEqual(cost.sad(a, b), 3 + 0 + 2 + 3)
        self.assertEqual(cost.sse(a, b), 9 + 0 + 4 + 9)


class TestCandidateWord(unittest.TestCase):
    def test_fields_match_include(self):
        print("Candidate fields against the shared include")
        fields = define_fields("JV_CAND_")

        # Drop the word width and the ring size, which are plain numbers
        self.assertEqual(fields.pop("w")[0], ipre.CAND_W)
        self.assertEqual(fields.pop("slots")[0], 3)
        expected = {name: ipre.CAND_FIELDS[name] for name in ipre.CAND_FIELDS}
        self.assertEqual(fields, expected)

    def test_pack_round_trip(self):
        print("Candidate word round trip")
        candidate = {"valid": True, "modes": [34, 0, 17], "costs": [(1 << 28) - 1, 5, 6],
                     "nxn_modes": [1, 2, 3, 4], "nxn_satd": 12345}
        word = ipre.pack_candidate(candidate)
        self.assertEqual(word >> 154, 1)
        self.assertEqual(word & 63, 34)
        self.assertEqual((word >> 6) & ((1 << 28) - 1), (1 << 28) - 1)
        back = ipre.unpack_candidate(word)
        for key in ("modes", "costs", "nxn_modes", "nxn_satd"):
            self.assertEqual(back[key], candidate[key])
        self.assertEqual(ipre.pack_candidate({"valid": False}), 0)
        with self.assertRaises(ValueError):
            ipre.pack_candidate(dict(candidate, costs=[1 << 28, 0, 0]))

    def test_pu_indices(self):
        print("PU indices in z-order per size")
        self.assertEqual(ipre.pu_offset(0), (64, 0, 0))
        self.assertEqual(ipre.pu_offset(2), (32, 32, 0))
        self.assertEqual(ipre.pu_offset(3), (32, 0, 32))
        self.assertEqual(ipre.pu_offset(5 + 3), (16, 16, 16))
        self.assertEqual(ipre.pu_offset(5 + 4), (16, 32, 0))
        self.assertEqual(ipre.pu_offset(21 + 63), (8, 56, 56))
        for index in range(85):
            size, dx, dy = ipre.pu_offset(index)
            self.assertEqual(ipre.pu_index(size, dx, dy), index)

    def test_write_hex(self):
        print("Hex text of candidate words")
        words = [0, (1 << 155) - 1, 0x1234]
        with tempfile.TemporaryDirectory() as folder:
            path = os.path.join(folder, "cand.hex")
            ipre.write_hex(words, path, 155)
            lines = Path(path).read_text().splitlines()
        self.assertEqual(len(lines), 3)
        self.assertTrue(all(len(line) == 39 for line in lines))
        self.assertEqual([int(line, 16) for line in lines], words)
        with self.assertRaises(ValueError):
            ipre.write_hex([1 << 155], os.devnull, 155)


class TestIntraPreselection(unittest.TestCase):
    def test_flat_ties(self):
        print("Flat CTUs rank planar, DC and mode 2 at zero cost")
        for value, ctu in ((128, (0, 0)), (77, (1, 1))):
            src = np.full((128, 128), value, dtype=np.int64)
            candidates = ipre.ipre_ctu(src, 128, 128, ctu[0], ctu[1], 8)
            for index, candidate in enumerate(candidates):
                self.assertTrue(candidate["valid"])
                self.assertEqual(candidate["modes"], [0, 1, 2])
                self.assertEqual(candidate["costs"], [0, 0, 0])
                expected = (1 << 154) | (1 << 34) | (2 << 68)
                self.assertEqual(candidate["word"], expected, f"PU {index}")
                if index >= 21:
                    self.assertEqual(candidate["nxn_modes"], [0, 0, 0, 0])

    def test_noise_against_brute_force(self):
        print("Noise CTU against a brute-force sweep")
        rng = np.random.default_rng(21)
        width, height = 192, 128
        src = rng.integers(0, 256, (height, width))
        candidates = ipre.ipre_ctu(src, width, height, 1, 1, 8)
        x0, y0 = 64, 64
        costs32 = {}
        for index in range(1, 85):
            size, dx, dy = ipre.pu_offset(index)
            costs = brute_costs(src, x0 + dx, y0 + dy, size, width, height)
            if size == 32:
                costs32[index] = costs
            modes, values = brute_rank(costs)
            self.assertEqual(candidates[index]["modes"], modes, f"PU {index}")
            self.assertEqual(candidates[index]["costs"], values, f"PU {index}")

            # Pick the 4x4 modes
            if size == 8:
                total = 0
                for k in range(4):
                    bx = x0 + dx + 4 * (k & 1)
                    by = y0 + dy + 4 * (k >> 1)
                    left, top, corner = brute_references(src, bx, by, 4, width, height)
                    scores = []
                    for mode in modes:
                        pred = intra.predict_block(left, top, corner, 4, mode, 0, 8)
                        scores.append(cost.satd4(src[by:by + 4, bx:bx + 4] - pred))
                    best = scores.index(min(scores))
                    self.assertEqual(candidates[index]["nxn_modes"][k], modes[best], f"PU {index} block {k}")
                    total += scores[best]
                self.assertEqual(candidates[index]["nxn_satd"], total, f"PU {index}")

        modes, values = brute_rank([sum(costs32[index][mode] for index in range(1, 5)) for mode in range(35)])
        self.assertEqual(candidates[0]["modes"], modes)
        self.assertEqual(candidates[0]["costs"], values)
        for candidate in candidates:
            self.assertEqual(ipre.unpack_candidate(candidate["word"])["modes"], candidate["modes"])

    def test_bottom_row_validity(self):
        print("Valid bits of a 56-line CTU")
        rng = np.random.default_rng(8)
        width, height = 64, 120
        src = rng.integers(0, 1024, (height, width))
        candidates = ipre.ipre_ctu(src, width, height, 0, 1, 10)
        valid = [candidate["valid"] for candidate in candidates]
        self.assertFalse(valid[0])
        self.assertEqual(sum(valid[1:5]), 2)
        self.assertEqual(sum(valid[5:21]), 12)
        self.assertEqual(sum(valid[21:85]), 56)
        for index, candidate in enumerate(candidates):
            size, dx, dy = ipre.pu_offset(index)
            self.assertEqual(candidate["valid"], 64 + dy + size <= height, f"PU {index}")
            if not candidate["valid"]:
                self.assertEqual(candidate["word"], 0)

    def test_right_edge_ctu(self):
        print("Narrow CTU at the right edge")
        rng = np.random.default_rng(9)
        width, height = 88, 64
        src = rng.integers(0, 256, (height, width))
        candidates = ipre.ipre_ctu(src, width, height, 1, 0, 8)
        valid = [index for index, candidate in enumerate(candidates) if candidate["valid"]]
        expected = [index for index in range(85)
                    if 64 + ipre.pu_offset(index)[1] + ipre.pu_offset(index)[0] <= width]
        self.assertEqual(valid, expected)
        self.assertEqual(len([index for index in valid if index >= 21]), 24)
        self.assertEqual(len([index for index in valid if 5 <= index < 21]), 4)


if __name__ == "__main__":
    unittest.main()
