"""Integer transforms of the transform and quantization path."""

import numpy as np

# 32-point DCT of H.265 clause 8.6.4.2, row m is basis function m
TRANS_MATRIX = np.array([
    [ 64,  64,  64,  64,  64,  64,  64,  64,  64,  64,  64,  64,  64,  64,  64,  64,  64,  64,  64,  64,  64,  64,  64,  64,  64,  64,  64,  64,  64,  64,  64,  64],
    [ 90,  90,  88,  85,  82,  78,  73,  67,  61,  54,  46,  38,  31,  22,  13,   4,  -4, -13, -22, -31, -38, -46, -54, -61, -67, -73, -78, -82, -85, -88, -90, -90],
    [ 90,  87,  80,  70,  57,  43,  25,   9,  -9, -25, -43, -57, -70, -80, -87, -90, -90, -87, -80, -70, -57, -43, -25,  -9,   9,  25,  43,  57,  70,  80,  87,  90],
    [ 90,  82,  67,  46,  22,  -4, -31, -54, -73, -85, -90, -88, -78, -61, -38, -13,  13,  38,  61,  78,  88,  90,  85,  73,  54,  31,   4, -22, -46, -67, -82, -90],
    [ 89,  75,  50,  18, -18, -50, -75, -89, -89, -75, -50, -18,  18,  50,  75,  89,  89,  75,  50,  18, -18, -50, -75, -89, -89, -75, -50, -18,  18,  50,  75,  89],
    [ 88,  67,  31, -13, -54, -82, -90, -78, -46,  -4,  38,  73,  90,  85,  61,  22, -22, -61, -85, -90, -73, -38,   4,  46,  78,  90,  82,  54,  13, -31, -67, -88],
    [ 87,  57,   9, -43, -80, -90, -70, -25,  25,  70,  90,  80,  43,  -9, -57, -87, -87, -57,  -9,  43,  80,  90,  70,  25, -25, -70, -90, -80, -43,   9,  57,  87],
    [ 85,  46, -13, -67, -90, -73, -22,  38,  82,  88,  54,  -4, -61, -90, -78, -31,  31,  78,  90,  61,   4, -54, -88, -82, -38,  22,  73,  90,  67,  13, -46, -85],
    [ 83,  36, -36, -83, -83, -36,  36,  83,  83,  36, -36, -83, -83, -36,  36,  83,  83,  36, -36, -83, -83, -36,  36,  83,  83,  36, -36, -83, -83, -36,  36,  83],
    [ 82,  22, -54, -90, -61,  13,  78,  85,  31, -46, -90, -67,   4,  73,  88,  38, -38, -88, -73,  -4,  67,  90,  46, -31, -85, -78, -13,  61,  90,  54, -22, -82],
    [ 80,   9, -70, -87, -25,  57,  90,  43, -43, -90, -57,  25,  87,  70,  -9, -80, -80,  -9,  70,  87,  25, -57, -90, -43,  43,  90,  57, -25, -87, -70,   9,  80],
    [ 78,  -4, -82, -73,  13,  85,  67, -22, -88, -61,  31,  90,  54, -38, -90, -46,  46,  90,  38, -54, -90, -31,  61,  88,  22, -67, -85, -13,  73,  82,   4, -78],
    [ 75, -18, -89, -50,  50,  89,  18, -75, -75,  18,  89,  50, -50, -89, -18,  75,  75, -18, -89, -50,  50,  89,  18, -75, -75,  18,  89,  50, -50, -89, -18,  75],
    [ 73, -31, -90, -22,  78,  67, -38, -90, -13,  82,  61, -46, -88,  -4,  85,  54, -54, -85,   4,  88,  46, -61, -82,  13,  90,  38, -67, -78,  22,  90,  31, -73],
    [ 70, -43, -87,   9,  90,  25, -80, -57,  57,  80, -25, -90,  -9,  87,  43, -70, -70,  43,  87,  -9, -90, -25,  80,  57, -57, -80,  25,  90,   9, -87, -43,  70],
    [ 67, -54, -78,  38,  85, -22, -90,   4,  90,  13, -88, -31,  82,  46, -73, -61,  61,  73, -46, -82,  31,  88, -13, -90,  -4,  90,  22, -85, -38,  78,  54, -67],
    [ 64, -64, -64,  64,  64, -64, -64,  64,  64, -64, -64,  64,  64, -64, -64,  64,  64, -64, -64,  64,  64, -64, -64,  64,  64, -64, -64,  64,  64, -64, -64,  64],
    [ 61, -73, -46,  82,  31, -88, -13,  90,  -4, -90,  22,  85, -38, -78,  54,  67, -67, -54,  78,  38, -85, -22,  90,   4, -90,  13,  88, -31, -82,  46,  73, -61],
    [ 57, -80, -25,  90,  -9, -87,  43,  70, -70, -43,  87,   9, -90,  25,  80, -57, -57,  80,  25, -90,   9,  87, -43, -70,  70,  43, -87,  -9,  90, -25, -80,  57],
    [ 54, -85,  -4,  88, -46, -61,  82,  13, -90,  38,  67, -78, -22,  90, -31, -73,  73,  31, -90,  22,  78, -67, -38,  90, -13, -82,  61,  46, -88,   4,  85, -54],
    [ 50, -89,  18,  75, -75, -18,  89, -50, -50,  89, -18, -75,  75,  18, -89,  50,  50, -89,  18,  75, -75, -18,  89, -50, -50,  89, -18, -75,  75,  18, -89,  50],
    [ 46, -90,  38,  54, -90,  31,  61, -88,  22,  67, -85,  13,  73, -82,   4,  78, -78,  -4,  82, -73, -13,  85, -67, -22,  88, -61, -31,  90, -54, -38,  90, -46],
    [ 43, -90,  57,  25, -87,  70,   9, -80,  80,  -9, -70,  87, -25, -57,  90, -43, -43,  90, -57, -25,  87, -70,  -9,  80, -80,   9,  70, -87,  25,  57, -90,  43],
    [ 38, -88,  73,  -4, -67,  90, -46, -31,  85, -78,  13,  61, -90,  54,  22, -82,  82, -22, -54,  90, -61, -13,  78, -85,  31,  46, -90,  67,   4, -73,  88, -38],
    [ 36, -83,  83, -36, -36,  83, -83,  36,  36, -83,  83, -36, -36,  83, -83,  36,  36, -83,  83, -36, -36,  83, -83,  36,  36, -83,  83, -36, -36,  83, -83,  36],
    [ 31, -78,  90, -61,   4,  54, -88,  82, -38, -22,  73, -90,  67, -13, -46,  85, -85,  46,  13, -67,  90, -73,  22,  38, -82,  88, -54,  -4,  61, -90,  78, -31],
    [ 25, -70,  90, -80,  43,   9, -57,  87, -87,  57,  -9, -43,  80, -90,  70, -25, -25,  70, -90,  80, -43,  -9,  57, -87,  87, -57,   9,  43, -80,  90, -70,  25],
    [ 22, -61,  85, -90,  73, -38,  -4,  46, -78,  90, -82,  54, -13, -31,  67, -88,  88, -67,  31,  13, -54,  82, -90,  78, -46,   4,  38, -73,  90, -85,  61, -22],
    [ 18, -50,  75, -89,  89, -75,  50, -18, -18,  50, -75,  89, -89,  75, -50,  18,  18, -50,  75, -89,  89, -75,  50, -18, -18,  50, -75,  89, -89,  75, -50,  18],
    [ 13, -38,  61, -78,  88, -90,  85, -73,  54, -31,   4,  22, -46,  67, -82,  90, -90,  82, -67,  46, -22,  -4,  31, -54,  73, -85,  90, -88,  78, -61,  38, -13],
    [  9, -25,  43, -57,  70, -80,  87, -90,  90, -87,  80, -70,  57, -43,  25,  -9,  -9,  25, -43,  57, -70,  80, -87,  90, -90,  87, -80,  70, -57,  43, -25,   9],
    [  4, -13,  22, -31,  38, -46,  54, -61,  67, -73,  78, -82,  85, -88,  90, -90,  90, -90,  88, -85,  82, -78,  73, -67,  61, -54,  46, -38,  31, -22,  13,  -4],
], dtype=np.int64)

# 4-point DST of H.265 clause 8.6.4.2
DST_MATRIX = np.array([
    [29, 55, 74, 84],
    [74, 74, 0, -74],
    [84, -29, -74, 55],
    [55, -84, 74, -29],
], dtype=np.int64)

SIZES = (4, 8, 16, 32)
LANES = 32
COEF_MIN = -32768
COEF_MAX = 32767


def log2_size(size):
    if size not in SIZES:
        raise ValueError(f"no transform of size {size}")
    return size.bit_length() - 1


def matrix(size, dst=False):
    """N-point matrix T[u][x], the 32-point rows subsampled for smaller sizes."""
    if dst:
        if size != 4:
            raise ValueError("the DST exists only for 4 points")
        return DST_MATRIX.copy()
    step = 32 // size
    return TRANS_MATRIX[::step, :size].copy()


def clip16(values):
    return np.clip(values, COEF_MIN, COEF_MAX)


def round_shift(values, shift):
    return (values + (1 << (shift - 1))) >> shift


def forward(residual, bit_depth, dst=False):
    """Forward 2D transform, rows first, of a residual block X[y][x]."""
    block = np.asarray(residual, dtype=np.int64)
    size = block.shape[0]
    log2n = log2_size(size)
    transform = matrix(size, dst)

    # Row pass
    shift1 = log2n + bit_depth - 9
    first = clip16(round_shift(block @ transform.T, shift1))

    # Column pass
    shift2 = log2n + 6
    return clip16(round_shift(transform @ first, shift2))


def inverse(coeff, bit_depth, dst=False):
    """Inverse 2D transform, columns first, of a coefficient block C[v][u]."""
    block = np.asarray(coeff, dtype=np.int64)
    size = block.shape[0]
    log2_size(size)
    transform = matrix(size, dst)

    # Column pass
    first = clip16(round_shift(transform.T @ block, 7))

    # Row pass
    shift4 = 20 - bit_depth
    return clip16(round_shift(first @ transform, shift4))


def scale(size, bit_depth):
    """Gain of the forward transform over the orthonormal DCT, 2^(15 - B - log2(N))."""
    return 2.0 ** (15 - bit_depth - log2_size(size))


def vectors_to_beats(vectors, size):
    """Pack N-point vectors into 32-lane beats, vector j of a beat in lanes j*N to j*N+N-1."""
    per_beat = LANES // size
    flat = [int(value) for vector in vectors for value in vector]
    if len(vectors) % per_beat:
        flat += [0] * ((per_beat - len(vectors) % per_beat) * size)
    return [flat[start:start + LANES] for start in range(0, len(flat), LANES)]


def beats_to_vectors(beats, size):
    flat = [value for beat in beats for value in beat]
    return [flat[start:start + size] for start in range(0, len(flat), size)]


def row_beats(blocks):
    """Beats of one block, or of a 4x4 pair, sent as rows (forward input, inverse output)."""
    size = blocks[0].shape[0]
    return vectors_to_beats([row for block in blocks for row in np.asarray(block)], size)


def column_beats(blocks):
    """Beats of one block, or of a 4x4 pair, sent as columns (forward output, inverse input)."""
    size = blocks[0].shape[0]
    return vectors_to_beats([column for block in blocks for column in np.asarray(block).T], size)


def beat_hex(lanes, width=16):
    """Hex text of a beat, lane 0 in the least significant digits."""
    mask = (1 << width) - 1
    digits = (width + 3) // 4
    return "".join(f"{int(value) & mask:0{digits}x}" for value in reversed(list(lanes)))
