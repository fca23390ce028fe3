"""Model tests of motion search."""

import os
import re
import tempfile
import unittest

import numpy as np

from jvmodel import clips, cost, ipre, motion, tables
from tests.test_ipre import DEFS, define_fields


def define_value(name):
    match = re.search(r"`define\s+" + name + r"\s+(?:\d+'d)?(\d+)\s*$", DEFS.read_text(), re.MULTILINE)
    if match is None:
        raise AssertionError(f"{name} is not in the shared include")
    return int(match.group(1))


def noise_reference(width, height, bit_depth, seed):
    rng = np.random.default_rng(seed)
    top = 1 << bit_depth
    return motion.Reference(rng.integers(0, top, (height, width)), rng.integers(0, top, (height // 2, width // 2)),
                            rng.integers(0, top, (height // 2, width // 2)), bit_depth)


def smooth_reference(width, height, bit_depth, seed):
    """Low-pass noise, so that searches have a clear minimum."""
    rng = np.random.default_rng(seed)
    top = (1 << bit_depth) - 1

    def plane(rows, columns):
        coarse = rng.integers(0, top + 1, (rows // 8 + 2, columns // 8 + 2)).astype(np.float64)
        ys = np.arange(rows) / 8.0
        xs = np.arange(columns) / 8.0
        y0, x0 = ys.astype(int), xs.astype(int)
        fy, fx = (ys - y0)[:, None], (xs - x0)[None, :]
        value = (coarse[np.ix_(y0, x0)] * (1 - fy) * (1 - fx) + coarse[np.ix_(y0 + 1, x0)] * fy * (1 - fx)
                 + coarse[np.ix_(y0, x0 + 1)] * (1 - fy) * fx + coarse[np.ix_(y0 + 1, x0 + 1)] * fy * fx)
        return np.clip(np.rint(value), 0, top).astype(np.int64)

    return motion.Reference(plane(height, width), plane(height // 2, width // 2), plane(height // 2, width // 2),
                            bit_depth)


def clamped(plane, ys, xs):
    """Samples of a plane at any positions, every coordinate clamped into the plane."""
    ys = np.clip(np.asarray(ys), 0, plane.shape[0] - 1)
    xs = np.clip(np.asarray(xs), 0, plane.shape[1] - 1)
    return plane[np.ix_(ys, xs)]


def shifted_source(ref, dx, dy):
    """A source whose content is the reference moved by (dx, dy) full samples, with padding."""
    height, width = ref.luma.shape
    return clamped(ref.luma, np.arange(height) + dy, np.arange(width) + dx)


# Direct forms of H.265 clauses 8.5.3.3.3.2, 8.5.3.3.3.3 and 8.5.3.3.4.2, one sample at a time
def standard_luma(plane, x_pb, y_pb, mvx, mvy, w, h, bit_depth):
    height, width = plane.shape

    def sample(x, y):
        return int(plane[min(max(y, 0), height - 1), min(max(x, 0), width - 1)])

    shift1, shift2, shift3 = bit_depth - 8, 6, 14 - bit_depth

    # Quarter, half and three-quarter phases as the clause writes them for the samples a, b and c
    def filt(phase, s):
        if phase == 1:
            return -s(-3) + 4 * s(-2) - 10 * s(-1) + 58 * s(0) + 17 * s(1) - 5 * s(2) + s(3)
        if phase == 2:
            return -s(-3) + 4 * s(-2) - 11 * s(-1) + 40 * s(0) + 40 * s(1) - 11 * s(2) + 4 * s(3) - s(4)
        return s(-2) - 5 * s(-1) + 17 * s(0) + 58 * s(1) - 10 * s(2) + 4 * s(3) - s(4)

    out = np.zeros((h, w), dtype=np.int64)
    x_frac, y_frac = mvx & 3, mvy & 3
    for y_l in range(h):
        for x_l in range(w):
            x_int = x_pb + (mvx >> 2) + x_l
            y_int = y_pb + (mvy >> 2) + y_l
            if x_frac == 0 and y_frac == 0:
                value = sample(x_int, y_int) << shift3
            elif y_frac == 0:
                value = filt(x_frac, lambda k: sample(x_int + k, y_int)) >> shift1
            elif x_frac == 0:
                value = filt(y_frac, lambda k: sample(x_int, y_int + k)) >> shift1
            else:
                column = {k: filt(x_frac, lambda i, k=k: sample(x_int + i, y_int + k)) >> shift1
                          for k in range(-3, 5)}
                value = filt(y_frac, lambda k: column[k]) >> shift2
            shift = 14 - bit_depth
            out[y_l, x_l] = min(max((value + (1 << (shift - 1))) >> shift, 0), (1 << bit_depth) - 1)
    return out


CHROMA_COEFFICIENTS = {1: (-2, 58, 10, -2), 2: (-4, 54, 16, -2), 3: (-6, 46, 28, -4), 4: (-4, 36, 36, -4),
                       5: (-4, 28, 46, -6), 6: (-2, 16, 54, -4), 7: (-2, 10, 58, -2)}


def standard_chroma(plane, x_c, y_c, mvx, mvy, w, h, bit_depth):
    height, width = plane.shape

    def sample(x, y):
        return int(plane[min(max(y, 0), height - 1), min(max(x, 0), width - 1)])

    def filt(phase, s):
        taps = CHROMA_COEFFICIENTS[phase]
        return sum(taps[i] * s(i - 1) for i in range(4))

    shift1, shift2, shift3 = bit_depth - 8, 6, 14 - bit_depth
    out = np.zeros((h, w), dtype=np.int64)
    x_frac, y_frac = mvx & 7, mvy & 7
    for y_l in range(h):
        for x_l in range(w):
            x_int = x_c + (mvx >> 3) + x_l
            y_int = y_c + (mvy >> 3) + y_l
            if x_frac == 0 and y_frac == 0:
                value = sample(x_int, y_int) << shift3
            elif y_frac == 0:
                value = filt(x_frac, lambda k: sample(x_int + k, y_int)) >> shift1
            elif x_frac == 0:
                value = filt(y_frac, lambda k: sample(x_int, y_int + k)) >> shift1
            else:
                column = {k: filt(x_frac, lambda i, k=k: sample(x_int + i, y_int + k)) >> shift1
                          for k in range(-1, 3)}
                value = filt(y_frac, lambda k: column[k]) >> shift2
            shift = 14 - bit_depth
            out[y_l, x_l] = min(max((value + (1 << (shift - 1))) >> shift, 0), (1 << bit_depth) - 1)
    return out


# Hadamard transform by the Sylvester construction, in its own row order
def sylvester(size):
    matrix = np.array([[1]], dtype=np.int64)
    while matrix.shape[0] < size:
        matrix = np.block([[matrix, matrix], [matrix, -matrix]])
    return matrix


def satd_by_product(difference):
    h8 = sylvester(8)
    total = 0
    rows, columns = difference.shape
    for y in range(0, rows, 8):
        for x in range(0, columns, 8):
            block = difference[y:y + 8, x:x + 8]
            total += (int(np.abs(h8 @ block @ h8.T).sum()) + 2) >> 2
    return total


def mvd_bits(d):
    """Bins of one MVD component from the binarization of H.265 clause 9.3.3 (EG1 for abs_mvd_minus2)."""
    magnitude = abs(d)
    bins = 1
    if magnitude > 0:
        bins += 2
    if magnitude > 1:
        value, k = magnitude - 2, 1
        while value >= (1 << k):
            bins += 1
            value -= 1 << k
            k += 1
        bins += 1 + k
    return bins


def footprint_allowed(x, size, mvx, mvy, clean_x):
    if abs(mvx) > 512 or abs(mvy) > 192:
        return False
    if clean_x is None:
        return True
    luma_last = x + size - 1 + (mvx >> 2) + (4 if mvx & 3 else 0)
    chroma_last = x // 2 + size // 2 - 1 + (mvx >> 3) + (2 if mvx & 7 else 0)
    return luma_last <= clean_x - 6 and chroma_last <= clean_x // 2 - 3


def brute_coarse(src_luma, ref, r, n, qp):
    height, width = ref.luma.shape
    x0, y0 = 64 * n, 64 * r
    w, h = min(64, width - x0), min(64, height - y0)
    block = src_luma[y0:y0 + h, x0:x0 + w]
    s4 = np.array([[(int(block[4 * j:4 * j + 4, 4 * i:4 * i + 4].sum()) + 8) >> 4 for i in range(w // 4)]
                   for j in range(h // 4)])
    lam = tables.LAMBDA_SATD[qp]
    best = None
    for dy in range(-12, 13):
        for dx in range(-32, 33):
            ys = 4 * (y0 // 4 + dy) + np.arange(h)
            xs = 4 * (x0 // 4 + dx) + np.arange(w)
            luma = clamped(ref.luma, ys, xs)
            r4 = (luma.reshape(h // 4, 4, w // 4, 4).sum(axis=(1, 3)) + 8) >> 4
            value = int(np.abs(s4 - r4).sum()) + ((lam * (mvd_bits(16 * dx) + mvd_bits(16 * dy)) + (1 << 19)) >> 20)
            if best is None or value < best[2]:
                best = (dx, dy, value)
    return best


def brute_refine(src_luma, ref, r, n, qp, c1, c2, clean_x=None):
    height, width = ref.luma.shape
    x0, y0 = 64 * n, 64 * r
    w, h = min(64, width - x0), min(64, height - y0)
    lam = tables.LAMBDA_SATD[qp]
    order = []
    for center in (c1, c2):
        cx, cy = min(max(center[0], -120), 120), min(max(center[1], -40), 40)
        order += [(cx + i, cy + j) for j in range(-8, 9) for i in range(-8, 9)]
    block = src_luma[y0:y0 + h, x0:x0 + w]
    best = [(False, 0, 0, 0, 0)] * 85
    for vx, vy in order:
        difference = np.abs(block - clamped(ref.luma, np.arange(y0, y0 + h) + vy, np.arange(x0, x0 + w) + vx))
        tiles = difference.reshape(h // 8, 8, w // 8, 8).sum(axis=(1, 3)).tolist()
        bits = mvd_bits(4 * vx - 4 * c2[0]) + mvd_bits(4 * vy - 4 * c2[1])
        for index in range(85):
            size, dx, dy = ipre.pu_offset(index)
            if dx + size > w or dy + size > h or not footprint_allowed(x0 + dx, size, 4 * vx, 4 * vy, clean_x):
                continue
            sad = sum(sum(line[dx // 8:(dx + size) // 8]) for line in tiles[dy // 8:(dy + size) // 8])
            value = sad + ((lam * bits + 32768) >> 16)
            if not best[index][0] or value < best[index][4]:
                best[index] = (True, vx, vy, sad, value)
    return best


def brute_fme(src_luma, ref, x, y, size, v, c2, qp, bit_depth, clean_x=None, interpolate=standard_luma):
    """Half and quarter steps; interpolate is the clause form, or the model's once it has been checked."""
    lam = tables.LAMBDA_SATD[qp]
    pmv = (4 * c2[0], 4 * c2[1])
    neighbors = [(i, j) for j in (-1, 0, 1) for i in (-1, 0, 1) if (i, j) != (0, 0)]
    block = src_luma[y:y + size, x:x + size]

    def score(mv):
        if interpolate is standard_luma:
            prediction = standard_luma(ref.luma, x, y, mv[0], mv[1], size, size, bit_depth)
        else:
            prediction = motion.luma_pred(ref, x, y, size, size, mv[0], mv[1], bit_depth)
        satd = satd_by_product(block - prediction)
        return satd, satd + ((lam * (mvd_bits(mv[0] - pmv[0]) + mvd_bits(mv[1] - pmv[1])) + 32768) >> 16)

    best = (4 * v[0], 4 * v[1])
    for distance in (2, 1):
        center = best
        best_cost = score(center)[1]
        for i, j in neighbors:
            mv = (center[0] + distance * i, center[1] + distance * j)
            if footprint_allowed(x, size, mv[0], mv[1], clean_x):
                value = score(mv)[1]
                if value < best_cost:
                    best, best_cost = mv, value
    return best[0], best[1], score(best)[0]


def burst_bytes(width, height, bit_depth, luma_base, chroma_base, luma_stride, chroma_stride):
    """Bytes of every burst that fetches the window columns, split at 16 beats and at 4 KB."""
    sample_bytes = 2 if bit_depth > 8 else 1
    total = 0
    for r in range(-(-height // 64)):
        for c in range(-(-width // 64)):
            segments = []
            start, end = 64 * c * sample_bytes, min(64 * c + 64, width) * sample_bytes
            for y in range(64 * r - 51, 64 * r + 115):
                if 0 <= y < height:
                    segments.append((luma_base + y * luma_stride + start, luma_base + y * luma_stride + end))
            for y in range(32 * r - 25, 32 * r + 57):
                if 0 <= y < height // 2:
                    segments.append((chroma_base + y * chroma_stride + start, chroma_base + y * chroma_stride + end))
            for first, last in segments:
                address = first - first % 32
                while address < last:
                    beats = min(16, -(-(last - address) // 32), (4096 - address % 4096) // 32)
                    total += 32 * beats
                    address += 32 * beats
    return total


class MotionFields(unittest.TestCase):
    def test_fields_match_include(self):
        print("Motion word fields and window constants against the shared include")
        imv = define_fields("JV_IMV_")
        fmv = define_fields("JV_FMV_")
        for name, field in motion.IMV_FIELDS.items():
            self.assertEqual(imv[name], field, name)
        for name, field in motion.FMV_FIELDS.items():
            self.assertEqual(fmv[name], field, name)
        self.assertEqual(define_value("JV_IMV_W"), motion.IMV_W)
        self.assertEqual(define_value("JV_FMV_W"), motion.FMV_W)
        self.assertEqual(define_value("JV_IMV_CTU"), motion.IMV_CTU)
        self.assertEqual(define_value("JV_WIN_LUMA_ROWS"), motion.WIN_LUMA_ROWS)
        self.assertEqual(define_value("JV_WIN_CHROMA_ROWS"), motion.WIN_CHROMA_ROWS)
        self.assertEqual(define_value("JV_WIN_DEC_ROWS"), motion.WIN_DEC_ROWS)
        self.assertEqual(define_value("JV_WIN_LUMA_TOP"), motion.WIN_LUMA_TOP)
        self.assertEqual(define_value("JV_WIN_CHROMA_TOP"), motion.WIN_CHROMA_TOP)
        self.assertEqual(define_value("JV_WIN_DEC_TOP"), motion.WIN_DEC_TOP)
        self.assertEqual(define_value("JV_WIN_DATA_W"), 10 * 64 * motion.WIN_READ_COLUMNS)
        self.assertEqual(define_value("JV_WIN_DEC_DATA_W"), 10 * 16 * motion.WIN_DEC_READ_COLUMNS)
        self.assertEqual(define_value("JV_WIN_LUMA_WORDS"), motion.WIN_LUMA_WORDS)
        self.assertEqual(define_value("JV_WIN_CHROMA_WORDS"), motion.WIN_CHROMA_WORDS)
        self.assertEqual(define_value("JV_WIN_PAIR_DATA_W"), 2 * 10 * 64 * motion.WIN_READ_COLUMNS)
        self.assertEqual(define_value("JV_WIN_LANE_DATA_W"), 2 * 10 * motion.WIN_LANE_SAMPLES)

    def test_word_round_trip(self):
        print("Integer- and fractional-motion words round trip, with their extremes")
        for vx, vy, sad in ((0, 0, 0), (-128, -48, (1 << 22) - 1), (128, 48, 4096 * 1023), (-1, 1, 5)):
            word = motion.imv_word(True, vx, vy, sad)
            self.assertLess(word, 1 << motion.IMV_W)
            self.assertEqual(motion.imv_fields(word), (True, vx, vy, sad))
        for mvx, mvy, satd in ((0, 0, 0), (-515, -195, (1 << 28) - 1), (515, 195, 1), (-3, 2, 77)):
            word = motion.fmv_word(True, mvx, mvy, satd)
            self.assertLess(word, 1 << motion.FMV_W)
            self.assertEqual(motion.fmv_fields(word), (True, mvx, mvy, satd))
        self.assertEqual(motion.imv_word(False, 3, 4, 5), 0)
        self.assertEqual(motion.fmv_word(False, 3, 4, 5), 0)
        self.assertEqual(motion.imv_word(True, -1, 0, 0), 1 | (0x1ff << 1))


class Padding(unittest.TestCase):
    def test_four_corners(self):
        print("Padded reference at the four corners, luma, chroma and decimated")
        ref = noise_reference(136, 72, 10, 3)
        for top, left in ((-40, -50), (-40, 120), (60, -50), (60, 120)):
            region = ref.luma_region(top, left, 30, 40)
            self.assertTrue(np.array_equal(region, clamped(ref.luma, np.arange(top, top + 30),
                                                           np.arange(left, left + 40))))
        corners = {(0, 0): (-9, -9), (0, 135): (-9, 140), (71, 0): (80, -9), (71, 135): (80, 140)}
        for (y, x), (py, px) in corners.items():
            self.assertEqual(ref.luma_region(py, px, 1, 1)[0, 0], ref.luma[y, x])
            cb, cr = ref.chroma_region(py // 2, px // 2, 1, 1)
            self.assertEqual(cb[0, 0], ref.cb[y // 2, x // 2])
            self.assertEqual(cr[0, 0], ref.cr[y // 2, x // 2])

        # Decimated samples anywhere are the decimation of the padded luma
        for j in (-7, -1, 0, 5, 17, 18, 25):
            for i in (-9, -1, 0, 10, 33, 34, 40):
                luma = clamped(ref.luma, np.arange(4 * j, 4 * j + 4), np.arange(4 * i, 4 * i + 4))
                self.assertEqual(ref.dec_region(j, i, 1, 1)[0, 0], (int(luma.sum()) + 8) >> 4, (j, i))

    def test_corner_decimation_not_clamped_grid(self):
        print("Decimated padding left of the picture averages the edge column, not the edge block")
        luma = np.zeros((8, 8), dtype=np.int64)
        luma[:, 0] = 16
        ref = motion.Reference(luma, np.zeros((4, 4)), np.zeros((4, 4)), 8)
        self.assertEqual(ref.dec_region(0, -1, 1, 1)[0, 0], 16)
        self.assertEqual(ref.dec_region(0, 0, 1, 1)[0, 0], 4)


class Window(unittest.TestCase):
    def test_slot_contents(self):
        print("Window slots hold the padded reference rows of the specification")
        ref = noise_reference(200, 136, 8, 4)
        for r, c in ((0, 0), (1, 3), (2, 2), (2, 3)):
            luma, chroma, dec = motion.window_slot(ref, r, c)
            self.assertEqual(luma.shape, (166, 64))
            self.assertEqual(chroma.shape, (82, 64))
            self.assertEqual(dec.shape, (40, 16))
            self.assertTrue(np.array_equal(luma, clamped(ref.luma, np.arange(64 * r - 51, 64 * r + 115),
                                                         np.arange(64 * c, 64 * c + 64))))
            self.assertTrue(np.array_equal(chroma[:, 0::2], clamped(ref.cb, np.arange(32 * r - 25, 32 * r + 57),
                                                                    np.arange(32 * c, 32 * c + 32))))
            self.assertTrue(np.array_equal(chroma[:, 1::2], clamped(ref.cr, np.arange(32 * r - 25, 32 * r + 57),
                                                                    np.arange(32 * c, 32 * c + 32))))
            for k in (0, 11, 12, 39):
                for i in (0, 7, 15):
                    ys = np.arange(4 * (16 * r - 12 + k), 4 * (16 * r - 12 + k) + 4)
                    xs = np.arange(4 * (16 * c + i), 4 * (16 * c + i) + 4)
                    self.assertEqual(dec[k, i], (int(clamped(ref.luma, ys, xs).sum()) + 8) >> 4)

    def test_reads_outside_picture(self):
        print("Window reads of columns left and right of the picture")
        ref = noise_reference(136, 120, 10, 5)
        # Column -1 and the columns past the last one read the edge samples of their row
        for r in (0, 1):
            for port in (1, 2, 3):
                for row in (0, 50, 51, 165):
                    y = min(max(64 * r - 51 + row, 0), 119)
                    samples = motion.window_read(ref, r, port, 0, 0, row)
                    self.assertEqual(len(samples), 192)
                    self.assertEqual(samples[:64], [int(ref.luma[y, 0])] * 64)
                    self.assertEqual(samples[64:], [int(v) for v in ref.luma[y, 0:128]])
                    samples = motion.window_read(ref, r, port, 0, 3, row)
                    self.assertEqual(samples[:8], [int(v) for v in ref.luma[y, 128:136]])
                    self.assertEqual(samples[8:], [int(ref.luma[y, 135])] * 184)
                for row in (0, 24, 25, 81):
                    y = min(max(32 * r - 25 + row, 0), 59)
                    samples = motion.window_read(ref, r, port, 1, 0, row)
                    self.assertEqual(samples[0:64:2], [int(ref.cb[y, 0])] * 32)
                    self.assertEqual(samples[1:64:2], [int(ref.cr[y, 0])] * 32)
                    self.assertEqual(samples[64::2], [int(v) for v in ref.cb[y, 0:64]])
                    self.assertEqual(samples[65::2], [int(v) for v in ref.cr[y, 0:64]])
        for row in (0, 12, 39):
            samples = motion.window_read(ref, 1, 0, 0, 1, row)
            self.assertEqual(len(samples), 80)
            j = 16 - 12 + row
            expected = []
            for i in range(-16, 64):
                luma = clamped(ref.luma, np.arange(4 * j, 4 * j + 4), np.arange(4 * i, 4 * i + 4))
                expected.append((int(luma.sum()) + 8) >> 4)
            self.assertEqual(samples, expected)

    def test_reads_match_slots(self):
        print("Window reads inside the picture return the slot contents")
        ref = noise_reference(256, 192, 8, 6)
        for r, col in ((1, 1), (1, 2), (2, 2)):
            slots = [motion.window_slot(ref, r, c) for c in (col - 1, col, col + 1)]
            for row in (0, 100, 165):
                expected = np.concatenate([slot[0][row] for slot in slots])
                self.assertEqual(motion.window_read(ref, r, 2, 0, col, row), [int(v) for v in expected])
            for row in (0, 81):
                expected = np.concatenate([slot[1][row] for slot in slots])
                self.assertEqual(motion.window_read(ref, r, 3, 1, col, row), [int(v) for v in expected])

    def test_word_reads(self):
        print("Word reads of ports 1 and 3 return two window rows of three columns")
        ref = noise_reference(200, 136, 10, 8)
        for r, col, plane, word in ((0, 0, 0, 0), (1, 2, 0, 82), (2, 3, 1, 40), (1, 1, 1, 12)):
            samples = motion.window_word_read(ref, r, plane, col, word)
            self.assertEqual(len(samples), 384)
            self.assertEqual(samples[:192], motion.window_read(ref, r, 3, plane, col, 2 * word))
            self.assertEqual(samples[192:], motion.window_read(ref, r, 3, plane, col, 2 * word + 1))
        with self.assertRaises(ValueError):
            motion.window_word_read(ref, 0, 1, 0, 41)

    def test_lane_reads(self):
        print("Lane reads at every x alignment against slot contents and edge padding")
        ref = noise_reference(200, 136, 8, 9)
        for r, n in ((0, 0), (1, 1), (2, 3)):
            slots = {c: motion.window_slot(ref, r, min(max(c, 0), 3)) for c in range(n - 3, n + 4)}
            for x in range(-192, 185):
                for plane, word in ((0, x % 83), (1, (x * 7) % 41)):
                    samples = motion.window_lane_read(ref, r, n, plane, x, word)
                    self.assertEqual(len(samples), 144)
                    for half in (0, 1):
                        row = 2 * word + half
                        for j in (0, 1, 35, 70, 71):
                            index = 64 * n + x + j
                            column = index // 64
                            stored = slots[column][plane][row]
                            if column < 0:
                                expected = stored[index % 2 if plane else 0]
                            elif column > 3:
                                expected = stored[62 + index % 2 if plane else 63]
                            else:
                                expected = stored[index % 64]
                            if plane == 0 and 0 <= index < 200:
                                y = min(max(64 * r - 51 + row, 0), 135)
                                self.assertEqual(int(ref.luma[y, index]), int(expected))
                            self.assertEqual(samples[72 * half + j], int(expected), (r, n, x, plane, word, j))
        with self.assertRaises(ValueError):
            motion.window_lane_read(ref, 0, 0, 0, 185, 0)

    def test_fetch_bytes_against_bursts(self):
        print("Window fetch bytes against a count of legal bursts")
        for width, height in ((136, 72), (192, 120), (1000, 200), (1920, 1080), (3840, 2160), (72, 64)):
            for bit_depth in (8, 10):
                sample_bytes = 2 if bit_depth > 8 else 1
                stride = -(-width * sample_bytes // 32) * 32 + 96
                expected = burst_bytes(width, height, bit_depth, 0x1000 + 224, 0x7fe0, stride, stride + 32)
                self.assertEqual(motion.window_fetch_bytes(width, height, bit_depth), expected,
                                 (width, height, bit_depth))

    def test_read_ratio(self):
        print("Reference read ratio of 4K and 1080p pictures at 8 and 10 bits")
        for width, height in ((3840, 2160), (1920, 1080)):
            for bit_depth in (8, 10):
                ratio = motion.reference_read_ratio(width, height, bit_depth)
                print(f"  {width}x{height} at {bit_depth} bits: "
                      f"{motion.window_fetch_bytes(width, height, bit_depth)} bytes, ratio {ratio:.4f}")
                self.assertLess(ratio, 2.6)


class Interpolation(unittest.TestCase):
    def test_hand_values(self):
        print("Interpolation of a step edge from the filter taps")
        luma = np.zeros((16, 32), dtype=np.int64)
        luma[:, 16:] = 255
        chroma = np.zeros((8, 16), dtype=np.int64)
        chroma[:, 8:] = 255
        ref = motion.Reference(luma, chroma, chroma, 8)
        # Half sample between 15 and 16: 255 * (40 - 11 + 4 - 1) = 8160, then (8160 + 32) >> 6 = 128
        self.assertEqual(motion.luma_pred(ref, 15, 4, 1, 1, 2, 0, 8)[0, 0], 128)
        # Quarter: 255 * (17 - 5 + 1) = 3315, (3315 + 32) >> 6 = 52
        self.assertEqual(motion.luma_pred(ref, 15, 4, 1, 1, 1, 0, 8)[0, 0], 52)
        # Three quarters: 255 * (58 - 10 + 4 - 1) = 13005, (13005 + 32) >> 6 = 203
        self.assertEqual(motion.luma_pred(ref, 15, 4, 1, 1, 3, 0, 8)[0, 0], 203)
        # One sample right of the edge the half filter overshoots to 255 * 72 and is clipped
        self.assertEqual(motion.luma_pred(ref, 16, 4, 1, 1, 2, 0, 8)[0, 0], 255)
        # Two left of it: 255 * (4 - 1) = 765, (765 + 32) >> 6 = 12; three left: -255, clipped to 0
        self.assertEqual(motion.luma_pred(ref, 13, 4, 1, 1, 2, 0, 8)[0, 0], 12)
        self.assertEqual(motion.luma_pred(ref, 12, 4, 1, 1, 2, 0, 8)[0, 0], 0)
        # Chroma eighth phase 4 between 7 and 8: 255 * (36 - 4) = 8160, 128 again
        cb, cr = motion.chroma_pred(ref, 7, 2, 1, 1, 4, 0, 8)
        self.assertEqual((cb[0, 0], cr[0, 0]), (128, 128))
        # Phase 1: 255 * (10 - 2) = 2040, (2040 + 32) >> 6 = 32
        self.assertEqual(motion.chroma_pred(ref, 7, 2, 1, 1, 1, 0, 8)[0][0, 0], 32)
        # Vertical edges behave the same at 10 bits: 1023 * 32 >> 2 = 8184, (8184 + 8) >> 4 = 512
        ref10 = motion.Reference(luma.T * 4 + (luma.T > 0) * 3, chroma.T, chroma.T, 10)
        self.assertEqual(motion.luma_pred(ref10, 4, 15, 1, 1, 0, 2, 10)[0, 0], 512)

    def test_every_phase_against_standard(self):
        print("Luma and chroma interpolation of every phase against the clause equations, 8 and 10 bits")
        for bit_depth in (8, 10):
            ref = noise_reference(48, 40, bit_depth, 7 + bit_depth)
            for y_frac in range(4):
                for x_frac in range(4):
                    # Inside, and reaching past each corner into the padding
                    for x, y, ix, iy in ((16, 16, 1, -2), (0, 0, -5, -4), (40, 0, 3, -6), (0, 32, -6, 5),
                                         (40, 32, 4, 4), (8, 8, -30, 20)):
                        mvx, mvy = 4 * ix + x_frac, 4 * iy + y_frac
                        self.assertTrue(np.array_equal(
                            motion.luma_pred(ref, x, y, 8, 8, mvx, mvy, bit_depth),
                            standard_luma(ref.luma, x, y, mvx, mvy, 8, 8, bit_depth)),
                            (bit_depth, x, y, mvx, mvy))
            for y_frac in range(8):
                for x_frac in range(8):
                    for x, y, ix, iy in ((8, 8, 1, -1), (0, 0, -3, -3), (20, 0, 2, -4), (0, 16, -4, 3),
                                         (20, 16, 3, 2)):
                        mvx, mvy = 8 * ix + x_frac, 8 * iy + y_frac
                        cb, cr = motion.chroma_pred(ref, x, y, 4, 4, mvx, mvy, bit_depth)
                        self.assertTrue(np.array_equal(cb, standard_chroma(ref.cb, x, y, mvx, mvy, 4, 4,
                                                                           bit_depth)))
                        self.assertTrue(np.array_equal(cr, standard_chroma(ref.cr, x, y, mvx, mvy, 4, 4,
                                                                           bit_depth)))

    def test_extreme_samples(self):
        print("Interpolation of alternating extremes stays in range at 8 and 10 bits")
        for bit_depth in (8, 10):
            top = (1 << bit_depth) - 1
            grid = np.indices((24, 24)).sum(axis=0) % 2 * top
            ref = motion.Reference(grid, grid[:12, :12], grid[:12, :12], bit_depth)
            for mvx, mvy in ((1, 1), (2, 2), (3, 1), (2, 3)):
                self.assertTrue(np.array_equal(motion.luma_pred(ref, 8, 8, 8, 8, mvx, mvy, bit_depth),
                                               standard_luma(ref.luma, 8, 8, mvx, mvy, 8, 8, bit_depth)))


class Costs(unittest.TestCase):
    def test_satd_against_product(self):
        print("SATD8 against the Hadamard matrix product")
        rng = np.random.default_rng(9)
        for size in (8, 16, 32, 64):
            stack = rng.integers(-1023, 1024, (3, size, size))
            expected = [satd_by_product(block) for block in stack]
            self.assertEqual(list(motion.satd_stack(stack)), expected)
            self.assertEqual([int(cost.satd(block)) for block in stack], expected)
        self.assertEqual(satd_by_product(np.full((8, 8), 1)), 16)

    def test_mvd_bits(self):
        print("Vector-difference bits against the binarization")
        for d in range(-600, 601):
            self.assertEqual(cost.r_mvd(d), mvd_bits(d), d)

    def test_clean_limits(self):
        print("Clean-area limits, hand cases")
        # PU of 8 at x 112 with Xc 128: luma ends at 119 + vx, chroma at 59 + (vx >> 1) + 2 for odd vx
        self.assertTrue(motion.allowed(112, 8, 8, 0, 128))
        self.assertTrue(motion.allowed(112, 8, 0, 0, 128))
        self.assertTrue(motion.allowed(112, 8, 12 - 4, 0, 128))
        self.assertFalse(motion.allowed(112, 8, 12, 0, 128))
        self.assertFalse(motion.allowed(112, 8, 16, 0, 128))
        self.assertFalse(motion.allowed(112, 8, 9, 0, 128))
        self.assertFalse(motion.allowed(112, 8, 1, 0, 128))
        self.assertTrue(motion.allowed(112, 8, -1, 0, 128))
        self.assertFalse(motion.allowed(112, 8, 5, 0, 128))
        # The limit can rule out the zero vector
        self.assertFalse(motion.allowed(120, 8, 0, 0, 128))
        self.assertTrue(motion.allowed(120, 8, -24, 0, 128))
        self.assertFalse(motion.allowed(120, 8, -20, 0, 128))
        # Range
        self.assertTrue(motion.allowed(0, 64, 512, -192))
        self.assertFalse(motion.allowed(0, 64, 513, 0))
        self.assertFalse(motion.allowed(0, 64, 0, -193))
        for mvx in range(-80, 80):
            for x in (0, 64, 96, 120):
                for size in (8, 16, 32, 64):
                    if x % size == 0:
                        self.assertEqual(bool(motion.allowed(x, size, mvx, 7, 192)),
                                         footprint_allowed(x, size, mvx, 7, 192))


class Search(unittest.TestCase):
    def test_coarse_against_brute_force(self):
        print("Coarse search against a brute-force loop: shifted, noise, flat at both ends of lambda")
        ref = smooth_reference(200, 184, 8, 11)
        cases = [(shifted_source(ref, 37, -21), 1, 1, 30), (shifted_source(ref, -101, 33), 2, 2, 51),
                 (noise_reference(200, 184, 8, 12).luma, 0, 3, 22), (shifted_source(ref, 126, 47), 2, 3, 0)]
        flat = motion.Reference(np.full((184, 200), 77), np.full((92, 100), 77), np.full((92, 100), 77), 8)
        for qp in (-12, 51):
            cases.append((flat.luma, 1, 1, qp))
        for src, r, n, qp in cases:
            reference = flat if src is flat.luma else ref
            result = motion.coarse_search(src, reference, r, n, qp)
            self.assertEqual(result, brute_coarse(src, reference, r, n, qp), (r, n, qp))
        self.assertEqual(motion.coarse_search(flat.luma, flat, 1, 1, -12)[:2], (-32, -12))
        self.assertEqual(motion.coarse_search(flat.luma, flat, 1, 1, 51)[:2], (0, 0))
        self.assertEqual(motion.coarse_search(shifted_source(ref, 36, -20), ref, 1, 1, 30)[:2], (9, -5))

    def test_refine_against_brute_force(self):
        print("Refinement against a brute-force loop: full, cut, clean and overlapping windows")
        ref = smooth_reference(200, 184, 10, 13)
        cases = [
            (shifted_source(ref, 13, -7), 1, 1, 30, (12, -4), (20, -8), None),
            (shifted_source(ref, -3, 2), 2, 3, 37, (0, 0), (-2, 1), None),
            (shifted_source(ref, 5, 5), 2, 1, 22, (4, 4), (3, 3), 128),
            (noise_reference(200, 184, 10, 14).luma, 1, 2, 12, (-130, 60), (200, -3), 192),
            (shifted_source(ref, 0, 0), 0, 1, 51, (0, 0), (0, 0), 128),
            (shifted_source(ref, -20, -9), 0, 0, 30, (-20, -8), (0, 0), None),
        ]
        for src, r, n, qp, c1, c2, clean_x in cases:
            self.assertEqual(motion.refine(src, ref, r, n, qp, c1, c2, clean_x),
                             brute_refine(src, ref, r, n, qp, c1, c2, clean_x), (r, n, qp, c1, c2, clean_x))

    def test_refine_finds_shift(self):
        print("Refinement finds a pure shift and keeps no vector where none is allowed")
        ref = smooth_reference(192, 128, 8, 15)
        result = motion.refine(shifted_source(ref, 6, -5), ref, 1, 1, 30, (4, -4), (0, 0))
        self.assertTrue(all(entry[:4] == (True, 6, -5, 0) for entry in result))
        result = motion.refine(shifted_source(ref, 0, 0), ref, 0, 1, 30, (0, 0), (0, 0), clean_x=64)
        self.assertTrue(all(not entry[0] for entry in result))
        # The last column of a 56-line CTU row keeps only the 8x8 partitions of its first column
        ref = smooth_reference(136, 120, 8, 16)
        result = motion.refine(shifted_source(ref, 2, 1), ref, 1, 2, 30, (0, 0), (0, 0))
        expected = [ipre.pu_index(8, 0, y) for y in range(0, 56, 8)]
        self.assertEqual([index for index, entry in enumerate(result) if entry[0]], sorted(expected))

    def test_left_center(self):
        print("Center 2 from the left CTU's partitions")
        words = [0] * 86
        self.assertEqual(motion.left_center(None), (0, 0))
        self.assertEqual(motion.left_center(words), (0, 0))
        words[21] = motion.imv_word(True, -7, 3, 10)
        self.assertEqual(motion.left_center(words), (-7, 3))
        words[5] = motion.imv_word(True, 100, -40, 10)
        self.assertEqual(motion.left_center(words), (100, -40))
        words[1] = motion.imv_word(True, 0, 0, 10)
        self.assertEqual(motion.left_center(words), (0, 0))
        words[0] = motion.imv_word(True, -128, 48, 10)
        self.assertEqual(motion.left_center(words), (-128, 48))
        tuples = [(False, 0, 0, 0, 0)] * 85
        tuples[5] = (True, 9, 8, 1, 2)
        self.assertEqual(motion.left_center(tuples), (9, 8))

    def test_fme_against_brute_force(self):
        print("Fractional refinement against a brute-force search on the clause equations")
        for bit_depth in (8, 10):
            ref = smooth_reference(136, 128, bit_depth, 17 + bit_depth)
            # A source at a fractional shift: the reference interpolated at (+1.5, -0.75)
            src = np.zeros((128, 136), dtype=np.int64)
            src[:, :] = motion.luma_pred(ref, 0, 0, 136, 128, 6, -3, bit_depth)
            noise = np.random.default_rng(bit_depth).integers(-2, 3, src.shape)
            src = np.clip(src + noise, 0, (1 << bit_depth) - 1)
            imv = motion.refine(src, ref, 1, 1, 30, (0, 0), (2, 0))
            fmv = motion.fme(src, ref, 1, 1, 30, imv, (2, 0), bit_depth)
            # The clause form for 8x8 partitions, and the model's checked interpolation for the larger ones
            for index in (21, 22, 30, 5, 1, 0):
                size, dx, dy = ipre.pu_offset(index)
                interpolate = standard_luma if size == 8 else motion.luma_pred
                expected = brute_fme(src, ref, 64 + dx, 64 + dy, size, imv[index][1:3], (2, 0), 30, bit_depth,
                                     interpolate=interpolate)
                self.assertEqual(fmv[index], (True,) + expected, (bit_depth, index))
            self.assertEqual(fmv[0][1:3], (6, -3))

    def test_fme_clean(self):
        print("Fractional refinement keeps to the clean area")
        ref = smooth_reference(256, 64, 8, 19)
        src = shifted_source(ref, 1, 0)
        imv = motion.refine(src, ref, 0, 1, 30, (0, 0), (0, 0), clean_x=192)
        fmv = motion.fme(src, ref, 0, 1, 30, imv, (0, 0), 8, clean_x=192)
        for index, entry in enumerate(fmv):
            size, dx, dy = ipre.pu_offset(index)
            self.assertEqual(entry[0], imv[index][0])
            if entry[0]:
                self.assertTrue(footprint_allowed(64 + dx, size, entry[1], entry[2], 192))
        for index in (21, 63):
            size, dx, dy = ipre.pu_offset(index)
            expected = brute_fme(src, ref, 64 + dx, dy, size, imv[index][1:3], (0, 0), 30, 8, clean_x=192)
            self.assertEqual(fmv[index], (True,) + expected)


class Picture(unittest.TestCase):
    def test_picture_with_refresh(self):
        print("Picture motion of a shifted picture with a refresh column")
        ref = smooth_reference(256, 120, 8, 21)
        src = shifted_source(ref, -9, 6)
        planes = (src, ref.cb, ref.cr)
        results = motion.picture_motion(planes, ref, 30, 8, refresh=(2, 1))
        self.assertEqual(len(results), 8)
        for entry in results:
            self.assertEqual(len(entry["imv_words"]), 86)
            self.assertEqual(len(entry["fmv_words"]), 85)
            if entry["kind"] == "intra":
                self.assertEqual(entry["column"], 2)
                self.assertTrue(all(word == 0 for word in entry["imv_words"] + entry["fmv_words"]))
                continue
            left = results[entry["address"] - 1] if entry["column"] else None
            if left is None or left["kind"] == "intra":
                self.assertEqual(entry["c2"], (0, 0))
            else:
                self.assertEqual(entry["c2"], motion.left_center(left["imv_words"]))
            self.assertEqual(motion.imv_fields(entry["imv_words"][85]), (True,) + entry["c2"] + (0,))
        self.assertEqual(motion.fmv_fields(results[3]["fmv_words"][0])[:3], (True, -36, 24))
        self.assertEqual(motion.fmv_fields(results[4 + 3]["fmv_words"][1])[:3], (True, -36, 24))

        # Clean CTUs keep their footprints left of the column
        for entry in results[0:2] + results[4:6]:
            self.assertEqual(entry["kind"], "clean")
            for index in range(85):
                size, dx, dy = ipre.pu_offset(index)
                valid, mvx, mvy, satd = motion.fmv_fields(entry["fmv_words"][index])
                if valid:
                    self.assertTrue(footprint_allowed(64 * entry["column"] + dx, size, mvx, mvy, 128))
        self.assertEqual(results[1]["c2"], (-9, 6))
        self.assertEqual(results[3]["c2"], (0, 0))


class Clips(unittest.TestCase):
    def two_pictures(self, kind, bit_depth):
        with tempfile.TemporaryDirectory() as folder:
            path = os.path.join(folder, f"{kind}.yuv")
            clips.make_clip(kind, 192, 120, bit_depth, 2, path)
            return (motion.Reference(*clips.read_frame(path, 192, 120, bit_depth, 0), bit_depth),
                    clips.read_frame(path, 192, 120, bit_depth, 1))

    def check_words(self, results):
        for entry in results:
            self.assertEqual(len(entry["imv_words"]), 86)
            self.assertEqual(len(entry["fmv_words"]), 85)
            self.assertEqual(motion.imv_fields(entry["imv_words"][85])[:3], (True,) + entry["c2"])
            for index in range(85):
                size, dx, dy = ipre.pu_offset(index)
                inside = 64 * entry["column"] + dx + size <= 192 and 64 * entry["row"] + dy + size <= 120
                imv = motion.imv_fields(entry["imv_words"][index])
                fmv = motion.fmv_fields(entry["fmv_words"][index])
                self.assertEqual(imv[0], inside)
                self.assertEqual(fmv[0], inside)
                if inside:
                    self.assertLessEqual(abs(fmv[1] - 4 * imv[1]), 3)
                    self.assertLessEqual(abs(fmv[2] - 4 * imv[2]), 3)

    def test_pan(self):
        print("Picture motion of a two-picture pan clip, 8 bits")
        ref, src = self.two_pictures("pan", 8)
        results = motion.picture_motion(src, ref, 30, 8)
        self.check_words(results)
        # The pan moves the content by (-6, -2) a picture
        for entry in results:
            self.assertEqual(motion.fmv_fields(entry["fmv_words"][1])[:3], (True, 24, 8), entry["address"])
        self.assertEqual([entry["c2"] for entry in results], [(0, 0), (6, 2), (6, 2)] * 2)

    def test_scroll(self):
        print("Picture motion of a two-picture scroll clip, 10 bits")
        ref, src = self.two_pictures("scroll", 10)
        results = motion.picture_motion(src, ref, list(range(20, 26)), 10)
        self.check_words(results)
        horizontal = [motion.fmv_fields(entry["fmv_words"][1])[1] for entry in results]
        self.assertTrue(all(20 <= value <= 24 for value in horizontal), horizontal)


if __name__ == "__main__":
    unittest.main()
