"""Model tests of reconstruction, syntax records and side data."""

import re
import tempfile
import unittest
from pathlib import Path

import numpy as np

from jvmodel import clips, encoder, intra, quant, rec, transform

ROOT = Path(__file__).resolve().parents[3]
DEFS = ROOT / "rtl" / "include" / "jv_defs.vh"
INTERFACE = ROOT / "doc" / "interface.rst"


# Independent forms of the standard's orders
def zscan_table(width, height):
    """MinTbAddrZs of every 4x4 block (clause 6.5.2), CTB raster order and bit interleaving inside."""
    rows, columns = height // 4, width // 4
    ctbs_wide = (width + 63) // 64
    table = np.zeros((rows, columns), dtype=np.int64)
    for ty in range(rows):
        for tx in range(columns):
            inner = 0
            for bit in range(4):
                inner |= ((tx >> bit) & 1) << (2 * bit)
                inner |= ((ty >> bit) & 1) << (2 * bit + 1)
            table[ty, tx] = (((ty >> 4) * ctbs_wide + (tx >> 4)) << 8) + inner
    return table


def scan_positions(scan, size):
    cells = [(x, y) for y in range(size) for x in range(size)]
    if scan == 0:
        return sorted(cells, key=lambda cell: (cell[0] + cell[1], cell[0]))
    if scan == 1:
        return sorted(cells, key=lambda cell: (cell[1], cell[0]))
    return sorted(cells, key=lambda cell: (cell[0], cell[1]))


def expected_scan(cidx, log2, mode):
    # Clause 7.4.9.11 for intra blocks in 4:2:0
    if log2 == 2 or (log2 == 3 and cidx == 0):
        if 6 <= mode <= 14:
            return 2
        if 22 <= mode <= 30:
            return 1
    return 0


class RecordReader:
    def __init__(self, records):
        self.records = list(records)
        self.position = 0

    def take(self, kind):
        if self.position >= len(self.records):
            raise AssertionError(f"stream ends where a {rec.TYPE_NAMES[kind]} record is due")
        record = self.records[self.position]
        if record[0] != kind:
            raise AssertionError(f"record {self.position} is {rec.describe(record)}, expected "
                                 f"{rec.TYPE_NAMES[kind]}")
        self.position += 1
        return record


class Decoder:
    """A decoder of the record stream of an I picture, written from the syntax of H.265 clause 7.3.8.

    It parses every record in order, checks each coded or inferred flag against the standard's conditions,
    derives the intra modes and QpY as a decoder does and reconstructs the picture from the levels alone. A
    prediction that reads a sample the decoder has not reconstructed yet fails.
    """

    def __init__(self, width, height, bitdepth, slice_qp):
        self.width = width
        self.height = height
        self.bitdepth = bitdepth
        self.slice_qp = slice_qp
        self.recon = [np.full((height, width), -1, dtype=np.int64),
                      np.full((height // 2, width // 2), -1, dtype=np.int64),
                      np.full((height // 2, width // 2), -1, dtype=np.int64)]
        self.zscan = zscan_table(width, height)
        self.mode = np.full((height // 4, width // 4), -1, dtype=np.int64)
        self.tb = np.full((height // 4, width // 4), -1, dtype=np.int64)
        self.qp = np.zeros((height // 4, width // 4), dtype=np.int64)
        self.tb_count = 0
        self.ctus = []
        self.blocks = 0

    def available(self, xc, yc, xn, yn):
        if xn < 0 or yn < 0 or xn >= self.width or yn >= self.height:
            return False
        return self.zscan[yn >> 2, xn >> 2] <= self.zscan[yc >> 2, xc >> 2]

    def decode(self, records):
        reader = RecordReader(records)
        start = rec.unpack(rec.PIC_START_LAYOUT, reader.take(rec.PIC_START)[1])
        assert (start["width"], start["height"]) == (self.width, self.height)
        assert start["ten_bit"] == int(self.bitdepth == 10) and start["slice_qp"] == self.slice_qp
        columns = (self.width + 63) // 64
        rows = (self.height + 63) // 64
        self.qp_prev = self.slice_qp
        for address in range(columns * rows):
            first = reader.position
            self.decode_ctu(reader, address, columns, rows)
            lasts = [record[2] for record in reader.records[first:reader.position]]
            assert lasts[-1] == 1 and not any(lasts[:-1]), f"tlast misplaced in CTU {address}"
        end = rec.unpack(rec.PIC_END_LAYOUT, reader.take(rec.PIC_END)[1])
        assert end["packets"] == columns * rows and not end["abort"]
        assert reader.position == len(reader.records)
        assert all(plane.min() >= 0 for plane in self.recon), "samples left undecoded"

    def decode_ctu(self, reader, address, columns, rows):
        fields = rec.unpack(rec.CTU_START_LAYOUT, reader.take(rec.CTU_START)[1])
        assert fields["address"] == address
        assert (fields["column"], fields["row"]) == (address % columns, address // columns)
        assert fields["last"] == int(address == columns * rows - 1)
        assert fields["qp_pred"] == self.qp_prev, "predicted QP is not the QpY of the previous CU"
        self.qp_pred = self.qp_prev
        self.delta = 0
        self.delta_coded = False
        self.ctu_qp = fields["qp"]
        self.ctus.append(fields)
        self.quadtree(reader, 64 * fields["column"], 64 * fields["row"], 6)

    def quadtree(self, reader, x, y, log2):
        fields = rec.unpack(rec.CQT_LAYOUT, reader.take(rec.CQT)[1])
        assert (fields["x"] * 8, fields["y"] * 8, fields["log2"]) == (x, y, log2)
        size = 1 << log2
        coded = x + size <= self.width and y + size <= self.height and log2 > 3
        assert fields["coded"] == int(coded)
        if not coded:
            assert fields["split"] == int(log2 > 3), "inferred split_cu_flag"
        if fields["split"]:
            half = size // 2
            for k in range(4):
                cx, cy = x + half * (k & 1), y + half * (k >> 1)
                if cx < self.width and cy < self.height:
                    self.quadtree(reader, cx, cy, log2 - 1)
        else:
            self.coding_unit(reader, x, y, log2)

    def mpm(self, x, y):
        left = None
        if self.available(x, y, x - 1, y):
            left = int(self.mode[y >> 2, (x - 1) >> 2])
        above = None
        if self.available(x, y, x, y - 1) and (y - 1) >= (y & ~63):
            above = int(self.mode[(y - 1) >> 2, x >> 2])
        a = 1 if left is None else left
        b = 1 if above is None else above
        if a == b:
            if a < 2:
                return [0, 1, 26]
            return [a, 2 + ((a + 29) % 32), 2 + ((a - 2 + 1) % 32)]
        third = 0 if 0 not in (a, b) else (1 if 1 not in (a, b) else 26)
        return [a, b, third]

    def coding_unit(self, reader, x, y, log2):
        fields = rec.unpack(rec.CU_LAYOUT, reader.take(rec.CU)[1])
        assert (fields["x"] * 8, fields["y"] * 8, fields["log2"]) == (x, y, log2)
        assert fields["pred_mode"] == 1 and fields["skip"] == 0 and fields["chroma_mode"] == 4
        assert fields["merge_flag"] == 0 and fields["rqt_root_cbf"] == 0
        size = 1 << log2
        nxn = fields["part_mode"] == 1
        assert not nxn or log2 == 3
        pu_size = 4 if nxn else size
        modes = []
        for k in range(4 if nxn else 1):
            px, py = x + pu_size * (k & 1), y + pu_size * (k >> 1)
            candidates = self.mpm(px, py)
            if fields[f"prev_flag{k}"]:
                assert fields[f"rem{k}"] == 0
                mode = candidates[fields[f"mpm_idx{k}"]]
            else:
                assert fields[f"mpm_idx{k}"] == 0
                mode = fields[f"rem{k}"]
                for candidate in sorted(candidates):
                    if mode >= candidate:
                        mode += 1
            assert mode == fields[f"mode{k}"], f"PU {k} of the CU at ({x}, {y}) decodes to mode {mode}"
            modes.append(mode)
            self.mode[py >> 2:(py + pu_size) >> 2, px >> 2:(px + pu_size) >> 2] = mode
        for k in range(len(modes), 4):
            assert fields[f"prev_flag{k}"] == fields[f"mpm_idx{k}"] == fields[f"rem{k}"] == fields[f"mode{k}"] == 0

        self.cu = {"x": x, "y": y, "size": size, "modes": modes, "nxn": nxn}
        self.transform_tree(reader, x, y, x, y, log2, 0, 0, {1: 1, 2: 1})
        qp_y = rec.decoded_qp(self.qp_pred, self.delta, self.bitdepth)
        assert fields["qp"] == qp_y, f"CU record QpY {fields['qp']}, decoder {qp_y}"
        self.qp[y >> 2:(y + size) >> 2, x >> 2:(x + size) >> 2] = qp_y
        self.qp_prev = qp_y

    def transform_tree(self, reader, x, y, x_base, y_base, log2, depth, blk_idx, parent_cbf):
        fields = rec.unpack(rec.TT_LAYOUT, reader.take(rec.TT)[1])
        assert (fields["x"] * 4, fields["y"] * 4, fields["log2"], fields["depth"]) == (x, y, log2, depth)
        intra_split = int(self.cu["nxn"])
        split_coded = log2 <= 5 and log2 > 2 and depth < 2 + intra_split and not (intra_split and depth == 0)
        assert fields["split_coded"] == int(split_coded)
        if not split_coded:
            assert fields["split"] == int(log2 > 5 or (intra_split and depth == 0))
        cbf = {}
        for cidx, name in ((1, "cbf_cb"), (2, "cbf_cr")):
            coded = log2 > 2 and (depth == 0 or parent_cbf[cidx])
            assert fields[f"{name}_coded"] == int(coded)
            if not coded:
                inferred = parent_cbf[cidx] if (depth > 0 and log2 == 2) else 0
                assert fields[name] == inferred, f"inferred {name}"
            cbf[cidx] = fields[name]
        if fields["split"]:
            assert not fields["leaf"] and not fields["cbf_luma_coded"] and not fields["qp_delta_coded"]
            half = 1 << (log2 - 1)
            for k in range(4):
                self.transform_tree(reader, x + half * (k & 1), y + half * (k >> 1), x, y, log2 - 1, depth + 1,
                                    k, cbf)
            return

        # Transform unit
        assert fields["leaf"] and fields["cbf_luma_coded"]
        assert fields["chroma_parent"] == int(log2 == 2 and blk_idx == 3)
        cbf_luma = fields["cbf_luma"]
        if (cbf_luma or cbf[1] or cbf[2]) and not self.delta_coded:
            assert fields["qp_delta_coded"], "cu_qp_delta missing"
            self.delta_coded = True
            self.delta = fields["qp_delta"]
            offset = 6 * (self.bitdepth - 8)
            assert -(26 + offset // 2) <= self.delta <= 25 + offset // 2
            assert rec.decoded_qp(self.qp_pred, self.delta, self.bitdepth) == self.ctu_qp
        else:
            assert not fields["qp_delta_coded"] and fields["qp_delta"] == 0
        qp_y = rec.decoded_qp(self.qp_pred, self.delta, self.bitdepth)
        mode = self.cu["modes"][0]
        if self.cu["nxn"]:
            mode = self.cu["modes"][((y - self.cu["y"]) >> 2) * 2 + ((x - self.cu["x"]) >> 2)]
        size = 1 << log2
        self.block(reader, 0, x, y, size, mode, cbf_luma, qp_y)
        self.tb_count += 1
        self.tb[y >> 2:(y + size) >> 2, x >> 2:(x + size) >> 2] = self.tb_count
        if log2 > 2:
            chroma = (x // 2, y // 2, size // 2)
        elif blk_idx == 3:
            chroma = (x_base // 2, y_base // 2, 4)
        else:
            return
        for cidx in (1, 2):
            self.block(reader, cidx, *chroma, self.cu["modes"][0], cbf[cidx], qp_y)

    def levels(self, reader, cidx, log2, mode):
        fields = rec.unpack(rec.RESIDUAL_LAYOUT, reader.take(rec.RESIDUAL)[1])
        assert fields["cidx"] == cidx and fields["log2"] == log2
        scan = expected_scan(cidx, log2, mode)
        assert fields["scan"] == scan, f"scanIdx {fields['scan']}, expected {scan}"
        size = 1 << log2
        groups = scan_positions(scan, size // 4)
        inner = scan_positions(scan, 4)
        levels = np.zeros((size, size), dtype=np.int64)
        count = fields["groups"]
        assert 1 <= count <= len(groups)
        for index in range(count - 1, -1, -1):
            gx, gy = groups[index]
            kind = reader.records[reader.position][0]
            if kind == rec.CG_ZERO:
                position = rec.unpack(rec.CG_ZERO_LAYOUT, reader.take(rec.CG_ZERO)[1])
                assert (position["x"], position["y"]) == (gx, gy)
                assert index != count - 1, "the last group is empty"
            else:
                values = rec.unpack_levels(reader.take(rec.CG_LOW)[1]) + rec.unpack_levels(reader.take(rec.CG_HIGH)[1])
                assert any(values), "a coded group holds only zeros"
                levels[4 * gy:4 * gy + 4, 4 * gx:4 * gx + 4] = np.array(values).reshape(4, 4)

        # Check the last position against the scan
        order = [(4 * gx + px, 4 * gy + py) for gx, gy in groups for px, py in inner]
        nonzero = [index for index, (px, py) in enumerate(order) if levels[py, px] != 0]
        assert order[nonzero[-1]] == (fields["last_x"], fields["last_y"])
        assert nonzero[-1] // 16 == count - 1
        return levels

    def block(self, reader, cidx, x, y, size, mode, cbf, qp_y):
        plane = self.recon[cidx]
        scale = 0 if cidx == 0 else 1

        def sample(xn, yn):
            value = int(plane[yn, xn])
            assert value >= 0, f"plane {cidx} sample ({xn}, {yn}) is used before it is decoded"
            return value

        def available(xn, yn):
            return self.available(x << scale, y << scale, xn << scale, yn << scale)

        left, top, corner = intra.reference_samples(sample, available, x, y, size, self.bitdepth)
        left, top, corner = intra.filter_reference(left, top, corner, size, mode, cidx)
        pred = intra.predict(left, top, corner, size, mode, cidx, self.bitdepth)
        residual = np.zeros((size, size), dtype=np.int64)
        if cbf:
            levels = self.levels(reader, cidx, size.bit_length() - 1, mode)
            scaled = quant.dequantize(levels, qp_y, cidx != 0, self.bitdepth)
            residual = transform.inverse(scaled, self.bitdepth, cidx == 0 and size == 4)
        assert (plane[y:y + size, x:x + size] < 0).all(), "a block is decoded twice"
        plane[y:y + size, x:x + size] = np.clip(pred + residual, 0, (1 << self.bitdepth) - 1)
        self.blocks += 1

    def side_data(self, address):
        """QpY and boundary strengths of an all-intra CTU from the decoded transform blocks."""
        columns = (self.width + 63) // 64
        x0, y0 = 64 * (address % columns), 64 * (address // columns)
        data = bytearray(128)
        for b in range(64):
            x, y = x0 + 8 * (b % 8), y0 + 8 * (b // 8)
            if x >= self.width or y >= self.height:
                continue
            data[b] = int(self.qp[y >> 2, x >> 2]) & 0xFF
            for base, dx, dy in ((64, 1, 0), (96, 0, 1)):
                nibble = 0
                for segment in range(2):
                    qx, qy = x + segment * 4 * dy, y + segment * 4 * dx
                    px, py = qx - dx, qy - dy
                    if px < 0 or py < 0:
                        continue
                    if self.tb[py >> 2, px >> 2] != self.tb[qy >> 2, qx >> 2]:
                        nibble |= 2 << (2 * segment)
                data[base + b // 2] |= nibble << (4 * (b % 2))
        return bytes(data)


# Decision words built in the test
def pack_decision(size, pred, tu_split=0, modes=(0, 0, 0, 0)):
    word = (size.bit_length() - 4) | (pred << 2) | (tu_split << 5)
    for k, mode in enumerate(modes):
        word |= mode << (40 + 6 * k)
    return word


def words_from_leaves(leaves, x0, y0):
    words = [0] * 64
    for block in range(64):
        bx, by = rec.z_position(block)
        x, y = x0 + 8 * bx, y0 + 8 * by
        for leaf in leaves:
            if leaf["x"] <= x < leaf["x"] + leaf["size"] and leaf["y"] <= y < leaf["y"] + leaf["size"]:
                words[block] = pack_decision(leaf["size"], leaf["pred"], leaf.get("tu_split", 0), leaf["modes"])
    return words


def random_leaves(rng, x, y, size, width, height, split_chance=0.6):
    inside = x + size <= width and y + size <= height
    if size > 8 and (not inside or rng.random() < split_chance):
        leaves = []
        half = size // 2
        for k in range(4):
            cx, cy = x + half * (k & 1), y + half * (k >> 1)
            if cx < width and cy < height:
                leaves += random_leaves(rng, cx, cy, half, width, height, split_chance)
        return leaves
    if size == 8 and rng.random() < 0.35:
        return [dict(x=x, y=y, size=8, pred=rec.PRED_INTRA_NXN, modes=[int(m) for m in rng.integers(0, 35, 4)])]
    return [dict(x=x, y=y, size=size, pred=rec.PRED_INTRA, tu_split=int(rng.random() < 0.5),
                 modes=[int(rng.integers(0, 35)), 0, 0, 0])]


def picture(kind, width, height, bitdepth, seed):
    rng = np.random.default_rng(seed)
    top = (1 << bitdepth) - 1
    planes = []
    for scale in (1, 2, 2):
        h, w = height // scale, width // scale
        y, x = np.mgrid[0:h, 0:w]
        if kind == "noise":
            plane = rng.integers(0, top + 1, (h, w))
        elif kind == "flat":
            plane = np.full((h, w), (top + 1) // 2)
        elif kind == "extreme":
            plane = np.where(rng.random((h, w)) < 0.5, 0, top)
        else:
            plane = (x * top) // max(w - 1, 1) // 2 + (y * top) // max(h - 1, 1) // 3 + rng.integers(0, 4, (h, w))
        planes.append(np.clip(plane, 0, top).astype(np.int64))
    return planes


def code_picture(planes, width, height, bitdepth, qp_of, slice_qp, leaves_of):
    """RECON of every CTU with given decisions. Returns the stream, the CTU results and the state."""
    state = rec.PictureState(width, height, bitdepth)
    records = [rec.pic_start_record(width, height, bitdepth, 0, slice_qp)]
    results = []
    qp_pred = slice_qp
    columns = (width + 63) // 64
    for row in range((height + 63) // 64):
        for column in range(columns):
            address = row * columns + column
            leaves = leaves_of(column, row)
            words = words_from_leaves(leaves, 64 * column, 64 * row)
            result = rec.rec_ctu(state, planes, column, row, words, qp_of(address), qp_pred, 0)
            qp_pred = result["qp_last"]
            records += result["records"]
            results.append(result)
    records.append(rec.pic_end_record(0, len(results)))
    return records, results, state


class TestQpDelta(unittest.TestCase):
    def test_specification_cases(self):
        self.assertEqual(rec.cu_qp_delta(10, 40, 8), 22)
        self.assertEqual(rec.decoded_qp(40, 22, 8), 10)
        self.assertEqual(rec.cu_qp_delta(51, -12, 10), -1)
        self.assertEqual(rec.decoded_qp(-12, -1, 10), 51)

    def test_every_pair_round_trips_in_range(self):
        for bitdepth in (8, 10):
            offset = 6 * (bitdepth - 8)
            for qp_pred in range(-offset, 52):
                for qp in range(-offset, 52):
                    delta = rec.cu_qp_delta(qp, qp_pred, bitdepth)
                    self.assertGreaterEqual(delta, -(26 + offset // 2))
                    self.assertLessEqual(delta, 25 + offset // 2)
                    self.assertEqual(rec.decoded_qp(qp_pred, delta, bitdepth), qp)

    def test_plain_difference_when_it_fits(self):
        self.assertEqual(rec.cu_qp_delta(30, 22, 8), 8)
        self.assertEqual(rec.cu_qp_delta(-12, 0, 10), -12)


class TestScans(unittest.TestCase):
    def test_diagonal_4x4(self):
        # Raster indices of ScanOrder[2][0] in H.265 clause 6.5.3
        expected = [0, 4, 1, 8, 5, 2, 12, 9, 6, 3, 13, 10, 7, 14, 11, 15]
        self.assertEqual([4 * y + x for x, y in rec.diagonal_scan(4)], expected)

    def test_two_by_two_groups(self):
        self.assertEqual(rec.diagonal_scan(2), [(0, 0), (0, 1), (1, 0), (1, 1)])
        self.assertEqual(rec.horizontal_scan(2), [(0, 0), (1, 0), (0, 1), (1, 1)])
        self.assertEqual(rec.vertical_scan(2), [(0, 0), (0, 1), (1, 0), (1, 1)])

    def test_scans_match_sorted_forms(self):
        for scan in (0, 1, 2):
            for size in (1, 2, 4, 8):
                self.assertEqual(rec.SCANS[(scan, size)], scan_positions(scan, size))

    def test_scan_index(self):
        for mode in range(35):
            self.assertEqual(rec.scan_index(0, 2, True, mode), expected_scan(0, 2, mode))
            self.assertEqual(rec.scan_index(0, 3, True, mode), expected_scan(0, 3, mode))
            self.assertEqual(rec.scan_index(1, 2, True, mode), expected_scan(1, 2, mode))
            self.assertEqual(rec.scan_index(1, 3, True, mode), 0)
            self.assertEqual(rec.scan_index(0, 4, True, mode), 0)
            self.assertEqual(rec.scan_index(0, 2, False, mode), 0)
        self.assertEqual(rec.scan_index(0, 2, True, 10), rec.SCAN_VERTICAL)
        self.assertEqual(rec.scan_index(0, 3, True, 26), rec.SCAN_HORIZONTAL)

    def test_residual_groups_in_reverse_scan(self):
        levels = np.zeros((8, 8), dtype=np.int64)
        levels[5, 2] = -3
        levels[0, 0] = 7
        records = rec.residual_records(levels, 0, 3, rec.SCAN_HORIZONTAL)
        header = rec.unpack(rec.RESIDUAL_LAYOUT, records[0][1])
        self.assertEqual((header["last_x"], header["last_y"], header["groups"], header["scan"]), (2, 5, 3, 1))

        # Horizontal groups: (0,0), (1,0), (0,1); coded from (0,1) down to (0,0)
        kinds = [kind for kind, _ in records[1:]]
        self.assertEqual(kinds, [rec.CG_LOW, rec.CG_HIGH, rec.CG_ZERO, rec.CG_LOW, rec.CG_HIGH])
        self.assertEqual(rec.unpack_levels(records[1][1])[4 * 1 + 2], -3)
        self.assertEqual(rec.unpack(rec.CG_ZERO_LAYOUT, records[3][1]), {"x": 1, "y": 0})
        self.assertEqual(rec.unpack_levels(records[4][1])[0], 7)

    def test_vertical_last_position_is_true_column(self):
        levels = np.zeros((4, 4), dtype=np.int64)
        levels[1, 3] = 1
        header = rec.unpack(rec.RESIDUAL_LAYOUT, rec.residual_records(levels, 0, 2, rec.SCAN_VERTICAL)[0][1])
        self.assertEqual((header["last_x"], header["last_y"]), (3, 1))

    def test_levels_pack_signed(self):
        word = rec.pack_levels([-1, 2, -32768, 32767, 0, 0, 0, -2])
        self.assertEqual(word & 0xFFFF, 0xFFFF)
        self.assertEqual((word >> 32) & 0xFFFF, 0x8000)
        self.assertEqual(rec.unpack_levels(word), [-1, 2, -32768, 32767, 0, 0, 0, -2])


class TestLayouts(unittest.TestCase):
    SECTIONS = {
        "PIC_START (type 0)": rec.PIC_START_LAYOUT, "CTU_START (type 1)": rec.CTU_START_LAYOUT,
        "CQT (type 2)": rec.CQT_LAYOUT, "CU (type 3)": rec.CU_LAYOUT, "TT (type 4)": rec.TT_LAYOUT,
        "RESIDUAL (type 5)": rec.RESIDUAL_LAYOUT, "PIC_END (type 9)": rec.PIC_END_LAYOUT,
        "Done records": rec.DONE_LAYOUT,
    }

    # Four 6-bit modes fill bits 126 to 103 of the row 127:103
    UNUSED_TOP = {("CU (type 3)", 127): 126}

    def interface_rows(self, title):
        text = INTERFACE.read_text()
        start = text.index("\n" + title + "\n")
        body = text[start + len(title) + 2:]
        following = re.search(r"\n[^\n]+\n[~\-=]{4,}\n", body)
        body = body[:following.start()] if following else body
        return [(int(high), int(low) if low else int(high))
                for high, low in re.findall(r"^\s+\* - (\d+)(?::(\d+))?\s*$", body, re.MULTILINE)]

    def test_layouts_tile_the_interface_rows(self):
        for title, table in self.SECTIONS.items():
            rows = self.interface_rows(title)
            self.assertTrue(rows, title)
            for high, low in rows:
                bits = sorted(bit for low_bit, width, _ in table.values()
                              for bit in range(low_bit, low_bit + width) if low <= bit <= high)
                end = self.UNUSED_TOP.get((title, high), high)
                self.assertEqual(bits, list(range(low, end + 1)), f"{title} bits {high}:{low}")
            covered = {bit for high, low in rows for bit in range(low, high + 1)}
            for name, (low_bit, width, _) in table.items():
                self.assertTrue(set(range(low_bit, low_bit + width)) <= covered, f"{title} field {name}")

    def test_record_types_match_include(self):
        defs = dict(re.findall(r"`define\s+JV_SE_(\w+)\s+4'd(\d+)", DEFS.read_text()))
        for kind, name in enumerate(rec.TYPE_NAMES):
            self.assertEqual(int(defs[name]), kind, name)

    def test_done_fields_match_include(self):
        defs = {name.lower(): (int(low or high), int(high) - int(low or high) + 1)
                for name, high, low in re.findall(r"`define\s+JV_DONE_(\w+)\s+(\d+)(?::(\d+))?\s*$",
                                                  DEFS.read_text(), re.MULTILINE) if name != "DATA_W"}
        names = {"addr": "address", "col": "column", "row": "row", "pic": "pic_index", "last": "last",
                 "abort": "abort", "error": "error"}
        for define, name in names.items():
            self.assertEqual(defs[define], rec.DONE_LAYOUT[name][:2], define)

    def test_decision_fields_match_include(self):
        defs = {name.lower(): (int(low or high), int(high) - int(low or high) + 1)
                for name, high, low in re.findall(r"`define\s+JV_DEC_(\w+)\s+(\d+)(?::(\d+))?\s*$",
                                                  DEFS.read_text(), re.MULTILINE) if name != "W"}
        for name, (low, width, _) in rec.DEC_LAYOUT.items():
            self.assertEqual(defs[name], (low, width), name)

    def test_hand_packed_records(self):
        start = rec.pic_start_record(200, 72, 10, 5, -12)
        self.assertEqual(start[1], 200 | (72 << 12) | (1 << 24) | (5 << 28) | ((-12 & 0x7F) << 36))
        self.assertEqual(rec.pic_end_record(3, 12), (rec.PIC_END, 3 | (12 << 9), 1))
        self.assertEqual(rec.pic_end_record(3, 1, abort=True)[1], 3 | (1 << 8) | (1 << 9))
        cu = rec.pack(rec.CU_LAYOUT, x=2, y=1, log2=3, pred_mode=1, part_mode=1, prev_flag3=1, mpm_idx3=2,
                      rem0=31, chroma_mode=4, qp=-3, mode3=34)
        expected = (2 | (1 << 9) | (3 << 18) | (1 << 22) | (1 << 23) | (1 << 30) | (2 << 37) | (31 << 39)
                    | (4 << 59) | ((-3 & 0x7F) << 96) | (34 << 121))
        self.assertEqual(cu, expected)
        with self.assertRaises(ValueError):
            rec.pack(rec.CU_LAYOUT, qp=64)


class TestFlatCtu(unittest.TestCase):
    def run_flat(self, bitdepth, qp, qp_pred, leaves):
        planes = picture("flat", 64, 64, bitdepth, 0)
        records, results, state = code_picture(planes, 64, 64, bitdepth, lambda address: qp, qp_pred,
                                               lambda column, row: leaves)
        return records, results[0], state, planes

    def test_qp51_all_zero_levels(self):
        leaves = [dict(x=0, y=0, size=64, pred=rec.PRED_INTRA, modes=[1, 0, 0, 0])]
        for bitdepth in (8, 10):
            records, result, state, planes = self.run_flat(bitdepth, 51, 30, leaves)
            self.assertTrue(all(not tu["levels"].any() for tu in result["tus"]))
            self.assertTrue(all((tu["recon"] == tu["pred"]).all() for tu in result["tus"]))
            self.assertFalse(any(kind in (rec.RESIDUAL, rec.CG_LOW, rec.CG_HIGH, rec.CG_ZERO)
                                 for kind, _, _ in records))

            # CTU_START, CQT, CU, TT root and four 32x32 leaves
            kinds = [kind for kind, _, _ in result["records"]]
            self.assertEqual(kinds, [rec.CTU_START, rec.CQT, rec.CU] + [rec.TT] * 5)
            root = rec.unpack(rec.TT_LAYOUT, result["records"][3][1])
            self.assertEqual((root["log2"], root["split"], root["split_coded"], root["cbf_cb_coded"]), (6, 1, 0, 1))
            leaf = rec.unpack(rec.TT_LAYOUT, result["records"][4][1])
            self.assertEqual((leaf["log2"], leaf["depth"], leaf["split_coded"], leaf["cbf_cb_coded"],
                              leaf["cbf_luma_coded"], leaf["qp_delta_coded"]), (5, 1, 1, 0, 1, 0))

            # No residual: every CU keeps the predicted QP, and so does the next CTU
            self.assertEqual(result["qp_last"], 30)
            self.assertEqual(rec.unpack(rec.CU_LAYOUT, result["records"][2][1])["qp"], 30)
            self.assertEqual(list(result["side"][:64]), [30] * 64)

    def test_qp51_every_configuration(self):
        rng = np.random.default_rng(4)
        leaves = random_leaves(rng, 0, 0, 64, 64, 64)
        records, result, state, planes = self.run_flat(8, 51, 51, leaves)
        self.assertTrue(all((tu["recon"] == tu["pred"]).all() and not tu["levels"].any() for tu in result["tus"]))
        self.assertTrue((state.recon[0] == 128).all())


class TestRecordCounts(unittest.TestCase):
    def test_56_line_ctu(self):
        # 120 lines: the second CTU row holds 56 lines, so the 64 and the lower 32 and 16 nodes are split
        width, height = 64, 120
        planes = picture("flat", width, height, 8, 0)

        def leaves_of(column, row):
            y0 = 64 * row
            leaves = []
            for y in range(y0, min(y0 + 64, height), 8):
                for x in range(0, 64, 8):
                    leaves.append(dict(x=x, y=y, size=8, pred=rec.PRED_INTRA, modes=[26, 0, 0, 0]))
            return leaves

        records, results, _ = code_picture(planes, width, height, 8, lambda address: 51, 51, leaves_of)
        cqt = [rec.unpack(rec.CQT_LAYOUT, data) for kind, data, _ in results[1]["records"] if kind == rec.CQT]

        # Nodes with their top-left inside: 1 + 4 + 16 + 64 above, minus those below line 120
        self.assertEqual(len(cqt), 1 + 4 + 16 + 56)
        inferred = [node for node in cqt if not node["coded"]]
        self.assertEqual(sum(node["log2"] == 6 for node in inferred), 1)
        self.assertEqual(sum(node["log2"] == 5 for node in inferred), 2)
        self.assertEqual(sum(node["log2"] == 4 for node in inferred), 4)
        self.assertEqual(sum(node["log2"] == 3 for node in inferred), 56)
        self.assertTrue(all(node["split"] == int(node["log2"] > 3) for node in inferred))
        kinds = [kind for kind, _, _ in results[1]["records"]]
        self.assertEqual(kinds.count(rec.CU), 56)
        self.assertEqual(kinds.count(rec.TT), 56)
        self.assertEqual(len(records), 2 + sum(len(result["records"]) for result in results))
        self.assertEqual([last for _, _, last in results[1]["records"]][-2:], [0, 1])

    def test_counts_follow_levels(self):
        width, height = 128, 64
        planes = picture("noise", width, height, 8, 3)
        rng = np.random.default_rng(5)
        leaf_sets = {}

        def leaves_of(column, row):
            leaf_sets[(column, row)] = random_leaves(rng, 64 * column, 64 * row, 64, width, height)
            return leaf_sets[(column, row)]

        records, results, _ = code_picture(planes, width, height, 8, lambda address: 12, 12, leaves_of)
        for result in results:
            kinds = [kind for kind, _, _ in result["records"]]
            coded = [tu for tu in result["tus"] if tu["nonzero"]]
            self.assertEqual(kinds.count(rec.RESIDUAL), len(coded))
            self.assertEqual(kinds.count(rec.CG_LOW), kinds.count(rec.CG_HIGH))
            groups = sum(rec.unpack(rec.RESIDUAL_LAYOUT, data)["groups"] or 64
                         for kind, data, _ in result["records"] if kind == rec.RESIDUAL)
            self.assertEqual(kinds.count(rec.CG_LOW) + kinds.count(rec.CG_ZERO), groups)
            self.assertEqual(kinds.count(rec.CU), len(result["cus"]))
            deltas = [rec.unpack(rec.TT_LAYOUT, data) for kind, data, _ in result["records"] if kind == rec.TT]
            self.assertEqual(sum(node["qp_delta_coded"] for node in deltas), 1)


class TestSideData(unittest.TestCase):
    def test_layout_of_32x32_cus(self):
        width, height = 128, 64
        planes = picture("flat", width, height, 10, 0)

        def leaves_of(column, row):
            x0 = 64 * column
            return [dict(x=x0 + 32 * (k & 1), y=32 * (k >> 1), size=32, pred=rec.PRED_INTRA, modes=[1, 0, 0, 0])
                    for k in range(4)]

        records, results, _ = code_picture(planes, width, height, 10, lambda address: 51, -12, leaves_of)
        for column, result in enumerate(results):
            side = result["side"]
            self.assertEqual(len(side), 128)
            self.assertEqual(set(side[:64]), {0xF4})
            for b in range(64):
                bx, by = b % 8, b // 8
                left = (side[64 + b // 2] >> (4 * (b % 2))) & 0xF
                top = (side[96 + b // 2] >> (4 * (b % 2))) & 0xF
                on_left = bx == 4 or (bx == 0 and column > 0)
                self.assertEqual(left, 0xA if on_left else 0, f"CTU {column} block {b} left")
                self.assertEqual(top, 0xA if by == 4 else 0, f"CTU {column} block {b} top")

    def test_blocks_outside_are_zero(self):
        width, height = 80, 72
        planes = picture("gradient", width, height, 8, 1)
        rng = np.random.default_rng(9)
        records, results, state = code_picture(
            planes, width, height, 8, lambda address: 30, 26,
            lambda column, row: random_leaves(rng, 64 * column, 64 * row, 64, width, height))
        side = results[3]["side"]
        for b in range(64):
            if b % 8 >= 2 or b // 8 >= 1:
                self.assertEqual(side[b], 0)
                self.assertEqual((side[64 + b // 2] >> (4 * (b % 2))) & 0xF, 0)
                self.assertEqual((side[96 + b // 2] >> (4 * (b % 2))) & 0xF, 0)


class TestDecoder(unittest.TestCase):
    """Every stream decodes, with the standard's syntax and availability, to the model's reconstruction."""

    def check_stream(self, planes, width, height, bitdepth, slice_qp, qp_of, seed, split_chance=0.6):
        rng = np.random.default_rng(seed)
        records, results, state = code_picture(
            planes, width, height, bitdepth, qp_of, slice_qp,
            lambda column, row: random_leaves(rng, 64 * column, 64 * row, 64, width, height, split_chance))
        decoder = Decoder(width, height, bitdepth, slice_qp)
        decoder.decode(records)
        for cidx in range(3):
            np.testing.assert_array_equal(decoder.recon[cidx], state.recon[cidx])
        for address, result in enumerate(results):
            self.assertEqual(decoder.side_data(address), result["side"], f"side data of CTU {address}")

        # Each block reconstructs as clip(pred + inverse(dequant(quant(forward(residual)))))
        top = (1 << bitdepth) - 1
        for result in results:
            for tu in result["tus"]:
                cidx, x, y, size = tu["cidx"], tu["x"], tu["y"], tu["size"]
                residual = planes[cidx][y:y + size, x:x + size] - tu["pred"]
                coeff = transform.forward(residual, bitdepth, tu["dst"])
                ctu_qp = qp_of(result["address"])
                levels = quant.quantize(coeff, ctu_qp, cidx != 0, bitdepth, True)
                np.testing.assert_array_equal(levels, tu["levels"])
                inverse = transform.inverse(quant.dequantize(levels, ctu_qp, cidx != 0, bitdepth), bitdepth, tu["dst"])
                np.testing.assert_array_equal(np.clip(tu["pred"] + inverse, 0, top), tu["recon"])
        return decoder, results

    def test_noise_8bit_low_qp(self):
        planes = picture("noise", 128, 64, 8, 11)
        decoder, results = self.check_stream(planes, 128, 64, 8, 0, lambda address: 0, 1, split_chance=0.9)
        self.assertGreater(decoder.blocks, 400)

    def test_gradient_10bit_qp_range(self):
        planes = picture("gradient", 128, 64, 10, 12)
        self.check_stream(planes, 128, 64, 10, -12, lambda address: [-12, 51][address], 2)

    def test_extreme_10bit_qp51(self):
        planes = picture("extreme", 64, 64, 10, 13)
        self.check_stream(planes, 64, 64, 10, 51, lambda address: 51, 3)

    def test_edge_geometry(self):
        planes = picture("noise", 200, 72, 8, 14)
        decoder, results = self.check_stream(planes, 200, 72, 8, 22, lambda address: 22 + (address % 3) * 5, 4)
        self.assertEqual(len(results), 8)
        planes = picture("gradient", 64, 120, 8, 15)
        self.check_stream(planes, 64, 120, 8, 37, lambda address: 37, 5)

    def test_qp_moves_across_ctus_without_residual(self):
        # Flat CTUs have no residual, so the predicted QP stays while QP_n walks down by 3
        width = 64 * 4
        planes = picture("flat", width, 64, 8, 0)
        qps = [40, 37, 34, 31]
        records, results, state = code_picture(
            planes, width, 64, 8, lambda address: qps[address], 40,
            lambda column, row: [dict(x=64 * column, y=0, size=64, pred=rec.PRED_INTRA, modes=[1, 0, 0, 0])])
        self.assertEqual([result["qp_last"] for result in results], [40] * 4)
        starts = [rec.unpack(rec.CTU_START_LAYOUT, result["records"][0][1]) for result in results]
        self.assertEqual([(start["qp"], start["qp_pred"]) for start in starts], list(zip(qps, [40] * 4)))
        Decoder(width, 64, 8, 40).decode(records)

    def test_model_pipeline_picture(self):
        planes = picture("noise", 80, 72, 8, 16)
        result = encoder.encode_picture(planes, 80, 72, 8, 0)
        decoder = Decoder(80, 72, 8, 0)
        decoder.decode(result["records"])
        for cidx in range(3):
            np.testing.assert_array_equal(decoder.recon[cidx], result["recon"][cidx])
        self.assertEqual(len(result["done"]), 4)
        last = rec.unpack(rec.DONE_LAYOUT, result["done"][-1])
        self.assertEqual((last["address"], last["column"], last["row"], last["last"]), (3, 1, 1, 1))


class TestAvailability(unittest.TestCase):
    def test_later_block_and_unreconstructed_sample(self):
        state = rec.PictureState(64, 64, 8)
        available = rec.block_availability(state, 0, 8, 0)
        self.assertFalse(available(16, -1))
        self.assertFalse(available(7, 8))
        self.assertTrue(available(7, 7))
        with self.assertRaises(AssertionError):
            rec.held_sample(state, 0, 8, 0)(7, 0)

    def test_constrained_intra_drops_inter_neighbors(self):
        state = rec.PictureState(128, 64, 8, constrained_intra=True)
        state.kind[:, :16] = rec.KIND_INTER
        state.kind[:8, 16:] = rec.KIND_INTRA
        available = rec.block_availability(state, 0, 64, 32)
        self.assertFalse(available(63, 32))
        self.assertTrue(available(64, 31))
        chroma = rec.block_availability(state, 1, 32, 16)
        self.assertFalse(chroma(31, 16))
        self.assertTrue(chroma(32, 15))

    def test_inter_cu_needs_a_reference(self):
        state = rec.PictureState(64, 64, 8)
        planes = picture("flat", 64, 64, 8, 0)
        word = pack_decision(64, rec.PRED_MERGE)
        with self.assertRaises(ValueError):
            rec.rec_ctu(state, planes, 0, 0, [word] * 64, 30, 30, 0)

    def test_inconsistent_words_are_refused(self):
        planes = picture("flat", 64, 64, 8, 0)
        words = [pack_decision(64, rec.PRED_INTRA, 0, (1, 0, 0, 0))] * 64
        words[5] = pack_decision(64, rec.PRED_INTRA, 0, (2, 0, 0, 0))
        with self.assertRaises(ValueError):
            rec.rec_ctu(rec.PictureState(64, 64, 8), planes, 0, 0, words, 30, 30, 0)
        words = [pack_decision(64, rec.PRED_INTRA, 0, (1, 0, 0, 0))] * 64
        with self.assertRaises(ValueError):
            rec.rec_ctu(rec.PictureState(64, 56, 8), [planes[0][:56], planes[1][:28], planes[2][:28]], 0, 0,
                        words, 30, 30, 0)


class TestRateControl(unittest.TestCase):
    def test_first_ctus_take_slice_qp(self):
        control = encoder.RateControl(30, 100000, 8, qmin=0, qmax=45, step=2)
        control.start([64] * 12)
        qps = []
        for n in range(12):
            qps.append(control.next_qp(n))
            control.finish_ctu(50000, [None] * 100)
        self.assertEqual(qps[:3], [30, 30, 30])

        # Far over budget from CTU 3 on: the QP climbs by the step up to slice QP + 12
        self.assertEqual(qps[3:9], [32, 34, 36, 38, 40, 42])
        self.assertEqual(qps[9:], [42, 42, 42])

    def test_hand_computed_offset(self):
        # F = 64000, N8 = 640, b = 25600, T(0) = 6400, s = bitlen(64000) - 5 = 11
        control = encoder.RateControl(26, 64000, 10, qmin=-20, qmax=60, step=4)
        control.start([64] * 10)
        for n in range(3):
            control.next_qp(n)
            control.finish_ctu([6400 + 2048 * 3, 6400, 6400][n], [])
        self.assertEqual(control.qmin, -12)
        self.assertEqual(control.qmax, 51)
        self.assertEqual(control.next_qp(3), 29)


class TestFiles(unittest.TestCase):
    def test_clip_and_expected_files(self):
        with tempfile.TemporaryDirectory() as folder:
            path = Path(folder) / "clip.yuv"
            clips.make_clip("testsrc2", 64, 64, 10, 2, path)
            self.assertEqual(path.stat().st_size, 2 * clips.frame_bytes(64, 64, 10))
            planes = clips.read_frame(path, 64, 64, 10, 1)
            self.assertLess(max(plane.max() for plane in planes), 1024)
            again = Path(folder) / "again.yuv"
            clips.make_clip("testsrc2", 64, 64, 10, 2, again)
            self.assertEqual(path.read_bytes(), again.read_bytes())

            result = encoder.encode_picture(planes, 64, 64, 10, 22, pic_index=7)
            encoder.write_expected(result, folder, "pic0_")
            lines = (Path(folder) / "pic0_records.txt").read_text().splitlines()
            self.assertEqual(len(lines), len(result["records"]))
            kind, last, data = lines[0].split()
            self.assertEqual((int(kind, 16), int(last)), (rec.PIC_START, 1))
            self.assertEqual(rec.unpack(rec.PIC_START_LAYOUT, int(data, 16))["pic_index"], 7)
            side = (Path(folder) / "pic0_side.hex").read_text().split()
            self.assertEqual(len(side), 128)
            recon = clips.read_frame(Path(folder) / "pic0_recon.yuv", 64, 64, 10, 0)
            for cidx in range(3):
                np.testing.assert_array_equal(recon[cidx], result["recon"][cidx])


if __name__ == "__main__":
    unittest.main()
