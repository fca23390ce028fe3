"""Model tests of motion vector prediction."""

import unittest

from jvmodel import mvpred

WIDTH = 256
HEIGHT = 192


class Grid:
    """Neighbor contents painted on rectangles, with a log of the positions asked."""

    def __init__(self):
        self.blocks = []
        self.asked = []

    def paint(self, x, y, w, h, content):
        self.blocks.append((x, y, w, h, content))

    def lookup(self, x, y):
        self.asked.append((x, y))
        for bx, by, bw, bh, content in reversed(self.blocks):
            if bx <= x < bx + bw and by <= y < by + bh:
                return content
        return None

    def picture(self, width=WIDTH, height=HEIGHT):
        return mvpred.Picture(width, height, self.lookup)


# A 16x16 CU at the top-left corner of CTU (1, 1), whose five neighbors lie in earlier CTUs
X = 64
Y = 64
S = 16
A1 = (X - 1, Y + S - 1)
B1 = (X + S - 1, Y - 1)
B0 = (X + S, Y - 1)
A0 = (X - 1, Y + S)
B2 = (X - 1, Y - 1)


def around(contents):
    """Paint one 4x4 block at each named neighbor location."""
    grid = Grid()
    for name, content in contents.items():
        x, y = {"A1": A1, "B1": B1, "B0": B0, "A0": A0, "B2": B2}[name]
        grid.paint(x & ~3, y & ~3, 4, 4, content)
    return grid


def names(candidates):
    return [candidate.source for candidate in candidates]


def vectors(candidates):
    return [candidate.mv for candidate in candidates]


class MergeTest(unittest.TestCase):
    def test_all_distinct(self):
        print("merge: five distinct neighbors")
        grid = around({"A1": (4, 0), "B1": (8, 0), "B0": (12, 0), "A0": (16, 0), "B2": (20, 0)})
        spatial = mvpred.spatial_merge(grid.picture(), X, Y, S, S)

        # B2 is left out because four candidates are available
        self.assertEqual(names(spatial), ["A1", "B1", "B0", "A0"])
        merge = mvpred.merge_list(grid.picture(), X, Y, S, S)
        self.assertEqual(vectors(merge), [(4, 0), (8, 0), (12, 0)])

    def test_pruned_pairs(self):
        print("merge: B1 equal to A1, B0 equal to B1, A0 equal to A1")
        grid = around({"A1": (4, 4), "B1": (4, 4), "B0": (4, 4), "A0": (4, 4), "B2": (-8, 2)})
        merge = mvpred.merge_list(grid.picture(), X, Y, S, S)

        # B0 is compared with B1 even though B1 itself was pruned
        self.assertEqual(names(merge), ["A1", "B2", "zero"])
        self.assertEqual(vectors(merge), [(4, 4), (-8, 2), (0, 0)])

    def test_pairs_not_compared(self):
        print("merge: B0 equal to A1 and B2 equal to A0 stay in the list")
        grid = around({"A1": (4, 4), "B1": (8, 0), "B0": (4, 4), "A0": "intra", "B2": (8, 8)})
        spatial = mvpred.spatial_merge(grid.picture(), X, Y, S, S)
        self.assertEqual(names(spatial), ["A1", "B1", "B0", "B2"])
        self.assertEqual(vectors(mvpred.merge_list(grid.picture(), X, Y, S, S)), [(4, 4), (8, 0), (4, 4)])

        grid = around({"A1": mvpred.INTRA, "B1": (8, 0), "A0": (-4, 12), "B2": (-4, 12)})
        merge = mvpred.merge_list(grid.picture(), X, Y, S, S)
        self.assertEqual(names(merge), ["B1", "A0", "B2"])

    def test_b2_pruned(self):
        print("merge: B2 equal to A1 or to B1")
        grid = around({"A1": (4, 0), "B2": (4, 0)})
        self.assertEqual(names(mvpred.merge_list(grid.picture(), X, Y, S, S)), ["A1", "zero", "zero"])
        grid = around({"B1": (0, 4), "B2": (0, 4)})
        self.assertEqual(names(mvpred.merge_list(grid.picture(), X, Y, S, S)), ["B1", "zero", "zero"])
        grid = around({"B0": (0, 4), "B2": (0, 4)})
        self.assertEqual(names(mvpred.merge_list(grid.picture(), X, Y, S, S)), ["B0", "B2", "zero"])

    def test_b2_with_three(self):
        print("merge: B2 joins when three are available")
        grid = around({"A1": (4, 0), "B1": (8, 0), "B0": (4, 0), "B2": (1, 1)})
        spatial = mvpred.spatial_merge(grid.picture(), X, Y, S, S)
        self.assertEqual(names(spatial), ["A1", "B1", "B0", "B2"])

    def test_zero_candidates(self):
        print("merge: zero candidates at the picture's first CU and after one neighbor")
        grid = Grid()
        grid.paint(0, 0, WIDTH, HEIGHT, (12, 12))
        self.assertEqual(vectors(mvpred.merge_list(grid.picture(), 0, 0, 64, 64)), [(0, 0)] * 3)
        grid = around({"A1": (-4, 0)})
        self.assertEqual(vectors(mvpred.merge_list(grid.picture(), X, Y, S, S)), [(-4, 0), (0, 0), (0, 0)])

    def test_zscan_unavailable(self):
        print("merge: later z-scan positions are not asked")
        grid = Grid()
        grid.paint(0, 0, WIDTH, HEIGHT, (4, 8))

        # The 8x8 CU at (8, 0): A1 (7, 7) and A0 (7, 8) of the CU at (0, 8) follow it, B positions are off
        # the picture
        merge = mvpred.merge_list(grid.picture(), 8, 0, 8, 8)
        self.assertEqual(names(merge), ["A1", "zero", "zero"])
        self.assertNotIn((7, 8), grid.asked)

        # The 8x8 CU at (8, 0) of CTU (1, 1): B0 (16, -1) lies in the CTU above, A0 (7, 8) follows the CU
        grid.asked.clear()
        grid.paint(64 + 16, 60, 4, 4, (0, 4))
        merge = mvpred.merge_list(grid.picture(), 64 + 8, 64, 8, 8)
        self.assertEqual(names(merge), ["A1", "B0", "zero"])
        self.assertEqual(vectors(merge), [(4, 8), (0, 4), (0, 0)])
        self.assertNotIn((64 + 7, 64 + 8), grid.asked)

        # The 8x8 CU at (8, 8) of CTU (1, 1): B0 (16, 7) lies in the next 16x16 block, which follows it
        grid.asked.clear()
        grid.paint(64 + 16, 64 + 4, 4, 4, (0, 4))
        merge = mvpred.merge_list(grid.picture(), 64 + 8, 64 + 8, 8, 8)
        self.assertEqual(vectors(merge), [(4, 8), (0, 0), (0, 0)])
        self.assertNotIn((64 + 16, 64 + 7), grid.asked)

    def test_ctu_above_right(self):
        print("merge: B0 in the CTU above and to the right")
        grid = Grid()
        grid.paint(128, 60, 4, 4, (40, -8))
        merge = mvpred.merge_list(grid.picture(), 64 + 48, 64, 16, 16)
        self.assertEqual(names(merge), ["B0", "zero", "zero"])

        # Off the right picture edge the same location does not exist
        grid = Grid()
        grid.paint(0, 0, 512, 512, (40, -8))
        merge = mvpred.merge_list(grid.picture(width=128), 64 + 48, 64, 16, 16)
        self.assertEqual(names(merge), ["A1", "zero", "zero"])


class AmvpTest(unittest.TestCase):
    def test_a0_before_a1(self):
        print("amvp: A0 before A1, B0 before B1 and B2")
        grid = around({"A0": (4, 0), "A1": (8, 0), "B0": (12, 0), "B1": (16, 0), "B2": (20, 0)})
        amvp = mvpred.amvp_list(grid.picture(), X, Y, S, S)
        self.assertEqual(vectors(amvp), [(4, 0), (12, 0)])

    def test_duplicate_removed(self):
        print("amvp: B equal to A is removed and the list padded with zero")
        grid = around({"A0": mvpred.INTRA, "A1": (8, 4), "B0": mvpred.INTRA, "B1": (8, 4)})
        self.assertEqual(vectors(mvpred.amvp_list(grid.picture(), X, Y, S, S)), [(8, 4), (0, 0)])

    def test_b_moves_to_a(self):
        print("amvp: B becomes A when neither A location is inter")
        grid = around({"A0": mvpred.INTRA, "A1": mvpred.INTRA, "B1": (-12, 4), "B2": (3, 3)})
        self.assertEqual(vectors(mvpred.amvp_list(grid.picture(), X, Y, S, S)), [(-12, 4), (0, 0)])
        grid = around({"B2": (3, 3)})
        self.assertEqual(vectors(mvpred.amvp_list(grid.picture(), X, Y, S, S)), [(3, 3), (0, 0)])

    def test_empty(self):
        print("amvp: no neighbors")
        self.assertEqual(vectors(mvpred.amvp_list(Grid().picture(), X, Y, S, S)), [(0, 0), (0, 0)])

    def test_only_a(self):
        print("amvp: A alone, then a B that differs")
        grid = around({"A1": (0, -4)})
        self.assertEqual(vectors(mvpred.amvp_list(grid.picture(), X, Y, S, S)), [(0, -4), (0, 0)])
        grid = around({"A1": (0, -4), "B2": (0, 4)})
        self.assertEqual(vectors(mvpred.amvp_list(grid.picture(), X, Y, S, S)), [(0, -4), (0, 4)])

    def test_zero_vector_neighbor(self):
        print("amvp: a zero vector of B is kept once")
        grid = around({"A1": (0, 0), "B0": (0, 0)})
        amvp = mvpred.amvp_list(grid.picture(), X, Y, S, S)
        self.assertEqual(names(amvp), ["A", "zero"])
        self.assertEqual(vectors(amvp), [(0, 0), (0, 0)])


if __name__ == "__main__":
    unittest.main()
