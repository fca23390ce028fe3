"""Cost measures and bit estimates."""

import numpy as np

from .tables import LAMBDA_FRACTION_BITS, TRANSFORM_FLAG_BITS

SAT40_MAX = (1 << 40) - 1


def hadamard(size):
    index = np.arange(size)
    signs = np.vectorize(lambda value: bin(value).count("1") & 1)(index[:, None] & index[None, :])
    return np.where(signs == 1, -1, 1).astype(np.int64)


H4 = hadamard(4)
H8 = hadamard(8)


# Arithmetic helpers
def bitlen(value):
    return int(value).bit_length() if value > 0 else 0


def rnd(lam, bits):
    return (int(lam) * int(bits) + (1 << (LAMBDA_FRACTION_BITS - 1))) >> LAMBDA_FRACTION_BITS


def sat40(value):
    return min(int(value), SAT40_MAX)


def sat40_sum(values):
    total = 0
    for value in values:
        total = sat40(total + int(value))
    return total


# Distortions
def sad(a, b):
    return int(np.abs(np.asarray(a, dtype=np.int64) - np.asarray(b, dtype=np.int64)).sum())


def sse(a, b):
    difference = np.asarray(a, dtype=np.int64) - np.asarray(b, dtype=np.int64)
    return int((difference * difference).sum())


def satd8(difference):
    block = np.asarray(difference, dtype=np.int64)
    return (int(np.abs(H8 @ block @ H8).sum()) + 2) >> 2


def satd4(difference):
    block = np.asarray(difference, dtype=np.int64)
    return (int(np.abs(H4 @ block @ H4).sum()) + 1) >> 1


def satd8_blocks(difference):
    """SATD8 of every 8x8 block of a stack of blocks, shape (..., N, N) to (..., N/8, N/8)."""
    block = np.asarray(difference, dtype=np.int64)
    size = block.shape[-1]
    count = size // 8
    tiles = block.reshape(block.shape[:-2] + (count, 8, count, 8)).swapaxes(-3, -2)
    transformed = np.einsum("ij,...jk,kl->...il", H8, tiles, H8)
    return (np.abs(transformed).sum(axis=(-2, -1)) + 2) >> 2


def satd(difference):
    """Sum of SATD8 over the 8x8 blocks, for a block of 8x8 or larger, or a stack of them."""
    return satd8_blocks(difference).sum(axis=(-2, -1))


def satd4_stack(difference):
    """SATD4 of a stack of 4x4 blocks, shape (..., 4, 4)."""
    block = np.asarray(difference, dtype=np.int64)
    transformed = np.einsum("ij,...jk,kl->...il", H4, block, H4)
    return (np.abs(transformed).sum(axis=(-2, -1)) + 1) >> 1


# Vector bits
def r_mvd(component):
    magnitude = abs(int(component))
    if magnitude == 0:
        return 1
    if magnitude == 1:
        return 3
    return 3 + 2 * bitlen(((magnitude - 2) >> 1) + 1)


def r_mv(dx, dy):
    return r_mvd(dx) + r_mvd(dy)


# Mode and header bits
def r_mode(mode, mpm):
    if mode == mpm[0]:
        return 2
    if mode == mpm[1] or mode == mpm[2]:
        return 3
    return 6


def merge_index_bits(index):
    """Truncated unary length of merge_idx with MaxNumMergeCand 3."""
    return 1 if index == 0 else 2


def r_hdr_intra(size, mode_bits, is_p):
    p8 = 1 if size == 8 else 0
    return (3 if is_p else 1) + p8 + mode_bits


def r_hdr_intra_nxn(mode_bits_list, is_p):
    return (4 if is_p else 2) + sum(mode_bits_list)


def r_hdr_skip(index):
    return 1 + merge_index_bits(index)


def r_hdr_merge(index):
    return 4 + merge_index_bits(index)


def r_hdr_amvp(mvd):
    return 6 + r_mv(mvd[0], mvd[1])


def r_tt(size, variant):
    """Coded split_transform_flag bins, variant "largest", "split" or "nxn"."""
    return TRANSFORM_FLAG_BITS[(size, variant)]
