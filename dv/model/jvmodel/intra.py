"""HEVC intra sample prediction."""

import numpy as np

PLANAR = 0
DC = 1
HORIZONTAL = 10
VERTICAL = 26
NUM_MODES = 35

# intraPredAngle of modes 2 to 34
ANGLE = (None, None, 32, 26, 21, 17, 13, 9, 5, 2, 0, -2, -5, -9, -13, -17, -21, -26,
         -32, -26, -21, -17, -13, -9, -5, -2, 0, 2, 5, 9, 13, 17, 21, 26, 32)

# invAngle of modes 11 to 25
INV_ANGLE = {11: -4096, 12: -1638, 13: -910, 14: -630, 15: -482, 16: -390, 17: -315, 18: -256,
             19: -315, 20: -390, 21: -482, 22: -630, 23: -910, 24: -1638, 25: -4096}

# intraHorVerDistThres by nTbS
FILTER_THRESHOLD = {8: 7, 16: 1, 32: 0}

CTB_LOG2 = 6


def reference_samples(get_sample, avail, x0, y0, n, bitdepth):
    """Reference samples of an n x n block at (x0, y0) of one plane, after substitution (8.4.4.2.2).
    get_sample(x, y) -> int returns the sample of the plane (source or reconstruction);
    avail(x, y) -> bool says whether the neighbor sample at (x, y) is available.
    Returns (left, top, corner): left[i] = p[-1][i] for i in 0..2n-1, top[i] = p[i][-1] for i in 0..2n-1,
    corner = p[-1][-1], as numpy int64 arrays / int."""
    # List the neighbors in search order, bottom-left up to the corner, then along the top
    positions = [(x0 - 1, y0 + i) for i in range(2 * n - 1, -1, -1)]
    positions.append((x0 - 1, y0 - 1))
    positions += [(x0 + i, y0 - 1) for i in range(2 * n)]

    flags = [bool(avail(x, y)) for x, y in positions]
    if not any(flags):
        fill = 1 << (bitdepth - 1)
        left = np.full(2 * n, fill, dtype=np.int64)
        top = np.full(2 * n, fill, dtype=np.int64)
        return left, top, fill

    # Substitute each missing sample by its predecessor in search order
    values = [int(get_sample(x, y)) if flag else None for (x, y), flag in zip(positions, flags)]
    if values[0] is None:
        values[0] = next(value for value in values if value is not None)
    for index in range(1, len(values)):
        if values[index] is None:
            values[index] = values[index - 1]

    left = np.array(values[2 * n - 1::-1], dtype=np.int64)
    corner = values[2 * n]
    top = np.array(values[2 * n + 1:], dtype=np.int64)
    return left, top, corner


def filter_flag(n, mode, cidx):
    if cidx != 0 or mode == DC or n == 4:
        return False
    distance = min(abs(mode - VERTICAL), abs(mode - HORIZONTAL))
    return distance > FILTER_THRESHOLD[n]


def smooth(line, corner):
    """[1 2 1] filter of one reference line, its last sample kept."""
    padded = np.concatenate(([corner], line))
    out = line.copy()
    out[:-1] = (padded[:-2] + 2 * padded[1:-1] + padded[2:] + 2) >> 2
    return out


def filter_reference(left, top, corner, n, mode, cidx):
    """Filtering of neighbouring samples (8.4.4.2.3), strong_intra_smoothing off. Returns (left, top, corner)."""
    left = np.asarray(left, dtype=np.int64)
    top = np.asarray(top, dtype=np.int64)
    if not filter_flag(n, mode, cidx):
        return left.copy(), top.copy(), int(corner)
    return smoothed_reference(left, top, corner)


def smoothed_reference(left, top, corner):
    """[1 2 1] filtered references, whatever the mode."""
    left = np.asarray(left, dtype=np.int64)
    top = np.asarray(top, dtype=np.int64)
    corner_filtered = (int(left[0]) + 2 * int(corner) + int(top[0]) + 2) >> 2
    return smooth(left, corner), smooth(top, corner), corner_filtered


def predict_planar(left, top, n):
    log2n = n.bit_length() - 1
    x = np.arange(n, dtype=np.int64)[None, :]
    y = np.arange(n, dtype=np.int64)[:, None]
    total = ((n - 1 - x) * left[:n, None] + (x + 1) * top[n]
             + (n - 1 - y) * top[None, :n] + (y + 1) * left[n] + n)
    return total >> (log2n + 1)


def dc_value(left, top, n):
    log2n = n.bit_length() - 1
    return (int(top[:n].sum()) + int(left[:n].sum()) + n) >> (log2n + 1)


def predict_dc(left, top, n, cidx):
    dc = dc_value(left, top, n)
    pred = np.full((n, n), dc, dtype=np.int64)

    # Smooth the top row and left column of luma
    if cidx == 0 and n < 32:
        pred[0, 0] = (left[0] + 2 * dc + top[0] + 2) >> 2
        pred[0, 1:] = (top[1:n] + 3 * dc + 2) >> 2
        pred[1:, 0] = (left[1:n] + 3 * dc + 2) >> 2
    return pred


def angular_vertical(main, side, corner, n, mode):
    """Prediction of a vertical-class mode, main the top line and side the left line."""
    angle = ANGLE[mode]

    # Build ref[-n..2n], stored at offset n
    ref = np.zeros(3 * n + 1, dtype=np.int64)
    ref[n] = corner
    ref[n + 1:n + 1 + 2 * n] = main[:2 * n]
    if angle < 0:
        last = (n * angle) >> 5
        if last < -1:
            inv = INV_ANGLE[mode]
            for x in range(last, 0):
                k = (x * inv + 128) >> 8
                ref[n + x] = corner if k == 0 else side[k - 1]

    x = np.arange(n, dtype=np.int64)[None, :]
    y = np.arange(n, dtype=np.int64)[:, None]
    position = (y + 1) * angle
    index = position >> 5
    fraction = position & 31
    a = ref[n + x + index + 1]
    b = ref[np.minimum(n + x + index + 2, 3 * n)]
    return ((32 - fraction) * a + fraction * b + 16) >> 5


def predict(left, top, corner, n, mode, cidx, bitdepth):
    """Planar, DC or angular prediction (8.4.4.2.4 to 8.4.4.2.6) with the DC and angular boundary filters
    for luma (cidx 0) when n < 32 (disableIntraBoundaryFilter is 0). Returns pred[y][x] as an n x n int64 array."""
    left = np.asarray(left, dtype=np.int64)
    top = np.asarray(top, dtype=np.int64)
    corner = int(corner)
    if mode == PLANAR:
        return predict_planar(left, top, n)
    if mode == DC:
        return predict_dc(left, top, n, cidx)
    if not 2 <= mode < NUM_MODES:
        raise ValueError(f"no intra mode {mode}")

    # Predict horizontal modes as the mirrored vertical mode, then transpose
    maximum = (1 << bitdepth) - 1
    if mode >= 18:
        pred = angular_vertical(top, left, corner, n, mode)
        if mode == VERTICAL and cidx == 0 and n < 32:
            pred[:, 0] = np.clip(top[0] + ((left[:n] - corner) >> 1), 0, maximum)
    else:
        pred = angular_vertical(left, top, corner, n, 36 - mode).T.copy()
        if mode == HORIZONTAL and cidx == 0 and n < 32:
            pred[0, :] = np.clip(left[0] + ((top[:n] - corner) >> 1), 0, maximum)
    return pred


def predict_block(left, top, corner, n, mode, cidx, bitdepth):
    """Filtering and prediction of one block from unfiltered references."""
    left, top, corner = filter_reference(left, top, corner, n, mode, cidx)
    return predict(left, top, corner, n, mode, cidx, bitdepth)


def interleave(x, y):
    """Interleave the bits of x (even) and y (odd)."""
    code = 0
    for bit in range(8):
        code |= ((x >> bit) & 1) << (2 * bit)
        code |= ((y >> bit) & 1) << (2 * bit + 1)
    return code


MORTON = [[interleave(x, y) for x in range(16)] for y in range(16)]


def morton(x, y):
    if x < 16 and y < 16:
        return MORTON[y][x]
    return interleave(x, y)


def zscan_address(x, y, width, min_block=4):
    """MinTbAddrZs of the minimum block holding luma position (x, y), raster CTBs, no tiles."""
    log2_min = min_block.bit_length() - 1
    ctbs_wide = (width + (1 << CTB_LOG2) - 1) >> CTB_LOG2
    ctb_address = (y >> CTB_LOG2) * ctbs_wide + (x >> CTB_LOG2)
    mask = (1 << CTB_LOG2) - 1
    inner = morton((x & mask) >> log2_min, (y & mask) >> log2_min)
    return (ctb_address << (2 * (CTB_LOG2 - log2_min))) + inner


def zscan_available(xcur, ycur, xn, yn, width, height, min_block=4):
    """6.4.1 z-scan order availability of (xn, yn) for the block at (xcur, ycur), for one CTB of 64 and
    pictures width x height (luma positions), one slice, no tiles."""
    if xn < 0 or yn < 0 or xn >= width or yn >= height:
        return False
    return zscan_address(xn, yn, width, min_block) <= zscan_address(xcur, ycur, width, min_block)


def mpm_list(left_mode, above_mode):
    """8.4.2 candModeList from the neighbor modes (None or an int; above in another CTB row counts as
    unavailable per the standard: pass None for it). Returns [c0, c1, c2]."""
    a = DC if left_mode is None else int(left_mode)
    b = DC if above_mode is None else int(above_mode)
    if a == b:
        if a < 2:
            return [PLANAR, DC, VERTICAL]
        return [a, 2 + ((a + 29) % 32), 2 + ((a - 2 + 1) % 32)]
    if a != PLANAR and b != PLANAR:
        third = PLANAR
    elif a != DC and b != DC:
        third = DC
    else:
        third = VERTICAL
    return [a, b, third]


def mode_syntax(mode, candidates):
    """prev_intra_luma_pred_flag, mpm_idx and rem_intra_luma_pred_mode of a luma mode."""
    if mode in candidates:
        return 1, candidates.index(mode), 0
    return 0, 0, mode - sum(1 for candidate in candidates if candidate < mode)
