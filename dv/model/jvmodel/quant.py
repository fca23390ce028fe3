"""Quantization, dequantization and TU estimates."""

import numpy as np

from .transform import clip16, log2_size

QUANT_SCALE = (26214, 23302, 20560, 18396, 16384, 14564)
LEVEL_SCALE = (40, 45, 51, 57, 64, 72)
FLAT_SCALE = 16
INTRA_OFFSET = 171
INTER_OFFSET = 85
DIST_MAX = (1 << 32) - 1

# 4:2:0 chroma QP of H.265 clause 8.6.1 for qPi 30 to 43
CHROMA_QP_TABLE = (29, 30, 31, 32, 33, 33, 34, 34, 35, 35, 36, 36, 37, 37)


def qp_range(bit_depth):
    return -6 * (bit_depth - 8), 51


def chroma_qp(qp_y, bit_depth):
    """QpC from QpY with zero chroma offsets."""
    qpi = min(max(qp_y, -6 * (bit_depth - 8)), 57)
    if qpi < 30:
        return qpi
    if qpi <= 43:
        return CHROMA_QP_TABLE[qpi - 30]
    return qpi - 6


def qp_prime(qp_y, chroma, bit_depth):
    """qP of a TU, the component's QP plus the bit-depth offset."""
    low, high = qp_range(bit_depth)
    if not low <= qp_y <= high:
        raise ValueError(f"QpY {qp_y} outside {low}..{high} at {bit_depth} bits")
    component = chroma_qp(qp_y, bit_depth) if chroma else qp_y
    return component + 6 * (bit_depth - 8)


def quantize(coeff, qp_y, chroma, bit_depth, intra):
    """Levels of a square coefficient block."""
    block = np.asarray(coeff, dtype=np.int64)
    log2n = log2_size(block.shape[0])
    qp = qp_prime(qp_y, chroma, bit_depth)

    qbits = 14 + qp // 6 + (15 - bit_depth - log2n)
    offset = (INTRA_OFFSET if intra else INTER_OFFSET) << (qbits - 9)
    magnitude = (np.abs(block) * QUANT_SCALE[qp % 6] + offset) >> qbits
    return clip16(np.sign(block) * magnitude)


def dequantize(levels, qp_y, chroma, bit_depth):
    """Scaled coefficients c' of a square level block, flat scaling list."""
    block = np.asarray(levels, dtype=np.int64)
    log2n = log2_size(block.shape[0])
    qp = qp_prime(qp_y, chroma, bit_depth)

    bd_shift = bit_depth + log2n - 5
    scaled = (block * FLAT_SCALE * LEVEL_SCALE[qp % 6]) << (qp // 6)
    return clip16((scaled + (1 << (bd_shift - 1))) >> bd_shift)


def bit_length(value):
    return int(value).bit_length()


def rate_estimate(levels):
    """R_coef of a TU in bits."""
    block = np.asarray(levels, dtype=np.int64)
    nonzero = [int(abs(level)) for level in block.flat if level != 0]
    if not nonzero:
        return 1
    log2n = log2_size(block.shape[0])
    return 2 * log2n + sum(2 * bit_length(level) + 1 for level in nonzero)


def dist_estimate(coeff, dequant, bit_depth):
    """D_tr of a TU, the transform-domain error in pixel-domain units."""
    original = np.asarray(coeff, dtype=np.int64)
    scaled = np.asarray(dequant, dtype=np.int64)
    log2n = log2_size(original.shape[0])
    error = int(((original - scaled) ** 2).sum())
    return min(DIST_MAX, error >> (2 * (15 - bit_depth - log2n)))


def quantize_tu(coeff, qp_y, chroma, bit_depth, intra):
    """Levels, dequantized coefficients, R_coef, D_tr and the nonzero flag of a TU."""
    levels = quantize(coeff, qp_y, chroma, bit_depth, intra)
    dequant = dequantize(levels, qp_y, chroma, bit_depth)
    return {
        "levels": levels,
        "dequant": dequant,
        "rate": rate_estimate(levels),
        "dist": dist_estimate(coeff, dequant, bit_depth),
        "nonzero": int(np.any(levels != 0)),
    }
