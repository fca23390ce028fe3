"""Intra preselection (jv_ipre)."""

import numpy as np

from . import cost, intra

CTU_SIZE = 64
PU_COUNT = 85
PU_BASE = {64: 0, 32: 1, 16: 5, 8: 21}
MODE_W = 6
SATD_W = 28
CAND_W = 155

# Field offsets of the candidate word
CAND_FIELDS = {
    "mode1": (0, 6), "cost1": (6, 28),
    "mode2": (34, 6), "cost2": (40, 28),
    "mode3": (68, 6), "cost3": (74, 28),
    "nxn_mode0": (102, 6), "nxn_mode1": (108, 6), "nxn_mode2": (114, 6), "nxn_mode3": (120, 6),
    "nxn_satd": (126, 28),
    "valid": (154, 1),
}


def deinterleave(code):
    x = y = 0
    for bit in range(4):
        x |= ((code >> (2 * bit)) & 1) << bit
        y |= ((code >> (2 * bit + 1)) & 1) << bit
    return x, y


def pu_offset(index):
    """Size and offset inside the CTU of PU index 0..84."""
    for size in (8, 16, 32, 64):
        base = PU_BASE[size]
        count = (CTU_SIZE // size) ** 2
        if base <= index < base + count:
            column, row = deinterleave(index - base)
            return size, column * size, row * size
    raise ValueError(f"no PU {index}")


def pu_index(size, x_offset, y_offset):
    """PU index of the PU of the given size at an offset inside the CTU."""
    return PU_BASE[size] + intra.morton(x_offset // size, y_offset // size)


def inside(x, y, size, width, height):
    return x + size <= width and y + size <= height


def source_references(src, x, y, size, width, height, bitdepth, current=None):
    """Unfiltered reference samples of a luma block from source neighbors."""
    cur_x, cur_y = current if current is not None else (x, y)
    return intra.reference_samples(
        lambda xn, yn: src[yn, xn],
        lambda xn, yn: intra.zscan_available(cur_x, cur_y, xn, yn, width, height),
        x, y, size, bitdepth)


def predict_all_modes(left, top, corner, size, bitdepth, modes=range(intra.NUM_MODES)):
    """Luma predictions of a block for the listed modes, shape (len(modes), size, size)."""
    plain = (left, top, corner)
    smoothed = intra.smoothed_reference(left, top, corner)
    out = np.empty((len(modes), size, size), dtype=np.int64)
    for slot, mode in enumerate(modes):
        references = smoothed if intra.filter_flag(size, mode, 0) else plain
        out[slot] = intra.predict(*references, size, mode, 0, bitdepth)
    return out


def best_three(costs):
    order = sorted(range(len(costs)), key=lambda mode: (int(costs[mode]), mode))
    return [(mode, int(costs[mode])) for mode in order[:3]]


def pack_candidate(candidate):
    if not candidate["valid"]:
        return 0
    values = {"valid": 1, "nxn_satd": candidate.get("nxn_satd", 0)}
    for rank in range(3):
        values[f"mode{rank + 1}"] = candidate["modes"][rank]
        values[f"cost{rank + 1}"] = candidate["costs"][rank]
    for k, mode in enumerate(candidate.get("nxn_modes", (0, 0, 0, 0))):
        values[f"nxn_mode{k}"] = mode
    word = 0
    for name, (low, width) in CAND_FIELDS.items():
        value = int(values[name])
        if not 0 <= value < (1 << width):
            raise ValueError(f"{name} = {value} does not fit {width} bits")
        word |= value << low
    return word


def unpack_candidate(word):
    """Candidate dict of a word, the form that pack_candidate takes."""
    word = int(word)
    field = {name: (word >> low) & ((1 << width) - 1) for name, (low, width) in CAND_FIELDS.items()}
    return {
        "valid": bool(field["valid"]),
        "modes": [field["mode1"], field["mode2"], field["mode3"]],
        "costs": [field["cost1"], field["cost2"], field["cost3"]],
        "nxn_modes": [field[f"nxn_mode{k}"] for k in range(4)],
        "nxn_satd": field["nxn_satd"],
        "word": word,
    }


def nxn_phase(src, x, y, ranks, width, height, bitdepth):
    """Modes and SATD_NxN of the four 4x4 PUs of the 8x8 PU at (x, y)."""
    modes = []
    total = 0
    for k in range(4):
        bx = x + 4 * (k & 1)
        by = y + 4 * (k >> 1)
        left, top, corner = source_references(src, bx, by, 4, width, height, bitdepth)
        predictions = predict_all_modes(left, top, corner, 4, bitdepth, ranks)
        block = src[by:by + 4, bx:bx + 4].astype(np.int64)
        scores = cost.satd4_stack(block[None] - predictions)

        # Keep the first rank on equal cost
        best = min(range(3), key=lambda rank: (int(scores[rank]), rank))
        modes.append(ranks[best])
        total += int(scores[best])
    return modes, total


def ipre_ctu(src_y, width, height, ctu_x, ctu_y, bitdepth):
    """Intra-candidate words of one CTU.

    src_y is the source luma picture as an array [y][x] of height x width samples. ctu_x and ctu_y are the
    CTU column and row (the CTU starts at luma sample 64 * ctu_x, 64 * ctu_y). Returns a list of 85 dicts
    indexed by PU index, each with the keys valid, modes, costs (ranks 1 to 3), nxn_modes and nxn_satd
    (8x8 PUs only, zero otherwise) and word, the packed candidate word (0 for a PU outside the picture).
    """
    src = np.asarray(src_y, dtype=np.int64)
    if src.shape != (height, width):
        raise ValueError(f"source is {src.shape}, expected {(height, width)}")
    x0 = CTU_SIZE * ctu_x
    y0 = CTU_SIZE * ctu_y
    candidates = [None] * PU_COUNT
    costs32 = {}

    # Sweep every PU of 32, 16 and 8 over all modes
    for size in (32, 16, 8):
        for index in range(PU_BASE[size], PU_BASE[size] + (CTU_SIZE // size) ** 2):
            _, dx, dy = pu_offset(index)
            x, y = x0 + dx, y0 + dy
            if not inside(x, y, size, width, height):
                candidates[index] = {"valid": False}
                continue
            left, top, corner = source_references(src, x, y, size, width, height, bitdepth)
            predictions = predict_all_modes(left, top, corner, size, bitdepth)
            block = src[y:y + size, x:x + size]
            mode_costs = cost.satd(block[None] - predictions)
            if size == 32:
                costs32[index] = mode_costs
            ranked = best_three(mode_costs)
            candidates[index] = {
                "valid": True,
                "modes": [mode for mode, _ in ranked],
                "costs": [value for _, value in ranked],
                "nxn_modes": [0, 0, 0, 0],
                "nxn_satd": 0,
            }

    # Rank the 64x64 CU from the four 32x32 costs
    if inside(x0, y0, CTU_SIZE, width, height):
        total = sum(costs32[index] for index in range(1, 5))
        ranked = best_three(total)
        candidates[0] = {
            "valid": True,
            "modes": [mode for mode, _ in ranked],
            "costs": [value for _, value in ranked],
            "nxn_modes": [0, 0, 0, 0],
            "nxn_satd": 0,
        }
    else:
        candidates[0] = {"valid": False}

    # Choose the 4x4 modes of every 8x8 PU
    for index in range(PU_BASE[8], PU_COUNT):
        candidate = candidates[index]
        if not candidate["valid"]:
            continue
        _, dx, dy = pu_offset(index)
        modes, total = nxn_phase(src, x0 + dx, y0 + dy, candidate["modes"], width, height, bitdepth)
        candidate["nxn_modes"] = modes
        candidate["nxn_satd"] = total

    for candidate in candidates:
        candidate["word"] = pack_candidate(candidate)
    return candidates


def write_hex(words, path, width_bits):
    """Write words as hex text, one word per line, most significant digit first."""
    digits = (width_bits + 3) // 4
    mask = (1 << width_bits) - 1
    with open(path, "w") as handle:
        for word in words:
            if isinstance(word, dict):
                word = word["word"]
            if int(word) < 0 or int(word) > mask:
                raise ValueError(f"word {word:#x} does not fit {width_bits} bits")
            handle.write(f"{int(word):0{digits}x}\n")
