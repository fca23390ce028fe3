"""Model tests of mode decision."""

import os
import re
import tempfile
import unittest
from pathlib import Path
from types import SimpleNamespace

import numpy as np

from jvmodel import cost, intra, ipre, md, quant, tables, transform
from tests.test_ipre import DEFS, define_fields, zscan_key

QP = 30


def flat_picture(width, height, value=128):
    luma = np.full((height, width), value, dtype=np.int64)
    chroma = np.full((height // 2, width // 2), value, dtype=np.int64)
    return luma, chroma, chroma.copy()


def noise_picture(width, height, bitdepth, seed):
    rng = np.random.default_rng(seed)
    top = 1 << bitdepth
    return (rng.integers(0, top, (height, width)), rng.integers(0, top, (height // 2, width // 2)),
            rng.integers(0, top, (height // 2, width // 2)))


def run_picture(planes, width, height, bitdepth, qp, budget, is_p=False):
    """Mode decision of every CTU in raster order, with one neighbor map."""
    neighbors = md.NeighborMap(width, height)
    results = {}
    for row in range((height + 63) // 64):
        for column in range((width + 63) // 64):
            cand = ipre.ipre_ctu(planes[0], width, height, column, row, bitdepth)
            results[(column, row)] = md.md_ctu(planes[0], planes[1], planes[2], width, height, column, row,
                                               bitdepth, qp, budget, cand, is_p=is_p, neighbors=neighbors)
    return results


def z_block(index):
    x = y = 0
    for bit in range(3):
        x |= ((index >> (2 * bit)) & 1) << bit
        y |= ((index >> (2 * bit + 1)) & 1) << bit
    return 8 * x, 8 * y


# Independent coding of one TU from source neighbors
def brute_tu(planes, cidx, x, y, size, mode, width, height, bitdepth, qp):
    plane = planes[cidx]
    scale = 0 if cidx == 0 else 1

    def available(xn, yn):
        lx, ly = xn << scale, yn << scale
        if lx < 0 or ly < 0 or lx >= width or ly >= height:
            return False
        return zscan_key(lx, ly, width) <= zscan_key(x << scale, y << scale, width)

    left, top, corner = intra.reference_samples(lambda xn, yn: int(plane[yn][xn]), available, x, y, size, bitdepth)
    if cidx == 0 and intra.filter_flag(size, mode, 0):
        left, top, corner = intra.smoothed_reference(left, top, corner)
    pred = intra.predict(left, top, corner, size, mode, cidx, bitdepth)
    coeff = transform.forward(plane[y:y + size, x:x + size] - pred, bitdepth, cidx == 0 and size == 4)
    return quant.quantize_tu(coeff, qp, cidx != 0, bitdepth, True)


class TestLayouts(unittest.TestCase):
    def test_decision_fields_match_include(self):
        print("Decision fields against the shared include")
        fields = define_fields("JV_DEC_")

        # Drop the word width and the ring size, which are plain numbers
        self.assertEqual(fields.pop("w")[0], md.DEC_W)
        self.assertEqual(fields.pop("slots")[0], 2)
        self.assertEqual(fields, md.DEC_FIELDS)

    def test_prediction_codes_match_include(self):
        print("Prediction codes against the shared include")
        codes = {}
        for line in DEFS.read_text().splitlines():
            match = re.match(r"`define\s+JV_PRED_(\w+)\s+3'd(\d+)", line)
            if match:
                codes[match.group(1)] = int(match.group(2))
        self.assertEqual(codes, {"SKIP": md.PRED_SKIP, "MERGE": md.PRED_MERGE, "AMVP": md.PRED_AMVP,
                                 "INTRA": md.PRED_INTRA, "INTRA_NXN": md.PRED_INTRA_NXN})

    def test_decision_round_trip(self):
        print("Decision word round trip")
        fields = {"size": 2, "pred": 4, "tu_split": 1, "merge_idx": 2, "mv_x": -512, "mv_y": 191,
                  "mode0": 34, "mode1": 0, "mode2": 17, "mode3": 1}
        word = md.pack_decision(fields)
        self.assertEqual((word >> 8) & 0xFFFF, 0x10000 - 512)
        self.assertEqual(md.unpack_decision(word), fields)
        with self.assertRaises(ValueError):
            md.pack_decision(dict(fields, mv_x=1 << 15))

    def test_write_hex(self):
        print("Hex text of decision words")
        words = [md.pack_decision({"size": 3, "pred": 3, "mv_x": -1}), 0]
        with tempfile.TemporaryDirectory() as folder:
            path = os.path.join(folder, "dec.hex")
            md.write_hex(words, path, md.DEC_W)
            lines = Path(path).read_text().splitlines()
        self.assertEqual(lines, ["0000000000ffff0f", "0000000000000000"])

    def test_pass_counts(self):
        print("MD_PASSES layout")
        self.assertEqual(md.pack_passes((85, 85, 24)), 85 | (85 << 10) | (24 << 20))


class TestBudget(unittest.TestCase):
    def test_budget_arithmetic(self):
        print("Effective budget and pass cycles")
        self.assertEqual(tables.effective_budget(2900, 64), 2900)
        self.assertEqual(tables.effective_budget(2900, 56), 336 + ((2564 * 56) >> 6))
        self.assertEqual(tables.effective_budget(1872, 48), 336 + 1152)
        self.assertEqual(tables.MD_BUDGET_MIN, 1872)
        self.assertEqual([tables.MD_PASS_CYCLES[1][size] for size in (8, 16, 32, 64)], [6, 24, 96, 384])
        self.assertEqual([tables.MD_PASS_CYCLES[2][size] for size in (8, 16, 32, 64)], [4, 16, 64, 256])

    def test_fetch_charges(self):
        print("Fetch charges and the raised budget of a CTU with motion")
        self.assertEqual([tables.pass1_charge(size, True) for size in (8, 16, 32, 64)], [17, 35, 110, 432])
        self.assertEqual([tables.pass1_charge(size, False) for size in (8, 16, 32, 64)], [6, 24, 96, 384])
        self.assertEqual(tables.pass3_charge(32, True), 110)
        self.assertEqual(tables.pass3_charge(32, False), 96)

        # A full CTU with motion needs 2,520 cycles of pass 1, so every budget below 2,856 is raised to it
        full = sum(tables.pass1_charge(size, True) * (64 // size) ** 2 for size in (8, 16, 32, 64))
        self.assertEqual(full, 2520)
        self.assertEqual(tables.effective_budget(1872, 64, full), 2856)
        self.assertEqual(tables.effective_budget(2900, 64, full), 2900)
        self.assertLessEqual(tables.effective_budget(tables.MD_BUDGET_MIN, 64, full), tables.MD_BUDGET_MAX)
        self.assertEqual(tables.effective_budget(1872, 48, 0), 336 + 1152)

    def test_flat_full_budget(self):
        print("Flat CTU at the full budget")
        planes = flat_picture(64, 64)
        cand = ipre.ipre_ctu(planes[0], 64, 64, 0, 0, 8)
        result = md.md_ctu(*planes, 64, 64, 0, 0, 8, QP, 2900, cand)

        # Pass 1 ends at 1776 and pass 2 at 2800, which leaves no room for a pass 3 8x8 CU
        self.assertEqual(result["passes"], (85, 85, 0))
        self.assertEqual(result["t_end"], 2800)
        self.assertEqual(result["b_eff"], 2900)

        # One 64x64 planar CU with the largest TUs
        self.assertEqual(len(result["cus"]), 1)
        self.assertEqual(result["words"], [3 | (md.PRED_INTRA << 2)] * 64)
        lam = tables.LAMBDA_SSE[QP]
        self.assertEqual(result["r_ctu"], 1 + 3 + 4 + 4 + 8)
        self.assertEqual(result["j_ctu"], cost.rnd(lam, 19) + cost.rnd(lam, 1))

    def test_flat_p_picture_headers(self):
        print("Flat intra-only CTU of a P picture")
        planes = flat_picture(64, 64)
        cand = ipre.ipre_ctu(planes[0], 64, 64, 0, 0, 8)
        result = md.md_ctu(*planes, 64, 64, 0, 0, 8, QP, 2900, cand, is_p=True)
        self.assertEqual(result["r_ctu"], 1 + 5 + 4 + 4 + 8)

    def test_minimum_budget(self):
        print("Minimum budget stops after pass 1")
        planes = flat_picture(64, 64)
        cand = ipre.ipre_ctu(planes[0], 64, 64, 0, 0, 8)
        result = md.md_ctu(*planes, 64, 64, 0, 0, 8, QP, 1872, cand)
        self.assertEqual(result["passes"], (85, 0, 0))
        self.assertEqual(result["t_end"], 1776)

    def test_budget_cuts_pass_two(self):
        print("Budget 1944 ends pass 2 after twelve CUs")
        planes = flat_picture(64, 64)
        cand = ipre.ipre_ctu(planes[0], 64, 64, 0, 0, 8)
        result = md.md_ctu(*planes, 64, 64, 0, 0, 8, QP, 1944, cand)
        self.assertEqual(result["passes"], (85, 12, 0))
        self.assertEqual(result["t_end"], 1776 + 4 * 4 + 16 + 4 * 4 + 16 + 2 * 4)

    def test_budget_range(self):
        print("Budget outside the register range")
        planes = flat_picture(64, 64)
        cand = ipre.ipre_ctu(planes[0], 64, 64, 0, 0, 8)
        for budget in (1871, 2901):
            with self.assertRaises(ValueError):
                md.md_ctu(*planes, 64, 64, 0, 0, 8, QP, budget, cand)


class TestClosingDecision(unittest.TestCase):
    def make_node(self, size, inside=True):
        node = SimpleNamespace(size=size, inside=inside, children=[], options=[], split=False, j_star=0, best=None)
        return node

    def test_option_ties(self):
        print("Equal J goes to the smaller key")
        ctx = SimpleNamespace(lambda_sse=tables.LAMBDA_SSE[QP])
        node = self.make_node(8)
        node.options = [{"j": 50, "index": 5, "variant": md.LARGEST}, {"j": 50, "index": 4, "variant": md.SPLIT},
                        {"j": 50, "index": 4, "variant": md.LARGEST}, {"j": 51, "index": 0, "variant": md.SKIP}]
        md.close(ctx, node)
        self.assertEqual((node.best["index"], node.best["variant"]), (4, md.LARGEST))
        self.assertEqual(node.j_star, 50)

    def test_split_ties_to_leaf(self):
        print("Equal split and leaf costs keep the leaf")
        ctx = SimpleNamespace(lambda_sse=tables.LAMBDA_SSE[QP])
        flag = cost.rnd(ctx.lambda_sse, 1)
        node = self.make_node(16)
        node.children = [SimpleNamespace(j_star=25) for _ in range(4)]
        node.options = [{"j": 100, "index": 4, "variant": md.LARGEST}]
        md.close(ctx, node)
        self.assertFalse(node.split)
        self.assertEqual(node.j_star, 100 + flag)
        node.children[0].j_star = 24
        md.close(ctx, node)
        self.assertTrue(node.split)
        self.assertEqual(node.j_star, 99 + flag)

    def test_saturation(self):
        print("J sums saturate at 40 bits")
        ctx = SimpleNamespace(lambda_sse=tables.LAMBDA_SSE[QP])
        node = self.make_node(32, inside=False)
        node.children = [SimpleNamespace(j_star=(1 << 39)) for _ in range(3)]
        md.close(ctx, node)
        self.assertTrue(node.split)
        self.assertEqual(node.j_star, (1 << 40) - 1)


class TestNeighborEstimation(unittest.TestCase):
    def setUp(self):
        self.width, self.height = 128, 64
        self.planes = noise_picture(self.width, self.height, 8, 4)
        self.cand = ipre.ipre_ctu(self.planes[0], self.width, self.height, 1, 0, 8)
        self.neighbors = md.NeighborMap(self.width, self.height)
        self.ctx = md.Context(*self.planes, self.width, self.height, 1, 0, 8, QP, self.cand, False, self.neighbors)

    def test_left_ctu_modes(self):
        print("MPM from the left CTU's decisions")
        node = md.Node(64, 16, 16, self.width, self.height)
        self.neighbors.record({"x": 48, "y": 16, "size": 16, "pred": md.PRED_INTRA, "modes": [10, 0, 0, 0]})
        above = self.ctx.rank1_mode(16, 64, 0)
        self.assertEqual(md.estimated_mpm(self.ctx, node, 64, 16), intra.mpm_list(10, above))

        # An inter block on the left counts as DC
        self.neighbors.record({"x": 48, "y": 16, "size": 16, "pred": md.PRED_SKIP, "mv": (4, 0)})
        self.assertEqual(md.estimated_mpm(self.ctx, node, 64, 16), intra.mpm_list(None, above))

    def test_above_ctu_row_is_dc(self):
        print("MPM above the CTB row is DC")
        node = md.Node(80, 0, 16, self.width, self.height)
        left = self.ctx.rank1_mode(16, 64, 0)
        self.assertEqual(md.estimated_mpm(self.ctx, node, 80, 0), intra.mpm_list(left, None))

    def test_current_ctu_uses_rank1_of_same_size(self):
        print("MPM inside the CTU from rank 1 of the same size")
        node = md.Node(96, 32, 32, self.width, self.height)
        left = self.cand[ipre.pu_index(32, 0, 32)]["modes"][0]
        above = self.cand[ipre.pu_index(32, 32, 0)]["modes"][0]
        self.assertEqual(md.estimated_mpm(self.ctx, node, 96, 32), intra.mpm_list(left, above))
        node = md.Node(72, 8, 8, self.width, self.height)
        left = self.cand[ipre.pu_index(8, 0, 8)]["modes"][0]
        above = self.cand[ipre.pu_index(8, 8, 0)]["modes"][0]
        self.assertEqual(md.estimated_mpm(self.ctx, node, 72, 8), intra.mpm_list(left, above))

    def test_nxn_own_modes(self):
        print("MPM of NxN PUs from the candidate's own modes")
        node = md.Node(72, 8, 8, self.width, self.height)
        own = [3, 7, 11, 15]
        self.assertEqual(md.estimated_mpm(self.ctx, node, 76, 12, own), intra.mpm_list(11, 7))
        self.assertEqual(md.estimated_mpm(self.ctx, node, 76, 8, own),
                         intra.mpm_list(3, self.cand[ipre.pu_index(8, 8, 0)]["modes"][0]))
        self.assertEqual(md.estimated_mpm(self.ctx, node, 72, 12, own),
                         intra.mpm_list(self.cand[ipre.pu_index(8, 0, 8)]["modes"][0], 3))

    def test_missing_decisions(self):
        print("A neighbor CTU without decisions is an error")
        with self.assertRaises(ValueError):
            md.md_ctu(*self.planes, self.width, self.height, 1, 0, 8, QP, 2900, self.cand)


class TestPictures(unittest.TestCase):
    def check_result(self, result, column, row, width, height, planes, bitdepth, qp):
        x0, y0 = 64 * column, 64 * row
        records = result["cus"]

        # Leaves tile the valid area and the words follow them
        covered = 0
        for block in range(64):
            bx, by = z_block(block)
            x, y = x0 + bx, y0 + by
            if x >= width or y >= height:
                self.assertEqual(result["words"][block], 0)
                continue
            covering = [record for record in records
                        if record["x"] <= x < record["x"] + record["size"]
                        and record["y"] <= y < record["y"] + record["size"]]
            self.assertEqual(len(covering), 1)
            record = covering[0]
            fields = md.unpack_decision(result["words"][block])
            self.assertEqual(8 << fields["size"], record["size"])
            self.assertEqual(fields["pred"], record["pred"])
            self.assertEqual(fields["tu_split"], record["tu_split"])
            covered += 1
        self.assertEqual(covered, result["n8"])
        for record in records:
            self.assertTrue(ipre.inside(record["x"], record["y"], record["size"], width, height))

        # Each leaf keeps its cheapest option
        for node in result["nodes"]:
            self.assertGreaterEqual(len(node.options), 1)
            if node.best is not None:
                self.assertEqual(node.best["j"], min(option["j"] for option in node.options))

        # Time counter and pass counts
        p1, p2, p3 = result["passes"]
        self.assertEqual(p1, len(result["nodes"]))
        self.assertLessEqual(result["t_end"] + tables.MD_CLOSE_CYCLES, result["b_eff"])
        self.assertEqual(result["md_passes"], p1 | (p2 << 10) | (p3 << 20))

        # Rate of the CTU from the leaves and the coded split flags
        flags = 0
        for node in result["nodes"]:
            if node.size > 8 and any(record["x"] >= node.x and record["x"] < node.x + node.size
                                     and record["y"] >= node.y and record["y"] < node.y + node.size
                                     and record["size"] <= node.size for record in records):
                flags += 1
        self.assertEqual(result["r_ctu"], flags + sum(record["rate"] for record in records))

        # Recompute the pass 1 option of the first 8x8 CU with an intra 2Nx2N rank 1
        for node in result["nodes"]:
            rank1 = node.candidates[0]
            if node.size != 8 or rank1["kind"] != "intra":
                continue
            lam = tables.LAMBDA_SSE[qp]
            mode = rank1["modes"][0]
            luma = brute_tu(planes, 0, node.x, node.y, 8, mode, width, height, bitdepth, qp)
            cb = brute_tu(planes, 1, node.x // 2, node.y // 2, 4, mode, width, height, bitdepth, qp)
            cr = brute_tu(planes, 2, node.x // 2, node.y // 2, 4, mode, width, height, bitdepth, qp)
            rate = rank1["r_hdr"] + 1 + luma["rate"] + cb["rate"] + cr["rate"]
            j = min(luma["dist"] + cb["dist"] + cr["dist"] + cost.rnd(lam, rate), (1 << 40) - 1)
            self.assertEqual(node.options[0]["j"], j)
            self.assertEqual(node.options[0]["rate"], rate)
            break

        # Recompute every 8x8 option with 4x4 luma TUs
        checked = 0
        for node in result["nodes"]:
            if node.size != 8:
                continue
            for option in node.options:
                candidate = option["candidate"]
                if candidate["kind"] == "nxn":
                    modes = candidate["modes"]
                    r_tt = 0
                elif option["variant"] == md.SPLIT:
                    modes = candidate["modes"] * 4
                    r_tt = 1
                else:
                    continue
                lam = tables.LAMBDA_SSE[qp]
                d_y = r_y = 0
                for k in range(4):
                    luma = brute_tu(planes, 0, node.x + 4 * (k & 1), node.y + 4 * (k >> 1), 4, modes[k],
                                    width, height, bitdepth, qp)
                    d_y += luma["dist"]
                    r_y += luma["rate"]
                d_c = r_c = 0
                for cidx in (1, 2):
                    chroma = brute_tu(planes, cidx, node.x // 2, node.y // 2, 4, modes[0], width, height, bitdepth, qp)
                    d_c += chroma["dist"]
                    r_c += chroma["rate"]
                rate = candidate["r_hdr"] + r_tt + r_y + r_c
                self.assertEqual(option["rate"], rate)
                self.assertEqual(option["j"], min(d_y + d_c + cost.rnd(lam, rate), (1 << 40) - 1))
                checked += 1
        return checked

    def test_flat_bottom_row(self):
        print("Flat 56-line CTU with forced splits")
        width, height = 64, 120
        planes = flat_picture(width, height)
        results = run_picture(planes, width, height, 8, QP, 2900)
        result = results[(0, 1)]
        leaves = [(record["x"], record["y"], record["size"]) for record in result["cus"]]
        expected = [(0, 64, 32), (32, 64, 32), (0, 96, 16), (16, 96, 16), (32, 96, 16), (48, 96, 16)]
        expected += [(8 * k, 112, 8) for k in range(8)]
        self.assertEqual(sorted(leaves), sorted(expected))

        # DC wins at the left edge, where the MPM list starts with DC
        modes = {(record["x"], record["y"]): record["modes"][0] for record in result["cus"]}
        self.assertEqual(modes[(0, 96)], intra.DC)
        self.assertEqual(modes[(0, 112)], intra.DC)
        self.assertEqual(modes[(0, 64)], intra.PLANAR)
        self.assertEqual(modes[(16, 96)], intra.PLANAR)
        # Count the coded split flags of two 32x32 and four 16x16 nodes
        self.assertEqual(result["r_ctu"], 6 + 2 * 7 + 4 * 7 + 8 * 8)
        self.assertEqual(result["n8"], 56)
        self.assertEqual(result["b_eff"], 336 + ((2564 * 56) >> 6))
        self.check_result(result, 0, 1, width, height, planes, 8, QP)

    def test_noise_pictures(self):
        print("Noise pictures at 8 and 10 bits")
        checked = 0
        for width, height, bitdepth, qp, budget in ((128, 120, 8, QP, 2900), (72, 64, 10, -12, 1872),
                                                    (64, 64, 10, 51, 2400), (64, 64, 8, 0, 2900)):
            planes = noise_picture(width, height, bitdepth, width + qp)
            results = run_picture(planes, width, height, bitdepth, qp, budget)
            for (column, row), result in results.items():
                print(f"  {width}x{height} {bitdepth} bits QP {qp} CTU ({column}, {row}): "
                      f"passes {result['passes']}, t {result['t_end']}, R_ctu {result['r_ctu']}, "
                      f"{len(result['cus'])} CUs")
                checked += self.check_result(result, column, row, width, height, planes, bitdepth, qp)
        self.assertGreater(checked, 0)

    def test_words_from_packed_candidates(self):
        print("Packed candidate words give the same decisions")
        planes = noise_picture(64, 64, 8, 2)
        cand = ipre.ipre_ctu(planes[0], 64, 64, 0, 0, 8)
        first = md.md_ctu(*planes, 64, 64, 0, 0, 8, QP, 2600, cand)
        second = md.md_ctu(*planes, 64, 64, 0, 0, 8, QP, 2600, [entry["word"] for entry in cand])
        self.assertEqual(first["words"], second["words"])
        self.assertEqual(first["r_ctu"], second["r_ctu"])


if __name__ == "__main__":
    unittest.main()
