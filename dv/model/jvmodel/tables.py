#!/usr/bin/env python3
"""Encoding specification tables."""

import math

QP_MIN = -12
QP_MAX = 51
LAMBDA_FRACTION_BITS = 16

CU_SIZES = (8, 16, 32, 64)
ENGINE_SAMPLES_PER_CYCLE = 16

MIN_TB_LOG2 = 2
MAX_TB_LOG2 = 5
MAX_TRANSFORM_HIERARCHY_DEPTH = 2

MD_LEAD_CYCLES = 240
MD_CLOSE_CYCLES = 96
MD_ALLOWANCE = MD_LEAD_CYCLES + MD_CLOSE_CYCLES
MD_BUDGET_MAX = 2900


# Lambdas
def lambda_sse_real(qp):
    return 0.57 * 2.0 ** ((qp - 12) / 3.0)


def to_fixed(value):
    return math.floor(value * (1 << LAMBDA_FRACTION_BITS) + 0.5)


LAMBDA_SSE = {qp: to_fixed(lambda_sse_real(qp)) for qp in range(QP_MIN, QP_MAX + 1)}
LAMBDA_SATD = {qp: to_fixed(math.sqrt(lambda_sse_real(qp))) for qp in range(QP_MIN, QP_MAX + 1)}


def lambda_cost(lambda_fixed, bits):
    """Rounded lambda times bits, in the units of the distortion."""
    return (lambda_fixed * bits + (1 << (LAMBDA_FRACTION_BITS - 1))) >> LAMBDA_FRACTION_BITS


# Mode-decision evaluation cycles
def evaluation_cycles(size, with_chroma):
    samples = size * size
    if with_chroma:
        samples += size * size // 2
    return samples // ENGINE_SAMPLES_PER_CYCLE


MD_PASS_CYCLES = {
    1: {size: evaluation_cycles(size, True) for size in CU_SIZES},
    2: {size: evaluation_cycles(size, False) for size in CU_SIZES},
    3: {size: evaluation_cycles(size, True) for size in CU_SIZES},
}

# Fetch charge of an evaluation with new prediction samples. The 8x8 and 16x16 charges are raised from the
# service's sample stream figure (6 and 8) so that pass 1 also covers the merge scores of the worst request mix
MD_FETCH_CYCLES = {8: 11, 16: 11, 32: 14, 64: 48}

# Pass 1 spends at most this much per valid 8x8 block, one CU of each size covering it
PASS1_CYCLES_PER_BLOCK = sum(MD_PASS_CYCLES[1][size] * 64 // (size * size) for size in CU_SIZES)
MD_BUDGET_MIN = MD_ALLOWANCE + 64 * PASS1_CYCLES_PER_BLOCK


def pass1_charge(size, motion):
    """Counter charge of one pass 1 evaluation, with the fetch of every CU of a CTU with motion."""
    return MD_PASS_CYCLES[1][size] + (MD_FETCH_CYCLES[size] if motion else 0)


def pass3_charge(size, inter):
    return MD_PASS_CYCLES[3][size] + (MD_FETCH_CYCLES[size] if inter else 0)


def effective_budget(budget, valid_blocks, pass1_cycles=0):
    """B_eff, raised in a CTU with motion to what its pass 1 needs (pass1_cycles, the sum of its charges)."""
    scaled = MD_ALLOWANCE + (((budget - MD_ALLOWANCE) * valid_blocks) >> 6)
    return max(scaled, MD_ALLOWANCE + pass1_cycles)


# Coded split_transform_flag bins
def split_transform_flags(cu_log2, leaf_log2, intra_split):
    """Bins of a transform tree whose leaves all have size leaf_log2."""
    max_depth = MAX_TRANSFORM_HIERARCHY_DEPTH + (1 if intra_split else 0)

    def node(log2, depth):
        split = log2 > leaf_log2
        coded = (log2 <= MAX_TB_LOG2 and log2 > MIN_TB_LOG2 and depth < max_depth
                 and not (intra_split and depth == 0))
        if not coded:
            inferred = log2 > MAX_TB_LOG2 or (intra_split and depth == 0)
            if inferred != split:
                raise ValueError(f"tree {cu_log2}->{leaf_log2} cannot be coded at depth {depth}")
        count = 1 if coded else 0
        if split:
            count += 4 * node(log2 - 1, depth + 1)
        return count

    return node(cu_log2, 0)


TRANSFORM_FLAG_BITS = {}
for cu_size in CU_SIZES:
    cu_log2 = cu_size.bit_length() - 1
    largest = min(cu_log2, MAX_TB_LOG2)
    TRANSFORM_FLAG_BITS[(cu_size, "largest")] = split_transform_flags(cu_log2, largest, False)
    TRANSFORM_FLAG_BITS[(cu_size, "split")] = split_transform_flags(cu_log2, largest - 1, False)
TRANSFORM_FLAG_BITS[(8, "nxn")] = split_transform_flags(3, 2, True)


# Tables in the document's form
def simple_table(header, rows):
    widths = [max(len(str(cell)) for cell in column) for column in zip(header, *rows)]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(str(cell).ljust(width) for cell, width in zip(header, widths)).rstrip(), rule]
    for row in rows:
        lines.append("  ".join(str(cell).rjust(width) for cell, width in zip(row, widths)).rstrip())
    lines.append(rule)
    return "\n".join(lines)


def lambda_table():
    qps = list(range(QP_MIN, QP_MAX + 1))
    half = len(qps) // 2
    header = ["QP", "lambda_sse", "lambda_satd"] * 2
    rows = []
    for left, right in zip(qps[:half], qps[half:]):
        rows.append([left, LAMBDA_SSE[left], LAMBDA_SATD[left], right, LAMBDA_SSE[right], LAMBDA_SATD[right]])
    return simple_table(header, rows)


def pass_cycle_table():
    header = ["Evaluation", "8x8", "16x16", "32x32", "64x64"]
    rows = [[f"Pass {number}"] + [MD_PASS_CYCLES[number][size] for size in CU_SIZES] for number in (1, 2, 3)]
    return simple_table(header, rows)


def fetch_cycle_table():
    header = ["Charge", "8x8", "16x16", "32x32", "64x64"]
    rows = [["Fetch"] + [MD_FETCH_CYCLES[size] for size in CU_SIZES]]
    return simple_table(header, rows)


def transform_flag_table():
    header = ["CU", "Largest TUs", "TUs split once"]
    rows = []
    for cu_size in CU_SIZES:
        rows.append([f"{cu_size}x{cu_size}", TRANSFORM_FLAG_BITS[(cu_size, "largest")],
                     TRANSFORM_FLAG_BITS[(cu_size, "split")]])
    rows.append(["8x8 NxN", TRANSFORM_FLAG_BITS[(8, "nxn")], "n/a"])
    return simple_table(header, rows)


def main():
    # Check that pass 1 fits every legal budget and CTU size
    for valid_blocks in range(1, 65):
        if MD_ALLOWANCE + PASS1_CYCLES_PER_BLOCK * valid_blocks > effective_budget(MD_BUDGET_MIN, valid_blocks):
            raise SystemExit(f"pass 1 does not fit {valid_blocks} blocks at budget {MD_BUDGET_MIN}")

    # Check that the raised budget of a full CTU with motion stays within the largest budget
    full = sum(pass1_charge(size, True) * (64 // size) ** 2 for size in CU_SIZES)
    if effective_budget(MD_BUDGET_MIN, 64, full) > MD_BUDGET_MAX:
        raise SystemExit(f"pass 1 of a CTU with motion needs {MD_ALLOWANCE + full} cycles")

    print("Lambda table")
    print()
    print(lambda_table())
    print()
    print("Mode-decision evaluation cycles")
    print()
    print(pass_cycle_table())
    print()
    print("Mode-decision fetch charges")
    print()
    print(fetch_cycle_table())
    print()
    print(f"Mode-decision budget range: {MD_BUDGET_MIN} to {MD_BUDGET_MAX} cycles")
    print()
    print("split_transform_flag bins")
    print()
    print(transform_flag_table())


if __name__ == "__main__":
    main()
