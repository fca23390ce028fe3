"""Motion search (jv_refc, jv_ime, jv_fme)."""

import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

from . import cost
from .ipre import PU_COUNT, PU_BASE, pu_offset
from .tables import LAMBDA_SATD

CTU_SIZE = 64

# Reference window
WIN_LUMA_ROWS = 166
WIN_CHROMA_ROWS = 82
WIN_DEC_ROWS = 40
WIN_LUMA_TOP = 51
WIN_CHROMA_TOP = 25
WIN_DEC_TOP = 12
WIN_READ_COLUMNS = 3
WIN_DEC_READ_COLUMNS = 5
WIN_LUMA_WORDS = 83
WIN_CHROMA_WORDS = 41
WIN_LANE_SAMPLES = 72
WIN_LANE_X_MIN = -192
WIN_LANE_X_MAX = 255 - WIN_LANE_SAMPLES + 1
BEAT_BYTES = 32

# Search range in quarter samples, and the box the refinement centers are moved into (full samples)
RANGE_X = 512
RANGE_Y = 192
CENTER_X = 120
CENTER_Y = 40
REFINE_REACH = 8
COARSE_X = 32
COARSE_Y = 12

# Result words
IMV_W = 39
IMV_FIELDS = {"valid": (0, 1), "x": (1, 9), "y": (10, 7), "sad": (17, 22)}
IMV_CTU = 85
IMV_WORDS = 86
FMV_W = 49
FMV_FIELDS = {"valid": (0, 1), "x": (1, 11), "y": (12, 9), "satd": (21, 28)}

# Visiting order of the fractional steps
NEIGHBOR_ORDER = ((-1, -1), (0, -1), (1, -1), (-1, 0), (1, 0), (-1, 1), (0, 1), (1, 1))

# Interpolation filters of H.265 clauses 8.5.3.3.3.2 and 8.5.3.3.3.3
LUMA_TAPS = (
    (0, 0, 0, 64, 0, 0, 0, 0),
    (-1, 4, -10, 58, 17, -5, 1, 0),
    (-1, 4, -11, 40, 40, -11, 4, -1),
    (0, 1, -5, 17, 58, -10, 4, -1),
)
CHROMA_TAPS = (
    (0, 64, 0, 0),
    (-2, 58, 10, -2),
    (-4, 54, 16, -2),
    (-6, 46, 28, -4),
    (-4, 36, 36, -4),
    (-4, 28, 46, -6),
    (-2, 16, 54, -4),
    (-2, 10, 58, -2),
)


class Reference:
    """The reference picture, padded by repeating its edge samples in every direction."""

    def __init__(self, luma, cb, cr, bit_depth):
        self.luma = np.asarray(luma, dtype=np.int64)
        self.cb = np.asarray(cb, dtype=np.int64)
        self.cr = np.asarray(cr, dtype=np.int64)
        self.bit_depth = bit_depth
        self.height, self.width = self.luma.shape
        if self.width % 8 or self.height % 8:
            raise ValueError(f"reference size {self.width}x{self.height} is not a multiple of 8")
        if self.cb.shape != (self.height // 2, self.width // 2) or self.cr.shape != self.cb.shape:
            raise ValueError("reference chroma planes do not match the luma size")

        # Decimate with one 4x4 block of padding on every side, enough for any position outside
        padded = np.pad(self.luma, 4, mode="edge")
        rows, columns = padded.shape[0] // 4, padded.shape[1] // 4
        sums = padded.reshape(rows, 4, columns, 4).sum(axis=(1, 3))
        self.dec_padded = (sums + 8) >> 4

    @staticmethod
    def _region(plane, top, left, rows, columns):
        ys = np.clip(np.arange(top, top + rows), 0, plane.shape[0] - 1)
        xs = np.clip(np.arange(left, left + columns), 0, plane.shape[1] - 1)
        return plane[np.ix_(ys, xs)]

    def luma_region(self, top, left, rows, columns):
        return self._region(self.luma, top, left, rows, columns)

    def chroma_region(self, top, left, rows, columns):
        """Cb and Cr of a region in chroma samples."""
        return (self._region(self.cb, top, left, rows, columns),
                self._region(self.cr, top, left, rows, columns))

    def dec_region(self, top, left, rows, columns):
        """Decimated samples dec[j][i] for j from top and i from left, at any position."""
        return self._region(self.dec_padded, top + 1, left + 1, rows, columns)


def decimate(luma):
    """Rounded mean of every 4x4 block of a luma array whose sides are multiples of 4."""
    block = np.asarray(luma, dtype=np.int64)
    rows, columns = block.shape[0] // 4, block.shape[1] // 4
    return (block.reshape(rows, 4, columns, 4).sum(axis=(1, 3)) + 8) >> 4


def source_luma(src):
    if isinstance(src, (tuple, list)):
        return np.asarray(src[0], dtype=np.int64)
    return np.asarray(src, dtype=np.int64)


def ctu_geometry(ref, r, n):
    x0, y0 = CTU_SIZE * n, CTU_SIZE * r
    if not (0 <= x0 < ref.width and 0 <= y0 < ref.height):
        raise ValueError(f"CTU ({r}, {n}) is outside the {ref.width}x{ref.height} picture")
    return x0, y0, min(CTU_SIZE, ref.width - x0), min(CTU_SIZE, ref.height - y0)


# Window contents
def window_slot(ref, r, c):
    """Luma (166x64), interleaved CbCr (82x64) and decimated luma (40x16) of the slot of column c, row r."""
    y0 = CTU_SIZE * r
    luma = ref.luma_region(y0 - WIN_LUMA_TOP, CTU_SIZE * c, WIN_LUMA_ROWS, CTU_SIZE)
    cb, cr = ref.chroma_region(y0 // 2 - WIN_CHROMA_TOP, CTU_SIZE // 2 * c, WIN_CHROMA_ROWS, CTU_SIZE // 2)
    chroma = np.empty((WIN_CHROMA_ROWS, CTU_SIZE), dtype=np.int64)
    chroma[:, 0::2] = cb
    chroma[:, 1::2] = cr
    dec = ref.dec_region(16 * r - WIN_DEC_TOP, 16 * c, WIN_DEC_ROWS, 16)
    return luma, chroma, dec


def window_read(ref, r, port, plane, col, row):
    """Samples returned by a read of window port 0 to 3 for CTU row r: 80 decimated, or 192 luma or CbCr."""
    y0 = CTU_SIZE * r
    if port == 0:
        if not 0 <= row < WIN_DEC_ROWS:
            raise ValueError(f"decimated window row {row} out of range")
        line = ref.dec_region(16 * r - WIN_DEC_TOP + row, 16 * (col - 2), 1, 16 * WIN_DEC_READ_COLUMNS)
        return [int(value) for value in line[0]]
    if plane == 0:
        if not 0 <= row < WIN_LUMA_ROWS:
            raise ValueError(f"luma window row {row} out of range")
        line = ref.luma_region(y0 - WIN_LUMA_TOP + row, CTU_SIZE * (col - 1), 1, CTU_SIZE * WIN_READ_COLUMNS)
        return [int(value) for value in line[0]]
    if not 0 <= row < WIN_CHROMA_ROWS:
        raise ValueError(f"chroma window row {row} out of range")
    cb, cr = ref.chroma_region(y0 // 2 - WIN_CHROMA_TOP + row, CTU_SIZE // 2 * (col - 1), 1,
                               CTU_SIZE // 2 * WIN_READ_COLUMNS)
    samples = np.empty(CTU_SIZE * WIN_READ_COLUMNS, dtype=np.int64)
    samples[0::2] = cb[0]
    samples[1::2] = cr[0]
    return [int(value) for value in samples]


def window_word_read(ref, r, plane, col, word):
    """A word read of port 1 or 3: rows 2 * word and 2 * word + 1 of three columns, 384 samples."""
    if not 0 <= word < (WIN_CHROMA_WORDS if plane else WIN_LUMA_WORDS):
        raise ValueError(f"window word {word} out of range")
    return (window_read(ref, r, 1, plane, col, 2 * word) +
            window_read(ref, r, 1, plane, col, 2 * word + 1))


def window_lane_read(ref, r, n, plane, x, word):
    """A DECIDE lane read: 72 samples from stored sample 64 * n + x of rows 2 * word and 2 * word + 1."""
    if not WIN_LANE_X_MIN <= x <= WIN_LANE_X_MAX:
        raise ValueError(f"lane read at x {x} leaves the window")
    if not 0 <= word < (WIN_CHROMA_WORDS if plane else WIN_LUMA_WORDS):
        raise ValueError(f"window word {word} out of range")
    y0 = CTU_SIZE * r
    first = CTU_SIZE * n + x
    samples = []
    for row in (2 * word, 2 * word + 1):
        if plane == 0:
            line = ref.luma_region(y0 - WIN_LUMA_TOP + row, first, 1, WIN_LANE_SAMPLES)[0]
            samples += [int(value) for value in line]
            continue
        # Interleaved index i holds Cb of chroma x i // 2 when even and Cr when odd
        left = first // 2
        cb, cr = ref.chroma_region(y0 // 2 - WIN_CHROMA_TOP + row, left, 1, WIN_LANE_SAMPLES // 2 + 1)
        for index in range(first, first + WIN_LANE_SAMPLES):
            pair = index // 2 - left
            samples.append(int(cr[0][pair] if index % 2 else cb[0][pair]))
    return samples


def window_fetch_rows(width, height, r):
    """Luma and chroma picture rows that the slots of CTU row r fetch."""
    y0 = CTU_SIZE * r
    luma = range(max(y0 - WIN_LUMA_TOP, 0), min(y0 - WIN_LUMA_TOP + WIN_LUMA_ROWS, height))
    chroma = range(max(y0 // 2 - WIN_CHROMA_TOP, 0), min(y0 // 2 - WIN_CHROMA_TOP + WIN_CHROMA_ROWS, height // 2))
    return luma, chroma


def window_column_beats(width, c, bit_depth):
    """Beats of one row of column c, the same for a luma row and a CbCr row."""
    sample_bytes = 2 if bit_depth > 8 else 1
    columns = min(CTU_SIZE, width - CTU_SIZE * c)
    return -(-columns * sample_bytes // BEAT_BYTES)


def window_fetch_bytes(width, height, bit_depth):
    """Bytes that jv_refc requests over AXI ID 0 for one P picture."""
    columns = -(-width // CTU_SIZE)
    rows = -(-height // CTU_SIZE)
    row_count = 0
    for r in range(rows):
        luma, chroma = window_fetch_rows(width, height, r)
        row_count += len(luma) + len(chroma)
    beats = sum(window_column_beats(width, c, bit_depth) for c in range(columns))
    return BEAT_BYTES * beats * row_count


def reference_bytes(width, height, bit_depth):
    sample_bytes = 2 if bit_depth > 8 else 1
    return sample_bytes * (width * height + 2 * (width // 2) * (height // 2))


def reference_read_ratio(width, height, bit_depth):
    return window_fetch_bytes(width, height, bit_depth) / reference_bytes(width, height, bit_depth)


# Allowed vectors
def allowed(x, size, mvx, mvy, clean_x=None):
    """Whether quarter-sample vectors of a PU of a size at luma column x are allowed (NumPy arrays work)."""
    mvx = np.asarray(mvx, dtype=np.int64)
    mvy = np.asarray(mvy, dtype=np.int64)
    result = (np.abs(mvx) <= RANGE_X) & (np.abs(mvy) <= RANGE_Y)
    if clean_x is not None:
        luma_end = x + size - 1 + (mvx >> 2) + np.where((mvx & 3) != 0, 4, 0)
        chroma_end = x // 2 + size // 2 - 1 + (mvx >> 3) + np.where((mvx & 7) != 0, 2, 0)
        result = result & (luma_end <= clean_x - 6) & (chroma_end <= clean_x // 2 - 3)
    return result


# Coarse search
def coarse_bits_cost(qp, dx, dy):
    return (LAMBDA_SATD[qp] * cost.r_mv(16 * dx, 16 * dy) + (1 << 19)) >> 20


def coarse_search(src, ref, r, n, qp):
    """Coarse result (dx, dy, cost) of CTU (r, n), in decimated samples."""
    x0, y0, w, h = ctu_geometry(ref, r, n)
    block = decimate(source_luma(src)[y0:y0 + h, x0:x0 + w])
    rows, columns = h // 4, w // 4
    region = ref.dec_region(y0 // 4 - COARSE_Y, x0 // 4 - COARSE_X, rows + 2 * COARSE_Y, columns + 2 * COARSE_X)
    windows = sliding_window_view(region, (rows, columns))
    sads = np.abs(windows - block).sum(axis=(2, 3))
    bits = np.array([[coarse_bits_cost(qp, dx, dy) for dx in range(-COARSE_X, COARSE_X + 1)]
                     for dy in range(-COARSE_Y, COARSE_Y + 1)], dtype=np.int64)
    costs = sads + bits
    best = int(np.argmin(costs))
    dy, dx = divmod(best, 2 * COARSE_X + 1)
    return dx - COARSE_X, dy - COARSE_Y, int(costs.flat[best])


# Refinement
def left_center(imv_of_left_ctu):
    """Center 2 from the left CTU's refinement (tuples or words), or None for no usable left CTU."""
    if imv_of_left_ctu is None:
        return (0, 0)
    for index in (PU_BASE[64], PU_BASE[32], PU_BASE[16], PU_BASE[8]):
        valid, vx, vy = imv_fields(imv_of_left_ctu[index])[:3]
        if valid:
            return (vx, vy)
    return (0, 0)


def move_into_range(center):
    return (min(max(center[0], -CENTER_X), CENTER_X), min(max(center[1], -CENTER_Y), CENTER_Y))


def refine_positions(c1, c2):
    """The 578 positions in evaluation order, full samples."""
    positions = []
    for center in (move_into_range(c1), move_into_range(c2)):
        for j in range(-REFINE_REACH, REFINE_REACH + 1):
            for i in range(-REFINE_REACH, REFINE_REACH + 1):
                positions.append((center[0] + i, center[1] + j))
    return positions


def partitions(x0, y0, w, h):
    """Size, absolute position and inside flag of every PU index."""
    result = []
    for index in range(PU_COUNT):
        size, dx, dy = pu_offset(index)
        result.append((size, x0 + dx, y0 + dy, dx + size <= w and dy + size <= h))
    return result


def block_sads(src_block, ref, x0, y0, center):
    """SAD of every 8x8 block at the 289 positions around a center, shape (289, 8, 8), zero outside."""
    h, w = src_block.shape
    span = 2 * REFINE_REACH
    region = ref.luma_region(y0 + center[1] - REFINE_REACH, x0 + center[0] - REFINE_REACH, h + span, w + span)
    windows = sliding_window_view(region, (h, w))
    difference = np.abs(windows - src_block).reshape(span + 1, span + 1, h // 8, 8, w // 8, 8)
    tiles = difference.sum(axis=(3, 5)).reshape((span + 1) ** 2, h // 8, w // 8)
    full = np.zeros((tiles.shape[0], 8, 8), dtype=np.int64)
    full[:, :h // 8, :w // 8] = tiles
    return full


def partition_sads(tiles):
    """SAD of the 85 partitions from 8x8 block SADs, shape (positions, 85)."""
    count = tiles.shape[0]
    by_size = {8: tiles}
    for size in (16, 32, 64):
        smaller = by_size[size // 2]
        side = smaller.shape[1] // 2
        by_size[size] = smaller.reshape(count, side, 2, side, 2).sum(axis=(2, 4))
    columns = []
    for index in range(PU_COUNT):
        size, dx, dy = pu_offset(index)
        columns.append(by_size[size][:, dy // size, dx // size])
    return np.stack(columns, axis=1)


def refine(src, ref, r, n, qp, c1, c2, clean_x=None):
    """Full-pel refinement of CTU (r, n): 85 tuples (valid, vx, vy, sad, cost) in PU order.

    c1 is the coarse result in full samples (4 * d), c2 the left CTU's vector before it is moved into the
    range, and clean_x the left edge Xc of the refresh column for a clean CTU.
    """
    x0, y0, w, h = ctu_geometry(ref, r, n)
    src_block = source_luma(src)[y0:y0 + h, x0:x0 + w]
    positions = refine_positions(c1, c2)
    tiles = np.concatenate([block_sads(src_block, ref, x0, y0, move_into_range(center)) for center in (c1, c2)])
    sads = partition_sads(tiles)

    lam = LAMBDA_SATD[qp]
    pmv = (4 * c2[0], 4 * c2[1])
    vx = np.array([position[0] for position in positions], dtype=np.int64)
    vy = np.array([position[1] for position in positions], dtype=np.int64)
    bits = np.array([cost.rnd(lam, cost.r_mv(4 * x - pmv[0], 4 * y - pmv[1])) for x, y in positions],
                    dtype=np.int64)
    costs = sads + bits[:, None]

    results = []
    for index, (size, x, y, inside) in enumerate(partitions(x0, y0, w, h)):
        if not inside:
            results.append((False, 0, 0, 0, 0))
            continue
        mask = allowed(x, size, 4 * vx, 4 * vy, clean_x)
        if not mask.any():
            results.append((False, 0, 0, 0, 0))
            continue
        masked = np.where(mask, costs[:, index], np.iinfo(np.int64).max)
        best = int(np.argmin(masked))
        results.append((True, int(vx[best]), int(vy[best]), int(sads[best, index]), int(costs[best, index])))
    return results


# Interpolation
def filter_rows(samples, taps, columns):
    """Horizontal filter of rows: sum over k of taps[k] * samples[:, k + x] for x below columns."""
    total = np.zeros((samples.shape[0], columns), dtype=np.int64)
    for k, tap in enumerate(taps):
        if tap:
            total += tap * samples[:, k:k + columns]
    return total


def filter_columns(samples, taps, rows):
    total = np.zeros((rows, samples.shape[1]), dtype=np.int64)
    for k, tap in enumerate(taps):
        if tap:
            total += tap * samples[k:k + rows, :]
    return total


def fractional_samples(region, taps_table, reach, w, h, x_frac, y_frac, bit_depth):
    """predSampleLX of the fractional sample interpolation, at 14 bits."""
    shift1 = bit_depth - 8
    shift2 = 6
    shift3 = 14 - bit_depth
    if x_frac == 0 and y_frac == 0:
        return region[reach:reach + h, reach:reach + w] << shift3
    if y_frac == 0:
        return filter_rows(region[reach:reach + h], taps_table[x_frac], w) >> shift1
    if x_frac == 0:
        return filter_columns(region[:, reach:reach + w], taps_table[y_frac], h) >> shift1
    temp = filter_rows(region, taps_table[x_frac], w) >> shift1
    return filter_columns(temp, taps_table[y_frac], h) >> shift2


def weighted_default(samples, bit_depth):
    """Default weighted sample prediction of one list (H.265 clause 8.5.3.3.4.2)."""
    shift = 14 - bit_depth
    return np.clip((samples + (1 << (shift - 1))) >> shift, 0, (1 << bit_depth) - 1)


def luma_pred(ref, x, y, w, h, mvx, mvy, bit_depth):
    """Luma prediction of a w x h block at (x, y) with a quarter-sample vector."""
    region = ref.luma_region(y + (mvy >> 2) - 3, x + (mvx >> 2) - 3, h + 7, w + 7)
    samples = fractional_samples(region, LUMA_TAPS, 3, w, h, mvx & 3, mvy & 3, bit_depth)
    return weighted_default(samples, bit_depth)


def chroma_pred(ref, xc, yc, w, h, mvx, mvy, bit_depth):
    """Cb and Cr predictions of a w x h chroma block at chroma (xc, yc) with the luma vector."""
    predictions = []
    for plane in ref.chroma_region(yc + (mvy >> 3) - 1, xc + (mvx >> 3) - 1, h + 3, w + 3):
        samples = fractional_samples(plane, CHROMA_TAPS, 1, w, h, mvx & 7, mvy & 7, bit_depth)
        predictions.append(weighted_default(samples, bit_depth))
    return tuple(predictions)


# Fractional refinement
def satd_stack(difference):
    """Sum of SATD8 over the 8x8 blocks of each block of a stack, shape (count, S, S)."""
    # Same sums as cost.satd, with matmul instead of a three-operand einsum, which is ten times slower
    count, size = difference.shape[0], difference.shape[-1]
    tiles = difference.reshape(count, size // 8, 8, size // 8, 8).swapaxes(2, 3)
    transformed = cost.H8 @ tiles @ cost.H8
    return ((np.abs(transformed).sum(axis=(-2, -1)) + 2) >> 2).sum(axis=(1, 2))


def fme_partition(src_block, ref, x, y, size, v, pmv, lam, bit_depth, clean_x):
    """Half then quarter steps of one partition: (mvx, mvy, satd)."""
    # Fetch once the area that every candidate within 3 quarter samples of mv0 reads
    margin = 4
    top, left = y + v[1] - margin, x + v[0] - margin
    region = ref.luma_region(top, left, size + 2 * margin + 1, size + 2 * margin + 1)
    scores = {}

    def evaluate(vectors):
        fresh = [mv for mv in vectors if mv not in scores]
        if not fresh:
            return
        predictions = []
        for mvx, mvy in fresh:
            row = y + (mvy >> 2) - 3 - top
            column = x + (mvx >> 2) - 3 - left
            window = region[row:row + size + 7, column:column + size + 7]
            samples = fractional_samples(window, LUMA_TAPS, 3, size, size, mvx & 3, mvy & 3, bit_depth)
            predictions.append(weighted_default(samples, bit_depth))
        satds = satd_stack(src_block[None] - np.stack(predictions))
        for mv, satd in zip(fresh, satds):
            satd = int(satd)
            scores[mv] = (satd, satd + cost.rnd(lam, cost.r_mv(mv[0] - pmv[0], mv[1] - pmv[1])))

    def step(center, distance):
        vectors = [center]
        for i, j in NEIGHBOR_ORDER:
            mv = (center[0] + distance * i, center[1] + distance * j)
            if allowed(x, size, mv[0], mv[1], clean_x):
                vectors.append(mv)
        evaluate(vectors)
        best = center
        for mv in vectors[1:]:
            if scores[mv][1] < scores[best][1]:
                best = mv
        return best

    mv0 = (4 * v[0], 4 * v[1])
    if not allowed(x, size, mv0[0], mv0[1], clean_x):
        raise ValueError(f"integer vector {v} of the PU at x {x} is not allowed")
    half = step(mv0, 2)
    quarter = step(half, 1)
    return quarter[0], quarter[1], scores[quarter][0]


def fme(src, ref, r, n, qp, imv, c2, bit_depth, clean_x=None):
    """Fractional refinement of CTU (r, n): 85 tuples (valid, mvx, mvy, satd) in PU order.

    imv holds the refinement results (tuples or words) and c2 the search predictor in full samples.
    """
    x0, y0, w, h = ctu_geometry(ref, r, n)
    luma = source_luma(src)
    lam = LAMBDA_SATD[qp]
    pmv = (4 * c2[0], 4 * c2[1])
    results = []
    for index, (size, x, y, inside) in enumerate(partitions(x0, y0, w, h)):
        valid, vx, vy = imv_fields(imv[index])[:3]
        if not (inside and valid):
            results.append((False, 0, 0, 0))
            continue
        src_block = luma[y:y + size, x:x + size]
        mvx, mvy, satd = fme_partition(src_block, ref, x, y, size, (vx, vy), pmv, lam, bit_depth, clean_x)
        results.append((True, mvx, mvy, satd))
    return results


# Result words
def pack_fields(fields, values):
    word = 0
    for name, (low, width) in fields.items():
        value = int(values[name])
        if not -(1 << width) < value < (1 << width):
            raise ValueError(f"{name} {value} does not fit {width} bits")
        word |= (value & ((1 << width) - 1)) << low
    return word


def unpack_signed(word, low, width):
    value = (word >> low) & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value


def imv_word(valid, vx, vy, sad):
    if not valid:
        return 0
    return pack_fields(IMV_FIELDS, {"valid": 1, "x": vx, "y": vy, "sad": sad})


def fmv_word(valid, mvx, mvy, satd):
    if not valid:
        return 0
    return pack_fields(FMV_FIELDS, {"valid": 1, "x": mvx, "y": mvy, "satd": satd})


def imv_fields(entry):
    """(valid, vx, vy, sad) of a refinement tuple or an integer-motion word."""
    if isinstance(entry, (tuple, list)):
        return bool(entry[0]), int(entry[1]), int(entry[2]), int(entry[3])
    word = int(entry)
    return (bool(word & 1), unpack_signed(word, *IMV_FIELDS["x"]), unpack_signed(word, *IMV_FIELDS["y"]),
            (word >> IMV_FIELDS["sad"][0]) & ((1 << IMV_FIELDS["sad"][1]) - 1))


def fmv_fields(word):
    word = int(word)
    return (bool(word & 1), unpack_signed(word, *FMV_FIELDS["x"]), unpack_signed(word, *FMV_FIELDS["y"]),
            (word >> FMV_FIELDS["satd"][0]) & ((1 << FMV_FIELDS["satd"][1]) - 1))


# Picture driver
def ctu_kind(column, refresh):
    """"intra", "clean" or "open" for a CTU column of a P picture; refresh is (R0, Rw) or None."""
    if refresh is None:
        return "open"
    first, count = refresh
    if first <= column < first + count:
        return "intra"
    return "clean" if column < first else "open"


def picture_motion(src, ref, qps, bit_depth, refresh=None, progress=None):
    """Motion search of every CTU of a P picture in raster order.

    qps is QP_n per CTU address (or one QP for every CTU), refresh (R0, Rw) or None. Each CTU gives a dict
    with its kind, coarse result (None for intra-only CTUs), c2, the 86 integer-motion words and the 85
    fractional-motion words.
    """
    columns = -(-ref.width // CTU_SIZE)
    rows = -(-ref.height // CTU_SIZE)
    results = []
    for r in range(rows):
        left = None
        for n in range(columns):
            address = r * columns + n
            qp = int(qps) if np.isscalar(qps) else int(qps[address])
            kind = ctu_kind(n, refresh)
            entry = {"row": r, "column": n, "address": address, "qp": qp, "kind": kind}

            # Leave intra-only CTUs with zero words
            if kind == "intra":
                entry.update(coarse=None, c2=None, imv=None, fmv=None,
                             imv_words=[0] * IMV_WORDS, fmv_words=[0] * PU_COUNT)
                results.append(entry)
                left = None
                continue

            # Search the CTU
            clean_x = CTU_SIZE * refresh[0] if kind == "clean" else None
            coarse = coarse_search(src, ref, r, n, qp)
            c2 = left_center(left)
            imv = refine(src, ref, r, n, qp, (4 * coarse[0], 4 * coarse[1]), c2, clean_x)
            fmv = fme(src, ref, r, n, qp, imv, c2, bit_depth, clean_x)
            imv_words = [imv_word(*result[:4]) for result in imv]
            imv_words.append(pack_fields(IMV_FIELDS, {"valid": 1, "x": c2[0], "y": c2[1], "sad": 0}))
            entry.update(coarse=coarse, c2=c2, imv=imv, fmv=fmv, imv_words=imv_words,
                         fmv_words=[fmv_word(*result) for result in fmv])
            results.append(entry)
            left = imv
            if progress is not None:
                progress(f"CTU {address} ({n}, {r}) {kind}: coarse {coarse}, c2 {c2}")
    return results
