"""Model tests of the inter candidates of mode decision."""

import unittest

import numpy as np

from jvmodel import ipre, md, motion
from jvmodel.tables import LAMBDA_SSE, MD_CLOSE_CYCLES

QP = 30
BUDGET = 2900

# Luma TUs, chroma TUs of one component and split_transform_flag bins of the largest TUs of each CU size
ZERO_RESIDUAL = {8: (1, 1, 1), 16: (1, 1, 1), 32: (1, 1, 1), 64: (4, 4, 4)}


def noise_planes(rng, width, height, bitdepth):
    top = 1 << bitdepth
    return (rng.integers(0, top, (height, width)), rng.integers(0, top, (height // 2, width // 2)),
            rng.integers(0, top, (height // 2, width // 2)))


def shifted(planes, dx, dy):
    """Planes read at (x + dx, y + dy) with the edge repeated, dx and dy even luma samples."""
    out = []
    for plane, scale in zip(planes, (1, 2, 2)):
        rows, columns = plane.shape
        ys = np.clip(np.arange(rows)[:, None] + dy // scale, 0, rows - 1)
        xs = np.clip(np.arange(columns)[None, :] + dx // scale, 0, columns - 1)
        out.append(plane[ys, xs])
    return tuple(out)


def run_p_picture(src, ref_planes, width, height, bitdepth, qp, budget=BUDGET, refresh=None):
    ref = motion.Reference(*ref_planes, bitdepth)
    ctus = motion.picture_motion(src, ref, qp, bitdepth, refresh=refresh)
    neighbors = md.NeighborMap(width, height)
    results = []
    for entry in ctus:
        cand = ipre.ipre_ctu(src[0], width, height, entry["column"], entry["row"], bitdepth)
        result = md.md_ctu(src[0], src[1], src[2], width, height, entry["column"], entry["row"], bitdepth, qp,
                           budget, cand, neighbors=neighbors, inter=md.inter_ctu(ref, entry, refresh))
        result["kind"] = entry["kind"]
        results.append(result)
        print(f"  CTU {entry['address']} {entry['kind']}: passes {result['passes']}, t_end {result['t_end']}, "
              f"{len(result['cus'])} leaf CUs", flush=True)
    return results


def z_index(column, row):
    index = 0
    for bit in range(3):
        index |= ((column >> bit) & 1) << (2 * bit)
        index |= ((row >> bit) & 1) << (2 * bit + 1)
    return index


def clean_limits_hold(x, size, mvx, mvy, clean_x):
    """Clean-area limits and search range, written out from the column intra refresh rules."""
    if abs(mvx) > 512 or abs(mvy) > 192:
        return False
    if clean_x is None:
        return True
    luma_end = x + size - 1 + (mvx >> 2) + (4 if mvx % 4 else 0)
    chroma_end = x // 2 + size // 2 - 1 + (mvx >> 3) + (2 if mvx % 8 else 0)
    return luma_end <= clean_x - 6 and chroma_end <= clean_x // 2 - 3


class PictureTest(unittest.TestCase):
    def test_static_picture(self):
        print("md inter: a source equal to its reference is skip with the zero vector")
        rng = np.random.default_rng(21)
        planes = noise_planes(rng, 128, 128, 8)
        for result in run_p_picture(planes, planes, 128, 128, 8, QP):
            self.assertEqual(len(result["cus"]), 1)
            cu = result["cus"][0]
            self.assertEqual((cu["size"], cu["pred"], cu["merge_idx"], cu["mv"]), (64, md.PRED_SKIP, 0, (0, 0)))

            # J of a skip with no distortion, and one coded split flag plus the skip header
            self.assertEqual(cu["j"], (LAMBDA_SSE[QP] * 2 + 32768) >> 16)
            self.assertEqual(result["r_ctu"], 3)

            # Merge 0 ranks first, and its evaluation has no distortion and one cbf bit per TU
            for node in result["nodes"]:
                self.assertEqual((node.candidates[0]["kind"], node.candidates[0]["index"]), ("merge", 0))
                option = next(option for option in node.options
                              if option["index"] == 0 and option["variant"] == md.LARGEST)
                luma_tus, chroma_tus, split_bins = ZERO_RESIDUAL[node.size]
                rate = 5 + split_bins + luma_tus + 2 * chroma_tus
                self.assertEqual((option["d_y"], option["d_c"], option["r_y"], option["r_c"], option["rate"]),
                                 (0, 0, luma_tus, 2 * chroma_tus, rate))
                self.assertEqual(option["j"], (LAMBDA_SSE[QP] * rate + 32768) >> 16)

    def test_shifted_picture(self):
        print("md inter: a shifted reference gives skip with the shift after the first CTU")
        rng = np.random.default_rng(22)
        ref_planes = noise_planes(rng, 192, 128, 8)
        src = shifted(ref_planes, 6, -4)
        results = run_p_picture(src, ref_planes, 192, 128, 8, QP)

        # The first CTU has no neighbors, so its inter CUs take the vector from jv_fme
        for cu in results[0]["cus"]:
            self.assertIn(cu["pred"], (md.PRED_SKIP, md.PRED_MERGE, md.PRED_AMVP))
            self.assertEqual(cu["mv"], (24, -16))
        for result in results[1:]:
            cu = result["cus"][0]
            self.assertEqual((len(result["cus"]), cu["pred"], cu["merge_idx"], cu["mv"]),
                             (1, md.PRED_SKIP, 0, (24, -16)))

        # Decision words carry the prediction, merge index and vector
        for result, (x0, y0) in zip(results, [(64 * (k % 3), 64 * (k // 3)) for k in range(6)]):
            for cu in result["cus"]:
                fields = md.unpack_decision(result["words"][z_index((cu["x"] - x0) // 8, (cu["y"] - y0) // 8)])
                self.assertEqual((fields["pred"], fields["merge_idx"], fields["mv_x"], fields["mv_y"]),
                                 (cu["pred"], cu["merge_idx"]) + tuple(cu["mv"]))

    def test_clean_area(self):
        print("md inter: clean CTUs keep every vector inside the clean area")
        rng = np.random.default_rng(23)
        ref_planes = noise_planes(rng, 256, 64, 8)
        src = shifted(ref_planes, 24, 2)
        refresh = (2, 1)
        results = run_p_picture(src, ref_planes, 256, 64, 8, QP, refresh=refresh)
        self.assertEqual([result["kind"] for result in results], ["clean", "clean", "intra", "open"])
        checked = 0
        for result in results:
            clean_x = 128 if result["kind"] == "clean" else None
            for node in result["nodes"]:
                for candidate in node.candidates:
                    if candidate["kind"] in ("merge", "amvp"):
                        self.assertNotEqual(result["kind"], "intra")
                        self.assertTrue(clean_limits_hold(node.x, node.size, *candidate["mv"], clean_x),
                                        f"{candidate['kind']} {candidate['mv']} at ({node.x}, {node.y})")
                        checked += 1
            if result["kind"] == "intra":
                self.assertTrue(all(cu["pred"] in (md.PRED_INTRA, md.PRED_INTRA_NXN) for cu in result["cus"]))

        # The open CTU right of the column finds the shift
        self.assertTrue(any(cu["mv"] == (96, 8) for cu in results[3]["cus"]))
        self.assertGreater(checked, 0)
        print(f"  {checked} inter candidates checked")

    def test_cut_ctus(self):
        print("md inter: a 136x72 P picture with a refresh column and cut CTUs")
        rng = np.random.default_rng(26)
        ref_planes = noise_planes(rng, 136, 72, 10)
        src = shifted(ref_planes, -10, 6)
        results = run_p_picture(src, ref_planes, 136, 72, 10, 37, refresh=(1, 1))
        self.assertEqual([result["kind"] for result in results], ["clean", "intra", "open"] * 2)
        for address, result in enumerate(results):
            x0, y0 = 64 * (address % 3), 64 * (address // 3)
            clean_x = 64 if result["kind"] == "clean" else None
            covered = set()
            for cu in result["cus"]:
                self.assertLessEqual(cu["x"] + cu["size"], 136)
                self.assertLessEqual(cu["y"] + cu["size"], 72)
                self.assertTrue(clean_limits_hold(cu["x"], cu["size"], *cu["mv"], clean_x))
                for dy in range(0, cu["size"], 8):
                    for dx in range(0, cu["size"], 8):
                        covered.add(z_index((cu["x"] - x0 + dx) // 8, (cu["y"] - y0 + dy) // 8))

            # Cover every 8x8 block inside the picture once, and leave the others zero
            self.assertEqual(len(covered), result["n8"])
            self.assertEqual(sum((cu["size"] // 8) ** 2 for cu in result["cus"]), result["n8"])
            for block in set(range(64)) - covered:
                self.assertEqual(result["words"][block], 0)

    def test_reproducible_worst_case(self):
        print("md inter: noise at QP 0 after a noise reference, decided twice")
        rng = np.random.default_rng(24)
        ref_planes = noise_planes(rng, 128, 64, 8)
        src = noise_planes(rng, 128, 64, 8)
        first = run_p_picture(src, ref_planes, 128, 64, 8, 0)
        second = run_p_picture(src, ref_planes, 128, 64, 8, 0)
        for one, other in zip(first, second):
            self.assertEqual(one["words"], other["words"])
            self.assertEqual((one["r_ctu"], one["passes"], one["t_end"]), (other["r_ctu"], other["passes"],
                                                                            other["t_end"]))
            self.assertLessEqual(one["t_end"] + MD_CLOSE_CYCLES, one["b_eff"])
            for node in one["nodes"]:
                for candidate in node.candidates:
                    if candidate["kind"] in ("merge", "amvp"):
                        self.assertTrue(clean_limits_hold(node.x, node.size, *candidate["mv"], None))
        worst = max(result["t_end"] for result in first)
        print(f"  worst t_end {worst}, DECIDE {worst + MD_CLOSE_CYCLES} of budget {BUDGET}")


    def test_minimum_budget_with_motion(self):
        print("md inter: budget 1872 on a 128x120 P picture, pass 1 with its fetch charges")
        rng = np.random.default_rng(27)
        ref_planes = noise_planes(rng, 128, 120, 10)
        src = shifted(ref_planes, 6, -4)
        results = run_p_picture(src, ref_planes, 128, 120, 10, 22, budget=1872)
        for result in results:
            self.assertEqual(result["kind"], "open")

            # Charge 6 + 11, 24 + 11, 96 + 14 and 384 + 48 for each CU, counted here from the CU counts
            columns, rows = 8, result["n8"] // 8
            count16 = (columns // 2) * (rows // 2)
            count32 = (columns // 4) * (rows // 4)
            count64 = 1 if rows == 8 else 0
            charges = 17 * result["n8"] + 35 * count16 + 110 * count32 + 432 * count64
            self.assertEqual(result["passes"][0], result["n8"] + count16 + count32 + count64)
            self.assertEqual(result["b_eff"], max(336 + ((1536 * result["n8"]) >> 6), 336 + charges))
            self.assertGreaterEqual(result["t_end"], 240 + charges)
            self.assertLessEqual(result["t_end"] + MD_CLOSE_CYCLES, result["b_eff"])
        self.assertEqual([result["b_eff"] for result in results], [2856, 2856, 1928, 1928])


class NeighborTest(unittest.TestCase):
    """Candidates from hand-made jv_fme words and earlier decisions."""

    def setUp(self):
        rng = np.random.default_rng(25)
        self.width, self.height = 128, 64
        self.planes = noise_planes(rng, self.width, self.height, 8)
        self.ref = motion.Reference(*noise_planes(rng, self.width, self.height, 8), 8)

    def decide(self, column, fmv, neighbors, kind="open", clean_x=None):
        cand = ipre.ipre_ctu(self.planes[0], self.width, self.height, column, 0, 8)
        inter = {"kind": kind, "ref": self.ref, "fmv_words": fmv, "clean_x": clean_x}
        result = md.md_ctu(*self.planes, self.width, self.height, column, 0, 8, QP, BUDGET, cand,
                           neighbors=neighbors, inter=inter)
        return {(node.x, node.y, node.size): node for node in result["nodes"]}

    @staticmethod
    def fmv_words(vector_of):
        words = []
        for index in range(ipre.PU_COUNT):
            size, x, y = ipre.pu_offset(index)
            mvx, mvy = vector_of(size, x, y)
            words.append(motion.fmv_word(True, mvx, mvy, 1000))
        return words

    @staticmethod
    def inter_of(node):
        return sorted((candidate["index"], candidate["mv"]) for candidate in node.candidates
                      if candidate["kind"] in ("merge", "amvp"))

    def test_inside_ctu(self):
        print("md inter: neighbors inside the CTU take the same-size FME result")
        fmv = self.fmv_words(lambda size, x, y: (size + x // 4, -(y // 4)))
        nodes = self.decide(0, fmv, md.NeighborMap(self.width, self.height))

        # 16x16 CU at (16, 0): A1 is the 16x16 PU at (0, 0), A0 follows in z-scan, B lies above the picture
        node = nodes[(16, 0, 16)]
        self.assertEqual(self.inter_of(node), [(0, (16, 0)), (1, (0, 0)), (3, (20, 0))])
        amvp = next(candidate for candidate in node.candidates if candidate["kind"] == "amvp")
        self.assertEqual((amvp["mvp"], amvp["mvd"]), ((16, 0), (4, 0)))

        # 8x8 CU at (8, 8): A1 (7, 15) and B2 (7, 7) are 8x8 PUs (0, 8) and (0, 0), B1 (15, 7) is (8, 0), B0
        # (16, 7) follows
        node = nodes[(8, 8, 8)]
        self.assertEqual(self.inter_of(node), [(0, (8, -2)), (1, (10, 0)), (2, (8, 0)), (3, (10, -2))])
        amvp = next(candidate for candidate in node.candidates if candidate["kind"] == "amvp")
        self.assertEqual((amvp["mvp_idx"], amvp["mvp"]), (0, (8, -2)))

    def test_earlier_ctu(self):
        print("md inter: neighbors in the left CTU take its final decisions")
        neighbors = md.NeighborMap(self.width, self.height)
        neighbors.record({"x": 0, "y": 0, "size": 32, "pred": md.PRED_AMVP, "mv": (-40, 12), "modes": [0] * 4})
        neighbors.record({"x": 32, "y": 0, "size": 32, "pred": md.PRED_INTRA, "mv": (0, 0), "modes": [26] * 4})
        neighbors.record({"x": 0, "y": 32, "size": 32, "pred": md.PRED_SKIP, "mv": (8, 8), "modes": [0] * 4})
        neighbors.record({"x": 32, "y": 32, "size": 32, "pred": md.PRED_MERGE, "mv": (8, 8), "modes": [0] * 4})
        fmv = self.fmv_words(lambda size, x, y: (4, 4))

        # The 8x8 CU at (64, 0): A1 and A0 are intra, B lies above the picture, so AMVP predicts from zero
        nodes = self.decide(1, fmv, neighbors)
        self.assertEqual(self.inter_of(nodes[(64, 0, 8)]), [(0, (0, 0)), (3, (4, 4))])

        # The 32x32 CU at (64, 32): A1 (63, 63) is the merge CU, B1 and B0 are the 32x32 FME results above it
        # and B0 is pruned against B1, A0 lies below the picture, B2 (63, 31) is intra
        self.assertEqual(self.inter_of(nodes[(64, 32, 32)]), [(0, (8, 8)), (1, (4, 4)), (2, (0, 0)),
                                                              (3, (4, 4))])

    def test_clean_merge_dropped(self):
        print("md inter: a merge vector outside the clean area is dropped")
        neighbors = md.NeighborMap(self.width, self.height)
        neighbors.record({"x": 0, "y": 0, "size": 64, "pred": md.PRED_AMVP, "mv": (400, 0), "modes": [0] * 4})
        fmv = self.fmv_words(lambda size, x, y: (-40, 0))
        nodes = self.decide(1, fmv, neighbors, kind="clean", clean_x=128)

        # The 8x8 CU at (64, 0) ends at 64 + 7 + 100 > 122 with (400, 0)
        self.assertEqual(self.inter_of(nodes[(64, 0, 8)]), [(1, (0, 0)), (3, (-40, 0))])


if __name__ == "__main__":
    unittest.main()
