"""Model tests of inter reconstruction, inter syntax and P pictures."""

import unittest

import numpy as np

from jvmodel import cost, encoder, intra, motion, quant, rec, transform
from tests.test_motion import standard_chroma, standard_luma
from tests.test_rec import RecordReader, expected_scan, scan_positions, zscan_table

INTRA_KIND = 1
INTER_KIND = 2


# Decision words built in the test
def inter_word(size, pred, mv, tu_split=0):
    return rec.pack(rec.DEC_LAYOUT, size=size.bit_length() - 4, pred=pred, tu_split=tu_split, mv_x=mv[0],
                    mv_y=mv[1])


def intra_word(size, modes, nxn=False, tu_split=0):
    fields = {f"mode{k}": mode for k, mode in enumerate(modes)}
    pred = rec.PRED_INTRA_NXN if nxn else rec.PRED_INTRA
    return rec.pack(rec.DEC_LAYOUT, size=size.bit_length() - 4, pred=pred, tu_split=tu_split, **fields)


def words_of(leaves, x0, y0):
    """64 decision words of a CTU from leaves (x, y, size, word)."""
    words = [0] * 64
    for block in range(64):
        bx, by = rec.z_position(block)
        x, y = x0 + 8 * bx, y0 + 8 * by
        for lx, ly, size, word in leaves:
            if lx <= x < lx + size and ly <= y < ly + size:
                words[block] = word
    return words


# Pictures
def smooth_plane(rng, rows, columns, top):
    coarse = rng.integers(0, top + 1, (rows // 8 + 2, columns // 8 + 2)).astype(np.float64)
    ys = np.arange(rows) / 8.0
    xs = np.arange(columns) / 8.0
    y0, x0 = ys.astype(int), xs.astype(int)
    fy, fx = (ys - y0)[:, None], (xs - x0)[None, :]
    value = (coarse[np.ix_(y0, x0)] * (1 - fy) * (1 - fx) + coarse[np.ix_(y0 + 1, x0)] * fy * (1 - fx)
             + coarse[np.ix_(y0, x0 + 1)] * (1 - fy) * fx + coarse[np.ix_(y0 + 1, x0 + 1)] * fy * fx)
    return np.clip(np.rint(value), 0, top).astype(np.int64)


def reference_planes(width, height, bitdepth, seed):
    rng = np.random.default_rng(seed)
    top = (1 << bitdepth) - 1
    return [smooth_plane(rng, height // scale, width // scale, top) for scale in (1, 2, 2)]


def moved_source(reference, dx, dy, noise, bitdepth, seed):
    """The reference moved by (dx, dy) luma samples, with noise added."""
    rng = np.random.default_rng(seed)
    top = (1 << bitdepth) - 1
    planes = []
    for plane, scale in zip(reference, (1, 2, 2)):
        rows, columns = plane.shape
        ys = np.clip(np.arange(rows) + dy // scale, 0, rows - 1)
        xs = np.clip(np.arange(columns) + dx // scale, 0, columns - 1)
        moved = plane[np.ix_(ys, xs)] + rng.integers(-noise, noise + 1, (rows, columns))
        planes.append(np.clip(moved, 0, top).astype(np.int64))
    return planes


def standard_prediction(reference, x, y, size, mv, bitdepth):
    """Luma, Cb and Cr prediction of a PU by the direct forms of clause 8.5.3.3."""
    half = size // 2
    return (standard_luma(reference[0], x, y, mv[0], mv[1], size, size, bitdepth),
            standard_chroma(reference[1], x // 2, y // 2, mv[0], mv[1], half, half, bitdepth),
            standard_chroma(reference[2], x // 2, y // 2, mv[0], mv[1], half, half, bitdepth))


class PictureDecoder:
    """A decoder of the record stream of an I or P picture, written from the syntax of H.265 clause 7.3.8.

    It derives the merge and AMVP lists (clauses 8.5.3.2.2 to 8.5.3.2.7), the MPM lists and QpY from the
    parsed values alone, predicts inter PUs by the direct forms of clause 8.5.3.3 and intra blocks with
    constrained intra prediction when PIC_START asks for it, reconstructs from the levels and derives the
    boundary strengths of clause 8.7.2.4. A read of a sample or a motion vector that a decoder does not hold
    yet fails.
    """

    def __init__(self, width, height, bitdepth, slice_qp, reference=None):
        self.width = width
        self.height = height
        self.bitdepth = bitdepth
        self.slice_qp = slice_qp
        self.reference = reference
        self.recon = [np.full((height, width), -1, dtype=np.int64),
                      np.full((height // 2, width // 2), -1, dtype=np.int64),
                      np.full((height // 2, width // 2), -1, dtype=np.int64)]
        self.zscan = zscan_table(width, height)
        grid = (height // 4, width // 4)
        self.kind = np.zeros(grid, dtype=np.int64)
        self.mode = np.full(grid, -1, dtype=np.int64)
        self.mv = np.zeros(grid + (2,), dtype=np.int64)
        self.tb = np.full(grid, -1, dtype=np.int64)
        self.nonzero = np.zeros(grid, dtype=np.int64)
        self.cu_id = np.full(grid, -1, dtype=np.int64)
        self.qp = np.zeros(grid, dtype=np.int64)
        self.tb_count = 0
        self.cu_count = 0
        self.cus = []

    def available(self, xc, yc, xn, yn):
        if xn < 0 or yn < 0 or xn >= self.width or yn >= self.height:
            return False
        return self.zscan[yn >> 2, xn >> 2] <= self.zscan[yc >> 2, xc >> 2]

    def paint(self, array, x, y, size, value):
        array[y >> 2:(y + size) >> 2, x >> 2:(x + size) >> 2] = value

    # Picture and CTU
    def decode(self, records):
        reader = RecordReader(records)
        self.start = rec.unpack(rec.PIC_START_LAYOUT, reader.take(rec.PIC_START)[1])
        assert (self.start["width"], self.start["height"]) == (self.width, self.height)
        assert self.start["ten_bit"] == int(self.bitdepth == 10) and self.start["slice_qp"] == self.slice_qp
        assert self.start["inter"] == int(self.reference is not None), "slice type"
        self.constrained = bool(self.start["constrained_intra"])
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
        assert fields["qp_pred"] == self.qp_prev, "predicted QP is not the QpY of the previous CU"
        self.qp_pred = self.qp_prev
        self.delta = 0
        self.delta_coded = False
        self.ctu_qp = fields["qp"]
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

    # Motion vector prediction, written from clauses 6.4.2 and 8.5.3.2
    def inter_neighbor(self, xp, yp, xn, yn):
        """The vector at a neighbor location when it is available and inter, else None."""
        if not self.available(xp, yp, xn, yn):
            return None
        kind = self.kind[yn >> 2, xn >> 2]
        assert kind != 0, f"motion at ({xn}, {yn}) is read before it is decoded"
        if kind != INTER_KIND:
            return None
        return tuple(int(value) for value in self.mv[yn >> 2, xn >> 2])

    def merge_candidates(self, x, y, size):
        a1 = self.inter_neighbor(x, y, x - 1, y + size - 1)
        b1 = self.inter_neighbor(x, y, x + size - 1, y - 1)
        b0 = self.inter_neighbor(x, y, x + size, y - 1)
        a0 = self.inter_neighbor(x, y, x - 1, y + size)
        b2 = self.inter_neighbor(x, y, x - 1, y - 1)
        flag_a1 = a1 is not None
        flag_b1 = b1 is not None and not (a1 is not None and a1 == b1)
        flag_b0 = b0 is not None and not (b1 is not None and b1 == b0)
        flag_a0 = a0 is not None and not (a1 is not None and a1 == a0)
        flag_b2 = (b2 is not None and not (a1 is not None and a1 == b2) and not (b1 is not None and b1 == b2)
                   and flag_a0 + flag_a1 + flag_b0 + flag_b1 < 4)
        merge = [mv for mv, flag in ((a1, flag_a1), (b1, flag_b1), (b0, flag_b0), (a0, flag_a0), (b2, flag_b2))
                 if flag]
        return (merge + [(0, 0)] * 3)[:3]

    def amvp_candidates(self, x, y, size):
        group_a = [self.inter_neighbor(x, y, x - 1, y + size), self.inter_neighbor(x, y, x - 1, y + size - 1)]
        group_b = [self.inter_neighbor(x, y, x + size, y - 1), self.inter_neighbor(x, y, x + size - 1, y - 1),
                   self.inter_neighbor(x, y, x - 1, y - 1)]
        found_a = [mv for mv in group_a if mv is not None]
        found_b = [mv for mv in group_b if mv is not None]
        mv_a = found_a[0] if found_a else None
        mv_b = found_b[0] if found_b else None
        if not found_a:
            mv_a = mv_b
        candidates = []
        if mv_a is not None:
            candidates.append(mv_a)
        if mv_b is not None and mv_b != mv_a:
            candidates.append(mv_b)
        return (candidates + [(0, 0)] * 2)[:2]

    def mpm(self, x, y):
        def neighbor_mode(xn, yn):
            if not self.available(x, y, xn, yn) or self.kind[yn >> 2, xn >> 2] != INTRA_KIND:
                return 1
            return int(self.mode[yn >> 2, xn >> 2])

        a = neighbor_mode(x - 1, y)
        b = neighbor_mode(x, y - 1) if (y - 1) >= (y & ~63) else 1
        if a == b:
            if a < 2:
                return [0, 1, 26]
            return [a, 2 + ((a + 29) % 32), 2 + ((a - 2 + 1) % 32)]
        third = 0 if 0 not in (a, b) else (1 if 1 not in (a, b) else 26)
        return [a, b, third]

    # Coding unit
    def coding_unit(self, reader, x, y, log2):
        fields = rec.unpack(rec.CU_LAYOUT, reader.take(rec.CU)[1])
        assert (fields["x"] * 8, fields["y"] * 8, fields["log2"]) == (x, y, log2)
        size = 1 << log2
        self.cu_count += 1
        self.paint(self.cu_id, x, y, size, self.cu_count)
        intra_fields = [f"{name}{k}" for name in ("prev_flag", "mpm_idx", "rem", "mode") for k in range(4)]
        cu = {"x": x, "y": y, "size": size}
        if fields["skip"] or fields["pred_mode"] == 0:
            assert self.reference is not None, "an inter CU in an I picture"
            assert fields["part_mode"] == 0 and fields["chroma_mode"] == 0
            assert not any(fields[name] for name in intra_fields)
            merge = self.merge_candidates(x, y, size)
            if fields["skip"]:
                assert fields["pred_mode"] == 0 and fields["merge_flag"] == 1 and fields["rqt_root_cbf"] == 0
            if fields["merge_flag"]:
                assert fields["mvp_flag"] == fields["mvd_x"] == fields["mvd_y"] == 0
                assert fields["merge_idx"] < 3
                mv = merge[fields["merge_idx"]]
                if not fields["skip"]:
                    assert fields["rqt_root_cbf"] == 1, "rqt_root_cbf of merge 2Nx2N is inferred 1"
                coding = "skip" if fields["skip"] else "merge"
            else:
                assert fields["merge_idx"] == 0
                mvp = self.amvp_candidates(x, y, size)[fields["mvp_flag"]]
                mv = (mvp[0] + fields["mvd_x"], mvp[1] + fields["mvd_y"])
                coding = "amvp"
            assert abs(mv[0]) <= 512 and abs(mv[1]) <= 192, f"vector {mv} outside the search range"
            cu.update(intra=False, mv=mv, coding=coding, merge_idx=fields["merge_idx"], mvp_flag=fields["mvp_flag"],
                      rqt_root_cbf=fields["rqt_root_cbf"])
            self.cu = cu
            self.prediction = standard_prediction(self.reference, x, y, size, mv, self.bitdepth)
            self.paint(self.kind, x, y, size, INTER_KIND)
            self.paint(self.mv, x, y, size, mv)
            if fields["rqt_root_cbf"]:
                self.transform_tree(reader, x, y, x, y, log2, 0, 0, {1: 1, 2: 1})
            else:
                self.write_prediction(x, y, size)
        else:
            assert fields["pred_mode"] == 1 and fields["chroma_mode"] == 4
            assert fields["merge_flag"] == fields["merge_idx"] == fields["rqt_root_cbf"] == 0
            assert fields["mvp_flag"] == fields["mvd_x"] == fields["mvd_y"] == 0
            nxn = fields["part_mode"] == 1
            assert not nxn or log2 == 3
            pu_size = 4 if nxn else size
            modes = []
            self.paint(self.kind, x, y, size, INTRA_KIND)
            for k in range(4 if nxn else 1):
                px, py = x + pu_size * (k & 1), y + pu_size * (k >> 1)
                candidates = self.mpm(px, py)
                if fields[f"prev_flag{k}"]:
                    mode = candidates[fields[f"mpm_idx{k}"]]
                else:
                    mode = fields[f"rem{k}"]
                    for candidate in sorted(candidates):
                        if mode >= candidate:
                            mode += 1
                assert mode == fields[f"mode{k}"], f"PU {k} of the CU at ({x}, {y}) decodes to mode {mode}"
                modes.append(mode)
                self.paint(self.mode, px, py, pu_size, mode)
            cu.update(intra=True, nxn=nxn, modes=modes)
            self.cu = cu
            self.transform_tree(reader, x, y, x, y, log2, 0, 0, {1: 1, 2: 1})
        qp_y = rec.decoded_qp(self.qp_pred, self.delta, self.bitdepth)
        assert fields["qp"] == qp_y, f"CU record QpY {fields['qp']}, decoder {qp_y}"
        self.paint(self.qp, x, y, size, qp_y)
        self.qp_prev = qp_y
        cu["qp"] = qp_y
        self.cus.append(cu)

    def write_prediction(self, x, y, size):
        """A CU without transform tree: the prediction is the reconstruction, and the CU is one block."""
        half = size // 2
        for cidx, (px, py, side) in enumerate(((x, y, size), (x // 2, y // 2, half), (x // 2, y // 2, half))):
            plane = self.recon[cidx]
            assert (plane[py:py + side, px:px + side] < 0).all(), "a block is decoded twice"
            plane[py:py + side, px:px + side] = self.prediction[cidx]

        # Split a 64x64 CU at the largest transform size, as split_transform_flag would be inferred
        step = min(size, 32)
        for ty in range(y, y + size, step):
            for tx in range(x, x + size, step):
                self.tb_count += 1
                self.paint(self.tb, tx, ty, step, self.tb_count)

    def transform_tree(self, reader, x, y, x_base, y_base, log2, depth, blk_idx, parent_cbf):
        fields = rec.unpack(rec.TT_LAYOUT, reader.take(rec.TT)[1])
        assert (fields["x"] * 4, fields["y"] * 4, fields["log2"], fields["depth"]) == (x, y, log2, depth)
        intra_cu = self.cu["intra"]
        intra_split = int(intra_cu and self.cu["nxn"])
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
        assert fields["leaf"]
        luma_coded = intra_cu or depth != 0 or cbf[1] or cbf[2]
        assert fields["cbf_luma_coded"] == int(luma_coded)
        if not luma_coded:
            assert fields["cbf_luma"] == 1, "cbf_luma is inferred 1"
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
        mode = None
        if intra_cu:
            mode = self.cu["modes"][0]
            if self.cu["nxn"]:
                mode = self.cu["modes"][((y - self.cu["y"]) >> 2) * 2 + ((x - self.cu["x"]) >> 2)]
        size = 1 << log2
        self.block(reader, 0, x, y, size, mode, cbf_luma, qp_y)
        self.tb_count += 1
        self.paint(self.tb, x, y, size, self.tb_count)
        self.paint(self.nonzero, x, y, size, cbf_luma)
        if log2 > 2:
            chroma = (x // 2, y // 2, size // 2)
        elif blk_idx == 3:
            chroma = (x_base // 2, y_base // 2, 4)
        else:
            return
        chroma_mode = self.cu["modes"][0] if intra_cu else None
        for cidx in (1, 2):
            self.block(reader, cidx, *chroma, chroma_mode, cbf[cidx], qp_y)

    def levels(self, reader, cidx, log2, mode):
        fields = rec.unpack(rec.RESIDUAL_LAYOUT, reader.take(rec.RESIDUAL)[1])
        assert fields["cidx"] == cidx and fields["log2"] == log2
        scan = expected_scan(cidx, log2, mode) if mode is not None else 0
        assert fields["scan"] == scan, f"scanIdx {fields['scan']}, expected {scan}"
        size = 1 << log2
        groups = scan_positions(scan, size // 4)
        inner = scan_positions(scan, 4)
        levels = np.zeros((size, size), dtype=np.int64)
        count = fields["groups"]
        assert 1 <= count <= len(groups)
        for index in range(count - 1, -1, -1):
            gx, gy = groups[index]
            if reader.records[reader.position][0] == rec.CG_ZERO:
                position = rec.unpack(rec.CG_ZERO_LAYOUT, reader.take(rec.CG_ZERO)[1])
                assert (position["x"], position["y"]) == (gx, gy)
                assert index != count - 1, "the last group is empty"
            else:
                values = (rec.unpack_levels(reader.take(rec.CG_LOW)[1])
                          + rec.unpack_levels(reader.take(rec.CG_HIGH)[1]))
                assert any(values), "a coded group holds only zeros"
                levels[4 * gy:4 * gy + 4, 4 * gx:4 * gx + 4] = np.array(values).reshape(4, 4)
        order = [(4 * gx + px, 4 * gy + py) for gx, gy in groups for px, py in inner]
        nonzero = [index for index, (px, py) in enumerate(order) if levels[py, px] != 0]
        assert order[nonzero[-1]] == (fields["last_x"], fields["last_y"])
        assert nonzero[-1] // 16 == count - 1
        return levels

    def intra_prediction(self, cidx, x, y, size, mode):
        plane = self.recon[cidx]
        scale = 0 if cidx == 0 else 1

        def sample(xn, yn):
            value = int(plane[yn, xn])
            assert value >= 0, f"plane {cidx} sample ({xn}, {yn}) is used before it is decoded"
            return value

        def available(xn, yn):
            luma_x, luma_y = xn << scale, yn << scale
            if not self.available(x << scale, y << scale, luma_x, luma_y):
                return False
            return not self.constrained or self.kind[luma_y >> 2, luma_x >> 2] == INTRA_KIND

        left, top, corner = intra.reference_samples(sample, available, x, y, size, self.bitdepth)
        left, top, corner = intra.filter_reference(left, top, corner, size, mode, cidx)
        return intra.predict(left, top, corner, size, mode, cidx, self.bitdepth)

    def block(self, reader, cidx, x, y, size, mode, cbf, qp_y):
        intra_cu = self.cu["intra"]
        if intra_cu:
            pred = self.intra_prediction(cidx, x, y, size, mode)
        else:
            scale = 0 if cidx == 0 else 1
            ox, oy = x - (self.cu["x"] >> scale), y - (self.cu["y"] >> scale)
            pred = self.prediction[cidx][oy:oy + size, ox:ox + size]
        residual = np.zeros((size, size), dtype=np.int64)
        if cbf:
            levels = self.levels(reader, cidx, size.bit_length() - 1, mode)
            scaled = quant.dequantize(levels, qp_y, cidx != 0, self.bitdepth)
            residual = transform.inverse(scaled, self.bitdepth, intra_cu and cidx == 0 and size == 4)
        plane = self.recon[cidx]
        assert (plane[y:y + size, x:x + size] < 0).all(), "a block is decoded twice"
        plane[y:y + size, x:x + size] = np.clip(pred + residual, 0, (1 << self.bitdepth) - 1)

    # Deblocking side data
    def strength(self, p, q):
        """bS of clause 8.7.2.4 for the segment between luma positions p and q."""
        p_block, q_block = (p[1] >> 2, p[0] >> 2), (q[1] >> 2, q[0] >> 2)
        transform_edge = self.tb[p_block] != self.tb[q_block]
        prediction_edge = self.cu_id[p_block] != self.cu_id[q_block]
        if not transform_edge and not prediction_edge:
            return 0
        if INTRA_KIND in (self.kind[p_block], self.kind[q_block]):
            return 2
        if transform_edge and (self.nonzero[p_block] or self.nonzero[q_block]):
            return 1
        if np.abs(self.mv[p_block] - self.mv[q_block]).max() >= 4:
            return 1
        return 0

    def side_data(self, address):
        columns = (self.width + 63) // 64
        x0, y0 = 64 * (address % columns), 64 * (address // columns)
        data = bytearray(128)
        for b in range(64):
            x, y = x0 + 8 * (b % 8), y0 + 8 * (b // 8)
            if x >= self.width or y >= self.height:
                continue
            data[b] = int(self.qp[y >> 2, x >> 2]) & 0xFF
            left = top = 0
            for segment in range(2):
                if x > 0:
                    left |= self.strength((x - 1, y + 4 * segment), (x, y + 4 * segment)) << (2 * segment)
                if y > 0:
                    top |= self.strength((x + 4 * segment, y - 1), (x + 4 * segment, y)) << (2 * segment)
            data[64 + b // 2] |= left << (4 * (b % 2))
            data[96 + b // 2] |= top << (4 * (b % 2))
        return bytes(data)


# Coding a picture with given decisions
def code_p_picture(planes, reference, width, height, bitdepth, qp_of, slice_qp, leaves_of, constrained=False):
    """RECON of every CTU of a P picture with given leaves. Returns the stream, the CTU results and the state."""
    state = rec.PictureState(width, height, bitdepth, constrained_intra=constrained,
                             reference=motion.Reference(*reference, bitdepth))
    records = [rec.pic_start_record(width, height, bitdepth, 1, slice_qp, inter=True,
                                    constrained_intra=constrained)]
    results = []
    qp_pred = slice_qp
    columns = (width + 63) // 64
    for row in range((height + 63) // 64):
        for column in range(columns):
            address = row * columns + column
            words = words_of(leaves_of(column, row), 64 * column, 64 * row)
            result = rec.rec_ctu(state, planes, column, row, words, qp_of(address), qp_pred, 1)
            qp_pred = result["qp_last"]
            records += result["records"]
            results.append(result)
    records.append(rec.pic_end_record(1, len(results)))
    return records, results, state


def check_decoding(test, records, results, state, planes, reference, width, height, bitdepth, slice_qp):
    """Decode the stream independently and compare reconstruction, side data and every inter CU's vector."""
    decoder = PictureDecoder(width, height, bitdepth, slice_qp, reference)
    decoder.decode(records)
    for cidx in range(3):
        np.testing.assert_array_equal(decoder.recon[cidx], state.recon[cidx], f"plane {cidx}")
    for address, result in enumerate(results):
        test.assertEqual(decoder.side_data(address), result["side"], f"side data of CTU {address}")
    decided = [cu for result in results for cu in result["cus"]]
    test.assertEqual(len(decided), len(decoder.cus))
    for model_cu, decoded in zip(decided, decoder.cus):
        test.assertEqual((model_cu["x"], model_cu["y"], model_cu["size"]), (decoded["x"], decoded["y"], decoded["size"]))
        if not decoded["intra"]:
            test.assertEqual(tuple(model_cu["mv"]), decoded["mv"], "the coded vector differs from the decision")
    return decoder


class TestHandCases(unittest.TestCase):
    """Cases worked by hand from clauses 8.5.3.2, 8.6.1 and 8.7.2.4 on a 64x64 P picture of four 32x32 CUs."""

    def setUp(self):
        self.reference = reference_planes(64, 64, 8, 5)
        self.ref = motion.Reference(*self.reference, 8)

    def source_equal_to_prediction(self, vectors):
        """A source whose 32x32 CUs are exactly the predictions with the given vectors, so no level is nonzero."""
        planes = [np.zeros((64, 64), dtype=np.int64), np.zeros((32, 32), dtype=np.int64),
                  np.zeros((32, 32), dtype=np.int64)]
        for (x, y), mv in vectors.items():
            luma = motion.luma_pred(self.ref, x, y, 32, 32, mv[0], mv[1], 8)
            cb, cr = motion.chroma_pred(self.ref, x // 2, y // 2, 16, 16, mv[0], mv[1], 8)
            planes[0][y:y + 32, x:x + 32] = luma
            planes[1][y // 2:y // 2 + 16, x // 2:x // 2 + 16] = cb
            planes[2][y // 2:y // 2 + 16, x // 2:x // 2 + 16] = cr
        return planes

    def code(self, planes, leaves, qp=30, qp_pred=30):
        state = rec.PictureState(64, 64, 8, reference=self.ref)
        result = rec.rec_ctu(state, planes, 0, 0, words_of(leaves, 0, 0), qp, qp_pred, 1)
        cus = [rec.unpack(rec.CU_LAYOUT, data) for kind, data, last in result["records"] if kind == rec.CU]
        return result, cus, state

    def test_merge_lists_and_conversions(self):
        # CU 0 AMVP (8, 4); CU 1 merge (12, -4), whose list [(8, 4), (0, 0), (0, 0)] misses it; CU 2 merge
        # (12, -4), list [(8, 4), (12, -4), (0, 0)] from B1 and B0; CU 3 skip (12, -4), list [(12, -4), (8, 4),
        # (0, 0)] with B1 pruned against A1 and B2 taken
        vectors = {(0, 0): (8, 4), (32, 0): (12, -4), (0, 32): (12, -4), (32, 32): (12, -4)}
        planes = self.source_equal_to_prediction(vectors)
        leaves = [(0, 0, 32, inter_word(32, rec.PRED_AMVP, (8, 4))),
                  (32, 0, 32, inter_word(32, rec.PRED_MERGE, (12, -4))),
                  (0, 32, 32, inter_word(32, rec.PRED_MERGE, (12, -4), tu_split=1)),
                  (32, 32, 32, inter_word(32, rec.PRED_SKIP, (12, -4)))]
        result, cus, state = self.code(planes, leaves)
        lists = [cu["merge_list"] for cu in result["cus"]]
        self.assertEqual(lists, [[(0, 0)] * 3, [(8, 4), (0, 0), (0, 0)], [(8, 4), (12, -4), (0, 0)],
                                 [(12, -4), (8, 4), (0, 0)]])

        # CU 0: AMVP list [(0, 0), (0, 0)], MvdL0 (8, 4), no levels
        self.assertEqual((cus[0]["skip"], cus[0]["merge_flag"], cus[0]["mvp_flag"]), (0, 0, 0))
        self.assertEqual((cus[0]["mvd_x"], cus[0]["mvd_y"], cus[0]["rqt_root_cbf"]), (8, 4, 0))

        # CU 1: AMVP list [(8, 4), (0, 0)]; R_mv(4, -8) = 7 + 9 and R_mv(12, -4) = 9 + 7 tie, so flag 0
        self.assertEqual(result["cus"][1]["amvp_list"], [(8, 4), (0, 0)])
        self.assertEqual((cus[1]["skip"], cus[1]["merge_flag"], cus[1]["mvp_flag"]), (0, 0, 0))
        self.assertEqual((cus[1]["mvd_x"], cus[1]["mvd_y"], cus[1]["rqt_root_cbf"]), (4, -8, 0))

        # CU 2: merge index 1 without levels is coded as skip; CU 3: skip with index 0
        self.assertEqual((cus[2]["skip"], cus[2]["merge_flag"], cus[2]["merge_idx"]), (1, 1, 1))
        self.assertEqual((cus[3]["skip"], cus[3]["merge_flag"], cus[3]["merge_idx"]), (1, 1, 0))
        for cu in cus:
            self.assertEqual((cu["pred_mode"], cu["part_mode"], cu["chroma_mode"], cu["qp"]), (0, 0, 0, 30))
        self.assertNotIn(rec.TT, [kind for kind, data, last in result["records"]])

        # The prediction never changes
        np.testing.assert_array_equal(state.recon[0], planes[0])
        check_decoding(self, [rec.pic_start_record(64, 64, 8, 1, 30, inter=True)] + result["records"]
                       + [rec.pic_end_record(1, 1)], [result], state, planes, self.reference, 64, 64, 8, 30)

    def test_skip_not_in_list_and_amvp_predictor_choice(self):
        # CU 1 skip (20, 8) is not in [(8, 4), (0, 0), (0, 0)], so it is AMVP with rqt_root_cbf 0. Against
        # (8, 4) the difference (12, 4) costs 9 + 7 = 16 bits, against (0, 0) the vector costs 11 + 9 = 20, so
        # mvp_l0_flag is 0
        vectors = {(0, 0): (8, 4), (32, 0): (20, 8), (0, 32): (0, 0), (32, 32): (0, 0)}
        planes = self.source_equal_to_prediction(vectors)
        leaves = [(0, 0, 32, inter_word(32, rec.PRED_AMVP, (8, 4))),
                  (32, 0, 32, inter_word(32, rec.PRED_SKIP, (20, 8))),
                  (0, 32, 32, inter_word(32, rec.PRED_AMVP, (0, 0))),
                  (32, 32, 32, inter_word(32, rec.PRED_AMVP, (0, 0)))]
        self.assertEqual(cost.r_mv(12, 4), 16)
        self.assertEqual(cost.r_mv(20, 8), 20)
        result, cus, state = self.code(planes, leaves)
        self.assertEqual((cus[1]["skip"], cus[1]["merge_flag"], cus[1]["mvp_flag"]), (0, 0, 0))
        self.assertEqual((cus[1]["mvd_x"], cus[1]["mvd_y"], cus[1]["rqt_root_cbf"]), (12, 4, 0))

        # CU 2 at (0, 32): no A candidate, and B0 (20, 8) comes before B1 (8, 4). A takes B's vector, the equal
        # B is dropped and a zero vector fills the list. (0, 0) costs R_mv(-20, -8) = 20 or 2, so flag 1
        self.assertEqual(result["cus"][2]["amvp_list"], [(20, 8), (0, 0)])
        self.assertEqual((cus[2]["mvp_flag"], cus[2]["mvd_x"], cus[2]["mvd_y"]), (1, 0, 0))

        # CU 3 at (32, 32): A1 (0, 0) from CU 2, B0 outside, B1 (20, 8): [(0, 0), (20, 8)], flag 0, MvdL0 0
        self.assertEqual(result["cus"][3]["amvp_list"], [(0, 0), (20, 8)])
        self.assertEqual((cus[3]["mvp_flag"], cus[3]["mvd_x"], cus[3]["mvd_y"]), (0, 0, 0))

    def test_second_predictor_when_cheaper(self):
        # CU 1 AMVP (-4, 0) with list [(8, 4), (0, 0)]: R_mv(-12, -4) = 16 against R_mv(-4, 0) = 8, so flag 1
        vectors = {(0, 0): (8, 4), (32, 0): (-4, 0), (0, 32): (0, 0), (32, 32): (0, 0)}
        planes = self.source_equal_to_prediction(vectors)
        leaves = [(0, 0, 32, inter_word(32, rec.PRED_AMVP, (8, 4))),
                  (32, 0, 32, inter_word(32, rec.PRED_AMVP, (-4, 0))),
                  (0, 32, 32, inter_word(32, rec.PRED_SKIP, (0, 0))),
                  (32, 32, 32, inter_word(32, rec.PRED_SKIP, (0, 0)))]
        result, cus, state = self.code(planes, leaves)
        self.assertEqual((cus[1]["mvp_flag"], cus[1]["mvd_x"], cus[1]["mvd_y"]), (1, -4, 0))

        # CU 2 skip (0, 0): list [(8, 4), (-4, 0), (0, 0)] from B1 and B0, index 2
        self.assertEqual((cus[2]["skip"], cus[2]["merge_idx"]), (1, 2))

        # CU 3 skip (0, 0): A1 (0, 0) from CU 2, index 0
        self.assertEqual((cus[3]["skip"], cus[3]["merge_idx"]), (1, 0))

    def test_skip_cu_takes_predicted_qp(self):
        # CU 0 is skip with the zero vector. CU 1 is AMVP with a residual, so it carries cu_qp_delta and switches
        # the CTU from qPY_PRED 30 to QP_n 34; CU 2 and CU 3, skip again, keep 34
        vectors = {(0, 0): (0, 0), (32, 0): (4, 0), (0, 32): (0, 0), (32, 32): (0, 0)}
        planes = self.source_equal_to_prediction(vectors)
        planes[0][8:24, 40:56] += 60
        leaves = [(0, 0, 32, inter_word(32, rec.PRED_SKIP, (0, 0))),
                  (32, 0, 32, inter_word(32, rec.PRED_AMVP, (4, 0))),
                  (0, 32, 32, inter_word(32, rec.PRED_SKIP, (0, 0))),
                  (32, 32, 32, inter_word(32, rec.PRED_SKIP, (0, 0)))]
        result, cus, state = self.code(planes, leaves, qp=34, qp_pred=30)
        self.assertEqual([cu["qp"] for cu in cus], [30, 34, 34, 34])
        self.assertEqual((cus[0]["skip"], cus[1]["rqt_root_cbf"]), (1, 1))

        # Zero vectors repeat in the lists, and the smallest index is coded: CU 0 has three zero candidates, CU 2
        # has [(0, 0), (4, 0), (0, 0)] from B1, B0 and a zero candidate
        self.assertEqual(result["cus"][2]["merge_list"], [(0, 0), (4, 0), (0, 0)])
        self.assertEqual([(cu["skip"], cu["merge_idx"]) for cu in cus], [(1, 0), (0, 0), (1, 0), (1, 0)])
        tts = [rec.unpack(rec.TT_LAYOUT, data) for kind, data, last in result["records"] if kind == rec.TT]
        self.assertEqual([(tt["qp_delta_coded"], tt["qp_delta"]) for tt in tts if tt["qp_delta_coded"]], [(1, 4)])

        # Side data QpY of the blocks of CU 0 and CU 1
        side = result["side"]
        self.assertEqual([side[8 * by + bx] for by in (0, 3) for bx in (0, 3, 4, 7)], [30, 30, 34, 34] * 2)
        self.assertEqual(result["qp_last"], 34)

        # A CTU of skip CUs alone keeps qPY_PRED for every CU and for the next CTU
        planes_flat = self.source_equal_to_prediction({(0, 0): (0, 0), (32, 0): (0, 0), (0, 32): (0, 0),
                                                       (32, 32): (0, 0)})
        result, cus, state = self.code(planes_flat, [(0, 0, 64, inter_word(64, rec.PRED_SKIP, (0, 0)))], qp=20,
                                       qp_pred=27)
        self.assertEqual([cu["qp"] for cu in cus], [27])
        self.assertEqual(result["qp_last"], 27)
        self.assertEqual(set(result["side"][:64]), {27})

    def test_boundary_strengths(self):
        # CU 0 AMVP (8, 4) without levels; CU 1 intra DC; CU 2 merge (8, 4) with residual in 16x16 TUs; CU 3
        # skip (12, 4). Edges: CU 0 | CU 1 intra 2; CU 0 over CU 2 same vector, CU 2 with levels 1; CU 2 | CU 3
        # levels 1; CU 1 over CU 3 intra 2; inside CU 0 no edge 0
        vectors = {(0, 0): (8, 4), (32, 0): (0, 0), (0, 32): (8, 4), (32, 32): (12, 4)}
        planes = self.source_equal_to_prediction(vectors)
        rng = np.random.default_rng(3)
        planes[0][32:64, 0:32] = np.clip(planes[0][32:64, 0:32] + rng.integers(-40, 41, (32, 32)), 0, 255)
        leaves = [(0, 0, 32, inter_word(32, rec.PRED_AMVP, (8, 4))),
                  (32, 0, 32, intra_word(32, [1, 0, 0, 0])),
                  (0, 32, 32, inter_word(32, rec.PRED_MERGE, (8, 4), tu_split=1)),
                  (32, 32, 32, inter_word(32, rec.PRED_SKIP, (12, 4)))]
        result, cus, state = self.code(planes, leaves, qp=10, qp_pred=10)
        self.assertEqual((cus[2]["merge_flag"], cus[2]["merge_idx"], cus[2]["rqt_root_cbf"]), (1, 0, 1))
        side = result["side"]

        def left(bx, by):
            return (side[64 + (8 * by + bx) // 2] >> (4 * (bx % 2))) & 15

        def top(bx, by):
            return (side[96 + (8 * by + bx) // 2] >> (4 * (bx % 2))) & 15

        every = 0b0101
        self.assertEqual([left(4, by) for by in range(4)], [0b1010] * 4)
        self.assertEqual([top(bx, 4) for bx in range(4)], [every] * 4)
        self.assertEqual([top(bx, 4) for bx in range(4, 8)], [0b1010] * 4)
        self.assertEqual([left(bx, by) for bx in (1, 2, 3) for by in range(4)], [0] * 12)
        self.assertEqual([top(bx, by) for bx in range(4) for by in (1, 2, 3)], [0] * 12)

        # CU 2 has nonzero 16x16 luma blocks, so the 16-sample edges inside it are 1 where either side has levels
        nonzero = state.nonzero[8:16, 0:8]
        for by in range(4, 8):
            p_block, q_block = nonzero[(by - 4) * 2, 3], nonzero[(by - 4) * 2, 4]
            self.assertEqual(left(2, by) & 3, int(bool(p_block or q_block)))
        self.assertEqual(left(4, 4) & 3, 1)
        self.assertEqual([left(bx, by) for bx in (1, 3) for by in range(4, 8)], [0] * 8)

        # CU 3 against CU 2 on the left: CU 2 has levels next to the edge, or the vectors differ by 4
        self.assertEqual([left(4, by) for by in range(4, 8)], [every] * 4)
        check_decoding(self, [rec.pic_start_record(64, 64, 8, 1, 10, inter=True)] + result["records"]
                       + [rec.pic_end_record(1, 1)], [result], state, planes, self.reference, 64, 64, 8, 10)

    def test_vector_difference_below_four_is_zero(self):
        # CU 0 AMVP (8, 4) and CU 1 AMVP (11, 1), both without levels: |3| and |3| give strength 0. CU 2 skip
        # (8, 0): |4| in y against CU 0 gives 1
        vectors = {(0, 0): (8, 4), (32, 0): (11, 1), (0, 32): (8, 0), (32, 32): (11, 1)}
        planes = self.source_equal_to_prediction(vectors)
        leaves = [(0, 0, 32, inter_word(32, rec.PRED_AMVP, (8, 4))),
                  (32, 0, 32, inter_word(32, rec.PRED_AMVP, (11, 1))),
                  (0, 32, 32, inter_word(32, rec.PRED_AMVP, (8, 0))),
                  (32, 32, 32, inter_word(32, rec.PRED_SKIP, (11, 1)))]
        result, cus, state = self.code(planes, leaves)
        side = result["side"]
        self.assertEqual([side[64 + (8 * by + 4) // 2] & 15 for by in range(4)], [0] * 4)
        self.assertEqual([(side[96 + (8 * 4 + bx) // 2] >> (4 * (bx % 2))) & 15 for bx in range(4)], [0b0101] * 4)


class TestInterTransformUnits(unittest.TestCase):
    """Every inter TU of the model's output reconstructs as clip(pred + inverse(dequant(levels))), with levels
    = quant(forward(source - pred)) at the inter rounding offset and pred the direct form of clause 8.5.3.3."""

    def check_picture(self, width, height, bitdepth, qps, seed, tu_split):
        reference = reference_planes(width, height, bitdepth, seed)
        planes = moved_source(reference, 3, -2, 6 << (bitdepth - 8), bitdepth, seed + 1)
        rng = np.random.default_rng(seed)
        columns = (width + 63) // 64

        def tile(x, y, size, largest):
            if x >= width or y >= height:
                return []
            if size > largest or x + size > width or y + size > height:
                half = size // 2
                return [leaf for k in range(4) for leaf in tile(x + half * (k & 1), y + half * (k >> 1), half,
                                                                 largest)]
            mv = (int(rng.integers(-20, 21)), int(rng.integers(-12, 13)))
            pred = [rec.PRED_MERGE, rec.PRED_AMVP][int(rng.integers(0, 2))]
            return [(x, y, size, inter_word(size, pred, mv, tu_split))]

        def leaves_of(column, row):
            return tile(64 * column, 64 * row, 64, [64, 32, 16, 8][(column + row) % 4])

        records, results, state = code_p_picture(planes, reference, width, height, bitdepth,
                                                 lambda address: qps[address % len(qps)], qps[0], leaves_of)
        top = (1 << bitdepth) - 1
        checked = {4: 0, 8: 0, 16: 0, 32: 0}
        for result in results:
            qp = qps[result["address"] % len(qps)]
            inter_cus = [cu for cu in result["cus"] if "prediction" in cu]
            direct_of = {}
            for tu in result["tus"]:
                cidx, x, y, size = tu["cidx"], tu["x"], tu["y"], tu["size"]
                self.assertFalse(tu["dst"], "inter blocks use the DCT")
                scale = 0 if cidx == 0 else 1
                cu = next(cu for cu in inter_cus if cu["x"] <= x << scale < cu["x"] + cu["size"]
                          and cu["y"] <= y << scale < cu["y"] + cu["size"])
                key = (cu["x"], cu["y"])
                if key not in direct_of:
                    direct_of[key] = standard_prediction(reference, cu["x"], cu["y"], cu["size"], cu["mv"], bitdepth)
                direct = direct_of[key][cidx]
                ox, oy = x - (cu["x"] >> scale), y - (cu["y"] >> scale)
                np.testing.assert_array_equal(tu["pred"], direct[oy:oy + size, ox:ox + size])
                coeff = transform.forward(planes[cidx][y:y + size, x:x + size] - tu["pred"], bitdepth, False)
                levels = quant.quantize(coeff, qp, cidx != 0, bitdepth, False)
                np.testing.assert_array_equal(levels, tu["levels"])
                inverse = transform.inverse(quant.dequantize(levels, qp, cidx != 0, bitdepth), bitdepth, False)
                expected = np.clip(tu["pred"] + inverse, 0, top)
                np.testing.assert_array_equal(expected, tu["recon"])
                np.testing.assert_array_equal(state.recon[cidx][y:y + size, x:x + size], expected)
                checked[size] += 1
        check_decoding(self, records, results, state, planes, reference, width, height, bitdepth, qps[0])
        return checked

    def test_largest_tus_8bit(self):
        checked = self.check_picture(256, 64, 8, [22, 30, 4, 37], 40, 0)
        self.assertTrue(all(checked[size] > 0 for size in (4, 8, 16, 32)), checked)

    def test_split_tus_10bit(self):
        checked = self.check_picture(256, 64, 10, [-12, 51, 10, 25], 41, 1)
        self.assertTrue(all(checked[size] > 0 for size in (4, 8, 16)), checked)

    def test_cut_picture_8bit(self):
        self.check_picture(136, 72, 8, [0, 45], 42, 1)


class TestRandomPictures(unittest.TestCase):
    """Random inter and intra decisions decode independently to the model's reconstruction and side data."""

    def random_leaves(self, rng, x, y, size, width, height, known):
        inside = x + size <= width and y + size <= height
        if size > 8 and (not inside or rng.random() < 0.55):
            leaves = []
            half = size // 2
            for k in range(4):
                cx, cy = x + half * (k & 1), y + half * (k >> 1)
                if cx < width and cy < height:
                    leaves += self.random_leaves(rng, cx, cy, half, width, height, known)
            return leaves
        choice = rng.random()
        tu_split = int(rng.random() < 0.4)
        if choice < 0.15:
            return [(x, y, size, intra_word(size, [int(rng.integers(0, 35))], tu_split=tu_split))]
        if choice < 0.22 and size == 8:
            return [(x, y, size, intra_word(8, [int(mode) for mode in rng.integers(0, 35, 4)], nxn=True))]

        # Reuse a vector of an earlier CU often, so that merge candidates match and prune
        if known and rng.random() < 0.6:
            mv = known[int(rng.integers(0, len(known)))]
        else:
            mv = (int(rng.integers(-40, 41)), int(rng.integers(-24, 25)))
        known.append(mv)
        pred = [rec.PRED_SKIP, rec.PRED_MERGE, rec.PRED_AMVP][int(rng.integers(0, 3))]
        return [(x, y, size, inter_word(size, pred, mv, tu_split))]

    def check(self, width, height, bitdepth, qps, seed, constrained=False, noise=4):
        reference = reference_planes(width, height, bitdepth, seed)
        planes = moved_source(reference, 2, 1, noise << (bitdepth - 8), bitdepth, seed + 7)
        rng = np.random.default_rng(seed)
        known = [(0, 0)]
        records, results, state = code_p_picture(
            planes, reference, width, height, bitdepth, lambda address: qps[address % len(qps)], qps[0],
            lambda column, row: self.random_leaves(rng, 64 * column, 64 * row, 64, width, height, known),
            constrained)
        decoder = check_decoding(self, records, results, state, planes, reference, width, height, bitdepth,
                                 qps[0])
        self.assertEqual(decoder.constrained, constrained)
        return decoder, results

    def test_mixed_8bit(self):
        decoder, results = self.check(192, 128, 8, [27, 22, 35], 50)
        codings = [cu.get("coding", "intra") for cu in decoder.cus]
        for coding in ("skip", "merge", "amvp", "intra"):
            self.assertIn(coding, codings)

    def test_mixed_10bit_cut(self):
        self.check(200, 72, 10, [-12, 3, 51], 51)

    def test_constrained_intra(self):
        decoder, results = self.check(128, 128, 8, [20], 52, constrained=True, noise=20)
        self.assertTrue(any(cu["intra"] for cu in decoder.cus))

    def test_vectors_into_the_padding_at_every_corner(self):
        # The largest vectors of the search range, full and fractional, point past each corner of the picture
        reference = reference_planes(64, 64, 10, 11)
        planes = moved_source(reference, 0, 0, 40, 10, 12)
        vectors = [(-512, -192), (512, -192), (-511, 191), (509, 190)]
        leaves = [(32 * (k & 1), 32 * (k >> 1), 32, inter_word(32, pred, mv, tu_split=k & 1))
                  for k, (mv, pred) in enumerate(zip(vectors, (rec.PRED_AMVP, rec.PRED_MERGE, rec.PRED_SKIP,
                                                               rec.PRED_AMVP)))]
        records, results, state = code_p_picture(planes, reference, 64, 64, 10, lambda address: 0, 0,
                                                 lambda column, row: leaves)
        check_decoding(self, records, results, state, planes, reference, 64, 64, 10, 0)

        # One quarter sample more is outside the search range, which RECON refuses
        for mv in ((513, 0), (0, -193)):
            words = words_of([(0, 0, 64, inter_word(64, rec.PRED_AMVP, mv))], 0, 0)
            state = rec.PictureState(64, 64, 10, reference=motion.Reference(*reference, 10))
            with self.assertRaises(ValueError):
                rec.rec_ctu(state, planes, 0, 0, words, 0, 0, 1)

    def test_constrained_intra_reads_only_intra_neighbors(self):
        # An intra CU between inter CUs predicts from substituted samples only when the flag is set
        reference = reference_planes(64, 64, 8, 9)
        planes = moved_source(reference, 0, 0, 30, 8, 10)
        leaves = [(0, 0, 32, inter_word(32, rec.PRED_AMVP, (4, 4))),
                  (32, 0, 32, inter_word(32, rec.PRED_AMVP, (-4, 4))),
                  (0, 32, 32, inter_word(32, rec.PRED_AMVP, (0, 8))),
                  (32, 32, 32, intra_word(32, [0, 0, 0, 0]))]
        tus = {}
        for constrained in (False, True):
            records, results, state = code_p_picture(planes, reference, 64, 64, 8, lambda address: 30, 30,
                                                     lambda column, row: leaves, constrained)
            check_decoding(self, records, results, state, planes, reference, 64, 64, 8, 30)
            tus[constrained] = next(tu for tu in results[0]["tus"] if (tu["cidx"], tu["x"], tu["y"]) == (0, 32, 32))

        # With every neighbor unavailable the substitution fills 1 << (BitDepth - 1), so planar gives 128
        np.testing.assert_array_equal(tus[True]["pred"], np.full((32, 32), 128))
        self.assertFalse(np.array_equal(tus[False]["pred"], tus[True]["pred"]))


class TestPictures(unittest.TestCase):
    """P pictures through the encoder, with mode decision replaced by words built from the motion search."""

    @staticmethod
    def decide_from_motion(column, row, qp, cand, motion, neighbors):
        """16x16 AMVP CUs with the jv_fme vectors, every fourth one skip, and intra CUs in intra-only CTUs."""
        from jvmodel import ipre
        leaves = []
        for index in range(ipre.PU_COUNT):
            size, dx, dy = ipre.pu_offset(index)
            if size != 16:
                continue
            x, y = 64 * column + dx, 64 * row + dy
            entry = cand[index]
            if not entry["valid"]:
                continue
            if motion is None or motion["kind"] == "intra" or not motion["fmv"][index][0]:
                leaves.append((x, y, 16, intra_word(16, [entry["modes"][0]])))
                continue
            mv = motion["fmv"][index][1:3]
            pred = rec.PRED_SKIP if (dx + dy) % 32 == 0 else rec.PRED_AMVP
            leaves.append((x, y, 16, inter_word(16, pred, mv)))

        # Fill 8x8 blocks of a cut CTU that no 16x16 CU covers
        covered = {(x + 8 * i, y + 8 * j) for x, y, size, word in leaves for i in range(size // 8)
                   for j in range(size // 8)}
        for index in range(ipre.PU_COUNT):
            size, dx, dy = ipre.pu_offset(index)
            x, y = 64 * column + dx, 64 * row + dy
            if size == 8 and cand[index]["valid"] and (x, y) not in covered:
                leaves.append((x, y, 8, intra_word(8, [cand[index]["modes"][0]])))
        return {"words": words_of(leaves, 64 * column, 64 * row), "r_ctu": 0, "passes": (0, 0, 0),
                "md_passes": 0, "t_end": 0, "b_eff": 0}

    def test_sequence_with_refresh(self):
        width, height, bitdepth = 192, 72, 8
        reference = reference_planes(width, height, bitdepth, 60)
        frames = [moved_source(reference, 4 * k, k, 3, bitdepth, 61 + k) for k in range(3)]
        sequence = encoder.Sequence()
        results = []
        for number, frame in enumerate(frames):
            refresh = (number % 3, 1)
            results.append(sequence.encode(frame, width, height, bitdepth, 30, inter=True, refresh=refresh,
                                           decide=self.decide_from_motion))

        # The first P command runs as I, the others as P with constrained intra prediction
        starts = [rec.unpack(rec.PIC_START_LAYOUT, result["records"][0][1]) for result in results]
        self.assertEqual([(start["inter"], start["forced_intra"], start["constrained_intra"]) for start in starts],
                         [(0, 1, 0), (1, 0, 1), (1, 0, 1)])
        self.assertEqual([(start["refresh"], start["refresh_first"], start["refresh_width"]) for start in starts],
                         [(1, 0, 1), (1, 1, 1), (1, 2, 1)])
        self.assertEqual([start["since_intra"] for start in starts], [0, 1, 2])
        self.assertEqual([start["pic_index"] for start in starts], [0, 1, 2])

        # The refresh column is intra-only and flagged in P pictures only; columns left of it are clean
        flags = [[rec.unpack(rec.CTU_START_LAYOUT, data)["refresh"] for kind, data, last in result["records"]
                  if kind == rec.CTU_START] for result in results]
        self.assertEqual(flags, [[0] * 6, [0, 1, 0] * 2, [0, 0, 1] * 2])
        second = results[1]
        self.assertEqual([ctu["kind"] for ctu in second["ctus"]], ["clean", "intra", "open"] * 2)
        self.assertEqual([ctu["kind"] for ctu in results[2]["ctus"]], ["clean", "clean", "intra"] * 2)

        # Each P picture decodes from the previous reconstruction
        for previous, result in zip(results, results[1:]):
            decoder = PictureDecoder(width, height, bitdepth, 30, previous["recon"])
            decoder.decode(result["records"])
            self.assertTrue(decoder.constrained)
            for cidx in range(3):
                np.testing.assert_array_equal(decoder.recon[cidx], result["recon"][cidx])
            for address, side in enumerate(result["side"]):
                self.assertEqual(decoder.side_data(address), side)
            self.assertTrue(any(not cu["intra"] for cu in decoder.cus))

        # Stage figures of a searched full CTU
        stages = second["ctus"][0]["stages"]
        self.assertEqual((stages["search"], stages["refine"]), (max(1728, 1694), 64 + 578 * 4))
        self.assertEqual(second["ctus"][1]["stages"]["refine"], 0)

    def test_model_pipeline_p_pictures(self):
        # Mode decision of every stage, a refresh column moving across a picture with a cut CTU row
        width, height, bitdepth = 128, 72, 10
        reference = reference_planes(width, height, bitdepth, 90)
        frames = [moved_source(reference, 4 * k, 2 * k, 12, bitdepth, 91 + k) for k in range(3)]
        sequence = encoder.Sequence()
        results = []
        for number, frame in enumerate(frames):
            refresh = (number % 2, 1) if number else None
            results.append(sequence.encode(frame, width, height, bitdepth, 27, inter=True, refresh=refresh))
        codings = []
        for previous, result in zip(results, results[1:]):
            decoder = PictureDecoder(width, height, bitdepth, 27, previous["recon"])
            decoder.decode(result["records"])
            self.assertEqual(decoder.constrained, result["refresh"] is not None)
            for cidx in range(3):
                np.testing.assert_array_equal(decoder.recon[cidx], result["recon"][cidx])
            for address, side in enumerate(result["side"]):
                self.assertEqual(decoder.side_data(address), side)
            decided = [word for ctu in result["ctus"] for word in ctu["decision"]]
            self.assertTrue(any(rec.unpack(rec.DEC_LAYOUT, word)["pred"] == rec.PRED_SKIP for word in decided))
            codings += [cu.get("coding", "intra") for cu in decoder.cus]
        self.assertIn("skip", codings)
        self.assertIn("intra", codings)

    def test_motion_per_ctu_matches_picture_motion(self):
        width, height, bitdepth = 192, 72, 10
        reference = reference_planes(width, height, bitdepth, 70)
        src = moved_source(reference, -6, 3, 8, bitdepth, 71)
        ref = motion.Reference(*reference, bitdepth)
        qps = [22, 30, 14, 40, 22, 30]
        whole = motion.picture_motion(src, ref, qps, bitdepth, refresh=(2, 1))
        columns = 3
        for row in range(2):
            left = None
            for column in range(columns):
                entry = encoder.ctu_motion(src, ref, column, row, qps[row * columns + column], (2, 1), left)
                left = entry["imv"]
                expected = whole[row * columns + column]
                for key in ("kind", "coarse", "c2", "imv_words", "fmv_words"):
                    self.assertEqual(entry[key], expected[key], f"{key} of CTU ({column}, {row})")

    def test_forced_intra_after_abort_and_size_change(self):
        bitdepth = 8
        small = reference_planes(64, 64, bitdepth, 80)
        large = reference_planes(128, 64, bitdepth, 81)

        def intra_decide(column, row, qp, cand, motion, neighbors):
            return self.decide_from_motion(column, row, qp, cand, None, neighbors)

        sequence = encoder.Sequence()
        kinds = []
        for planes, width, abort in ((small, 64, False), (small, 64, False), (small, 64, True), (small, 64, False),
                                     (large, 128, False), (large, 128, False)):
            if abort:
                sequence.abort()
                kinds.append("aborted")
                continue
            result = sequence.encode(planes, width, 64, bitdepth, 26, inter=True, decide=intra_decide)
            start = rec.unpack(rec.PIC_START_LAYOUT, result["records"][0][1])
            kinds.append((start["pic_index"], start["inter"], start["forced_intra"], start["since_intra"]))
        self.assertEqual(kinds, [(0, 0, 1, 0), (1, 1, 0, 1), "aborted", (3, 0, 1, 0), (4, 0, 1, 0), (5, 1, 0, 1)])


if __name__ == "__main__":
    unittest.main()
