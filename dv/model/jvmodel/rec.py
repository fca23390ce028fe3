"""Reconstruction and syntax (jv_rec)."""

import numpy as np

from . import cost, intra, motion, mvpred, quant, transform

CTU_SIZE = 64
CTB_LOG2 = 6
MIN_CB_LOG2 = 3
MIN_TB_LOG2 = 2
MAX_TB_LOG2 = 5
MAX_DEPTH_INTRA = 2
MAX_DEPTH_INTER = 2
CHROMA_MODE_DM = 4

# Record types (tuser)
PIC_START = 0
CTU_START = 1
CQT = 2
CU = 3
TT = 4
RESIDUAL = 5
CG_LOW = 6
CG_HIGH = 7
CG_ZERO = 8
PIC_END = 9
TYPE_NAMES = ("PIC_START", "CTU_START", "CQT", "CU", "TT", "RESIDUAL", "CG_LOW", "CG_HIGH", "CG_ZERO",
              "PIC_END")

# Prediction codes of the decision word
PRED_SKIP = 0
PRED_MERGE = 1
PRED_AMVP = 2
PRED_INTRA = 3
PRED_INTRA_NXN = 4
INTRA_PREDS = (PRED_INTRA, PRED_INTRA_NXN)

# Block kinds of the picture state
KIND_NONE = 0
KIND_INTRA = 1
KIND_INTER = 2

# Scan indices
SCAN_DIAGONAL = 0
SCAN_HORIZONTAL = 1
SCAN_VERTICAL = 2


# Field layouts: name -> (low bit, width, signed)
def layout(*fields):
    table = {}
    for name, low, width, *rest in fields:
        table[name] = (low, width, bool(rest and rest[0]))
    return table


DEC_LAYOUT = layout(
    ("size", 0, 2), ("pred", 2, 3), ("tu_split", 5, 1), ("merge_idx", 6, 2),
    ("mv_x", 8, 16, True), ("mv_y", 24, 16, True),
    ("mode0", 40, 6), ("mode1", 46, 6), ("mode2", 52, 6), ("mode3", 58, 6))

PIC_START_LAYOUT = layout(
    ("width", 0, 12), ("height", 12, 12), ("ten_bit", 24, 1), ("inter", 25, 1), ("forced_intra", 26, 1),
    ("constrained_intra", 27, 1), ("pic_index", 28, 8), ("slice_qp", 36, 7, True), ("refresh", 43, 1),
    ("refresh_first", 44, 6), ("refresh_width", 50, 4), ("since_intra", 54, 8))

CTU_START_LAYOUT = layout(
    ("address", 0, 16), ("column", 16, 6), ("row", 22, 6), ("qp", 28, 7, True), ("qp_pred", 35, 7, True),
    ("refresh", 42, 1), ("last", 43, 1), ("pic_index", 44, 8))

CQT_LAYOUT = layout(("x", 0, 9), ("y", 9, 9), ("log2", 18, 3), ("split", 21, 1), ("coded", 22, 1))

CU_LAYOUT = layout(
    ("x", 0, 9), ("y", 9, 9), ("log2", 18, 3), ("skip", 21, 1), ("pred_mode", 22, 1), ("part_mode", 23, 1),
    ("merge_flag", 24, 1), ("merge_idx", 25, 2),
    ("prev_flag0", 27, 1), ("prev_flag1", 28, 1), ("prev_flag2", 29, 1), ("prev_flag3", 30, 1),
    ("mpm_idx0", 31, 2), ("mpm_idx1", 33, 2), ("mpm_idx2", 35, 2), ("mpm_idx3", 37, 2),
    ("rem0", 39, 5), ("rem1", 44, 5), ("rem2", 49, 5), ("rem3", 54, 5),
    ("chroma_mode", 59, 3), ("mvp_flag", 62, 1), ("mvd_x", 63, 16, True), ("mvd_y", 79, 16, True),
    ("rqt_root_cbf", 95, 1), ("qp", 96, 7, True),
    ("mode0", 103, 6), ("mode1", 109, 6), ("mode2", 115, 6), ("mode3", 121, 6))

TT_LAYOUT = layout(
    ("x", 0, 10), ("y", 10, 10), ("log2", 20, 3), ("depth", 23, 3), ("split", 26, 1), ("split_coded", 27, 1),
    ("cbf_cb", 28, 1), ("cbf_cb_coded", 29, 1), ("cbf_cr", 30, 1), ("cbf_cr_coded", 31, 1),
    ("cbf_luma", 32, 1), ("cbf_luma_coded", 33, 1), ("qp_delta_coded", 34, 1), ("qp_delta", 35, 7, True),
    ("leaf", 42, 1), ("chroma_parent", 43, 1))

RESIDUAL_LAYOUT = layout(
    ("cidx", 0, 2), ("log2", 2, 3), ("scan", 5, 2), ("last_x", 7, 5), ("last_y", 12, 5), ("groups", 17, 7))

CG_ZERO_LAYOUT = layout(("x", 0, 4), ("y", 4, 4))

PIC_END_LAYOUT = layout(("pic_index", 0, 8), ("abort", 8, 1), ("packets", 9, 16))

DONE_LAYOUT = layout(
    ("address", 0, 16), ("column", 16, 6), ("row", 22, 6), ("pic_index", 28, 8), ("last", 36, 1),
    ("abort", 37, 1), ("error", 38, 1))

LEVEL_W = 16


def pack(table, **values):
    """Pack named fields into a word. Unnamed fields are zero, and every value must fit its field."""
    word = 0
    for name, value in values.items():
        if name not in table:
            raise KeyError(f"no field {name}")
        low, width, signed = table[name]
        value = int(value)
        if signed:
            if not -(1 << (width - 1)) <= value < (1 << (width - 1)):
                raise ValueError(f"{name} = {value} does not fit {width} signed bits")
            value &= (1 << width) - 1
        elif not 0 <= value < (1 << width):
            raise ValueError(f"{name} = {value} does not fit {width} bits")
        word |= value << low
    return word


def unpack(table, word):
    word = int(word)
    fields = {}
    for name, (low, width, signed) in table.items():
        value = (word >> low) & ((1 << width) - 1)
        if signed and value >= 1 << (width - 1):
            value -= 1 << width
        fields[name] = value
    return fields


def pack_levels(levels):
    """Eight signed 16-bit levels, level i in bits 16i+15 to 16i."""
    word = 0
    for lane, level in enumerate(levels):
        level = int(level)
        if not -(1 << (LEVEL_W - 1)) <= level < (1 << (LEVEL_W - 1)):
            raise ValueError(f"level {level} does not fit 16 bits")
        word |= (level & 0xFFFF) << (LEVEL_W * lane)
    return word


def unpack_levels(word):
    out = []
    for lane in range(8):
        value = (int(word) >> (LEVEL_W * lane)) & 0xFFFF
        out.append(value - 0x10000 if value >= 0x8000 else value)
    return out


# Scans of clause 6.5
def diagonal_scan(size):
    """Up-right diagonal scan (6.5.3), a list of (x, y)."""
    order = []
    x = y = 0
    while len(order) < size * size:
        while y >= 0:
            if x < size and y < size:
                order.append((x, y))
            y -= 1
            x += 1
        y = x
        x = 0
    return order


def horizontal_scan(size):
    return [(x, y) for y in range(size) for x in range(size)]


def vertical_scan(size):
    return [(x, y) for x in range(size) for y in range(size)]


SCAN_BUILDERS = {SCAN_DIAGONAL: diagonal_scan, SCAN_HORIZONTAL: horizontal_scan, SCAN_VERTICAL: vertical_scan}
SCANS = {(index, size): builder(size) for index, builder in SCAN_BUILDERS.items() for size in (1, 2, 4, 8)}


def scan_index(cidx, log2_size, intra_cu, mode):
    """scanIdx of clause 7.4.9.11 for 4:2:0."""
    if not intra_cu:
        return SCAN_DIAGONAL
    if log2_size == 2 or (log2_size == 3 and cidx == 0):
        if 6 <= mode <= 14:
            return SCAN_VERTICAL
        if 22 <= mode <= 30:
            return SCAN_HORIZONTAL
    return SCAN_DIAGONAL


def residual_records(levels, cidx, log2_size, scan):
    """RESIDUAL and coefficient-group records of one block. levels[yC][xC], row first."""
    levels = np.asarray(levels, dtype=np.int64)
    groups = SCANS[(scan, (1 << log2_size) // 4)]
    positions = SCANS[(scan, 4)]

    # Find the last nonzero level in scan order
    last = None
    for group, (gx, gy) in enumerate(groups):
        for x, y in positions:
            if levels[4 * gy + y, 4 * gx + x] != 0:
                last = (group, 4 * gx + x, 4 * gy + y)
    if last is None:
        raise ValueError("a block with cbf 1 has no nonzero level")
    last_group, last_x, last_y = last

    records = [(RESIDUAL, pack(RESIDUAL_LAYOUT, cidx=cidx, log2=log2_size, scan=scan, last_x=last_x,
                               last_y=last_y, groups=last_group + 1))]
    for group in range(last_group, -1, -1):
        gx, gy = groups[group]
        block = levels[4 * gy:4 * gy + 4, 4 * gx:4 * gx + 4].reshape(16)
        if not block.any():
            records.append((CG_ZERO, pack(CG_ZERO_LAYOUT, x=gx, y=gy)))
        else:
            records.append((CG_LOW, pack_levels(block[:8])))
            records.append((CG_HIGH, pack_levels(block[8:])))
    return records


# QP of each CU
def qp_bd_offset(bitdepth):
    return 6 * (bitdepth - 8)


def cu_qp_delta(qp, qp_pred, bitdepth):
    """CuQpDeltaVal that takes a decoder from qPY_PRED to QP_n, modulo 52 + QpBdOffsetY."""
    offset = qp_bd_offset(bitdepth)
    modulus = 52 + offset
    half = 26 + offset // 2
    return ((qp - qp_pred + half) % modulus) - half


def decoded_qp(qp_pred, delta, bitdepth):
    """QpY of clause 8.6.1 from qPY_PRED and CuQpDeltaVal."""
    offset = qp_bd_offset(bitdepth)
    return ((qp_pred + delta + 52 + 2 * offset) % (52 + offset)) - offset


def mode_syntax(mode, candidates):
    """prev_intra_luma_pred_flag, mpm_idx and rem_intra_luma_pred_mode of a luma mode."""
    if mode in candidates:
        return 1, candidates.index(mode), 0
    return 0, 0, mode - sum(1 for candidate in candidates if candidate < mode)


def z_position(index, levels=3):
    x = y = 0
    for bit in range(levels):
        x |= ((index >> (2 * bit)) & 1) << bit
        y |= ((index >> (2 * bit + 1)) & 1) << bit
    return x, y


class PictureState:
    """Reconstruction and the decoded data that later CTUs and the side data read, on the 4x4 grid."""

    def __init__(self, width, height, bitdepth, constrained_intra=False, reference=None):
        if width % 8 or height % 8:
            raise ValueError(f"picture {width}x{height} is not a multiple of 8")
        self.width = width
        self.height = height
        self.bitdepth = bitdepth
        self.constrained_intra = bool(constrained_intra)
        self.reference = reference
        if reference is not None and (reference.width, reference.height, reference.bit_depth) != \
                (width, height, bitdepth):
            raise ValueError("the reference picture differs in size or bit depth")

        # Mark every sample as not yet decoded
        self.recon = [np.full((height, width), -1, dtype=np.int64),
                      np.full((height // 2, width // 2), -1, dtype=np.int64),
                      np.full((height // 2, width // 2), -1, dtype=np.int64)]
        rows, columns = height // 4, width // 4
        self.kind = np.zeros((rows, columns), dtype=np.int64)
        self.mode = np.zeros((rows, columns), dtype=np.int64)
        self.mv = np.zeros((rows, columns, 2), dtype=np.int64)
        self.tb = np.full((rows, columns), -1, dtype=np.int64)
        self.nonzero = np.zeros((rows, columns), dtype=np.int64)
        self.qp = np.zeros((rows, columns), dtype=np.int64)
        self.next_tb = 0

    def intra_mode(self, x, y):
        """IntraPredModeY at a luma position, None when the block is not intra."""
        if self.kind[y >> 2, x >> 2] != KIND_INTRA:
            return None
        return int(self.mode[y >> 2, x >> 2])

    def motion_at(self, x, y):
        """Neighbor content for motion vector prediction: mvpred.INTRA or the vector of an inter PU."""
        kind = self.kind[y >> 2, x >> 2]
        if kind == KIND_NONE:
            raise AssertionError(f"motion at ({x}, {y}) is used before its CU is decoded")
        if kind == KIND_INTRA:
            return mvpred.INTRA
        return (int(self.mv[y >> 2, x >> 2, 0]), int(self.mv[y >> 2, x >> 2, 1]))

    def new_tb(self):
        self.next_tb += 1
        return self.next_tb

    def mark(self, array, x, y, size, value):
        array[y >> 2:(y + size) >> 2, x >> 2:(x + size) >> 2] = value


class LeafCu:
    """A leaf CU of the decision record."""

    def __init__(self, x, y, word):
        fields = unpack(DEC_LAYOUT, word)
        self.x = x
        self.y = y
        self.word = int(word)
        self.log2 = fields["size"] + MIN_CB_LOG2
        self.size = 1 << self.log2
        self.pred = fields["pred"]
        self.tu_split = fields["tu_split"]
        self.merge_idx = fields["merge_idx"]
        self.mv = (fields["mv_x"], fields["mv_y"])
        self.modes = [fields[f"mode{k}"] for k in range(4)]
        self.intra = self.pred in INTRA_PREDS
        self.nxn = self.pred == PRED_INTRA_NXN
        if self.pred > PRED_INTRA_NXN:
            raise ValueError(f"decision word {word:#x} has prediction code {self.pred}")
        if self.nxn and self.size != 8:
            raise ValueError(f"NxN CU of size {self.size} at ({x}, {y})")
        if self.intra and any(mode >= intra.NUM_MODES for mode in self.modes):
            raise ValueError(f"decision word {word:#x} has an intra mode above 34")
        if not self.intra and not motion.allowed(x, self.size, *self.mv):
            raise ValueError(f"vector {self.mv} of the CU at ({x}, {y}) is outside the search range")

    def pu_mode(self, x, y):
        """IntraPredModeY of the PU that holds luma position (x, y)."""
        if not self.nxn:
            return self.modes[0]
        return self.modes[((y - self.y) >> 2) * 2 + ((x - self.x) >> 2)]


def leaf_cus(words, x0, y0, width, height):
    """Leaf CUs of a CTU from its 64 decision words, in z-order, keyed by position."""
    if len(words) != 64:
        raise ValueError(f"expected 64 decision words, got {len(words)}")
    cus = {}
    for block, word in enumerate(words):
        bx, by = z_position(block)
        x, y = x0 + 8 * bx, y0 + 8 * by
        if x >= width or y >= height:
            if word != 0:
                raise ValueError(f"decision word {word:#x} of block {block} outside the picture")
            continue
        log2 = (int(word) & 3) + MIN_CB_LOG2
        size = 1 << log2
        cx = x0 + ((x - x0) >> log2 << log2)
        cy = y0 + ((y - y0) >> log2 << log2)
        if (cx, cy) not in cus:
            cu = LeafCu(cx, cy, word)
            if cx + size > width or cy + size > height:
                raise ValueError(f"the {size}x{size} CU at ({cx}, {cy}) is not inside the picture")
            cus[(cx, cy)] = cu
        elif cus[(cx, cy)].word != int(word):
            raise ValueError(f"block {block} holds {word:#x}, its CU holds {cus[(cx, cy)].word:#x}")
    return cus


class TransformNode:
    """A node of the transform tree of one CU."""

    def __init__(self, x, y, log2, depth, blk_idx, base):
        self.x = x
        self.y = y
        self.log2 = log2
        self.depth = depth
        self.blk_idx = blk_idx
        self.base = base
        self.children = []
        self.split_coded = False
        self.cbf = {0: 0, 1: 0, 2: 0}
        self.blocks = {}

    def walk(self):
        yield self
        for child in self.children:
            yield from child.walk()

    def leaves(self):
        if not self.children:
            yield self
        for child in self.children:
            yield from child.leaves()


def transform_tree(cu):
    """Transform tree of a CU for its decided TU configuration (clause 7.3.8.8 structure)."""
    if cu.nxn:
        leaf_log2 = MIN_TB_LOG2
        intra_split = 1
    else:
        leaf_log2 = min(cu.log2, MAX_TB_LOG2) - cu.tu_split
        intra_split = 0
    max_depth = (MAX_DEPTH_INTRA + intra_split) if cu.intra else MAX_DEPTH_INTER

    def build(x, y, log2, depth, blk_idx, base):
        node = TransformNode(x, y, log2, depth, blk_idx, base)
        node.split_coded = (log2 <= MAX_TB_LOG2 and log2 > MIN_TB_LOG2 and depth < max_depth
                            and not (intra_split and depth == 0))
        if log2 > leaf_log2:
            if not node.split_coded and not (log2 > MAX_TB_LOG2 or (intra_split and depth == 0)):
                raise ValueError(f"TU configuration of the CU at ({cu.x}, {cu.y}) cannot be coded")
            half = 1 << (log2 - 1)
            node.children = [build(x + half * (k & 1), y + half * (k >> 1), log2 - 1, depth + 1, k, (x, y))
                             for k in range(4)]
        elif log2 > MAX_TB_LOG2 or (intra_split and depth == 0):
            raise ValueError(f"TU configuration of the CU at ({cu.x}, {cu.y}) needs a split")
        return node

    return build(cu.x, cu.y, cu.log2, 0, 0, (cu.x, cu.y))


class CtuContext:
    """Inputs of one CTU."""

    def __init__(self, state, src, ctu_x, ctu_y, qp, qp_pred):
        self.state = state
        self.src = [np.asarray(plane, dtype=np.int64) for plane in src]
        self.x0 = CTU_SIZE * ctu_x
        self.y0 = CTU_SIZE * ctu_y
        self.qp = qp
        self.qp_pred = qp_pred
        self.residual_seen = False
        self.delta_coded = False
        self.records = []
        self.tus = []

    def emit(self, kind, data):
        self.records.append((kind, data))


# Prediction and reconstruction of one block
def block_availability(state, cidx, x, y):
    """Availability of the neighbor samples of a block at (x, y) in plane cidx (clause 8.4.4.2.1)."""
    scale = 0 if cidx == 0 else 1
    current_x, current_y = x << scale, y << scale

    def available(xn, yn):
        luma_x, luma_y = xn << scale, yn << scale
        if not intra.zscan_available(current_x, current_y, luma_x, luma_y, state.width, state.height):
            return False
        if state.constrained_intra and state.kind[luma_y >> 2, luma_x >> 2] != KIND_INTRA:
            return False
        return True

    return available


def held_sample(state, cidx, x0, y0):
    plane = state.recon[cidx]

    # Fail on a neighbor that a decoder would not hold yet
    def get(x, y):
        value = int(plane[y, x])
        if value < 0:
            raise AssertionError(f"plane {cidx} sample ({x}, {y}) is used by the block at ({x0}, {y0}) "
                                 "before it is reconstructed")
        return value

    return get


def intra_prediction(state, cidx, x, y, size, mode):
    left, top, corner = intra.reference_samples(held_sample(state, cidx, x, y),
                                                block_availability(state, cidx, x, y), x, y, size,
                                                state.bitdepth)
    left, top, corner = intra.filter_reference(left, top, corner, size, mode, cidx)
    return intra.predict(left, top, corner, size, mode, cidx, state.bitdepth)


def reconstruct_block(ctx, cidx, x, y, size, prediction, intra_cu, mode):
    """Residual, transform, quantization and reconstruction of one block at plane position (x, y)."""
    state = ctx.state
    bitdepth = state.bitdepth
    source = ctx.src[cidx][y:y + size, x:x + size]
    dst = cidx == 0 and size == 4 and intra_cu
    coeff = transform.forward(source - prediction, bitdepth, dst)
    levels = quant.quantize(coeff, ctx.qp, cidx != 0, bitdepth, intra_cu)
    if levels.any():
        dequant = quant.dequantize(levels, ctx.qp, cidx != 0, bitdepth)
        residual = transform.inverse(dequant, bitdepth, dst)
    else:
        residual = np.zeros((size, size), dtype=np.int64)
    recon = np.clip(prediction + residual, 0, (1 << bitdepth) - 1)
    state.recon[cidx][y:y + size, x:x + size] = recon
    block = {"cidx": cidx, "x": x, "y": y, "size": size, "mode": mode, "dst": dst, "pred": prediction,
             "levels": levels, "recon": recon, "nonzero": int(levels.any())}
    ctx.tus.append(block)
    return block


def code_leaf_blocks(ctx, cu, node, prediction=None):
    """Predict and reconstruct the blocks of one transform unit, luma then Cb then Cr.

    prediction holds the motion-compensated (luma, Cb, Cr) of the whole CU for an inter CU.
    """
    state = ctx.state

    # Luma block
    size = 1 << node.log2
    if cu.intra:
        mode = cu.pu_mode(node.x, node.y)
        luma = intra_prediction(state, 0, node.x, node.y, size, mode)
    else:
        mode = None
        luma = crop(prediction[0], node.x - cu.x, node.y - cu.y, size)
    node.blocks[0] = reconstruct_block(ctx, 0, node.x, node.y, size, luma, cu.intra, mode)
    tb = state.new_tb()
    state.mark(state.tb, node.x, node.y, size, tb)
    state.mark(state.nonzero, node.x, node.y, size, node.blocks[0]["nonzero"])

    # Chroma blocks, at the parent 8x8 for 4x4 luma
    if node.log2 > MIN_TB_LOG2:
        chroma = (node.x // 2, node.y // 2, size // 2)
    elif node.blk_idx == 3:
        chroma = (node.base[0] // 2, node.base[1] // 2, 4)
    else:
        return
    chroma_mode = cu.modes[0] if cu.intra else None
    for cidx in (1, 2):
        if cu.intra:
            block = intra_prediction(state, cidx, *chroma, chroma_mode)
        else:
            block = crop(prediction[cidx], chroma[0] - cu.x // 2, chroma[1] - cu.y // 2, chroma[2])
        node.blocks[cidx] = reconstruct_block(ctx, cidx, *chroma, block, cu.intra, chroma_mode)


def crop(plane, x, y, size):
    return plane[y:y + size, x:x + size]


def settle_chroma_flags(node):
    """cbf_cb and cbf_cr of every node: 1 when a block in the subtree has a nonzero level."""
    for cidx in (1, 2):
        if cidx in node.blocks:
            node.cbf[cidx] = node.blocks[cidx]["nonzero"]
    for child in node.children:
        settle_chroma_flags(child)
        for cidx in (1, 2):
            node.cbf[cidx] |= child.cbf[cidx]
    if 0 in node.blocks:
        node.cbf[0] = node.blocks[0]["nonzero"]


def transform_tree_records(ctx, cu, root):
    """TT, RESIDUAL and coefficient-group records of a CU in parse order."""
    bitdepth = ctx.state.bitdepth

    def visit(node, parent):
        chroma_coded = node.log2 > MIN_TB_LOG2
        coded = {}
        value = {}
        for cidx in (1, 2):
            if chroma_coded:
                coded[cidx] = node.depth == 0 or parent.cbf[cidx] == 1
                value[cidx] = node.cbf[cidx] if coded[cidx] else 0
            else:
                # A 4x4 luma node inherits the flags of its 8x8 parent (clause 7.4.9.8)
                coded[cidx] = False
                value[cidx] = parent.cbf[cidx]
            if not coded[cidx] and chroma_coded and node.cbf[cidx]:
                raise AssertionError("a chroma flag that is inferred 0 covers a nonzero level")
        fields = {
            "x": node.x >> 2, "y": node.y >> 2, "log2": node.log2, "depth": node.depth,
            "split": int(bool(node.children)), "split_coded": int(node.split_coded),
            "cbf_cb": value[1], "cbf_cb_coded": int(coded[1]), "cbf_cr": value[2], "cbf_cr_coded": int(coded[2]),
        }
        residual = []
        if not node.children:
            fields["leaf"] = 1
            luma_coded = cu.intra or node.depth != 0 or value[1] or value[2]
            fields["cbf_luma"] = node.cbf[0]
            fields["cbf_luma_coded"] = int(luma_coded)
            if not luma_coded and not node.cbf[0]:
                raise AssertionError("cbf_luma is inferred 1 for a luma block without levels")
            fields["chroma_parent"] = int(node.log2 == MIN_TB_LOG2 and node.blk_idx == 3)

            # Mark cu_qp_delta in the first unit of the CTU with a cbf
            if (node.cbf[0] or value[1] or value[2]) and not ctx.delta_coded:
                ctx.delta_coded = True
                fields["qp_delta_coded"] = 1
                fields["qp_delta"] = cu_qp_delta(ctx.qp, ctx.qp_pred, bitdepth)

            # Add the residual of every coded block
            for cidx in (0, 1, 2):
                block = node.blocks.get(cidx)
                if block is None or not block["nonzero"]:
                    continue
                log2 = block["size"].bit_length() - 1
                scan = scan_index(cidx, log2, cu.intra, block["mode"])
                residual += residual_records(block["levels"], cidx, log2, scan)
        ctx.emit(TT, pack(TT_LAYOUT, **fields))
        for kind, data in residual:
            ctx.emit(kind, data)
        for child in node.children:
            visit(child, node)

    visit(root, root)


# Coding units
def intra_mode_coding(ctx, cu):
    """Exact MPM coding of every PU (clause 8.4.2) from the decoded neighbor modes."""
    state = ctx.state
    state.mark(state.kind, cu.x, cu.y, cu.size, KIND_INTRA)
    state.mark(state.mv, cu.x, cu.y, cu.size, 0)
    pus = 4 if cu.nxn else 1
    pu_size = 4 if cu.nxn else cu.size
    coding = []
    for k in range(pus):
        x = cu.x + pu_size * (k & 1)
        y = cu.y + pu_size * (k >> 1)
        left = None
        if intra.zscan_available(x, y, x - 1, y, state.width, state.height):
            left = state.intra_mode(x - 1, y)

        # Take DC for an above neighbor in the CTB row above
        above = None
        if y - 1 >= ((y >> CTB_LOG2) << CTB_LOG2) and \
                intra.zscan_available(x, y, x, y - 1, state.width, state.height):
            above = state.intra_mode(x, y - 1)
        candidates = intra.mpm_list(left, above)
        mode = cu.modes[k]
        coding.append(mode_syntax(mode, candidates) + (candidates,))
        state.mark(state.mode, x, y, pu_size, mode)
    return coding


def cu_qp(ctx, cu, has_residual):
    """QpY of a CU: the first CU with a coded residual switches the CTU to QP_n."""
    if has_residual:
        ctx.residual_seen = True
    qp_y = ctx.qp if ctx.residual_seen else ctx.qp_pred
    ctx.state.mark(ctx.state.qp, cu.x, cu.y, cu.size, qp_y)
    return qp_y


def coded_residual(root):
    return any(node.cbf[cidx] for node in root.walk() for cidx in (0, 1, 2))


def code_cu(ctx, cu):
    """Reconstruct one leaf CU and emit its CU and transform-tree records."""
    if not cu.intra:
        return code_inter_cu(ctx, cu)

    coding = intra_mode_coding(ctx, cu)
    root = transform_tree(cu)
    for leaf in root.leaves():
        code_leaf_blocks(ctx, cu, leaf)
    settle_chroma_flags(root)
    has_residual = coded_residual(root)
    qp_y = cu_qp(ctx, cu, has_residual)

    fields = {"x": cu.x >> 3, "y": cu.y >> 3, "log2": cu.log2, "pred_mode": 1, "part_mode": int(cu.nxn),
              "chroma_mode": CHROMA_MODE_DM, "qp": qp_y}
    for k, (flag, mpm_idx, rem, _) in enumerate(coding):
        fields[f"prev_flag{k}"] = flag
        fields[f"mpm_idx{k}"] = mpm_idx
        fields[f"rem{k}"] = rem
        fields[f"mode{k}"] = cu.modes[k]
    ctx.emit(CU, pack(CU_LAYOUT, **fields))
    transform_tree_records(ctx, cu, root)
    return {"x": cu.x, "y": cu.y, "size": cu.size, "pred": cu.pred, "modes": list(cu.modes), "qp": qp_y,
            "tu_split": cu.tu_split, "residual": has_residual, "mpm": [entry[3] for entry in coding]}


def motion_prediction(state, cu):
    """Luma, Cb and Cr prediction of a PART_2Nx2N inter CU from the reference (clause 8.5.3.3)."""
    mvx, mvy = cu.mv
    luma = motion.luma_pred(state.reference, cu.x, cu.y, cu.size, cu.size, mvx, mvy, state.bitdepth)
    half = cu.size // 2
    cb, cr = motion.chroma_pred(state.reference, cu.x // 2, cu.y // 2, half, half, mvx, mvy, state.bitdepth)
    return luma, cb, cr


def predictor_choice(amvp, mv):
    """mvp_l0_flag of the predictor with the lower R_mv(v - mvp), ties to 0, and MvdL0."""
    bits = [cost.r_mv(mv[0] - mvp[0], mv[1] - mvp[1]) for mvp in amvp]
    flag = 1 if bits[1] < bits[0] else 0
    return flag, (mv[0] - amvp[flag][0], mv[1] - amvp[flag][1])


def code_inter_cu(ctx, cu):
    """Reconstruct one inter CU, choose how it is coded and emit its CU and transform-tree records."""
    state = ctx.state
    if state.reference is None:
        raise ValueError(f"inter CU at ({cu.x}, {cu.y}) in a picture without a reference")

    # Derive the exact lists from the decoded neighbors
    picture = mvpred.Picture(state.width, state.height, state.motion_at)
    merge = mvpred.merge_vectors(picture, cu.x, cu.y, cu.size, cu.size)
    amvp = mvpred.amvp_vectors(picture, cu.x, cu.y, cu.size, cu.size)
    merge_idx = merge.index(cu.mv) if cu.mv in merge else None

    # Predict and code the residual, except for a skip decision
    prediction = motion_prediction(state, cu)
    root = None
    has_residual = False
    if cu.pred != PRED_SKIP:
        root = transform_tree(cu)
        for leaf in root.leaves():
            code_leaf_blocks(ctx, cu, leaf, prediction)
        settle_chroma_flags(root)
        has_residual = coded_residual(root)

    # Treat a CU without residual as one transform block that holds the prediction
    if not has_residual:
        half = cu.size // 2
        for cidx, (x, y, size) in enumerate(((cu.x, cu.y, cu.size), (cu.x // 2, cu.y // 2, half),
                                             (cu.x // 2, cu.y // 2, half))):
            state.recon[cidx][y:y + size, x:x + size] = prediction[cidx]
        state.mark(state.tb, cu.x, cu.y, cu.size, state.new_tb())
        state.mark(state.nonzero, cu.x, cu.y, cu.size, 0)
    state.mark(state.kind, cu.x, cu.y, cu.size, KIND_INTER)
    state.mark(state.mode, cu.x, cu.y, cu.size, 0)
    state.mark(state.mv, cu.x, cu.y, cu.size, cu.mv)
    qp_y = cu_qp(ctx, cu, has_residual)

    # Choose skip, merge or AMVP
    fields = {"x": cu.x >> 3, "y": cu.y >> 3, "log2": cu.log2, "qp": qp_y}
    mvp_flag, mvd = 0, (0, 0)
    if merge_idx is not None and cu.pred in (PRED_SKIP, PRED_MERGE) and not has_residual:
        coded = PRED_SKIP
        fields.update(skip=1, merge_flag=1, merge_idx=merge_idx)
    elif merge_idx is not None and cu.pred == PRED_MERGE:
        coded = PRED_MERGE
        fields.update(merge_flag=1, merge_idx=merge_idx, rqt_root_cbf=1)
    else:
        coded = PRED_AMVP
        mvp_flag, mvd = predictor_choice(amvp, cu.mv)
        fields.update(mvp_flag=mvp_flag, mvd_x=mvd[0], mvd_y=mvd[1], rqt_root_cbf=int(has_residual))
    ctx.emit(CU, pack(CU_LAYOUT, **fields))
    if has_residual:
        transform_tree_records(ctx, cu, root)
    return {"x": cu.x, "y": cu.y, "size": cu.size, "pred": cu.pred, "modes": list(cu.modes), "qp": qp_y,
            "tu_split": cu.tu_split, "residual": has_residual, "mpm": [], "coded": coded, "mv": cu.mv,
            "merge_list": merge, "amvp_list": amvp, "merge_idx": merge_idx if coded != PRED_AMVP else None,
            "mvp_flag": mvp_flag, "mvd": mvd, "prediction": prediction}


def code_quadtree(ctx, cus, x, y, log2, coded_cus):
    state = ctx.state
    size = 1 << log2
    inside = x + size <= state.width and y + size <= state.height
    cu = cus.get((x, y))
    if inside and log2 > MIN_CB_LOG2:
        coded = 1
        split = int(cu is None or cu.size < size)
    else:
        coded = 0
        split = int(log2 > MIN_CB_LOG2)
    if not split and (cu is None or cu.size != size):
        raise ValueError(f"no {size}x{size} CU at ({x}, {y}) where the quadtree ends")
    ctx.emit(CQT, pack(CQT_LAYOUT, x=x >> 3, y=y >> 3, log2=log2, split=split, coded=coded))
    if split:
        half = size // 2
        for k in range(4):
            cx, cy = x + half * (k & 1), y + half * (k >> 1)
            if cx < state.width and cy < state.height:
                code_quadtree(ctx, cus, cx, cy, log2 - 1, coded_cus)
    else:
        coded_cus.append(code_cu(ctx, cu))


# Side data
def boundary_strength(state, p, q):
    """Strength of one 4-sample segment between luma positions p and q (clause 8.7.2.4)."""
    (px, py), (qx, qy) = p, q
    p_block = (py >> 2, px >> 2)
    q_block = (qy >> 2, qx >> 2)
    if state.tb[p_block] == state.tb[q_block]:
        return 0
    if state.kind[p_block] == KIND_INTRA or state.kind[q_block] == KIND_INTRA:
        return 2
    if state.nonzero[p_block] or state.nonzero[q_block]:
        return 1
    if np.any(np.abs(state.mv[p_block] - state.mv[q_block]) >= 4):
        return 1
    return 0


def side_data(state, x0, y0):
    """The CTU's 128 side-data bytes."""
    data = bytearray(128)
    for b in range(64):
        bx, by = b % 8, b // 8
        x, y = x0 + 8 * bx, y0 + 8 * by
        if x >= state.width or y >= state.height:
            continue
        data[b] = int(state.qp[y >> 2, x >> 2]) & 0xFF
        left = 0
        top = 0
        if x > 0:
            for segment in range(2):
                yy = y + 4 * segment
                left |= boundary_strength(state, (x - 1, yy), (x, yy)) << (2 * segment)
        if y > 0:
            for segment in range(2):
                xx = x + 4 * segment
                top |= boundary_strength(state, (xx, y - 1), (xx, y)) << (2 * segment)
        data[64 + b // 2] |= left << (4 * (b % 2))
        data[96 + b // 2] |= top << (4 * (b % 2))
    return bytes(data)


def rec_ctu(state, src, ctu_x, ctu_y, words, qp, qp_pred, pic_index, refresh=False):
    """RECON of one CTU.

    state is the PictureState of the picture, which holds the reconstruction of the earlier CTUs and
    receives this one, and for a P picture the reference. src is the source (luma, Cb, Cr) as arrays [y][x].
    words are the 64 decision words of the CTU in z-order. qp is QP_n, qp_pred the QpY of the previous CU in
    decoding order (the slice QP for the first CTU). refresh flags a CTU of the refresh column.

    Returns a dict with records (the CTU packet as (tuser, tdata, tlast) tuples), side (128 bytes), done
    (the done record without the error flag), qp_last (qPY_PRED of the next CTU), cus (leaf CU summaries in
    decoding order) and tus (every reconstructed block with its prediction, levels and reconstruction). The
    summary of an inter CU adds coded (the prediction code it is coded with), mv, merge_list, amvp_list,
    merge_idx, mvp_flag, mvd and prediction (its luma, Cb and Cr prediction).
    """
    columns = (state.width + CTU_SIZE - 1) // CTU_SIZE
    rows = (state.height + CTU_SIZE - 1) // CTU_SIZE
    address = ctu_y * columns + ctu_x
    last = address == columns * rows - 1
    ctx = CtuContext(state, src, ctu_x, ctu_y, qp, qp_pred)
    low, high = quant.qp_range(state.bitdepth)
    if not low <= qp <= high or not low <= qp_pred <= high:
        raise ValueError(f"QP {qp} or predicted QP {qp_pred} outside {low}..{high}")

    ctx.emit(CTU_START, pack(CTU_START_LAYOUT, address=address, column=ctu_x, row=ctu_y, qp=qp, qp_pred=qp_pred,
                             refresh=int(refresh), last=int(last), pic_index=pic_index))
    cus = leaf_cus(words, ctx.x0, ctx.y0, state.width, state.height)
    coded_cus = []
    code_quadtree(ctx, cus, ctx.x0, ctx.y0, CTB_LOG2, coded_cus)
    if len(coded_cus) != len(cus):
        raise ValueError("the decision words hold CUs that the quadtree does not reach")

    records = [(kind, data, 0) for kind, data in ctx.records]
    records[-1] = records[-1][:2] + (1,)
    done = pack(DONE_LAYOUT, address=address, column=ctu_x, row=ctu_y, pic_index=pic_index, last=int(last))
    return {
        "address": address,
        "records": records,
        "side": side_data(state, ctx.x0, ctx.y0),
        "done": done,
        "qp_last": qp if ctx.residual_seen else qp_pred,
        "cus": coded_cus,
        "tus": ctx.tus,
    }


# Picture records
def pic_start_record(width, height, bitdepth, pic_index, slice_qp, inter=False, forced_intra=False,
                     constrained_intra=False, refresh=False, refresh_first=0, refresh_width=0, since_intra=0):
    data = pack(PIC_START_LAYOUT, width=width, height=height, ten_bit=int(bitdepth == 10), inter=int(inter),
                forced_intra=int(forced_intra), constrained_intra=int(constrained_intra), pic_index=pic_index,
                slice_qp=slice_qp, refresh=int(refresh), refresh_first=refresh_first,
                refresh_width=refresh_width, since_intra=min(since_intra, 255))
    return (PIC_START, data, 1)


def pic_end_record(pic_index, packets, abort=False):
    return (PIC_END, pack(PIC_END_LAYOUT, pic_index=pic_index, abort=int(abort), packets=packets), 1)


def describe(record):
    """One line of text for a record, with its fields."""
    kind, data, last = record
    tables = {PIC_START: PIC_START_LAYOUT, CTU_START: CTU_START_LAYOUT, CQT: CQT_LAYOUT, CU: CU_LAYOUT,
              TT: TT_LAYOUT, RESIDUAL: RESIDUAL_LAYOUT, CG_ZERO: CG_ZERO_LAYOUT, PIC_END: PIC_END_LAYOUT}
    name = TYPE_NAMES[kind] if kind < len(TYPE_NAMES) else f"TYPE{kind}"
    if kind in (CG_LOW, CG_HIGH):
        text = " ".join(str(level) for level in unpack_levels(data))
    elif kind in tables:
        text = " ".join(f"{key}={value}" for key, value in unpack(tables[kind], data).items() if value)
    else:
        text = f"{data:032x}"
    return f"{name}{' last' if last else ''} {text}"
